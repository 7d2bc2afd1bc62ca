// ----------------------------------------------------------------------------
// tb.sv
// Unit test of the staging class choice
// ----------------------------------------------------------------------------
module tb;
  import dn_tb_pkg::*;

  localparam int CLASSES = 8;
  localparam int CONTEXTS = 16;
  localparam int PARK_W = 5;
  localparam int FRAME_MAX = 4160;
  localparam int LIMIT_UNITS = 1024;
  localparam int UNIT = 64;
  localparam int LAG = 4;
  localparam int RECENT = 4;
  localparam int HISTORY = 8;
  localparam int PAYLOAD_CYCLES = 300;
  localparam int WARM_CYCLES = 6000;
  localparam int PHASE_CYCLES = 40000;
  localparam int POOL_BYTES = 131072;

  // ==========================================================================
  // Design under test
  // ==========================================================================
  logic                       clk;
  logic                       rst;
  logic [              127:0] weights;
  logic [               15:0] limit;
  logic [                7:0] ring_valid;
  logic [                7:0] ring_wake;
  logic                       spare;
  logic                       room;
  wire                        pop;
  wire  [                2:0] pop_class;
  logic                       refund_valid;
  logic [                2:0] refund_class;
  logic [               13:0] refund_bytes;
  logic                       return_valid;
  logic [                2:0] return_class;
  logic                       sent_valid;
  logic [                2:0] sent_class;
  logic [               13:0] sent_bytes;
  logic [CLASSES*PARK_W-1:0]  parked;

  dn_sched_class #(
      .PARK_W(PARK_W)
  ) dut (
      .clk         (clk),
      .rst         (rst),
      .weights     (weights),
      .limit       (limit),
      .ring_valid  (ring_valid),
      .ring_wake   (ring_wake),
      .spare       (spare),
      .room        (room),
      .pop         (pop),
      .pop_class   (pop_class),
      .refund_valid(refund_valid),
      .refund_class(refund_class),
      .refund_bytes(refund_bytes),
      .return_valid(return_valid),
      .return_class(return_class),
      .sent_valid  (sent_valid),
      .sent_class  (sent_class),
      .sent_bytes  (sent_bytes),
      .parked      (parked)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ==========================================================================
  // Model of the staging contexts, rings and class arbiter
  // ==========================================================================
  typedef struct {
    int cls;
    longint done;
    bit requeue;
    bit park;
  } context_t;

  typedef struct {
    int bytes;
    longint ready;
  } packet_t;

  dn_rand      rng;
  int          errors;
  longint      cycle;
  int          weight        [CLASSES];
  real         drain_rate    [CLASSES];
  int          ring_qps      [CLASSES];
  bit          parks_next    [CLASSES];
  bit          gone          [CLASSES];
  context_t    contexts      [$];
  packet_t     ready_queue   [CLASSES][$];
  longint      ahead         [CLASSES];
  longint      history       [HISTORY][CLASSES];
  int          recent_pops   [$];
  real         tokens        [CLASSES];
  int          arbiter_rr;
  bit          pooled;

  // window figures
  bit          measuring;
  longint      window_cycles;
  longint      drained       [CLASSES];
  longint      wanted        [CLASSES];
  longint      starved       [CLASSES];
  real         ahead_sum     [CLASSES];
  longint      ahead_max     [CLASSES];
  longint      pops          [CLASSES];
  longint      order_checks;

  task automatic fail(string text);
    errors++;
    if (errors < 50) $error("%s", text);
  endtask

  // counts that the design sees, without contexts parked on a key miss
  function automatic longint held_of(int c);
    longint value = ahead[c];
    foreach (contexts[k]) begin
      if (contexts[k].cls == c && contexts[k].park) value -= FRAME_MAX;
    end
    return value;
  endfunction

  function automatic int parked_of(int c);
    int count = 0;
    foreach (contexts[k]) begin
      if (contexts[k].cls == c && contexts[k].park) count++;
    end
    return count;
  endfunction

  // weighted part of the limit among the classes that are on a ring or hold
  // staged bytes
  function automatic real share_of(int c);
    longint sum = 0;
    for (int d = 0; d < CLASSES; d++) begin
      if (ring_qps[d] != 0 || held_of(d) != 0 || d == c) sum += weight[d];
    end
    return real'(pooled ? POOL_BYTES : int'(limit) * UNIT) * real'(weight[c]) / real'(sum);
  endfunction

  function automatic longint held_total();
    longint sum = 0;
    for (int c = 0; c < CLASSES; c++) sum += held_of(c);
    return sum;
  endfunction

  // ratio order of the counts LAG cycles back, in the design's 64-byte units
  function automatic bit ahead_of(int p, int q);
    longint cp = history[LAG%HISTORY][p] / UNIT;
    longint cq = history[LAG%HISTORY][q] / UNIT;
    return cp * weight[q] <= cq * weight[p];
  endfunction

  // ==========================================================================
  // Checks of each pop
  // ==========================================================================
  // The popped class must have a QP on a ring, and no other class on a ring
  // that is clearly below its limit may have fewer bytes per unit of weight
  // in the counts the choice is made from. A class popped in the last RECENT
  // cycles gives way to any such class.
  task automatic check_pop(int p);
    bit was_recent = 0;
    foreach (recent_pops[k]) begin
      if (recent_pops[k] == p) was_recent = 1;
    end
    if (!ring_valid[p]) fail($sformatf("cycle %0d: class %0d popped with no QP on its ring", cycle, p));
    if (!pooled) begin
      longint total = 0;
      for (int q = 0; q < CLASSES; q++) total += history[LAG%HISTORY][q];
      if (real'(history[LAG%HISTORY][p]) > share_of(p) + real'(FRAME_MAX) && total > longint'(limit) * UNIT)
        fail($sformatf("cycle %0d: class %0d popped over its part with %0d bytes staged in all", cycle, p, total));
    end
    for (int q = 0; q < CLASSES; q++) begin
      bit q_recent = 0;
      bit clear;
      if (q == p || !ring_valid[q]) continue;
      foreach (recent_pops[k]) begin
        if (recent_pops[k] == q) q_recent = 1;
      end
      clear = pooled || (real'(held_of(q)) + real'(2 * FRAME_MAX) < share_of(q));
      if (!clear) continue;
      if (was_recent && !q_recent) begin
        fail($sformatf("cycle %0d: class %0d popped again although class %0d was ready", cycle, p, q));
      end else if (!q_recent && !ahead_of(p, q)) begin
        fail($sformatf("cycle %0d: class %0d popped with %0d bytes ahead before class %0d with %0d",
                       cycle, p, history[LAG%HISTORY][p], q, history[LAG%HISTORY][q]));
      end
      order_checks++;
    end
  endtask

  // ==========================================================================
  // One cycle of the model
  // ==========================================================================
  task automatic step();
    int          p;
    bit          refunded = 0;
    bit          returned = 0;
    int          next_ctx [$];
    packet_t     packet;
    int          pick;
    int          bytes;

    // pop taken by the design in this cycle
    if (pop) begin
      p = int'(pop_class);
      check_pop(p);
      if (ring_qps[p] > 0) ring_qps[p]--;
      ahead[p] += FRAME_MAX;
      pops[p]++;
      contexts.push_back('{cls: p, done: cycle + rng.range(20, 80), requeue: (rng.range(0, 19) == 0),
                           park: parks_next[p]});
    end
    recent_pops.push_front(pop ? int'(pop_class) : -1);
    if (recent_pops.size() > RECENT) recent_pops.pop_back();

    // events of the next cycle
    refund_valid <= 1'b0;
    return_valid <= 1'b0;
    sent_valid   <= 1'b0;
    foreach (contexts[k]) begin
      if (contexts[k].park || contexts[k].done > cycle) continue;
      if (contexts[k].requeue && !returned) begin
        returned = 1;
        return_valid <= 1'b1;
        return_class <= 3'(contexts[k].cls);
        ahead[contexts[k].cls] -= FRAME_MAX;
        if (!gone[contexts[k].cls]) ring_qps[contexts[k].cls]++;
        next_ctx.push_back(k);
      end else if (!contexts[k].requeue && !refunded) begin
        refunded = 1;
        bytes = (rng.range(0, 3) == 0) ? int'(rng.range(64, FRAME_MAX)) : FRAME_MAX;
        refund_valid <= 1'b1;
        refund_class <= 3'(contexts[k].cls);
        refund_bytes <= 14'(FRAME_MAX - bytes);
        ahead[contexts[k].cls] -= FRAME_MAX - bytes;
        ready_queue[contexts[k].cls].push_back('{bytes: bytes, ready: cycle + PAYLOAD_CYCLES});
        if (!gone[contexts[k].cls]) ring_qps[contexts[k].cls]++;
        next_ctx.push_back(k);
      end
    end
    for (int k = next_ctx.size() - 1; k >= 0; k--) contexts.delete(next_ctx[k]);

    // class arbiter, one packet a cycle, each class at its own byte rate
    pick = -1;
    for (int n = 0; n < CLASSES; n++) begin
      int c = (arbiter_rr + n) % CLASSES;
      if (drain_rate[c] == 0.0) continue;
      tokens[c] += drain_rate[c];
      if (tokens[c] > real'(2 * FRAME_MAX)) tokens[c] = real'(2 * FRAME_MAX);
    end
    for (int n = 0; n < CLASSES; n++) begin
      int c = (arbiter_rr + n) % CLASSES;
      bit has = ready_queue[c].size() != 0 && ready_queue[c][0].ready <= cycle;
      if (drain_rate[c] == 0.0) continue;
      if (measuring && tokens[c] >= real'(FRAME_MAX)) begin
        wanted[c]++;
        if (!has) starved[c]++;
      end
      if (pick < 0 && has && tokens[c] >= real'(ready_queue[c][0].bytes)) pick = c;
    end
    if (pick >= 0) begin
      packet = ready_queue[pick].pop_front();
      tokens[pick] -= real'(packet.bytes);
      arbiter_rr = (pick + 1) % CLASSES;
      sent_valid <= 1'b1;
      sent_class <= 3'(pick);
      sent_bytes <= 14'(packet.bytes);
      ahead[pick] -= packet.bytes;
      if (measuring) drained[pick] += packet.bytes;
    end

    // rings, parked contexts and free contexts
    for (int c = 0; c < CLASSES; c++) begin
      ring_valid[c] <= (ring_qps[c] != 0);
      parked[c*PARK_W+:PARK_W] <= PARK_W'(parked_of(c));
      if (measuring) begin
        ahead_sum[c] += real'(held_of(c));
        if (held_of(c) > ahead_max[c]) ahead_max[c] = held_of(c);
      end
    end
    room <= (contexts.size() < CONTEXTS) && (!pooled || held_total() < POOL_BYTES);

    // counts as the design holds them after the next edge
    for (int h = HISTORY - 1; h > 0; h--) history[h] = history[h-1];
    for (int c = 0; c < CLASSES; c++) history[0][c] = held_of(c);
    if (measuring) window_cycles++;
    cycle++;
  endtask

  always @(posedge clk) begin
    if (!rst) step();
  end

  // ==========================================================================
  // Phases
  // ==========================================================================
  task automatic set_class(int c, int qps, real rate, int class_weight);
    ring_qps[c]   = qps;
    drain_rate[c] = rate;
    weight[c]     = class_weight;
    weights[c*16+:16] = 16'(class_weight);
  endtask

  // no more pops for a class, whose staged packets still drain
  task automatic retire_class(int c);
    ring_qps[c] = 0;
    gone[c]     = 1;
  endtask

  task automatic measure(int cycles);
    for (int c = 0; c < CLASSES; c++) begin
      drained[c]   = 0;
      wanted[c]    = 0;
      starved[c]   = 0;
      ahead_sum[c] = 0.0;
      ahead_max[c] = 0;
      pops[c]      = 0;
    end
    window_cycles = 0;
    measuring     = 1;
    repeat (cycles) @(posedge clk);
    measuring = 0;
  endtask

  // Each backlogged class must find a packet ready whenever its own drain
  // wants one and hold on average its weighted part of the limit, or of the
  // pool when the pool holds staging back. Under the pool a class may hold
  // its part and three frames, because the pool's room is seen a cycle late.
  // Under the limit no class may hold more than the limit and two frames.
  task automatic check_classes(string phase, int first, int last);
    for (int c = first; c <= last; c++) begin
      real average = ahead_sum[c] / real'(window_cycles);
      real part    = share_of(c);
      real starve  = (wanted[c] == 0) ? 0.0 : real'(starved[c]) / real'(wanted[c]);
      $display("%s: class %0d weight %0d drained %0d bytes, %0d pops, ahead %0.0f average %0d most, part %0.0f, starved %0.2f%%",
               phase, c, weight[c], drained[c], pops[c], average, ahead_max[c], part, 100.0 * starve);
      if (starve > 0.01) fail($sformatf("%s: class %0d had no packet ready in %0.2f%% of its turns", phase, c, 100.0 * starve));
      if (average < part - real'(3 * FRAME_MAX))
        fail($sformatf("%s: class %0d held %0.0f bytes on average against its part of %0.0f", phase, c, average, part));
      if (pooled && real'(ahead_max[c]) > part + real'(3 * FRAME_MAX))
        fail($sformatf("%s: class %0d held %0d bytes against its part of %0.0f", phase, c, ahead_max[c], part));
      if (!pooled && ahead_max[c] > longint'(limit) * UNIT + 2 * FRAME_MAX)
        fail($sformatf("%s: class %0d held %0d bytes against a limit of %0d", phase, c, ahead_max[c],
                       longint'(limit) * UNIT));
    end
  endtask

  initial begin
    int     seed;
    longint back_cycle;
    if (!$value$plusargs("seed=%d", seed)) seed = $urandom;
    rng          = new(longint'(seed));
    errors       = 0;
    cycle        = 0;
    measuring    = 0;
    arbiter_rr   = 0;
    order_checks = 0;
    weights      = '0;
    limit        = 16'(LIMIT_UNITS);
    ring_valid   = '0;
    ring_wake    = '0;
    spare        = 1'b1;
    room         = 1'b1;
    refund_valid = 1'b0;
    return_valid = 1'b0;
    sent_valid   = 1'b0;
    refund_class = '0;
    return_class = '0;
    sent_class   = '0;
    refund_bytes = '0;
    sent_bytes   = '0;
    parked       = '0;
    for (int c = 0; c < CLASSES; c++) begin
      set_class(c, 0, 0.0, 4096);
      ahead[c]      = 0;
      tokens[c]     = 0.0;
      parks_next[c] = 0;
      gone[c]       = 0;
      for (int h = 0; h < HISTORY; h++) history[h][c] = 0;
    end
    rst = 1'b1;
    repeat (4) @(posedge clk);
    rst <= 1'b0;

    // Free contexts and a pool of 128 KB hold staging back, not the limit,
    // so the order alone decides the depths, and the classes drain at rates
    // that do not follow their weights.
    pooled = 1;
    limit  = 16'hffff;
    set_class(0, 4, 10.0, 8192);
    set_class(1, 4, 40.0, 4096);
    set_class(2, 4, 20.0, 2048);
    set_class(3, 4, 5.0, 2048);
    repeat (WARM_CYCLES) @(posedge clk);
    measure(PHASE_CYCLES);
    check_classes("order", 0, 3);
    pooled = 0;
    limit  = 16'(LIMIT_UNITS);
    for (int c = 0; c < 4; c++) retire_class(c);
    for (int k = 0; k < 20000 && held_total() != 0; k++) @(posedge clk);
    if (held_total() != 0) fail($sformatf("%0d bytes still staged after the order phase", held_total()));

    // A class that stages one small SEND now and then leaves the rest of the
    // limit to a class that drains at line rate.
    for (int c = 0; c < 4; c++) gone[c] = 0;
    set_class(0, 4, 76.0, 4096);
    set_class(1, 0, 78.0, 4096);
    gone[1] = 1;
    repeat (WARM_CYCLES) @(posedge clk);
    fork
      measure(PHASE_CYCLES);
      for (int k = 0; k < PHASE_CYCLES / 250; k++) begin
        ring_qps[1]++;
        repeat (250) @(posedge clk);
      end
    join
    begin
      real average;
      real starve;
      average = ahead_sum[0] / real'(window_cycles);
      starve  = (wanted[0] == 0) ? 0.0 : real'(starved[0]) / real'(wanted[0]);
      $display("light: class 0 drained %0d bytes, ahead %0.0f average, starved %0.2f%%; class 1 %0d pops, ahead %0.0f average",
               drained[0], average, 100.0 * starve, pops[1], ahead_sum[1] / real'(window_cycles));
      if (starve > 0.01) fail($sformatf("light: class 0 had no packet ready in %0.2f%% of its turns", 100.0 * starve));
      if (average < real'(LIMIT_UNITS * UNIT - 4 * FRAME_MAX))
        fail($sformatf("light: class 0 held %0.0f bytes on average beside a light class", average));
      if (pops[1] < PHASE_CYCLES / 250 - 2) fail($sformatf("light: class 1 was popped %0d times", pops[1]));
    end
    for (int c = 0; c < 2; c++) retire_class(c);
    for (int k = 0; k < 20000 && held_total() != 0; k++) @(posedge clk);
    if (held_total() != 0) fail($sformatf("%0d bytes still staged after the light phase", held_total()));
    for (int c = 0; c < 2; c++) gone[c] = 0;

    // four classes weighted 4:2:1:1, drained at their weighted parts of the
    // link, and a fifth drained slowly
    set_class(0, 4, 39.0, 8192);
    set_class(1, 4, 19.5, 4096);
    set_class(2, 4, 9.75, 2048);
    set_class(3, 4, 9.75, 2048);
    set_class(4, 2, 2.0, 2048);
    repeat (WARM_CYCLES) @(posedge clk);
    measure(PHASE_CYCLES);
    check_classes("weighted", 0, 4);

    // class 2 goes idle, and its staged bytes drain away
    ring_qps[2] = 0;
    gone[2]     = 1;
    for (int k = 0; k < 20000 && ahead[2] != 0; k++) @(posedge clk);
    if (ahead[2] != 0) fail($sformatf("idle class 2 still counts %0d bytes", ahead[2]));
    measure(PHASE_CYCLES / 2);
    check_classes("class 2 idle", 0, 1);
    if (pops[2] != 0) fail($sformatf("idle class 2 was popped %0d times", pops[2]));

    // class 2 comes back and is served first
    ring_qps[2] = 4;
    gone[2]     = 0;
    back_cycle  = cycle;
    while (pops[2] == 0 && cycle < back_cycle + 200) begin
      measuring = 1;
      @(posedge clk);
    end
    measuring = 0;
    $display("class 2 back: first pop after %0d cycles", cycle - back_cycle);
    if (cycle - back_cycle > 2 * RECENT + LAG)
      fail($sformatf("class 2 came back and waited %0d cycles for its first pop", cycle - back_cycle));
    repeat (WARM_CYCLES) @(posedge clk);
    measure(PHASE_CYCLES / 2);
    check_classes("class 2 back", 0, 4);

    // class 3's QPs all park on a key miss in their contexts, and its weight
    // rises so that counting it would shrink the other classes' parts
    parks_next[3] = 1;
    set_class(3, ring_qps[3], 9.75, 32768);
    for (int k = 0; k < 20000 && ring_qps[3] != 0; k++) @(posedge clk);
    repeat (PAYLOAD_CYCLES + 4000) @(posedge clk);
    if (ring_qps[3] != 0) fail("class 3's QPs never all parked");
    if (held_of(3) != 0) fail($sformatf("class 3 with only parked QPs counts %0d bytes", held_of(3)));
    measure(PHASE_CYCLES / 2);
    if (pops[3] != 0) fail($sformatf("class 3 with only parked QPs was popped %0d times", pops[3]));
    check_classes("class 3 parked", 0, 2);

    $display("order checks: %0d", order_checks);
    if (order_checks < 1000) fail($sformatf("only %0d pop orders were checked", order_checks));
    if (errors == 0) $display("PASS: sched_class unit test");
    else $display("FAIL: sched_class unit test, %0d errors", errors);
    $finish;
  end

endmodule
