#pragma once

#include <deque>
#include <map>
#include <memory>
#include <unordered_map>

#include "ref_model.h"

namespace sx {

struct FtlConfig {
  double cmd_ready = 0.9;
  double done_ready = 0.9;
  double sram_aw_ready = 1.0;
  double sram_w_ready = 1.0;
  double sram_ar_ready = 1.0;
  uint32_t chunk_min = 512;       // transfer split, bytes
  uint32_t chunk_max = 8192;
  uint32_t chunk_align = 512;
  uint32_t sram_align = 1;        // byte alignment of SRAM buffers
  uint32_t max_transfers = 64;    // outstanding transfer requests
  uint32_t cpl_delay_min = 0;
  uint32_t cpl_delay_max = 40;
  uint32_t xfer_gap = 0;          // idle cycles between transfer requests
  uint32_t cpl_gap = 0;           // idle cycles between completions
  bool shuffle = true;            // issue pieces out of order across commands
  double reverse = 0;             // chance that a command's pieces go in decreasing offset order
};

// FTL and data-SRAM model on the flash side of the design.
class FtlModel {
 public:
  FtlModel(const BuildInfo& build, Rng& rng, RefModel& ref);

  FtlConfig config;

  // Status the FTL reports for a command, success unless set.
  std::function<Status(const RefModel::Command&)> status_hook;

  // Firmware moves admin data through the transfer stream as well.
  struct AdminTransfer {
    uint32_t fn = 0;            // function of the admin command
    uint32_t slot = 0;
    bool to_host = true;
    bool hmb = false;           // offset holds the descriptor index in bits 39:32
    uint64_t offset = 0;
    std::vector<uint8_t> data;  // to host: bytes to send; from host: filled on done
    uint32_t total = 0;
    std::function<void(uint32_t status, const std::vector<uint8_t>&)> done;
  };
  void admin_transfer(const AdminTransfer& transfer);
  size_t admin_waiting() const { return admin_queue_.size(); }
  bool hold_admin_transfers = false;  // admin requests wait in their queue while set
  std::function<void(const FtlXfer&, uint64_t cycle)> on_admin_request;  // an admin request taken
  std::function<void(const FtlDone&, uint64_t cycle)> on_admin_done;     // its answer taken
  // A request sent as given, outside any command the FTL holds. The answer goes to the callback.
  void raw_transfer(const FtlXfer& xfer, std::function<void(const FtlDone&, uint64_t cycle)> done);
  // The command a descriptor names, by its function and global SQID. Without it the model looks in ref.
  std::function<RefModel::Command*(uint32_t fn, uint16_t sqid, uint16_t cid)> find_command;
  // Transfers of a command wait while this returns false.
  std::function<bool(const RefModel::Command&)> may_transfer;

  void drive(Pins& pins);
  void observe(const Pins& pins, uint64_t cycle);
  void reset();

  // SAME-CYCLE DECISIONS
  // The harness settles cmd_ready, done_ready and the first cycle of each valid from the outputs of the same cycle.
  bool same_cycle = false;
  // An answer of status 4 waits, up to this many cycles, until 1 to 3 cycles after a completion is taken with a
  // request of its slot open, or until two such completions have been taken back to back, so that it meets the
  // hold of those completions.
  uint32_t protocol_answer_wait = 0;
  uint64_t protocol_after_held_pair = 0;  // answers of status 4 taken just after two held completions in a row
  void react(Pins& pins) const;
  void inputs_settled(const Pins& pins);

  bool idle() const;
  size_t held() const { return held_.size(); }
  bool holds(uint32_t slot) const { return held_.count(slot) != 0; }
  std::function<bool(uint32_t slot)> slot_taken_elsewhere;  // firmware holds it
  bool hold_completions = false;  // completions wait until released, except those of aborted commands
  bool hold_all = false;          // every completion waits, aborted ones too

  // EARLY COMPLETION
  // Cycles from taking the last transfer request of a command to offering its completion with that request still
  // open (0 offers it in the next cycle), or -1 to wait for every answer as usual.
  std::function<int64_t(const RefModel::Command&)> early_completion;
  bool wait_after_early = false;      // no completion offered while a completed slot has a transfer open
  bool answers_wait_for_cpl = false;  // done ready low while a completion is offered
  // Commands whose early completion can be offered once completions are no longer held
  size_t early_ready() const {
    size_t count = 0;
    for (auto& kv : held_) count += kv.second.early && kv.second.pieces.empty() && !kv.second.aborted;
    return count;
  }
  // Transfers still open of a slot whose completion has been sent, 0 if none.
  uint32_t open_after_completion(uint32_t slot) const {
    auto it = released_.find(slot);
    return it == released_.end() ? 0 : it->second.open;
  }
  std::function<void(const FtlXfer&, uint64_t cycle)> on_request;  // a command's transfer request taken
  std::function<void(const FtlDone&, uint64_t cycle)> on_done;     // a command's answer taken
  std::function<uint64_t(const AxiAx&)> sram_read_delay;           // cycles from an SRAM AR to its first beat

  // ABORTS
  bool hold_abort_answers = false;  // kind-1 answers wait until released
  bool ignore_abort_sq = false;     // a late FTL: keeps moving data after an abort of its SQ
  uint64_t abort_all_count = 0;
  uint64_t abort_all_cycle = 0;     // last kind-3 request taken for the PF
  // The same for each function. A kind-3 request with all_fn set covers every function.
  std::array<uint64_t, kMaxFunctions> fn_abort_all_cycle{};
  // Bit per function: a CC write or FLR that starts its drain has been sent, or its bus master enable is low
  uint32_t drain_requested_fns = 0;
  bool draining(uint32_t fn) const { return fn_abort_all_cycle[fn] || ((drain_requested_fns >> fn) & 1); }
  std::map<uint16_t, uint64_t> aborted_sqs;  // global SQ of a kind-2 request, until the test ends its deletion
  std::map<uint16_t, uint32_t> aborted_sq_fn;
  std::vector<FtlCmd> abort_requests;         // every kind-1 request taken
  std::function<void(const FtlCmd&, uint64_t cycle)> on_abort;
  // The drain is over: nothing may still be held, and the next commands are a new enable's.
  void drain_finished();          // every function
  void drain_finished(uint32_t fn);  // one function
  void sq_deleted(uint16_t qid) {
    aborted_sqs.erase(qid);
    aborted_sq_fn.erase(qid);
  }
  size_t held_of(uint32_t fn) const {
    size_t count = 0;
    for (auto& kv : held_) count += kv.second.fn == fn;
    return count;
  }
  std::string describe() const;  // held slots and open transfers, for a timeout

  // SRAM backdoor
  uint8_t sram_read8(uint32_t addr) const;
  void sram_write8(uint32_t addr, uint8_t value);

  // STATS
  uint64_t commands = 0, transfers = 0, completions = 0, bytes_checked = 0;
  uint64_t last_cpl_cycle = 0;
  uint32_t last_cpl_key = 0;      // command of the last completion taken
  uint32_t last_cmd_slot = 0;     // slot of the last command descriptor taken
  std::function<void(uint64_t cycle)> on_completion_sent;
  std::function<void(uint64_t cycle)> on_command;  // command descriptor taken

 private:
  struct Piece {
    uint64_t offset = 0;
    uint32_t length = 0;
  };
  struct Held {
    uint32_t fn = 0;
    uint32_t slot = 0;
    RefModel::Command* cmd = nullptr;
    uint16_t sqid = 0, cid = 0;
    std::deque<Piece> pieces;   // not yet requested
    uint32_t open = 0;          // requested, not answered
    uint32_t worst = kXferOk;
    bool aborted = false;       // complete as soon as transfers close
    Status abort_status;
    uint64_t ready_cycle = 0;   // completion not before
    bool cpl_due = false;
    Status status;
    bool admin = false;
    bool early = false;         // completion offered from early_cycle on, transfers open or not
    uint64_t early_cycle = 0;
  };
  // A slot whose completion went out with transfers still open
  struct Released {
    uint32_t fn = 0;
    uint32_t key = 0;
    uint16_t sqid = 0, cid = 0;
    uint32_t open = 0;
    std::vector<uint8_t> write_data;
  };
  struct Transfer {
    FtlXfer xfer;
    uint64_t cmd_slot = 0;
    bool admin = false;
    AdminTransfer admin_request;
    std::function<void(const FtlDone&, uint64_t)> raw_done;
    bool after_abort = false;   // accepted after an abort that covers it, so it must be answered aborted
    uint32_t key = 0;           // command of the request
    uint32_t fn = 0;
  };
  struct SramWrite {
    AxiAx ax;
    uint32_t beat = 0;
  };
  struct SramRead {
    AxiAx ax;
    uint32_t beat = 0;
    uint64_t ready_cycle = 0;
  };

  uint32_t alloc_sram(uint32_t length);
  void free_sram(uint32_t addr, uint32_t length);
  void start_command(const FtlCmd& cmd, uint64_t cycle);
  RefModel::Command* lookup(uint32_t fn, uint16_t sqid, uint16_t cid) const {
    return find_command ? find_command(fn, sqid, cid) : ref_.find(sqid, cid);
  }
  void answer_abort(const FtlCmd& cmd, uint64_t cycle);
  void finish_transfer(const FtlDone& done, uint64_t cycle);
  void finish_released(Released& released, const Transfer& transfer, const FtlDone& done);
  bool pick_transfer(FtlXfer& out);

  const BuildInfo& build_;
  Rng& rng_;
  RefModel& ref_;

  std::map<uint32_t, Held> held_;              // by slot
  std::map<uint32_t, Released> released_;      // by slot
  std::map<uint32_t, Transfer> open_;          // by tag
  std::deque<AdminTransfer> admin_queue_;
  std::deque<Transfer> raw_queue_;
  uint32_t cpl_key_pending_ = 0;
  uint32_t held_fn_pending_ = 0;
  std::array<bool, kMaxFunctions> fn_all_{};  // the abort-all in force covers every function
  std::deque<FtlCpl> abort_answers_;
  uint64_t cpl_not_before_ = 0;
  uint32_t next_tag_ = 0;
  uint64_t cycle_ = 0;
  uint64_t gap_until_ = 0;

  bool xfer_holding_ = false;
  bool xfer_raised_ = false;  // valid has been high, so it stays high until taken
  FtlXfer xfer_pending_;
  Transfer xfer_record_;
  bool cpl_holding_ = false;
  bool cpl_raised_ = false;
  FtlCpl cpl_pending_;
  bool cmd_ready_ = false, done_ready_ = false;
  bool cmd_ready_base_ = false, done_ready_base_ = false;  // before the same-cycle decisions
  int cmd_rule_ = 0, done_rule_ = 0, xfer_rule_ = 0, cpl_rule_ = 0;
  uint32_t protocol_answer_waited_ = 0;
  uint64_t protocol_answer_lag_ = 0;
  uint32_t held_cpl_history_ = 0;  // bit k: a completion taken k + 1 cycles ago with a request of its slot open

  // SRAM
  std::unordered_map<uint32_t, std::unique_ptr<std::array<uint8_t, 4096>>> sram_;
  uint32_t sram_next_ = 0x1000;
  std::deque<SramWrite> sram_writes_;
  std::deque<AxiW> sram_early_w_;
  std::deque<AxiB> sram_b_;
  std::deque<SramRead> sram_reads_;
  bool sram_aw_ready_ = false, sram_w_ready_ = false, sram_ar_ready_ = false;
  bool sram_b_driven_ = false, sram_r_driven_ = false;
  std::map<uint32_t, uint32_t> sram_writable_;  // start, length of from-host buffers
};

}  // namespace sx
