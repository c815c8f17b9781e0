// =============================================================================
// sn_model_e2e_dpi.cpp : channels started through registers, expected records
// =============================================================================
#include <map>
#include <memory>
#include <vector>

#include "sn_model_record.h"
#include "svdpi.h"

using namespace sn_model;

namespace {

// -----------------------------------------------------------------------------
// One allocation of a channel, fed with the samples seen at its band port
// -----------------------------------------------------------------------------
struct Stream {
  uint32_t                           cfg[kCfgWords] = {};
  std::unique_ptr<LaneModel>         lane;
  ChannelState                       state;
  Job                                next;
  bool                               stopped    = false;
  uint32_t                           lane_index = 0;
  bool                               closed     = false;
  int64_t                            hold_epoch = -1;
  LoopSettings                       settings;
  LoopState                          loop;
  std::map<uint32_t, Command>        commands;
  std::map<int, uint32_t>            staged;
  std::map<uint32_t, std::map<int, uint32_t>> command_words;
  std::vector<Update>                updates;
  std::vector<Dump>                  dumps;
  std::vector<std::vector<uint64_t>> records;
};

struct BandTime {
  bool     known      = false;
  uint64_t first_tick = 0;
  uint32_t rate_div   = 1;
};

constexpr int kStreams = 1024;

CodeSram              sram;
std::vector<Band>     bands;
std::vector<BandTime> band_time;
Stream                streams[kStreams];

// Measurement schedule
bool     meas_on       = false;
uint64_t meas_first    = 0;
uint64_t meas_interval = 0;

bool valid_stream(int s) { return s >= 0 && s < kStreams; }

// First sample of a band whose tick is at or after the given tick
uint64_t sample_at(uint32_t band, uint64_t tick) {
  const BandTime& time = band_time[band];
  if (!time.known || tick <= time.first_tick) return 0;
  return (tick - time.first_tick + time.rate_div - 1) / time.rate_div;
}

// The epoch a lane sees while it correlates a job from sample b: the first one
// whose sample is at or after b, because epochs lie 32768 ticks or more apart
MeasEpoch meas_for(uint32_t band, uint64_t start) {
  MeasEpoch meas;
  if (!meas_on || !band_time[band].known) return meas;
  uint64_t k    = 0;
  uint64_t tick = meas_first;
  if (sample_at(band, tick) < start) {
    const uint64_t behind = start - sample_at(band, tick);
    k    = behind * band_time[band].rate_div / meas_interval;
    tick = meas_first + k * meas_interval;
    while (sample_at(band, tick) < start) {
      k++;
      tick += meas_interval;
    }
  }
  meas.valid  = true;
  meas.seq    = static_cast<uint32_t>(k & 0xFFFF);
  meas.sample = sample_at(band, tick);
  return meas;
}

// The claiming restore carries the staged words, so its dump and every later one use them
void apply_staged(Stream& s, const std::map<int, uint32_t>& words) {
  if (words.empty()) return;
  for (const auto& word : words) s.cfg[word.first] = word.second;
  s.settings = decode_loop_settings(s.cfg);
  if (words.count(6) != 0) s.lane->set_dump_periods(s.cfg[6]);
}

}  // namespace

extern "C" {

// -----------------------------------------------------------------------------
// Setup
// -----------------------------------------------------------------------------
void sn_e2e_reset(int code_words, int band_count) {
  sram.resize(static_cast<uint32_t>(code_words));
  bands.assign(static_cast<size_t>(band_count), Band());
  band_time.assign(static_cast<size_t>(band_count), BandTime());
  for (Stream& s : streams) s = Stream();
  meas_on = false;
}

void sn_e2e_code(int pilot, int addr, long long data) {
  sram.write(pilot, static_cast<uint32_t>(addr), static_cast<uint64_t>(data));
}

void sn_e2e_cfg(int stream, int word, int value) {
  if (valid_stream(stream) && word >= 0 && word < kCfgWords) {
    streams[stream].cfg[word] = static_cast<uint32_t>(value);
  }
}

// Sample index n of a band must arrive as the band's n-th call
void sn_e2e_sample(int band, int q2) {
  Band& ring = bands[static_cast<size_t>(band)];
  ring.q2.push_back(static_cast<uint8_t>(q2 & 15));
  ring.blank.push_back(0);
  ring.write_index = ring.q2.size();
}

// The same with the blank flag of the sample. The ring keeps one flag per
// group of four samples, set when any of them is blanked, so a complete group
// takes the OR of its flags.
void sn_e2e_sample_blank(int band, int q2, int blank) {
  Band& ring = bands[static_cast<size_t>(band)];
  ring.q2.push_back(static_cast<uint8_t>(q2 & 15));
  ring.blank.push_back(static_cast<uint8_t>(blank != 0));
  const size_t size = ring.blank.size();
  if (size % 4 == 0) {
    const uint8_t group = ring.blank[size - 1] | ring.blank[size - 2] | ring.blank[size - 3] |
                          ring.blank[size - 4];
    for (size_t k = size - 4; k < size; k++) ring.blank[k] = group;
  }
  ring.write_index = ring.q2.size();
}

long long sn_e2e_samples(int band) {
  return static_cast<long long>(bands[static_cast<size_t>(band)].q2.size());
}

// Tick of sample 0 of a band, whose strobe then keeps its cadence
void sn_e2e_band_time(int band, long long first_tick, int rate_div) {
  BandTime& time  = band_time[static_cast<size_t>(band)];
  time.known      = true;
  time.first_tick = static_cast<uint64_t>(first_tick);
  time.rate_div   = static_cast<uint32_t>(rate_div);
}

void sn_e2e_meas(int enable, long long first_tick, long long interval) {
  meas_on       = enable != 0;
  meas_first    = static_cast<uint64_t>(first_tick);
  meas_interval = static_cast<uint64_t>(interval < 32768 ? 32768 : interval);
}

long long sn_e2e_meas_sample(int band, long long tick) {
  return static_cast<long long>(sample_at(static_cast<uint32_t>(band),
                                          static_cast<uint64_t>(tick)));
}

void sn_e2e_start(int stream, int chan, int gen, int part, int lane, int band, long long start) {
  Stream& s = streams[stream];
  s.lane.reset(new LaneModel(s.cfg, sram));
  s.state            = ChannelState();
  s.next             = Job();
  s.next.chan        = static_cast<uint32_t>(chan);
  s.next.gen         = static_cast<uint32_t>(gen);
  s.next.part        = static_cast<uint32_t>(part);
  s.next.band        = static_cast<uint32_t>(band);
  s.next.start       = static_cast<uint64_t>(start);
  s.next.epoch_start = true;
  s.next.epoch       = 0;
  s.lane_index       = static_cast<uint32_t>(lane);
  s.stopped          = false;
  s.closed           = false;
  s.hold_epoch       = -1;
  s.settings         = decode_loop_settings(s.cfg);
  s.loop             = LoopState();
  s.commands.clear();
  s.staged.clear();
  s.command_words.clear();
  s.updates.clear();
  s.dumps.clear();
  s.records.clear();
}

// -----------------------------------------------------------------------------
// Commands
// -----------------------------------------------------------------------------
// The model stops before the epoch-start job of a held epoch until the commit
// of its command has been answered, so it never runs that job without it.
void sn_e2e_hold(int stream, int epoch) { streams[stream].hold_epoch = epoch; }

void sn_e2e_release(int stream) { streams[stream].hold_epoch = -1; }

// CMD_FLAGS layout of the channel block
void sn_e2e_command(int stream, int epoch, int flags, int carr_rate, int code_rate,
                    int carr_phase, int slew) {
  Command cmd;
  const uint32_t f   = static_cast<uint32_t>(flags);
  cmd.valid          = true;
  cmd.epoch          = static_cast<uint32_t>(epoch);
  cmd.set_carr_rate  = f & 1;
  cmd.set_code_rate  = (f >> 1) & 1;
  cmd.set_carr_phase = (f >> 2) & 1;
  cmd.set_mode       = (f >> 3) & 1;
  cmd.jump           = (f >> 4) & 1;
  cmd.slew           = (f >> 5) & 1;
  cmd.stop           = (f >> 6) & 1;
  cmd.mode           = (f >> 8) & 1;
  cmd.carr_rate      = static_cast<uint32_t>(carr_rate);
  cmd.code_rate      = static_cast<uint32_t>(code_rate);
  cmd.carr_phase     = static_cast<uint32_t>(carr_phase);
  cmd.jump_sixteenths = static_cast<int32_t>((f >> 16) & 0x1FF);
  if (cmd.jump_sixteenths >= 0x100) cmd.jump_sixteenths -= 0x200;
  cmd.slew_samples   = static_cast<uint32_t>(slew);
  streams[stream].commands[cmd.epoch]      = cmd;
  streams[stream].command_words[cmd.epoch] = streams[stream].staged;
}

// Loop word written on a running channel, copied into the configuration by every later command
void sn_e2e_stage(int stream, int word, int value) {
  if (valid_stream(stream) && word >= 0 && word < kCfgWords) {
    streams[stream].staged[word] = static_cast<uint32_t>(value);
  }
}

// START with bit 16 set: the job that starts epoch 0 sets closed loop
void sn_e2e_closed(int stream, int closed) {
  if (valid_stream(stream)) streams[stream].closed = closed != 0;
}

// -----------------------------------------------------------------------------
// Jobs run once released, when the ring's write index covers all their samples
// -----------------------------------------------------------------------------
int sn_e2e_predict(int stream) {
  Stream& s = streams[stream];
  if (!s.lane) return -1;
  const Band& ring = bands[s.next.band];

  while (!s.stopped &&
         s.next.start + kJobMax <= ring.write_index / kWordSamples * kWordSamples) {
    if (s.next.epoch_start && s.hold_epoch >= 0 &&
        static_cast<int64_t>(s.next.epoch) >= s.hold_epoch) {
      break;
    }
    Command cmd;
    Update  update;
    if (s.next.epoch_start) {
      const uint32_t e = s.next.epoch;
      update.valid     = true;
      update.is_null   = true;
      update.epoch     = e - 2;
      update.gen       = s.next.gen;
      if (e >= 2 && e - 2 < s.updates.size()) update = s.updates[e - 2];
      auto found = s.commands.find(e);
      if (found != s.commands.end()) {
        cmd = found->second;
        apply_staged(s, s.command_words[e]);
      } else if (e == 0 && s.closed) {
        cmd.valid    = true;
        cmd.epoch    = 0;
        cmd.set_mode = true;
        cmd.mode     = true;
      }
    }
    const MeasEpoch meas   = meas_for(s.next.band, s.next.start);
    const JobResult result = s.lane->run_job(s.state, s.next, cmd, update, meas, ring);

    if (result.has_dump) {
      const LoopOutcome     outcome = run_loop(s.loop, s.settings, result.dump);
      std::vector<uint64_t> words(kRecordWords);
      form_loop_record(result.dump, s.lane_index, outcome, words.data());
      s.dumps.push_back(result.dump);
      s.records.push_back(words);
      s.updates.push_back(outcome.update);
    }
    if (result.wb.stopped || result.wb.overrun) s.stopped = true;
    s.next.start       = result.wb.next_start;
    s.next.epoch_start = result.wb.next_epoch_start;
    s.next.epoch       = result.wb.next_epoch;
  }
  return static_cast<int>(s.records.size());
}

long long sn_e2e_record_word(int stream, int record, int word) {
  const Stream& s = streams[stream];
  if (record < 0 || record >= static_cast<int>(s.records.size())) return 0;
  return static_cast<long long>(s.records[record][word]);
}

long long sn_e2e_record_end(int stream, int record) {
  const Stream& s = streams[stream];
  if (record < 0 || record >= static_cast<int>(s.dumps.size())) return -1;
  return static_cast<long long>(s.dumps[record].end_sample);
}

int sn_e2e_record_epoch(int stream, int record) {
  const Stream& s = streams[stream];
  if (record < 0 || record >= static_cast<int>(s.dumps.size())) return -1;
  return static_cast<int>(s.dumps[record].epoch);
}

// Next job of the stream: its start sample, and whether it starts an epoch
long long sn_e2e_next_start(int stream) {
  return static_cast<long long>(streams[stream].next.start);
}

int sn_e2e_next_epoch(int stream) {
  const Stream& s = streams[stream];
  return s.next.epoch_start ? static_cast<int>(s.next.epoch) : -1;
}

// -----------------------------------------------------------------------------
// Record arithmetic on its own, for the self-check of the model
// -----------------------------------------------------------------------------
void sn_e2e_cordic(int x, int y, int* angle, int* magnitude) {
  const Cordic result = cordic_vector(x, y);
  *angle              = static_cast<int>(result.angle);
  *magnitude          = result.magnitude;
}

}  // extern "C"
