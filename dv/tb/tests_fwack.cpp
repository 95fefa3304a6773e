#include <cinttypes>
#include <memory>
#include <set>
#include <string>

#include "tests.h"

namespace sx {
namespace {

constexpr uint32_t kCcIdle = (6u << 16) | (4u << 20);  // IOSQES 6, IOCQES 4
constexpr uint32_t kCcEnable = 1 | kCcIdle;
constexpr uint32_t kShnNormal = 1u << 14;
constexpr uint32_t kIrqAll = 0x4f;    // FW_IRQ_EN as the environment leaves it after reset
constexpr uint32_t kIrqFlush = 0x08;  // FW_STATUS[3] alone, so fw_irq_o follows it
constexpr int kQueues = 2;
constexpr uint32_t kQueueSize = 64;
constexpr int kWindow = 4;  // offsets around the rise of BVALID that are reported

uint32_t shst(uint32_t csts) { return (csts >> 2) & 3; }

// How firmware's FW_CTRL[2] meets the rest of the shutdown.
enum class Ack { kLate, kEarly, kDisabled };

const char* ack_name(Ack ack) {
  switch (ack) {
    case Ack::kLate: return "ready controller, acknowledged after the I/O";
    case Ack::kEarly: return "ready controller, acknowledged while the FTL holds I/O";
    default: return "disabled controller";
  }
}

// FIRMWARE PORT WATCH
// Every FW_STATUS read on the firmware port, whoever sent it, is a sample of FW_STATUS[3] in the cycle before its
// RVALID. With FW_IRQ_EN = 0x8, fw_irq_o is FW_STATUS[3] of the cycle before. Between start_reads and stop_reads the
// watch sends FW_STATUS reads of its own, one at a time, beside the firmware model's writes.
class StatusWatch {
 public:
  explicit StatusWatch(Env& env) : env_(env) {
    env_.on_drive = [this](Pins& pins) { drive(pins); };
    env_.on_cycle = [this] { observe(); };
  }
  ~StatusWatch() {
    env_.on_drive = nullptr;
    env_.on_cycle = nullptr;
  }

  // The spans of one shutdown. FW_STATUS[3] is `before` until the W handshake of the CC write, free until its B
  // has been received, `during` until BVALID of FW_CTRL[2] rises and `after` from that cycle on. The three values
  // are the reference model's.
  struct Round {
    uint64_t request_w = 0, request_b = 0, ack_b = 0;
    bool before = false, during = false, after = false;
    std::vector<std::pair<uint64_t, bool>> samples;  // read cycle, FW_STATUS[3]
    std::vector<uint64_t> own_reads;                 // AR handshakes of the watch's reads
    uint64_t irq_rise = 0, irq_fall = 0;
  };
  Round round;
  bool irq_watch = false;
  uint64_t status_errors = 0, irq_errors = 0;
  std::function<void(uint64_t)> on_ack;  // runs in the cycle BVALID of FW_CTRL[2] rises

  void start_round() {
    round = Round();
    round.before = env_.ref->ctl.flush_wait;
  }

  // The CC write goes out `phase` cycles after the next AR handshake of the watch's reads.
  void arm_request(uint32_t cc, uint64_t phase) {
    request_cc_ = cc;
    request_phase_ = phase;
    request_armed_ = true;
  }
  void arm_ack(uint64_t phase) {
    ack_phase_ = phase;
    ack_armed_ = true;
  }
  bool busy() const { return ar_mine_ || r_mine_; }
  void start_reads() {
    window_reads_ = 0;
    inject_ = true;
  }
  void stop_reads() { inject_ = false; }

  // Model state dropped with rst_n
  void reset() {
    reads_.clear();
    aw_.clear();
    w_.clear();
    ar_mine_ = r_mine_ = false;
    r_was_valid_ = b_was_valid_ = false;
    request_armed_ = ack_armed_ = false;
    request_at_ = ack_at_ = 0;
    inject_ = irq_watch = false;
    round = Round();
  }

  int expected(uint64_t t) const {
    if (!round.request_w || t < round.request_w) return round.before;
    if (!round.request_b || t <= round.request_b) return -1;
    if (!round.ack_b || t < round.ack_b) return round.during;
    return round.after;
  }

 private:
  struct Read {
    uint32_t addr = 0;
    bool mine = false;
  };

  void drive(Pins& pins) {
    if (pins.fw.ar_valid) {
      if (inject_ || ar_mine_ || r_mine_)
        TB_ERROR("the firmware model sent a read while the test held the read channel");
      return;
    }
    if (!ar_mine_ && !r_mine_ && inject_) ar_mine_ = true;
    if (!ar_mine_) return;
    pins.fw.ar_valid = true;
    pins.fw.ar_addr = fwreg::kStatus;
    pins.fw.r_ready = true;
  }

  void observe() {
    const LitePort& port = env_.pins.fw;
    uint64_t cycle = env_.cycle;

    // Write channel
    if (port.aw_valid && port.aw_ready) aw_.push_back(port.aw_addr);
    if (port.w_valid && port.w_ready) w_.push_back(port.w_data);
    if (port.b_valid && !aw_.empty() && !w_.empty()) {
      bool ack = aw_.front() == fwreg::kCtrl && (w_.front() & 4);
      aw_.pop_front();
      w_.pop_front();
      if (ack) {
        if (b_was_valid_) TB_ERROR("BVALID of FW_CTRL[2] did not rise from low");
        round.ack_b = cycle;
        env_.ref->flush_acknowledged();
        round.after = env_.ref->ctl.flush_wait;
        if (on_ack) on_ack(cycle);
      }
    } else if (port.b_valid) {
      TB_ERROR("firmware B response without an open write");
    }
    b_was_valid_ = port.b_valid;

    // Read data
    if (port.r_valid) {
      if (r_was_valid_) TB_ERROR("firmware R beats in consecutive cycles, so the read cycle of the second is unknown");
      if (reads_.empty()) {
        TB_ERROR("firmware R beat without an open read");
      } else {
        Read read = reads_.front();
        reads_.pop_front();
        if (read.mine) r_mine_ = false;
        if (read.addr == fwreg::kStatus) sample(cycle - 1, (port.r_data >> 3) & 1);
      }
    }
    r_was_valid_ = port.r_valid;

    // Read address
    if (port.ar_valid && port.ar_ready) {
      bool mine = ar_mine_;
      reads_.push_back({port.ar_addr, mine});
      if (mine) {
        ar_mine_ = false;
        r_mine_ = true;
        round.own_reads.push_back(cycle);
        if (++window_reads_ >= 4) {
          if (request_armed_) request_at_ = cycle + request_phase_;
          if (ack_armed_) ack_at_ = cycle + ack_phase_;
          request_armed_ = ack_armed_ = false;
        }
      }
    }

    // Requests at their chosen cycle
    if (request_at_ && cycle == request_at_) {
      request_at_ = 0;
      uint32_t cc = request_cc_;
      env_.bar->write32(bar::kCc, cc, [this](uint64_t, uint32_t, uint64_t at) { round.request_b = at; });
      env_.bar->accept_last([this, cc](uint64_t at) {
        env_.ref->cc_written(cc);
        round.request_w = at;
        round.during = env_.ref->ctl.flush_wait;
      });
    }
    if (ack_at_ && cycle == ack_at_) {
      ack_at_ = 0;
      if (!env_.fw->lite.idle()) TB_ERROR("the firmware model was busy when FW_CTRL[2] was due");
      env_.fw->lite.write(fwreg::kCtrl, 4);
    }

    // Interrupt line, one cycle behind FW_STATUS
    if (irq_watch) {
      int was = expected(cycle - 1);
      if (was >= 0 && bool(was) != env_.pins.fw_irq && irq_errors++ < 8)
        TB_ERROR("fw_irq_o %d with FW_IRQ_EN = 0x8 in cycle %s, expected FW_STATUS[3] of the cycle before, %d",
                 env_.pins.fw_irq, where(cycle).c_str(), was);
      if (env_.pins.fw_irq != irq_was_) (env_.pins.fw_irq ? round.irq_rise : round.irq_fall) = cycle;
    }
    irq_was_ = env_.pins.fw_irq;
  }

  void sample(uint64_t t, bool value) {
    round.samples.push_back({t, value});
    int want = expected(t);
    if (want >= 0 && bool(want) != value && status_errors++ < 8)
      TB_ERROR("FW_STATUS[3] read %d in cycle %s, expected %d", value, where(t).c_str(), want);
  }

  // A cycle named by its distance from the events of the round
  std::string where(uint64_t t) const {
    char text[160];
    if (round.ack_b)
      std::snprintf(text, sizeof text, "%" PRIu64 " (%+" PRId64 " from the rise of BVALID of FW_CTRL[2])", t,
                    int64_t(t) - int64_t(round.ack_b));
    else if (round.request_b)
      std::snprintf(text, sizeof text, "%" PRIu64 " (%+" PRId64 " from B of the CC write, before FW_CTRL[2])", t,
                    int64_t(t) - int64_t(round.request_b));
    else
      std::snprintf(text, sizeof text, "%" PRIu64 " (before the shutdown request)", t);
    return text;
  }

  Env& env_;
  std::deque<Read> reads_;
  std::deque<uint32_t> aw_, w_;
  bool inject_ = false;
  bool ar_mine_ = false, r_mine_ = false;
  uint64_t window_reads_ = 0;
  bool r_was_valid_ = false, b_was_valid_ = false, irq_was_ = false;
  uint32_t request_cc_ = 0;
  uint64_t request_phase_ = 0, ack_phase_ = 0;
  bool request_armed_ = false, ack_armed_ = false;
  uint64_t request_at_ = 0, ack_at_ = 0;
};

// PORT HAND-OVER
// The firmware model stops polling and finishes its access before the watch sends reads of its own.
bool lend_port(Env& env, StatusWatch& watch) {
  env.fw->hold_polls = true;
  if (!env.run_until([&] { return env.fw->lite.idle(); }, 20000, "the firmware model to finish its access"))
    return false;
  watch.start_reads();
  return true;
}

bool return_port(Env& env, StatusWatch& watch) {
  watch.stop_reads();
  bool done = env.run_until([&] { return !watch.busy(); }, 1000, "the last FW_STATUS read of the test");
  env.fw->hold_polls = false;
  return done;
}

bool write_irq_enable(Env& env, StatusWatch& watch, uint32_t value) {
  watch.irq_watch = false;
  bool done = false;
  env.fw->lite.write(fwreg::kIrqEn, value, [&](uint32_t, uint32_t) { done = true; });
  if (!env.run_until([&] { return done; }, 20000, "the FW_IRQ_EN write")) return false;
  env.run(4);
  watch.irq_watch = value == kIrqFlush;
  return true;
}

uint16_t submit_admin(Env& env, uint8_t opcode, uint32_t cdw10) {
  uint16_t cid = env.driver->next_cid(0);
  env.driver->post(0, make_admin(opcode, cid, cdw10, 0));
  env.driver->ring(0);
  return cid;
}

uint16_t submit_identify(Env& env) {
  uint16_t cid = env.driver->next_cid(0);
  HostDriver::Buffer buffer = env.driver->make_prp(4096, 0);
  env.driver->post(0, make_admin(op::kIdentify, cid, 1, 0, buffer.prp1, buffer.prp2)).pages = buffer.pages;
  env.driver->ring(0);
  return cid;
}

void load(Env& env, uint32_t per_queue) {
  for (uint16_t sqid = 1; sqid <= kQueues; ++sqid) {
    uint32_t room = std::min(per_queue, env.driver->sq_space(sqid));
    for (uint32_t i = 0; i < room; ++i) {
      uint32_t nlb = uint32_t(env.rng.range(0, 15));
      uint64_t slba = env.rng.range(0, (1u << 20) - 16);
      uint8_t opcode = env.rng.chance(0.5) ? op::kRead : op::kWrite;
      uint32_t offset = env.rng.chance(0.5) ? uint32_t(env.rng.range(0, 1023)) * 4 : 0;
      env.post_rw(sqid, opcode, 1, slba, nlb, offset);
    }
    if (room) env.driver->ring(sqid);
  }
}

bool bring_up(Env& env, StatusWatch& watch, bool first, bool enable) {
  if (first)
    env.reset();
  else
    env.hard_reset(10, [&] { watch.reset(); });
  if (!enable) return true;
  if (!env.enable()) return false;
  env.ref->enable_acknowledged();
  for (uint16_t q = 1; q <= kQueues; ++q) {
    uint32_t vector = q % uint32_t(env.build.vectors);
    if (!env.create_cq(q, kQueueSize, vector) || !env.create_sq(q, kQueueSize, q)) {
      TB_ERROR("queue pair %u could not be created", q);
      return false;
    }
  }
  return true;
}

// Admin commands still owed a CQE, other than the parked ones
size_t admin_unanswered(Env& env) {
  size_t count = 0;
  for (const auto& kv : env.ref->commands)
    if (kv.second.sqid == 0 && !env.fw->parked_cid(kv.second.cid)) count++;
  return count;
}

size_t io_running(Env& env) {
  size_t count = 0;
  for (const auto& kv : env.ref->commands)
    if (kv.second.sqid != 0 && kv.second.ftl_seen) count++;
  return count;
}

uint32_t read_csts(Env& env) { return env.bar_read32(bar::kCsts); }

// ONE SHUTDOWN
// A normal shutdown with FW_STATUS[3] watched from before the request to after the acknowledgement. `phase` moves
// the CC write and FW_CTRL[2] against the watch's own reads, so rounds of every phase sample every cycle offset.
bool shutdown_round(Env& env, StatusWatch& watch, Ack ack, uint64_t phase, bool first,
                    std::map<Ack, std::set<int64_t>>& offsets) {
  bool ready = ack != Ack::kDisabled;
  const char* name = ack_name(ack);
  uint64_t round_start = env.cycle;
  if (!bring_up(env, watch, first, ready)) return false;
  env.fw->hold_flush = true;
  watch.start_round();

  // Commands in flight, firmware holding admin commands taken and in the mailbox, an AER parked
  uint16_t aer = 0;
  std::set<uint32_t> running;
  uint64_t cqes_after_ack = 0;
  env.on_cqe = [&](uint16_t cqid, uint32_t, const Cqe&, uint64_t) {
    if (cqid != 0 && watch.round.ack_b) cqes_after_ack++;
  };
  if (ready) {
    env.fw->park_hook = [](const Sqe& sqe) { return sqe.opcode() == op::kAsyncEvent; };
    aer = submit_admin(env, op::kAsyncEvent, 0);
    if (!env.run_until([&] { return env.fw->parked_cid(aer); }, 50000, "the AER to be parked")) return false;
    env.fw->config.answer_delay_min = ack == Ack::kLate ? 300 : 100;
    env.fw->config.answer_delay_max = ack == Ack::kLate ? 1000 : 400;
    submit_identify(env);
    submit_admin(env, op::kGetFeatures, 0x07);
    if (!env.run_until([&] { return env.fw->answers_pending() >= 2; }, 50000, "firmware to take two admin commands"))
      return false;
  }
  if (!write_irq_enable(env, watch, kIrqFlush)) return false;
  if (ready) {
    // Firmware hears no interrupt now, so these two wait in the mailbox.
    submit_admin(env, op::kGetFeatures, 0x08);
    submit_admin(env, op::kGetFeatures, 0x07);
    uint64_t start = env.cycle;
    while ((fw_read32(env, fwreg::kMbxHead) & 0x80000003u) != 0x80000002u) {
      if (env.cycle - start > 20000) {
        TB_ERROR("%s: two admin entries never waited in the mailbox", name);
        return false;
      }
      env.run(50);
    }
    if (ack == Ack::kEarly) {
      env.ftl->hold_completions = true;
      load(env, 12);
      if (!env.run_until([&] { return env.ftl->held() >= 8; }, 100000, "the FTL to hold commands")) return false;
    } else {
      env.ftl->config.cpl_delay_min = 200;
      env.ftl->config.cpl_delay_max = 1500;
      load(env, 8);
      env.run(env.rng.range(200, 800));
    }
  }

  // Request, watched by the test's reads
  if (!lend_port(env, watch)) return false;
  uint32_t ams = (env.ref->cfg.ams & 7) << 11;
  watch.arm_request(ready ? kCcEnable | ams | kShnNormal : kCcIdle | kShnNormal, phase);
  if (!env.run_until([&] { return watch.round.request_w != 0; }, 2000, "the W handshake of the CC write")) return false;
  for (const auto& kv : env.ref->commands) {
    const RefModel::Command& cmd = kv.second;
    if (cmd.sqid == 0) continue;
    const RefModel::SqState& sq = env.ref->sqs[cmd.sqid];
    if (cmd.ftl_seen || (cmd.sq_index < sq.entry.size() && sq.entry[cmd.sq_index] == 3)) running.insert(kv.first);
  }
  if (!watch.round.during) TB_ERROR("%s: the reference model has no shutdown waiting for firmware", name);
  if (!env.run_until([&] { return watch.round.request_b != 0; }, 2000, "B of the CC write")) return false;
  env.run(24);
  if (!return_port(env, watch)) return false;
  uint32_t csts = read_csts(env);
  if (shst(csts) != 1 || bool(csts & 1) != ready)
    TB_ERROR("%s: CSTS 0x%x after the request, expected RDY %d and SHST 01b", name, csts, ready);

  // Firmware answers what it holds. The FTL goes on, or holds its commands in the early case.
  if (ready) {
    bool quiet = env.run_until(
        [&] {
          if (env.fw->answers_pending() || admin_unanswered(env)) return false;
          return ack == Ack::kEarly || (io_running(env) == 0 && env.ftl->idle() && env.mem->idle());
        },
        400000, "firmware to answer its admin commands");
    if (!quiet) return false;
    env.run(200);
    csts = read_csts(env);
    if (shst(csts) != 1) TB_ERROR("%s: SHST %u before FW_CTRL[2], expected 01b", name, shst(csts));
    if (ack == Ack::kEarly && env.ftl->held() == 0)
      TB_ERROR("%s: the FTL holds no command at the acknowledgement", name);
    if (!env.fw->parked_cid(aer)) TB_ERROR("%s: the AER is no longer parked", name);
  }

  // Acknowledgement, watched by the test's reads
  uint32_t csts_after = ~0u;
  if (!ready)
    watch.on_ack = [&](uint64_t) {
      env.bar->read32(bar::kCsts, [&](uint64_t value, uint32_t, uint64_t) { csts_after = uint32_t(value); });
    };
  if (!lend_port(env, watch)) return false;
  watch.arm_ack(phase);
  if (!env.run_until([&] { return watch.round.ack_b != 0; }, 2000, "BVALID of FW_CTRL[2]")) return false;
  env.run(24);
  if (!return_port(env, watch)) return false;
  watch.on_ack = nullptr;
  if (watch.round.after) TB_ERROR("%s: the reference model still waits for firmware after FW_CTRL[2]", name);
  for (const auto& sample : watch.round.samples) {
    int64_t offset = int64_t(sample.first) - int64_t(watch.round.ack_b);
    if (offset >= -kWindow && offset <= kWindow) offsets[ack].insert(offset);
  }

  // The shutdown completes
  if (!ready) {
    if (!env.run_until([&] { return csts_after != ~0u; }, 2000, "the CSTS read after FW_CTRL[2]")) return false;
    if (shst(csts_after) != 2 || (csts_after & 1))
      TB_ERROR("%s: CSTS 0x%x read from the cycle after BVALID of FW_CTRL[2], expected RDY 0 and SHST 10b", name,
               csts_after);
  } else {
    if (ack == Ack::kEarly) {
      // SHST waits for the slots the FTL holds.
      for (int i = 0; i < 4; ++i) {
        env.run(150);
        csts = read_csts(env);
        if (shst(csts) != 1) {
          TB_ERROR("%s: SHST %u with the FTL holding %zu commands after FW_CTRL[2], expected 01b", name, shst(csts),
                   env.ftl->held());
          break;
        }
      }
      if (env.ftl->held() == 0) TB_ERROR("%s: the FTL let its commands go before the check of SHST", name);
      env.ftl->hold_completions = false;
    }
    uint64_t start = env.cycle;
    for (;;) {
      csts = read_csts(env);
      if (shst(csts) == 2) break;
      if (env.cycle - start > 200000) {
        TB_ERROR("%s: SHST still %u after 200000 cycles, FTL holds %s", name, shst(csts), env.ftl->describe().c_str());
        return false;
      }
    }
    env.mem->enabled = false;
    env.mem->disabled_reason = "CSTS.SHST reads 10b";
    if (!(csts & 1)) TB_ERROR("%s: CSTS.RDY fell in a normal shutdown", name);
    if (!env.mem->idle()) TB_ERROR("%s: SHST reads 10b with host requests open", name);
    if (env.ftl->held()) TB_ERROR("%s: SHST reads 10b while the FTL holds %zu commands", name, env.ftl->held());
    for (const auto& kv : env.ref->commands) {
      const RefModel::Command& cmd = kv.second;
      if (running.count(kv.first) || cmd.ftl_seen)
        TB_ERROR("%s: SHST reads 10b while SQ %u CID %u, fetched before the shutdown, has no CQE", name, cmd.sqid,
                 cmd.cid);
    }
    if (size_t owed = admin_unanswered(env)) TB_ERROR("%s: SHST reads 10b with %zu admin commands owed a CQE", name, owed);
    if (ack == Ack::kEarly && cqes_after_ack == 0) TB_ERROR("%s: no I/O CQE was posted after FW_CTRL[2]", name);

    // A parked answer after SHST 10b is never posted. Host memory takes no request now. In odd phases the AER
    // stays parked, and firmware gives it up in the drain.
    if (phase % 2 == 0) {
      if (!env.fw->answer_parked(aer, 0, Status())) TB_ERROR("%s: firmware no longer holds the parked AER", name);
      env.run(600);
    }
    if (!env.ref->find(0, aer)) TB_ERROR("%s: the parked AER completed after SHST read 10b", name);
  }
  if (fw_read32(env, fwreg::kStatus) & 8) TB_ERROR("%s: FW_STATUS[3] set after the shutdown completed", name);
  if (!write_irq_enable(env, watch, kIrqAll)) return false;

  // The samples that bound the request and the acknowledgement
  const StatusWatch::Round& r = watch.round;
  size_t before = 0, during = 0, after = 0;
  int64_t last_low = 0, first_high = 0;
  for (const auto& sample : r.samples) {
    int64_t from_w = int64_t(sample.first) - int64_t(r.request_w);
    if (sample.first < r.request_w) before++;
    if (sample.first > r.request_b && sample.first < r.ack_b) during++;
    if (sample.first >= r.ack_b) after++;
    if (sample.first < r.ack_b && !sample.second) last_low = from_w;
    if (sample.second && !first_high) first_high = from_w;
  }
  if (!before || !during || !after)
    TB_ERROR("%s: FW_STATUS read %zu times before the request, %zu while it waited and %zu after FW_CTRL[2]", name,
             before, during, after);
  if (!r.irq_rise || !r.irq_fall) TB_ERROR("%s: fw_irq_o did not rise and fall with FW_IRQ_EN = 0x8", name);
  std::printf("fw_ack_cycle: %s, phase %" PRIu64 ", cycles %" PRIu64 " to %" PRIu64 ": from the CC W handshake, B "
              "%+" PRId64 ", FW_STATUS[3] last read 0 %+" PRId64 " and first read 1 %+" PRId64 ", fw_irq_o rose "
              "%+" PRId64 ". From BVALID of FW_CTRL[2], fw_irq_o fell %+" PRId64 ". %zu FW_STATUS reads\n",
              name, phase, round_start, env.cycle, int64_t(r.request_b) - int64_t(r.request_w), last_low, first_high,
              int64_t(r.irq_rise) - int64_t(r.request_w), int64_t(r.irq_fall) - int64_t(r.ack_b), r.samples.size());

  // CC.EN clear drains the parked slot
  if (ready) {
    size_t held = env.fw->parked();
    uint64_t drain_acks = env.fw->drain_acks;
    env.write_cc(kCcIdle);
    uint64_t start = env.cycle;
    while (read_csts(env) & 1) {
      if (env.cycle - start > 100000) {
        TB_ERROR("%s: CSTS.RDY still 1 100000 cycles after CC.EN clear with a parked slot", name);
        return false;
      }
    }
    if (held && env.fw->drain_acks == drain_acks)
      TB_ERROR("%s: the drain ended while firmware held the parked AER and had not given it up", name);
  }
  env.on_cqe = nullptr;
  env.fw->park_hook = nullptr;
  env.ftl->config.cpl_delay_min = 0;
  env.ftl->config.cpl_delay_max = 40;
  return true;
}

// FW_STATUS[3] across normal shutdowns: set from the request, held while firmware holds admin commands and the
// I/O runs, 0 from the cycle BVALID of FW_CTRL[2] rises and 1 in the cycle before.
bool test_fw_ack_cycle(Env& env, const Args&) {
  StatusWatch watch(env);
  std::map<Ack, std::set<int64_t>> offsets;
  bool first = true;
  for (uint64_t phase = 0; phase < 3; ++phase) {
    for (Ack ack : {Ack::kLate, Ack::kEarly, Ack::kDisabled}) {
      if (!shutdown_round(env, watch, ack, phase, first, offsets)) return false;
      first = false;
    }
  }

  // Both sides of the edge, sampled in every kind of shutdown
  for (Ack ack : {Ack::kLate, Ack::kEarly, Ack::kDisabled}) {
    std::string list;
    for (int64_t offset : offsets[ack]) list += " " + std::to_string(offset);
    std::printf("fw_ack_cycle: %s, FW_STATUS read cycles from the rise of BVALID:%s\n", ack_name(ack), list.c_str());
    for (int64_t offset : {-1, 0})
      if (!offsets[ack].count(offset))
        TB_ERROR("%s: no FW_STATUS read sampled the cycle %+" PRId64 " from the rise of BVALID of FW_CTRL[2]",
                 ack_name(ack), offset);
  }

  // A working controller after the last shutdown
  env.fw->hold_flush = false;
  if (!bring_up(env, watch, false, true)) return false;
  load(env, 8);
  return settle(env, 400000);
}

}  // namespace

const std::vector<TestEntry>& fw_ack_tests() {
  static const std::vector<TestEntry> list = {
      {"fw_ack_cycle", test_fw_ack_cycle, 3'000'000},
  };
  return list;
}

}  // namespace sx
