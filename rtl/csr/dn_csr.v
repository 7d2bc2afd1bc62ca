// ----------------------------------------------------------------------------
// dn_csr.v
// Register file, commands and doorbell decode
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_csr #(
    parameter SRQ_EN = `DN_SRQ_EN
) (
    input  wire                       clk,
    input  wire                       rst,
    input  wire                       engine_init_done,
    input  wire                       fatal,
    output wire [      `DN_CFG_W-1:0] cfg,
    input  wire [    `DN_NUM_CNT-1:0] cnt_event,
    input  wire                       s_axil_awvalid,
    output wire                       s_axil_awready,
    input  wire [`DN_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  wire                       s_axil_wvalid,
    output wire                       s_axil_wready,
    input  wire [`DN_AXIL_DATA_W-1:0] s_axil_wdata,
    input  wire [                3:0] s_axil_wstrb,
    output wire                       s_axil_bvalid,
    input  wire                       s_axil_bready,
    output wire [                1:0] s_axil_bresp,
    input  wire                       s_axil_arvalid,
    output wire                       s_axil_arready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`DN_AXIL_ADDR_W-1:0] s_axil_araddr,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                       s_axil_rvalid,
    input  wire                       s_axil_rready,
    output wire [`DN_AXIL_DATA_W-1:0] s_axil_rdata,
    output wire [                1:0] s_axil_rresp,
    output wire                       m_dbell_valid,
    input  wire                       m_dbell_ready,
    output wire [    `DN_DBELL_W-1:0] m_dbell_data,
    output wire                       m_cqdb_valid,
    input  wire                       m_cqdb_ready,
    output wire [     `DN_CQDB_W-1:0] m_cqdb_data,
    output wire                       m_cmd_valid,
    output wire [      `DN_CMD_W-1:0] m_cmd_data,
    input  wire [  `DN_CMD_UNITS-1:0] cmd_done,
    input  wire [8*`DN_CMD_UNITS-1:0] cmd_status,
    input  wire                       s_vec_valid,
    output wire                       s_vec_ready,
    input  wire [      `DN_VEC_W-1:0] s_vec_data,
    output wire                       m_vec_rsp_valid,
    output wire [   `DN_VECRSP_W-1:0] m_vec_rsp_data
);

  // ==========================================================================
  // Register map
  // ==========================================================================
  localparam AW = `DN_AXIL_ADDR_W;
  localparam DW = `DN_AXIL_DATA_W;
  localparam WORD_W = AW - 2;
  localparam NUM_CNT = `DN_NUM_CNT;
  localparam CNT_W = `DN_CNT_W;
  localparam VEC_WORD_W = `DN_VEC_W + 2;

  // Event queue enable has no field of its own in the shared bundle, so it
  // rides in the unused bit above EQ_LOG that the completion engine reads.
  localparam CFG_EQ_ENABLE = 388;

  localparam [AW-1:0] ADDR_ID = `DN_REG_ID;
  localparam [AW-1:0] ADDR_CTRL = `DN_REG_CTRL;
  localparam [AW-1:0] ADDR_STATUS = `DN_REG_STATUS;
  localparam [AW-1:0] ADDR_QPC_LO = `DN_REG_QPC_BASE_LO;
  localparam [AW-1:0] ADDR_QPC_HI = `DN_REG_QPC_BASE_HI;
  localparam [AW-1:0] ADDR_MPT_LO = `DN_REG_MPT_BASE_LO;
  localparam [AW-1:0] ADDR_MPT_HI = `DN_REG_MPT_BASE_HI;
  localparam [AW-1:0] ADDR_MTT_LO = `DN_REG_MTT_BASE_LO;
  localparam [AW-1:0] ADDR_MTT_HI = `DN_REG_MTT_BASE_HI;
  localparam [AW-1:0] ADDR_RRE_LO = `DN_REG_RRE_BASE_LO;
  localparam [AW-1:0] ADDR_RRE_HI = `DN_REG_RRE_BASE_HI;
  localparam [AW-1:0] ADDR_EQ_LO = `DN_REG_EQ_BASE_LO;
  localparam [AW-1:0] ADDR_EQ_HI = `DN_REG_EQ_BASE_HI;
  localparam [AW-1:0] ADDR_EQ_CTRL = `DN_REG_EQ_CTRL;
  localparam [AW-1:0] ADDR_EQ_CI = `DN_REG_EQ_CI;
  localparam [AW-1:0] ADDR_MAC_LO = `DN_REG_MAC_LO;
  localparam [AW-1:0] ADDR_MAC_HI = `DN_REG_MAC_HI;
  localparam [AW-1:0] ADDR_IPV4 = `DN_REG_IPV4;
  localparam [AW-1:0] ADDR_IPV6 = `DN_REG_IPV6_0;
  localparam [AW-1:0] ADDR_WEIGHT = `DN_REG_CLASS_WEIGHT;
  localparam [AW-1:0] ADDR_RESP_SHARE = `DN_REG_RESP_SHARE;
  localparam [AW-1:0] ADDR_CELL_CAP = `DN_REG_QP_CELL_CAP;
  localparam [AW-1:0] ADDR_PASS_LIMIT = `DN_REG_PASS_LIMIT;
  localparam [AW-1:0] ADDR_ACK_REQ = `DN_REG_ACK_REQ_INTV;
  localparam [AW-1:0] ADDR_TIMER_TICK = `DN_REG_TIMER_TICK;
  localparam [AW-1:0] ADDR_ACK_COAL = `DN_REG_ACK_COALESCE;
  localparam [AW-1:0] ADDR_STAGE_LIMIT = `DN_REG_STAGE_LIMIT;
  localparam [AW-1:0] ADDR_LIMIT = `DN_REG_CLASS_LIMIT;
  localparam [AW-1:0] ADDR_CMD_ARG = `DN_REG_CMD_ARG;
  localparam [AW-1:0] ADDR_CMD_OP = `DN_REG_CMD_OP;
  localparam [AW-1:0] ADDR_CMD_STATUS = `DN_REG_CMD_STATUS;
  localparam [AW-1:0] ADDR_COUNTER = `DN_REG_COUNTER;
  localparam [AW-1:0] ADDR_DB_SQ = `DN_REG_DB_SQ;
  localparam [AW-1:0] ADDR_DB_RQ = `DN_REG_DB_RQ;
  localparam [AW-1:0] ADDR_DB_SRQ = `DN_REG_DB_SRQ;
  localparam [AW-1:0] ADDR_DB_CQ = `DN_REG_DB_CQ;
  localparam [AW-1:0] ADDR_DB_CQ_ARM = `DN_REG_DB_CQ_ARM;
  localparam [AW-1:0] ADDR_VECTOR = `DN_REG_VECTOR;

  // defined bits of the read-write registers
  localparam [DW-1:0] MASK_CTRL = 32'h0000_0001;
  localparam [DW-1:0] MASK_EQ_CTRL = 32'h0001_03ff;
  localparam [DW-1:0] MASK_16 = 32'h0000_ffff;
  localparam [DW-1:0] MASK_10 = 32'h0000_03ff;
  localparam [DW-1:0] MASK_8 = 32'h0000_00ff;

  localparam [DW-1:0] RESET_WEIGHT = {16'd0, `DN_DEF_CLASS_WEIGHT};
  localparam [DW-1:0] RESET_RESP_SHARE = {24'd0, `DN_DEF_RESP_SHARE};
  localparam [DW-1:0] RESET_CELL_CAP = {22'd0, `DN_DEF_QP_CELL_CAP};
  localparam [DW-1:0] RESET_PASS_LIMIT = {24'd0, `DN_DEF_PASS_LIMIT};
  localparam [DW-1:0] RESET_ACK_REQ = {24'd0, `DN_DEF_ACK_REQ_INTV};
  localparam [DW-1:0] RESET_TIMER_TICK = {16'd0, `DN_DEF_TIMER_TICK};
  localparam [DW-1:0] RESET_ACK_COAL = {24'd0, `DN_DEF_ACK_COALESCE};
  localparam [DW-1:0] RESET_STAGE_LIMIT = {16'd0, `DN_DEF_STAGE_LIMIT};
  localparam [DW-1:0] RESET_LIMIT = {22'd0, `DN_DEF_CLASS_LIMIT};

  // ==========================================================================
  // Write address and data slices
  // ==========================================================================
  wire          port_open;
  wire          write_fire;
  wire          table_clear_done;
  wire          aw_ready;
  wire          aw_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [AW-1:0] aw_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  wire          w_ready;
  wire          w_valid;
  wire [DW-1:0] w_data;
  wire [   3:0] w_strb;

  assign port_open = engine_init_done & table_clear_done & ~rst;

  dn_skid #(
      .WIDTH(AW)
  ) u_aw_slice (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_axil_awvalid & port_open),
      .s_ready(aw_ready),
      .s_data (s_axil_awaddr),
      .m_valid(aw_valid),
      .m_ready(write_fire),
      .m_data (aw_addr)
  );

  dn_skid #(
      .WIDTH(DW + 4)
  ) u_w_slice (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_axil_wvalid & port_open),
      .s_ready(w_ready),
      .s_data ({s_axil_wstrb, s_axil_wdata}),
      .m_valid(w_valid),
      .m_ready(write_fire),
      .m_data ({w_strb, w_data})
  );

  assign s_axil_awready = aw_ready & port_open;
  assign s_axil_wready  = w_ready & port_open;

  // ==========================================================================
  // Write decode
  // ==========================================================================
  wire [WORD_W-1:0] wr_word;
  wire [    DW-1:0] wr_bytes;
  wire              wr_to_dbell;
  wire              wr_to_cqdb;
  wire              wr_vector;
  wire              dbell_free;
  wire              cqdb_free;
  reg               bvalid_reg;

  assign wr_word = aw_addr[AW-1:2];
  assign wr_bytes = {{8{w_strb[3]}}, {8{w_strb[2]}}, {8{w_strb[1]}}, {8{w_strb[0]}}};
  assign wr_to_dbell = (wr_word == ADDR_DB_SQ[AW-1:2]) || (wr_word == ADDR_DB_RQ[AW-1:2]) ||
      (wr_word == ADDR_DB_SRQ[AW-1:2]);
  assign wr_to_cqdb = (wr_word == ADDR_DB_CQ[AW-1:2]) || (wr_word == ADDR_DB_CQ_ARM[AW-1:2]);
  assign wr_vector = (aw_addr[AW-1:VEC_WORD_W+2] == ADDR_VECTOR[AW-1:VEC_WORD_W+2]);

  // A doorbell waits in the slices until its channel can take it
  assign write_fire = aw_valid & w_valid & (~bvalid_reg | s_axil_bready) &
      (~wr_to_dbell | dbell_free) & (~wr_to_cqdb | cqdb_free);

  // Accesses are whole words, so the byte offset is never decoded
  /* verilator lint_off UNUSEDSIGNAL */
  function hit;
    input [WORD_W-1:0] word;
    input [AW-1:0] address;
    begin
      hit = (word == address[AW-1:2]);
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function [DW-1:0] merge;
    input [DW-1:0] old_value;
    input [DW-1:0] new_value;
    input [DW-1:0] bytes;
    input [DW-1:0] mask;
    begin
      merge = ((old_value & ~bytes) | (new_value & bytes)) & mask;
    end
  endfunction

  // ==========================================================================
  // Write response
  // ==========================================================================
  always @(posedge clk) begin
    if (rst) begin
      bvalid_reg <= 1'b0;
    end else if (write_fire) begin
      bvalid_reg <= 1'b1;
    end else if (s_axil_bready) begin
      bvalid_reg <= 1'b0;
    end
  end

  assign s_axil_bvalid = bvalid_reg & ~rst;
  assign s_axil_bresp  = 2'b00;

  // ==========================================================================
  // Configuration registers
  // ==========================================================================
  reg     [DW-1:0] ctrl_reg;
  reg     [DW-1:0] qpc_lo_reg;
  reg     [DW-1:0] qpc_hi_reg;
  reg     [DW-1:0] mpt_lo_reg;
  reg     [DW-1:0] mpt_hi_reg;
  reg     [DW-1:0] mtt_lo_reg;
  reg     [DW-1:0] mtt_hi_reg;
  reg     [DW-1:0] rre_lo_reg;
  reg     [DW-1:0] rre_hi_reg;
  reg     [DW-1:0] eq_lo_reg;
  reg     [DW-1:0] eq_hi_reg;
  reg     [DW-1:0] eq_ctrl_reg;
  reg     [DW-1:0] eq_ci_reg;
  reg     [DW-1:0] mac_lo_reg;
  reg     [DW-1:0] mac_hi_reg;
  reg     [DW-1:0] ipv4_reg;
  reg     [DW-1:0] ipv6_reg       [0:3];
  reg     [DW-1:0] weight_reg     [0:7];
  reg     [DW-1:0] resp_share_reg;
  reg     [DW-1:0] cell_cap_reg;
  reg     [DW-1:0] pass_limit_reg;
  reg     [DW-1:0] ack_req_reg;
  reg     [DW-1:0] timer_tick_reg;
  reg     [DW-1:0] ack_coal_reg;
  reg     [DW-1:0] stage_limit_reg;
  reg     [DW-1:0] limit_reg      [0:7];
  reg     [DW-1:0] cmd_arg_reg    [0:5];
  integer          i;

  always @(posedge clk) begin
    if (rst) begin
      ctrl_reg        <= {DW{1'b0}};
      qpc_lo_reg      <= {DW{1'b0}};
      qpc_hi_reg      <= {DW{1'b0}};
      mpt_lo_reg      <= {DW{1'b0}};
      mpt_hi_reg      <= {DW{1'b0}};
      mtt_lo_reg      <= {DW{1'b0}};
      mtt_hi_reg      <= {DW{1'b0}};
      rre_lo_reg      <= {DW{1'b0}};
      rre_hi_reg      <= {DW{1'b0}};
      eq_lo_reg       <= {DW{1'b0}};
      eq_hi_reg       <= {DW{1'b0}};
      eq_ctrl_reg     <= {DW{1'b0}};
      eq_ci_reg       <= {DW{1'b0}};
      mac_lo_reg      <= {DW{1'b0}};
      mac_hi_reg      <= {DW{1'b0}};
      ipv4_reg        <= {DW{1'b0}};
      resp_share_reg  <= RESET_RESP_SHARE;
      cell_cap_reg    <= RESET_CELL_CAP;
      pass_limit_reg  <= RESET_PASS_LIMIT;
      ack_req_reg     <= RESET_ACK_REQ;
      timer_tick_reg  <= RESET_TIMER_TICK;
      ack_coal_reg    <= RESET_ACK_COAL;
      stage_limit_reg <= RESET_STAGE_LIMIT;
      for (i = 0; i < 4; i = i + 1) begin
        ipv6_reg[i] <= {DW{1'b0}};
      end
      for (i = 0; i < 8; i = i + 1) begin
        weight_reg[i] <= RESET_WEIGHT;
        limit_reg[i]  <= RESET_LIMIT;
      end
      for (i = 0; i < 6; i = i + 1) begin
        cmd_arg_reg[i] <= {DW{1'b0}};
      end
    end else if (write_fire) begin
      if (hit(wr_word, ADDR_CTRL)) begin
        ctrl_reg <= merge(ctrl_reg, w_data, wr_bytes, MASK_CTRL);
      end
      if (hit(wr_word, ADDR_QPC_LO)) begin
        qpc_lo_reg <= merge(qpc_lo_reg, w_data, wr_bytes, {DW{1'b1}});
      end
      if (hit(wr_word, ADDR_QPC_HI)) begin
        qpc_hi_reg <= merge(qpc_hi_reg, w_data, wr_bytes, {DW{1'b1}});
      end
      if (hit(wr_word, ADDR_MPT_LO)) begin
        mpt_lo_reg <= merge(mpt_lo_reg, w_data, wr_bytes, {DW{1'b1}});
      end
      if (hit(wr_word, ADDR_MPT_HI)) begin
        mpt_hi_reg <= merge(mpt_hi_reg, w_data, wr_bytes, {DW{1'b1}});
      end
      if (hit(wr_word, ADDR_MTT_LO)) begin
        mtt_lo_reg <= merge(mtt_lo_reg, w_data, wr_bytes, {DW{1'b1}});
      end
      if (hit(wr_word, ADDR_MTT_HI)) begin
        mtt_hi_reg <= merge(mtt_hi_reg, w_data, wr_bytes, {DW{1'b1}});
      end
      if (hit(wr_word, ADDR_RRE_LO)) begin
        rre_lo_reg <= merge(rre_lo_reg, w_data, wr_bytes, {DW{1'b1}});
      end
      if (hit(wr_word, ADDR_RRE_HI)) begin
        rre_hi_reg <= merge(rre_hi_reg, w_data, wr_bytes, {DW{1'b1}});
      end
      if (hit(wr_word, ADDR_EQ_LO)) begin
        eq_lo_reg <= merge(eq_lo_reg, w_data, wr_bytes, {DW{1'b1}});
      end
      if (hit(wr_word, ADDR_EQ_HI)) begin
        eq_hi_reg <= merge(eq_hi_reg, w_data, wr_bytes, {DW{1'b1}});
      end
      if (hit(wr_word, ADDR_EQ_CTRL)) begin
        eq_ctrl_reg <= merge(eq_ctrl_reg, w_data, wr_bytes, MASK_EQ_CTRL);
      end
      if (hit(wr_word, ADDR_EQ_CI)) begin
        eq_ci_reg <= merge(eq_ci_reg, w_data, wr_bytes, MASK_16);
      end
      if (hit(wr_word, ADDR_MAC_LO)) begin
        mac_lo_reg <= merge(mac_lo_reg, w_data, wr_bytes, {DW{1'b1}});
      end
      if (hit(wr_word, ADDR_MAC_HI)) begin
        mac_hi_reg <= merge(mac_hi_reg, w_data, wr_bytes, MASK_16);
      end
      if (hit(wr_word, ADDR_IPV4)) begin
        ipv4_reg <= merge(ipv4_reg, w_data, wr_bytes, {DW{1'b1}});
      end
      for (i = 0; i < 4; i = i + 1) begin
        if (wr_word == ADDR_IPV6[AW-1:2] + i[WORD_W-1:0]) begin
          ipv6_reg[i] <= merge(ipv6_reg[i], w_data, wr_bytes, {DW{1'b1}});
        end
      end
      for (i = 0; i < 8; i = i + 1) begin
        if (wr_word == ADDR_WEIGHT[AW-1:2] + i[WORD_W-1:0]) begin
          weight_reg[i] <= merge(weight_reg[i], w_data, wr_bytes, MASK_16);
        end
        if (wr_word == ADDR_LIMIT[AW-1:2] + i[WORD_W-1:0]) begin
          limit_reg[i] <= merge(limit_reg[i], w_data, wr_bytes, MASK_10);
        end
      end
      if (hit(wr_word, ADDR_RESP_SHARE)) begin
        resp_share_reg <= merge(resp_share_reg, w_data, wr_bytes, MASK_8);
      end
      if (hit(wr_word, ADDR_CELL_CAP)) begin
        cell_cap_reg <= merge(cell_cap_reg, w_data, wr_bytes, MASK_10);
      end
      if (hit(wr_word, ADDR_PASS_LIMIT)) begin
        pass_limit_reg <= merge(pass_limit_reg, w_data, wr_bytes, MASK_8);
      end
      if (hit(wr_word, ADDR_ACK_REQ)) begin
        ack_req_reg <= merge(ack_req_reg, w_data, wr_bytes, MASK_8);
      end
      if (hit(wr_word, ADDR_TIMER_TICK)) begin
        timer_tick_reg <= merge(timer_tick_reg, w_data, wr_bytes, MASK_16);
      end
      if (hit(wr_word, ADDR_ACK_COAL)) begin
        ack_coal_reg <= merge(ack_coal_reg, w_data, wr_bytes, MASK_8);
      end
      if (hit(wr_word, ADDR_STAGE_LIMIT)) begin
        stage_limit_reg <= merge(stage_limit_reg, w_data, wr_bytes, MASK_16);
      end
      for (i = 0; i < 6; i = i + 1) begin
        if (wr_word == ADDR_CMD_ARG[AW-1:2] + i[WORD_W-1:0]) begin
          cmd_arg_reg[i] <= merge(cmd_arg_reg[i], w_data, wr_bytes, {DW{1'b1}});
        end
      end
    end
  end

  // ==========================================================================
  // Configuration bundle
  // ==========================================================================
  reg [`DN_CFG_W-1:0] cfg_bundle;

  always @* begin
    cfg_bundle = {`DN_CFG_W{1'b0}};
    cfg_bundle[`DN_CFG_ENABLE] = ctrl_reg[`DN_CTRL_ENABLE];
    cfg_bundle[`DN_CFG_QPC_BASE] = {qpc_hi_reg, qpc_lo_reg};
    cfg_bundle[`DN_CFG_MPT_BASE] = {mpt_hi_reg, mpt_lo_reg};
    cfg_bundle[`DN_CFG_MTT_BASE] = {mtt_hi_reg, mtt_lo_reg};
    cfg_bundle[`DN_CFG_RRE_BASE] = {rre_hi_reg, rre_lo_reg};
    cfg_bundle[`DN_CFG_EQ_BASE] = {eq_hi_reg, eq_lo_reg};
    cfg_bundle[`DN_CFG_EQ_LOG] = eq_ctrl_reg[3:0];
    cfg_bundle[`DN_CFG_EQ_VECTOR] = eq_ctrl_reg[9:4];
    cfg_bundle[CFG_EQ_ENABLE] = eq_ctrl_reg[16];
    cfg_bundle[`DN_CFG_EQ_CI] = eq_ci_reg[15:0];
    cfg_bundle[`DN_CFG_MAC] = {mac_hi_reg[15:0], mac_lo_reg};
    cfg_bundle[`DN_CFG_IPV4] = ipv4_reg;
    cfg_bundle[`DN_CFG_IPV6] = {ipv6_reg[3], ipv6_reg[2], ipv6_reg[1], ipv6_reg[0]};
    cfg_bundle[`DN_CFG_WEIGHTS] = {
      weight_reg[7][15:0],
      weight_reg[6][15:0],
      weight_reg[5][15:0],
      weight_reg[4][15:0],
      weight_reg[3][15:0],
      weight_reg[2][15:0],
      weight_reg[1][15:0],
      weight_reg[0][15:0]
    };
    cfg_bundle[`DN_CFG_RESP_SHARE] = resp_share_reg[7:0];
    cfg_bundle[`DN_CFG_QP_CELL_CAP] = cell_cap_reg[9:0];
    cfg_bundle[`DN_CFG_PASS_LIMIT] = pass_limit_reg[7:0];
    cfg_bundle[`DN_CFG_ACK_REQ_INTV] = ack_req_reg[7:0];
    cfg_bundle[`DN_CFG_ACK_COALESCE] = ack_coal_reg[7:0];
    cfg_bundle[`DN_CFG_STAGE_LIMIT] = stage_limit_reg[15:0];
    cfg_bundle[`DN_CFG_TIMER_TICK] = timer_tick_reg[15:0];
    cfg_bundle[`DN_CFG_CLASS_LIMITS] = {
      limit_reg[7][9:0],
      limit_reg[6][9:0],
      limit_reg[5][9:0],
      limit_reg[4][9:0],
      limit_reg[3][9:0],
      limit_reg[2][9:0],
      limit_reg[1][9:0],
      limit_reg[0][9:0]
    };
  end

  assign cfg = cfg_bundle;

  // ==========================================================================
  // Doorbells
  // ==========================================================================
  reg                   dbell_valid_reg;
  reg [`DN_DBELL_W-1:0] dbell_data_reg;
  reg                   cqdb_valid_reg;
  reg [ `DN_CQDB_W-1:0] cqdb_data_reg;
  reg [            1:0] dbell_kind;
  reg [            1:0] cqdb_kind;

  assign dbell_free = ~dbell_valid_reg | m_dbell_ready;
  assign cqdb_free  = ~cqdb_valid_reg | m_cqdb_ready;

  always @* begin
    if (hit(wr_word, ADDR_DB_RQ)) begin
      dbell_kind = `DN_DBK_RQ;
    end else if (hit(wr_word, ADDR_DB_SRQ)) begin
      dbell_kind = `DN_DBK_SRQ;
    end else begin
      dbell_kind = `DN_DBK_SQ;
    end
    if (hit(wr_word, ADDR_DB_CQ)) begin
      cqdb_kind = `DN_CQDBK_CI;
    end else if (w_data[`DN_DB_ARM_SOLICITED]) begin
      cqdb_kind = `DN_CQDBK_ARM_SOL;
    end else begin
      cqdb_kind = `DN_CQDBK_ARM;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      dbell_valid_reg <= 1'b0;
      cqdb_valid_reg  <= 1'b0;
    end else begin
      if (write_fire && wr_to_dbell) begin
        dbell_valid_reg <= 1'b1;
      end else if (m_dbell_ready) begin
        dbell_valid_reg <= 1'b0;
      end
      if (write_fire && wr_to_cqdb) begin
        cqdb_valid_reg <= 1'b1;
      end else if (m_cqdb_ready) begin
        cqdb_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (write_fire && wr_to_dbell) begin
      dbell_data_reg[`DN_DBELL_KIND] <= dbell_kind;
      dbell_data_reg[`DN_DBELL_QN]   <= w_data[`DN_DB_QN];
      dbell_data_reg[`DN_DBELL_PI]   <= w_data[`DN_DB_INDEX];
    end
    if (write_fire && wr_to_cqdb) begin
      cqdb_data_reg[`DN_CQDB_KIND] <= cqdb_kind;
      cqdb_data_reg[`DN_CQDB_CQN]  <= w_data[`DN_CQN_W-1:0];
      cqdb_data_reg[`DN_CQDB_CI]   <= w_data[`DN_DB_INDEX];
    end
  end

  assign m_dbell_valid = dbell_valid_reg;
  assign m_dbell_data  = dbell_data_reg;
  assign m_cqdb_valid  = cqdb_valid_reg;
  assign m_cqdb_data   = cqdb_data_reg;

  // ==========================================================================
  // Commands
  // ==========================================================================
  wire       cmd_busy;
  wire [7:0] cmd_result;

  dn_csr_cmd #(
      .SRQ_EN(SRQ_EN)
  ) u_cmd (
      .clk(clk),
      .rst(rst),
      .write(write_fire & hit(wr_word, ADDR_CMD_OP)),
      .op(w_data[`DN_CMD_OP_W-1:0]),
      .args({
        cmd_arg_reg[5],
        cmd_arg_reg[4],
        cmd_arg_reg[3],
        cmd_arg_reg[2],
        cmd_arg_reg[1],
        cmd_arg_reg[0]
      }),
      .cmd_done(cmd_done),
      .cmd_status(cmd_status),
      .busy(cmd_busy),
      .status(cmd_result),
      .m_cmd_valid(m_cmd_valid),
      .m_cmd_data(m_cmd_data)
  );

  // ==========================================================================
  // Counters
  // ==========================================================================
  reg [CNT_W-1:0] counter_reg[0:NUM_CNT-1];

  always @(posedge clk) begin
    for (i = 0; i < NUM_CNT; i = i + 1) begin
      if (rst) begin
        counter_reg[i] <= {CNT_W{1'b0}};
      end else if (cnt_event[i]) begin
        counter_reg[i] <= counter_reg[i] + {{(CNT_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  // ==========================================================================
  // Interrupt vector table
  // ==========================================================================
  wire              ar_fire;
  wire [WORD_W-1:0] rd_word;
  wire              rd_vector;
  wire [    DW-1:0] reg_port_vec_q;

  assign rd_word   = s_axil_araddr[AW-1:2];
  assign rd_vector = (s_axil_araddr[AW-1:VEC_WORD_W+2] == ADDR_VECTOR[AW-1:VEC_WORD_W+2]);

  dn_csr_vectors u_vectors (
      .clk            (clk),
      .rst            (rst),
      .clear_done     (table_clear_done),
      .wr_valid       (write_fire & wr_vector),
      .wr_word        (wr_word[VEC_WORD_W-1:0]),
      .wr_data        (w_data),
      .wr_strb        (w_strb),
      .rd_valid       (ar_fire & rd_vector),
      .rd_word        (rd_word[VEC_WORD_W-1:0]),
      .rd_data        (reg_port_vec_q),
      .s_vec_valid    (s_vec_valid),
      .s_vec_ready    (s_vec_ready),
      .s_vec_data     (s_vec_data),
      .m_vec_rsp_valid(m_vec_rsp_valid),
      .m_vec_rsp_data (m_vec_rsp_data)
  );

  // ==========================================================================
  // Reads
  // ==========================================================================
  reg           rvalid_reg;
  reg  [DW-1:0] rdata_reg;
  reg           rd_from_table_reg;
  reg           table_fresh_reg;
  reg  [DW-1:0] table_hold_reg;
  reg  [DW-1:0] read_value;
  wire [DW-1:0] table_word;

  assign s_axil_arready = port_open & (~rvalid_reg | s_axil_rready);
  assign ar_fire        = s_axil_arvalid & s_axil_arready;

  // Register addresses never overlap, so the hits are merged by OR and not
  // by a priority chain that the synthesis tool cannot shorten.
  always @* begin
    read_value = {DW{1'b0}};
    if (hit(rd_word, ADDR_ID)) read_value = read_value | `DN_ID_VALUE;
    if (hit(rd_word, ADDR_CTRL)) read_value = read_value | ctrl_reg;
    if (hit(rd_word, ADDR_STATUS)) begin
      read_value[`DN_STATUS_INIT_DONE] = engine_init_done;
      read_value[`DN_STATUS_FATAL]     = fatal;
    end
    if (hit(rd_word, ADDR_QPC_LO)) read_value = read_value | qpc_lo_reg;
    if (hit(rd_word, ADDR_QPC_HI)) read_value = read_value | qpc_hi_reg;
    if (hit(rd_word, ADDR_MPT_LO)) read_value = read_value | mpt_lo_reg;
    if (hit(rd_word, ADDR_MPT_HI)) read_value = read_value | mpt_hi_reg;
    if (hit(rd_word, ADDR_MTT_LO)) read_value = read_value | mtt_lo_reg;
    if (hit(rd_word, ADDR_MTT_HI)) read_value = read_value | mtt_hi_reg;
    if (hit(rd_word, ADDR_RRE_LO)) read_value = read_value | rre_lo_reg;
    if (hit(rd_word, ADDR_RRE_HI)) read_value = read_value | rre_hi_reg;
    if (hit(rd_word, ADDR_EQ_LO)) read_value = read_value | eq_lo_reg;
    if (hit(rd_word, ADDR_EQ_HI)) read_value = read_value | eq_hi_reg;
    if (hit(rd_word, ADDR_EQ_CTRL)) read_value = read_value | eq_ctrl_reg;
    if (hit(rd_word, ADDR_EQ_CI)) read_value = read_value | eq_ci_reg;
    if (hit(rd_word, ADDR_MAC_LO)) read_value = read_value | mac_lo_reg;
    if (hit(rd_word, ADDR_MAC_HI)) read_value = read_value | mac_hi_reg;
    if (hit(rd_word, ADDR_IPV4)) read_value = read_value | ipv4_reg;
    if (hit(rd_word, ADDR_RESP_SHARE)) read_value = read_value | resp_share_reg;
    if (hit(rd_word, ADDR_CELL_CAP)) read_value = read_value | cell_cap_reg;
    if (hit(rd_word, ADDR_PASS_LIMIT)) read_value = read_value | pass_limit_reg;
    if (hit(rd_word, ADDR_ACK_REQ)) read_value = read_value | ack_req_reg;
    if (hit(rd_word, ADDR_TIMER_TICK)) read_value = read_value | timer_tick_reg;
    if (hit(rd_word, ADDR_ACK_COAL)) read_value = read_value | ack_coal_reg;
    if (hit(rd_word, ADDR_STAGE_LIMIT)) read_value = read_value | stage_limit_reg;
    if (hit(rd_word, ADDR_CMD_STATUS))
      read_value = read_value | {16'd0, cmd_result, 7'd0, cmd_busy};
    for (i = 0; i < 4; i = i + 1) begin
      if (rd_word == ADDR_IPV6[AW-1:2] + i[WORD_W-1:0]) read_value = read_value | ipv6_reg[i];
    end
    for (i = 0; i < 8; i = i + 1) begin
      if (rd_word == ADDR_WEIGHT[AW-1:2] + i[WORD_W-1:0]) read_value = read_value | weight_reg[i];
      if (rd_word == ADDR_LIMIT[AW-1:2] + i[WORD_W-1:0]) read_value = read_value | limit_reg[i];
    end
    for (i = 0; i < 6; i = i + 1) begin
      if (rd_word == ADDR_CMD_ARG[AW-1:2] + i[WORD_W-1:0]) read_value = read_value | cmd_arg_reg[i];
    end
    for (i = 0; i < NUM_CNT; i = i + 1) begin
      if (rd_word == ADDR_COUNTER[AW-1:2] + i[WORD_W-1:0]) read_value = read_value | counter_reg[i];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      rvalid_reg        <= 1'b0;
      rd_from_table_reg <= 1'b0;
      table_fresh_reg   <= 1'b0;
    end else begin
      if (ar_fire) begin
        rvalid_reg        <= 1'b1;
        rd_from_table_reg <= rd_vector;
      end else if (s_axil_rready) begin
        rvalid_reg <= 1'b0;
      end
      table_fresh_reg <= ar_fire & rd_vector;
    end
  end

  // The table copy's output is held here while the read waits for rready
  always @(posedge clk) begin
    if (ar_fire) begin
      rdata_reg <= read_value;
    end
    if (table_fresh_reg) begin
      table_hold_reg <= reg_port_vec_q;
    end
  end

  assign table_word = table_fresh_reg ? reg_port_vec_q : table_hold_reg;
  assign s_axil_rvalid = rvalid_reg & ~rst;
  assign s_axil_rdata = rd_from_table_reg ? table_word : rdata_reg;
  assign s_axil_rresp = 2'b00;

endmodule
