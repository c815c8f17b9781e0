// =============================================================================
// sn_model_record.h : tracking processor records and loops model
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

// -----------------------------------------------------------------------------
// Settings from configuration words 1, 3, 8 to 14 and the pilot secondary code
// -----------------------------------------------------------------------------
struct LoopSettings {
  uint32_t carr_seed  = 0;
  uint32_t code_seed  = 0;
  bool     costas     = false;
  bool     fll        = false;
  bool     boc        = false;
  uint32_t sec_length = 0;
  uint32_t avg_shift  = 0;
  uint32_t boc_window = 1;
  int32_t  aid_ratio  = 0;
  uint16_t c1 = 0, c2 = 0, c3 = 0;
  uint16_t f1 = 0, f2 = 0;
  uint16_t k1 = 0, k2 = 0;
  uint32_t phase_thr  = 0;
  uint32_t snr_thr    = 0;
  uint32_t boc_thr    = 0;
  uint32_t snr_scale  = 0;
  uint8_t  sec_bits[kSecondaryMax] = {};
};

LoopSettings decode_loop_settings(const uint32_t* cfg_words);

// -----------------------------------------------------------------------------
// Loop state, loop bank words 7 to 15
// -----------------------------------------------------------------------------
struct LoopState {
  bool     valid      = false;
  uint32_t epoch      = 0;
  uint32_t gen        = 0;
  int16_t  theta16    = 0;
  int64_t  W = 0, A = 0, V = 0;
  int64_t  PD = 0, PP = 0, PN = 0;
  uint32_t Sve = 0, Svl = 0, Sp = 0;
  uint32_t boc_count  = 0;
  bool     holdoff    = false;
  uint32_t lock_count = 0;
  bool     code_lock  = false;
  uint32_t sec_index  = 0;
  uint32_t sec_count  = 0;
  bool     sec_sync   = false;
  bool     sec_pol    = false;
  bool     sign       = false;
};

// What one dump leaves for its update entry and record
struct LoopOutcome {
  bool     closed     = false;
  Update   update;
  uint32_t snr        = 0;
  bool     phase_lock = false;
  bool     code_lock  = false;
  bool     pll        = false;
  bool     fll        = false;
  bool     sec_sync   = false;
  bool     init       = false;
  bool     boc_skip   = false;
  uint32_t sec_index  = 0;
  int16_t  e16        = 0;
  int16_t  fe16       = 0;
};

// The processing of one dump that passed the fetch check
LoopOutcome run_loop(LoopState& state, const LoopSettings& settings, const Dump& dump);

// Record of a dump with the loop results in words 12, 13 and 15
void form_loop_record(const Dump& dump, uint32_t lane, const LoopOutcome& outcome,
                      uint64_t words[kRecordWords]);

// Gain in coefficient format times a signed error
int64_t gain_product(uint16_t gain, int64_t error);

}  // namespace sn_model

#endif
