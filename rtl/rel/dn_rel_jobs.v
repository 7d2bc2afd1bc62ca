// ----------------------------------------------------------------------------
// dn_rel_jobs.v
// Placement jobs parked per QP over its pool share
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_rel_jobs #(
    parameter WIDTH = 64
) (
    input wire clk,
    input wire rst,

    // jobs from the event stage, and whether the job's QP crowds the pool
    input  wire                   s_job_valid,
    output wire                   s_job_ready,
    input  wire [`DN_CSLOT_W-1:0] s_job_cslot,
    input  wire [      WIDTH-1:0] s_job_data,
    input  wire                   crowded,

    // pool share of the parked QP asked about for the next pop
    output wire [`DN_CSLOT_W-1:0] pick_cslot,
    input  wire                   pick_crowded,

    // jobs to the walker, in arrival order per QP
    output wire             m_job_valid,
    input  wire             m_job_ready,
    output wire [WIDTH-1:0] m_job_data
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam CW = `DN_CSLOT_W;
  localparam SLOTS = 8;
  localparam SLOT_W = 3;
  localparam ENTRIES = `DN_RX_CELLS;
  localparam COUNT_W = 9;
  localparam BYPASS_DEPTH = 4;
  localparam OUT_DEPTH = 8;

  // ==========================================================================
  // Table of parked QPs
  // ==========================================================================
  // A QP gets a slot when its job finds it over its share, and keeps it
  // until the last of its parked jobs has left for the walker. Every later
  // job of a QP with a slot is parked behind the others, so none overtakes.
  reg  [    SLOTS-1:0] slot_valid_reg;
  reg  [       CW-1:0] slot_cslot_reg [0:SLOTS-1];
  reg  [  COUNT_W-1:0] slot_parked_reg[0:SLOTS-1];
  reg  [  COUNT_W-1:0] slot_held_reg  [0:SLOTS-1];

  reg  [    SLOTS-1:0] hit;
  reg  [   SLOT_W-1:0] hit_slot;
  reg  [   SLOT_W-1:0] free_slot;
  reg                  free_found;
  integer              slot;

  always @* begin
    hit_slot   = {SLOT_W{1'b0}};
    free_slot  = {SLOT_W{1'b0}};
    free_found = 1'b0;
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      hit[slot] = slot_valid_reg[slot] & (slot_cslot_reg[slot] == s_job_cslot);
      if (hit[slot]) begin
        hit_slot = slot[SLOT_W-1:0];
      end
    end
    for (slot = SLOTS - 1; slot >= 0; slot = slot - 1) begin
      if (!slot_valid_reg[slot]) begin
        free_slot  = slot[SLOT_W-1:0];
        free_found = 1'b1;
      end
    end
  end

  // A crowded QP that finds every slot taken goes to the walker as if it
  // were under its share.
  wire              hit_any = (hit != {SLOTS{1'b0}});
  wire              to_park = hit_any | (crowded & free_found);
  wire [SLOT_W-1:0] park_slot = hit_any ? hit_slot : free_slot;

  wire              park_ready;
  wire              bypass_room;

  assign s_job_ready = to_park ? park_ready : bypass_room;

  wire job_take = s_job_valid & s_job_ready;
  wire park_push = job_take & to_park;
  wire bypass_push = job_take & ~to_park;

  // ==========================================================================
  // Park lists, one per slot
  // ==========================================================================
  // Every parked job holds the RX cells of its response, so the lists never
  // hold more jobs than there are cells.
  wire              park_init;
  wire              pop_valid;
  wire [SLOT_W-1:0] pop_slot;
  wire              park_rsp_valid;
  wire [ WIDTH-1:0] park_rsp_data;
  // a popped list is never empty, the bound checker asserts it
  /* verilator lint_off UNUSEDSIGNAL */
  wire              park_rsp_empty;
  wire [       8:0] park_free;
  wire [ENTRIES-1:0] park_heads;
  /* verilator lint_on UNUSEDSIGNAL */

  dn_park #(
      .KEYS   (SLOTS),
      .ENTRIES(ENTRIES),
      .WIDTH  (WIDTH)
  ) u_lists (
      .clk           (clk),
      .rst           (rst),
      .init_done     (park_init),
      .s_valid       (park_push),
      .s_ready       (park_ready),
      .s_key         (park_slot),
      .s_data        (s_job_data),
      /* verilator lint_off PINCONNECTEMPTY */
      .s_entry       (),
      /* verilator lint_on PINCONNECTEMPTY */
      .head_valid    (pop_valid),
      .head_key      (pop_slot),
      .head_rsp_valid(park_rsp_valid),
      .head_rsp_empty(park_rsp_empty),
      .head_rsp_data (park_rsp_data),
      /* verilator lint_off PINCONNECTEMPTY */
      .head_rsp_entry(),
      /* verilator lint_on PINCONNECTEMPTY */
      .pop_valid     (pop_valid),
      .pop_key       (pop_slot),
      .free_count    (park_free),
      .head_flags    (park_heads)
  );

  // ==========================================================================
  // Pops
  // ==========================================================================
  // One slot with parked jobs is asked about each cycle, round robin, and
  // the pool answers for it in the next cycle. A slot under its share then
  // pops one job, which lands two cycles later.
  reg  [SLOTS-1:0] parked_any;
  wire             ask_valid;
  wire [SLOT_W-1:0] ask_slot;
  reg              asked_reg;
  reg  [SLOT_W-1:0] asked_slot_reg;
  reg              pop_1_reg;
  reg  [SLOT_W-1:0] pop_1_slot_reg;
  reg  [SLOT_W-1:0] pop_2_slot_reg;
  wire [        3:0] out_count;
  wire             out_room = ({1'b0, out_count} + {4'd0, pop_1_reg} + {4'd0, park_rsp_valid}) <
                              OUT_DEPTH;

  always @* begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      parked_any[slot] = (slot_parked_reg[slot] != {COUNT_W{1'b0}});
    end
  end

  dn_rr_arb #(
      .N(SLOTS)
  ) u_ask (
      .clk        (clk),
      .rst        (rst),
      .request    (parked_any),
      .advance    (1'b1),
      /* verilator lint_off PINCONNECTEMPTY */
      .grant      (),
      /* verilator lint_on PINCONNECTEMPTY */
      .grant_index(ask_slot),
      .grant_valid(ask_valid)
  );

  assign pick_cslot = slot_cslot_reg[ask_slot];
  assign pop_valid  = asked_reg & ~pick_crowded & parked_any[asked_slot_reg] & out_room &
                      park_init & ~rst;
  assign pop_slot   = asked_slot_reg;

  always @(posedge clk) begin
    if (rst) begin
      asked_reg <= 1'b0;
      pop_1_reg <= 1'b0;
    end else begin
      asked_reg <= ask_valid;
      pop_1_reg <= pop_valid;
    end
    asked_slot_reg <= ask_slot;
    pop_1_slot_reg <= pop_slot;
    pop_2_slot_reg <= pop_1_slot_reg;
  end

  // ==========================================================================
  // Slot counts
  // ==========================================================================
  wire             out_valid;
  wire             out_take;
  wire [SLOT_W-1:0] out_slot;

  always @(posedge clk) begin
    if (rst) begin
      slot_valid_reg <= {SLOTS{1'b0}};
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        slot_parked_reg[slot] <= {COUNT_W{1'b0}};
        slot_held_reg[slot]   <= {COUNT_W{1'b0}};
      end
    end else begin
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        slot_parked_reg[slot] <= slot_parked_reg[slot] +
            {{(COUNT_W - 1) {1'b0}}, park_push && (park_slot == slot[SLOT_W-1:0])} -
            {{(COUNT_W - 1) {1'b0}}, pop_valid && (pop_slot == slot[SLOT_W-1:0])};
        slot_held_reg[slot] <= slot_held_reg[slot] +
            {{(COUNT_W - 1) {1'b0}}, park_push && (park_slot == slot[SLOT_W-1:0])} -
            {{(COUNT_W - 1) {1'b0}}, out_take && (out_slot == slot[SLOT_W-1:0])};
        if (park_push && park_slot == slot[SLOT_W-1:0]) begin
          slot_valid_reg[slot] <= 1'b1;
        end else if (out_take && out_slot == slot[SLOT_W-1:0] &&
                     slot_held_reg[slot] == {{(COUNT_W - 1) {1'b0}}, 1'b1}) begin
          slot_valid_reg[slot] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (park_push && !hit_any) begin
      slot_cslot_reg[park_slot] <= s_job_cslot;
    end
  end

  // ==========================================================================
  // Parked jobs out, and jobs that pass
  // ==========================================================================
  // A job that passed is older than every parked job of its QP, so it goes
  // first. A QP's later jobs pass only once its last parked job has left.
  wire [WIDTH-1:0] out_data;

  dn_fifo #(
      .WIDTH(SLOT_W + WIDTH),
      .DEPTH(OUT_DEPTH)
  ) u_out_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(park_rsp_valid),
      /* verilator lint_off PINCONNECTEMPTY */
      .s_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      .s_data ({pop_2_slot_reg, park_rsp_data}),
      .m_valid(out_valid),
      .m_ready(out_take),
      .m_data ({out_slot, out_data}),
      .count  (out_count)
  );

  wire             bypass_valid;
  wire             bypass_take;
  wire [WIDTH-1:0] bypass_data;

  dn_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(BYPASS_DEPTH)
  ) u_bypass_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(bypass_push),
      .s_ready(bypass_room),
      .s_data (s_job_data),
      .m_valid(bypass_valid),
      .m_ready(bypass_take),
      .m_data (bypass_data),
      /* verilator lint_off PINCONNECTEMPTY */
      .count  ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign bypass_take = bypass_valid & m_job_ready;
  assign out_take    = out_valid & ~bypass_valid & m_job_ready;
  assign m_job_valid = out_valid | bypass_valid;
  assign m_job_data  = bypass_valid ? bypass_data : out_data;

endmodule
