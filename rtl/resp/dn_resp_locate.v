// ----------------------------------------------------------------------------
// dn_resp_locate.v
// Receive WQE SGEs and the packet's place in them
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_resp_locate (
    input wire clk,

    // receive WQE of the message
    input wire                  load,
    input wire [`DN_RWQE_W-1:0] load_rwqe,

    // location steps for the packet at a message offset
    input wire                 sums,
    input wire                 total,
    input wire [`DN_LEN_W-1:0] offset,
    input wire [         12:0] payload,

    // one SGE, read at any time
    input  wire [            1:0] select,
    output wire [`DN_HADDR_W-1:0] sge_address,
    output wire [  `DN_LEN_W-1:0] sge_length,
    output wire [  `DN_KEY_W-1:0] sge_key,

    // SGE and offset of the packet's first byte, and a message too long
    output wire [          1:0] locate_sge,
    output wire [`DN_LEN_W-1:0] locate_offset,
    output wire                 too_long
);

  localparam SGES = 4;
  localparam SUM_W = `DN_LEN_W + 2;

  // ==========================================================================
  // SGEs, a zero length ending the list
  // ==========================================================================
  reg  [ `DN_RWQE_W-1:0] rwqe_reg;
  wire [`DN_HADDR_W-1:0] address     [0:SGES-1];
  wire [  `DN_LEN_W-1:0] length      [0:SGES-1];
  wire [  `DN_KEY_W-1:0] key         [0:SGES-1];
  wire [       SGES-1:0] present;

  always @(posedge clk) begin
    if (load) begin
      rwqe_reg <= load_rwqe;
    end
  end

  genvar sge;
  generate
    for (sge = 0; sge < SGES; sge = sge + 1) begin : g_sge
      wire [`DN_WQE_SGE_W-1:0] entry = rwqe_reg[sge*`DN_WQE_SGE_W+:`DN_WQE_SGE_W];
      if (sge == 0) begin : g_first
        assign present[sge] = (entry[`DN_SGE_LEN] != {`DN_LEN_W{1'b0}});
      end else begin : g_next
        assign present[sge] = present[sge-1] & (entry[`DN_SGE_LEN] != {`DN_LEN_W{1'b0}});
      end
      assign address[sge] = entry[`DN_SGE_ADDR];
      assign length[sge]  = present[sge] ? entry[`DN_SGE_LEN] : {`DN_LEN_W{1'b0}};
      assign key[sge]     = entry[`DN_SGE_LKEY];
    end
  endgenerate

  assign sge_address = address[select];
  assign sge_length  = length[select];
  assign sge_key     = key[select];

  // ==========================================================================
  // Location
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

  wire [SUM_W-1:0] offset_wide = {2'b00, offset};

  always @(posedge clk) begin
    if (sums) begin
      sum_low_reg  <= {2'b00, length[0]} + {2'b00, length[1]};
      sum_high_reg <= {2'b00, length[2]} + {2'b00, length[3]};
      end_reg      <= offset_wide + {{(SUM_W - 13) {1'b0}}, payload};
    end
    if (total) begin
      prefix_1_reg <= {2'b00, length[0]};
      prefix_2_reg <= sum_low_reg;
      prefix_3_reg <= sum_low_reg + {2'b00, length[2]};
      total_reg    <= sum_low_reg + sum_high_reg;
    end
  end

  wire past_1 = offset_wide >= prefix_1_reg;
  wire past_2 = offset_wide >= prefix_2_reg;
  wire past_3 = offset_wide >= prefix_3_reg;
  // a prefix that the offset passes is below 2^32, so 32 bits hold the rest
  wire [`DN_LEN_W-1:0] into_1 = offset - prefix_1_reg[`DN_LEN_W-1:0];
  wire [`DN_LEN_W-1:0] into_2 = offset - prefix_2_reg[`DN_LEN_W-1:0];
  wire [`DN_LEN_W-1:0] into_3 = offset - prefix_3_reg[`DN_LEN_W-1:0];

  assign locate_sge    = past_3 ? 2'd3 : past_2 ? 2'd2 : past_1 ? 2'd1 : 2'd0;
  assign locate_offset = past_3 ? into_3 : past_2 ? into_2 : past_1 ? into_1 : offset;
  assign too_long      = end_reg > total_reg;

endmodule
