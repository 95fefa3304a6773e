#include "fw_model.h"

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
    : build_(build), rng_(rng), ref_(ref), ftl_(ftl) {}

void FwModel::reset() {
  lite.reset();
  busy_ = false;
  answers_.clear();
  acknowledged = false;
}

std::vector<uint8_t> FwModel::identify_data(uint32_t cns, uint32_t nsid, const RefModel& ref, const BuildInfo& build) {
  std::vector<uint8_t> data(4096);
  for (size_t i = 0; i < data.size(); ++i) data[i] = uint8_t(i * 7 + cns * 31 + nsid);
  if (cns == 1) {
    data[77] = uint8_t(ref.cfg.mdts == 0 ? 6 : ref.cfg.mdts);
    data[512] = 0x66;
    data[513] = 0x44;
    put_le(&data[516], uint32_t(build.namespaces), 4);
  } else if (cns == 0 && nsid >= 1 && nsid <= ref.cfg.ns.size()) {
    const Namespace& ns = ref.cfg.ns[nsid - 1];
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
  lite.write(fwreg::kCfgArb, config.arb);
  for (size_t n = 0; n < ref_.cfg.ns.size(); ++n) {
    const Namespace& ns = ref_.cfg.ns[n];
    lite.write(fwreg::kNsBase + 16 * uint32_t(n), uint32_t(ns.nsze));
    lite.write(fwreg::kNsBase + 16 * uint32_t(n) + 4, uint32_t(ns.nsze >> 32) & 0xff);
    lite.write(fwreg::kNsBase + 16 * uint32_t(n) + 8, (ns.active ? 1 : 0) | ((ns.lbads & 0xf) << 4));
  }
}

void FwModel::service_status(uint32_t status) {
  if (status & 4) {
    configure();
    lite.write(fwreg::kCtrl, 1, [this](uint32_t, uint32_t) {
      acknowledged = true;
      busy_ = false;
    });
    return;
  }
  if (status & 1) {
    lite.read(fwreg::kEvent, [this](uint32_t value, uint32_t) {
      if (value >> 31) events.push_back({(value >> 24) & 0xf, (value >> 16) & 0x7f, value & 0xffff, cycle_});
      busy_ = false;
    });
    return;
  }
  if (status & 2) {
    take_entry();
    return;
  }
  busy_ = false;
}

void FwModel::take_entry() {
  lite.read(fwreg::kMbxHead, [this](uint32_t head, uint32_t) {
    max_entries_seen = std::max(max_entries_seen, head & 3);
    if (!(head >> 31)) {
      busy_ = false;
      return;
    }
    auto entry = std::make_shared<Answer>();
    entry->slot = (head >> 16) & 0xff;
    if (holds(entry->slot)) TB_ERROR("mailbox slot %u is already waiting for its answer", entry->slot);
    if (ftl_.holds(entry->slot)) TB_ERROR("mailbox slot %u is held by the FTL", entry->slot);
    for (int dw = 0; dw < 16; ++dw)
      lite.read(fwreg::kMbxSqe + 4 * uint32_t(dw), [entry, dw](uint32_t value, uint32_t) { entry->sqe.set_dw(dw, value); });
    lite.write(fwreg::kMbxPop, 1, [this, entry](uint32_t, uint32_t) {
      entry->due = cycle_ + rng_.range(config.answer_delay_min, config.answer_delay_max);
      answers_.push_back(*entry);
      busy_ = false;
    });
  });
}

void FwModel::answer(Answer& entry) {
  const Sqe& sqe = entry.sqe;
  RefModel::Command* cmd = ref_.find(0, sqe.cid());
  if (!cmd) TB_ERROR("mailbox entry for admin CID %u, which is not outstanding", sqe.cid());
  else if (!cmd->pred.to_firmware)
    TB_ERROR("admin opcode 0x%02x CID %u reached firmware but is run in hardware", sqe.opcode(), sqe.cid());
  else if (memcmp(cmd->sqe.bytes.data(), sqe.bytes.data(), 64) != 0)
    TB_ERROR("mailbox entry for admin CID %u differs from the submitted SQE", sqe.cid());

  Status status;
  uint32_t dw0 = 0;
  uint32_t fid = sqe.dw(10) & 0xff;
  uint32_t queues = uint32_t(build_.io_queues - 1);
  switch (sqe.opcode()) {
    case op::kIdentify:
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
  lite.write(fwreg::kMbxDw0, dw0);
  lite.write(fwreg::kMbxAnswer, ((entry.slot & 0xff) << 16) | status.pack(), [this](uint32_t, uint32_t) { admin_answered++; });
}

void FwModel::drive(Pins& pins) { lite.drive(pins); }

void FwModel::observe(const Pins& pins, uint64_t cycle) {
  cycle_ = cycle;
  lite.observe(pins);
  bool irq = pins.fw_irq;
  if (irq && !irq_) look_at_ = cycle + rng_.range(config.take_delay_min, config.take_delay_max);
  irq_ = irq;

  // Answers in order, Identify data first
  if (!answers_.empty() && answers_.front().due <= cycle && lite.idle()) {
    Answer& entry = answers_.front();
    bool identify = entry.sqe.opcode() == op::kIdentify;
    if (identify && !entry.transfer_started) {
      entry.transfer_started = true;
      FtlModel::AdminTransfer transfer;
      transfer.slot = entry.slot;
      transfer.to_host = true;
      transfer.data = identify_data(entry.sqe.dw(10) & 0xff, entry.sqe.nsid(), ref_, build_);
      transfer.total = 4096;
      Answer* target = &entry;
      transfer.done = [target](uint32_t, const std::vector<uint8_t>&) { target->transfer_done = true; };
      ftl_.admin_transfer(transfer);
    } else if (!identify || entry.transfer_done) {
      answer(entry);
      answers_.pop_front();
    }
  }

  if (!busy_ && lite.idle() && irq && cycle >= look_at_) {
    busy_ = true;
    lite.read(fwreg::kStatus, [this](uint32_t status, uint32_t) { service_status(status); });
  }
}

}  // namespace sx
