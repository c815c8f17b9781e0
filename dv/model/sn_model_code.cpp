// =============================================================================
// sn_model_code.cpp : code engine reference model
// =============================================================================
#include "sn_model_code.h"

#include <stdexcept>

namespace sn_model {

// -----------------------------------------------------------------------------
// Configuration decode
// -----------------------------------------------------------------------------
CodeConfig decode_code_config(const uint32_t* words) {
  CodeConfig cfg;
  cfg.interleave = (words[kCodeCfgFirst] >> 31) & 1u;
  for (int g = 0; g < kGenerators; g++) {
    const uint32_t* w   = words + kCodeCfgFirst + kGenWords * g;
    GenConfig&      gen = cfg.gen[g];
    gen.mode       = w[0] & 3u;
    gen.sec_length = (w[0] >> 8) & 0x7Fu;
    gen.period     = w[1] & kChipMask;
    gen.taps_a     = w[2] & kLfsrMask;
    gen.start_a    = w[3] & kLfsrMask;
    gen.taps_b     = w[4] & kLfsrMask;
    gen.start_b    = w[5] & kLfsrMask;
    gen.restart_a  = w[6] & kChipMask;
    gen.restart_b  = w[7] & kChipMask;
    gen.base       = w[2] & 0x1FFFu;
    for (int k = 0; k < kSecondaryMax; k++) {
      gen.sec_bits[k] = (w[8 + k / 32] >> (k % 32)) & 1u;
    }
  }
  return cfg;
}

// -----------------------------------------------------------------------------
// Code SRAMs
// -----------------------------------------------------------------------------
void CodeSram::resize(uint32_t words) {
  ram_[0].assign(words, 0);
  ram_[1].assign(words, 0);
}

void CodeSram::write(int pilot, uint32_t addr, uint64_t data) {
  if (addr >= ram_[pilot & 1].size()) throw std::out_of_range("code SRAM write address");
  ram_[pilot & 1][addr] = data;
}

uint64_t CodeSram::read(int pilot, uint32_t addr) const {
  if (addr >= ram_[pilot & 1].size()) return 0;
  return ram_[pilot & 1][addr];
}

// -----------------------------------------------------------------------------
// Serial generator model
// -----------------------------------------------------------------------------
uint32_t galois_step(uint32_t state, uint32_t taps) {
  return (state >> 1) ^ ((state & 1u) ? taps : 0u);
}

PrimaryCode::PrimaryCode(const GenConfig& cfg, int generator, const CodeSram& sram) {
  primary_.resize(cfg.period);

  // One period of the serial model, from chip 0 with both registers at start
  uint32_t a = cfg.start_a;
  uint32_t b = cfg.start_b;
  for (uint32_t c = 0; c < cfg.period; c++) {
    if (c != 0) {
      a = galois_step(a, cfg.taps_a);
      b = galois_step(b, cfg.taps_b);
      if (cfg.restart_a != 0 && c == cfg.restart_a) a = cfg.start_a;
      if (cfg.restart_b != 0 && c == cfg.restart_b) b = cfg.start_b;
    }
    if (cfg.mode == kModeLfsr) {
      primary_[c] = static_cast<uint8_t>((a ^ b) & 1u);
    } else {
      const uint64_t word = sram.read(generator & 1, cfg.base + c / kWordChips);
      primary_[c]         = static_cast<uint8_t>((word >> (c % kWordChips)) & 1u);
    }
  }
}

namespace {

using PrimaryKey = std::tuple<uint32_t, uint32_t, uint32_t, uint32_t, uint32_t, uint32_t,
                              uint32_t, uint32_t>;

// Long codes (CL) take a moment to build, so LFSR periods are shared by configuration.
// Memory codes are rebuilt every time because the host may rewrite the SRAM.
std::shared_ptr<PrimaryCode> primary_code(const GenConfig& cfg, int generator,
                                          const CodeSram& sram) {
  static std::map<PrimaryKey, std::shared_ptr<PrimaryCode>> cache;
  if (cfg.mode != kModeLfsr) return std::make_shared<PrimaryCode>(cfg, generator, sram);
  PrimaryKey key{cfg.period,  cfg.taps_a,    cfg.start_a,  cfg.taps_b,
                 cfg.start_b, cfg.restart_a, cfg.restart_b, 0};
  auto hit = cache.find(key);
  if (hit == cache.end()) {
    hit = cache.emplace(key, std::make_shared<PrimaryCode>(cfg, generator, sram)).first;
  }
  return hit->second;
}

int64_t floor_mod(int64_t n, int64_t m) { return ((n % m) + m) % m; }

}  // namespace

GenSequence::GenSequence(const GenConfig& cfg, int generator, const CodeSram& sram)
    : active_(cfg.mode == kModeLfsr || cfg.mode == kModeMemory),
      period_(cfg.period),
      secondary_(cfg.secondary()),
      sec_(cfg.sec_bits, cfg.sec_bits + kSecondaryMax) {
  if (period_ == 0) active_ = false;
  if (active_) primary_ = primary_code(cfg, generator, sram);
}

int GenSequence::bit(int64_t n, bool on, int64_t offset) const {
  if (!active_) return 0;
  const int64_t c      = floor_mod(n, period_);
  const int64_t period = (n - c) / period_;
  const int     sec    = on ? sec_[floor_mod(period + offset, secondary_)] : 0;
  return primary_->chip(static_cast<uint32_t>(c)) ^ sec;
}

int64_t GenSequence::period_of(int64_t n) const {
  if (!active_) return 0;
  return (n - floor_mod(n, period_)) / period_;
}

bool GenSequence::primary_start(int64_t n) const {
  return active_ && floor_mod(n, period_) == 0;
}

bool GenSequence::secondary_start(int64_t n, int64_t offset) const {
  return active_ && floor_mod(n, period_) == 0 && floor_mod(period_of(n) + offset, secondary_) == 0;
}

// -----------------------------------------------------------------------------
// Channel code model with CM/CL interleave
// -----------------------------------------------------------------------------
CodeModel::CodeModel(const uint32_t* cfg_words, const CodeSram& sram)
    : cfg_(decode_code_config(cfg_words)) {
  for (int g = 0; g < kGenerators; g++) {
    seq_.push_back(std::make_shared<GenSequence>(cfg_.gen[g], g, sram));
  }
}

int CodeModel::window_bit(int generator, int64_t lane_chip, bool* zero, bool* primary_start,
                          bool* secondary_start, const SecondaryPhase* phase) const {
  const GenSequence& seq = *seq_[generator];
  int64_t            own = lane_chip;
  bool               is_zero = false;
  if (cfg_.interleave && generator < 2) {
    const int64_t slot = ((lane_chip % 2) + 2) % 2;
    own     = (lane_chip - slot) / 2;
    is_zero = (slot != generator);
  }
  if (zero) *zero = is_zero;
  if (!seq.active()) {
    if (primary_start) *primary_start = false;
    if (secondary_start) *secondary_start = false;
    return 0;
  }
  if (is_zero) {
    // Flags of a zero slot belong to the code that owns it
    const GenSequence& other  = *seq_[generator ^ 1];
    const int64_t      shift  = phase ? phase->offset[generator ^ 1] : 0;
    if (primary_start) *primary_start = other.active() && other.primary_start(own);
    if (secondary_start) *secondary_start = other.active() && other.secondary_start(own, shift);
    return 0;
  }
  const int64_t shift = phase ? phase->offset[generator] : 0;
  if (primary_start) *primary_start = seq.primary_start(own);
  if (secondary_start) *secondary_start = seq.secondary_start(own, shift);
  return seq.bit(own, phase ? phase->on : true, shift);
}

int64_t CodeModel::period_of(int generator, int64_t lane_chip) const {
  int64_t own = lane_chip;
  if (cfg_.interleave && generator < 2) own = (lane_chip - floor_mod(lane_chip, 2)) / 2;
  return seq_[generator]->period_of(own);
}

int CodeModel::value(int generator, int64_t lane_chip, const SecondaryPhase* phase) const {
  bool zero = false;
  if (!seq_[generator]->active()) return 0;
  const int b = window_bit(generator, lane_chip, &zero, nullptr, nullptr, phase);
  if (zero) return 0;
  return b ? -1 : 1;
}

// Both interleaved generators count in combined chips, so either one doubles as epoch generator
uint64_t CodeModel::lane_period(int generator) const {
  const uint64_t p = cfg_.gen[generator].period;
  return (cfg_.interleave && generator < 2) ? 2 * p : p;
}

}  // namespace sn_model
