// ----------------------------------------------------------------------------
// dn_qpc_conn.v
// Connection segment RAM, one copy per reader
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_qpc_conn (
    input  wire                      clk,
    input  wire                      rst,
    // fill write
    input  wire                      wr_en,
    input  wire [   `DN_CSLOT_W-1:0] wr_slot,
    input  wire [`DN_QPC_CONN_W-1:0] wr_data,
    // lookup response reads, one cycle
    input  wire                      tx_rd_en,
    input  wire [   `DN_CSLOT_W-1:0] tx_rd_slot,
    output wire [`DN_QPC_CONN_W-1:0] tx_rd_data,
    input  wire                      rx_rd_en,
    input  wire [   `DN_CSLOT_W-1:0] rx_rd_slot,
    output wire [`DN_QPC_CONN_W-1:0] rx_rd_data,
    // builder and responder reads, two cycles
    input  wire                      s_bconn_valid,
    output wire                      s_bconn_ready,
    input  wire [   `DN_CSLOT_W-1:0] s_bconn_data,
    output reg                       m_bconn_rsp_valid,
    output reg  [`DN_QPC_CONN_W-1:0] m_bconn_rsp_data,
    input  wire                      s_rconn_valid,
    output wire                      s_rconn_ready,
    input  wire [   `DN_CSLOT_W-1:0] s_rconn_data,
    output reg                       m_rconn_rsp_valid,
    output reg  [`DN_QPC_CONN_W-1:0] m_rconn_rsp_data
);

  // ==========================================================================
  // RAM copies
  // ==========================================================================
  localparam COPIES = 4;
  localparam COPY_B = 0;
  localparam COPY_R = 1;
  localparam COPY_T = 2;
  localparam COPY_X = 3;

  wire [        COPIES-1:0] rd_en;
  wire [   `DN_CSLOT_W-1:0] rd_slot[0:COPIES-1];
  wire [`DN_QPC_CONN_W-1:0] rd_data[0:COPIES-1];

  assign rd_en[COPY_B]   = s_bconn_valid;
  assign rd_en[COPY_R]   = s_rconn_valid;
  assign rd_en[COPY_T]   = tx_rd_en;
  assign rd_en[COPY_X]   = rx_rd_en;
  assign rd_slot[COPY_B] = s_bconn_data;
  assign rd_slot[COPY_R] = s_rconn_data;
  assign rd_slot[COPY_T] = tx_rd_slot;
  assign rd_slot[COPY_X] = rx_rd_slot;

  genvar g;
  generate
    for (g = 0; g < COPIES; g = g + 1) begin : g_copy
      dn_ram_1r1w #(
          .DEPTH(`DN_CSLOTS),
          .WIDTH(`DN_QPC_CONN_W)
      ) u_ram (
          .clk    (clk),
          .wr_en  (wr_en),
          .wr_addr(wr_slot),
          .wr_data(wr_data),
          .rd_en  (rd_en[g]),
          .rd_addr(rd_slot[g]),
          .rd_data(rd_data[g])
      );
    end
  endgenerate

  assign tx_rd_data    = rd_data[COPY_T];
  assign rx_rd_data    = rd_data[COPY_X];
  assign s_bconn_ready = 1'b1;
  assign s_rconn_ready = 1'b1;

  // ==========================================================================
  // Fixed-latency outputs
  // ==========================================================================
  reg bconn_stage_reg;
  reg rconn_stage_reg;

  always @(posedge clk) begin
    if (rst) begin
      bconn_stage_reg   <= 1'b0;
      rconn_stage_reg   <= 1'b0;
      m_bconn_rsp_valid <= 1'b0;
      m_rconn_rsp_valid <= 1'b0;
    end else begin
      bconn_stage_reg   <= s_bconn_valid;
      rconn_stage_reg   <= s_rconn_valid;
      m_bconn_rsp_valid <= bconn_stage_reg;
      m_rconn_rsp_valid <= rconn_stage_reg;
    end
  end

  always @(posedge clk) begin
    m_bconn_rsp_data <= rd_data[COPY_B];
    m_rconn_rsp_data <= rd_data[COPY_R];
  end

endmodule
