#include <algorithm>
#include <cinttypes>
#include <set>

#include "tests.h"

namespace sx {
namespace {

constexpr uint32_t kEventEarlyCompletion = 9;
const Status kInternalError = generic(0x06);

// Waits for event 9 naming `slot` among the events after `from`. On the client build an event 9 that merged
// into a waiting one leaves only its count, so a merge count among them stands for it.
bool expect_event(Env& env, size_t from, uint32_t slot, uint64_t limit, const char* what) {
  auto seen = [&] {
    for (size_t i = from; i < env.fw->events.size(); ++i)
      if (env.fw->events[i].code == kEventEarlyCompletion && (env.fw->events[i].info & 0xff) == slot) return true;
    return merged_events(env, from, kEventEarlyCompletion) > 0;
  };
  uint64_t until = env.cycle + limit;
  while (!seen() && env.cycle < until) env.step();
  if (seen()) return true;
  std::string list;
  for (size_t i = from; i < env.fw->events.size(); ++i) {
    char event[48];
    std::snprintf(event, sizeof event, " %u/q%u/0x%x", env.fw->events[i].code, env.fw->events[i].qid,
                  env.fw->events[i].info);
    list += event;
  }
  TB_ERROR("%s: no event %u for slot %u, events seen:%s", what, kEventEarlyCompletion, slot,
           list.empty() ? " none" : list.c_str());
  return false;
}

// One command whose completion the FTL sends while a transfer request of it is open.
struct EarlyCase {
  bool to_host = true;
  bool large = false;    // 128 KiB over a PRP list, else 4 KiB at PRP1
  int64_t delay = 0;     // cycles after the last request is taken, 0 for the next cycle
  enum Variant { kOk, kFtlStatus, kHostError } variant = kOk;
};

const char* variant_name(EarlyCase::Variant variant) {
  return variant == EarlyCase::kOk ? "OK" : variant == EarlyCase::kFtlStatus ? "FTL status 0x06" : "host error";
}

// The completion goes out `delay` cycles after the last request is taken, with the data held open for a few
// thousand cycles. Flushes on SQ 2 must post their CQEs while the command's CQE waits, when the data comes from
// the host. A held data SRAM read may stall the host write path of a correct design, so for data to the host the
// count is only printed.
bool early_round(Env& env, const EarlyCase& c, int round) {
  if (!env.run_until([&] { return env.mem->idle() && env.ftl->idle(); }, 50000, "a quiet host bus")) return false;
  uint32_t nlb = c.large ? 255 : 7;
  uint32_t list_offset = uint32_t(env.rng.range(0, 400)) * 8;
  RefModel::Command& cmd =
      env.post_rw(1, c.to_host ? op::kRead : op::kWrite, 1, env.rng.range(0, (1u << 20) - 256), nlb, 0, list_offset);
  uint16_t cid = cmd.cid;
  uint32_t key = RefModel::key(1, cid);
  SlowData slow;
  slow.add(cmd);
  slow.latency = env.rng.range(2500, 3000);
  slow_data(env, slow);
  env.ftl->config.chunk_min = env.ftl->config.chunk_max = c.large ? 32768 : 4096;
  env.ftl->early_completion = [key, &c](const RefModel::Command& command) {
    return RefModel::key(command.sqid, command.cid) == key ? c.delay : int64_t(-1);
  };
  env.ftl->status_hook = [key, &c](const RefModel::Command& command) {
    bool mine = RefModel::key(command.sqid, command.cid) == key;
    return mine && c.variant == EarlyCase::kFtlStatus ? kInternalError : generic(sc::kSuccess);
  };
  if (c.variant == EarlyCase::kHostError) {
    if (c.to_host) {
      env.inject_write_error_for = key;
      env.inject_last_burst_only = true;
    } else {
      env.inject_read = Env::ReadFault::kData;
      env.inject_read_for = key;
    }
  }

  uint64_t last_request = 0, completed = 0, cqe_cycle = 0;
  uint32_t slot = 0, open_at_completion = 0, open_at_cqe = 0, other_cqes = 0;
  env.ftl->on_request = [&](const FtlXfer& xfer, uint64_t cycle) {
    slow.request(env, xfer, cycle);
    RefModel::Command* command = env.ref->find(1, cid);
    if (command && command->slot == xfer.slot) last_request = cycle;
  };
  env.ftl->on_completion_sent = [&](uint64_t cycle) {
    if (env.ftl->last_cpl_key != key) return;
    completed = cycle;
    if (RefModel::Command* command = env.ref->find(1, cid)) slot = command->slot;
    open_at_completion = env.ftl->open_after_completion(slot);
  };
  env.on_cqe = [&](uint16_t cqid, uint32_t, const Cqe& cqe, uint64_t cycle) {
    if (cqid == 2 && completed && !cqe_cycle) other_cqes++;
    if (cqid != 1 || cqe.cid != cid) return;
    cqe_cycle = cycle;
    open_at_cqe = env.ftl->open_after_completion(slot);
  };
  size_t events = env.fw->events.size();
  env.driver->ring(1);

  bool ok = env.run_until([&] { return completed != 0; }, 100000, "the early FTL completion");
  if (ok) {
    for (int i = 0; i < 2; ++i) env.driver->post(2, make_io(op::kFlush, env.driver->next_cid(2), 1, 0, 0, 0, 0));
    env.driver->ring(2);
    Status want = c.variant == EarlyCase::kHostError   ? generic(sc::kDataXferError)
                  : c.variant == EarlyCase::kFtlStatus ? kInternalError
                                                       : generic(sc::kSuccess);
    Cqe cqe;
    ok = env.wait_cqe(1, cid, 100000, &cqe);
    if (ok && !cqe.status.same_code(want))
      TB_ERROR("round %d: status sct %u sc 0x%02x, expected sct %u sc 0x%02x", round, cqe.status.sct, cqe.status.sc,
               want.sct, want.sc);
    if (ok) expect_event(env, events, slot, 5000, "early completion");
  }
  std::printf("cpl_open_xfer round %d: %s of %s, %s, completion %" PRIu64 " cycles after the last request with %u "
              "open, CQE %" PRIu64 " cycles after the completion with %u open, %u CQEs of CQ 2 in between\n",
              round, c.to_host ? "read" : "write", c.large ? "128 KiB" : "4 KiB", variant_name(c.variant),
              completed ? completed - last_request : 0, open_at_completion, cqe_cycle ? cqe_cycle - completed : 0, open_at_cqe,
              other_cqes);
  if (ok && !open_at_completion)
    TB_ERROR("round %d: every request had been answered when the completion was taken, so the case did not happen",
             round);
  if (ok && open_at_cqe)
    TB_ERROR("round %d: the CQE of SQ 1 CID %u was written with %u of its transfer requests open", round, cid,
             open_at_cqe);
  if (ok && !other_cqes && !c.to_host)
    TB_ERROR("round %d: no CQE of CQ 2 was written while the CQE of SQ 1 waited", round);
  for (size_t i = events; i < env.fw->events.size(); ++i)
    if (env.fw->events[i].code != kEventEarlyCompletion || (env.fw->events[i].info & 0xff) != slot)
      TB_ERROR("round %d: firmware event %u on queue %u with information 0x%x", round, env.fw->events[i].code,
               env.fw->events[i].qid, env.fw->events[i].info);

  if (ok) ok = env.wait_idle(100000);
  normal_data(env);
  env.ftl->early_completion = nullptr;
  env.ftl->status_hook = nullptr;
  env.ftl->on_completion_sent = nullptr;
  env.on_cqe = nullptr;
  return ok;
}

// TESTS

// A completion taken while a transfer request of its slot is open: its CQE waits for the answer, firmware gets
// event 9 with the slot, and other CQs keep posting.
bool test_cpl_open_xfer(Env& env, const Args&) {
  if (!start(env, 2, 16)) return false;
  env.ftl->config.shuffle = true;
  std::vector<EarlyCase> cases;
  for (bool to_host : {true, false})
    for (bool large : {true, false})
      for (int64_t delay : {0, 1, 5, 200}) cases.push_back({to_host, large, delay, EarlyCase::kOk});
  cases.push_back({true, false, 0, EarlyCase::kFtlStatus});
  cases.push_back({false, true, 5, EarlyCase::kFtlStatus});
  cases.push_back({true, true, 1, EarlyCase::kHostError});
  cases.push_back({false, false, 200, EarlyCase::kHostError});
  int round = 0;
  for (const EarlyCase& c : cases) {
    if (!early_round(env, c, round++)) return false;
    if (Report::get().errors > 30) return false;
  }
  return settle(env, 400'000);
}

// The slot of an early completion is not dispatched again while its request is open, and the command that gets it
// next completes with its own data. A small command stream on SQ 2 turns the slot free list over while the
// request is held open, and goes on until the slot comes round again. Only a request held by host read latency
// (data from the host) must see a whole slot count of dispatches, as in cpl_open_xfer.
bool test_cpl_open_reuse(Env& env, const Args&) {
  if (!start(env, 2, 64)) return false;
  env.ftl->config.cpl_delay_max = 4;
  for (bool to_host : {false, true}) {
    if (!env.wait_idle(100000)) return false;
    RefModel::Command& cmd = env.post_rw(1, to_host ? op::kRead : op::kWrite, 1, env.rng.range(0, 1u << 19), 7, 0);
    uint16_t cid = cmd.cid;
    uint32_t key = RefModel::key(1, cid);
    SlowData slow;
    slow.add(cmd);
    slow.latency = 30000;
    slow_data(env, slow);
    env.ftl->config.chunk_min = env.ftl->config.chunk_max = 4096;
    env.ftl->early_completion = [key](const RefModel::Command& command) {
      return RefModel::key(command.sqid, command.cid) == key ? int64_t(0) : int64_t(-1);
    };
    uint32_t slot = ~0u;
    uint64_t completed = 0, answered = 0;
    env.ftl->on_completion_sent = [&](uint64_t cycle) {
      if (env.ftl->last_cpl_key != key) return;
      completed = cycle;
      if (RefModel::Command* command = env.ref->find(1, cid)) slot = command->slot;
    };
    env.ftl->on_done = [&](const FtlDone& done, uint64_t cycle) {
      if (completed && done.slot == slot && !answered) answered = cycle;
    };
    // Dispatches while the request is open, and the command that takes the slot again afterwards
    uint64_t while_open = 0;
    uint32_t next_key = 0;
    env.ftl->on_command = [&](uint64_t) {
      if (completed && !answered) while_open++;
      if (answered && env.ftl->last_cmd_slot == slot && !next_key)
        for (auto& kv : env.ref->commands)
          if (kv.second.ftl_seen && kv.second.slot == slot && kv.first != key) next_key = kv.first;
    };
    size_t events = env.fw->events.size();
    env.driver->ring(1);
    if (!env.run_until([&] { return completed != 0; }, 100000, "the early FTL completion")) return false;

    // Small commands of the other direction, so that none of them waits behind the held data. Up to `bound` of
    // them are posted after the answer for the slot to come round again.
    uint64_t after = 0, bound = 3 * uint64_t(env.build.slots) + 64;
    uint64_t guard = env.cycle;
    while (!(next_key && !env.ref->find(uint16_t(next_key >> 16), uint16_t(next_key)))) {
      if (answered && after >= bound && env.ref->commands.size() <= 1) break;
      uint32_t room = std::min<uint32_t>(env.driver->sq_space(2), 48);
      uint32_t open = 0;
      for (auto& kv : env.ref->commands) open += kv.second.sqid == 2;
      uint32_t batch = std::min<uint32_t>(room, open < 48 ? 48 - open : 0);
      if (answered) batch = uint32_t(std::min<uint64_t>(batch, bound - after));
      for (uint32_t i = 0; i < batch; ++i)
        env.post_rw(2, to_host ? op::kWrite : op::kRead, 1, env.rng.range(0, 1u << 20), 0,
                    uint32_t(env.rng.range(0, 1000)) * 4);
      if (batch) {
        env.driver->ring(2);
        if (answered) after += batch;
        guard = env.cycle;
      }
      env.run(16);
      if (env.cycle - guard > 200000) {
        TB_ERROR("no progress on SQ 2 for 200000 cycles, FTL holds %s", env.ftl->describe().c_str());
        return false;
      }
      if (Report::get().errors > 30) return false;
    }
    if (!env.wait_cqe(1, cid, 100000)) return false;
    expect_event(env, events, slot, 5000, "early completion");
    std::printf("cpl_open_reuse %s: slot %u, request answered %" PRIu64 " cycles after the completion, %" PRIu64
                " commands dispatched meanwhile, %s\n",
                to_host ? "read" : "write", slot, answered ? answered - completed : 0, while_open,
                next_key ? "the slot was dispatched again afterwards" : "the slot never came round again");
    if (!to_host && while_open < uint64_t(env.build.slots))
      TB_ERROR("only %" PRIu64 " commands were dispatched while the request was open, fewer than the %d slots",
               while_open, env.build.slots);
    if (!next_key)
      TB_ERROR("slot %u was not dispatched again within %" PRIu64 " commands posted after the answer", slot, bound);
    if (!env.wait_idle(200000)) return false;
    normal_data(env);
    env.ftl->early_completion = nullptr;
    env.ftl->on_completion_sent = nullptr;
    env.ftl->on_done = nullptr;
    env.ftl->on_command = nullptr;
  }
  return settle(env, 400'000);
}

// FTLs that wait on the answer stream: one holds its next completion until every request of an early completion
// has answered, one takes no answer while a completion is offered, and one does both. Early completions on both
// SQs in each round, and every command must complete.
bool test_cpl_open_wait(Env& env, const Args&) {
  if (!start(env, 2, 32)) return false;
  for (int round = 0; round < 3; ++round) {
    env.ftl->wait_after_early = round != 1;
    env.ftl->answers_wait_for_cpl = round != 0;
    if (!env.wait_idle(100000)) return false;
    SlowData slow;
    std::set<uint32_t> early;
    early_traffic(env, slow, early, [](int i) { return i % 2 == 0; });
    std::map<uint32_t, uint32_t> slot_of;
    std::map<uint32_t, uint32_t> open_at_completion;
    env.ftl->on_completion_sent = [&](uint64_t) {
      uint32_t key = env.ftl->last_cpl_key;
      RefModel::Command* command = env.ref->find(uint16_t(key >> 16), uint16_t(key));
      if (!command || !early.count(key)) return;
      slot_of[key] = command->slot;
      open_at_completion[key] = env.ftl->open_after_completion(command->slot);
    };
    size_t events = env.fw->events.size();
    env.driver->ring(1);
    env.driver->ring(2);
    bool ok = env.run_until([&] { return env.ref->commands.empty(); }, 200000, "every command of the round");
    int with_open = 0;
    for (auto& kv : open_at_completion) {
      with_open += kv.second != 0;
      if (ok && kv.second) expect_event(env, events, slot_of[kv.first], 5000, "early completion");
    }
    static const char* const kModes[] = {"next completion held until the answers",
                                         "no answer taken while a completion is offered", "both"};
    std::printf("cpl_open_wait round %d (%s): %zu early completions, %d with a request open\n", round, kModes[round],
                open_at_completion.size(), with_open);
    if (ok && with_open == 0) TB_ERROR("round %d: no completion was taken with a request open", round);
    for (size_t i = events; i < env.fw->events.size(); ++i) {
      const FwEvent& event = env.fw->events[i];
      bool named = false;
      for (auto& kv : slot_of) named |= open_at_completion[kv.first] && kv.second == (event.info & 0xff);
      if (event.code != kEventEarlyCompletion || !named)
        TB_ERROR("round %d: firmware event %u on queue %u with information 0x%x", round, event.code, event.qid,
                 event.info);
    }
    normal_data(env);
    env.ftl->early_completion = nullptr;
    env.ftl->on_completion_sent = nullptr;
    env.ftl->wait_after_early = false;
    env.ftl->answers_wait_for_cpl = false;
    if (!ok) return false;
  }
  return settle(env, 400'000);
}

}  // namespace

const std::vector<TestEntry>& ownership_tests() {
  static const std::vector<TestEntry> list = {
      {"cpl_open_xfer", test_cpl_open_xfer, 1'500'000},
      {"cpl_open_reuse", test_cpl_open_reuse, 1'500'000},
      {"cpl_open_wait", test_cpl_open_wait, 1'000'000},
  };
  return list;
}

}  // namespace sx
