// Enable, drain, shutdown and function-level reset sequencing of every function, and CSTS.
module sx_ctl
  import sx_pkg::*;
#(
    parameter sx_cfg_t     CFG        = SX_CFG,
    parameter int unsigned IDLE_UNITS = 10,
    parameter int unsigned FETCH_UNIT = 2,       // unit_idle_i bit of sx_sqf
    parameter int unsigned PARK_W     = 3
) (
    input logic clk,
    input logic rst_n,

    input sx_cc_t   [CFG.functions-1:0] cc_i,
    input sx_pcie_t                     pcie_i,
    input logic     [CFG.functions-1:0] fw_enable_ack_i,
    input logic     [CFG.functions-1:0] fw_flush_ack_i,
    input logic     [CFG.functions-1:0] cfs_i,    // CSTS.CFS
    input logic     [CFG.functions-1:0] fatal_i,  // stop and drain the function
    input logic     [   IDLE_UNITS-1:0] unit_idle_i,

    // slot accounting for a normal shutdown with one function
    input logic               fetch_quiet_i,  // sx_sqf holds no fetch, entry or pulse
    input logic [SX_SLOT_W:0] free_slots_i,
    input logic [ PARK_W-1:0] parked_slots_i,

    // per-function accounting for drains and shutdowns of one function
    input logic [CFG.functions-1:0][SX_SLOT_W:0] fn_held_i,
    input logic [CFG.functions-1:0][ PARK_W-1:0] fn_parked_i,
    input logic [CFG.functions-1:0]              fn_active_i,

    output sx_ctl_t                            ctl_o,
    output sx_csts_state_t [CFG.functions-1:0] csts_o,
    output logic           [CFG.functions-1:0] flr_done_o,
    output logic           [CFG.functions-1:0] fw_flush_request_o  // FN_STATUS[5]
);

  localparam int unsigned FUNCTIONS = CFG.functions;
  localparam logic [SX_SLOT_W:0] ALL_SLOTS = (SX_SLOT_W + 1)'(CFG.slots);

  typedef enum logic [3:0] {
    StateDisabled,
    StateWaitAck,
    StateStart,
    StateReady,
    StateShutdown,    // normal shutdown, commands run to completion
    StateDrain,
    StateHalted,      // shutdown complete, RDY still 1
    StateFlrDone,
    StateOffShutdown  // normal shutdown of a disabled controller
  } state_e;

  state_e [FUNCTIONS-1:0] state_q;
  logic [FUNCTIONS-1:0] fetch;
  logic [FUNCTIONS-1:0] run;
  logic [FUNCTIONS-1:0] drain;
  logic [FUNCTIONS-1:0] start_q;
  logic [FUNCTIONS-1:0] flush_q;
  logic [FUNCTIONS-1:0] clear_q;
  logic [FUNCTIONS-1:0] flr_q;
  logic [FUNCTIONS-1:0] ready_q;
  logic [FUNCTIONS-1:0] flr_done_q;
  logic [FUNCTIONS-1:0] flush_ack_q;
  logic [FUNCTIONS-1:0] armed_q;  // the units have seen drain or flush for a cycle
  logic [FUNCTIONS-1:0][1:0] shst_q;

  // GLOBAL DRAIN
  // A PF FLR drains every function at once and ends, as with one function,
  // when every unit is idle. It then clears every function. VFs that join it
  // from a running state see drain a cycle later than the PF may have, so
  // the end waits for a cycle of the global level.
  logic all_idle;
  logic global_request;
  logic global_drain;
  logic global_q;
  logic global_armed_q;
  logic global_end;

  assign all_idle = &unit_idle_i;
  assign global_request = pcie_i.flr_req[0] && state_q[0] != StateFlrDone;
  assign global_end = global_q && all_idle && ((FUNCTIONS == 1) ? armed_q[0] : global_armed_q);

  // A drain that is idle when the PF FLR request arrives waits for the global
  // end, in the request cycle as well, before global_q is up. Ended on its own
  // counts there, it would raise flr_done_o[0] and clear shared tables ahead
  // of the abort-all with all_fn and of the other functions' drains.
  assign global_drain = global_q || global_request;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      global_q       <= 1'b0;
      global_armed_q <= 1'b0;
    end else begin
      global_armed_q <= global_q && !global_end;
      if (global_end) begin
        global_q <= 1'b0;
      end else if (global_request) begin
        global_q <= 1'b1;
      end
    end
  end

  // START ARBITRATION
  // The admin queues of one function load per start pulse, so functions
  // whose enables are acknowledged together start one per cycle, lowest
  // first.
  logic [FUNCTIONS-1:0] start_request;
  logic [FUNCTIONS-1:0] start_grant;

  always_comb begin
    start_grant = '0;
    for (int f = FUNCTIONS - 1; f >= 0; f--) begin
      if (start_request[f]) begin
        start_grant    = '0;
        start_grant[f] = 1'b1;
      end
    end
  end

  // FUNCTION STATE MACHINES
  for (genvar f = 0; f < int'(FUNCTIONS); f++) begin : g_function
    logic       flr_seen_q;  // the drain in progress is a function-level reset
    logic       abrupt_q;  // the drain in progress is an abrupt shutdown
    logic       fatal_seen_q;  // the drain in progress holds until CC.EN clears
    logic       en_cleared_q;  // CC.EN was 0 at some point of the drain in progress
    logic       ack_held_q;  // enable acknowledged, start not yet granted
    logic       held_q;  // a shutdown request waits for Ready or Disabled
    logic [1:0] shn_q;  // CC.SHN a cycle ago

    logic       enable;
    logic [1:0] shn;
    logic       flr_request;
    logic       shn_written;
    logic       request;
    logic       request_normal;
    logic       request_abrupt;
    logic       drain_done;
    logic       shutdown_done;
    logic       fatal_hold;

    assign enable = cc_i[f].en;
    assign shn = cc_i[f].shn;
    assign flr_request = pcie_i.flr_req[f] || global_request;

    // IDLE
    // Idle is exact in every unit, and units see drain or flush one cycle
    // before their idle reflects it, so the check starts a cycle later. With
    // one function the unit idle bits and the slot counts decide, with more
    // the counts of this function, except in a global drain.
    if (FUNCTIONS == 1) begin : g_single
      logic [IDLE_UNITS-1:0] others_idle;
      logic [ SX_SLOT_W+1:0] settled_slots;

      always_comb begin
        others_idle = unit_idle_i;
        others_idle[FETCH_UNIT] = fetch_quiet_i;
      end

      assign settled_slots = (SX_SLOT_W + 2)'(free_slots_i) + (SX_SLOT_W + 2)'(parked_slots_i);
      assign drain_done = global_drain ? global_end : armed_q[f] && all_idle;
      assign shutdown_done = armed_q[f] && flush_ack_q[f] && (&others_idle) &&
          settled_slots == (SX_SLOT_W + 2)'(ALL_SLOTS);
    end else begin : g_several
      logic quiet;

      assign quiet = !fn_active_i[f];
      assign drain_done = global_drain ? global_end : armed_q[f] && fn_held_i[f] == '0 && quiet;
      assign shutdown_done = armed_q[f] && flush_ack_q[f] && fn_held_i[f] == (SX_SLOT_W + 1)'(
          fn_parked_i[f]) && quiet;
    end

    // A fatal error drains the function but the drain holds until the host
    // clears CC.EN, so CSTS.RDY falls only then. A clear seen earlier in the
    // drain counts even if CC.EN has been set again since.
    assign fatal_hold = (fatal_seen_q || fatal_i[f]) && enable && !en_cleared_q && !flr_seen_q &&
        !flr_request;

    // SHUTDOWN REQUEST
    // CC.SHN keeps its value after a shutdown, so only a change away from 00b
    // asks for one. A request written while the function is enabling or
    // draining for a CC.EN clear is held until it is ready or disabled, and
    // then acts with the CC.SHN of that cycle.
    assign shn_written = shn_q == SX_SHN_NONE && shn != SX_SHN_NONE;
    assign request = shn_written || held_q;
    assign request_normal = request && shn == SX_SHN_NORMAL;
    assign request_abrupt = request && shn[1];
    assign start_request[f] = state_q[f] == StateWaitAck && !flr_request && enable &&
        (fw_enable_ack_i[f] || ack_held_q);

    // SEQUENCE
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state_q[f]     <= StateDisabled;
        start_q[f]     <= 1'b0;
        flush_q[f]     <= 1'b0;
        clear_q[f]     <= 1'b0;
        flr_q[f]       <= 1'b0;
        ready_q[f]     <= 1'b0;
        shst_q[f]      <= SX_SHST_NORMAL;
        flush_ack_q[f] <= 1'b0;
        flr_done_q[f]  <= 1'b0;
        shn_q          <= SX_SHN_NONE;
        armed_q[f]     <= 1'b0;
        flr_seen_q     <= 1'b0;
        abrupt_q       <= 1'b0;
        fatal_seen_q   <= 1'b0;
        en_cleared_q   <= 1'b0;
        ack_held_q     <= 1'b0;
        held_q         <= 1'b0;
      end else begin
        start_q[f] <= 1'b0;
        flush_q[f] <= 1'b0;
        clear_q[f] <= global_end;
        flr_q[f]   <= global_end;
        shn_q      <= shn;
        armed_q[f] <= drain[f] || state_q[f] == StateShutdown;
        if (fw_flush_ack_i[f]) begin
          flush_ack_q[f] <= 1'b1;
        end

        unique case (state_q[f])
          // A shutdown of a disabled controller waits only for firmware, and
          // an abrupt one has nothing to wait for.
          StateDisabled: begin
            held_q <= 1'b0;
            if (flr_request) begin
              flr_seen_q <= 1'b1;
              state_q[f] <= StateDrain;
            end else if (enable) begin
              held_q     <= request;
              shst_q[f]  <= SX_SHST_NORMAL;
              ack_held_q <= 1'b0;
              state_q[f] <= StateWaitAck;
            end else if (shst_q[f] == SX_SHST_NORMAL && request_normal) begin
              flush_ack_q[f] <= 1'b0;
              shst_q[f]      <= SX_SHST_OCCURRING;
              state_q[f]     <= StateOffShutdown;
            end else if (shst_q[f] == SX_SHST_NORMAL && request_abrupt) begin
              shst_q[f] <= SX_SHST_COMPLETE;
            end
          end

          StateOffShutdown: begin
            if (flr_request) begin
              flr_seen_q <= 1'b1;
              state_q[f] <= StateDrain;
            end else if (enable) begin
              held_q     <= shn_written;
              shst_q[f]  <= SX_SHST_NORMAL;
              ack_held_q <= 1'b0;
              state_q[f] <= StateWaitAck;
            end else if (fw_flush_ack_i[f] || flush_ack_q[f]) begin
              shst_q[f]  <= SX_SHST_COMPLETE;
              state_q[f] <= StateDisabled;
            end
          end

          // An acknowledgement that loses the start arbitration is kept.
          StateWaitAck: begin
            held_q <= request;
            if (fw_enable_ack_i[f]) begin
              ack_held_q <= 1'b1;
            end
            if (flr_request) begin
              held_q     <= 1'b0;
              flr_seen_q <= 1'b1;
              state_q[f] <= StateDrain;
            end else if (!enable) begin
              state_q[f] <= StateDisabled;
            end else if (fatal_i[f]) begin
              fatal_seen_q <= 1'b1;
              state_q[f]   <= StateDrain;
            end else if (start_grant[f]) begin
              start_q[f] <= 1'b1;
              state_q[f] <= StateStart;
            end
          end

          // The admin queues load on the start pulse, one cycle before run and RDY.
          StateStart: begin
            held_q     <= request;
            ready_q[f] <= 1'b1;
            state_q[f] <= StateReady;
          end

          // A request in the write that clears CC.EN is taken after the drain.
          StateReady: begin
            held_q <= 1'b0;
            if (flr_request || !enable || fatal_i[f]) begin
              flr_seen_q   <= flr_request;
              fatal_seen_q <= fatal_i[f];
              en_cleared_q <= !enable;
              held_q       <= request && !flr_request && !fatal_i[f];
              state_q[f]   <= StateDrain;
            end else if (request_abrupt) begin
              abrupt_q   <= 1'b1;
              shst_q[f]  <= SX_SHST_OCCURRING;
              state_q[f] <= StateDrain;
            end else if (request_normal) begin
              flush_q[f]     <= 1'b1;
              flush_ack_q[f] <= 1'b0;
              shst_q[f]      <= SX_SHST_OCCURRING;
              state_q[f]     <= StateShutdown;
            end
          end

          StateShutdown: begin
            if (flr_request || !enable || fatal_i[f]) begin
              flr_seen_q   <= flr_request;
              fatal_seen_q <= fatal_i[f];
              en_cleared_q <= !enable;
              state_q[f]   <= StateDrain;
            end else if (shutdown_done) begin
              shst_q[f]  <= SX_SHST_COMPLETE;
              state_q[f] <= StateHalted;
            end
          end

          // A clear ends every drain. RDY then falls, except for an abrupt
          // shutdown with CC.EN still set, which reports complete with RDY at 1.
          StateDrain: begin
            if (flr_request) begin
              flr_seen_q <= 1'b1;
            end
            if (!enable) begin
              abrupt_q     <= 1'b0;
              en_cleared_q <= 1'b1;
            end
            if (fatal_i[f]) begin
              fatal_seen_q <= 1'b1;
            end
            if (flr_request || flr_seen_q || fatal_hold) begin
              held_q <= 1'b0;
            end else if (shn_written && shst_q[f] == SX_SHST_NORMAL) begin
              held_q <= 1'b1;
            end
            if (drain_done && !fatal_hold) begin
              abrupt_q     <= 1'b0;
              fatal_seen_q <= 1'b0;
              en_cleared_q <= 1'b0;
              clear_q[f]   <= 1'b1;
              flr_q[f]     <= global_end || flr_seen_q || flr_request;
              if (flr_seen_q || flr_request) begin
                held_q     <= 1'b0;
                ready_q[f] <= 1'b0;
                shst_q[f]  <= SX_SHST_NORMAL;
                state_q[f] <= StateFlrDone;
              end else if (abrupt_q && enable) begin
                shst_q[f]  <= SX_SHST_COMPLETE;
                state_q[f] <= StateHalted;
              end else begin
                ready_q[f] <= 1'b0;
                state_q[f] <= StateDisabled;
              end
            end
          end

          // Parked slots stay with firmware until CC.EN is cleared.
          StateHalted: begin
            if (flr_request || !enable || fatal_i[f]) begin
              flr_seen_q   <= flr_request;
              fatal_seen_q <= fatal_i[f];
              en_cleared_q <= !enable;
              state_q[f]   <= StateDrain;
            end
          end

          // FLR done rises the cycle after the clear and holds until the
          // request falls. A VF cleared by a PF FLR without an FLR of its own
          // leaves at once. A VF whose request falls during a PF FLR stays
          // until the global clear, because from the disabled state it would
          // join the global drain a cycle late.
          StateFlrDone: begin
            flr_seen_q    <= 1'b0;
            flr_done_q[f] <= pcie_i.flr_req[f];
            if (!pcie_i.flr_req[f] && !global_q) begin
              state_q[f] <= StateDisabled;
            end
          end

          default: begin
            state_q[f] <= StateDisabled;
          end
        endcase
      end
    end

    // UNIT CONTROL
    // Fetch, run and drain follow the state alone, so they are decoded from
    // it instead of being held in flops of their own.
    assign fetch[f] = state_q[f] == StateReady;
    assign run[f]   = state_q[f] == StateReady || state_q[f] == StateShutdown;
    assign drain[f] = state_q[f] == StateDrain;

    // CSTS
    always_comb begin
      csts_o[f].rdy  = ready_q[f];
      csts_o[f].cfs  = cfs_i[f];
      csts_o[f].shst = shst_q[f];
    end

    assign fw_flush_request_o[f] = (state_q[f] == StateShutdown ||
                                    state_q[f] == StateOffShutdown) && !flush_ack_q[f];

`ifndef SYNTHESIS
    // ASSERTIONS
    a_start_after_ack :
    assert property (@(posedge clk) disable iff (!rst_n) start_q[f] |-> $past(
        start_grant[f] && enable && state_q[f] == StateWaitAck
    ));

    a_ready_after_start :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(ready_q[f]) |-> $past(start_q[f]));

    a_ready_drops_with_clear :
    assert property (@(posedge clk) disable iff (!rst_n) $fell(ready_q[f]) |-> clear_q[f]);

    a_flr_with_clear :
    assert property (@(posedge clk) disable iff (!rst_n) flr_q[f] |-> clear_q[f]);

    a_flush_starts_shutdown :
    assert property (@(posedge clk) disable iff (!rst_n)
        flush_q[f] |-> state_q[f] == StateShutdown && shst_q[f] == SX_SHST_OCCURRING);

    a_complete_without_run :
    assert property (@(posedge clk) disable iff (!rst_n)
        shst_q[f] == SX_SHST_COMPLETE |-> !run[f] && !fetch[f]);

    a_flr_done_after_clear :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(flr_done_q[f]) |-> $past(flr_q[f]));

    a_shutdown_on_request :
    assert property (@(posedge clk) disable iff (!rst_n) $changed(
        shst_q[f]
    ) && shst_q[f] == SX_SHST_OCCURRING |-> $past(
        request && (state_q[f] == StateReady || state_q[f] == StateDisabled)
    ));

    a_held_before_shutdown :
    assert property (@(posedge clk) disable iff (!rst_n) held_q |-> shst_q[f] == SX_SHST_NORMAL);

    a_flush_request_in_shutdown :
    assert property (@(posedge clk) disable iff (!rst_n)
        fw_flush_request_o[f] |-> shst_q[f] == SX_SHST_OCCURRING && !drain[f]);

    a_off_shutdown_not_ready :
    assert property (@(posedge clk) disable iff (!rst_n)
        state_q[f] == StateOffShutdown |-> !ready_q[f] && !run[f] && !drain[f]);

    a_global_drain :
    assert property (@(posedge clk) disable iff (!rst_n)
        global_armed_q && state_q[f] != StateFlrDone |-> drain[f]);

    a_clear_with_global_end :
    assert property (@(posedge clk) disable iff (!rst_n)
        clear_q[f] && $past(global_drain) |-> $past(global_end));

    a_clear_ends_drain :
    assert property (@(posedge clk) disable iff (!rst_n) clear_q[f] |-> $past(
        drain[f] || global_end
    ));

    a_no_hold_after_en_clear :
    assert property (@(posedge clk) disable iff (!rst_n) state_q[f] == StateDrain && $past(
        state_q[f] == StateDrain && !enable
    ) |-> !fatal_hold);

    a_nothing_held_in_fatal_hold :
    assert property (@(posedge clk) disable iff (!rst_n) state_q[f] == StateDrain && $past(
        state_q[f] == StateDrain && fatal_hold
    ) |-> !held_q);

    a_flr_done_through_global :
    assert property (@(posedge clk) disable iff (!rst_n) global_q && $past(
        global_q && state_q[f] == StateFlrDone
    ) |-> state_q[f] == StateFlrDone);
`endif
  end

  // OUTPUTS
  always_comb begin
    ctl_o       = '0;
    ctl_o.start = start_q;
    ctl_o.fetch = fetch;
    ctl_o.run   = run;
    ctl_o.drain = drain;
    ctl_o.flush = flush_q;
    ctl_o.clear = clear_q;
    ctl_o.flr   = flr_q;
    ctl_o.all   = global_q;
  end

  assign flr_done_o = flr_done_q;

  logic unused_inputs;
  assign unused_inputs = ^{cc_i, pcie_i, unit_idle_i, fetch_quiet_i, free_slots_i, parked_slots_i,
                           fn_held_i, fn_parked_i, fn_active_i};

`ifndef SYNTHESIS
  // ASSERTIONS
  a_one_start :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(start_q));

  a_clear_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) clear_q != '0 && global_armed_q |-> $past(
      all_idle
  ));

  a_global_clears_all :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      global_end
  ) |-> clear_q == '1 && flr_q == '1);
`endif

endmodule
