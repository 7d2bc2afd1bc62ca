// ----------------------------------------------------------------------------
// dn_sched_ring.v
// Staging rings, two per request class
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_sched_ring #(
    parameter CSLOTS = `DN_CSLOTS
) (
    input wire clk,
    input wire rst,

    // QPs that join a ring
    input wire                   push_valid,
    input wire                   push_front,
    input wire [            2:0] push_class,
    input wire [`DN_CSLOT_W-1:0] push_cslot,

    // heads offered to the staging engine
    output wire [            `DN_NUM_CLASS-1:0] ring_valid,
    output wire [`DN_NUM_CLASS*`DN_CSLOT_W-1:0] ring_head,
    output wire [            `DN_NUM_CLASS-1:0] ring_wake,
    input  wire                                 ring_pop,
    input  wire [                          2:0] ring_pop_class,
    input  wire [            `DN_NUM_CLASS-1:0] class_room
);

  function integer clog2;
    input integer value;
    begin
      clog2 = 1;
      while ((1 << clog2) < value) begin
        clog2 = clog2 + 1;
      end
    end
  endfunction

  localparam SLOT_AW = clog2(CSLOTS);
  localparam NCLASS = `DN_NUM_CLASS;
  localparam CSLOT_W = `DN_CSLOT_W;

  // ==========================================================================
  // Rings
  // ==========================================================================
  // Each class has two rings that share one link RAM. A QP that wakes up with
  // a new WQE joins the first ring and is staged ahead of the QPs that are
  // already streaming, which keep taking turns in the second while their
  // class has room for a full packet. A QP refused cells for the first
  // packet of a WQE goes back to the first ring, so a QP that has just woken
  // does not wait behind the streaming ones. A QP is in at most one ring.
  localparam RINGS = 2 * NCLASS;

  reg [CSLOT_W-1:0] ring_head_reg[0:RINGS-1];
  reg [CSLOT_W-1:0] ring_tail_reg[0:RINGS-1];
  reg [RINGS-1:0] ring_valid_reg;
  reg [RINGS-1:0] ring_pending_reg;
  wire [CSLOT_W-1:0] ring_next_rd;
  wire [RINGS-1:0] ring_ready = ring_valid_reg & ~ring_pending_reg & {{NCLASS{1'b1}}, class_room};
  wire [3:0] push_ring = {push_front, push_class};
  wire push_now = push_valid;
  wire [3:0] pop_ring = {ring_ready[{1'b1, ring_pop_class}], ring_pop_class};
  wire pop_single = ring_head_reg[pop_ring] == ring_tail_reg[pop_ring];
  wire pop_empties = ring_pop && pop_single;
  integer c;

  dn_ram_1r1w #(
      .DEPTH(CSLOTS),
      .WIDTH(CSLOT_W)
  ) u_ring_ram (
      .clk    (clk),
      .wr_en  (push_now && ring_valid_reg[push_ring] && !(pop_empties && (pop_ring == push_ring))),
      .wr_addr(ring_tail_reg[push_ring][SLOT_AW-1:0]),
      .wr_data(push_cslot),
      .rd_en  (ring_pop && !pop_single),
      .rd_addr(ring_head_reg[pop_ring][SLOT_AW-1:0]),
      .rd_data(ring_next_rd)
  );

  always @(posedge clk) begin
    if (rst) begin
      ring_valid_reg   <= {RINGS{1'b0}};
      ring_pending_reg <= {RINGS{1'b0}};
      for (c = 0; c < RINGS; c = c + 1) begin
        ring_head_reg[c] <= {CSLOT_W{1'b0}};
        ring_tail_reg[c] <= {CSLOT_W{1'b0}};
      end
    end else begin
      for (c = 0; c < RINGS; c = c + 1) begin
        if (ring_pending_reg[c]) begin
          ring_pending_reg[c] <= 1'b0;
          ring_head_reg[c]    <= ring_next_rd;
        end
      end
      if (ring_pop) begin
        if (pop_single) begin
          ring_valid_reg[pop_ring] <= 1'b0;
        end else begin
          ring_pending_reg[pop_ring] <= 1'b1;
        end
      end
      if (push_now) begin
        ring_tail_reg[push_ring] <= push_cslot;
        if (!ring_valid_reg[push_ring] || (pop_empties && (pop_ring == push_ring))) begin
          ring_valid_reg[push_ring] <= 1'b1;
          ring_head_reg[push_ring]  <= push_cslot;
        end
      end
    end
  end

  genvar g;

  generate
    for (g = 0; g < NCLASS; g = g + 1) begin : g_ring
      assign ring_valid[g] = ring_ready[NCLASS+g] || ring_ready[g];
      assign ring_wake[g]  = ring_ready[NCLASS+g];
      assign ring_head[g*CSLOT_W+:CSLOT_W] = ring_ready[NCLASS+g] ? ring_head_reg[NCLASS+g] : ring_head_reg[g];
    end
  endgenerate

endmodule
