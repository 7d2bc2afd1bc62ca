// ----------------------------------------------------------------------------
// dn_resp_rwqe.v
// Receive WQEs of SEND messages in progress
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_resp_rwqe #(
    parameter LANES   = 16,
    parameter LANE_W  = 4,
    parameter INDEX_W = 7,
    parameter TAG_W   = 31
) (
    input wire clk,
    input wire rst,

    // lookups of the lanes, answered the next cycle
    input  wire [                LANES-1:0] s_lookup_valid,
    output wire [                LANES-1:0] s_lookup_ready,
    input  wire [LANES*(TAG_W+INDEX_W)-1:0] s_lookup_key,
    output wire [                LANES-1:0] m_answer_valid,
    output wire                             m_answer_hit,
    output wire [           `DN_RWQE_W-1:0] m_answer_rwqe,

    // receive WQE read from the host; a read ahead takes only a free entry
    input wire                     fill_valid,
    input wire                     fill_ahead,
    input wire [TAG_W+INDEX_W-1:0] fill_key,
    input wire [   `DN_RWQE_W-1:0] fill_rwqe,

    // a QP error may free a queue's memory, so every entry is dropped
    input wire clear,

    // last packet of the message placed, matched on the low index bits
    input wire                     drop_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [TAG_W+INDEX_W-1:0] drop_key
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam ENTRIES = 1 << INDEX_W;
  localparam KEY_W = TAG_W + INDEX_W;
  localparam MARK_W = 4;

  // ==========================================================================
  // Entries
  // ==========================================================================
  // A fill in the cycle of a drop to the same entry wins, because the drop
  // can only belong to an older message. A drop clears the entry only when
  // the low bits of its WQE index match, so the next message's WQE, read by
  // a lane that follows the last packet, stays. A false match at worst turns
  // a later lookup into a host read.
  reg [ENTRIES-1:0] valid_reg;
  reg [MARK_W-1:0] mark_reg[0:ENTRIES-1];
  // A fill is registered before it is written, because it comes straight
  // from the host read answer and its source decode.
  reg fill_valid_reg;
  reg fill_ahead_reg;
  reg [KEY_W-1:0] fill_key_reg;
  reg [`DN_RWQE_W-1:0] fill_rwqe_reg;

  always @(posedge clk) begin
    if (rst) begin
      fill_valid_reg <= 1'b0;
    end else begin
      fill_valid_reg <= fill_valid & ~clear;
    end
    fill_ahead_reg <= fill_ahead;
    fill_key_reg   <= fill_key;
    fill_rwqe_reg  <= fill_rwqe;
  end

  wire [INDEX_W-1:0] fill_index = fill_key_reg[INDEX_W-1:0];
  wire [TAG_W-1:0] fill_tag = fill_key_reg[KEY_W-1:INDEX_W];
  wire [INDEX_W-1:0] drop_index = drop_key[INDEX_W-1:0];
  wire drop_match = drop_valid & (mark_reg[drop_index] == drop_key[INDEX_W+:MARK_W]);
  wire fill_write = fill_valid_reg & ~(fill_ahead_reg & valid_reg[fill_index]);

  always @(posedge clk) begin
    if (rst || clear) begin
      valid_reg <= {ENTRIES{1'b0}};
    end else begin
      if (drop_match) begin
        valid_reg[drop_index] <= 1'b0;
      end
      if (fill_write) begin
        valid_reg[fill_index] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (fill_write) begin
      mark_reg[fill_index] <= fill_tag[MARK_W-1:0];
    end
  end

  // ==========================================================================
  // Lookup
  // ==========================================================================
  wire [ LANES-1:0] grant;
  wire [LANE_W-1:0] lane;
  wire              any;

  dn_resp_pick #(
      .N(LANES)
  ) u_pick (
      .clk        (clk),
      .rst        (rst),
      .request    (s_lookup_valid),
      .ready      (1'b1),
      .grant      (grant),
      .grant_index(lane),
      .grant_valid(any)
  );

  assign s_lookup_ready = grant;

  wire [KEY_W-1:0] lookup_key = s_lookup_key[lane*KEY_W+:KEY_W];
  wire [INDEX_W-1:0] lookup_index = lookup_key[INDEX_W-1:0];

  wire [TAG_W+`DN_RWQE_W-1:0] entry_rdata;

  dn_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH(TAG_W + `DN_RWQE_W)
  ) u_entries (
      .clk    (clk),
      .wr_en  (fill_write),
      .wr_addr(fill_index),
      .wr_data({fill_tag, fill_rwqe_reg}),
      .rd_en  (any),
      .rd_addr(lookup_index),
      .rd_data(entry_rdata)
  );

  reg              answer_reg;
  reg [LANE_W-1:0] answer_lane_reg;
  reg [ TAG_W-1:0] answer_tag_reg;
  reg              answer_live_reg;

  // A drop or fill of the entry in the lookup cycle makes the answer a miss,
  // so a lane never takes a word that is being replaced. Each lane's entry is
  // checked beside the pick, which then only selects one lane's result.
  reg [  LANES-1:0] lane_live;
  reg [INDEX_W-1:0] lane_index;
  integer           check;

  always @* begin
    for (check = 0; check < LANES; check = check + 1) begin
      lane_index = s_lookup_key[check*KEY_W+:INDEX_W];
      lane_live[check] = valid_reg[lane_index] &
                         ~(drop_match & (drop_index == lane_index)) &
                         ~(fill_write & (fill_index == lane_index));
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      answer_reg <= 1'b0;
    end else begin
      answer_reg <= any;
    end
    answer_lane_reg <= lane;
    answer_tag_reg  <= lookup_key[KEY_W-1:INDEX_W];
    answer_live_reg <= lane_live[lane] & ~clear;
  end

  genvar index;
  generate
    for (index = 0; index < LANES; index = index + 1) begin : g_answer
      assign m_answer_valid[index] = answer_reg & (answer_lane_reg == index);
    end
  endgenerate

  assign m_answer_hit  = answer_live_reg & (entry_rdata[`DN_RWQE_W+:TAG_W] == answer_tag_reg);
  assign m_answer_rwqe = entry_rdata[`DN_RWQE_W-1:0];

endmodule
