// ----------------------------------------------------------------------------
// tb.sv
// Unit test of the packet builder against a frame model
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module tb;

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam int SLOTS = 16;
  localparam int ROWS = 2 * `DN_CELLS;
  localparam int RANDOM_FRAMES = 600;
  localparam int STREAM_FRAMES = 40;
  localparam int TIMEOUT_CYCLES = 400000;
  localparam int CELL_LIMIT = 18;

  // ==========================================================================
  // Design under test
  // ==========================================================================
  logic                      clk;
  logic                      rst;
  logic [     `DN_CFG_W-1:0] cfg;
  wire                       init_done;
  wire  [   `DN_NUM_CNT-1:0] cnt_event;
  logic                      s_pkt_valid;
  wire                       s_pkt_ready;
  logic [     `DN_PKT_W-1:0] s_pkt_data;
  wire                       m_bconn_valid;
  wire  [   `DN_CSLOT_W-1:0] m_bconn_data;
  logic                      s_bconn_rsp_valid;
  logic [`DN_QPC_CONN_W-1:0] s_bconn_rsp_data;
  wire                       m_pbrd_valid;
  wire  [    `DN_PBRD_W-1:0] m_pbrd_data;
  logic                      s_pbrd_rsp_valid;
  logic [    `DN_DATA_W-1:0] s_pbrd_rsp_data;
  wire                       m_pbfree_valid;
  wire  [    `DN_CELL_W-1:0] m_pbfree_data;
  wire                       m_bunpin_valid;
  wire  [   `DN_UNPIN_W-1:0] m_bunpin_data;
  wire                       m_sent_valid;
  wire  [    `DN_SENT_W-1:0] m_sent_data;
  wire                       m_axis_tx_tvalid;
  logic                      m_axis_tx_tready;
  wire  [    `DN_DATA_W-1:0] m_axis_tx_tdata;
  wire  [    `DN_KEEP_W-1:0] m_axis_tx_tkeep;
  wire                       m_axis_tx_tlast;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  dn_build dut (
      .clk              (clk),
      .rst              (rst),
      .cfg              (cfg),
      .init_done        (init_done),
      .cnt_event        (cnt_event),
      .s_pkt_valid      (s_pkt_valid),
      .s_pkt_ready      (s_pkt_ready),
      .s_pkt_data       (s_pkt_data),
      .m_bconn_valid    (m_bconn_valid),
      .m_bconn_ready    (1'b1),
      .m_bconn_data     (m_bconn_data),
      .s_bconn_rsp_valid(s_bconn_rsp_valid),
      .s_bconn_rsp_data (s_bconn_rsp_data),
      .pbrd_frame_room  (1'b1),
      .m_pbrd_valid     (m_pbrd_valid),
      .m_pbrd_ready     (1'b1),
      .m_pbrd_data      (m_pbrd_data),
      .s_pbrd_rsp_valid (s_pbrd_rsp_valid),
      .s_pbrd_rsp_data  (s_pbrd_rsp_data),
      .m_pbfree_valid   (m_pbfree_valid),
      .m_pbfree_data    (m_pbfree_data),
      .m_bunpin_valid   (m_bunpin_valid),
      .m_bunpin_data    (m_bunpin_data),
      .m_sent_valid     (m_sent_valid),
      .m_sent_data      (m_sent_data),
      .m_axis_tx_tvalid (m_axis_tx_tvalid),
      .m_axis_tx_tready (m_axis_tx_tready),
      .m_axis_tx_tdata  (m_axis_tx_tdata),
      .m_axis_tx_tkeep  (m_axis_tx_tkeep),
      .m_axis_tx_tlast  (m_axis_tx_tlast)
  );

  // ==========================================================================
  // Connection table and payload rows
  // ==========================================================================
  typedef struct {
    byte unsigned dmac[6];
    byte unsigned dip[16];
    int unsigned  sport;
    int unsigned  dqpn;
    bit           ipv6;
    byte unsigned tclass;
    byte unsigned hop;
    int unsigned  pkey;
  } conn_t;

  conn_t                 conn_table[SLOTS];
  logic         [1023:0] row_memory[ ROWS];
  byte unsigned          local_mac [    6];
  byte unsigned          local_ip4 [    4];
  byte unsigned          local_ip6 [   16];

  function automatic logic [511:0] pack_conn(input conn_t c);
    logic [511:0] v;
    v = '0;
    for (int i = 0; i < 6; i++) v[256+8*i+:8] = c.dmac[i];
    for (int i = 0; i < 16; i++) v[128+8*i+:8] = c.dip[i];
    v[`DN_QPC_UDP_SPORT] = c.sport[15:0];
    v[`DN_QPC_DQPN]      = c.dqpn[23:0];
    v[344]               = c.ipv6;
    v[`DN_QPC_TCLASS]    = c.tclass;
    v[`DN_QPC_HOP_LIMIT] = c.hop;
    v[`DN_QPC_PKEY]      = c.pkey[15:0];
    v[`DN_QPC_PMTU]      = 3'd5;
    return v;
  endfunction

  // fixed latency 2 servers
  logic [`DN_CSLOT_W-1:0] conn_pipe_slot [2];
  logic                   conn_pipe_valid[2];
  logic [ `DN_PBRD_W-1:0] row_pipe_addr  [2];
  logic                   row_pipe_valid [2];

  always @(posedge clk) begin
    conn_pipe_valid[0] <= m_bconn_valid;
    conn_pipe_slot[0]  <= m_bconn_data;
    conn_pipe_valid[1] <= conn_pipe_valid[0];
    conn_pipe_slot[1]  <= conn_pipe_slot[0];
    row_pipe_valid[0]  <= m_pbrd_valid;
    row_pipe_addr[0]   <= m_pbrd_data;
    row_pipe_valid[1]  <= row_pipe_valid[0];
    row_pipe_addr[1]   <= row_pipe_addr[0];
  end

  always @* begin
    s_bconn_rsp_valid = conn_pipe_valid[1];
    s_bconn_rsp_data  = conn_pipe_valid[1] ? pack_conn(conn_table[conn_pipe_slot[1]%SLOTS]) : 'x;
    s_pbrd_rsp_valid  = row_pipe_valid[1];
    s_pbrd_rsp_data   = row_pipe_valid[1] ? row_memory[row_pipe_addr[1]] : 'x;
  end

  // ==========================================================================
  // Frame model
  // ==========================================================================
  typedef struct {
    logic [`DN_PKT_W-1:0] desc;
    byte unsigned         frame[$];
    int                   cells[$];
    int                   id;
    int                   cslot;
  } packet_t;

  function automatic void push_be(inout byte unsigned q[$], input logic [63:0] value,
                                  input int bytes);
    for (int i = bytes - 1; i >= 0; i--) q.push_back(value[8*i+:8]);
  endfunction

  function automatic logic [31:0] crc32(input byte unsigned q[$]);
    logic [31:0] state;
    state = 32'hffffffff;
    foreach (q[n]) begin
      state = state ^ {24'd0, q[n]};
      for (int b = 0; b < 8; b++) begin
        state = state[0] ? ((state >> 1) ^ 32'hedb88320) : (state >> 1);
      end
    end
    return ~state;
  endfunction

  function automatic logic [15:0] ip_checksum(input byte unsigned q[$], input int first);
    logic [31:0] sum;
    sum = 0;
    for (int i = 0; i < 20; i += 2) sum += {q[first+i], q[first+i+1]};
    while (sum[31:16] != 0) sum = sum[15:0] + sum[31:16];
    return ~sum[15:0];
  endfunction

  // headers after BTH, as listed for each opcode in the wire format
  function automatic void opcode_headers(input logic [7:0] op, output bit reth, output bit imm,
                                         output bit aeth, output bit atomic, output bit ack);
    reth   = (op == 8'h06) || (op == 8'h0a) || (op == 8'h0b) || (op == 8'h0c);
    imm    = (op == 8'h03) || (op == 8'h05) || (op == 8'h09) || (op == 8'h0b);
    aeth   = (op == 8'h0d) || (op == 8'h0f) || (op == 8'h10) || (op == 8'h11) || (op == 8'h12);
    atomic = (op == 8'h13) || (op == 8'h14);
    ack    = (op == 8'h12);
  endfunction

  function automatic void model_frame(input logic [`DN_PKT_W-1:0] d, input conn_t c,
                                      input byte unsigned payload[$], output byte unsigned f[$]);
    bit reth, imm, aeth, atomic, ack;
    int ext, pad, udp_len, ip_first;
    logic [7:0] op;
    byte unsigned pseudo[$];
    logic [31:0] icrc;
    op = d[`DN_PKT_OPCODE];
    opcode_headers(op, reth, imm, aeth, atomic, ack);
    ext     = (reth ? 16 : 0) + (imm ? 4 : 0) + (aeth ? 4 : 0) + (atomic ? 28 : 0) + (ack ? 8 : 0);
    pad     = (4 - (payload.size() % 4)) % 4;
    udp_len = 8 + 12 + ext + payload.size() + pad + 4;
    f.delete();
    for (int i = 0; i < 6; i++) f.push_back(c.dmac[i]);
    for (int i = 0; i < 6; i++) f.push_back(local_mac[i]);
    push_be(f, c.ipv6 ? 16'h86dd : 16'h0800, 2);
    ip_first = f.size();
    if (c.ipv6) begin
      f.push_back(8'h60 | (c.tclass >> 4));
      f.push_back((c.tclass & 8'h0f) << 4);
      push_be(f, 0, 2);
      push_be(f, udp_len, 2);
      f.push_back(8'd17);
      f.push_back(c.hop);
      for (int i = 0; i < 16; i++) f.push_back(local_ip6[i]);
      for (int i = 0; i < 16; i++) f.push_back(c.dip[i]);
    end else begin
      f.push_back(8'h45);
      f.push_back(c.tclass);
      push_be(f, udp_len + 20, 2);
      push_be(f, 0, 2);
      push_be(f, 16'h4000, 2);
      f.push_back(c.hop);
      f.push_back(8'd17);
      push_be(f, 0, 2);
      for (int i = 0; i < 4; i++) f.push_back(local_ip4[i]);
      for (int i = 0; i < 4; i++) f.push_back(c.dip[i]);
      {f[ip_first+10], f[ip_first+11]} = ip_checksum(f, ip_first);
    end
    push_be(f, c.sport, 2);
    push_be(f, 4791, 2);
    push_be(f, udp_len, 2);
    push_be(f, 0, 2);
    f.push_back(op);
    f.push_back({d[`DN_PKT_SOLICITED], 1'b1, 2'(pad), 4'd0});
    push_be(f, c.pkey, 2);
    f.push_back(8'd0);
    push_be(f, c.dqpn, 3);
    f.push_back({d[`DN_PKT_ACKREQ], 7'd0});
    push_be(f, d[`DN_PKT_PSN], 3);
    if (reth || atomic) begin
      push_be(f, d[`DN_PKT_RADDR], 8);
      push_be(f, d[`DN_PKT_RKEY], 4);
    end
    if (reth) push_be(f, d[`DN_PKT_DMALEN], 4);
    if (atomic) begin
      push_be(f, d[`DN_PKT_ATOMIC_SWAP], 8);
      push_be(f, d[`DN_PKT_ATOMIC_CMP], 8);
    end
    if (aeth) push_be(f, d[`DN_PKT_AETH], 4);
    if (ack) push_be(f, d[`DN_PKT_ATOMIC_SWAP], 8);
    if (imm) push_be(f, d[`DN_PKT_IMM], 4);
    foreach (payload[i]) f.push_back(payload[i]);
    for (int i = 0; i < pad; i++) f.push_back(8'd0);

    // masked pseudo-frame for the ICRC
    for (int i = 0; i < 8; i++) pseudo.push_back(8'hff);
    for (int i = 14; i < f.size(); i++) pseudo.push_back(f[i]);
    if (c.ipv6) begin
      pseudo[8] = pseudo[8] | 8'h0f;
      pseudo[9] = 8'hff;
      pseudo[10] = 8'hff;
      pseudo[11] = 8'hff;
      pseudo[15] = 8'hff;
      pseudo[8+40+6] = 8'hff;
      pseudo[8+40+7] = 8'hff;
      pseudo[8+48+4] = 8'hff;
    end else begin
      pseudo[9] = 8'hff;
      pseudo[16] = 8'hff;
      pseudo[18] = 8'hff;
      pseudo[19] = 8'hff;
      pseudo[8+20+6] = 8'hff;
      pseudo[8+20+7] = 8'hff;
      pseudo[8+28+4] = 8'hff;
    end
    icrc = crc32(pseudo);
    for (int i = 0; i < 4; i++) f.push_back(icrc[8*i+:8]);
  endfunction

  // ==========================================================================
  // Packet generator
  // ==========================================================================
  logic [7:0] opcodes[21] = '{
      8'h00,
      8'h01,
      8'h02,
      8'h03,
      8'h04,
      8'h05,
      8'h06,
      8'h07,
      8'h08,
      8'h09,
      8'h0a,
      8'h0b,
      8'h0c,
      8'h0d,
      8'h0e,
      8'h0f,
      8'h10,
      8'h11,
      8'h12,
      8'h13,
      8'h14
  };
  bit cell_busy[`DN_CELLS];
  int cell_owner[`DN_CELLS];
  int packet_id;
  int cells_free;
  int next_cell;

  function automatic bit has_payload(input logic [7:0] op);
    return (op <= 8'h0b) || ((op >= 8'h0d) && (op <= 8'h10));
  endfunction

  function automatic int take_cell();
    while (cell_busy[next_cell]) next_cell = (next_cell + 1) % `DN_CELLS;
    cell_busy[next_cell]  = 1'b1;
    cell_owner[next_cell] = packet_id;
    cells_free--;
    return next_cell;
  endfunction

  // mode 0 random, mode 1 aligned single piece for the stream test
  function automatic void make_packet(input int mode, input int pmtu, output packet_t p);
    logic [`DN_PKT_W-1:0] d;
    logic [          7:0] op;
    int length, pieces, left, row, slot;
    int piece_len[4], piece_off[4], piece_row[4];
    byte unsigned payload     [$];
    int           rows_needed;
    packet_id++;
    p.id = packet_id;
    d    = '0;
    op   = (mode == 1) ? 8'h07 : opcodes[$urandom_range(20)];
    slot = $urandom_range(SLOTS - 1);
    if (!has_payload(op)) begin
      length = 0;
    end else if (mode == 1) begin
      length = pmtu;
    end else begin
      case ($urandom_range(
          3
      ))
        0: length = $urandom_range(1, 64);
        1: length = $urandom_range(1, pmtu);
        2: length = pmtu;
        default: length = $urandom_range(pmtu - 130, pmtu);
      endcase
      if ((op == 8'h00) || (op == 8'h01) || (op == 8'h06) || (op == 8'h07) || (op == 8'h0d) ||
          (op == 8'h0e))
        length = pmtu;
    end
    // split into pieces of at most 2,047 bytes, each at a random row offset
    pieces = 0;
    if (length > 0) begin
      do begin
        pieces = (mode == 1) ? (length + 1023) / 1024 : $urandom_range((length + 2046) / 2047, 4);
        if (pieces > length) pieces = length;
        left = length;
        rows_needed = 0;
        for (int i = 0; i < pieces; i++) begin
          if (mode == 1) begin
            piece_len[i] = (left < 1024) ? left : 1024;
          end else if (i == pieces - 1) begin
            piece_len[i] = left;
          end else begin
            piece_len[i] = $urandom_range(
                1, (left - (pieces - 1 - i)) < 2047 ? (left - (pieces - 1 - i)) : 2047);
            if (left - piece_len[i] > 2047 * (pieces - 1 - i)) begin
              piece_len[i] = left - 2047 * (pieces - 1 - i);
            end
          end
          left -= piece_len[i];
          piece_off[i] = (mode == 1) ? 0 : $urandom_range(127);
          rows_needed += (piece_off[i] + piece_len[i] + 127) / 128;
        end
      end while (rows_needed > 2 * CELL_LIMIT);
    end
    // rows and cells
    row = 0;
    for (int i = 0; i < pieces; i++) begin
      piece_row[i] = row;
      row += (piece_off[i] + piece_len[i] + 127) / 128;
    end
    p.cells.delete();
    for (int i = 0; i < (row + 1) / 2; i++) p.cells.push_back(take_cell());
    for (int i = 0; i < length; i++) payload.push_back(8'($urandom));
    begin
      int position;
      position = 0;
      for (int i = 0; i < pieces; i++) begin
        for (int b = 0; b < piece_len[i]; b++) begin
          int r, lane;
          r    = piece_row[i] + (piece_off[i] + b) / 128;
          lane = (piece_off[i] + b) % 128;
          row_memory[2 * p.cells[r/2] + r % 2][8*lane+:8] = payload[position];
          position++;
        end
      end
    end
    d[`DN_PKT_CSLOT]       = 11'(slot);
    d[`DN_PKT_QPN]         = 14'($urandom);
    d[`DN_PKT_OPCODE]      = op;
    d[`DN_PKT_PSN]         = 24'($urandom);
    d[`DN_PKT_ACKREQ]      = 1'($urandom);
    d[`DN_PKT_SOLICITED]   = 1'($urandom);
    d[`DN_PKT_PAYLOAD_LEN] = 13'(length);
    d[`DN_PKT_RADDR]       = {$urandom, $urandom};
    d[`DN_PKT_RKEY]        = $urandom;
    d[`DN_PKT_DMALEN]      = $urandom;
    d[`DN_PKT_IMM]         = $urandom;
    d[`DN_PKT_ATOMIC_CMP]  = {$urandom, $urandom};
    d[`DN_PKT_ATOMIC_SWAP] = {$urandom, $urandom};
    d[`DN_PKT_AETH]        = $urandom;
    // ACKs, READ responses and atomic acknowledges are response class
    d[`DN_PKT_CLASS]       = ((op >= 8'h0d) && (op <= 8'h12)) ? `DN_CLASS_RESP : 4'($urandom_range(7));
    d[`DN_PKT_NUM_PIECES]  = 3'(pieces);
    for (int i = 0; i < pieces; i++) begin
      d[400+`DN_PKT_PIECE_W*i+:`DN_PKT_PIECE_W] = {13'(piece_len[i]), 7'(piece_off[i]), 6'(piece_row[i])};
    end
    foreach (p.cells[i]) d[504+9*i+:9] = 9'(p.cells[i]);
    d[`DN_PKT_NUM_CELLS] = 5'(p.cells.size());
    p.desc = d;
    p.cslot = slot;
    model_frame(d, conn_table[slot], payload, p.frame);
  endfunction

  // ==========================================================================
  // Descriptor driver
  // ==========================================================================
  packet_t send_queue  [$];
  packet_t expect_queue[$];
  int      gap_percent;

  always @(posedge clk) begin
    if (s_pkt_valid && s_pkt_ready && !rst) begin
      expect_queue.push_back(send_queue.pop_front());
    end
  end

  // one descriptor every two cycles at most
  always @(posedge clk) begin
    if (s_pkt_valid && s_pkt_ready && !rst) begin
      s_pkt_valid <= 1'b0;
    end else if (!s_pkt_valid) begin
      if (send_queue.size() > 0 && $urandom_range(99) >= gap_percent) begin
        s_pkt_valid <= 1'b1;
        s_pkt_data  <= send_queue[0].desc;
      end
    end
  end

  // ==========================================================================
  // Cell release and pin release
  // ==========================================================================
  int errors;
  int unpins;
  int sents;
  int frames_counted;
  int response_frames;
  int request_frames;

  always @(posedge clk) begin
    if (!rst && m_pbfree_valid) begin
      if (!cell_busy[m_pbfree_data]) begin
        $error("cell %0d released while free", m_pbfree_data);
        errors++;
      end
      cell_busy[m_pbfree_data]  = 1'b0;
      cell_owner[m_pbfree_data] = 0;
      cells_free++;
    end
    if (!rst && m_bunpin_valid) begin
      unpins++;
      if (m_bunpin_data[`DN_UNPIN_PIN] !== `DN_PIN_SHORT) begin
        $error("bunpin kind %0d", m_bunpin_data[`DN_UNPIN_PIN]);
        errors++;
      end
    end
    if (!rst && cnt_event[`DN_CNT_TX_FRAMES]) frames_counted++;
    if (!rst && (cnt_event & ~(1 << `DN_CNT_TX_FRAMES)) != 0) begin
      $error("builder drives a counter it does not own");
      errors++;
    end
  end

  // ==========================================================================
  // MAC sink and frame check
  // ==========================================================================
  byte unsigned rx_frame         [$];
  int           frames_checked;
  int           ready_percent;
  int           pcap_file;
  int           idle_in_stream;
  bit           in_frame;
  bit           count_idle;
  int           stream_start;
  int           unpin_expect_slot[$];
  int           sent_expect_slot[$];

  task automatic pcap_put32(input int unsigned value);
    for (int i = 0; i < 4; i++) $fwrite(pcap_file, "%c", 8'(value >> (8 * i)));
  endtask

  task automatic pcap_record(input byte unsigned f[$]);
    if (pcap_file == 0) return;
    pcap_put32(frames_checked);
    pcap_put32(0);
    pcap_put32(f.size());
    pcap_put32(f.size());
    foreach (f[i]) $fwrite(pcap_file, "%c", f[i]);
  endtask

  always @(posedge clk) begin
    m_axis_tx_tready <= ($urandom_range(99) < ready_percent);
  end

  always @(posedge clk) begin
    if (rst) begin
      rx_frame.delete();
      in_frame <= 1'b0;
    end else begin
      if (count_idle && in_frame == 1'b0 && !m_axis_tx_tvalid && expect_queue.size() > 0 &&
          frames_checked > stream_start) begin
        idle_in_stream++;
      end
      if (m_axis_tx_tvalid && m_axis_tx_tready) begin
        int kept;
        kept = 0;
        for (int i = 0; i < 128; i++) begin
          if (m_axis_tx_tkeep[i]) begin
            if (kept != i) begin
              $error("tkeep not contiguous");
              errors++;
            end
            kept++;
            rx_frame.push_back(m_axis_tx_tdata[8*i+:8]);
          end
        end
        if (!m_axis_tx_tlast && kept != 128) begin
          $error("tkeep not full on an inner beat");
          errors++;
        end
        in_frame <= !m_axis_tx_tlast;
        if (m_axis_tx_tlast) begin
          packet_t p;
          if (expect_queue.size() == 0) begin
            $error("frame with no descriptor");
            errors++;
          end else begin
            p = expect_queue.pop_front();
            if (rx_frame.size() != p.frame.size()) begin
              $error("frame %0d opcode %02h length %0d, expected %0d", frames_checked,
                     p.desc[`DN_PKT_OPCODE], rx_frame.size(), p.frame.size());
              errors++;
            end else begin
              for (int i = 0; i < rx_frame.size(); i++) begin
                if (rx_frame[i] != p.frame[i]) begin
                  $error("frame %0d opcode %02h byte %0d is %02h, expected %02h", frames_checked,
                         p.desc[`DN_PKT_OPCODE], i, rx_frame[i], p.frame[i]);
                  errors++;
                  break;
                end
              end
            end
            // Only a response frame holds a short pin, so only it releases
            // one. A request frame is reported to reliability instead.
            if (p.desc[`DN_PKT_CLASS] == `DN_CLASS_RESP) begin
              unpin_expect_slot.push_back(p.cslot);
              response_frames++;
            end else begin
              sent_expect_slot.push_back(p.cslot);
              request_frames++;
            end
            pcap_record(rx_frame);
          end
          frames_checked++;
          rx_frame.delete();
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst && m_bunpin_valid) begin
      if (unpin_expect_slot.size() == 0) begin
        $error("bunpin with no frame");
        errors++;
      end else if (m_bunpin_data[`DN_UNPIN_CSLOT] != unpin_expect_slot.pop_front()) begin
        $error("bunpin slot mismatch");
        errors++;
      end
    end
    if (!rst && m_sent_valid) begin
      sents++;
      if (sent_expect_slot.size() == 0) begin
        $error("sent notice with no request frame");
        errors++;
      end else if (m_sent_data != `DN_SENT_W'(sent_expect_slot.pop_front())) begin
        $error("sent notice slot mismatch");
        errors++;
      end
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================
  task automatic fill_queue(input int count, input int mode, input int pmtu);
    for (int n = 0; n < count; n++) begin
      packet_t p;
      while (cells_free < CELL_LIMIT + 2) @(posedge clk);
      make_packet(mode, pmtu, p);
      send_queue.push_back(p);
    end
  endtask

  task automatic wait_drain();
    int guard;
    guard = 0;
    while ((send_queue.size() > 0 || expect_queue.size() > 0) && guard < TIMEOUT_CYCLES) begin
      @(posedge clk);
      guard++;
    end
    if (guard >= TIMEOUT_CYCLES) begin
      $error("timeout with %0d to send and %0d expected", send_queue.size(), expect_queue.size());
      errors++;
    end
    repeat (20) @(posedge clk);
  endtask

  task automatic pulse_reset(input int cycles);
    rst <= 1'b1;
    repeat (cycles) @(posedge clk);
    // everything in flight is lost, its cells go back to the pool
    foreach (expect_queue[i]) begin
      foreach (expect_queue[i].cells[c]) begin
        if (cell_busy[expect_queue[i].cells[c]] &&
            cell_owner[expect_queue[i].cells[c]] == expect_queue[i].id) begin
          cell_busy[expect_queue[i].cells[c]] = 1'b0;
          cells_free++;
        end
      end
    end
    expect_queue.delete();
    unpin_expect_slot.delete();
    sent_expect_slot.delete();
    rst <= 1'b0;
  endtask

  string pcap_name;

  initial begin
    errors         = 0;
    unpins         = 0;
    sents          = 0;
    request_frames = 0;
    frames_checked = 0;
    frames_counted = 0;
    response_frames = 0;
    cells_free     = `DN_CELLS;
    next_cell      = 0;
    packet_id      = 0;
    idle_in_stream = 0;
    count_idle     = 1'b0;
    stream_start   = 0;
    gap_percent    = 0;
    ready_percent  = 100;
    s_pkt_valid    = 1'b0;
    s_pkt_data     = '0;
    foreach (cell_busy[i]) cell_busy[i] = 1'b0;
    pcap_file = 0;
    if ($value$plusargs("pcap=%s", pcap_name)) begin
      pcap_file = $fopen(pcap_name, "wb");
      pcap_put32(32'ha1b2c3d4);
      pcap_put32(32'h00040002);
      pcap_put32(0);
      pcap_put32(0);
      pcap_put32(65535);
      pcap_put32(1);
    end

    // local addresses and connections
    cfg = '0;
    for (int i = 0; i < 6; i++) local_mac[i] = 8'($urandom);
    local_mac[0] &= 8'hfe;
    for (int i = 0; i < 4; i++) local_ip4[i] = 8'($urandom);
    for (int i = 0; i < 16; i++) local_ip6[i] = 8'($urandom);
    for (int i = 0; i < 6; i++) cfg[416+8*i+:8] = local_mac[i];
    for (int i = 0; i < 4; i++) cfg[464+8*i+:8] = local_ip4[i];
    for (int i = 0; i < 16; i++) cfg[496+8*i+:8] = local_ip6[i];
    for (int s = 0; s < SLOTS; s++) begin
      for (int i = 0; i < 6; i++) conn_table[s].dmac[i] = 8'($urandom);
      conn_table[s].dmac[0] &= 8'hfe;
      for (int i = 0; i < 16; i++) conn_table[s].dip[i] = 8'($urandom);
      conn_table[s].sport  = $urandom_range(49152, 65535);
      conn_table[s].dqpn   = $urandom & 24'hffffff;
      conn_table[s].ipv6   = s[0];
      conn_table[s].tclass = 8'($urandom);
      conn_table[s].hop    = 8'($urandom_range(1, 255));
      conn_table[s].pkey   = (s < 4) ? 16'hffff : $urandom & 16'hffff;
    end
    foreach (row_memory[i]) row_memory[i] = '0;

    // reset, with a descriptor waiting in the first cycle after it
    rst = 1'b1;
    repeat (4) @(posedge clk);
    fill_queue(1, 0, 1024);
    rst <= 1'b0;
    wait_drain();

    // every opcode at each path MTU, random pieces, MAC backpressure
    foreach (opcodes[i]) begin
      fill_queue(1, 0, 1024);
    end
    wait_drain();
    for (int phase = 0; phase < 6; phase++) begin
      int pmtu;
      pmtu          = 1024 << (phase % 3);
      ready_percent = (phase < 3) ? 100 : 60;
      gap_percent   = (phase % 2) ? 30 : 0;
      fork
        fill_queue(RANDOM_FRAMES / 6, 0, pmtu);
      join
      wait_drain();
    end

    // back-to-back aligned frames with the MAC always ready: no idle cycle
    ready_percent = 100;
    gap_percent   = 0;
    for (int phase = 0; phase < 3; phase++) begin
      int start_checked;
      start_checked = frames_checked;
      fill_queue(STREAM_FRAMES, 1, 1024 << phase);
      idle_in_stream = 0;
      stream_start   = start_checked;
      count_idle     = 1'b1;
      wait_drain();
      count_idle = 1'b0;
      $display("stream pmtu %0d: %0d frames, %0d idle cycles between frames", 1024 << phase,
               frames_checked - start_checked, idle_in_stream);
      if (idle_in_stream > 2) begin
        $error("idle cycles in a back-to-back stream");
        errors++;
      end
    end

    // reset in mid-traffic, then traffic again
    ready_percent = 70;
    fork
      fill_queue(60, 0, 4096);
    join_none
    repeat (300) @(posedge clk);
    pulse_reset(3);
    wait fork;
    wait_drain();
    fill_queue(40, 0, 2048);
    wait_drain();

    if (response_frames != unpins) begin
      $error("%0d response frames, %0d unpins", response_frames, unpins);
      errors++;
    end
    if (request_frames != sents) begin
      $error("%0d request frames, %0d sent notices", request_frames, sents);
      errors++;
    end
    if (cells_free != `DN_CELLS) begin
      $error("%0d cells not released", `DN_CELLS - cells_free);
      errors++;
    end
    if (pcap_file != 0) $fclose(pcap_file);
    $display("frames checked %0d, counted %0d, unpins %0d, sent notices %0d, errors %0d",
             frames_checked, frames_counted, unpins, sents, errors);
    if (errors == 0) $display("PASS");
    else $error("FAIL");
    $finish;
  end

  initial begin
    #(10 * TIMEOUT_CYCLES * 4);
    $error("global timeout");
    $finish;
  end

endmodule
