#include "ftl_model.h"

#include <algorithm>

namespace sx {

FtlModel::FtlModel(const BuildInfo& build, Rng& rng, RefModel& ref) : build_(build), rng_(rng), ref_(ref) {}

// SRAM
uint8_t FtlModel::sram_read8(uint32_t addr) const {
  auto it = sram_.find(addr / 4096);
  return it == sram_.end() ? 0 : (*it->second)[addr % 4096];
}

void FtlModel::sram_write8(uint32_t addr, uint8_t value) {
  auto& page = sram_[addr / 4096];
  if (!page) page = std::make_unique<std::array<uint8_t, 4096>>();
  (*page)[addr % 4096] = value;
}

uint32_t FtlModel::alloc_sram(uint32_t length) {
  uint32_t align = std::max<uint32_t>(1, config.sram_align);
  uint32_t skew = uint32_t(rng_.range(0, 63)) / align * align;
  uint32_t addr = sram_next_ + skew;
  sram_next_ = (addr + length + 64 + 63) & ~63u;
  if (sram_next_ > 0x7000'0000u) sram_next_ = 0x1000;
  return addr;
}

void FtlModel::free_sram(uint32_t addr, uint32_t length) {
  sram_writable_.erase(addr);
  (void)length;
}

void FtlModel::reset() {
  held_.clear();
  released_.clear();
  open_.clear();
  admin_queue_.clear();
  raw_queue_.clear();
  abort_answers_.clear();
  sram_writes_.clear();
  sram_early_w_.clear();
  sram_b_.clear();
  sram_reads_.clear();
  sram_writable_.clear();
  xfer_holding_ = xfer_raised_ = false;
  cpl_holding_ = cpl_raised_ = false;
  gap_until_ = 0;
  cpl_not_before_ = 0;
  aborted_sqs.clear();
  aborted_sq_fn.clear();
  abort_all_cycle = 0;
  fn_abort_all_cycle.fill(0);
  fn_all_.fill(false);
}

void FtlModel::drain_finished(uint32_t fn) {
  if (fn == 0 && build_.functions == 1) {
    drain_finished();
    return;
  }
  bool left = cpl_holding_ && cpl_key_pending_ && held_fn_pending_ == fn;
  for (auto& kv : held_) left |= kv.second.fn == fn;
  // An HMB request names no slot, so its answer may still be open when the PF's drain ends.
  for (auto& kv : open_) left |= kv.second.fn == fn && !kv.second.raw_done && !kv.second.xfer.hmb;
  if (left) {
    TB_ERROR("drain of function %u ended while the FTL still holds %s", fn, describe().c_str());
    for (auto it = held_.begin(); it != held_.end();) it = it->second.fn == fn ? held_.erase(it) : std::next(it);
    for (auto it = released_.begin(); it != released_.end();) it = it->second.fn == fn ? released_.erase(it) : std::next(it);
  }
  // Queued HMB requests stay, and are refused as disabled once they go out.
  for (auto it = admin_queue_.begin(); it != admin_queue_.end();)
    it = it->fn == fn && !it->hmb ? admin_queue_.erase(it) : std::next(it);
  for (auto it = aborted_sq_fn.begin(); it != aborted_sq_fn.end();) {
    if (it->second == fn) {
      aborted_sqs.erase(it->first);
      it = aborted_sq_fn.erase(it);
    } else {
      ++it;
    }
  }
  fn_abort_all_cycle[fn] = 0;
  fn_all_[fn] = false;
  if (fn == 0) abort_all_cycle = 0;
}

void FtlModel::drain_finished() {
  if (!held_.empty() || !open_.empty() || cpl_holding_) {
    TB_ERROR("drain ended while the FTL still holds %s", describe().c_str());
    // The commands are gone from the reference model, so the FTL forgets them too.
    held_.clear();
    released_.clear();
    open_.clear();
    cpl_holding_ = cpl_raised_ = false;
    xfer_holding_ = xfer_raised_ = false;
  }
  abort_answers_.clear();
  admin_queue_.clear();
  raw_queue_.clear();
  aborted_sqs.clear();
  aborted_sq_fn.clear();
  abort_all_cycle = 0;
  fn_abort_all_cycle.fill(0);
  fn_all_.fill(false);
}

std::string FtlModel::describe() const {
  std::string text = std::to_string(held_.size()) + " slots (";
  int shown = 0;
  for (auto& kv : held_) {
    if (shown++ == 8) {
      text += " ...";
      break;
    }
    char item[96];
    std::snprintf(item, sizeof item, "%sslot %u SQ %u CID %u%s, %u transfers open", shown > 1 ? "; " : "", kv.first,
                  kv.second.sqid, kv.second.cid, kv.second.aborted ? " aborted" : "", kv.second.open);
    text += item;
  }
  text += ") and " + std::to_string(open_.size()) + " open transfers";
  for (auto& kv : released_) {
    char item[96];
    std::snprintf(item, sizeof item, ", slot %u (SQ %u CID %u) completed with %u transfers open", kv.first,
                  kv.second.sqid, kv.second.cid, kv.second.open);
    text += item;
  }
  if (cpl_holding_) text += ", a completion offered";
  return text;
}

bool FtlModel::idle() const {
  return held_.empty() && released_.empty() && open_.empty() && admin_queue_.empty() && raw_queue_.empty() &&
         abort_answers_.empty() && !xfer_holding_ && !cpl_holding_ && sram_writes_.empty() && sram_reads_.empty() &&
         sram_b_.empty();
}

void FtlModel::admin_transfer(const AdminTransfer& transfer) { admin_queue_.push_back(transfer); }

void FtlModel::raw_transfer(const FtlXfer& xfer, std::function<void(const FtlDone&, uint64_t)> done) {
  Transfer record;
  record.xfer = xfer;
  record.raw_done = std::move(done);
  raw_queue_.push_back(std::move(record));
}

// COMMANDS
void FtlModel::start_command(const FtlCmd& cmd, uint64_t cycle) {
  commands++;
  RefModel::Command* rc = lookup(cmd.fn, uint16_t(cmd.sqid), uint16_t(cmd.cid));
  if (!rc) {
    TB_ERROR("FTL command of function %u for SQ %u CID %u which is not outstanding", cmd.fn, cmd.sqid, cmd.cid);
    return;
  }
  if (held_.count(cmd.slot)) TB_ERROR("FTL command in slot %u, which the FTL already holds", cmd.slot);
  auto released = released_.find(cmd.slot);
  if (released != released_.end())
    TB_ERROR("FTL command for SQ %u CID %u in slot %u while %u transfer requests of its previous command (SQ %u CID %u) "
             "are open",
             cmd.sqid, cmd.cid, cmd.slot, released->second.open, released->second.sqid, released->second.cid);
  if (slot_taken_elsewhere && slot_taken_elsewhere(cmd.slot))
    TB_ERROR("FTL command in slot %u, which firmware holds for an admin command", cmd.slot);
  if (rc->ftl_seen) TB_ERROR("FTL command for SQ %u CID %u sent twice", cmd.sqid, cmd.cid);
  if (cmd.fn < uint32_t(kMaxFunctions) && fn_abort_all_cycle[cmd.fn])
    TB_ERROR("FTL command of function %u for SQ %u CID %u after the abort-all of cycle %llu", cmd.fn, cmd.sqid, cmd.cid,
             (unsigned long long)fn_abort_all_cycle[cmd.fn]);
  if (aborted_sqs.count(uint16_t(cmd.sqid)))
    TB_ERROR("FTL command for SQ %u CID %u after the abort of its SQ in cycle %llu", cmd.sqid, cmd.cid,
             (unsigned long long)aborted_sqs[uint16_t(cmd.sqid)]);
  rc->ftl_seen = true;
  rc->slot = cmd.slot;
  last_cmd_slot = cmd.slot;
  const Prediction& pred = rc->pred;
  if (!pred.to_ftl) {
    TB_ERROR("SQ %u CID %u reached the FTL but must complete with sct %u sc 0x%02x", cmd.sqid, cmd.cid,
             pred.status.sct, pred.status.sc);
    return;
  }
  const FtlCmd& want = pred.ftl;
  if (cmd.fn != want.fn || cmd.sqid != want.sqid)
    TB_ERROR("FTL command CID %u: function %u SQ %u, expected function %u SQ %u", cmd.cid, cmd.fn, cmd.sqid, want.fn,
             want.sqid);
  bool flush = want.opcode == op::kFlush;
  if (cmd.opcode != want.opcode || cmd.ns != want.ns || (!flush && (cmd.slba != want.slba || cmd.nlb != want.nlb)) ||
      (!flush && cmd.attr != want.attr))
    TB_ERROR("FTL command SQ %u CID %u: opcode 0x%02x ns %u slba %llu nlb %u attr %u, expected 0x%02x %u %llu %u %u",
             cmd.sqid, cmd.cid, cmd.opcode, cmd.ns, (unsigned long long)cmd.slba, cmd.nlb, cmd.attr, want.opcode,
             want.ns, (unsigned long long)want.slba, want.nlb, want.attr);

  Held held;
  held.fn = cmd.fn;
  held.slot = cmd.slot;
  held.cmd = rc;
  held.sqid = uint16_t(cmd.sqid);
  held.cid = uint16_t(cmd.cid);
  if (pred.length && !pred.walk_error) {
    uint64_t offset = 0;
    while (offset < pred.length) {
      uint32_t align = std::max<uint32_t>(1, config.chunk_align);
      uint64_t pick = rng_.range(config.chunk_min, config.chunk_max) / align * align;
      pick = std::max<uint64_t>(pick, align);
      uint32_t length = uint32_t(std::min<uint64_t>(pick, pred.length - offset));
      held.pieces.push_back({offset, length});
      offset += length;
    }
  } else if (pred.length) {
    // Ask for the whole range so the walk meets the bad entry.
    held.pieces.push_back({0, uint32_t(pred.length)});
  }
  if (held.pieces.size() > 1 && rng_.chance(config.reverse))
    std::reverse(held.pieces.begin(), held.pieces.end());
  else if (config.shuffle && held.pieces.size() > 1)
    for (size_t i = held.pieces.size() - 1; i > 0; --i) std::swap(held.pieces[i], held.pieces[rng_.range(0, i)]);
  held.ready_cycle = cycle + rng_.range(config.cpl_delay_min, config.cpl_delay_max);
  held_[cmd.slot] = std::move(held);
}

void FtlModel::answer_abort(const FtlCmd& cmd, uint64_t cycle) {
  auto abort_held = [&](Held& held, Status status) {
    held.aborted = true;
    held.abort_status = status;
    held.pieces.clear();
  };
  if (cmd.kind == kFtlAbortCmd) {
    abort_requests.push_back(cmd);
    bool found = false;
    for (auto& kv : held_)
      if (kv.second.fn == cmd.fn && kv.second.sqid == cmd.sqid && kv.second.cid == cmd.cid && !kv.second.aborted) {
        found = true;
        abort_held(kv.second, generic(sc::kAbortRequested));
        if (kv.second.cmd) kv.second.cmd->abort_requested = true;
      }
    FtlCpl answer;
    answer.kind = 1;
    answer.slot = cmd.slot;
    answer.found = found;
    abort_answers_.push_back(answer);
  } else if (cmd.kind == kFtlAbortSq) {
    if (aborted_sqs.count(uint16_t(cmd.sqid)))
      TB_ERROR("second abort request for SQ %u (first in cycle %llu)", cmd.sqid,
               (unsigned long long)aborted_sqs[uint16_t(cmd.sqid)]);
    aborted_sqs[uint16_t(cmd.sqid)] = cycle;
    aborted_sq_fn[uint16_t(cmd.sqid)] = cmd.fn;
    if (!ignore_abort_sq)
      for (auto& kv : held_)
        if (kv.second.sqid == cmd.sqid) abort_held(kv.second, generic(sc::kAbortSqDeleted));
  } else if (cmd.kind == kFtlAbortAll) {
    abort_all_count++;
    for (uint32_t f = 0; f < uint32_t(build_.functions) && f < uint32_t(kMaxFunctions); ++f) {
      if (!cmd.all_fn && f != cmd.fn) continue;
      // An FLR of the PF during the drain of a function sends the abort-all of every function after that
      // function's own.
      if (fn_abort_all_cycle[f] && !(cmd.all_fn && !fn_all_[f]))
        TB_ERROR("second abort-all of function %u in one drain (first in cycle %llu)", f,
                 (unsigned long long)fn_abort_all_cycle[f]);
      if (!fn_abort_all_cycle[f]) fn_abort_all_cycle[f] = cycle;
      fn_all_[f] = fn_all_[f] || cmd.all_fn;
    }
    if (cmd.all_fn || cmd.fn == 0) abort_all_cycle = cycle;
    if (cmd.fn >= uint32_t(build_.functions) && !cmd.all_fn)
      TB_ERROR("abort-all names function %u of %d", cmd.fn, build_.functions);
    for (auto& kv : held_)
      if (cmd.all_fn || kv.second.fn == cmd.fn) abort_held(kv.second, generic(sc::kAbortRequested));
  }
  if (on_abort) on_abort(cmd, cycle);
}

void FtlModel::finish_transfer(const FtlDone& done, uint64_t cycle) {
  auto it = open_.find(done.tag);
  if (it == open_.end()) {
    TB_ERROR("transfer done for tag %u, which is not open", done.tag);
    return;
  }
  Transfer transfer = std::move(it->second);
  open_.erase(it);
  const FtlXfer& xfer = transfer.xfer;
  if (done.slot != xfer.slot) TB_ERROR("transfer done tag %u names slot %u, request had %u", done.tag, done.slot, xfer.slot);
  if (transfer.raw_done) {
    transfer.raw_done(done, cycle);
    return;
  }

  if (transfer.after_abort && done.status != kXferAborted)
    TB_ERROR("transfer tag %u slot %u taken after the abort-all answered %u, expected 3", done.tag, done.slot, done.status);
  if (transfer.admin) {
    if (on_admin_done) on_admin_done(done, cycle);
    std::vector<uint8_t> bytes;
    if (!xfer.to_host && done.status == kXferOk)
      for (uint32_t i = 0; i < xfer.length; ++i) bytes.push_back(sram_read8(xfer.sram_addr + i));
    free_sram(xfer.sram_addr, xfer.length);
    if (transfer.admin_request.done) transfer.admin_request.done(done.status, bytes);
    return;
  }

  if (on_done) on_done(done, cycle);
  auto released = released_.find(xfer.slot);
  if (released != released_.end() && released->second.key == transfer.key) {
    finish_released(released->second, transfer, done);
    if (released->second.open == 0) released_.erase(released);
    return;
  }
  auto held_it = held_.find(xfer.slot);
  if (held_it == held_.end()) {
    TB_ERROR("transfer done for slot %u, which the FTL does not hold", xfer.slot);
    return;
  }
  Held& held = held_it->second;
  RefModel::Command* cmd = held.cmd;
  held.open--;
  held.worst = std::max(held.worst, done.status);

  bool allowed = done.status == kXferOk;
  if (done.status == kXferHostErr) allowed = cmd && cmd->host_error;
  if (done.status == kXferPtrErr) allowed = cmd && cmd->pred.walk_error;
  // Transfers may be answered aborted from the start of a drain, before the abort-all arrives.
  if (done.status == kXferAborted) allowed = held.aborted || (cmd && cmd->abort_sq) || draining(held.fn);
  if (transfer.after_abort && done.status != kXferAborted)
    TB_ERROR("transfer tag %u slot %u (SQ %u CID %u) taken after the abort of its command answered %u, expected 3",
             done.tag, done.slot, held.sqid, held.cid, done.status);
  if (!allowed)
    TB_ERROR("transfer done tag %u slot %u (SQ %u CID %u) status %u unexpected", done.tag, done.slot, held.sqid, held.cid,
             done.status);
  if (done.status == kXferOk && cmd && cmd->pred.walk_error)
    TB_ERROR("transfer over a bad PRP entry for SQ %u CID %u answered OK", held.sqid, held.cid);

  // Data from the host lands in SRAM
  if (!xfer.to_host && done.status == kXferOk && cmd && !cmd->host_error) {
    uint32_t bad = 0, first = 0;
    for (uint32_t i = 0; i < xfer.length; ++i) {
      uint64_t offset = xfer.offset + i;
      uint8_t want = offset < cmd->write_data.size() ? cmd->write_data[offset] : 0;
      if (sram_read8(xfer.sram_addr + i) != want && !bad++) first = i;
    }
    if (bad)
      TB_ERROR("SQ %u CID %u: %u SRAM bytes wrong after transfer at offset %llu (first at +%u: 0x%02x, expected 0x%02x)",
               held.sqid, held.cid, bad, (unsigned long long)xfer.offset, first, sram_read8(xfer.sram_addr + first),
               cmd->write_data[xfer.offset + first]);
    bytes_checked += xfer.length;
  }
  free_sram(xfer.sram_addr, xfer.length);
  if (held.pieces.empty() && held.open == 0) held.ready_cycle = std::max(held.ready_cycle, cycle + rng_.range(config.cpl_delay_min, config.cpl_delay_max));
}

// An answer for a slot whose completion has gone out. Its command must still wait for its CQE.
void FtlModel::finish_released(Released& released, const Transfer& transfer, const FtlDone& done) {
  const FtlXfer& xfer = transfer.xfer;
  released.open--;
  RefModel::Command* cmd = lookup(released.fn, released.sqid, released.cid);
  if (!cmd)
    TB_ERROR("transfer done tag %u slot %u (SQ %u CID %u) answered after the command's CQE was written", done.tag,
             done.slot, released.sqid, released.cid);
  bool allowed = done.status == kXferOk;
  if (done.status == kXferHostErr) allowed = cmd && cmd->host_error;
  if (done.status == kXferPtrErr) allowed = cmd && cmd->pred.walk_error;
  if (done.status == kXferAborted) allowed = (cmd && cmd->abort_sq) || draining(released.fn);
  if (!allowed)
    TB_ERROR("transfer done tag %u slot %u (SQ %u CID %u), open after its completion, status %u unexpected", done.tag,
             done.slot, released.sqid, released.cid, done.status);
  if (!xfer.to_host && done.status == kXferOk && !(cmd && cmd->host_error)) {
    uint32_t bad = 0;
    for (uint32_t i = 0; i < xfer.length; ++i) {
      uint64_t offset = xfer.offset + i;
      uint8_t want = offset < released.write_data.size() ? released.write_data[offset] : 0;
      bad += sram_read8(xfer.sram_addr + i) != want;
    }
    if (bad)
      TB_ERROR("SQ %u CID %u: %u SRAM bytes wrong after the transfer at offset %llu, answered after the completion",
               released.sqid, released.cid, bad, (unsigned long long)xfer.offset);
    bytes_checked += xfer.length;
  }
  free_sram(xfer.sram_addr, xfer.length);
}

bool FtlModel::pick_transfer(FtlXfer& out) {
  if (open_.size() >= config.max_transfers || open_.size() >= 256) return false;
  while (open_.count(next_tag_ & 0xff)) next_tag_++;
  uint32_t tag = next_tag_++ & 0xff;

  Transfer record;
  if (!raw_queue_.empty()) {
    record = std::move(raw_queue_.front());
    raw_queue_.pop_front();
    record.xfer.tag = tag;
  } else if (!admin_queue_.empty() && !hold_admin_transfers) {
    AdminTransfer request = std::move(admin_queue_.front());
    admin_queue_.pop_front();
    uint32_t length = uint32_t(request.to_host ? request.data.size() : request.total);
    record.admin = true;
    record.fn = request.fn;
    record.xfer.tag = tag;
    record.xfer.slot = request.slot;
    record.xfer.to_host = request.to_host;
    record.xfer.hmb = request.hmb;
    record.xfer.sram_addr = alloc_sram(length);
    record.xfer.offset = request.offset;
    record.xfer.length = length;
    record.xfer.total = request.hmb ? 0 : request.total;
    if (request.to_host)
      for (uint32_t i = 0; i < length; ++i) sram_write8(record.xfer.sram_addr + i, request.data[i]);
    else
      sram_writable_[record.xfer.sram_addr] = length;
    record.admin_request = std::move(request);
  } else {
    std::vector<Held*> ready;
    for (auto& kv : held_)
      if (!kv.second.pieces.empty() && !kv.second.aborted && (!may_transfer || !kv.second.cmd || may_transfer(*kv.second.cmd)))
        ready.push_back(&kv.second);
    if (ready.empty()) return false;
    Held& held = config.shuffle ? *ready[rng_.range(0, ready.size() - 1)] : *ready.front();
    Piece piece = held.pieces.front();
    held.pieces.pop_front();
    held.open++;
    const RefModel::Command& cmd = *held.cmd;
    bool to_host = cmd.pred.dir == DataDir::kToHost;
    record.key = RefModel::key(held.sqid, held.cid);
    record.fn = held.fn;
    record.xfer.tag = tag;
    record.xfer.slot = held.slot;
    record.xfer.to_host = to_host;
    record.xfer.sram_addr = alloc_sram(piece.length);
    record.xfer.offset = piece.offset;
    record.xfer.length = piece.length;
    record.xfer.total = 0;
    if (to_host) {
      const Namespace& ns = ref_.cfg.ns[cmd.pred.ftl.ns];
      uint32_t lba_bytes = ns.lba_bytes();
      for (uint32_t i = 0; i < piece.length; ++i) {
        uint64_t offset = piece.offset + i;
        sram_write8(record.xfer.sram_addr + i,
                    lba_pattern(cmd.pred.ftl.ns, cmd.pred.ftl.slba + offset / lba_bytes, uint32_t(offset % lba_bytes), cmd.salt));
      }
    } else {
      sram_writable_[record.xfer.sram_addr] = piece.length;
    }
  }
  out = record.xfer;
  xfer_record_ = std::move(record);
  return true;
}

// CYCLE
void FtlModel::drive(Pins& pins) {
  cmd_ready_ = rng_.chance(config.cmd_ready);
  done_ready_ = rng_.chance(config.done_ready);
  pins.cmd_ready = cmd_ready_;
  pins.done_ready = done_ready_;

  if (!xfer_holding_ && cycle_ >= gap_until_) xfer_holding_ = pick_transfer(xfer_pending_);
  pins.xfer_valid = xfer_holding_;
  if (xfer_holding_) pins.xfer = xfer_pending_;

  if (!cpl_holding_) {
    if (!abort_answers_.empty() && !hold_abort_answers) {
      cpl_pending_ = abort_answers_.front();
      abort_answers_.pop_front();
      cpl_key_pending_ = 0;
      cpl_holding_ = true;
    } else if (cycle_ + 1 >= cpl_not_before_ && !hold_all && !(wait_after_early && !released_.empty())) {
      // An aborted command ends even while completions are held.
      for (auto& kv : held_) {
        Held& held = kv.second;
        if (hold_completions && !held.aborted) continue;
        if (!held.pieces.empty() && !held.aborted) continue;
        bool early = held.early && !held.aborted && cycle_ + 1 >= held.early_cycle;
        if (!early && (held.open != 0 || held.ready_cycle > cycle_ + 1)) continue;
        Status status;
        if (held.aborted)
          status = held.abort_status;
        else if (status_hook && held.cmd)
          status = status_hook(*held.cmd);
        if (held.cmd) held.cmd->ftl_status = status;
        cpl_pending_ = FtlCpl{0, held.slot, status, false};
        cpl_key_pending_ = RefModel::key(held.sqid, held.cid);
        held_fn_pending_ = held.fn;
        cpl_holding_ = true;
        if (held.open) {
          Released& released = released_[held.slot];
          released.fn = held.fn;
          released.key = cpl_key_pending_;
          released.sqid = held.sqid;
          released.cid = held.cid;
          released.open = held.open;
          if (held.cmd) released.write_data = held.cmd->write_data;
        }
        held_.erase(kv.first);
        break;
      }
    }
  }
  pins.cpl_valid = cpl_holding_;
  if (cpl_holding_) pins.cpl = cpl_pending_;
  if (answers_wait_for_cpl && cpl_holding_ && cpl_pending_.kind == 0) {
    done_ready_ = false;
    pins.done_ready = false;
  }
  cmd_ready_base_ = cmd_ready_;
  done_ready_base_ = done_ready_;
  if (same_cycle) {
    cmd_rule_ = int(rng_.range(0, 3));
    done_rule_ = int(rng_.range(0, 3));
    xfer_rule_ = int(rng_.range(0, 3));
    cpl_rule_ = int(rng_.range(0, 3));
    // Raising each of two valids from the other stream's ready closes a loop through the two paths the rule
    // allows (a ready on its own valid), so the model never does both.
    if (xfer_rule_ == 2 && cpl_rule_ == 2) cpl_rule_ = 0;
  }

  // SRAM slave
  sram_aw_ready_ = rng_.chance(config.sram_aw_ready);
  sram_w_ready_ = rng_.chance(config.sram_w_ready);
  sram_ar_ready_ = rng_.chance(config.sram_ar_ready);
  pins.sram.aw_ready = sram_aw_ready_;
  pins.sram.w_ready = sram_w_ready_;
  pins.sram.ar_ready = sram_ar_ready_;
  sram_b_driven_ = !sram_b_.empty();
  pins.sram.b_valid = sram_b_driven_;
  if (sram_b_driven_) pins.sram.b = sram_b_.front();
  sram_r_driven_ = !sram_reads_.empty() && sram_reads_.front().ready_cycle <= cycle_ + 1;
  pins.sram.r_valid = sram_r_driven_;
  if (sram_r_driven_) {
    SramRead& job = sram_reads_.front();
    uint64_t size = 1ull << job.ax.size;
    uint64_t beat_addr = (job.ax.addr & ~(size - 1)) + uint64_t(job.beat) * size;
    uint32_t base = uint32_t(beat_addr & ~uint64_t(build_.beat_bytes - 1));
    AxiR r;
    r.id = job.ax.id;
    r.last = job.beat == job.ax.len;
    for (int lane = 0; lane < build_.beat_bytes; ++lane) r.data[lane] = sram_read8(base + lane);
    pins.sram.r = r;
  }
}

// The rules of one cycle. A valid already shown to the design stays high.
void FtlModel::react(Pins& pins) const {
  bool cpl_refused = pins.cpl_valid && !pins.cpl_ready;
  switch (cmd_rule_) {
    case 1: pins.cmd_ready = cmd_ready_base_ && !pins.done_valid; break;
    case 2: pins.cmd_ready = cmd_ready_base_ && (pins.xfer_ready || !pins.xfer_valid); break;
    case 3: pins.cmd_ready = cmd_ready_base_ && pins.cpl_ready; break;
    default: pins.cmd_ready = cmd_ready_base_; break;
  }
  switch (done_rule_) {
    case 1: pins.done_ready = done_ready_base_ && !cpl_refused; break;
    case 2: pins.done_ready = done_ready_base_ && !pins.cmd_valid; break;
    case 3: pins.done_ready = done_ready_base_ && pins.cpl_ready; break;
    default: pins.done_ready = done_ready_base_; break;
  }
  // Lag 0 waits for completions taken in each of the two cycles before.
  bool meets_hold = protocol_answer_lag_ ? (held_cpl_history_ >> (protocol_answer_lag_ - 1)) & 1
                                         : (held_cpl_history_ & 3) == 3;
  if (pins.done_valid && pins.done.status == kXferProtocol && !meets_hold &&
      protocol_answer_waited_ < protocol_answer_wait)
    pins.done_ready = false;
  if (xfer_holding_ && !xfer_raised_) {
    switch (xfer_rule_) {
      case 1: pins.xfer_valid = !pins.done_valid; break;
      case 2: pins.xfer_valid = pins.cpl_ready; break;
      case 3: pins.xfer_valid = !pins.cmd_valid; break;
      default: pins.xfer_valid = true; break;
    }
  }
  // A completion goes out at once beside an answer of status 4 that waits for it.
  bool answer_waits = protocol_answer_wait && pins.done_valid && pins.done.status == kXferProtocol;
  if (cpl_holding_ && !cpl_raised_ && answer_waits) pins.cpl_valid = true;
  if (cpl_holding_ && !cpl_raised_ && !answer_waits) {
    switch (cpl_rule_) {
      case 1: pins.cpl_valid = !pins.done_valid; break;
      case 2: pins.cpl_valid = pins.xfer_ready; break;
      case 3: pins.cpl_valid = !pins.cmd_valid; break;
      default: pins.cpl_valid = true; break;
    }
  }
}

void FtlModel::inputs_settled(const Pins& pins) {
  cmd_ready_ = pins.cmd_ready;
  done_ready_ = pins.done_ready;
}

void FtlModel::observe(const Pins& pins, uint64_t cycle) {
  cycle_ = cycle;
  held_cpl_history_ <<= 1;
  if (pins.cmd_valid && cmd_ready_) {
    if (pins.cmd.kind == kFtlCmd) {
      start_command(pins.cmd, cycle);
      if (on_command) on_command(cycle);
    }
    else
      answer_abort(pins.cmd, cycle);
  }
  if (xfer_holding_ && pins.xfer_valid) xfer_raised_ = true;
  if (xfer_holding_ && pins.xfer_valid && pins.xfer_ready) {
    xfer_holding_ = xfer_raised_ = false;
    auto held = held_.find(xfer_pending_.slot);
    bool sq_aborted = held != held_.end() && !xfer_record_.admin && !xfer_record_.raw_done &&
                      aborted_sqs.count(held->second.sqid);
    xfer_record_.after_abort = (!xfer_record_.raw_done && fn_abort_all_cycle[xfer_record_.fn] != 0) || sq_aborted;
    bool command = held != held_.end() && !xfer_record_.admin && !xfer_record_.raw_done;
    if (command && held->second.pieces.empty() && early_completion && held->second.cmd) {
      int64_t delay = early_completion(*held->second.cmd);
      if (delay >= 0) {
        held->second.early = true;
        held->second.early_cycle = cycle + 1 + uint64_t(delay);
      }
    }
    if (command && on_request) on_request(xfer_pending_, cycle);
    if (xfer_record_.admin && on_admin_request) on_admin_request(xfer_pending_, cycle);
    open_[xfer_pending_.tag] = std::move(xfer_record_);
    transfers++;
    gap_until_ = cycle + 1 + config.xfer_gap;
  }
  if (pins.done_valid && pins.done.status == kXferProtocol && !done_ready_) protocol_answer_waited_++;
  if (pins.done_valid && done_ready_) {
    if (pins.done.status == kXferProtocol && ((held_cpl_history_ >> 1) & 3) == 3) protocol_after_held_pair++;
    protocol_answer_waited_ = 0;
    if (same_cycle) protocol_answer_lag_ = rng_.chance(0.6) ? 0 : rng_.range(1, 3);
    finish_transfer(pins.done, cycle);
  }
  if (cpl_holding_ && pins.cpl_valid) cpl_raised_ = true;
  if (cpl_holding_ && pins.cpl_valid && pins.cpl_ready) {
    if (cpl_pending_.kind == 0 && released_.count(cpl_pending_.slot)) held_cpl_history_ |= 1;
    cpl_holding_ = cpl_raised_ = false;
    completions++;
    last_cpl_cycle = cycle;
    last_cpl_key = cpl_key_pending_;
    if (cpl_key_pending_)
      if (RefModel::Command* done = lookup(held_fn_pending_, uint16_t(cpl_key_pending_ >> 16), uint16_t(cpl_key_pending_)))
        done->ftl_completed = cycle;
    cpl_not_before_ = cycle + 1 + config.cpl_gap;
    if (on_completion_sent) on_completion_sent(cycle);
  }

  // SRAM slave
  const AxiPort& port = pins.sram;
  if (sram_b_driven_ && port.b_ready) sram_b_.pop_front();
  if (sram_r_driven_ && port.r_ready) {
    SramRead& job = sram_reads_.front();
    if (job.beat++ == job.ax.len) sram_reads_.pop_front();
  }
  if (port.ar_valid && sram_ar_ready_) {
    if (port.ar.burst != 1) TB_ERROR("SRAM read at 0x%llx: burst type %u", (unsigned long long)port.ar.addr, port.ar.burst);
    uint64_t end = (port.ar.addr & ~uint64_t(build_.beat_bytes - 1)) + uint64_t(port.ar.len + 1) * build_.beat_bytes;
    if (port.ar.addr / 4096 != (end - 1) / 4096)
      TB_ERROR("SRAM read at 0x%llx len %u crosses a 4 KiB boundary", (unsigned long long)port.ar.addr, port.ar.len);
    sram_reads_.push_back({port.ar, 0, sram_read_delay ? cycle + sram_read_delay(port.ar) : 0});
  }
  if (port.aw_valid && sram_aw_ready_) {
    if (port.aw.burst != 1) TB_ERROR("SRAM write at 0x%llx: burst type %u", (unsigned long long)port.aw.addr, port.aw.burst);
    uint64_t end = (port.aw.addr & ~uint64_t(build_.beat_bytes - 1)) + uint64_t(port.aw.len + 1) * build_.beat_bytes;
    if (port.aw.addr / 4096 != (end - 1) / 4096)
      TB_ERROR("SRAM write at 0x%llx len %u crosses a 4 KiB boundary", (unsigned long long)port.aw.addr, port.aw.len);
    if (end - (port.aw.addr & ~uint64_t(build_.beat_bytes - 1)) > 512 + uint64_t(build_.beat_bytes))
      TB_ERROR("SRAM write at 0x%llx of %u beats is longer than one 512-byte piece", (unsigned long long)port.aw.addr,
               port.aw.len + 1);
    sram_writes_.push_back({port.aw, 0});
  }
  if (port.w_valid && sram_w_ready_) sram_early_w_.push_back(port.w);
  while (!sram_early_w_.empty() && !sram_writes_.empty()) {
    AxiW w = sram_early_w_.front();
    sram_early_w_.pop_front();
    SramWrite& job = sram_writes_.front();
    uint64_t size = 1ull << job.ax.size;
    uint64_t beat_addr = job.beat == 0 ? job.ax.addr : (job.ax.addr & ~(size - 1)) + uint64_t(job.beat) * size;
    uint32_t base = uint32_t(beat_addr & ~uint64_t(build_.beat_bytes - 1));
    for (int lane = 0; lane < build_.beat_bytes; ++lane) {
      if (!((w.strb >> lane) & 1)) continue;
      uint32_t a = base + uint32_t(lane);
      auto region = sram_writable_.upper_bound(a);
      bool inside = region != sram_writable_.begin() && (--region, a < region->first + region->second);
      if (!inside) TB_ERROR("SRAM write to 0x%08x outside every open transfer buffer", a);
      sram_write8(a, w.data[lane]);
    }
    bool last = job.beat == job.ax.len;
    if (w.last != last) TB_ERROR("SRAM write at 0x%llx: WLAST %d on beat %u", (unsigned long long)job.ax.addr, w.last, job.beat);
    job.beat++;
    if (last) {
      sram_b_.push_back(AxiB{job.ax.id, 0});
      sram_writes_.pop_front();
    }
  }
}

}  // namespace sx
