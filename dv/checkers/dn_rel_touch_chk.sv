// ----------------------------------------------------------------------------
// dn_rel_touch_chk.sv
// lkey warm-up port sharing and bounds
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_rel_touch_chk (
    input wire                  clk,
    input wire                  rst,
    input wire                  s_lwrd_valid,
    input wire                  s_lwrd_ready,
    input wire                  m_lwrd_valid,
    input wire                  m_lwrd_ready,
    input wire                  s_lwrd_rsp_valid,
    input wire                  s_lkey_valid,
    input wire                  s_lkey_ready,
    input wire [`DN_KREQ_W-1:0] s_lkey_data,
    input wire                  m_lkey_valid,
    input wire                  m_lkey_ready,
    input wire [`DN_KREQ_W-1:0] m_lkey_data,
    input wire                  s_lkey_rsp_valid,
    input wire [`DN_KRSP_W-1:0] s_lkey_rsp_data,
    input wire                  check_fire,
    input wire [           3:0] open_reg
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (rst);

  // ==========================================================================
  // Body reads
  // ==========================================================================
  // The owner queue holds eight reads, placement keeps four out at most and
  // the touches one.
  int unsigned reads_out;

  always @(posedge clk) begin
    if (rst) begin
      reads_out <= 0;
    end else begin
      reads_out <= reads_out + (m_lwrd_valid && m_lwrd_ready) - s_lwrd_rsp_valid;
    end
  end

  a_reads_bound :
  assert property (reads_out <= 5);

  a_answer_after_read :
  assert property (s_lwrd_rsp_valid |-> reads_out != 0);

  // placement is taken only through the shared port
  a_place_read :
  assert property (s_lwrd_valid && s_lwrd_ready |-> m_lwrd_valid && m_lwrd_ready);

  // ==========================================================================
  // lkey checks
  // ==========================================================================
  // Placement tags are pool entries, so the touch bit marks a touch alone.
  a_place_tag :
  assert property (s_lkey_valid |-> s_lkey_data[`DN_KREQ_TAG] < 16'd64);

  a_place_check :
  assert property (s_lkey_valid && s_lkey_ready |->
                   m_lkey_valid && m_lkey_ready && m_lkey_data == s_lkey_data);

  wire [15:0] check_tag = m_lkey_data[`DN_KREQ_TAG];

  a_touch_check :
  assert property (check_fire |-> check_tag[15] && !open_reg[check_tag[1:0]]);

  wire [15:0] answer_tag = s_lkey_rsp_data[`DN_KRSP_TAG];

  a_touch_answer :
  assert property (s_lkey_rsp_valid && answer_tag[15] |->
                   answer_tag[14:2] == 13'd0 && open_reg[answer_tag[1:0]]);

endmodule

bind dn_rel_touch dn_rel_touch_chk chk (
    .clk             (clk),
    .rst             (rst),
    .s_lwrd_valid    (s_lwrd_valid),
    .s_lwrd_ready    (s_lwrd_ready),
    .m_lwrd_valid    (m_lwrd_valid),
    .m_lwrd_ready    (m_lwrd_ready),
    .s_lwrd_rsp_valid(s_lwrd_rsp_valid),
    .s_lkey_valid    (s_lkey_valid),
    .s_lkey_ready    (s_lkey_ready),
    .s_lkey_data     (s_lkey_data),
    .m_lkey_valid    (m_lkey_valid),
    .m_lkey_ready    (m_lkey_ready),
    .m_lkey_data     (m_lkey_data),
    .s_lkey_rsp_valid(s_lkey_rsp_valid),
    .s_lkey_rsp_data (s_lkey_rsp_data),
    .check_fire      (check_fire),
    .open_reg        (open_reg)
);
