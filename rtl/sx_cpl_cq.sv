// CQ configuration, tail and phase, and the head doorbell check.
module sx_cpl_cq
  import sx_pkg::*;
#(
    parameter sx_cfg_t CFG = SX_CFG
) (
    input logic clk,
    input logic rst_n,

    input sx_ctl_t    ctl_i,
    input sx_fw_cfg_t fw_cfg_i,
    input sx_qcfg_t   admin_cq_cfg_i,
    input logic       cq_cfg_valid_i,
    input sx_qcfg_t   cq_cfg_i,

    // entry taken by a CQE at pop
    input  logic                                           alloc_valid_i,
    input  logic [$clog2(CFG.io_queues+CFG.functions)-1:0] alloc_cq_i,
    output logic [          $clog2(CFG.queue_entries)-1:0] alloc_entry_o,
    output logic                                           alloc_phase_o,
    output logic                                           alloc_exists_o,
    output logic [                            SX_FN_W-1:0] alloc_fn_o,

    // CQs whose function lets their completions be popped (run or drain)
    output logic [CFG.io_queues+CFG.functions-1:0] cq_open_o,

    // queue fields for the CQE build, a cycle after the read
    input  logic                                           field_read_i,
    input  logic [$clog2(CFG.io_queues+CFG.functions)-1:0] field_cq_i,
    output logic [                CFG.host_addr_bits-1:12] field_base_o,
    output logic [           $clog2(CFG.msix_vectors)-1:0] field_vector_o,
    output logic                                           field_ien_o,

    // CQE write issued, with the entry from its pop
    input logic                                           post_valid_i,
    input logic [$clog2(CFG.io_queues+CFG.functions)-1:0] post_cq_i,
    input logic [          $clog2(CFG.queue_entries)-1:0] post_entry_i,

    // head doorbell with the CQ it names
    input logic                                                   cq_db_valid_i,
    input sx_doorbell_t                                           cq_db_i,
    input logic         [$clog2(CFG.io_queues+CFG.functions)-1:0] cq_db_cq_i,

    // oldest entry of the doorbell's CQ still waiting to be written
    input logic                                 unposted_hit_i,
    input logic [$clog2(CFG.queue_entries)-1:0] unposted_entry_i,

    output logic       credit_valid_o,
    output sx_credit_t credit_o,

    output logic      ev_valid_o,
    output sx_event_t ev_o,

    output logic busy_o
);

  localparam int unsigned F = CFG.functions;
  localparam int unsigned QUEUES = CFG.io_queues + 1;
  localparam int unsigned QID_W = $clog2(QUEUES);
  localparam int unsigned CQS = CFG.io_queues + F;  // admin CQs first, then I/O CQ q at q + F - 1
  localparam int unsigned CQ_W = $clog2(CQS);
  localparam int unsigned IDX_W = $clog2(CFG.queue_entries);
  localparam int unsigned VEC_W = $clog2(CFG.msix_vectors);
  localparam int unsigned BASE_W = CFG.host_addr_bits - 12;

  typedef logic [QID_W-1:0] qid_t;
  typedef logic [CQ_W-1:0] cq_t;
  typedef logic [SX_FN_W-1:0] fn_t;
  typedef logic [IDX_W-1:0] idx_t;
  typedef logic [IDX_W:0] count_t;

  // With one function a stray function bit is taken as function 0, so it
  // never selects past the per-function vectors
  function automatic fn_t fn_of(input logic [SX_FN_W-1:0] fn);
    return (F == 1) ? '0 : fn;
  endfunction

  // Doorbell number the host wrote: the CQID local to its function
  function automatic logic [SX_QID_W-1:0] local_qid(input logic [SX_QID_W-1:0] qid, input fn_t fn);
    if (F == 1 || qid == '0) return qid;
    return qid - fw_cfg_i.fn[fn].sq_base + 1'b1;
  endfunction

  function automatic cq_t cq_index(input logic [SX_FN_W-1:0] fn, input logic [SX_QID_W-1:0] qid);
    if (qid == '0) return (F == 1) ? '0 : cq_t'(fn);
    return cq_t'(qid) + cq_t'(F - 1);
  endfunction

  typedef struct packed {
    logic [BASE_W-1:0] base;
    logic [VEC_W-1:0]  vector;
    logic              ien;
  } fields_t;

  typedef struct packed {logic [BASE_W-1:0] base;} admin_fields_t;

  // One-hot CQ select from two partial decodes, so the per-CQ enables share
  // their gates
  localparam int unsigned CQ_LOW_W = CQ_W / 2;
  localparam int unsigned CQ_HIGH_W = CQ_W - CQ_LOW_W;

  function automatic logic [CQS-1:0] cq_decode(input cq_t cq, input logic enable);
    logic [2**CQ_LOW_W-1:0] low;
    logic [2**CQ_HIGH_W-1:0] high;
    logic [CQS-1:0] result;
    for (int i = 0; i < 2 ** CQ_LOW_W; i++) begin
      low[i] = (cq[CQ_LOW_W-1:0] == CQ_LOW_W'(i));
    end
    for (int i = 0; i < 2 ** CQ_HIGH_W; i++) begin
      high[i] = enable && (cq[CQ_W-1:CQ_LOW_W] == CQ_HIGH_W'(i));
    end
    for (int c = 0; c < int'(CQS); c++) begin
      result[c] = high[c>>CQ_LOW_W] && low[c%(2**CQ_LOW_W)];
    end
    return result;
  endfunction

  // Distance from origin to target along a ring of size + 1 entries
  function automatic count_t ring_distance(idx_t origin, idx_t target, idx_t size);
    count_t forward;
    forward = count_t'(target) - count_t'(origin);
    if (target < origin) begin
      forward = forward + count_t'(size) + 1'b1;
    end
    return forward;
  endfunction

  function automatic idx_t ring_next(idx_t index, idx_t size);
    return (index == size) ? '0 : index + 1'b1;
  endfunction

  // CONFIGURATION UPDATE
  // An admin CQ is loaded by the start pulse of its function and an I/O CQ
  // by sx_adm. Both can come in one cycle for different functions, so each
  // has its own path and its own fields RAM.
  logic [  F-1:0] admin_hit;
  logic           admin_load;
  fn_t            admin_fn;
  logic           io_hit;
  logic           io_create;
  cq_t            io_cq;
  logic [CQS-1:0] io_select;
  logic [CQS-1:0] cfg_touch;

  always_comb begin
    admin_hit  = ctl_i.start;
    admin_load = (ctl_i.start != '0);
    admin_fn   = '0;
    for (int f = 0; f < int'(F); f++) begin
      if (ctl_i.start[f]) admin_fn = fn_t'(f);
    end
    io_hit = cq_cfg_valid_i && (cq_cfg_i.qid != '0) && 32'(cq_cfg_i.qid) < QUEUES;
    io_create = cq_cfg_i.create;
    io_cq = cq_index(cq_cfg_i.fn, cq_cfg_i.qid);
    io_select = cq_decode(io_cq, io_hit);
    for (int c = 0; c < int'(CQS); c++) begin
      cfg_touch[c] = (c < int'(F) && admin_hit[c]) || io_select[c];
    end
  end

  // cfg_touch of one CQ, without a read mux over every CQ
  function automatic logic touched(input cq_t cq);
    return (32'(cq) < F && admin_hit[fn_of(SX_FN_W'(cq))]) || (io_hit && io_cq == cq);
  endfunction

  // PER-CQ STATE
  // The posted tail is not kept. It is the oldest entry of the CQ still in
  // the CQE queue, or the allocation tail when the queue holds none. On the
  // client the I/O CQ sizes sit in RAMs (see SIZE RAMS), so size_q holds the
  // admin CQs only.
  localparam bit SIZE_IN_RAM = (CFG.io_queues >= 64);
  localparam int unsigned SIZE_FLOPS = SIZE_IN_RAM ? F : CQS;
  localparam int unsigned SIZE_INDEX_W = (SIZE_FLOPS > 1) ? $clog2(SIZE_FLOPS) : 1;

  logic [CQS-1:0] valid_q;
  idx_t size_q[SIZE_FLOPS];
  idx_t alloc_tail_q[CQS];  // next entry handed to a CQE
  logic [CQS-1:0] alloc_phase_q;
  logic [CQS-1:0] head_zero_q;  // head is 0 since the create, not yet in the RAM
  logic [CQS-1:0] tail_zero_q;  // allocation tail is 0 since the create
  fn_t io_fn_q[F:CQS-1];  // function of each I/O CQ, set at its create

  // FUNCTION OF EACH CQ
  // The pick skips CQs whose function neither runs nor drains, so they wait
  // on their lists without holding the queue behind them. A clear of a
  // function deletes its CQs while other functions run.
  fn_t cq_fn[CQS];
  logic [F-1:0] fn_open;
  logic [CQS-1:0] cq_clear;

  assign fn_open = ctl_i.run | ctl_i.drain;

  always_comb begin
    for (int c = 0; c < int'(CQS); c++) begin
      cq_fn[c] = (c < int'(F)) ? fn_t'(c) : fn_of(io_fn_q[c]);
      cq_open_o[c] = fn_open[cq_fn[c]];
      cq_clear[c] = ctl_i.clear[cq_fn[c]];
    end
  end

  // LOOKUPS
  // The pop and the doorbell read the per-CQ flops through a one-hot select
  // and an AND-OR, which takes fewer cells than a mux tree for every bit.
  logic [CQS-1:0] pop_select;
  logic [CQS-1:0] db_select;
  idx_t           pop_tail;
  fn_t            pop_fn;
  idx_t           db_alloc_tail;

  always_comb begin
    pop_select = cq_decode(alloc_cq_i, 1'b1);
    db_select = cq_decode(cq_db_cq_i, 1'b1);
    pop_tail = '0;
    pop_fn = '0;
    db_alloc_tail = '0;
    for (int c = 0; c < int'(CQS); c++) begin
      pop_tail = pop_tail | (alloc_tail_q[c] & {IDX_W{pop_select[c] && !tail_zero_q[c]}});
      pop_fn = pop_fn | (cq_fn[c] & {SX_FN_W{pop_select[c]}});
      db_alloc_tail = db_alloc_tail | (alloc_tail_q[c] & {IDX_W{db_select[c] && !tail_zero_q[c]}});
    end
  end

  // HOST HEAD RAMS
  // The heads are read by the doorbell and written by its commit only. A
  // create marks the head zero in flops instead of writing, so each RAM has
  // one writer. The admin heads have a small RAM of their own, so the I/O
  // RAM stays as deep as the I/O queues. The client I/O word is padded to 16
  // bits, so the 64-entry array reaches the macro threshold of the RAM
  // wrapper.
  localparam int unsigned HEAD_W = (CFG.io_queues >= 64 && IDX_W < 16) ? 16 : IDX_W;
  localparam int unsigned HEAD_ADDR_W = (CFG.io_queues > 1) ? $clog2(CFG.io_queues) : 1;
  localparam int unsigned ADMIN_ADDR_W = (F > 1) ? $clog2(F) : 1;

  logic   [HEAD_W-1:0] head_rdata;
  logic   [ IDX_W-1:0] admin_head_rdata;
  logic                head_write;

  // DOORBELL STAGES
  logic                check_valid_q;
  idx_t                check_size;  // flops or the size RAM
  idx_t                db_tail;
  cq_t                 check_cq_q;
  qid_t                check_qid_q;
  fn_t                 check_fn_q;
  logic   [      15:0] check_value_q;
  logic                check_exists_q;
  idx_t                check_size_q;
  idx_t                check_head;  // from the RAM, after the forwards
  idx_t                check_tail_q;
  logic                check_ok;
  logic                check_touched;
  logic                check_commit;
  count_t              check_released;
  count_t              check_posted;
  idx_t                check_new_head;

  cq_t                 db_cq;
  logic                db_known;
  logic                db_admin;

  assign db_cq    = cq_db_cq_i;
  assign db_known = (32'(cq_db_i.qid) < QUEUES);
  assign db_admin = (cq_db_i.qid == '0);

  // Capture the queue state of the doorbell cycle, so that a CQE posted in
  // that cycle does not count. A head committed by the previous doorbell to
  // the same CQ is forwarded, since the RAM read of this cycle misses it.
  logic check_head_forward_q;
  idx_t check_head_forward_value_q;
  logic check_head_zero_q;
  logic check_head_admin_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_valid_q <= 1'b0;
      check_cq_q <= '0;
      check_qid_q <= '0;
      check_fn_q <= '0;
      check_value_q <= '0;
      check_exists_q <= 1'b0;
      check_size_q <= '0;
      check_tail_q <= '0;
      check_head_forward_q <= 1'b0;
      check_head_forward_value_q <= '0;
      check_head_zero_q <= 1'b0;
      check_head_admin_q <= 1'b0;
    end else begin
      check_valid_q <= cq_db_valid_i && !ctl_i.clear[fn_of(cq_db_i.fn)];
      if (cq_db_valid_i) begin
        check_cq_q <= db_cq;
        check_qid_q <= qid_t'(cq_db_i.qid);
        check_fn_q <= fn_of(cq_db_i.fn);
        check_value_q <= cq_db_i.value;
        check_exists_q <= db_known && |(valid_q & db_select) && !touched(db_cq);
        check_size_q <= db_known ? size_q[SIZE_INDEX_W'(db_cq)] : '0;
        check_tail_q <= !db_known ? '0 : (unposted_hit_i ? unposted_entry_i : db_tail);
        check_head_forward_q <= check_commit && check_cq_q == db_cq;
        check_head_forward_value_q <= check_new_head;
        check_head_zero_q <= !db_known || |(head_zero_q & db_select);
        check_head_admin_q <= db_admin;
      end
    end
  end

  sx_ram_1r1w #(
      .WIDTH(HEAD_W),
      .DEPTH(CFG.io_queues)
  ) u_head (
      .clk    (clk),
      .we_i   (head_write && !check_head_admin_q),
      .waddr_i(HEAD_ADDR_W'(check_qid_q - 1'b1)),
      .wdata_i(HEAD_W'(check_new_head)),
      .wmask_i({HEAD_W{1'b1}}),
      .re_i   (cq_db_valid_i && db_known && !db_admin),
      .raddr_i(HEAD_ADDR_W'(cq_db_i.qid - 1'b1)),
      .rdata_o(head_rdata)
  );

  sx_ram_1r1w #(
      .WIDTH(IDX_W),
      .DEPTH(F)
  ) u_admin_head (
      .clk    (clk),
      .we_i   (head_write && check_head_admin_q),
      .waddr_i(ADMIN_ADDR_W'(check_cq_q)),
      .wdata_i(check_new_head),
      .wmask_i({IDX_W{1'b1}}),
      .re_i   (cq_db_valid_i && db_admin),
      .raddr_i(ADMIN_ADDR_W'(db_cq)),
      .rdata_o(admin_head_rdata)
  );

  always_comb begin
    check_head = idx_t'(head_rdata);
    if (check_head_admin_q) check_head = admin_head_rdata;
    if (check_head_zero_q) check_head = '0;
    if (check_head_forward_q) check_head = check_head_forward_value_q;
  end

  // The new head must lie between the current head and the tail, both
  // inclusive. A head at or past the size is invalid.
  assign check_new_head = idx_t'(check_value_q);
  assign check_released = ring_distance(check_head, check_new_head, check_size);
  assign check_posted = ring_distance(check_head, check_tail_q, check_size);
  assign check_ok = check_exists_q && (check_value_q[15:IDX_W] == '0) &&
      (check_new_head <= check_size) && (check_released <= check_posted);
  assign check_touched = touched(check_cq_q);
  assign check_commit = check_valid_q && check_ok && !check_touched && !ctl_i.clear[check_fn_q];
  assign head_write = check_commit;

  // CREDIT AND EVENT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_valid_o <= 1'b0;
      credit_o <= '0;
      ev_valid_o <= 1'b0;
      ev_o <= '0;
    end else begin
      credit_valid_o <= check_commit && (check_released != '0);
      ev_valid_o <= check_valid_q && !check_commit;
      if (check_commit) begin
        credit_o.fn    <= SX_FN_W'(check_fn_q);
        credit_o.cqid  <= SX_QID_W'(check_qid_q);
        credit_o.count <= (SX_QIDX_W + 1)'(check_released);
      end
      if (check_valid_q && !check_commit) begin
        ev_o.fn     <= SX_FN_W'(check_fn_q);
        ev_o.code   <= SX_EV_CQ_DOORBELL;
        ev_o.detail <= check_exists_q;
        ev_o.qid    <= local_qid(SX_QID_W'(check_qid_q), check_fn_q);
        ev_o.info   <= check_value_q;
      end
    end
  end

  // QUEUE FIELDS
  // Base, vector and IEN are needed only once per CQE, so they sit in RAMs
  // read at the CQE's turn. The admin CQs have a RAM of their own, so the I/O
  // RAM stays as deep as the I/O queues and the start of one function can
  // meet the create of another. The boot build makes the I/O RAM deeper than
  // needed to reach the macro threshold, because there a macro costs far
  // fewer cells than the same array in flops.
  // The admin RAM keeps only the base, so its word fits one 32 x 46 macro on
  // the client build. The vector of an admin CQ is the first of its function
  // and IEN is set when the function has vectors. Both are read from the
  // resource registers, which cannot change while the function is enabled.
  localparam int unsigned FIELDS_W = $bits(fields_t);
  localparam int unsigned MACRO_MIN_BITS = 1024;
  localparam bit PAD_TO_MACRO = (CFG.slots == 64);
  localparam int unsigned FIELDS_FILL = PAD_TO_MACRO ? (MACRO_MIN_BITS + FIELDS_W - 1) / FIELDS_W : 0;
  localparam int unsigned FIELDS_DEPTH = (CFG.io_queues > FIELDS_FILL) ? CFG.io_queues : FIELDS_FILL;
  localparam int unsigned FIELDS_ADDR_W = $clog2(FIELDS_DEPTH);

  localparam int unsigned ADMIN_FIELDS_W = $bits(admin_fields_t);
  localparam int unsigned ADMIN_DEPTH = sx_ram_depth(ADMIN_FIELDS_W, F);
  localparam int unsigned ADMIN_FIELDS_ADDR_W = (ADMIN_DEPTH > 1) ? $clog2(ADMIN_DEPTH) : 1;

  logic                              fields_write;
  fields_t                           fields_wdata;
  fields_t                           fields_rdata;
  admin_fields_t                     admin_wdata;
  admin_fields_t                     admin_rdata;
  logic                              field_admin_q;
  fn_t                               field_fn_q;
  logic          [FIELDS_ADDR_W-1:0] fields_waddr;
  logic          [FIELDS_ADDR_W-1:0] fields_raddr;

  // A delete writes zeros, so the vector and IEN of a deleted CQ are gone.
  // A create that meets a clear of its function is written as well, which is
  // harmless because the CQ does not become valid.
  assign fields_write = io_hit;
  assign fields_wdata = io_create ?
      '{base: cq_cfg_i.base, vector: VEC_W'(cq_cfg_i.vector), ien: cq_cfg_i.ien}
      : '0;
  assign fields_waddr = FIELDS_ADDR_W'(cq_cfg_i.qid - 1'b1);
  assign fields_raddr = FIELDS_ADDR_W'(field_cq_i - cq_t'(F));
  assign admin_wdata = '{base: admin_cq_cfg_i.base};

  sx_ram_1r1w #(
      .WIDTH(FIELDS_W),
      .DEPTH(FIELDS_DEPTH)
  ) u_fields (
      .clk    (clk),
      .we_i   (fields_write),
      .waddr_i(fields_waddr),
      .wdata_i(fields_wdata),
      .wmask_i({FIELDS_W{1'b1}}),
      .re_i   (field_read_i && (32'(field_cq_i) >= F)),
      .raddr_i(fields_raddr),
      .rdata_o(fields_rdata)
  );

  sx_ram_1r1w #(
      .WIDTH(ADMIN_FIELDS_W),
      .DEPTH(ADMIN_DEPTH)
  ) u_admin_fields (
      .clk    (clk),
      .we_i   (admin_load && !ctl_i.clear[admin_fn]),
      .waddr_i(ADMIN_FIELDS_ADDR_W'(admin_fn)),
      .wdata_i(admin_wdata),
      .wmask_i({ADMIN_FIELDS_W{1'b1}}),
      .re_i   (field_read_i && (32'(field_cq_i) < F)),
      .raddr_i(ADMIN_FIELDS_ADDR_W'(field_cq_i)),
      .rdata_o(admin_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      field_admin_q <= 1'b0;
      field_fn_q <= '0;
    end else if (field_read_i) begin
      field_admin_q <= (32'(field_cq_i) < F);
      field_fn_q <= fn_of(SX_FN_W'(field_cq_i));
    end
  end

  // SIZE RAMS
  // On the client the I/O CQ sizes sit in two RAMs written at create, one
  // read at pop and one at the head doorbell. The word is padded to 16 bits
  // to reach the macro threshold, and the CQ index modulo the I/O queue count
  // (a power of two) is the address. The pop's read returns a cycle later, so
  // the tail advance of a pop is applied then, and a doorbell in that cycle
  // takes the advanced tail. A CQ is popped at most every other cycle, so its
  // next pop sees the advanced tail.
  // The create is written a cycle late from flops, because its decode would
  // otherwise drive some forty macro write pins. The mask is the write enable
  // rather than all ones, so that the folded lane select reaches those pins
  // through a gate that synthesis can buffer instead of straight from a flop.
  // A doorbell read in the cycle of that write takes the size from the flops.
  // A pop cannot come then, because a new CQ has no completions yet.
  localparam int unsigned SIZE_RAM_W = 16;
  localparam int unsigned SIZE_ADDR_W = (CFG.io_queues > 1) ? $clog2(CFG.io_queues) : 1;

  logic advance_valid;  // tail advance of a pop
  cq_t  advance_cq;
  idx_t advance_tail;
  idx_t advance_size;
  idx_t advance_tail_next;
  logic advance_wrap;

  if (SIZE_IN_RAM) begin : g_size_ram
    logic                   size_write_q;
    logic [SIZE_ADDR_W-1:0] size_waddr_q;
    idx_t                   size_wdata_q;
    idx_t                   size_written_q;  // size_wdata_q a cycle later
    logic                   db_size_forward_q;
    logic [ SIZE_RAM_W-1:0] pop_size_rdata;
    logic [ SIZE_RAM_W-1:0] db_size_rdata;
    logic                   advance_valid_q;
    cq_t                    advance_cq_q;
    idx_t                   advance_tail_q;  // entry taken by the pop
    logic                   check_size_ram_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        size_write_q <= 1'b0;
        size_waddr_q <= '0;
        size_wdata_q <= '0;
        size_written_q <= '0;
        db_size_forward_q <= 1'b0;
      end else begin
        size_write_q <= io_hit && io_create;
        if (io_hit && io_create) begin
          size_waddr_q <= SIZE_ADDR_W'(io_cq);
          size_wdata_q <= cq_cfg_i.size;
        end
        size_written_q <= size_wdata_q;
        if (cq_db_valid_i) begin
          db_size_forward_q <= size_write_q && size_waddr_q == SIZE_ADDR_W'(db_cq);
        end
      end
    end

    sx_ram_1r1w #(
        .WIDTH(SIZE_RAM_W),
        .DEPTH(CFG.io_queues)
    ) u_pop_size (
        .clk    (clk),
        .we_i   (size_write_q),
        .waddr_i(size_waddr_q),
        .wdata_i(SIZE_RAM_W'(size_wdata_q)),
        .wmask_i({SIZE_RAM_W{size_write_q}}),
        .re_i   (alloc_valid_i && (32'(alloc_cq_i) >= F)),
        .raddr_i(SIZE_ADDR_W'(alloc_cq_i)),
        .rdata_o(pop_size_rdata)
    );

    sx_ram_1r1w #(
        .WIDTH(SIZE_RAM_W),
        .DEPTH(CFG.io_queues)
    ) u_db_size (
        .clk    (clk),
        .we_i   (size_write_q),
        .waddr_i(size_waddr_q),
        .wdata_i(SIZE_RAM_W'(size_wdata_q)),
        .wmask_i({SIZE_RAM_W{size_write_q}}),
        .re_i   (cq_db_valid_i && db_known && !db_admin),
        .raddr_i(SIZE_ADDR_W'(db_cq)),
        .rdata_o(db_size_rdata)
    );

    // A pop that meets a create or a clear of its CQ does not advance it,
    // as when the advance was made in the pop's cycle.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        advance_valid_q <= 1'b0;
        advance_cq_q <= '0;
        advance_tail_q <= '0;
        check_size_ram_q <= 1'b0;
      end else begin
        advance_valid_q <= alloc_valid_i && !touched(alloc_cq_i) && !ctl_i.clear[pop_fn];
        if (alloc_valid_i) begin
          advance_cq_q   <= alloc_cq_i;
          advance_tail_q <= pop_tail;
        end
        if (cq_db_valid_i) begin
          check_size_ram_q <= db_known && !db_admin;
        end
      end
    end

    assign advance_valid = advance_valid_q;
    assign advance_cq = advance_cq_q;
    assign advance_tail = advance_tail_q;
    assign advance_size = (32'(advance_cq_q) < F) ? size_q[SIZE_INDEX_W'(advance_cq_q)] :
        idx_t'(pop_size_rdata);
    assign check_size = !check_size_ram_q ? check_size_q :
        (db_size_forward_q ? size_written_q : idx_t'(db_size_rdata));
    assign db_tail = (advance_valid && advance_cq == db_cq) ? advance_tail_next : db_alloc_tail;

    logic unused_size;
    assign unused_size = ^{pop_size_rdata, db_size_rdata};

`ifndef SYNTHESIS
    // The advance of a pop lands before the next pop of its CQ
    a_pop_after_advance :
    assert property (@(posedge clk) disable iff (!rst_n)
        alloc_valid_i && advance_valid_q |-> alloc_cq_i != advance_cq_q);

    a_pop_after_size_write :
    assert property (@(posedge clk) disable iff (!rst_n)
        alloc_valid_i && 32'(alloc_cq_i) >= F |->
        !(size_write_q && size_waddr_q == SIZE_ADDR_W'(alloc_cq_i)));
`endif
  end else begin : g_size_flops
    assign advance_valid = alloc_valid_i;
    assign advance_cq = alloc_cq_i;
    assign advance_tail = pop_tail;
    assign advance_size = size_q[SIZE_INDEX_W'(alloc_cq_i)];
    assign check_size = check_size_q;
    assign db_tail = db_alloc_tail;
  end

  // TAIL ADVANCE
  logic [CQS-1:0] advance_select;
  logic [CQS-1:0] commit_select;

  assign advance_wrap = (advance_tail == advance_size);
  assign advance_tail_next = advance_wrap ? '0 : advance_tail + 1'b1;
  assign advance_select = cq_decode(advance_cq, advance_valid);
  assign commit_select = cq_decode(check_cq_q, check_commit);

  // QUEUE STATE UPDATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      alloc_phase_q <= '0;
      head_zero_q <= '1;
      tail_zero_q <= '1;
      for (int c = 0; c < int'(CQS); c++) begin
        alloc_tail_q[c] <= '0;
      end
      for (int c = F; c < int'(CQS); c++) begin
        io_fn_q[c] <= '0;
      end
    end else begin
      for (int c = 0; c < int'(CQS); c++) begin
        if (cq_clear[c]) begin
          valid_q[c] <= 1'b0;
        end else if (cfg_touch[c]) begin
          valid_q[c] <= (c < int'(F)) || io_create;
        end

        // A create and a delete both restart the tail, phase and head. They
        // do so under a clear as well, because a cleared CQ is not valid and
        // its next create restarts them again, so the per-CQ clear stays out
        // of these bits. The tail restarts through its zero flag, so the
        // tail bits themselves load only on an advance.
        if (advance_select[c]) begin
          alloc_tail_q[c] <= advance_tail_next;
        end

        if (cfg_touch[c]) begin
          alloc_phase_q[c] <= 1'b1;
          head_zero_q[c]   <= 1'b1;
          tail_zero_q[c]   <= 1'b1;
        end else begin
          if (advance_select[c]) begin
            tail_zero_q[c] <= 1'b0;
            if (advance_wrap) begin
              alloc_phase_q[c] <= !alloc_phase_q[c];
            end
          end
          if (commit_select[c]) begin
            head_zero_q[c] <= 1'b0;
          end
        end
      end
      for (int c = F; c < int'(CQS); c++) begin
        if (io_select[c] && io_create) begin
          io_fn_q[c] <= fn_of(cq_cfg_i.fn);
        end
      end
    end
  end

  // SIZES IN FLOPS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < int'(SIZE_FLOPS); c++) begin
        size_q[c] <= '0;
      end
    end else begin
      for (int c = 0; c < int'(SIZE_FLOPS); c++) begin
        if (!cq_clear[c] && c < int'(F) && admin_hit[c]) begin
          size_q[c] <= admin_cq_cfg_i.size;
        end else if (!cq_clear[c] && !SIZE_IN_RAM && io_select[c] && io_create) begin
          size_q[c] <= cq_cfg_i.size;
        end
      end
    end
  end

  // The admin CQ's vector is the first of its function
  logic [VEC_W-1:0] admin_vector;
  logic             admin_ien;

  assign admin_vector   = VEC_W'(fw_cfg_i.fn[field_fn_q].vec_base);
  assign admin_ien      = (fw_cfg_i.fn[field_fn_q].vec_count != '0);

  // LOOKUP AT POP
  assign alloc_entry_o  = pop_tail;
  assign alloc_phase_o  = |(alloc_phase_q & pop_select);
  assign alloc_exists_o = |(valid_q & pop_select);
  assign alloc_fn_o     = SX_FN_W'(pop_fn);
  assign field_base_o   = field_admin_q ? admin_rdata.base : fields_rdata.base;
  assign field_vector_o = field_admin_q ? admin_vector : fields_rdata.vector;
  assign field_ien_o    = field_admin_q ? admin_ien : fields_rdata.ien;

  assign busy_o         = check_valid_q;

  logic unused_signals;
  assign unused_signals = ^{ctl_i.fetch, ctl_i.flush, ctl_i.flr, ctl_i.all, cq_cfg_i.cqid,
                            cq_cfg_i.prio, admin_cq_cfg_i, head_rdata, fw_cfg_i};

`ifndef SYNTHESIS
  // ASSERTIONS
  // Entries handed out but not yet written, and the posted tail and host
  // head kept the long way, per CQ
  int unsigned issued_q[CQS];
  idx_t posted_tail_q[CQS];
  idx_t head_q[CQS];
  idx_t shadow_size_q[CQS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < int'(CQS); c++) begin
        posted_tail_q[c] <= '0;
        head_q[c] <= '0;
        shadow_size_q[c] <= '0;
      end
    end else begin
      for (int c = 0; c < int'(CQS); c++) begin
        if (cq_clear[c]) begin
        end else if (cfg_touch[c]) begin
          posted_tail_q[c] <= '0;
          head_q[c] <= '0;
          if (c < int'(F)) begin
            shadow_size_q[c] <= admin_cq_cfg_i.size;
          end else if (io_create) begin
            shadow_size_q[c] <= cq_cfg_i.size;
          end
        end else begin
          if (post_valid_i && post_cq_i == cq_t'(c)) begin
            posted_tail_q[c] <= ring_next(post_entry_i, shadow_size_q[c]);
          end
          if (check_commit && check_cq_q == cq_t'(c)) begin
            head_q[c] <= check_new_head;
          end
        end
      end
    end
  end

  idx_t shadow_tail_q;
  logic shadow_tail_valid_q;

  always_ff @(posedge clk) begin
    shadow_tail_valid_q <= cq_db_valid_i && db_known && !ctl_i.drain[fn_of(cq_db_i.fn)];
    if (cq_db_valid_i && db_known) begin
      shadow_tail_q <= posted_tail_q[db_cq];
    end
  end

  a_posted_tail_found :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_valid_q && check_exists_q && shadow_tail_valid_q |-> check_tail_q == shadow_tail_q);

  a_head_found :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_valid_q && check_exists_q |-> check_head == head_q[check_cq_q]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < int'(CQS); c++) begin
        issued_q[c] <= 0;
      end
    end else begin
      for (int c = 0; c < int'(CQS); c++) begin
        if (cq_clear[c] || cfg_touch[c]) begin
          issued_q[c] <= 0;
        end else begin
          issued_q[c] <= issued_q[c] + ((alloc_valid_i && alloc_cq_i == cq_t'(c)) ? 1 : 0) -
              ((post_valid_i && post_cq_i == cq_t'(c)) ? 1 : 0);
        end
      end
    end
  end

  a_alloc_cq_range :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid_i |-> 32'(alloc_cq_i) < CQS);

  a_post_cq_range :
  assert property (@(posedge clk) disable iff (!rst_n) post_valid_i |-> 32'(post_cq_i) < CQS);

  // Credits keep one entry free, so tail + 1 == head means full.
  a_cqe_into_released_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid_i && valid_q[alloc_cq_i] |->
      ring_next(
      pop_tail, shadow_size_q[alloc_cq_i]
  ) != head_q[alloc_cq_i]);

  a_post_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      post_valid_i && !cfg_touch[post_cq_i] |->
      post_entry_i == posted_tail_q[post_cq_i]);

  a_post_after_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) post_valid_i |-> issued_q[post_cq_i] != 0);

  a_credit_within_size :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_commit |-> check_released <= count_t'(check_size));

  a_size_found :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_valid_q && check_exists_q |-> check_size == shadow_size_q[check_cq_q]);

  a_advance_size :
  assert property (@(posedge clk) disable iff (!rst_n)
      advance_valid |-> advance_size == shadow_size_q[advance_cq]);

  a_tail_in_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid_i |-> pop_tail <= shadow_size_q[alloc_cq_i]);

  a_one_start :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ctl_i.start));

  a_start_names_function :
  assert property (@(posedge clk) disable iff (!rst_n)
      admin_load && F > 1 |-> fn_t'(admin_cq_cfg_i.fn) == admin_fn);

  a_doorbell_cq :
  assert property (@(posedge clk) disable iff (!rst_n)
      cq_db_valid_i && db_known |-> db_cq == cq_index(
      cq_db_i.fn, cq_db_i.qid
  ));
`endif

endmodule
