// ----------------------------------------------------------------------------
// dn_qpc_pins.v
// Short and long pin counts per cache slot
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_qpc_pins (
    input  wire                     clk,
    input  wire                     rst,
    // pins taken by the two tag stages
    input  wire                     tx_pin_valid,
    input  wire [              1:0] tx_pin_kind,
    input  wire [  `DN_CSLOT_W-1:0] tx_pin_slot,
    input  wire                     rx_pin_valid,
    input  wire [              1:0] rx_pin_kind,
    input  wire [  `DN_CSLOT_W-1:0] rx_pin_slot,
    // releases, five notices and the command's own pin
    input  wire [              5:0] unpin_valid,
    input  wire [6*`DN_UNPIN_W-1:0] unpin_data,
    // slot views
    output wire [   `DN_CSLOTS-1:0] pinned_vec,
    output wire [   `DN_CSLOTS-1:0] long_vec
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam SLOTS = `DN_CSLOTS;
  localparam SLOT_W = `DN_CSLOT_W;
  localparam SHORT_W = 10;
  localparam LONG_W = 4;
  localparam CHANNELS = 6;

  // ==========================================================================
  // Counts
  // ==========================================================================
  reg     [SHORT_W-1:0] short_count_reg[0:SLOTS-1];
  reg     [ LONG_W-1:0] long_count_reg [0:SLOTS-1];
  reg     [SHORT_W-1:0] short_next     [0:SLOTS-1];
  reg     [ LONG_W-1:0] long_next      [0:SLOTS-1];
  reg     [        2:0] short_dec;
  reg     [        2:0] long_dec;
  reg     [        1:0] short_inc;
  reg     [        1:0] long_inc;
  reg     [ SLOT_W-1:0] unpin_slot;
  reg     [        1:0] unpin_kind;
  integer               i;
  integer               c;

  genvar g;
  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_view
      assign pinned_vec[g] = (short_count_reg[g] != {SHORT_W{1'b0}}) ||
                             (long_count_reg[g] != {LONG_W{1'b0}});
      assign long_vec[g] = long_count_reg[g] != {LONG_W{1'b0}};
    end
  endgenerate

  // Releases are registered before the per-slot sums because they arrive
  // late from other units. A slot stays pinned one cycle longer, which only
  // delays its eviction.
  reg [            CHANNELS-1:0] unpin_valid_reg;
  reg [CHANNELS*`DN_UNPIN_W-1:0] unpin_data_reg;

  always @(posedge clk) begin
    if (rst) begin
      unpin_valid_reg <= {CHANNELS{1'b0}};
    end else begin
      unpin_valid_reg <= unpin_valid;
    end
  end

  always @(posedge clk) begin
    unpin_data_reg <= unpin_data;
  end

  // Every slot sums its own releases, so several notices for one slot in one
  // cycle are all counted.
  always @(*) begin
    for (i = 0; i < SLOTS; i = i + 1) begin
      short_dec = 3'd0;
      long_dec  = 3'd0;
      for (c = 0; c < CHANNELS; c = c + 1) begin
        unpin_slot = unpin_data_reg[c*`DN_UNPIN_W+:SLOT_W];
        unpin_kind = unpin_data_reg[c*`DN_UNPIN_W+SLOT_W+:2];
        if (unpin_valid_reg[c] && (unpin_slot == i[SLOT_W-1:0])) begin
          if (unpin_kind == `DN_PIN_SHORT) short_dec = short_dec + 3'd1;
          if (unpin_kind == `DN_PIN_LONG) long_dec = long_dec + 3'd1;
        end
      end
      short_inc = 2'd0;
      long_inc  = 2'd0;
      if (tx_pin_valid && tx_pin_slot == i[SLOT_W-1:0]) begin
        if (tx_pin_kind == `DN_PIN_SHORT) short_inc = short_inc + 2'd1;
        if (tx_pin_kind == `DN_PIN_LONG) long_inc = long_inc + 2'd1;
      end
      if (rx_pin_valid && rx_pin_slot == i[SLOT_W-1:0]) begin
        if (rx_pin_kind == `DN_PIN_SHORT) short_inc = short_inc + 2'd1;
        if (rx_pin_kind == `DN_PIN_LONG) long_inc = long_inc + 2'd1;
      end
      short_next[i] = short_count_reg[i] + {{(SHORT_W - 2) {1'b0}}, short_inc} -
                      {{(SHORT_W - 3) {1'b0}}, short_dec};
      long_next[i]  = long_count_reg[i] + {{(LONG_W - 2) {1'b0}}, long_inc} -
                      {{(LONG_W - 3) {1'b0}}, long_dec};
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < SLOTS; i = i + 1) begin
      if (rst) begin
        short_count_reg[i] <= {SHORT_W{1'b0}};
        long_count_reg[i]  <= {LONG_W{1'b0}};
      end else begin
        short_count_reg[i] <= short_next[i];
        long_count_reg[i]  <= long_next[i];
      end
    end
  end

endmodule
