// ----------------------------------------------------------------------------
// dn_sched_qp_gather.v
// Gathered dynamic fields with queued fill bypass
// ----------------------------------------------------------------------------
`include "dn_defs.vh"
`include "dn_sched_defs.vh"

module dn_sched_qp_gather (
    input wire clk,
    input wire rst,

    // fills, as they arrive and as they leave the queue
    // Only the slot and the scheduler's own dynamic fields are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`DN_DYNFILL_W-1:0] s_dynfill_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                     s_dynfill_valid,
    input wire                     fill_take,

    // gathers
    input  wire [`DN_CSLOT_W-1:0] s_dyngather_data,
    input  wire [   `DN_SQ_W-1:0] bank_qp,
    output wire [          511:0] m_gather_data
);

  localparam CSLOT_W = `DN_CSLOT_W;

  // ==========================================================================
  // Queued fills
  // ==========================================================================
  // Fills still queued, oldest first. A gather of a slot whose fill has not
  // reached the state RAM returns the queued fields, because the context
  // cache may evict a slot in the cycles right after filling it.
  localparam FILL_FIELDS_W = `DN_PSN_W + 16 + 32;

  reg [1:0] pend_valid_reg;
  reg [CSLOT_W-1:0] pend_slot_reg[0:1];
  reg [FILL_FIELDS_W-1:0] pend_fields_reg[0:1];

  wire [CSLOT_W-1:0] fill_in_slot = s_dynfill_data[`DN_DYNFILL_CSLOT];
  // Only the scheduler's own dynamic fields are kept.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [511:0] fill_in_dyn = s_dynfill_data[`DN_DYNFILL_DATA];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [FILL_FIELDS_W-1:0] fill_in_fields = {
    fill_in_dyn[`DN_DYN_TOKENS], fill_in_dyn[`DN_DYN_SQ_SEND], fill_in_dyn[`DN_DYN_SQ_PSN]
  };

  always @(posedge clk) begin
    if (rst) begin
      pend_valid_reg <= 2'b00;
    end else begin
      case ({
        s_dynfill_valid, fill_take
      })
        2'b01: begin
          pend_valid_reg     <= {1'b0, pend_valid_reg[1]};
          pend_slot_reg[0]   <= pend_slot_reg[1];
          pend_fields_reg[0] <= pend_fields_reg[1];
        end
        2'b10: begin
          if (!pend_valid_reg[0]) begin
            pend_valid_reg[0]  <= 1'b1;
            pend_slot_reg[0]   <= fill_in_slot;
            pend_fields_reg[0] <= fill_in_fields;
          end else begin
            pend_valid_reg[1]  <= 1'b1;
            pend_slot_reg[1]   <= fill_in_slot;
            pend_fields_reg[1] <= fill_in_fields;
          end
        end
        2'b11: begin
          if (pend_valid_reg[1]) begin
            pend_slot_reg[0]   <= pend_slot_reg[1];
            pend_fields_reg[0] <= pend_fields_reg[1];
            pend_slot_reg[1]   <= fill_in_slot;
            pend_fields_reg[1] <= fill_in_fields;
          end else begin
            pend_slot_reg[0]   <= fill_in_slot;
            pend_fields_reg[0] <= fill_in_fields;
          end
        end
        default: begin
        end
      endcase
    end
  end

  // ==========================================================================
  // Gather
  // ==========================================================================
  // Only the scheduler's own dynamic fields are gathered.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [`DN_SQ_W-1:0] gather_qp_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [511:0] gather_data_reg;

  // An operation writing the gathered slot in the cycle of the gather read
  // is seen by the read only through this bypass.
  wire gather_in_hit = s_dynfill_valid && (fill_in_slot == s_dyngather_data);
  wire gather_pend_hit1 = pend_valid_reg[1] && (pend_slot_reg[1] == s_dyngather_data);
  wire gather_pend_hit0 = pend_valid_reg[0] && (pend_slot_reg[0] == s_dyngather_data);
  reg gather_fill_hit_reg;
  reg [FILL_FIELDS_W-1:0] gather_fill_reg;

  always @(posedge clk) begin
    gather_fill_hit_reg <= gather_in_hit || gather_pend_hit1 || gather_pend_hit0;
    gather_fill_reg     <= gather_in_hit ? fill_in_fields :
                           gather_pend_hit1 ? pend_fields_reg[1] : pend_fields_reg[0];
  end

  always @(posedge clk) begin
    gather_qp_reg <= bank_qp;
    if (gather_fill_hit_reg) begin
      gather_qp_reg[`DN_SQ_PSN]        <= gather_fill_reg[`DN_PSN_W-1:0];
      gather_qp_reg[`DN_SQ_SEND_INDEX] <= gather_fill_reg[`DN_PSN_W+:16];
      gather_qp_reg[`DN_SQ_TOKENS]     <= gather_fill_reg[`DN_PSN_W+16+:32];
    end
    if (rst) begin
      gather_data_reg <= 512'd0;
    end else begin
      gather_data_reg                  <= 512'd0;
      gather_data_reg[`DN_DYN_SQ_PSN]  <= gather_qp_reg[`DN_SQ_PSN];
      gather_data_reg[`DN_DYN_SQ_SEND] <= gather_qp_reg[`DN_SQ_SEND_INDEX];
      gather_data_reg[`DN_DYN_TOKENS]  <= gather_qp_reg[`DN_SQ_TOKENS];
    end
  end

  assign m_gather_data = gather_data_reg;

endmodule
