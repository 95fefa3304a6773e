// Segment splitter: host pieces, reorder slots and data read requests.
module sx_dma_piece
  import sx_pkg::*;
#(
    parameter sx_cfg_t     CFG   = SX_CFG,
    parameter int unsigned XFERS = 16
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic     [SX_FN-1:0] drain_i,
    input sx_pcie_t             pcie_i,

    // segments
    input  logic                        seg_valid_i,
    output logic                        seg_ready_o,
    input  sx_seg_t                     seg_i,
    output logic                        seg_load_o,     // context read for the segment's xid
    input  logic                        ctx_to_host_i,  // context word, the cycle after seg_load_o
    input  logic    [             31:0] ctx_cursor_i,
    output logic                        wb_o,           // cursor write-back after a segment
    output logic                        wb_next_o,      // wb_o in the next cycle
    output logic    [$clog2(XFERS)-1:0] wb_xid_o,
    output logic    [             31:0] wb_cursor_o,
    input  logic    [        XFERS-1:0] skip_i,         // context answered aborted, no more data

    // pieces taken, skipped and finished, by context
    output logic                     take_o,          // piece counted as pending
    output logic [$clog2(XFERS)-1:0] take_xid_o,
    output logic                     skip_o,
    output logic                     final_o,         // last piece of the last segment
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

  // SEGMENT SPLITTER
  // A piece ends at the host page, at the MPS or MRRS block (512 at most) and
  // at the 4 KiB block of the data SRAM address. The context's direction and
  // SRAM cursor arrive from the context RAM in the first cycle of a segment
  // and are kept here from then on.
  logic                  sp_valid_q;
  logic                  sp_first_q;
  logic                  sp_wb_q;
  logic [     XID_W-1:0] sp_xid_q;
  logic [SX_HADDR_W-1:0] sp_addr_q;
  logic [          12:0] sp_left_q;
  logic                  sp_last_q;
  logic                  sp_to_host_q;
  logic                  sp_bucket_q;
  logic [   SX_FN_W-1:0] sp_fn_q;
  logic [          31:0] sp_cursor_q;
  logic                  offered_q;

  logic                  to_host;
  logic [          31:0] cursor;
  logic [           2:0] size_code;
  logic [           9:0] block;
  logic [           9:0] room_host;
  logic [          12:0] room_sram;
  logic [          12:0] span_len;
  logic [          12:0] piece_len;
  logic                  skip;
  logic                  sp_drain;
  logic                  advance;
  logic                  piece_end;
  logic [          31:0] cursor_next;
  logic                  piece_take;

  // Faulty and aborted segments carry no data and stop here. No segment is
  // taken in the write-back cycle, so the next segment of the same context
  // reads the written cursor.
  assign seg_ready_o = !sp_valid_q && !sp_wb_q;
  assign seg_load_o = seg_valid_i && seg_ready_o && (seg_i.error == SX_SERR_NONE) && !seg_i.aborted;

  assign to_host = sp_first_q ? ctx_to_host_i : sp_to_host_q;
  assign cursor = sp_first_q ? ctx_cursor_i : sp_cursor_q;

  // MPS and MRRS are registered here, so no path runs from the PCIe inputs
  // to the piece outputs. They change only while the function is idle.
  logic [2:0] mps_q;
  logic [2:0] mrrs_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mps_q  <= '0;
      mrrs_q <= '0;
    end else begin
      mps_q  <= pcie_i.mps;
      mrrs_q <= pcie_i.mrrs;
    end
  end

  assign size_code = to_host ? mps_q : mrrs_q;
  always_comb begin
    case (size_code)
      3'd0: block = 10'd128;
      3'd1: block = 10'd256;
      default: block = 10'd512;
    endcase
  end

  assign room_host = block - ({1'b0, sp_addr_q[8:0]} & (block - 1'b1));
  assign room_sram = 13'd4096 - {1'b0, cursor[11:0]};

  always_comb begin
    span_len = sp_left_q;
    if (13'(room_host) < span_len) span_len = 13'(room_host);
    if (room_sram < span_len) span_len = room_sram;
  end

  // EXACT READ CUT
  // A host read asks for every byte up to the end of its last beat, so a
  // data read ends at a beat boundary. The bytes after the last boundary, or
  // a span that never reaches one, are cut into single narrow beats, each
  // the largest power of two that is aligned and fits.
  logic [LANE_W-1:0] lane;
  logic [LANE_W-1:0] tail;
  logic              reach;
  logic [       2:0] narrow_size;

  assign lane  = sp_addr_q[LANE_W-1:0];
  assign reach = span_len >= 13'(BUS_BYTES) - 13'(lane);
  assign tail  = lane + span_len[LANE_W-1:0];

  always_comb begin
    narrow_size = '0;
    for (int k = 1; k < int'(LANE_W); k++) begin
      if ((span_len[LANE_W-1:0] >> k) != '0 && (lane & LANE_W'((1 << k) - 1)) == '0) begin
        narrow_size = 3'(k);
      end
    end
  end

  always_comb begin
    piece_len = span_len;
    if (!to_host && !reach) begin
      piece_len = 13'(1) << narrow_size;
    end else if (!to_host) begin
      piece_len = span_len - 13'(tail);
    end
  end

  // Segments of a transfer whose function drains, or of an aborted
  // transfer, are consumed whole without data. A piece already offered is
  // still handed over, except an rpiece in a drain, which sx_buf refuses.
  // An abort outside a drain comes from a burst dropped for a low bus master
  // enable, and the drain that follows it withdraws the rpiece if sx_buf has
  // not taken it by then. Bit bucket pieces are cut like data pieces, so the
  // SRAM cursor moves by their length, and are never offered.
  assign sp_drain = drain_i[sp_fn_q];
  assign skip = sp_drain ? !(offered_q && !to_host) : (skip_i[sp_xid_q] && !offered_q);
  assign advance = sp_valid_q && (skip || sp_bucket_q || piece_take);
  assign piece_end = advance && (skip || (piece_len == sp_left_q));
  assign cursor_next = cursor + 32'(piece_len);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sp_valid_q   <= 1'b0;
      sp_first_q   <= 1'b0;
      sp_wb_q      <= 1'b0;
      sp_xid_q     <= '0;
      sp_addr_q    <= '0;
      sp_left_q    <= '0;
      sp_last_q    <= 1'b0;
      sp_to_host_q <= 1'b0;
      sp_bucket_q  <= 1'b0;
      sp_fn_q      <= '0;
      sp_cursor_q  <= '0;
    end else begin
      sp_first_q <= seg_load_o;
      sp_wb_q    <= piece_end && !sp_last_q;
      if (sp_first_q) begin
        sp_to_host_q <= ctx_to_host_i;
        sp_cursor_q  <= ctx_cursor_i;
      end
      if (seg_load_o) begin
        sp_valid_q  <= 1'b1;
        sp_xid_q    <= seg_i.xid[XID_W-1:0];
        sp_addr_q   <= seg_i.addr;
        sp_left_q   <= seg_i.length;
        sp_last_q   <= seg_i.last;
        sp_bucket_q <= seg_i.bucket;
        sp_fn_q     <= seg_i.fn;
      end else if (advance) begin
        sp_addr_q   <= sp_addr_q + SX_HADDR_W'(piece_len);
        sp_left_q   <= sp_left_q - piece_len;
        sp_cursor_q <= cursor_next;
        if (piece_end) begin
          sp_valid_q <= 1'b0;
        end
      end
    end
  end

  assign wb_o        = sp_wb_q;
  assign wb_next_o   = piece_end && !sp_last_q;
  assign wb_xid_o    = sp_xid_q;
  assign wb_cursor_o = sp_cursor_q;

  assign take_o      = piece_take;
  assign take_xid_o  = sp_xid_q;
  assign skip_o      = advance && skip;
  assign final_o     = piece_end && sp_last_q;

  // ROB SLOTS
  // A free mask with a lowest-free pick. The offered slot is kept while a
  // wpiece waits, because a slot freed meanwhile may be lower.
  logic [ ROBS-1:0] rob_free_q;
  logic [ROB_W-1:0] rob_first;
  logic [ROB_W-1:0] rob_offer_q;
  logic [ROB_W-1:0] rob_head;
  logic             rob_avail;
  logic             rob_pop;

  always_comb begin
    rob_first = '0;
    for (int r = ROBS - 1; r >= 0; r--) begin
      if (rob_free_q[r]) rob_first = ROB_W'(r);
    end
  end

  assign rob_avail = |rob_free_q;
  assign rob_head  = offered_q ? rob_offer_q : rob_first;

  // HELD DATA READ
  logic                  hold_valid_q;
  logic [     ROB_W-1:0] hold_rob_q;
  logic [SX_HADDR_W-1:0] hold_addr_q;
  logic [           7:0] hold_len_q;
  logic [           2:0] hold_size_q;
  logic [     XID_W-1:0] hold_xid_q;
  logic [   SX_FN_W-1:0] hold_fn_q;
  logic                  hold_drain;
  logic                  hold_take;
  logic                  hold_drop;
  logic [     XID_W-1:0] rob_xid_q    [ROBS];

  // PIECE OFFER
  logic                  wb_room;
  logic                  wb_valid;
  logic [     XID_W-1:0] wb_xid;
  logic [      LANE_W:0] lane_span;
  logic [           7:0] beats;

  // An rpiece is withdrawn when its function drains, because sx_buf takes
  // no new rpiece of a draining function. A wpiece is offered whatever the
  // bus master enable, and its read waits in the hold register, where the
  // read mux sees it.
  assign rpiece_valid_o = sp_valid_q && !sp_bucket_q && !skip && to_host && wb_room;
  assign wpiece_valid_o = sp_valid_q && !sp_bucket_q && !skip && !to_host && rob_avail &&
      !hold_valid_q && (offered_q || !sp_drain);
  assign piece_take = (rpiece_valid_o && rpiece_ready_i) || (wpiece_valid_o && wpiece_ready_i);
  assign rob_pop = wpiece_valid_o && wpiece_ready_i;

  assign lane_span = (LANE_W + 1)'(sp_addr_q[LANE_W-1:0]) + (LANE_W + 1)'(BUS_BYTES - 1);
  assign beats = 8'((13'(lane_span) + piece_len) >> LANE_W);

  always_comb begin
    rpiece_o           = '0;
    rpiece_o.fn        = sp_fn_q;
    rpiece_o.sram_addr = cursor;
    rpiece_o.host_addr = SX_HOST_ADDR_W'(sp_addr_q);
    rpiece_o.length    = piece_len[9:0];
    wpiece_o           = '0;
    wpiece_o.fn        = sp_fn_q;
    wpiece_o.rob       = rob_head;
    wpiece_o.sram_addr = cursor;
    wpiece_o.host_lane = sp_addr_q[5:0];
    wpiece_o.length    = piece_len[9:0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offered_q   <= 1'b0;
      rob_offer_q <= '0;
    end else begin
      offered_q   <= (rpiece_valid_o && !rpiece_ready_i) || (wpiece_valid_o && !wpiece_ready_i);
      rob_offer_q <= rob_head;
    end
  end

  // Free mask of reorder slots
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rob_free_q <= '1;
    end else begin
      for (int r = 0; r < int'(ROBS); r++) begin
        if ((wdone_valid_i && (wdone_i.rob == ROB_W'(r))) ||
            (hold_drop && (hold_rob_q == ROB_W'(r)))) begin
          rob_free_q[r] <= 1'b1;
        end else if (rob_pop && (rob_head == ROB_W'(r))) begin
          rob_free_q[r] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rob_pop) begin
      rob_xid_q[rob_head] <= sp_xid_q;
    end
  end

  assign wdone_o         = wdone_valid_i;
  assign wdone_xid_o     = rob_xid_q[wdone_i.rob];
  assign wdone_error_o   = wdone_i.error;

  // A data read announced to sx_buf waits here for the read mux. In a drain
  // of its function it is never issued: it is dropped and its slot freed
  // here, whatever the bus master enable.
  assign hold_drain      = drain_i[hold_fn_q];
  assign hold_drop       = hold_valid_q && hold_drain;
  assign hold_take       = hold_valid_q && !hold_drain && data_ar_ready_i;
  assign data_ar_valid_o = hold_valid_q && !hold_drain;
  assign hold_drop_o     = hold_drop;
  assign hold_xid_o      = hold_xid_q;

  always_comb begin
    data_ar_o       = '0;
    data_ar_o.user  = hold_fn_q;
    data_ar_o.id    = SX_ID_DATA | SX_HOST_ID_W'(hold_rob_q);
    data_ar_o.addr  = SX_HOST_ADDR_W'(hold_addr_q);
    data_ar_o.len   = hold_len_q;
    data_ar_o.size  = hold_size_q;
    data_ar_o.burst = BURST_INCR;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= 1'b0;
      hold_rob_q   <= '0;
      hold_addr_q  <= '0;
      hold_len_q   <= '0;
      hold_size_q  <= '0;
      hold_xid_q   <= '0;
      hold_fn_q    <= '0;
    end else begin
      if (hold_take || hold_drop) begin
        hold_valid_q <= 1'b0;
      end else if (rob_pop) begin
        hold_valid_q <= 1'b1;
        hold_rob_q   <= rob_head;
        hold_addr_q  <= sp_addr_q;
        hold_len_q   <= beats - 1'b1;
        hold_size_q  <= reach ? 3'(LANE_W) : narrow_size;
        hold_xid_q   <= sp_xid_q;
        hold_fn_q    <= sp_fn_q;
      end
    end
  end

  // Owner of every data write burst handed to sx_buf, in burst order. The
  // word is padded to the width at which the queue fills one macro.
  localparam int unsigned OWNER_W = sx_ram_width(XID_W, WB_DEPTH);

  logic                          unused_wb_ready;
  logic [$clog2(WB_DEPTH+1)-1:0] wb_count;
  logic [           OWNER_W-1:0] wb_owner;

  assign wb_room = (wb_count < ($clog2(WB_DEPTH + 1))'(WB_DEPTH));

  sx_fifo_ram #(
      .T    (logic [OWNER_W-1:0]),
      .DEPTH(WB_DEPTH)
  ) u_write_owner (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (1'b0),
      .in_valid_i (rpiece_valid_o && rpiece_ready_i),
      .in_ready_o (unused_wb_ready),
      .in_data_i  (OWNER_W'(sp_xid_q)),
      .out_valid_o(wb_valid),
      .out_ready_i(host_b_valid_i),
      .out_data_o (wb_owner),
      .count_o    (wb_count)
  );

  assign wb_xid         = wb_owner[XID_W-1:0];

  assign data_b_o       = host_b_valid_i;
  assign data_b_xid_o   = wb_xid;
  assign data_b_error_o = host_b_error_i;
  assign data_b_drop_o  = host_b_drop_i;

  // IDLE
  assign idle_o         = !sp_valid_q && !sp_wb_q && !hold_valid_q && (&rob_free_q) && !wb_valid;

  logic unused_fields;
  assign unused_fields = ^{unused_wb_ready, wb_owner, seg_i.xid, seg_i.sc, pcie_i.bus_master_en,
                           pcie_i.msix_en, pcie_i.msix_fmask, pcie_i.flr_req};

`ifndef SYNTHESIS
  // ASSERTIONS
  a_wpiece_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      wpiece_valid_o && !wpiece_ready_i |=> wpiece_valid_o && $stable(
      wpiece_o
  ));

  a_rpiece_stable :
  assert property (@(posedge clk) disable iff (!rst_n || sp_drain)
      rpiece_valid_o && !rpiece_ready_i |=> rpiece_valid_o && $stable(
      rpiece_o
  ));

  a_data_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n || hold_drain)
      data_ar_valid_o && !data_ar_ready_i |=> data_ar_valid_o && $stable(
      data_ar_o
  ));

  a_piece_in_blocks :
  assert property (@(posedge clk) disable iff (!rst_n)
      piece_take |-> (piece_len != '0) && (piece_len <= 13'(block)));

  a_read_ends_on_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      rob_pop && reach |-> LANE_W'(lane + piece_len[LANE_W-1:0]) == '0);

  a_narrow_read_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      rob_pop && !reach |-> piece_len <= span_len &&
      (lane & LANE_W'(piece_len - 1'b1)) == '0);

  a_data_ar_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      data_ar_valid_o |-> hold_size_q == 3'(LANE_W) ||
      (hold_len_q == '0 && (hold_addr_q[LANE_W-1:0] & ((LANE_W'(1) << hold_size_q) - 1'b1)) == '0));

  a_no_read_in_drain :
  assert property (@(posedge clk) disable iff (!rst_n) hold_drain |-> !hold_take);

  a_data_b_expected :
  assert property (@(posedge clk) disable iff (!rst_n) host_b_valid_i |-> wb_valid);

  a_rob_pop_free :
  assert property (@(posedge clk) disable iff (!rst_n) rob_pop |-> rob_free_q[rob_head]);

  a_rob_free_busy :
  assert property (@(posedge clk) disable iff (!rst_n) wdone_valid_i |-> !rob_free_q[wdone_i.rob]);

  a_no_take_in_write_back :
  assert property (@(posedge clk) disable iff (!rst_n) sp_wb_q |-> !seg_load_o);
`endif

endmodule
