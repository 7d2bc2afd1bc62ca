// ----------------------------------------------------------------------------
// dn_sched_class.v
// Staging class choice by staged-ahead bytes
// ----------------------------------------------------------------------------

module dn_sched_class #(
    parameter PARK_W = 5
) (
    input wire clk,
    input wire rst,

    // configuration
    input wire [127:0] weights,
    input wire [ 15:0] limit,

    // rings and free contexts
    input  wire [7:0] ring_valid,
    input  wire [7:0] ring_wake,
    input  wire       spare,
    input  wire       room,
    output wire       pop,
    output reg  [2:0] pop_class,

    // plans settled
    input wire        refund_valid,
    input wire [ 2:0] refund_class,
    input wire [13:0] refund_bytes,
    input wire        return_valid,
    input wire [ 2:0] return_class,

    // packets that left the packet table
    input wire        sent_valid,
    input wire [ 2:0] sent_class,
    input wire [13:0] sent_bytes,

    // contexts parked on a key miss, per class
    input wire [8*PARK_W-1:0] parked
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam FRAME_MAX = 4096 + 64;
  localparam AHEAD_W = 18;
  localparam UNIT_SHIFT = 6;
  localparam SCALED_W = AHEAD_W - UNIT_SHIFT;
  localparam WEIGHT_W = 16;
  localparam SUM_W = WEIGHT_W + 3;
  localparam LIMIT_W = 16;
  localparam CROSS_W = SCALED_W + WEIGHT_W;
  localparam SHARE_W = SCALED_W + SUM_W;
  localparam BOUND_W = LIMIT_W + WEIGHT_W;
  localparam RECENT = 4;
  localparam UNSEEN = 3;
  localparam UNSEEN_UNITS = UNSEEN * FRAME_MAX / 64 + 1;
  localparam TOTAL_W = SCALED_W + 3;

  integer c;
  integer d;

  // weights, zero read as one
  wire [WEIGHT_W-1:0] weight[0:7];

  genvar g;

  generate
    for (g = 0; g < 8; g = g + 1) begin : g_weight
      assign weight[g] = (weights[g*WEIGHT_W+:WEIGHT_W] == {WEIGHT_W{1'b0}}) ?
                         {{(WEIGHT_W - 1) {1'b0}}, 1'b1} : weights[g*WEIGHT_W+:WEIGHT_W];
    end
  endgenerate

  // ==========================================================================
  // Staged-ahead bytes
  // ==========================================================================
  // A pop charges a full frame, and the commit or the requeue gives back
  // what the plan did not use. The rest leaves with the packet.
  reg [AHEAD_W-1:0] ahead_reg[0:7];
  reg [2:0] rr_reg;
  reg [RECENT*8-1:0] recent_reg;

  always @(posedge clk) begin
    if (rst) begin
      rr_reg     <= 3'd0;
      recent_reg <= {(RECENT * 8) {1'b0}};
      for (c = 0; c < 8; c = c + 1) begin
        ahead_reg[c] <= {AHEAD_W{1'b0}};
      end
    end else begin
      recent_reg <= {recent_reg[(RECENT-1)*8-1:0], pop ? (8'd1 << pop_class) : 8'd0};
      if (pop) begin
        rr_reg <= pop_class + 1'b1;
      end
      for (c = 0; c < 8; c = c + 1) begin
        ahead_reg[c] <= ahead_reg[c] +
            ((pop && (pop_class == c[2:0])) ? FRAME_MAX[AHEAD_W-1:0] : {AHEAD_W{1'b0}}) -
            ((refund_valid && (refund_class == c[2:0])) ? {4'd0, refund_bytes} : {AHEAD_W{1'b0}}) -
            ((return_valid && (return_class == c[2:0])) ? FRAME_MAX[AHEAD_W-1:0] : {AHEAD_W{1'b0}}) -
            ((sent_valid && (sent_class == c[2:0])) ? {4'd0, sent_bytes} : {AHEAD_W{1'b0}});
      end
    end
  end

  // ==========================================================================
  // Order of the classes
  // ==========================================================================
  // Stage 1 leaves out the contexts parked on a key miss, so a class whose
  // only QP waits on a cold key is idle. Stage 2 forms the cross products of
  // bytes and weights and the sums, and stage 3 compares them.
  reg [AHEAD_W-1:0] held_reg[0:7];
  reg [SUM_W-1:0] sum_reg;
  reg [SUM_W-1:0] sum_next;
  reg [TOTAL_W-1:0] total_reg;
  reg [TOTAL_W-1:0] total_next;
  reg total_room_reg;
  reg [CROSS_W-1:0] cross_reg[0:63];
  reg [SHARE_W-1:0] share_reg[0:7];
  reg [BOUND_W-1:0] reach_reg[0:7];
  reg [BOUND_W-1:0] bound_reg[0:7];
  reg [63:0] before_reg;
  reg [7:0] under_reg;
  reg [7:0] roomy_reg;

  // bytes per unit of the active weight, now and after the unseen pops
  reg [SHARE_W-1:0] share_next[0:7];
  wire [BOUND_W-1:0] reach_extra = UNSEEN_UNITS[BOUND_W-1:0] * {{(BOUND_W - SUM_W) {1'b0}}, sum_reg};

  always @(*) begin
    for (c = 0; c < 8; c = c + 1) begin
      share_next[c] = held_reg[c][AHEAD_W-1:UNIT_SHIFT] * sum_reg;
    end
  end

  // weight of the active classes and bytes of all
  always @(*) begin
    sum_next   = {SUM_W{1'b0}};
    total_next = {TOTAL_W{1'b0}};
    for (c = 0; c < 8; c = c + 1) begin
      if (ring_valid[c] || (held_reg[c] != {AHEAD_W{1'b0}})) begin
        sum_next = sum_next + {3'd0, weight[c]};
      end
      total_next = total_next + {3'd0, held_reg[c][AHEAD_W-1:UNIT_SHIFT]};
    end
  end

  always @(posedge clk) begin
    sum_reg <= sum_next;
    total_reg <= total_next;
    total_room_reg <= ({{(LIMIT_W - TOTAL_W) {1'b0}}, total_reg} + UNSEEN_UNITS[LIMIT_W-1:0] < limit);
    for (c = 0; c < 8; c = c + 1) begin
      held_reg[c]  <= ahead_reg[c] - parked[c*PARK_W+:PARK_W] * FRAME_MAX[AHEAD_W-1:0];
      share_reg[c] <= share_next[c];
      reach_reg[c] <= {{(BOUND_W - SHARE_W) {1'b0}}, share_next[c]} + reach_extra;
      bound_reg[c] <= limit * weight[c];
      under_reg[c] <= ({{(BOUND_W - SHARE_W) {1'b0}}, share_reg[c]} < bound_reg[c]);
      roomy_reg[c] <= (reach_reg[c] < bound_reg[c]);
      for (d = 0; d < 8; d = d + 1) begin
        cross_reg[c*8+d] <= held_reg[c][AHEAD_W-1:UNIT_SHIFT] * weight[d];
      end
    end
    // Equal ratios go to the class after the last one popped.
    for (c = 0; c < 8; c = c + 1) begin
      for (d = 0; d < 8; d = d + 1) begin
        before_reg[c*8+d] <= (cross_reg[c*8+d] < cross_reg[d*8+c]) ||
                             ((cross_reg[c*8+d] == cross_reg[d*8+c]) &&
                              ((c[2:0] - rr_reg) < (d[2:0] - rr_reg)));
      end
    end
  end

  // ==========================================================================
  // Pick
  // ==========================================================================
  // The order is three cycles old, so a class popped in the last RECENT
  // cycles gives way to any other class that is eligible. The limit misses
  // the last UNSEEN pops, so a class popped in those cycles is eligible
  // only while it has room for that many more frames. Any class may also
  // pass its part while all the counts together leave that room under the
  // limit, so a class that uses little of its part leaves it to the others.
  reg [7:0] eligible;
  reg [7:0] recent;
  reg [7:0] unseen;
  reg [7:0] pool;
  reg [7:0] first;

  always @(*) begin
    recent = 8'd0;
    unseen = 8'd0;
    for (c = 0; c < RECENT; c = c + 1) begin
      recent = recent | recent_reg[c*8+:8];
    end
    for (c = 0; c < UNSEEN; c = c + 1) begin
      unseen = unseen | recent_reg[c*8+:8];
    end
    for (c = 0; c < 8; c = c + 1) begin
      eligible[c] = ring_valid[c] &&
                    ((under_reg[c] && (roomy_reg[c] || !unseen[c])) || total_room_reg) &&
                    (ring_wake[c] || spare);
    end
    pool = ((eligible & ~recent) != 8'd0) ? (eligible & ~recent) : eligible;
    for (c = 0; c < 8; c = c + 1) begin
      first[c] = pool[c];
      for (d = 0; d < 8; d = d + 1) begin
        if ((d != c) && pool[d] && !before_reg[c*8+d]) begin
          first[c] = 1'b0;
        end
      end
    end
    pop_class = 3'd0;
    for (c = 7; c >= 0; c = c - 1) begin
      if (first[c]) begin
        pop_class = c[2:0];
      end
    end
  end

  assign pop = room && (first != 8'd0);

endmodule
