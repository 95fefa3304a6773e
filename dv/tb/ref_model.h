#pragma once

#include <deque>
#include <map>
#include <optional>
#include <set>

#include "tb_types.h"

namespace sx {

// NVMe ENCODINGS
namespace op {
constexpr uint8_t kDeleteSq = 0x00, kCreateSq = 0x01, kGetLogPage = 0x02, kDeleteCq = 0x04, kCreateCq = 0x05,
                  kIdentify = 0x06, kAbort = 0x08, kSetFeatures = 0x09, kGetFeatures = 0x0A, kAsyncEvent = 0x0C;
constexpr uint8_t kFlush = 0x00, kWrite = 0x01, kRead = 0x02, kWriteZeroes = 0x08, kDsm = 0x09;
}  // namespace op

namespace sc {
constexpr uint32_t kSuccess = 0x00, kInvalidOpcode = 0x01, kInvalidField = 0x02, kDataXferError = 0x04,
                   kAbortRequested = 0x07, kAbortSqDeleted = 0x08, kInvalidNamespace = 0x0B, kInvalidSglSegment = 0x0D,
                   kInvalidSglCount = 0x0E, kSglLengthInvalid = 0x0F, kSglTypeInvalid = 0x11, kPrpOffsetInvalid = 0x13,
                   kLbaOutOfRange = 0x80;
// command specific
constexpr uint32_t kCqInvalid = 0x00, kInvalidQid = 0x01, kInvalidQsize = 0x02, kAbortLimit = 0x03,
                   kInvalidVector = 0x08, kInvalidQdelete = 0x0C;
}  // namespace sc

inline Status generic(uint32_t code) { return Status{0, code, false}; }
inline Status specific(uint32_t code) { return Status{1, code, false}; }

struct Sqe {
  std::array<uint8_t, 64> bytes{};
  uint32_t dw(int i) const { return uint32_t(get_le(&bytes[4 * i], 4)); }
  void set_dw(int i, uint32_t v) { put_le(&bytes[4 * i], v, 4); }
  uint8_t opcode() const { return bytes[0]; }
  uint32_t fuse() const { return (dw(0) >> 8) & 3; }
  uint32_t psdt() const { return (dw(0) >> 14) & 3; }
  uint16_t cid() const { return uint16_t(dw(0) >> 16); }
  uint32_t nsid() const { return dw(1); }
  uint64_t prp1() const { return uint64_t(dw(6)) | (uint64_t(dw(7)) << 32); }
  uint64_t prp2() const { return uint64_t(dw(8)) | (uint64_t(dw(9)) << 32); }
  uint64_t slba() const { return uint64_t(dw(10)) | (uint64_t(dw(11)) << 32); }
  uint32_t nlb() const { return dw(12) & 0xffff; }
};

struct Cqe {
  uint32_t dw0 = 0;
  uint16_t sqhd = 0;
  uint16_t sqid = 0;
  uint16_t cid = 0;
  bool phase = false;
  Status status;
  static Cqe decode(const uint8_t* p) {
    Cqe c;
    c.dw0 = uint32_t(get_le(p, 4));
    uint32_t dw2 = uint32_t(get_le(p + 8, 4)), dw3 = uint32_t(get_le(p + 12, 4));
    c.sqhd = uint16_t(dw2);
    c.sqid = uint16_t(dw2 >> 16);
    c.cid = uint16_t(dw3);
    c.phase = (dw3 >> 16) & 1;
    c.status = Status::unpack(dw3 >> 17);
    return c;
  }
};

struct Namespace {
  bool active = false;
  uint32_t lbads = 0;  // LBA size 512 << lbads
  uint64_t nsze = 0;
  uint32_t lba_bytes() const { return 512u << lbads; }
};

// SGL DESCRIPTORS
namespace sgl {
constexpr uint8_t kData = 0x0, kBucket = 0x1, kSegment = 0x2, kLastSegment = 0x3;
}

struct SglDescriptor {
  uint64_t addr = 0;
  uint32_t length = 0;
  uint8_t type = sgl::kData;  // byte 15 bits 7:4
  uint8_t subtype = 0;        // byte 15 bits 3:0
  void encode(uint8_t* p) const {
    put_le(p, addr, 8);
    put_le(p + 8, length, 4);
    p[12] = p[13] = p[14] = 0;
    p[15] = uint8_t((type << 4) | (subtype & 0xf));
  }
  static SglDescriptor from_qwords(uint64_t low, uint64_t high) {
    SglDescriptor d;
    d.addr = low;
    d.length = uint32_t(high);
    d.type = uint8_t(high >> 60);
    d.subtype = uint8_t((high >> 56) & 0xf);
    return d;
  }
};

// A run of command data at one host address.
struct HostSeg {
  uint64_t offset = 0;  // in the command data
  uint64_t addr = 0;
  uint64_t length = 0;
};

enum class DataDir { kNone, kToHost, kFromHost };

// What the controller must do with one command.
struct Prediction {
  Status status;
  bool local = false;      // completed without the FTL or firmware
  bool to_ftl = false;
  bool to_firmware = false;
  DataDir dir = DataDir::kNone;
  uint64_t length = 0;
  std::vector<HostSeg> map;           // data offset to host address, empty on error
  std::vector<HostSeg> list_bytes;    // PRP list entries or SGL segments the walk may read
  std::vector<HostSeg> buckets;       // SGL bit buckets, never written to the host
  bool walk_error = false;            // error found while walking, command still dispatched
  FtlCmd ftl;                         // expected descriptor
};

struct ControllerConfig {
  std::vector<Namespace> ns;
  uint32_t mdts = 0;  // 4 KiB << mdts, 0 is the build limit
  uint32_t sqes_log2 = 6, cqes_log2 = 4;
  uint32_t sgl_zero_sc = 0x00;    // CFG_SGL[7:0]
  uint32_t sgl_bucket_sc = 0x11;  // CFG_SGL[15:8]
  // CFG_COAL, CFG_TICK and CFG_IV_CD
  bool coal_enable = false;
  uint32_t coal_threshold = 0;    // zero based
  uint32_t coal_time = 0;         // ticks
  uint32_t coal_tick = 36000;     // clocks per tick
  std::vector<bool> coal_disable;
  uint32_t arb = 7;               // CFG_ARB
  uint32_t ams = 0;               // CC.AMS in force
};

// Resources of one function: global I/O queues sq_base to sq_base + sq_count - 1, global vectors vec_base to
// vec_base + vec_count - 1, and the namespaces attached (bit n: namespace n + 1).
struct FnResources {
  uint32_t sq_base = 1, sq_count = 0;
  uint32_t vec_base = 0, vec_count = 0;
  uint32_t ns_attach = 0;
};

struct WrrPlan {
  std::array<double, 4> share{};      // fraction of the grants per class, urgent first
  std::array<uint64_t, 4> slack{};    // grants a window may be off by
};

// ARIDs of the SQE reads in flight (AR handshake to last R beat) on the host port, over every function. All reads
// of one SQ in flight carry one ID, and reads of different SQs in flight carry different IDs. Each read holds a
// fetch tag until 2 cycles after its last beat, so no more than kTags are in flight, counting a read whose last
// beat is in the cycle of the new request.
class SqeReadIds {
 public:
  static constexpr uint32_t kTags = 16;
  // Checks the read against those in flight and records it. The SQ is fn << 16 | local queue.
  bool request(uint32_t id, uint32_t sq);
  void returned(uint32_t id);  // last R beat
  void clear() {
    open_.clear();
    in_flight_ = 0;
  }
  uint64_t reads = 0, shared = 0;  // reads checked, and those that joined a read of their SQ in flight

 private:
  struct Open {
    uint32_t sq = 0;
    uint32_t count = 0;
  };
  std::map<uint32_t, Open> open_;  // by ID
  uint32_t in_flight_ = 0;
};

// Transaction-level model of the queues, commands and interrupts.
class RefModel {
 public:
  explicit RefModel(const BuildInfo& build, uint32_t fn = 0, const RefModel* pf = nullptr);

  const BuildInfo& build;
  ControllerConfig cfg;

  // FUNCTION
  // Each function is a controller of its own with local queue and vector numbers. The namespaces, MDTS, CFG_SGL,
  // CFG_TICK and CFG_IV_CD are the block's, and a VF reads them from the PF's model.
  const uint32_t fn;
  const RefModel* const pf;
  FnResources res;
  const ControllerConfig& shared() const { return pf ? pf->cfg : cfg; }
  uint32_t sq_count() const { return res.sq_count; }
  uint32_t vec_count() const { return res.vec_count; }
  uint16_t global_sqid(uint16_t qid) const { return qid == 0 ? 0 : uint16_t(res.sq_base + qid - 1); }
  uint16_t local_sqid(uint16_t global) const { return global == 0 ? 0 : uint16_t(global - res.sq_base + 1); }
  bool owns_sq(uint16_t global) const { return global >= res.sq_base && global < res.sq_base + res.sq_count; }
  uint32_t global_vector(uint32_t vector) const { return res.vec_base + vector; }
  uint32_t abort_limit() const { return fn == 0 ? 4 : 1; }  // outstanding Aborts
  uint32_t park_limit() const { return fn == 0 ? 4 : 1; }   // parked admin commands (AER)

  uint32_t mdts_bytes() const;

  // PREDICTION
  Prediction predict_io(uint16_t sqid, const Sqe& sqe, const std::function<uint64_t(uint64_t)>& read64) const;
  Prediction predict_admin(const Sqe& sqe, const std::function<uint64_t(uint64_t)>& read64) const;
  // Get Log Page length from NUMDL and NUMDU.
  static uint64_t log_page_bytes(const Sqe& sqe) {
    return (uint64_t((sqe.dw(10) >> 16) | ((sqe.dw(11) & 0xffff) << 16)) + 1) * 4;
  }

  // QUEUES
  struct SqState {
    bool exists = false;
    uint64_t base = 0;
    uint32_t size = 0;  // entries
    uint16_t cqid = 0;
    uint32_t tail = 0;          // doorbelled
    uint32_t reported_head = 0;
    std::vector<uint8_t> entry;  // 0 free, 1 posted, 2 fetching, 3 fetched
    std::vector<uint32_t> owner;  // command key last submitted at each entry
    std::vector<uint64_t> returned;  // cycle of the last R beat of each arrived entry
  };
  // Entry after the last one that has arrived, with every entry before it arrived as well
  uint32_t sq_fetch_head(uint16_t sqid) const;
  struct CqState {
    bool exists = false;
    uint64_t base = 0;
    uint32_t size = 0;
    bool ien = false;
    uint32_t vector = 0;
    uint32_t tail = 0;           // next index the controller must write
    bool phase = true;
    uint32_t host_head = 0;      // last head doorbell
  };
  std::map<uint16_t, SqState> sqs;
  std::map<uint16_t, CqState> cqs;
  // Last cycle in which a drain of the function was asked for or running, updated by the environment. The lower
  // bound on the SQ head is not checked for a command completed within 3 cycles of it.
  uint64_t last_drain_cycle = 0;

  void create_sq(uint16_t qid, uint64_t base, uint32_t size, uint16_t cqid);
  void create_cq(uint16_t qid, uint64_t base, uint32_t size, bool ien, uint32_t vector);
  void clear_queues();

  // DELETION
  // Delete I/O SQ rung: commands of the SQ not yet completed by the FTL may now end aborted.
  void delete_sq_rung(uint16_t qid);
  // Abort-SQ request seen at the FTL: commands of the SQ the FTL has not completed must end aborted.
  void delete_sq_abort_seen(uint16_t qid);
  // The Delete's own CQE: every command rung before the Delete must be done. Later ones are dropped.
  void delete_sq_done(uint16_t qid);
  void delete_cq_done(uint16_t qid);
  std::set<uint16_t> deleting;

  void sq_doorbell(uint16_t qid, uint32_t new_tail);
  void cq_doorbell(uint16_t qid, uint32_t new_head);
  // SQE fetch observed on the host bus. Returns false if it read an entry that was not posted.
  bool sqe_read_request(uint64_t addr, uint64_t end);
  // R beat of an SQE read that started at `addr` and has now delivered every byte below `end`. Each entry of the
  // read whose bytes are all in has arrived in this cycle.
  void sqe_read_done(uint64_t addr, uint64_t end);
  // Which queue ring holds an address.
  int sq_of(uint64_t addr) const;
  int cq_of(uint64_t addr) const;

  // COMMANDS
  struct Command {
    uint32_t fn = 0;
    uint16_t sqid = 0;                // local
    uint16_t cid = 0;
    uint32_t sq_index = 0;
    Sqe sqe;
    Prediction pred;
    std::vector<uint8_t> write_data;  // host data at submission, in command order
    bool host_error = false;          // injected host error on its data or list
    bool ftl_seen = false;
    uint32_t slot = 0;
    std::optional<Status> ftl_status;
    std::optional<Status> firmware_status;
    uint32_t firmware_dw0 = 0;
    bool head_passed = false;         // a reported SQ head has moved past its entry
    uint64_t sqe_returned = 0;        // last R beat of the read of its own entry
    uint64_t ftl_completed = 0;       // FTL completion handshake
    bool before_delete = false;       // rung before a Delete I/O SQ of its SQ, so it must complete before it
    bool abort_sq = false;            // completes with SQ deletion status
    bool abort_requested = false;     // may complete with Abort Requested
    std::optional<Status> forced;     // status the test has made certain, ahead of every other
    std::vector<Status> also_legal;   // statuses a race makes legal besides the expected one
    std::vector<uint32_t> dw0_legal;  // empty: DW0 exactly as predicted
    uint32_t salt = 0;
    std::vector<uint64_t> pages;      // host pages the test gave the command
  };
  std::map<uint32_t, Command> commands;  // key sqid << 16 | cid
  static uint32_t key(uint16_t sqid, uint16_t cid) { return (uint32_t(sqid) << 16) | cid; }
  Command* find(uint16_t sqid, uint16_t cid);
  Command& submit(uint16_t sqid, uint32_t sq_index, const Sqe& sqe, const std::function<uint64_t(uint64_t)>& read64);

  // Status that the CQE must carry.
  Status expected_status(const Command& cmd) const;

  // Checks a CQE written at ring index `index` of CQ `cqid` whose AW was taken in cycle `aw_cycle`. Returns the
  // command, or nullptr.
  Command* check_cqe(uint16_t cqid, uint32_t index, const Cqe& cqe, uint64_t aw_cycle = kNow);
  void retire(const Command& cmd);

  // INTERRUPTS
  struct Vector {
    bool masked = false;
    uint64_t mask_cycle = 0;     // when the last mask write was answered
    uint64_t address = 0;
    uint32_t data = 0;
    uint64_t cqes = 0;           // CQEs posted on a CQ with this vector
    uint64_t messages = 0;
    uint64_t since_message = 0;  // CQEs posted after the last message
    bool released = false;       // unmasked after the last message, so a PBA release may follow
    uint64_t last_cqe_cycle = 0;
    uint64_t last_message_cycle = 0;
    bool programmed = false;
  };
  std::vector<Vector> vectors;
  bool function_mask = false;
  bool posting_stopped = false;  // SHST reads 10b: an unmask sends nothing
  uint64_t function_mask_cycle = 0;
  uint32_t mask_slack = 48;      // cycles a message may trail a mask write
  // Every message must have a CQE or an unmask of its vector since the previous message. Otherwise
  // a message needs only as many CQEs as messages so far, because a fire merges only into a granted message.
  bool strict_merge = false;
  // `written` is the cycle the write's AW valid rose and `stalls` the host model's write stall count then.
  void cqe_posted_on(uint16_t cqid, uint64_t cycle, uint64_t written = kNow, uint64_t stalls = 0);
  void set_mask(uint32_t vector, bool masked, uint64_t cycle);
  void set_function_mask(bool masked, uint64_t cycle);
  void msix_message(uint64_t addr, uint32_t data, uint64_t cycle, uint64_t written = kNow, uint64_t stalls = 0);
  static const uint64_t kNow = ~0ull;
  int vector_of_address(uint64_t addr) const;
  // A message is owed while a CQE posted after the last message has none.
  bool owed(uint32_t vector) const;

  // COALESCING
  // A vector aggregates while coalescing is on, it is not vector 0 and its CD bit is clear.
  bool aggregated(uint32_t vector) const;
  uint32_t coal_latency = 64;    // cycles a due message may take to leave
  uint32_t coal_write_lag = 64;  // cycles from a message's AW to its last W beat
  struct Coalescing {
    uint32_t count = 0;          // CQEs counted since the last message, fire or pend
    uint64_t first = 0;          // AW of the first of them
    uint64_t first_stalls = 0;
    bool queued = false;         // a message is due, so CQEs are covered by it
    uint64_t earliest = 0, latest = 0, queued_stalls = 0;
    bool pended = false;         // fired while masked, PBA bit set
    uint64_t pends = 0;          // fires while masked
    uint64_t covered = 0;        // CQEs written while a message was queued
    uint64_t threshold_fires = 0;
    uint64_t timer_messages = 0;
    uint64_t messages = 0;       // messages accounted for
  };
  std::vector<Coalescing> coalescing;
  uint64_t host_write_stalls = 0;  // updated by the environment every cycle
  // Last cycle the timer message of vector v may leave, and whether the timer is running.
  uint64_t coal_timer_limit(const Coalescing& c) const;
  bool coal_timer_running(uint32_t vector) const;
  void coalesce_advance(uint64_t cycle);
  void coalesce_flush(uint64_t cycle, uint64_t window);  // normal shutdown
  void coalesce_clear();

  // ARBITRATION
  // Share of each class (urgent, high, medium, low) among the grants, given the backlogged SQs per class,
  // and the deviation allowed over any window with a burst of one command.
  WrrPlan wrr_plan(const std::array<int, 4>& sqs_per_class) const;

  // CONTROLLER STATE
  // CSTS.RDY, CSTS.SHST and FW_STATUS[3] after each event of the enable, drain and shutdown rules. The test
  // names the events it has seen, and the state is compared once the ports have settled.
  struct Controller {
    bool enable = false;       // CC.EN
    uint32_t shn = 0;          // CC.SHN
    bool ready = false;        // CSTS.RDY
    uint32_t shst = 0;         // CSTS.SHST
    bool flush_wait = false;   // FW_STATUS[3]
    bool draining = false;     // drain of a CC.EN clear
    bool abrupt = false;       // abrupt shutdown drain of a ready controller
    bool abrupt_disable = false;  // CC.EN cleared during that drain
    bool held = false;         // a shutdown request waits for the controller to be ready or disabled
  };
  Controller ctl;
  void cc_written(uint32_t cc);  // W handshake of a CC write
  void enable_acknowledged();    // FW_CTRL[0] answered: CSTS.RDY rises
  void flush_acknowledged();     // FW_CTRL[2] answered, with no command outstanding
  void drain_ended();            // a CC.EN clear drain or an abrupt shutdown drain is over
  void controller_reset();       // rst_n or FLR

  // STATS
  uint64_t cqes = 0;

 private:
  void coalesce_fire(uint32_t vector, uint64_t earliest, uint64_t latest, uint64_t stalls);
  void shutdown_request(uint32_t shn);
  bool sgl_map(const Sqe& sqe, uint64_t length, DataDir dir, const std::function<uint64_t(uint64_t)>& read64,
               Prediction& pred) const;
  bool prp_map(uint64_t prp1, uint64_t prp2, uint64_t length, const std::function<uint64_t(uint64_t)>& read64,
               Prediction& pred) const;
};

}  // namespace sx
