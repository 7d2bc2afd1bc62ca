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
    input logic                       m_axi_rready,
    input logic                       m_axis_tx_tvalid,
    input logic                       m_axis_tx_tready,
    input logic [     `DN_DATA_W-1:0] m_axis_tx_tdata,
    input logic [     `DN_KEEP_W-1:0] m_axis_tx_tkeep,
    input logic                       m_axis_tx_tlast,
    input logic                       s_axis_rx_tvalid,
    input logic                       s_axis_rx_tready,
    input logic [     `DN_DATA_W-1:0] s_axis_rx_tdata,
    input logic                       s_axis_rx_tlast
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
  // frame may wait longer, for reliability to free the response reserve.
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
  logic        rx_response_reg;
  int unsigned rx_stall_reg;
  int unsigned rx_stall_longest_reg = 0;
  int unsigned rx_response_stall_longest_reg = 0;

  wire rx_held_response = rx_first_reg ? response_frame(s_axis_rx_tdata) : rx_response_reg;

  always @(posedge clk) begin
    if (rst) begin
      rx_first_reg    <= 1'b1;
      rx_response_reg <= 1'b0;
    end else if (s_axis_rx_tvalid && s_axis_rx_tready) begin
      rx_first_reg <= s_axis_rx_tlast;
      if (rx_first_reg) begin
        rx_response_reg <= response_frame(s_axis_rx_tdata);
      end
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
  // indices at zero. A QP_CREATE or QP_MODIFY, which may set the send PSN
  // or the path MTU, starts the PSN check of every QP afresh, because the
  // frames name the peer QP and not the local one.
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
  // PSN per response packet, so its count needs the path MTU, which the
  // first or middle packets of the QP's messages show. Until one is seen,
  // the next new PSN after a READ is one of five.
  localparam int TX_BTH_V4 = 42;
  localparam int TX_BTH_V6 = 62;
  localparam int BTH_BYTES = 12;
  localparam int RETH_BYTES = 16;
  localparam int ICRC_BYTES = 4;
  localparam int PSN_WINDOW = 1 << 23;

  typedef struct {
    logic [23:0] next_new;
    bit          exact;
    logic [23:0] read_first;
    logic [31:0] read_length;
    int unsigned mtu;
  } tx_qp_t;

  tx_qp_t      tx_qp_reg[int unsigned];
  bit          tx_in_frame_reg;
  int unsigned tx_bytes_reg;
  int unsigned tx_bth_reg;
  logic [7:0]  tx_opcode_reg;
  logic [23:0] tx_dqpn_reg;
  logic [23:0] tx_psn_reg;
  logic [31:0] tx_dmalen_reg;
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
  bit          tx_roce;
  always_comb begin
    if (tx_in_frame_reg) begin
      tx_bth    = tx_bth_reg;
      tx_opcode = tx_opcode_reg;
      tx_dqpn   = tx_dqpn_reg;
      tx_psn    = tx_psn_reg;
      tx_dmalen = tx_dmalen_reg;
      tx_roce   = tx_roce_reg;
    end else begin
      tx_bth    = ({tx_byte(12), tx_byte(13)} == 16'h86DD) ? TX_BTH_V6 : TX_BTH_V4;
      tx_opcode = tx_byte(tx_bth);
      tx_dqpn   = {tx_byte(tx_bth + 5), tx_byte(tx_bth + 6), tx_byte(tx_bth + 7)};
      tx_psn    = {tx_byte(tx_bth + 9), tx_byte(tx_bth + 10), tx_byte(tx_bth + 11)};
      tx_dmalen = {tx_byte(tx_bth + 24), tx_byte(tx_bth + 25), tx_byte(tx_bth + 26),
                   tx_byte(tx_bth + 27)};
      tx_roce   = ({tx_byte(12), tx_byte(13)} inside {16'h0800, 16'h86DD});
    end
  end

  wire tx_request_end = tx_take && m_axis_tx_tlast && tx_roce && is_request(tx_opcode);

  // Verdict on the frame whose last beat is taken this cycle
  bit          tx_psn_ok;
  bit          tx_window_ok;
  int unsigned tx_mtu_seen;
  always_comb begin
    tx_psn_ok    = 1'b1;
    tx_window_ok = 1'b1;
    tx_mtu_seen  = 0;
    if (tx_request_end) begin
      if (tx_opcode inside {8'h00, 8'h01, 8'h06, 8'h07}) begin
        tx_mtu_seen = tx_bytes_reg + tx_beat_bytes - tx_bth - BTH_BYTES - ICRC_BYTES -
            ((tx_opcode == 8'h06) ? RETH_BYTES : 0);
      end
      if (tx_qp_reg.exists(int'(tx_dqpn))) begin
        tx_psn_ok = psn_before_new(tx_qp_reg[int'(tx_dqpn)], tx_psn, tx_window_ok);
      end
    end
  end

  // 1 when psn is the next new PSN or one taken before inside the window
  function automatic bit psn_before_new(tx_qp_t qp, logic [23:0] psn, output bit in_window);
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
    distance  = psn_diff(psn, qp.read_first + 24'(packets_of(qp.read_length, 4096)));
    in_window = (distance > -PSN_WINDOW);
    return distance < 0;
  endfunction

  // Next new PSN after a frame the verdict let pass
  function automatic tx_qp_t tx_advance(tx_qp_t qp, bit known, logic [7:0] opcode,
                                        logic [23:0] psn, logic [31:0] dmalen,
                                        int unsigned mtu_seen);
    tx_qp_t      next;
    logic [23:0] last;
    bit          taken_before;
    next = qp;
    if (mtu_seen != 0) begin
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
      end
      tx_in_frame_reg <= !m_axis_tx_tlast;
      tx_bytes_reg    <= m_axis_tx_tlast ? 0 : tx_bytes_reg + tx_beat_bytes;
    end
    if (tx_request_end) begin
      requests_checked_reg++;
    end
    if (tx_request_end && tx_psn_ok) begin
      known = tx_qp_reg.exists(int'(tx_dqpn));
      if (known) begin
        qp = tx_qp_reg[int'(tx_dqpn)];
      end else begin
        qp = '{next_new: tx_psn, exact: 1'b1, read_first: 24'd0, read_length: 32'd0, mtu: 0};
      end
      tx_qp_reg[int'(tx_dqpn)] = tx_advance(qp, known, tx_opcode, tx_psn, tx_dmalen,
                                            tx_mtu_seen);
    end
  endtask

  tx_psn_no_gap :
  assert property (@(posedge clk) disable iff (rst)
      tx_request_end |-> tx_psn_ok)
  else $error("dn_rnic: request to QP %0d skips new PSNs with PSN %06x", tx_dqpn, tx_psn);

  tx_psn_in_window :
  assert property (@(posedge clk) disable iff (rst)
      tx_request_end |-> tx_window_ok)
  else $error("dn_rnic: request to QP %0d resends PSN %06x, outside the window of rule R1",
              tx_dqpn, tx_psn);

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
      next_index_reg[0].delete();
      next_index_reg[1].delete();
      flushing_reg.delete();
      cq_overflow_reg = 1'b0;
      tx_qp_reg.delete();
      tx_in_frame_reg <= 1'b0;
      tx_bytes_reg    <= 0;
    end else begin
      tx_update();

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
        end else if (address == REG_CMD_OP) begin
          case (int'(data[3:0]))
            CMD_QP_CREATE: begin
              next_index_reg[0][int'(command_arg_reg[0][23:0])] = 16'd0;
              next_index_reg[1][int'(command_arg_reg[0][23:0])] = 16'd0;
              flushing_reg.delete(int'(command_arg_reg[0][23:0]));
              tx_qp_reg.delete();
            end
            CMD_QP_MODIFY: tx_qp_reg.delete();
            CMD_QP_DESTROY: begin
              next_index_reg[0].delete(int'(command_arg_reg[0][23:0]));
              next_index_reg[1].delete(int'(command_arg_reg[0][23:0]));
              flushing_reg.delete(int'(command_arg_reg[0][23:0]));
            end
            CMD_CQ_CREATE: begin
              cq_reg[int'(command_arg_reg[0])] = '{
                  base: {command_arg_reg[2], command_arg_reg[1]},
                  entries: 1 << command_arg_reg[3][3:0],
                  written: 0,
                  consumer: 0
              };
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
    .m_axi_rready    (m_axi_rready),
    .m_axis_tx_tvalid(m_axis_tx_tvalid),
    .m_axis_tx_tready(m_axis_tx_tready),
    .m_axis_tx_tdata (m_axis_tx_tdata),
    .m_axis_tx_tkeep (m_axis_tx_tkeep),
    .m_axis_tx_tlast (m_axis_tx_tlast),
    .s_axis_rx_tvalid(s_axis_rx_tvalid),
    .s_axis_rx_tready(s_axis_rx_tready),
    .s_axis_rx_tdata (s_axis_rx_tdata),
    .s_axis_rx_tlast (s_axis_rx_tlast)
);
