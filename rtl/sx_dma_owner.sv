// Slot ownership table and the pipelined ownership check of transfer requests.
module sx_dma_owner
  import sx_pkg::*;
#(
    parameter int unsigned SLOTS     = 256,
    parameter int unsigned XFERS     = 16,
    parameter int unsigned FUNCTIONS = SX_FN
) (
    input logic clk,
    input logic rst_n,
    input logic clear_i, // end of a drain, every slot is free

    // ownership handshakes of this cycle
    input logic                     cmd_valid_i,          // FTL took a command descriptor
    input logic [$clog2(SLOTS)-1:0] cmd_slot_i,
    input logic [      SX_FN_W-1:0] cmd_fn_i,
    input logic                     cpl_valid_i,          // FTL completion taken
    input logic [$clog2(SLOTS)-1:0] cpl_slot_i,
    input logic                     mbx_enter_valid_i,    // admin entry entered the mailbox
    input logic [$clog2(SLOTS)-1:0] mbx_enter_slot_i,
    input logic [      SX_FN_W-1:0] mbx_enter_fn_i,
    input logic                     mbx_answer_valid_i,   // admin answer taken a cycle before
    input logic [$clog2(SLOTS)-1:0] mbx_answer_slot_i,
    input logic                     mbx_release_valid_i,  // firmware gave up the slot in a drain
    input logic [$clog2(SLOTS)-1:0] mbx_release_slot_i,

    // request taken this cycle, answered two cycles later
    input  logic                     check_valid_i,
    input  logic [$clog2(SLOTS)-1:0] check_slot_i,
    input  logic [$clog2(XFERS)-1:0] check_xid_i,
    output logic                     result_valid_o,
    output logic [$clog2(XFERS)-1:0] result_xid_o,
    output logic                     result_owned_o,
    output logic [      SX_FN_W-1:0] result_fn_o,     // function of the last set of the slot

    output logic idle_o
);

  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned XID_W = $clog2(XFERS);
  localparam int unsigned GROUP_SLOTS = (SLOTS > 64) ? 64 : SLOTS;  // one 64-to-1 pick a stage
  localparam int unsigned GROUPS = SLOTS / GROUP_SLOTS;
  localparam int unsigned INDEX_W = $clog2(GROUP_SLOTS);
  localparam int unsigned GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;

  // TABLE
  // The handshakes update the table in their own cycle, so a check that
  // reads it in the cycle after the request sees the handshakes of the
  // request cycle and none later. A set and a clear of one slot in one cycle
  // leave it owned. The drain end clears every slot, and handshakes in that
  // cycle belong to the drain. A firmware answer clear arrives the cycle
  // after its answer was taken, and stage 1 checks it against the request
  // of the cycle before (see CHECK STAGE 1).
  //
  // A drain release returns the slot to the free list, so it wins over a set
  // of the same slot. sx_adm releases only slots of a draining function whose
  // held bit was set before the drain, so the two never meet
  // (a_release_not_set).
  logic [SLOTS-1:0] owned_q;
  logic [SLOTS-1:0] mbx_slots;
  logic [SLOTS-1:0] set_slots;
  logic [SLOTS-1:0] clear_slots;
  logic [SLOTS-1:0] release_slots;

  logic [SLOTS-1:0] cmd_slots;

  always_comb begin
    mbx_slots     = '0;
    cmd_slots     = '0;
    clear_slots   = '0;
    release_slots = '0;
    if (mbx_enter_valid_i) mbx_slots[mbx_enter_slot_i] = 1'b1;
    if (cmd_valid_i) cmd_slots[cmd_slot_i] = 1'b1;
    set_slots = cmd_slots | mbx_slots;
    if (cpl_valid_i) clear_slots[cpl_slot_i] = 1'b1;
    if (mbx_answer_valid_i) clear_slots[mbx_answer_slot_i] = 1'b1;
    if (mbx_release_valid_i) release_slots[mbx_release_slot_i] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned_q <= '0;
    end else if (clear_i) begin
      owned_q <= '0;
    end else begin
      owned_q <= ((owned_q & ~clear_slots) | set_slots) & ~release_slots;
    end
  end

  // CHECK STAGE 1
  // One 64-to-1 pick per group of slots. Firmware stops holding a slot in
  // the cycle its answer is taken, but the clear is reported a cycle later,
  // so a clear seen here also releases the slot for the registered request.
  logic                               c1_valid_q;
  logic [SLOT_W-1:0]                  c1_slot_q;
  logic [ XID_W-1:0]                  c1_xid_q;
  logic [GROUPS-1:0]                  c1_pick;
  logic [GROUPS-1:0][GROUP_SLOTS-1:0] groups;
  logic                               c1_released;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c1_valid_q <= 1'b0;
      c1_slot_q  <= '0;
      c1_xid_q   <= '0;
    end else begin
      c1_valid_q <= check_valid_i;
      if (check_valid_i) begin
        c1_slot_q <= check_slot_i;
        c1_xid_q  <= check_xid_i;
      end
    end
  end

  assign groups = owned_q;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      c1_pick[g] = groups[g][c1_slot_q[INDEX_W-1:0]];
    end
  end

  assign c1_released = mbx_answer_valid_i && (mbx_answer_slot_i == c1_slot_q);

  // CHECK STAGE 2
  logic               c2_valid_q;
  logic [  XID_W-1:0] c2_xid_q;
  logic [GROUP_W-1:0] c2_group_q;
  logic [ GROUPS-1:0] c2_pick_q;
  logic               c2_released_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c2_valid_q    <= 1'b0;
      c2_xid_q      <= '0;
      c2_group_q    <= '0;
      c2_pick_q     <= '0;
      c2_released_q <= 1'b0;
    end else begin
      c2_valid_q <= c1_valid_q;
      if (c1_valid_q) begin
        c2_xid_q      <= c1_xid_q;
        c2_group_q    <= GROUP_W'({1'b0, c1_slot_q} >> INDEX_W);
        c2_pick_q     <= c1_pick;
        c2_released_q <= c1_released;
      end
    end
  end

  assign result_valid_o = c2_valid_q;
  assign result_xid_o   = c2_xid_q;
  assign result_owned_o = c2_pick_q[c2_group_q] && !c2_released_q;

  // SLOT FUNCTIONS
  // Descriptors and mailbox entries can set two slots in one cycle, so each
  // writes a RAM of its own, and a flop per slot records which of them set
  // the slot last. The selector is picked beside the ownership bit. A set in
  // the request cycle is forwarded, because the RAM read of that cycle
  // returns the old word.
  if (FUNCTIONS > 1) begin : g_fn
    localparam int unsigned FN_RAM_W = sx_ram_width(SX_FN_W, SLOTS);

    logic [   SLOTS-1:0] by_mbx_q;  // last set came from the mailbox
    logic [FN_RAM_W-1:0] cmd_rdata;
    logic [FN_RAM_W-1:0] mbx_rdata;
    logic [  GROUPS-1:0] c1_by_mbx;
    logic                c1_forward_q;
    logic [ SX_FN_W-1:0] c1_forward_fn_q;
    logic                c2_forward_q;
    logic [ SX_FN_W-1:0] c2_forward_fn_q;
    logic [  GROUPS-1:0] c2_by_mbx_q;
    logic [ SX_FN_W-1:0] c2_cmd_fn_q;
    logic [ SX_FN_W-1:0] c2_mbx_fn_q;

    sx_ram_1r1w #(
        .WIDTH(FN_RAM_W),
        .DEPTH(SLOTS)
    ) u_cmd_fn (
        .clk    (clk),
        .we_i   (cmd_valid_i),
        .waddr_i(cmd_slot_i),
        .wdata_i(FN_RAM_W'(cmd_fn_i)),
        .wmask_i('1),
        .re_i   (check_valid_i),
        .raddr_i(check_slot_i),
        .rdata_o(cmd_rdata)
    );

    sx_ram_1r1w #(
        .WIDTH(FN_RAM_W),
        .DEPTH(SLOTS)
    ) u_mbx_fn (
        .clk    (clk),
        .we_i   (mbx_enter_valid_i),
        .waddr_i(mbx_enter_slot_i),
        .wdata_i(FN_RAM_W'(mbx_enter_fn_i)),
        .wmask_i('1),
        .re_i   (check_valid_i),
        .raddr_i(check_slot_i),
        .rdata_o(mbx_rdata)
    );

    always_ff @(posedge clk) begin
      for (int s = 0; s < int'(SLOTS); s++) begin
        if (mbx_slots[s]) by_mbx_q[s] <= 1'b1;
        else if (cmd_slots[s]) by_mbx_q[s] <= 1'b0;
      end
    end

    always_comb begin
      for (int g = 0; g < GROUPS; g++) begin
        c1_by_mbx[g] = by_mbx_q[g*GROUP_SLOTS+int'(c1_slot_q[INDEX_W-1:0])];
      end
    end

    always_ff @(posedge clk) begin
      c1_forward_q    <= (cmd_valid_i && (cmd_slot_i == check_slot_i)) ||
          (mbx_enter_valid_i && (mbx_enter_slot_i == check_slot_i));
      c1_forward_fn_q <= (mbx_enter_valid_i && (mbx_enter_slot_i == check_slot_i)) ?
          mbx_enter_fn_i : cmd_fn_i;
      c2_forward_q <= c1_forward_q;
      c2_forward_fn_q <= c1_forward_fn_q;
      c2_by_mbx_q <= c1_by_mbx;
      c2_cmd_fn_q <= cmd_rdata[SX_FN_W-1:0];
      c2_mbx_fn_q <= mbx_rdata[SX_FN_W-1:0];
    end

    always_comb begin
      if (c2_forward_q) result_fn_o = c2_forward_fn_q;
      else if (c2_by_mbx_q[c2_group_q]) result_fn_o = c2_mbx_fn_q;
      else result_fn_o = c2_cmd_fn_q;
    end

    logic unused_rdata;
    assign unused_rdata = ^{cmd_rdata, mbx_rdata};
  end else begin : g_one_fn
    assign result_fn_o = '0;

    logic unused_fn;
    assign unused_fn = ^{cmd_fn_i, mbx_enter_fn_i};
  end

  assign idle_o = !c1_valid_q && !c2_valid_q;

`ifndef SYNTHESIS
  // ASSERTIONS
  a_result_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) check_valid_i |-> ##2 result_valid_o);

  a_result_checked :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid_o |-> $past(check_valid_i, 2));

  a_release_not_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbx_release_valid_i |-> (set_slots & release_slots) == '0);
`endif

endmodule
