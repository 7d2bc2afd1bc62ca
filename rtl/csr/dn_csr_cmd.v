// ----------------------------------------------------------------------------
// dn_csr_cmd.v
// Command issue and completion status
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_csr_cmd #(
    parameter SRQ_EN = `DN_SRQ_EN
) (
    input  wire                         clk,
    input  wire                         rst,
    input  wire                         write,
    input  wire [     `DN_CMD_OP_W-1:0] op,
    input  wire [6*`DN_AXIL_DATA_W-1:0] args,
    input  wire [    `DN_CMD_UNITS-1:0] cmd_done,
    input  wire [  8*`DN_CMD_UNITS-1:0] cmd_status,
    output wire                         busy,
    output wire [                  7:0] status,
    output wire                         m_cmd_valid,
    output wire [        `DN_CMD_W-1:0] m_cmd_data
);

  localparam DW = `DN_AXIL_DATA_W;
  localparam UNITS = `DN_CMD_UNITS;
  localparam ARG1_SQ_PSN = 8;
  localparam ARG1_EXP_PSN = 9;

  // Units that answer each command
  localparam [UNITS-1:0] UNIT_DB = 1 << `DN_CMDU_DB;
  localparam [UNITS-1:0] UNIT_QPC = 1 << `DN_CMDU_QPC;
  localparam [UNITS-1:0] UNIT_KEY = 1 << `DN_CMDU_KEY;
  localparam [UNITS-1:0] UNIT_CQE = 1 << `DN_CMDU_CQE;
  localparam [UNITS-1:0] UNIT_RESP = 1 << `DN_CMDU_RESP;

  // ==========================================================================
  // Decode
  // ==========================================================================
  reg     [    UNITS-1:0] cmd_targets;
  reg                     cmd_known;
  wire                    cmd_write;
  wire                    cmd_start;
  reg                     cmd_valid_reg;
  reg     [`DN_CMD_W-1:0] cmd_data_reg;
  reg                     busy_reg;
  reg     [    UNITS-1:0] pending_reg;
  reg     [          7:0] result_reg;
  reg     [          7:0] status_reg;
  wire    [    UNITS-1:0] answered;
  reg     [          7:0] first_error;
  wire    [    UNITS-1:0] pending_next;
  integer                 u;

  always @* begin
    cmd_known = 1'b1;
    case (op)
      `DN_CMD_QP_CREATE:      cmd_targets = UNIT_DB | UNIT_QPC | UNIT_CQE;
      `DN_CMD_QP_MODIFY:      cmd_targets = UNIT_QPC | UNIT_CQE;
      `DN_CMD_QP_DESTROY:     cmd_targets = UNIT_QPC;
      `DN_CMD_KEY_INVALIDATE: cmd_targets = UNIT_KEY;
      `DN_CMD_CQ_CREATE:      cmd_targets = UNIT_CQE;
      `DN_CMD_CQ_DESTROY:     cmd_targets = UNIT_CQE;
      `DN_CMD_SRQ_CREATE: begin
        cmd_targets = UNIT_DB | UNIT_RESP;
        cmd_known   = (SRQ_EN != 0);
      end
      `DN_CMD_SRQ_DESTROY: begin
        cmd_targets = UNIT_RESP;
        cmd_known   = (SRQ_EN != 0);
      end
      default: begin
        cmd_targets = {UNITS{1'b0}};
        cmd_known   = 1'b0;
      end
    endcase
  end

  // PSN bits whose target state never takes them
  wire [DW-1:0] modify_arg1 = args[1*DW+:DW];
  wire [`DN_QPS_W-1:0] modify_state = modify_arg1[`DN_QPS_W-1:0];
  wire psn_misplaced = (op == `DN_CMD_QP_MODIFY) &&
                       ((modify_arg1[ARG1_EXP_PSN] && modify_state != `DN_QPS_RTR) ||
                        (modify_arg1[ARG1_SQ_PSN] && modify_state != `DN_QPS_RTS));

  // A command write while busy is ignored. A misplaced PSN bit is refused
  // here and never broadcast, because the completion unit starts a move to
  // ERROR or RESET from the broadcast itself.
  assign cmd_write = write & ~busy_reg;
  assign cmd_start = cmd_write & cmd_known & ~psn_misplaced;

  // ==========================================================================
  // Answers
  // ==========================================================================
  assign answered = pending_reg & cmd_done;
  assign pending_next = pending_reg & ~cmd_done;

  // Of answers in one cycle, the lowest unit counts as first
  always @* begin
    first_error = result_reg;
    for (u = UNITS - 1; u >= 0; u = u - 1) begin
      if (answered[u] && cmd_status[8*u+:8] != 8'd0 && result_reg == 8'd0) begin
        first_error = cmd_status[8*u+:8];
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      cmd_valid_reg <= 1'b0;
      busy_reg      <= 1'b0;
      pending_reg   <= {UNITS{1'b0}};
      result_reg    <= 8'd0;
      status_reg    <= 8'd0;
    end else begin
      cmd_valid_reg <= cmd_start;
      if (cmd_start) begin
        busy_reg    <= 1'b1;
        pending_reg <= cmd_targets;
        result_reg  <= 8'd0;
      end else if (cmd_write) begin
        status_reg <= cmd_known ? `DN_CMDS_BAD_ARG : `DN_CMDS_BAD_OP;
      end else if (busy_reg) begin
        pending_reg <= pending_next;
        result_reg  <= first_error;
        if (pending_next == {UNITS{1'b0}}) begin
          busy_reg   <= 1'b0;
          status_reg <= first_error;
        end
      end
    end
  end

  // ==========================================================================
  // Command out
  // ==========================================================================
  always @(posedge clk) begin
    if (cmd_start) begin
      cmd_data_reg[`DN_CMD_OP]   <= op;
      cmd_data_reg[`DN_CMD_ARG0] <= args[0*DW+:DW];
      cmd_data_reg[`DN_CMD_ARG1] <= args[1*DW+:DW];
      cmd_data_reg[`DN_CMD_ARG2] <= args[2*DW+:DW];
      cmd_data_reg[`DN_CMD_ARG3] <= args[3*DW+:DW];
      cmd_data_reg[`DN_CMD_ARG4] <= args[4*DW+:DW];
      cmd_data_reg[`DN_CMD_ARG5] <= args[5*DW+:DW];
    end
  end

  assign busy        = busy_reg;
  assign status      = status_reg;
  assign m_cmd_valid = cmd_valid_reg;
  assign m_cmd_data  = cmd_data_reg;

endmodule
