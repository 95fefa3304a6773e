#include <cinttypes>

#include "tests.h"

namespace sx {
namespace {

constexpr uint32_t kCcIdle = (6u << 16) | (4u << 20);  // IOSQES 6, IOCQES 4

uint16_t post_admin(Controller& c, uint8_t opcode, uint32_t cdw10) {
  uint16_t cid = c.driver->next_cid(0);
  c.driver->post(0, make_admin(opcode, cid, cdw10, 0));
  c.driver->ring(0);
  return cid;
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

// SQE READ ERROR
// The endpoint answers the read of one admin SQE with SLVERR. CSTS.CFS sets and firmware gets event 3, and the
// entry's mailbox room comes back once, so later admin commands wait for room and all complete.
bool admin_room_sqe_error(Env& env, const Args&) {
  env.reset();
  if (!env.enable(32, 32)) return false;
  Controller& pf = env.pf();
  size_t events = env.fw->events.size();
  env.inject_read = Env::ReadFault::kSqe;
  uint16_t lost = post_admin(pf, op::kGetFeatures, 0x07);
  if (!env.run_until([&] { return env.injected_sqe_addr != 0; }, 100000, "the admin SQE read")) return false;
  env.run(3000);
  if (pf.driver->done.count(RefModel::key(0, lost))) TB_ERROR("CQE for an admin SQE whose read failed");
  if (!(env.bar_read32(bar::kCsts) & 2)) TB_ERROR("CSTS.CFS clear after a host error on an admin SQE read");
  bool found = false;
  for (size_t i = events; i < env.fw->events.size(); ++i) found |= env.fw->events[i].code == 3;
  if (!found) TB_ERROR("no firmware event 3 after a host error on an admin SQE read");
  if (RefModel::Command* cmd = env.ref->find(0, lost)) env.ref->retire(*cmd);

  if (!admin_run(pf, 3, "after the failed admin SQE read")) return false;
  if (!mailbox_room_exact(env, pf, "admin_room_sqe_error")) return false;
  return settle(env) && Report::get().errors == 0;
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
  if (env.functions() < 2) {
    TB_ERROR("this test needs 2 functions, the build has %d", env.functions());
    return false;
  }
  env.reset();
  if (!env.split_resources(2, 8, 9, {0xf, 0xf})) return false;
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
  uint16_t first = post_admin(c, op::kGetFeatures, 0x07);
  uint16_t second = post_admin(c, op::kGetFeatures, 0x07);
  (void)first;
  (void)second;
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
  TB_INFO("quick_enable round %d: function %u enabled again %" PRIu64 " cycles after CSTS.RDY read low", round, c.fn,
          env.cycle - down);
  if (!c.enable(32, 32)) return false;
  if (!admin_run(c, 4, "admin_room_quick_enable")) return false;
  return mailbox_room_exact(env, c, "admin_room_quick_enable");
}

bool admin_room_quick_enable(Env& env, const Args&) {
  env.reset();
  int functions = env.functions() >= 2 ? 2 : 1;
  if (functions == 2 && !env.split_resources(2, 8, 9, {0xf, 0xf})) return false;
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

}  // namespace

const std::vector<TestEntry>& admin_room_tests() {
  static const std::vector<TestEntry> list = {
      {"admin_room_sqe_error", admin_room_sqe_error, 1'000'000},
      {"admin_room_drain_parse", admin_room_drain_parse, 3'000'000},
      {"admin_room_quick_enable", admin_room_quick_enable, 2'000'000},
  };
  return list;
}

}  // namespace sx
