// Unit testbench for sx_buf with byte-level models of host memory and data SRAM.
module tb_buf;
  import sx_pkg::*;

  localparam int unsigned BYTES = SX_STRB_W;
  localparam int unsigned ROBS = SX_CFG.rob_reads;
  localparam int unsigned RobBeats = 512 / BYTES;
  localparam int unsigned SizeCode = $clog2(BYTES);
  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned SramBytes = 1 << 20;
  localparam int unsigned ReadRegion = 32'h8_0000;
  localparam real DrainTarget = 0.74;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int errors = 0;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // DUT
  sx_ctl_t ctl;
  logic r_valid;
  sx_host_r_t r;
  logic wpiece_valid;
  logic wpiece_ready;
  sx_wpiece_t wpiece;
  logic wdone_valid;
  sx_wpiece_done_t wdone;
  logic rpiece_valid;
  logic rpiece_ready;
  sx_rpiece_t rpiece;
  logic host_aw_valid;
  logic host_aw_ready;
  sx_host_ax_t host_aw;
  logic host_w_valid;
  logic host_w_ready;
  sx_host_w_t host_w;
  sx_sram_req_t sram_req;
  sx_sram_rsp_t sram_rsp;
  logic idle;

  sx_buf #(
      .CFG       (SX_CFG),
      .sram_req_t(sx_sram_req_t),
      .sram_rsp_t(sx_sram_rsp_t)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctl_i         (ctl),
      .r_valid_i     (r_valid),
      .r_i           (r),
      .wpiece_valid_i(wpiece_valid),
      .wpiece_ready_o(wpiece_ready),
      .wpiece_i      (wpiece),
      .wdone_valid_o (wdone_valid),
      .wdone_o       (wdone),
      .rpiece_valid_i(rpiece_valid),
      .rpiece_ready_o(rpiece_ready),
      .rpiece_i      (rpiece),
      .aw_valid_o    (host_aw_valid),
      .aw_ready_i    (host_aw_ready),
      .aw_o          (host_aw),
      .w_valid_o     (host_w_valid),
      .w_ready_i     (host_w_ready),
      .w_o           (host_w),
      .sram_req_o    (sram_req),
      .sram_rsp_i    (sram_rsp),
      .idle_o        (idle)
  );

  function automatic int rnd(input int n);
    return (n <= 1) ? 0 : int'($urandom % n);
  endfunction

  function automatic int beats_of(input int lane, input int length);
    return (lane % BYTES + length + BYTES - 1) / BYTES;
  endfunction

  task automatic fail(input string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  // KNOBS
  int r_rate = 70;  // percent of cycles with a host read beat
  int sram_stall = 30;  // percent of cycles with a data-SRAM ready low
  int host_stall = 30;  // percent of cycles with a host AW or W ready low
  int read_error_rate = 0;  // percent of pieces with an RRESP error
  int write_error_rate = 0;  // percent of SRAM writes answered SLVERR
  bit same_bank = 1'b0;  // prefer host beats that land in the bank of the previous beat
  int start_spread = 20;  // cycles over which the first beats of offered slots are spread
  bit measure = 1'b0;
  bit hold_aw = 1'b0;  // SRAM AW ready held low
  int late_fn = -1;  // half of this function's slots wait for hold_late to fall
  bit hold_late = 1'b0;

  // DATA SRAM MODEL
  logic [7:0] sram_mem[SramBytes];
  logic aw_ready;
  logic w_ready;
  logic b_valid;
  logic [1:0] b_resp;
  logic ar_ready;
  logic rd_valid;
  sx_sram_r_t rd_beat;

  always_comb begin
    sram_rsp = '0;
    sram_rsp.aw_ready = aw_ready;
    sram_rsp.w_ready = w_ready;
    sram_rsp.b_valid = b_valid;
    sram_rsp.b.resp = b_resp;
    sram_rsp.ar_ready = ar_ready;
    sram_rsp.r_valid = rd_valid;
    sram_rsp.r = rd_beat;
  end

  // HOST TO SRAM MODEL
  typedef struct {
    int host_lane;  // 0 to 63
    int sram_lane;
    int length;
    int fn;
  } wspec_t;

  wspec_t wspecs[$];

  typedef enum int {
    RobFree,
    RobOffered,
    RobReading,
    RobDraining
  } rob_state_e;

  rob_state_e rob_state[ROBS];
  int rob_lane[ROBS];
  int rob_length[ROBS];
  int rob_sent[ROBS];
  int rob_error_beat[ROBS];
  int rob_start[ROBS];
  int rob_fn[ROBS];
  bit rob_late[ROBS];
  bit rob_aw_seen[ROBS];  // SRAM AW taken
  bit rob_passed[ROBS];  // a later SRAM AW was taken first, so the piece is skipped
  longint rob_completed_at[ROBS];
  longint rob_free_at[ROBS];
  logic [31:0] rob_sram[ROBS];
  logic [7:0] rob_data[ROBS][512];
  int completed[$];  // slots in rlast order, which is the drain order
  int answers[$];  // slots in rlast order, awaiting wdone
  int aw_index = 0;
  int w_index = 0;
  int w_beat = 0;
  int w_bytes = 0;
  int write_busy = 0;
  int pieces_written = 0;
  int write_errors_seen = 0;
  int wpieces_dropped = 0;  // dropped before their offer in a drain of their function
  int other_written = 0;  // SRAM writes of other functions during the drain of one
  longint drain_started = 0;
  int skipped_queued = 0;  // skipped after waiting behind the held SRAM AW
  int skipped_late = 0;  // skipped after a host read that ended in the drain
  logic [SX_FN-1:0] aw_drain_last = '0;  // drain bits of the previous cycle
  logic [SX_FN-1:0] aw_raise_drain = '0;  // drain bits of the cycle before the AW rose
  bit aw_shown = 1'b0;

  typedef struct {
    int rob;
    logic [1:0] resp;
    longint at;
  } bresp_t;

  bresp_t bqueue[$];

  typedef struct {
    int rob;
    bit error;
  } wdone_exp_t;

  wdone_exp_t wdone_expected[$];

  // Piece offer
  int offered_rob;

  always @(posedge clk) begin
    if (!rst_n) begin
      wpiece_valid <= 1'b0;
      for (int i = 0; i < int'(ROBS); i++) begin
        rob_state[i]   = RobFree;
        rob_free_at[i] = 0;
      end
    end else begin
      if (wpiece_valid && wpiece_ready) begin
        rob_state[offered_rob] = RobReading;
        rob_start[offered_rob] = int'(cycle) + ((r_rate >= 100) ? 0 : rnd(start_spread));
      end
      if (!wpiece_valid || wpiece_ready) begin
        int free[$];
        free.delete();
        wpiece_valid <= 1'b0;
        for (int i = 0; i < int'(ROBS); i++) begin
          if (rob_state[i] == RobFree && rob_free_at[i] <= cycle) free.push_back(i);
        end
        // sx_dma drops the pieces of a draining function before their offer,
        // and offers none while every function drains
        while (wspecs.size() > 0 && ctl.drain != '0 && !(&ctl.drain) && ctl.drain[wspecs[0].fn]) begin
          void'(wspecs.pop_front());
          wpieces_dropped++;
        end
        if (wspecs.size() > 0 && free.size() > 0 && !(&ctl.drain) && rnd(100) < 80) begin
          wspec_t spec;
          int rob;
          int room;
          spec = wspecs.pop_front();
          rob = free[rnd(free.size())];
          room = (1024 - spec.length - spec.sram_lane) / int'(BYTES);
          rob_state[rob] = RobOffered;
          rob_lane[rob] = spec.host_lane;
          rob_length[rob] = spec.length;
          rob_sent[rob] = 0;
          rob_sram[rob] =
              32'(rnd(8) * 32768 + rob * 1024 + spec.sram_lane + int'(BYTES) * rnd(room + 1));
          rob_error_beat[rob] = (rnd(100) < read_error_rate) ?
              rnd(beats_of(spec.host_lane, spec.length)) : -1;
          rob_fn[rob] = spec.fn;
          rob_late[rob] = spec.fn == late_fn && rnd(2) == 0;
          rob_aw_seen[rob] = 1'b0;
          rob_passed[rob] = 1'b0;
          for (int i = 0; i < 512; i++) rob_data[rob][i] = 8'($urandom);
          offered_rob <= rob;
          wpiece_valid <= 1'b1;
          wpiece.fn <= SX_FN_W'(spec.fn);
          wpiece.rob <= SX_ROB_W'(rob);
          wpiece.sram_addr <= rob_sram[rob];
          wpiece.host_lane <= 6'(spec.host_lane);
          wpiece.length <= SX_PIECE_LEN_W'(spec.length);
        end
      end
    end
  end

  // Host read beats, interleaved across slots
  int   r_beats_sent = 0;
  int   conflict_cycles = 0;
  int   conflict_w_beats = 0;
  int   drain_pending = 0;
  int   last_bank = 0;
  int   same_bank_beats = 0;
  logic r_first;

  // A slot counts as open from the cycle its first beat reaches the unit.
  always @(posedge clk) begin
    if (rst_n && r_valid && r_first) write_busy++;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      r_valid <= 1'b0;
      r <= '0;
    end else begin
      r_valid <= 1'b0;
      if (rnd(100) < r_rate) begin
        int ready[$];
        ready.delete();
        for (int i = 0; i < int'(ROBS); i++) begin
          if (rob_state[i] == RobReading && longint'(rob_start[i]) <= cycle && rob_sent[i] < beats_of(
                  rob_lane[i], rob_length[i]
              ) && !(hold_late && rob_late[i]))
            ready.push_back(i);
        end
        if (ready.size() > 0) begin
          int rob;
          int beat;
          int beats;
          int same[$];
          sx_host_r_t next;
          rob = ready[rnd(ready.size())];
          if (same_bank) begin
            same = ready.find(i) with (rob_sent[i] % 2 == last_bank);
            if (same.size() > 0) rob = same[rnd(same.size())];
          end
          beat = rob_sent[rob];
          beats = beats_of(rob_lane[rob], rob_length[rob]);
          next = '0;
          next.id = SX_ID_DATA + 6'(rob);
          for (int j = 0; j < int'(BYTES); j++) begin
            int index;
            index = beat * int'(BYTES) + j - rob_lane[rob] % int'(BYTES);
            next.data[j*8+:8] = (index >= 0 && index < rob_length[rob]) ?
                rob_data[rob][index] : 8'($urandom);
          end
          next.resp = (beat == rob_error_beat[rob]) ? 2'b10 : 2'b00;
          next.last = beat == beats - 1;
          r <= next;
          r_valid <= 1'b1;
          r_beats_sent++;
          if (beat % 2 == last_bank) same_bank_beats++;
          last_bank = beat % 2;
          r_first <= beat == 0;
          rob_sent[rob]++;
          if (next.last) begin
            rob_state[rob] = RobDraining;
            rob_completed_at[rob] = cycle;
            completed.push_back(rob);
            answers.push_back(rob);
            drain_pending++;
          end
        end
      end
    end
  end

  // SRAM write slave
  always @(posedge clk) begin
    if (!rst_n) begin
      aw_ready <= 1'b0;
      w_ready  <= 1'b0;
      b_valid  <= 1'b0;
      b_resp   <= '0;
    end else begin
      // AW
      // The write of a piece is set up one cycle before its AW rises, so the
      // drain bits of that cycle decide whether it may rise.
      if (sram_req.aw_valid && !aw_shown) aw_raise_drain = aw_drain_last;
      if (sram_req.aw_valid && sram_rsp.aw_ready) begin
        int rob;
        int beats;
        // Older pieces passed over are skipped, which only the drain of their
        // function allows. Slot addresses differ, so the address names the piece.
        while (aw_index < completed.size() &&
               sram_req.aw.addr != (rob_sram[completed[aw_index]] & ~32'(BYTES - 1)) &&
               ctl.drain[rob_fn[completed[aw_index]]]) begin
          rob_passed[completed[aw_index]] = 1'b1;
          completed.delete(aw_index);
        end
        if (aw_index >= completed.size()) begin
          fail("SRAM AW with no completed piece");
        end else begin
          rob   = completed[aw_index];
          beats = beats_of(rob_sram[rob], rob_length[rob]);
          if (sram_req.aw.addr != (rob_sram[rob] & ~32'(BYTES - 1)) ||
              int'(sram_req.aw.len) != beats - 1 || sram_req.aw.size != 3'(SizeCode) ||
              sram_req.aw.burst != 2'b01)
            fail($sformatf(
                 "SRAM AW %h len %0d for slot %0d, expected %h len %0d",
                 sram_req.aw.addr,
                 sram_req.aw.len,
                 rob,
                 rob_sram[rob],
                 beats - 1
                 ));
          if (int'(sram_req.aw.addr[11:0]) + beats * int'(BYTES) > 4096)
            fail("SRAM AW crosses 4 KiB");
          if (aw_raise_drain[rob_fn[rob]])
            fail($sformatf("SRAM AW of slot %0d of function %0d rose after its drain began", rob,
                           rob_fn[rob]));
          if (ctl.drain != '0 && !ctl.drain[rob_fn[rob]]) other_written++;
          rob_aw_seen[rob] = 1'b1;
        end
        aw_index++;
      end
      aw_shown = sram_req.aw_valid && !sram_rsp.aw_ready;
      aw_drain_last = ctl.drain;
      aw_ready <= rnd(100) >= sram_stall && !hold_aw;

      // W
      if (sram_req.w_valid && sram_rsp.w_ready) begin
        int rob;
        int beats;
        logic [31:0] base;
        rob   = completed[w_index];
        beats = beats_of(rob_sram[rob], rob_length[rob]);
        base  = (rob_sram[rob] & ~32'(BYTES - 1)) + 32'(w_beat * int'(BYTES));
        for (int j = 0; j < int'(BYTES); j++) begin
          if (sram_req.w.strb[j]) begin
            int index;
            index = int'(base) + j - int'(rob_sram[rob]);
            if (index < 0 || index >= rob_length[rob]) begin
              fail($sformatf("SRAM strobe outside piece, slot %0d beat %0d lane %0d", rob, w_beat, j
                   ));
            end else begin
              w_bytes++;
              sram_mem[base+32'(j)] = sram_req.w.data[j*8+:8];
            end
          end
        end
        if (sram_req.w.last != (w_beat == beats - 1))
          fail($sformatf("SRAM W last wrong on beat %0d of %0d", w_beat, beats));
        if (measure && r_valid && drain_pending > 0) conflict_w_beats++;
        if (w_beat == beats - 1 || sram_req.w.last) begin
          if (w_bytes != rob_length[rob])
            fail($sformatf("slot %0d wrote %0d bytes, expected %0d", rob, w_bytes, rob_length[rob]
                 ));
          bqueue.push_back('{rob, (rnd(100) < write_error_rate) ? 2'b10 : 2'b00,
                           cycle + longint'(rnd(6))});
          w_index++;
          w_beat  = 0;
          w_bytes = 0;
          drain_pending--;
        end else begin
          w_beat++;
        end
      end
      // A W beat is taken only once its AW has been, which a slave may do.
      w_ready <= aw_index > w_index && rnd(100) >= sram_stall;

      // B
      if (sram_rsp.b_valid && sram_req.b_ready) begin
        bresp_t done;
        done = bqueue.pop_front();
        wdone_expected.push_back('{done.rob, rob_error_beat[done.rob] >= 0 || done.resp != 0});
      end
      if (!sram_rsp.b_valid || sram_req.b_ready) begin
        b_valid <= 1'b0;
        if (bqueue.size() > 0 && bqueue[0].at <= cycle && rnd(100) >= sram_stall) begin
          b_valid <= 1'b1;
          b_resp  <= bqueue[0].resp;
        end
      end
    end
  end

  // Throughput window
  always @(posedge clk) begin
    if (rst_n && measure && r_valid && drain_pending > 0) conflict_cycles++;
  end

  // Write answers
  always @(posedge clk) begin
    if (rst_n && wdone_valid) begin
      // Answers come in rlast order, and a piece without its SRAM AW was
      // skipped, which only the drain of its function allows
      if (answers.size() == 0) begin
        fail("wdone with no completed piece");
      end else if (!rob_aw_seen[answers[0]]) begin
        int rob;
        rob = answers.pop_front();
        if (int'(wdone.rob) != rob || wdone.error != (rob_error_beat[rob] >= 0))
          fail($sformatf("skipped wdone slot %0d error %0d, expected slot %0d", wdone.rob,
                         wdone.error, rob));
        if (!ctl.drain[rob_fn[rob]])
          fail($sformatf("slot %0d of function %0d answered without its SRAM write outside its drain",
                         rob, rob_fn[rob]));
        if (!rob_passed[rob]) begin
          if (aw_index < completed.size() && completed[aw_index] == rob)
            completed.delete(aw_index);
          else fail($sformatf("skipped slot %0d is not the oldest piece without an SRAM AW", rob));
        end
        if (rob_completed_at[rob] + 2 < drain_started) skipped_queued++;
        else skipped_late++;
        rob_state[rob] = RobFree;
        rob_free_at[rob] = cycle + longint'(rnd(8));
        write_busy--;
        drain_pending--;
        writes_skipped++;
      end else if (wdone_expected.size() == 0) begin
        fail("wdone with no write response");
      end else begin
        wdone_exp_t expected;
        int rob;
        expected = wdone_expected.pop_front();
        rob = expected.rob;
        if (rob != answers.pop_front()) fail($sformatf("wdone of slot %0d out of order", rob));
        if (int'(wdone.rob) != rob || wdone.error != expected.error)
          fail($sformatf(
               "wdone slot %0d error %0d, expected slot %0d error %0d",
               wdone.rob,
               wdone.error,
               rob,
               expected.error
               ));
        for (int i = 0; i < rob_length[rob]; i++) begin
          if (sram_mem[rob_sram[rob]+32'(i)] !== rob_data[rob][i]) begin
            fail($sformatf(
                 "SRAM byte %0d of slot %0d lane pair %0d/%0d length %0d",
                 i,
                 rob,
                 rob_lane[rob] % int'(BYTES),
                 rob_sram[rob] % BYTES,
                 rob_length[rob]
                 ));
            break;
          end
        end
        if (expected.error) write_errors_seen++;
        rob_state[rob]   = RobFree;
        rob_free_at[rob] = cycle + longint'(rnd(8));
        write_busy--;
        pieces_written++;
      end
    end
  end

  // SRAM TO HOST MODEL
  typedef struct {
    logic [31:0] sram;
    logic [63:0] host;
    int length;
    bit dropped;  // picked by the write mux during a drain, never reaches the host
    int fn;  // function of the transfer
  } rspec_t;

  rspec_t rspecs[$];
  rspec_t rsent[$];
  rspec_t rwriting[$];
  int host_beat = 0;
  int host_bytes = 0;
  int pieces_sent = 0;
  int stage_busy = 0;
  int host_w_beats = 0;
  int refused_cycles = 0;
  int bursts_dropped = 0;
  int writes_skipped = 0;
  int drain_sram_reads = 0;
  bit ar_held_from_before_drain = 1'b0;
  logic [SX_FN-1:0] drain_before = '0;  // the read stage is registered, so a read set up just before counts
  bit fn_drain_phase = 1'b0;
  int other_accepted = 0;  // pieces of other functions taken during the drain of one
  int other_sram_reads = 0;
  int other_sent = 0;  // host bursts of other functions sent during the drain of one
  int withdrawn = 0;
  bit forget_offers = 1'b0;
  bit hold_ar = 1'b0;  // SRAM AR ready held low
  int stand_in_beats = 0;

  // Coverage only: zero beats standing in for SRAM reads that were not issued,
  // and drain lines moved to the skid register
  int skid_loads = 0;

  always @(posedge clk) begin
    if (rst_n && dut.u_stage.stand_in) stand_in_beats++;
    if (rst_n && |dut.u_rob.skid_load) skid_loads++;
  end

  typedef struct {
    logic [31:0] addr;
    int beats;
  } ar_t;

  ar_t ar_queue[$];
  int r_beat = 0;

  // Piece offer
  always @(posedge clk) begin
    if (!rst_n) begin
      rpiece_valid <= 1'b0;
    end else begin
      if (rpiece_valid && ctl.drain[rpiece.fn]) refused_cycles++;
      if (rpiece_valid && rpiece_ready) begin
        if (ctl.drain[rpiece.fn]) fail("rpiece accepted during a drain of its function");
        if (fn_drain_phase && ctl.drain != '0 && !ctl.drain[rpiece.fn]) other_accepted++;
        rsent.push_back(rspecs.pop_front());
        stage_busy++;
      end
      if (!rpiece_valid || rpiece_ready) begin
        rpiece_valid <= 1'b0;
      end
      // In the drain of one function sx_dma withdraws that function's piece
      // and goes on with the next
      if (fn_drain_phase && rpiece_valid && !rpiece_ready && ctl.drain[rpiece.fn]) begin
        void'(rspecs.pop_front());
        rpiece_valid <= 1'b0;
        withdrawn++;
      end else if (forget_offers) begin
        rpiece_valid <= 1'b0;
        forget_offers = 1'b0;
      end else if ((!rpiece_valid || rpiece_ready) && rspecs.size() > 0 && rnd(100) < 80) begin
        rpiece_valid <= 1'b1;
        rpiece.fn <= SX_FN_W'(rspecs[0].fn);
        rpiece.sram_addr <= rspecs[0].sram;
        rpiece.host_addr <= rspecs[0].host;
        rpiece.length <= SX_PIECE_LEN_W'(rspecs[0].length);
      end
    end
  end

  // SRAM read slave
  always @(posedge clk) begin
    if (!rst_n) begin
      ar_ready <= 1'b0;
      rd_valid <= 1'b0;
      rd_beat  <= '0;
    end else begin
      // An SRAM read issued after the drain of its piece's function began
      // must have been on the port before it
      if (sram_req.ar_valid && sram_rsp.ar_ready && ctl.drain != '0) begin
        bit others;
        others = 1'b0;
        foreach (rsent[i]) begin
          if (sram_req.ar.addr + 32'(BYTES) > rsent[i].sram &&
              sram_req.ar.addr < rsent[i].sram + 32'(rsent[i].length) &&
              !drain_before[rsent[i].fn])
            others = 1'b1;
        end
        if (others) other_sram_reads++;
        else drain_sram_reads++;
        if (!ar_held_from_before_drain && !others)
          fail("SRAM read of a draining function issued after its drain began");
      end
      ar_held_from_before_drain = sram_req.ar_valid && !sram_rsp.ar_ready &&
          (ar_held_from_before_drain || drain_before == '0);
      drain_before = ctl.drain;
      if (sram_req.ar_valid && sram_rsp.ar_ready) begin
        int beats;
        beats = int'(sram_req.ar.len) + 1;
        if (sram_req.ar.size != 3'(SizeCode) || sram_req.ar.burst != 2'b01 ||
            sram_req.ar.addr % BYTES != 0)
          fail("SRAM AR size, burst or alignment wrong");
        if (int'(sram_req.ar.addr[11:0]) + beats * int'(BYTES) > 4096)
          fail("SRAM AR crosses 4 KiB");
        ar_queue.push_back('{sram_req.ar.addr, beats});
      end
      ar_ready <= rnd(100) >= sram_stall && !hold_ar;

      if (sram_rsp.r_valid && sram_req.r_ready) begin
        if (r_beat == ar_queue[0].beats - 1) begin
          void'(ar_queue.pop_front());
          r_beat = 0;
        end else begin
          r_beat++;
        end
      end
      if (!sram_rsp.r_valid || sram_req.r_ready) begin
        rd_valid <= 1'b0;
        if (ar_queue.size() > 0 && rnd(100) >= sram_stall) begin
          sx_sram_r_t next;
          next = '0;
          for (int j = 0; j < int'(BYTES); j++) begin
            next.data[j*8+:8] = sram_mem[ar_queue[0].addr+32'(r_beat*int'(BYTES)+j)];
          end
          next.last = r_beat == ar_queue[0].beats - 1;
          rd_beat  <= next;
          rd_valid <= 1'b1;
        end
      end
    end
  end

  // Host write sink
  always @(posedge clk) begin
    if (!rst_n) begin
      host_aw_ready <= 1'b0;
      host_w_ready  <= 1'b0;
    end else begin
      if (host_aw_valid && host_aw_ready) begin
        rspec_t spec;
        int beats;
        if (rsent.size() == 0) begin
          fail("host AW with no piece");
        end else begin
          spec  = rsent.pop_front();
          beats = beats_of(int'(spec.host[5:0]), spec.length);
          if (int'(host_aw.user) != spec.fn)
            fail($sformatf("host AW carries function %0d, expected %0d", host_aw.user, spec.fn));
          if (host_aw.id != SX_ID_WRITE || host_aw.addr != spec.host ||
              int'(host_aw.len) != beats - 1 || host_aw.size != 3'(SizeCode) ||
              host_aw.burst != 2'b01)
            fail($sformatf(
                 "host AW %h len %0d, expected %h len %0d",
                 host_aw.addr,
                 host_aw.len,
                 spec.host,
                 beats - 1
                 ));
          spec.dropped = ctl.drain[spec.fn];
          if (spec.dropped) bursts_dropped++;
          if (!spec.dropped && ctl.drain != '0) other_sent++;
          rwriting.push_back(spec);
        end
      end
      host_aw_ready <= rnd(100) >= host_stall;

      if (host_w_valid && host_w_ready) begin
        rspec_t spec;
        int beats;
        logic [63:0] base;
        spec  = rwriting[0];
        beats = beats_of(int'(spec.host[5:0]), spec.length);
        base  = (spec.host & ~64'(BYTES - 1)) + 64'(host_beat * int'(BYTES));
        host_w_beats++;
        for (int j = 0; j < int'(BYTES); j++) begin
          if (host_w.strb[j]) begin
            longint index;
            index = longint'(base) + longint'(j) - longint'(spec.host);
            if (index < 0 || index >= longint'(spec.length)) begin
              fail($sformatf("host strobe outside piece, beat %0d lane %0d", host_beat, j));
            end else begin
              host_bytes++;
              if (!spec.dropped && host_w.data[j*8+:8] !== sram_mem[spec.sram+32'(index)])
                fail($sformatf(
                     "host byte %0d of piece sram %h host %h length %0d",
                     index,
                     spec.sram,
                     spec.host,
                     spec.length
                     ));
            end
          end
        end
        if (host_w.last != (host_beat == beats - 1))
          fail($sformatf("host W last wrong on beat %0d of %0d", host_beat, beats));
        if (host_beat == beats - 1 || host_w.last) begin
          if (host_bytes != spec.length)
            fail($sformatf("host piece wrote %0d bytes, expected %0d", host_bytes, spec.length));
          void'(rwriting.pop_front());
          host_beat  = 0;
          host_bytes = 0;
          pieces_sent++;
          stage_busy--;
        end else begin
          host_beat++;
        end
      end
      // The write mux takes W only for a burst whose AW it has taken.
      host_w_ready <= rwriting.size() > 0 && rnd(100) >= host_stall;
    end
  end


  // IDLE CHECK
  // Sampled at the falling edge, once every model process has run.
  always @(negedge clk) begin
    if (rst_n && cycle > 20 && (write_busy > 0 || stage_busy > 0) && idle)
      fail($sformatf("idle_o high with %0d writes and %0d host pieces open", write_busy, stage_busy
           ));
  end

  // STIMULUS
  function automatic void add_write(input int host_lane, input int sram_lane, input int length,
                                   input int fn = -1);
    wspec_t spec;
    spec.host_lane = host_lane;
    spec.sram_lane = sram_lane;
    spec.length = length;
    spec.fn = (fn < 0) ? rnd(SX_FN) : fn;
    wspecs.push_back(spec);
  endfunction

  // Any lane pair and length; bits of the host lane above the beat width vary.
  function automatic void add_write_lanes(input int host_lane, input int sram_lane,
                                          input int length, input int fn = -1);
    int upper;
    upper = rnd(64 / int'(BYTES)) * int'(BYTES);
    add_write(upper + host_lane, sram_lane, length, fn);
  endfunction

  function automatic void add_read(input int sram_lane, input int host_lane, input int length);
    rspec_t spec;
    logic [63:0] page;
    int offset;
    spec.length = length;
    spec.sram = 32'(ReadRegion) + 32'(rnd((SramBytes - ReadRegion - 1024) / BYTES) * BYTES) +
        32'(sram_lane);
    page = {$urandom, $urandom} & 64'h000F_FFFF_FFFF_F000;
    offset = rnd((4096 - length - host_lane) / int'(BYTES) + 1) * int'(BYTES) + host_lane;
    spec.host = page + 64'(offset);
    spec.fn = rnd(SX_FN);
    rspecs.push_back(spec);
  endfunction

  task automatic wait_all_done(input string phase);
    longint start;
    start = cycle;
    while (wspecs.size() > 0 || rspecs.size() > 0 || write_busy > 0 || stage_busy > 0 ||
           drain_pending > 0 || wdone_expected.size() > 0)
      @(posedge clk);
    repeat (20) @(posedge clk);
    if (!idle) fail($sformatf("idle_o low after phase %s", phase));
    $display("phase %s: done in %0d cycles, %0d writes, %0d host pieces", phase, cycle - start,
             pieces_written, pieces_sent);
  endtask

  // Models forget everything in flight when the unit is reset.
  task automatic reset_models();
    wspecs.delete();
    rspecs.delete();
    completed.delete();
    answers.delete();
    bqueue.delete();
    wdone_expected.delete();
    rsent.delete();
    rwriting.delete();
    ar_queue.delete();
    aw_index = 0;
    w_index = 0;
    w_beat = 0;
    w_bytes = 0;
    r_beat = 0;
    host_beat = 0;
    host_bytes = 0;
    write_busy = 0;
    stage_busy = 0;
    drain_pending = 0;
  endtask

  // No port takes a transfer while the unit is in reset.
  always @(negedge clk) begin
    if (!rst_n && cycle > 5 && (wpiece_ready || rpiece_ready || sram_req.r_ready ||
                                sram_req.b_ready || sram_req.aw_valid || sram_req.w_valid ||
                                sram_req.ar_valid || host_aw_valid || host_w_valid || wdone_valid))
      fail("port active during reset");
  end

  initial begin
    real drain_rate;
    longint start;
    int host_beats_before;

    ctl = '0;
    for (int i = 0; i < int'(SramBytes); i++) sram_mem[i] = 8'($urandom);
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // Every lane pair with short pieces, both directions
    for (int host_lane = 0; host_lane < int'(BYTES); host_lane++) begin
      for (int sram_lane = 0; sram_lane < int'(BYTES); sram_lane++) begin
        add_write_lanes(host_lane, sram_lane, 1 + rnd(3 * int'(BYTES)));
        add_read(sram_lane, host_lane, 1 + rnd(3 * int'(BYTES)));
      end
    end
    wait_all_done("lane pairs");

    // Random lengths with backpressure and error responses
    read_error_rate = 5;
    write_error_rate = 5;
    sram_stall = 40;
    host_stall = 40;
    for (int i = 0; i < 400; i++) begin
      int host_lane;
      host_lane = rnd(64);
      add_write(host_lane, rnd(BYTES), 1 + rnd(512 - host_lane % int'(BYTES)));
      add_read(rnd(BYTES), rnd(BYTES), 1 + rnd(512));
    end
    wait_all_done("random lengths");
    if (write_errors_seen == 0) fail("no write error was exercised");

    // Full-size pieces with a read beat on every cycle and a free SRAM port
    read_error_rate = 0;
    write_error_rate = 0;
    sram_stall = 0;
    host_stall = 0;
    r_rate = 100;
    measure = 1'b1;
    for (int i = 0; i < 400; i++) begin
      int host_lane;
      host_lane = rnd(64);
      add_write(host_lane, rnd(BYTES), 512 - host_lane % int'(BYTES));
    end
    wait_all_done("drain throughput");
    measure = 1'b0;
    drain_rate = (conflict_cycles > 0) ? real'(conflict_w_beats) / real'(conflict_cycles) : 0.0;
    $display("drain rate under bank conflicts: %0.3f beats per cycle over %0d cycles", drain_rate,
             conflict_cycles);
    if (conflict_cycles < 1000) fail("throughput window too short");
    if (drain_rate < DrainTarget)
      fail($sformatf("drain rate %0.3f below %0.2f", drain_rate, DrainTarget));

    // Consecutive host beats kept in one bank where the open slots allow, so
    // the drain often waits two cycles or more for a bank
    same_bank = 1'b1;
    same_bank_beats = 0;
    skid_loads = 0;
    host_beats_before = r_beats_sent;
    r_rate = 90;
    start_spread = 100;
    for (int i = 0; i < 300; i++) begin
      int host_lane;
      host_lane = rnd(64);
      add_write(host_lane, rnd(BYTES), 1 + rnd(512 - host_lane % int'(BYTES)));
    end
    wait_all_done("same-bank beats");
    same_bank = 1'b0;
    r_rate = 100;
    start_spread = 20;
    $display("same-bank beats: %0d of %0d", same_bank_beats, r_beats_sent - host_beats_before);
    if (same_bank_beats * 10 < (r_beats_sent - host_beats_before) * 6)
      fail("fewer than 60% of the beats followed one in the same bank");
    if (skid_loads == 0) fail("no drain line went through the skid register");
    $display("skid loads: %0d", skid_loads);

    // One-byte pieces back to back, so the drain sets up a piece every cycle
    for (int i = 0; i < 300; i++) add_write_lanes(rnd(BYTES), rnd(BYTES), 1);
    wait_all_done("one-byte pieces");

    // Host write streaming with full pieces and a free SRAM port
    for (int i = 0; i < 200; i++) add_read(rnd(BYTES), 0, 512);
    start = cycle;
    host_beats_before = host_w_beats;
    wait_all_done("host write streaming");
    $display("host W rate: %0.3f beats per cycle",
             real'(host_w_beats - host_beats_before) / real'(cycle - start - 20));

    // Drain: pieces on offer are refused, staged host bursts are taken and
    // dropped as the write mux does, no SRAM request starts, reads already
    // issued complete and pieces they finish are answered with no SRAM write.
    r_rate = 70;
    sram_stall = 30;
    host_stall = 30;
    for (int i = 0; i < 60; i++) begin
      add_read(rnd(BYTES), rnd(BYTES), 1 + rnd(512));
      add_write_lanes(rnd(BYTES), rnd(BYTES), 1 + rnd(400));
    end
    // SRAM reads are held back around the start of the drain, so pieces taken
    // before it still have reads to withhold
    repeat (20) @(posedge clk);
    hold_ar = 1'b1;
    repeat (150) @(posedge clk);
    if (stage_busy == 0) fail("no piece staged when the drain starts");
    ctl.drain <= '1;
    repeat (10) @(posedge clk);
    hold_ar = 1'b0;
    repeat (290) @(posedge clk);
    for (int i = 0; i < 20000 && (rsent.size() != 0 || rwriting.size() != 0 || stage_busy != 0 ||
                                  write_busy != 0 || drain_pending != 0); i++)
      @(posedge clk);
    repeat (20) @(posedge clk);
    if (refused_cycles == 0) fail("no piece was offered during the drain");
    if (rsent.size() != 0 || rwriting.size() != 0 || stage_busy != 0)
      fail("accepted pieces not finished during drain");
    if (write_busy != 0 || drain_pending != 0) fail("issued host reads not finished during drain");
    if (bursts_dropped == 0) fail("no staged burst was dropped in the drain");
    if (writes_skipped == 0) fail("no completed piece was answered without its SRAM write");
    if (stand_in_beats == 0) fail("no staged piece had its SRAM read withheld");
    $display("drain: %0d bursts dropped, %0d SRAM writes skipped, %0d SRAM reads finished, %0d beats withheld",
             bursts_dropped, writes_skipped, drain_sram_reads, stand_in_beats);
    if (!idle) fail("idle_o low after drain finished");
    // Offers left over from before the drain are forgotten, as sx_dma forgets them
    rspecs.delete();
    forget_offers = 1'b1;
    ctl.clear <= '1;
    @(posedge clk);
    ctl.clear <= '0;
    ctl.drain <= '0;
    for (int i = 0; i < 100; i++) begin
      add_write_lanes(rnd(BYTES), rnd(BYTES), 1 + rnd(400));
    end
    wait_all_done("after drain");

    // Drain of one function while the others go on: its pieces on offer are
    // refused, its staged bursts are dropped without their SRAM reads, and
    // pieces of other functions are taken, read and sent.
    if (SX_FN > 1) begin
      int fd;
      int dropped_before;
      int stand_in_before;
      fn_drain_phase = 1'b1;
      dropped_before = bursts_dropped;
      stand_in_before = stand_in_beats;
      for (int i = 0; i < 120; i++) begin
        add_read(rnd(BYTES), rnd(BYTES), 1 + rnd(512));
        if (i % 2 == 0) add_write_lanes(rnd(BYTES), rnd(BYTES), 1 + rnd(400));
      end
      repeat (20) @(posedge clk);
      hold_ar = 1'b1;
      repeat (150) @(posedge clk);
      // The function of the piece taken last, whose SRAM read still waits
      if (rsent.size() == 0) fail("drain of one function: no piece staged");
      fd = (rsent.size() > 0) ? rsent[$].fn : 0;
      ctl.drain[fd] <= 1'b1;
      repeat (10) @(posedge clk);
      hold_ar = 1'b0;
      for (int i = 0; i < 40000 && (rspecs.size() != 0 || rsent.size() != 0 ||
                                    rwriting.size() != 0 || stage_busy != 0 || write_busy != 0 ||
                                    wspecs.size() != 0 || drain_pending != 0); i++)
        @(posedge clk);
      repeat (20) @(posedge clk);
      $display("drain of function %0d: %0d bursts dropped, %0d offers withdrawn, %0d beats withheld, %0d pieces of others taken, %0d sent, %0d SRAM reads of others",
               fd, bursts_dropped - dropped_before, withdrawn, stand_in_beats - stand_in_before,
               other_accepted, other_sent, other_sram_reads);
      if (rspecs.size() != 0 || rsent.size() != 0 || stage_busy != 0 || write_busy != 0)
        fail("drain of one function: pieces not finished");
      if (bursts_dropped == dropped_before || stand_in_beats == stand_in_before)
        fail("drain of one function: no staged burst dropped or no SRAM read withheld");
      if (other_accepted == 0 || other_sent == 0 || other_sram_reads == 0)
        fail("drain of one function: other functions stalled");
      if (!idle) fail("idle_o low after the drain of one function");
      ctl.clear[fd] <= 1'b1;
      @(posedge clk);
      ctl.clear <= '0;
      ctl.drain <= '0;
      fn_drain_phase = 1'b0;
      wait_all_done("after the drain of one function");
    end

    // Drain of one function on the write path. Its pieces whose SRAM AW has
    // not risen are answered without their write, both those that wait
    // behind a held SRAM AW when the drain begins and those whose host reads
    // end during it, and every piece of the other functions is written.
    if (SX_FN > 1) begin
      int fd;
      int dropped_before;
      fd = rnd(SX_FN);
      writes_skipped = 0;
      skipped_queued = 0;
      skipped_late = 0;
      other_written = 0;
      dropped_before = wpieces_dropped;
      late_fn = fd;
      hold_late = 1'b1;
      for (int i = 0; i < 240; i++) begin
        add_write_lanes(rnd(BYTES), rnd(BYTES), 1 + rnd(400), (i % 3 == 0) ? fd : rnd(SX_FN));
      end
      repeat (20) @(posedge clk);
      hold_aw = 1'b1;
      repeat (150) @(posedge clk);
      drain_started = cycle;
      ctl.drain[fd] <= 1'b1;
      repeat (10) @(posedge clk);
      hold_aw   = 1'b0;
      hold_late = 1'b0;
      for (int i = 0; i < 40000 && (wspecs.size() != 0 || write_busy != 0 ||
                                    drain_pending != 0 || answers.size() != 0); i++)
        @(posedge clk);
      repeat (20) @(posedge clk);
      $display("write drain of function %0d: %0d skipped after waiting, %0d skipped after a late read, %0d offers dropped, %0d writes of others",
               fd, skipped_queued, skipped_late, wpieces_dropped - dropped_before, other_written);
      if (wspecs.size() != 0 || write_busy != 0 || drain_pending != 0 || answers.size() != 0)
        fail("write drain of one function: pieces not finished");
      if (skipped_queued == 0) fail("write drain of one function: no waiting piece was skipped");
      if (skipped_late == 0) fail("write drain of one function: no late piece was skipped");
      if (other_written == 0) fail("write drain of one function: no piece of another function written");
      if (!idle) fail("idle_o low after the write drain of one function");
      ctl.clear[fd] <= 1'b1;
      @(posedge clk);
      ctl.clear <= '0;
      ctl.drain <= '0;
      late_fn = -1;
      for (int i = 0; i < 60; i++) add_write_lanes(rnd(BYTES), rnd(BYTES), 1 + rnd(400), fd);
      wait_all_done("after the write drain of one function");
    end

    // Reset in mid-traffic, then new pieces on offer from the first cycle after it
    for (int i = 0; i < 200; i++) begin
      add_write_lanes(rnd(BYTES), rnd(BYTES), 1 + rnd(400));
      add_read(rnd(BYTES), rnd(BYTES), 1 + rnd(512));
    end
    repeat (700) @(posedge clk);
    if (write_busy == 0 && stage_busy == 0) fail("no traffic at the reset");
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    reset_models();
    for (int i = 0; i < 100; i++) begin
      add_write_lanes(rnd(BYTES), rnd(BYTES), 1 + rnd(400));
      add_read(rnd(BYTES), rnd(BYTES), 1 + rnd(512));
    end
    rst_n <= 1'b1;
    wait_all_done("after reset");

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

  // WATCHDOG
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: test still running after %0d cycles", WatchdogCycles);
  end

endmodule
