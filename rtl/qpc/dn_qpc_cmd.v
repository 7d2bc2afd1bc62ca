// ----------------------------------------------------------------------------
// dn_qpc_cmd.v
// QP create, modify and destroy commands
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_qpc_cmd (
    input  wire                     clk,
    input  wire                     rst,
    // command broadcast
    input  wire                     s_cmd_valid,
    // arguments four and five are for other units
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [    `DN_CMD_W-1:0] s_cmd_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output reg                      cmd_done,
    output reg  [              7:0] cmd_status,
    // internal lookup
    output wire                     req_valid,
    input  wire                     req_ready,
    output reg  [              1:0] req_op,
    output reg  [              1:0] req_pin,
    output wire [    `DN_QPN_W-1:0] req_qpn,
    input  wire                     rsp_valid,
    input  wire [              1:0] rsp_status,
    input  wire [  `DN_CSLOT_W-1:0] rsp_slot,
    // dynamic half for new PSNs
    output wire                     gather_valid,
    input  wire                     gather_grant,
    input  wire                     gather_data_valid,
    input  wire [`DN_QPC_DYN_W-1:0] gather_data,
    // connection segment reload
    output wire                     refresh_valid,
    input  wire                     refresh_ready,
    input  wire                     refresh_done,
    input  wire                     refresh_err,
    output wire [  `DN_CSLOT_W-1:0] slot,
    output wire                     patch,
    output wire                     patch_req,
    output wire [`DN_QPC_DYN_W-1:0] patch_data,
    // state and pin release
    output wire                     state_valid,
    output wire [    `DN_QPS_W-1:0] state_value,
    input  wire [    `DN_QPS_W-1:0] slot_state,
    output wire                     unpin_valid
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam OP_LOOKUP = 2'd0;
  localparam OP_CREATE = 2'd1;
  localparam OP_DESTROY = 2'd2;

  localparam S_IDLE = 4'd0;
  localparam S_REQ = 4'd1;
  localparam S_WAIT = 4'd2;
  localparam S_GATHER = 4'd3;
  localparam S_GWAIT = 4'd4;
  localparam S_READ = 4'd5;
  localparam S_RWAIT = 4'd6;
  localparam S_FINISH = 4'd7;
  localparam S_DONE = 4'd8;
  localparam S_STATE = 4'd9;
  localparam S_CHECK = 4'd10;
  localparam S_REFUSE = 4'd11;

  localparam ARG1_SQ_PSN = 8;
  localparam ARG1_EXP_PSN = 9;

  // ==========================================================================
  // Command registers
  // ==========================================================================
  reg [3:0] state_reg;
  reg [`DN_CMD_OP_W-1:0] op_reg;
  reg [`DN_QPS_W-1:0] state_arg_reg;
  reg sq_flag_reg;
  reg epsn_flag_reg;
  reg [`DN_QPS_W-1:0] current_reg;
  reg [`DN_QPN_W-1:0] qpn_reg;
  reg [`DN_PSN_W-1:0] sq_psn_reg;
  reg [`DN_PSN_W-1:0] epsn_reg;
  reg [`DN_CSLOT_W-1:0] slot_reg;
  reg [`DN_QPC_DYN_W-1:0] dyn_reg;
  reg [7:0] status_reg;

  wire [`DN_CMD_OP_W-1:0] new_op = s_cmd_data[`DN_CMD_OP];
  wire [31:0] new_arg0 = s_cmd_data[`DN_CMD_ARG0];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] new_arg1 = s_cmd_data[`DN_CMD_ARG1];
  wire [31:0] new_arg2 = s_cmd_data[`DN_CMD_ARG2];
  wire [31:0] new_arg3 = s_cmd_data[`DN_CMD_ARG3];
  /* verilator lint_on UNUSEDSIGNAL */
  wire        new_qp_op = (new_op == `DN_CMD_QP_CREATE) || (new_op == `DN_CMD_QP_MODIFY) ||
                          (new_op == `DN_CMD_QP_DESTROY);
  wire new_bad_qpn = new_arg0 >= `DN_NUM_QP;
  wire psn_patch = sq_flag_reg || epsn_flag_reg;
  wire is_modify = op_reg == `DN_CMD_QP_MODIFY;

  // PSN bits only on INIT to RTR and RTR to RTS
  wire to_rtr = current_reg == `DN_QPS_INIT && state_arg_reg == `DN_QPS_RTR;
  wire to_rts = current_reg == `DN_QPS_RTR && state_arg_reg == `DN_QPS_RTS;
  wire psn_refused = (epsn_flag_reg && !to_rtr) || (sq_flag_reg && !to_rts);

  // State changes of section 8.1, and a reload that keeps the state
  wire to_init = current_reg == `DN_QPS_RESET && state_arg_reg == `DN_QPS_INIT;
  wire to_any = state_arg_reg == `DN_QPS_ERROR || state_arg_reg == `DN_QPS_RESET;
  wire reload = state_arg_reg == current_reg;
  wire change_refused = !(to_init || to_rtr || to_rts || to_any || reload);

  assign req_valid     = state_reg == S_REQ;
  assign req_qpn       = qpn_reg;
  assign gather_valid  = state_reg == S_GATHER;
  assign refresh_valid = state_reg == S_READ;
  assign slot          = slot_reg;
  assign patch         = psn_patch;
  assign patch_req     = sq_flag_reg;
  assign patch_data    = dyn_reg;
  assign state_valid   = state_reg == S_FINISH;
  assign state_value   = state_arg_reg;
  assign unpin_valid   = state_reg == S_FINISH || state_reg == S_REFUSE;

  always @(*) begin
    case (op_reg)
      `DN_CMD_QP_CREATE:  req_op = OP_CREATE;
      `DN_CMD_QP_DESTROY: req_op = OP_DESTROY;
      default:            req_op = OP_LOOKUP;
    endcase
    req_pin = is_modify ? `DN_PIN_SHORT : `DN_PIN_NONE;
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================
  always @(posedge clk) begin
    if (rst) begin
      state_reg  <= S_IDLE;
      cmd_done   <= 1'b0;
      cmd_status <= `DN_CMDS_OK;
      status_reg <= `DN_CMDS_OK;
    end else begin
      cmd_done <= 1'b0;
      case (state_reg)
        S_IDLE: begin
          if (s_cmd_valid) begin
            status_reg <= `DN_CMDS_OK;
            if (!new_qp_op) begin
              state_reg <= S_DONE;
            end else if (new_bad_qpn) begin
              status_reg <= `DN_CMDS_BAD_ARG;
              state_reg  <= S_DONE;
            end else begin
              state_reg <= S_REQ;
            end
          end
        end
        S_REQ: begin
          if (req_ready) begin
            state_reg <= S_WAIT;
          end
        end
        S_WAIT: begin
          if (rsp_valid) begin
            slot_reg <= rsp_slot;
            if (rsp_status == `DN_CTXS_NO_QP) begin
              status_reg <= `DN_CMDS_BAD_ARG;
              state_reg  <= S_DONE;
            end else if (rsp_status == `DN_CTXS_HOST_ERR) begin
              status_reg <= `DN_CMDS_HOST_ERR;
              state_reg  <= S_DONE;
            end else if (rsp_status == `DN_CTXS_RETRY) begin
              // a destroy of a pinned QP is refused, other ops try again
              if (op_reg == `DN_CMD_QP_DESTROY) begin
                status_reg <= `DN_CMDS_BUSY;
                state_reg  <= S_DONE;
              end else begin
                state_reg <= S_REQ;
              end
            end else if (is_modify) begin
              state_reg <= S_STATE;
            end else begin
              state_reg <= S_DONE;
            end
          end
        end
        S_STATE: begin
          state_reg <= S_CHECK;
        end
        S_CHECK: begin
          if (psn_refused || change_refused) begin
            status_reg <= `DN_CMDS_BAD_ARG;
            state_reg  <= S_REFUSE;
          end else begin
            state_reg <= psn_patch ? S_GATHER : S_READ;
          end
        end
        S_REFUSE: begin
          state_reg <= S_DONE;
        end
        S_GATHER: begin
          if (gather_grant) begin
            state_reg <= S_GWAIT;
          end
        end
        S_GWAIT: begin
          if (gather_data_valid) begin
            state_reg <= S_READ;
          end
        end
        S_READ: begin
          if (refresh_ready) begin
            state_reg <= S_RWAIT;
          end
        end
        S_RWAIT: begin
          if (refresh_done) begin
            if (refresh_err) begin
              status_reg <= `DN_CMDS_HOST_ERR;
            end
            state_reg <= S_FINISH;
          end
        end
        S_FINISH: begin
          state_reg <= S_DONE;
        end
        default: begin
          cmd_done   <= 1'b1;
          cmd_status <= status_reg;
          state_reg  <= S_IDLE;
        end
      endcase
    end
  end

  // ==========================================================================
  // Argument capture and PSN patch
  // ==========================================================================
  always @(posedge clk) begin
    if (state_reg == S_IDLE && s_cmd_valid) begin
      op_reg   <= new_op;
      qpn_reg    <= new_arg0[`DN_QPN_W-1:0];
      state_arg_reg <= new_arg1[`DN_QPS_W-1:0];
      sq_flag_reg   <= new_arg1[ARG1_SQ_PSN];
      epsn_flag_reg <= new_arg1[ARG1_EXP_PSN];
      sq_psn_reg <= new_arg2[`DN_PSN_W-1:0];
      epsn_reg   <= new_arg3[`DN_PSN_W-1:0];
    end
    if (state_reg == S_STATE) begin
      current_reg <= slot_state;
    end
    if (state_reg == S_GWAIT && gather_data_valid) begin
      dyn_reg <= gather_data;
      if (sq_flag_reg) begin
        dyn_reg[`DN_DYN_SQ_PSN]      <= sq_psn_reg;
        dyn_reg[`DN_DYN_UNA_PSN]     <= sq_psn_reg;
        dyn_reg[`DN_DYN_RD_RESP_PSN] <= sq_psn_reg;
      end
      if (epsn_flag_reg) begin
        dyn_reg[`DN_DYN_EPSN]    <= epsn_reg;
        dyn_reg[`DN_DYN_ACK_PSN] <= epsn_reg - 1'b1;
      end
      dyn_reg[`DN_DYN_STATE] <= state_arg_reg;
    end
  end

endmodule
