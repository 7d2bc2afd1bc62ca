// ----------------------------------------------------------------------------
// dn_resp_conn.v
// Connection segment lookups, SRQ table and commands
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_resp_conn #(
    parameter SRQ_EN = 1,
    parameter LANES  = 4,
    parameter LANE_W = 2
) (
    input wire clk,
    input wire rst,

    // commands
    input  wire                 s_cmd_valid,
    // the SRQ commands use the first four arguments
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`DN_CMD_W-1:0] s_cmd_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output reg                  cmd_done,
    output reg  [          7:0] cmd_status,

    // lanes' connection reads, answered two cycles later
    input  wire [              LANES-1:0] s_conn_valid,
    output wire [              LANES-1:0] s_conn_ready,
    input  wire [LANES*`DN_SLOTREQ_W-1:0] s_conn_data,
    output wire [              LANES-1:0] m_conn_rsp_valid,

    // connection segment, fixed latency 2
    output wire                      m_rconn_valid,
    input  wire                      m_rconn_ready,
    output wire [ `DN_SLOTREQ_W-1:0] m_rconn_data,
    input  wire                      s_rconn_rsp_valid,
    // the SRQ number of the answer addresses the SRQ table
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`DN_QPC_CONN_W-1:0] s_rconn_rsp_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // SRQ entry of the answered QP, the cycle after its answer
    output wire [`DN_HADDR_W-3:0] srq_entry
);

  localparam SRQ_ADDR_W = `DN_HADDR_W - 6;
  localparam SRQ_ENTRY_W = SRQ_ADDR_W + 4;

  // ==========================================================================
  // Commands: shared receive queue table
  // ==========================================================================
  wire [`DN_CMD_OP_W-1:0] cmd_op = s_cmd_data[`DN_CMD_OP];
  // log size and the ring base above its 64-byte alignment
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] cmd_arg1 = s_cmd_data[`DN_CMD_ARG1];
  wire [31:0] cmd_arg3 = s_cmd_data[`DN_CMD_ARG3];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [31:0] cmd_arg0 = s_cmd_data[`DN_CMD_ARG0];
  wire [`DN_SRQN_W-1:0] cmd_srqn = cmd_arg0[`DN_SRQN_W-1:0];
  wire [3:0] cmd_log = cmd_arg3[3:0];
  wire srq_command = (cmd_op == `DN_CMD_SRQ_CREATE) | (cmd_op == `DN_CMD_SRQ_DESTROY);

  // SRQs created and not destroyed
  reg [`DN_NUM_SRQ-1:0] srq_valid_reg;
  wire srq_exists = (cmd_arg0 < `DN_NUM_SRQ) & srq_valid_reg[cmd_srqn];
  wire srq_create = s_cmd_valid & (cmd_op == `DN_CMD_SRQ_CREATE) & (SRQ_EN != 0) &
                    (cmd_arg0 < `DN_NUM_SRQ) & ~srq_exists;
  wire srq_destroy = s_cmd_valid & (cmd_op == `DN_CMD_SRQ_DESTROY) & (SRQ_EN != 0) & srq_exists;
  wire srq_refused = s_cmd_valid & srq_command & ~srq_create & ~srq_destroy;

  always @(posedge clk) begin
    if (rst) begin
      srq_valid_reg <= {`DN_NUM_SRQ{1'b0}};
    end else if (srq_create) begin
      srq_valid_reg[cmd_srqn] <= 1'b1;
    end else if (srq_destroy) begin
      srq_valid_reg[cmd_srqn] <= 1'b0;
    end
  end

  // status 2 for a number out of range, an SRQ_CREATE of an SRQ that exists
  // or an SRQ_DESTROY of one that does not
  always @(posedge clk) begin
    if (rst) begin
      cmd_done   <= 1'b0;
      cmd_status <= `DN_CMDS_OK;
    end else begin
      cmd_done <= s_cmd_valid;
      if (s_cmd_valid & srq_command & (SRQ_EN == 0)) begin
        cmd_status <= `DN_CMDS_BAD_OP;
      end else if (srq_refused) begin
        cmd_status <= `DN_CMDS_BAD_ARG;
      end else begin
        cmd_status <= `DN_CMDS_OK;
      end
    end
  end

  // one lane at a time receives its connection segment, and reads its SRQ
  // entry in that cycle

  dn_ram_1r1w #(
      .DEPTH(`DN_NUM_SRQ),
      .WIDTH(SRQ_ENTRY_W)
  ) u_srq_table (
      .clk    (clk),
      .wr_en  (srq_create),
      .wr_addr(cmd_srqn),
      .wr_data({cmd_log, s_cmd_data[`DN_CMD_ARG2], cmd_arg1[31:6]}),
      .rd_en  (s_rconn_rsp_valid),
      .rd_addr(s_rconn_rsp_data[`DN_QPC_SRQN]),
      .rd_data(srq_entry)
  );

  // ==========================================================================
  // Connection segment: one request a cycle, answered two cycles later
  // ==========================================================================
  wire [ LANES-1:0] conn_grant;
  wire [LANE_W-1:0] conn_lane;
  wire              conn_any;
  reg               conn_1_reg;
  reg               conn_2_reg;
  reg  [LANE_W-1:0] conn_lane_1_reg;
  reg  [LANE_W-1:0] conn_lane_2_reg;

  dn_resp_pick #(
      .N(LANES)
  ) u_conn_pick (
      .clk        (clk),
      .rst        (rst),
      .request    (s_conn_valid),
      .ready      (m_rconn_ready),
      .grant      (conn_grant),
      .grant_index(conn_lane),
      .grant_valid(conn_any)
  );

  assign m_rconn_valid = conn_any;
  // The bus is padded to a power of two lanes, so no lane number passes its end
  wire [(1<<LANE_W)*`DN_SLOTREQ_W-1:0] conn_bus = {{((1<<LANE_W)-LANES)*`DN_SLOTREQ_W{1'b0}}, s_conn_data};

  assign m_rconn_data  = conn_bus[conn_lane*`DN_SLOTREQ_W+:`DN_SLOTREQ_W];
  assign s_conn_ready  = m_rconn_ready ? conn_grant : {LANES{1'b0}};

  always @(posedge clk) begin
    if (rst) begin
      conn_1_reg <= 1'b0;
      conn_2_reg <= 1'b0;
    end else begin
      conn_1_reg <= m_rconn_valid & m_rconn_ready;
      conn_2_reg <= conn_1_reg;
    end
    conn_lane_1_reg <= conn_lane;
    conn_lane_2_reg <= conn_lane_1_reg;
  end

  genvar answer;
  generate
    for (answer = 0; answer < LANES; answer = answer + 1) begin : g_conn
      assign m_conn_rsp_valid[answer] = s_rconn_rsp_valid & conn_2_reg & (conn_lane_2_reg == answer);
    end
  endgenerate

endmodule
