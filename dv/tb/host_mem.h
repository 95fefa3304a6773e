#pragma once

#include <deque>
#include <map>
#include <memory>
#include <unordered_map>

#include "tb_types.h"

namespace sx {

enum Access : uint32_t { kAccessRead = 1, kAccessWrite = 2 };

// Host read ID classes
inline bool is_data_id(uint32_t id) { return id < 32; }
inline bool is_sqe_id(uint32_t id) { return id >= 32 && id < 48; }
inline bool is_list_id(uint32_t id) { return id >= 48 && id < 52; }
inline bool is_hmb_id(uint32_t id) { return id == 52 || id == 53; }

// Bytes of one host write burst, in address order, as applied.
struct WriteBurst {
  uint64_t addr = 0;           // first strobed byte
  uint64_t awaddr = 0;
  uint32_t awlen = 0, awsize = 0;
  std::vector<uint64_t> addrs;
  std::vector<uint8_t> bytes;
  uint64_t issue_cycle = 0;    // AW handshake
  uint64_t raise_cycle = 0;    // AW valid rose
  uint64_t stalls = 0;         // write_stalls when AW valid rose
  uint32_t user = 0;           // function in AWUSER
};

struct ReadBurst {
  uint32_t id = 0;
  uint32_t user = 0;
  uint64_t addr = 0;
  uint64_t end = 0;  // one past the last byte delivered
  bool last = false;
};

struct HostMemConfig {
  uint32_t read_latency_min = 300;
  uint32_t read_latency_max = 600;
  uint32_t write_latency_min = 20;
  uint32_t write_latency_max = 80;
  double ar_ready = 0.8;      // 0 holds ARREADY low; a test sets this rather than the pin, which the model drives
  double aw_ready = 0.8;
  double w_ready = 0.85;
  double r_gap = 0.05;        // chance of an idle R cycle with data waiting
  bool interleave = true;     // beats of different IDs interleaved
  double switch_chance = 0.4; // chance of changing ID between beats
  bool read_beat_slack = true;   // SQE and list reads: a beat may cover bytes next to the region. Never data reads.
};

// Sparse host memory behind the design's host AXI4 master, with the byte
// permissions that the driver grants per command and per queue.
class HostMem {
 public:
  HostMem(const BuildInfo& build, Rng& rng);

  HostMemConfig config;

  // BACKDOOR
  uint8_t read8(uint64_t addr) const;
  void write8(uint64_t addr, uint8_t value);
  void read(uint64_t addr, uint8_t* out, uint64_t length) const;
  void write(uint64_t addr, const uint8_t* in, uint64_t length);
  uint32_t read32(uint64_t addr) const;
  void write32(uint64_t addr, uint32_t value);
  uint64_t read64(uint64_t addr) const;
  void write64(uint64_t addr, uint64_t value);

  // PERMISSIONS
  // Each granted byte also records the functions it serves, and an access under any other function fails.
  void grant(uint64_t addr, uint64_t length, uint32_t access, uint32_t fn = 0);
  void revoke(uint64_t addr, uint64_t length, uint32_t access);
  bool allowed(uint64_t addr, uint32_t access) const;
  uint32_t functions_of(uint64_t addr, uint32_t access) const;  // bit mask
  void revoke_all();
  void revoke_function(uint32_t fn);  // every grant that serves only this function
  void forget_page(uint64_t addr);  // drops the page's bytes and permissions, so long runs stay small

  bool enabled = false;       // PF. false: any new host request is an error
  // A request raised before bus master enable fell may still be taken, because AXI holds its valid.
  uint64_t bme_fall_cycle = 0;  // PF
  // The same for each VF. The PF's are the fields above.
  struct Gate {
    bool enabled = false;
    std::string reason = "controller disabled";
    uint64_t bme_fall_cycle = 0;
  };
  std::array<Gate, kMaxFunctions> gates;
  bool gate_open(uint32_t fn) const { return fn == 0 ? enabled : gates[fn].enabled; }
  void open_gate(uint32_t fn);
  void close_gate(uint32_t fn, const std::string& reason);
  uint64_t bme_fall(uint32_t fn) const { return fn == 0 ? bme_fall_cycle : gates[fn].bme_fall_cycle; }
  void bme_fell(uint32_t fn, uint64_t cycle);
  uint64_t function_errors = 0;  // accesses under a function the region does not serve
  uint64_t ar_raised = 0, aw_raised = 0;  // cycle the valid of the request being taken rose
  uint64_t write_stalls = 0;  // cycles with AW or W valid held off by this model
  std::string disabled_reason = "controller disabled";

  // HOOKS
  std::function<void(const WriteBurst&)> on_write;                     // after the last beat is applied
  std::function<void(const ReadBurst&)> on_read_done;                  // after the last beat is sent
  std::function<void(const ReadBurst&)> on_read_beat;                  // after every beat, end is the beat's end
  std::function<uint32_t(const AxiAx&)> read_resp_hook;                // RRESP for a burst
  std::function<uint64_t(const AxiAx&, uint64_t latency)> read_latency_hook;  // cycles until the first beat
  // Cycles from the handshake of beat - 1 until the given beat may be sent. Later reads of the ID wait behind it.
  std::function<uint64_t(const AxiAx&, uint32_t beat)> read_beat_hold;
  std::function<uint32_t(const AxiAx&, uint64_t burst_number)> write_resp_hook;

  // WRITES AFTER A CQE
  // Host writes are applied in issue order, so a write applied after a CQE was issued after it. Once a command's
  // CQE is applied, its data bytes that no live command may write are closed, and a later write to one of them
  // fails, naming the command and whether an MSI-X message of the CQE's vector came in between. A write grant of
  // the bytes to a new command opens them again.
  void close(uint64_t addr, uint64_t length, const std::string& owner, int vector);  // vector -1 for none
  void message_written(int vector);
  uint64_t closed_writes = 0;

  // CYCLE
  void drive(Pins& pins);
  void observe(const Pins& pins, uint64_t cycle);
  void reset();

  bool idle() const;
  uint64_t reads_outstanding() const;

  // STATS
  uint64_t read_bursts = 0, write_bursts = 0, read_bytes = 0, write_bytes = 0;
  uint64_t max_reads_in_flight = 0;

 private:
  struct PageData {
    std::array<uint8_t, kPage> bytes{};
  };
  struct PagePerm {
    std::array<uint16_t, kPage> readers{};
    std::array<uint16_t, kPage> writers{};
    std::array<uint8_t, kPage> reader_fns{};
    std::array<uint8_t, kPage> writer_fns{};
  };
  struct ReadJob {
    AxiAx ax;
    uint64_t ready_cycle = 0;
    uint32_t beat = 0;
    uint32_t resp = 0;
    uint64_t start = 0;
    uint64_t end = 0;
  };
  struct WriteJob {
    AxiAx ax;
    uint32_t beat = 0;
    WriteBurst burst;
    uint64_t number = 0;
    bool closed_reported = false;
    bool function_reported = false;
  };
  struct Closure {
    std::string owner;
    int vector = -1;
    uint64_t messages = 0;  // messages of the vector written before the CQE
  };
  struct ClosedRange {
    uint32_t low = 0, high = 0;  // bytes in the page
    size_t closure = 0;
  };
  void reopen(uint64_t addr, uint64_t length);
  const Closure* closed_by(uint64_t addr) const;

  struct BJob {
    uint32_t id = 0;
    uint32_t resp = 0;
    uint64_t ready_cycle = 0;
  };

  void check_request(const AxiAx& ax, bool is_write);
  uint64_t burst_end(const AxiAx& ax) const;
  int pick_read(uint64_t cycle);

  const BuildInfo& build_;
  Rng& rng_;
  std::unordered_map<uint64_t, std::unique_ptr<PageData>> pages_;
  std::unordered_map<uint64_t, std::unique_ptr<PagePerm>> perms_;

  std::map<uint32_t, std::deque<ReadJob>> reads_;  // per ID, in order
  int current_read_id_ = -1;
  bool r_holding_ = false;
  bool aw_stalled_ = false;
  uint64_t aw_stall_mark_ = 0;
  AxiR r_beat_;
  uint32_t r_job_id_ = 0;

  std::deque<WriteJob> writes_;  // accepted AW, data not complete
  std::deque<AxiW> early_w_;      // W beats ahead of their AW
  std::deque<BJob> bresps_;
  std::unordered_map<uint64_t, std::vector<ClosedRange>> closed_;  // by page
  std::vector<Closure> closures_;
  std::map<int, uint64_t> messages_;
  uint64_t write_number_ = 0;

  bool ar_ready_ = false, aw_ready_ = false, w_ready_ = false, b_driven_ = false;
  uint64_t cycle_ = 0;
  uint64_t rready_low_reports_ = 0;
};

}  // namespace sx
