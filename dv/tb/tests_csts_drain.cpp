#include <cinttypes>

#include "tests.h"

namespace sx {
namespace {

constexpr uint32_t kRdy = 1u << 0;
constexpr uint32_t kCfs = 1u << 1;

struct CstsRead {
  uint32_t value;
  uint64_t cycle;  // of the R beat
};

// CSTS AT THE END OF A DRAIN
// An SQE read answered with SLVERR sets CSTS.CFS. The host then clears CC.EN
// and keeps pipelined CSTS reads on BAR0, one taken in every cycle, until RDY
// has read 0 for a while. CFS must read 0 from the first read with RDY 0 on,
// and the reads on both sides of the fall must be in adjacent cycles, or the
// test did not see every cycle.
bool csts_drain_cfs(Env& env, const Args&) {
  if (!start(env, 1, 16)) return false;

  // SQE fetch error
  env.inject_read = Env::ReadFault::kSqe;
  RefModel::Command& lost = env.post_rw(1, op::kRead, 1, 0, 0, 0);
  uint16_t cid = lost.cid;
  env.driver->ring(1);
  if (!env.run_until([&] { return env.injected_sqe_addr != 0; }, 100000, "the SQE fetch")) return false;
  uint32_t before = 0;
  env.run_until(
      [&] {
        if (env.cycle % 16) return false;
        before = env.bar_read32(bar::kCsts);
        return (before & kCfs) != 0;
      },
      20000, "CSTS.CFS after the SQE read error");
  env.run(env.rng.range(0, 200));
  before = env.bar_read32(bar::kCsts);
  if ((before & (kRdy | kCfs)) != (kRdy | kCfs)) {
    TB_ERROR("CSTS 0x%x after a host error on an SQE fetch, expected RDY 1 and CFS 1", before);
    return false;
  }
  if (RefModel::Command* cmd = env.ref->find(1, cid)) {
    for (uint64_t page : cmd->pages) env.driver->free_pages(page, 1);
    env.ref->retire(*cmd);
  }

  // CC.EN clear, then a CSTS read in every cycle
  std::vector<CstsRead> reads;
  uint64_t fall = 0;
  env.bar->reads_in_flight = 8;
  env.write_cc((6u << 16) | (4u << 20));
  auto top_up = [&] {
    while (env.bar->queued() < 2)
      env.bar->read32(bar::kCsts, [&](uint64_t data, uint32_t, uint64_t cycle) {
        reads.push_back({uint32_t(data), cycle});
        if (!fall && !(data & kRdy)) fall = cycle;
      });
  };
  bool down = env.run_until(
      [&] {
        top_up();
        return fall && env.cycle > fall + 32;
      },
      200000, "CSTS.RDY to fall after CC.EN clear");
  env.bar->reads_in_flight = 1;
  env.bar_quiet();
  if (!down) return false;
  env.pf().drained("CSTS.RDY has fallen");
  env.ref->drain_ended();
  env.driver->sqs.clear();
  env.driver->cqs.clear();
  env.mem->revoke_all();
  env.ref->clear_queues();
  for (uint32_t v = 0; v < uint32_t(env.build.vectors); ++v)
    if (env.ref->vectors[v].programmed) env.mem->grant(env.ref->vectors[v].address, 4, kAccessWrite);

  // Every read after the fall, and the two around it
  size_t first_low = 0;
  while (first_low < reads.size() && (reads[first_low].value & kRdy)) ++first_low;
  if (first_low == 0 || first_low == reads.size()) {
    TB_ERROR("no CSTS read on both sides of the RDY fall (%zu reads)", reads.size());
    return false;
  }
  if (reads[first_low].cycle != reads[first_low - 1].cycle + 1)
    TB_ERROR("CSTS reads around the RDY fall returned in cycles %" PRIu64 " and %" PRIu64 ", not back to back",
             reads[first_low - 1].cycle, reads[first_low].cycle);
  if (!(reads[first_low - 1].value & kCfs))
    TB_ERROR("CSTS 0x%x in the last read with RDY 1, expected CFS 1", reads[first_low - 1].value);
  for (size_t i = first_low; i < reads.size(); ++i) {
    if (reads[i].value & kRdy) TB_ERROR("CSTS 0x%x at cycle %" PRIu64 ", RDY rose again", reads[i].value, reads[i].cycle);
    if (reads[i].value & kCfs)
      TB_ERROR("CSTS 0x%x at cycle %" PRIu64 ", %zu reads after the RDY fall: RDY 0 with CFS 1", reads[i].value,
               reads[i].cycle, i - first_low);
  }
  TB_INFO("%zu CSTS reads, RDY fell at cycle %" PRIu64 " after read %zu", reads.size(), fall, first_low);

  // The controller comes back without the error
  if (!env.enable()) return false;
  uint32_t after = env.bar_read32(bar::kCsts);
  if (after & kCfs) TB_ERROR("CSTS 0x%x after the next enable, CFS still set", after);
  if (!create_pairs(env, 1, 16)) return false;
  RefModel::Command& cmd = env.post_rw(1, op::kRead, 1, 0, 0, 0);
  env.driver->ring(1);
  if (!env.wait_cqe(1, cmd.cid, 100000)) return false;
  if (!settle(env)) return false;
  return Report::get().errors == 0;
}

}  // namespace

const std::vector<TestEntry>& csts_drain_tests() {
  static const std::vector<TestEntry> list = {
      {"csts_drain_cfs", csts_drain_cfs, 2'000'000},
  };
  return list;
}

}  // namespace sx
