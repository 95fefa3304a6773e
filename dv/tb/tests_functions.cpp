#include "tests.h"

namespace sx {
namespace {

// Namespaces attached to each function: the PF all, odd VFs 1, 2 and 4, even VFs 1 and 2
uint32_t attach_of(uint32_t fn) { return fn == 0 ? 0xf : (fn % 2 ? 0xb : 0x3); }

bool need_functions(Env& env, int count) {
  if (env.functions() >= count) return true;
  TB_ERROR("this test needs %d functions, the build has %d", count, env.functions());
  return false;
}

// The PF and the VFs each get 8 I/O queues and 9 vectors, then each is enabled with one I/O queue pair.
bool start_functions(Env& env, int count) {
  std::vector<uint32_t> attach;
  for (int f = 0; f < count; ++f) attach.push_back(attach_of(uint32_t(f)));
  if (!env.split_resources(count, 8, 9, attach)) return false;
  for (int f = 0; f < count; ++f) {
    Controller& c = env.fn(uint32_t(f));
    if (!c.enable()) return false;
    if (!c.create_cq(1, 16, 1) || !c.create_sq(1, 16, 1)) {
      TB_ERROR("function %d: queue pair 1 not created", f);
      return false;
    }
  }
  return true;
}

// SRIOV_SMOKE
// Reads and writes on every function at once, one of them to a namespace the function does not have.
bool sriov_smoke(Env& env, const Args&) {
  const int count = 8;
  if (!need_functions(env, count)) return false;
  env.reset();
  std::vector<uint64_t> cqes(count, 0), messages(count, 0);
  env.on_fn_cqe = [&](uint32_t fn, uint16_t, uint32_t, const Cqe&, uint64_t) { cqes[fn]++; };
  env.on_fn_msix = [&](uint32_t fn, int, uint64_t) { messages[fn]++; };
  if (!start_functions(env, count)) return false;

  // Two rounds of six commands per function, rung together
  for (int round = 0; round < 2; ++round) {
    for (int f = 0; f < count; ++f) {
      Controller& c = env.fn(uint32_t(f));
      for (int i = 0; i < 6; ++i) {
        uint8_t opcode = (i + f + round) % 2 ? op::kWrite : op::kRead;
        uint32_t nsid = i % 3 == 2 ? 2 : 1;
        uint32_t lba_bytes = nsid == 2 ? 4096 : 512;
        uint32_t bytes = uint32_t(env.rng.range(1, 4)) * 4096;
        if (i == 5) bytes = 12288;  // PRP list
        uint32_t offset = i == 4 ? uint32_t(env.rng.range(0, 1023)) * 4 : 0;
        uint64_t slba = env.rng.range(0, 4000);
        c.post_rw(1, opcode, nsid, slba, bytes / lba_bytes - 1, offset);
      }
      // Namespace 4 is attached to the PF and the odd VFs only.
      c.post_rw(1, op::kRead, 4, env.rng.range(0, 100), 3, 0);
      c.driver->ring(1);
    }
    if (!env.wait_idle(400'000)) return false;
  }

  for (int f = 0; f < count; ++f) {
    Controller& c = env.fn(uint32_t(f));
    if (!c.check_interrupts()) return false;
    // Two Create CQEs and 14 I/O CQEs
    if (cqes[size_t(f)] != 16) TB_ERROR("function %d: %llu CQEs, expected 16", f, (unsigned long long)cqes[size_t(f)]);
    if (messages[size_t(f)] == 0) TB_ERROR("function %d: no MSI-X message", f);
    TB_INFO("function %d: %llu CQEs, %llu messages", f, (unsigned long long)cqes[size_t(f)],
            (unsigned long long)messages[size_t(f)]);
  }
  if (env.function_checks == 0) TB_ERROR("no host request had its function checked");

  // Each VF disabled in turn while the PF keeps its queues, then the PF
  for (int f = count - 1; f >= 0; --f) {
    Controller& c = env.fn(uint32_t(f));
    if (!c.disable()) return false;
  }
  std::printf("sriov_smoke: %llu host requests checked against their function\n",
              (unsigned long long)env.function_checks);
  return Report::get().errors == 0;
}

}  // namespace

const std::vector<TestEntry>& function_tests() {
  static const std::vector<TestEntry> list = {
      {"sriov_smoke", sriov_smoke, 3'000'000},
  };
  return list;
}

}  // namespace sx
