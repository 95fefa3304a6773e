#include "host_mem.h"

#include <algorithm>

namespace sx {

HostMem::HostMem(const BuildInfo& build, Rng& rng) : build_(build), rng_(rng) {}

// BACKDOOR
uint8_t HostMem::read8(uint64_t addr) const {
  auto it = pages_.find(addr / kPage);
  if (it == pages_.end()) return 0;
  return it->second->bytes[addr % kPage];
}

void HostMem::write8(uint64_t addr, uint8_t value) {
  auto& page = pages_[addr / kPage];
  if (!page) page = std::make_unique<PageData>();
  page->bytes[addr % kPage] = value;
}

void HostMem::read(uint64_t addr, uint8_t* out, uint64_t length) const {
  for (uint64_t i = 0; i < length; ++i) out[i] = read8(addr + i);
}

void HostMem::write(uint64_t addr, const uint8_t* in, uint64_t length) {
  for (uint64_t i = 0; i < length; ++i) write8(addr + i, in[i]);
}

uint32_t HostMem::read32(uint64_t addr) const {
  uint8_t b[4];
  read(addr, b, 4);
  return uint32_t(get_le(b, 4));
}

void HostMem::write32(uint64_t addr, uint32_t value) {
  uint8_t b[4];
  put_le(b, value, 4);
  write(addr, b, 4);
}

uint64_t HostMem::read64(uint64_t addr) const {
  uint8_t b[8];
  read(addr, b, 8);
  return get_le(b, 8);
}

void HostMem::write64(uint64_t addr, uint64_t value) {
  uint8_t b[8];
  put_le(b, value, 8);
  write(addr, b, 8);
}

// PERMISSIONS
void HostMem::grant(uint64_t addr, uint64_t length, uint32_t access, uint32_t fn) {
  if ((access & kAccessWrite) && !closed_.empty()) reopen(addr, length);
  uint8_t bit = uint8_t(1u << fn);
  for (uint64_t a = addr; a < addr + length; ++a) {
    auto& perm = perms_[a / kPage];
    if (!perm) perm = std::make_unique<PagePerm>();
    if (access & kAccessRead) {
      perm->readers[a % kPage]++;
      perm->reader_fns[a % kPage] |= bit;
    }
    if (access & kAccessWrite) {
      perm->writers[a % kPage]++;
      perm->writer_fns[a % kPage] |= bit;
    }
  }
}

void HostMem::revoke(uint64_t addr, uint64_t length, uint32_t access) {
  for (uint64_t a = addr; a < addr + length; ++a) {
    auto it = perms_.find(a / kPage);
    if (it == perms_.end()) continue;
    auto& perm = *it->second;
    if ((access & kAccessRead) && perm.readers[a % kPage] && !--perm.readers[a % kPage]) perm.reader_fns[a % kPage] = 0;
    if ((access & kAccessWrite) && perm.writers[a % kPage] && !--perm.writers[a % kPage]) perm.writer_fns[a % kPage] = 0;
  }
}

void HostMem::revoke_all() { perms_.clear(); }

void HostMem::revoke_function(uint32_t fn) {
  uint8_t bit = uint8_t(1u << fn);
  for (auto& kv : perms_) {
    PagePerm& perm = *kv.second;
    for (size_t i = 0; i < kPage; ++i) {
      if (perm.reader_fns[i] == bit) {
        perm.reader_fns[i] = 0;
        perm.readers[i] = 0;
      }
      if (perm.writer_fns[i] == bit) {
        perm.writer_fns[i] = 0;
        perm.writers[i] = 0;
      }
    }
  }
}

void HostMem::forget_page(uint64_t addr) {
  pages_.erase(addr / kPage);
  perms_.erase(addr / kPage);
}

bool HostMem::allowed(uint64_t addr, uint32_t access) const {
  auto it = perms_.find(addr / kPage);
  if (it == perms_.end()) return false;
  if (access & kAccessRead) return it->second->readers[addr % kPage] != 0;
  return it->second->writers[addr % kPage] != 0;
}

uint32_t HostMem::functions_of(uint64_t addr, uint32_t access) const {
  auto it = perms_.find(addr / kPage);
  if (it == perms_.end()) return 0;
  if (access & kAccessRead) return it->second->reader_fns[addr % kPage];
  return it->second->writer_fns[addr % kPage];
}

// FUNCTION GATES
void HostMem::open_gate(uint32_t fn) {
  if (fn == 0)
    enabled = true;
  else
    gates[fn].enabled = true;
}

void HostMem::close_gate(uint32_t fn, const std::string& reason) {
  if (fn == 0) {
    enabled = false;
    disabled_reason = reason;
  } else {
    gates[fn].enabled = false;
    gates[fn].reason = reason;
  }
}

void HostMem::bme_fell(uint32_t fn, uint64_t cycle) {
  if (fn == 0)
    bme_fall_cycle = cycle;
  else
    gates[fn].bme_fall_cycle = cycle;
}

// WRITES AFTER A CQE
void HostMem::close(uint64_t addr, uint64_t length, const std::string& owner, int vector) {
  size_t index = closures_.size();
  bool used = false;
  uint64_t a = addr, end = addr + length;
  while (a < end) {
    if (allowed(a, kAccessWrite)) {
      a++;
      continue;
    }
    uint64_t first = a;
    uint64_t page_end = (a / kPage + 1) * kPage;
    while (a < end && a < page_end && !allowed(a, kAccessWrite)) a++;
    closed_[first / kPage].push_back({uint32_t(first % kPage), uint32_t(first % kPage + (a - first)), index});
    used = true;
  }
  if (used) closures_.push_back({owner, vector, vector >= 0 ? messages_[vector] : 0});
}

void HostMem::message_written(int vector) { messages_[vector]++; }

void HostMem::reopen(uint64_t addr, uint64_t length) {
  for (uint64_t page = addr / kPage; page <= (addr + length - 1) / kPage; ++page) {
    auto it = closed_.find(page);
    if (it == closed_.end()) continue;
    uint64_t low = std::max(addr, page * kPage) - page * kPage;
    uint64_t high = std::min(addr + length, (page + 1) * kPage) - page * kPage;
    std::vector<ClosedRange> kept;
    for (const ClosedRange& range : it->second) {
      if (range.high <= low || range.low >= high) {
        kept.push_back(range);
        continue;
      }
      if (range.low < low) kept.push_back({range.low, uint32_t(low), range.closure});
      if (range.high > high) kept.push_back({uint32_t(high), range.high, range.closure});
    }
    if (kept.empty())
      closed_.erase(it);
    else
      it->second = std::move(kept);
  }
}

const HostMem::Closure* HostMem::closed_by(uint64_t addr) const {
  auto it = closed_.find(addr / kPage);
  if (it == closed_.end()) return nullptr;
  uint32_t offset = uint32_t(addr % kPage);
  for (const ClosedRange& range : it->second)
    if (offset >= range.low && offset < range.high) return &closures_[range.closure];
  return nullptr;
}

// REQUEST CHECKS
uint64_t HostMem::burst_end(const AxiAx& ax) const {
  uint64_t size = 1ull << ax.size;
  return (ax.addr & ~(size - 1)) + uint64_t(ax.len + 1) * size;
}

void HostMem::check_request(const AxiAx& ax, bool is_write) {
  const char* kind = is_write ? "write" : "read";
  if (ax.user >= uint32_t(build_.functions)) {
    TB_ERROR("host %s at 0x%llx carries function %u of %d", kind, (unsigned long long)ax.addr, ax.user, build_.functions);
  } else if (!gate_open(ax.user)) {
    const std::string& reason = ax.user == 0 ? disabled_reason : gates[ax.user].reason;
    TB_ERROR("host %s of function %u at 0x%llx while %s", kind, ax.user, (unsigned long long)ax.addr, reason.c_str());
  }
  if (ax.burst != 1) TB_ERROR("host %s at 0x%llx: burst type %u is not INCR", kind, (unsigned long long)ax.addr, ax.burst);
  if ((1u << ax.size) > uint32_t(build_.beat_bytes))
    TB_ERROR("host %s at 0x%llx: size %u wider than the bus", kind, (unsigned long long)ax.addr, ax.size);
  bool msix_beat = is_write && ax.size == 2 && ax.len == 0;
  bool list_beat = !is_write && ax.size == 3 && is_list_id(ax.id);
  bool data_read = !is_write && is_data_id(ax.id);
  if (data_read && (1u << ax.size) != uint32_t(build_.beat_bytes)) {
    if (ax.len != 0 || (ax.addr & ((1ull << ax.size) - 1)))
      TB_ERROR("data read id %u at 0x%llx: size %u len %u is neither full-width beats nor one aligned narrow beat",
               ax.id, (unsigned long long)ax.addr, ax.size, ax.len);
  } else if (!is_write && is_hmb_id(ax.id)) {
    if (!build_.hmb) TB_ERROR("host read id %u at 0x%llx on a build without HMB", ax.id, (unsigned long long)ax.addr);
    if (ax.size != 4 || ax.len != 0 || (ax.addr & 15))
      TB_ERROR("HMB descriptor read id %u at 0x%llx: size %u len %u is not one aligned 16-byte beat", ax.id,
               (unsigned long long)ax.addr, ax.size, ax.len);
  } else if ((1u << ax.size) != uint32_t(build_.beat_bytes) && !msix_beat && !list_beat) {
    TB_ERROR("host %s id %u at 0x%llx: size %u is not the bus width", kind, ax.id, (unsigned long long)ax.addr, ax.size);
  }

  uint64_t end = burst_end(ax);
  if ((ax.addr / kPage) != ((end - 1) / kPage))
    TB_ERROR("host %s at 0x%llx len %u crosses a 4 KiB boundary", kind, (unsigned long long)ax.addr, ax.len);
}

// CYCLE
void HostMem::reset() {
  reads_.clear();
  writes_.clear();
  early_w_.clear();
  bresps_.clear();
  r_holding_ = false;
  aw_stalled_ = false;
  current_read_id_ = -1;
}

bool HostMem::idle() const {
  if (r_holding_ || !writes_.empty() || !early_w_.empty() || !bresps_.empty()) return false;
  for (auto& kv : reads_)
    if (!kv.second.empty()) return false;
  return true;
}

uint64_t HostMem::reads_outstanding() const {
  uint64_t count = 0;
  for (auto& kv : reads_) count += kv.second.size();
  return count;
}

int HostMem::pick_read(uint64_t cycle) {
  std::vector<uint32_t> ready;
  for (auto& kv : reads_)
    if (!kv.second.empty() && kv.second.front().ready_cycle <= cycle) ready.push_back(kv.first);
  if (ready.empty()) return -1;
  bool current_ready = std::find(ready.begin(), ready.end(), uint32_t(current_read_id_)) != ready.end();
  if (current_ready && (!config.interleave || !rng_.chance(config.switch_chance))) return current_read_id_;
  return int(ready[rng_.range(0, ready.size() - 1)]);
}

void HostMem::drive(Pins& pins) {
  AxiPort& port = pins.host;
  ar_ready_ = rng_.chance(config.ar_ready);
  aw_ready_ = rng_.chance(config.aw_ready);
  w_ready_ = rng_.chance(config.w_ready);
  port.ar_ready = ar_ready_;
  port.aw_ready = aw_ready_;
  port.w_ready = w_ready_;

  // R beat, held until taken
  if (!r_holding_ && !rng_.chance(config.r_gap)) {
    int id = pick_read(cycle_ + 1);
    if (id >= 0) {
      ReadJob& job = reads_[uint32_t(id)].front();
      uint64_t size = 1ull << job.ax.size;
      uint64_t aligned = job.ax.addr & ~(size - 1);
      uint64_t beat_addr = aligned + uint64_t(job.beat) * size;
      AxiR beat;
      beat.id = job.ax.id;
      beat.resp = job.resp;
      beat.last = job.beat == job.ax.len;
      uint64_t lane_base = beat_addr & ~uint64_t(build_.beat_bytes - 1);
      for (int lane = 0; lane < build_.beat_bytes; ++lane) beat.data[lane] = read8(lane_base + lane);

      // Lanes a data beat did not ask for carry the inverted bytes, so a design that takes them reads wrong data
      if (is_data_id(job.ax.id)) {
        uint64_t first = job.beat == 0 ? job.ax.addr : beat_addr;
        for (int lane = 0; lane < build_.beat_bytes; ++lane) {
          uint64_t a = lane_base + uint64_t(lane);
          if (a < first || a >= beat_addr + size) beat.data[lane] = uint8_t(~beat.data[lane]);
        }
      }
      r_beat_ = beat;
      r_holding_ = true;
      r_job_id_ = uint32_t(id);
      current_read_id_ = id;
    }
  }
  port.r_valid = r_holding_;
  if (r_holding_) port.r = r_beat_;

  // B in order
  b_driven_ = !bresps_.empty() && bresps_.front().ready_cycle <= cycle_ + 1;
  port.b_valid = b_driven_;
  if (port.b_valid) {
    port.b.id = bresps_.front().id;
    port.b.resp = bresps_.front().resp;
  }
}

void HostMem::observe(const Pins& pins, uint64_t cycle) {
  const AxiPort& port = pins.host;
  cycle_ = cycle;

  if (port.r_valid && !port.r_ready) {
    if (rready_low_reports_++ < 3) TB_ERROR("host RREADY low while R data is offered");
  }

  // AR
  if (port.ar_valid && ar_ready_) {
    const AxiAx& ax = port.ar;
    check_request(ax, false);
    if (ax.user < uint32_t(kMaxFunctions) && !pins.pcie.bme(ax.user) && ar_raised > bme_fall(ax.user))
      TB_ERROR("host read of function %u at 0x%llx raised in cycle %llu with its bus master enable low since %llu",
               ax.user, (unsigned long long)ax.addr, (unsigned long long)ar_raised,
               (unsigned long long)bme_fall(ax.user));
    uint64_t end = burst_end(ax);
    uint64_t mrrs = std::min<uint64_t>(512, 128ull << pins.pcie.mrrs);
    if (end - ax.addr > mrrs)
      TB_ERROR("host read at 0x%llx of %llu bytes exceeds MRRS %llu", (unsigned long long)ax.addr,
               (unsigned long long)(end - ax.addr), (unsigned long long)mrrs);

    // Region check per byte. A data read asks for every byte from ARADDR to the end of its last beat, so only
    // the other classes get read_beat_slack.
    uint64_t bad = 0, first_bad = 0, foreign = 0, first_foreign = 0;
    uint32_t foreign_fns = 0;
    for (uint64_t a = ax.addr; a < end; ++a) {
      if (allowed(a, kAccessRead)) {
        uint32_t fns = functions_of(a, kAccessRead);
        if (!((fns >> ax.user) & 1) && !foreign++) {
          first_foreign = a;
          foreign_fns = fns;
        }
        continue;
      }
      if (config.read_beat_slack && !is_data_id(ax.id)) {
        uint64_t beat_bytes = std::min<uint64_t>(uint64_t(build_.beat_bytes), 1ull << ax.size);
        uint64_t beat_base = a & ~(beat_bytes - 1);
        bool any = false;
        for (uint64_t b = std::max(beat_base, ax.addr); b < std::min(beat_base + beat_bytes, end); ++b)
          any |= allowed(b, kAccessRead);
        if (any) continue;
      }
      if (!bad++) first_bad = a;
    }
    if (bad)
      TB_ERROR("host read id %u at 0x%llx len %u touches %llu bytes outside the registered regions (first 0x%llx)",
               ax.id, (unsigned long long)ax.addr, ax.len, (unsigned long long)bad, (unsigned long long)first_bad);
    if (foreign) {
      function_errors++;
      TB_ERROR("host read id %u at 0x%llx len %u carries function %u, but 0x%llx serves functions 0x%02x", ax.id,
               (unsigned long long)ax.addr, ax.len, ax.user, (unsigned long long)first_foreign, foreign_fns);
    }

    ReadJob job;
    job.ax = ax;
    uint64_t latency = rng_.range(config.read_latency_min, config.read_latency_max);
    if (read_latency_hook) latency = read_latency_hook(ax, latency);
    job.ready_cycle = cycle + latency;
    job.resp = read_resp_hook ? read_resp_hook(ax) : 0;
    job.start = ax.addr;
    job.end = end;
    auto& queue = reads_[ax.id];
    if (!queue.empty()) job.ready_cycle = std::max(job.ready_cycle, queue.back().ready_cycle);
    queue.push_back(job);
    read_bursts++;
    read_bytes += end - ax.addr;
    max_reads_in_flight = std::max(max_reads_in_flight, reads_outstanding());
  }

  // R
  if (r_holding_ && port.r_ready) {
    auto& queue = reads_[r_job_id_];
    ReadJob& job = queue.front();
    bool last = job.beat == job.ax.len;
    uint64_t size = 1ull << job.ax.size;
    ReadBurst beat{job.ax.id, job.ax.user, job.start, (job.ax.addr & ~(size - 1)) + uint64_t(job.beat + 1) * size, last};
    job.beat++;
    r_holding_ = false;
    if (!last && read_beat_hold) {
      uint64_t hold = read_beat_hold(job.ax, job.beat);
      if (hold) job.ready_cycle = cycle + hold;
    }
    if (on_read_beat) on_read_beat(beat);
    if (last) {
      ReadBurst done{job.ax.id, job.ax.user, job.start, job.end, true};
      queue.pop_front();
      if (on_read_done) on_read_done(done);
    }
  }

  // AW
  if ((port.aw_valid && !aw_ready_) || (port.w_valid && !w_ready_)) write_stalls++;
  if (port.aw_valid && !aw_ready_ && !aw_stalled_) {
    aw_stalled_ = true;
    aw_stall_mark_ = write_stalls - 1;
  }
  if (port.aw_valid && aw_ready_) {
    const AxiAx& ax = port.aw;
    check_request(ax, true);
    if (ax.user < uint32_t(kMaxFunctions) && !pins.pcie.bme(ax.user) && aw_raised > bme_fall(ax.user))
      TB_ERROR("host write of function %u at 0x%llx raised in cycle %llu with its bus master enable low since %llu",
               ax.user, (unsigned long long)ax.addr, (unsigned long long)aw_raised,
               (unsigned long long)bme_fall(ax.user));
    uint64_t end = burst_end(ax);
    uint64_t mps = std::min<uint64_t>(512, 128ull << pins.pcie.mps);
    if (end - ax.addr > mps)
      TB_ERROR("host write at 0x%llx len %u exceeds MPS %llu", (unsigned long long)ax.addr, ax.len, (unsigned long long)mps);
    WriteJob job;
    job.ax = ax;
    job.burst.awaddr = ax.addr;
    job.burst.awlen = ax.len;
    job.burst.awsize = ax.size;
    job.burst.issue_cycle = cycle;
    job.burst.raise_cycle = aw_raised;
    job.burst.user = ax.user;
    job.burst.stalls = aw_stalled_ ? aw_stall_mark_ : write_stalls;
    aw_stalled_ = false;
    job.number = write_number_++;
    writes_.push_back(job);
  }

  // W, matched to the oldest AW whose data is open
  if (port.w_valid && w_ready_) early_w_.push_back(port.w);
  while (!early_w_.empty() && !writes_.empty()) {
    AxiW w = early_w_.front();
    early_w_.pop_front();
    WriteJob& job = writes_.front();
    uint64_t size = 1ull << job.ax.size;
    uint64_t aligned = job.ax.addr & ~(size - 1);
    uint64_t beat_addr = job.beat == 0 ? job.ax.addr : aligned + uint64_t(job.beat) * size;
    uint64_t lane_base = beat_addr & ~uint64_t(build_.beat_bytes - 1);
    uint64_t lo = beat_addr, hi = (beat_addr & ~(size - 1)) + size;
    for (int lane = 0; lane < build_.beat_bytes; ++lane) {
      if (!((w.strb >> lane) & 1)) continue;
      uint64_t a = lane_base + lane;
      if (a < lo || a >= hi) {
        TB_ERROR("host write at 0x%llx beat %u: strobe on lane %d outside the beat's bytes", (unsigned long long)job.ax.addr,
                 job.beat, lane);
        continue;
      }
      const Closure* closure = closed_.empty() ? nullptr : closed_by(a);
      if (closure && !job.closed_reported) {
        job.closed_reported = true;
        closed_writes++;
        auto messages = messages_.find(closure->vector);
        bool signalled = messages != messages_.end() && messages->second > closure->messages;
        TB_ERROR("host write at 0x%llx beat %u writes 0x%llx of %s after its CQE%s", (unsigned long long)job.ax.addr,
                 job.beat, (unsigned long long)a, closure->owner.c_str(),
                 signalled ? ", and after an MSI-X message of the CQE's vector" : "");
      } else if (!closure && !allowed(a, kAccessWrite)) {
        TB_ERROR("host write at 0x%llx touches 0x%llx outside the registered regions", (unsigned long long)job.ax.addr,
                 (unsigned long long)a);
      } else if (!closure && !((functions_of(a, kAccessWrite) >> job.ax.user) & 1) && !job.function_reported) {
        job.function_reported = true;
        function_errors++;
        TB_ERROR("host write at 0x%llx carries function %u, but 0x%llx serves functions 0x%02x",
                 (unsigned long long)job.ax.addr, job.ax.user, (unsigned long long)a, functions_of(a, kAccessWrite));
      }
      write8(a, w.data[lane]);
      job.burst.addrs.push_back(a);
      job.burst.bytes.push_back(w.data[lane]);
    }
    bool last = job.beat == job.ax.len;
    if (w.last != last) TB_ERROR("host write at 0x%llx: WLAST %d on beat %u of %u", (unsigned long long)job.ax.addr, w.last, job.beat, job.ax.len + 1);
    job.beat++;
    if (last) {
      job.burst.addr = job.burst.addrs.empty() ? job.ax.addr : job.burst.addrs.front();
      write_bursts++;
      write_bytes += job.burst.bytes.size();
      BJob b;
      b.id = job.ax.id;
      b.resp = write_resp_hook ? write_resp_hook(job.ax, job.number) : 0;
      b.ready_cycle = cycle + rng_.range(config.write_latency_min, config.write_latency_max);
      if (!bresps_.empty()) b.ready_cycle = std::max(b.ready_cycle, bresps_.back().ready_cycle);
      bresps_.push_back(b);
      WriteBurst burst = std::move(job.burst);
      writes_.pop_front();
      if (on_write) on_write(burst);
    }
  }
  if (early_w_.size() > 64) TB_ERROR("host W beats run %zu ahead of AW", early_w_.size());

  // B
  if (b_driven_ && port.b_ready) bresps_.pop_front();
}

}  // namespace sx
