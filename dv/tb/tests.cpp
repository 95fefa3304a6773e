#include "tests.h"

#include <algorithm>
#include <cinttypes>
#include <set>

namespace sx {

// SETUP
static bool bring_up(Env& env, int queues, uint32_t sq_size, uint32_t cq_size) {
  env.reset();
  if (!env.enable()) return false;
  for (int q = 1; q <= queues; ++q) {
    uint32_t vector = uint32_t(q) % uint32_t(env.build.vectors);
    if (!env.create_cq(uint16_t(q), cq_size, vector)) {
      TB_ERROR("Create I/O CQ %d failed", q);
      return false;
    }
    if (!env.create_sq(uint16_t(q), sq_size, uint16_t(q))) {
      TB_ERROR("Create I/O SQ %d failed", q);
      return false;
    }
  }
  return true;
}

static uint32_t nlb_for_pages(Env& env, uint32_t nsid, uint32_t max_bytes) {
  uint32_t lba_bytes = env.ref->cfg.ns[nsid - 1].lba_bytes();
  uint32_t blocks = std::max<uint32_t>(1, max_bytes / lba_bytes);
  return uint32_t(env.rng.range(1, blocks)) - 1;
}

static uint64_t random_slba(Env& env, uint32_t nsid, uint32_t nlb) {
  const Namespace& ns = env.ref->cfg.ns[nsid - 1];
  return env.rng.range(0, ns.nsze - nlb - 1);
}

// Random read or write of up to max_bytes on an active namespace.
static RefModel::Command& random_rw(Env& env, uint16_t sqid, uint32_t max_bytes, bool allow_offset = true) {
  uint32_t nsid = env.rng.chance(0.7) ? 1 : 2;
  uint32_t nlb = nlb_for_pages(env, nsid, max_bytes);
  uint8_t opcode = env.rng.chance(0.5) ? op::kRead : op::kWrite;
  uint32_t offset = allow_offset && env.rng.chance(0.6) ? uint32_t(env.rng.range(0, 1023)) * 4 : 0;
  uint32_t list_offset = env.rng.chance(0.5) ? uint32_t(env.rng.range(0, 511)) * 8 : 0;
  return env.post_rw(sqid, opcode, nsid, random_slba(env, nsid, nlb), nlb, offset, list_offset);
}

// Flush, write zeroes or dataset management.
static RefModel::Command& random_other(Env& env, uint16_t sqid) {
  uint32_t nsid = env.rng.chance(0.5) ? 1 : 2;
  uint64_t pick = env.rng.range(0, 2);
  if (pick == 0) return env.driver->post(sqid, make_io(op::kFlush, env.driver->next_cid(sqid), nsid, 0, 0, 0, 0));
  if (pick == 1) {
    uint32_t nlb = uint32_t(env.rng.range(0, 255));
    Sqe sqe = make_io(op::kWriteZeroes, env.driver->next_cid(sqid), nsid, random_slba(env, nsid, nlb), nlb, 0, 0);
    sqe.set_dw(12, sqe.dw(12) | (env.rng.chance(0.5) ? 1u << 25 : 0) | (env.rng.chance(0.3) ? 1u << 30 : 0));
    return env.driver->post(sqid, sqe);
  }
  uint32_t ranges = uint32_t(env.rng.range(1, 256));
  uint32_t offset = uint32_t(env.rng.range(0, 1023)) * 4;
  HostDriver::Buffer buffer = env.driver->make_prp(uint64_t(ranges) * 16, offset);
  for (uint32_t i = 0; i < ranges * 16; ++i) {
    uint64_t at = uint64_t(offset) + i;
    uint64_t addr = at < kPage ? buffer.prp1 + i : buffer.pages[at / kPage] + at % kPage;
    env.mem->write8(addr, uint8_t(env.rng.next()));
  }
  Sqe sqe = make_io(op::kDsm, env.driver->next_cid(sqid), nsid, 0, 0, buffer.prp1, buffer.prp2);
  sqe.set_dw(10, ranges - 1);
  sqe.set_dw(11, uint32_t(env.rng.range(0, 7)));
  RefModel::Command& cmd = env.driver->post(sqid, sqe);
  cmd.pages = buffer.pages;
  return cmd;
}

// Keeps up to `depth` commands per SQ outstanding until `total` are submitted.
static void stream(Env& env, const std::vector<uint16_t>& sqs, uint32_t depth, uint64_t total,
                   const std::function<void(uint16_t)>& post_one, uint32_t batch_max = 4) {
  uint64_t submitted = 0;
  std::map<uint16_t, uint32_t> outstanding;
  uint64_t guard = env.cycle;
  while (submitted < total) {
    for (uint16_t sqid : sqs) {
      uint32_t open = 0;
      for (auto& kv : env.ref->commands)
        if (kv.second.sqid == sqid) open++;
      uint32_t room = std::min(env.driver->sq_space(sqid), depth > open ? depth - open : 0);
      uint32_t batch = std::min<uint32_t>(room, uint32_t(env.rng.range(1, batch_max)));
      batch = uint32_t(std::min<uint64_t>(batch, total - submitted));
      if (batch == 0) continue;
      for (uint32_t i = 0; i < batch; ++i) post_one(sqid);
      env.driver->ring(sqid);
      submitted += batch;
      guard = env.cycle;
    }
    env.run(env.rng.range(1, 20));
    if (env.cycle - guard > 200000) {
      TB_ERROR("no submission room for 200000 cycles");
      return;
    }
    if (Report::get().errors > 50) return;
  }
}

// TESTS
static bool test_smoke(Env& env, const Args&) {
  if (!bring_up(env, 1, 16, 16)) return false;
  RefModel::Command& read = env.post_rw(1, op::kRead, 1, 100, 7, 0);
  uint16_t read_cid = read.cid;
  env.driver->ring(1);
  Cqe cqe;
  if (!env.wait_cqe(1, read_cid, 100000, &cqe)) return false;
  RefModel::Command& write = env.post_rw(1, op::kWrite, 1, 200, 7, 0);
  uint16_t write_cid = write.cid;
  env.driver->ring(1);
  if (!env.wait_cqe(1, write_cid, 100000, &cqe)) return false;
  if (!settle(env)) return false;
  if (env.ref->vectors[1].messages != 1 + 1) TB_ERROR("vector 1 sent %" PRIu64 " messages for 2 CQEs", env.ref->vectors[1].messages);
  return true;
}

static bool test_rw_multi(Env& env, const Args& args) {
  int queues = int(env.rng.range(2, 4));
  env.driver->dstrd = uint32_t(env.rng.range(0, 2));
  env.bar->allow_64bit = env.rng.chance(0.5);
  HostMemConfig& host = env.mem->config;
  host.ar_ready = 0.3 + 0.7 * double(env.rng.range(0, 100)) / 100;
  host.aw_ready = 0.3 + 0.7 * double(env.rng.range(0, 100)) / 100;
  host.w_ready = 0.3 + 0.7 * double(env.rng.range(0, 100)) / 100;
  host.r_gap = double(env.rng.range(0, 30)) / 100;
  host.switch_chance = double(env.rng.range(10, 90)) / 100;
  FtlConfig& ftl = env.ftl->config;
  ftl.cmd_ready = 0.3 + 0.7 * double(env.rng.range(0, 100)) / 100;
  ftl.done_ready = 0.3 + 0.7 * double(env.rng.range(0, 100)) / 100;
  ftl.sram_aw_ready = env.rng.chance(0.5) ? 1.0 : 0.6;
  ftl.sram_w_ready = env.rng.chance(0.5) ? 1.0 : 0.6;
  ftl.sram_ar_ready = env.rng.chance(0.5) ? 1.0 : 0.6;
  env.pins.pcie.mps = uint32_t(env.rng.range(0, 3));
  env.pins.pcie.mrrs = uint32_t(env.rng.range(0, 5));
  TB_INFO("rw_multi: %d queues, DSTRD %u, 64-bit BAR %d, MPS %u, MRRS %u", queues, env.driver->dstrd,
          env.bar->allow_64bit, env.pins.pcie.mps, env.pins.pcie.mrrs);
  if (!bring_up(env, queues, 32, 32)) return false;
  env.ftl->config.chunk_align = env.rng.chance(0.5) ? 512 : 1;
  env.ftl->config.chunk_min = env.ftl->config.chunk_align == 1 ? 1 : 512;
  std::vector<uint16_t> sqs;
  for (int q = 1; q <= queues; ++q) sqs.push_back(uint16_t(q));
  stream(env, sqs, 16, args.count ? args.count : 120, [&](uint16_t sqid) {
    if (env.rng.chance(0.15))
      random_other(env, sqid);
    else
      random_rw(env, sqid, 8 * 4096);
    // Admin commands to firmware in between
    if (env.rng.chance(0.05) && env.driver->sq_space(0) > 0) {
      uint32_t fid = env.rng.chance(0.5) ? 0x07 : 0x0B;
      env.driver->post(0, make_admin(op::kGetFeatures, env.driver->next_cid(0), fid, 0));
      env.driver->ring(0);
    }
  });
  return settle(env);
}

static bool test_wrap(Env& env, const Args& args) {
  if (!bring_up(env, 2, 7, 5)) return false;
  env.driver->cqs[1].doorbell_batch = 2;
  stream(env, {1, 2}, 6, args.count ? args.count : 80, [&](uint16_t sqid) { random_rw(env, sqid, 4096, false); }, 3);
  return settle(env);
}

static bool test_dr01_shared_cq(Env& env, const Args&) {
  env.reset();
  if (!env.enable()) return false;
  if (!env.create_cq(1, 8, 1)) return false;
  if (!env.create_sq(1, 16, 1) || !env.create_sq(2, 16, 1)) return false;
  for (int round = 0; round < 6; ++round) {
    env.driver->cqs[1].consume = false;
    for (uint16_t sqid : {1, 2}) {
      uint32_t room = env.driver->sq_space(sqid);
      for (uint32_t i = 0; i < std::min<uint32_t>(room, 8); ++i) {
        uint32_t nsid = 1;
        env.post_rw(sqid, env.rng.chance(0.5) ? op::kRead : op::kWrite, nsid, random_slba(env, nsid, 0), 0, 0);
      }
    }
    // Doorbells in consecutive cycles
    env.driver->ring(1, env.cycle + 2);
    env.driver->ring(2, env.cycle + 3);
    env.run(env.rng.range(500, 3000));
    env.driver->cqs[1].consume = true;
    if (!env.wait_idle(400000)) return false;
  }
  return settle(env);
}

// Forty completions on one CQ, offered in consecutive cycles, three times.
static bool cq_burst_rounds(Env& env) {
  if (!bring_up(env, 1, 64, 64)) return false;
  env.ftl->config.cpl_delay_min = env.ftl->config.cpl_delay_max = 0;
  for (int round = 0; round < 3; ++round) {
    env.ftl->hold_completions = true;
    uint32_t count = 40;
    for (uint32_t i = 0; i < count; ++i) {
      uint16_t cid = env.driver->next_cid(1);
      if (i % 3 == 0)
        env.post_rw(1, op::kRead, 1, random_slba(env, 1, 0), 0, 0);
      else
        env.driver->post(1, make_io(op::kFlush, cid, 1, 0, 0, 0, 0));
    }
    env.driver->ring(1);
    if (!env.run_until([&] { return env.ftl->held() == count; }, 200000, "FTL to hold every command")) return false;
    env.run(50);
    uint64_t first_cpl = env.ftl->completions;
    env.ftl->config.done_ready = 1.0;
    env.ftl->hold_completions = false;
    uint64_t start = env.cycle;
    if (!env.run_until([&] { return env.ftl->completions - first_cpl == count; }, 20000, "completions")) return false;
    TB_INFO("%u completions taken in %" PRIu64 " cycles", count, env.cycle - start);
    if (!env.wait_idle(200000)) return false;
  }
  return settle(env);
}

static bool test_dr02_cq_burst(Env& env, const Args&) { return cq_burst_rounds(env); }

// The same bursts, with every message required to follow a CQE or an unmask since the previous message.
static bool test_msix_merge(Env& env, const Args&) {
  env.ref->strict_merge = true;
  return cq_burst_rounds(env);
}

static bool test_dr03_sq_page(Env& env, const Args&) {
  for (uint32_t mrrs : {0u, 2u}) {
    env.pins.pcie.mrrs = mrrs;
    if (mrrs == 0) {
      if (!bring_up(env, 1, 128, 128)) return false;
    }
    // Move the tail to just before the page boundary at entry 64, then post across it.
    for (int pass = 0; pass < 3; ++pass) {
      uint32_t tail = env.driver->sqs[1].tail;
      uint32_t to_edge = (64 - tail % 64) % 64;
      uint32_t lead = to_edge > 4 ? to_edge - uint32_t(env.rng.range(1, 4)) : 0;
      while (lead) {
        uint32_t batch = std::min<uint32_t>(lead, 8);
        for (uint32_t i = 0; i < batch; ++i) env.post_rw(1, op::kRead, 1, random_slba(env, 1, 0), 0, 0);
        env.driver->ring(1);
        lead -= batch;
        if (!env.wait_idle(400000)) return false;
      }
      for (uint32_t i = 0; i < 8; ++i) env.post_rw(1, op::kWrite, 1, random_slba(env, 1, 0), 0, 0);
      env.driver->ring(1);
      if (!env.wait_idle(400000)) return false;
    }
  }
  return settle(env);
}

static bool test_dr04_admin_burst(Env& env, const Args&) {
  env.fw->config.take_delay_min = 300;
  env.fw->config.take_delay_max = 1500;
  env.fw->config.answer_delay_min = 200;
  env.fw->config.answer_delay_max = 2500;
  env.reset();
  if (!env.enable(16, 16)) return false;
  std::vector<uint16_t> cids;
  for (int i = 0; i < 10; ++i) {
    uint16_t cid = env.driver->next_cid(0);
    Sqe sqe;
    if (i == 3) {
      HostDriver::Buffer buffer = env.driver->make_prp(4096, 0);
      sqe = make_admin(op::kIdentify, cid, 1, 0, buffer.prp1, buffer.prp2);
      env.driver->post(0, sqe).pages = buffer.pages;
    } else {
      uint32_t fid = i % 2 ? 0x07 : 0x08;
      sqe = make_admin(i % 4 == 2 ? op::kSetFeatures : op::kGetFeatures, cid, fid, 0);
      env.driver->post(0, sqe);
    }
    cids.push_back(cid);
  }
  env.driver->ring(0);
  for (uint16_t cid : cids)
    if (!env.wait_cqe(0, cid, 400000)) return false;
  if (env.fw->max_entries_seen > 2) TB_ERROR("mailbox reported %u entries waiting", env.fw->max_entries_seen);
  return settle(env);
}

// Mask and unmask writes placed on every cycle offset around a CQE.
static bool test_dr05_mask(Env& env, const Args&) {
  if (!bring_up(env, 1, 16, 16)) return false;
  env.mem->config.aw_ready = env.mem->config.w_ready = 1.0;
  env.ftl->config.cpl_delay_min = env.ftl->config.cpl_delay_max = 0;

  // Calibrate: FTL completion to CQE write on this build.
  uint64_t cpl_cycle = 0;
  env.ftl->on_completion_sent = [&](uint64_t c) { cpl_cycle = c; };
  env.driver->post(1, make_io(op::kFlush, env.driver->next_cid(1), 1, 0, 0, 0, 0));
  env.driver->ring(1);
  if (!env.wait_idle(100000)) return false;
  int64_t latency = int64_t(env.last_cqe_aw_cycle) - int64_t(cpl_cycle);
  TB_INFO("completion to CQE: %" PRId64 " cycles", latency);

  for (int offset = -12; offset <= 12; ++offset) {
    const RefModel::Vector& vec = env.ref->vectors[1];
    uint64_t before = vec.messages;
    env.ftl->hold_completions = true;
    env.driver->post(1, make_io(op::kFlush, env.driver->next_cid(1), 1, 0, 0, 0, 0));
    env.driver->ring(1);
    if (!env.run_until([&] { return env.ftl->held() == 1; }, 50000, "FTL to hold the flush")) return false;
    env.bar_quiet();
    uint64_t release = env.cycle + 4;
    int64_t at = int64_t(release) + latency + offset;
    uint64_t mask_at = uint64_t(std::max<int64_t>(at, int64_t(env.cycle)));
    env.driver->mask_vector(1, true, mask_at);
    env.driver->mask_vector(1, false, mask_at + env.rng.range(2, 12));
    env.run(4);
    env.ftl->hold_completions = false;
    if (!env.wait_idle(100000)) return false;
    env.bar_quiet();
    env.run(100);
    if (vec.messages != before + 1)
      TB_ERROR("mask offset %d: %" PRIu64 " messages for one CQE", offset, vec.messages - before);
    if (!env.check_interrupts()) return false;
  }
  return settle(env);
}

static bool test_masked_fill(Env& env, const Args&) {
  if (!bring_up(env, 1, 16, 8)) return false;
  env.driver->mask_vector(1, true);
  env.bar_quiet();
  env.driver->cqs[1].consume = false;
  std::vector<uint16_t> cids;
  for (int i = 0; i < 12; ++i) cids.push_back(env.post_rw(1, op::kRead, 1, random_slba(env, 1, 7), 7, 0).cid);
  env.driver->ring(1);
  // Seven entries fill an 8-entry CQ
  if (!env.run_until([&] { return env.ref->vectors[1].cqes >= 7; }, 400000, "CQ to fill")) return false;
  env.run(3000);
  uint64_t posted = env.ref->vectors[1].cqes;
  if (posted != 7) TB_ERROR("%" PRIu64 " CQEs posted to a full 8-entry CQ", posted);
  if (env.ref->vectors[1].messages != 0) TB_ERROR("message sent while the vector was masked");
  if (!env.check_interrupts()) return false;
  env.driver->mask_vector(1, false);
  env.bar_quiet();
  env.run(200);
  if (env.ref->vectors[1].messages != 1) TB_ERROR("unmask sent %" PRIu64 " messages", env.ref->vectors[1].messages);
  env.driver->cqs[1].consume = true;
  for (uint16_t cid : cids)
    if (!env.wait_cqe(1, cid, 200000)) return false;
  if (!settle(env)) return false;
  const RefModel::Vector& vec = env.ref->vectors[1];
  // The CQEs posted after the unmask may share messages, but they need at least one more.
  if (vec.cqes > 7 && vec.messages < 2)
    TB_ERROR("%" PRIu64 " messages for %" PRIu64 " CQEs, 7 of them while masked", vec.messages, vec.cqes);
  return true;
}

static bool test_dr07_late_slverr(Env& env, const Args&) {
  if (!bring_up(env, 1, 16, 16)) return false;
  env.mem->config.write_latency_min = 300;
  env.mem->config.write_latency_max = 600;
  for (int round = 0; round < 4; ++round) {
    RefModel::Command& bad = env.post_rw(1, op::kRead, 1, random_slba(env, 1, 31), 31, round % 2 ? 0x200 : 0);
    uint16_t cid = bad.cid;
    env.inject_write_error_for = RefModel::key(1, cid);
    env.post_rw(1, op::kRead, 1, random_slba(env, 1, 7), 7, 0);
    env.driver->ring(1);
    Cqe cqe;
    if (!env.wait_cqe(1, cid, 200000, &cqe)) return false;
    if (env.inject_write_error_for) TB_ERROR("no write burst of SQ 1 CID %u got the error", cid);
    if (!env.wait_idle(200000)) return false;
  }
  return settle(env);
}

static bool test_bad_doorbell(Env& env, const Args&) {
  if (!bring_up(env, 1, 16, 16)) return false;
  size_t events = env.fw->events.size();
  HostDriver& driver = *env.driver;
  env.bar_write32(driver.sq_doorbell_addr(1), 16);  // at the size
  env.bar_write32(driver.sq_doorbell_addr(1), 40);  // past it
  env.bar_write32(driver.sq_doorbell_addr(5), 1);   // missing SQ
  env.bar_write32(driver.cq_doorbell_addr(7), 0);   // missing CQ
  env.bar_write32(driver.cq_doorbell_addr(1), 9);   // CQ head past the posted entries
  env.run(3000);
  // On the client build an event of the code of one still waiting merges into it, so each event stands for
  // itself and its merge count.
  std::vector<uint32_t> codes;
  for (size_t i = events; i < env.fw->events.size(); ++i)
    codes.insert(codes.end(), 1 + env.fw->events[i].count, env.fw->events[i].code);
  if (codes.size() != 5) TB_ERROR("%zu firmware events for 5 invalid doorbells", codes.size());
  for (size_t i = 0; i < codes.size(); ++i)
    if (codes[i] != (i < 3 ? 1u : 2u)) TB_ERROR("invalid doorbell event %zu has code %u", i, codes[i]);
  // The queue still works
  std::vector<uint16_t> cids;
  for (int i = 0; i < 3; ++i) cids.push_back(random_rw(env, 1, 8192).cid);
  env.driver->ring(1);
  for (uint16_t cid : cids)
    if (!env.wait_cqe(1, cid, 200000)) return false;
  return settle(env);
}

static bool test_local_errors(Env& env, const Args&) {
  env.ref->cfg.mdts = 2;  // 16 KiB
  if (!bring_up(env, 1, 32, 32)) return false;
  const uint64_t kHigh = 1ull << 55;
  std::vector<std::function<void()>> cases;
  auto plain = [&](uint8_t opcode, uint32_t nsid, uint64_t slba, uint32_t nlb, uint32_t dw0_extra = 0) {
    HostDriver::Buffer buffer = env.driver->make_prp(uint64_t(nlb + 1) * 512, 0);
    Sqe sqe = make_io(opcode, env.driver->next_cid(1), nsid, slba, nlb, buffer.prp1, buffer.prp2);
    sqe.set_dw(0, sqe.dw(0) | dw0_extra);
    env.driver->post(1, sqe).pages = buffer.pages;
  };
  cases.push_back([&] { plain(0x05, 1, 0, 0); });                 // compare: not supported
  cases.push_back([&] { plain(0x7f, 1, 0, 0); });
  cases.push_back([&] { plain(op::kRead, 1, 0, 0, 1u << 8); });   // fused
  cases.push_back([&] { plain(op::kRead, 1, 0, 0, 3u << 14); });  // PSDT reserved
  cases.push_back([&] { plain(op::kRead, 0, 0, 0); });
  cases.push_back([&] { plain(op::kRead, 3, 0, 0); });            // inactive
  cases.push_back([&] { plain(op::kWrite, 5, 0, 0); });
  cases.push_back([&] { plain(op::kFlush, 0xffffffffu, 0, 0); });
  cases.push_back([&] { plain(op::kRead, 4, 4090, 7); });         // past NSZE 4096
  cases.push_back([&] { plain(op::kWriteZeroes, 4, 4096, 0); });
  cases.push_back([&] { plain(op::kRead, 1, 0, 63); });           // 32 KiB over MDTS
  cases.push_back([&] {
    HostDriver::Buffer buffer = env.driver->make_prp(4096, 0);
    env.driver->post(1, make_io(op::kRead, env.driver->next_cid(1), 1, 0, 7, buffer.prp1 + 2, 0)).pages = buffer.pages;
  });
  cases.push_back([&] {
    env.driver->post(1, make_io(op::kWrite, env.driver->next_cid(1), 1, 0, 0, kHigh | 0x1000, 0));
  });
  cases.push_back([&] {
    // Two pages with an offset in PRP2, found during the transfer
    HostDriver::Buffer buffer = env.driver->make_prp(8192, 0);
    env.driver->post(1, make_io(op::kRead, env.driver->next_cid(1), 1, 0, 15, buffer.prp1, buffer.prp2 + 0x100)).pages =
        buffer.pages;
  });
  cases.push_back([&] {
    // List entry with an offset
    HostDriver::Buffer buffer = env.driver->make_prp(4 * 4096, 0);
    uint64_t entry = env.mem->read64(buffer.prp2 + 8);
    env.mem->write64(buffer.prp2 + 8, entry + 0x40);
    env.driver->post(1, make_io(op::kWrite, env.driver->next_cid(1), 1, 0, 31, buffer.prp1, buffer.prp2)).pages =
        buffer.pages;
  });
  for (size_t i = 0; i < cases.size(); ++i) {
    cases[i]();
    if (env.rng.chance(0.5)) random_rw(env, 1, 8192);
    env.driver->ring(1);
    if (!env.wait_idle(200000)) return false;
  }

  // Queue creation checks
  uint64_t base = env.driver->alloc_pages(1);
  std::vector<Sqe> admin = {
      make_admin(op::kCreateCq, 0, 0 | (15u << 16), 1 | (2u << 16), base),                                  // QID 0
      make_admin(op::kCreateCq, 0, uint32_t(env.build.io_queues + 1) | (15u << 16), 1 | (2u << 16), base),  // too high
      make_admin(op::kCreateCq, 0, 1 | (15u << 16), 1 | (2u << 16), base),                                  // exists
      make_admin(op::kCreateCq, 0, 2 | (0u << 16), 1 | (2u << 16), base),                                   // QSIZE 0
      make_admin(op::kCreateCq, 0, 2 | (4096u << 16), 1 | (2u << 16), base),                                // past MQES
      make_admin(op::kCreateCq, 0, 2 | (15u << 16), 0 | (2u << 16), base),                                  // PC 0
      make_admin(op::kCreateCq, 0, 2 | (15u << 16), 1 | (2u << 16), base + 0x80),                           // base offset
      make_admin(op::kCreateCq, 0, 2 | (15u << 16), 3 | (uint32_t(env.build.vectors) << 16), base),         // vector
      make_admin(op::kCreateSq, 0, 2 | (15u << 16), 1 | (0u << 16), base),                                  // CQID 0
      make_admin(op::kCreateSq, 0, 2 | (15u << 16), 1 | (9u << 16), base),                                  // no CQ 9
      make_admin(op::kCreateSq, 0, 1 | (15u << 16), 1 | (1u << 16), base),                                  // exists
  };
  for (const Sqe& sqe : admin)
    if (!env.admin(sqe)) return false;
  return settle(env);
}

// PRP1 ending one dword before a page end with a list that chains, and a 256 KiB list of 63 entries.
static bool test_dr10_prp_list(Env& env, const Args&) {
  if (!bring_up(env, 2, 16, 16)) return false;
  for (int round = 0; round < 4; ++round) {
    uint8_t opcode = round % 2 ? op::kWrite : op::kRead;
    uint32_t slots = uint32_t(env.rng.range(2, 6));
    // 17 pages: 16 list entries, the first list page holds slots - 1 of them and the chain
    env.post_rw(1, opcode, 1, random_slba(env, 1, 127), 127, 0xffc, uint32_t(kPage - 8 * slots));
    env.post_rw(2, opcode, 1, random_slba(env, 1, 511), 511, 0, 0);
    env.driver->ring(1);
    env.driver->ring(2);
    if (!env.wait_idle(1'000'000)) return false;
  }
  return settle(env);
}

static bool test_lat_idle(Env& env, const Args&) {
  if (!bring_up(env, 1, 64, 64)) return false;
  env.mem->config.ar_ready = env.mem->config.aw_ready = env.mem->config.w_ready = 1.0;
  env.mem->config.read_latency_min = env.mem->config.read_latency_max = 300;
  env.ftl->config.cpl_delay_min = env.ftl->config.cpl_delay_max = 0;
  uint64_t doorbell_cycle = 0, sqe_ar_cycle = 0, cpl_cycle = 0;
  env.on_host_ar = [&](const AxiAx& ax, uint64_t c) {
    if (ax.id >= 32 && ax.id < 48 && !sqe_ar_cycle) sqe_ar_cycle = c;
  };
  env.ftl->on_completion_sent = [&](uint64_t c) { cpl_cycle = c; };

  for (uint32_t entries : {1u, 8u}) {
    uint64_t worst_fetch = 0, worst_cpl = 0;
    for (int trial = 0; trial < 5; ++trial) {
      if (!env.wait_idle(100000)) return false;
      env.run(50);
      for (uint32_t i = 0; i < entries; ++i)
        env.driver->post(1, make_io(op::kFlush, env.driver->next_cid(1), 1, 0, 0, 0, 0));
      HostDriver::Sq& sq = env.driver->sqs[1];
      sq.rung = sq.tail;
      env.ref->sq_doorbell(1, sq.tail);
      sqe_ar_cycle = 0;
      env.bar->write32_accepted(bar::kDoorbell + 8, sq.tail, [&](uint64_t c) { doorbell_cycle = c; });
      if (!env.run_until([&] { return sqe_ar_cycle != 0; }, 2000, "SQE read after the doorbell")) return false;
      worst_fetch = std::max(worst_fetch, sqe_ar_cycle - doorbell_cycle);
      if (!env.wait_idle(100000)) return false;
      if (entries == 1) worst_cpl = std::max(worst_cpl, env.last_cqe_aw_cycle - cpl_cycle);
    }
    std::printf("MEASURE lat_doorbell_to_sqe_ar_%u %" PRIu64 " 12\n", entries, worst_fetch);
    if (worst_fetch > 12) TB_ERROR("SQE read %" PRIu64 " cycles after the doorbell, target 12", worst_fetch);
    if (entries == 1) {
      std::printf("MEASURE lat_ftl_cpl_to_cqe_aw %" PRIu64 " 16\n", worst_cpl);
      if (worst_cpl > 16) TB_ERROR("CQE write %" PRIu64 " cycles after the FTL completion, target 16", worst_cpl);
    }
  }
  return settle(env);
}

static bool test_perf_4k(Env& env, const Args& args) {
  uint64_t count = args.count ? args.count : 2000;
  HostMemConfig& host = env.mem->config;
  host.ar_ready = host.aw_ready = host.w_ready = 1.0;
  host.r_gap = 0;
  host.read_latency_min = 300;
  host.read_latency_max = 600;
  FtlConfig& ftl = env.ftl->config;
  ftl.cmd_ready = ftl.done_ready = 1.0;
  ftl.chunk_min = ftl.chunk_max = 4096;
  ftl.cpl_delay_min = ftl.cpl_delay_max = 0;
  ftl.max_transfers = 256;
  if (!bring_up(env, 4, 128, 128)) return false;
  for (auto& kv : env.driver->cqs) kv.second.doorbell_batch = 8;
  for (uint8_t opcode : {op::kRead, op::kWrite}) {
    uint64_t start = env.cycle;
    uint64_t first_cqes = env.ref->cqes;
    stream(env, {1, 2, 3, 4}, 64, count,
           [&](uint16_t sqid) { env.post_rw(sqid, opcode, 1, random_slba(env, 1, 7) & ~7ull, 7, 0); }, 16);
    if (!env.wait_idle(4'000'000)) return false;
    uint64_t cycles = env.last_cqe_aw_cycle - start;
    double bytes = double(env.ref->cqes - first_cqes) * 4096;
    double gbps = bytes / double(cycles) * 0.360;
    // Boot: the 3.9 GB/s raw rate of Gen4 x2 in both directions
    const char* name = opcode == op::kRead ? "read" : "write";
    double target = env.build.beat_bytes == 16 ? 3.9 : (opcode == op::kRead ? 6.5 : 6.0);
    std::printf("MEASURE perf_4k_%s_gbps %.2f %.1f\n", name, gbps, target);
    if (gbps < target) TB_ERROR("4 KiB %ss at %.2f GB/s, target %.1f", name, gbps, target);
  }
  return settle(env);
}

// Host read errors on data or on a PRP list of NVMe writes.
static bool read_error_rounds(Env& env, bool list) {
  for (int round = 0; round < 4; ++round) {
    uint32_t nlb = list ? 63 : 15;
    RefModel::Command& bad = env.post_rw(1, op::kWrite, 1, random_slba(env, 1, nlb), nlb, list ? 0 : 0x40);
    env.inject_read = list ? Env::ReadFault::kList : Env::ReadFault::kData;
    env.inject_read_for = RefModel::key(1, bad.cid);
    uint16_t cid = bad.cid;
    env.post_rw(1, op::kWrite, 1, random_slba(env, 1, 7), 7, 0);
    env.driver->ring(1);
    if (!env.wait_cqe(1, cid, 200000)) return false;
    if (env.inject_read != Env::ReadFault::kNone) TB_ERROR("no read of SQ 1 CID %u got the error", cid);
    env.inject_read = Env::ReadFault::kNone;
    if (!env.wait_idle(200000)) return false;
  }
  return env.check_interrupts();
}

static bool test_list_read_error(Env& env, const Args&) {
  if (!bring_up(env, 1, 16, 16)) return false;
  if (!read_error_rounds(env, true)) return false;
  return settle(env);
}

// Data read errors and, last, an SQE fetch error.
static bool test_read_errors(Env& env, const Args&) {
  if (!bring_up(env, 1, 16, 16)) return false;
  if (!read_error_rounds(env, false)) return false;

  // SQE fetch error: CSTS.CFS, firmware event 3, the entry dropped without a CQE
  size_t events = env.fw->events.size();
  env.inject_read = Env::ReadFault::kSqe;
  RefModel::Command& lost = env.post_rw(1, op::kRead, 1, 0, 0, 0);
  uint16_t cid = lost.cid;
  env.driver->ring(1);
  if (!env.run_until([&] { return env.injected_sqe_addr != 0; }, 100000, "the SQE fetch")) return false;
  env.run(3000);
  if (env.driver->done.count(RefModel::key(1, cid))) TB_ERROR("CQE for an SQE whose fetch failed");
  if (!(env.bar_read32(bar::kCsts) & 2)) TB_ERROR("CSTS.CFS clear after a host error on an SQE fetch");
  bool found = false;
  for (size_t i = events; i < env.fw->events.size(); ++i) found |= env.fw->events[i].code == 3;
  if (!found) TB_ERROR("no firmware event 3 after a host error on an SQE fetch");
  RefModel::Command* cmd = env.ref->find(1, cid);
  if (cmd) {
    for (uint64_t page : cmd->pages) env.driver->free_pages(page, 1);
    env.ref->retire(*cmd);
  }
  return Report::get().errors == 0;
}

// The SQ tail wraps while the fetch of the entries before the ring end is outstanding.
static bool test_sq_wrap_fetch(Env& env, const Args&) {
  if (!bring_up(env, 1, 8, 16)) return false;
  env.mem->config.read_latency_min = 400;
  env.mem->config.read_latency_max = 600;

  // SQE reads of SQ 1 on the bus by ID, and fetches from index 0 issued while one of them was still out. Such a
  // fetch must carry the ID of the read in flight.
  uint64_t ring_base = env.driver->sqs[1].base;
  std::map<uint32_t, int> open_reads;
  int wrapped = 0;
  env.on_host_ar = [&](const AxiAx& ax, uint64_t) {
    if (!is_sqe_id(ax.id) || env.ref->sq_of(ax.addr) != 1) return;
    if (ax.addr == ring_base && !open_reads.empty()) {
      wrapped++;
      if (!open_reads.count(ax.id))
        TB_ERROR("fetch from index 0 has ID %u while a read of SQ 1 with ID %u is in flight", ax.id,
                 open_reads.begin()->first);
    }
    open_reads[ax.id]++;
  };
  auto read_done = env.mem->on_read_done;
  env.mem->on_read_done = [&open_reads, read_done](const ReadBurst& burst) {
    if (read_done) read_done(burst);
    auto it = open_reads.find(burst.id);
    if (it != open_reads.end() && --it->second == 0) open_reads.erase(it);
  };

  for (int round = 0; round < 8; ++round) {
    HostDriver::Sq& sq = env.driver->sqs[1];
    uint32_t to_end = sq.size - sq.tail;
    uint32_t before = std::min<uint32_t>(to_end, uint32_t(env.rng.range(1, 3)));
    for (uint32_t i = 0; i < before; ++i) random_rw(env, 1, 8192);
    env.driver->ring(1);
    env.run(env.rng.range(1, 30));
    uint32_t after = std::min<uint32_t>(env.driver->sq_space(1), uint32_t(env.rng.range(1, 4)));
    for (uint32_t i = 0; i < after; ++i) random_rw(env, 1, 8192);
    if (after) env.driver->ring(1);
    if (!env.wait_idle(200000)) return false;
  }
  env.on_host_ar = nullptr;
  env.mem->on_read_done = read_done;
  std::printf("sq_wrap_fetch: %d fetches from index 0 while an older fetch of SQ 1 was out\n", wrapped);
  if (!wrapped)
    TB_ERROR("no fetch from index 0 was issued while an older fetch of SQ 1 was out, so the case did not happen");
  return settle(env);
}

// CC.EN cleared on an idle controller and set again: queues are gone, the MSI-X table stays.
static bool test_cc_disable(Env& env, const Args&) {
  if (!bring_up(env, 2, 16, 16)) return false;
  for (int round = 0; round < 3; ++round) {
    for (int i = 0; i < 8; ++i) random_rw(env, uint16_t(1 + i % 2), 16384);
    env.driver->ring(1);
    env.driver->ring(2);
    if (!env.wait_idle(300000)) return false;
    env.bar_quiet();
    if (!env.disable()) return false;
    env.driver->sqs.clear();
    env.driver->cqs.clear();
    env.mem->revoke_all();
    env.ref->clear_queues();
    for (uint32_t v = 0; v < uint32_t(env.build.vectors); ++v) {
      RefModel::Vector& vector = env.ref->vectors[v];
      if (!vector.programmed) continue;
      env.mem->grant(vector.address, 4, kAccessWrite);
      uint32_t entry = bar::kMsixTable + 16 * v;
      if (env.bar_read32(entry) != uint32_t(vector.address) || env.bar_read32(entry + 8) != vector.data)
        TB_ERROR("MSI-X table entry %u changed across CC.EN clear", v);
    }
    // Doorbells are ignored while CSTS.RDY is clear, so no host access may follow.
    env.bar_write32(env.driver->sq_doorbell_addr(1), 3);
    env.bar_write32(env.driver->sq_doorbell_addr(0), 1);
    env.run(2000);
    if (!env.enable()) return false;
    for (uint16_t q = 1; q <= 2; ++q)
      if (!env.create_cq(q, 16, q) || !env.create_sq(q, 16, q)) return false;
  }
  return settle(env);
}

// rst_n alone, in mid-traffic, with an access in the first cycle after it ends.
static bool test_reset_mid(Env& env, const Args&) {
  env.check_reset_readies = true;
  if (!bring_up(env, 2, 32, 32)) return false;
  for (int round = 0; round < 3; ++round) {
    for (int i = 0; i < 12; ++i) random_rw(env, uint16_t(1 + i % 2), 16384);
    env.driver->ring(1);
    env.driver->ring(2);
    env.run(env.rng.range(200, 1500));
    env.hard_reset(uint32_t(env.rng.range(1, 8)));

    // First cycle after reset: BAR0 and firmware reads
    bool bar_done = false, fw_done = false;
    uint32_t csts = 1, status = 0xffffffff;
    env.bar->read32(bar::kCsts, [&](uint64_t value, uint32_t, uint64_t) {
      csts = uint32_t(value);
      bar_done = true;
    });
    env.fw->lite.read(fwreg::kStatus, [&](uint32_t value, uint32_t) {
      status = value;
      fw_done = true;
    });
    if (!env.run_until([&] { return bar_done && fw_done; }, 1000, "reads after reset")) return false;
    if (csts & 1) TB_ERROR("CSTS.RDY set right after reset");
    if (status & 0x7) TB_ERROR("FW_STATUS 0x%x right after reset", status);

    if (!env.enable()) return false;
    for (uint16_t q = 1; q <= 2; ++q)
      if (!env.create_cq(q, 32, q) || !env.create_sq(q, 32, q)) return false;
    for (int i = 0; i < 6; ++i) random_rw(env, uint16_t(1 + i % 2), 16384);
    env.driver->ring(1);
    env.driver->ring(2);
    if (!env.wait_idle(400000)) return false;
  }
  return settle(env);
}

// Bus master enable dropped in mid-traffic. No request may be shown while it is low. With a request of the PF
// ready to show, the low enable is a fatal error: CSTS.CFS, event 10 and a drain that holds until CC.EN clears.
// With none, traffic goes on once it returns.
static bool test_bme_toggle(Env& env, const Args&) {
  if (!bring_up(env, 2, 32, 32)) return false;
  int fatal_rounds = 0;
  for (int round = 0; round < 4; ++round) {
    for (int i = 0; i < 10; ++i) random_rw(env, uint16_t(1 + i % 2), 16384);
    env.driver->ring(1);
    env.driver->ring(2);
    env.run(env.rng.range(100, 1500));
    size_t events = env.fw->events.size();
    uint64_t abort_alls = env.ftl->abort_all_count;
    env.pf().set_bus_master(false);
    env.run(env.rng.range(500, 3000));
    uint32_t csts = env.bar_read32(bar::kCsts);
    env.pf().set_bus_master(true);
    if (!(csts & 2)) {
      if (env.ftl->abort_all_count != abort_alls) TB_ERROR("round %d: abort-all with CSTS.CFS clear", round);
      if (!env.wait_idle(400000)) return false;
      continue;
    }
    fatal_rounds++;
    auto event_seen = [&] {
      for (size_t i = events; i < env.fw->events.size(); ++i)
        if (env.fw->events[i].code == 10 && env.fw->events[i].fn == 0) return true;
      return false;
    };
    if (!env.run_until(event_seen, 20000, "event 10 of the PF")) return false;
    if (env.ftl->abort_all_count != abort_alls + 1)
      TB_ERROR("round %d: %llu abort-all requests after the fatal error, expected 1", round,
               (unsigned long long)(env.ftl->abort_all_count - abort_alls));
    if (!(env.bar_read32(bar::kCsts) & 1)) TB_ERROR("round %d: CSTS.RDY fell before CC.EN was cleared", round);
    if (!env.disable()) return false;
    if (size_t held = env.pf().forget("CSTS.RDY has fallen after the fatal error"))
      TB_ERROR("round %d: firmware still held %zu admin commands after the drain", round, held);
    if (env.bar_read32(bar::kCsts) & 2) TB_ERROR("round %d: CSTS.CFS still set once CSTS.RDY has fallen", round);
    if (!env.enable()) return false;
    for (uint16_t q = 1; q <= 2; ++q)
      if (!env.create_cq(q, 32, q) || !env.create_sq(q, 32, q)) return false;
  }
  std::printf("bme_toggle: %d of 4 rounds met a request to show and took the fatal error\n", fatal_rounds);
  return settle(env);
}

// A CQ that the host stops draining holds back only its own SQ.
static bool test_cq_full_isolation(Env& env, const Args&) {
  if (!bring_up(env, 2, 32, 8)) return false;
  env.driver->cqs[1].consume = false;
  for (int i = 0; i < 20; ++i) random_rw(env, 1, 8192);
  env.driver->ring(1);
  if (!env.run_until([&] { return env.ref->vectors[1].cqes >= 7; }, 400000, "CQ 1 to fill")) return false;
  for (int round = 0; round < 4; ++round) {
    std::vector<uint16_t> cids;
    for (int i = 0; i < 6; ++i) cids.push_back(random_rw(env, 2, 16384).cid);
    env.driver->ring(2);
    for (uint16_t cid : cids)
      if (!env.wait_cqe(2, cid, 200000)) return false;
  }
  if (env.ref->vectors[1].cqes != 7) TB_ERROR("%" PRIu64 " CQEs on the full 7-slot CQ 1", env.ref->vectors[1].cqes);
  env.driver->cqs[1].consume = true;
  return settle(env);
}

// 512-byte reads from 16 queues at depth 32 (the boot build has 8 queues).
static bool test_perf_small(Env& env, const Args& args) {
  uint64_t count = args.count ? args.count : 4000;
  HostMemConfig& host = env.mem->config;
  host.ar_ready = host.aw_ready = host.w_ready = 1.0;
  host.r_gap = 0;
  FtlConfig& ftl = env.ftl->config;
  ftl.cmd_ready = ftl.done_ready = 1.0;
  ftl.chunk_min = ftl.chunk_max = 512;
  ftl.cpl_delay_min = ftl.cpl_delay_max = 0;
  ftl.max_transfers = 256;
  int queues = std::min(16, env.build.io_queues);
  if (!bring_up(env, queues, 64, 64)) return false;
  std::vector<uint16_t> sqs;
  for (int q = 1; q <= queues; ++q) sqs.push_back(uint16_t(q));
  uint64_t start = env.cycle, first = 0, last = 0, started = 0;
  env.ftl->on_command = [&](uint64_t c) {
    if (!started++) first = c;
    last = c;
  };
  stream(env, sqs, 32, count, [&](uint16_t sqid) { env.post_rw(sqid, op::kRead, 1, random_slba(env, 1, 0), 0, 0); }, 8);
  if (!env.wait_idle(4'000'000)) return false;
  double per_command = started > 1 ? double(last - first) / double(started - 1) : 0;
  std::printf("MEASURE perf_512_cycles_per_command %.1f 100\n", per_command);
  if (started < 2) TB_ERROR("%" PRIu64 " commands reached the FTL, too few to measure", started);
  if (per_command > 100.0) TB_ERROR("%.1f cycles per command, target 100", per_command);
  TB_INFO("%" PRIu64 " commands dispatched from cycle %" PRIu64 " to %" PRIu64 ", stream began at %" PRIu64, started,
          first, last, start);
  return settle(env);
}

// ADMIN PARKING AND DATA
static uint16_t submit_admin(Env& env, uint8_t opcode, uint32_t cdw10, uint32_t cdw11, uint64_t length = 0,
                             uint32_t prp1_offset = 0, uint32_t nsid = 0) {
  uint16_t cid = env.driver->next_cid(0);
  HostDriver::Buffer buffer;
  if (length) buffer = env.driver->make_prp(length, prp1_offset);
  Sqe sqe = make_admin(opcode, cid, cdw10, cdw11, buffer.prp1, buffer.prp2);
  sqe.set_dw(1, nsid);
  env.driver->post(0, sqe).pages = buffer.pages;
  env.driver->ring(0);
  return cid;
}

// Asynchronous Event Requests parked through MBX_PARK on an admin CQ of two entries.
static bool test_park_aer(Env& env, const Args&) {
  env.reset();
  env.fw->config.data_pieces_max = 3;
  if (!env.enable(4, 2)) return false;
  env.fw->park_hook = [](const Sqe& sqe) { return sqe.opcode() == op::kAsyncEvent; };
  HostDriver::Cq& admin_cq = env.driver->cqs[0];
  std::vector<uint16_t> written;  // admin CQEs in write order
  env.on_cqe = [&](uint16_t cqid, uint32_t, const Cqe& cqe, uint64_t) {
    if (cqid == 0) written.push_back(cqe.cid);
  };
  auto park = [&]() -> int {
    uint16_t cid = submit_admin(env, op::kAsyncEvent, 0, 0);
    if (!env.run_until([&] { return env.fw->parked_cid(cid); }, 100000, "firmware to park the AER")) return -1;
    return cid;
  };
  auto position = [&](uint16_t cid) {
    return int(std::find(written.begin(), written.end(), cid) - written.begin());
  };

  // Rounds 0 and 2: Identify answered and consumed, then the AER answered.
  // Round 1: the AER is answered while the host holds the Identify CQE.
  // Round 3: the AER is answered while firmware still holds the Identify, whose CQE has the only entry.
  for (int round = 0; round < 4; ++round) {
    int aer = park();
    if (aer < 0) return false;
    uint32_t dw0 = 0x00010002 + uint32_t(round) * 0x100;
    if (round == 3) env.fw->hold_answers = true;
    if (round == 1) admin_cq.consume = false;
    uint16_t identify = submit_admin(env, op::kIdentify, 1, 0, 4096);

    if (round == 0 || round == 2) {
      if (!env.wait_cqe(0, identify, 100000)) return false;
      env.run(100);
      if (!env.check_interrupts()) return false;
      env.fw->answer_parked(uint16_t(aer), dw0, Status{});
    } else if (round == 1) {
      if (!env.run_until([&] { return position(identify) < int(written.size()); }, 100000, "the Identify CQE")) return false;
      env.fw->answer_parked(uint16_t(aer), dw0, Status{});
      size_t seen = written.size();
      env.run(500);
      if (written.size() != seen) TB_ERROR("admin CQE written while the host held the only free entry");
      admin_cq.consume = true;
    } else {
      if (!env.run_until([&] { return env.fw->ready_to_answer(identify); }, 100000, "firmware to move the Identify data"))
        return false;
      env.fw->answer_parked(uint16_t(aer), dw0, Status{});
      env.run(300);
      if (position(uint16_t(aer)) < int(written.size()))
        TB_ERROR("AER CQE written while the Identify held the only admin CQ entry");
      admin_cq.consume = false;
      env.fw->hold_answers = false;
      if (!env.run_until([&] { return position(identify) < int(written.size()); }, 100000, "the Identify CQE")) return false;
      size_t seen = written.size();
      env.run(300);
      if (written.size() != seen) TB_ERROR("admin CQE written while the host held the Identify CQE");
      admin_cq.consume = true;
    }

    Cqe cqe;
    if (!env.wait_cqe(0, uint16_t(aer), 100000, &cqe)) return false;
    env.driver->done.erase(RefModel::key(0, identify));
    if (position(identify) > position(uint16_t(aer))) TB_ERROR("round %d: AER CQE ahead of the Identify CQE", round);
    if (cqe.dw0 != dw0) TB_ERROR("round %d: AER DW0 0x%08x, expected 0x%08x", round, cqe.dw0, dw0);
    if (!env.wait_idle(100000)) return false;
  }
  return settle(env);
}

// Identify and Get Log Page data moved by firmware through the transfer stream.
static bool test_identify_data(Env& env, const Args&) {
  env.reset();
  env.fw->config.data_pieces_max = 4;
  if (!env.enable(16, 16)) return false;
  struct Case {
    uint8_t opcode;
    uint32_t cdw10, cdw11;
    uint64_t length;
    uint32_t offset;
    uint32_t nsid;
  };
  auto log_page = [](uint32_t lid, uint64_t bytes, uint32_t offset) {
    uint32_t numd = uint32_t(bytes / 4 - 1);
    return Case{op::kGetLogPage, lid | (numd << 16), numd >> 16, bytes, offset, 0xffffffffu};
  };
  std::vector<Case> cases = {
      {op::kIdentify, 1, 0, 4096, 0, 0},        // controller, PRP1 only
      {op::kIdentify, 0, 0, 4096, 0x800, 1},    // namespace, PRP2 a second page
      log_page(0x02, 8192, 0),                  // PRP2 a second page
      log_page(0x01, 8192, 0x200),              // three pages, PRP2 a list
      log_page(0xC0, 6144, 0x400),              // PRP1 offset, PRP2 a second page
      log_page(0x03, 512, 0xE00),               // one page
  };
  for (int pass = 0; pass < 2; ++pass) {
    std::vector<uint16_t> cids;
    uint64_t before = env.data_bytes_checked, bytes = 0;
    for (const Case& c : cases) {
      cids.push_back(submit_admin(env, c.opcode, c.cdw10, c.cdw11, c.length, c.offset, c.nsid));
      bytes += c.length;
      // First pass one command at a time, second pass all in one burst of doorbells
      if (pass == 0 && !env.wait_cqe(0, cids.back(), 200000)) return false;
    }
    if (pass == 1)
      for (uint16_t cid : cids)
        if (!env.wait_cqe(0, cid, 400000)) return false;
    if (env.data_bytes_checked - before != bytes)
      TB_ERROR("pass %d: %" PRIu64 " admin data bytes compared, expected %" PRIu64, pass,
               env.data_bytes_checked - before, bytes);
  }
  return settle(env);
}

// MSI-X table, masks and the admin queue registers survive a CC.EN clear.
static bool reenable_keep(Env& env) {
  env.bar->write32_accepted(bar::kCc, 1 | (6u << 16) | (4u << 20), [&env](uint64_t) { env.mem->enabled = true; });
  env.bar_quiet();
  return env.run_until(
      [&] {
        if (env.cycle % 16) return false;
        return (env.bar_read32(bar::kCsts) & 1) != 0;
      },
      100000, "CSTS.RDY after CC.EN");
}

static bool test_msix_keep(Env& env, const Args&) {
  if (!bring_up(env, 1, 16, 16)) return false;
  uint32_t aqa = env.bar_read32(bar::kAqa);
  uint64_t asq = env.bar_read32(bar::kAsq) | uint64_t(env.bar_read32(bar::kAsq + 4)) << 32;
  uint64_t acq = env.bar_read32(bar::kAcq) | uint64_t(env.bar_read32(bar::kAcq + 4)) << 32;
  HostDriver::Sq admin_sq = env.driver->sqs[0];
  HostDriver::Cq admin_cq = env.driver->cqs[0];

  // Round 1 leaves vector 1 masked across the reset, so its CQEs must pend until the unmask.
  for (int round = 0; round < 3; ++round) {
    std::vector<uint16_t> cids;
    for (int i = 0; i < 6; ++i) cids.push_back(random_rw(env, 1, 8192).cid);
    env.driver->ring(1);
    if (!env.wait_idle(300000)) return false;
    env.run(200);
    if (!env.check_interrupts()) return false;
    if (env.ref->vectors[1].messages == 0 && !env.ref->vectors[1].masked) TB_ERROR("round %d: no message on vector 1", round);
    if (round == 1) {
      env.driver->mask_vector(1, true);
      env.bar_quiet();
    }

    if (!env.disable()) return false;
    env.driver->sqs.clear();
    env.driver->cqs.clear();
    env.mem->revoke_all();
    env.ref->clear_queues();
    for (uint32_t v = 0; v < uint32_t(env.build.vectors); ++v)
      if (env.ref->vectors[v].programmed) env.mem->grant(env.ref->vectors[v].address, 4, kAccessWrite);

    // CC.EN again, with no write to AQA, ASQ, ACQ or the MSI-X table
    if (!reenable_keep(env)) return false;
    env.driver->add_cq(0, admin_cq.base, admin_cq.size, 0, true);
    env.driver->add_sq(0, admin_sq.base, admin_sq.size, 0);
    if (env.bar_read32(bar::kAqa) != aqa) TB_ERROR("AQA changed across CC.EN clear");
    if ((env.bar_read32(bar::kAsq) | uint64_t(env.bar_read32(bar::kAsq + 4)) << 32) != asq)
      TB_ERROR("ASQ changed across CC.EN clear");
    if ((env.bar_read32(bar::kAcq) | uint64_t(env.bar_read32(bar::kAcq + 4)) << 32) != acq)
      TB_ERROR("ACQ changed across CC.EN clear");
    const RefModel::Vector& vector = env.ref->vectors[1];
    uint32_t entry = bar::kMsixTable + 16;
    if (env.bar_read32(entry) != uint32_t(vector.address) || env.bar_read32(entry + 4) != uint32_t(vector.address >> 32) ||
        env.bar_read32(entry + 8) != vector.data)
      TB_ERROR("MSI-X table entry 1 changed across CC.EN clear");
    if ((env.bar_read32(entry + 12) & 1) != (round == 1 ? 1u : 0u))
      TB_ERROR("round %d: vector 1 mask bit changed across CC.EN clear", round);

    if (!env.create_cq(1, 16, 1, true, false) || !env.create_sq(1, 16, 1)) return false;
    for (int i = 0; i < 6; ++i) random_rw(env, 1, 8192);
    env.driver->ring(1);
    if (!env.wait_idle(300000)) return false;
    env.run(200);
    if (!env.check_interrupts()) return false;
    if (round != 1 && vector.messages == 0) TB_ERROR("round %d: no message on vector 1 after re-enable", round);
    if (round == 1) {
      if (vector.messages != 0) TB_ERROR("message on masked vector 1 after re-enable");
      env.driver->mask_vector(1, false);
      env.bar_quiet();
      env.run(200);
      if (vector.messages != 1) TB_ERROR("unmask after re-enable sent %" PRIu64 " messages", vector.messages);
    }
  }
  return settle(env);
}

// MODEL COUNTEREXAMPLES
// Two single-entry fetches with the first one's data held back. The second fetch carries the ID of the first, so
// neither command completes before the held read returns, and the CQE of the second entry reports both consumed.
static bool test_model_sq_head_in_order(Env& env, const Args&) {
  if (!bring_up(env, 1, 3, 3)) return false;
  env.mem->config.read_latency_min = env.mem->config.read_latency_max = 300;
  bool hold_next = false;
  std::vector<std::pair<uint32_t, uint64_t>> reads;  // ID and last beat of each SQE read of the round
  env.mem->read_latency_hook = [&](const AxiAx& ax, uint64_t latency) -> uint64_t {
    if (!is_sqe_id(ax.id)) return latency;
    reads.push_back({ax.id, 0});
    if (!hold_next) return latency;
    hold_next = false;
    return 3000;
  };
  auto read_done = env.mem->on_read_done;
  env.mem->on_read_done = [&](const ReadBurst& burst) {
    if (read_done) read_done(burst);
    for (auto& read : reads)
      if (is_sqe_id(burst.id) && read.first == burst.id && !read.second) {
        read.second = env.cycle;
        break;
      }
  };
  for (int round = 0; round < 8; ++round) {
    HostDriver::Sq& sq = env.driver->sqs[1];
    uint32_t first_index = sq.tail;
    hold_next = true;
    reads.clear();
    uint16_t first = env.driver->post(1, make_io(op::kFlush, env.driver->next_cid(1), 1, 0, 0, 0, 0)).cid;
    env.driver->ring(1);
    if (!env.run_until([&] { return !reads.empty(); }, 20000, "the first SQE fetch")) return false;
    uint16_t second = env.post_rw(1, op::kRead, 1, random_slba(env, 1, 0), 0, 0).cid;
    env.driver->ring(1);

    Cqe cqe;
    if (!env.wait_cqe(1, second, 6000, &cqe)) return false;
    if (reads.size() != 2) {
      TB_ERROR("round %d: %zu SQE reads for two single-entry fetches", round, reads.size());
    } else {
      if (reads[1].first != reads[0].first)
        TB_ERROR("round %d: second SQE read has ID %u while the first, ID %u, is in flight", round, reads[1].first,
                 reads[0].first);
      if (!reads[0].second || !reads[1].second || reads[1].second <= reads[0].second)
        TB_ERROR("round %d: second SQE read returned in cycle %" PRIu64 ", the held first in cycle %" PRIu64, round,
                 reads[1].second, reads[0].second);
    }
    if (cqe.sqhd != (first_index + 2) % 3)
      TB_ERROR("round %d: SQ head %u in the CQE of the second entry, expected %u past both entries", round, cqe.sqhd,
               (first_index + 2) % 3);
    if (!env.wait_cqe(1, first, 20000, &cqe)) return false;
    if (cqe.sqhd == first_index)
      TB_ERROR("round %d: SQ head %u in the CQE of the first entry, which is that entry", round, cqe.sqhd);
    if (!env.wait_idle(20000)) return false;
  }
  env.mem->read_latency_hook = nullptr;
  env.mem->on_read_done = read_done;
  return settle(env);
}

// A CQE held at the write mux behind data bursts: its MSI-X message must still follow it.
static bool test_model_msix_after_cqe(Env& env, const Args&) {
  if (!bring_up(env, 1, 4, 4)) return false;
  HostMemConfig& host = env.mem->config;
  host.write_latency_min = 300;
  host.write_latency_max = 600;
  host.aw_ready = 0.3;
  host.w_ready = 0.5;
  env.ftl->config.chunk_min = env.ftl->config.chunk_max = 4096;
  env.ftl->config.cpl_delay_min = env.ftl->config.cpl_delay_max = 0;
  std::set<uint32_t> written;
  bool first_message = true;
  uint32_t first_done = 0;
  env.on_cqe = [&](uint16_t cqid, uint32_t, const Cqe& cqe, uint64_t) {
    if (cqid == 1) written.insert(RefModel::key(cqe.sqid, cqe.cid));
  };
  env.ftl->on_completion_sent = [&](uint64_t) {
    if (!first_done) first_done = env.ftl->last_cpl_key;
  };
  env.on_msix = [&](int vector, uint64_t) {
    if (vector != 1 || !first_message) return;
    first_message = false;
    if (!written.count(first_done))
      TB_ERROR("first message of the round lands before the CQE of CID %u, the first one completed", first_done & 0xffff);
  };
  for (int round = 0; round < 6; ++round) {
    written.clear();
    first_message = true;
    first_done = 0;
    uint16_t earlier = env.post_rw(1, op::kRead, 1, random_slba(env, 1, 7), 7, 0).cid;
    env.post_rw(1, op::kRead, 1, random_slba(env, 1, 7), 7, 0);
    uint64_t transfers = env.ftl->transfers;
    // The first command moves its data only once the second one's transfer is on its way.
    env.ftl->may_transfer = [&, earlier, transfers](const RefModel::Command& cmd) {
      return cmd.cid != earlier || env.ftl->transfers > transfers;
    };
    env.driver->ring(1);
    if (!env.wait_idle(200000)) return false;
    if (first_message) TB_ERROR("round %d: no message on vector 1", round);
  }
  env.ftl->may_transfer = nullptr;
  return settle(env);
}

// Completions on one CQ in consecutive cycles, with local errors meeting them.
static bool test_model_cpl_pop_link_read(Env& env, const Args&) {
  if (!bring_up(env, 1, 16, 8)) return false;
  HostMemConfig& host = env.mem->config;
  host.aw_ready = host.w_ready = host.ar_ready = 1.0;
  host.read_latency_min = host.read_latency_max = 300;
  FtlConfig& ftl = env.ftl->config;
  ftl.cpl_delay_min = ftl.cpl_delay_max = 0;
  ftl.cmd_ready = ftl.done_ready = 1.0;
  std::vector<uint32_t> completed, posted;
  env.ftl->on_completion_sent = [&](uint64_t) { completed.push_back(env.ftl->last_cpl_key); };
  env.on_cqe = [&](uint16_t cqid, uint32_t, const Cqe& cqe, uint64_t) {
    if (cqid == 1) posted.push_back(RefModel::key(cqe.sqid, cqe.cid));
  };
  auto flush = [&] { return env.driver->post(1, make_io(op::kFlush, env.driver->next_cid(1), 1, 0, 0, 0, 0)).cid; };
  auto bad = [&] { return env.driver->post(1, make_io(0x7f, env.driver->next_cid(1), 1, 0, 0, 0, 0)).cid; };

  // Calibrate doorbell to local CQE and FTL completion to CQE on this build.
  uint64_t cqe_cycle = 0, cpl_cycle = 0;
  auto track = env.on_cqe;
  env.on_cqe = [&](uint16_t cqid, uint32_t index, const Cqe& cqe, uint64_t cycle) {
    track(cqid, index, cqe, cycle);
    cqe_cycle = env.last_cqe_aw_cycle;
  };
  env.bar_quiet();
  uint64_t ring_at = env.cycle + 10;
  bad();
  env.driver->ring(1, ring_at);
  if (!env.wait_idle(20000)) return false;
  int64_t local_latency = int64_t(cqe_cycle) - int64_t(ring_at);
  env.ftl->on_completion_sent = [&](uint64_t c) {
    completed.push_back(env.ftl->last_cpl_key);
    cpl_cycle = c;
  };
  flush();
  env.driver->ring(1);
  if (!env.wait_idle(20000)) return false;
  int64_t ftl_latency = int64_t(cqe_cycle) - int64_t(cpl_cycle);
  TB_INFO("doorbell to local CQE %" PRId64 ", completion to CQE %" PRId64, local_latency, ftl_latency);

  struct Round {
    uint32_t gap;
    bool local;
    int offset;
  };
  std::vector<Round> rounds;
  for (uint32_t gap = 0; gap <= 8; ++gap) rounds.push_back({gap, false, 0});
  for (uint32_t gap = 0; gap <= 1; ++gap)
    for (int offset = -6; offset <= 6; ++offset) rounds.push_back({gap, true, offset});
  for (const Round& round : rounds) {
    completed.clear();
    posted.clear();
    ftl.cpl_gap = round.gap;
    env.ftl->hold_completions = true;
    for (int i = 0; i < 4; ++i) flush();
    env.driver->ring(1);
    if (!env.run_until([&] { return env.ftl->held() == 4; }, 20000, "FTL to hold four commands")) return false;
    env.bar_quiet();
    uint64_t release = env.cycle + 20;
    if (round.local) {
      // The first completion is taken in the cycle after the release.
      int64_t at = int64_t(release) + 1 + ftl_latency - local_latency + round.offset;
      bad();
      env.driver->ring(1, uint64_t(std::max<int64_t>(at, int64_t(env.cycle) + 1)));
    }
    env.run(release - env.cycle);
    env.ftl->hold_completions = false;
    if (!env.wait_idle(20000)) return false;
    std::vector<uint32_t> from_ftl;
    for (uint32_t key : posted)
      if (std::find(completed.begin(), completed.end(), key) != completed.end()) from_ftl.push_back(key);
    if (completed.size() != 4 || from_ftl != completed || posted.size() != (round.local ? 5u : 4u))
      TB_ERROR("gap %u offset %d: %zu completions, %zu CQEs, CQE order %s the completion order", round.gap, round.offset,
               completed.size(), posted.size(), from_ftl == completed ? "matches" : "differs from");
  }
  ftl.cpl_gap = 0;
  return settle(env);
}

// PRP LIST REUSE
// Commands in turn with the same PRP1 and list page, the list rewritten between them.
static bool test_prp_list_reuse(Env& env, const Args&) {
  if (!bring_up(env, 1, 64, 64)) return false;
  int same_slot = 0, pairs = 0;
  for (int pair = 0; pair < 8; ++pair) {
    uint32_t pages = uint32_t(env.rng.range(3, 8));
    uint32_t nlb = pages * 8 - 1;
    uint32_t list_offset = uint32_t(env.rng.range(0, (kPage - 8 * pages) / 8)) * 8;
    uint8_t opcode = pair % 2 ? op::kWrite : op::kRead;
    uint64_t first_page = env.driver->alloc_pages(1);
    uint64_t list = env.driver->alloc_pages(1);
    uint64_t slba = random_slba(env, 1, nlb);
    uint32_t previous_slot = 0;
    for (int turn = 0; turn < 3; ++turn) {
      std::vector<uint64_t> data_pages;
      for (uint32_t i = 1; i < pages; ++i) {
        data_pages.push_back(env.driver->alloc_pages(1));
        env.mem->write64(list + list_offset + 8 * (i - 1), data_pages.back());
      }
      if (opcode == op::kWrite) {
        for (uint64_t i = 0; i < kPage; ++i) env.mem->write8(first_page + i, uint8_t(env.rng.next()));
        for (uint64_t page : data_pages)
          for (uint64_t i = 0; i < kPage; ++i) env.mem->write8(page + i, uint8_t(env.rng.next()));
      }
      uint16_t cid = env.driver->next_cid(1);
      RefModel::Command& cmd = env.driver->post(1, make_io(opcode, cid, 1, slba, nlb, first_page, list + list_offset));
      cmd.pages = data_pages;
      env.driver->ring(1);
      if (!env.wait_cqe(1, cid, 200000)) return false;
      if (turn > 0) {
        pairs++;
        same_slot += env.ftl->last_cmd_slot == previous_slot;
      }
      previous_slot = env.ftl->last_cmd_slot;

      // On odd pairs, flushes bring the slot free list round to the same slot, if it is a FIFO.
      if (pair % 2 == 1 && turn < 2) {
        uint32_t pad = uint32_t(env.build.slots - 1);
        while (pad) {
          uint32_t batch = std::min<uint32_t>(pad, 32);
          for (uint32_t i = 0; i < batch; ++i)
            env.driver->post(1, make_io(op::kFlush, env.driver->next_cid(1), 1, 0, 0, 0, 0));
          env.driver->ring(1);
          if (!env.wait_idle(200000)) return false;
          pad -= batch;
        }
      }
    }
    env.driver->free_pages(first_page, 1);
    env.driver->free_pages(list, 1);
  }
  std::printf("prp_list_reuse: %d of %d later commands took the previous command's slot\n", same_slot, pairs);
  return settle(env);
}

// RESET EDGES
// Requests presented in the first cycle after rst_n rises, then CC.EN cleared and the first access after RDY falls.
static bool test_reset_first_cycle(Env& env, const Args&) {
  env.check_reset_readies = true;
  if (!bring_up(env, 2, 32, 32)) return false;
  for (int round = 0; round < 4; ++round) {
    for (int i = 0; i < 12; ++i) random_rw(env, uint16_t(1 + i % 2), 16384);
    env.driver->ring(1);
    env.driver->ring(2);
    env.run(env.rng.range(200, 1500));

    uint32_t aqa = uint32_t(env.rng.range(1, 63)) | uint32_t(env.rng.range(1, 63)) << 16;
    uint32_t mdts = uint32_t(env.rng.range(1, 6));
    uint64_t bar_accept = 0, fw_done = 0, xfer_done = 0;
    uint32_t xfer_status = 99;
    size_t events = env.fw->events.size();
    uint64_t release = 0;
    env.hard_reset(uint32_t(env.rng.range(1, 8)), [&] {
      env.bar->write32_accepted(bar::kAqa, aqa, [&](uint64_t cycle) { bar_accept = cycle; });
      env.fw->lite.write(fwreg::kCfgMdts, mdts, [&](uint32_t, uint32_t) { fw_done = env.cycle; });
      // No slot is owned after reset and the HMB is disabled (or not built), so this is a protocol error.
      FtlXfer xfer;
      xfer.slot = uint32_t(env.rng.range(0, env.build.slots - 1));
      xfer.to_host = round % 2 == 0;
      xfer.hmb = true;
      xfer.sram_addr = 0x1000;
      xfer.length = 512;
      env.ftl->raw_transfer(xfer, [&](const FtlDone& done, uint64_t cycle) {
        xfer_status = done.status;
        xfer_done = cycle;
      });
    });
    release = env.cycle;
    env.step();
    if (!env.pins.bar.aw_valid || !env.pins.fw.aw_valid || !env.pins.xfer_valid)
      TB_ERROR("round %d: requests not presented in the first cycle after reset", round);
    if (!env.run_until([&] { return bar_accept && fw_done && xfer_done; }, 2000, "requests after reset")) return false;
    if (bar_accept < release) TB_ERROR("BAR0 write accepted before reset ended");
    if (xfer_status != kXferProtocol) TB_ERROR("round %d: transfer after reset answered with %u, expected 4", round, xfer_status);
    env.bar_quiet();
    if (env.bar_read32(bar::kAqa) != aqa) TB_ERROR("round %d: AQA written in the first cycle reads back wrong", round);
    uint32_t mdts_read = 0;
    bool got = false;
    env.fw->lite.read(fwreg::kCfgMdts, [&](uint32_t value, uint32_t) {
      mdts_read = value;
      got = true;
    });
    if (!env.run_until([&] { return got; }, 1000, "CFG_MDTS read")) return false;
    if ((mdts_read & 0xf) != mdts) TB_ERROR("round %d: CFG_MDTS written in the first cycle reads %u", round, mdts_read);
    // The boot build has no HMB and no event for it is named, so it is taken as an FTL protocol error.
    uint32_t want_code = env.build.hmb ? 8 : 6;
    uint32_t want_info = env.build.hmb ? 1 : 0;
    std::string want = "firmware event " + std::to_string(want_code) + " for the transfer";
    if (!env.run_until(
            [&] {
              for (size_t i = events; i < env.fw->events.size(); ++i)
                if (env.fw->events[i].code == want_code && (!env.build.hmb || env.fw->events[i].info == want_info))
                  return true;
              return false;
            },
            2000, want.c_str()))
      return false;

    if (!env.enable()) return false;
    for (uint16_t q = 1; q <= 2; ++q)
      if (!env.create_cq(q, 32, q) || !env.create_sq(q, 32, q)) return false;
  }

  // CC.EN clear on an idle controller, with the first BAR0 access right after RDY reads 0
  for (int round = 0; round < 2; ++round) {
    for (int i = 0; i < 8; ++i) random_rw(env, uint16_t(1 + i % 2), 16384);
    env.driver->ring(1);
    env.driver->ring(2);
    if (!env.wait_idle(300000)) return false;
    env.bar_quiet();
    env.bar_write32(bar::kCc, (6u << 16) | (4u << 20));
    bool ready = true;
    uint64_t start = env.cycle;
    while (ready) {
      if (env.cycle - start > 200000) {
        TB_ERROR("CSTS.RDY still set 200000 cycles after CC.EN clear");
        return false;
      }
      if (!env.run_until([&] { return env.bar->idle(); }, 1000, "BAR0 idle")) return false;
      bool got = false;
      env.bar->read32(bar::kCsts, [&](uint64_t value, uint32_t, uint64_t) {
        ready = value & 1;
        got = true;
      });
      if (!env.run_until([&] { return got; }, 1000, "CSTS read")) return false;
    }
    env.mem->enabled = false;
    env.mem->disabled_reason = "CSTS.RDY has fallen";
    uint32_t aqa = uint32_t(env.rng.range(1, 63)) | uint32_t(env.rng.range(1, 63)) << 16;
    uint64_t accept = 0;
    uint64_t fallen = env.cycle;
    env.bar->write32_accepted(bar::kAqa, aqa, [&](uint64_t cycle) { accept = cycle; });
    env.bar->write32(env.driver->sq_doorbell_addr(1), 1);
    if (env.bar_read32(bar::kAqa) != aqa) TB_ERROR("AQA written right after CSTS.RDY fell reads back wrong");
    TB_INFO("first BAR0 write %" PRIu64 " cycles after RDY read 0", accept - fallen);
    env.run(500);
    env.driver->sqs.clear();
    env.driver->cqs.clear();
    env.mem->revoke_all();
    env.ref->clear_queues();
    for (uint32_t v = 0; v < uint32_t(env.build.vectors); ++v)
      if (env.ref->vectors[v].programmed) env.mem->grant(env.ref->vectors[v].address, 4, kAccessWrite);
    if (!env.enable()) return false;
    for (uint16_t q = 1; q <= 2; ++q)
      if (!env.create_cq(q, 32, q) || !env.create_sq(q, 32, q)) return false;
  }
  for (int i = 0; i < 8; ++i) random_rw(env, uint16_t(1 + i % 2), 16384);
  env.driver->ring(1);
  env.driver->ring(2);
  return settle(env);
}

const std::vector<TestEntry>& tests() {
  static const std::vector<TestEntry> list = {
      {"smoke", test_smoke, 400'000},
      {"rw_multi", test_rw_multi, 3'000'000},
      {"wrap", test_wrap, 2'000'000},
      {"dr01_shared_cq", test_dr01_shared_cq, 3'000'000},
      {"dr02_cq_burst", test_dr02_cq_burst, 2'000'000},
      {"msix_merge", test_msix_merge, 2'000'000},
      {"dr03_sq_page", test_dr03_sq_page, 4'000'000},
      {"dr04_admin_burst", test_dr04_admin_burst, 2'000'000},
      {"dr05_mask", test_dr05_mask, 2'000'000},
      {"masked_fill", test_masked_fill, 2'000'000},
      {"dr07_late_slverr", test_dr07_late_slverr, 2'000'000},
      {"bad_doorbell", test_bad_doorbell, 1'000'000},
      {"local_errors", test_local_errors, 3'000'000},
      {"dr10_prp_list", test_dr10_prp_list, 3'000'000},
      {"read_errors", test_read_errors, 2'000'000},
      {"list_read_error", test_list_read_error, 2'000'000},
      {"sq_wrap_fetch", test_sq_wrap_fetch, 2'000'000},
      {"cc_disable", test_cc_disable, 2'000'000},
      {"reset_mid", test_reset_mid, 3'000'000},
      {"lat_idle", test_lat_idle, 1'000'000},
      {"bme_toggle", test_bme_toggle, 2'000'000},
      {"cq_full_isolation", test_cq_full_isolation, 2'000'000},
      {"perf_4k", test_perf_4k, 400'000'000},
      {"perf_small", test_perf_small, 40'000'000},
      {"park_aer", test_park_aer, 1'000'000},
      {"identify_data", test_identify_data, 2'000'000},
      {"msix_keep", test_msix_keep, 2'000'000},
      {"model_sq_head_in_order", test_model_sq_head_in_order, 1'000'000},
      {"model_msix_after_cqe", test_model_msix_after_cqe, 1'000'000},
      {"model_cpl_pop_link_read", test_model_cpl_pop_link_read, 1'000'000},
      {"prp_list_reuse", test_prp_list_reuse, 3'000'000},
      {"reset_first_cycle", test_reset_first_cycle, 3'000'000},
  };
  return list;
}

}  // namespace sx
