// Admin entry buffers, queue creation and the firmware mailbox.
module sx_adm
  import sx_pkg::*;
#(
    parameter sx_cfg_t CFG = SX_CFG
) (
    input logic clk,
    input logic rst_n,
    input sx_ctl_t ctl_i,

    // admin beats from sx_cmd
    input logic sqe_valid_i,
    input sx_sqe_beat_t sqe_i,

    // queue set-up
    output logic sq_cfg_valid_o,
    output sx_qcfg_t sq_cfg_o,
    output logic cq_cfg_valid_o,
    output sx_qcfg_t cq_cfg_o,

    // admin completions to sx_cpl
    output logic done_valid_o,
    input logic done_ready_i,
    output sx_slot_done_t done_o,

    output logic mbx_room_free_o,

    // firmware mailbox
    output logic [1:0] mbx_count_o,
    output logic [SX_SLOT_W-1:0] mbx_slot_o,
    input logic [3:0] mbx_rd_index_i,
    output logic [31:0] mbx_rd_data_o,
    input logic mbx_pop_i,
    input logic mbx_answer_valid_i,
    output logic mbx_answer_ready_o,
    input sx_mbx_answer_t mbx_answer_i,

    // parked commands and their admin CQ entries
    input  logic                 park_valid_i,
    input  logic [SX_SLOT_W-1:0] park_slot_i,
    output logic                 park_return_o,
    output logic                 park_take_valid_o,
    input  logic                 park_take_ready_i,

    output logic idle_o
);

  localparam int unsigned Buffers = 2;
  localparam int unsigned Dwords = 16;
  localparam int unsigned BeatDwords = CFG.axi_data_width / 32;
  localparam int unsigned Beats = 512 / CFG.axi_data_width;
  localparam logic [SX_SQE_BEAT_W-1:0] LastBeat = SX_SQE_BEAT_W'(Beats - 1);
  localparam int unsigned Queues = CFG.io_queues + 1;
  localparam int unsigned Slots = CFG.slots;

  typedef logic [0:0] buffer_t;

  typedef enum logic [1:0] {
    BUF_FREE,
    BUF_FILL,
    BUF_MAILBOX,
    BUF_CREATE
  } buffer_state_e;

  typedef struct packed {
    logic [SX_SLOT_W-1:0] slot;
    buffer_t              buffer;
    logic                 sq;      // 0: create CQ
    logic [15:0]          qid;
    logic [15:0]          qsize;
    logic [31:0]          cdw11;
    logic [63:0]          prp1;
  } create_t;

  // ENTRY BUFFERS
  buffer_state_e state_q[Buffers];
  logic [SX_TAG_W-1:0] tag_q[Buffers];
  logic [SX_SLOT_W-1:0] slot_q[Buffers];
  logic [Buffers-1:0] error_q;
  logic [31:0] data_q[Buffers][Dwords];

  // BEAT TO BUFFER
  // Beat 0 takes a free buffer, and later beats find the buffer filling for
  // their tag.
  logic free_found;
  buffer_t free_buffer;
  logic match_found;
  buffer_t match_buffer;
  buffer_t target;
  logic first_beat;
  logic last_beat;
  logic entry_error;
  logic is_create;
  logic [SX_SLOT_W-1:0] entry_slot;

  always_comb begin
    free_found   = 1'b0;
    free_buffer  = '0;
    match_found  = 1'b0;
    match_buffer = '0;
    for (int b = Buffers - 1; b >= 0; b--) begin
      if (state_q[b] == BUF_FREE) begin
        free_found  = 1'b1;
        free_buffer = buffer_t'(b);
      end
      if (state_q[b] == BUF_FILL && tag_q[b] == sqe_i.tag) begin
        match_found  = 1'b1;
        match_buffer = buffer_t'(b);
      end
    end
  end

  assign first_beat = sqe_i.beat == '0;
  assign last_beat = sqe_valid_i && sqe_i.beat == LastBeat;
  assign target = first_beat ? free_buffer : match_buffer;
  assign entry_error = sqe_i.error || error_q[target];
  assign entry_slot = first_beat ? sqe_i.slot : slot_q[target];
  assign is_create = data_q[target][0][7:0] == SX_ADM_CREATE_CQ ||
      data_q[target][0][7:0] == SX_ADM_CREATE_SQ;

  always_ff @(posedge clk) begin
    if (sqe_valid_i) begin
      for (int d = 0; d < int'(BeatDwords); d++) begin
        data_q[target][32'(sqe_i.beat)*BeatDwords+d] <= sqe_i.data[d*32+:32];
      end
    end
  end

  // MAILBOX AND CREATE QUEUES
  // Both keep buffer numbers in the order their entries completed.
  logic mailbox_push;
  logic mailbox_in_ready;
  logic mailbox_out_valid;
  buffer_t mailbox_head;
  logic create_push;
  logic create_in_ready;
  logic create_out_valid;
  logic create_pop;
  buffer_t create_head;
  logic [1:0] create_count;

  assign mailbox_push = last_beat && !entry_error && !is_create;
  assign create_push  = last_beat && !entry_error && is_create;

  sx_fifo #(
      .T    (buffer_t),
      .DEPTH(Buffers)
  ) u_mailbox (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (ctl_i.clear),
      .in_valid_i (mailbox_push),
      .in_ready_o (mailbox_in_ready),
      .in_data_i  (target),
      .out_valid_o(mailbox_out_valid),
      .out_ready_i(mbx_pop_i),
      .out_data_o (mailbox_head),
      .count_o    (mbx_count_o)
  );

  sx_fifo #(
      .T    (buffer_t),
      .DEPTH(Buffers)
  ) u_create (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (ctl_i.clear),
      .in_valid_i (create_push),
      .in_ready_o (create_in_ready),
      .in_data_i  (target),
      .out_valid_o(create_out_valid),
      .out_ready_i(create_pop),
      .out_data_o (create_head),
      .count_o    (create_count)
  );

  assign mbx_slot_o = slot_q[mailbox_head];
  assign mbx_rd_data_o = data_q[mailbox_head][mbx_rd_index_i];

  // CREATE STAGE 1: FIELDS
  logic fields_valid_q;
  create_t fields_q;
  logic check_fire;

  assign create_pop = create_out_valid && (!fields_valid_q || check_fire);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fields_valid_q <= 1'b0;
    end else if (ctl_i.clear) begin
      fields_valid_q <= 1'b0;
    end else if (create_pop) begin
      fields_valid_q <= 1'b1;
    end else if (check_fire) begin
      fields_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (create_pop) begin
      fields_q.slot <= slot_q[create_head];
      fields_q.buffer <= create_head;
      fields_q.sq <= data_q[create_head][0][7:0] == SX_ADM_CREATE_SQ;
      fields_q.qid <= data_q[create_head][10][15:0];
      fields_q.qsize <= data_q[create_head][10][31:16];
      fields_q.cdw11 <= data_q[create_head][11];
      fields_q.prp1 <= {data_q[create_head][7], data_q[create_head][6]};
    end
  end

  // CREATE STAGE 2: CHECKS
  logic [Queues-1:0] sq_created_q;
  logic [Queues-1:0] cq_created_q;
  logic [15:0] cqid;
  logic [15:0] vector;
  logic qid_in_range;
  logic cqid_in_range;
  logic qid_bad;
  logic cqid_bad;
  logic size_bad;
  logic base_bad;
  logic vector_bad;
  sx_status_t check_status;
  logic check_ok;
  sx_qcfg_t check_cfg;
  sx_slot_done_t create_done;

  assign cqid = fields_q.cdw11[31:16];
  assign vector = fields_q.cdw11[31:16];
  assign qid_in_range = fields_q.qid != '0 && 32'(fields_q.qid) <= CFG.io_queues;
  assign cqid_in_range = cqid != '0 && 32'(cqid) <= CFG.io_queues;
  assign qid_bad = !qid_in_range ||
      (fields_q.sq ? sq_created_q[SX_QID_W'(fields_q.qid)] : cq_created_q[SX_QID_W'(fields_q.qid)]);
  assign cqid_bad = fields_q.sq && (!cqid_in_range || !cq_created_q[SX_QID_W'(cqid)]);
  assign size_bad = fields_q.qsize == '0 || 32'(fields_q.qsize) > CFG.queue_entries - 1;
  assign base_bad = fields_q.prp1[11:0] != '0 || fields_q.prp1[63:SX_HADDR_W] != '0;
  assign vector_bad = !fields_q.sq && 32'(vector) >= CFG.msix_vectors;

  always_comb begin
    check_ok = 1'b0;
    if (qid_bad) begin
      check_status = sx_status(SX_SCT_CMD_SPECIFIC, SX_SC_INVALID_QID, 1'b1);
    end else if (cqid_bad) begin
      check_status = sx_status(SX_SCT_CMD_SPECIFIC, SX_SC_CQ_INVALID, 1'b1);
    end else if (size_bad) begin
      check_status = sx_status(SX_SCT_CMD_SPECIFIC, SX_SC_INVALID_QSIZE, 1'b1);
    end else if (!fields_q.cdw11[0] || base_bad) begin
      check_status = sx_status(SX_SCT_GENERIC, SX_SC_INVALID_FIELD, 1'b1);
    end else if (vector_bad) begin
      check_status = sx_status(SX_SCT_CMD_SPECIFIC, SX_SC_INVALID_VECTOR, 1'b1);
    end else begin
      check_status = sx_status(SX_SCT_GENERIC, SX_SC_SUCCESS, 1'b0);
      check_ok = 1'b1;
    end

    check_cfg = '0;
    check_cfg.qid = SX_QID_W'(fields_q.qid);
    check_cfg.create = 1'b1;
    check_cfg.base = fields_q.prp1[SX_HADDR_W-1:12];
    check_cfg.size = SX_QIDX_W'(fields_q.qsize);
    if (fields_q.sq) begin
      check_cfg.cqid = SX_QID_W'(cqid);
      check_cfg.prio = fields_q.cdw11[2:1];
    end else begin
      check_cfg.vector = SX_VEC_W'(vector);
      check_cfg.ien = fields_q.cdw11[1];
    end
  end

  assign create_done = '{slot: fields_q.slot, status: check_status, dw0: 32'h0};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_created_q   <= '0;
      cq_created_q   <= '0;
      sq_cfg_valid_o <= 1'b0;
      cq_cfg_valid_o <= 1'b0;
    end else if (ctl_i.clear) begin
      sq_created_q   <= '0;
      cq_created_q   <= '0;
      sq_cfg_valid_o <= 1'b0;
      cq_cfg_valid_o <= 1'b0;
    end else begin
      sq_cfg_valid_o <= check_fire && check_ok && fields_q.sq;
      cq_cfg_valid_o <= check_fire && check_ok && !fields_q.sq;
      if (check_fire && check_ok) begin
        if (fields_q.sq) begin
          sq_created_q[SX_QID_W'(fields_q.qid)] <= 1'b1;
        end else begin
          cq_created_q[SX_QID_W'(fields_q.qid)] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (check_fire && check_ok) begin
      sq_cfg_o <= check_cfg;
      cq_cfg_o <= check_cfg;
    end
  end

  // COMPLETIONS
  // A parked answer that has its admin CQ entry back goes to the completion
  // FIFO first, then a create result, then a firmware answer.
  localparam int unsigned ParkLimit = 4;
  localparam int unsigned ParkCountW = $clog2(ParkLimit + 1);

  typedef struct packed {
    sx_slot_done_t done;
    logic          parked;
  } done_entry_t;

  logic done_in_ready;
  logic answer_push;
  logic answer_parked;
  sx_slot_done_t answer_done;
  done_entry_t done_in;
  done_entry_t done_out;
  logic [1:0] done_count;

  logic side_push;
  logic side_in_ready;
  logic side_valid;
  logic side_pop;
  sx_slot_done_t side_head;
  logic [ParkCountW-1:0] side_count;
  logic head_taken_q;  // side queue head holds its admin CQ entry

  assign answer_done = '{
          slot: mbx_answer_i.slot,
          status: mbx_answer_i.status,
          dw0: mbx_answer_i.dw0
      };

  assign side_pop = side_valid && head_taken_q && done_in_ready;
  assign check_fire = fields_valid_q && done_in_ready && !side_pop;

  // A parked answer never waits for the completion FIFO or for credit, so an
  // answer behind it is never held up by the admin CQ being full.
  assign mbx_answer_ready_o = answer_parked ? side_in_ready :
      done_in_ready && !fields_valid_q && !side_pop;
  assign answer_push = mbx_answer_valid_i && mbx_answer_ready_o;
  assign side_push = answer_push && answer_parked;

  always_comb begin
    if (side_pop) begin
      done_in = '{done: side_head, parked: 1'b1};
    end else if (fields_valid_q) begin
      done_in = '{done: create_done, parked: 1'b0};
    end else begin
      done_in = '{done: answer_done, parked: 1'b0};
    end
  end

  sx_fifo #(
      .T    (done_entry_t),
      .DEPTH(2)
  ) u_done (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (1'b0),
      .in_valid_i (side_pop || check_fire || (answer_push && !answer_parked)),
      .in_ready_o (done_in_ready),
      .in_data_i  (done_in),
      .out_valid_o(done_valid_o),
      .out_ready_i(done_ready_i),
      .out_data_o (done_out),
      .count_o    (done_count)
  );

  assign done_o = done_out.done;

  // PARKED ANSWER QUEUE
  // Answers of parked slots wait here for their admin CQ entry. It has a
  // place for every parked slot, so it is never full when one arrives.
  sx_fifo #(
      .T    (sx_slot_done_t),
      .DEPTH(ParkLimit)
  ) u_parked (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (ctl_i.clear),
      .in_valid_i (side_push),
      .in_ready_o (side_in_ready),
      .in_data_i  (answer_done),
      .out_valid_o(side_valid),
      .out_ready_i(side_pop),
      .out_data_o (side_head),
      .count_o    (side_count)
  );

  // PARKED SLOTS
  // A slot is held by firmware from its mailbox push until its answer is
  // taken. Parking a held slot returns its admin CQ entry, and a second park
  // of the slot is ignored so that the entry is returned exactly once. A
  // parked slot counts against the limit until its completion leaves on done.
  logic [Slots-1:0] held_q;
  logic [Slots-1:0] parked_q;
  logic [ParkCountW-1:0] parked_count_q;
  logic parked_done;
  logic park_room;
  logic park_accept;
  logic take_fire;

  assign answer_parked = parked_q[mbx_answer_i.slot];
  assign parked_done = done_valid_o && done_ready_i && done_out.parked;
  assign park_room = parked_count_q != ParkCountW'(ParkLimit) || parked_done;
  assign park_accept = park_valid_i && held_q[park_slot_i] && !parked_q[park_slot_i] &&
      !(answer_push && mbx_answer_i.slot == park_slot_i) && park_room;

  // Take requests come from flops only
  assign park_take_valid_o = side_valid && !head_taken_q;
  assign take_fire = park_take_valid_o && park_take_ready_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
      parked_q <= '0;
      parked_count_q <= '0;
      head_taken_q <= 1'b0;
      park_return_o <= 1'b0;
    end else if (ctl_i.clear) begin
      held_q <= '0;
      parked_q <= '0;
      parked_count_q <= '0;
      head_taken_q <= 1'b0;
      park_return_o <= 1'b0;
    end else begin
      park_return_o  <= park_accept;
      parked_count_q <= parked_count_q + ParkCountW'(park_accept) - ParkCountW'(parked_done);

      if (mailbox_push) begin
        held_q[entry_slot] <= 1'b1;
      end

      if (park_accept) begin
        parked_q[park_slot_i] <= 1'b1;
      end

      if (answer_push) begin
        held_q[mbx_answer_i.slot]   <= 1'b0;
        parked_q[mbx_answer_i.slot] <= 1'b0;
      end

      if (take_fire) begin
        head_taken_q <= 1'b1;
      end else if (side_pop) begin
        head_taken_q <= 1'b0;
      end
    end
  end

  // BUFFER STATE
  // Each buffer leaves through exactly one of a failed fetch, a mailbox pop or
  // a handled create, and these act on buffers in different states.
  logic discard;
  logic [1:0] frees;

  assign discard = last_beat && entry_error;
  assign frees   = 2'(discard) + 2'(mbx_pop_i) + 2'(check_fire);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < int'(Buffers); b++) begin
        state_q[b] <= BUF_FREE;
      end
      error_q <= '0;
    end else if (ctl_i.clear) begin
      for (int b = 0; b < int'(Buffers); b++) begin
        state_q[b] <= BUF_FREE;
      end
      error_q <= '0;
    end else begin
      if (mbx_pop_i) begin
        state_q[mailbox_head] <= BUF_FREE;
      end
      if (check_fire) begin
        state_q[fields_q.buffer] <= BUF_FREE;
      end
      if (sqe_valid_i) begin
        if (last_beat) begin
          state_q[target] <= entry_error ? BUF_FREE : (is_create ? BUF_CREATE : BUF_MAILBOX);
          error_q[target] <= 1'b0;
        end else begin
          state_q[target] <= BUF_FILL;
          error_q[target] <= entry_error;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sqe_valid_i && first_beat) begin
      tag_q[target]  <= sqe_i.tag;
      slot_q[target] <= sqe_i.slot;
    end
  end

  // MAILBOX ROOM
  // Up to three buffers can be freed in one cycle, and sx_arb takes one
  // return per cycle, so the rest are owed.
  logic [1:0] owed_q;
  logic [2:0] owed_total;

  assign owed_total = 3'(owed_q) + 3'(frees);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= '0;
      mbx_room_free_o <= 1'b0;
    end else if (ctl_i.clear) begin
      owed_q <= '0;
      mbx_room_free_o <= 1'b0;
    end else begin
      mbx_room_free_o <= owed_total != '0;
      owed_q <= 2'((owed_total != '0) ? owed_total - 3'd1 : owed_total);
    end
  end

  // IDLE
  logic buffers_free;

  always_comb begin
    buffers_free = 1'b1;
    for (int b = 0; b < int'(Buffers); b++) begin
      if (state_q[b] != BUF_FREE) begin
        buffers_free = 1'b0;
      end
    end
  end

  assign idle_o = buffers_free && !fields_valid_q && !done_valid_o && owed_q == '0 &&
      !mbx_room_free_o && !park_return_o;

  logic unused_signals;
  assign unused_signals = ^{ctl_i.start, ctl_i.fetch, ctl_i.flush, ctl_i.flr, ctl_i.run, ctl_i.drain, sqe_i.sqid, create_count,
                            done_count, side_count, fields_q.cdw11[15:3]};

`ifndef SYNTHESIS
  // ASSERTIONS
  logic [1:0] creates_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      creates_open_q <= '0;
    end else if (ctl_i.clear) begin
      creates_open_q <= '0;
    end else begin
      creates_open_q <= creates_open_q + 2'(create_push) - 2'(check_fire);
    end
  end

  a_buffer_at_first_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      sqe_valid_i && sqe_i.beat == '0 |-> free_found);

  a_buffer_for_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      sqe_valid_i && sqe_i.beat != '0 |-> match_found);

  a_admin_queue :
  assert property (@(posedge clk) disable iff (!rst_n) sqe_valid_i |-> sqe_i.sqid == '0);

  a_create_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_fire |-> done_in_ready && done_in.done.slot == fields_q.slot);

  a_done_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {side_pop, check_fire, answer_push && !answer_parked}
  ));

  a_create_config :
  assert property (@(posedge clk) disable iff (!rst_n) sq_cfg_valid_o || cq_cfg_valid_o |-> $past(
      check_fire && check_ok
  ));

  a_creates_open :
  assert property (@(posedge clk) disable iff (!rst_n) creates_open_q <= 2'd2);

  a_pop_with_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbx_pop_i |-> mbx_count_o != '0 && mailbox_out_valid);

  a_mailbox_room :
  assert property (@(posedge clk) disable iff (!rst_n) mailbox_push |-> mailbox_in_ready);

  a_create_room :
  assert property (@(posedge clk) disable iff (!rst_n) create_push |-> create_in_ready);

  a_owed_bound :
  assert property (@(posedge clk) disable iff (!rst_n) owed_total <= 3'd3 && owed_q <= 2'd2);

  a_park_only_held :
  assert property (@(posedge clk) disable iff (!rst_n) (parked_q & ~held_q) == '0);

  a_push_not_held :
  assert property (@(posedge clk) disable iff (!rst_n) mailbox_push |-> !held_q[entry_slot]);

  a_parked_answer_direct :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbx_answer_valid_i && answer_parked |-> mbx_answer_ready_o);

  a_park_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      parked_count_q <= ParkCountW'(ParkLimit) && side_count <= parked_count_q);

  a_parked_done_counted :
  assert property (@(posedge clk) disable iff (!rst_n) parked_done |-> parked_count_q != '0);

  a_take_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_taken_q |-> side_valid && !park_take_valid_o);

  a_take_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      park_take_valid_o && !park_take_ready_i && !ctl_i.clear |=>
      park_take_valid_o && $stable(
      side_head
  ));

  a_done_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid_o && !done_ready_i |=> done_valid_o && $stable(
      done_o
  ));
`endif

endmodule
