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
    parameter LATE     = 24,
    parameter WALKERS  = 2,
    parameter WINDOW   = 4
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
  localparam SGE_W = `DN_WQE_SGE_W;
  localparam STEP_W = 17;
  localparam JOB_W = CTX_W + 4 + 1 + 16 + 4 * SGE_W + 4;
  localparam COUNT_W = clog2(JOBS + 1);
  localparam WALK_W = clog2(WALKERS);

  integer i;
  integer w;

  // step tags out, outcome so far, cycles without an answer
  reg [WINDOW-1:0] out_reg    [0:N-1];
  reg [       7:0] error_reg  [0:N-1];
  reg [       4:0] wait_reg   [0:N-1];
  reg [     N-1:0] pending_reg;
  reg [     N-1:0] retry_reg;

  // ==========================================================================
  // Job queue and reservations
  // ==========================================================================
  // A body read reserves one job until its plan comes out, so a plan always
  // finds room and the plan pipeline never stalls. Jobs being walked are
  // held in the walkers and need no room.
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

  // Last step of an SGE, one step for each 16 pages of 4 KB past its first
  // page and one more for the line of its last page. The key cache holds a
  // step of a 2 MB region at the SGE's last page.
  function [STEP_W-1:0] last_step_of;
    input [11:0] offset;
    input [31:0] length;
    // the offset inside the last page is not needed
    /* verilator lint_off UNUSEDSIGNAL */
    reg [32:0] end_byte;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      end_byte     = {21'd0, offset} + {1'b0, length} - 33'd1;
      last_step_of = end_byte[32:16] + {16'd0, (end_byte[15:12] != 4'd0)};
    end
  endfunction

  // The queue keeps only whether each SGE ends in its first step, which is
  // all the head needs, so its seven jobs stay below the RAM size.
  reg [3:0] plan_one_step;

  always @(*) begin
    for (i = 0; i < 4; i = i + 1) begin
      plan_one_step[i] = (last_step_of(plan_sge[i*SGE_W+:12], plan_sge[i*SGE_W+64+:32]) ==
                          {STEP_W{1'b0}});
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
      .s_data ({plan_one_step, plan_sge, plan_pd, plan_write, plan_check, plan_ctx}),
      .m_valid(job_valid),
      .m_ready(job_pop),
      .m_data (job),
      .count  (queued)
  );

  // ==========================================================================
  // Walkers
  // ==========================================================================
  // Each walker sends the line steps of one job, SGE by SGE, and keeps at
  // most WINDOW of them out. The queue head sends its first step itself and
  // goes to a free walker only when it has more, so a job of one step never
  // waits for a walker. The walkers and the head take the port in turn, so a
  // walker whose steps wait on fills holds neither the port nor the other
  // jobs.
  localparam HEAD = WALKERS;
  localparam CANDIDATES = WALKERS + 1;
  localparam PICK_W = clog2(CANDIDATES);
  localparam [PICK_W:0] CANDIDATE_COUNT = CANDIDATES;
  localparam SLOTS = 1 << PICK_W;

  reg  [ WALKERS-1:0] walk_valid_reg;
  reg  [  JOB_W-1:0] walk_job_reg  [0:WALKERS-1];
  reg  [ STEP_W-1:0] walk_step_reg [0:WALKERS-1];
  reg  [4*STEP_W-1:0] walk_last_reg [0:WALKERS-1];
  reg  [ PICK_W-1:0] turn_reg;

  // padded to a power of two so that every pick value reads an entry
  reg  [  JOB_W-1:0] cand_job      [0:SLOTS-1];
  reg  [ STEP_W-1:0] cand_step     [0:SLOTS-1];
  reg  [  CTX_W-1:0] cand_ctx      [0:SLOTS-1];
  reg  [        3:0] cand_check    [0:SLOTS-1];
  reg  [        1:0] cand_sge      [0:SLOTS-1];
  reg  [   SLOTS-1:0] cand_ready;
  reg  [ WALKERS-1:0] walk_failed;

  // free walker for the rest of the head's job
  reg  [  WALK_W-1:0] load_index;
  reg                 load_found;
  reg                 head_single;
  reg  [         3:0] head_one_step;

  always @(*) begin
    for (w = 0; w < CANDIDATES; w = w + 1) begin
      if (w == HEAD) begin
        cand_job[w]  = job;
        cand_step[w] = {STEP_W{1'b0}};
      end else begin
        cand_job[w]  = walk_job_reg[w];
        cand_step[w] = walk_step_reg[w];
      end
      cand_ctx[w]   = cand_job[w][0+:CTX_W];
      cand_check[w] = cand_job[w][CTX_W+:4];
      cand_sge[w]   = 2'd0;
      for (i = 3; i >= 0; i = i - 1) begin
        if (cand_check[w][i]) begin
          cand_sge[w] = i[1:0];
        end
      end
    end

    load_index = {WALK_W{1'b0}};
    load_found = 1'b0;
    for (w = WALKERS - 1; w >= 0; w = w - 1) begin
      if (!walk_valid_reg[w]) begin
        load_index = w[WALK_W-1:0];
        load_found = 1'b1;
      end
    end

    // one SGE whose first step is its last
    head_one_step = job[CTX_W+21+4*SGE_W+:4];
    head_single = (cand_check[HEAD] == (4'd1 << cand_sge[HEAD])) &&
                  head_one_step[cand_sge[HEAD]];

    for (w = 0; w < WALKERS; w = w + 1) begin
      walk_failed[w] = walk_valid_reg[w] &&
                       (retry_reg[cand_ctx[w]] || (error_reg[cand_ctx[w]] != 8'd0));
      cand_ready[w]  = walk_valid_reg[w] && !walk_failed[w] && !(&out_reg[cand_ctx[w]]);
    end
    cand_ready[HEAD] = job_valid && (load_found || head_single);

    for (w = CANDIDATES; w < SLOTS; w = w + 1) begin
      cand_job[w]   = {JOB_W{1'b0}};
      cand_step[w]  = {STEP_W{1'b0}};
      cand_ctx[w]   = {CTX_W{1'b0}};
      cand_check[w] = 4'd0;
      cand_sge[w]   = 2'd0;
      cand_ready[w] = 1'b0;
    end
  end

  // round robin from the candidate after the last one served
  reg [PICK_W-1:0] pick;
  reg              pick_found;
  reg [  PICK_W:0] candidate;

  always @(*) begin
    pick       = {PICK_W{1'b0}};
    pick_found = 1'b0;
    for (w = CANDIDATES - 1; w >= 0; w = w - 1) begin
      candidate = {1'b0, turn_reg} + w[PICK_W:0];
      if (candidate >= CANDIDATE_COUNT) begin
        candidate = candidate - CANDIDATE_COUNT;
      end
      if (cand_ready[candidate[PICK_W-1:0]]) begin
        pick       = candidate[PICK_W-1:0];
        pick_found = 1'b1;
      end
    end
  end

  wire pick_head = (pick == HEAD[PICK_W-1:0]);

  assign req_valid = pick_found;
  assign job_pop   = req_take && pick_head;

  // the step picked and the SGE it belongs to
  wire [  JOB_W-1:0] pick_job = cand_job[pick];
  wire [  CTX_W-1:0] pick_ctx = cand_ctx[pick];
  wire [        3:0] pick_check = cand_check[pick];
  wire [        1:0] pick_sge = cand_sge[pick];
  wire [ STEP_W-1:0] pick_step = cand_step[pick];
  wire               pick_write = pick_job[CTX_W+4];
  wire [       15:0] pick_pd = pick_job[CTX_W+5+:16];
  wire [  SGE_W-1:0] sge = pick_job[CTX_W+21+pick_sge*SGE_W+:SGE_W];
  wire [4*STEP_W-1:0] pick_last = walk_last_reg[pick[WALK_W-1:0]];
  wire               sge_ends = pick_head ? head_one_step[pick_sge] :
                                            (pick_step == pick_last[pick_sge*STEP_W+:STEP_W]);
  wire [        3:0] pick_left = pick_check & ~(4'd1 << pick_sge);
  wire               pick_over = sge_ends && (pick_left == 4'd0);
  wire [WINDOW-1:0]  pick_out = out_reg[pick_ctx];
  wire [WALK_W-1:0]  pick_walker = pick_head ? load_index : pick[WALK_W-1:0];
  wire               walker_write = req_take && !(pick_head && pick_over);
  reg  [        2:0] step_tag;

  always @(*) begin
    step_tag = 3'd0;
    for (i = WINDOW - 1; i >= 0; i = i - 1) begin
      if (!pick_out[i]) begin
        step_tag = i[2:0];
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      walk_valid_reg <= {WALKERS{1'b0}};
      turn_reg       <= {PICK_W{1'b0}};
    end else begin
      // A failed job stops at once, since its remaining steps cannot change
      // the outcome.
      for (w = 0; w < WALKERS; w = w + 1) begin
        if (walk_failed[w]) begin
          walk_valid_reg[w] <= 1'b0;
        end
      end
      if (req_take) begin
        turn_reg <= (pick == HEAD[PICK_W-1:0]) ? {PICK_W{1'b0}} : pick + 1'b1;
      end
      if (walker_write) begin
        walk_valid_reg[pick_walker] <= !pick_over;
      end
    end
  end

  always @(posedge clk) begin
    if (walker_write && pick_head) begin
      for (i = 0; i < 4; i = i + 1) begin
        walk_last_reg[pick_walker][i*STEP_W+:STEP_W] <=
            last_step_of(pick_job[CTX_W+21+i*SGE_W+:12], pick_job[CTX_W+21+i*SGE_W+64+:32]);
      end
    end
    if (walker_write) begin
      walk_job_reg[pick_walker] <= pick_job;
      if (sge_ends) begin
        walk_job_reg[pick_walker][CTX_W+:4] <= pick_left;
        walk_step_reg[pick_walker]          <= {STEP_W{1'b0}};
      end else begin
        walk_step_reg[pick_walker] <= pick_step + 1'b1;
      end
    end
  end

  // The tag is the context, the SGE, the whole-check bit and the step tag.
  always @(*) begin
    req_data                      = {`DN_KREQ_W{1'b0}};
    req_data[`DN_KREQ_KEY]        = sge[127:96];
    req_data[`DN_KREQ_VA]         = sge[63:0];
    req_data[`DN_KREQ_LEN]        = sge[95:64];
    req_data[`DN_KREQ_ACCESS]     = {3'd0, pick_write} << `DN_ACC_LOCAL_WRITE;
    req_data[`DN_KREQ_PD]         = pick_pd;
    req_data[`DN_KREQ_TAG]        = {5'd0, step_tag, 1'b1, 1'b0, pick_sge, pick_ctx};
    req_data[`DN_KREQ_LINE_CHECK] = 1'b1;
    req_data[`DN_KREQ_STEP]       = pick_step;
  end

  // ==========================================================================
  // Answers
  // ==========================================================================
  // the tag's upper bits name the step, the SGE and the check kind
  /* verilator lint_off UNUSEDSIGNAL */
  wire [     15:0] rsp_tag = rsp_data[`DN_KRSP_TAG];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CTX_W-1:0] rsp_ctx = rsp_tag[CTX_W-1:0];
  wire [      2:0] rsp_step = rsp_tag[10:8];
  wire [      2:0] rsp_status = rsp_data[`DN_KRSP_STATUS];


  always @(posedge clk) begin
    if (rst) begin
      for (i = 0; i < N; i = i + 1) begin
        out_reg[i]   <= {WINDOW{1'b0}};
        wait_reg[i]  <= 5'd0;
        error_reg[i] <= 8'd0;
      end
      pending_reg <= {N{1'b0}};
      retry_reg   <= {N{1'b0}};
    end else begin
      for (i = 0; i < N; i = i + 1) begin
        if ((out_reg[i] != {WINDOW{1'b0}}) && (wait_reg[i] != 5'd31)) begin
          wait_reg[i] <= wait_reg[i] + 1'b1;
        end
        out_reg[i] <= (out_reg[i] &
                       ~({{(WINDOW - 1) {1'b0}}, rsp_valid && (rsp_ctx == i[CTX_W-1:0])} <<
                         rsp_step)) |
                      ({{(WINDOW - 1) {1'b0}}, req_take && (pick_ctx == i[CTX_W-1:0])} <<
                       step_tag);
      end
      for (w = 0; w < WALKERS; w = w + 1) begin
        if (walk_failed[w]) begin
          pending_reg[cand_ctx[w]] <= 1'b0;
        end
      end
      if (req_take && pick_over) begin
        pending_reg[pick_ctx] <= 1'b0;
      end
      if (plan_valid) begin
        pending_reg[plan_ctx] <= plan_check != 4'd0;
        wait_reg[plan_ctx]    <= 5'd0;
        retry_reg[plan_ctx]   <= 1'b0;
        error_reg[plan_ctx]   <= 8'd0;
      end
      // A context is late once its steps have been out LATE cycles without
      // an answer, which only a miss takes.
      if (rsp_valid) begin
        wait_reg[rsp_ctx] <= 5'd0;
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
      assign busy[entry] = pending_reg[entry] || (out_reg[entry] != {WINDOW{1'b0}});
      assign late[entry] = (out_reg[entry] != {WINDOW{1'b0}}) && (wait_reg[entry] >= LATE[4:0]);
      assign done[entry] = !busy[entry] && (retry_reg[entry] || (error_reg[entry] != 8'd0));
      assign error_table[entry*8+:8] = error_reg[entry];
    end
  endgenerate

endmodule
