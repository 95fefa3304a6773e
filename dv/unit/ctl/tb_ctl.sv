// Enable, drain, shutdown and FLR sequencing of sx_ctl against the rules of the interface specification.
module tb_ctl;
  import sx_pkg::*;

  localparam sx_cfg_t CFG = SX_CFG;
  localparam int UNITS = 10;
  localparam int FETCH_UNIT = 2;
  localparam int PARK_W = SX_PARK_W;
  localparam int FUNCTIONS = CFG.functions;
  localparam int SLOTS = CFG.slots;
  localparam int ROUNDS = 60;
  localparam int WATCHDOG_CYCLES = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DUT PORTS
  // The release 1.0 scenarios drive the PF through the names below, and the
  // function scenarios the VFs through the arrays.
  sx_cc_t                 cc;
  sx_pcie_t               pcie;
  logic                   enable_ack;
  logic                   flush_ack;
  logic                   fatal;
  logic     [UNITS-1:0]   unit_idle;
  logic                   fetch_quiet;
  logic     [SX_SLOT_W:0] free_slots;
  logic     [ PARK_W-1:0] parked_slots;
  sx_ctl_t                ctl;
  sx_csts_t               csts;
  logic                   flr_done;
  logic                   flush_request;

  sx_cc_t   [FUNCTIONS-1:0]              cc_fn;
  logic     [FUNCTIONS-1:0]              enable_ack_fn;
  logic     [FUNCTIONS-1:0]              flush_ack_fn;
  logic     [FUNCTIONS-1:0]              fatal_fn;
  logic     [FUNCTIONS-1:0][SX_SLOT_W:0] fn_held;
  logic     [FUNCTIONS-1:0][ PARK_W-1:0] fn_parked;
  logic     [FUNCTIONS-1:0]              fn_active;
  sx_csts_t [FUNCTIONS-1:0]              csts_fn;
  sx_csts_state_t [FUNCTIONS-1:0]        csts_state;
  logic     [FUNCTIONS-1:0]              flr_done_fn;
  logic     [FUNCTIONS-1:0]              flush_request_fn;
  sx_cc_t   [FUNCTIONS-1:0]              vf_cc;
  logic     [FUNCTIONS-1:0]              vf_enable_ack;
  logic     [FUNCTIONS-1:0]              vf_flush_ack;
  logic     [FUNCTIONS-1:0]              vf_fatal;

  always_comb begin
    cc_fn = vf_cc;
    enable_ack_fn = vf_enable_ack;
    flush_ack_fn = vf_flush_ack;
    fatal_fn = vf_fatal;
    cc_fn[0] = cc;
    enable_ack_fn[0] = enable_ack;
    flush_ack_fn[0] = flush_ack;
    fatal_fn[0] = fatal;
    for (int f = 0; f < FUNCTIONS; f++) begin
      csts_fn[f]      = '0;
      csts_fn[f].rdy  = csts_state[f].rdy;
      csts_fn[f].cfs  = csts_state[f].cfs;
      csts_fn[f].shst = csts_state[f].shst;
    end
    csts = csts_fn[0];
    flr_done = flr_done_fn[0];
    flush_request = flush_request_fn[0];
  end

  sx_ctl #(
      .CFG      (CFG),
      .IDLE_UNITS(UNITS),
      .FETCH_UNIT(FETCH_UNIT),
      .PARK_W    (PARK_W)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .cc_i           (cc_fn),
      .pcie_i         (pcie),
      .fw_enable_ack_i(enable_ack_fn),
      .fw_flush_ack_i (flush_ack_fn),
      .cfs_i          (fatal_fn),
      .fatal_i        (fatal_fn),
      .unit_idle_i    (unit_idle),
      .fetch_quiet_i  (fetch_quiet),
      .free_slots_i   (free_slots),
      .parked_slots_i (parked_slots),
      .fn_held_i      (fn_held),
      .fn_parked_i    (fn_parked),
      .fn_active_i    (fn_active),
      .ctl_o          (ctl),
      .csts_o         (csts_state),
      .flr_done_o     (flr_done_fn),
      .fw_flush_request_o(flush_request_fn)
  );

  // UNIT MODEL
  // Work is a count of items spread over the units. Items move between units
  // and finish at random, and a unit is idle when it holds none, so all units
  // are idle together only when every item has finished. Slots held by the
  // model FTL and firmware keep sx_sqf busy the same way.
  int work[UNITS];
  int slots_out;     // slots not on the free list
  int parked;
  int errors = 0;
  longint cycle = 0;

  function automatic int total_work();
    int sum = 0;
    for (int u = 0; u < UNITS; u++) sum += work[u];
    return sum;
  endfunction

  // The VFs have counts of their own. Their work keeps unit 0 busy, so a
  // global drain waits for it.
  int vf_work[FUNCTIONS];
  int vf_slots[FUNCTIONS];
  int vf_parked[FUNCTIONS];
  bit vf_finish[FUNCTIONS];

  function automatic bit vfs_idle();
    for (int f = 1; f < FUNCTIONS; f++) if (vf_work[f] != 0 || vf_slots[f] != 0) return 1'b0;
    return 1'b1;
  endfunction

  always_comb begin
    for (int u = 0; u < UNITS; u++) unit_idle[u] = work[u] == 0;
    unit_idle[0] = work[0] == 0 && vfs_idle();
    unit_idle[FETCH_UNIT] = work[FETCH_UNIT] == 0 && slots_out == 0;
    fetch_quiet = work[FETCH_UNIT] == 0;
    free_slots = (SX_SLOT_W + 1)'(SLOTS - slots_out);
    parked_slots = PARK_W'(parked);
    fn_held[0] = (SX_SLOT_W + 1)'(slots_out);
    fn_parked[0] = PARK_W'(parked);
    fn_active[0] = total_work() != 0;
    for (int f = 1; f < FUNCTIONS; f++) begin
      fn_held[f] = (SX_SLOT_W + 1)'(vf_slots[f]);
      fn_parked[f] = PARK_W'(vf_parked[f]);
      fn_active[f] = vf_work[f] != 0;
    end
  end

  // Each cycle one item may move, one may finish and one slot may come back.
  bit finish_work;
  bit return_slots;

  always @(posedge clk) begin
    if (rst_n) begin
      int from;
      int to;
      cycle <= cycle + 1;
      from = $urandom_range(UNITS - 1);
      to = $urandom_range(UNITS - 1);
      if (work[from] != 0 && $urandom_range(1) == 1) begin
        if (finish_work && $urandom_range(3) == 0) begin
          work[from] <= work[from] - 1;
        end else if (from != to) begin
          work[from] <= work[from] - 1;
          work[to] <= work[to] + 1;
        end
      end
      if (return_slots && slots_out > parked && $urandom_range(3) == 0) slots_out <= slots_out - 1;
      for (int f = 1; f < FUNCTIONS; f++) begin
        if (vf_finish[f] && vf_work[f] != 0 && $urandom_range(2) == 0) vf_work[f] <= vf_work[f] - 1;
        if (vf_finish[f] && vf_slots[f] > vf_parked[f] && $urandom_range(2) == 0)
          vf_slots[f] <= vf_slots[f] - 1;
      end
    end
  end

  // CHECKS EVERY CYCLE
  // The outputs seen at an edge were decided at the edge before from the
  // inputs of the cycle before that, which the _q copies hold.
  sx_ctl_t ctl_q;
  sx_ctl_t ctl_qq;
  logic all_idle_q;
  logic [FUNCTIONS-1:0] fn_idle_q;
  logic [FUNCTIONS-1:0] ready_q;
  logic [FUNCTIONS-1:0][1:0] shst_q;
  logic [FUNCTIONS-1:0] flr_req_q;
  logic [FUNCTIONS-1:0] fatal_hold_q;  // a fatal drain waits for CC.EN to clear
  bit [FUNCTIONS-1:0] fatal_drain;
  bit global_starting;
  bit [FUNCTIONS-1:0] flr_parked;  // FLR done, and kept out of a global drain

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctl_q <= '0;
      ctl_qq <= '0;
      all_idle_q <= 1'b1;
      fn_idle_q <= '1;
      ready_q <= '0;
      shst_q <= '0;
      flr_req_q <= '0;
      fatal_hold_q <= '0;
      fatal_drain = '0;
      flr_parked = '0;
    end else begin
      ctl_q <= ctl;
      ctl_qq <= ctl_q;
      all_idle_q <= &unit_idle;
      for (int f = 0; f < FUNCTIONS; f++) begin
        fn_idle_q[f] <= fn_held[f] == '0 && !fn_active[f];
        if (fatal_fn[f] && (ctl.drain[f] || ctl.run[f])) fatal_drain[f] = 1'b1;
        fatal_hold_q[f] <= fatal_drain[f] && cc_fn[f].en && !pcie.flr_req[f] && !pcie.flr_req[0];
        if (flr_done_fn[f]) flr_parked[f] = 1'b1;
        else if (!pcie.flr_req[f] && !ctl.all) flr_parked[f] = 1'b0;
      end
      ready_q <= {FUNCTIONS{1'b0}};
      for (int f = 0; f < FUNCTIONS; f++) begin
        ready_q[f] <= csts_fn[f].rdy;
        shst_q[f] <= csts_fn[f].shst;
      end
      flr_req_q <= pcie.flr_req;

      if (!$onehot0(ctl.start)) fail($sformatf("start bits %b in one cycle", ctl.start));
      if (ctl.clear != '0 && !ctl_q.all && FUNCTIONS == 1 && !all_idle_q) fail("clear while a unit was busy");
      if (ctl.clear != '0 && ctl_q.all && !all_idle_q) fail("global clear while a unit was busy");
      if (ctl_q.all && ctl.clear != '0 && (ctl.clear != '1 || ctl.flr != '1))
        fail($sformatf("global drain ended with clear %b flr %b", ctl.clear, ctl.flr));
      if (FUNCTIONS > 1 && ctl_q.all && ctl_qq.all && all_idle_q && ctl.clear != '1)
        fail("global drain outlived idle by a cycle");
      if (ctl.all && ctl_q.all && (ctl.drain | flr_parked) != '1)
        fail($sformatf("global drain with drain bits %b", ctl.drain));
      // A drain that meets the PF FLR request waits for the global drain,
      // which shows on ctl.all a cycle later.
      global_starting = flr_req_q[0] && !ctl_q.all && !flr_done;
      for (int f = 0; f < FUNCTIONS; f++) begin
        bit idle;
        idle = (FUNCTIONS == 1) ? all_idle_q : fn_idle_q[f];
        if (ctl.run[f] && ctl.drain[f]) fail($sformatf("function %0d: run and drain together", f));
        if (ctl.fetch[f] && !ctl.run[f]) fail($sformatf("function %0d: fetch without run", f));
        if (ctl.clear[f] && !ctl_q.all && !idle) fail($sformatf("function %0d: clear while busy", f));
        if (ctl.clear[f] && !ctl_q.drain[f] && !ctl_q.all) fail($sformatf("function %0d: clear without a drain", f));
        if (ctl_q.drain[f] && ctl_qq.drain[f] && (FUNCTIONS == 1 || !ctl_q.all) && !global_starting && idle &&
            !fatal_hold_q[f] && !ctl.clear[f])
          fail($sformatf("function %0d: drain outlived idle by a cycle", f));
        if (ctl.flr[f] && !ctl.clear[f]) fail($sformatf("function %0d: flr without clear", f));
        if (ready_q[f] && !csts_fn[f].rdy && !ctl.clear[f]) fail($sformatf("function %0d: RDY fell without clear", f));
        if (!ready_q[f] && csts_fn[f].rdy && !ctl_q.start[f]) fail($sformatf("function %0d: RDY rose without start", f));
        if (shst_q[f] != SX_SHST_COMPLETE && csts_fn[f].shst == SX_SHST_COMPLETE && csts_fn[f].rdy && ctl.run[f])
          fail($sformatf("function %0d: SHST complete while run is high", f));
        if (flr_done_fn[f] && !pcie.flr_req[f] && !flr_req_q[f]) fail($sformatf("function %0d: FLR done without a request", f));
        if (flr_done_fn[f] && csts_fn[f].rdy) fail($sformatf("function %0d: FLR done with RDY set", f));
        if (flush_request_fn[f] && (csts_fn[f].shst != SX_SHST_OCCURRING || ctl.drain[f]))
          fail($sformatf("function %0d: flush request outside a normal shutdown", f));
        if (csts_fn[f].cfs !== fatal_fn[f]) fail($sformatf("function %0d: CFS does not follow fatal", f));
        if (ctl.clear[f]) fatal_drain[f] = 1'b0;
      end
    end
  end

  task automatic fail(input string what);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  // STIMULUS HELPERS
  task automatic step(input int n = 1);
    repeat (n) @(posedge clk);
    #1;
  endtask

  task automatic load_work(input int items, input int held_slots, input int held_parked);
    for (int u = 0; u < UNITS; u++) work[u] = 0;
    for (int i = 0; i < items; i++) begin
      int u = $urandom_range(UNITS - 1);
      work[u] = work[u] + 1;
    end
    slots_out = held_slots;
    parked = held_parked;
  endtask

  task automatic enable();
    cc.en = 1'b1;
    step($urandom_range(1, 20));
    if (csts.rdy) fail("RDY before the enable acknowledgement");
    enable_ack = 1'b1;
    step();
    enable_ack = 1'b0;
    if (!ctl.start) fail("no start pulse after the acknowledgement");
    if (csts.rdy) fail("RDY together with start");
    step();
    if (!csts.rdy || !ctl.run || !ctl.fetch) fail("RDY, run and fetch not up after start");
    if (csts.shst != SX_SHST_NORMAL) fail("SHST not 00b after enable");
  endtask

  // Waits for the clear that ends a drain. Items finish once released.
  task automatic wait_clear(output bit flr_seen);
    int limit = 100000;
    finish_work = 1'b1;
    return_slots = 1'b1;
    flr_seen = 1'b0;
    while (!ctl.clear && limit-- > 0) step();
    if (limit <= 0) fail("drain never ended");
    flr_seen = ctl.flr;
    if (total_work() != 0 || slots_out != 0) fail("clear with work or slots outstanding");
    step();
  endtask

  // SCENARIOS
  task automatic disable_under_traffic(input bit reenable);
    bit flr_seen;
    load_work($urandom_range(0, 300), $urandom_range(0, SLOTS), 0);
    finish_work = 1'b0;
    return_slots = 1'b0;
    cc.en = 1'b0;
    step();
    if (!ctl.drain || ctl.run || ctl.fetch) fail("CC.EN clear did not start a drain");
    if (!csts.rdy) fail("RDY fell at drain start");
    // A CC.EN written back to one during the drain waits for RDY to fall.
    if (reenable) begin
      step($urandom_range(0, 5));
      cc.en = 1'b1;
    end
    step($urandom_range(0, 40));
    if (total_work() != 0 || slots_out != 0) begin
      if (ctl.clear || !csts.rdy) fail("drain ended with units busy");
    end
    wait_clear(flr_seen);
    if (flr_seen) fail("flr with a plain disable");
    if (csts.rdy) fail("RDY still set after the clear");
    if (reenable) begin
      step(3);
      if (csts.rdy || ctl.run) fail("re-enable acted on without a new acknowledgement");
      enable();
    end
  endtask

  task automatic normal_shutdown(input bit clear_en_midway);
    int limit = 100000;
    load_work($urandom_range(0, 100), $urandom_range(0, SLOTS), 0);
    parked = $urandom_range(0, 4 < slots_out ? 4 : slots_out);
    finish_work = 1'b0;
    return_slots = 1'b0;
    cc.shn = SX_SHN_NORMAL;
    step();
    if (!ctl.flush) fail("no flush pulse at shutdown");
    if (ctl.fetch || !ctl.run || ctl.drain) fail("shutdown must stop fetch and keep run");
    if (csts.shst != SX_SHST_OCCURRING) fail("SHST not 01b during shutdown");
    if (!flush_request) fail("no flush request with SHST 01b");
    step();
    if (ctl.flush) fail("flush longer than one cycle");
    finish_work = 1'b1;
    return_slots = 1'b1;
    if (clear_en_midway) begin
      bit flr_seen;
      step($urandom_range(0, 30));
      cc.en = 1'b0;
      step();
      if (!ctl.drain) fail("CC.EN clear did not turn the shutdown into a drain");
      // A CC.EN written back at once still ends the drain with RDY low.
      if ($urandom_range(0, 1)) cc.en = 1'b1;
      parked = 0;
      wait_clear(flr_seen);
      if (csts.rdy) fail("RDY still set after the drain");
      cc.shn = SX_SHN_NONE;
      return;
    end
    step($urandom_range(0, 50));
    // Without the flush acknowledgement the shutdown must not complete.
    while (total_work() != 0 || slots_out != parked) begin
      if (csts.shst == SX_SHST_COMPLETE) fail("SHST complete before the units settled");
      step();
      if (limit-- <= 0) break;
    end
    step($urandom_range(2, 20));
    if (csts.shst == SX_SHST_COMPLETE) fail("SHST complete without the flush acknowledgement");
    if (!flush_request) fail("flush request fell before the acknowledgement");
    flush_ack = 1'b1;
    step();
    flush_ack = 1'b0;
    if (flush_request) fail("flush request still high after the acknowledgement");
    step();
    if (csts.shst != SX_SHST_COMPLETE) fail("SHST not 10b a cycle after every condition held");
    if (ctl.run || ctl.fetch || !csts.rdy) fail("after shutdown run must be low and RDY high");
    step(5);
    // CC.EN clear collects the parked slots.
    begin
      bit flr_seen;
      finish_work = 1'b0;
      return_slots = 1'b0;
      cc.en = 1'b0;
      step();
      if (!ctl.drain) fail("CC.EN clear after shutdown did not drain");
      parked = 0;
      wait_clear(flr_seen);
      if (csts.rdy) fail("RDY still set after the drain");
    end
    cc.shn = SX_SHN_NONE;
  endtask

  task automatic abrupt_shutdown();
    bit flr_seen;
    load_work($urandom_range(0, 200), $urandom_range(0, SLOTS), 0);
    finish_work = 1'b0;
    return_slots = 1'b0;
    cc.shn = SX_SHN_ABRUPT;
    step();
    if (!ctl.drain || ctl.run || ctl.fetch) fail("abrupt shutdown did not drain");
    if (csts.shst != SX_SHST_OCCURRING) fail("SHST not 01b during an abrupt shutdown");
    wait_clear(flr_seen);
    if (csts.shst != SX_SHST_COMPLETE || !csts.rdy) fail("abrupt shutdown must end with SHST 10b and RDY 1");
    step(5);
    cc.shn = SX_SHN_NONE;
    cc.en = 1'b0;
    step();
    wait_clear(flr_seen);
    if (csts.rdy) fail("RDY still set after CC.EN clear");
  endtask

  task automatic flr_under_traffic();
    bit flr_seen;
    int hold;
    load_work($urandom_range(0, 300), $urandom_range(0, SLOTS), 0);
    finish_work = 1'b0;
    return_slots = 1'b0;
    pcie.flr_req = 1'b1;
    step();
    if (!ctl.drain || ctl.run) fail("FLR did not start a drain");
    wait_clear(flr_seen);
    if (!flr_seen) fail("no flr with the clear of an FLR drain");
    if (csts.rdy) fail("RDY set after an FLR");
    if (!flr_done) fail("FLR done not high the cycle after the clear");
    // sx_regs clears CC with the FLR list.
    cc = '0;
    hold = $urandom_range(1, 50);
    repeat (hold) begin
      step();
      if (!flr_done) fail("FLR done fell while the request is high");
    end
    pcie.flr_req = 1'b0;
    step();
    step();
    if (flr_done) fail("FLR done still high after the request fell");
  endtask

  task automatic reset_in_drain();
    load_work($urandom_range(1, 100), $urandom_range(1, SLOTS), 0);
    finish_work = 1'b0;
    return_slots = 1'b0;
    cc.en = 1'b0;
    step($urandom_range(1, 10));
    rst_n = 1'b0;
    step();
    if (ctl != '0 || csts.rdy || csts.shst != '0 || flr_done) fail("outputs not at reset values");
    load_work(0, 0, 0);
    step(2);
    rst_n = 1'b1;
    step();
  endtask

  // Runs a drain to its clear, checking RDY and SHST on every cycle before it.
  task automatic watch_drain(input bit rdy, input logic [1:0] shst, input string what,
                             output bit flr_seen);
    int limit = 100000;
    finish_work = 1'b1;
    return_slots = 1'b1;
    while (!ctl.clear && limit-- > 0) begin
      if (csts.rdy != rdy) fail($sformatf("%s: RDY %0d in the drain", what, csts.rdy));
      if (csts.shst != shst) fail($sformatf("%s: SHST %b in the drain", what, csts.shst));
      step();
    end
    if (limit <= 0) fail($sformatf("%s: drain never ended", what));
    flr_seen = ctl.flr;
    step();
  endtask

  // Checks that Ready holds with fetch up and no shutdown for a while.
  task automatic check_no_shutdown(input string what);
    repeat (30) begin
      step();
      if (ctl.flush || ctl.drain || !ctl.fetch || csts.shst != SX_SHST_NORMAL)
        fail($sformatf("%s: shutdown or drain started", what));
    end
  endtask

  task automatic complete_normal_shutdown();
    load_work(0, 0, 0);
    cc.shn = SX_SHN_NORMAL;
    step();
    if (!ctl.flush) fail("no flush pulse at shutdown");
    flush_ack = 1'b1;
    step();
    flush_ack = 1'b0;
    step(3);
    if (csts.shst != SX_SHST_COMPLETE || !csts.rdy) fail("normal shutdown did not complete");
  endtask

  // DR-20: SHN keeps its value after a shutdown and only a write away from
  // 00b in Ready starts one.
  task automatic shn_after_shutdown();
    bit flr_seen;
    enable();
    complete_normal_shutdown();
    // A new request while SHST is 10b is ignored.
    cc.shn = SX_SHN_NONE;
    step(2);
    cc.shn = SX_SHN_ABRUPT;
    step(5);
    if (ctl.drain || csts.shst != SX_SHST_COMPLETE) fail("SHN write acted on with SHST 10b");
    cc.shn = SX_SHN_NONE;
    cc.en = 1'b0;
    watch_drain(1'b1, SX_SHST_COMPLETE, "disable after shutdown", flr_seen);
    enable();
    check_no_shutdown("enable with SHN cleared");
    complete_normal_shutdown();
    // SHN left at 01b through the reset and the next enable.
    cc.en = 1'b0;
    watch_drain(1'b1, SX_SHST_COMPLETE, "disable with SHN kept", flr_seen);
    enable();
    check_no_shutdown("enable with SHN kept at 01b");
    cc.shn = SX_SHN_NONE;
    step(2);
    cc.shn = SX_SHN_NORMAL;
    step();
    if (!ctl.flush || csts.shst != SX_SHST_OCCURRING) fail("SHN written from 00b did not start a shutdown");
    cc.en = 1'b0;
    watch_drain(1'b1, SX_SHST_OCCURRING, "disable during shutdown", flr_seen);
    cc.shn = SX_SHN_NONE;
    step(3);
  endtask

  // DR-27: an FLR from Disabled or WaitAck drains with RDY low.
  task automatic flr_while_not_ready(input bit wait_ack);
    bit flr_seen;
    logic [1:0] shst_before;
    load_work($urandom_range(1, 100), $urandom_range(1, SLOTS), 0);
    finish_work = 1'b0;
    return_slots = 1'b0;
    if (wait_ack) begin
      cc.en = 1'b1;
      step($urandom_range(1, 10));
    end
    shst_before = csts.shst;
    pcie.flr_req = 1'b1;
    step();
    if (!ctl.drain) fail("FLR did not start a drain");
    step($urandom_range(0, 20));
    watch_drain(1'b0, shst_before, "FLR while not ready", flr_seen);
    if (!flr_seen || csts.rdy || !flr_done) fail("FLR while not ready did not end with flr and RDY low");
    if (csts.shst != SX_SHST_NORMAL) fail("SHST not 00b after an FLR");
    cc = '0;
    pcie.flr_req = 1'b0;
    step(3);
  endtask

  // DR-28: SHST stays 10b through a drain from Halted, until the next enable
  // after a disable and until the clear after an FLR.
  task automatic drain_from_halted(input bit flr);
    bit flr_seen;
    enable();
    complete_normal_shutdown();
    load_work($urandom_range(1, 100), $urandom_range(1, SLOTS), 0);
    finish_work = 1'b0;
    return_slots = 1'b0;
    if (flr) pcie.flr_req = 1'b1;
    else cc.en = 1'b0;
    step();
    if (!ctl.drain) fail("no drain from Halted");
    step($urandom_range(0, 20));
    watch_drain(1'b1, SX_SHST_COMPLETE, "drain from Halted", flr_seen);
    if (flr) begin
      if (csts.shst != SX_SHST_NORMAL || csts.rdy) fail("SHST or RDY wrong after an FLR from Halted");
      cc = '0;
      pcie.flr_req = 1'b0;
    end else begin
      if (csts.shst != SX_SHST_COMPLETE || csts.rdy) fail("SHST or RDY wrong after a disable from Halted");
      cc.shn = SX_SHN_NONE;
    end
    step(3);
  endtask

  // DR-30: CC.EN cleared and set again during an abrupt shutdown drain still
  // resets the controller, and the stored EN then starts an enable.
  task automatic en_toggle_in_abrupt();
    bit flr_seen;
    enable();
    load_work($urandom_range(20, 200), $urandom_range(1, SLOTS), 0);
    finish_work = 1'b0;
    return_slots = 1'b0;
    cc.shn = SX_SHN_ABRUPT;
    step();
    if (!ctl.drain || csts.shst != SX_SHST_OCCURRING) fail("abrupt shutdown did not drain");
    step($urandom_range(0, 10));
    cc.en = 1'b0;
    step();
    cc.en = 1'b1;
    watch_drain(1'b1, SX_SHST_OCCURRING, "abrupt drain with EN toggled", flr_seen);
    if (csts.rdy) fail("EN toggled in an abrupt drain: RDY did not fall");
    step(5);
    if (csts.rdy || ctl.run || ctl.start) fail("stored EN acted on without an acknowledgement");
    enable_ack = 1'b1;
    step();
    enable_ack = 1'b0;
    if (!ctl.start) fail("stored EN gave no start after the acknowledgement");
    step();
    if (!csts.rdy || csts.shst != SX_SHST_NORMAL) fail("no Ready after the stored EN");
    check_no_shutdown("enable with SHN kept at 10b");
    cc.shn = SX_SHN_NONE;
    cc.en = 1'b0;
    watch_drain(1'b1, SX_SHST_NORMAL, "disable after EN toggle", flr_seen);
    step(3);
  endtask

  // CC.SHN from 00b in the write that sets CC.EN: the enable runs first and the
  // shutdown starts in the cycle after RDY rises.
  task automatic shn_with_enable(input logic [1:0] shn);
    bit flr_seen;
    load_work(0, 0, 0);
    cc.en  = 1'b1;
    cc.shn = shn;
    step($urandom_range(1, 20));
    if (csts.shst != SX_SHST_NORMAL || flush_request || ctl.drain)
      fail("shutdown acted on before the enable");
    enable_ack = 1'b1;
    step();
    enable_ack = 1'b0;
    if (!ctl.start) fail("no start pulse with a held shutdown request");
    step();
    if (!csts.rdy || csts.shst != SX_SHST_NORMAL) fail("RDY did not rise with SHST 00b");
    step();
    if (shn == SX_SHN_NORMAL) begin
      if (csts.shst != SX_SHST_OCCURRING || !ctl.flush || !flush_request || ctl.fetch)
        fail("held normal shutdown did not start after RDY rose");
      step($urandom_range(1, 10));
      flush_ack = 1'b1;
      step();
      flush_ack = 1'b0;
      step(2);
    end else begin
      if (csts.shst != SX_SHST_OCCURRING || !ctl.drain || flush_request)
        fail("held abrupt shutdown did not drain after RDY rose");
      wait_clear(flr_seen);
    end
    if (csts.shst != SX_SHST_COMPLETE || !csts.rdy)
      fail("held shutdown did not complete with RDY 1");
    cc.shn = SX_SHN_NONE;
    cc.en  = 1'b0;
    watch_drain(1'b1, SX_SHST_COMPLETE, "disable after a held shutdown", flr_seen);
    step(3);
  endtask

  // CC.SHN from 00b while disabled: a normal shutdown waits for firmware
  // alone and an abrupt one completes at once, both with RDY 0.
  task automatic shn_while_disabled(input logic [1:0] shn, input bit enable_midway);
    load_work(0, 0, 0);
    // An enable and a disable bring SHST back to 00b.
    if (csts.shst != SX_SHST_NORMAL) begin
      bit flr_seen;
      cc.shn = SX_SHN_NONE;
      enable();
      cc.en = 1'b0;
      watch_drain(1'b1, SX_SHST_NORMAL, "disable before a disabled shutdown", flr_seen);
      step(2);
    end
    cc.shn = shn;
    step();
    if (csts.rdy || ctl.run || ctl.drain || ctl.flush)
      fail("shutdown while disabled left Disabled");
    if (shn == SX_SHN_NORMAL) begin
      if (csts.shst != SX_SHST_OCCURRING || !flush_request)
        fail("normal shutdown while disabled: no SHST 01b or flush request");
      step($urandom_range(1, 20));
      if (csts.shst != SX_SHST_OCCURRING || !flush_request)
        fail("normal shutdown while disabled ended without the acknowledgement");
      if (enable_midway) begin
        cc.en = 1'b1;
        step();
        if (csts.shst != SX_SHST_NORMAL || flush_request)
          fail("CC.EN set did not end the shutdown of a disabled controller");
        cc.shn = SX_SHN_NONE;
        step(3);
        if (csts.shst != SX_SHST_NORMAL || flush_request)
          fail("shutdown came back after the enable");
        enable_ack = 1'b1;
        step();
        enable_ack = 1'b0;
        step();
        if (!csts.rdy) fail("no RDY after an enable that ended a shutdown");
        check_no_shutdown("enable that ended a disabled shutdown");
        begin
          bit flr_seen;
          cc.en = 1'b0;
          watch_drain(1'b1, SX_SHST_NORMAL, "disable after an ended shutdown", flr_seen);
        end
        step(3);
        return;
      end
      flush_ack = 1'b1;
      step();
      flush_ack = 1'b0;
      if (flush_request) fail("flush request still high after the acknowledgement");
    end else if (flush_request) begin
      fail("abrupt shutdown while disabled raised the flush request");
    end
    if (csts.shst != SX_SHST_COMPLETE) fail("shutdown while disabled did not reach SHST 10b");
    step(5);
    if (csts.shst != SX_SHST_COMPLETE || csts.rdy || flush_request)
      fail("SHST 10b not kept while disabled");
    // A new request with SHST 10b is ignored.
    cc.shn = SX_SHN_NONE;
    step(2);
    cc.shn = SX_SHN_NORMAL;
    step(3);
    if (csts.shst != SX_SHST_COMPLETE || flush_request) fail("request with SHST 10b acted on");
    // The write that sets CC.EN and clears CC.SHN starts the controller again.
    cc.shn = SX_SHN_NONE;
    enable();
    check_no_shutdown("enable after a disabled shutdown");
    begin
      bit flr_seen;
      cc.en = 1'b0;
      watch_drain(1'b1, SX_SHST_NORMAL, "disable after a disabled shutdown", flr_seen);
    end
    step(3);
  endtask

  // CC.SHN from 00b in the write that clears CC.EN: the drain runs with SHST
  // 00b and the shutdown of the disabled controller follows.
  task automatic shn_with_disable(input logic [1:0] shn);
    bit flr_seen;
    enable();
    load_work($urandom_range(0, 100), $urandom_range(0, SLOTS), 0);
    finish_work = 1'b0;
    return_slots = 1'b0;
    cc.en = 1'b0;
    cc.shn = shn;
    step();
    if (!ctl.drain) fail("CC.EN clear with SHN did not drain");
    watch_drain(1'b1, SX_SHST_NORMAL, "disable with SHN", flr_seen);
    if (csts.rdy) fail("RDY set after the drain");
    if (shn == SX_SHN_NORMAL) begin
      if (csts.shst != SX_SHST_OCCURRING || !flush_request)
        fail("no shutdown of the disabled controller after the drain");
      flush_ack = 1'b1;
      step();
      flush_ack = 1'b0;
      step();
    end
    if (csts.shst != SX_SHST_COMPLETE || csts.rdy)
      fail("shutdown after the drain did not complete");
    cc.shn = SX_SHN_NONE;
    step(3);
  endtask

  // A request held during the enable follows the controller: a CC.EN clear
  // before the acknowledgement makes it a shutdown of the disabled controller,
  // and an FLR drops it.
  task automatic shn_held_then(input bit flr);
    bit flr_seen;
    load_work(0, 0, 0);
    cc.en = 1'b1;
    step($urandom_range(1, 10));
    cc.shn = SX_SHN_NORMAL;
    step($urandom_range(1, 10));
    if (csts.shst != SX_SHST_NORMAL || flush_request) fail("held request acted on during the enable");
    if (flr) begin
      pcie.flr_req = 1'b1;
      watch_drain(1'b0, SX_SHST_NORMAL, "FLR with a held request", flr_seen);
      cc = '0;
      pcie.flr_req = 1'b0;
      step(3);
      if (csts.shst != SX_SHST_NORMAL || flush_request) fail("held request survived an FLR");
      return;
    end
    cc.en = 1'b0;
    step();
    step();
    if (csts.shst != SX_SHST_OCCURRING || !flush_request || csts.rdy)
      fail("held request did not become a shutdown of the disabled controller");
    flush_ack = 1'b1;
    step();
    flush_ack = 1'b0;
    step();
    if (csts.shst != SX_SHST_COMPLETE) fail("shutdown after an abandoned enable did not complete");
    cc.shn = SX_SHN_NONE;
    enable();
    cc.en = 1'b0;
    watch_drain(1'b1, SX_SHST_NORMAL, "disable after an abandoned enable", flr_seen);
    step(3);
  endtask

  // A request written during a CC.EN clear drain, with CC.EN set again before
  // the drain ends, waits through the next enable and starts after RDY rises.
  task automatic shn_in_drain_then_enable();
    bit flr_seen;
    enable();
    load_work($urandom_range(10, 100), $urandom_range(1, SLOTS), 0);
    finish_work = 1'b0;
    return_slots = 1'b0;
    cc.en = 1'b0;
    step($urandom_range(1, 5));
    cc.shn = SX_SHN_NORMAL;
    step($urandom_range(1, 5));
    cc.en = 1'b1;
    watch_drain(1'b1, SX_SHST_NORMAL, "drain with a held request", flr_seen);
    step(3);
    if (csts.rdy || csts.shst != SX_SHST_NORMAL || flush_request)
      fail("held request acted on before the next enable");
    enable_ack = 1'b1;
    step();
    enable_ack = 1'b0;
    step();
    if (!csts.rdy || csts.shst != SX_SHST_NORMAL) fail("no RDY with SHST 00b after the enable");
    step();
    if (csts.shst != SX_SHST_OCCURRING || !flush_request) fail("held request did not start after RDY rose");
    flush_ack = 1'b1;
    step();
    flush_ack = 1'b0;
    step(2);
    if (csts.shst != SX_SHST_COMPLETE || !csts.rdy) fail("held shutdown after a drain did not complete");
    cc.shn = SX_SHN_NONE;
    cc.en  = 1'b0;
    watch_drain(1'b1, SX_SHST_COMPLETE, "disable after a held shutdown", flr_seen);
    step(3);
  endtask

  // FUNCTION SCENARIOS
  // VF f has its own CC, acknowledgements and counts. The expected outcome
  // of each step follows from the function rules alone.
  task automatic vf_enable_together(input int first, input int count);
    int started[$];
    for (int f = first; f < first + count; f++) vf_cc[f].en = 1'b1;
    step($urandom_range(1, 5));
    for (int f = first; f < first + count; f++) vf_enable_ack[f] = 1'b1;
    step();
    for (int f = first; f < first + count; f++) vf_enable_ack[f] = 1'b0;
    // One start per cycle, lowest function first, and RDY the cycle after it
    for (int c = 0; c < count + 2; c++) begin
      for (int f = first; f < first + count; f++) begin
        if (ctl.start[f]) begin
          started.push_back(f);
          if (csts_fn[f].rdy) fail($sformatf("VF %0d: RDY together with start", f));
        end
      end
      step();
    end
    if (started.size() != count) fail($sformatf("%0d starts for %0d acknowledgements", started.size(), count));
    foreach (started[i]) if (started[i] != first + i) fail($sformatf("start %0d went to VF %0d", i, started[i]));
    for (int f = first; f < first + count; f++) begin
      if (!csts_fn[f].rdy || !ctl.run[f] || !ctl.fetch[f]) fail($sformatf("VF %0d not ready after its start", f));
    end
  endtask

  // Two VFs cleared together drain at once and each ends when its own
  // counts settle, while the PF keeps running.
  task automatic vf_two_drains();
    int clear_seen[FUNCTIONS];
    int limit;
    enable();
    vf_enable_together(1, 2);
    load_work($urandom_range(10, 50), $urandom_range(1, 20), 0);
    finish_work = 1'b0;
    return_slots = 1'b0;
    for (int f = 1; f <= 2; f++) begin
      vf_work[f] = $urandom_range(1, 30);
      vf_slots[f] = $urandom_range(1, 30);
      vf_finish[f] = 1'b0;
    end
    vf_cc[1].en = 1'b0;
    vf_cc[2].en = 1'b0;
    step();
    if (!ctl.drain[1] || !ctl.drain[2] || ctl.run[1] || ctl.run[2]) fail("VF CC.EN clear did not drain both VFs");
    if (ctl.drain[0] || !ctl.run[0] || !ctl.fetch[0]) fail("PF disturbed by VF drains");
    step($urandom_range(2, 20));
    if (ctl.clear[2:1] != '0) fail("VF drain ended with its counts held");
    // VF 2 settles first and ends alone
    vf_finish[2] = 1'b1;
    limit = 2000;
    while (!ctl.clear[2] && limit-- > 0) begin
      if (ctl.clear[1]) fail("VF 1 ended with its counts held");
      step();
    end
    if (limit <= 0) fail("VF 2 drain never ended");
    if (!ctl.drain[1] || !csts_fn[1].rdy) fail("VF 1 drain ended with VF 2");
    if (csts_fn[2].rdy) fail("VF 2 RDY still set after its clear");
    if (ctl.clear[0] || ctl.all) fail("VF drain cleared the PF or was global");
    vf_finish[1] = 1'b1;
    limit = 2000;
    while (!ctl.clear[1] && limit-- > 0) step();
    if (limit <= 0) fail("VF 1 drain never ended");
    step();
    if (csts_fn[1].rdy || ctl.drain[1]) fail("VF 1 not disabled after its clear");
    if (!csts.rdy || !ctl.run[0]) fail("PF stopped by VF drains");
    hits["two drains"]++;
    finish_work = 1'b1;
    return_slots = 1'b1;
    cc.en = 1'b0;
    while (!ctl.clear[0]) step();
    step(2);
  endtask

  // A normal shutdown of a VF ends on its flush acknowledgement with every
  // slot but the parked ones back and nothing active.
  task automatic vf_normal_shutdown();
    int f = $urandom_range(1, FUNCTIONS - 1);
    int limit;
    vf_enable_together(f, 1);
    vf_work[f] = $urandom_range(1, 20);
    vf_slots[f] = $urandom_range(2, 20);
    vf_parked[f] = 1;
    vf_finish[f] = 1'b0;
    vf_cc[f].shn = SX_SHN_NORMAL;
    step();
    if (!ctl.flush[f] || ctl.fetch[f] || !ctl.run[f] || csts_fn[f].shst != SX_SHST_OCCURRING)
      fail("VF normal shutdown did not start");
    if (!flush_request_fn[f]) fail("no flush request for the VF shutdown");
    step($urandom_range(2, 10));
    vf_finish[f] = 1'b1;
    limit = 2000;
    while ((vf_work[f] != 0 || vf_slots[f] != vf_parked[f]) && limit-- > 0) begin
      if (csts_fn[f].shst == SX_SHST_COMPLETE) fail("VF shutdown complete before its counts settled");
      step();
    end
    step(3);
    if (csts_fn[f].shst == SX_SHST_COMPLETE) fail("VF shutdown complete without its acknowledgement");
    vf_flush_ack[f] = 1'b1;
    step();
    vf_flush_ack[f] = 1'b0;
    step();
    if (csts_fn[f].shst != SX_SHST_COMPLETE || !csts_fn[f].rdy || ctl.run[f])
      fail("VF shutdown did not complete a cycle after every condition held");
    vf_cc[f].shn = SX_SHN_NONE;
    vf_cc[f].en = 1'b0;
    vf_parked[f] = 0;
    limit = 2000;
    while (!ctl.clear[f] && limit-- > 0) step();
    step();
    if (csts_fn[f].rdy) fail("VF RDY still set after the drain of its parked slots");
    hits["vf shutdown"]++;
  endtask

  // A PF FLR during a VF drain turns every function into one global drain,
  // which waits for every unit and clears every function.
  task automatic pf_flr_in_vf_drain();
    int f = $urandom_range(1, FUNCTIONS - 1);
    int limit;
    vf_enable_together(f, 1);
    enable();
    load_work($urandom_range(10, 60), $urandom_range(1, 20), 0);
    finish_work = 1'b0;
    return_slots = 1'b0;
    vf_work[f] = $urandom_range(5, 30);
    vf_slots[f] = $urandom_range(5, 30);
    vf_finish[f] = 1'b0;
    vf_cc[f].en = 1'b0;
    step($urandom_range(2, 10));
    if (!ctl.drain[f]) fail("VF not draining");
    pcie.flr_req[0] = 1'b1;
    step();
    if (!ctl.all || ctl.drain != '1) fail($sformatf("PF FLR gave all %b drain %b", ctl.all, ctl.drain));
    // The VF's own counts settle, but the global drain waits for the PF.
    vf_finish[f] = 1'b1;
    limit = 2000;
    while ((vf_work[f] != 0 || vf_slots[f] != 0) && limit-- > 0) begin
      if (ctl.clear != '0) fail("global drain ended with work outstanding");
      step();
    end
    step(5);
    if (ctl.clear != '0 || !ctl.drain[f]) fail("VF left the global drain on its own counts");
    finish_work = 1'b1;
    return_slots = 1'b1;
    limit = 20000;
    while (ctl.clear == '0 && limit-- > 0) step();
    if (limit <= 0) fail("global drain never ended");
    if (ctl.clear != '1 || ctl.flr != '1) fail("global drain did not clear every function");
    step();
    if (!flr_done_fn[0]) fail("no FLR done for the PF");
    if (flr_done_fn[FUNCTIONS-1:1] != '0) fail("FLR done for a VF without an FLR of its own");
    if (csts.rdy || csts_fn[f].rdy || ctl.drain != '0) fail("functions not reset after the PF FLR");
    cc = '0;
    vf_cc = '0;
    pcie.flr_req[0] = 1'b0;
    step(3);
    if (flr_done_fn != '0) fail("FLR done high after the request fell");
    hits["pf flr in vf drain"]++;
  endtask

  // A VF FLR drains that VF only and raises its FLR done.
  task automatic vf_flr();
    int f = $urandom_range(1, FUNCTIONS - 1);
    int limit;
    enable();
    vf_enable_together(f, 1);
    vf_work[f] = $urandom_range(1, 30);
    vf_slots[f] = $urandom_range(1, 30);
    vf_finish[f] = 1'b0;
    pcie.flr_req[f] = 1'b1;
    step();
    if (!ctl.drain[f] || ctl.all || ctl.drain[0]) fail("VF FLR drained more than the VF");
    step($urandom_range(2, 10));
    vf_finish[f] = 1'b1;
    limit = 2000;
    while (!ctl.clear[f] && limit-- > 0) step();
    if (!ctl.flr[f] || ctl.clear[0]) fail("VF FLR clear wrong");
    step();
    if (!flr_done_fn[f] || flr_done_fn[0]) fail("FLR done not on the VF alone");
    vf_cc[f] = '0;
    step($urandom_range(1, 10));
    pcie.flr_req[f] = 1'b0;
    step(2);
    if (flr_done_fn[f]) fail("VF FLR done high after the request fell");
    if (!csts.rdy || !ctl.run[0]) fail("PF stopped by a VF FLR");
    cc.en = 1'b0;
    while (!ctl.clear[0]) step();
    step(2);
    hits["vf flr"]++;
  endtask

  // A fatal error of one VF stops its grants and drains it, and the drain
  // holds until its CC.EN clears. Other functions keep running.
  task automatic vf_fatal_error();
    int f = $urandom_range(1, FUNCTIONS - 1);
    int g = (f == FUNCTIONS - 1) ? 1 : f + 1;
    int limit;
    vf_enable_together(f < g ? f : g, 1);
    vf_enable_together(f < g ? g : f, 1);
    vf_work[f] = $urandom_range(1, 30);
    vf_slots[f] = $urandom_range(1, 30);
    vf_finish[f] = 1'b1;
    vf_fatal[f] = 1'b1;
    step();
    if (!ctl.drain[f] || ctl.fetch[f] || ctl.run[f]) fail("fatal did not drain the VF");
    if (!csts_fn[f].rdy) fail("RDY fell at a fatal error");
    limit = 2000;
    while ((vf_work[f] != 0 || vf_slots[f] != 0) && limit-- > 0) step();
    step(20);
    if (ctl.clear[f] || !ctl.drain[f] || !csts_fn[f].rdy) fail("fatal drain ended with CC.EN set");
    if (!ctl.run[g] || ctl.drain[g]) fail("fatal of one VF stopped another");
    vf_cc[f].en = 1'b0;
    limit = 100;
    while (!ctl.clear[f] && limit-- > 0) step();
    if (limit <= 0) fail("fatal drain did not end after CC.EN cleared");
    step();
    if (csts_fn[f].rdy) fail("RDY still set after the fatal drain");
    vf_fatal[f] = 1'b0;
    vf_cc[g].en = 1'b0;
    while (!ctl.clear[g]) step();
    step(2);
    hits["vf fatal"]++;
  endtask

  // A PF FLR that meets a finished fatal drain of the PF starts the global
  // drain, which alone clears and raises FLR done, once every function is
  // idle. With a VF running, the VF holds the global drain open.
  task automatic pf_flr_after_fatal(input bit vf_running);
    int f = FUNCTIONS > 1 ? $urandom_range(1, FUNCTIONS - 1) : 0;
    int limit;
    int clears;
    if (vf_running) begin
      vf_enable_together(f, 1);
      vf_work[f] = $urandom_range(1, 30);
      vf_slots[f] = $urandom_range(1, 30);
      vf_finish[f] = 1'b0;
    end
    enable();
    load_work($urandom_range(0, 60), $urandom_range(0, 20), 0);
    finish_work = 1'b1;
    return_slots = 1'b1;
    fatal = 1'b1;
    step();
    if (!ctl.drain[0] || ctl.run[0]) fail("fatal did not drain the PF");

    // The fatal drain settles and holds with CC.EN set
    limit = 5000;
    while ((total_work() != 0 || slots_out != 0) && limit-- > 0) step();
    step($urandom_range(2, 20));
    if (ctl.clear != '0 || !ctl.drain[0]) fail("fatal drain of the PF ended with CC.EN set");

    pcie.flr_req[0] = 1'b1;
    if (vf_running) begin
      repeat ($urandom_range(5, 40)) begin
        step();
        if (ctl.clear != '0 || flr_done_fn != '0) fail("PF FLR ended before the running VF was idle");
      end
      vf_finish[f] = 1'b1;
    end

    // One clear, for every function, and FLR done after it
    limit = 5000;
    while (ctl.clear == '0 && limit-- > 0) begin
      if (flr_done_fn[0]) fail("FLR done of the PF before the global clear");
      step();
    end
    if (limit <= 0) fail("PF FLR after a fatal drain never ended");
    if (ctl.clear != '1 || ctl.flr != '1) fail($sformatf("PF FLR ended with clear %b flr %b", ctl.clear, ctl.flr));
    step();
    if (!flr_done_fn[0]) fail("no FLR done for the PF after the global clear");
    clears = 0;
    repeat (10) begin
      if (ctl.clear != '0) clears++;
      step();
    end
    if (clears != 0) fail($sformatf("%0d further clear pulses after the PF FLR", clears));
    if (csts.rdy || csts_fn[f].rdy || ctl.drain != '0) fail("functions not reset after the PF FLR");
    fatal = 1'b0;
    cc = '0;
    vf_cc = '0;
    pcie.flr_req[0] = 1'b0;
    step(3);
    if (flr_done_fn != '0) fail("FLR done high after the request fell");
    hits[vf_running ? "pf flr after fatal, vf running" : "pf flr after fatal"]++;
  endtask

  // FATAL ERRORS OF FUNCTIONS THAT ARE NOT READY
  // sx_regs_fn clears the fatal flag at the edge that ends the clear cycle.
  task automatic vf_fatal_cleared(input int f, input int limit, input string what);
    while (!ctl.clear[f] && limit-- > 0) step();
    if (limit <= 0) fail($sformatf("VF %0d: %s never cleared", f, what));
    step();
    vf_fatal[f] = 1'b0;
  endtask

  // With CC.EN 0 sx_ctl neither drains nor clears, and sx_regs_fn drops the
  // flag a cycle after it sets, which the testbench does here. A shutdown of
  // the disabled controller in progress goes on.
  task automatic vf_fatal_disabled(input bit in_shutdown);
    int f = $urandom_range(1, FUNCTIONS - 1);
    int clears = 0;
    vf_cc[f] = '0;
    step(3);
    if (in_shutdown) begin
      vf_cc[f].shn = SX_SHN_NORMAL;
      step(2);
      if (csts_fn[f].shst != SX_SHST_OCCURRING || !flush_request_fn[f])
        fail("VF shutdown while disabled did not start");
    end
    vf_fatal[f] = 1'b1;
    step();
    vf_fatal[f] = 1'b0;
    repeat (8) begin
      step();
      if (ctl.drain[f] || ctl.run[f] || csts_fn[f].rdy) fail("fatal error with CC.EN 0 drained or ran the VF");
      if (ctl.clear[f]) clears++;
    end
    if (clears != 0) fail($sformatf("fatal error with CC.EN 0 gave %0d clears", clears));
    if (in_shutdown) begin
      if (csts_fn[f].shst != SX_SHST_OCCURRING || !flush_request_fn[f])
        fail("fatal error ended the shutdown of a disabled VF");
      vf_flush_ack[f] = 1'b1;
      step();
      vf_flush_ack[f] = 1'b0;
      step();
      if (csts_fn[f].shst != SX_SHST_COMPLETE) fail("VF shutdown while disabled did not complete after a fatal error");
      vf_cc[f].shn = SX_SHN_NONE;
    end
    vf_enable_together(f, 1);
    if (ctl.drain[f]) fail("VF enabled after a cleared fatal error drains");
    vf_cc[f].en = 1'b0;
    vf_fatal_cleared(f, 100, "disable after a cleared fatal error");
    hits["vf fatal disabled"]++;
  endtask

  // While the enable waits for firmware the error drains the VF with RDY 0
  // until CC.EN clears. A shutdown request held for the enable is dropped.
  task automatic vf_fatal_enabling(input bit shn_held);
    int f = $urandom_range(1, FUNCTIONS - 1);
    vf_cc[f] = '0;
    vf_work[f] = $urandom_range(0, 10);
    vf_slots[f] = 0;
    vf_finish[f] = 1'b1;
    step(3);
    vf_cc[f].en = 1'b1;
    step($urandom_range(1, 5));
    if (shn_held) begin
      vf_cc[f].shn = SX_SHN_NORMAL;
      step($urandom_range(1, 5));
    end
    vf_fatal[f] = 1'b1;
    step();
    if (!ctl.drain[f] || csts_fn[f].rdy || ctl.clear[f]) fail("fatal error while enabling did not drain the VF");
    step($urandom_range(20, 40));
    if (!ctl.drain[f] || ctl.clear[f] || ctl.start[f]) fail("fatal drain of an enabling VF ended with CC.EN set");
    vf_cc[f].en = 1'b0;
    vf_fatal_cleared(f, 100, "fatal drain of an enabling VF");
    step(5);
    if (csts_fn[f].rdy || ctl.drain[f] || csts_fn[f].shst != SX_SHST_NORMAL || flush_request_fn[f])
      fail("held shutdown request or drain survived a fatal error while enabling");
    vf_cc[f].shn = SX_SHN_NONE;
    vf_enable_together(f, 1);
    vf_cc[f].en = 1'b0;
    vf_fatal_cleared(f, 100, "disable after a fatal drain while enabling");
    hits["vf fatal enabling"]++;
  endtask

  // A CC.EN clear seen during a fatal drain ends the hold even when CC.EN is
  // set again before the slots come back, and the new CC.EN then enables.
  task automatic vf_fatal_reenable();
    int f = $urandom_range(1, FUNCTIONS - 1);
    vf_enable_together(f, 1);
    vf_work[f] = $urandom_range(1, 20);
    vf_slots[f] = $urandom_range(1, 20);
    vf_finish[f] = 1'b0;
    vf_fatal[f] = 1'b1;
    step();
    if (!ctl.drain[f] || !csts_fn[f].rdy) fail("fatal error did not drain the VF");
    step($urandom_range(1, 10));
    vf_cc[f].en = 1'b0;
    step($urandom_range(1, 5));
    vf_cc[f].en = 1'b1;
    step($urandom_range(1, 10));
    if (ctl.clear[f] || !csts_fn[f].rdy) fail("fatal drain ended with slots held");
    vf_finish[f] = 1'b1;
    vf_fatal_cleared(f, 2000, "fatal drain with CC.EN cleared and set again");
    if (csts_fn[f].rdy) fail("RDY still set after a fatal drain with CC.EN cleared");
    step(3);
    if (csts_fn[f].rdy || ctl.start[f] || ctl.drain[f]) fail("VF started or drained without an acknowledgement");
    vf_enable_ack[f] = 1'b1;
    step();
    vf_enable_ack[f] = 1'b0;
    if (!ctl.start[f]) fail("CC.EN set in a fatal drain gave no start after the acknowledgement");
    step();
    if (!csts_fn[f].rdy || !ctl.run[f]) fail("VF not ready after the enable that followed a fatal drain");
    vf_cc[f].en = 1'b0;
    vf_fatal_cleared(f, 100, "disable after a fatal drain");
    hits["vf fatal reenable"]++;
  endtask

  // CC.SHN = 01b written while a fatal drain holds is ignored. Written in the
  // same write as the CC.EN clear it is held as for any CC.EN clear drain.
  task automatic vf_fatal_shn(input bit with_clear);
    int f = $urandom_range(1, FUNCTIONS - 1);
    vf_enable_together(f, 1);
    vf_work[f] = $urandom_range(1, 20);
    vf_slots[f] = $urandom_range(1, 20);
    vf_finish[f] = 1'b0;
    vf_fatal[f] = 1'b1;
    step($urandom_range(1, 10));
    if (!with_clear) begin
      vf_cc[f].shn = SX_SHN_NORMAL;
      step($urandom_range(1, 10));
    end
    if (csts_fn[f].shst != SX_SHST_NORMAL || ctl.flush[f]) fail("shutdown request acted on in a fatal drain");
    vf_cc[f].en  = 1'b0;
    vf_cc[f].shn = SX_SHN_NORMAL;
    step($urandom_range(1, 10));
    vf_finish[f] = 1'b1;
    vf_fatal_cleared(f, 2000, "fatal drain with a shutdown request");
    step();
    if (csts_fn[f].rdy) fail("RDY still set after a fatal drain");
    if (with_clear) begin
      if (csts_fn[f].shst != SX_SHST_OCCURRING || !flush_request_fn[f])
        fail("request in the CC.EN clear write did not follow the fatal drain");
      vf_flush_ack[f] = 1'b1;
      step();
      vf_flush_ack[f] = 1'b0;
      step();
      if (csts_fn[f].shst != SX_SHST_COMPLETE) fail("shutdown after a fatal drain did not complete");
    end else begin
      step(5);
      if (csts_fn[f].shst != SX_SHST_NORMAL || flush_request_fn[f])
        fail("shutdown request written in a fatal hold was acted on");
    end
    vf_cc[f] = '0;
    step(3);
    hits["vf fatal shn"]++;
  endtask

  // A VF that keeps its FLR request after its FLR and lowers it during a PF
  // FLR stays out of the global drain and rejoins after the global clear.
  task automatic vf_flr_release_in_pf_flr();
    int f = $urandom_range(1, FUNCTIONS - 1);
    int limit;
    vf_cc[f] = '0;
    pcie.flr_req[f] = 1'b1;
    limit = 2000;
    while (!flr_done_fn[f] && limit-- > 0) step();
    if (limit <= 0) fail("no FLR done for the VF");
    enable();
    load_work($urandom_range(10, 60), $urandom_range(1, 20), 0);
    finish_work = 1'b0;
    return_slots = 1'b0;
    pcie.flr_req[0] = 1'b1;
    step($urandom_range(2, 10));
    if (!ctl.all || ctl.clear != '0) fail("PF FLR did not start a global drain");
    pcie.flr_req[f] = 1'b0;
    step($urandom_range(1, 10));
    if (ctl.drain[f] || flr_done_fn[f]) fail("VF left its FLR done state during the PF FLR");
    finish_work = 1'b1;
    return_slots = 1'b1;
    limit = 20000;
    while (ctl.clear == '0 && limit-- > 0) step();
    if (limit <= 0) fail("global drain never ended");
    if (ctl.clear != '1 || ctl.flr != '1) fail("global drain did not clear every function");
    step();
    if (!flr_done_fn[0] || flr_done_fn[f]) fail("FLR done wrong after the PF FLR");
    cc = '0;
    pcie.flr_req[0] = 1'b0;
    step(3);
    if (flr_done_fn != '0 || ctl.drain != '0) fail("FLR done or drain left after the PF FLR");
    vf_enable_together(f, 1);
    vf_cc[f].en = 1'b0;
    while (!ctl.clear[f]) step();
    step(2);
    hits["vf flr release"]++;
  endtask

  int hits[string];

  // SEQUENCE
  initial begin
    cc = '0;
    pcie = '0;
    vf_cc = '0;
    vf_enable_ack = '0;
    vf_flush_ack = '0;
    vf_fatal = '0;
    for (int f = 0; f < FUNCTIONS; f++) begin
      vf_work[f] = 0;
      vf_slots[f] = 0;
      vf_parked[f] = 0;
      vf_finish[f] = 1'b1;
    end
    enable_ack = 1'b0;
    flush_ack = 1'b0;
    fatal = 1'b0;
    finish_work = 1'b1;
    return_slots = 1'b1;
    load_work(0, 0, 0);
    step(3);
    rst_n = 1'b1;
    step(2);

    // An acknowledgement with CC.EN clear is ignored.
    enable_ack = 1'b1;
    step();
    enable_ack = 1'b0;
    step(2);
    if (csts.rdy || ctl.start) fail("acknowledgement without CC.EN acted on");

    for (int round = 0; round < ROUNDS; round++) begin
      automatic int kind = $urandom_range(6);
      enable();
      step($urandom_range(0, 20));
      unique case (kind)
        0: disable_under_traffic(1'b0);
        1: disable_under_traffic(1'b1);
        2: normal_shutdown(1'b0);
        3: normal_shutdown(1'b1);
        4: abrupt_shutdown();
        5: flr_under_traffic();
        default: reset_in_drain();
      endcase
      cc.en = 1'b0;
      cc.shn = SX_SHN_NONE;
      step(3);
      if (csts.rdy) begin
        bit flr_seen;
        wait_clear(flr_seen);
      end
      step(3);
    end

    // Directed cases
    shn_after_shutdown();
    flr_while_not_ready(1'b0);
    flr_while_not_ready(1'b1);
    drain_from_halted(1'b0);
    drain_from_halted(1'b1);
    en_toggle_in_abrupt();
    shn_with_enable(SX_SHN_NORMAL);
    shn_with_enable(SX_SHN_ABRUPT);
    shn_while_disabled(SX_SHN_NORMAL, 1'b0);
    shn_while_disabled(SX_SHN_ABRUPT, 1'b0);
    shn_while_disabled(SX_SHN_NORMAL, 1'b1);
    shn_with_disable(SX_SHN_NORMAL);
    shn_with_disable(SX_SHN_ABRUPT);
    shn_held_then(1'b0);
    shn_held_then(1'b1);
    shn_in_drain_then_enable();

    pf_flr_after_fatal(1'b0);

    // FLR on a disabled controller still pulses clear and flr.
    begin
      bit flr_seen;
      pcie.flr_req = 1'b1;
      wait_clear(flr_seen);
      if (!flr_seen) fail("FLR while disabled gave no flr pulse");
      pcie.flr_req = 1'b0;
      step(3);
    end

    if (FUNCTIONS > 1) begin
      for (int i = 0; i < 10; i++) begin
        vf_two_drains();
        vf_normal_shutdown();
        pf_flr_in_vf_drain();
        vf_flr();
        vf_fatal_error();
        pf_flr_after_fatal(1'b1);
        vf_fatal_disabled(i % 2);
        vf_fatal_enabling(i % 2);
        vf_fatal_reenable();
        vf_fatal_shn(i % 2);
        vf_flr_release_in_pf_flr();
      end
      foreach (hits[name]) $display("%-20s %0d", name, hits[name]);
      if (hits.size() != 12) fail("a function scenario did not finish");
    end

    if (errors == 0) begin
      $display("%0d rounds in %0d cycles", ROUNDS, cycle);
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "TEST FAILED: watchdog");
  end

endmodule
