#include <algorithm>
#include <cstdio>
#include <vector>

#include "tests.h"

namespace sx {
namespace {

constexpr int kQueues = 3;
constexpr uint32_t kQueueSize = 128;
constexpr uint32_t kCommands = 100;
constexpr int kRounds = 4;

// Every CQE of the PF in the order it reached host memory
struct CqeLog {
  explicit CqeLog(Env& env) : env(env) {
    env.on_cqe = [this](uint16_t, uint32_t, const Cqe& cqe, uint64_t) {
      order.push_back(Entry{cqe.sqid, cqe.cid, cqe.status});
    };
  }
  ~CqeLog() { env.on_cqe = nullptr; }

  struct Entry {
    uint16_t sqid = 0, cid = 0;
    Status status;
  };
  Env& env;
  std::vector<Entry> order;
};

RefModel::Command& random_command(Env& env, uint16_t sqid) {
  if (env.rng.chance(0.1)) return env.driver->post(sqid, make_io(op::kFlush, env.driver->next_cid(sqid), 1, 0, 0, 0, 0));
  uint32_t nsid = env.rng.chance(0.7) ? 1 : 2;
  const Namespace& ns = env.ref->cfg.ns[nsid - 1];
  uint32_t nlb = uint32_t(env.rng.range(1, std::max<uint32_t>(1, 8192 / ns.lba_bytes()))) - 1;
  uint64_t slba = env.rng.range(0, ns.nsze - nlb - 1);
  uint8_t opcode = env.rng.chance(0.5) ? op::kRead : op::kWrite;
  uint32_t offset = env.rng.chance(0.5) ? uint32_t(env.rng.range(0, 1023)) * 4 : 0;
  return env.post_rw(sqid, opcode, nsid, slba, nlb, offset);
}

size_t unfetched(Env& env, uint16_t sqid) {
  size_t count = 0;
  for (uint8_t state : env.ref->sqs[sqid].entry) count += state == 1;
  return count;
}

// One Delete I/O SQ of `victim` at a random point after about 100 commands were rung over the three SQs. Every CID
// rung on the victim before the Delete was submitted must complete once, before the Delete's CQE. With `late` set, one
// more flush is rung on the victim once the FTL has its abort-SQ request. That doorbell must be ignored with event 1
// (FW_EVENT[23] clear), and the flush must never complete.
bool delete_round(Env& env, int round, uint16_t victim, bool late, size_t& unfetched_total) {
  CqeLog log(env);
  std::vector<uint16_t> victims;
  for (uint32_t i = 0; i < kCommands; ++i) {
    uint16_t sqid = uint16_t(1 + i % kQueues);
    if (!env.driver->sq_space(sqid)) continue;
    RefModel::Command& cmd = random_command(env, sqid);
    if (sqid == victim) victims.push_back(cmd.cid);
  }
  for (uint16_t sqid = 1; sqid <= kQueues; ++sqid) env.driver->ring(sqid);
  env.run(env.rng.range(0, 1500));

  uint16_t del = env.driver->next_cid(0);
  env.driver->post(0, make_admin(op::kDeleteSq, del, victim, 0));
  env.driver->ring(0);
  env.ref->delete_sq_rung(victim);

  // The Delete has started once the FTL takes its abort-SQ request.
  auto delete_done = [&] {
    for (const CqeLog::Entry& entry : log.order)
      if (entry.sqid == 0 && entry.cid == del) return true;
    return false;
  };
  if (!env.run_until([&] { return env.ftl->aborted_sqs.count(victim) || delete_done(); }, 100000,
                     "the abort-SQ request of the Delete"))
    return false;
  bool delete_seen = delete_done();
  size_t left = delete_seen ? 0 : unfetched(env, victim);
  unfetched_total += left;
  std::printf("round %d: SQ %u deleted with %zu of its %zu commands not yet fetched at the abort-SQ request\n", round,
              victim, left, victims.size());

  int64_t late_cid = -1;
  size_t events = env.fw->events.size();
  if (late && !delete_seen) {
    late_cid = random_command(env, victim).cid;
    env.driver->ring(victim);
  }

  Cqe cqe;
  if (!env.wait_cqe(0, del, 400000, &cqe)) {
    TB_ERROR("round %d: no CQE for Delete I/O SQ %u", round, victim);
    return false;
  }
  if (!cqe.status.ok())
    TB_ERROR("round %d: Delete I/O SQ %u ended with sct %u sc 0x%02x", round, victim, cqe.status.sct, cqe.status.sc);

  // Every CID of the victim once, and before the Delete's CQE
  size_t delete_at = 0;
  while (delete_at < log.order.size() && !(log.order[delete_at].sqid == 0 && log.order[delete_at].cid == del))
    ++delete_at;
  size_t aborted = 0;
  for (uint16_t cid : victims) {
    int seen = 0;
    bool after = false;
    for (size_t i = 0; i < log.order.size(); ++i) {
      const CqeLog::Entry& entry = log.order[i];
      if (entry.sqid != victim || entry.cid != cid) continue;
      ++seen;
      after = after || i > delete_at;
      aborted += entry.status.same_code(generic(sc::kAbortSqDeleted));
    }
    if (seen != 1)
      TB_ERROR("round %d: SQ %u CID %u rung before its Delete has %d CQEs, expected exactly one", round, victim, cid,
               seen);
    else if (after)
      TB_ERROR("round %d: SQ %u CID %u completed after the Delete's CQE", round, victim, cid);
  }
  std::printf("round %d: %zu of SQ %u's commands ended with Command Aborted due to SQ Deletion\n", round, aborted,
              victim);

  if (late_cid >= 0) {
    if (!env.run_until(
            [&] {
              for (size_t i = events; i < env.fw->events.size(); ++i) {
                const FwEvent& event = env.fw->events[i];
                if (event.code == 1 && event.qid == victim && !event.detail) return true;
              }
              return false;
            },
            5000, "event 1 for the doorbell rung during the Delete"))
      return false;
  }

  if (!env.wait_idle(300000)) return false;
  env.run(2000);
  for (const CqeLog::Entry& entry : log.order)
    if (late_cid >= 0 && entry.sqid == victim && entry.cid == uint16_t(late_cid))
      TB_ERROR("round %d: SQ %u CID %u, rung after the Delete started, completed", round, victim, uint16_t(late_cid));
  if (!env.create_sq(victim, kQueueSize, victim)) {
    TB_ERROR("round %d: Create I/O SQ %u after its Delete failed", round, victim);
    return false;
  }
  return true;
}

// Three I/O SQs of 128 entries, a slow FTL that takes commands half of the time, host reads after 50 to 400 cycles and a
// Delete within 1,500 cycles of the doorbells. On the boot build the 64 slots hold entries back. The 256 slots of the
// client build do not, so there the CQs have 24 entries and their credit holds the entries back.
bool test_delete_unfetched(Env& env, const Args&) {
  env.reset();
  if (!env.enable()) return false;
  uint32_t cq_size = env.build.slots > int(kCommands) ? 24 : kQueueSize;
  for (uint16_t q = 1; q <= kQueues; ++q) {
    if (!env.create_cq(q, cq_size, q % uint32_t(env.build.vectors)) || !env.create_sq(q, kQueueSize, q)) {
      TB_ERROR("queue pair %u was not created", q);
      return false;
    }
  }
  env.ftl->config.cpl_delay_min = 0;
  env.ftl->config.cpl_delay_max = 500;
  env.ftl->config.cmd_ready = 0.5;
  env.mem->config.read_latency_min = 50;
  env.mem->config.read_latency_max = 400;
  size_t unfetched_total = 0;
  for (int round = 0; round < kRounds; ++round) {
    uint16_t victim = round < kQueues ? uint16_t(1 + round) : uint16_t(env.rng.range(1, kQueues));
    if (!delete_round(env, round, victim, round % 2 == 1, unfetched_total)) return false;
  }
  if (!unfetched_total) TB_ERROR("no Delete met an unfetched entry, so the case did not happen");
  env.ftl->config.cpl_delay_max = 40;
  env.ftl->config.cmd_ready = 0.9;
  for (uint16_t sqid = 1; sqid <= kQueues; ++sqid)
    for (int i = 0; i < 8; ++i) random_command(env, sqid);
  for (uint16_t sqid = 1; sqid <= kQueues; ++sqid) env.driver->ring(sqid);
  if (!env.wait_idle(300000)) return false;
  return settle(env) && Report::get().errors == 0;
}

// DELETE BEHIND A FULL CQ
// The host leaves CQ 1 of four entries full, so seven of ten flushes on SQ 1 wait for CQ credit with no fetch of SQ 1
// out. A Delete I/O SQ of SQ 1 must wait for them. It gets no CQE while CQ 1 stays full, and once the host takes CQ 1
// again, every flush completes once before the Delete's CQE.
bool test_delete_cq_full(Env& env, const Args&) {
  constexpr int kFlushes = 10;
  constexpr uint64_t kHeld = 4000;  // cycles the Delete waits behind the full CQ

  env.reset();
  if (!env.enable()) return false;
  if (!env.create_cq(1, 4, 1 % uint32_t(env.build.vectors)) || !env.create_sq(1, 16, 1)) {
    TB_ERROR("queue pair 1 was not created");
    return false;
  }
  CqeLog log(env);
  env.driver->cqs[1].consume = false;
  std::vector<uint16_t> cids;
  for (int i = 0; i < kFlushes; ++i)
    cids.push_back(env.driver->post(1, make_io(op::kFlush, env.driver->next_cid(1), 1, 0, 0, 0, 0)).cid);
  env.driver->ring(1);
  if (!env.run_until([&] { return env.ref->cqs[1].tail >= 3; }, 20000, "CQ 1 to fill")) return false;
  env.run(1000);
  size_t left = unfetched(env, 1);
  std::printf("delete_cq_full: %zu of SQ 1's %d entries wait for CQ credit at the Delete\n", left, kFlushes);
  if (!left) TB_ERROR("no entry of SQ 1 waits for CQ credit, so the case did not happen");

  uint16_t del = env.driver->next_cid(0);
  env.driver->post(0, make_admin(op::kDeleteSq, del, 1, 0));
  env.driver->ring(0);
  env.ref->delete_sq_rung(1);
  env.run(kHeld);
  for (const CqeLog::Entry& entry : log.order)
    if (entry.sqid == 0 && entry.cid == del)
      TB_ERROR("Delete I/O SQ 1 completed while CQ 1 was full and %zu of its entries were not fetched", left);

  env.driver->cqs[1].consume = true;
  Cqe cqe;
  if (!env.wait_cqe(0, del, 200000, &cqe)) {
    TB_ERROR("no CQE for Delete I/O SQ 1 after CQ 1 was taken again");
    return false;
  }
  if (!cqe.status.ok()) TB_ERROR("Delete I/O SQ 1 ended with sct %u sc 0x%02x", cqe.status.sct, cqe.status.sc);
  for (uint16_t cid : cids) {
    int seen = 0;
    bool after_delete = false;
    bool delete_seen = false;
    for (const CqeLog::Entry& entry : log.order) {
      delete_seen = delete_seen || (entry.sqid == 0 && entry.cid == del);
      if (entry.sqid != 1 || entry.cid != cid) continue;
      ++seen;
      after_delete = after_delete || delete_seen;
    }
    if (seen != 1)
      TB_ERROR("SQ 1 CID %u has %d CQEs, expected exactly one", cid, seen);
    else if (after_delete)
      TB_ERROR("SQ 1 CID %u completed after the Delete's CQE", cid);
  }

  if (!env.wait_idle(300000)) return false;
  if (!env.create_sq(1, 16, 1)) {
    TB_ERROR("Create I/O SQ 1 after its Delete failed");
    return false;
  }
  return settle(env) && Report::get().errors == 0;
}

}  // namespace

const std::vector<TestEntry>& delete_unfetched_tests() {
  static const std::vector<TestEntry> list = {
      {"delete_unfetched", test_delete_unfetched, 2'000'000},
      {"delete_cq_full", test_delete_cq_full, 1'000'000},
  };
  return list;
}

}  // namespace sx
