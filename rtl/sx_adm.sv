// Admin entry buffers, the firmware mailbox and parked commands.
module sx_adm
  import sx_pkg::*;
#(
    parameter sx_cfg_t CFG = SX_CFG,
    parameter int unsigned ABORT_ENTRIES = SX_ABORT_ENTRIES,
    parameter int unsigned ABORT_INDEX_W = SX_ABORT_INDEX_W,
    parameter int unsigned PARK_W = SX_PARK_W
) (
    input logic clk,
    input logic rst_n,
    input sx_ctl_t ctl_i,
    input sx_fw_cfg_t fw_cfg_i,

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
    output logic [SX_FN_W-1:0] mbx_fn_o,
    input logic [3:0] mbx_rd_index_i,
    output logic [31:0] mbx_rd_data_o,
    input logic mbx_pop_i,
    input logic mbx_answer_valid_i,
    output logic mbx_answer_ready_o,
    input sx_mbx_answer_t mbx_answer_i,

    // parked commands and their admin CQ entries
    input  logic                                 park_valid_i,
    input  logic [    SX_SLOT_W-1:0]             park_slot_i,
    output logic                                 park_return_o,
    output logic                                 park_take_valid_o,
    input  logic                                 park_take_ready_i,
    output logic [      SX_FN_W-1:0]             park_fn_o,
    output logic [       PARK_W-1:0]             parked_count_o,
    output logic [CFG.functions-1:0][PARK_W-1:0] fn_parked_o,

    // firmware ownership of admin slots, a cycle after each change
    output logic                 held_set_valid_o,
    output logic [SX_SLOT_W-1:0] held_set_slot_o,
    output logic [  SX_FN_W-1:0] held_set_fn_o,
    output logic                 held_clear_valid_o,
    output logic [SX_SLOT_W-1:0] held_clear_slot_o,

    // drain: firmware gives up its admin slots
    input  logic [CFG.functions-1:0] fw_drain_ack_i,
    output logic                     release_valid_o,
    input  logic                     release_ready_i,
    output logic [    SX_SLOT_W-1:0] release_slot_o,
    output logic [      SX_FN_W-1:0] release_fn_o,

    // SQ deletion
    output sx_sq_del_t sq_del_o,
    output logic       mark_o,
    input  logic       marked_busy_i,
    input  logic       del_fetch_busy_i,

    // Abort table and requests
    output logic        [ABORT_ENTRIES-1:0]               abort_valid_o,
    output logic        [ABORT_ENTRIES-1:0][SX_QID_W-1:0] abort_sqid_o,
    output logic        [ABORT_ENTRIES-1:0][        15:0] abort_cid_o,
    output logic        [ABORT_ENTRIES-1:0][ SX_FN_W-1:0] abort_fn_o,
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
  localparam int unsigned FUNCTIONS = CFG.functions;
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
  logic [SX_FN_W-1:0] fn_q[BUFFERS];
  logic [BUFFERS-1:0] error_q;
  logic [2:0] code_q[BUFFERS];  // opcode bits 3, 2 and 0, or CODE_MAILBOX
  logic [BUFFERS-1:0] base_bad_q;  // PRP1 bits 11:0 or above 51 set

  // FIRMWARE-HELD AND PARKED SLOTS
  logic [SLOTS-1:0] held_q;
  // DRAIN RELEASE STATE
  logic [FUNCTIONS-1:0] drain_ack;  // the first acknowledgement of a drain, per function
  logic drain_ack_any;
  logic scan_active_q;
  logic [FUNCTIONS-1:0] drain_acked_q;  // one acknowledgement per drain
  logic [FUNCTIONS-1:0] scan_mask_q;  // functions whose held slots the scan gives back
  logic [SX_SLOT_W-1:0] scan_index_q;
  logic scan_hit;
  logic scan_release;
  logic scan_step;
  logic side_drop;

  // FUNCTION CONTROL
  // A clear of every function at once is the global clear of release 1.0.
  // Mailbox room is not returned in a global drain, because that clear
  // resets the count in sx_arb. Other drains return it, because the count is
  // shared with running functions.
  logic clear_all;
  logic global_drain;

  assign clear_all = &ctl_i.clear;
  assign global_drain = (FUNCTIONS == 1) ? ctl_i.drain[0] : ctl_i.all;

  // BEAT TO BUFFER
  // Beat 0 takes a free buffer, and later beats find the buffer filling for
  // their tag and function. A buffer left filling by a drained function
  // keeps its tag until that function is cleared, so the function takes part
  // in the match.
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
      if (state_q[b] == BUF_FILL && tag_q[b] == sqe_i.tag && fn_q[b] == sqe_i.fn) begin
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
  logic mailbox_out_valid;
  buffer_t mailbox_head;
  logic create_push;
  logic create_in_ready;
  logic create_out_valid;
  logic create_pop;
  buffer_t create_head;
  logic [1:0] create_count;

  // Entries of a function whose drain firmware acknowledges leave the
  // mailbox from any place in it.
  logic [BUFFERS-1:0] collect;

  always_comb begin
    for (int b = 0; b < int'(BUFFERS); b++) begin
      collect[b] = state_q[b] == BUF_MAILBOX && drain_ack[fn_q[b]];
    end
  end

  assign mailbox_push = last_beat && !entry_error && !is_create;
  assign create_push = last_beat && !entry_error && is_create;
  assign mailbox_in_valid = mailbox_push_q && !collect[mailbox_target_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mailbox_push_q <= 1'b0;
    end else begin
      mailbox_push_q <= mailbox_push && !clear_all;
    end
  end

  always_ff @(posedge clk) begin
    if (mailbox_push) begin
      mailbox_target_q <= target;
    end
  end

  // Two entries at most, so the one behind the head is the other buffer.
  logic [1:0] mailbox_count_q;
  buffer_t mailbox_head_q;
  logic head_kept;
  logic second_kept;
  buffer_t next_head;

  assign mailbox_out_valid = mailbox_count_q != '0;
  assign mailbox_head = mailbox_head_q;
  assign head_kept = mailbox_out_valid && !mbx_pop_i && !collect[mailbox_head_q];
  assign second_kept = mailbox_count_q == 2'd2 && !collect[~mailbox_head_q];

  always_comb begin
    next_head = mailbox_target_q;
    if (head_kept) begin
      next_head = mailbox_head_q;
    end else if (second_kept) begin
      next_head = ~mailbox_head_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mailbox_count_q <= '0;
      mailbox_head_q  <= '0;
    end else if (clear_all) begin
      mailbox_count_q <= '0;
    end else begin
      mailbox_count_q <= 2'(head_kept) + 2'(second_kept) + 2'(mailbox_in_valid);
      mailbox_head_q  <= next_head;
    end
  end

  assign mbx_count_o = mailbox_count_q;

  sx_fifo #(
      .T    (buffer_t),
      .DEPTH(BUFFERS)
  ) u_create (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (clear_all),
      .in_valid_i (create_push),
      .in_ready_o (create_in_ready),
      .in_data_i  (target),
      .out_valid_o(create_out_valid),
      .out_ready_i(create_pop),
      .out_data_o (create_head),
      .count_o    (create_count)
  );

  assign mbx_slot_o = slot_q[mailbox_head];
  assign mbx_fn_o   = fn_q[mailbox_head];

  // Mailbox read
  // The dword comes one cycle after its index. The RAM is read with the head
  // of that next cycle, so the dword always belongs to the entry that
  // mbx_slot_o shows when it arrives.
  //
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
      (head_kept && mbx_rd_index_i == rd_index_q);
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
    end else if (clear_all) begin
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
      .fw_cfg_i         (fw_cfg_i),
      .cmd_free_o       (fields_free),
      .cmd_base_valid_i (hw_state_q == HW_BASE || (!TWO_READS && hw_state_q == HW_CDW)),
      .cmd_base_i       (read_beat[(6%BEAT_DWORDS)*32+12+:SX_HADDR_W-12]),
      .cmd_valid_i      (hw_state_q == HW_CDW),
      .cmd_fn_i         (fn_q[create_head]),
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
      .abort_fn_o       (abort_fn_o),
      .abort_hit_valid_i(abort_hit_valid_i),
      .abort_hit_i      (abort_hit_i),
      .abort_req_valid_o(abort_req_valid_o),
      .abort_req_ready_i(abort_req_ready_i),
      .abort_req_o      (abort_req_o),
      .ftl_abort_valid_i(ftl_abort_valid_i),
      .ftl_abort_i      (ftl_abort_i),
      .idle_o           (queue_idle)
  );

  // SLOT FUNCTIONS
  // With several functions, the function of every admin slot is kept in a
  // RAM, written at beat 0 of its entry, long before firmware can hold the
  // slot. A park reads it first, and the drain scan takes the port in every
  // other cycle. With one function every slot belongs to the PF.
  logic [SX_FN_W-1:0] slot_fn;  // function of the slot read in the cycle before
  logic scan_data_q;  // slot_fn belongs to scan_index_q
  logic [SX_SLOT_W-1:0] scan_read_index;

  if (FUNCTIONS == 1) begin : g_one_function
    logic unused_index;

    assign slot_fn = '0;
    assign unused_index = ^scan_read_index;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        scan_data_q <= 1'b0;
      end else begin
        scan_data_q <= 1'b1;
      end
    end
  end else begin : g_slot_functions
    localparam int unsigned FN_RAM_W = sx_ram_width(SX_FN_W, SLOTS);
    localparam int unsigned FN_RAM_DEPTH = sx_ram_depth(SX_FN_W, SLOTS);
    localparam int unsigned FN_ADDR_W = $clog2(FN_RAM_DEPTH);

    logic [FN_RAM_W-1:0] fn_rdata;

    sx_ram_1r1w #(
        .WIDTH(FN_RAM_W),
        .DEPTH(FN_RAM_DEPTH)
    ) u_slot_fn (
        .clk    (clk),
        .we_i   (sqe_valid_i && first_beat),
        .waddr_i(FN_ADDR_W'(sqe_i.slot)),
        .wdata_i(FN_RAM_W'(sqe_i.fn)),
        .wmask_i('1),
        .re_i   (1'b1),
        .raddr_i(FN_ADDR_W'(park_valid_i ? park_slot_i : scan_read_index)),
        .rdata_o(fn_rdata)
    );

    logic unused_bits;

    assign slot_fn = SX_FN_W'(fn_rdata);
    assign unused_bits = ^fn_rdata;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        scan_data_q <= 1'b0;
      end else begin
        scan_data_q <= !park_valid_i;
      end
    end
  end

  // PARK REQUESTS
  // With several functions a park acts one cycle after it arrives, when the
  // function of its slot has been read.
  logic park_request;
  logic [SX_SLOT_W-1:0] request_slot;
  logic [SX_FN_W-1:0] request_fn;

  if (FUNCTIONS == 1) begin : g_park_direct
    assign park_request = park_valid_i;
    assign request_slot = park_slot_i;
    assign request_fn   = '0;
  end else begin : g_park_delayed
    logic park_q;
    logic [SX_SLOT_W-1:0] park_slot_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        park_q <= 1'b0;
      end else begin
        park_q <= park_valid_i && !clear_all;
      end
    end

    always_ff @(posedge clk) begin
      if (park_valid_i) begin
        park_slot_q <= park_slot_i;
      end
    end

    assign park_request = park_q;
    assign request_slot = park_slot_q;
    assign request_fn   = slot_fn;
  end

  // COMPLETIONS
  // A parked answer that has its admin CQ entry back goes to the completion
  // FIFO first, then a create result, then a firmware answer.
  localparam int unsigned PARK_ENTRIES = SX_PARK_LIMIT;
  localparam int unsigned PF_PARKS = PARK_ENTRIES - (FUNCTIONS - 1);  // entries of the PF
  localparam int unsigned PARK_INDEX_W = $clog2(PARK_ENTRIES);
  localparam int unsigned PF_INDEX_W = $clog2(PF_PARKS);

  typedef logic [PARK_INDEX_W-1:0] park_index_t;

  typedef struct packed {
    sx_slot_done_t done;
    logic          parked;
    park_index_t   entry;
  } done_entry_t;

  logic done_in_ready;
  logic answer_push;
  logic answer_parked;
  sx_slot_done_t answer_done;
  done_entry_t done_in;
  done_entry_t done_out;
  logic [1:0] done_count;

  logic side_push;
  logic side_pop;
  sx_slot_done_t side_head;
  logic taken_q;  // a parked answer holds its admin CQ entry
  park_index_t taken_entry_q;

  assign answer_done = '{
          slot: mbx_answer_i.slot,
          status: mbx_answer_i.status,
          dw0: mbx_answer_i.dw0
      };

  logic answer_held;
  logic answer_done_push;

  assign side_pop = taken_q && done_in_ready;
  assign queue_done_ready = done_in_ready && !side_pop;

  // A parked answer never waits for the completion FIFO or for credit, so an
  // answer behind it is never held up by the admin CQ being full. An answer
  // for a slot firmware does not hold (one given up in a drain) is dropped.
  // A slot the drain scan shows in this cycle is left to the scan, which
  // frees it, so an answer that meets the scan is dropped as well.
  assign answer_held = held_q[mbx_answer_i.slot] &&
      !(scan_hit && scan_index_q == mbx_answer_i.slot);
  assign mbx_answer_ready_o = answer_parked ||
      (!answer_held || (done_in_ready && !side_pop && !queue_done_valid));
  assign answer_push = mbx_answer_valid_i && mbx_answer_ready_o;
  assign side_push = answer_push && answer_parked;
  assign answer_done_push = answer_push && answer_held && !answer_parked;

  always_comb begin
    if (side_pop) begin
      done_in = '{done: side_head, parked: 1'b1, entry: taken_entry_q};
    end else if (queue_done_valid) begin
      done_in = '{done: queue_done, parked: 1'b0, entry: '0};
    end else begin
      done_in = '{done: answer_done, parked: 1'b0, entry: '0};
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

  // PARKED SLOTS
  // A slot is held by firmware from its mailbox push until its answer is
  // taken. Parking a held slot returns its admin CQ entry, and a second park
  // of the slot is ignored so that the entry is returned exactly once.
  //
  // Each parked slot takes an entry from its park until its completion
  // leaves on done or the drain gives it back. The PF owns the first four
  // entries and each VF one after them, so a full function never takes the
  // room of another and an entry is free whenever its function is under
  // the limit. The entry also keeps the answer until its take.
  logic [PARK_ENTRIES-1:0] live_q;  // parked slot, counted against the limit
  logic [PARK_ENTRIES-1:0] answered_q;  // answer kept, take not yet granted
  logic [PARK_ENTRIES-1:0] sent_q;  // answer passed on to done
  logic [SX_SLOT_W-1:0] park_slot_q[PARK_ENTRIES];
  logic [PARK_ENTRIES-1:0][SX_FN_W-1:0] park_fn;
  logic [PARK_ENTRIES-1:0] park_used;  // parked and not answered
  logic [PARK_ENTRIES-1:0] park_at_answer;
  logic [PARK_ENTRIES-1:0] park_at_request;
  logic [PARK_ENTRIES-1:0] park_at_scan;
  logic [PARK_ENTRIES-1:0] park_done_onehot;
  logic [PARK_ENTRIES-1:0] park_free_onehot;
  logic [PARK_ENTRIES-1:0] answer_onehot;
  logic [PARK_ENTRIES-1:0] release_onehot;
  logic [PARK_ENTRIES-1:0] take_onehot;
  park_index_t answer_entry;
  logic parked_done;
  logic park_accept;
  logic request_released;
  logic take_fire;
  logic answer_release;
  logic [SX_FN_W-1:0] park_return_fn_q;

  assign parked_done = done_valid_o && done_ready_i && done_out.parked;
  assign park_done_onehot = parked_done ? PARK_ENTRIES'(1) << done_out.entry : '0;

  always_comb begin
    park_free_onehot = '0;
    answer_entry = '0;
    for (int e = int'(PARK_ENTRIES) - 1; e >= 0; e--) begin
      park_fn[e] = (e < int'(PF_PARKS)) ? '0 : SX_FN_W'(e - int'(PF_PARKS) + 1);
      park_used[e] = live_q[e] && !answered_q[e] && !(taken_q && taken_entry_q == park_index_t'(e)) &&
          !sent_q[e];
      park_at_answer[e] = park_used[e] && park_slot_q[e] == mbx_answer_i.slot;
      park_at_request[e] = park_used[e] && park_slot_q[e] == request_slot;
      park_at_scan[e] = park_used[e] && park_slot_q[e] == scan_index_q;
      if (park_at_answer[e]) begin
        answer_entry = park_index_t'(e);
      end
      if ((!live_q[e] || park_done_onehot[e]) && park_fn[e] == request_fn) begin
        park_free_onehot = '0;
        park_free_onehot[e] = 1'b1;
      end
    end
  end

  assign answer_parked = (|park_at_answer) && answer_held;
  assign answer_release = answer_push && answer_held;
  assign answer_onehot = side_push ? park_at_answer : '0;
  // A held bit cleared in this cycle by an answer or the drain scan no longer
  // counts as held.
  assign request_released = (answer_push && mbx_answer_i.slot == request_slot) ||
      (scan_release && scan_index_q == request_slot);
  assign park_accept = park_request && held_q[request_slot] && !request_released &&
      !(|park_at_request) && park_free_onehot != '0;

  // PARKED ANSWERS
  // The PF's answers wait in answer order. A VF has one entry, so its
  // answer needs no order.
  localparam int unsigned ORDER_COUNT_W = $clog2(PF_PARKS + 1);

  logic [PF_PARKS-1:0][PF_INDEX_W-1:0] order_q;
  logic [ORDER_COUNT_W-1:0] order_count_q;
  logic order_push;
  logic order_pop;
  logic [PF_INDEX_W-1:0] order_head;

  assign order_head = order_q[0];
  assign order_push = side_push && park_fn[answer_entry] == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_count_q <= '0;
      order_q <= '0;
    end else if (clear_all) begin
      order_count_q <= '0;
    end else begin
      if (order_pop) begin
        for (int i = 0; i < int'(PF_PARKS) - 1; i++) begin
          order_q[i] <= order_q[i+1];
        end
      end
      if (order_push) begin
        order_q[32'(order_count_q)-32'(order_pop)] <= PF_INDEX_W'(answer_entry);
      end
      order_count_q <= order_count_q + ORDER_COUNT_W'(order_push) - ORDER_COUNT_W'(order_pop);
    end
  end

  // The answer's status and DW0 are kept by entry and read at the take.
  localparam int unsigned ANSWER_W = $bits(sx_status_t) + 32;
  localparam int unsigned ANSWER_DEPTH = (FUNCTIONS == 1) ? PARK_ENTRIES : sx_ram_depth(
      ANSWER_W, PARK_ENTRIES
  );
  localparam int unsigned ANSWER_RAM_W = (FUNCTIONS == 1) ? ANSWER_W : sx_ram_width(
      ANSWER_W, PARK_ENTRIES
  );
  localparam int unsigned ANSWER_ADDR_W = $clog2(ANSWER_DEPTH);

  logic [ANSWER_RAM_W-1:0] answer_rdata;
  park_index_t offer_entry;

  sx_ram_1r1w #(
      .WIDTH(ANSWER_RAM_W),
      .DEPTH(ANSWER_DEPTH)
  ) u_answers (
      .clk    (clk),
      .we_i   (side_push),
      .waddr_i(ANSWER_ADDR_W'(answer_entry)),
      .wdata_i(ANSWER_RAM_W'({mbx_answer_i.status, mbx_answer_i.dw0})),
      .wmask_i('1),
      .re_i   (take_fire),
      .raddr_i(ANSWER_ADDR_W'(offer_entry)),
      .rdata_o(answer_rdata)
  );

  assign side_head = '{
          slot: park_slot_q[taken_entry_q],
          status: answer_rdata[32+:$bits(sx_status_t)],
          dw0: answer_rdata[31:0]
      };

  // TAKES
  // Each function with an answer waiting asks sx_arb for an entry of its own
  // admin CQ. An offer that is not taken moves on to the next such function
  // in the next cycle, so a function whose admin CQ is full never holds up
  // the answers of another. Take requests come from flops only. A parked
  // answer stays here after a normal shutdown has completed, because nothing
  // may be posted until the next CC.EN clear drains it.
  logic [FUNCTIONS-1:0] take_want;
  logic [FUNCTIONS-1:0][PARK_INDEX_W-1:0] want_entry;
  logic [SX_FN_W-1:0] offer_fn;
  logic offer_any;
  logic [SX_FN_W-1:0] rotate_q;

  always_comb begin
    for (int f = 0; f < int'(FUNCTIONS); f++) begin
      if (f == 0) begin
        want_entry[f] = park_index_t'(order_head);
        take_want[f]  = order_count_q != '0;
      end else begin
        want_entry[f] = park_index_t'(int'(PF_PARKS) + f - 1);
        take_want[f]  = answered_q[want_entry[f]];
      end
      take_want[f] = take_want[f] && ctl_i.run[f] && !ctl_i.drain[f];
    end

    // first function at or after the rotation point
    offer_any = 1'b0;
    offer_fn  = '0;
    for (int k = int'(FUNCTIONS) - 1; k >= 0; k--) begin
      logic [SX_FN_W-1:0] f;
      f = SX_FN_W'((32'(rotate_q) + 32'(k)) % FUNCTIONS);
      if (take_want[f]) begin
        offer_any = 1'b1;
        offer_fn  = f;
      end
    end
    offer_entry = want_entry[offer_fn];
  end

  // park_fn_o names one function, so a take waits while a park return of
  // another function is shown.
  assign park_take_valid_o = offer_any && !taken_q &&
      !(park_return_o && park_return_fn_q != offer_fn);
  assign park_fn_o = park_return_o ? park_return_fn_q : offer_fn;
  assign take_fire = park_take_valid_o && park_take_ready_i;
  assign take_onehot = take_fire ? PARK_ENTRIES'(1) << offer_entry : '0;

  // The order list gives up its head at a take or a drain release of the PF
  logic side_release_valid;
  logic [SX_FN_W-1:0] side_release_fn;
  park_index_t side_release_entry;

  always_comb begin
    side_release_valid = 1'b0;
    side_release_fn = '0;
    side_release_entry = '0;
    for (int f = int'(FUNCTIONS) - 1; f >= 0; f--) begin
      if (ctl_i.drain[f] && (f == 0 ? order_count_q != '0 : answered_q[want_entry[f]])) begin
        side_release_valid = 1'b1;
        side_release_fn = SX_FN_W'(f);
        side_release_entry = want_entry[f];
      end
    end
    side_release_valid = side_release_valid && !taken_q;
  end

  assign release_onehot = side_drop ? PARK_ENTRIES'(1) << side_release_entry : '0;
  assign order_pop = (take_fire && offer_fn == '0) || (side_drop && side_release_fn == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
      live_q <= '0;
      answered_q <= '0;
      sent_q <= '0;
      taken_q <= 1'b0;
      taken_entry_q <= '0;
      rotate_q <= '0;
      park_return_o <= 1'b0;
      park_return_fn_q <= '0;
    end else if (clear_all) begin
      held_q <= '0;
      live_q <= '0;
      answered_q <= '0;
      sent_q <= '0;
      taken_q <= 1'b0;
      park_return_o <= 1'b0;
    end else begin
      park_return_o <= park_accept;
      if (park_accept) begin
        park_return_fn_q <= request_fn;
      end

      if (mailbox_push) begin
        held_q[entry_slot] <= 1'b1;
      end

      if (answer_release) begin
        held_q[mbx_answer_i.slot] <= 1'b0;
      end

      if (scan_release) begin
        held_q[scan_index_q] <= 1'b0;
      end

      // An entry is freed by the completion of its answer, by the drain
      // scan while unanswered, or by a drain release while answered. A park
      // can take the entry freed in the same cycle.
      live_q <= (live_q & ~park_done_onehot & ~(scan_release ? park_at_scan : '0) &
                 ~release_onehot) | (park_accept ? park_free_onehot : '0);
      answered_q <= (answered_q | answer_onehot) & ~take_onehot & ~release_onehot;
      sent_q <= (sent_q | (side_pop ? PARK_ENTRIES'(1) << taken_entry_q : '0)) &
          ~park_done_onehot & ~(park_accept ? park_free_onehot : '0);

      if (park_take_valid_o) begin
        rotate_q <= SX_FN_W'((32'(offer_fn) + 1) % FUNCTIONS);
      end

      if (take_fire) begin
        taken_q <= 1'b1;
        taken_entry_q <= offer_entry;
      end else if (side_pop) begin
        taken_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < int'(PARK_ENTRIES); e++) begin
      if (park_accept && park_free_onehot[e]) begin
        park_slot_q[e] <= request_slot;
      end
    end
  end

  // Parked slots per function
  always_comb begin
    parked_count_o = '0;
    fn_parked_o = '0;
    for (int e = 0; e < int'(PARK_ENTRIES); e++) begin
      parked_count_o = parked_count_o + PARK_W'(live_q[e]);
      fn_parked_o[park_fn[e]] = fn_parked_o[park_fn[e]] + PARK_W'(live_q[e]);
    end
  end

  // FIRMWARE OWNERSHIP
  // Each change of a held bit is reported in the first cycle the bit shows
  // it. A drain gives up every held slot without a report, because sx_dma
  // drops the admin slots of a function at its clear, by held_set_fn.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_clear_valid_o <= 1'b0;
    end else begin
      held_clear_valid_o <= answer_release && !clear_all;
    end
  end

  always_ff @(posedge clk) begin
    if (answer_release) begin
      held_clear_slot_o <= mbx_answer_i.slot;
    end
  end

  assign held_set_valid_o = mailbox_push_q;
  assign held_set_slot_o = slot_q[mailbox_target_q];
  assign held_set_fn_o = fn_q[mailbox_target_q];

  // DRAIN RELEASE
  // The first drain acknowledgement of a function gives every slot firmware
  // holds for it back to the free list without a CQE. A scan of the held
  // bits releases one slot per cycle, restarting when another function is
  // acknowledged, and answered parked commands of a draining function leave
  // the same way.
  always_comb begin
    for (int f = 0; f < int'(FUNCTIONS); f++) begin
      drain_ack[f] = fw_drain_ack_i[f] && ctl_i.drain[f] && !drain_acked_q[f];
    end
  end

  assign drain_ack_any = drain_ack != '0;
  assign scan_hit = scan_active_q && scan_data_q && held_q[scan_index_q] && scan_mask_q[slot_fn];
  assign scan_release = scan_hit && release_ready_i;
  assign scan_step = scan_active_q && scan_data_q && (!scan_hit || release_ready_i);
  assign side_drop = side_release_valid && !scan_hit && release_ready_i;
  assign scan_read_index = drain_ack_any ? '0 : (scan_step ? scan_index_q + 1'b1 : scan_index_q);

  assign release_valid_o = scan_hit || side_release_valid;
  assign release_slot_o = scan_hit ? scan_index_q : park_slot_q[side_release_entry];
  assign release_fn_o = scan_hit ? slot_fn : side_release_fn;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_active_q <= 1'b0;
      scan_index_q  <= '0;
      scan_mask_q   <= '0;
      drain_acked_q <= '0;
    end else if (clear_all) begin
      scan_active_q <= 1'b0;
      scan_index_q  <= '0;
      scan_mask_q   <= '0;
      drain_acked_q <= '0;
    end else begin
      drain_acked_q <= (drain_acked_q | drain_ack) & ~ctl_i.clear;
      if (drain_ack_any) begin
        scan_active_q <= 1'b1;
        scan_index_q  <= '0;
        scan_mask_q   <= (scan_active_q ? scan_mask_q : '0) | drain_ack;
      end else if (scan_step) begin
        scan_active_q <= scan_index_q != SX_SLOT_W'(SLOTS - 1);
        scan_index_q  <= scan_index_q + 1'b1;
      end
    end
  end

  // BUFFER STATE
  // Each buffer leaves through exactly one of a failed fetch, a mailbox pop,
  // a handled create, a collection at a drain acknowledgement, or the clear
  // of a function whose entry it was filling when its drain dropped the rest.
  logic discard;
  logic [BUFFERS-1:0] freed;
  logic [1:0] frees;

  assign discard = last_beat && entry_error;

  always_comb begin
    for (int b = 0; b < int'(BUFFERS); b++) begin
      freed[b] = (discard && target == buffer_t'(b)) ||
          (mbx_pop_i && mailbox_head == buffer_t'(b)) ||
          (create_pop && create_head == buffer_t'(b)) || collect[b] ||
          (state_q[b] == BUF_FILL && ctl_i.clear[fn_q[b]]);
    end
  end

  // A failed entry returns no room here, because sx_cmd returns it when it
  // drops the slot.
  assign frees = global_drain ? 2'd0 : 2'(freed[0]) + 2'(freed[1]) - 2'(discard);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < int'(BUFFERS); b++) begin
        state_q[b] <= BUF_FREE;
      end
      error_q <= '0;
    end else if (clear_all) begin
      for (int b = 0; b < int'(BUFFERS); b++) begin
        state_q[b] <= BUF_FREE;
      end
      error_q <= '0;
    end else begin
      for (int b = 0; b < int'(BUFFERS); b++) begin
        if (freed[b]) begin
          state_q[b] <= BUF_FREE;
          error_q[b] <= 1'b0;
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
      fn_q[target]   <= sqe_i.fn;
    end
  end

  // MAILBOX ROOM
  // Both buffers can be freed in one cycle, and sx_arb takes one return per
  // cycle, so the rest are owed.
  logic [1:0] owed_q;
  logic [2:0] owed_total;

  assign owed_total = 3'(owed_q) + 3'(frees);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= '0;
      mbx_room_free_o <= 1'b0;
    end else if (clear_all) begin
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
      !mbx_room_free_o && !park_return_o && !scan_active_q && !(park_request && FUNCTIONS > 1);

  logic unused_signals;
  assign unused_signals = ^{ctl_i, sqe_i.sqid, create_count, done_count, answer_rdata};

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

  a_answer_or_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      answer_release && release_valid_o && release_ready_i |-> mbx_answer_i.slot != release_slot_o);

  a_pop_with_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbx_pop_i |-> mbx_count_o != '0 && mailbox_out_valid);

  a_mailbox_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      mailbox_in_valid |-> mailbox_count_q != 2'd2 || !head_kept || !second_kept);

  a_mailbox_target :
  assert property (@(posedge clk) disable iff (!rst_n)
      mailbox_push_q |-> state_q[mailbox_target_q] == BUF_MAILBOX);

  a_mailbox_states :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(mailbox_count_q) == 32'(state_q[0] == BUF_MAILBOX) + 32'(state_q[1] == BUF_MAILBOX) -
      32'(mailbox_push_q));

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
  assert property (@(posedge clk) disable iff (!rst_n) park_accept |-> $onehot(park_free_onehot));

  for (genvar e = 0; e < int'(PARK_ENTRIES); e++) begin : g_park_held
    a_park_entry_held :
    assert property (@(posedge clk) disable iff (!rst_n) park_used[e] |-> held_q[park_slot_q[e]]);
  end

  a_push_not_held :
  assert property (@(posedge clk) disable iff (!rst_n) mailbox_push |-> !held_q[entry_slot]);

  a_parked_answer_direct :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbx_answer_valid_i && answer_parked |-> mbx_answer_ready_o);

  a_answered_live :
  assert property (@(posedge clk) disable iff (!rst_n) ((answered_q | sent_q) & ~live_q) == '0);

  a_order_count :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(order_count_q) == 32'($countones(
      answered_q[PF_PARKS-1:0]
  )));

  a_parked_done_counted :
  assert property (@(posedge clk) disable iff (!rst_n) parked_done |-> live_q[done_out.entry]);

  a_take_once :
  assert property (@(posedge clk) disable iff (!rst_n) taken_q |-> !park_take_valid_o);

  // With one function an offer holds until it is taken, as a valid/ready pair
  if (FUNCTIONS == 1) begin : g_take_held
    a_take_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        park_take_valid_o && !park_take_ready_i && !clear_all |=>
        ctl_i.drain[0] || !ctl_i.run[0] || (park_take_valid_o && $stable(
        offer_entry
    )));
  end

  a_park_fn_shared :
  assert property (@(posedge clk) disable iff (!rst_n)
      park_return_o && park_take_valid_o |-> park_return_fn_q == offer_fn);

  a_done_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid_o && !done_ready_i |=> done_valid_o && $stable(
      done_o
  ));
`endif

endmodule
