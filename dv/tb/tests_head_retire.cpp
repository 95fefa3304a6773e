#include "tests.h"

namespace sx {
namespace {

constexpr uint64_t kSlowRead = 3000;  // cycles to the first beat of the held SQE read
constexpr uint64_t kFastRead = 10;

// Two I/O SQs of two entries on their own CQs. The SQE read of SQ 1 is held while a flush on SQ 2 is fetched and
// completed. The CQE of SQ 2 must report its entry consumed, so that the host can submit to SQ 2 again, and SQ 1
// must report its own head once its read returns.
bool test_head_retire_two_sq(Env& env, const Args&) {
  if (!start(env, 2, 2)) return false;
  env.ftl->config.cpl_delay_min = env.ftl->config.cpl_delay_max = 0;
  uint64_t sq1_reads = 0;
  env.mem->read_latency_hook = [&](const AxiAx& ax, uint64_t latency) -> uint64_t {
    if (!is_sqe_id(ax.id)) return latency;
    if (env.ref->sq_of(ax.addr) != 1) return kFastRead;
    return ++sq1_reads == 1 ? kSlowRead : kFastRead;
  };

  for (int round = 0; round < 3; ++round) {
    HostDriver::Sq& sq1 = env.driver->sqs[1];
    HostDriver::Sq& sq2 = env.driver->sqs[2];
    sq1_reads = 0;
    uint16_t first = env.driver->post(1, make_io(op::kFlush, env.driver->next_cid(1), 1, 0, 0, 0, 0)).cid;
    env.driver->ring(1);
    env.run(3);
    uint16_t second = env.driver->post(2, make_io(op::kFlush, env.driver->next_cid(2), 1, 0, 0, 0, 0)).cid;
    env.driver->ring(2);

    Cqe cqe;
    if (!env.wait_cqe(2, second, 2000, &cqe)) return false;
    if (env.driver->done.count(RefModel::key(1, first)))
      TB_ERROR("round %d: SQ 1 command done before its held fetch returned", round);
    if (cqe.sqhd != sq2.tail)
      TB_ERROR("round %d: SQ head %u in the CQE of SQ 2, expected %u past its entry while SQ 1's fetch is out", round,
               cqe.sqhd, sq2.tail);

    if (!env.wait_cqe(1, first, 2 * kSlowRead, &cqe)) return false;
    if (cqe.sqhd != sq1.tail) TB_ERROR("round %d: SQ head %u in the CQE of SQ 1, expected %u", round, cqe.sqhd, sq1.tail);
    if (!env.wait_idle(20000)) return false;
    if (sq2.head != sq2.tail || sq1.head != sq1.tail)
      TB_ERROR("round %d: host heads %u and %u against tails %u and %u with nothing outstanding", round, sq1.head,
               sq2.head, sq1.tail, sq2.tail);
  }
  env.mem->read_latency_hook = nullptr;
  return settle(env);
}

}  // namespace

const std::vector<TestEntry>& head_retire_tests() {
  static const std::vector<TestEntry> list = {
      {"head_retire_two_sq", test_head_retire_two_sq, 1'000'000},
  };
  return list;
}

}  // namespace sx
