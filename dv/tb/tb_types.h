#pragma once

#include <array>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <functional>
#include <random>
#include <string>
#include <vector>

namespace sx {

constexpr int kMaxBeatBytes = 32;
constexpr uint64_t kPage = 4096;
constexpr int kMaxFunctions = 8;

using Beat = std::array<uint8_t, kMaxBeatBytes>;

// BUILD SHAPE
struct BuildInfo {
  int beat_bytes = 32;
  int io_queues = 64;
  int slots = 256;
  int vectors = 65;        // vectors of the PF after reset
  int vector_pool = 72;    // MSI-X vectors of the build, shared by the functions
  int functions = 8;       // PF and VFs
  int namespaces = 4;
  uint32_t mdts_bytes = 262144;
  int queue_entries = 4096;
  bool sgl = true;
  bool hmb = true;
};

// PIN VIEW OF THE TOP
struct AxiAx {
  uint32_t id = 0;
  uint64_t addr = 0;
  uint32_t len = 0;
  uint32_t size = 0;
  uint32_t burst = 1;
  uint32_t user = 0;  // function
};

struct AxiW {
  Beat data{};
  uint32_t strb = 0;
  bool last = false;
};

struct AxiB {
  uint32_t id = 0;
  uint32_t resp = 0;
};

struct AxiR {
  uint32_t id = 0;
  Beat data{};
  uint32_t resp = 0;
  bool last = false;
};

// One AXI4 port, named from the master side.
struct AxiPort {
  bool aw_valid = false, aw_ready = false;
  AxiAx aw;
  bool w_valid = false, w_ready = false;
  AxiW w;
  bool b_valid = false, b_ready = false;
  AxiB b;
  bool ar_valid = false, ar_ready = false;
  AxiAx ar;
  bool r_valid = false, r_ready = false;
  AxiR r;
};

struct LitePort {
  bool aw_valid = false, aw_ready = false;
  uint32_t aw_addr = 0;
  bool w_valid = false, w_ready = false;
  uint32_t w_data = 0;
  uint32_t w_strb = 0;
  bool b_valid = false, b_ready = false;
  uint32_t b_resp = 0;
  bool ar_valid = false, ar_ready = false;
  uint32_t ar_addr = 0;
  bool r_valid = false, r_ready = false;
  uint32_t r_data = 0;
  uint32_t r_resp = 0;
};

enum FtlKind : uint32_t { kFtlCmd = 0, kFtlAbortCmd = 1, kFtlAbortSq = 2, kFtlAbortAll = 3 };

struct FtlCmd {
  uint32_t kind = 0;
  uint32_t fn = 0;
  bool all_fn = false;  // abort-all of every function
  uint32_t slot = 0;
  uint32_t sqid = 0;
  uint32_t cid = 0;
  uint32_t opcode = 0;
  uint32_t ns = 0;
  uint64_t slba = 0;
  uint32_t nlb = 0;
  uint32_t attr = 0;
};

struct FtlXfer {
  uint32_t tag = 0;
  uint32_t slot = 0;
  bool to_host = false;
  bool hmb = false;
  uint32_t sram_addr = 0;
  uint64_t offset = 0;
  uint32_t length = 0;
  uint32_t total = 0;
};

enum XferStatus : uint32_t { kXferOk = 0, kXferHostErr = 1, kXferPtrErr = 2, kXferAborted = 3, kXferProtocol = 4 };

struct FtlDone {
  uint32_t tag = 0;
  uint32_t slot = 0;
  uint32_t status = 0;
};

// Status as the 15 bits of CQE DW3[31:17]: {dnr, more, crd, sct, sc}.
struct Status {
  uint32_t sct = 0;
  uint32_t sc = 0;
  bool dnr = false;
  uint32_t pack() const { return (dnr ? 1u << 14 : 0) | ((sct & 7) << 8) | (sc & 0xff); }
  static Status unpack(uint32_t v) { return Status{(v >> 8) & 7, v & 0xff, ((v >> 14) & 1) != 0}; }
  bool ok() const { return sct == 0 && sc == 0; }
  bool same_code(const Status& o) const { return sct == o.sct && sc == o.sc; }
};

struct FtlCpl {
  uint32_t kind = 0;  // 0 slot, 1 abort answer
  uint32_t slot = 0;
  Status status;
  bool found = false;
};

// One bit per function, bit 0 the PF. MPS and MRRS are the PF's.
struct PciePins {
  uint32_t bus_master_en = 0xff;
  uint32_t msix_en = 0xff;
  uint32_t msix_fmask = 0;
  uint32_t mps = 0;   // 128 << mps
  uint32_t mrrs = 2;  // 128 << mrrs
  uint32_t flr_req = 0;
  bool bme(uint32_t fn) const { return (bus_master_en >> fn) & 1; }
};

struct Pins {
  bool rst_n = false;
  AxiPort bar;   // testbench is master
  AxiPort host;  // design is master
  AxiPort sram;  // design is master
  LitePort fw;   // testbench is master
  bool fw_irq = false;
  PciePins pcie;
  uint32_t flr_done = 0;  // one bit per function

  bool cmd_valid = false, cmd_ready = false;
  FtlCmd cmd;
  bool xfer_valid = false, xfer_ready = false;
  FtlXfer xfer;
  bool done_valid = false, done_ready = false;
  FtlDone done;
  bool cpl_valid = false, cpl_ready = false;
  FtlCpl cpl;
};

// RANDOM
class Rng {
 public:
  explicit Rng(uint64_t seed = 1) : gen_(seed) {}
  void seed(uint64_t s) { gen_.seed(s); }
  uint64_t next() { return gen_(); }
  // Uniform in [lo, hi].
  uint64_t range(uint64_t lo, uint64_t hi) {
    if (hi <= lo) return lo;
    return lo + gen_() % (hi - lo + 1);
  }
  bool chance(double p) { return p > 0 && std::uniform_real_distribution<double>(0, 1)(gen_) < p; }

 private:
  std::mt19937_64 gen_;
};

// ERRORS
class Report {
 public:
  static Report& get() {
    static Report report;
    return report;
  }
  uint64_t cycle = 0;
  int errors = 0;
  int max_print = 40;
  void error(const char* fmt, ...) __attribute__((format(printf, 2, 3)));
  void info(const char* fmt, ...) __attribute__((format(printf, 2, 3)));
  bool verbose = false;
  bool quiet = false;  // count errors without printing them
};

#define TB_ERROR(...) ::sx::Report::get().error(__VA_ARGS__)
#define TB_INFO(...) ::sx::Report::get().info(__VA_ARGS__)

inline uint64_t get_le(const uint8_t* p, int bytes) {
  uint64_t v = 0;
  for (int i = bytes - 1; i >= 0; --i) v = (v << 8) | p[i];
  return v;
}

inline void put_le(uint8_t* p, uint64_t v, int bytes) {
  for (int i = 0; i < bytes; ++i) p[i] = uint8_t(v >> (8 * i));
}

// Per-LBA data pattern that the FTL model places in data SRAM for reads.
inline uint8_t lba_pattern(uint32_t ns, uint64_t lba, uint32_t byte, uint32_t salt) {
  uint64_t x = (lba * 0x9E3779B97F4A7C15ull) ^ (uint64_t(ns) << 56) ^ (uint64_t(byte) * 0xBF58476D1CE4E5B9ull) ^ salt;
  x ^= x >> 29;
  x *= 0x94D049BB133111EBull;
  x ^= x >> 32;
  return uint8_t(x);
}

}  // namespace sx
