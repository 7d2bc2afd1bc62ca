// ----------------------------------------------------------------------------
// dn_rr_arb_chk.sv
// Bound assertions of the round-robin arbiter
// ----------------------------------------------------------------------------
module dn_rr_arb_chk #(
    parameter int N  = 4,
    parameter int IW = 2
) (
    input logic          clk,
    input logic          rst,
    input logic [ N-1:0] request,
    input logic          advance,
    input logic [ N-1:0] grant,
    input logic [IW-1:0] grant_index,
    input logic          grant_valid
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (rst);

  // ==========================================================================
  // Grant shape
  // ==========================================================================
  grant_onehot :
  assert property ($onehot0(grant))
  else $error("dn_rr_arb: more than one grant");

  grant_requested :
  assert property ((grant & ~request) == '0)
  else $error("dn_rr_arb: grant without request");

  valid_matches :
  assert property (grant_valid == (request != '0) && grant_valid == (grant != '0))
  else $error("dn_rr_arb: grant_valid does not match request and grant");

  index_matches :
  assert property (grant_valid |-> grant[grant_index])
  else $error("dn_rr_arb: grant_index does not name the grant");

  // ==========================================================================
  // Fairness
  // ==========================================================================
  // A requester passed over by N advances while it kept requesting has been
  // starved.
  int passed_over[N];

  always_ff @(posedge clk) begin
    for (int i = 0; i < N; i++) begin
      if (rst || !request[i] || grant[i]) begin
        passed_over[i] <= 0;
      end else if (advance && grant_valid) begin
        passed_over[i] <= passed_over[i] + 1;
      end
    end
  end

  for (genvar i = 0; i < N; i++) begin : g_fair
    no_starvation :
    assert property (passed_over[i] < N)
    else $error("dn_rr_arb: requester %0d passed over %0d times", i, passed_over[i]);
  end

endmodule

bind dn_rr_arb dn_rr_arb_chk #(
    .N (N),
    .IW(IW)
) dn_rr_arb_chk_inst (
    .clk        (clk),
    .rst        (rst),
    .request    (request),
    .advance    (advance),
    .grant      (grant),
    .grant_index(grant_index),
    .grant_valid(grant_valid)
);
