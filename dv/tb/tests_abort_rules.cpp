#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "tests.h"

namespace sx {
namespace {

constexpr uint32_t kCcIdle = (6u << 16) | (4u << 20);  // IOSQES 6, IOCQES 4

// ABORT MONITOR
// Pairs every Abort with its kind-1 request and answer on the FTL streams, and keeps what each CQE found.
struct AbortWatch {
  struct Abort {
    uint16_t cid = 0;
    uint16_t sqid = 0, target = 0;
    bool refused = false;  // Abort Command Limit Exceeded expected
    int requests = 0;
    uint32_t slot = 0;
    uint32_t request_sqid = 0;
    uint64_t request_cycle = 0, answer_cycle = 0;
    bool answered = false, found = false, done = false;
    // Commands of its SQ and CID that completed from its submission on, in CQE order, for the table of DW0
    enum Outcome { kEnded, kRan, kOther };  // ended in the block, reached the FTL, neither
    std::vector<Outcome> outcomes;
    bool shared = false;       // another Abort of the same SQ and CID was out as well
    bool wait_target = false;  // its CQE came first, and a command of that SQ and CID is still outstanding
    uint32_t dw0 = 0;
  };
  struct Seen {
    uint64_t aw = 0;             // AW handshake of the CQE
    Status status;
    bool reached_ftl = false;    // its descriptor was taken
    bool ftl_completed = false;  // its kind-0 completion was taken
    std::optional<Status> ftl_status;
  };

  explicit AbortWatch(Env& env) : env(env) {
    while (sqid_mask < uint32_t(env.build.io_queues)) sqid_mask = sqid_mask << 1 | 1;
    env.on_cycle = [this] { observe(); };
    env.on_cqe = [this](uint16_t cqid, uint32_t, const Cqe& cqe, uint64_t) { written(cqid, cqe); };
  }
  ~AbortWatch() {
    env.on_cycle = nullptr;
    env.on_cqe = nullptr;
  }

  Env& env;
  std::vector<Abort> aborts;
  std::map<uint32_t, Seen> cqes;     // by sqid << 16 | cid, the last CQE of that key
  std::map<uint32_t, int> completions;  // by sqid << 16 | cid, CQEs seen
  std::set<uint32_t> ftl_completed;  // commands whose kind-0 completion has been taken
  std::map<uint32_t, uint64_t> sent;           // by sqid << 16 | cid, cycle its last descriptor was taken
  std::map<uint16_t, uint64_t> abort_sq_sent;  // by SQID, cycle its last kind-2 request was taken
  uint64_t requests = 0;
  // The request carries only the SQID bits that the queue count needs, so a request that names no Abort exactly is
  // checked against these bits of the Aborts past the count, to name the one it came from.
  uint32_t sqid_mask = 0;
  std::function<void()> each_cycle;

  bool past(const Abort& abort) const { return abort.sqid > uint32_t(env.build.io_queues); }

  uint16_t submit(uint16_t sqid, uint16_t target, std::vector<uint32_t> dw0, bool refused = false) {
    uint16_t cid = env.driver->next_cid(0);
    RefModel::Command& cmd = env.driver->post(0, make_admin(op::kAbort, cid, sqid | (uint32_t(target) << 16), 0));
    cmd.dw0_legal = dw0;
    if (refused) cmd.forced = specific(sc::kAbortLimit);
    env.driver->ring(0);
    Abort abort;
    abort.cid = cid;
    abort.sqid = sqid;
    abort.target = target;
    abort.refused = refused;
    aborts.push_back(abort);
    return cid;
  }

  Abort* find(uint16_t cid) {
    for (Abort& abort : aborts)
      if (abort.cid == cid && !abort.done) return &abort;
    return nullptr;
  }

  bool requested(uint16_t cid) const {
    for (const Abort& abort : aborts)
      if (abort.cid == cid) return abort.requests > 0;
    return false;
  }

  bool answered(uint16_t cid) const {
    for (const Abort& abort : aborts)
      if (abort.cid == cid) return abort.answered;
    return false;
  }

  const Abort* record(uint16_t cid) const {
    const Abort* last = nullptr;
    for (const Abort& abort : aborts)
      if (abort.cid == cid) last = &abort;
    return last;
  }

  // Cycle its descriptor was taken, 0 if never
  uint64_t sent_cycle(uint16_t sqid, uint16_t cid) const {
    auto it = sent.find(RefModel::key(sqid, cid));
    return it == sent.end() ? 0 : it->second;
  }

  bool outstanding(uint16_t cid) const {
    for (const Abort& abort : aborts)
      if (abort.cid == cid) return !abort.done;
    return false;
  }

  // Every taken request has its answer
  bool all_answered() const {
    for (const Abort& abort : aborts)
      if (abort.requests && !abort.answered) return false;
    return true;
  }

  void observe() {
    const Pins& pins = env.pins;
    if (pins.cmd_valid && pins.cmd_ready) {
      if (pins.cmd.kind == kFtlAbortCmd) request(pins.cmd);
      if (pins.cmd.kind == kFtlAbortSq) abort_sq_sent[uint16_t(pins.cmd.sqid)] = env.cycle;
      if (pins.cmd.kind == kFtlCmd) sent[RefModel::key(uint16_t(pins.cmd.sqid), uint16_t(pins.cmd.cid))] = env.cycle;
      if (pins.cmd.kind == kFtlCmd)
        for (const Abort& abort : aborts)
          if (abort.requests && !abort.done && abort.slot == pins.cmd.slot)
            TB_ERROR("descriptor of SQ %u CID %u in slot %u, the slot of the Abort CID %u still outstanding",
                     pins.cmd.sqid, pins.cmd.cid, pins.cmd.slot, abort.cid);
    }
    if (pins.cpl_valid && pins.cpl_ready && pins.cpl.kind == 1) answer(pins.cpl);
    if (pins.cpl_valid && pins.cpl_ready && pins.cpl.kind == 0)
      for (auto& kv : env.ref->commands)
        if (kv.second.sqid != 0 && kv.second.ftl_seen && kv.second.slot == pins.cpl.slot) ftl_completed.insert(kv.first);
    if (each_cycle) each_cycle();
  }

  void request(const FtlCmd& cmd) {
    requests++;
    Abort* match = nullptr;
    for (Abort& abort : aborts)
      if (!abort.done && !past(abort) && abort.sqid == cmd.sqid && abort.target == cmd.cid && !match) match = &abort;
    if (!match) {
      for (Abort& abort : aborts)
        if (!abort.done && past(abort) && (abort.sqid & sqid_mask) == cmd.sqid && abort.target == cmd.cid) {
          TB_ERROR("kind-1 request for SQ %u CID %u (slot %u) from the Abort CID %u of SQ %u, which is past the %d I/O "
                   "queue pairs and must ask the FTL nothing",
                   cmd.sqid, cmd.cid, cmd.slot, abort.cid, abort.sqid, env.build.io_queues);
          abort.requests++;
          abort.request_sqid = cmd.sqid;
          abort.slot = cmd.slot;
          return;
        }
      TB_ERROR("kind-1 request for SQ %u CID %u (slot %u) that no outstanding Abort names", cmd.sqid, cmd.cid, cmd.slot);
      return;
    }
    if (match->refused)
      TB_ERROR("kind-1 request for the Abort CID %u, which must end with Abort Command Limit Exceeded", match->cid);
    if (match->requests++)
      TB_ERROR("second kind-1 request for the Abort CID %u (SQ %u CID %u)", match->cid, cmd.sqid, cmd.cid);
    match->slot = cmd.slot;
    match->request_sqid = cmd.sqid;
    match->request_cycle = env.cycle;
    if (cmd.slot >= uint32_t(env.build.slots)) TB_ERROR("kind-1 request in slot %u past the slot count", cmd.slot);
    if (env.ftl->holds(cmd.slot)) TB_ERROR("kind-1 request in slot %u, which the FTL holds", cmd.slot);
    if (env.fw->holds(cmd.slot)) TB_ERROR("kind-1 request in slot %u, which firmware holds", cmd.slot);
    for (const Abort& other : aborts)
      if (&other != match && other.requests && !other.done && other.slot == cmd.slot)
        TB_ERROR("kind-1 requests of the Aborts CID %u and %u both in slot %u", other.cid, match->cid, cmd.slot);
  }

  void answer(const FtlCpl& cpl) {
    for (Abort& abort : aborts) {
      if (abort.done || !abort.requests || abort.answered || abort.slot != cpl.slot) continue;
      abort.answered = true;
      abort.found = cpl.found;
      abort.answer_cycle = env.cycle;
      return;
    }
    TB_ERROR("kind-1 answer for slot %u with no request of that slot open", cpl.slot);
  }

  void written(uint16_t cqid, const Cqe& cqe) {
    Seen seen;
    seen.aw = env.last_cqe_aw_cycle;
    seen.status = cqe.status;
    if (RefModel::Command* cmd = env.ref->find(cqe.sqid, cqe.cid)) {
      seen.reached_ftl = cmd->ftl_seen;
      seen.ftl_status = cmd->ftl_status;
    }
    seen.ftl_completed = ftl_completed.count(RefModel::key(cqe.sqid, cqe.cid)) != 0;
    ftl_completed.erase(RefModel::key(cqe.sqid, cqe.cid));
    cqes[RefModel::key(cqe.sqid, cqe.cid)] = seen;
    completions[RefModel::key(cqe.sqid, cqe.cid)]++;
    target_done(cqe.sqid, cqe.cid, seen);
    if (cqid != 0) return;
    Abort* abort = find(cqe.cid);
    if (!abort) return;
    abort->done = true;
    abort->dw0 = cqe.dw0;
    // A request from an Abort past the queue pairs has been reported when it was taken.
    if (abort->refused || past(*abort)) return;
    if (abort->requests != 1)
      TB_ERROR("Abort CID %u of SQ %u CID %u completed after %d kind-1 requests, expected 1", abort->cid, abort->sqid,
               abort->target, abort->requests);
    else if (!abort->answered)
      TB_ERROR("Abort CID %u of SQ %u CID %u: CQE issued in cycle %" PRIu64 " before the FTL's answer", abort->cid,
               abort->sqid, abort->target, seen.aw);
    else if (seen.aw <= abort->answer_cycle)
      TB_ERROR("Abort CID %u: CQE issued in cycle %" PRIu64 ", not after the FTL's answer in cycle %" PRIu64,
               abort->cid, seen.aw, abort->answer_cycle);
    bool self = abort->sqid == 0 && abort->target == abort->cid;
    if (!self && env.ref->find(abort->sqid, abort->target))
      abort->wait_target = true;
    else
      check_table(*abort);
  }

  // A CQE of an SQ and CID that an Abort names. It counts for every Abort of them that is outstanding, or that has
  // completed and waits for this command.
  void target_done(uint16_t sqid, uint16_t cid, const Seen& seen) {
    std::vector<Abort*> takers;
    for (Abort& abort : aborts)
      if (!abort.refused && !past(abort) && abort.sqid == sqid && abort.target == cid &&
          (!abort.done || abort.wait_target))
        takers.push_back(&abort);
    Abort::Outcome outcome = seen.reached_ftl ? Abort::kRan
                             : seen.status.same_code(generic(sc::kAbortRequested)) ? Abort::kEnded
                                                                                   : Abort::kOther;
    for (Abort* abort : takers) {
      abort->shared |= takers.size() > 1;
      abort->outcomes.push_back(outcome);
      if (abort->done) {
        abort->wait_target = false;
        check_table(*abort);
      }
    }
  }

  // DW0 bit 0 against what became of the commands the Abort names. The first of them that the block ended is the
  // entry's one hit, and later commands of the CID run. An Abort whose target completed before it was checked may
  // still end one later command of that CID, so a run at the FTL followed by a hit in the block allows either value,
  // and so do two Aborts of one SQ and CID and a command that ended in any other way.
  void check_table(const Abort& abort) {
    if (abort.shared || abort.refused || past(abort) || abort.requests != 1 || !abort.answered) return;
    bool bit = abort.dw0 & 1;
    auto count = [&](Abort::Outcome outcome) {
      return std::count(abort.outcomes.begin(), abort.outcomes.end(), outcome);
    };
    bool ended_first = !abort.outcomes.empty() && abort.outcomes.front() == Abort::kEnded;
    if (abort.found && bit)
      TB_ERROR("Abort CID %u of SQ %u CID %u: the FTL answered found, but DW0 bit 0 is 1", abort.cid, abort.sqid,
               abort.target);
    else if (ended_first && bit)
      TB_ERROR("Abort CID %u of SQ %u CID %u: the target was ended in the block with Command Abort Requested and "
               "never reached the FTL, but DW0 bit 0 is 1",
               abort.cid, abort.sqid, abort.target);
    else if (!abort.found && !count(Abort::kEnded) && !count(Abort::kOther) && !bit)
      TB_ERROR("Abort CID %u of SQ %u CID %u: the FTL answered not found and %s, but DW0 bit 0 is 0", abort.cid,
               abort.sqid, abort.target,
               count(Abort::kRan) ? "the target went to the FTL" : "no command of that CID completed meanwhile");
  }

  // A drain discards the Aborts it finds.
  void forget() { aborts.clear(); }
};

// HELPERS
uint16_t submit_admin(Env& env, uint8_t opcode, uint32_t cdw10) {
  uint16_t cid = env.driver->next_cid(0);
  env.driver->post(0, make_admin(opcode, cid, cdw10, 0));
  env.driver->ring(0);
  return cid;
}

RefModel::Command& flush(Env& env, uint16_t sqid, int cid = -1) {
  uint16_t id = cid < 0 ? env.driver->next_cid(sqid) : uint16_t(cid);
  return env.driver->post(sqid, make_io(op::kFlush, id, 1, 0, 0, 0, 0));
}

// A read or write of 512 bytes to 16 KiB, or a flush
RefModel::Command& any_command(Env& env, uint16_t sqid) {
  if (env.rng.chance(0.3)) return flush(env, sqid);
  uint32_t nlb = uint32_t(env.rng.range(0, 31));
  uint8_t opcode = env.rng.chance(0.5) ? op::kRead : op::kWrite;
  uint32_t offset = env.rng.chance(0.5) ? uint32_t(env.rng.range(0, 1023)) * 4 : 0;
  return env.post_rw(sqid, opcode, 1, env.rng.range(0, (1u << 20) - 64), nlb, offset);
}

void load(Env& env, uint16_t sqid, uint32_t count) {
  for (uint32_t i = 0; i < count && env.driver->sq_space(sqid); ++i) any_command(env, sqid);
  env.driver->ring(sqid);
}

// Once the block is idle, SQ 1 is created again and both SQs carry traffic to idle.
bool recreate_sq1(Env& env) {
  if (!env.wait_idle(300000)) return false;
  if (!env.create_sq(1, 32, 1)) {
    TB_ERROR("Create I/O SQ 1 after its Delete failed");
    return false;
  }
  load(env, 1, 6);
  load(env, 2, 6);
  return env.wait_idle(300000);
}

// FTL command ready low, so descriptors and abort requests wait at the port
void stall(Env& env) { env.ftl->config.cmd_ready = 0.0; }
void resume(Env& env) { env.ftl->config.cmd_ready = 0.9; }

bool offered(Env& env, uint16_t sqid, uint16_t cid) {
  const Pins& pins = env.pins;
  return pins.cmd_valid && pins.cmd.kind == kFtlCmd && pins.cmd.sqid == sqid && pins.cmd.cid == cid;
}

bool wait_offered(Env& env, uint16_t sqid, uint16_t cid) {
  return env.run_until([&] { return offered(env, sqid, cid); }, 50000, "a descriptor offered at the FTL port");
}

// Its SQE has arrived, or it has completed
bool fetched(Env& env, uint16_t sqid, uint16_t cid) {
  RefModel::Command* cmd = env.ref->find(sqid, cid);
  if (!cmd) return true;
  uint8_t state = env.ref->sqs[sqid].entry[cmd->sq_index];
  return state == 3 || state == 0;
}

// Its SQE has arrived, and 300 cycles more for it to be parsed
bool wait_fetched(Env& env, uint16_t sqid, uint16_t cid) {
  bool ok = env.run_until([&] { return fetched(env, sqid, cid); }, 50000, "an SQE to be fetched");
  env.run(300);
  return ok;
}

// Steps with the FTL port stalled. The descriptor must stay offered the whole time.
bool hold_offer(Env& env, uint16_t sqid, uint16_t cid, uint64_t cycles, int round) {
  for (uint64_t until = env.cycle + cycles; env.cycle < until;) {
    env.step();
    if (!offered(env, sqid, cid)) {
      TB_ERROR("round %d: the offered descriptor of SQ %u CID %u was withdrawn while FTL ready was low", round, sqid,
               cid);
      return false;
    }
  }
  return true;
}

// A filler on SQ 2 stands offered at the stalled port, so commands of SQ 1 rung after it wait in the block.
bool stall_behind_filler(Env& env) {
  stall(env);
  uint16_t filler = flush(env, 2).cid;
  env.driver->ring(2);
  return wait_offered(env, 2, filler);
}

bool expect(Env& env, uint16_t sqid, uint16_t cid, Status want, const char* what, uint64_t limit = 100000) {
  Cqe cqe;
  if (!env.wait_cqe(sqid, cid, limit, &cqe)) {
    TB_ERROR("no CQE for %s", what);
    return false;
  }
  if (!cqe.status.same_code(want))
    TB_ERROR("%s: status sct %u sc 0x%02x, expected sct %u sc 0x%02x", what, cqe.status.sct, cqe.status.sc, want.sct,
             want.sc);
  return true;
}

bool finish(Env& env) {
  if (!settle(env, 400000)) return false;
  return Report::get().errors == 0;
}

// ABORT: A DESCRIPTOR ALREADY OFFERED
// One flush of SQ 1 stands offered at the stalled port and another waits behind it. In rounds 0 and 2 the waiting one
// is aborted first and the offered one 2,000 cycles later. In round 1 the offered one is aborted first and the waiting
// one right after, so its Abort comes while the request of the first waits at the port. Both Aborts must be fetched
// while the port is stalled, or the round fails. The offered one counts as sent: it must stay offered, go ahead of its
// Abort's kind-1 request and be found by the FTL. The waiting one may end in the block, or be sent ahead of its Abort's
// kind-1 request and be found by the FTL, which holds every completion it is not asked to abort. Both end with Command
// Abort Requested and both Aborts with DW0 = 0.
bool test_abort_offered(Env& env, const Args&) {
  if (!start(env, 2, 32)) return false;
  AbortWatch watch(env);
  for (int round = 0; round < 3; ++round) {
    load(env, 2, 4);
    if (!env.wait_idle(300000)) return false;
    env.ftl->hold_completions = true;
    stall(env);
    uint16_t first = flush(env, 1).cid;
    uint16_t second = flush(env, 1).cid;
    env.driver->ring(1);
    if (!env.run_until([&] { return offered(env, 1, first) || offered(env, 1, second); }, 50000,
                       "a flush of SQ 1 offered at the FTL port"))
      return false;
    uint16_t sent = offered(env, 1, first) ? first : second;
    uint16_t waiting = sent == first ? second : first;
    if (!wait_fetched(env, 1, waiting)) return false;
    env.ref->find(1, sent)->forced = generic(sc::kAbortRequested);
    env.ref->find(1, waiting)->forced = generic(sc::kAbortRequested);
    bool waiting_first = round != 1;
    uint16_t abort_waiting = 0, abort_sent = 0;
    if (waiting_first) abort_waiting = watch.submit(1, waiting, {0});
    if (!hold_offer(env, 1, sent, 2000, round)) return false;
    abort_sent = watch.submit(1, sent, {0});
    if (!waiting_first) abort_waiting = watch.submit(1, waiting, {0});
    if (!hold_offer(env, 1, sent, 2000, round)) return false;
    if (watch.cqes.count(RefModel::key(1, sent)))
      TB_ERROR("round %d: SQ 1 CID %u completed while its descriptor stood offered", round, sent);
    if (!fetched(env, 0, abort_waiting) || !fetched(env, 0, abort_sent)) {
      TB_ERROR("round %d: the two Aborts were not fetched while the FTL port was stalled", round);
      return false;
    }
    resume(env);

    if (!expect(env, 0, abort_sent, generic(sc::kSuccess), "Abort of the offered command") ||
        !expect(env, 0, abort_waiting, generic(sc::kSuccess), "Abort of the waiting command"))
      return false;
    const AbortWatch::Abort* of_sent = watch.record(abort_sent);
    const AbortWatch::Abort* of_waiting = watch.record(abort_waiting);
    uint64_t sent_at = watch.sent_cycle(1, sent);
    if (!sent_at)
      TB_ERROR("round %d: SQ 1 CID %u was offered before its Abort but never reached the FTL", round, sent);
    else if (of_sent->requests && sent_at >= of_sent->request_cycle)
      TB_ERROR("round %d: SQ 1 CID %u, offered before its Abort, was taken in cycle %" PRIu64
               ", not ahead of the kind-1 request in cycle %" PRIu64,
               round, sent, sent_at, of_sent->request_cycle);
    else if (!of_sent->found)
      TB_ERROR("round %d: the FTL answered the Abort of the offered SQ 1 CID %u not found", round, sent);
    uint64_t waiting_at = watch.sent_cycle(1, waiting);
    if (waiting_at && of_waiting->requests && waiting_at >= of_waiting->request_cycle) {
      TB_ERROR("round %d: SQ 1 CID %u, waiting when its Abort was fetched, was sent in cycle %" PRIu64
               ", after the Abort's kind-1 request in cycle %" PRIu64,
               round, waiting, waiting_at, of_waiting->request_cycle);
      env.ftl->hold_completions = false;
    } else if (waiting_at && !of_waiting->found) {
      TB_ERROR("round %d: SQ 1 CID %u was sent ahead of its Abort's kind-1 request but the FTL answered not found",
               round, waiting);
    }

    if (!expect(env, 1, sent, generic(sc::kAbortRequested), "the offered command") ||
        !expect(env, 1, waiting, generic(sc::kAbortRequested), "the waiting command"))
      return false;
    if (!watch.cqes[RefModel::key(1, sent)].ftl_completed)
      TB_ERROR("round %d: SQ 1 CID %u reached the FTL but completed ahead of its FTL completion", round, sent);
    const AbortWatch::Seen& was_waiting = watch.cqes[RefModel::key(1, waiting)];
    if (was_waiting.reached_ftl && !was_waiting.ftl_completed)
      TB_ERROR("round %d: SQ 1 CID %u reached the FTL but completed ahead of its FTL completion", round, waiting);
    std::printf("abort_offered round %d: the waiting command, aborted %s, %s\n", round,
                waiting_first ? "first" : "second",
                was_waiting.reached_ftl ? "was sent ahead of the kind-1 request and found by the FTL"
                                        : "ended in the block");
    env.ftl->hold_completions = false;
    if (!env.wait_idle(300000)) return false;
  }
  return finish(env);
}

// ABORT: ONE HIT
// A command waits in the block behind the filler while the FTL holds the Abort's answers. The block may end it, or
// send it ahead of the kind-1 request, and the outcome decides the target's status, DW0 and what the reuse may do:
//
//   ended in the block         Command Abort Requested, DW0 0, and the entry has had its hit, so the reuse must run
//   sent, answered found       Command Abort Requested from the FTL, DW0 0
//   sent, answered not found   the FTL's status, DW0 1
//
// After a send the entry has no hit and no found answer yet, so the same CID submitted again while the Abort is
// outstanding may be killed in the block or run at the FTL. A reuse killed before a not-found answer is a hit of the
// entry as well, so DW0 may then be 0 or 1. In seeds 1 to 6 every round of the client build sent the target, had it
// found and killed the reuse in the block, and every round of the boot build ended the target in the block and ran
// the reuse. No round has shown a target that was not found or a reuse that ran after a send.
bool test_abort_hit_once(Env& env, const Args&) {
  if (!start(env, 2, 32)) return false;
  AbortWatch watch(env);
  for (int round = 0; round < 3; ++round) {
    env.ftl->hold_abort_answers = true;
    if (!stall_behind_filler(env)) return false;
    RefModel::Command& target = any_command(env, 1);
    uint16_t cid = target.cid;
    target.abort_requested = true;
    env.driver->ring(1);
    if (!wait_fetched(env, 1, cid)) return false;
    uint16_t abort = watch.submit(1, cid, {0, 1});
    env.run(1000);
    resume(env);
    Cqe target_cqe;
    if (!env.wait_cqe(1, cid, 100000, &target_cqe)) {
      TB_ERROR("round %d: no CQE for the waiting command SQ 1 CID %u", round, cid);
      return false;
    }
    if (!env.run_until([&] { return watch.requested(abort); }, 50000, "the kind-1 request")) return false;

    // Outcome of the target
    const AbortWatch::Seen target_seen = watch.cqes[RefModel::key(1, cid)];
    const AbortWatch::Abort* entry = watch.record(abort);
    uint64_t sent_at = watch.sent_cycle(1, cid);
    bool sent = target_seen.reached_ftl;
    bool found = sent && target_seen.ftl_status && target_seen.ftl_status->same_code(generic(sc::kAbortRequested));
    const char* outcome = !sent ? "ended in the block" : found ? "sent and found" : "sent and not found";
    if (sent && sent_at >= entry->request_cycle)
      TB_ERROR("round %d: SQ 1 CID %u, waiting when its Abort arrived, was sent in cycle %" PRIu64
               ", after the kind-1 request in cycle %" PRIu64,
               round, cid, sent_at, entry->request_cycle);
    if (sent && !target_seen.ftl_completed)
      TB_ERROR("round %d: SQ 1 CID %u reached the FTL but completed ahead of its FTL completion", round, cid);
    Status want = generic(sc::kAbortRequested);
    if (sent && !found) want = target_seen.ftl_status.value_or(generic(sc::kSuccess));
    if (!target_cqe.status.same_code(want))
      TB_ERROR("round %d: SQ 1 CID %u %s, status sct %u sc 0x%02x, expected sct %u sc 0x%02x", round, cid, outcome,
               target_cqe.status.sct, target_cqe.status.sc, want.sct, want.sc);

    // The CID again, while the Abort waits for the FTL
    if (!stall_behind_filler(env)) return false;
    RefModel::Command& reuse = flush(env, 1, cid);
    if (sent) reuse.abort_requested = true;
    env.driver->ring(1);
    if (!wait_fetched(env, 1, cid)) return false;
    env.run(1000);
    resume(env);
    Cqe reuse_cqe;
    if (!env.wait_cqe(1, cid, 100000, &reuse_cqe)) {
      TB_ERROR("round %d: no CQE for the CID reused while the Abort is outstanding", round);
      return false;
    }
    const AbortWatch::Seen& reuse_seen = watch.cqes[RefModel::key(1, cid)];
    bool killed = reuse_cqe.status.same_code(generic(sc::kAbortRequested));
    if (killed && !sent)
      TB_ERROR("round %d: the reused SQ 1 CID %u was killed by the Abort that had already ended its target in the "
               "block",
               round, cid);
    else if (killed && reuse_seen.reached_ftl)
      TB_ERROR("round %d: the reused SQ 1 CID %u reached the FTL after the kind-1 request and still ended with Command "
               "Abort Requested",
               round, cid);
    else if (!killed && !reuse_cqe.status.ok())
      TB_ERROR("round %d: the reused SQ 1 CID %u ended with sct %u sc 0x%02x, expected success%s", round, cid,
               reuse_cqe.status.sct, reuse_cqe.status.sc, sent ? " or Command Abort Requested" : "");
    else if (!killed && !reuse_seen.reached_ftl)
      TB_ERROR("round %d: the reused SQ 1 CID %u never reached the FTL", round, cid);
    if (!watch.outstanding(abort))
      TB_ERROR("round %d: the Abort completed while the FTL held its answer", round);

    // The Abort's DW0 follows from the outcome
    std::vector<uint32_t> dw0 = {sent && !found ? 1u : 0u};
    if (sent && !found && killed) dw0 = {0, 1};
    if (RefModel::Command* of_abort = env.ref->find(0, abort)) of_abort->dw0_legal = dw0;
    env.ftl->hold_abort_answers = false;
    Cqe abort_cqe;
    if (!env.wait_cqe(0, abort, 100000, &abort_cqe)) {
      TB_ERROR("round %d: no CQE for the Abort of SQ 1 CID %u", round, cid);
      return false;
    }
    if (!abort_cqe.status.ok())
      TB_ERROR("round %d: Abort of SQ 1 CID %u ended with sct %u sc 0x%02x", round, cid, abort_cqe.status.sct,
               abort_cqe.status.sc);
    if (std::find(dw0.begin(), dw0.end(), abort_cqe.dw0) == dw0.end())
      TB_ERROR("round %d: Abort of SQ 1 CID %u (target %s, reuse %s) DW0 %u, expected %u", round, cid, outcome,
               killed ? "killed" : "run", abort_cqe.dw0, dw0.front());
    if (sent && watch.record(abort)->found != found)
      TB_ERROR("round %d: SQ 1 CID %u %s, but the FTL answered found %d", round, cid, outcome,
               int(watch.record(abort)->found));
    std::printf("abort_hit_once round %d: the target %s, the reused CID %s\n", round, outcome,
                killed ? "killed in the block" : "ran at the FTL");
    if (!env.wait_idle(300000)) return false;
  }
  return finish(env);
}

// ABORT: FOUND ANSWER
// The FTL finds the target and ends it, and only then answers. Host writes are stalled from before the answer, so
// the Abort's CQE waits. The same CID, submitted again and waiting in the block after the answer, must run.
bool test_abort_found_once(Env& env, const Args&) {
  if (!start(env, 2, 32)) return false;
  AbortWatch watch(env);
  double aw_ready = env.mem->config.aw_ready;
  for (int round = 0; round < 3; ++round) {
    env.ftl->hold_completions = true;
    env.ftl->hold_abort_answers = true;
    RefModel::Command& target = flush(env, 1);
    uint16_t cid = target.cid;
    env.driver->ring(1);
    if (!env.run_until([&] { return env.ref->find(1, cid) && env.ref->find(1, cid)->ftl_seen; }, 50000,
                       "the FTL to take the target"))
      return false;
    env.run(env.rng.range(0, 500));
    env.ref->find(1, cid)->forced = generic(sc::kAbortRequested);
    uint16_t abort = watch.submit(1, cid, {0});
    if (!expect(env, 1, cid, generic(sc::kAbortRequested), "the command the FTL ends on the abort request")) return false;

    env.mem->config.aw_ready = 0.0;
    env.ftl->hold_abort_answers = false;
    if (!env.run_until([&] { return watch.answered(abort); }, 50000, "the FTL's answer")) return false;
    bool found = false;
    for (const AbortWatch::Abort& entry : watch.aborts)
      if (entry.cid == abort) found = entry.found;
    if (!found) TB_ERROR("round %d: the FTL answered the Abort not found", round);
    env.run(50);

    if (!stall_behind_filler(env)) return false;
    flush(env, 1, cid);
    env.driver->ring(1);
    if (!wait_fetched(env, 1, cid)) return false;
    env.run(env.rng.range(0, 1000));
    env.ftl->hold_completions = false;
    resume(env);
    env.run_until(
        [&] {
          RefModel::Command* cmd = env.ref->find(1, cid);
          return !cmd || cmd->ftl_status.has_value();
        },
        20000, "the reused CID to be completed by the FTL");
    env.mem->config.aw_ready = aw_ready;
    if (!expect(env, 1, cid, generic(sc::kSuccess), "the CID reused after the found answer")) return false;
    if (!watch.cqes[RefModel::key(1, cid)].reached_ftl)
      TB_ERROR("round %d: the reused SQ 1 CID %u never reached the FTL", round, cid);
    if (!expect(env, 0, abort, generic(sc::kSuccess), "Abort of the command the FTL held")) return false;
    if (!env.wait_idle(300000)) return false;
  }
  return finish(env);
}

// Four flushes of SQ 1 taken and held by the FTL, which holds its kind-1 answers as well
bool hold_four_flushes(Env& env, std::vector<uint16_t>& targets) {
  env.ftl->hold_completions = true;
  env.ftl->hold_abort_answers = true;
  for (int i = 0; i < 4; ++i) targets.push_back(flush(env, 1).cid);
  env.driver->ring(1);
  return env.run_until(
      [&] {
        for (uint16_t cid : targets)
          if (!env.ref->find(1, cid) || !env.ref->find(1, cid)->ftl_seen) return false;
        return true;
      },
      50000, "the FTL to take four flushes");
}

// ABORT: TABLE OF FOUR
// With four Aborts waiting for the FTL, a fifth names a waiting command. It must end with Abort Command Limit
// Exceeded at once, ask the FTL nothing and leave its target to run. Once the four are done, an Abort is taken again.
bool test_abort_limit(Env& env, const Args&) {
  if (!start(env, 2, 32)) return false;
  AbortWatch watch(env);
  for (int round = 0; round < 2; ++round) {
    std::vector<uint16_t> targets;
    if (!hold_four_flushes(env, targets)) return false;
    std::vector<uint16_t> aborts;
    for (uint16_t cid : targets) {
      env.ref->find(1, cid)->forced = generic(sc::kAbortRequested);
      aborts.push_back(watch.submit(1, cid, {0}));
    }
    if (!env.run_until(
            [&] {
              for (uint16_t cid : aborts)
                if (!watch.requested(cid)) return false;
              return true;
            },
            50000, "four kind-1 requests"))
      return false;

    if (!stall_behind_filler(env)) return false;
    RefModel::Command& spared = any_command(env, 1);
    uint16_t spared_cid = spared.cid;
    env.driver->ring(1);
    if (!wait_fetched(env, 1, spared_cid)) return false;
    uint16_t fifth = watch.submit(1, spared_cid, {0, 1}, true);
    if (!expect(env, 0, fifth, specific(sc::kAbortLimit), "fifth Abort with four outstanding", 30000)) return false;
    env.ftl->hold_completions = false;
    resume(env);
    if (!expect(env, 1, spared_cid, generic(sc::kSuccess), "the target of the refused Abort")) return false;
    if (!watch.cqes[RefModel::key(1, spared_cid)].reached_ftl)
      TB_ERROR("round %d: the target of the refused Abort never reached the FTL", round);
    env.ftl->hold_abort_answers = false;
    for (uint16_t cid : aborts)
      if (!expect(env, 0, cid, generic(sc::kSuccess), "Abort answered by the FTL")) return false;
    for (uint16_t cid : targets)
      if (!expect(env, 1, cid, generic(sc::kAbortRequested), "a target the FTL found")) return false;
    if (!env.wait_idle(300000)) return false;

    // The table is empty again
    if (!stall_behind_filler(env)) return false;
    RefModel::Command& victim = any_command(env, 1);
    uint16_t victim_cid = victim.cid;
    victim.forced = generic(sc::kAbortRequested);
    env.driver->ring(1);
    if (!wait_fetched(env, 1, victim_cid)) return false;
    // The target can only be ended in the block once the Abort has been fetched
    uint16_t again = watch.submit(1, victim_cid, {0});
    if (!wait_fetched(env, 0, again)) return false;
    resume(env);
    if (!expect(env, 0, again, generic(sc::kSuccess), "Abort after the table emptied") ||
        !expect(env, 1, victim_cid, generic(sc::kAbortRequested), "the waiting target of that Abort"))
      return false;
    if (!env.wait_idle(300000)) return false;
  }
  return finish(env);
}

// ABORT: ANSWERS AND NOT FOUND
// Four Aborts at a time, answered 0 to 1,500 cycles after their requests: a command held by the FTL, one waiting in
// the block, one already completed, and one naming an SQ that was never created. Each Abort of an SQID up to the
// queue pair count must ask the FTL once from a slot nobody else holds and complete only after the answer, and one of
// an SQID past the count must ask nothing. With `alias_sq` set, the held and the waiting command are named only with
// that SQID, which is past the count, so they are not found and must run.
bool abort_batches(Env& env, AbortWatch& watch, int rounds, const std::function<uint16_t(int)>& alias_sq) {
  uint64_t seen = 0, release = 0;
  watch.each_cycle = [&] {
    if (watch.requests != seen) {
      seen = watch.requests;
      release = env.cycle + env.rng.range(0, 1500);
      env.ftl->hold_abort_answers = true;
    }
    if (env.ftl->hold_abort_answers && env.cycle >= release) env.ftl->hold_abort_answers = false;
  };
  const uint16_t absent_sq = 3;
  for (int round = 0; round < rounds; ++round) {
    load(env, 2, 6);
    RefModel::Command& done = any_command(env, 2);
    uint16_t done_cid = done.cid;
    env.driver->ring(2);
    if (!expect(env, 2, done_cid, generic(sc::kSuccess), "a command completed before its Abort")) return false;
    if (!env.wait_idle(300000)) return false;

    env.ftl->hold_completions = true;
    uint16_t held = flush(env, 1).cid;
    env.driver->ring(1);
    if (!env.run_until([&] { return env.ref->find(1, held)->ftl_seen; }, 50000, "the FTL to take a flush"))
      return false;
    if (!stall_behind_filler(env)) return false;
    RefModel::Command& waiting = any_command(env, 1);
    uint16_t waiting_cid = waiting.cid;
    uint16_t target_sq = alias_sq ? alias_sq(round) : 1;
    Status outcome = target_sq == 1 ? generic(sc::kAbortRequested) : generic(sc::kSuccess);
    waiting.forced = outcome;
    env.ref->find(1, held)->forced = outcome;
    env.driver->ring(1);
    if (!wait_fetched(env, 1, waiting_cid)) return false;

    // With aliases: the last SQID inside the count, the first past it and the last of all
    const uint16_t io_queues = uint16_t(env.build.io_queues);
    const uint16_t nowhere_sqs[] = {alias_sq ? io_queues : absent_sq, alias_sq ? uint16_t(io_queues + 1) : uint16_t(0),
                                    0xffff};
    uint16_t nowhere_sq = nowhere_sqs[round % 3];
    // On SQ 0, far from the CIDs the Aborts take
    uint16_t nowhere_cid = nowhere_sq ? uint16_t(env.rng.range(0, 0xffff)) : uint16_t(env.driver->sqs[0].next_cid + 0x8000);
    std::vector<std::pair<uint16_t, uint16_t>> cases = {
        {target_sq, held}, {target_sq, waiting_cid}, {2, done_cid}, {nowhere_sq, nowhere_cid}};
    for (size_t i = cases.size() - 1; i > 0; --i) std::swap(cases[i], cases[env.rng.range(0, i)]);
    std::vector<uint16_t> aborts;
    for (const auto& c : cases) {
      bool hit = c.first == 1;
      aborts.push_back(watch.submit(c.first, c.second, {hit ? 0u : 1u}));
      env.run(env.rng.range(0, 200));
    }
    env.run(env.rng.range(0, 800));
    resume(env);
    for (uint16_t cid : aborts)
      if (!expect(env, 0, cid, generic(sc::kSuccess), "Abort")) return false;
    env.ftl->hold_completions = false;
    if (target_sq != 1)
      for (const AbortWatch::Abort& abort : watch.aborts)
        if (!abort.refused && (abort.sqid == target_sq || abort.sqid == nowhere_sq) && abort.cid >= aborts.front() &&
            abort.cid <= aborts.back())
          std::printf("abort_sqid_past round %d: the Abort of SQ %u CID %u %s\n", round, abort.sqid, abort.target,
                      abort.requests ? ("asked the FTL about SQ " + std::to_string(abort.request_sqid)).c_str()
                                     : "sent no request");

    // The reference model takes Command Abort Requested from an FTL that was asked, so the outcome is checked here.
    char what[96];
    std::snprintf(what, sizeof what, "round %d: SQ 1 CID %u named by Aborts of SQ %u", round, held, target_sq);
    if (!expect(env, 1, held, outcome, what)) return false;
    std::snprintf(what, sizeof what, "round %d: SQ 1 CID %u named by Aborts of SQ %u", round, waiting_cid, target_sq);
    if (!expect(env, 1, waiting_cid, outcome, what)) return false;
    if (!env.wait_idle(300000)) return false;
  }
  watch.each_cycle = nullptr;
  env.ftl->hold_abort_answers = false;
  return true;
}

// The SQ that was never created is SQ 3, SQ 0 and SQ 65,535 in turn.
bool test_abort_answer_wait(Env& env, const Args&) {
  if (!start(env, 2, 32)) return false;
  AbortWatch watch(env);
  if (!abort_batches(env, watch, 6, nullptr)) return false;
  return finish(env);
}

// Four flushes of SQ 1 are held by the FTL, which holds its kind-1 answers too, and three of them are aborted. With
// the FTL port stalled, an Abort of SQ `past_sq` that names the fourth must complete with DW0 = 1 and leave it alone.
// Then the fourth is aborted through SQ 1, and once its request is taken a second Abort of `past_sq` finds four
// outstanding and must end with Abort Command Limit Exceeded.
bool past_beside_limit(Env& env, AbortWatch& watch, uint16_t past_sq) {
  std::vector<uint16_t> targets;
  if (!hold_four_flushes(env, targets)) return false;
  std::vector<uint16_t> aborts;
  for (int i = 0; i < 3; ++i) {
    env.ref->find(1, targets[i])->forced = generic(sc::kAbortRequested);
    aborts.push_back(watch.submit(1, targets[i], {0}));
  }
  if (!env.run_until(
          [&] {
            for (uint16_t cid : aborts)
              if (!watch.requested(cid)) return false;
            return true;
          },
          50000, "three kind-1 requests"))
    return false;

  // Past the count, three outstanding
  stall(env);
  uint16_t lone = watch.submit(past_sq, targets[3], {1});
  char what[96];
  std::snprintf(what, sizeof what, "Abort of SQ %u with three outstanding and the FTL port stalled", past_sq);
  if (!expect(env, 0, lone, generic(sc::kSuccess), what, 30000)) return false;
  env.run(500);
  RefModel::Command* fourth = env.ref->find(1, targets[3]);
  if (!fourth || fourth->abort_requested)
    TB_ERROR("SQ 1 CID %u was ended by the Abort of SQ %u", targets[3], past_sq);
  resume(env);

  // Past the count, four outstanding
  if (fourth) fourth->forced = generic(sc::kAbortRequested);
  aborts.push_back(watch.submit(1, targets[3], {0}));
  if (!env.run_until([&] { return watch.requested(aborts.back()); }, 50000, "the fourth kind-1 request")) return false;
  uint16_t refused = watch.submit(past_sq, targets[3], {0, 1}, true);
  std::snprintf(what, sizeof what, "Abort of SQ %u with four outstanding", past_sq);
  if (!expect(env, 0, refused, specific(sc::kAbortLimit), what, 30000)) return false;

  env.ftl->hold_abort_answers = false;
  for (uint16_t cid : aborts)
    if (!expect(env, 0, cid, generic(sc::kSuccess), "Abort answered by the FTL")) return false;
  for (uint16_t cid : targets)
    if (!expect(env, 1, cid, generic(sc::kAbortRequested), "a target the FTL found")) return false;
  env.ftl->hold_completions = false;
  return env.wait_idle(300000);
}

// The held and waiting commands of SQ 1 named through SQIDs whose low bits are 1: the first power of two past the
// I/O queue count plus 1 (129 on the client, 17 on boot), 257 and 32,769. Beside them, the SQ that was never created
// is the last SQ inside the count, the first past it and SQ 65,535 in turn. Then an SQID past the count beside three
// and beside four outstanding Aborts.
bool test_abort_sqid_past(Env& env, const Args&) {
  if (!start(env, 2, 32)) return false;
  AbortWatch watch(env);
  uint16_t first_past = 1;
  while (first_past <= uint16_t(env.build.io_queues)) first_past = uint16_t(first_past << 1);
  const uint16_t alias_sqs[] = {uint16_t(first_past + 1), 0x101, 0x8001};
  if (!abort_batches(env, watch, 3, [&](int round) { return alias_sqs[round]; })) return false;
  for (uint16_t past_sq : {uint16_t(env.build.io_queues + 1), uint16_t(first_past + 1)})
    if (!past_beside_limit(env, watch, past_sq)) return false;
  return finish(env);
}

// ABORT PAST THE COUNT BEHIND A FULL FTL PORT
// A flush of SQ 2 stands offered at the stalled FTL port and 6 to 10 commands of SQ 1 are fetched and wait behind it.
// An Abort of SQ 1 names one of them, so its kind-1 request cannot leave, and 300 to 600 cycles after it was fetched
// an Abort of SQ `past_sq` names another. The port stays stalled for 3,000 cycles from that Abort, which completes
// with success and DW0 = 1 either within 2,000 of them or, because admin commands are checked one at a time, within
// 200 cycles of the kind-1 request of the first Abort. The round fails if the first Abort was not fetched, or a
// descriptor or a kind-1 request was taken, before the release. After it, the first Abort must ask the FTL once and end
// its target with Command Abort Requested, and every other command must succeed.
bool past_behind_full(Env& env, AbortWatch& watch, uint16_t past_sq, int round) {
  const uint64_t bound = 2000, stall_cycles = 3000;
  env.ftl->hold_completions = true;
  stall(env);
  uint16_t filler = flush(env, 2).cid;
  env.driver->ring(2);
  if (!wait_offered(env, 2, filler)) return false;
  std::vector<uint16_t> waiting;
  for (int i = env.rng.range(6, 10); i > 0; --i) waiting.push_back(any_command(env, 1).cid);
  env.driver->ring(1);
  for (uint16_t cid : waiting)
    if (!wait_fetched(env, 1, cid)) return false;
  if (!offered(env, 2, filler)) {
    TB_ERROR("round %d: the filler of SQ 2 left the stalled FTL port", round);
    return false;
  }

  // The Abort inside the count
  size_t pick = size_t(env.rng.range(0, waiting.size() - 1));
  uint16_t target = waiting[pick];
  uint16_t spared = waiting[(pick + 1) % waiting.size()];
  env.ref->find(1, target)->forced = generic(sc::kAbortRequested);
  uint64_t requests_before = watch.requests;
  uint16_t inside = watch.submit(1, target, {0});
  if (!env.run_until([&] { return fetched(env, 0, inside); }, 50000, "the Abort of SQ 1 to be fetched")) return false;
  if (!hold_offer(env, 2, filler, uint64_t(env.rng.range(300, 600)), round)) return false;

  // The Abort past the count
  uint16_t past = watch.submit(past_sq, spared, {1});
  uint64_t submitted = env.cycle;
  if (!hold_offer(env, 2, filler, stall_cycles, round)) return false;
  auto past_cqe = watch.cqes.find(RefModel::key(0, past));
  bool past_in_stall = past_cqe != watch.cqes.end();
  if (!past_in_stall) {
    if (!fetched(env, 0, past))
      TB_ERROR("round %d: the Abort of SQ %u was not fetched %" PRIu64 " cycles after it was rung", round, past_sq,
               stall_cycles);
  } else if (past_cqe->second.aw - submitted > bound) {
    TB_ERROR("round %d: the Abort of SQ %u completed %" PRIu64 " cycles after it was rung, past the bound of %" PRIu64,
             round, past_sq, past_cqe->second.aw - submitted, bound);
  } else {
    std::printf("abort_past_behind_full round %d: the Abort of SQ %u completed %" PRIu64 " cycles after it was rung\n",
                round, past_sq, past_cqe->second.aw - submitted);
  }

  // Nothing may have left the stalled port
  if (watch.requests != requests_before)
    TB_ERROR("round %d: %" PRIu64 " kind-1 requests taken while FTL ready was low", round,
             watch.requests - requests_before);
  for (uint16_t cid : waiting)
    if (watch.sent_cycle(1, cid))
      TB_ERROR("round %d: SQ 1 CID %u was taken while FTL ready was low", round, cid);
  if (!watch.outstanding(inside))
    TB_ERROR("round %d: the Abort of SQ 1 completed while its kind-1 request could not leave", round);
  uint64_t release = env.cycle;
  resume(env);

  // After the release
  if (!expect(env, 0, inside, generic(sc::kSuccess), "Abort of a command waiting behind the stalled port") ||
      !expect(env, 1, target, generic(sc::kAbortRequested), "the target of the Abort of SQ 1"))
    return false;
  const AbortWatch::Abort* of_inside = watch.record(inside);
  if (of_inside->requests && of_inside->request_cycle < release)
    TB_ERROR("round %d: the kind-1 request of the Abort of SQ 1 was taken in cycle %" PRIu64 ", before the release "
             "in cycle %" PRIu64,
             round, of_inside->request_cycle, release);
  uint64_t target_sent = watch.sent_cycle(1, target);
  if (target_sent && of_inside->requests && target_sent >= of_inside->request_cycle)
    TB_ERROR("round %d: SQ 1 CID %u was sent in cycle %" PRIu64 ", after its Abort's kind-1 request in cycle %" PRIu64,
             round, target, target_sent, of_inside->request_cycle);
  if (target_sent && !of_inside->found)
    TB_ERROR("round %d: SQ 1 CID %u was sent ahead of its Abort's kind-1 request but the FTL answered not found", round,
             target);
  env.ftl->hold_completions = false;
  if (!expect(env, 2, filler, generic(sc::kSuccess), "the filler of SQ 2")) return false;
  for (uint16_t cid : waiting) {
    if (cid == target) continue;
    char what[96];
    std::snprintf(what, sizeof what, "round %d: SQ 1 CID %u, named by the Abort of SQ %u", round, cid, past_sq);
    if (!expect(env, 1, cid, generic(sc::kSuccess), what)) return false;
    if (!watch.cqes[RefModel::key(1, cid)].reached_ftl)
      TB_ERROR("round %d: SQ 1 CID %u completed without reaching the FTL", round, cid);
  }
  if (!expect(env, 0, past, generic(sc::kSuccess), "Abort past the I/O queue pairs")) return false;
  if (!past_in_stall) {
    // It waited for the check of the first Abort, which ends when that Abort's kind-1 request is taken
    const uint64_t after_bound = 200;
    uint64_t past_aw = watch.cqes[RefModel::key(0, past)].aw;
    if (!of_inside->requests || past_aw < of_inside->request_cycle ||
        past_aw - of_inside->request_cycle > after_bound)
      TB_ERROR("round %d: the Abort of SQ %u completed in cycle %" PRIu64 ", not within %" PRIu64 " cycles after the "
               "kind-1 request of the Abort of SQ 1 (cycle %" PRIu64 ")",
               round, past_sq, past_aw, after_bound, of_inside->request_cycle);
    else
      std::printf("abort_past_behind_full round %d: the Abort of SQ %u completed %" PRIu64 " cycles after the kind-1 "
                  "request of the Abort of SQ 1\n",
                  round, past_sq, past_aw - of_inside->request_cycle);
  }
  const AbortWatch::Abort* of_past = watch.record(past);
  if (of_past->requests)
    TB_ERROR("round %d: the Abort of SQ %u sent %d kind-1 requests", round, past_sq, of_past->requests);
  return env.wait_idle(300000);
}

// SQ 129 on the client and 17 on boot, whose low bits name SQ 1, then SQ 65,535, twice each
bool test_abort_past_behind_full(Env& env, const Args&) {
  if (!start(env, 2, 32)) return false;
  AbortWatch watch(env);
  uint16_t first_past = 1;
  while (first_past <= uint16_t(env.build.io_queues)) first_past = uint16_t(first_past << 1);
  const uint16_t past_sqs[] = {uint16_t(first_past + 1), 0xffff};
  for (int round = 0; round < 4; ++round)
    if (!past_behind_full(env, watch, past_sqs[round % 2], round)) return false;
  return finish(env);
}

// ABORT IN A DRAIN
// The controller state after CSTS.RDY has fallen: no host request may follow, and the models drop the old enable.
void forget_enable(Env& env, AbortWatch& watch) {
  env.mem->enabled = false;
  env.mem->disabled_reason = "CSTS.RDY has fallen after a drain";
  if (!env.mem->idle()) TB_ERROR("drain ended with host requests still open");
  env.ftl->drain_finished();
  env.fw->give_up();
  env.driver->sqs.clear();
  env.driver->cqs.clear();
  env.driver->done.clear();
  env.mem->revoke_all();
  env.ref->clear_queues();
  env.drain_cycle = 0;
  for (auto& vector : env.ref->vectors)
    if (vector.programmed) env.mem->grant(vector.address, 4, kAccessWrite);
  env.ref->drain_ended();
  watch.forget();
}

// CC.EN clear with the FTL's abort answers held for 2,000 cycles. CSTS.RDY must not read 0 while a kind-1 request
// that the FTL has taken waits for its answer.
bool drain(Env& env, AbortWatch& watch, int round) {
  env.ftl->hold_abort_answers = true;
  env.write_cc(kCcIdle);
  resume(env);
  uint64_t release = env.cycle + 2000;
  uint64_t start = env.cycle;
  for (;;) {
    if (env.cycle >= release) env.ftl->hold_abort_answers = false;
    uint64_t read = env.cycle;
    uint32_t csts = env.bar_read32(bar::kCsts);
    if (!(csts & 1)) {
      for (const AbortWatch::Abort& abort : watch.aborts)
        if (abort.requests && (!abort.answered || abort.answer_cycle >= read))
          TB_ERROR("round %d: CSTS.RDY read 0 in cycle %" PRIu64 " while the kind-1 request of the Abort CID %u, "
                   "taken in cycle %" PRIu64 ", had no answer",
                   round, read, abort.cid, abort.request_cycle);
      break;
    }
    if (env.cycle - start > 100000) {
      TB_ERROR("round %d: CSTS.RDY still 1 100,000 cycles after CC.EN was cleared, FTL holds %s", round,
               env.ftl->describe().c_str());
      return false;
    }
    env.run(16);
  }
  env.ftl->hold_abort_answers = false;
  env.ftl->hold_completions = false;
  forget_enable(env, watch);
  return true;
}

// Three drains with an Abort outstanding: its request taken by the FTL and the answer held (the target held by the
// FTL, or already completed), or its request held back at a stalled port. After each, the controller is enabled again
// and a command with the old target's SQ and CID waits in the block. No Abort of the old enable may kill it.
bool test_abort_drain(Env& env, const Args&) {
  if (!start(env, 2, 32)) return false;
  AbortWatch watch(env);
  for (int round = 0; round < 3; ++round) {
    load(env, 2, 8);
    uint16_t target = 0;
    env.ftl->hold_abort_answers = true;
    if (round == 0) {
      env.ftl->hold_completions = true;
      target = flush(env, 1).cid;
      env.driver->ring(1);
      if (!env.run_until([&] { return env.ref->find(1, target)->ftl_seen; }, 50000, "the FTL to take a flush"))
        return false;
      uint16_t abort = watch.submit(1, target, {0});
      if (!env.run_until([&] { return watch.requested(abort); }, 50000, "the kind-1 request")) return false;
    } else if (round == 1) {
      if (!env.wait_idle(300000) || !stall_behind_filler(env)) return false;
      target = any_command(env, 1).cid;
      env.driver->ring(1);
      if (!wait_fetched(env, 1, target)) return false;
      watch.submit(1, target, {0});
      env.run(env.rng.range(300, 1500));
    } else {
      target = any_command(env, 1).cid;
      env.driver->ring(1);
      if (!expect(env, 1, target, generic(sc::kSuccess), "a command completed before its Abort")) return false;
      uint16_t abort = watch.submit(1, target, {1});
      if (!env.run_until([&] { return watch.requested(abort); }, 50000, "the kind-1 request")) return false;
    }
    env.run(env.rng.range(0, 300));
    if (!drain(env, watch, round)) return false;

    if (!env.enable() || !create_pairs(env, 2, 32)) return false;
    if (!stall_behind_filler(env)) return false;
    flush(env, 1, target);
    env.driver->ring(1);
    if (!wait_fetched(env, 1, target)) return false;
    env.run(500);
    resume(env);
    if (!expect(env, 1, target, generic(sc::kSuccess), "the old target's SQ and CID after the drain")) return false;
    if (!watch.cqes[RefModel::key(1, target)].reached_ftl)
      TB_ERROR("round %d: SQ 1 CID %u of the new enable never reached the FTL", round, target);
    load(env, 1, 6);
    load(env, 2, 6);
    if (!env.wait_idle(300000)) return false;
  }
  return finish(env);
}

// ABORT: THE ANSWER AROUND THE TARGET'S DISPATCH
// A flush of SQ 1 has its SQE read held for 800 cycles, and its Abort is rung once that read is on the bus, so the
// kind-1 request is taken while the entry is still out and the FTL answers not found. The answer is held and let go
// in a cycle that steps by one from round to round, from before the entry arrives to past the cycle in which the
// first round offered the target's descriptor. That first round lets the answer go at once and measures the window.
// Each round must give one row of the table, and the target exactly one CQE:
//
//   ended in the block         never offered on the FTL port, Command Abort Requested, DW0 0
//   sent ahead of the request  the FTL's status and DW0 1, or Command Abort Requested and DW0 0 if found
//   sent after the answer      the FTL's status, DW0 1, like any command reaching dispatch after the Abort's entry ends
//
// A descriptor offered from the cycle of the kind-1 request up to the cycle its answer is taken is an error. The sweep
// must show the race: a round that ended the target in the block, with the answer before the target's CQE and one
// cycle later than in a round that sent it, so that the answer met the target at dispatch.
constexpr uint64_t kRaceRead = 800;  // cycles until the target's SQE read may return
constexpr uint64_t kQuickRead = 20;  // admin SQE reads
constexpr int64_t kRaceMargin = 6;   // rounds either side of the window

struct RaceRound {
  enum Row { kNone, kEnded, kSentAhead, kSentAfter, kSentInside };
  Row row = kNone;
  uint64_t read = 0;     // AR handshake of the target's SQE read
  uint64_t arrived = 0;  // last beat of the target's entry
  uint64_t request = 0, answer = 0;
  uint64_t offer = 0;    // first cycle the target's descriptor was offered, 0 if never
  uint64_t target_aw = 0;
  uint32_t dw0 = 0;
  Status status;
  bool found = false;
  int cqes = 0;
  int64_t lead() const { return int64_t(answer) - int64_t(arrived); }
  const char* name() const {
    switch (row) {
      case kEnded: return "ended in the block";
      case kSentAhead:
        return found ? "sent ahead of the kind-1 request, found" : "sent ahead of the kind-1 request, not found";
      case kSentAfter: return "sent after the answer";
      case kSentInside: return "sent after the kind-1 request, before its answer";
      default: return "no outcome";
    }
  }
};

// The answer is offered `shift` cycles after the first cycle in which the target's read may return.
bool race_round(Env& env, AbortWatch& watch, int round, int64_t shift, RaceRound& out) {
  out = RaceRound();
  env.on_host_ar = [&](const AxiAx& ax, uint64_t cycle) {
    if (is_sqe_id(ax.id) && env.ref->sq_of(ax.addr) == 1 && !out.read) out.read = cycle;
  };
  env.ftl->hold_abort_answers = true;
  RefModel::Command& target = flush(env, 1);
  uint16_t cid = target.cid;
  uint32_t key = RefModel::key(1, cid);
  target.abort_requested = true;
  env.driver->ring(1);
  if (!env.run_until([&] { return out.read != 0; }, 5000, "the SQE read of the target")) return false;
  uint16_t abort = watch.submit(1, cid, {0, 1});
  int64_t release = int64_t(out.read + kRaceRead) + shift;
  watch.each_cycle = [&] {
    RefModel::Command* cmd = env.ref->find(1, cid);
    if (!out.arrived && cmd && cmd->sqe_returned) out.arrived = cmd->sqe_returned;
    if (!out.offer && offered(env, 1, cid)) out.offer = env.cycle;
    if (env.ftl->hold_abort_answers && watch.requested(abort) && int64_t(env.cycle) + 1 >= release)
      env.ftl->hold_abort_answers = false;
  };
  Cqe target_cqe, abort_cqe;
  bool done = env.wait_cqe(1, cid, 30000, &target_cqe) && env.wait_cqe(0, abort, 30000, &abort_cqe);
  if (done) env.run(300);
  watch.each_cycle = nullptr;
  env.on_host_ar = nullptr;
  env.ftl->hold_abort_answers = false;
  if (!done) {
    TB_ERROR("round %d: no CQE for SQ 1 CID %u or for its Abort", round, cid);
    return false;
  }

  const AbortWatch::Abort* entry = watch.record(abort);
  const AbortWatch::Seen& seen = watch.cqes[key];
  out.request = entry->request_cycle;
  out.answer = entry->answer_cycle;
  out.found = entry->found;
  out.dw0 = abort_cqe.dw0;
  out.status = target_cqe.status;
  out.target_aw = seen.aw;
  out.cqes = watch.completions[key];
  if (out.cqes != 1) TB_ERROR("round %d: SQ 1 CID %u has %d CQEs, expected exactly one", round, cid, out.cqes);
  if (entry->requests != 1 || !entry->answered) return false;  // reported by the monitor
  if (!out.arrived || out.request >= out.arrived) {
    TB_ERROR("round %d: the kind-1 request in cycle %" PRIu64 " was not taken before the target's entry arrived in "
             "cycle %" PRIu64 ", so the round does not set up the race",
             round, out.request, out.arrived);
    return false;
  }

  // Row of the table
  bool bit = out.dw0 & 1;
  Status ftl = seen.ftl_status.value_or(generic(sc::kSuccess));
  Status want_status = ftl;
  bool want_bit = true;
  if (!out.offer) {
    out.row = RaceRound::kEnded;
    want_status = generic(sc::kAbortRequested);
    want_bit = false;
    if (seen.reached_ftl) TB_ERROR("round %d: SQ 1 CID %u reached the FTL without being offered", round, cid);
  } else if (out.offer < out.request) {
    out.row = RaceRound::kSentAhead;
    if (out.found) want_status = generic(sc::kAbortRequested);
    want_bit = !out.found;
  } else if (out.offer > out.answer) {
    out.row = RaceRound::kSentAfter;
    if (out.found) TB_ERROR("round %d: the FTL found SQ 1 CID %u, which it took after the answer", round, cid);
  } else {
    out.row = RaceRound::kSentInside;
    TB_ERROR("round %d: SQ 1 CID %u was offered on the FTL port in cycle %" PRIu64 ", after the kind-1 request in "
             "cycle %" PRIu64 " and not after its answer in cycle %" PRIu64,
             round, cid, out.offer, out.request, out.answer);
  }
  if (out.row != RaceRound::kSentInside) {
    if (!out.status.same_code(want_status))
      TB_ERROR("round %d: SQ 1 CID %u %s, status sct %u sc 0x%02x, expected sct %u sc 0x%02x", round, cid, out.name(),
               out.status.sct, out.status.sc, want_status.sct, want_status.sc);
    if (bit != want_bit)
      TB_ERROR("round %d: SQ 1 CID %u %s with the answer taken %+" PRId64 " cycles from its entry's arrival, but the "
               "Abort's DW0 bit 0 is %d",
               round, cid, out.name(), out.lead(), int(bit));
  }
  std::printf("abort_finish_race round %2d: answer %+3" PRId64 " cycles from the entry's arrival, target %s, sct %u sc "
              "0x%02x, Abort DW0 %u\n",
              round, out.lead(), out.name(), out.status.sct, out.status.sc, out.dw0);
  return env.wait_idle(100000);
}

bool test_abort_finish_race(Env& env, const Args&) {
  if (!start(env, 1, 32)) return false;
  AbortWatch watch(env);
  env.ftl->config.cmd_ready = 1.0;
  env.mem->config.ar_ready = 1.0;
  env.mem->config.r_gap = 0;
  env.mem->read_latency_hook = [&env](const AxiAx& ax, uint64_t latency) -> uint64_t {
    if (!is_sqe_id(ax.id)) return latency;
    return env.ref->sq_of(ax.addr) == 1 ? kRaceRead : kQuickRead;
  };

  // The window: the answer given at once, so the target goes out once it has arrived
  std::vector<RaceRound> rounds(1);
  if (!race_round(env, watch, 0, -int64_t(kRaceRead), rounds[0])) return false;
  const RaceRound first = rounds[0];
  if (first.row != RaceRound::kSentAfter) {
    TB_ERROR("round 0: with the answer given at once the target was %s, so the window cannot be measured",
             first.name());
    return false;
  }
  int64_t window = int64_t(first.offer) - int64_t(first.arrived);
  int64_t lag = int64_t(first.arrived) - int64_t(first.read + kRaceRead);
  std::printf("abort_finish_race: the target was offered %" PRId64 " cycles after its entry arrived\n", window);
  if (window < 0 || window > 40) {
    TB_ERROR("the target was offered %" PRId64 " cycles after its entry arrived, outside the sweep's reach", window);
    return false;
  }

  // The sweep
  for (int64_t lead = -kRaceMargin; lead <= window + kRaceMargin; ++lead) {
    rounds.emplace_back();
    if (!race_round(env, watch, int(rounds.size() - 1), lead + lag, rounds.back())) return false;
  }
  int race = -1;
  for (size_t a = 0; a < rounds.size() && race < 0; ++a) {
    const RaceRound& ended = rounds[a];
    if (ended.row != RaceRound::kEnded || ended.answer >= ended.target_aw) continue;
    for (const RaceRound& sent : rounds)
      if (sent.row == RaceRound::kSentAfter && sent.lead() + 1 == ended.lead()) race = int(a);
  }
  if (race < 0)
    TB_ERROR("no round ended the target in the block with the answer one cycle later than in a round that sent it, "
             "so the sweep never met the target at dispatch");
  else
    std::printf("abort_finish_race: round %d met the target at dispatch, answer %+" PRId64 " cycles from its entry's "
                "arrival\n",
                race, rounds[size_t(race)].lead());
  env.mem->read_latency_hook = nullptr;
  return finish(env);
}

// DELETE I/O SQ: WAITING FOR THE OTHER QUEUES
// Reads of SQ 2 are fetched first and held at the FTL, then commands of SQ 1, and SQ 1 is deleted. SQ 3 is rung
// after the Delete and must run meanwhile. The Delete's CQE must follow every CQE of SQ 2.
bool test_delete_sq_wait_all(Env& env, const Args&) {
  if (!start(env, 3, 32)) return false;
  AbortWatch watch(env);
  for (int round = 0; round < 3; ++round) {
    bool hold_sq2 = true;
    env.ftl->may_transfer = [&](const RefModel::Command& cmd) { return cmd.sqid == 3 || (cmd.sqid == 2 && !hold_sq2); };
    std::vector<uint16_t> others;
    for (int i = 0; i < 3; ++i)
      others.push_back(env.post_rw(2, env.rng.chance(0.5) ? op::kRead : op::kWrite, 1, env.rng.range(0, 1u << 19),
                                   uint32_t(env.rng.range(0, 15)), 0).cid);
    env.driver->ring(2);
    if (!env.run_until(
            [&] {
              for (uint16_t cid : others)
                if (!env.ref->find(2, cid)->ftl_seen) return false;
              return true;
            },
            50000, "the FTL to take the commands of SQ 2"))
      return false;
    std::vector<uint16_t> victims;
    for (int i = 0; i < 4; ++i) victims.push_back(any_command(env, 1).cid);
    env.driver->ring(1);
    if (!env.run_until(
            [&] {
              for (uint16_t cid : victims) {
                RefModel::Command* cmd = env.ref->find(1, cid);
                if (cmd && !cmd->ftl_seen && !cmd->pred.local) return false;
              }
              return true;
            },
            50000, "the FTL to take the commands of SQ 1"))
      return false;
    env.run(env.rng.range(0, 500));

    uint16_t del = submit_admin(env, op::kDeleteSq, 1);
    env.ref->delete_sq_rung(1);
    load(env, 3, 6);
    std::vector<uint16_t> third;
    for (auto& kv : env.ref->commands)
      if (kv.second.sqid == 3) third.push_back(kv.second.cid);
    if (!env.run_until(
            [&] {
              for (uint16_t cid : third)
                if (env.ref->find(3, cid)) return false;
              for (uint16_t cid : victims)
                if (env.ref->find(1, cid)) return false;
              return true;
            },
            100000, "SQ 3 to run and SQ 1 to end while the Delete waits"))
      return false;
    env.run(3000);
    if (watch.cqes.count(RefModel::key(0, del)))
      TB_ERROR("round %d: the Delete I/O SQ CQE was issued while SQ 2 had commands outstanding at the FTL", round);
    hold_sq2 = false;
    if (!expect(env, 0, del, generic(sc::kSuccess), "Delete I/O SQ 1", 100000)) return false;
    uint64_t delete_aw = watch.cqes[RefModel::key(0, del)].aw;
    for (uint16_t cid : others) {
      auto it = watch.cqes.find(RefModel::key(2, cid));
      if (it == watch.cqes.end() || it->second.aw > delete_aw)
        TB_ERROR("round %d: SQ 2 CID %u was outstanding before SQ 1's last fetch but its CQE did not precede the "
                 "Delete's",
                 round, cid);
    }
    if (!env.wait_idle(300000)) return false;
    env.ftl->may_transfer = nullptr;
    if (!env.create_sq(1, 32, 1)) {
      TB_ERROR("Create I/O SQ 1 after its Delete failed");
      return false;
    }
  }
  return finish(env);
}

// DELETE I/O SQ: THE STATES OF ITS COMMANDS
// Host writes are stalled, so no CQE leaves. Flushes of SQ 1 complete at the FTL with a media status and wait to be
// posted, writes of SQ 1 are held by the FTL without transfers, and four flushes wait behind a stalled FTL port, one of
// them offered there. Then SQ 1 is deleted, and the Delete must be fetched while the port is still stalled, or the
// round fails. The waiting completions must keep the FTL's status and every other command of SQ 1 must end with
// Command Aborted due to SQ Deletion, once. The offered flush must reach the FTL ahead of the abort-SQ request. Each of
// the other three may end in the block or reach the FTL ahead of that request, never after it, and one that reached
// the FTL must end with the FTL's completion.
bool test_delete_sq_states(Env& env, const Args&) {
  if (!start(env, 2, 32)) return false;
  AbortWatch watch(env);
  double aw_ready = env.mem->config.aw_ready;
  const Status media{2, 0x81, false};  // Unrecovered Read Error
  for (int round = 0; round < 3; ++round) {
    std::set<uint16_t> posted_status;
    env.ftl->status_hook = [&](const RefModel::Command& cmd) {
      return cmd.sqid == 1 && posted_status.count(cmd.cid) ? media : Status{};
    };
    env.mem->config.aw_ready = 0.0;
    for (int i = 0; i < 3; ++i) {
      RefModel::Command& cmd = flush(env, 1);
      posted_status.insert(cmd.cid);
      cmd.forced = media;
    }
    env.driver->ring(1);
    if (!env.run_until(
            [&] {
              for (uint16_t cid : posted_status)
                if (!watch.ftl_completed.count(RefModel::key(1, cid))) return false;
              return true;
            },
            50000, "the FTL completions of three flushes"))
      return false;

    env.ftl->may_transfer = [](const RefModel::Command& cmd) { return cmd.sqid != 1; };
    env.ftl->hold_completions = true;
    std::vector<uint16_t> aborted;
    for (int i = 0; i < 3; ++i)
      aborted.push_back(env.post_rw(1, op::kWrite, 1, env.rng.range(0, 1u << 19), uint32_t(env.rng.range(0, 15)), 0).cid);
    env.driver->ring(1);
    if (!env.run_until(
            [&] {
              for (uint16_t cid : aborted)
                if (!env.ref->find(1, cid)->ftl_seen) return false;
              return true;
            },
            50000, "the FTL to take three writes of SQ 1"))
      return false;
    stall(env);
    std::vector<uint16_t> queued;
    for (int i = 0; i < 4; ++i) queued.push_back(flush(env, 1).cid);
    aborted.insert(aborted.end(), queued.begin(), queued.end());
    env.driver->ring(1);
    uint16_t offer = 0;
    if (!env.run_until(
            [&] {
              for (uint16_t cid : queued)
                if (offered(env, 1, cid)) {
                  offer = cid;
                  return true;
                }
              return false;
            },
            50000, "one of the four flushes offered at the FTL port"))
      return false;
    for (uint16_t cid : queued)
      if (!wait_fetched(env, 1, cid)) return false;
    for (uint16_t cid : aborted) env.ref->find(1, cid)->forced = generic(sc::kAbortSqDeleted);
    watch.abort_sq_sent.erase(1);

    uint16_t del = submit_admin(env, op::kDeleteSq, 1);
    env.ref->delete_sq_rung(1);
    if (!hold_offer(env, 1, offer, uint64_t(env.rng.range(1000, 3000)), round)) return false;
    if (!fetched(env, 0, del)) {
      TB_ERROR("round %d: the Delete I/O SQ was not fetched while the FTL port was stalled", round);
      return false;
    }
    for (uint16_t cid : posted_status)
      if (watch.cqes.count(RefModel::key(1, cid)))
        TB_ERROR("round %d: SQ 1 CID %u was posted before the Delete, with host writes stalled", round, cid);
    resume(env);
    env.run(env.rng.range(500, 2000));
    env.mem->config.aw_ready = aw_ready;
    if (!expect(env, 0, del, generic(sc::kSuccess), "Delete I/O SQ 1", 100000)) return false;
    for (uint16_t cid : posted_status)
      if (!watch.cqes.count(RefModel::key(1, cid))) TB_ERROR("round %d: SQ 1 CID %u has no CQE", round, cid);
    for (uint16_t cid : aborted)
      if (!watch.cqes.count(RefModel::key(1, cid))) TB_ERROR("round %d: SQ 1 CID %u has no CQE", round, cid);

    // Dispatch against the abort-SQ request
    auto abort_sq = watch.abort_sq_sent.find(1);
    if (abort_sq == watch.abort_sq_sent.end()) {
      TB_ERROR("round %d: no abort-SQ request for SQ 1 while the FTL held three of its writes", round);
      return false;
    }
    int reached = 0;
    for (uint16_t cid : aborted) {
      const AbortWatch::Seen& seen = watch.cqes[RefModel::key(1, cid)];
      uint64_t at = watch.sent_cycle(1, cid);
      if (at && at >= abort_sq->second)
        TB_ERROR("round %d: SQ 1 CID %u was sent in cycle %" PRIu64 ", after the abort-SQ request in cycle %" PRIu64,
                 round, cid, at, abort_sq->second);
      if (seen.reached_ftl && !seen.ftl_completed)
        TB_ERROR("round %d: SQ 1 CID %u reached the FTL but completed ahead of its FTL completion", round, cid);
      if (cid == offer && !seen.reached_ftl)
        TB_ERROR("round %d: SQ 1 CID %u stood offered when the Delete was fetched but never reached the FTL", round,
                 cid);
      if (std::count(queued.begin(), queued.end(), cid)) reached += seen.reached_ftl;
    }
    std::printf("delete_sq_states round %d: %d of the 4 flushes at the stalled port reached the FTL, the offered one "
                "included\n",
                round, reached);
    env.ftl->hold_completions = false;
    env.ftl->may_transfer = nullptr;
    env.ftl->status_hook = nullptr;
    if (!recreate_sq1(env)) return false;
  }
  return finish(env);
}

// DELETE I/O SQ: ADMIN COMMANDS
// An Asynchronous Event Request parked by firmware and an Identify whose answer firmware holds back are outstanding
// while SQ 1 is deleted under traffic. The Delete must complete without them.
bool test_delete_sq_admin(Env& env, const Args&) {
  if (!start(env, 2, 32)) return false;
  AbortWatch watch(env);
  env.fw->park_hook = [](const Sqe& sqe) { return sqe.opcode() == op::kAsyncEvent; };
  for (int round = 0; round < 2; ++round) {
    uint16_t aer = submit_admin(env, op::kAsyncEvent, 0);
    if (!env.run_until([&] { return env.fw->parked_cid(aer); }, 100000, "firmware to park the AER")) return false;
    env.fw->hold_answers = true;
    HostDriver::Buffer buffer = env.driver->make_prp(4096, 0);
    uint16_t identify = env.driver->next_cid(0);
    env.driver->post(0, make_admin(op::kIdentify, identify, 1, 0, buffer.prp1, buffer.prp2)).pages = buffer.pages;
    env.driver->ring(0);
    if (!env.run_until([&] { return env.fw->slot_of(identify) >= 0; }, 100000, "firmware to take the Identify"))
      return false;

    load(env, 1, 12);
    load(env, 2, 12);
    env.run(env.rng.range(0, 2000));
    uint16_t del = submit_admin(env, op::kDeleteSq, 1);
    env.ref->delete_sq_rung(1);
    if (!expect(env, 0, del, generic(sc::kSuccess), "Delete I/O SQ 1 with admin commands outstanding", 200000))
      return false;
    if (!env.ref->find(0, aer) || !env.ref->find(0, identify))
      TB_ERROR("round %d: the parked AER or the held Identify completed before the Delete", round);
    env.fw->hold_answers = false;
    if (!env.wait_cqe(0, identify, 100000)) return false;
    env.fw->answer_parked(aer, 0x0001'0002, Status{});
    if (!env.wait_cqe(0, aer, 100000)) return false;
    if (!env.wait_idle(300000)) return false;
    if (!env.create_sq(1, 32, 1)) {
      TB_ERROR("Create I/O SQ 1 after its Delete failed");
      return false;
    }
  }
  env.fw->park_hook = nullptr;
  return finish(env);
}

// DELETE I/O CQ: WHAT IT CLEARS
// CQ 1 of 8 entries wraps and is deleted, then created again with 4 entries and another vector, with IEN set in
// round 0 and clear in round 1. The host takes no entry at first, so only 3 CQEs may be posted. Posting must start
// at index 0 with phase 1, and no message may go to the old vector.
bool test_delete_cq_clear(Env& env, const Args&) {
  if (!start(env, 2, 32)) return false;
  AbortWatch watch(env);
  const uint32_t vectors = uint32_t(env.build.vectors);
  std::map<uint32_t, uint64_t> messages;
  env.on_msix = [&](int vector, uint64_t) { messages[uint32_t(vector)]++; };
  uint32_t vector = 1;
  for (int round = 0; round < 2; ++round) {
    // CQ 1 of 8 entries, wrapped
    uint16_t cid = submit_admin(env, op::kDeleteSq, 1);
    if (!expect(env, 0, cid, generic(sc::kSuccess), "Delete I/O SQ 1")) return false;
    cid = submit_admin(env, op::kDeleteCq, 1);
    if (!expect(env, 0, cid, generic(sc::kSuccess), "Delete I/O CQ 1")) return false;
    if (!env.create_cq(1, 8, vector) || !env.create_sq(1, 8, 1)) return false;
    for (int i = 0; i < 3; ++i) {
      load(env, 1, 5);
      if (!env.wait_idle(300000)) return false;
    }
    load(env, 2, 4);
    if (!settle(env)) return false;

    // Deleted and created again
    cid = submit_admin(env, op::kDeleteSq, 1);
    if (!expect(env, 0, cid, generic(sc::kSuccess), "Delete I/O SQ 1")) return false;
    cid = submit_admin(env, op::kDeleteCq, 1);
    if (!expect(env, 0, cid, generic(sc::kSuccess), "Delete I/O CQ 1 after a wrap")) return false;
    env.run(500);
    uint32_t old_vector = vector;
    vector = 3 + uint32_t(round) * 2;
    bool ien = round == 0;
    std::map<uint32_t, uint64_t> before = messages;
    if (!env.create_cq(1, 4, vector % vectors, ien) || !env.create_sq(1, 8, 1)) return false;
    env.driver->cqs[1].consume = false;
    for (int i = 0; i < 6; ++i) flush(env, 1);
    env.driver->ring(1);
    env.run(4000);
    uint64_t posted = env.ref->cqs[1].tail;
    if (posted != 3) TB_ERROR("round %d: %" PRIu64 " CQEs posted on a new CQ of 4 entries with no head doorbell", round, posted);
    env.driver->cqs[1].consume = true;
    if (!env.wait_idle(300000)) return false;
    load(env, 1, 8);
    if (!settle(env)) return false;
    if (messages[old_vector] != before[old_vector])
      TB_ERROR("round %d: %" PRIu64 " MSI-X messages on vector %u, the vector of the deleted CQ 1", round,
               messages[old_vector] - before[old_vector], old_vector);
    if (!ien && messages[vector % vectors] != before[vector % vectors])
      TB_ERROR("round %d: MSI-X messages on vector %u for CQ 1 created with IEN clear", round, vector % vectors);
    if (ien && messages[vector % vectors] == before[vector % vectors])
      TB_ERROR("round %d: no MSI-X message on vector %u of the new CQ 1", round, vector % vectors);
  }
  env.on_msix = nullptr;
  return finish(env);
}

// DELETE WITH UNFETCHED ENTRIES
constexpr int kQueues = 3;            // SQs of a group
constexpr uint32_t kQueueSize = 128;
constexpr uint32_t kCommands = 100;   // per round over a group whose entries wait for CQ credit or boot slots
constexpr uint32_t kSlotBound = 360;  // per round over the client group whose entries wait for slots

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

// One Delete I/O SQ of `victim` at a random point after `commands` were rung over the three SQs from `first`. Every
// CID rung on the victim before the Delete was submitted must complete once, before the Delete's CQE. With `late`
// set, one more flush is rung on the victim once the FTL has its abort-SQ request. That doorbell must be ignored
// with event 1 (FW_EVENT[23] clear), and the flush must never complete.
bool delete_round(Env& env, int round, uint16_t first, uint32_t commands, uint16_t victim, bool late,
                  size_t& unfetched_total) {
  CqeLog log(env);
  std::vector<uint16_t> victims;
  for (uint32_t i = 0; i < commands; ++i) {
    uint16_t sqid = uint16_t(first + i % kQueues);
    if (!env.driver->sq_space(sqid)) continue;
    RefModel::Command& cmd = random_command(env, sqid);
    if (sqid == victim) victims.push_back(cmd.cid);
  }
  for (uint16_t sqid = first; sqid < first + kQueues; ++sqid) env.driver->ring(sqid);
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

// Three I/O SQs of 128 entries, a slow FTL that takes commands half of the time, host reads after 50 to 400 cycles
// and a Delete within 1,500 cycles of the doorbells, four rounds. On the boot build the 64 slots hold entries back.
// The 256 slots of the client build do not, so there the CQs of SQs 1 to 3 have 24 entries and their credit holds the
// entries back. The client build then runs three more rounds on SQs 4 to 6, whose CQs have 128 entries, with 360
// commands a round, so that the slots hold entries back there too. Each group must meet an unfetched entry at the
// abort-SQ request of some Delete.
bool test_delete_unfetched(Env& env, const Args&) {
  env.reset();
  if (!env.enable()) return false;
  bool slot_group = env.build.slots > int(kCommands);
  int pairs = slot_group ? 2 * kQueues : kQueues;
  for (uint16_t q = 1; q <= pairs; ++q) {
    uint32_t cq_size = slot_group && q <= kQueues ? 24 : kQueueSize;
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
  for (int round = 0; round < 4; ++round) {
    uint16_t victim = round < kQueues ? uint16_t(1 + round) : uint16_t(env.rng.range(1, kQueues));
    if (!delete_round(env, round, 1, kCommands, victim, round % 2 == 1, unfetched_total)) return false;
  }
  if (!unfetched_total) TB_ERROR("no Delete met an unfetched entry, so the case did not happen");
  if (slot_group) {
    unfetched_total = 0;
    for (int round = 4; round < 7; ++round) {
      uint16_t victim = uint16_t(kQueues + 1 + (round - 4));
      if (!delete_round(env, round, kQueues + 1, kSlotBound, victim, round % 2 == 1, unfetched_total)) return false;
    }
    if (!unfetched_total) TB_ERROR("no Delete of SQs 4 to 6 met an unfetched entry, so the slot case did not happen");
  }
  env.ftl->config.cpl_delay_max = 40;
  env.ftl->config.cmd_ready = 0.9;
  for (uint16_t sqid = 1; sqid <= pairs; ++sqid)
    for (int i = 0; i < 8; ++i) random_command(env, sqid);
  for (uint16_t sqid = 1; sqid <= pairs; ++sqid) env.driver->ring(sqid);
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

// DELETE I/O SQ: DNR OF THE ABORT STATUS
// A late FTL holds four commands of SQ 1 (three reads and a write) with no transfer asked for, and three more reads wait
// behind a filler of SQ 2 at the stalled FTL port. SQ 1 is deleted. Once the abort-SQ request is taken, the FTL asks
// for the data of every command it holds, which must be answered aborted, and then completes them with success or with
// Command Aborted due to SQ Deletion and DNR set, so that the aborted transfer recorded in the slot shows in the CQE.
// Host access to their buffers is revoked when the abort-SQ request is taken.
// Every CQE of SQ 1 must carry Command Aborted due to SQ Deletion with DNR clear, ahead of the Delete's CQE.
bool test_delete_sq_abort_dnr(Env& env, const Args&) {
  if (!start(env, 2, 32)) return false;
  int cases = 0, cases_success = 0;
  for (int round = 0; round < 3; ++round) {
    bool open = false;
    uint64_t abort_cycle = 0;
    std::map<uint32_t, uint16_t> slots;  // slot to CID, commands of SQ 1 at the FTL
    std::map<uint16_t, int> aborted;     // aborted answers per CID
    std::set<uint16_t> success;          // the FTL completes these with success
    env.ftl->ignore_abort_sq = true;
    env.ftl->may_transfer = [&](const RefModel::Command& cmd) { return open || cmd.sqid != 1; };
    env.ftl->status_hook = [&](const RefModel::Command& cmd) {
      return cmd.sqid != 1 || success.count(cmd.cid) ? Status{} : Status{0, sc::kAbortSqDeleted, true};
    };

    // Held by the FTL
    std::vector<uint16_t> held;
    for (int i = 0; i < 4; ++i) {
      uint8_t opcode = i == 3 ? op::kWrite : op::kRead;
      uint32_t offset = env.rng.chance(0.5) ? uint32_t(env.rng.range(0, 1023)) * 4 : 0;
      held.push_back(
          env.post_rw(1, opcode, 1, env.rng.range(0, 1u << 19), uint32_t(env.rng.range(0, 15)), offset).cid);
      if (env.rng.chance(0.5)) success.insert(held.back());
    }
    env.driver->ring(1);
    if (!env.run_until(
            [&] {
              for (uint16_t cid : held)
                if (!env.ref->find(1, cid)->ftl_seen) return false;
              return true;
            },
            50000, "the FTL to take four commands of SQ 1"))
      return false;

    // Waiting behind the filler
    if (!stall_behind_filler(env)) return false;
    std::vector<uint16_t> waiting;
    for (int i = 0; i < 3; ++i) {
      waiting.push_back(env.post_rw(1, op::kRead, 1, env.rng.range(0, 1u << 19), uint32_t(env.rng.range(0, 7)), 0).cid);
      if (env.rng.chance(0.5)) success.insert(waiting.back());
    }
    env.driver->ring(1);
    for (uint16_t cid : waiting)
      if (!wait_fetched(env, 1, cid)) return false;
    std::vector<uint16_t> victims = held;
    victims.insert(victims.end(), waiting.begin(), waiting.end());

    // Revoke on the abort-SQ request
    auto previous_abort = env.ftl->on_abort;
    env.ftl->on_abort = [&, previous_abort](const FtlCmd& cmd, uint64_t cycle) {
      previous_abort(cmd, cycle);
      if (cmd.kind != kFtlAbortSq || cmd.sqid != 1) return;
      for (uint16_t cid : victims) {
        RefModel::Command* victim = env.ref->find(1, cid);
        if (!victim || !victim->ftl_seen) continue;
        slots[victim->slot] = cid;
        uint32_t access = victim->pred.dir == DataDir::kToHost ? kAccessWrite : kAccessRead;
        for (const HostSeg& seg : victim->pred.map) env.mem->revoke(seg.addr, seg.length, access);
      }
      abort_cycle = cycle;
      open = true;
    };
    env.ftl->on_done = [&](const FtlDone& done, uint64_t) {
      auto it = slots.find(done.slot);
      if (it != slots.end() && done.status == kXferAborted) aborted[it->second]++;
    };

    // Every CQE of SQ 1
    std::map<uint16_t, Status> seen;
    uint16_t del = 0;
    bool delete_posted = false;
    env.on_cqe = [&](uint16_t, uint32_t, const Cqe& cqe, uint64_t) {
      if (cqe.sqid == 0 && cqe.cid == del) delete_posted = true;
      if (cqe.sqid != 1) return;
      if (seen.count(cqe.cid)) TB_ERROR("round %d: second CQE for SQ 1 CID %u", round, cqe.cid);
      if (delete_posted) TB_ERROR("round %d: CQE for SQ 1 CID %u after the Delete's CQE", round, cqe.cid);
      seen[cqe.cid] = cqe.status;
    };

    del = submit_admin(env, op::kDeleteSq, 1);
    env.ref->delete_sq_rung(1);
    if (!wait_fetched(env, 0, del)) return false;
    env.run(env.rng.range(200, 1000));
    resume(env);
    if (!expect(env, 0, del, generic(sc::kSuccess), "Delete I/O SQ 1", 200000)) return false;

    // Outcome
    if (!abort_cycle) TB_ERROR("round %d: no abort-SQ request for SQ 1 while the FTL held four of its commands", round);
    int late = 0, late_success = 0;
    for (uint16_t cid : victims) {
      auto it = seen.find(cid);
      if (it == seen.end()) {
        TB_ERROR("round %d: SQ 1 CID %u has no CQE", round, cid);
        continue;
      }
      const Status& status = it->second;
      if (!status.same_code(generic(sc::kAbortSqDeleted)) || status.dnr)
        TB_ERROR("round %d: SQ 1 CID %u ended with sct %u sc 0x%02x DNR %d, expected Command Aborted due to SQ "
                 "Deletion with DNR clear",
                 round, cid, status.sct, status.sc, status.dnr);
      bool at_ftl = false;
      for (auto& kv : slots) at_ftl |= kv.second == cid;
      if (at_ftl && !aborted[cid])
        TB_ERROR("round %d: SQ 1 CID %u was held by the FTL but none of its transfers was answered aborted", round,
                 cid);
      if (aborted[cid]) {
        late++;
        late_success += int(success.count(cid));
      }
    }
    cases += late;
    cases_success += late_success;
    std::printf("delete_sq_abort_dnr round %d: %d commands completed by the FTL after an aborted transfer, %d of them "
                "with success\n",
                round, late, late_success);

    env.on_cqe = nullptr;
    env.ftl->on_abort = previous_abort;
    env.ftl->on_done = nullptr;
    env.ftl->may_transfer = nullptr;
    env.ftl->status_hook = nullptr;
    env.ftl->ignore_abort_sq = false;
    if (!recreate_sq1(env)) return false;
  }
  std::printf("delete_sq_abort_dnr: %d commands in all, %d completed by the FTL with success\n", cases, cases_success);
  if (cases_success == 0 || cases_success == cases)
    TB_ERROR("the FTL completed %d of %d commands after an aborted transfer with success, so one of its two statuses "
             "was never tried",
             cases_success, cases);
  return finish(env);
}

}  // namespace

const std::vector<TestEntry>& abort_rule_tests() {
  static const std::vector<TestEntry> list = {
      {"abort_offered", test_abort_offered, 400'000},
      {"abort_hit_once", test_abort_hit_once, 400'000},
      {"abort_found_once", test_abort_found_once, 400'000},
      {"abort_limit", test_abort_limit, 400'000},
      {"abort_answer_wait", test_abort_answer_wait, 600'000},
      {"abort_sqid_past", test_abort_sqid_past, 400'000},
      {"abort_past_behind_full", test_abort_past_behind_full, 600'000},
      {"abort_drain", test_abort_drain, 600'000},
      {"abort_finish_race", test_abort_finish_race, 400'000},
      {"delete_sq_wait_all", test_delete_sq_wait_all, 600'000},
      {"delete_sq_states", test_delete_sq_states, 600'000},
      {"delete_sq_admin", test_delete_sq_admin, 600'000},
      {"delete_cq_clear", test_delete_cq_clear, 600'000},
      {"delete_unfetched", test_delete_unfetched, 4'000'000},
      {"delete_cq_full", test_delete_cq_full, 1'000'000},
      {"delete_sq_abort_dnr", test_delete_sq_abort_dnr, 1'000'000},
  };
  return list;
}

}  // namespace sx
