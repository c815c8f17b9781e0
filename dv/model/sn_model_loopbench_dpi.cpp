// =============================================================================
// sn_model_loopbench_dpi.cpp : lane model and estimates for the loop bench
// =============================================================================
#include <cmath>
#include <cstdio>
#include <fstream>
#include <memory>
#include <string>
#include <vector>

#include "sn_model_record.h"
#include "svdpi.h"

using namespace sn_model;

namespace {

// -----------------------------------------------------------------------------
// Bench state, one channel
// -----------------------------------------------------------------------------
struct Estimate {
  uint64_t start      = 0;
  uint32_t epoch      = 0;
  double   code_chips = 0.0;
  double   code_rate  = 0.0;
  double   carr_cycles = 0.0;
  double   carr_rate  = 0.0;
};

struct Trajectory {
  uint64_t start;
  double   code_chips;
  double   code_rate;
  double   carr_cycles;
  double   carr_rate;
};

constexpr double kUnits = 4294967296.0;

CodeSram                   sram;
Band                       band;
uint32_t                   cfg[kCfgWords] = {};
std::unique_ptr<LaneModel> lane;
ChannelState               state;
JobResult                  last;
std::vector<Estimate>      estimates;
std::vector<std::vector<uint64_t>> records;
std::vector<Update>        updates;
LoopSettings               settings;
LoopState                  loop;
uint32_t                   lane_index = 0;

double signed_phase(uint64_t phase) { return static_cast<double>(static_cast<int64_t>(phase)); }

}  // namespace

extern "C" {

// -----------------------------------------------------------------------------
// Samples, codes and configuration
// -----------------------------------------------------------------------------
long long sn_loop_open(const char* path, int code_words) {
  std::ifstream file(path, std::ios::binary | std::ios::ate);
  if (!file) {
    std::fprintf(stderr, "sn_loop_open: cannot read %s\n", path);
    return -1;
  }
  const std::streamsize size = file.tellg();
  file.seekg(0);
  band = Band();
  band.q2.resize(static_cast<size_t>(size));
  file.read(reinterpret_cast<char*>(band.q2.data()), size);
  band.blank.assign(static_cast<size_t>(size), 0);
  band.write_index = static_cast<uint64_t>(size);
  sram.resize(static_cast<uint32_t>(code_words));
  estimates.clear();
  records.clear();
  updates.clear();
  return static_cast<long long>(size);
}

void sn_loop_code(int pilot, int addr, long long data) {
  sram.write(pilot, static_cast<uint32_t>(addr), static_cast<uint64_t>(data));
}

// On a running channel a word takes effect with the job whose restore first carries it
void sn_loop_cfg(int word, int value) {
  if (word >= 0 && word < kCfgWords) cfg[word] = static_cast<uint32_t>(value);
  if (lane) settings = decode_loop_settings(cfg);
  if (lane && word == 6) lane->set_dump_periods(cfg[6]);
}

// Current NCO rates of the lane model, which the host writes as seeds before it closes the loops
void sn_loop_rates(int* carr_rate, int* code_rate) {
  *carr_rate = static_cast<int>(state.carr_rate);
  *code_rate = static_cast<int>(state.code_rate);
}

void sn_loop_start(int lane_number) {
  lane.reset(new LaneModel(cfg, sram));
  state      = ChannelState();
  settings   = decode_loop_settings(cfg);
  loop       = LoopState();
  lane_index = static_cast<uint32_t>(lane_number);
  estimates.clear();
  records.clear();
  updates.clear();
}

// -----------------------------------------------------------------------------
// One job with the command and update entry of its restore
// -----------------------------------------------------------------------------
int sn_loop_job(int chan, int gen, int part, int band_index, long long start, int epoch_start,
                int epoch, int cmd_valid, int cmd_flags, int cmd_carr_rate, int cmd_code_rate,
                int cmd_carr_phase, int cmd_jump, int cmd_slew, int update_valid,
                int update_null, int update_gen, int update_carr_rate, int update_code_rate,
                int update_jump, int update_sec_set, int update_sec_index) {
  if (!lane) return -1;
  Job job;
  job.chan        = static_cast<uint32_t>(chan);
  job.gen         = static_cast<uint32_t>(gen);
  job.part        = static_cast<uint32_t>(part);
  job.band        = static_cast<uint32_t>(band_index);
  job.start       = static_cast<uint64_t>(start);
  job.epoch_start = epoch_start != 0;
  job.epoch       = static_cast<uint32_t>(epoch);

  Command cmd;
  cmd.valid          = cmd_valid != 0;
  cmd.epoch          = job.epoch;
  cmd.set_carr_rate  = (cmd_flags >> 0) & 1;
  cmd.set_code_rate  = (cmd_flags >> 1) & 1;
  cmd.set_carr_phase = (cmd_flags >> 2) & 1;
  cmd.set_mode       = (cmd_flags >> 3) & 1;
  cmd.jump           = (cmd_flags >> 4) & 1;
  cmd.slew           = (cmd_flags >> 5) & 1;
  cmd.stop           = (cmd_flags >> 6) & 1;
  cmd.mode           = (cmd_flags >> 8) & 1;
  cmd.carr_rate      = static_cast<uint32_t>(cmd_carr_rate);
  cmd.code_rate      = static_cast<uint32_t>(cmd_code_rate);
  cmd.carr_phase     = static_cast<uint32_t>(cmd_carr_phase);
  cmd.jump_sixteenths = cmd_jump;
  cmd.slew_samples   = static_cast<uint32_t>(cmd_slew);

  Update update;
  update.valid           = update_valid != 0;
  update.is_null         = update_null != 0;
  update.epoch           = job.epoch - 2;
  update.gen             = static_cast<uint32_t>(update_gen);
  update.carr_rate       = static_cast<uint32_t>(update_carr_rate);
  update.code_rate       = static_cast<uint32_t>(update_code_rate);
  update.jump_sixteenths = update_jump;
  update.sec_set         = update_sec_set != 0;
  update.sec_index       = static_cast<uint32_t>(update_sec_index);

  const MeasEpoch meas;
  last = lane->run_job(state, job, cmd, update, meas, band);

  // NCO phases at the epoch's first sample, after any jump
  if (job.epoch_start && !last.slewed && !last.wb.stopped) {
    const uint64_t span = last.samples;
    Estimate       estimate;
    estimate.start       = job.start;
    estimate.epoch       = job.epoch;
    estimate.code_rate   = static_cast<double>(state.code_rate) / kUnits;
    estimate.code_chips  = static_cast<double>(state.code_phase) / kUnits -
                           static_cast<double>(span) * estimate.code_rate;
    estimate.carr_rate   = static_cast<double>(static_cast<int32_t>(state.carr_rate)) / kUnits;
    estimate.carr_cycles = signed_phase(state.carr_phase) / kUnits -
                           static_cast<double>(span) * estimate.carr_rate;
    estimates.push_back(estimate);
  }

  if (last.has_dump) {
    const LoopOutcome     outcome = run_loop(loop, settings, last.dump);
    std::vector<uint64_t> words(kRecordWords);
    form_loop_record(last.dump, lane_index, outcome, words.data());
    records.push_back(words);
    updates.push_back(outcome.update);
  }
  return last.has_dump ? 1 : 0;
}

// -----------------------------------------------------------------------------
// Loops closed in the models alone, for the self-check of the fixed-point model
// -----------------------------------------------------------------------------
int sn_loop_model_run(int epochs, int closed, long long start, int band_index) {
  if (!lane) return -1;
  std::vector<Update> own;
  int  chan_epochs = 0;
  int  jobs        = 0;
  long long next   = start;
  bool epoch_start = true;
  int  epoch       = 0;
  while (chan_epochs < epochs) {
    if (static_cast<uint64_t>(next) + 2 * kJobMax > band.write_index) return -2;
    int cmd_flags = 0;
    if (epoch == 0 && epoch_start && closed) cmd_flags = (1 << 3) | (1 << 8);
    int upd_null = 1, upd_carr = 0, upd_code = 0, upd_jump = 0, upd_set = 0, upd_index = 0;
    if (epoch_start && epoch >= 2) {
      const Update& u = updates[static_cast<size_t>(epoch - 2)];
      upd_null  = u.is_null;
      upd_carr  = static_cast<int>(u.carr_rate);
      upd_code  = static_cast<int>(u.code_rate);
      upd_jump  = u.jump_sixteenths;
      upd_set   = u.sec_set;
      upd_index = static_cast<int>(u.sec_index);
    }
    sn_loop_job(0, 1, 0, band_index, next, epoch_start, epoch, cmd_flags != 0, cmd_flags, 0, 0, 0,
                0, 0, epoch_start, upd_null, 1, upd_carr, upd_code, upd_jump, upd_set, upd_index);
    jobs++;
    if (last.wb.stopped) return -3;
    if (last.wb.next_epoch != static_cast<uint32_t>(epoch)) chan_epochs++;
    next        = static_cast<long long>(last.wb.next_start);
    epoch_start = last.wb.next_epoch_start;
    epoch       = static_cast<int>(last.wb.next_epoch);
  }
  return jobs;
}

// -----------------------------------------------------------------------------
// Expected records and update entries
// -----------------------------------------------------------------------------
int sn_loop_record_count() { return static_cast<int>(records.size()); }

int sn_loop_update(int index, int* epoch, int* gen, int* is_null, int* carr_rate,
                   int* code_rate, int* jump, int* sec_set, int* sec_index) {
  if (index < 0 || index >= static_cast<int>(updates.size())) return 0;
  const Update& u = updates[static_cast<size_t>(index)];
  *epoch     = static_cast<int>(u.epoch);
  *gen       = static_cast<int>(u.gen);
  *is_null   = u.is_null;
  *carr_rate = static_cast<int>(u.carr_rate);
  *code_rate = static_cast<int>(u.code_rate);
  *jump      = u.jump_sixteenths;
  *sec_set   = u.sec_set;
  *sec_index = static_cast<int>(u.sec_index);
  return 1;
}

void sn_loop_record(int index, svBitVecVal* words) {
  for (int w = 0; w < kRecordWords; w++) {
    const uint64_t value = records[static_cast<size_t>(index)][static_cast<size_t>(w)];
    words[2 * w]         = static_cast<uint32_t>(value);
    words[2 * w + 1]     = static_cast<uint32_t>(value >> 32);
  }
}

void sn_loop_wb(long long* next_start, int* next_epoch_start, int* next_epoch, int* overrun,
                int* stopped) {
  *next_start       = static_cast<long long>(last.wb.next_start);
  *next_epoch_start = last.wb.next_epoch_start;
  *next_epoch       = static_cast<int>(last.wb.next_epoch);
  *overrun          = last.wb.overrun;
  *stopped          = last.wb.stopped;
}

void sn_loop_dump(int* epoch, int* mode, int* saturated, int* overrun, int* sec_on,
                  int* sample_count, long long* end_sample) {
  const Dump& dump = last.dump;
  *sec_on       = dump.sec_on;
  *epoch        = static_cast<int>(dump.epoch);
  *mode         = dump.mode;
  *saturated    = dump.saturated;
  *overrun      = dump.overrun;
  *sample_count = static_cast<int>(dump.sample_count);
  *end_sample   = static_cast<long long>(dump.end_sample);
}

void sn_loop_dump_acc(int tap, int* acc_i, int* acc_q) {
  *acc_i = last.dump.acc_i[tap];
  *acc_q = last.dump.acc_q[tap];
}

int sn_loop_jump() { return last.jump; }

// -----------------------------------------------------------------------------
// Estimates against the double-precision model's trajectory
// -----------------------------------------------------------------------------
// Both sets of NCO phases are taken at the lane model's epoch starts. The
// double-precision model's phase there is extrapolated from its own last
// epoch start at or before that sample.
int sn_loop_compare(const char* path, int first, int count, double* code_rms, double* carr_rms,
                    double* code_max, double* carr_max) {
  std::ifstream file(path);
  if (!file) {
    std::fprintf(stderr, "sn_loop_compare: cannot read %s\n", path);
    return -1;
  }
  std::vector<Trajectory> model;
  Trajectory              row;
  while (file >> row.start >> row.code_chips >> row.code_rate >> row.carr_cycles >> row.carr_rate) {
    model.push_back(row);
  }
  if (model.empty()) return -1;

  double code_sum = 0.0;
  double carr_sum = 0.0;
  *code_max       = 0.0;
  *carr_max       = 0.0;
  int    used     = 0;
  size_t k        = 0;
  std::FILE* log  = std::fopen("estimates.txt", "w");
  for (int n = first; n < static_cast<int>(estimates.size()) && used < count; n++) {
    const Estimate& rtl = estimates[static_cast<size_t>(n)];
    if (rtl.start < model.front().start) continue;
    while (k + 1 < model.size() && model[k + 1].start <= rtl.start) k++;
    if (k + 1 >= model.size()) break;
    const double span  = static_cast<double>(rtl.start) - static_cast<double>(model[k].start);
    const double code  = model[k].code_chips + span * model[k].code_rate;
    const double carr  = model[k].carr_cycles + span * model[k].carr_rate;
    const double dcode = rtl.code_chips - code;
    double       dcarr = rtl.carr_cycles - carr;
    dcarr              = (dcarr - std::floor(dcarr + 0.5)) * 360.0;
    code_sum += dcode * dcode;
    carr_sum += dcarr * dcarr;
    *code_max = std::fmax(*code_max, std::fabs(dcode));
    *carr_max = std::fmax(*carr_max, std::fabs(dcarr));
    used++;
    if (log) {
      std::fprintf(log, "%u %llu %.6f %.3f\n", rtl.epoch, static_cast<unsigned long long>(rtl.start),
                   dcode, dcarr);
    }
  }
  if (log) std::fclose(log);
  if (used == 0) return 0;
  *code_rms = std::sqrt(code_sum / used);
  *carr_rms = std::sqrt(carr_sum / used);
  return used;
}

}  // extern "C"
