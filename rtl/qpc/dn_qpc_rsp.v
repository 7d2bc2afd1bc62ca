// ----------------------------------------------------------------------------
// dn_qpc_rsp.v
// Lookup response stages with the connection read
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_qpc_rsp (
    input  wire                      clk,
    input  wire                      rst,
    // decided in the tag stage
    input  wire                      s_valid,
    input  wire [               2:0] s_source,
    input  wire [               1:0] s_status,
    input  wire [   `DN_CSLOT_W-1:0] s_slot,
    input  wire [     `DN_QPS_W-1:0] s_state,
    input  wire [               7:0] s_tag,
    input  wire [     `DN_QPN_W-1:0] s_qpn,
    // connection segment read, one cycle
    output wire                      conn_rd_en,
    output wire [   `DN_CSLOT_W-1:0] conn_rd_slot,
    input  wire [`DN_QPC_CONN_W-1:0] conn_rd_data,
    // response
    output reg                       m_valid,
    output reg  [               2:0] m_source,
    output wire [  `DN_CTXRSP_W-1:0] m_data
);

  // ==========================================================================
  // Read stage
  // ==========================================================================
  reg                   read_valid_reg;
  reg [            2:0] read_source_reg;
  reg [            1:0] read_status_reg;
  reg [`DN_CSLOT_W-1:0] read_slot_reg;
  reg [  `DN_QPS_W-1:0] read_state_reg;
  reg [            7:0] read_tag_reg;
  reg [  `DN_QPN_W-1:0] read_qpn_reg;

  always @(posedge clk) begin
    if (rst) begin
      read_valid_reg <= 1'b0;
      m_valid        <= 1'b0;
    end else begin
      read_valid_reg <= s_valid;
      m_valid        <= read_valid_reg;
    end
  end

  always @(posedge clk) begin
    read_source_reg <= s_source;
    read_status_reg <= s_status;
    read_slot_reg   <= s_slot;
    read_state_reg  <= s_state;
    read_tag_reg    <= s_tag;
    read_qpn_reg    <= s_qpn;
  end

  assign conn_rd_en   = read_valid_reg;
  assign conn_rd_slot = read_slot_reg;

  // ==========================================================================
  // Output stage
  // ==========================================================================
  reg [            1:0] out_status_reg;
  reg [`DN_CSLOT_W-1:0] out_slot_reg;
  reg [  `DN_QPS_W-1:0] out_state_reg;
  reg [            7:0] out_tag_reg;
  reg [  `DN_QPN_W-1:0] out_qpn_reg;

  always @(posedge clk) begin
    m_source       <= read_source_reg;
    out_status_reg <= read_status_reg;
    out_slot_reg   <= read_slot_reg;
    out_state_reg  <= read_state_reg;
    out_tag_reg    <= read_tag_reg;
    out_qpn_reg    <= read_qpn_reg;
  end

  // the connection segment goes out only with a line behind it
  wire ok = out_status_reg == `DN_CTXS_OK;

  assign m_data = {
    ok ? conn_rd_data : {`DN_QPC_CONN_W{1'b0}},
    out_qpn_reg,
    out_tag_reg,
    out_slot_reg,
    out_state_reg,
    out_status_reg
  };

endmodule
