// =============================================================================
// sn_model_record.cpp : dump record formation reference model
// =============================================================================
#include "sn_model_record.h"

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
             field(dump.epoch, 32, 32);
  words[1] = field(dump.end_sample, 0, 48) | field(dump.meas.seq, 48, 16);
  words[2] = field(dump.sample_count, 0, 24) | field(dump.meas.valid, 24, 1) |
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

}  // namespace sn_model
