// ----------------------------------------------------------------------------
// dn_sched_mux.v
// Two-source stream merge with alternating priority
// ----------------------------------------------------------------------------
module dn_sched_mux #(
    parameter WIDTH = 8
) (
    input wire clk,
    input wire rst,

    input  wire             s_a_valid,
    output wire             s_a_ready,
    input  wire [WIDTH-1:0] s_a_data,

    input  wire             s_b_valid,
    output wire             s_b_ready,
    input  wire [WIDTH-1:0] s_b_data,

    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data
);

  // An offer that was not taken keeps its source, so valid and data hold
  // until the transfer.
  reg  hold_reg;
  reg  hold_b_reg;
  reg  last_b_reg;

  wire pick_b = hold_reg ? hold_b_reg : (s_b_valid && (!s_a_valid || !last_b_reg));

  always @(posedge clk) begin
    if (rst) begin
      hold_reg   <= 1'b0;
      hold_b_reg <= 1'b0;
      last_b_reg <= 1'b0;
    end else begin
      hold_reg   <= m_valid && !m_ready;
      hold_b_reg <= pick_b;
      if (m_valid && m_ready) begin
        last_b_reg <= pick_b;
      end
    end
  end

  assign m_valid   = pick_b ? s_b_valid : s_a_valid;
  assign m_data    = pick_b ? s_b_data : s_a_data;
  assign s_a_ready = !pick_b && m_ready;
  assign s_b_ready = pick_b && m_ready;

endmodule
