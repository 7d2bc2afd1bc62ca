// ----------------------------------------------------------------------------
// dn_icrc_chk.sv
// Bound assertions of the parallel ICRC
// ----------------------------------------------------------------------------
module dn_icrc_chk #(
    parameter int LATENCY = 4
) (
    input logic         clk,
    input logic         rst,
    input logic         s_valid,
    input logic         s_sop,
    input logic         s_eop,
    input logic [127:0] s_keep,
    input logic         m_valid,
    input logic [ 31:0] m_crc
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (rst);

  // ==========================================================================
  // Frame tracking
  // ==========================================================================
  logic         in_frame_reg;
  logic [127:0] keep_low;

  always_ff @(posedge clk) begin
    if (rst) begin
      in_frame_reg <= 1'b0;
    end else if (s_valid) begin
      in_frame_reg <= !s_eop;
    end
  end

  assign keep_low = s_keep & (~s_keep + 128'd1);

  // ==========================================================================
  // Input framing
  // ==========================================================================
  sop_starts_frame :
  assert property (s_valid && !in_frame_reg |-> s_sop)
  else $error("dn_icrc: beat outside a frame without s_sop");

  sop_only_first :
  assert property (s_valid && in_frame_reg |-> !s_sop)
  else $error("dn_icrc: s_sop inside a frame");

  keep_not_empty :
  assert property (s_valid |-> s_keep != 128'd0)
  else $error("dn_icrc: beat with no byte");

  keep_contiguous :
  assert property (s_valid |-> ((s_keep + keep_low) & s_keep) == 128'd0)
  else $error("dn_icrc: s_keep not contiguous");

  keep_to_end :
  assert property (s_valid && !s_eop |-> s_keep[127])
  else $error("dn_icrc: beat before the last one is short");

  keep_from_start :
  assert property (s_valid && !s_sop |-> s_keep[0])
  else $error("dn_icrc: beat after the first one starts late");

  data_known :
  assert property (s_valid |-> !$isunknown({s_sop, s_eop, s_keep}))
  else $error("dn_icrc: unknown control on a valid beat");

  // ==========================================================================
  // Result timing
  // ==========================================================================
  result_follows_last :
  assert property (!rst && s_valid && s_eop |-> ##LATENCY m_valid)
  else $error("dn_icrc: no result %0d cycles after the last beat", LATENCY);

  result_has_last :
  assert property (m_valid |-> $past(s_valid && s_eop, LATENCY))
  else $error("dn_icrc: result without a last beat");

  result_known :
  assert property (m_valid |-> !$isunknown(m_crc))
  else $error("dn_icrc: unknown CRC");

  reset_clears :
  assert property (disable iff (1'b0) rst |=> !m_valid)
  else $error("dn_icrc: result in the cycle after reset");

endmodule

bind dn_icrc dn_icrc_chk #(
    .LATENCY(LATENCY)
) dn_icrc_chk_inst (
    .clk    (clk),
    .rst    (rst),
    .s_valid(s_valid),
    .s_sop  (s_sop),
    .s_eop  (s_eop),
    .s_keep (s_keep),
    .m_valid(m_valid),
    .m_crc  (m_crc)
);
