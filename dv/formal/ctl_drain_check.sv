// Drain end checker for sx_ctl, bound into the unit.
module ctl_drain_check
  import sx_pkg::*;
#(
    parameter sx_cfg_t     CFG        = SX_CFG,
    parameter int unsigned IDLE_UNITS = 10
) (
    input logic clk,
    input logic rst_n,

    input sx_ctl_t                                  ctl_o,
    input logic    [   IDLE_UNITS-1:0]              unit_idle_i,
    input logic    [CFG.functions-1:0][SX_SLOT_W:0] fn_held_i,
    input logic    [CFG.functions-1:0]              fn_active_i
);

  localparam int unsigned FNS = CFG.functions;

  // A drain of f may end only after a cycle in which every unit was idle, or
  // f held no slot and showed no activity.
  logic [FNS-1:0] drain_was_q;
  logic [FNS-1:0] may_end_q;
  logic [FNS-1:0] may_end;
  logic [FNS-1:0] drain_end;
  logic ends_when_empty;

  always_comb begin
    for (int f = 0; f < int'(FNS); f++) begin
      may_end[f] = (&unit_idle_i) || (FNS > 1 && fn_held_i[f] == '0 && !fn_active_i[f]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_was_q <= '0;
      may_end_q   <= '0;
    end else begin
      drain_was_q <= ctl_o.drain;
      may_end_q   <= may_end;
    end
  end

  assign drain_end = drain_was_q & ~ctl_o.drain;
  assign ends_when_empty = (drain_end & ~may_end_q) == '0;

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      assert (ends_when_empty);
    end
  end
`else
  for (genvar f = 0; f < int'(FNS); f++) begin : g_drain
    a_ends_when_empty :
    assert property (@(posedge clk) disable iff (!rst_n) $fell(
        ctl_o.drain[f]
    ) |-> $past(
        may_end[f]
    ));
  end
`endif

endmodule

bind sx_ctl ctl_drain_check #(
    .CFG       (CFG),
    .IDLE_UNITS(IDLE_UNITS)
) u_drain_check (
    .clk        (clk),
    .rst_n      (rst_n),
    .ctl_o      (ctl_o),
    .unit_idle_i(unit_idle_i),
    .fn_held_i  (fn_held_i),
    .fn_active_i(fn_active_i)
);
