#include <algorithm>
#include <cinttypes>
#include <memory>
#include <set>

#include "tests.h"

namespace sx {
namespace {

constexpr uint32_t kCcIdle = (6u << 16) | (4u << 20);  // IOSQES 6, IOCQES 4
constexpr uint32_t kCcEnable = 1 | kCcIdle;
constexpr uint32_t kRdy = 1u << 0, kCfs = 1u << 1;

// An idle controller answers a Create I/O CQ within the 12-cycle fetch bound, one host read of at most 600 cycles
// and its CQE write, so this leaves several times that.
constexpr uint64_t kCreateLimit = 5000;

bool need_functions(Env& env, int count) {
  if (env.functions() >= count) return true;
  TB_ERROR("this test needs %d functions, the build has %d", count, env.functions());
  return false;
}

// SETUP
// Reset, then on the client build 8 I/O queues and 9 vectors for each of the PF and VF 1. The boot build keeps the
// reset ranges of its one function.
bool bring_up(Env& env) {
  env.reset();
  if (env.functions() == 1) return true;
  return env.split_resources(2, 8, 9, {0xf, 0xf});
}

bool open_pair(Controller& c, uint16_t qid, uint32_t size) {
  if (c.create_cq(qid, size, qid) && c.create_sq(qid, size, qid)) return true;
  TB_ERROR("function %u: queue pair %u not created", c.fn, qid);
  return false;
}

uint16_t post_admin(Controller& c, uint8_t opcode, uint32_t cdw10, uint32_t cdw11 = 0) {
  uint16_t cid = c.driver->next_cid(0);
  c.driver->post(0, make_admin(opcode, cid, cdw10, cdw11));
  c.driver->ring(0);
  return cid;
}

bool expect_done(Controller& c, uint16_t sqid, uint16_t cid, uint64_t limit, const char* what) {
  Cqe cqe;
  if (!c.wait_cqe(sqid, cid, limit, &cqe)) {
    TB_ERROR("function %u: no CQE for %s within %" PRIu64 " cycles", c.fn, what, limit);
    return false;
  }
  if (cqe.status.ok()) return true;
  TB_ERROR("function %u: %s ended with sct %u sc 0x%02x", c.fn, what, cqe.status.sct, cqe.status.sc);
  return false;
}

void post_io(Controller& c, uint16_t sqid, int count) {
  Rng& rng = c.env.rng;
  for (int i = 0; i < count; ++i) {
    if (rng.chance(0.2)) {
      c.driver->post(sqid, make_io(op::kFlush, c.driver->next_cid(sqid), 1, 0, 0, 0, 0));
      continue;
    }
    uint32_t nlb = uint32_t(rng.range(0, 15));
    uint8_t opcode = rng.chance(0.5) ? op::kRead : op::kWrite;
    c.post_rw(sqid, opcode, 1, rng.range(0, 4000), nlb, rng.chance(0.5) ? uint32_t(rng.range(0, 1023)) * 4 : 0);
  }
  c.driver->ring(sqid);
}

uint32_t io_open(const Controller& c) {
  uint32_t open = 0;
  for (auto& kv : c.ref->commands) open += kv.second.sqid != 0;
  return open;
}

// The next admin SQE read of function `fn` returns after 20 to 80 cycles, so that a CC.EN clear rung 0 to 120
// cycles after its doorbell meets the entry before, during and after the arrival of its data.
struct FastAdminRead {
  int fn = -1;  // none armed
  uint64_t due = 0;  // cycle its first beat may arrive

  void hook(Env& env) {
    env.mem->read_latency_hook = [this, &env](const AxiAx& ax, uint64_t latency) {
      int qid = -1;
      Controller* owner = fn >= 0 && is_sqe_id(ax.id) ? env.sq_owner(ax.addr, &qid) : nullptr;
      if (!owner || int(owner->fn) != fn || qid != 0) return latency;
      fn = -1;
      uint64_t fast = env.rng.range(20, 80);
      due = env.cycle + fast;
      return fast;
    };
  }
};

// CSTS read back to back until `done` holds. Each value goes to `seen` with the cycle of its R beat.
bool read_csts_until(Controller& c, const std::function<bool(uint32_t)>& done, uint64_t limit, const char* what,
                     std::vector<std::pair<uint64_t, uint32_t>>* seen = nullptr) {
  Env& env = c.env;
  uint64_t start = env.cycle;
  for (;;) {
    uint32_t value = c.bar_read32(bar::kCsts);
    if (seen) seen->push_back({env.cycle, value});
    if (done(value)) return true;
    if (env.cycle - start > limit) {
      TB_ERROR("function %u: %s not seen in %" PRIu64 " cycles, CSTS 0x%x, FTL holds %s", c.fn, what, limit, value,
               env.ftl->describe().c_str());
      return false;
    }
  }
}

// The drain of c has ended with CSTS.RDY at 0: no host request of it may follow, and the models drop its queues.
void drain_over(Controller& c, const char* reason) {
  c.drained(reason);
  c.ref->drain_ended();
  c.forget(reason);
}

// CC.EN clear, waiting for CSTS.RDY to fall.
bool disable(Controller& c) {
  c.write_cc(kCcIdle);
  c.env.bar_quiet();
  if (!read_csts_until(c, [](uint32_t v) { return !(v & kRdy); }, 200000, "CSTS.RDY falling after CC.EN clear"))
    return false;
  drain_over(c, "CSTS.RDY has fallen");
  return true;
}

// Firmware admin commands rung one at a time, each of which must complete
bool admin_run(Controller& c, int count, const char* what) {
  std::vector<uint16_t> cids;
  for (int i = 0; i < count; ++i) cids.push_back(post_admin(c, op::kGetFeatures, 0x07));
  for (uint16_t cid : cids) {
    if (!c.wait_cqe(0, cid, 200000)) {
      TB_ERROR("%s: function %u got no CQE for admin CID %u", what, c.fn, cid);
      return false;
    }
  }
  return true;
}

// A CC.EN clear of one function, the model told of the drain once CSTS.RDY has fallen
bool clear_enable(Controller& c, uint64_t& last_poll) {
  Env& env = c.env;
  bool down = env.run_until(
      [&] {
        if (env.cycle % 8) return false;
        if (c.bar_read32(bar::kCsts) & 1) return false;
        last_poll = env.cycle;
        return true;
      },
      200000, "CSTS.RDY to fall after CC.EN clear");
  if (!down) return false;
  c.ref->drain_ended();
  c.forget("CSTS.RDY has fallen", false);
  return true;
}

// SQE READ ERRORS
// Arms SLVERR for the next SQE read, which the caller then rings. Records the entries that read covers.
struct SqeFault {
  Env& env;
  uint64_t addr = 0;
  uint32_t entries = 0;

  explicit SqeFault(Env& env) : env(env) {
    env.injected_sqe_addr = 0;
    env.inject_read = Env::ReadFault::kSqe;
    env.on_host_ar = [this](const AxiAx& ax, uint64_t) {
      if (!is_sqe_id(ax.id) || addr) return;
      addr = ax.addr;
      entries = uint32_t((ax.len + 1) << ax.size) / 64;
    };
  }
  ~SqeFault() { env.on_host_ar = nullptr; }

  // The read has failed and firmware has event 3 of function fn
  bool happened(uint32_t fn, size_t events_before) {
    if (!env.run_until([&] { return env.injected_sqe_addr != 0; }, 100000, "the failing SQE read")) return false;
    if (env.injected_sqe_addr != addr) TB_ERROR("the SQE read that failed is not the first one issued");
    return env.run_until(
        [&] {
          for (size_t i = events_before; i < env.fw->events.size(); ++i)
            if (env.fw->events[i].code == 3 && env.fw->events[i].fn == fn) return true;
          return false;
        },
        20000, "firmware event 3 after the SQE read error");
  }

  // Entries of the failed read get no CQE. The model forgets them.
  void drop(Controller& c, uint16_t sqid, const std::vector<uint16_t>& cids) {
    const HostDriver::Sq& sq = c.driver->sqs.at(sqid);
    for (uint16_t cid : cids) {
      RefModel::Command* cmd = c.ref->find(sqid, cid);
      if (!cmd) continue;
      uint64_t entry = sq.base + 64ull * cmd->sq_index;
      if (entry < addr || entry >= addr + 64ull * entries) continue;
      if (c.driver->done.count(RefModel::key(sqid, cid)))
        TB_ERROR("function %u: SQ %u CID %u got a CQE although its SQE read failed", c.fn, sqid, cid);
      for (uint64_t page : cmd->pages) c.driver->free_pages(page, 1);
      c.ref->retire(*cmd);
    }
  }
};

// One Get Features whose SQE read gets SLVERR, or two in one read in round 2, then three Get Features rung one by
// one, back to back in round 0 and 0 to 200 cycles apart after it. Each must reach firmware and complete, and the
// mailbox must hold its two entries again.
bool adm_room_sqe_error(Env& env, const Args&) {
  env.reset();
  Controller& pf = env.pf();
  if (!pf.enable(32, 32)) return false;
  for (int round = 0; round < 3; ++round) {
    size_t events = env.fw->events.size();
    std::vector<uint16_t> lost;
    {
      SqeFault fault(env);
      for (int i = 0; i < (round == 2 ? 2 : 1); ++i) {
        lost.push_back(pf.driver->next_cid(0));
        pf.driver->post(0, make_admin(op::kGetFeatures, lost.back(), 0x07, 0));
      }
      pf.driver->ring(0);
      if (!fault.happened(0, events)) return false;
      env.run(3000);
      fault.drop(pf, 0, lost);
      std::printf("round %d: the failed SQE read carried %u entries\n", round, fault.entries);
    }
    uint32_t csts = pf.bar_read32(bar::kCsts);
    if ((csts & (kRdy | kCfs)) != (kRdy | kCfs))
      TB_ERROR("round %d: CSTS 0x%x after the SQE read error, expected RDY 1 and CFS 1", round, csts);

    uint64_t answered = env.fw->admin_answered;
    std::vector<uint16_t> later;
    for (int i = 0; i < 3; ++i) {
      later.push_back(post_admin(pf, op::kGetFeatures, 0x07));
      env.run(round ? env.rng.range(0, 200) : 0);
    }
    for (uint16_t cid : later)
      if (!expect_done(pf, 0, cid, 50000, "a Get Features after the SQE read error")) return false;
    if (env.fw->admin_answered - answered != later.size())
      TB_ERROR("round %d: firmware answered %" PRIu64 " admin commands, expected %zu", round,
               env.fw->admin_answered - answered, later.size());
    if (!mailbox_room_exact(env, pf, "adm_room_sqe_error")) return false;
  }
  return settle(env);
}

// ADMIN ENTRY CAUGHT BY A DRAIN
enum class Caught { kCreateCq, kAbort };

// The function has queue pair 1 and 20 I/O commands that a slow FTL holds. A Create I/O CQ or an Abort is rung and
// CC.EN cleared up to 120 cycles after the W handshake of its doorbell: `delay` cycles after it, or, with `near_data`,
// 8 cycles before to 24 cycles after the first beat of its SQE read is due. After the drain and a new enable, a
// Create I/O CQ must complete within kCreateLimit cycles.
bool caught_round(Env& env, FastAdminRead& fast, Controller& c, Caught kind, bool near_data, uint64_t delay,
                  int round) {
  post_io(c, 1, 20);
  if (!env.run_until([&] { return env.ftl->held_of(c.fn) >= 20; }, 50000, "the FTL to hold the 20 commands"))
    return false;

  uint16_t cid = c.driver->next_cid(0);
  if (kind == Caught::kCreateCq) {
    uint64_t base = c.driver->alloc_pages(1);
    c.driver->post(0, make_admin(op::kCreateCq, cid, 2 | (15u << 16), 1, base)).pages = {base};
  } else {
    uint16_t target = 0;
    for (auto& kv : c.ref->commands)
      if (kv.second.sqid == 1) target = kv.second.cid;
    c.driver->post(0, make_admin(op::kAbort, cid, 1 | uint32_t(target) << 16, 0)).dw0_legal = {0, 1};
  }
  uint64_t rung = 0;
  fast.fn = int(c.fn);
  fast.due = 0;
  c.driver->ring(0);
  env.bar->accept_last([&rung](uint64_t cycle) { rung = cycle; });
  if (!env.run_until([&] { return rung != 0; }, 10000, "the admin doorbell")) return false;
  if (near_data) {
    if (!env.run_until([&] { return fast.due != 0; }, 1000, "the admin SQE read")) return false;
    uint64_t target = std::min(rung + 120, std::max(rung, fast.due + env.rng.range(0, 32) - 8));
    env.run(target > env.cycle ? target - env.cycle : 0);
    delay = env.cycle - rung;
  } else {
    env.run(delay);
  }
  bool caught = !c.driver->done.count(RefModel::key(0, cid));
  if (!disable(c)) return false;
  std::printf("round %d: function %u, %s, CC.EN clear %" PRIu64 " cycles after the doorbell, data due at %" PRId64 "%s\n",
              round, c.fn, kind == Caught::kCreateCq ? "Create I/O CQ" : "Abort", delay,
              fast.due ? int64_t(fast.due - rung) : -1, caught ? "" : ", after its CQE");

  // A new enable, and a Create I/O CQ that must not wait for mailbox room
  if (!c.enable(32, 32)) return false;
  c.driver->program_vector(1, false);
  env.bar_quiet();
  uint64_t base = c.driver->alloc_pages(1);
  uint16_t create = c.driver->next_cid(0);
  c.driver->post(0, make_admin(op::kCreateCq, create, 1 | (63u << 16), 3 | (1u << 16), base));
  uint64_t start = env.cycle;
  c.driver->ring(0);
  if (!expect_done(c, 0, create, kCreateLimit, "the Create I/O CQ after the drain")) {
    TB_ERROR("round %d: function %u, CC.EN clear %" PRIu64 " cycles after the doorbell of the %s", round, c.fn, delay,
             kind == Caught::kCreateCq ? "Create I/O CQ" : "Abort");
    return false;
  }
  TB_INFO("round %d: Create I/O CQ after the drain took %" PRIu64 " cycles", round, env.cycle - start);
  c.driver->add_cq(1, base, 64, 1, true);
  if (!c.create_sq(1, 64, 1)) {
    TB_ERROR("round %d: function %u: Create I/O SQ 1 failed after the drain", round, c.fn);
    return false;
  }
  post_io(c, 1, 8);
  return env.run_until([&] { return io_open(c) == 0; }, 200000, "the I/O after the drain");
}

// The PF and then VF 1, sixteen rounds each, half of them spread over the window from 0 to 120 cycles.
bool adm_room_drain(Env& env, const Args&) {
  if (!need_functions(env, 2) || !bring_up(env)) return false;
  env.ftl->config.cpl_delay_min = 500;
  env.ftl->config.cpl_delay_max = 1500;
  FastAdminRead fast;
  fast.hook(env);
  for (uint32_t f = 0; f < 2; ++f) {
    Controller& c = env.fn(f);
    if (!c.enable(32, 32) || !open_pair(c, 1, 64)) return false;
  }
  for (uint32_t f = 0; f < 2; ++f) {
    Controller& c = env.fn(f);
    for (int round = 0; round < 16; ++round) {
      Caught kind = round / 2 % 2 ? Caught::kAbort : Caught::kCreateCq;
      uint64_t spread = 15 * uint64_t(round / 2) + env.rng.range(0, 15);
      if (!caught_round(env, fast, c, kind, round % 2 == 0, spread, round)) return false;
    }
    if (!mailbox_room_exact(env, c, "adm_room_drain")) return false;
  }
  return settle(env);
}

// ADMIN COMMANDS HELD AT A CC.EN CLEAR
// Firmware holds a parked AER, a Get Features it has taken and not answered, and one entry it has not popped. A Get
// Features or a Create I/O CQ is rung and CC.EN cleared 0 to 120 cycles after its doorbell, while its SQE read is
// out. In even rounds CC.EN is set again 0 to 40 cycles after the clear, so the enable waits for the drain, and in
// odd rounds 0 to 40 cycles after CSTS.RDY reads 0. The admin queue registers are kept, so the host reuses the rings.
bool release_round(Env& env, FastAdminRead& fast, Controller& c, int round) {
  FwModel& fw = *env.fw;
  fw.park_hook = [](const Sqe& sqe) { return sqe.opcode() == op::kAsyncEvent; };
  post_admin(c, op::kAsyncEvent, 0);
  if (!env.run_until([&] { return fw.parked(c.fn) == 1; }, 50000, "firmware to park the AER")) return false;
  fw.hold_answers = true;
  size_t taken = fw.answers_pending();
  post_admin(c, op::kGetFeatures, 0x07);
  if (!env.run_until([&] { return fw.answers_pending() > taken; }, 50000, "firmware to take a Get Features"))
    return false;
  fw.hold_polls = true;
  env.run(100);
  post_admin(c, op::kGetFeatures, 0x04);
  env.run(2000);
  uint32_t head = fw_read32(env, fwreg::kMbxHead);
  if ((head & 3) != 1) TB_ERROR("round %d: %u mailbox entries before the CC.EN clear, expected 1", round, head & 3);

  // The entry whose SQE read is out at the clear
  bool create = round % 4 >= 2;
  uint16_t cid = c.driver->next_cid(0);
  if (create) {
    uint64_t base = c.driver->alloc_pages(1);
    c.driver->post(0, make_admin(op::kCreateCq, cid, 2 | (15u << 16), 1, base)).pages = {base};
  } else {
    c.driver->post(0, make_admin(op::kGetFeatures, cid, 0x07, 0));
  }
  uint64_t rung = 0;
  fast.fn = int(c.fn);
  c.driver->ring(0);
  env.bar->accept_last([&rung](uint64_t cycle) { rung = cycle; });
  if (!env.run_until([&] { return rung != 0; }, 10000, "the admin doorbell")) return false;
  uint64_t before_clear = env.rng.range(0, 120), before_enable = env.rng.range(0, 40);
  env.run(before_clear);

  HostDriver::Sq admin_sq = c.driver->sqs.at(0);
  HostDriver::Cq admin_cq = c.driver->cqs.at(0);
  uint64_t acks = fw.fn_drain_acks[c.fn];
  uint64_t cleared = 0;
  c.write_cc(kCcIdle, [&cleared](uint64_t cycle) { cleared = cycle; });
  if (!env.run_until([&] { return cleared != 0; }, 10000, "the CC.EN clear")) return false;
  bool early = round % 2 == 0;
  if (early) {
    env.run(before_enable);
    c.write_cc(kCcEnable);
  }
  fw.hold_polls = false;
  if (!env.run_until([&] { return fw.fn_drain_acks[c.fn] > acks; }, 50000, "firmware to release its commands"))
    return false;

  // RDY falls at the end of the drain. After the early enable it rises again once firmware acknowledges, so the
  // poll may miss the low phase and then goes by the acknowledgement.
  bool low = false;
  if (!read_csts_until(
          c,
          [&](uint32_t v) {
            low = !(v & kRdy);
            return low || (early && (c.fn ? fw.fn_acknowledged[c.fn] : fw.acknowledged));
          },
          200000, "the end of the drain"))
    return false;
  drain_over(c, "CSTS.RDY has fallen");
  if (!early) {
    env.run(before_enable);
    c.write_cc(kCcEnable);
  }
  if (!c.wait_ready()) return false;
  std::printf("round %d: function %u, %s rung %" PRIu64 " cycles before the CC.EN clear, enabled %" PRIu64
              " cycles after %s%s\n",
              round, c.fn, create ? "Create I/O CQ" : "Get Features", before_clear, before_enable,
              early ? "the clear" : "RDY read 0", low ? "" : " (RDY 0 not seen)");
  env.mem->open_gate(c.fn);
  fw.park_hook = nullptr;
  fw.hold_answers = false;
  c.driver->add_cq(0, admin_cq.base, admin_cq.size, 0, true);
  c.driver->add_sq(0, admin_sq.base, admin_sq.size, 0);

  // Admin commands of the new enable: a Create I/O CQ in the hardware engine, Get Features through the mailbox
  c.driver->program_vector(1, false);
  env.bar_quiet();
  uint64_t base = c.driver->alloc_pages(1);
  uint16_t queue = c.driver->next_cid(0);
  c.driver->post(0, make_admin(op::kCreateCq, queue, 1 | (15u << 16), 3 | (1u << 16), base));
  c.driver->ring(0);
  if (!expect_done(c, 0, queue, kCreateLimit, "the Create I/O CQ after the new enable")) return false;
  c.driver->add_cq(1, base, 16, 1, true);
  for (int i = 0; i < 3; ++i) {
    uint16_t features = post_admin(c, op::kGetFeatures, 0x07);
    if (!expect_done(c, 0, features, 50000, "a Get Features after the new enable")) return false;
  }
  return env.wait_idle(100000);
}

// The PF on both builds and VF 1 on the client build, twelve rounds each.
bool adm_room_release(Env& env, const Args&) {
  if (!bring_up(env)) return false;
  FastAdminRead fast;
  fast.hook(env);
  int count = std::min(env.functions(), 2);
  for (int f = 0; f < count; ++f) {
    Controller& c = env.fn(uint32_t(f));
    if (!c.enable(32, 32)) return false;
    for (int round = 0; round < 12; ++round)
      if (!release_round(env, fast, c, round)) return false;
    if (!mailbox_room_exact(env, c, "adm_room_release")) return false;
  }
  return settle(env);
}

// DRAIN DURING AN ADMIN ENTRY
// An admin SQE read of the function returns slowly, beat by beat, and CC.EN of the function is cleared around the
// time its beats arrive, so that the drain can begin between the first beat of an entry and its parse. Each entry
// returns its mailbox room once, and after a new enable admin commands, hardware and firmware ones, complete.
bool drain_round(Env& env, Controller& c, int round, const char* what) {
  const uint64_t latency = 600;
  uint64_t admin_read = 0;
  auto owned = [&env, &c](const AxiAx& ax) {
    int qid = -1;
    return is_sqe_id(ax.id) && env.sq_owner(ax.addr, &qid) == &c && qid == 0;
  };
  env.mem->read_latency_hook = [owned, latency](const AxiAx& ax, uint64_t normal) {
    return owned(ax) ? latency : normal;
  };
  env.on_host_ar = [&](const AxiAx& ax, uint64_t cycle) {
    if (!admin_read && owned(ax)) admin_read = cycle;
  };
  double gap = env.mem->config.r_gap;
  env.mem->config.r_gap = 0.9;

  // An Abort naming no command and a Get Features, both reserved at one grant
  c.driver->post(0, make_admin(op::kAbort, c.driver->next_cid(0), 1u | 0xfff0u << 16, 0));
  c.driver->post(0, make_admin(op::kGetFeatures, c.driver->next_cid(0), 0x07, 0));
  c.driver->ring(0);
  if (!env.run_until([&] { return admin_read != 0; }, 20000, "the admin SQE read")) return false;
  uint64_t at = admin_read + latency - 20 + env.rng.range(0, 60);
  if (env.cycle < at) env.run(at - env.cycle);
  c.write_cc(kCcIdle);
  uint64_t written = env.cycle;
  uint64_t down = 0;
  if (!clear_enable(c, down)) return false;
  TB_INFO("%s round %d: function %u cleared %" PRId64 " cycles after its admin SQE read, RDY low %" PRIu64
          " cycles later",
          what, round, c.fn, int64_t(written) - int64_t(admin_read), down - written);
  env.mem->read_latency_hook = nullptr;
  env.on_host_ar = nullptr;
  env.mem->config.r_gap = gap;
  if (!env.wait_idle(300000)) return false;

  if (!c.enable(32, 32)) return false;
  if (!c.create_cq(1, 16, 1)) {
    TB_ERROR("%s round %d: function %u got no CQE for a Create I/O CQ after its new enable", what, round, c.fn);
    return false;
  }
  if (!admin_run(c, 3, what)) return false;
  return mailbox_room_exact(env, c, what);
}

bool admin_room_drain_parse(Env& env, const Args&) {
  if (!need_functions(env, 2) || !bring_up(env)) return false;
  for (uint32_t f = 0; f < 2; ++f)
    if (!env.fn(f).enable(32, 32)) return false;
  for (int round = 0; round < 24; ++round) {
    Controller& c = env.fn(uint32_t(round % 2));
    if (!drain_round(env, c, round, "admin_room_drain_parse")) return false;
  }
  return settle(env) && Report::get().errors == 0;
}

// QUICK ENABLE
// Firmware holds two admin commands and two more wait in the mailbox when CC.EN is cleared, and the host sets
// CC.EN again within 40 cycles of reading CSTS.RDY low. Admin commands after the enable all complete, and the
// mailbox room is exact.
bool quick_round(Env& env, Controller& c, int round) {
  env.fw->hold_answers = true;
  post_admin(c, op::kGetFeatures, 0x07);
  post_admin(c, op::kGetFeatures, 0x07);
  if (!env.run_until([&] { return env.fw->answers_pending() >= 2; }, 50000, "firmware to hold two admin commands"))
    return false;
  env.fw->hold_polls = true;
  for (int i = 0; i < 3; ++i) post_admin(c, op::kGetFeatures, 0x07);
  env.run(env.rng.range(0, 1500));
  c.write_cc(kCcIdle);
  uint64_t down = 0;
  env.fw->hold_polls = false;
  if (!clear_enable(c, down)) return false;
  env.fw->hold_answers = false;
  uint64_t gap = env.rng.range(0, 40);
  if (env.cycle < down + gap) env.run(down + gap - env.cycle);
  TB_INFO("round %d: function %u enabled again %" PRIu64 " cycles after CSTS.RDY read low", round, c.fn,
          env.cycle - down);
  if (!c.enable(32, 32)) return false;
  if (!admin_run(c, 4, "admin_room_quick_enable")) return false;
  return mailbox_room_exact(env, c, "admin_room_quick_enable");
}

bool admin_room_quick_enable(Env& env, const Args&) {
  if (!bring_up(env)) return false;
  int functions = std::min(env.functions(), 2);
  for (uint32_t f = 0; f < uint32_t(functions); ++f)
    if (!env.fn(f).enable(32, 32)) return false;
  env.mem->config.read_latency_min = 20;
  env.mem->config.read_latency_max = 60;
  for (int round = 0; round < 8; ++round) {
    Controller& c = env.fn(uint32_t(round % functions));
    if (!quick_round(env, c, round)) return false;
  }
  return settle(env) && Report::get().errors == 0;
}

// CSTS AT THE END OF A DRAIN AFTER AN SQE READ ERROR
// An I/O SQE read gets SLVERR, which sets CSTS.CFS, and CC.EN is cleared. CSTS is read in every cycle from the CC
// write on, until it has read 0 for 32 cycles. It must read 0x3 and then 0x0, never RDY 0 with CFS 1 nor CFS 0 with
// RDY 1. The reads on both sides of the fall must return in adjacent cycles, or the fall was not seen to the cycle.
// CFS must read 0 after the next enable, and a read must complete.
bool cfs_round(Env& env, Controller& c, int round, std::set<uint64_t>& gaps) {
  size_t events = env.fw->events.size();
  {
    SqeFault fault(env);
    uint16_t cid = c.driver->next_cid(1);
    c.driver->post(1, make_io(op::kFlush, cid, 1, 0, 0, 0, 0));
    c.driver->ring(1);
    if (!fault.happened(c.fn, events)) return false;
    env.run(500);
    fault.drop(c, 1, {cid});
  }
  uint32_t before = c.bar_read32(bar::kCsts);
  if (before != (kRdy | kCfs)) TB_ERROR("round %d: function %u: CSTS 0x%x after the SQE read error, expected 0x3",
                                        round, c.fn, before);
  env.run(env.rng.range(0, 200));

  // Two reads always queued behind those in flight, so that one is taken in every cycle
  std::vector<std::pair<uint64_t, uint32_t>> seen;
  uint64_t fall = 0;
  auto top_up = [&] {
    BarMaster::Scope scope(*env.bar, c.fn);
    while (env.bar->queued() < 2)
      env.bar->read32(bar::kCsts, [&](uint64_t value, uint32_t, uint64_t cycle) {
        seen.push_back({cycle, uint32_t(value)});
        if (!fall && !(value & kRdy)) fall = cycle;
      });
  };
  env.bar->reads_in_flight = 8;
  c.write_cc(kCcIdle);
  bool ended = env.run_until(
      [&] {
        top_up();
        return fall && env.cycle > fall + 32;
      },
      100000, "CSTS to read 0 after the CC.EN clear");
  env.bar_quiet();
  env.bar->reads_in_flight = 1;
  if (!ended) return false;

  size_t first_zero = seen.size();
  for (size_t i = 0; i < seen.size(); ++i) {
    uint32_t value = seen[i].second;
    if (i > 0) gaps.insert(seen[i].first - seen[i - 1].first);
    if (value == 0 && first_zero == seen.size()) first_zero = i;
    if ((value & (kRdy | kCfs)) == kCfs)
      TB_ERROR("round %d: function %u: CSTS read 0x%x in cycle %" PRIu64 ", RDY 0 with CFS 1", round, c.fn, value,
               seen[i].first);
    else if (value != 0 && value != (kRdy | kCfs))
      TB_ERROR("round %d: function %u: CSTS read 0x%x in cycle %" PRIu64 ", expected 0x3 or 0x0", round, c.fn, value,
               seen[i].first);
    else if (value != 0 && first_zero < i)
      TB_ERROR("round %d: function %u: CSTS read 0x%x in cycle %" PRIu64 " after it had read 0", round, c.fn, value,
               seen[i].first);
  }
  if (first_zero == 0 || first_zero == seen.size())
    TB_ERROR("round %d: function %u: no CSTS read on both sides of the RDY fall (%zu reads)", round, c.fn,
             seen.size());
  else if (seen[first_zero].first != seen[first_zero - 1].first + 1)
    TB_ERROR("round %d: function %u: CSTS reads around the RDY fall returned in cycles %" PRIu64 " and %" PRIu64
             ", not back to back",
             round, c.fn, seen[first_zero - 1].first, seen[first_zero].first);
  TB_INFO("round %d: function %u: %zu CSTS reads, the first 0x0 in cycle %" PRIu64, round, c.fn, seen.size(), fall);
  drain_over(c, "CSTS.RDY has fallen");

  if (!c.enable(32, 32)) return false;
  uint32_t after = c.bar_read32(bar::kCsts);
  if (after & kCfs) TB_ERROR("round %d: function %u: CSTS 0x%x after the next enable, CFS still set", round, c.fn,
                             after);
  if (!open_pair(c, 1, 16)) return false;
  RefModel::Command& cmd = c.post_rw(1, op::kRead, 1, 0, 0, 0);
  c.driver->ring(1);
  return c.wait_cqe(1, cmd.cid, 100000);
}

bool csts_cfs_drain(Env& env, const Args&) {
  if (!bring_up(env)) return false;
  int count = std::min(env.functions(), 2);
  std::set<uint64_t> gaps;
  for (int f = 0; f < count; ++f) {
    Controller& c = env.fn(uint32_t(f));
    if (!c.enable(32, 32) || !open_pair(c, 1, 16)) return false;
    for (int round = 0; round < 6; ++round)
      if (!cfs_round(env, c, round, gaps)) return false;
  }
  std::string list;
  for (uint64_t gap : gaps) list += " " + std::to_string(gap);
  std::printf("csts_cfs_drain: cycles between CSTS read beats:%s\n", list.c_str());
  return settle(env);
}

// ABORT REQUEST WAITING AT A DRAIN
// A flush of SQ 2 stands offered at the FTL command port, held with ready low, so a flush of SQ 1 waits in the block
// and the kind-1 request of its Abort waits behind them. CC.EN is cleared, and the port stays stalled for 0 to 600
// cycles more. The drain must end, and once a kind-1 request has been taken, CSTS.RDY must not read 0 before its
// answer.
struct FtlWatch {
  uint64_t requests = 0, answers = 0;
  uint64_t last_request = 0, last_answer = 0;

  void hook(Env& env) {
    env.on_cycle = [this, &env] {
      const Pins& p = env.pins;
      if (p.cmd_valid && p.cmd_ready && p.cmd.kind == kFtlAbortCmd) {
        requests++;
        last_request = env.cycle;
      }
      if (p.cpl_valid && p.cpl_ready && p.cpl.kind == 1) {
        answers++;
        last_answer = env.cycle;
      }
    };
  }
};

bool offered(Env& env, uint16_t sqid, uint16_t cid) {
  const Pins& p = env.pins;
  return p.cmd_valid && p.cmd.kind == kFtlCmd && p.cmd.sqid == sqid && p.cmd.cid == cid;
}

// Its SQE has arrived
bool fetched(Env& env, uint16_t sqid, uint16_t cid) {
  RefModel::Command* cmd = env.ref->find(sqid, cid);
  if (!cmd) return true;
  uint8_t state = env.ref->sqs[sqid].entry[cmd->sq_index];
  return state == 3 || state == 0;
}

bool stalled_round(Env& env, FtlWatch& watch, int round) {
  Controller& pf = env.pf();
  env.ftl->config.cmd_ready = 0.0;
  uint16_t filler = env.driver->next_cid(2);
  env.driver->post(2, make_io(op::kFlush, filler, 1, 0, 0, 0, 0));
  env.driver->ring(2);
  if (!env.run_until([&] { return offered(env, 2, filler); }, 50000, "the flush of SQ 2 offered at the FTL port"))
    return false;
  uint16_t target = env.driver->next_cid(1);
  env.driver->post(1, make_io(op::kFlush, target, 1, 0, 0, 0, 0));
  env.driver->ring(1);
  if (!env.run_until([&] { return fetched(env, 1, target); }, 50000, "the SQE of the target")) return false;
  env.run(300);
  uint16_t abort = post_admin(pf, op::kAbort, 1 | uint32_t(target) << 16);
  if (!env.run_until([&] { return fetched(env, 0, abort); }, 50000, "the SQE of the Abort")) return false;
  uint64_t wait = env.rng.range(300, 1500);
  env.run(wait);
  uint64_t requests = watch.requests;

  uint64_t cleared = 0;
  pf.write_cc(kCcIdle, [&cleared](uint64_t cycle) { cleared = cycle; });
  if (!env.run_until([&] { return cleared != 0; }, 10000, "the CC.EN clear")) return false;
  uint64_t stall = env.rng.range(0, 600);
  env.run(stall);
  env.ftl->config.cmd_ready = 0.9;
  env.bar_quiet();
  uint64_t read = 0;
  if (!read_csts_until(
          pf,
          [&](uint32_t v) {
            read = env.cycle;
            return !(v & kRdy);
          },
          200000, "CSTS.RDY falling after CC.EN clear"))
    return false;
  bool requested = watch.requests > requests;
  if (requested && (watch.answers < watch.requests || watch.last_answer >= read))
    TB_ERROR("round %d: CSTS.RDY read 0 while the kind-1 request taken in cycle %" PRIu64 " had no answer", round,
             watch.last_request);
  std::printf("round %d: Abort waited %" PRIu64 " cycles, port stalled %" PRIu64 " cycles after the clear, %s\n",
              round, wait, stall, requested ? "its kind-1 request was taken" : "no kind-1 request");
  drain_over(pf, "CSTS.RDY has fallen");

  if (!pf.enable(32, 32) || !create_pairs(env, 2, 32)) return false;
  post_io(pf, 1, 6);
  post_io(pf, 2, 6);
  return env.wait_idle(200000);
}

bool abort_drain_stalled(Env& env, const Args&) {
  if (!start(env, 2, 32)) return false;
  FtlWatch watch;
  watch.hook(env);
  for (int round = 0; round < 4; ++round)
    if (!stalled_round(env, watch, round)) return false;
  env.on_cycle = nullptr;
  if (!mailbox_room_exact(env, env.pf(), "abort_drain_stalled")) return false;
  return settle(env);
}

// PARK AFTER THE RESET RELEASE
// Firmware holds an 8 KiB Get Log Page with its answer already written, whose transfer it keeps open by holding the
// data SRAM read port (ARREADY low), then an AER and two Get Features. CC.EN is cleared, firmware writes FW_CTRL[1],
// the SRAM port opens with that write, and MBX_PARK with the AER's slot follows the B response of FW_CTRL[1] by
// `delay` cycles. The slot is no longer held, so the park must be ignored and the drain must end. Flushes run first
// so that the AER takes a different slot from round to round.
struct ParkRace {
  uint64_t ctrl_w = 0, park_w = 0;  // W handshakes on the firmware port
};

// Flushes on SQ 1, up to 63 in a doorbell, each run to its CQE
bool flush_slots(Env& env, Controller& c, uint32_t count) {
  while (count) {
    uint32_t batch = std::min(count, c.driver->sq_space(1));
    for (uint32_t i = 0; i < batch; ++i) c.driver->post(1, make_io(op::kFlush, c.driver->next_cid(1), 1, 0, 0, 0, 0));
    c.driver->ring(1);
    if (!env.wait_idle(100000)) return false;
    count -= batch;
  }
  return true;
}

// Slots are handed out in turn, so the flushes that bring the slot after the last descriptor to `target` less two:
// the Get Log Page then takes the slot before it and the AER the target.
uint32_t slots_before(Env& env, uint32_t target) {
  uint32_t slots = uint32_t(env.build.slots);
  return (target + 2 * slots - 2 - (env.ftl->last_cmd_slot + 1) % slots) % slots;
}

bool race_round(Env& env, ParkRace& race, uint64_t delay, uint32_t target) {
  Controller& pf = env.pf();
  FwModel& fw = *env.fw;
  if (!open_pair(pf, 1, 64) || !flush_slots(env, pf, 1) || !flush_slots(env, pf, slots_before(env, target)))
    return false;

  fw.hold_answers = true;
  env.ftl->config.sram_ar_ready = 0.0;
  uint16_t log = pf.driver->next_cid(0);
  HostDriver::Buffer buffer = pf.driver->make_prp(8192, 0);
  Sqe sqe = make_admin(op::kGetLogPage, log, 0x02 | ((8192u / 4 - 1) << 16), 0, buffer.prp1, buffer.prp2);
  sqe.set_dw(1, 0xffffffffu);
  pf.driver->post(0, sqe).pages = buffer.pages;
  pf.driver->ring(0);
  uint16_t aer = post_admin(pf, op::kAsyncEvent, 0);
  post_admin(pf, op::kGetFeatures, 0x07);
  post_admin(pf, op::kGetFeatures, 0x04);
  if (!env.run_until([&] { return fw.answers_pending() == 4 && env.pins.sram.ar_valid; }, 50000,
                     "firmware to hold four commands and the log page data read to be shown"))
    return false;
  if (!fw.answer_now(log, uint32_t(env.rng.next()), Status{})) {
    TB_ERROR("delay %" PRIu64 ": firmware does not hold the Get Log Page", delay);
    return false;
  }
  fw.hold_polls = true;
  if (!env.run_until([&] { return fw.lite.idle(); }, 10000, "the MBX_ANSWER write")) return false;
  int slot = fw.slot_of(aer, 0);
  if (slot < 0) {
    TB_ERROR("delay %" PRIu64 ": firmware holds no slot for the AER", delay);
    return false;
  }

  // Firmware takes the reset notice itself here, so that it controls the cycle of each write
  pf.write_cc(kCcIdle);
  env.bar_quiet();
  uint64_t start = env.cycle;
  while (!(fw_read32(env, fwreg::kStatus) & 0x40))
    if (env.cycle - start > 20000) {
      TB_ERROR("delay %" PRIu64 ": no drain request in FW_STATUS after the CC.EN clear", delay);
      return false;
    }
  fw.give_up(0);
  fw.acknowledged = false;
  fw.fn_acknowledged[0] = false;
  bool released = false, parked = false;
  race.ctrl_w = race.park_w = 0;
  fw.lite.write(fwreg::kCtrl, 2, [&](uint32_t, uint32_t) { released = true; });
  env.ftl->config.sram_ar_ready = 1.0;
  if (!env.run_until([&] { return released; }, 10000, "the FW_CTRL[1] write")) return false;
  env.run(delay);
  fw.lite.write(fwreg::kMbxPark, uint32_t(slot & 0xff) << 16, [&](uint32_t, uint32_t) { parked = true; });
  if (!env.run_until([&] { return parked; }, 10000, "the MBX_PARK write")) return false;
  fw.drain_acks++;
  fw.fn_drain_acks[0]++;
  fw.hold_polls = false;

  if (!read_csts_until(pf, [](uint32_t v) { return !(v & kRdy); }, 200000, "CSTS.RDY falling after the release"))
    return false;
  std::printf("delay %2" PRIu64 ": AER in slot %d, MBX_PARK W handshake %" PRIu64 " cycles after that of FW_CTRL[1]\n",
              delay, slot, race.park_w - race.ctrl_w);
  drain_over(pf, "CSTS.RDY has fallen");
  fw.hold_answers = false;
  return pf.enable(32, 32);
}

// Four AERs parked up to the PF's limit on an admin CQ of two entries, so each park is what lets the next one be
// fetched, then a Get Features that needs the entry the last park gave back.
bool park_limit_free(Env& env) {
  Controller& pf = env.pf();
  FwModel& fw = *env.fw;
  if (!disable(pf) || !pf.enable(16, 2)) return false;
  fw.park_hook = [](const Sqe& sqe) { return sqe.opcode() == op::kAsyncEvent; };
  std::vector<uint16_t> aers;
  for (int i = 0; i < 4; ++i) aers.push_back(post_admin(pf, op::kAsyncEvent, 0));
  if (!env.run_until([&] { return fw.parked(0) == 4; }, 50000, "firmware to park four AERs")) return false;
  uint16_t features = post_admin(pf, op::kGetFeatures, 0x07);
  if (!expect_done(pf, 0, features, 20000, "a Get Features behind four parked AERs"))
    TB_ERROR("a park was not taken after the release rounds, so a park count of the PF stayed in use");
  for (size_t i = 0; i < aers.size(); ++i) {
    uint32_t dw0 = 0x00020000 | uint32_t(i);
    if (!fw.answer_parked(aers[i], dw0, Status{})) {
      TB_ERROR("AER CID %u is not parked", aers[i]);
      return false;
    }
    Cqe cqe;
    if (!pf.wait_cqe(0, aers[i], 50000, &cqe)) return false;
    if (cqe.dw0 != dw0) TB_ERROR("parked AER DW0 0x%08x, expected 0x%08x", cqe.dw0, dw0);
  }
  fw.park_hook = nullptr;
  if (!env.wait_idle(100000) || !disable(pf)) return false;
  return pf.enable(32, 32);
}

// Every delay from 0 to 20 cycles, with the AER placed in slots 2 - spread to 2 + spread above the delay
bool park_release_rounds(Env& env, uint64_t spread) {
  env.reset();
  if (!env.pf().enable(32, 32)) return false;
  ParkRace race;
  env.on_cycle = [&race, &env] {
    const LitePort& p = env.pins.fw;
    if (!(p.w_valid && p.w_ready)) return;
    if (p.aw_addr == fwreg::kCtrl && p.w_data == 2) race.ctrl_w = env.cycle;
    if (p.aw_addr == fwreg::kMbxPark) race.park_w = env.cycle;
  };
  for (uint64_t delay = 0; delay <= 20; ++delay)
    for (uint64_t slot = delay + 2 - spread; slot <= delay + 2 + spread; ++slot)
      if (!race_round(env, race, delay, uint32_t(slot))) return false;
  env.on_cycle = nullptr;
  if (!park_limit_free(env)) return false;
  if (!mailbox_room_exact(env, env.pf(), "park_release_race")) return false;
  return settle(env);
}

// The AER in slots 1 to 3 above the delay on the boot build. The client build places it 2 above only, to keep the
// run short, because reaching a low slot there takes a lap of its 256.
bool park_release_race(Env& env, const Args&) { return park_release_rounds(env, env.functions() > 1 ? 0 : 1); }

// The three placements on the client build as well
bool park_release_spread(Env& env, const Args&) { return park_release_rounds(env, 1); }

}  // namespace

const std::vector<TestEntry>& admin_drain_tests() {
  static const std::vector<TestEntry> list = {
      {"adm_room_sqe_error", adm_room_sqe_error, 1'000'000},
      {"adm_room_drain", adm_room_drain, 2'000'000},
      {"adm_room_release", adm_room_release, 1'500'000},
      {"admin_room_drain_parse", admin_room_drain_parse, 3'000'000},
      {"admin_room_quick_enable", admin_room_quick_enable, 2'000'000},
      {"csts_cfs_drain", csts_cfs_drain, 600'000},
      {"abort_drain_stalled", abort_drain_stalled, 600'000},
      {"park_release_race", park_release_race, 1'500'000},
      {"park_release_spread", park_release_spread, 3'000'000},
  };
  return list;
}

}  // namespace sx
