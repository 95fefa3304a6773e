#include <algorithm>
#include <memory>

#include "tests.h"

namespace sx {
namespace {

bool touches(const std::vector<HostSeg>& regions, uint64_t addr, uint64_t end) {
  for (const HostSeg& seg : regions)
    if (addr < seg.addr + seg.length && seg.addr < end) return true;
  return false;
}

uint64_t burst_end(const AxiAx& ax) {
  uint64_t size = 1ull << ax.size;
  return (ax.addr & ~(size - 1)) + uint64_t(ax.len + 1) * size;
}

}  // namespace

// SETUP
bool create_pairs(Env& env, int queues, uint32_t size) {
  for (int q = 1; q <= queues; ++q) {
    uint32_t vector = uint32_t(q) % uint32_t(env.build.vectors);
    if (!env.create_cq(uint16_t(q), size, vector) || !env.create_sq(uint16_t(q), size, uint16_t(q))) {
      TB_ERROR("queue pair %d could not be created", q);
      return false;
    }
  }
  return true;
}

bool start(Env& env, int queues, uint32_t size) {
  env.reset();
  if (!env.enable()) return false;
  return create_pairs(env, queues, size);
}

bool wait_io(Env& env, uint64_t limit) {
  return env.run_until(
      [&] {
        for (auto& kv : env.ref->commands)
          if (kv.second.sqid != 0) return false;
        return env.ftl->idle() && env.mem->idle();
      },
      limit, "every I/O command to complete");
}

bool settle(Env& env, uint64_t limit) {
  if (!env.wait_idle(limit)) return false;
  env.run(200);
  return env.check_interrupts();
}

// FIRMWARE PORT
uint64_t merged_events(Env& env, size_t from, uint32_t code, uint32_t fn) {
  uint64_t merged = 0;
  for (size_t i = from; i < env.fw->events.size(); ++i)
    if (env.fw->events[i].code == code && env.fw->events[i].fn == fn) merged += env.fw->events[i].count;
  return merged;
}

bool mailbox_room_exact(Env& env, Controller& c, const char* what) {
  if (!env.wait_idle(300000)) return false;
  env.fw->hold_polls = true;
  env.run(100);
  std::vector<uint16_t> cids;
  for (int i = 0; i < 3; ++i) {
    cids.push_back(c.driver->next_cid(0));
    c.driver->post(0, make_admin(op::kGetFeatures, cids.back(), 0x07, 0));
  }
  c.driver->ring(0);
  env.run(3000);
  uint32_t waiting = fw_read32(env, fwreg::kMbxHead) & 3;
  std::printf("MEASURE %s_fn%u_mailbox_entries %u 2\n", what, c.fn, waiting);
  if (waiting != 2)
    TB_ERROR("%s: function %u has %u mailbox entries waiting with three admin commands rung, expected 2", what, c.fn,
             waiting);
  env.fw->hold_polls = false;
  for (uint16_t cid : cids) {
    Cqe cqe;
    if (!c.wait_cqe(0, cid, 100000, &cqe)) {
      TB_ERROR("%s: function %u got no CQE for a Get Features of the mailbox check", what, c.fn);
      return false;
    }
    if (!cqe.status.ok())
      TB_ERROR("%s: function %u: a Get Features of the mailbox check ended with sct %u sc 0x%02x", what, c.fn,
               cqe.status.sct, cqe.status.sc);
  }
  return true;
}

// The value lives on the heap, as a read that times out answers later
uint32_t fw_read32(Env& env, uint32_t addr) {
  auto value = std::make_shared<int64_t>(-1);
  env.fw->lite.read(addr, [value](uint32_t data, uint32_t) { *value = data; });
  env.run_until([&] { return *value >= 0; }, 10000, "a firmware register read");
  return uint32_t(*value);
}

// SQE READ RETIREMENT
void SqeRetire::requested(uint32_t id, int64_t sqid) {
  open++;
  sq[id].push_back(sqid);
}

void SqeRetire::returned(uint32_t id, uint64_t cycle) {
  auto it = sq.find(id);
  if (it == sq.end() || it->second.empty()) return;
  it->second.pop_front();
  if (open) open--;
  while (!releases.empty() && releases.front() <= cycle) releases.pop_front();
  releases.push_back(cycle + 2);
}

uint32_t SqeRetire::held(uint64_t cycle) const {
  uint32_t returning = 0;
  for (uint64_t release : releases) returning += release > cycle;
  return open + returning;
}

// DATA HELD OPEN
void SlowData::request(Env& env, const FtlXfer& xfer, uint64_t cycle) {
  for (auto& kv : commands) {
    RefModel::Command* cmd = env.ref->find(uint16_t(kv.first >> 16), uint16_t(kv.first));
    if (!cmd || !cmd->ftl_seen || cmd->slot != xfer.slot) continue;
    if (!kv.second.release) kv.second.release = cycle + latency;
    if (xfer.to_host) kv.second.sram.push_back({xfer.sram_addr, xfer.sram_addr + xfer.length});
  }
}

void slow_data(Env& env, SlowData& slow) {
  env.mem->read_latency_hook = [&env, &slow](const AxiAx& ax, uint64_t latency) {
    if (!is_data_id(ax.id)) return latency;
    for (auto& kv : slow.commands)
      if (kv.second.release > env.cycle && touches(kv.second.regions, ax.addr, burst_end(ax)))
        return std::max(latency, kv.second.release - env.cycle);
    return latency;
  };
  env.ftl->sram_read_delay = [&env, &slow](const AxiAx& ax) -> uint64_t {
    for (auto& kv : slow.commands)
      for (auto& range : kv.second.sram)
        if (ax.addr >= range.first && ax.addr < range.second && kv.second.release > env.cycle)
          return kv.second.release - env.cycle;
    return 0;
  };
  env.ftl->on_request = [&env, &slow](const FtlXfer& xfer, uint64_t cycle) { slow.request(env, xfer, cycle); };
}

void normal_data(Env& env) {
  env.mem->read_latency_hook = nullptr;
  env.ftl->sram_read_delay = nullptr;
  env.ftl->on_request = nullptr;
}

void early_traffic(Env& env, SlowData& slow, std::set<uint32_t>& early, const std::function<bool(int)>& pick) {
  slow.latency = 1200;
  for (uint16_t sqid : {1, 2}) {
    for (int i = 0; i < 6; ++i) {
      bool read = env.rng.chance(0.5);
      uint32_t nlb = env.rng.chance(0.3) ? 63 : 7;
      RefModel::Command& cmd =
          env.post_rw(sqid, read ? op::kRead : op::kWrite, 1, env.rng.range(0, 1u << 19), nlb, 0);
      if (pick(i)) {
        early.insert(RefModel::key(sqid, cmd.cid));
        slow.add(cmd);
      }
    }
  }
  slow_data(env, slow);
  env.ftl->config.chunk_min = 4096;
  env.ftl->config.chunk_max = 16384;
  env.ftl->early_completion = [&env, &early](const RefModel::Command& command) {
    return early.count(RefModel::key(command.sqid, command.cid)) ? int64_t(env.rng.range(0, 5)) : int64_t(-1);
  };
}

}  // namespace sx
