// ----------------------------------------------------------------------------
// dn_resp_entry.v
// Ring entry and one-beat write of a READ or atomic
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_resp_entry (
    // the request and its event's message number
    // only the opcode, PSN, address, key, length and ring index are read
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`DN_RXPKT_W-1:0] packet,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [  `DN_QPN_W-1:0] qpn,
    input wire [  `DN_MSN_W-1:0] event_msn,
    input wire [`DN_HADDR_W-1:0] ring_start,

    // atomic original value, its result and its 8-byte aligned target
    input wire [           63:0] original,
    input wire [           63:0] result,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`DN_HADDR_W-1:0] target,
    /* verilator lint_on UNUSEDSIGNAL */

    // the ring entry, and the write of the entry or of the result
    input  wire                    ring,
    output reg  [   `DN_RRE_W-1:0] entry,
    output reg  [`DN_WRBEAT_W-1:0] beat
);

  // ring entry bits the format leaves free carry the message number
  localparam RRE_MSN_LOW_AT = 16;
  localparam RRE_MSN_HIGH_AT = 56;

  wire [7:0] op = packet[`DN_RXPKT_OPCODE];
  reg  [19:0] user;

  always @* begin
    user                 = 20'd0;
    user[`DN_WRUSER_QPV] = 1'b1;
    user[`DN_WRUSER_QPN] = qpn;
  end
  wire op_read = (op == `DN_OP_READ_REQ);
  wire op_cmp_swap = (op == `DN_OP_CMP_SWAP);

  // ==========================================================================
  // Ring entry of a new READ or atomic
  // ==========================================================================
  always @* begin
    entry                      = {`DN_RRE_W{1'b0}};
    entry[`DN_RRE_TYPE]        = op_read ? `DN_RRE_READ :
                                 op_cmp_swap ? `DN_RRE_CMP_SWAP : `DN_RRE_FETCH_ADD;
    entry[`DN_RRE_FLAGS]       = op_read ? (8'd1 << `DN_RREF_VALID) :
                                 ((8'd1 << `DN_RREF_VALID) | (8'd1 << `DN_RREF_DONE));
    entry[`DN_RRE_PSN]         = packet[`DN_RXPKT_PSN];
    entry[`DN_RRE_VA]          = packet[`DN_RXPKT_RADDR];
    entry[`DN_RRE_RKEY]        = packet[`DN_RXPKT_RKEY];
    entry[`DN_RRE_LEN]         = op_read ? packet[`DN_RXPKT_DMALEN] : 32'd8;
    entry[`DN_RRE_RESULT]      = op_read ? 64'd0 : original;
    entry[RRE_MSN_LOW_AT+:16]  = event_msn[15:0];
    entry[RRE_MSN_HIGH_AT+:8]  = event_msn[23:16];
  end

  // entries are 32-byte aligned
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`DN_HADDR_W-1:0] ring_address = ring_start +
      {{(`DN_HADDR_W - `DN_RRE_IDX_W - 5) {1'b0}}, packet[`DN_RXPKT_RRE_INDEX], 5'd0};
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // One-beat write
  // ==========================================================================
  always @* begin
    beat = {`DN_WRBEAT_W{1'b0}};
    if (ring) begin
      beat[`DN_WRBEAT_DATA] = {4{entry}};
      beat[`DN_WRBEAT_STRB] = {{(`DN_KEEP_W - 32) {1'b0}}, 32'hffff_ffff} << ring_address[6:0];
      beat[`DN_WRBEAT_ADDR] = {ring_address[`DN_HADDR_W-1:7], 7'd0};
    end else begin
      beat[`DN_WRBEAT_DATA] = {16{result}};
      beat[`DN_WRBEAT_STRB] = {{(`DN_KEEP_W - 8) {1'b0}}, 8'hff} << {target[6:3], 3'd0};
      beat[`DN_WRBEAT_ADDR] = {target[`DN_HADDR_W-1:7], 7'd0};
    end
    beat[`DN_WRBEAT_BEATS] = 3'd1;
    beat[`DN_WRBEAT_LAST]  = 1'b1;
    // the write names its QP, so a host error on it moves that QP alone to ERROR
    beat[`DN_WRBEAT_USER]  = user;
  end

endmodule
