#include "env.h"

#include <algorithm>
#include <cstdlib>

#include "Vtb_top.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif
#ifdef TB_TRACE
#include "verilated_fst_c.h"
#endif

namespace sx {

// WIDE PORTS
template <typename Wide>
static void wide_to_bytes(const Wide& wide, Beat& out) {
  for (int word = 0; word < 8; ++word)
    for (int byte = 0; byte < 4; ++byte) out[size_t(4 * word + byte)] = uint8_t(wide[word] >> (8 * byte));
}

template <typename Wide>
static void bytes_to_wide(const Beat& in, Wide& wide) {
  for (int word = 0; word < 8; ++word) {
    uint32_t value = 0;
    for (int byte = 3; byte >= 0; --byte) value = (value << 8) | in[size_t(4 * word + byte)];
    wide[word] = value;
  }
}

Env::Env(const EnvOptions& opts) : options(opts), rng(opts.seed) {
  context_ = std::make_unique<VerilatedContext>();
  if (opts.argc) context_->commandArgs(opts.argc, opts.argv);
  context_->randReset(2);
  context_->randSeed(int(opts.seed & 0x7fffffff));
  top_ = std::make_unique<Vtb_top>(context_.get(), "top");
#ifdef TB_TRACE
  if (!options.trace.empty()) {
    context_->traceEverOn(true);
    tracer_ = std::make_shared<VerilatedFstC>();
    top_->trace(tracer_.get(), 99);
    tracer_->open(options.trace.c_str());
  }
#endif
  // Start with reset high so that lowering it is an edge for the asynchronous reset.
  top_->rst_n = 1;
  top_->clk = 0;
  top_->eval();
  top_->rst_n = 0;
  top_->eval();
  build.beat_bytes = int(top_->cfg_data_width / 8);
  build.io_queues = int(top_->cfg_io_queues);
  build.slots = int(top_->cfg_slots);
  build.functions = int(top_->cfg_functions);
  build.vector_pool = int(top_->cfg_vectors);
  // The PF owns vectors 0 to the I/O queue count after reset, and the rest of the pool is for the VFs.
  build.vectors = std::min(int(top_->cfg_vectors), int(top_->cfg_io_queues) + 1);
  build.namespaces = int(top_->cfg_namespaces);
  build.mdts_bytes = top_->cfg_mdts_bytes;
  build.queue_entries = int(top_->cfg_queue_entries);
  build.sgl = top_->cfg_sgl;
  build.hmb = top_->cfg_hmb;

  mem = std::make_unique<HostMem>(build, rng);
  bar = std::make_unique<BarMaster>(rng);
  for (int f = 0; f < build.functions; ++f)
    controllers.push_back(std::make_unique<Controller>(*this, uint32_t(f), f ? controllers[0]->ref.get() : nullptr));
  ref = controllers[0]->ref.get();
  driver = controllers[0]->driver.get();
  ftl = std::make_unique<FtlModel>(build, rng, *ref);
  fw = std::make_unique<FwModel>(build, rng, *ref, *ftl);
  fw->refs.clear();
  for (auto& controller : controllers) fw->refs.push_back(controller->ref.get());

  // Default namespaces: 512 B and 4 KiB formats, one inactive
  ref->cfg.ns[0] = Namespace{true, 0, 1ull << 24};
  ref->cfg.ns[1] = Namespace{true, 3, 1ull << 20};
  ref->cfg.ns[2] = Namespace{false, 0, 0};
  ref->cfg.ns[3] = Namespace{true, 0, 4096};

  ftl->slot_taken_elsewhere = [this](uint32_t slot) { return fw->holds(slot); };
  ftl->on_abort = [this](const FtlCmd& cmd, uint64_t at) {
    if (cmd.kind == kFtlAbortAll)
      for (int f = 0; f < functions(); ++f)
        if (cmd.all_fn || cmd.fn == uint32_t(f)) drain_cycle_of(uint32_t(f)) = at;
    if (cmd.kind == kFtlAbortSq && cmd.fn < uint32_t(functions())) {
      RefModel& owner = *controllers[cmd.fn]->ref;
      if (!owner.owns_sq(uint16_t(cmd.sqid)))
        TB_ERROR("abort of SQ %u names function %u, which does not own it", cmd.sqid, cmd.fn);
      owner.delete_sq_abort_seen(owner.local_sqid(uint16_t(cmd.sqid)));
    }
  };
  ftl->find_command = [this](uint32_t f, uint16_t sqid, uint16_t cid) -> RefModel::Command* {
    if (f >= uint32_t(functions())) {
      TB_ERROR("FTL descriptor of function %u, the build has %d", f, functions());
      return nullptr;
    }
    RefModel& owner = *controllers[f]->ref;
    if (!owner.owns_sq(sqid)) {
      for (auto& other : controllers)
        if (other->ref->owns_sq(sqid))
          TB_ERROR("FTL descriptor names SQ %u CID %u with function %u, the SQ is function %u's", sqid, cid, f,
                   other->fn);
      return nullptr;
    }
    return owner.find(owner.local_sqid(sqid), cid);
  };
  mem->on_write = [this](const WriteBurst& burst) { on_write(burst); };
  mem->on_read_beat = [this](const ReadBurst& beat) {
    if (!is_sqe_id(beat.id)) return;
    if (Controller* owner = sq_owner(beat.addr)) owner->ref->sqe_read_done(beat.addr, beat.end);
    if (beat.last) sqe_ids.returned(beat.id);
  };
  mem->write_resp_hook = [this](const AxiAx& ax, uint64_t) -> uint32_t {
    if (!inject_write_error_for) return 0;
    RefModel::Command* cmd = ref->find(uint16_t(inject_write_error_for >> 16), uint16_t(inject_write_error_for));
    if (!cmd) return 0;
    for (const HostSeg& seg : cmd->pred.map) {
      if (ax.addr < seg.addr || ax.addr >= seg.addr + seg.length) continue;
      // Only the burst that carries the last byte of the command, unless every burst is hit.
      uint64_t end = (ax.addr & ~uint64_t(build.beat_bytes - 1)) + uint64_t(ax.len + 1) * build.beat_bytes;
      const HostSeg& tail = cmd->pred.map.back();
      bool last = tail.addr + tail.length > ax.addr && tail.addr + tail.length <= end;
      if (inject_last_burst_only && !last) return 0;
      cmd->host_error = true;
      inject_write_error_for = 0;
      return 2;
    }
    return 0;
  };
  mem->read_resp_hook = [this](const AxiAx& ax) -> uint32_t {
    if (inject_read == ReadFault::kNone) return 0;
    if (inject_read == ReadFault::kSqe) {
      if (ax.id < 32 || ax.id >= 48) return 0;
      injected_sqe_addr = ax.addr;
      inject_read = ReadFault::kNone;
      return 2;
    }
    RefModel::Command* cmd = ref->find(uint16_t(inject_read_for >> 16), uint16_t(inject_read_for));
    if (!cmd) return 0;
    bool list = inject_read == ReadFault::kList;
    if (list ? (ax.id < 48 || ax.id >= 52) : ax.id >= 32) return 0;
    for (const HostSeg& seg : list ? cmd->pred.list_bytes : cmd->pred.map) {
      if (ax.addr + (1ull << ax.size) <= seg.addr || ax.addr >= seg.addr + seg.length) continue;
      cmd->host_error = true;
      inject_read = ReadFault::kNone;
      return 2;
    }
    return 0;
  };
  pins.pcie.mps = 2;
  pins.pcie.mrrs = 2;
}

Env::~Env() {
#ifdef TB_TRACE
  if (tracer_) tracer_->close();
#endif
  top_->final();
#if VM_COVERAGE
  context_->coveragep()->write();
#endif
}

// PIN TRANSFER
void Env::to_top() {
  Vtb_top& t = *top_;
  t.rst_n = pins.rst_n;

  t.bar_aw_valid = pins.bar.aw_valid;
  t.bar_aw_id = pins.bar.aw.id;
  t.bar_aw_user = pins.bar.aw.user;
  t.bar_aw_addr = uint16_t(pins.bar.aw.addr);
  t.bar_aw_len = pins.bar.aw.len;
  t.bar_aw_size = pins.bar.aw.size;
  t.bar_aw_burst = pins.bar.aw.burst;
  t.bar_w_valid = pins.bar.w_valid;
  t.bar_w_data = get_le(pins.bar.w.data.data(), 8);
  t.bar_w_strb = pins.bar.w.strb & 0xff;
  t.bar_w_last = pins.bar.w.last;
  t.bar_b_ready = pins.bar.b_ready;
  t.bar_ar_valid = pins.bar.ar_valid;
  t.bar_ar_id = pins.bar.ar.id;
  t.bar_ar_user = pins.bar.ar.user;
  t.bar_ar_addr = uint16_t(pins.bar.ar.addr);
  t.bar_ar_len = pins.bar.ar.len;
  t.bar_ar_size = pins.bar.ar.size;
  t.bar_ar_burst = pins.bar.ar.burst;
  t.bar_r_ready = pins.bar.r_ready;

  t.host_aw_ready = pins.host.aw_ready;
  t.host_w_ready = pins.host.w_ready;
  t.host_b_valid = pins.host.b_valid;
  t.host_b_id = pins.host.b.id;
  t.host_b_resp = pins.host.b.resp;
  t.host_ar_ready = pins.host.ar_ready;
  t.host_r_valid = pins.host.r_valid;
  t.host_r_id = pins.host.r.id;
  bytes_to_wide(pins.host.r.data, t.host_r_data);
  t.host_r_resp = pins.host.r.resp;
  t.host_r_last = pins.host.r.last;

  t.pcie_bus_master_en = pins.pcie.bus_master_en;
  t.pcie_msix_en = pins.pcie.msix_en;
  t.pcie_msix_fmask = pins.pcie.msix_fmask;
  t.pcie_mps = pins.pcie.mps;
  t.pcie_mrrs = pins.pcie.mrrs;
  t.pcie_flr_req = pins.pcie.flr_req;

  t.cmd_ready = pins.cmd_ready;
  t.xfer_valid = pins.xfer_valid;
  t.xfer_tag = pins.xfer.tag;
  t.xfer_slot = uint16_t(pins.xfer.slot);
  t.xfer_to_host = pins.xfer.to_host;
  t.xfer_hmb = pins.xfer.hmb;
  t.xfer_sram_addr = pins.xfer.sram_addr;
  t.xfer_offset = pins.xfer.offset;
  t.xfer_length = pins.xfer.length;
  t.xfer_total = pins.xfer.total;
  t.done_ready = pins.done_ready;
  t.cpl_valid = pins.cpl_valid;
  t.cpl_kind = pins.cpl.kind;
  t.cpl_slot = uint16_t(pins.cpl.slot);
  t.cpl_status = pins.cpl.status.pack();
  t.cpl_found = pins.cpl.found;

  t.sram_aw_ready = pins.sram.aw_ready;
  t.sram_w_ready = pins.sram.w_ready;
  t.sram_b_valid = pins.sram.b_valid;
  t.sram_b_id = pins.sram.b.id;
  t.sram_b_resp = pins.sram.b.resp;
  t.sram_ar_ready = pins.sram.ar_ready;
  t.sram_r_valid = pins.sram.r_valid;
  t.sram_r_id = pins.sram.r.id;
  bytes_to_wide(pins.sram.r.data, t.sram_r_data);
  t.sram_r_resp = pins.sram.r.resp;
  t.sram_r_last = pins.sram.r.last;

  t.fw_aw_valid = pins.fw.aw_valid;
  t.fw_aw_addr = uint16_t(pins.fw.aw_addr);
  t.fw_w_valid = pins.fw.w_valid;
  t.fw_w_data = pins.fw.w_data;
  t.fw_w_strb = pins.fw.w_strb;
  t.fw_b_ready = pins.fw.b_ready;
  t.fw_ar_valid = pins.fw.ar_valid;
  t.fw_ar_addr = uint16_t(pins.fw.ar_addr);
  t.fw_r_ready = pins.fw.r_ready;
}

void Env::from_top() {
  Vtb_top& t = *top_;
  pins.bar.aw_ready = t.bar_aw_ready;
  pins.bar.w_ready = t.bar_w_ready;
  pins.bar.b_valid = t.bar_b_valid;
  pins.bar.b.id = t.bar_b_id;
  pins.bar.b.resp = t.bar_b_resp;
  pins.bar.ar_ready = t.bar_ar_ready;
  pins.bar.r_valid = t.bar_r_valid;
  pins.bar.r.id = t.bar_r_id;
  put_le(pins.bar.r.data.data(), t.bar_r_data, 8);
  pins.bar.r.resp = t.bar_r_resp;
  pins.bar.r.last = t.bar_r_last;

  pins.host.aw_valid = t.host_aw_valid;
  pins.host.aw = AxiAx{t.host_aw_id, t.host_aw_addr, t.host_aw_len, t.host_aw_size, t.host_aw_burst, t.host_aw_user};
  pins.host.w_valid = t.host_w_valid;
  wide_to_bytes(t.host_w_data, pins.host.w.data);
  pins.host.w.strb = t.host_w_strb;
  pins.host.w.last = t.host_w_last;
  pins.host.b_ready = t.host_b_ready;
  pins.host.ar_valid = t.host_ar_valid;
  pins.host.ar = AxiAx{t.host_ar_id, t.host_ar_addr, t.host_ar_len, t.host_ar_size, t.host_ar_burst, t.host_ar_user};
  pins.host.r_ready = t.host_r_ready;
  pins.flr_done = t.flr_done;

  pins.cmd_valid = t.cmd_valid;
  pins.cmd.kind = t.cmd_kind;
  pins.cmd.fn = t.cmd_fn;
  pins.cmd.all_fn = t.cmd_all_fn;
  pins.cmd.slot = t.cmd_slot;
  pins.cmd.sqid = t.cmd_sqid;
  pins.cmd.cid = t.cmd_cid;
  pins.cmd.opcode = t.cmd_opcode;
  pins.cmd.ns = t.cmd_ns;
  pins.cmd.slba = t.cmd_slba;
  pins.cmd.nlb = t.cmd_nlb;
  pins.cmd.attr = t.cmd_attr;
  pins.xfer_ready = t.xfer_ready;
  pins.done_valid = t.done_valid;
  pins.done.tag = t.done_tag;
  pins.done.slot = t.done_slot;
  pins.done.status = t.done_status;
  pins.cpl_ready = t.cpl_ready;

  pins.sram.aw_valid = t.sram_aw_valid;
  pins.sram.aw = AxiAx{t.sram_aw_id, t.sram_aw_addr, t.sram_aw_len, t.sram_aw_size, t.sram_aw_burst};
  pins.sram.w_valid = t.sram_w_valid;
  wide_to_bytes(t.sram_w_data, pins.sram.w.data);
  pins.sram.w.strb = t.sram_w_strb;
  pins.sram.w.last = t.sram_w_last;
  pins.sram.b_ready = t.sram_b_ready;
  pins.sram.ar_valid = t.sram_ar_valid;
  pins.sram.ar = AxiAx{t.sram_ar_id, t.sram_ar_addr, t.sram_ar_len, t.sram_ar_size, t.sram_ar_burst};
  pins.sram.r_ready = t.sram_r_ready;

  pins.fw.aw_ready = t.fw_aw_ready;
  pins.fw.w_ready = t.fw_w_ready;
  pins.fw.b_valid = t.fw_b_valid;
  pins.fw.b_resp = t.fw_b_resp;
  pins.fw.ar_ready = t.fw_ar_ready;
  pins.fw.r_valid = t.fw_r_valid;
  pins.fw.r_data = t.fw_r_data;
  pins.fw.r_resp = t.fw_r_resp;
  pins.fw_irq = t.fw_irq;
}

// CYCLE
void Env::step() {
  Report::get().cycle = cycle;
  ftl->drain_requested_fns = 0;
  for (int f = 0; f < functions(); ++f)
    // Bus master enable low may turn into a fatal error, whose drain starts before its abort-all is seen.
    if (bar->fn_drain_asked[size_t(f)] || ((pins.pcie.flr_req >> f) & 1) || (pins.pcie.flr_req & 1) ||
        !((pins.pcie.bus_master_en >> f) & 1))
      ftl->drain_requested_fns |= 1u << f;
  if (pins.rst_n) {
    mem->drive(pins);
    ftl->drive(pins);
    fw->drive(pins);
    bar->drive(pins);
    if (on_drive) on_drive(pins);
  } else {
    Pins idle;
    idle.pcie = pins.pcie;
    pins = idle;
  }
  to_top();
  top_->clk = 0;
  top_->eval();
#ifdef TB_TRACE
  if (tracer_) tracer_->dump(context_->time());
  context_->timeInc(1);
#endif
  from_top();
  if (ftl->same_cycle && pins.rst_n) settle_ftl();

  if (!pins.rst_n) {
    if (pins.host.aw_valid || pins.host.ar_valid || pins.host.w_valid || pins.cmd_valid || pins.done_valid ||
        pins.sram.aw_valid || pins.sram.ar_valid || pins.sram.w_valid || pins.bar.b_valid || pins.bar.r_valid ||
        pins.fw.b_valid || pins.fw.r_valid)
      TB_ERROR("valid output high while rst_n is low");
    const std::pair<const char*, bool> readies[] = {
        {"bar aw", pins.bar.aw_ready}, {"bar w", pins.bar.w_ready},   {"bar ar", pins.bar.ar_ready},
        {"xfer", pins.xfer_ready},     {"cpl", pins.cpl_ready},       {"fw aw", pins.fw.aw_ready},
        {"fw w", pins.fw.w_ready},     {"fw ar", pins.fw.ar_ready},   {"host b", pins.host.b_ready},
        {"host r", pins.host.r_ready}, {"sram b", pins.sram.b_ready}, {"sram r", pins.sram.r_ready}};
    for (const auto& ready : readies)
      if (check_reset_readies && ready.second) TB_ERROR("%s ready high while rst_n is low", ready.first);
  } else {
    for (int f = 0; f < functions(); ++f) {
      uint32_t bit = 1u << f;
      // A PF FLR resets every function with the global drain.
      if ((pins.flr_done & bit) && !(flr_done_ & bit)) {
        for (int g = 0; g < functions(); ++g)
          if (g == f || f == 0) mem->close_gate(uint32_t(g), f ? "its flr_done_o has risen" : "the PF's flr_done_o has risen");
      }
      if (!(pins.pcie.bus_master_en & bit) && (bme_ & bit)) mem->bme_fell(uint32_t(f), cycle);
    }
    flr_done_ = pins.flr_done;
    bme_ = pins.pcie.bus_master_en;
    uint64_t ar_raised = check_new_request("host read", pins.host.ar_valid, pins.host.ar_ready, pins.host.ar, host_ar_since_);
    mem->ar_raised = ar_raised;
    mem->aw_raised = check_new_request("host write", pins.host.aw_valid, pins.host.aw_ready, pins.host.aw, host_aw_since_);
    check_new_request("SRAM read", pins.sram.ar_valid, pins.sram.ar_ready, pins.sram.ar, sram_ar_since_, false);
    check_new_request("SRAM write", pins.sram.aw_valid, pins.sram.aw_ready, pins.sram.aw, sram_aw_since_, false);
    if (pins.host.ar_valid && pins.host.ar_ready) {
      const AxiAx& ax = pins.host.ar;
      uint64_t end = (ax.addr & ~uint64_t(build.beat_bytes - 1)) + uint64_t(ax.len + 1) * build.beat_bytes;
      if (ax.id >= 32 && ax.id < 48) {
        int sqid = -1;
        Controller* owner = sq_owner(ax.addr, &sqid);
        if (!owner) {
          TB_ERROR("SQE read id %u at 0x%llx outside every SQ ring", ax.id, (unsigned long long)ax.addr);
        } else {
          function_checks++;
          if (ax.user != owner->fn)
            TB_ERROR("SQE read of function %u SQ %d at 0x%llx carries function %u", owner->fn, sqid,
                     (unsigned long long)ax.addr, ax.user);
          // Entries rung before a Delete I/O SQ are still fetched after the abort of the SQ, so only the model's
          // entry states limit these reads
          owner->ref->sqe_read_request(ax.addr, end);
          sqe_ids.request(ax.id, owner->fn << 16 | uint32_t(sqid));
        }
      } else if (is_hmb_id(ax.id) && ax.user != 0) {
        TB_ERROR("HMB descriptor read at 0x%llx carries function %u, not the PF", (unsigned long long)ax.addr, ax.user);
      } else if (ax.id >= 54) {
        TB_ERROR("host read with unassigned id %u", ax.id);
      }
      if (on_host_ar) on_host_ar(ax, cycle);
    }
    if (pins.host.aw_valid && pins.host.aw_ready) {
      if (pins.host.aw.id != 0) TB_ERROR("host write with id %u", pins.host.aw.id);
      if (on_host_aw) on_host_aw(pins.host.aw, cycle);
    }
    track_open();
    for (int f = 0; f < functions(); ++f)
      if (ftl->draining(uint32_t(f))) controllers[size_t(f)]->ref->last_drain_cycle = cycle;
    mem->observe(pins, cycle);
    ftl->observe(pins, cycle);
    fw->observe(pins, cycle);
    bar->observe(pins, cycle);
    if (on_cycle) on_cycle();
  }

  top_->clk = 1;
  top_->eval();
#ifdef TB_TRACE
  if (tracer_) tracer_->dump(context_->time());
  context_->timeInc(1);
#endif
  if (pins.rst_n) {
    for (auto& controller : controllers) {
      controller->driver->poll(cycle);
      controller->ref->host_write_stalls = mem->write_stalls;
      controller->ref->coalesce_advance(cycle);
    }
  }
  cycle++;
  if (cycle > options.max_cycles) {
    TB_ERROR("watchdog: %llu cycles", (unsigned long long)options.max_cycles);
    throw std::runtime_error("watchdog");
  }
}

// SAME-CYCLE FTL
// Every model drives its inputs from outputs sampled in the cycle before, as if through a register, so the other
// runs cannot see a same-cycle path. Here the FTL inputs are recomputed from this cycle's outputs and the design is
// evaluated again with clk still low, which clocks no flop, so an output that moves has a combinational path from
// the input just changed.
void Env::reevaluate(const char* input, bool own_xfer, bool own_cpl) {
  to_top();
  top_->eval();
  from_top();
  const Pins& was = settled_;
  auto moved = [&](const char* output, bool changed, uint64_t from, uint64_t to) {
    if (changed)
      TB_ERROR("%s changed from 0x%llx to 0x%llx in the same cycle after %s changed (done valid %d status %u, "
               "cpl valid %d, xfer valid %d, cmd valid %d)",
               output, (unsigned long long)from, (unsigned long long)to, input, pins.done_valid, pins.done.status,
               pins.cpl_valid, pins.xfer_valid, pins.cmd_valid);
  };
  // A payload counts only while its valid is high, since that is when an FTL reads it.
  bool cmd_seen = was.cmd_valid || pins.cmd_valid;
  bool done_seen = was.done_valid || pins.done_valid;
  moved("ftl_cmd_valid_o", was.cmd_valid != pins.cmd_valid, was.cmd_valid, pins.cmd_valid);
  moved("ftl_cmd_o.kind", cmd_seen && was.cmd.kind != pins.cmd.kind, was.cmd.kind, pins.cmd.kind);
  moved("ftl_cmd_o.slot", cmd_seen && was.cmd.slot != pins.cmd.slot, was.cmd.slot, pins.cmd.slot);
  moved("ftl_cmd_o.sqid", cmd_seen && was.cmd.sqid != pins.cmd.sqid, was.cmd.sqid, pins.cmd.sqid);
  moved("ftl_cmd_o.cid", cmd_seen && was.cmd.cid != pins.cmd.cid, was.cmd.cid, pins.cmd.cid);
  moved("ftl_cmd_o.opcode", cmd_seen && was.cmd.opcode != pins.cmd.opcode, was.cmd.opcode, pins.cmd.opcode);
  moved("ftl_cmd_o.slba", cmd_seen && was.cmd.slba != pins.cmd.slba, was.cmd.slba, pins.cmd.slba);
  moved("ftl_cmd_o.nlb", cmd_seen && was.cmd.nlb != pins.cmd.nlb, was.cmd.nlb, pins.cmd.nlb);
  moved("ftl_done_valid_o", was.done_valid != pins.done_valid, was.done_valid, pins.done_valid);
  moved("ftl_done_o.tag", done_seen && was.done.tag != pins.done.tag, was.done.tag, pins.done.tag);
  moved("ftl_done_o.slot", done_seen && was.done.slot != pins.done.slot, was.done.slot, pins.done.slot);
  moved("ftl_done_o.status", done_seen && was.done.status != pins.done.status, was.done.status, pins.done.status);
  moved("ftl_xfer_ready_o", !own_xfer && was.xfer_ready != pins.xfer_ready, was.xfer_ready, pins.xfer_ready);
  moved("ftl_cpl_ready_o", !own_cpl && was.cpl_ready != pins.cpl_ready, was.cpl_ready, pins.cpl_ready);
  settled_ = pins;
}

void Env::settle_ftl() {
  settled_ = pins;
  same_cycle_settled++;

  // The FTL's own decisions, one input at a time, until they no longer change
  bool stable = false;
  for (int pass = 0; pass < 8 && !stable; ++pass) {
    Pins want = pins;
    ftl->react(want);
    stable = true;
    if (want.cmd_ready != pins.cmd_ready) {
      pins.cmd_ready = want.cmd_ready;
      reevaluate("ftl_cmd_ready_i", false, false);
      stable = false;
    }
    if (want.done_ready != pins.done_ready) {
      pins.done_ready = want.done_ready;
      reevaluate("ftl_done_ready_i", false, false);
      stable = false;
    }
    if (want.xfer_valid != pins.xfer_valid) {
      pins.xfer_valid = want.xfer_valid;
      reevaluate("ftl_xfer_valid_i", true, false);
      stable = false;
    }
    if (want.cpl_valid != pins.cpl_valid) {
      pins.cpl_valid = want.cpl_valid;
      reevaluate("ftl_cpl_valid_i", false, true);
      stable = false;
    }
    if (!stable) same_cycle_changes++;
  }
  if (!stable) TB_ERROR("the FTL inputs computed from the FTL outputs did not settle in 8 passes");
  if (pins.done_valid && pins.done.status == kXferProtocol) {
    same_cycle_protocol_answers++;
    if (pins.cpl_valid) same_cycle_protocol_with_cpl++;
  }

  // Each input and payload flipped and put back, whether or not the FTL would change it
  auto probe = [&](const char* input, bool own_xfer, bool own_cpl, const std::function<void()>& flip) {
    Pins kept = pins;
    flip();
    reevaluate(input, own_xfer, own_cpl);
    pins = kept;
    reevaluate(input, own_xfer, own_cpl);
  };
  probe("ftl_cmd_ready_i", false, false, [&] { pins.cmd_ready = !pins.cmd_ready; });
  probe("ftl_done_ready_i", false, false, [&] { pins.done_ready = !pins.done_ready; });
  probe("ftl_xfer_valid_i", true, false, [&] { pins.xfer_valid = !pins.xfer_valid; });
  probe("ftl_cpl_valid_i", false, true, [&] { pins.cpl_valid = !pins.cpl_valid; });
  probe("ftl_xfer_i", true, false, [&] {
    pins.xfer.slot ^= uint32_t(rng.range(1, uint64_t(build.slots - 1)));
    pins.xfer.length = pins.xfer.length ? 0 : 512;
    pins.xfer.to_host = !pins.xfer.to_host;
  });
  probe("ftl_cpl_i", false, true, [&] {
    pins.cpl.slot ^= uint32_t(rng.range(1, uint64_t(build.slots - 1)));
    pins.cpl.kind ^= 1;
  });
  ftl->inputs_settled(pins);
}

// OPEN HOST REQUESTS
void Env::track_open() {
  const AxiPort& host = pins.host;
  auto count = [](std::array<uint32_t, kMaxFunctions>& open, uint32_t user, int step) {
    if (user < uint32_t(kMaxFunctions)) open[user] = uint32_t(int(open[user]) + step);
  };
  if (host.ar_valid && host.ar_ready) {
    read_users_[host.ar.id].push_back(host.ar.user);
    count(reads_open, host.ar.user, 1);
  }
  if (host.r_valid && host.r_ready && host.r.last) {
    auto& users = read_users_[host.r.id];
    if (!users.empty()) {
      count(reads_open, users.front(), -1);
      users.pop_front();
    }
  }
  if (host.aw_valid && host.aw_ready) {
    write_users_.push_back(host.aw.user);
    count(writes_open, host.aw.user, 1);
  }
  if (host.b_valid && host.b_ready && !write_users_.empty()) {
    count(writes_open, write_users_.front(), -1);
    write_users_.pop_front();
  }
}

// The cycle a request's valid rose is kept until its handshake, because AXI lets no valid fall before it. A host
// request is held to the drain of its own function. SRAM requests name no function, so they are held to a drain
// only while every function is draining or disabled.
uint64_t Env::check_new_request(const char* port, bool valid, bool ready, const AxiAx& ax, uint64_t& since,
                                 bool host) {
  if (!valid) {
    since = 0;
    return 0;
  }
  if (!since) since = cycle;
  if (!ready) return 0;
  uint64_t raised = since;
  uint64_t start = 0;
  if (host) {
    if (ax.user < uint32_t(functions())) start = drain_cycle_of(ax.user);
  } else {
    for (int f = 0; f < functions(); ++f) {
      uint64_t at = drain_cycle_of(uint32_t(f));
      if (!at && (f == 0 || mem->gate_open(uint32_t(f)))) {
        start = 0;
        break;
      }
      start = std::max(start, at);
    }
  }
  if (start && raised > start)
    TB_ERROR("%s id %u of function %u at 0x%llx raised in cycle %llu, after the abort-all of cycle %llu started the "
             "drain",
             port, ax.id, ax.user, (unsigned long long)ax.addr, (unsigned long long)raised, (unsigned long long)start);
  since = 0;
  return raised;
}

void Env::queue_deleted(uint8_t opcode, uint16_t qid) { pf().queue_deleted(opcode, qid); }

void Controller::queue_deleted(uint8_t opcode, uint16_t qid) {
  if (opcode == op::kDeleteSq) {
    auto sq = driver->sqs.find(qid);
    if (sq != driver->sqs.end()) {
      env.mem->revoke(sq->second.base, uint64_t(sq->second.size) * 64, kAccessRead);
      driver->sqs.erase(sq);
    }
    ref->delete_sq_done(qid);
    env.ftl->sq_deleted(ref->global_sqid(qid));
  } else {
    auto cq = driver->cqs.find(qid);
    if (cq != driver->cqs.end()) {
      env.mem->revoke(cq->second.base, uint64_t(cq->second.size) * 16, kAccessWrite);
      driver->cqs.erase(cq);
    }
    ref->delete_cq_done(qid);
  }
}

// OWNERS
Controller* Env::sq_owner(uint64_t addr, int* qid) {
  for (auto& controller : controllers) {
    int q = controller->ref->sq_of(addr);
    if (q < 0) continue;
    if (qid) *qid = q;
    return controller.get();
  }
  return nullptr;
}

Controller* Env::cq_owner(uint64_t addr, int* qid) {
  for (auto& controller : controllers) {
    int q = controller->ref->cq_of(addr);
    if (q < 0) continue;
    if (qid) *qid = q;
    return controller.get();
  }
  return nullptr;
}

Controller* Env::vector_owner(uint64_t addr, int* vector) {
  for (auto& controller : controllers) {
    int v = controller->ref->vector_of_address(addr);
    if (v < 0) continue;
    if (vector) *vector = v;
    return controller.get();
  }
  return nullptr;
}

void Env::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles; ++i) step();
}

bool Env::run_until(const std::function<bool()>& pred, uint64_t limit, const char* what) {
  uint64_t start = cycle;
  while (!pred()) {
    if (cycle - start >= limit) {
      TB_ERROR("timed out after %llu cycles waiting for %s", (unsigned long long)limit, what);
      return false;
    }
    step();
  }
  return true;
}

void Env::reset(uint32_t cycles) {
  // The resource registers return to their reset ranges.
  for (auto& controller : controllers) {
    controller->ref->controller_reset();
    if (controller->fn) controller->ref->res = FnResources();
  }
  if (functions() > 1)
    ref->res = FnResources{1, uint32_t(build.io_queues), 0, uint32_t(build.vectors), (1u << build.namespaces) - 1};
  pins.rst_n = false;
  run(cycles);
  pins.rst_n = true;
  // Firmware takes its interrupts from the start, the VF notices included.
  fw->lite.write(fwreg::kIrqEn, functions() > 1 ? 0xcf : 0x4f);
}

void Env::hard_reset(uint32_t cycles, const std::function<void()>& in_reset) {
  mem->reset();
  mem->revoke_all();
  for (int f = 0; f < functions(); ++f) mem->close_gate(uint32_t(f), "controller reset");
  drain_cycle = 0;
  fn_drain_cycle.fill(0);
  host_ar_since_ = host_aw_since_ = sram_ar_since_ = sram_aw_since_ = 0;
  read_users_.clear();
  write_users_.clear();
  sqe_ids.clear();
  reads_open.fill(0);
  writes_open.fill(0);
  ftl->reset();
  fw->reset();
  bar->reset();
  for (auto& controller : controllers) {
    HostDriver& d = *controller->driver;
    RefModel& r = *controller->ref;
    d.sqs.clear();
    d.cqs.clear();
    d.done.clear();
    r.clear_queues();
    for (auto& vector : r.vectors) {
      vector.masked = true;  // mask bits reset to one, the table RAM keeps its contents
      if (vector.programmed) mem->grant(vector.address, 4, kAccessWrite, controller->fn);
    }
  }
  if (in_reset) in_reset();
  reset(cycles);
}

// BAR0 HELPERS
uint32_t Env::bar_read32(uint32_t addr) { return pf().bar_read32(addr); }
void Env::bar_write32(uint32_t addr, uint32_t value) { pf().bar_write32(addr, value); }
void Env::bar_quiet() { run_until([&] { return bar->idle(); }, 20000, "BAR0 accesses"); }
bool Env::enable(uint32_t admin_sq, uint32_t admin_cq, uint32_t shn) { return pf().enable(admin_sq, admin_cq, shn); }
void Env::start_enable(uint32_t admin_sq, uint32_t admin_cq, uint32_t shn) {
  pf().start_enable(admin_sq, admin_cq, shn);
}
bool Env::wait_ready() { return pf().wait_ready(); }
void Env::write_cc(uint32_t cc, std::function<void(uint64_t)> accepted) { pf().write_cc(cc, std::move(accepted)); }
bool Env::disable() { return pf().disable(); }
bool Env::admin(Sqe sqe, Cqe* out, uint64_t limit) { return pf().admin(sqe, out, limit); }
bool Env::create_cq(uint16_t qid, uint32_t size, uint32_t vector, bool ien, bool program) {
  return pf().create_cq(qid, size, vector, ien, program);
}
bool Env::create_sq(uint16_t qid, uint32_t size, uint16_t cqid, uint32_t prio) {
  return pf().create_sq(qid, size, cqid, prio);
}
bool Env::wait_cqe(uint16_t sqid, uint16_t cid, uint64_t limit, Cqe* out) { return pf().wait_cqe(sqid, cid, limit, out); }
RefModel::Command& Env::post_rw(uint16_t sqid, uint8_t opcode, uint32_t nsid, uint64_t slba, uint32_t nlb,
                                uint32_t prp1_offset, uint32_t list_offset) {
  return pf().post_rw(sqid, opcode, nsid, slba, nlb, prp1_offset, list_offset);
}
bool Env::check_interrupts() { return pf().check_interrupts(); }

bool Env::wait_idle(uint64_t limit) {
  return run_until(
      [&] {
        for (auto& controller : controllers)
          if (!controller->idle()) return false;
        return mem->idle() && bar->idle() && ftl->idle() && fw->idle();
      },
      limit, "every command to complete");
}

// FUNCTIONS
bool Env::setup_functions() {
  bool done = false, ok = false;
  fw->setup_functions([&](bool result) {
    done = true;
    ok = result;
  });
  return run_until([&] { return done; }, 50000, "the resource registers") && ok;
}

bool Env::split_resources(int count, uint32_t queues, uint32_t vectors, const std::vector<uint32_t>& ns_attach) {
  if (count > functions() || uint32_t(count) * queues > uint32_t(build.io_queues) ||
      uint32_t(count) * vectors > uint32_t(build.vector_pool)) {
    TB_ERROR("%d functions of %u queues and %u vectors do not fit the build", count, queues, vectors);
    return false;
  }
  for (int f = 0; f < functions(); ++f) {
    FnResources& res = controllers[size_t(f)]->ref->res;
    if (f < count)
      res = FnResources{1 + uint32_t(f) * queues, queues, uint32_t(f) * vectors, vectors,
                        size_t(f) < ns_attach.size() ? ns_attach[size_t(f)] : 0};
    else
      res = FnResources();
  }
  return setup_functions();
}

// CONTROLLER
Controller::Controller(Env& environment, uint32_t function, RefModel* pf)
    : env(environment), fn(function) {
  ref = std::make_unique<RefModel>(env.build, fn, pf);
  driver = std::make_unique<HostDriver>(env.build, env.rng, *env.mem, *ref, *env.bar, fn);
  if (fn) driver->share_pages(*env.controllers[0]->driver);
}

uint32_t Controller::bar_read32(uint32_t addr) {
  bool got = false;
  uint32_t value = 0;
  BarMaster::Scope scope(*env.bar, fn);
  env.bar->read32(addr, [&](uint64_t data, uint32_t, uint64_t) {
    value = uint32_t(data);
    got = true;
  });
  env.run_until([&] { return got; }, 10000, "BAR0 read");
  return value;
}

void Controller::bar_write32(uint32_t addr, uint32_t value) {
  bool got = false;
  BarMaster::Scope scope(*env.bar, fn);
  env.bar->write32(addr, value, [&](uint64_t, uint32_t, uint64_t) { got = true; });
  env.run_until([&] { return got; }, 10000, "BAR0 write response");
}

bool Controller::enable(uint32_t admin_sq, uint32_t admin_cq, uint32_t shn) {
  start_enable(admin_sq, admin_cq, shn);
  env.bar_quiet();
  return wait_ready();
}

void Controller::start_enable(uint32_t admin_sq, uint32_t admin_cq, uint32_t shn) {
  // A drain before this enable is over, whichever way the test saw it end.
  env.ftl->drain_finished(fn);
  env.drain_cycle_of(fn) = 0;
  if (ref->vec_count() == 0)
    TB_ERROR("function %u is enabled with no vector, so its admin CQ raises no message", fn);
  else
    driver->program_vector(0, false);
  // The doorbell stride is the block's, from CFG_CAP.
  if (fn) driver->dstrd = env.driver->dstrd;
  driver->setup_admin(admin_sq, admin_cq);
  env.fw->config.dstrd = driver->dstrd;
  uint32_t cc = 1 | (ref->cfg.ams & 7) << 11 | (shn & 3) << 14 | (6u << 16) | (4u << 20);
  write_cc(cc, [this](uint64_t) { env.mem->open_gate(fn); });
}

bool Controller::wait_ready() {
  bool ready = env.run_until(
      [&] {
        if (env.cycle % 16) return false;
        return (bar_read32(bar::kCsts) & 1) != 0;
      },
      100000, "CSTS.RDY after CC.EN");
  bool acknowledged = fn == 0 ? env.fw->acknowledged : env.fw->fn_acknowledged[fn];
  if (ready && !acknowledged)
    TB_ERROR("CSTS.RDY of function %u rose before firmware acknowledged the enable request", fn);
  return ready;
}

void Controller::write_cc(uint32_t cc, std::function<void(uint64_t)> accepted) {
  BarMaster::Scope scope(*env.bar, fn);
  env.bar->write32(bar::kCc, cc);
  env.bar->accept_last([this, cc, accepted](uint64_t cycle) {
    ref->cc_written(cc);
    if (accepted) accepted(cycle);
  });
}

void Controller::drained(const std::string& reason) {
  env.mem->close_gate(fn, reason);
  env.ftl->drain_finished(fn);
  env.drain_cycle_of(fn) = 0;
}

size_t Controller::forget(const std::string& reason, bool flr) {
  drained(reason);
  size_t held = env.fw->give_up(fn);
  driver->sqs.clear();
  driver->cqs.clear();
  driver->done.clear();
  env.mem->revoke_function(fn);
  ref->clear_queues();
  for (auto& vector : ref->vectors) {
    if (flr) {
      vector = RefModel::Vector();
      vector.masked = true;
    } else if (vector.programmed) {
      env.mem->grant(vector.address, 4, kAccessWrite, fn);
    }
  }
  return held;
}

bool Controller::disable() {
  uint32_t cc = (6u << 16) | (4u << 20);
  write_cc(cc);
  env.bar_quiet();
  bool down = env.run_until(
      [&] {
        if (env.cycle % 16) return false;
        return (bar_read32(bar::kCsts) & 1) == 0;
      },
      200000, "CSTS.RDY to fall after CC.EN clear");
  env.mem->close_gate(fn, "CSTS.RDY has fallen");
  if (down) {
    drained("CSTS.RDY has fallen");
    ref->drain_ended();
  }
  return down;
}

bool Controller::flr(uint64_t limit) {
  uint32_t bit = 1u << fn;
  env.pins.pcie.flr_req |= bit;
  bool done = env.run_until([&] { return (env.pins.flr_done & bit) != 0; }, limit, "flr_done_o after the FLR request");
  if (done) {
    // An FLR of the PF resets every function.
    for (int f = 0; f < env.functions(); ++f) {
      if (fn != 0 && uint32_t(f) != fn) continue;
      Controller& c = env.fn(uint32_t(f));
      c.forget("flr_done_o has risen", true);
      c.ref->controller_reset();
    }
  }
  env.pins.pcie.flr_req &= ~bit;
  bool fell = env.run_until([&] { return (env.pins.flr_done & bit) == 0; }, 2000, "flr_done_o to fall");
  return done && fell;
}

void Controller::set_bus_master(bool on) {
  if (on)
    env.pins.pcie.bus_master_en |= 1u << fn;
  else
    env.pins.pcie.bus_master_en &= ~(1u << fn);
}

// MSI-X disabled holds messages as the function mask does, so the model takes either as its function mask.
void Controller::set_msix_enable(bool on) {
  if (on)
    env.pins.pcie.msix_en |= 1u << fn;
  else
    env.pins.pcie.msix_en &= ~(1u << fn);
  bool held = ((env.pins.pcie.msix_fmask >> fn) & 1) || !((env.pins.pcie.msix_en >> fn) & 1);
  ref->set_function_mask(held, env.cycle);
}

void Controller::set_function_mask(bool on) {
  if (on)
    env.pins.pcie.msix_fmask |= 1u << fn;
  else
    env.pins.pcie.msix_fmask &= ~(1u << fn);
  bool held = ((env.pins.pcie.msix_fmask >> fn) & 1) || !((env.pins.pcie.msix_en >> fn) & 1);
  ref->set_function_mask(held, env.cycle);
}

bool Controller::flr_done() const { return (env.pins.flr_done >> fn) & 1; }

// ADMIN
bool Controller::admin(Sqe sqe, Cqe* out, uint64_t limit) {
  uint16_t cid = driver->next_cid(0);
  sqe.set_dw(0, (sqe.dw(0) & 0xffff) | (uint32_t(cid) << 16));
  driver->post(0, sqe);
  driver->ring(0);
  return wait_cqe(0, cid, limit, out);
}

bool Controller::create_cq(uint16_t qid, uint32_t size, uint32_t vector, bool ien, bool program) {
  uint32_t pages = (size * 16 + uint32_t(kPage) - 1) / uint32_t(kPage);
  uint64_t base = driver->alloc_pages(pages);
  if (program && ien && vector < ref->vec_count()) {
    driver->program_vector(vector, false);
    env.bar_quiet();
  }
  Cqe cqe;
  Sqe sqe = make_admin(op::kCreateCq, 0, qid | ((size - 1) << 16), 1 | (ien ? 2 : 0) | (vector << 16), base);
  if (!admin(sqe, &cqe)) return false;
  if (!cqe.status.ok()) return false;
  driver->add_cq(qid, base, size, vector, ien);
  return true;
}

bool Controller::create_sq(uint16_t qid, uint32_t size, uint16_t cqid, uint32_t prio) {
  uint32_t pages = (size * 64 + uint32_t(kPage) - 1) / uint32_t(kPage);
  uint64_t base = driver->alloc_pages(pages);
  Cqe cqe;
  Sqe sqe = make_admin(op::kCreateSq, 0, qid | ((size - 1) << 16), 1 | (prio << 1) | (uint32_t(cqid) << 16), base);
  if (!admin(sqe, &cqe)) return false;
  if (!cqe.status.ok()) return false;
  driver->add_sq(qid, base, size, cqid);
  return true;
}

bool Controller::wait_cqe(uint16_t sqid, uint16_t cid, uint64_t limit, Cqe* out) {
  uint32_t k = RefModel::key(sqid, cid);
  char what[80];
  std::snprintf(what, sizeof what, "CQE of function %u for SQ %u CID %u", fn, sqid, cid);
  if (!env.run_until([&] { return driver->done.count(k) != 0; }, limit, what)) return false;
  if (out) *out = driver->done[k].cqe;
  driver->done.erase(k);
  return true;
}

RefModel::Command& Controller::post_rw(uint16_t sqid, uint8_t opcode, uint32_t nsid, uint64_t slba, uint32_t nlb,
                                       uint32_t prp1_offset, uint32_t list_offset) {
  const std::vector<Namespace>& table = ref->shared().ns;
  uint32_t lba_bytes = nsid >= 1 && nsid <= table.size() ? table[nsid - 1].lba_bytes() : 512;
  uint64_t length = uint64_t(nlb + 1) * lba_bytes;
  HostDriver::Buffer buffer = driver->make_prp(length, prp1_offset, list_offset);
  if (opcode == op::kWrite) {
    uint64_t first = std::min<uint64_t>(length, kPage - prp1_offset);
    for (uint64_t i = 0; i < first; ++i) env.mem->write8(buffer.prp1 + i, uint8_t(env.rng.next()));
    for (size_t page = 1; page * kPage < prp1_offset + length; ++page) {
      uint64_t bytes = std::min<uint64_t>(kPage, prp1_offset + length - page * kPage);
      for (uint64_t i = 0; i < bytes; ++i) env.mem->write8(buffer.pages[page] + i, uint8_t(env.rng.next()));
    }
  }
  uint16_t cid = driver->next_cid(sqid);
  Sqe sqe = make_io(opcode, cid, nsid, slba, nlb, buffer.prp1, buffer.prp2);
  RefModel::Command& cmd = driver->post(sqid, sqe);
  cmd.pages = buffer.pages;
  return cmd;
}

// WRITE CLASSIFICATION
void Env::check_read_data(RefModel::Command& cmd) {
  uint64_t bad = 0, first_offset = 0;
  uint8_t first_seen = 0, first_want = 0;
  bool firmware = cmd.pred.to_firmware;
  std::vector<uint8_t> admin_data;
  if (firmware) admin_data = FwModel::admin_data(cmd.sqe, *controllers.at(cmd.fn)->ref, build);
  uint32_t lba_bytes = firmware ? 512 : ref->cfg.ns[cmd.pred.ftl.ns].lba_bytes();
  for (const HostSeg& seg : cmd.pred.map) {
    for (uint64_t i = 0; i < seg.length; ++i) {
      uint64_t offset = seg.offset + i;
      uint8_t want = firmware ? admin_data[offset]
                              : lba_pattern(cmd.pred.ftl.ns, cmd.pred.ftl.slba + offset / lba_bytes,
                                            uint32_t(offset % lba_bytes), cmd.salt);
      uint8_t seen = mem->read8(seg.addr + i);
      if (seen != want && !bad++) {
        first_offset = offset;
        first_seen = seen;
        first_want = want;
      }
    }
    data_bytes_checked += seg.length;
  }
  if (bad)
    TB_ERROR("function %u SQ %u CID %u: %llu host bytes wrong when its CQE was written (first at offset %llu: 0x%02x, "
             "expected 0x%02x)",
             cmd.fn, cmd.sqid, cmd.cid, (unsigned long long)bad, (unsigned long long)first_offset, first_seen,
             first_want);
}

void Env::on_write(const WriteBurst& burst) {
  int cqid = -1;
  bool cqe_write = cq_owner(burst.addr) != nullptr;
  if (!cqe_write && !burst.addrs.empty() && burst.awaddr != burst.addr)
    TB_ERROR("host write AWADDR 0x%llx, first strobed byte 0x%llx", (unsigned long long)burst.awaddr,
             (unsigned long long)burst.addr);
  if (Controller* owner = cq_owner(burst.addr, &cqid)) {
    Controller& c = *owner;
    RefModel& r = *c.ref;
    const RefModel::CqState& cq = r.cqs[uint16_t(cqid)];
    uint64_t index = (burst.addr - cq.base) / 16;
    function_checks++;
    if (burst.user != c.fn)
      TB_ERROR("CQE of function %u CQ %d at 0x%llx carries function %u", c.fn, cqid, (unsigned long long)burst.addr,
               burst.user);
    if ((burst.addr - cq.base) % 16 != 0 || burst.bytes.size() != 16 || burst.addrs.back() != burst.addr + 15) {
      TB_ERROR("function %u CQ %d write at 0x%llx of %zu bytes is not one whole entry", c.fn, cqid,
               (unsigned long long)burst.addr, burst.bytes.size());
      return;
    }
    uint32_t beat_size = 0;
    while ((1 << (beat_size + 1)) <= build.beat_bytes) beat_size++;
    if (burst.awaddr != burst.addr || burst.awlen != 0 || burst.awsize != beat_size)
      TB_ERROR("function %u CQ %d entry %llu at 0x%llx: AWADDR 0x%llx, AWLEN %u, AWSIZE %u, expected AWADDR 0x%llx, "
               "AWLEN 0, AWSIZE %u",
               c.fn, cqid, (unsigned long long)index, (unsigned long long)burst.addr,
               (unsigned long long)burst.awaddr, burst.awlen, burst.awsize, (unsigned long long)burst.addr, beat_size);
    Cqe cqe = Cqe::decode(burst.bytes.data());
    last_cqe_aw_cycle = burst.issue_cycle;
    RefModel::Command* cmd = r.check_cqe(uint16_t(cqid), uint32_t(index), cqe, burst.issue_cycle);
    r.cqe_posted_on(uint16_t(cqid), cycle, burst.raise_cycle, burst.stalls);
    if (on_cqe && c.fn == 0) on_cqe(uint16_t(cqid), uint32_t(index), cqe, cycle);
    if (on_fn_cqe) on_fn_cqe(c.fn, uint16_t(cqid), uint32_t(index), cqe, cycle);
    if (!cmd) return;
    Status expected = r.expected_status(*cmd);
    if (expected.ok() && cqe.status.ok() && cmd->pred.dir == DataDir::kToHost) check_read_data(*cmd);
    // A command aborted in the block may end without reaching the FTL. An abort status counts only where the model
    // allows it, because an SGL fault can carry the same code from CFG_SGL.
    auto abort_code = [](const Status& status) {
      return status.same_code(generic(sc::kAbortSqDeleted)) || status.same_code(generic(sc::kAbortRequested));
    };
    bool abort_legal = cmd->abort_requested || (cmd->forced && abort_code(*cmd->forced)) ||
                       std::any_of(cmd->also_legal.begin(), cmd->also_legal.end(), abort_code);
    bool aborted = abort_legal && abort_code(cqe.status);
    if (!cmd->ftl_seen && cmd->pred.to_ftl && !cmd->abort_sq && !aborted)
      TB_ERROR("function %u SQ %u CID %u completed without reaching the FTL", c.fn, cmd->sqid, cmd->cid);
    if (cmd->pred.to_ftl && cmd->ftl_seen && !cmd->ftl_status)
      TB_ERROR("function %u SQ %u CID %u completed before the FTL completion", c.fn, cmd->sqid, cmd->cid);
    uint32_t access = cmd->pred.dir == DataDir::kToHost ? kAccessWrite : kAccessRead;
    for (const HostSeg& seg : cmd->pred.map) mem->revoke(seg.addr, seg.length, access);
    char owner_name[64];
    std::snprintf(owner_name, sizeof owner_name, "function %u SQ %u CID %u", c.fn, cmd->sqid, cmd->cid);
    // Closed bytes are named by a vector number unique across the functions.
    int vector = cq.ien ? int(c.fn * 256 + cq.vector) : -1;
    for (const HostSeg& seg : cmd->pred.map) mem->close(seg.addr, seg.length, owner_name, vector);
    for (const HostSeg& seg : cmd->pred.list_bytes) mem->revoke(seg.addr, seg.length, kAccessRead);
    for (uint64_t page : cmd->pages) c.driver->free_pages(page, 1);
    bool deleted = cmd->sqid == 0 && cqe.status.ok() &&
                   (cmd->sqe.opcode() == op::kDeleteSq || cmd->sqe.opcode() == op::kDeleteCq);
    uint8_t opcode = cmd->sqe.opcode();
    uint16_t qid = uint16_t(cmd->sqe.dw(10));
    r.retire(*cmd);
    if (deleted) c.queue_deleted(opcode, qid);
    return;
  }
  int vector = -1;
  Controller* owner = burst.bytes.size() == 4 ? vector_owner(burst.addr, &vector) : nullptr;
  if (owner) {
    function_checks++;
    if (burst.user != owner->fn)
      TB_ERROR("MSI-X message of function %u vector %d at 0x%llx carries function %u", owner->fn, vector,
               (unsigned long long)burst.addr, burst.user);
    mem->message_written(int(owner->fn * 256) + vector);
    owner->ref->msix_message(burst.addr, uint32_t(get_le(burst.bytes.data(), 4)), cycle, burst.raise_cycle,
                             burst.stalls);
    if (on_msix && owner->fn == 0) on_msix(vector, cycle);
    if (on_fn_msix) on_fn_msix(owner->fn, vector, cycle);
    return;
  }
  if (burst.user >= uint32_t(functions()))
    TB_ERROR("host write at 0x%llx carries function %u", (unsigned long long)burst.addr, burst.user);
}

bool Controller::check_interrupts() {
  bool ok = true;
  uint32_t count = fn == 0 ? std::max<uint32_t>(ref->vec_count(), uint32_t(env.build.vectors)) : ref->vec_count();
  for (uint32_t v = 0; v < count; ++v) {
    const RefModel::Vector& vec = ref->vectors[v];
    if (!vec.programmed) continue;
    uint32_t pba = bar_read32(bar::kMsixPba + 4 * (v / 32));
    bool pending = (pba >> (v % 32)) & 1;
    bool masked = vec.masked || ref->function_mask;
    bool owed = ref->owed(v);
    if (!masked && owed) {
      TB_ERROR("function %u MSI-X vector %u: %llu CQEs, %llu messages, %llu CQEs since the last message", fn, v,
               (unsigned long long)vec.cqes, (unsigned long long)vec.messages, (unsigned long long)vec.since_message);
      ok = false;
    }
    if (pending != (masked && owed)) {
      TB_ERROR("function %u MSI-X vector %u: PBA bit %d, expected %d", fn, v, pending, masked && owed);
      ok = false;
    }
  }
  return ok;
}

}  // namespace sx
