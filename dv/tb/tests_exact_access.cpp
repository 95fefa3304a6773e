#include <algorithm>
#include <cinttypes>
#include <deque>
#include <set>

#include "tests.h"

namespace sx {

namespace {

// DATA READ SHAPES
// Checks every data read at the host port against the burst rule: a burst of
// full-width beats ending on a beat boundary, or one narrow beat aligned to
// its size. Every byte it asks for must lie in one data region of the test
// and in the data of a command live when the read is taken, and every byte of
// each region must be asked for at least once. Regions of earlier commands
// can overlap later ones where pages are reused, so a read may fall in any of
// them.
struct ReadWatch {
  struct Region {
    HostSeg seg;
    std::vector<bool> asked;
  };
  std::vector<Region> regions;
  uint64_t reads = 0, narrow = 0, unaligned = 0, outside = 0;
  std::set<uint64_t> starts;  // ARADDR of every data read

  void expect(const RefModel::Command& cmd) {
    for (const HostSeg& seg : cmd.pred.map) regions.push_back(Region{seg, std::vector<bool>(seg.length, false)});
  }

  // Bytes of [addr, end) outside the data of every live command, and the first of them
  static uint64_t not_live(const Env& env, uint64_t addr, uint64_t end, uint64_t& first) {
    std::vector<std::pair<uint64_t, uint64_t>> covered;
    for (auto& kv : env.ref->commands)
      for (const HostSeg& seg : kv.second.pred.map)
        if (seg.addr < end && addr < seg.addr + seg.length)
          covered.push_back({std::max(addr, seg.addr), std::min(end, seg.addr + seg.length)});
    std::sort(covered.begin(), covered.end());
    uint64_t count = 0, next = addr;
    for (auto& range : covered) {
      if (range.first > next) {
        if (!count) first = next;
        count += range.first - next;
      }
      next = std::max(next, range.second);
    }
    if (next < end) {
      if (!count) first = next;
      count += end - next;
    }
    return count;
  }

  void observe(const Env& env, const AxiAx& ax) {
    if (!is_data_id(ax.id)) return;
    reads++;
    starts.insert(ax.addr);
    uint64_t bus = uint64_t(env.build.beat_bytes);
    uint64_t size = 1ull << ax.size;
    if (size == bus) {
      if (ax.addr % bus) unaligned++;
    } else if (ax.len != 0 || size > bus || ax.addr % size) {
      TB_ERROR("data read id %u at 0x%" PRIx64 " len %u size %u is neither full-width beats nor one aligned narrow beat",
               ax.id, ax.addr, ax.len, ax.size);
      return;
    } else {
      narrow++;
    }
    uint64_t end = (ax.addr & ~(size - 1)) + uint64_t(ax.len + 1) * size;
    uint64_t first = 0;
    uint64_t count = not_live(env, ax.addr, end, first);
    if (count && outside++ < 4)
      TB_ERROR("data read id %u at 0x%" PRIx64 " len %u size %u asks for %" PRIu64 " bytes outside the data of the "
               "commands live (first 0x%" PRIx64 ")",
               ax.id, ax.addr, ax.len, ax.size, count, first);
    const Region* past = nullptr;
    bool found = false;
    for (Region& region : regions) {
      const HostSeg& seg = region.seg;
      if (ax.addr < seg.addr || ax.addr >= seg.addr + seg.length) continue;
      if (end > seg.addr + seg.length) {
        past = &region;
        continue;
      }
      found = true;
      for (uint64_t a = ax.addr; a < end; ++a) region.asked[a - seg.addr] = true;
    }
    if (found) return;
    if (past)
      TB_ERROR("data read id %u at 0x%" PRIx64 " len %u size %u asks for bytes up to 0x%" PRIx64
               ", past its region 0x%" PRIx64 " to 0x%" PRIx64,
               ax.id, ax.addr, ax.len, ax.size, end - 1, past->seg.addr, past->seg.addr + past->seg.length - 1);
    else
      TB_ERROR("data read id %u at 0x%" PRIx64 " len %u size %u starts outside every data region", ax.id, ax.addr,
               ax.len, ax.size);
  }

  bool complete() const {
    bool good = true;
    for (const Region& region : regions)
      for (uint64_t i = 0; i < region.seg.length; ++i)
        if (!region.asked[i]) {
          TB_ERROR("byte 0x%" PRIx64 " of the region at 0x%" PRIx64 " was never read", region.seg.addr + i,
                   region.seg.addr);
          good = false;
          break;
        }
    return good;
  }

  void summary(const char* name) const {
    TB_INFO("%s: %" PRIu64 " data reads, %" PRIu64 " unaligned bursts, %" PRIu64 " narrow, %" PRIu64
            " outside the live data",
            name, reads, unaligned, narrow, outside);
  }
};

bool run_write(Env& env, RefModel::Command& cmd, ReadWatch& watch) {
  watch.expect(cmd);
  uint16_t cid = cmd.cid;
  env.driver->ring(1);
  return env.wait_cqe(1, cid, 200000);
}

}  // namespace

// PRP WRITE AT PAGE + 0x874
// NVMe writes of 1 to 8 LBAs whose PRP1 sits 0x874 into its page, so the first
// data read starts 4 bytes into a bus beat on both builds. First one at a
// time, then in rounds of eight in flight, at 0x874 and then at random dword
// offsets. A data read must start at each PRP1.
static bool test_exact_prp_offset(Env& env, const Args&) {
  if (!start(env, 1, 16)) return false;
  ReadWatch watch;
  std::vector<uint64_t> prp1s;
  env.on_host_ar = [&](const AxiAx& ax, uint64_t) { watch.observe(env, ax); };
  for (uint32_t nlb = 0; nlb < 8; ++nlb) {
    RefModel::Command& cmd = env.post_rw(1, op::kWrite, 1, 64 * nlb, nlb, 0x874);
    prp1s.push_back(cmd.sqe.prp1());
    if (prp1s.back() % kPage != 0x874) TB_ERROR("PRP1 0x%" PRIx64 " is not at page + 0x874", prp1s.back());
    if (!run_write(env, cmd, watch)) return false;
  }

  for (int round = 0; round < 4; ++round) {
    for (uint32_t nlb = 0; nlb < 8; ++nlb) {
      uint64_t slba = env.rng.range(0, env.ref->cfg.ns[0].nsze - 8);
      uint32_t offset = round == 0 ? 0x874 : uint32_t(env.rng.range(1, 1023)) * 4;
      RefModel::Command& cmd = env.post_rw(1, op::kWrite, 1, slba, nlb, offset);
      watch.expect(cmd);
      prp1s.push_back(cmd.sqe.prp1());
    }
    env.driver->ring(1);
    if (!env.wait_idle(200000)) return false;
  }
  env.on_host_ar = nullptr;
  bool good = watch.complete();
  for (uint64_t prp1 : prp1s)
    if (!watch.starts.count(prp1)) TB_ERROR("no data read starts at PRP1 0x%" PRIx64, prp1);
  watch.summary("exact_prp_offset");
  if (watch.unaligned == 0) TB_ERROR("no data read started inside a beat");
  return settle(env) && good;
}

// SGL DATA BLOCKS WITH TAILS
// One data block that ends at page + 0xED8, 24 bytes into a client beat, then
// writes whose last segment holds byte-granular blocks at random addresses, so
// narrow reads of every size occur. The FTL first moves data in pieces of any
// byte length, one write at a time. Then, with its usual 512-byte pieces,
// eight writes of 1 to 8 LBAs in flight whose block ends at page + 0xED8, and
// writes of 1 to 16 LBAs cut into 2 to 6 blocks at random bytes, six at a time.
static bool test_exact_sgl_tail(Env& env, const Args&) {
  if (!env.build.sgl) {
    TB_ERROR("this test needs a build with SGL");
    return false;
  }
  if (!start(env, 1, 16)) return false;
  FtlConfig chunks = env.ftl->config;
  env.ftl->config.chunk_align = 1;
  env.ftl->config.chunk_min = 1;
  ReadWatch watch;
  env.on_host_ar = [&](const AxiAx& ax, uint64_t) { watch.observe(env, ax); };

  // Block of 8 LBAs from the previous page + 0xED8 to page + 0xED8
  uint64_t base = env.driver->alloc_pages(2);
  SglDescriptor block{base + 0xed8, 4096, sgl::kData, 0};
  for (uint32_t i = 0; i < block.length; ++i) env.mem->write8(block.addr + i, uint8_t(env.rng.next()));
  Sqe sqe = make_io(op::kWrite, env.driver->next_cid(1), 1, 0, 7, 0, 0);
  set_sgl(sqe, block);
  RefModel::Command& first = env.driver->post(1, sqe);
  first.pages = {base, base + kPage};
  if (!run_write(env, first, watch)) return false;

  // Blocks of 1 to 40 bytes and larger ones between them, 16 LBAs per write
  for (int round = 0; round < 6; ++round) {
    HostDriver::SglLayout layout;
    layout.sgl1.type = sgl::kLastSegment;
    std::vector<SglDescriptor> leaves;
    uint32_t left = 8192;
    while (left > 0) {
      uint32_t length = env.rng.chance(0.6) ? uint32_t(env.rng.range(1, 40)) : uint32_t(env.rng.range(41, 1500));
      length = std::min(length, left);
      leaves.push_back(SglDescriptor{0, length, sgl::kData, 0});
      left -= length;
    }
    layout.segments = {leaves};
    layout.byte_aligned = true;
    HostDriver::SglBuffer buffer = env.driver->make_sgl(layout);
    Sqe sgl_sqe = make_io(op::kWrite, env.driver->next_cid(1), 1, 100 + 16 * uint64_t(round), 15, 0, 0);
    set_sgl(sgl_sqe, buffer.sgl1);
    RefModel::Command& cmd = env.driver->post(1, sgl_sqe);
    cmd.pages = buffer.pages;
    if (!run_write(env, cmd, watch)) return false;
  }
  env.ftl->config.chunk_align = chunks.chunk_align;
  env.ftl->config.chunk_min = chunks.chunk_min;

  // Blocks of 1 to 8 LBAs ending at page + 0xED8, eight in flight
  uint64_t nsze = env.ref->cfg.ns[0].nsze;
  for (uint32_t nlb = 0; nlb < 8; ++nlb) {
    uint64_t length = uint64_t(nlb + 1) * 512;
    uint64_t pages = env.driver->alloc_pages(2);
    SglDescriptor tail_block{pages + kPage + 0xed8 - length, uint32_t(length), sgl::kData, 0};
    for (uint64_t i = 0; i < length; ++i) env.mem->write8(tail_block.addr + i, uint8_t(env.rng.next()));
    Sqe tail_sqe = make_io(op::kWrite, env.driver->next_cid(1), 1, env.rng.range(0, nsze - 8), nlb, 0, 0);
    set_sgl(tail_sqe, tail_block);
    RefModel::Command& cmd = env.driver->post(1, tail_sqe);
    cmd.pages = {pages, pages + kPage};
    watch.expect(cmd);
  }
  env.driver->ring(1);
  if (!env.wait_idle(200000)) return false;

  // Two to six blocks cut at random bytes, six writes in flight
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
    Sqe cut_sqe = make_io(op::kWrite, env.driver->next_cid(1), 1, env.rng.range(0, nsze - 16), nlb, 0, 0);
    set_sgl(cut_sqe, buffer.sgl1);
    RefModel::Command& cmd = env.driver->post(1, cut_sqe);
    cmd.pages = buffer.pages;
    watch.expect(cmd);
    if (command % 6 == 5) {
      env.driver->ring(1);
      if (!env.wait_idle(200000)) return false;
    }
  }
  env.on_host_ar = nullptr;
  bool good = watch.complete();
  watch.summary("exact_sgl_tail");
  if (watch.narrow == 0) TB_ERROR("no narrow data read was issued");
  return settle(env) && good;
}

// CQE ADDRESS
// Flushes completed one after the other, each CQE checked at the host port:
// AWADDR at CQ base + tail x 16, one beat of the bus width, strobes on exactly
// the entry's 16 bytes.
static bool test_exact_cqe_address(Env& env, const Args&) {
  if (!start(env, 1, 16)) return false;
  const HostDriver::Cq& cq = env.driver->cqs.at(1);
  uint64_t bus = uint64_t(env.build.beat_bytes);
  uint32_t bus_size = 0;
  while ((1ull << bus_size) < bus) bus_size++;
  uint64_t cqes = 0;
  uint64_t lanes_mask = bus >= 32 ? 0xffffffffull : (1ull << bus) - 1;
  // W beats may run ahead of their AW, so both sides queue in bus order
  std::deque<int64_t> aw_lanes;  // lane of a CQE, or -1 for other writes
  std::deque<uint64_t> last_strobes;
  env.on_cycle = [&] {
    const AxiPort& host = env.pins.host;
    if (host.aw_valid && host.aw_ready) {
      const AxiAx& aw = host.aw;
      bool in_ring = aw.addr >= (cq.base & ~(bus - 1)) && aw.addr < cq.base + 16ull * cq.size;
      aw_lanes.push_back(in_ring ? int64_t(aw.addr % bus) : -1);
      if (in_ring) {
        uint64_t want = cq.base + 16 * (cqes % cq.size);
        if (aw.addr != want || aw.len != 0 || aw.size != bus_size)
          TB_ERROR("CQE %" PRIu64 " written with AWADDR 0x%" PRIx64 " len %u size %u, expected 0x%" PRIx64
                   " len 0 size %u",
                   cqes, aw.addr, aw.len, aw.size, want, bus_size);
        cqes++;
      }
    }
    if (host.w_valid && host.w_ready && host.w.last) last_strobes.push_back(uint64_t(host.w.strb) & lanes_mask);
    while (!aw_lanes.empty() && !last_strobes.empty()) {
      int64_t lane = aw_lanes.front();
      uint64_t strobes = last_strobes.front();
      aw_lanes.pop_front();
      last_strobes.pop_front();
      uint64_t want = (0xffffull << (lane < 0 ? 0 : lane)) & lanes_mask;
      if (lane >= 0 && strobes != want)
        TB_ERROR("CQE write strobes 0x%08" PRIx64 ", expected 0x%08" PRIx64, strobes, want);
    }
  };
  for (int i = 0; i < 6; ++i) {
    uint16_t cid = env.driver->post(1, make_io(op::kFlush, env.driver->next_cid(1), 1, 0, 0, 0, 0)).cid;
    env.driver->ring(1);
    if (!env.wait_cqe(1, cid, 100000)) return false;
  }
  bool good = settle(env);
  env.on_cycle = nullptr;
  if (cqes != 6) TB_ERROR("saw %" PRIu64 " CQE writes for 6 flushes", cqes);
  return good;
}

const std::vector<TestEntry>& exact_access_tests() {
  static const std::vector<TestEntry> list = {
      {"exact_prp_offset", test_exact_prp_offset, 2'000'000},
      {"exact_sgl_tail", test_exact_sgl_tail, 3'000'000},
      {"exact_cqe_address", test_exact_cqe_address, 1'000'000},
  };
  return list;
}

}  // namespace sx
