// ----------------------------------------------------------------------------
// dn_resp_place.v
// Placement sequencer for WRITE and SEND packets
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_resp_place #(
    parameter SRQ_EN = 1
) (
    input wire clk,
    input wire rst,

    // head request
    input wire                   s_request_valid,
    // the packet record is shared with the ring write and the release
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`DN_RXPKT_W-1:0] s_request_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                   s_request_drop,

    // connection segment, fixed latency 2
    output wire                      m_rconn_valid,
    input  wire                      m_rconn_ready,
    output wire [ `DN_SLOTREQ_W-1:0] m_rconn_data,
    input  wire                      s_rconn_rsp_valid,
    // placement reads the PD, the receive CQ and the queue fields
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`DN_QPC_CONN_W-1:0] s_rconn_rsp_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // shared receive queue table, one cycle
    output wire                   srq_read,
    output wire [ `DN_SRQN_W-1:0] srq_number,
    input  wire [`DN_HADDR_W-1:6] srq_base,
    input  wire [            3:0] srq_log,

    // key checks
    output wire                  m_pkey_valid,
    input  wire                  m_pkey_ready,
    output wire [`DN_KREQ_W-1:0] m_pkey_data,
    input  wire                  s_pkey_rsp_valid,
    // one check is outstanding at a time, so the tag is not compared
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`DN_KRSP_W-1:0] s_pkey_rsp_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // receive WQE read
    output wire                   m_fetch_valid,
    input  wire                   m_fetch_ready,
    output wire [`DN_HADDR_W-1:7] m_fetch_line,
    input  wire                   s_fetch_valid,
    input  wire [ `DN_DATA_W-1:0] s_fetch_data,
    input  wire                   s_fetch_error,

    // pieces to the write engine
    output wire                    m_piece_valid,
    input  wire                    m_piece_ready,
    output wire [`DN_RX_PID_W-1:0] m_piece_pid,
    output wire [            12:0] m_piece_source,
    output wire [ `DN_HADDR_W-1:0] m_piece_address,
    output wire [            12:0] m_piece_length,
    input  wire                    writer_idle,

    // resource ring write
    output wire m_ring_valid,
    input  wire m_ring_ready,

    // packet finished
    output wire                 m_release_valid,
    input  wire                 m_release_ready,
    output wire                 m_release_dropped,
    output wire [          1:0] m_release_error,
    output wire [`DN_CQN_W-1:0] m_release_cqn
);

  // ==========================================================================
  // Steps and error kinds
  // ==========================================================================
  localparam STEP_W = 4;
  localparam STEP_IDLE = 4'd0;
  localparam STEP_CONN = 4'd1;
  localparam STEP_ADDRESS = 4'd2;
  localparam STEP_FETCH = 4'd3;
  localparam STEP_FETCH_WAIT = 4'd4;
  localparam STEP_SUMS = 4'd5;
  localparam STEP_TOTAL = 4'd6;
  localparam STEP_LOCATE = 4'd7;
  localparam STEP_SPAN = 4'd8;
  localparam STEP_KEY = 4'd9;
  localparam STEP_KEY_WAIT = 4'd10;
  localparam STEP_WRITE = 4'd11;
  localparam STEP_RING = 4'd12;
  localparam STEP_RELEASE = 4'd13;

  localparam ERROR_NONE = 2'd0;
  localparam ERROR_LENGTH = 2'd1;
  localparam ERROR_ACCESS = 2'd2;
  localparam ERROR_HOST = 2'd3;

  localparam SGES = 4;

  // RQ ring address above its 64-byte alignment in the connection segment
  localparam RQ_ADDR_HIGH = 127;
  localparam RQ_ADDR_LOW = 70;
  localparam KS_W = 3;
  localparam SUM_W = `DN_LEN_W + 2;

  // ==========================================================================
  // Request fields
  // ==========================================================================
  wire [7:0] op = s_request_data[`DN_RXPKT_OPCODE];
  wire op_write = (op >= `DN_OP_WRITE_FIRST) & (op <= `DN_OP_WRITE_ONLY_IMM);
  wire op_send = (op <= `DN_OP_SEND_ONLY_IMM);
  wire op_read = (op == `DN_OP_READ_REQ);
  wire op_atomic = (op == `DN_OP_CMP_SWAP) | (op == `DN_OP_FETCH_ADD);
  wire is_new = (s_request_data[`DN_RXPKT_CLASS] == `DN_RXC_NEW);
  wire [12:0] payload = s_request_data[`DN_RXPKT_PAYLOAD_LEN];
  wire [`DN_LEN_W-1:0] message_offset = s_request_data[`DN_RXPKT_MSG_OFFSET];
  wire [`DN_IDX_W-1:0] rwqe_index = s_request_data[`DN_RXPKT_RQ_INDEX];
  wire request_srq = (SRQ_EN != 0) & s_request_data[`DN_RXPKT_SRQ];

  // ==========================================================================
  // Sequencer state
  // ==========================================================================
  reg [STEP_W-1:0] step_reg;
  reg [`DN_HADDR_W-1:0] va_reg;
  reg [12:0] left_reg;
  reg [`DN_LEN_W-1:0] span_reg;
  reg [12:0] source_reg;
  reg [`DN_PD_W-1:0] pd_reg;
  reg [`DN_CQN_W-1:0] cqn_reg;
  reg [`DN_HADDR_W-1:6] rq_base_reg;
  reg [3:0] rq_log_reg;
  reg [`DN_KEY_W-1:0] key_reg;
  reg local_reg;
  reg [1:0] error_reg;
  reg dropped_reg;
  reg [`DN_HADDR_W-1:0] key_pa_reg;
  reg [21:0] page_left_reg;
  reg [`DN_HADDR_W-1:6] fetch_address_reg;
  reg [`DN_RWQE_W-1:0] rwqe_reg;
  reg [1:0] sge_reg;

  // receive WQE lists: a zero length ends the list
  wire [`DN_HADDR_W-1:0] sge_address[0:SGES-1];
  wire [`DN_LEN_W-1:0] sge_length[0:SGES-1];
  wire [`DN_KEY_W-1:0] sge_key[0:SGES-1];
  wire [SGES-1:0] sge_present;

  genvar sge;
  generate
    for (sge = 0; sge < SGES; sge = sge + 1) begin : g_sge
      wire [`DN_WQE_SGE_W-1:0] entry = rwqe_reg[sge*`DN_WQE_SGE_W+:`DN_WQE_SGE_W];
      if (sge == 0) begin : g_first
        assign sge_present[sge] = (entry[`DN_SGE_LEN] != {`DN_LEN_W{1'b0}});
      end else begin : g_next
        assign sge_present[sge] = sge_present[sge-1] & (entry[`DN_SGE_LEN] != {`DN_LEN_W{1'b0}});
      end
      assign sge_address[sge] = entry[`DN_SGE_ADDR];
      assign sge_length[sge]  = sge_present[sge] ? entry[`DN_SGE_LEN] : {`DN_LEN_W{1'b0}};
      assign sge_key[sge]     = entry[`DN_SGE_LKEY];
    end
  endgenerate

  // ==========================================================================
  // Receive WQE location of the packet's first byte
  // ==========================================================================
  // Three steps: pair sums, prefix sums and total, then the compare and the
  // offset within the chosen SGE, so no step chains more than one adder.
  reg [SUM_W-1:0] sum_low_reg;
  reg [SUM_W-1:0] sum_high_reg;
  reg [SUM_W-1:0] prefix_1_reg;
  reg [SUM_W-1:0] prefix_2_reg;
  reg [SUM_W-1:0] prefix_3_reg;
  reg [SUM_W-1:0] total_reg;
  reg [SUM_W-1:0] end_reg;
  reg [`DN_LEN_W-1:0] sge_offset_reg;

  wire [SUM_W-1:0] offset_wide = {2'b00, message_offset};
  wire past_1 = offset_wide >= prefix_1_reg;
  wire past_2 = offset_wide >= prefix_2_reg;
  wire past_3 = offset_wide >= prefix_3_reg;
  // a prefix that the offset passes is below 2^32, so 32 bits hold the rest
  wire [`DN_LEN_W-1:0] into_1 = message_offset - prefix_1_reg[`DN_LEN_W-1:0];
  wire [`DN_LEN_W-1:0] into_2 = message_offset - prefix_2_reg[`DN_LEN_W-1:0];
  wire [`DN_LEN_W-1:0] into_3 = message_offset - prefix_3_reg[`DN_LEN_W-1:0];
  wire [1:0] locate_sge = past_3 ? 2'd3 : past_2 ? 2'd2 : past_1 ? 2'd1 : 2'd0;
  wire [`DN_LEN_W-1:0] locate_offset = past_3 ? into_3 : past_2 ? into_2 : past_1 ? into_1 :
                                                                               message_offset;
  wire too_long = end_reg > total_reg;

  // bytes of this packet that fall into the current SGE
  wire [`DN_LEN_W-1:0] sge_room = sge_length[sge_reg] - sge_offset_reg;
  wire [`DN_LEN_W-1:0] left_wide = {{(`DN_LEN_W - 13) {1'b0}}, left_reg};
  wire [`DN_LEN_W-1:0] sge_span = (sge_room < left_wide) ? sge_room : left_wide;

  // ==========================================================================
  // Key check of the next piece
  // ==========================================================================
  reg [`DN_KREQ_W-1:0] key_request;

  always @* begin
    key_request = {`DN_KREQ_W{1'b0}};
    key_request[`DN_KREQ_KEY] = key_reg;
    key_request[`DN_KREQ_VA] = va_reg;
    key_request[`DN_KREQ_LEN] = span_reg;
    key_request[`DN_KREQ_ACCESS] = local_reg ? (4'd1 << `DN_ACC_LOCAL_WRITE)
                                             : (4'd1 << `DN_ACC_REM_WRITE);
    key_request[`DN_KREQ_PD] = pd_reg;
    key_request[`DN_KREQ_TAG] = {8'd0, s_request_data[`DN_RXPKT_PID]};
    key_request[`DN_KREQ_REMOTE] = ~local_reg;
  end

  assign m_pkey_valid = (step_reg == STEP_KEY);
  assign m_pkey_data  = key_request;

  wire [`DN_LEN_W-1:0] page_wide = {{(`DN_LEN_W - 22) {1'b0}}, page_left_reg};
  wire [         12:0] piece_length = (page_wide < span_reg) ? page_left_reg[12:0] : span_reg[12:0];
  wire [     KS_W-1:0] key_status = s_pkey_rsp_data[`DN_KRSP_STATUS];

  // ==========================================================================
  // Step control
  // ==========================================================================
  assign m_rconn_valid     = s_request_valid & (step_reg == STEP_IDLE);
  assign m_rconn_data      = s_request_data[`DN_RXPKT_CSLOT];

  assign srq_read          = (step_reg == STEP_CONN) & s_rconn_rsp_valid;
  assign srq_number        = s_rconn_rsp_data[`DN_QPC_SRQN];

  assign m_fetch_valid     = (step_reg == STEP_FETCH);
  assign m_fetch_line      = fetch_address_reg[`DN_HADDR_W-1:7];

  assign m_piece_valid     = (step_reg == STEP_WRITE);
  assign m_piece_pid       = s_request_data[`DN_RXPKT_PID];
  assign m_piece_source    = source_reg;
  assign m_piece_address   = key_pa_reg;
  assign m_piece_length    = piece_length;

  assign m_ring_valid      = (step_reg == STEP_RING);

  assign m_release_valid   = (step_reg == STEP_RELEASE) & writer_idle;
  assign m_release_dropped = dropped_reg;
  assign m_release_error   = error_reg;
  assign m_release_cqn     = cqn_reg;

  wire piece_fire = m_piece_valid & m_piece_ready;
  wire [12:0] left_after = left_reg - piece_length;
  wire [`DN_LEN_W-1:0] span_after = span_reg - {{(`DN_LEN_W - 13) {1'b0}}, piece_length};

  // receive WQE address, ring index masked to the ring size
  wire [`DN_HADDR_W-1:6] queue_base = request_srq ? srq_base : rq_base_reg;
  wire [3:0] queue_log = request_srq ? srq_log : rq_log_reg;
  wire [`DN_IDX_W-1:0] index_mask = ~({`DN_IDX_W{1'b1}} << queue_log);
  wire [`DN_IDX_W-1:0] ring_index = rwqe_index & index_mask;
  wire [`DN_HADDR_W-1:6] rwqe_address = queue_base +
                                        {{(`DN_HADDR_W - `DN_IDX_W - 6) {1'b0}}, ring_index};

  always @(posedge clk) begin
    if (rst) begin
      step_reg    <= STEP_IDLE;
      error_reg   <= ERROR_NONE;
      dropped_reg <= 1'b0;
    end else begin
      case (step_reg)
        STEP_IDLE: begin
          if (s_request_valid & m_rconn_ready) begin
            step_reg  <= STEP_CONN;
            error_reg <= ERROR_NONE;
          end
        end
        STEP_CONN: begin
          if (s_rconn_rsp_valid) begin
            dropped_reg <= s_request_drop;
            if (s_request_drop | ~(is_new | op_read)) begin
              step_reg <= STEP_RELEASE;
            end else if (op_write & (payload != 13'd0)) begin
              step_reg <= STEP_KEY;
            end else if (op_send) begin
              step_reg <= STEP_ADDRESS;
            end else if (op_read | op_atomic) begin
              step_reg <= STEP_RING;
            end else begin
              step_reg <= STEP_RELEASE;
            end
          end
        end
        STEP_ADDRESS: begin
          step_reg <= STEP_FETCH;
        end
        STEP_FETCH: begin
          if (m_fetch_ready) begin
            step_reg <= STEP_FETCH_WAIT;
          end
        end
        STEP_FETCH_WAIT: begin
          if (s_fetch_valid) begin
            if (s_fetch_error) begin
              error_reg <= ERROR_HOST;
              step_reg  <= STEP_RELEASE;
            end else begin
              step_reg <= STEP_SUMS;
            end
          end
        end
        STEP_SUMS: begin
          step_reg <= STEP_TOTAL;
        end
        STEP_TOTAL: begin
          step_reg <= STEP_LOCATE;
        end
        STEP_LOCATE: begin
          if (too_long) begin
            error_reg <= ERROR_LENGTH;
            step_reg  <= STEP_RELEASE;
          end else if (payload == 13'd0) begin
            step_reg <= STEP_RELEASE;
          end else begin
            step_reg <= STEP_SPAN;
          end
        end
        STEP_SPAN: begin
          step_reg <= STEP_KEY;
        end
        STEP_KEY: begin
          if (m_pkey_ready) begin
            step_reg <= STEP_KEY_WAIT;
          end
        end
        STEP_KEY_WAIT: begin
          if (s_pkey_rsp_valid) begin
            if (key_status == `DN_KS_RETRY) begin
              step_reg <= STEP_KEY;
            end else if (key_status == `DN_KS_HOST_ERR) begin
              error_reg <= ERROR_HOST;
              step_reg  <= STEP_RELEASE;
            end else if (key_status != `DN_KS_OK) begin
              error_reg <= ERROR_ACCESS;
              step_reg  <= STEP_RELEASE;
            end else begin
              step_reg <= STEP_WRITE;
            end
          end
        end
        STEP_WRITE: begin
          if (piece_fire) begin
            if (left_after == 13'd0) begin
              step_reg <= STEP_RELEASE;
            end else if (span_after == {`DN_LEN_W{1'b0}}) begin
              step_reg <= STEP_SPAN;
            end else begin
              step_reg <= STEP_KEY;
            end
          end
        end
        STEP_RING: begin
          if (m_ring_ready) begin
            step_reg <= STEP_RELEASE;
          end
        end
        STEP_RELEASE: begin
          if (m_release_valid & m_release_ready) begin
            step_reg <= STEP_IDLE;
          end
        end
        default: begin
          step_reg <= STEP_IDLE;
        end
      endcase
    end
  end

  // ==========================================================================
  // Datapath
  // ==========================================================================
  always @(posedge clk) begin
    if (step_reg == STEP_CONN && s_rconn_rsp_valid) begin
      va_reg      <= s_request_data[`DN_RXPKT_RADDR] + {32'd0, message_offset};
      left_reg    <= payload;
      span_reg    <= {{(`DN_LEN_W - 13) {1'b0}}, payload};
      source_reg  <= {1'b0, s_request_data[`DN_RXPKT_PAYLOAD_OFF]};
      key_reg     <= s_request_data[`DN_RXPKT_RKEY];
      local_reg   <= op_send;
      pd_reg      <= s_rconn_rsp_data[`DN_QPC_PD];
      cqn_reg     <= s_rconn_rsp_data[`DN_QPC_RCQN];
      rq_base_reg <= s_rconn_rsp_data[RQ_ADDR_HIGH:RQ_ADDR_LOW];
      rq_log_reg  <= s_rconn_rsp_data[`DN_QPC_RQ_LOG];
      sge_reg     <= 2'd0;
    end

    if (step_reg == STEP_ADDRESS) begin
      fetch_address_reg <= rwqe_address;
    end

    if (step_reg == STEP_FETCH_WAIT && s_fetch_valid) begin
      rwqe_reg <= fetch_address_reg[6] ? s_fetch_data[`DN_DATA_W-1:`DN_RWQE_W]
                                       : s_fetch_data[`DN_RWQE_W-1:0];
    end

    if (step_reg == STEP_SUMS) begin
      sum_low_reg  <= {2'b00, sge_length[0]} + {2'b00, sge_length[1]};
      sum_high_reg <= {2'b00, sge_length[2]} + {2'b00, sge_length[3]};
      end_reg      <= offset_wide + {{(SUM_W - 13) {1'b0}}, payload};
    end

    if (step_reg == STEP_TOTAL) begin
      prefix_1_reg <= {2'b00, sge_length[0]};
      prefix_2_reg <= sum_low_reg;
      prefix_3_reg <= sum_low_reg + {2'b00, sge_length[2]};
      total_reg    <= sum_low_reg + sum_high_reg;
    end

    if (step_reg == STEP_LOCATE) begin
      sge_reg        <= locate_sge;
      sge_offset_reg <= locate_offset;
    end

    // next SGE, or the first one after the locate step
    if (step_reg == STEP_SPAN) begin
      va_reg   <= sge_address[sge_reg] + {32'd0, sge_offset_reg};
      span_reg <= sge_span;
      key_reg  <= sge_key[sge_reg];
    end

    if (step_reg == STEP_KEY_WAIT && s_pkey_rsp_valid) begin
      key_pa_reg    <= s_pkey_rsp_data[`DN_KRSP_PA];
      page_left_reg <= s_pkey_rsp_data[`DN_KRSP_PAGE_LEFT];
    end

    if (piece_fire) begin
      va_reg     <= va_reg + {51'd0, piece_length};
      left_reg   <= left_after;
      span_reg   <= span_after;
      source_reg <= source_reg + piece_length;
      if (span_after == {`DN_LEN_W{1'b0}}) begin
        sge_reg        <= sge_reg + 2'd1;
        sge_offset_reg <= {`DN_LEN_W{1'b0}};
      end
    end
  end

endmodule
