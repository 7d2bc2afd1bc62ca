// ----------------------------------------------------------------------------
// dn_resp_atomic.v
// Atomics in flight by 8-byte address
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_resp_atomic #(
    parameter LANES = 4
) (
    input wire clk,
    input wire rst,

    // one entry per lane: claimed with its address, freed after its write
    input  wire [                LANES-1:0] claim,
    input  wire [LANES*(`DN_HADDR_W-3)-1:0] address,
    input  wire [                LANES-1:0] free,
    output wire [                LANES-1:0] turn
);

  localparam ADDR_W = `DN_HADDR_W - 3;

  // ==========================================================================
  // Entries and the older entries each one waits for
  // ==========================================================================
  // An entry records, when it is claimed, every entry already holding the same
  // address, and claims in one cycle count as older in lane order. It may
  // read once all of those have been freed, which happens only after their
  // write responses, so atomics to one address run one at a time.
  reg     [      LANES-1:0] valid_reg;
  reg     [     ADDR_W-1:0] address_reg [0:LANES-1];
  reg     [LANES*LANES-1:0] blocker_reg;
  reg     [LANES*LANES-1:0] blocker_new;
  integer                   lane;
  integer                   other;

  always @* begin
    blocker_new = {(LANES * LANES) {1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      for (other = 0; other < LANES; other = other + 1) begin
        if (other != lane) begin
          blocker_new[lane*LANES+other] =
              (valid_reg[other] & ~free[other] &
               (address_reg[other] == address[lane*ADDR_W+:ADDR_W])) |
              ((other < lane) && claim[other] &&
               (address[other*ADDR_W+:ADDR_W] == address[lane*ADDR_W+:ADDR_W]));
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      valid_reg   <= {LANES{1'b0}};
      blocker_reg <= {(LANES * LANES) {1'b0}};
    end else begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if (claim[lane]) begin
          valid_reg[lane] <= 1'b1;
          blocker_reg[lane*LANES+:LANES] <= blocker_new[lane*LANES+:LANES];
        end else begin
          if (free[lane]) begin
            valid_reg[lane] <= 1'b0;
          end
          blocker_reg[lane*LANES+:LANES] <= blocker_reg[lane*LANES+:LANES] & ~free;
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

  genvar index;
  generate
    for (index = 0; index < LANES; index = index + 1) begin : g_turn
      assign turn[index] = valid_reg[index] & (blocker_reg[index*LANES+:LANES] == {LANES{1'b0}});
    end
  endgenerate

endmodule
