#include <cinttypes>
#include <cstdlib>
#include <stdexcept>

#include "tests.h"
#include "verilated.h"

using namespace sx;

static std::string plusarg(int argc, char** argv, const std::string& name, const std::string& fallback) {
  std::string prefix = "+" + name + "=";
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    if (arg == "+" + name) return "1";
    if (arg.compare(0, prefix.size(), prefix) == 0) return arg.substr(prefix.size());
  }
  return fallback;
}

int main(int argc, char** argv) {
  std::string name = plusarg(argc, argv, "test", "smoke");
  uint64_t seed = std::strtoull(plusarg(argc, argv, "seed", "1").c_str(), nullptr, 0);
  Args args;
  args.count = std::strtoull(plusarg(argc, argv, "count", "0").c_str(), nullptr, 0);
  Report::get().verbose = plusarg(argc, argv, "verbose", "0") != "0";
  Report::get().max_print = std::atoi(plusarg(argc, argv, "errors", "40").c_str());

  std::vector<TestEntry> all = tests();
  all.insert(all.end(), reset_tests().begin(), reset_tests().end());
  all.insert(all.end(), feature_tests().begin(), feature_tests().end());
  all.insert(all.end(), storm_tests().begin(), storm_tests().end());
  all.insert(all.end(), ownership_tests().begin(), ownership_tests().end());
  all.insert(all.end(), ftl_rule_tests().begin(), ftl_rule_tests().end());
  all.insert(all.end(), fw_ack_tests().begin(), fw_ack_tests().end());
  all.insert(all.end(), msix_drain_tests().begin(), msix_drain_tests().end());
  all.insert(all.end(), abort_rule_tests().begin(), abort_rule_tests().end());
  all.insert(all.end(), sriov_tests().begin(), sriov_tests().end());
  all.insert(all.end(), function_tests().begin(), function_tests().end());
  all.insert(all.end(), review_fn_tests().begin(), review_fn_tests().end());
  all.insert(all.end(), fn_limit_tests().begin(), fn_limit_tests().end());
  all.insert(all.end(), admin_drain_tests().begin(), admin_drain_tests().end());
  all.insert(all.end(), exact_access_tests().begin(), exact_access_tests().end());
  all.insert(all.end(), head_retire_tests().begin(), head_retire_tests().end());
  const TestEntry* entry = nullptr;
  for (const TestEntry& t : all)
    if (name == t.name) entry = &t;
  if (!entry) {
    std::printf("unknown test %s, choose from:", name.c_str());
    for (const TestEntry& t : all) std::printf(" %s", t.name);
    std::printf("\nFAIL %s %" PRIu64 "\n", name.c_str(), seed);
    return 2;
  }

  EnvOptions options;
  options.seed = seed;
  options.max_cycles = std::strtoull(plusarg(argc, argv, "cycles", std::to_string(entry->max_cycles)).c_str(), nullptr, 0);
  options.trace = plusarg(argc, argv, "trace", "");
  options.argc = argc;
  options.argv = argv;

  bool ok = false;
  uint64_t cycles = 0, cqes = 0, bytes = 0;
  try {
    Env env(options);
    ok = entry->run(env, args);
    cycles = env.cycle;
    size_t outstanding = 0;
    for (auto& controller : env.controllers) {
      cqes += controller->ref->cqes;
      outstanding += controller->ref->commands.size();
    }
    bytes = env.data_bytes_checked + env.ftl->bytes_checked;
    std::printf("host: %" PRIu64 " read bursts, %" PRIu64 " write bursts, at most %" PRIu64 " reads in flight; "
                "FTL: %" PRIu64 " commands, %" PRIu64 " transfers; firmware: %" PRIu64 " admin commands answered\n",
                env.mem->read_bursts, env.mem->write_bursts, env.mem->max_reads_in_flight, env.ftl->commands,
                env.ftl->transfers, env.fw->admin_answered);
    if (ok && outstanding) {
      TB_ERROR("%zu commands still outstanding at the end", outstanding);
      ok = false;
    }
  } catch (const std::exception& e) {
    std::printf("ERROR: %s\n", e.what());
    ok = false;
  }
  if (Report::get().errors) ok = false;
  if (!cycles) cycles = Report::get().cycle;
  std::printf("%s: %" PRIu64 " cycles, %" PRIu64 " CQEs, %" PRIu64 " data bytes compared, %d errors\n", name.c_str(),
              cycles, cqes, bytes, Report::get().errors);
  std::printf("%s %s %" PRIu64 "\n", ok ? "PASS" : "FAIL", name.c_str(), seed);
  return ok ? 0 : 1;
}
