// ----------------------------------------------------------------------------
// dn_rr_arb.v
// Round-robin arbiter with a registered priority pointer
// ----------------------------------------------------------------------------
// The grant follows request in the same cycle. The pointer moves past the
// granted requester only when advance is high, so a grant that is not used
// keeps its priority.
module dn_rr_arb #(
    parameter N = 4
) (
    input  wire                clk,
    input  wire                rst,
    input  wire [       N-1:0] request,
    input  wire                advance,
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
  // Grant
  // ==========================================================================
  // mask_reg marks the requesters after the last one advanced past. The
  // lowest masked request wins, else the lowest request of all.
  reg     [ N-1:0] mask_reg;
  wire    [ N-1:0] masked;
  wire    [ N-1:0] masked_first;
  wire    [ N-1:0] request_first;
  reg     [IW-1:0] index;
  integer          i;

  assign masked        = request & mask_reg;
  assign masked_first  = masked & (~masked + {{(N - 1) {1'b0}}, 1'b1});
  assign request_first = request & (~request + {{(N - 1) {1'b0}}, 1'b1});
  assign grant         = (masked != {N{1'b0}}) ? masked_first : request_first;
  assign grant_valid   = (request != {N{1'b0}});

  always @* begin
    index = {IW{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      index = index | (i[IW-1:0] & {IW{grant[i]}});
    end
  end

  assign grant_index = index;

  // ==========================================================================
  // Pointer
  // ==========================================================================
  always @(posedge clk) begin
    if (rst) begin
      mask_reg <= {N{1'b1}};
    end else if (advance && grant_valid) begin
      mask_reg <= ~(grant | (grant -{{(N - 1) {1'b0}}, 1'b1}));
    end
  end

endmodule
