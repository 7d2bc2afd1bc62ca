// ----------------------------------------------------------------------------
// dn_rnic_chk.sv
// Bound assertions on the top-level ports
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_rnic_chk #(
    // The specification's MAC FIFO figure, in cycles
    parameter int RX_STALL_LIMIT = `DN_RX_STALL_MAX
) (
    input logic                       clk,
    input logic                       rst,
    input logic                       engine_init_done,
    input logic                       fatal,
    input logic                       s_axil_awvalid,
    input logic                       s_axil_awready,
    input logic [`DN_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input logic                       s_axil_wvalid,
    input logic                       s_axil_wready,
    input logic [`DN_AXIL_DATA_W-1:0] s_axil_wdata,
    input logic                       s_axil_bvalid,
    input logic                       s_axil_arready,
    input logic                       s_axil_rvalid,
    input logic                       m_axi_awvalid,
    input logic                       m_axi_awready,
    input logic [    `DN_HADDR_W-1:0] m_axi_awaddr,
    input logic [                7:0] m_axi_awlen,
    input logic [                2:0] m_axi_awsize,
    input logic                       m_axi_wvalid,
    input logic                       m_axi_wready,
    input logic [     `DN_DATA_W-1:0] m_axi_wdata,
    input logic [     `DN_KEEP_W-1:0] m_axi_wstrb,
    input logic                       m_axi_bready,
    input logic                       m_axi_arvalid,
    input logic                       m_axi_arready,
    input logic [  `DN_AXI_ID_W-1:0]  m_axi_arid,
    input logic [    `DN_HADDR_W-1:0] m_axi_araddr,
    input logic [                7:0] m_axi_arlen,
    input logic [                2:0] m_axi_arsize,
    input logic                       m_axi_rvalid,
    input logic                       m_axi_rready,
    input logic [  `DN_AXI_ID_W-1:0]  m_axi_rid,
    input logic [     `DN_DATA_W-1:0] m_axi_rdata,
    input logic                       m_axis_tx_tvalid,
    input logic                       m_axis_tx_tready,
    input logic [     `DN_DATA_W-1:0] m_axis_tx_tdata,
    input logic [     `DN_KEEP_W-1:0] m_axis_tx_tkeep,
    input logic                       m_axis_tx_tlast,
    input logic                       s_axis_rx_tvalid,
    input logic                       s_axis_rx_tready,
    input logic [     `DN_DATA_W-1:0] s_axis_rx_tdata,
    input logic [     `DN_KEEP_W-1:0] s_axis_rx_tkeep,
    input logic                       s_axis_rx_tlast,
    input logic                       s_axis_rx_tuser,
    input logic                       qpc_cmd_done,
    input logic [                7:0] qpc_cmd_status
);

  localparam int BEAT_BYTES = `DN_DATA_W / 8;
  localparam int CQE_BYTES = 64;

  // ==========================================================================
  // Reset and initialization
  // ==========================================================================
  ports_quiet_in_reset :
  assert property (@(posedge clk)
      rst |-> !s_axil_awready && !s_axil_wready && !s_axil_bvalid && !s_axil_arready &&
      !s_axil_rvalid && !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready && !m_axi_arvalid &&
      !m_axi_rready && !m_axis_tx_tvalid && !s_axis_rx_tready)
  else $error("dn_rnic: a valid or ready output is high during reset");

  ports_closed_before_init :
  assert property (@(posedge clk)
      !engine_init_done |-> !s_axil_awready && !s_axil_wready && !s_axil_arready &&
      !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready && !m_axi_arvalid && !m_axi_rready &&
      !m_axis_tx_tvalid && !s_axis_rx_tready)
  else $error("dn_rnic: a port takes or offers a transfer before initialization ends");

  // ==========================================================================
  // Fatal stop
  // ==========================================================================
  rx_closed_after_fatal :
  assert property (@(posedge clk) disable iff (rst) fatal |-> !s_axis_rx_tready)
  else $error("dn_rnic: receive stream open after a fatal error");

  // ==========================================================================
  // Receive stream stalls
  // ==========================================================================
  // A request without RX room is dropped rather than held at the port, so
  // tready may fall only for as long as the MAC's FIFO covers. A response
  // frame may wait longer, for reliability to free the response reserve,
  // and it waits with its first beat taken (specification, section 2.4).
  // The beat then held at the port is the response's second beat, or the
  // next frame's first beat when the response has one beat.
  localparam logic [7:0] OP_RESPONSE_FIRST = 8'h0d;
  localparam logic [7:0] OP_RESPONSE_LAST  = 8'h12;

  function automatic logic response_frame(logic [`DN_DATA_W-1:0] data);
    logic [15:0] ether_type;
    int unsigned bth;
    ether_type = {data[12*8+:8], data[13*8+:8]};
    if (ether_type == 16'h86dd) begin
      bth = 14 + 40 + 8;
    end else begin
      bth = 14 + 4 * int'(data[14*8+:4]) + 8;
    end
    return data[bth*8+:8] >= OP_RESPONSE_FIRST && data[bth*8+:8] <= OP_RESPONSE_LAST;
  endfunction

  logic        rx_first_reg;
  logic        rx_took_response_reg;
  int unsigned rx_stall_reg;
  int unsigned rx_stall_longest_reg = 0;
  int unsigned rx_response_stall_longest_reg = 0;

  wire rx_held_response = rx_took_response_reg;

  always @(posedge clk) begin
    if (rst) begin
      rx_first_reg         <= 1'b1;
      rx_took_response_reg <= 1'b0;
    end else if (s_axis_rx_tvalid && s_axis_rx_tready) begin
      rx_first_reg         <= s_axis_rx_tlast;
      rx_took_response_reg <= rx_first_reg && response_frame(s_axis_rx_tdata);
    end
  end

  always @(posedge clk) begin
    if (rst || !engine_init_done || fatal || !s_axis_rx_tvalid || s_axis_rx_tready) begin
      rx_stall_reg <= 0;
    end else begin
      rx_stall_reg <= rx_stall_reg + 1;
      if (rx_held_response) begin
        if (rx_stall_reg + 1 > rx_response_stall_longest_reg) begin
          rx_response_stall_longest_reg <= rx_stall_reg + 1;
        end
      end else if (rx_stall_reg + 1 > rx_stall_longest_reg) begin
        rx_stall_longest_reg <= rx_stall_reg + 1;
      end
    end
  end

  // once per stall
  rx_stall_bounded :
  assert property (@(posedge clk) disable iff (rst)
      rx_stall_reg != RX_STALL_LIMIT + 1 || rx_held_response)
  else $error("dn_rnic: receive stream holds tready low against a valid beat for over %0d cycles",
              RX_STALL_LIMIT);

  // ==========================================================================
  // Commands seen on the register port
  // ==========================================================================
  // Register writes pair their address and data in order. CQ_CREATE gives
  // the CQ rings whose writes are CQEs, and QP_CREATE restarts a QP's
  // indices at zero once the context cache has answered it with status 0.
  // A QP_CREATE or QP_MODIFY, which may set the send PSN or the path MTU,
  // starts the PSN check of every QP afresh, because the frames name the
  // peer QP and not the local one.
  localparam logic [19:0] REG_CMD_ARG0 = 20'h00100;
  localparam logic [19:0] REG_CMD_OP = 20'h00118;
  localparam logic [19:0] REG_DB_CQ = 20'h0100C;
  localparam logic [19:0] REG_DB_CQ_ARM = 20'h01010;
  localparam int CMD_QP_CREATE = 1;
  localparam int CMD_QP_MODIFY = 2;
  localparam int CMD_QP_DESTROY = 3;
  localparam int CMD_CQ_CREATE = 5;
  localparam int CMD_CQ_DESTROY = 6;

  typedef struct {
    logic [63:0] base;
    int unsigned entries;
    int unsigned written;
    int unsigned consumer;
  } cq_ring_t;

  logic [19:0] reg_address_queue[$];
  logic [31:0] reg_data_queue[$];
  logic [31:0] command_arg_reg[6];
  int          qp_command_reg;
  int unsigned qp_command_qpn_reg;
  cq_ring_t    cq_reg[int unsigned];

  // A full CQ drops the next CQE by design, so the order check stops once
  // a CQ fills.
  bit          cq_overflow_reg;

  // checked events, printed at the end so that an idle check shows
  longint unsigned requests_checked_reg = 0;
  longint unsigned cqes_checked_reg = 0;

  // ==========================================================================
  // Request PSNs on the transmit stream
  // ==========================================================================
  // Per peer QP, new PSNs are taken without a gap. A request that does not
  // take the next new PSN resends one taken before, from a retransmission
  // restart, and must lie inside the window of rule R1. A READ takes one
  // PSN per response packet, so its count needs the path MTU. It is taken
  // from the QP's context line as the engine reads it from the QP table,
  // else from the first or middle packets of the QP's messages, else from a
  // re-request of the READ, whose PSN offset and shortened length give it
  // (rule R9). Until one of these is seen, the next new PSN after a READ is
  // one of five.
  //
  // A READ sent again from inside a READ whose path MTU is known must carry
  // the remaining address and length of the response it starts at (rule R9).
  // The last READS_KEPT new READs of each peer QP are kept for this.
  localparam int TX_BTH_V4 = 42;
  localparam int TX_BTH_V6 = 62;
  localparam int BTH_BYTES = 12;
  localparam int RETH_BYTES = 16;
  localparam int ICRC_BYTES = 4;
  localparam int PSN_WINDOW = 1 << 23;
  localparam int READS_KEPT = 16;

  typedef struct {
    logic [23:0] next_new;
    bit          exact;
    logic [23:0] read_first;
    logic [31:0] read_length;
    int unsigned mtu;
  } tx_qp_t;

  tx_qp_t      tx_qp_reg[int unsigned];

  // path MTU of each peer QP from its context line
  int unsigned mtu_of_reg[int unsigned];

  typedef struct {
    logic [23:0] first;
    logic [63:0] address;
    logic [31:0] length;
    int unsigned mtu;
  } tx_read_t;

  tx_read_t    tx_reads_reg[int unsigned][$];

  // verdict of the rewind check, and the request it judged last for its message
  int unsigned tx_rewind_verdict;
  logic [23:0] tx_rewind_target;
  int unsigned rewind_peer_reg;
  logic [23:0] rewind_psn_reg;
  logic [23:0] rewind_target_reg;
  bit          tx_in_frame_reg;
  int unsigned tx_bytes_reg;
  int unsigned tx_bth_reg;
  logic [7:0]  tx_opcode_reg;
  logic [23:0] tx_dqpn_reg;
  logic [23:0] tx_psn_reg;
  logic [31:0] tx_dmalen_reg;
  logic [63:0] tx_va_reg;
  bit          tx_roce_reg;

  function automatic int psn_diff(logic [23:0] a, logic [23:0] b);
    logic [23:0] difference;
    difference = a - b;
    return (difference >= 24'h80_0000) ? int'(difference) - (1 << 24) : int'(difference);
  endfunction

  function automatic bit is_request(logic [7:0] opcode);
    return (opcode <= 8'h0C) || (opcode == 8'h13) || (opcode == 8'h14);
  endfunction

  function automatic int unsigned packets_of(logic [31:0] length, int unsigned mtu);
    return (length == 0) ? 1 : int'((longint'(length) + mtu - 1) / mtu);
  endfunction

  function automatic logic [7:0] tx_byte(int unsigned index);
    return m_axis_tx_tdata[8*index+:8];
  endfunction

  wire tx_take = m_axis_tx_tvalid && m_axis_tx_tready;

  int unsigned tx_beat_bytes;
  always_comb begin
    tx_beat_bytes = 0;
    for (int lane = 0; lane < BEAT_BYTES; lane++) begin
      tx_beat_bytes += int'(m_axis_tx_tkeep[lane]);
    end
  end

  // Header fields of the frame in progress, from this beat when it is the first
  int unsigned tx_bth;
  logic [7:0]  tx_opcode;
  logic [23:0] tx_dqpn;
  logic [23:0] tx_psn;
  logic [31:0] tx_dmalen;
  logic [63:0] tx_va;
  bit          tx_roce;
  always_comb begin
    if (tx_in_frame_reg) begin
      tx_bth    = tx_bth_reg;
      tx_opcode = tx_opcode_reg;
      tx_dqpn   = tx_dqpn_reg;
      tx_psn    = tx_psn_reg;
      tx_dmalen = tx_dmalen_reg;
      tx_va     = tx_va_reg;
      tx_roce   = tx_roce_reg;
    end else begin
      tx_bth    = ({tx_byte(12), tx_byte(13)} == 16'h86DD) ? TX_BTH_V6 : TX_BTH_V4;
      tx_opcode = tx_byte(tx_bth);
      tx_dqpn   = {tx_byte(tx_bth + 5), tx_byte(tx_bth + 6), tx_byte(tx_bth + 7)};
      tx_psn    = {tx_byte(tx_bth + 9), tx_byte(tx_bth + 10), tx_byte(tx_bth + 11)};
      tx_dmalen = {tx_byte(tx_bth + 24), tx_byte(tx_bth + 25), tx_byte(tx_bth + 26),
                   tx_byte(tx_bth + 27)};
      tx_va     = {tx_byte(tx_bth + 12), tx_byte(tx_bth + 13), tx_byte(tx_bth + 14),
                   tx_byte(tx_bth + 15), tx_byte(tx_bth + 16), tx_byte(tx_bth + 17),
                   tx_byte(tx_bth + 18), tx_byte(tx_bth + 19)};
      tx_roce   = ({tx_byte(12), tx_byte(13)} inside {16'h0800, 16'h86DD});
    end
  end

  wire tx_request_end = tx_take && m_axis_tx_tlast && tx_roce && is_request(tx_opcode);

  // Verdict on the frame whose last beat is taken this cycle
  bit          tx_psn_ok;
  bit          tx_window_ok;
  bit          tx_rerequest_ok;
  int unsigned tx_mtu_seen;
  tx_read_t    tx_rerequest_of;
  always_comb begin
    tx_psn_ok       = 1'b1;
    tx_window_ok    = 1'b1;
    tx_rerequest_ok = 1'b1;
    tx_mtu_seen     = 0;
    tx_rerequest_of = '{first: '0, address: '0, length: '0, mtu: 0};
    if (tx_request_end) begin
      if (tx_opcode inside {8'h00, 8'h01, 8'h06, 8'h07}) begin
        tx_mtu_seen = tx_bytes_reg + tx_beat_bytes - tx_bth - BTH_BYTES - ICRC_BYTES -
            ((tx_opcode == 8'h06) ? RETH_BYTES : 0);
      end
      if (tx_qp_reg.exists(int'(tx_dqpn))) begin
        tx_psn_ok = psn_before_new(tx_qp_reg[int'(tx_dqpn)], tx_opcode, tx_psn, tx_dmalen,
                                   tx_window_ok);
      end
      if (tx_opcode == 8'h0C && tx_reads_reg.exists(int'(tx_dqpn))) begin
        tx_rerequest_ok = rerequest_matches(tx_reads_reg[int'(tx_dqpn)], tx_psn, tx_va,
                                            tx_dmalen, tx_rerequest_of);
      end
    end
  end

  // Path MTU of a READ re-request from its PSN offset and the length it
  // leaves out, or 0 when no MTU fits
  function automatic int unsigned rerequest_mtu(tx_qp_t qp, logic [7:0] opcode,
                                                logic [23:0] psn, logic [31:0] dmalen);
    logic [23:0] offset;
    offset = psn - qp.read_first;
    if (opcode != 8'h0C || offset == 0) begin
      return 0;
    end
    for (int unsigned mtu = 256; mtu <= 4096; mtu *= 2) begin
      if (int'(offset) < packets_of(qp.read_length, mtu) &&
          longint'(qp.read_length) - longint'(dmalen) == longint'(offset) * mtu) begin
        return mtu;
      end
    end
    return 0;
  endfunction

  // 1 when a READ frame sent again from inside a kept READ starts at a
  // response's address with the remaining length, or falls in no kept READ
  function automatic bit rerequest_matches(tx_read_t reads[$], logic [23:0] psn,
                                           logic [63:0] address, logic [31:0] length,
                                           output tx_read_t read);
    int offset;
    for (int index = reads.size() - 1; index >= 0; index--) begin
      read   = reads[index];
      offset = psn_diff(psn, read.first);
      if (read.mtu != 0 && offset >= 0 && offset < packets_of(read.length, read.mtu)) begin
        return address == read.address + 64'(offset * read.mtu) &&
            longint'(length) == longint'(read.length) - longint'(offset) * read.mtu;
      end
    end
    return 1'b1;
  endfunction

  // 1 when psn is the next new PSN or one taken before inside the window
  function automatic bit psn_before_new(tx_qp_t qp, logic [7:0] opcode, logic [23:0] psn,
                                        logic [31:0] dmalen, output bit in_window);
    int distance;
    in_window = 1'b1;
    if (qp.exact) begin
      distance = psn_diff(psn, qp.next_new);
      in_window = (distance > -PSN_WINDOW);
      return distance <= 0;
    end
    for (int unsigned mtu = 256; mtu <= 4096; mtu *= 2) begin
      if (psn == qp.read_first + 24'(packets_of(qp.read_length, mtu))) begin
        return 1'b1;
      end
    end
    if (rerequest_mtu(qp, opcode, psn, dmalen) != 0) begin
      return 1'b1;
    end
    distance  = psn_diff(psn, qp.read_first + 24'(packets_of(qp.read_length, 4096)));
    in_window = (distance > -PSN_WINDOW);
    return distance < 0;
  endfunction

  // Next new PSN after a frame the verdict let pass
  function automatic tx_qp_t tx_advance(int unsigned peer, tx_qp_t qp, bit known,
                                        logic [7:0] opcode, logic [23:0] psn,
                                        logic [31:0] dmalen, int unsigned mtu_seen);
    tx_qp_t      next;
    logic [23:0] last;
    bit          taken_before;
    int unsigned mtu_implied;
    next = qp;
    if (mtu_of_reg.exists(peer)) begin
      next.mtu = mtu_of_reg[peer];
    end else if (mtu_seen != 0) begin
      next.mtu = mtu_seen;
    end
    taken_before = 1'b0;
    if (known) begin
      if (qp.exact) begin
        taken_before = psn_diff(psn, qp.next_new) < 0;
      end else begin
        taken_before = 1'b1;
        for (int unsigned mtu = 256; mtu <= 4096; mtu *= 2) begin
          if (psn == qp.read_first + 24'(packets_of(qp.read_length, mtu))) begin
            taken_before = 1'b0;
          end
        end
      end
    end

    // a re-request fixes the open READ's span when nothing else gave the MTU
    if (known && !qp.exact && taken_before) begin
      mtu_implied = rerequest_mtu(qp, opcode, psn, dmalen);
      if (next.mtu == 0) begin
        next.mtu = mtu_implied;
      end
      if (next.mtu != 0) begin
        next.next_new = qp.read_first + 24'(packets_of(qp.read_length, next.mtu));
        next.exact    = 1'b1;
      end
    end
    if (taken_before) begin
      return next;
    end
    if (opcode != 8'h0C) begin
      next.next_new = psn + 24'd1;
      next.exact    = 1'b1;
    end else if (next.mtu != 0) begin
      last          = psn + 24'(packets_of(dmalen, next.mtu));
      next.next_new = last;
      next.exact    = 1'b1;
    end else begin
      next.read_first  = psn;
      next.read_length = dmalen;
      next.exact       = 1'b0;
    end
    return next;
  endfunction

  // Frame state and the next new PSN of each peer QP
  task automatic tx_update();
    tx_qp_t qp;
    bit     known;
    if (tx_take) begin
      if (!tx_in_frame_reg) begin
        tx_bth_reg    <= tx_bth;
        tx_roce_reg   <= tx_roce;
        tx_opcode_reg <= tx_opcode;
        tx_dqpn_reg   <= tx_dqpn;
        tx_psn_reg    <= tx_psn;
        tx_dmalen_reg <= tx_dmalen;
        tx_va_reg     <= tx_va;
      end
      tx_in_frame_reg <= !m_axis_tx_tlast;
      tx_bytes_reg    <= m_axis_tx_tlast ? 0 : tx_bytes_reg + tx_beat_bytes;
    end
    if (tx_request_end) begin
      requests_checked_reg++;
      rewind_peer_reg   = int'(tx_dqpn);
      rewind_psn_reg    = tx_psn;
      rewind_target_reg = tx_rewind_target;
      nak_tx(int'(tx_dqpn), tx_opcode, tx_psn, tx_dmalen);
    end
    if (tx_request_end && tx_psn_ok) begin
      known = tx_qp_reg.exists(int'(tx_dqpn));
      if (known) begin
        qp = tx_qp_reg[int'(tx_dqpn)];
      end else begin
        qp = '{next_new: tx_psn, exact: 1'b1, read_first: 24'd0, read_length: 32'd0, mtu: 0};
      end
      tx_qp_reg[int'(tx_dqpn)] = tx_advance(int'(tx_dqpn), qp, known, tx_opcode, tx_psn,
                                            tx_dmalen, tx_mtu_seen);
      keep_read(int'(tx_dqpn), known ? qp : tx_qp_reg[int'(tx_dqpn)], known, tx_opcode, tx_psn,
                tx_va, tx_dmalen);
    end
  endtask

  // Keeps a READ that takes new PSNs, with the path MTU once it is known
  function automatic void keep_read(int unsigned peer, tx_qp_t previous, bit known,
                                    logic [7:0] opcode, logic [23:0] psn,
                                    logic [63:0] address, logic [31:0] length);
    tx_read_t read;
    if (opcode != 8'h0C || (known && previous.exact && psn_diff(psn, previous.next_new) < 0)) begin
      return;
    end
    if (known && !previous.exact) begin
      return;
    end
    read = '{first: psn, address: address, length: length, mtu: tx_qp_reg[peer].mtu};
    tx_reads_reg[peer].push_back(read);
    if (tx_reads_reg[peer].size() > READS_KEPT) begin
      void'(tx_reads_reg[peer].pop_front());
    end
  endfunction

  tx_psn_no_gap :
  assert property (@(posedge clk) disable iff (rst)
      tx_request_end |-> tx_psn_ok)
  else $error("dn_rnic: request to QP %0d skips new PSNs with PSN %06x", tx_dqpn, tx_psn);

  tx_read_rerequest_range :
  assert property (@(posedge clk) disable iff (rst)
      tx_request_end |-> tx_rerequest_ok)
  else $error("dn_rnic: READ to QP %0d at PSN %06x asks for %0d bytes at %016x, the READ from PSN %06x leaves %0d at %016x",
              tx_dqpn, tx_psn, tx_dmalen, tx_va, tx_rerequest_of.first,
              longint'(tx_rerequest_of.length) -
                  longint'(psn_diff(tx_psn, tx_rerequest_of.first)) * tx_rerequest_of.mtu,
              tx_rerequest_of.address +
                  64'(psn_diff(tx_psn, tx_rerequest_of.first) * tx_rerequest_of.mtu));

  tx_psn_in_window :
  assert property (@(posedge clk) disable iff (rst)
      tx_request_end |-> tx_window_ok)
  else $error("dn_rnic: request to QP %0d resends PSN %06x, outside the window of rule R1",
              tx_dqpn, tx_psn);

  // ==========================================================================
  // Resend after a NAK
  // ==========================================================================
  // A sequence NAK or RNR NAK that the receive port takes restarts the QP at
  // the NAKed PSN (specification, section 8.3, rules R2, R5 and R7). Frames
  // of the QP already on their way out may still continue its sequence, or
  // skip forward over PSNs an ACK covered, so the rule holds for the first
  // frame of the QP that goes back: it must start at the NAKed PSN, and after
  // an RNR NAK no earlier than 2^code - 1 timer ticks after it. A later RNR
  // NAK replaces the target, and the frame then may still go back to the
  // earlier one, whose rewind the scheduler may have taken already.
  //
  // A NAK is followed only when the requester acts on it. A NAK behind una is
  // a duplicate and one at or beyond the highest PSN sent an error (rule R3).
  // A sequence NAK is ignored while the QP recovers from an earlier restart,
  // until una passes the highest PSN sent before it (rule R5), and an RNR
  // NAK while the QP is paused for an earlier one (rule R7). The ports do not
  // show una, so the checker keeps a bound below it from the ACKs, NAKs and
  // in-sequence responses it takes. Where the target does not show at the
  // ports the NAK is not followed. That is the case when a READ or atomic
  // before the NAKed PSN still lacks its last response, since the rewind then
  // goes to that READ's next expected response (rule R2). When a timeout may
  // have fired unseen, because no frame of the QP left for 2^TIMEOUT - 1
  // ticks, the rewind may also go to any PSN from the bound on una to the
  // NAKed PSN. Only frames whose ICRC is good and that carry no MAC error
  // count. The local QP of a NAK is tied to the peer QP that the transmit
  // frames name by the DQPN of its context line, read on the host port.
  localparam logic [19:0] REG_QPC_BASE_LO = 20'h00010;
  localparam logic [19:0] REG_QPC_BASE_HI = 20'h00014;
  localparam logic [19:0] REG_TIMER_TICK  = 20'h00090;
  localparam int          QPC_LINE_BYTES  = 128;
  localparam int          QPC_ENTRIES     = 16384;
  localparam int          CTX_DQPN_BYTE   = 40;
  localparam int          CTX_PMTU_BYTE   = 44;
  localparam int          CTX_TIMEOUT_BYTE = 56;
  localparam logic [7:0]  SYNDROME_SEQ_NAK = 8'h60;
  localparam logic [31:0] CRC32_POLY      = 32'hEDB8_8320;

  typedef struct {
    logic [23:0]     una;
    bit              recovering;
    logic [23:0]     recover_high;
    bit              paused;
    bit              owed;
    logic [23:0]     target;
    bit              rnr;
    bit              loose;
    longint unsigned earliest;
    bit              prior_owed;
    logic [23:0]     prior_target;
    logic [23:0]     last_end;
    logic [23:0]     high_end;
    longint unsigned last_progress;
    logic [23:0]     reads[$];
    logic [23:0]     read_next;
  } nak_qp_t;

  typedef struct {
    logic [`DN_AXI_ID_W-1:0] id;
    logic [63:0]             address;
    int unsigned             beats;
    int unsigned             size;
  } host_read_t;

  longint unsigned cycle_reg = 0;
  logic [63:0]     qpc_base_reg;
  longint unsigned timer_tick_reg;
  host_read_t      host_read_queue[$];
  int unsigned     peer_of_reg[int unsigned];
  int unsigned     timeout_of_reg[int unsigned];
  nak_qp_t         nak_qp_reg[int unsigned];
  byte unsigned    rx_frame_bytes[$];
  bit              rx_collect_reg;
  bit              rx_mac_error_reg;
  logic [31:0]     crc_table[256];
  longint unsigned naks_followed_reg = 0;
  longint unsigned rewinds_checked_reg = 0;
  longint unsigned rnr_ignored_reg = 0;

  // +nak_trace=N prints what the checker takes for peer QP N
  int              nak_trace = -1;
  initial begin
    if (!$value$plusargs("nak_trace=%d", nak_trace)) begin
      nak_trace = -1;
    end
  end

  initial begin
    logic [31:0] crc;
    for (int value = 0; value < 256; value++) begin
      crc = 32'(value);
      for (int step = 0; step < 8; step++) begin
        crc = crc[0] ? ((crc >> 1) ^ CRC32_POLY) : (crc >> 1);
      end
      crc_table[value] = crc;
    end
  end

  // Path MTU of a peer QP from its context line, else the one its frames show
  function automatic int unsigned peer_mtu(int unsigned peer);
    if (mtu_of_reg.exists(peer)) begin
      return mtu_of_reg[peer];
    end
    if (tx_qp_reg.exists(peer) && tx_qp_reg[peer].mtu != 0) begin
      return tx_qp_reg[peer].mtu;
    end
    return 1024;
  endfunction

  // Verdict on a request frame of a QP that owes a rewind
  function automatic int unsigned rewind_verdict(int unsigned peer, logic [23:0] psn);
    nak_qp_t qp;
    if (!nak_qp_reg.exists(peer)) begin
      return 0;
    end
    qp = nak_qp_reg[peer];
    if (qp.owed && psn == qp.target) begin
      return (qp.rnr && cycle_reg < qp.earliest) ? 2 : 0;
    end
    if ((qp.prior_owed && psn == qp.prior_target) || !(qp.owed || qp.prior_owed) ||
        psn_diff(psn, qp.last_end) >= 0) begin
      return 0;
    end
    if (qp.owed && qp.loose && psn_diff(psn, qp.una) >= 0 &&
        psn_diff(psn, qp.target) <= 0) begin
      return 0;
    end
    return 1;
  endfunction

  always_comb begin
    tx_rewind_verdict = 0;
    tx_rewind_target  = '0;
    if (tx_request_end) begin
      tx_rewind_verdict = rewind_verdict(int'(tx_dqpn), tx_psn);
      if (nak_qp_reg.exists(int'(tx_dqpn))) begin
        tx_rewind_target = nak_qp_reg[int'(tx_dqpn)].target;
      end
    end
  end

  function automatic bit timeout_possible(int unsigned peer, nak_qp_t qp);
    longint unsigned ticks;
    if (!timeout_of_reg.exists(peer)) begin
      return 1'b1;
    end
    if (timeout_of_reg[peer] == 0) begin
      return 1'b0;
    end
    ticks = (longint'(1) << timeout_of_reg[peer]) - 1;
    return cycle_reg - qp.last_progress >= ticks * timer_tick_reg;
  endfunction

  // A raised bound on una ends recovery and any rewind it overtakes
  function automatic void raise_una(ref nak_qp_t qp, input logic [23:0] una);
    if (psn_diff(una, qp.una) <= 0) begin
      return;
    end
    qp.una           = una;
    qp.last_progress = cycle_reg;
    if (qp.recovering && psn_diff(qp.una, qp.recover_high) > 0) begin
      qp.recovering = 1'b0;
    end
    if (qp.owed && psn_diff(qp.una, qp.target) > 0) begin
      qp.owed = 1'b0;
      qp.paused = 1'b0;
    end
    if (qp.prior_owed && psn_diff(qp.una, qp.prior_target) > 0) begin
      qp.prior_owed = 1'b0;
    end
  endfunction

  // A restart whose target the ports do not show (an implied NAK or an
  // out-of-sequence response) ends the rewinds owed, unless the QP already
  // recovers and ignores it (rule R5).
  function automatic void implied_restart(ref nak_qp_t qp);
    if (!qp.recovering) begin
      qp.owed       = 1'b0;
      qp.prior_owed = 1'b0;
      qp.paused     = 1'b0;
      start_recovery(qp);
    end
  endfunction

  function automatic void start_recovery(ref nak_qp_t qp);
    if (!qp.recovering || psn_diff(qp.high_end - 24'd1, qp.recover_high) > 0) begin
      qp.recover_high = qp.high_end - 24'd1;
    end
    qp.recovering = 1'b1;
  endfunction

  // Request frame leaving the transmit port
  function automatic void nak_tx(int unsigned peer, logic [7:0] opcode, logic [23:0] psn,
                                 logic [31:0] dmalen);
    nak_qp_t     qp;
    logic [23:0] next;
    if (nak_qp_reg.exists(peer)) begin
      qp = nak_qp_reg[peer];
    end else begin
      qp.una          = psn;
      qp.recovering   = 1'b0;
      qp.recover_high = psn;
      qp.paused       = 1'b0;
      qp.owed       = 1'b0;
      qp.target       = psn;
      qp.rnr          = 1'b0;
      qp.loose        = 1'b0;
      qp.earliest     = 0;
      qp.prior_owed = 1'b0;
      qp.prior_target = psn;
      qp.last_end     = psn;
      qp.high_end     = psn;
      qp.reads        = {};
      qp.read_next    = psn;
    end
    if (qp.owed && psn == qp.target) begin
      qp.owed       = 1'b0;
      qp.prior_owed = 1'b0;
      qp.paused       = 1'b0;
      rewinds_checked_reg++;
    end else if (qp.prior_owed && psn == qp.prior_target) begin
      qp.prior_owed = 1'b0;
    end else if ((qp.owed || qp.prior_owed) && psn_diff(psn, qp.last_end) < 0) begin
      qp.owed       = 1'b0;
      qp.prior_owed = 1'b0;
      qp.paused       = 1'b0;
    end
    if (psn_diff(psn, qp.last_end) < 0) begin
      start_recovery(qp);
    end
    if (opcode inside {8'h0C, 8'h13, 8'h14} && psn_diff(psn, qp.high_end) >= 0) begin
      if (qp.reads.size() == 0) begin
        qp.read_next = psn;
      end
      qp.reads.push_back(psn);
    end
    next = psn + ((opcode == 8'h0C) ? 24'(packets_of(dmalen, peer_mtu(peer))) : 24'd1);
    qp.last_end = next;
    if (psn_diff(next, qp.high_end) > 0) begin
      qp.high_end = next;
    end
    qp.last_progress = cycle_reg;
    if (int'(peer) == nak_trace) begin
      $display("%m: cycle %0d sent %02x PSN %06x, una %06x, last end %06x, owed %0d at %06x",
               cycle_reg, opcode, psn, qp.una, qp.last_end, qp.owed, qp.target);
    end
    nak_qp_reg[peer] = qp;
  endfunction

  // Good response frame taken at the receive port
  function automatic void nak_rx(int unsigned peer, logic [7:0] opcode, logic [23:0] psn,
                                 logic [7:0] syndrome);
    nak_qp_t     qp;
    bit          read_before;
    bit          sequence_nak;
    bit          rnr_nak;
    logic [23:0] cap;
    if (!nak_qp_reg.exists(peer)) begin
      return;
    end
    qp = nak_qp_reg[peer];
    if (psn_diff(psn, qp.una) < 0 || psn_diff(psn, qp.high_end) >= 0) begin
      if (int'(peer) == nak_trace) begin
        $display("%m: cycle %0d ignored %02x PSN %06x syndrome %02x outside %06x to %06x",
                 cycle_reg, opcode, psn, syndrome, qp.una, qp.high_end);
      end
      return;
    end
    read_before = qp.reads.size() != 0 && psn_diff(qp.reads[0], psn) < 0;
    cap         = read_before ? qp.reads[0] : psn;

    case (opcode)
      // ACK or NAK, whose cumulative part stops at an unfinished READ
      8'h11: begin
        sequence_nak = (syndrome == SYNDROME_SEQ_NAK);
        rnr_nak      = (syndrome[7:5] == 3'b001);
        if (syndrome[7:5] == 3'b000) begin
          if (qp.reads.size() != 0 && psn_diff(qp.reads[0], psn) <= 0) begin
            raise_una(qp, qp.reads[0]);
            implied_restart(qp);
          end else begin
            raise_una(qp, psn + 24'd1);
          end
        end else if (sequence_nak || rnr_nak) begin
          raise_una(qp, cap);
          if (rnr_nak && qp.paused) begin
            // Rule R7. A second RNR NAK at the same PSN, for a resend refused
            // again or a second copy refused within one RNR delay, is ignored
            // here, and the resend is still owed at the first one's PSN. Near
            // the end of the pause the requester may act on it instead, which
            // only delays the resend to the same PSN.
            rnr_ignored_reg++;
          end else if ((sequence_nak || read_before) && qp.recovering) begin
            // rule R5
          end else if (read_before) begin
            implied_restart(qp);
          end else begin
            qp.prior_owed = qp.owed;
            qp.prior_target = qp.target;
            qp.owed       = 1'b1;
            qp.target       = psn;
            qp.rnr          = rnr_nak;
            qp.loose        = timeout_possible(peer, qp);
            qp.earliest     = cycle_reg +
                ((longint'(1) << syndrome[4:0]) - 1) * timer_tick_reg;
            qp.paused       = rnr_nak;
            start_recovery(qp);
            naks_followed_reg++;
          end
        end else begin
          // an error NAK ends the QP
          qp.owed       = 1'b0;
          qp.prior_owed = 1'b0;
        end
      end

      // READ responses and atomic acknowledgements, in sequence at the
      // oldest unfinished READ's next expected response (rule R8)
      8'h0D, 8'h0E, 8'h0F, 8'h10, 8'h12: begin
        if (qp.reads.size() == 0 || psn_diff(psn, qp.read_next) < 0) begin
          // duplicate
        end else if (psn == qp.read_next) begin
          raise_una(qp, psn + 24'd1);
          qp.read_next = psn + 24'd1;
          if (opcode inside {8'h0F, 8'h10, 8'h12}) begin
            void'(qp.reads.pop_front());
            if (qp.reads.size() != 0) begin
              qp.read_next = qp.reads[0];
            end
          end
        end else begin
          implied_restart(qp);
        end
      end
      default: ;
    endcase
    if (int'(peer) == nak_trace) begin
      $display("%m: cycle %0d took %02x PSN %06x syndrome %02x, una %06x, recovering %0d, owed %0d at %06x",
               cycle_reg, opcode, psn, syndrome, qp.una, qp.recovering, qp.owed, qp.target);
    end
    nak_qp_reg[peer] = qp;
  endfunction

  // Checks a received response frame and hands its fields on
  function automatic void rx_response_end(const ref byte unsigned bytes[$], input bit mac_error);
    int unsigned ip_end;
    int unsigned udp;
    int unsigned bth;
    bit          ipv6;
    logic [31:0] crc;
    logic [31:0] icrc;
    byte unsigned value;
    logic [7:0]  opcode;
    int unsigned local_qpn;
    if (mac_error || bytes.size() < 14 + 20 + 8 + BTH_BYTES + ICRC_BYTES) begin
      return;
    end
    if ({bytes[12], bytes[13]} == 16'h86DD) begin
      ipv6   = 1'b1;
      udp    = 14 + 40;
      ip_end = 14 + 40 + int'({bytes[18], bytes[19]});
      if (bytes[14][7:4] != 4'd6 || bytes[20] != 8'd17) begin
        return;
      end
    end else if ({bytes[12], bytes[13]} == 16'h0800) begin
      ipv6   = 1'b0;
      udp    = 14 + 4 * int'(bytes[14][3:0]);
      ip_end = 14 + int'({bytes[16], bytes[17]});
      if (bytes[14][7:4] != 4'd4 || bytes[23] != 8'd17) begin
        return;
      end
    end else begin
      return;
    end
    bth = udp + 8;
    if (ip_end > bytes.size() || ip_end < bth + BTH_BYTES + 4 + ICRC_BYTES ||
        {bytes[udp+2], bytes[udp+3]} != 16'd4791 || bytes[bth+1][3:0] != 4'd0) begin
      return;
    end

    // ICRC with the variant fields as ones (specification, section 6)
    crc = 32'hFFFF_FFFF;
    for (int i = 0; i < 8; i++) begin
      crc = (crc >> 8) ^ crc_table[crc[7:0] ^ 8'hFF];
    end
    for (int unsigned i = 14; i < ip_end - ICRC_BYTES; i++) begin
      value = bytes[i];
      if (ipv6) begin
        if (i == 14) begin
          value = value | 8'h0F;
        end else if ((i >= 15 && i <= 17) || i == 21) begin
          value = 8'hFF;
        end
      end else if (i == 15 || i == 22 || i == 24 || i == 25) begin
        value = 8'hFF;
      end
      if (i == udp + 6 || i == udp + 7 || i == bth + 4) begin
        value = 8'hFF;
      end
      crc = (crc >> 8) ^ crc_table[crc[7:0] ^ value];
    end
    icrc = {bytes[ip_end-1], bytes[ip_end-2], bytes[ip_end-3], bytes[ip_end-4]};
    if (~crc != icrc) begin
      return;
    end

    opcode    = bytes[bth];
    local_qpn = int'({bytes[bth+5], bytes[bth+6], bytes[bth+7]});
    if (peer_of_reg.exists(local_qpn)) begin
      nak_rx(peer_of_reg[local_qpn], opcode, {bytes[bth+9], bytes[bth+10], bytes[bth+11]},
             (opcode == 8'h0E) ? 8'h00 : bytes[bth+BTH_BYTES]);
    end
  endfunction

  // Connection fields of a context line read from the QP table
  function automatic void context_beat(logic [63:0] address, int unsigned size,
                                       logic [`DN_DATA_W-1:0] data);
    logic [63:0] line_base;
    int unsigned qpn;
    int unsigned offset;
    if (address < qpc_base_reg ||
        address >= qpc_base_reg + 64'(QPC_LINE_BYTES) * QPC_ENTRIES) begin
      return;
    end
    qpn       = int'((address - qpc_base_reg) / QPC_LINE_BYTES);
    line_base = qpc_base_reg + 64'(qpn) * QPC_LINE_BYTES;
    offset    = int'(address - line_base);
    if (offset > CTX_DQPN_BYTE || offset + size <= CTX_TIMEOUT_BYTE) begin
      return;
    end
    peer_of_reg[qpn] = int'({data[8*(CTX_DQPN_BYTE+2)+:8], data[8*(CTX_DQPN_BYTE+1)+:8],
                             data[8*CTX_DQPN_BYTE+:8]});
    case (data[8*CTX_PMTU_BYTE+:3])
      3'd3:    mtu_of_reg[peer_of_reg[qpn]] = 1024;
      3'd4:    mtu_of_reg[peer_of_reg[qpn]] = 2048;
      3'd5:    mtu_of_reg[peer_of_reg[qpn]] = 4096;
      default: mtu_of_reg.delete(peer_of_reg[qpn]);
    endcase
    timeout_of_reg[peer_of_reg[qpn]] = int'(data[8*CTX_TIMEOUT_BYTE+:5]);
  endfunction

  // A local QP created, destroyed or given new PSNs starts afresh
  function automatic void forget_local(int unsigned qpn);
    if (peer_of_reg.exists(qpn)) begin
      nak_qp_reg.delete(peer_of_reg[qpn]);
      peer_of_reg.delete(qpn);
    end
  endfunction

  task automatic nak_update();
    host_read_t request;
    logic [63:0] address;
    cycle_reg++;

    // host reads, beats matched by ID in order
    if (m_axi_arvalid && m_axi_arready) begin
      request = '{id: m_axi_arid, address: m_axi_araddr >> m_axi_arsize << m_axi_arsize,
                  beats: int'(m_axi_arlen) + 1, size: 1 << m_axi_arsize};
      host_read_queue.push_back(request);
    end
    if (m_axi_rvalid && m_axi_rready) begin
      foreach (host_read_queue[i]) begin
        if (host_read_queue[i].id == m_axi_rid) begin
          address = host_read_queue[i].address;
          context_beat(address, host_read_queue[i].size, m_axi_rdata);
          host_read_queue[i].address = address + 64'(host_read_queue[i].size);
          host_read_queue[i].beats--;
          if (host_read_queue[i].beats == 0) begin
            host_read_queue.delete(i);
          end
          break;
        end
      end
    end

    // response frames at the receive port
    if (s_axis_rx_tvalid && s_axis_rx_tready) begin
      if (rx_first_reg) begin
        rx_frame_bytes   = {};
        rx_collect_reg   = response_frame(s_axis_rx_tdata);
        rx_mac_error_reg = 1'b0;
      end
      if (rx_collect_reg) begin
        for (int lane = 0; lane < BEAT_BYTES; lane++) begin
          if (s_axis_rx_tkeep[lane]) begin
            rx_frame_bytes.push_back(s_axis_rx_tdata[8*lane+:8]);
          end
        end
        rx_mac_error_reg |= s_axis_rx_tuser;
        if (s_axis_rx_tlast) begin
          rx_response_end(rx_frame_bytes, rx_mac_error_reg);
          rx_frame_bytes = {};
        end
      end
    end
  endtask

  tx_resend_at_nak :
  assert property (@(posedge clk) disable iff (rst)
      tx_request_end |-> tx_rewind_verdict != 1)
  else $error("dn_rnic: request to QP %0d goes back to PSN %06x after a NAK named PSN %06x",
              rewind_peer_reg, rewind_psn_reg, rewind_target_reg);

  tx_resend_after_rnr_delay :
  assert property (@(posedge clk) disable iff (rst)
      tx_request_end |-> tx_rewind_verdict != 2)
  else $error("dn_rnic: request to QP %0d resends PSN %06x before the RNR delay has passed",
              rewind_peer_reg, rewind_psn_reg);

  // ==========================================================================
  // CQEs on the host write port
  // ==========================================================================
  // Every WQE completes exactly once and in post order. A QP's receive
  // CQEs carry consecutive indices from zero at QP_CREATE. Its send CQEs
  // carry rising indices, with gaps only for unsignaled WQEs that succeed,
  // and consecutive ones from the first CQE with an error status on, since
  // every later WQE is flushed. Receive CQEs from an SRQ carry SRQ indices
  // and are not ordered per QP, so they are left out.
  logic [63:0] host_address_queue[$];
  logic [`DN_DATA_W-1:0] host_data_queue[$];
  logic [`DN_KEEP_W-1:0] host_strobe_queue[$];
  localparam int SQ_WINDOW = 1 << 15;

  logic [15:0] next_index_reg[2][int unsigned];
  bit          flushing_reg[int unsigned];

  bit          cqe_order_bad;
  logic [23:0] cqe_bad_qpn;
  logic [15:0] cqe_bad_index;
  logic [15:0] cqe_bad_expected;

  function automatic bit in_cq_ring(logic [63:0] address);
    foreach (cq_reg[cqn]) begin
      if (address >= cq_reg[cqn].base &&
          address < cq_reg[cqn].base + 64'(cq_reg[cqn].entries) * CQE_BYTES) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    logic [19:0] address;
    logic [31:0] data;
    logic [63:0] write_address;
    logic [63:0] beat_address;
    logic [`DN_DATA_W-1:0] beat_data;
    logic [`DN_KEEP_W-1:0] beat_strobe;
    logic [511:0] cqe;
    int unsigned  kind;
    int unsigned  qpn;
    bit           gap;
    cqe_order_bad = 1'b0;
    if (rst) begin
      reg_address_queue = {};
      reg_data_queue    = {};
      host_address_queue = {};
      host_data_queue   = {};
      host_strobe_queue = {};
      cq_reg.delete();
      qp_command_reg = 0;
      next_index_reg[0].delete();
      next_index_reg[1].delete();
      flushing_reg.delete();
      cq_overflow_reg = 1'b0;
      tx_qp_reg.delete();
      tx_reads_reg.delete();
      tx_in_frame_reg <= 1'b0;
      tx_bytes_reg    <= 0;
      qpc_base_reg    = '0;
      timer_tick_reg  = 1024;
      host_read_queue = {};
      peer_of_reg.delete();
      mtu_of_reg.delete();
      timeout_of_reg.delete();
      nak_qp_reg.delete();
      rx_frame_bytes  = {};
      rx_collect_reg  = 1'b0;
    end else begin
      tx_update();
      nak_update();

      // register port
      if (s_axil_awvalid && s_axil_awready) begin
        reg_address_queue.push_back(s_axil_awaddr);
      end
      if (s_axil_wvalid && s_axil_wready) begin
        reg_data_queue.push_back(s_axil_wdata);
      end
      while (reg_address_queue.size() != 0 && reg_data_queue.size() != 0) begin
        address = reg_address_queue.pop_front();
        data    = reg_data_queue.pop_front();
        if (address >= REG_CMD_ARG0 && address < REG_CMD_OP) begin
          command_arg_reg[(address-REG_CMD_ARG0)/4] = data;
        end else if (address == REG_QPC_BASE_LO) begin
          qpc_base_reg[31:0] = data;
        end else if (address == REG_QPC_BASE_HI) begin
          qpc_base_reg[63:32] = data;
        end else if (address == REG_TIMER_TICK) begin
          timer_tick_reg = longint'(data[15:0]);
        end else if (address == REG_CMD_OP) begin
          if (int'(data[3:0]) inside {CMD_QP_CREATE, CMD_QP_DESTROY} ||
              (int'(data[3:0]) == CMD_QP_MODIFY && command_arg_reg[1][9:8] != 2'b00)) begin
            forget_local(int'(command_arg_reg[0][23:0]));
          end
          case (int'(data[3:0]))
            CMD_QP_CREATE: begin
              qp_command_reg     = CMD_QP_CREATE;
              qp_command_qpn_reg = int'(command_arg_reg[0][23:0]);
              tx_qp_reg.delete();
              tx_reads_reg.delete();
            end
            CMD_QP_MODIFY: begin
              tx_qp_reg.delete();
              tx_reads_reg.delete();
            end
            CMD_QP_DESTROY: begin
              qp_command_reg     = CMD_QP_DESTROY;
              qp_command_qpn_reg = int'(command_arg_reg[0][23:0]);
            end
            CMD_QP_MODIFY: tx_qp_reg.delete();
            // a CQ that exists is refused and keeps its ring
            CMD_CQ_CREATE: begin
              if (!cq_reg.exists(int'(command_arg_reg[0]))) begin
                cq_reg[int'(command_arg_reg[0])] = '{
                    base: {command_arg_reg[2], command_arg_reg[1]},
                    entries: 1 << command_arg_reg[3][3:0],
                    written: 0,
                    consumer: 0
                };
              end
            end
            CMD_CQ_DESTROY: cq_reg.delete(int'(command_arg_reg[0]));
            default: ;
          endcase
        end else if (address == REG_DB_CQ || address == REG_DB_CQ_ARM) begin
          if (cq_reg.exists(int'(data[13:0]))) begin
            cq_reg[int'(data[13:0])].consumer = int'(data[31:16]);
          end
        end
      end

      // QP commands that took effect
      if (qpc_cmd_done && qp_command_reg != 0) begin
        if (qpc_cmd_status == 8'd0 && qp_command_reg == CMD_QP_CREATE) begin
          next_index_reg[0][qp_command_qpn_reg] = 16'd0;
          next_index_reg[1][qp_command_qpn_reg] = 16'd0;
          flushing_reg.delete(qp_command_qpn_reg);
        end else if (qpc_cmd_status == 8'd0) begin
          next_index_reg[0].delete(qp_command_qpn_reg);
          next_index_reg[1].delete(qp_command_qpn_reg);
          flushing_reg.delete(qp_command_qpn_reg);
        end
        qp_command_reg = 0;
      end

      // host writes, data in address order
      if (m_axi_awvalid && m_axi_awready) begin
        for (int unsigned beat = 0; beat <= m_axi_awlen; beat++) begin
          host_address_queue.push_back((m_axi_awaddr >> m_axi_awsize << m_axi_awsize) +
                                       64'(beat) * (64'd1 << m_axi_awsize));
        end
      end
      if (m_axi_wvalid && m_axi_wready) begin
        host_data_queue.push_back(m_axi_wdata);
        host_strobe_queue.push_back(m_axi_wstrb);
      end
      while (host_address_queue.size() != 0 && host_data_queue.size() != 0) begin
        write_address = host_address_queue.pop_front();
        beat_data     = host_data_queue.pop_front();
        beat_strobe   = host_strobe_queue.pop_front();
        beat_address  = write_address & ~64'(BEAT_BYTES - 1);
        for (int half = 0; half < BEAT_BYTES / CQE_BYTES; half++) begin
          if (beat_strobe[half*CQE_BYTES+:CQE_BYTES] != '1 ||
              !in_cq_ring(beat_address + 64'(half * CQE_BYTES))) begin
            continue;
          end
          cqe  = beat_data[half*CQE_BYTES*8+:CQE_BYTES*8];
          foreach (cq_reg[cqn]) begin
            if (beat_address + 64'(half * CQE_BYTES) >= cq_reg[cqn].base &&
                beat_address + 64'(half * CQE_BYTES) <
                cq_reg[cqn].base + 64'(cq_reg[cqn].entries) * CQE_BYTES) begin
              cq_reg[cqn].written++;
              if (((cq_reg[cqn].written - cq_reg[cqn].consumer) % 65536) >=
                  cq_reg[cqn].entries) begin
                cq_overflow_reg = 1'b1;
              end
            end
          end
          if (cqe[66]) begin
            continue;
          end
          cqes_checked_reg++;
          kind = cqe[64] ? 1 : 0;
          qpn  = int'(cqe[23:0]);
          if (next_index_reg[kind].exists(qpn) && !cq_overflow_reg) begin
            if (kind == 0 || flushing_reg.exists(qpn)) begin
              gap = (cqe[63:48] != next_index_reg[kind][qpn]);
            end else begin
              gap = (16'(cqe[63:48] - next_index_reg[kind][qpn]) >= 16'(SQ_WINDOW));
            end
            if (gap) begin
              cqe_order_bad    = 1'b1;
              cqe_bad_qpn      = cqe[23:0];
              cqe_bad_index    = cqe[63:48];
              cqe_bad_expected = next_index_reg[kind][qpn];
            end
          end
          next_index_reg[kind][qpn] = cqe[63:48] + 16'd1;
          if (kind == 1 && cqe[47:40] != 8'd0) begin
            flushing_reg[qpn] = 1'b1;
          end
        end
      end
    end
  end

  final begin
    $display("%m: %0d request frames and %0d CQEs checked at the ports", requests_checked_reg,
             cqes_checked_reg);
    $display("%m: longest receive stall against a valid beat %0d cycles, limit %0d",
             rx_stall_longest_reg, RX_STALL_LIMIT);
    $display("%m: longest receive stall against a response beat %0d cycles",
             rx_response_stall_longest_reg);
    $display("%m: %0d NAKs followed to the transmit port, %0d resends seen at their PSN",
             naks_followed_reg, rewinds_checked_reg);
    $display("%m: %0d RNR NAKs taken while paused for an earlier one", rnr_ignored_reg);
  end

  cqe_once_in_post_order :
  assert property (@(posedge clk) disable iff (rst) !cqe_order_bad)
  else $error("dn_rnic: QP %0d completes WQE %0d where WQE %0d is the next it may complete",
              cqe_bad_qpn, cqe_bad_index, cqe_bad_expected);

endmodule

bind dn_rnic dn_rnic_chk dn_rnic_chk_inst (
    .clk             (clk),
    .rst             (rst),
    .engine_init_done(engine_init_done),
    .fatal           (fatal),
    .s_axil_awvalid  (s_axil_awvalid),
    .s_axil_awready  (s_axil_awready),
    .s_axil_awaddr   (s_axil_awaddr),
    .s_axil_wvalid   (s_axil_wvalid),
    .s_axil_wready   (s_axil_wready),
    .s_axil_wdata    (s_axil_wdata),
    .s_axil_bvalid   (s_axil_bvalid),
    .s_axil_arready  (s_axil_arready),
    .s_axil_rvalid   (s_axil_rvalid),
    .m_axi_awvalid   (m_axi_awvalid),
    .m_axi_awready   (m_axi_awready),
    .m_axi_awaddr    (m_axi_awaddr),
    .m_axi_awlen     (m_axi_awlen),
    .m_axi_awsize    (m_axi_awsize),
    .m_axi_wvalid    (m_axi_wvalid),
    .m_axi_wready    (m_axi_wready),
    .m_axi_wdata     (m_axi_wdata),
    .m_axi_wstrb     (m_axi_wstrb),
    .m_axi_bready    (m_axi_bready),
    .m_axi_arvalid   (m_axi_arvalid),
    .m_axi_arready   (m_axi_arready),
    .m_axi_arid      (m_axi_arid),
    .m_axi_araddr    (m_axi_araddr),
    .m_axi_arlen     (m_axi_arlen),
    .m_axi_arsize    (m_axi_arsize),
    .m_axi_rvalid    (m_axi_rvalid),
    .m_axi_rready    (m_axi_rready),
    .m_axi_rid       (m_axi_rid),
    .m_axi_rdata     (m_axi_rdata),
    .m_axis_tx_tvalid(m_axis_tx_tvalid),
    .m_axis_tx_tready(m_axis_tx_tready),
    .m_axis_tx_tdata (m_axis_tx_tdata),
    .m_axis_tx_tkeep (m_axis_tx_tkeep),
    .m_axis_tx_tlast (m_axis_tx_tlast),
    .s_axis_rx_tvalid(s_axis_rx_tvalid),
    .s_axis_rx_tready(s_axis_rx_tready),
    .s_axis_rx_tdata (s_axis_rx_tdata),
    .s_axis_rx_tkeep (s_axis_rx_tkeep),
    .s_axis_rx_tlast (s_axis_rx_tlast),
    .s_axis_rx_tuser (s_axis_rx_tuser),
    .qpc_cmd_done    (cmd_done[`DN_CMDU_QPC]),
    .qpc_cmd_status  (cmd_status[8*`DN_CMDU_QPC+:8])
);
