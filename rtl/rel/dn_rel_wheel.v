// ----------------------------------------------------------------------------
// dn_rel_wheel.v
// Timer wheel with one link per slot
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_rel_wheel #(
    parameter SLOTS   = `DN_CSLOTS,
    parameter BUCKETS = 256,
    parameter DELAY_W = 24
) (
    input wire clk,
    input wire rst,

    // one bucket comes round every tick
    input wire tick,

    // insert a delay in ticks from now, ignored when the slot is already in
    // the wheel
    input wire                    insert_valid,
    input wire [clog2(SLOTS)-1:0] insert_slot,
    input wire [     DELAY_W-1:0] insert_delay,

    // slots whose bucket came round
    output wire                    m_fire_valid,
    input  wire                    m_fire_ready,
    output wire [clog2(SLOTS)-1:0] m_fire_slot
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

  localparam SW = clog2(SLOTS);
  localparam BW = clog2(BUCKETS);

  localparam [1:0] WALK_IDLE = 2'd0;
  localparam [1:0] WALK_READ = 2'd1;
  localparam [1:0] WALK_EMIT = 2'd2;

  // ==========================================================================
  // Bucket heads and membership
  // ==========================================================================
  reg [BUCKETS-1:0] head_valid_reg;
  reg [SW-1:0] head_reg[0:BUCKETS-1];
  reg [SLOTS-1:0] member_reg;
  reg [BW-1:0] now_reg;
  reg [BW-1:0] serve_reg;
  reg [BW:0] due_reg;
  reg [1:0] walk_state_reg;
  reg [SW-1:0] current_reg;

  // An insert is registered first and takes its bucket from the wheel time
  // of that cycle, which keeps the caller's rulings off the head array. A
  // delay past one turn takes the last bucket and is checked again when it
  // comes round.
  reg               insert_valid_reg;
  reg [     SW-1:0] insert_slot_reg;
  reg [DELAY_W-1:0] insert_delay_reg;

  always @(posedge clk) begin
    if (rst) begin
      insert_valid_reg <= 1'b0;
    end else begin
      insert_valid_reg <= insert_valid;
    end
    insert_slot_reg  <= insert_slot;
    insert_delay_reg <= insert_delay;
  end

  localparam [DELAY_W-1:0] TURN = BUCKETS;

  wire [BW-1:0] insert_ahead = (insert_delay_reg == {DELAY_W{1'b0}}) ? {BW{1'b0}} :
                               (insert_delay_reg > TURN) ? {BW{1'b1}} :
                               insert_delay_reg[BW-1:0] - {{(BW - 1) {1'b0}}, 1'b1};
  wire [BW-1:0] insert_bucket = now_reg + insert_ahead;

  wire walk_idle = (walk_state_reg == WALK_IDLE);
  wire detach = walk_idle & (due_reg != {(BW + 1) {1'b0}});
  wire [(1 << SW)-1:0] member_padded = {{((1 << SW) - SLOTS) {1'b0}}, member_reg};
  wire insert = insert_valid_reg & ~member_padded[insert_slot_reg];
  wire fire = m_fire_valid & m_fire_ready;

  // A bucket is taken whole when it comes round, so slots put back into it
  // while it is walked wait a full turn.
  wire insert_same = detach & (insert_bucket == serve_reg);

  wire [SW:0] link_rdata;
  wire [SW:0] link_wdata = {head_valid_reg[insert_bucket] & ~insert_same, head_reg[insert_bucket]};

  dn_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH(SW + 1)
  ) u_link_ram (
      .clk    (clk),
      .wr_en  (insert & ~rst),
      .wr_addr(insert_slot_reg),
      .wr_data(link_wdata),
      .rd_en  ((walk_state_reg == WALK_READ) & ~rst),
      .rd_addr(current_reg),
      .rd_data(link_rdata)
  );

  always @(posedge clk) begin
    if (rst) begin
      head_valid_reg <= {BUCKETS{1'b0}};
      member_reg     <= {SLOTS{1'b0}};
    end else begin
      if (detach) begin
        head_valid_reg[serve_reg] <= 1'b0;
      end
      if (insert) begin
        head_valid_reg[insert_bucket] <= 1'b1;
        member_reg[insert_slot_reg]   <= 1'b1;
      end
      if (fire) begin
        member_reg[current_reg] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (insert) begin
      head_reg[insert_bucket] <= insert_slot_reg;
    end
  end

  // ==========================================================================
  // Time and walk
  // ==========================================================================
  reg          next_valid_reg;
  reg [SW-1:0] next_reg;

  always @(posedge clk) begin
    if (rst) begin
      now_reg        <= {BW{1'b0}};
      serve_reg      <= {BW{1'b0}};
      due_reg        <= {(BW + 1) {1'b0}};
      walk_state_reg <= WALK_IDLE;
    end else begin
      if (tick) begin
        now_reg <= now_reg + {{(BW - 1) {1'b0}}, 1'b1};
      end
      due_reg <= due_reg + {{BW{1'b0}}, tick} - {{BW{1'b0}}, detach};
      if (detach) begin
        serve_reg <= serve_reg + {{(BW - 1) {1'b0}}, 1'b1};
      end
      case (walk_state_reg)
        WALK_IDLE: begin
          if (detach && head_valid_reg[serve_reg]) begin
            walk_state_reg <= WALK_READ;
          end
        end
        WALK_READ: begin
          walk_state_reg <= WALK_EMIT;
        end
        default: begin
          if (fire) begin
            walk_state_reg <= next_valid_reg ? WALK_READ : WALK_IDLE;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (detach) begin
      current_reg <= head_reg[serve_reg];
    end else if (fire) begin
      current_reg <= next_reg;
    end
  end

  // The link read lands in the first emit cycle, which is held back so the
  // successor is known before the slot leaves.
  reg read_landed_reg;

  always @(posedge clk) begin
    if (rst) begin
      read_landed_reg <= 1'b0;
    end else begin
      read_landed_reg <= (walk_state_reg == WALK_READ);
    end
  end

  always @(posedge clk) begin
    if (read_landed_reg) begin
      next_valid_reg <= link_rdata[SW];
      next_reg       <= link_rdata[SW-1:0];
    end
  end

  assign m_fire_valid = (walk_state_reg == WALK_EMIT) & ~read_landed_reg;
  assign m_fire_slot  = current_reg;

endmodule
