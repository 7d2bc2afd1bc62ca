// ----------------------------------------------------------------------------
// dn_rel_place_chk.sv
// READ placement release and marker windows
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_rel_place_chk (
    input wire       clk,
    input wire       rst,
    input wire [3:0] loaded_reg,
    input wire [3:0] done_reg,
    input wire [7:0] jobs_taken_reg,
    input wire [7:0] jobs_released_reg,
    input wire       data_take,
    input wire       release_pop
);

  // The release and marker queues compare counts as signed differences, so
  // the pieces in the row writer and the data jobs in placement must stay
  // below half of each count's range.
  wire [3:0] pieces_in_writer = loaded_reg - done_reg;
  wire [7:0] jobs_in_flight = jobs_taken_reg - jobs_released_reg;

  a_pieces_in_writer :
  assert property (@(posedge clk) disable iff (rst) pieces_in_writer < 4'd8);

  a_jobs_in_flight :
  assert property (@(posedge clk) disable iff (rst) jobs_in_flight < 8'd128);

  // every release answers a data job taken before it
  a_release_after_job :
  assert property (@(posedge clk) disable iff (rst)
      release_pop |-> (jobs_in_flight != 8'd0) || data_take);

endmodule

bind dn_rel_place dn_rel_place_chk chk (
    .clk              (clk),
    .rst              (rst),
    .loaded_reg       (loaded_reg),
    .done_reg         (done_reg),
    .jobs_taken_reg   (jobs_taken_reg),
    .jobs_released_reg(jobs_released_reg),
    .data_take        (data_take),
    .release_pop      (release_pop)
);
