// =============================================================================
// sn_model_lane.h : correlator lane reference model
// =============================================================================
#ifndef SN_MODEL_LANE_H
#define SN_MODEL_LANE_H

#include <cstdint>
#include <memory>
#include <set>
#include <vector>

#include "sn_model_code.h"

namespace sn_model {

// -----------------------------------------------------------------------------
// Geometry
// -----------------------------------------------------------------------------
constexpr int      kTaps        = 7;
constexpr int      kBlock       = 16;
constexpr int      kJobMax      = 2048;
constexpr int      kWordSamples = 128;
constexpr int64_t  kAccMax      = (1 << 23) - 1;
constexpr int64_t  kAccMin      = -(1 << 23);
constexpr uint32_t kNoiseMask   = (1u << 20) - 1;
constexpr uint32_t kPeriodsMask = (1u << 12) - 1;

enum Tap { kTapVE = 0, kTapE, kTapP, kTapL, kTapVL, kTapD, kTapN };
enum Modulation { kModBpsk = 0, kModBoc11, kModCbocData, kModCbocPilot, kModAltboc };

// -----------------------------------------------------------------------------
// Ring contents of one band
// -----------------------------------------------------------------------------
struct Band {
  std::vector<uint8_t> q2;        // sn_q2_sample_t per sample, bits 3:0
  std::vector<uint8_t> blank;     // blank flag per sample
  std::set<uint64_t>   overrun;   // words answered with overrun
  uint64_t             write_index = 0;

  // Overrun or error flag of a ring word as the ring stand-in answers it
  bool word_failed(uint64_t word) const;
};

// -----------------------------------------------------------------------------
// Lane configuration words 0..15
// -----------------------------------------------------------------------------
struct LaneConfig {
  uint32_t pilot_mod;
  uint32_t data_mod;
  uint32_t pilot_gen;
  uint32_t data_gen;
  uint32_t epoch_gen;
  bool     sec_align;
  bool     sec_wait;
  uint32_t carr_rate;
  uint32_t carr_phase;
  uint32_t code_rate;
  uint32_t code_phase;
  uint32_t early_offset;
  uint32_t very_offset;
  uint32_t dump_periods;
  uint32_t noise_seed;
};

LaneConfig decode_lane_config(const uint32_t* words);

// -----------------------------------------------------------------------------
// Transactions
// -----------------------------------------------------------------------------
struct Command {
  bool     valid          = false;
  uint32_t epoch          = 0;
  bool     set_carr_rate  = false;
  bool     set_code_rate  = false;
  bool     set_carr_phase = false;
  bool     set_mode       = false;
  bool     jump           = false;
  bool     slew           = false;
  bool     stop           = false;
  bool     mode           = false;
  uint32_t carr_rate      = 0;
  uint32_t code_rate      = 0;
  uint32_t carr_phase     = 0;
  int32_t  jump_sixteenths = 0;
  uint32_t slew_samples   = 0;
};

struct Update {
  bool     valid           = false;
  bool     is_null         = true;
  uint32_t epoch           = 0;
  uint32_t gen             = 0;
  uint32_t carr_rate       = 0;
  uint32_t code_rate       = 0;
  int32_t  jump_sixteenths = 0;
  bool     sec_set         = false;
  uint32_t sec_index       = 0;
};

struct Job {
  uint32_t chan          = 0;
  uint32_t gen           = 0;
  uint32_t part          = 0;
  uint32_t band          = 0;
  uint64_t start         = 0;
  bool     epoch_start   = false;
  uint32_t epoch         = 0;
  bool     deadline_miss = false;
};

struct MeasEpoch {
  bool     valid  = false;
  uint32_t seq    = 0;
  uint64_t sample = 0;   // sample index of the channel's band
};

struct MeasCapture {
  bool     valid       = false;
  uint32_t seq         = 0;
  uint32_t code_epoch  = 0;
  uint32_t code_chip   = 0;
  uint32_t code_frac   = 0;
  uint32_t carr_cycles = 0;
  uint32_t carr_frac   = 0;
};

struct Dump {
  uint32_t    chan          = 0;
  uint32_t    gen           = 0;
  uint32_t    part          = 0;
  uint32_t    epoch         = 0;
  bool        mode          = false;
  bool        saturated     = false;
  bool        deadline_miss = false;
  bool        overrun       = false;
  bool        sec_on        = true;
  uint32_t    sample_count  = 0;
  uint64_t    end_sample    = 0;
  int32_t     acc_i[kTaps]  = {};
  int32_t     acc_q[kTaps]  = {};
  MeasCapture meas;
};

struct WriteBack {
  uint32_t chan             = 0;
  uint32_t gen              = 0;
  uint64_t next_start       = 0;
  bool     next_epoch_start = false;
  uint32_t next_epoch       = 0;
  bool     overrun          = false;
  bool     stopped          = false;
};

// -----------------------------------------------------------------------------
// Channel context as the model keeps it
// -----------------------------------------------------------------------------
struct ChannelState {
  bool        fresh          = true;
  uint64_t    carr_phase     = 0;     // cycles in 63:32, fraction in 31:0
  uint32_t    carr_rate      = 0;     // signed
  uint32_t    code_rate      = 0;
  int64_t     code_phase     = 0;     // Psi, chips with 32 fraction bits
  bool        mode           = false;
  bool        prepared       = false;
  bool        epoch_begun    = false; // a sample of the epoch was not held
  uint32_t    period_count   = 0;
  uint32_t    secondary_count = 0;
  SecondaryPhase secondary;           // held or on, and the index offsets of a switch
  uint32_t    noise          = 1;
  int64_t     acc_i[kTaps]   = {};
  int64_t     acc_q[kTaps]   = {};
  bool        saturated      = false;
  bool        deadline_miss  = false;
  uint32_t    sample_count   = 0;
  MeasCapture meas;
  bool        slew_seen_valid = false;  // epoch published when the slew job ran
  uint32_t    slew_seen_seq   = 0;
};

struct JobResult {
  WriteBack wb;
  bool      has_dump = false;
  Dump      dump;
  uint32_t  samples  = 0;   // samples of the job, held or blanked included
  int32_t   jump     = 0;   // jump applied at the epoch start, sixteenths of a chip
  uint32_t  held     = 0;   // samples held by a backward jump
  uint32_t  blanked  = 0;   // samples masked by blank flags
  bool      slewed   = false;
  bool      secondary_edge = false;   // the dump boundary is also an edge of a secondary code
  bool      sec_loaded     = false;   // the epoch start loaded the secondary indices
};

// -----------------------------------------------------------------------------
// Lane model of one channel
// -----------------------------------------------------------------------------
class LaneModel {
 public:
  LaneModel(const uint32_t* cfg_words, const CodeSram& sram);

  JobResult run_job(ChannelState& state, const Job& job, const Command& cmd,
                    const Update& update, const MeasEpoch& meas, const Band& band) const;

  const LaneConfig& config() const { return cfg_; }
  const CodeModel&  code() const { return code_; }

  // Word 6 as a later restore carries it, after a command that made a staged value visible
  void set_dump_periods(uint32_t word);

  // Complex replica of one tap at tap phase y (chips with 32 fraction bits)
  void replica(int tap_kind_pilot, int64_t y, int* r_i, int* r_q,
               const SecondaryPhase* phase = nullptr) const;

 private:
  void fresh_start(ChannelState& state) const;
  void load_secondary(ChannelState& state, uint32_t index) const;
  void capture_no_phase(ChannelState& state, uint32_t seq, uint32_t count) const;
  void capture(ChannelState& state, const MeasEpoch& meas, int64_t code_phase,
               uint64_t carr_phase) const;

  LaneConfig cfg_;
  CodeModel  code_;
  uint64_t   epoch_length_;   // L, lane chips per epoch period
  uint32_t   epoch_secondary_;
};

// Carrier table and 2-bit sample helpers
int  q2_component(uint32_t sign, uint32_t mag);
void carrier_entry(uint32_t j, int* cos_value, int* sin_value);

}  // namespace sn_model

#endif
