// ----------------------------------------------------------------------------
// dn_resp_atomic.v
// Atomics in flight by 8-byte address
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_resp_atomic #(
    parameter LANES = 16
) (
    input wire clk,
    input wire rst,

    // a lane's atomic: waiting for its key check, then claimed with its
    // address and freed after its write
    input  wire [                LANES-1:0] pending,
    input  wire [       LANES*`DN_RSEQ_W-1:0] seq,
    input  wire [                LANES-1:0] claim,
    input  wire [LANES*(`DN_HADDR_W-3)-1:0] address,
    input  wire [                LANES-1:0] free,
    output wire [                LANES-1:0] turn
);

  localparam ADDR_W = `DN_HADDR_W - 3;

  // ==========================================================================
  // Entries
  // ==========================================================================
  reg [ LANES-1:0] valid_reg;
  reg [ LANES-1:0] started_reg;
  reg [ADDR_W-1:0] address_reg[0:LANES-1];
  integer          lane;

  // an entry has started once it was given its turn, and keeps it until freed
  always @(posedge clk) begin
    if (rst) begin
      valid_reg   <= {LANES{1'b0}};
      started_reg <= {LANES{1'b0}};
    end else begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if (claim[lane]) begin
          valid_reg[lane]   <= 1'b1;
          started_reg[lane] <= 1'b0;
        end else if (free[lane]) begin
          valid_reg[lane]   <= 1'b0;
          started_reg[lane] <= 1'b0;
        end else if (turn[lane]) begin
          started_reg[lane] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (claim[lane]) begin
        address_reg[lane] <= address[lane*ADDR_W+:ADDR_W];
      end
    end
  end

  // ==========================================================================
  // Turn in commit order
  // ==========================================================================
  // An atomic waits for every older atomic of another lane that still has
  // its key check outstanding, whose address is not known yet, and for every
  // older or started one on the same 8 bytes until it is freed after its
  // write response. So atomics to one address run one at a time, in commit
  // order among those held by lanes, whatever the order in which their key
  // checks finish. An older atomic that is still parked behind other packets
  // of its QP is not seen, and a younger one may run first.
  genvar index;
  genvar other;
  generate
    for (index = 0; index < LANES; index = index + 1) begin : g_turn
      wire [LANES-1:0] blocker;
      for (other = 0; other < LANES; other = other + 1) begin : g_other
        if (other == index) begin : g_self
          assign blocker[other] = 1'b0;
        end else begin : g_pair
          // only the sign of the commit number difference is used
          /* verilator lint_off UNUSEDSIGNAL */
          wire [`DN_RSEQ_W-1:0] age = seq[other*`DN_RSEQ_W+:`DN_RSEQ_W] -
                                      seq[index*`DN_RSEQ_W+:`DN_RSEQ_W];
          /* verilator lint_on UNUSEDSIGNAL */
          wire older = age[`DN_RSEQ_W-1];
          wire same = valid_reg[other] & (address_reg[other] == address_reg[index]);
          assign blocker[other] = (older & (pending[other] | same)) |
                                  (same & started_reg[other]);
        end
      end
      assign turn[index] = valid_reg[index] &
                           (started_reg[index] | (blocker == {LANES{1'b0}}));
    end
  endgenerate

endmodule
