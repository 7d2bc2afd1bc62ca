// ----------------------------------------------------------------------------
// dn_sched_wqe_keys.v
// Whole-WQE lkey checks before a first packet
// ----------------------------------------------------------------------------
`include "dn_defs.vh"
`include "dn_sched_defs.vh"

module dn_sched_wqe_keys #(
    parameter CONTEXTS = 16,
    parameter CTX_W    = 4,
    parameter JOBS     = 7,
    parameter LATE     = 24
) (
    input wire clk,
    input wire rst,

    // body reads in flight, each holding room for one job
    input  wire body_load,
    output wire room,

    // checks of one plan
    input wire                       plan_valid,
    input wire [          CTX_W-1:0] plan_ctx,
    input wire [                3:0] plan_check,
    input wire                       plan_write,
    input wire [`DN_WQE_SGE_W*4-1:0] plan_sge,
    input wire [               15:0] plan_pd,

    // requests, taken when the key port register is free
    output wire                  req_valid,
    input  wire                  req_take,
    output reg  [`DN_KREQ_W-1:0] req_data,

    // answers carrying the whole-check tag bit
    input wire                  rsp_valid,
    // Only the status and the tag are read from an answer.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`DN_KRSP_W-1:0] rsp_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // per-context results
    output wire [  CONTEXTS-1:0] busy,
    output wire [  CONTEXTS-1:0] late,
    output wire [  CONTEXTS-1:0] done,
    output wire [CONTEXTS*8-1:0] error_table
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

  localparam N = CONTEXTS;
  localparam JOB_W = CTX_W + 4 + 1 + 16 + 4 * `DN_WQE_SGE_W;
  localparam COUNT_W = clog2(JOBS + 1);

  integer i;

  // ==========================================================================
  // Job queue and reservations
  // ==========================================================================
  // A body read reserves one job entry until its plan comes out, so a plan
  // always finds room and the plan pipeline never stalls.
  reg  [COUNT_W-1:0] flight_reg;
  wire [COUNT_W-1:0] queued;
  wire               job_valid;
  wire [  JOB_W-1:0] job;
  wire               job_pop;
  wire               job_push = plan_valid && (plan_check != 4'd0);

  assign room = ({1'b0, flight_reg} + {1'b0, queued}) < JOBS;

  always @(posedge clk) begin
    if (rst) begin
      flight_reg <= {COUNT_W{1'b0}};
    end else begin
      flight_reg <= flight_reg + {{(COUNT_W - 1) {1'b0}}, body_load} -
                    {{(COUNT_W - 1) {1'b0}}, plan_valid};
    end
  end

  dn_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(JOBS)
  ) u_jobs (
      .clk    (clk),
      .rst    (rst),
      .s_valid(job_push),
      // slang lint_off empty-output-connection
      /* verilator lint_off PINCONNECTEMPTY */
      .s_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      // slang lint_on empty-output-connection
      .s_data ({plan_sge, plan_pd, plan_write, plan_check, plan_ctx}),
      .m_valid(job_valid),
      .m_ready(job_pop),
      .m_data (job),
      .count  (queued)
  );

  // ==========================================================================
  // Requests, one SGE of the head job at a time
  // ==========================================================================
  wire [           CTX_W-1:0] job_ctx = job[0+:CTX_W];
  wire [                 3:0] job_check = job[CTX_W+:4];
  wire                        job_write = job[CTX_W+4];
  wire [                15:0] job_pd = job[CTX_W+5+:16];
  wire [`DN_WQE_SGE_W*4-1:0] job_sge = job[CTX_W+21+:4*`DN_WQE_SGE_W];
  reg  [                 3:0] sent_reg;
  wire [                 3:0] left = job_check & ~sent_reg;
  reg  [                 1:0] pick;
  reg  [                 3:0] pick_bit;

  always @(*) begin
    pick = 2'd0;
    for (i = 3; i >= 0; i = i - 1) begin
      if (left[i]) begin
        pick = i[1:0];
      end
    end
    pick_bit = 4'd1 << pick;
  end

  assign req_valid = job_valid;
  assign job_pop   = req_take && ((left & ~pick_bit) == 4'd0);

  always @(posedge clk) begin
    if (rst) begin
      sent_reg <= 4'd0;
    end else if (job_pop) begin
      sent_reg <= 4'd0;
    end else if (req_take) begin
      sent_reg <= sent_reg | pick_bit;
    end
  end

  // The tag is the context, the SGE and the whole-check bit.
  wire [`DN_WQE_SGE_W-1:0] sge = job_sge[pick*`DN_WQE_SGE_W+:`DN_WQE_SGE_W];

  always @(*) begin
    req_data                  = {`DN_KREQ_W{1'b0}};
    req_data[`DN_KREQ_KEY]    = sge[127:96];
    req_data[`DN_KREQ_VA]     = sge[63:0];
    req_data[`DN_KREQ_LEN]    = sge[95:64];
    req_data[`DN_KREQ_ACCESS] = {3'd0, job_write} << `DN_ACC_LOCAL_WRITE;
    req_data[`DN_KREQ_PD]     = job_pd;
    req_data[`DN_KREQ_TAG]    = {8'd0, 1'b1, 1'b0, pick, job_ctx};
  end

  // ==========================================================================
  // Answers
  // ==========================================================================
  // the tag's upper bits name the SGE and the check kind
  /* verilator lint_off UNUSEDSIGNAL */
  wire [          15:0] rsp_tag = rsp_data[`DN_KRSP_TAG];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [     CTX_W-1:0] rsp_ctx = rsp_tag[CTX_W-1:0];
  wire [           2:0] rsp_status = rsp_data[`DN_KRSP_STATUS];
  reg  [           2:0] out_reg  [0:N-1];
  reg  [           4:0] age_reg  [0:N-1];
  reg  [         N-1:0] retry_reg;
  reg  [           7:0] error_reg[0:N-1];

  always @(posedge clk) begin
    if (rst) begin
      for (i = 0; i < N; i = i + 1) begin
        out_reg[i]   <= 3'd0;
        age_reg[i]   <= 5'd0;
        error_reg[i] <= 8'd0;
      end
      retry_reg <= {N{1'b0}};
    end else begin
      for (i = 0; i < N; i = i + 1) begin
        if ((out_reg[i] != 3'd0) && (age_reg[i] != 5'd31)) begin
          age_reg[i] <= age_reg[i] + 1'b1;
        end
      end
      if (plan_valid) begin
        out_reg[plan_ctx]   <= {2'd0, plan_check[0]} + {2'd0, plan_check[1]} +
                               {2'd0, plan_check[2]} + {2'd0, plan_check[3]};
        age_reg[plan_ctx]   <= 5'd0;
        retry_reg[plan_ctx] <= 1'b0;
        error_reg[plan_ctx] <= 8'd0;
      end
      if (rsp_valid) begin
        out_reg[rsp_ctx] <= out_reg[rsp_ctx] - 1'b1;
        if (rsp_status == `DN_KS_RETRY) begin
          retry_reg[rsp_ctx] <= 1'b1;
        end else if (rsp_status == `DN_KS_HOST_ERR) begin
          error_reg[rsp_ctx] <= `DN_CQS_FATAL_ERR;
        end else if (rsp_status != `DN_KS_OK) begin
          error_reg[rsp_ctx] <= `DN_CQS_LOC_PROT_ERR;
        end
      end
    end
  end

  genvar entry;

  generate
    for (entry = 0; entry < N; entry = entry + 1) begin : g_result
      assign busy[entry] = (out_reg[entry] != 3'd0);
      assign late[entry] = busy[entry] && (age_reg[entry] >= LATE[4:0]);
      assign done[entry] = !busy[entry] && (retry_reg[entry] || (error_reg[entry] != 8'd0));
      assign error_table[entry*8+:8] = error_reg[entry];
    end
  endgenerate

endmodule
