#include "ref_model.h"

#include <algorithm>

namespace sx {

// SQE READ IDS
bool SqeReadIds::request(uint32_t id, uint32_t sq) {
  bool ok = true;
  reads++;
  auto same = open_.find(id);
  if (same != open_.end() && same->second.sq != sq) {
    TB_ERROR("SQE read ID %u of function %u SQ %u is in flight for function %u SQ %u", id, sq >> 16, sq & 0xffff,
             same->second.sq >> 16, same->second.sq & 0xffff);
    ok = false;
  }
  for (auto& kv : open_)
    if (kv.first != id && kv.second.sq == sq) {
      TB_ERROR("SQE read of function %u SQ %u carries ID %u while its read with ID %u is in flight", sq >> 16,
               sq & 0xffff, id, kv.first);
      ok = false;
    }
  if (in_flight_ >= kTags) {
    TB_ERROR("SQE read ID %u of function %u SQ %u with %u SQE reads already in flight", id, sq >> 16, sq & 0xffff,
             in_flight_);
    ok = false;
  }
  Open& entry = open_[id];
  if (entry.count && entry.sq == sq) shared++;
  if (!entry.count) entry.sq = sq;
  entry.count++;
  in_flight_++;
  return ok;
}

void SqeReadIds::returned(uint32_t id) {
  auto it = open_.find(id);
  if (it == open_.end()) return;
  in_flight_--;
  if (--it->second.count == 0) open_.erase(it);
}

RefModel::RefModel(const BuildInfo& build_info, uint32_t function, const RefModel* pf_model)
    : build(build_info), fn(function), pf(pf_model) {
  cfg.ns.resize(build.namespaces);
  int vector_count = std::max(build.vectors, build.vector_pool);
  vectors.resize(size_t(vector_count));
  coalescing.resize(size_t(vector_count));
  cfg.coal_disable.assign(size_t(vector_count), false);
  if (fn == 0) res = FnResources{1, uint32_t(build.io_queues), 0, uint32_t(build.vectors), (1u << build.namespaces) - 1};
}

uint32_t RefModel::mdts_bytes() const {
  uint32_t mdts = shared().mdts;
  if (mdts == 0) return build.mdts_bytes;
  return std::min<uint64_t>(uint64_t(4096) << mdts, build.mdts_bytes);
}

// PRP WALK
bool RefModel::prp_map(uint64_t prp1, uint64_t prp2, uint64_t length,
                       const std::function<uint64_t(uint64_t)>& read64, Prediction& pred) const {
  const uint64_t kAddrLimit = 1ull << 52;
  pred.map.clear();
  pred.list_bytes.clear();
  if (length == 0) return true;
  if ((prp1 & 3) != 0) {
    pred.status = generic(sc::kPrpOffsetInvalid);
    pred.local = true;
    return false;
  }
  bool two_pages = prp1 % kPage + length > kPage;
  if (prp1 >= kAddrLimit || (two_pages && prp2 >= kAddrLimit)) {
    pred.status = generic(sc::kInvalidField);
    pred.local = true;
    return false;
  }

  uint64_t first = std::min<uint64_t>(length, kPage - (prp1 % kPage));
  pred.map.push_back({0, prp1, first});
  uint64_t remaining = length - first;
  if (remaining == 0) return true;
  uint64_t pages = (remaining + kPage - 1) / kPage;

  if (pages == 1) {
    if (prp2 % kPage != 0) {
      pred.status = generic(sc::kPrpOffsetInvalid);
      pred.walk_error = true;
      return false;
    }
    pred.map.push_back({first, prp2, remaining});
    return true;
  }

  // PRP2 is a list pointer, qword aligned by the test
  uint64_t pointer = prp2;
  uint64_t offset = first;
  bool faulty = false;
  for (uint64_t index = 0; index < pages; ++index) {
    bool last_slot = (pointer % kPage) == kPage - 8;
    if (last_slot && index + 1 < pages) {
      pred.list_bytes.push_back({0, pointer, 8});
      pointer = read64(pointer);
      if (pointer % kPage != 0) {
        pred.status = generic(sc::kPrpOffsetInvalid);
        pred.walk_error = true;
        return false;
      }
    }
    // Entries past a faulty one are still the command's list, so the walker may read them.
    uint64_t entry = read64(pointer);
    pred.list_bytes.push_back({0, pointer, 8});
    pointer += 8;
    if (entry % kPage != 0 && !faulty) {
      pred.status = generic(sc::kPrpOffsetInvalid);
      pred.walk_error = true;
      faulty = true;
    }
    uint64_t run = std::min<uint64_t>(kPage, remaining);
    if (!faulty) pred.map.push_back({offset, entry, run});
    offset += run;
    remaining -= run;
  }
  if (faulty) return false;
  return true;
}

// SGL WALK
// Every fault is found while the FTL's transfers walk the list, so the command still reaches the FTL.
bool RefModel::sgl_map(const Sqe& sqe, uint64_t length, DataDir dir, const std::function<uint64_t(uint64_t)>& read64,
                       Prediction& pred) const {
  pred.map.clear();
  pred.list_bytes.clear();
  pred.buckets.clear();
  auto fault = [&](uint32_t code) {
    pred.status = generic(code);
    pred.walk_error = true;
    return false;
  };
  SglDescriptor d = SglDescriptor::from_qwords(sqe.prp1(), sqe.prp2());
  std::vector<SglDescriptor> segment;
  size_t next = 0;
  bool in_segment = false, in_last = false;
  uint64_t offset = 0;
  for (int guard = 0; offset < length && guard < 1'000'000; ++guard) {
    if (d.subtype != 0 || d.type > sgl::kLastSegment) return fault(sc::kSglTypeInvalid);
    if (d.type == sgl::kData) {
      if (d.length == 0 && shared().sgl_zero_sc) return fault(shared().sgl_zero_sc);
      uint64_t run = std::min<uint64_t>(d.length, length - offset);
      if (run) pred.map.push_back({offset, d.addr, run});
      offset += run;
    } else if (d.type == sgl::kBucket) {
      if (dir == DataDir::kFromHost) return fault(shared().sgl_bucket_sc);
      uint64_t run = std::min<uint64_t>(d.length, length - offset);
      if (run) pred.buckets.push_back({offset, 0, run});
      offset += run;
    } else {
      bool last_of_segment = !in_segment || next == segment.size();
      if (!last_of_segment || in_last || d.length == 0 || d.length % 16 != 0) return fault(sc::kInvalidSglSegment);
      if (d.length > 4096) return fault(sc::kInvalidSglCount);
      pred.list_bytes.push_back({0, d.addr, d.length});
      segment.clear();
      for (uint64_t a = d.addr; a < d.addr + d.length; a += 16)
        segment.push_back(SglDescriptor::from_qwords(read64(a), read64(a + 8)));
      next = 0;
      in_segment = true;
      in_last = d.type == sgl::kLastSegment;
    }
    if (offset >= length) break;
    if (!in_segment || next == segment.size()) return fault(sc::kSglLengthInvalid);
    d = segment[next++];
  }
  return true;
}

// I/O COMMANDS
Prediction RefModel::predict_io(uint16_t sqid, const Sqe& sqe, const std::function<uint64_t(uint64_t)>& read64) const {
  Prediction pred;
  pred.status = generic(sc::kSuccess);
  uint8_t opcode = sqe.opcode();
  bool known = opcode == op::kFlush || opcode == op::kWrite || opcode == op::kRead || opcode == op::kWriteZeroes ||
               opcode == op::kDsm;
  auto fail = [&](Status status) {
    pred.status = status;
    pred.status.dnr = true;
    pred.local = true;
    pred.to_ftl = false;
    pred.map.clear();
    pred.list_bytes.clear();
    pred.dir = DataDir::kNone;
    return pred;
  };
  if (!known) return fail(generic(sc::kInvalidOpcode));
  if (sqe.fuse() != 0) return fail(generic(sc::kInvalidField));
  if (sqe.psdt() >= 2 || (sqe.psdt() == 1 && !build.sgl)) return fail(generic(sc::kInvalidField));

  uint32_t nsid = sqe.nsid();
  const std::vector<Namespace>& table = shared().ns;
  if (nsid == 0 || nsid > table.size() || !table[nsid - 1].active) return fail(generic(sc::kInvalidNamespace));
  if (!((res.ns_attach >> (nsid - 1)) & 1)) return fail(generic(sc::kInvalidNamespace));
  const Namespace& ns = table[nsid - 1];

  uint64_t slba = sqe.slba();
  uint32_t nlb = sqe.nlb();
  uint32_t cdw12 = sqe.dw(12);
  pred.ftl.kind = kFtlCmd;
  pred.ftl.fn = fn;
  pred.ftl.sqid = global_sqid(sqid);
  pred.ftl.cid = sqe.cid();
  pred.ftl.opcode = opcode;
  pred.ftl.ns = nsid - 1;
  bool ranged = opcode == op::kRead || opcode == op::kWrite || opcode == op::kWriteZeroes;
  if (ranged && (slba + nlb + 1 > ns.nsze || slba + nlb + 1 < slba)) return fail(generic(sc::kLbaOutOfRange));

  if (opcode == op::kRead || opcode == op::kWrite) {
    pred.length = uint64_t(nlb + 1) * ns.lba_bytes();
    pred.dir = opcode == op::kRead ? DataDir::kToHost : DataDir::kFromHost;
    if (pred.length > mdts_bytes()) return fail(generic(sc::kInvalidField));
    pred.ftl.slba = slba;
    pred.ftl.nlb = nlb;
    pred.ftl.attr = ((cdw12 >> 30) & 1) << 1 | ((cdw12 >> 31) & 1);
  } else if (opcode == op::kWriteZeroes) {
    pred.ftl.slba = slba;
    pred.ftl.nlb = nlb;
    pred.ftl.attr = ((cdw12 >> 25) & 1) << 2 | ((cdw12 >> 30) & 1) << 1 | ((cdw12 >> 31) & 1);
  } else if (opcode == op::kDsm) {
    uint32_t ranges = (sqe.dw(10) & 0xff) + 1;
    pred.length = uint64_t(ranges) * 16;
    pred.dir = DataDir::kFromHost;
    pred.ftl.nlb = ranges - 1;
    pred.ftl.attr = sqe.dw(11) & 7;
  }

  if (pred.length && sqe.psdt() == 1) {
    sgl_map(sqe, pred.length, pred.dir, read64, pred);
  } else if (pred.length && !prp_map(sqe.prp1(), sqe.prp2(), pred.length, read64, pred)) {
    if (pred.local) return fail(pred.status);
  }
  pred.to_ftl = true;
  return pred;
}

// ADMIN COMMANDS
Prediction RefModel::predict_admin(const Sqe& sqe, const std::function<uint64_t(uint64_t)>& read64) const {
  Prediction pred;
  pred.status = generic(sc::kSuccess);
  pred.local = true;
  uint32_t cdw10 = sqe.dw(10), cdw11 = sqe.dw(11);
  uint16_t qid = uint16_t(cdw10);
  uint32_t qsize = cdw10 >> 16;
  uint32_t max_entries = uint32_t(build.queue_entries);
  auto qid_bad = [&](bool exists) { return qid == 0 || qid > sq_count() || exists; };

  if (sqe.fuse() != 0) {
    pred.status = generic(sc::kInvalidField);
    return pred;
  }
  switch (sqe.opcode()) {
    case op::kCreateCq: {
      auto it = cqs.find(qid);
      bool exists = it != cqs.end() && it->second.exists;
      uint32_t vector = cdw11 >> 16;
      uint64_t base = sqe.prp1();
      if (qid_bad(exists))
        pred.status = specific(sc::kInvalidQid);
      else if (qsize == 0 || qsize + 1 > max_entries)
        pred.status = specific(sc::kInvalidQsize);
      else if ((cdw11 & 1) == 0 || base % kPage != 0 || base >= (1ull << 52))
        pred.status = generic(sc::kInvalidField);
      else if (vector >= vec_count())
        pred.status = specific(sc::kInvalidVector);
      break;
    }
    case op::kCreateSq: {
      auto it = sqs.find(qid);
      bool exists = it != sqs.end() && it->second.exists;
      uint16_t cqid = uint16_t(cdw11 >> 16);
      auto cq = cqs.find(cqid);
      uint64_t base = sqe.prp1();
      if (qid_bad(exists))
        pred.status = specific(sc::kInvalidQid);
      else if (cqid == 0 || cq == cqs.end() || !cq->second.exists)
        pred.status = specific(sc::kCqInvalid);
      else if (qsize == 0 || qsize + 1 > max_entries)
        pred.status = specific(sc::kInvalidQsize);
      else if ((cdw11 & 1) == 0 || base % kPage != 0 || base >= (1ull << 52))
        pred.status = generic(sc::kInvalidField);
      break;
    }
    case op::kDeleteSq: {
      auto it = sqs.find(qid);
      if (qid == 0 || qid > sq_count() || it == sqs.end() || !it->second.exists)
        pred.status = specific(sc::kInvalidQid);
      break;
    }
    case op::kDeleteCq: {
      auto it = cqs.find(qid);
      bool used = false;
      for (auto& kv : sqs) used |= kv.first != 0 && kv.second.exists && kv.second.cqid == qid;
      if (qid == 0 || qid > sq_count() || it == cqs.end() || !it->second.exists)
        pred.status = specific(sc::kInvalidQid);
      else if (used)
        pred.status = specific(sc::kInvalidQdelete);
      break;
    }
    case op::kAbort:
      break;
    case op::kIdentify:
      pred.local = false;
      pred.to_firmware = true;
      pred.dir = DataDir::kToHost;
      pred.length = 4096;
      prp_map(sqe.prp1(), sqe.prp2(), pred.length, read64, pred);
      break;
    case op::kGetLogPage:
      pred.local = false;
      pred.to_firmware = true;
      pred.dir = DataDir::kToHost;
      pred.length = log_page_bytes(sqe);
      prp_map(sqe.prp1(), sqe.prp2(), pred.length, read64, pred);
      break;
    default:
      pred.local = false;
      pred.to_firmware = true;
      break;
  }
  return pred;
}

// QUEUES
void RefModel::create_sq(uint16_t qid, uint64_t base, uint32_t size, uint16_t cqid) {
  SqState& sq = sqs[qid];
  sq = SqState();
  sq.exists = true;
  sq.base = base;
  sq.size = size;
  sq.cqid = cqid;
  sq.entry.assign(size, 0);
  sq.owner.assign(size, 0);
  sq.returned.assign(size, 0);
}

void RefModel::create_cq(uint16_t qid, uint64_t base, uint32_t size, bool ien, uint32_t vector) {
  CqState& cq = cqs[qid];
  cq = CqState();
  cq.exists = true;
  cq.base = base;
  cq.size = size;
  cq.ien = ien;
  cq.vector = vector;
}


void RefModel::clear_queues() {
  deleting.clear();
  sqs.clear();
  cqs.clear();
  commands.clear();
  coalesce_clear();
  for (auto& v : vectors) {
    v.cqes = v.messages = v.since_message = 0;
    v.released = false;
    v.last_cqe_cycle = v.last_message_cycle = 0;
  }
}

// DELETION
// CONTROLLER STATE
// A request acts on a ready or a disabled controller. In any other state it is held or ignored by the caller.
void RefModel::shutdown_request(uint32_t shn) {
  if (shn == 0 || ctl.shst != 0 || ctl.draining) return;
  bool normal = shn == 1;
  if (ctl.ready) {
    ctl.shst = 1;
    ctl.flush_wait = normal;
    ctl.abrupt = !normal;
  } else if (!ctl.enable) {
    ctl.shst = normal ? 1 : 2;
    ctl.flush_wait = normal;
  }
}

void RefModel::cc_written(uint32_t cc) {
  bool enable = cc & 1;
  uint32_t shn = (cc >> 14) & 3;
  bool request = ctl.shn == 0 && shn != 0;
  ctl.shn = shn;
  if (enable && !ctl.enable) {
    ctl.enable = true;
    // An enable ends a shutdown of the disabled controller. During a drain it waits for RDY to fall.
    if (!ctl.ready && !ctl.draining) {
      ctl.shst = 0;
      ctl.flush_wait = false;
    }
  } else if (!enable && ctl.enable) {
    ctl.enable = false;
    if (ctl.abrupt) {
      ctl.abrupt_disable = true;
    } else if (ctl.ready) {
      ctl.draining = true;
      ctl.flush_wait = false;
    }
  }
  bool enabling = ctl.enable && !ctl.ready && !ctl.draining;
  if (request && (enabling || (ctl.draining && ctl.shst == 0)))
    ctl.held = true;
  else if (request && !ctl.abrupt)
    shutdown_request(shn);
  // A CC.EN clear before RDY rises leaves a disabled controller, which takes a held request at once.
  if (ctl.held && !ctl.enable && !ctl.ready && !ctl.draining) {
    ctl.held = false;
    shutdown_request(ctl.shn);
  }
}

void RefModel::enable_acknowledged() {
  ctl.ready = true;
  ctl.shst = 0;
  ctl.flush_wait = false;
  if (ctl.held) {
    ctl.held = false;
    shutdown_request(ctl.shn);
  }
}

void RefModel::flush_acknowledged() {
  if (!ctl.flush_wait) return;
  ctl.flush_wait = false;
  ctl.shst = 2;
}

void RefModel::drain_ended() {
  if (ctl.abrupt) {
    ctl.abrupt = false;
    ctl.shst = ctl.abrupt_disable ? 1 : 2;
    ctl.ready = !ctl.abrupt_disable;
    ctl.abrupt_disable = false;
    return;
  }
  ctl.draining = false;
  ctl.ready = false;
  // A CC.EN set during the drain acts now, and a held request waits for that enable.
  if (ctl.enable) {
    ctl.shst = 0;
    return;
  }
  if (ctl.held) {
    ctl.held = false;
    shutdown_request(ctl.shn);
  }
}

void RefModel::controller_reset() { ctl = Controller(); }

void RefModel::delete_sq_rung(uint16_t qid) {
  deleting.insert(qid);
  for (auto& kv : commands) {
    Command& cmd = kv.second;
    if (cmd.sqid != qid) continue;
    bool settled = cmd.ftl_status.has_value() && !cmd.pred.local;
    if (!settled) cmd.also_legal.push_back(generic(sc::kAbortSqDeleted));
    auto sq = sqs.find(qid);
    bool rung = sq != sqs.end() && cmd.sq_index < sq->second.entry.size() && sq->second.entry[cmd.sq_index] != 0;
    if (rung || cmd.head_passed) cmd.before_delete = true;
  }
}

void RefModel::delete_sq_abort_seen(uint16_t qid) {
  for (auto& kv : commands) {
    Command& cmd = kv.second;
    if (cmd.sqid == qid && cmd.pred.to_ftl && !cmd.ftl_status) cmd.abort_sq = true;
  }
}

void RefModel::delete_sq_done(uint16_t qid) {
  auto it = sqs.find(qid);
  if (it == sqs.end()) return;
  SqState& sq = it->second;
  for (auto kv = commands.begin(); kv != commands.end();) {
    Command& cmd = kv->second;
    if (cmd.sqid != qid) {
      ++kv;
      continue;
    }
    if (cmd.before_delete) {
      uint8_t state = cmd.sq_index < sq.entry.size() ? sq.entry[cmd.sq_index] : 0;
      TB_ERROR("Delete I/O SQ %u completed while its CID %u (entry %u, %s), rung before the Delete, has no CQE", qid,
               cmd.cid, cmd.sq_index, state == 1 ? "never fetched" : state == 2 ? "fetch outstanding" : "fetched");
    }
    kv = commands.erase(kv);
  }
  sqs.erase(it);
  deleting.erase(qid);
}

void RefModel::delete_cq_done(uint16_t qid) { cqs.erase(qid); }

void RefModel::sq_doorbell(uint16_t qid, uint32_t new_tail) {
  auto it = sqs.find(qid);
  if (it == sqs.end()) return;
  SqState& sq = it->second;
  if (new_tail >= sq.size) return;
  for (uint32_t i = sq.tail; i != new_tail; i = (i + 1) % sq.size) sq.entry[i] = 1;
  sq.tail = new_tail;
}

void RefModel::cq_doorbell(uint16_t qid, uint32_t new_head) {
  auto it = cqs.find(qid);
  if (it == cqs.end()) return;
  it->second.host_head = new_head;
}

int RefModel::sq_of(uint64_t addr) const {
  for (auto& kv : sqs)
    if (kv.second.exists && addr >= kv.second.base && addr < kv.second.base + uint64_t(kv.second.size) * 64) return kv.first;
  return -1;
}

int RefModel::cq_of(uint64_t addr) const {
  for (auto& kv : cqs)
    if (kv.second.exists && addr >= kv.second.base && addr < kv.second.base + uint64_t(kv.second.size) * 16) return kv.first;
  return -1;
}

bool RefModel::sqe_read_request(uint64_t addr, uint64_t end) {
  int qid = sq_of(addr);
  if (qid < 0) return true;
  SqState& sq = sqs[uint16_t(qid)];
  bool ok = true;
  if ((addr - sq.base) % 64 != 0 || (end - sq.base) % 64 != 0) {
    TB_ERROR("SQ %d fetch 0x%llx..0x%llx is not whole entries", qid, (unsigned long long)addr, (unsigned long long)end);
    ok = false;
  }
  for (uint64_t a = addr; a < end; a += 64) {
    uint64_t index = (a - sq.base) / 64;
    if (index >= sq.size) {
      TB_ERROR("SQ %d fetch runs past the ring end", qid);
      return false;
    }
    if (sq.entry[index] != 1) {
      TB_ERROR("SQ %d fetch of entry %llu in state %s", qid, (unsigned long long)index,
               sq.entry[index] == 0 ? "not posted" : "already fetched");
      ok = false;
    }
    sq.entry[index] = 2;
  }
  return ok;
}

void RefModel::sqe_read_done(uint64_t addr, uint64_t end) {
  int qid = sq_of(addr);
  if (qid < 0) return;
  SqState& sq = sqs[uint16_t(qid)];
  uint64_t now = Report::get().cycle;
  for (uint64_t a = addr; a + 64 <= end; a += 64) {
    uint64_t index = (a - sq.base) / 64;
    if (index >= sq.size || sq.entry[index] != 2) continue;
    sq.entry[index] = 3;
    sq.returned[index] = now;
    auto owner = commands.find(sq.owner[index]);
    if (owner != commands.end() && owner->second.sqid == qid && owner->second.sq_index == index)
      owner->second.sqe_returned = now;
  }
}

// COMMANDS
RefModel::Command* RefModel::find(uint16_t sqid, uint16_t cid) {
  auto it = commands.find(key(sqid, cid));
  return it == commands.end() ? nullptr : &it->second;
}

RefModel::Command& RefModel::submit(uint16_t sqid, uint32_t sq_index, const Sqe& sqe,
                                    const std::function<uint64_t(uint64_t)>& read64) {
  uint32_t k = key(sqid, sqe.cid());
  if (commands.count(k)) TB_ERROR("test reuses CID %u on SQ %u while it is outstanding", sqe.cid(), sqid);
  Command& cmd = commands[k];
  cmd = Command();
  cmd.fn = fn;
  cmd.sqid = sqid;
  cmd.cid = sqe.cid();
  cmd.sq_index = sq_index;
  cmd.sqe = sqe;
  auto sq = sqs.find(sqid);
  if (sq != sqs.end() && sq_index < sq->second.owner.size()) sq->second.owner[sq_index] = k;
  cmd.pred = sqid == 0 ? predict_admin(sqe, read64) : predict_io(sqid, sqe, read64);
  // Abort DW0 bit 0 is 0 for aborted and 1 for not found, and a test narrows it when the outcome is certain. An
  // SQID above the I/O queue pairs finds nothing.
  if (sqid == 0 && sqe.opcode() == op::kAbort) {
    bool past = (sqe.dw(10) & 0xffff) > sq_count();
    cmd.dw0_legal = past ? std::vector<uint32_t>{1} : std::vector<uint32_t>{0, 1};
  }
  if (deleting.count(sqid)) cmd.also_legal.push_back(generic(sc::kAbortSqDeleted));
  return cmd;
}

namespace {

// DNR of a status the block gives. The status of firmware or of the FTL, where it is the one expected, keeps its own
// DNR, and a CQE equal to the FTL's status passes as given. A code that the rules do not name is not checked. Data
// Transfer Error, Command Abort Requested and Command Aborted due to SQ Deletion have DNR clear from every other
// source, an SGL fault whose CFG_SGL code is one of them included.
std::optional<bool> block_dnr(const RefModel::Command& cmd, const Status& seen, const Status& expected) {
  const std::optional<Status>& given = cmd.pred.to_firmware ? cmd.firmware_status : cmd.ftl_status;
  if (given && expected.pack() == given->pack() && seen.same_code(*given)) return given->dnr;
  if (cmd.pred.to_firmware) return std::nullopt;
  if (cmd.ftl_status && cmd.ftl_status->pack() == seen.pack()) return std::nullopt;

  uint8_t opcode = cmd.sqe.opcode();
  bool admin = cmd.sqid == 0;
  bool clear = seen.sct == 0 && (seen.sc == sc::kDataXferError || seen.sc == sc::kAbortRequested ||
                                 seen.sc == sc::kAbortSqDeleted);
  clear = clear || (admin && opcode == op::kAbort && seen.same_code(specific(sc::kAbortLimit)));

  // Command checks, pointer faults, and the checks of Create and Delete
  bool queue_command = opcode == op::kCreateSq || opcode == op::kCreateCq || opcode == op::kDeleteSq ||
                       opcode == op::kDeleteCq;
  bool checked = admin ? cmd.pred.local && queue_command && cmd.sqe.fuse() == 0
                       : cmd.pred.local || cmd.pred.walk_error;
  bool set = checked && !seen.ok() && seen.same_code(cmd.pred.status);

  if (clear) return false;
  if (set) return true;
  return std::nullopt;
}

}  // namespace

Status RefModel::expected_status(const Command& cmd) const {
  if (cmd.forced) return *cmd.forced;
  if (cmd.pred.local) return cmd.pred.status;
  if (cmd.abort_sq) return generic(sc::kAbortSqDeleted);
  if (cmd.host_error) return generic(sc::kDataXferError);
  if (cmd.pred.walk_error) return cmd.pred.status;
  if (cmd.pred.to_firmware) return cmd.firmware_status ? *cmd.firmware_status : generic(sc::kSuccess);
  if (cmd.ftl_status) return *cmd.ftl_status;
  return generic(sc::kSuccess);
}

RefModel::Command* RefModel::check_cqe(uint16_t cqid, uint32_t index, const Cqe& cqe, uint64_t aw_cycle) {
  auto cq_it = cqs.find(cqid);
  if (cq_it == cqs.end()) {
    TB_ERROR("CQE written to CQ %u which does not exist", cqid);
    return nullptr;
  }
  CqState& cq = cq_it->second;
  if (index != cq.tail) TB_ERROR("CQ %u: CQE written at index %u, expected %u", cqid, index, cq.tail);
  uint32_t used = (cq.tail + cq.size - cq.host_head) % cq.size;
  if (used >= cq.size - 1)
    TB_ERROR("CQ %u overflow: CQE at %u with head doorbell %u", cqid, cq.tail, cq.host_head);
  if (cqe.phase != cq.phase) TB_ERROR("CQ %u index %u: phase %d, expected %d", cqid, index, cqe.phase, cq.phase);
  cq.tail = (cq.tail + 1) % cq.size;
  if (cq.tail == 0) cq.phase = !cq.phase;
  cqes++;

  Command* cmd = find(cqe.sqid, cqe.cid);
  if (!cmd) {
    TB_ERROR("CQ %u: CQE for SQ %u CID %u which is not outstanding", cqid, cqe.sqid, cqe.cid);
    return nullptr;
  }
  auto sq_it = sqs.find(cmd->sqid);
  if (sq_it != sqs.end() && sq_it->second.cqid != cqid)
    TB_ERROR("CQE for SQ %u posted on CQ %u, mapped to CQ %u", cmd->sqid, cqid, sq_it->second.cqid);

  Status expected = expected_status(*cmd);
  bool status_ok = cqe.status.same_code(expected);
  if (!status_ok && cmd->abort_requested && cqe.status.same_code(generic(sc::kAbortRequested))) status_ok = true;
  for (const Status& legal : cmd->also_legal) status_ok |= cqe.status.same_code(legal);
  if (!status_ok)
    TB_ERROR("SQ %u CID %u opcode 0x%02x: status sct %u sc 0x%02x, expected sct %u sc 0x%02x", cmd->sqid, cmd->cid,
             cmd->sqe.opcode(), cqe.status.sct, cqe.status.sc, expected.sct, expected.sc);
  std::optional<bool> dnr = block_dnr(*cmd, cqe.status, expected);
  if (dnr && cqe.status.dnr != *dnr)
    TB_ERROR("SQ %u CID %u opcode 0x%02x: status sct %u sc 0x%02x with DNR %d, expected DNR %d", cmd->sqid, cmd->cid,
             cmd->sqe.opcode(), cqe.status.sct, cqe.status.sc, cqe.status.dnr, *dnr);
  uint32_t dw0 = cmd->pred.to_firmware ? cmd->firmware_dw0 : 0;
  if (cmd->dw0_legal.empty()) {
    if (cqe.dw0 != dw0) TB_ERROR("SQ %u CID %u: DW0 0x%08x, expected 0x%08x", cmd->sqid, cmd->cid, cqe.dw0, dw0);
  } else if (std::find(cmd->dw0_legal.begin(), cmd->dw0_legal.end(), cqe.dw0) == cmd->dw0_legal.end()) {
    std::string legal;
    for (uint32_t value : cmd->dw0_legal) legal += (legal.empty() ? "" : " or ") + std::to_string(value);
    TB_ERROR("SQ %u CID %u: DW0 0x%08x, expected %s", cmd->sqid, cmd->cid, cqe.dw0, legal.c_str());
  }

  // SQ HEAD
  if (sq_it != sqs.end()) {
    SqState& sq = sq_it->second;
    uint32_t head = cqe.sqhd;
    if (aw_cycle == kNow) aw_cycle = Report::get().cycle;

    // A command can reach the FTL from an early beat of its fetch, so the FTL completion stands even where it comes
    // before the last beat. A firmware answer is not seen here, and the arrival of the entry stands in for it.
    uint64_t completed = std::min(cmd->ftl_completed ? cmd->ftl_completed : cmd->sqe_returned, aw_cycle);
    bool lower_bound = completed >= 3 && last_drain_cycle + 3 < completed;
    auto arrived_by = [&](uint32_t i, uint64_t cycle) { return sq.entry[i] == 3 && sq.returned[i] <= cycle; };
    uint32_t arrived = sq.reported_head;
    while (arrived != sq.tail && arrived_by(arrived, aw_cycle)) arrived = (arrived + 1) % sq.size;
    uint32_t covered = sq.reported_head;
    while (lower_bound && covered != sq.tail && arrived_by(covered, completed - 3)) covered = (covered + 1) % sq.size;
    uint32_t own_step = 0;  // step that puts the head just past the command's own entry, 0 if it is already past
    bool own_open = cmd->sq_index < sq.size && sq.owner[cmd->sq_index] == key(cmd->sqid, cmd->cid) && !cmd->head_passed;
    uint32_t pending = (sq.tail + sq.size - sq.reported_head) % sq.size;
    if (own_open && (cmd->sq_index + sq.size - sq.reported_head) % sq.size < pending)
      own_step = (cmd->sq_index + sq.size - sq.reported_head) % sq.size + 1;

    if (head >= sq.size) {
      TB_ERROR("SQ %u head %u is past the queue size %u", cmd->sqid, head, sq.size);
    } else {
      uint32_t step = (head + sq.size - sq.reported_head) % sq.size;
      uint32_t room = (arrived + sq.size - sq.reported_head) % sq.size;
      uint32_t owed = (covered + sq.size - sq.reported_head) % sq.size;
      if (step > room) {
        TB_ERROR("SQ %u CID %u: head %u passes entry %u, whose last beat had not arrived at the CQE's AW in cycle "
                 "%llu (previous head %u)",
                 cmd->sqid, cmd->cid, head, arrived, (unsigned long long)aw_cycle, sq.reported_head);
      } else {
        if (step < own_step)
          TB_ERROR("SQ %u CID %u: head %u is not past the command's own entry %u (previous head %u)", cmd->sqid,
                   cmd->cid, head, cmd->sq_index, sq.reported_head);
        else if (step < owed)
          TB_ERROR("SQ %u CID %u: head %u has not reached entry %u, though every entry before it had arrived by "
                   "cycle %llu, 3 cycles before the command completed (previous head %u)",
                   cmd->sqid, cmd->cid, head, covered, (unsigned long long)(completed - 3), sq.reported_head);
        for (uint32_t i = sq.reported_head; i != head; i = (i + 1) % sq.size) {
          sq.entry[i] = 0;
          auto passed = commands.find(sq.owner[i]);
          if (passed != commands.end() && passed->second.sqid == cmd->sqid && passed->second.sq_index == i)
            passed->second.head_passed = true;
        }
        sq.reported_head = head;
      }

      // With nothing else outstanding on the SQ, this is its last CQE, and the host must see every entry consumed
      bool others = false;
      for (auto it = commands.lower_bound(key(cmd->sqid, 0)); it != commands.end() && it->second.sqid == cmd->sqid;
           ++it)
        others |= &it->second != cmd;
      bool unfetched = false;
      for (uint32_t i = sq.reported_head; i != sq.tail && !unfetched; i = (i + 1) % sq.size)
        unfetched = !arrived_by(i, aw_cycle);
      if (!others && !unfetched && sq.reported_head != sq.tail)
        TB_ERROR("SQ %u CID %u: last CQE with nothing outstanding reports SQ head %u, the tail is %u", cmd->sqid,
                 cmd->cid, head, sq.tail);
    }
  }
  return cmd;
}

uint32_t RefModel::sq_fetch_head(uint16_t sqid) const {
  const SqState& sq = sqs.at(sqid);
  uint32_t head = sq.reported_head;
  while (head != sq.tail && sq.entry[head] == 3) head = (head + 1) % sq.size;
  return head;
}

void RefModel::retire(const Command& cmd) { commands.erase(key(cmd.sqid, cmd.cid)); }

// INTERRUPTS
int RefModel::vector_of_address(uint64_t addr) const {
  for (size_t v = 0; v < vectors.size(); ++v)
    if (vectors[v].address == addr) return int(v);
  return -1;
}

void RefModel::cqe_posted_on(uint16_t cqid, uint64_t cycle, uint64_t written, uint64_t stalls) {
  auto it = cqs.find(cqid);
  if (it == cqs.end() || !it->second.ien) return;
  if (written == kNow) written = cycle;
  uint32_t vector = it->second.vector;
  Vector& v = vectors.at(vector);
  v.cqes++;
  v.since_message++;
  v.last_cqe_cycle = cycle;
  if (aggregated(vector)) {
    Coalescing& c = coalescing[vector];
    if (c.queued) {
      c.covered++;
    } else {
      if (c.count++ == 0) {
        c.first = written;
        c.first_stalls = stalls;
      }
      if (c.count >= cfg.coal_threshold + 1) {
        c.threshold_fires++;
        coalesce_fire(vector, written, written + coal_latency, stalls);
      }
    }
  }
  TB_INFO("CQE on CQ %u, vector %u: %llu CQEs, %llu messages", cqid, it->second.vector, (unsigned long long)v.cqes,
          (unsigned long long)v.messages);
}

void RefModel::set_mask(uint32_t vector, bool masked, uint64_t cycle) {
  Vector& v = vectors.at(vector);
  if (masked && !v.masked) v.mask_cycle = cycle;
  if (!masked && v.masked) {
    v.released = true;
    // The unmask is taken when the write is queued, so its message gets the BAR0 queue time as well.
    uint64_t now = Report::get().cycle;
    Coalescing& c = coalescing[vector];
    if (c.pended && !function_mask && !posting_stopped) {
      c.pended = false;
      if (!c.queued) {
        c.queued = true;
        c.earliest = now;
        c.latest = now + coal_latency + 400;
        c.queued_stalls = host_write_stalls;
      }
    }
  }
  v.masked = masked;
}

void RefModel::set_function_mask(bool masked, uint64_t cycle) {
  if (masked && !function_mask) function_mask_cycle = cycle;
  if (!masked && function_mask)
    for (Vector& v : vectors) v.released = true;
  function_mask = masked;
}

void RefModel::msix_message(uint64_t addr, uint32_t data, uint64_t cycle, uint64_t written, uint64_t stalls) {
  if (written == kNow) written = cycle;
  int index = vector_of_address(addr);
  if (index < 0) {
    TB_ERROR("MSI-X write to 0x%llx matches no vector", (unsigned long long)addr);
    return;
  }
  Vector& v = vectors[size_t(index)];
  if (data != v.data) TB_ERROR("MSI-X vector %d: data 0x%x, expected 0x%x", index, data, v.data);
  if (v.masked && cycle > v.mask_cycle + mask_slack)
    TB_ERROR("MSI-X vector %d: message while masked since cycle %llu", index, (unsigned long long)v.mask_cycle);
  if (function_mask && cycle > function_mask_cycle + mask_slack)
    TB_ERROR("MSI-X vector %d: message under the function mask", index);
  if (strict_merge && v.since_message == 0 && !v.released)
    TB_ERROR("MSI-X vector %d: message %llu with no CQE since the previous message (%llu CQEs in all)", index,
             (unsigned long long)(v.messages + 1), (unsigned long long)v.cqes);
  if (aggregated(uint32_t(index))) {
    Coalescing& c = coalescing[size_t(index)];
    uint64_t time = uint64_t(cfg.coal_time) * shared().coal_tick;
    bool timer = coal_timer_running(uint32_t(index));
    if (c.queued && c.earliest <= written) {
      if (written > c.latest + (stalls - c.queued_stalls))
        TB_ERROR("MSI-X vector %d: message raised in cycle %llu, due by %llu", index, (unsigned long long)written,
                 (unsigned long long)(c.latest + (stalls - c.queued_stalls)));
      c.queued = false;
    } else if (timer && written + shared().coal_tick >= c.first + time) {
      if (written > coal_timer_limit(c) + (stalls - c.first_stalls))
        TB_ERROR("MSI-X vector %d: timer message raised %llu cycles after the first CQE, at most %llu allowed", index,
                 (unsigned long long)(written - c.first),
                 (unsigned long long)(coal_timer_limit(c) + (stalls - c.first_stalls) - c.first));
      c.timer_messages++;
    } else {
      TB_ERROR("MSI-X vector %d: aggregated message with %u CQEs of threshold %u, %llu cycles after the first of "
               "%llu allowed, and no fire due",
               index, c.count, cfg.coal_threshold + 1, (unsigned long long)(c.count ? written - c.first : 0),
               (unsigned long long)time);
    }
    // The count is of CQEs written after this message, whichever fire it carries.
    c.count = 0;
    c.messages++;
  }
  if (v.messages + 1 > v.cqes)
    TB_ERROR("MSI-X vector %d: message %llu with only %llu CQEs posted", index, (unsigned long long)(v.messages + 1),
             (unsigned long long)v.cqes);
  v.messages++;
  v.since_message = 0;
  v.released = false;
  v.last_message_cycle = cycle;
  TB_INFO("MSI-X vector %d: message %llu", index, (unsigned long long)v.messages);
}

bool RefModel::owed(uint32_t vector) const {
  const Vector& v = vectors.at(vector);
  if (aggregated(vector)) {
    const Coalescing& c = coalescing[vector];
    return c.queued || c.pended;
  }
  return v.since_message > 0;
}

// COALESCING
bool RefModel::aggregated(uint32_t vector) const {
  const std::vector<bool>& disable = shared().coal_disable;
  uint32_t global = global_vector(vector);
  return cfg.coal_enable && vector != 0 && !(global < disable.size() && disable[global]);
}

void RefModel::coalesce_fire(uint32_t vector, uint64_t earliest, uint64_t latest, uint64_t stalls) {
  Coalescing& c = coalescing[vector];
  c.count = 0;
  if (vectors[vector].masked || function_mask) {
    c.pended = true;
    c.pends++;
  } else if (!c.queued) {
    c.queued = true;
    c.earliest = earliest;
    c.latest = latest;
    c.queued_stalls = stalls;
  }
}

// The timers are scanned one vector a cycle, so a timer message may leave from one tick before its time to one
// tick and two scans after it.
uint64_t RefModel::coal_timer_limit(const Coalescing& c) const {
  uint64_t tick = shared().coal_tick;
  return c.first + uint64_t(cfg.coal_time) * tick + tick + 2 * uint64_t(std::max(build.vectors, build.vector_pool));
}

bool RefModel::coal_timer_running(uint32_t vector) const {
  const Coalescing& c = coalescing[vector];
  return cfg.coal_time && c.count && !c.queued && aggregated(vector);
}

// Late limits are checked on the AW of the message. Here only a message that has not arrived at all is caught,
// so the limit gets the time the write takes to reach the host model.
void RefModel::coalesce_advance(uint64_t cycle) {
  if (!cfg.coal_enable) return;
  for (uint32_t v = 1; v < coalescing.size(); ++v) {
    Coalescing& c = coalescing[v];
    if (c.queued && cycle > c.latest + (host_write_stalls - c.queued_stalls) + coal_write_lag) {
      TB_ERROR("MSI-X vector %u: message due between cycles %llu and %llu has not left", v,
               (unsigned long long)c.earliest, (unsigned long long)c.latest);
      c.queued = false;
    }
    if (!coal_timer_running(v)) continue;
    uint64_t limit = coal_timer_limit(c) + (host_write_stalls - c.first_stalls);
    if ((vectors[v].masked || function_mask) && cycle > limit) {
      coalesce_fire(v, cycle, cycle, host_write_stalls);
    } else if (cycle > limit + coal_write_lag) {
      TB_ERROR("MSI-X vector %u: timer started by the CQE of cycle %llu has sent no message by cycle %llu", v,
               (unsigned long long)c.first, (unsigned long long)cycle);
      c.count = 0;
    }
  }
}

void RefModel::coalesce_flush(uint64_t cycle, uint64_t window) {
  for (uint32_t v = 1; v < coalescing.size(); ++v)
    if (aggregated(v) && coalescing[v].count) coalesce_fire(v, cycle, cycle + window, host_write_stalls);
}

void RefModel::coalesce_clear() {
  for (Coalescing& c : coalescing) c = Coalescing();
}

// ARBITRATION
// Within a window of whole rounds the shares are exact. A window cut anywhere else can be off by one round
// at each end, and a grant already made at either edge adds one more.
WrrPlan RefModel::wrr_plan(const std::array<int, 4>& sqs_per_class) const {
  WrrPlan plan;
  double total = 0;
  std::array<double, 4> weight{};
  if (cfg.ams == 0) {
    for (int c = 0; c < 4; ++c) weight[size_t(c)] = sqs_per_class[size_t(c)];
  } else if (sqs_per_class[0] > 0) {
    weight[0] = 1;
  } else {
    uint32_t arb = cfg.arb;
    weight[1] = sqs_per_class[1] ? double(((arb >> 24) & 0xff) + 1) : 0;
    weight[2] = sqs_per_class[2] ? double(((arb >> 16) & 0xff) + 1) : 0;
    weight[3] = sqs_per_class[3] ? double(((arb >> 8) & 0xff) + 1) : 0;
  }
  for (double w : weight) total += w;
  for (size_t c = 0; c < 4; ++c) {
    plan.share[c] = total > 0 ? weight[c] / total : 0;
    plan.slack[c] = weight[c] > 0 ? uint64_t(2 * weight[c]) + 2 : 0;
  }
  return plan;
}

}  // namespace sx
