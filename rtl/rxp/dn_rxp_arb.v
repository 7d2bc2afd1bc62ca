// ----------------------------------------------------------------------------
// dn_rxp_arb.v
// Two-level round-robin arbiter for wide request sets
// ----------------------------------------------------------------------------
module dn_rxp_arb #(
    parameter N     = 256,
    parameter GROUP = 16
) (
    input  wire                clk,
    input  wire                rst,
    input  wire [       N-1:0] request,
    input  wire                advance,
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

  localparam GROUPS = N / GROUP;
  localparam GW = clog2(GROUPS);
  localparam MW = clog2(GROUP);

  // ==========================================================================
  // Members of each group
  // ==========================================================================
  // Every group keeps its own pointer, which moves only when the group's
  // grant is used, so each requester waits at most one turn of every group.
  wire [   GROUPS-1:0] group_request;
  wire [GROUPS*MW-1:0] member_index;
  wire [       GW-1:0] group_index;
  wire                 group_valid;

  genvar g;
  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_group
      assign group_request[g] = |request[g*GROUP+:GROUP];

      dn_rr_arb #(
          .N(GROUP)
      ) u_member_arb (
          .clk        (clk),
          .rst        (rst),
          .request    (request[g*GROUP+:GROUP]),
          .advance    (advance && group_valid && (group_index == g)),
          // slang lint_off empty-output-connection
          /* verilator lint_off PINCONNECTEMPTY */
          .grant      (),
          .grant_valid(),
          /* verilator lint_on PINCONNECTEMPTY */
          // slang lint_on empty-output-connection
          .grant_index(member_index[g*MW+:MW])
      );
    end
  endgenerate

  // ==========================================================================
  // Groups
  // ==========================================================================
  dn_rr_arb #(
      .N(GROUPS)
  ) u_group_arb (
      .clk        (clk),
      .rst        (rst),
      .request    (group_request),
      .advance    (advance),
      // slang lint_off empty-output-connection
      /* verilator lint_off PINCONNECTEMPTY */
      .grant      (),
      /* verilator lint_on PINCONNECTEMPTY */
      // slang lint_on empty-output-connection
      .grant_index(group_index),
      .grant_valid(group_valid)
  );

  assign grant_index = {group_index, member_index[group_index*MW+:MW]};
  assign grant_valid = group_valid;

endmodule
