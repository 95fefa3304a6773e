#include "host_driver.h"

#include <algorithm>

namespace sx {

// BAR0 MASTER
void BarMaster::write32(uint32_t addr, uint32_t value, std::function<void(uint64_t, uint32_t, uint64_t)> done,
                        uint64_t not_before) {
  if (addr == bar::kCc) {
    fn_drain_asked[user] = !(value & 1) || ((value >> 14) & 3) == 2;
  }
  Op op;
  op.write = true;
  op.addr = addr;
  op.data = value;
  op.bytes = 4;
  op.done = std::move(done);
  op.not_before = not_before;
  op.fn = user;
  queue_.push_back(std::move(op));
}

void BarMaster::write64(uint32_t addr, uint64_t value, std::function<void(uint64_t, uint32_t, uint64_t)> done) {
  if (!allow_64bit) {
    write32(addr, uint32_t(value));
    write32(addr + 4, uint32_t(value >> 32), std::move(done));
    return;
  }
  Op op;
  op.write = true;
  op.addr = addr;
  op.data = value;
  op.bytes = 8;
  op.done = std::move(done);
  op.fn = user;
  queue_.push_back(std::move(op));
}

void BarMaster::write32_accepted(uint32_t addr, uint32_t value, std::function<void(uint64_t)> accepted) {
  write32(addr, value);
  queue_.back().accepted = std::move(accepted);
}

void BarMaster::read32(uint32_t addr, std::function<void(uint64_t, uint32_t, uint64_t)> done) {
  Op op;
  op.addr = addr;
  op.bytes = 4;
  op.done = std::move(done);
  op.fn = user;
  queue_.push_back(std::move(op));
}

void BarMaster::read64(uint32_t addr, std::function<void(uint64_t, uint32_t, uint64_t)> done) {
  Op op;
  op.addr = addr;
  op.bytes = 8;
  op.done = std::move(done);
  op.fn = user;
  queue_.push_back(std::move(op));
}

void BarMaster::write_burst(uint32_t addr, const std::vector<uint64_t>& beats, uint32_t burst,
                            std::function<void(uint32_t resp)> done) {
  Op op;
  op.write = true;
  op.addr = addr;
  op.bytes = 8;
  op.beats = uint32_t(beats.size());
  op.burst = burst;
  op.data_beats = beats;
  op.data = beats.front();
  if (done) op.done = [done](uint64_t, uint32_t resp, uint64_t) { done(resp); };
  op.fn = user;
  queue_.push_back(std::move(op));
}

void BarMaster::read_burst(uint32_t addr, uint32_t beats, uint32_t burst,
                           std::function<void(const std::vector<uint64_t>&, uint32_t resp)> done) {
  Op op;
  op.addr = addr;
  op.bytes = 8;
  op.beats = beats;
  op.burst = burst;
  auto shared = std::make_shared<std::function<void(const std::vector<uint64_t>&, uint32_t)>>(std::move(done));
  op.done = [this, shared](uint64_t, uint32_t resp, uint64_t) { (*shared)(r_beats_, resp); };
  op.fn = user;
  queue_.push_back(std::move(op));
}

void BarMaster::write_strobed(uint32_t addr, uint64_t value, uint32_t strb, std::function<void(uint32_t resp)> done) {
  Op op;
  op.write = true;
  op.addr = addr & ~7u;
  op.bytes = 8;
  op.data = value;
  op.strb = strb;
  if (done) op.done = [done](uint64_t, uint32_t resp, uint64_t) { done(resp); };
  op.fn = user;
  queue_.push_back(std::move(op));
}

void BarMaster::accept_last(std::function<void(uint64_t)> accepted) { queue_.back().accepted = std::move(accepted); }

void BarMaster::reset() {
  queue_.clear();
  writes_open_.clear();
  writes_.clear();
  reads_open_.clear();
  ar_pending_ = false;
  w_beat_ = 0;
  r_beats_.clear();
}

void BarMaster::drive(Pins& pins) {
  AxiPort& port = pins.bar;
  // A write may start while the previous one still waits for its W handshake only with pipeline_writes.
  bool write_room = writes_.empty() || (pipeline_writes && writes_.size() < 2 && writes_.back().aw_done);
  bool read_room = reads_open_.size() < std::max<uint32_t>(1, reads_in_flight);
  if (!ar_pending_ && !queue_.empty() && queue_.front().not_before <= cycle_ + 1) {
    Op& op = queue_.front();
    if (op.write && write_room && reads_open_.empty()) {
      writes_.push_back(Issue{std::move(op), false, false});
      queue_.pop_front();
    } else if (!op.write && read_room && writes_.empty() && writes_open_.empty()) {
      issuing_ = std::move(op);
      queue_.pop_front();
      ar_pending_ = true;
    }
  }
  auto address = [](const Op& op) {
    AxiAx ax;
    ax.id = 0;
    ax.user = op.fn;
    ax.addr = op.addr;
    ax.len = op.beats - 1;
    ax.size = op.bytes == 8 ? 3 : 2;
    ax.burst = op.burst;
    return ax;
  };

  // AW of the oldest write without one, W beats of the oldest write still sending
  aw_driven_ = w_driven_ = nullptr;
  for (Issue& write : writes_)
    if (!write.aw_done) {
      aw_driven_ = &write;
      break;
    }
  for (Issue& write : writes_)
    if (!write.w_done) {
      w_driven_ = &write;
      break;
    }
  port.aw_valid = aw_driven_ != nullptr;
  if (aw_driven_) port.aw = address(aw_driven_->op);
  port.w_valid = w_driven_ != nullptr;
  port.w.data.fill(0);
  if (w_driven_) {
    const Op& op = w_driven_->op;
    uint32_t lane = op.addr % 8;
    uint64_t beat = op.data_beats.empty() ? op.data : op.data_beats[w_beat_];
    put_le(&port.w.data[lane], beat, int(op.bytes));
    port.w.strb = op.strb ? op.strb : ((1u << op.bytes) - 1) << lane;
    port.w.last = w_beat_ + 1 >= op.beats;
  }
  port.ar_valid = ar_pending_;
  port.ar = address(issuing_);
  b_ready_ = rng_.chance(b_ready);
  port.b_ready = b_ready_;
  port.r_ready = true;
}

void BarMaster::observe(const Pins& pins, uint64_t cycle) {
  const AxiPort& port = pins.bar;
  cycle_ = cycle;
  if (aw_driven_ && port.aw_ready) aw_driven_->aw_done = true;
  if (w_driven_ && port.w_ready && w_beat_ + 1 < w_driven_->op.beats) {
    w_beat_++;
  } else if (w_driven_ && port.w_ready) {
    w_driven_->w_done = true;
    w_beat_ = 0;
    if (w_driven_->op.accepted) w_driven_->op.accepted(cycle);
  }
  aw_driven_ = w_driven_ = nullptr;
  while (!writes_.empty() && writes_.front().aw_done && writes_.front().w_done) {
    writes_open_.push_back(std::move(writes_.front().op));
    writes_.pop_front();
  }
  if (ar_pending_ && port.ar_ready) {
    ar_pending_ = false;
    if (reads_open_.empty()) r_beats_.clear();
    reads_open_.push_back(issuing_);
  }
  if (port.b_valid && b_ready_) {
    if (writes_open_.empty()) {
      TB_ERROR("BAR0 B response with no write open");
    } else {
      Op op = std::move(writes_open_.front());
      writes_open_.pop_front();
      if (port.b.resp != 0) TB_INFO("BAR0 write 0x%04x answered with resp %u", op.addr, port.b.resp);
      if (op.done) op.done(op.data, port.b.resp, cycle);
    }
  }
  if (port.r_valid) {
    if (reads_open_.empty()) {
      TB_ERROR("BAR0 R beat with no read open");
    } else {
      const Op& read = reads_open_.front();
      uint64_t value = get_le(&port.r.data[read.addr % 8], int(read.bytes));
      r_beats_.push_back(value);
      bool last = r_beats_.size() >= read.beats;
      if (port.r.last != last) TB_ERROR("BAR0 read beat %zu of %u with RLAST %d", r_beats_.size(), read.beats,
                                        int(port.r.last));
      if (last) {
        Op done = std::move(reads_open_.front());
        reads_open_.pop_front();
        if (done.done) done.done(r_beats_.front(), port.r.resp, cycle);
        r_beats_.clear();
      }
    }
  }
}

// SQE BUILDERS
Sqe make_io(uint8_t opcode, uint16_t cid, uint32_t nsid, uint64_t slba, uint32_t nlb, uint64_t prp1, uint64_t prp2) {
  Sqe sqe;
  sqe.set_dw(0, opcode | (uint32_t(cid) << 16));
  sqe.set_dw(1, nsid);
  sqe.set_dw(6, uint32_t(prp1));
  sqe.set_dw(7, uint32_t(prp1 >> 32));
  sqe.set_dw(8, uint32_t(prp2));
  sqe.set_dw(9, uint32_t(prp2 >> 32));
  sqe.set_dw(10, uint32_t(slba));
  sqe.set_dw(11, uint32_t(slba >> 32));
  sqe.set_dw(12, nlb & 0xffff);
  return sqe;
}

void set_sgl(Sqe& sqe, const SglDescriptor& sgl1) {
  sqe.set_dw(0, (sqe.dw(0) & ~(3u << 14)) | (1u << 14));
  uint8_t raw[16];
  sgl1.encode(raw);
  for (int dw = 0; dw < 4; ++dw) sqe.set_dw(6 + dw, uint32_t(get_le(raw + 4 * dw, 4)));
}

Sqe make_admin(uint8_t opcode, uint16_t cid, uint32_t cdw10, uint32_t cdw11, uint64_t prp1, uint64_t prp2) {
  Sqe sqe;
  sqe.set_dw(0, opcode | (uint32_t(cid) << 16));
  sqe.set_dw(6, uint32_t(prp1));
  sqe.set_dw(7, uint32_t(prp1 >> 32));
  sqe.set_dw(8, uint32_t(prp2));
  sqe.set_dw(9, uint32_t(prp2 >> 32));
  sqe.set_dw(10, cdw10);
  sqe.set_dw(11, cdw11);
  return sqe;
}

// DRIVER
HostDriver::HostDriver(const BuildInfo& build, Rng& rng, HostMem& mem, RefModel& ref, BarMaster& bar, uint32_t function)
    : fn(function), build_(build), rng_(rng), mem_(mem), ref_(ref), bar_(bar),
      used_pages_(std::make_shared<std::set<uint64_t>>()) {}

// Pages come from a scattered window in the 52-bit space, so PRP entries are never contiguous by accident.
uint64_t HostDriver::alloc_pages(uint32_t count) {
  const uint64_t kLow = 0x10000, kHigh = (1ull << 40) / kPage;
  for (int attempt = 0; attempt < 100000; ++attempt) {
    uint64_t first = rng_.range(kLow, kHigh - count);
    bool clear = true;
    for (uint32_t i = 0; i < count && clear; ++i) clear = !used_pages_->count(first + i);
    if (!clear) continue;
    for (uint32_t i = 0; i < count; ++i) used_pages_->insert(first + i);
    return first * kPage;
  }
  TB_ERROR("host page allocator exhausted");
  return 0;
}

void HostDriver::free_pages(uint64_t addr, uint32_t count) {
  for (uint32_t i = 0; i < count; ++i) {
    used_pages_->erase(addr / kPage + i);
    mem_.forget_page(addr + i * kPage);
  }
}

HostDriver::Buffer HostDriver::make_prp(uint64_t length, uint32_t prp1_offset, uint32_t list_offset) {
  Buffer buffer;
  uint64_t pages = (prp1_offset + length + kPage - 1) / kPage;
  for (uint64_t i = 0; i < pages; ++i) buffer.pages.push_back(alloc_pages(1));
  buffer.prp1 = buffer.pages[0] + prp1_offset;
  if (pages == 2) buffer.prp2 = buffer.pages[1];
  if (pages > 2) {
    uint64_t list = alloc_pages(1);
    buffer.pages.push_back(list);
    uint64_t pointer = list + list_offset;
    buffer.prp2 = pointer;
    for (uint64_t i = 1; i < pages; ++i) {
      if (pointer % kPage == kPage - 8 && i + 1 < pages) {
        uint64_t next = alloc_pages(1);
        buffer.pages.push_back(next);
        mem_.write64(pointer, next);
        pointer = next;
      }
      mem_.write64(pointer, buffer.pages[i]);
      pointer += 8;
    }
  }
  return buffer;
}

HostDriver::SglBuffer HostDriver::make_sgl(SglLayout layout) {
  SglBuffer buffer;
  auto place = [&](uint64_t length, uint64_t offset) {
    uint32_t pages = uint32_t((offset + length + kPage - 1) / kPage);
    uint64_t base = alloc_pages(std::max<uint32_t>(pages, 1));
    for (uint32_t i = 0; i < pages; ++i) buffer.pages.push_back(base + i * kPage);
    return base + offset;
  };
  auto fill_data = [&](SglDescriptor& d) {
    if (d.type != sgl::kData || d.addr != 0 || d.length == 0) return;
    uint64_t offset = rng_.range(0, kPage - 1);
    if (!layout.byte_aligned) offset &= ~3ull;
    d.addr = place(d.length, offset);
    for (uint32_t i = 0; i < d.length; ++i) mem_.write8(d.addr + i, uint8_t(rng_.next()));
  };

  // Segments first, so pointers can be filled in
  std::vector<uint64_t> where(layout.segments.size());
  for (size_t k = 0; k < layout.segments.size(); ++k) {
    uint64_t bytes = 16 * layout.segments[k].size();
    uint64_t offset;
    if (layout.cross_page && layout.segments[k].size() >= 2 && bytes <= kPage)
      offset = kPage - 16 * rng_.range(1, layout.segments[k].size() - 1);
    else
      offset = 16 * rng_.range(0, (kPage - std::min<uint64_t>(bytes, kPage)) / 16);
    where[k] = place(std::max<uint64_t>(bytes, 16), offset);
  }
  auto link = [&](SglDescriptor& d, size_t target) {
    if (d.type != sgl::kSegment && d.type != sgl::kLastSegment) return;
    if (d.addr != 0 || target >= layout.segments.size()) return;
    d.addr = where[target];
    if (d.length == 0) d.length = uint32_t(16 * layout.segments[target].size());
  };
  link(layout.sgl1, 0);
  fill_data(layout.sgl1);
  for (size_t k = 0; k < layout.segments.size(); ++k) {
    for (size_t i = 0; i < layout.segments[k].size(); ++i) {
      SglDescriptor& d = layout.segments[k][i];
      link(d, k + 1);
      fill_data(d);
      uint8_t raw[16];
      d.encode(raw);
      mem_.write(where[k] + 16 * i, raw, 16);
    }
  }
  buffer.sgl1 = layout.sgl1;
  return buffer;
}

void HostDriver::setup_admin(uint32_t sq_size, uint32_t cq_size) {
  BarMaster::Scope scope(bar_, fn);
  uint64_t sq_base = alloc_pages((sq_size * 64 + kPage - 1) / kPage);
  uint64_t cq_base = alloc_pages((cq_size * 16 + kPage - 1) / kPage);
  bar_.write32(bar::kAqa, (sq_size - 1) | ((cq_size - 1) << 16));
  bar_.write64(bar::kAsq, sq_base);
  bar_.write64(bar::kAcq, cq_base);
  add_cq(0, cq_base, cq_size, 0, true);
  add_sq(0, sq_base, sq_size, 0);
}

void HostDriver::add_sq(uint16_t qid, uint64_t base, uint32_t size, uint16_t cqid) {
  Sq& sq = sqs[qid];
  sq = Sq();
  sq.qid = qid;
  sq.base = base;
  sq.size = size;
  sq.cqid = cqid;
  sq.next_cid = uint16_t(rng_.range(0, 0xffff));
  mem_.grant(base, uint64_t(size) * 64, kAccessRead, fn);
  ref_.create_sq(qid, base, size, cqid);
}

void HostDriver::add_cq(uint16_t qid, uint64_t base, uint32_t size, uint32_t vector, bool ien) {
  Cq& cq = cqs[qid];
  cq = Cq();
  cq.qid = qid;
  cq.base = base;
  cq.size = size;
  cq.vector = vector;
  cq.ien = ien;
  for (uint32_t i = 0; i < size; ++i) mem_.write(base + 16ull * i, std::array<uint8_t, 16>{}.data(), 16);
  mem_.grant(base, uint64_t(size) * 16, kAccessWrite, fn);
  ref_.create_cq(qid, base, size, ien, vector);
}

uint32_t HostDriver::sq_space(uint16_t qid) const {
  const Sq& sq = sqs.at(qid);
  return (sq.head + sq.size - sq.tail - 1) % sq.size;
}

uint16_t HostDriver::next_cid(uint16_t qid) {
  Sq& sq = sqs.at(qid);
  for (;;) {
    uint16_t cid = sq.next_cid++;
    if (!ref_.find(qid, cid) && !done.count(RefModel::key(qid, cid))) return cid;
  }
}

RefModel::Command& HostDriver::post(uint16_t qid, Sqe sqe) {
  Sq& sq = sqs.at(qid);
  if (sq_space(qid) == 0) TB_ERROR("test posts to full SQ %u", qid);
  uint64_t addr = sq.base + uint64_t(sq.tail) * 64;
  mem_.write(addr, sqe.bytes.data(), 64);
  auto read64 = [this](uint64_t a) { return mem_.read64(a); };
  RefModel::Command& cmd = ref_.submit(qid, sq.tail, sqe, read64);
  cmd.salt = uint32_t(rng_.next());

  // Regions the command may touch, and the data it must move
  const Prediction& pred = cmd.pred;
  uint32_t access = pred.dir == DataDir::kToHost ? kAccessWrite : kAccessRead;
  for (const HostSeg& seg : pred.map) mem_.grant(seg.addr, seg.length, access, fn);
  for (const HostSeg& seg : pred.list_bytes) mem_.grant(seg.addr, seg.length, kAccessRead, fn);
  if (pred.dir == DataDir::kFromHost) {
    cmd.write_data.resize(pred.length);
    for (const HostSeg& seg : pred.map) mem_.read(seg.addr, &cmd.write_data[seg.offset], seg.length);
  }
  sq.tail = (sq.tail + 1) % sq.size;
  return cmd;
}

void HostDriver::ring(uint16_t qid, uint64_t not_before) {
  BarMaster::Scope scope(bar_, fn);
  Sq& sq = sqs.at(qid);
  sq.rung = sq.tail;
  ref_.sq_doorbell(qid, sq.tail);
  bar_.write32(sq_doorbell_addr(qid), sq.tail, nullptr, not_before);
}

void HostDriver::ring_pair(uint16_t qid) {
  BarMaster::Scope scope(bar_, fn);
  Sq& sq = sqs.at(qid);
  Cq& cq = cqs.at(qid);
  sq.rung = sq.tail;
  ref_.sq_doorbell(qid, sq.tail);
  uint32_t head = cq.head;
  cq.unrung = 0;
  bar_.write_strobed(sq_doorbell_addr(qid), uint64_t(head) << 32 | sq.tail, 0xff, nullptr);
  bar_.accept_last([this, qid, head](uint64_t) { ref_.cq_doorbell(qid, head); });
}

void HostDriver::cq_doorbell(uint16_t qid, uint32_t value, std::function<void(uint64_t)> accepted) {
  BarMaster::Scope scope(bar_, fn);
  uint32_t addr = cq_doorbell_addr(qid);
  bar_.write32_accepted(addr, value, [this, qid, value, accepted](uint64_t cycle) {
    ref_.cq_doorbell(qid, value);
    if (accepted) accepted(cycle);
  });
}

// MSI-X
void HostDriver::program_vector(uint32_t vector, bool masked) {
  BarMaster::Scope scope(bar_, fn);
  RefModel::Vector& v = ref_.vectors.at(vector);
  if (!v.programmed) {
    v.address = 0xFEE0'0000ull + 0x2000ull * fn + 0x40ull * vector + (uint64_t(rng_.range(1, 0xff)) << 40);
    v.data = 0x4000 + 0x100 * fn + vector;
    v.programmed = true;
    mem_.grant(v.address, 4, kAccessWrite, fn);
  }
  uint32_t entry = bar::kMsixTable + 16 * vector;
  bar_.write32(entry + 0, uint32_t(v.address));
  bar_.write32(entry + 4, uint32_t(v.address >> 32));
  bar_.write32(entry + 8, v.data);
  mask_vector(vector, masked);
}

void HostDriver::mask_vector(uint32_t vector, bool masked, uint64_t not_before) {
  BarMaster::Scope scope(bar_, fn);
  uint32_t entry = bar::kMsixTable + 16 * vector;
  // The model takes an unmask at issue and a mask at its response, so a race reads as allowed.
  if (!masked) ref_.set_mask(vector, false, 0);
  bar_.write32(entry + 12, masked ? 1 : 0,
               [this, vector, masked](uint64_t, uint32_t, uint64_t cycle) {
                 if (masked) ref_.set_mask(vector, true, cycle);
               },
               not_before);
}

// CQE CONSUMPTION
void HostDriver::poll(uint64_t cycle) {
  for (auto& kv : cqs) {
    Cq& cq = kv.second;
    if (!cq.consume) continue;
    bool any = false;
    for (;;) {
      uint64_t addr = cq.base + uint64_t(cq.head) * 16;
      uint8_t raw[16];
      mem_.read(addr, raw, 16);
      Cqe cqe = Cqe::decode(raw);
      if (cqe.phase != cq.phase) break;
      Completion completion{cqe, cq.qid, cycle};
      done[RefModel::key(cqe.sqid, cqe.cid)] = completion;
      auto sq = sqs.find(cqe.sqid);
      if (sq != sqs.end() && cqe.sqhd < sq->second.size) sq->second.head = cqe.sqhd;
      cq.head = (cq.head + 1) % cq.size;
      if (cq.head == 0) cq.phase = !cq.phase;
      cq.unrung++;
      consumed++;
      any = true;
    }
    if (cq.unrung && !cq.paired && (cq.unrung >= cq.doorbell_batch || !any)) {
      cq_doorbell(cq.qid, cq.head);
      cq.unrung = 0;
    }
  }
}

}  // namespace sx
