#include <cinttypes>

#include "tests.h"

namespace sx {
namespace {

constexpr uint32_t kCfs = 1u << 1;  // CSTS.CFS and FN_STATUS[1]

bool have_functions(Env& env, int count) {
  if (env.functions() >= count) return true;
  TB_ERROR("this test needs %d functions, the build has %d", count, env.functions());
  return false;
}

// Reset, split 8 queues and 9 vectors to each of `count` functions, enable the listed ones with queue pair 1 of
// `size` entries.
bool bring_up_some(Env& env, int count, uint32_t enabled, uint32_t size = 16) {
  if (!have_functions(env, count)) return false;
  env.reset();
  std::vector<uint32_t> attach(size_t(count), 0x3);
  attach[0] = 0xf;
  if (!env.split_resources(count, 8, 9, attach)) return false;
  for (int f = 0; f < count; ++f) {
    if (!((enabled >> f) & 1)) continue;
    Controller& c = env.fn(uint32_t(f));
    if (!c.enable() || !c.create_cq(1, size, 1) || !c.create_sq(1, size, 1)) {
      TB_ERROR("function %d: not brought up", f);
      return false;
    }
  }
  return true;
}

// A flush on SQ 1 of `c`, which must complete with success.
bool flush_completes(Controller& c, const char* what) {
  uint16_t cid = c.driver->next_cid(1);
  c.driver->post(1, make_io(op::kFlush, cid, 1, 0, 0, 0, 0));
  c.driver->ring(1);
  Cqe cqe;
  if (!c.wait_cqe(1, cid, 50000, &cqe)) {
    TB_ERROR("function %u: no CQE for a flush %s", c.fn, what);
    return false;
  }
  if (!cqe.status.ok()) TB_ERROR("function %u: flush %s ended with sct %u sc 0x%02x", c.fn, what, cqe.status.sct,
                                 cqe.status.sc);
  return cqe.status.ok();
}

// FATAL ERROR OF A DISABLED FUNCTION
// Firmware sets CSTS.CFS of a disabled VF through FN_CTRL[3]. The error of a function with CC.EN = 0 is cleared at
// once, as at the end of a drain, so CSTS.CFS reads 0 again and the next enable brings up a working controller.
bool review_cfs_disabled(Env& env, const Args&) {
  if (!bring_up_some(env, 2, 0x1)) return false;
  Controller& vf = env.fn(1);

  bool written = false;
  env.fw->lite.write(fwreg::fn_reg(1, fwreg::kFnCtrl), 8, [&](uint32_t, uint32_t) { written = true; });
  if (!env.run_until([&] { return written; }, 5000, "the FN_CTRL[3] write")) return false;
  env.run(200);

  uint32_t status = fw_read32(env, fwreg::fn_reg(1, fwreg::kFnStatus));
  uint32_t csts = vf.bar_read32(bar::kCsts);
  if (status & kCfs) TB_ERROR("VF 1 disabled: FN_STATUS[1] still set 200 cycles after FN_CTRL[3], FN_STATUS 0x%x",
                              status);
  if (csts & kCfs) TB_ERROR("VF 1 disabled: CSTS.CFS still set 200 cycles after FN_CTRL[3], CSTS 0x%x", csts);

  // The next enable must give a working controller
  if (!vf.enable()) return false;
  csts = vf.bar_read32(bar::kCsts);
  if (csts & kCfs) TB_ERROR("VF 1 enabled after the error with CSTS.CFS set, CSTS 0x%x", csts);
  if (!vf.create_cq(1, 16, 1) || !vf.create_sq(1, 16, 1)) {
    TB_ERROR("VF 1: queue pair 1 not created after the enable");
    return false;
  }
  if (!flush_completes(vf, "after the enable")) return false;
  if (!flush_completes(env.pf(), "on the PF")) return false;
  return Report::get().errors == 0;
}

// FATAL ERROR WHILE ENABLING
// FN_CTRL[3] while a VF waits for its enable acknowledgement. The drain of the VF starts with its reset notice and
// holds until CC.EN clears, which ends it and clears CSTS.CFS. The next enable then works.
bool review_cfs_enabling(Env& env, const Args&) {
  if (!bring_up_some(env, 2, 0x1)) return false;
  Controller& vf = env.fn(1);

  env.fw->hold_polls = true;
  vf.start_enable();
  env.bar_quiet();
  env.run(100);
  uint32_t status = fw_read32(env, fwreg::fn_reg(1, fwreg::kFnStatus));
  if (!(status & 0x10)) TB_ERROR("VF 1: no enable request after CC.EN, FN_STATUS 0x%x", status);

  bool written = false;
  env.fw->lite.write(fwreg::fn_reg(1, fwreg::kFnCtrl), 8, [&](uint32_t, uint32_t) { written = true; });
  if (!env.run_until([&] { return written; }, 5000, "the FN_CTRL[3] write")) return false;
  env.run(100);
  status = fw_read32(env, fwreg::fn_reg(1, fwreg::kFnStatus));
  if (!(status & kCfs)) TB_ERROR("VF 1 enabling: FN_CTRL[3] did not set CSTS.CFS, FN_STATUS 0x%x", status);
  if (!(status & 0x40)) TB_ERROR("VF 1 enabling: no reset notice after its fatal error, FN_STATUS 0x%x", status);

  // CC.EN clear ends the drain and clears CSTS.CFS
  env.fw->hold_polls = false;
  if (!vf.disable()) return false;
  uint32_t csts = 0;
  env.run_until(
      [&] {
        if (env.cycle % 16) return false;
        csts = vf.bar_read32(bar::kCsts);
        return (csts & kCfs) == 0;
      },
      4000, "CSTS.CFS to clear after CC.EN clear");
  if (csts & kCfs) TB_ERROR("VF 1: CSTS.CFS still set after CC.EN clear, CSTS 0x%x", csts);

  if (!vf.enable()) return false;
  if (!vf.create_cq(1, 16, 1) || !vf.create_sq(1, 16, 1)) {
    TB_ERROR("VF 1: queue pair 1 not created after the enable");
    return false;
  }
  if (!flush_completes(vf, "after the enable")) return false;
  if (!flush_completes(env.pf(), "on the PF")) return false;
  return Report::get().errors == 0;
}

// RESOURCE EDGES
// FN_STATUS[7] and the register after one resource write.
void range_write(Env& env, uint32_t fn, uint32_t reg, uint32_t first, uint32_t count, bool taken, const char* what) {
  uint32_t value = (first & 0x7f) | (count & 0x7f) << 16;
  uint32_t old = fw_read32(env, fwreg::fn_reg(fn, reg));
  int64_t result = -1;
  env.fw->write_resource(fn, reg, value, [&](uint32_t status) { result = status; });
  if (!env.run_until([&] { return result >= 0; }, 20000, "the resource write")) return;
  bool refused = (result >> 7) & 1;
  uint32_t now = fw_read32(env, fwreg::fn_reg(fn, reg));
  if (refused == taken)
    TB_ERROR("function %u: %s (first %u, count %u) %s", fn, what, first, count, taken ? "refused" : "taken");
  if (now != (taken ? value : old))
    TB_ERROR("function %u: %s leaves 0x%08x, expected 0x%08x", fn, what, now, taken ? value : old);
}

// Ranges that end exactly at the pool and touch each other, then I/O on global queue 64 and vector 71.
bool review_range_edges(Env& env, const Args&) {
  if (!have_functions(env, 3)) return false;
  env.reset();

  // The PF gives up queue 64 and vectors 65 to 71 of its reset range
  range_write(env, 0, fwreg::kFnQueues, 1, 63, true, "PF queues 1 to 63");
  range_write(env, 0, fwreg::kFnVectors, 0, 64, true, "PF vectors 0 to 63");
  range_write(env, 1, fwreg::kFnQueues, 63, 2, false, "VF 1 queues 63 to 64, one over the PF");
  range_write(env, 1, fwreg::kFnQueues, 64, 2, false, "VF 1 queues 64 to 65, past the pool");
  range_write(env, 1, fwreg::kFnQueues, 64, 1, true, "VF 1 queue 64, the last");
  range_write(env, 1, fwreg::kFnVectors, 63, 2, false, "VF 1 vectors 63 to 64, one over the PF");
  range_write(env, 1, fwreg::kFnVectors, 71, 2, false, "VF 1 vectors 71 to 72, past the pool");
  range_write(env, 1, fwreg::kFnVectors, 71, 1, true, "VF 1 vector 71, the last");
  range_write(env, 2, fwreg::kFnVectors, 64, 8, false, "VF 2 vectors 64 to 71, one over VF 1");
  range_write(env, 2, fwreg::kFnVectors, 64, 7, true, "VF 2 vectors 64 to 70");
  range_write(env, 2, fwreg::kFnQueues, 0, 0, true, "VF 2 no queues, first 0");
  range_write(env, 2, fwreg::kFnVectors, 0, 0, true, "VF 2 no vectors");
  if (Report::get().errors) return false;

  // The models take the same ranges, written again through the firmware
  env.fn(0).ref->res = FnResources{1, 63, 0, 64, 0xf};
  env.fn(1).ref->res = FnResources{64, 1, 71, 1, 0x3};
  for (int f = 2; f < env.functions(); ++f) env.fn(uint32_t(f)).ref->res = FnResources();
  if (!env.setup_functions()) return false;

  Controller& pf = env.pf();
  Controller& vf = env.fn(1);
  if (!pf.enable() || !pf.create_cq(63, 32, 63) || !pf.create_sq(63, 32, 63)) {
    TB_ERROR("PF: queue pair 63 on vector 63 not created");
    return false;
  }
  // The one vector of VF 1 serves its admin CQ and its I/O CQ
  if (!vf.enable() || !vf.create_cq(1, 32, 0) || !vf.create_sq(1, 32, 1)) {
    TB_ERROR("VF 1: queue pair 1 on its only vector not created");
    return false;
  }
  for (int round = 0; round < 4; ++round) {
    for (Controller* c : {&pf, &vf}) {
      uint16_t q = c == &pf ? 63 : 1;
      for (int i = 0; i < 12; ++i) {
        uint8_t opcode = (i + round) % 2 ? op::kWrite : op::kRead;
        uint32_t bytes = uint32_t(env.rng.range(1, 3)) * 4096;
        c->post_rw(q, opcode, 1, env.rng.range(0, 4000), bytes / 512 - 1, i % 3 ? 0 : uint32_t(env.rng.range(0, 1023)) * 4);
      }
      c->driver->ring(q);
    }
    if (!env.wait_idle(400000)) return false;
  }
  if (!pf.check_interrupts() || !vf.check_interrupts()) return false;
  if (!vf.disable() || !pf.disable()) return false;
  return Report::get().errors == 0;
}

// FATAL ERROR OF A RUNNING VF
// VF 1 gets FN_CTRL[3] with 48 commands open, most of them held at the FTL, while the PF and VF 2 run. CSTS.RDY of
// VF 1 stays 1 and its drain holds until CC.EN clears, the other functions finish every command, and after the CC.EN
// clear CSTS.CFS reads 0 and VF 1 can be enabled again.
bool review_fatal_running(Env& env, const Args&) {
  if (!bring_up_some(env, 3, 0x7, 64)) return false;
  Controller& vf = env.fn(1);
  std::array<uint64_t, kMaxFunctions> alls{};
  env.ftl->on_abort = [&](const FtlCmd& cmd, uint64_t) {
    if (cmd.kind == kFtlAbortAll && !cmd.all_fn && cmd.fn < uint32_t(kMaxFunctions)) alls[cmd.fn]++;
  };
  std::array<uint64_t, kMaxFunctions> failed{};
  env.on_fn_cqe = [&](uint32_t fn, uint16_t cqid, uint32_t, const Cqe& cqe, uint64_t) {
    if (cqid && !cqe.status.ok()) failed[fn]++;
  };
  env.ftl->may_transfer = [&](const RefModel::Command& cmd) { return cmd.fn != 1 || cmd.cid % 4 == 0; };

  auto post = [&](Controller& c, int count) {
    for (int i = 0; i < count; ++i) {
      uint8_t opcode = i % 2 ? op::kWrite : op::kRead;
      c.post_rw(1, opcode, 1, env.rng.range(0, 4000), uint32_t(env.rng.range(1, 16)) * 8 - 1, 0);
    }
    c.driver->ring(1);
  };
  post(vf, 48);
  post(env.pf(), 32);
  post(env.fn(2), 32);
  if (!env.run_until([&] { return env.ftl->held_of(1) >= 32; }, 100000, "the FTL to take 32 commands of VF 1"))
    return false;

  bool written = false;
  env.fw->lite.write(fwreg::fn_reg(1, fwreg::kFnCtrl), 8, [&](uint32_t, uint32_t) { written = true; });
  if (!env.run_until([&] { return written; }, 5000, "the FN_CTRL[3] write")) return false;
  env.ftl->may_transfer = nullptr;
  if (!env.run_until([&] { return alls[1] == 1; }, 2000, "the abort-all of VF 1")) return false;

  // The other functions run on while VF 1 holds its drain
  if (!env.run_until([&] { return env.fn(0).idle() && env.fn(2).idle(); }, 300000, "the PF and VF 2 to finish"))
    return false;
  env.run(5000);
  uint32_t csts = vf.bar_read32(bar::kCsts);
  if ((csts & 3) != 3) TB_ERROR("VF 1: CSTS 0x%x while its fatal error holds the drain, expected RDY and CFS", csts);
  if (failed[0] || failed[2]) TB_ERROR("%" PRIu64 " PF and %" PRIu64 " VF 2 commands failed", failed[0], failed[2]);

  // CC.EN clear ends the drain
  if (!vf.disable()) return false;
  vf.forget("CSTS.RDY has fallen");
  csts = vf.bar_read32(bar::kCsts);
  if (csts & kCfs) TB_ERROR("VF 1: CSTS.CFS still set after CSTS.RDY fell, CSTS 0x%x", csts);
  if (alls[0] || alls[2]) TB_ERROR("abort-all requests for the PF or VF 2 after a fatal error of VF 1");

  if (!vf.enable() || !vf.create_cq(1, 64, 1) || !vf.create_sq(1, 64, 1)) {
    TB_ERROR("VF 1: not brought up again after its fatal error");
    return false;
  }
  post(vf, 12);
  post(env.pf(), 12);
  if (!env.wait_idle(300000)) return false;
  if (failed[1]) TB_ERROR("VF 1: %" PRIu64 " commands failed after it was enabled again", failed[1]);
  env.on_fn_cqe = nullptr;
  env.ftl->on_abort = nullptr;
  return Report::get().errors == 0;
}

// VF FLR REQUEST FALLING IN A PF FLR
// VF 1 has finished its FLR and keeps flr_req high. A PF FLR starts with PF commands held at the FTL, and VF 1 lowers
// its request while the drain of every function runs. flr_done_o[1] must fall, flr_done_o[0] must rise, and the PF
// must work after its enable.
bool review_pf_flr_vf_release(Env& env, const Args&) {
  if (!bring_up_some(env, 3, 0x7, 64)) return false;
  Controller& pf = env.pf();
  Controller& vf = env.fn(1);

  env.pins.pcie.flr_req |= 2;
  if (!env.run_until([&] { return (env.pins.flr_done & 2) != 0; }, 20000, "flr_done_o[1]")) return false;
  vf.forget("flr_done_o[1] has risen", true);
  vf.ref->controller_reset();

  env.ftl->may_transfer = [](const RefModel::Command& cmd) { return cmd.fn != 0; };
  for (int i = 0; i < 32; ++i) pf.post_rw(1, i % 2 ? op::kWrite : op::kRead, 1, env.rng.range(0, 4000), 15, 0);
  pf.driver->ring(1);
  for (int i = 0; i < 16; ++i) env.fn(2).post_rw(1, op::kRead, 1, env.rng.range(0, 4000), 15, 0);
  env.fn(2).driver->ring(1);
  if (!env.run_until([&] { return env.ftl->held_of(0) >= 16; }, 100000, "the FTL to hold 16 PF commands"))
    return false;

  env.pins.pcie.flr_req |= 1;
  env.run(30);
  if (env.pins.flr_done & 1) TB_ERROR("flr_done_o[0] rose 30 cycles into a PF FLR with commands at the FTL");
  env.pins.pcie.flr_req &= ~2u;
  env.ftl->may_transfer = nullptr;
  if (!env.run_until([&] { return (env.pins.flr_done & 1) != 0; }, 200000, "flr_done_o[0]")) return false;
  for (int f = 0; f < env.functions(); ++f) {
    env.fn(uint32_t(f)).forget("flr_done_o[0] has risen", true);
    env.fn(uint32_t(f)).ref->controller_reset();
  }
  env.pins.pcie.flr_req &= ~1u;
  if (!env.run_until([&] { return env.pins.flr_done == 0; }, 2000, "every flr_done_o bit to fall")) return false;

  if (!pf.enable() || !pf.create_cq(1, 16, 1) || !pf.create_sq(1, 16, 1)) {
    TB_ERROR("PF: not brought up after its FLR");
    return false;
  }
  if (!flush_completes(pf, "after the PF FLR")) return false;
  return Report::get().errors == 0;
}

// CC.EN CLEARED AND SET AGAIN IN A FATAL DRAIN
// VF 1 has a fatal error while firmware holds one of its admin commands, so the drain cannot end before the reset
// release. The host clears CC.EN and sets it again, then firmware releases the VF. The clear ended the hold, so
// CSTS.RDY falls with CSTS.CFS, and the CC.EN of 1 is then taken as a new enable request.
bool review_fatal_reenable(Env& env, const Args&) {
  if (!bring_up_some(env, 2, 0x3, 16)) return false;
  Controller& vf = env.fn(1);
  const uint32_t cc_on = 1 | (6u << 16) | (4u << 20);
  const uint32_t cc_off = (6u << 16) | (4u << 20);

  // Firmware takes Get Features of VF 1 and keeps it
  env.fw->hold_answers = true;
  size_t before = env.fw->answers_pending();
  uint16_t cid = vf.driver->next_cid(0);
  vf.driver->post(0, make_admin(op::kGetFeatures, cid, 0x07, 0));
  vf.driver->ring(0);
  if (!env.run_until([&] { return env.fw->answers_pending() > before; }, 50000, "firmware to take Get Features"))
    return false;
  env.fw->hold_polls = true;

  bool written = false;
  env.fw->lite.write(fwreg::fn_reg(1, fwreg::kFnCtrl), 8, [&](uint32_t, uint32_t) { written = true; });
  if (!env.run_until([&] { return written; }, 5000, "the FN_CTRL[3] write")) return false;
  env.run(200);
  uint32_t csts = vf.bar_read32(bar::kCsts);
  if ((csts & 3) != 3) TB_ERROR("VF 1: CSTS 0x%x after its fatal error, expected RDY and CFS", csts);

  vf.write_cc(cc_off);
  env.bar_quiet();
  env.run(100);
  vf.write_cc(cc_on);
  env.bar_quiet();
  env.run(100);

  // The reset release, written here so that firmware does not yet acknowledge the next enable
  env.fw->give_up(1);
  written = false;
  env.fw->lite.write(fwreg::fn_reg(1, fwreg::kFnCtrl), 2, [&](uint32_t, uint32_t) { written = true; });
  if (!env.run_until([&] { return written; }, 5000, "the FN_CTRL[1] write")) return false;
  env.run_until(
      [&] {
        if (env.cycle % 16) return false;
        csts = vf.bar_read32(bar::kCsts);
        return (csts & 1) == 0;
      },
      20000, "CSTS.RDY to fall after the CC.EN clear");
  uint32_t status = fw_read32(env, fwreg::fn_reg(1, fwreg::kFnStatus));
  if (csts & 1) TB_ERROR("VF 1: CSTS.RDY still 1 after CC.EN was cleared in its fatal drain, CSTS 0x%x", csts);
  if (csts & kCfs) TB_ERROR("VF 1: CSTS.CFS still set, CSTS 0x%x", csts);
  if (!(status & 0x10)) TB_ERROR("VF 1: no enable request for the CC.EN of 1, FN_STATUS 0x%x", status);
  vf.drained("CSTS.RDY has fallen");
  vf.forget("CSTS.RDY has fallen");
  vf.ref->drain_ended();

  // Firmware acknowledges the pending enable, then the host resets VF 1 and starts it as usual
  env.fw->hold_polls = false;
  env.fw->hold_answers = false;
  if (!vf.wait_ready()) return false;
  if (!vf.disable()) return false;
  if (!vf.enable() || !vf.create_cq(1, 16, 1) || !vf.create_sq(1, 16, 1)) {
    TB_ERROR("VF 1: not brought up after its fatal error");
    return false;
  }
  if (!flush_completes(vf, "after the enable")) return false;
  if (!flush_completes(env.pf(), "on the PF")) return false;
  return Report::get().errors == 0;
}

// COALESCING PER FUNCTION
// Posts `count` flushes on SQ 1 of `c` in one doorbell and waits for their CQEs.
bool coal_burst_on(Controller& c, uint32_t count) {
  std::vector<uint16_t> cids;
  for (uint32_t i = 0; i < count; ++i) {
    cids.push_back(c.driver->next_cid(1));
    c.driver->post(1, make_io(op::kFlush, cids.back(), 1, 0, 0, 0, 0));
  }
  c.driver->ring(1);
  for (uint16_t cid : cids)
    if (!c.wait_cqe(1, cid, 100000)) return false;
  return true;
}

// The PF fires every second CQE, VF 1 every fourth and VF 2 on a timer of 5 ticks only. Bursts of flushes on queue
// pair 1 of each, whose CQ uses local vector 1, are interleaved, and each model predicts its own messages.
bool review_coal_per_function(Env& env, const Args&) {
  const uint32_t tick = 200;
  if (!have_functions(env, 3)) return false;
  env.reset();
  if (!env.split_resources(3, 8, 9, {0xf, 0x3, 0x3})) return false;
  const uint32_t thresholds[3] = {1, 3, 255}, times[3] = {0, 0, 5};
  for (uint32_t f = 0; f < 3; ++f) {
    ControllerConfig& cfg = env.fn(f).ref->cfg;
    cfg.coal_enable = true;
    cfg.coal_threshold = thresholds[f];
    cfg.coal_time = times[f];
    cfg.coal_tick = tick;
  }
  for (uint32_t f = 0; f < 3; ++f) {
    Controller& c = env.fn(f);
    if (!c.enable() || !c.create_cq(1, 64, 1) || !c.create_sq(1, 64, 1)) {
      TB_ERROR("function %u: queue pair 1 not created", f);
      return false;
    }
  }

  std::array<uint64_t, 3> cqes{}, bursts{};
  for (int round = 0; round < 24; ++round) {
    uint32_t f = uint32_t(round % 3);
    uint32_t count = uint32_t(env.rng.range(1, 9));
    if (!coal_burst_on(env.fn(f), count)) return false;
    cqes[f] += count;
    bursts[f]++;
    env.run(f == 2 ? 8 * tick : uint32_t(env.rng.range(0, 2000)));
  }
  env.run(5000);

  for (uint32_t f = 0; f < 3; ++f) {
    const RefModel& ref = *env.fn(f).ref;
    const RefModel::Vector& vec = ref.vectors[1];
    const RefModel::Coalescing& c = ref.coalescing[1];
    uint64_t predicted = c.threshold_fires + c.timer_messages;
    if (vec.messages != predicted)
      TB_ERROR("function %u: vector 1 sent %" PRIu64 " messages for %" PRIu64 " CQEs, the model expects %" PRIu64, f,
               vec.messages, vec.cqes, predicted);
    if (ref.owed(1) || ref.coal_timer_running(1)) TB_ERROR("function %u: vector 1 still owes a message", f);
    uint64_t most = times[f] ? bursts[f] : cqes[f] / (thresholds[f] + 1);
    if (vec.messages > most)
      TB_ERROR("function %u: %" PRIu64 " messages for %" PRIu64 " CQEs in %" PRIu64 " bursts, at most %" PRIu64
               " expected", f, vec.messages, cqes[f], bursts[f], most);
    if (times[f] == 0 && c.timer_messages) TB_ERROR("function %u: timer message with time 0", f);
    if (times[f] && c.threshold_fires) TB_ERROR("function %u: threshold fire below 256 CQEs", f);
    if (times[f] && vec.messages < bursts[f])
      TB_ERROR("function %u: %" PRIu64 " timer messages for %" PRIu64 " bursts", f, vec.messages, bursts[f]);
    std::printf("review_coal_per_function: function %u, %" PRIu64 " CQEs, %" PRIu64 " messages\n", f, vec.cqes,
                vec.messages);
  }
  for (uint32_t f = 0; f < 3; ++f)
    if (!env.fn(f).check_interrupts()) return false;
  return Report::get().errors == 0;
}

// NORMAL SHUTDOWN OF A VF WITH AGGREGATED VECTORS
// Every function aggregates 8 CQEs per message and holds 3 on vector 1. A normal shutdown of VF 1 sends the message
// of its own vector before SHST reads 10b, and the vectors of the PF and VF 2 keep their counts.
bool review_coal_shutdown_vf(Env& env, const Args&) {
  if (!have_functions(env, 3)) return false;
  env.reset();
  if (!env.split_resources(3, 8, 9, {0xf, 0x3, 0x3})) return false;
  for (uint32_t f = 0; f < 3; ++f) {
    ControllerConfig& cfg = env.fn(f).ref->cfg;
    cfg.coal_enable = true;
    cfg.coal_threshold = 7;
    cfg.coal_time = 0;
    cfg.coal_tick = 200;
  }
  for (uint32_t f = 0; f < 3; ++f) {
    Controller& c = env.fn(f);
    if (!c.enable() || !c.create_cq(1, 64, 1) || !c.create_sq(1, 64, 1)) {
      TB_ERROR("function %u: queue pair 1 not created", f);
      return false;
    }
  }
  for (uint32_t f = 0; f < 3; ++f)
    if (!coal_burst_on(env.fn(f), 3)) return false;
  env.run(3000);
  for (uint32_t f = 0; f < 3; ++f)
    if (env.fn(f).ref->vectors[1].messages)
      TB_ERROR("function %u: a message for 3 CQEs below a threshold of 8", f);

  Controller& vf = env.fn(1);
  const uint32_t cc = 1 | (6u << 16) | (4u << 20) | (1u << 14);
  vf.write_cc(cc, [&](uint64_t cycle) { vf.ref->coalesce_flush(cycle, 2000); });
  env.bar_quiet();
  uint32_t csts = 0;
  env.run_until(
      [&] {
        if (env.cycle % 16) return false;
        csts = vf.bar_read32(bar::kCsts);
        return ((csts >> 2) & 3) == 2;
      },
      50000, "SHST of VF 1 to read 10b");
  if (vf.ref->vectors[1].messages != 1)
    TB_ERROR("VF 1: %" PRIu64 " messages on vector 1 when SHST reads 10b, expected 1", vf.ref->vectors[1].messages);
  env.run(3000);
  for (uint32_t f : {0u, 2u})
    if (env.fn(f).ref->vectors[1].messages)
      TB_ERROR("function %u: its vector 1 was sent by the shutdown of VF 1", f);

  // Five more CQEs reach the threshold of the others
  for (uint32_t f : {0u, 2u})
    if (!coal_burst_on(env.fn(f), 5)) return false;
  env.run(3000);
  for (uint32_t f : {0u, 2u})
    if (env.fn(f).ref->vectors[1].messages != 1)
      TB_ERROR("function %u: %" PRIu64 " messages for 8 CQEs at a threshold of 8", f,
               env.fn(f).ref->vectors[1].messages);
  if (!vf.disable()) return false;
  vf.forget("CSTS.RDY has fallen");
  for (uint32_t f : {0u, 2u})
    if (!env.fn(f).check_interrupts()) return false;
  return Report::get().errors == 0;
}

// EVENT QUEUE AT THE END OF A PF FLR
// Firmware leaves two invalid-doorbell events, of the PF and of VF 1, in the queue, and the PF has an FLR. The end of
// the drain of every function clears the event queue, so FW_EVENT then reads empty.
bool review_pf_flr_events(Env& env, const Args&) {
  if (!bring_up_some(env, 2, 0x3)) return false;
  env.fw->hold_events = true;
  for (uint32_t f = 0; f < 2; ++f) {
    Controller& c = env.fn(f);
    BarMaster::Scope scope(*env.bar, f);
    env.bar->write32(c.driver->sq_doorbell_addr(9), 1);
  }
  env.bar_quiet();
  env.run(200);

  if (!env.pf().flr()) return false;
  env.run(100);
  uint32_t event = fw_read32(env, fwreg::kEvent);
  if (event >> 31)
    TB_ERROR("FW_EVENT reads 0x%08x after the PF FLR, the event queue was not cleared", event);
  uint32_t second = fw_read32(env, fwreg::kEvent);
  if (second >> 31) TB_ERROR("FW_EVENT reads 0x%08x at the second read after the PF FLR", second);
  env.fw->hold_events = false;

  if (!env.pf().enable() || !env.pf().create_cq(1, 16, 1) || !env.pf().create_sq(1, 16, 1)) {
    TB_ERROR("PF: not brought up after its FLR");
    return false;
  }
  if (!flush_completes(env.pf(), "after the PF FLR")) return false;
  return Report::get().errors == 0;
}

// QUEUE RANGE REWRITTEN RIGHT AFTER A DRAIN
// The PF (queues 1 to 56) and VF 2 (57 to 64, queue pairs 1 and 2 created) clear CC.EN, and both drains wait for
// their reset releases. Firmware writes both releases and gives VF 2 an empty queue range as soon as the block takes
// it, then gives queues 57 to 64 to VF 3. The clear of VF 2 deleted its queues, so Create I/O CQ 1 and SQ 1 of VF 3
// (global 57) succeed.
bool review_range_after_drain(Env& env, const Args&) {
  if (!have_functions(env, 4)) return false;
  env.reset();
  for (int f = 0; f < env.functions(); ++f) env.fn(uint32_t(f)).ref->res = FnResources();
  env.fn(0).ref->res = FnResources{1, 56, 0, 16, 0xf};
  env.fn(2).ref->res = FnResources{57, 8, 16, 9, 0x3};
  if (!env.setup_functions()) return false;
  Controller& pf = env.pf();
  Controller& vf2 = env.fn(2);
  if (!pf.enable() || !pf.create_cq(1, 16, 1) || !pf.create_sq(1, 16, 1)) return false;
  if (!vf2.enable()) return false;
  for (uint16_t q = 1; q <= 2; ++q)
    if (!vf2.create_cq(q, 16, q) || !vf2.create_sq(q, 16, q)) return false;

  // Firmware keeps a Get Features of each, so both drains wait for their reset releases
  env.fw->hold_answers = true;
  for (Controller* c : {&pf, &vf2}) {
    size_t before = env.fw->answers_pending();
    uint16_t cid = c->driver->next_cid(0);
    c->driver->post(0, make_admin(op::kGetFeatures, cid, 0x07, 0));
    c->driver->ring(0);
    if (!env.run_until([&] { return env.fw->answers_pending() > before; }, 50000, "firmware to take Get Features"))
      return false;
  }
  env.fw->hold_polls = true;
  const uint32_t cc_off = (6u << 16) | (4u << 20);
  pf.write_cc(cc_off);
  vf2.write_cc(cc_off);
  env.bar_quiet();
  env.run(500);

  // The releases and the range writes follow each other closely
  env.fw->give_up(0);
  env.fw->give_up(2);
  env.fw->lite.write(fwreg::fn_reg(0, fwreg::kFnCtrl), 2);
  env.fw->lite.write(fwreg::fn_reg(2, fwreg::kFnCtrl), 2);
  bool done = false;
  for (int i = 0; i < 20; ++i) env.fw->lite.write(fwreg::fn_reg(2, fwreg::kFnQueues), 0);
  env.fw->lite.write(fwreg::fn_reg(2, fwreg::kFnQueues), 0, [&](uint32_t, uint32_t) { done = true; });
  if (!env.run_until([&] { return done; }, 20000, "the FN_QUEUES writes of VF 2")) return false;
  env.fw->hold_polls = false;
  env.fw->hold_answers = false;
  uint32_t queues = fw_read32(env, fwreg::fn_reg(2, fwreg::kFnQueues));
  if (queues != 0) TB_ERROR("VF 2: FN_QUEUES reads 0x%x after 21 writes of 0 around its drain", queues);
  for (Controller* c : {&pf, &vf2}) {
    uint32_t csts = c->bar_read32(bar::kCsts);
    if (csts & 1) TB_ERROR("function %u: CSTS.RDY still 1 after its queue range was taken", c->fn);
    c->forget("CSTS.RDY has fallen");
    c->ref->drain_ended();
  }

  vf2.ref->res = FnResources();
  env.fn(3).ref->res = FnResources{57, 8, 25, 9, 0x3};
  if (!env.setup_functions()) return false;
  Controller& vf3 = env.fn(3);
  if (!vf3.enable()) return false;
  if (!vf3.create_cq(1, 16, 1) || !vf3.create_sq(1, 16, 1)) {
    TB_ERROR("VF 3: queue pair 1 on global queue 57, which VF 2 had created, not created");
    return false;
  }
  if (!flush_completes(vf3, "on global queue 57")) return false;
  return Report::get().errors == 0;
}

// VF FLR DURING A NORMAL SHUTDOWN OF THE PF
// The PF asks for a normal shutdown with 32 commands open, and firmware holds its acknowledgement. VF 1 has an FLR with
// 32 commands open, most of them held at the FTL, and VF 2 runs beside both. The two are independent: VF 1 ends with
// flr_done_o[1], the PF completes every command and reaches SHST 10b once firmware acknowledges, and VF 2 completes
// every command.
bool review_vf_flr_pf_shutdown(Env& env, const Args&) {
  if (!bring_up_some(env, 3, 0x7, 64)) return false;
  Controller& pf = env.pf();
  Controller& vf = env.fn(1);
  std::array<uint64_t, kMaxFunctions> failed{};
  env.on_fn_cqe = [&](uint32_t fn, uint16_t cqid, uint32_t, const Cqe& cqe, uint64_t) {
    if (cqid && !cqe.status.ok()) failed[fn]++;
  };
  env.ftl->may_transfer = [](const RefModel::Command& cmd) { return cmd.fn != 1 || cmd.cid % 4 == 0; };
  auto post = [&](Controller& c, int count) {
    for (int i = 0; i < count; ++i)
      c.post_rw(1, i % 2 ? op::kWrite : op::kRead, 1, env.rng.range(0, 4000), uint32_t(env.rng.range(1, 16)) * 8 - 1, 0);
    c.driver->ring(1);
  };
  post(vf, 32);
  if (!env.run_until([&] { return env.ftl->held_of(1) >= 16; }, 100000, "the FTL to take 16 commands of VF 1"))
    return false;
  post(pf, 32);
  post(env.fn(2), 32);
  env.run(200);

  env.fw->hold_flush = true;
  const uint32_t cc = 1 | (6u << 16) | (4u << 20) | (1u << 14);
  pf.write_cc(cc, [&](uint64_t cycle) { pf.ref->coalesce_flush(cycle, 2000); });
  env.bar_quiet();
  env.run(100);
  env.ftl->may_transfer = nullptr;
  if (!vf.flr()) return false;

  // The PF's commands complete under its shutdown, then firmware acknowledges
  if (!env.run_until([&] { return pf.idle() && env.fn(2).idle(); }, 300000, "the PF and VF 2 to finish")) return false;
  env.fw->hold_flush = false;
  uint32_t csts = 0;
  env.run_until(
      [&] {
        if (env.cycle % 16) return false;
        csts = pf.bar_read32(bar::kCsts);
        return ((csts >> 2) & 3) == 2;
      },
      50000, "SHST of the PF to read 10b");
  if (((csts >> 2) & 3) != 2 || !(csts & 1)) TB_ERROR("PF: CSTS 0x%x after its shutdown, expected RDY and SHST 10b", csts);
  if (failed[0] || failed[2]) TB_ERROR("%" PRIu64 " PF and %" PRIu64 " VF 2 commands failed", failed[0], failed[2]);

  // CC.EN clear of the PF, then VF 1 starts again beside VF 2
  if (!pf.disable()) return false;
  pf.forget("CSTS.RDY has fallen");
  if (!vf.enable() || !vf.create_cq(1, 64, 1) || !vf.create_sq(1, 64, 1)) {
    TB_ERROR("VF 1: not brought up after its FLR");
    return false;
  }
  post(vf, 16);
  post(env.fn(2), 16);
  if (!env.wait_idle(300000)) return false;
  if (failed[1] || failed[2]) TB_ERROR("%" PRIu64 " VF 1 and %" PRIu64 " VF 2 commands failed after the FLR",
                                       failed[1], failed[2]);
  env.on_fn_cqe = nullptr;
  return Report::get().errors == 0;
}

// SHUTDOWN REQUEST DURING A FATAL DRAIN
// VF 1 has a fatal error and holds its drain. The host writes CC.SHN = 01b with CC.EN still 1, then clears CC.EN and
// leaves CC.SHN at 01b. The table of shutdown requests does not name this drain, and the test takes the request as
// ignored, as in the other drains that are not for a CC.EN clear. SHST then stays 00b after CSTS.RDY falls.
bool review_fatal_shn(Env& env, const Args&) {
  if (!bring_up_some(env, 2, 0x3)) return false;
  Controller& vf = env.fn(1);
  const uint32_t cc_idle = (6u << 16) | (4u << 20);
  const uint32_t shn_normal = 1u << 14;

  bool written = false;
  env.fw->lite.write(fwreg::fn_reg(1, fwreg::kFnCtrl), 8, [&](uint32_t, uint32_t) { written = true; });
  if (!env.run_until([&] { return written; }, 5000, "the FN_CTRL[3] write")) return false;
  env.run(200);
  uint32_t csts = vf.bar_read32(bar::kCsts);
  if ((csts & 0xf) != 3) TB_ERROR("VF 1: CSTS 0x%x after its fatal error, expected RDY and CFS with SHST 00b", csts);

  vf.write_cc(1 | cc_idle | shn_normal);
  env.bar_quiet();
  env.run(200);
  csts = vf.bar_read32(bar::kCsts);
  if ((csts >> 2) & 3) TB_ERROR("VF 1: SHST %u after CC.SHN = 01b in its fatal drain", (csts >> 2) & 3);

  vf.write_cc(cc_idle | shn_normal);
  env.bar_quiet();
  env.run_until(
      [&] {
        if (env.cycle % 16) return false;
        csts = vf.bar_read32(bar::kCsts);
        return (csts & 1) == 0;
      },
      20000, "CSTS.RDY of VF 1 to fall");
  vf.forget("CSTS.RDY has fallen");
  vf.ref->drain_ended();
  env.run(1000);
  csts = vf.bar_read32(bar::kCsts);
  uint32_t status = fw_read32(env, fwreg::fn_reg(1, fwreg::kFnStatus));
  if ((csts >> 2) & 3)
    TB_ERROR("VF 1: SHST %u after the CC.EN clear ended its fatal drain, expected 00b (CSTS 0x%x, FN_STATUS 0x%x)",
             (csts >> 2) & 3, csts, status);

  // CC.SHN back to 00b and a fresh enable
  vf.write_cc(cc_idle);
  env.bar_quiet();
  if (!vf.enable() || !vf.create_cq(1, 16, 1) || !vf.create_sq(1, 16, 1)) {
    TB_ERROR("VF 1: not brought up again");
    return false;
  }
  if (!flush_completes(vf, "after the enable")) return false;
  return Report::get().errors == 0;
}

}  // namespace

const std::vector<TestEntry>& review_fn_tests() {
  static const std::vector<TestEntry> list = {
      {"review_cfs_disabled", review_cfs_disabled, 2'000'000},
      {"review_cfs_enabling", review_cfs_enabling, 2'000'000},
      {"review_range_edges", review_range_edges, 4'000'000},
      {"review_fatal_running", review_fatal_running, 3'000'000},
      {"review_pf_flr_vf_release", review_pf_flr_vf_release, 2'000'000},
      {"review_fatal_reenable", review_fatal_reenable, 2'000'000},
      {"review_coal_per_function", review_coal_per_function, 2'000'000},
      {"review_coal_shutdown_vf", review_coal_shutdown_vf, 2'000'000},
      {"review_pf_flr_events", review_pf_flr_events, 2'000'000},
      {"review_range_after_drain", review_range_after_drain, 2'000'000},
      {"review_vf_flr_pf_shutdown", review_vf_flr_pf_shutdown, 3'000'000},
      {"review_fatal_shn", review_fatal_shn, 2'000'000},
  };
  return list;
}

}  // namespace sx
