// ----------------------------------------------------------------------------
// dn_fifo_formal.sv
// Proof harness of the FIFO against a reference queue
// ----------------------------------------------------------------------------
module dn_fifo_formal #(
    parameter int WIDTH     = 3,
    parameter int DEPTH     = 4,
    parameter int DATA_BITS = WIDTH
) (
    input logic                 clk,
    input logic                 rst,
    input logic                 s_valid,
    input logic [DATA_BITS-1:0] s_bits,
    input logic                 m_ready
);

  localparam int CW = $clog2(DEPTH + 1);
  localparam int PW = $clog2(DEPTH);

  // Bit lanes never meet in the FIFO, so a wide build is checked on its low
  // lanes alone. The upper lanes are held at zero and left unread, which lets
  // the tools drop them.
  wire [WIDTH-1:0] s_data = WIDTH'(s_bits);

  // ==========================================================================
  // Design
  // ==========================================================================
  logic             s_ready;
  logic             m_valid;
  logic [WIDTH-1:0] m_data;
  logic [   CW-1:0] count;

  dn_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data (s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data),
      .count  (count)
  );

  // ==========================================================================
  // Reset at the start
  // ==========================================================================
  logic started    = 1'b0;
  logic reset_done = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    if (rst) reset_done <= 1'b1;
  end

  always_comb begin
    if (!started) assume (rst);
  end

  // ==========================================================================
  // Reference queue
  // ==========================================================================
  logic [DATA_BITS-1:0] model_word [DEPTH];
  logic [   PW-1:0] model_head;
  logic [   CW-1:0] model_count;
  logic [   PW-1:0] model_tail;
  wire              push = s_valid && s_ready;
  wire              pop = m_valid && m_ready;

  always_comb begin
    model_tail = PW'((int'(model_head) + int'(model_count)) % DEPTH);
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      model_head  <= '0;
      model_count <= '0;
    end else begin
      if (push) model_word[model_tail] <= s_bits;
      if (pop) model_head <= PW'((int'(model_head) + 1) % DEPTH);
      model_count <= model_count + CW'(push) - CW'(pop);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  wire checking = reset_done && !rst;

  always_comb begin
    if (checking) begin
      no_overflow : assert (!s_ready || count < CW'(DEPTH));
      no_underflow : assert (!m_valid || count != '0);
      count_matches : assert (count == model_count);
      data_in_order : assert (!m_valid || m_data[DATA_BITS-1:0] == model_word[model_head]);
    end
  end

endmodule
