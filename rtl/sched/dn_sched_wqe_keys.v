// ----------------------------------------------------------------------------
// dn_sched_wqe_keys.v
// Whole-WQE lkey checks before a first packet
// ----------------------------------------------------------------------------
`include "dn_defs.vh"
`include "dn_sched_defs.vh"

module dn_sched_wqe_keys #(
    parameter CONTEXTS = 16,
    parameter CTX_W    = 4,
    parameter LATE     = 24,
    parameter WINDOW   = 4,
    parameter HOLD     = 64,
    parameter ENTRIES  = 6
) (
    input wire clk,
    input wire rst,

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
  localparam POS_W = 2 + STEP_W;
  localparam SLOTS = CONTEXTS;
  localparam TAG_W = clog2(WINDOW);
  localparam HOLD_W = clog2(HOLD + 1);
  localparam [HOLD_W-1:0] HOLD_CYCLES = HOLD;
  localparam OUT_W = clog2(SLOTS * WINDOW + 1);
  localparam [OUT_W-1:0] OUT_LIMIT = ENTRIES;

  integer i;
  integer s;

  // step tags out, outcome so far, cycles without an answer
  reg [WINDOW-1:0] out_reg    [0:N-1];
  reg [       7:0] error_reg  [0:N-1];
  reg [       4:0] wait_reg   [0:N-1];
  reg [     N-1:0] retried_reg;
  reg [     N-1:0] dropped_reg;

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

  // lowest SGE of a check mask
  function [1:0] first_sge;
    input [3:0] check;
    integer b;
    begin
      first_sge = 2'd0;
      for (b = 3; b >= 0; b = b - 1) begin
        if (check[b]) begin
          first_sge = b[1:0];
        end
      end
    end
  endfunction

  // ==========================================================================
  // Job slots
  // ==========================================================================
  // Every context walks its own job from its plan to its last answer, so a
  // job whose steps wait on fills holds up no other job and a plan always
  // finds its slot free.
  reg  [     SLOTS-1:0] slot_valid_reg;
  reg                   slot_write_reg  [0:SLOTS-1];
  reg  [          15:0] slot_pd_reg     [0:SLOTS-1];
  reg  [   4*SGE_W-1:0] slot_sge_reg    [0:SLOTS-1];
  reg  [           3:0] slot_check_reg  [0:SLOTS-1];
  reg  [  4*STEP_W-1:0] slot_last_reg   [0:SLOTS-1];
  reg  [           1:0] slot_at_reg     [0:SLOTS-1];
  reg  [    STEP_W-1:0] slot_step_reg   [0:SLOTS-1];
  reg  [     SLOTS-1:0] slot_sent_reg;
  reg  [    HOLD_W-1:0] slot_hold_reg   [0:SLOTS-1];
  // SGE and step sent under each step tag
  reg  [     POS_W-1:0] slot_pos_reg    [0:SLOTS*WINDOW-1];

  wire                  job_push = plan_valid && (plan_check != 4'd0);

  // slot state
  reg [SLOTS-1:0] slot_failed;
  reg [SLOTS-1:0] slot_ready;
  reg [SLOTS-1:0] slot_free;

  always @(*) begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      slot_failed[s] = slot_valid_reg[s] && ((error_reg[s] != 8'd0) || dropped_reg[s]);
      slot_ready[s]  = slot_valid_reg[s] && !slot_failed[s] && !slot_sent_reg[s] &&
                       (slot_hold_reg[s] == {HOLD_W{1'b0}}) && !(&out_reg[s]);
      slot_free[s]   = slot_failed[s] || (slot_valid_reg[s] && slot_sent_reg[s] &&
                                          (out_reg[s] == {WINDOW{1'b0}}));
    end
  end

  // ==========================================================================
  // Step pick
  // ==========================================================================
  // The oldest slot with a step ready is served. Fills for line checks are
  // few, so walks taken in turn would all finish late together. Served by
  // age, the oldest walk finishes first and its QP starts sending while the
  // younger walks still wait.
  reg  [SLOTS-1:0] older_reg [0:SLOTS-1];
  reg  [SLOTS-1:0] pick_hot;
  reg  [CTX_W-1:0] pick;
  reg               pick_found;

  // Steps out of every slot together are held to the miss entries that line
  // checks may take, so an entry freed by a fill goes to the oldest walk.
  reg  [OUT_W-1:0] steps_out_reg;
  wire             steps_room = (steps_out_reg < OUT_LIMIT);

  always @(*) begin
    pick       = {CTX_W{1'b0}};
    pick_found = steps_room && (|slot_ready);
    for (s = 0; s < SLOTS; s = s + 1) begin
      pick_hot[s] = slot_ready[s] && !(|(slot_ready & older_reg[s]));
    end
    for (s = 0; s < SLOTS; s = s + 1) begin
      if (pick_hot[s]) begin
        pick = pick | s[CTX_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      steps_out_reg <= {OUT_W{1'b0}};
    end else if (req_take && !rsp_valid) begin
      steps_out_reg <= steps_out_reg + 1'b1;
    end else if (rsp_valid && !req_take) begin
      steps_out_reg <= steps_out_reg - 1'b1;
    end
  end

  // slot age order
  always @(posedge clk) begin
    if (rst) begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        older_reg[s] <= {SLOTS{1'b0}};
      end
    end else if (job_push) begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        older_reg[s][plan_ctx] <= 1'b0;
      end
      older_reg[plan_ctx] <= slot_valid_reg & ~({{(SLOTS - 1) {1'b0}}, 1'b1} << plan_ctx);
    end
  end

  assign req_valid = pick_found;

  // the step picked, the SGE it belongs to and the step after it
  wire [     CTX_W-1:0] pick_ctx = pick;
  wire [           3:0] pick_check = slot_check_reg[pick];
  wire [           1:0] pick_sge = slot_at_reg[pick];
  wire [    STEP_W-1:0] pick_step = slot_step_reg[pick];
  wire [   4*SGE_W-1:0] pick_sges = slot_sge_reg[pick];
  wire [     SGE_W-1:0] sge = pick_sges[pick_sge*SGE_W+:SGE_W];
  wire [  4*STEP_W-1:0] pick_last = slot_last_reg[pick];
  wire                  sge_ends = (pick_step == pick_last[pick_sge*STEP_W+:STEP_W]);
  wire [           3:0] pick_left = pick_check & ~((4'd2 << pick_sge) - 4'd1);
  wire [WINDOW-1:0]     pick_out = out_reg[pick_ctx];
  reg  [     TAG_W-1:0] step_tag;

  always @(*) begin
    step_tag = {TAG_W{1'b0}};
    for (i = WINDOW - 1; i >= 0; i = i - 1) begin
      if (!pick_out[i]) begin
        step_tag = i[TAG_W-1:0];
      end
    end
  end

  // The tag is the context, the SGE, the whole-check bit and the step tag.
  always @(*) begin
    req_data                      = {`DN_KREQ_W{1'b0}};
    req_data[`DN_KREQ_KEY]        = sge[127:96];
    req_data[`DN_KREQ_VA]         = sge[63:0];
    req_data[`DN_KREQ_LEN]        = sge[95:64];
    req_data[`DN_KREQ_ACCESS]     = {3'd0, slot_write_reg[pick]} << `DN_ACC_LOCAL_WRITE;
    req_data[`DN_KREQ_PD]         = slot_pd_reg[pick];
    req_data[`DN_KREQ_TAG]        = {5'd0, {(3 - TAG_W) {1'b0}}, step_tag, 1'b1, 1'b0, pick_sge,
                                     pick_ctx};
    req_data[`DN_KREQ_LINE_CHECK] = 1'b1;
    req_data[`DN_KREQ_STEP]       = pick_step;
  end

  // ==========================================================================
  // Answers
  // ==========================================================================
  // the tag's upper bits name the step, the SGE and the check kind
  /* verilator lint_off UNUSEDSIGNAL */
  wire [        15:0] rsp_tag = rsp_data[`DN_KRSP_TAG];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [   CTX_W-1:0] rsp_ctx = rsp_tag[CTX_W-1:0];
  wire [   TAG_W-1:0] rsp_step = rsp_tag[8+:TAG_W];
  wire [         2:0] rsp_status = rsp_data[`DN_KRSP_STATUS];
  wire                rsp_retry = rsp_valid && (rsp_status == `DN_KS_RETRY);

  // A step answered with a retry found no free miss entry. Its slot goes
  // back to that step, unless it is already behind it, and waits HOLD cycles
  // before it sends again, so the steps that passed are not sent again.
  reg  [   SLOTS-1:0] slot_retry;
  reg  [   POS_W-1:0] retry_pos      [0:SLOTS-1];
  reg  [   POS_W-1:0] next_pos       [0:SLOTS-1];
  reg  [   SLOTS-1:0] next_sent;
  reg  [   SLOTS-1:0] slot_rewind;
  // jobs of at most two steps an SGE
  reg  [   SLOTS-1:0] slot_short;
  reg  [  4*STEP_W-1:0] short_last;

  always @(*) begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      slot_retry[s] = rsp_retry && slot_valid_reg[s] && !slot_failed[s] &&
                      (rsp_ctx == s[CTX_W-1:0]);
      retry_pos[s]  = slot_pos_reg[{s[CTX_W-1:0], rsp_step}];
      next_pos[s]   = {slot_at_reg[s], slot_step_reg[s]};
      next_sent[s]  = slot_sent_reg[s];
      if (req_take && (pick == s[CTX_W-1:0])) begin
        if (!sge_ends) begin
          next_pos[s] = {pick_sge, pick_step + 1'b1};
        end else if (pick_left != 4'd0) begin
          next_pos[s] = {first_sge(pick_left), {STEP_W{1'b0}}};
        end else begin
          next_sent[s] = 1'b1;
        end
      end
      slot_rewind[s] = slot_retry[s] && (next_sent[s] || (retry_pos[s] < next_pos[s]));
      short_last     = slot_last_reg[s];
      slot_short[s]  = 1'b1;
      for (i = 0; i < 4; i = i + 1) begin
        if (slot_check_reg[s][i] && (short_last[i*STEP_W+:STEP_W] > 17'd1)) begin
          slot_short[s] = 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      slot_valid_reg <= {SLOTS{1'b0}};
      slot_sent_reg  <= {SLOTS{1'b0}};
      for (s = 0; s < SLOTS; s = s + 1) begin
        slot_hold_reg[s] <= {HOLD_W{1'b0}};
      end
    end else begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        if (slot_hold_reg[s] != {HOLD_W{1'b0}}) begin
          slot_hold_reg[s] <= slot_hold_reg[s] - 1'b1;
        end
        slot_sent_reg[s] <= next_sent[s];
        {slot_at_reg[s], slot_step_reg[s]} <= next_pos[s];
        if (slot_rewind[s]) begin
          slot_sent_reg[s]                   <= 1'b0;
          {slot_at_reg[s], slot_step_reg[s]} <= retry_pos[s];
        end
        if (slot_retry[s]) begin
          slot_hold_reg[s] <= HOLD_CYCLES;
        end
        // A failed job stops at once, since its remaining steps cannot
        // change the outcome.
        if (slot_free[s]) begin
          slot_valid_reg[s] <= 1'b0;
        end
      end
      if (job_push) begin
        slot_valid_reg[plan_ctx] <= 1'b1;
        slot_sent_reg[plan_ctx]  <= 1'b0;
        slot_hold_reg[plan_ctx]  <= {HOLD_W{1'b0}};
        slot_at_reg[plan_ctx]    <= first_sge(plan_check);
        slot_step_reg[plan_ctx]  <= {STEP_W{1'b0}};
      end
    end
  end

  always @(posedge clk) begin
    if (job_push) begin
      slot_write_reg[plan_ctx] <= plan_write;
      slot_pd_reg[plan_ctx]    <= plan_pd;
      slot_sge_reg[plan_ctx]   <= plan_sge;
      slot_check_reg[plan_ctx] <= plan_check;
      for (i = 0; i < 4; i = i + 1) begin
        slot_last_reg[plan_ctx][i*STEP_W+:STEP_W] <=
            last_step_of(plan_sge[i*SGE_W+:12], plan_sge[i*SGE_W+64+:32]);
      end
    end
    if (req_take) begin
      slot_pos_reg[{pick, step_tag}] <= {pick_sge, pick_step};
    end
  end

  // per-context outcome
  always @(posedge clk) begin
    if (rst) begin
      for (i = 0; i < N; i = i + 1) begin
        out_reg[i]   <= {WINDOW{1'b0}};
        wait_reg[i]  <= 5'd0;
        error_reg[i] <= 8'd0;
      end
      retried_reg <= {N{1'b0}};
      dropped_reg <= {N{1'b0}};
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
      if (plan_valid) begin
        wait_reg[plan_ctx]    <= 5'd0;
        retried_reg[plan_ctx] <= 1'b0;
        dropped_reg[plan_ctx] <= 1'b0;
        error_reg[plan_ctx]   <= 8'd0;
      end
      // A context is late once its steps have been out LATE cycles without
      // an answer, which only a miss takes, or once a step was retried. A
      // short job whose first step is retried has nothing to keep and little
      // to redo, so it is dropped and its QP is requeued, which frees the
      // context for a QP that can send. A long job keeps its context and its
      // place in the age order.
      if (rsp_valid) begin
        wait_reg[rsp_ctx] <= 5'd0;
        if (rsp_status == `DN_KS_RETRY) begin
          retried_reg[rsp_ctx] <= 1'b1;
          if (slot_retry[rsp_ctx] && slot_short[rsp_ctx] &&
              (retry_pos[rsp_ctx] == {first_sge(slot_check_reg[rsp_ctx]), {STEP_W{1'b0}}})) begin
            dropped_reg[rsp_ctx] <= 1'b1;
          end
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
      assign busy[entry] = slot_valid_reg[entry] || (out_reg[entry] != {WINDOW{1'b0}});
      assign late[entry] = busy[entry] &&
                           (retried_reg[entry] ||
                            ((out_reg[entry] != {WINDOW{1'b0}}) && (wait_reg[entry] >= LATE[4:0])));
      assign done[entry] = !busy[entry] && ((error_reg[entry] != 8'd0) || dropped_reg[entry]);
      assign error_table[entry*8+:8] = error_reg[entry];
    end
  endgenerate

endmodule
