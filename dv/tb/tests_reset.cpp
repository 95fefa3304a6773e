#include <algorithm>
#include <cinttypes>
#include <deque>
#include <map>
#include <memory>
#include <set>

#include "tests.h"

namespace sx {
namespace {

constexpr uint32_t kCcIdle = (6u << 16) | (4u << 20);  // IOSQES 6, IOCQES 4
constexpr uint32_t kCcEnable = 1 | kCcIdle;
constexpr uint32_t kShnNormal = 1u << 14;
constexpr uint32_t kShnAbrupt = 2u << 14;

uint32_t shst(uint32_t csts) { return (csts >> 2) & 3; }

// SETUP
bool create_pair(Env& env, uint16_t qid, uint32_t size) {
  uint32_t vector = qid % uint32_t(env.build.vectors);
  if (!env.create_cq(qid, size, vector)) {
    TB_ERROR("Create I/O CQ %u failed", qid);
    return false;
  }
  if (!env.create_sq(qid, size, qid)) {
    TB_ERROR("Create I/O SQ %u failed", qid);
    return false;
  }
  return true;
}

bool bring_up(Env& env, int queues, uint32_t size) {
  env.reset();
  if (!env.enable()) return false;
  return create_pairs(env, queues, size);
}

// Enough queues of 64 entries to hold more commands than there are slots.
int full_queues(Env& env) { return std::min(env.build.io_queues, std::max(4, env.build.slots / 63 + 1)); }

std::vector<uint16_t> queue_list(int queues) {
  std::vector<uint16_t> list;
  for (int q = 1; q <= queues; ++q) list.push_back(uint16_t(q));
  return list;
}

// TRAFFIC
RefModel::Command& random_command(Env& env, uint16_t sqid, uint32_t max_bytes) {
  if (env.rng.chance(0.1)) return env.driver->post(sqid, make_io(op::kFlush, env.driver->next_cid(sqid), 1, 0, 0, 0, 0));
  uint32_t nsid = env.rng.chance(0.7) ? 1 : 2;
  uint32_t lba_bytes = env.ref->cfg.ns[nsid - 1].lba_bytes();
  uint32_t nlb = uint32_t(env.rng.range(1, std::max<uint32_t>(1, max_bytes / lba_bytes))) - 1;
  uint64_t slba = env.rng.range(0, env.ref->cfg.ns[nsid - 1].nsze - nlb - 1);
  uint8_t opcode = env.rng.chance(0.5) ? op::kRead : op::kWrite;
  uint32_t offset = env.rng.chance(0.5) ? uint32_t(env.rng.range(0, 1023)) * 4 : 0;
  return env.post_rw(sqid, opcode, nsid, slba, nlb, offset);
}

// Posts up to `count` commands on each SQ, as far as the ring has room, and rings.
void load(Env& env, const std::vector<uint16_t>& sqs, uint32_t count, uint32_t max_bytes = 8192) {
  for (uint16_t sqid : sqs) {
    uint32_t room = std::min(count, env.driver->sq_space(sqid));
    for (uint32_t i = 0; i < room; ++i) random_command(env, sqid, max_bytes);
    if (room) env.driver->ring(sqid);
  }
}

bool traffic(Env& env, const std::vector<uint16_t>& sqs, uint32_t count, uint64_t limit = 300'000) {
  load(env, sqs, count);
  return env.wait_idle(limit);
}


bool finish(Env& env) {
  if (!env.wait_idle(300'000)) return false;
  env.run(200);
  return env.check_interrupts() && Report::get().errors == 0;
}

uint16_t submit_admin(Env& env, uint8_t opcode, uint32_t cdw10, uint32_t cdw11 = 0, uint64_t prp1 = 0) {
  uint16_t cid = env.driver->next_cid(0);
  env.driver->post(0, make_admin(opcode, cid, cdw10, cdw11, prp1));
  env.driver->ring(0);
  return cid;
}

RefModel::Command& admin_command(Env& env, uint16_t cid) { return *env.ref->find(0, cid); }

bool expect_cqe(Env& env, uint16_t sqid, uint16_t cid, Status want, const char* what, uint64_t limit = 200000) {
  Cqe cqe;
  if (!env.wait_cqe(sqid, cid, limit, &cqe)) {
    TB_ERROR("no CQE for %s", what);
    return false;
  }
  if (!cqe.status.same_code(want))
    TB_ERROR("%s: status sct %u sc 0x%02x, expected sct %u sc 0x%02x", what, cqe.status.sct, cqe.status.sc, want.sct,
             want.sc);
  return cqe.status.same_code(want);
}

// CONTROLLER STATE
uint32_t poll_csts(Env& env, const std::function<bool(uint32_t)>& done, uint64_t limit, const char* what) {
  uint64_t start = env.cycle;
  for (;;) {
    uint32_t value = env.bar_read32(bar::kCsts);
    if (done(value)) return value;
    if (env.cycle - start > limit) {
      TB_ERROR("timed out after %" PRIu64 " cycles waiting for %s: CSTS 0x%x, FTL holds %s, firmware status 0x%x, "
               "%" PRIu64 " abort-all requests, %" PRIu64 " drain and %" PRIu64 " flush acknowledgements, %" PRIu64
               " host reads open",
               limit, what, value, env.ftl->describe().c_str(), env.fw->last_status, env.ftl->abort_all_count,
               env.fw->drain_acks, env.fw->flush_acks, env.mem->reads_outstanding());
      return ~0u;
    }
  }
}

// No host request may follow, so every model drops the old enable's queues and commands.
void forget_enable(Env& env, const char* reason, bool flr = false) {
  env.mem->enabled = false;
  env.mem->disabled_reason = reason;
  if (!env.mem->idle())
    TB_ERROR("%s with host requests still open (%" PRIu64 " reads)", reason, env.mem->reads_outstanding());
  env.ftl->drain_finished();
  if (size_t held = env.fw->give_up())
    TB_ERROR("%s while firmware still holds %zu admin commands it was never asked to give up", reason, held);
  env.driver->sqs.clear();
  env.driver->cqs.clear();
  env.driver->done.clear();
  env.mem->revoke_all();
  env.ref->clear_queues();
  env.drain_cycle = 0;
  for (auto& vector : env.ref->vectors) {
    if (flr) {
      vector = RefModel::Vector();
      vector.masked = true;
    } else if (vector.programmed) {
      env.mem->grant(vector.address, 4, kAccessWrite);
    }
  }
}

struct DrainMark {
  uint64_t abort_alls = 0;
  uint64_t drain_acks = 0;
  bool firmware_holds = false;  // so the drain cannot end without FW_CTRL[1]
};

DrainMark mark(Env& env) {
  return DrainMark{env.ftl->abort_all_count, env.fw->drain_acks, env.fw->answers_pending() + env.fw->parked() > 0};
}

// Checks what a finished drain owes: one abort-all, and the drain acknowledgement when firmware held admin
// commands. A miss is an error, and the test goes on to show what else happens.
bool drain_owed(Env& env, const DrainMark& before, const char* what) {
  if (env.ftl->abort_all_count != before.abort_alls + 1)
    TB_ERROR("%s: %" PRIu64 " abort-all requests reached the FTL, expected 1", what,
             env.ftl->abort_all_count - before.abort_alls);
  if (env.fw->drain_acks > before.drain_acks) return true;
  // FW_STATUS[6] may end with a short drain when firmware holds nothing.
  uint64_t until = env.cycle + 2000;
  while (env.fw->drain_acks == before.drain_acks && env.cycle < until) env.step();
  if (env.fw->drain_acks == before.drain_acks && before.firmware_holds)
    TB_ERROR("%s: firmware held admin commands and was never asked to give them up (FW_STATUS 0x%x)", what,
             env.fw->last_status);
  return true;
}

bool wait_ready_low(Env& env, const DrainMark& before, const char* what) {
  if (poll_csts(env, [](uint32_t v) { return (v & 1) == 0; }, 100000, "CSTS.RDY to fall in the drain") == ~0u)
    return false;
  forget_enable(env, "CSTS.RDY has fallen after a drain");
  env.ref->drain_ended();
  return drain_owed(env, before, what);
}

bool clear_enable(Env& env, const char* what) {
  DrainMark before = mark(env);
  env.write_cc(kCcIdle);
  return wait_ready_low(env, before, what);
}

// Every slot came back: the FTL must come to hold as many commands as there are slots.
bool all_slots_back(Env& env, const std::vector<uint16_t>& sqs) {
  env.ftl->hold_completions = true;
  for (uint16_t sqid : sqs) {
    uint32_t room = env.driver->sq_space(sqid);
    for (uint32_t i = 0; i < room; ++i)
      env.driver->post(sqid, make_io(op::kFlush, env.driver->next_cid(sqid), 1, 0, 0, 0, 0));
    if (room) env.driver->ring(sqid);
  }
  bool full = env.run_until([&] { return env.ftl->held() >= size_t(env.build.slots); }, 200000,
                            "the FTL to hold every slot after the re-enable");
  if (!full) TB_ERROR("FTL holds %zu of %d slots after the drain", env.ftl->held(), env.build.slots);
  env.ftl->hold_completions = false;
  return full && env.wait_idle(500000);
}

bool flr(Env& env, const char* what) {
  DrainMark before = mark(env);
  env.pins.pcie.flr_req |= 1;
  if (!env.run_until([&] { return (env.pins.flr_done & 1) != 0; }, 100000, "flr_done_o after the FLR request")) {
    TB_ERROR("%s: FTL holds %s", what, env.ftl->describe().c_str());
    return false;
  }
  forget_enable(env, "flr_done_o has risen", true);
  return drain_owed(env, before, what);
}

// The FLR clear list, then flr_done_o follows the request down. AQA is skipped when the test wrote it since.
bool check_flr_state(Env& env, bool aqa_written = false) {
  for (uint32_t v = 0; v < uint32_t(env.build.vectors); ++v) {
    uint32_t entry = bar::kMsixTable + 16 * v;
    uint32_t low = env.bar_read32(entry), high = env.bar_read32(entry + 4), data = env.bar_read32(entry + 8);
    uint32_t control = env.bar_read32(entry + 12);
    if (low || high || data) TB_ERROR("after FLR MSI-X entry %u reads 0x%x 0x%x 0x%x, expected zero", v, low, high, data);
    if (!(control & 1)) TB_ERROR("after FLR MSI-X vector %u is not masked", v);
  }
  for (uint32_t word = 0; word * 32 < uint32_t(env.build.vectors); ++word)
    if (uint32_t pba = env.bar_read32(bar::kMsixPba + 4 * word)) TB_ERROR("after FLR PBA word %u reads 0x%x", word, pba);
  const std::pair<const char*, uint32_t> registers[] = {{"AQA", bar::kAqa}, {"ASQ", bar::kAsq}, {"ASQ high", bar::kAsq + 4},
                                                         {"ACQ", bar::kAcq}, {"ACQ high", bar::kAcq + 4}, {"CC", bar::kCc}};
  for (const auto& reg : registers) {
    if (aqa_written && reg.second == bar::kAqa) continue;
    if (uint32_t value = env.bar_read32(reg.second)) TB_ERROR("after FLR %s reads 0x%x, expected zero", reg.first, value);
  }
  if (env.bar_read32(bar::kCsts) & 1) TB_ERROR("CSTS.RDY set after FLR");
  env.run(200);
  if (!(env.pins.flr_done & 1)) TB_ERROR("flr_done_o fell while the FLR request is still high");
  env.pins.pcie.flr_req &= ~1u;
  return env.run_until([&] { return !(env.pins.flr_done & 1); }, 2000, "flr_done_o to fall after the FLR request");
}

// Tails of traffic and the commands held: a random point in the life of the queues.
void random_point(Env& env) {
  uint64_t pick = env.rng.range(0, 3);
  if (pick == 0) return;
  env.run(env.rng.range(1, pick == 1 ? 600 : pick == 2 ? 4000 : 20000));
}

// RESET UNDER TRAFFIC
// Four or more queues at depth 64 full, CC.EN cleared at a random point, every slot back, then traffic again.
bool test_drain_enable(Env& env, const Args&) {
  int queues = full_queues(env);
  std::vector<uint16_t> sqs = queue_list(queues);
  if (!bring_up(env, queues, 64)) return false;
  for (int round = 0; round < 3; ++round) {
    env.ftl->config.cpl_delay_max = env.rng.chance(0.5) ? 40 : 3000;
    // An admin command held by firmware on two rounds of three, so the drain needs its acknowledgement
    bool held_admin = round != 1;
    if (held_admin) {
      env.fw->hold_answers = true;
      submit_admin(env, op::kGetFeatures, 0x07);
      if (!env.run_until([&] { return env.fw->answers_pending() > 0; }, 50000, "firmware to take Get Features"))
        return false;
    }
    load(env, sqs, 63);
    random_point(env);
    TB_INFO("round %d: CC.EN cleared with %zu commands open, FTL holding %zu", round, env.ref->commands.size(),
            env.ftl->held());
    if (!clear_enable(env, "CC.EN clear")) return false;
    env.fw->hold_answers = false;
    env.run(env.rng.range(0, 500));
    env.ftl->config.cpl_delay_max = 40;
    if (!env.enable() || !create_pairs(env, queues, 64)) return false;
    if (!all_slots_back(env, sqs)) return false;
    if (!traffic(env, sqs, 16)) return false;
  }
  return finish(env);
}

// Normal shutdown: commands already fetched complete, then SHST = 10b and no host access.
bool test_shutdown_normal(Env& env, const Args&) {
  int queues = full_queues(env);
  std::vector<uint16_t> sqs = queue_list(queues);
  if (!bring_up(env, queues, 64)) return false;
  for (int round = 0; round < 2; ++round) {
    load(env, sqs, 63, 4096);
    random_point(env);
    uint64_t flush_acks = env.fw->flush_acks;
    // Commands whose entries arrived before the shutdown, or that reached the FTL, must run to completion.
    std::set<uint32_t> running;
    env.bar->write32_accepted(bar::kCc, kCcEnable | kShnNormal, [&](uint64_t) {
      for (auto& kv : env.ref->commands) {
        const RefModel::Command& cmd = kv.second;
        const RefModel::SqState& sq = env.ref->sqs[cmd.sqid];
        if (cmd.ftl_seen || (cmd.sq_index < sq.entry.size() && sq.entry[cmd.sq_index] == 3)) running.insert(kv.first);
      }
    });
    uint32_t csts = poll_csts(env, [](uint32_t v) { return shst(v) == 2; }, 200000, "CSTS.SHST to read 10b");
    if (csts == ~0u) return false;
    env.mem->enabled = false;
    env.mem->disabled_reason = "CSTS.SHST reads 10b";
    if (!env.mem->idle()) TB_ERROR("SHST reads 10b with host requests open");
    if (!(csts & 1)) TB_ERROR("CSTS.RDY fell in a normal shutdown");
    if (env.fw->flush_acks == flush_acks) TB_ERROR("SHST reads 10b before firmware acknowledged the flush");
    if (env.ftl->held()) TB_ERROR("SHST reads 10b while the FTL holds %s", env.ftl->describe().c_str());
    for (auto& kv : env.ref->commands) {
      const RefModel::Command& cmd = kv.second;
      if (running.count(kv.first) || cmd.ftl_seen)
        TB_ERROR("SHST reads 10b while SQ %u CID %u, fetched before the shutdown or sent to the FTL, has no CQE",
                 cmd.sqid, cmd.cid);
    }
    env.check_interrupts();

    // Doorbells are ignored from here on
    load(env, {1}, 1);
    env.run(3000);
    if (!clear_enable(env, "CC.EN clear after a normal shutdown")) return false;
    if (!env.enable() || !create_pairs(env, queues, 64)) return false;
    if (!traffic(env, sqs, 16)) return false;
  }

  // CC.EN cleared while the shutdown is still under way turns it into a drain
  load(env, sqs, 63, 4096);
  env.run(env.rng.range(0, 2000));
  env.bar->write32(bar::kCc, kCcEnable | kShnNormal);
  env.run(env.rng.range(100, 800));
  uint32_t csts = env.bar_read32(bar::kCsts);
  if (shst(csts) != 1) TB_ERROR("CSTS.SHST reads %u in the middle of a normal shutdown, expected 01b", shst(csts));
  if (!clear_enable(env, "CC.EN clear during a normal shutdown")) return false;
  if (!env.enable() || !create_pairs(env, queues, 64)) return false;
  if (!all_slots_back(env, sqs)) return false;
  if (!traffic(env, sqs, 16)) return false;
  return finish(env);
}

// Abrupt shutdown: drains like CC.EN clear, then SHST = 10b with RDY still set.
bool test_shutdown_abrupt(Env& env, const Args&) {
  int queues = full_queues(env);
  std::vector<uint16_t> sqs = queue_list(queues);
  if (!bring_up(env, queues, 64)) return false;
  for (int round = 0; round < 2; ++round) {
    load(env, sqs, 63);
    random_point(env);
    DrainMark before = mark(env);
    uint32_t aqa = env.bar_read32(bar::kAqa), asq = env.bar_read32(bar::kAsq), acq = env.bar_read32(bar::kAcq);
    env.bar->write32(bar::kCc, kCcEnable | kShnAbrupt);
    uint32_t csts = poll_csts(env, [](uint32_t v) { return shst(v) == 2; }, 100000, "CSTS.SHST to read 10b");
    if (csts == ~0u) return false;
    if (!(csts & 1)) TB_ERROR("CSTS.RDY fell in an abrupt shutdown");
    forget_enable(env, "CSTS.SHST reads 10b after an abrupt shutdown");
    if (!drain_owed(env, before, "abrupt shutdown")) return false;
    if (env.bar_read32(bar::kAqa) != aqa || env.bar_read32(bar::kAsq) != asq || env.bar_read32(bar::kAcq) != acq)
      TB_ERROR("AQA, ASQ or ACQ changed in an abrupt shutdown");

    // A new CC.SHN is ignored until the next enable
    env.bar_write32(bar::kCc, kCcEnable | kShnNormal);
    env.run(500);
    csts = env.bar_read32(bar::kCsts);
    if (shst(csts) != 2 || !(csts & 1)) TB_ERROR("CSTS 0x%x after CC.SHN = 01b following an abrupt shutdown", csts);
    env.run(env.rng.range(0, 2000));
    env.bar->write32(bar::kCc, kCcIdle);
    if (poll_csts(env, [](uint32_t v) { return (v & 1) == 0; }, 100000, "CSTS.RDY to fall after CC.EN clear") == ~0u)
      return false;
    if (!env.enable() || !create_pairs(env, queues, 64)) return false;
    if (!all_slots_back(env, sqs)) return false;
    if (!traffic(env, sqs, 16)) return false;
  }
  return finish(env);
}

// FLR in mid-traffic, then the clear list and a fresh start.
bool test_flr_traffic(Env& env, const Args&) {
  int queues = full_queues(env);
  std::vector<uint16_t> sqs = queue_list(queues);
  if (!bring_up(env, queues, 64)) return false;
  for (int round = 0; round < 2; ++round) {
    load(env, sqs, 63);
    random_point(env);
    if (!flr(env, "FLR") || !check_flr_state(env)) return false;
    if (!env.enable() || !create_pairs(env, queues, 64)) return false;
    if (!all_slots_back(env, sqs)) return false;
    if (!traffic(env, sqs, 16)) return false;
  }
  return finish(env);
}

// Bus master enable low in mid-traffic, then a CC.EN clear with it still low. A request ready to show while it is
// low is a fatal error whose drain holds until the clear, and either way nothing is shown and one drain runs.
bool test_bme_drain(Env& env, const Args&) {
  int queues = full_queues(env);
  std::vector<uint16_t> sqs = queue_list(queues);
  if (!bring_up(env, queues, 64)) return false;
  for (int round = 0; round < 2; ++round) {
    load(env, sqs, 63);
    random_point(env);
    DrainMark before = mark(env);
    size_t events = env.fw->events.size();
    env.pf().set_bus_master(false);
    env.run(env.rng.range(200, 3000));
    bool fatal = (env.bar_read32(bar::kCsts) & 2) != 0;
    if (fatal && env.ftl->abort_all_count != before.abort_alls + 1)
      TB_ERROR("round %d: CSTS.CFS set with %" PRIu64 " abort-all requests", round,
               env.ftl->abort_all_count - before.abort_alls);
    env.write_cc(kCcIdle);
    if (!wait_ready_low(env, before, "CC.EN clear with bus master enable low")) return false;
    bool event = false;
    for (size_t i = events; i < env.fw->events.size(); ++i) event |= env.fw->events[i].code == 10;
    if (fatal && !event) TB_ERROR("round %d: CSTS.CFS was set and no event 10 reached firmware", round);
    std::printf("bme_drain round %d: %s\n", round, fatal ? "fatal error before the clear" : "no request to show");
    env.run(200);
    env.pf().set_bus_master(true);
    env.run(500);
    if (!env.enable() || !create_pairs(env, queues, 64)) return false;
    if (!traffic(env, sqs, 16)) return false;
  }
  return finish(env);
}

// DR-06: the FTL and firmware hold slots when CC.EN clears, and the abort-all is answered late.
bool test_dr06_ftl_held(Env& env, const Args&) {
  int queues = full_queues(env);
  std::vector<uint16_t> sqs = queue_list(queues);
  if (!bring_up(env, queues, 64)) return false;
  for (int round = 0; round < 3; ++round) {
    env.ftl->hold_completions = true;
    env.fw->hold_answers = true;
    submit_admin(env, op::kGetFeatures, 0x07);
    submit_admin(env, op::kGetFeatures, 0x08);
    load(env, sqs, 63, 4096);
    if (!env.run_until([&] { return env.ftl->held() + 2 >= size_t(env.build.slots); }, 300000,
                       "the FTL and firmware to hold every slot"))
      return false;
    env.run(env.rng.range(0, 2000));

    // Completions stay back for 500 cycles after the abort-all, and RDY must stay up meanwhile.
    DrainMark before = mark(env);
    env.ftl->hold_all = true;
    env.bar->write32(bar::kCc, kCcIdle);
    if (!env.run_until([&] { return env.ftl->abort_all_count > before.abort_alls; }, 20000, "the abort-all")) return false;
    uint64_t release = env.cycle + 500;
    while (env.cycle < release) {
      if (env.bar_read32(bar::kCsts) & 1) continue;
      TB_ERROR("CSTS.RDY fell while the FTL still holds %zu slots", env.ftl->held());
      break;
    }
    env.ftl->config.cpl_gap = uint32_t(env.rng.range(0, 8));
    env.ftl->hold_all = false;
    env.ftl->hold_completions = false;
    env.fw->hold_answers = false;
    if (round == 2) {
      // CC.EN set again while RDY is still up: acted on once RDY has fallen
      env.fw->acknowledged = false;
      env.bar->write32(bar::kCc, kCcEnable);
      // RDY may be low only briefly, and an enable acknowledgement shows that it fell.
      if (poll_csts(env, [&](uint32_t v) { return (v & 1) == 0 || env.fw->acknowledged; }, 100000,
                    "CSTS.RDY to fall before the new enable") == ~0u)
        return false;
      HostDriver::Sq admin_sq = env.driver->sqs[0];
      HostDriver::Cq admin_cq = env.driver->cqs[0];
      forget_enable(env, "CSTS.RDY has fallen after a drain");
      if (!drain_owed(env, before, "CC.EN clear with the FTL holding every slot")) return false;
      env.driver->add_cq(0, admin_cq.base, admin_cq.size, 0, true);
      env.driver->add_sq(0, admin_sq.base, admin_sq.size, 0);
      if (poll_csts(env, [](uint32_t v) { return (v & 1) != 0; }, 100000, "CSTS.RDY after the early CC.EN") == ~0u)
        return false;
      env.mem->enabled = true;
    } else {
      if (!wait_ready_low(env, before, "CC.EN clear with the FTL holding every slot")) return false;
      if (!env.enable()) return false;
    }
    env.ftl->config.cpl_gap = 0;
    if (!create_pairs(env, queues, 64)) return false;
    if (!all_slots_back(env, sqs)) return false;
    if (!traffic(env, sqs, 16)) return false;
  }
  return finish(env);
}

// DR-08: requests ready behind bus master enable low, then FLR. The low enable may already have started the
// drain of a fatal error, which the FLR turns into an FLR drain.
bool test_dr08_bme_flr(Env& env, const Args&) {
  int queues = full_queues(env);
  std::vector<uint16_t> sqs = queue_list(queues);
  if (!bring_up(env, queues, 64)) return false;

  // Abort-alls with all_fn seen by the FTL
  auto every_function = std::make_shared<uint64_t>(0);
  auto previous = env.ftl->on_abort;
  env.ftl->on_abort = [every_function, previous](const FtlCmd& cmd, uint64_t cycle) {
    if (cmd.kind == kFtlAbortAll && cmd.all_fn) ++*every_function;
    if (previous) previous(cmd, cycle);
  };

  for (int round = 0; round < 2; ++round) {
    load(env, sqs, 63);
    env.run(env.rng.range(500, 6000));
    env.pf().set_bus_master(false);
    env.run(env.rng.range(500, 3000));
    // An abort-all of a fatal error counts against the drain, and the FLR may send its own with all_fn after it.
    uint64_t early = env.ftl->abort_all_count;
    if (env.bar_read32(bar::kCsts) & 2) early--;
    DrainMark before = mark(env);
    before.abort_alls = early;
    uint64_t every_before = *every_function;
    env.pins.pcie.flr_req |= 1;
    if (!env.run_until([&] { return (env.pins.flr_done & 1) != 0; }, 100000, "flr_done_o after the FLR request")) {
      TB_ERROR("FLR with bus master enable low: FTL holds %s", env.ftl->describe().c_str());
      return false;
    }

    // The PF FLR is the drain of every function, and its abort-all belongs before flr_done_o[0].
    if (env.functions() > 1 && *every_function != every_before + 1)
      TB_ERROR("round %d: %" PRIu64 " abort-all requests with all_fn before flr_done_o[0] rose, expected 1", round,
               *every_function - every_before);
    forget_enable(env, "flr_done_o has risen", true);
    if (env.ftl->abort_all_count == early + 2) before.abort_alls++;
    if (!drain_owed(env, before, "FLR with bus master enable low") || !check_flr_state(env)) return false;
    env.pf().set_bus_master(true);
    if (!env.enable() || !create_pairs(env, queues, 64)) return false;
    if (!traffic(env, sqs, 16)) return false;
  }
  env.ftl->on_abort = previous;
  return finish(env);
}

// DR-09: normal shutdown with an AER parked and coalescing armed. No message may follow SHST = 10b.
bool test_dr09_shutdown_aer(Env& env, const Args&) {
  std::vector<uint16_t> sqs = queue_list(2);
  if (!bring_up(env, 2, 64)) return false;
  env.fw->park_hook = [](const Sqe& sqe) { return sqe.opcode() == op::kAsyncEvent; };
  for (int round = 0; round < 2; ++round) {
    // Threshold 200 and 3,000 cycles, so counts and timers are open when the shutdown starts
    env.fw->lite.write(fwreg::kCfgTick, 100);
    env.fw->lite.write(fwreg::kCfgCoal, 1 | (200u << 8) | (30u << 16));
    uint16_t aer = submit_admin(env, op::kAsyncEvent, 0);
    if (!env.run_until([&] { return env.fw->parked_cid(aer); }, 50000, "the AER to be parked")) return false;
    load(env, sqs, 20);
    if (!wait_io(env)) return false;
    load(env, sqs, 10);
    env.run(env.rng.range(0, 3000));

    uint64_t owed_at_shutdown = 0;
    env.bar->write32_accepted(bar::kCc, kCcEnable | kShnNormal, [&](uint64_t) {
      for (uint16_t q : sqs) owed_at_shutdown += env.ref->vectors[env.ref->cqs[q].vector].since_message;
    });
    uint32_t csts = poll_csts(env, [](uint32_t v) { return shst(v) == 2; }, 100000, "CSTS.SHST to read 10b");
    if (csts == ~0u) return false;
    env.mem->enabled = false;
    env.mem->disabled_reason = "CSTS.SHST reads 10b";
    for (uint16_t q : sqs) {
      const RefModel::Vector& vector = env.ref->vectors[env.ref->cqs[q].vector];
      if (vector.since_message)
        TB_ERROR("SHST reads 10b while vector %u owes a message for %" PRIu64 " coalesced CQEs", env.ref->cqs[q].vector,
                 vector.since_message);
    }
    if (!owed_at_shutdown)
      TB_ERROR("round %d: every coalesced CQE had its message before the shutdown, so the case did not happen", round);
    if (!env.ref->find(0, aer)) TB_ERROR("the parked AER completed in a normal shutdown");
    env.run(env.rng.range(0, 40000));

    // CC.EN clear collects the parked AER
    if (!clear_enable(env, "CC.EN clear after a normal shutdown with an AER parked")) return false;
    if (env.fw->parked()) TB_ERROR("firmware kept %zu parked commands over the drain", env.fw->parked());
    if (!env.enable() || !create_pairs(env, 2, 64)) return false;
  }
  env.fw->lite.write(fwreg::kCfgCoal, 0);
  if (!traffic(env, sqs, 16)) return false;
  return finish(env);
}

// The protocol model's case: CC.EN clear waits for every slot, with the FTL slow to answer the abort-all.
bool test_model_drain_waits_for_slots(Env& env, const Args&) {
  env.reset();
  if (!env.enable() || !env.create_cq(1, 16, 1) || !env.create_sq(1, 16, 1) || !env.create_sq(2, 16, 1)) return false;
  for (int round = 0; round < 2; ++round) {
    env.ftl->hold_completions = true;
    for (int i = 0; i < 3; ++i) random_command(env, uint16_t(1 + i % 2), 4096);
    env.driver->ring(1);
    env.driver->ring(2);
    if (!env.run_until([&] { return env.ftl->held() >= 3; }, 50000, "the FTL to hold three slots")) return false;

    // One more fetch that returns 2,000 cycles late
    uint64_t sqe_done = 0;
    bool sqe_issued = false;
    env.mem->read_latency_hook = [&](const AxiAx& ax, uint64_t latency) {
      if (!is_sqe_id(ax.id)) return latency;
      sqe_issued = true;
      return uint64_t(2000);
    };
    env.mem->on_read_done = [&](const ReadBurst& burst) {
      if (is_sqe_id(burst.id)) sqe_done = env.cycle;
    };
    random_command(env, 2, 4096);
    env.driver->ring(2);
    if (!env.run_until([&] { return sqe_issued; }, 2000, "the late SQE read")) return false;

    DrainMark before = mark(env);
    env.ftl->hold_all = true;
    env.bar->write32(bar::kCc, kCcIdle);
    if (!env.run_until([&] { return env.ftl->abort_all_count > before.abort_alls; }, 20000, "the abort-all")) return false;
    env.run(500);
    env.ftl->config.cpl_gap = 200;
    env.ftl->hold_all = false;
    env.ftl->hold_completions = false;
    if (poll_csts(env, [](uint32_t v) { return (v & 1) == 0; }, 100000, "CSTS.RDY to fall") == ~0u) return false;
    uint64_t fallen = env.cycle;
    if (env.ftl->held()) TB_ERROR("CSTS.RDY fell while the FTL holds %s", env.ftl->describe().c_str());
    if (!sqe_done || sqe_done > fallen) TB_ERROR("CSTS.RDY fell before the late SQE read returned");
    forget_enable(env, "CSTS.RDY has fallen after a drain");
    if (!drain_owed(env, before, "CC.EN clear with slow abort-all completions")) return false;
    env.mem->read_latency_hook = nullptr;
    env.mem->on_read_done = nullptr;
    env.ftl->config.cpl_gap = 0;
    if (!env.enable() || !env.create_cq(1, 16, 1) || !env.create_sq(1, 16, 1) || !env.create_sq(2, 16, 1)) return false;
    if (!traffic(env, {1, 2}, 6)) return false;
  }
  return finish(env);
}

// QUEUE DELETION
// Delete I/O SQ under traffic: its commands end once, before the Delete's CQE, and the other SQs run on.
bool test_delete_sq_traffic(Env& env, const Args&) {
  std::vector<uint16_t> sqs = queue_list(3);
  if (!bring_up(env, 3, 32)) return false;
  for (int round = 0; round < 3; ++round) {
    env.ftl->config.cpl_delay_max = env.rng.chance(0.5) ? 200 : 2500;
    env.ftl->config.xfer_gap = uint32_t(env.rng.range(0, 50));
    uint16_t victim = uint16_t(env.rng.range(1, 3));
    load(env, sqs, 24);
    random_point(env);
    size_t events = env.fw->events.size();
    uint16_t cid = submit_admin(env, op::kDeleteSq, victim);
    env.ref->delete_sq_rung(victim);
    // More entries behind the Delete, on the SQ and beside it
    if (env.rng.chance(0.5)) load(env, {victim}, uint32_t(env.rng.range(1, 4)));
    for (uint16_t q : sqs)
      if (q != victim) load(env, {q}, 4);
    if (!expect_cqe(env, 0, cid, generic(sc::kSuccess), "Delete I/O SQ", 200000)) return false;

    // The deleted SQ's doorbell is ignored and reported
    env.bar_write32(env.driver->sq_doorbell_addr(victim), 1);
    if (!env.run_until(
            [&] {
              for (size_t i = events; i < env.fw->events.size(); ++i)
                if (env.fw->events[i].code == 1 && env.fw->events[i].qid == victim) return true;
              return false;
            },
            5000, "event 1 for the deleted SQ's doorbell"))
      return false;
    env.ftl->config.cpl_delay_max = 40;
    env.ftl->config.xfer_gap = 0;
    if (!env.create_sq(victim, 32, victim)) {
      TB_ERROR("Create I/O SQ %u after its Delete failed", victim);
      return false;
    }
    if (!traffic(env, sqs, 8)) return false;
  }
  return finish(env);
}

// Host requests of one command seen at the ports: open until their last R beat or their B, and none allowed once
// `closed` is set.
struct CommandAccesses {
  std::vector<HostSeg> regions;
  uint64_t chain_page = 0;                       // second list page, 0 for none
  std::map<uint32_t, std::deque<bool>> reads;    // per read ID in issue order: the read is the command's
  struct Write {
    uint64_t addr = 0;
    bool own = false;
    uint32_t open = 0;                           // the command's requests open when this write was issued
  };
  std::deque<Write> writes;                      // one write ID, so B responses come in this order
  uint32_t open = 0;
  uint64_t requests = 0;
  uint64_t chain_read = 0;                       // cycle of the first read of the second list page
  bool closed = false;

  bool hits(const AxiAx& ax) const {
    uint64_t size = 1ull << ax.size;
    uint64_t end = (ax.addr & ~(size - 1)) + uint64_t(ax.len + 1) * size;
    for (const HostSeg& seg : regions)
      if (ax.addr < seg.addr + seg.length && seg.addr < end) return true;
    return false;
  }

  void observe(const Pins& pins, uint64_t cycle) {
    if (pins.host.ar_valid && pins.host.ar_ready) {
      const AxiAx& ax = pins.host.ar;
      bool own = !is_sqe_id(ax.id) && hits(ax);
      reads[ax.id].push_back(own);
      if (own) request(ax, "read", cycle);
      if (own && is_list_id(ax.id) && chain_page && ax.addr / kPage == chain_page / kPage && !chain_read)
        chain_read = cycle;
    }
    if (pins.host.aw_valid && pins.host.aw_ready) {
      bool own = hits(pins.host.aw);
      writes.push_back(Write{pins.host.aw.addr, own, open});
      if (own) request(pins.host.aw, "write", cycle);
    }
    if (pins.host.r_valid && pins.host.r_ready && pins.host.r.last) {
      std::deque<bool>& fifo = reads[pins.host.r.id];
      if (!fifo.empty()) {
        if (fifo.front()) open--;
        fifo.pop_front();
      }
    }
    if (pins.host.b_valid && pins.host.b_ready && !writes.empty()) {
      if (writes.front().own) open--;
      writes.pop_front();
    }
  }

  void request(const AxiAx& ax, const char* kind, uint64_t cycle) {
    open++;
    requests++;
    if (closed)
      TB_ERROR("host %s id %u at 0x%llx in cycle %llu touches the deleted SQ's command after the Delete's CQE", kind,
               ax.id, (unsigned long long)ax.addr, (unsigned long long)cycle);
  }

  // Requests of the command still open when the write at `addr` was issued, or -1 if no such write is open.
  int64_t open_at_write(uint64_t addr, uint32_t beat_bytes) const {
    for (auto it = writes.rbegin(); it != writes.rend(); ++it)
      if ((it->addr & ~uint64_t(beat_bytes - 1)) == (addr & ~uint64_t(beat_bytes - 1))) return it->open;
    return -1;
  }
};

// One 128 KiB command over a PRP list whose first line holds two entries, asked for in requests of 8,704 bytes,
// one at a time and at least 1,500 cycles apart. The first request walks from entry 0 to entry 1, and the walker
// reads the next line ahead as soon as the first line arrives, though the request needs only 4,608 bytes more.
// List reads take 590 to 600 cycles, SQE reads 20 to 40 and data reads 100, and the Delete is rung at that read
// ahead, so the command ends with it still in flight. `in_flight` tells whether the FTL completion found a list
// read of the command open.
bool prefetch_round(Env& env, int round, bool& in_flight) {
  FtlConfig saved = env.ftl->config;
  env.ftl->config.shuffle = false;
  env.ftl->config.chunk_min = env.ftl->config.chunk_max = 8704;
  env.ftl->config.max_transfers = 1;
  env.ftl->config.xfer_gap = 1500;
  env.mem->read_latency_hook = [&env](const AxiAx& ax, uint64_t) -> uint64_t {
    if (is_list_id(ax.id)) return env.rng.range(590, 600);
    if (is_sqe_id(ax.id)) return env.rng.range(20, 40);
    return 100;
  };
  if (!env.run_until([&] { return env.mem->idle(); }, 20000, "a quiet host bus")) return false;
  CommandAccesses watch;
  uint8_t opcode = round == 9 ? op::kWrite : op::kRead;
  uint32_t list_offset = uint32_t(env.rng.range(0, (kPage - 31 * 8) / 64 - 1)) * 64 + 48;
  RefModel::Command& cmd = env.post_rw(1, opcode, 1, env.rng.range(0, (1u << 20) - 256), 255, 0, list_offset);
  uint16_t cid = cmd.cid;
  uint32_t key = RefModel::key(1, cid);
  std::vector<uint64_t> pages = cmd.pages;
  cmd.pages.clear();
  watch.regions = cmd.pred.map;
  watch.regions.insert(watch.regions.end(), cmd.pred.list_bytes.begin(), cmd.pred.list_bytes.end());

  // List reads of the command by ID in issue order
  std::map<uint32_t, std::deque<bool>> list_reads;
  uint32_t list_open = 0, list_issued = 0;
  uint32_t trigger = 2;
  uint64_t ahead = 0;  // cycle of the list read that rang the Delete
  env.on_cycle = [&] {
    watch.observe(env.pins, env.cycle);
    const AxiPort& host = env.pins.host;
    if (host.ar_valid && host.ar_ready && is_list_id(host.ar.id)) {
      bool own = watch.hits(host.ar);
      list_issued += own;
      if (own && list_issued == trigger) ahead = env.cycle;
      list_reads[host.ar.id].push_back(own);
      list_open += own;
    }
    if (host.r_valid && host.r_ready && host.r.last && is_list_id(host.r.id)) {
      std::deque<bool>& fifo = list_reads[host.r.id];
      if (!fifo.empty()) {
        list_open -= fifo.front();
        fifo.pop_front();
      }
    }
  };
  uint32_t open_at_completion = 0;
  uint64_t completed = 0;
  env.ftl->on_completion_sent = [&](uint64_t cycle) {
    if (env.ftl->last_cpl_key != key) return;
    completed = cycle;
    open_at_completion = list_open;
  };
  env.driver->ring(1);
  if (!env.run_until([&] { return ahead != 0 || completed != 0; }, 200000, "a list read of the command")) return false;

  uint16_t del = submit_admin(env, op::kDeleteSq, 1);
  env.ref->delete_sq_rung(1);
  int64_t open_at_cqe = -2;
  uint64_t cqe_cycle = 0;
  env.on_cqe = [&](uint16_t cqid, uint32_t index, const Cqe& cqe, uint64_t cycle) {
    if (cqid != 0 || cqe.cid != del) return;
    open_at_cqe = watch.open_at_write(env.ref->cqs[0].base + uint64_t(index) * 16, uint32_t(env.build.beat_bytes));
    cqe_cycle = cycle;
    watch.closed = true;
  };
  if (!expect_cqe(env, 0, del, generic(sc::kSuccess), "Delete I/O SQ 1 with a list read ahead in flight", 300000))
    return false;
  if (open_at_cqe != 0)
    TB_ERROR("round %d: the Delete's CQE was issued with %lld host requests of SQ 1 CID %u still open", round,
             (long long)open_at_cqe, cid);
  in_flight = ahead && completed && open_at_completion > 0;
  std::printf("delete_sq_walk round %d: %s of 128 KiB in 8,704-byte requests, %s%u, %u of its list reads open at its "
              "FTL completion, the Delete's CQE %" PRIu64 " cycles after that completion\n",
              round, opcode == op::kRead ? "read" : "write",
              ahead ? "Delete rung at its list read " : "fewer list reads than ", trigger, open_at_completion,
              completed && cqe_cycle > completed ? cqe_cycle - completed : 0);
  env.run(3000);
  env.on_cqe = nullptr;
  env.on_cycle = nullptr;
  env.ftl->on_completion_sent = nullptr;
  env.mem->read_latency_hook = nullptr;
  env.ftl->config = saved;
  for (uint64_t page : pages) env.driver->free_pages(page, 1);
  if (!env.create_sq(1, 32, 1)) {
    TB_ERROR("Create I/O SQ 1 after its Delete failed");
    return false;
  }
  return true;
}

// Delete I/O SQ while a 128 KiB transfer over a chained PRP list is being walked, at a different point of the walk
// in each round. Every host request of the command must end before the Delete's CQE is issued, and none may follow.
bool test_delete_sq_walk(Env& env, const Args&) {
  std::vector<uint16_t> sqs = queue_list(2);
  if (!bring_up(env, 2, 32)) return false;
  FtlConfig saved = env.ftl->config;
  env.ftl->config.shuffle = false;
  const std::pair<uint64_t, uint64_t> delays[] = {{0, 100}, {300, 1200}, {1200, 3000}, {0, 4000}, {2000, 6000},
                                                  {0, 600},  {600, 2000}, {2000, 5000}};
  for (int round = 0; round < 8; ++round) {
    // One request for the whole command, or 4 KiB requests in order, so that a list line is read ahead for the
    // next request when the abort of the SQ stops them.
    bool pieces = round >= 5;
    env.ftl->config.chunk_min = env.ftl->config.chunk_max = pieces ? 4096 : 131072;
    // The watch pairs R and B with requests it has seen, so it starts on a quiet bus.
    if (!env.run_until([&] { return env.mem->idle(); }, 20000, "a quiet host bus")) return false;
    CommandAccesses watch;
    env.on_cycle = [&] { watch.observe(env.pins, env.cycle); };
    uint8_t opcode = (round + env.options.seed) % 2 ? op::kWrite : op::kRead;
    uint32_t offset = env.rng.chance(0.5) ? uint32_t(env.rng.range(0, 1023)) * 4 : 0;
    uint32_t first_page_entries = uint32_t(env.rng.range(4, 24));
    RefModel::Command& cmd =
        env.post_rw(1, opcode, 1, env.rng.range(0, (1u << 20) - 256), 255, offset, uint32_t(kPage) - 8 * first_page_entries);
    uint16_t cid = cmd.cid;
    std::vector<uint64_t> pages = cmd.pages;
    cmd.pages.clear();  // never handed to a later command, so a late request still shows
    watch.regions = cmd.pred.map;
    watch.regions.insert(watch.regions.end(), cmd.pred.list_bytes.begin(), cmd.pred.list_bytes.end());
    if (cmd.pred.list_bytes.size() > 1) watch.chain_page = cmd.pred.list_bytes.back().addr;
    env.driver->ring(1);
    load(env, {2}, 8);
    if (!env.run_until([&] { return watch.requests > 0; }, 50000, "the walk to start")) return false;
    uint64_t walk_start = env.cycle;
    env.run(env.rng.range(delays[round].first, delays[round].second));
    uint64_t rung = env.cycle;
    bool chain_pending = watch.chain_page && !watch.chain_read;
    uint32_t open_at_delete = watch.open;

    uint16_t del = submit_admin(env, op::kDeleteSq, 1);
    env.ref->delete_sq_rung(1);
    int64_t open_at_cqe = -2;
    uint64_t cqe_cycle = 0;
    env.on_cqe = [&](uint16_t cqid, uint32_t index, const Cqe& cqe, uint64_t cycle) {
      if (cqid != 0 || cqe.cid != del) return;
      open_at_cqe = watch.open_at_write(env.ref->cqs[0].base + uint64_t(index) * 16, uint32_t(env.build.beat_bytes));
      cqe_cycle = cycle;
      watch.closed = true;
    };
    if (!expect_cqe(env, 0, del, generic(sc::kSuccess), "Delete I/O SQ 1 during the walk", 300000)) return false;
    if (open_at_cqe != 0)
      TB_ERROR("round %d: the Delete's CQE was issued with %lld host requests of SQ 1 CID %u still open", round,
               (long long)open_at_cqe, cid);
    std::printf("delete_sq_walk round %d: %s of 128 KiB in %s, Delete rung %" PRIu64
                " cycles into the walk, %u of its requests open%s, its CQE %" PRIu64 " cycles later\n",
                round, opcode == op::kRead ? "read" : "write", pieces ? "4 KiB requests" : "one request",
                rung - walk_start, open_at_delete,
                chain_pending ? " and the second list page not yet read" : "", cqe_cycle - rung);
    env.run(3000);
    env.on_cqe = nullptr;
    env.on_cycle = nullptr;
    for (uint64_t page : pages) env.driver->free_pages(page, 1);
    if (!env.create_sq(1, 32, 1)) {
      TB_ERROR("Create I/O SQ 1 after its Delete failed");
      return false;
    }
    if (!traffic(env, sqs, 4)) return false;
  }

  // A list line read ahead for the next request is still in flight when the abort of the SQ ends the command, so
  // only the wait for the SQ's list reads keeps the Delete's CQE behind it.
  int reached = 0;
  for (int round = 8; round < 11; ++round) {
    bool in_flight = false;
    if (!prefetch_round(env, round, in_flight)) return false;
    reached += in_flight;
    if (!traffic(env, sqs, 4)) return false;
  }
  if (!reached) TB_ERROR("no round ended its command with a list line read in flight");
  env.ftl->config = saved;
  return finish(env);
}

// Delete I/O CQ with and without SQs attached, and the identifier checks of both Deletes.
bool test_delete_cq(Env& env, const Args&) {
  std::vector<uint16_t> sqs = queue_list(2);
  if (!bring_up(env, 2, 32)) return false;
  if (!env.create_sq(3, 32, 2)) return false;
  uint16_t past = uint16_t(env.build.io_queues + 1);
  struct Case {
    uint8_t opcode;
    uint16_t qid;
    Status want;
    const char* what;
  };
  const Case checks[] = {
      {op::kDeleteCq, 1, specific(sc::kInvalidQdelete), "Delete I/O CQ 1 with SQ 1 attached"},
      {op::kDeleteCq, 2, specific(sc::kInvalidQdelete), "Delete I/O CQ 2 with SQs 2 and 3 attached"},
      {op::kDeleteSq, 0, specific(sc::kInvalidQid), "Delete I/O SQ 0"},
      {op::kDeleteCq, 0, specific(sc::kInvalidQid), "Delete I/O CQ 0"},
      {op::kDeleteSq, past, specific(sc::kInvalidQid), "Delete I/O SQ past the queue count"},
      {op::kDeleteCq, past, specific(sc::kInvalidQid), "Delete I/O CQ past the queue count"},
      {op::kDeleteSq, 5, specific(sc::kInvalidQid), "Delete I/O SQ 5, never created"},
      {op::kDeleteCq, 5, specific(sc::kInvalidQid), "Delete I/O CQ 5, never created"},
  };
  for (const Case& check : checks) {
    load(env, sqs, 6);
    uint16_t cid = submit_admin(env, check.opcode, check.qid);
    if (!expect_cqe(env, 0, cid, check.want, check.what)) return false;
  }
  if (!env.wait_idle(300000)) return false;

  // CQ 2: one SQ gone is not enough
  uint16_t cid = submit_admin(env, op::kDeleteSq, 3);
  if (!expect_cqe(env, 0, cid, generic(sc::kSuccess), "Delete I/O SQ 3")) return false;
  cid = submit_admin(env, op::kDeleteCq, 2);
  if (!expect_cqe(env, 0, cid, specific(sc::kInvalidQdelete), "Delete I/O CQ 2 with SQ 2 attached")) return false;
  load(env, {2}, 8);
  cid = submit_admin(env, op::kDeleteSq, 2);
  env.ref->delete_sq_rung(2);
  if (!expect_cqe(env, 0, cid, generic(sc::kSuccess), "Delete I/O SQ 2 under traffic", 300000)) return false;
  cid = submit_admin(env, op::kDeleteCq, 2);
  if (!expect_cqe(env, 0, cid, generic(sc::kSuccess), "Delete I/O CQ 2 with no SQ left")) return false;
  cid = submit_admin(env, op::kDeleteCq, 2);
  if (!expect_cqe(env, 0, cid, specific(sc::kInvalidQid), "Delete I/O CQ 2 a second time")) return false;
  cid = submit_admin(env, op::kCreateSq, 2 | (31u << 16), 1 | (2u << 16));
  if (!expect_cqe(env, 0, cid, specific(sc::kCqInvalid), "Create I/O SQ on the deleted CQ 2")) return false;

  // A CQ that never had an SQ, and CQ 2 built again from a fresh tail and phase
  if (!env.create_cq(4, 16, 4 % uint32_t(env.build.vectors))) return false;
  cid = submit_admin(env, op::kDeleteCq, 4);
  if (!expect_cqe(env, 0, cid, generic(sc::kSuccess), "Delete I/O CQ 4, never used")) return false;
  if (!create_pair(env, 2, 16)) return false;
  if (!traffic(env, sqs, 40)) return false;
  return finish(env);
}

// Create of a queue that exists, and Delete and Create of one SQ in one doorbell, under traffic.
bool test_queue_create_delete(Env& env, const Args&) {
  std::vector<uint16_t> sqs = queue_list(2);
  if (!bring_up(env, 2, 32)) return false;
  for (int round = 0; round < 3; ++round) {
    load(env, sqs, 20);
    env.run(env.rng.range(0, 2000));
    uint16_t cid = submit_admin(env, op::kCreateSq, 1 | (31u << 16), 1 | (1u << 16), env.driver->alloc_pages(1));
    if (!expect_cqe(env, 0, cid, specific(sc::kInvalidQid), "Create I/O SQ 1 that exists")) return false;
    cid = submit_admin(env, op::kCreateCq, 2 | (31u << 16), 1 | 2 | (2u << 16), env.driver->alloc_pages(1));
    if (!expect_cqe(env, 0, cid, specific(sc::kInvalidQid), "Create I/O CQ 2 that exists")) return false;
    cid = submit_admin(env, op::kDeleteCq, 2);
    if (!expect_cqe(env, 0, cid, specific(sc::kInvalidQdelete), "Delete I/O CQ 2 under traffic")) return false;

    // Delete SQ 1 and create it again in the same doorbell
    load(env, {1}, 8);
    uint64_t base = env.driver->alloc_pages(1);
    uint16_t del = env.driver->next_cid(0);
    env.driver->post(0, make_admin(op::kDeleteSq, del, 1, 0));
    uint16_t create = env.driver->next_cid(0);
    RefModel::Command& create_cmd = env.driver->post(0, make_admin(op::kCreateSq, create, 1 | (31u << 16), 1 | (1u << 16), base));
    // Admin commands run one at a time, so the Create finds SQ 1 deleted. The model predicted it at posting.
    create_cmd.forced = generic(sc::kSuccess);
    env.driver->ring(0);
    env.ref->delete_sq_rung(1);
    if (!expect_cqe(env, 0, del, generic(sc::kSuccess), "Delete I/O SQ 1", 300000)) return false;
    Cqe cqe;
    if (!env.wait_cqe(0, create, 100000, &cqe)) return false;
    if (cqe.status.ok())
      env.driver->add_sq(1, base, 32, 1);
    else if (!env.create_sq(1, 32, 1))
      return false;
    if (!traffic(env, sqs, 12)) return false;
  }
  return finish(env);
}

// The protocol model's case: the Delete's CQE follows the aborted CQE, with the write mux stalled.
bool test_model_delete_sq_order(Env& env, const Args&) {
  env.reset();
  if (!env.enable() || !env.create_cq(1, 3, 1) || !env.create_sq(1, 8, 1) || !env.create_sq(2, 8, 1)) return false;
  env.ftl->hold_completions = true;
  env.driver->sqs[1].next_cid = 5;
  RefModel::Command& read = env.post_rw(1, op::kRead, 1, 100, 7, 0);
  uint16_t read_cid = read.cid;
  env.driver->ring(1);
  if (!env.run_until([&] { return env.ftl->held() == 1; }, 50000, "the FTL to hold CID 5")) return false;
  env.run(2000);

  double aw_ready = env.mem->config.aw_ready;
  auto previous = env.ftl->on_abort;
  env.ftl->on_abort = [&, previous](const FtlCmd& cmd, uint64_t cycle) {
    previous(cmd, cycle);
    if (cmd.kind == kFtlAbortSq) env.mem->config.aw_ready = 0.02;
  };
  uint64_t read_cqe = 0, delete_cqe = 0;
  uint16_t del = submit_admin(env, op::kDeleteSq, 1);
  env.ref->delete_sq_rung(1);
  env.on_cqe = [&](uint16_t, uint32_t, const Cqe& cqe, uint64_t cycle) {
    if (cqe.sqid == 1 && cqe.cid == read_cid) {
      read_cqe = cycle;
      env.mem->config.aw_ready = aw_ready;
    }
    if (cqe.sqid == 0 && cqe.cid == del) delete_cqe = cycle;
  };
  if (!expect_cqe(env, 0, del, generic(sc::kSuccess), "Delete I/O SQ 1", 100000)) return false;
  if (!read_cqe) TB_ERROR("Delete I/O SQ 1 completed with no CQE for CID 5");
  else if (read_cqe > delete_cqe) TB_ERROR("CQE for CID 5 landed after the Delete's CQE");
  env.on_cqe = nullptr;
  env.ftl->on_abort = previous;
  env.mem->config.aw_ready = aw_ready;
  env.ftl->hold_completions = false;
  if (!traffic(env, {2}, 2)) return false;
  return finish(env);
}

// The protocol model's case: a transfer asked for after the abort of its SQ is aborted, and so is the CQE.
bool test_model_delete_sq_aborted_transfer(Env& env, const Args&) {
  env.reset();
  if (!env.enable() || !create_pair(env, 1, 8) || !create_pair(env, 2, 8)) return false;
  env.ftl->ignore_abort_sq = true;
  bool open = false;
  env.ftl->may_transfer = [&](const RefModel::Command& cmd) { return open || cmd.sqid != 1; };
  env.driver->sqs[1].next_cid = 3;
  std::vector<HostSeg> map = env.post_rw(1, op::kRead, 1, 64, 7, 0).pred.map;
  env.driver->ring(1);
  if (!env.run_until([&] { return env.ftl->held() == 1; }, 50000, "the FTL to hold CID 3")) return false;
  env.run(1000);

  auto previous = env.ftl->on_abort;
  env.ftl->on_abort = [&, previous](const FtlCmd& cmd, uint64_t cycle) {
    previous(cmd, cycle);
    if (cmd.kind != kFtlAbortSq) return;
    // No write may reach CID 3's buffer now: its transfer has not been asked for yet.
    for (const HostSeg& seg : map) env.mem->revoke(seg.addr, seg.length, kAccessWrite);
    open = true;
  };
  uint16_t del = submit_admin(env, op::kDeleteSq, 1);
  env.ref->delete_sq_rung(1);
  uint64_t transfers = env.ftl->transfers;
  if (!expect_cqe(env, 0, del, generic(sc::kSuccess), "Delete I/O SQ 1", 100000)) return false;
  if (env.ftl->transfers == transfers) TB_ERROR("the late transfer for CID 3 was never taken");
  env.ftl->on_abort = previous;
  env.ftl->may_transfer = nullptr;
  env.ftl->ignore_abort_sq = false;
  if (!traffic(env, {2}, 4)) return false;
  return finish(env);
}

// ABORT
// Abort of a command waiting for dispatch, held by the FTL, mid-transfer and already completed, a fifth
// Abort while four are out, all beside traffic on SQ 2.
bool test_abort(Env& env, const Args&) {
  if (!bring_up(env, 2, 32)) return false;
  auto abort_of = [&](uint16_t sqid, uint16_t cid, std::vector<uint32_t> dw0) {
    uint16_t abort = submit_admin(env, op::kAbort, sqid | (uint32_t(cid) << 16));
    admin_command(env, abort).dw0_legal = dw0;
    return abort;
  };

  for (int round = 0; round < 2; ++round) {
    // Waiting: dispatch is stalled by the FTL
    // The SQ 2 commands arrive first and fill the descriptor buffer, so the SQ 1 commands wait in the table,
    // where the Abort is compared with them.
    load(env, {2}, 10);
    env.ftl->config.cmd_ready = 0.0;
    if (!env.run_until([&] { return env.ref->sq_fetch_head(2) == env.driver->sqs[2].tail; }, 20000,
                       "the SQ 2 entries to arrive"))
      return false;
    env.run(50);
    std::vector<uint16_t> cids;
    for (int i = 0; i < 3; ++i) cids.push_back(random_command(env, 1, 8192).cid);
    env.driver->ring(1);
    env.run(3000);
    RefModel::Command* waiting = env.ref->find(1, cids[1]);
    if (!waiting) {
      TB_ERROR("SQ 1 CID %u completed while dispatch was stalled", cids[1]);
      return false;
    }
    waiting->forced = generic(sc::kAbortRequested);
    uint16_t abort = abort_of(1, cids[1], {0});
    bool reached = false;
    env.on_cqe = [&](uint16_t, uint32_t, const Cqe& cqe, uint64_t) {
      RefModel::Command* cmd = env.ref->find(cqe.sqid, cqe.cid);
      if (cqe.sqid == 1 && cqe.cid == cids[1] && cmd) reached = cmd->ftl_seen;
    };
    env.run(3000);
    env.ftl->config.cmd_ready = 0.9;
    if (!expect_cqe(env, 0, abort, generic(sc::kSuccess), "Abort of a waiting command")) return false;
    if (!env.wait_idle(300000)) return false;
    if (reached) TB_ERROR("SQ 1 CID %u reached the FTL although it was waiting when the Abort arrived", cids[1]);
    env.on_cqe = nullptr;

    // Held by the FTL, data moved
    load(env, {2}, 10);
    env.ftl->hold_completions = true;
    RefModel::Command& held = random_command(env, 1, 8192);
    uint16_t held_cid = held.cid;
    env.driver->ring(1);
    if (!env.run_until([&] { RefModel::Command* cmd = env.ref->find(1, held_cid); return cmd && cmd->ftl_seen; }, 50000,
                       "the FTL to take the command"))
      return false;
    env.run(3000);
    env.ref->find(1, held_cid)->forced = generic(sc::kAbortRequested);
    abort = abort_of(1, held_cid, {0});
    if (!expect_cqe(env, 0, abort, generic(sc::kSuccess), "Abort of a command held by the FTL")) return false;
    env.ftl->hold_completions = false;
    if (!env.wait_idle(300000)) return false;

    // Mid-transfer: 64 KiB read in 4 KiB pieces, 300 cycles apart
    env.ftl->config.xfer_gap = 300;
    env.ftl->config.chunk_min = env.ftl->config.chunk_max = 4096;
    env.ftl->hold_completions = true;
    RefModel::Command& moving = env.post_rw(1, op::kRead, 1, env.rng.range(0, 1000), 127, 0);
    uint16_t moving_cid = moving.cid;
    env.driver->ring(1);
    uint64_t transfers = env.ftl->transfers;
    if (!env.run_until([&] { return env.ftl->transfers > transfers + 1; }, 50000, "the first transfers")) return false;
    env.ref->find(1, moving_cid)->forced = generic(sc::kAbortRequested);
    abort = abort_of(1, moving_cid, {0});
    if (!expect_cqe(env, 0, abort, generic(sc::kSuccess), "Abort of a command mid-transfer")) return false;
    env.ftl->hold_completions = false;
    env.ftl->config.xfer_gap = 0;
    env.ftl->config.chunk_min = 512;
    env.ftl->config.chunk_max = 8192;
    if (!env.wait_idle(300000)) return false;

    // Already completed: not found
    RefModel::Command& done = random_command(env, 1, 4096);
    uint16_t done_cid = done.cid;
    env.driver->ring(1);
    if (!env.wait_cqe(1, done_cid, 100000)) return false;
    abort = abort_of(1, done_cid, {1});
    if (!expect_cqe(env, 0, abort, generic(sc::kSuccess), "Abort of a completed command")) return false;

    // Not fetched yet: not aborted, and it runs once its doorbell is rung
    RefModel::Command& later = random_command(env, 1, 4096);
    uint16_t later_cid = later.cid;
    abort = abort_of(1, later_cid, {1});
    if (!expect_cqe(env, 0, abort, generic(sc::kSuccess), "Abort of a command not fetched yet")) return false;
    env.driver->ring(1);
    if (!expect_cqe(env, 1, later_cid, generic(sc::kSuccess), "command rung after its Abort completed")) return false;

    // Four Aborts held at the FTL, then a fifth
    env.ftl->hold_completions = true;
    env.ftl->hold_abort_answers = true;
    std::vector<uint16_t> targets;
    for (int i = 0; i < 5; ++i)
      targets.push_back(env.driver->post(1, make_io(op::kFlush, env.driver->next_cid(1), 1, 0, 0, 0, 0)).cid);
    env.driver->ring(1);
    if (!env.run_until([&] { return env.ftl->held() >= 5; }, 50000, "the FTL to hold five flushes")) return false;
    size_t requests = env.ftl->abort_requests.size();
    std::vector<uint16_t> aborts;
    for (int i = 0; i < 4; ++i) {
      env.ref->find(1, targets[size_t(i)])->forced = generic(sc::kAbortRequested);
      aborts.push_back(abort_of(1, targets[size_t(i)], {0}));
    }
    if (!env.run_until([&] { return env.ftl->abort_requests.size() >= requests + 4; }, 50000,
                       "four abort requests at the FTL"))
      return false;
    uint16_t fifth = abort_of(1, targets[4], {0, 1});
    admin_command(env, fifth).forced = specific(sc::kAbortLimit);
    if (!expect_cqe(env, 0, fifth, specific(sc::kAbortLimit), "fifth Abort with four outstanding", 50000)) return false;
    env.ftl->hold_abort_answers = false;
    for (uint16_t cid : aborts)
      if (!expect_cqe(env, 0, cid, generic(sc::kSuccess), "Abort answered by the FTL")) return false;
    env.ftl->hold_completions = false;
    if (!env.wait_idle(300000)) return false;
  }
  return finish(env);
}

// RESET EDGES
// CC.EN clear and FLR in mid-traffic, with a BAR0 write, a firmware write and an FTL transfer presented in
// the first cycle after RDY reads 0 and after flr_done_o rises.
bool test_drain_first_cycle(Env& env, const Args&) {
  std::vector<uint16_t> sqs = queue_list(2);
  if (!bring_up(env, 2, 32)) return false;
  for (int round = 0; round < 4; ++round) {
    bool use_flr = round % 2 == 1;
    load(env, sqs, 24, 16384);
    env.run(env.rng.range(200, 3000));

    // Firmware holds no admin command, so the drain needs no FW_CTRL[1] from it. With its interrupt off it does not
    // poll FW_STATUS through the drain, and its port is free for the write in the first cycle after.
    bool quiet = false;
    env.fw->lite.write(fwreg::kIrqEn, 0, [&](uint32_t, uint32_t) { quiet = true; });
    if (!env.run_until([&] { return quiet && env.fw->idle(); }, 5000, "firmware to stop taking interrupts"))
      return false;
    DrainMark before = mark(env);
    if (use_flr) {
      env.pins.pcie.flr_req |= 1;
      if (!env.run_until([&] { return (env.pins.flr_done & 1) != 0; }, 100000, "flr_done_o")) return false;
      forget_enable(env, "flr_done_o has risen", true);
    } else {
      env.bar->write32(bar::kCc, kCcIdle);
      if (poll_csts(env, [](uint32_t v) { return (v & 1) == 0; }, 100000, "CSTS.RDY to fall") == ~0u) return false;
      forget_enable(env, "CSTS.RDY has fallen after a drain");
    }

    uint32_t aqa = uint32_t(env.rng.range(1, 63)) | uint32_t(env.rng.range(1, 63)) << 16;
    uint32_t mdts = uint32_t(env.rng.range(1, 6));
    bool bar_done = false, fw_done = false;
    uint32_t xfer_status = 99;
    size_t events = env.fw->events.size();
    // The firmware port must be idle before the write is queued, or the write is not the next access on it.
    bool fw_free = env.fw->lite.idle();
    env.bar->write32(bar::kAqa, aqa, [&](uint64_t, uint32_t, uint64_t) { bar_done = true; });
    env.fw->lite.write(fwreg::kCfgMdts, mdts, [&](uint32_t, uint32_t) { fw_done = true; });
    FtlXfer xfer;
    xfer.slot = uint32_t(env.rng.range(0, env.build.slots - 1));
    xfer.to_host = env.rng.chance(0.5);
    xfer.sram_addr = 0x2000;
    xfer.length = 512;
    env.ftl->raw_transfer(xfer, [&](const FtlDone& done, uint64_t) { xfer_status = done.status; });
    env.step();
    if (!fw_free)
      TB_ERROR("round %d: the firmware port was busy when the %s ended, so its write was not made in the first cycle",
               round, use_flr ? "FLR" : "drain");
    if (!env.pins.bar.aw_valid || !env.pins.xfer_valid || !env.pins.fw.aw_valid)
      TB_ERROR("round %d: requests not presented in the first cycle after the %s", round, use_flr ? "FLR" : "drain");

    // Firmware interrupts on again, and the enable acknowledgement it would have dropped at the drain
    env.fw->lite.write(fwreg::kIrqEn, 0x4f);
    env.fw->acknowledged = false;
    if (!env.run_until([&] { return bar_done && fw_done && xfer_status != 99; }, 5000, "accesses after the drain"))
      return false;
    if (xfer_status != kXferProtocol)
      TB_ERROR("round %d: transfer for unowned slot %u answered %u, expected 4", round, xfer.slot, xfer_status);
    if (!env.run_until(
            [&] {
              for (size_t i = events; i < env.fw->events.size(); ++i)
                if (env.fw->events[i].code == 6) return true;
              return false;
            },
            5000, "event 6 for the transfer"))
      return false;
    if (env.bar_read32(bar::kAqa) != aqa) TB_ERROR("round %d: AQA written in the first cycle reads back wrong", round);
    uint32_t mdts_read = 0;
    bool got = false;
    env.fw->lite.read(fwreg::kCfgMdts, [&](uint32_t value, uint32_t) {
      mdts_read = value;
      got = true;
    });
    if (!env.run_until([&] { return got; }, 1000, "CFG_MDTS read")) return false;
    if ((mdts_read & 0xf) != mdts) TB_ERROR("round %d: CFG_MDTS written in the first cycle reads %u", round, mdts_read);
    env.fw->lite.write(fwreg::kCfgMdts, 0);
    if (!drain_owed(env, before, use_flr ? "FLR" : "CC.EN clear")) return false;
    if (use_flr && !check_flr_state(env, true)) return false;
    if (!env.enable() || !create_pairs(env, 2, 32)) return false;
    if (!traffic(env, sqs, 8)) return false;
  }
  return finish(env);
}

// QUEUE MODEL: SHUTDOWN AND DRAIN MEETING DOORBELLS

using Entries = std::set<std::pair<uint16_t, uint32_t>>;

// Entries posted and rung but not yet fetched
Entries posted_entries(Env& env, const std::vector<uint16_t>& sqs) {
  Entries posted;
  for (uint16_t sqid : sqs) {
    const RefModel::SqState& sq = env.ref->sqs[sqid];
    for (uint32_t i = 0; i < sq.entry.size(); ++i)
      if (sq.entry[i] == 1) posted.insert({sqid, i});
  }
  return posted;
}

// An entry leaves state 1 only when its fetch is seen.
size_t fetched_since(Env& env, const Entries& posted) {
  size_t fetched = 0;
  for (const auto& entry : posted)
    if (env.ref->sqs[entry.first].entry[entry.second] != 1) fetched++;
  return fetched;
}

// The model's case: a tail doorbell during a normal shutdown must not lead to a fetch.
bool test_shutdown_doorbell(Env& env, const Args&) {
  std::vector<uint16_t> sqs = queue_list(2);
  if (!bring_up(env, 2, 64)) return false;
  int during = 0;
  for (int round = 0; round < 3; ++round) {
    env.ftl->config.cpl_delay_max = 3000;
    load(env, sqs, 24, 8192);
    env.run(env.rng.range(200, 1500));
    env.bar->write32(bar::kCc, kCcEnable | kShnNormal);
    if (poll_csts(env, [](uint32_t v) { return shst(v) != 0; }, 20000, "CSTS.SHST to leave 00b") == ~0u) return false;
    // Grants made before the shutdown have issued their reads by now.
    env.run(300);
    if (shst(env.bar_read32(bar::kCsts)) == 1)
      during++;
    else
      TB_INFO("round %d: shutdown finished before the doorbell", round);
    load(env, sqs, uint32_t(env.rng.range(1, 4)));
    Entries posted = posted_entries(env, sqs);
    env.ftl->config.cpl_delay_max = 40;
    if (poll_csts(env, [](uint32_t v) { return shst(v) == 2; }, 200000, "CSTS.SHST to read 10b") == ~0u) return false;
    env.mem->enabled = false;
    env.mem->disabled_reason = "CSTS.SHST reads 10b";
    if (size_t fetched = fetched_since(env, posted))
      TB_ERROR("round %d: %zu entries rung during the shutdown were fetched", round, fetched);
    if (!clear_enable(env, "CC.EN clear after a normal shutdown")) return false;
    if (!env.enable() || !create_pairs(env, 2, 64)) return false;
    if (!traffic(env, sqs, 8)) return false;
  }
  if (!during) TB_ERROR("every shutdown had finished before its doorbells, so the case did not happen");
  return finish(env);
}

// The model's case: a tail doorbell written after CC.EN is cleared must not lead to a fetch.
bool test_drain_doorbell(Env& env, const Args&) {
  std::vector<uint16_t> sqs = queue_list(2);
  if (!bring_up(env, 2, 64)) return false;
  for (int round = 0; round < 3; ++round) {
    env.ftl->config.cpl_delay_max = env.rng.chance(0.5) ? 40 : 2500;
    load(env, sqs, 24, 8192);
    env.run(env.rng.range(100, 2000));
    DrainMark before = mark(env);
    bool accepted = false;
    env.bar->write32_accepted(bar::kCc, kCcIdle, [&](uint64_t) { accepted = true; });
    if (!env.run_until([&] { return accepted; }, 5000, "the CC.EN clear")) return false;
    // Earlier grants issue their reads within a few cycles of the clear.
    env.run(100);
    load(env, sqs, uint32_t(env.rng.range(1, 4)));
    Entries posted = posted_entries(env, sqs);
    if (poll_csts(env, [](uint32_t v) { return (v & 1) == 0; }, 200000, "CSTS.RDY to fall") == ~0u) return false;
    if (size_t fetched = fetched_since(env, posted))
      TB_ERROR("round %d: %zu entries rung during the drain were fetched", round, fetched);
    forget_enable(env, "CSTS.RDY has fallen after a drain");
    if (!drain_owed(env, before, "CC.EN clear with doorbells behind it")) return false;
    env.ftl->config.cpl_delay_max = 40;
    if (!env.enable() || !create_pairs(env, 2, 64)) return false;
    if (!traffic(env, sqs, 8)) return false;
  }
  return finish(env);
}

// The model's case: an unmask after SHST reads 10b sends no message.
bool test_shutdown_unmask(Env& env, const Args&) {
  std::vector<uint16_t> sqs = queue_list(1);
  if (!bring_up(env, 1, 16)) return false;
  for (int round = 0; round < 2; ++round) {
    // The count keeps the messages of the previous round's traffic.
    uint64_t before = env.ref->vectors[1].messages;
    env.driver->mask_vector(1, true);
    env.bar_quiet();
    load(env, sqs, 4);
    if (!wait_io(env)) return false;
    env.run(500);
    if (env.ref->vectors[1].messages != before)
      TB_ERROR("round %d: message sent while the vector was masked", round);
    env.bar->write32(bar::kCc, kCcEnable | kShnNormal);
    if (poll_csts(env, [](uint32_t v) { return shst(v) == 2; }, 100000, "CSTS.SHST to read 10b") == ~0u) return false;
    env.mem->enabled = false;
    env.mem->disabled_reason = "CSTS.SHST reads 10b";

    // The masked fires must still be pending, or the unmask below has no message to drop.
    if (!env.ref->owed(1))
      TB_ERROR("round %d: vector 1 owes no message before the unmask, so the case did not happen", round);
    if (!((env.bar_read32(bar::kMsixPba) >> 1) & 1))
      TB_ERROR("round %d: PBA bit 1 clear after SHST 10b with masked CQEs of vector 1 unsent", round);
    env.ref->posting_stopped = true;
    env.driver->mask_vector(1, false);
    env.bar_quiet();
    env.run(2000);
    if (env.ref->vectors[1].messages != before)
      TB_ERROR("round %d: unmask after SHST 10b sent a message", round);
    if ((env.bar_read32(bar::kMsixPba) >> 1) & 1) TB_ERROR("round %d: PBA bit 1 still set after the unmask", round);
    if (!clear_enable(env, "CC.EN clear after a shutdown with a vector released")) return false;
    env.ref->posting_stopped = false;
    if (!env.enable() || !create_pairs(env, 1, 16)) return false;
    if (!traffic(env, sqs, 8)) return false;
  }
  return finish(env);
}

// The model's case: a Delete I/O SQ fetched before a normal shutdown completes ahead of SHST 10b.
bool test_shutdown_delete_sq(Env& env, const Args&) {
  std::vector<uint16_t> sqs = queue_list(2);
  if (!bring_up(env, 2, 32)) return false;
  for (int round = 0; round < 2; ++round) {
    env.ftl->config.cpl_delay_max = 2500;
    uint16_t victim = uint16_t(env.rng.range(1, 2));
    load(env, sqs, 16);
    env.run(env.rng.range(200, 1500));
    uint16_t cid = submit_admin(env, op::kDeleteSq, victim);
    env.ref->delete_sq_rung(victim);
    if (!env.run_until([&] { return env.ref->sqs[0].entry[(env.ref->sqs[0].tail + env.ref->sqs[0].size - 1) %
                                                              env.ref->sqs[0].size] != 1; },
                       20000, "the Delete I/O SQ entry to be fetched"))
      return false;
    env.run(50);
    bool open_at_shutdown = false;
    env.bar->write32_accepted(bar::kCc, kCcEnable | kShnNormal,
                              [&](uint64_t) { open_at_shutdown = env.ref->find(0, cid) != nullptr; });
    env.ftl->config.cpl_delay_max = 40;
    if (poll_csts(env, [](uint32_t v) { return shst(v) == 2; }, 200000, "CSTS.SHST to read 10b") == ~0u) return false;
    env.mem->enabled = false;
    env.mem->disabled_reason = "CSTS.SHST reads 10b";
    if (!open_at_shutdown)
      TB_ERROR("round %d: the Delete I/O SQ completed before the shutdown was written, so the case did not happen",
               round);
    if (env.ref->find(0, cid)) TB_ERROR("round %d: SHST reads 10b before the Delete I/O SQ completed", round);
    if (!clear_enable(env, "CC.EN clear after a shutdown with a deletion")) return false;
    if (!env.enable() || !create_pairs(env, 2, 32)) return false;
    if (!traffic(env, sqs, 8)) return false;
  }
  return finish(env);
}

// SHUTDOWN REQUESTS
uint32_t fw_status(Env& env) {
  auto value = std::make_shared<int64_t>(-1);
  env.fw->lite.read(fwreg::kStatus, [value](uint32_t data, uint32_t) { *value = data; });
  env.run_until([&] { return *value >= 0; }, 5000, "FW_STATUS read");
  return uint32_t(*value);
}

// Reads CSTS and FW_STATUS until RDY, SHST and FW_STATUS[3] are the model's, and again `hold` cycles later.
bool expect_controller(Env& env, const char* what, uint64_t limit = 2000, uint64_t hold = 300) {
  const RefModel::Controller& want = env.ref->ctl;
  uint32_t csts = 0, status = 0;
  auto matches = [&] {
    csts = env.bar_read32(bar::kCsts);
    status = fw_status(env);
    return bool(csts & 1) == want.ready && shst(csts) == want.shst && bool((status >> 3) & 1) == want.flush_wait;
  };
  uint64_t start = env.cycle;
  bool ok = matches();
  while (!ok && env.cycle - start < limit) ok = matches();
  if (ok && hold) {
    env.run(hold);
    ok = matches();
  }
  if (!ok)
    TB_ERROR("%s: CSTS 0x%x (RDY %u, SHST %u), FW_STATUS[3] %u, expected RDY %d, SHST %u, FW_STATUS[3] %d", what, csts,
             csts & 1, shst(csts), (status >> 3) & 1, want.ready, want.shst, want.flush_wait);
  return ok;
}

// Firmware's FW_CTRL[2] for a normal shutdown that waits for it, then SHST 10b.
bool release_flush(Env& env, const char* what) {
  if (!env.ref->ctl.flush_wait) {
    TB_ERROR("%s: the model has no normal shutdown waiting for firmware", what);
    return false;
  }
  uint64_t flushes = env.fw->flush_acks;
  env.fw->hold_flush = false;
  if (!env.run_until([&] { return env.fw->flush_acks > flushes; }, 20000, "the flush acknowledgement")) return false;
  env.ref->flush_acknowledged();
  return expect_controller(env, what, 64);
}

// CC.SHN set in the write that sets CC.EN, or in a second write while the enable waits for firmware. The enable
// runs first, and the shutdown starts once CSTS.RDY has risen. Then CC.EN clear keeps SHST at 10b.
bool test_shn_with_enable(Env& env, const Args&) {
  env.reset();
  for (int round = 0; round < 4; ++round) {
    bool abrupt = round % 2 == 1;
    bool later = round >= 2;
    uint32_t shn = abrupt ? 2 : 1;
    char what[96];
    std::snprintf(what, sizeof what, "round %d, %s shutdown written %s", round, abrupt ? "abrupt" : "normal",
                  later ? "while the enable waits" : "with CC.EN");
    DrainMark before = mark(env);
    uint64_t flushes = env.fw->flush_acks;
    FwConfig saved = env.fw->config;
    env.fw->hold_flush = !abrupt;
    env.fw->acknowledged = false;
    if (later) {
      env.fw->config.take_delay_min = env.fw->config.take_delay_max = 3000;
      env.start_enable();
      env.bar_quiet();
      env.run(500);
      env.write_cc(kCcEnable | shn << 14);
      env.bar_quiet();
      if (!expect_controller(env, what, 0)) return false;
    } else {
      env.start_enable(32, 32, shn);
      env.bar_quiet();
    }
    if (!env.wait_ready()) return false;
    env.fw->config = saved;
    env.ref->enable_acknowledged();
    if (abrupt) {
      if (poll_csts(env, [](uint32_t v) { return shst(v) == 2; }, 100000, "SHST 10b after the abrupt shutdown") == ~0u)
        return false;
      env.ref->drain_ended();
      forget_enable(env, "CSTS.SHST reads 10b after an abrupt shutdown");
      if (!drain_owed(env, before, what)) return false;
      if (!expect_controller(env, what, 0, 500)) return false;
      if (env.fw->flush_acks != flushes) TB_ERROR("%s: FW_STATUS[3] was set and acknowledged", what);
    } else {
      if (!expect_controller(env, what)) return false;
      if (!release_flush(env, what)) return false;
    }
    env.mem->enabled = false;
    env.mem->disabled_reason = "CSTS.SHST reads 10b";
    if (!clear_enable(env, "CC.EN clear after the shutdown")) return false;
    if (!expect_controller(env, "CC.EN clear after the shutdown", 0)) return false;
  }
  if (!env.enable()) return false;
  env.ref->enable_acknowledged();
  if (!expect_controller(env, "enable after the shutdowns", 0)) return false;
  if (!create_pairs(env, 2, 16) || !traffic(env, {1, 2}, 8)) return false;
  return finish(env);
}

// CC.SHN written while the controller is disabled, and in the write that clears CC.EN, where the request waits
// for the drain. Only firmware takes part and CSTS.RDY stays 0.
bool test_shn_disabled(Env& env, const Args&) {
  std::vector<uint16_t> sqs = queue_list(2);
  env.reset();

  // Normal, never enabled. A new request after it is ignored.
  env.fw->hold_flush = true;
  env.write_cc(kCcIdle | kShnNormal);
  env.bar_quiet();
  if (!expect_controller(env, "normal shutdown of a disabled controller")) return false;
  if (!release_flush(env, "normal shutdown of a disabled controller acknowledged")) return false;
  uint64_t flushes = env.fw->flush_acks;
  env.write_cc(kCcIdle);
  env.write_cc(kCcIdle | kShnNormal);
  env.bar_quiet();
  if (!expect_controller(env, "request after a completed shutdown", 0, 500)) return false;
  if (env.fw->flush_acks != flushes) TB_ERROR("a request with SHST 10b reached firmware");
  if (!env.enable() || !create_pairs(env, 2, 16) || !traffic(env, sqs, 8)) return false;
  env.ref->enable_acknowledged();
  if (!expect_controller(env, "enable after a shutdown of the disabled controller", 0)) return false;
  if (!clear_enable(env, "CC.EN clear")) return false;

  // Abrupt: SHST 10b at once, no drain and nothing for firmware. 00b does not end it.
  uint64_t abort_alls = env.ftl->abort_all_count;
  env.write_cc(kCcIdle | kShnAbrupt);
  env.bar_quiet();
  if (!expect_controller(env, "abrupt shutdown of a disabled controller", 200, 500)) return false;
  env.write_cc(kCcIdle);
  env.bar_quiet();
  if (!expect_controller(env, "CC.SHN 00b after the abrupt shutdown", 0)) return false;
  if (env.fw->flush_acks != flushes) TB_ERROR("an abrupt shutdown of a disabled controller set FW_STATUS[3]");
  if (env.ftl->abort_all_count != abort_alls) TB_ERROR("a shutdown of a disabled controller sent an abort-all");
  if (!env.enable() || !create_pairs(env, 2, 16) || !traffic(env, sqs, 8)) return false;
  env.ref->enable_acknowledged();
  if (!expect_controller(env, "enable after an abrupt shutdown of the disabled controller", 0)) return false;
  if (!clear_enable(env, "CC.EN clear")) return false;

  // Normal, ended by a CC.EN set while firmware holds it. CC.SHN stays 01b, which is no new request.
  env.fw->hold_flush = true;
  env.write_cc(kCcIdle | kShnNormal);
  env.bar_quiet();
  if (!expect_controller(env, "normal shutdown of a disabled controller, held by firmware")) return false;
  if (!env.enable(32, 32, 1)) return false;
  env.ref->enable_acknowledged();
  env.fw->hold_flush = false;
  if (!expect_controller(env, "CC.EN set during a shutdown of the disabled controller", 0, 500)) return false;
  if (env.fw->flush_acks != flushes) TB_ERROR("FW_STATUS[3] still set after CC.EN ended the shutdown");
  if (!create_pairs(env, 2, 16) || !traffic(env, sqs, 8)) return false;

  // Normal, in the write that clears CC.EN under traffic: taken once the drain has ended. CC.SHN goes back to
  // 00b first, so that the clear is a request.
  env.write_cc(kCcEnable);
  load(env, sqs, 16);
  env.run(env.rng.range(100, 2000));
  DrainMark before = mark(env);
  env.fw->hold_flush = true;
  env.write_cc(kCcIdle | kShnNormal);
  if (!wait_ready_low(env, before, "CC.EN clear with a normal shutdown request")) return false;
  if (!expect_controller(env, "shutdown request taken after the drain")) return false;
  if (!release_flush(env, "shutdown after the drain acknowledged")) return false;
  if (!env.enable() || !create_pairs(env, 2, 16) || !traffic(env, sqs, 8)) return false;
  env.ref->enable_acknowledged();
  if (!expect_controller(env, "enable after the shutdowns", 0)) return false;
  return finish(env);
}

// Rows of the SHST table that the other reset tests leave out, each followed by a working enable.
bool test_ctl_states(Env& env, const Args&) {
  std::vector<uint16_t> sqs = {1, 2};
  if (!bring_up(env, 2, 16)) return false;

  // Abrupt shutdown with CC.EN cleared during its drain: RDY falls and SHST ends at 01b
  env.ftl->hold_completions = true;
  load(env, sqs, 15);
  if (!env.run_until([&] { return env.ftl->held() >= 4; }, 100000, "the FTL to hold commands")) return false;
  DrainMark before = mark(env);
  env.ftl->hold_all = true;
  env.bar->write32(bar::kCc, kCcEnable | kShnAbrupt);
  if (!env.run_until([&] { return env.ftl->abort_all_count > before.abort_alls; }, 20000, "the abort-all")) return false;
  uint32_t csts = env.bar_read32(bar::kCsts);
  if (shst(csts) != 1 || !(csts & 1)) TB_ERROR("CSTS 0x%x in an abrupt shutdown, expected RDY 1 and SHST 01b", csts);
  env.bar_write32(bar::kCc, kCcIdle | kShnAbrupt);
  env.ftl->hold_all = false;
  env.ftl->hold_completions = false;
  csts = poll_csts(env, [](uint32_t v) { return (v & 1) == 0; }, 100000, "CSTS.RDY to fall");
  if (csts == ~0u) return false;
  forget_enable(env, "CSTS.RDY has fallen after an abrupt shutdown with CC.EN cleared");
  if (!drain_owed(env, before, "abrupt shutdown with CC.EN cleared")) return false;
  env.run(200);
  csts = env.bar_read32(bar::kCsts);
  if (shst(csts) != 1 || (csts & 1))
    TB_ERROR("CSTS 0x%x after an abrupt shutdown with CC.EN cleared, expected RDY 0 and SHST 01b", csts);

  // SHST returns to 00b when CC.EN is next set
  if (!env.enable()) return false;
  csts = env.bar_read32(bar::kCsts);
  if (shst(csts) != 0) TB_ERROR("SHST %u after the next enable, expected 00b", shst(csts));
  if (!create_pairs(env, 2, 16) || !traffic(env, sqs, 8)) return false;

  // FLR on a disabled controller drains with RDY 0 and applies the FLR clear list
  if (!clear_enable(env, "CC.EN clear before an FLR")) return false;
  if (!flr(env, "FLR on a disabled controller") || !check_flr_state(env)) return false;
  if (shst(env.bar_read32(bar::kCsts)) != 0) TB_ERROR("SHST not 00b after an FLR on a disabled controller");

  // FLR while the enable waits for firmware, which does not look at its interrupt meanwhile
  FwConfig saved = env.fw->config;
  env.fw->config.take_delay_min = env.fw->config.take_delay_max = 10'000'000;
  env.fw->acknowledged = false;
  env.bar_write32(bar::kCc, kCcEnable);
  env.run(500);
  if (env.bar_read32(bar::kCsts) & 1) TB_ERROR("CSTS.RDY rose without the enable acknowledgement");
  if (!flr(env, "FLR while the enable waits for firmware") || !check_flr_state(env)) return false;
  if (shst(env.bar_read32(bar::kCsts)) != 0) TB_ERROR("SHST not 00b after an FLR during the enable");
  env.fw->config = saved;

  // A change of CC.SHN from 00b to 01b on a ready controller starts a normal shutdown
  if (!env.enable()) return false;
  if (!create_pairs(env, 2, 16) || !traffic(env, sqs, 8)) return false;
  env.bar->write32(bar::kCc, kCcEnable | kShnNormal);
  csts = poll_csts(env, [](uint32_t v) { return shst(v) == 2; }, 200000, "CSTS.SHST to read 10b");
  if (csts == ~0u) return false;
  env.mem->enabled = false;
  env.mem->disabled_reason = "CSTS.SHST reads 10b";

  // CC.EN clear after a completed shutdown keeps SHST at 10b
  if (!clear_enable(env, "CC.EN clear after a normal shutdown")) return false;
  csts = env.bar_read32(bar::kCsts);
  if (shst(csts) != 2) TB_ERROR("SHST %u after CC.EN clear following a completed shutdown, expected 10b", shst(csts));
  if (!env.enable() || !create_pairs(env, 2, 16) || !traffic(env, sqs, 8)) return false;
  return finish(env);
}

}  // namespace

const std::vector<TestEntry>& reset_tests() {
  static const std::vector<TestEntry> list = {
      {"drain_enable", test_drain_enable, 700'000},
      {"shutdown_normal", test_shutdown_normal, 600'000},
      {"shutdown_abrupt", test_shutdown_abrupt, 600'000},
      {"flr_traffic", test_flr_traffic, 600'000},
      {"bme_drain", test_bme_drain, 600'000},
      {"dr06_ftl_held", test_dr06_ftl_held, 800'000},
      {"dr08_bme_flr", test_dr08_bme_flr, 600'000},
      {"dr09_shutdown_aer", test_dr09_shutdown_aer, 500'000},
      {"model_drain_waits_for_slots", test_model_drain_waits_for_slots, 300'000},
      {"delete_sq_traffic", test_delete_sq_traffic, 600'000},
      {"delete_cq", test_delete_cq, 400'000},
      {"delete_sq_walk", test_delete_sq_walk, 1'000'000},
      {"queue_create_delete", test_queue_create_delete, 400'000},
      {"model_delete_sq_order", test_model_delete_sq_order, 200'000},
      {"model_delete_sq_aborted_transfer", test_model_delete_sq_aborted_transfer, 200'000},
      {"abort", test_abort, 500'000},
      {"ctl_states", test_ctl_states, 3'000'000},
      {"drain_first_cycle", test_drain_first_cycle, 500'000},
      {"shutdown_doorbell", test_shutdown_doorbell, 900'000},
      {"drain_doorbell", test_drain_doorbell, 900'000},
      {"shutdown_unmask", test_shutdown_unmask, 400'000},
      {"shutdown_delete_sq", test_shutdown_delete_sq, 600'000},
      {"shn_with_enable", test_shn_with_enable, 1'000'000},
      {"shn_disabled", test_shn_disabled, 1'000'000},
  };
  return list;
}

}  // namespace sx
