#include <cinttypes>
#include <map>

#include "host_mem.h"
#include "host_driver.h"
#include "ref_model.h"

using namespace sx;

static int failures = 0;
static int checks = 0;

#define EXPECT(cond)                                                  \
  do {                                                                \
    checks++;                                                         \
    if (!(cond)) {                                                    \
      failures++;                                                     \
      std::printf("unit check failed at line %d: %s\n", __LINE__, #cond); \
    }                                                                 \
  } while (0)

// Runs the host memory against a scripted master for a number of cycles.
struct HostBench {
  BuildInfo build;
  Rng rng{7};
  HostMem mem{build, rng};
  Pins pins;
  uint64_t cycle = 0;
  std::deque<AxiAx> ars;
  std::vector<AxiR> beats;
  bool rready = true;
  std::deque<AxiAx> aws;
  std::deque<AxiW> ws;

  HostBench() {
    pins.rst_n = true;
    pins.pcie.mrrs = 2;
    pins.pcie.mps = 2;
    mem.enabled = true;
  }
  void step() {
    mem.drive(pins);
    pins.host.ar_valid = !ars.empty();
    if (!ars.empty()) pins.host.ar = ars.front();
    pins.host.r_ready = rready;
    pins.host.aw_valid = !aws.empty();
    if (!aws.empty()) pins.host.aw = aws.front();
    pins.host.w_valid = !ws.empty();
    if (!ws.empty()) pins.host.w = ws.front();
    pins.host.b_ready = true;
    bool aw_fire = pins.host.aw_valid && pins.host.aw_ready;
    bool w_fire = pins.host.w_valid && pins.host.w_ready;
    bool ar_fire = pins.host.ar_valid && pins.host.ar_ready;
    bool r_fire = pins.host.r_valid && pins.host.r_ready;
    AxiR r = pins.host.r;
    mem.observe(pins, cycle);
    if (ar_fire) ars.pop_front();
    if (r_fire) beats.push_back(r);
    if (aw_fire) aws.pop_front();
    if (w_fire) ws.pop_front();
    cycle++;
  }
  // One full 32-byte beat at an aligned address
  void write_beat(uint64_t addr) {
    aws.push_back(AxiAx{0, addr, 0, 5, 1});
    AxiW w;
    w.strb = 0xffffffffu;
    w.last = true;
    ws.push_back(w);
    for (int c = 0; c < 40 && !(aws.empty() && ws.empty()); ++c) step();
  }
};

static void host_mem_checks() {
  // Backdoor and permissions
  {
    HostBench bench;
    bench.mem.write64(0x12345678, 0x1122334455667788ull);
    EXPECT(bench.mem.read64(0x12345678) == 0x1122334455667788ull);
    EXPECT(bench.mem.read8(0x999999) == 0);
    bench.mem.grant(0x1000, 16, kAccessRead);
    EXPECT(bench.mem.allowed(0x100f, kAccessRead));
    EXPECT(!bench.mem.allowed(0x1010, kAccessRead));
    EXPECT(!bench.mem.allowed(0x1000, kAccessWrite));
    bench.mem.revoke(0x1000, 16, kAccessRead);
    EXPECT(!bench.mem.allowed(0x1000, kAccessRead));
  }

  // Writes after a CQE: closed bytes fail until a new grant, bytes another command holds stay open
  {
    int before = Report::get().errors;
    HostBench bench;
    bench.mem.grant(0x20000, 64, kAccessWrite);
    bench.write_beat(0x20000);
    EXPECT(Report::get().errors == before && bench.mem.closed_writes == 0);
    bench.mem.revoke(0x20000, 64, kAccessWrite);
    bench.mem.close(0x20000, 64, "SQ 1 CID 5", 3);
    bench.write_beat(0x20020);
    EXPECT(Report::get().errors > before && bench.mem.closed_writes == 1);
    bench.mem.message_written(3);
    bench.write_beat(0x20000);
    EXPECT(bench.mem.closed_writes == 2);
    before = Report::get().errors;
    bench.mem.grant(0x20000, 32, kAccessWrite);
    bench.write_beat(0x20000);
    EXPECT(Report::get().errors == before && bench.mem.closed_writes == 2);
    bench.write_beat(0x20020);
    EXPECT(bench.mem.closed_writes == 3);

    bench.mem.grant(0x30000, 32, kAccessWrite);
    bench.mem.grant(0x30000, 32, kAccessWrite);
    bench.mem.revoke(0x30000, 32, kAccessWrite);
    bench.mem.close(0x30000, 32, "SQ 1 CID 6", 3);
    before = Report::get().errors;
    bench.write_beat(0x30000);
    EXPECT(Report::get().errors == before && bench.mem.closed_writes == 3);
    Report::get().errors = 0;
  }

  // Reads return the right bytes, reorder across IDs, interleave, and keep order per ID
  {
    HostBench bench;
    bench.mem.config.read_latency_min = 20;
    bench.mem.config.read_latency_max = 60;
    for (uint64_t a = 0; a < 0x4000; ++a) bench.mem.write8(0x40000 + a, uint8_t(a * 3 + 1));
    bench.mem.grant(0x40000, 0x4000, kAccessRead);
    for (uint32_t i = 0; i < 12; ++i) bench.ars.push_back(AxiAx{i % 4, 0x40000 + 0x200ull * i, 15, 5, 1});
    for (int c = 0; c < 2000; ++c) bench.step();
    EXPECT(bench.beats.size() == 12 * 16);
    std::map<uint32_t, std::vector<uint64_t>> per_id;  // burst order seen per ID
    std::map<uint32_t, uint32_t> beat_in_burst;
    bool interleaved = false, data_ok = true;
    uint32_t previous = 99;
    int switches = 0;
    for (const AxiR& r : bench.beats) {
      if (previous != 99 && r.id != previous && beat_in_burst[previous] != 0) interleaved = true;
      if (r.id != previous) switches++;
      previous = r.id;
      uint32_t n = beat_in_burst[r.id]++;
      size_t burst_index = per_id[r.id].size();
      uint64_t base = 0x40000 + 0x200ull * (r.id + 4 * burst_index) + 32ull * n;
      for (int lane = 0; lane < 32; ++lane) data_ok &= r.data[size_t(lane)] == uint8_t((base - 0x40000 + lane) * 3 + 1);
      if (r.last) {
        per_id[r.id].push_back(base);
        beat_in_burst[r.id] = 0;
      }
    }
    EXPECT(data_ok);
    EXPECT(interleaved);
    EXPECT(switches > 12);
    EXPECT(Report::get().errors == 0);
  }

  // A read held after its first beat holds the later reads of its ID and no other
  {
    HostBench bench;
    bench.mem.config.read_latency_min = bench.mem.config.read_latency_max = 20;
    bench.mem.grant(0x50000, 0x1000, kAccessRead);
    bench.mem.read_beat_hold = [](const AxiAx& ax, uint32_t beat) -> uint64_t {
      return ax.addr == 0x50000 && beat == 1 ? 300 : 0;
    };
    std::vector<std::pair<ReadBurst, uint64_t>> seen;
    bench.mem.on_read_beat = [&](const ReadBurst& beat) { seen.push_back({beat, bench.cycle}); };
    bench.ars.push_back(AxiAx{33, 0x50000, 1, 5, 1});
    bench.ars.push_back(AxiAx{33, 0x50040, 1, 5, 1});
    bench.ars.push_back(AxiAx{34, 0x50080, 1, 5, 1});
    for (int c = 0; c < 600; ++c) bench.step();
    EXPECT(seen.size() == 6);
    std::map<uint64_t, std::vector<uint64_t>> cycles;  // beat cycles per read
    for (auto& entry : seen) cycles[entry.first.addr].push_back(entry.second);
    EXPECT(cycles[0x50000].size() == 2 && cycles[0x50040].size() == 2 && cycles[0x50080].size() == 2);
    if (cycles[0x50000].size() == 2 && cycles[0x50040].size() == 2 && cycles[0x50080].size() == 2) {
      EXPECT(cycles[0x50000][1] >= cycles[0x50000][0] + 300);
      EXPECT(cycles[0x50040][0] > cycles[0x50000][1]);
      EXPECT(cycles[0x50080][1] < cycles[0x50000][1]);
    }
    EXPECT(!seen.empty() && seen.front().first.end == 0x50020 && !seen.front().first.last);
    EXPECT(Report::get().errors == 0);
  }

  // Faults the model must flag
  {
    int before = Report::get().errors;
    HostBench bench;
    bench.mem.grant(0x1000, 0x2000, kAccessRead);
    bench.ars.push_back(AxiAx{1, 0x1fe0, 1, 5, 1});  // crosses 4 KiB
    for (int c = 0; c < 5; ++c) bench.step();
    EXPECT(Report::get().errors > before);

    before = Report::get().errors;
    bench.ars.push_back(AxiAx{1, 0x5000, 0, 5, 1});  // not granted
    for (int c = 0; c < 5; ++c) bench.step();
    EXPECT(Report::get().errors > before);

    before = Report::get().errors;
    bench.ars.push_back(AxiAx{2, 0x1000, 31, 5, 1});  // 1 KiB over MRRS 512
    for (int c = 0; c < 5; ++c) bench.step();
    EXPECT(Report::get().errors > before);

    before = Report::get().errors;
    bench.rready = false;
    for (int c = 0; c < 800; ++c) bench.step();
    EXPECT(Report::get().errors > before);

    // 8-byte beats only for PRP list reads, and then no slack outside the entries
    before = Report::get().errors;
    bench.ars.push_back(AxiAx{48, 0x1008, 1, 3, 1});
    for (int c = 0; c < 5; ++c) bench.step();
    EXPECT(Report::get().errors == before);
    bench.ars.push_back(AxiAx{4, 0x1008, 1, 3, 1});
    for (int c = 0; c < 5; ++c) bench.step();
    EXPECT(Report::get().errors > before);
    before = Report::get().errors;
    bench.mem.grant(0x8000, 16, kAccessRead);
    bench.ars.push_back(AxiAx{49, 0x8000, 2, 3, 1});  // third entry not granted
    for (int c = 0; c < 5; ++c) bench.step();
    EXPECT(Report::get().errors > before);

    // Data reads: full-width beats from any address or one aligned narrow beat, and every byte asked for granted
    before = Report::get().errors;
    bench.rready = true;
    bench.mem.grant(0x9004, 0x100, kAccessRead);
    bench.ars.push_back(AxiAx{5, 0x9004, 2, 5, 1});  // unaligned start, ends at a beat boundary
    bench.ars.push_back(AxiAx{5, 0x9100, 0, 2, 1});  // one aligned 4-byte beat
    bench.ars.push_back(AxiAx{5, 0x90f0, 0, 4, 1});  // one aligned 16-byte beat
    for (int c = 0; c < 800; ++c) bench.step();
    EXPECT(Report::get().errors == before);
    bench.ars.push_back(AxiAx{6, 0x9000, 0, 5, 1});  // aligned beat asks for the 4 bytes before the region
    for (int c = 0; c < 5; ++c) bench.step();
    EXPECT(Report::get().errors == before + 1);
    bench.ars.push_back(AxiAx{6, 0x9102, 0, 2, 1});  // narrow beat not aligned to its size
    for (int c = 0; c < 5; ++c) bench.step();
    EXPECT(Report::get().errors == before + 2);
    bench.ars.push_back(AxiAx{6, 0x90f0, 1, 2, 1});  // narrow burst
    for (int c = 0; c < 5; ++c) bench.step();
    EXPECT(Report::get().errors == before + 3);
    bench.ars.push_back(AxiAx{32, 0x9000, 0, 5, 1});  // an SQE read keeps its beat slack
    for (int c = 0; c < 5; ++c) bench.step();
    EXPECT(Report::get().errors == before + 3);

    // Narrow and partial data beats carry their bytes on their own lanes, and inverted bytes on the others
    {
      HostBench lanes;
      lanes.mem.config.read_latency_min = lanes.mem.config.read_latency_max = 10;
      for (uint64_t a = 0; a < 0x100; ++a) lanes.mem.write8(0xa000 + a, uint8_t(a + 5));
      lanes.mem.grant(0xa000, 0x100, kAccessRead);
      lanes.ars.push_back(AxiAx{7, 0xa00c, 1, 5, 1});
      lanes.ars.push_back(AxiAx{8, 0xa048, 0, 3, 1});
      for (int c = 0; c < 200; ++c) lanes.step();
      EXPECT(lanes.beats.size() == 3);
      bool ok = lanes.beats.size() == 3;
      for (const AxiR& r : lanes.beats) {
        uint64_t base = r.id == 8 ? 0xa040 : 0xa000;
        if (r.id == 7 && r.last) base = 0xa020;
        for (int lane = 0; lane < 32 && ok; ++lane) {
          uint64_t a = base + uint64_t(lane);
          bool asked = r.id == 8 ? (a >= 0xa048 && a < 0xa050) : a >= 0xa00c;
          uint8_t real = uint8_t(a - 0xa000 + 5);
          ok &= r.data[size_t(lane)] == (asked ? real : uint8_t(~real));
        }
      }
      EXPECT(ok);
      EXPECT(Report::get().errors == before + 3);
    }

    before = Report::get().errors;
    bench.rready = true;
    bench.mem.enabled = false;
    bench.ars.push_back(AxiAx{3, 0x1000, 0, 5, 1});
    for (int c = 0; c < 5; ++c) bench.step();
    EXPECT(Report::get().errors > before);
  }
  Report::get().errors = 0;
}

static void ref_model_checks() {
  BuildInfo build;
  RefModel ref(build);
  ref.cfg.ns[0] = Namespace{true, 0, 1000};
  ref.cfg.ns[1] = Namespace{true, 3, 1000};
  std::map<uint64_t, uint64_t> memory;
  auto read64 = [&](uint64_t a) { return memory.count(a) ? memory[a] : 0; };

  // One page, two pages, list with a chain
  {
    Prediction p = ref.predict_io(1, make_io(op::kRead, 1, 1, 0, 7, 0x10000, 0), read64);
    EXPECT(p.status.ok() && p.to_ftl && p.map.size() == 1 && p.map[0].length == 4096);
    p = ref.predict_io(1, make_io(op::kWrite, 2, 1, 0, 7, 0x10200, 0x30000), read64);
    EXPECT(p.status.ok() && p.map.size() == 2 && p.map[0].length == 0xe00 && p.map[1].addr == 0x30000 &&
           p.map[1].length == 0x200);
    // PRP1 one dword before a page end, list whose last slot chains
    uint64_t list = 0x50000 + 4096 - 16;
    memory[list] = 0x61000;
    memory[list + 8] = 0x70000;  // chain
    memory[0x70000] = 0x62000;
    memory[0x70008] = 0x63000;
    p = ref.predict_io(1, make_io(op::kRead, 3, 2, 0, 2, 0x60ffc, list), read64);
    EXPECT(p.status.ok() && p.map.size() == 4);
    EXPECT(p.map[0].length == 4 && p.map[1].addr == 0x61000 && p.map[2].addr == 0x62000 && p.map[3].addr == 0x63000);
    EXPECT(p.map[3].length == 4096 * 3 - 4 - 8192);
    EXPECT(p.list_bytes.size() == 4);
  }

  // Local errors in their order
  {
    Prediction p = ref.predict_io(1, make_io(0x05, 1, 1, 0, 0, 0x1000, 0), read64);
    EXPECT(p.local && p.status.sc == sc::kInvalidOpcode && p.status.dnr);
    p = ref.predict_io(1, make_io(op::kRead, 1, 3, 5000, 0, 0x1000, 0), read64);
    EXPECT(p.local && p.status.sc == sc::kInvalidNamespace);
    p = ref.predict_io(1, make_io(op::kRead, 1, 1, 999, 1, 0x1002, 0), read64);
    EXPECT(p.local && p.status.sc == sc::kLbaOutOfRange);
    p = ref.predict_io(1, make_io(op::kRead, 1, 1, 0, 600, 0x1000, 0), read64);
    EXPECT(p.local && p.status.sc == sc::kInvalidField);
    p = ref.predict_io(1, make_io(op::kRead, 1, 1, 0, 0, 0x1002, 0), read64);
    EXPECT(p.local && p.status.sc == sc::kPrpOffsetInvalid);
    p = ref.predict_io(1, make_io(op::kRead, 1, 1, 0, 0, 1ull << 60, 0), read64);
    EXPECT(p.local && p.status.sc == sc::kInvalidField);
    p = ref.predict_io(1, make_io(op::kRead, 1, 1, 0, 15, 0x1000, 0x2010), read64);
    EXPECT(!p.local && p.walk_error && p.to_ftl && p.status.sc == sc::kPrpOffsetInvalid);
    p = ref.predict_io(1, make_io(op::kWriteZeroes, 1, 1, 999, 0, 0, 0), read64);
    EXPECT(p.status.ok() && p.to_ftl && p.length == 0);
  }

  // CQE checks: phase, overflow and the reported SQ head
  {
    ref.create_cq(1, 0x100000, 4, true, 1);
    ref.create_sq(1, 0x200000, 8, 1);
    for (uint16_t cid = 0; cid < 4; ++cid) ref.submit(1, cid, make_io(op::kFlush, cid, 1, 0, 0, 0, 0), read64);
    ref.sq_doorbell(1, 4);
    EXPECT(ref.sqe_read_request(0x200000, 0x200000 + 128));
    ref.sqe_read_done(0x200000, 0x200000 + 128);
    int before = Report::get().errors;
    Cqe cqe;
    cqe.sqid = 1;
    cqe.cid = 0;
    cqe.phase = true;
    cqe.sqhd = 2;
    ref.check_cqe(1, 0, cqe);
    EXPECT(Report::get().errors == before);
    cqe.cid = 1;
    cqe.sqhd = 3;  // entry 2 not fetched yet
    ref.check_cqe(1, 1, cqe);
    EXPECT(Report::get().errors == before + 1);
    cqe.cid = 2;
    cqe.sqhd = 2;
    cqe.phase = false;  // wrong phase, and its own entry has not arrived
    ref.check_cqe(1, 2, cqe);
    EXPECT(Report::get().errors == before + 3);
    cqe.cid = 3;
    cqe.phase = true;
    ref.check_cqe(1, 3, cqe);  // fourth entry of a 4-entry CQ with head 0
    EXPECT(Report::get().errors >= before + 4);
    EXPECT(!ref.sqe_read_request(0x200000, 0x200000 + 64));  // fetched twice
  }

  // The last CQE of an SQ with nothing outstanding must show every entry consumed, and an entry that arrived 3
  // cycles before the FTL completion must be reported
  {
    ref.create_cq(2, 0x300000, 8, true, 1);
    ref.create_sq(2, 0x400000, 2, 2);
    ref.submit(2, 7, make_io(op::kFlush, 7, 1, 0, 0, 0, 0), read64);
    ref.sq_doorbell(2, 1);
    EXPECT(ref.sqe_read_request(0x400000, 0x400000 + 64));
    Report::get().cycle = 100;
    ref.sqe_read_done(0x400000, 0x400000 + 64);
    ref.find(2, 7)->ftl_completed = 110;
    int before = Report::get().errors;
    Cqe cqe;
    cqe.sqid = 2;
    cqe.cid = 7;
    cqe.phase = true;
    cqe.sqhd = 0;
    ref.check_cqe(2, 0, cqe, 120);
    EXPECT(Report::get().errors == before + 2);
    ref.retire(*ref.find(2, 7));
    ref.create_sq(3, 0x500000, 2, 2);
    ref.submit(3, 0, make_io(op::kFlush, 8, 1, 0, 0, 0, 0), read64);
    ref.sq_doorbell(3, 1);
    EXPECT(ref.sqe_read_request(0x500000, 0x500000 + 64));
    ref.sqe_read_done(0x500000, 0x500000 + 64);
    cqe.sqid = 3;
    cqe.cid = 8;
    cqe.sqhd = 1;
    ref.check_cqe(2, 1, cqe, 130);
    EXPECT(Report::get().errors == before + 2);
  }

  // SQ head per entry
  {
    RefModel order(build);
    order.cfg.ns = ref.cfg.ns;
    order.create_cq(1, 0x100000, 32, true, 1);
    order.create_sq(1, 0x200000, 16, 1);
    int before = Report::get().errors;
    Cqe cqe;
    cqe.sqid = 1;
    cqe.phase = true;
    uint32_t cq_index = 0;
    auto post = [&](uint16_t cid, uint32_t head, uint64_t aw) {
      RefModel::Command& cmd = *order.find(1, cid);
      cqe.cid = cid;
      cqe.sqhd = uint16_t(head);
      cqe.status = order.expected_status(cmd);
      cqe.status.dnr = cmd.pred.local;
      order.check_cqe(1, cq_index++, cqe, aw);
      order.retire(*order.find(1, cid));
    };
    auto submit = [&](uint16_t first, uint16_t count, uint8_t opcode) {
      for (uint16_t cid = first; cid < first + count; ++cid)
        order.submit(1, cid, make_io(opcode, cid, 1, 0, 0, 0, 0), read64);
      order.sq_doorbell(1, uint32_t(first + count) % 16);
    };

    // Entries 0 and 1 in one read with entry 1 late: the command of entry 0 reports head 1 at once
    submit(0, 2, op::kFlush);
    EXPECT(order.sqe_read_request(0x200000, 0x200080));
    Report::get().cycle = 200;
    order.sqe_read_done(0x200000, 0x200020);  // first beat of entry 0
    EXPECT(order.sq_fetch_head(1) == 0);
    Report::get().cycle = 201;
    order.sqe_read_done(0x200000, 0x200040);
    EXPECT(order.sq_fetch_head(1) == 1);
    order.find(1, 0)->ftl_completed = 210;
    post(0, 1, 220);
    EXPECT(Report::get().errors == before);
    Report::get().cycle = 3000;
    order.sqe_read_done(0x200000, 0x200080);
    order.find(1, 1)->ftl_completed = 3001;
    post(1, 2, 3010);
    EXPECT(Report::get().errors == before);

    // A head that stays behind the command's own entry is wrong however late the rest arrived
    submit(2, 2, op::kFlush);
    EXPECT(order.sqe_read_request(0x200080, 0x200100));
    Report::get().cycle = 4000;
    order.sqe_read_done(0x200080, 0x200100);
    order.find(1, 2)->ftl_completed = 4001;
    order.find(1, 3)->ftl_completed = 4001;
    post(2, 2, 4010);
    EXPECT(Report::get().errors == before + 1);
    post(3, 3, 4011);  // entry 3 is its own, and nothing else is outstanding
    EXPECT(Report::get().errors == before + 3);

    // Arrived 2 cycles before the completion an entry may be left out, 3 cycles before it not
    submit(4, 3, op::kFlush);
    EXPECT(order.sqe_read_request(0x200100, 0x2001c0));
    Report::get().cycle = 5000;
    order.sqe_read_done(0x200100, 0x2001c0);
    order.find(1, 4)->ftl_completed = 5002;
    order.find(1, 5)->ftl_completed = 5003;
    post(4, 5, 5010);
    EXPECT(Report::get().errors == before + 3);
    post(5, 6, 5011);
    EXPECT(Report::get().errors == before + 4);
    post(6, 7, 5012);
    EXPECT(Report::get().errors == before + 4);

    // A local error is bound by the arrival of its own entry, and no head may pass an entry that arrived after the
    // AW
    submit(7, 2, 0x05);
    EXPECT(order.sqe_read_request(0x2001c0, 0x200200));
    EXPECT(order.sqe_read_request(0x200200, 0x200240));
    Report::get().cycle = 6000;
    order.sqe_read_done(0x2001c0, 0x200200);
    Report::get().cycle = 6003;
    order.sqe_read_done(0x200200, 0x200240);
    post(8, 8, 6010);  // its own entry 8 not covered
    EXPECT(Report::get().errors == before + 5);
    post(7, 9, 6002);  // AW before entry 8 arrived
    EXPECT(Report::get().errors == before + 6);

    // The lower bound does not apply where a drain was asked for or ran from 3 cycles before the completion, but the
    // own entry does
    submit(9, 2, op::kFlush);
    EXPECT(order.sqe_read_request(0x200240, 0x2002c0));
    Report::get().cycle = 7000;
    order.sqe_read_done(0x200240, 0x2002c0);
    order.find(1, 9)->ftl_completed = 7010;
    order.find(1, 10)->ftl_completed = 7010;
    order.last_drain_cycle = 7007;
    post(9, 10, 7020);  // entry 10 arrived long before, but the drain lifts the bound
    EXPECT(Report::get().errors == before + 6);
    post(10, 10, 7021);
    EXPECT(Report::get().errors == before + 8);  // own entry, and the last CQE
    Report::get().cycle = 0;
  }

  // SQE read IDs: one ID per SQ while it has reads in flight, different IDs for different SQs
  {
    SqeReadIds ids;
    int before = Report::get().errors;
    EXPECT(ids.request(32, 1));
    EXPECT(ids.request(32, 1));
    EXPECT(ids.request(33, 2));
    EXPECT(ids.shared == 1 && Report::get().errors == before);
    EXPECT(!ids.request(34, 1));  // SQ 1 still has two reads in flight on 32
    EXPECT(!ids.request(33, 3));  // 33 is SQ 2's
    EXPECT(Report::get().errors == before + 2);
    ids.clear();
    EXPECT(ids.request(32, 1));
    ids.returned(32);
    EXPECT(ids.request(33, 1));   // nothing of SQ 1 in flight, so a new ID is free to take
    EXPECT(ids.request(32, 1u << 16 | 1));  // SQ 1 of function 1
    EXPECT(Report::get().errors == before + 2);

    // At most one read per fetch tag in flight
    ids.clear();
    for (uint32_t i = 0; i < SqeReadIds::kTags; ++i) EXPECT(ids.request(32 + i % 4, 1 + i % 4));
    EXPECT(Report::get().errors == before + 2);
    EXPECT(!ids.request(32, 1));
    EXPECT(Report::get().errors == before + 3);
    ids.returned(33);
    ids.returned(32);
    EXPECT(ids.request(33, 2));
    EXPECT(Report::get().errors == before + 3);
  }

  // MSI-X: CQEs may share a message, a message needs a CQE for it, and with strict_merge a CQE or an
  // unmask since the previous one
  {
    ref.strict_merge = true;
    ref.create_cq(2, 0x300000, 16, true, 2);
    RefModel::Vector& v = ref.vectors[2];
    v.address = 0xfee00080;
    v.data = 0x42;
    int before = Report::get().errors;
    ref.cqe_posted_on(2, 10);
    ref.cqe_posted_on(2, 12);
    EXPECT(ref.owed(2));
    ref.msix_message(v.address, v.data, 14);
    EXPECT(!ref.owed(2));
    EXPECT(Report::get().errors == before);
    ref.msix_message(v.address, v.data, 16);
    EXPECT(Report::get().errors == before + 1);
    ref.set_mask(2, true, 20);
    ref.cqe_posted_on(2, 30);
    EXPECT(ref.owed(2));
    ref.set_mask(2, false, 40);
    ref.msix_message(v.address, v.data, 42);
    EXPECT(Report::get().errors == before + 1 && !ref.owed(2));
    ref.strict_merge = false;
    ref.cqe_posted_on(2, 50);
    ref.cqe_posted_on(2, 51);
    ref.msix_message(v.address, v.data, 52);
    ref.msix_message(v.address, v.data, 53);
    EXPECT(Report::get().errors == before + 1);
    ref.msix_message(v.address, v.data, 54);  // more messages than CQEs
    EXPECT(Report::get().errors == before + 2);
  }

  // Delete I/O SQ: which statuses stay legal, the check at the Delete's CQE, and the Delete and Abort predictions
  {
    RefModel del(build);
    del.cfg.ns[0] = Namespace{true, 0, 1000};
    del.create_cq(1, 0x400000, 16, false, 0);
    del.create_sq(1, 0x500000, 8, 1);
    for (uint16_t cid = 0; cid < 4; ++cid) del.submit(1, cid, make_io(op::kFlush, cid, 1, 0, 0, 0, 0), read64);
    del.sq_doorbell(1, 4);
    EXPECT(del.sqe_read_request(0x500000, 0x500000 + 192));
    del.sqe_read_done(0x500000, 0x500000 + 192);
    del.find(1, 0)->ftl_seen = true;
    del.find(1, 0)->ftl_status = generic(sc::kSuccess);  // completed by the FTL before the Delete
    del.find(1, 1)->ftl_seen = true;                      // held by the FTL
    EXPECT(del.predict_admin(make_admin(op::kDeleteCq, 9, 1, 0), read64).status.same_code(specific(sc::kInvalidQdelete)));
    EXPECT(del.predict_admin(make_admin(op::kDeleteSq, 9, 2, 0), read64).status.same_code(specific(sc::kInvalidQid)));
    EXPECT(del.predict_admin(make_admin(op::kDeleteSq, 9, 1, 0), read64).status.ok());
    del.delete_sq_rung(1);
    del.delete_sq_abort_seen(1);
    int before = Report::get().errors;
    Cqe cqe;
    cqe.sqid = 1;
    cqe.phase = true;
    cqe.cid = 0;
    cqe.sqhd = 3;
    cqe.status = generic(sc::kAbortSqDeleted);
    del.check_cqe(1, 0, cqe);  // settled before the Delete, so it keeps its status
    EXPECT(Report::get().errors == before + 1);
    del.retire(*del.find(1, 0));
    cqe.cid = 1;
    cqe.status = generic(sc::kSuccess);
    del.check_cqe(1, 1, cqe);  // the FTL held it at the abort of its SQ
    EXPECT(Report::get().errors == before + 2);
    del.retire(*del.find(1, 1));
    del.delete_sq_done(1);  // entry 2 fetched and not completed, entry 3 rung and never fetched
    EXPECT(Report::get().errors == before + 4);
    EXPECT(del.commands.empty() && !del.sqs.count(1));
    EXPECT(del.predict_admin(make_admin(op::kDeleteCq, 9, 1, 0), read64).status.ok());
    RefModel::Command& abort = del.submit(0, 0, make_admin(op::kAbort, 7, 1 | (2u << 16), 0), read64);
    EXPECT(abort.pred.local && !abort.pred.to_firmware && abort.dw0_legal.size() == 2);
  }

  // DNR of the statuses the block gives
  {
    RefModel dnr(build);
    dnr.cfg.ns[0] = Namespace{true, 0, 1000};
    dnr.create_cq(0, 0x300000, 16, false, 0);
    dnr.create_cq(1, 0x400000, 16, false, 0);
    dnr.create_sq(1, 0x500000, 8, 1);
    std::map<uint16_t, uint32_t> tails;
    // Errors reported for one CQE
    auto errors_of = [&](uint16_t sqid, uint16_t cid, Status status, bool dnr_bit, uint16_t sqhd = 5) {
      int before = Report::get().errors;
      Cqe cqe;
      cqe.sqid = sqid;
      cqe.cid = cid;
      cqe.phase = true;
      cqe.sqhd = sqid ? sqhd : 0;
      cqe.status = status;
      cqe.status.dnr = dnr_bit;
      uint16_t cqid = sqid ? 1 : 0;
      dnr.check_cqe(cqid, tails[cqid]++, cqe);
      dnr.retire(*dnr.find(sqid, cid));
      return Report::get().errors - before;
    };

    dnr.submit(1, 0, make_io(0x7f, 0, 1, 0, 0, 0, 0), read64);
    dnr.submit(1, 1, make_io(0x7f, 1, 1, 0, 0, 0, 0), read64);
    for (uint16_t cid = 2; cid < 5; ++cid) dnr.submit(1, cid, make_io(op::kFlush, cid, 1, 0, 0, 0, 0), read64);
    dnr.sq_doorbell(1, 5);
    EXPECT(dnr.sqe_read_request(0x500000, 0x500000 + 320));
    dnr.sqe_read_done(0x500000, 0x500000 + 320);
    EXPECT(errors_of(1, 0, generic(sc::kInvalidOpcode), true) == 0);
    EXPECT(errors_of(1, 1, generic(sc::kInvalidOpcode), false) == 1);
    dnr.find(1, 2)->host_error = true;
    EXPECT(errors_of(1, 2, generic(sc::kDataXferError), true) == 1);
    dnr.find(1, 3)->ftl_seen = dnr.find(1, 4)->ftl_seen = true;
    dnr.delete_sq_abort_seen(1);
    EXPECT(errors_of(1, 3, generic(sc::kAbortSqDeleted), true) == 1);
    // A status the FTL returned passes with its own DNR
    dnr.find(1, 4)->ftl_status = Status{0, sc::kAbortSqDeleted, true};
    EXPECT(errors_of(1, 4, generic(sc::kAbortSqDeleted), true) == 0);

    // An SGL fault carries its CFG_SGL code, DNR clear for 0x04, 0x07 and 0x08 and set for any other
    for (uint16_t cid = 5; cid < 7; ++cid) {
      RefModel::Command& cmd = dnr.submit(1, cid, make_io(op::kRead, cid, 1, 0, 0, 0, 0), read64);
      cmd.pred.walk_error = true;
      cmd.pred.status = generic(cid == 5 ? sc::kAbortSqDeleted : 0x1b);
      cmd.ftl_seen = true;
    }
    dnr.sq_doorbell(1, 7);
    EXPECT(dnr.sqe_read_request(0x500000 + 320, 0x500000 + 448));
    dnr.sqe_read_done(0x500000 + 320, 0x500000 + 448);
    EXPECT(errors_of(1, 5, generic(sc::kAbortSqDeleted), true, 7) == 1);
    EXPECT(errors_of(1, 6, generic(0x1b), false, 7) == 1);
    // A status the FTL returned keeps its DNR when it is the one expected
    dnr.submit(1, 7, make_io(op::kFlush, 7, 1, 0, 0, 0, 0), read64);
    dnr.sq_doorbell(1, 0);
    EXPECT(dnr.sqe_read_request(0x500000 + 448, 0x500000 + 512));
    dnr.sqe_read_done(0x500000 + 448, 0x500000 + 512);
    dnr.find(1, 7)->ftl_seen = true;
    dnr.find(1, 7)->ftl_status = Status{2, 0x81, true};
    EXPECT(errors_of(1, 7, Status{2, 0x81, false}, false, 0) == 1);

    dnr.submit(0, 0, make_admin(op::kCreateCq, 0, 0, 1), read64);
    EXPECT(errors_of(0, 0, specific(sc::kInvalidQid), false) == 1);
    dnr.submit(0, 1, make_admin(op::kAbort, 1, 1, 0), read64).forced = specific(sc::kAbortLimit);
    EXPECT(errors_of(0, 1, specific(sc::kAbortLimit), true) == 1);
    dnr.submit(0, 2, make_admin(op::kDeleteSq, 2, 1, 0), read64);
    EXPECT(errors_of(0, 2, generic(sc::kSuccess), true) == 0);
    // Firmware's status keeps its DNR
    dnr.submit(0, 3, make_admin(op::kIdentify, 3, 0, 0), read64).firmware_status = Status{0, sc::kInvalidField, true};
    EXPECT(errors_of(0, 3, generic(sc::kInvalidField), false) == 1);
  }
  Report::get().errors = 0;
}

// SGL walk and coalescing of the reference model
static void feature_model_checks() {
  BuildInfo build;
  Rng rng{11};
  HostMem mem(build, rng);
  RefModel ref(build);
  BarMaster bar(rng);
  HostDriver driver(build, rng, mem, ref, bar);
  ref.cfg.ns[0] = Namespace{true, 0, 1 << 20};
  auto read64 = [&](uint64_t a) { return mem.read64(a); };
  auto predict = [&](uint8_t opcode, const HostDriver::SglLayout& layout, uint32_t nlb, HostDriver::SglBuffer* out) {
    HostDriver::SglBuffer buffer = driver.make_sgl(layout);
    Sqe sqe = make_io(opcode, 1, 1, 0, nlb, 0, 0);
    set_sgl(sqe, buffer.sgl1);
    if (out) *out = buffer;
    return ref.predict_io(1, sqe, read64);
  };
  auto data = [](uint32_t length) { return SglDescriptor{0, length, sgl::kData, 0}; };
  auto pointer = [](uint8_t type) { return SglDescriptor{0, 0, type, 0}; };

  // Chain with a bucket and a zero-length block, segments across a page end
  {
    HostDriver::SglLayout layout;
    layout.sgl1 = pointer(sgl::kSegment);
    layout.segments = {{data(100), SglDescriptor{0, 50, sgl::kBucket, 0}, data(0), pointer(sgl::kLastSegment)},
                       {data(3000), data(6000)}};
    layout.cross_page = true;
    HostDriver::SglBuffer buffer;
    Prediction p = predict(op::kRead, layout, 15, &buffer);
    EXPECT(p.status.ok() && p.to_ftl && !p.walk_error);
    EXPECT(p.map.size() == 3 && p.map[0].offset == 0 && p.map[0].length == 100 && p.map[1].offset == 150 &&
           p.map[1].length == 3000 && p.map[2].offset == 3150 && p.map[2].length == 5042);
    EXPECT(p.buckets.size() == 1 && p.buckets[0].offset == 100 && p.buckets[0].length == 50);
    EXPECT(p.list_bytes.size() == 2 && p.list_bytes[0].length == 64 && p.list_bytes[1].length == 32);
    EXPECT(p.list_bytes[0].addr / kPage != (p.list_bytes[0].addr + 63) / kPage);
    EXPECT(buffer.sgl1.type == sgl::kSegment && buffer.sgl1.length == 64);
  }
  // Faults in walk order
  {
    auto fault = [&](uint8_t opcode, const HostDriver::SglLayout& layout) {
      Prediction p = predict(opcode, layout, 15, nullptr);
      return p.walk_error && p.to_ftl ? p.status.sc : 0xffffu;
    };
    HostDriver::SglLayout layout;
    layout.sgl1 = pointer(sgl::kLastSegment);
    layout.segments = {{data(100), SglDescriptor{0, 8092, 4, 0}}};
    EXPECT(fault(op::kRead, layout) == sc::kSglTypeInvalid);
    layout.segments = {{data(100), SglDescriptor{0, 8092, sgl::kBucket, 0}}};
    EXPECT(fault(op::kWrite, layout) == 0x11);
    EXPECT(fault(op::kRead, layout) == 0xffffu);
    layout.segments = {{data(100), data(0), data(8092)}};
    ref.cfg.sgl_zero_sc = 0x17;
    EXPECT(fault(op::kRead, layout) == 0x17);
    ref.cfg.sgl_zero_sc = 0;
    EXPECT(fault(op::kRead, layout) == 0xffffu);
    layout.segments = {{data(100), data(8091)}};
    EXPECT(fault(op::kWrite, layout) == sc::kSglLengthInvalid);
    layout.segments = {std::vector<SglDescriptor>(257, data(32))};
    EXPECT(fault(op::kRead, layout) == sc::kInvalidSglCount);
    layout.sgl1 = pointer(sgl::kSegment);
    layout.segments = {{data(100), pointer(sgl::kLastSegment), data(100)}, {data(8092)}};
    EXPECT(fault(op::kRead, layout) == sc::kInvalidSglSegment);
    layout.sgl1 = pointer(sgl::kLastSegment);
    layout.segments = {{data(100), pointer(sgl::kLastSegment)}, {data(8092)}};
    EXPECT(fault(op::kRead, layout) == sc::kInvalidSglSegment);
  }
  // PSDT
  {
    Sqe sqe = make_io(op::kRead, 1, 1, 0, 0, 0x10000, 0);
    sqe.set_dw(0, sqe.dw(0) | 2u << 14);
    EXPECT(ref.predict_io(1, sqe, read64).status.same_code(generic(sc::kInvalidField)));
    BuildInfo boot;
    boot.sgl = false;
    RefModel boot_ref(boot);
    boot_ref.cfg.ns[0] = Namespace{true, 0, 1 << 20};
    sqe.set_dw(0, (sqe.dw(0) & ~(3u << 14)) | 1u << 14);
    EXPECT(boot_ref.predict_io(1, sqe, read64).status.same_code(generic(sc::kInvalidField)));
  }
  // Coalescing: threshold 4, then time 2 ticks of 100 clocks
  {
    int before = Report::get().errors;
    ref.create_cq(1, 0x100000, 16, true, 1);
    RefModel::Vector& v = ref.vectors[1];
    v.address = 0xfee00040;
    v.data = 0x41;
    ref.cfg.coal_enable = true;
    ref.cfg.coal_threshold = 3;
    for (uint64_t c = 10; c < 13; ++c) ref.cqe_posted_on(1, c);
    EXPECT(!ref.owed(1));
    ref.msix_message(v.address, v.data, 14);
    EXPECT(Report::get().errors == before + 1);
    ref.cqe_posted_on(1, 20);
    ref.cqe_posted_on(1, 21);
    ref.cqe_posted_on(1, 22);
    ref.cqe_posted_on(1, 23);
    EXPECT(ref.owed(1));
    ref.msix_message(v.address, v.data, 30);
    EXPECT(Report::get().errors == before + 1 && !ref.owed(1));
    for (uint64_t c = 40; c < 44; ++c) ref.cqe_posted_on(1, c);
    ref.coalesce_advance(43 + ref.coal_latency + ref.coal_write_lag + 1);
    EXPECT(Report::get().errors == before + 2);

    // CQEs written while the message is queued are covered and start no count
    ref.coalesce_clear();
    for (uint64_t c = 50; c < 58; ++c) ref.cqe_posted_on(1, c);
    EXPECT(ref.owed(1) && ref.coalescing[1].covered == 4 && ref.coalescing[1].count == 0);
    ref.msix_message(v.address, v.data, 60);
    EXPECT(!ref.owed(1) && ref.coalescing[1].threshold_fires == 1);
    ref.cqe_posted_on(1, 70);
    EXPECT(ref.coalescing[1].count == 1);

    // Time 2 ticks of 100 clocks: from one tick before to one tick and two scans of 72 vectors after
    ref.cfg.coal_threshold = 255;
    ref.cfg.coal_time = 2;
    ref.cfg.coal_tick = 100;
    ref.coalesce_clear();
    ref.cqe_posted_on(1, 1000);
    ref.coalesce_advance(1150);
    EXPECT(!ref.owed(1) && ref.coal_timer_running(1));
    ref.msix_message(v.address, v.data, 1100);
    EXPECT(Report::get().errors == before + 2 && !ref.coal_timer_running(1));
    ref.cqe_posted_on(1, 1500);
    ref.msix_message(v.address, v.data, 1599);
    EXPECT(Report::get().errors == before + 3);
    ref.cqe_posted_on(1, 2000);
    ref.msix_message(v.address, v.data, 2000 + 200 + 100 + 144);
    EXPECT(Report::get().errors == before + 3);
    ref.cqe_posted_on(1, 3000);
    ref.msix_message(v.address, v.data, 3000 + 200 + 100 + 145);
    EXPECT(Report::get().errors == before + 4);
    ref.cqe_posted_on(1, 4000);
    ref.coalesce_advance(4000 + 444 + ref.coal_write_lag);
    EXPECT(Report::get().errors == before + 4);
    ref.coalesce_advance(4000 + 444 + ref.coal_write_lag + 1);
    EXPECT(Report::get().errors == before + 5);
    ref.cfg.coal_disable[1] = true;
    EXPECT(!ref.aggregated(1) && !ref.aggregated(0));
  }
  // Arbitration plan
  {
    ref.cfg.ams = 1;
    ref.cfg.arb = 7u << 24 | 3u << 16 | 0u << 8;
    WrrPlan plan = ref.wrr_plan({0, 2, 2, 2});
    EXPECT(plan.share[1] > 0.61 && plan.share[1] < 0.62 && plan.share[3] > 0.076 && plan.share[3] < 0.077);
    EXPECT(ref.wrr_plan({1, 2, 2, 2}).share[0] == 1.0);
    ref.cfg.ams = 0;
    EXPECT(ref.wrr_plan({1, 2, 2, 2}).share[0] > 0.142 && ref.wrr_plan({1, 2, 2, 2}).share[0] < 0.143);
  }
  Report::get().errors = 0;
}

// Functions: host memory regions by function, gates, and a VF's model with local numbers
static void function_checks() {
  {
    HostBench bench;
    bench.mem.open_gate(3);
    int before = Report::get().errors;
    bench.mem.grant(0x40000, 64, kAccessWrite, 3);
    bench.write_beat(0x40000);
    EXPECT(Report::get().errors == before + 1 && bench.mem.function_errors == 1);
    bench.aws.push_back(AxiAx{0, 0x40020, 0, 5, 1, 3});
    AxiW w;
    w.strb = 0xffffffffu;
    w.last = true;
    bench.ws.push_back(w);
    for (int c = 0; c < 40 && !bench.aws.empty(); ++c) bench.step();
    for (int c = 0; c < 40; ++c) bench.step();
    EXPECT(Report::get().errors == before + 1 && bench.mem.function_errors == 1);

    // A closed gate and bus master enable low of function 5 fail its read
    bench.mem.grant(0x50000, 64, kAccessRead, 5);
    bench.ars.push_back(AxiAx{0, 0x50000, 0, 5, 1, 5});
    for (int c = 0; c < 40 && !bench.ars.empty(); ++c) bench.step();
    EXPECT(Report::get().errors == before + 2);
    bench.mem.open_gate(5);
    bench.pins.pcie.bus_master_en &= ~(1u << 5);
    bench.mem.bme_fell(5, bench.cycle);
    bench.ars.push_back(AxiAx{0, 0x50000, 0, 5, 1, 5});
    bench.mem.ar_raised = bench.cycle + 1;
    for (int c = 0; c < 40 && !bench.ars.empty(); ++c) bench.step();
    EXPECT(Report::get().errors == before + 3);
    bench.mem.revoke_function(5);
    EXPECT(!bench.mem.allowed(0x50000, kAccessRead) && bench.mem.allowed(0x40000, kAccessWrite));
    Report::get().errors = 0;
  }
  {
    BuildInfo build;
    RefModel pf(build);
    pf.cfg.ns[0] = Namespace{true, 0, 1 << 20};
    pf.cfg.ns[3] = Namespace{true, 0, 1 << 20};
    RefModel vf(build, 2, &pf);
    vf.res = FnResources{17, 8, 18, 9, 0x1};
    auto read64 = [](uint64_t) { return uint64_t(0); };
    Sqe sqe = make_io(op::kRead, 1, 1, 0, 0, 0x10000, 0);
    Prediction pred = vf.predict_io(3, sqe, read64);
    EXPECT(pred.to_ftl && pred.ftl.fn == 2 && pred.ftl.sqid == 19);
    sqe.set_dw(1, 4);
    EXPECT(vf.predict_io(3, sqe, read64).status.same_code(generic(sc::kInvalidNamespace)));
    EXPECT(pf.predict_io(3, sqe, read64).to_ftl);
    Sqe create = make_admin(op::kCreateCq, 1, 9 | (15u << 16), 3, 0x20000);
    EXPECT(vf.predict_admin(create, read64).status.same_code(specific(sc::kInvalidQid)));
    create = make_admin(op::kCreateCq, 1, 8 | (15u << 16), 3 | (9u << 16), 0x20000);
    EXPECT(vf.predict_admin(create, read64).status.same_code(specific(sc::kInvalidVector)));
    create = make_admin(op::kCreateCq, 1, 8 | (15u << 16), 3 | (8u << 16), 0x20000);
    EXPECT(vf.predict_admin(create, read64).status.ok());
    EXPECT(vf.local_sqid(24) == 8 && vf.owns_sq(24) && !vf.owns_sq(25) && vf.abort_limit() == 1);
    Report::get().errors = 0;
  }
}

int main() {
  Report::get().quiet = true;
  host_mem_checks();
  ref_model_checks();
  feature_model_checks();
  function_checks();
  std::printf("unit: %d checks, %d failed\n", checks, failures);
  std::printf("%s unit 0\n", failures ? "FAIL" : "PASS");
  return failures ? 1 : 0;
}
