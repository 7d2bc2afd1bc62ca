// ----------------------------------------------------------------------------
// dn_bitmap_find_chk.sv
// Bound assertions of the two-level bitmap
// ----------------------------------------------------------------------------
module dn_bitmap_find_chk #(
    parameter int N  = 16384,
    parameter int IW = 14
) (
    input logic          clk,
    input logic          rst,
    input logic          init_done,
    input logic          set_valid,
    input logic [IW-1:0] set_index,
    input logic          clear_valid,
    input logic [IW-1:0] clear_index,
    input logic          m_valid,
    input logic          m_ready,
    input logic [IW-1:0] m_index
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (rst);

  // Bits as the updates leave them, a set winning over a clear of the same
  // index in one cycle
  bit shadow_reg[N];

  always_ff @(posedge clk) begin
    if (rst) begin
      foreach (shadow_reg[i]) shadow_reg[i] <= 1'b0;
    end else begin
      if (clear_valid) shadow_reg[clear_index] <= 1'b0;
      if (set_valid) shadow_reg[set_index] <= 1'b1;
    end
  end

  wire withdrawn = clear_valid && clear_index == m_index &&
      !(set_valid && set_index == clear_index);

  // Index offered in the last cycle
  logic [IW-1:0] index_last;

  always_ff @(posedge clk) begin
    index_last <= m_index;
  end

  // ==========================================================================
  // Start-up and handshake
  // ==========================================================================
  nothing_before_init :
  assert property (!init_done |-> !set_valid && !clear_valid && !m_valid)
  else $error("dn_bitmap_find: transfer before init_done");

  init_stays :
  assert property (!rst && init_done |=> init_done)
  else $error("dn_bitmap_find: init_done fell without reset");

  low_after_reset :
  assert property (disable iff (1'b0) rst |=> !init_done && !m_valid)
  else $error("dn_bitmap_find: output after reset");

  output_held :
  assert property (!rst && m_valid && !m_ready && !withdrawn |=> m_valid && m_index === index_last)
  else $error("dn_bitmap_find: offered index dropped or changed");

  control_known :
  assert property (!$isunknown({init_done, m_valid}))
  else $error("dn_bitmap_find: unknown control output");

  index_known :
  assert property (m_valid |-> !$isunknown(m_index))
  else $error("dn_bitmap_find: unknown index");

  // ==========================================================================
  // Contents
  // ==========================================================================
  index_in_range :
  assert property (m_valid |-> int'(m_index) < N)
  else $error("dn_bitmap_find: index %0d past %0d", m_index, N);

  offered_is_set :
  assert property (m_valid |-> shadow_reg[m_index])
  else $error("dn_bitmap_find: index %0d offered but not set", m_index);

endmodule

bind dn_bitmap_find dn_bitmap_find_chk #(
    .N (N),
    .IW(IW)
) dn_bitmap_find_chk_inst (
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
