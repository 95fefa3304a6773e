#include <algorithm>
#include <cinttypes>
#include <deque>
#include <map>
#include <memory>
#include <set>

#include "tests.h"

namespace sx {
namespace {

constexpr uint32_t kCcIdle = (6u << 16) | (4u << 20);  // IOSQES 6, IOCQES 4
constexpr uint32_t kCcEnable = 1 | kCcIdle;
constexpr uint32_t kShnNormal = 1u << 14;
constexpr uint32_t kShnAbrupt = 2u << 14;

uint32_t shst(uint32_t csts) { return (csts >> 2) & 3; }

// Namespaces attached to each function: the PF all, odd VFs 1, 2 and 4, even VFs 1 and 2
uint32_t attach_of(uint32_t fn) { return fn == 0 ? 0xf : (fn % 2 ? 0xb : 0x3); }

bool need_functions(Env& env, int count) {
  if (env.functions() >= count) return true;
  TB_ERROR("this test needs %d functions, the build has %d", count, env.functions());
  return false;
}

// SETUP
// Queue pairs 1 to `pairs` of one function, CQ q on local vector q modulo its vector count.
bool create_pairs_of(Controller& c, int pairs, uint32_t sq_size, uint32_t cq_size) {
  for (int q = 1; q <= pairs; ++q) {
    uint32_t vector = uint32_t(q) % std::max<uint32_t>(1, c.ref->vec_count());
    if (!c.create_cq(uint16_t(q), cq_size, vector) || !c.create_sq(uint16_t(q), sq_size, uint16_t(q))) {
      TB_ERROR("function %u: queue pair %d not created", c.fn, q);
      return false;
    }
  }
  return true;
}

bool enable_pairs(Controller& c, int pairs, uint32_t sq_size, uint32_t cq_size) {
  if (!c.enable()) {
    TB_ERROR("function %u: CSTS.RDY did not rise", c.fn);
    return false;
  }
  return create_pairs_of(c, pairs, sq_size, cq_size);
}

// Reset, then `count` functions with `queues` I/O queues and `vectors` vectors each, every one enabled with
// `pairs` queue pairs.
bool bring_up(Env& env, int count, uint32_t queues, uint32_t vectors, int pairs, uint32_t sq_size, uint32_t cq_size) {
  if (!need_functions(env, count)) return false;
  env.reset();
  std::vector<uint32_t> attach;
  for (int f = 0; f < count; ++f) attach.push_back(attach_of(uint32_t(f)));
  if (!env.split_resources(count, queues, vectors, attach)) return false;
  for (int f = 0; f < count; ++f)
    if (!enable_pairs(env.fn(uint32_t(f)), pairs, sq_size, cq_size)) return false;
  return true;
}

std::vector<uint16_t> queue_list(int pairs) {
  std::vector<uint16_t> list;
  for (int q = 1; q <= pairs; ++q) list.push_back(uint16_t(q));
  return list;
}

// TRAFFIC
RefModel::Command& flush_on(Controller& c, uint16_t sqid) {
  return c.driver->post(sqid, make_io(op::kFlush, c.driver->next_cid(sqid), 1, 0, 0, 0, 0));
}

uint64_t any_slba(Controller& c, uint32_t nsid, uint32_t nlb) {
  return c.env.rng.range(0, c.ref->shared().ns[nsid - 1].nsze - nlb - 1);
}

RefModel::Command& random_command(Controller& c, uint16_t sqid, uint32_t max_bytes) {
  Rng& rng = c.env.rng;
  if (rng.chance(0.1)) return flush_on(c, sqid);
  uint32_t nsid = rng.chance(0.7) ? 1 : 2;
  uint32_t lba_bytes = c.ref->shared().ns[nsid - 1].lba_bytes();
  uint32_t nlb = uint32_t(rng.range(1, std::max<uint32_t>(1, max_bytes / lba_bytes))) - 1;
  uint8_t opcode = rng.chance(0.5) ? op::kRead : op::kWrite;
  uint32_t offset = rng.chance(0.5) ? uint32_t(rng.range(0, 1023)) * 4 : 0;
  return c.post_rw(sqid, opcode, nsid, any_slba(c, nsid, nlb), nlb, offset);
}

uint32_t open_on(const Controller& c, uint16_t sqid) {
  uint32_t open = 0;
  for (auto& kv : c.ref->commands) open += kv.second.sqid == sqid;
  return open;
}

uint32_t io_open(const Controller& c) {
  uint32_t open = 0;
  for (auto& kv : c.ref->commands) open += kv.second.sqid != 0;
  return open;
}

// Commands posted and I/O CQEs seen per function. The CQEs of the functions in `strict` must all be successful.
struct Tally {
  std::array<uint64_t, kMaxFunctions> posted{}, cqes{};
  uint32_t strict = 0;

  void hook(Env& env) {
    env.on_fn_cqe = [this](uint32_t fn, uint16_t cqid, uint32_t, const Cqe& cqe, uint64_t) {
      if (!cqid) return;
      cqes[fn]++;
      if (((strict >> fn) & 1) && !cqe.status.ok())
        TB_ERROR("function %u SQ %u CID %u ended with sct %u sc 0x%02x while another function was reset", fn,
                 cqe.sqid, cqe.cid, cqe.status.sct, cqe.status.sc);
    };
  }
  // Every I/O command of the strict functions has exactly one CQE.
  void check() const {
    for (uint32_t f = 0; f < uint32_t(kMaxFunctions); ++f)
      if (((strict >> f) & 1) && cqes[f] != posted[f])
        TB_ERROR("function %u: %" PRIu64 " I/O CQEs for %" PRIu64 " commands", f, cqes[f], posted[f]);
  }
};

// Posts up to `count` commands on each SQ, as far as the ring has room, and rings.
uint32_t load(Controller& c, const std::vector<uint16_t>& sqs, uint32_t count, Tally* tally = nullptr,
              uint32_t max_bytes = 8192) {
  uint32_t posted = 0;
  for (uint16_t sqid : sqs) {
    uint32_t room = std::min(count, c.driver->sq_space(sqid));
    for (uint32_t i = 0; i < room; ++i) random_command(c, sqid, max_bytes);
    if (room) c.driver->ring(sqid);
    posted += room;
  }
  if (tally) tally->posted[c.fn] += posted;
  return posted;
}

// Every I/O command of every function done, admin commands left outstanding (parked ones).
bool wait_io_all(Env& env, uint64_t limit) {
  return env.run_until(
      [&] {
        for (auto& controller : env.controllers)
          if (io_open(*controller)) return false;
        return env.ftl->idle() && env.mem->idle() && env.bar->idle();
      },
      limit, "every I/O command of every function");
}

bool settle_all(Env& env, uint64_t limit = 1'000'000) {
  if (!env.wait_idle(limit)) return false;
  env.run(200);
  bool ok = true;
  for (auto& controller : env.controllers) ok = controller->check_interrupts() && ok;
  return ok && Report::get().errors == 0;
}

// CONTROLLER STATE
uint32_t poll_csts(Controller& c, const std::function<bool(uint32_t)>& done, uint64_t limit, const char* what) {
  uint64_t start = c.env.cycle;
  for (;;) {
    uint32_t value = c.bar_read32(bar::kCsts);
    if (done(value)) return value;
    if (c.env.cycle - start > limit) {
      TB_ERROR("function %u: timed out after %" PRIu64 " cycles waiting for %s, CSTS 0x%x, FTL holds %s", c.fn, limit,
               what, value, c.env.ftl->describe().c_str());
      return ~0u;
    }
    c.env.run(8);
  }
}

uint32_t fn_status(Env& env, uint32_t fn) { return fw_read32(env, fwreg::fn_reg(fn, fwreg::kFnStatus)); }

// The first firmware event from index `from` on that matches, waiting up to `limit` cycles, or nullptr.
const FwEvent* wait_event(Env& env, size_t from, const std::function<bool(const FwEvent&)>& match, uint64_t limit,
                          const char* what) {
  const FwEvent* found = nullptr;
  env.run_until(
      [&] {
        for (size_t i = from; i < env.fw->events.size(); ++i)
          if (match(env.fw->events[i])) {
            found = &env.fw->events[i];
            return true;
          }
        return false;
      },
      limit, what);
  return found;
}

// HOST PORT WATCH
// A function whose drain has ended may make no host request, and none of its requests may be open then. The
// PF's flr_done_o ends the drain of every function.
struct HostWatch {
  uint32_t closed = 0;
  uint32_t flr_done = 0;

  void sample(Env& env) {
    const Pins& p = env.pins;
    if (p.host.ar_valid && p.host.ar_ready && ((closed >> (p.host.ar.user & 7)) & 1))
      TB_ERROR("host read id %u at 0x%llx of function %u after its drain ended", p.host.ar.id,
               (unsigned long long)p.host.ar.addr, p.host.ar.user);
    if (p.host.aw_valid && p.host.aw_ready && ((closed >> (p.host.aw.user & 7)) & 1))
      TB_ERROR("host write at 0x%llx of function %u after its drain ended", (unsigned long long)p.host.aw.addr,
               p.host.aw.user);
    uint32_t rose = p.flr_done & ~flr_done;
    for (uint32_t f = 0; f < uint32_t(env.functions()); ++f)
      if (((rose >> f) & 1) || (rose & 1)) close(env, f, "flr_done_o rose");
    flr_done = p.flr_done;
  }

  void close(Env& env, uint32_t fn, const char* why) {
    if (env.host_open(fn))
      TB_ERROR("function %u: %s with %u reads and %u writes open on the host port", fn, why, env.reads_open[fn],
               env.writes_open[fn]);
    closed |= 1u << fn;
  }
  void reopen(uint32_t fn) { closed &= ~(1u << fn); }
};

// Counts abort-all requests per function on top of the environment's own hook.
struct AbortAlls {
  std::array<uint64_t, kMaxFunctions> of{};
  uint64_t all = 0;
  void hook(Env& env) {
    auto inner = env.ftl->on_abort;
    env.ftl->on_abort = [this, inner](const FtlCmd& cmd, uint64_t cycle) {
      if (inner) inner(cmd, cycle);
      if (cmd.kind != kFtlAbortAll) return;
      if (cmd.all_fn)
        all++;
      else if (cmd.fn < uint32_t(kMaxFunctions))
        of[cmd.fn]++;
    };
  }
};

// FREE RESOURCES
// Every slot came back: with completions held, the FTL must come to hold as many commands as there are slots.
bool all_slots_back(Env& env, int count, const std::vector<uint16_t>& sqs, const char* what) {
  env.ftl->hold_completions = true;
  size_t posted = 0;
  for (int f = 0; f < count && posted < size_t(env.build.slots) + 8; ++f) {
    Controller& c = env.fn(uint32_t(f));
    for (uint16_t sqid : sqs) {
      uint32_t room = c.driver->sq_space(sqid);
      for (uint32_t i = 0; i < room; ++i) flush_on(c, sqid);
      if (room) c.driver->ring(sqid);
      posted += room;
    }
  }
  if (posted < size_t(env.build.slots)) TB_ERROR("%s: only %zu commands fit the queues", what, posted);
  bool full = env.run_until([&] { return env.ftl->held() >= size_t(env.build.slots); }, 200000,
                            "the FTL to hold every slot");
  if (!full) {
    TB_ERROR("%s: FTL holds %zu of %d slots", what, env.ftl->held(), env.build.slots);
    for (int f = 0; f < env.functions(); ++f)
      TB_INFO("function %d: %u I/O commands open, %zu held by the FTL", f, io_open(env.fn(uint32_t(f))),
              env.ftl->held_of(uint32_t(f)));
  }
  env.ftl->hold_completions = false;
  bool idle = env.wait_idle(600000);
  return full && idle;
}

// Fetch tags: single-entry doorbells on one SQ with slow SQE reads. At least fetch tags less 1 reads must be open
// at once, because the next read is owed up to 14 open ones.
bool fetch_tags_free(Env& env, Controller& c, uint16_t sqid, const char* what) {
  if (!env.wait_idle(300000)) return false;
  uint64_t open = 0, most = 0;
  env.mem->read_latency_hook = [](const AxiAx& ax, uint64_t latency) {
    return is_sqe_id(ax.id) ? std::max<uint64_t>(latency, 3000) : latency;
  };
  env.on_host_ar = [&](const AxiAx& ax, uint64_t) {
    if (!is_sqe_id(ax.id)) return;
    open++;
    most = std::max(most, open);
  };
  auto read_done = env.mem->on_read_done;
  env.mem->on_read_done = [&open, read_done](const ReadBurst& burst) {
    if (read_done) read_done(burst);
    if (is_sqe_id(burst.id) && open) open--;
  };
  uint32_t rings = std::min<uint32_t>(18, c.driver->sq_space(sqid));
  for (uint32_t i = 0; i < rings; ++i) {
    flush_on(c, sqid);
    c.driver->ring(sqid);
    env.run(40);
  }
  bool done = env.wait_idle(300000);
  env.mem->read_latency_hook = nullptr;
  env.on_host_ar = nullptr;
  env.mem->on_read_done = read_done;
  std::printf("MEASURE sriov_%s_sqe_reads_open %" PRIu64 " 15\n", what, most);
  if (most < 15) TB_ERROR("%s: at most %" PRIu64 " SQE reads open at once, expected 15 or more", what, most);
  return done;
}

// Each function fills every listed SQ to its depth and completes it.
bool full_depth(Env& env, int count, const std::vector<uint16_t>& sqs) {
  for (int f = 0; f < count; ++f) {
    Controller& c = env.fn(uint32_t(f));
    for (uint16_t sqid : sqs) {
      uint32_t room = c.driver->sq_space(sqid);
      for (uint32_t i = 0; i < room; ++i) random_command(c, sqid, 4096);
      if (room) c.driver->ring(sqid);
    }
  }
  return env.wait_idle(1'000'000);
}

// FLR RESET STATE
// Vectors masked with zero entries, PBA clear, AQA, ASQ, ACQ and CC zero.
void check_flr_state(Controller& c, uint32_t vectors) {
  for (uint32_t v = 0; v < vectors; ++v) {
    uint32_t entry = bar::kMsixTable + 16 * v;
    uint32_t low = c.bar_read32(entry), high = c.bar_read32(entry + 4), data = c.bar_read32(entry + 8);
    uint32_t control = c.bar_read32(entry + 12);
    if (low || high || data)
      TB_ERROR("function %u: after its FLR MSI-X entry %u reads 0x%x 0x%x 0x%x", c.fn, v, low, high, data);
    if (!(control & 1)) TB_ERROR("function %u: after its FLR MSI-X vector %u is not masked", c.fn, v);
  }
  for (uint32_t word = 0; word * 32 < vectors; ++word)
    if (uint32_t pba = c.bar_read32(bar::kMsixPba + 4 * word))
      TB_ERROR("function %u: after its FLR PBA word %u reads 0x%x", c.fn, word, pba);
  const std::pair<const char*, uint32_t> registers[] = {{"AQA", bar::kAqa}, {"ASQ", bar::kAsq},
                                                         {"ACQ", bar::kAcq}, {"CC", bar::kCc}};
  for (const auto& reg : registers)
    if (uint32_t value = c.bar_read32(reg.second))
      TB_ERROR("function %u: after its FLR %s reads 0x%x, expected zero", c.fn, reg.first, value);
  if (c.bar_read32(bar::kCsts) & 1) TB_ERROR("function %u: CSTS.RDY set after its FLR", c.fn);
}

// THROUGHPUT
void perf_setup(Env& env, uint32_t chunk) {
  HostMemConfig& host = env.mem->config;
  host.ar_ready = host.aw_ready = host.w_ready = 1.0;
  host.r_gap = 0;
  host.read_latency_min = 300;
  host.read_latency_max = 600;
  FtlConfig& ftl = env.ftl->config;
  ftl.cmd_ready = ftl.done_ready = 1.0;
  ftl.chunk_min = ftl.chunk_max = chunk;
  ftl.cpl_delay_min = ftl.cpl_delay_max = 0;
  ftl.max_transfers = 256;
}

// Keeps up to `depth` commands outstanding on every listed SQ of the first `count` functions until `total` are
// submitted. The function served first turns each pass, so no function is favoured by the submission order.
bool stream_functions(Env& env, int count, const std::vector<uint16_t>& sqs, uint32_t depth, uint64_t total,
                      uint32_t batch_max, const std::function<void(Controller&, uint16_t)>& post_one) {
  uint64_t submitted = 0, guard = env.cycle;
  int first = 0;
  while (submitted < total) {
    for (int i = 0; i < count; ++i) {
      Controller& c = env.fn(uint32_t((first + i) % count));
      for (uint16_t sqid : sqs) {
        uint32_t open = open_on(c, sqid);
        uint32_t room = std::min(c.driver->sq_space(sqid), depth > open ? depth - open : 0);
        uint32_t batch = std::min<uint32_t>(room, uint32_t(env.rng.range(1, batch_max)));
        batch = uint32_t(std::min<uint64_t>(batch, total - submitted));
        if (!batch) continue;
        for (uint32_t k = 0; k < batch; ++k) post_one(c, sqid);
        c.driver->ring(sqid);
        submitted += batch;
        guard = env.cycle;
      }
    }
    first = (first + 1) % count;
    env.run(env.rng.range(1, 20));
    if (env.cycle - guard > 200000) {
      TB_ERROR("no submission room for 200000 cycles");
      return false;
    }
    if (Report::get().errors > 50) return false;
  }
  return true;
}

// The PF and three VFs, one queue pair each at depth 64, 4 KiB random reads and then writes.
bool sriov_perf_4k(Env& env, const Args& args) {
  const int count = 4;
  uint64_t total = args.count ? args.count : 2000;
  perf_setup(env, 4096);
  if (!bring_up(env, count, 16, 18, 1, 128, 128)) return false;
  for (int f = 0; f < count; ++f) env.fn(uint32_t(f)).driver->cqs[1].doorbell_batch = 8;
  std::array<uint64_t, kMaxFunctions> done{};
  env.on_fn_cqe = [&done](uint32_t fn, uint16_t cqid, uint32_t, const Cqe&, uint64_t) {
    if (cqid) done[fn]++;
  };
  for (uint8_t opcode : {op::kRead, op::kWrite}) {
    const char* name = opcode == op::kRead ? "read" : "write";
    done.fill(0);
    uint64_t start = env.cycle;
    bool streamed = stream_functions(env, count, {1}, 64, total, 16, [&](Controller& c, uint16_t sqid) {
      c.post_rw(sqid, opcode, 1, any_slba(c, 1, 7) & ~7ull, 7, 0);
    });
    if (!streamed || !env.wait_idle(4'000'000)) return false;
    uint64_t all = 0;
    for (int f = 0; f < count; ++f) all += done[size_t(f)];
    double gbps = double(all) * 4096 / double(env.last_cqe_aw_cycle - start) * 0.360;
    double target = opcode == op::kRead ? 6.5 : 6.0;
    std::printf("MEASURE sriov_perf_4k_%s_gbps %.2f %.1f\n", name, gbps, target);
    if (gbps < target) TB_ERROR("4 KiB %ss over four functions at %.2f GB/s, target %.1f", name, gbps, target);
    double least = 1.0;
    for (int f = 0; f < count; ++f) {
      double share = all ? double(done[size_t(f)]) / double(all) : 0;
      least = std::min(least, share);
      TB_INFO("%s: function %d completed %" PRIu64 " of %" PRIu64 " commands", name, f, done[size_t(f)], all);
      if (share < 0.20)
        TB_ERROR("4 KiB %ss: function %d completed %.1f%% of the commands, at least 20%% expected", name, f,
                 100 * share);
    }
    std::printf("MEASURE sriov_perf_4k_%s_least_share %.3f 0.200\n", name, least);
    if (all != total) TB_ERROR("4 KiB %ss: %" PRIu64 " I/O CQEs for %" PRIu64 " commands", name, all, total);
  }
  env.on_fn_cqe = nullptr;
  return settle_all(env);
}

// 512-byte reads from 16 queues at depth 32, four on each of four functions.
bool sriov_perf_small(Env& env, const Args& args) {
  const int count = 4;
  uint64_t total = args.count ? args.count : 4000;
  perf_setup(env, 512);
  env.mem->config.read_latency_min = 300;
  env.mem->config.read_latency_max = 600;
  if (!bring_up(env, count, 16, 18, 4, 64, 64)) return false;
  uint64_t first = 0, last = 0, started = 0;
  std::array<uint64_t, kMaxFunctions> done{};
  env.ftl->on_command = [&](uint64_t cycle) {
    if (!started++) first = cycle;
    last = cycle;
  };
  env.on_fn_cqe = [&done](uint32_t fn, uint16_t cqid, uint32_t, const Cqe&, uint64_t) {
    if (cqid) done[fn]++;
  };
  bool streamed = stream_functions(env, count, queue_list(4), 32, total, 8, [&](Controller& c, uint16_t sqid) {
    c.post_rw(sqid, op::kRead, 1, any_slba(c, 1, 0), 0, 0);
  });
  if (!streamed || !env.wait_idle(4'000'000)) return false;
  double per_command = started > 1 ? double(last - first) / double(started - 1) : 0;
  std::printf("MEASURE sriov_perf_512_cycles_per_command %.1f 100\n", per_command);
  if (started < 2) TB_ERROR("%" PRIu64 " commands reached the FTL, too few to measure", started);
  if (per_command > 100.0) TB_ERROR("%.1f cycles per 512-byte command over four functions, target 100", per_command);
  for (int f = 0; f < count; ++f)
    TB_INFO("function %d completed %" PRIu64 " of %" PRIu64 " commands", f, done[size_t(f)], total);
  env.ftl->on_command = nullptr;
  env.on_fn_cqe = nullptr;
  return settle_all(env);
}

// LATENCY
constexpr uint64_t kFetchBound = 12;       // doorbell to SQE read, and SQE read to the next one in a storm
constexpr uint64_t kCqeBound = 16;         // FTL completion to CQE write
constexpr uint32_t kStormReadsOpen = 14;   // fetch tags held at most, fetch tags less 2
constexpr uint64_t kStormCycles = 2500;    // cycles of each phase, and doorbells at least

// Doorbell to SQE read and FTL completion to CQE write on an idle block, on SQ 1 of each function in turn.
bool idle_latency(Env& env, int count) {
  uint64_t doorbell = 0, sqe_ar = 0, completion = 0;
  uint32_t watched = 0;
  env.on_host_ar = [&](const AxiAx& ax, uint64_t cycle) {
    if (!is_sqe_id(ax.id) || sqe_ar) return;
    Controller* owner = env.sq_owner(ax.addr);
    if (owner && owner->fn == watched) sqe_ar = cycle;
  };
  env.ftl->on_completion_sent = [&completion](uint64_t cycle) { completion = cycle; };
  uint64_t worst_fetch[2] = {0, 0}, worst_cqe = 0;
  for (int f = 0; f < count; ++f) {
    Controller& c = env.fn(uint32_t(f));
    watched = c.fn;
    for (int size = 0; size < 2; ++size) {
      uint32_t entries = size ? 8 : 1;
      uint64_t fetch = 0, cqe = 0;
      for (int trial = 0; trial < 3; ++trial) {
        if (!env.wait_idle(100000)) return false;
        env.run(50);
        for (uint32_t i = 0; i < entries; ++i) flush_on(c, 1);
        HostDriver::Sq& sq = c.driver->sqs.at(1);
        sq.rung = sq.tail;
        c.ref->sq_doorbell(1, sq.tail);
        sqe_ar = 0;
        {
          BarMaster::Scope scope(*env.bar, c.fn);
          env.bar->write32_accepted(c.driver->sq_doorbell_addr(1), sq.tail,
                                    [&doorbell](uint64_t cycle) { doorbell = cycle; });
        }
        if (!env.run_until([&] { return sqe_ar != 0; }, 2000, "the SQE read after the doorbell")) return false;
        fetch = std::max(fetch, sqe_ar - doorbell);
        if (!env.wait_idle(100000)) return false;
        if (entries == 1) cqe = std::max(cqe, env.last_cqe_aw_cycle - completion);
      }
      TB_INFO("function %d, %u entries: doorbell to SQE read %" PRIu64 " cycles at most", f, entries, fetch);
      worst_fetch[size] = std::max(worst_fetch[size], fetch);
      if (fetch > kFetchBound)
        TB_ERROR("function %d: SQE read %" PRIu64 " cycles after a doorbell of %u entries, bound %" PRIu64, f, fetch,
                 entries, kFetchBound);
      if (entries != 1) continue;
      TB_INFO("function %d: FTL completion to CQE write %" PRIu64 " cycles at most", f, cqe);
      worst_cqe = std::max(worst_cqe, cqe);
      if (cqe > kCqeBound)
        TB_ERROR("function %d: CQE write %" PRIu64 " cycles after the FTL completion, bound %" PRIu64, f, cqe,
                 kCqeBound);
    }
  }
  std::printf("MEASURE sriov_lat_doorbell_to_sqe_ar_1 %" PRIu64 " %" PRIu64 "\n", worst_fetch[0], kFetchBound);
  std::printf("MEASURE sriov_lat_doorbell_to_sqe_ar_8 %" PRIu64 " %" PRIu64 "\n", worst_fetch[1], kFetchBound);
  std::printf("MEASURE sriov_lat_ftl_cpl_to_cqe_aw %" PRIu64 " %" PRIu64 "\n", worst_cqe, kCqeBound);
  env.on_host_ar = nullptr;
  env.ftl->on_completion_sent = nullptr;
  return true;
}

// Doorbell storms over the SQs of several functions. Every SQ has a CQ of the same local number. Entries are
// counted as rung from the W handshake of their doorbell, and a slot and a CQ entry as taken from the SQE read
// request of an entry to its CQE.
struct FnStorm {
  struct Queue {
    Controller* c;
    uint16_t sqid;
  };
  std::vector<Queue> sqs;
  std::map<uint32_t, uint64_t> rung, requested, cqes;  // by function << 8 | local queue
  SqeRetire reads;  // by function << 8 | local queue, fetch tags held
  uint64_t reads_requested = 0, last_read = ~0ull;
  bool open = false, held = false;           // a request was seen, and the rule's conditions held since
  uint64_t request = 0, worst = 0, worst_end = 0;
  uint64_t doorbells = 0, first = 0, last = 0, run = 0, longest_run = 0, owed = 0;

  static uint32_t key(uint32_t fn, uint16_t sqid) { return fn << 8 | sqid; }
  static uint64_t count(const std::map<uint32_t, uint64_t>& map, uint32_t k) {
    auto it = map.find(k);
    return it == map.end() ? 0 : it->second;
  }

  void accept(uint64_t cycle) {
    run = doorbells && cycle == last + 1 ? run + 1 : 1;
    longest_run = std::max(longest_run, run);
    if (!doorbells++) first = cycle;
    last = cycle;
  }

  // The conditions of the arbitration rule in this cycle
  bool fetch_owed(const Env& env) const {
    if (reads.held(env.cycle) > kStormReadsOpen) return false;
    uint64_t asked = 0, done = 0;
    for (auto& kv : requested) asked += kv.second;
    for (auto& kv : cqes) done += kv.second;
    if (asked - std::min(asked, done) >= uint64_t(env.build.slots)) return false;
    for (const Queue& q : sqs) {
      uint32_t k = key(q.c->fn, q.sqid);
      uint64_t on_sq = count(requested, k);
      if (count(rung, k) <= on_sq) continue;
      const RefModel::CqState& cq = q.c->ref->cqs.at(q.sqid);
      uint64_t posted = (cq.tail + cq.size - cq.host_head) % cq.size;
      uint64_t reserved = on_sq - std::min(on_sq, count(cqes, k));
      if (posted + reserved < cq.size - 1) return true;
    }
    return false;
  }

  // From each SQE read request to the next, as long as the conditions hold in every cycle in between
  void sample(const Env& env) {
    uint64_t gap = 0;
    if (last_read == env.cycle) {
      if (open && held) gap = env.cycle - request;
      open = held = true;
      request = env.cycle;
    } else if (open && held) {
      held = fetch_owed(env);
      if (held) gap = env.cycle - request + 1;
      owed += held;
    }
    if (gap > worst) {
      worst = gap;
      worst_end = env.cycle;
    }
  }
};

std::function<void(const ReadBurst&)> storm_watch(Env& env, FnStorm& storm) {
  env.on_host_ar = [&env, &storm](const AxiAx& ax, uint64_t cycle) {
    if (!is_sqe_id(ax.id)) return;
    storm.reads_requested++;
    storm.last_read = cycle;
    int sqid = -1;
    Controller* owner = env.sq_owner(ax.addr, &sqid);
    int64_t sq = owner ? int64_t(FnStorm::key(owner->fn, uint16_t(sqid))) : -1;
    storm.reads.requested(ax.id, sq);
    if (!owner || sqid <= 0) return;
    uint64_t end = (ax.addr & ~uint64_t(env.build.beat_bytes - 1)) + uint64_t(ax.len + 1) * env.build.beat_bytes;
    storm.requested[FnStorm::key(owner->fn, uint16_t(sqid))] += (end - ax.addr) / 64;
  };
  auto read_done = env.mem->on_read_done;
  env.mem->on_read_done = [&env, &storm, read_done](const ReadBurst& burst) {
    if (read_done) read_done(burst);
    if (is_sqe_id(burst.id)) storm.reads.returned(burst.id, env.cycle);
  };
  env.on_fn_cqe = [&storm](uint32_t fn, uint16_t cqid, uint32_t, const Cqe&, uint64_t) {
    if (cqid) storm.cqes[FnStorm::key(fn, cqid)]++;
  };
  env.on_cycle = [&env, &storm] { storm.sample(env); };
  return read_done;
}

void storm_begin(Env& env, FnStorm& storm) {
  storm.doorbells = storm.run = storm.longest_run = 0;
  for (const FnStorm::Queue& q : storm.sqs) {
    q.c->driver->cqs.at(q.sqid).paired = true;
    uint32_t k = FnStorm::key(q.c->fn, q.sqid);
    storm.rung[k] = FnStorm::count(storm.requested, k);
  }
  env.bar->pipeline_writes = true;
  storm.open = false;
}

void storm_ring(Env& env, FnStorm& storm, const FnStorm::Queue& q, uint64_t added, bool counted) {
  Controller& c = *q.c;
  BarMaster::Scope scope(*env.bar, c.fn);
  HostDriver::Sq& sq = c.driver->sqs.at(q.sqid);
  sq.rung = sq.tail;
  c.ref->sq_doorbell(q.sqid, sq.tail);
  uint32_t k = FnStorm::key(c.fn, q.sqid);
  env.bar->write32_accepted(c.driver->sq_doorbell_addr(q.sqid), sq.tail, [&storm, k, added, counted](uint64_t cycle) {
    storm.rung[k] += added;
    if (counted) storm.accept(cycle);
  });
}

// Mostly flushes, with small reads and writes among them.
void storm_command(Controller& c, uint16_t sqid) {
  Rng& rng = c.env.rng;
  if (rng.chance(0.75)) {
    flush_on(c, sqid);
    return;
  }
  uint32_t nlb = uint32_t(rng.range(0, 7));
  c.post_rw(sqid, rng.chance(0.5) ? op::kRead : op::kWrite, 1, any_slba(c, 1, nlb), nlb,
            uint32_t(rng.range(0, 1023)) * 4);
}

bool storm_finish(Env& env, FnStorm& storm, size_t events, const char* phase) {
  env.bar_quiet();
  env.bar->pipeline_writes = false;
  for (const FnStorm::Queue& q : storm.sqs) q.c->driver->cqs.at(q.sqid).paired = false;
  if (!env.wait_idle(2'000'000)) return false;
  double rate = double(storm.doorbells) / double(storm.last - storm.first + 1);
  std::printf("MEASURE sriov_storm_%s_doorbells %" PRIu64 " %" PRIu64 "\n", phase, storm.doorbells, kStormCycles);
  std::printf("MEASURE sriov_storm_%s_doorbells_per_cycle %.2f -\n", phase, rate);
  std::printf("MEASURE sriov_storm_%s_fetch_gap %" PRIu64 " %" PRIu64 "\n", phase, storm.worst, kFetchBound);
  if (storm.doorbells < kStormCycles)
    TB_ERROR("%s: only %" PRIu64 " doorbells taken in %" PRIu64 " cycles", phase, storm.doorbells, 8 * kStormCycles);
  if (storm.worst > kFetchBound)
    TB_ERROR("%s: next SQE read %" PRIu64 " cycles or more after the one before, at cycle %" PRIu64
             ", while one was owed, bound %" PRIu64,
             phase, storm.worst, storm.worst_end, kFetchBound);
  for (size_t i = events; i < env.fw->events.size(); ++i)
    TB_ERROR("%s: firmware event %u of function %u on queue %u, value %u, after a valid doorbell", phase,
             env.fw->events[i].code, env.fw->events[i].fn, env.fw->events[i].qid, env.fw->events[i].info);
  if (!storm.owed)
    TB_ERROR("%s: the rule's conditions never held after an SQE read request, so nothing was checked", phase);
  storm.worst = storm.owed = 0;
  return true;
}

// One doorbell write every cycle: SQ tails adding one to three entries, and CQ heads giving back what the drivers
// consumed, on the SQs of every function.
bool storm_mixed(Env& env, FnStorm& storm, const char* phase) {
  size_t events = env.fw->events.size();
  storm_begin(env, storm);
  uint64_t start = env.cycle;
  while (env.cycle - start < kStormCycles || storm.doorbells < kStormCycles) {
    if (env.cycle - start > 8 * kStormCycles) break;
    while (env.bar->queued() < 2) {
      std::vector<size_t> open_sqs, due_cqs;
      for (size_t i = 0; i < storm.sqs.size(); ++i) {
        const FnStorm::Queue& q = storm.sqs[i];
        if (q.c->driver->sq_space(q.sqid) >= 3) open_sqs.push_back(i);
        if (q.c->driver->cqs.at(q.sqid).unrung) due_cqs.push_back(i);
      }
      if (!open_sqs.empty() && (due_cqs.empty() || env.rng.chance(0.6))) {
        const FnStorm::Queue& q = storm.sqs[open_sqs[env.rng.range(0, open_sqs.size() - 1)]];
        uint64_t added = env.rng.range(1, 3);
        for (uint64_t i = 0; i < added; ++i) storm_command(*q.c, q.sqid);
        storm_ring(env, storm, q, added, true);
      } else {
        size_t pick = due_cqs.empty() ? env.rng.range(0, storm.sqs.size() - 1)
                                      : due_cqs[env.rng.range(0, due_cqs.size() - 1)];
        const FnStorm::Queue& q = storm.sqs[pick];
        HostDriver::Cq& cq = q.c->driver->cqs.at(q.sqid);
        cq.unrung = 0;
        q.c->driver->cq_doorbell(q.sqid, cq.head, [&storm](uint64_t cycle) { storm.accept(cycle); });
      }
    }
    env.step();
  }
  return storm_finish(env, storm, events, phase);
}

// SQ tail doorbells only, one every cycle, on SQs that hold few commands, most of them rewriting a tail unchanged.
// The storm starts at the first read of entries rung on every SQ, so the rule applies from its first cycle.
bool storm_tails(Env& env, FnStorm& storm, uint32_t open_limit, const char* phase) {
  size_t events = env.fw->events.size();
  uint64_t adding = 0;
  storm_begin(env, storm);
  auto open_now = [&env] {
    uint32_t open = 0;
    for (auto& controller : env.controllers) open += io_open(*controller);
    return open;
  };
  uint64_t requests = storm.reads_requested;
  for (size_t i = 0; i < storm.sqs.size() && open_now() + 2 <= open_limit; ++i) {
    const FnStorm::Queue& q = storm.sqs[i];
    for (int k = 0; k < 2; ++k) flush_on(*q.c, q.sqid);
    storm_ring(env, storm, q, 2, false);
  }
  if (!env.run_until([&] { return storm.reads_requested > requests; }, 2000, "the first SQE read of the storm"))
    return false;

  uint64_t start = env.cycle;
  while (env.cycle - start < kStormCycles || storm.doorbells < kStormCycles) {
    if (env.cycle - start > 8 * kStormCycles) break;
    while (env.bar->queued() < 2) {
      const FnStorm::Queue& q = storm.sqs[env.rng.range(0, storm.sqs.size() - 1)];
      uint64_t added = 0;
      if (open_now() < open_limit && q.c->driver->sq_space(q.sqid) >= 2 && env.rng.chance(0.3)) {
        added = env.rng.range(1, 2);
        for (uint64_t i = 0; i < added; ++i) flush_on(*q.c, q.sqid);
        adding++;
      }
      storm_ring(env, storm, q, added, true);
    }
    env.step();
  }
  std::printf("MEASURE sriov_storm_%s_adding_doorbells %" PRIu64 " -\n", phase, adding);
  return storm_finish(env, storm, events, phase);
}

// Idle latency on every function, then both storms with their doorbells spread over the eight functions.
bool sriov_latency(Env& env, const Args&) {
  const int count = 8;
  HostMemConfig& host = env.mem->config;
  host.ar_ready = host.aw_ready = host.w_ready = 1.0;
  host.read_latency_min = host.read_latency_max = 300;
  env.ftl->config.cpl_delay_min = env.ftl->config.cpl_delay_max = 0;
  if (!bring_up(env, count, 8, 9, 4, 512, 1024)) return false;
  if (!idle_latency(env, count)) return false;

  FnStorm storm;
  for (int f = 0; f < count; ++f)
    for (uint16_t q = 1; q <= 4; ++q) storm.sqs.push_back({&env.fn(uint32_t(f)), q});
  auto read_done = storm_watch(env, storm);

  // Tails and CQ heads mixed, host writes with backpressure
  host.aw_ready = 0.8;
  host.w_ready = 0.85;
  host.read_latency_min = 300;
  host.read_latency_max = 600;
  env.ftl->config.cpl_delay_max = 40;
  if (!storm_mixed(env, storm, "functions")) return false;

  // Tails only, fast host reads and one command a grant
  host.aw_ready = host.w_ready = 1.0;
  host.read_latency_min = 20;
  host.read_latency_max = 60;
  env.ftl->config.cmd_ready = 1.0;
  env.ftl->config.cpl_delay_max = 0;
  int written = 0;
  for (int f = 0; f < count; ++f) {
    env.fn(uint32_t(f)).ref->cfg.arb = 0;
    env.fw->lite.write(fwreg::fn_reg(uint32_t(f), fwreg::kFnArb), 0, [&written](uint32_t, uint32_t) { written++; });
  }
  if (!env.run_until([&] { return written == count; }, 20000, "the FN_ARB writes")) return false;
  uint32_t open_limit = uint32_t(std::min<size_t>(size_t(env.build.slots) / 4, 2 * storm.sqs.size()));
  if (!storm_tails(env, storm, open_limit, "function_tails")) return false;

  env.on_cycle = nullptr;
  env.on_host_ar = nullptr;
  env.on_fn_cqe = nullptr;
  env.mem->on_read_done = read_done;
  return settle_all(env);
}

// FUNCTION DRAINS BESIDE TRAFFIC
enum class Drain { kFlr, kDisable, kAbrupt };

// Sends Get Features on the admin SQ of c and waits until firmware holds it, so a drain needs the reset release.
bool firmware_holds_admin(Env& env, Controller& c) {
  env.fw->hold_answers = true;
  size_t before = env.fw->answers_pending();
  uint16_t cid = c.driver->next_cid(0);
  c.driver->post(0, make_admin(op::kGetFeatures, cid, 0x07, 0));
  c.driver->ring(0);
  return env.run_until([&] { return env.fw->answers_pending() > before; }, 50000, "firmware to take Get Features");
}

// The drain of `target` has ended as the test saw it: the models drop its queues and commands.
void drained(HostWatch& watch, Controller& target, const char* why) {
  watch.close(target.env, target.fn, why);
  size_t held = target.forget(why, false);
  if (held) TB_ERROR("function %u: %s while firmware still holds %zu of its admin commands", target.fn, why, held);
}

// VF 2 of four functions is reset with 64 of its commands in flight, three in four of them held at the FTL before
// any transfer, while the PF and VFs 1 and 3 keep two queues each busy.
bool vf_drain(Env& env, Drain kind) {
  const int count = 4;
  const uint32_t vf = 2;
  if (!bring_up(env, count, 16, 18, 2, 64, 64)) return false;
  std::vector<uint16_t> sqs = queue_list(2);
  Controller& target = env.fn(vf);
  HostWatch watch;
  env.on_cycle = [&] { watch.sample(env); };
  Tally tally;
  tally.strict = ((1u << count) - 1) & ~(1u << vf);
  tally.hook(env);
  AbortAlls aborts;
  aborts.hook(env);
  std::set<uint32_t> stalled;
  env.ftl->may_transfer = [&](const RefModel::Command& cmd) {
    return cmd.fn != vf || !stalled.count(RefModel::key(cmd.sqid, cmd.cid));
  };
  if (!all_slots_back(env, count, sqs, "before the VF drains")) return false;
  tally.cqes.fill(0);

  for (int round = 0; round < 2; ++round) {
    env.ftl->config.cpl_delay_max = round ? 40 : 1500;
    // Firmware holds an admin command of the VF in the first round, so its drain needs the reset release.
    bool admin_held = round == 0;
    if (admin_held && !firmware_holds_admin(env, target)) return false;
    stalled.clear();
    for (uint16_t sqid : sqs) {
      for (int i = 0; i < 32; ++i) {
        RefModel::Command& cmd = random_command(target, sqid, 8192);
        if (i % 4) stalled.insert(RefModel::key(cmd.sqid, cmd.cid));
      }
      target.driver->ring(sqid);
    }
    for (uint32_t f = 0; f < uint32_t(count); ++f)
      if (f != vf) load(env.fn(f), sqs, 24, &tally);
    if (!env.run_until([&] { return env.ftl->held_of(vf) >= 48; }, 100000, "the FTL to take 48 commands of the VF"))
      return false;
    env.run(env.rng.range(0, 1500));
    TB_INFO("round %d: function %u reset with %zu commands open, %zu held by the FTL", round, vf,
            target.ref->commands.size(), env.ftl->held_of(vf));
    uint64_t alls = aborts.of[vf], everyone = aborts.all;
    uint64_t acks = env.fw->fn_drain_acks[vf];

    if (kind == Drain::kFlr) {
      if (!target.flr()) return false;
      check_flr_state(target, target.ref->vec_count());
    } else if (kind == Drain::kDisable) {
      if (!target.disable()) return false;
      drained(watch, target, "CSTS.RDY has fallen");
    } else {
      target.write_cc(kCcEnable | kShnAbrupt);
      uint32_t csts = poll_csts(target, [](uint32_t v) { return shst(v) == 2; }, 200000, "CSTS.SHST to read 10b");
      if (csts == ~0u) return false;
      if (!(csts & 1)) TB_ERROR("function %u: CSTS.RDY fell in an abrupt shutdown", vf);
      drained(watch, target, "CSTS.SHST reads 10b after an abrupt shutdown");
      target.ref->drain_ended();
    }
    if (aborts.of[vf] != alls + 1)
      TB_ERROR("round %d: %" PRIu64 " abort-all requests for function %u, expected 1", round, aborts.of[vf] - alls, vf);
    if (aborts.all != everyone) TB_ERROR("round %d: an abort-all of every function for a drain of one VF", round);
    // With nothing held by firmware the notice may end before firmware looks, so only a held command needs it.
    uint64_t until = env.cycle + 5000;
    while (env.fw->fn_drain_acks[vf] == acks && env.cycle < until) env.step();
    if (env.fw->fn_drain_acks[vf] == acks && admin_held)
      TB_ERROR("round %d: firmware held an admin command of function %u and got no reset notice", round, vf);
    env.fw->hold_answers = false;
    stalled.clear();

    // The other functions finish every command, then the VF starts again
    if (!env.wait_idle(600000)) return false;
    if (kind == Drain::kAbrupt) {
      // CC.EN clear after the completed shutdown, nothing left to drain
      if (!target.disable()) return false;
      target.forget("CSTS.RDY has fallen", false);
    }
    watch.reopen(vf);
    if (!enable_pairs(target, 2, 64, 64)) return false;
    for (uint32_t f = 0; f < uint32_t(count); ++f) load(env.fn(f), sqs, 16, f == vf ? nullptr : &tally);
    if (!env.wait_idle(600000)) return false;

    // Every slot free after each drain. The run goes on after a shortfall, so both rounds report.
    auto counted = tally.cqes;
    all_slots_back(env, count, sqs, round ? "after the second drain" : "after the first drain");
    if (!env.wait_idle(300000)) return false;
    tally.cqes = counted;
  }
  env.ftl->may_transfer = nullptr;
  tally.check();
  env.on_cycle = nullptr;
  env.on_fn_cqe = nullptr;
  return settle_all(env);
}

bool sriov_vf_flr(Env& env, const Args&) { return vf_drain(env, Drain::kFlr); }
bool sriov_vf_disable(Env& env, const Args&) { return vf_drain(env, Drain::kDisable); }
bool sriov_vf_abrupt(Env& env, const Args&) { return vf_drain(env, Drain::kAbrupt); }

// ERROR PATHS
// Submits an admin command and rings, returning its CID
uint16_t post_admin(Controller& c, uint8_t opcode, uint32_t cdw10, uint32_t cdw11 = 0) {
  uint16_t cid = c.driver->next_cid(0);
  c.driver->post(0, make_admin(opcode, cid, cdw10, cdw11));
  c.driver->ring(0);
  return cid;
}

// An admin command whose status the test knows. Returns false when it got no CQE or another status.
bool admin_expect(Controller& c, Sqe sqe, Status want, const char* what, Cqe* out = nullptr) {
  uint16_t cid = c.driver->next_cid(0);
  sqe.set_dw(0, (sqe.dw(0) & 0xffff) | (uint32_t(cid) << 16));
  c.driver->post(0, sqe).forced = want;
  c.driver->ring(0);
  Cqe cqe;
  if (!c.wait_cqe(0, cid, 200000, &cqe)) {
    TB_ERROR("function %u: no CQE for %s", c.fn, what);
    return false;
  }
  if (out) *out = cqe;
  if (cqe.status.same_code(want)) return true;
  TB_ERROR("function %u: %s ended with sct %u sc 0x%02x, expected sct %u sc 0x%02x", c.fn, what, cqe.status.sct,
           cqe.status.sc, want.sct, want.sc);
  return false;
}

uint32_t range_value(uint32_t first, uint32_t count) { return (first & 0x7f) | (count & 0x7f) << 16; }

// One resource write and the register and FN_STATUS[7] after it.
void resource_write(Env& env, uint32_t fn, uint32_t reg, uint32_t value, bool taken, const char* what) {
  uint32_t old = fw_read32(env, fwreg::fn_reg(fn, reg));
  auto status = std::make_shared<int64_t>(-1);
  env.fw->write_resource(fn, reg, value, [status](uint32_t s) { *status = s; });
  if (!env.run_until([&] { return *status >= 0; }, 20000, "the resource write")) return;
  bool refused = (*status >> 7) & 1;
  uint32_t now = fw_read32(env, fwreg::fn_reg(fn, reg));
  if (refused == taken)
    TB_ERROR("function %u: %s (0x%08x) %s, FN_STATUS 0x%x", fn, what, value, taken ? "refused" : "taken",
             uint32_t(*status));
  if (now != (taken ? value : old))
    TB_ERROR("function %u: %s leaves the register at 0x%08x, expected 0x%08x", fn, what, now, taken ? value : old);
}

bool doorbell_event(Env& env, size_t from, uint32_t fn, uint32_t code, uint32_t qid, uint32_t value, bool detail,
                    const char* what) {
  const FwEvent* event = wait_event(
      env, from, [&](const FwEvent& e) { return e.fn == fn && e.code == code && e.qid == qid; }, 5000, what);
  if (!event) {
    for (size_t i = from; i < env.fw->events.size(); ++i) {
      const FwEvent& e = env.fw->events[i];
      TB_ERROR("%s: event seen instead: function %u code %u queue %u information %u detail %d count %u", what, e.fn,
               e.code, e.qid, e.info, e.detail, e.count);
    }
    return false;
  }
  if (event->info != value || event->detail != detail)
    TB_ERROR("%s: event information %u detail %d, expected %u and %d", what, event->info, event->detail, value, detail);
  return true;
}

// A VF doorbell past its queue count, Create commands past its counts, resource writes while enabled, and
// overlapping or oversized ranges.
bool sriov_errors(Env& env, const Args&) {
  const int count = 4;
  if (!bring_up(env, count, 8, 9, 1, 32, 32)) return false;
  Controller& vf1 = env.fn(1);
  Controller& vf2 = env.fn(2);

  // VF 1 local queue 9 would be VF 2 queue 1 if its count were not checked.
  uint64_t vf2_reads = 0;
  env.on_host_ar = [&](const AxiAx& ax, uint64_t) {
    int sqid = -1;
    Controller* owner = is_sqe_id(ax.id) ? env.sq_owner(ax.addr, &sqid) : nullptr;
    if (owner == &vf2 && sqid == 1) vf2_reads++;
  };
  for (int i = 0; i < 3; ++i) flush_on(vf2, 1);
  uint32_t tail = vf2.driver->sqs.at(1).tail;
  size_t events = env.fw->events.size();
  {
    BarMaster::Scope scope(*env.bar, vf1.fn);
    env.bar->write32(vf1.driver->sq_doorbell_addr(9), tail);
    env.bar->write32(vf1.driver->cq_doorbell_addr(9), 1);
  }
  env.run(3000);
  if (vf2_reads) TB_ERROR("a doorbell of VF 1 past its queue count fetched from VF 2 SQ 1");
  doorbell_event(env, events, 1, 1, 9, tail, false, "VF 1 SQ 9 tail doorbell past its count");
  doorbell_event(env, events, 1, 2, 9, 1, false, "VF 1 CQ 9 head doorbell past its count");
  // Written once the first event has been read, so it is not merged into it
  {
    BarMaster::Scope scope(*env.bar, vf1.fn);
    env.bar->write32(vf1.driver->sq_doorbell_addr(40), 2);
  }
  doorbell_event(env, events, 1, 1, 40, 2, false, "VF 1 SQ 40 tail doorbell past its count");
  for (size_t i = events; i < env.fw->events.size(); ++i)
    if (env.fw->events[i].fn != 1)
      TB_ERROR("event %u of function %u after doorbells of VF 1", env.fw->events[i].code, env.fw->events[i].fn);
  vf2.driver->ring(1);
  if (!env.wait_idle(100000)) return false;
  env.on_host_ar = nullptr;

  // Create commands checked against the VF's own counts
  uint64_t base = vf1.driver->alloc_pages(1);
  admin_expect(vf1, make_admin(op::kCreateCq, 0, 2 | (15u << 16), 1 | 2 | (9u << 16), base),
               specific(sc::kInvalidVector), "Create I/O CQ with IV 9 of 9 vectors");
  admin_expect(vf1, make_admin(op::kCreateCq, 0, 9 | (15u << 16), 1 | 2 | (1u << 16), base),
               specific(sc::kInvalidQid), "Create I/O CQ 9 of 8 queues");
  admin_expect(vf1, make_admin(op::kCreateSq, 0, 9 | (15u << 16), 1 | (1u << 16), base),
               specific(sc::kInvalidQid), "Create I/O SQ 9 of 8 queues");
  admin_expect(vf1, make_admin(op::kCreateSq, 0, 3 | (15u << 16), 1 | (9u << 16), base),
               specific(sc::kCqInvalid), "Create I/O SQ on CQ 9 of 8 queues");
  if (!vf1.create_cq(2, 16, 8)) TB_ERROR("function 1: Create I/O CQ 2 with IV 8, its last vector, failed");
  if (!vf1.create_sq(2, 16, 2)) TB_ERROR("function 1: Create I/O SQ 2 failed");
  load(vf1, {1, 2}, 8);
  if (!env.wait_idle(200000)) return false;

  // Resource writes of enabled functions are refused
  resource_write(env, 1, fwreg::kFnQueues, range_value(9, 4), false, "FN_QUEUES write while enabled");
  resource_write(env, 1, fwreg::kFnVectors, range_value(9, 4), false, "FN_VECTORS write while enabled");
  resource_write(env, 1, fwreg::kFnQueues, range_value(9, 0), false, "FN_QUEUES write of count 0 while enabled");
  resource_write(env, 0, fwreg::kFnVectors, range_value(0, 20), false, "FN_VECTORS write of the enabled PF");

  // VF 6 is disabled: overlapping and oversized ranges are refused, free ones taken
  resource_write(env, 6, fwreg::kFnQueues, range_value(5, 2), false, "FN_QUEUES overlapping the PF");
  resource_write(env, 6, fwreg::kFnQueues, range_value(30, 4), false, "FN_QUEUES overlapping VF 3");
  resource_write(env, 6, fwreg::kFnVectors, range_value(3, 2), false, "FN_VECTORS overlapping the PF");
  resource_write(env, 6, fwreg::kFnQueues, range_value(63, 4), false, "FN_QUEUES past the pool");
  resource_write(env, 6, fwreg::kFnQueues, range_value(0, 4), false, "FN_QUEUES from queue 0");
  resource_write(env, 6, fwreg::kFnVectors, range_value(70, 4), false, "FN_VECTORS past the pool");
  resource_write(env, 6, fwreg::kFnQueues, range_value(40, 4), true, "FN_QUEUES of free queues");
  if ((fn_status(env, 6) >> 7) & 1) TB_ERROR("function 6: FN_STATUS[7] still set after an accepted write");
  resource_write(env, 6, fwreg::kFnVectors, range_value(40, 4), true, "FN_VECTORS of free vectors");
  resource_write(env, 6, fwreg::kFnQueues, range_value(5, 0), true, "FN_QUEUES of count 0 inside the PF's range");
  resource_write(env, 6, fwreg::kFnVectors, range_value(0, 0), true, "FN_VECTORS of count 0");
  // The ranges in force still work
  for (int f = 0; f < count; ++f) load(env.fn(uint32_t(f)), {1}, 8);
  return settle_all(env);
}

// SHARED RESERVATIONS
// A VF's SQE read waits behind a PF data read held on the port by ARREADY low, first at its CC.EN clear, then at
// its bus master enable drop. The read is discarded unshown, and the PF's heads and grants must go on.
bool sriov_fetch_drop(Env& env, const Args&) {
  const int count = 3;
  const uint32_t vf = 1;
  std::vector<uint16_t> sqs = queue_list(4);
  if (!bring_up(env, count, 8, 9, 4, 64, 64)) return false;
  Controller& pf = env.pf();
  Controller& target = env.fn(vf);
  Controller& other = env.fn(2);
  HostWatch watch;
  Tally tally;
  tally.strict = 1u | 4u;
  tally.hook(env);
  AbortAlls aborts;
  aborts.hook(env);
  // ARREADY is held low through the host model, so that the model and the design see the same handshakes.
  const double ar_ready = env.mem->config.ar_ready;
  auto hold_ar = [&env, ar_ready](bool hold) { env.mem->config.ar_ready = hold ? 0.0 : ar_ready; };
  uint64_t vf_reads = 0;
  env.on_host_ar = [&vf_reads](const AxiAx& ax, uint64_t) {
    if (is_sqe_id(ax.id) && ax.user == vf) vf_reads++;
  };
  env.on_cycle = [&] { watch.sample(env); };
  env.ftl->config.chunk_min = env.ftl->config.chunk_max = 4096;
  // Every slot is free before the drops, so a shortfall at the end is theirs
  if (!all_slots_back(env, count, sqs, "before the dropped fetches")) return false;
  tally.cqes.fill(0);

  for (int round = 0; round < 2; ++round) {
    bool bme = round == 1;
    const char* what = bme ? "bus master enable drop" : "CC.EN clear";

    // PF writes of 16 KiB at the FTL with their data reads under way, then a PF read held on the port
    for (uint16_t sqid : {1, 2}) {
      for (int i = 0; i < 6; ++i) pf.post_rw(sqid, op::kWrite, 1, any_slba(pf, 1, 31), 31, 0);
      pf.driver->ring(sqid);
    }
    tally.posted[0] += 12;
    auto dispatched = [&pf] {
      for (auto& kv : pf.ref->commands)
        if (kv.second.sqid && !kv.second.ftl_seen) return false;
      return true;
    };
    if (!env.run_until(dispatched, 50000, "the FTL to take the PF's writes")) return false;
    // ARREADY of the current cycle was drawn before the hold, so the read is taken only once it is low
    hold_ar(true);
    if (!env.run_until([&] { return env.pins.host.ar_valid && !env.pins.host.ar_ready; }, 50000,
                       "a PF read on the port"))
      return false;
    AxiAx shown = env.pins.host.ar;
    if (shown.user == vf) TB_ERROR("%s: the read held on the port is the VF's", what);

    // The VF's SQE read is granted behind it
    uint64_t reads = vf_reads, alls = aborts.of[vf];
    for (int i = 0; i < 4; ++i) random_command(target, 1, 8192);
    uint64_t rung = 0;
    {
      BarMaster::Scope scope(*env.bar, vf);
      HostDriver::Sq& sq = target.driver->sqs.at(1);
      sq.rung = sq.tail;
      target.ref->sq_doorbell(1, sq.tail);
      env.bar->write32_accepted(target.driver->sq_doorbell_addr(1), sq.tail, [&rung](uint64_t cycle) { rung = cycle; });
    }
    if (!env.run_until([&] { return rung != 0; }, 20000, "the VF doorbell")) return false;
    env.run(60);
    if (!env.pins.host.ar_valid || env.pins.host.ar.addr != shown.addr || env.pins.host.ar.id != shown.id)
      TB_ERROR("%s: the read held on the port changed while ARREADY was low", what);

    if (!bme) {
      target.write_cc(kCcIdle);
      if (!env.run_until([&] { return aborts.of[vf] > alls; }, 20000, "the VF's abort-all")) return false;
      env.run(100);
      hold_ar(false);
      if (poll_csts(target, [](uint32_t v) { return (v & 1) == 0; }, 100000, "CSTS.RDY to fall") == ~0u)
        return false;
      drained(watch, target, "CSTS.RDY has fallen");
      target.ref->drain_ended();
    } else {
      size_t events = env.fw->events.size();
      target.set_bus_master(false);
      env.run(100);
      hold_ar(false);
      const FwEvent* event = wait_event(
          env, events, [](const FwEvent& e) { return e.code == 10; }, 20000, "event 10 for the VF's read");
      if (!event) return false;
      if (event->fn != vf || (event->info & 1))
        TB_ERROR("event 10 of function %u with information %u, expected function %u and a read", event->fn,
                 event->info, vf);
      uint32_t csts = poll_csts(target, [](uint32_t v) { return (v & 2) != 0; }, 20000, "CSTS.CFS of the VF");
      if (csts == ~0u) return false;
      if (!(csts & 1)) TB_ERROR("CSTS.RDY of the VF fell at its fatal error, before CC.EN was cleared");
      if (pf.bar_read32(bar::kCsts) & 2) TB_ERROR("CSTS.CFS of the PF set by the VF's fatal error");
      target.write_cc(kCcIdle);
      if (poll_csts(target, [](uint32_t v) { return (v & 1) == 0; }, 100000, "CSTS.RDY to fall") == ~0u)
        return false;
      drained(watch, target, "CSTS.RDY has fallen");
      target.ref->drain_ended();
      if (target.bar_read32(bar::kCsts) & 2) TB_ERROR("CSTS.CFS of the VF still set after its drain ended");
      target.set_bus_master(true);
    }
    if (vf_reads != reads) TB_ERROR("%s: %" PRIu64 " SQE reads of the VF were shown", what, vf_reads - reads);
    if (aborts.of[vf] != alls + 1)
      TB_ERROR("%s: %" PRIu64 " abort-all requests for the VF, expected 1", what, aborts.of[vf] - alls);

    // PF heads keep moving: more single-entry fetches than grants may wait behind a VF read that never returns
    for (int i = 0; i < 48; ++i) {
      flush_on(pf, 3);
      pf.driver->ring(3);
      tally.posted[0]++;
      env.run(30);
    }
    load(other, {1, 2}, 16, &tally);
    if (!env.wait_idle(600000)) return false;

    watch.reopen(vf);
    if (!enable_pairs(target, 4, 64, 64)) return false;
    load(target, sqs, 8);
    if (!env.wait_idle(300000)) return false;
    // Slots after each drop, so a shortfall names its case. The run goes on to the next case.
    auto counted = tally.cqes;
    all_slots_back(env, count, sqs, what);
    if (!env.wait_idle(300000)) return false;
    tally.cqes = counted;
  }
  env.on_host_ar = nullptr;
  tally.check();

  // Idle with every slot, fetch tag and mailbox entry free
  if (!all_slots_back(env, count, sqs, "after the dropped fetches")) return false;
  if (!fetch_tags_free(env, pf, 4, "fetch_drop")) return false;
  if (!mailbox_room_exact(env, target, "sriov_fetch_drop")) return false;
  if (!full_depth(env, count, sqs)) return false;
  env.on_cycle = nullptr;
  env.on_fn_cqe = nullptr;
  return settle_all(env);
}

// An admin SQE of a VF is read, slowly, when the VF's FLR starts. Its mailbox room must come back.
bool sriov_admin_reset_room(Env& env, const Args&) {
  const int count = 4;
  std::vector<uint16_t> sqs = queue_list(2);
  if (!bring_up(env, count, 8, 9, 2, 32, 32)) return false;
  HostWatch watch;
  env.on_cycle = [&] { watch.sample(env); };
  int slow = -1;
  uint64_t admin_read = 0;
  auto slow_admin = [&env, &slow](const AxiAx& ax) {
    int sqid = -1;
    Controller* owner = slow >= 0 && is_sqe_id(ax.id) ? env.sq_owner(ax.addr, &sqid) : nullptr;
    return owner && int(owner->fn) == slow && sqid == 0;
  };
  env.mem->read_latency_hook = [slow_admin](const AxiAx& ax, uint64_t latency) {
    return slow_admin(ax) ? std::max<uint64_t>(latency, 2000) : latency;
  };
  env.on_host_ar = [&](const AxiAx& ax, uint64_t cycle) {
    if (!admin_read && slow_admin(ax)) admin_read = cycle;
  };

  for (int round = 0; round < 5; ++round) {
    uint32_t vf = 1 + uint32_t(round) % 3;
    Controller& target = env.fn(vf);
    for (uint32_t f = 0; f < uint32_t(count); ++f)
      if (f != vf) load(env.fn(f), sqs, 8);
    // One admin SQE, or two in one doorbell on odd rounds, so two mailbox entries are reserved at once
    slow = int(vf);
    admin_read = 0;
    int entries = round % 2 ? 2 : 1;
    for (int i = 0; i < entries; ++i)
      target.driver->post(0, make_admin(op::kGetFeatures, target.driver->next_cid(0), 0x07, 0));
    target.driver->ring(0);
    if (!env.run_until([&] { return admin_read != 0; }, 20000, "the VF's admin SQE read")) return false;
    env.run(env.rng.range(0, 300));
    if (!target.flr()) return false;
    TB_INFO("round %d: FLR of function %u ended %" PRIu64 " cycles after its admin SQE read", round, vf,
            env.cycle - admin_read);
    slow = -1;
    check_flr_state(target, target.ref->vec_count());
    if (!env.wait_idle(300000)) return false;
    watch.reopen(vf);
    if (!enable_pairs(target, 2, 32, 32)) {
      // Whether admin commands of another function still run tells a lost mailbox room from a VF fault.
      uint16_t probe = post_admin(env.pf(), op::kGetFeatures, 0x07);
      Cqe cqe;
      if (!env.pf().wait_cqe(0, probe, 50000, &cqe))
        TB_ERROR("round %d: after the FLR of function %u no admin command of the PF completes either", round, vf);
      return false;
    }
  }
  env.mem->read_latency_hook = nullptr;
  env.on_host_ar = nullptr;

  // Admin commands of every function, four in each doorbell, with slow firmware
  env.fw->config.answer_delay_min = 200;
  env.fw->config.answer_delay_max = 600;
  std::vector<std::vector<uint16_t>> cids(count);
  for (int f = 0; f < count; ++f) {
    Controller& c = env.fn(uint32_t(f));
    for (int i = 0; i < 4; ++i) {
      cids[size_t(f)].push_back(c.driver->next_cid(0));
      c.driver->post(0, make_admin(op::kGetFeatures, cids[size_t(f)].back(), 0x07, 0));
    }
    c.driver->ring(0);
  }
  for (int f = 0; f < count; ++f)
    for (uint16_t cid : cids[size_t(f)])
      if (!env.fn(uint32_t(f)).wait_cqe(0, cid, 300000)) return false;
  env.fw->config.answer_delay_min = 10;
  env.fw->config.answer_delay_max = 200;
  if (!mailbox_room_exact(env, env.fn(1), "sriov_admin_reset_room")) return false;
  env.on_cycle = nullptr;
  return settle_all(env);
}

// Eight functions each with one Asynchronous Event Request parked by firmware, then a normal shutdown of each.
bool sriov_aer_shutdown(Env& env, const Args&) {
  const int count = 8;
  std::vector<uint16_t> sqs = {1};
  if (!bring_up(env, count, 8, 9, 1, 64, 64)) return false;
  HostWatch watch;
  env.on_cycle = [&] { watch.sample(env); };
  env.fw->park_hook = [](const Sqe& sqe) { return sqe.opcode() == op::kAsyncEvent; };
  std::vector<uint16_t> aer(count);
  for (int f = 0; f < count; ++f) {
    Controller& c = env.fn(uint32_t(f));
    aer[size_t(f)] = c.driver->next_cid(0);
    c.driver->post(0, make_admin(op::kAsyncEvent, aer[size_t(f)], 0, 0));
    c.driver->ring(0);
  }
  if (!env.run_until([&] { return env.fw->parked() == size_t(count); }, 50000, "every AER to be parked")) return false;
  for (int f = 0; f < count; ++f)
    if (env.fw->parked(uint32_t(f)) != 1)
      TB_ERROR("function %d has %zu parked commands", f, env.fw->parked(uint32_t(f)));
  for (int f = 0; f < count; ++f) load(env.fn(uint32_t(f)), sqs, 16);
  if (!wait_io_all(env, 300000)) return false;

  // Each function shuts down in turn while the ones still up run I/O
  std::vector<uint32_t> order;
  for (int f = 0; f < count; ++f) order.push_back(uint32_t(f));
  for (size_t i = order.size() - 1; i > 0; --i) std::swap(order[i], order[env.rng.range(0, i)]);
  uint32_t down = 0;
  for (uint32_t f : order) {
    Controller& c = env.fn(f);
    c.write_cc(kCcEnable | kShnNormal);
    down |= 1u << f;
    for (uint32_t g = 0; g < uint32_t(count); ++g)
      if (!((down >> g) & 1)) load(env.fn(g), sqs, 8);
    uint32_t csts = poll_csts(c, [](uint32_t v) { return shst(v) == 2; }, 100000, "CSTS.SHST to read 10b");
    if (csts == ~0u) return false;
    env.mem->close_gate(f, "CSTS.SHST reads 10b");
    watch.close(env, f, "CSTS.SHST reads 10b");
    if (!(csts & 1)) TB_ERROR("function %u: CSTS.RDY fell in a normal shutdown", f);
    if (c.driver->done.count(RefModel::key(0, aer[f]))) TB_ERROR("function %u: its parked AER got a CQE", f);
    if (!env.fw->parked_cid(aer[f], f)) TB_ERROR("function %u: firmware no longer holds its parked AER", f);
    if (!wait_io_all(env, 300000)) return false;
  }

  // CC.EN clear of each collects its parked AER
  for (uint32_t f : order) {
    Controller& c = env.fn(f);
    if (!c.disable()) return false;
    if (env.fw->parked(f)) TB_ERROR("function %u: CSTS.RDY fell while firmware still parks its AER", f);
    if (size_t held = c.forget("CSTS.RDY has fallen", false))
      TB_ERROR("function %u: CSTS.RDY fell while firmware holds %zu of its admin commands", f, held);
  }
  env.fw->park_hook = nullptr;
  for (int f = 0; f < count; ++f) {
    watch.reopen(uint32_t(f));
    if (!enable_pairs(env.fn(uint32_t(f)), 1, 64, 64)) return false;
  }
  if (!all_slots_back(env, count, sqs, "after the shutdowns")) return false;
  env.on_cycle = nullptr;
  return settle_all(env);
}

// HMB requests of the PF, kept apart by descriptor, each with the answers allowed at the time it is answered.
class HmbRun {
 public:
  explicit HmbRun(Env& env) : env_(env) {}

  uint64_t list = 0;
  std::vector<uint64_t> buffers, sizes;
  std::set<uint32_t> allowed = {kXferOk};
  std::array<uint64_t, 5> answers{};
  bool active = false;  // issue while fewer than four are open

  size_t open() const { return busy_.size(); }

  // Descriptors of one to three 4 KiB pages in the PF's pages, readable and writable by the PF only
  void build(uint32_t count) {
    Controller& pf = env_.pf();
    list = pf.driver->alloc_pages(1);
    for (uint32_t i = 0; i < count; ++i) {
      uint32_t units = uint32_t(env_.rng.range(1, 3));
      uint64_t bytes = uint64_t(units) * kPage;
      uint64_t buffer = pf.driver->alloc_pages(units);
      for (uint64_t b = 0; b < bytes; ++b) env_.mem->write8(buffer + b, uint8_t(env_.rng.next()));
      buffers.push_back(buffer);
      sizes.push_back(bytes);
      env_.mem->write64(list + 16 * i, buffer);
      env_.mem->write64(list + 16 * i + 8, units);
    }
    grant();
  }

  // The PF's grants go with its drain, so they are made again before the HMB serves anew.
  void grant() {
    for (size_t i = 0; i < buffers.size(); ++i) env_.mem->grant(buffers[i], sizes[i], kAccessRead | kAccessWrite, 0);
    env_.mem->grant(list, 16ull * buffers.size(), kAccessRead, 0);
  }

  void tick() {
    if (active && open() < 4) issue();
  }

  void issue() {
    std::vector<uint32_t> free;
    for (uint32_t i = 0; i < buffers.size(); ++i)
      if (!busy_.count(i)) free.push_back(i);
    if (free.empty()) return;
    uint32_t index = free[env_.rng.range(0, free.size() - 1)];
    uint32_t length = uint32_t(env_.rng.range(1, std::min<uint64_t>(sizes[index], 4096)));
    uint64_t offset = env_.rng.range(0, sizes[index] - length);
    bool to_host = env_.rng.chance(0.5);
    uint64_t addr = buffers[index] + offset;
    FtlModel::AdminTransfer t;
    t.fn = 0;
    t.slot = uint32_t(env_.rng.range(0, env_.build.slots - 1));
    t.hmb = true;
    t.to_host = to_host;
    t.offset = uint64_t(index) << 32 | offset;
    t.total = length;
    std::vector<uint8_t> expect(length);
    if (to_host) {
      for (uint8_t& b : expect) b = uint8_t(env_.rng.next());
      t.data = expect;
    } else {
      env_.mem->read(addr, expect.data(), length);
    }
    busy_.insert(index);
    t.done = [this, index, length, addr, to_host, expect](uint32_t status, const std::vector<uint8_t>& bytes) {
      busy_.erase(index);
      answers[std::min<uint32_t>(status, 4)]++;
      if (!allowed.count(status)) {
        TB_ERROR("HMB %s of descriptor %u answered with status %u", to_host ? "write" : "read", index, status);
        return;
      }
      if (status != kXferOk) return;
      uint32_t bad = 0;
      for (uint32_t i = 0; i < length; ++i) bad += (to_host ? env_.mem->read8(addr + i) : bytes[i]) != expect[i];
      if (bad)
        TB_ERROR("HMB %s of descriptor %u: %u of %u bytes wrong", to_host ? "write" : "read", index, bad, length);
      env_.data_bytes_checked += length;
    };
    env_.ftl->admin_transfer(t);
  }

  bool enable() {
    bool done = false;
    env_.fw->hmb_enable(list, uint32_t(buffers.size()), 0, [&done] { done = true; });
    return env_.run_until([&] { return done; }, 50000, "HMB_CTRL[1] to clear after the enable");
  }

 private:
  Env& env_;
  std::set<uint32_t> busy_;
};

// A PF CC.EN clear with the HMB on, HMB requests in flight and two VFs running.
bool sriov_pf_hmb_drain(Env& env, const Args&) {
  const int count = 3;
  std::vector<uint16_t> sqs = queue_list(2);
  if (!need_functions(env, count)) return false;
  if (!env.build.hmb) {
    TB_ERROR("this test needs the HMB");
    return false;
  }
  if (!bring_up(env, count, 8, 9, 2, 64, 64)) return false;
  Controller& pf = env.pf();
  HostWatch watch;
  HmbRun hmb(env);
  hmb.build(8);
  env.on_cycle = [&] {
    watch.sample(env);
    hmb.tick();
  };
  Tally tally;
  tally.strict = 2u | 4u;
  tally.hook(env);
  if (!hmb.enable()) return false;

  for (int round = 0; round < 2; ++round) {
    hmb.allowed = {kXferOk};
    hmb.active = true;
    for (int f = 0; f < count; ++f) load(env.fn(uint32_t(f)), sqs, 32, f ? &tally : nullptr);
    env.run(env.rng.range(500, 3000));

    // No HMB request waits to be sent when the drain starts, so each one in flight was taken before it.
    hmb.active = false;
    if (!env.run_until([&] { return env.ftl->admin_waiting() == 0; }, 20000, "the HMB requests to be sent"))
      return false;
    TB_INFO("round %d: PF CC.EN clear with %zu HMB requests open, %zu PF commands open", round, hmb.open(),
            pf.ref->commands.size());
    hmb.allowed = {kXferOk, kXferAborted};
    if (!pf.disable()) return false;
    drained(watch, pf, "the PF's CSTS.RDY has fallen");
    hmb.grant();
    if (!env.run_until([&] { return hmb.open() == 0; }, 20000, "the HMB requests of the drain")) return false;
    uint32_t control = fw_read32(env, fwreg::kHmbCtrl);
    if (control & 1) TB_ERROR("HMB_CTRL reads 0x%x after the PF's drain, enable still set", control);

    // HMB requests made for VF commands now fail as disabled
    size_t events = env.fw->events.size();
    hmb.allowed = {kXferProtocol};
    for (int i = 0; i < 4; ++i) hmb.issue();
    if (!env.run_until([&] { return hmb.open() == 0; }, 20000, "the HMB requests while disabled")) return false;
    if (!wait_event(env, events, [](const FwEvent& e) { return e.code == 8 && e.info == 1; }, 5000,
                    "event 8 for an HMB request while disabled"))
      return false;
    if (!env.wait_idle(600000)) return false;

    watch.reopen(0);
    if (!enable_pairs(pf, 2, 64, 64)) return false;
    hmb.allowed = {kXferOk};
    if (!hmb.enable()) return false;
  }
  hmb.active = true;
  for (int f = 0; f < count; ++f) load(env.fn(uint32_t(f)), sqs, 16, f ? &tally : nullptr);
  env.run(2000);
  hmb.active = false;
  if (!env.wait_idle(600000)) return false;
  std::printf("sriov_pf_hmb_drain: HMB answers %" PRIu64 " ok, %" PRIu64 " aborted, %" PRIu64 " disabled\n",
              hmb.answers[kXferOk], hmb.answers[kXferAborted], hmb.answers[kXferProtocol]);
  if (!hmb.answers[kXferOk]) TB_ERROR("no HMB request was served");
  tally.check();
  env.on_cycle = nullptr;
  env.on_fn_cqe = nullptr;
  return settle_all(env);
}

// EVENTS AND VECTORS
// Events of one function and code since `from`, with the count of each one that FW_EVENT_COUNT gave.
std::vector<const FwEvent*> events_of(Env& env, size_t from, uint32_t fn, uint32_t code) {
  std::vector<const FwEvent*> list;
  for (size_t i = from; i < env.fw->events.size(); ++i)
    if (env.fw->events[i].fn == fn && env.fw->events[i].code == code) list.push_back(&env.fw->events[i]);
  return list;
}

// Invalid doorbell events that one event of each kind per function stands for.
bool expect_merged(Env& env, size_t from, uint32_t fn, uint32_t code, uint64_t writes, const char* what) {
  std::vector<const FwEvent*> list = events_of(env, from, fn, code);
  uint64_t covered = 0;
  bool saturated = false;
  for (const FwEvent* event : list) {
    covered += 1 + event->count;
    saturated |= event->count == 15;
  }
  TB_INFO("%s: %zu events of function %u code %u cover %" PRIu64 " of %" PRIu64 " writes", what, list.size(), fn, code,
          covered, writes);
  if (list.empty() || covered > writes || (!saturated && covered != writes)) {
    TB_ERROR("%s: %zu events of function %u code %u cover %" PRIu64 " writes, expected %" PRIu64, what, list.size(), fn,
             code, covered, writes);
    return false;
  }
  return true;
}

// An invalid-doorbell flood from VF 1 beside events of the other functions. Held events merge per function and
// code, so the queue of 16 loses none, and FW_EVENT_COUNT gives how many were merged.
bool sriov_event_flood(Env& env, const Args&) {
  const int count = 8;
  if (!bring_up(env, count, 8, 9, 1, 32, 32)) return false;
  Controller& flooder = env.fn(1);
  auto flood = [&](int writes) {
    BarMaster::Scope scope(*env.bar, 1);
    for (int i = 0; i < writes; ++i) env.bar->write32(flooder.driver->sq_doorbell_addr(5), uint32_t(i + 1));
  };
  // A CQ head doorbell of a CQ that does not exist, and an SQ tail doorbell of an SQ that does not exist
  auto others = [&](uint32_t fn) {
    Controller& c = env.fn(fn);
    BarMaster::Scope scope(*env.bar, fn);
    env.bar->write32(c.driver->cq_doorbell_addr(3), 1);
    env.bar->write32(c.driver->sq_doorbell_addr(4), 2);
  };
  auto quiet = [&] {
    env.bar_quiet();
    env.run(300);
  };
  auto lost = [&](const char* what) {
    uint32_t value = fw_read32(env, fwreg::kEventLost);
    if (value & 1) TB_ERROR("%s: FW_EVENT_LOST set", what);
  };

  // Ten writes held with events of two other functions: one event each
  env.fw->hold_events = true;
  size_t from = env.fw->events.size();
  flood(10);
  others(0);
  {
    // A write of one byte of INTMS, which is event 7
    BarMaster::Scope scope(*env.bar, 2);
    env.bar->write_strobed(bar::kIntms, uint64_t(1) << 32, 0x10, nullptr);
  }
  quiet();
  env.fw->hold_events = false;
  auto seen = [&](uint32_t fn, uint32_t code) { return !events_of(env, from, fn, code).empty(); };
  if (!env.run_until([&] { return seen(1, 1) && seen(0, 1) && seen(0, 2) && seen(2, 7); }, 20000,
                     "the held events to be read"))
    return false;
  env.run(2000);
  expect_merged(env, from, 1, 1, 10, "ten held writes");
  for (auto kind : {std::make_pair(0u, 1u), std::make_pair(0u, 2u), std::make_pair(2u, 7u)}) {
    std::vector<const FwEvent*> list = events_of(env, from, kind.first, kind.second);
    if (list.size() != 1 || list[0]->count != 0)
      TB_ERROR("function %u code %u: %zu events after one write, expected one with no merge", kind.first, kind.second,
               list.size());
  }
  lost("ten held writes");

  // Forty writes held with two events of each other function: fifteen entries, none lost
  env.fw->hold_events = true;
  from = env.fw->events.size();
  flood(20);
  for (uint32_t f = 0; f < uint32_t(count); ++f)
    if (f != 1) others(f);
  flood(20);
  quiet();
  uint64_t read_count = 0;
  env.fw->hold_events = false;
  if (!env.run_until([&] { return env.fw->events.size() >= from + 15; }, 40000, "the fifteen held events"))
    return false;
  env.run(2000);
  read_count = env.fw->events.size() - from;
  if (read_count != 15) TB_ERROR("%" PRIu64 " events read after the held flood, expected 15", read_count);
  expect_merged(env, from, 1, 1, 40, "forty held writes");
  for (const FwEvent* event : events_of(env, from, 1, 1))
    if (event->count != 15) TB_ERROR("forty held writes: FW_EVENT_COUNT %u, expected 15 (saturated)", event->count);
  for (uint32_t f = 0; f < uint32_t(count); ++f) {
    if (f == 1) continue;
    if (events_of(env, from, f, 1).size() != 1 || events_of(env, from, f, 2).size() != 1)
      TB_ERROR("function %u: its two events did not come through beside the flood", f);
  }
  lost("forty held writes");

  // Forty writes read as they come, with an event of VF 3 in the middle
  from = env.fw->events.size();
  flood(20);
  others(3);
  flood(20);
  quiet();
  env.run(3000);
  expect_merged(env, from, 1, 1, 40, "forty writes read as they come");
  if (events_of(env, from, 3, 1).size() != 1 || events_of(env, from, 3, 2).size() != 1)
    TB_ERROR("function 3: its events did not come through beside the flood");
  lost("forty writes read as they come");

  // The queues still run
  for (int f = 0; f < count; ++f) load(env.fn(uint32_t(f)), {1}, 8);
  return settle_all(env);
}

// Vectors that join a function's range are reset before it can use them, and vectors that stay keep their state.
bool sriov_vector_join(Env& env, const Args&) {
  if (!need_functions(env, 2)) return false;
  env.reset();
  Controller& pf = env.pf();
  Controller& vf = env.fn(1);
  pf.ref->res = FnResources{1, 8, 0, 11, 0xf};
  vf.ref->res = FnResources{9, 8, 0, 0, attach_of(1)};
  for (int f = 2; f < env.functions(); ++f) env.fn(uint32_t(f)).ref->res = FnResources();
  if (!env.setup_functions()) return false;

  // PF vectors 5 and 9 pending with their masks set, 6 and 10 programmed and open
  if (!enable_pairs(pf, 1, 32, 32)) return false;
  if (!pf.create_cq(5, 32, 5) || !pf.create_sq(5, 32, 5) || !pf.create_cq(6, 32, 9) || !pf.create_sq(6, 32, 6)) {
    TB_ERROR("PF queue pairs 5 and 6 not created");
    return false;
  }
  pf.driver->program_vector(6, false);
  pf.driver->program_vector(10, false);
  pf.driver->mask_vector(5, true);
  pf.driver->mask_vector(9, true);
  env.bar_quiet();
  load(pf, {5, 6}, 3);
  if (!env.wait_idle(200000)) return false;
  env.run(200);
  uint32_t pba = pf.bar_read32(bar::kMsixPba);
  if (((pba >> 5) & 1) != 1 || ((pba >> 9) & 1) != 1) TB_ERROR("PF PBA 0x%x, vectors 5 and 9 should pend", pba);
  if (!pf.check_interrupts()) return false;
  if (!pf.disable()) return false;
  pf.forget("CSTS.RDY has fallen", false);

  // The PF keeps vectors 0 to 4, and vectors 5 to 8 join VF 1
  resource_write(env, 0, fwreg::kFnVectors, range_value(0, 5), true, "FN_VECTORS of the PF shrunk to 0 to 4");
  resource_write(env, 1, fwreg::kFnVectors, range_value(5, 4), true, "FN_VECTORS of VF 1 at 5 to 8");
  pf.ref->res.vec_count = 5;
  vf.ref->res.vec_base = 5;
  vf.ref->res.vec_count = 4;
  // A message of the PF's old entries, under any function, is now a write outside every region.
  for (uint32_t v = 5; v < 11; ++v) {
    if (pf.ref->vectors[v].programmed) env.mem->revoke(pf.ref->vectors[v].address, 4, kAccessWrite);
    pf.ref->vectors[v] = RefModel::Vector();
    pf.ref->vectors[v].masked = true;
  }
  auto check_reset = [&](uint32_t local, const char* what) {
    uint32_t entry = bar::kMsixTable + 16 * local;
    uint32_t low = vf.bar_read32(entry), high = vf.bar_read32(entry + 4), data = vf.bar_read32(entry + 8);
    uint32_t control = vf.bar_read32(entry + 12);
    if (low || high || data)
      TB_ERROR("%s: VF 1 vector %u reads 0x%x 0x%x 0x%x, expected zero", what, local, low, high, data);
    if (!(control & 1)) TB_ERROR("%s: VF 1 vector %u is not masked", what, local);
    if ((vf.bar_read32(bar::kMsixPba) >> local) & 1) TB_ERROR("%s: VF 1 PBA bit %u set", what, local);
  };
  for (uint32_t v = 0; v < 4; ++v) check_reset(v, "vectors 5 to 8 joined VF 1");
  for (uint32_t v : {5u, 6u, 9u}) {
    uint32_t low = pf.bar_read32(bar::kMsixTable + 16 * v);
    if (low) TB_ERROR("PF MSI-X entry %u past its count reads 0x%x", v, low);
  }
  if (uint32_t left = pf.bar_read32(bar::kMsixPba) >> 5) TB_ERROR("PF PBA bits past its count read 0x%x", left);

  // VF 1 uses them, and the PF runs on its own vectors
  if (!enable_pairs(vf, 2, 32, 32)) return false;
  if (!enable_pairs(pf, 2, 32, 32)) return false;
  load(vf, {1, 2}, 16);
  load(pf, {1, 2}, 16);
  if (!settle_all(env)) return false;

  // VF 1 grows to 5 to 10: 9 and 10, the PF's once, join it, and its own keep their entries
  if (!vf.disable()) return false;
  vf.forget("CSTS.RDY has fallen", false);
  resource_write(env, 1, fwreg::kFnVectors, range_value(5, 6), true, "FN_VECTORS of VF 1 grown to 5 to 10");
  vf.ref->res.vec_count = 6;
  for (uint32_t v = 4; v < 6; ++v) {
    vf.ref->vectors[v] = RefModel::Vector();
    vf.ref->vectors[v].masked = true;
  }
  for (uint32_t v = 4; v < 6; ++v) check_reset(v, "vectors 9 and 10 joined VF 1");
  for (uint32_t v = 0; v < 3; ++v) {
    const RefModel::Vector& kept = vf.ref->vectors[v];
    if (!kept.programmed) continue;
    uint32_t low = vf.bar_read32(bar::kMsixTable + 16 * v);
    if (low != uint32_t(kept.address))
      TB_ERROR("VF 1 vector %u reads address 0x%x after its range grew, expected 0x%x", v, low, uint32_t(kept.address));
  }
  if (!enable_pairs(vf, 2, 32, 32)) return false;
  if (!vf.create_cq(3, 32, 5) || !vf.create_sq(3, 32, 3)) {
    TB_ERROR("VF 1 queue pair 3 on local vector 5 not created");
    return false;
  }
  load(vf, {1, 2, 3}, 16);
  load(pf, {1, 2}, 8);
  return settle_all(env);
}

// RELEASE 1.0 RULES ON A VF
bool expect_status(Controller& c, uint16_t sqid, uint16_t cid, Status want, const char* what, Cqe* out = nullptr) {
  Cqe cqe;
  if (!c.wait_cqe(sqid, cid, 300000, &cqe)) {
    TB_ERROR("function %u: no CQE for %s", c.fn, what);
    return false;
  }
  if (out) *out = cqe;
  if (cqe.status.same_code(want)) return true;
  TB_ERROR("function %u: %s ended with sct %u sc 0x%02x, expected sct %u sc 0x%02x", c.fn, what, cqe.status.sct,
           cqe.status.sc, want.sct, want.sc);
  return false;
}

// VF 1 goes through Delete I/O SQ under traffic, Abort and its limit, a full CQ on a masked vector, invalid
// doorbells and a CC.EN clear in mid-traffic, while the PF and VF 2 keep their queues busy.
bool sriov_vf_traffic_rules(Env& env, const Args&) {
  const int count = 3;
  const uint32_t vf = 1;
  std::vector<uint16_t> sqs = queue_list(3);
  if (!bring_up(env, count, 8, 9, 3, 32, 32)) return false;
  Controller& target = env.fn(vf);
  Controller& pf = env.pf();
  Tally tally;
  tally.strict = 1u | 4u;
  tally.hook(env);
  auto beside = [&](uint32_t per_sq) {
    load(pf, sqs, per_sq, &tally);
    load(env.fn(2), sqs, per_sq, &tally);
  };

  // Delete I/O SQ 2 under traffic, then its doorbell, then the SQ again
  env.ftl->config.cpl_delay_max = 1500;
  load(target, sqs, 24);
  beside(16);
  env.run(env.rng.range(200, 2000));
  size_t events = env.fw->events.size();
  uint16_t deleting = post_admin(target, op::kDeleteSq, 2);
  target.ref->delete_sq_rung(2);
  load(target, {1, 3}, 4);
  beside(4);
  if (!expect_status(target, 0, deleting, generic(sc::kSuccess), "Delete I/O SQ 2 under traffic")) return false;
  {
    BarMaster::Scope scope(*env.bar, vf);
    env.bar->write32(target.driver->sq_doorbell_addr(2), 1);
  }
  doorbell_event(env, events, vf, 1, 2, 1, false, "tail doorbell of the deleted SQ 2");
  env.ftl->config.cpl_delay_max = 40;
  if (!target.create_sq(2, 32, 2)) {
    TB_ERROR("function 1: Create I/O SQ 2 after its Delete failed");
    return false;
  }
  if (!env.wait_idle(400000)) return false;

  // Abort: the VF's limit of one, beside an Abort of the PF, and an SQID past the VF's count
  std::set<uint32_t> stalled;
  env.ftl->may_transfer = [&](const RefModel::Command& cmd) {
    return !stalled.count(cmd.fn << 24 | RefModel::key(cmd.sqid, cmd.cid));
  };
  auto stall = [&](Controller& c) -> RefModel::Command& {
    RefModel::Command& cmd = c.post_rw(1, op::kRead, 1, any_slba(c, 1, 7), 7, 0);
    stalled.insert(c.fn << 24 | RefModel::key(cmd.sqid, cmd.cid));
    c.driver->ring(1);
    return cmd;
  };
  // The PF's target ends aborted, so the PF is held to success again only after this step.
  tally.strict = 4u;
  uint16_t first = stall(target).cid, second = stall(target).cid, pf_target = stall(pf).cid;
  tally.posted[0]++;
  auto at_ftl = [&](Controller& c, uint16_t cid) {
    RefModel::Command* cmd = c.ref->find(1, cid);
    return cmd && cmd->ftl_seen;
  };
  if (!env.run_until([&] { return at_ftl(target, first) && at_ftl(target, second) && at_ftl(pf, pf_target); }, 50000,
                     "the FTL to take the Abort targets"))
    return false;
  env.ftl->hold_abort_answers = true;
  size_t requests = env.ftl->abort_requests.size();
  target.ref->find(1, first)->forced = generic(sc::kAbortRequested);
  uint16_t abort_one = post_admin(target, op::kAbort, 1 | uint32_t(first) << 16);
  target.ref->find(0, abort_one)->dw0_legal = {0};
  auto request_of = [&](uint32_t fn) {
    for (size_t i = requests; i < env.ftl->abort_requests.size(); ++i)
      if (env.ftl->abort_requests[i].fn == fn) return true;
    return false;
  };
  if (!env.run_until([&] { return request_of(vf); }, 50000, "the VF's abort request at the FTL")) return false;
  uint16_t abort_two = post_admin(target, op::kAbort, 1 | uint32_t(second) << 16);
  target.ref->find(0, abort_two)->forced = specific(sc::kAbortLimit);
  if (!expect_status(target, 0, abort_two, specific(sc::kAbortLimit), "a second Abort of a VF with one outstanding"))
    return false;
  pf.ref->find(1, pf_target)->forced = generic(sc::kAbortRequested);
  uint16_t abort_pf = post_admin(pf, op::kAbort, 1 | uint32_t(pf_target) << 16);
  pf.ref->find(0, abort_pf)->dw0_legal = {0};
  if (!env.run_until([&] { return request_of(0); }, 50000, "the PF's abort request beside the VF's full limit"))
    return false;
  env.ftl->hold_abort_answers = false;
  Cqe cqe;
  expect_status(target, 0, abort_one, generic(sc::kSuccess), "Abort of a VF command held by the FTL");
  expect_status(pf, 0, abort_pf, generic(sc::kSuccess), "Abort of a PF command held by the FTL");
  uint16_t past = post_admin(target, op::kAbort, 9 | uint32_t(5) << 16);
  target.ref->find(0, past)->dw0_legal = {1};
  if (expect_status(target, 0, past, generic(sc::kSuccess), "Abort of SQ 9, past the VF's count", &cqe) &&
      !(cqe.dw0 & 1))
    TB_ERROR("function 1: Abort of SQ 9 past its count has DW0 0x%x, bit 0 expected", cqe.dw0);
  stalled.clear();
  if (!env.wait_idle(300000)) return false;
  env.ftl->may_transfer = nullptr;
  tally.strict = 1u | 4u;

  // A CQ of 8 entries that fills while its vector is masked, then is unmasked and drained
  if (!target.create_cq(4, 8, 4) || !target.create_sq(4, 32, 4)) {
    TB_ERROR("function 1: queue pair 4 not created");
    return false;
  }
  target.driver->cqs.at(4).consume = false;
  target.driver->mask_vector(4, true);
  env.bar_quiet();
  for (int i = 0; i < 12; ++i) random_command(target, 4, 8192);
  target.driver->ring(4);
  beside(8);
  load(target, {1}, 8);
  if (!env.run_until([&] { return target.ref->vectors[4].cqes >= 7; }, 300000, "the VF's CQ 4 to fill")) return false;
  auto others_done = [&] {
    return !io_open(pf) && !io_open(env.fn(2)) && !open_on(target, 1);
  };
  if (!env.run_until(others_done, 300000, "the other queues beside the full CQ")) return false;
  env.run(3000);
  if (target.ref->vectors[4].cqes != 7)
    TB_ERROR("function 1: %" PRIu64 " CQEs on CQ 4 of 8 entries", target.ref->vectors[4].cqes);
  if (!((target.bar_read32(bar::kMsixPba) >> 4) & 1)) TB_ERROR("function 1: PBA bit 4 clear with CQ 4 full and masked");
  target.driver->mask_vector(4, false);
  target.driver->cqs.at(4).consume = true;
  if (!settle_all(env, 400000)) return false;

  // Invalid doorbells: an SQ tail at the size, a CQ head outside the posted entries
  events = env.fw->events.size();
  const RefModel::CqState& cq = target.ref->cqs.at(1);
  uint32_t head = (cq.tail + 3) % cq.size;
  {
    BarMaster::Scope scope(*env.bar, vf);
    env.bar->write32(target.driver->sq_doorbell_addr(1), 32);
    env.bar->write32(target.driver->cq_doorbell_addr(1), head);
  }
  doorbell_event(env, events, vf, 1, 1, 32, true, "SQ 1 tail doorbell at the queue size");
  doorbell_event(env, events, vf, 2, 1, head, true, "CQ 1 head doorbell outside the posted entries");
  load(target, sqs, 8);
  if (!env.wait_idle(300000)) return false;

  // CC.EN clear in mid-traffic and a fresh start
  load(target, sqs, 24);
  beside(16);
  env.run(env.rng.range(200, 3000));
  if (!target.disable()) return false;
  target.forget("CSTS.RDY has fallen", false);
  if (!env.wait_idle(400000)) return false;
  if (!enable_pairs(target, 3, 32, 32)) return false;
  load(target, sqs, 16);
  beside(8);
  if (!env.wait_idle(400000)) return false;
  tally.check();
  env.on_fn_cqe = nullptr;
  return settle_all(env);
}

// TWO DRAINS
// Polls CSTS.RDY of `c` every 16 cycles from inside a wait, true once it reads 0.
bool ready_low(Controller& c) { return c.env.cycle % 16 == 0 && !(c.bar_read32(bar::kCsts) & 1); }

// VF 1 CC.EN clear and VF 2 FLR at once, then a PF FLR during the drain of VF 3, with traffic on every function.
bool sriov_two_drains(Env& env, const Args&) {
  const int count = 4;
  std::vector<uint16_t> sqs = queue_list(2);
  if (!bring_up(env, count, 16, 18, 2, 64, 64)) return false;
  Controller& vf1 = env.fn(1);
  Controller& vf2 = env.fn(2);
  Controller& vf3 = env.fn(3);
  HostWatch watch;
  env.on_cycle = [&] { watch.sample(env); };
  Tally tally;
  tally.strict = 1u | 8u;
  tally.hook(env);
  AbortAlls aborts;
  aborts.hook(env);

  for (int round = 0; round < 2; ++round) {
    env.ftl->config.cpl_delay_max = round ? 40 : 1500;
    for (int f = 0; f < count; ++f) load(env.fn(uint32_t(f)), sqs, 40, (tally.strict >> f) & 1 ? &tally : nullptr);
    env.run(env.rng.range(300, 2000));
    uint64_t alls1 = aborts.of[1], alls2 = aborts.of[2], everyone = aborts.all;
    vf1.write_cc(kCcIdle);
    if (round) env.run(env.rng.range(0, 20));
    env.pins.pcie.flr_req |= 1u << 2;
    bool down = false, flr_done = false;
    auto both = [&] {
      if (!flr_done && vf2.flr_done()) {
        flr_done = true;
        vf2.forget("flr_done_o has risen", true);
        vf2.ref->controller_reset();
        env.pins.pcie.flr_req &= ~(1u << 2);
      }
      if (!down && ready_low(vf1)) {
        down = true;
        vf1.ref->drain_ended();
        drained(watch, vf1, "CSTS.RDY has fallen");
      }
      return down && flr_done;
    };
    if (!env.run_until(both, 300000, "the CC.EN clear of VF 1 and the FLR of VF 2")) return false;
    if (!env.run_until([&] { return !vf2.flr_done(); }, 2000, "flr_done_o of VF 2 to fall")) return false;
    if (aborts.of[1] != alls1 + 1 || aborts.of[2] != alls2 + 1 || aborts.all != everyone)
      TB_ERROR("round %d: abort-all requests VF 1 %" PRIu64 ", VF 2 %" PRIu64 ", every function %" PRIu64
               ", expected 1, 1 and 0",
               round, aborts.of[1] - alls1, aborts.of[2] - alls2, aborts.all - everyone);
    check_flr_state(vf2, vf2.ref->vec_count());
    if (!env.wait_idle(600000)) return false;
    for (uint32_t f : {1u, 2u}) {
      watch.reopen(f);
      if (!enable_pairs(env.fn(f), 2, 64, 64)) return false;
    }
    for (int f = 0; f < count; ++f) load(env.fn(uint32_t(f)), sqs, 8, (tally.strict >> f) & 1 ? &tally : nullptr);
    if (!env.wait_idle(600000)) return false;
  }
  tally.check();

  // PF FLR while VF 3 drains: VF 3's data reads are slow, so its drain waits for them
  env.on_fn_cqe = nullptr;
  env.mem->read_latency_hook = [](const AxiAx& ax, uint64_t latency) {
    return ax.user == 3 && is_data_id(ax.id) ? std::max<uint64_t>(latency, 3000) : latency;
  };
  for (int f = 0; f < count; ++f) load(env.fn(uint32_t(f)), sqs, 40);
  if (!env.run_until([&] { return env.reads_open[3] > 0; }, 50000, "a data read of VF 3")) return false;
  uint64_t alls3 = aborts.of[3], everyone = aborts.all;
  vf3.write_cc(kCcIdle);
  if (!env.run_until([&] { return aborts.of[3] > alls3; }, 20000, "the abort-all of VF 3")) return false;
  env.run(env.rng.range(0, 200));
  if (!env.reads_open[3]) TB_INFO("VF 3 has no read open when the PF's FLR starts");
  if (!env.pf().flr()) return false;
  env.mem->read_latency_hook = nullptr;
  if (aborts.all != everyone + 1)
    TB_ERROR("%" PRIu64 " abort-all requests of every function, expected 1", aborts.all - everyone);
  for (int f = 0; f < count; ++f) {
    Controller& c = env.fn(uint32_t(f));
    uint32_t csts = c.bar_read32(bar::kCsts), cc = c.bar_read32(bar::kCc);
    if ((csts & 1) || cc) TB_ERROR("function %d: CSTS 0x%x and CC 0x%x after the PF's FLR", f, csts, cc);
  }
  if (!env.wait_idle(300000)) return false;

  // Every function again, and every slot free
  for (int f = 0; f < count; ++f) {
    watch.reopen(uint32_t(f));
    if (!enable_pairs(env.fn(uint32_t(f)), 2, 64, 64)) return false;
  }
  for (int f = 0; f < count; ++f) load(env.fn(uint32_t(f)), sqs, 16);
  if (!env.wait_idle(600000)) return false;
  if (!all_slots_back(env, count, sqs, "after the PF's FLR")) return false;
  env.on_cycle = nullptr;
  return settle_all(env);
}

// FLR of an idle VF while the FTL holds command ready low behind PF descriptors, released 50 to 500 cycles later.
// The VF holds no slot, so only its abort-all is owed, and the FTL must have taken it when flr_done_o rises.
bool sriov_idle_vf_flr(Env& env, const Args&) {
  const int count = 2;
  const uint32_t bit = 2;
  std::vector<uint16_t> sqs = queue_list(1);
  if (!bring_up(env, count, 16, 18, 1, 64, 64)) return false;
  Controller& vf = env.fn(1);
  AbortAlls aborts;
  aborts.hook(env);

  for (int round = 0; round < 2; ++round) {
    double ready = env.ftl->config.cmd_ready;
    env.ftl->config.cmd_ready = 0;
    load(env.pf(), sqs, 8);
    env.run(env.rng.range(300, 1000));

    // FLR with the command stream held
    uint64_t alls = aborts.of[1], at_done = 0;
    uint64_t release = env.cycle + env.rng.range(50, 500);
    env.pins.pcie.flr_req |= bit;
    bool done = env.run_until(
        [&] {
          if (env.cycle >= release) env.ftl->config.cmd_ready = ready;
          at_done = aborts.of[1];
          return vf.flr_done();
        },
        20000, "flr_done_o of VF 1");
    env.ftl->config.cmd_ready = ready;
    if (!done) return false;
    if (at_done != alls + 1)
      TB_ERROR("round %d: flr_done_o of VF 1 rose with %" PRIu64 " of its abort-all requests at the FTL, expected 1",
               round, at_done - alls);
    vf.forget("flr_done_o has risen", true);
    vf.ref->controller_reset();
    env.pins.pcie.flr_req &= ~bit;
    if (!env.run_until([&] { return !vf.flr_done(); }, 2000, "flr_done_o of VF 1 to fall")) return false;
    check_flr_state(vf, vf.ref->vec_count());

    // VF 1 runs again beside the PF
    if (!env.wait_idle(300000)) return false;
    if (!enable_pairs(vf, 1, 64, 64)) return false;
    load(vf, sqs, 8);
    load(env.pf(), sqs, 8);
    if (!env.wait_idle(300000)) return false;
  }
  return settle_all(env);
}

}  // namespace

const std::vector<TestEntry>& sriov_tests() {
  static const std::vector<TestEntry> list = {
      {"sriov_perf_4k", sriov_perf_4k, 400'000'000},
      {"sriov_perf_small", sriov_perf_small, 40'000'000},
      {"sriov_latency", sriov_latency, 4'000'000},
      {"sriov_vf_flr", sriov_vf_flr, 4'000'000},
      {"sriov_vf_disable", sriov_vf_disable, 4'000'000},
      {"sriov_vf_abrupt", sriov_vf_abrupt, 4'000'000},
      {"sriov_errors", sriov_errors, 2'000'000},
      {"sriov_fetch_drop", sriov_fetch_drop, 5'000'000},
      {"sriov_admin_reset_room", sriov_admin_reset_room, 3'000'000},
      {"sriov_aer_shutdown", sriov_aer_shutdown, 4'000'000},
      {"sriov_pf_hmb_drain", sriov_pf_hmb_drain, 4'000'000},
      {"sriov_event_flood", sriov_event_flood, 2'000'000},
      {"sriov_vector_join", sriov_vector_join, 2'000'000},
      {"sriov_vf_traffic_rules", sriov_vf_traffic_rules, 4'000'000},
      {"sriov_two_drains", sriov_two_drains, 5'000'000},
      {"sriov_idle_vf_flr", sriov_idle_vf_flr, 2'000'000},
  };
  return list;
}

}  // namespace sx
