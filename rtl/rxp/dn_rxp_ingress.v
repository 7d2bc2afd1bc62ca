// ----------------------------------------------------------------------------
// dn_rxp_ingress.v
// Frame intake, header parse, admission and ICRC feed
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_rxp_ingress #(
    parameter RESP_RESERVE = 16,
    parameter REFUSE_CELLS = 8
) (
    input wire clk,
    input wire rst,
    input wire enable,

    // stream from the MAC
    input  wire                  s_axis_rx_tvalid,
    output wire                  s_axis_rx_tready,
    input  wire [`DN_DATA_W-1:0] s_axis_rx_tdata,
    input  wire [`DN_KEEP_W-1:0] s_axis_rx_tkeep,
    input  wire                  s_axis_rx_tlast,
    input  wire                  s_axis_rx_tuser,

    // cell allocator
    input  wire                     cell_available,
    output wire                     cell_take,
    input  wire [`DN_RX_CELL_W-1:0] alloc_cell,
    input  wire [  `DN_RX_CELL_W:0] free_count,

    // buffer row write
    output wire                     m_row_valid,
    input  wire                     m_row_ready,
    output wire [`DN_RX_CELL_W-1:0] m_row_cell,
    output wire [              1:0] m_row_slot,
    output wire [   `DN_DATA_W-1:0] m_row_data,

    // cell list of a stored frame
    output reg                                      m_list_valid,
    output reg [                  `DN_RX_PID_W-1:0] m_list_pid,
    output reg [`DN_RX_PKT_CELLS*`DN_RX_CELL_W-1:0] m_list_cells,
    output reg [                               4:0] m_list_count,

    // chain link between consecutive cells
    output reg                     m_link_valid,
    output reg [`DN_RX_CELL_W-1:0] m_link_cell,
    output reg [`DN_RX_CELL_W-1:0] m_link_next,

    // parsed descriptor
    output reg                    m_desc_valid,
    output reg [`DN_RX_PID_W-1:0] m_desc_pid,
    output reg [ `DN_RXPKT_W-1:0] m_desc_data,

    // park entry of a stored frame, taken at its first beat
    output reg                    m_start_valid,
    output reg [`DN_RX_PID_W-1:0] m_start_pid,
    output reg [   `DN_QPN_W-1:0] m_start_qpn,
    output reg                    m_start_response,
    output reg                    m_start_refused,

    // rkey touch of a parsed request
    output reg                  m_touch_valid,
    output reg [`DN_KREQ_W-1:0] m_touch_data,

    // stored frame end, ICRC checked
    output wire                    m_end_valid,
    output wire [`DN_RX_PID_W-1:0] m_end_pid,
    output wire                    m_end_parked,
    output wire [             2:0] m_end_drop,

    // counter pulses
    output reg frame_event,
    output reg nonroce_event,
    output reg full_event
);

  // ==========================================================================
  // Sizes and encodings
  // ==========================================================================
  localparam LIST_W = `DN_RX_PKT_CELLS * `DN_RX_CELL_W;
  localparam MAX_BEATS = `DN_RX_CELL_ROWS * `DN_RX_PKT_CELLS;
  localparam MAX_BYTES = `DN_RX_PKT_CELLS * `DN_RX_CELL_BYTES;
  localparam LEN_W = 14;
  localparam ETH_BYTES = `DN_ETH_HDR_BYTES;
  localparam UDP4_OFFSET = `DN_ETH_HDR_BYTES + `DN_IPV4_HDR_BYTES;
  localparam UDP6_OFFSET = `DN_ETH_HDR_BYTES + `DN_IPV6_HDR_BYTES;
  localparam EXT_OFFSET = `DN_UDP_HDR_BYTES + `DN_BTH_BYTES;
  localparam PSEUDO_START = 6;
  localparam [31:0] ATOMIC_BYTES = 32'd8;

  localparam DROP_NONE = 3'd0;
  localparam DROP_ICRC = 3'd1;
  localparam DROP_MAC = 3'd2;
  localparam DROP_FORMAT = 3'd3;
  localparam DROP_QP = 3'd4;

  // ==========================================================================
  // Intake register
  // ==========================================================================
  reg                   beat_valid_reg;
  reg  [`DN_DATA_W-1:0] beat_data_reg;
  reg  [`DN_KEEP_W-1:0] beat_keep_reg;
  reg                   beat_last_reg;
  reg                   beat_user_reg;
  wire                  beat_advance;

  assign s_axis_rx_tready = enable & (~beat_valid_reg | beat_advance);

  always @(posedge clk) begin
    if (rst) begin
      beat_valid_reg <= 1'b0;
    end else if (s_axis_rx_tready) begin
      beat_valid_reg <= s_axis_rx_tvalid;
    end
  end

  always @(posedge clk) begin
    if (s_axis_rx_tready & s_axis_rx_tvalid) begin
      beat_data_reg <= s_axis_rx_tdata;
      beat_keep_reg <= s_axis_rx_tkeep;
      beat_last_reg <= s_axis_rx_tlast;
      beat_user_reg <= s_axis_rx_tuser;
    end
  end

  // ==========================================================================
  // Header parse of the first beat
  // ==========================================================================
  function [7:0] byte_at;
    input [`DN_DATA_W-1:0] data;
    input integer index;
    begin
      byte_at = data[8*index+:8];
    end
  endfunction

  wire [15:0] ethertype = {byte_at(beat_data_reg, 12), byte_at(beat_data_reg, 13)};
  wire is_ipv4 = (ethertype == `DN_ETHERTYPE_IPV4) & (byte_at(
      beat_data_reg, 14
  ) == 8'h45) & (byte_at(
      beat_data_reg, 23
  ) == `DN_IP_PROTO_UDP);
  wire is_ipv6 = (ethertype == `DN_ETHERTYPE_IPV6) & (beat_data_reg[8*14+4+:4] == 4'h6) & (byte_at(
      beat_data_reg, 20
  ) == `DN_IP_PROTO_UDP);

  // header aligned to the UDP header
  wire [`DN_DATA_W-1:0] udp_hdr = is_ipv6 ? (beat_data_reg >> (8 * UDP6_OFFSET))
                                          : (beat_data_reg >> (8 * UDP4_OFFSET));

  wire [15:0] ip_length = is_ipv6 ? {byte_at(
      beat_data_reg, 18
  ), byte_at(
      beat_data_reg, 19
  )} : {byte_at(
      beat_data_reg, 16
  ), byte_at(
      beat_data_reg, 17
  )};
  wire [15:0] udp_port = {byte_at(udp_hdr, 2), byte_at(udp_hdr, 3)};
  wire [7:0] opcode = byte_at(udp_hdr, 8);
  // the migration request is not used by the responder
  /* verilator lint_off UNUSEDSIGNAL */
  wire [7:0] bth_flags = byte_at(udp_hdr, 9);
  /* verilator lint_on UNUSEDSIGNAL */
  wire solicited = bth_flags[7];
  wire [23:0] dest_qpn = {byte_at(udp_hdr, 13), byte_at(udp_hdr, 14), byte_at(udp_hdr, 15)};
  wire qpn_high = |dest_qpn[23:`DN_QPN_W];
  wire ack_request = udp_hdr[8*16+7];
  wire [23:0] psn = {byte_at(udp_hdr, 17), byte_at(udp_hdr, 18), byte_at(udp_hdr, 19)};
  wire [1:0] pad = bth_flags[5:4];

  // extension headers
  wire [63:0] ext_va = {
    byte_at(udp_hdr, 20),
    byte_at(udp_hdr, 21),
    byte_at(udp_hdr, 22),
    byte_at(udp_hdr, 23),
    byte_at(udp_hdr, 24),
    byte_at(udp_hdr, 25),
    byte_at(udp_hdr, 26),
    byte_at(udp_hdr, 27)
  };
  wire [31:0] ext_rkey = {
    byte_at(udp_hdr, 28), byte_at(udp_hdr, 29), byte_at(udp_hdr, 30), byte_at(udp_hdr, 31)
  };
  wire [31:0] ext_dmalen = {
    byte_at(udp_hdr, 32), byte_at(udp_hdr, 33), byte_at(udp_hdr, 34), byte_at(udp_hdr, 35)
  };
  wire [63:0] ext_swap = {
    ext_dmalen,
    byte_at(udp_hdr, 36),
    byte_at(udp_hdr, 37),
    byte_at(udp_hdr, 38),
    byte_at(udp_hdr, 39)
  };
  wire [63:0] ext_compare = {
    byte_at(udp_hdr, 40),
    byte_at(udp_hdr, 41),
    byte_at(udp_hdr, 42),
    byte_at(udp_hdr, 43),
    byte_at(udp_hdr, 44),
    byte_at(udp_hdr, 45),
    byte_at(udp_hdr, 46),
    byte_at(udp_hdr, 47)
  };
  wire [31:0] ext_word0 = ext_va[63:32];
  wire [31:0] ext_word1 = ext_va[31:0];
  wire [31:0] imm_after_reth = {
    byte_at(udp_hdr, 36), byte_at(udp_hdr, 37), byte_at(udp_hdr, 38), byte_at(udp_hdr, 39)
  };
  wire [63:0] atomic_ack_data = {ext_word1, ext_rkey};

  // opcode table
  reg opcode_response;
  reg [5:0] ext_bytes;
  reg has_reth;
  reg has_imm_first;
  reg has_imm_reth;
  reg has_atomic;
  reg has_aeth;
  reg has_atomic_ack;

  always @* begin
    opcode_response = 1'b0;
    ext_bytes       = 6'd0;
    has_reth        = 1'b0;
    has_imm_first   = 1'b0;
    has_imm_reth    = 1'b0;
    has_atomic      = 1'b0;
    has_aeth        = 1'b0;
    has_atomic_ack  = 1'b0;
    case (opcode)
      `DN_OP_SEND_FIRST, `DN_OP_SEND_MIDDLE, `DN_OP_SEND_LAST, `DN_OP_SEND_ONLY,
      `DN_OP_WRITE_MIDDLE, `DN_OP_WRITE_LAST: begin
        ext_bytes = 6'd0;
      end
      `DN_OP_SEND_LAST_IMM, `DN_OP_SEND_ONLY_IMM, `DN_OP_WRITE_LAST_IMM: begin
        ext_bytes     = `DN_IMMDT_BYTES;
        has_imm_first = 1'b1;
      end
      `DN_OP_WRITE_FIRST, `DN_OP_WRITE_ONLY, `DN_OP_READ_REQ: begin
        ext_bytes = `DN_RETH_BYTES;
        has_reth  = 1'b1;
      end
      `DN_OP_WRITE_ONLY_IMM: begin
        ext_bytes    = `DN_RETH_BYTES + `DN_IMMDT_BYTES;
        has_reth     = 1'b1;
        has_imm_reth = 1'b1;
      end
      `DN_OP_READ_RESP_FIRST, `DN_OP_READ_RESP_LAST, `DN_OP_READ_RESP_ONLY, `DN_OP_ACK: begin
        ext_bytes       = `DN_AETH_BYTES;
        has_aeth        = 1'b1;
        opcode_response = 1'b1;
      end
      `DN_OP_READ_RESP_MIDDLE: begin
        opcode_response = 1'b1;
      end
      `DN_OP_ATOMIC_ACK: begin
        ext_bytes       = `DN_AETH_BYTES + `DN_ATOMICACK_BYTES;
        has_aeth        = 1'b1;
        has_atomic_ack  = 1'b1;
        opcode_response = 1'b1;
      end
      `DN_OP_CMP_SWAP, `DN_OP_FETCH_ADD: begin
        ext_bytes  = `DN_ATOMICETH_BYTES;
        has_atomic = 1'b1;
      end
      // An unknown opcode is a request without extension headers, which the
      // commit stage answers as an invalid request at the expected PSN.
      default: begin
        ext_bytes = 6'd0;
      end
    endcase
  end

  // lengths
  wire [LEN_W-1:0] frame_length = is_ipv6 ? ip_length[LEN_W-1:0] + UDP6_OFFSET
                                          : ip_length[LEN_W-1:0] + ETH_BYTES;
  wire [LEN_W-1:0] header_length = (is_ipv6 ? UDP6_OFFSET : UDP4_OFFSET) + EXT_OFFSET +
                                   {{(LEN_W - 6) {1'b0}}, ext_bytes};
  wire [LEN_W-1:0] overhead = header_length + {{(LEN_W - 2) {1'b0}}, pad} + `DN_ICRC_BYTES;

  // a stored frame is at most 4,608 bytes, so its payload length fits 13 bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LEN_W-1:0] payload_length = frame_length - overhead;
  /* verilator lint_on UNUSEDSIGNAL */
  wire             ip_length_fits = is_ipv6 ? (ip_length < MAX_BYTES - UDP6_OFFSET)
                                            : (ip_length < MAX_BYTES - ETH_BYTES);

  wire             roce_frame = (is_ipv4 | is_ipv6) & (udp_port == `DN_ROCE_UDP_PORT) &
                                (bth_flags[3:0] == 4'd0) & ip_length_fits &
                                (frame_length >= overhead) & (frame_length <= MAX_BYTES);
  // cells are 512 bytes, so the low nine bits of the rounded length are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LEN_W-1:0] frame_round = frame_length + (`DN_RX_CELL_BYTES - 1);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [4:0] frame_cells = frame_round[LEN_W-1:9];

  // descriptor of the frame
  reg [`DN_RXPKT_W-1:0] parsed_desc;

  always @* begin
    parsed_desc                        = {`DN_RXPKT_W{1'b0}};
    parsed_desc[`DN_RXPKT_QPN]         = dest_qpn[`DN_QPN_W-1:0];
    parsed_desc[`DN_RXPKT_OPCODE]      = opcode;
    parsed_desc[`DN_RXPKT_PSN]         = psn;
    parsed_desc[`DN_RXPKT_PAYLOAD_OFF] = {5'd0, header_length[6:0]};
    parsed_desc[`DN_RXPKT_PAYLOAD_LEN] = payload_length[12:0];
    parsed_desc[`DN_RXPKT_ACKREQ]      = ack_request;
    parsed_desc[`DN_RXPKT_SOLICITED]   = solicited & ~opcode_response;
    if (has_reth | has_atomic) begin
      parsed_desc[`DN_RXPKT_RADDR] = ext_va;
      parsed_desc[`DN_RXPKT_RKEY]  = ext_rkey;
    end
    if (has_reth) begin
      parsed_desc[`DN_RXPKT_DMALEN] = ext_dmalen;
    end
    if (has_imm_first) begin
      parsed_desc[`DN_RXPKT_IMM] = ext_word0;
    end
    if (has_imm_reth) begin
      parsed_desc[`DN_RXPKT_IMM] = imm_after_reth;
    end
    if (has_atomic) begin
      parsed_desc[`DN_RXPKT_ATOMIC_SWAP] = ext_swap;
      parsed_desc[`DN_RXPKT_ATOMIC_CMP]  = ext_compare;
    end
    if (has_aeth) begin
      parsed_desc[`DN_RXPKT_AETH] = ext_word0;
    end
    // The atomic acknowledge value travels in the swap field toward reliability.
    if (has_atomic_ack) begin
      parsed_desc[`DN_RXPKT_ATOMIC_SWAP] = atomic_ack_data;
    end
  end

  // key touch of the request's remote region
  reg [`DN_KREQ_W-1:0] parsed_touch;

  always @* begin
    parsed_touch                  = {`DN_KREQ_W{1'b0}};
    parsed_touch[`DN_KREQ_KEY]    = ext_rkey;
    parsed_touch[`DN_KREQ_VA]     = ext_va;
    parsed_touch[`DN_KREQ_LEN]    = has_atomic ? ATOMIC_BYTES : ext_dmalen;
    parsed_touch[`DN_KREQ_REMOTE] = 1'b1;
  end

  // ==========================================================================
  // Frame state
  // ==========================================================================
  reg in_frame_reg;
  reg store_reg;
  reg [5:0] beat_index_reg;
  reg [`DN_RX_PID_W-1:0] pid_reg;
  reg [`DN_RX_CELL_W-1:0] cell_reg;
  reg [LIST_W-1:0] list_reg;
  reg [4:0] count_reg;
  reg [LEN_W-1:0] length_reg;
  reg qpn_high_reg;
  reg refused_reg;
  reg crc_done_reg;
  reg [31:0] tail_reg;

  wire first_beat = ~in_frame_reg;

  // admission of a new frame
  wire [`DN_RX_CELL_W:0] request_need = {4'd0, frame_cells} + RESP_RESERVE + REFUSE_CELLS + 1;
  wire [`DN_RX_CELL_W:0] refuse_need = RESP_RESERVE + 2;
  wire [`DN_RX_CELL_W:0] response_need = {4'd0, frame_cells} + 1;
  wire admit_response = opcode_response & (free_count >= response_need);
  wire admit_request = ~opcode_response & (free_count >= request_need);
  wire admit_refused = ~opcode_response & ~admit_request & (free_count >= refuse_need);
  wire response_wait = first_beat & roce_frame & opcode_response & ~admit_response;
  wire store_now = first_beat ? (roce_frame & (admit_response | admit_request | admit_refused)) :
                                store_reg;

  // A request refused for room keeps only its header cell, so the commit
  // stage can answer it, and the rest of its beats go to the ICRC alone.
  wire refused_now = first_beat ? admit_refused : refused_reg;

  // beat placement
  wire [5:0] index_now = first_beat ? 6'd0 : beat_index_reg;
  wire row_in_range = refused_now ? (index_now < `DN_RX_CELL_ROWS) : (index_now < MAX_BEATS);
  wire write_now = beat_valid_reg & store_now & row_in_range;
  wire need_cell = write_now & (index_now[1:0] == 2'd0);

  assign beat_advance = beat_valid_reg & ~response_wait & (~need_cell | cell_available) &
                        (~write_now | m_row_ready);
  assign cell_take = beat_advance & need_cell;

  wire    [`DN_RX_CELL_W-1:0] row_cell = (index_now[1:0] == 2'd0) ? alloc_cell : cell_reg;

  // pseudo-frame masking of the invariant fields
  reg     [   `DN_DATA_W-1:0] masked_first;
  integer                     byte_index;

  always @* begin
    masked_first = beat_data_reg;
    for (byte_index = PSEUDO_START; byte_index < ETH_BYTES; byte_index = byte_index + 1) begin
      masked_first[8*byte_index+:8] = 8'hff;
    end
    if (is_ipv6) begin
      masked_first[8*14+:4] = 4'hf;
      masked_first[8*15+:8] = 8'hff;
      masked_first[8*16+:8] = 8'hff;
      masked_first[8*17+:8] = 8'hff;
      masked_first[8*21+:8] = 8'hff;
      masked_first[8*(UDP6_OFFSET+6)+:16] = 16'hffff;
      masked_first[8*(UDP6_OFFSET+12)+:8] = 8'hff;
    end else begin
      masked_first[8*15+:8] = 8'hff;
      masked_first[8*22+:8] = 8'hff;
      masked_first[8*24+:16] = 16'hffff;
      masked_first[8*(UDP4_OFFSET+6)+:16] = 16'hffff;
      masked_first[8*(UDP4_OFFSET+12)+:8] = 8'hff;
    end
  end

  // ICRC coverage of this beat
  wire    [     LEN_W-1:0] length_now = first_beat ? frame_length : length_reg;
  wire    [     LEN_W-1:0] crc_end = length_now - `DN_ICRC_BYTES;
  wire    [     LEN_W-1:0] beat_start = {1'b0, index_now, 7'd0};
  wire    [     LEN_W-1:0] crc_left = crc_end - beat_start;
  wire                     crc_eop_here = (crc_end <= beat_start + `DN_BEAT_BYTES) | beat_last_reg;
  reg     [`DN_KEEP_W-1:0] crc_keep;
  integer                  lane;

  always @* begin
    for (lane = 0; lane < `DN_KEEP_W; lane = lane + 1) begin
      crc_keep[lane] = (crc_end > beat_start) && (lane < crc_left) &&
                       (~first_beat || lane >= PSEUDO_START);
    end
    if (crc_keep == {`DN_KEEP_W{1'b0}}) begin
      crc_keep[0] = beat_last_reg;
    end
  end

  wire        crc_feed = beat_advance & store_now & ~(in_frame_reg & crc_done_reg);
  wire        crc_valid;
  wire [31:0] crc_value;

  dn_icrc u_icrc (
      .clk    (clk),
      .rst    (rst),
      .s_valid(crc_feed),
      .s_sop  (first_beat),
      .s_eop  (crc_eop_here),
      .s_data (first_beat ? masked_first : beat_data_reg),
      .s_keep (crc_keep),
      .m_valid(crc_valid),
      .m_crc  (crc_value)
  );

  // received ICRC from the last four bytes, which may straddle two beats
  wire [LEN_W-2:0] length_less = length_now[LEN_W-2:0] - 1'b1;
  wire [7:0] last_bytes = {1'b0, length_less[6:0]} + 8'd1;
  // The window is padded to every value of last_bytes, so no select runs
  // past the end; last_bytes is at most 128 in use.
  wire [2*`DN_DATA_W+31:0] tail_window = {{`DN_DATA_W{1'b0}}, beat_data_reg, tail_reg};
  wire [31:0] icrc_received = tail_window[{1'b0, last_bytes, 3'd0}+:32];
  wire [`DN_KEEP_W-1:0] keep_expected = {`DN_KEEP_W{1'b1}} >> (8'd128 - last_bytes);
  wire last_expected = (index_now == length_less[12:7]);
  wire length_error = beat_last_reg & (~last_expected | (beat_keep_reg != keep_expected));

  always @(posedge clk) begin
    if (rst) begin
      in_frame_reg   <= 1'b0;
      store_reg      <= 1'b0;
      refused_reg    <= 1'b0;
      beat_index_reg <= 6'd0;
      crc_done_reg   <= 1'b0;
      count_reg      <= 5'd0;
    end else if (beat_advance) begin
      in_frame_reg   <= ~beat_last_reg;
      store_reg      <= store_now;
      refused_reg    <= refused_now;
      beat_index_reg <= (index_now == 6'h3f) ? index_now : index_now + 6'd1;
      crc_done_reg   <= (crc_feed & crc_eop_here) | (in_frame_reg & crc_done_reg);
      if (need_cell) begin
        count_reg <= (first_beat ? 5'd0 : count_reg) + 5'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (beat_advance) begin
      tail_reg <= beat_data_reg[`DN_DATA_W-32+:32];
      if (first_beat) begin
        pid_reg      <= alloc_cell;
        length_reg   <= frame_length;
        qpn_high_reg <= qpn_high;
      end
      if (need_cell) begin
        cell_reg                                              <= alloc_cell;
        list_reg[index_now[5:2]*`DN_RX_CELL_W+:`DN_RX_CELL_W] <= alloc_cell;
      end
    end
  end

  assign m_row_valid = write_now & (~need_cell | cell_available) & ~response_wait;
  assign m_row_cell  = row_cell;
  assign m_row_slot  = index_now[1:0];
  assign m_row_data  = beat_data_reg;

  // ==========================================================================
  // Frame records
  // ==========================================================================
  wire last_stored = beat_advance & beat_last_reg & store_now;
  wire [4:0] cells_now = first_beat ? 5'd1 : count_reg + {4'd0, need_cell};
  wire [LIST_W-1:0] list_now;

  genvar slot;
  generate
    for (slot = 0; slot < `DN_RX_PKT_CELLS; slot = slot + 1) begin : g_list
      assign list_now[slot*`DN_RX_CELL_W+:`DN_RX_CELL_W] =
          (need_cell && index_now[5:2] == slot) ? alloc_cell
                                                : list_reg[slot*`DN_RX_CELL_W+:`DN_RX_CELL_W];
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      m_list_valid  <= 1'b0;
      m_link_valid  <= 1'b0;
      m_desc_valid  <= 1'b0;
      m_start_valid <= 1'b0;
      m_touch_valid <= 1'b0;
      frame_event   <= 1'b0;
      nonroce_event <= 1'b0;
      full_event    <= 1'b0;
    end else begin
      m_list_valid  <= last_stored;
      m_link_valid  <= beat_advance & need_cell & ~first_beat;
      m_desc_valid  <= beat_advance & first_beat & store_now;
      m_start_valid <= beat_advance & first_beat & store_now & ~qpn_high;
      m_touch_valid <= beat_advance & first_beat & roce_frame & (has_reth | has_atomic);
      frame_event   <= beat_advance & beat_last_reg;
      nonroce_event <= beat_advance & first_beat & ~roce_frame;
      full_event    <= beat_advance & first_beat & roce_frame & ~store_now;
    end
  end

  always @(posedge clk) begin
    m_list_pid       <= first_beat ? alloc_cell : pid_reg;
    m_list_cells     <= list_now;
    m_list_count     <= cells_now;
    m_link_cell      <= cell_reg;
    m_link_next      <= alloc_cell;
    m_desc_pid       <= alloc_cell;
    m_start_pid      <= alloc_cell;
    m_start_qpn      <= dest_qpn[`DN_QPN_W-1:0];
    m_start_response <= opcode_response;
    m_start_refused  <= admit_refused;
    m_desc_data      <= parsed_desc;
    m_touch_data     <= parsed_touch;
    if (admit_refused) begin
      m_desc_data[`DN_RXPKT_PAYLOAD_LEN] <= 13'd0;
    end
  end

  // end of frame, waiting for its ICRC
  localparam RECORD_W = `DN_RX_PID_W + 1 + 1 + 1 + 32;

  wire [RECORD_W-1:0] record_in = {
    first_beat ? alloc_cell : pid_reg,
    first_beat ? qpn_high : qpn_high_reg,
    beat_user_reg,
    length_error,
    icrc_received
  };

  // A result usually meets its record at the head of the record queue and is
  // used as it arrives. It waits in the result queue behind older results,
  // or when the ICRC ended before the frame's last beat.
  wire record_valid;
  wire [RECORD_W-1:0] record_out;
  wire result_valid;
  wire [31:0] result_crc;
  wire result_direct = crc_valid & ~result_valid;
  wire pair_ready = record_valid & (result_valid | crc_valid);
  wire [31:0] pair_crc = result_valid ? result_crc : crc_value;

  dn_fifo #(
      .WIDTH(RECORD_W),
      .DEPTH(8)
  ) u_record_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(last_stored),
      // the ICRC answers within a few beats, so fewer than eight frames wait
      // slang lint_off empty-output-connection
      /* verilator lint_off PINCONNECTEMPTY */
      .s_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      // slang lint_on empty-output-connection
      .s_data (record_in),
      .m_valid(record_valid),
      .m_ready(pair_ready),
      .m_data (record_out),
      // slang lint_off empty-output-connection
      /* verilator lint_off PINCONNECTEMPTY */
      .count  ()
      /* verilator lint_on PINCONNECTEMPTY */
      // slang lint_on empty-output-connection
  );

  dn_fifo #(
      .WIDTH(32),
      .DEPTH(8)
  ) u_result_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(crc_valid & ~(result_direct & record_valid)),
      // the ICRC answers within a few beats, so fewer than eight frames wait
      // slang lint_off empty-output-connection
      /* verilator lint_off PINCONNECTEMPTY */
      .s_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      // slang lint_on empty-output-connection
      .s_data (crc_value),
      .m_valid(result_valid),
      .m_ready(pair_ready & result_valid),
      .m_data (result_crc),
      // slang lint_off empty-output-connection
      /* verilator lint_off PINCONNECTEMPTY */
      .count  ()
      /* verilator lint_on PINCONNECTEMPTY */
      // slang lint_on empty-output-connection
  );

  wire [`DN_RX_PID_W-1:0] end_pid;
  wire                    end_qpn_high;
  wire                    end_mac_error;
  wire                    end_length_error;
  wire [            31:0] end_icrc;

  assign {end_pid, end_qpn_high, end_mac_error, end_length_error, end_icrc} = record_out;

  assign m_end_valid = pair_ready;
  assign m_end_pid = end_pid;
  assign m_end_parked = ~end_qpn_high;
  assign m_end_drop     = end_mac_error ? DROP_MAC :
                          end_length_error ? DROP_FORMAT :
                          (end_icrc != pair_crc) ? DROP_ICRC :
                          end_qpn_high ? DROP_QP : DROP_NONE;

endmodule
