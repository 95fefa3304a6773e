// Admin entry buffers, the firmware mailbox and parked commands.
module sx_adm
  import sx_pkg::*;
#(
    parameter sx_cfg_t CFG = SX_CFG,
    parameter int unsigned ABORT_ENTRIES = 4,
    parameter int unsigned ABORT_INDEX_W = 2,
    parameter int unsigned PARK_W = 3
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
    input logic cq_cfg_ready_i,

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
    output logic [   PARK_W-1:0] parked_count_o,

    // firmware ownership of admin slots, a cycle after each change
    output logic                 held_set_valid_o,
    output logic [SX_SLOT_W-1:0] held_set_slot_o,
    output logic                 held_clear_valid_o,
    output logic [SX_SLOT_W-1:0] held_clear_slot_o,

    // drain: firmware gives up its admin slots
    input  logic                 fw_drain_ack_i,
    output logic                 release_valid_o,
    input  logic                 release_ready_i,
    output logic [SX_SLOT_W-1:0] release_slot_o,

    // SQ deletion
    output sx_sq_del_t sq_del_o,
    output logic       mark_o,
    input  logic       marked_busy_i,
    input  logic       del_fetch_busy_i,

    // Abort table and requests
    output logic        [ABORT_ENTRIES-1:0]               abort_valid_o,
    output logic        [ABORT_ENTRIES-1:0][SX_QID_W-1:0] abort_sqid_o,
    output logic        [ABORT_ENTRIES-1:0][        15:0] abort_cid_o,
    input  logic                                          abort_hit_valid_i,
    input  logic        [ABORT_INDEX_W-1:0]               abort_hit_i,
    output logic                                          abort_req_valid_o,
    input  logic                                          abort_req_ready_i,
    output sx_ftl_cmd_t                                   abort_req_o,
    input  logic                                          ftl_abort_valid_i,
    input  sx_ftl_cpl_t                                   ftl_abort_i,

    output logic idle_o
);

  localparam int unsigned BUFFERS = 2;
  localparam int unsigned BEAT_DWORDS = CFG.axi_data_width / 32;
  localparam int unsigned BEATS = 512 / CFG.axi_data_width;
  localparam logic [SX_SQE_BEAT_W-1:0] LAST_BEAT = SX_SQE_BEAT_W'(BEATS - 1);
  localparam int unsigned SLOTS = CFG.slots;
  localparam int unsigned WORDS = BUFFERS * BEATS;
  localparam int unsigned WORD_W = (WORDS > 1) ? $clog2(WORDS) : 1;
  localparam int unsigned LANE_W = (BEAT_DWORDS > 1) ? $clog2(BEAT_DWORDS) : 1;
  // Beats that hold PRP1 (dwords 6 and 7) and CDW10 and CDW11 (dwords 10 and
  // 11), read from the entry RAM for a hardware command
  localparam int unsigned BASE_BEAT = 6 / BEAT_DWORDS;
  localparam int unsigned CDW_BEAT = 10 / BEAT_DWORDS;
  localparam bit TWO_READS = BASE_BEAT != CDW_BEAT;
  // Bits 3, 2 and 0 tell the five hardware opcodes apart. Every other opcode
  // is kept as this code.
  localparam logic [2:0] CODE_MAILBOX = 3'b111;

  typedef logic [0:0] buffer_t;

  typedef enum logic [1:0] {
    BUF_FREE,
    BUF_FILL,
    BUF_MAILBOX,
    BUF_CREATE
  } buffer_state_e;

  // ENTRY BUFFERS
  buffer_state_e state_q[BUFFERS];
  logic [SX_TAG_W-1:0] tag_q[BUFFERS];
  logic [SX_SLOT_W-1:0] slot_q[BUFFERS];
  logic [BUFFERS-1:0] error_q;
  logic [2:0] code_q[BUFFERS];  // opcode bits 3, 2 and 0, or CODE_MAILBOX
  logic [BUFFERS-1:0] base_bad_q;  // PRP1 bits 11:0 or above 51 set

  // FIRMWARE-HELD AND PARKED SLOTS
  logic [SLOTS-1:0] held_q;
  // DRAIN RELEASE STATE
  logic drain_ack;
  logic scan_active_q;
  logic drain_acked_q;  // one acknowledgement per drain
  logic [SX_SLOT_W-1:0] scan_index_q;
  logic scan_hit;
  logic scan_release;
  logic scan_step;
  logic side_drop;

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
    for (int b = BUFFERS - 1; b >= 0; b--) begin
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
  assign last_beat = sqe_valid_i && sqe_i.beat == LAST_BEAT;
  assign target = first_beat ? free_buffer : match_buffer;
  assign entry_error = sqe_i.error || error_q[target];
  assign entry_slot = first_beat ? sqe_i.slot : slot_q[target];
  assign is_create = code_q[target] != CODE_MAILBOX;

  // ENTRY RAM
  // One word per beat, addressed by buffer and beat.
  logic [WORD_W-1:0] write_word;
  logic [WORD_W-1:0] read_word;
  logic [CFG.axi_data_width-1:0] read_beat;

  assign write_word = WORD_W'(32'(target) * BEATS + 32'(sqe_i.beat));

  sx_ram_1r1w #(
      .WIDTH(CFG.axi_data_width),
      .DEPTH(WORDS)
  ) u_entry_ram (
      .clk    (clk),
      .we_i   (sqe_valid_i),
      .waddr_i(write_word),
      .wdata_i(sqe_i.data),
      .wmask_i('1),
      .re_i   (1'b1),
      .raddr_i(read_word),
      .rdata_o(read_beat)
  );

  // Decoded fields of the hardware commands
  // Only the opcode code, which picks the queue at the last beat, and the
  // PRP1 check stay in flops. The hardware command reads its other fields
  // from the RAM.
  logic [7:0] beat_opcode;
  logic [11:0] beat_prp1_low;  // PRP1 bits 11:0
  logic [63-SX_HADDR_W:0] beat_prp1_high;  // PRP1 bits 63:52

  assign beat_opcode = sqe_i.data[7:0];
  assign beat_prp1_low = sqe_i.data[(6%BEAT_DWORDS)*32+:12];
  assign beat_prp1_high = sqe_i.data[(6%BEAT_DWORDS)*32+SX_HADDR_W+:64-SX_HADDR_W];

  always_ff @(posedge clk) begin
    if (sqe_valid_i && first_beat) begin
      code_q[target] <= (beat_opcode inside {SX_ADM_CREATE_CQ, SX_ADM_CREATE_SQ, SX_ADM_DELETE_CQ,
          SX_ADM_DELETE_SQ, SX_ADM_ABORT}) ? {beat_opcode[3:2], beat_opcode[0]} : CODE_MAILBOX;
    end
    if (sqe_valid_i && 32'(sqe_i.beat) == BASE_BEAT) begin
      base_bad_q[target] <= beat_prp1_low != '0 || beat_prp1_high != '0;
    end
  end

  // MAILBOX AND HARDWARE COMMAND QUEUES
  // Both keep buffer numbers in the order their entries completed. An entry
  // enters the mailbox a cycle after its last beat, so that the beat is in
  // the RAM before the entry can be read as the head.
  logic mailbox_push;
  logic mailbox_push_q;
  buffer_t mailbox_target_q;
  logic mailbox_in_valid;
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
  assign create_push = last_beat && !entry_error && is_create;
  assign mailbox_in_valid = mailbox_push_q && !drain_ack;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mailbox_push_q <= 1'b0;
    end else begin
      mailbox_push_q <= mailbox_push && !ctl_i.clear;
    end
  end

  always_ff @(posedge clk) begin
    if (mailbox_push) begin
      mailbox_target_q <= target;
    end
  end

  sx_fifo #(
      .T    (buffer_t),
      .DEPTH(BUFFERS)
  ) u_mailbox (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (ctl_i.clear || drain_ack),
      .in_valid_i (mailbox_in_valid),
      .in_ready_o (mailbox_in_ready),
      .in_data_i  (mailbox_target_q),
      .out_valid_o(mailbox_out_valid),
      .out_ready_i(mbx_pop_i),
      .out_data_o (mailbox_head),
      .count_o    (mbx_count_o)
  );

  sx_fifo #(
      .T    (buffer_t),
      .DEPTH(BUFFERS)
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

  // Mailbox read
  // The dword comes one cycle after its index. The RAM is read with the head
  // of that next cycle, so the dword always belongs to the entry that
  // mbx_slot_o shows when it arrives. With two buffers the entry behind the
  // head is the other buffer.
  buffer_t next_head;

  always_comb begin
    next_head = mailbox_head;
    if (mbx_pop_i) begin
      next_head = ~mailbox_head;
    end else if (mailbox_in_valid && !mailbox_out_valid) begin
      next_head = mailbox_target_q;
    end
  end

  // The read port is lent to the hardware command in a cycle in which the
  // mailbox is empty and stays so, or keeps its head and its index. In the
  // second case the dword of the cycle is kept and shown again in the next.
  logic [3:0] rd_index_q;
  logic [31:0] rd_hold_q;
  logic lent_q;
  logic port_free;
  logic hw_read;
  logic [WORD_W-1:0] hw_word;

  assign port_free = (!mailbox_out_valid && !mailbox_in_valid) ||
      (mailbox_out_valid && !mbx_pop_i && mbx_rd_index_i == rd_index_q);
  assign read_word = hw_read ? hw_word :
      WORD_W'(32'(next_head) * BEATS + 32'(mbx_rd_index_i) / BEAT_DWORDS);

  always_ff @(posedge clk) begin
    rd_index_q <= mbx_rd_index_i;
    rd_hold_q  <= mbx_rd_data_o;
    lent_q     <= hw_read;
  end

  always_comb begin
    mbx_rd_data_o = '0;
    if (mailbox_out_valid) begin
      mbx_rd_data_o = lent_q ? rd_hold_q : read_beat[32'(LANE_W'(rd_index_q))*32+:32];
    end
  end

  // HARDWARE COMMANDS
  // Once the field register of sx_adm_queue is empty, the head of the
  // hardware queue reads the beat with PRP1 and then the beat with CDW10 and
  // CDW11, each when the read port is free. Each word goes into the field
  // register in the cycle it leaves the RAM, and the second one frees the
  // buffer.
  typedef enum logic [1:0] {
    HW_IDLE,
    HW_BASE,  // the PRP1 beat leaves the RAM
    HW_WAIT,  // waiting for the port for the CDW beat
    HW_CDW    // the CDW beat leaves the RAM
  } hw_state_e;

  logic queue_done_valid;
  logic queue_done_ready;
  sx_slot_done_t queue_done;
  logic queue_idle;
  logic fields_free;
  hw_state_e hw_state_q;
  logic hw_start;
  logic [SX_SQE_BEAT_W-1:0] hw_beat;

  assign hw_start = hw_state_q == HW_IDLE && create_out_valid && fields_free && port_free;
  assign hw_read = hw_start || (hw_state_q inside {HW_BASE, HW_WAIT} && port_free);
  assign hw_beat = SX_SQE_BEAT_W'((hw_state_q == HW_IDLE && TWO_READS) ? BASE_BEAT : CDW_BEAT);
  assign hw_word = WORD_W'(32'(create_head) * BEATS + 32'(hw_beat));
  assign create_pop = hw_state_q == HW_CDW;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hw_state_q <= HW_IDLE;
    end else if (ctl_i.clear) begin
      hw_state_q <= HW_IDLE;
    end else begin
      unique case (hw_state_q)
        HW_IDLE: begin
          if (hw_start) begin
            hw_state_q <= TWO_READS ? HW_BASE : HW_CDW;
          end
        end
        HW_BASE, HW_WAIT: begin
          hw_state_q <= port_free ? HW_CDW : HW_WAIT;
        end
        default: begin
          hw_state_q <= HW_IDLE;
        end
      endcase
    end
  end

  sx_adm_queue #(
      .CFG          (CFG),
      .ABORT_ENTRIES(ABORT_ENTRIES),
      .ABORT_INDEX_W(ABORT_INDEX_W)
  ) u_queue (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctl_i            (ctl_i),
      .cmd_free_o       (fields_free),
      .cmd_base_valid_i (hw_state_q == HW_BASE || (!TWO_READS && hw_state_q == HW_CDW)),
      .cmd_base_i       (read_beat[(6%BEAT_DWORDS)*32+12+:SX_HADDR_W-12]),
      .cmd_valid_i      (hw_state_q == HW_CDW),
      .cmd_slot_i       (slot_q[create_head]),
      .cmd_opcode_i     ({4'h0, code_q[create_head][2:1], 1'b0, code_q[create_head][0]}),
      .cmd_cdw10_i      (read_beat[(10%BEAT_DWORDS)*32+:32]),
      .cmd_cdw11_i      (read_beat[(11%BEAT_DWORDS)*32+:32]),
      .cmd_base_bad_i   (base_bad_q[create_head]),
      .done_valid_o     (queue_done_valid),
      .done_ready_i     (queue_done_ready),
      .done_o           (queue_done),
      .sq_cfg_valid_o   (sq_cfg_valid_o),
      .sq_cfg_o         (sq_cfg_o),
      .cq_cfg_valid_o   (cq_cfg_valid_o),
      .cq_cfg_o         (cq_cfg_o),
      .cq_cfg_ready_i   (cq_cfg_ready_i),
      .sq_del_o         (sq_del_o),
      .mark_o           (mark_o),
      .marked_busy_i    (marked_busy_i),
      .del_fetch_busy_i (del_fetch_busy_i),
      .abort_valid_o    (abort_valid_o),
      .abort_sqid_o     (abort_sqid_o),
      .abort_cid_o      (abort_cid_o),
      .abort_hit_valid_i(abort_hit_valid_i),
      .abort_hit_i      (abort_hit_i),
      .abort_req_valid_o(abort_req_valid_o),
      .abort_req_ready_i(abort_req_ready_i),
      .abort_req_o      (abort_req_o),
      .ftl_abort_valid_i(ftl_abort_valid_i),
      .ftl_abort_i      (ftl_abort_i),
      .idle_o           (queue_idle)
  );

  // COMPLETIONS
  // A parked answer that has its admin CQ entry back goes to the completion
  // FIFO first, then a create result, then a firmware answer.
  localparam int unsigned PARK_LIMIT = 4;
  localparam int unsigned PARK_COUNT_W = $clog2(PARK_LIMIT + 1);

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
  logic [PARK_COUNT_W-1:0] side_count;
  logic head_taken_q;  // side queue head holds its admin CQ entry

  assign answer_done = '{
          slot: mbx_answer_i.slot,
          status: mbx_answer_i.status,
          dw0: mbx_answer_i.dw0
      };

  logic answer_held;
  logic answer_done_push;

  assign side_pop = side_valid && head_taken_q && done_in_ready;
  assign queue_done_ready = done_in_ready && !side_pop;

  // A parked answer never waits for the completion FIFO or for credit, so an
  // answer behind it is never held up by the admin CQ being full. An answer
  // for a slot firmware does not hold (one given up in a drain) is dropped.
  assign answer_held = held_q[mbx_answer_i.slot];
  assign mbx_answer_ready_o = answer_parked ? side_in_ready :
      (!answer_held || (done_in_ready && !side_pop && !queue_done_valid));
  assign answer_push = mbx_answer_valid_i && mbx_answer_ready_o;
  assign side_push = answer_push && answer_parked;
  assign answer_done_push = answer_push && answer_held && !answer_parked;

  always_comb begin
    if (side_pop) begin
      done_in = '{done: side_head, parked: 1'b1};
    end else if (queue_done_valid) begin
      done_in = '{done: queue_done, parked: 1'b0};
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
      .in_valid_i (side_pop || (queue_done_valid && queue_done_ready) || answer_done_push),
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
      .DEPTH(PARK_LIMIT)
  ) u_parked (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (ctl_i.clear),
      .in_valid_i (side_push),
      .in_ready_o (side_in_ready),
      .in_data_i  (answer_done),
      .out_valid_o(side_valid),
      .out_ready_i(side_pop || side_drop),
      .out_data_o (side_head),
      .count_o    (side_count)
  );

  // PARKED SLOTS
  // A slot is held by firmware from its mailbox push until its answer is
  // taken. Parking a held slot returns its admin CQ entry, and a second park
  // of the slot is ignored so that the entry is returned exactly once. A
  // parked slot counts against the limit until its completion leaves on done.
  logic [PARK_COUNT_W-1:0] parked_count_q;
  logic parked_done;
  logic park_room;
  logic park_accept;
  logic take_fire;
  logic answer_release;

  // Parked slots are a list of ParkLimit entries rather than a bit per slot.
  // An entry is freed when the slot's answer arrives, and the slot still
  // counts until its completion leaves, so a free entry exists whenever the
  // count allows a park.
  logic [PARK_LIMIT-1:0] park_used_q;
  logic [SX_SLOT_W-1:0] park_slot_q[PARK_LIMIT];
  logic [PARK_LIMIT-1:0] park_at_answer;
  logic [PARK_LIMIT-1:0] park_at_request;
  logic [PARK_LIMIT-1:0] park_at_scan;
  logic [PARK_LIMIT-1:0] park_free_onehot;

  always_comb begin
    park_free_onehot = '0;
    for (int e = int'(PARK_LIMIT) - 1; e >= 0; e--) begin
      park_at_answer[e] = park_used_q[e] && park_slot_q[e] == mbx_answer_i.slot;
      park_at_request[e] = park_used_q[e] && park_slot_q[e] == park_slot_i;
      park_at_scan[e] = park_used_q[e] && park_slot_q[e] == scan_index_q;
      if (!park_used_q[e]) begin
        park_free_onehot = '0;
        park_free_onehot[e] = 1'b1;
      end
    end
  end

  assign answer_parked = (|park_at_answer) && held_q[mbx_answer_i.slot];
  assign answer_release = answer_push && answer_held;
  assign parked_done = done_valid_o && done_ready_i && done_out.parked;
  assign park_room = parked_count_q != PARK_COUNT_W'(PARK_LIMIT) || parked_done;
  assign park_accept = park_valid_i && held_q[park_slot_i] && !(|park_at_request) &&
      !(answer_push && mbx_answer_i.slot == park_slot_i) && park_room;

  // Take requests come from flops only. A parked answer stays here after a
  // normal shutdown has completed, because nothing may be posted until the
  // next CC.EN clear drains it.
  assign park_take_valid_o = side_valid && !head_taken_q && ctl_i.run && !ctl_i.drain;
  assign take_fire = park_take_valid_o && park_take_ready_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
      park_used_q <= '0;
      parked_count_q <= '0;
      head_taken_q <= 1'b0;
      park_return_o <= 1'b0;
    end else if (ctl_i.clear) begin
      held_q <= '0;
      park_used_q <= '0;
      parked_count_q <= '0;
      head_taken_q <= 1'b0;
      park_return_o <= 1'b0;
    end else begin
      park_return_o <= park_accept;
      parked_count_q <= parked_count_q + PARK_COUNT_W'(park_accept) - PARK_COUNT_W'(parked_done) -
          PARK_COUNT_W'(scan_release && (|park_at_scan)) - PARK_COUNT_W'(side_drop);

      if (mailbox_push) begin
        held_q[entry_slot] <= 1'b1;
      end

      if (answer_push) begin
        held_q[mbx_answer_i.slot] <= 1'b0;
      end

      if (scan_release) begin
        held_q[scan_index_q] <= 1'b0;
      end

      park_used_q <= (park_used_q | (park_accept ? park_free_onehot : '0)) &
          ~(answer_push ? park_at_answer : '0) & ~(scan_release ? park_at_scan : '0);

      if (take_fire) begin
        head_taken_q <= 1'b1;
      end else if (side_pop) begin
        head_taken_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < int'(PARK_LIMIT); e++) begin
      if (park_accept && park_free_onehot[e]) begin
        park_slot_q[e] <= park_slot_i;
      end
    end
  end

  // FIRMWARE OWNERSHIP
  // Each change of a held bit is reported in the first cycle the bit shows
  // it. A drain gives up every held slot without a report, because the
  // owners' tables are cleared with ctl.clear.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_clear_valid_o <= 1'b0;
    end else begin
      held_clear_valid_o <= answer_release && !ctl_i.clear;
    end
  end

  always_ff @(posedge clk) begin
    if (answer_release) begin
      held_clear_slot_o <= mbx_answer_i.slot;
    end
  end

  assign held_set_valid_o = mailbox_push_q;
  assign held_set_slot_o = slot_q[mailbox_target_q];

  // DRAIN RELEASE
  // The drain acknowledgement gives every slot firmware holds back to the
  // free list without a CQE. A scan of the held bits releases one slot per
  // cycle, and answered parked commands leave the side queue the same way.

  assign drain_ack = fw_drain_ack_i && ctl_i.drain && !drain_acked_q;
  assign scan_hit = scan_active_q && held_q[scan_index_q];
  assign scan_release = scan_hit && release_ready_i;
  assign scan_step = scan_active_q && (!scan_hit || release_ready_i);
  assign side_drop = ctl_i.drain && side_valid && !head_taken_q && !scan_hit && release_ready_i;

  assign release_valid_o = scan_hit || (ctl_i.drain && side_valid && !head_taken_q);
  assign release_slot_o = scan_hit ? scan_index_q : side_head.slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_active_q <= 1'b0;
      scan_index_q  <= '0;
      drain_acked_q <= 1'b0;
    end else if (ctl_i.clear) begin
      scan_active_q <= 1'b0;
      scan_index_q  <= '0;
      drain_acked_q <= 1'b0;
    end else if (drain_ack) begin
      scan_active_q <= 1'b1;
      scan_index_q  <= '0;
      drain_acked_q <= 1'b1;
    end else if (scan_step) begin
      scan_active_q <= scan_index_q != SX_SLOT_W'(SLOTS - 1);
      scan_index_q  <= scan_index_q + 1'b1;
    end
  end

  assign parked_count_o = PARK_W'(parked_count_q);

  // BUFFER STATE
  // Each buffer leaves through exactly one of a failed fetch, a mailbox pop or
  // a handled create, and these act on buffers in different states.
  logic discard;
  logic [1:0] frees;

  assign discard = last_beat && entry_error;
  // A drain returns no mailbox room, because the clear at its end resets the
  // count in sx_arb.
  assign frees   = ctl_i.drain ? 2'd0 : 2'(discard) + 2'(mbx_pop_i) + 2'(create_pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < int'(BUFFERS); b++) begin
        state_q[b] <= BUF_FREE;
      end
      error_q <= '0;
    end else if (ctl_i.clear) begin
      for (int b = 0; b < int'(BUFFERS); b++) begin
        state_q[b] <= BUF_FREE;
      end
      error_q <= '0;
    end else begin
      if (mbx_pop_i) begin
        state_q[mailbox_head] <= BUF_FREE;
      end
      if (create_pop) begin
        state_q[create_head] <= BUF_FREE;
      end
      // Entries still in the mailbox are given up with the drain acknowledgement.
      if (drain_ack) begin
        for (int b = 0; b < int'(BUFFERS); b++) begin
          if (state_q[b] == BUF_MAILBOX) begin
            state_q[b] <= BUF_FREE;
          end
        end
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
    for (int b = 0; b < int'(BUFFERS); b++) begin
      if (state_q[b] != BUF_FREE) begin
        buffers_free = 1'b0;
      end
    end
  end

  assign idle_o = buffers_free && queue_idle && !done_valid_o && owed_q == '0 &&
      !mbx_room_free_o && !park_return_o && !scan_active_q;

  logic unused_signals;
  assign unused_signals = ^{ctl_i.start, ctl_i.fetch, ctl_i.flush, ctl_i.flr, sqe_i.sqid,
                            create_count, done_count, side_count};

`ifndef SYNTHESIS
  // ASSERTIONS
  // PRP1, CDW10 and CDW11 each lie within one beat
  initial begin
    assert (BEAT_DWORDS >= 2)
    else $fatal(1, "sx_adm: a beat must hold at least two dwords");
  end

  a_hw_read_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
      hw_read || hw_state_q != HW_IDLE |-> create_out_valid && state_q[create_head] == BUF_CREATE);

  a_buffer_at_first_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      sqe_valid_i && sqe_i.beat == '0 |-> free_found);

  a_buffer_for_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      sqe_valid_i && sqe_i.beat != '0 |-> match_found);

  a_admin_queue :
  assert property (@(posedge clk) disable iff (!rst_n) sqe_valid_i |-> sqe_i.sqid == '0);

  a_done_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {side_pop, queue_done_valid && queue_done_ready, answer_done_push}
  ));

  a_release_held :
  assert property (@(posedge clk) disable iff (!rst_n) scan_release |-> held_q[release_slot_o]);

  a_pop_with_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbx_pop_i |-> mbx_count_o != '0 && mailbox_out_valid);

  a_mailbox_room :
  assert property (@(posedge clk) disable iff (!rst_n) mailbox_in_valid |-> mailbox_in_ready);

  a_mailbox_target :
  assert property (@(posedge clk) disable iff (!rst_n)
      mailbox_push_q |-> state_q[mailbox_target_q] == BUF_MAILBOX || drain_ack);

  a_next_head_other :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbx_pop_i && mbx_count_o == 2'd2 |-> state_q[~mailbox_head] == BUF_MAILBOX);

  a_held_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      held_set_valid_o |-> held_q[held_set_slot_o]);

  a_held_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      held_clear_valid_o |-> !held_q[held_clear_slot_o]);

  a_create_room :
  assert property (@(posedge clk) disable iff (!rst_n) create_push |-> create_in_ready);

  a_owed_bound :
  assert property (@(posedge clk) disable iff (!rst_n) owed_total <= 3'd3 && owed_q <= 2'd2);

  a_park_entry_free :
  assert property (@(posedge clk) disable iff (!rst_n) park_accept |-> park_free_onehot != '0);

  for (genvar e = 0; e < int'(PARK_LIMIT); e++) begin : g_park_held
    a_park_entry_held :
    assert property (@(posedge clk) disable iff (!rst_n) park_used_q[e] |-> held_q[park_slot_q[e]]);
  end

  a_push_not_held :
  assert property (@(posedge clk) disable iff (!rst_n) mailbox_push |-> !held_q[entry_slot]);

  a_parked_answer_direct :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbx_answer_valid_i && answer_parked |-> mbx_answer_ready_o);

  a_park_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      parked_count_q <= PARK_COUNT_W'(PARK_LIMIT) && side_count <= parked_count_q);

  a_parked_done_counted :
  assert property (@(posedge clk) disable iff (!rst_n) parked_done |-> parked_count_q != '0);

  a_take_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_taken_q |-> side_valid && !park_take_valid_o);

  a_take_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      park_take_valid_o && !park_take_ready_i && !ctl_i.clear |=>
      ctl_i.drain || !ctl_i.run || (park_take_valid_o && $stable(
      side_head
  )));

  a_done_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid_o && !done_ready_i |=> done_valid_o && $stable(
      done_o
  ));
`endif

endmodule
