// ----------------------------------------------------------------------------
// dn_csr_chk.sv
// Bound assertions of the register file
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_csr_chk (
    input logic                   clk,
    input logic                   rst,
    input logic                   engine_init_done,
    input logic                   s_axil_awvalid,
    input logic                   s_axil_awready,
    input logic [           19:0] s_axil_awaddr,
    input logic                   s_axil_wvalid,
    input logic                   s_axil_wready,
    input logic [           31:0] s_axil_wdata,
    input logic                   s_axil_bvalid,
    input logic                   s_axil_bready,
    input logic [            1:0] s_axil_bresp,
    input logic                   s_axil_arvalid,
    input logic                   s_axil_arready,
    input logic [           19:0] s_axil_araddr,
    input logic                   s_axil_rvalid,
    input logic                   s_axil_rready,
    input logic [           31:0] s_axil_rdata,
    input logic [            1:0] s_axil_rresp,
    input logic                   m_dbell_valid,
    input logic                   m_dbell_ready,
    input logic [`DN_DBELL_W-1:0] m_dbell_data,
    input logic                   m_cqdb_valid,
    input logic                   m_cqdb_ready,
    input logic [ `DN_CQDB_W-1:0] m_cqdb_data,
    input logic                   m_cmd_valid,
    input logic                   busy,
    input logic                   s_vec_valid,
    input logic                   m_vec_rsp_valid
);

  // The antecedents name rst as well, because disable iff reads its current
  // value and misses a reset that ends at the sampling edge.

  // ==========================================================================
  // AXI4-Lite rules
  // ==========================================================================
  aw_held :
  assert property (@(posedge clk) disable iff (rst)
      !rst && s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ))
  else $error("dn_csr: master broke the write address handshake");

  w_held :
  assert property (@(posedge clk) disable iff (rst)
      !rst && s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      s_axil_wdata
  ))
  else $error("dn_csr: master broke the write data handshake");

  ar_held :
  assert property (@(posedge clk) disable iff (rst)
      !rst && s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ))
  else $error("dn_csr: master broke the read address handshake");

  b_held :
  assert property (@(posedge clk) disable iff (rst)
      !rst && s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else $error("dn_csr: write response dropped before it was taken");

  r_held :
  assert property (@(posedge clk) disable iff (rst)
      !rst && s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ))
  else $error("dn_csr: read data dropped or changed before it was taken");

  always_okay :
  assert property (@(posedge clk) disable iff (rst)
      (s_axil_bvalid |-> s_axil_bresp == 2'b00) and (s_axil_rvalid |-> s_axil_rresp == 2'b00))
  else $error("dn_csr: response other than OKAY");

  read_latency :
  assert property (@(posedge clk) disable iff (rst)
      !rst && s_axil_arvalid && s_axil_arready |=> s_axil_rvalid)
  else $error("dn_csr: read data not one cycle after acceptance");

  closed_before_init :
  assert property (@(posedge clk)
      rst || !engine_init_done |-> !s_axil_awready && !s_axil_wready && !s_axil_arready)
  else $error("dn_csr: register port open in reset or before initialization");

  quiet_in_reset :
  assert property (@(posedge clk) rst |-> !s_axil_bvalid && !s_axil_rvalid)
  else $error("dn_csr: response valid while in reset");

  quiet_after_reset :
  assert property (@(posedge clk)
      rst |=> !s_axil_bvalid && !s_axil_rvalid && !m_dbell_valid && !m_cqdb_valid && !m_cmd_valid)
  else $error("dn_csr: output valid after reset");

  // ==========================================================================
  // Doorbell and command channels
  // ==========================================================================
  dbell_held :
  assert property (@(posedge clk) disable iff (rst)
      !rst && m_dbell_valid && !m_dbell_ready |=> m_dbell_valid && $stable(
      m_dbell_data
  ))
  else $error("dn_csr: doorbell dropped or changed before it was taken");

  cqdb_held :
  assert property (@(posedge clk) disable iff (rst)
      !rst && m_cqdb_valid && !m_cqdb_ready |=> m_cqdb_valid && $stable(
      m_cqdb_data
  ))
  else $error("dn_csr: CQ doorbell dropped or changed before it was taken");

  broadcast_once :
  assert property (@(posedge clk) disable iff (rst) !rst && m_cmd_valid |-> busy)
  else $error("dn_csr: command broadcast while not busy");

  vec_latency :
  assert property (@(posedge clk) disable iff (rst) !rst && s_vec_valid |=> ##1 m_vec_rsp_valid)
  else $error("dn_csr: vector answer not two cycles after its lookup");

  known :
  assert property (@(posedge clk) disable iff (rst) !$isunknown(
      {
        s_axil_awready,
        s_axil_wready,
        s_axil_arready,
        s_axil_bvalid,
        s_axil_rvalid,
        m_dbell_valid,
        m_cqdb_valid,
        m_cmd_valid,
        m_vec_rsp_valid
      }
  ))
  else $error("dn_csr: unknown control output");

endmodule

bind dn_csr dn_csr_chk dn_csr_chk_inst (
    .clk             (clk),
    .rst             (rst),
    .engine_init_done(engine_init_done),
    .s_axil_awvalid  (s_axil_awvalid),
    .s_axil_awready  (s_axil_awready),
    .s_axil_awaddr   (s_axil_awaddr),
    .s_axil_wvalid   (s_axil_wvalid),
    .s_axil_wready   (s_axil_wready),
    .s_axil_wdata    (s_axil_wdata),
    .s_axil_bvalid   (s_axil_bvalid),
    .s_axil_bready   (s_axil_bready),
    .s_axil_bresp    (s_axil_bresp),
    .s_axil_arvalid  (s_axil_arvalid),
    .s_axil_arready  (s_axil_arready),
    .s_axil_araddr   (s_axil_araddr),
    .s_axil_rvalid   (s_axil_rvalid),
    .s_axil_rready   (s_axil_rready),
    .s_axil_rdata    (s_axil_rdata),
    .s_axil_rresp    (s_axil_rresp),
    .m_dbell_valid   (m_dbell_valid),
    .m_dbell_ready   (m_dbell_ready),
    .m_dbell_data    (m_dbell_data),
    .m_cqdb_valid    (m_cqdb_valid),
    .m_cqdb_ready    (m_cqdb_ready),
    .m_cqdb_data     (m_cqdb_data),
    .m_cmd_valid     (m_cmd_valid),
    .busy            (cmd_busy),
    .s_vec_valid     (s_vec_valid),
    .m_vec_rsp_valid (m_vec_rsp_valid)
);
