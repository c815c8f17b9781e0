// =============================================================================
// sn_model_record.h : dump record formation reference model
// =============================================================================
#ifndef SN_MODEL_RECORD_H
#define SN_MODEL_RECORD_H

#include <cstdint>

#include "sn_model_lane.h"

namespace sn_model {

constexpr int      kRecordWords  = 16;
constexpr uint32_t kRecordDump   = 1;
constexpr int      kCordicSteps  = 24;
constexpr int64_t  kCordicGain   = 1304065748;

struct Cordic {
  uint32_t angle     = 0;
  int32_t  raw       = 0;
  int32_t  magnitude = 0;
};

// Vectoring CORDIC of (X, Y) with the gain correction of the record words
Cordic cordic_vector(int32_t x_in, int32_t y_in);

// Normalized early minus late with 16 fraction bits
int32_t normalized_difference(int32_t early, int32_t late);

struct RecordContext {
  uint32_t lane        = 0;
  bool     update_null = true;
};

// The 16 words of the dump record that the tracking processor writes for a dump
void form_record(const Dump& dump, const RecordContext& context, uint64_t words[kRecordWords]);

}  // namespace sn_model

#endif
