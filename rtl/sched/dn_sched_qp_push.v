// ----------------------------------------------------------------------------
// dn_sched_qp_push.v
// Queue of ring pushes from the state lanes
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_sched_qp_push (
    input wire clk,
    input wire rst,

    // pushes of the three lanes, in the order they are kept
    input wire                   a_valid,
    input wire                   a_front,
    input wire [            2:0] a_class,
    input wire [`DN_CSLOT_W-1:0] a_cslot,
    input wire                   b_valid,
    input wire                   b_front,
    input wire [            2:0] b_class,
    input wire [`DN_CSLOT_W-1:0] b_cslot,
    input wire                   c_valid,
    input wire                   c_front,
    input wire [            2:0] c_class,
    input wire [`DN_CSLOT_W-1:0] c_cslot,

    // the lanes may take new operations
    output wire room,

    // one push a cycle to the rings
    output wire                   m_valid,
    output wire                   m_front,
    output wire [            2:0] m_class,
    output wire [`DN_CSLOT_W-1:0] m_cslot
);

  localparam CSLOT_W = `DN_CSLOT_W;
  localparam ENTRY_W = 1 + 3 + CSLOT_W;
  localparam DEPTH = 8;
  localparam AW = 3;
  // Two cycles of operations can push six QPs.
  localparam ROOM_LEFT = DEPTH - 6;

  reg  [ENTRY_W-1:0] queue_reg[0:DEPTH-1];
  reg  [     AW-1:0] rd_reg;
  reg  [     AW-1:0] wr_reg;
  reg  [       AW:0] count_reg;

  wire [ENTRY_W-1:0] a_entry = {a_front, a_class, a_cslot};
  wire [ENTRY_W-1:0] b_entry = {b_front, b_class, b_cslot};
  wire [ENTRY_W-1:0] c_entry = {c_front, c_class, c_cslot};
  wire [     AW-1:0] b_at = wr_reg + {{(AW - 1) {1'b0}}, a_valid};
  wire [     AW-1:0] c_at = b_at + {{(AW - 1) {1'b0}}, b_valid};
  wire [       AW:0] count_in = {{AW{1'b0}}, a_valid} + {{AW{1'b0}}, b_valid} + {{AW{1'b0}}, c_valid};

  // An empty queue hands its first push straight to the rings.
  wire               held = count_reg != {(AW + 1) {1'b0}};
  wire [ENTRY_W-1:0] head = held ? queue_reg[rd_reg] : a_valid ? a_entry : b_valid ? b_entry : c_entry;

  assign m_valid = held || a_valid || b_valid || c_valid;
  assign {m_front, m_class, m_cslot} = head;
  assign room = count_reg <= ROOM_LEFT[AW:0];

  always @(posedge clk) begin
    if (rst) begin
      rd_reg    <= {AW{1'b0}};
      wr_reg    <= {AW{1'b0}};
      count_reg <= {(AW + 1) {1'b0}};
    end else begin
      wr_reg    <= wr_reg + count_in[AW-1:0];
      count_reg <= count_reg + count_in - {{AW{1'b0}}, m_valid};
      if (m_valid) begin
        rd_reg <= rd_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (a_valid) begin
      queue_reg[wr_reg] <= a_entry;
    end
    if (b_valid) begin
      queue_reg[b_at] <= b_entry;
    end
    if (c_valid) begin
      queue_reg[c_at] <= c_entry;
    end
  end

endmodule
