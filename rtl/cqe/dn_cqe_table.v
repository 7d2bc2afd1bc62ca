// ----------------------------------------------------------------------------
// dn_cqe_table.v
// CQ table pipeline, CQE slots and moderation
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_cqe_table (
    input  wire                  clk,
    input  wire                  rst,
    output wire                  init_done,
    input  wire [          15:0] now_tick,
    input  wire                  s_alloc_valid,
    output wire                  s_alloc_ready,
    input  wire [ `DN_CPL_W-1:0] s_alloc_data,
    input  wire                  s_cqdb_valid,
    output wire                  s_cqdb_ready,
    input  wire [`DN_CQDB_W-1:0] s_cqdb_data,
    input  wire                  s_cmd_valid,
    output wire                  s_cmd_ready,
    input  wire [ `DN_CMD_W-1:0] s_cmd_data,
    output wire                  cmd_done,
    output wire [           7:0] cmd_status,
    input  wire                  out_room,
    input  wire                  event_room,
    output wire                  m_out_valid,
    output wire [         599:0] m_out_data,
    output wire                  m_cqerr_valid,
    output wire [ `DN_CQN_W-1:0] m_cqerr_cqn,
    output wire                  overflow
);

  // ==========================================================================
  // Entry layout
  // ==========================================================================
  localparam CQN_W = `DN_CQN_W;
  localparam CQS = `DN_NUM_CQ;
  localparam [CQN_W-1:0] LAST_CQ = 10'd1023;
  localparam E_VALID = 0;
  localparam E_ERROR = 1;
  localparam E_ARMED = 2;
  localparam E_SOL = 3;
  localparam E_LOG_LO = 4;
  localparam E_VEC_LO = 8;
  localparam E_MCOUNT_LO = 14;
  localparam E_MTIME_LO = 22;
  localparam E_BASE_LO = 38;
  localparam E_PI_LO = 96;
  localparam E_CI_LO = 112;
  localparam E_COUNT_LO = 128;
  localparam E_FIRST_LO = 136;
  localparam ENTRY_W = 152;
  localparam BASE_W = 58;

  // The solicited bit travels in the top bit of FLAGS, which no CQE flag
  // uses, and is cleared in the CQE.
  localparam CPL_FLAGS_LO = 56;
  localparam CPL_SOLICITED = CPL_FLAGS_LO + `DN_CPLF_SOLICITED;

  localparam [2:0] OP_ALLOC = 3'd0;
  localparam [2:0] OP_CQDB = 3'd1;
  localparam [2:0] OP_CREATE = 3'd2;
  localparam [2:0] OP_DESTROY = 3'd3;
  localparam [2:0] OP_SWEEP = 3'd4;

  localparam [3:0] SWEEP_LAST = 4'd15;

  // ==========================================================================
  // Clear after reset
  // ==========================================================================
  reg             walk_done_reg;
  reg [CQN_W-1:0] walk_cq_reg;

  always @(posedge clk) begin
    if (rst) begin
      walk_done_reg <= 1'b0;
      walk_cq_reg   <= {CQN_W{1'b0}};
    end else if (!walk_done_reg) begin
      walk_cq_reg <= walk_cq_reg + 1'b1;
      if (walk_cq_reg == LAST_CQ) begin
        walk_done_reg <= 1'b1;
      end
    end
  end

  assign init_done = walk_done_reg;

  // ==========================================================================
  // Operation select
  // ==========================================================================
  // Commands, then doorbells, then a timer sweep every 16 cycles,
  // then completions; idle cycles sweep too.
  reg  [      3:0] sweep_timer_reg;
  reg  [CQN_W-1:0] sweep_cq_reg;
  wire             open;
  wire             cmd_go;
  wire             cqdb_go;
  wire             sweep_due;
  wire             alloc_go;
  wire             sweep_go;
  reg              q1_valid_reg;
  wire             pipe_room;
  reg  [      2:0] q0_op;
  reg  [CQN_W-1:0] q0_cqn;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [     31:0] cmd_arg0 = s_cmd_data[`DN_CMD_ARG0];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CQN_W-1:0] cmd_cqn = cmd_arg0[CQN_W-1:0];

  assign open = walk_done_reg & ~rst;
  assign pipe_room = out_room;
  assign cmd_go = open & s_cmd_valid;
  assign cqdb_go = open & ~s_cmd_valid & s_cqdb_valid & pipe_room;
  assign sweep_due = (sweep_timer_reg == 4'd0);
  assign alloc_go  = open & ~s_cmd_valid & ~s_cqdb_valid & ~sweep_due & s_alloc_valid &
      pipe_room & event_room;
  assign sweep_go = open & ~cmd_go & ~cqdb_go & ~alloc_go & pipe_room;

  assign s_cmd_ready = cmd_go;
  assign s_cqdb_ready = cqdb_go;
  assign s_alloc_ready = alloc_go;

  always @* begin
    q0_op  = OP_SWEEP;
    q0_cqn = sweep_cq_reg;
    if (cmd_go) begin
      q0_op  = (s_cmd_data[`DN_CMD_OP] == `DN_CMD_CQ_CREATE) ? OP_CREATE : OP_DESTROY;
      q0_cqn = cmd_cqn;
    end else if (cqdb_go) begin
      q0_op  = OP_CQDB;
      q0_cqn = s_cqdb_data[`DN_CQDB_CQN];
    end else if (alloc_go) begin
      q0_op  = OP_ALLOC;
      q0_cqn = s_alloc_data[`DN_CPL_CQN];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      sweep_timer_reg <= 4'd0;
      sweep_cq_reg    <= {CQN_W{1'b0}};
    end else begin
      if (sweep_go) begin
        sweep_timer_reg <= SWEEP_LAST;
      end else if (!sweep_due) begin
        sweep_timer_reg <= sweep_timer_reg - 4'd1;
      end
      if (sweep_go) begin
        sweep_cq_reg <= sweep_cq_reg + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Table and bypass
  // ==========================================================================
  reg  [  CQN_W-1:0] q2_cqn_reg;
  reg  [ENTRY_W-1:0] q2_entry_reg;
  reg                q2_write_reg;
  reg                last_valid_reg;
  reg  [  CQN_W-1:0] last_cqn_reg;
  reg  [ENTRY_W-1:0] last_entry_reg;
  wire [ENTRY_W-1:0] ram_entry;

  dn_ram_1r1w #(
      .DEPTH(CQS),
      .WIDTH(ENTRY_W)
  ) u_cq_table (
      .clk    (clk),
      .wr_en  (~walk_done_reg | q2_write_reg),
      .wr_addr(walk_done_reg ? q2_cqn_reg : walk_cq_reg),
      .wr_data(walk_done_reg ? q2_entry_reg : {ENTRY_W{1'b0}}),
      .rd_en  (cmd_go | cqdb_go | alloc_go | sweep_go),
      .rd_addr(q0_cqn),
      .rd_data(ram_entry)
  );

  always @(posedge clk) begin
    if (rst) begin
      last_valid_reg <= 1'b0;
    end else begin
      last_valid_reg <= q2_write_reg;
    end
  end

  always @(posedge clk) begin
    last_cqn_reg   <= q2_cqn_reg;
    last_entry_reg <= q2_entry_reg;
  end

  // ==========================================================================
  // Stage 1
  // ==========================================================================
  reg [           2:0] q1_op_reg;
  reg [     CQN_W-1:0] q1_cqn_reg;
  reg [ `DN_CPL_W-1:0] q1_cpl_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [`DN_CQDB_W-1:0] q1_cqdb_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */
  reg [ `DN_CMD_W-1:0] q1_cmd_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (rst) begin
      q1_valid_reg <= 1'b0;
    end else begin
      q1_valid_reg <= cmd_go | cqdb_go | alloc_go | sweep_go;
    end
  end

  always @(posedge clk) begin
    q1_op_reg   <= q0_op;
    q1_cqn_reg  <= q0_cqn;
    q1_cpl_reg  <= s_alloc_data;
    q1_cqdb_reg <= s_cqdb_data;
    q1_cmd_reg  <= s_cmd_data;
  end

  reg [ENTRY_W-1:0] entry;

  always @* begin
    if (q2_write_reg && q2_cqn_reg == q1_cqn_reg) begin
      entry = q2_entry_reg;
    end else if (last_valid_reg && last_cqn_reg == q1_cqn_reg) begin
      entry = last_entry_reg;
    end else begin
      entry = ram_entry;
    end
  end

  wire cq_valid = entry[E_VALID];
  wire cq_error = entry[E_ERROR];
  wire cq_armed = entry[E_ARMED];
  wire cq_sol = entry[E_SOL];
  wire [3:0] cq_log = entry[E_LOG_LO+:4];
  wire [5:0] cq_vector = entry[E_VEC_LO+:6];
  wire [7:0] cq_mcount = entry[E_MCOUNT_LO+:8];
  wire [15:0] cq_mtime = entry[E_MTIME_LO+:16];
  wire [15:0] cq_pi = entry[E_PI_LO+:16];
  wire [15:0] cq_ci = entry[E_CI_LO+:16];
  wire [7:0] cq_count = entry[E_COUNT_LO+:8];
  wire [15:0] cq_first = entry[E_FIRST_LO+:16];

  // ring arithmetic
  wire [15:0] ring_size = 16'd1 << cq_log;
  wire ring_full = (cq_pi - cq_ci) == ring_size;
  wire [15:0] ring_index = cq_pi & (ring_size - 16'd1);
  wire phase = ~cq_pi[cq_log];

  // moderation
  wire [7:0] threshold = (cq_mcount == 8'd0) ? 8'd1 : cq_mcount;
  wire [7:0] count_next = (cq_count == 8'hff) ? cq_count : cq_count + 8'd1;
  wire [15:0] first_next = (cq_count == 8'd0) ? now_tick : cq_first;
  wire [15:0] waited = now_tick - first_next;
  wire [15:0] waited_old = now_tick - cq_first;
  wire time_up = (cq_mtime != 16'd0) && (waited >= cq_mtime);
  wire time_up_old = (cq_mtime != 16'd0) && (waited_old >= cq_mtime) && (cq_count != 8'd0);
  wire solicited = q1_cpl_reg[CPL_SOLICITED] || (q1_cpl_reg[`DN_CPL_STATUS] != `DN_CQS_SUCCESS);

  // arm
  wire [1:0] db_kind = q1_cqdb_reg[`DN_CQDB_KIND];
  wire db_arm = (db_kind == `DN_CQDBK_ARM) || (db_kind == `DN_CQDBK_ARM_SOL);
  wire db_sol = (db_kind == `DN_CQDBK_ARM_SOL);

  // command arguments, of which the high bits are unused
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] cmd_arg3 = q1_cmd_reg[`DN_CMD_ARG3];
  wire [31:0] cmd_arg4 = q1_cmd_reg[`DN_CMD_ARG4];
  wire [63:0] cmd_base = {q1_cmd_reg[`DN_CMD_ARG2], q1_cmd_reg[`DN_CMD_ARG1]};
  /* verilator lint_on UNUSEDSIGNAL */

  reg [ENTRY_W-1:0] entry_next;
  reg write_entry;
  reg push_cqe;
  reg push_marker;
  reg push_event;
  reg fire;
  reg drop_count;
  reg cq_error_event;
  reg command_done;
  reg [7:0] command_status;

  always @* begin
    entry_next     = entry;
    write_entry    = 1'b0;
    push_cqe       = 1'b0;
    push_marker    = 1'b0;
    push_event     = 1'b0;
    fire           = 1'b0;
    drop_count     = 1'b0;
    cq_error_event = 1'b0;
    command_done   = 1'b0;
    command_status = `DN_CMDS_OK;
    case (q1_op_reg)
      OP_ALLOC: begin
        if (q1_cpl_reg[`DN_CPL_OPCODE] == `DN_CPL_OP_EVENT) begin
          push_event = 1'b1;
        end else if (cq_valid && cq_error) begin
          drop_count = 1'b1;
        end else if (cq_valid && ring_full) begin
          drop_count          = 1'b1;
          cq_error_event      = 1'b1;
          entry_next[E_ERROR] = 1'b1;
          write_entry         = 1'b1;
        end else if (cq_valid) begin
          push_cqe = 1'b1;
          write_entry = 1'b1;
          entry_next[E_PI_LO+:16] = cq_pi + 16'd1;
          entry_next[E_COUNT_LO+:8] = count_next;
          entry_next[E_FIRST_LO+:16] = first_next;
          fire = cq_armed && (!cq_sol || solicited) && (count_next >= threshold || time_up);
          if (fire) begin
            entry_next[E_ARMED]       = 1'b0;
            entry_next[E_COUNT_LO+:8] = 8'd0;
          end
        end
      end
      OP_CQDB: begin
        write_entry             = cq_valid;
        entry_next[E_CI_LO+:16] = q1_cqdb_reg[`DN_CQDB_CI];
        if (db_arm) begin
          entry_next[E_ARMED] = 1'b1;
          entry_next[E_SOL]   = db_sol;
          // CQEs already past the threshold interrupt at once
          if (!db_sol && cq_count != 8'd0 && (cq_count >= threshold || time_up_old)) begin
            fire                      = cq_valid;
            push_marker               = cq_valid;
            entry_next[E_ARMED]       = 1'b0;
            entry_next[E_COUNT_LO+:8] = 8'd0;
          end
        end
      end
      OP_CREATE: begin
        command_done                  = 1'b1;
        write_entry                   = 1'b1;
        entry_next                    = {ENTRY_W{1'b0}};
        entry_next[E_VALID]           = 1'b1;
        entry_next[E_LOG_LO+:4]       = cmd_arg3[3:0];
        entry_next[E_VEC_LO+:6]       = cmd_arg3[9:4];
        entry_next[E_MCOUNT_LO+:8]    = cmd_arg3[23:16];
        entry_next[E_MTIME_LO+:16]    = cmd_arg4[15:0];
        entry_next[E_BASE_LO+:BASE_W] = cmd_base[63:6];
      end
      OP_DESTROY: begin
        command_done        = 1'b1;
        command_status      = cq_valid ? `DN_CMDS_OK : `DN_CMDS_BAD_ARG;
        write_entry         = 1'b1;
        entry_next[E_VALID] = 1'b0;
      end
      default: begin
        if (cq_valid && cq_armed && !cq_sol && time_up_old) begin
          fire                      = 1'b1;
          push_marker               = 1'b1;
          write_entry               = 1'b1;
          entry_next[E_ARMED]       = 1'b0;
          entry_next[E_COUNT_LO+:8] = 8'd0;
        end
      end
    endcase
  end

  // ==========================================================================
  // Stage 2
  // ==========================================================================
  reg                 q2_push_cqe_reg;
  reg                 q2_push_marker_reg;
  reg                 q2_push_event_reg;
  reg                 q2_fire_reg;
  reg                 q2_drop_reg;
  reg                 q2_cq_error_reg;
  reg                 q2_done_reg;
  reg [          7:0] q2_status_reg;
  reg [   BASE_W-1:0] q2_base_reg;
  reg [         15:0] q2_index_reg;
  reg                 q2_phase_reg;
  reg [          5:0] q2_vector_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [`DN_CPL_W-1:0] q2_cpl_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (rst) begin
      q2_write_reg       <= 1'b0;
      q2_push_cqe_reg    <= 1'b0;
      q2_push_marker_reg <= 1'b0;
      q2_push_event_reg  <= 1'b0;
      q2_drop_reg        <= 1'b0;
      q2_cq_error_reg    <= 1'b0;
      q2_done_reg        <= 1'b0;
    end else begin
      q2_write_reg       <= q1_valid_reg & write_entry;
      q2_push_cqe_reg    <= q1_valid_reg & push_cqe;
      q2_push_marker_reg <= q1_valid_reg & push_marker;
      q2_push_event_reg  <= q1_valid_reg & push_event;
      q2_drop_reg        <= q1_valid_reg & drop_count;
      q2_cq_error_reg    <= q1_valid_reg & cq_error_event;
      q2_done_reg        <= q1_valid_reg & command_done;
    end
  end

  always @(posedge clk) begin
    q2_cqn_reg    <= q1_cqn_reg;
    q2_entry_reg  <= entry_next;
    q2_fire_reg   <= fire;
    q2_status_reg <= command_status;
    q2_base_reg   <= entry[E_BASE_LO+:BASE_W];
    q2_index_reg  <= ring_index;
    q2_phase_reg  <= phase;
    q2_vector_reg <= cq_vector;
    q2_cpl_reg    <= q1_cpl_reg;
  end

  // CQE image and address
  reg  [`DN_CQE_W-1:0] cqe;
  wire [         63:0] cqe_address;

  assign cqe_address = {q2_base_reg, 6'd0} + {42'd0, q2_index_reg, 6'd0};

  always @* begin
    cqe                   = {`DN_CQE_W{1'b0}};
    cqe[`DN_CQE_QPN]      = {10'd0, q2_cpl_reg[`DN_CPL_QPN]};
    cqe[`DN_CQE_OPCODE]   = q2_cpl_reg[`DN_CPL_OPCODE];
    cqe[`DN_CQE_STATUS]   = q2_cpl_reg[`DN_CPL_STATUS];
    cqe[`DN_CQE_WQE_IDX]  = q2_cpl_reg[`DN_CPL_INDEX];
    cqe[`DN_CQE_FLAGS]    = {1'b0, q2_cpl_reg[CPL_SOLICITED-1:CPL_FLAGS_LO]};
    cqe[`DN_CQE_BYTE_LEN] = q2_cpl_reg[`DN_CPL_BYTE_LEN];
    cqe[`DN_CQE_IMM]      = q2_cpl_reg[`DN_CPL_IMM];
    cqe[`DN_CQE_SRQN]     = q2_cpl_reg[`DN_CPL_SRQN];
    cqe[`DN_CQE_PHASE]    = q2_phase_reg;
  end

  // output entry: event, marker, address, half, CQE, interrupt, vector, QPN
  assign m_out_valid = q2_push_cqe_reg | q2_push_marker_reg | q2_push_event_reg;
  assign m_out_data = {
    q2_push_event_reg,
    q2_push_marker_reg,
    cqe_address,
    cqe_address[6],
    cqe,
    q2_fire_reg,
    q2_vector_reg,
    q2_cpl_reg[`DN_CPL_QPN]
  };

  assign m_cqerr_valid = q2_cq_error_reg;
  assign m_cqerr_cqn = q2_cqn_reg;
  assign overflow = q2_drop_reg;
  assign cmd_done = q2_done_reg;
  assign cmd_status = q2_status_reg;

endmodule
