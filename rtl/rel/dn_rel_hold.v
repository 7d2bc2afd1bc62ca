// ----------------------------------------------------------------------------
// dn_rel_hold.v
// Retirement hold until placement writes complete
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_rel_hold #(
    parameter DEPTH   = 32,
    parameter NOTICES = 4
) (
    input wire clk,
    input wire rst,

    // retirements from the engine, in retirement order
    input  wire                  s_hold_valid,
    output wire                  s_hold_ready,
    input  wire [`DN_RCMD_W-1:0] s_hold_rcmd,
    input  wire [ `DN_CPL_W-1:0] s_hold_cpl,
    input  wire                  s_hold_cpl_valid,
    input  wire                  s_hold_error,
    input  wire                  s_hold_wait,
    input  wire                  s_hold_credit,
    output wire                  notice_room,

    // commands that need no hold
    input  wire                  s_rcmd_valid,
    output wire                  s_rcmd_ready,
    input  wire [`DN_RCMD_W-1:0] s_rcmd_data,

    // last placement write of each held READ or atomic, in the same order
    input wire                   done_valid,
    input wire [`DN_WRNUM_W-1:0] done_number,
    input wire [`DN_WRNUM_W-1:0] wr_done,

    // local failures of a WQE's placement
    input wire                   fail_valid,
    input wire [`DN_CSLOT_W-1:0] fail_cslot,
    input wire [`DN_WSLOT_W-1:0] fail_wslot,
    input wire [            7:0] fail_status,

    // a refill ends the failed mark of a slot
    input wire                   fill_valid,
    input wire [`DN_CSLOT_W-1:0] fill_cslot,

    // outputs
    output wire                  m_rcmd_valid,
    input  wire                  m_rcmd_ready,
    output wire [`DN_RCMD_W-1:0] m_rcmd_data,
    output wire                  m_scpl_valid,
    input  wire                  m_scpl_ready,
    output wire [ `DN_CPL_W-1:0] m_scpl_data,
    output wire                  m_relerr_valid,
    input  wire                  m_relerr_ready,
    output wire [ `DN_CPL_W-1:0] m_relerr_data
);

  localparam CW = `DN_CSLOT_W;
  localparam WW = `DN_WSLOT_W;

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam ENTRY_W = `DN_RCMD_W + `DN_CPL_W + 4;
  localparam FAILS = 4;
  localparam NOTICE_W = 8;

  // ==========================================================================
  // Hold queue and write numbers
  // ==========================================================================
  wire               head_valid;
  wire               head_pop;
  wire [ENTRY_W-1:0] head_entry;

  dn_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(DEPTH)
  ) u_hold_queue (
      .clk(clk),
      .rst(rst),
      .s_valid(s_hold_valid),
      .s_ready(s_hold_ready),
      .s_data({
        s_hold_credit, s_hold_wait, s_hold_error, s_hold_cpl_valid, s_hold_cpl, s_hold_rcmd
      }),
      .m_valid(head_valid),
      .m_ready(head_pop),
      .m_data(head_entry),
      /* verilator lint_off PINCONNECTEMPTY */
      .count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  wire [ `DN_RCMD_W-1:0] head_rcmd = head_entry[`DN_RCMD_W-1:0];
  wire [  `DN_CPL_W-1:0] head_cpl = head_entry[`DN_RCMD_W+:`DN_CPL_W];
  wire                   head_cpl_valid = head_entry[`DN_RCMD_W+`DN_CPL_W];
  wire                   head_error = head_entry[`DN_RCMD_W+`DN_CPL_W+1];
  wire                   head_wait = head_entry[`DN_RCMD_W+`DN_CPL_W+2];
  wire                   head_credit = head_entry[`DN_RCMD_W+`DN_CPL_W+3];
  wire [         CW-1:0] head_cslot = head_rcmd[`DN_RCMD_CSLOT];
  wire [         WW-1:0] head_wslot = head_rcmd[`DN_RCMD_WSLOT];

  // Each number belongs to a waiting entry still in the hold queue, so a
  // queue as deep as the hold queue never overflows.
  wire                   number_valid;
  wire [`DN_WRNUM_W-1:0] number;

  dn_fifo #(
      .WIDTH(`DN_WRNUM_W),
      .DEPTH(DEPTH)
  ) u_number_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(done_valid),
      /* verilator lint_off PINCONNECTEMPTY */
      .s_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      .s_data (done_number),
      .m_valid(number_valid),
      .m_ready(head_pop & head_wait),
      .m_data (number),
      /* verilator lint_off PINCONNECTEMPTY */
      .count  ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // A write error reaches the failure list two cycles after wr_done counts
  // its response, so the count is delayed to match.
  reg [`DN_WRNUM_W-1:0] done_1_reg;
  reg [`DN_WRNUM_W-1:0] done_2_reg;

  always @(posedge clk) begin
    if (rst) begin
      done_1_reg <= {`DN_WRNUM_W{1'b0}};
      done_2_reg <= {`DN_WRNUM_W{1'b0}};
    end else begin
      done_1_reg <= wr_done;
      done_2_reg <= done_1_reg;
    end
  end

  // only the sign of the gap is read
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [`DN_WRNUM_W-1:0] number_gap = done_2_reg - number;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                      writes_back = number_valid & ~number_gap[`DN_WRNUM_W-1];
  wire                      head_ready = head_valid & (~head_wait | writes_back);

  // ==========================================================================
  // Failures: WQEs with a local error, slots whose QP failed
  // ==========================================================================
  reg     [      FAILS-1:0] fail_used_reg;
  reg     [         CW-1:0] fail_cslot_reg                                          [0:FAILS-1];
  reg     [         WW-1:0] fail_wslot_reg                                          [0:FAILS-1];
  reg     [            7:0] fail_status_reg                                         [0:FAILS-1];
  reg     [ `DN_CSLOTS-1:0] failed_reg;

  reg     [      FAILS-1:0] fail_match;
  reg     [      FAILS-1:0] fail_same;
  reg     [      FAILS-1:0] fail_free;
  reg     [            7:0] match_status;
  integer                   index;

  always @* begin
    match_status = 8'd0;
    for (index = 0; index < FAILS; index = index + 1) begin
      fail_match[index] = fail_used_reg[index] & (fail_cslot_reg[index] == head_cslot) &
                          (fail_wslot_reg[index] == head_wslot);
      fail_same[index]  = fail_used_reg[index] & (fail_cslot_reg[index] == fail_cslot) &
                          (fail_wslot_reg[index] == fail_wslot);
      if (fail_match[index]) begin
        match_status = fail_status_reg[index];
      end
    end
    fail_free = ~fail_used_reg & ~(~fail_used_reg -{{(FAILS - 1) {1'b0}}, 1'b1});
  end

  wire                 found = head_wait & (|fail_match);
  wire [(1 << CW)-1:0] failed_padded = {{((1 << CW) - `DN_CSLOTS) {1'b0}}, failed_reg};
  wire                 slot_failed = failed_padded[head_cslot];

  // ==========================================================================
  // Release: RETIRE with the completion, then the credit
  // ==========================================================================
  reg                  credit_step_reg;
  wire                 credit_step = credit_step_reg;

  reg  [`DN_CPL_W-1:0] out_cpl;
  reg                  out_scpl;
  reg                  out_relerr;

  always @* begin
    out_cpl    = head_cpl;
    out_scpl   = head_cpl_valid;
    out_relerr = head_error;
    if (slot_failed && !head_rcmd[`DN_RCMD_DROP] &&
        (head_rcmd[`DN_RCMD_KIND] != `DN_RCMDK_REFETCH)) begin
      out_cpl[`DN_CPL_STATUS] = `DN_CQS_WR_FLUSH_ERR;
      out_scpl                = 1'b1;
      out_relerr              = 1'b0;
    end else if (found) begin
      out_cpl[`DN_CPL_STATUS] = match_status;
      out_scpl                = 1'b0;
      out_relerr              = 1'b1;
    end
  end

  // The completion engine takes the two completion queues in any order, so
  // at most one of them holds entries: an error waits for the completions
  // ahead of it to be taken, and the completions behind it wait for it.
  wire rcmd_room;
  wire scpl_room;
  wire relerr_room;
  wire scpl_clear = ~out_scpl | (scpl_room & ~m_relerr_valid);
  wire relerr_clear = ~out_relerr | (relerr_room & ~m_scpl_valid);
  wire direct_push = s_rcmd_valid & rcmd_room;
  wire       first_step = head_ready & ~credit_step & ~s_rcmd_valid & rcmd_room & scpl_clear &
                          relerr_clear;
  wire second_step = head_ready & credit_step & ~s_rcmd_valid & rcmd_room;
  wire credit = head_wait | head_credit;

  assign head_pop     = (first_step & ~credit) | second_step;
  assign s_rcmd_ready = rcmd_room;

  always @(posedge clk) begin
    if (rst) begin
      credit_step_reg <= 1'b0;
    end else if (first_step && credit) begin
      credit_step_reg <= 1'b1;
    end else if (second_step) begin
      credit_step_reg <= 1'b0;
    end
  end

  wire fail_insert = fail_valid & ~(|fail_same) & (|fail_free);
  wire release_found = first_step & found;

  always @(posedge clk) begin
    if (rst) begin
      fail_used_reg <= {FAILS{1'b0}};
      failed_reg    <= {`DN_CSLOTS{1'b0}};
    end else begin
      if (release_found) begin
        fail_used_reg <= fail_used_reg & ~fail_match;
      end
      if (fail_insert) begin
        fail_used_reg <= (fail_used_reg & ~(fail_match &{FAILS{release_found}})) | fail_free;
      end
      if (fill_valid) begin
        failed_reg[fill_cslot] <= 1'b0;
      end
      if (first_step && out_relerr) begin
        failed_reg[head_cslot] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    for (index = 0; index < FAILS; index = index + 1) begin
      if (fail_insert && fail_free[index]) begin
        fail_cslot_reg[index]  <= fail_cslot;
        fail_wslot_reg[index]  <= fail_wslot;
        fail_status_reg[index] <= fail_status;
      end
    end
  end

  // ==========================================================================
  // Refetch notices
  // ==========================================================================
  // A retirement holds its WQE slot until it leaves, but a refetch notice
  // holds none. The queue keeps NOTICES entries beyond the slots for them,
  // and the retire stage sends a notice only while one of those is free.
  wire notice_in = s_hold_valid & s_hold_ready & (s_hold_rcmd[`DN_RCMD_KIND] == `DN_RCMDK_REFETCH);
  wire notice_out = head_pop & (head_rcmd[`DN_RCMD_KIND] == `DN_RCMDK_REFETCH);
  reg [NOTICE_W-1:0] notices_reg;

  always @(posedge clk) begin
    if (rst) begin
      notices_reg <= {NOTICE_W{1'b0}};
    end else begin
      notices_reg <= notices_reg + {{(NOTICE_W - 1) {1'b0}}, notice_in} -
                     {{(NOTICE_W - 1) {1'b0}}, notice_out};
    end
  end

  assign notice_room = (notices_reg < NOTICES);

  // ==========================================================================
  // Output queues
  // ==========================================================================
  reg [`DN_RCMD_W-1:0] rcmd_in;

  always @* begin
    if (s_rcmd_valid) begin
      rcmd_in = s_rcmd_data;
    end else begin
      rcmd_in = head_rcmd;
      if (credit_step) begin
        rcmd_in[`DN_RCMD_KIND] = `DN_RCMDK_CREDIT;
      end
    end
  end

  dn_fifo #(
      .WIDTH(`DN_RCMD_W),
      .DEPTH(4)
  ) u_rcmd_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(direct_push | first_step | second_step),
      .s_ready(rcmd_room),
      .s_data (rcmd_in),
      .m_valid(m_rcmd_valid),
      .m_ready(m_rcmd_ready),
      .m_data (m_rcmd_data),
      /* verilator lint_off PINCONNECTEMPTY */
      .count  ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  dn_fifo #(
      .WIDTH(`DN_CPL_W),
      .DEPTH(4)
  ) u_scpl_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(first_step & out_scpl),
      .s_ready(scpl_room),
      .s_data (out_cpl),
      .m_valid(m_scpl_valid),
      .m_ready(m_scpl_ready),
      .m_data (m_scpl_data),
      /* verilator lint_off PINCONNECTEMPTY */
      .count  ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  dn_fifo #(
      .WIDTH(`DN_CPL_W),
      .DEPTH(2)
  ) u_relerr_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(first_step & out_relerr),
      .s_ready(relerr_room),
      .s_data (out_cpl),
      .m_valid(m_relerr_valid),
      .m_ready(m_relerr_ready),
      .m_data (m_relerr_data),
      /* verilator lint_off PINCONNECTEMPTY */
      .count  ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

endmodule
