// ----------------------------------------------------------------------------
// dn_bitmap_find_formal.sv
// Proof harness of the bitmap find at 256 bits
// ----------------------------------------------------------------------------
module dn_bitmap_find_formal #(
    parameter int N         = 256,
    parameter int BOUND     = 24,
    parameter int FEW_BITS  = 0,
    parameter int IW        = $clog2(N)
) (
    input logic          clk,
    input logic          rst,
    input logic          set_valid,
    input logic [IW-1:0] set_index,
    input logic          clear_valid,
    input logic [IW-1:0] clear_index,
    input logic          m_ready
);

  // ==========================================================================
  // Design
  // ==========================================================================
  logic          init_done;
  logic          m_valid;
  logic [IW-1:0] m_index;

  dn_bitmap_find #(
      .N(N)
  ) dut (
      .clk        (clk),
      .rst        (rst),
      .init_done  (init_done),
      .set_valid  (set_valid),
      .set_index  (set_index),
      .clear_valid(clear_valid),
      .clear_index(clear_index),
      .m_valid    (m_valid),
      .m_ready    (m_ready),
      .m_index    (m_index)
  );

  // ==========================================================================
  // Reset at the start, and the client's side of init_done
  // ==========================================================================
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) assume (rst);
    if (set_valid || clear_valid) assume (!rst && init_done);
  end

  // A task may limit set and clear to the lowest FEW_BITS indices of each
  // word, which keeps the population, and with it the bound, within a short
  // trace.
  always_comb begin
    if (FEW_BITS != 0) begin
      assume (int'(set_index[6:0]) < FEW_BITS);
      assume (int'(clear_index[6:0]) < FEW_BITS);
    end
  end

  // ==========================================================================
  // One watched index, picked by the solver
  // ==========================================================================
  logic [IW-1:0] watch;

  always_ff @(posedge clk) begin
    watch <= watch;
  end

  wire watch_set_now   = set_valid && set_index == watch;
  wire watch_clear_now = clear_valid && clear_index == watch && !watch_set_now;
  wire watch_offered   = m_valid && m_index == watch;
  wire stalled         = m_valid && !m_ready;

  logic                       watch_set;
  logic                       watch_cleared;
  logic [$clog2(BOUND+2)-1:0] watch_age;

  always_ff @(posedge clk) begin
    if (rst) begin
      watch_set     <= 1'b0;
      watch_cleared <= 1'b0;
      watch_age     <= '0;
    end else begin
      if (watch_set_now) begin
        watch_set     <= 1'b1;
        watch_cleared <= 1'b0;
      end else if (watch_clear_now) begin
        watch_set     <= 1'b0;
        watch_cleared <= 1'b1;
      end
      if (!watch_set || watch_clear_now || (watch_offered && m_ready)) begin
        watch_age <= '0;
      end else if (!stalled && int'(watch_age) <= BOUND) begin
        watch_age <= watch_age + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  wire checking = started && !rst;

  always_comb begin
    if (checking) begin
      offered_is_set : assert (!watch_offered || watch_set);
      cleared_never_offered : assert (!watch_offered || !watch_cleared);
      offered_in_time : assert (int'(watch_age) <= BOUND);
    end
  end

endmodule
