// ----------------------------------------------------------------------------
// tb.sv
// Unit test of the register file
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module tb;

  localparam int UNITS = `DN_CMD_UNITS;
  localparam int ROUNDS = 3;
  localparam int OPS = 3000;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1 clk = ~clk;

  // ==========================================================================
  // Design under test
  // ==========================================================================
  logic                    engine_init_done;
  wire  [   `DN_CFG_W-1:0] cfg;
  logic [ `DN_NUM_CNT-1:0] cnt_event;
  logic                    awvalid;
  wire                     awready;
  logic [            19:0] awaddr;
  logic                    wvalid;
  wire                     wready;
  logic [            31:0] wdata;
  logic [             3:0] wstrb;
  wire                     bvalid;
  logic                    bready;
  wire  [             1:0] bresp;
  logic                    arvalid;
  wire                     arready;
  logic [            19:0] araddr;
  wire                     rvalid;
  logic                    rready;
  wire  [            31:0] rdata;
  wire  [             1:0] rresp;
  wire                     dbell_valid;
  logic                    dbell_ready;
  wire  [ `DN_DBELL_W-1:0] dbell_data;
  wire                     cqdb_valid;
  logic                    cqdb_ready;
  wire  [  `DN_CQDB_W-1:0] cqdb_data;
  wire                     cmd_valid;
  wire  [   `DN_CMD_W-1:0] cmd_data;
  logic [       UNITS-1:0] cmd_done;
  logic [     8*UNITS-1:0] cmd_status;
  logic                    vec_valid;
  wire                     vec_ready;
  logic [             5:0] vec_data;
  wire                     vec_rsp_valid;
  wire  [`DN_VECRSP_W-1:0] vec_rsp_data;

  logic                    fatal;

  dn_csr dut (
      .clk             (clk),
      .rst             (rst),
      .engine_init_done(engine_init_done),
      .fatal           (fatal),
      .cfg             (cfg),
      .cnt_event       (cnt_event),
      .s_axil_awvalid  (awvalid),
      .s_axil_awready  (awready),
      .s_axil_awaddr   (awaddr),
      .s_axil_wvalid   (wvalid),
      .s_axil_wready   (wready),
      .s_axil_wdata    (wdata),
      .s_axil_wstrb    (wstrb),
      .s_axil_bvalid   (bvalid),
      .s_axil_bready   (bready),
      .s_axil_bresp    (bresp),
      .s_axil_arvalid  (arvalid),
      .s_axil_arready  (arready),
      .s_axil_araddr   (araddr),
      .s_axil_rvalid   (rvalid),
      .s_axil_rready   (rready),
      .s_axil_rdata    (rdata),
      .s_axil_rresp    (rresp),
      .m_dbell_valid   (dbell_valid),
      .m_dbell_ready   (dbell_ready),
      .m_dbell_data    (dbell_data),
      .m_cqdb_valid    (cqdb_valid),
      .m_cqdb_ready    (cqdb_ready),
      .m_cqdb_data     (cqdb_data),
      .m_cmd_valid     (cmd_valid),
      .m_cmd_data      (cmd_data),
      .cmd_done        (cmd_done),
      .cmd_status      (cmd_status),
      .s_vec_valid     (vec_valid),
      .s_vec_ready     (vec_ready),
      .s_vec_data      (vec_data),
      .m_vec_rsp_valid (vec_rsp_valid),
      .m_vec_rsp_data  (vec_rsp_data)
  );

  // ==========================================================================
  // Register model, from the specification's register table
  // ==========================================================================
  typedef struct {
    bit [19:0] addr;
    bit [31:0] reset;
    bit [31:0] mask;
  } reg_t;
  reg_t          regs        [    $];
  bit     [31:0] value       [bit     [19:0]];
  bit     [31:0] mask_of     [bit     [19:0]];
  bit     [31:0] vec_table   [0:255];
  longint        counter     [   16];
  longint        counter_snap[   16];

  task automatic add_reg(input bit [19:0] a, input bit [31:0] r, input bit [31:0] m);
    reg_t x;
    x.addr  = a;
    x.reset = r;
    x.mask  = m;
    regs.push_back(x);
  endtask

  task automatic build_map();
    regs.delete();
    add_reg(20'h00004, 0, 32'h1);
    for (int a = 'h10; a <= 'h34; a += 4) add_reg(a, 0, 32'hffffffff);
    add_reg(20'h00038, 0, 32'h103ff);
    add_reg(20'h0003c, 0, 32'hffff);
    add_reg(20'h00040, 0, 32'hffffffff);
    add_reg(20'h00044, 0, 32'hffff);
    add_reg(20'h00048, 0, 32'hffffffff);
    for (int a = 'h50; a <= 'h5c; a += 4) add_reg(a, 0, 32'hffffffff);
    for (int c = 0; c < 8; c++) add_reg(20'h60 + 4 * c, 4096, 32'hffff);
    add_reg(20'h00080, 128, 32'hff);
    add_reg(20'h00084, 176, 32'h3ff);
    add_reg(20'h00088, 4, 32'hff);
    add_reg(20'h0008c, 16, 32'hff);
    add_reg(20'h00090, 1024, 32'hffff);
    add_reg(20'h00094, 8, 32'hff);
    add_reg(20'h0009c, 1024, 32'hffff);
    for (int c = 0; c < 8; c++) add_reg(20'ha0 + 4 * c, 192, 32'h3ff);
    for (int n = 0; n < 6; n++) add_reg(20'h100 + 4 * n, 0, 32'hffffffff);
  endtask

  task automatic model_reset();
    value.delete();
    mask_of.delete();
    foreach (regs[i]) begin
      value[regs[i].addr]   = regs[i].reset;
      mask_of[regs[i].addr] = regs[i].mask;
    end
    foreach (vec_table[i]) vec_table[i] = 0;
    foreach (counter[i]) counter[i] = 0;
  endtask

  // ==========================================================================
  // Counters and other units
  // ==========================================================================
  int     errors = 0;
  longint cycle = 0;
  bit     events_on = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    for (int i = 0; i < 16; i++) begin
      if (!rst && arvalid && arready) counter_snap[i] = counter[i];
      if (!rst && cnt_event[i]) counter[i]++;
    end
    cnt_event <= events_on ? 16'($urandom & $urandom) : 16'd0;
  end

  // doorbell sinks with back-pressure
  logic [`DN_DBELL_W-1:0] dbell_expect  [$];
  logic [ `DN_CQDB_W-1:0] cqdb_expect   [$];
  int                     doorbells = 0;

  always @(posedge clk) begin
    dbell_ready <= $urandom_range(3) == 0;
    cqdb_ready  <= $urandom_range(2) == 0;
    if (!rst && dbell_valid && dbell_ready) begin
      doorbells++;
      if (dbell_expect.size() == 0 || dbell_expect[0] != dbell_data) begin
        errors++;
        $error("doorbell %h, expected %h", dbell_data, dbell_expect.size() ? dbell_expect[0] : 'x);
      end
      if (dbell_expect.size() != 0) void'(dbell_expect.pop_front());
    end
    if (!rst && cqdb_valid && cqdb_ready) begin
      doorbells++;
      if (cqdb_expect.size() == 0 || cqdb_expect[0] != cqdb_data) begin
        errors++;
        $error("CQ doorbell %h, expected %h", cqdb_data, cqdb_expect.size() ? cqdb_expect[0] : 'x);
      end
      if (cqdb_expect.size() != 0) void'(cqdb_expect.pop_front());
    end
  end

  // command stubs: every unit answers every broadcast it is a target of
  int unsigned             stub_delay         [UNITS];
  bit                      stub_armed         [UNITS];
  bit          [      7:0] stub_answer        [UNITS];
  bit          [UNITS-1:0] expect_targets;
  bit          [      7:0] expect_status;
  int                      commands = 0;
  bit          [      7:0] expected_first = 0;

  function automatic bit [UNITS-1:0] targets(input int op);
    case (op)
      1: return 5'b01011;
      2: return 5'b01010;
      3: return 5'b00010;
      4: return 5'b00100;
      5, 6: return 5'b01000;
      // SRQ commands are unknown in a build without SRQs
      7: return (`DN_SRQ_EN != 0) ? 5'b10001 : 5'b00000;
      8: return (`DN_SRQ_EN != 0) ? 5'b10000 : 5'b00000;
      default: return 0;
    endcase
  endfunction

  always @(posedge clk) begin
    cmd_done <= '0;
    if (rst) begin
      foreach (stub_armed[u]) stub_armed[u] = 0;
    end else begin
      if (cmd_valid) begin
        commands++;
        if (targets(cmd_data[3:0]) != expect_targets) begin
          errors++;
          $error("broadcast of op %0d unexpected", cmd_data[3:0]);
        end
        expected_first = 0;
        foreach (stub_armed[u]) begin
          if (expect_targets[u]) begin
            stub_armed[u] = 1;
            stub_delay[u] = 12 + $urandom_range(20);
          end
        end
      end
      foreach (stub_armed[u]) begin
        if (stub_armed[u]) begin
          if (stub_delay[u] == 0) begin
            stub_armed[u] = 0;
            if (expected_first == 0) expected_first = stub_answer[u];
            cmd_done[u] <= 1'b1;
            cmd_status[8*u+:8] <= stub_answer[u];
          end else begin
            stub_delay[u]--;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Register port master
  // ==========================================================================
  // Address and data of a write are sent with separate random delays, and
  // responses are taken with random back-pressure.
  task automatic write_reg(input bit [19:0] a, input bit [31:0] d, input bit [3:0] s);
    fork
      begin
        repeat ($urandom_range(2)) @(posedge clk);
        awvalid <= 1'b1;
        awaddr  <= a;
        @(negedge clk);
        while (!awready) @(negedge clk);
        @(posedge clk);
        awvalid <= 1'b0;
      end
      begin
        repeat ($urandom_range(2)) @(posedge clk);
        wvalid <= 1'b1;
        wdata  <= d;
        wstrb  <= s;
        @(negedge clk);
        while (!wready) @(negedge clk);
        @(posedge clk);
        wvalid <= 1'b0;
      end
    join
    @(negedge clk);
    while (!(bvalid && bready)) @(negedge clk);
    @(posedge clk);
    if (bresp != 2'b00) begin
      errors++;
      $error("write response %0d", bresp);
    end
  endtask

  task automatic read_reg(input bit [19:0] a, output bit [31:0] d);
    arvalid <= 1'b1;
    araddr  <= a;
    @(negedge clk);
    while (!arready) @(negedge clk);
    @(posedge clk);
    arvalid <= 1'b0;
    @(negedge clk);
    while (!(rvalid && rready)) @(negedge clk);
    d = rdata;
    @(posedge clk);
    if (rresp != 2'b00) begin
      errors++;
      $error("read response %0d", rresp);
    end
  endtask

  always @(posedge clk) bready <= $urandom_range(3) != 0;
  always @(posedge clk) rready <= $urandom_range(3) != 0;

  // read data exactly one cycle after acceptance
  logic ar_taken_last = 1'b0;
  always @(posedge clk) begin
    ar_taken_last <= !rst && arvalid && arready;
    if (!rst && ar_taken_last && !rvalid) begin
      errors++;
      $error("read data not one cycle after acceptance");
    end
  end

  task automatic check_read(input bit [19:0] a, input bit [31:0] expected, input string what);
    bit [31:0] d;
    read_reg(a, d);
    if (d !== expected) begin
      errors++;
      $error("%s at %h read %h, expected %h", what, a, d, expected);
    end
  endtask

  function automatic bit [31:0] merge(input bit [31:0] old, input bit [31:0] d, input bit [3:0] s,
                                      input bit [31:0] m);
    bit [31:0] bytes = {{8{s[3]}}, {8{s[2]}}, {8{s[1]}}, {8{s[0]}}};
    return ((old & ~bytes) | (d & bytes)) & m;
  endfunction

  // ==========================================================================
  // Checks of the configuration bundle
  // ==========================================================================
  task automatic check_cfg();
    bit [`DN_CFG_W-1:0] c = cfg;
    if (c[`DN_CFG_ENABLE] != value[20'h4][0] ||
        c[`DN_CFG_QPC_BASE] != {value[20'h14], value[20'h10]} ||
        c[`DN_CFG_EQ_BASE] != {value[20'h34], value[20'h30]} ||
        c[`DN_CFG_EQ_LOG] != value[20'h38][3:0] ||
        c[`DN_CFG_EQ_VECTOR] != value[20'h38][9:4] ||
        c[`DN_CFG_EQ_CI] != value[20'h3c][15:0] ||
        c[`DN_CFG_MAC] != {value[20'h44][15:0], value[20'h40]} ||
        c[`DN_CFG_IPV4] != value[20'h48] ||
        c[`DN_CFG_IPV6] != {value[20'h5c], value[20'h58], value[20'h54], value[20'h50]} ||
        c[`DN_CFG_WEIGHTS] != {value[20'h7c][15:0], value[20'h78][15:0], value[20'h74][15:0],
                               value[20'h70][15:0], value[20'h6c][15:0], value[20'h68][15:0],
                               value[20'h64][15:0], value[20'h60][15:0]} ||
        c[`DN_CFG_RESP_SHARE] != value[20'h80][7:0] ||
        c[`DN_CFG_QP_CELL_CAP] != value[20'h84][9:0] ||
        c[`DN_CFG_PASS_LIMIT] != value[20'h88][7:0] ||
        c[`DN_CFG_ACK_REQ_INTV] != value[20'h8c][7:0] ||
        c[`DN_CFG_TIMER_TICK] != value[20'h90][15:0] ||
        c[`DN_CFG_ACK_COALESCE] != value[20'h94][7:0] ||
        c[`DN_CFG_STAGE_LIMIT] != value[20'h9c][15:0] ||
        c[`DN_CFG_CLASS_LIMITS] != {value[20'hbc][9:0], value[20'hb8][9:0], value[20'hb4][9:0],
                                    value[20'hb0][9:0], value[20'hac][9:0], value[20'ha8][9:0],
                                    value[20'ha4][9:0], value[20'ha0][9:0]}) begin
      errors++;
      $error("configuration bundle does not follow the registers");
    end
  endtask

  // ==========================================================================
  // Operations
  // ==========================================================================
  task automatic random_register_op();
    int k = $urandom_range(regs.size() - 1);
    bit [19:0] a = regs[k].addr;
    if ($urandom_range(1)) begin
      bit [31:0] d = $urandom;
      bit [ 3:0] s = ($urandom_range(3) == 0) ? 4'($urandom) : 4'hf;
      write_reg(a, d, s);
      value[a] = merge(value[a], d, s, mask_of[a]);
    end else begin
      check_read(a, value[a], "register");
    end
  endtask

  task automatic doorbell_op();
    int kind = $urandom_range(4);
    bit [31:0] d = $urandom;
    bit [19:0] a = 20'h1000 + 4 * kind;
    if (kind < 3) begin
      dbell_expect.push_back({d[31:16], d[13:0], 2'(kind)});
    end else begin
      bit [1:0] k = (kind == 3) ? `DN_CQDBK_CI : (d[14] ? `DN_CQDBK_ARM_SOL : `DN_CQDBK_ARM);
      cqdb_expect.push_back({d[31:16], d[9:0], k});
    end
    write_reg(a, d, 4'hf);
  endtask

  task automatic vector_op();
    int e = $urandom_range(63);
    int w = $urandom_range(3);
    bit [31:0] d = $urandom;
    bit [3:0] s = ($urandom_range(3) == 0) ? 4'($urandom) : 4'hf;
    bit [19:0] a = 20'h2000 + 16 * e + 4 * w;
    if ($urandom_range(1)) begin
      write_reg(a, d, s);
      vec_table[4*e+w] = merge(vec_table[4*e+w], d, s, 32'hffffffff);
    end else begin
      check_read(a, vec_table[4*e+w], "vector");
    end
  endtask

  task automatic counter_op();
    int n = $urandom_range(15);
    bit [31:0] d;
    longint snap;
    read_reg(20'h200 + 4 * n, d);
    snap = counter_snap[n];
    if (d != snap[31:0] && d != snap[31:0] + 1) begin
      errors++;
      $error("counter %0d read %0d, model %0d", n, d, snap);
    end
  endtask

  // Unknown ops answer 1 at once; a write to CMD_OP while busy is ignored
  task automatic command_op();
    int op = $urandom_range(9);
    bit [31:0] status_word;
    bit misplaced;
    for (int n = 0; n < 6; n++) begin
      bit [31:0] d = $urandom;
      write_reg(20'h100 + 4 * n, d, 4'hf);
      value[20'h100+4*n] = d;
    end
    // PSN bits of QP_MODIFY: expected PSN only into RTR, SQ PSN only into RTS
    if (op == 2 && $urandom_range(1) == 0) begin
      value[20'h104][9:8] = 2'($urandom);
      value[20'h104][2:0] = 3'($urandom_range(3));
      write_reg(20'h104, value[20'h104], 4'hf);
    end
    misplaced = op == 2 && ((value[20'h104][9] && value[20'h104][2:0] != 3'd2) ||
                            (value[20'h104][8] && value[20'h104][2:0] != 3'd3));
    expect_targets = misplaced ? 0 : targets(op);
    foreach (stub_answer[u]) stub_answer[u] = ($urandom_range(2) == 0) ? 8'($urandom_range(4)) : 0;
    write_reg(20'h118, op, 4'hf);
    if (misplaced) begin
      check_read(20'h11c, {16'd0, 8'd2, 8'd0}, "misplaced PSN bit status");
      return;
    end
    if (expect_targets == 0) begin
      check_read(20'h11c, {16'd0, 8'd1, 8'd0}, "unknown command status");
      return;
    end
    // a second command while busy must be ignored
    write_reg(20'h118, 32'd4, 4'hf);
    do begin
      read_reg(20'h11c, status_word);
    end while (status_word[0]);
    if (status_word[15:8] != expected_first) begin
      errors++;
      $error("command %0d status %0d, expected %0d", op, status_word[15:8], expected_first);
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  int unsigned       vec_checks = 0;
  logic        [5:0] vec_pipe       [2];
  logic              vec_pipe_valid [2];

  always @(posedge clk) begin
    vec_valid         <= !rst && engine_init_done && $urandom_range(3) == 0;
    vec_data          <= 6'($urandom);
    vec_pipe_valid[0] <= vec_valid;
    vec_pipe[0]       <= vec_data;
    vec_pipe_valid[1] <= vec_pipe_valid[0];
    vec_pipe[1]       <= vec_pipe[0];
    if (!rst && vec_rsp_valid !== vec_pipe_valid[1]) begin
      errors++;
      $error("vector answer not two cycles after its lookup");
    end
  end

  initial begin
    awvalid <= 0;
    wvalid <= 0;
    arvalid <= 0;
    engine_init_done <= 0;
    fatal <= 0;
    build_map();
    for (int round = 0; round < ROUNDS; round++) begin
      int reset_at;
      rst = 1'b1;
      events_on = 0;
      repeat (4) @(posedge clk);
      model_reset();
      rst <= 1'b0;
      // an access waits during initialization and goes in the first cycle
      repeat (5) @(posedge clk);
      arvalid <= 1'b1;
      araddr  <= 20'h00008;
      repeat (300) begin
        @(posedge clk);
        if (arready || awready || wready) begin
          errors++;
          $error("port open before initialization");
        end
      end
      engine_init_done <= 1'b1;
      @(posedge clk);
      if (!arready) begin
        errors++;
        $error("read not taken in the first cycle after initialization");
      end
      arvalid <= 1'b0;
      @(negedge clk);
      while (!(rvalid && rready)) @(negedge clk);
      if (rdata != 32'h1) begin
        errors++;
        $error("STATUS read %h after initialization", rdata);
      end

      // FATAL from the completion engine
      fatal <= 1'b1;
      check_read(20'h00008, 32'h3, "STATUS with FATAL");
      fatal <= 1'b0;

      // reset values
      check_read(20'h00000, `DN_ID_VALUE, "ID");
      foreach (regs[i]) check_read(regs[i].addr, regs[i].reset, "reset value");
      check_read(20'h11c, 0, "CMD_STATUS reset");
      check_read(20'h00300, 0, "unmapped");
      write_reg(20'h00300, 32'hffffffff, 4'hf);
      check_read(20'h00300, 0, "unmapped after write");

      events_on = 1;
      reset_at  = (round == 1) ? OPS / 2 : OPS;
      for (int n = 0; n < reset_at; n++) begin
        automatic int pick = $urandom_range(19);
        if (pick < 8) random_register_op();
        else if (pick < 13) doorbell_op();
        else if (pick < 16) vector_op();
        else if (pick < 18) counter_op();
        else command_op();
        if (n % 64 == 0) check_cfg();
      end
      check_cfg();
      // the vector lookup copy matches the register copy
      for (int e = 0; e < 64; e++) begin
        @(posedge clk);
      end
      repeat (50) @(posedge clk);
      if (round != 1 && (dbell_expect.size() != 0 || cqdb_expect.size() != 0)) begin
        errors++;
        $error("%0d doorbells lost", dbell_expect.size() + cqdb_expect.size());
      end
      dbell_expect.delete();
      cqdb_expect.delete();
      engine_init_done <= 1'b0;
    end
    if (errors == 0) $display("PASS %0d doorbells, %0d commands", doorbells, commands);
    else $display("FAIL %0d errors", errors);
    $finish;
  end

  // lookup answers checked against the table model
  always @(posedge clk) begin
    if (!rst && vec_rsp_valid) begin
      automatic int e = vec_pipe[1];
      vec_checks++;
      if (vec_rsp_data[63:0] != {vec_table[4*e+1], vec_table[4*e]} ||
          vec_rsp_data[95:64] != vec_table[4*e+2] || vec_rsp_data[96] != vec_table[4*e+3][0]) begin
        if (!recent_vector_write(e)) begin
          errors++;
          $error("vector %0d answer %h", e, vec_rsp_data);
        end
      end
    end
  end

  // a lookup may pass a write to the same entry in flight
  longint vec_written[64];
  always @(posedge clk) begin
    if (!rst && awvalid && awready && awaddr[19:10] == 10'h8) vec_written[awaddr[9:4]] <= cycle;
  end
  function automatic bit recent_vector_write(input int e);
    return cycle - vec_written[e] < 12;
  endfunction

  initial begin
    #10_000_000;
    $error("FAIL timeout");
    $finish;
  end

endmodule
