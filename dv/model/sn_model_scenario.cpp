// =============================================================================
// sn_model_scenario.cpp : cluster scenario and per-channel model state
// =============================================================================
#include "sn_model_scenario.h"

#include <fstream>
#include <sstream>

namespace sn_model {

namespace {

bool read_bytes(const std::string& path, std::vector<uint8_t>* data) {
  std::ifstream file(path, std::ios::binary);
  if (!file) return false;
  data->assign(std::istreambuf_iterator<char>(file), std::istreambuf_iterator<char>());
  return true;
}

std::string directory_of(const std::string& path) {
  const size_t slash = path.find_last_of('/');
  return slash == std::string::npos ? std::string(".") : path.substr(0, slash);
}

}  // namespace

// -----------------------------------------------------------------------------
// Scenario file
// -----------------------------------------------------------------------------
std::string Scenario::load(const std::string& path) {
  std::ifstream file(path);
  if (!file) return "cannot open " + path;
  const std::string dir = directory_of(path);
  std::string       line;
  int               number = 0;

  while (std::getline(file, line)) {
    number++;
    if (line.empty() || line[0] == '#') continue;
    std::istringstream in(line);
    std::string        key;
    in >> key;
    const std::string where = path + ":" + std::to_string(number);

    if (key == "code_words") {
      in >> code_words;
      sram.resize(code_words);
      split_data  = code_words / 2;
      split_pilot = code_words / 2;
    } else if (key == "split") {
      in >> split_data >> split_pilot;
    } else if (key == "band") {
      uint32_t    b;
      std::string q2_file;
      std::string blank_file;
      uint64_t    write_index;
      in >> b >> q2_file >> blank_file >> write_index;
      if (b >= 4) return where + ": band index";
      if (bands.size() <= b) bands.resize(b + 1);
      Band& band = bands[b];
      if (!read_bytes(dir + "/" + q2_file, &band.q2)) return where + ": cannot read " + q2_file;
      if (blank_file == "-") {
        band.blank.assign(band.q2.size(), 0);
      } else if (!read_bytes(dir + "/" + blank_file, &band.blank)) {
        return where + ": cannot read " + blank_file;
      }
      band.write_index = write_index;
      if (band.blank.size() != band.q2.size() || band.q2.size() < write_index) {
        return where + ": sample file shorter than the write index";
      }
    } else if (key == "overrun") {
      uint32_t b;
      uint64_t word;
      in >> b >> word;
      if (b >= bands.size()) return where + ": overrun before its band";
      bands[b].overrun.insert(word);
    } else if (key == "code") {
      CodeLoad load;
      in >> load.pilot >> load.addr >> std::hex >> load.data >> std::dec;
      if (load.addr >= code_words) return where + ": code address beyond code_words";
      sram.write(static_cast<int>(load.pilot), load.addr, load.data);
      code_loads.push_back(load);
    } else if (key == "chan") {
      ChannelPlan plan;
      int         deadline_zero;
      in >> plan.chan >> plan.lane >> plan.band >> plan.part >> plan.start >> plan.dumps >>
          deadline_zero;
      plan.deadline_zero = deadline_zero != 0;
      channels.push_back(plan);
    } else if (key == "cfg") {
      uint32_t chan;
      uint32_t word;
      uint32_t value;
      in >> chan >> word >> std::hex >> value >> std::dec;
      ChannelPlan* plan = nullptr;
      for (auto& c : channels) {
        if (c.chan == chan) plan = &c;
      }
      if (!plan || word >= kCfgWords) return where + ": cfg for an unknown channel or word";
      plan->cfg[word] = value;
    } else if (key == "cmd") {
      uint32_t chan;
      Command  cmd;
      int      flags[8];
      in >> chan >> cmd.epoch;
      for (int& f : flags) in >> f;
      in >> cmd.carr_rate >> cmd.code_rate >> cmd.carr_phase >> cmd.jump_sixteenths >>
          cmd.slew_samples;
      cmd.valid          = true;
      cmd.set_carr_rate  = flags[0];
      cmd.set_code_rate  = flags[1];
      cmd.set_carr_phase = flags[2];
      cmd.set_mode       = flags[3];
      cmd.jump           = flags[4];
      cmd.slew           = flags[5];
      cmd.stop           = flags[6];
      cmd.mode           = flags[7];
      commands[{chan, cmd.epoch}] = cmd;
    } else if (key == "update") {
      uint32_t chan;
      Update   update;
      in >> chan >> update.epoch >> update.carr_rate >> update.code_rate >>
          update.jump_sixteenths;
      update.valid   = true;
      update.is_null = false;
      updates[{chan, update.epoch}] = update;
    } else if (key == "update_sec") {
      uint32_t chan;
      Update   update;
      in >> chan >> update.epoch >> update.carr_rate >> update.code_rate >>
          update.jump_sixteenths >> update.sec_index;
      update.valid   = true;
      update.is_null = false;
      update.sec_set = true;
      updates[{chan, update.epoch}] = update;
    } else if (key == "meas") {
      MeasPlan plan = {};
      in >> plan.seq >> plan.sample[0] >> plan.sample[1] >> plan.sample[2] >> plan.sample[3];
      meas.push_back(plan);
    } else {
      return where + ": unknown line '" + key + "'";
    }
    if (in.fail()) return where + ": cannot parse '" + line + "'";
  }
  if (channels.empty()) return path + ": no channels";
  return "";
}

const ChannelPlan* Scenario::channel(uint32_t chan) const {
  for (const auto& c : channels) {
    if (c.chan == chan) return &c;
  }
  return nullptr;
}

Command Scenario::command(uint32_t chan, uint32_t epoch) const {
  auto hit = commands.find({chan, epoch});
  return hit == commands.end() ? Command() : hit->second;
}

Update Scenario::update_for(uint32_t chan, uint32_t epoch, uint32_t gen) const {
  const uint32_t entry = epoch - 2;
  auto           hit   = updates.find({chan, entry});
  Update         update;
  if (hit != updates.end()) update = hit->second;
  update.valid = true;
  update.epoch = entry;
  update.gen   = gen;
  return update;
}

// -----------------------------------------------------------------------------
// Running model
// -----------------------------------------------------------------------------
JobResult ClusterModel::run(const Job& job, const Command& cmd, const Update& update,
                            const MeasEpoch& meas) {
  Entry& entry = entries_[job.chan];
  if (!entry.lane) {
    const ChannelPlan* plan = scenario_->channel(job.chan);
    entry.lane.reset(new LaneModel(plan->cfg, scenario_->sram));
  }
  return entry.lane->run_job(entry.state, job, cmd, update, meas, scenario_->bands[job.band]);
}

void ClusterModel::restart(uint32_t chan) { entries_.erase(chan); }

}  // namespace sn_model
