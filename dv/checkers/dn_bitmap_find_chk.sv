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

  // Indices cleared since they were last set
  bit cleared_reg[N];

  always_ff @(posedge clk) begin
    if (rst) begin
      foreach (cleared_reg[i]) cleared_reg[i] <= 1'b0;
    end else begin
      if (clear_valid && !(set_valid && set_index == clear_index)) cleared_reg[clear_index] <= 1'b1;
      if (set_valid) cleared_reg[set_index] <= 1'b0;
    end
  end

  // A set index is taken within FIND_BOUND cycles in which the output was not
  // held: one pass over every other bit, the slots read ahead and the reads.
  // Each index is compared with the bound in turn, one a cycle, so a late one
  // is seen within N cycles.
  localparam int FIND_BOUND = N + 4 * 128 + 2 * (N / 128) + 32;

  longint        free_cycles;
  longint        since_reg   [N];
  logic [IW-1:0] turn_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      free_cycles <= 0;
      turn_reg    <= '0;
    end else begin
      if (!(m_valid && !m_ready)) free_cycles <= free_cycles + 1;
      turn_reg <= (int'(turn_reg) == N - 1) ? '0 : turn_reg + 1'b1;
      if (set_valid && !shadow_reg[set_index]) since_reg[set_index] <= free_cycles;
      if (m_valid && m_ready) since_reg[m_index] <= free_cycles;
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

  cleared_never_offered :
  assert property (m_valid |-> !cleared_reg[m_index])
  else $error("dn_bitmap_find: index %0d offered after its clear", m_index);

  offered_in_time :
  assert property (!(shadow_reg[turn_reg] && free_cycles - since_reg[turn_reg] > FIND_BOUND))
  else $error("dn_bitmap_find: index %0d set but not taken in %0d cycles", turn_reg, FIND_BOUND);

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
