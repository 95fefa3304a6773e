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

    // owner function of each vector, and a pulse for a vector that joins a range
    input logic [CFG.msix_vectors-1:0][SX_FN_W-1:0] vector_fn_i,
    input logic [CFG.msix_vectors-1:0]              vector_reset_i,

    output logic                                fire_valid_o,
    output logic [$clog2(CFG.msix_vectors)-1:0] fire_vector_o,
    input  logic [        CFG.msix_vectors-1:0] grant_i,
    input  logic [        CFG.msix_vectors-1:0] queued_open_i,

    input  logic                                        msg_valid_i,
    output logic                                        msg_ready_o,
    input  sx_msix_msg_t                                msg_i,
    input  logic         [$clog2(CFG.msix_vectors)-1:0] msg_vector_i,

    // messages taken by the host mux, one cycle late
    output logic                                issued_valid_o,
    output logic [$clog2(CFG.msix_vectors)-1:0] issued_vector_o,

    // host write source, one 4-byte beat per message
    output logic                                aw_valid_o,
    input  logic                                aw_ready_i,
    output logic [                 SX_FN_W-1:0] aw_user_o,
    output logic [                        63:2] aw_addr_o,
    output logic                                w_valid_o,
    input  logic                                w_ready_i,
    output logic [                        31:0] w_data_o,
    output logic [CFG.axi_data_width / 8 - 1:0] w_strb_o,
    input  logic                                b_valid_i,
    input  logic [                         1:0] b_resp_i,

    // MSI-X write error, with its function and response
    output logic               ev_valid_o,
    output logic [SX_FN_W-1:0] ev_fn_o,
    output logic [        1:0] ev_resp_o,

    output logic [CFG.functions-1:0] fn_active_o,
    output logic                     idle_o
);

  localparam int unsigned F = CFG.functions;
  localparam int unsigned FN_W = SX_FN_W;
  localparam int unsigned VECTORS = CFG.msix_vectors;
  localparam int unsigned VEC_W = $clog2(VECTORS);
  localparam int unsigned COUNT_W = 8;  // threshold is zero based, up to 256 CQEs
  localparam int unsigned STAMP_W = 8;  // aggregation time up to 255 ticks
  localparam int unsigned DATA_W = CFG.axi_data_width;
  localparam int unsigned STRB_W = DATA_W / 8;
  localparam int unsigned LANE_W = $clog2(STRB_W);
  localparam int unsigned MAX_OUTSTANDING = 8;
  localparam int unsigned OUT_W = $clog2(MAX_OUTSTANDING + 1);

  localparam logic [1:0] RESP_OKAY = 2'b00;

  // OWNER FUNCTION
  // Coalescing settings, drain, clear and flush come from the function that
  // owns the vector. The first vector of a function carries its admin CQ and
  // never aggregates. With one function that is vector 0 whatever the
  // resource registers hold.
  typedef logic [FN_W-1:0] fn_t;

  // Function numbers are taken as 0 on a build with one function, so a stray
  // bit never selects past the per-function vectors.
  function automatic fn_t fn_of(input logic [FN_W-1:0] fn);
    return (F == 1) ? '0 : fn;
  endfunction

  logic [F-1:0] flush_mode_q;
  logic [F-1:0] maybe_armed_q;
  fn_t          vector_owner  [VECTORS];

  always_comb begin
    for (int v = 0; v < int'(VECTORS); v++) vector_owner[v] = fn_of(vector_fn_i[v]);
  end

  // VECTOR WORK
  // A drain or clear disarms the vectors of its function, and a shutdown
  // flush sends them. With several functions the owners of all vectors are
  // compared with one function per cycle, the work function. Drops go first,
  // lowest function first, and wait as pending until served. A draining
  // function counts no CQE, so one drop at the start of its drain is enough,
  // and a pending drop keeps the function's vectors from firing and the
  // function active. A flush serves the lowest flushing function that may
  // still have armed vectors.
  fn_t                work_fn;
  logic               work_drop;
  logic               work_flush;
  logic [VECTORS-1:0] work_match;  // vectors owned by the work function
  logic [VECTORS-1:0] vector_drop;  // drop of the work function, or a reset
  logic [VECTORS-1:0] vector_flush;
  logic [      F-1:0] drop_pending_q;

  if (F == 1) begin : g_single_work
    assign work_fn    = '0;
    assign work_drop  = ctl_i.drain[0] || ctl_i.clear[0];
    assign work_flush = flush_mode_q[0];
    assign work_match = '1;
    assign drop_pending_q = '0;
  end else begin : g_several_work
    logic [F-1:0] drain_q;
    logic [F-1:0] drop_request;
    logic [F-1:0] flush_request;
    logic [F-1:0] drop_served;

    assign drop_request  = drop_pending_q | (ctl_i.drain & ~drain_q) | ctl_i.clear;
    assign flush_request = flush_mode_q & maybe_armed_q;
    assign work_drop     = drop_request != '0;
    assign work_flush    = !work_drop && flush_request != '0;

    always_comb begin
      work_fn = '0;
      for (int f = int'(F) - 1; f >= 0; f--) begin
        if (work_drop ? drop_request[f] : flush_request[f]) work_fn = fn_t'(f);
      end
      drop_served = '0;
      drop_served[work_fn] = work_drop;
      for (int v = 0; v < int'(VECTORS); v++) work_match[v] = vector_owner[v] == work_fn;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        drain_q <= '0;
        drop_pending_q <= '0;
      end else begin
        drain_q <= ctl_i.drain;
        drop_pending_q <= drop_request & ~drop_served;
      end
    end
  end

  always_comb begin
    for (int v = 0; v < int'(VECTORS); v++) begin
      vector_drop[v]  = (work_drop && work_match[v]) || vector_reset_i[v];
      vector_flush[v] = work_flush && work_match[v];
    end
  end

  // Drain, clear or pending drop of a function
  function automatic logic fn_dropped(input fn_t fn);
    return ctl_i.drain[fn] || ctl_i.clear[fn] || drop_pending_q[fn];
  endfunction

  function automatic logic first_vector(input logic [VEC_W-1:0] vector, input fn_t fn);
    if (F == 1) return vector == '0;
    return vector == VEC_W'(fw_cfg_i.fn[fn].vec_base);
  endfunction

  // TICKS
  // The aggregation time counts ticks of CFG_TICK clocks on one shared
  // counter. A tick value of 0 or 1 ticks every clock.
  logic [STAMP_W-1:0] now_q;
  logic [       15:0] tick_count_q;
  logic               tick;

  assign tick = (tick_count_q >= fw_cfg_i.coal_tick - 16'd1) || (fw_cfg_i.coal_tick == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_count_q <= '0;
      now_q <= '0;
    end else if (tick) begin
      tick_count_q <= '0;
      now_q <= now_q + 1'b1;
    end else begin
      tick_count_q <= tick_count_q + 16'd1;
    end
  end

  // VECTOR STATE
  // A vector is armed while it holds CQEs that no message covers yet. Armed
  // bits are flops so a drain clears them at once. The CQE count, the tick
  // of the first CQE and the function of the CQEs share one RAM word per
  // vector, which is only read while the vector is armed and needs no reset.
  // With one function vector 0 never aggregates, so the RAM starts at vector
  // 1. With several, the first vector of each function can be any vector, so
  // the RAM holds them all. The boot build pads the RAM to the wrapper's
  // macro threshold, because there a macro costs far fewer cells than flops.
  localparam int unsigned STATE_W = FN_W + COUNT_W + STAMP_W;
  localparam int unsigned STATE_FIRST = (F == 1) ? 1 : 0;
  localparam int unsigned MACRO_MIN_BITS = 1024;
  localparam bit PAD_TO_MACRO = (CFG.slots == 64);
  localparam int unsigned STATE_DEPTH =
      (PAD_TO_MACRO && VECTORS - STATE_FIRST < 32) ? 32 : VECTORS - STATE_FIRST;
  localparam int unsigned STATE_FILL = PAD_TO_MACRO ? (MACRO_MIN_BITS + STATE_DEPTH - 1) / STATE_DEPTH : 0;
  localparam int unsigned STATE_RAM_W = (STATE_W > STATE_FILL) ? STATE_W : STATE_FILL;
  localparam int unsigned STATE_ADDR_W = $clog2(STATE_DEPTH);

  typedef struct packed {
    fn_t                fn;     // function of the CQEs counted
    logic [COUNT_W-1:0] count;
    logic [STAMP_W-1:0] stamp;
  } state_t;

  logic   [    VECTORS-1:0] armed_q;
  logic   [    VECTORS-1:0] granted_q;
  logic                     issued_valid;
  logic   [      VEC_W-1:0] issued_vector;

  logic                     state_we;
  logic   [      VEC_W-1:0] state_waddr;
  state_t                   state_wdata;
  logic                     state_re;
  logic   [      VEC_W-1:0] state_raddr;
  logic   [STATE_RAM_W-1:0] state_rdata;

  sx_ram_1r1w #(
      .WIDTH(STATE_RAM_W),
      .DEPTH(STATE_DEPTH)
  ) u_state (
      .clk    (clk),
      .we_i   (state_we),
      .waddr_i(STATE_ADDR_W'(state_waddr - VEC_W'(STATE_FIRST))),
      .wdata_i(STATE_RAM_W'(state_wdata)),
      .wmask_i('1),
      .re_i   (state_re && (STATE_FIRST == 0 || state_raddr != '0)),
      .raddr_i(STATE_ADDR_W'(state_raddr - VEC_W'(STATE_FIRST))),
      .rdata_o(state_rdata)
  );

  logic unused_state_pad;
  assign unused_state_pad = ^state_rdata;

  // STATE READS
  // A reported CQE reads its vector's word in the cycle it arrives. The sweep
  // pointer reads in every other cycle, one vector after the other, and skips
  // a vector whose turn falls on a CQE. Both decide two cycles later on the
  // registered word.
  logic               post0;
  logic   [VEC_W-1:0] post0_vector;
  fn_t                post0_fn;
  fn_t                post1_fn_q;
  fn_t                post2_fn_q;
  logic   [VEC_W-1:0] sweep_pointer_q;
  logic               sweep0;
  logic               post1_q;
  logic               sweep1_q;
  logic   [VEC_W-1:0] stage1_vector_q;
  logic               post2_q;
  logic               sweep2_q;
  logic   [VEC_W-1:0] stage2_vector_q;
  state_t             stage2_word_q;
  logic               stage2_stale_q;
  logic               write1_valid_q;
  logic   [VEC_W-1:0] write1_vector_q;
  state_t             write1_word_q;
  logic               write2_valid_q;
  logic   [VEC_W-1:0] write2_vector_q;
  state_t             write2_word_q;
  logic               stage1_stale;

  assign post0_fn = fn_of(posted_i.fn);
  assign post0 = posted_valid_i && posted_i.ien && !ctl_i.drain[post0_fn];
  assign post0_vector = VEC_W'(posted_i.vector);
  assign sweep0 = !post0 && (32'(sweep_pointer_q) < VECTORS);
  // Ports only see vector numbers that exist, also from flops not yet reset.
  assign state_re = (post0 && (32'(post0_vector) < VECTORS)) || sweep0;
  assign state_raddr = post0 ? post0_vector : sweep_pointer_q;

  // The read of stage 1 saw neither the write of the cycle before nor this one.
  assign stage1_stale = (write1_valid_q && (write1_vector_q == stage1_vector_q)) ||
      (state_we && (state_waddr == stage1_vector_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_pointer_q <= '0;
      post1_q <= 1'b0;
      sweep1_q <= 1'b0;
      post2_q <= 1'b0;
      sweep2_q <= 1'b0;
      write1_valid_q <= 1'b0;
      write2_valid_q <= 1'b0;
    end else begin
      sweep_pointer_q <= (32'(sweep_pointer_q) >= VECTORS - 1) ? '0 : sweep_pointer_q + 1'b1;
      post1_q <= post0;
      sweep1_q <= sweep0;
      post2_q <= post1_q && !ctl_i.drain[post1_fn_q];
      sweep2_q <= sweep1_q;
      write1_valid_q <= state_we;
      write2_valid_q <= write1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    post1_fn_q      <= post0_fn;
    post2_fn_q      <= post1_fn_q;
    stage1_vector_q <= state_raddr;
    stage2_vector_q <= stage1_vector_q;
    stage2_word_q   <= state_t'(state_rdata[STATE_W-1:0]);
    stage2_stale_q  <= stage1_stale;
    write1_vector_q <= state_waddr;
    write1_word_q   <= state_wdata;
    write2_vector_q <= write1_vector_q;
    write2_word_q   <= write1_word_q;
  end

  // CQE DECISION
  // A CQE that is not aggregated, or whose vector count reaches the threshold,
  // fires. Words written in the two cycles before are forwarded, because the
  // read did not see them. An aggregated CQE on an open vector whose message
  // is queued and not yet issued is covered by that message and is not
  // counted. The queued bits lag the issue by four cycles, which matches the
  // three cycles from a reported CQE to its fire plus the cycle before the
  // report, in which the host mux takes no message.
  logic   [  VEC_W-1:0] post_vector;
  state_t               post_word;
  logic                 post_armed;
  logic   [COUNT_W-1:0] post_count;
  logic                 aggregate;
  logic                 covered;
  logic                 threshold_hit;
  logic                 post_fire;
  logic                 post_hold;

  assign post_vector = stage2_vector_q;
  assign post_armed  = armed_q[post_vector];

  always_comb begin
    post_word = stage2_word_q;
    if (write2_valid_q && (write2_vector_q == post_vector)) post_word = write2_word_q;
    if (write1_valid_q && (write1_vector_q == post_vector)) post_word = write1_word_q;
  end

  assign post_count = post_armed ? post_word.count : '0;
  assign aggregate = fw_cfg_i.fn[post2_fn_q].coal_enable && !flush_mode_q[post2_fn_q] &&
      !first_vector(
      post_vector, post2_fn_q
  ) && !fw_cfg_i.coal_disable[post_vector];
  assign covered = queued_open_i[post_vector];

  // A count above the threshold is left by firmware lowering it, and fires at once.
  assign threshold_hit = (post_count >= fw_cfg_i.fn[post2_fn_q].coal_threshold);
  assign post_fire = post2_q && !ctl_i.drain[post2_fn_q] &&
      (!aggregate || (threshold_hit && !covered));
  assign post_hold = post2_q && !ctl_i.drain[post2_fn_q] && aggregate && !threshold_hit && !covered;

  assign state_we = post_hold && (32'(post_vector) < VECTORS) &&
      (STATE_FIRST == 0 || post_vector != '0);
  assign state_waddr = post_vector;
  assign state_wdata.fn = post2_fn_q;
  assign state_wdata.count = post_count + 1'b1;
  assign state_wdata.stamp = post_armed ? post_word.stamp : now_q;

  // SWEEP
  // A vector fires when its time has passed, or at once when it no longer
  // aggregates (coalescing turned off or its CD bit set). A stale word waits
  // for the next round, and so does a decision that loses the fire output to
  // a CQE. During a shutdown of a function the lowest armed vector of the
  // function is taken instead, so its armed vectors leave on consecutive free
  // cycles.
  logic       [VECTORS-1:0] flush_armed;
  logic       [  VEC_W-1:0] sweep_flush_vector;
  logic       [STAMP_W-1:0] sweep_elapsed;
  logic                     sweep_timer_due;
  logic       [  VEC_W-1:0] sweep_vector;
  logic                     sweep_due;
  logic                     sweep_fire;
  fn_t                      sweep_fn;
  fn_t                      sweep_owner;
  logic                     sweep_owner_dropped;
  logic                     sweep_drop;
  sx_fn_cfg_t               sweep_cfg;

  // Index of the lowest set bit, by a tree of pairs
  localparam int unsigned TREE = 1 << VEC_W;

  function automatic logic [VEC_W-1:0] lowest_index(input logic [VECTORS-1:0] bits);
    logic [ TREE-1:0] found;
    logic [VEC_W-1:0] index [TREE];
    found = TREE'(bits);
    for (int k = 0; k < int'(TREE); k++) index[k] = '0;
    for (int level = 0; level < int'(VEC_W); level++) begin
      for (int k = 0; k < int'(TREE >> (level + 1)); k++) begin
        index[k] = found[2*k] ? index[2*k] : (index[2*k+1] | VEC_W'(1 << level));
        found[k] = found[2*k] || found[2*k+1];
      end
    end
    return index[0];
  endfunction

  always_comb begin
    flush_armed = armed_q & vector_flush;
    sweep_flush_vector = lowest_index(flush_armed);
  end

  // The word of an armed vector holds the function of its CQEs, which owns
  // the vector until a drain, a clear or a range change disarms it.
  assign sweep_fn = fn_of(post_word.fn);
  assign sweep_cfg = fw_cfg_i.fn[sweep_fn];
  assign sweep_elapsed = now_q - stage2_word_q.stamp;
  assign sweep_timer_due = sweep2_q && armed_q[stage2_vector_q] &&
      (!sweep_cfg.coal_enable || fw_cfg_i.coal_disable[stage2_vector_q] ||
      ((sweep_cfg.coal_time != '0) && !stage2_stale_q &&
      (sweep_elapsed >= sweep_cfg.coal_time)));

  assign sweep_vector = (flush_armed != '0) ? sweep_flush_vector : stage2_vector_q;
  assign sweep_owner = (flush_armed != '0) ? work_fn : sweep_fn;
  assign sweep_due = (flush_armed != '0) || sweep_timer_due;
  // The drop mask holds only the work function's vectors when there are
  // several functions, so a vector of another dropped function is found by
  // the owner of the fire instead.
  assign sweep_owner_dropped = fn_dropped(sweep_owner);
  assign sweep_drop = (F == 1) ? vector_drop[sweep_vector] :
      (vector_reset_i[sweep_vector] || sweep_owner_dropped);
  assign sweep_fire = sweep_due && !sweep_drop && !post_fire &&
      !(post2_q && (post_vector == sweep_vector));

  // ARMED BITS
  // A grant of the vector for any reason, a release from the PBA included,
  // covers every CQE decided up to the cycle after it, so it disarms the
  // vector. So does a message taken by the host mux, whose report comes late
  // enough to cover every CQE reported before the message.
  logic [VECTORS-1:0] armed_next;

  always_comb begin
    armed_next = armed_q;
    if (post_hold) armed_next[post_vector] = 1'b1;
    if (post_fire) armed_next[post_vector] = 1'b0;
    if (sweep_fire) armed_next[sweep_vector] = 1'b0;
    armed_next = armed_next & ~granted_q;
    if (issued_valid) armed_next[issued_vector] = 1'b0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= '0;
      granted_q <= '0;
      flush_mode_q <= '0;
    end else begin
      armed_q   <= armed_next & ~vector_drop;
      granted_q <= grant_i;
      for (int f = 0; f < int'(F); f++) begin
        if (ctl_i.clear[f] || ctl_i.start[f]) begin
          flush_mode_q[f] <= 1'b0;
        end else if (ctl_i.flush[f]) begin
          flush_mode_q[f] <= 1'b1;
        end
      end
    end
  end

  // FIRE
  logic             fire_valid_q;
  logic [VEC_W-1:0] fire_vector_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fire_valid_q <= 1'b0;
    end else begin
      fire_valid_q <= post_fire || sweep_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (post_fire) begin
      fire_vector_q <= post_vector;
    end else if (sweep_fire) begin
      fire_vector_q <= sweep_vector;
    end
  end

  assign fire_valid_o  = fire_valid_q;
  assign fire_vector_o = fire_vector_q;

  // MESSAGE HOLD
  // A message that arrives during a drain of its function is taken and
  // dropped. One already offered to the mux finishes, because a valid is
  // never withdrawn.
  logic             aw_pending_q;
  logic             w_pending_q;
  logic [     63:0] msg_addr_q;
  logic [     31:0] msg_data_q;
  logic [VEC_W-1:0] msg_vector_q;
  fn_t              msg_fn_q;
  logic [OUT_W-1:0] outstanding_q;
  logic             aw_room;
  logic             aw_handshake;
  logic             w_handshake;
  logic             load;

  assign aw_room = (32'(outstanding_q) < MAX_OUTSTANDING);
  assign aw_valid_o = aw_pending_q && aw_room;
  assign w_valid_o = w_pending_q;
  assign aw_handshake = aw_valid_o && aw_ready_i;
  assign w_handshake = w_valid_o && w_ready_i;

  assign msg_ready_o = (!aw_pending_q || aw_handshake) && (!w_pending_q || w_handshake);
  assign load = msg_valid_i && msg_ready_o && !ctl_i.drain[fn_of(msg_i.fn)];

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
      msg_addr_q   <= msg_i.addr;
      msg_data_q   <= msg_i.data;
      msg_vector_q <= msg_vector_i;
      msg_fn_q     <= fn_of(msg_i.fn);
    end
  end

  // ISSUE REPORT
  // The report leaves three cycles after the AW handshake, so sx_regs keeps
  // the message queued for every fire decided from a CQE reported up to that
  // handshake.
  localparam int unsigned ISSUE_DELAY = 3;

  logic [ISSUE_DELAY-1:0] issue_pipe_q;
  logic [      VEC_W-1:0] issue_vector_pipe_q[ISSUE_DELAY];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_pipe_q <= '0;
    end else begin
      issue_pipe_q <= {issue_pipe_q[ISSUE_DELAY-2:0], aw_handshake};
    end
  end

  always_ff @(posedge clk) begin
    issue_vector_pipe_q[0] <= msg_vector_q;
    for (int stage = 1; stage < int'(ISSUE_DELAY); stage++) begin
      issue_vector_pipe_q[stage] <= issue_vector_pipe_q[stage-1];
    end
  end

  assign issued_valid = issue_pipe_q[ISSUE_DELAY-1];
  assign issued_vector = issue_vector_pipe_q[ISSUE_DELAY-1];

  assign issued_valid_o = issued_valid;
  assign issued_vector_o = issued_vector;

  // HOST WRITE
  // The fixed AW fields and the copies of the data in every lane are added
  // in sx_nvme, because a unit output that is a constant or a copy of
  // another costs a buffer each.
  logic [LANE_W-1:0] lane;

  assign lane = {msg_addr_q[LANE_W-1:2], 2'b00};

  always_comb begin
    aw_user_o = SX_FN_W'(msg_fn_q);
    aw_addr_o = msg_addr_q[63:2];
    w_data_o  = msg_data_q;
    w_strb_o  = STRB_W'(4'hF) << lane;
  end

  // WRITE RESPONSES
  // The function of each write waits in a ring for its B, so an error is
  // reported as a fault of that function.
  localparam int unsigned RING_W = $clog2(MAX_OUTSTANDING);

  logic              ev_valid_q;
  fn_t               ev_fn_q;
  logic [       1:0] ev_resp_q;
  fn_t               b_fn_q     [MAX_OUTSTANDING];
  logic [RING_W-1:0] b_write_q;
  logic [RING_W-1:0] b_read_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
      ev_valid_q <= 1'b0;
      b_write_q <= '0;
      b_read_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + OUT_W'(aw_handshake) - OUT_W'(b_valid_i);
      ev_valid_q <= b_valid_i && (b_resp_i != RESP_OKAY);
      if (aw_handshake) b_write_q <= b_write_q + 1'b1;
      if (b_valid_i) b_read_q <= b_read_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_handshake) begin
      b_fn_q[b_write_q] <= msg_fn_q;
    end
    if (b_valid_i) begin
      ev_fn_q   <= b_fn_q[b_read_q];
      ev_resp_q <= b_resp_i;
    end
  end

  assign ev_valid_o = ev_valid_q;
  assign ev_fn_o = SX_FN_W'(ev_fn_q);
  assign ev_resp_o = ev_resp_q;

  assign idle_o = !fire_valid_q && !aw_pending_q && !w_pending_q && (outstanding_q == '0) &&
      (armed_q == '0) && !post1_q && !post2_q && (drop_pending_q == '0);

  // FUNCTION ACTIVITY
  // A CQE being decided, a message held here or an armed vector keeps its
  // function active, and a fire on its way to sx_regs keeps every function
  // active for its cycle, as does a pending drop. Issued writes are counted
  // by the host mux. Armed vectors are tracked per function by a flag set
  // with every hold, instead of a compare of every vector's owner. It falls
  // with a drain or clear of the function, when a flush of the function
  // finds none of its vectors armed, or when no vector is armed. It
  // may therefore stay high after timers or grants disarmed the vectors,
  // which only matters in a drain or shutdown, and both clear it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      maybe_armed_q <= '0;
    end else begin
      for (int f = 0; f < int'(F); f++) begin
        if (post_hold && post2_fn_q == fn_t'(f)) begin
          maybe_armed_q[f] <= 1'b1;
        end else if (ctl_i.drain[f] || ctl_i.clear[f] || (armed_q == '0) ||
                     (work_flush && work_fn == fn_t'(f) && flush_armed == '0)) begin
          maybe_armed_q[f] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int f = 0; f < int'(F); f++) begin
      fn_active_o[f] = maybe_armed_q[f] || (post1_q && post1_fn_q == fn_t'(f)) ||
          (post2_q && post2_fn_q == fn_t'(f)) || fire_valid_q ||
          ((aw_pending_q || w_pending_q) && msg_fn_q == fn_t'(f)) || drop_pending_q[f];
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{fw_cfg_i.ns, fw_cfg_i.mdts, fw_cfg_i.cap_to, fw_cfg_i.cap_dstrd,
      fw_cfg_i.fn, fw_cfg_i.sgl_zero_sc, fw_cfg_i.sgl_bucket_sc, posted_i.cqid, ctl_i.fetch,
      ctl_i.flr, ctl_i.run, ctl_i.all, msg_addr_q[1:0], sweep_cfg};

`ifndef SYNTHESIS
  // ASSERTIONS
  logic [F-1:0] drain_seen_q;

  always_ff @(posedge clk) begin
    drain_seen_q <= ctl_i.drain;
  end

  a_no_fire_in_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
      fire_valid_o |-> !drain_seen_q[vector_owner[fire_vector_q]]);

  a_fire_vector_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      fire_valid_o |-> 32'(fire_vector_o) < VECTORS);

  a_first_vector_never_armed :
  assert property (@(posedge clk) disable iff (!rst_n) post_hold |-> !first_vector(
      post_vector, post2_fn_q
  ));

  // The activity flag or a pending drop covers every armed vector of its
  // function, and once the drop of a draining function is served none of its
  // vectors is armed.
  for (genvar v = 0; v < VECTORS; v++) begin : g_active_check
    a_armed_is_active :
    assert property (@(posedge clk) disable iff (!rst_n)
        armed_q[v] |-> maybe_armed_q[vector_owner[v]] || drop_pending_q[vector_owner[v]]);

    a_drained_vector_disarmed :
    assert property (@(posedge clk) disable iff (!rst_n)
        armed_q[v] && drain_seen_q[vector_owner[v]] |-> drop_pending_q[vector_owner[v]]);
  end

  a_sweep_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep2_q && armed_q[stage2_vector_q] && !vector_reset_i[stage2_vector_q] |->
      sweep_fn == vector_owner[stage2_vector_q]);

  a_flush_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush_armed != '0 |-> flush_mode_q[vector_owner[sweep_flush_vector]]);

  a_vector_zero_never_armed :
  assert property (@(posedge clk) disable iff (!rst_n) F > 1 || !armed_q[0]);

  a_one_fire_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(post_fire && sweep_fire));

  a_one_state_read :
  assert property (@(posedge clk) disable iff (!rst_n) !(post1_q && sweep1_q));

  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_valid_o && !aw_ready_i |=> aw_valid_o && $stable(
      {aw_user_o, aw_addr_o}
  ));

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_valid_o && !w_ready_i |=> w_valid_o && $stable(
      {w_data_o, w_strb_o}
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
