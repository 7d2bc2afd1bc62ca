// ----------------------------------------------------------------------------
// dn_resp_scan.v
// Ring entry search for a duplicate READ or atomic
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_resp_scan (
    input wire clk,
    input wire rst,

    // one search: cleared by start, then the QP's four ring lines in any order
    input wire                   start,
    input wire                   beat_valid,
    input wire [            1:0] beat_tag,
    // each line holds four entries
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`DN_RDDAT_W-1:0] beat_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // the duplicate
    input wire                   op_read,
    input wire [  `DN_PSN_W-1:0] psn,
    input wire [            2:0] pmtu,
    input wire [  `DN_QPN_W-1:0] qpn,
    input wire [`DN_CSLOT_W-1:0] cslot,

    // result: every line seen, an entry found, and the job built from it
    input  wire                  build,
    output wire                  done,
    output reg                   found,
    output reg  [`DN_RJOB_W-1:0] job
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam SLOTS = 4;
  localparam LINES = 4;

  // ring entry bits the format leaves free carry the message number
  localparam RRE_MSN_LOW_AT = 16;
  localparam RRE_MSN_HIGH_AT = 56;

  // ==========================================================================
  // Compare of the four entries of a line
  // ==========================================================================
  // The QP's sixteen entries arrive as four lines and the four entries of a
  // line are compared at once, so the entry holding the PSN is found without
  // walking the ring. A READ entry holds its PSN to its last response packet,
  // an atomic entry only its own PSN and only once its result is stored.
  wire [4:0] pmtu_shift = {2'b00, pmtu} + 5'd7;
  wire [`DN_LEN_W:0] pmtu_less_one = ({{`DN_LEN_W{1'b0}}, 1'b1} << pmtu_shift) -
                                     {{`DN_LEN_W{1'b0}}, 1'b1};

  reg hit;
  reg [1:0] hit_slot;
  reg [`DN_PSN_W-1:0] hit_skip;
  // the compare reads the type, flags, PSN and length of each entry
  /* verilator lint_off UNUSEDSIGNAL */
  reg [`DN_RRE_W-1:0] entry;
  reg [7:0] flags;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [`DN_PSN_W-1:0] distance;
  reg [`DN_LEN_W:0] packets;
  reg kind_match;
  integer slot;

  always @* begin
    hit      = 1'b0;
    hit_slot = 2'd0;
    hit_skip = {`DN_PSN_W{1'b0}};
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      entry    = beat_data[slot*`DN_RRE_W+:`DN_RRE_W];
      flags    = entry[`DN_RRE_FLAGS];
      distance = psn - entry[`DN_RRE_PSN];
      packets  = (({1'b0, entry[`DN_RRE_LEN]} + pmtu_less_one) >> 7) >> pmtu;
      if (entry[`DN_RRE_LEN] == {`DN_LEN_W{1'b0}}) begin
        packets = {{`DN_LEN_W{1'b0}}, 1'b1};
      end
      if (op_read) begin
        kind_match = (entry[`DN_RRE_TYPE] == `DN_RRE_READ);
      end else begin
        kind_match = (entry[`DN_RRE_TYPE] != `DN_RRE_READ) & flags[`DN_RREF_DONE] &
                     (distance == {`DN_PSN_W{1'b0}});
      end
      if (flags[`DN_RREF_VALID] && kind_match &&
          ({{(`DN_LEN_W + 1 - `DN_PSN_W) {1'b0}}, distance} < packets)) begin
        hit      = 1'b1;
        hit_slot = slot[1:0];
        hit_skip = distance;
      end
    end
  end

  // ==========================================================================
  // Search state
  // ==========================================================================
  reg  [        LINES-1:0] seen_reg;
  reg  [`DN_RRE_IDX_W-1:0] index_reg;
  // the job takes the address, key, length, result and message number
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [    `DN_RRE_W-1:0] entry_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [    `DN_PSN_W-1:0] skip_reg;

  wire [        LINES-1:0] seen_next = seen_reg | (beat_valid ? (4'd1 << beat_tag) : 4'd0);

  assign done = (seen_next == {LINES{1'b1}});

  always @(posedge clk) begin
    if (rst) begin
      found    <= 1'b0;
      seen_reg <= {LINES{1'b0}};
    end else if (start) begin
      found    <= 1'b0;
      seen_reg <= {LINES{1'b0}};
    end else begin
      seen_reg <= seen_next;
      if (beat_valid & hit) begin
        found <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (beat_valid & hit) begin
      index_reg <= {beat_tag, hit_slot};
      entry_reg <= beat_data[{1'b0, hit_slot, 8'd0}+:`DN_RRE_W];
      skip_reg  <= hit_skip;
    end
  end

  // ==========================================================================
  // Job answering the duplicate from its entry
  // ==========================================================================
  // A READ is answered from the duplicate's PSN to the end of its entry.
  // The shifts by the path MTU take its three bits after a fixed shift of
  // seven, which leaves eight places to choose from.
  wire [`DN_HADDR_W-1:0] skip_bytes = {{(`DN_HADDR_W - `DN_PSN_W - 7) {1'b0}}, skip_reg, 7'd0} <<
      pmtu;
  wire [  `DN_MSN_W-1:0] entry_msn = {entry_reg[RRE_MSN_HIGH_AT+:8], entry_reg[RRE_MSN_LOW_AT+:16]};

  always @(posedge clk) begin
    if (build) begin
      job                     <= {`DN_RJOB_W{1'b0}};
      job[`DN_RJOB_QPN]       <= qpn;
      job[`DN_RJOB_CSLOT]     <= cslot;
      job[`DN_RJOB_KIND]      <= op_read ? `DN_RSPK_READ : `DN_RSPK_ATOMIC;
      job[`DN_RJOB_PSN]       <= psn;
      job[`DN_RJOB_AETH]      <= {`DN_AETH_ACK, `DN_AETH_CREDIT_NONE, entry_msn};
      job[`DN_RJOB_VA]        <= entry_reg[`DN_RRE_VA] + skip_bytes;
      job[`DN_RJOB_RKEY]      <= entry_reg[`DN_RRE_RKEY];
      job[`DN_RJOB_LEN]       <= entry_reg[`DN_RRE_LEN] - skip_bytes[`DN_LEN_W-1:0];
      job[`DN_RJOB_RRE_INDEX] <= index_reg;
      job[`DN_RJOB_RESULT]    <= entry_reg[`DN_RRE_RESULT];
    end
  end

endmodule
