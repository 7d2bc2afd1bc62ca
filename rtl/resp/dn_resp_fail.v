// ----------------------------------------------------------------------------
// dn_resp_fail.v
// Placement write errors of the responder
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_resp_fail #(
    parameter FAILS  = 4,
    parameter FAIL_W = 2
) (
    input wire clk,
    input wire rst,

    // first beat of each host write, with the packet that issued it
    input  wire                   write_first,
    output wire                   write_room,
    input  wire [  `DN_PSN_W-1:0] write_psn,
    input  wire [`DN_CSLOT_W-1:0] write_cslot,

    // write responses of the responder, in issue order
    input wire                    s_rsp_valid,
    input wire [`DN_WRDONE_W-1:0] s_rsp_data,
    input wire [ `DN_WRNUM_W-1:0] wr_done,

    // QP of the packet being released
    input  wire [`DN_QPN_W-1:0] release_qpn,
    output wire                 release_failed,

    // completion at the head of the release stage's queue
    input  wire [  `DN_QPN_W-1:0] head_qpn,
    input  wire [`DN_WRNUM_W-1:0] head_mark,
    input  wire                   head_marker,
    output wire                   head_failed,
    output wire                   head_first,
    input  wire                   head_pop,

    // NAK and error marker of a new failure, taken together
    output wire                   m_fail_valid,
    input  wire                   m_fail_ready,
    output wire [  `DN_QPN_W-1:0] m_fail_qpn,
    output wire [`DN_CSLOT_W-1:0] m_fail_cslot,
    output wire [  `DN_PSN_W-1:0] m_fail_psn,
    output wire [`DN_WRNUM_W-1:0] m_fail_mark,

    // QP error notice, and whether the release stage already drops a QP
    input  wire                 s_qperr_valid,
    input  wire [`DN_QPN_W-1:0] s_qperr_qpn,
    output wire [`DN_QPN_W-1:0] new_qpn,
    input  wire                 new_known,
    input  wire                 head_known,

    // QP created again or moved to RESET
    input wire                 clear_valid,
    input wire [`DN_QPN_W-1:0] clear_qpn,

    // a failure found no free entry
    output reg overflow
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam SEQ_W = `DN_WRNUM_W;
  localparam WRITE_W = `DN_PSN_W + `DN_CSLOT_W;
  localparam WRITES = 128;

  // ==========================================================================
  // Packet of each write in flight
  // ==========================================================================
  // Host memory answers writes in issue order. The DMA engine holds at most
  // 64 writes, so the queue never fills there, and a write waits for room
  // where nothing bounds them.
  wire [WRITE_W-1:0] write_head;
  // the bound checker reads the queue state
  /* verilator lint_off UNUSEDSIGNAL */
  wire               write_head_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  dn_fifo #(
      .WIDTH(WRITE_W),
      .DEPTH(WRITES)
  ) u_write_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(write_first),
      .s_ready(write_room),
      .s_data ({write_psn, write_cslot}),
      .m_valid(write_head_valid),
      .m_ready(s_rsp_valid),
      .m_data (write_head),
      // slang lint_off empty-output-connection
      /* verilator lint_off PINCONNECTEMPTY */
      .count  ()
      /* verilator lint_on PINCONNECTEMPTY */
      // slang lint_on empty-output-connection
  );

  // The response and the write count move in one cycle, so a failure is
  // registered with the count that includes it. The release stage reads its
  // completions against a count one cycle late, and so sees the failure
  // before any completion that waited for the failed write.
  // the user field's low bits carry nothing for the responder
  /* verilator lint_off UNUSEDSIGNAL */
  wire [19:0] rsp_user = s_rsp_data[`DN_WRDONE_USER];
  /* verilator lint_on UNUSEDSIGNAL */
  wire rsp_failed = s_rsp_valid & s_rsp_data[`DN_WRDONE_ERR] & rsp_user[`DN_WRUSER_QPV];

  reg new_valid_reg;
  reg [`DN_QPN_W-1:0] new_qpn_reg;
  reg [`DN_PSN_W-1:0] new_psn_reg;
  reg [`DN_CSLOT_W-1:0] new_cslot_reg;
  reg [SEQ_W-1:0] new_done_reg;

  always @(posedge clk) begin
    if (rst) begin
      new_valid_reg <= 1'b0;
    end else begin
      new_valid_reg <= rsp_failed;
    end
    new_qpn_reg <= rsp_user[`DN_WRUSER_QPN];
    {new_psn_reg, new_cslot_reg} <= write_head;
    new_done_reg <= wr_done;
  end

  // ==========================================================================
  // Failed QPs
  // ==========================================================================
  // An entry drops the QP's later releases. It sends one NAK and one marker
  // through the completion queue, converts the first completion that waited
  // for a failed write into the QP's error and drops the rest. It is freed
  // once its marker has left the queue and the release stage drops the QP
  // itself. A QP already in ERROR gets no second notice, so the release
  // stage's drop set is checked as the entry is made and as its marker
  // leaves, and a command that creates or resets the QP ends the wait.
  reg     [      FAILS-1:0] valid_reg;
  reg     [      FAILS-1:0] pushed_reg;
  reg     [      FAILS-1:0] reported_reg;
  reg     [      FAILS-1:0] popped_reg;
  reg     [      FAILS-1:0] noticed_reg;
  reg     [  `DN_QPN_W-1:0] qpn_reg      [0:FAILS-1];
  reg     [      SEQ_W-1:0] done_reg     [0:FAILS-1];
  reg     [  `DN_PSN_W-1:0] psn_reg      [0:FAILS-1];
  reg     [`DN_CSLOT_W-1:0] cslot_reg    [0:FAILS-1];
  reg     [      FAILS-1:0] new_hit;
  reg     [      FAILS-1:0] release_hit;
  reg     [      FAILS-1:0] head_hit;
  reg     [      FAILS-1:0] notice_hit;
  reg     [      FAILS-1:0] clear_hit;
  reg     [      FAILS-1:0] free_first;
  reg                       free_found;
  reg     [      FAILS-1:0] push_first;
  reg                       push_found;
  reg     [     FAIL_W-1:0] push_index;
  integer                   entry;

  always @* begin
    free_first = {FAILS{1'b0}};
    free_found = 1'b0;
    push_first = {FAILS{1'b0}};
    push_found = 1'b0;
    push_index = {FAIL_W{1'b0}};
    for (entry = 0; entry < FAILS; entry = entry + 1) begin
      new_hit[entry] = valid_reg[entry] & (qpn_reg[entry] == new_qpn_reg);
      release_hit[entry] = valid_reg[entry] & (qpn_reg[entry] == release_qpn);
      head_hit[entry] = valid_reg[entry] & ~popped_reg[entry] & (qpn_reg[entry] == head_qpn);
      notice_hit[entry] = valid_reg[entry] & (qpn_reg[entry] == s_qperr_qpn);
      clear_hit[entry] = valid_reg[entry] & (qpn_reg[entry] == clear_qpn);
      if (!valid_reg[entry] && !free_found) begin
        free_first[entry] = 1'b1;
        free_found        = 1'b1;
      end
      if (valid_reg[entry] && !pushed_reg[entry] && !push_found) begin
        push_first[entry] = 1'b1;
        push_found        = 1'b1;
        push_index        = entry[FAIL_W-1:0];
      end
    end
  end

  wire             allocate = new_valid_reg & ~(|new_hit);
  wire             fail_take = m_fail_valid & m_fail_ready;

  // only the sign of the write number difference is used
  reg  [SEQ_W-1:0] head_lag;
  reg              head_waited;
  reg              head_reported;

  always @* begin
    head_lag      = {SEQ_W{1'b0}};
    head_reported = 1'b0;
    for (entry = 0; entry < FAILS; entry = entry + 1) begin
      if (head_hit[entry]) begin
        head_lag      = head_mark - done_reg[entry];
        head_reported = reported_reg[entry];
      end
    end
    head_waited = ~head_lag[SEQ_W-1];
  end

  // a completion waited for the failed write when its mark is past it
  assign head_failed    = (|head_hit) & (head_marker | head_waited);
  assign head_first     = head_failed & ~head_reported;
  assign release_failed = |release_hit;

  always @(posedge clk) begin
    if (rst) begin
      valid_reg    <= {FAILS{1'b0}};
      pushed_reg   <= {FAILS{1'b0}};
      reported_reg <= {FAILS{1'b0}};
      popped_reg   <= {FAILS{1'b0}};
      noticed_reg  <= {FAILS{1'b0}};
      overflow     <= 1'b0;
    end else begin
      overflow <= allocate & ~free_found;
      for (entry = 0; entry < FAILS; entry = entry + 1) begin
        if (valid_reg[entry] && popped_reg[entry] && noticed_reg[entry]) begin
          valid_reg[entry] <= 1'b0;
        end
        if (fail_take && push_first[entry]) begin
          pushed_reg[entry] <= 1'b1;
        end
        if (head_pop && head_hit[entry] && head_failed) begin
          reported_reg[entry] <= 1'b1;
          if (head_marker) begin
            popped_reg[entry] <= 1'b1;
          end
          if (head_known) begin
            noticed_reg[entry] <= 1'b1;
          end
        end
        if ((s_qperr_valid && notice_hit[entry]) || (clear_valid && clear_hit[entry])) begin
          noticed_reg[entry] <= 1'b1;
        end
        if (allocate && free_first[entry]) begin
          valid_reg[entry]    <= 1'b1;
          pushed_reg[entry]   <= 1'b0;
          reported_reg[entry] <= 1'b0;
          popped_reg[entry]   <= 1'b0;
          noticed_reg[entry]  <= new_known;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (entry = 0; entry < FAILS; entry = entry + 1) begin
      if (allocate && free_first[entry]) begin
        qpn_reg[entry]   <= new_qpn_reg;
        done_reg[entry]  <= new_done_reg;
        psn_reg[entry]   <= new_psn_reg;
        cslot_reg[entry] <= new_cslot_reg;
      end
    end
  end

  assign new_qpn      = new_qpn_reg;
  assign m_fail_valid = push_found;
  assign m_fail_qpn   = qpn_reg[push_index];
  assign m_fail_cslot = cslot_reg[push_index];
  assign m_fail_psn   = psn_reg[push_index];
  assign m_fail_mark  = done_reg[push_index];

endmodule
