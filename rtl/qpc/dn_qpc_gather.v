// ----------------------------------------------------------------------------
// dn_qpc_gather.v
// Dynamic half gather for evictions and commands
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_qpc_gather (
    input  wire                     clk,
    input  wire                     rst,
    // eviction into a write-back entry
    input  wire                     evict_valid,
    input  wire [  `DN_CSLOT_W-1:0] evict_slot,
    input  wire [              2:0] evict_wb_index,
    input  wire [    `DN_QPS_W-1:0] evict_state,
    // command gather, taken when no eviction is
    input  wire                     cmd_valid,
    input  wire                     cmd_hold,
    output wire                     cmd_grant,
    input  wire [  `DN_CSLOT_W-1:0] cmd_slot,
    input  wire [    `DN_QPS_W-1:0] cmd_state,
    output wire                     cmd_done,
    // owners' returns
    output wire                     m_dyngather_valid,
    output reg  [  `DN_CSLOT_W-1:0] m_dyngather_data,
    input  wire [`DN_QPC_DYN_W-1:0] s_gather_data,
    // gathered line
    output reg  [`DN_QPC_DYN_W-1:0] capture_data,
    output wire                     wb_capture,
    output wire [              2:0] wb_capture_index
);

  // ==========================================================================
  // Issue
  // ==========================================================================
  reg                 m_dyngather_valid_reg;
  reg                 gather_cmd_reg;
  reg [          2:0] gather_wb_reg;
  reg [`DN_QPS_W-1:0] gather_state_reg;

  assign cmd_grant         = cmd_valid && !evict_valid && !cmd_hold;
  assign m_dyngather_valid = m_dyngather_valid_reg && !rst;

  always @(posedge clk) begin
    if (rst) begin
      m_dyngather_valid_reg <= 1'b0;
    end else begin
      m_dyngather_valid_reg <= evict_valid || cmd_grant;
    end
  end

  always @(posedge clk) begin
    if (evict_valid) begin
      m_dyngather_data <= evict_slot;
      gather_cmd_reg   <= 1'b0;
      gather_wb_reg    <= evict_wb_index;
      gather_state_reg <= evict_state;
    end else begin
      m_dyngather_data <= cmd_slot;
      gather_cmd_reg   <= 1'b1;
      gather_wb_reg    <= 3'd0;
      gather_state_reg <= cmd_state;
    end
  end

  // ==========================================================================
  // Return, DN_DYN_GATHER_LAT cycles after the broadcast
  // ==========================================================================
  reg [          2:0] delay_valid_reg;
  reg [          2:0] delay_cmd_reg;
  reg [          2:0] delay_wb_reg    [0:2];
  reg [`DN_QPS_W-1:0] delay_state_reg [0:2];

  always @(posedge clk) begin
    if (rst) begin
      delay_valid_reg <= 3'd0;
    end else begin
      delay_valid_reg <= {delay_valid_reg[1:0], m_dyngather_valid_reg};
    end
  end

  always @(posedge clk) begin
    delay_cmd_reg      <= {delay_cmd_reg[1:0], gather_cmd_reg};
    delay_wb_reg[0]    <= gather_wb_reg;
    delay_wb_reg[1]    <= delay_wb_reg[0];
    delay_wb_reg[2]    <= delay_wb_reg[1];
    delay_state_reg[0] <= gather_state_reg;
    delay_state_reg[1] <= delay_state_reg[0];
    delay_state_reg[2] <= delay_state_reg[1];
  end

  // The state is the context cache's own field, so it replaces the returns.
  always @(*) begin
    capture_data                = s_gather_data;
    capture_data[`DN_DYN_STATE] = delay_state_reg[2];
  end

  assign wb_capture       = delay_valid_reg[2] && !delay_cmd_reg[2];
  assign wb_capture_index = delay_wb_reg[2];
  assign cmd_done         = delay_valid_reg[2] && delay_cmd_reg[2];

endmodule
