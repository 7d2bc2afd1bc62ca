// ----------------------------------------------------------------------------
// tb.sv
// Host memory model against a random AXI4 master
// ----------------------------------------------------------------------------
module tb;

  import dn_tb_pkg::*;

  localparam int              DATA_BYTES  = 128;
  localparam int              IDS         = 128;
  localparam int              LINES       = 512;
  localparam int              MAX_BEATS   = 4;
  localparam longint unsigned BASE        = 64'h0000_0001_0000_0000;
  localparam longint unsigned ERROR_LOW   = BASE + 64'h8000;
  localparam longint unsigned ERROR_HIGH  = BASE + 64'h8fff;

  typedef bit [DATA_BYTES*8-1:0] line_t;

  logic                    clk = 1'b0;
  logic                    rst = 1'b1;

  logic                    awvalid;
  logic                    awready;
  logic [7:0]              awid;
  logic [63:0]             awaddr;
  logic [7:0]              awlen;
  logic [2:0]              awsize;
  logic [1:0]              awburst;
  logic                    wvalid;
  logic                    wready;
  logic [DATA_BYTES*8-1:0] wdata;
  logic [DATA_BYTES-1:0]   wstrb;
  logic                    wlast;
  logic                    bvalid;
  logic                    bready;
  logic [7:0]              bid;
  logic [1:0]              bresp;
  logic                    arvalid;
  logic                    arready;
  logic [7:0]              arid;
  logic [63:0]             araddr;
  logic [7:0]              arlen;
  logic [2:0]              arsize;
  logic [1:0]              arburst;
  logic                    rvalid;
  logic                    rready;
  logic [7:0]              rid;
  logic [DATA_BYTES*8-1:0] rdata;
  logic [1:0]              rresp;
  logic                    rlast;

  always #5 clk = !clk;

  dn_axi_mem #(
    .SEED (3)
  ) memory (
    .clk           (clk),
    .rst           (rst),
    .s_axi_awvalid (awvalid),
    .s_axi_awready (awready),
    .s_axi_awid    (awid),
    .s_axi_awaddr  (awaddr),
    .s_axi_awlen   (awlen),
    .s_axi_awsize  (awsize),
    .s_axi_awburst (awburst),
    .s_axi_wvalid  (wvalid),
    .s_axi_wready  (wready),
    .s_axi_wdata   (wdata),
    .s_axi_wstrb   (wstrb),
    .s_axi_wlast   (wlast),
    .s_axi_bvalid  (bvalid),
    .s_axi_bready  (bready),
    .s_axi_bid     (bid),
    .s_axi_bresp   (bresp),
    .s_axi_arvalid (arvalid),
    .s_axi_arready (arready),
    .s_axi_arid    (arid),
    .s_axi_araddr  (araddr),
    .s_axi_arlen   (arlen),
    .s_axi_arsize  (arsize),
    .s_axi_arburst (arburst),
    .s_axi_rvalid  (rvalid),
    .s_axi_rready  (rready),
    .s_axi_rid     (rid),
    .s_axi_rdata   (rdata),
    .s_axi_rresp   (rresp),
    .s_axi_rlast   (rlast)
  );

  // --------------------------------------------------------------------------
  // Master state and reference memory
  // --------------------------------------------------------------------------
  // One generator a process, so both simulators draw the same sequence
  dn_rand          random          = new(5);
  dn_rand          random_ar       = new(6);
  dn_rand          random_r        = new(7);
  dn_rand          random_w        = new(8);
  dn_rand          random_b        = new(9);
  line_t           model[int unsigned];
  int unsigned     line_readers[int unsigned];
  bit              line_writing[int unsigned];

  bit              id_busy[IDS];
  line_t           id_expected[IDS][MAX_BEATS];
  int unsigned     id_len[IDS];
  int unsigned     id_line[IDS];
  int unsigned     id_beat[IDS];
  bit              id_error[IDS];

  typedef struct {
    int unsigned line;
    int unsigned len;
    bit          error;
  } write_t;

  typedef struct {
    line_t               data;
    bit [DATA_BYTES-1:0] strb;
    bit                  last;
  } wbeat_t;

  write_t          aw_queue[$];
  write_t          b_expected[$];
  wbeat_t          w_queue[$];

  int unsigned     reads_to_issue  = 0;
  int unsigned     writes_to_issue = 0;
  int unsigned     valid_percent   = 100;
  int unsigned     ready_percent   = 100;
  bit              full_bursts     = 0;
  bit              use_errors      = 1;
  bit              direct          = 0;

  longint unsigned reads_issued    = 0;
  longint unsigned writes_issued   = 0;
  longint unsigned reads_done      = 0;
  longint unsigned writes_done     = 0;
  longint unsigned read_beats_seen = 0;
  longint unsigned w_beats_sent    = 0;
  longint unsigned error_reads     = 0;
  longint unsigned error_writes    = 0;
  int unsigned     failures        = 0;

  function automatic void fail(string message);
    failures++;
    $error("%s", message);
  endfunction

  function automatic longint unsigned line_addr(int unsigned line);
    return BASE + longint'(line) * DATA_BYTES;
  endfunction

  function automatic bit line_in_error(int unsigned line);
    return use_errors && line_addr(line) >= ERROR_LOW && line_addr(line) <= ERROR_HIGH;
  endfunction

  function automatic line_t model_line(int unsigned line);
    return model.exists(line) ? model[line] : '0;
  endfunction

  function automatic line_t random_line(dn_rand source);
    line_t value;
    for (int word = 0; word < DATA_BYTES / 8; word++) begin
      value[64*word+:64] = source.next64();
    end
    return value;
  endfunction

  // Bursts stay inside one 512-byte block.
  function automatic void draw_burst(dn_rand source, output int unsigned line,
                                    output int unsigned len);
    int unsigned room;
    line = source.below(LINES);
    if (!use_errors) begin
      while (line_addr(line) >= ERROR_LOW && line_addr(line) <= ERROR_HIGH) begin
        line = source.below(LINES);
      end
    end
    if (full_bursts) begin
      line = line & ~32'(MAX_BEATS - 1);
    end
    room = MAX_BEATS - (line % MAX_BEATS);
    len  = full_bursts ? MAX_BEATS - 1 : source.below(room);
  endfunction

  function automatic bit lines_free(int unsigned line, int unsigned len, bit for_write);
    for (int unsigned i = line; i <= line + len; i++) begin
      if (line_writing.exists(i)) begin
        return 0;
      end
      if (for_write && line_readers.exists(i)) begin
        return 0;
      end
    end
    return 1;
  endfunction

  function automatic int free_id(dn_rand source);
    int unsigned start;
    start = source.below(IDS);
    for (int unsigned i = 0; i < IDS; i++) begin
      if (!id_busy[(start + i) % IDS]) begin
        return int'((start + i) % IDS);
      end
    end
    return -1;
  endfunction

  // --------------------------------------------------------------------------
  // Read address
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    int          id;
    int unsigned line;
    int unsigned len;

    if (rst) begin
      arvalid <= 1'b0;
      arid    <= '0;
      araddr  <= '0;
      arlen   <= '0;
      arsize  <= 3'd7;
      arburst <= 2'b01;
    end else if (!direct) begin
      if (arvalid && arready) begin
        arvalid <= 1'b0;
      end
      if ((!arvalid || arready) && reads_to_issue > 0 && random_ar.percent(valid_percent)) begin
        id = free_id(random_ar);
        draw_burst(random_ar, line, len);
        if (id >= 0 && lines_free(line, len, 1'b0)) begin
          id_busy[id]  = 1'b1;
          id_len[id]   = len;
          id_line[id]  = line;
          id_beat[id]  = 0;
          id_error[id] = line_in_error(line) || line_in_error(line + len);
          for (int unsigned beat = 0; beat <= len; beat++) begin
            id_expected[id][beat] = model_line(line + beat);
            line_readers[line + beat] = line_readers.exists(line + beat) ?
                                        line_readers[line + beat] + 1 : 1;
          end
          arvalid <= 1'b1;
          arid    <= 8'(id);
          araddr  <= line_addr(line);
          arlen   <= 8'(len);
          reads_to_issue--;
          reads_issued++;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Read data
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    int unsigned id;
    int unsigned beat;

    if (rst) begin
      rready <= 1'b0;
    end else begin
      if (rvalid && rready && !direct) begin
        id   = rid;
        beat = id_beat[id];
        read_beats_seen++;
        if (!id_busy[id]) begin
          fail($sformatf("R beat for idle ID %0d", id));
        end else begin
          if (rresp != (id_error[id] ? 2'b10 : 2'b00)) begin
            fail($sformatf("ID %0d beat %0d rresp %b", id, beat, rresp));
          end
          if (!id_error[id] && rdata != id_expected[id][beat]) begin
            fail($sformatf("ID %0d beat %0d data differs at line %0d", id, beat,
                           id_line[id] + beat));
          end
          if (rlast != (beat == id_len[id])) begin
            fail($sformatf("ID %0d rlast %0d on beat %0d of %0d", id, rlast, beat,
                           id_len[id] + 1));
          end
          if (beat == id_len[id]) begin
            for (int unsigned i = 0; i <= id_len[id]; i++) begin
              line_readers[id_line[id] + i]--;
              if (line_readers[id_line[id] + i] == 0) begin
                line_readers.delete(id_line[id] + i);
              end
            end
            id_busy[id] = 1'b0;
            reads_done++;
            if (id_error[id]) begin
              error_reads++;
            end
          end else begin
            id_beat[id]++;
          end
        end
      end
      rready <= random_r.percent(ready_percent);
    end
  end

  // --------------------------------------------------------------------------
  // Write address and data
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    int unsigned line;
    int unsigned len;
    write_t      write;
    wbeat_t      beat;
    line_t       merged;

    if (rst) begin
      awvalid <= 1'b0;
      awid    <= '0;
      awaddr  <= '0;
      awlen   <= '0;
      awsize  <= 3'd7;
      awburst <= 2'b01;
      wvalid  <= 1'b0;
      wdata   <= '0;
      wstrb   <= '0;
      wlast   <= 1'b0;
    end else if (!direct) begin
      // new burst, data queued beside it
      if (writes_to_issue > 0 && aw_queue.size() < 4 && random_w.percent(valid_percent)) begin
        draw_burst(random_w, line, len);
        if (lines_free(line, len, 1'b1)) begin
          write.line  = line;
          write.len   = len;
          write.error = line_in_error(line) || line_in_error(line + len);
          for (int unsigned i = 0; i <= len; i++) begin
            beat.data = random_line(random_w);
            beat.strb = random_w.percent(70) ? '1 :
                        {random_w.next64(), random_w.next64()};
            beat.last = (i == len);
            w_queue.push_back(beat);
            line_writing[line + i] = 1'b1;
            if (!write.error) begin
              merged = model_line(line + i);
              for (int lane = 0; lane < DATA_BYTES; lane++) begin
                if (beat.strb[lane]) begin
                  merged[8*lane+:8] = beat.data[8*lane+:8];
                end
              end
              model[line + i] = merged;
            end
          end
          aw_queue.push_back(write);
          b_expected.push_back(write);
          writes_to_issue--;
          writes_issued++;
        end
      end

      if (awvalid && awready) begin
        awvalid <= 1'b0;
      end
      if ((!awvalid || awready) && aw_queue.size() > 0 && random_w.percent(valid_percent)) begin
        write = aw_queue.pop_front();
        awvalid <= 1'b1;
        awaddr  <= line_addr(write.line);
        awlen   <= 8'(write.len);
      end

      if (wvalid && wready) begin
        wvalid <= 1'b0;
        w_beats_sent++;
      end
      if ((!wvalid || wready) && w_queue.size() > 0 && random_w.percent(valid_percent)) begin
        beat = w_queue.pop_front();
        wvalid <= 1'b1;
        wdata  <= beat.data;
        wstrb  <= beat.strb;
        wlast  <= beat.last;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Write response
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    write_t write;
    if (rst) begin
      bready <= 1'b0;
    end else begin
      if (bvalid && bready && !direct) begin
        if (b_expected.size() == 0) begin
          fail("B with no write outstanding");
        end else begin
          write = b_expected.pop_front();
          if (bid != 0 || bresp != (write.error ? 2'b10 : 2'b00)) begin
            fail($sformatf("B id %0d resp %b for line %0d", bid, bresp, write.line));
          end
          for (int unsigned i = 0; i <= write.len; i++) begin
            line_writing.delete(write.line + i);
          end
          writes_done++;
          if (write.error) begin
            error_writes++;
          end
        end
      end
      bready <= random_b.percent(ready_percent);
    end
  end

  // --------------------------------------------------------------------------
  // Phases
  // --------------------------------------------------------------------------
  task automatic wait_drained();
    int unsigned limit;
    limit = 0;
    while ((reads_to_issue > 0 || writes_to_issue > 0 || reads_done != reads_issued ||
            writes_done != writes_issued) && limit < 200000) begin
      @(posedge clk);
      limit++;
    end
    if (limit >= 200000) begin
      fail("traffic did not drain");
    end
  endtask

  task automatic check_backdoor();
    dn_bytes_t data;
    dn_bytes_t back;
    int unsigned line;

    // backdoor against backdoor
    for (int i = 0; i < 300; i++) begin
      data.push_back(random.next_byte());
    end
    memory.write_bytes(BASE + 64'h1_0003, data);
    back = memory.read_bytes(BASE + 64'h1_0003, 300);
    if (back != data) begin
      fail("read_bytes differs from write_bytes");
    end
    memory.write32(BASE + 64'h2_0001, 32'hdead_beef);
    memory.write64(BASE + 64'h2_0010, 64'h0123_4567_89ab_cdef);
    if (memory.read32(BASE + 64'h2_0001) != 32'hdead_beef ||
        memory.read64(BASE + 64'h2_0010) != 64'h0123_4567_89ab_cdef ||
        memory.peek(BASE + 64'h2_0010) != 8'hef || memory.peek(BASE + 64'h2_0001) != 8'hef) begin
      fail("32 or 64-bit backdoor word is not little-endian");
    end

    // backdoor writes seen by bus reads, bus writes seen by the backdoor
    for (line = 0; line < LINES; line++) begin
      model[line] = random_line(random);
      data = {};
      for (int lane = 0; lane < DATA_BYTES; lane++) begin
        data.push_back(model[line][8*lane+:8]);
      end
      memory.write_bytes(line_addr(line), data);
    end
  endtask

  task automatic check_model_image();
    dn_bytes_t data;
    line_t     value;
    for (int unsigned line = 0; line < LINES; line++) begin
      if (line_in_error(line)) begin
        continue;
      end
      data = memory.read_bytes(line_addr(line), DATA_BYTES);
      foreach (data[lane]) begin
        value[8*lane+:8] = data[lane];
      end
      if (value != model_line(line)) begin
        fail($sformatf("memory image differs at line %0d", line));
      end
    end
  endtask

  task automatic check_violations();
    longint unsigned first_count;

    memory.expect_violations = 1'b1;
    first_count = memory.violations;
    direct      = 1'b1;

    // five-beat read crossing 512 bytes, then a reused ID
    @(posedge clk);
    arvalid <= 1'b1;
    arid    <= 8'd7;
    araddr  <= BASE + 64'h180;
    arlen   <= 8'd4;
    do @(posedge clk); while (!arready);
    arvalid <= 1'b0;
    arvalid <= 1'b1;
    arid    <= 8'd7;
    araddr  <= BASE;
    arlen   <= 8'd0;
    do @(posedge clk); while (!arready);
    arvalid <= 1'b0;

    // write with AWID 1, size 6 and WLAST early
    awvalid <= 1'b1;
    awid    <= 8'd1;
    awsize  <= 3'd6;
    awaddr  <= BASE;
    awlen   <= 8'd1;
    wvalid  <= 1'b1;
    wstrb   <= '0;
    wlast   <= 1'b1;
    fork
      begin
        do @(posedge clk); while (!awready);
        awvalid <= 1'b0;
        awid    <= 8'd0;
        awsize  <= 3'd7;
      end
      begin
        do @(posedge clk); while (!wready);
        wlast <= 1'b0;
        do @(posedge clk); while (!wready);
        wvalid <= 1'b0;
      end
    join
    repeat (200) @(posedge clk);
    // length, crossing, reuse, AWID, AWSIZE, two WLAST mismatches
    if (memory.violations - first_count != 7) begin
      fail($sformatf("%0d violations flagged, expected 7", memory.violations - first_count));
    end
    memory.expect_violations = 1'b0;
    direct = 1'b0;
  endtask

  initial begin
    longint unsigned beats_before;
    longint unsigned start;
    real             rate;

    repeat (5) @(posedge clk);
    rst <= 1'b0;
    @(posedge clk);

    check_backdoor();
    memory.add_error_range(ERROR_LOW, ERROR_HIGH);

    // random traffic, reordering, interleaving and backpressure
    memory.set_latency(20, 10, 15);
    memory.set_backpressure(70, 70, 70, 70, 70);
    valid_percent   = 80;
    ready_percent   = 75;
    reads_to_issue  = 3000;
    writes_to_issue = 1500;
    wait_drained();
    check_model_image();
    if (memory.reordered_reads == 0 || memory.interleaved_beats == 0) begin
      fail($sformatf("reordered %0d, interleaved %0d", memory.reordered_reads,
                     memory.interleaved_beats));
    end
    if (error_reads == 0 || error_writes == 0 || memory.read_errors != error_reads ||
        memory.write_errors != error_writes) begin
      fail($sformatf("SLVERR reads %0d/%0d writes %0d/%0d", error_reads, memory.read_errors,
                     error_writes, memory.write_errors));
    end
    memory.report();

    // in order without interleaving
    memory.set_ordering(1'b0, 1'b0);
    memory.clear_statistics();
    reads_to_issue = 500;
    writes_to_issue = 200;
    wait_drained();
    if (memory.reordered_reads != 0 || memory.interleaved_beats != 0) begin
      fail("ordering off but bursts reordered or interleaved");
    end

    // one read beat and one write beat a cycle
    memory.set_ordering(1'b1, 1'b1);
    memory.set_latency(40, 10, 0);
    memory.set_backpressure(100, 100, 100, 100, 100);
    memory.clear_statistics();
    use_errors      = 0;
    full_bursts     = 1;
    valid_percent   = 100;
    ready_percent   = 100;
    reads_to_issue  = 600;
    repeat (200) @(posedge clk);
    beats_before = read_beats_seen;
    start        = memory.cycle;
    repeat (1000) @(posedge clk);
    rate = real'(read_beats_seen - beats_before) / real'(memory.cycle - start);
    $display("read beats a cycle %0.3f, max outstanding %0d", rate,
             memory.max_outstanding_reads);
    if (rate < 0.95 || memory.max_outstanding_reads < 10) begin
      fail($sformatf("read rate %0.3f with %0d outstanding", rate,
                     memory.max_outstanding_reads));
    end
    wait_drained();
    writes_to_issue = 400;
    repeat (100) @(posedge clk);
    beats_before = w_beats_sent;
    start        = memory.cycle;
    repeat (800) @(posedge clk);
    rate = real'(w_beats_sent - beats_before) / real'(memory.cycle - start);
    $display("write beats a cycle %0.3f", rate);
    if (rate < 0.95) begin
      fail($sformatf("write rate %0.3f", rate));
    end
    wait_drained();
    check_model_image();

    if (memory.reads != 600 || memory.writes != 400 || memory.read_beats != 2400 ||
        memory.write_beats != 1600) begin
      fail($sformatf("statistics %0d reads %0d writes %0d read beats %0d write beats",
                     memory.reads, memory.writes, memory.read_beats, memory.write_beats));
    end
    check_violations();

    $display("bfm_axi_mem: %0d reads, %0d writes, %0d SLVERR reads, %0d SLVERR writes",
             reads_issued, writes_issued, error_reads, error_writes);
    if (failures == 0) begin
      $display("PASS");
    end else begin
      $error("FAIL: %0d failures", failures);
    end
    $finish;
  end

  initial begin
    #20000000;
    $error("FAIL: time-out");
    $finish;
  end

endmodule
