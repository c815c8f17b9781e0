// =============================================================================
// sn_model_record.cpp : tracking processor records and loops model
// =============================================================================
#include "sn_model_record.h"

#include <algorithm>
#include <cmath>

namespace sn_model {

namespace {

// -----------------------------------------------------------------------------
// Angle table, one turn = 2^32
// -----------------------------------------------------------------------------
struct AngleTable {
  uint32_t step[kCordicSteps];
  AngleTable() {
    const double turn = 4294967296.0;
    const double pi   = std::acos(-1.0);
    for (int i = 0; i < kCordicSteps; i++) {
      step[i] = static_cast<uint32_t>(std::llround(std::atan(std::ldexp(1.0, -i)) * turn / (2.0 * pi)));
    }
  }
};

const AngleTable kAngles;

int32_t wrap32(int64_t value) { return static_cast<int32_t>(static_cast<uint32_t>(value)); }

uint64_t field(uint64_t value, int low, int width) {
  const uint64_t mask = (width >= 64) ? ~uint64_t{0} : ((uint64_t{1} << width) - 1);
  return (value & mask) << low;
}

uint64_t tap_word(int32_t acc_i, int32_t acc_q) {
  return field(static_cast<uint32_t>(acc_i), 0, 32) | field(static_cast<uint32_t>(acc_q), 32, 32);
}

// -----------------------------------------------------------------------------
// Loop arithmetic helpers
// -----------------------------------------------------------------------------
constexpr int64_t kHalfLimit = 0x7FFFFFFF;

int64_t wrap_add(int64_t a, int64_t b) {
  return static_cast<int64_t>(static_cast<uint64_t>(a) + static_cast<uint64_t>(b));
}

int64_t wrap_sub(int64_t a, int64_t b) {
  return static_cast<int64_t>(static_cast<uint64_t>(a) - static_cast<uint64_t>(b));
}

int64_t h(int64_t x) { return std::min(x >> 16, kHalfLimit); }

int32_t fold32(int32_t a) {
  const int64_t wide = a;
  if (wide >= (int64_t{1} << 30)) return static_cast<int32_t>(wide - (int64_t{1} << 31));
  if (wide < -(int64_t{1} << 30)) return static_cast<int32_t>(wide + (int64_t{1} << 31));
  return a;
}

int16_t fold16(int16_t b) {
  const int32_t wide = b;
  if (wide >= (1 << 14)) return static_cast<int16_t>(wide - (1 << 15));
  if (wide < -(1 << 14)) return static_cast<int16_t>(wide + (1 << 15));
  return b;
}

// Divider of the normalized early minus late, for non-negative operands
int64_t divide(int64_t n, int64_t d) {
  if (d == 0) return 0;
  if (((n << 16) >> 31) >= d) return kHalfLimit;
  return (n << 16) / d;
}

// 64-bit rate to the 32-bit word of the update entry, rounded
int64_t round_rate(int64_t rate) {
  return static_cast<int64_t>(static_cast<uint64_t>(wrap_add(rate, int64_t{1} << 31)) >> 32);
}

}  // namespace

// -----------------------------------------------------------------------------
// CORDIC and divider
// -----------------------------------------------------------------------------
Cordic cordic_vector(int32_t x_in, int32_t y_in) {
  int32_t  x = wrap32(int64_t{x_in} * 16);
  int32_t  y = wrap32(int64_t{y_in} * 16);
  uint32_t z = 0;
  if (x < 0) {
    x = wrap32(-int64_t{x});
    y = wrap32(-int64_t{y});
    z = 0x80000000u;
  }

  for (int i = 0; i < kCordicSteps; i++) {
    const int32_t x_shift = x >> i;
    const int32_t y_shift = y >> i;
    if (y >= 0) {
      x = wrap32(int64_t{x} + y_shift);
      y = wrap32(int64_t{y} - x_shift);
      z += kAngles.step[i];
    } else {
      x = wrap32(int64_t{x} - y_shift);
      y = wrap32(int64_t{y} + x_shift);
      z -= kAngles.step[i];
    }
  }

  Cordic result;
  result.angle     = z;
  result.raw       = x;
  result.magnitude = wrap32((int64_t{x} * kCordicGain) >> 35);
  return result;
}

int32_t normalized_difference(int32_t early, int32_t late) {
  const int32_t d = wrap32(int64_t{early} - late);
  const int32_t s = wrap32(int64_t{early} + late);
  if (s == 0) return 0;

  const int64_t magnitude = (d < 0) ? -int64_t{d} : int64_t{d};
  int64_t       quotient;
  if (((magnitude << 16) >> 31) >= int64_t{s}) {
    quotient = 0x7FFFFFFF;
  } else {
    const int64_t numerator = magnitude << 16;
    quotient                = numerator / s;
    if (numerator % s != 0 && s < 0) quotient -= 1;
  }
  const bool differ = (d < 0) != (s < 0);
  return wrap32(differ ? -quotient : quotient);
}

// -----------------------------------------------------------------------------
// Record words
// -----------------------------------------------------------------------------
void form_record(const Dump& dump, const RecordContext& context, uint64_t words[kRecordWords]) {
  for (int w = 0; w < kRecordWords; w++) words[w] = 0;

  // Header and dump fields
  words[0] = field(kRecordDump, 0, 4) | field(dump.chan, 8, 7) | field(dump.part, 15, 1) |
             field(dump.gen, 16, 8) | field(context.lane, 24, 2) | field(dump.mode, 26, 1) |
             field(dump.saturated, 27, 1) | field(dump.deadline_miss, 28, 1) |
             field(dump.overrun, 29, 1) | field(context.update_null, 30, 1) |
             field(dump.sec_on, 31, 1) | field(dump.epoch, 32, 32);
  words[1] = field(dump.end_sample, 0, 48) | field(dump.meas.seq, 48, 16);
  words[2] = field(dump.sample_count, 0, 24) | field(dump.meas.valid, 24, 1) |
             field(dump.meas.valid && dump.meas.code_chip == kChipMask, 25, 1) |
             field(dump.meas.code_chip, 32, 20);

  // Taps and measurement capture
  for (int t = 0; t < kTaps; t++) words[3 + t] = tap_word(dump.acc_i[t], dump.acc_q[t]);
  words[10] = field(dump.meas.code_epoch, 0, 32) | field(dump.meas.code_frac, 32, 32);
  words[11] = field(dump.meas.carr_cycles, 0, 32) | field(dump.meas.carr_frac, 32, 32);

  // Powers
  const int64_t ip = dump.acc_i[kTapP];
  const int64_t qp = dump.acc_q[kTapP];
  const int64_t in = dump.acc_i[kTapN];
  const int64_t qn = dump.acc_q[kTapN];
  words[12]        = static_cast<uint64_t>(ip * ip + qp * qp);
  words[13]        = static_cast<uint64_t>(in * in + qn * qn);

  // Phase, prompt magnitude and early minus late
  const Cordic prompt = cordic_vector(dump.acc_i[kTapP], dump.acc_q[kTapP]);
  const Cordic early  = cordic_vector(dump.acc_i[kTapE], dump.acc_q[kTapE]);
  const Cordic late   = cordic_vector(dump.acc_i[kTapL], dump.acc_q[kTapL]);
  words[14] = field(prompt.angle, 0, 32) | field(static_cast<uint32_t>(prompt.magnitude), 32, 32);
  words[15] = field(static_cast<uint32_t>(normalized_difference(early.magnitude, late.magnitude)),
                    0, 32);
}

// -----------------------------------------------------------------------------
// Settings
// -----------------------------------------------------------------------------
LoopSettings decode_loop_settings(const uint32_t* w) {
  LoopSettings s;
  s.carr_seed  = w[1];
  s.code_seed  = w[3];
  s.costas     = w[8] & 1u;
  s.fll        = (w[8] >> 1) & 1u;
  s.boc        = (w[8] >> 2) & 1u;
  s.sec_length = (w[8] >> 8) & 0x7Fu;
  s.avg_shift  = (w[8] >> 16) & 0xFu;
  s.boc_window = (w[8] >> 24) & 0xFFu;
  if (s.boc_window == 0) s.boc_window = 1;
  s.aid_ratio  = static_cast<int32_t>(w[9]);
  s.c1         = static_cast<uint16_t>(w[10]);
  s.c2         = static_cast<uint16_t>(w[10] >> 16);
  s.c3         = static_cast<uint16_t>(w[11]);
  s.f1         = static_cast<uint16_t>(w[11] >> 16);
  s.f2         = static_cast<uint16_t>(w[12]);
  s.k1         = static_cast<uint16_t>(w[12] >> 16);
  s.k2         = static_cast<uint16_t>(w[13]);
  s.phase_thr  = w[13] >> 16;
  s.snr_thr    = w[14] & 0xFFFFu;
  s.boc_thr    = w[14] >> 16;
  s.snr_scale  = w[15] & 0xFFFFu;

  // Secondary chips of the pilot generator, 12 words per generator from word 16
  const uint32_t pilot_gen = (w[0] >> 8) & 3u;
  const uint32_t* sec      = w + 16 + 12 * pilot_gen + 8;
  for (int i = 0; i < kSecondaryMax; i++) s.sec_bits[i] = (sec[i / 32] >> (i % 32)) & 1u;
  return s;
}

int64_t gain_product(uint16_t gain, int64_t error) {
  const int64_t mantissa = gain & 0x7FF;
  const int     exponent = gain >> 11;
  return static_cast<int64_t>(static_cast<uint64_t>(mantissa * error) << exponent);
}

// -----------------------------------------------------------------------------
// One dump
// -----------------------------------------------------------------------------
LoopOutcome run_loop(LoopState& st, const LoopSettings& cfg, const Dump& dump) {
  LoopOutcome out;
  out.update.valid   = true;
  out.update.is_null = true;
  out.update.epoch   = dump.epoch;
  out.update.gen     = dump.gen;

  if (!dump.mode) {
    st.valid = false;
    st.epoch = dump.epoch;
    st.gen   = dump.gen;
    return out;
  }
  out.closed = true;

  // Discriminator terms
  const int64_t  ip  = dump.acc_i[kTapP];
  const int64_t  qp  = dump.acc_q[kTapP];
  const int64_t  pp  = ip * ip + qp * qp;
  const int64_t  pn  = int64_t{dump.acc_i[kTapN]} * dump.acc_i[kTapN] +
                      int64_t{dump.acc_q[kTapN]} * dump.acc_q[kTapN];
  const int64_t  dp  = ip * ip - qp * qp;
  const int64_t  pve = int64_t{dump.acc_i[kTapVE]} * dump.acc_i[kTapVE] +
                       int64_t{dump.acc_q[kTapVE]} * dump.acc_q[kTapVE];
  const int64_t  pvl = int64_t{dump.acc_i[kTapVL]} * dump.acc_i[kTapVL] +
                       int64_t{dump.acc_q[kTapVL]} * dump.acc_q[kTapVL];
  const int32_t  theta = static_cast<int32_t>(cordic_vector(dump.acc_i[kTapP], dump.acc_q[kTapP]).angle);
  const int32_t  d     = normalized_difference(cordic_vector(dump.acc_i[kTapE], dump.acc_q[kTapE]).magnitude,
                                               cordic_vector(dump.acc_i[kTapL], dump.acc_q[kTapL]).magnitude);

  // 1 continuity
  const bool continued = st.valid && st.gen == dump.gen && st.epoch == dump.epoch - 1u &&
                         dump.epoch != 0;
  if (!continued) {
    const uint32_t kept_sign = st.sign;
    st            = LoopState();
    st.sign       = kept_sign;
    st.W          = static_cast<int64_t>(static_cast<uint64_t>(static_cast<int64_t>(static_cast<int32_t>(cfg.carr_seed))) << 32);
    st.A          = 0;
    st.V          = static_cast<int64_t>(uint64_t{cfg.code_seed} << 32);
    st.PD         = dp;
    st.PP         = pp;
    st.PN         = pn;
    st.lock_count = 15;
    st.code_lock  = true;
    out.init      = true;
  } else {
    // 2 averages
    const int s = static_cast<int>(cfg.avg_shift);
    st.PD = wrap_add(st.PD, wrap_sub(dp, st.PD) >> s);
    st.PP = wrap_add(st.PP, wrap_sub(pp, st.PP) >> s);
    st.PN = wrap_add(st.PN, wrap_sub(pn, st.PN) >> s);
  }

  // 3 phase lock
  out.phase_lock = (st.PD >> 16) > ((h(st.PP) * static_cast<int64_t>(cfg.phase_thr)) >> 16);

  // 4 SNR
  const int64_t n     = h(std::max<int64_t>(wrap_sub(st.PP, st.PN), 0));
  const int64_t u     = divide(n, h(st.PN));
  const int64_t g     = cfg.snr_scale ? int64_t{cfg.snr_scale} : (int64_t{1} << 14);
  out.snr             = static_cast<uint32_t>(std::min((u * g) >> 14, kHalfLimit));

  // 5 code lock
  if ((out.snr >> 8) >= cfg.snr_thr) {
    st.lock_count = std::min<uint32_t>(st.lock_count + 1, 15);
  } else if (st.lock_count > 0) {
    st.lock_count--;
  }
  if (st.lock_count == 0) st.code_lock = false;
  out.code_lock = st.code_lock;

  int16_t angle16 = static_cast<int16_t>(static_cast<uint32_t>(theta) >> 16);
  if (st.code_lock) {
    // 6 secondary sync
    const bool     b     = ip < 0;
    const uint32_t m     = cfg.sec_length;
    const uint32_t j     = st.sec_index;
    const bool     synced_before = st.sec_sync;
    auto           bit   = [&](uint32_t i) -> bool { return i < kSecondaryMax && cfg.sec_bits[i]; };
    // Once the lane wipes the secondary code, the index stops and a sync
    // still missing is found from a sign that holds for m dumps
    if (m >= 2 && dump.sec_on && continued && !st.sec_sync) {
      if (b == st.sign) {
        st.sec_count++;
        if (st.sec_count >= m) {
          st.sec_sync = true;
          st.sec_pol  = b;
        }
      } else {
        st.sec_count = 0;
      }
    }
    if (m >= 2 && !dump.sec_on) {
      uint32_t skip = 0;
      if (continued && !st.sec_sync) {
        const bool t = bit(j) != bit((j + m - 1) % m);
        const bool o = b != st.sign;
        if (j == 0 || o == t) {
          st.sec_count++;
          if (st.sec_count >= m) {
            st.sec_sync = true;
            st.sec_pol  = b != bit(j);
          }
        } else {
          st.sec_count = 0;
          skip         = 1;
        }
      }
      st.sec_index = (j + 1 + skip) % m;
    }
    st.sign       = b;
    out.sec_index = j;
    out.sec_sync  = st.sec_sync;

    // Switch request, repeated until a dump arrives with the code wiped
    const bool sec_set = m >= 2 && st.sec_sync && !dump.sec_on;
    out.update.sec_set   = sec_set;
    out.update.sec_index = sec_set ? (j + 2) % m : 0;

    // 7 carrier discriminator
    const bool     pure = !cfg.costas && (m < 2 || st.sec_sync);
    const bool     chip = dump.sec_on ? false : bit(j);
    const bool     w    = pure && m >= 2 && (chip != st.sec_pol);
    const uint32_t a    = static_cast<uint32_t>(theta) + (w ? 0x80000000u : 0u);
    const int32_t  e    = pure ? static_cast<int32_t>(a) : fold32(theta);
    const int16_t  e16  = static_cast<int16_t>(e >> 16);
    out.e16             = e16;
    out.pll             = pure;
    angle16             = static_cast<int16_t>(a >> 16);

    // 8 FLL discriminator
    int16_t fe16 = 0;
    if (cfg.fll && continued) {
      const int16_t v    = static_cast<int16_t>(static_cast<uint16_t>(angle16 - st.theta16));
      const bool    quad = !cfg.costas && (m < 2 || synced_before || dump.sec_on);
      fe16               = quad ? v : fold16(v);
    }
    out.fe16 = fe16;

    // 9 carrier filter
    const bool    apply_fll = cfg.fll && continued && !out.phase_lock;
    const int64_t fa        = apply_fll ? fe16 : 0;
    const int64_t ep        = e16;
    out.fll                 = apply_fll;
    st.A = wrap_add(st.A, wrap_add(gain_product(cfg.c3, ep), gain_product(cfg.f2, fa)));
    st.W = wrap_add(wrap_add(st.W, st.A), wrap_add(gain_product(cfg.c2, ep), gain_product(cfg.f1, fa)));
    const int64_t r         = wrap_add(st.W, gain_product(cfg.c1, ep));
    const uint32_t carr_rate = static_cast<uint32_t>(round_rate(r));

    // 10 code filter
    st.V = wrap_sub(st.V, gain_product(cfg.k2, d));
    const int64_t aid = int64_t{static_cast<int32_t>(carr_rate - cfg.carr_seed)} * cfg.aid_ratio;
    const int64_t rc  = wrap_add(wrap_sub(st.V, gain_product(cfg.k1, d)), aid);
    const int32_t q   = static_cast<int32_t>(static_cast<uint32_t>(round_rate(rc)));
    const uint32_t code_rate = q > 0 ? static_cast<uint32_t>(q) : 0u;

    // 11 BOC ambiguity check
    int32_t jump = 0;
    if (cfg.boc) {
      if (st.holdoff) {
        st.holdoff   = false;
        out.boc_skip = true;
      } else {
        st.Sve = static_cast<uint32_t>(st.Sve + static_cast<uint32_t>(pve >> 24));
        st.Svl = static_cast<uint32_t>(st.Svl + static_cast<uint32_t>(pvl >> 24));
        st.Sp  = static_cast<uint32_t>(st.Sp + static_cast<uint32_t>(pp >> 24));
        st.boc_count++;
        if (st.boc_count >= cfg.boc_window) {
          const uint64_t limit = (uint64_t{st.Sp} * cfg.boc_thr) >> 8;
          if (st.Sve > limit) {
            jump = -8;
          } else if (st.Svl > limit) {
            jump = 8;
          }
          st.Sve = st.Svl = st.Sp = 0;
          st.boc_count = 0;
          st.holdoff   = jump != 0;
        }
      }
    }

    out.update.is_null         = false;
    out.update.carr_rate       = carr_rate;
    out.update.code_rate       = code_rate;
    out.update.jump_sixteenths = jump;
  }

  // 12 write-back
  st.valid   = true;
  st.epoch   = dump.epoch;
  st.gen     = dump.gen;
  st.theta16 = angle16;
  return out;
}

// -----------------------------------------------------------------------------
// Record words
// -----------------------------------------------------------------------------
void form_loop_record(const Dump& dump, uint32_t lane, const LoopOutcome& outcome,
                      uint64_t words[kRecordWords]) {
  RecordContext context;
  context.lane        = lane;
  context.update_null = outcome.update.is_null;
  form_record(dump, context, words);
  if (!outcome.closed) return;

  const Update& u = outcome.update;
  words[12] = uint64_t{u.is_null ? 0u : u.carr_rate} | (uint64_t{u.is_null ? 0u : u.code_rate} << 32);
  words[13] = uint64_t{outcome.snr} |
              (uint64_t{static_cast<uint32_t>(u.is_null ? 0 : u.jump_sixteenths) & 0x1FFu} << 32) |
              (uint64_t{outcome.phase_lock} << 48) | (uint64_t{outcome.code_lock} << 49) |
              (uint64_t{outcome.pll} << 50) | (uint64_t{outcome.fll} << 51) |
              (uint64_t{outcome.sec_sync} << 52) | (uint64_t{outcome.init} << 53) |
              (uint64_t{outcome.boc_skip} << 54) | (uint64_t{outcome.sec_index & 0x7Fu} << 55) |
              (uint64_t{u.is_null ? false : u.sec_set} << 62);
  words[15] = (words[15] & 0xFFFFFFFFull) | (uint64_t{static_cast<uint16_t>(outcome.e16)} << 32) |
              (uint64_t{static_cast<uint16_t>(outcome.fe16)} << 48);
}

}  // namespace sn_model
