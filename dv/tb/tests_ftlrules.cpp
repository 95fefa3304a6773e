#include <cinttypes>
#include <memory>
#include <set>

#include "tests.h"

namespace sx {
namespace {

constexpr uint32_t kEventProtocol = 6;
constexpr uint32_t kEventEarlyCompletion = 9;
constexpr uint32_t kRefusedSram = 0x7800'0000;  // SRAM buffers of refused requests
constexpr uint32_t kRefusedSramBytes = 0x0010'0000;

// SETUP
bool start(Env& env, int queues, uint32_t size) {
  env.reset();
  if (!env.enable()) return false;
  for (int q = 1; q <= queues; ++q) {
    uint32_t vector = uint32_t(q) % uint32_t(env.build.vectors);
    if (!env.create_cq(uint16_t(q), size, vector) || !env.create_sq(uint16_t(q), size, uint16_t(q))) {
      TB_ERROR("queue pair %d could not be created", q);
      return false;
    }
  }
  return true;
}

bool settle(Env& env) {
  if (!env.wait_idle(400'000)) return false;
  env.run(200);
  return env.check_interrupts();
}

uint32_t fw_read32(Env& env, uint32_t addr) {
  bool got = false;
  uint32_t value = 0;
  env.fw->lite.read(addr, [&](uint32_t data, uint32_t) {
    value = data;
    got = true;
  });
  env.run_until([&] { return got; }, 10000, "a firmware register read");
  return value;
}

// REFUSED REQUESTS
// Requests with a protocol error, each answered 4 with event 6 {tag, slot} and no SRAM access.
struct Refusals {
  struct Request {
    uint32_t slot = 0;
    const char* why = "";
    bool answered = false;
    FtlDone done;
  };
  std::vector<std::shared_ptr<Request>> requests;

  void send(Env& env, uint32_t slot, uint32_t length, const char* why) {
    auto request = std::make_shared<Request>();
    request->slot = slot;
    request->why = why;
    FtlXfer xfer;
    xfer.slot = slot;
    xfer.to_host = env.rng.chance(0.5);
    xfer.sram_addr = kRefusedSram + uint32_t(env.rng.range(0, 255)) * 512;
    xfer.offset = env.rng.range(0, 7) * 512;
    xfer.length = length;
    env.ftl->raw_transfer(xfer, [request](const FtlDone& done, uint64_t) {
      request->done = done;
      request->answered = true;
    });
    requests.push_back(request);
  }

  bool all_answered() const {
    for (const auto& request : requests)
      if (!request->answered) return false;
    return true;
  }
};

void check_refused_sram(Env& env) {
  const Pins& pins = env.pins;
  const std::tuple<const char*, bool, uint64_t> sram[] = {
      {"read", pins.sram.ar_valid && pins.sram.ar_ready, pins.sram.ar.addr},
      {"write", pins.sram.aw_valid && pins.sram.aw_ready, pins.sram.aw.addr}};
  for (const auto& request : sram)
    if (std::get<1>(request) && std::get<2>(request) >= kRefusedSram &&
        std::get<2>(request) < kRefusedSram + kRefusedSramBytes)
      TB_ERROR("SRAM %s at 0x%llx for a request answered with a protocol error", std::get<0>(request),
               (unsigned long long)std::get<2>(request));
}

// TESTS

// An FTL that settles its ready and valid signals from the FTL outputs of the same cycle (Env::settle_ftl), and
// that flips every FTL input once more in each cycle to look for a same-cycle path. The traffic holds completions
// at the gate, and requests with protocol errors make answers of status 4 and event 6 leave among them.
bool test_ftl_same_cycle(Env& env, const Args&) {
  env.ftl->same_cycle = true;
  if (!start(env, 2, 32)) return false;
  uint64_t held_total = 0;
  size_t refused_total = 0;
  Refusals* storm = nullptr;
  double storm_rate = 0;
  env.on_cycle = [&] {
    check_refused_sram(env);
    if (storm && env.rng.chance(storm_rate)) {
      uint32_t slot = uint32_t(env.rng.range(0, uint64_t(env.build.slots - 1)));
      storm->send(env, slot, 0, "length 0 among the traffic");
    }
  };

  // Rounds 4 and 5 add requests of length 0 for any slot at random times, and take answers of status 4 at once.
  // Round 4 sends more than firmware reads, so the event queue overflows.
  for (int round = 0; round < 6; ++round) {
    env.ftl->wait_after_early = round % 2 == 1 && round < 4;
    env.ftl->answers_wait_for_cpl = round / 2 == 1 || round == 5;
    env.ftl->protocol_answer_wait = round < 4 ? 200 : 0;
    if (!env.wait_idle(200000)) return false;
    size_t events = env.fw->events.size();
    Refusals refusals;
    if (round >= 4) storm = &refusals;
    storm_rate = round == 4 ? 1.0 / 12 : 1.0 / 40;

    // A slot nobody owns on an idle controller
    refusals.send(env, uint32_t(env.rng.range(0, uint64_t(env.build.slots - 1))), 512, "idle slot");

    SlowData slow;
    slow.latency = 1200;
    std::set<uint32_t> early;
    for (uint16_t sqid : {1, 2}) {
      for (int i = 0; i < 6; ++i) {
        bool read = env.rng.chance(0.5);
        uint32_t nlb = env.rng.chance(0.3) ? 63 : 7;
        RefModel::Command& cmd =
            env.post_rw(sqid, read ? op::kRead : op::kWrite, 1, env.rng.range(0, 1u << 19), nlb, 0);
        if (i % 3 != 2) {
          early.insert(RefModel::key(sqid, cmd.cid));
          slow.add(cmd);
        }
      }
    }
    slow_data(env, slow);
    env.ftl->config.chunk_min = 4096;
    env.ftl->config.chunk_max = 16384;
    env.ftl->early_completion = [&](const RefModel::Command& command) {
      return early.count(RefModel::key(command.sqid, command.cid)) ? int64_t(env.rng.range(0, 5)) : int64_t(-1);
    };

    // A request of length 0 for some owned slots, and one for the slot of each completion taken with a request
    // open. That slot is owned by nobody until its CQE frees it, which waits for the held data.
    std::set<uint32_t> held_slots;
    env.ftl->on_command = [&](uint64_t) {
      if (env.rng.chance(0.4)) refusals.send(env, env.ftl->last_cmd_slot, 0, "length 0, owned slot");
    };
    env.ftl->on_completion_sent = [&](uint64_t) {
      uint32_t key = env.ftl->last_cpl_key;
      RefModel::Command* command = env.ref->find(uint16_t(key >> 16), uint16_t(key));
      if (!command || !early.count(key) || !env.ftl->open_after_completion(command->slot)) return;
      held_slots.insert(command->slot);
      refusals.send(env, command->slot, uint32_t(env.rng.range(1, 8)) * 512, "slot of a held completion");
    };
    // Completions wait until seven early ones can go back to back, and then meet three answers of status 4 that
    // wait for them.
    env.ftl->hold_completions = true;
    env.driver->ring(1);
    env.driver->ring(2);
    bool ok = env.run_until([&] { return env.ftl->early_ready() >= 7; }, 50000, "seven early completions");
    if (ok) {
      for (int i = 0; i < 3; ++i)
        refusals.send(env, env.ftl->last_cmd_slot, 0, "length 0, before a burst of completions");
      ok = env.run_until([&] { return env.pins.done_valid && env.pins.done.status == kXferProtocol; }, 5000,
                         "an answer of status 4");
    }
    env.ftl->hold_completions = false;
    ok = ok && env.run_until([&] { return env.ref->commands.empty() && refusals.all_answered(); }, 200000,
                            "every command and refused request of the round");
    storm = nullptr;
    env.ftl->on_command = nullptr;
    env.ftl->on_completion_sent = nullptr;
    env.ftl->early_completion = nullptr;
    normal_data(env);

    // Every refused request has its event, and only held completions and refusals make events.
    env.run(3000);
    std::multiset<uint32_t> want;
    for (const auto& request : refusals.requests) {
      if (!request->answered) continue;
      if (request->done.status != kXferProtocol)
        TB_ERROR("round %d: request for slot %u (%s) answered %u, expected 4", round, request->slot, request->why,
                 request->done.status);
      want.insert((request->done.tag & 0xff) << 8 | (request->slot & 0xff));
    }
    for (size_t i = events; i < env.fw->events.size(); ++i) {
      const FwEvent& event = env.fw->events[i];
      if (event.code == kEventProtocol && want.count(event.info)) {
        want.erase(want.find(event.info));
        continue;
      }
      if (event.code == kEventEarlyCompletion && held_slots.count(event.info & 0xff)) continue;
      TB_ERROR("round %d: firmware event %u on queue %u with information 0x%x", round, event.code, event.qid,
               event.info);
    }
    // An event that finds the queue full is dropped and counted, so a missing one is a fault only without the count.
    bool lost = fw_read32(env, fwreg::kEventLost) & 1;
    if (!lost)
      for (uint32_t info : want)
        TB_ERROR("round %d: no event 6 with information 0x%04x (tag %u, slot %u)", round, info, info >> 8, info & 0xff);
    std::printf("ftl_same_cycle round %d: %zu refused requests, %zu completions held, %zu events 6 missing%s\n", round,
                refusals.requests.size(), held_slots.size(), want.size(), lost ? " with FW_EVENT_LOST set" : "");
    held_total += held_slots.size();
    refused_total += refusals.requests.size();
    if (!ok || Report::get().errors > 30) return false;
  }
  env.ftl->wait_after_early = false;
  env.ftl->answers_wait_for_cpl = false;
  std::printf("ftl_same_cycle: %" PRIu64 " cycles settled, %" PRIu64 " with an answer of status 4 offered, %" PRIu64
              " of them beside a completion, %" PRIu64 " such answers taken just after two held completions in a row, "
              "%" PRIu64 " settling passes that changed an input, %zu refused requests, %" PRIu64
              " completions held\n",
              env.same_cycle_settled, env.same_cycle_protocol_answers, env.same_cycle_protocol_with_cpl,
              env.ftl->protocol_after_held_pair, env.same_cycle_changes, refused_total, held_total);
  if (!env.same_cycle_protocol_with_cpl) TB_ERROR("no answer of status 4 was offered beside a completion");
  if (!env.ftl->protocol_after_held_pair)
    TB_ERROR("no answer of status 4 was taken in the cycle after two held completions in a row");
  if (!held_total) TB_ERROR("no completion was taken with a request of its slot open");
  bool ok = settle(env);
  env.on_cycle = nullptr;
  return ok;
}

// Completions held at the gate while firmware reads no events. Events that find the queue full are dropped and
// counted, and the completion stream keeps moving, so every command completes.
bool test_cpl_events_unread(Env& env, const Args&) {
  if (!start(env, 2, 32)) return false;
  for (int round = 0; round < 2; ++round) {
    if (!env.wait_idle(200000)) return false;
    env.fw->hold_events = true;
    size_t events = env.fw->events.size();
    Refusals refusals;
    for (int i = 0; i < 10; ++i) refusals.send(env, env.ftl->last_cmd_slot, 0, "length 0");
    SlowData slow;
    slow.latency = 600;
    std::set<uint32_t> early;
    for (uint16_t sqid : {1, 2}) {
      for (int i = 0; i < 8; ++i) {
        RefModel::Command& cmd =
            env.post_rw(sqid, env.rng.chance(0.5) ? op::kRead : op::kWrite, 1, env.rng.range(0, 1u << 19), 7, 0);
        if (i % 2 == 0 || round == 1) {
          early.insert(RefModel::key(sqid, cmd.cid));
          slow.add(cmd);
        }
      }
    }
    slow_data(env, slow);
    env.ftl->config.chunk_min = env.ftl->config.chunk_max = 4096;
    env.ftl->early_completion = [&](const RefModel::Command& command) {
      return early.count(RefModel::key(command.sqid, command.cid)) ? int64_t(env.rng.range(0, 3)) : int64_t(-1);
    };
    std::set<uint32_t> held_slots;
    env.ftl->on_completion_sent = [&](uint64_t) {
      uint32_t key = env.ftl->last_cpl_key;
      RefModel::Command* command = env.ref->find(uint16_t(key >> 16), uint16_t(key));
      if (command && early.count(key) && env.ftl->open_after_completion(command->slot))
        held_slots.insert(command->slot);
    };
    env.driver->ring(1);
    env.driver->ring(2);
    bool ok = env.run_until([&] { return env.ref->commands.empty() && refusals.all_answered(); }, 100000,
                            "every command while firmware reads no events");
    if (!ok) TB_ERROR("round %d: FTL holds %s", round, env.ftl->describe().c_str());
    env.ftl->early_completion = nullptr;
    env.ftl->on_completion_sent = nullptr;
    normal_data(env);

    // At least 10 events of code 6 and one of code 9 for every held completion went to an 8-entry queue.
    size_t made = refusals.requests.size() + held_slots.size();
    if (env.fw->events.size() != events) TB_ERROR("round %d: events taken while firmware held them", round);
    bool lost = fw_read32(env, fwreg::kEventLost) & 1;
    env.fw->hold_events = false;
    env.run(3000);
    size_t read = env.fw->events.size() - events;
    std::printf("cpl_events_unread round %d: %zu events made, %zu read afterwards, FW_EVENT_LOST %d, %zu completions "
                "held, %s\n",
                round, made, read, lost, held_slots.size(), ok ? "every command completed" : "commands left");
    if (!lost) TB_ERROR("round %d: FW_EVENT_LOST clear after %zu events into 8 entries", round, made);
    if (read > 8) TB_ERROR("round %d: %zu events read from an 8-entry queue", round, read);
    if (held_slots.empty()) TB_ERROR("round %d: no completion was taken with a request of its slot open", round);
    if (!ok) return false;
  }
  return settle(env);
}

}  // namespace

const std::vector<TestEntry>& ftl_rule_tests() {
  static const std::vector<TestEntry> list = {
      {"ftl_same_cycle", test_ftl_same_cycle, 1'500'000},
      {"cpl_events_unread", test_cpl_events_unread, 600'000},
  };
  return list;
}

}  // namespace sx
