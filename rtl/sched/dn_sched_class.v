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
  localparam SUM_LOW_W = 10;

  integer c;
  integer d;

  // ==========================================================================
  // Configuration
  // ==========================================================================
  // The weights and the limit change only by register writes, so they are
  // taken into flops here and the products of the order start at flops. A
  // write reaches the cross products one cycle later and the limit products
  // three cycles later. A weight of zero reads as one.
  reg [WEIGHT_W-1:0] weight_reg[0:7];
  reg [LIMIT_W-1:0] limit_reg;

  always @(posedge clk) begin
    limit_reg <= limit;
    for (c = 0; c < 8; c = c + 1) begin
      weight_reg[c] <= (weights[c*WEIGHT_W+:WEIGHT_W] == {WEIGHT_W{1'b0}}) ?
                       {{(WEIGHT_W - 1) {1'b0}}, 1'b1} : weights[c*WEIGHT_W+:WEIGHT_W];
    end
  end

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
  // bytes and weights, the sums, the bytes per unit of the active weight in
  // two halves, and each limit product less the room that the unseen pops
  // need. Stage 3 compares them, and adds the halves within its compares.
  reg [AHEAD_W-1:0] held_reg[0:7];
  reg [7:0] waiting_reg;
  reg [SUM_W-1:0] sum_reg;
  reg [SUM_W-1:0] sum_next;
  reg [TOTAL_W-1:0] total_reg;
  reg [TOTAL_W-1:0] total_next;
  reg total_room_reg;
  reg [CROSS_W-1:0] cross_reg[0:63];
  reg [SCALED_W+SUM_LOW_W-1:0] share_low_reg[0:7];
  reg [SHARE_W-SUM_LOW_W-1:0] share_high_reg[0:7];
  reg [BOUND_W:0] room_reg[0:7];
  reg [BOUND_W-1:0] bound_reg[0:7];
  reg [LIMIT_W+7:0] bound_high_reg[0:7];
  reg [LIMIT_W+7:0] bound_low_reg[0:7];
  reg [63:0] before_reg;
  reg [7:0] under_reg;
  reg [7:0] roomy_reg;

  // room for the unseen pops
  wire [BOUND_W-1:0] reach_extra = UNSEEN_UNITS[BOUND_W-1:0] * {{(BOUND_W - SUM_W) {1'b0}}, sum_reg};

  // bytes per unit of the active weight, against the limit product and the
  // room left after the unseen pops
  reg [BOUND_W:0] under_gap[0:7];
  reg [BOUND_W:0] roomy_gap[0:7];

  always @(*) begin
    for (c = 0; c < 8; c = c + 1) begin
      under_gap[c] = {1'b0, bound_reg[c]} -
                     {{(BOUND_W + 1 - SHARE_W) {1'b0}}, share_high_reg[c], {SUM_LOW_W{1'b0}}} -
                     {{(BOUND_W + 1 - SCALED_W - SUM_LOW_W) {1'b0}}, share_low_reg[c]} -
                     {{BOUND_W{1'b0}}, 1'b1};
      roomy_gap[c] = room_reg[c] -
                     {{(BOUND_W + 1 - SHARE_W) {1'b0}}, share_high_reg[c], {SUM_LOW_W{1'b0}}} -
                     {{(BOUND_W + 1 - SCALED_W - SUM_LOW_W) {1'b0}}, share_low_reg[c]} -
                     {{BOUND_W{1'b0}}, 1'b1};
    end
  end

  // Weight of the active classes and bytes of all. The ring bits come late
  // in the cycle, so the sum takes them one cycle later, which moves the
  // parts for one cycle when a class wakes or goes idle.
  always @(*) begin
    sum_next   = {SUM_W{1'b0}};
    total_next = {TOTAL_W{1'b0}};
    for (c = 0; c < 8; c = c + 1) begin
      if (waiting_reg[c] || (held_reg[c] != {AHEAD_W{1'b0}})) begin
        sum_next = sum_next + {3'd0, weight_reg[c]};
      end
      total_next = total_next + {3'd0, held_reg[c][AHEAD_W-1:UNIT_SHIFT]};
    end
  end

  // The limit products change only with the configuration, so each is
  // formed over two cycles from two halves of its weight.
  always @(posedge clk) begin
    for (c = 0; c < 8; c = c + 1) begin
      bound_high_reg[c] <= limit_reg * weight_reg[c][WEIGHT_W-1:8];
      bound_low_reg[c]  <= limit_reg * weight_reg[c][7:0];
      bound_reg[c]      <= {bound_high_reg[c], 8'd0} + {8'd0, bound_low_reg[c]};
    end
  end

  always @(posedge clk) begin
    waiting_reg <= ring_valid;
    sum_reg <= sum_next;
    total_reg <= total_next;
    total_room_reg <= ({{(LIMIT_W - TOTAL_W) {1'b0}}, total_reg} + UNSEEN_UNITS[LIMIT_W-1:0] < limit_reg);
    for (c = 0; c < 8; c = c + 1) begin
      held_reg[c]       <= ahead_reg[c] - parked[c*PARK_W+:PARK_W] * FRAME_MAX[AHEAD_W-1:0];
      share_low_reg[c]  <= held_reg[c][AHEAD_W-1:UNIT_SHIFT] * sum_reg[SUM_LOW_W-1:0];
      share_high_reg[c] <= held_reg[c][AHEAD_W-1:UNIT_SHIFT] * sum_reg[SUM_W-1:SUM_LOW_W];
      room_reg[c]       <= {1'b0, bound_reg[c]} - {1'b0, reach_extra};
      under_reg[c]      <= !under_gap[c][BOUND_W];
      roomy_reg[c]      <= !roomy_gap[c][BOUND_W];
      for (d = 0; d < 8; d = d + 1) begin
        cross_reg[c*8+d] <= held_reg[c][AHEAD_W-1:UNIT_SHIFT] * weight_reg[d];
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
