// =============================================================================
// sn_model_dpi.cpp : DPI-C entry points of the reference model
// =============================================================================
#include <cstdio>
#include <map>
#include <memory>
#include <string>

#include "sn_model_scenario.h"
#include "svdpi.h"

using namespace sn_model;

namespace {

std::unique_ptr<Scenario>     scenario;
std::unique_ptr<ClusterModel> cluster;
JobResult                     last;

void put_bits(svBitVecVal* out, int offset, int width, uint64_t value) {
  for (int k = 0; k < width; k++) {
    const int      bit  = offset + k;
    const uint32_t mask = 1u << (bit % 32);
    if ((value >> k) & 1u) {
      out[bit / 32] |= mask;
    } else {
      out[bit / 32] &= ~mask;
    }
  }
}

}  // namespace

extern "C" {

// -----------------------------------------------------------------------------
// Scenario
// -----------------------------------------------------------------------------
int sn_model_open(const char* path) {
  scenario.reset(new Scenario());
  const std::string error = scenario->load(path);
  if (!error.empty()) {
    std::fprintf(stderr, "sn_model: %s\n", error.c_str());
    scenario.reset();
    return -1;
  }
  cluster.reset(new ClusterModel(scenario.get()));
  return static_cast<int>(scenario->channels.size());
}

int sn_model_channel(int index, int* chan, int* lane, int* band, int* part, long long* start,
                     int* dumps, int* deadline_zero) {
  if (!scenario || index < 0 || index >= static_cast<int>(scenario->channels.size())) return -1;
  const ChannelPlan& plan = scenario->channels[index];
  *chan          = static_cast<int>(plan.chan);
  *lane          = static_cast<int>(plan.lane);
  *band          = static_cast<int>(plan.band);
  *part          = static_cast<int>(plan.part);
  *start         = static_cast<long long>(plan.start);
  *dumps         = static_cast<int>(plan.dumps);
  *deadline_zero = plan.deadline_zero ? 1 : 0;
  return 0;
}

int sn_model_cfg(int chan, int word) {
  const ChannelPlan* plan = scenario ? scenario->channel(chan) : nullptr;
  if (!plan || word < 0 || word >= kCfgWords) return 0;
  return static_cast<int>(plan->cfg[word]);
}

void sn_model_split(int* data, int* pilot) {
  *data  = scenario ? static_cast<int>(scenario->split_data) : 0;
  *pilot = scenario ? static_cast<int>(scenario->split_pilot) : 0;
}

int sn_model_code_count() { return scenario ? static_cast<int>(scenario->code_loads.size()) : 0; }

void sn_model_code(int index, int* pilot, int* addr, long long* data) {
  const CodeLoad& load = scenario->code_loads[index];
  *pilot               = static_cast<int>(load.pilot);
  *addr                = static_cast<int>(load.addr);
  *data                = static_cast<long long>(load.data);
}

int sn_model_meas_count() { return scenario ? static_cast<int>(scenario->meas.size()) : 0; }

void sn_model_meas(int index, int* seq, long long* s0, long long* s1, long long* s2,
                   long long* s3) {
  const MeasPlan& plan = scenario->meas[index];
  *seq                 = static_cast<int>(plan.seq);
  *s0                  = static_cast<long long>(plan.sample[0]);
  *s1                  = static_cast<long long>(plan.sample[1]);
  *s2                  = static_cast<long long>(plan.sample[2]);
  *s3                  = static_cast<long long>(plan.sample[3]);
}

long long sn_model_write_index(int band) {
  if (!scenario || band < 0 || band >= static_cast<int>(scenario->bands.size())) return 0;
  return static_cast<long long>(scenario->bands[band].write_index);
}

// -----------------------------------------------------------------------------
// Ring words: sample k at data[4k+3:4k], blank flag of samples 4m..4m+3 at blank[m]
// -----------------------------------------------------------------------------
int sn_model_ring_word(int band, long long word, svBitVecVal* data, svBitVecVal* blank) {
  for (int k = 0; k < 16; k++) data[k] = 0;
  blank[0] = 0;
  if (!scenario || band < 0 || band >= static_cast<int>(scenario->bands.size())) return 1;
  const Band&    ring  = scenario->bands[band];
  const uint64_t first = static_cast<uint64_t>(word) * kWordSamples;
  if (ring.word_failed(static_cast<uint64_t>(word))) {
    return (first + kWordSamples > ring.write_index) ? 2 : 1;
  }
  for (int k = 0; k < kWordSamples; k++) {
    put_bits(data, 4 * k, 4, ring.q2[first + k]);
    if (ring.blank[first + k]) blank[0] |= 1u << (k / 4);
  }
  return 0;
}

// -----------------------------------------------------------------------------
// Commands and update entries delivered with a job
// -----------------------------------------------------------------------------
int sn_model_command(int chan, int epoch, int* flags, int* carr_rate, int* code_rate,
                     int* carr_phase, int* jump, int* slew) {
  const Command cmd = scenario->command(chan, static_cast<uint32_t>(epoch));
  *flags = (cmd.set_carr_rate << 0) | (cmd.set_code_rate << 1) | (cmd.set_carr_phase << 2) |
           (cmd.set_mode << 3) | (cmd.jump << 4) | (cmd.slew << 5) | (cmd.stop << 6) |
           (cmd.mode << 7);
  *carr_rate  = static_cast<int>(cmd.carr_rate);
  *code_rate  = static_cast<int>(cmd.code_rate);
  *carr_phase = static_cast<int>(cmd.carr_phase);
  *jump       = cmd.jump_sixteenths;
  *slew       = static_cast<int>(cmd.slew_samples);
  return cmd.valid ? 1 : 0;
}

int sn_model_update(int chan, int epoch, int gen, int* is_null, int* entry_epoch,
                    int* carr_rate, int* code_rate, int* jump) {
  const Update update = scenario->update_for(chan, static_cast<uint32_t>(epoch),
                                             static_cast<uint32_t>(gen));
  *is_null     = update.is_null ? 1 : 0;
  *entry_epoch = static_cast<int>(update.epoch);
  *carr_rate   = static_cast<int>(update.carr_rate);
  *code_rate   = static_cast<int>(update.code_rate);
  *jump        = update.jump_sixteenths;
  return update.valid ? 1 : 0;
}

int sn_model_update_sec(int chan, int epoch, int gen, int* sec_index) {
  const Update update = scenario->update_for(chan, static_cast<uint32_t>(epoch),
                                             static_cast<uint32_t>(gen));
  *sec_index = static_cast<int>(update.sec_index);
  return update.sec_set ? 1 : 0;
}

// -----------------------------------------------------------------------------
// Jobs
// -----------------------------------------------------------------------------
int sn_model_job(int chan, int gen, int part, int band, long long start, int epoch_start,
                 int epoch, int deadline_miss, int meas_valid, int meas_seq,
                 long long meas_sample) {
  Job job;
  job.chan          = static_cast<uint32_t>(chan);
  job.gen           = static_cast<uint32_t>(gen);
  job.part          = static_cast<uint32_t>(part);
  job.band          = static_cast<uint32_t>(band);
  job.start         = static_cast<uint64_t>(start);
  job.epoch_start   = epoch_start != 0;
  job.epoch         = static_cast<uint32_t>(epoch);
  job.deadline_miss = deadline_miss != 0;
  MeasEpoch meas;
  meas.valid  = meas_valid != 0;
  meas.seq    = static_cast<uint32_t>(meas_seq);
  meas.sample = static_cast<uint64_t>(meas_sample);
  const Command cmd    = job.epoch_start ? scenario->command(job.chan, job.epoch) : Command();
  const Update  update = job.epoch_start ? scenario->update_for(job.chan, job.epoch, job.gen)
                                         : Update();
  last = cluster->run(job, cmd, update, meas);
  return last.has_dump ? 1 : 0;
}

void sn_model_restart(int chan) { cluster->restart(static_cast<uint32_t>(chan)); }

int sn_model_job_samples() { return static_cast<int>(last.samples); }

int sn_model_job_sec_loaded() { return last.sec_loaded ? 1 : 0; }

void sn_model_job_info(int* jump, int* held, int* blanked, int* slewed, int* secondary_edge) {
  *secondary_edge = last.secondary_edge ? 1 : 0;
  *jump    = last.jump;
  *held    = static_cast<int>(last.held);
  *blanked = static_cast<int>(last.blanked);
  *slewed  = last.slewed ? 1 : 0;
}

void sn_model_wb(long long* next_start, int* next_epoch_start, int* next_epoch, int* overrun,
                 int* stopped) {
  *next_start       = static_cast<long long>(last.wb.next_start);
  *next_epoch_start = last.wb.next_epoch_start;
  *next_epoch       = static_cast<int>(last.wb.next_epoch);
  *overrun          = last.wb.overrun;
  *stopped          = last.wb.stopped;
}

void sn_model_dump(int* epoch, int* mode, int* saturated, int* deadline_miss, int* overrun,
                   int* sample_count, long long* end_sample) {
  const Dump& dump = last.dump;
  *epoch         = static_cast<int>(dump.epoch);
  *mode          = dump.mode;
  *saturated     = dump.saturated;
  *deadline_miss = dump.deadline_miss;
  *overrun       = dump.overrun;
  *sample_count  = static_cast<int>(dump.sample_count);
  *end_sample    = static_cast<long long>(dump.end_sample);
}

int sn_model_dump_sec_on() { return last.dump.sec_on ? 1 : 0; }

void sn_model_dump_acc(int tap, int* acc_i, int* acc_q) {
  *acc_i = last.dump.acc_i[tap];
  *acc_q = last.dump.acc_q[tap];
}

void sn_model_dump_meas(int* valid, int* seq, int* code_epoch, int* code_chip, int* code_frac,
                        int* carr_cycles, int* carr_frac) {
  const MeasCapture& meas = last.dump.meas;
  *valid       = meas.valid;
  *seq         = static_cast<int>(meas.seq);
  *code_epoch  = static_cast<int>(meas.code_epoch);
  *code_chip   = static_cast<int>(meas.code_chip);
  *code_frac   = static_cast<int>(meas.code_frac);
  *carr_cycles = static_cast<int>(meas.carr_cycles);
  *carr_frac   = static_cast<int>(meas.carr_frac);
}

// -----------------------------------------------------------------------------
// Code windows, for checking the code engine on its own
// -----------------------------------------------------------------------------
int sn_model_code_chip(int chan, int generator, long long lane_chip, int* zero,
                       int* primary_start, int* secondary_start) {
  const ChannelPlan* plan = scenario ? scenario->channel(chan) : nullptr;
  if (!plan) return 0;
  static std::map<int, std::unique_ptr<CodeModel>> models;
  auto& model = models[chan];
  if (!model) model.reset(new CodeModel(plan->cfg, scenario->sram));
  bool z = false;
  bool p = false;
  bool s = false;
  const int bit = model->window_bit(generator, lane_chip, &z, &p, &s);
  *zero            = z;
  *primary_start   = p;
  *secondary_start = s;
  return bit;
}

}  // extern "C"
