#include "tests.h"

namespace sx {
namespace {

constexpr uint64_t kSlowRead = 3000;  // cycles to the first beat of the held SQE read
constexpr uint64_t kFastRead = 10;

RefModel::Command& post_flush(Env& env, uint16_t sqid) {
  return env.driver->post(sqid, make_io(op::kFlush, env.driver->next_cid(sqid), 1, 0, 0, 0, 0));
}

// Two I/O SQs of two entries on their own CQs. The SQE read of SQ 1 is held while a flush on SQ 2 is fetched and
// completed, rung 3 cycles after the doorbell of SQ 1 in even rounds and right behind it in odd ones. The CQE of
// SQ 2 must come before the held read returns and report its entry consumed, so that the host can submit to SQ 2
// again, and a second flush on SQ 2 must also complete before that return. SQ 1 must then report its own head.
bool test_head_retire_two_sq(Env& env, const Args&) {
  if (!start(env, 2, 2)) return false;
  env.ftl->config.cpl_delay_min = env.ftl->config.cpl_delay_max = 0;
  env.ftl->config.cmd_ready = 1.0;
  uint64_t sq1_reads = 0, held_returned = 0;
  env.mem->read_latency_hook = [&](const AxiAx& ax, uint64_t latency) -> uint64_t {
    if (!is_sqe_id(ax.id)) return latency;
    if (env.ref->sq_of(ax.addr) != 1) return kFastRead;
    return ++sq1_reads == 1 ? kSlowRead : kFastRead;
  };
  auto read_done = env.mem->on_read_done;
  env.mem->on_read_done = [&env, &held_returned, read_done](const ReadBurst& burst) {
    if (read_done) read_done(burst);
    if (is_sqe_id(burst.id) && env.ref->sq_of(burst.addr) == 1 && !held_returned) held_returned = env.cycle;
  };

  for (int round = 0; round < 4; ++round) {
    HostDriver::Sq& sq1 = env.driver->sqs[1];
    HostDriver::Sq& sq2 = env.driver->sqs[2];
    sq1_reads = held_returned = 0;
    uint16_t first = post_flush(env, 1).cid;
    env.driver->ring(1);
    if (round % 2 == 0) env.run(3);
    uint16_t second = post_flush(env, 2).cid;
    env.driver->ring(2);

    Cqe cqe;
    if (!env.wait_cqe(2, second, 2500, &cqe)) return false;
    if (held_returned) TB_ERROR("round %d: the held SQE read of SQ 1 returned before the CQE of SQ 2", round);
    if (env.driver->done.count(RefModel::key(1, first)))
      TB_ERROR("round %d: SQ 1 command done before its held fetch returned", round);
    if (cqe.sqhd != sq2.tail)
      TB_ERROR("round %d: SQ head %u in the CQE of SQ 2, expected %u past its entry while SQ 1's fetch is out", round,
               cqe.sqhd, sq2.tail);

    // The host submits to SQ 2 again before the held read returns
    if (env.driver->sq_space(2) == 0) {
      TB_ERROR("round %d: SQ 2 looks full to the host (head %u, tail %u) with nothing outstanding", round, sq2.head,
               sq2.tail);
      return false;
    }
    uint16_t again = post_flush(env, 2).cid;
    env.driver->ring(2);
    if (!env.wait_cqe(2, again, 2500, &cqe)) return false;
    if (held_returned) TB_ERROR("round %d: the second flush of SQ 2 completed only after the held read", round);
    if (cqe.sqhd != sq2.tail)
      TB_ERROR("round %d: SQ head %u in the second CQE of SQ 2, expected %u", round, cqe.sqhd, sq2.tail);

    if (!env.wait_cqe(1, first, 2 * kSlowRead, &cqe)) return false;
    if (cqe.sqhd != sq1.tail) TB_ERROR("round %d: SQ head %u in the CQE of SQ 1, expected %u", round, cqe.sqhd, sq1.tail);
    if (!env.wait_idle(20000)) return false;
    if (sq2.head != sq2.tail || sq1.head != sq1.tail)
      TB_ERROR("round %d: host heads %u and %u against tails %u and %u with nothing outstanding", round, sq1.head,
               sq2.head, sq1.tail, sq2.tail);
  }
  env.mem->read_latency_hook = nullptr;
  env.mem->on_read_done = read_done;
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
