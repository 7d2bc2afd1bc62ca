// ----------------------------------------------------------------------------
// tb.sv
// Frame builder, parser, stream models and pcap writer
// ----------------------------------------------------------------------------
module tb;

  import dn_tb_pkg::*;
  import dn_roce_pkg::*;

  localparam int DATA_BYTES = 128;
  localparam int ROUNDS     = 3;

  // Expected values computed outside the testbench with zlib and scapy
  localparam bit [31:0] KNOWN_IPV4_ICRC     = 32'h046b_d22c;
  localparam bit [15:0] KNOWN_IPV4_CHECKSUM = 16'h147b;
  localparam int        KNOWN_IPV4_LENGTH   = 74;
  localparam bit [31:0] KNOWN_IPV6_ICRC     = 32'h0d22_d6b3;
  localparam int        KNOWN_IPV6_LENGTH   = 106;

  logic                    clk = 1'b0;
  logic                    rst = 1'b1;
  logic                    tvalid;
  logic                    tready;
  logic [DATA_BYTES*8-1:0] tdata;
  logic [  DATA_BYTES-1:0] tkeep;
  logic                    tlast;
  logic                    tuser;

  int unsigned             failures    = 0;
  int unsigned             tuser_seen  = 0;
  int unsigned             sent_extra  = 0;
  dn_rand                  random      = new(7);
  dn_roce_packet           sent[$];
  string                   pcap_path;

  always #5 clk = !clk;

  dn_mac_rx_source #(
    .DATA_BYTES (DATA_BYTES),
    .SEED       (11)
  ) source (
    .clk           (clk),
    .rst           (rst),
    .m_axis_tvalid (tvalid),
    .m_axis_tready (tready),
    .m_axis_tdata  (tdata),
    .m_axis_tkeep  (tkeep),
    .m_axis_tlast  (tlast),
    .m_axis_tuser  (tuser)
  );

  dn_mac_tx_sink #(
    .DATA_BYTES (DATA_BYTES),
    .SEED       (12)
  ) sink (
    .clk           (clk),
    .rst           (rst),
    .s_axis_tvalid (tvalid),
    .s_axis_tready (tready),
    .s_axis_tdata  (tdata),
    .s_axis_tkeep  (tkeep),
    .s_axis_tlast  (tlast)
  );

  always @(posedge clk) begin
    if (!rst && tvalid && tready && tuser) begin
      tuser_seen++;
      if (!tlast) begin
        fail("tuser without tlast");
      end
    end
  end

  function automatic void fail(string message);
    failures++;
    $error("%s", message);
  endfunction

  // --------------------------------------------------------------------------
  // Known frames
  // --------------------------------------------------------------------------
  function automatic void check_known();
    dn_roce_packet packet;
    dn_bytes_t     frame;

    packet         = new();
    packet.ipv4_id = 16'h1234;
    packet.opcode  = OP_SEND_ONLY;
    packet.dqpn    = 24'h000011;
    packet.ackreq  = 1'b1;
    packet.psn     = 24'h000100;
    for (int i = 0; i < 16; i++) begin
      packet.payload.push_back(byte'(i));
    end
    frame = packet.pack();
    if (frame.size() != KNOWN_IPV4_LENGTH || packet.icrc != KNOWN_IPV4_ICRC ||
        packet.ipv4_checksum_value != KNOWN_IPV4_CHECKSUM) begin
      fail($sformatf("IPv4 frame: length %0d icrc %08x checksum %04x", frame.size(),
                     packet.icrc, packet.ipv4_checksum_value));
    end
    if (frame[KNOWN_IPV4_LENGTH-4] != KNOWN_IPV4_ICRC[7:0] ||
        frame[KNOWN_IPV4_LENGTH-1] != KNOWN_IPV4_ICRC[31:24]) begin
      fail("IPv4 ICRC not little-endian on the wire");
    end

    packet                 = new();
    packet.ipv6            = 1'b1;
    packet.ip_tos          = 8'h68;
    packet.ipv6_flow_label = 20'h12345;
    packet.udp_sport       = 16'hc001;
    packet.opcode          = OP_WRITE_ONLY_IMM;
    packet.solicited       = 1'b1;
    packet.dqpn            = 24'habcdef;
    packet.ackreq          = 1'b1;
    packet.psn             = 24'hfffffe;
    packet.reth_va         = 64'h1122_3344_5566_7788;
    packet.reth_rkey       = 32'habcd_ef01;
    packet.reth_dmalen     = 32'd5;
    packet.immdt           = 32'hdead_beef;
    packet.payload         = '{8'ha0, 8'ha1, 8'ha2, 8'ha3, 8'ha4};
    frame = packet.pack();
    if (frame.size() != KNOWN_IPV6_LENGTH || packet.icrc != KNOWN_IPV6_ICRC ||
        packet.padcount != 2'd3) begin
      fail($sformatf("IPv6 frame: length %0d icrc %08x padcount %0d", frame.size(),
                     packet.icrc, packet.padcount));
    end
  endfunction

  // --------------------------------------------------------------------------
  // Random packets of every opcode
  // --------------------------------------------------------------------------
  function automatic dn_roce_packet make_packet(bit [7:0] opcode, bit ipv6, bit vlan);
    dn_roce_packet packet;
    int unsigned   length;

    packet                     = new();
    packet.opcode              = opcode;
    packet.ipv6                = ipv6;
    packet.vlan_present        = vlan;
    packet.vlan_pcp            = 3'(random.below(8));
    packet.vlan_vid            = 12'(random.below(4096));
    packet.eth_dst             = 48'(random.next64()) & 48'hfeff_ffff_ffff;
    packet.eth_src             = 48'(random.next64()) & 48'hfeff_ffff_ffff;
    packet.ip_tos              = random.next_byte();
    packet.ip_ttl              = random.next_byte();
    packet.ipv4_id             = 16'(random.next64());
    packet.ipv4_src            = 32'(random.next64());
    packet.ipv4_dst            = 32'(random.next64());
    packet.ipv6_flow_label     = 20'(random.next64());
    packet.ipv6_src            = {random.next64(), random.next64()};
    packet.ipv6_dst            = {random.next64(), random.next64()};
    packet.udp_sport           = 16'(random.next64());
    packet.solicited           = random.percent(50);
    packet.migreq              = random.percent(50);
    packet.tver                = 4'(random.below(16));
    packet.pkey                = 16'(random.next64());
    packet.fecn                = random.percent(20);
    packet.becn                = random.percent(20);
    packet.dqpn                = 24'(random.next64());
    packet.ackreq              = random.percent(50);
    packet.psn                 = 24'(random.next64());
    packet.reth_va             = random.next64();
    packet.reth_rkey           = 32'(random.next64());
    packet.reth_dmalen         = 32'(random.next64());
    packet.aeth_syndrome       = random.next_byte();
    packet.aeth_msn            = 24'(random.next64());
    packet.immdt               = 32'(random.next64());
    packet.atomic_va           = random.next64();
    packet.atomic_rkey         = 32'(random.next64());
    packet.atomic_swap_add     = random.next64();
    packet.atomic_compare      = random.next64();
    packet.atomic_orig         = random.next64();
    if (has_payload(opcode)) begin
      length = random.percent(20) ? random.range(1024, 4096) : random.range(0, 300);
      repeat (length) packet.payload.push_back(random.next_byte());
    end
    return packet;
  endfunction

  // --------------------------------------------------------------------------
  // Parser rejects damaged frames
  // --------------------------------------------------------------------------
  function automatic void check_damage(dn_roce_packet packet);
    dn_roce_packet parsed;
    dn_bytes_t     frame;
    string         why;
    int unsigned   position;
    int unsigned   first;

    // Flip a byte past the variant BTH byte, ICRC included.
    parsed   = new();
    frame    = packet.pack();
    first    = ETH_BYTES + (packet.vlan_present ? VLAN_BYTES : 0) +
               (packet.ipv6 ? IPV6_BYTES : IPV4_BYTES) + UDP_BYTES + 5;
    position = first + random.below(frame.size() - first);
    frame[position] = frame[position] ^ 8'h10;
    if (parsed.unpack(frame, why)) begin
      fail($sformatf("flip in byte %0d of %s not caught", position, packet.describe()));
    end

    if (!packet.ipv6) begin
      frame = packet.pack();
      frame[packet.vlan_present ? 28 : 24] ^= 8'h01;
      if (parsed.unpack(frame, why) || parsed.ipv4_checksum_ok) begin
        fail($sformatf("IPv4 checksum damage not caught: %s", why));
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  initial begin
    dn_roce_packet packet;
    dn_roce_packet parsed;
    dn_frame       frame;
    dn_bytes_t     expected;
    string         why;
    string         diff;
    int unsigned   error_frames;

    if (!$value$plusargs("pcap=%s", pcap_path)) begin
      pcap_path = "bfm_frames.pcap";
    end
    sink.open_pcap(pcap_path);
    check_known();

    repeat (4) @(posedge clk);
    rst <= 1'b0;

    // every opcode, both IP versions, with and without VLAN
    error_frames = 0;
    for (int round = 0; round < ROUNDS; round++) begin
      case (round)
        0:       sink.set_backpressure_none();
        1:       sink.set_backpressure_random(60);
        default: sink.set_backpressure_burst(1, 8, 1, 6);
      endcase
      source.set_gap(0, round);
      source.set_bubbles(round * 10);
      for (int version = 0; version < 2; version++) begin
        for (int opcode = 0; opcode <= OP_LAST_KNOWN; opcode++) begin
          packet = make_packet(8'(opcode), version == 1, (opcode + round) % 3 == 0);
          sent.push_back(packet);
          check_damage(packet);
          source.send(packet.pack(), opcode == 5 && round == 1);
          if (opcode == 5 && round == 1) begin
            error_frames++;
          end
        end
      end
    end

    // capture matches what was sent
    foreach (sent[i]) begin
      sink.pop_frame(frame);
      expected = sent[i].pack();
      parsed   = new();
      if (frame.data != expected) begin
        fail($sformatf("frame %0d differs from what was sent", i));
      end
      if (!parsed.unpack(frame.data, why)) begin
        fail($sformatf("frame %0d (%s) not parsed: %s", i, sent[i].describe(), why));
      end else if (!parsed.compare(sent[i], diff)) begin
        fail($sformatf("frame %0d (%s) fields differ:%s", i, sent[i].describe(), diff));
      end
    end
    source.wait_idle();
    repeat (4) @(posedge clk);

    // rate-limited sink holds 200 Gb/s, 78.125 bytes a cycle
    sink.keep_frames = 1'b0;
    sink.set_backpressure_rate(78125);
    source.set_gap(0, 0);
    source.set_bubbles(0);
    packet = make_packet(OP_WRITE_MIDDLE, 1'b0, 1'b0);
    packet.payload = {};
    repeat (4000) packet.payload.push_back(random.next_byte());
    for (int i = 0; i < 40; i++) begin
      source.send(packet.pack());
    end
    repeat (20) @(posedge clk);
    sink.window_begin();
    repeat (1500) @(posedge clk);
    $display("rate-limited sink: %0.2f bytes a cycle", sink.window_rate());
    if (sink.window_rate() < 77.0 || sink.window_rate() > 79.2) begin
      fail($sformatf("rate-limited sink took %0.2f bytes a cycle", sink.window_rate()));
    end
    source.wait_idle();
    sink.keep_frames = 1'b1;
    sent_extra = 40;

    if (tuser_seen != error_frames) begin
      fail($sformatf("tuser on %0d frames, expected %0d", tuser_seen, error_frames));
    end
    if (sink.frame_count != longint'(sent.size() + sent_extra) || sink.error_count != 0) begin
      fail($sformatf("sink counted %0d frames and %0d errors", sink.frame_count,
                     sink.error_count));
    end
    sink.close_pcap();
    $display("bfm_frames: %0d frames, %0d bytes, pcap %s", sink.frame_count,
             sink.byte_count, pcap_path);
    if (failures == 0) begin
      $display("PASS");
    end else begin
      $error("FAIL: %0d failures", failures);
    end
    $finish;
  end

  initial begin
    #5000000;
    $error("FAIL: time-out");
    $finish;
  end

endmodule
