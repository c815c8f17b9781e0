// =============================================================================
// sn_model_code.h : code engine reference model
// =============================================================================
#ifndef SN_MODEL_CODE_H
#define SN_MODEL_CODE_H

#include <cstdint>
#include <map>
#include <memory>
#include <tuple>
#include <vector>

namespace sn_model {

// -----------------------------------------------------------------------------
// Geometry
// -----------------------------------------------------------------------------
constexpr int      kGenerators   = 4;
constexpr int      kCfgWords     = 64;
constexpr int      kCodeCfgFirst = 16;
constexpr int      kGenWords     = 12;
constexpr int      kSecondaryMax = 100;
constexpr int      kWordChips    = 64;
constexpr uint32_t kLfsrMask     = (1u << 27) - 1;
constexpr uint32_t kChipMask     = (1u << 20) - 1;

enum CodeMode : uint32_t { kModeOff = 0, kModeLfsr = 1, kModeMemory = 2, kModeReserved = 3 };

// -----------------------------------------------------------------------------
// Decoded configuration
// -----------------------------------------------------------------------------
struct GenConfig {
  uint32_t mode       = kModeOff;
  uint32_t sec_length = 0;
  uint32_t period     = 0;
  uint32_t taps_a     = 0;
  uint32_t start_a    = 0;
  uint32_t taps_b     = 0;
  uint32_t start_b    = 0;
  uint32_t restart_a  = 0;
  uint32_t restart_b  = 0;
  uint32_t base       = 0;
  uint8_t  sec_bits[kSecondaryMax] = {};

  // Secondary length with 0 taken as 1
  uint32_t secondary() const { return sec_length == 0 ? 1 : sec_length; }
};

struct CodeConfig {
  bool      interleave = false;
  GenConfig gen[kGenerators];
};

CodeConfig decode_code_config(const uint32_t* words);

// -----------------------------------------------------------------------------
// Code SRAMs as the host loaded them
// -----------------------------------------------------------------------------
class CodeSram {
 public:
  explicit CodeSram(uint32_t words = 0) { resize(words); }
  void     resize(uint32_t words);
  void     write(int pilot, uint32_t addr, uint64_t data);
  uint64_t read(int pilot, uint32_t addr) const;
  uint32_t words() const { return static_cast<uint32_t>(ram_[0].size()); }

 private:
  std::vector<uint64_t> ram_[2];
};

// -----------------------------------------------------------------------------
// One generator's primary period, built by the serial model
// -----------------------------------------------------------------------------
class PrimaryCode {
 public:
  PrimaryCode(const GenConfig& cfg, int generator, const CodeSram& sram);
  uint8_t  chip(uint32_t c) const { return primary_[c]; }
  uint32_t period() const { return static_cast<uint32_t>(primary_.size()); }

 private:
  std::vector<uint8_t> primary_;
};

// Secondary code state of a channel: held or on, and each generator's index offset
struct SecondaryPhase {
  bool    on                   = true;
  int64_t offset[kGenerators]  = {};
};

// Generator sequence: primary XOR secondary over the generator's own chips. The secondary
// index of period p is (p + offset) mod S, and a held code contributes chip 0.
class GenSequence {
 public:
  GenSequence(const GenConfig& cfg, int generator, const CodeSram& sram);

  int     bit(int64_t n, bool on = true, int64_t offset = 0) const;
  bool    primary_start(int64_t n) const;
  bool    secondary_start(int64_t n, int64_t offset = 0) const;
  bool    active() const { return active_; }
  int64_t period_of(int64_t n) const;

 private:
  bool                         active_;
  int64_t                      period_;
  int64_t                      secondary_;
  std::shared_ptr<PrimaryCode> primary_;
  std::vector<uint8_t>         sec_;
};

uint32_t galois_step(uint32_t state, uint32_t taps);

// -----------------------------------------------------------------------------
// A channel's four generators in lane chips
// -----------------------------------------------------------------------------
class CodeModel {
 public:
  CodeModel(const uint32_t* cfg_words, const CodeSram& sram);

  // Chip value in lane chip i: +1 for bit 0, -1 for bit 1, 0 for a zero slot or an idle generator
  int  value(int generator, int64_t lane_chip, const SecondaryPhase* phase = nullptr) const;
  // Chip bit and flags as the engine presents them in a window
  int  window_bit(int generator, int64_t lane_chip, bool* zero, bool* primary_start,
                  bool* secondary_start, const SecondaryPhase* phase = nullptr) const;
  // Primary period of a generator's own code that holds lane chip i
  int64_t period_of(int generator, int64_t lane_chip) const;
  const CodeConfig& config() const { return cfg_; }
  // Primary length and secondary length of a generator in lane chips
  uint64_t lane_period(int generator) const;
  uint32_t secondary(int generator) const { return cfg_.gen[generator].secondary(); }

 private:
  CodeConfig                                  cfg_;
  std::vector<std::shared_ptr<GenSequence>>   seq_;
};

}  // namespace sn_model

#endif
