// =============================================================================
// sn_model_scenario.h : cluster scenario and per-channel model state
// =============================================================================
#ifndef SN_MODEL_SCENARIO_H
#define SN_MODEL_SCENARIO_H

#include <cstdint>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "sn_model_lane.h"

namespace sn_model {

struct ChannelPlan {
  uint32_t chan          = 0;
  uint32_t lane          = 0;
  uint32_t band          = 0;
  uint32_t part          = 0;
  uint64_t start         = 0;
  uint32_t dumps         = 0;     // dumps to collect before the channel is left idle
  bool     deadline_zero = false; // every job carries deadline 0
  uint32_t cfg[kCfgWords] = {};
};

struct CodeLoad {
  uint32_t pilot;
  uint32_t addr;
  uint64_t data;
};

struct MeasPlan {
  uint32_t seq;
  uint64_t sample[4];
};

// -----------------------------------------------------------------------------
// Scenario file: bands, code SRAM image, channels, commands, updates
// -----------------------------------------------------------------------------
class Scenario {
 public:
  // Returns an empty string on success, otherwise the reason
  std::string load(const std::string& path);

  std::vector<Band>          bands;
  std::vector<ChannelPlan>   channels;
  std::vector<CodeLoad>      code_loads;
  std::vector<MeasPlan>      meas;
  std::map<std::pair<uint32_t, uint32_t>, Command> commands;   // (chan, epoch)
  std::map<std::pair<uint32_t, uint32_t>, Update>  updates;    // (chan, entry epoch)
  uint32_t                   code_words  = 0;
  uint32_t                   split_data  = 0;
  uint32_t                   split_pilot = 0;
  CodeSram                   sram;

  const ChannelPlan* channel(uint32_t chan) const;
  Command            command(uint32_t chan, uint32_t epoch) const;
  // Update entry delivered with a job that starts epoch e (the entry of e - 2)
  Update             update_for(uint32_t chan, uint32_t epoch, uint32_t gen) const;
};

// -----------------------------------------------------------------------------
// Running model of every channel in a scenario
// -----------------------------------------------------------------------------
class ClusterModel {
 public:
  explicit ClusterModel(Scenario* scenario) : scenario_(scenario) {}

  JobResult run(const Job& job, const Command& cmd, const Update& update, const MeasEpoch& meas);
  void      restart(uint32_t chan);

 private:
  struct Entry {
    std::unique_ptr<LaneModel> lane;
    ChannelState               state;
  };
  Scenario*                 scenario_;
  std::map<uint32_t, Entry> entries_;
};

}  // namespace sn_model

#endif
