// =============================================================================
// sn_model_lane.cpp : correlator lane reference model
// =============================================================================
#include "sn_model_lane.h"

#include <algorithm>

namespace sn_model {

namespace {

// -----------------------------------------------------------------------------
// Tables
// -----------------------------------------------------------------------------
const int kCarrierCos[16] = {6, 5, 3, 1, -1, -3, -5, -6, -6, -5, -3, -1, 1, 3, 5, 6};
const int kCarrierSin[16] = {1, 3, 5, 6, 6, 5, 3, 1, -1, -3, -5, -6, -6, -5, -3, -1};
const int kSidebandC[8]   = {12, 5, -5, -12, -12, -5, 5, 12};
const int kSidebandS[8]   = {5, 12, 12, 5, -5, -12, -12, -5};

int64_t floor_div(int64_t n, int64_t m) {
  const int64_t q = n / m;
  return (n % m != 0 && ((n < 0) != (m < 0))) ? q - 1 : q;
}

int64_t floor_mod(int64_t n, int64_t m) { return n - floor_div(n, m) * m; }

int64_t signed_rate(uint32_t rate) { return static_cast<int64_t>(static_cast<int32_t>(rate)); }

// A jump beyond the documented range is clamped to it rather than treated as illegal
int32_t clamp_jump(int32_t jump) { return std::max(-128, std::min(128, jump)); }

}  // namespace

// -----------------------------------------------------------------------------
// Helpers
// -----------------------------------------------------------------------------
bool Band::word_failed(uint64_t word) const {
  if ((word + 1) * kWordSamples > write_index) return true;
  return overrun.count(word) != 0;
}

int q2_component(uint32_t sign, uint32_t mag) { return (sign ? -1 : 1) * (mag ? 3 : 1); }

void carrier_entry(uint32_t j, int* cos_value, int* sin_value) {
  *cos_value = kCarrierCos[j & 15];
  *sin_value = kCarrierSin[j & 15];
}

LaneConfig decode_lane_config(const uint32_t* w) {
  LaneConfig cfg;
  cfg.pilot_mod    = w[0] & 7u;
  cfg.data_mod     = (w[0] >> 4) & 7u;
  cfg.pilot_gen    = (w[0] >> 8) & 3u;
  cfg.data_gen     = (w[0] >> 10) & 3u;
  cfg.epoch_gen    = (w[0] >> 12) & 3u;
  cfg.sec_align    = (w[0] >> 16) & 1u;
  cfg.sec_wait     = (w[0] >> 17) & 1u;
  cfg.carr_rate    = w[1];
  cfg.carr_phase   = w[2];
  cfg.code_rate    = w[3];
  cfg.code_phase   = w[4];
  cfg.early_offset = w[5] & 0xFFFFu;
  cfg.very_offset  = (w[5] >> 16) & 0xFFFFu;
  cfg.dump_periods = w[6] & kPeriodsMask;
  cfg.noise_seed   = w[7] & kNoiseMask;
  if (cfg.pilot_mod > kModAltboc) cfg.pilot_mod = kModBpsk;
  if (cfg.data_mod > kModAltboc) cfg.data_mod = kModBpsk;
  if (cfg.dump_periods == 0) cfg.dump_periods = 1;
  if (cfg.noise_seed == 0) cfg.noise_seed = 1;
  return cfg;
}

// -----------------------------------------------------------------------------
// Lane model
// -----------------------------------------------------------------------------
LaneModel::LaneModel(const uint32_t* cfg_words, const CodeSram& sram)
    : cfg_(decode_lane_config(cfg_words)), code_(cfg_words, sram) {
  epoch_length_    = code_.lane_period(cfg_.epoch_gen);
  epoch_secondary_ = code_.secondary(cfg_.epoch_gen);
}

void LaneModel::fresh_start(ChannelState& state) const {
  state                 = ChannelState();
  state.fresh           = false;
  state.carr_phase      = cfg_.carr_phase;
  state.carr_rate       = cfg_.carr_rate;
  state.code_rate       = cfg_.code_rate;
  const uint64_t d0     = static_cast<uint64_t>(std::max(cfg_.early_offset, cfg_.very_offset)) << 16;
  state.code_phase      = static_cast<int64_t>(d0 + cfg_.code_phase);
  state.noise           = cfg_.noise_seed;
  state.secondary.on    = !cfg_.sec_wait;
}

void LaneModel::set_dump_periods(uint32_t word) {
  cfg_.dump_periods = word & kPeriodsMask;
  if (cfg_.dump_periods == 0) cfg_.dump_periods = 1;
}

// The epoch's first prompt chip gets index (index mod S_g) on every generator g. The same
// offset holds for every other period, so taps that still reach into the previous period
// use the index before it.
void LaneModel::load_secondary(ChannelState& state, uint32_t index) const {
  const int64_t chip = floor_div(state.code_phase, int64_t{1} << 32);
  for (int g = 0; g < kGenerators; g++) {
    const int64_t length       = static_cast<int64_t>(code_.secondary(g));
    const int64_t want         = static_cast<int64_t>(index) % length;
    state.secondary.offset[g]  = floor_mod(want - code_.period_of(g, chip), length);
  }
  state.secondary.on    = true;
  state.secondary_count = static_cast<uint32_t>(index % epoch_secondary_);
}

void LaneModel::replica(int pilot, int64_t y, int* r_i, int* r_q,
                        const SecondaryPhase* phase) const {
  const int64_t  i    = floor_div(y, int64_t{1} << 32);
  const uint64_t f    = static_cast<uint64_t>(y - i * (int64_t{1} << 32));
  const int      h2   = static_cast<int>(f >> 31);
  const int      h12  = static_cast<int>((12 * f) >> 32);
  const int      s1   = h2 ? -1 : 1;
  const int      s6   = (h12 & 1) ? -1 : 1;
  const uint32_t mod  = pilot ? cfg_.pilot_mod : cfg_.data_mod;
  const int      gen  = static_cast<int>(pilot ? cfg_.pilot_gen : cfg_.data_gen);

  if (mod == kModAltboc) {
    const int k = static_cast<int>(floor_mod(h12 + 4 * floor_mod(i, 2), 8));
    const int a = code_.value(0, i, phase);
    const int p = code_.value(1, i, phase);
    const int b = code_.value(2, i, phase);
    const int q = code_.value(3, i, phase);
    if (pilot) {
      *r_i = (p - q) * kSidebandS[k];
      *r_q = (p + q) * kSidebandC[k];
    } else {
      *r_i = (a + b) * kSidebandC[k];
      *r_q = (b - a) * kSidebandS[k];
    }
    return;
  }

  const int c = code_.value(gen, i, phase);
  *r_q        = 0;
  switch (mod) {
    case kModBoc11:     *r_i = c * s1; break;
    case kModCbocData:  *r_i = c * (19 * s1 + 6 * s6); break;
    case kModCbocPilot: *r_i = c * (19 * s1 - 6 * s6); break;
    default:            *r_i = c; break;
  }
}

void LaneModel::capture(ChannelState& state, const MeasEpoch& meas, int64_t code_phase,
                        uint64_t carr_phase) const {
  const int64_t i         = floor_div(code_phase, int64_t{1} << 32);
  state.meas.valid        = true;
  state.meas.seq          = meas.seq & 0xFFFFu;
  state.meas.code_epoch   = static_cast<uint32_t>(floor_div(i, static_cast<int64_t>(epoch_length_)));
  state.meas.code_chip    = static_cast<uint32_t>(floor_mod(i, static_cast<int64_t>(epoch_length_))) & kChipMask;
  state.meas.code_frac    = static_cast<uint32_t>(code_phase - i * (int64_t{1} << 32));
  state.meas.carr_cycles  = static_cast<uint32_t>(carr_phase >> 32);
  state.meas.carr_frac    = static_cast<uint32_t>(carr_phase);
}

// A capture in a slewed span has no phases. Its chip reads all ones and its code epoch
// holds the number of epochs of the span.
void LaneModel::capture_no_phase(ChannelState& state, uint32_t seq, uint32_t count) const {
  state.meas             = MeasCapture();
  state.meas.valid       = true;
  state.meas.seq         = seq & 0xFFFFu;
  state.meas.code_epoch  = count;
  state.meas.code_chip   = kChipMask;
}

JobResult LaneModel::run_job(ChannelState& state, const Job& job, const Command& cmd,
                             const Update& update, const MeasEpoch& meas, const Band& band) const {
  JobResult result;
  if (state.fresh) fresh_start(state);

  const uint64_t b      = job.start;
  const uint32_t e      = job.epoch;
  const bool     cmd_e  = cmd.valid && cmd.epoch == e;
  const bool     upd_e  = update.valid && !update.is_null && update.epoch == e - 2;
  result.wb.chan        = job.chan;
  result.wb.gen         = job.gen;
  int32_t jump          = 0;

  // Epoch start
  if (job.epoch_start) {
    if (state.prepared) {
      state.prepared = false;
      // Epochs published while the channel waited after its slew. Each one after the
      // epoch that the slew job saw lies in the span when its sample is before b, and
      // the latest of them is captured for all.
      const uint32_t j     = meas.seq & 0xFFFFu;
      const bool     newer = meas.valid && (!state.slew_seen_valid || j != state.slew_seen_seq);
      if (newer) {
        const bool before = meas.sample < b;
        uint32_t   missed = state.slew_seen_valid ? ((j - state.slew_seen_seq) & 0xFFFFu) : j + 1;
        if (!before) missed--;
        if (missed > 0) {
          const uint32_t latest = before ? j : ((j - 1) & 0xFFFFu);
          capture_no_phase(state, latest, missed + (state.meas.valid ? 1u : 0u));
        }
      }
      if (state.mode && upd_e) jump = update.jump_sixteenths;
      if (cmd_e && cmd.jump) jump = cmd.jump_sixteenths;
    } else {
      if (cmd_e && cmd.set_mode) state.mode = cmd.mode;
      if (state.mode && upd_e) {
        state.carr_rate = update.carr_rate;
        state.code_rate = update.code_rate;
        jump            = update.jump_sixteenths;
        if (update.sec_set) {
          load_secondary(state, update.sec_index);
          result.sec_loaded = true;
        }
      }
      if (cmd_e) {
        if (cmd.set_carr_rate) state.carr_rate = cmd.carr_rate;
        if (cmd.set_code_rate) state.code_rate = cmd.code_rate;
        if (cmd.set_carr_phase) {
          state.carr_phase = (state.carr_phase & ~uint64_t{0xFFFFFFFF}) | cmd.carr_phase;
        }
        if (cmd.jump) jump = cmd.jump_sixteenths;
      }

      if (cmd_e && cmd.stop) {
        result.wb.next_start       = b;
        result.wb.next_epoch_start = true;
        result.wb.next_epoch       = e;
        result.wb.stopped          = true;
        return result;
      }

      if (cmd_e && cmd.slew) {
        const uint64_t rate = static_cast<uint64_t>(signed_rate(state.carr_rate));
        state.slew_seen_valid = meas.valid;
        state.slew_seen_seq   = meas.seq & 0xFFFFu;
        if (meas.valid && meas.sample >= b && meas.sample < b + cmd.slew_samples) {
          capture_no_phase(state, meas.seq, 1);
        }
        state.carr_phase += static_cast<uint64_t>(cmd.slew_samples) * rate;
        state.prepared            = true;
        result.slewed             = true;
        // A slew job counts as a job of epoch e for the deadline flag
        state.deadline_miss       = state.deadline_miss || job.deadline_miss;
        result.wb.next_start       = b + cmd.slew_samples;
        result.wb.next_epoch_start = true;
        result.wb.next_epoch       = e;
        return result;
      }
    }
  }

  // Code jump
  jump                        = clamp_jump(jump);
  result.jump                 = jump;
  const int64_t  psi_before   = state.code_phase;
  const uint64_t code_rate    = state.code_rate;
  uint64_t       hold         = 0;
  if (jump > 0) {
    state.code_phase += static_cast<int64_t>(jump) << 28;
  } else if (jump < 0) {
    hold = std::min(static_cast<uint64_t>(-jump) << 28, uint64_t{2047} * code_rate);
    state.code_phase -= static_cast<int64_t>(hold);
  }

  // Correlation
  const int64_t  psi_b    = state.code_phase;
  const uint64_t phi_b    = state.carr_phase;
  const uint64_t carr_inc = static_cast<uint64_t>(signed_rate(state.carr_rate));
  const int64_t  length   = static_cast<int64_t>(epoch_length_);
  const int64_t  e_off    = static_cast<int64_t>(cfg_.early_offset) << 16;
  const int64_t  v_off    = static_cast<int64_t>(cfg_.very_offset) << 16;
  const int64_t  offsets[5] = {-v_off, -e_off, 0, e_off, v_off};

  uint64_t x          = b + kJobMax;
  bool     boundary   = false;
  bool     overrun    = false;
  int64_t  block_i[kTaps] = {};
  int64_t  block_q[kTaps] = {};
  bool     block_open = false;

  // Each job adds its own part of a block, so a block split between two jobs of one
  // epoch is limited twice
  auto flush = [&]() {
    for (int t = 0; t < kTaps; t++) {
      int64_t sum_i = state.acc_i[t] + block_i[t];
      int64_t sum_q = state.acc_q[t] + block_q[t];
      if (sum_i > kAccMax || sum_i < kAccMin || sum_q > kAccMax || sum_q < kAccMin) {
        state.saturated = true;
      }
      state.acc_i[t] = std::max(kAccMin, std::min(kAccMax, sum_i));
      state.acc_q[t] = std::max(kAccMin, std::min(kAccMax, sum_q));
      block_i[t] = 0;
      block_q[t] = 0;
    }
    block_open = false;
  };

  for (uint64_t s = b; s < b + kJobMax; s++) {
    // Ring word of the sample
    if (s == b || s % kWordSamples == 0) {
      if (band.word_failed(s / kWordSamples)) {
        overrun = true;
        x       = (s == b) ? b : s;
        break;
      }
    }

    const uint64_t rel  = s - b;
    const int64_t  psi  = psi_b + static_cast<int64_t>(rel * code_rate);
    const bool     held = hold != 0 && rel * code_rate < hold;

    // Period wraps and dump boundary
    if (!held) {
      if (!state.epoch_begun) {
        state.epoch_begun = true;
      } else if (static_cast<uint64_t>(psi & 0xFFFFFFFF) < code_rate &&
                 floor_mod(floor_div(psi, int64_t{1} << 32), length) == 0) {
        state.period_count++;
        state.secondary_count = (state.secondary_count + 1) % epoch_secondary_;
        const bool edge = state.secondary_count == 0;
        const bool align = cfg_.sec_align && state.secondary.on;
        if (state.period_count >= cfg_.dump_periods || (align && edge)) {
          boundary              = true;
          result.secondary_edge = edge && epoch_secondary_ > 1 && state.secondary.on;
          x        = s;
          break;
        }
      }
    }

    // Noise sequence steps on every sample of the job
    const uint32_t new_bit = ((state.noise >> 19) ^ (state.noise >> 16)) & 1u;
    state.noise            = ((state.noise << 1) | new_bit) & kNoiseMask;
    const int      noise   = new_bit ? -1 : 1;

    const uint64_t phi = phi_b + rel * carr_inc;
    if (meas.valid && meas.sample == s) {
      capture(state, meas, held ? psi_before : psi, phi);
    }

    result.samples++;
    const size_t index = static_cast<size_t>(s);
    if (held) result.held++;
    if (!held && band.blank[index]) result.blanked++;
    if (!held && !band.blank[index]) {
      const uint8_t sample = band.q2[index];
      const int     in_i   = q2_component((sample >> 3) & 1u, (sample >> 2) & 1u);
      const int     in_q   = q2_component((sample >> 1) & 1u, sample & 1u);
      int           cos_value;
      int           sin_value;
      carrier_entry(static_cast<uint32_t>(phi >> 28), &cos_value, &sin_value);
      const int u_i = in_i * cos_value + in_q * sin_value;
      const int u_q = in_q * cos_value - in_i * sin_value;

      int r_i[kTaps];
      int r_q[kTaps];
      for (int t = 0; t < 5; t++) replica(1, psi + offsets[t], &r_i[t], &r_q[t], &state.secondary);
      replica(0, psi, &r_i[kTapD], &r_q[kTapD], &state.secondary);
      r_i[kTapN] = r_i[kTapP] * noise;
      r_q[kTapN] = r_q[kTapP] * noise;

      for (int t = 0; t < kTaps; t++) {
        block_i[t] += u_i * r_i[t] + u_q * r_q[t];
        block_q[t] += u_q * r_i[t] - u_i * r_q[t];
      }
      state.sample_count++;
      block_open = true;
    }

    if (s % kBlock == kBlock - 1) flush();
  }
  if (block_open) flush();

  // Context at the end of the job
  state.carr_phase   = phi_b + (x - b) * carr_inc;
  state.code_phase   = psi_b + static_cast<int64_t>((x - b) * code_rate);
  state.deadline_miss = state.deadline_miss || job.deadline_miss;

  // Dump
  if (boundary || overrun) {
    Dump& dump         = result.dump;
    result.has_dump    = true;
    dump.chan          = job.chan;
    dump.gen           = job.gen;
    dump.part          = job.part;
    dump.epoch         = e;
    dump.mode          = state.mode;
    dump.saturated     = state.saturated;
    dump.deadline_miss = state.deadline_miss;
    dump.overrun       = overrun;
    dump.sec_on        = state.secondary.on;
    dump.sample_count  = state.sample_count & 0xFFFFFFu;
    dump.end_sample    = x;
    for (int t = 0; t < kTaps; t++) {
      dump.acc_i[t] = static_cast<int32_t>(state.acc_i[t]);
      dump.acc_q[t] = static_cast<int32_t>(state.acc_q[t]);
      state.acc_i[t] = 0;
      state.acc_q[t] = 0;
    }
    dump.meas            = state.meas;
    state.meas           = MeasCapture();
    state.saturated      = false;
    state.deadline_miss  = false;
    state.sample_count   = 0;
    state.period_count   = 0;
    state.epoch_begun    = false;
  }

  // Write-back. After an overrun the epoch fields follow the ordinary rules (no boundary),
  // which the lane section leaves open.
  result.wb.overrun          = overrun;
  result.wb.stopped          = overrun;
  result.wb.next_start       = overrun ? b : x;
  result.wb.next_epoch_start = boundary;
  result.wb.next_epoch       = boundary ? e + 1 : e;
  if (overrun) state.fresh = true;
  return result;
}

}  // namespace sn_model
