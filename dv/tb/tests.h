#pragma once

#include <map>

#include "env.h"

namespace sx {

struct Args {
  uint64_t count = 0;  // commands, 0 for the test's default
};

struct TestEntry {
  const char* name;
  bool (*run)(Env&, const Args&);
  uint64_t max_cycles;
};

const std::vector<TestEntry>& tests();
const std::vector<TestEntry>& reset_tests();  // tests_reset.cpp
const std::vector<TestEntry>& feature_tests();
const std::vector<TestEntry>& storm_tests();  // tests_storm.cpp
const std::vector<TestEntry>& ownership_tests();  // tests_ownership.cpp
const std::vector<TestEntry>& ftl_rule_tests();   // tests_ftlrules.cpp

// Keeps the transfers of the listed commands open without holding up anyone else's: from `latency` cycles after a
// command's first request is taken, its host data reads (data from the host) and its data SRAM reads (data to the
// host) may answer. Host B responses come in order on the one write ID, so holding one would hold every later
// write's.
struct SlowData {
  struct Held {
    std::vector<HostSeg> regions;
    std::vector<std::pair<uint64_t, uint64_t>> sram;  // buffers of its requests to the host
    uint64_t release = 0;
  };
  std::map<uint32_t, Held> commands;
  uint64_t latency = 0;

  void add(const RefModel::Command& cmd) { commands[RefModel::key(cmd.sqid, cmd.cid)].regions = cmd.pred.map; }
  void request(Env& env, const FtlXfer& xfer, uint64_t cycle);
};

// Hooks SlowData into the host memory and FTL models, and takes them off again (tests_ownership.cpp).
void slow_data(Env& env, SlowData& slow);
void normal_data(Env& env);

}  // namespace sx
