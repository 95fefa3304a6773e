#pragma once

#include <deque>
#include <functional>
#include <map>
#include <set>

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
const std::vector<TestEntry>& fw_ack_tests();     // tests_fwack.cpp
const std::vector<TestEntry>& msix_drain_tests(); // tests_msix_drain.cpp
const std::vector<TestEntry>& abort_rule_tests();  // tests_abort_rules.cpp
const std::vector<TestEntry>& sriov_tests();       // tests_sriov.cpp
const std::vector<TestEntry>& function_tests();    // tests_functions.cpp
const std::vector<TestEntry>& review_fn_tests();   // tests_review_fn.cpp
const std::vector<TestEntry>& fn_limit_tests();    // tests_fn_limits.cpp
const std::vector<TestEntry>& admin_drain_tests();  // tests_admin_drain.cpp
const std::vector<TestEntry>& exact_access_tests(); // tests_exact_access.cpp
const std::vector<TestEntry>& head_retire_tests(); // tests_head_retire.cpp

// SHARED HELPERS (tests_common.cpp)
// Queue pairs 1 to `queues` of `size` entries, each CQ on vector q modulo the vector count.
bool create_pairs(Env& env, int queues, uint32_t size);
// Reset, enable, and create_pairs.
bool start(Env& env, int queues, uint32_t size);
// Every I/O command done, with admin commands left parked.
bool wait_io(Env& env, uint64_t limit = 300'000);
// Waits for an idle controller, then 200 cycles more, and checks the interrupt state.
bool settle(Env& env, uint64_t limit = 2'000'000);
uint32_t fw_read32(Env& env, uint32_t addr);  // waits for the response
// Events of `code` after `from` that the client build merged into earlier ones (FW_EVENT_COUNT), whose own
// information is therefore not seen. Zero on the boot build.
uint64_t merged_events(Env& env, size_t from, uint32_t code, uint32_t fn = 0);
// With firmware not polling, three Get Features rung at once must leave exactly the two mailbox entries of c
// waiting, and each must complete with success once it polls again. One entry more would mean room given back
// twice, one fewer room that never came back.
bool mailbox_room_exact(Env& env, Controller& c, const char* what);

// SQE reads on the host port. A fetch tag is held from the AR handshake until 2 cycles after the last beat of its
// read. Reads of one ID return in order.
struct SqeRetire {
  uint32_t open = 0;                                   // requested, last beat not yet
  std::map<uint32_t, std::deque<int64_t>> sq;          // SQ of each read on the bus, by ID in AR order
  std::deque<uint64_t> releases;                       // cycles in which tags of returned reads come back

  void requested(uint32_t id, int64_t sqid);
  void returned(uint32_t id, uint64_t cycle);
  uint32_t held(uint64_t cycle) const;                 // tags held in this cycle
};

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

// Hooks SlowData into the host memory and FTL models, and takes them off again.
void slow_data(Env& env, SlowData& slow);
void normal_data(Env& env);

// Posts six reads and writes on each of SQs 1 and 2 without ringing. Those whose index on their SQ passes `pick`
// go into `early` and complete 0 to 5 cycles after their last request, with their data held open for 1200 cycles.
void early_traffic(Env& env, SlowData& slow, std::set<uint32_t>& early, const std::function<bool(int)>& pick);

}  // namespace sx
