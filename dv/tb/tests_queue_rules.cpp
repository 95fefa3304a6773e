#include <algorithm>
#include <cinttypes>
#include <map>
#include <set>

#include "tests.h"

namespace sx {
namespace {

uint16_t submit_admin(Env& env, uint8_t opcode, uint32_t cdw10) {
  uint16_t cid = env.driver->next_cid(0);
  env.driver->post(0, make_admin(opcode, cid, cdw10, 0));
  env.driver->ring(0);
  return cid;
}

uint64_t axi_end(const AxiAx& ax) {
  uint64_t size = 1ull << ax.size;
  return (ax.addr & ~(size - 1)) + uint64_t(ax.len + 1) * size;
}

RefModel::Command& post_flush(Env& env, uint16_t sqid) {
  return env.driver->post(sqid, make_io(op::kFlush, env.driver->next_cid(sqid), 1, 0, 0, 0, 0));
}

// DATA READ WATCH
// Every data read against the burst rule and against the data bytes of the commands live when it is taken. The
// first faults are printed as cases.
struct DataReadWatch {
  explicit DataReadWatch(Env& env) : env(env) {
    while ((1u << (full_size + 1)) <= uint32_t(env.build.beat_bytes)) full_size++;
    env.on_host_ar = [this](const AxiAx& ax, uint64_t) { observe(ax); };
  }
  ~DataReadWatch() { env.on_host_ar = nullptr; }

  Env& env;
  uint32_t full_size = 0;
  uint64_t reads = 0, narrow = 0, unaligned = 0, bad_shape = 0, outside = 0;

  bool inside(uint64_t addr) const {
    for (auto& kv : env.ref->commands)
      for (const HostSeg& seg : kv.second.pred.map)
        if (addr >= seg.addr && addr < seg.addr + seg.length) return true;
    return false;
  }

  void observe(const AxiAx& ax) {
    if (!is_data_id(ax.id)) return;
    reads++;
    uint64_t end = axi_end(ax);
    if (ax.size == full_size) {
      unaligned += (ax.addr & (env.build.beat_bytes - 1)) != 0;
    } else {
      narrow++;
      if (ax.len != 0 || (ax.addr & ((1ull << ax.size) - 1))) {
        if (bad_shape++ < 4)
          TB_ERROR("data read at 0x%" PRIx64 " len %u size %u is neither full-width beats nor one aligned narrow beat",
                   ax.addr, ax.len, ax.size);
      }
    }
    uint64_t count = 0, first = 0;
    for (uint64_t a = ax.addr; a < end; ++a)
      if (!inside(a) && !count++) first = a;
    if (count && outside++ < 4)
      TB_ERROR("data read at 0x%" PRIx64 " len %u size %u asks for %" PRIu64 " bytes outside its command's data "
               "(first 0x%" PRIx64 ")",
               ax.addr, ax.len, ax.size, count, first);
  }

  void summary(const char* name) const {
    std::printf("%s: %" PRIu64 " data reads, %" PRIu64 " narrow, %" PRIu64 " full-width from an unaligned address, "
                "%" PRIu64 " outside the data\n",
                name, reads, narrow, unaligned, outside);
  }
};

// TESTS
// SQ 2 of two entries completes its only command while a slow SQE read of SQ 1 is outstanding. The CQE must
// report SQ 2's entry consumed, or the host could never submit to SQ 2 again.
bool test_head_other_sq(Env& env, const Args&) {
  env.reset();
  if (!env.enable()) return false;
  uint32_t vectors = uint32_t(env.build.vectors);
  if (!env.create_cq(1, 8, 1 % vectors) || !env.create_sq(1, 8, 1)) return false;
  if (!env.create_cq(2, 8, 2 % vectors) || !env.create_sq(2, 2, 2)) return false;
  env.ftl->config.cpl_delay_min = env.ftl->config.cpl_delay_max = 0;
  env.ftl->config.cmd_ready = 1.0;
  uint64_t slow_base = env.ref->sqs[1].base;
  uint64_t slow_returned = 0;
  env.mem->read_latency_hook = [&](const AxiAx& ax, uint64_t) -> uint64_t {
    if (is_sqe_id(ax.id) && ax.addr >= slow_base && ax.addr < slow_base + 8 * 64) return 3000;
    return 20;
  };
  env.mem->on_read_done = [&](const ReadBurst& burst) {
    if (!is_sqe_id(burst.id)) return;
    env.ref->sqe_read_done(burst.addr, burst.end);
    if (burst.addr >= slow_base && burst.addr < slow_base + 8 * 64) slow_returned = env.cycle;
  };

  for (int round = 0; round < 4; ++round) {
    slow_returned = 0;
    uint16_t slow = post_flush(env, 1).cid;
    env.driver->ring(1);
    uint32_t entry = env.driver->sqs[2].tail;
    uint16_t fast = post_flush(env, 2).cid;
    env.driver->ring(2);

    Cqe cqe;
    if (!env.wait_cqe(2, fast, 2500, &cqe)) return false;
    if (slow_returned) TB_ERROR("round %d: the slow SQE read of SQ 1 returned before SQ 2's CQE", round);
    uint32_t expected = (entry + 1) % 2;
    if (cqe.sqhd != expected)
      TB_ERROR("round %d: SQ 2 CQE of entry %u reports SQ head %u, expected %u while SQ 1's fetch is outstanding",
               round, entry, cqe.sqhd, expected);

    // The host must be able to submit to SQ 2 before the slow read returns
    if (env.driver->sq_space(2) == 0) {
      TB_ERROR("round %d: SQ 2 looks full to the host (head %u, tail %u) with nothing outstanding", round,
               env.driver->sqs[2].head, env.driver->sqs[2].tail);
      return false;
    }
    uint16_t again = post_flush(env, 2).cid;
    env.driver->ring(2);
    if (!env.wait_cqe(2, again, 2500, &cqe)) return false;
    if (slow_returned) TB_ERROR("round %d: the second SQ 2 command completed only after the slow read", round);
    if (!env.wait_cqe(1, slow, 20000)) return false;
    if (!env.wait_idle(20000)) return false;
  }
  env.mem->read_latency_hook = nullptr;
  return settle(env);
}

// Delete I/O SQ shortly after about 100 commands were rung over three SQs of 128 entries, many of them not yet
// fetched. Every command rung on that SQ must complete once, before the Delete's CQE.
bool test_delete_sq_unfetched(Env& env, const Args&) {
  env.reset();
  if (!env.enable()) return false;
  if (!create_pairs(env, 3, 128)) return false;
  env.mem->config.read_latency_min = 50;
  env.mem->config.read_latency_max = 400;
  env.ftl->config.cpl_delay_max = 500;
  env.ftl->config.cmd_ready = 0.5;

  for (int round = 0; round < 3; ++round) {
    // About 100 commands on the boot build, and more than the slots on the client build, so that entries wait
    uint16_t victim = uint16_t(env.rng.range(1, 3));
    uint32_t per_sq = uint32_t(env.build.slots) / 2 + 2;
    for (uint16_t sqid = 1; sqid <= 3; ++sqid) {
      uint32_t count = std::min<uint32_t>(120, uint32_t(env.rng.range(per_sq - 6, per_sq + 4)));
      for (uint32_t i = 0; i < count; ++i) {
        if (env.rng.chance(0.3)) {
          post_flush(env, sqid);
          continue;
        }
        uint32_t nlb = uint32_t(env.rng.range(0, 7));
        uint64_t slba = env.rng.range(0, env.ref->cfg.ns[0].nsze - 8);
        env.post_rw(sqid, env.rng.chance(0.5) ? op::kRead : op::kWrite, 1, slba, nlb, 0);
      }
      env.driver->ring(sqid);
    }
    env.bar_quiet();
    env.run(env.rng.range(0, 1500));

    // CQEs of the victim SQ until the Delete's own
    std::map<uint16_t, int> seen;
    uint32_t aborted = 0;
    bool delete_done = false;
    uint16_t cid = 0;
    bool submitted = false;
    env.on_cqe = [&](uint16_t, uint32_t, const Cqe& cqe, uint64_t) {
      if (submitted && cqe.sqid == 0 && cqe.cid == cid) delete_done = true;
      if (cqe.sqid != victim || delete_done) return;
      seen[cqe.cid]++;
      aborted += cqe.status.same_code(generic(sc::kAbortSqDeleted));
    };

    // Every command still outstanding on the victim was rung before the Delete
    std::set<uint16_t> rung;
    for (auto& kv : env.ref->commands)
      if (kv.second.sqid == victim) rung.insert(kv.second.cid);
    const RefModel::SqState& sq = env.ref->sqs[victim];
    uint32_t unfetched = 0;
    for (uint8_t state : sq.entry) unfetched += state == 1;
    cid = submit_admin(env, op::kDeleteSq, victim);
    submitted = true;
    env.ref->delete_sq_rung(victim);
    Cqe cqe;
    bool ok = env.wait_cqe(0, cid, 300000, &cqe);
    env.on_cqe = nullptr;
    if (!ok) return false;
    if (!cqe.status.ok())
      TB_ERROR("round %d: Delete I/O SQ %u status sct %u sc 0x%02x", round, victim, cqe.status.sct, cqe.status.sc);
    uint32_t missing = 0, twice = 0;
    for (uint16_t c : rung) {
      auto it = seen.find(c);
      if (it == seen.end())
        missing++;
      else if (it->second > 1)
        twice++;
    }
    std::printf("round %d: SQ %u had %zu commands outstanding, %u not fetched at the Delete, %zu CQEs before its "
                "CQE (%u aborted), %u missing\n",
                round, victim, rung.size(), unfetched, seen.size(), aborted, missing);
    if (missing || twice)
      TB_ERROR("round %d: Delete I/O SQ %u completed with %u of its %zu rung commands without a CQE and %u with two",
               round, victim, missing, rung.size(), twice);

    if (!wait_io(env)) return false;
    if (!env.create_sq(victim, 128, victim)) {
      TB_ERROR("Create I/O SQ %u after its Delete failed", victim);
      return false;
    }
  }
  return settle(env);
}

// NVMe writes of 1 to 8 LBAs with PRP1 at page + 0x874. No data read may ask for the bytes before the buffer.
bool test_read_exact_prp(Env& env, const Args&) {
  env.reset();
  if (!env.enable()) return false;
  if (!create_pairs(env, 1, 32)) return false;
  DataReadWatch watch(env);
  for (int round = 0; round < 4; ++round) {
    for (uint32_t nlb = 0; nlb < 8; ++nlb) {
      uint64_t slba = env.rng.range(0, env.ref->cfg.ns[0].nsze - 8);
      uint32_t offset = round == 0 ? 0x874 : uint32_t(env.rng.range(1, 1023)) * 4;
      env.post_rw(1, op::kWrite, 1, slba, nlb, offset);
    }
    env.driver->ring(1);
    if (!env.wait_idle(200000)) return false;
  }
  watch.summary("read_exact_prp");
  return settle(env);
}

// NVMe writes whose SGL data block ends at page + 0xED8, then last segments of two to six blocks at random
// bytes. No data read may ask for bytes past a block or before it.
bool test_read_exact_sgl(Env& env, const Args&) {
  if (!env.build.sgl) {
    TB_ERROR("read_exact_sgl needs a build with SGL");
    return false;
  }
  env.reset();
  if (!env.enable()) return false;
  if (!create_pairs(env, 1, 32)) return false;
  DataReadWatch watch(env);

  // SGL1 data block ending at page + 0xED8
  for (uint32_t nlb = 0; nlb < 8; ++nlb) {
    uint64_t length = uint64_t(nlb + 1) * 512;
    uint64_t base = env.driver->alloc_pages(2);
    uint64_t end = base + kPage + 0xED8;
    SglDescriptor block{end - length, uint32_t(length), sgl::kData, 0};
    for (uint64_t i = 0; i < length; ++i) env.mem->write8(block.addr + i, uint8_t(env.rng.next()));
    Sqe sqe = make_io(op::kWrite, env.driver->next_cid(1), 1, env.rng.range(0, env.ref->cfg.ns[0].nsze - 8), nlb, 0, 0);
    set_sgl(sqe, block);
    RefModel::Command& cmd = env.driver->post(1, sqe);
    cmd.pages = {base, base + kPage};
  }
  env.driver->ring(1);
  if (!env.wait_idle(200000)) return false;

  // Random unaligned starts and ends
  for (int command = 0; command < 24; ++command) {
    uint32_t nlb = uint32_t(env.rng.range(0, 15));
    uint64_t length = uint64_t(nlb + 1) * 512;
    size_t blocks = size_t(env.rng.range(2, 6));
    std::set<uint64_t> cuts = {0, length};
    while (cuts.size() < blocks + 1) cuts.insert(env.rng.range(1, length - 1));
    HostDriver::SglLayout layout;
    layout.sgl1.type = sgl::kLastSegment;
    layout.segments.emplace_back();
    for (auto it = cuts.begin(); std::next(it) != cuts.end(); ++it)
      layout.segments[0].push_back(SglDescriptor{0, uint32_t(*std::next(it) - *it), sgl::kData, 0});
    layout.byte_aligned = true;
    HostDriver::SglBuffer buffer = env.driver->make_sgl(layout);
    Sqe sqe = make_io(op::kWrite, env.driver->next_cid(1), 1, env.rng.range(0, env.ref->cfg.ns[0].nsze - 16), nlb, 0,
                      0);
    set_sgl(sqe, buffer.sgl1);
    RefModel::Command& cmd = env.driver->post(1, sqe);
    cmd.pages = buffer.pages;
    if (command % 6 == 5) {
      env.driver->ring(1);
      if (!env.wait_idle(200000)) return false;
    }
  }
  watch.summary("read_exact_sgl");
  return settle(env);
}

// Four flushes completed one at a time on one CQ. Each CQE must be one 16-byte beat at CQ base + tail x 16.
bool test_cqe_odd_entry(Env& env, const Args&) {
  env.reset();
  if (!env.enable()) return false;
  if (!create_pairs(env, 1, 16)) return false;
  uint64_t base = env.ref->cqs[1].base;
  uint32_t full_size = 0;
  while ((1u << (full_size + 1)) <= uint32_t(env.build.beat_bytes)) full_size++;
  std::vector<AxiAx> writes;
  env.on_host_aw = [&](const AxiAx& ax, uint64_t) {
    if (ax.addr >= (base & ~uint64_t(kPage - 1)) && ax.addr < base + 16 * 16) writes.push_back(ax);
  };
  for (uint32_t i = 0; i < 4; ++i) {
    uint16_t cid = post_flush(env, 1).cid;
    env.driver->ring(1);
    if (!env.wait_cqe(1, cid, 20000)) return false;
  }
  env.on_host_aw = nullptr;
  if (writes.size() != 4) TB_ERROR("%zu writes to CQ 1, expected 4", writes.size());
  for (size_t i = 0; i < writes.size(); ++i) {
    const AxiAx& ax = writes[i];
    if (ax.addr != base + 16 * i || ax.len != 0 || ax.size != full_size)
      TB_ERROR("CQE of entry %zu: AWADDR 0x%" PRIx64 " AWLEN %u AWSIZE %u, expected AWADDR 0x%" PRIx64
               " AWLEN 0 AWSIZE %u",
               i, ax.addr, ax.len, ax.size, base + 16 * i, full_size);
  }
  return settle(env);
}

}  // namespace

const std::vector<TestEntry>& queue_rule_tests() {
  static const std::vector<TestEntry> list = {
      {"head_other_sq", test_head_other_sq, 200'000},
      {"delete_sq_unfetched", test_delete_sq_unfetched, 2'000'000},
      {"read_exact_prp", test_read_exact_prp, 1'000'000},
      {"read_exact_sgl", test_read_exact_sgl, 1'000'000},
      {"cqe_odd_entry", test_cqe_odd_entry, 200'000},
  };
  return list;
}

}  // namespace sx
