// Controller enable and disable sequencing and CSTS.
module sx_ctl
  import sx_pkg::*;
#(
    parameter sx_cfg_t     CFG       = SX_CFG,
    parameter int unsigned IdleUnits = 10
) (
    input logic clk,
    input logic rst_n,

    input sx_cc_t                   cc_i,
    input sx_pcie_t                 pcie_i,
    input logic                     fw_enable_ack_i,
    input logic                     fatal_i,
    input logic     [IdleUnits-1:0] unit_idle_i,

    output sx_ctl_t  ctl_o,
    output sx_csts_t csts_o,
    output logic     flr_done_o
);

  typedef enum logic [2:0] {
    StateDisabled,
    StateWaitAck,
    StateStart,
    StateReady,
    StateStop,
    StateDrain,
    StateClear
  } state_e;

  state_e state_q;
  logic   run_q;
  logic   drain_q;
  logic   start_q;
  logic   clear_q;
  logic   ready_q;
  logic   idle_q;
  logic   all_idle;
  logic   settled;

  // IDLE FILTER
  // Work handed between two units can show both as idle for one cycle, so
  // idle must hold for two cycles in a row before it counts.
  assign all_idle = &unit_idle_i;
  assign settled  = all_idle && idle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q <= 1'b0;
    end else begin
      idle_q <= all_idle;
    end
  end

  // SEQUENCE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= StateDisabled;
      run_q   <= 1'b0;
      drain_q <= 1'b0;
      start_q <= 1'b0;
      clear_q <= 1'b0;
      ready_q <= 1'b0;
    end else begin
      start_q <= 1'b0;
      clear_q <= 1'b0;
      unique case (state_q)
        StateDisabled: begin
          if (cc_i.en) begin
            state_q <= StateWaitAck;
          end
        end

        StateWaitAck: begin
          if (!cc_i.en) begin
            state_q <= StateDisabled;
          end else if (fw_enable_ack_i) begin
            start_q <= 1'b1;
            state_q <= StateStart;
          end
        end

        // The admin queues load on the start pulse, one cycle before run and RDY.
        StateStart: begin
          run_q   <= 1'b1;
          ready_q <= 1'b1;
          state_q <= StateReady;
        end

        StateReady: begin
          if (!cc_i.en) begin
            run_q   <= 1'b0;
            state_q <= StateStop;
          end
        end

        // One cycle after run falls, anything still busy turns the stop into a drain.
        StateStop: begin
          if (settled) begin
            clear_q <= 1'b1;
            state_q <= StateClear;
          end else begin
            drain_q <= 1'b1;
            state_q <= StateDrain;
          end
        end

        StateDrain: begin
          if (settled) begin
            drain_q <= 1'b0;
            clear_q <= 1'b1;
            state_q <= StateClear;
          end
        end

        StateClear: begin
          ready_q <= 1'b0;
          state_q <= StateDisabled;
        end

        default: begin
          state_q <= StateDisabled;
        end
      endcase
    end
  end

  // OUTPUTS
  always_comb begin
    ctl_o = '0;
    ctl_o.start = start_q;
    ctl_o.fetch = run_q;
    ctl_o.run = run_q;
    ctl_o.drain = drain_q;
    ctl_o.clear = clear_q;
  end

  always_comb begin
    csts_o = '0;
    csts_o.rdy = ready_q;
    csts_o.cfs = fatal_i;
    csts_o.shst = SX_SHST_NORMAL;
  end

  assign flr_done_o = 1'b0;

  logic unused_inputs;
  assign unused_inputs = ^{cc_i, pcie_i, CFG.slots};

`ifndef SYNTHESIS
  // ASSERTIONS
  a_start_after_ack :
  assert property (@(posedge clk) disable iff (!rst_n) start_q |-> $past(
      fw_enable_ack_i && cc_i.en && state_q == StateWaitAck
  ));

  a_ready_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(ready_q) |-> $past(start_q));

  a_clear_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) clear_q |-> $past(
      all_idle
  ) && $past(
      all_idle, 2
  ));

  a_run_drain_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(run_q && drain_q));

  a_ready_drops_after_clear :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(ready_q) |-> $past(clear_q));
`endif

endmodule
