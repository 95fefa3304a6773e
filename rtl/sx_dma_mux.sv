// Host AXI4 master: read request mux, read return fan-out and whole-burst write mux.
module sx_dma_mux
  import sx_pkg::*;
#(
    parameter sx_cfg_t CFG        = SX_CFG,
    parameter type     host_req_t = sx_host_req_t,
    parameter type     host_rsp_t = sx_host_rsp_t
) (
    input logic     clk,
    input logic     rst_n,
    input logic     drain_i,
    input sx_pcie_t pcie_i,

    // read sources
    input  logic        sqe_ar_valid_i,
    output logic        sqe_ar_ready_o,
    input  sx_host_ax_t sqe_ar_i,
    input  logic        list_ar_valid_i,
    output logic        list_ar_ready_o,
    input  sx_host_ax_t list_ar_i,
    input  logic        hmb_ar_valid_i,
    output logic        hmb_ar_ready_o,
    input  sx_host_ax_t hmb_ar_i,
    input  logic        data_ar_valid_i,
    output logic        data_ar_ready_o,
    input  sx_host_ax_t data_ar_i,

    // read returns
    output sx_host_r_t r_o,
    output logic       sqe_r_valid_o,
    output logic       list_r_valid_o,
    output logic       hmb_r_valid_o,
    output logic       data_r_valid_o,

    // write sources
    input  logic        data_aw_valid_i,
    output logic        data_aw_ready_o,
    input  sx_host_ax_t data_aw_i,
    input  logic        data_w_valid_i,
    output logic        data_w_ready_o,
    input  sx_host_w_t  data_w_i,
    input  logic        cqe_aw_valid_i,
    output logic        cqe_aw_ready_o,
    input  sx_host_ax_t cqe_aw_i,
    input  logic        cqe_w_valid_i,
    output logic        cqe_w_ready_o,
    input  sx_host_w_t  cqe_w_i,
    input  logic        msix_aw_valid_i,
    output logic        msix_aw_ready_o,
    input  sx_host_ax_t msix_aw_i,
    input  logic        msix_w_valid_i,
    output logic        msix_w_ready_o,
    input  sx_host_w_t  msix_w_i,

    // write responses in issue order
    output logic       cqe_b_valid_o,
    output logic [1:0] cqe_b_resp_o,
    output logic       msix_b_valid_o,
    output logic [1:0] msix_b_resp_o,
    output logic       data_b_valid_o,
    output logic       data_b_error_o,
    output logic       data_b_drop_o,

    output host_req_t host_req_o,
    input  host_rsp_t host_rsp_i,

    output logic idle_o
);

  localparam int unsigned SOURCES = 3;
  localparam int unsigned SRC_DATA = 0;
  localparam int unsigned SRC_CQE = 1;
  localparam int unsigned SRC_MSIX = 2;
  localparam int unsigned B_DEPTH = 32;  // bursts waiting for B
  localparam int unsigned B_COUNT_W = $clog2(B_DEPTH + 1);
  localparam int unsigned BUS_BYTES = CFG.axi_data_width / 8;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  typedef struct packed {
    logic [1:0] source;
    logic       drop;
  } b_owner_t;

  logic bme;
  assign bme = pcie_i.bus_master_en;

  // READ REQUESTS
  // SQE, list and HMB descriptor reads go first. Every source has reserved
  // room for its data, so no read ever waits behind a data read for response
  // space.
  logic        ar_valid_q;
  sx_host_ax_t ar_q;
  logic        ar_free;
  logic        ar_shown_q;
  logic        ar_port_valid;
  logic        ar_fire;
  logic        ar_to_drop;
  logic        drop_valid_q;  // dropped read still owed its local beats
  logic [7:0]  drop_left_q;  // local beats after this one
  logic        drop_beat;

  // The AR stage is registered, so bus master enable can fall between taking
  // a read and showing it. A read not yet shown waits for the enable. If a
  // drain starts meanwhile, the read is dropped and its source gets len + 1
  // local beats with SLVERR, because no request may leave with the enable low.
  assign ar_port_valid = ar_valid_q && !drop_valid_q && (bme || ar_shown_q);
  assign ar_fire = ar_port_valid && host_rsp_i.ar_ready;
  assign ar_to_drop = ar_valid_q && !drop_valid_q && !ar_shown_q && !bme && drain_i;
  assign drop_beat = drop_valid_q && !host_rsp_i.r_valid;
  assign ar_free = !ar_valid_q || ar_fire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_shown_q <= 1'b0;
      drop_valid_q <= 1'b0;
      drop_left_q <= '0;
    end else begin
      ar_shown_q <= ar_port_valid && !host_rsp_i.ar_ready;
      if (ar_to_drop) begin
        drop_valid_q <= 1'b1;
        drop_left_q <= ar_q.len;
      end else if (drop_beat) begin
        drop_valid_q <= (drop_left_q != '0);
        drop_left_q <= drop_left_q - 8'(drop_left_q != '0);
      end
    end
  end

  assign sqe_ar_ready_o = bme && ar_free;
  assign list_ar_ready_o = bme && ar_free && !sqe_ar_valid_i;
  assign hmb_ar_ready_o = bme && ar_free && !sqe_ar_valid_i && !list_ar_valid_i;
  assign data_ar_ready_o = bme && ar_free && !sqe_ar_valid_i && !list_ar_valid_i &&
      !hmb_ar_valid_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
      ar_q <= '0;
    end else if (ar_free) begin
      ar_valid_q <= 1'b0;
      if (sqe_ar_valid_i && sqe_ar_ready_o) begin
        ar_valid_q <= 1'b1;
        ar_q <= sqe_ar_i;
      end else if (list_ar_valid_i && list_ar_ready_o) begin
        ar_valid_q <= 1'b1;
        ar_q <= list_ar_i;
      end else if (hmb_ar_valid_i && hmb_ar_ready_o) begin
        ar_valid_q <= 1'b1;
        ar_q <= hmb_ar_i;
      end else if (data_ar_valid_i && data_ar_ready_o) begin
        ar_valid_q <= 1'b1;
        ar_q <= data_ar_i;
      end
    end else if (drop_beat && (drop_left_q == '0)) begin
      ar_valid_q <= 1'b0;
    end
  end

  // LOCAL ANSWERS
  // A local beat goes out in a cycle without a host beat.
  sx_host_r_t beat;
  logic       beat_valid;

  always_comb begin
    beat = host_rsp_i.r;
    beat_valid = host_rsp_i.r_valid;
    if (drop_beat) begin
      beat = '0;
      beat.id = ar_q.id;
      beat.resp = RESP_SLVERR;
      beat.last = (drop_left_q == '0);
      beat_valid = 1'b1;
    end
  end

  // READ RETURNS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_o <= '0;
      sqe_r_valid_o <= 1'b0;
      list_r_valid_o <= 1'b0;
      hmb_r_valid_o <= 1'b0;
      data_r_valid_o <= 1'b0;
    end else begin
      sqe_r_valid_o  <= 1'b0;
      list_r_valid_o <= 1'b0;
      hmb_r_valid_o  <= 1'b0;
      data_r_valid_o <= 1'b0;
      if (beat_valid) begin
        r_o <= beat;
        data_r_valid_o <= (beat.id < SX_ID_SQE);
        sqe_r_valid_o <= (beat.id >= SX_ID_SQE) && (beat.id < SX_ID_LIST);
        list_r_valid_o <= (beat.id >= SX_ID_LIST) && (beat.id < SX_ID_HMB);
        hmb_r_valid_o <= (beat.id >= SX_ID_HMB) && (beat.id <= SX_ID_HMB_LAST);
      end
    end
  end

  // WRITE BURST PICK
  // A burst is taken whole: AW first, then its W beats up to last, which pass
  // from the source to the port. During a drain a burst not yet picked is
  // taken and dropped, whatever the bus master enable, and its B is answered
  // locally in order, so every source sees its request finish. A burst picked
  // before the drain still goes out whole.
  logic                        burst_q;
  logic        [          1:0] burst_src_q;
  logic                        burst_drop_q;
  logic                        aw_done_q;
  logic                        aw_valid_q;
  sx_host_ax_t                 aw_q;

  logic        [  SOURCES-1:0] aw_req;
  logic        [  SOURCES-1:0] aw_gnt;
  logic        [          1:0] aw_gnt_idx;
  logic                        aw_gnt_valid;
  logic                        pick;
  logic                        pick_drop;
  logic                        b_room;
  logic                        aw_fire;
  sx_host_ax_t                 src_aw;
  logic                        src_w_valid;
  sx_host_w_t                  src_w;
  logic                        w_port_valid;
  logic                        w_take;
  logic                        burst_end;
  logic        [B_COUNT_W-1:0] b_count;

  assign aw_req = {msix_aw_valid_i, cqe_aw_valid_i, data_aw_valid_i} &
      {SOURCES{!burst_q && b_room && (bme || drain_i)}};
  assign pick = aw_gnt_valid;
  assign pick_drop = drain_i;
  // A write burst picked just before bus master enable fell waits for it
  // without showing its AW. If a drain starts meanwhile, the burst is dropped
  // like one picked in the drain, because none of its beats has left.
  logic aw_shown_q;
  logic aw_port_valid;
  logic aw_to_drop;

  assign aw_port_valid = aw_valid_q && (bme || aw_shown_q);
  assign aw_fire = aw_port_valid && host_rsp_i.aw_ready;
  assign aw_to_drop = aw_valid_q && !aw_shown_q && !bme && drain_i;

  sx_rr_arb #(
      .N(SOURCES)
  ) u_aw_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_i      (aw_req),
      .advance_i  (pick),
      .gnt_o      (aw_gnt),
      .gnt_idx_o  (aw_gnt_idx),
      .gnt_valid_o(aw_gnt_valid)
  );

  assign data_aw_ready_o = pick && aw_gnt[SRC_DATA];
  assign cqe_aw_ready_o  = pick && aw_gnt[SRC_CQE];
  assign msix_aw_ready_o = pick && aw_gnt[SRC_MSIX];

  always_comb begin
    case (aw_gnt_idx)
      2'(SRC_CQE): src_aw = cqe_aw_i;
      2'(SRC_MSIX): src_aw = msix_aw_i;
      default: src_aw = data_aw_i;
    endcase
    case (burst_src_q)
      2'(SRC_CQE): begin
        src_w_valid = cqe_w_valid_i;
        src_w = cqe_w_i;
      end
      2'(SRC_MSIX): begin
        src_w_valid = msix_w_valid_i;
        src_w = msix_w_i;
      end
      default: begin
        src_w_valid = data_w_valid_i;
        src_w = data_w_i;
      end
    endcase
  end

  // W beats of a burst follow its accepted AW
  assign w_port_valid = burst_q && !burst_drop_q && aw_done_q && src_w_valid;
  assign w_take = burst_q && src_w_valid && (burst_drop_q || (aw_done_q && host_rsp_i.w_ready));
  assign burst_end = w_take && src_w.last;

  assign data_w_ready_o = w_take && (burst_src_q == 2'(SRC_DATA));
  assign cqe_w_ready_o = w_take && (burst_src_q == 2'(SRC_CQE));
  assign msix_w_ready_o = w_take && (burst_src_q == 2'(SRC_MSIX));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_q <= 1'b0;
      burst_src_q <= '0;
      burst_drop_q <= 1'b0;
      aw_done_q <= 1'b0;
      aw_valid_q <= 1'b0;
      aw_shown_q <= 1'b0;
      aw_q <= '0;
    end else begin
      aw_shown_q <= aw_port_valid && !host_rsp_i.aw_ready;
      if (aw_fire) begin
        aw_valid_q <= 1'b0;
        aw_done_q  <= 1'b1;
      end
      if (aw_to_drop) begin
        aw_valid_q   <= 1'b0;
        burst_drop_q <= 1'b1;
      end

      if (pick) begin
        burst_q <= 1'b1;
        burst_src_q <= aw_gnt_idx;
        burst_drop_q <= pick_drop;
        aw_done_q <= 1'b0;
        if (!pick_drop) begin
          aw_valid_q <= 1'b1;
          aw_q <= src_aw;
          aw_q.id <= SX_ID_WRITE;
        end
      end

      if (burst_end) begin
        burst_q <= 1'b0;
      end
    end
  end

  // WRITE RESPONSES
  b_owner_t         b_owner_in;
  b_owner_t         b_owner;
  logic             b_owner_valid;
  logic             b_retire;
  logic             host_b_valid;
  sx_host_b_t       host_b;
  logic             host_b_ready;
  logic             unused_owner_ready;
  logic       [1:0] unused_host_b_count;

  assign b_room = (b_count < B_COUNT_W'(B_DEPTH));
  assign b_owner_in = '{source: burst_src_q, drop: burst_drop_q};

  sx_fifo #(
      .T    (b_owner_t),
      .DEPTH(B_DEPTH)
  ) u_b_owner (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (1'b0),
      .in_valid_i (burst_end),
      .in_ready_o (unused_owner_ready),
      .in_data_i  (b_owner_in),
      .out_valid_o(b_owner_valid),
      .out_ready_i(b_retire),
      .out_data_o (b_owner),
      .count_o    (b_count)
  );

  sx_fifo #(
      .T    (sx_host_b_t),
      .DEPTH(2)
  ) u_host_b (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (1'b0),
      .in_valid_i (host_rsp_i.b_valid),
      .in_ready_o (host_b_ready),
      .in_data_i  (host_rsp_i.b),
      .out_valid_o(host_b_valid),
      .out_ready_i(b_retire && !b_owner.drop),
      .out_data_o (host_b),
      .count_o    (unused_host_b_count)
  );

  assign b_retire = b_owner_valid && (b_owner.drop || host_b_valid);
  assign cqe_b_valid_o = b_retire && (b_owner.source == 2'(SRC_CQE));
  assign msix_b_valid_o = b_retire && (b_owner.source == 2'(SRC_MSIX));
  assign data_b_valid_o = b_retire && (b_owner.source == 2'(SRC_DATA));
  assign cqe_b_resp_o = b_owner.drop ? 2'b00 : host_b.resp;
  assign msix_b_resp_o = b_owner.drop ? 2'b00 : host_b.resp;
  assign data_b_error_o = !b_owner.drop && host_b.resp[1];
  assign data_b_drop_o = b_owner.drop;

  // HOST PORT
  always_comb begin
    host_req_o = '0;
    host_req_o.ar = ar_q;
    host_req_o.ar_valid = ar_port_valid;
    host_req_o.r_ready = 1'b1;
    host_req_o.aw = aw_q;
    host_req_o.aw_valid = aw_port_valid;
    host_req_o.w = src_w;
    host_req_o.w_valid = w_port_valid;
    host_req_o.b_ready = host_b_ready;
  end

  assign idle_o = !ar_valid_q && !drop_valid_q && !aw_valid_q && !burst_q &&
      !b_owner_valid && !host_b_valid;

  logic unused_fields;
  assign unused_fields = ^{host_b.id, unused_owner_ready, unused_host_b_count, pcie_i};

`ifndef SYNTHESIS
  // ASSERTIONS
  function automatic logic [12:0] burst_bytes(logic [7:0] len, logic [2:0] size);
    return 13'((32'(len) + 1) << size);
  endfunction

  function automatic logic [12:0] burst_end_offset(logic [11:0] offset, logic [7:0] len,
                                                   logic [2:0] size);
    return {1'b0, offset & ~12'((1 << size) - 1)} + burst_bytes(len, size);
  endfunction

  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_req_o.ar_valid && !host_rsp_i.ar_ready |=> host_req_o.ar_valid && $stable(
      host_req_o.ar
  ));

  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_req_o.aw_valid && !host_rsp_i.aw_ready |=> host_req_o.aw_valid && $stable(
      host_req_o.aw
  ));

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_req_o.w_valid && !host_rsp_i.w_ready |=> host_req_o.w_valid && $stable(
      host_req_o.w
  ));

  a_no_read_without_bme :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_req_o.ar_valid && !$past(host_req_o.ar_valid && !host_rsp_i.ar_ready) |-> bme);

  a_drop_not_shown :
  assert property (@(posedge clk) disable iff (!rst_n) drop_valid_q |-> !host_req_o.ar_valid);

  a_rready_high :
  assert property (@(posedge clk) disable iff (!rst_n) host_req_o.r_ready);

  logic [12:0] ar_end;
  logic [12:0] aw_end;
  logic [12:0] ar_bytes;
  logic [12:0] aw_bytes;

  assign ar_bytes = burst_bytes(host_req_o.ar.len, host_req_o.ar.size);
  assign aw_bytes = burst_bytes(host_req_o.aw.len, host_req_o.aw.size);
  assign ar_end = burst_end_offset(host_req_o.ar.addr[11:0], host_req_o.ar.len, host_req_o.ar.size);
  assign aw_end = burst_end_offset(host_req_o.aw.addr[11:0], host_req_o.aw.len, host_req_o.aw.size);

  a_ar_in_page :
  assert property (@(posedge clk) disable iff (!rst_n) host_req_o.ar_valid |-> ar_end <= 13'd4096);

  a_aw_in_page :
  assert property (@(posedge clk) disable iff (!rst_n) host_req_o.aw_valid |-> aw_end <= 13'd4096);

  a_ar_within_mrrs :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_req_o.ar_valid |-> 32'(ar_bytes) <= sx_pcie_size(
      pcie_i.mrrs
  ));

  a_aw_within_mps :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_req_o.aw_valid |-> 32'(aw_bytes) <= sx_pcie_size(
      pcie_i.mps
  ));

  a_aw_single_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_req_o.aw_valid |-> host_req_o.aw.id == SX_ID_WRITE);

  a_bus_size :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_req_o.aw_valid |-> (32'(1) << host_req_o.aw.size) <= BUS_BYTES);

  // W beats on the bus belong to a burst whose AW was accepted
  logic [7:0] aw_accepted_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_accepted_q <= '0;
    end else begin
      aw_accepted_q <= aw_accepted_q + 8'(aw_fire) -
          8'(host_req_o.w_valid && host_rsp_i.w_ready && host_req_o.w.last);
    end
  end

  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) host_req_o.w_valid |-> aw_accepted_q != '0);

  a_b_expected :
  assert property (@(posedge clk) disable iff (!rst_n) host_b_valid |-> b_owner_valid);
`endif

endmodule
