// ----------------------------------------------------------------------------
// dn_resp_atomic.v
// Atomics in flight by 8-byte address
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_resp_atomic #(
    parameter LANES  = 16,
    parameter LANE_W = 4
) (
    input wire clk,
    input wire rst,

    // requests taken by the park list, in commit order
    input wire commit_valid,
    input wire commit_atomic,

    // a parked packet handed to a lane
    input wire                  handover_valid,
    input wire [    LANE_W-1:0] handover_lane,
    // the low bits of the commit number index the ticket table
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`DN_RSEQ_W-1:0] handover_seq,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                  handover_atomic,

    // a lane's atomic: waiting for its key check, then claimed with its
    // address and freed after its write
    input  wire [                LANES-1:0] pending,
    input  wire [     LANES*`DN_RSEQ_W-1:0] seq,
    input  wire [                LANES-1:0] claim,
    input  wire [LANES*(`DN_HADDR_W-3)-1:0] address,
    input  wire [                LANES-1:0] free,
    output wire [                LANES-1:0] turn,

    // commit number of the oldest atomic still parked
    output wire                  oldest_valid,
    output wire [`DN_RSEQ_W-1:0] oldest_seq,

    // the park list may take no request while this is set
    output reg window_full
);

  localparam ADDR_W = `DN_HADDR_W - 3;
  localparam TICKET_W = 8;
  localparam TICKETS = 1 << TICKET_W;
  localparam SEQ_SLOT_W = 10;
  localparam WINDOW = (1 << SEQ_SLOT_W) - 16;
  localparam TICKET_WINDOW = (1 << (TICKET_W - 1)) - 16;

  // ==========================================================================
  // Entries
  // ==========================================================================
  reg     [ LANES-1:0] valid_reg;
  reg     [ LANES-1:0] started_reg;
  reg     [ADDR_W-1:0] address_reg [0:LANES-1];
  integer              lane;

  // an entry has started once it was given its turn, and keeps it until freed
  always @(posedge clk) begin
    if (rst) begin
      valid_reg   <= {LANES{1'b0}};
      started_reg <= {LANES{1'b0}};
    end else begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if (claim[lane]) begin
          valid_reg[lane]   <= 1'b1;
          started_reg[lane] <= 1'b0;
        end else if (free[lane]) begin
          valid_reg[lane]   <= 1'b0;
          started_reg[lane] <= 1'b0;
        end else if (turn[lane]) begin
          started_reg[lane] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (claim[lane]) begin
        address_reg[lane] <= address[lane*ADDR_W+:ADDR_W];
      end
    end
  end

  // ==========================================================================
  // Tickets in commit order
  // ==========================================================================
  // Every new atomic takes the next ticket as the park list takes it. The
  // park list numbers every request in the same order, so a count of the
  // requests taken gives each atomic's commit number, and a table indexed by
  // the low bits of that number gives the ticket back when a lane takes the
  // atomic. The table would alias once 1,024 requests have been committed
  // since the oldest atomic still parked, and the age of a ticket is read
  // from its sign, so the park list stops taking requests a little before
  // either bound.
  reg  [`DN_RSEQ_W-1:0] commit_seq_reg;
  reg  [  TICKET_W-1:0] tail_reg;
  reg  [  TICKET_W-1:0] head_reg;
  wire [  TICKET_W-1:0] handover_ticket;
  wire [`DN_RSEQ_W-1:0] head_seq;
  wire                  commit_take = commit_valid & commit_atomic;
  wire                  head_pass;
  wire [  TICKET_W-1:0] head_next = head_reg + {{(TICKET_W - 1) {1'b0}}, head_pass};

  always @(posedge clk) begin
    if (rst) begin
      commit_seq_reg <= {`DN_RSEQ_W{1'b0}};
      tail_reg       <= {TICKET_W{1'b0}};
    end else begin
      if (commit_valid) begin
        commit_seq_reg <= commit_seq_reg + 1'b1;
      end
      if (commit_take) begin
        tail_reg <= tail_reg + 1'b1;
      end
    end
  end

  dn_ram_1r1w #(
      .DEPTH(1 << SEQ_SLOT_W),
      .WIDTH(TICKET_W)
  ) u_ticket_ram (
      .clk    (clk),
      .wr_en  (commit_take),
      .wr_addr(commit_seq_reg[SEQ_SLOT_W-1:0]),
      .wr_data(tail_reg),
      .rd_en  (handover_valid),
      .rd_addr(handover_seq[SEQ_SLOT_W-1:0]),
      .rd_data(handover_ticket)
  );

  // commit number of the head ticket, read ahead of the head's move
  dn_ram_1r1w #(
      .DEPTH(TICKETS),
      .WIDTH(`DN_RSEQ_W)
  ) u_seq_ram (
      .clk    (clk),
      .wr_en  (commit_take),
      .wr_addr(tail_reg),
      .wr_data(commit_seq_reg),
      .rd_en  (1'b1),
      .rd_addr(head_next),
      .rd_data(head_seq)
  );

  // ticket read, then lane ticket and taken mark
  reg              bind_valid_reg;
  reg [LANE_W-1:0] bind_lane_reg;

  always @(posedge clk) begin
    if (rst) begin
      bind_valid_reg <= 1'b0;
    end else begin
      bind_valid_reg <= handover_valid & handover_atomic;
    end
  end

  always @(posedge clk) begin
    if (handover_valid) begin
      bind_lane_reg <= handover_lane;
    end
  end

  reg [TICKET_W-1:0] lane_ticket_reg[0:LANES-1];
  reg [ TICKETS-1:0] taken_reg;

  always @(posedge clk) begin
    if (bind_valid_reg) begin
      lane_ticket_reg[bind_lane_reg] <= handover_ticket;
    end
  end

  // The head is the oldest ticket whose atomic no lane has taken yet. It
  // moves one ticket a cycle, past every atomic a lane has taken.
  wire head_live = head_reg != tail_reg;
  assign head_pass = head_live & taken_reg[head_reg];

  // A commit of the ticket the head moves to in the same cycle is passed
  // around the table, whose read sees the old entry.
  reg                  head_bypass_reg;
  reg [`DN_RSEQ_W-1:0] bypass_seq_reg;

  always @(posedge clk) begin
    if (rst) begin
      head_bypass_reg <= 1'b0;
    end else begin
      head_bypass_reg <= commit_take & (tail_reg == head_next);
    end
  end

  always @(posedge clk) begin
    if (commit_take) begin
      bypass_seq_reg <= commit_seq_reg;
    end
  end

  wire [`DN_RSEQ_W-1:0] head_commit = head_bypass_reg ? bypass_seq_reg : head_seq;
  wire [`DN_RSEQ_W-1:0] window = commit_seq_reg - head_commit;
  wire [  TICKET_W-1:0] tickets_out = tail_reg - head_reg;

  assign oldest_valid = head_live;
  assign oldest_seq   = head_commit;

  always @(posedge clk) begin
    if (rst) begin
      window_full <= 1'b0;
    end else begin
      window_full <= head_live & ((window >= WINDOW) | (tickets_out >= TICKET_WINDOW));
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      head_reg  <= {TICKET_W{1'b0}};
      taken_reg <= {TICKETS{1'b0}};
    end else begin
      if (head_pass) begin
        head_reg            <= head_reg + 1'b1;
        taken_reg[head_reg] <= 1'b0;
      end
      if (bind_valid_reg) begin
        taken_reg[handover_ticket] <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Older atomics still parked
  // ==========================================================================
  // A lane's atomic waits while an older one is still in the park list. The
  // intake keeps one lane for requests no later than the oldest parked
  // atomic, so the requests that atomic waits behind always find a lane.
  wire [LANES-1:0] behind_parked;

  genvar index;
  genvar other;
  generate
    for (index = 0; index < LANES; index = index + 1) begin : g_parked
      wire [TICKET_W-1:0] ahead = lane_ticket_reg[index] - head_reg;
      assign behind_parked[index] = head_live & (ahead != {TICKET_W{1'b0}}) & ~ahead[TICKET_W-1];
    end
  endgenerate

  // ==========================================================================
  // Turn in commit order
  // ==========================================================================
  // An atomic waits for every older atomic of another lane that still has
  // its key check outstanding, whose address is not known yet, for every
  // older atomic still parked behind other packets of its QP, and for every
  // older or started one on the same 8 bytes until it is freed after its
  // write response. So atomics to one address run one at a time, in commit
  // order, whatever the order in which their key checks finish.
  generate
    for (index = 0; index < LANES; index = index + 1) begin : g_turn
      wire [LANES-1:0] blocker;
      for (other = 0; other < LANES; other = other + 1) begin : g_other
        if (other == index) begin : g_self
          assign blocker[other] = 1'b0;
        end else begin : g_pair
          // only the sign of the commit number difference is used
          /* verilator lint_off UNUSEDSIGNAL */
          wire [`DN_RSEQ_W-1:0] age = seq[other*`DN_RSEQ_W+:`DN_RSEQ_W] -
                                      seq[index*`DN_RSEQ_W+:`DN_RSEQ_W];
          /* verilator lint_on UNUSEDSIGNAL */
          wire older = age[`DN_RSEQ_W-1];
          wire same = valid_reg[other] & (address_reg[other] == address_reg[index]);
          assign blocker[other] = (older & (pending[other] | same)) | (same & started_reg[other]);
        end
      end
      assign turn[index] = valid_reg[index] &
                           (started_reg[index] |
                            ((blocker == {LANES{1'b0}}) & ~behind_parked[index]));
    end
  endgenerate

endmodule
