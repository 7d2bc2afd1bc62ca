// ----------------------------------------------------------------------------
// dn_rel_jobs_chk.sv
// Parked placement jobs: slots, counts and order
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_rel_jobs_chk #(
    parameter WIDTH = 64
) (
    input wire                   clk,
    input wire                   rst,
    input wire [            7:0] hit,
    input wire                   job_take,
    input wire                   park_push,
    input wire [`DN_CSLOT_W-1:0] job_cslot,
    input wire [      WIDTH-1:0] job_data,
    input wire                   pop_valid,
    input wire [            7:0] parked_any,
    input wire [            2:0] pop_slot,
    input wire                   park_rsp_valid,
    input wire                   park_rsp_empty,
    input wire [            3:0] out_count,
    input wire                   pop_1_reg,
    input wire                   m_valid,
    input wire                   m_ready,
    input wire [      WIDTH-1:0] m_data
);

  // ==========================================================================
  // Slots and pops
  // ==========================================================================
  a_one_slot :
  assert property (@(posedge clk) disable iff (rst) $onehot0(hit));

  a_pop_parked :
  assert property (@(posedge clk) disable iff (rst) pop_valid |-> parked_any[pop_slot]);

  a_pop_found :
  assert property (@(posedge clk) disable iff (rst) park_rsp_valid |-> !park_rsp_empty);

  a_out_room :
  assert property (@(posedge clk) disable iff (rst)
      5'(out_count) + 5'(pop_1_reg) + 5'(park_rsp_valid) <= 5'd8);

  // a job of a QP with parked jobs never passes them
  a_parked_stay :
  assert property (@(posedge clk) disable iff (rst) job_take && hit != '0 |-> park_push);

  // ==========================================================================
  // Order of each QP's jobs
  // ==========================================================================
  typedef bit [WIDTH-1:0] job_t;
  job_t waiting[int][$];
  int   parked_peak = 0;
  int   parked_now = 0;

  always @(posedge clk) begin
    bit found;
    if (rst) begin
      waiting.delete();
      parked_now = 0;
    end else begin
      if (m_valid && m_ready) begin
        found = 1'b0;
        foreach (waiting[key]) begin
          if (waiting[key].size() != 0 && waiting[key][0] === m_data) begin
            void'(waiting[key].pop_front());
            found = 1'b1;
            break;
          end
        end
        if (!found) begin
          $error("dn_rel_jobs_chk: a job left ahead of an older job of its QP, or without entering");
        end
      end
      if (job_take) begin
        waiting[int'(job_cslot)].push_back(job_data);
      end
      parked_now = parked_now + (park_push ? 1 : 0) - (pop_valid ? 1 : 0);
      if (parked_now > parked_peak) parked_peak = parked_now;
    end
  end

  final $display("%m: most placement jobs parked %0d", parked_peak);

endmodule

bind dn_rel_jobs dn_rel_jobs_chk #(
    .WIDTH(WIDTH)
) chk (
    .clk           (clk),
    .rst           (rst),
    .hit           (hit),
    .job_take      (job_take),
    .park_push     (park_push),
    .job_cslot     (s_job_cslot),
    .job_data      (s_job_data),
    .pop_valid     (pop_valid),
    .parked_any    (parked_any),
    .pop_slot      (pop_slot),
    .park_rsp_valid(park_rsp_valid),
    .park_rsp_empty(park_rsp_empty),
    .out_count     (out_count),
    .pop_1_reg     (pop_1_reg),
    .m_valid       (m_job_valid),
    .m_ready       (m_job_ready),
    .m_data        (m_job_data)
);
