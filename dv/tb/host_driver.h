#pragma once

#include <deque>
#include <memory>
#include <vector>
#include <map>
#include <set>

#include "host_mem.h"
#include "ref_model.h"

namespace sx {

// BAR0 MAP
namespace bar {
constexpr uint32_t kCap = 0x00, kVs = 0x08, kIntms = 0x0C, kIntmc = 0x10, kCc = 0x14, kCsts = 0x1C, kAqa = 0x24,
                   kAsq = 0x28, kAcq = 0x30, kDoorbell = 0x1000, kMsixTable = 0x4000, kMsixPba = 0x6000;
}

// AXI4 master on BAR0. Writes are pipelined; a read waits for every earlier write response.
class BarMaster {
 public:
  explicit BarMaster(Rng& rng) : rng_(rng) {}

  struct Op {
    bool write = false;
    uint32_t addr = 0;
    uint64_t data = 0;
    uint32_t bytes = 4;
    uint64_t not_before = 0;
    std::function<void(uint64_t data, uint32_t resp, uint64_t cycle)> done;
    std::function<void(uint64_t cycle)> accepted;  // write data handshake
    uint32_t strb = 0;            // byte strobes of the 8-byte beat, 0 for every byte of the access
    uint32_t beats = 1;           // 64-bit beats of a burst
    uint32_t burst = 1;           // AxBURST, 2 is WRAP
    std::vector<uint64_t> data_beats;  // write data of a burst, read data of a burst when done
    uint32_t fn = 0;              // AxUSER
  };

  // Function that accesses queued from now on carry in AxUSER
  uint32_t user = 0;
  struct Scope {
    Scope(BarMaster& bar, uint32_t fn) : bar_(bar), saved_(bar.user) { bar.user = fn; }
    ~Scope() { bar_.user = saved_; }
    BarMaster& bar_;
    uint32_t saved_;
  };

  void write32(uint32_t addr, uint32_t value, std::function<void(uint64_t, uint32_t, uint64_t)> done = nullptr,
               uint64_t not_before = 0);
  void write64(uint32_t addr, uint64_t value, std::function<void(uint64_t, uint32_t, uint64_t)> done = nullptr);
  void write32_accepted(uint32_t addr, uint32_t value, std::function<void(uint64_t)> accepted);
  void read32(uint32_t addr, std::function<void(uint64_t, uint32_t, uint64_t)> done);
  // The last CC write of each function cleared EN or asked for an abrupt shutdown
  std::array<bool, kMaxFunctions> fn_drain_asked{};
  void read64(uint32_t addr, std::function<void(uint64_t, uint32_t, uint64_t)> done);
  // Bursts of 64-bit beats, and a write with its own strobes
  void write_burst(uint32_t addr, const std::vector<uint64_t>& beats, uint32_t burst,
                   std::function<void(uint32_t resp)> done);
  void read_burst(uint32_t addr, uint32_t beats, uint32_t burst,
                  std::function<void(const std::vector<uint64_t>&, uint32_t resp)> done);
  void write_strobed(uint32_t addr, uint64_t value, uint32_t strb, std::function<void(uint32_t resp)> done);
  void accept_last(std::function<void(uint64_t)> accepted);  // W handshake hook of the last queued write

  void drive(Pins& pins);
  void observe(const Pins& pins, uint64_t cycle);
  void reset();
  bool idle() const { return queue_.empty() && writes_open_.empty() && reads_open_.empty() && writes_.empty(); }
  size_t queued() const { return queue_.size(); }  // accesses not yet started

  double b_ready = 1.0;
  bool allow_64bit = false;  // split 64-bit registers into two 32-bit writes
  bool pipeline_writes = false;  // the next write's AW may go out while a write still sends its W
  uint32_t reads_in_flight = 1;  // reads whose AR may be taken before the first of them has its R

 private:
  Rng& rng_;
  std::deque<Op> queue_;
  struct Issue {
    Op op;
    bool aw_done = false;
    bool w_done = false;
  };
  std::deque<Issue> writes_;    // AW or W still to be sent
  Issue* aw_driven_ = nullptr;  // writes on the AW and W channels this cycle
  Issue* w_driven_ = nullptr;
  std::deque<Op> writes_open_;  // waiting for B
  std::deque<Op> reads_open_;  // AR taken, last R beat not yet, in order on the one ID
  bool ar_pending_ = false;
  uint32_t w_beat_ = 0;
  std::vector<uint64_t> r_beats_;
  Op issuing_;
  bool b_ready_ = true;
  uint64_t cycle_ = 0;
};

// NVMe host driver: queues in host memory, doorbells, CQE consumption.
class HostDriver {
 public:
  HostDriver(const BuildInfo& build, Rng& rng, HostMem& mem, RefModel& ref, BarMaster& bar, uint32_t fn = 0);

  const uint32_t fn;  // function whose controller this drives

  struct Sq {
    uint16_t qid = 0;
    uint64_t base = 0;
    uint32_t size = 0;
    uint32_t tail = 0;       // written, maybe not doorbelled
    uint32_t rung = 0;       // last doorbell value
    uint32_t head = 0;       // from CQEs
    uint16_t cqid = 0;
    uint16_t next_cid = 0;
  };
  struct Cq {
    uint16_t qid = 0;
    uint64_t base = 0;
    uint32_t size = 0;
    uint32_t head = 0;
    bool phase = true;
    uint32_t vector = 0;
    bool ien = true;
    bool consume = true;        // driver drains it
    uint32_t doorbell_batch = 1;
    uint32_t unrung = 0;
    bool paired = false;        // head written only by ring_pair, with the SQ tail of the same queue number
  };
  std::map<uint16_t, Sq> sqs;
  std::map<uint16_t, Cq> cqs;
  uint32_t dstrd = 0;  // doorbell stride 4 << dstrd
  uint32_t sq_doorbell_addr(uint16_t qid) const { return bar::kDoorbell + (2u * qid) * (4u << dstrd); }
  uint32_t cq_doorbell_addr(uint16_t qid) const { return bar::kDoorbell + (2u * qid + 1) * (4u << dstrd); }

  struct Completion {
    Cqe cqe;
    uint16_t cqid = 0;
    uint64_t cycle = 0;
  };
  std::map<uint32_t, Completion> done;  // by sqid << 16 | cid, until taken
  uint64_t consumed = 0;

  // MEMORY
  uint64_t alloc_pages(uint32_t count);  // contiguous pages
  void free_pages(uint64_t addr, uint32_t count);

  // QUEUES
  void setup_admin(uint32_t sq_size, uint32_t cq_size);
  void add_sq(uint16_t qid, uint64_t base, uint32_t size, uint16_t cqid);
  void add_cq(uint16_t qid, uint64_t base, uint32_t size, uint32_t vector, bool ien);
  uint32_t sq_space(uint16_t qid) const;
  uint16_t next_cid(uint16_t qid);

  // Writes an SQE at the tail. The doorbell follows with ring().
  RefModel::Command& post(uint16_t qid, Sqe sqe);
  void ring(uint16_t qid, uint64_t not_before = 0);
  // SQ qid tail and CQ qid head in one 64-bit beat, DSTRD 0 only
  void ring_pair(uint16_t qid);
  void cq_doorbell(uint16_t qid, uint32_t value, std::function<void(uint64_t)> accepted = nullptr);

  // DATA BUFFERS
  struct Buffer {
    uint64_t prp1 = 0, prp2 = 0;
    std::vector<uint64_t> pages;  // data pages, then list pages
  };
  // PRP1 offset must be dword aligned; chain forces a list page change at the given entry.
  Buffer make_prp(uint64_t length, uint32_t prp1_offset, uint32_t list_offset = 0);

  // SGL
  struct SglLayout {
    SglDescriptor sgl1;                                // data block, bit bucket or a pointer to segments[0]
    std::vector<std::vector<SglDescriptor>> segments;  // a pointer inside segments[k] leads to segments[k + 1]
    bool cross_page = false;                           // each segment of two or more entries straddles a page end
    bool byte_aligned = true;                          // data blocks at any byte, else dword aligned
  };
  struct SglBuffer {
    SglDescriptor sgl1;
    std::vector<uint64_t> pages;
  };
  // Places the segments, and the data blocks whose address is zero, in fresh pages with random data. A pointer
  // with address zero gets its segment's address, and with length zero as well, the segment's length.
  SglBuffer make_sgl(SglLayout layout);

  // MSI-X
  void program_vector(uint32_t vector, bool masked);
  void mask_vector(uint32_t vector, bool masked, uint64_t not_before = 0);

  void poll(uint64_t cycle);

 private:
  const BuildInfo& build_;
  Rng& rng_;
  HostMem& mem_;
  RefModel& ref_;
  BarMaster& bar_;
  std::shared_ptr<std::set<uint64_t>> used_pages_;

 public:
  // Drivers of one host share their page allocator.
  void share_pages(const HostDriver& other) { used_pages_ = other.used_pages_; }
};

Sqe make_io(uint8_t opcode, uint16_t cid, uint32_t nsid, uint64_t slba, uint32_t nlb, uint64_t prp1, uint64_t prp2);
// PSDT 01b and SGL1 in DPTR.
void set_sgl(Sqe& sqe, const SglDescriptor& sgl1);
Sqe make_admin(uint8_t opcode, uint16_t cid, uint32_t cdw10, uint32_t cdw11, uint64_t prp1 = 0, uint64_t prp2 = 0);

}  // namespace sx
