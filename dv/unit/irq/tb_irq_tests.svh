// TEST SEQUENCES

// The (threshold + 1)th CQE since the last message sends one, and none comes earlier.
task automatic test_threshold(input int threshold);
  int v = 1 + $urandom_range(VECTORS - 2);
  int base = messages[v];
  configure(1'b1, threshold, 0, 8);
  for (int i = 1; i <= 3 * (threshold + 1) + 1; i++) begin
    post_settled(v);
    expect_messages(v, base + i / (threshold + 1), $sformatf("threshold %0d, CQE %0d", threshold, i
                    ));
  end
  // The CQE left over is sent by a shutdown flush
  pulse_ctl("flush");
  wait_idle();
  expect_messages(v, base + 4, "threshold flush");
  pulse_ctl("start");
endtask

// A threshold lowered below a vector's count sends the message with the next CQE.
task automatic test_threshold_lowered();
  int v = 1 + $urandom_range(VECTORS - 2);
  int base = messages[v];
  configure(1'b1, 9, 0, 8);
  for (int i = 0; i < 5; i++) post_settled(v);
  expect_messages(v, base, "five CQEs below a threshold of 9");
  configure(1'b1, 2, 0, 8);
  post_settled(v);
  expect_messages(v, base + 1, "CQE after the threshold was lowered");
endtask

// With only a time, a message leaves one to two ticks of the aggregation time after the first
// CQE, plus one sweep of the vectors.
task automatic test_time(input int time_units, input int tick);
  int v = 1 + $urandom_range(VECTORS - 2);
  int base = messages[v];
  longint first;
  longint earliest;
  longint latest;
  configure(1'b1, 255, time_units, tick);
  wait_cycles($urandom_range(tick));
  post(v);
  wait_posted();
  first = last_post_cycle[v];
  // More CQEs well inside the window share the message
  if (time_units >= 2 && tick >= 40) begin
    for (int i = 0; i < 3; i++) begin
      wait_cycles($urandom_range(tick / 8));
      post(v);
    end
  end
  earliest = first + longint'(time_units - 1) * tick;
  latest = first + longint'(time_units) * tick + VECTORS + FireLatency;
  while (messages[v] == base && cycle <= latest + 10) @(negedge clk);
  if (messages[v] != base + 1) begin
    fail($sformatf("time %0d tick %0d: no message %0d cycles after the first CQE", time_units,
                   tick, cycle - first));
  end else if (last_message_cycle[v] < earliest || last_message_cycle[v] > latest) begin
    fail($sformatf("time %0d tick %0d: message %0d cycles after the first CQE, expected %0d to %0d",
                   time_units, tick, last_message_cycle[v] - first, earliest - first,
                   latest - first));
  end
  wait_idle();
  expect_messages(v, base + 1, "time, CQEs within the window share one message");
endtask

// Threshold and time together: whichever comes first.
task automatic test_both();
  int v = 1 + $urandom_range(VECTORS - 2);
  int base = messages[v];
  longint first;
  configure(1'b1, 3, 2, 100);
  for (int i = 0; i < 4; i++) post(v);
  wait_posted();
  wait_cycles(FireLatency);
  expect_messages(v, base + 1, "both, threshold first");
  post(v);
  wait_posted();
  first = last_post_cycle[v];
  wait_cycles(100);
  expect_messages(v, base + 1, "both, before the time");
  wait_idle();
  expect_messages(v, base + 2, "both, time first");
  if (last_message_cycle[v] - first > 200 + VECTORS + FireLatency) fail("both: time message late");
endtask

// Vector 0 and vectors with their CD bit set send a message for every CQE.
task automatic test_not_aggregated();
  int cd_vector = 1 + $urandom_range(VECTORS - 2);
  int base0 = messages[0];
  int base_cd;
  configure(1'b1, 7, 0, 8);
  @(negedge clk);
  fw_cfg.coal_disable = '0;
  fw_cfg.coal_disable[cd_vector] = 1'b1;
  base_cd = messages[cd_vector];
  for (int i = 1; i <= 5; i++) begin
    post_settled(0);
    expect_messages(0, base0 + i, "vector 0 with coalescing on");
    post_settled(cd_vector);
    expect_messages(cd_vector, base_cd + i, "vector with CD set");
  end

  // Setting CD on an armed vector sends what it holds
  begin
    int v = (cd_vector % (int'(VECTORS) - 1)) + 1;
    int base = messages[v];
    post_settled(v);
    post_settled(v);
    expect_messages(v, base, "CD clear, below the threshold");
    @(negedge clk);
    fw_cfg.coal_disable[v] = 1'b1;
    wait_idle();
    expect_messages(v, base + 1, "CD set on an armed vector");
  end
  @(negedge clk);
  fw_cfg.coal_disable = '0;
endtask

// Coalescing turned off sends every armed vector and then fires each CQE.
task automatic test_coalescing_off();
  int v = 1 + $urandom_range(VECTORS - 2);
  int base = messages[v];
  configure(1'b1, 9, 0, 8);
  post_settled(v);
  expect_messages(v, base, "coalescing on, one CQE");
  configure(1'b0, 9, 0, 8);
  wait_idle();
  expect_messages(v, base + 1, "coalescing turned off");
  post_settled(v);
  expect_messages(v, base + 2, "coalescing off");
endtask

// A shutdown flush sends every armed vector at once and disarms it, and later CQEs fire at once.
int fires = 0;

always @(posedge clk) begin
  if (rst_n && fire_valid) fires++;
end

task automatic test_flush();
  int armed[$];
  int base[VECTORS];
  longint start;
  configure(1'b1, 200, 0, 8);
  for (int v = 0; v < int'(VECTORS); v++) base[v] = messages[v];
  for (int v = 1; v < int'(VECTORS); v++) begin
    if ($urandom_range(2) != 0) begin
      armed.push_back(v);
      repeat ($urandom_range(1, 3)) post(v);
    end
  end
  wait_posted();
  wait_cycles(FireLatency);
  foreach (armed[i]) expect_messages(armed[i], base[armed[i]], "before the flush");
  if (irq_idle) fail("sx_irq idle with armed vectors");
  start = cycle;
  fires = 0;
  pulse_ctl("flush");
  // Fires leave on consecutive cycles
  repeat (armed.size() + 2) @(negedge clk);
  if (fires != armed.size()) begin
    fail($sformatf("flush: %0d fires in %0d cycles for %0d armed vectors", fires, cycle - start,
                   armed.size()));
  end
  wait_idle();
  foreach (armed[i]) expect_messages(armed[i], base[armed[i]] + 1, "flush");
  for (int v = 1; v < int'(VECTORS); v += 9) begin
    int previous = messages[v];
    post_settled(v);
    expect_messages(v, previous + 1, "CQE after the flush");
  end
  pulse_ctl("start");
endtask

// A drain clears counts and timers, fires nothing and sets no PBA bit.
task automatic test_drain();
  int v = 1 + $urandom_range(VECTORS - 2);
  int masked = (v % (int'(VECTORS) - 1)) + 1;
  logic [VECTORS-1:0] pba_before;
  int base;
  configure(1'b1, 3, 5, 50);
  set_mask(masked, 1'b1);
  for (int i = 0; i < 3; i++) begin
    post(v);
    post(masked);
  end
  post(0);
  wait_posted();
  wait_cycles(FireLatency);
  @(negedge clk);
  ctl.drain = '1;
  ctl.run = '0;
  pba_before = pba;
  base = messages[v];
  for (int i = 0; i < 6; i++) begin
    post(v);
    post(masked);
    post(0);
  end
  fork
    begin
      for (int c = 0; c < 600; c++) begin
        @(posedge clk);
        if (fire_valid) fail("fire during a drain");
        if (pba != pba_before) fail("PBA changed during a drain");
      end
    end
  join
  if (!irq_idle) fail("sx_irq not idle in a drain");
  pulse_ctl("clear");
  @(negedge clk);
  ctl.drain = '0;
  pulse_ctl("start");
  ctl.run = '1;

  // What the drain dropped is owed nothing
  for (int u = 0; u < int'(VECTORS); u++) since_message[u] = 0;
  base = messages[v];
  for (int i = 0; i < 3; i++) post_settled(v);
  expect_messages(v, base, "count restarted after the drain");
  post_settled(v);
  expect_messages(v, base + 1, "threshold after the drain");
  set_mask(masked, 1'b0);
  wait_idle();
endtask

// A fire that finds a queued message of its vector merges into it.
task automatic test_merge();
  int v = 1 + $urandom_range(VECTORS - 2);
  int base = messages[v];
  configure(1'b0, 0, 0, 8);
  @(negedge clk);
  aw_ready_percent = 0;
  for (int i = 0; i < 12; i++) post(v);
  wait_posted();
  wait_cycles(40);
  @(negedge clk);
  aw_ready_percent = 100;
  wait_idle();
  expect_messages(v, base + 1, "twelve CQEs behind a stalled mux");

  // A CQE on every slot with the mux free: never a message without a CQE before it
  for (int round = 0; round < 20; round++) begin
    for (int i = 0; i < 6; i++) post(v);
    wait_idle();
  end
  if (messages[v] > posts[v]) fail("merge: more messages than CQEs");
endtask

// A message waits at the mux and a CQE of its vector takes the mux offset
// cycles after it. A CQE ahead of the message is covered by it, and one behind
// it needs a message of its own.
task automatic test_message_offset(input bit coalescing, input int offset);
  int v = 1 + $urandom_range(VECTORS - 2);
  int base = messages[v];
  int expected;
  configure(coalescing, 0, 0, 8);
  @(negedge clk);
  directed = 1;
  aw_wait = -1;
  cqe_wait = 0;
  post(v);
  wait_posted();
  wait_cycles(FireLatency);
  if (!aw_valid || messages[v] != base) fail($sformatf("offset %0d: message not held", offset));

  // The AW is taken aw_wait cycles and the CQE slot cqe_wait cycles after this edge.
  @(negedge clk);
  aw_wait = (offset < 0) ? 4 - offset : 4;
  cqe_wait = (offset < 0) ? 4 : 4 + offset;
  post(v);
  wait_idle();
  directed = 0;

  // At offset 0 the CQE has the mux first, so the message follows it.
  expected = base + ((offset <= 0) ? 1 : 2);
  if (since_message[v] != 0) begin
    fail($sformatf("offset %0d, coalescing %0d: vector %0d has a CQE with no message after it",
                   offset, coalescing, v));
  end
  expect_messages(v, expected, $sformatf("offset %0d, coalescing %0d", offset, coalescing));
endtask

// A CQ that fills while its vector is masked gives one message on the unmask.
task automatic test_masked_fill(input bit coalescing);
  int v = 1 + $urandom_range(VECTORS - 2);
  int base = messages[v];
  configure(coalescing, 3, 0, 8);
  set_mask(v, 1'b1);
  for (int i = 0; i < 7; i++) post_settled(v);
  expect_messages(v, base, "masked fill");
  if (!pba[v]) fail("masked fill: PBA bit not set");
  set_mask(v, 1'b0);
  wait_idle();
  expect_messages(v, base + 1, $sformatf("unmask after a masked fill, coalescing %0d", coalescing));
  if (pba[v]) fail("masked fill: PBA bit left set");
  wait_cycles(200);
  expect_messages(v, base + 1, "nothing after the unmask message");
endtask

// Random CQEs, masks, function mask, configuration and mux back-pressure.
task automatic test_random(input int cqes);
  bit running = 1;
  aw_ready_percent = 50;
  fork
    begin
      for (int i = 0; i < cqes; i++) begin
        int v = ($urandom_range(3) == 0) ? 0 : $urandom_range(VECTORS - 1);
        post(v, $urandom_range(9) != 0);
        if ($urandom_range(3) == 0) wait_cycles($urandom_range(8));
        if (post_queue.size() > 8) wait_posted();
      end
      wait_posted();
      running = 0;
    end
    begin
      while (running) begin
        wait_cycles($urandom_range(20, 80));
        case ($urandom_range(4))
          0: set_mask($urandom_range(VECTORS - 1), 1'($urandom_range(1)));
          1: begin
            @(negedge clk);
            if (pcie.msix_fmask != '0) begin
              for (int v = 0; v < int'(VECTORS); v++) if (pba[v] && !mask[v]) released[v]++;
            end
            pcie.msix_fmask = (pcie.msix_fmask != '0) ? '0 : '1;
          end
          2: configure(1'($urandom_range(1)), $urandom_range(6), $urandom_range(4), $urandom_range(1, 40));
          3: begin
            @(negedge clk);
            fw_cfg.coal_disable[$urandom_range(VECTORS - 1)] = 1'($urandom_range(1));
          end
          default: aw_ready_percent = $urandom_range(10, 100);
        endcase
      end
    end
  join

  // Open everything and flush
  @(negedge clk);
  aw_ready_percent = 100;
  if (pcie.msix_fmask != '0) begin
    for (int v = 0; v < int'(VECTORS); v++) if (pba[v] && !mask[v]) released[v]++;
  end
  pcie.msix_fmask = '0;
  wait_cycles(2);
  pulse_ctl("flush");
  wait_idle();
  check_covered("random, flushed with masks as left");
  for (int v = 0; v < int'(VECTORS); v++) set_mask(v, 1'b0);
  wait_idle();
  for (int v = 0; v < int'(VECTORS); v++) begin
    if (since_message[v] != 0) fail($sformatf("random: vector %0d owed a message at the end", v));
    if (messages[v] > posts[v]) fail($sformatf("random: vector %0d sent more messages than CQEs", v));
  end
  pulse_ctl("start");
endtask


// FUNCTIONS
// Vectors are split into equal ranges, one per function, so each function has
// a first vector (its admin CQ vector) and vectors that may aggregate.
localparam int unsigned FnVectors = VECTORS / SX_FN;

function automatic int fn_base(input int f);
  return f * int'(FnVectors);
endfunction

task automatic split_vectors();
  @(negedge clk);
  for (int f = 0; f < SX_FN; f++) begin
    fw_cfg.fn[f].vec_base = SX_VEC_W'(fn_base(f));
    fw_cfg.fn[f].vec_count = SX_VCNT_W'((f == SX_FN - 1) ? VECTORS - fn_base(f) : FnVectors);
  end
  for (int v = 0; v < int'(VECTORS); v++) begin
    vector_fn[v] = SX_FN_W'((v / int'(FnVectors) < SX_FN) ? v / int'(FnVectors) : SX_FN - 1);
  end
endtask

task automatic join_vectors();
  @(negedge clk);
  for (int f = 0; f < SX_FN; f++) begin
    fw_cfg.fn[f].vec_base = '0;
    fw_cfg.fn[f].vec_count = '0;
  end
  fw_cfg.fn[0].vec_count = SX_VCNT_W'(VECTORS);
  vector_fn = '0;
endtask

// Threshold, time and the coalescing enable follow the function that owns
// the vector, and the first vector of every function fires each CQE.
task automatic test_fn_coalescing();
  int v1 = fn_base(1) + 1;
  int v2 = fn_base(2) + 2;
  int v3 = fn_base(3) + 1;
  int first2 = fn_base(2);
  int b1 = messages[v1];
  int b2 = messages[v2];
  int b3 = messages[v3];
  int bf = messages[first2];
  longint first;
  split_vectors();
  configure(1'b1, 7, 0, 8);
  configure_fn(1, 1'b1, 1, 0);
  configure_fn(2, 1'b1, 4, 0);
  configure_fn(3, 1'b0, 7, 0);
  for (int i = 1; i <= 10; i++) begin
    post_settled(v1);
    expect_messages(v1, b1 + i / 2, $sformatf("function 1 threshold 1, CQE %0d", i));
    post_settled(v2);
    expect_messages(v2, b2 + i / 5, $sformatf("function 2 threshold 4, CQE %0d", i));
    post_settled(v3);
    expect_messages(v3, b3 + i, $sformatf("function 3 coalescing off, CQE %0d", i));
    post_settled(first2);
    expect_messages(first2, bf + i, $sformatf("first vector of function 2, CQE %0d", i));
  end

  // Time on function 1 only: its vector is sent, function 2 waits for its count
  configure(1'b1, 255, 0, 50);
  configure_fn(1, 1'b1, 255, 2);
  b1 = messages[v1];
  b2 = messages[v2];
  post(v1);
  post(v2);
  wait_posted();
  first = cycle;
  wait_cycles(2 * 50 + VECTORS + 2 * FireLatency);
  expect_messages(v1, b1 + 1, "function 1 time of 2 ticks");
  expect_messages(v2, b2, "function 2 without a time");
  pulse_ctl("flush");
  wait_idle();
  expect_messages(v2, b2 + 1, "function 2 flushed");
  pulse_ctl("start");
  join_vectors();
endtask

// A vector that joins a function's range loses its count and its timer.
task automatic test_vector_reset();
  int v = (SX_FN > 1) ? fn_base(SX_FN - 1) + 1 : 1 + $urandom_range(VECTORS - 2);
  int base;
  if (SX_FN > 1) split_vectors();
  configure(1'b1, 3, 0, 8);
  base = messages[v];
  for (int i = 0; i < 3; i++) post_settled(v);
  expect_messages(v, base, "three CQEs below a threshold of 3");
  @(negedge clk);
  vector_reset[v] = 1'b1;
  @(negedge clk);
  vector_reset[v] = 1'b0;
  since_message[v] = 0;
  // The reset also masks the vector and empties its entry
  table_write(v, 0, 2'b11, MsgAddrBase + 64'(16 * v));
  table_write(v, 1, 2'b11, {31'b0, 1'b0, MsgDataBase + 32'(v)});
  for (int i = 0; i < 3; i++) post_settled(v);
  expect_messages(v, base, "count restarted by the vector reset");
  post_settled(v);
  expect_messages(v, base + 1, "threshold after the vector reset");

  // A timer running at the reset is gone with it
  configure(1'b1, 255, 2, 50);
  post_settled(v);
  @(negedge clk);
  vector_reset[v] = 1'b1;
  @(negedge clk);
  vector_reset[v] = 1'b0;
  since_message[v] = 0;
  table_write(v, 0, 2'b11, MsgAddrBase + 64'(16 * v));
  table_write(v, 1, 2'b11, {31'b0, 1'b0, MsgDataBase + 32'(v)});
  wait_cycles(4 * 50 + 2 * VECTORS + FireLatency);
  expect_messages(v, base + 1, "timer cleared by the vector reset");
  wait_idle();
  if (SX_FN > 1) join_vectors();
endtask

// A flush of one function sends that function's armed vectors only.
task automatic test_fn_flush();
  int armed1[$];
  int armed2[$];
  int base[VECTORS];
  split_vectors();
  configure(1'b1, 200, 0, 8);
  for (int v = 0; v < int'(VECTORS); v++) base[v] = messages[v];
  for (int v = fn_base(1) + 1; v < fn_base(2); v++) begin
    if ($urandom_range(1) != 0 || armed1.size() == 0) begin
      armed1.push_back(v);
      repeat ($urandom_range(1, 3)) post(v);
    end
  end
  for (int v = fn_base(2) + 1; v < fn_base(3); v += 2) begin
    armed2.push_back(v);
    post(v);
  end
  wait_posted();
  wait_cycles(FireLatency);
  if (irq_active[1] != 1'b1 || irq_active[2] != 1'b1) fail("armed functions not active");
  fires = 0;
  @(negedge clk);
  ctl.flush[1] = 1'b1;
  @(negedge clk);
  ctl.flush[1] = 1'b0;
  repeat (armed1.size() + 2) @(negedge clk);
  if (fires != armed1.size()) begin
    fail($sformatf("function flush: %0d fires for %0d armed vectors", fires, armed1.size()));
  end
  wait_cycles(40);
  foreach (armed1[i]) expect_messages(armed1[i], base[armed1[i]] + 1, "function 1 flushed");
  foreach (armed2[i]) expect_messages(armed2[i], base[armed2[i]], "function 2 not flushed");
  if (irq_active[1]) fail("function 1 active after its flush");
  if (!irq_active[2]) fail("function 2 not active with armed vectors");
  post_settled(armed1[0]);
  expect_messages(armed1[0], base[armed1[0]] + 2, "CQE of function 1 after its flush");
  post_settled(armed2[0]);
  expect_messages(armed2[0], base[armed2[0]], "CQE of function 2 still aggregated");
  pulse_ctl("flush");
  wait_idle();
  foreach (armed2[i]) expect_messages(armed2[i], base[armed2[i]] + 1, "function 2 flushed");
  pulse_ctl("start");
  join_vectors();
endtask

// A drain of one function drops its fires, counts and messages, while
// another function goes on.
task automatic test_fn_drain();
  int v1 = fn_base(1) + 1;
  int v1b = fn_base(1) + 2;
  int v1c = fn_base(1) + 3;
  int v2 = fn_base(2) + 1;
  int b1;
  int b1b;
  int b1c;
  int b2;
  bit watching = 1;
  split_vectors();
  configure(1'b1, 3, 0, 8);

  // Two messages of function 1 behind a stalled mux: one held here, one in sx_regs
  configure_fn(1, 1'b0, 3, 0);
  @(negedge clk);
  aw_ready_percent = 0;
  b1 = messages[v1];
  b1b = messages[v1b];
  post(v1);
  wait_posted();
  wait_cycles(FireLatency);
  post(v1b);
  wait_posted();
  wait_cycles(FireLatency);
  if (!aw_valid || !msg_valid) fail("function drain: messages not waiting");
  configure_fn(1, 1'b1, 3, 0);
  for (int i = 0; i < 2; i++) begin
    post(v2);
    post(v1c);
  end
  wait_posted();
  wait_cycles(FireLatency);
  b2 = messages[v2];
  b1c = messages[v1c];

  @(negedge clk);
  ctl.drain[1] = 1'b1;
  ctl.run[1] = 1'b0;
  fork
    begin
      while (watching) begin
        @(posedge clk);
        if (fire_valid && vector_fn[fire_vector] == SX_FN_W'(1)) fail("fire of a draining function");
      end
    end
    begin
      wait_cycles(2);
      @(negedge clk);
      aw_ready_percent = 100;
      for (int i = 0; i < 6; i++) post(v1);
      post(v2);
      post(v2);
      wait_posted();
      wait_cycles(40);
      watching = 0;
    end
  join
  expect_messages(v1, b1 + 1, "message offered before the drain");
  expect_messages(v1b, b1b, "message of a draining function dropped");
  expect_messages(v1c, b1c, "armed vector of a draining function");
  expect_messages(v2, b2 + 1, "other function during the drain");
  if (irq_active[1]) fail("draining function still active");
  since_message[v1] = 0;
  since_message[v1b] = 0;
  since_message[v1c] = 0;

  pulse_ctl("clear");
  @(negedge clk);
  ctl.drain[1] = 1'b0;
  pulse_ctl("start");
  ctl.run[1] = 1'b1;
  b1 = messages[v1];
  for (int i = 0; i < 3; i++) post_settled(v1);
  expect_messages(v1, b1, "function 1 count restarted after its drain");
  post_settled(v1);
  expect_messages(v1, b1 + 1, "function 1 threshold after its drain");
  b1c = messages[v1c];
  for (int i = 0; i < 3; i++) post_settled(v1c);
  expect_messages(v1c, b1c, "armed vector restarted after its drain");
  post_settled(v1c);
  expect_messages(v1c, b1c + 1, "armed vector threshold after its drain");
  wait_idle();
  join_vectors();
endtask

// MAIN
initial begin
  ctl = '0;
  ctl.run = '1;
  ctl.fetch = '1;
  fw_cfg = '0;
  fw_cfg.coal_tick = 16'd36000;
  fw_cfg.fn[0].vec_count = SX_VCNT_W'(VECTORS);
  pcie = '0;
  pcie.msix_en = '1;
  pcie.bus_master_en = '1;
  vector_fn = '0;
  vector_reset = '0;
  host_we = 1'b0;
  host_wvector = '0;
  host_wword = 1'b0;
  host_wdword = '0;
  host_wdata = '0;
  posted = '0;
  for (int v = 0; v < int'(VECTORS); v++) begin
    posts[v] = 0;
    since_message[v] = 0;
    messages[v] = 0;
    released[v] = 0;
  end
  repeat (3) @(negedge clk);
  rst_n = 1'b1;
  program_vectors();
  wait_idle();

  for (int t = 0; t < 4; t++) test_threshold(t == 3 ? 7 : t);
  test_threshold_lowered();
  test_time(1, 50);
  test_time(3, 100);
  test_time(2, 1);
  test_time(4, 30);
  test_both();
  test_not_aggregated();
  test_coalescing_off();
  test_flush();
  test_drain();
  test_merge();
  for (int offset = -3; offset <= 3; offset++) begin
    test_message_offset(1'b1, offset);
    test_message_offset(1'b0, offset);
  end
  test_masked_fill(1'b0);
  test_masked_fill(1'b1);
  test_vector_reset();
  if (SX_FN > 1) begin
    test_fn_coalescing();
    test_fn_flush();
    test_fn_drain();
  end
  test_random(3000);
  if (users_checked == 0) fail("no message function checked");

  $display("checked: %0d messages, %0d shared by several CQEs", messages.sum(), merges_seen);
  if (errors == 0) begin
    $display("TEST PASSED");
    $finish;
  end else begin
    $fatal(1, "TEST FAILED: %0d errors", errors);
  end
end
