#include "fw_model.h"

#include <algorithm>

namespace sx {

// AXI4-LITE MASTER
void LiteMaster::write(uint32_t addr, uint32_t data, Done done) {
  Op op;
  op.write = true;
  op.addr = addr;
  op.data = data;
  op.done = std::move(done);
  queue_.push_back(std::move(op));
}

void LiteMaster::read(uint32_t addr, Done done) {
  Op op;
  op.addr = addr;
  op.done = std::move(done);
  queue_.push_back(std::move(op));
}

void LiteMaster::reset() {
  queue_.clear();
  active_ = false;
  aw_pending_ = w_pending_ = ar_pending_ = waiting_ = false;
}

void LiteMaster::drive(Pins& pins) {
  if (!active_ && !queue_.empty()) {
    op_ = std::move(queue_.front());
    queue_.pop_front();
    active_ = true;
    aw_pending_ = w_pending_ = op_.write;
    ar_pending_ = !op_.write;
    waiting_ = false;
  }
  LitePort& port = pins.fw;
  port.aw_valid = aw_pending_;
  port.aw_addr = op_.addr;
  port.w_valid = w_pending_;
  port.w_data = op_.data;
  port.w_strb = 0xf;
  port.ar_valid = ar_pending_;
  port.ar_addr = op_.addr;
  port.b_ready = true;
  port.r_ready = true;
}

void LiteMaster::observe(const Pins& pins) {
  const LitePort& port = pins.fw;
  if (!active_) return;
  if (aw_pending_ && port.aw_ready) aw_pending_ = false;
  if (w_pending_ && port.w_ready) w_pending_ = false;
  if (ar_pending_ && port.ar_ready) ar_pending_ = false;
  bool finished = false;
  uint32_t data = 0, resp = 0;
  if (op_.write && port.b_valid) {
    if (aw_pending_ || w_pending_) TB_ERROR("firmware B response before its address and data were taken");
    finished = true;
    resp = port.b_resp;
  }
  if (!op_.write && port.r_valid) {
    if (ar_pending_) TB_ERROR("firmware R response before its address was taken");
    finished = true;
    data = port.r_data;
    resp = port.r_resp;
  }
  if (finished) {
    if (resp != 0) TB_ERROR("firmware access to 0x%03x answered with resp %u", op_.addr, resp);
    active_ = false;
    Op op = std::move(op_);
    if (op.done) op.done(data, resp);
  }
}

// FIRMWARE
FwModel::FwModel(const BuildInfo& build, Rng& rng, RefModel& ref, FtlModel& ftl)
    : refs{&ref}, build_(build), rng_(rng), ref_(ref), ftl_(ftl) {}

size_t FwModel::give_up() {
  size_t held = answers_.size() + parked_.size();
  for (uint32_t& generation : generation_) generation++;
  answers_.clear();
  parked_.clear();
  flush_acked_ = false;
  fn_flush_acked_.fill(false);
  return held;
}

size_t FwModel::give_up(uint32_t fn) {
  size_t held = 0;
  generation_[fn]++;
  for (auto* list : {&answers_, &parked_})
    for (auto it = list->begin(); it != list->end();) {
      if (it->fn != fn) {
        ++it;
        continue;
      }
      held++;
      it = list->erase(it);
    }
  fn_flush_acked_[fn] = false;
  if (fn == 0) flush_acked_ = false;
  return held;
}

void FwModel::reset() {
  lite.reset();
  for (uint32_t& generation : generation_) generation++;
  flush_acked_ = false;
  fn_flush_acked_.fill(false);
  busy_ = false;
  answers_.clear();
  parked_.clear();
  acknowledged = false;
  fn_acknowledged.fill(false);
}

std::vector<uint8_t> FwModel::admin_data(const Sqe& sqe, const RefModel& ref, const BuildInfo& build) {
  uint32_t cns = sqe.dw(10) & 0xff;
  uint32_t nsid = sqe.nsid();
  if (sqe.opcode() == op::kGetLogPage) {
    uint32_t lid = sqe.dw(10) & 0xff;
    std::vector<uint8_t> data(RefModel::log_page_bytes(sqe));
    for (size_t i = 0; i < data.size(); ++i) data[i] = uint8_t((i >> 8) * 13 + i * 5 + lid * 17 + 1);
    return data;
  }
  if (sqe.opcode() != op::kIdentify) return {};
  std::vector<uint8_t> data(4096);
  for (size_t i = 0; i < data.size(); ++i) data[i] = uint8_t(i * 7 + cns * 31 + nsid);
  if (cns == 1) {
    data[77] = uint8_t(ref.shared().mdts == 0 ? 6 : ref.shared().mdts);
    data[512] = 0x66;
    data[513] = 0x44;
    put_le(&data[516], uint32_t(build.namespaces), 4);
  } else if (cns == 0 && nsid >= 1 && nsid <= ref.shared().ns.size()) {
    const Namespace& ns = ref.shared().ns[nsid - 1];
    uint64_t size = ns.active ? ns.nsze : 0;
    put_le(&data[0], size, 8);
    put_le(&data[8], size, 8);
    put_le(&data[16], 0, 8);
    data[25] = 0;
    data[26] = 0;
    put_le(&data[128], uint32_t(9 + ns.lbads) << 16, 4);
  }
  return data;
}

void FwModel::configure() {
  lite.write(fwreg::kCfgCap, (config.cap_to & 0xff) | ((config.dstrd & 3) << 8));
  lite.write(fwreg::kCfgMdts, ref_.cfg.mdts);
  lite.write(fwreg::kCfgArb, ref_.cfg.arb);
  if (ref_.cfg.sgl_zero_sc != 0x00 || ref_.cfg.sgl_bucket_sc != 0x11)
    lite.write(fwreg::kCfgSgl, (ref_.cfg.sgl_zero_sc & 0xff) | (ref_.cfg.sgl_bucket_sc & 0xff) << 8);
  if (ref_.cfg.coal_enable) write_coalescing();
  for (size_t n = 0; n < ref_.cfg.ns.size(); ++n) {
    const Namespace& ns = ref_.cfg.ns[n];
    lite.write(fwreg::kNsBase + 16 * uint32_t(n), uint32_t(ns.nsze));
    lite.write(fwreg::kNsBase + 16 * uint32_t(n) + 4, uint32_t(ns.nsze >> 32) & 0xff);
    lite.write(fwreg::kNsBase + 16 * uint32_t(n) + 8, (ns.active ? 1 : 0) | ((ns.lbads & 0xf) << 4));
  }
}

void FwModel::write_coalescing() {
  const ControllerConfig& cfg = ref_.cfg;
  for (uint32_t k = 0; k * 32 < uint32_t(build_.vectors); ++k) {
    uint32_t bits = 0;
    for (uint32_t i = 0; i < 32 && k * 32 + i < cfg.coal_disable.size(); ++i)
      if (cfg.coal_disable[k * 32 + i]) bits |= 1u << i;
    lite.write(fwreg::kCfgIvCd + 4 * k, bits);
  }
  lite.write(fwreg::kCfgTick, cfg.coal_tick & 0xffff);
  uint32_t coal = (cfg.coal_enable ? 1 : 0) | (cfg.coal_threshold & 0xff) << 8 | (cfg.coal_time & 0xff) << 16;
  lite.write(fwreg::kCfgCoal, coal);
}

// HMB
void FwModel::hmb_wait(std::function<void()> done) {
  lite.read(fwreg::kHmbCtrl, [this, done](uint32_t value, uint32_t) {
    if (value & 2)
      hmb_wait(done);
    else if (done)
      done();
  });
}

void FwModel::hmb_enable(uint64_t list, uint32_t count, uint32_t page, std::function<void()> done) {
  lite.write(fwreg::kHmbListLo, uint32_t(list) & ~0xfu);
  lite.write(fwreg::kHmbListHi, uint32_t(list >> 32));
  lite.write(fwreg::kHmbCount, count & 0xffff);
  lite.write(fwreg::kHmbPage, page & 0xf);
  lite.write(fwreg::kHmbCtrl, 1, [this, done](uint32_t, uint32_t) { hmb_wait(done); });
}

void FwModel::hmb_disable(std::function<void()> done) {
  lite.write(fwreg::kHmbCtrl, 0, [this, done](uint32_t, uint32_t) { hmb_wait(done); });
}

void FwModel::service_status(uint32_t status) {
  last_status = status;
  if (status & 0x40) {
    // Every admin command the PF's firmware holds is given up, parked ones included, and gets no CQE.
    give_up(0);
    acknowledged = false;
    fn_acknowledged[0] = false;
    lite.write(fwreg::kCtrl, 2, [this](uint32_t, uint32_t) {
      drain_acks++;
      fn_drain_acks[0]++;
      busy_ = false;
    });
    return;
  }
  if (status & 4) {
    configure();
    lite.write(fwreg::kCtrl, 1, [this](uint32_t, uint32_t) {
      acknowledged = true;
      fn_acknowledged[0] = true;
      busy_ = false;
    });
    return;
  }
  if ((status & 1) && !hold_events) {
    bool functions = build_.functions > 1;
    lite.read(fwreg::kEvent, [this, functions](uint32_t value, uint32_t) {
      if (!(value >> 31)) {
        busy_ = false;
        return;
      }
      FwEvent event{functions ? (value >> 28) & 7 : 0, 0, (value >> 24) & 0xf, (value >> 16) & 0x7f, value & 0xffff,
                    ((value >> 23) & 1) != 0, cycle_};
      if (!functions) {
        events.push_back(event);
        busy_ = false;
        return;
      }
      lite.read(fwreg::kEventCount, [this, event](uint32_t count, uint32_t) mutable {
        event.count = count;
        events.push_back(event);
        busy_ = false;
      });
    });
    return;
  }
  if (status & 2) {
    take_entry();
    return;
  }
  if ((status & 0x80) && build_.functions > 1) {
    service_functions(status);
    return;
  }
  if (!(status & 8)) flush_acked_ = flush_stuck_reported_ = false;
  if (status & 8) {
    // Flush once every taken command is answered or parked, and only once per request.
    if (flush_acked_) {
      if (!flush_stuck_reported_) TB_ERROR("FW_STATUS[3] still set after the flush acknowledgement");
      flush_stuck_reported_ = true;
      look_at_ = cycle_ + 4096;
      busy_ = false;
      return;
    }
    if (answers_of(0) || hold_flush) {
      look_at_ = cycle_ + 16;
      busy_ = false;
      return;
    }
    flush_acked_ = true;
    lite.write(fwreg::kCtrl, 4, [this](uint32_t, uint32_t) {
      flush_acks++;
      fn_flush_acks[0]++;
      busy_ = false;
    });
    return;
  }
  busy_ = false;
}

// VF NOTICES
void FwModel::service_functions(uint32_t status) {
  lite.read(fwreg::kFnPending, [this, status](uint32_t pending, uint32_t) {
    // The VFs take turns, so one whose shutdown waits for its own admin commands holds up no other.
    uint32_t fn = 0, count = uint32_t(build_.functions);
    for (uint32_t i = 0; i + 1 < count && !fn; ++i) {
      uint32_t f = 1 + (next_fn_ - 1 + i) % (count - 1);
      if ((pending >> f) & 1) fn = f;
    }
    if (fn) next_fn_ = fn % (count - 1) + 1;
    if (!fn) {
      busy_ = false;
      return;
    }
    lite.read(fwreg::fn_reg(fn, fwreg::kFnStatus),
              [this, fn, status](uint32_t fn_status, uint32_t) { service_function(fn, fn_status, status); });
  });
}

void FwModel::service_function(uint32_t fn, uint32_t fn_status, uint32_t status) {
  uint32_t ctrl = fwreg::fn_reg(fn, fwreg::kFnCtrl);
  if (fn_status & 0x40) {
    give_up(fn);
    fn_acknowledged[fn] = false;
    lite.write(ctrl, 2, [this, fn](uint32_t, uint32_t) {
      fn_drain_acks[fn]++;
      busy_ = false;
    });
    return;
  }
  if (fn_status & 0x10) {
    configure_function(fn);
    lite.write(ctrl, 1, [this, fn](uint32_t, uint32_t) {
      fn_acknowledged[fn] = true;
      busy_ = false;
    });
    return;
  }
  if (!(fn_status & 0x20)) fn_flush_acked_[fn] = false;
  if (fn_status & 0x20) {
    // Entries still in the mailbox may be of this function, so they are taken first.
    if (fn_flush_acked_[fn] || answers_of(fn) || fn_hold_flush[fn] || (status & 2)) {
      look_at_ = cycle_ + 16;
      busy_ = false;
      return;
    }
    fn_flush_acked_[fn] = true;
    lite.write(ctrl, 4, [this, fn](uint32_t, uint32_t) {
      fn_flush_acks[fn]++;
      busy_ = false;
    });
    return;
  }
  busy_ = false;
}

void FwModel::configure_function(uint32_t fn) {
  const ControllerConfig& cfg = ref_of(fn).cfg;
  lite.write(fwreg::fn_reg(fn, fwreg::kFnArb), cfg.arb);
  uint32_t coal = (cfg.coal_enable ? 1 : 0) | (cfg.coal_threshold & 0xff) << 8 | (cfg.coal_time & 0xff) << 16;
  lite.write(fwreg::fn_reg(fn, fwreg::kFnCoal), coal);
}

void FwModel::write_resource(uint32_t fn, uint32_t reg, uint32_t value, std::function<void(uint32_t)> done) {
  lite.write(fwreg::fn_reg(fn, reg), value);
  lite.read(fwreg::fn_reg(fn, fwreg::kFnStatus), [done](uint32_t status, uint32_t) {
    if (done) done(status);
  });
}

void FwModel::setup_functions(std::function<void(bool)> done) {
  auto ok = std::make_shared<bool>(true);
  uint32_t count = uint32_t(std::min<size_t>(refs.size(), size_t(build_.functions)));
  for (uint32_t fn = 0; fn < count; ++fn) {
    const FnResources& res = refs[fn]->res;
    uint32_t queues = (res.sq_base & 0x7f) | (res.sq_count & 0x7f) << 16;
    uint32_t vectors = (res.vec_base & 0x7f) | (res.vec_count & 0x7f) << 16;
    for (auto write : {std::make_pair(fwreg::kFnQueues, queues), std::make_pair(fwreg::kFnVectors, vectors)})
      write_resource(fn, write.first, write.second, [ok, fn, write](uint32_t status) {
        if (status & 0x80) {
          TB_ERROR("function %u: resource write 0x%08x to FN %s refused", fn, write.second,
                   write.first == fwreg::kFnQueues ? "QUEUES" : "VECTORS");
          *ok = false;
        }
      });
    lite.write(fwreg::fn_reg(fn, fwreg::kFnNs), res.ns_attach & 0xf);
  }
  for (uint32_t fn = 0; fn < count; ++fn) {
    const FnResources& res = refs[fn]->res;
    uint32_t queues = (res.sq_base & 0x7f) | (res.sq_count & 0x7f) << 16;
    uint32_t vectors = (res.vec_base & 0x7f) | (res.vec_count & 0x7f) << 16;
    for (auto expect : {std::make_pair(fwreg::kFnQueues, queues), std::make_pair(fwreg::kFnVectors, vectors),
                        std::make_pair(fwreg::kFnNs, res.ns_attach & 0xf)})
      lite.read(fwreg::fn_reg(fn, expect.first), [ok, fn, expect](uint32_t value, uint32_t) {
        if (value != expect.second) {
          TB_ERROR("function %u: register 0x%02x reads 0x%08x, written 0x%08x", fn, expect.first, value, expect.second);
          *ok = false;
        }
      });
  }
  lite.read(fwreg::kStatus, [ok, done](uint32_t, uint32_t) {
    if (done) done(*ok);
  });
}

void FwModel::take_entry() {
  auto generations = generation_;
  lite.read(fwreg::kMbxHead, [this, generations](uint32_t head, uint32_t) {
    uint32_t fn = build_.functions > 1 ? (head >> 24) & 7 : 0;
    uint32_t generation = generations[fn];
    if (generation != generation_[fn]) {
      busy_ = false;
      return;
    }
    max_entries_seen = std::max(max_entries_seen, head & 3);
    if (!(head >> 31)) {
      busy_ = false;
      return;
    }
    auto entry = std::make_shared<Answer>();
    entry->fn = fn;
    entry->slot = (head >> 16) & 0xff;
    if (holds(entry->slot)) TB_ERROR("mailbox slot %u is already waiting for its answer", entry->slot);
    if (ftl_.holds(entry->slot)) TB_ERROR("mailbox slot %u is held by the FTL", entry->slot);
    for (int dw = 0; dw < 16; ++dw)
      lite.read(fwreg::kMbxSqe + 4 * uint32_t(dw), [entry, dw](uint32_t value, uint32_t) { entry->sqe.set_dw(dw, value); });
    lite.write(fwreg::kMbxPop, 1, [this, entry, generation](uint32_t, uint32_t) {
      if (generation != generation_[entry->fn]) {
        busy_ = false;
        return;
      }
      // Past the function's park limit firmware answers at once, as the host was told by AERL.
      if (park_hook && park_hook(entry->sqe) && parked(entry->fn) >= ref_of(entry->fn).park_limit()) {
        entry->due = cycle_;
        entry->transfer_started = true;
        entry->over_limit = true;
        answers_.push_back(*entry);
        busy_ = false;
        return;
      }
      if (park_hook && park_hook(entry->sqe)) {
        lite.write(fwreg::kMbxPark, (entry->slot & 0xff) << 16, [this, entry, generation](uint32_t, uint32_t) {
          if (generation == generation_[entry->fn]) parked_.push_back(*entry);
          busy_ = false;
        });
        return;
      }
      entry->due = cycle_ + rng_.range(config.answer_delay_min, config.answer_delay_max);
      entry->transfer_started = admin_data(entry->sqe, ref_of(entry->fn), build_).empty();
      answers_.push_back(*entry);
      busy_ = false;
    });
  });
}

void FwModel::answer(Answer& entry) {
  const Sqe& sqe = entry.sqe;
  RefModel& ref = ref_of(entry.fn);
  RefModel::Command* cmd = ref.find(0, sqe.cid());
  if (!cmd) TB_ERROR("mailbox entry of function %u for admin CID %u, which is not outstanding", entry.fn, sqe.cid());
  else if (!cmd->pred.to_firmware)
    TB_ERROR("admin opcode 0x%02x CID %u reached firmware but is run in hardware", sqe.opcode(), sqe.cid());
  else if (memcmp(cmd->sqe.bytes.data(), sqe.bytes.data(), 64) != 0)
    TB_ERROR("mailbox entry of function %u for admin CID %u differs from the submitted SQE", entry.fn, sqe.cid());

  Status status;
  uint32_t dw0 = 0;
  uint32_t fid = sqe.dw(10) & 0xff;
  if (entry.over_limit) {
    status = specific(kAerLimitExceeded);
    if (cmd) {
      cmd->firmware_status = status;
      cmd->firmware_dw0 = 0;
    }
    send_answer(entry.slot, 0, status);
    return;
  }
  uint32_t queues = ref.sq_count() ? ref.sq_count() - 1 : 0;
  switch (sqe.opcode()) {
    case op::kIdentify:
    case op::kGetLogPage:
      // DW0 is reserved here, so any value firmware writes must reach the CQE unchanged.
      dw0 = uint32_t(rng_.next());
      break;
    case op::kGetFeatures:
      dw0 = fid == 0x07 ? (queues << 16 | queues) : 0x1000 + fid;
      break;
    case op::kSetFeatures:
      dw0 = fid == 0x07 ? (queues << 16 | queues) : 0;
      break;
    default:
      status = generic(sc::kInvalidOpcode);
      status.dnr = true;
      break;
  }
  if (cmd) {
    cmd->firmware_status = status;
    cmd->firmware_dw0 = dw0;
  }
  send_answer(entry.slot, dw0, status);
}

void FwModel::send_answer(uint32_t slot, uint32_t dw0, Status status) {
  lite.write(fwreg::kMbxDw0, dw0);
  lite.write(fwreg::kMbxAnswer, ((slot & 0xff) << 16) | status.pack(), [this](uint32_t, uint32_t) { admin_answered++; });
}

bool FwModel::answer_parked(uint16_t cid, uint32_t dw0, Status status, uint32_t fn) {
  for (auto it = parked_.begin(); it != parked_.end(); ++it) {
    if (it->sqe.cid() != cid || it->fn != fn) continue;
    RefModel::Command* cmd = ref_of(fn).find(0, cid);
    if (cmd) {
      cmd->firmware_status = status;
      cmd->firmware_dw0 = dw0;
    }
    send_answer(it->slot, dw0, status);
    parked_.erase(it);
    return true;
  }
  return false;
}

bool FwModel::answer_now(uint16_t cid, uint32_t dw0, Status status, bool write_dw0, uint32_t fn) {
  for (Answer& entry : answers_) {
    if (entry.sqe.cid() != cid || entry.answered || entry.fn != fn) continue;
    if (RefModel::Command* cmd = ref_of(fn).find(0, cid)) {
      cmd->firmware_status = status;
      cmd->firmware_dw0 = dw0;
    }
    if (write_dw0) lite.write(fwreg::kMbxDw0, dw0);
    lite.write(fwreg::kMbxAnswer, ((entry.slot & 0xff) << 16) | status.pack(),
               [this](uint32_t, uint32_t) { admin_answered++; });
    entry.answered = true;
    return true;
  }
  return false;
}

// The buffer goes out as up to data_pieces_max requests in random order, each with the whole length as total.
void FwModel::start_data(Answer& entry, const std::vector<uint8_t>& data) {
  uint32_t pieces = uint32_t(rng_.range(1, std::max<uint32_t>(1, config.data_pieces_max)));
  std::vector<uint32_t> cuts = {0, uint32_t(data.size())};
  for (uint32_t i = 1; i < pieces; ++i) cuts.push_back(uint32_t(rng_.range(1, data.size() - 1)));
  std::sort(cuts.begin(), cuts.end());
  cuts.erase(std::unique(cuts.begin(), cuts.end()), cuts.end());
  std::vector<FtlModel::AdminTransfer> transfers;
  for (size_t i = 0; i + 1 < cuts.size(); ++i) {
    FtlModel::AdminTransfer transfer;
    transfer.fn = entry.fn;
    transfer.slot = entry.slot;
    transfer.to_host = true;
    transfer.offset = cuts[i];
    transfer.data.assign(data.begin() + cuts[i], data.begin() + cuts[i + 1]);
    transfer.total = uint32_t(data.size());
    Answer* target = &entry;
    uint32_t fn = entry.fn;
    uint32_t generation = generation_[fn];
    transfer.done = [this, target, generation, fn](uint32_t status, const std::vector<uint8_t>&) {
      if (generation != generation_[fn]) return;  // given up in a drain
      // Once firmware has answered, it may no longer hold the slot when the request is taken.
      if (status != kXferOk && !(target->answered && status == kXferProtocol))
        TB_ERROR("admin data transfer for slot %u answered with status %u", target->slot, status);
      target->pieces_done++;
    };
    transfers.push_back(std::move(transfer));
  }
  for (size_t i = transfers.size(); i > 1; --i) std::swap(transfers[i - 1], transfers[rng_.range(0, i - 1)]);
  entry.pieces = uint32_t(transfers.size());
  entry.pieces_done = 0;
  entry.transfer_started = true;
  for (const FtlModel::AdminTransfer& transfer : transfers) ftl_.admin_transfer(transfer);
}

void FwModel::drive(Pins& pins) { lite.drive(pins); }

void FwModel::observe(const Pins& pins, uint64_t cycle) {
  cycle_ = cycle;
  lite.observe(pins);
  bool irq = pins.fw_irq;
  if (irq && !irq_) look_at_ = cycle + rng_.range(config.take_delay_min, config.take_delay_max);
  irq_ = irq;

  // Answers in order, each after its data has moved. An entry answered early goes once its transfers have answered,
  // because their callbacks point at it.
  while (!answers_.empty() && answers_.front().answered &&
         (!answers_.front().transfer_started || answers_.front().pieces_done == answers_.front().pieces))
    answers_.pop_front();
  if (!answers_.empty() && answers_.front().due <= cycle && lite.idle() && !answers_.front().answered) {
    Answer& entry = answers_.front();
    if (!entry.transfer_started) {
      start_data(entry, admin_data(entry.sqe, ref_of(entry.fn), build_));
    } else if (entry.pieces_done == entry.pieces && !hold_answers) {
      answer(entry);
      answers_.pop_front();
    }
  }

  if (!busy_ && !hold_polls && lite.idle() && irq && cycle >= look_at_) {
    busy_ = true;
    lite.read(fwreg::kStatus, [this](uint32_t status, uint32_t) { service_status(status); });
  }
}

}  // namespace sx
