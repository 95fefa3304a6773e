// MSI-X fire decision per posted CQE and the message writes to the host.
module sx_irq
  import sx_pkg::*;
#(
    parameter sx_cfg_t CFG = SX_CFG
) (
    input logic clk,
    input logic rst_n,

    input sx_ctl_t    ctl_i,
    input sx_fw_cfg_t fw_cfg_i,

    input logic           posted_valid_i,
    input sx_cqe_posted_t posted_i,

    output logic                                fire_valid_o,
    output logic [$clog2(CFG.msix_vectors)-1:0] fire_vector_o,

    input  logic         msg_valid_i,
    output logic         msg_ready_o,
    input  sx_msix_msg_t msg_i,

    // host write source
    output logic              aw_valid_o,
    input  logic              aw_ready_i,
    output sx_host_ax_t       aw_o,
    output logic              w_valid_o,
    input  logic              w_ready_i,
    output sx_host_w_t        w_o,
    input  logic              b_valid_i,
    input  logic        [1:0] b_resp_i,

    output logic      ev_valid_o,
    output sx_event_t ev_o,

    output logic idle_o
);

  localparam int unsigned VecW = $clog2(CFG.msix_vectors);
  localparam int unsigned DataW = CFG.axi_data_width;
  localparam int unsigned StrbW = DataW / 8;
  localparam int unsigned LaneW = $clog2(StrbW);
  localparam int unsigned MaxOutstanding = 8;
  localparam int unsigned OutW = $clog2(MaxOutstanding + 1);

  localparam logic [2:0] Size4Bytes = 3'd2;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [1:0] RespOkay = 2'b00;

  // FIRE
  // Every posted CQE with IEN fires its vector at once. Coalescing by count
  // and time is not built yet, so CFG_COAL has no effect.
  logic            fire_valid_q;
  logic [VecW-1:0] fire_vector_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fire_valid_q <= 1'b0;
    end else begin
      fire_valid_q <= posted_valid_i && posted_i.ien && !ctl_i.drain;
    end
  end

  always_ff @(posedge clk) begin
    if (posted_valid_i) begin
      fire_vector_q <= VecW'(posted_i.vector);
    end
  end

  assign fire_valid_o  = fire_valid_q;
  assign fire_vector_o = fire_vector_q;

  // MESSAGE HOLD
  // A message that arrives during a drain is taken and dropped. One already
  // offered to the mux finishes, because a valid is never withdrawn.
  logic            aw_pending_q;
  logic            w_pending_q;
  logic [    63:0] msg_addr_q;
  logic [    31:0] msg_data_q;
  logic [OutW-1:0] outstanding_q;
  logic            aw_room;
  logic            aw_handshake;
  logic            w_handshake;
  logic            load;

  assign aw_room = (32'(outstanding_q) < MaxOutstanding);
  assign aw_valid_o = aw_pending_q && aw_room;
  assign w_valid_o = w_pending_q;
  assign aw_handshake = aw_valid_o && aw_ready_i;
  assign w_handshake = w_valid_o && w_ready_i;

  assign msg_ready_o = (!aw_pending_q || aw_handshake) && (!w_pending_q || w_handshake);
  assign load = msg_valid_i && msg_ready_o && !ctl_i.drain;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_pending_q <= 1'b0;
      w_pending_q  <= 1'b0;
    end else begin
      if (load) begin
        aw_pending_q <= 1'b1;
      end else if (aw_handshake) begin
        aw_pending_q <= 1'b0;
      end

      if (load) begin
        w_pending_q <= 1'b1;
      end else if (w_handshake) begin
        w_pending_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      msg_addr_q <= msg_i.addr;
      msg_data_q <= msg_i.data;
    end
  end

  // HOST WRITE
  logic [LaneW-1:0] lane;

  assign lane = {msg_addr_q[LaneW-1:2], 2'b00};

  always_comb begin
    aw_o = '0;
    aw_o.id = SX_ID_WRITE;
    aw_o.addr = {msg_addr_q[63:2], 2'b00};
    aw_o.len = '0;
    aw_o.size = Size4Bytes;
    aw_o.burst = BurstIncr;

    w_o = '0;
    w_o.data = DataW'(msg_data_q) << (8 * lane);
    w_o.strb = StrbW'(4'hF) << lane;
    w_o.last = 1'b1;
  end

  // WRITE RESPONSES
  logic      ev_valid_q;
  sx_event_t ev_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
      ev_valid_q <= 1'b0;
    end else begin
      outstanding_q <= outstanding_q + OutW'(aw_handshake) - OutW'(b_valid_i);
      ev_valid_q <= b_valid_i && (b_resp_i != RespOkay);
    end
  end

  always_ff @(posedge clk) begin
    if (b_valid_i) begin
      ev_q.code <= SX_EV_MSIX_WRITE;
      ev_q.detail <= 1'b0;
      ev_q.qid  <= '0;
      ev_q.info <= {14'b0, b_resp_i};
    end
  end

  assign ev_valid_o = ev_valid_q;
  assign ev_o = ev_q;

  assign idle_o = !fire_valid_q && !aw_pending_q && !w_pending_q && (outstanding_q == '0);

  // The coalescing fields and the CQ number are read once coalescing is built.
  logic unused_inputs;
  assign unused_inputs = ^{fw_cfg_i, posted_i.cqid, ctl_i.start, ctl_i.fetch, ctl_i.flush, ctl_i.flr, ctl_i.run, ctl_i.clear,
      msg_addr_q[1:0]};

`ifndef SYNTHESIS
  // ASSERTIONS
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_valid_o && !aw_ready_i |=> aw_valid_o && $stable(
      aw_o
  ));

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_valid_o && !w_ready_i |=> w_valid_o && $stable(
      w_o
  ));

  a_b_expected :
  assert property (@(posedge clk) disable iff (!rst_n) b_valid_i |-> outstanding_q != '0);

  a_msg_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      msg_valid_i && !msg_ready_o |=> msg_valid_i && $stable(
      msg_i
  ));

  // W handshakes trail or lead AW handshakes by at most one burst.
  int aw_count_q;
  int w_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_count_q <= 0;
      w_count_q  <= 0;
    end else begin
      aw_count_q <= aw_count_q + int'(aw_handshake);
      w_count_q  <= w_count_q + int'(w_handshake);
    end
  end

  a_one_w_per_aw :
  assert property (@(posedge clk) disable iff (!rst_n)
      (aw_count_q - w_count_q <= 1) && (w_count_q - aw_count_q <= 1));
`endif

endmodule
