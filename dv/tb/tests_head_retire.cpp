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

// SQE READS OF ONE SQ
// SQE reads of one SQ on the host port, with the cycle of each one's last beat
struct SqReads {
  struct Read {
    uint32_t id = 0;
    uint64_t addr = 0, end = 0;
    uint64_t issued = 0, returned = 0;
  };
  std::vector<Read> reads;
  void clear() { reads.clear(); }
  bool all_back() const {
    for (const Read& read : reads)
      if (!read.returned) return false;
    return true;
  }
};

// Records the SQE reads of SQ `sqid` of the PF. The previous read hook is returned for the caller to put back.
std::function<void(const ReadBurst&)> watch_sq_reads(Env& env, uint16_t sqid, SqReads& watch) {
  env.on_host_ar = [&env, sqid, &watch](const AxiAx& ax, uint64_t cycle) {
    if (!is_sqe_id(ax.id) || env.ref->sq_of(ax.addr) != sqid) return;
    uint64_t end = (ax.addr & ~uint64_t(env.build.beat_bytes - 1)) + uint64_t(ax.len + 1) * env.build.beat_bytes;
    watch.reads.push_back({ax.id, ax.addr, end, cycle, 0});
  };
  auto read_done = env.mem->on_read_done;
  env.mem->on_read_done = [&env, &watch, read_done](const ReadBurst& burst) {
    if (read_done) read_done(burst);
    for (SqReads::Read& read : watch.reads)
      if (!read.returned && read.id == burst.id && read.addr == burst.addr) {
        read.returned = env.cycle;
        break;
      }
  };
  return read_done;
}

// Reads that overlapped in time must share their ID, and the later one must return after the earlier one.
void check_overlap(const SqReads& watch, const char* what, int round) {
  for (size_t i = 1; i < watch.reads.size(); ++i) {
    const SqReads::Read& before = watch.reads[i - 1];
    const SqReads::Read& read = watch.reads[i];
    bool overlapped = !before.returned || before.returned >= read.issued;
    if (!overlapped) continue;
    if (read.id != before.id)
      TB_ERROR("%s round %d: SQE read at 0x%llx has ID %u while the read at 0x%llx with ID %u is in flight", what,
               round, (unsigned long long)read.addr, read.id, (unsigned long long)before.addr, before.id);
    if (read.returned && before.returned && read.returned <= before.returned)
      TB_ERROR("%s round %d: SQE read at 0x%llx returned in cycle %llu, before the older read at 0x%llx (cycle %llu)",
               what, round, (unsigned long long)read.addr, (unsigned long long)read.returned,
               (unsigned long long)before.addr, (unsigned long long)before.returned);
  }
}

// Ring distance check: head `sqhd` is past entry `index` and not past `tail`.
bool head_past(uint32_t sqhd, uint32_t index, uint32_t tail, uint32_t size) {
  return (sqhd + size - index - 1) % size <= (tail + size - index - 1) % size;
}

uint16_t post_admin(Env& env, uint8_t opcode, uint32_t cdw10 = 0) {
  uint16_t cid = env.driver->next_cid(0);
  env.driver->post(0, make_admin(opcode, cid, cdw10, 0));
  return cid;
}

// A second Get Features must complete with the head at the tail while the AER stays parked, and the AER then
// completes once firmware answers it.
bool resubmit_and_answer(Env& env, HostDriver::Sq& sq, uint16_t aer) {
  Cqe cqe;
  uint16_t again = post_admin(env, op::kGetFeatures, 0x07);
  env.driver->ring(0);
  if (!env.wait_cqe(0, again, 20000, &cqe)) return false;
  if (cqe.sqhd != sq.tail) TB_ERROR("second Get Features CQE reports SQ head %u, the tail is %u", cqe.sqhd, sq.tail);
  env.fw->answer_parked(aer, 0x00010002, Status{});
  return env.wait_cqe(0, aer, 20000, &cqe);
}

// A 3-entry admin SQ. An AER at entry 0 is rung alone and its SQE read held for 3,000 cycles, then a Get Features
// at entry 1 is rung. Firmware parks the AER and answers the Get Features at once. The second read must carry the
// ID of the first, so the Get Features CQE comes after the held read and reports head 2, and the host can then
// submit again although the AER stays parked.
bool test_head_admin_held_read(Env& env, const Args&) {
  env.reset();
  if (!env.enable(3, 4)) return false;
  env.fw->park_hook = [](const Sqe& sqe) { return sqe.opcode() == op::kAsyncEvent; };
  HostDriver::Sq& sq = env.driver->sqs[0];
  SqReads watch;
  auto read_done = watch_sq_reads(env, 0, watch);
  env.mem->read_latency_hook = [&env, &watch](const AxiAx& ax, uint64_t latency) -> uint64_t {
    if (!is_sqe_id(ax.id) || env.ref->sq_of(ax.addr) != 0) return latency;
    return watch.reads.size() == 1 ? kSlowRead : kFastRead;
  };
  if (sq.tail != 0) TB_ERROR("admin SQ tail %u after the enable, expected 0", sq.tail);

  uint16_t aer = post_admin(env, op::kAsyncEvent);
  env.driver->ring(0);
  env.run(3);
  uint16_t features = post_admin(env, op::kGetFeatures, 0x07);
  env.driver->ring(0);

  Cqe cqe;
  if (!env.wait_cqe(0, features, 3 * kSlowRead, &cqe)) return false;
  uint64_t cqe_cycle = env.cycle;
  if (watch.reads.size() < 2)
    TB_ERROR("the two admin entries were fetched by %zu read(s), so no second read met the held one",
             watch.reads.size());
  check_overlap(watch, "head_admin_held_read", 0);
  if (!watch.reads.empty() && (!watch.reads[0].returned || watch.reads[0].returned > cqe_cycle))
    TB_ERROR("Get Features CQE in cycle %llu before the held read of the AER returned",
             (unsigned long long)cqe_cycle);
  if (cqe.sqhd != 2) TB_ERROR("Get Features CQE reports SQ head %u, expected 2 past its own entry 1", cqe.sqhd);
  if (!env.run_until([&] { return env.fw->parked_cid(aer); }, 2 * kSlowRead, "firmware to park the AER")) return false;

  // The host sees an empty queue and submits again
  if (sq.head != sq.tail || env.driver->sq_space(0) == 0) {
    TB_ERROR("host view of the admin SQ after the Get Features CQE: head %u, tail %u", sq.head, sq.tail);
    return false;
  }
  if (!resubmit_and_answer(env, sq, aer)) return false;
  env.mem->read_latency_hook = nullptr;
  env.mem->on_read_done = read_done;
  env.on_host_ar = nullptr;
  return settle(env);
}

// A Get Features at entry 0 and an AER at entry 1 in one SQE read whose beats of entry 1 are held for 3,000
// cycles. The Get Features CQE must report the head past entry 0, and past entry 1 only once it has arrived.
bool test_head_admin_held_beats(Env& env, const Args&) {
  env.reset();
  if (!env.enable(3, 4)) return false;
  env.fw->park_hook = [](const Sqe& sqe) { return sqe.opcode() == op::kAsyncEvent; };
  HostDriver::Sq& sq = env.driver->sqs[0];
  SqReads watch;
  auto read_done = watch_sq_reads(env, 0, watch);
  uint32_t entry_beats = 64 / uint32_t(env.build.beat_bytes);
  uint64_t entry1_arrived = 0;
  env.mem->read_latency_hook = [&env](const AxiAx& ax, uint64_t latency) -> uint64_t {
    return is_sqe_id(ax.id) && env.ref->sq_of(ax.addr) == 0 ? kFastRead : latency;
  };
  env.mem->read_beat_hold = [&env, &watch, entry_beats](const AxiAx& ax, uint32_t beat) -> uint64_t {
    bool first = !watch.reads.empty() && ax.addr == watch.reads[0].addr && ax.id == watch.reads[0].id;
    return is_sqe_id(ax.id) && env.ref->sq_of(ax.addr) == 0 && first && beat == entry_beats ? kSlowRead : 0;
  };
  auto beat_hook = env.mem->on_read_beat;
  env.mem->on_read_beat = [&env, &entry1_arrived, beat_hook](const ReadBurst& beat) {
    if (beat_hook) beat_hook(beat);
    const RefModel::SqState& admin = env.ref->sqs.at(0);
    if (is_sqe_id(beat.id) && beat.addr == admin.base && beat.end >= admin.base + 128 && !entry1_arrived)
      entry1_arrived = env.cycle;
  };
  if (sq.tail != 0) TB_ERROR("admin SQ tail %u after the enable, expected 0", sq.tail);

  uint16_t features = post_admin(env, op::kGetFeatures, 0x07);
  uint16_t aer = post_admin(env, op::kAsyncEvent);
  env.driver->ring(0);

  Cqe cqe;
  if (!env.wait_cqe(0, features, 3 * kSlowRead, &cqe)) return false;
  uint64_t cqe_cycle = env.cycle;
  if (watch.reads.empty() || watch.reads[0].end - watch.reads[0].addr != 128)
    TB_ERROR("the first admin SQE read does not hold both entries, so no beat of entry 1 was held");
  if (cqe.sqhd != 1 && cqe.sqhd != 2)
    TB_ERROR("Get Features CQE reports SQ head %u, expected past its own entry 0", cqe.sqhd);
  if (cqe.sqhd == 2 && (!entry1_arrived || entry1_arrived > cqe_cycle))
    TB_ERROR("Get Features CQE reports SQ head 2 before the last beat of entry 1 arrived");
  std::printf("head_admin_held_beats: Get Features CQE in cycle %llu with SQ head %u, entry 1 in at cycle %llu\n",
              (unsigned long long)cqe_cycle, cqe.sqhd, (unsigned long long)entry1_arrived);

  if (!env.run_until([&] { return env.fw->parked_cid(aer); }, 2 * kSlowRead, "firmware to park the AER")) return false;
  if (env.driver->sq_space(0) == 0) {
    TB_ERROR("host view of the admin SQ with the AER parked: head %u, tail %u", sq.head, sq.tail);
    return false;
  }
  if (!resubmit_and_answer(env, sq, aer)) return false;
  env.mem->read_latency_hook = nullptr;
  env.mem->read_beat_hold = nullptr;
  env.mem->on_read_beat = beat_hook;
  env.mem->on_read_done = read_done;
  env.on_host_ar = nullptr;
  return settle(env);
}

// I/O SQ 1 of 16 entries. Each round rings one to three commands, holds their SQE read for 3,000 cycles, and rings
// one to four more once that read is on the bus. Every CQE must report the head past its own entry, and the last
// of the round the tail. Rounds run on across the ring end.
bool test_head_io_held_read(Env& env, const Args&) {
  if (!start(env, 1, 16)) return false;
  env.ftl->config.cpl_delay_min = env.ftl->config.cpl_delay_max = 0;
  HostDriver::Sq& sq = env.driver->sqs[1];
  SqReads watch;
  auto read_done = watch_sq_reads(env, 1, watch);
  env.mem->read_latency_hook = [&env, &watch](const AxiAx& ax, uint64_t latency) -> uint64_t {
    if (!is_sqe_id(ax.id) || env.ref->sq_of(ax.addr) != 1) return latency;
    return watch.reads.size() == 1 ? kSlowRead : kFastRead;
  };
  std::map<uint16_t, uint32_t> index_of;  // CID to SQ entry
  uint32_t round_tail = 0, last_sqhd = 0, cqes = 0;
  int round = 0, shared = 0, wrapped = 0;
  env.on_cqe = [&](uint16_t cqid, uint32_t, const Cqe& cqe, uint64_t) {
    if (cqid != 1) return;
    auto it = index_of.find(cqe.cid);
    if (it == index_of.end()) return;
    if (!head_past(cqe.sqhd, it->second, round_tail, sq.size))
      TB_ERROR("round %d: CID %u at entry %u completes with SQ head %u, tail %u", round, cqe.cid, it->second,
               cqe.sqhd, round_tail);
    last_sqhd = cqe.sqhd;
    cqes++;
  };
  auto post_some = [&](uint32_t count) {
    for (uint32_t i = 0; i < count; ++i) {
      uint32_t index = sq.tail;
      uint16_t cid;
      if (env.rng.chance(0.5))
        cid = env.driver->post(1, make_io(op::kFlush, env.driver->next_cid(1), 1, 0, 0, 0, 0)).cid;
      else
        cid = env.post_rw(1, env.rng.chance(0.5) ? op::kRead : op::kWrite, 1, env.rng.range(0, 1u << 20),
                          uint32_t(env.rng.range(0, 15)), 0).cid;
      index_of[cid] = index;
    }
    env.driver->ring(1);
  };

  for (round = 0; round < 8; ++round) {
    watch.clear();
    index_of.clear();
    cqes = 0;
    uint32_t first = uint32_t(env.rng.range(1, 3)), second = uint32_t(env.rng.range(1, 4));
    post_some(first);
    round_tail = sq.tail;
    if (!env.run_until([&] { return !watch.reads.empty(); }, 2000, "the held SQE read")) return false;
    bool from_start = sq.tail == 0;
    post_some(second);
    round_tail = sq.tail;
    if (!env.wait_idle(4 * kSlowRead)) return false;

    check_overlap(watch, "head_io_held_read", round);
    if (watch.reads.size() >= 2 && watch.reads[1].issued < watch.reads[0].returned) {
      shared++;
      wrapped += from_start;
    }
    if (cqes != first + second) TB_ERROR("round %d: %u CQEs for %u commands", round, cqes, first + second);
    if (last_sqhd != sq.tail) TB_ERROR("round %d: last CQE reports SQ head %u, the tail is %u", round, last_sqhd, sq.tail);
  }
  std::printf("head_io_held_read: %d rounds with a read issued behind the held one, %d of them from index 0\n", shared,
              wrapped);
  if (shared < 4) TB_ERROR("only %d of 8 rounds issued a read while the held one was out", shared);
  env.mem->read_latency_hook = nullptr;
  env.mem->on_read_done = read_done;
  env.on_host_ar = nullptr;
  env.on_cqe = nullptr;
  return settle(env);
}

}  // namespace

const std::vector<TestEntry>& head_retire_tests() {
  static const std::vector<TestEntry> list = {
      {"head_retire_two_sq", test_head_retire_two_sq, 1'000'000},
      {"head_admin_held_read", test_head_admin_held_read, 200'000},
      {"head_admin_held_beats", test_head_admin_held_beats, 200'000},
      {"head_io_held_read", test_head_io_held_read, 1'000'000},
  };
  return list;
}

}  // namespace sx
