// ----------------------------------------------------------------------------
// tb.sv
// Link model delivery, loss, reordering and corruption
// ----------------------------------------------------------------------------
module tb;

  import dn_tb_pkg::*;

  localparam int DATA_BYTES = 128;
  localparam int WIDTH      = DATA_BYTES * 8;
  localparam int LOSSY      = 2000;
  localparam int PERMILLE   = 50;

  logic                  clk = 1'b0;
  logic                  rst = 1'b1;

  logic                  a_tx_tvalid;
  logic                  a_tx_tready;
  logic [WIDTH-1:0]      a_tx_tdata;
  logic [DATA_BYTES-1:0] a_tx_tkeep;
  logic                  a_tx_tlast;
  logic                  a_tx_tuser;
  logic                  b_tx_tvalid;
  logic                  b_tx_tready;
  logic [WIDTH-1:0]      b_tx_tdata;
  logic [DATA_BYTES-1:0] b_tx_tkeep;
  logic                  b_tx_tlast;
  logic                  b_tx_tuser;
  logic                  a_rx_tvalid;
  logic                  a_rx_tready;
  logic [WIDTH-1:0]      a_rx_tdata;
  logic [DATA_BYTES-1:0] a_rx_tkeep;
  logic                  a_rx_tlast;
  logic                  a_rx_tuser;
  logic                  b_rx_tvalid;
  logic                  b_rx_tready;
  logic [WIDTH-1:0]      b_rx_tdata;
  logic [DATA_BYTES-1:0] b_rx_tkeep;
  logic                  b_rx_tlast;
  logic                  b_rx_tuser;

  int unsigned           failures = 0;

  always #5 clk = !clk;

  // --------------------------------------------------------------------------
  // Ends and link
  // --------------------------------------------------------------------------
  dn_mac_rx_source #(.SEED (21)) a_source (
    .clk           (clk),
    .rst           (rst),
    .m_axis_tvalid (a_tx_tvalid),
    .m_axis_tready (a_tx_tready),
    .m_axis_tdata  (a_tx_tdata),
    .m_axis_tkeep  (a_tx_tkeep),
    .m_axis_tlast  (a_tx_tlast),
    .m_axis_tuser  (a_tx_tuser)
  );

  dn_mac_rx_source #(.SEED (22)) b_source (
    .clk           (clk),
    .rst           (rst),
    .m_axis_tvalid (b_tx_tvalid),
    .m_axis_tready (b_tx_tready),
    .m_axis_tdata  (b_tx_tdata),
    .m_axis_tkeep  (b_tx_tkeep),
    .m_axis_tlast  (b_tx_tlast),
    .m_axis_tuser  (b_tx_tuser)
  );

  dn_link #(.SEED (23)) link (
    .clk             (clk),
    .rst             (rst),
    .s_axis_a_tvalid (a_tx_tvalid),
    .s_axis_a_tready (a_tx_tready),
    .s_axis_a_tdata  (a_tx_tdata),
    .s_axis_a_tkeep  (a_tx_tkeep),
    .s_axis_a_tlast  (a_tx_tlast),
    .m_axis_b_tvalid (b_rx_tvalid),
    .m_axis_b_tready (b_rx_tready),
    .m_axis_b_tdata  (b_rx_tdata),
    .m_axis_b_tkeep  (b_rx_tkeep),
    .m_axis_b_tlast  (b_rx_tlast),
    .m_axis_b_tuser  (b_rx_tuser),
    .s_axis_b_tvalid (b_tx_tvalid),
    .s_axis_b_tready (b_tx_tready),
    .s_axis_b_tdata  (b_tx_tdata),
    .s_axis_b_tkeep  (b_tx_tkeep),
    .s_axis_b_tlast  (b_tx_tlast),
    .m_axis_a_tvalid (a_rx_tvalid),
    .m_axis_a_tready (a_rx_tready),
    .m_axis_a_tdata  (a_rx_tdata),
    .m_axis_a_tkeep  (a_rx_tkeep),
    .m_axis_a_tlast  (a_rx_tlast),
    .m_axis_a_tuser  (a_rx_tuser)
  );

  dn_mac_tx_sink #(.SEED (24)) a_sink (
    .clk           (clk),
    .rst           (rst),
    .s_axis_tvalid (a_rx_tvalid),
    .s_axis_tready (a_rx_tready),
    .s_axis_tdata  (a_rx_tdata),
    .s_axis_tkeep  (a_rx_tkeep),
    .s_axis_tlast  (a_rx_tlast)
  );

  dn_mac_tx_sink #(.SEED (25)) b_sink (
    .clk           (clk),
    .rst           (rst),
    .s_axis_tvalid (b_rx_tvalid),
    .s_axis_tready (b_rx_tready),
    .s_axis_tdata  (b_rx_tdata),
    .s_axis_tkeep  (b_rx_tkeep),
    .s_axis_tlast  (b_rx_tlast)
  );

  always @(posedge clk) begin
    if (!rst && ((a_rx_tvalid && a_rx_tuser) || (b_rx_tvalid && b_rx_tuser) ||
                 (a_tx_tvalid && a_tx_tuser) || (b_tx_tvalid && b_tx_tuser))) begin
      fail("tuser raised on a frame sent without a MAC error");
    end
  end

  function automatic void fail(string message);
    failures++;
    $error("%s", message);
  endfunction

  // --------------------------------------------------------------------------
  // Frames named by serial number
  // --------------------------------------------------------------------------
  function automatic dn_bytes_t make_frame(int unsigned serial);
    dn_bytes_t   data;
    int unsigned length;
    length = 64 + (serial * 37) % 900;
    for (int i = 0; i < 4; i++) begin
      data.push_back(byte'(serial >> (8 * i)));
    end
    for (int unsigned i = 4; i < length; i++) begin
      data.push_back(byte'(serial * 7 + i));
    end
    return data;
  endfunction

  function automatic int unsigned distance(dn_bytes_t left, dn_bytes_t right);
    int unsigned bits;
    if (left.size() != right.size()) begin
      return 1000;
    end
    bits = 0;
    foreach (left[i]) begin
      bits += $countones(left[i] ^ right[i]);
    end
    return bits;
  endfunction

  // Returns the serial number and whether one bit was flipped, or -1.
  function automatic int identify(dn_bytes_t data, output bit flipped);
    int unsigned stamp;
    int unsigned bits;
    flipped = 1'b0;
    if (data.size() < 4) begin
      return -1;
    end
    stamp = {data[3], data[2], data[1], data[0]};
    for (int flip = -1; flip < 32; flip++) begin
      int unsigned candidate;
      candidate = (flip < 0) ? stamp : stamp ^ (32'd1 << flip);
      if (candidate < LOSSY * 2) begin
        bits = distance(data, make_frame(candidate));
        if (bits <= 1) begin
          flipped = (bits == 1);
          return int'(candidate);
        end
      end
    end
    return -1;
  endfunction

  // --------------------------------------------------------------------------
  // Phases
  // --------------------------------------------------------------------------
  task automatic lossless_both_ways();
    dn_frame frame;
    link.set_lossless();
    link.set_latency(50);
    b_sink.set_backpressure_random(70);
    a_sink.set_backpressure_burst(1, 10, 1, 10);
    for (int unsigned i = 0; i < 300; i++) begin
      a_source.send(make_frame(i));
      b_source.send(make_frame(i + 1000));
    end
    for (int unsigned i = 0; i < 300; i++) begin
      b_sink.pop_frame(frame);
      if (frame.data != make_frame(i)) begin
        fail($sformatf("A to B frame %0d out of order or damaged", i));
      end
      a_sink.pop_frame(frame);
      if (frame.data != make_frame(i + 1000)) begin
        fail($sformatf("B to A frame %0d out of order or damaged", i));
      end
      if (frame.first_cycle < 50) begin
        fail("frame arrived before the link latency");
      end
    end
    link.wait_idle();
    if (link.a_to_b.frames_in != 300 || link.a_to_b.frames_out() != 300 ||
        link.b_to_a.frames_in != 300 || link.b_to_a.frames_out() != 300) begin
      fail("lossless counts");
    end
  endtask

  task automatic lossy_one_way();
    dn_frame         frame;
    bit              flipped;
    int              serial;
    int unsigned     seen[int unsigned];
    bit              damaged[int unsigned];
    int              highest;
    longint unsigned first;
    int unsigned     duplicates;
    int unsigned     corruptions;
    int unsigned     late;
    int unsigned     unique_count;

    first = link.a_to_b.frames_in;
    link.a_to_b.set_impairments(PERMILLE, PERMILLE, PERMILLE, PERMILLE);
    b_sink.set_backpressure_none();
    for (int unsigned i = 0; i < LOSSY; i++) begin
      a_source.send(make_frame(i));
    end
    a_source.wait_idle();
    link.a_to_b.wait_idle();
    repeat (10) @(posedge clk);

    highest     = -1;
    duplicates  = 0;
    corruptions = 0;
    late        = 0;
    while (b_sink.pending() > 0) begin
      b_sink.pop_frame(frame);
      serial = identify(frame.data, flipped);
      if (serial < 0) begin
        fail("delivered frame matches no frame sent");
        continue;
      end
      if (seen.exists(serial)) begin
        seen[serial]++;
        duplicates++;
        continue;
      end
      seen[serial] = 1;
      if (flipped) begin
        damaged[serial] = 1'b1;
        corruptions++;
      end
      if (serial < highest) begin
        late++;
      end else begin
        highest = serial;
      end
    end

    unique_count = seen.num();
    $display("lossy: sent %0d, unique %0d, duplicates %0d, corrupted %0d, late %0d",
             LOSSY, unique_count, duplicates, corruptions, late);
    link.a_to_b.report("a_to_b");
    if (link.a_to_b.frames_in - first != LOSSY ||
        unique_count + link.a_to_b.dropped != LOSSY ||
        duplicates != link.a_to_b.duplicated || corruptions != link.a_to_b.corrupted ||
        late != link.a_to_b.reordered) begin
      fail("observed events differ from the link counters");
    end
    if (link.a_to_b.dropped < 50 || link.a_to_b.dropped > 150 ||
        link.a_to_b.reordered < 40 || link.a_to_b.reordered > 150 ||
        link.a_to_b.duplicated < 50 || link.a_to_b.duplicated > 150 ||
        link.a_to_b.corrupted < 50 || link.a_to_b.corrupted > 150) begin
      fail("event counts far from 50 per mille");
    end
  endtask

  task automatic drop_hook();
    dn_frame         frame;
    int unsigned     base;
    base = 5000;
    link.a_to_b.set_lossless();
    link.a_to_b.drop_frame(int'(link.a_to_b.frames_in) + 5);
    for (int unsigned i = 0; i < 20; i++) begin
      a_source.send(make_frame(base + i));
    end
    for (int unsigned i = 0; i < 20; i++) begin
      if (i == 5) begin
        continue;
      end
      b_sink.pop_frame(frame);
      if (frame.data != make_frame(base + i)) begin
        fail($sformatf("drop hook: frame %0d not next", i));
      end
    end
    link.wait_idle();
    repeat (20) @(posedge clk);
    if (b_sink.pending() != 0) begin
      fail("drop hook: frame 5 delivered");
    end
  endtask

  initial begin
    repeat (5) @(posedge clk);
    rst <= 1'b0;

    lossless_both_ways();
    lossy_one_way();
    drop_hook();
    link.report();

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
