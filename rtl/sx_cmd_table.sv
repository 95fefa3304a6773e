// Command table, its read arbitration and dispatch to the FTL.
module sx_cmd_table
  import sx_pkg::*;
#(
    parameter sx_cfg_t CFG = SX_CFG,
    parameter type ftl_cmd_t = sx_ftl_cmd_t,
    parameter int unsigned ABORT_ENTRIES = SX_ABORT_ENTRIES,
    parameter int unsigned ABORT_INDEX_W = SX_ABORT_INDEX_W
) (
    input logic clk,
    input logic rst_n,
    input logic [SX_FN-1:0] run_i,
    input logic [SX_FN-1:0] drain_i,
    input logic drain_all_i,  // global drain
    input sx_sq_del_t sq_del_i,
    input logic [SX_FN_W-1:0] sq_del_fn_i,  // function of the deleting SQ
    input logic sq_del_fn_valid_i,

    // pending Aborts, compared at dispatch
    input logic [ABORT_ENTRIES-1:0] abort_valid_i,
    input logic [ABORT_ENTRIES-1:0][SX_QID_W-1:0] abort_sqid_i,
    input logic [ABORT_ENTRIES-1:0][15:0] abort_cid_i,
    input logic [ABORT_ENTRIES-1:0][SX_FN_W-1:0] abort_fn_i,
    output logic abort_hit_valid_o,
    output logic [ABORT_INDEX_W-1:0] abort_hit_o,

    // abort requests of one command from sx_adm
    input logic abort_req_valid_i,
    output logic abort_req_ready_o,
    input sx_ftl_cmd_t abort_req_i,

    // table write from the parser
    input logic write_valid_i,
    input logic [SX_SLOT_W-1:0] write_slot_i,
    input sx_cmd_entry_t write_entry_i,

    // slot queued for dispatch
    input logic queue_valid_i,
    input logic [SX_SLOT_W-1:0] queue_slot_i,
    input logic [SX_FN_W-1:0] queue_fn_i,

    // sx_prp reader
    input logic tbl_req_valid_i,
    output logic tbl_req_ready_o,
    input logic [SX_SLOT_W-1:0] tbl_req_slot_i,
    output logic tbl_rsp_valid_o,
    output sx_cmd_entry_t tbl_rsp_o,

    // FTL descriptors
    output logic ftl_cmd_valid_o,
    input logic ftl_cmd_ready_i,
    output ftl_cmd_t ftl_cmd_o,

    // queued slots released during a drain
    output logic drain_drop_valid_o,
    input logic drain_drop_ready_i,
    output logic [SX_SLOT_W-1:0] drain_drop_slot_o,
    output logic [SX_FN_W-1:0] drain_drop_fn_o,

    // queued commands ended at dispatch (deleted SQ or Abort)
    output logic kill_valid_o,
    input logic kill_ready_i,
    output logic [SX_SLOT_W-1:0] kill_slot_o,
    output logic kill_deleted_o,

    output logic [SX_FN-1:0] abort_owed_o,  // abort-all of the function not yet taken by the FTL
    output logic idle_o
);

  localparam int unsigned SLOTS = CFG.slots;
  localparam int unsigned SLOT_COUNT_W = $clog2(SLOTS + 1);
  localparam int unsigned OUT_DEPTH = 2;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned ENTRY_W = $bits(sx_cmd_entry_t);
  localparam int unsigned READ_PRP = 0;
  localparam int unsigned READ_DISPATCH = 1;
  localparam int unsigned FNS = SX_FN;

  typedef logic [SX_SLOT_W-1:0] slot_t;
  typedef logic [SX_FN_W-1:0] fn_t;

  function automatic logic [7:0] opcode_of(input sx_opclass_e opclass);
    case (opclass)
      SX_OP_WRITE: return SX_NVM_WRITE;
      SX_OP_READ: return SX_NVM_READ;
      SX_OP_WZ: return SX_NVM_WRITE_ZEROES;
      SX_OP_DSM: return SX_NVM_DSM;
      default: return SX_NVM_FLUSH;
    endcase
  endfunction

  // An array of 256 to 1,023 bits is widened to 1,024 bits, so the RAM
  // wrapper puts it in a macro instead of about four cells a bit of flops.
  function automatic int unsigned macro_width(input int unsigned width, input int unsigned depth);
    if (width * depth >= 256 && width * depth < 1024) begin
      return (1024 + depth - 1) / depth;
    end
    return width;
  endfunction

  // DISPATCH QUEUE
  // Deep enough for every slot, because the parser has no backpressure. Each
  // entry keeps the function, so a drain can drop it without a table read.
  typedef struct packed {
    fn_t   fn;
    slot_t slot;
  } queued_t;

  localparam int unsigned QUEUE_W = macro_width($bits(queued_t), SLOTS);

  typedef logic [QUEUE_W-1:0] queue_word_t;

  logic queue_in_ready;
  logic queue_out_valid;
  logic queue_pop;
  queued_t queue_entry;
  slot_t queue_head;
  fn_t queue_head_fn;
  queue_word_t queue_word;
  logic [SLOT_COUNT_W-1:0] queue_count;

  sx_fifo_ram #(
      .T    (queue_word_t),
      .DEPTH(SLOTS)
  ) u_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (1'b0),
      .in_valid_i (queue_valid_i),
      .in_ready_o (queue_in_ready),
      .in_data_i  (QUEUE_W'(queued_t'{fn: queue_fn_i, slot: queue_slot_i})),
      .out_valid_o(queue_out_valid),
      .out_ready_i(queue_pop),
      .out_data_o (queue_word),
      .count_o    (queue_count)
  );

  assign queue_entry = queued_t'(queue_word[$bits(queued_t)-1:0]);
  assign queue_head = queue_entry.slot;
  assign queue_head_fn = queue_entry.fn;

  // READ ARBITRATION
  // Parser writes always win the single port. A write burst lasts at most one
  // entry per busy fetch tag, so a reader waits a bounded number of cycles.
  logic [1:0] read_req;
  logic [1:0] read_gnt;
  logic read_gnt_valid;
  logic [0:0] read_gnt_idx;
  logic read_go;
  logic dispatch_req;
  logic dispatch_go;
  logic [1:0] inflight;
  logic [OUT_COUNT_W-1:0] out_count;
  logic out_in_ready;
  logic [OUT_COUNT_W-1:0] kill_count;
  logic special_pending;

  // Requests of our own to the FTL wait for the read pipeline to empty, so
  // dispatch holds off while one is pending.
  assign dispatch_req = queue_out_valid && run_i[queue_head_fn] && !drain_i[queue_head_fn] &&
      !special_pending &&
      (32'(out_count) + 32'(inflight) < OUT_DEPTH) && (32'(kill_count) + 32'(inflight) < OUT_DEPTH);

  assign read_req[READ_PRP] = tbl_req_valid_i;
  assign read_req[READ_DISPATCH] = dispatch_req;

  sx_rr_arb #(
      .N(2)
  ) u_read_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_i      (read_req),
      .advance_i  (read_go),
      .gnt_o      (read_gnt),
      .gnt_idx_o  (read_gnt_idx),
      .gnt_valid_o(read_gnt_valid)
  );

  assign read_go = read_gnt_valid && !write_valid_i;
  assign tbl_req_ready_o = read_gnt[READ_PRP] && !write_valid_i;
  assign dispatch_go = read_gnt[READ_DISPATCH] && !write_valid_i;

  assign drain_drop_valid_o = queue_out_valid && drain_i[queue_head_fn];
  assign drain_drop_slot_o = queue_head;
  assign drain_drop_fn_o = queue_head_fn;
  assign queue_pop = dispatch_go || (drain_drop_valid_o && drain_drop_ready_i);

  // TABLE RAM
  logic ram_enable;
  slot_t ram_addr;
  logic [ENTRY_W-1:0] ram_rdata;

  assign ram_enable = write_valid_i || read_go;
  assign ram_addr = write_valid_i ? write_slot_i : (read_gnt[READ_PRP] ? tbl_req_slot_i : queue_head);

  sx_ram_1p #(
      .WIDTH(ENTRY_W),
      .DEPTH(SLOTS)
  ) u_ram (
      .clk    (clk),
      .en_i   (ram_enable),
      .we_i   (write_valid_i),
      .addr_i (ram_addr),
      .wdata_i(write_entry_i),
      .rdata_o(ram_rdata)
  );

  // READ PIPELINE
  logic read_valid_q;
  logic read_dispatch_q;
  slot_t read_slot_q;
  logic rsp_valid_q;
  logic rsp_dispatch_q;
  slot_t rsp_slot_q;
  sx_cmd_entry_t rsp_entry_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
      read_dispatch_q <= 1'b0;
      rsp_valid_q <= 1'b0;
      rsp_dispatch_q <= 1'b0;
    end else begin
      read_valid_q <= read_go;
      read_dispatch_q <= dispatch_go;
      rsp_valid_q <= read_valid_q;
      rsp_dispatch_q <= read_valid_q && read_dispatch_q;
    end
  end

  always_ff @(posedge clk) begin
    if (read_go) begin
      read_slot_q <= queue_head;
    end
    if (read_valid_q) begin
      rsp_slot_q  <= read_slot_q;
      rsp_entry_q <= sx_cmd_entry_t'(ram_rdata);
    end
  end

  assign tbl_rsp_valid_o = rsp_valid_q && !rsp_dispatch_q;
  assign tbl_rsp_o = rsp_entry_q;
  assign inflight = 2'(read_valid_q && read_dispatch_q) + 2'(rsp_dispatch_q);

  // DISPATCH COMPARE
  // A command of a deleting SQ, or one named by a pending Abort, ends here
  // with a local status instead of going to the FTL. A hit on the descriptor
  // buffer below takes the one abort_hit of the cycle, and a read result that
  // loses it joins the buffer and is compared there again.
  logic [ABORT_ENTRIES-1:0] abort_match;
  logic [ABORT_INDEX_W-1:0] rsp_hit;
  logic deleted_match;
  logic kill;
  logic buffer_hit;
  logic [ABORT_INDEX_W-1:0] buffer_hit_abort;

  always_comb begin
    rsp_hit = '0;
    for (int e = int'(ABORT_ENTRIES) - 1; e >= 0; e--) begin
      abort_match[e] = abort_valid_i[e] && abort_fn_i[e] == rsp_entry_q.fn &&
          abort_sqid_i[e] == rsp_entry_q.sqid && abort_cid_i[e] == rsp_entry_q.cid;
      if (abort_match[e]) begin
        rsp_hit = ABORT_INDEX_W'(e);
      end
    end
  end

  assign deleted_match = sq_del_i.active && sq_del_i.sqid == rsp_entry_q.sqid;
  assign kill = rsp_dispatch_q && (deleted_match || ((|abort_match) && !buffer_hit));
  assign abort_hit_valid_o = buffer_hit || (rsp_dispatch_q && !deleted_match && (|abort_match));
  assign abort_hit_o = buffer_hit ? buffer_hit_abort : rsp_hit;

  typedef struct packed {
    slot_t slot;
    logic  deleted;
  } kill_t;

  kill_t kill_in;
  kill_t kill_out;
  logic kill_in_ready;
  logic kill_push;
  logic head_kill;
  ftl_cmd_t out_head;

  assign kill_push = kill || head_kill;
  assign kill_in = kill ?
      '{slot: rsp_slot_q, deleted: deleted_match} :
      '{slot: out_head.slot, deleted: 1'b0};

  sx_fifo #(
      .T    (kill_t),
      .DEPTH(OUT_DEPTH)
  ) u_kill (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (1'b0),
      .in_valid_i (kill_push),
      .in_ready_o (kill_in_ready),
      .in_data_i  (kill_in),
      .out_valid_o(kill_valid_o),
      .out_ready_i(kill_ready_i),
      .out_data_o (kill_out),
      .count_o    (kill_count)
  );

  assign kill_slot_o = kill_out.slot;
  assign kill_deleted_o = kill_out.deleted;

  // ABORT REQUESTS TO THE FTL
  // The FTL gets one abort-all when the drain of a function starts, or one
  // for every function when a global drain starts, and one abort-SQ when a
  // delete starts, each after every descriptor already read from the table,
  // so no command it is asked about can follow the request. Dispatch never
  // reads a command of a draining function, so none follows its abort-all.
  // Drains can start together or while an abort-all waits, so each function
  // keeps its own pending bit. A global drain replaces them all.
  logic [FNS-1:0] drain_q;
  logic drain_all_q;
  logic [FNS-1:0] drain_start;
  logic all_start;
  sx_sq_del_t del_q;
  logic [FNS-1:0] abort_pending_q;
  logic all_pending_q;
  logic abort_pending;
  fn_t abort_fn;
  logic [FNS-1:0] abort_sent;
  logic sq_pending_q;
  logic [SX_QID_W-1:0] sq_pending_sqid_q;
  logic special_slot;
  logic abort_push;
  logic sq_push;
  logic req_push;

  // With one function every drain is a drain of function 0. Function bits
  // that rise during a global drain are covered by its abort-all.
  logic function_drains;

  assign drain_start = drain_i & ~drain_q;
  assign all_start = (FNS > 1) && drain_all_i && !drain_all_q;
  assign function_drains = (FNS == 1) || !drain_all_i;
  assign abort_pending = all_pending_q || (abort_pending_q != '0);

  always_comb begin
    abort_fn = '0;
    for (int f = int'(FNS) - 1; f >= 0; f--) begin
      if (abort_pending_q[f]) begin
        abort_fn = fn_t'(f);
      end
    end
    abort_sent = '0;
    if (abort_push && !all_pending_q) begin
      abort_sent[abort_fn] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_q <= '0;
      drain_all_q <= 1'b0;
      del_q <= '0;
      abort_pending_q <= '0;
      all_pending_q <= 1'b0;
      sq_pending_q <= 1'b0;
      sq_pending_sqid_q <= '0;
    end else begin
      drain_q <= drain_i;
      drain_all_q <= drain_all_i;
      del_q <= sq_del_i;
      if (all_start) begin
        all_pending_q   <= 1'b1;
        abort_pending_q <= '0;
      end else begin
        if (abort_push && all_pending_q) begin
          all_pending_q <= 1'b0;
        end
        abort_pending_q <= (abort_pending_q & ~abort_sent) | (function_drains ? drain_start : '0);
      end
      if (sq_del_i.active && !(del_q.active && del_q.sqid == sq_del_i.sqid)) begin
        sq_pending_q <= 1'b1;
        sq_pending_sqid_q <= sq_del_i.sqid;
      end else if (sq_push) begin
        sq_pending_q <= 1'b0;
      end
    end
  end

  // A kind-1 request waits until every slot that was in the dispatch queue
  // when it arrived has been read and compared with the Abort table. Sent
  // any earlier, the FTL could answer not found and end the Abort while its
  // command still waits in the queue. The count is taken in a cycle without
  // dispatch, and a drain drop of another function in that cycle is left out
  // of it.
  logic req_armed_q;
  logic [SLOT_COUNT_W-1:0] req_ahead_q;
  logic req_due;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_armed_q <= 1'b0;
      req_ahead_q <= '0;
    end else if (!abort_req_valid_i || req_push) begin
      req_armed_q <= 1'b0;
    end else if (!req_armed_q) begin
      req_armed_q <= 1'b1;
      req_ahead_q <= queue_count - SLOT_COUNT_W'(queue_pop);
    end else if (queue_pop && req_ahead_q != '0) begin
      req_ahead_q <= req_ahead_q - 1'b1;
    end
  end

  assign req_due = abort_req_valid_i && (!req_armed_q || req_ahead_q == '0);
  assign special_pending = abort_pending || sq_pending_q || req_due;
  assign special_slot = inflight == '0 && out_in_ready;
  assign abort_push = abort_pending && special_slot;
  assign sq_push = sq_pending_q && sq_del_fn_valid_i && !abort_pending && special_slot;
  assign req_push = abort_req_valid_i && req_armed_q && req_ahead_q == '0 && !abort_pending &&
      !sq_pending_q && special_slot;
  assign abort_req_ready_o = req_push;

  // FTL DESCRIPTOR
  ftl_cmd_t out_cmd;
  logic out_push;

  always_comb begin
    out_cmd = '0;
    if (abort_push) begin
      out_cmd.kind = SX_FTL_ABORT_ALL;
      out_cmd.fn = all_pending_q ? '0 : abort_fn;
      out_cmd.all_fn = all_pending_q;
    end else if (sq_push) begin
      out_cmd.kind = SX_FTL_ABORT_SQ;
      out_cmd.fn   = sq_del_fn_i;
      out_cmd.sqid = sq_pending_sqid_q;
    end else if (req_push) begin
      out_cmd.kind = SX_FTL_ABORT_CMD;
      out_cmd.fn   = abort_req_i.fn;
      out_cmd.slot = abort_req_i.slot;
      out_cmd.sqid = abort_req_i.sqid;
      out_cmd.cid  = abort_req_i.cid;
    end else begin
      out_cmd.kind = SX_FTL_CMD;
      out_cmd.fn = rsp_entry_q.fn;
      out_cmd.slot = rsp_slot_q;
      out_cmd.sqid = rsp_entry_q.sqid;
      out_cmd.cid = rsp_entry_q.cid;
      out_cmd.opcode = opcode_of(rsp_entry_q.opclass);
      out_cmd.ns = rsp_entry_q.ns;
      out_cmd.slba = rsp_entry_q.slba;
      out_cmd.nlb = rsp_entry_q.nlb;
      out_cmd.attr = rsp_entry_q.attr;
    end
  end

  assign out_push = (rsp_dispatch_q && !kill) || abort_push || sq_push || req_push;

  // DESCRIPTOR BUFFER
  // Every command behind the head is compared with the Abort table each
  // cycle, and a match marks it. A marked head is never offered to the FTL
  // and leaves through the kill FIFO. The head that is offered cannot be
  // marked, because valid may not fall before ready, so it counts as taken by
  // the FTL and gets the kind-1 request like any command the FTL holds.
  //
  // With several functions the table has 11 entries, and a second bank of
  // comparators for the buffer costs more than the unit can afford. There a
  // command is compared once, at its table read, and an Abort that arrives
  // later finds it at the FTL, which its kind-1 request follows.
  localparam int unsigned OUT_PTR_W = $clog2(OUT_DEPTH);
  localparam bit BUFFER_COMPARE = (FNS == 1);

  ftl_cmd_t out_mem_q[OUT_DEPTH];
  logic [OUT_DEPTH-1:0] out_mark_q;
  logic [OUT_PTR_W-1:0] out_head_q;
  logic [OUT_PTR_W-1:0] out_tail_q;
  logic [OUT_COUNT_W-1:0] out_count_q;
  logic out_head_marked;
  logic out_pop;
  logic [OUT_PTR_W-1:0] buffer_hit_index;

  assign out_head = out_mem_q[out_head_q];
  assign out_head_marked = out_count_q != '0 && out_mark_q[out_head_q];
  assign out_in_ready = out_count_q != OUT_COUNT_W'(OUT_DEPTH);
  assign out_count = out_count_q;

  // Room for the reads in flight stays reserved in the kill FIFO.
  assign head_kill = out_head_marked && !kill && (32'(kill_count) + 32'(inflight) < OUT_DEPTH);
  assign out_pop = (ftl_cmd_valid_o && ftl_cmd_ready_i) || head_kill;

  always_comb begin
    logic [OUT_PTR_W-1:0] index;
    buffer_hit = 1'b0;
    buffer_hit_index = '0;
    buffer_hit_abort = '0;
    for (int position = int'(OUT_DEPTH) - 1; position >= 1; position--) begin
      index = out_head_q + OUT_PTR_W'(position);
      if (BUFFER_COMPARE && position < int'(out_count_q) && !out_mark_q[index] &&
          out_mem_q[index].kind == SX_FTL_CMD) begin
        for (int e = int'(ABORT_ENTRIES) - 1; e >= 0; e--) begin
          if (abort_valid_i[e] && abort_fn_i[e] == out_mem_q[index].fn &&
              abort_sqid_i[e] == out_mem_q[index].sqid &&
              abort_cid_i[e] == out_mem_q[index].cid) begin
            buffer_hit = 1'b1;
            buffer_hit_index = index;
            buffer_hit_abort = ABORT_INDEX_W'(e);
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_mark_q  <= '0;
      out_head_q  <= '0;
      out_tail_q  <= '0;
      out_count_q <= '0;
    end else begin
      if (out_pop) begin
        out_mark_q[out_head_q] <= 1'b0;
        out_head_q <= out_head_q + 1'b1;
      end
      if (buffer_hit) begin
        out_mark_q[buffer_hit_index] <= 1'b1;
      end
      if (out_push) begin
        out_mark_q[out_tail_q] <= 1'b0;
        out_tail_q <= out_tail_q + 1'b1;
      end
      out_count_q <= out_count_q + OUT_COUNT_W'(out_push) - OUT_COUNT_W'(out_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (out_push) begin
      out_mem_q[out_tail_q] <= out_cmd;
    end
  end

  assign ftl_cmd_valid_o = out_count_q != '0 && !out_mark_q[out_head_q];

  // ABORT-ALLS OWED
  // The drain of one function ends on its own counts, so it also waits here
  // until the FTL has taken its abort-all.
  always_comb begin
    logic [OUT_PTR_W-1:0] index;
    abort_owed_o = abort_pending_q | {FNS{all_pending_q}};
    for (int position = 0; position < int'(OUT_DEPTH); position++) begin
      index = out_head_q + OUT_PTR_W'(position);
      if (position < int'(out_count_q) && out_mem_q[index].kind == SX_FTL_ABORT_ALL) begin
        if (out_mem_q[index].all_fn) begin
          abort_owed_o = '1;
        end else begin
          abort_owed_o[out_mem_q[index].fn] = 1'b1;
        end
      end
    end
  end
  assign ftl_cmd_o = out_head;

  // IDLE
  // The first drain cycle counts as busy, because the abort-all it starts is
  // only pending from the next cycle.
  assign idle_o = !queue_out_valid && !read_valid_q && !rsp_valid_q && out_count_q == '0 &&
      !abort_pending && !sq_pending_q && !kill_valid_o && drain_start == '0 && !all_start;

  logic unused_signals;
  assign unused_signals = ^{read_gnt_idx, queue_word, rsp_entry_q.psdt, rsp_entry_q.dptr,
                            abort_req_i};

`ifndef SYNTHESIS
  // ASSERTIONS
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) queue_valid_i |-> queue_in_ready);

  a_port_shared :
  assert property (@(posedge clk) disable iff (!rst_n) !(write_valid_i && read_go));

  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_dispatch_q |-> out_in_ready);

  a_kill_room :
  assert property (@(posedge clk) disable iff (!rst_n) kill_push |-> kill_in_ready);

  a_out_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) out_push |-> out_in_ready);

  a_count_without_dispatch :
  assert property (@(posedge clk) disable iff (!rst_n)
      abort_req_valid_i && !req_armed_q |-> !dispatch_go);

  // No command of a function enters the descriptor buffer behind the
  // abort-all of its drain.
  logic [FNS-1:0] aborted_sim;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aborted_sim <= '0;
    end else begin
      aborted_sim <= (aborted_sim & drain_i) | (abort_push ? (all_pending_q ? drain_i : abort_sent) : '0);
    end
  end

  a_no_command_after_abort_all :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_dispatch_q && !kill |-> !aborted_sim[rsp_entry_q.fn]);

  a_mark_not_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
      buffer_hit |-> buffer_hit_index != out_head_q);

  a_special_alone :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {rsp_dispatch_q && !kill, abort_push, sq_push, req_push}
  ));

  a_kill_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      kill_valid_o && !kill_ready_i |=> kill_valid_o && $stable(
      kill_out
  ));

  a_dispatch_opclass :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_dispatch_q |-> rsp_entry_q.opclass inside {SX_OP_FLUSH, SX_OP_WRITE, SX_OP_READ,
                                                     SX_OP_WZ, SX_OP_DSM});

  a_ftl_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      ftl_cmd_valid_o && !ftl_cmd_ready_i |=> ftl_cmd_valid_o && $stable(
      ftl_cmd_o
  ));
`endif

endmodule
