// BAR0 AXI4 slave that splits bursts into one register beat per cycle.
module sx_regs_bar
  import sx_pkg::*;
#(
    parameter type bar_req_t = sx_bar_req_t,
    parameter type bar_rsp_t = sx_bar_rsp_t
) (
    input logic clk,
    input logic rst_n,

    input  bar_req_t bar_req_i,
    output bar_rsp_t bar_rsp_o,

    // write beats, one cycle after the W handshake
    input  logic                     wr_hold_i,
    output logic [      SX_FN_W-1:0] wr_next_fn_o,     // beat that W takes this cycle
    output logic [             12:4] wr_next_entry_o,  // its MSI-X table entry
    output logic                     wr_valid_o,
    output logic [      SX_FN_W-1:0] wr_fn_o,
    output logic [SX_BAR_ADDR_W-1:3] wr_addr_o,
    output logic [             63:0] wr_data_o,
    output logic [              7:0] wr_strb_o,

    // read beats, data two cycles after rd_valid_o
    input  logic                     rd_hold_i,
    output logic                     rd_valid_o,
    output logic [      SX_FN_W-1:0] rd_fn_o,
    output logic [SX_BAR_ADDR_W-1:3] rd_addr_o,
    input  logic [             63:0] rd_data_i
);

  localparam int unsigned ADDR_W = SX_BAR_ADDR_W;
  localparam int unsigned ID_W = SX_BAR_ID_W;
  localparam int unsigned B_DEPTH = 4;
  localparam int unsigned R_DEPTH = 4;  // beats queued or in flight
  localparam int unsigned READ_LATENCY = 2;
  localparam int unsigned B_COUNT_W = $clog2(B_DEPTH + 1);

  // The R queue RAM is grown to 16 entries, 1,168 bits, so the RAM wrapper
  // places a macro. Only R_DEPTH of them are ever used.
  localparam int unsigned R_QUEUE_DEPTH = 16;
  localparam int unsigned R_COUNT_W = $clog2(R_QUEUE_DEPTH + 1);
  localparam int unsigned R_PTR_W = $clog2(R_QUEUE_DEPTH);

  localparam logic [1:0] BURST_FIXED = 2'b00;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [2:0] SIZE_MAX = 3'd3;  // 8 bytes

  typedef struct packed {
    logic [ID_W-1:0] id;
    logic [63:0]     data;
    logic            last;
  } r_entry_t;

  // Next beat address. WRAP bursts advance like INCR.
  function automatic logic [ADDR_W-1:0] next_addr(input logic [ADDR_W-1:0] addr,
                                                  input logic [2:0] size, input logic [1:0] burst);
    logic [ADDR_W-1:0] step;
    step = ADDR_W'(1) << size;
    if (burst == BURST_FIXED) begin
      return addr;
    end
    return (addr & ~(step - 1'b1)) + step;
  endfunction

  function automatic logic [2:0] clip_size(input logic [2:0] size);
    return (size > SIZE_MAX) ? SIZE_MAX : size;
  endfunction

  // WRITE BURST
  logic                 aw_active_q;
  logic [   ADDR_W-1:0] aw_addr_q;
  logic [  SX_FN_W-1:0] aw_fn_q;
  logic [     ID_W-1:0] aw_id_q;
  logic [          2:0] aw_size_q;
  logic [          1:0] aw_burst_q;
  logic [          7:0] aw_left_q;

  logic                 aw_ready;
  logic                 w_ready;
  logic                 aw_handshake;
  logic                 w_handshake;
  logic                 w_last_beat;

  logic                 b_push_ready;
  logic                 b_valid;
  logic [     ID_W-1:0] b_id;
  logic [B_COUNT_W-1:0] b_count;

  logic                 w1_valid_q;
  logic                 w1_last_q;
  logic [     ID_W-1:0] w1_id_q;
  logic [  SX_FN_W-1:0] w1_fn_q;
  logic [   ADDR_W-1:3] w1_addr_q;
  logic [         63:0] w1_data_q;
  logic [          7:0] w1_strb_q;

  // Room counts the burst end already in the beat register. A hold from
  // sx_arb stops beats while an SQE fetch waits for a cycle without doorbells.
  assign w_last_beat = (aw_left_q == '0);
  assign w_ready = aw_active_q && !wr_hold_i && ((32'(b_count) + 32'(w1_last_q)) < B_DEPTH);
  assign w_handshake = bar_req_i.w_valid && w_ready;
  assign aw_ready = !aw_active_q || (w_handshake && w_last_beat);
  assign aw_handshake = bar_req_i.aw_valid && aw_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_active_q <= 1'b0;
      aw_left_q   <= '0;
    end else if (aw_handshake) begin
      aw_active_q <= 1'b1;
      aw_left_q   <= bar_req_i.aw.len;
    end else if (w_handshake) begin
      aw_active_q <= !w_last_beat;
      aw_left_q   <= aw_left_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_handshake) begin
      aw_addr_q <= bar_req_i.aw.addr;
      aw_fn_q <= bar_req_i.aw.user;
      aw_id_q <= bar_req_i.aw.id;
      aw_size_q <= clip_size(bar_req_i.aw.size);
      aw_burst_q <= bar_req_i.aw.burst;
    end else if (w_handshake) begin
      aw_addr_q <= next_addr(aw_addr_q, aw_size_q, aw_burst_q);
    end
  end

  // WRITE BEAT REGISTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w1_valid_q <= 1'b0;
      w1_last_q  <= 1'b0;
    end else begin
      w1_valid_q <= w_handshake;
      w1_last_q  <= w_handshake && w_last_beat;
    end
  end

  always_ff @(posedge clk) begin
    if (w_handshake) begin
      w1_id_q   <= aw_id_q;
      w1_fn_q   <= aw_fn_q;
      w1_addr_q <= aw_addr_q[ADDR_W-1:3];
      w1_data_q <= bar_req_i.w.data;
      w1_strb_q <= bar_req_i.w.strb;
    end
  end

  assign wr_next_fn_o = aw_fn_q;
  assign wr_next_entry_o = aw_addr_q[12:4];
  assign wr_valid_o = w1_valid_q;
  assign wr_fn_o    = w1_fn_q;
  assign wr_addr_o  = w1_addr_q;
  assign wr_data_o  = w1_data_q;
  assign wr_strb_o  = w1_strb_q;

  // WRITE RESPONSES
  // B is queued in the cycle the last beat reaches the registers.
  sx_fifo #(
      .T    (logic [ID_W-1:0]),
      .DEPTH(B_DEPTH)
  ) u_b_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (1'b0),
      .in_valid_i (w1_last_q),
      .in_ready_o (b_push_ready),
      .in_data_i  (w1_id_q),
      .out_valid_o(b_valid),
      .out_ready_i(bar_req_i.b_ready),
      .out_data_o (b_id),
      .count_o    (b_count)
  );

  // READ BURST
  logic                           ar_active_q;
  logic        [      ADDR_W-1:0] ar_addr_q;
  logic        [     SX_FN_W-1:0] ar_fn_q;
  logic        [        ID_W-1:0] ar_id_q;
  logic        [             2:0] ar_size_q;
  logic        [             1:0] ar_burst_q;
  logic        [             7:0] ar_left_q;

  logic                           ar_ready;
  logic                           ar_handshake;
  logic                           r_issue;
  logic                           r_last_beat;

  logic        [READ_LATENCY-1:0] rp_valid_q;
  logic        [READ_LATENCY-1:0] rp_last_q;
  logic        [        ID_W-1:0] rp_id_q      [READ_LATENCY];
  logic        [   R_COUNT_W-1:0] r_count;
  logic                           r_valid;
  r_entry_t                       r_beat;
  r_entry_t                       r_head;
  int unsigned                    r_in_flight;

  always_comb begin
    r_in_flight = 0;
    for (int stage = 0; stage < int'(READ_LATENCY); stage++) begin
      r_in_flight += 32'(rp_valid_q[stage]);
    end
  end

  // A beat is issued only when the response queue can take every beat in
  // flight, and not in a cycle the firmware side takes the admin queue RAM.
  assign r_last_beat = (ar_left_q == '0);
  assign r_issue = ar_active_q && !rd_hold_i && ((32'(r_count) + r_in_flight) < R_DEPTH);
  assign ar_ready = !ar_active_q || (r_issue && r_last_beat);
  assign ar_handshake = bar_req_i.ar_valid && ar_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_active_q <= 1'b0;
      ar_left_q   <= '0;
    end else if (ar_handshake) begin
      ar_active_q <= 1'b1;
      ar_left_q   <= bar_req_i.ar.len;
    end else if (r_issue) begin
      ar_active_q <= !r_last_beat;
      ar_left_q   <= ar_left_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_handshake) begin
      ar_addr_q <= bar_req_i.ar.addr;
      ar_fn_q <= bar_req_i.ar.user;
      ar_id_q <= bar_req_i.ar.id;
      ar_size_q <= clip_size(bar_req_i.ar.size);
      ar_burst_q <= bar_req_i.ar.burst;
    end else if (r_issue) begin
      ar_addr_q <= next_addr(ar_addr_q, ar_size_q, ar_burst_q);
    end
  end

  assign rd_valid_o = r_issue;
  assign rd_fn_o    = ar_fn_q;
  assign rd_addr_o  = ar_addr_q[ADDR_W-1:3];

  // READ PIPELINE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rp_valid_q <= '0;
      rp_last_q  <= '0;
    end else begin
      rp_valid_q <= {rp_valid_q[READ_LATENCY-2:0], r_issue};
      rp_last_q  <= {rp_last_q[READ_LATENCY-2:0], r_issue && r_last_beat};
    end
  end

  always_ff @(posedge clk) begin
    rp_id_q[0] <= ar_id_q;
    for (int stage = 1; stage < int'(READ_LATENCY); stage++) begin
      rp_id_q[stage] <= rp_id_q[stage-1];
    end
  end

  assign r_beat.id   = rp_id_q[READ_LATENCY-1];
  assign r_beat.data = rd_data_i;
  assign r_beat.last = rp_last_q[READ_LATENCY-1];

  // R QUEUE
  // One head register in front of the RAM. The RAM read word, which the
  // wrapper keeps until the next read, is the second stage, so a beat read
  // from the RAM reaches the head in the cycle after its read.
  logic                            r_head_valid_q;
  r_entry_t                        r_head_q;
  logic                            r_word_valid_q;
  logic     [       R_COUNT_W-1:0] r_stored_q;  // in the RAM, not yet read
  logic     [         R_PTR_W-1:0] r_write_ptr_q;
  logic     [         R_PTR_W-1:0] r_read_ptr_q;
  logic                            r_push;
  logic                            r_pop;
  logic                            r_head_free;
  logic                            r_take_word;
  logic                            r_bypass;
  logic                            r_read;
  logic     [$bits(r_entry_t)-1:0] r_ram_rdata;

  assign r_push = rp_valid_q[READ_LATENCY-1];
  assign r_pop = r_head_valid_q && bar_req_i.r_ready;
  assign r_head_free = !r_head_valid_q || r_pop;
  assign r_take_word = r_head_free && r_word_valid_q;
  assign r_bypass = r_push && r_head_free && !r_word_valid_q && (r_stored_q == '0);
  assign r_read = (r_stored_q != '0) && (!r_word_valid_q || r_take_word);
  assign r_count = R_COUNT_W'(r_head_valid_q) + R_COUNT_W'(r_word_valid_q) + r_stored_q;
  assign r_valid = r_head_valid_q;
  assign r_head = r_head_q;

  sx_ram_1r1w #(
      .WIDTH($bits(r_entry_t)),
      .DEPTH(R_QUEUE_DEPTH)
  ) u_r_ram (
      .clk    (clk),
      .we_i   (r_push && !r_bypass),
      .waddr_i(r_write_ptr_q),
      .wdata_i(r_beat),
      .wmask_i('1),
      .re_i   (r_read),
      .raddr_i(r_read_ptr_q),
      .rdata_o(r_ram_rdata)
  );

  always_ff @(posedge clk) begin
    if (r_take_word) begin
      r_head_q <= r_entry_t'(r_ram_rdata);
    end else if (r_bypass) begin
      r_head_q <= r_beat;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_head_valid_q <= 1'b0;
      r_word_valid_q <= 1'b0;
      r_stored_q     <= '0;
      r_write_ptr_q  <= '0;
      r_read_ptr_q   <= '0;
    end else begin
      r_head_valid_q <= (r_head_valid_q && !r_pop) || r_take_word || r_bypass;
      r_word_valid_q <= r_read || (r_word_valid_q && !r_take_word);
      r_stored_q <= r_stored_q + R_COUNT_W'(r_push && !r_bypass) - R_COUNT_W'(r_read);
      if (r_push && !r_bypass) begin
        r_write_ptr_q <= r_write_ptr_q + 1'b1;
      end
      if (r_read) begin
        r_read_ptr_q <= r_read_ptr_q + 1'b1;
      end
    end
  end

  // RESPONSE CHANNELS
  always_comb begin
    bar_rsp_o = '0;
    bar_rsp_o.aw_ready = aw_ready;
    bar_rsp_o.w_ready = w_ready;
    bar_rsp_o.b_valid = b_valid;
    bar_rsp_o.b.id = b_id;
    bar_rsp_o.b.resp = RESP_OKAY;
    bar_rsp_o.ar_ready = ar_ready;
    bar_rsp_o.r_valid = r_valid;
    bar_rsp_o.r.id = r_head.id;
    bar_rsp_o.r.data = r_head.data;
    bar_rsp_o.r.resp = RESP_OKAY;
    bar_rsp_o.r.last = r_head.last;
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      bar_req_i.aw_valid && !aw_ready |=> bar_req_i.aw_valid && $stable(
      bar_req_i.aw
  ));

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      bar_req_i.w_valid && !w_ready |=> bar_req_i.w_valid && $stable(
      bar_req_i.w
  ));

  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      bar_req_i.ar_valid && !ar_ready |=> bar_req_i.ar_valid && $stable(
      bar_req_i.ar
  ));

  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      b_valid && !bar_req_i.b_ready |=> b_valid && $stable(
      b_id
  ));

  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_valid && !bar_req_i.r_ready |=> r_valid && $stable(
      r_head
  ));

  a_wlast_matches_len :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_handshake |-> bar_req_i.w.last == w_last_beat);

  a_b_room :
  assert property (@(posedge clk) disable iff (!rst_n) w1_last_q |-> b_push_ready);

  a_r_room :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(r_count) <= R_DEPTH);
`endif

endmodule
