// ----------------------------------------------------------------------------
// dn_skid.v
// Two-entry register slice at full throughput
// ----------------------------------------------------------------------------
// s_ready is the inverted skid valid register gated by rst, so it is low
// during reset and high in the first cycle after it.
module dn_skid #(
    parameter WIDTH = 32
) (
    input  wire             clk,
    input  wire             rst,
    input  wire             s_valid,
    output wire             s_ready,
    input  wire [WIDTH-1:0] s_data,
    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data
);

  reg              m_valid_reg;
  reg  [WIDTH-1:0] m_data_reg;
  reg              skid_valid_reg;
  reg  [WIDTH-1:0] skid_data_reg;
  wire             push;
  wire             out_load;

  assign s_ready  = ~skid_valid_reg & ~rst;
  assign push     = s_valid & s_ready;
  assign out_load = ~m_valid_reg | m_ready;

  // The skid entry fills only while the output stalls, and it drains first
  always @(posedge clk) begin
    if (rst) begin
      m_valid_reg    <= 1'b0;
      skid_valid_reg <= 1'b0;
    end else if (out_load) begin
      m_valid_reg    <= skid_valid_reg | push;
      skid_valid_reg <= 1'b0;
    end else if (push) begin
      skid_valid_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (out_load) begin
      m_data_reg <= skid_valid_reg ? skid_data_reg : s_data;
    end else if (push) begin
      skid_data_reg <= s_data;
    end
  end

  assign m_valid = m_valid_reg;
  assign m_data  = m_data_reg;

endmodule
