// ----------------------------------------------------------------------------
// dn_resp_state_chk.sv
// Responder updates never held by duplicate jobs
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_resp_state_chk (
    input logic       clk,
    input logic       rst,
    input logic       run,
    input logic       s_update_valid,
    input logic       s_update_ready,
    input logic       s_drop_valid,
    input logic       done_valid,
    input logic       dup_park,
    input logic       dup_drop,
    input logic       job_room,
    input logic [3:0] dup_valid_reg
);

  // Only a QP error or a done notice takes the state ahead of an update.
  // An update held for any other reason would tie the commit stage to
  // response staging.
  a_update_taken :
  assert property (@(posedge clk) disable iff (rst)
    run && s_update_valid && !s_drop_valid && !done_valid |-> s_update_ready)
  else
    $error("dn_resp_state: update held without a QP error or done notice");

  // Counts
  longint parked = 0;
  longint dropped = 0;
  longint full_cycles = 0;
  longint full_run = 0;
  longint longest_full = 0;

  always @(posedge clk) begin
    if (!rst && run) begin
      if (dup_park) parked++;
      if (dup_drop) dropped++;
      if (!job_room && dup_valid_reg == 4'hf) begin
        full_cycles++;
        full_run++;
        if (full_run > longest_full) longest_full = full_run;
      end else begin
        full_run = 0;
      end
    end
  end

  final begin
    $display("%m: %0d duplicate jobs parked, %0d dropped, %0d cycles with the job queue and duplicate slots full, longest %0d",
             parked, dropped, full_cycles, longest_full);
  end

endmodule

bind dn_resp_state dn_resp_state_chk u_state_chk (
    .clk           (clk),
    .rst           (rst),
    .run           (run),
    .s_update_valid(s_update_valid),
    .s_update_ready(s_update_ready),
    .s_drop_valid  (s_drop_valid),
    .done_valid    (done_valid),
    .dup_park      (dup_park),
    .dup_drop      (dup_drop),
    .job_room      (job_room),
    .dup_valid_reg (dup_valid_reg)
);
