// ----------------------------------------------------------------------------
// dn_key_cmd.v
// Key invalidate command sequence
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_key_cmd (
    input wire clk,
    input wire rst,

    // command broadcast and completion
    input  wire                 s_cmd_valid,
    // the key command takes one argument
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`DN_CMD_W-1:0] s_cmd_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output reg                  cmd_done,
    output reg  [          7:0] cmd_status,

    // invalidate steps toward the caches
    output wire        busy,
    output wire        mark,
    output wire        clear,
    output reg  [23:0] key_index
);

  // ==========================================================================
  // States
  // ==========================================================================
  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_MARK = 2'd1;
  localparam [1:0] ST_CLEAR = 2'd2;

  reg [1:0] state_reg;

  wire [`DN_CMD_OP_W-1:0] cmd_op = s_cmd_data[`DN_CMD_OP];
  wire [            31:0] cmd_arg0 = s_cmd_data[`DN_CMD_ARG0];

  assign busy  = (state_reg != ST_IDLE);
  assign mark  = (state_reg == ST_MARK);
  assign clear = (state_reg == ST_CLEAR);

  // ==========================================================================
  // Sequence
  // ==========================================================================
  // Other commands complete at once. An invalidate marks the reads in flight
  // in one cycle and clears the cached entries in the next, then completes.
  always @(posedge clk) begin
    if (rst) begin
      state_reg  <= ST_IDLE;
      cmd_done   <= 1'b0;
      cmd_status <= `DN_CMDS_OK;
    end else begin
      cmd_done <= 1'b0;
      case (state_reg)
        ST_IDLE: begin
          if (s_cmd_valid) begin
            if (cmd_op != `DN_CMD_KEY_INVALIDATE) begin
              cmd_done   <= 1'b1;
              cmd_status <= `DN_CMDS_OK;
            end else if (cmd_arg0[31:24] != 8'd0) begin
              cmd_done   <= 1'b1;
              cmd_status <= `DN_CMDS_BAD_ARG;
            end else begin
              state_reg <= ST_MARK;
            end
          end
        end
        ST_MARK: begin
          state_reg <= ST_CLEAR;
        end
        default: begin
          state_reg  <= ST_IDLE;
          cmd_done   <= 1'b1;
          cmd_status <= `DN_CMDS_OK;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (s_cmd_valid && state_reg == ST_IDLE) begin
      key_index <= cmd_arg0[23:0];
    end
  end

endmodule
