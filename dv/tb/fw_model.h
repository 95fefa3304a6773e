#pragma once

#include <deque>

#include "ftl_model.h"
#include "ref_model.h"

namespace sx {

namespace fwreg {
constexpr uint32_t kStatus = 0x000, kIrqEn = 0x004, kCtrl = 0x008, kCc = 0x00C, kEvent = 0x010, kEventLost = 0x014,
                   kMbxHead = 0x020, kMbxPop = 0x024, kMbxDw0 = 0x028, kMbxAnswer = 0x02C, kMbxPark = 0x030,
                   kMbxSqe = 0x040,
                   kCfgCap = 0x100, kCfgMdts = 0x104, kCfgArb = 0x108, kCfgCoal = 0x10C, kCfgTick = 0x110,
                   kCfgSgl = 0x114, kCfgIvCd = 0x120, kHmbCtrl = 0x180, kHmbListLo = 0x184, kHmbListHi = 0x188,
                   kHmbCount = 0x18C, kHmbPage = 0x190, kNsBase = 0x200;
// Client build: the functions
constexpr uint32_t kFnPending = 0x018, kEventCount = 0x01C;
constexpr uint32_t kFnStatus = 0x00, kFnCtrl = 0x04, kFnQueues = 0x08, kFnVectors = 0x0C, kFnArb = 0x10,
                   kFnCoal = 0x14, kFnNs = 0x18, kFnCc = 0x1C;
inline uint32_t fn_reg(uint32_t fn, uint32_t reg) { return 0x400 + 0x20 * fn + reg; }
}

// AXI4-Lite master, one access at a time.
class LiteMaster {
 public:
  using Done = std::function<void(uint32_t data, uint32_t resp)>;
  void write(uint32_t addr, uint32_t data, Done done = nullptr);
  void read(uint32_t addr, Done done);
  void drive(Pins& pins);
  void observe(const Pins& pins);
  bool idle() const { return queue_.empty() && !active_; }
  void reset();

 private:
  struct Op {
    bool write = false;
    uint32_t addr = 0, data = 0;
    Done done;
  };
  std::deque<Op> queue_;
  bool active_ = false;
  Op op_;
  bool aw_pending_ = false, w_pending_ = false, ar_pending_ = false, waiting_ = false;
};

struct FwConfig {
  uint32_t take_delay_min = 0;     // cycles before firmware looks at a raised interrupt
  uint32_t take_delay_max = 20;
  uint32_t answer_delay_min = 10;  // cycles from taking an entry to answering it
  uint32_t answer_delay_max = 200;
  uint32_t enable_delay = 20;
  uint32_t data_pieces_max = 1;    // transfer requests per admin data buffer
  uint32_t cap_to = 0x14;
  uint32_t dstrd = 0;
};

struct FwEvent {
  uint32_t fn = 0;
  uint32_t count = 0;   // FW_EVENT_COUNT: further events merged into this one
  uint32_t code = 0, qid = 0, info = 0;
  bool detail = false;  // FW_EVENT[23]
  uint64_t cycle = 0;
};

// Firmware: configuration, enable acknowledgement, admin commands from the mailbox.
class FwModel {
 public:
  FwModel(const BuildInfo& build, Rng& rng, RefModel& ref, FtlModel& ftl);

  // Model of each function, the PF first. Mailbox entries are checked against the model of their function.
  std::vector<RefModel*> refs;
  RefModel& ref_of(uint32_t fn) const { return fn < refs.size() ? *refs[fn] : ref_; }

  FwConfig config;
  LiteMaster lite;
  std::vector<FwEvent> events;
  uint64_t admin_answered = 0;
  uint32_t max_entries_seen = 0;
  bool acknowledged = false;

  // Entries for which the hook returns true are parked through MBX_PARK and answered by the test.
  std::function<bool(const Sqe&)> park_hook;
  // Answers of taken entries wait while set. Their data transfers still run.
  bool hold_answers = false;
  // FW_EVENT is not read while set, so events collect in the block's queue.
  bool hold_events = false;
  // A shutdown request (FW_STATUS[3]) is not acknowledged while set.
  bool hold_flush = false;
  // FW_STATUS is not polled while set, so a test can use the read channel. Answers still go out.
  bool hold_polls = false;

  // DRAIN AND SHUTDOWN
  uint64_t drain_acks = 0, flush_acks = 0;
  uint32_t last_status = 0;
  // A drain ended: every admin command firmware still holds is dropped. Returns how many it held.
  size_t give_up();
  size_t give_up(uint32_t fn);  // of one function
  bool answer_parked(uint16_t cid, uint32_t dw0, Status status, uint32_t fn = 0);
  // Answers a taken admin command at once, whether or not its data has moved, writing MBX_DW0 first unless the
  // test has written it. The entry stays until its transfers have answered. False if firmware does not hold it.
  bool answer_now(uint16_t cid, uint32_t dw0, Status status, bool write_dw0 = true, uint32_t fn = 0);
  int slot_of(uint16_t cid, uint32_t fn = 0) const {
    for (const Answer& entry : answers_)
      if (entry.sqe.cid() == cid && entry.fn == fn) return int(entry.slot);
    return -1;
  }
  size_t parked() const { return parked_.size(); }
  size_t parked(uint32_t fn) const {
    size_t count = 0;
    for (const Answer& entry : parked_) count += entry.fn == fn;
    return count;
  }
  bool parked_cid(uint16_t cid, uint32_t fn = 0) const {
    for (const Answer& entry : parked_)
      if (entry.sqe.cid() == cid && entry.fn == fn) return true;
    return false;
  }
  // Taken and not answered, data moved or not needed.
  bool ready_to_answer(uint16_t cid, uint32_t fn = 0) const {
    for (const Answer& entry : answers_)
      if (entry.sqe.cid() == cid && entry.fn == fn) return entry.transfer_started && entry.pieces_done == entry.pieces;
    return false;
  }

  // FUNCTIONS (client build)
  // Enable, reset and shutdown notices of the VFs, taken through FW_STATUS[7], FW_FN_PENDING and FN_STATUS.
  std::array<bool, kMaxFunctions> fn_acknowledged{};  // enable acknowledged since the last reset notice
  std::array<uint64_t, kMaxFunctions> fn_drain_acks{}, fn_flush_acks{};
  std::array<bool, kMaxFunctions> fn_hold_flush{};     // FN_CTRL[2] of that function waits while set
  // Writes FN_QUEUES, FN_VECTORS and FN_NS of every function from its model, the PF first so that its range
  // shrinks before the VFs take theirs, checks FN_STATUS[7] after each and reads the ranges back.
  // Every function must be disabled. done gets false when a write was refused or a value did not read back.
  void setup_functions(std::function<void(bool)> done);
  // One resource write of function fn, for tests of the refusal. done gets FN_STATUS after it.
  void write_resource(uint32_t fn, uint32_t reg, uint32_t value, std::function<void(uint32_t status)> done);

  void drive(Pins& pins);
  void observe(const Pins& pins, uint64_t cycle);
  void reset();
  bool idle() const { return lite.idle() && !busy_ && answers_.empty() && parked_.empty(); }
  size_t answers_pending() const { return answers_.size(); }
  bool holds(uint32_t slot) const {
    for (const Answer& entry : answers_)
      if (entry.slot == slot) return true;
    for (const Answer& entry : parked_)
      if (entry.slot == slot) return true;
    return false;
  }

  // CFG_IV_CD, CFG_TICK and CFG_COAL from the reference model's configuration
  void write_coalescing();

  // HMB_* registers, then HMB_CTRL[0], waiting until HMB_CTRL[1] reads clear. done runs after that.
  void hmb_enable(uint64_t list, uint32_t count, uint32_t page, std::function<void()> done);
  void hmb_disable(std::function<void()> done);

  // Bytes firmware returns to the host for an admin command, empty for none.
  static std::vector<uint8_t> admin_data(const Sqe& sqe, const RefModel& ref, const BuildInfo& build);

 private:
  struct Answer {
    uint32_t fn = 0;
    uint32_t slot = 0;
    Sqe sqe;
    uint64_t due = 0;
    bool transfer_started = false;
    uint32_t pieces = 0;
    uint32_t pieces_done = 0;
    bool answered = false;  // by answer_now
    bool over_limit = false;  // an AER past the function's park limit
  };
  static constexpr uint32_t kAerLimitExceeded = 0x05;  // command specific
  void service_status(uint32_t status);
  void service_functions(uint32_t status);
  void service_function(uint32_t fn, uint32_t fn_status, uint32_t status);
  void configure_function(uint32_t fn);
  void hmb_wait(std::function<void()> done);
  void take_entry();
  void configure();
  void answer(Answer& entry);
  void send_answer(uint32_t slot, uint32_t dw0, Status status);
  void start_data(Answer& entry, const std::vector<uint8_t>& data);

  const BuildInfo& build_;
  Rng& rng_;
  RefModel& ref_;
  FtlModel& ftl_;
  bool busy_ = false;
  bool irq_ = false;
  uint64_t cycle_ = 0;
  uint64_t look_at_ = 0;
  std::array<uint32_t, kMaxFunctions> generation_{};  // bumped when a drain takes a function's admin commands away
  bool flush_acked_ = false;  // FW_CTRL[2] written for the shutdown request in force
  std::array<bool, kMaxFunctions> fn_flush_acked_{};
  uint32_t next_fn_ = 1;  // VF served first at the next FW_FN_PENDING read
  bool answers_of(uint32_t fn) const {
    for (const Answer& entry : answers_)
      if (entry.fn == fn) return true;
    return false;
  }
  bool flush_stuck_reported_ = false;
  std::deque<Answer> answers_;
  std::deque<Answer> parked_;
};

}  // namespace sx
