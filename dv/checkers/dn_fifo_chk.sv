// ----------------------------------------------------------------------------
// dn_fifo_chk.sv
// Bound assertions of the synchronous FIFO
// ----------------------------------------------------------------------------
module dn_fifo_chk #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 4,
    parameter int CW    = $clog2(DEPTH + 1)
) (
    input logic             clk,
    input logic             rst,
    input logic             s_valid,
    input logic             s_ready,
    input logic [WIDTH-1:0] s_data,
    input logic             m_valid,
    input logic             m_ready,
    input logic [WIDTH-1:0] m_data,
    input logic [   CW-1:0] count
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (rst);

  // The antecedents name rst as well, because disable iff reads its current
  // value and misses a reset that ends at the sampling edge.
  wire push = s_valid && s_ready;
  wire pop = m_valid && m_ready;

  // Data of the last cycle
  logic [WIDTH-1:0] s_data_last;
  logic [WIDTH-1:0] m_data_last;

  always_ff @(posedge clk) begin
    s_data_last <= s_data;
    m_data_last <= m_data;
  end

  // Count after this cycle's transfers
  logic [CW-1:0] count_expected;

  always_ff @(posedge clk) begin
    count_expected <= count + CW'(push) - CW'(pop);
  end

  // Reference queue, and its head and size after this cycle's transfers
  logic [WIDTH-1:0] model_queue[$];
  logic [WIDTH-1:0] model_head;
  int               model_size;

  always_ff @(posedge clk) begin
    if (rst) begin
      model_queue.delete();
    end else begin
      if (pop && model_queue.size() != 0) void'(model_queue.pop_front());
      if (push) model_queue.push_back(s_data);
    end
    model_size <= model_queue.size();
    model_head <= model_queue.size() != 0 ? model_queue[0] : '0;
  end

  // ==========================================================================
  // Handshakes
  // ==========================================================================
  input_held :
  assert property (!rst && s_valid && !s_ready |=> s_valid && s_data === s_data_last)
  else $error("dn_fifo: input dropped or changed before it was taken");

  output_held :
  assert property (!rst && m_valid && !m_ready |=> m_valid && m_data === m_data_last)
  else $error("dn_fifo: output dropped or changed before it was taken");

  output_known :
  assert property (!$isunknown({s_ready, m_valid, count}))
  else $error("dn_fifo: unknown control output");

  // ==========================================================================
  // Occupancy
  // ==========================================================================
  count_range :
  assert property (int'(count) <= DEPTH)
  else $error("dn_fifo: count %0d over depth", count);

  no_overflow :
  assert property (s_ready |-> count < CW'(DEPTH))
  else $error("dn_fifo: ready while full");

  no_underflow :
  assert property (m_valid |-> count != 0)
  else $error("dn_fifo: valid while empty");

  count_tracks :
  assert property (!rst |=> count == count_expected)
  else $error("dn_fifo: count does not follow the transfers");

  data_in_order :
  assert property (m_valid |-> model_size != 0 && m_data === model_head)
  else $error("dn_fifo: output word out of order");

  // ==========================================================================
  // Reset
  // ==========================================================================
  ready_low_in_reset :
  assert property (disable iff (1'b0) rst |-> !s_ready)
  else $error("dn_fifo: s_ready high during reset");

  empty_after_reset :
  assert property (disable iff (1'b0) rst |=> !m_valid && count == 0)
  else $error("dn_fifo: not empty after reset");

endmodule

bind dn_fifo dn_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) dn_fifo_chk_inst (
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
