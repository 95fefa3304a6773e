#include <algorithm>
#include <cinttypes>
#include <deque>
#include <functional>
#include <memory>
#include <set>
#include <tuple>

#include "tests.h"

namespace sx {

// SETUP
// prio gives the QPRIO of each I/O SQ.
static bool start_queues(Env& env, int queues, uint32_t sq_size, uint32_t cq_size,
                         const std::function<uint32_t(int)>& prio = nullptr) {
  env.reset();
  if (!env.enable()) return false;
  for (int q = 1; q <= queues; ++q) {
    uint32_t vector = uint32_t(q) % uint32_t(env.build.vectors);
    if (!env.create_cq(uint16_t(q), cq_size, vector)) {
      TB_ERROR("Create I/O CQ %d failed", q);
      return false;
    }
    if (!env.create_sq(uint16_t(q), sq_size, uint16_t(q), prio ? prio(q) : 0)) {
      TB_ERROR("Create I/O SQ %d failed", q);
      return false;
    }
  }
  return true;
}

// CC.EN cleared on an idle controller and set again, with queue pairs 1 to `queues` created anew.
static bool restart(Env& env, int queues, uint32_t size) {
  if (!env.wait_idle(200000)) return false;
  env.bar_quiet();
  if (!env.disable()) return false;
  env.driver->sqs.clear();
  env.driver->cqs.clear();
  env.mem->revoke_all();
  env.ref->clear_queues();
  for (uint32_t v = 0; v < uint32_t(env.build.vectors); ++v)
    if (env.ref->vectors[v].programmed) env.mem->grant(env.ref->vectors[v].address, 4, kAccessWrite);
  if (!env.enable()) return false;
  for (int q = 1; q <= queues; ++q)
    if (!env.create_cq(uint16_t(q), size, uint32_t(q)) || !env.create_sq(uint16_t(q), size, uint16_t(q))) return false;
  return true;
}

static bool need_sgl(Env& env) {
  if (env.build.sgl) return true;
  TB_ERROR("this test needs a build with SGL and HMB");
  return false;
}

static uint64_t any_slba(Env& env, uint32_t nsid, uint32_t nlb) {
  return env.rng.range(0, env.ref->cfg.ns[nsid - 1].nsze - nlb - 1);
}

static uint32_t outstanding_on(Env& env, uint16_t sqid) {
  uint32_t open = 0;
  for (auto& kv : env.ref->commands)
    if (kv.second.sqid == sqid) open++;
  return open;
}

// Keeps up to `depth` commands per SQ outstanding until `total` are submitted.
static void feed(Env& env, const std::vector<uint16_t>& sqs, uint32_t depth, uint64_t total,
                 const std::function<void(uint16_t)>& post_one, uint32_t batch_max = 4) {
  uint64_t submitted = 0, guard = env.cycle;
  while (submitted < total) {
    for (uint16_t sqid : sqs) {
      uint32_t open = outstanding_on(env, sqid);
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

static RefModel::Command& flush_on(Env& env, uint16_t sqid) {
  return env.driver->post(sqid, make_io(op::kFlush, env.driver->next_cid(sqid), 1, 0, 0, 0, 0));
}

// SGL BUILDERS
// Leaves that cover `length` bytes: data blocks, bit buckets on reads and zero-length data blocks between them.
static std::vector<SglDescriptor> sgl_leaves(Env& env, uint64_t length, bool to_host, uint32_t pieces,
                                             double bucket_chance, double zero_chance) {
  std::set<uint64_t> cuts = {0, length};
  pieces = uint32_t(std::min<uint64_t>(pieces, length));
  while (cuts.size() < pieces + 1) cuts.insert(env.rng.range(1, length - 1));
  std::vector<SglDescriptor> leaves;
  for (auto it = cuts.begin(); std::next(it) != cuts.end(); ++it) {
    if (!leaves.empty() && env.rng.chance(zero_chance)) leaves.push_back(SglDescriptor{0, 0, sgl::kData, 0});
    SglDescriptor leaf;
    leaf.length = uint32_t(*std::next(it) - *it);
    leaf.type = to_host && env.rng.chance(bucket_chance) ? sgl::kBucket : sgl::kData;
    leaves.push_back(leaf);
  }
  // A last data block may run past the transfer.
  if (leaves.back().type == sgl::kData && env.rng.chance(0.2)) leaves.back().length += uint32_t(env.rng.range(1, 700));
  return leaves;
}

// Spreads leaves over `count` segments chained by segment descriptors, the last one reached by a last segment.
static HostDriver::SglLayout sgl_chain(Env& env, const std::vector<SglDescriptor>& leaves, size_t count) {
  HostDriver::SglLayout layout;
  count = std::max<size_t>(1, std::min(count, leaves.size()));
  std::set<size_t> cuts = {0, leaves.size()};
  while (cuts.size() < count + 1) cuts.insert(env.rng.range(1, leaves.size() - 1));
  // A segment holds at most 255 leaves and its pointer.
  for (bool split = true; split;) {
    split = false;
    for (auto it = cuts.begin(); std::next(it) != cuts.end(); ++it)
      if (*std::next(it) - *it > 255) {
        cuts.insert(*it + (*std::next(it) - *it) / 2);
        split = true;
        break;
      }
  }
  std::vector<size_t> edges(cuts.begin(), cuts.end());
  layout.sgl1.type = edges.size() == 2 ? sgl::kLastSegment : sgl::kSegment;
  for (size_t k = 0; k + 1 < edges.size(); ++k) {
    std::vector<SglDescriptor> segment(leaves.begin() + long(edges[k]), leaves.begin() + long(edges[k + 1]));
    if (k + 2 < edges.size()) {
      SglDescriptor pointer;
      pointer.type = k + 3 < edges.size() ? sgl::kSegment : sgl::kLastSegment;
      segment.push_back(pointer);
    }
    layout.segments.push_back(segment);
  }
  layout.cross_page = env.rng.chance(0.5);
  return layout;
}

static RefModel::Command& post_sgl(Env& env, uint16_t sqid, uint8_t opcode, uint32_t nsid, uint64_t slba, uint32_t nlb,
                                   const HostDriver::SglLayout& layout) {
  HostDriver::SglBuffer buffer = env.driver->make_sgl(layout);
  Sqe sqe = make_io(opcode, env.driver->next_cid(sqid), nsid, slba, nlb, 0, 0);
  set_sgl(sqe, buffer.sgl1);
  RefModel::Command& cmd = env.driver->post(sqid, sqe);
  cmd.pages = buffer.pages;
  return cmd;
}

// A random SGL read or write of up to max_bytes: one data block, one last segment, a chain, or many small blocks.
static RefModel::Command& random_sgl(Env& env, uint16_t sqid, uint32_t max_bytes) {
  uint32_t nsid = env.rng.chance(0.7) ? 1 : 2;
  uint32_t lba_bytes = env.ref->cfg.ns[nsid - 1].lba_bytes();
  uint32_t nlb = uint32_t(env.rng.range(1, std::max<uint32_t>(1, max_bytes / lba_bytes))) - 1;
  uint64_t length = uint64_t(nlb + 1) * lba_bytes;
  bool read = env.rng.chance(0.5);
  double zero = env.rng.chance(0.3) ? 0.2 : 0;
  HostDriver::SglLayout layout;
  switch (env.rng.range(0, 3)) {
    case 0:
      layout.sgl1 = sgl_leaves(env, length, false, 1, 0, 0)[0];
      break;
    case 1:
      layout = sgl_chain(env, sgl_leaves(env, length, read, uint32_t(env.rng.range(1, 16)), 0.15, zero), 1);
      break;
    case 2: {
      std::vector<SglDescriptor> leaves = sgl_leaves(env, length, read, uint32_t(env.rng.range(2, 40)), 0.15, zero);
      layout = sgl_chain(env, leaves, env.rng.range(2, 6));
      break;
    }
    default: {
      uint32_t pieces = uint32_t(std::min<uint64_t>(length / 16, env.rng.range(64, 400)));
      layout = sgl_chain(env, sgl_leaves(env, length, read, pieces, 0.05, zero), env.rng.range(2, 5));
      break;
    }
  }
  layout.byte_aligned = env.rng.chance(0.5);
  return post_sgl(env, sqid, read ? op::kRead : op::kWrite, nsid, any_slba(env, nsid, nlb), nlb, layout);
}

// Segment reads must use the list class and data reads the data class.
static void watch_read_classes(Env& env) {
  env.on_host_ar = [&env](const AxiAx& ax, uint64_t) {
    if (ax.id >= 52) return;
    uint64_t end = (ax.addr & ~((1ull << ax.size) - 1)) + uint64_t(ax.len + 1) * (1ull << ax.size);
    for (auto& kv : env.ref->commands) {
      const Prediction& pred = kv.second.pred;
      if (kv.second.sqe.psdt() != 1) continue;
      auto overlaps = [&](const std::vector<HostSeg>& segs) {
        for (const HostSeg& seg : segs)
          if (ax.addr < seg.addr + seg.length && seg.addr < end) return true;
        return false;
      };
      if (is_list_id(ax.id) ? overlaps(pred.map) : is_data_id(ax.id) && overlaps(pred.list_bytes))
        TB_ERROR("host read id %u at 0x%llx of SQ %u CID %u: %s", ax.id, (unsigned long long)ax.addr, kv.second.sqid,
                 kv.second.cid, is_list_id(ax.id) ? "data read with a list ID" : "segment read with a data ID");
    }
  };
}

// TESTS: SGL
// Every SGL shape with PRP commands between them, FTL requests at any offset, backwards and out of order.
static bool test_sgl_shapes(Env& env, const Args& args) {
  if (!need_sgl(env)) return false;
  env.ref->cfg.sgl_zero_sc = env.options.seed % 2 ? 0x00 : 0x17;
  if (env.options.seed % 3 == 0) env.ref->cfg.sgl_bucket_sc = 0x1d;
  HostMemConfig& host = env.mem->config;
  host.ar_ready = 0.5 + 0.5 * double(env.rng.range(0, 100)) / 100;
  host.w_ready = 0.5 + 0.5 * double(env.rng.range(0, 100)) / 100;
  env.pins.pcie.mps = uint32_t(env.rng.range(0, 2));
  env.pins.pcie.mrrs = uint32_t(env.rng.range(0, 3));
  if (!start_queues(env, 3, 32, 32)) return false;
  FtlConfig& ftl = env.ftl->config;
  ftl.chunk_align = 1;
  ftl.chunk_min = 1;
  ftl.chunk_max = 6000;
  ftl.reverse = 0.3;
  watch_read_classes(env);
  TB_INFO("sgl_shapes: CFG_SGL zero 0x%02x bucket 0x%02x, MPS %u, MRRS %u", env.ref->cfg.sgl_zero_sc,
          env.ref->cfg.sgl_bucket_sc, env.pins.pcie.mps, env.pins.pcie.mrrs);
  feed(env, {1, 2, 3}, 12, args.count ? args.count : 160, [&](uint16_t sqid) {
    if (env.rng.chance(0.2)) {
      uint32_t nlb = uint32_t(env.rng.range(0, 31));
      env.post_rw(sqid, env.rng.chance(0.5) ? op::kRead : op::kWrite, 1, any_slba(env, 1, nlb), nlb,
                  uint32_t(env.rng.range(0, 1023)) * 4);
    } else if (env.rng.chance(0.05)) {
      // Dataset management ranges through an SGL
      uint32_t ranges = uint32_t(env.rng.range(1, 256));
      HostDriver::SglLayout layout = sgl_chain(env, sgl_leaves(env, ranges * 16ull, false, 4, 0, 0), 1);
      HostDriver::SglBuffer buffer = env.driver->make_sgl(layout);
      Sqe sqe = make_io(op::kDsm, env.driver->next_cid(sqid), 1, 0, 0, 0, 0);
      set_sgl(sqe, buffer.sgl1);
      sqe.set_dw(10, ranges - 1);
      sqe.set_dw(11, uint32_t(env.rng.range(0, 7)));
      env.driver->post(sqid, sqe).pages = buffer.pages;
    } else {
      random_sgl(env, sqid, env.rng.chance(0.1) ? 65536 : 16384);
    }
  });
  return settle(env, 3'000'000);
}

// SGL descriptors, addresses filled in by the host driver
static SglDescriptor sgl_data(uint32_t length) { return SglDescriptor{0, length, sgl::kData, 0}; }
static SglDescriptor sgl_bucket(uint32_t length) { return SglDescriptor{0, length, sgl::kBucket, 0}; }
static SglDescriptor sgl_pointer(uint8_t type, uint32_t length = 0, uint64_t addr = 0) {
  return SglDescriptor{addr, length, type, 0};
}

// Two queue pairs and an FTL that asks for data at any byte, partly backwards, for the SGL fault tests
static bool start_fault_queues(Env& env) {
  if (!need_sgl(env) || !start_queues(env, 2, 32, 32)) return false;
  env.ftl->config.chunk_align = 1;
  env.ftl->config.chunk_min = 1;
  env.ftl->config.reverse = 0.3;
  return true;
}

// One command per fault of the SGL table, each beside a good SGL command on another queue.
static bool test_sgl_errors(Env& env, const Args&) {
  if (!start_fault_queues(env)) return false;

  struct Case {
    const char* name;
    bool read;
    HostDriver::SglLayout layout;
  };
  const uint32_t kLength = 8192;  // 16 LBAs of 512 B
  std::vector<Case> cases;
  for (bool read : {true, false}) {
    Case c;
    c.read = read;
    c.name = "descriptor type 4 in a segment";
    c.layout = HostDriver::SglLayout();
    c.layout.sgl1 = sgl_pointer(sgl::kLastSegment);
    c.layout.segments = {{sgl_data(1000), SglDescriptor{0, 7192, 4, 0}}};
    cases.push_back(c);

    c.name = "data block with subtype 1";
    c.layout.segments = {{sgl_data(3000), SglDescriptor{0, 5192, sgl::kData, 1}}};
    cases.push_back(c);

    c.name = "SGL1 of type 15";
    c.layout = HostDriver::SglLayout();
    c.layout.sgl1 = SglDescriptor{0x12340000, kLength, 0xf, 0};
    cases.push_back(c);

    c.name = "segment descriptor not last in its segment";
    c.layout.sgl1 = sgl_pointer(sgl::kSegment);
    c.layout.segments = {{sgl_data(2048), sgl_pointer(sgl::kLastSegment), sgl_data(2048)}, {sgl_data(6144)}};
    cases.push_back(c);

    c.name = "segment descriptor inside a last segment";
    c.layout.sgl1 = sgl_pointer(sgl::kLastSegment);
    c.layout.segments = {{sgl_data(4096), sgl_pointer(sgl::kSegment)}, {sgl_data(4096)}};
    cases.push_back(c);

    c.name = "last segment descriptor inside a last segment";
    c.layout.segments = {{sgl_data(100), sgl_pointer(sgl::kLastSegment)}, {sgl_data(8092)}};
    cases.push_back(c);

    c.name = "segment descriptor of length zero";
    c.layout.sgl1 = sgl_pointer(sgl::kSegment);
    c.layout.segments = {{sgl_data(512), sgl_pointer(sgl::kLastSegment, 0, 0x5550000)}, {sgl_data(7680)}};
    cases.push_back(c);

    c.name = "segment descriptor of length 24";
    c.layout.segments = {{sgl_data(512), sgl_pointer(sgl::kLastSegment, 24)}, {sgl_data(7680), sgl_data(16)}};
    cases.push_back(c);

    c.name = "SGL1 last segment of length 8";
    c.layout.sgl1 = sgl_pointer(sgl::kLastSegment, 8);
    c.layout.segments = {{sgl_data(kLength)}};
    cases.push_back(c);

    c.name = "segment of 257 descriptors";
    c.layout.sgl1 = sgl_pointer(sgl::kLastSegment);
    c.layout.segments = {std::vector<SglDescriptor>(257, sgl_data(32))};
    cases.push_back(c);

    c.name = "SGL shorter than the transfer, in a last segment";
    c.layout.segments = {{sgl_data(4000), sgl_data(4000)}};
    cases.push_back(c);

    c.name = "SGL shorter than the transfer, SGL1 data block";
    c.layout = HostDriver::SglLayout();
    c.layout.sgl1 = sgl_data(kLength - 4);
    cases.push_back(c);

    c.name = "SGL shorter than the transfer, segment without a pointer";
    c.layout.sgl1 = sgl_pointer(sgl::kSegment);
    c.layout.segments = {{sgl_data(6000), sgl_data(1000)}};
    cases.push_back(c);
  }
  Case write_bucket;
  write_bucket.read = false;
  write_bucket.name = "bit bucket in a write";
  write_bucket.layout.sgl1 = sgl_pointer(sgl::kLastSegment);
  write_bucket.layout.segments = {{sgl_data(4096), sgl_bucket(1024), sgl_data(3072)}};
  cases.push_back(write_bucket);

  auto run_case = [&](const Case& c) {
    RefModel::Command& cmd = post_sgl(env, 1, c.read ? op::kRead : op::kWrite, 1, any_slba(env, 1, 15), 15, c.layout);
    uint16_t cid = cmd.cid;
    Status want = env.ref->expected_status(cmd);
    random_sgl(env, 2, 16384);
    env.driver->ring(1);
    env.driver->ring(2);
    Cqe cqe;
    if (!env.wait_cqe(1, cid, 300000, &cqe)) return false;
    TB_INFO("%s %s: sct %u sc 0x%02x, expected sc 0x%02x", c.read ? "read" : "write", c.name, cqe.status.sct,
            cqe.status.sc, want.sc);
    if (!cqe.status.same_code(want))
      TB_ERROR("%s, %s: CQE status sct %u sc 0x%02x, expected sct 0 sc 0x%02x", c.name, c.read ? "read" : "write",
               cqe.status.sct, cqe.status.sc, want.sc);
    return env.wait_idle(300000);
  };
  for (const Case& c : cases)
    if (!run_case(c)) return false;

  // CFG_SGL set at run time: zero-length data blocks accepted with 0 and failed with the code, buckets in writes
  for (uint32_t value : {0x0000'2d00u, 0x0000'1121u, 0x0000'1100u}) {
    bool done = false;
    env.fw->lite.write(fwreg::kCfgSgl, value, [&](uint32_t, uint32_t) { done = true; });
    if (!env.run_until([&] { return done; }, 2000, "CFG_SGL write")) return false;
    env.ref->cfg.sgl_zero_sc = value & 0xff;
    env.ref->cfg.sgl_bucket_sc = (value >> 8) & 0xff;
    Case c;
    c.name = "zero-length data blocks";
    for (bool read : {true, false}) {
      c.read = read;
      c.layout = HostDriver::SglLayout();
      c.layout.sgl1 = sgl_pointer(sgl::kSegment);
      c.layout.segments = {{sgl_data(1024), sgl_data(0), sgl_data(2048), sgl_pointer(sgl::kLastSegment)}, {sgl_data(0), sgl_data(5120)}};
      if (!run_case(c)) return false;
    }
    if (!run_case(write_bucket)) return false;
  }

  // Host errors on data: SLVERR on the last write burst of a read, RRESP error on a data read of a write
  for (bool read : {true, false}) {
    HostDriver::SglLayout layout;
    layout.sgl1 = sgl_pointer(sgl::kLastSegment);
    layout.segments = {{sgl_data(3000), sgl_data(1), sgl_data(5191)}};
    RefModel::Command& cmd = post_sgl(env, 1, read ? op::kRead : op::kWrite, 1, any_slba(env, 1, 15), 15, layout);
    uint16_t cid = cmd.cid;
    if (read) {
      env.inject_write_error_for = RefModel::key(1, cid);
    } else {
      env.inject_read = Env::ReadFault::kData;
      env.inject_read_for = RefModel::key(1, cid);
    }
    env.driver->ring(1);
    Cqe cqe;
    if (!env.wait_cqe(1, cid, 300000, &cqe)) return false;
    if (env.inject_write_error_for || env.inject_read != Env::ReadFault::kNone)
      TB_ERROR("no data burst of SQ 1 CID %u was seen to fail", cid);
    if (!cqe.status.same_code(generic(sc::kDataXferError)))
      TB_ERROR("host error on SGL data of a %s: CQE status sct %u sc 0x%02x, expected Data Transfer Error",
               read ? "read" : "write", cqe.status.sct, cqe.status.sc);
    env.inject_write_error_for = 0;
    env.inject_read = Env::ReadFault::kNone;
    if (!env.wait_idle(300000)) return false;
  }

  // Host error on a segment read
  for (bool read : {true, false}) {
    HostDriver::SglLayout layout;
    layout.sgl1 = sgl_pointer(sgl::kSegment);
    layout.segments = {{sgl_data(2048), sgl_data(2048), sgl_pointer(sgl::kLastSegment)}, {sgl_data(4096)}};
    RefModel::Command& cmd = post_sgl(env, 1, read ? op::kRead : op::kWrite, 1, any_slba(env, 1, 15), 15, layout);
    uint16_t cid = cmd.cid;
    env.inject_read = Env::ReadFault::kList;
    env.inject_read_for = RefModel::key(1, cid);
    env.driver->ring(1);
    Cqe cqe;
    if (!env.wait_cqe(1, cid, 300000, &cqe)) return false;
    if (env.inject_read != Env::ReadFault::kNone) TB_ERROR("no segment read of SQ 1 CID %u was seen to fail", cid);
    if (!cqe.status.same_code(generic(sc::kDataXferError)))
      TB_ERROR("host error on a segment read: CQE status sct %u sc 0x%02x, expected Data Transfer Error",
               cqe.status.sct, cqe.status.sc);
    env.inject_read = Env::ReadFault::kNone;
    if (!env.wait_idle(300000)) return false;
  }
  return settle(env);
}

// The CFG_SGL codes as SGL fault statuses: a zero-length data block in a read and a bit bucket in a write, each
// under a code of both DNR classes and in either field, reached through a segment and through a last segment.
static bool test_sgl_fault_codes(Env& env, const Args&) {
  if (!start_fault_queues(env)) return false;


  // DNR clear for 0x04, 0x07 and 0x08 only
  auto dnr_for = [](uint32_t code) { return !(code == 0x04 || code == 0x07 || code == 0x08); };

  // One faulty command on SQ 1 beside a good one on SQ 2
  auto run_one = [&](bool read, uint8_t sgl1_type, uint32_t code) {
    HostDriver::SglLayout layout;
    layout.sgl1 = sgl_pointer(sgl1_type);
    layout.segments = {{sgl_data(1024), read ? sgl_data(0) : sgl_bucket(16), sgl_data(1024)}};
    if (sgl1_type == sgl::kSegment) {
      layout.segments[0].push_back(sgl_pointer(sgl::kLastSegment));
      layout.segments.push_back({sgl_data(512)});
    }
    RefModel::Command& cmd = post_sgl(env, 1, read ? op::kRead : op::kWrite, 1, any_slba(env, 1, 3), 3, layout);
    uint16_t cid = cmd.cid;
    Status model = env.ref->expected_status(cmd);
    Status want{0, code, dnr_for(code)};
    const char* shape = read ? "read, zero-length block" : "write, bit bucket";
    const char* through = sgl1_type == sgl::kSegment ? "segment" : "last segment";
    if (!model.same_code(want))
      TB_ERROR("%s through a %s: reference model expects sct %u sc 0x%02x, CFG_SGL gives sc 0x%02x", shape, through,
               model.sct, model.sc, code);

    random_sgl(env, 2, 16384);
    env.driver->ring(1);
    env.driver->ring(2);
    Cqe cqe;
    if (!env.wait_cqe(1, cid, 300000, &cqe)) return false;
    TB_INFO("%s through a %s: sct %u sc 0x%02x dnr %d, expected sc 0x%02x dnr %d", shape, through, cqe.status.sct,
            cqe.status.sc, cqe.status.dnr, want.sc, want.dnr);
    if (!cqe.status.same_code(want) || cqe.status.dnr != want.dnr)
      TB_ERROR("%s through a %s: CQE status sct %u sc 0x%02x dnr %d, expected sct 0 sc 0x%02x dnr %d", shape, through,
               cqe.status.sct, cqe.status.sc, cqe.status.dnr, want.sc, want.dnr);
    return env.wait_idle(300000);
  };

  // Each code in CFG_SGL[7:0] beside 0x1A, then in CFG_SGL[15:8] beside 0x0B. The two fillers differ from every
  // code under test and have DNR set, so a swap of the fields shows in SC and, for 0x04 to 0x08, in DNR as well.
  int round = 0;
  for (uint32_t code : {0x04u, 0x07u, 0x08u, 0x1Bu}) {
    for (uint32_t value : {0x1A00u | code, (code << 8) | 0x0Bu}) {
      bool done = false;
      env.fw->lite.write(fwreg::kCfgSgl, value, [&](uint32_t, uint32_t) { done = true; });
      if (!env.run_until([&] { return done; }, 2000, "CFG_SGL write")) return false;
      env.ref->cfg.sgl_zero_sc = value & 0xff;
      env.ref->cfg.sgl_bucket_sc = (value >> 8) & 0xff;
      TB_INFO("sgl_fault_codes: CFG_SGL 0x%08x", value);

      for (bool read : {true, false}) {
        uint8_t first = round++ % 2 ? sgl::kSegment : sgl::kLastSegment;
        uint8_t second = first == sgl::kSegment ? sgl::kLastSegment : sgl::kSegment;
        uint32_t expected = read ? value & 0xff : (value >> 8) & 0xff;
        if (!run_one(read, first, expected) || !run_one(read, second, expected)) return false;
      }
    }
  }
  return settle(env);
}

// Bit buckets after an SGL last segment, in every position of the last segment, reads only.
static bool test_sgl_bucket_last(Env& env, const Args&) {
  if (!need_sgl(env)) return false;
  if (!start_queues(env, 1, 32, 32)) return false;
  env.ftl->config.chunk_align = 1;
  env.ftl->config.chunk_min = 1;
  env.ftl->config.chunk_max = 3000;
  env.ftl->config.reverse = 0.5;
  watch_read_classes(env);
  std::vector<HostDriver::SglLayout> layouts(6);
  layouts[0].sgl1 = sgl_pointer(sgl::kLastSegment);
  layouts[0].segments = {{sgl_data(6000), sgl_bucket(2192)}};
  layouts[1].sgl1 = sgl_pointer(sgl::kLastSegment);
  layouts[1].segments = {{sgl_bucket(100), sgl_data(8092)}};
  layouts[2].sgl1 = sgl_pointer(sgl::kSegment);
  layouts[2].segments = {{sgl_data(1000), sgl_pointer(sgl::kLastSegment)}, {sgl_data(3000), sgl_bucket(1), sgl_data(4191)}};
  layouts[3].sgl1 = sgl_pointer(sgl::kSegment);
  layouts[3].segments = {{sgl_data(4096), sgl_pointer(sgl::kLastSegment)}, {sgl_bucket(4096)}};
  layouts[4].sgl1 = sgl_pointer(sgl::kSegment);
  layouts[4].segments = {{sgl_data(512), sgl_pointer(sgl::kSegment)}, {sgl_data(512), sgl_pointer(sgl::kLastSegment)},
                         {sgl_data(7000), sgl_bucket(5000)}};
  layouts[5].sgl1 = sgl_pointer(sgl::kLastSegment);
  layouts[5].segments = {{sgl_bucket(3000), sgl_data(2000), sgl_bucket(3192)}};
  for (int round = 0; round < 3; ++round) {
    for (size_t i = 0; i < layouts.size(); ++i) {
      HostDriver::SglLayout layout = layouts[i];
      layout.cross_page = round == 1;
      layout.byte_aligned = round != 2;
      post_sgl(env, 1, op::kRead, 1, any_slba(env, 1, 15), 15, layout);
    }
    env.driver->ring(1);
    if (!env.wait_idle(500000)) return false;
  }
  return settle(env);
}

// One command at a time with FTL requests in increasing offset order: no segment read starts twice at the same
// address, because the walker keeps its place. Then the same SGLs with requests backwards, which may re-read.
static bool test_sgl_walk_order(Env& env, const Args&) {
  if (!need_sgl(env)) return false;
  if (!start_queues(env, 1, 16, 16)) return false;
  FtlConfig& ftl = env.ftl->config;
  ftl.shuffle = false;
  ftl.max_transfers = 1;
  ftl.chunk_align = 1;
  ftl.chunk_min = 100;
  ftl.chunk_max = 3000;
  std::map<uint64_t, int> starts;
  env.on_host_ar = [&](const AxiAx& ax, uint64_t) {
    if (is_list_id(ax.id)) starts[ax.addr]++;
  };
  for (int round = 0; round < 8; ++round) {
    bool backwards = round >= 4;
    ftl.reverse = backwards ? 1.0 : 0.0;
    bool read = round % 2 == 0;
    std::vector<SglDescriptor> leaves = sgl_leaves(env, 32768, read, 60, read ? 0.1 : 0, 0.05);
    HostDriver::SglLayout layout = sgl_chain(env, leaves, 4);
    starts.clear();
    std::vector<HostSeg> segments =
        post_sgl(env, 1, read ? op::kRead : op::kWrite, 1, any_slba(env, 1, 63), 63, layout).pred.list_bytes;
    env.driver->ring(1);
    if (!env.wait_idle(500000)) return false;
    // Each segment is read with the list class, starting at its first descriptor.
    for (const HostSeg& segment : segments)
      if (!starts.count(segment.addr))
        TB_ERROR("round %d: no list read starts at the segment at 0x%llx", round, (unsigned long long)segment.addr);
    for (auto& kv : starts)
      if (kv.second > 1 && !backwards)
        TB_ERROR("round %d: %d segment reads start at 0x%llx with requests in increasing offset", round, kv.second,
                 (unsigned long long)kv.first);
  }
  return settle(env);
}

// PRP1 in the last dword of its page, with a list whose last entry on the first list page chains on.
static bool test_prp_chain_corner(Env& env, const Args&) {
  if (!start_queues(env, 2, 32, 32)) return false;
  env.ftl->config.chunk_align = 4;
  env.ftl->config.chunk_min = 4;
  env.ftl->config.chunk_max = 9000;
  env.ftl->config.reverse = 0.5;
  for (int round = 0; round < 16; ++round) {
    uint8_t opcode = round % 2 ? op::kWrite : op::kRead;
    // PRP2 leaves room for `slots` entries before its page end. With more entries than that, the last slot
    // chains on, and on every fourth round the list ends exactly at the page end.
    uint32_t slots = uint32_t(env.rng.range(1, 8));
    uint32_t entries = round % 4 == 3 && slots >= 2 ? slots : uint32_t(env.rng.range(std::max(2u, slots + 1), 64));
    uint32_t nlb = 8 * (entries - 1) + uint32_t(env.rng.range(0, 7));
    env.post_rw(uint16_t(1 + round % 2), opcode, 1, any_slba(env, 1, nlb), nlb, 0xffc,
                uint32_t(kPage - 8 * slots));
    if (round % 2) {
      env.driver->ring(1);
      env.driver->ring(2);
      if (!env.wait_idle(1'000'000)) return false;
    }
  }
  return settle(env);
}

// PSDT 01b is an SGL on the client build and Invalid Field on the boot build. 10b is Invalid Field on both.
static bool test_sgl_psdt(Env& env, const Args&) {
  if (!start_queues(env, 1, 32, 32)) return false;
  std::vector<uint16_t> cids;
  for (int round = 0; round < 4; ++round) {
    HostDriver::SglLayout layout;
    layout.sgl1 = SglDescriptor{0, 4096, sgl::kData, 0};
    HostDriver::SglBuffer buffer = env.driver->make_sgl(layout);
    Sqe sqe = make_io(round % 2 ? op::kWrite : op::kRead, env.driver->next_cid(1), 1, any_slba(env, 1, 7), 7, 0, 0);
    set_sgl(sqe, buffer.sgl1);
    if (round >= 2) sqe.set_dw(0, (sqe.dw(0) & ~(3u << 14)) | (2u << 14));
    RefModel::Command& cmd = env.driver->post(1, sqe);
    cmd.pages = buffer.pages;
    cids.push_back(cmd.cid);
  }
  env.driver->ring(1);
  for (size_t i = 0; i < cids.size(); ++i) {
    Cqe cqe;
    if (!env.wait_cqe(1, cids[i], 200000, &cqe)) return false;
    bool sgl = i < 2 && env.build.sgl;
    if (sgl ? !cqe.status.ok() : !(cqe.status.same_code(generic(sc::kInvalidField)) && cqe.status.dnr))
      TB_ERROR("PSDT %s on the %s build: status sct %u sc 0x%02x dnr %d", i < 2 ? "01b" : "10b",
               env.build.sgl ? "client" : "boot", cqe.status.sct, cqe.status.sc, cqe.status.dnr);
  }
  return settle(env);
}

// 4 KiB SGL reads and writes in the perf_4k set-up, then 4 KiB split over eight 512-byte blocks in one segment.
static bool test_perf_sgl(Env& env, const Args& args) {
  if (!need_sgl(env)) return false;
  uint64_t count = args.count ? args.count : 1000;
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
  if (!start_queues(env, 4, 128, 128)) return false;
  for (auto& kv : env.driver->cqs) kv.second.doorbell_batch = 8;

  auto post_block = [&](uint16_t sqid, uint8_t opcode, bool split) {
    HostDriver::SglLayout layout;
    if (split) {
      layout.sgl1 = SglDescriptor{0, 0, sgl::kLastSegment, 0};
      layout.segments.emplace_back();
      for (int i = 0; i < 8; ++i) layout.segments[0].push_back(SglDescriptor{0, 512, sgl::kData, 0});
    } else {
      layout.sgl1 = SglDescriptor{0, 4096, sgl::kData, 0};
    }
    // Blocks on 512-byte boundaries, as a driver would build them from its pages
    std::vector<uint64_t> pages;
    auto place = [&](SglDescriptor& d) {
      uint64_t page = env.driver->alloc_pages(1);
      pages.push_back(page);
      d.addr = page + (d.length == 4096 ? 0 : 512 * env.rng.range(0, 7));
    };
    if (split)
      for (SglDescriptor& d : layout.segments[0]) place(d);
    else
      place(layout.sgl1);
    if (opcode == op::kWrite)
      for (const SglDescriptor& d : split ? layout.segments[0] : std::vector<SglDescriptor>{layout.sgl1})
        for (uint32_t i = 0; i < d.length; i += 8) env.mem->write64(d.addr + i, env.rng.next());
    HostDriver::SglBuffer buffer = env.driver->make_sgl(layout);
    Sqe sqe = make_io(opcode, env.driver->next_cid(sqid), 1, any_slba(env, 1, 7) & ~7ull, 7, 0, 0);
    set_sgl(sqe, buffer.sgl1);
    RefModel::Command& cmd = env.driver->post(sqid, sqe);
    cmd.pages = buffer.pages;
    cmd.pages.insert(cmd.pages.end(), pages.begin(), pages.end());
  };

  struct Run {
    uint8_t opcode;
    bool split;
    const char* name;
    const char* target;
  };
  const Run runs[] = {{op::kRead, false, "perf_sgl_read_gbps", "6.5"},
                      {op::kWrite, false, "perf_sgl_write_gbps", "6.0"},
                      {op::kRead, true, "perf_sgl_8x512_read_gbps", "-"},
                      {op::kWrite, true, "perf_sgl_8x512_write_gbps", "-"}};
  // Only commands that complete with success count, so failed commands cannot raise the figure.
  uint64_t good = 0;
  env.on_cqe = [&](uint16_t cqid, uint32_t, const Cqe& cqe, uint64_t) {
    if (cqid != 0 && cqe.status.ok()) good++;
  };
  for (const Run& run : runs) {
    uint64_t start = env.cycle, first_good = good;
    // The eight-block runs are shortened only when the count is the default.
    uint64_t commands = run.split && !args.count ? std::max<uint64_t>(count / 4, 250) : count;
    feed(env, {1, 2, 3, 4}, 64, commands,
         [&](uint16_t sqid) { post_block(sqid, run.opcode, run.split); }, 16);
    if (!env.wait_idle(4'000'000)) return false;
    uint64_t cycles = env.last_cqe_aw_cycle - start;
    double gbps = double(good - first_good) * 4096 / double(cycles) * 0.360;
    std::printf("MEASURE %s %.2f %s\n", run.name, gbps, run.target);
    if (run.target[0] != '-' && gbps < std::atof(run.target))
      TB_ERROR("%s: %.2f GB/s is below the %s GB/s target", run.name, gbps, run.target);
  }
  return settle(env);
}

// TESTS: HOST MEMORY BUFFER
struct HmbList {
  uint64_t list = 0;
  uint32_t page = 0;                // buffer unit 4 KiB << page
  std::vector<uint64_t> buffers;
  std::vector<uint64_t> sizes;      // bytes
  std::vector<uint64_t> pages;      // every page of list and buffers
};

static HmbList hmb_build(Env& env, uint32_t count, uint32_t page) {
  HmbList h;
  h.page = page;
  uint32_t list_pages = (count * 16 + uint32_t(kPage) - 1) / uint32_t(kPage) + 1;
  uint64_t base = env.driver->alloc_pages(list_pages);
  for (uint32_t i = 0; i < list_pages; ++i) h.pages.push_back(base + i * kPage);
  h.list = base + 16 * env.rng.range(0, 255 - std::min<uint32_t>(count, 255));
  for (uint32_t i = 0; i < count; ++i) {
    uint32_t units = uint32_t(env.rng.range(1, 3));
    uint64_t bytes = uint64_t(units) * (kPage << page);
    uint64_t buffer = env.driver->alloc_pages(uint32_t(bytes / kPage));
    for (uint64_t p = 0; p < bytes / kPage; ++p) h.pages.push_back(buffer + p * kPage);
    for (uint64_t b = 0; b < bytes; ++b) env.mem->write8(buffer + b, uint8_t(env.rng.next()));
    env.mem->grant(buffer, bytes, kAccessRead | kAccessWrite);
    h.buffers.push_back(buffer);
    h.sizes.push_back(bytes);
    env.mem->write64(h.list + 16 * i, buffer);
    env.mem->write64(h.list + 16 * i + 8, units);
  }
  env.mem->grant(h.list, 16ull * count, kAccessRead);
  return h;
}

static void hmb_drop(Env& env, HmbList& h) {
  for (size_t i = 0; i < h.buffers.size(); ++i) env.mem->revoke(h.buffers[i], h.sizes[i], kAccessRead | kAccessWrite);
  env.mem->revoke(h.list, 16ull * h.buffers.size(), kAccessRead);
  for (uint64_t page : h.pages) env.driver->free_pages(page, 1);
  h = HmbList();
}

// HMB transfers that the test keeps apart by range, checked byte for byte against host memory.
class HmbTraffic {
 public:
  HmbTraffic(Env& env, HmbList& list) : env_(env), list_(list) {}

  uint64_t sent = 0, answered = 0;
  std::vector<uint32_t> statuses;  // of the transfers expected to fail

  bool busy(uint32_t index, uint64_t offset, uint64_t length) const {
    for (const Open& o : open_)
      if (o.index == index && offset < o.offset + o.length && o.offset < offset + length) return true;
    return false;
  }
  size_t open() const { return open_.size(); }

  // An access inside the buffer, checked for data. to_host moves SRAM bytes into the buffer.
  bool issue(uint32_t index, uint64_t offset, uint32_t length, bool to_host) {
    if (busy(index, offset, length)) return false;
    uint64_t addr = list_.buffers[index] + offset;
    FtlModel::AdminTransfer t;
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
    open_.push_back({index, offset, length});
    t.done = [this, index, offset, length, addr, to_host, expect](uint32_t status, const std::vector<uint8_t>& bytes) {
      close(index, offset, length);
      answered++;
      if (status != kXferOk) {
        TB_ERROR("HMB %s descriptor %u offset %llu length %u answered with status %u", to_host ? "write" : "read",
                 index, (unsigned long long)offset, length, status);
        return;
      }
      uint32_t bad = 0, first = 0;
      for (uint32_t i = 0; i < length; ++i) {
        uint8_t seen = to_host ? env_.mem->read8(addr + i) : bytes[i];
        if (seen != expect[i] && !bad++) first = i;
      }
      if (bad)
        TB_ERROR("HMB %s descriptor %u offset %llu length %u: %u bytes wrong, first at +%u", to_host ? "write" : "read",
                 index, (unsigned long long)offset, length, bad, first);
      env_.data_bytes_checked += length;
    };
    env_.ftl->admin_transfer(t);
    sent++;
    return true;
  }

  // A request that must be refused with `status` and event 8 with `info`.
  void refuse(uint32_t index, uint64_t offset, uint32_t length, bool to_host, uint32_t status, uint32_t info,
              const char* what) {
    FtlModel::AdminTransfer t;
    t.slot = 0;
    t.hmb = true;
    t.to_host = to_host;
    t.offset = uint64_t(index) << 32 | offset;
    t.total = length;
    if (to_host) t.data.assign(length, 0x5a);
    size_t events = env_.fw->events.size();
    std::string name = what;
    auto answered = std::make_shared<bool>(false);
    t.done = [answered, status, name](uint32_t seen, const std::vector<uint8_t>&) {
      *answered = true;
      if (seen != status) TB_ERROR("HMB %s: transfer answered with status %u, expected %u", name.c_str(), seen, status);
    };
    env_.ftl->admin_transfer(t);
    if (!env_.run_until([&] { return *answered; }, 20000, "the refused HMB transfer")) return;
    bool found = env_.run_until(
        [&] {
          for (size_t i = events; i < env_.fw->events.size(); ++i)
            if (env_.fw->events[i].code == 8) return true;
          return false;
        },
        5000, "firmware event 8");
    if (!found) {
      TB_ERROR("HMB %s: no event 8", what);
      return;
    }
    for (size_t i = events; i < env_.fw->events.size(); ++i)
      if (env_.fw->events[i].code == 8 && env_.fw->events[i].info != info)
        TB_ERROR("HMB %s: event 8 with information %u, expected %u", what, env_.fw->events[i].info, info);
  }

  // A random access inside a random descriptor of the first `limit`.
  bool random(uint32_t limit) {
    uint32_t index = uint32_t(env_.rng.range(0, limit - 1));
    uint64_t size = list_.sizes[index];
    uint32_t length = uint32_t(env_.rng.range(1, std::min<uint64_t>(size, env_.rng.chance(0.3) ? 16384 : 2048)));
    uint64_t offset = env_.rng.range(0, size - length);
    return issue(index, offset, length, env_.rng.chance(0.5));
  }

 private:
  struct Open {
    uint32_t index;
    uint64_t offset, length;
  };
  void close(uint32_t index, uint64_t offset, uint64_t length) {
    for (auto it = open_.begin(); it != open_.end(); ++it)
      if (it->index == index && it->offset == offset && it->length == length) {
        open_.erase(it);
        return;
      }
  }
  Env& env_;
  HmbList& list_;
  std::vector<Open> open_;
};

static bool hmb_switch(Env& env, bool on, HmbList* list) {
  auto done = std::make_shared<bool>(false);
  if (on)
    env.fw->hmb_enable(list->list, uint32_t(list->buffers.size()), list->page, [done] { *done = true; });
  else
    env.fw->hmb_disable([done] { *done = true; });
  const char* what = on ? "HMB_CTRL[1] to clear after enable" : "HMB_CTRL[1] to clear after disable";
  return env.run_until([&] { return *done; }, 50000, what);
}

// HMB transfers between full-rate I/O: cache hits, misses, replacement and a new list after disable and enable.
static bool test_hmb(Env& env, const Args& args) {
  if (!need_sgl(env)) return false;
  if (!start_queues(env, 2, 64, 64)) return false;
  env.ftl->config.max_transfers = 128;
  std::vector<std::pair<uint64_t, uint64_t>> descriptor_reads;
  HmbList list = hmb_build(env, 12, 0);
  env.on_host_ar = [&](const AxiAx& ax, uint64_t) {
    if (ax.id != 52 && ax.id != 53) return;
    descriptor_reads.push_back({ax.addr, ax.len});
    if (ax.addr < list.list || ax.addr >= list.list + 16 * list.buffers.size())
      TB_ERROR("HMB descriptor read at 0x%llx outside the list at 0x%llx", (unsigned long long)ax.addr,
               (unsigned long long)list.list);
  };
  if (!hmb_switch(env, true, &list)) return false;
  HmbTraffic hmb(env, list);

  // I/O beside every phase
  auto io = [&] {
    for (uint16_t sqid : {1, 2}) {
      uint32_t open = outstanding_on(env, sqid);
      uint32_t room = std::min<uint32_t>(env.driver->sq_space(sqid), open < 24 ? 24 - open : 0);
      for (uint32_t i = 0; i < room; ++i) {
        uint32_t nlb = uint32_t(env.rng.range(0, 15));
        env.post_rw(sqid, env.rng.chance(0.5) ? op::kRead : op::kWrite, 1, any_slba(env, 1, nlb), nlb,
                    uint32_t(env.rng.range(0, 1023)) * 4);
      }
      if (room) env.driver->ring(sqid);
    }
  };

  // Hits: at most eight descriptors, one access at a time, so each is read once.
  std::set<uint32_t> used;
  for (int i = 0; i < 40; ++i) {
    uint32_t index = uint32_t(env.rng.range(0, 5));
    used.insert(index);
    uint32_t length = uint32_t(env.rng.range(1, 4096));
    hmb.issue(index, env.rng.range(0, list.sizes[index] - length), length, env.rng.chance(0.5));
    io();
    if (!env.run_until([&] { return hmb.open() == 0; }, 100000, "HMB transfer answer")) return false;
  }
  if (descriptor_reads.size() != used.size())
    TB_ERROR("%zu HMB descriptor reads for %zu descriptors used one at a time, with an 8-entry cache",
             descriptor_reads.size(), used.size());

  // Twelve descriptors one at a time, twice: the second pass must miss at least four, because eight fit.
  for (int pass = 0; pass < 2; ++pass) {
    size_t reads = descriptor_reads.size();
    for (uint32_t index = 0; index < 12; ++index) {
      hmb.issue(index, 0, 64, index % 2 == 0);
      io();
      if (!env.run_until([&] { return hmb.open() == 0; }, 100000, "HMB transfer answer")) return false;
    }
    size_t misses = descriptor_reads.size() - reads;
    if (pass == 1 && (misses < 4 || misses > 12))
      TB_ERROR("second pass over 12 descriptors with an 8-entry cache read %zu descriptors, expected 4 to 12", misses);
  }

  // Replacement: twelve descriptors, several accesses open
  uint64_t target = args.count ? args.count : 300;
  uint64_t reads_before = descriptor_reads.size();
  while (hmb.sent < target + 40) {
    io();
    if (hmb.open() < 6) hmb.random(12);
    env.run(env.rng.range(1, 40));
    if (Report::get().errors > 20) return false;
  }
  if (!env.run_until([&] { return hmb.open() == 0; }, 200000, "HMB transfers to finish")) return false;
  if (descriptor_reads.size() - reads_before < 6)
    TB_ERROR("only %zu HMB descriptor reads for accesses spread over 12 descriptors",
             descriptor_reads.size() - reads_before);

  // Disable with accesses in flight: they finish normally, and HMB_CTRL[1] stays set until they have.
  if (!env.wait_idle(400000)) return false;
  TB_INFO("hmb: disable with accesses in flight");
  uint64_t taken = env.ftl->transfers;
  uint64_t issued = 0;
  for (int i = 0; i < 6; ++i) issued += hmb.random(12) ? 1 : 0;
  if (!env.run_until([&] { return env.ftl->transfers >= taken + issued; }, 20000, "the HMB requests to be taken"))
    return false;
  auto open_at_clear = std::make_shared<int64_t>(-1);
  TB_INFO("hmb: %" PRIu64 " requests taken, HMB_CTRL written to 0", issued);
  env.fw->hmb_disable([&hmb, open_at_clear] { *open_at_clear = int64_t(hmb.open()); });
  if (!env.run_until([&] { return *open_at_clear >= 0; }, 50000, "HMB_CTRL[1] to clear after disable")) return false;
  if (*open_at_clear > 0)
    TB_ERROR("HMB_CTRL[1] cleared with %lld HMB accesses still unanswered", (long long)*open_at_clear);

  // A new list after disable, then enable: the cache must not keep the old buffers.
  hmb_drop(env, list);
  list = hmb_build(env, 10, 1);
  if (!hmb_switch(env, true, &list)) return false;
  uint64_t sent = hmb.sent;
  while (hmb.sent < sent + 100) {
    io();
    if (hmb.open() < 6) hmb.random(10);
    env.run(env.rng.range(1, 40));
    if (Report::get().errors > 20) return false;
  }
  if (!env.run_until([&] { return hmb.open() == 0; }, 200000, "HMB transfers to finish")) return false;
  return settle(env);
}

// Each HMB fault with its answer and event 8, with I/O running.
static bool test_hmb_errors(Env& env, const Args&) {
  if (!need_sgl(env)) return false;
  if (!start_queues(env, 1, 32, 32)) return false;
  HmbList list = hmb_build(env, 6, 0);
  HmbTraffic hmb(env, list);
  auto io = [&] {
    for (int i = 0; i < 4; ++i) {
      uint32_t nlb = uint32_t(env.rng.range(0, 15));
      env.post_rw(1, env.rng.chance(0.5) ? op::kRead : op::kWrite, 1, any_slba(env, 1, nlb), nlb, 0);
    }
    env.driver->ring(1);
  };

  for (bool to_host : {true, false}) {
    io();
    hmb.refuse(0, 0, 512, to_host, kXferProtocol, 1, "access while disabled");
  }
  if (!hmb_switch(env, true, &list)) return false;
  for (bool to_host : {true, false}) {
    io();
    hmb.refuse(6, 0, 512, to_host, kXferProtocol, 2, "index equal to HMB_COUNT");
    hmb.refuse(200, 0, 64, to_host, kXferProtocol, 2, "index past HMB_COUNT");
    uint64_t size = list.sizes[2];
    hmb.refuse(2, size - 100, 101, to_host, kXferProtocol, 3, "access one byte past the buffer end");
    hmb.refuse(3, list.sizes[3], 1, to_host, kXferProtocol, 3, "access starting at the buffer end");
    hmb.issue(2, size - 100, 100, to_host);
    if (!env.run_until([&] { return hmb.open() == 0; }, 50000, "the access ending at the buffer end")) return false;
  }

  // Host error on a descriptor read: a fresh enable empties the cache, so the first access misses.
  auto base_hook = env.mem->read_resp_hook;
  int fail_descriptor = 0;
  env.mem->read_resp_hook = [&, base_hook](const AxiAx& ax) -> uint32_t {
    if ((ax.id == 52 || ax.id == 53) && fail_descriptor > 0) {
      fail_descriptor--;
      return 2;
    }
    return base_hook ? base_hook(ax) : 0;
  };
  for (bool to_host : {true, false}) {
    if (!hmb_switch(env, false, nullptr) || !hmb_switch(env, true, &list)) return false;
    fail_descriptor = 1;
    io();
    hmb.refuse(4, 0, 256, to_host, kXferHostErr, 4, "host error on the descriptor read");
    if (fail_descriptor) TB_ERROR("no HMB descriptor read was issued for an access after enable");
    fail_descriptor = 0;
    // The descriptor is read again on the next access.
    hmb.issue(4, 0, 256, to_host);
    if (!env.run_until([&] { return hmb.open() == 0; }, 50000, "the access after the descriptor error")) return false;
  }

  // CC.EN clear drains and clears HMB_CTRL, so an access after the next enable finds the HMB disabled.
  if (!hmb_switch(env, true, &list)) return false;
  hmb.issue(1, 0, 512, true);
  if (!env.run_until([&] { return hmb.open() == 0; }, 50000, "the access before CC.EN clear")) return false;
  if (!restart(env, 1, 32)) return false;
  auto control = std::make_shared<int64_t>(-1);
  env.fw->lite.read(fwreg::kHmbCtrl, [control](uint32_t value, uint32_t) { *control = value; });
  if (!env.run_until([&] { return *control >= 0; }, 2000, "HMB_CTRL read")) return false;
  if (*control & 1) TB_ERROR("HMB_CTRL 0x%llx after CC.EN clear, expected enable clear", (long long)*control);
  hmb.refuse(1, 0, 512, false, kXferProtocol, 1, "access after CC.EN clear and set");
  return settle(env);
}

// TESTS: ARBITRATION
// SQs 1 and 2 high, 3 and 4 medium, 5 and 6 low, 7 urgent. Every SQ has its own 512-entry CQ.
struct ArbRig {
  std::vector<std::pair<uint16_t, uint32_t>> fetches;  // SQ and entries, in AR order
  std::vector<uint64_t> cycles;
  std::vector<uint64_t> raised;                         // AR valid rose
  std::map<uint16_t, int> klass;                        // 0 urgent, 1 high, 2 medium, 3 low

  std::map<uint16_t, uint64_t> requested_on;            // entries requested per SQ
  std::map<uint16_t, uint64_t> cqes_on;                 // CQEs per CQ
  SqeRetire sqe_reads;                                  // fetch tags held
  uint64_t sqe_reads_requested = 0;                     // SQE read requests so far

  // SQ tails by the time they are in force, and a bit per SQ that could be granted, for every cycle sampled
  std::deque<std::tuple<uint64_t, uint16_t, uint32_t>> tails_pending;
  std::map<uint16_t, uint32_t> tail_in_force;
  std::map<uint16_t, uint64_t> entries_in_force;        // every entry rung and in force so far
  uint64_t grantable_start = 0;
  std::vector<uint8_t> grantable;
  bool grantable_all(uint16_t sqid, uint64_t from, uint64_t to) const {
    for (uint64_t c = from; c <= to; ++c)
      if (c < grantable_start || c - grantable_start >= grantable.size() ||
          !((grantable[size_t(c - grantable_start)] >> sqid) & 1))
        return false;
    return true;
  }
};

// Margins for what the testbench cannot see. A grant reaches the AR channel within kArbGrantToAr cycles, and an
// SQ tail doorbell is in force kArbDoorbell cycles after its W handshake. CQ credit is taken as short by
// kArbRelease entries, for head doorbells still on their way.
static const uint64_t kArbGrantToAr = 16;
static const uint64_t kArbDoorbell = 8;
static const uint64_t kArbRelease = 32;
static const uint32_t kArbFetchTags = 16;

// Records SQE reads, their returns and the CQEs per CQ.
static void arb_watch(Env& env, ArbRig& rig) {
  env.on_host_ar = [&](const AxiAx& ax, uint64_t cycle) {
    if (ax.id < 32 || ax.id >= 48) return;
    rig.sqe_reads_requested++;
    int sq = env.ref->sq_of(ax.addr);
    rig.sqe_reads.requested(ax.id, sq);
    if (sq < 0) return;
    uint64_t end = (ax.addr & ~uint64_t(env.build.beat_bytes - 1)) + uint64_t(ax.len + 1) * env.build.beat_bytes;
    uint32_t entries = uint32_t((end - ax.addr) / 64);
    rig.fetches.push_back({uint16_t(sq), entries});
    rig.cycles.push_back(cycle);
    rig.raised.push_back(env.mem->ar_raised);
    rig.requested_on[uint16_t(sq)] += entries;
  };
  auto read_done = env.mem->on_read_done;
  env.mem->on_read_done = [&env, &rig, read_done](const ReadBurst& burst) {
    if (read_done) read_done(burst);
    if (is_sqe_id(burst.id)) rig.sqe_reads.returned(burst.id, env.cycle);
  };
  env.on_cqe = [&](uint16_t cqid, uint32_t, const Cqe&, uint64_t) { rig.cqes_on[cqid]++; };
}

static bool arb_start(Env& env, ArbRig& rig, uint32_t ams, uint32_t arb) {
  env.ref->cfg.ams = ams;
  env.ref->cfg.arb = arb;
  env.mem->config.read_latency_min = 100;
  env.mem->config.read_latency_max = 200;
  env.ftl->config.cpl_delay_max = 10;
  const uint32_t prio[8] = {0, 1, 1, 2, 2, 3, 3, 0};
  for (int q = 1; q <= 7; ++q) rig.klass[uint16_t(q)] = int(prio[q]);
  rig.klass[0] = 0;  // the admin SQ, idle in every share window
  if (!start_queues(env, 7, 256, 512, [&](int q) { return prio[q]; })) return false;
  arb_watch(env, rig);
  return true;
}

// Why SQ `sqid` (its own CQ, same number) cannot be granted in this cycle as far as the testbench knows, or 0:
// 1 no doorbelled entry in force and unfetched, 2 no CQ credit. Every margin leans towards blocked. Slots and
// fetch tags are shared, so a grant to another SQ shows they were free in its cycle.
static int arb_blocked(Env& env, ArbRig& rig, uint16_t sqid) {
  // Entries not yet on the bus and in force, less those that grants still short of the AR channel may hold.
  // Those grants have fetch tags that are not on the bus.
  const RefModel::SqState& sq = env.ref->sqs.at(sqid);
  uint32_t waiting = 0;
  for (uint32_t i = 0; i < sq.size; ++i)
    if (sq.entry[i] == 1) waiting++;
  uint32_t not_in_force = (env.driver->sqs.at(sqid).rung + sq.size - rig.tail_in_force[sqid]) % sq.size;
  waiting -= std::min(waiting, not_in_force);
  uint32_t burst = std::min<uint32_t>(8, 1u << (env.ref->cfg.arb & 7));
  uint32_t unseen = kArbFetchTags - std::min(kArbFetchTags, rig.sqe_reads.held(env.cycle));
  if (waiting <= unseen * burst) return 1;

  // CQ credit: entries posted and not released, and commands fetched without their CQE
  const RefModel::CqState& cq = env.ref->cqs.at(sqid);
  uint64_t posted = (cq.tail + cq.size - cq.host_head) % cq.size;
  uint64_t in_flight = rig.requested_on[sqid] - std::min(rig.requested_on[sqid], rig.cqes_on[sqid]);
  if (posted + in_flight + 8 + kArbRelease >= cq.size - 1) return 2;
  return 0;
}

// Records which I/O SQs could be granted in this cycle.
// Takes in the tail doorbells that are in force by this cycle.
static void arb_tails(Env& env, ArbRig& rig) {
  while (!rig.tails_pending.empty() && std::get<0>(rig.tails_pending.front()) <= env.cycle) {
    uint16_t sqid = std::get<1>(rig.tails_pending.front());
    uint32_t tail = std::get<2>(rig.tails_pending.front());
    auto sq = env.ref->sqs.find(sqid);
    if (sq != env.ref->sqs.end() && sq->second.size)
      rig.entries_in_force[sqid] += (tail + sq->second.size - rig.tail_in_force[sqid]) % sq->second.size;
    rig.tail_in_force[sqid] = tail;
    rig.tails_pending.pop_front();
  }
}

static uint8_t arb_sample(Env& env, ArbRig& rig) {
  arb_tails(env, rig);
  uint8_t mask = 0;
  for (uint16_t sqid = 1; sqid <= 7; ++sqid)
    if (!arb_blocked(env, rig, sqid)) mask |= uint8_t(1u << sqid);
  if (rig.grantable.empty()) rig.grantable_start = env.cycle;
  while (rig.grantable_start + rig.grantable.size() < env.cycle) rig.grantable.push_back(0);
  if (rig.grantable_start + rig.grantable.size() == env.cycle) rig.grantable.push_back(mask);
  return mask;
}

static void arb_run(Env& env, ArbRig& rig, uint64_t cycles) {
  for (uint64_t i = 0; i < cycles; ++i) {
    arb_sample(env, rig);
    env.step();
  }
}

static void arb_ring(Env& env, ArbRig& rig, uint16_t sqid, const std::function<void(uint64_t)>& accepted = nullptr) {
  HostDriver::Sq& sq = env.driver->sqs[sqid];
  sq.rung = sq.tail;
  env.ref->sq_doorbell(sqid, sq.tail);
  uint32_t tail = sq.tail;
  env.bar->write32_accepted(env.driver->sq_doorbell_addr(sqid), tail, [&rig, sqid, tail, accepted](uint64_t c) {
    rig.tails_pending.push_back({c + kArbDoorbell, sqid, tail});
    if (accepted) accepted(c);
  });
}

// Keeps every listed SQ within 32 entries of full.
static void arb_fill(Env& env, ArbRig& rig, const std::vector<uint16_t>& sqs) {
  for (uint16_t sqid : sqs) {
    uint32_t space = env.driver->sq_space(sqid);
    if (space < 32) continue;
    for (uint32_t i = 0; i < space; ++i) flush_on(env, sqid);
    arb_ring(env, rig, sqid);
  }
}

// Counts grants per class over `grants` fetches from `first` on and compares them with the plan.
static void arb_shares(Env& env, const ArbRig& rig, size_t first, size_t grants, const std::array<int, 4>& sqs,
                       const char* phase) {
  WrrPlan plan = env.ref->wrr_plan(sqs);
  std::array<uint64_t, 4> count{};
  std::map<uint16_t, uint64_t> per_sq;
  for (size_t i = first; i < first + grants && i < rig.fetches.size(); ++i) {
    count[size_t(rig.klass.at(rig.fetches[i].first))]++;
    per_sq[rig.fetches[i].first]++;
  }
  std::string order;
  for (size_t i = first; i < first + grants && i < rig.fetches.size(); ++i)
    order += std::to_string(rig.fetches[i].first) + (i + 1 < first + grants ? " " : "");
  TB_INFO("%s: SQ of each grant: %s", phase, order.c_str());
  const char* names[4] = {"urgent", "high", "medium", "low"};
  for (size_t c = 0; c < 4; ++c) {
    double want = plan.share[c] * double(grants);
    TB_INFO("%s: %s class %" PRIu64 " of %zu grants, expected %.1f within %" PRIu64, phase, names[c], count[c], grants,
            want, plan.slack[c]);
    if (std::abs(double(count[c]) - want) > double(plan.slack[c]))
      TB_ERROR("%s: %s class took %" PRIu64 " of %zu grants, expected %.1f within %" PRIu64, phase, names[c], count[c],
               grants, want, plan.slack[c]);
  }
  // SQs of one class take turns.
  for (auto& kv : per_sq)
    for (auto& other : per_sq) {
      size_t klass = size_t(rig.klass.at(kv.first));
      if (klass == size_t(rig.klass.at(other.first)) && kv.second > other.second + plan.slack[klass])
        TB_ERROR("%s: SQ %u took %" PRIu64 " grants and SQ %u of the same class %" PRIu64, phase, kv.first, kv.second,
                 other.first, other.second);
    }
}

static bool arb_saturate(Env& env, ArbRig& rig, const std::vector<uint16_t>& sqs, size_t grants) {
  arb_fill(env, rig, sqs);
  arb_run(env, rig, 3000);
  size_t first = rig.fetches.size();
  uint64_t guard = env.cycle;
  while (rig.fetches.size() < first + grants) {
    arb_fill(env, rig, sqs);
    arb_run(env, rig, 100);
    if (env.cycle - guard > 2'000'000) {
      TB_ERROR("only %zu SQE fetches in 2,000,000 cycles", rig.fetches.size() - first);
      return false;
    }
  }
  return true;
}

// Burst of one command, so every grant is one entry: shares, then the urgent class first. Over a window of
// 520 grants each class must be within 2 (W + 1) + 2 grants of its share (RefModel::wrr_plan): 18 for high
// at 8, 10 for medium at 4 and 4 for low at 1.
static bool test_arb_wrr(Env& env, const Args&) {
  ArbRig rig;
  uint32_t high = 7, medium = 3, low = 0;
  if (!arb_start(env, rig, 1, 0 | low << 8 | medium << 16 | high << 24)) return false;
  uint64_t cap = uint64_t(env.bar_read32(bar::kCap)) | uint64_t(env.bar_read32(bar::kCap + 4)) << 32;
  if (!((cap >> 17) & 1)) TB_ERROR("CAP.AMS bit 17 clear: weighted round robin with urgent not reported");

  std::vector<uint16_t> classes = {1, 2, 3, 4, 5, 6};
  size_t window = 13 * 40;
  if (!arb_saturate(env, rig, classes, 200)) return false;
  size_t first = rig.fetches.size();
  if (!arb_saturate(env, rig, classes, window)) return false;
  for (size_t i = first; i < first + window; ++i)
    if (rig.fetches[i].second != 1)
      TB_ERROR("SQ %u fetch of %u entries with an arbitration burst of 1", rig.fetches[i].first, rig.fetches[i].second);
  arb_shares(env, rig, first, window, {0, 2, 2, 2}, "weights 8:4:1");

  // Urgent SQ 7 rung while the others stay saturated
  for (int round = 0; round < 3; ++round) {
    for (int i = 0; i < 48; ++i) flush_on(env, 7);
    uint64_t rung = 0;
    arb_ring(env, rig, 7, [&](uint64_t c) { rung = c; });
    size_t mark = rig.fetches.size();
    uint32_t urgent = 0;
    uint64_t start = env.cycle;
    size_t could = 0, cycles = 0;
    if (!env.run_until(
            [&] {
              could += (arb_sample(env, rig) >> 7) & 1;
              cycles++;
              if (env.cycle % 64 == 0) arb_fill(env, rig, classes);
              urgent = 0;
              for (size_t i = mark; i < rig.fetches.size(); ++i)
                if (rig.fetches[i].first == 7) urgent += rig.fetches[i].second;
              return urgent >= 48;
            },
            400000, "the urgent SQ to be fetched"))
      return false;

    // A read of another class counts only if the urgent SQ could be granted in every cycle in which that read
    // may have been granted, so grants made before the doorbell never count.
    size_t others = 0;
    std::string cases;
    for (size_t i = mark; i < rig.fetches.size(); ++i) {
      if (rig.fetches[i].first == 7) continue;
      uint64_t raised = rig.raised[i];
      if (raised < start + kArbGrantToAr || !rig.grantable_all(7, raised - kArbGrantToAr, raised)) continue;
      others++;
      if (others <= 4)
        cases += " SQ " + std::to_string(rig.fetches[i].first) + " raised at " + std::to_string(raised) + ",";
    }
    std::string order;
    for (size_t i = mark; i < rig.fetches.size(); ++i)
      order += " " + std::to_string(rig.fetches[i].first) + "@" + std::to_string(rig.raised[i]);
    TB_INFO("round %d: SQE reads after the doorbell:%s", round, order.c_str());
    TB_INFO("round %d: doorbell at %" PRIu64 ", urgent SQ grantable in %zu of %zu cycles", round, rung, could, cycles);
    if (others)
      TB_ERROR("round %d: %zu fetches of other classes while the urgent SQ could be granted (doorbell W at %" PRIu64
               "):%s",
               round, others, rung, cases.c_str());
    arb_saturate(env, rig, classes, 60);
  }

  // The admin SQ goes ahead of every class, the urgent one included
  for (int i = 0; i < 32; ++i) flush_on(env, 7);
  env.driver->ring(7);
  env.run(500);
  for (int round = 0; round < 3; ++round) {
    size_t mark = rig.fetches.size();
    uint64_t rung = 0;
    env.driver->post(0, make_admin(op::kGetFeatures, env.driver->next_cid(0), 0x07, 0));
    HostDriver::Sq& admin = env.driver->sqs[0];
    admin.rung = admin.tail;
    env.ref->sq_doorbell(0, admin.tail);
    env.bar->write32_accepted(env.driver->sq_doorbell_addr(0), admin.tail, [&](uint64_t c) { rung = c; });
    if (!env.run_until(
            [&] {
              for (size_t i = mark; i < rig.fetches.size(); ++i)
                if (rig.fetches[i].first == 0) return true;
              return false;
            },
            20000, "the admin SQE fetch"))
      return false;
    size_t before = 0;
    for (size_t i = mark; i < rig.fetches.size() && rig.fetches[i].first != 0; ++i)
      if (rig.cycles[i] > rung + 16) before++;
    if (before) TB_ERROR("round %d: %zu I/O fetches went ahead of the admin SQ", round, before);
    if (!env.wait_idle(400000)) return false;
    arb_fill(env, rig, classes);
    for (int i = 0; i < 32; ++i) flush_on(env, 7);
    env.driver->ring(7);
    env.run(500);
  }
  if (!env.wait_idle(400000)) return false;

  // CC.AMS written to 000b while enabled: the AMS in force stays the one of the enable.
  env.bar_write32(bar::kCc, 1 | (6u << 16) | (4u << 20));
  if (!arb_saturate(env, rig, classes, 100)) return false;
  first = rig.fetches.size();
  if (!arb_saturate(env, rig, classes, window)) return false;
  arb_shares(env, rig, first, window, {0, 2, 2, 2}, "weights 8:4:1 after CC.AMS 000b was written while enabled");
  return settle(env);
}

// Burst of four: no SQ fetches more than four commands in a turn, and the shares still follow the weights.
static bool test_arb_burst(Env& env, const Args&) {
  ArbRig rig;
  if (!arb_start(env, rig, 1, 2 | 1u << 8 | 3u << 16 | 5u << 24)) return false;
  std::vector<uint16_t> classes = {1, 2, 3, 4, 5, 6};
  if (!arb_saturate(env, rig, classes, 100)) return false;
  size_t first = rig.fetches.size();
  if (!arb_saturate(env, rig, classes, 600)) return false;
  // Two turns of one SQ in a row break the round robin of its class only while the other SQ of the class could
  // be granted. It may be passed over when it has no entries or no CQ credit.
  std::array<uint64_t, 4> count{};
  uint64_t total = 0;
  size_t repeats = 0, passed_over = 0;
  std::string cases;
  for (size_t i = first; i < rig.fetches.size(); ++i) {
    auto [sq, entries] = rig.fetches[i];
    if (entries > 4) TB_ERROR("SQ %u fetch of %u entries with an arbitration burst of 4", sq, entries);
    count[size_t(rig.klass.at(sq))] += entries;
    total += entries;
    if (i == first || rig.fetches[i - 1].first != sq) continue;
    repeats++;
    uint16_t partner = uint16_t(sq % 2 ? sq + 1 : sq - 1);
    uint64_t raised = rig.raised[i];
    if (!rig.grantable_all(partner, raised - kArbGrantToAr, raised)) {
      passed_over++;
      continue;
    }
    std::string read;
    for (size_t k = i - 1; k <= i; ++k)
      read += " SQ " + std::to_string(rig.fetches[k].first) + " x" + std::to_string(rig.fetches[k].second) +
              " raised at " + std::to_string(rig.raised[k]) + ",";
    TB_ERROR("SQ %u took two turns in a row while SQ %u of its class could be granted:%s", sq, partner, read.c_str());
  }
  TB_INFO("burst 4: %zu turns of the same SQ in a row, %zu with the other SQ of the class passed over", repeats,
          passed_over);
  // Commands, not grants: a turn may end early, so only the order of the classes is required.
  TB_INFO("burst 4, weights 6:4:2: high %" PRIu64 " medium %" PRIu64 " low %" PRIu64 " of %" PRIu64, count[1], count[2],
          count[3], total);
  if (!(count[1] > count[2] && count[2] > count[3]))
    TB_ERROR("burst 4, weights 6:4:2: high %" PRIu64 ", medium %" PRIu64 ", low %" PRIu64 " commands", count[1],
             count[2], count[3]);
  return settle(env);
}

// CC.AMS 000b: QPRIO is ignored and every SQ takes its turn, the urgent one included. Seed 2 enables with
// AMS 111b, which keeps the AMS of reset.
static bool test_arb_rr(Env& env, const Args&) {
  ArbRig rig;
  uint32_t ams = env.options.seed == 2 ? 7 : 0;
  if (!arb_start(env, rig, ams, 0 | 0u << 8 | 3u << 16 | 7u << 24)) return false;
  env.ref->cfg.ams = 0;
  std::vector<uint16_t> all = {1, 2, 3, 4, 5, 6, 7};
  if (!arb_saturate(env, rig, all, 100)) return false;
  size_t first = rig.fetches.size();
  size_t window = 7 * 60;
  if (!arb_saturate(env, rig, all, window)) return false;
  arb_shares(env, rig, first, window, {1, 2, 2, 2}, "round robin");
  std::map<uint16_t, uint64_t> per_sq;
  for (size_t i = first; i < first + window; ++i) per_sq[rig.fetches[i].first]++;
  for (auto& kv : per_sq)
    if (std::abs(double(kv.second) - double(window) / 7) > 4)
      TB_ERROR("round robin: SQ %u took %" PRIu64 " of %zu grants, expected %.1f within 4", kv.first, kv.second, window,
               double(window) / 7);
  return settle(env);
}

// TESTS: DOORBELL STORM
// The next SQE read request follows within 12 cycles (interface specification, Arbitration)
static const uint64_t kStormFetchGap = 12;
static const uint32_t kStormReadsOpen = kArbFetchTags - 2;  // fetch tags held at most, fetch tags less 2
static const uint64_t kStormCycles = 2500;                  // cycles of each phase, and doorbells at least

struct Storm {
  std::vector<uint16_t> sqs;
  std::map<uint16_t, uint64_t> rung;            // entries rung per SQ, counted at the doorbell's W handshake
  bool open = false, held = false;              // a request was seen, and the rule's conditions held since
  uint64_t request = 0;                         // cycle of the last SQE read request
  uint64_t worst = 0, worst_end = 0;            // longest request-to-request time under the rule
  uint64_t doorbells = 0, first = 0, last = 0;  // W handshakes of the storm's doorbells
  uint64_t run = 0, longest_run = 0;            // doorbells in consecutive cycles
  uint64_t owed = 0;                            // cycles in which the rule bound the next request

  // A storm doorbell's W handshake
  void accept(uint64_t cycle) {
    run = doorbells && cycle == last + 1 ? run + 1 : 1;
    longest_run = std::max(longest_run, run);
    if (!doorbells++) first = cycle;
    last = cycle;
  }
};

// Counters and doorbell pairing at the start of a storm phase
static void storm_begin(Env& env, ArbRig& rig, Storm& storm) {
  storm.doorbells = storm.run = storm.longest_run = 0;
  for (auto& kv : env.driver->cqs) kv.second.paired = true;
  env.bar->pipeline_writes = true;
  for (uint16_t sqid : storm.sqs) storm.rung[sqid] = rig.requested_on[sqid];
  storm.open = false;
}

// The conditions of the arbitration rule in this cycle. A slot is taken by every entry of an SQE read request and
// given back by the CQE write of its command, and a CQ entry is reserved from the request to the CQE write.
static bool storm_fetch_owed(Env& env, ArbRig& rig, const Storm& storm) {
  if (rig.sqe_reads.held(env.cycle) > kStormReadsOpen) return false;
  uint64_t requested = 0, completed = 0;
  for (auto& kv : rig.requested_on) requested += kv.second;
  for (auto& kv : rig.cqes_on) completed += kv.second;
  if (requested - std::min(requested, completed) >= uint64_t(env.build.slots)) return false;
  for (uint16_t sqid : storm.sqs) {
    auto rung = storm.rung.find(sqid);
    if (rung == storm.rung.end() || rung->second <= rig.requested_on[sqid]) continue;
    const RefModel::CqState& cq = env.ref->cqs.at(sqid);
    uint64_t posted = (cq.tail + cq.size - cq.host_head) % cq.size;
    uint64_t reserved = rig.requested_on[sqid] - std::min(rig.requested_on[sqid], rig.cqes_on[sqid]);
    if (posted + reserved < cq.size - 1) return true;
  }
  return false;
}

// Measures from each SQE read request to the next one, as long as the rule's conditions hold in every cycle in
// between. A cycle without a request counts as if the request came in the next one.
static void storm_sample(Env& env, ArbRig& rig, Storm& storm) {
  arb_tails(env, rig);
  bool fetched = !rig.cycles.empty() && rig.cycles.back() == env.cycle;
  uint64_t gap = 0;
  if (fetched) {
    if (storm.open && storm.held) gap = env.cycle - storm.request;
    storm.open = storm.held = true;
    storm.request = env.cycle;
  } else if (storm.open && storm.held) {
    storm.held = storm_fetch_owed(env, rig, storm);
    if (storm.held) gap = env.cycle - storm.request + 1;
    storm.owed += storm.held;
  }
  if (gap > storm.worst) {
    storm.worst = gap;
    storm.worst_end = env.cycle;
  }
}

// Mostly flushes, with small reads and writes among them.
static void storm_command(Env& env, uint16_t sqid) {
  if (env.rng.chance(0.75)) {
    flush_on(env, sqid);
    return;
  }
  uint32_t nlb = uint32_t(env.rng.range(0, 7));
  uint8_t opcode = env.rng.chance(0.5) ? op::kRead : op::kWrite;
  env.post_rw(sqid, opcode, 1, any_slba(env, 1, nlb), nlb, uint32_t(env.rng.range(0, 1023)) * 4);
}

static bool storm_finish(Env& env, Storm& storm, size_t events, const char* phase);

// One doorbell write every cycle for kStormCycles: SQ tails on `targets` adding one to three entries, and CQ head
// doorbells that give back what the driver has consumed. A CQ head written again at its last value fills a cycle
// when neither is due.
static bool storm_phase(Env& env, ArbRig& rig, Storm& storm, const std::vector<uint16_t>& targets, const char* phase) {
  size_t events = env.fw->events.size();
  storm_begin(env, rig, storm);
  auto accepted = [&storm](uint64_t cycle) { storm.accept(cycle); };
  uint64_t start = env.cycle;
  while (env.cycle - start < kStormCycles || storm.doorbells < kStormCycles) {
    if (env.cycle - start > 8 * kStormCycles) break;
    while (env.bar->queued() < 2) {
      std::vector<uint16_t> open_sqs, due_cqs;
      for (uint16_t sqid : targets)
        if (env.driver->sq_space(sqid) >= 3) open_sqs.push_back(sqid);
      for (uint16_t sqid : storm.sqs)
        if (env.driver->cqs.at(sqid).unrung) due_cqs.push_back(sqid);
      if (!open_sqs.empty() && (due_cqs.empty() || env.rng.chance(0.6))) {
        uint16_t sqid = open_sqs[env.rng.range(0, open_sqs.size() - 1)];
        uint64_t added = env.rng.range(1, 3);
        for (uint64_t i = added; i > 0; --i) storm_command(env, sqid);
        arb_ring(env, rig, sqid, [&storm, &accepted, sqid, added](uint64_t cycle) {
          storm.rung[sqid] += added;
          accepted(cycle);
        });
      } else {
        uint16_t cqid = due_cqs.empty() ? targets[env.rng.range(0, targets.size() - 1)]
                                        : due_cqs[env.rng.range(0, due_cqs.size() - 1)];
        HostDriver::Cq& cq = env.driver->cqs.at(cqid);
        cq.unrung = 0;
        env.driver->cq_doorbell(cqid, cq.head, accepted);
      }
    }
    env.step();
  }
  return storm_finish(env, storm, events, phase);
}

// The end of a storm phase: the rest of the commands complete, and the phase's figures are checked.
static bool storm_finish(Env& env, Storm& storm, size_t events, const char* phase) {
  env.bar_quiet();
  env.bar->pipeline_writes = false;
  for (auto& kv : env.driver->cqs) kv.second.paired = false;
  if (!env.wait_idle(2'000'000)) return false;

  double rate = double(storm.doorbells) / double(storm.last - storm.first + 1);
  std::printf("MEASURE storm_%s_doorbells %" PRIu64 " %" PRIu64 "\n", phase, storm.doorbells, kStormCycles);
  std::printf("MEASURE storm_%s_doorbells_per_cycle %.2f -\n", phase, rate);
  std::printf("MEASURE storm_%s_doorbell_run %" PRIu64 " -\n", phase, storm.longest_run);
  std::printf("MEASURE storm_%s_fetch_gap %" PRIu64 " %" PRIu64 "\n", phase, storm.worst, kStormFetchGap);
  if (storm.doorbells < kStormCycles)
    TB_ERROR("%s: only %" PRIu64 " doorbells taken in %" PRIu64 " cycles", phase, storm.doorbells, 8 * kStormCycles);
  if (storm.worst > kStormFetchGap)
    TB_ERROR("%s: next SQE read %" PRIu64 " cycles or more after the one before, at cycle %" PRIu64
             ", while one was owed, bound %" PRIu64,
             phase, storm.worst, storm.worst_end, kStormFetchGap);
  for (size_t i = events; i < env.fw->events.size(); ++i)
    TB_ERROR("%s: firmware event %u on queue %u, value %u, after a valid doorbell", phase, env.fw->events[i].code,
             env.fw->events[i].qid, env.fw->events[i].info);
  if (!storm.owed) TB_ERROR("%s: the rule's conditions never held after an SQE read request, so nothing was checked", phase);
  storm.worst = storm.owed = 0;
  return true;
}

// Doorbells in every cycle over many SQs, then all on one SQ, with their CQ heads among them. Every entry must be
// fetched and completed once, no doorbell may be reported invalid, and SQE reads must go on.
static bool test_doorbell_storm(Env& env, const Args&) {
  ArbRig rig;
  Storm storm;
  int queues = std::min(env.build.io_queues, 32);
  env.mem->config.ar_ready = 1.0;
  if (!start_queues(env, queues - 1, 512, 512)) return false;
  uint16_t big = uint16_t(queues);
  if (!env.create_cq(big, 4096, uint32_t(big) % uint32_t(env.build.vectors)) || !env.create_sq(big, 4096, big)) {
    TB_ERROR("Create I/O queue pair %u of 4096 entries failed", big);
    return false;
  }
  for (int q = 1; q <= queues; ++q) storm.sqs.push_back(uint16_t(q));
  arb_watch(env, rig);
  env.on_cycle = [&] { storm_sample(env, rig, storm); };
  if (!storm_phase(env, rig, storm, storm.sqs, "many_sqs")) return false;
  if (!storm_phase(env, rig, storm, {big}, "one_sq")) return false;
  env.on_cycle = nullptr;
  return settle(env);
}

// SQ tail doorbells only, one in every cycle, on SQs that hold few commands. Most of them write a tail again
// unchanged, which adds no entry, so slots and CQ credit stay free. With fast host reads and an FTL that completes
// at once, a fetch pick then waits only for the read port that the doorbells take.
static bool storm_tails_phase(Env& env, ArbRig& rig, Storm& storm, uint32_t open_limit, const char* phase) {
  size_t events = env.fw->events.size();
  uint64_t adding = 0;
  storm_begin(env, rig, storm);
  auto accepted = [&storm](uint64_t cycle) { storm.accept(cycle); };

  // The rule counts from an SQE read request, so the storm starts at the first read of entries rung on every SQ,
  // while most of them still wait. A design that never fetched during the storm would otherwise pass.
  uint64_t requests = rig.sqe_reads_requested;
  for (size_t i = 0; i < storm.sqs.size() && env.ref->commands.size() + 2 <= open_limit; ++i) {
    uint16_t sqid = storm.sqs[i];
    for (int k = 0; k < 2; ++k) flush_on(env, sqid);
    arb_ring(env, rig, sqid, [&storm, sqid](uint64_t) { storm.rung[sqid] += 2; });
  }
  if (!env.run_until([&] { return rig.sqe_reads_requested > requests; }, 2000, "the first SQE read of the storm"))
    return false;

  uint64_t start = env.cycle;
  while (env.cycle - start < kStormCycles || storm.doorbells < kStormCycles) {
    if (env.cycle - start > 8 * kStormCycles) break;
    while (env.bar->queued() < 2) {
      uint16_t sqid = storm.sqs[env.rng.range(0, storm.sqs.size() - 1)];
      uint64_t added = 0;
      if (env.ref->commands.size() < open_limit && env.driver->sq_space(sqid) >= 2 && env.rng.chance(0.3)) {
        added = env.rng.range(1, 2);
        for (uint64_t i = 0; i < added; ++i) flush_on(env, sqid);
        adding++;
      }
      arb_ring(env, rig, sqid, [&storm, &accepted, sqid, added](uint64_t cycle) {
        storm.rung[sqid] += added;
        accepted(cycle);
      });
    }
    env.step();
  }
  std::printf("MEASURE storm_%s_adding_doorbells %" PRIu64 " -\n", phase, adding);
  return storm_finish(env, storm, events, phase);
}

// Fetch picks that wait only on the read port, behind an SQ tail doorbell in every cycle. No more than two
// commands per SQ on average are open, and CQs of 1,024 entries are not rung during the storm.
static bool test_doorbell_storm_tails(Env& env, const Args&) {
  ArbRig rig;
  Storm storm;
  int queues = std::min(env.build.io_queues, 32);
  HostMemConfig& host = env.mem->config;
  host.ar_ready = host.aw_ready = host.w_ready = 1.0;
  host.read_latency_min = 20;
  host.read_latency_max = 60;
  env.ftl->config.cmd_ready = 1.0;
  env.ftl->config.cpl_delay_min = env.ftl->config.cpl_delay_max = 0;
  env.ref->cfg.arb = 0;  // one command a grant, so the entries rung before the storm outlast its start
  if (!start_queues(env, queues, 64, 1024)) return false;
  for (int q = 1; q <= queues; ++q) storm.sqs.push_back(uint16_t(q));
  uint32_t open_limit = uint32_t(std::min(env.build.slots / 4, 2 * queues));
  arb_watch(env, rig);
  env.on_cycle = [&] { storm_sample(env, rig, storm); };
  if (!storm_tails_phase(env, rig, storm, open_limit, "tails")) return false;
  env.on_cycle = nullptr;
  std::printf("doorbell_storm_tails: %" PRIu64 " SQE reads\n", rig.sqe_reads_requested);
  return settle(env);
}

// TESTS: FTL PROTOCOL
// Requests for slots the FTL does not own point at this data SRAM window, which no FTL buffer uses.
static const uint32_t kUnownedSram = 0x7800'0000;
static const uint32_t kUnownedSramBytes = 0x0010'0000;

// Host requests that must not be made: any at all while `quiet`, or any that touches `regions`.
struct ForbiddenAccess {
  bool quiet = false;
  std::vector<HostSeg> regions;
};

static bool request_hits(const AxiAx& ax, const std::vector<HostSeg>& regions) {
  uint64_t size = 1ull << ax.size;
  uint64_t end = (ax.addr & ~(size - 1)) + uint64_t(ax.len + 1) * size;
  for (const HostSeg& seg : regions)
    if (ax.addr < seg.addr + seg.length && seg.addr < end) return true;
  return false;
}

static void watch_forbidden(Env& env, const ForbiddenAccess& watch) {
  env.on_cycle = [&env, &watch] {
    const Pins& pins = env.pins;
    const std::tuple<const char*, bool, const AxiAx*> host[] = {
        {"read", pins.host.ar_valid && pins.host.ar_ready, &pins.host.ar},
        {"write", pins.host.aw_valid && pins.host.aw_ready, &pins.host.aw}};
    for (const auto& request : host)
      if (std::get<1>(request) && (watch.quiet || request_hits(*std::get<2>(request), watch.regions)))
        TB_ERROR("host %s id %u at 0x%llx while only transfers for unowned slots were open", std::get<0>(request),
                 std::get<2>(request)->id, (unsigned long long)std::get<2>(request)->addr);
    const std::tuple<const char*, bool, const AxiAx*> sram[] = {
        {"read", pins.sram.ar_valid && pins.sram.ar_ready, &pins.sram.ar},
        {"write", pins.sram.aw_valid && pins.sram.aw_ready, &pins.sram.aw}};
    for (const auto& request : sram) {
      if (!std::get<1>(request)) continue;
      uint64_t addr = std::get<2>(request)->addr;
      if (watch.quiet || (addr >= kUnownedSram && addr < kUnownedSram + kUnownedSramBytes))
        TB_ERROR("SRAM %s at 0x%llx for a transfer of an unowned slot", std::get<0>(request), (unsigned long long)addr);
    }
  };
}

// A transfer request for `slot`, which nobody owns now: answer 4 and event 6 with {tag, slot}.
static bool refuse_unowned(Env& env, uint32_t slot, const char* what) {
  FtlXfer xfer;
  xfer.slot = slot;
  xfer.to_host = env.rng.chance(0.5);
  xfer.sram_addr = kUnownedSram + uint32_t(env.rng.range(0, 255)) * 512;
  xfer.offset = env.rng.range(0, 7) * 512;
  xfer.length = uint32_t(env.rng.range(1, 8)) * 512;
  auto answer = std::make_shared<FtlDone>();
  auto answered = std::make_shared<bool>(false);
  size_t events = env.fw->events.size();
  env.ftl->raw_transfer(xfer, [answer, answered](const FtlDone& done, uint64_t) {
    *answer = done;
    *answered = true;
  });
  if (!env.run_until([&] { return *answered; }, 20000, what)) return false;
  if (answer->status != kXferProtocol)
    TB_ERROR("%s: slot %u answered %u, expected 4 (protocol error)", what, slot, answer->status);
  uint32_t info = (answer->tag & 0xff) << 8 | (slot & 0xff);
  auto reported = [&] {
    for (size_t i = events; i < env.fw->events.size(); ++i)
      if (env.fw->events[i].code == 6 && env.fw->events[i].info == info) return true;
    return false;
  };
  uint64_t until = env.cycle + 5000;
  while (!reported() && env.cycle < until) env.step();
  std::printf("unowned slot %u (%s): answered %u, event 6 with {tag, slot} %s\n", slot, what, answer->status,
              reported() ? "reported" : "missing");
  if (!reported()) {
    std::string seen;
    for (size_t i = events; i < env.fw->events.size(); ++i) {
      char event[32];
      std::snprintf(event, sizeof event, " %u/0x%x", env.fw->events[i].code, env.fw->events[i].info);
      seen += event;
    }
    TB_ERROR("%s: no event 6 with information 0x%04x (tag %u, slot %u) in 5000 cycles, events seen:%s", what, info,
             answer->tag, slot, seen.empty() ? " none" : seen.c_str());
  }
  return true;
}

// Requests for a slot never dispatched, for the slot of a command the FTL completed a few cycles before, and for
// the slot of a command with the same DPTR that is offered on the command stream but not yet taken.
static bool test_xfer_unowned(Env& env, const Args&) {
  if (!start_queues(env, 2, 64, 64)) return false;
  std::set<uint32_t> dispatched;
  env.ftl->on_command = [&](uint64_t) { dispatched.insert(env.ftl->last_cmd_slot); };
  ForbiddenAccess watch;
  watch_forbidden(env, watch);
  double cmd_ready = env.ftl->config.cmd_ready;
  int same_slot = 0;

  for (int round = 0; round < 6; ++round) {
    // Never dispatched, on an idle controller. Once the flushes below have used every slot, any slot is idle here.
    if (!env.wait_idle(300000)) return false;
    env.run(200);
    int idle = env.build.slots - 1;
    while (idle >= 0 && dispatched.count(uint32_t(idle))) idle--;
    bool fresh = idle >= 0;
    if (!fresh) idle = int(env.rng.range(0, uint64_t(env.build.slots - 1)));
    watch.quiet = true;
    if (!refuse_unowned(env, uint32_t(idle), fresh ? "request for a slot never dispatched" : "request for an idle slot"))
      return false;
    env.run(50);
    watch.quiet = false;

    // Completed a few cycles before, with traffic on SQ 2. On odd rounds flushes bring the slot free list round
    // to the same slot for the next command, if it is a FIFO.
    bool cycle_slots = round % 2 == 1;
    if (!cycle_slots) {
      for (int i = 0; i < 8; ++i) {
        uint32_t nlb = uint32_t(env.rng.range(0, 31));
        env.post_rw(2, env.rng.chance(0.5) ? op::kRead : op::kWrite, 1, any_slba(env, 1, nlb), nlb,
                    uint32_t(env.rng.range(0, 1023)) * 4);
      }
      env.driver->ring(2);
    }
    uint32_t pages = uint32_t(env.rng.range(2, 6));
    uint32_t nlb = pages * 8 - 1;
    uint8_t opcode = round / 2 % 2 ? op::kWrite : op::kRead;
    RefModel::Command& first = env.post_rw(1, opcode, 1, any_slba(env, 1, nlb), nlb, 0, uint32_t(env.rng.range(0, 400)) * 8);
    Sqe sqe = first.sqe;
    uint16_t first_cid = first.cid;
    std::vector<uint64_t> buffer = first.pages;
    first.pages.clear();  // kept for the second command, so no other command gets them
    std::vector<HostSeg> region = first.pred.map;
    region.insert(region.end(), first.pred.list_bytes.begin(), first.pred.list_bytes.end());
    uint32_t first_key = RefModel::key(1, first_cid);
    uint64_t completed = 0;
    uint32_t slot = 0;
    env.ftl->on_completion_sent = [&](uint64_t cycle) {
      if (env.ftl->last_cpl_key != first_key) return;
      completed = cycle;
      if (RefModel::Command* cmd = env.ref->find(1, first_cid)) slot = cmd->slot;
    };
    env.driver->ring(1);
    if (!env.run_until([&] { return completed != 0; }, 200000, "the FTL completion of the first command")) return false;
    watch.regions = region;
    env.run(env.rng.range(0, 6));
    if (!refuse_unowned(env, slot, "request for a slot a few cycles after its FTL completion")) return false;
    if (!env.wait_cqe(1, first_cid, 100000)) return false;
    env.ftl->on_completion_sent = nullptr;
    if (cycle_slots) {
      if (!env.wait_idle(300000)) return false;
      for (uint32_t pad = uint32_t(env.build.slots - 1); pad;) {
        uint32_t batch = std::min<uint32_t>(pad, 32);
        for (uint32_t i = 0; i < batch; ++i) flush_on(env, 1);
        env.driver->ring(1);
        if (!env.wait_idle(200000)) return false;
        pad -= batch;
      }
    }

    // Same DPTR, offered on the command stream and held there
    if (!env.run_until(
            [&] {
              for (auto& kv : env.ref->commands)
                if (kv.second.sqid == 2 && kv.second.pred.to_ftl && !kv.second.ftl_seen) return false;
              return true;
            },
            100000, "the commands of SQ 2 to reach the FTL"))
      return false;
    env.ftl->config.cmd_ready = 0;
    uint16_t second_cid = env.driver->next_cid(1);
    sqe.set_dw(0, (sqe.dw(0) & 0xffff) | uint32_t(second_cid) << 16);
    env.driver->post(1, sqe).pages = buffer;
    env.driver->ring(1);
    if (!env.run_until(
            [&] {
              return env.pins.cmd_valid && env.pins.cmd.kind == kFtlCmd && env.pins.cmd.sqid == 1 &&
                     env.pins.cmd.cid == second_cid;
            },
            50000, "the second command on the FTL command stream"))
      return false;
    uint32_t offered = env.pins.cmd.slot;
    same_slot += offered == slot;
    if (!refuse_unowned(env, offered, "request for the slot of a command offered but not taken")) return false;
    watch.regions.clear();
    env.ftl->config.cmd_ready = cmd_ready;
    if (!env.wait_cqe(1, second_cid, 200000)) return false;
  }
  std::printf("xfer_unowned: the second command took the first one's slot in %d of 6 rounds\n", same_slot);
  env.on_cycle = nullptr;
  env.ftl->on_command = nullptr;
  return settle(env);
}

// TESTS: COALESCING
static const uint32_t kTick = 200;  // clocks per aggregation time unit in these tests

static void coal_config(Env& env, uint32_t threshold, uint32_t time) {
  ControllerConfig& cfg = env.ref->cfg;
  cfg.coal_enable = true;
  cfg.coal_threshold = threshold;
  cfg.coal_time = time;
  cfg.coal_tick = kTick;
}

// Posts `count` flushes on one SQ in one doorbell and waits for their CQEs.
static bool coal_burst(Env& env, uint16_t sqid, uint32_t count) {
  std::vector<uint16_t> cids;
  for (uint32_t i = 0; i < count; ++i) cids.push_back(flush_on(env, sqid).cid);
  env.driver->ring(sqid);
  for (uint16_t cid : cids)
    if (!env.wait_cqe(sqid, cid, 100000)) return false;
  return true;
}

static bool coal_expect(Env& env, uint32_t vector, uint64_t messages, const char* what) {
  if (env.ref->vectors[vector].messages != messages)
    TB_ERROR("%s: vector %u sent %" PRIu64 " messages for %" PRIu64 " CQEs, expected %" PRIu64, what, vector,
             env.ref->vectors[vector].messages, env.ref->vectors[vector].cqes, messages);
  return true;
}

// The model takes CQE and message writes in bus order. A CQE written while a message of its vector is queued is
// covered and not counted, so the number of messages depends on when each message left and comes from the model.
static bool coal_check_model(Env& env, uint32_t vector, uint64_t at_least, const char* what) {
  const RefModel::Vector& vec = env.ref->vectors[vector];
  const RefModel::Coalescing& c = env.ref->coalescing[vector];
  uint64_t predicted = c.threshold_fires + c.timer_messages;
  if (vec.messages != predicted || vec.messages < at_least)
    TB_ERROR("%s: vector %u sent %" PRIu64 " messages for %" PRIu64 " CQEs, the model expects %" PRIu64
             " (%" PRIu64 " threshold, %" PRIu64 " timer, %" PRIu64 " CQEs covered) and at least %" PRIu64,
             what, vector, vec.messages, vec.cqes, predicted, c.threshold_fires, c.timer_messages, c.covered, at_least);
  if (env.ref->owed(vector) || env.ref->coal_timer_running(vector))
    TB_ERROR("%s: vector %u still owes a message, %u CQEs counted", what, vector, c.count);
  if (c.count > env.ref->cfg.coal_threshold)
    TB_ERROR("%s: vector %u counted %u CQEs without a fire", what, vector, c.count);
  std::printf("%s: vector %u, %" PRIu64 " CQEs, %" PRIu64 " messages, %" PRIu64 " CQEs covered\n", what, vector,
              vec.cqes, vec.messages, c.covered);
  return true;
}

// Threshold 4 with no time: a message per fourth counted CQE, none for the rest.
static bool test_coal_threshold(Env& env, const Args&) {
  coal_config(env, 3, 0);
  if (!start_queues(env, 2, 64, 64)) return false;
  uint64_t cqes[3] = {0, 0, 0};
  for (int round = 0; round < 12; ++round) {
    uint16_t sqid = uint16_t(1 + round % 2);
    uint32_t count = uint32_t(env.rng.range(1, 9));
    if (!coal_burst(env, sqid, count)) return false;
    cqes[sqid] += count;
    env.run(env.rng.range(0, 3000));
  }
  env.run(5000);
  for (uint32_t v : {1u, 2u}) {
    coal_check_model(env, v, cqes[v] >= 4 ? 1 : 0, "threshold 4, time 0");
    if (env.ref->coalescing[v].timer_messages) TB_ERROR("vector %u: timer message with time 0", v);
    if (env.ref->vectors[v].messages > cqes[v] / 4)
      TB_ERROR("vector %u: %" PRIu64 " messages for %" PRIu64 " CQEs at threshold 4", v, env.ref->vectors[v].messages,
               cqes[v]);
  }
  return settle(env);
}

// Time only (threshold 256): every burst starts a timer that runs out before the next burst.
static bool test_coal_time(Env& env, const Args&) {
  coal_config(env, 255, 5);
  if (!start_queues(env, 2, 64, 64)) return false;
  uint64_t bursts = 0;
  for (int round = 0; round < 8; ++round) {
    if (!coal_burst(env, 1, uint32_t(env.rng.range(1, 12)))) return false;
    bursts++;
    env.run(5 * kTick + 2 * kTick + 300);
  }
  coal_check_model(env, 1, bursts, "threshold 256, time 5 ticks");
  if (env.ref->coalescing[1].threshold_fires) TB_ERROR("vector 1: threshold fire below 256 CQEs");
  coal_expect(env, 2, 0, "no CQEs");
  return settle(env);
}

// Threshold and time together, bursts far enough apart that every timer runs out before the next burst.
static bool test_coal_both(Env& env, const Args&) {
  coal_config(env, 3, 4);
  if (!start_queues(env, 3, 64, 64)) return false;
  uint64_t bursts[4] = {};
  for (int round = 0; round < 18; ++round) {
    uint16_t sqid = uint16_t(1 + env.rng.range(0, 2));
    uint32_t count = uint32_t(env.rng.range(1, 11));
    if (!coal_burst(env, sqid, count)) return false;
    bursts[sqid]++;
    env.run(4 * kTick + 2 * kTick + 300);
  }
  for (uint32_t v : {1u, 2u, 3u}) coal_check_model(env, v, bursts[v], "threshold 4, time 4 ticks");
  return settle(env);
}

// CD set on vector 1: every CQE fires at once. Vector 2 aggregates.
static bool test_coal_cd(Env& env, const Args&) {
  coal_config(env, 3, 0);
  env.ref->cfg.coal_disable[1] = true;
  if (!start_queues(env, 2, 64, 64)) return false;
  uint64_t late = 0;
  env.on_msix = [&](int vector, uint64_t cycle) {
    if (vector == 1 && cycle > env.ref->vectors[1].last_cqe_cycle + env.ref->coal_latency) late++;
  };
  for (int i = 0; i < 10; ++i) {
    if (!coal_burst(env, 1, 1) || !coal_burst(env, 2, 1)) return false;
    env.run(300);
  }
  if (late) TB_ERROR("%" PRIu64 " messages on vector 1 (CD set) came more than %u cycles after their CQE", late,
                     env.ref->coal_latency);
  coal_expect(env, 1, 10, "CD set");
  coal_expect(env, 2, 2, "CD clear, threshold 4");
  return settle(env);
}

// The admin CQ and an I/O CQ on vector 0 are never aggregated.
static bool test_coal_admin(Env& env, const Args&) {
  coal_config(env, 7, 0);
  if (!start_queues(env, 0, 0, 0)) return false;
  if (!env.create_cq(2, 32, 0) || !env.create_sq(2, 32, 2)) return false;
  env.run(500);
  const RefModel::Vector& vec = env.ref->vectors[0];
  uint64_t messages = vec.messages, cqes = vec.cqes;
  uint64_t late = 0;
  env.on_msix = [&](int vector, uint64_t cycle) {
    if (vector == 0 && cycle > env.ref->vectors[0].last_cqe_cycle + env.ref->coal_latency) late++;
  };
  for (int i = 0; i < 6; ++i) {
    if (!env.admin(make_admin(op::kGetFeatures, 0, 0x07, 0))) return false;
    env.run(200);
    if (!coal_burst(env, 2, 1)) return false;
    env.run(200);
  }
  if (late)
    TB_ERROR("%" PRIu64 " messages on vector 0 came more than %u cycles after their CQE", late, env.ref->coal_latency);
  if (vec.cqes - cqes != 12) TB_ERROR("%" PRIu64 " CQEs on vector 0, expected 12", vec.cqes - cqes);
  coal_expect(env, 0, messages + 12, "vector 0 with coalescing on");
  return settle(env);
}

// Normal shutdown sends every vector with a count at once, before SHST reads 10b.
static bool test_coal_shutdown(Env& env, const Args&) {
  coal_config(env, 7, 0);
  if (!start_queues(env, 3, 64, 64)) return false;
  if (!coal_burst(env, 1, 3) || !coal_burst(env, 2, 5) || !coal_burst(env, 3, 8)) return false;
  env.run(3000);
  coal_expect(env, 1, 0, "3 CQEs below threshold 8");
  coal_expect(env, 3, 1, "8 CQEs at threshold 8");
  if (!env.wait_idle(100000)) return false;
  env.bar_quiet();

  uint64_t shn = 0;
  uint32_t cc = 1 | (6u << 16) | (4u << 20) | (1u << 14);
  env.bar->write32_accepted(bar::kCc, cc, [&](uint64_t c) {
    shn = c;
    env.ref->coalesce_flush(c, 2000);
  });
  env.bar_quiet();

  // Firmware holds no admin command, so it acknowledges at once.
  bool requested = false;
  uint64_t deadline = env.cycle + 100000;
  while (!requested && env.cycle < deadline) {
    bool got = false;
    env.fw->lite.read(fwreg::kStatus, [&](uint32_t value, uint32_t) {
      requested = value & 8;
      got = true;
    });
    if (!env.run_until([&] { return got; }, 1000, "FW_STATUS read")) return false;
    env.run(50);
  }
  if (!requested) {
    TB_ERROR("FW_STATUS[3] never set after CC.SHN = 01b");
    return false;
  }
  env.fw->lite.write(fwreg::kCtrl, 4);
  uint32_t shst = 0;
  if (!env.run_until(
          [&] {
            if (env.cycle % 32) return false;
            shst = (env.bar_read32(bar::kCsts) >> 2) & 3;
            return shst == 2;
          },
          100000, "CSTS.SHST = 10b after the flush acknowledgement"))
    return false;
  env.mem->enabled = false;
  env.mem->disabled_reason = "CSTS.SHST reads 10b";
  TB_INFO("shutdown complete %" PRIu64 " cycles after CC.SHN", env.cycle - shn);
  coal_expect(env, 1, 1, "shutdown with 3 CQEs counted");
  coal_expect(env, 2, 1, "shutdown with 5 CQEs counted");
  coal_expect(env, 3, 1, "shutdown with nothing counted");
  env.run(2000);
  if (!env.check_interrupts()) return false;
  if (!env.disable()) return false;
  return true;
}

// Counts below the threshold are cleared by CC.EN clear, so after the enable a full threshold is needed again.
static bool test_coal_drain(Env& env, const Args&) {
  coal_config(env, 3, 0);
  if (!start_queues(env, 2, 32, 32)) return false;
  for (int round = 0; round < 3; ++round) {
    uint64_t before = env.ref->vectors[1].messages;
    if (!coal_burst(env, 1, 3) || !coal_burst(env, 2, 2)) return false;
    env.run(2000);
    coal_expect(env, 1, before, "3 CQEs below threshold 4");
    if (!restart(env, 2, 32)) return false;
    if (!coal_burst(env, 1, 3)) return false;
    env.run(2000);
    coal_expect(env, 1, 0, "3 CQEs after CC.EN clear and set, which clears the count");
    if (!coal_burst(env, 1, 1)) return false;
    env.run(500);
    coal_expect(env, 1, 1, "the fourth CQE after the enable");
    if (!env.check_interrupts()) return false;
  }
  return settle(env);
}

// A 9-entry CQ fills while its vector is masked: two threshold fires pend as one PBA bit, one message on unmask.
static bool test_coal_masked_fill(Env& env, const Args&) {
  coal_config(env, 3, 0);
  if (!start_queues(env, 1, 32, 9)) return false;
  env.driver->mask_vector(1, true);
  env.bar_quiet();
  env.driver->cqs[1].consume = false;
  std::vector<uint16_t> cids;
  for (int i = 0; i < 12; ++i) cids.push_back(flush_on(env, 1).cid);
  env.driver->ring(1);
  if (!env.run_until([&] { return env.ref->vectors[1].cqes >= 8; }, 400000, "CQ to fill")) return false;
  env.run(3000);
  const RefModel::Vector& vec = env.ref->vectors[1];
  if (vec.cqes != 8) TB_ERROR("%" PRIu64 " CQEs posted to a full 9-entry CQ", vec.cqes);
  if (vec.messages) TB_ERROR("message sent while the vector was masked");
  if (env.ref->coalescing[1].pends != 2)
    TB_ERROR("%" PRIu64 " threshold fires while masked, the test expects 2", env.ref->coalescing[1].pends);
  if (!env.check_interrupts()) return false;
  env.driver->mask_vector(1, false);
  env.bar_quiet();
  env.run(500);
  if (vec.messages != 1) TB_ERROR("unmask with the PBA bit set sent %" PRIu64 " messages", vec.messages);
  env.driver->cqs[1].consume = true;
  for (uint16_t cid : cids)
    if (!env.wait_cqe(1, cid, 200000)) return false;
  env.run(2000);
  coal_expect(env, 1, 2, "12 CQEs with threshold 4, 8 of them masked");
  return settle(env);
}

// TESTS: INVALID DOORBELLS
static bool doorbell_event(Env& env, size_t from, uint32_t code, bool detail, uint32_t qid, uint32_t value,
                           const char* what) {
  env.run(400);
  size_t seen = env.fw->events.size() - from;
  if (seen != 1) {
    TB_ERROR("%s: %zu firmware events, expected one", what, seen);
    return seen > 0;
  }
  const FwEvent& e = env.fw->events[from];
  if (e.code != code || e.detail != detail || e.qid != qid || e.info != value)
    TB_ERROR("%s: event code %u [23] %d queue %u value %u, expected code %u [23] %d queue %u value %u", what, e.code,
             e.detail, e.qid, e.info, code, detail, qid, value);
  return true;
}

// Reads and writes on an SQ, which must all complete correctly.
static bool doorbell_traffic(Env& env, uint16_t sqid) {
  std::vector<uint16_t> cids;
  for (int i = 0; i < 3; ++i) {
    uint32_t nlb = uint32_t(env.rng.range(0, 15));
    uint8_t opcode = env.rng.chance(0.5) ? op::kRead : op::kWrite;
    cids.push_back(env.post_rw(sqid, opcode, 1, any_slba(env, 1, nlb), nlb, 0).cid);
  }
  env.driver->ring(sqid);
  for (uint16_t cid : cids)
    if (!env.wait_cqe(sqid, cid, 200000)) return false;
  return env.wait_idle(200000);
}

static bool test_doorbell_events(Env& env, const Args&) {
  if (!start_queues(env, 2, 16, 16)) return false;
  HostDriver& driver = *env.driver;
  uint16_t missing = uint16_t(std::min(env.build.io_queues, 5));
  if (!doorbell_traffic(env, 1)) return false;

  // No such queue
  size_t from = env.fw->events.size();
  env.bar_write32(driver.sq_doorbell_addr(missing), 3);
  doorbell_event(env, from, 1, false, missing, 3, "SQ tail of a queue not created");
  from = env.fw->events.size();
  env.bar_write32(driver.cq_doorbell_addr(missing), 2);
  doorbell_event(env, from, 2, false, missing, 2, "CQ head of a queue not created");
  if (!doorbell_traffic(env, 1)) return false;

  // SQ tail at or past the size
  for (uint32_t value : {16u, 17u, 0xffffu}) {
    from = env.fw->events.size();
    env.bar_write32(driver.sq_doorbell_addr(1), value);
    doorbell_event(env, from, 1, true, 1, value, "SQ tail at or past the queue size");
    if (!doorbell_traffic(env, 1)) return false;
  }

  // CQ head at or past the size, and outside the posted entries
  if (!env.wait_idle(200000)) return false;
  HostDriver::Cq& cq = driver.cqs[2];
  if (!doorbell_traffic(env, 2)) return false;
  for (int round = 0; round < 4; ++round) {
    // Every posted entry has been released, so only the current head is valid.
    const uint32_t values[4] = {16, 40, (cq.head + 1) % 16, (cq.head + 15) % 16};
    uint32_t value = values[round];
    from = env.fw->events.size();
    env.bar_write32(driver.cq_doorbell_addr(2), value);
    doorbell_event(env, from, 2, true, 2, value, "CQ head outside the posted entries");
    if (!doorbell_traffic(env, 2)) return false;
  }

  // A tail that passes the head derails the queue if the design takes it, so these cases run last.
  // SQ tail that would pass the head. The FTL holds four fetched commands, so the head of the last CQE lags the
  // fetch head. The host holds ARREADY low over four more entries, which stay submitted and unfetched. Bus master
  // enable low would do it as well, but a fetch ready to show under it is a fatal error of the function.
  // A tail equal to the head is also the queue filled completely.
  for (int round = 0; round < 2; ++round) {
    if (!env.wait_idle(200000)) return false;
    HostDriver::Sq& sq = driver.sqs[1];
    if (env.ref->sqs[1].reported_head != sq.tail)
      TB_ERROR("SQ 1 head %u after every command completed, tail %u", env.ref->sqs[1].reported_head, sq.tail);
    env.ftl->hold_completions = true;
    std::vector<uint16_t> cids;
    for (int i = 0; i < 4; ++i) cids.push_back(flush_on(env, 1).cid);
    driver.ring(1);
    if (!env.run_until([&] { return env.ftl->held() == 4; }, 100000, "the FTL to hold four commands")) return false;
    if (!env.run_until([&] { return env.mem->reads_outstanding() == 0; }, 10000, "host reads to finish"))
      return false;
    uint32_t head = env.ref->sq_fetch_head(1);
    if (head != sq.tail) TB_ERROR("SQ 1 fetch head %u with every entry fetched, tail %u", head, sq.tail);

    double ar_ready = env.mem->config.ar_ready;
    env.mem->config.ar_ready = 0;
    env.run(4);
    for (int i = 0; i < 4; ++i) cids.push_back(flush_on(env, 1).cid);
    driver.ring(1);
    env.bar_quiet();
    env.run(200);
    if (env.ref->sq_fetch_head(1) != head) TB_ERROR("SQ 1 entries fetched with ARREADY low");
    uint32_t back = round == 0 ? (sq.tail + sq.size - 2) % sq.size : head;
    from = env.fw->events.size();
    env.bar_write32(driver.sq_doorbell_addr(1), back);
    doorbell_event(env, from, 1, true, 1, back,
                   round == 0 ? "SQ tail moved backwards over unfetched entries" : "SQ tail equal to the head");

    env.mem->config.ar_ready = ar_ready;
    env.ftl->hold_completions = false;
    for (uint16_t cid : cids)
      if (!env.wait_cqe(1, cid, 200000)) return false;
    if (!doorbell_traffic(env, 1)) return false;
  }

  // A tail size - 1 entries past the head is valid
  {
    if (!env.wait_idle(200000)) return false;
    env.ftl->hold_completions = true;
    HostDriver::Sq& sq = driver.sqs[1];
    std::vector<uint16_t> cids;
    for (uint32_t i = 0; i + 1 < sq.size; ++i) cids.push_back(flush_on(env, 1).cid);
    driver.ring(1);
    env.bar_quiet();
    from = env.fw->events.size();
    env.run(400);
    if (env.fw->events.size() != from) TB_ERROR("a tail of size - 1 entries past the head raised an event");
    env.ftl->hold_completions = false;
    for (uint16_t cid : cids)
      if (!env.wait_cqe(1, cid, 200000)) return false;
    if (!doorbell_traffic(env, 1)) return false;
  }
  return settle(env);
}

// BAR0 AND MSI-X FUNCTION STATE
static uint64_t bar_read64(Env& env, uint32_t addr) {
  uint64_t value = 0;
  bool got = false;
  env.bar->read64(addr, [&](uint64_t data, uint32_t, uint64_t) {
    value = data;
    got = true;
  });
  env.run_until([&] { return got; }, 10000, "BAR0 read");
  return value;
}

static void expect_bar(Env& env, uint32_t addr, uint32_t expected, const char* what) {
  uint32_t value = env.bar_read32(addr);
  if (value != expected) TB_ERROR("BAR0 0x%04x (%s) reads 0x%08x, expected 0x%08x", addr, what, value, expected);
}

// Waits for one more firmware event of the code and returns whether it came.
static bool expect_event(Env& env, size_t from, uint32_t code, const char* what) {
  env.run_until([&] { return env.fw->events.size() > from; }, 4000, what);
  for (size_t i = from; i < env.fw->events.size(); ++i)
    if (env.fw->events[i].code == code) return true;
  TB_ERROR("no event %u for %s", code, what);
  return false;
}

static bool test_bar_access(Env& env, const Args&) {
  env.reset();
  BarMaster& bar = *env.bar;

  // Bursts while disabled. WRAP runs on like INCR, so the second beat lands on ACQ.
  const uint64_t asq = 0x0000'0012'3456'7abcull, acq = 0x0000'0034'5678'9defull;
  for (uint32_t burst : {1u, 2u}) {
    bool done = false;
    bar.write_burst(bar::kAsq, {asq + burst, acq + burst}, burst, [&](uint32_t resp) {
      done = true;
      if (resp != 0) TB_ERROR("burst write answered with BRESP %u", resp);
    });
    env.run_until([&] { return done; }, 10000, "BAR0 burst write");
    uint64_t got_asq = bar_read64(env, bar::kAsq), got_acq = bar_read64(env, bar::kAcq);
    if (got_asq != ((asq + burst) & ~0xfffull) || got_acq != ((acq + burst) & ~0xfffull))
      TB_ERROR("burst %u wrote ASQ 0x%llx and ACQ 0x%llx", burst, (unsigned long long)got_asq,
               (unsigned long long)got_acq);
  }
  env.bar_write32(bar::kAsq, 0x1000);
  env.bar_write32(bar::kAsq + 4, 0x2);
  if (bar_read64(env, bar::kAsq) != 0x2'0000'1000ull) TB_ERROR("ASQ written as two halves reads back wrong");
  if (env.bar_read32(0x20) != 0) TB_ERROR("WRAP burst reached offset 0x20");

  // Register map
  if (!env.enable()) return false;
  uint64_t cap = bar_read64(env, bar::kCap);
  uint64_t halves = uint64_t(env.bar_read32(bar::kCap)) | uint64_t(env.bar_read32(bar::kCap + 4)) << 32;
  if (cap != halves) TB_ERROR("CAP reads 0x%llx as 64 bits and 0x%llx as halves", (unsigned long long)cap,
                              (unsigned long long)halves);
  struct Field {
    int low, bits;
    uint64_t value;
    const char* name;
  };
  const Field fields[] = {{0, 16, 4095, "MQES"},  {16, 1, 1, "CQR"}, {17, 2, 1, "AMS"},
                          {24, 8, env.fw->config.cap_to, "TO"}, {32, 4, env.fw->config.dstrd, "DSTRD"},
                          {36, 1, 0, "NSSRS"}, {37, 1, 1, "CSS NVM"}, {45, 1, 0, "BPS"},
                          {48, 4, 0, "MPSMIN"}, {52, 4, 0, "MPSMAX"}};
  for (const Field& field : fields) {
    uint64_t value = (cap >> field.low) & ((1ull << field.bits) - 1);
    if (value != field.value)
      TB_ERROR("CAP.%s is %llu, expected %llu", field.name, (unsigned long long)value,
               (unsigned long long)field.value);
  }
  expect_bar(env, bar::kVs, 0x0001'0400, "VS");

  // A read burst gives the same words as single reads
  std::vector<uint64_t> words;
  bar.read_burst(0, 4, 1, [&](const std::vector<uint64_t>& beats, uint32_t resp) {
    words = beats;
    if (resp != 0) TB_ERROR("burst read answered with RRESP %u", resp);
  });
  env.run_until([&] { return words.size() == 4; }, 10000, "BAR0 burst read");
  for (uint32_t i = 0; i < words.size(); ++i)
    if (words[i] != bar_read64(env, 8 * i)) TB_ERROR("burst read beat %u differs from a single read", i);

  // INTMS and INTMC hold one mask with no effect
  env.bar_write32(bar::kIntms, 0x5);
  expect_bar(env, bar::kIntms, 0x5, "INTMS after setting bits 0 and 2");
  expect_bar(env, bar::kIntmc, 0x5, "INTMC after setting bits 0 and 2");
  env.bar_write32(bar::kIntmc, 0x1);
  expect_bar(env, bar::kIntms, 0x4, "INTMS after clearing bit 0");
  env.bar_write32(bar::kIntmc, 0x4);
  expect_bar(env, bar::kIntmc, 0x0, "INTMC after clearing bit 2");

  // Unmapped offsets read zero and ignore writes, and doorbells read zero
  for (uint32_t addr : {0x18u, 0x20u, 0x38u, 0x3cu, 0xe00u, 0x5000u, 0x6800u, 0x7ffcu}) {
    env.bar_write32(addr, 0xffff'ffff);
    expect_bar(env, addr, 0, "unmapped");
  }
  expect_bar(env, bar::kDoorbell, 0, "SQ 0 tail doorbell");
  expect_bar(env, bar::kDoorbell + 4, 0, "CQ 0 head doorbell");

  // Admin queue registers are read-only while enabled
  uint32_t aqa = env.bar_read32(bar::kAqa);
  uint64_t admin_sq = bar_read64(env, bar::kAsq);
  env.bar_write32(bar::kAqa, aqa ^ 0x0001'0001);
  env.bar_write32(bar::kAsq, uint32_t(admin_sq) ^ 0x1000);
  expect_bar(env, bar::kAqa, aqa, "AQA written while enabled");
  if (bar_read64(env, bar::kAsq) != admin_sq) TB_ERROR("ASQ changed by a write while enabled");

  // CC keeps its AMS when the write names an unsupported one
  uint32_t cc = env.bar_read32(bar::kCc);
  env.bar_write32(bar::kCc, (cc & ~(7u << 11)) | (2u << 11));
  expect_bar(env, bar::kCc, cc, "CC after a write with AMS 010b");

  // A write of part of a dword is ignored and reported
  size_t from = env.fw->events.size();
  bool done = false;
  bar.write_strobed(bar::kIntms, 0xff'0000'0000ull, 0x10, [&](uint32_t resp) {
    done = true;
    if (resp != 0) TB_ERROR("one-byte write answered with BRESP %u", resp);
  });
  env.run_until([&] { return done; }, 10000, "strobed write");
  expect_event(env, from, 7, "one byte of INTMS written");
  expect_bar(env, bar::kIntms, 0, "INTMS after a one-byte write");

  // MSI-X table entries over BAR0. Vectors 3 and up are not used by this test.
  uint32_t vector = 3, entry = bar::kMsixTable + 16 * vector;
  expect_bar(env, entry + 12, 1, "vector control after reset");
  env.bar_write32(entry, 0xfee0'1234);
  env.bar_write32(entry + 4, 0x56);
  env.bar_write32(entry + 8, 0xbeef);
  if (bar_read64(env, entry) != 0x56'fee0'1234ull) TB_ERROR("MSI-X vector 3 address reads back wrong");
  expect_bar(env, entry + 8, 0xbeef, "MSI-X vector 3 data");
  from = env.fw->events.size();
  done = false;
  bar.write_strobed(entry + 8, 0x1111, 0x03, [&](uint32_t) { done = true; });
  env.run_until([&] { return done; }, 10000, "strobed write");
  expect_event(env, from, 7, "two bytes of an MSI-X data word written");
  expect_bar(env, entry + 8, 0xbeef, "MSI-X vector 3 data after a two-byte write");
  expect_bar(env, bar::kMsixPba, 0, "PBA");

  env.run(200);
  return env.wait_idle(100000);
}

// Fires while the function mask is set or MSI-X is disabled only set PBA bits. Clearing the mask or enabling
// MSI-X sends one message per pending vector, lowest first, except for a vector masked on its own.
static bool test_msix_function(Env& env, const Args&) {
  if (!start_queues(env, 2, 16, 16)) return false;
  std::vector<int> order;
  env.on_msix = [&](int vector, uint64_t) { order.push_back(vector); };
  // The message of the last Create is let out first, so only vectors 1 and 2 pend below.
  env.run(500);

  for (int round = 0; round < 3; ++round) {
    bool function_mask = round != 1;
    if (function_mask) env.pf().set_function_mask(true);
    else env.pf().set_msix_enable(false);
    env.ref->set_function_mask(true, env.cycle);
    if (round == 2) env.driver->mask_vector(2, true);
    env.bar_quiet();
    env.run(100);
    order.clear();
    for (uint16_t q : {2, 1}) {
      for (int i = 0; i < 3; ++i) env.post_rw(q, op::kRead, 1, any_slba(env, 1, 7), 7, 0);
      env.driver->ring(q);
    }
    if (!env.wait_idle(400000)) return false;
    env.run(200);
    if (!order.empty()) TB_ERROR("round %d: %zu messages while MSI-X was held", round, order.size());
    uint32_t pba = env.bar_read32(bar::kMsixPba);
    if ((pba & 0x6) != 0x6) TB_ERROR("round %d: PBA 0x%x with vectors 1 and 2 pending", round, pba);
    if (!env.check_interrupts()) return false;

    if (function_mask) env.pf().set_function_mask(false);
    else env.pf().set_msix_enable(true);
    env.ref->set_function_mask(false, env.cycle);
    env.run(600);
    std::vector<int> expected = round == 2 ? std::vector<int>{1} : std::vector<int>{1, 2};
    if (order != expected) {
      std::string seen;
      for (int v : order) seen += " " + std::to_string(v);
      TB_ERROR("round %d: messages on vectors%s after the release, expected %s", round, seen.c_str(),
               round == 2 ? "1" : "1 then 2");
    }
    if (round == 2) {
      env.driver->mask_vector(2, false);
      env.bar_quiet();
      env.run(600);
      if (order.size() != 2 || order.back() != 2) TB_ERROR("vector 2 sent no message on its unmask");
    }
    if (!env.check_interrupts()) return false;
  }
  env.on_msix = nullptr;
  return settle(env);
}

// Events that find the 8-entry queue full are counted in FW_EVENT_LOST, and the first eight are kept in order. The
// client build merges every one of these into the first instead, since they share function and code.
static bool test_event_lost(Env& env, const Args&) {
  if (!start_queues(env, 1, 16, 16)) return false;
  env.fw->hold_events = true;
  env.run(100);
  size_t from = env.fw->events.size();
  uint16_t missing = uint16_t(std::min(env.build.io_queues, 5));
  for (uint32_t value = 1; value <= 11; ++value) env.bar_write32(env.driver->sq_doorbell_addr(missing), value);
  env.bar_quiet();
  env.run(200);
  if (env.fw->events.size() != from) TB_ERROR("events taken while firmware held them");
  uint32_t lost = fw_read32(env, fwreg::kEventLost);
  if (env.functions() > 1) {
    if (lost != 0) TB_ERROR("FW_EVENT_LOST 0x%x after 11 events of one function and code", lost);
    env.fw->hold_events = false;
    env.run_until([&] { return env.fw->events.size() > from; }, 20000, "the merged event");
    env.run(500);
    if (env.fw->events.size() != from + 1) TB_ERROR("%zu events read back, 1 expected", env.fw->events.size() - from);
    const FwEvent& event = env.fw->events[from];
    if (event.fn != 0 || event.code != 1 || event.qid != missing || event.info != 1 || event.count != 10)
      TB_ERROR("merged event: function %u code %u queue %u information %u count %u, expected 0 1 %u 1 10", event.fn,
               event.code, event.qid, event.info, event.count, missing);
    if (!doorbell_traffic(env, 1)) return false;
    return settle(env);
  }
  if ((lost & 1) != 1) TB_ERROR("FW_EVENT_LOST 0x%x after 11 events into 8 entries", lost);
  lost = fw_read32(env, fwreg::kEventLost);
  if (lost != 0) TB_ERROR("FW_EVENT_LOST 0x%x after it was read", lost);
  env.fw->hold_events = false;
  env.run_until([&] { return env.fw->events.size() >= from + 8; }, 20000, "the queued events");
  env.run(500);
  if (env.fw->events.size() != from + 8) TB_ERROR("%zu events read back, 8 queued", env.fw->events.size() - from);
  for (size_t i = from; i < env.fw->events.size() && i < from + 8; ++i) {
    const FwEvent& event = env.fw->events[i];
    if (event.code != 1 || event.qid != missing || event.info != i - from + 1 || event.detail)
      TB_ERROR("event %zu: code %u queue %u information %u, expected code 1 queue %u information %zu", i - from,
               event.code, event.qid, event.info, missing, i - from + 1);
  }
  if (!doorbell_traffic(env, 1)) return false;
  return settle(env);
}

// SQ 1 tail and CQ 1 head in one 64-bit beat, DSTRD 0. Both must take effect in every round, or the 8-entry CQ
// fills and the commands stop.
static bool test_doorbell_pair(Env& env, const Args&) {
  if (!start_queues(env, 1, 16, 8)) return false;
  if (env.driver->dstrd != 0) {
    TB_ERROR("doorbell_pair needs DSTRD 0");
    return false;
  }
  env.driver->cqs[1].paired = true;
  size_t events = env.fw->events.size();
  for (int round = 0; round < 24; ++round) {
    std::vector<uint16_t> cids;
    int count = int(env.rng.range(1, 5));
    for (int i = 0; i < count; ++i) cids.push_back(env.post_rw(1, op::kRead, 1, any_slba(env, 1, 7), 7, 0).cid);
    env.driver->ring_pair(1);
    for (uint16_t cid : cids)
      if (!env.wait_cqe(1, cid, 200000)) return false;
  }
  env.driver->cqs[1].paired = false;
  env.driver->ring(1);
  if (env.fw->events.size() != events) TB_ERROR("%zu firmware events from paired doorbells", env.fw->events.size() - events);
  return settle(env);
}

static void fw_write32(Env& env, uint32_t addr, uint32_t value) {
  bool done = false;
  env.fw->lite.write(addr, value, [&](uint32_t, uint32_t) { done = true; });
  env.run_until([&] { return done; }, 10000, "firmware write");
}

// Firmware register map: reset values, fields written and read back, read-only and unmapped addresses, FW_CC
// following CC. The values firmware does not program at enable are put back before it.
static bool test_fw_access(Env& env, const Args&) {
  env.reset();
  bool hmb = env.build.hmb;
  struct Reg {
    uint32_t addr, mask, value;
    const char* name;
  };
  const Reg resets[] = {
      {fwreg::kStatus, 0x7f, 0, "FW_STATUS"},          {fwreg::kIrqEn, 0x4f, 0x4f, "FW_IRQ_EN"},
      {fwreg::kCc, ~0u, 0, "FW_CC"},                   {fwreg::kEvent, ~0u, 0, "FW_EVENT"},
      {fwreg::kEventLost, ~0u, 0, "FW_EVENT_LOST"},    {fwreg::kMbxHead, 0x8000'0003, 0, "MBX_HEAD"},
      {fwreg::kMbxDw0, ~0u, 0, "MBX_DW0"},             {fwreg::kCfgCap, 0x3ff, 0x14, "CFG_CAP"},
      {fwreg::kCfgMdts, 0xf, 0, "CFG_MDTS"},           {fwreg::kCfgArb, 0xffff'ff07, 0x7, "CFG_ARB"},
      {fwreg::kCfgCoal, 0xff'ff01, 0, "CFG_COAL"},     {fwreg::kCfgTick, 0xffff, 36000, "CFG_TICK"},
      {fwreg::kCfgSgl, 0xffff, 0x1100, "CFG_SGL"},     {fwreg::kCfgIvCd, ~0u, 0, "CFG_IV_CD 0"},
      {fwreg::kHmbCtrl, 3, 0, "HMB_CTRL"},             {fwreg::kHmbListLo, 0xffff'fff0, 0, "HMB_LIST_LO"},
      {fwreg::kHmbListHi, ~0u, 0, "HMB_LIST_HI"},      {fwreg::kHmbCount, 0xffff, 0, "HMB_COUNT"},
      {fwreg::kHmbPage, 0xf, 0, "HMB_PAGE"},           {fwreg::kNsBase + 48, ~0u, 0, "NS_SIZE_LO 3"},
      {fwreg::kNsBase + 52, 0xff, 0, "NS_SIZE_HI 3"},  {fwreg::kNsBase + 56, 0xf1, 0, "NS_FORMAT 3"},
  };
  for (const Reg& reg : resets) {
    uint32_t value = fw_read32(env, reg.addr) & reg.mask;
    if (value != reg.value) TB_ERROR("%s reads 0x%x after reset, expected 0x%x", reg.name, value, reg.value);
  }

  // Fields written and read back. The HMB registers exist on the client build only.
  const Reg patterns[] = {
      {fwreg::kMbxDw0, ~0u, 0xdead'beef, "MBX_DW0"},   {fwreg::kCfgMdts, 0xf, 0x5, "CFG_MDTS"},
      {fwreg::kCfgArb, 0xffff'ff07, 0x0302'0103, "CFG_ARB"}, {fwreg::kCfgCoal, 0xff'ff01, 0x12'3400, "CFG_COAL"},
      {fwreg::kCfgTick, 0xffff, 1234, "CFG_TICK"},     {fwreg::kCfgSgl, 0xffff, 0x1d17, "CFG_SGL"},
      {fwreg::kCfgIvCd, ~0u, 0x5a5a'5a5a, "CFG_IV_CD 0"}, {fwreg::kHmbListLo, 0xffff'fff0, 0x1234'5670, "HMB_LIST_LO"},
      {fwreg::kHmbListHi, ~0u, 0x9, "HMB_LIST_HI"},    {fwreg::kHmbCount, 0xffff, 0x1234, "HMB_COUNT"},
      {fwreg::kHmbPage, 0xf, 0x3, "HMB_PAGE"},         {fwreg::kNsBase + 48, ~0u, 0x1234'5678, "NS_SIZE_LO 3"},
      {fwreg::kNsBase + 52, 0xff, 0xab, "NS_SIZE_HI 3"}, {fwreg::kNsBase + 56, 0xf1, 0x31, "NS_FORMAT 3"},
  };
  // CFG_IV_CD holds a bit for each vector of the build only
  uint32_t vector_bits = env.build.vectors >= 32 ? ~0u : (1u << env.build.vectors) - 1;
  for (const Reg& reg : patterns) {
    fw_write32(env, reg.addr, reg.value);
    bool hmb_reg = reg.addr >= fwreg::kHmbCtrl && reg.addr < fwreg::kNsBase;
    uint32_t mask = reg.addr == fwreg::kCfgIvCd ? reg.mask & vector_bits : reg.mask;
    uint32_t expected = hmb_reg && !hmb ? 0 : reg.value & mask;
    uint32_t value = fw_read32(env, reg.addr) & mask;
    if (value != expected) TB_ERROR("%s reads 0x%x after writing 0x%x, expected 0x%x", reg.name, value, reg.value,
                                    expected);
  }

  // Read-only and unmapped addresses
  fw_write32(env, fwreg::kStatus, 0xff);
  fw_write32(env, fwreg::kCc, 0xffff'ffff);
  fw_write32(env, fwreg::kMbxHead, 0xffff'ffff);
  fw_write32(env, fwreg::kEventLost, 1);
  for (uint32_t addr : {fwreg::kStatus, fwreg::kCc, fwreg::kMbxHead, fwreg::kEventLost}) {
    // The slot field of an empty mailbox is not defined
    uint32_t mask = addr == fwreg::kStatus ? 0x7fu : addr == fwreg::kMbxHead ? 0x8000'0003u : ~0u;
    uint32_t value = fw_read32(env, addr) & mask;
    if (value != 0) TB_ERROR("read-only firmware register 0x%03x reads 0x%x after a write", addr, value);
  }
  for (uint32_t addr : {0x018u, 0x034u, 0x0fcu, 0x118u, 0x1a0u, 0x240u, 0xffcu}) {
    fw_write32(env, addr, 0xffff'ffff);
    uint32_t value = fw_read32(env, addr);
    if (value != 0) TB_ERROR("unmapped firmware address 0x%03x reads 0x%x", addr, value);
  }

  // FW_CC follows every CC write
  uint32_t cc = (6u << 16) | (4u << 20);
  env.bar_write32(bar::kCc, cc);
  uint32_t fw_cc = fw_read32(env, fwreg::kCc);
  if (fw_cc != cc) TB_ERROR("FW_CC reads 0x%x after CC 0x%x", fw_cc, cc);

  // Back to the values firmware relies on, then traffic
  fw_write32(env, fwreg::kMbxDw0, 0);
  fw_write32(env, fwreg::kCfgCoal, 0);
  fw_write32(env, fwreg::kCfgTick, 36000);
  fw_write32(env, fwreg::kCfgIvCd, 0);
  fw_write32(env, fwreg::kCfgSgl, 0x1100);
  for (uint32_t addr : {fwreg::kHmbListLo, fwreg::kHmbListHi, fwreg::kHmbCount, fwreg::kHmbPage}) fw_write32(env, addr, 0);
  fw_write32(env, fwreg::kNsBase + 48, 0);
  fw_write32(env, fwreg::kNsBase + 52, 0);
  fw_write32(env, fwreg::kNsBase + 56, 0);
  if (!env.enable()) return false;
  for (int q = 1; q <= 2; ++q)
    if (!env.create_cq(uint16_t(q), 16, uint32_t(q)) || !env.create_sq(uint16_t(q), 16, uint16_t(q))) return false;
  if (!doorbell_traffic(env, 1) || !doorbell_traffic(env, 2)) return false;
  return settle(env);
}

// HMB_CTRL rules: list registers ignore writes while the HMB is enabled or busy, and an enable written while a
// disable waits for an open access takes effect only after the disable, with the cache emptied.
static bool test_hmb_control(Env& env, const Args&) {
  if (!need_sgl(env)) return false;
  if (!start_queues(env, 1, 32, 32)) return false;
  HmbList list = hmb_build(env, 4, 0);
  HmbTraffic hmb(env, list);
  uint64_t descriptor_reads = 0, data_reads = 0;
  env.on_host_ar = [&](const AxiAx& ax, uint64_t) {
    if (ax.id == 52 || ax.id == 53) descriptor_reads++;
    if (ax.id < 32) data_reads++;
  };
  if (!hmb_switch(env, true, &list)) return false;
  uint32_t list_lo = uint32_t(list.list) & ~0xfu;

  // Enabled: list registers keep their values
  fw_write32(env, fwreg::kHmbListLo, list_lo ^ 0x1000);
  fw_write32(env, fwreg::kHmbCount, 9);
  if (fw_read32(env, fwreg::kHmbListLo) != list_lo || fw_read32(env, fwreg::kHmbCount) != 4)
    TB_ERROR("HMB list registers changed by writes while enabled");

  // Descriptor 0 cached, then an access to it that stays open across the disable
  hmb.issue(0, 0, 512, false);
  if (!env.run_until([&] { return hmb.open() == 0; }, 50000, "the first HMB access")) return false;
  uint64_t reads_before = data_reads;
  hmb.issue(0, 0, uint32_t(list.sizes[0]), false);
  if (!env.run_until([&] { return data_reads > reads_before; }, 20000, "the data read of the open access"))
    return false;
  fw_write32(env, fwreg::kHmbCtrl, 0);
  uint32_t control = fw_read32(env, fwreg::kHmbCtrl);
  if (!hmb.open()) TB_ERROR("the HMB access ended before HMB_CTRL was read, so the disable did not wait for it");
  else if (control != 2) TB_ERROR("HMB_CTRL 0x%x with a disable waiting for an access, expected 0x2", control);
  fw_write32(env, fwreg::kHmbListLo, list_lo ^ 0x1000);
  fw_write32(env, fwreg::kHmbCtrl, 1);
  while (hmb.open()) {
    control = fw_read32(env, fwreg::kHmbCtrl);
    if (hmb.open() && !(control & 2)) {
      TB_ERROR("HMB_CTRL 0x%x with the access still open, expected bit 1 set", control);
      break;
    }
  }
  if (!env.run_until([&] { return (fw_read32(env, fwreg::kHmbCtrl) & 2) == 0; }, 20000,
                     "HMB_CTRL[1] to clear after the access"))
    return false;
  control = fw_read32(env, fwreg::kHmbCtrl);
  if (control != 1) TB_ERROR("HMB_CTRL 0x%x after the disable took effect, expected the enable applied (0x1)", control);
  if (fw_read32(env, fwreg::kHmbListLo) != list_lo) TB_ERROR("HMB_LIST_LO changed by a write while busy");

  // The disable emptied the cache, so the next access reads its descriptor again
  uint64_t descriptors_before = descriptor_reads;
  hmb.issue(0, 0, 512, true);
  if (!env.run_until([&] { return hmb.open() == 0; }, 50000, "the access after the enable")) return false;
  if (descriptor_reads == descriptors_before) TB_ERROR("no descriptor read after the cache was emptied");

  // Disabled and idle: a new list may be written
  if (!hmb_switch(env, false, nullptr)) return false;
  fw_write32(env, fwreg::kHmbCount, 3);
  if (fw_read32(env, fwreg::kHmbCount) != 3) TB_ERROR("HMB_COUNT ignored a write while disabled and idle");
  env.on_host_ar = nullptr;
  return settle(env);
}

// SLVERR on a CQE write and on an MSI-X write: CSTS.CFS and firmware events 4 and 5, and traffic goes on.
static bool test_write_errors(Env& env, const Args&) {
  if (!start_queues(env, 1, 16, 16)) return false;
  env.run(500);
  const HostDriver::Cq& cq = env.driver->cqs[1];
  uint64_t cq_base = cq.base, cq_bytes = 16ull * cq.size;
  uint64_t beat = uint64_t(env.build.beat_bytes);
  uint64_t message = env.ref->vectors[1].address;
  int fail = 0;  // 1 fails the next CQE write of CQ 1, 2 the next message of vector 1
  auto base_hook = env.mem->write_resp_hook;
  env.mem->write_resp_hook = [&, base_hook](const AxiAx& ax, uint64_t burst) -> uint32_t {
    bool cqe = (1ull << ax.size) == beat && ax.len == 0 && ax.addr + beat > cq_base &&
               ax.addr < cq_base + cq_bytes;
    bool msix = ax.size == 2 && (ax.addr & ~(beat - 1)) == (message & ~(beat - 1));
    if ((fail == 1 && cqe) || (fail == 2 && msix)) {
      fail = 0;
      return 2;
    }
    return base_hook ? base_hook(ax, burst) : 0;
  };
  for (int round = 1; round <= 2; ++round) {
    const char* what = round == 1 ? "a CQE write answered SLVERR" : "an MSI-X write answered SLVERR";
    size_t from = env.fw->events.size();
    fail = round;
    if (!doorbell_traffic(env, 1)) return false;
    env.run(500);
    if (fail) TB_ERROR("no write was failed for %s", what);
    expect_event(env, from, round == 1 ? 4 : 5, what);
    uint32_t csts = env.bar_read32(bar::kCsts);
    if (!(csts & 2)) TB_ERROR("CSTS 0x%x after %s, expected CFS set", csts, what);
  }
  env.mem->write_resp_hook = base_hook;
  if (!doorbell_traffic(env, 1)) return false;
  return settle(env);
}

// fw_irq_o is the OR of the FW_STATUS bits that FW_IRQ_EN enables, shown here with pending events.
static bool test_fw_irq(Env& env, const Args&) {
  if (!start_queues(env, 1, 16, 16)) return false;
  env.fw->hold_events = true;
  fw_write32(env, fwreg::kIrqEn, 0);
  size_t from = env.fw->events.size();
  uint16_t missing = uint16_t(std::min(env.build.io_queues, 5));
  env.bar_write32(env.driver->sq_doorbell_addr(missing), 1);
  env.bar_write32(env.driver->sq_doorbell_addr(missing), 2);
  env.run(200);
  uint32_t status = fw_read32(env, fwreg::kStatus);
  if (!(status & 1)) TB_ERROR("FW_STATUS 0x%x with two events queued, expected bit 0", status);
  struct Step {
    uint32_t enable;
    bool irq;
  };
  for (const Step& step : {Step{0x00, false}, Step{0x01, true}, Step{0x4e, false}, Step{0x41, true}}) {
    fw_write32(env, fwreg::kIrqEn, step.enable);
    env.run(20);
    if (env.pins.fw_irq != step.irq)
      TB_ERROR("fw_irq_o %d with FW_IRQ_EN 0x%02x and events pending, expected %d", int(env.pins.fw_irq), step.enable,
               int(step.irq));
  }
  // Popping both events drops the request while bit 0 alone is enabled
  fw_write32(env, fwreg::kIrqEn, 0x01);
  fw_read32(env, fwreg::kEvent);
  fw_read32(env, fwreg::kEvent);
  env.run(20);
  if (env.pins.fw_irq) TB_ERROR("fw_irq_o high with the event queue empty and only bit 0 enabled");
  if (fw_read32(env, fwreg::kStatus) & 1) TB_ERROR("FW_STATUS[0] set with the event queue empty");
  if (env.fw->events.size() != from) TB_ERROR("firmware model read events while they were held");
  fw_write32(env, fwreg::kIrqEn, 0x4f);
  env.fw->hold_events = false;
  if (!doorbell_traffic(env, 1)) return false;
  return settle(env);
}

const std::vector<TestEntry>& feature_tests() {
  static const std::vector<TestEntry> list = {
      {"sgl_shapes", test_sgl_shapes, 6'000'000},
      {"sgl_errors", test_sgl_errors, 6'000'000},
      {"sgl_fault_codes", test_sgl_fault_codes, 1'000'000},
      {"sgl_bucket_last", test_sgl_bucket_last, 2'000'000},
      {"sgl_psdt", test_sgl_psdt, 1'000'000},
      {"sgl_walk_order", test_sgl_walk_order, 3'000'000},
      {"prp_chain_corner", test_prp_chain_corner, 4'000'000},
      {"perf_sgl", test_perf_sgl, 400'000'000},
      {"hmb", test_hmb, 6'000'000},
      {"hmb_errors", test_hmb_errors, 2'000'000},
      {"arb_wrr", test_arb_wrr, 6'000'000},
      {"arb_burst", test_arb_burst, 4'000'000},
      {"arb_rr", test_arb_rr, 4'000'000},
      {"coal_threshold", test_coal_threshold, 2'000'000},
      {"coal_time", test_coal_time, 2'000'000},
      {"coal_both", test_coal_both, 2'000'000},
      {"coal_cd", test_coal_cd, 2'000'000},
      {"coal_admin", test_coal_admin, 2'000'000},
      {"coal_shutdown", test_coal_shutdown, 2'000'000},
      {"coal_drain", test_coal_drain, 2'000'000},
      {"coal_masked_fill", test_coal_masked_fill, 2'000'000},
      {"doorbell_events", test_doorbell_events, 3'000'000},
      {"bar_access", test_bar_access, 1'000'000},
      {"msix_function", test_msix_function, 3'000'000},
      {"event_lost", test_event_lost, 1'000'000},
      {"doorbell_pair", test_doorbell_pair, 2'000'000},
      {"fw_access", test_fw_access, 1'000'000},
      {"hmb_control", test_hmb_control, 1'000'000},
      {"write_errors", test_write_errors, 1'000'000},
      {"fw_irq", test_fw_irq, 1'000'000},
      {"doorbell_storm", test_doorbell_storm, 3'000'000},
      {"doorbell_storm_tails", test_doorbell_storm_tails, 2'000'000},
      {"xfer_unowned", test_xfer_unowned, 3'000'000},
  };
  return list;
}

}  // namespace sx
