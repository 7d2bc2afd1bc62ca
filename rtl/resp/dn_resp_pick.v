// ----------------------------------------------------------------------------
// dn_resp_pick.v
// Round-robin pick held until the transfer
// ----------------------------------------------------------------------------
module dn_resp_pick #(
    parameter N = 4
) (
    input  wire                clk,
    input  wire                rst,
    input  wire [       N-1:0] request,
    input  wire                ready,
    output wire [       N-1:0] grant,
    output wire [clog2(N)-1:0] grant_index,
    output wire                grant_valid
);

  function integer clog2;
    input integer value;
    begin
      clog2 = 1;
      while ((1 << clog2) < value) begin
        clog2 = clog2 + 1;
      end
    end
  endfunction

  localparam IW = clog2(N);

  // ==========================================================================
  // Round robin, held while the picked request waits
  // ==========================================================================
  // A requester holds its request until it is taken, so the held index stays
  // valid. A request that arrives meanwhile cannot take over the output.
  wire [ N-1:0] arb_grant;
  wire [IW-1:0] arb_index;
  wire          arb_valid;
  reg           hold_reg;
  reg  [IW-1:0] hold_index_reg;

  dn_rr_arb #(
      .N(N)
  ) u_arb (
      .clk        (clk),
      .rst        (rst),
      .request    (request),
      .advance    (ready & ~hold_reg),
      .grant      (arb_grant),
      .grant_index(arb_index),
      .grant_valid(arb_valid)
  );

  wire [N-1:0] one = {{(N - 1) {1'b0}}, 1'b1};

  assign grant_index = hold_reg ? hold_index_reg : arb_index;
  assign grant_valid = hold_reg | arb_valid;
  assign grant       = hold_reg ? (one << hold_index_reg) : arb_grant;

  always @(posedge clk) begin
    if (rst) begin
      hold_reg <= 1'b0;
    end else begin
      hold_reg <= grant_valid & ~ready;
    end
    hold_index_reg <= grant_index;
  end

endmodule
