// ----------------------------------------------------------------------------
// dn_build_hdr.v
// Packet builder header stage and frame queue
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_build_hdr (
  input wire                 clk,
  input wire                 rst,
  // only the local addresses are read here
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [`DN_CFG_W-1:0] cfg,
  /* verilator lint_on UNUSEDSIGNAL */
  input wire                 enable,

  // packet descriptors
  input  wire                 s_pkt_valid,
  output wire                 s_pkt_ready,
  input  wire [`DN_PKT_W-1:0] s_pkt_data,

  // connection segment lookup
  output wire                      m_bconn_valid,
  input  wire                      m_bconn_ready,
  output wire [   `DN_CSLOT_W-1:0] m_bconn_data,
  input  wire                      s_bconn_rsp_valid,
  input  wire [`DN_QPC_CONN_W-1:0] s_bconn_rsp_data,

  // frame records to the sequencer
  output wire                   m_frame_valid,
  input  wire                   m_frame_ready,
  output wire [          815:0] m_frame_header,
  output wire [            6:0] m_frame_hdr_len,
  output wire [           12:0] m_frame_length,
  output wire [            5:0] m_frame_beats,
  output wire                   m_frame_ipv6,
  output wire [            2:0] m_frame_num_pieces,
  output wire [           23:0] m_frame_piece_row,
  output wire [           27:0] m_frame_piece_offset,
  output wire [           23:0] m_frame_piece_rows,
  output wire [           31:0] m_frame_piece_end,
  output wire [`DN_PKT_MAX_CELLS*`DN_CELL_W-1:0] m_frame_cells,
  output wire [ `DN_BOWN_W-1:0] m_frame_cslot
);

  // ==========================================================================
  // Sizes and encodings
  // ==========================================================================
  localparam HEADER_BYTES = 102;
  localparam HEADER_W = HEADER_BYTES * 8;
  localparam EXT_BYTES = 28;
  localparam EXT_W = EXT_BYTES * 8;
  localparam PIECES = 4;
  localparam PIECE_W = `DN_PKT_PIECE_W;
  localparam CELLS_W = `DN_PKT_MAX_CELLS * `DN_CELL_W;
  localparam FRAME_DEPTH = 4;
  localparam PENDING_W = 3;

  localparam IPV4_HDR_END = `DN_ETH_HDR_BYTES + `DN_IPV4_HDR_BYTES +
                            `DN_UDP_HDR_BYTES + `DN_BTH_BYTES;
  localparam IPV6_HDR_END = `DN_ETH_HDR_BYTES + `DN_IPV6_HDR_BYTES +
                            `DN_UDP_HDR_BYTES + `DN_BTH_BYTES;

  // extension header sets by opcode
  localparam EXT_NONE = 3'd0;
  localparam EXT_IMMDT = 3'd1;
  localparam EXT_RETH = 3'd2;
  localparam EXT_RETH_IMM = 3'd3;
  localparam EXT_AETH = 3'd4;
  localparam EXT_ATOMICACK = 3'd5;
  localparam EXT_ATOMIC = 3'd6;

  // frame record layout in the queue
  localparam REC_HEADER = 0;
  localparam REC_HDR_LEN = REC_HEADER + HEADER_W;
  localparam REC_LENGTH = REC_HDR_LEN + 7;
  localparam REC_BEATS = REC_LENGTH + 13;
  localparam REC_IPV6 = REC_BEATS + 6;
  localparam REC_NPIECES = REC_IPV6 + 1;
  localparam REC_ROW = REC_NPIECES + 3;
  localparam REC_OFFSET = REC_ROW + 24;
  localparam REC_ROWS = REC_OFFSET + 28;
  localparam REC_END = REC_ROWS + 24;
  localparam REC_CELLS = REC_END + 32;
  localparam REC_CSLOT = REC_CELLS + CELLS_W;
  localparam REC_W = REC_CSLOT + `DN_BOWN_W;

  // ==========================================================================
  // Helpers
  // ==========================================================================
  function [15:0] swap16;
    input [15:0] value;
    begin
      swap16 = {value[7:0], value[15:8]};
    end
  endfunction

  function [23:0] swap24;
    input [23:0] value;
    begin
      swap24 = {value[7:0], value[15:8], value[23:16]};
    end
  endfunction

  function [31:0] swap32;
    input [31:0] value;
    begin
      swap32 = {value[7:0], value[15:8], value[23:16], value[31:24]};
    end
  endfunction

  function [63:0] swap64;
    input [63:0] value;
    begin
      swap64 = {swap32(value[31:0]), swap32(value[63:32])};
    end
  endfunction

  function [2:0] ext_kind;
    input [7:0] opcode;
    begin
      case (opcode)
        `DN_OP_SEND_LAST_IMM, `DN_OP_SEND_ONLY_IMM, `DN_OP_WRITE_LAST_IMM: ext_kind = EXT_IMMDT;
        `DN_OP_WRITE_FIRST, `DN_OP_WRITE_ONLY, `DN_OP_READ_REQ: ext_kind = EXT_RETH;
        `DN_OP_WRITE_ONLY_IMM: ext_kind = EXT_RETH_IMM;
        `DN_OP_READ_RESP_FIRST, `DN_OP_READ_RESP_LAST, `DN_OP_READ_RESP_ONLY, `DN_OP_ACK:
        ext_kind = EXT_AETH;
        `DN_OP_ATOMIC_ACK: ext_kind = EXT_ATOMICACK;
        `DN_OP_CMP_SWAP, `DN_OP_FETCH_ADD: ext_kind = EXT_ATOMIC;
        default: ext_kind = EXT_NONE;
      endcase
    end
  endfunction

  // ==========================================================================
  // Stage A: descriptor, connection lookup request
  // ==========================================================================
  reg                  a_valid_reg;
  reg  [`DN_PKT_W-1:0] a_pkt_reg;
  reg  [PENDING_W-1:0] pending_reg;

  wire                 a_advance = a_valid_reg & m_bconn_ready;
  wire                 pkt_accept = s_pkt_valid & s_pkt_ready;
  wire                 frame_pop = m_frame_valid & m_frame_ready;

  assign s_pkt_ready = enable & ~rst & (pending_reg < FRAME_DEPTH) & (~a_valid_reg | m_bconn_ready);

  always @(posedge clk) begin
    if (rst) begin
      a_valid_reg <= 1'b0;
      pending_reg <= {PENDING_W{1'b0}};
    end else begin
      if (pkt_accept) begin
        a_valid_reg <= 1'b1;
      end else if (a_advance) begin
        a_valid_reg <= 1'b0;
      end
      pending_reg <= pending_reg + {{(PENDING_W - 1) {1'b0}}, pkt_accept} -
                     {{(PENDING_W - 1) {1'b0}}, frame_pop};
    end
  end

  always @(posedge clk) begin
    if (pkt_accept) begin
      a_pkt_reg <= s_pkt_data;
    end
  end

  assign m_bconn_valid = a_valid_reg & ~rst;
  assign m_bconn_data  = a_pkt_reg[`DN_PKT_CSLOT];

  // ==========================================================================
  // Stage B: lengths and extension headers from the descriptor
  // ==========================================================================
  wire [      7:0] a_opcode = a_pkt_reg[`DN_PKT_OPCODE];
  wire [     12:0] a_payload = a_pkt_reg[`DN_PKT_PAYLOAD_LEN];
  wire [      1:0] a_pad = 2'd0 - a_payload[1:0];
  wire [      2:0] a_kind = ext_kind(a_opcode);

  reg  [      4:0] a_ext_len;
  reg  [EXT_W-1:0] a_ext;

  always @* begin
    a_ext     = {EXT_W{1'b0}};
    a_ext_len = 5'd0;
    case (a_kind)
      EXT_IMMDT: begin
        a_ext[31:0] = swap32(a_pkt_reg[`DN_PKT_IMM]);
        a_ext_len   = `DN_IMMDT_BYTES;
      end
      EXT_RETH: begin
        a_ext[63:0]   = swap64(a_pkt_reg[`DN_PKT_RADDR]);
        a_ext[95:64]  = swap32(a_pkt_reg[`DN_PKT_RKEY]);
        a_ext[127:96] = swap32(a_pkt_reg[`DN_PKT_DMALEN]);
        a_ext_len     = `DN_RETH_BYTES;
      end
      EXT_RETH_IMM: begin
        a_ext[63:0]    = swap64(a_pkt_reg[`DN_PKT_RADDR]);
        a_ext[95:64]   = swap32(a_pkt_reg[`DN_PKT_RKEY]);
        a_ext[127:96]  = swap32(a_pkt_reg[`DN_PKT_DMALEN]);
        a_ext[159:128] = swap32(a_pkt_reg[`DN_PKT_IMM]);
        a_ext_len      = `DN_RETH_BYTES + `DN_IMMDT_BYTES;
      end
      EXT_AETH: begin
        a_ext[31:0] = swap32(a_pkt_reg[`DN_PKT_AETH]);
        a_ext_len   = `DN_AETH_BYTES;
      end
      EXT_ATOMICACK: begin
        // original remote data travels in the swap field of the descriptor
        a_ext[31:0]  = swap32(a_pkt_reg[`DN_PKT_AETH]);
        a_ext[95:32] = swap64(a_pkt_reg[`DN_PKT_ATOMIC_SWAP]);
        a_ext_len    = `DN_AETH_BYTES + `DN_ATOMICACK_BYTES;
      end
      EXT_ATOMIC: begin
        a_ext[63:0]    = swap64(a_pkt_reg[`DN_PKT_RADDR]);
        a_ext[95:64]   = swap32(a_pkt_reg[`DN_PKT_RKEY]);
        a_ext[159:96]  = swap64(a_pkt_reg[`DN_PKT_ATOMIC_SWAP]);
        a_ext[223:160] = swap64(a_pkt_reg[`DN_PKT_ATOMIC_CMP]);
        a_ext_len      = `DN_ATOMICETH_BYTES;
      end
      default: begin
        a_ext_len = 5'd0;
      end
    endcase
  end

  // piece geometry: rows spanned and end position in the last row
  wire    [PIECES*PIECE_W-1:0] a_pieces = a_pkt_reg[`DN_PKT_PIECES];
  reg     [              23:0] a_piece_rows;
  reg     [              31:0] a_piece_end;
  reg     [              12:0] a_piece_stop;
  integer                      p;

  always @* begin
    a_piece_rows = 24'd0;
    a_piece_end  = 32'd0;
    a_piece_stop = 13'd0;
    for (p = 0; p < PIECES; p = p + 1) begin
      a_piece_stop         = {6'd0, a_pieces[p*PIECE_W+6+:7]} + a_pieces[p*PIECE_W+13+:13];
      a_piece_rows[p*6+:6] = a_piece_stop[12:7] + {5'd0, |a_piece_stop[6:0]};
      a_piece_end[p*8+:8]  = {1'b0, a_piece_stop[6:0] - 7'd1} + 8'd1;
    end
  end

  reg                 b_valid_reg;
  reg [`DN_PKT_W-1:0] b_pkt_reg;
  reg [    EXT_W-1:0] b_ext_reg;
  reg [          1:0] b_pad_reg;
  reg [         15:0] b_udp_len_reg;
  reg [          4:0] b_ext_len_reg;
  reg [         12:0] b_data_end_reg;
  reg [         23:0] b_piece_rows_reg;
  reg [         31:0] b_piece_end_reg;

  always @(posedge clk) begin
    if (rst) begin
      b_valid_reg <= 1'b0;
    end else begin
      b_valid_reg <= a_advance;
    end
  end

  // UDP length covers UDP, BTH, extensions, payload, pad and ICRC
  always @(posedge clk) begin
    if (a_advance) begin
      b_pkt_reg        <= a_pkt_reg;
      b_ext_reg        <= a_ext;
      b_pad_reg        <= a_pad;
      b_ext_len_reg    <= a_ext_len;
      b_udp_len_reg    <= 16'd24 + {11'd0, a_ext_len} + {3'd0, a_payload} + {14'd0, a_pad};
      b_data_end_reg   <= {8'd0, a_ext_len} + a_payload + {11'd0, a_pad};
      b_piece_rows_reg <= a_piece_rows;
      b_piece_end_reg  <= a_piece_end;
    end
  end

  // ==========================================================================
  // Stage C: connection segment arrives, checksum sum
  // ==========================================================================
  reg                 c_valid_reg;
  reg [`DN_PKT_W-1:0] c_pkt_reg;
  reg [    EXT_W-1:0] c_ext_reg;
  reg [          1:0] c_pad_reg;
  reg [         15:0] c_udp_len_reg;
  reg [          4:0] c_ext_len_reg;
  reg [         12:0] c_data_end_reg;
  reg [         23:0] c_piece_rows_reg;
  reg [         31:0] c_piece_end_reg;

  always @(posedge clk) begin
    if (rst) begin
      c_valid_reg <= 1'b0;
    end else begin
      c_valid_reg <= b_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (b_valid_reg) begin
      c_pkt_reg        <= b_pkt_reg;
      c_ext_reg        <= b_ext_reg;
      c_pad_reg        <= b_pad_reg;
      c_ext_len_reg    <= b_ext_len_reg;
      c_udp_len_reg    <= b_udp_len_reg;
      c_data_end_reg   <= b_data_end_reg;
      c_piece_rows_reg <= b_piece_rows_reg;
      c_piece_end_reg  <= b_piece_end_reg;
    end
  end

  // connection fields
  wire [15:0] c_ip_len = c_udp_len_reg + 16'd20;
  // the IPv4 sum reads the low word only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [127:0] conn_dip = s_bconn_rsp_data[`DN_QPC_DIP];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [31:0] conn_dip4 = conn_dip[31:0];
  wire [7:0] conn_tclass = s_bconn_rsp_data[`DN_QPC_TCLASS];
  wire [7:0] conn_hop = s_bconn_rsp_data[`DN_QPC_HOP_LIMIT];
  wire [31:0] local_ip4 = cfg[`DN_CFG_IPV4];

  // IPv4 header words in network order, checksum field zero
  wire [ 19:0] c_sum_low  = {4'd0, 8'h45, conn_tclass} + {4'd0, c_ip_len} +
                            {4'd0, 16'h4000} + {4'd0, conn_hop, 8'h11};
  wire [ 19:0] c_sum_high = {4'd0, local_ip4[7:0], local_ip4[15:8]} +
                            {4'd0, local_ip4[23:16], local_ip4[31:24]} +
                            {4'd0, conn_dip4[7:0], conn_dip4[15:8]} +
                            {4'd0, conn_dip4[23:16], conn_dip4[31:24]};

  reg d_valid_reg;
  // fields used in earlier stages ride along unread
  /* verilator lint_off UNUSEDSIGNAL */
  reg [`DN_PKT_W-1:0] d_pkt_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [EXT_W-1:0] d_ext_reg;
  reg [1:0] d_pad_reg;
  reg [15:0] d_udp_len_reg;
  reg [4:0] d_ext_len_reg;
  reg [12:0] d_data_end_reg;
  reg [23:0] d_piece_rows_reg;
  reg [31:0] d_piece_end_reg;
  // the builder reads the address vector fields only
  /* verilator lint_off UNUSEDSIGNAL */
  reg [`DN_QPC_CONN_W-1:0] d_conn_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [19:0] d_sum_reg;

  always @(posedge clk) begin
    if (rst) begin
      d_valid_reg <= 1'b0;
    end else begin
      d_valid_reg <= c_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (c_valid_reg) begin
      d_pkt_reg        <= c_pkt_reg;
      d_ext_reg        <= c_ext_reg;
      d_pad_reg        <= c_pad_reg;
      d_ext_len_reg    <= c_ext_len_reg;
      d_udp_len_reg    <= c_udp_len_reg;
      d_data_end_reg   <= c_data_end_reg;
      d_piece_rows_reg <= c_piece_rows_reg;
      d_piece_end_reg  <= c_piece_end_reg;
      d_sum_reg        <= c_sum_low + c_sum_high;
    end
  end

  // the lookup answers exactly two cycles after its request
  always @(posedge clk) begin
    if (s_bconn_rsp_valid) begin
      d_conn_reg <= s_bconn_rsp_data;
    end
  end

  // ==========================================================================
  // Stage D: checksum fold, header bytes
  // ==========================================================================
  wire [        16:0] d_fold_once = {1'b0, d_sum_reg[15:0]} + {13'd0, d_sum_reg[19:16]};
  wire [        15:0] d_fold_twice = d_fold_once[15:0] + {15'd0, d_fold_once[16]};
  wire [        15:0] d_checksum = ~d_fold_twice;

  // only the IPv6 flag matters to the builder
  /* verilator lint_off UNUSEDSIGNAL */
  wire [         7:0] d_flags = d_conn_reg[`DN_QPC_FLAGS];
  /* verilator lint_on UNUSEDSIGNAL */
  wire                d_ipv6 = d_flags[`DN_QPCF_IPV6];
  wire [         7:0] d_tclass = d_conn_reg[`DN_QPC_TCLASS];
  wire [         7:0] d_hop = d_conn_reg[`DN_QPC_HOP_LIMIT];
  wire [        15:0] d_ip_len = d_udp_len_reg + 16'd20;
  wire [         7:0] d_bth_flags = {d_pkt_reg[`DN_PKT_SOLICITED], 1'b1, d_pad_reg, 4'd0};
  wire [         6:0] d_hdr_end = d_ipv6 ? IPV6_HDR_END[6:0] : IPV4_HDR_END[6:0];
  wire [        12:0] d_data_len = {6'd0, d_hdr_end} + d_data_end_reg;
  wire [        12:0] d_frame_len = d_data_len + `DN_ICRC_BYTES;
  // the beat count is the sum over 128
  /* verilator lint_off UNUSEDSIGNAL */
  wire [        12:0] d_beats_sum = d_frame_len + 13'd127;
  /* verilator lint_on UNUSEDSIGNAL */

  reg  [HEADER_W-1:0] d_header;
  reg  [        95:0] d_bth;

  always @* begin
    d_bth = {
      swap24(d_pkt_reg[`DN_PKT_PSN]),
      {d_pkt_reg[`DN_PKT_ACKREQ], 7'd0},
      swap24(d_conn_reg[`DN_QPC_DQPN]),
      8'd0,
      swap16(d_conn_reg[`DN_QPC_PKEY]),
      d_bth_flags,
      d_pkt_reg[`DN_PKT_OPCODE]
    };

    d_header = {HEADER_W{1'b0}};
    d_header[47:0] = d_conn_reg[`DN_QPC_DMAC];
    d_header[95:48] = cfg[`DN_CFG_MAC];
    if (d_ipv6) begin
      d_header[111:96]  = swap16(`DN_ETHERTYPE_IPV6);
      d_header[119:112] = {4'h6, d_tclass[7:4]};
      d_header[127:120] = {d_tclass[3:0], 4'h0};
      d_header[143:128] = 16'd0;
      d_header[159:144] = swap16(d_udp_len_reg);
      d_header[167:160] = `DN_IP_PROTO_UDP;
      d_header[175:168] = d_hop;
      d_header[303:176] = cfg[`DN_CFG_IPV6];
      d_header[431:304] = d_conn_reg[`DN_QPC_DIP];
      d_header[447:432] = swap16(d_conn_reg[`DN_QPC_UDP_SPORT]);
      d_header[463:448] = swap16(`DN_ROCE_UDP_PORT);
      d_header[479:464] = swap16(d_udp_len_reg);
      d_header[495:480] = 16'd0;
      d_header[591:496] = d_bth;
      d_header[815:592] = d_ext_reg;
    end else begin
      d_header[111:96]  = swap16(`DN_ETHERTYPE_IPV4);
      d_header[119:112] = 8'h45;
      d_header[127:120] = d_tclass;
      d_header[143:128] = swap16(d_ip_len);
      d_header[159:144] = 16'd0;
      d_header[175:160] = swap16(16'h4000);
      d_header[183:176] = d_hop;
      d_header[191:184] = `DN_IP_PROTO_UDP;
      d_header[207:192] = swap16(d_checksum);
      d_header[239:208] = cfg[`DN_CFG_IPV4];
      d_header[271:240] = d_conn_reg[159:128];
      d_header[287:272] = swap16(d_conn_reg[`DN_QPC_UDP_SPORT]);
      d_header[303:288] = swap16(`DN_ROCE_UDP_PORT);
      d_header[319:304] = swap16(d_udp_len_reg);
      d_header[335:320] = 16'd0;
      d_header[431:336] = d_bth;
      d_header[655:432] = d_ext_reg;
    end
  end

  // ==========================================================================
  // Stage E: frame record into the queue
  // ==========================================================================
  reg                          e_valid_reg;
  reg     [         REC_W-1:0] e_record_reg;
  wire    [PIECES*PIECE_W-1:0] d_pieces = d_pkt_reg[`DN_PKT_PIECES];
  reg     [              23:0] d_piece_row;
  reg     [              27:0] d_piece_offset;
  integer                      q;

  always @* begin
    for (q = 0; q < PIECES; q = q + 1) begin
      d_piece_row[q*6+:6]    = d_pieces[q*PIECE_W+:6];
      d_piece_offset[q*7+:7] = d_pieces[q*PIECE_W+6+:7];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      e_valid_reg <= 1'b0;
    end else begin
      e_valid_reg <= d_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (d_valid_reg) begin
      e_record_reg[REC_HEADER+:HEADER_W]   <= d_header;
      e_record_reg[REC_HDR_LEN+:7]         <= d_hdr_end + {2'd0, d_ext_len_reg};
      e_record_reg[REC_LENGTH+:13]         <= d_frame_len;
      e_record_reg[REC_BEATS+:6]           <= d_beats_sum[12:7];
      e_record_reg[REC_IPV6]               <= d_ipv6;
      e_record_reg[REC_NPIECES+:3]         <= d_pkt_reg[`DN_PKT_NUM_PIECES];
      e_record_reg[REC_ROW+:24]            <= d_piece_row;
      e_record_reg[REC_OFFSET+:28]         <= d_piece_offset;
      e_record_reg[REC_ROWS+:24]           <= d_piece_rows_reg;
      e_record_reg[REC_END+:32]            <= d_piece_end_reg;
      e_record_reg[REC_CELLS+:CELLS_W]     <= d_pkt_reg[`DN_PKT_CELLS];
      e_record_reg[REC_CSLOT+:`DN_BOWN_W]  <= {
        d_pkt_reg[`DN_PKT_CLASS] == `DN_CLASS_RESP, d_pkt_reg[`DN_PKT_CSLOT]
      };
    end
  end

  // ==========================================================================
  // Frame queue
  // ==========================================================================
  // The pending count covers stages A to E, so the queue always has room for
  // a record leaving stage E.
  wire [REC_W-1:0] frame_record;
  // room is guaranteed by the pending count and checked by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire             frame_queue_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  dn_fifo #(
      .WIDTH(REC_W),
      .DEPTH(FRAME_DEPTH)
  ) frame_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(e_valid_reg),
      .s_ready(frame_queue_ready),
      .s_data (e_record_reg),
      .m_valid(m_frame_valid),
      .m_ready(m_frame_ready),
      .m_data (frame_record),
      // occupancy is tracked by the pending count
      /* verilator lint_off PINCONNECTEMPTY */
      .count  ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign m_frame_header       = frame_record[REC_HEADER+:HEADER_W];
  assign m_frame_hdr_len      = frame_record[REC_HDR_LEN+:7];
  assign m_frame_length       = frame_record[REC_LENGTH+:13];
  assign m_frame_beats        = frame_record[REC_BEATS+:6];
  assign m_frame_ipv6         = frame_record[REC_IPV6];
  assign m_frame_num_pieces   = frame_record[REC_NPIECES+:3];
  assign m_frame_piece_row    = frame_record[REC_ROW+:24];
  assign m_frame_piece_offset = frame_record[REC_OFFSET+:28];
  assign m_frame_piece_rows   = frame_record[REC_ROWS+:24];
  assign m_frame_piece_end    = frame_record[REC_END+:32];
  assign m_frame_cells        = frame_record[REC_CELLS+:CELLS_W];
  assign m_frame_cslot        = frame_record[REC_CSLOT+:`DN_BOWN_W];

endmodule
