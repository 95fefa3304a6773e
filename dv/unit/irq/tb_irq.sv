// Unit test of sx_irq with sx_regs_msix against interrupt and coalescing rules of its own.
module tb_irq;
  import sx_pkg::*;

  localparam int unsigned VECTORS = SX_CFG.msix_vectors;
  localparam int unsigned VEC_W = $clog2(VECTORS);
  localparam longint WatchdogCycles = 2000000;
  localparam logic [63:0] MsgAddrBase = 64'h0000_00FE_E000_0000;
  localparam logic [31:0] MsgDataBase = 32'hC0DE_0000;

  // A message leaves within this many cycles of the CQE that triggers it, mux ready.
  localparam int unsigned FireLatency = 12;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int errors = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: test still running after %0d cycles", cycle);
  end

  task automatic fail(input string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
  endtask

  // DEVICES UNDER TEST
  sx_ctl_t                      ctl;
  sx_fw_cfg_t                   fw_cfg;
  sx_pcie_t                     pcie;
  logic                         posted_valid;
  sx_cqe_posted_t               posted;
  logic                         fire_valid;
  logic           [   VEC_W-1:0] fire_vector;
  logic           [VECTORS-1:0] grant;
  logic           [VECTORS-1:0] queued_open;
  logic                         msg_valid;
  logic                         msg_ready;
  sx_msix_msg_t                 msg;
  logic           [   VEC_W-1:0] msg_vector;
  logic                         issued_valid;
  logic           [   VEC_W-1:0] issued_vector;
  logic                         aw_valid;
  logic                         aw_ready;
  logic           [  SX_FN_W-1:0] aw_user;
  logic           [         63:2] aw_addr;
  logic                         w_valid;
  logic                         w_ready;
  logic           [         31:0] w_data;
  logic           [SX_STRB_W-1:0] w_strb;
  logic                         b_valid;
  logic           [        1:0] b_resp;
  logic                         ev_valid;
  logic           [  SX_FN_W-1:0] ev_fn;
  logic           [          1:0] ev_resp;
  logic                         irq_idle;
  logic                         msix_idle;
  logic                         host_we;
  logic           [   VEC_W-1:0] host_wvector;
  logic                         host_wword;
  logic           [        1:0] host_wdword;
  logic           [       63:0] host_wdata;
  logic           [       95:0] table_rdata;
  logic           [VECTORS-1:0] mask;
  logic           [VECTORS-1:0] pba;
  logic [VECTORS-1:0][SX_FN_W-1:0] vector_fn;
  logic           [VECTORS-1:0] vector_reset;
  logic           [ SX_FN-1:0] irq_active;
  logic           [ SX_FN-1:0] msix_active;

  sx_irq #(
      .CFG(SX_CFG)
  ) u_irq (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctl_i          (ctl),
      .fw_cfg_i       (fw_cfg),
      .posted_valid_i (posted_valid),
      .posted_i       (posted),
      .vector_fn_i    (vector_fn),
      .vector_reset_i (vector_reset),
      .fire_valid_o   (fire_valid),
      .fire_vector_o  (fire_vector),
      .grant_i        (grant),
      .queued_open_i  (queued_open),
      .msg_valid_i    (msg_valid),
      .msg_ready_o    (msg_ready),
      .msg_i          (msg),
      .msg_vector_i   (msg_vector),
      .issued_valid_o (issued_valid),
      .issued_vector_o(issued_vector),
      .aw_valid_o     (aw_valid),
      .aw_ready_i     (aw_ready),
      .aw_user_o      (aw_user),
      .aw_addr_o      (aw_addr),
      .w_valid_o      (w_valid),
      .w_ready_i      (w_ready),
      .w_data_o       (w_data),
      .w_strb_o       (w_strb),
      .b_valid_i      (b_valid),
      .b_resp_i       (b_resp),
      .ev_valid_o     (ev_valid),
      .ev_fn_o        (ev_fn),
      .ev_resp_o      (ev_resp),
      .fn_active_o    (irq_active),
      .idle_o         (irq_idle)
  );

  sx_regs_msix #(
      .CFG(SX_CFG)
  ) u_msix (
      .clk            (clk),
      .rst_n          (rst_n),
      .pcie_i         (pcie),
      .ctl_i          (ctl),
      .vector_fn_i    (vector_fn),
      .vector_owned_i ('1),
      .vector_reset_i (vector_reset),
      .host_we_i      (host_we),
      .host_wvector_i (host_wvector),
      .host_wword_i   (host_wword),
      .host_wdword_i  (host_wdword),
      .host_wdata_i   (host_wdata),
      .host_re_i      (1'b0),
      .host_rvector_i ('0),
      .table_rdata_o  (table_rdata),
      .mask_o         (mask),
      .pba_o          (pba),
      .fire_valid_i   (fire_valid),
      .fire_vector_i  (fire_vector),
      .msg_valid_o    (msg_valid),
      .msg_ready_i    (msg_ready),
      .msg_o          (msg),
      .msg_vector_o   (msg_vector),
      .grant_o        (grant),
      .queued_open_o  (queued_open),
      .issued_valid_i (issued_valid),
      .issued_vector_i(issued_vector),
      .fn_active_o    (msix_active),
      .idle_o         (msix_idle)
  );

  // HOST WRITE MUX MODEL
  // A CQE takes the mux for the cycle before its post is reported, so no
  // message AW is accepted in that cycle, as in the host write mux.
  int aw_ready_percent = 100;
  int b_outstanding = 0;
  longint b_due[$];
  bit cqe_slot_next = 0;  // a CQE burst is in the mux this cycle
  int post_queue[$];  // vectors to post, one per CQE slot
  bit post_ien_queue[$];

  // Directed timing: the CQE slot and the first AW accepted come after a set
  // number of cycles instead of at random.
  bit directed = 0;
  int cqe_wait = -1;
  int aw_wait = -1;

  always @(negedge clk) begin
    if (!rst_n) begin
      aw_ready = 1'b0;
      w_ready = 1'b0;
      posted_valid = 1'b0;
      cqe_slot_next = 0;
    end else begin
      posted_valid = cqe_slot_next;
      if (cqe_slot_next) begin
        posted.vector = SX_VEC_W'(post_queue.pop_front());
        posted.ien = post_ien_queue.pop_front();
        posted.cqid = SX_QID_W'(posted.vector);
        posted.fn = vector_fn[posted.vector];
      end
      if (directed) begin
        cqe_slot_next = (post_queue.size() != 0) && (cqe_wait == 0);
        aw_ready = !cqe_slot_next && (aw_wait == 0);
        if (cqe_wait > 0) cqe_wait--;
        if (aw_wait > 0) aw_wait--;
      end else begin
        cqe_slot_next = (post_queue.size() != 0) && ($urandom_range(99) < 60);
        aw_ready = !cqe_slot_next && ($urandom_range(99) < aw_ready_percent);
      end
      w_ready = ($urandom_range(99) < 80);
    end
  end

  always @(posedge clk) begin
    b_valid <= 1'b0;
    b_resp  <= 2'b00;
    if (rst_n) begin
      if (aw_valid && aw_ready) b_due.push_back(cycle + $urandom_range(2, 20));
      if (b_due.size() != 0 && b_due[0] <= cycle) begin
        void'(b_due.pop_front());
        b_valid <= 1'b1;
      end
    end
  end

  // SCOREBOARD
  // Per vector, from the interrupt rules alone: every message follows a CQE of
  // its vector, or an unmask of a pending vector, since its previous message.
  int posts[VECTORS];  // CQEs with IEN
  int since_message[VECTORS];
  int messages[VECTORS];
  int released[VECTORS];  // unmasks of a pending vector not yet matched by a message
  longint first_post_cycle[VECTORS];  // first CQE since the last message
  longint last_post_cycle[VECTORS];
  longint last_message_cycle[VECTORS];
  bit strict = 1;
  int merges_seen = 0;
  int users_checked = 0;

  function automatic int vector_of(input logic [63:0] addr);
    return int'((addr - MsgAddrBase) >> 4);
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (posted_valid && posted.ien) begin
        automatic int v = int'(posted.vector);
        if ($test$plusargs("trace")) $display("%0d post %0d", cycle, v);
        if (since_message[v] == 0) first_post_cycle[v] = cycle;
        since_message[v]++;
        posts[v]++;
        last_post_cycle[v] = cycle;
      end
      if (aw_valid && aw_ready) begin
        automatic int v = vector_of({aw_addr, 2'b00});
        if ($test$plusargs("trace")) $display("%0d issue %0d", cycle, v);
        if (v < 0 || v >= int'(VECTORS)) begin
          fail($sformatf("message address %h names no vector", {aw_addr, 2'b00}));
        end else begin
          if (since_message[v] == 0) begin
            if (released[v] > 0) released[v]--;
            else if (strict)
              fail($sformatf("vector %0d message with no CQE since its previous message", v));
          end
          if (aw_user != vector_fn[v]) begin
            fail($sformatf("vector %0d message with user %0d, owner %0d", v, aw_user, vector_fn[v]));
          end
          users_checked++;
          if (since_message[v] > 1) merges_seen++;
          messages[v]++;
          since_message[v] = 0;
          last_message_cycle[v] = cycle;
        end
      end
      if (w_valid && w_ready) begin
        // The four bytes at the message address, in the lanes of the bus
        automatic int lane = (int'(aw_addr[9:2]) * 4) % int'(SX_STRB_W);
        automatic logic [31:0] data = w_data;
        if (w_strb != SX_STRB_W'(64'hF << lane)) begin
          fail($sformatf("message strobes %h for address %h", w_strb, {aw_addr, 2'b00}));
        end
        if (data < MsgDataBase || data >= MsgDataBase + VECTORS) begin
          fail($sformatf("message data %h names no vector", data));
        end
      end
      if (ev_valid) fail("event raised with every B OKAY");
      if ($test$plusargs("trace")) begin
        if (fire_valid) $display("%0d fire %0d", cycle, fire_vector);
        for (int g = 0; g < int'(VECTORS); g++) if (grant[g]) $display("%0d grant %0d", cycle, g);
        if (issued_valid) $display("%0d issued %0d", cycle, issued_vector);
        if (msg_valid && msg_ready) $display("%0d load %0d", cycle, msg_vector);
        if (host_we)
          $display(
              "%0d tablewrite %0d %0d %0d %h",
              cycle,
              host_wvector,
              host_wword,
              host_wdword,
              host_wdata
          );
        if (pcie.msix_fmask) $display("%0d fmask", cycle);
      end
    end
  end

  // DRIVER TASKS
  task automatic post(input int v, input bit ien = 1'b1);
    post_queue.push_back(v);
    post_ien_queue.push_back(ien);
  endtask

  task automatic wait_posted();
    while (post_queue.size() != 0 || cqe_slot_next || posted_valid) @(negedge clk);
  endtask

  task automatic table_write(input int v, input int word, input logic [1:0] dwords,
                             input logic [63:0] data);
    @(negedge clk);
    host_we = 1'b1;
    host_wvector = VEC_W'(v);
    host_wword = 1'(word);
    host_wdword = dwords;
    host_wdata = data;
    @(negedge clk);
    host_we = 1'b0;
  endtask

  task automatic set_mask(input int v, input bit masked);
    if (!masked && mask[v] && pba[v] && pcie.msix_en && !pcie.msix_fmask) released[v]++;
    table_write(v, 1, 2'b10, {31'b0, masked, 32'h0});
  endtask

  task automatic program_vectors();
    for (int v = 0; v < int'(VECTORS); v++) begin
      table_write(v, 0, 2'b11, MsgAddrBase + 64'(16 * v));
      table_write(v, 1, 2'b11, {31'b0, 1'b0, MsgDataBase + 32'(v)});
    end
  endtask

  // The same settings for every function
  task automatic configure(input bit enable, input int threshold, input int time_units,
                           input int tick);
    @(negedge clk);
    for (int f = 0; f < SX_FN; f++) begin
      fw_cfg.fn[f].coal_enable = enable;
      fw_cfg.fn[f].coal_threshold = 8'(threshold);
      fw_cfg.fn[f].coal_time = 8'(time_units);
    end
    fw_cfg.coal_tick = 16'(tick);
  endtask

  task automatic configure_fn(input int f, input bit enable, input int threshold,
                              input int time_units);
    @(negedge clk);
    fw_cfg.fn[f].coal_enable = enable;
    fw_cfg.fn[f].coal_threshold = 8'(threshold);
    fw_cfg.fn[f].coal_time = 8'(time_units);
  endtask

  task automatic wait_idle(input int limit = 20000);
    int waited = 0;
    wait_posted();
    do begin
      @(negedge clk);
      if (++waited > limit) begin
        fail("sx_irq and sx_regs_msix not idle");
        return;
      end
    end while (!(irq_idle && msix_idle && b_due.size() == 0 && !posted_valid));
    if (irq_active != '0) fail($sformatf("sx_irq idle with functions %b active", irq_active));
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  // Posts one CQE on v and waits until its effect has settled.
  task automatic post_settled(input int v);
    post(v);
    wait_posted();
    wait_cycles(FireLatency);
  endtask

  task automatic expect_messages(input int v, input int expected, input string what);
    if (messages[v] != expected) begin
      fail($sformatf(
           "%s: vector %0d sent %0d messages, expected %0d", what, v, messages[v], expected));
    end
  endtask

  // Every vector with a CQE not covered by a message must be pending in the PBA.
  task automatic check_covered(input string what);
    for (int v = 0; v < int'(VECTORS); v++) begin
      if (since_message[v] != 0 && !pba[v]) begin
        fail($sformatf(
             "%s: vector %0d has %0d CQEs with no message and no PBA bit", what, v, since_message[v]
             ));
      end
    end
  endtask

  task automatic pulse_ctl(input string field);
    @(negedge clk);
    if (field == "flush") ctl.flush = '1;
    if (field == "clear") ctl.clear = '1;
    if (field == "start") ctl.start = '1;
    @(negedge clk);
    ctl.flush = 1'b0;
    ctl.clear = 1'b0;
    ctl.start = 1'b0;
  endtask

  `include "tb_irq_tests.svh"

endmodule
