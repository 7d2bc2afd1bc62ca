// ----------------------------------------------------------------------------
// dn_skid_chk.sv
// Bound assertions of the two-entry register slice
// ----------------------------------------------------------------------------
module dn_skid_chk #(
    parameter int WIDTH = 32
) (
    input logic             clk,
    input logic             rst,
    input logic             s_valid,
    input logic             s_ready,
    input logic [WIDTH-1:0] s_data,
    input logic             m_valid,
    input logic             m_ready,
    input logic [WIDTH-1:0] m_data
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (rst);

  // The antecedents name rst as well, because disable iff reads its current
  // value and misses a reset that ends at the sampling edge.
  wire        push = s_valid && s_ready;
  wire        pop = m_valid && m_ready;
  logic [1:0] held_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      held_reg <= 2'd0;
    end else begin
      held_reg <= held_reg + 2'(push) - 2'(pop);
    end
  end

  // Data of the last cycle
  logic [WIDTH-1:0] s_data_last;
  logic [WIDTH-1:0] m_data_last;

  always_ff @(posedge clk) begin
    s_data_last <= s_data;
    m_data_last <= m_data;
  end

  // ==========================================================================
  // Handshakes
  // ==========================================================================
  input_held :
  assert property (!rst && s_valid && !s_ready |=> s_valid && s_data === s_data_last)
  else $error("dn_skid: input dropped or changed before it was taken");

  output_held :
  assert property (!rst && m_valid && !m_ready |=> m_valid && m_data === m_data_last)
  else $error("dn_skid: output dropped or changed before it was taken");

  output_known :
  assert property (!$isunknown({s_ready, m_valid}))
  else $error("dn_skid: unknown control output");

  // ==========================================================================
  // Occupancy
  // ==========================================================================
  held_range :
  assert property (held_reg <= 2'd2)
  else $error("dn_skid: more than two words held");

  no_overflow :
  assert property (s_ready |-> held_reg < 2'd2)
  else $error("dn_skid: ready while full");

  valid_when_held :
  assert property (m_valid == (held_reg != 2'd0))
  else $error("dn_skid: m_valid does not match the words held");

  // ==========================================================================
  // Reset
  // ==========================================================================
  ready_low_in_reset :
  assert property (disable iff (1'b0) rst |-> !s_ready)
  else $error("dn_skid: s_ready high during reset");

  empty_after_reset :
  assert property (disable iff (1'b0) rst |=> !m_valid)
  else $error("dn_skid: output valid after reset");

endmodule

bind dn_skid dn_skid_chk #(
    .WIDTH(WIDTH)
) dn_skid_chk_inst (
    .clk    (clk),
    .rst    (rst),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data)
);
