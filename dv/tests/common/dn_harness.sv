// ----------------------------------------------------------------------------
// dn_harness.sv
// Two engines, their hosts, a link and the scoreboard
// ----------------------------------------------------------------------------
module dn_harness
  import dn_tb_pkg::*;
  import dn_roce_pkg::*;
  import dn_model_pkg::*;
  import dn_board_pkg::*;
#(
  parameter longint unsigned SEED = 1
) ();

  // ==========================================================================
  // Clock, reset and watchdog
  // ==========================================================================
  logic            clk;
  logic            rst;
  logic            reset_a        = 1'b0;
  logic            reset_b        = 1'b0;
  wire             a_rst          = rst | reset_a;
  wire             b_rst          = rst | reset_b;
  longint unsigned cycle          = 0;
  longint unsigned watchdog_limit = 2_000_000;
  string           test_name      = "top";

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  initial begin
    rst = 1'b1;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= watchdog_limit) begin
      $fatal(1, "%s: watchdog expired after %0d cycles", test_name, cycle);
    end
  end

  // ==========================================================================
  // Engines and link
  // ==========================================================================
  wire          a_tx_tvalid;
  wire          a_tx_tready;
  wire [1023:0] a_tx_tdata;
  wire [127:0]  a_tx_tkeep;
  wire          a_tx_tlast;
  wire          a_rx_tvalid;
  wire          a_rx_tready;
  wire [1023:0] a_rx_tdata;
  wire [127:0]  a_rx_tkeep;
  wire          a_rx_tlast;
  wire          a_rx_tuser;
  wire          b_tx_tvalid;
  wire          b_tx_tready;
  wire [1023:0] b_tx_tdata;
  wire [127:0]  b_tx_tkeep;
  wire          b_tx_tlast;
  wire          b_rx_tvalid;
  wire          b_rx_tready;
  wire [1023:0] b_rx_tdata;
  wire [127:0]  b_rx_tkeep;
  wire          b_rx_tlast;
  wire          b_rx_tuser;

  dn_side #(
    .SEED (SEED),
    .SIDE (0)
  ) a (
    .clk              (clk),
    .rst              (a_rst),
    .m_axis_tx_tvalid (a_tx_tvalid),
    .m_axis_tx_tready (a_tx_tready),
    .m_axis_tx_tdata  (a_tx_tdata),
    .m_axis_tx_tkeep  (a_tx_tkeep),
    .m_axis_tx_tlast  (a_tx_tlast),
    .s_axis_rx_tvalid (a_rx_tvalid),
    .s_axis_rx_tready (a_rx_tready),
    .s_axis_rx_tdata  (a_rx_tdata),
    .s_axis_rx_tkeep  (a_rx_tkeep),
    .s_axis_rx_tlast  (a_rx_tlast),
    .s_axis_rx_tuser  (a_rx_tuser)
  );

  dn_side #(
    .SEED (SEED + 1000),
    .SIDE (1)
  ) b (
    .clk              (clk),
    .rst              (b_rst),
    .m_axis_tx_tvalid (b_tx_tvalid),
    .m_axis_tx_tready (b_tx_tready),
    .m_axis_tx_tdata  (b_tx_tdata),
    .m_axis_tx_tkeep  (b_tx_tkeep),
    .m_axis_tx_tlast  (b_tx_tlast),
    .s_axis_rx_tvalid (b_rx_tvalid),
    .s_axis_rx_tready (b_rx_tready),
    .s_axis_rx_tdata  (b_rx_tdata),
    .s_axis_rx_tkeep  (b_rx_tkeep),
    .s_axis_rx_tlast  (b_rx_tlast),
    .s_axis_rx_tuser  (b_rx_tuser)
  );

  dn_link #(
    .SEED (SEED + 2000)
  ) link (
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

  // ==========================================================================
  // Scoreboard
  // ==========================================================================
  dn_board board;

  bit lossy_board = 1'b0;

  function automatic void new_board();
    board = new(a.model, b.model);
    if (lossy_board) begin
      board.set_lossy();
    end
  endfunction

  // Models follow what the link delivers, for tests that lose or hold frames.
  function automatic void set_lossy();
    lossy_board                = 1'b1;
    link.a_to_b.keep_delivered = 1'b1;
    link.b_to_a.keep_delivered = 1'b1;
    if (board != null) begin
      board.set_lossy();
    end
  endfunction

  // B answers a request of A at psn with the first frame of that opcode to
  // A's QP dqpn rewritten, on the link and for A's model.
  function automatic void rewrite_b_answer(bit [7:0] opcode, int unsigned dqpn, bit [23:0] psn,
                                           bit [7:0] new_opcode, int unsigned cut = 0);
    link.b_to_a.rewrite_match(int'(opcode), dqpn, int'(psn), new_opcode, cut);
    board.rewrite(1, opcode, dqpn, psn, new_opcode, cut);
  endfunction

  // A responder may drop a request at its per-QP receive cap on any QP, so
  // both models commit requests only as the engines' answers show them
  // committed. Called after every QP is connected.
  function automatic void commit_on_answers();
    foreach (a.model.qps[q]) begin
      a.model.qps[q].commit_on_ack = 1'b1;
    end
    foreach (b.model.qps[q]) begin
      b.model.qps[q].commit_on_ack = 1'b1;
    end
  endfunction

  initial begin
    link.a_to_b.keep_observed = 1'b1;
    link.b_to_a.keep_observed = 1'b1;
  end

  // RNR NAKs and other NAKs that B sent, by destination QP, counted once a
  // test sets count_rnr_naks
  bit          count_rnr_naks = 1'b0;
  int unsigned b_rnr_naks[int unsigned];
  bit    [7:0] b_naks[int unsigned][$];

  function automatic void count_rnr_nak(dn_bytes_t data);
    dn_roce_packet packet;
    string         why;
    packet = new();
    if (packet.unpack(data, why) && has_aeth(packet.opcode)) begin
      if (packet.aeth_syndrome[7:5] == 3'b001) begin
        if (b_rnr_naks.exists(int'(packet.dqpn))) begin
          b_rnr_naks[int'(packet.dqpn)]++;
        end else begin
          b_rnr_naks[int'(packet.dqpn)] = 1;
        end
      end else if (packet.aeth_syndrome[7:5] == 3'b011) begin
        b_naks[int'(packet.dqpn)].push_back(packet.aeth_syndrome);
      end
    end
  endfunction

  // Every frame each engine sends is matched as it leaves the engine.
  function automatic void take_link_frames();
    dn_frame frame;
    while (link.a_to_b.observed.size() > 0 || link.b_to_a.observed.size() > 0) begin
      if (link.a_to_b.observed.size() > 0) begin
        frame = link.a_to_b.observed.pop_front();
        if (board == null) begin
          $error("%s: A sent a frame before the models were set up", test_name);
        end else begin
          board.observe(0, frame.data);
        end
      end
      if (link.b_to_a.observed.size() > 0) begin
        frame = link.b_to_a.observed.pop_front();
        if (count_rnr_naks) begin
          count_rnr_nak(frame.data);
        end
        if (board == null) begin
          $error("%s: B sent a frame before the models were set up", test_name);
        end else begin
          board.observe(1, frame.data);
        end
      end
    end
    while (board != null && board.lossy &&
           (link.a_to_b.delivered.size() > 0 || link.b_to_a.delivered.size() > 0)) begin
      if (link.a_to_b.delivered.size() > 0) begin
        board.deliver(0, link.a_to_b.delivered.pop_front().data);
      end
      if (link.b_to_a.delivered.size() > 0) begin
        board.deliver(1, link.b_to_a.delivered.pop_front().data);
      end
    end
  endfunction

  always @(posedge clk) begin
    a.model.now = cycle;
    b.model.now = cycle;
    take_link_frames();
  end

  // ==========================================================================
  // Meters on A's register and transmit ports
  // ==========================================================================
  typedef struct {
    int unsigned     queue;
    int unsigned     index;
    longint unsigned cycle;
  } dn_doorbell_t;

  typedef struct {
    bit [7:0]        opcode;
    bit [23:0]       dqpn;
    bit [23:0]       psn;
    longint unsigned cycle;
  } dn_frame_start_t;

  localparam bit [19:0] DOORBELL_SQ = 20'h01000;

  bit              meter_log       = 1'b0;
  dn_doorbell_t    a_doorbells[$];
  dn_frame_start_t a_frame_starts[$];
  longint unsigned a_tx_bytes      = 0;
  longint unsigned a_bytes_by_dqpn[int unsigned];
  longint unsigned meter_start     = 0;

  bit [19:0]       write_address[$];
  bit [31:0]       write_data[$];
  bit              a_in_frame      = 1'b0;
  int unsigned     a_frame_dqpn    = 0;

  // A doorbell is accepted in the cycle in which the later of its address and
  // data handshakes completes.
  always @(posedge clk) begin
    if (rst) begin
      write_address = {};
      write_data    = {};
    end else begin
      if (a.axil_awvalid === 1'b1 && a.axil_awready === 1'b1) begin
        write_address.push_back(a.axil_awaddr);
      end
      if (a.axil_wvalid === 1'b1 && a.axil_wready === 1'b1) begin
        write_data.push_back(a.axil_wdata);
      end
      while (write_address.size() > 0 && write_data.size() > 0) begin
        dn_doorbell_t doorbell;
        bit [19:0]    address;
        bit [31:0]    data;
        address = write_address.pop_front();
        data    = write_data.pop_front();
        if (meter_log && address == DOORBELL_SQ) begin
          doorbell.queue = int'(data[13:0]);
          doorbell.index = int'(data[31:16]);
          doorbell.cycle = cycle;
          a_doorbells.push_back(doorbell);
        end
      end
    end
  end

  // Each accepted beat is charged to the destination QP of its frame.
  always @(posedge clk) begin
    dn_frame_start_t start;
    int unsigned     bth;
    int unsigned     lanes;
    if (rst) begin
      a_in_frame = 1'b0;
    end else if (a_tx_tvalid === 1'b1 && a_tx_tready === 1'b1) begin
      if (!a_in_frame) begin
        bth          = ({a_tx_tdata[12*8+:8], a_tx_tdata[13*8+:8]} == ETHERTYPE_IPV6) ?
                       14 + IPV6_BYTES + UDP_BYTES : 14 + IPV4_BYTES + UDP_BYTES;
        start.opcode = a_tx_tdata[8*bth+:8];
        start.dqpn   = {a_tx_tdata[8*(bth+5)+:8], a_tx_tdata[8*(bth+6)+:8],
                        a_tx_tdata[8*(bth+7)+:8]};
        start.psn    = {a_tx_tdata[8*(bth+9)+:8], a_tx_tdata[8*(bth+10)+:8],
                        a_tx_tdata[8*(bth+11)+:8]};
        start.cycle  = cycle;
        a_frame_dqpn = int'(start.dqpn);
        if (meter_log) begin
          a_frame_starts.push_back(start);
        end
      end
      lanes = $countones(a_tx_tkeep);
      a_tx_bytes += longint'(lanes);
      if (a_bytes_by_dqpn.exists(a_frame_dqpn)) begin
        a_bytes_by_dqpn[a_frame_dqpn] += longint'(lanes);
      end else begin
        a_bytes_by_dqpn[a_frame_dqpn] = longint'(lanes);
      end
      a_in_frame = !(a_tx_tlast === 1'b1);
    end
  end

  // Acknowledgements that reach A and both hosts' reads, for tests that
  // time a QP's resends against what it was told, or look for fetches
  typedef struct {
    bit [23:0]       dqpn;
    bit [23:0]       psn;
    bit [7:0]        syndrome;
    longint unsigned cycle;
  } dn_ack_arrival_t;

  typedef struct {
    bit [63:0]       address;
    int unsigned     lines;
    longint unsigned cycle;
  } dn_host_read_t;

  dn_ack_arrival_t a_ack_arrivals[$];
  dn_host_read_t   a_host_reads[$];
  dn_host_read_t   b_host_reads[$];
  bit              a_rx_in_frame = 1'b0;

  always @(posedge clk) begin
    dn_ack_arrival_t arrival;
    int unsigned     bth;
    if (rst) begin
      a_rx_in_frame = 1'b0;
    end else if (a_rx_tvalid === 1'b1 && a_rx_tready === 1'b1) begin
      if (!a_rx_in_frame && meter_log) begin
        bth = ({a_rx_tdata[12*8+:8], a_rx_tdata[13*8+:8]} == ETHERTYPE_IPV6) ?
              14 + IPV6_BYTES + UDP_BYTES : 14 + IPV4_BYTES + UDP_BYTES;
        if (a_rx_tdata[8*bth+:8] == OP_ACKNOWLEDGE) begin
          arrival.dqpn     = {a_rx_tdata[8*(bth+5)+:8], a_rx_tdata[8*(bth+6)+:8],
                              a_rx_tdata[8*(bth+7)+:8]};
          arrival.psn      = {a_rx_tdata[8*(bth+9)+:8], a_rx_tdata[8*(bth+10)+:8],
                              a_rx_tdata[8*(bth+11)+:8]};
          arrival.syndrome = a_rx_tdata[8*(bth+12)+:8];
          arrival.cycle    = cycle;
          a_ack_arrivals.push_back(arrival);
        end
      end
      a_rx_in_frame = !(a_rx_tlast === 1'b1);
    end
  end

  always @(posedge clk) begin
    dn_host_read_t read;
    if (!rst && meter_log && a.axi_arvalid === 1'b1 && a.axi_arready === 1'b1) begin
      read.address = a.axi_araddr;
      read.lines   = int'(a.axi_arlen) + 1;
      read.cycle   = cycle;
      a_host_reads.push_back(read);
    end
    if (!rst && meter_log && b.axi_arvalid === 1'b1 && b.axi_arready === 1'b1) begin
      read.address = b.axi_araddr;
      read.lines   = int'(b.axi_arlen) + 1;
      read.cycle   = cycle;
      b_host_reads.push_back(read);
    end
  end

  // Slots of A's send ring of qpn that A's host reads fetched more than once
  function automatic int unsigned refetched_slots(int unsigned qpn);
    longint unsigned base;
    longint unsigned size;
    longint unsigned line;
    int unsigned     count[int unsigned];
    int unsigned     again;
    base = a.rings[qpn].sq_base;
    size = longint'(SEND_WQE_BYTES) << a.rings[qpn].sq_log;
    foreach (a_host_reads[i]) begin
      for (int unsigned l = 0; l < a_host_reads[i].lines; l++) begin
        line = a_host_reads[i].address + 128 * l;
        if (line >= base && line < base + size) begin
          count[int'((line - base) / SEND_WQE_BYTES)]++;
        end
      end
    end
    again = 0;
    foreach (count[slot]) begin
      if (count[slot] > 1) begin
        again++;
      end
    end
    return again;
  endfunction

  // Restarts the byte counts; the logs are cleared by the caller.
  function automatic void meter_begin();
    a_tx_bytes  = 0;
    a_bytes_by_dqpn.delete();
    meter_start = cycle;
  endfunction

  function automatic longint unsigned meter_cycles();
    return cycle - meter_start;
  endfunction

  // ==========================================================================
  // Response waits on either engine
  // ==========================================================================
  // With place_meter set, every READ response that reaches an engine is timed
  // from the first cycle its first beat is offered at the receive port to
  // the host write that places the last of its payload bytes. The test names
  // each READ it posts with note_read, in post order, and the READ requests
  // seen on the transmit port give each response PSN its place in the
  // message. A byte written by a host write is charged to the oldest
  // response still waiting for it, since one buffer may take many READs.
  // The cycle at which the bytes of a response's first page are all written
  // is kept in place_first_page by response id.
  typedef struct {
    bit [23:0]       first_psn;
    int unsigned     count;
    int unsigned     slot;
    longint unsigned offset;
  } dn_read_segment_t;

  typedef struct {
    int unsigned     side;
    int unsigned     qpn;
    longint unsigned arrival;
    longint unsigned remaining;
    longint unsigned first_page;
  } dn_place_wait_t;

  typedef struct {
    int unsigned id;
    bit [127:0]  mask;
    bit          first_page;
  } dn_line_wait_t;

  bit               place_meter = 1'b0;
  dn_send_wqe_t     read_wqes[2][int unsigned][$];
  int unsigned      read_cursor[2][int unsigned];
  int unsigned      read_local[2][int unsigned];
  dn_read_segment_t read_segments[2][int unsigned][$];
  bit               responses_seen[longint unsigned];
  dn_place_wait_t   place_waiting[int unsigned];
  longint unsigned  place_first_page[int unsigned];
  dn_line_wait_t    line_waiting[2][longint unsigned][$];
  int unsigned      place_next_id   = 0;
  longint unsigned  place_waits[2][$];
  longint unsigned  placed_bytes[2][int unsigned];
  longint unsigned  place_repeats   = 0;
  longint unsigned  place_unmatched = 0;

  // Each SEND or WRITE is also timed from the first ACK or NAK that covers
  // its last PSN to the host write of its CQE.
  typedef struct {
    int unsigned index;
    bit [23:0]   last_psn;
  } dn_ack_wait_t;

  int unsigned      message_count[2][int unsigned];
  bit [23:0]        message_high[2][int unsigned];
  dn_ack_wait_t     unacked[2][int unsigned][$];
  longint unsigned  acked_at[2][longint unsigned];
  longint unsigned  ack_waits[2][$];
  int unsigned      peer_local[2][int unsigned];

  bit               tx_in_frame[2];
  bit               rx_in_frame[2];
  bit               rx_offered[2];
  longint unsigned  host_lines[2][$];
  bit [127:0]       host_strobes[2][$];
  bit [1023:0]      host_data[2][$];

  // A READ that side's qpn posts, named in post order.
  function automatic void note_read(int side, int unsigned qpn, dn_send_wqe_t wqe);
    dn_model_qp qp;
    qp = side ? b.model.qps[qpn] : a.model.qps[qpn];
    read_wqes[side][qpn].push_back(wqe);
    read_local[side][int'(qp.cfg.dqpn)] = qpn;
    if (!read_cursor[side].exists(qpn)) begin
      read_cursor[side][qpn] = 0;
    end
    if (!placed_bytes[side].exists(qpn)) begin
      placed_bytes[side][qpn] = 0;
    end
  endfunction

  function automatic longint unsigned wqe_length(dn_send_wqe_t wqe);
    longint unsigned length;
    length = 0;
    for (int unsigned n = 0; n < wqe.num_sge && n < MAX_SGE; n++) begin
      length += wqe_sge(wqe, n).length;
    end
    return length;
  endfunction

  function automatic int unsigned mtu_of(int side, int unsigned qpn);
    dn_model_qp qp;
    qp = side ? b.model.qps[qpn] : a.model.qps[qpn];
    return pmtu_bytes(qp.cfg.pmtu);
  endfunction

  // A READ request leaving side. A PSN inside an earlier request of the QP
  // resends that READ from its middle, and any other starts the next READ.
  function automatic void note_read_request(int side, bit [23:0] dqpn, bit [23:0] psn,
                                            bit [63:0] va, bit [31:0] length);
    int unsigned      qpn;
    int unsigned      mtu;
    dn_read_segment_t segment;
    dn_send_wqe_t     wqe;
    int               distance;
    if (!read_local[side].exists(int'(dqpn))) begin
      return;
    end
    qpn          = read_local[side][int'(dqpn)];
    mtu          = mtu_of(side, qpn);
    segment.slot = read_cursor[side][qpn];
    if (read_segments[side].exists(qpn)) begin
      for (int i = read_segments[side][qpn].size() - 1; i >= 0; i--) begin
        distance = psn_diff(psn, read_segments[side][qpn][i].first_psn);
        if (distance >= 0 && distance < int'(read_segments[side][qpn][i].count)) begin
          segment.slot = read_segments[side][qpn][i].slot;
          break;
        end
      end
    end
    if (segment.slot >= read_wqes[side][qpn].size()) begin
      place_unmatched++;
      return;
    end
    wqe = read_wqes[side][qpn][segment.slot];
    if (va < wqe.raddr || va > wqe.raddr + wqe_length(wqe)) begin
      place_unmatched++;
      return;
    end
    if (segment.slot == read_cursor[side][qpn]) begin
      read_cursor[side][qpn]++;
    end
    segment.first_psn = psn;
    segment.count     = packet_count(length, mtu);
    segment.offset    = va - wqe.raddr;
    read_segments[side][qpn].push_back(segment);
  endfunction

  // A READ response offered to side, whose payload bytes wait on the host
  // lines they land in
  function automatic void note_read_response(int side, bit [23:0] qpn_bits, bit [23:0] psn);
    int unsigned      qpn;
    longint unsigned  key;
    dn_read_segment_t segment;
    dn_send_wqe_t     wqe;
    dn_sge_t          sges[$];
    dn_chunk_t        chunks[$];
    dn_model_engine   model;
    string            why;
    bit               found;
    bit               first_chunk;
    int               distance;
    int unsigned      mtu;
    int unsigned      id;
    longint unsigned  start;
    longint unsigned  length;
    longint unsigned  sge_start;
    longint unsigned  skip;
    longint unsigned  take;
    longint unsigned  address;
    longint unsigned  line;
    int unsigned      first;
    int unsigned      count;
    dn_line_wait_t    entry;

    qpn = int'(qpn_bits);
    key = (longint'(side) << 48) | (longint'(qpn) << 24) | longint'(psn);
    if (responses_seen.exists(key)) begin
      place_repeats++;
      return;
    end
    responses_seen[key] = 1'b1;
    found = 1'b0;
    if (read_segments[side].exists(qpn)) begin
      for (int i = read_segments[side][qpn].size() - 1; i >= 0; i--) begin
        distance = psn_diff(psn, read_segments[side][qpn][i].first_psn);
        if (distance >= 0 && distance < int'(read_segments[side][qpn][i].count)) begin
          segment = read_segments[side][qpn][i];
          found   = 1'b1;
          break;
        end
      end
    end
    if (!found) begin
      place_unmatched++;
      return;
    end
    model  = side ? b.model : a.model;
    wqe    = read_wqes[side][qpn][segment.slot];
    mtu    = mtu_of(side, qpn);
    start  = segment.offset + longint'(distance) * mtu;
    length = wqe_length(wqe) - start;
    if (length > mtu) begin
      length = mtu;
    end
    if (length == 0) begin
      return;
    end

    id = place_next_id++;
    place_waiting[id] = '{side: side, qpn: qpn, arrival: cycle, remaining: length,
                          first_page: 0};

    // SGE pieces of the payload, then their host lines
    model.send_sges(wqe, sges);
    sge_start   = 0;
    first_chunk = 1'b1;
    foreach (sges[n]) begin
      if (start + length > sge_start && start < sge_start + sges[n].length) begin
        skip = (start > sge_start) ? start - sge_start : 0;
        take = sges[n].length - skip;
        if (sge_start + skip + take > start + length) begin
          take = start + length - sge_start - skip;
        end
        if (!model.translate(sges[n].lkey, sges[n].addr + skip, take, 0, 1'b0,
                             model.qps[qpn].cfg.pd, chunks, why)) begin
          fail($sformatf("READ response of QP %0d PSN %06x: %s", qpn, psn, why));
          continue;
        end
        foreach (chunks[c]) begin
          if (first_chunk) begin
            place_waiting[id].first_page = chunks[c].length;
          end
          address = chunks[c].addr;
          while (address < chunks[c].addr + chunks[c].length) begin
            line  = address & ~64'd127;
            first = int'(address - line);
            count = 128 - first;
            if (address + count > chunks[c].addr + chunks[c].length) begin
              count = int'(chunks[c].addr + chunks[c].length - address);
            end
            entry.id         = id;
            entry.mask       = ({128{1'b1}} >> (128 - count)) << first;
            entry.first_page = first_chunk;
            line_waiting[side][line].push_back(entry);
            address += count;
          end
          first_chunk = 1'b0;
        end
      end
      sge_start += sges[n].length;
    end
  endfunction

  // One host write beat on side, charged to the oldest waiters first.
  function automatic void place_beat(int side, longint unsigned line, bit [127:0] strobe);
    dn_line_wait_t waits[$];
    dn_line_wait_t kept[$];
    dn_line_wait_t entry;
    bit [127:0]    left;
    bit [127:0]    hit;
    int unsigned   id;
    if (!line_waiting[side].exists(line)) begin
      return;
    end
    waits = line_waiting[side][line];
    left  = strobe;
    foreach (waits[i]) begin
      entry = waits[i];
      hit   = entry.mask & left;
      if (hit != 0) begin
        id          = entry.id;
        left       &= ~hit;
        entry.mask &= ~hit;
        place_waiting[id].remaining -= $countones(hit);
        placed_bytes[side][place_waiting[id].qpn] += $countones(hit);
        if (entry.first_page) begin
          place_waiting[id].first_page -= $countones(hit);
          if (place_waiting[id].first_page == 0) begin
            place_first_page[id] = cycle;
          end
        end
        if (place_waiting[id].remaining == 0) begin
          place_waits[side].push_back(cycle - place_waiting[id].arrival);
          place_waiting.delete(id);
        end
      end
      if (entry.mask != 0) begin
        kept.push_back(entry);
      end
    end
    if (kept.size() == 0) begin
      line_waiting[side].delete(line);
    end else begin
      line_waiting[side][line] = kept;
    end
  endfunction

  // Local QP of side whose peer is dqpn, or -1
  function automatic int local_of(int side, bit [23:0] dqpn);
    dn_model_engine model;
    if (peer_local[side].exists(int'(dqpn))) begin
      return int'(peer_local[side][int'(dqpn)]);
    end
    model = side ? b.model : a.model;
    foreach (model.qps[q]) begin
      if (model.qps[q].cfg.dqpn == dqpn) begin
        peer_local[side][int'(dqpn)] = q;
        return int'(q);
      end
    end
    return -1;
  endfunction

  // The last packet of a new message leaving side takes the QP's next WQE
  // index. READs and atomics complete on their responses, not on an ACK.
  function automatic void note_message_end(int side, bit [7:0] opcode, bit [23:0] dqpn,
                                           bit [23:0] psn, bit [31:0] length);
    int           qpn;
    bit [23:0]    last;
    dn_ack_wait_t entry;
    qpn = local_of(side, dqpn);
    if (qpn < 0) begin
      return;
    end
    last = psn;
    if (opcode == OP_READ_REQUEST) begin
      last = psn + 24'(packet_count(length, mtu_of(side, qpn)) - 1);
    end
    if (message_count[side].exists(qpn) && psn_diff(psn, message_high[side][qpn]) <= 0) begin
      return;
    end
    if (!message_count[side].exists(qpn)) begin
      message_count[side][qpn] = 0;
    end
    message_high[side][qpn] = last;
    if (!(opcode inside {OP_READ_REQUEST, OP_COMPARE_SWAP, OP_FETCH_ADD})) begin
      entry.index    = message_count[side][qpn] % 65536;
      entry.last_psn = last;
      unacked[side][qpn].push_back(entry);
    end
    message_count[side][qpn]++;
  endfunction

  // An ACK covers its PSN, a NAK the PSNs before it.
  function automatic void note_ack(int side, bit [23:0] qpn_bits, bit [23:0] psn,
                                   bit [7:0] syndrome);
    int unsigned qpn;
    bit [23:0]   covered;
    qpn     = int'(qpn_bits);
    covered = (syndrome[7:5] == 3'b000) ? psn : psn - 24'd1;
    if (!unacked[side].exists(qpn)) begin
      return;
    end
    while (unacked[side][qpn].size() > 0 &&
           psn_diff(unacked[side][qpn][0].last_psn, covered) <= 0) begin
      acked_at[side][(longint'(qpn) << 16) | longint'(unacked[side][qpn][0].index)] = cycle;
      void'(unacked[side][qpn].pop_front());
    end
  endfunction

  // Send CQEs in a host write beat of side
  function automatic void note_cqe_beat(int side, longint unsigned line, bit [127:0] strobe,
                                        bit [1023:0] data);
    bit [511:0]      cqe;
    longint unsigned address;
    longint unsigned key;
    bit              in_ring;
    for (int half = 0; half < 2; half++) begin
      if (strobe[64*half+:64] != {64{1'b1}}) begin
        continue;
      end
      address = line + 64 * half;
      in_ring = 1'b0;
      if (side) begin
        foreach (b.cqs[c]) begin
          in_ring |= address >= b.cqs[c].base &&
                     address < b.cqs[c].base + (64'(CQE_BYTES) << b.cqs[c].log_entries);
        end
      end else begin
        foreach (a.cqs[c]) begin
          in_ring |= address >= a.cqs[c].base &&
                     address < a.cqs[c].base + (64'(CQE_BYTES) << a.cqs[c].log_entries);
        end
      end
      cqe = data[512*half+:512];
      if (!in_ring || !cqe[64]) begin
        continue;
      end
      key = (longint'(cqe[23:0]) << 16) | longint'(cqe[63:48]);
      if (acked_at[side].exists(key)) begin
        ack_waits[side].push_back(cycle - acked_at[side][key]);
        acked_at[side].delete(key);
      end
    end
  endfunction

  function automatic int unsigned bth_offset(bit [1023:0] data);
    return ({data[12*8+:8], data[13*8+:8]} == ETHERTYPE_IPV6) ? 14 + IPV6_BYTES + UDP_BYTES :
                                                               14 + IPV4_BYTES + UDP_BYTES;
  endfunction

  function automatic bit [31:0] field_of(bit [1023:0] data, int unsigned offset,
                                         int unsigned bytes);
    bit [31:0] value;
    value = 0;
    for (int unsigned i = 0; i < bytes; i++) begin
      value = (value << 8) | 32'(data[8*(offset+i)+:8]);
    end
    return value;
  endfunction

  // Frame starts and host write beats of one side
  task automatic place_sample(int side, logic tx_valid, logic tx_ready, logic [1023:0] tx_data,
                              logic tx_last, logic rx_valid, logic rx_ready,
                              logic [1023:0] rx_data, logic rx_last, logic aw_valid,
                              logic aw_ready, logic [63:0] aw_addr, logic [7:0] aw_len,
                              logic w_valid, logic w_ready, logic [127:0] w_strobe,
                              logic [1023:0] w_data);
    int unsigned     bth;
    bit [7:0]        opcode;
    longint unsigned line;
    bit [127:0]      strobe;
    if (tx_valid === 1'b1 && tx_ready === 1'b1) begin
      if (!tx_in_frame[side]) begin
        bth    = bth_offset(tx_data);
        opcode = tx_data[8*bth+:8];
        if (opcode == OP_READ_REQUEST) begin
          note_read_request(side, 24'(field_of(tx_data, bth + 5, 3)),
                            24'(field_of(tx_data, bth + 9, 3)),
                            {field_of(tx_data, bth + 12, 4), field_of(tx_data, bth + 16, 4)},
                            field_of(tx_data, bth + 24, 4));
        end
        if (opcode inside {OP_SEND_LAST, OP_SEND_LAST_IMM, OP_SEND_ONLY, OP_SEND_ONLY_IMM,
                           OP_WRITE_LAST, OP_WRITE_LAST_IMM, OP_WRITE_ONLY, OP_WRITE_ONLY_IMM,
                           OP_READ_REQUEST, OP_COMPARE_SWAP, OP_FETCH_ADD}) begin
          note_message_end(side, opcode, 24'(field_of(tx_data, bth + 5, 3)),
                           24'(field_of(tx_data, bth + 9, 3)), field_of(tx_data, bth + 24, 4));
        end
      end
      tx_in_frame[side] = !(tx_last === 1'b1);
    end
    if (rx_valid === 1'b1) begin
      if (!rx_in_frame[side] && !rx_offered[side]) begin
        rx_offered[side] = 1'b1;
        bth    = bth_offset(rx_data);
        opcode = rx_data[8*bth+:8];
        if (opcode inside {OP_READ_RESPONSE_FIRST, OP_READ_RESPONSE_MIDDLE,
                           OP_READ_RESPONSE_LAST, OP_READ_RESPONSE_ONLY}) begin
          note_read_response(side, 24'(field_of(rx_data, bth + 5, 3)),
                             24'(field_of(rx_data, bth + 9, 3)));
        end
        if (opcode == OP_ACKNOWLEDGE) begin
          note_ack(side, 24'(field_of(rx_data, bth + 5, 3)), 24'(field_of(rx_data, bth + 9, 3)),
                   8'(field_of(rx_data, bth + 12, 1)));
        end
      end
      if (rx_ready === 1'b1) begin
        rx_in_frame[side] = !(rx_last === 1'b1);
        rx_offered[side]  = 1'b0;
      end
    end
    if (aw_valid === 1'b1 && aw_ready === 1'b1) begin
      for (int unsigned beat = 0; beat <= aw_len; beat++) begin
        host_lines[side].push_back((aw_addr & ~64'd127) + 128 * beat);
      end
    end
    if (w_valid === 1'b1 && w_ready === 1'b1) begin
      host_strobes[side].push_back(w_strobe);
      host_data[side].push_back(w_data);
    end
    while (host_lines[side].size() > 0 && host_strobes[side].size() > 0) begin
      line   = host_lines[side].pop_front();
      strobe = host_strobes[side].pop_front();
      place_beat(side, line, strobe);
      note_cqe_beat(side, line, strobe, host_data[side].pop_front());
    end
  endtask

  always @(posedge clk) begin
    if (place_meter && !rst) begin
      place_sample(0, a_tx_tvalid, a_tx_tready, a_tx_tdata, a_tx_tlast, a_rx_tvalid, a_rx_tready,
                   a_rx_tdata, a_rx_tlast, a.axi_awvalid, a.axi_awready, a.axi_awaddr,
                   a.axi_awlen, a.axi_wvalid, a.axi_wready, a.axi_wstrb, a.axi_wdata);
      place_sample(1, b_tx_tvalid, b_tx_tready, b_tx_tdata, b_tx_tlast, b_rx_tvalid, b_rx_tready,
                   b_rx_tdata, b_rx_tlast, b.axi_awvalid, b.axi_awready, b.axi_awaddr,
                   b.axi_awlen, b.axi_wvalid, b.axi_wready, b.axi_wstrb, b.axi_wdata);
    end
  end

  // Nearest-rank percentile of a sample set
  function automatic longint unsigned percentile_of(longint unsigned samples[$], int unsigned pct);
    longint unsigned sorted[$];
    int unsigned     rank;
    if (samples.size() == 0) begin
      return 0;
    end
    sorted = samples;
    sorted.sort();
    rank = (sorted.size() * pct + 99) / 100;
    if (rank == 0) begin
      rank = 1;
    end
    return sorted[rank - 1];
  endfunction

  // Waits of each engine and of both, and responses still unplaced
  function automatic void place_report();
    longint unsigned both[$];
    for (int side = 0; side < 2; side++) begin
      $display("%s: %s placed %0d READ responses, wait max %0d p99 %0d median %0d cycles",
               test_name, side ? "B" : "A", place_waits[side].size(),
               percentile_of(place_waits[side], 100), percentile_of(place_waits[side], 99),
               percentile_of(place_waits[side], 50));
      both = {both, place_waits[side]};
    end
    $display("%s: both engines, %0d READ responses, wait max %0d p99 %0d cycles", test_name,
             both.size(), percentile_of(both, 100), percentile_of(both, 99));
    $display("%s: %0d READ responses arrived again, %0d frames matched no READ, %0d responses wait",
             test_name, place_repeats, place_unmatched, place_waiting.size());
    both = {};
    for (int side = 0; side < 2; side++) begin
      $display("%s: %s wrote %0d send CQEs after their ACKs, wait max %0d p99 %0d median %0d cycles",
               test_name, side ? "B" : "A", ack_waits[side].size(),
               percentile_of(ack_waits[side], 100), percentile_of(ack_waits[side], 99),
               percentile_of(ack_waits[side], 50));
      both = {both, ack_waits[side]};
    end
    $display("%s: both engines, %0d ACKs to send CQEs, wait max %0d p99 %0d cycles", test_name,
             both.size(), percentile_of(both, 100), percentile_of(both, 99));
  endfunction

  // ==========================================================================
  // Seeds
  // ==========================================================================
  dn_rand          random    = new(SEED + 5);
  longint unsigned seed_used = SEED;

  // Draws the run's seed from the simulator's seed and reseeds every model.
  function automatic void seed_from_simulator();
    longint unsigned seed;
    seed      = {32'($urandom), 32'($urandom)};
    seed_used = seed;
    random.reseed(seed);
    a.reseed(seed + 100);
    b.reseed(seed + 200);
    link.a_to_b.reseed(seed + 300);
    link.b_to_a.reseed(seed + 400);
    link.a_to_b.sink.reseed(seed + 500);
    link.b_to_a.sink.reseed(seed + 600);
    link.a_to_b.source.reseed(seed + 700);
    link.b_to_a.source.reseed(seed + 800);
    $display("%s: seed %0d", test_name, seed);
  endfunction

  // ==========================================================================
  // Work on either side
  // ==========================================================================
  function automatic dn_model_region region_on(int side, longint unsigned length,
                                               longint unsigned offset, bit page_2m);
    return side ? b.create_region(length, offset, page_2m) : a.create_region(length, offset,
                                                                             page_2m);
  endfunction

  function automatic void fill_region(int side, dn_model_region region);
    dn_bytes_t data;
    data = side ? b.random_bytes(region.length) : a.random_bytes(region.length);
    if (side) begin
      b.write_virtual(region.key(), region.base_va, data);
    end else begin
      a.write_virtual(region.key(), region.base_va, data);
    end
  endfunction

  function automatic void post_send_on(int side, int unsigned qpn, dn_send_wqe_t wqe);
    if (side) begin
      b.post_send(qpn, wqe);
    end else begin
      a.post_send(qpn, wqe);
    end
  endfunction

  function automatic void post_recv_on(int side, int unsigned qpn, dn_recv_wqe_t wqe);
    if (side) begin
      b.post_recv(qpn, wqe);
    end else begin
      a.post_recv(qpn, wqe);
    end
  endfunction

  task automatic ring_sq_on(int side, int unsigned qpn);
    if (side) begin
      b.ring_sq(qpn);
    end else begin
      a.ring_sq(qpn);
    end
  endtask

  task automatic ring_rq_on(int side, int unsigned qpn);
    if (side) begin
      b.ring_rq(qpn);
    end else begin
      a.ring_rq(qpn);
    end
  endtask

  function automatic dn_sge_t sge_of(dn_model_region region, longint unsigned offset,
                                     longint unsigned length);
    dn_sge_t sge;
    sge.addr   = region.base_va + offset;
    sge.length = 32'(length);
    sge.lkey   = region.key();
    return sge;
  endfunction

  // A signaled FETCH_ADD whose original value lands in 8-byte slot of result
  function automatic dn_send_wqe_t fetch_add_wqe(dn_model_region result, int unsigned slot,
                                                 bit [63:0] raddr, bit [31:0] rkey,
                                                 bit [63:0] add);
    dn_send_wqe_t wqe;
    wqe          = '{default: 0};
    wqe.op       = WOP_FETCH_ADD;
    wqe.flags    = 8'h01;
    wqe.num_sge  = 1;
    wqe.raddr    = raddr;
    wqe.rkey     = rkey;
    wqe.swap_add = add;
    wqe.sge0     = sge_of(result, 8 * slot, 8);
    return wqe;
  endfunction

  // One WQE from side's qpn to the peer's peer_qpn with fresh buffers on both
  // sides, and the receive WQE it needs posted and rung on the peer. The
  // send doorbell is left to the caller. offset places the buffers that many
  // bytes into their first page, so a value just below the page size makes
  // them cross a page.
  task automatic post_transfer(int side, int unsigned qpn, int unsigned peer_qpn, bit [7:0] op,
                               longint unsigned length, int unsigned sges,
                               longint unsigned offset = 0, bit page_2m = 1'b0,
                               bit signaled = 1'b1, bit solicited = 1'b0);
    dn_send_wqe_t    wqe;
    dn_recv_wqe_t    rwqe;
    dn_model_region  local_region;
    dn_model_region  remote_region;
    longint unsigned pieces[4];
    bit              atomic;

    atomic = op inside {WOP_CMP_SWAP, WOP_FETCH_ADD};
    if (atomic) begin
      length = 8;
      sges   = 1;
    end
    if (length == 0) begin
      sges = 0;
    end
    local_region  = region_on(side, length + 64, offset, page_2m);
    remote_region = region_on(1 - side, length + 64, atomic ? 0 : offset, page_2m);
    fill_region(side, local_region);
    fill_region(1 - side, remote_region);

    pieces = '{0, 0, 0, 0};
    for (int unsigned n = 0; n < sges; n++) begin
      pieces[n] = (n == sges - 1) ? length - (pieces[0] + pieces[1] + pieces[2])
                                  : random.range(0, int'(length / sges));
    end
    wqe          = '{default: 0};
    wqe.op       = op;
    wqe.flags    = {5'h0, solicited, 1'b0, signaled};
    wqe.num_sge  = 8'(sges);
    wqe.imm      = 32'(random.next64());
    wqe.sge0     = sge_of(local_region, 0, pieces[0]);
    wqe.sge1     = sge_of(local_region, pieces[0], pieces[1]);
    wqe.sge2     = sge_of(local_region, pieces[0] + pieces[1], pieces[2]);
    wqe.sge3     = sge_of(local_region, pieces[0] + pieces[1] + pieces[2], pieces[3]);
    wqe.raddr    = remote_region.base_va + (atomic ? 8 : 0);
    wqe.rkey     = remote_region.key();
    wqe.swap_add = atomic ? random.next64() : 64'h0;
    if (op == WOP_CMP_SWAP && random.percent(50)) begin
      wqe.compare = side ? a.model.mem.read64(a.model.regions[int'(wqe.rkey[31:8])].pages[0] + 8)
                         : b.model.mem.read64(b.model.regions[int'(wqe.rkey[31:8])].pages[0] + 8);
    end
    for (int unsigned n = sges; n < 4; n++) begin
      case (n)
        0: wqe.sge0 = '0;
        1: wqe.sge1 = '0;
        2: wqe.sge2 = '0;
        default: wqe.sge3 = '0;
      endcase
    end

    if (op inside {WOP_SEND, WOP_SEND_IMM, WOP_WRITE_IMM}) begin
      rwqe      = '{default: 0};
      rwqe.sge0 = sge_of(remote_region, 0, length / 2 + 1);
      rwqe.sge1 = sge_of(remote_region, length / 2 + 1, length - length / 2 + 63);
      post_recv_on(1 - side, peer_qpn, rwqe);
      ring_rq_on(1 - side, peer_qpn);
    end
    post_send_on(side, qpn, wqe);
  endtask

  // A random SEND, WRITE or READ, sometimes an atomic, at random lengths,
  // SGE counts and page crossings.
  task automatic post_random(int side, int unsigned qpn, int unsigned peer_qpn,
                             bit atomics = 1'b0, longint unsigned longest = 9000);
    bit [7:0]        op;
    int unsigned     kind;
    longint unsigned length;
    longint unsigned offset;
    bit              page_2m;
    kind    = random.below(100);
    length  = random.percent(8) ? 0 : random.range(1, int'(longest));
    page_2m = random.percent(15);
    offset  = 0;
    if (random.percent(40)) begin
      offset = (page_2m ? PAGE_2M : PAGE_4K) - random.range(1, 200);
    end
    if (atomics && kind < 8) begin
      op = random.percent(50) ? WOP_FETCH_ADD : WOP_CMP_SWAP;
    end else if (kind < 35) begin
      op = random.percent(50) ? WOP_SEND : WOP_SEND_IMM;
    end else if (kind < 70) begin
      op = random.percent(50) ? WOP_WRITE : WOP_WRITE_IMM;
    end else begin
      op = WOP_READ;
    end
    post_transfer(side, qpn, peer_qpn, op, length, random.range(1, 4), offset, page_2m,
                  random.percent(85), random.percent(20));
  endtask

  // ==========================================================================
  // Test steps
  // ==========================================================================
  task automatic reset_for(int unsigned cycles);
    @(posedge clk);
    rst <= 1'b1;
    repeat (cycles) @(posedge clk);
    rst <= 1'b0;
  endtask

  // Resets one engine, its host and its end of the link while the other
  // runs on. Its model starts afresh, and frames still on the way to it are
  // dropped there as stale. The caller brings the engine up again.
  task automatic reset_side(int side, int unsigned cycles);
    @(posedge clk);
    if (side) begin
      reset_b                          <= 1'b1;
      link.b_to_a.sink.sender_reset    = 1'b1;
    end else begin
      reset_a                          <= 1'b1;
      link.a_to_b.sink.sender_reset    = 1'b1;
    end
    @(posedge clk);
    take_link_frames();
    if (side) begin
      b.forget_objects();
      b.model.drop_unknown = 1'b1;
      b.model.now          = cycle;
      board.replace_engine(1, b.model);
    end else begin
      a.forget_objects();
      a.model.drop_unknown = 1'b1;
      a.model.now          = cycle;
      board.replace_engine(0, a.model);
    end
    repeat (cycles) @(posedge clk);
    if (side) begin
      reset_b                       <= 1'b0;
      link.b_to_a.sink.sender_reset = 1'b0;
    end else begin
      reset_a                       <= 1'b0;
      link.a_to_b.sink.sender_reset = 1'b0;
    end
  endtask

  // Reset with the models started afresh, so work in flight is forgotten.
  task automatic reset_all(int unsigned cycles);
    reset_for(cycles);
    forget_all();
  endtask

  // A reset does not recall frames already on the link (specification,
  // section 3). Those sent before it are checked against the old models, and
  // the fresh engines receive them for QPs that no longer exist.
  function automatic void forget_all();
    link.a_to_b.take_sent();
    link.b_to_a.take_sent();
    take_link_frames();
    a.forget_objects();
    b.forget_objects();
    new_board();
    mark_counters();
  endfunction

  function automatic void open_captures(string prefix);
    link.a_to_b.sink.open_pcap({prefix, "_a.pcap"});
    link.b_to_a.sink.open_pcap({prefix, "_b.pcap"});
  endfunction

  // Both engines initialized, configured and enabled.
  task automatic bring_up();
    b.model.cfg.mac  = 48'h02_00_00_00_00_02;
    b.model.cfg.ipv4 = 32'h0a00_0002;
    b.model.cfg.ipv6 = 128'hfd00_0000_0000_0000_0000_0000_0000_0002;
    new_board();
    fork
      a.wait_init();
      b.wait_init();
    join
    link.wait_idle();
    fork
      a.configure();
      b.configure();
    join
  endtask

  // A connected pair: QP qpn_a on A and qpn_b on B, with their CQs.
  task automatic connect(int unsigned qpn_a, int unsigned qpn_b, dn_qp_config cfg_a,
                         dn_qp_config cfg_b, bit [2:0] final_state = QPS_RTS);
    cfg_a.dqpn = qpn_b;
    cfg_b.dqpn = qpn_a;
    cfg_a.dmac = b.model.cfg.mac;
    cfg_b.dmac = a.model.cfg.mac;
    cfg_a.dip  = cfg_a.ipv6() ? b.model.cfg.ipv6 : {b.model.cfg.ipv4, 96'h0};
    cfg_b.dip  = cfg_b.ipv6() ? a.model.cfg.ipv6 : {a.model.cfg.ipv4, 96'h0};
    fork
      a.create_qp(qpn_a, cfg_a, final_state);
      b.create_qp(qpn_b, cfg_b, final_state);
    join
  endtask

  // A connected pair whose two QPs stop in states of their own, for tests
  // that change the states with QP_MODIFY.
  task automatic connect_states(int unsigned qpn_a, int unsigned qpn_b, dn_qp_config cfg_a,
                                dn_qp_config cfg_b, bit [2:0] state_a, bit [2:0] state_b);
    cfg_a.dqpn = qpn_b;
    cfg_b.dqpn = qpn_a;
    cfg_a.dmac = b.model.cfg.mac;
    cfg_b.dmac = a.model.cfg.mac;
    cfg_a.dip  = cfg_a.ipv6() ? b.model.cfg.ipv6 : {b.model.cfg.ipv4, 96'h0};
    cfg_b.dip  = cfg_b.ipv6() ? a.model.cfg.ipv6 : {a.model.cfg.ipv4, 96'h0};
    fork
      a.create_qp(qpn_a, cfg_a, state_a);
      b.create_qp(qpn_b, cfg_b, state_b);
    join
  endtask

  function automatic dn_qp_config pair_config(bit [2:0] pmtu, bit ipv6, bit [23:0] sq_psn,
                                              bit [23:0] epsn, int unsigned cqn);
    dn_qp_config cfg;
    cfg           = new();
    cfg.pmtu      = pmtu;
    cfg.flags     = 8'h0e | (ipv6 ? 8'h01 : 8'h00);
    cfg.sq_psn    = sq_psn;
    cfg.epsn      = epsn;
    cfg.scqn      = 10'(cqn);
    cfg.rcqn      = 10'(cqn);
    cfg.sq_log    = 8;
    cfg.rq_log    = 8;
    cfg.tclass    = 8'h68;
    cfg.hop_limit = 8'd63;
    cfg.udp_sport = 16'hc000 | 16'(sq_psn[11:0]);
    return cfg;
  endfunction

  // CQs whose CQEs the test takes and checks itself, by side
  bit own_cqs[2][int unsigned];

  // Takes every new CQE of both engines and checks it against the model.
  task automatic drain_cqs();
    dn_bytes_t   data;
    int unsigned keys[$];
    foreach (a.cqs[c]) if (!own_cqs[0].exists(c)) keys.push_back(c);
    foreach (keys[i]) begin
      while (a.take_cqe(keys[i], data)) begin
        board.check_cqe(0, keys[i], data);
      end
      a.return_cqes(keys[i]);
    end
    keys = {};
    foreach (b.cqs[c]) if (!own_cqs[1].exists(c)) keys.push_back(c);
    foreach (keys[i]) begin
      while (b.take_cqe(keys[i], data)) begin
        board.check_cqe(1, keys[i], data);
      end
      b.return_cqes(keys[i]);
    end
  endtask

  // Polls until the models have nothing outstanding, or fails at the limit.
  task automatic wait_quiet(longint unsigned limit_cycles);
    longint unsigned start;
    start = cycle;
    while (!board.idle()) begin
      repeat (64) @(posedge clk);
      drain_cqs();
      if (cycle - start > limit_cycles) begin
        $error("%s: not quiet after %0d cycles: %s", test_name, limit_cycles,
               board.busy_reason());
        return;
      end
    end
    // Anything sent after the models went idle is an extra frame or CQE.
    repeat (2000) @(posedge clk);
    drain_cqs();
  endtask

  // ==========================================================================
  // Backlogged QPs on A
  // ==========================================================================
  bit          backlog_run   = 1'b0;
  bit          backlog_watch = 1'b0;
  int unsigned backlog_empty[int unsigned];

  function automatic int unsigned unsent_wqes(int unsigned qpn);
    dn_model_qp qp;
    qp = a.model.qps[qpn];
    return (qp.sq_doorbell + 65536 - qp.sq_built) % 65536;
  endfunction

  // Posts copies of wqes[i] on A's qpns[i] whenever fewer than low of its
  // rung WQEs are unsent, up to high, until backlog_run is cleared. A poll
  // that finds nothing unsent while backlog_watch is set is counted in
  // backlog_empty.
  task automatic keep_backlog(int unsigned qpns[$], dn_send_wqe_t wqes[$], int unsigned low,
                              int unsigned high);
    int unsigned unsent;
    int unsigned added;
    foreach (qpns[i]) begin
      backlog_empty[qpns[i]] = 0;
    end
    while (backlog_run) begin
      foreach (qpns[i]) begin
        unsent = unsent_wqes(qpns[i]);
        if (backlog_watch && unsent == 0) begin
          backlog_empty[qpns[i]]++;
        end
        if (unsent < low) begin
          added = 0;
          while (unsent + added < high && a.sq_free(qpns[i]) > 0) begin
            a.post_send(qpns[i], wqes[i]);
            if (place_meter && wqes[i].op == WOP_READ) begin
              note_read(0, qpns[i], wqes[i]);
            end
            added++;
          end
          if (added > 0) begin
            a.ring_sq(qpns[i]);
          end
        end
      end
      repeat (64) @(posedge clk);
    end
  endtask

  // Starved while watched, or nothing left unsent now
  function automatic bit ran_dry(int unsigned qpn);
    return (backlog_empty.exists(qpn) && backlog_empty[qpn] > 0) || unsent_wqes(qpn) == 0;
  endfunction

  // ==========================================================================
  // Counters
  // ==========================================================================
  localparam int unsigned CNT_TX_FRAMES  = 0;
  localparam int unsigned CNT_RX_FRAMES  = 1;
  localparam int unsigned CNT_RX_QP_DROP = 5;
  localparam int unsigned CNT_PARK_DROP  = 6;
  localparam int unsigned CNT_SEQ_NAK    = 8;
  localparam int unsigned CNT_RNR_NAK    = 9;
  localparam int unsigned CNT_RETRANSMIT = 10;
  localparam int unsigned CNT_CQE        = 13;
  localparam int unsigned CNT_INTERRUPT  = 14;

  // Counters of requests the receiver dropped, with their names
  localparam int unsigned DROP_COUNTERS[1]      = '{CNT_PARK_DROP};
  localparam string       DROP_COUNTER_NAMES[1] = '{"RX_PARK_DROP"};

  longint unsigned a_frames_base = 0;
  longint unsigned b_frames_base = 0;
  longint unsigned a_stale       = 0;
  longint unsigned b_stale       = 0;
  longint unsigned a_events_base = 0;
  longint unsigned b_events_base = 0;
  longint unsigned a_irq_base    = 0;
  longint unsigned b_irq_base    = 0;

  // Frames on the link at a reset reach the fresh engine and are counted
  // there as received and dropped for a QP that does not exist.
  function automatic void mark_counters();
    a_frames_base = link.a_to_b.sink.frame_count;
    b_frames_base = link.b_to_a.sink.frame_count;
    a_stale       = link.b_to_a.in_flight();
    b_stale       = link.a_to_b.in_flight();
    a_events_base = a.event_writes;
    b_events_base = b.event_writes;
    a_irq_base    = a.interrupt_writes;
    b_irq_base    = b.interrupt_writes;
  endfunction

  // frames a test expects dropped for QPs it sent to ERROR, by side
  longint unsigned error_drops[2] = '{0, 0};

  // Frames a test put into a receive port by hand, and frames the link
  // dropped on their way to it, by receiving side
  longint unsigned hand_frames[2] = '{0, 0};
  longint unsigned link_drops[2]  = '{0, 0};

  function automatic longint unsigned stale_frames(int side);
    return side ? b_stale : a_stale;
  endfunction

  // Lossless traffic leaves every error counter at zero; frame and CQE
  // counters match what the link and the scoreboard saw since the last reset.
  // No CQ is armed, so every interrupt message follows an event entry on the
  // event queue's vector (specification, section 5.7).
  task automatic check_counters();
    bit [31:0]       value;
    longint unsigned expected;
    longint unsigned extra;
    longint unsigned least;
    longint unsigned most;
    longint unsigned events;
    longint unsigned interrupts;
    for (int side = 0; side < 2; side++) begin
      events     = side ? b.event_writes - b_events_base : a.event_writes - a_events_base;
      interrupts = side ? b.interrupt_writes - b_irq_base : a.interrupt_writes - a_irq_base;
      if (interrupts != events) begin
        $error("%s: %s wrote %0d event entries and %0d interrupt messages", test_name,
               side ? "B" : "A", events, interrupts);
      end
    end
    for (int side = 0; side < 2; side++) begin
      for (int unsigned n = 0; n < 16; n++) begin
        if (side) begin
          b.read_counter(n, value);
        end else begin
          a.read_counter(n, value);
        end
        case (n)
          CNT_TX_FRAMES:  expected = side ? link.b_to_a.sink.frame_count - b_frames_base
                                          : link.a_to_b.sink.frame_count - a_frames_base;
          CNT_RX_FRAMES:  expected = stale_frames(side) + hand_frames[side] - link_drops[side] +
                                     (side ? link.a_to_b.sink.frame_count - a_frames_base
                                           : link.b_to_a.sink.frame_count - b_frames_base);
          CNT_RX_QP_DROP: expected = stale_frames(side) + error_drops[side];
          CNT_CQE:        expected = board.cqes_checked[side];
          CNT_INTERRUPT:  expected = side ? b.event_writes - b_events_base
                                          : a.event_writes - a_events_base;
          default:        expected = 0;
        endcase
        // Refusals of rule R22 on a lossless link, as the model accepted
        // them. Every refused copy at the expected PSN sends a NAK, repeated
        // PSNs included, so RNR_NAK_SENT equals the NAKs the model accepted.
        // A request dropped behind a refused one is counted too, so
        // RX_PARK_DROP lies between the NAKs and the frames the model saw
        // dropped. Whether a resend after an RNR NAK counts as a rewind the
        // specification leaves open, so RETRANSMIT may read zero or the
        // number of such resends. A NAK at the PSN a paused requester waits
        // to resend rewinds nothing when it arrives within the pause, but the
        // receive port may hold it past the pause's end, and then it may add
        // a rewind whose resend does not show at the port.
        //
        // A request dropped at once shows as the sequence NAK of its QP's
        // next request, which the model accepted, and adds one to
        // RX_PARK_DROP. The requester's resend on that NAK is a rewind.
        if (!board.lossy && n == CNT_RNR_NAK) begin
          expected = board.engines[side].refusals();
        end else if (!board.lossy && n == CNT_SEQ_NAK) begin
          expected = board.engines[side].drops_at_once();
        end else if (!board.lossy && n == CNT_PARK_DROP) begin
          least = board.engines[side].refusals() + board.engines[side].drops_at_once();
          most  = board.engines[side].refusal_frames() + board.engines[side].drop_frames();
          if (value < least || value > most) begin
            $error("%s: %s counter %0d reads %0d, expected %0d to %0d", test_name,
                   side ? "B" : "A", n, value, least, most);
          end
          continue;
        end else if (!board.lossy && n == CNT_RETRANSMIT) begin
          extra = board.engines[side].rnr_naks_ignored() + board.engines[side].rnr_naks_unsure();
          least = board.engines[side].sequence_resends();
          if (value != least && (value < least + board.engines[side].rnr_resends() ||
                                 value > least + board.engines[side].rnr_resends() + extra)) begin
            $error("%s: %s counter %0d reads %0d, expected %0d or %0d to %0d", test_name,
                   side ? "B" : "A", n, value, least, least + board.engines[side].rnr_resends(),
                   least + board.engines[side].rnr_resends() + extra);
          end
          continue;
        end
        if (value != 32'(expected)) begin
          $error("%s: %s counter %0d reads %0d, expected %0d", test_name, side ? "B" : "A", n,
                 value, expected);
        end
      end
    end
  endtask

  // Requests dropped at each engine's receive port, summed over the drop
  // counters and printed one line a counter, then the refusal check of a
  // test that stops with traffic still running.
  task automatic report_drops(output longint unsigned dropped[2]);
    bit [31:0] value;
    for (int side = 0; side < 2; side++) begin
      dropped[side] = 0;
      foreach (DROP_COUNTERS[n]) begin
        if (side) begin
          b.read_counter(DROP_COUNTERS[n], value);
        end else begin
          a.read_counter(DROP_COUNTERS[n], value);
        end
        dropped[side] += value;
        $display("%s: %s dropped %0d requests (%s)", test_name, side ? "B" : "A", value,
                 DROP_COUNTER_NAMES[n]);
      end
    end
    check_refusals(1'b0);
  endtask

  // Requests each receiver refused by rule R22, from its counters, printed
  // as "rx refusals A=n B=m". On a lossless link the RNR NAKs must be the
  // ones the model accepted, and every accepted one must have been counted.
  // Once traffic has ended (settled) the counts must agree exactly; while
  // it runs, refusals the model has not seen yet may already be counted.
  // A side whose QPs' frames are set aside under load refuses requests the
  // model never sees, and a test marks it in refusals_unseen.
  bit refusals_unseen[2] = '{1'b0, 1'b0};

  task automatic check_refusals(bit settled);
    bit [31:0]   drops[2];
    bit [31:0]   naks[2];
    int unsigned accepted;
    int unsigned frames;
    int unsigned at_once;
    a.read_counter(CNT_PARK_DROP, drops[0]);
    b.read_counter(CNT_PARK_DROP, drops[1]);
    a.read_counter(CNT_RNR_NAK, naks[0]);
    b.read_counter(CNT_RNR_NAK, naks[1]);
    $display("%s: rx refusals A=%0d B=%0d", test_name, drops[0], drops[1]);
    $display("%s: RNR NAKs sent A=%0d B=%0d, of rule R22 in the model A=%0d B=%0d", test_name,
             naks[0], naks[1], board.engines[0].refusals(), board.engines[1].refusals());
    if (board.lossy) begin
      // a duplicate whose answer the model gave up, dropped for room at the
      // port or for a full set of duplicate slots in the responder
      for (int side = 0; side < 2; side++) begin
        if (board.duplicates_dropped[side] > drops[side]) begin
          fail($sformatf("%s left %0d duplicates unanswered, but its counter shows %0d requests dropped for room",
                         side ? "B" : "A", board.duplicates_dropped[side], drops[side]));
        end
      end
      return;
    end
    for (int side = 0; side < 2; side++) begin
      if (refusals_unseen[side]) begin
        continue;
      end
      accepted = board.engines[side].refusals();
      frames   = board.engines[side].refusal_frames();
      at_once  = board.engines[side].drops_at_once();
      if (settled ? naks[side] != accepted : naks[side] < accepted) begin
        fail($sformatf("%s sent %0d RNR NAKs by its counter, the model accepted %0d", side ? "B" : "A",
                       naks[side], accepted));
      end
      if (drops[side] < accepted + at_once ||
          (settled && drops[side] > frames + board.engines[side].drop_frames())) begin
        fail($sformatf("%s dropped %0d requests by its counter, the model accepted %0d refusals covering %0d frames and %0d drops at once covering %0d",
                       side ? "B" : "A", drops[side], accepted, frames, at_once,
                       board.engines[side].drop_frames()));
      end
    end
  endtask

  // A failed check of the test itself, so the verdict counts it
  int unsigned failures = 0;

  function automatic void fail(string message);
    failures++;
    $error("%s: %s", test_name, message);
  endfunction

  // Final checks and the verdict line.
  task automatic finish();
    longint unsigned differ;
    drain_cqs();
    if (!board.idle()) begin
      $error("%s: work left at the end: %s", test_name, board.busy_reason());
    end
    if (board.lossy) begin
      board.give_up_answers();
    end
    check_refusals(board.idle());
    differ = a.compare_memory() + b.compare_memory() + a.check_connections() +
             b.check_connections();
    if (differ != 0) begin
      $error("%s: %0d host memory bytes differ from the model", test_name, differ);
    end
    board.report();
    link.report();
    a.mem.report();
    b.mem.report();
    link.a_to_b.sink.close_pcap();
    link.b_to_a.sink.close_pcap();
    if (board.mismatches == 0 && differ == 0 && a.model.errors == 0 &&
        b.model.errors == 0 && board.idle() && failures == 0) begin
      $display("PASS");
    end else begin
      $error("%s: %0d mismatches", test_name, board.mismatches);
    end
    $finish;
  endtask

endmodule
