#include <cinttypes>

#include "tests.h"

namespace sx {
namespace {

constexpr uint32_t kCcIdle = (6u << 16) | (4u << 20);  // IOSQES 6, IOCQES 4
constexpr uint32_t kCcEnable = 1 | kCcIdle;
constexpr uint32_t kShnAbrupt = 2u << 14;

uint32_t shst(uint32_t csts) { return (csts >> 2) & 3; }

bool need_functions(Env& env, int count) {
  if (env.functions() >= count) return true;
  TB_ERROR("this test needs %d functions, the build has %d", count, env.functions());
  return false;
}

// The park limits of the Functions section, 4 for the PF and 1 for each VF
uint32_t park_limit(uint32_t fn) { return fn == 0 ? 4 : 1; }

// SETUP
// Reset, then `count` functions with 8 I/O queues and 9 vectors each and every namespace attached.
bool split(Env& env, int count) {
  if (!need_functions(env, count)) return false;
  env.reset();
  std::vector<uint32_t> attach(size_t(count), 0xf);
  return env.split_resources(count, 8, 9, attach);
}

bool open_pair(Controller& c, uint16_t qid, uint32_t size) {
  if (c.create_cq(qid, size, qid) && c.create_sq(qid, size, qid)) return true;
  TB_ERROR("function %u: queue pair %u not created", c.fn, qid);
  return false;
}

uint16_t post_admin(Controller& c, uint8_t opcode, uint32_t cdw10) {
  uint16_t cid = c.driver->next_cid(0);
  c.driver->post(0, make_admin(opcode, cid, cdw10, 0));
  c.driver->ring(0);
  return cid;
}

void post_io(Controller& c, uint16_t sqid, int count) {
  Rng& rng = c.env.rng;
  for (int i = 0; i < count; ++i) {
    uint32_t nlb = uint32_t(rng.range(0, 15));
    uint8_t opcode = rng.chance(0.5) ? op::kRead : op::kWrite;
    uint32_t offset = rng.chance(0.5) ? uint32_t(rng.range(0, 1023)) * 4 : 0;
    c.post_rw(sqid, opcode, 1, rng.range(0, 4000), nlb, offset);
  }
  c.driver->ring(sqid);
}

bool expect_cqe(Controller& c, uint16_t cid, Status want, const char* what, Cqe* out = nullptr) {
  Cqe cqe;
  if (!c.wait_cqe(0, cid, 200000, &cqe)) {
    TB_ERROR("function %u: no CQE for %s", c.fn, what);
    return false;
  }
  if (out) *out = cqe;
  if (cqe.status.same_code(want)) return true;
  TB_ERROR("function %u: %s ended with sct %u sc 0x%02x, expected sct %u sc 0x%02x", c.fn, what, cqe.status.sct,
           cqe.status.sc, want.sct, want.sc);
  return false;
}

// PARK LIMIT
// On an admin CQ of two entries one fetched admin command holds the only entry, so each park within the limit is
// what lets the next AER be fetched. A park past the limit must be ignored, which leaves the entry with the AER, and
// a Get Features rung behind it must not be fetched until that AER is answered.

// Writes MBX_PARK for the slot of an AER that firmware holds unanswered, then rings a Get Features. Returns the
// admin SQE reads of the 3,000 cycles after the ring, or -1.
int64_t park_and_ring(Env& env, Controller& c, uint16_t aer, const uint64_t& admin_reads, uint16_t* features) {
  int slot = env.fw->slot_of(aer, c.fn);
  if (slot < 0) {
    TB_ERROR("function %u: firmware holds no slot for AER CID %u", c.fn, aer);
    return -1;
  }
  bool written = false;
  env.fw->lite.write(fwreg::kMbxPark, uint32_t(slot & 0xff) << 16, [&written](uint32_t, uint32_t) { written = true; });
  if (!env.run_until([&] { return written; }, 10000, "the MBX_PARK write")) return -1;
  uint64_t reads = admin_reads;
  *features = post_admin(c, op::kGetFeatures, 0x07);
  env.run(3000);
  return int64_t(admin_reads - reads);
}

bool take_held_aer(Env& env, Controller& c, uint16_t* aer) {
  size_t taken = env.fw->answers_pending();
  *aer = post_admin(c, op::kAsyncEvent, 0);
  return env.run_until([&] { return env.fw->answers_pending() > taken; }, 100000, "firmware to take the AER");
}

bool park_past_limit(Env& env, Controller& c) {
  const uint32_t limit = park_limit(c.fn);
  if (!c.enable(16, 2)) return false;
  uint64_t admin_reads = 0;
  env.on_host_ar = [&](const AxiAx& ax, uint64_t) {
    int qid = -1;
    if (is_sqe_id(ax.id) && env.sq_owner(ax.addr, &qid) == &c && qid == 0) admin_reads++;
  };

  // A park within the limit gives the entry back, so the Get Features behind it is fetched
  env.fw->hold_answers = true;
  uint16_t aer = 0, features = 0;
  if (!take_held_aer(env, c, &aer)) return false;
  int64_t fetched = park_and_ring(env, c, aer, admin_reads, &features);
  if (fetched < 0) return false;
  std::printf("MEASURE fn%u_admin_reads_after_taken_park %" PRId64 " 1\n", c.fn, fetched);
  if (fetched == 0) TB_ERROR("function %u: no admin SQE read after a park within the limit", c.fn);
  env.fw->hold_answers = false;
  if (!c.wait_cqe(0, features, 200000) || !c.wait_cqe(0, aer, 200000)) return false;
  if (!env.wait_idle(100000)) return false;

  env.fw->park_hook = [](const Sqe& sqe) { return sqe.opcode() == op::kAsyncEvent; };

  // AERs up to the limit, each fetched only once the one before is parked
  std::vector<uint16_t> parked;
  for (uint32_t i = 0; i < limit; ++i) parked.push_back(post_admin(c, op::kAsyncEvent, 0));
  if (!env.run_until([&] { return env.fw->parked(c.fn) == limit; }, 100000, "firmware to park the AERs")) return false;

  // One more, which firmware holds, then a park of its slot past the limit
  env.fw->hold_answers = true;
  uint16_t over = 0;
  if (!take_held_aer(env, c, &over)) return false;
  uint64_t reads = admin_reads;
  fetched = park_and_ring(env, c, over, admin_reads, &features);
  if (fetched < 0) return false;
  std::printf("MEASURE fn%u_admin_reads_after_refused_park %" PRId64 " 0\n", c.fn, fetched);
  if (fetched != 0)
    TB_ERROR("function %u: %" PRId64 " admin SQE reads while AER %u past the park limit held the only admin CQ entry",
             c.fn, fetched, over);

  // Firmware answers the AER past the limit, which frees the entry for the Get Features
  env.fw->hold_answers = false;
  if (!expect_cqe(c, over, specific(0x05), "the AER past the park limit")) return false;
  if (!expect_cqe(c, features, Status{}, "Get Features behind it")) return false;
  if (admin_reads == reads) TB_ERROR("function %u: Get Features completed without an admin SQE read", c.fn);

  // The parked AERs still complete, each once an entry is free
  for (size_t i = 0; i < parked.size(); ++i) {
    uint32_t dw0 = 0x00010000 | uint32_t(c.fn) << 8 | uint32_t(i);
    if (!env.fw->answer_parked(parked[i], dw0, Status{}, c.fn)) {
      TB_ERROR("function %u: AER CID %u is not parked", c.fn, parked[i]);
      return false;
    }
    Cqe cqe;
    if (!expect_cqe(c, parked[i], Status{}, "a parked AER", &cqe)) return false;
    if (cqe.dw0 != dw0) TB_ERROR("function %u: AER DW0 0x%08x, expected 0x%08x", c.fn, cqe.dw0, dw0);
  }
  env.fw->park_hook = nullptr;
  env.on_host_ar = nullptr;
  return env.wait_idle(100000);
}

// The PF and then VF 1, each on its own.
bool fn_park_limit(Env& env, const Args&) {
  if (!split(env, 2)) return false;
  for (uint32_t f = 0; f < 2; ++f)
    if (!park_past_limit(env, env.fn(f))) return false;
  if (!open_pair(env.pf(), 1, 32) || !open_pair(env.fn(1), 1, 32)) return false;
  post_io(env.pf(), 1, 8);
  post_io(env.fn(1), 1, 8);
  return settle(env);
}

// DRAIN BESIDE ADMIN COMMANDS
enum class Drain { kDisable, kFlr, kAbrupt };

// Admin commands of the PF and VF 2 while VF 1 drains, VF 1 held in its drain by an FTL that keeps every
// completion back: Get Features and Identify through the mailbox, and a Create I/O CQ and SQ in the hardware
// engine. Each must complete, and VF 1 must still be draining after the last of them.
bool drain_round(Env& env, Drain kind, int round) {
  Controller& pf = env.pf();
  Controller& vf1 = env.fn(1);
  Controller& vf2 = env.fn(2);
  uint64_t alls = 0, everyone = 0;
  auto inner = env.ftl->on_abort;
  env.ftl->on_abort = [&, inner](const FtlCmd& cmd, uint64_t cycle) {
    if (inner) inner(cmd, cycle);
    if (cmd.kind != kFtlAbortAll) return;
    if (cmd.all_fn) everyone++;
    else if (cmd.fn == 1) alls++;
  };

  env.ftl->hold_all = true;
  post_io(vf1, 1, 24);
  if (!env.run_until([&] { return env.ftl->held_of(1) >= 24; }, 100000, "the FTL to take the commands of VF 1"))
    return false;
  if (kind == Drain::kDisable) vf1.write_cc(kCcIdle);
  else if (kind == Drain::kAbrupt) vf1.write_cc(kCcEnable | kShnAbrupt);
  else env.pins.pcie.flr_req |= 1u << 1;
  if (!env.run_until([&] { return alls == 1; }, 20000, "the abort-all of VF 1")) return false;

  Cqe cqe;
  if (!pf.admin(make_admin(op::kGetFeatures, 0, 0x07, 0), &cqe) || !cqe.status.ok())
    TB_ERROR("round %d: Get Features of the PF failed during the drain of VF 1", round);
  if (!vf2.admin(make_admin(op::kGetFeatures, 0, 0x07, 0), &cqe) || !cqe.status.ok())
    TB_ERROR("round %d: Get Features of VF 2 failed during the drain of VF 1", round);
  uint16_t queue = uint16_t(2 + round);
  if (!open_pair(vf2, queue, 16)) return false;
  HostDriver::Buffer buffer = vf2.driver->make_prp(4096, 0);
  uint16_t identify = vf2.driver->next_cid(0);
  vf2.driver->post(0, make_admin(op::kIdentify, identify, 1, 0, buffer.prp1, buffer.prp2)).pages = buffer.pages;
  vf2.driver->ring(0);
  if (!expect_cqe(vf2, identify, Status{}, "Identify during the drain of VF 1")) return false;

  // Still draining: the FTL holds slots of VF 1
  if (env.ftl->held_of(1) == 0) TB_ERROR("round %d: the FTL holds no slot of VF 1 after the admin commands", round);
  if (kind == Drain::kFlr) {
    if (vf1.flr_done()) TB_ERROR("round %d: flr_done_o of VF 1 rose while the FTL holds its slots", round);
  } else {
    uint32_t csts = vf1.bar_read32(bar::kCsts);
    if (!(csts & 1)) TB_ERROR("round %d: CSTS.RDY of VF 1 fell while the FTL holds its slots", round);
    if (kind == Drain::kAbrupt && shst(csts) != 1)
      TB_ERROR("round %d: CSTS.SHST of VF 1 reads %u during its abrupt shutdown, expected 01b", round, shst(csts));
  }

  // The drain ends once the FTL lets go
  env.ftl->hold_all = false;
  if (kind == Drain::kFlr) {
    if (!env.run_until([&] { return vf1.flr_done(); }, 200000, "flr_done_o of VF 1")) return false;
    vf1.forget("flr_done_o has risen", true);
    vf1.ref->controller_reset();
    env.pins.pcie.flr_req &= ~(1u << 1);
    if (!env.run_until([&] { return !vf1.flr_done(); }, 2000, "flr_done_o of VF 1 to fall")) return false;
  } else if (kind == Drain::kDisable) {
    if (!env.run_until([&] { return env.cycle % 16 == 0 && !(vf1.bar_read32(bar::kCsts) & 1); }, 200000,
                       "CSTS.RDY of VF 1 to fall"))
      return false;
    vf1.ref->drain_ended();
    vf1.forget("CSTS.RDY has fallen", false);
  } else {
    if (!env.run_until([&] { return env.cycle % 16 == 0 && shst(vf1.bar_read32(bar::kCsts)) == 2; }, 200000,
                       "CSTS.SHST of VF 1 to read 10b"))
      return false;
    vf1.forget("CSTS.SHST reads 10b after an abrupt shutdown", false);
    vf1.ref->drain_ended();
  }
  if (alls != 1 || everyone != 0)
    TB_ERROR("round %d: %" PRIu64 " abort-all requests for VF 1 and %" PRIu64 " for every function, expected 1 and 0",
             round, alls, everyone);
  env.ftl->on_abort = inner;
  if (kind == Drain::kAbrupt) {
    if (!vf1.disable()) return false;
    vf1.forget("CSTS.RDY has fallen", false);
  }
  if (!env.wait_idle(300000)) return false;

  // VF 1 again, with traffic on every queue
  if (!vf1.enable() || !open_pair(vf1, 1, 64)) return false;
  post_io(pf, 1, 16);
  post_io(vf1, 1, 16);
  post_io(vf2, 1, 16);
  post_io(vf2, queue, 8);
  return env.wait_idle(400000);
}

bool fn_drain_admin(Env& env, const Args&) {
  if (!split(env, 3)) return false;
  env.fw->config.data_pieces_max = 3;
  for (uint32_t f = 0; f < 3; ++f) {
    Controller& c = env.fn(f);
    if (!c.enable() || !open_pair(c, 1, 64)) return false;
  }
  const Drain kinds[] = {Drain::kDisable, Drain::kFlr, Drain::kAbrupt};
  for (int round = 0; round < 3; ++round)
    if (!drain_round(env, kinds[round], round)) return false;
  return settle(env);
}

}  // namespace

const std::vector<TestEntry>& fn_limit_tests() {
  static const std::vector<TestEntry> list = {
      {"fn_park_limit", fn_park_limit, 2'000'000},
      {"fn_drain_admin", fn_drain_admin, 4'000'000},
  };
  return list;
}

}  // namespace sx
