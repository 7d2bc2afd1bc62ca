// ----------------------------------------------------------------------------
// dn_sched_slots.v
// WQE slot uses, retirement and free slot search
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_sched_slots (
    input wire clk,
    input wire rst,

    // the operation in the state pipeline
    input wire                   op_valid,
    input wire [`DN_WSLOT_W-1:0] op_wslot,
    input wire                   op_arrive,
    input wire                   op_use_inc,
    input wire                   op_use_dec,
    input wire                   op_retire,
    input wire                   op_free,
    input wire [           13:0] op_qpn,

    // park and unpark notices for the prefetcher
    input wire                   notice_valid,
    input wire                   notice_unpark,
    input wire [`DN_CSLOT_W-1:0] notice_cslot,
    input wire [           15:0] notice_index,
    input wire                   notice_may,

    // packet uses of a slot ended
    input wire                   use_dec_valid,
    input wire [`DN_WSLOT_W-1:0] use_dec_wslot,

    // next slot to free, offered to the operation select
    output reg                   wfree_pick_valid,
    output reg [`DN_WSLOT_W-1:0] wfree_pick,
    output wire                  wfree_space,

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
                            {{(USE_W - 1) {1'b0}}, (op_valid && op_use_inc && (op_wslot == w[WSLOT_W-1:0]))} -
                            {{(USE_W - 1) {1'b0}}, (op_valid && op_use_dec && (op_wslot == w[WSLOT_W-1:0]))} -
                            {{(USE_W - 1) {1'b0}}, (use_dec_valid && (use_dec_wslot == w[WSLOT_W-1:0]))};
      end
      if (op_valid && op_arrive) begin
        retired_reg[op_wslot] <= 1'b0;
      end
      if (op_valid && op_retire) begin
        retired_reg[op_wslot] <= 1'b1;
      end
      if (op_valid && op_free) begin
        free_pending_reg[op_wslot] <= 1'b0;
      end
      for (w = 0; w < WSLOTS; w = w + 1) begin
        if ((retired_reg[w] || (op_valid && op_retire && (op_wslot == w[WSLOT_W-1:0]))) &&
            !free_pending_reg[w] && (use_count_reg[w] == {USE_W{1'b0}}) &&
            !(op_valid && op_free && (op_wslot == w[WSLOT_W-1:0]))) begin
          free_pending_reg[w] <= 1'b1;
          retired_reg[w]      <= 1'b0;
        end
      end
    end
  end

  // The search is registered to keep it off the operation select. It skips
  // the slot offered now and the slot whose free is in the pipeline, so the
  // slot it hands out in the next cycle is still waiting. A slot that was
  // offered and not taken is found again a cycle later.
  integer f;
  reg               search_valid;
  reg [WSLOT_W-1:0] search_slot;

  always @(*) begin
    search_valid = 1'b0;
    search_slot  = {WSLOT_W{1'b0}};
    for (f = WSLOTS - 1; f >= 0; f = f - 1) begin
      if (free_pending_reg[f] && !(op_valid && op_free && (op_wslot == f[WSLOT_W-1:0])) &&
          !(wfree_pick_valid && (wfree_pick == f[WSLOT_W-1:0]))) begin
        search_valid = 1'b1;
        search_slot  = f[WSLOT_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      wfree_pick_valid <= 1'b0;
      wfree_pick       <= {WSLOT_W{1'b0}};
    end else begin
      wfree_pick_valid <= search_valid;
      wfree_pick       <= search_slot;
    end
  end

  // freed slots wait here for the prefetcher
  wire [            2:0] wfree_count;
  reg  [`DN_WFREE_W-1:0] wfree_in;

  always @(*) begin
    wfree_in                   = {`DN_WFREE_W{1'b0}};
    wfree_in[`DN_WFREE_WSLOT]  = op_wslot;
    wfree_in[`DN_WFREE_QPN]    = op_qpn;
    wfree_in[`DN_WFREE_KIND]   = !notice_valid ? `DN_WFREEK_FREE :
                                 notice_unpark ? `DN_WFREEK_UNPARK : `DN_WFREEK_PARK;
    wfree_in[`DN_WFREE_CSLOT]  = notice_cslot;
    wfree_in[`DN_WFREE_INDEX]  = notice_index;
  end

  dn_fifo #(
      .WIDTH(`DN_WFREE_W),
      .DEPTH(4)
  ) u_wfree_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid((op_valid && op_free) || notice_valid),
      // slang lint_off empty-output-connection
      /* verilator lint_off PINCONNECTEMPTY */
      .s_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      // slang lint_on empty-output-connection
      .s_data (wfree_in),
      .m_valid(m_wfree_valid),
      .m_ready(m_wfree_ready),
      .m_data (m_wfree_data),
      .count  (wfree_count)
  );

  assign wfree_space = (wfree_count < 3'd2) && !(op_valid && (op_free || notice_may));

endmodule
