#include <cinttypes>
#include <memory>
#include <set>

#include "tests.h"

namespace sx {
namespace {

constexpr uint32_t kEventProtocol = 6;
constexpr uint32_t kEventEarlyCompletion = 9;
constexpr uint32_t kRefusedSram = 0x7800'0000;  // SRAM buffers of refused requests
constexpr uint32_t kRefusedSramBytes = 0x0010'0000;

// REFUSED REQUESTS
// Requests with a protocol error, each answered 4 with event 6 {tag, slot} and no SRAM access.
struct Refusals {
  struct Request {
    uint32_t slot = 0;
    const char* why = "";
    bool answered = false;
    FtlDone done;
  };
  std::vector<std::shared_ptr<Request>> requests;

  void send(Env& env, uint32_t slot, uint32_t length, const char* why) {
    auto request = std::make_shared<Request>();
    request->slot = slot;
    request->why = why;
    FtlXfer xfer;
    xfer.slot = slot;
    xfer.to_host = env.rng.chance(0.5);
    xfer.sram_addr = kRefusedSram + uint32_t(env.rng.range(0, 255)) * 512;
    xfer.offset = env.rng.range(0, 7) * 512;
    xfer.length = length;
    env.ftl->raw_transfer(xfer, [request](const FtlDone& done, uint64_t) {
      request->done = done;
      request->answered = true;
    });
    requests.push_back(request);
  }

  bool all_answered() const {
    for (const auto& request : requests)
      if (!request->answered) return false;
    return true;
  }
};

void check_refused_sram(Env& env) {
  const Pins& pins = env.pins;
  const std::tuple<const char*, bool, uint64_t> sram[] = {
      {"read", pins.sram.ar_valid && pins.sram.ar_ready, pins.sram.ar.addr},
      {"write", pins.sram.aw_valid && pins.sram.aw_ready, pins.sram.aw.addr}};
  for (const auto& request : sram)
    if (std::get<1>(request) && std::get<2>(request) >= kRefusedSram &&
        std::get<2>(request) < kRefusedSram + kRefusedSramBytes)
      TB_ERROR("SRAM %s at 0x%llx for a request answered with a protocol error", std::get<0>(request),
               (unsigned long long)std::get<2>(request));
}

// TESTS

// An FTL that settles its ready and valid signals from the FTL outputs of the same cycle (Env::settle_ftl), and
// that flips every FTL input once more in each cycle to look for a same-cycle path. The traffic holds completions
// at the gate, and requests with protocol errors make answers of status 4 and event 6 leave among them.
bool test_ftl_same_cycle(Env& env, const Args&) {
  env.ftl->same_cycle = true;
  if (!start(env, 2, 32)) return false;
  uint64_t held_total = 0;
  size_t refused_total = 0;
  Refusals* storm = nullptr;
  double storm_rate = 0;
  env.on_cycle = [&] {
    check_refused_sram(env);
    if (storm && env.rng.chance(storm_rate)) {
      uint32_t slot = uint32_t(env.rng.range(0, uint64_t(env.build.slots - 1)));
      storm->send(env, slot, 0, "length 0 among the traffic");
    }
  };

  // Rounds 4 and 5 add requests of length 0 for any slot at random times, and take answers of status 4 at once.
  // Round 4 sends more than firmware reads, so the event queue overflows.
  for (int round = 0; round < 6; ++round) {
    env.ftl->wait_after_early = round % 2 == 1 && round < 4;
    env.ftl->answers_wait_for_cpl = round / 2 == 1 || round == 5;
    env.ftl->protocol_answer_wait = round < 4 ? 200 : 0;
    if (!env.wait_idle(200000)) return false;
    size_t events = env.fw->events.size();
    Refusals refusals;
    if (round >= 4) storm = &refusals;
    storm_rate = round == 4 ? 1.0 / 12 : 1.0 / 40;

    // A slot nobody owns on an idle controller
    refusals.send(env, uint32_t(env.rng.range(0, uint64_t(env.build.slots - 1))), 512, "idle slot");

    SlowData slow;
    std::set<uint32_t> early;
    early_traffic(env, slow, early, [](int i) { return i % 3 != 2; });

    // A request of length 0 for some owned slots, and one for the slot of each completion taken with a request
    // open. That slot is owned by nobody until its CQE frees it, which waits for the held data.
    std::set<uint32_t> held_slots;
    env.ftl->on_command = [&](uint64_t) {
      if (env.rng.chance(0.4)) refusals.send(env, env.ftl->last_cmd_slot, 0, "length 0, owned slot");
    };
    env.ftl->on_completion_sent = [&](uint64_t) {
      uint32_t key = env.ftl->last_cpl_key;
      RefModel::Command* command = env.ref->find(uint16_t(key >> 16), uint16_t(key));
      if (!command || !early.count(key) || !env.ftl->open_after_completion(command->slot)) return;
      held_slots.insert(command->slot);
      refusals.send(env, command->slot, uint32_t(env.rng.range(1, 8)) * 512, "slot of a held completion");
    };
    // Completions wait until seven early ones can go back to back, and then meet three answers of status 4 that
    // wait for them.
    env.ftl->hold_completions = true;
    env.driver->ring(1);
    env.driver->ring(2);
    bool ok = env.run_until([&] { return env.ftl->early_ready() >= 7; }, 50000, "seven early completions");
    if (ok) {
      for (int i = 0; i < 3; ++i)
        refusals.send(env, env.ftl->last_cmd_slot, 0, "length 0, before a burst of completions");
      ok = env.run_until([&] { return env.pins.done_valid && env.pins.done.status == kXferProtocol; }, 5000,
                         "an answer of status 4");
    }
    env.ftl->hold_completions = false;
    ok = ok && env.run_until([&] { return env.ref->commands.empty() && refusals.all_answered(); }, 200000,
                            "every command and refused request of the round");
    storm = nullptr;
    env.ftl->on_command = nullptr;
    env.ftl->on_completion_sent = nullptr;
    env.ftl->early_completion = nullptr;
    normal_data(env);

    // Every refused request has its event, and only held completions and refusals make events.
    env.run(3000);
    std::multiset<uint32_t> want;
    for (const auto& request : refusals.requests) {
      if (!request->answered) continue;
      if (request->done.status != kXferProtocol)
        TB_ERROR("round %d: request for slot %u (%s) answered %u, expected 4", round, request->slot, request->why,
                 request->done.status);
      want.insert((request->done.tag & 0xff) << 8 | (request->slot & 0xff));
    }
    for (size_t i = events; i < env.fw->events.size(); ++i) {
      const FwEvent& event = env.fw->events[i];
      if (event.code == kEventProtocol && want.count(event.info)) {
        want.erase(want.find(event.info));
        continue;
      }
      if (event.code == kEventEarlyCompletion && held_slots.count(event.info & 0xff)) continue;
      TB_ERROR("round %d: firmware event %u on queue %u with information 0x%x", round, event.code, event.qid,
               event.info);
    }
    // An event that finds the queue full is dropped and counted, so a missing one is a fault only without the count.
    // On the client build a merged event 6 keeps the information of the first, so the merge count stands for
    // as many missing ones.
    bool lost = fw_read32(env, fwreg::kEventLost) & 1;
    uint64_t merged = merged_events(env, events, kEventProtocol);
    if (!lost && want.size() > merged)
      for (uint32_t info : want)
        TB_ERROR("round %d: no event 6 with information 0x%04x (tag %u, slot %u)", round, info, info >> 8, info & 0xff);
    std::printf("ftl_same_cycle round %d: %zu refused requests, %zu completions held, %zu events 6 missing, %" PRIu64
                " merged%s\n",
                round, refusals.requests.size(), held_slots.size(), want.size(), merged,
                lost ? " with FW_EVENT_LOST set" : "");
    held_total += held_slots.size();
    refused_total += refusals.requests.size();
    if (!ok || Report::get().errors > 30) return false;
  }
  env.ftl->wait_after_early = false;
  env.ftl->answers_wait_for_cpl = false;
  std::printf("ftl_same_cycle: %" PRIu64 " cycles settled, %" PRIu64 " with an answer of status 4 offered, %" PRIu64
              " of them beside a completion, %" PRIu64 " such answers taken just after two held completions in a row, "
              "%" PRIu64 " settling passes that changed an input, %zu refused requests, %" PRIu64
              " completions held\n",
              env.same_cycle_settled, env.same_cycle_protocol_answers, env.same_cycle_protocol_with_cpl,
              env.ftl->protocol_after_held_pair, env.same_cycle_changes, refused_total, held_total);
  if (!env.same_cycle_protocol_with_cpl) TB_ERROR("no answer of status 4 was offered beside a completion");
  if (!env.ftl->protocol_after_held_pair)
    TB_ERROR("no answer of status 4 was taken in the cycle after two held completions in a row");
  if (!held_total) TB_ERROR("no completion was taken with a request of its slot open");
  bool ok = settle(env, 400'000);
  env.on_cycle = nullptr;
  return ok;
}

// Completions held at the gate while firmware reads no events. Events that find the queue full are dropped and
// counted, and the completion stream keeps moving, so every command completes.
bool test_cpl_events_unread(Env& env, const Args&) {
  if (!start(env, 2, 32)) return false;
  for (int round = 0; round < 2; ++round) {
    if (!env.wait_idle(200000)) return false;
    env.fw->hold_events = true;
    size_t events = env.fw->events.size();
    Refusals refusals;
    for (int i = 0; i < 10; ++i) refusals.send(env, env.ftl->last_cmd_slot, 0, "length 0");
    SlowData slow;
    slow.latency = 600;
    std::set<uint32_t> early;
    for (uint16_t sqid : {1, 2}) {
      for (int i = 0; i < 8; ++i) {
        RefModel::Command& cmd =
            env.post_rw(sqid, env.rng.chance(0.5) ? op::kRead : op::kWrite, 1, env.rng.range(0, 1u << 19), 7, 0);
        if (i % 2 == 0 || round == 1) {
          early.insert(RefModel::key(sqid, cmd.cid));
          slow.add(cmd);
        }
      }
    }
    slow_data(env, slow);
    env.ftl->config.chunk_min = env.ftl->config.chunk_max = 4096;
    env.ftl->early_completion = [&](const RefModel::Command& command) {
      return early.count(RefModel::key(command.sqid, command.cid)) ? int64_t(env.rng.range(0, 3)) : int64_t(-1);
    };
    std::set<uint32_t> held_slots;
    env.ftl->on_completion_sent = [&](uint64_t) {
      uint32_t key = env.ftl->last_cpl_key;
      RefModel::Command* command = env.ref->find(uint16_t(key >> 16), uint16_t(key));
      if (command && early.count(key) && env.ftl->open_after_completion(command->slot))
        held_slots.insert(command->slot);
    };
    env.driver->ring(1);
    env.driver->ring(2);
    bool ok = env.run_until([&] { return env.ref->commands.empty() && refusals.all_answered(); }, 100000,
                            "every command while firmware reads no events");
    if (!ok) TB_ERROR("round %d: FTL holds %s", round, env.ftl->describe().c_str());
    env.ftl->early_completion = nullptr;
    env.ftl->on_completion_sent = nullptr;
    normal_data(env);

    // At least 10 events of code 6 and one of code 9 for every held completion went to an 8-entry queue.
    size_t made = refusals.requests.size() + held_slots.size();
    if (env.fw->events.size() != events) TB_ERROR("round %d: events taken while firmware held them", round);
    bool lost = fw_read32(env, fwreg::kEventLost) & 1;
    env.fw->hold_events = false;
    env.run(3000);
    size_t read = env.fw->events.size() - events;
    std::printf("cpl_events_unread round %d: %zu events made, %zu read afterwards, FW_EVENT_LOST %d, %zu completions "
                "held, %s\n",
                round, made, read, lost, held_slots.size(), ok ? "every command completed" : "commands left");
    if (env.functions() == 1) {
      if (!lost) TB_ERROR("round %d: FW_EVENT_LOST clear after %zu events into 8 entries", round, made);
      if (read > 8) TB_ERROR("round %d: %zu events read from an 8-entry queue", round, read);
    } else {
      // The client build merges events of one function and code, so the 16 entries lose none.
      uint64_t counted = read;
      for (size_t i = events; i < env.fw->events.size(); ++i) counted += env.fw->events[i].count;
      if (lost) TB_ERROR("round %d: FW_EVENT_LOST set, though events of one function and code merge", round);
      if (read > 16) TB_ERROR("round %d: %zu events read from a 16-entry queue", round, read);
      if (counted != made)
        TB_ERROR("round %d: %" PRIu64 " events with their merge counts, %zu made", round, counted, made);
    }
    if (held_slots.empty()) TB_ERROR("round %d: no completion was taken with a request of its slot open", round);
    if (!ok) return false;
  }
  return settle(env, 400'000);
}

// ADMIN ANSWERS
// One admin command whose data firmware moves in one request, and the cycles at which the request is taken, the
// answer is written (MBX_ANSWER W handshake), the request's answer is taken and the CQE is issued (AW handshake).
struct AdminCase {
  bool to_host = true;     // Identify, else Set Features with 512 bytes from the host
  int64_t offset = 0;      // answer W handshake less request handshake
  uint64_t hold = 0;       // cycles the request's data is held from its handshake
  Status status;           // firmware's answer
  // After the data has moved: a request of length 0 for the slot at `offset` instead, or the answer alone.
  enum Mode { kData, kRefused, kAnswerOnly } mode = kData;
};

// An Identify of 4 KiB to the host, or a Set Features with 512 bytes of random data from it, posted on the admin SQ
// with its buffer at a random offset
struct AdminData {
  uint64_t length = 0;
  std::vector<HostSeg> regions;  // host regions of the buffer
  Sqe sqe;
};

AdminData post_admin_data(Env& env, bool to_host, std::vector<uint8_t>& host_bytes, uint16_t& cid) {
  AdminData posted;
  uint64_t length = to_host ? 4096 : 512;
  std::vector<HostSeg>& regions = posted.regions;
  uint32_t prp1_offset = to_host ? uint32_t(env.rng.range(0, 1)) * 0x800 : uint32_t(env.rng.range(0, 1023)) * 4;
  HostDriver::Buffer buffer = env.driver->make_prp(length, prp1_offset);
  regions = {{0, buffer.prp1, std::min<uint64_t>(length, kPage - prp1_offset)}};
  if (regions[0].length < length) regions.push_back({regions[0].length, buffer.pages[1], length - regions[0].length});
  if (!to_host)
    for (const HostSeg& seg : regions) {
      for (uint64_t i = 0; i < seg.length; ++i) {
        uint8_t value = uint8_t(env.rng.next());
        env.mem->write8(seg.addr + i, value);
        host_bytes.push_back(value);
      }
      env.mem->grant(seg.addr, seg.length, kAccessRead);
    }
  cid = env.driver->next_cid(0);
  posted.sqe = to_host ? make_admin(op::kIdentify, cid, 1, 0, buffer.prp1, buffer.prp2)
                       : make_admin(op::kSetFeatures, cid, 0x16, 0, buffer.prp1, buffer.prp2);
  env.driver->post(0, posted.sqe).pages = buffer.pages;
  posted.length = length;
  return posted;
}

struct AdminSeen {
  uint16_t cid = 0;
  uint32_t slot = ~0u;
  uint64_t request = 0, answer = 0, done = 0, cqe = 0;
  uint32_t done_status = ~0u, done_tag = 0;
  std::vector<uint8_t> host_bytes, sram_bytes;
};

// Releases held answers and admin transfers, and takes off the hooks of an admin case.
void drop_admin_hooks(Env& env) {
  env.fw->hold_answers = false;
  env.ftl->hold_admin_transfers = false;
  env.ftl->on_admin_request = nullptr;
  env.ftl->on_admin_done = nullptr;
  env.ftl->sram_read_delay = nullptr;
  env.mem->read_latency_hook = nullptr;
  env.on_cycle = nullptr;
  env.on_cqe = nullptr;
}

// Runs one case and checks what every case must show. The caller checks the timing its case needs.
bool admin_case(Env& env, const AdminCase& c, AdminSeen& seen) {
  if (!env.run_until([&] { return env.fw->lite.idle() && env.ftl->idle() && env.mem->idle(); }, 50000,
                     "a quiet firmware port, FTL and host bus"))
    return false;
  env.fw->hold_answers = true;
  env.ftl->hold_admin_transfers = true;
  size_t events = env.fw->events.size();
  seen = AdminSeen();

  // Command and buffer
  AdminData posted = post_admin_data(env, c.to_host, seen.host_bytes, seen.cid);
  const uint64_t length = posted.length;
  const std::vector<HostSeg>& regions = posted.regions;

  // Hooks
  uint32_t sram_addr = 0, sram_end = 0;
  uint64_t release = ~0ull;
  env.ftl->on_admin_request = [&](const FtlXfer& xfer, uint64_t cycle) {
    if (xfer.slot != seen.slot || seen.request) return;
    seen.request = cycle;
    release = cycle + c.hold;
    sram_addr = xfer.sram_addr;
    sram_end = xfer.sram_addr + xfer.length;
  };
  env.ftl->on_admin_done = [&](const FtlDone& done, uint64_t cycle) {
    if (done.slot != seen.slot || seen.done) return;
    seen.done = cycle;
    seen.done_status = done.status;
    seen.done_tag = done.tag;
  };
  env.ftl->sram_read_delay = [&](const AxiAx& ax) -> uint64_t {
    return ax.addr >= sram_addr && ax.addr < sram_end && release > env.cycle ? release - env.cycle : 0;
  };
  env.mem->read_latency_hook = [&](const AxiAx& ax, uint64_t latency) {
    if (!is_data_id(ax.id) || c.to_host || release <= env.cycle) return latency;
    for (const HostSeg& seg : regions)
      if (ax.addr < seg.addr + seg.length && seg.addr < ax.addr + (uint64_t(ax.len) + 1) * (1ull << ax.size))
        return std::max(latency, release - env.cycle);
    return latency;
  };
  env.on_cycle = [&] {
    const Pins& pins = env.pins;
    if (pins.fw.w_valid && pins.fw.w_ready && pins.fw.aw_addr == fwreg::kMbxAnswer &&
        ((pins.fw.w_data >> 16) & 0xff) == (seen.slot & 0xff) && !seen.answer)
      seen.answer = env.cycle;
    if (c.mode == AdminCase::kRefused && pins.xfer_valid && pins.xfer_ready && pins.xfer.slot == seen.slot &&
        pins.xfer.length == 0)
      seen.request = env.cycle;
  };
  env.on_cqe = [&](uint16_t cqid, uint32_t, const Cqe& cqe, uint64_t) {
    if (cqid != 0 || cqe.cid != seen.cid) return;
    seen.cqe = env.last_cqe_aw_cycle;
    // Reads of the buffer are over with the CQE.
    if (!c.to_host)
      for (const HostSeg& seg : regions) env.mem->revoke(seg.addr, seg.length, kAccessRead);
  };

  // Firmware takes the entry and its request waits in the FTL
  env.driver->ring(0);
  bool ok = env.run_until([&] { return env.fw->slot_of(seen.cid) >= 0 && env.fw->lite.idle(); }, 20000,
                          "firmware to take the admin command");
  if (ok) seen.slot = uint32_t(env.fw->slot_of(seen.cid));
  if (ok && !c.to_host) {
    FtlModel::AdminTransfer transfer;
    transfer.slot = seen.slot;
    transfer.to_host = false;
    transfer.total = uint32_t(length);
    transfer.done = [&seen](uint32_t status, const std::vector<uint8_t>& bytes) {
      if (status == kXferOk) seen.sram_bytes = bytes;
    };
    env.ftl->admin_transfer(transfer);
  }
  ok = ok && env.run_until([&] { return env.ftl->admin_waiting() == 1; }, 20000, "the admin transfer request");
  uint32_t dw0 = uint32_t(env.rng.next());
  if (ok) {
    env.fw->lite.write(fwreg::kMbxDw0, dw0);
    ok = env.run_until([&] { return env.fw->lite.idle(); }, 1000, "the MBX_DW0 write");
  }

  // The request and the answer, `offset` cycles apart. A refused case moves the data first and then sends a
  // request of length 0 instead.
  Refusals refusals;
  auto answer = [&] {
    if (!env.fw->answer_now(seen.cid, dw0, c.status, false)) TB_ERROR("firmware does not hold admin CID %u", seen.cid);
  };
  auto send_request = [&] {
    if (c.mode == AdminCase::kRefused)
      refusals.send(env, seen.slot, 0, "length 0 for an admin slot");
    else
      env.ftl->hold_admin_transfers = false;
  };
  if (ok && c.mode != AdminCase::kData) {
    env.ftl->hold_admin_transfers = false;
    ok = env.run_until([&] { return seen.done != 0; }, 20000, "the answer of the admin transfer");
    env.run(20);
  }
  if (ok && c.mode == AdminCase::kAnswerOnly) {
    answer();
  } else if (ok && c.offset >= 0) {
    send_request();
    env.run(uint64_t(c.offset));
    answer();
  } else if (ok) {
    answer();
    env.run(uint64_t(-c.offset));
    send_request();
  }
  ok = ok && env.run_until([&] { return env.driver->done.count(RefModel::key(0, seen.cid)) != 0; }, 20000,
                           "the admin CQE");
  ok = ok && env.run_until([&] { return env.ftl->idle() && refusals.all_answered(); }, 20000,
                           "the answers of the admin slot's requests");
  env.driver->done.erase(RefModel::key(0, seen.cid));
  env.run(200);
  drop_admin_hooks(env);
  if (!ok) return false;

  // What every case shows
  if (c.mode == AdminCase::kAnswerOnly) seen.request = seen.done;
  if (c.mode == AdminCase::kRefused && !refusals.requests.empty()) {
    seen.done_status = refusals.requests[0]->done.status;
    seen.done_tag = refusals.requests[0]->done.tag;
  }
  if (!seen.request || !seen.answer || !seen.cqe)
    TB_ERROR("admin CID %u: request taken in cycle %llu, answer written in %llu, CQE in %llu", seen.cid,
             (unsigned long long)seen.request, (unsigned long long)seen.answer, (unsigned long long)seen.cqe);
  bool refused = c.mode == AdminCase::kRefused || seen.done_status == kXferProtocol;
  if (!refused && seen.done_status != kXferOk)
    TB_ERROR("admin CID %u: request answered %u", seen.cid, seen.done_status);
  if (!refused && seen.cqe <= seen.done)
    TB_ERROR("admin CID %u: CQE issued in cycle %llu, its request's answer taken in %llu", seen.cid,
             (unsigned long long)seen.cqe, (unsigned long long)seen.done);
  if (c.mode == AdminCase::kData && seen.cqe && seen.cqe < seen.request && seen.done_status != kXferProtocol)
    TB_ERROR("admin CID %u: request taken after the CQE was issued and answered %u, expected 4", seen.cid,
             seen.done_status);
  if (!c.to_host && seen.done_status == kXferOk && seen.sram_bytes != seen.host_bytes)
    TB_ERROR("admin CID %u: SRAM bytes differ from the host buffer", seen.cid);
  uint32_t info = (seen.done_tag & 0xff) << 8 | (seen.slot & 0xff);
  bool reported = false;
  for (size_t i = events; i < env.fw->events.size(); ++i) {
    const FwEvent& event = env.fw->events[i];
    if (refused && event.code == kEventProtocol && event.info == info && !reported)
      reported = true;
    else
      TB_ERROR("admin CID %u: firmware event %u on queue %u with information 0x%x", seen.cid, event.code, event.qid,
               event.info);
  }
  if (refused && !reported) TB_ERROR("admin CID %u: no event 6 with information 0x%04x", seen.cid, info);
  return true;
}

// ANSWER TAKE
// An admin command whose data a first request has moved, and a second request of its slot placed `offset` cycles
// from the cycle in which firmware's answer is taken. The answer is written alone to an empty queue, or written
// while the first request is open, so that it is taken in the cycle after that request's answer is taken.
struct TakeCase {
  bool to_host = true;  // Identify, else Set Features with 512 bytes from the host
  bool released = false;
  bool second = true;   // no second request in a timing run
  int64_t offset = 0;   // second request handshake less the take
  int64_t write = 0;    // written alone: cycles from asking for the MBX_ANSWER write to its W handshake
  int64_t take = 0;     // written alone: cycles from the W handshake to the take
};

struct TakeSeen {
  uint16_t cid = 0;
  uint32_t slot = ~0u, dw0 = 0;
  uint64_t asked = 0, answer = 0, first_done = 0, second = 0, second_done = 0, cqe = 0;
  uint64_t take = 0;  // cycle in which the answer is meant to be taken
  uint32_t first_status = ~0u, second_status = ~0u, second_tag = 0;
  Cqe cqe_value;
  std::vector<uint8_t> host_bytes, sram_bytes;
  std::vector<std::string> accesses;  // host and SRAM requests of the second request
  std::vector<FwEvent> events;
};

// Cycles from an MBX_ANSWER W handshake to the take of the answer on an idle controller, and from the take to the
// CQE's AW handshake. The specification gives neither figure. The CQE is taken to follow the take by the same number
// of cycles whether the answer was held or not, and a held answer is taken in the first cycle allowed, the one after
// its last request's answer is taken.
struct TakeTiming {
  int64_t write = 0, take = 0, cqe = 0;
};

bool take_case(Env& env, const TakeCase& c, TakeSeen& seen) {
  if (!env.run_until([&] { return env.fw->lite.idle() && env.ftl->idle() && env.mem->idle(); }, 50000,
                     "a quiet firmware port, FTL and host bus"))
    return false;
  env.fw->hold_answers = true;
  env.ftl->hold_admin_transfers = true;
  size_t events = env.fw->events.size();
  seen = TakeSeen();
  const char* name = c.to_host ? "Identify" : "Set Features";

  // Command and buffer
  AdminData posted = post_admin_data(env, c.to_host, seen.host_bytes, seen.cid);
  const uint64_t length = posted.length;
  const std::vector<HostSeg>& regions = posted.regions;

  // The second request sends 512 bytes of the Identify data again, or takes the 512 bytes from the host again.
  FtlModel::AdminTransfer second;
  second.to_host = c.to_host;
  second.total = uint32_t(length);
  if (c.to_host) {
    std::vector<uint8_t> data = FwModel::admin_data(posted.sqe, *env.ref, env.build);
    second.offset = env.rng.range(0, 7) * 512;
    second.data.assign(data.begin() + int64_t(second.offset), data.begin() + int64_t(second.offset) + 512);
  }
  second.done = [&seen](uint32_t status, const std::vector<uint8_t>& bytes) {
    if (status == kXferOk) seen.sram_bytes = bytes;
  };

  // Hooks
  int requests = 0;
  uint32_t first_tag = 0;
  uint64_t sram_start = 0, sram_end = 0, release = ~0ull;
  env.ftl->on_admin_request = [&](const FtlXfer& xfer, uint64_t cycle) {
    if (xfer.slot != seen.slot) return;
    if (++requests == 1) {
      first_tag = xfer.tag;
      return;
    }
    seen.second = cycle;
    seen.second_tag = xfer.tag;
    sram_start = xfer.sram_addr;
    sram_end = xfer.sram_addr + xfer.length;
    release = cycle + 100;
  };
  env.ftl->on_admin_done = [&](const FtlDone& done, uint64_t cycle) {
    if (done.slot != seen.slot) return;
    if (requests >= 1 && done.tag == first_tag && !seen.first_done) {
      seen.first_done = cycle;
      seen.first_status = done.status;
    } else if (seen.second && done.tag == seen.second_tag && !seen.second_done) {
      seen.second_done = cycle;
      seen.second_status = done.status;
    }
  };
  // The second request's data is held for 100 cycles, so that a CQE that does not wait for it is well ahead.
  env.ftl->sram_read_delay = [&](const AxiAx& ax) -> uint64_t {
    return ax.addr >= sram_start && ax.addr < sram_end && release > env.cycle ? release - env.cycle : 0;
  };
  auto in_buffer = [&](const AxiAx& ax) {
    uint64_t end = ax.addr + (uint64_t(ax.len) + 1) * (1ull << ax.size);
    for (const HostSeg& seg : regions)
      if (ax.addr < seg.addr + seg.length && seg.addr < end) return true;
    return false;
  };
  env.mem->read_latency_hook = [&](const AxiAx& ax, uint64_t latency) {
    if (!is_data_id(ax.id) || c.to_host || !seen.second || release <= env.cycle || !in_buffer(ax)) return latency;
    return std::max(latency, release - env.cycle);
  };
  std::map<uint64_t, std::vector<std::function<void()>>> at;  // actions by cycle
  env.on_cycle = [&] {
    const Pins& pins = env.pins;
    if (pins.fw.w_valid && pins.fw.w_ready && pins.fw.aw_addr == fwreg::kMbxAnswer &&
        ((pins.fw.w_data >> 16) & 0xff) == (seen.slot & 0xff) && !seen.answer)
      seen.answer = env.cycle;

    // Every host or SRAM request from the second request's handshake on is its own, as the first one's answer has
    // been taken by then.
    if (seen.second) {
      char text[96];
      if (pins.sram.ar_valid && pins.sram.ar_ready && pins.sram.ar.addr >= sram_start && pins.sram.ar.addr < sram_end) {
        std::snprintf(text, sizeof(text), "SRAM read at 0x%llx in cycle %llu", (unsigned long long)pins.sram.ar.addr,
                      (unsigned long long)env.cycle);
        seen.accesses.push_back(text);
      }
      if (pins.sram.aw_valid && pins.sram.aw_ready && pins.sram.aw.addr >= sram_start && pins.sram.aw.addr < sram_end) {
        std::snprintf(text, sizeof(text), "SRAM write at 0x%llx in cycle %llu", (unsigned long long)pins.sram.aw.addr,
                      (unsigned long long)env.cycle);
        seen.accesses.push_back(text);
      }
      if (pins.host.ar_valid && pins.host.ar_ready && in_buffer(pins.host.ar)) {
        std::snprintf(text, sizeof(text), "host read at 0x%llx in cycle %llu", (unsigned long long)pins.host.ar.addr,
                      (unsigned long long)env.cycle);
        seen.accesses.push_back(text);
      }
      if (pins.host.aw_valid && pins.host.aw_ready && in_buffer(pins.host.aw)) {
        std::snprintf(text, sizeof(text), "host write at 0x%llx in cycle %llu", (unsigned long long)pins.host.aw.addr,
                      (unsigned long long)env.cycle);
        seen.accesses.push_back(text);
      }
    }

    auto due = at.find(env.cycle);
    if (due != at.end()) {
      for (auto& action : due->second) action();
      at.erase(due);
    }
  };
  env.on_cqe = [&](uint16_t cqid, uint32_t, const Cqe& cqe, uint64_t) {
    if (cqid != 0 || cqe.cid != seen.cid) return;
    seen.cqe = env.last_cqe_aw_cycle;
    seen.cqe_value = cqe;
    if (!c.to_host)
      for (const HostSeg& seg : regions) env.mem->revoke(seg.addr, seg.length, kAccessRead);
  };

  // Firmware takes the entry, and the first request moves the whole buffer
  env.driver->ring(0);
  bool ok = env.run_until([&] { return env.fw->slot_of(seen.cid) >= 0 && env.fw->lite.idle(); }, 20000,
                          "firmware to take the admin command");
  if (ok) seen.slot = uint32_t(env.fw->slot_of(seen.cid));
  second.slot = seen.slot;
  if (ok && !c.to_host) {
    FtlModel::AdminTransfer first;
    first.slot = seen.slot;
    first.to_host = false;
    first.total = uint32_t(length);
    env.ftl->admin_transfer(first);
  }
  ok = ok && env.run_until([&] { return env.ftl->admin_waiting() == 1; }, 20000, "the first admin request");
  seen.dw0 = uint32_t(env.rng.next());
  if (ok) {
    env.fw->lite.write(fwreg::kMbxDw0, seen.dw0);
    ok = env.run_until([&] { return env.fw->lite.idle(); }, 1000, "the MBX_DW0 write");
  }
  auto answer = [&] {
    seen.asked = env.cycle;
    if (!env.fw->answer_now(seen.cid, seen.dw0, generic(sc::kSuccess), false))
      TB_ERROR("firmware does not hold admin CID %u", seen.cid);
  };
  // A transfer asked for in one cycle is offered and, with ready high, taken in the next.
  auto send_second = [&] { env.ftl->admin_transfer(second); };
  if (c.released) env.ftl->config.done_ready = 0;
  env.ftl->hold_admin_transfers = false;
  ok = ok && env.run_until([&] { return requests == 1; }, 20000, "the first request's handshake");

  if (ok && !c.released) {
    // Written alone: the take is `take` cycles after the W handshake, which comes `write` cycles after asking.
    ok = env.run_until([&] { return seen.first_done != 0; }, 20000, "the answer of the first request");
    env.run(20);
    int64_t answer_at = 0, second_at = c.write + c.take + c.offset - 1;
    int64_t first = c.second ? std::min(answer_at, second_at) : 0;
    uint64_t base = env.cycle + 1 - uint64_t(first);
    at[base + uint64_t(answer_at)].push_back(answer);
    if (c.second) at[base + uint64_t(second_at)].push_back(send_second);
    ok = ok && env.run_until([&] { return seen.answer != 0; }, 1000, "the MBX_ANSWER write");
    seen.take = seen.answer + uint64_t(c.take);
  } else if (ok) {
    // Written while the first request is open. Its answer is held at the port and taken from the cycle after the
    // release, and the answer queue may give up the answer in the cycle after that.
    answer();
    ok = env.run_until([&] { return seen.answer != 0 && env.fw->lite.idle(); }, 1000, "the MBX_ANSWER write");
    ok = ok && env.run_until([&] { return env.pins.done_valid && env.pins.done.slot == seen.slot; }, 20000,
                             "the first request's answer to be offered");
    env.run(10);
    uint64_t release_at = env.cycle + 1;
    at[release_at].push_back([&] { env.ftl->config.done_ready = 1.0; });
    if (c.second) at[release_at + 1 + uint64_t(c.offset)].push_back(send_second);
    ok = ok && env.run_until([&] { return seen.first_done != 0; }, 1000, "the answer of the first request");
    if (ok && seen.first_done != release_at + 1)
      TB_ERROR("%s: first request's answer taken in cycle %llu, %llu wanted", name,
               (unsigned long long)seen.first_done, (unsigned long long)(release_at + 1));
    seen.take = seen.first_done + 1;
  }
  ok = ok && env.run_until([&] { return env.driver->done.count(RefModel::key(0, seen.cid)) != 0; }, 20000,
                           "the admin CQE");
  ok = ok && env.run_until([&] { return env.ftl->idle() && (!c.second || seen.second_done); }, 20000,
                           "the answers of the admin slot's requests");
  env.driver->done.erase(RefModel::key(0, seen.cid));
  env.run(200);
  drop_admin_hooks(env);
  env.ftl->config.done_ready = 1.0;
  if (!ok) return false;
  seen.events.assign(env.fw->events.begin() + int64_t(events), env.fw->events.end());

  // What every case shows
  if (!seen.cqe || !seen.first_done)
    TB_ERROR("%s CID %u: first request answered in cycle %llu, CQE in %llu", name, seen.cid,
             (unsigned long long)seen.first_done, (unsigned long long)seen.cqe);
  if (seen.first_status != kXferOk) TB_ERROR("%s CID %u: first request answered %u", name, seen.cid, seen.first_status);
  if (seen.cqe <= seen.first_done)
    TB_ERROR("%s CID %u: CQE in cycle %llu, first request's answer taken in %llu", name, seen.cid,
             (unsigned long long)seen.cqe, (unsigned long long)seen.first_done);
  if (seen.cqe_value.dw0 != seen.dw0 || !seen.cqe_value.status.ok())
    TB_ERROR("%s CID %u: CQE DW0 0x%08x status sct %u sc 0x%02x, expected DW0 0x%08x and success", name, seen.cid,
             seen.cqe_value.dw0, seen.cqe_value.status.sct, seen.cqe_value.status.sc, seen.dw0);
  if (!c.second) {
    for (const FwEvent& event : seen.events)
      TB_ERROR("%s CID %u: firmware event %u on queue %u with information 0x%x", name, seen.cid, event.code, event.qid,
               event.info);
    return true;
  }

  // The second request, owned only when taken before the take
  int64_t achieved = int64_t(seen.second) - int64_t(seen.take);
  if (achieved != c.offset)
    TB_ERROR("%s CID %u: second request taken %lld cycles from the take, %lld wanted, so the case did not happen", name,
             seen.cid, (long long)achieved, (long long)c.offset);
  bool owned = achieved < 0;
  uint32_t info = (seen.second_tag & 0xff) << 8 | (seen.slot & 0xff);
  bool reported = false;
  for (const FwEvent& event : seen.events) {
    if (!owned && event.code == kEventProtocol && event.info == info && !reported)
      reported = true;
    else
      TB_ERROR("%s CID %u: firmware event %u on queue %u with information 0x%x", name, seen.cid, event.code, event.qid,
               event.info);
  }
  if (owned) {
    if (seen.second_status != kXferOk)
      TB_ERROR("%s CID %u: second request taken %lld cycles from the take answered %u, expected 0", name, seen.cid,
               (long long)achieved, seen.second_status);
    if (seen.cqe <= seen.second_done)
      TB_ERROR("%s CID %u: CQE in cycle %llu, second request's answer taken in %llu, so the answer was not held", name,
               seen.cid, (unsigned long long)seen.cqe, (unsigned long long)seen.second_done);
    if (!c.to_host && seen.second_status == kXferOk && seen.sram_bytes != seen.host_bytes)
      TB_ERROR("%s CID %u: second request's SRAM bytes differ from the host buffer", name, seen.cid);
  } else {
    if (seen.second_status != kXferProtocol)
      TB_ERROR("%s CID %u: second request taken %lld cycles from the take answered %u, expected 4", name, seen.cid,
               (long long)achieved, seen.second_status);
    if (!reported) TB_ERROR("%s CID %u: no event 6 with information 0x%04x", name, seen.cid, info);
    if (!seen.accesses.empty())
      TB_ERROR("%s CID %u: %zu host or SRAM requests for a request answered with a protocol error, the first a %s",
               name, seen.cid, seen.accesses.size(), seen.accesses[0].c_str());
  }
  return true;
}

// Two runs without a second request: the answer held by the first request and released, then written alone.
bool take_timing(Env& env, bool to_host, TakeTiming& timing) {
  HostMemConfig saved = env.mem->config;
  double done_ready = env.ftl->config.done_ready;
  env.mem->config.aw_ready = env.mem->config.w_ready = 1.0;
  env.ftl->config.done_ready = 1.0;
  TakeCase c;
  c.to_host = to_host;
  c.second = false;
  c.released = true;
  TakeSeen seen;
  bool ok = take_case(env, c, seen);
  timing.cqe = int64_t(seen.cqe) - int64_t(seen.take);
  c.released = false;
  ok = ok && take_case(env, c, seen);
  timing.write = int64_t(seen.answer) - int64_t(seen.asked);
  timing.take = int64_t(seen.cqe) - int64_t(seen.answer) - timing.cqe;
  env.mem->config = saved;
  env.ftl->config.done_ready = done_ready;
  if (ok)
    std::printf("answer timing, %s: MBX_ANSWER W handshake %lld cycles after it is asked for, take %lld cycles after "
                "that, CQE AW handshake %lld cycles after the take\n",
                to_host ? "Identify" : "Set Features", (long long)timing.write, (long long)timing.take,
                (long long)timing.cqe);
  return ok;
}

// Identify and Set Features, each with a second request in the cycle before, the cycle of and the cycle after the
// take of the answer, written alone and released by the first request's answer.
bool test_admin_answer_take(Env& env, const Args&) {
  env.reset();
  env.fw->config.answer_delay_min = env.fw->config.answer_delay_max = 0;
  env.fw->config.data_pieces_max = 1;
  if (!env.enable(16, 16)) return false;
  HostMemConfig saved = env.mem->config;
  env.mem->config.aw_ready = env.mem->config.w_ready = 1.0;
  env.ftl->config.done_ready = 1.0;
  for (bool to_host : {true, false}) {
    TakeTiming timing;
    if (!take_timing(env, to_host, timing)) return false;
    for (bool released : {false, true}) {
      for (int64_t offset : {-1, 0, 1}) {
        TakeCase c;
        c.to_host = to_host;
        c.released = released;
        c.offset = offset;
        c.write = timing.write;
        c.take = timing.take;
        TakeSeen seen;
        if (!take_case(env, c, seen)) return false;
        int64_t achieved = int64_t(seen.second) - int64_t(seen.take);
        int64_t cqe = int64_t(seen.cqe) - int64_t(seen.take);
        bool event = false;
        for (const FwEvent& e : seen.events) event |= e.code == kEventProtocol;
        std::printf("admin_answer_take %s, answer %s: second request %lld cycles from the take (%lld wanted), "
                    "answered %u, event 6 %s, CQE %lld cycles after the take (%lld when not held)\n",
                    to_host ? "Identify" : "Set Features", released ? "released" : "alone", (long long)achieved,
                    (long long)offset, seen.second_status, event ? "raised" : "not raised", (long long)cqe,
                    (long long)timing.cqe);

        // A request that does not hold the answer leaves its CQE where the timing runs put it, so the answer was
        // taken in the cycle wanted.
        if (offset >= 0 && cqe != timing.cqe)
          TB_ERROR("%s, answer %s, request %lld cycles from the take: CQE %lld cycles after the take, %lld expected",
                   to_host ? "Identify" : "Set Features", released ? "released" : "alone", (long long)offset,
                   (long long)cqe, (long long)timing.cqe);
        if (offset < 0 && int64_t(seen.cqe) - int64_t(seen.second_done) - 1 != timing.cqe)
          TB_ERROR("%s, answer %s, request %lld cycles from the take: CQE %lld cycles after the cycle following the "
                   "request's answer, %lld expected",
                   to_host ? "Identify" : "Set Features", released ? "released" : "alone", (long long)offset,
                   (long long)(int64_t(seen.cqe) - int64_t(seen.second_done) - 1), (long long)timing.cqe);
        if (Report::get().errors > 30) return false;
      }
    }
  }
  env.mem->config = saved;
  return settle(env, 400'000);
}

// Identify and Set Features data moved by firmware while its answer is written 0, 1, 5 or 200 cycles after the
// request is taken, with the data held for 800 cycles. A request taken before the take of the answer holds it, and
// one taken with the take is answered 4. Then an answer behind a held one, and a third answer while the queue of two
// is full.
bool test_admin_answer_open(Env& env, const Args&) {
  env.reset();
  env.fw->config.answer_delay_min = env.fw->config.answer_delay_max = 0;
  env.fw->config.data_pieces_max = 1;
  if (!env.enable(16, 16)) return false;
  for (bool to_host : {true, false}) {
    const char* name = to_host ? "Identify" : "Set Features";
    TakeTiming timing;
    if (!take_timing(env, to_host, timing)) return false;
    for (int64_t offset : {0, 1, 5, 200}) {
      AdminCase c;
      c.to_host = to_host;
      c.offset = offset;
      c.hold = 800;
      bool owned = offset + timing.take > 0;
      c.status = owned ? generic(sc::kSuccess) : generic(0x06);
      AdminSeen seen;
      if (!admin_case(env, c, seen)) return false;
      int64_t achieved = int64_t(seen.answer) - int64_t(seen.request);
      std::printf("admin_answer_open %s, answer %lld cycles after the request (%lld wanted), request %lld cycles from "
                  "the take: request answered %u %lld cycles after the answer was written, CQE %lld cycles after "
                  "that\n",
                  name, (long long)achieved, (long long)offset, (long long)(-achieved - timing.take), seen.done_status,
                  (long long)(seen.done - seen.answer), (long long)(seen.cqe - seen.done));
      if (achieved != offset)
        TB_ERROR("%s: answer written %lld cycles after the request, %lld wanted", name, (long long)achieved,
                 (long long)offset);
      if (owned && seen.done_status != kXferOk)
        TB_ERROR("%s: request taken %lld cycles before the take answered %u, expected 0", name,
                 (long long)(achieved + timing.take), seen.done_status);
      if (!owned && seen.done_status != kXferProtocol)
        TB_ERROR("%s: request taken %lld cycles after the take answered %u, expected 4", name,
                 (long long)(-achieved - timing.take), seen.done_status);
      if (owned && seen.done <= seen.answer)
        TB_ERROR("%s: the request was answered before the firmware answer was written, so the case did not happen",
                 name);
      if (Report::get().errors > 30) return false;
    }
  }

  // Two answers behind a held Identify: they reach the CQ after it, and the third one's write response waits
  // while the queue of two is full.
  if (!env.run_until([&] { return env.fw->lite.idle() && env.ftl->idle() && env.mem->idle(); }, 50000, "a quiet bus"))
    return false;
  env.fw->hold_answers = true;
  env.ftl->hold_admin_transfers = true;
  uint64_t release = ~0ull, done = 0;
  uint32_t slot = ~0u;
  env.ftl->on_admin_request = [&](const FtlXfer& xfer, uint64_t cycle) {
    if (xfer.slot == slot && release == ~0ull) release = cycle + 800;
  };
  env.ftl->on_admin_done = [&](const FtlDone& answer, uint64_t cycle) {
    if (answer.slot == slot) done = cycle;
  };
  env.ftl->sram_read_delay = [&](const AxiAx&) -> uint64_t { return release > env.cycle ? release - env.cycle : 0; };
  std::vector<uint16_t> cids;
  std::map<uint16_t, uint64_t> cqe_at;
  std::vector<uint64_t> responses;  // B of each MBX_ANSWER write, in order
  uint64_t answered = env.fw->admin_answered;
  env.on_cycle = [&] {
    if (env.fw->admin_answered != answered) responses.push_back(env.cycle);
    answered = env.fw->admin_answered;
  };
  env.on_cqe = [&](uint16_t cqid, uint32_t, const Cqe& cqe, uint64_t) {
    if (cqid == 0) cqe_at[cqe.cid] = env.last_cqe_aw_cycle;
  };
  HostDriver::Buffer buffer = env.driver->make_prp(4096, 0);
  cids.push_back(env.driver->next_cid(0));
  env.driver->post(0, make_admin(op::kIdentify, cids.back(), 1, 0, buffer.prp1, buffer.prp2)).pages = buffer.pages;
  for (int i = 0; i < 2; ++i) {
    cids.push_back(env.driver->next_cid(0));
    env.driver->post(0, make_admin(op::kGetFeatures, cids.back(), 0x07, 0));
  }
  env.driver->ring(0);
  bool ok = env.run_until(
      [&] {
        for (uint16_t cid : cids)
          if (env.fw->slot_of(cid) < 0) return false;
        return true;
      },
      20000, "firmware to take the three admin commands");
  if (ok) slot = uint32_t(env.fw->slot_of(cids[0]));
  env.ftl->hold_admin_transfers = false;
  ok = ok && env.run_until([&] { return release != ~0ull; }, 20000, "the Identify request");
  if (ok) {
    env.fw->answer_now(cids[0], uint32_t(env.rng.next()), generic(sc::kSuccess));
    env.fw->answer_now(cids[1], 0x10007, generic(sc::kSuccess));
    env.fw->answer_now(cids[2], 0x20007, generic(sc::kSuccess));
  }
  for (uint16_t cid : cids) ok = ok && env.wait_cqe(0, cid, 20000);
  ok = ok && env.run_until([&] { return done != 0; }, 20000, "the answer of the Identify request");
  drop_admin_hooks(env);
  if (!ok) return false;
  std::printf("admin_answer_open behind a held answer: Identify request answered in cycle %llu, CQEs in %llu, %llu "
              "and %llu, answer write responses in %llu, %llu and %llu\n",
              (unsigned long long)done, (unsigned long long)cqe_at[cids[0]], (unsigned long long)cqe_at[cids[1]],
              (unsigned long long)cqe_at[cids[2]], (unsigned long long)(responses.size() > 0 ? responses[0] : 0),
              (unsigned long long)(responses.size() > 1 ? responses[1] : 0),
              (unsigned long long)(responses.size() > 2 ? responses[2] : 0));
  if (!(done < cqe_at[cids[0]] && cqe_at[cids[0]] < cqe_at[cids[1]] && cqe_at[cids[1]] < cqe_at[cids[2]]))
    TB_ERROR("admin CQEs out of answer order or ahead of the Identify request's answer");
  if (responses.size() != 3 || responses[2] <= done)
    TB_ERROR("the third MBX_ANSWER write response came before the held answer could leave the full queue");
  return settle(env, 400'000);
}

// The rows of the answer table: a request taken 4 cycles before to 4 cycles after the answer is written, with its
// data held 100 cycles. A request taken before the take of the answer holds it. One taken with or after the take
// is answered 4 with event 6, and firmware answers those with an error status, as their data has not moved. Then
// requests of length 0 around the answer, whose answers the FTL holds for 150 cycles, must not delay the CQE.
bool test_admin_answer_cycles(Env& env, const Args&) {
  env.reset();
  env.fw->config.answer_delay_min = env.fw->config.answer_delay_max = 0;
  env.fw->config.data_pieces_max = 1;
  if (!env.enable(16, 16)) return false;
  TakeTiming timing;
  if (!take_timing(env, true, timing)) return false;
  for (int pass = 0; pass < 2; ++pass) {
    for (int64_t offset = -4; offset <= 4; ++offset) {
      AdminCase c;
      c.offset = offset;
      c.hold = 100;
      bool owned = offset + timing.take > 0;
      c.status = owned ? generic(sc::kSuccess) : generic(0x06);
      AdminSeen seen;
      if (!admin_case(env, c, seen)) return false;
      int64_t achieved = int64_t(seen.answer) - int64_t(seen.request);
      int64_t from_take = -achieved - timing.take;
      std::printf("admin_answer_cycles: answer written %lld cycles after the request, request %lld cycles from the "
                  "take, answered %u, CQE %lld cycles after the answer\n",
                  (long long)achieved, (long long)from_take, seen.done_status, (long long)(seen.cqe - seen.answer));
      if (achieved != offset)
        TB_ERROR("answer written %lld cycles after the request, %lld wanted", (long long)achieved, (long long)offset);
      if (owned && seen.done_status != kXferOk)
        TB_ERROR("request taken %lld cycles before the take answered %u, expected 0", (long long)-from_take,
                 seen.done_status);
      if (!owned && seen.done_status != kXferProtocol)
        TB_ERROR("request taken %lld cycles after the take answered %u, expected 4 with event 6", (long long)from_take,
                 seen.done_status);
      if (Report::get().errors > 30) return false;
    }
  }

  // Requests of length 0 do not hold the answer
  HostMemConfig saved = env.mem->config;
  env.mem->config.aw_ready = env.mem->config.w_ready = 1.0;
  env.ftl->same_cycle = true;
  env.ftl->protocol_answer_wait = 150;
  AdminCase alone;
  alone.mode = AdminCase::kAnswerOnly;
  AdminSeen seen;
  if (!admin_case(env, alone, seen)) return false;
  int64_t idle = int64_t(seen.cqe - seen.answer);
  for (int64_t offset = -2; offset <= 2; ++offset) {
    AdminCase c;
    c.mode = AdminCase::kRefused;
    c.offset = offset;
    if (!admin_case(env, c, seen)) return false;
    int64_t latency = int64_t(seen.cqe) - int64_t(seen.answer);
    std::printf("admin_answer_cycles: answer written %lld cycles after a request of length 0, request answered %u, "
                "CQE %lld cycles after the answer (%lld with no request)\n",
                (long long)(int64_t(seen.answer) - int64_t(seen.request)), seen.done_status, (long long)latency,
                (long long)idle);
    if (latency > idle + 20)
      TB_ERROR("a request of length 0 held the answer: CQE %lld cycles after the answer, %lld with no request",
               (long long)latency, (long long)idle);
  }
  env.ftl->same_cycle = false;
  env.ftl->protocol_answer_wait = 0;
  env.mem->config = saved;
  return settle(env, 400'000);
}

}  // namespace

const std::vector<TestEntry>& ftl_rule_tests() {
  static const std::vector<TestEntry> list = {
      {"ftl_same_cycle", test_ftl_same_cycle, 1'500'000},
      {"cpl_events_unread", test_cpl_events_unread, 600'000},
      {"admin_answer_open", test_admin_answer_open, 600'000},
      {"admin_answer_cycles", test_admin_answer_cycles, 600'000},
      {"admin_answer_take", test_admin_answer_take, 600'000},
  };
  return list;
}

}  // namespace sx
