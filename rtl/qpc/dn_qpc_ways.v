// ----------------------------------------------------------------------------
// dn_qpc_ways.v
// Cache slot state, way tags and set views
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_qpc_ways (
    input  wire                                  clk,
    input  wire                                  rst,
    // tag reads at selection
    input  wire                                  tx_rd_en,
    input  wire [                           7:0] tx_rd_set,
    input  wire                                  rx_rd_en,
    input  wire [                           7:0] rx_rd_set,
    // requests in the tag stage
    input  wire                                  tx_st1_valid,
    input  wire [                 `DN_QPN_W-1:0] tx_qpn,
    input  wire                                  rx_st1_valid,
    input  wire [                 `DN_QPN_W-1:0] rx_qpn,
    // allocation and eviction
    input  wire                                  alloc_valid,
    input  wire                                  alloc_tx,
    input  wire [               `DN_CSLOT_W-1:0] alloc_slot,
    input  wire                                  alloc_set,
    input  wire [                           3:0] alloc_ovf,
    input  wire [                 `DN_QPN_W-1:0] alloc_qpn,
    input  wire                                  evict_valid,
    input  wire [               `DN_CSLOT_W-1:0] evict_slot,
    // fill completion
    input  wire                                  fill_done,
    input  wire [               `DN_CSLOT_W-1:0] fill_slot,
    input  wire                                  fill_err,
    input  wire [                 `DN_QPS_W-1:0] fill_state,
    // state changes
    input  wire                                  tx_state_valid,
    input  wire [               `DN_CSLOT_W-1:0] tx_state_slot,
    input  wire [                 `DN_QPS_W-1:0] tx_state_value,
    input  wire                                  cmd_state_valid,
    input  wire [               `DN_CSLOT_W-1:0] cmd_slot,
    input  wire [                 `DN_QPS_W-1:0] cmd_state_value,
    // recently used ways and contended sets
    input  wire                                  tx_mark,
    input  wire [                           1:0] tx_mark_way,
    input  wire                                  rx_mark,
    input  wire [                           1:0] rx_mark_way,
    input  wire                                  tx_set_contended,
    input  wire                                  tx_clear_contended,
    input  wire                                  rx_set_contended,
    input  wire                                  rx_clear_contended,
    // pins
    input  wire [                `DN_CSLOTS-1:0] pinned_vec,
    input  wire [                `DN_CSLOTS-1:0] long_vec,
    // slot views
    output wire [                `DN_CSLOTS-1:0] slot_valid,
    output wire [                `DN_CSLOTS-1:0] slot_reserved,
    output wire [                `DN_CSLOTS-1:0] slot_kept,
    output wire [`DN_QPC_OVERFLOW*`DN_QPN_W-1:0] ovf_qpns,
    // transmit-side set view
    output wire [                           3:0] tx_way_valid,
    output wire [                           3:0] tx_way_reserved,
    output wire [                           3:0] tx_way_pinned,
    output wire [                           3:0] tx_way_long,
    output wire [                           3:0] tx_way_recent,
    output wire [                           3:0] tx_way_exclude,
    output wire [                          23:0] tx_way_tags,
    output wire [          `DN_QPC_OVERFLOW-1:0] tx_ovf_exclude,
    output wire                                  tx_contended,
    output wire [                           5:0] tx_contended_tag,
    // receive-side set view
    output wire [                           3:0] rx_way_valid,
    output wire [                           3:0] rx_way_reserved,
    output wire [                           3:0] rx_way_pinned,
    output wire [                           3:0] rx_way_long,
    output wire [                           3:0] rx_way_recent,
    output wire [                           3:0] rx_way_exclude,
    output wire [                          23:0] rx_way_tags,
    output wire [          `DN_QPC_OVERFLOW-1:0] rx_ovf_exclude,
    output wire                                  rx_contended,
    output wire [                           5:0] rx_contended_tag,
    // state reads
    input  wire [               `DN_CSLOT_W-1:0] tx_hit_slot,
    input  wire [               `DN_CSLOT_W-1:0] rx_hit_slot,
    output wire [                 `DN_QPS_W-1:0] tx_hit_state,
    output wire [                 `DN_QPS_W-1:0] rx_hit_state,
    output wire [                 `DN_QPS_W-1:0] cmd_state,
    output wire [                 `DN_QPS_W-1:0] evict_state
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam SETS = `DN_QPC_SETS;
  localparam SET_SLOTS = `DN_QPC_SETS * `DN_QPC_WAYS;
  localparam OVF = `DN_QPC_OVERFLOW;
  localparam SLOTS = `DN_CSLOTS;
  localparam QPN_W = `DN_QPN_W;
  localparam KEEP_TICK_W = 10;

  function [3:0] mark_used;
    input [3:0] used;
    input [1:0] way;
    reg [3:0] marked;
    begin
      marked = used | (4'b0001 << way);
      mark_used = (marked == 4'b1111) ? (4'b0001 << way) : marked;
    end
  endfunction

  integer i;
  genvar g;

  // ==========================================================================
  // Slot state
  // ==========================================================================
  reg  [      SLOTS-1:0] slot_valid_reg;
  reg  [      SLOTS-1:0] slot_reserved_reg;
  reg  [      QPN_W-1:0] ovf_qpn_reg          [  0:OVF-1];
  reg  [  `DN_QPS_W-1:0] slot_state_reg       [0:SLOTS-1];
  reg  [  SET_SLOTS-1:0] recent_reg;
  reg  [      SLOTS-1:0] fresh_reg;
  reg  [      SLOTS-1:0] fresh_old_reg;
  reg  [KEEP_TICK_W-1:0] keep_tick_reg;
  reg  [       SETS-1:0] contended_reg;
  reg  [            5:0] contended_tag_reg    [ 0:SETS-1];

  wire [            7:0] tx_set = tx_qpn[7:0];
  wire [            3:0] tx_way_hit;
  wire [            3:0] rx_way_hit;
  wire [        OVF-1:0] tx_ovf_hit;
  wire [        OVF-1:0] rx_ovf_hit;
  wire [            7:0] rx_set = rx_qpn[7:0];

  assign slot_valid    = slot_valid_reg;
  assign slot_reserved = slot_reserved_reg;
  assign slot_kept     = fresh_reg;

  generate
    for (g = 0; g < OVF; g = g + 1) begin : g_ovf_qpn
      assign ovf_qpns[QPN_W*g+:QPN_W] = ovf_qpn_reg[g];
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      slot_valid_reg    <= {SLOTS{1'b0}};
      slot_reserved_reg <= {SLOTS{1'b0}};
      recent_reg        <= {SET_SLOTS{1'b0}};
      fresh_reg         <= {SLOTS{1'b0}};
      fresh_old_reg     <= {SLOTS{1'b0}};
      keep_tick_reg     <= {KEEP_TICK_W{1'b0}};
      contended_reg     <= {SETS{1'b0}};
      for (i = 0; i < SLOTS; i = i + 1) begin
        slot_state_reg[i] <= `DN_QPS_RESET;
      end
    end else begin
      // eviction
      if (evict_valid) begin
        slot_valid_reg[evict_slot] <= 1'b0;
      end

      // allocation for a miss
      if (alloc_valid) begin
        slot_valid_reg[alloc_slot]    <= 1'b0;
        slot_reserved_reg[alloc_slot] <= 1'b1;
        if (!alloc_set) begin
          ovf_qpn_reg[alloc_ovf] <= alloc_qpn;
        end
      end

      // fill completion
      if (fill_done) begin
        slot_reserved_reg[fill_slot] <= 1'b0;
        slot_valid_reg[fill_slot]    <= !fill_err;
        slot_state_reg[fill_slot]    <= fill_state;
      end

      // fresh fills
      // A filled slot is kept from being a victim until a lookup of its QP
      // hits it. Otherwise, with more busy QPs than slots, a miss of another
      // QP can evict the slot before the parked request that loaded it
      // replays, and that QP never gets its context. The keep also lapses at
      // the second tick after the fill, so slots whose QP is never looked up
      // again cannot leave a set or the overflow without a victim.
      keep_tick_reg <= keep_tick_reg + {{(KEEP_TICK_W - 1) {1'b0}}, 1'b1};
      if (keep_tick_reg == {KEEP_TICK_W{1'b1}}) begin
        fresh_reg     <= fresh_reg & ~fresh_old_reg;
        fresh_old_reg <= fresh_reg & ~fresh_old_reg;
      end
      if (fill_done) begin
        fresh_old_reg[fill_slot] <= 1'b0;
      end

      for (i = 0; i < 4; i = i + 1) begin
        if (tx_way_hit[i]) begin
          fresh_reg[{1'b0, tx_set, i[1:0]}] <= 1'b0;
        end
        if (rx_way_hit[i]) begin
          fresh_reg[{1'b0, rx_set, i[1:0]}] <= 1'b0;
        end
      end
      for (i = 0; i < OVF; i = i + 1) begin
        if (tx_ovf_hit[i] || rx_ovf_hit[i]) begin
          fresh_reg[SET_SLOTS+i] <= 1'b0;
        end
      end
      if (evict_valid) begin
        fresh_reg[evict_slot] <= 1'b0;
      end
      if (alloc_valid) begin
        fresh_reg[alloc_slot] <= 1'b0;
      end
      if (fill_done) begin
        fresh_reg[fill_slot] <= !fill_err;
      end

      // state changes
      if (tx_state_valid) begin
        slot_state_reg[tx_state_slot] <= tx_state_value;
      end
      if (cmd_state_valid) begin
        slot_state_reg[cmd_slot] <= cmd_state_value;
      end

      // recently used ways
      if (tx_mark) begin
        recent_reg[{tx_set, 2'b00}+:4] <= mark_used(recent_reg[{tx_set, 2'b00}+:4], tx_mark_way);
      end
      if (rx_mark && !(tx_mark && tx_set == rx_set)) begin
        recent_reg[{rx_set, 2'b00}+:4] <= mark_used(recent_reg[{rx_set, 2'b00}+:4], rx_mark_way);
      end

      // contended sets
      if (tx_set_contended) begin
        contended_reg[tx_set]     <= 1'b1;
        contended_tag_reg[tx_set] <= tx_qpn[13:8];
      end else if (tx_clear_contended) begin
        contended_reg[tx_set] <= 1'b0;
      end
      if (rx_set_contended && !(tx_st1_valid && tx_set == rx_set)) begin
        contended_reg[rx_set]     <= 1'b1;
        contended_tag_reg[rx_set] <= rx_qpn[13:8];
      end else if (rx_clear_contended && !(tx_st1_valid && tx_set == rx_set)) begin
        contended_reg[rx_set] <= 1'b0;
      end
    end
  end

  // Slot numbers past the last overflow entry never occur, and reads of them
  // are given a fixed value so synthesis and simulation agree.
  assign cmd_state    = (cmd_slot < SLOTS) ? slot_state_reg[cmd_slot] : `DN_QPS_RESET;
  assign evict_state  = (evict_slot < SLOTS) ? slot_state_reg[evict_slot] : `DN_QPS_RESET;
  assign rx_hit_state = (rx_hit_slot < SLOTS) ? slot_state_reg[rx_hit_slot] : `DN_QPS_RESET;
  assign tx_hit_state = (tx_hit_slot < SLOTS) ? slot_state_reg[tx_hit_slot] : `DN_QPS_RESET;

  // ==========================================================================
  // Way tags, one word of four tags per set
  // ==========================================================================
  // Each probe side reads its own copy, and both copies take every write. A
  // set written at the edge that ends a read returns the old word, so the last
  // written word is held one cycle and replaces it.
  wire        tag_write;
  wire [ 7:0] tag_write_set;
  wire [23:0] tag_write_word;
  wire [23:0] tx_tag_rdata;
  wire [23:0] rx_tag_rdata;
  reg         tag_last_valid_reg;
  reg  [ 7:0] tag_last_set_reg;
  reg  [23:0] tag_last_word_reg;

  dn_ram_1r1w #(
      .DEPTH(SETS),
      .WIDTH(24)
  ) u_tx_tag_ram (
      .clk    (clk),
      .wr_en  (tag_write),
      .wr_addr(tag_write_set),
      .wr_data(tag_write_word),
      .rd_en  (tx_rd_en),
      .rd_addr(tx_rd_set),
      .rd_data(tx_tag_rdata)
  );

  dn_ram_1r1w #(
      .DEPTH(SETS),
      .WIDTH(24)
  ) u_rx_tag_ram (
      .clk    (clk),
      .wr_en  (tag_write),
      .wr_addr(tag_write_set),
      .wr_data(tag_write_word),
      .rd_en  (rx_rd_en),
      .rd_addr(rx_rd_set),
      .rd_data(rx_tag_rdata)
  );

  always @(posedge clk) begin
    if (rst) begin
      tag_last_valid_reg <= 1'b0;
    end else begin
      tag_last_valid_reg <= tag_write;
    end
  end

  always @(posedge clk) begin
    if (tag_write) begin
      tag_last_set_reg  <= tag_write_set;
      tag_last_word_reg <= tag_write_word;
    end
  end

  wire tx_tag_bypass = tag_last_valid_reg && (tag_last_set_reg == tx_set);
  wire rx_tag_bypass = tag_last_valid_reg && (tag_last_set_reg == rx_set);

  // tag write, the other three ways from the allocating side's read
  wire [23:0] alloc_tags = alloc_tx ? tx_way_tags : rx_way_tags;
  wire [3:0] alloc_way_bit = 4'b0001 << alloc_slot[1:0];

  generate
    for (g = 0; g < 4; g = g + 1) begin : g_tag_word
      assign tag_write_word[6*g+:6] = alloc_way_bit[g] ? alloc_qpn[13:8] : alloc_tags[6*g+:6];
    end
  endgenerate

  assign tag_write        = alloc_valid && alloc_set;
  assign tag_write_set    = alloc_slot[9:2];

  // ==========================================================================
  // Set views
  // ==========================================================================
  assign tx_way_valid     = slot_valid_reg[{1'b0, tx_set, 2'b00}+:4];
  assign tx_way_reserved  = slot_reserved_reg[{1'b0, tx_set, 2'b00}+:4];
  assign tx_way_pinned    = pinned_vec[{1'b0, tx_set, 2'b00}+:4];
  assign tx_way_long      = long_vec[{1'b0, tx_set, 2'b00}+:4];
  assign tx_way_recent    = recent_reg[{tx_set, 2'b00}+:4];
  assign tx_way_tags      = tx_tag_bypass ? tag_last_word_reg : tx_tag_rdata;
  assign tx_contended     = contended_reg[tx_set];
  assign tx_contended_tag = contended_tag_reg[tx_set];
  assign rx_way_valid     = slot_valid_reg[{1'b0, rx_set, 2'b00}+:4];
  assign rx_way_reserved  = slot_reserved_reg[{1'b0, rx_set, 2'b00}+:4];
  assign rx_way_pinned    = pinned_vec[{1'b0, rx_set, 2'b00}+:4];
  assign rx_way_long      = long_vec[{1'b0, rx_set, 2'b00}+:4];
  assign rx_way_recent    = recent_reg[{rx_set, 2'b00}+:4];
  assign rx_way_tags      = rx_tag_bypass ? tag_last_word_reg : rx_tag_rdata;
  assign rx_contended     = contended_reg[rx_set];
  assign rx_contended_tag = contended_tag_reg[rx_set];

  // The other side's hit in this cycle is kept out of the victims, because its
  // pin lands at the same edge as the eviction would. Fresh slots are kept out
  // as well.
  wire [3:0] tx_way_fresh = fresh_reg[{1'b0, tx_set, 2'b00}+:4];
  wire [3:0] rx_way_fresh = fresh_reg[{1'b0, rx_set, 2'b00}+:4];

  generate
    for (g = 0; g < 4; g = g + 1) begin : g_way_exclude
      assign tx_way_hit[g] = tx_st1_valid && tx_way_valid[g] &&
                              (tx_way_tags[6*g+:6] == tx_qpn[13:8]);
      assign rx_way_hit[g] = rx_st1_valid && rx_way_valid[g] &&
                              (rx_way_tags[6*g+:6] == rx_qpn[13:8]);
      assign tx_way_exclude[g] = (rx_st1_valid && (rx_set == tx_set) && tx_way_valid[g] &&
                                  (tx_way_tags[6*g+:6] == rx_qpn[13:8])) ||
                                 (tx_way_valid[g] && tx_way_fresh[g]);
      assign rx_way_exclude[g] = (tx_st1_valid && (tx_set == rx_set) && rx_way_valid[g] &&
                                  (rx_way_tags[6*g+:6] == tx_qpn[13:8])) ||
                                 (rx_way_valid[g] && rx_way_fresh[g]);
    end
    for (g = 0; g < OVF; g = g + 1) begin : g_ovf_exclude
      assign tx_ovf_hit[g] = tx_st1_valid && slot_valid_reg[SET_SLOTS+g] &&
                             (ovf_qpn_reg[g] == tx_qpn);
      assign rx_ovf_hit[g] = rx_st1_valid && slot_valid_reg[SET_SLOTS+g] &&
                             (ovf_qpn_reg[g] == rx_qpn);
      assign tx_ovf_exclude[g] = rx_ovf_hit[g] ||
                                 (slot_valid_reg[SET_SLOTS+g] && fresh_reg[SET_SLOTS+g]);
      assign rx_ovf_exclude[g] = tx_ovf_hit[g] ||
                                 (slot_valid_reg[SET_SLOTS+g] && fresh_reg[SET_SLOTS+g]);
    end
  endgenerate

endmodule
