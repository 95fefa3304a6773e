#include "tests.h"

#include <algorithm>
#include <cinttypes>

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

static bool finish(Env& env, bool exact_interrupts, uint64_t limit = 2'000'000) {
  if (!env.wait_idle(limit)) return false;
  env.run(200);
  return env.check_interrupts(exact_interrupts);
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
  if (!finish(env, true)) return false;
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
  return finish(env, true);
}

static bool test_wrap(Env& env, const Args& args) {
  if (!bring_up(env, 2, 7, 5)) return false;
  env.driver->cqs[1].doorbell_batch = 2;
  stream(env, {1, 2}, 6, args.count ? args.count : 80, [&](uint16_t sqid) { random_rw(env, sqid, 4096, false); }, 3);
  return finish(env, true);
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
  return finish(env, true);
}

static bool test_dr02_cq_burst(Env& env, const Args&) {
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
  return finish(env, true);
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
  return finish(env, true);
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
  return finish(env, true);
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
    if (!env.check_interrupts(false)) return false;
  }
  return finish(env, true);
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
  if (!env.check_interrupts(false)) return false;
  env.driver->mask_vector(1, false);
  env.bar_quiet();
  env.run(200);
  if (env.ref->vectors[1].messages != 1) TB_ERROR("unmask sent %" PRIu64 " messages", env.ref->vectors[1].messages);
  env.driver->cqs[1].consume = true;
  for (uint16_t cid : cids)
    if (!env.wait_cqe(1, cid, 200000)) return false;
  if (!finish(env, false)) return false;
  const RefModel::Vector& vec = env.ref->vectors[1];
  if (vec.messages != 1 + (vec.cqes - 7))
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
  return finish(env, true);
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
  size_t seen = env.fw->events.size() - events;
  if (seen != 5) TB_ERROR("%zu firmware events for 5 invalid doorbells", seen);
  for (size_t i = events; i < env.fw->events.size(); ++i) {
    const FwEvent& e = env.fw->events[i];
    bool sq_event = i - events < 3;
    if (e.code != (sq_event ? 1u : 2u)) TB_ERROR("invalid doorbell event %zu has code %u", i - events, e.code);
  }
  // The queue still works
  std::vector<uint16_t> cids;
  for (int i = 0; i < 3; ++i) cids.push_back(random_rw(env, 1, 8192).cid);
  env.driver->ring(1);
  for (uint16_t cid : cids)
    if (!env.wait_cqe(1, cid, 200000)) return false;
  return finish(env, true);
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
  return finish(env, true);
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
  return finish(env, true);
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
    if (entries == 1) std::printf("MEASURE lat_ftl_cpl_to_cqe_aw %" PRIu64 " 16\n", worst_cpl);
  }
  return finish(env, true);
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
    // Client targets are the use-case figures; boot must carry the raw Gen4 x2 rate.
    const char* target = env.build.beat_bytes == 16 ? "3.9" : opcode == op::kRead ? "6.5" : "6.0";
    std::printf("MEASURE perf_4k_%s_gbps %.2f %s\n", opcode == op::kRead ? "read" : "write", gbps, target);
  }
  return finish(env, true);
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
  return env.check_interrupts(true);
}

static bool test_list_read_error(Env& env, const Args&) {
  if (!bring_up(env, 1, 16, 16)) return false;
  if (!read_error_rounds(env, true)) return false;
  return finish(env, true);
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
  return finish(env, true);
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
  return finish(env, true);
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
  return finish(env, true);
}

// Bus master enable dropped in mid-traffic: no new host request until it returns.
static bool test_bme_toggle(Env& env, const Args&) {
  if (!bring_up(env, 2, 32, 32)) return false;
  for (int round = 0; round < 4; ++round) {
    for (int i = 0; i < 10; ++i) random_rw(env, uint16_t(1 + i % 2), 16384);
    env.driver->ring(1);
    env.driver->ring(2);
    env.run(env.rng.range(100, 1500));
    env.pins.pcie.bus_master_en = false;
    env.run(env.rng.range(500, 3000));
    env.pins.pcie.bus_master_en = true;
    if (!env.wait_idle(400000)) return false;
  }
  return finish(env, true);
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
  return finish(env, true);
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
  TB_INFO("%" PRIu64 " commands dispatched from cycle %" PRIu64 " to %" PRIu64 ", stream began at %" PRIu64, started,
          first, last, start);
  return finish(env, true);
}

const std::vector<TestEntry>& tests() {
  static const std::vector<TestEntry> list = {
      {"smoke", test_smoke, 400'000},
      {"rw_multi", test_rw_multi, 3'000'000},
      {"wrap", test_wrap, 2'000'000},
      {"dr01_shared_cq", test_dr01_shared_cq, 3'000'000},
      {"dr02_cq_burst", test_dr02_cq_burst, 2'000'000},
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
  };
  return list;
}

}  // namespace sx
