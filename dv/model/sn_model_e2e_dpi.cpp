// =============================================================================
// sn_model_e2e_dpi.cpp : channel started through registers, expected records
// =============================================================================
#include <memory>
#include <vector>

#include "sn_model_record.h"
#include "svdpi.h"

using namespace sn_model;

namespace {

// -----------------------------------------------------------------------------
// One channel as the host set it up, fed with the samples seen at its band port
// -----------------------------------------------------------------------------
struct Channel {
  uint32_t                   cfg[kCfgWords] = {};
  std::unique_ptr<LaneModel> lane;
  ChannelState               state;
  Job                        next;
  bool                       stopped = false;
  uint32_t                   lane_index = 0;
  bool                       closed = false;
  LoopSettings               settings;
  LoopState                  loop;
  std::vector<Update>        updates;
  std::vector<Dump>          dumps;
  std::vector<std::vector<uint64_t>> records;
};

constexpr int kChannels = 4;

CodeSram          sram;
std::vector<Band> bands;
Channel           channels[kChannels];

bool valid_slot(int slot) { return slot >= 0 && slot < kChannels; }

}  // namespace

extern "C" {

// -----------------------------------------------------------------------------
// Setup
// -----------------------------------------------------------------------------
void sn_e2e_reset(int code_words, int band_count) {
  sram.resize(static_cast<uint32_t>(code_words));
  bands.assign(static_cast<size_t>(band_count), Band());
  for (Channel& c : channels) c = Channel();
}

void sn_e2e_code(int pilot, int addr, long long data) {
  sram.write(pilot, static_cast<uint32_t>(addr), static_cast<uint64_t>(data));
}

void sn_e2e_cfg(int slot, int word, int value) {
  if (valid_slot(slot) && word >= 0 && word < kCfgWords) {
    channels[slot].cfg[word] = static_cast<uint32_t>(value);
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

void sn_e2e_start(int slot, int chan, int gen, int part, int lane, int band, long long start) {
  Channel& c = channels[slot];
  c.lane.reset(new LaneModel(c.cfg, sram));
  c.state            = ChannelState();
  c.next             = Job();
  c.next.chan        = static_cast<uint32_t>(chan);
  c.next.gen         = static_cast<uint32_t>(gen);
  c.next.part        = static_cast<uint32_t>(part);
  c.next.band        = static_cast<uint32_t>(band);
  c.next.start       = static_cast<uint64_t>(start);
  c.next.epoch_start = true;
  c.next.epoch       = 0;
  c.lane_index       = static_cast<uint32_t>(lane);
  c.stopped          = false;
  c.settings         = decode_loop_settings(c.cfg);
  c.loop             = LoopState();
  c.updates.clear();
  c.dumps.clear();
  c.records.clear();
}

// START with bit 16 set: the job that starts epoch 0 sets closed loop
void sn_e2e_closed(int slot, int closed) {
  if (valid_slot(slot)) channels[slot].closed = closed != 0;
}

// -----------------------------------------------------------------------------
// Jobs run once released, when the ring's write index covers all their samples
// -----------------------------------------------------------------------------
int sn_e2e_predict(int slot) {
  Channel& c = channels[slot];
  if (!c.lane) return -1;
  const Band& ring = bands[c.next.band];

  while (!c.stopped &&
         c.next.start + kJobMax <= ring.write_index / kWordSamples * kWordSamples) {
    Command         cmd;
    Update          update;
    const MeasEpoch meas;
    if (c.next.epoch_start) {
      const uint32_t e = c.next.epoch;
      update.valid     = true;
      update.is_null   = true;
      update.epoch     = e - 2;
      update.gen       = c.next.gen;
      if (e >= 2 && e - 2 < c.updates.size()) update = c.updates[e - 2];
      if (e == 0 && c.closed) {
        cmd.valid    = true;
        cmd.epoch    = 0;
        cmd.set_mode = true;
        cmd.mode     = true;
      }
    }
    const JobResult result = c.lane->run_job(c.state, c.next, cmd, update, meas, ring);

    if (result.has_dump) {
      const LoopOutcome     outcome = run_loop(c.loop, c.settings, result.dump);
      std::vector<uint64_t> words(kRecordWords);
      form_loop_record(result.dump, c.lane_index, outcome, words.data());
      c.dumps.push_back(result.dump);
      c.records.push_back(words);
      c.updates.push_back(outcome.update);
    }
    if (result.wb.stopped || result.wb.overrun) c.stopped = true;
    c.next.start       = result.wb.next_start;
    c.next.epoch_start = result.wb.next_epoch_start;
    c.next.epoch       = result.wb.next_epoch;
  }
  return static_cast<int>(c.records.size());
}

long long sn_e2e_record_word(int slot, int record, int word) {
  const Channel& c = channels[slot];
  if (record < 0 || record >= static_cast<int>(c.records.size())) return 0;
  return static_cast<long long>(c.records[record][word]);
}

long long sn_e2e_record_end(int slot, int record) {
  const Channel& c = channels[slot];
  if (record < 0 || record >= static_cast<int>(c.dumps.size())) return -1;
  return static_cast<long long>(c.dumps[record].end_sample);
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
