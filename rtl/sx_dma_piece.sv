// Segment splitter and piece stage: host pieces, reorder slots and data read requests.
module sx_dma_piece
  import sx_pkg::*;
#(
    parameter sx_cfg_t     CFG   = SX_CFG,
    parameter int unsigned XFERS = 16
) (
    input logic     clk,
    input logic     rst_n,
    input logic     drain_i,
    input sx_pcie_t pcie_i,

    // segments, with the owning context's direction and SRAM cursor
    input  logic                 seg_valid_i,
    output logic                 seg_ready_o,
    input  sx_seg_t              seg_i,
    input  logic                 seg_to_host_i,
    input  logic          [31:0] seg_cursor_i,
    input  logic [XFERS-1:0]     skip_i,         // context answered aborted, no more data

    // pieces made, dropped and finished, by context
    output logic                     make_o,
    output logic [$clog2(XFERS)-1:0] make_xid_o,
    output logic [             31:0] make_cursor_o,
    output logic                     make_skip_o,
    output logic                     make_final_o,   // last piece of the last segment
    output logic                     load_o,         // piece counted as pending
    output logic                     drop_o,
    output logic [$clog2(XFERS)-1:0] drop_xid_o,
    output logic                     hold_drop_o,
    output logic [$clog2(XFERS)-1:0] hold_xid_o,
    output logic                     wdone_o,
    output logic [$clog2(XFERS)-1:0] wdone_xid_o,
    output logic                     wdone_error_o,
    output logic                     data_b_o,
    output logic [$clog2(XFERS)-1:0] data_b_xid_o,
    output logic                     data_b_error_o,
    output logic                     data_b_drop_o,

    // sx_buf
    output logic            wpiece_valid_o,
    input  logic            wpiece_ready_i,
    output sx_wpiece_t      wpiece_o,
    input  logic            wdone_valid_i,
    input  sx_wpiece_done_t wdone_i,
    output logic            rpiece_valid_o,
    input  logic            rpiece_ready_i,
    output sx_rpiece_t      rpiece_o,

    // host master
    output logic        data_ar_valid_o,
    input  logic        data_ar_ready_i,
    output sx_host_ax_t data_ar_o,
    input  logic        host_b_valid_i,
    input  logic        host_b_error_i,
    input  logic        host_b_drop_i,

    output logic idle_o
);

  localparam int unsigned XID_W = $clog2(XFERS);
  localparam int unsigned ROBS = CFG.rob_reads;
  localparam int unsigned ROB_W = $clog2(ROBS);
  localparam int unsigned BUS_BYTES = CFG.axi_data_width / 8;
  localparam int unsigned LANE_W = $clog2(BUS_BYTES);
  localparam int unsigned WB_DEPTH = 32;  // data write bursts awaiting B
  localparam logic [1:0] BURST_INCR = 2'b01;

  logic bme;
  assign bme = pcie_i.bus_master_en;

  // SEGMENT SPLITTER
  // A piece ends at the host page, at the MPS or MRRS block (512 at most) and
  // at the 4 KiB block of the data SRAM address.
  logic                  sp_valid_q;
  logic [     XID_W-1:0] sp_xid_q;
  logic [SX_HADDR_W-1:0] sp_addr_q;
  logic [          12:0] sp_left_q;
  logic                  sp_last_q;
  logic                  sp_to_host_q;
  logic                  sp_bucket_q;
  logic [          31:0] sp_cursor_q;

  logic                  seg_load;
  logic [           2:0] size_code;
  logic [           9:0] block;
  logic [           9:0] room_host;
  logic [          12:0] room_sram;
  logic [          12:0] piece_len;
  logic                  piece_make;
  logic                  piece_skip;
  logic                  piece_end;
  logic [          31:0] cursor_next;
  logic                  pc_valid_q;
  logic                  pc_take;

  // Faulty and aborted segments carry no data and stop here
  assign seg_ready_o = !sp_valid_q;
  assign seg_load = seg_valid_i && seg_ready_o && (seg_i.error == SX_SERR_NONE) && !seg_i.aborted;

  assign size_code = sp_to_host_q ? pcie_i.mps : pcie_i.mrrs;
  always_comb begin
    case (size_code)
      3'd0: block = 10'd128;
      3'd1: block = 10'd256;
      default: block = 10'd512;
    endcase
  end

  assign room_host = block - ({1'b0, sp_addr_q[8:0]} & (block - 1'b1));
  assign room_sram = 13'd4096 - {1'b0, sp_cursor_q[11:0]};

  always_comb begin
    piece_len = sp_left_q;
    if (13'(room_host) < piece_len) piece_len = 13'(room_host);
    if (room_sram < piece_len) piece_len = room_sram;
  end

  // Segments of a drained or aborted transfer are consumed whole without
  // data. Bit bucket pieces are cut like data pieces, so the SRAM cursor
  // moves by their length, and are never loaded.
  assign piece_skip  = drain_i || skip_i[sp_xid_q];
  assign piece_make  = sp_valid_q && (!pc_valid_q || pc_take);
  assign piece_end   = piece_make && (piece_skip || (piece_len == sp_left_q));
  assign cursor_next = sp_cursor_q + 32'(piece_len);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sp_valid_q   <= 1'b0;
      sp_xid_q     <= '0;
      sp_addr_q    <= '0;
      sp_left_q    <= '0;
      sp_last_q    <= 1'b0;
      sp_to_host_q <= 1'b0;
      sp_bucket_q  <= 1'b0;
      sp_cursor_q  <= '0;
    end else begin
      if (seg_load) begin
        sp_valid_q   <= 1'b1;
        sp_xid_q     <= seg_i.xid[XID_W-1:0];
        sp_addr_q    <= seg_i.addr;
        sp_left_q    <= seg_i.length;
        sp_last_q    <= seg_i.last;
        sp_to_host_q <= seg_to_host_i;
        sp_bucket_q  <= seg_i.bucket;
        sp_cursor_q  <= seg_cursor_i;
      end else if (piece_make) begin
        sp_addr_q   <= sp_addr_q + SX_HADDR_W'(piece_len);
        sp_left_q   <= sp_left_q - piece_len;
        sp_cursor_q <= cursor_next;
        if (piece_end) begin
          sp_valid_q <= 1'b0;
        end
      end
    end
  end

  assign make_o        = piece_make;
  assign make_xid_o    = sp_xid_q;
  assign make_cursor_o = cursor_next;
  assign make_skip_o   = piece_skip;
  assign make_final_o  = piece_end && sp_last_q;

  // PIECE STAGE
  logic                  pc_to_host_q;
  logic [     XID_W-1:0] pc_xid_q;
  logic [SX_HADDR_W-1:0] pc_addr_q;
  logic [          31:0] pc_sram_q;
  logic [           9:0] pc_len_q;
  logic [           7:0] pc_beats_q;
  logic                  pc_offered_q;
  logic [      LANE_W:0] lane_span;
  logic                  pc_drop;
  logic                  pc_load;

  assign pc_load   = piece_make && !piece_skip && !sp_bucket_q;
  assign lane_span = (LANE_W + 1)'(sp_addr_q[LANE_W-1:0]) + (LANE_W + 1)'(BUS_BYTES - 1);
  assign load_o    = pc_load;

  // ROB SLOTS
  // The free list is filled by a counter after reset.
  logic                    rob_avail;
  logic        [ROB_W-1:0] rob_head;
  logic                    rob_push;
  logic        [ROB_W-1:0] rob_push_id;
  logic                    rob_pop;
  logic                    fill_q;
  logic        [  ROB_W:0] fill_count_q;
  logic        [  ROB_W:0] rob_count;
  logic                    unused_rob_ready;
  logic        [XID_W-1:0] rob_xid_q        [ROBS];

  // HELD DATA READ
  logic                    hold_valid_q;
  sx_host_ax_t             hold_ar_q;
  logic        [XID_W-1:0] hold_xid_q;
  logic                    hold_take;
  logic                    hold_drop;

  // WRITE BURST OWNERS
  logic                    wb_room;
  logic                    wb_valid;
  logic        [XID_W-1:0] wb_xid;

  // In a drain a piece not yet offered is dropped. An offered rpiece is
  // withdrawn too, because sx_buf takes no new rpiece while draining.
  assign pc_drop = pc_valid_q && drain_i && (pc_to_host_q || !pc_offered_q);
  assign rpiece_valid_o = pc_valid_q && pc_to_host_q && wb_room && !pc_drop;
  assign wpiece_valid_o = pc_valid_q && !pc_to_host_q && !fill_q && rob_avail && !hold_valid_q &&
      (pc_offered_q || (bme && !drain_i));
  assign pc_take = pc_drop || (rpiece_valid_o && rpiece_ready_i) ||
      (wpiece_valid_o && wpiece_ready_i);
  assign rob_pop = wpiece_valid_o && wpiece_ready_i;
  assign drop_o = pc_drop;
  assign drop_xid_o = pc_xid_q;

  always_comb begin
    rpiece_o           = '0;
    rpiece_o.sram_addr = pc_sram_q;
    rpiece_o.host_addr = SX_HOST_ADDR_W'(pc_addr_q);
    rpiece_o.length    = pc_len_q;
    wpiece_o           = '0;
    wpiece_o.rob       = rob_head;
    wpiece_o.sram_addr = pc_sram_q;
    wpiece_o.host_lane = pc_addr_q[5:0];
    wpiece_o.length    = pc_len_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pc_valid_q   <= 1'b0;
      pc_to_host_q <= 1'b0;
      pc_xid_q     <= '0;
      pc_addr_q    <= '0;
      pc_sram_q    <= '0;
      pc_len_q     <= '0;
      pc_beats_q   <= '0;
      pc_offered_q <= 1'b0;
    end else begin
      if (pc_take) begin
        pc_valid_q <= 1'b0;
      end
      pc_offered_q <= (rpiece_valid_o && !rpiece_ready_i) || (wpiece_valid_o && !wpiece_ready_i);
      if (pc_load) begin
        pc_valid_q   <= 1'b1;
        pc_to_host_q <= sp_to_host_q;
        pc_xid_q     <= sp_xid_q;
        pc_addr_q    <= sp_addr_q;
        pc_sram_q    <= sp_cursor_q;
        pc_len_q     <= piece_len[9:0];
        pc_beats_q   <= 8'((13'(lane_span) + piece_len) >> LANE_W);
        pc_offered_q <= 1'b0;
      end
    end
  end

  // Free list of reorder slots
  always_comb begin
    rob_push = 1'b0;
    rob_push_id = '0;
    if (fill_q) begin
      rob_push = 1'b1;
      rob_push_id = fill_count_q[ROB_W-1:0];
    end else if (wdone_valid_i) begin
      rob_push = 1'b1;
      rob_push_id = wdone_i.rob;
    end else if (hold_drop) begin
      rob_push = 1'b1;
      rob_push_id = hold_ar_q.id[ROB_W-1:0];
    end
  end

  sx_fifo #(
      .T    (logic [ROB_W-1:0]),
      .DEPTH(ROBS)
  ) u_rob_free (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (1'b0),
      .in_valid_i (rob_push),
      .in_ready_o (unused_rob_ready),
      .in_data_i  (rob_push_id),
      .out_valid_o(rob_avail),
      .out_ready_i(rob_pop),
      .out_data_o (rob_head),
      .count_o    (rob_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= 1'b1;
      fill_count_q <= '0;
    end else if (fill_q) begin
      fill_count_q <= fill_count_q + 1'b1;
      if (fill_count_q == (ROB_W + 1)'(ROBS - 1)) begin
        fill_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rob_pop) begin
      rob_xid_q[rob_head] <= pc_xid_q;
    end
  end

  assign wdone_o       = wdone_valid_i;
  assign wdone_xid_o   = rob_xid_q[wdone_i.rob];
  assign wdone_error_o = wdone_i.error;

  // A data read announced to sx_buf waits here for the read mux. In a drain
  // it is never issued: it is dropped and its slot freed here, whatever the
  // bus master enable.
  assign hold_drop = hold_valid_q && drain_i && !wdone_valid_i && !fill_q;
  assign hold_take = hold_valid_q && !drain_i && data_ar_ready_i;
  assign data_ar_valid_o = hold_valid_q && !drain_i;
  assign data_ar_o = hold_ar_q;
  assign hold_drop_o = hold_drop;
  assign hold_xid_o = hold_xid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= 1'b0;
      hold_ar_q <= '0;
      hold_xid_q <= '0;
    end else begin
      if (hold_take || hold_drop) begin
        hold_valid_q <= 1'b0;
      end
      if (rob_pop) begin
        hold_valid_q    <= 1'b1;
        hold_xid_q      <= pc_xid_q;
        hold_ar_q       <= '0;
        hold_ar_q.id    <= SX_ID_DATA | SX_HOST_ID_W'(rob_head);
        hold_ar_q.addr  <= SX_HOST_ADDR_W'({pc_addr_q[SX_HADDR_W-1:LANE_W], LANE_W'(0)});
        hold_ar_q.len   <= pc_beats_q - 1'b1;
        hold_ar_q.size  <= 3'($clog2(BUS_BYTES));
        hold_ar_q.burst <= BURST_INCR;
      end
    end
  end

  // Owner of every data write burst handed to sx_buf, in burst order
  logic unused_wb_ready;
  logic [$clog2(WB_DEPTH+1)-1:0] wb_count;

  assign wb_room = (wb_count < ($clog2(WB_DEPTH + 1))'(WB_DEPTH));

  sx_fifo #(
      .T    (logic [XID_W-1:0]),
      .DEPTH(WB_DEPTH)
  ) u_write_owner (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (1'b0),
      .in_valid_i (rpiece_valid_o && rpiece_ready_i),
      .in_ready_o (unused_wb_ready),
      .in_data_i  (pc_xid_q),
      .out_valid_o(wb_valid),
      .out_ready_i(host_b_valid_i),
      .out_data_o (wb_xid),
      .count_o    (wb_count)
  );

  assign data_b_o       = host_b_valid_i;
  assign data_b_xid_o   = wb_xid;
  assign data_b_error_o = host_b_error_i;
  assign data_b_drop_o  = host_b_drop_i;

  // IDLE
  assign idle_o = !sp_valid_q && !pc_valid_q && !hold_valid_q && !fill_q &&
      (rob_count == (ROB_W + 1)'(ROBS)) && !wb_valid;

  logic unused_fields;
  assign unused_fields = ^{unused_rob_ready, unused_wb_ready, seg_i.xid, seg_i.sc, pcie_i};

`ifndef SYNTHESIS
  // ASSERTIONS
  a_wpiece_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      wpiece_valid_o && !wpiece_ready_i |=> wpiece_valid_o && $stable(
      wpiece_o
  ));

  a_rpiece_stable :
  assert property (@(posedge clk) disable iff (!rst_n || drain_i)
      rpiece_valid_o && !rpiece_ready_i |=> rpiece_valid_o && $stable(
      rpiece_o
  ));

  a_data_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n || drain_i)
      data_ar_valid_o && !data_ar_ready_i |=> data_ar_valid_o && $stable(
      data_ar_o
  ));

  a_piece_in_blocks :
  assert property (@(posedge clk) disable iff (!rst_n)
      pc_load |-> (piece_len != '0) && (piece_len <= 13'(block)));

  a_no_read_in_drain :
  assert property (@(posedge clk) disable iff (!rst_n) drain_i |-> !hold_take);

  a_data_b_expected :
  assert property (@(posedge clk) disable iff (!rst_n) host_b_valid_i |-> wb_valid);

  a_rob_list_bound :
  assert property (@(posedge clk) disable iff (!rst_n) rob_push |-> unused_rob_ready);

`endif

endmodule
