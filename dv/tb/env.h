#pragma once

#include <deque>
#include <map>
#include <memory>

#include "fw_model.h"
#include "ftl_model.h"
#include "host_driver.h"
#include "host_mem.h"
#include "ref_model.h"

class Vtb_top;
class VerilatedContext;
class VerilatedFstC;

namespace sx {

class Env;

// One function's controller as the host sees it. Its BAR0 accesses carry the function in AxUSER, and its queues,
// vectors and commands use its local numbers. Function 0 is the PF, and the Env helpers of the same names act on it.
class Controller {
 public:
  Controller(Env& env, uint32_t fn, RefModel* pf);

  Env& env;
  const uint32_t fn;
  std::unique_ptr<RefModel> ref;
  std::unique_ptr<HostDriver> driver;

  // ENABLE AND RESET
  bool enable(uint32_t admin_sq = 32, uint32_t admin_cq = 32, uint32_t shn = 0);
  void start_enable(uint32_t admin_sq = 32, uint32_t admin_cq = 32, uint32_t shn = 0);
  bool wait_ready();
  void write_cc(uint32_t cc, std::function<void(uint64_t)> accepted = nullptr);
  bool disable();
  // Raises flr_req, waits for flr_done_o and lowers the request again. The function's queues and commands go.
  bool flr(uint64_t limit = 200000);
  // A drain of this function has ended and no host request of it may follow.
  void drained(const std::string& reason);
  // The models drop the function's queues, commands, grants and admin entries, as its drain or FLR clears
  // them in the block. After an FLR its vectors are masked and cleared as well. Returns the admin commands
  // firmware still held.
  size_t forget(const std::string& reason, bool flr = false);

  // PCIE FUNCTION STATE
  void set_bus_master(bool on);
  void set_msix_enable(bool on);
  void set_function_mask(bool on);
  bool flr_done() const;

  // BAR0 OF THIS FUNCTION
  uint32_t bar_read32(uint32_t addr);
  void bar_write32(uint32_t addr, uint32_t value);  // waits for the response

  // QUEUES AND COMMANDS
  bool admin(Sqe sqe, Cqe* out = nullptr, uint64_t limit = 200000);
  bool create_cq(uint16_t qid, uint32_t size, uint32_t vector, bool ien = true, bool program = true);
  bool create_sq(uint16_t qid, uint32_t size, uint16_t cqid, uint32_t prio = 0);
  bool wait_cqe(uint16_t sqid, uint16_t cid, uint64_t limit, Cqe* out = nullptr);
  RefModel::Command& post_rw(uint16_t sqid, uint8_t opcode, uint32_t nsid, uint64_t slba, uint32_t nlb,
                             uint32_t prp1_offset, uint32_t list_offset = 0);
  void queue_deleted(uint8_t opcode, uint16_t qid);
  bool check_interrupts();
  bool idle() const { return ref->commands.empty(); }
};

struct EnvOptions {
  uint64_t seed = 1;
  uint64_t max_cycles = 2'000'000;  // watchdog
  std::string trace;                // FST file, empty for none
  int argc = 0;
  char** argv = nullptr;
};

// One simulation: the design, its models and the checks that join them.
class Env {
 public:
  explicit Env(const EnvOptions& options);
  ~Env();

  EnvOptions options;
  BuildInfo build;
  Rng rng;
  Pins pins;
  uint64_t cycle = 0;

  std::unique_ptr<HostMem> mem;
  std::unique_ptr<BarMaster> bar;
  std::vector<std::unique_ptr<Controller>> controllers;  // one per function, the PF first
  RefModel* ref = nullptr;        // the PF's
  HostDriver* driver = nullptr;   // the PF's
  std::unique_ptr<FtlModel> ftl;
  std::unique_ptr<FwModel> fw;

  // FUNCTIONS
  Controller& pf() { return *controllers[0]; }
  Controller& fn(uint32_t f) { return *controllers.at(f); }
  int functions() const { return int(controllers.size()); }
  // The controller that owns a queue ring or an MSI-X address, or nullptr.
  Controller* sq_owner(uint64_t addr, int* qid = nullptr);
  Controller* cq_owner(uint64_t addr, int* qid = nullptr);
  Controller* vector_owner(uint64_t addr, int* vector = nullptr);
  // Splits the I/O queues and vectors evenly over the first `count` functions (queues and vectors per function;
  // each VF gets the next range after the PF's) with the given namespaces attached, and writes them through the
  // firmware. Every function must be disabled. The rest keep no resources.
  bool split_resources(int count, uint32_t queues, uint32_t vectors, const std::vector<uint32_t>& ns_attach);
  bool setup_functions();  // writes every function's res through the firmware and waits

  // CYCLE
  void step();
  void run(uint64_t cycles);
  // Steps until pred() holds. A timeout is a test failure.
  bool run_until(const std::function<bool()>& pred, uint64_t limit, const char* what);
  void reset(uint32_t cycles = 10);
  // rst_n in the middle of a test: the models drop their state as the design does.
  // in_reset runs once the models are cleared, before rst_n falls, so it can queue requests for the release.
  void hard_reset(uint32_t cycles, const std::function<void()>& in_reset = nullptr);
  bool check_reset_readies = false;  // ready outputs low while rst_n is low

  // HOST SIDE HELPERS
  uint32_t bar_read32(uint32_t addr);
  void bar_write32(uint32_t addr, uint32_t value);  // waits for the response
  void bar_quiet();                                 // waits until every BAR0 access has its response
  bool enable(uint32_t admin_sq = 32, uint32_t admin_cq = 32, uint32_t shn = 0);  // shn goes into CC.SHN
  // The CC write of an enable, queued, and the wait for CSTS.RDY
  void start_enable(uint32_t admin_sq = 32, uint32_t admin_cq = 32, uint32_t shn = 0);
  bool wait_ready();
  // Queues a CC write. The model's controller state takes it at the W handshake.
  void write_cc(uint32_t cc, std::function<void(uint64_t)> accepted = nullptr);
  bool disable();
  // Submits on SQ 0 and waits for the CQE.
  bool admin(Sqe sqe, Cqe* out = nullptr, uint64_t limit = 200000);
  // program writes the vector's table entry and unmasks it first.
  bool create_cq(uint16_t qid, uint32_t size, uint32_t vector, bool ien = true, bool program = true);
  bool create_sq(uint16_t qid, uint32_t size, uint16_t cqid, uint32_t prio = 0);
  // Waits for the CQE of one command and takes it from the driver.
  bool wait_cqe(uint16_t sqid, uint16_t cid, uint64_t limit, Cqe* out = nullptr);
  bool wait_idle(uint64_t limit);  // no command outstanding in the model, host quiet

  // I/O helpers: post a read or write with a fresh buffer. The caller rings.
  RefModel::Command& post_rw(uint16_t sqid, uint8_t opcode, uint32_t nsid, uint64_t slba, uint32_t nlb,
                             uint32_t prp1_offset, uint32_t list_offset = 0);

  // Fails at a quiet point if an unmasked vector owes a message or a PBA bit disagrees with the model.
  bool check_interrupts();

  // Error injection: host error on data writes or reads of one command.
  uint32_t inject_write_error_for = 0;  // key of a command, 0 none
  bool inject_last_burst_only = true;
  enum class ReadFault { kNone, kData, kList, kSqe };
  ReadFault inject_read = ReadFault::kNone;
  uint32_t inject_read_for = 0;         // key of a command for data and list faults
  uint64_t injected_sqe_addr = 0;

  // DRAIN AND DELETION CHECKS
  // From the FTL's abort-all to the end of the drain, no host or SRAM request may be raised anew. drain_cycle is
  // the PF's, and a host request is checked against the abort-all of its own function.
  uint64_t drain_cycle = 0;
  std::array<uint64_t, kMaxFunctions> fn_drain_cycle{};
  uint64_t& drain_cycle_of(uint32_t f) { return f == 0 ? drain_cycle : fn_drain_cycle[f]; }
  // A queue whose Delete has completed: its ring, the driver's and the model's records go.
  void queue_deleted(uint8_t opcode, uint16_t qid);

  // SAME-CYCLE FTL
  // Cycles settled with ftl->same_cycle set, those among them with an answer of status 4 offered, and those with a
  // completion offered beside it.
  uint64_t same_cycle_settled = 0, same_cycle_protocol_answers = 0, same_cycle_protocol_with_cpl = 0;
  uint64_t same_cycle_changes = 0;  // inputs the FTL changed after reading the outputs

  // STATS
  uint64_t data_bytes_checked = 0;
  uint64_t last_cqe_aw_cycle = 0;
  std::function<void(const AxiAx&, uint64_t)> on_host_ar;
  std::function<void(const AxiAx&, uint64_t)> on_host_aw;
  std::function<void(uint16_t cqid, uint32_t index, const Cqe&, uint64_t cycle)> on_cqe;  // PF, after the check
  std::function<void(int vector, uint64_t cycle)> on_msix;                                   // PF
  // Every function, the PF included
  std::function<void(uint32_t fn, uint16_t cqid, uint32_t index, const Cqe&, uint64_t cycle)> on_fn_cqe;
  std::function<void(uint32_t fn, int vector, uint64_t cycle)> on_fn_msix;
  uint64_t function_checks = 0;  // host requests whose function was compared with their owner
  SqeReadIds sqe_ids;
  // Host requests of each function taken and still open: reads until their last R beat, writes until their B
  std::array<uint32_t, kMaxFunctions> reads_open{}, writes_open{};
  uint32_t host_open(uint32_t f) const { return reads_open[f] + writes_open[f]; }
  std::function<void()> on_cycle;  // every cycle out of reset, after the models have seen the handshakes
  std::function<void(Pins&)> on_drive;  // every cycle out of reset, after the models have driven their inputs

 private:
  void to_top();
  void from_top();
  void settle_ftl();
  void reevaluate(const char* input, bool own_xfer, bool own_cpl);
  void on_write(const WriteBurst& burst);
  void check_read_data(RefModel::Command& cmd);
  void track_open();
  uint64_t check_new_request(const char* port, bool valid, bool ready, const AxiAx& ax, uint64_t& since,
                             bool host = true);
  friend class Controller;
  uint64_t host_ar_since_ = 0, host_aw_since_ = 0, sram_ar_since_ = 0, sram_aw_since_ = 0;
  std::map<uint32_t, std::deque<uint32_t>> read_users_;  // by ID, in order
  std::deque<uint32_t> write_users_;                     // one write ID, B in order
  uint32_t flr_done_ = 0;
  uint32_t bme_ = 0xff;
  Pins settled_;  // FTL outputs of the last evaluation in this cycle

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vtb_top> top_;
  std::shared_ptr<VerilatedFstC> tracer_;
};

}  // namespace sx
