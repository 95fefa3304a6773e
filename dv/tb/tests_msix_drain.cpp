#include <algorithm>
#include <cinttypes>
#include <vector>

#include "tests.h"

namespace sx {
namespace {

constexpr uint32_t kCcIdle = (6u << 16) | (4u << 20);  // IOSQES 6, IOCQES 4
constexpr uint32_t kCcEnable = 1 | kCcIdle;
constexpr uint32_t kShnNormal = 1u << 14;
constexpr uint16_t kQueue = 1;   // CQ 1 is on vector 1
constexpr uint32_t kVector = 1;
constexpr uint64_t kLateMessage = 2000;  // cycles left for a message that must not come

uint32_t shst(uint32_t csts) { return (csts >> 2) & 3; }

// MESSAGE WINDOWS
// Every MSI-X write that reaches host memory is checked here beside the model. While the window is closed no
// message may arrive at all. In an open window a message needs a CQE of the current enable on a CQ of its vector
// before it, because a fire follows its CQE on the one write ID.
class MessageWatch {
 public:
  explicit MessageWatch(Env& env) : env_(env) {
    cqes.assign(size_t(env.build.vectors), 0);
    messages.assign(size_t(env.build.vectors), 0);
    env.on_cqe = [this](uint16_t cqid, uint32_t, const Cqe&, uint64_t) {
      auto it = env_.ref->cqs.find(cqid);
      if (it != env_.ref->cqs.end() && it->second.ien) cqes.at(it->second.vector)++;
    };
    env.on_msix = [this](int vector, uint64_t cycle) {
      if (vector < 0) return;
      if (closed_)
        TB_ERROR("MSI-X vector %d: message in cycle %" PRIu64 " after %s", vector, cycle, closed_by_);
      else if (cqes.at(size_t(vector)) == 0)
        TB_ERROR("MSI-X vector %d: message in cycle %" PRIu64 " before any CQE of this enable on the vector", vector,
                 cycle);
      messages.at(size_t(vector))++;
    };
  }
  ~MessageWatch() {
    env_.on_cqe = nullptr;
    env_.on_msix = nullptr;
  }

  std::vector<uint64_t> cqes;      // CQEs of this enable, per vector
  std::vector<uint64_t> messages;  // messages of this enable, per vector

  void open() {
    closed_ = false;
    std::fill(cqes.begin(), cqes.end(), 0);
    std::fill(messages.begin(), messages.end(), 0);
  }
  void close(const char* reason) {
    closed_ = true;
    closed_by_ = reason;
  }

 private:
  Env& env_;
  bool closed_ = false;
  const char* closed_by_ = "";
};

// REGISTER CHECKS
bool pba_bit(Env& env, uint32_t vector) { return (env.bar_read32(bar::kMsixPba + 4 * (vector / 32)) >> (vector % 32)) & 1; }

void expect_pba(Env& env, uint32_t vector, bool want, int round, const char* when) {
  bool seen = pba_bit(env, vector);
  if (seen != want) TB_ERROR("round %d: PBA bit %u reads %d %s, expected %d", round, vector, seen, when, want);
}

void expect_vector_mask(Env& env, uint32_t vector, bool want, int round, const char* when) {
  bool seen = env.bar_read32(bar::kMsixTable + 16 * vector + 12) & 1;
  if (seen != want) TB_ERROR("round %d: mask bit of vector %u reads %d %s, expected %d", round, vector, seen, when, want);
}

uint32_t poll_csts(Env& env, const std::function<bool(uint32_t)>& done, uint64_t limit, const char* what) {
  uint64_t start = env.cycle;
  for (;;) {
    uint32_t value = env.bar_read32(bar::kCsts);
    if (done(value)) return value;
    if (env.cycle - start > limit) {
      TB_ERROR("timed out after %" PRIu64 " cycles waiting for %s: CSTS 0x%x, FTL holds %s", limit, what, value,
               env.ftl->describe().c_str());
      return ~0u;
    }
  }
}

// TRAFFIC
void post_commands(Env& env, int count) {
  const Namespace& ns = env.ref->cfg.ns[0];
  for (int i = 0; i < count; ++i) {
    uint32_t nlb = uint32_t(env.rng.range(0, 7));
    env.post_rw(kQueue, env.rng.chance(0.5) ? op::kRead : op::kWrite, 1, env.rng.range(0, ns.nsze - nlb - 1), nlb,
                uint32_t(env.rng.range(0, 1023)) * 4);
  }
  env.driver->ring(kQueue);
}


// ENABLES
bool bring_up(Env& env, bool program) {
  if (!env.create_cq(kQueue, 16, kVector, true, program)) {
    TB_ERROR("Create I/O CQ %u failed", kQueue);
    return false;
  }
  if (!env.create_sq(kQueue, 16, kQueue)) {
    TB_ERROR("Create I/O SQ %u failed", kQueue);
    return false;
  }
  return true;
}

// CSTS.RDY has fallen: the queues and commands of the old enable are gone from every model.
void end_enable(Env& env, const char* reason) {
  env.mem->enabled = false;
  env.mem->disabled_reason = reason;
  if (!env.mem->idle()) TB_ERROR("%s with host requests still open", reason);
  env.ftl->drain_finished();
  if (size_t held = env.fw->give_up()) TB_ERROR("%s while firmware still holds %zu admin commands", reason, held);
  env.driver->sqs.clear();
  env.driver->cqs.clear();
  env.driver->done.clear();
  env.mem->revoke_all();
  env.ref->clear_queues();
  env.ref->drain_ended();
  env.drain_cycle = 0;
  for (const RefModel::Vector& vector : env.ref->vectors)
    if (vector.programmed) env.mem->grant(vector.address, 4, kAccessWrite);
}

// Next enable with the table left as it is, a quiet spell, then one command on CQ 1: exactly one message of
// vector 1, after that CQE.
bool next_enable(Env& env, MessageWatch& watch, int round) {
  watch.open();
  if (!env.enable() || !bring_up(env, false)) return false;
  env.run(kLateMessage);
  expect_pba(env, kVector, false, round, "after the next enable, before any CQE on the vector");
  if (watch.messages[kVector])
    TB_ERROR("round %d: %" PRIu64 " messages of vector %u after the next enable before its first CQE", round,
             watch.messages[kVector], kVector);

  post_commands(env, 1);
  if (!wait_io(env, 200'000)) return false;
  env.run(500);
  if (watch.cqes[kVector] != 1 || watch.messages[kVector] != 1)
    TB_ERROR("round %d: %" PRIu64 " CQEs and %" PRIu64 " messages of vector %u after the next enable, expected one "
             "of each",
             round, watch.cqes[kVector], watch.messages[kVector], kVector);
  expect_pba(env, kVector, false, round, "after the first message of the next enable");
  return env.check_interrupts();
}

// Holds vector 1 by its own mask or by the function mask, or lets it go.
void hold_vector(Env& env, bool function_mask, bool held) {
  // The message of the last admin CQE leaves first, so only vector 1 pends under the function mask.
  if (held) env.run(500);
  if (function_mask) {
    env.pf().set_function_mask(held);
    env.ref->set_function_mask(held, env.cycle);
    env.run(50);
  } else {
    env.driver->mask_vector(kVector, held);
    env.bar_quiet();
  }
}

// CQEs on CQ 1 while it is held, so its PBA bit is set and nothing is sent.
bool pend_vector(Env& env, MessageWatch& watch, int round) {
  uint64_t before = watch.messages[kVector];
  post_commands(env, 3);
  if (!wait_io(env, 200'000)) return false;
  env.run(500);
  if (watch.messages[kVector] != before) TB_ERROR("round %d: message on vector %u while it was held", round, kVector);
  expect_pba(env, kVector, true, round, "after CQEs on a held vector");
  return env.check_interrupts();
}

// DRAIN
// Vector 1 pends, CC.EN is cleared while the FTL holds commands, and the vector is released while the drain
// waits for them: by its own unmask, or by clearing the function mask.
bool test_msix_drain_unmask(Env& env, const Args&) {
  MessageWatch messages(env);
  env.reset();
  if (!env.enable() || !bring_up(env, true)) return false;

  for (int round = 0; round < 4; ++round) {
    bool function_mask = round % 2 == 1;
    hold_vector(env, function_mask, true);
    if (!pend_vector(env, messages, round)) return false;

    // Commands held by the FTL keep the drain from ending
    env.ftl->hold_completions = true;
    env.ftl->hold_all = true;
    for (int i = 0; i < 4; ++i) env.driver->post(kQueue, make_io(op::kFlush, env.driver->next_cid(kQueue), 1, 0, 0, 0, 0));
    env.driver->ring(kQueue);
    if (!env.run_until([&] { return env.ftl->held() == 4 && env.mem->idle(); }, 50000, "the FTL to hold 4 flushes"))
      return false;

    uint64_t abort_alls = env.ftl->abort_all_count;
    env.write_cc(kCcIdle);
    if (!env.run_until([&] { return env.ftl->abort_all_count > abort_alls; }, 20000, "the abort-all of the drain"))
      return false;
    messages.close("the abort-all of the CC.EN clear drain");
    expect_pba(env, kVector, true, round, "in the drain before the release");

    env.run(env.rng.range(0, 400));
    hold_vector(env, function_mask, false);
    env.run(kLateMessage);
    if (!(env.bar_read32(bar::kCsts) & 1))
      TB_ERROR("round %d: CSTS.RDY fell while the FTL held 4 commands", round);
    expect_pba(env, kVector, false, round, function_mask ? "after the function mask was cleared in the drain"
                                                         : "after the vector was unmasked in the drain");

    env.ftl->hold_all = false;
    env.ftl->hold_completions = false;
    if (poll_csts(env, [](uint32_t v) { return (v & 1) == 0; }, 100000, "CSTS.RDY to fall") == ~0u) return false;
    end_enable(env, "CSTS.RDY has fallen after a drain");
    if (env.ftl->abort_all_count != abort_alls + 1)
      TB_ERROR("round %d: %" PRIu64 " abort-all requests in the drain, expected 1", round,
               env.ftl->abort_all_count - abort_alls);
    env.run(kLateMessage);
    expect_pba(env, kVector, false, round, "after CSTS.RDY fell");
    expect_vector_mask(env, kVector, false, round, "after CSTS.RDY fell");

    if (!next_enable(env, messages, round)) return false;
  }
  if (!env.wait_idle(100'000)) return false;
  return env.check_interrupts();
}

// NORMAL SHUTDOWN
// Vector 1 pends under the function mask (round 0), or under its own mask and then the function mask as well, with
// the vector unmasked under it (round 1). The function mask is cleared once SHST reads 10b, then CC.EN is cleared
// and set again.
bool test_msix_shutdown_function_mask(Env& env, const Args&) {
  MessageWatch messages(env);
  env.reset();
  if (!env.enable() || !bring_up(env, true)) return false;

  for (int round = 0; round < 2; ++round) {
    bool vector_first = round == 1;
    hold_vector(env, !vector_first, true);
    if (!pend_vector(env, messages, round)) return false;
    if (vector_first) {
      uint64_t before = messages.messages[kVector];
      hold_vector(env, true, true);
      hold_vector(env, false, false);
      env.run(kLateMessage);
      if (messages.messages[kVector] != before)
        TB_ERROR("round %d: vector %u unmasked under the function mask sent a message", round, kVector);
      expect_pba(env, kVector, true, round, "after an unmask under the function mask");
    }

    env.write_cc(kCcEnable | kShnNormal);
    if (poll_csts(env, [](uint32_t v) { return shst(v) == 2; }, 100000, "CSTS.SHST to read 10b") == ~0u)
      return false;
    env.ref->flush_acknowledged();
    messages.close("CSTS.SHST read 10b");
    env.mem->enabled = false;
    env.mem->disabled_reason = "CSTS.SHST reads 10b";
    env.ref->posting_stopped = true;
    expect_pba(env, kVector, true, round, "when SHST reads 10b");

    env.run(env.rng.range(0, 400));
    hold_vector(env, true, false);
    env.run(kLateMessage);
    expect_pba(env, kVector, false, round, "after the function mask was cleared with SHST at 10b");

    env.write_cc(kCcIdle);
    if (poll_csts(env, [](uint32_t v) { return (v & 1) == 0; }, 100000, "CSTS.RDY to fall") == ~0u) return false;
    end_enable(env, "CSTS.RDY has fallen after a shutdown");
    env.ref->posting_stopped = false;
    env.run(kLateMessage);
    expect_pba(env, kVector, false, round, "after CSTS.RDY fell");
    expect_vector_mask(env, kVector, false, round, "after CSTS.RDY fell");

    if (!next_enable(env, messages, round)) return false;
  }
  if (!env.wait_idle(100'000)) return false;
  return env.check_interrupts();
}

}  // namespace

const std::vector<TestEntry>& msix_drain_tests() {
  static const std::vector<TestEntry> list = {
      {"msix_drain_unmask", test_msix_drain_unmask, 400'000},
      {"msix_shutdown_function_mask", test_msix_shutdown_function_mask, 300'000},
  };
  return list;
}

}  // namespace sx
