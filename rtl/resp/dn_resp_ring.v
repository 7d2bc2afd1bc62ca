// ----------------------------------------------------------------------------
// dn_resp_ring.v
// Resource entry cache and READ and atomic jobs
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_resp_ring (
    input wire                   clk,
    input wire                   rst,
    input wire [`DN_HADDR_W-1:0] ring_base,
    input wire [`DN_WRNUM_W-1:0] wr_done,

    // entry written to the host ring
    input wire                     fill_valid,
    input wire [    `DN_QPN_W-1:0] fill_qpn,
    input wire [`DN_RRE_IDX_W-1:0] fill_index,
    input wire [    `DN_RRE_W-1:0] fill_entry,

    // entries to answer, in each QP's ring order
    input  wire                     s_ring_valid,
    output wire                     s_ring_ready,
    input  wire [    `DN_QPN_W-1:0] s_ring_qpn,
    input  wire [  `DN_CSLOT_W-1:0] s_ring_cslot,
    input  wire [`DN_RRE_IDX_W-1:0] s_ring_index,
    input  wire [  `DN_WRNUM_W-1:0] s_ring_mark,

    // entry read from host memory on a miss
    output wire                   m_fetch_valid,
    input  wire                   m_fetch_ready,
    output wire [`DN_HADDR_W-1:7] m_fetch_line,
    output wire [  `DN_QPN_W-1:0] m_fetch_qpn,
    input  wire                   s_fetch_valid,
    // an entry is a quarter of the returned line
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`DN_RDDAT_W-1:0] s_fetch_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // READ and atomic jobs
    output wire                  m_job_valid,
    input  wire                  m_job_ready,
    output wire [`DN_RJOB_W-1:0] m_job_data
);

  // ==========================================================================
  // Sizes and steps
  // ==========================================================================
  localparam LINES = `DN_RRE_CACHE;
  localparam LINE_W = 9;
  localparam TAG_W = `DN_QPN_W - 5;
  localparam CACHE_W = `DN_RRE_W + TAG_W;
  localparam SEQ_W = `DN_WRNUM_W;

  localparam STEP_IDLE = 3'd0;
  localparam STEP_ORDER = 3'd1;
  localparam STEP_CHECK = 3'd2;
  localparam STEP_FETCH = 3'd3;
  localparam STEP_AWAIT = 3'd4;
  localparam STEP_OUT = 3'd5;

  // ring entry bits the format leaves free carry the message number
  localparam RRE_MSN_LOW_AT = 16;
  localparam RRE_MSN_HIGH_AT = 56;

  // ==========================================================================
  // Cache of entries
  // ==========================================================================
  // Lines are direct mapped by QP and index and carry the rest of the QPN as
  // a tag, so a QP that maps onto another's line never reads its entry.
  reg  [        2:0] step_reg;
  reg  [ LINE_W-1:0] line_reg;
  reg  [  LINES-1:0] line_valid_reg;
  wire [ LINE_W-1:0] fill_line = {fill_qpn[4:0], fill_index};
  wire [ LINE_W-1:0] read_line = {s_ring_qpn[4:0], s_ring_index};
  wire [CACHE_W-1:0] cache_rdata;
  wire               take = s_ring_valid & (step_reg == STEP_IDLE);

  dn_ram_1r1w #(
      .DEPTH(LINES),
      .WIDTH(CACHE_W)
  ) u_cache (
      .clk    (clk),
      .wr_en  (fill_valid),
      .wr_addr(fill_line),
      .wr_data({fill_qpn[`DN_QPN_W-1:5], fill_entry}),
      .rd_en  (step_reg == STEP_ORDER),
      .rd_addr(line_reg),
      .rd_data(cache_rdata)
  );

  always @(posedge clk) begin
    if (rst) begin
      line_valid_reg <= {LINES{1'b0}};
    end else if (fill_valid) begin
      line_valid_reg[fill_line] <= 1'b1;
    end
  end

  // ==========================================================================
  // Job steps
  // ==========================================================================
  // A job waits for the writes issued before its entry was released, which
  // include the entry's own write, so the host copy is current on a miss.
  reg [`DN_QPN_W-1:0] qpn_reg;
  reg [`DN_CSLOT_W-1:0] cslot_reg;
  reg [`DN_RRE_IDX_W-1:0] index_reg;
  reg [SEQ_W-1:0] mark_reg;
  // the flags are not part of a job
  /* verilator lint_off UNUSEDSIGNAL */
  reg [`DN_RRE_W-1:0] entry_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg hit_valid_reg;

  wire [SEQ_W-1:0] lag = wr_done - mark_reg;
  wire settled = ~lag[SEQ_W-1];
  wire hit = hit_valid_reg & (cache_rdata[`DN_RRE_W+:TAG_W] == qpn_reg[`DN_QPN_W-1:5]);
  // Entries are 32-byte aligned. The address is registered, which keeps the
  // configured ring base and the sum off the fetch request. It is first read
  // in the fetch step, two cycles or more after the take.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [`DN_HADDR_W-1:0] entry_address;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    entry_address <= ring_base + {{(`DN_HADDR_W - `DN_QPN_W - 9) {1'b0}}, qpn_reg, 9'd0} +
        {{(`DN_HADDR_W - `DN_RRE_IDX_W - 5) {1'b0}}, index_reg, 5'd0};
  end
  wire [1:0] quarter = entry_address[6:5];

  assign s_ring_ready  = (step_reg == STEP_IDLE);
  assign m_fetch_valid = (step_reg == STEP_FETCH);
  assign m_fetch_line  = entry_address[`DN_HADDR_W-1:7];
  assign m_fetch_qpn   = qpn_reg;

  always @(posedge clk) begin
    if (rst) begin
      step_reg <= STEP_IDLE;
    end else begin
      case (step_reg)
        STEP_IDLE: begin
          if (take) begin
            step_reg <= STEP_ORDER;
          end
        end
        STEP_ORDER: begin
          if (settled) begin
            step_reg <= STEP_CHECK;
          end
        end
        STEP_CHECK: begin
          step_reg <= hit ? STEP_OUT : STEP_FETCH;
        end
        STEP_FETCH: begin
          if (m_fetch_ready) begin
            step_reg <= STEP_AWAIT;
          end
        end
        STEP_AWAIT: begin
          if (s_fetch_valid) begin
            step_reg <= STEP_OUT;
          end
        end
        STEP_OUT: begin
          if (m_job_ready) begin
            step_reg <= STEP_IDLE;
          end
        end
        default: begin
          step_reg <= STEP_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (take) begin
      qpn_reg   <= s_ring_qpn;
      cslot_reg <= s_ring_cslot;
      index_reg <= s_ring_index;
      mark_reg  <= s_ring_mark;
      line_reg  <= read_line;
    end
    if (step_reg == STEP_ORDER) begin
      hit_valid_reg <= line_valid_reg[line_reg];
    end
    if (step_reg == STEP_CHECK) begin
      entry_reg <= cache_rdata[`DN_RRE_W-1:0];
    end else if (step_reg == STEP_AWAIT && s_fetch_valid) begin
      entry_reg <= s_fetch_data[{1'b0, quarter, 8'd0}+:`DN_RRE_W];
    end
  end

  // ==========================================================================
  // Job from the entry
  // ==========================================================================
  wire [ `DN_MSN_W-1:0] entry_msn = {entry_reg[RRE_MSN_HIGH_AT+:8], entry_reg[RRE_MSN_LOW_AT+:16]};
  reg  [`DN_RJOB_W-1:0] job;

  always @* begin
    job = {`DN_RJOB_W{1'b0}};
    job[`DN_RJOB_QPN] = qpn_reg;
    job[`DN_RJOB_CSLOT] = cslot_reg;
    job[`DN_RJOB_KIND] = (entry_reg[`DN_RRE_TYPE] == `DN_RRE_READ) ?
    `DN_RSPK_READ
    : `DN_RSPK_ATOMIC;
    job[`DN_RJOB_PSN] = entry_reg[`DN_RRE_PSN];
    job[`DN_RJOB_AETH] = {`DN_AETH_ACK, `DN_AETH_CREDIT_NONE, entry_msn};
    job[`DN_RJOB_VA] = entry_reg[`DN_RRE_VA];
    job[`DN_RJOB_RKEY] = entry_reg[`DN_RRE_RKEY];
    job[`DN_RJOB_LEN] = entry_reg[`DN_RRE_LEN];
    job[`DN_RJOB_RRE_INDEX] = index_reg;
    job[`DN_RJOB_RESULT] = entry_reg[`DN_RRE_RESULT];
  end

  assign m_job_valid = (step_reg == STEP_OUT);
  assign m_job_data  = job;

endmodule
