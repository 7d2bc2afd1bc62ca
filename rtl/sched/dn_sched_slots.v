// ----------------------------------------------------------------------------
// dn_sched_slots.v
// WQE slot uses, retirement and free slot search
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_sched_slots (
    input wire clk,
    input wire rst,

    // new WQEs
    input wire                   arrive_valid,
    input wire [`DN_WSLOT_W-1:0] arrive_wslot,
    input wire [           13:0] arrive_qpn,

    // uses taken and given back by staging
    input wire                   use_valid,
    input wire [`DN_WSLOT_W-1:0] use_wslot,
    input wire                   use_inc,
    input wire                   use_dec,

    // WQEs retired by reliability
    input wire                   retire_valid,
    input wire [`DN_WSLOT_W-1:0] retire_wslot,

    // stale WQEs, freed as they arrive
    input wire                   stale_valid,

    // park and unpark notices for the prefetcher
    input wire                   notice_valid,
    input wire                   notice_unpark,
    input wire [`DN_CSLOT_W-1:0] notice_cslot,
    input wire [           15:0] notice_index,
    input wire [           13:0] notice_qpn,
    output wire                  notice_space,

    // packet uses of a slot ended
    input wire                   use_dec_valid,
    input wire [`DN_WSLOT_W-1:0] use_dec_wslot,

    // freed slots
    output wire                   m_wfree_valid,
    input  wire                   m_wfree_ready,
    output wire [`DN_WFREE_W-1:0] m_wfree_data
);

  localparam WSLOTS = `DN_WSLOTS;
  localparam WSLOT_W = `DN_WSLOT_W;
  localparam USE_W = 6;

  // ==========================================================================
  // Uses and retirement
  // ==========================================================================
  reg [USE_W-1:0] use_count_reg[0:WSLOTS-1];
  reg [WSLOTS-1:0] retired_reg;
  reg [WSLOTS-1:0] free_pending_reg;
  reg               free_valid_reg;
  reg [WSLOT_W-1:0] free_slot_reg;
  integer w;

  always @(posedge clk) begin
    if (rst) begin
      for (w = 0; w < WSLOTS; w = w + 1) begin
        use_count_reg[w] <= {USE_W{1'b0}};
      end
      retired_reg      <= {WSLOTS{1'b0}};
      free_pending_reg <= {WSLOTS{1'b0}};
    end else begin
      for (w = 0; w < WSLOTS; w = w + 1) begin
        use_count_reg[w] <= use_count_reg[w] +
                            {{(USE_W - 1) {1'b0}}, (use_valid && use_inc && (use_wslot == w[WSLOT_W-1:0]))} -
                            {{(USE_W - 1) {1'b0}}, (use_valid && use_dec && (use_wslot == w[WSLOT_W-1:0]))} -
                            {{(USE_W - 1) {1'b0}}, (use_dec_valid && (use_dec_wslot == w[WSLOT_W-1:0]))};
      end
      if (arrive_valid) begin
        retired_reg[arrive_wslot] <= 1'b0;
      end
      if (retire_valid) begin
        retired_reg[retire_wslot] <= 1'b1;
      end
      if (stale_valid) begin
        retired_reg[arrive_wslot] <= 1'b1;
      end
      if (free_valid_reg) begin
        free_pending_reg[free_slot_reg] <= 1'b0;
      end
      for (w = 0; w < WSLOTS; w = w + 1) begin
        if ((retired_reg[w] || (retire_valid && (retire_wslot == w[WSLOT_W-1:0])) ||
             (stale_valid && (arrive_wslot == w[WSLOT_W-1:0]))) &&
            !free_pending_reg[w] && (use_count_reg[w] == {USE_W{1'b0}}) &&
            !(free_valid_reg && (free_slot_reg == w[WSLOT_W-1:0]))) begin
          free_pending_reg[w] <= 1'b1;
          retired_reg[w]      <= 1'b0;
        end
      end
    end
  end

  // The search is registered to keep it off the free path. It skips the
  // slot offered now and the slot being freed, so the slot it offers in the
  // next cycle is still waiting. A slot offered and not taken is found again
  // a cycle later.
  integer f;
  reg               search_valid;
  reg [WSLOT_W-1:0] search_slot;
  reg               pick_valid_reg;
  reg [WSLOT_W-1:0] pick_reg;
  wire              free_take;

  always @(*) begin
    search_valid = 1'b0;
    search_slot  = {WSLOT_W{1'b0}};
    for (f = WSLOTS - 1; f >= 0; f = f - 1) begin
      if (free_pending_reg[f] && !(free_valid_reg && (free_slot_reg == f[WSLOT_W-1:0])) &&
          !(pick_valid_reg && (pick_reg == f[WSLOT_W-1:0]))) begin
        search_valid = 1'b1;
        search_slot  = f[WSLOT_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      pick_valid_reg <= 1'b0;
      pick_reg       <= {WSLOT_W{1'b0}};
      free_valid_reg <= 1'b0;
      free_slot_reg  <= {WSLOT_W{1'b0}};
    end else begin
      pick_valid_reg <= search_valid;
      pick_reg       <= search_slot;
      free_valid_reg <= free_take;
      if (free_take) begin
        free_slot_reg <= pick_reg;
      end
    end
  end

  // ==========================================================================
  // Owner QPs
  // ==========================================================================
  // The QP of each slot is kept apart from the WQE records, so a free needs
  // no turn on the operation port. A slot is freed only after its WQE has
  // retired, so its arrival write is never in the cycle of its free read.
  wire [13:0] free_qpn;

  dn_ram_1r1w #(
      .DEPTH(WSLOTS),
      .WIDTH(14)
  ) u_qpn_ram (
      .clk    (clk),
      .wr_en  (arrive_valid),
      .wr_addr(arrive_wslot),
      .wr_data(arrive_qpn),
      .rd_en  (free_take),
      .rd_addr(pick_reg),
      .rd_data(free_qpn)
  );

  // notices
  // A notice waits here for a cycle in which no free enters the queue and
  // the queue has room, and no free is started while it waits.
  wire [2:0] wfree_count;
  reg                   notice_valid_reg;
  reg [`DN_WFREE_W-1:0] notice_reg;
  wire                  notice_push = notice_valid_reg && !free_valid_reg && (wfree_count < 3'd3);

  always @(posedge clk) begin
    if (rst) begin
      notice_valid_reg <= 1'b0;
    end else if (notice_valid) begin
      notice_valid_reg <= 1'b1;
    end else if (notice_push) begin
      notice_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (notice_valid) begin
      notice_reg                  <= {`DN_WFREE_W{1'b0}};
      notice_reg[`DN_WFREE_QPN]   <= notice_qpn;
      notice_reg[`DN_WFREE_KIND]  <= notice_unpark ? `DN_WFREEK_UNPARK : `DN_WFREEK_PARK;
      notice_reg[`DN_WFREE_CSLOT] <= notice_cslot;
      notice_reg[`DN_WFREE_INDEX] <= notice_index;
    end
  end

  assign notice_space = !notice_valid_reg && !notice_valid;

  reg  [`DN_WFREE_W-1:0] free_entry;

  always @(*) begin
    free_entry                  = {`DN_WFREE_W{1'b0}};
    free_entry[`DN_WFREE_WSLOT] = free_slot_reg;
    free_entry[`DN_WFREE_QPN]   = free_qpn;
  end

  // freed slots wait here for the prefetcher

  dn_fifo #(
      .WIDTH(`DN_WFREE_W),
      .DEPTH(4)
  ) u_wfree_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(free_valid_reg || notice_push),
      // slang lint_off empty-output-connection
      /* verilator lint_off PINCONNECTEMPTY */
      .s_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      // slang lint_on empty-output-connection
      .s_data (free_valid_reg ? free_entry : notice_reg),
      .m_valid(m_wfree_valid),
      .m_ready(m_wfree_ready),
      .m_data (m_wfree_data),
      .count  (wfree_count)
  );

  assign free_take = pick_valid_reg && (wfree_count < 3'd2) && !free_valid_reg &&
                     !notice_valid_reg;

endmodule
