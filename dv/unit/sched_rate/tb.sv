// ----------------------------------------------------------------------------
// tb.sv
// Unit test of the per-QP rate limiters
// ----------------------------------------------------------------------------
// The testbench plays the scheduler's rings and staging around the limiter.
// Its own token bucket per QP follows the specification: RATE x 64 bytes a
// tick, at most 16 ticks' worth, a packet only while the count is positive,
// each packet charged its frame bytes. Every commit of a limited QP after its
// first is checked against that bucket, and each limited QP's bytes over a long window are
// checked against its rate within 2%. Unlimited QPs must never be held, a
// QP error must release a held QP at once, and a gather must return the
// bucket's count.
`include "dn_defs.vh"

module tb;

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam int CSLOTS = 1040;
  localparam int NCLASS = 8;
  localparam int TICK = 256;
  localparam int QPS = 12;
  localparam int CONTEXTS = 16;
  localparam int WARM_CYCLES = 40_000;
  localparam int WINDOW_CYCLES = 400_000;
  localparam real TOLERANCE = 0.02;

  // QP settings: slot, class, flag, rate in 64-byte units, payload, opcode,
  // IPv6
  typedef struct {
    int       slot;
    int       cls;
    bit       flag;
    int       rate;
    int       pay;
    bit [7:0] opcode;
    bit       ipv6;
  } qp_setting_t;

  qp_setting_t setting[QPS] = '{
      '{3, 0, 1'b1, 1, 256, `DN_OP_WRITE_MIDDLE, 1'b0},
      '{17, 0, 1'b1, 3, 1024, `DN_OP_SEND_MIDDLE, 1'b0},
      '{40, 1, 1'b1, 16, 4096, `DN_OP_WRITE_MIDDLE, 1'b1},
      '{41, 1, 1'b1, 96, 4096, `DN_OP_WRITE_FIRST, 1'b0},
      '{300, 2, 1'b1, 200, 2048, `DN_OP_SEND_ONLY_IMM, 1'b0},
      '{1039, 3, 1'b1, 7, 1023, `DN_OP_WRITE_ONLY_IMM, 1'b1},
      '{5, 0, 1'b0, 50, 4096, `DN_OP_WRITE_MIDDLE, 1'b0},
      '{6, 0, 1'b1, 0, 4096, `DN_OP_WRITE_MIDDLE, 1'b0},
      '{7, 1, 1'b0, 0, 4096, `DN_OP_WRITE_MIDDLE, 1'b0},
      '{512, 2, 1'b0, 0, 1024, `DN_OP_SEND_MIDDLE, 1'b0},
      '{513, 4, 1'b1, 2, 64, `DN_OP_READ_REQ, 1'b0},
      '{514, 4, 1'b0, 0, 64, `DN_OP_READ_REQ, 1'b0}
  };

  // ==========================================================================
  // Design under test
  // ==========================================================================
  logic                                 clk = 1'b0;
  logic                                 rst;
  logic [                `DN_CFG_W-1:0] cfg;
  wire                                  init_done;
  logic [                   NCLASS-1:0] s_ring_valid;
  logic [`DN_NUM_CLASS*`DN_CSLOT_W-1:0] s_ring_head;
  wire  [                   NCLASS-1:0] m_ring_valid;
  logic                                 stage_pop;
  logic [                          2:0] stage_pop_class;
  wire                                  ring_pop;
  wire  [                          2:0] ring_pop_class;
  logic                                 charge_valid;
  logic [              `DN_CSLOT_W-1:0] charge_cslot;
  logic [                         12:0] charge_pay;
  logic [                          7:0] charge_opcode;
  logic                                 s_sctx_rsp_valid;
  logic [             `DN_CTXRSP_W-1:0] s_sctx_rsp_data;
  logic                                 s_dynfill_valid;
  logic [            `DN_DYNFILL_W-1:0] s_dynfill_data;
  logic                                 s_dyngather_valid;
  logic [              `DN_CSLOT_W-1:0] s_dyngather_data;
  wire  [                         31:0] m_gather_tokens;
  logic                                 s_qperr_valid;
  logic [              `DN_QPERR_W-1:0] s_qperr_data;
  wire                                  m_wake_valid;
  logic                                 m_wake_ready;
  wire  [              `DN_CSLOT_W-1:0] m_wake_cslot;

  dn_sched_rate #(
      .CSLOTS(CSLOTS)
  ) dut (
      .clk              (clk),
      .rst              (rst),
      .cfg              (cfg),
      .init_done        (init_done),
      .s_ring_valid     (s_ring_valid),
      .s_ring_head      (s_ring_head),
      .m_ring_valid     (m_ring_valid),
      .stage_pop        (stage_pop),
      .stage_pop_class  (stage_pop_class),
      .ring_pop         (ring_pop),
      .ring_pop_class   (ring_pop_class),
      .charge_valid     (charge_valid),
      .charge_cslot     (charge_cslot),
      .charge_pay       (charge_pay),
      .charge_opcode    (charge_opcode),
      .s_sctx_rsp_valid (s_sctx_rsp_valid),
      .s_sctx_rsp_data  (s_sctx_rsp_data),
      .s_dynfill_valid  (s_dynfill_valid),
      .s_dynfill_data   (s_dynfill_data),
      .s_dyngather_valid(s_dyngather_valid),
      .s_dyngather_data (s_dyngather_data),
      .m_gather_tokens  (m_gather_tokens),
      .s_qperr_valid    (s_qperr_valid),
      .s_qperr_data     (s_qperr_data),
      .m_wake_valid     (m_wake_valid),
      .m_wake_ready     (m_wake_ready),
      .m_wake_cslot     (m_wake_cslot)
  );

  always #5 clk = ~clk;

  // ==========================================================================
  // Reference buckets
  // ==========================================================================
  int              errors = 0;
  longint unsigned cycle = 0;
  longint          tokens[QPS];
  bit              limited[QPS];
  longint unsigned window_bytes[QPS];
  int              window_packets[QPS];
  bit              measuring = 1'b0;
  int              tick_count = 0;
  bit              running = 1'b0;

  function automatic void fail(string text);
    errors++;
    $display("ERROR: %0d: %s", cycle, text);
  endfunction

  function automatic int index_of(int slot);
    foreach (setting[q]) begin
      if (setting[q].slot == slot) return q;
    end
    return -1;
  endfunction

  function automatic longint unsigned frame_of(int q);
    int ext;
    int pad;
    case (setting[q].opcode)
      `DN_OP_SEND_LAST_IMM, `DN_OP_SEND_ONLY_IMM, `DN_OP_WRITE_LAST_IMM: ext = 4;
      `DN_OP_WRITE_FIRST, `DN_OP_WRITE_ONLY, `DN_OP_READ_REQ: ext = 16;
      `DN_OP_WRITE_ONLY_IMM: ext = 20;
      default: ext = 0;
    endcase
    pad = (4 - setting[q].pay % 4) % 4;
    return longint'(14 + (setting[q].ipv6 ? 40 : 20) + 8 + 12 + ext + setting[q].pay + pad + 4);
  endfunction

  // A tick adds RATE x 64 bytes, up to 16 times that.
  always @(posedge clk) begin
    if (rst) begin
      tick_count = 0;
    end else if (tick_count + 1 >= TICK) begin
      tick_count = 0;
      foreach (setting[q]) begin
        if (limited[q]) begin
          tokens[q] += 64 * setting[q].rate;
          if (tokens[q] > 1024 * setting[q].rate) tokens[q] = 1024 * setting[q].rate;
        end
      end
    end else begin
      tick_count++;
    end
  end

  // ==========================================================================
  // Rings and staging
  // ==========================================================================
  int          ring         [NCLASS][$];
  bit          held         [QPS];
  bit          sent         [QPS];
  bit          staged       [QPS];
  int          stage_wait   [QPS];
  int          staged_count = 0;
  int          wake_count   = 0;
  int          hold_count   = 0;
  int          hold_limit   = 0;
  int          released     = -1;

  always @(*) begin
    for (int c = 0; c < NCLASS; c++) begin
      s_ring_valid[c] = (ring[c].size() != 0);
      s_ring_head[c*`DN_CSLOT_W+:`DN_CSLOT_W] = (ring[c].size() != 0) ? `DN_CSLOT_W'(ring[c][0]) : '0;
    end
  end

  // The stage takes an eligible head when it has a free context.
  always @(*) begin
    stage_pop       = 1'b0;
    stage_pop_class = 3'd0;
    if (running && staged_count < CONTEXTS) begin
      for (int n = 0; n < NCLASS; n++) begin
        int c;
        c = (int'(cycle) + n) % NCLASS;
        if (!stage_pop && m_ring_valid[c]) begin
          stage_pop       = 1'b1;
          stage_pop_class = 3'(c);
        end
      end
    end
  end

  // The design's outputs are sampled before the edge, and the testbench's
  // rings change one unit after it, so the design never sees them move
  // under its own edge.
  bit       pop_seen;
  bit [2:0] pop_class_seen;
  bit       stage_pop_seen;
  bit [2:0] stage_class_seen;
  bit       wake_seen;
  int       wake_slot_seen;

  always @(negedge clk) begin
    pop_seen         = ring_pop;
    pop_class_seen   = ring_pop_class;
    stage_pop_seen   = stage_pop;
    stage_class_seen = stage_pop_class;
    wake_seen        = m_wake_valid && m_wake_ready;
    wake_slot_seen   = int'(m_wake_cslot);
  end

  always @(posedge clk) begin
    int q;
    int slot;
    bit charged;
    #1;
    cycle++;
    charge_valid = 1'b0;
    charged      = 1'b0;
    if (!rst) begin
      // pops, by the stage or by the limiter
      if (pop_seen) begin
        slot = ring[pop_class_seen][0];
        q    = index_of(slot);
        void'(ring[pop_class_seen].pop_front());
        if (stage_pop_seen) begin
          if (pop_class_seen != stage_class_seen) fail("the pop is not the stage's class");
          staged[q]     = 1'b1;
          stage_wait[q] = 4 + ($urandom % 24);
          staged_count++;
        end else begin
          if (!limited[q]) fail($sformatf("unlimited QP in slot %0d held", slot));
          held[q] = 1'b1;
          hold_count++;
        end
      end

      // wakes put the QP back at the tail of its ring
      if (wake_seen) begin
        q = index_of(wake_slot_seen);
        if (q < 0 || !held[q]) begin
          fail($sformatf("wake of slot %0d, which is not held", wake_slot_seen));
        end else begin
          if (limited[q] && tokens[q] <= 0 && q != released) begin
            fail($sformatf("slot %0d woken with %0d tokens", wake_slot_seen, tokens[q]));
          end
          held[q] = 1'b0;
          wake_count++;
          // a QP in error leaves the rings
          if (q != released) ring[setting[q].cls].push_back(setting[q].slot);
        end
      end

      // a staged QP commits one packet and returns to its ring
      foreach (setting[k]) begin
        if (staged[k] && stage_wait[k] == 0 && !charged) begin
          // The settings reach the limiter with the first packet, which
          // goes whatever the count.
          if (limited[k] && tokens[k] <= 0 && sent[k]) begin
            fail($sformatf("slot %0d sent a packet with %0d tokens", setting[k].slot, tokens[k]));
          end
          sent[k] = 1'b1;
          if (limited[k]) tokens[k] -= longint'(frame_of(k));
          if (measuring) begin
            window_bytes[k] += frame_of(k);
            window_packets[k]++;
          end
          charge_valid  = 1'b1;
          charge_cslot  = `DN_CSLOT_W'(setting[k].slot);
          charge_pay    = 13'(setting[k].pay);
          charge_opcode = setting[k].opcode;
          charged   = 1'b1;
          staged[k] = 1'b0;
          staged_count--;
          ring[setting[k].cls].push_back(setting[k].slot);
        end else if (staged[k] && stage_wait[k] != 0) begin
          stage_wait[k]--;
        end
      end
    end
  end

  always @(posedge clk) begin
    m_wake_ready <= ($urandom % 4) != 0;
  end

  // ==========================================================================
  // Notices
  // ==========================================================================
  task automatic fill(int slot, logic [31:0] value);
    @(posedge clk);
    s_dynfill_valid                   <= 1'b1;
    s_dynfill_data                    <= '0;
    s_dynfill_data[`DN_DYNFILL_CSLOT] <= `DN_CSLOT_W'(slot);
    s_dynfill_data[11+128+:32]        <= value;
    @(posedge clk);
    s_dynfill_valid <= 1'b0;
  endtask

  task automatic connect(int q);
    logic [`DN_QPC_CONN_W-1:0] conn;
    conn                                       = '0;
    conn[`DN_QPC_FLAGS]                        = {2'b00, setting[q].flag, 4'b0111, setting[q].ipv6};
    conn[`DN_QPC_RATE]                         = 16'(setting[q].rate);
    @(posedge clk);
    s_sctx_rsp_valid                   <= 1'b1;
    s_sctx_rsp_data                    <= '0;
    s_sctx_rsp_data[`DN_CTXRSP_STATUS] <= `DN_CTXS_OK;
    s_sctx_rsp_data[`DN_CTXRSP_CSLOT]  <= `DN_CSLOT_W'(setting[q].slot);
    s_sctx_rsp_data[`DN_CTXRSP_CONN]   <= conn;
    @(posedge clk);
    s_sctx_rsp_valid <= 1'b0;
  endtask

  // The answer comes three cycles after the gather.
  task automatic gather(int slot, output logic [31:0] value);
    @(posedge clk);
    s_dyngather_valid <= 1'b1;
    s_dyngather_data  <= `DN_CSLOT_W'(slot);
    @(posedge clk);
    s_dyngather_valid <= 1'b0;
    repeat (2) @(posedge clk);
    #1;
    value = m_gather_tokens;
  endtask

  // ==========================================================================
  // Run
  // ==========================================================================
  initial begin
    logic [31:0] value;
    real         wanted;
    real         seen;
    int          q;

    if (!$value$plusargs("seed=%d", q)) q = 1;
    cfg                     = '0;
    cfg[`DN_CFG_TIMER_TICK] = 16'(TICK);
    rst                     = 1'b1;
    charge_valid            = 1'b0;
    s_sctx_rsp_valid        = 1'b0;
    s_dynfill_valid         = 1'b0;
    s_dyngather_valid       = 1'b0;
    s_qperr_valid           = 1'b0;
    foreach (setting[k]) begin
      tokens[k]         = 0;
      limited[k]        = 1'b0;
      window_bytes[k]   = 0;
      window_packets[k] = 0;
    end
    repeat (4) @(posedge clk);
    rst <= 1'b0;
    wait (init_done === 1'b1);

    // A fill and a gather of the same slot in the next cycle return the
    // filled count.
    @(posedge clk);
    s_dynfill_valid                   <= 1'b1;
    s_dynfill_data                    <= '0;
    s_dynfill_data[`DN_DYNFILL_CSLOT] <= `DN_CSLOT_W'(900);
    s_dynfill_data[11+128+:32]        <= 32'hffff_f123;
    @(posedge clk);
    s_dynfill_valid   <= 1'b0;
    s_dyngather_valid <= 1'b1;
    s_dyngather_data  <= `DN_CSLOT_W'(900);
    @(posedge clk);
    s_dyngather_valid <= 1'b0;
    repeat (2) @(posedge clk);
    #1;
    if (m_gather_tokens !== 32'hffff_f123) begin
      fail($sformatf("gather right after a fill gave %h", m_gather_tokens));
    end

    // every QP filled with an empty bucket, then its settings
    foreach (setting[k]) fill(setting[k].slot, 32'd0);
    foreach (setting[k]) begin
      connect(k);
      limited[k] = setting[k].flag && setting[k].rate != 0;
    end
    repeat (8) @(posedge clk);
    foreach (setting[k]) ring[setting[k].cls].push_back(setting[k].slot);
    running = 1'b1;

    repeat (WARM_CYCLES) @(posedge clk);
    measuring = 1'b1;
    repeat (WINDOW_CYCLES) @(posedge clk);
    measuring = 1'b0;

    foreach (setting[k]) begin
      if (!limited[k]) begin
        $display("slot %4d unlimited, %0d packets in the window", setting[k].slot, window_packets[k]);
        if (window_packets[k] == 0) fail($sformatf("unlimited slot %0d sent nothing", setting[k].slot));
        continue;
      end
      wanted = 64.0 * real'(setting[k].rate) / real'(TICK);
      seen   = real'(window_bytes[k]) / real'(WINDOW_CYCLES);
      $display("slot %4d at %3d units: %0.4f bytes a cycle over %0d packets, programmed %0.4f (%0.4f)",
               setting[k].slot, setting[k].rate, seen, window_packets[k], wanted, seen / wanted);
      if (seen < wanted * (1.0 - TOLERANCE) || seen > wanted * (1.0 + TOLERANCE)) begin
        fail($sformatf("slot %0d sent %0.4f bytes a cycle, programmed %0.4f", setting[k].slot, seen,
                       wanted));
      end
    end
    $display("%0d holds, %0d wakes", hold_count, wake_count);
    if (hold_count == 0) fail("no QP was ever held");

    // A QP error releases a held QP at once.
    q = 0;
    wait (held[q]);
    released = q;
    @(posedge clk);
    s_qperr_valid                 <= 1'b1;
    s_qperr_data                  <= '0;
    s_qperr_data[`DN_QPERR_CSLOT] <= `DN_CSLOT_W'(setting[q].slot);
    @(posedge clk);
    s_qperr_valid <= 1'b0;
    repeat (20) @(posedge clk);
    if (held[q]) fail("a QP error did not release the held QP");

    // An idle limited QP is gathered with its refilled count.
    running = 1'b0;
    repeat (200) @(posedge clk);
    q = 3;
    @(posedge clk);
    while (tick_count > TICK - 16) @(posedge clk);
    gather(setting[q].slot, value);
    if ($signed(value) != tokens[q]) begin
      fail($sformatf("gather of slot %0d gave %0d tokens, bucket %0d", setting[q].slot,
                     $signed(value), tokens[q]));
    end
    repeat (20 * TICK) @(posedge clk);
    while (tick_count > TICK - 16) @(posedge clk);
    gather(setting[q].slot, value);
    if ($signed(value) != tokens[q] || tokens[q] != 1024 * setting[q].rate) begin
      fail($sformatf("gather of idle slot %0d gave %0d tokens, bucket %0d, full %0d",
                     setting[q].slot, $signed(value), tokens[q], 1024 * setting[q].rate));
    end

    if (errors == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL %0d errors", errors);
    end
    $finish;
  end

  initial begin
    #100_000_000;
    $display("ERROR: time-out");
    $finish;
  end

endmodule
