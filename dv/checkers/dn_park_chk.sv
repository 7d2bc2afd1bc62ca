// ----------------------------------------------------------------------------
// dn_park_chk.sv
// Bound assertions of the per-key park lists
// ----------------------------------------------------------------------------
module dn_park_chk #(
    parameter int KEYS    = 16384,
    parameter int ENTRIES = 256,
    parameter int WIDTH   = 64,
    parameter int KW      = 14,
    parameter int EW      = 8
) (
    input logic             clk,
    input logic             rst,
    input logic             init_done,
    input logic             s_valid,
    input logic             s_ready,
    input logic [   KW-1:0] s_key,
    input logic [WIDTH-1:0] s_data,
    input logic             head_valid,
    input logic             head_rsp_valid,
    input logic             pop_valid,
    input logic [   KW-1:0] pop_key,
    input logic [     EW:0] free_count
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (rst);

  // Entries held per key and in all
  int held_reg[KEYS];
  int total_reg;
  wire push = s_valid && s_ready;

  always_ff @(posedge clk) begin
    if (rst) begin
      foreach (held_reg[k]) held_reg[k] <= 0;
      total_reg <= 0;
    end else begin
      // A push and a pop of one key in one cycle cancel
      if (push && !(pop_valid && s_key == pop_key)) begin
        held_reg[s_key] <= held_reg[s_key] + 1;
      end
      if (pop_valid && !(push && s_key == pop_key)) begin
        held_reg[pop_key] <= held_reg[pop_key] - 1;
      end
      total_reg <= total_reg + int'(push) - int'(pop_valid);
    end
  end

  // Push offered in the last cycle
  logic [KW+WIDTH-1:0] push_last;

  always_ff @(posedge clk) begin
    push_last <= {s_key, s_data};
  end

  // ==========================================================================
  // Start-up and handshakes
  // ==========================================================================
  nothing_before_init :
  assert property (!init_done |-> !s_ready && !head_valid && !pop_valid)
  else $error("dn_park: transfer before init_done");

  init_stays :
  assert property (!rst && init_done |=> init_done)
  else $error("dn_park: init_done fell without reset");

  low_after_reset :
  assert property (disable iff (1'b0) rst |=> !init_done && !s_ready && !head_rsp_valid)
  else $error("dn_park: ready or response after reset");

  input_held :
  assert property (!rst && s_valid && !s_ready |=> s_valid && push_last === {s_key, s_data})
  else $error("dn_park: push dropped or changed before it was taken");

  control_known :
  assert property (!$isunknown({init_done, s_ready, head_rsp_valid}))
  else $error("dn_park: unknown control output");

  // ==========================================================================
  // Lookup latency
  // ==========================================================================
  response_follows :
  assert property (!rst && head_valid |-> ##2 head_rsp_valid)
  else $error("dn_park: no response two cycles after a head lookup");

  response_has_lookup :
  assert property (head_rsp_valid |-> $past(head_valid, 2))
  else $error("dn_park: response without a lookup");

  // ==========================================================================
  // Lists and pool
  // ==========================================================================
  pop_of_held :
  assert property (pop_valid |-> held_reg[pop_key] > 0)
  else $error("dn_park: pop of the empty list of key %0d", pop_key);

  pool_bound :
  assert property (s_ready |-> free_count != 0)
  else $error("dn_park: ready with the pool full");

  entries_conserved :
  assert property (init_done |-> int'(free_count) + total_reg == ENTRIES)
  else $error("dn_park: %0d free and %0d held of %0d", free_count, total_reg, ENTRIES);

endmodule

bind dn_park dn_park_chk #(
    .KEYS   (KEYS),
    .ENTRIES(ENTRIES),
    .WIDTH  (WIDTH),
    .KW     (KW),
    .EW     (EW)
) dn_park_chk_inst (
    .clk           (clk),
    .rst           (rst),
    .init_done     (init_done),
    .s_valid       (s_valid),
    .s_ready       (s_ready),
    .s_key         (s_key),
    .s_data        (s_data),
    .head_valid    (head_valid),
    .head_rsp_valid(head_rsp_valid),
    .pop_valid     (pop_valid),
    .pop_key       (pop_key),
    .free_count    (free_count)
);
