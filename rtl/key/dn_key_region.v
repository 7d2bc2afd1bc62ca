// ----------------------------------------------------------------------------
// dn_key_region.v
// Key checks and region offsets, stages C and D
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_key_region #(
    parameter CTL_W    = `DN_KREQ_W + 2,
    parameter CTL_PORT = `DN_KREQ_W
) (
    input  wire                 clk,
    input  wire                 rst,
    input  wire                 freeze,
    input  wire                 b_valid,
    input  wire [    CTL_W-1:0] b_ctl,
    input  wire [`DN_MPT_W-1:0] b_mpt,
    input  wire                 b_hit,
    output wire                 d_valid,
    output wire [    CTL_W-1:0] d_ctl,
    output wire                 d_hit,
    output wire [          2:0] d_status,
    output wire [         32:0] d_offset_high,
    output wire [         31:0] d_length_high,
    output wire [         32:0] d_remaining_low,
    output wire [         31:0] d_entry,
    output wire [         31:0] d_first,
    output wire [         31:0] d_last,
    output wire                 d_page_2m
);

  localparam [1:0] PORT_TOUCH = 2'd3;

  // ==========================================================================
  // Stage B: pages past the first
  // ==========================================================================
  // Counted from the request alone for both page sizes, so stage C only
  // picks one by the entry's page size.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [63:0] b_va = b_ctl[`DN_KREQ_VA];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [31:0] b_len = b_ctl[`DN_KREQ_LEN];
  // the offsets inside the last page are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire [32:0] b_end_4k = {21'd0, b_va[11:0]} + {1'b0, b_len} - 33'd1;
  wire [32:0] b_end_2m = {12'd0, b_va[20:0]} + {1'b0, b_len} - 33'd1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire        b_spans = b_ctl[`DN_KREQ_LINE_CHECK] && (b_len != 32'd0);
  wire [20:0] b_span_4k = b_spans ? b_end_4k[32:12] : 21'd0;
  wire [11:0] b_span_2m = b_spans ? b_end_2m[32:21] : 12'd0;

  // ==========================================================================
  // Stage C: key, PD and access checks, offsets
  // ==========================================================================
  reg                 c_valid_reg;
  reg [    CTL_W-1:0] c_ctl_reg;
  // reserved entry bits ride along unread
  /* verilator lint_off UNUSEDSIGNAL */
  reg [`DN_MPT_W-1:0] c_mpt_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg                 c_hit_reg;
  reg [         20:0] c_span_4k_reg;
  reg [         11:0] c_span_2m_reg;

  always @(posedge clk) begin
    if (rst) begin
      c_valid_reg <= 1'b0;
    end else if (!freeze) begin
      c_valid_reg <= b_valid;
    end
  end

  always @(posedge clk) begin
    if (!freeze) begin
      c_ctl_reg     <= b_ctl;
      c_mpt_reg     <= b_mpt;
      c_hit_reg     <= b_hit;
      c_span_4k_reg <= b_span_4k;
      c_span_2m_reg <= b_span_2m;
    end
  end

  // the high half of the address is subtracted in stage D
  /* verilator lint_off UNUSEDSIGNAL */
  wire [63:0] c_va = c_ctl_reg[`DN_KREQ_VA];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [63:0] c_base = c_mpt_reg[`DN_MPT_BASE_VA];
  // access bits 6 to 4 are reserved
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ 7:0] c_access = c_mpt_reg[`DN_MPT_ACCESS];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ 3:0] c_want = c_ctl_reg[`DN_KREQ_ACCESS];
  // the key tag is checked here
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] c_key = c_ctl_reg[`DN_KREQ_KEY];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ 7:0] c_key_tag = c_key[`DN_KEY_TAG];
  wire        c_remote = c_ctl_reg[`DN_KREQ_REMOTE];
  wire        c_page_2m = c_mpt_reg[`DN_MPT_PAGE_2M];
  wire        c_touch = (c_ctl_reg[CTL_PORT+:2] == PORT_TOUCH);

  // A local request asks for local write only; remote rights count only
  // for a remote request. A touch comes from the receive parser before the
  // QP context is known, so it has no PD or rights to check and only warms
  // the translation line of a valid key.
  wire [ 3:0] c_need = c_remote ? c_want : {3'b000, c_want[`DN_ACC_LOCAL_WRITE]};
  wire        c_bad_key = ~c_access[`DN_ACC_VALID] | (c_mpt_reg[`DN_MPT_KEY_TAG] != c_key_tag);
  wire        c_bad_pd = ~c_touch & (c_mpt_reg[`DN_MPT_PD] != c_ctl_reg[`DN_KREQ_PD]);
  wire        c_bad_access = ~c_touch & (|(c_need & ~c_access[3:0]));

  reg  [ 2:0] c_status;

  always @* begin
    if (c_bad_key) begin
      c_status = `DN_KS_BAD_KEY;
    end else if (c_bad_pd) begin
      c_status = `DN_KS_BAD_PD;
    end else if (c_bad_access) begin
      c_status = `DN_KS_BAD_ACCESS;
    end else begin
      c_status = `DN_KS_OK;
    end
  end

  // The 64-bit offset and the room left behind it are split into 32-bit
  // halves over stages C to E, each half taking the borrow of the one below
  // from a register, because a 65-bit subtract does not fit one cycle.
  wire [     32:0] c_offset_low = {1'b0, c_va[31:0]} - {1'b0, c_base[31:0]};
  wire [     31:0] c_page_4k = c_va[43:12] - c_base[43:12];
  wire [     31:0] c_page_big = c_va[52:21] - c_base[52:21];

  // A line check reads the line of the entry 16 times its step past the
  // first, or of the last entry when that lies nearer.
  wire [     20:0] c_span = c_page_2m ? {9'd0, c_span_2m_reg} : c_span_4k_reg;
  wire [     20:0] c_step = {c_ctl_reg[`DN_KREQ_STEP], 4'd0};
  wire [     20:0] c_reach = (c_step < c_span) ? c_step : c_span;

  // ==========================================================================
  // Stage D: room left in the region, translation entry index
  // ==========================================================================
  reg              d_valid_reg;
  reg  [CTL_W-1:0] d_ctl_reg;
  reg              d_hit_reg;
  reg  [      2:0] d_status_reg;
  reg  [     31:0] d_offset_low_reg;
  reg              d_offset_borrow_reg;
  reg  [     31:0] d_base_high_reg;
  reg  [     31:0] d_page_reg;
  reg  [     63:0] d_length_reg;
  reg  [     31:0] d_mtt_first_reg;
  reg  [     20:0] d_span_reg;
  reg  [     20:0] d_reach_reg;
  reg              d_page_2m_reg;

  always @(posedge clk) begin
    if (rst) begin
      d_valid_reg <= 1'b0;
    end else if (!freeze) begin
      d_valid_reg <= c_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (!freeze) begin
      d_ctl_reg           <= c_ctl_reg;
      d_hit_reg           <= c_hit_reg;
      d_status_reg        <= c_status;
      d_offset_low_reg    <= c_offset_low[31:0];
      d_offset_borrow_reg <= c_offset_low[32];
      d_base_high_reg     <= c_base[63:32];
      d_page_reg          <= c_page_2m ? c_page_big : c_page_4k;
      d_length_reg        <= c_mpt_reg[`DN_MPT_LENGTH];
      d_mtt_first_reg     <= c_mpt_reg[`DN_MPT_MTT_BASE];
      d_span_reg          <= c_span;
      d_reach_reg         <= c_reach;
      d_page_2m_reg       <= c_page_2m;
    end
  end

  // the low half of the address was used in stage C
  /* verilator lint_off UNUSEDSIGNAL */
  wire [63:0] d_va = d_ctl_reg[`DN_KREQ_VA];
  /* verilator lint_on UNUSEDSIGNAL */
  assign d_offset_high = {1'b0, d_va[63:32]} - {1'b0, d_base_high_reg} -
                                   {32'd0, d_offset_borrow_reg};
  assign d_remaining_low = {1'b0, d_length_reg[31:0]} - {1'b0, d_offset_low_reg};
  assign d_first = d_mtt_first_reg + d_page_reg;
  assign d_last = d_mtt_first_reg + d_page_reg + {11'd0, d_span_reg};
  assign d_entry = d_mtt_first_reg + d_page_reg + {11'd0, d_reach_reg};

  assign d_valid = d_valid_reg;
  assign d_ctl = d_ctl_reg;
  assign d_hit = d_hit_reg;
  assign d_status = d_status_reg;
  assign d_length_high = d_length_reg[63:32];
  assign d_page_2m = d_page_2m_reg;

endmodule
