// ----------------------------------------------------------------------------
// dn_resp_fail.v
// Placement write errors and refused READs of the responder
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_resp_fail #(
    parameter FAILS  = 4,
    parameter SLOTS  = 16,
    parameter SLOT_W = 4
) (
    input wire clk,
    input wire rst,

    // first beat of each host write, with the packet that issued it
    input  wire                   write_first,
    output wire                   write_room,
    input  wire [  `DN_PSN_W-1:0] write_psn,
    input  wire [`DN_CSLOT_W-1:0] write_cslot,
    input  wire                   write_rwqe_valid,
    input  wire [  `DN_IDX_W-1:0] write_rwqe_index,

    // write responses of the responder, in issue order
    input wire                    s_rsp_valid,
    input wire [`DN_WRDONE_W-1:0] s_rsp_data,
    input wire [ `DN_WRNUM_W-1:0] wr_done,

    // READ refused by its key as a response packet is staged
    input  wire                 s_refuse_valid,
    output wire                 s_refuse_ready,
    input  wire [`DN_QPN_W-1:0] s_refuse_qpn,

    // QP of the packet being released, its latest failed PSN, and the
    // release stage's hold
    input  wire [`DN_QPN_W-1:0] release_qpn,
    output wire                 release_failed,
    output wire                 release_psn_valid,
    output wire [`DN_PSN_W-1:0] release_psn,
    output wire                 hold,

    // every push to the completion queue, and every pop
    input  wire                   cpl_push,
    input  wire [  `DN_QPN_W-1:0] cpl_push_qpn,
    input  wire [`DN_WRNUM_W-1:0] cpl_push_mark,
    input  wire                   cpl_push_receive,
    input  wire                   cpl_push_failure,
    input  wire [  `DN_PSN_W-1:0] cpl_push_psn,
    input  wire                   cpl_pop,
    output wire                   head_failed,
    output wire                   head_first,
    output wire                   head_receive,
    output wire [  `DN_PSN_W-1:0] head_psn,

    // oldest queued receive completion of a QP
    input  wire [  `DN_QPN_W-1:0] find_qpn,
    input  wire                   find_skip_head,
    output wire                   find_valid,
    output reg  [  `DN_PSN_W-1:0] find_psn,

    // NAK and error marker of a failure, pushed together
    input  wire                   fail_room,
    input  wire                   nak_room,
    output wire                   fail_push,
    output wire                   fail_nak,
    output wire [  `DN_QPN_W-1:0] fail_qpn,
    output wire [`DN_CSLOT_W-1:0] fail_cslot,
    output wire [  `DN_PSN_W-1:0] fail_psn,
    output wire [  `DN_CQS_W-1:0] fail_status,

    // QP error notices, errors of QPs already in ERROR, and the drop set
    input  wire                 s_qperr_valid,
    input  wire [`DN_QPN_W-1:0] s_qperr_qpn,
    output wire                 notice_psn_valid,
    output wire [`DN_PSN_W-1:0] notice_psn,
    output wire                 notice_rwqe_valid,
    output wire [`DN_IDX_W-1:0] notice_rwqe_index,
    input  wire                 s_known_valid,
    input  wire [`DN_QPN_W-1:0] s_known_qpn,
    output wire [`DN_QPN_W-1:0] alloc_qpn,
    input  wire                 alloc_known,

    // every write failure as it leaves the wait queue
    output wire                 record_valid,
    output wire [`DN_QPN_W-1:0] record_qpn,
    output wire [`DN_PSN_W-1:0] record_psn,

    // QP created, destroyed or moved to RESET
    input wire                 clear_valid,
    input wire [`DN_QPN_W-1:0] clear_qpn,

    // a failure found its queue full
    output reg lost
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam SEQ_W = `DN_WRNUM_W;
  localparam RWQE_W = 1 + `DN_IDX_W;
  localparam WRITE_W = RWQE_W + `DN_PSN_W + `DN_CSLOT_W;
  localparam WRITES = 128;
  localparam COUNT_W = 8;
  localparam RECORD_W = RWQE_W + `DN_QPN_W + `DN_PSN_W + `DN_CSLOT_W;

  // ==========================================================================
  // Packet of each write in flight
  // ==========================================================================
  // Host memory answers writes in issue order. Writes in flight and failures
  // waiting for an entry share one budget of WRITES, so neither queue can
  // overflow and a failure never finds its queue full.
  wire [  WRITE_W-1:0] write_head;
  // the bound checker reads the queue state
  /* verilator lint_off UNUSEDSIGNAL */
  wire                 write_head_valid;
  wire                 write_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [  COUNT_W-1:0] write_count;
  wire [  COUNT_W-1:0] wait_count;
  wire [COUNT_W+1-1:0] budget = {1'b0, write_count} + {1'b0, wait_count};

  assign write_room = write_ready & (budget < WRITES);

  dn_fifo #(
      .WIDTH(WRITE_W),
      .DEPTH(WRITES)
  ) u_write_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(write_first),
      .s_ready(write_ready),
      .s_data ({write_rwqe_valid, write_rwqe_index, write_psn, write_cslot}),
      .m_valid(write_head_valid),
      .m_ready(s_rsp_valid),
      .m_data (write_head),
      .count  (write_count)
  );

  // The response and the write count move in one cycle, so a failure is
  // registered with the count that includes it. The release stage reads its
  // completions against a count two cycles late, so the completions that
  // waited for a failed write are marked before any of them is ripe.
  // the user field's low bits carry nothing for the responder
  /* verilator lint_off UNUSEDSIGNAL */
  wire [19:0] rsp_user = s_rsp_data[`DN_WRDONE_USER];
  /* verilator lint_on UNUSEDSIGNAL */
  wire rsp_failed = s_rsp_valid & s_rsp_data[`DN_WRDONE_ERR] & rsp_user[`DN_WRUSER_QPV];

  reg new_valid_reg;
  reg [`DN_QPN_W-1:0] new_qpn_reg;
  reg [`DN_PSN_W-1:0] new_psn_reg;
  reg [`DN_CSLOT_W-1:0] new_cslot_reg;
  reg new_rwqe_valid_reg;
  reg [`DN_IDX_W-1:0] new_rwqe_index_reg;
  reg [SEQ_W-1:0] new_done_reg;

  always @(posedge clk) begin
    if (rst) begin
      new_valid_reg <= 1'b0;
    end else begin
      new_valid_reg <= rsp_failed;
    end
    new_qpn_reg <= rsp_user[`DN_WRUSER_QPN];
    {new_rwqe_valid_reg, new_rwqe_index_reg, new_psn_reg, new_cslot_reg} <= write_head;
    new_done_reg <= wr_done;
  end

  // ==========================================================================
  // Completion queue marks
  // ==========================================================================
  // Each completion queue slot is shadowed here. A new failure marks at once
  // every queued receive completion of its QP that waited for the failed
  // write. The first of them in queue order becomes the QP's error, unless
  // the QP already failed, and the others are dropped. No failure therefore
  // needs an entry to judge the head of the queue.
  reg     [    SLOTS-1:0] live_reg;
  reg     [    SLOTS-1:0] receive_reg;
  reg     [    SLOTS-1:0] failed_reg;
  reg     [    SLOTS-1:0] first_reg;
  reg     [`DN_QPN_W-1:0] slot_qpn_reg [0:SLOTS-1];
  reg     [    SEQ_W-1:0] slot_mark_reg[0:SLOTS-1];
  reg     [`DN_PSN_W-1:0] slot_psn_reg [0:SLOTS-1];
  reg     [   SLOT_W-1:0] push_slot_reg;
  reg     [   SLOT_W-1:0] pop_slot_reg;
  reg     [    SLOTS-1:0] waited;
  reg     [    SLOTS-1:0] earlier;
  reg     [    SEQ_W-1:0] lag;
  integer                 slot;

  // QP of the new failure already holds an entry
  wire                    new_held;

  always @* begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      lag = slot_mark_reg[slot] - new_done_reg;
      waited[slot] = live_reg[slot] & receive_reg[slot] & (slot_qpn_reg[slot] == new_qpn_reg) &
          ~lag[SEQ_W-1];
      earlier[slot] = live_reg[slot] & failed_reg[slot] & (slot_qpn_reg[slot] == new_qpn_reg);
    end
  end

  // a completion pushed in the failure's own cycle
  wire [SEQ_W-1:0] push_lag = cpl_push_mark - new_done_reg;
  wire push_match = new_valid_reg & cpl_push & (cpl_push_qpn == new_qpn_reg);
  wire push_waited = push_match & cpl_push_receive & ~push_lag[SEQ_W-1];
  wire already = new_held | (|earlier) | (push_match & cpl_push_failure);

  // first waited slot in queue order, from the head
  wire [SLOTS-1:0] from_head = {SLOTS{1'b1}} << pop_slot_reg;
  wire [SLOTS-1:0] late = waited & from_head;
  wire [SLOTS-1:0] order = (|late) ? late : waited;
  wire [SLOTS-1:0] lowest = order & (~order + 1'b1);
  wire [SLOTS-1:0] mark_first = (new_valid_reg & ~already) ? lowest : {SLOTS{1'b0}};
  wire [SLOTS-1:0] mark_failed = new_valid_reg ? waited : {SLOTS{1'b0}};
  wire push_first = cpl_push_failure | (push_waited & ~already & ~(|waited));
  wire push_failed = cpl_push_failure | push_waited;

  // The failure's own marker becomes the QP's error when no queued CQE
  // waited for the write. The SEND that issued the write has then released
  // no CQE, and its RQ WQE opens the QP's receive flush range, so the range's
  // first CQE is told to carry status 6.
  wire lone = ~already & ~(|waited) & ~push_waited;

  always @(posedge clk) begin
    if (rst) begin
      live_reg      <= {SLOTS{1'b0}};
      push_slot_reg <= {SLOT_W{1'b0}};
      pop_slot_reg  <= {SLOT_W{1'b0}};
    end else begin
      if (cpl_pop) begin
        live_reg[pop_slot_reg] <= 1'b0;
        pop_slot_reg           <= pop_slot_reg + 1'b1;
      end
      if (cpl_push) begin
        live_reg[push_slot_reg] <= 1'b1;
        push_slot_reg           <= push_slot_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      failed_reg <= {SLOTS{1'b0}};
      first_reg  <= {SLOTS{1'b0}};
    end else begin
      failed_reg <= failed_reg | mark_failed;
      first_reg  <= first_reg | mark_first;
      if (cpl_push) begin
        failed_reg[push_slot_reg] <= push_failed;
        first_reg[push_slot_reg]  <= push_first;
      end
    end
  end

  always @(posedge clk) begin
    if (cpl_push) begin
      receive_reg[push_slot_reg]   <= cpl_push_receive;
      slot_qpn_reg[push_slot_reg]  <= cpl_push_qpn;
      slot_mark_reg[push_slot_reg] <= cpl_push_mark;
      slot_psn_reg[push_slot_reg]  <= cpl_push_psn;
    end
  end

  assign head_failed  = failed_reg[pop_slot_reg];
  assign head_first   = first_reg[pop_slot_reg];
  assign head_receive = receive_reg[pop_slot_reg];
  assign head_psn     = slot_psn_reg[pop_slot_reg];

  // oldest receive completion of the QP, from the head
  reg [SLOTS-1:0] found;

  always @* begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      found[slot] = live_reg[slot] & receive_reg[slot] & (slot_qpn_reg[slot] == find_qpn) &
                    ~(find_skip_head & (slot[SLOT_W-1:0] == pop_slot_reg));
    end
  end

  wire [SLOTS-1:0] found_late = found & from_head;
  wire [SLOTS-1:0] found_order = (|found_late) ? found_late : found;
  wire [SLOTS-1:0] found_first = found_order & (~found_order + 1'b1);

  assign find_valid = |found;

  always @* begin
    find_psn = {`DN_PSN_W{1'b0}};
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (found_first[slot]) begin
        find_psn = slot_psn_reg[slot];
      end
    end
  end

  // ==========================================================================
  // Failures waiting for an entry
  // ==========================================================================
  // A failure of a QP that holds no entry waits here for its NAK and marker.
  // Releases are held meanwhile, so no completion of a waiting QP is queued
  // unmarked.
  wire                wait_push = new_valid_reg & ~new_held;
  wire                wait_valid;
  wire                wait_pop;
  wire                wait_room;
  wire [RECORD_W-1:0] wait_head;

  dn_fifo #(
      .WIDTH(RECORD_W),
      .DEPTH(WRITES)
  ) u_wait_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(wait_push),
      .s_ready(wait_room),
      .s_data ({new_rwqe_valid_reg & lone, new_rwqe_index_reg, new_qpn_reg, new_psn_reg,
                new_cslot_reg}),
      .m_valid(wait_valid),
      .m_ready(wait_pop),
      .m_data (wait_head),
      .count  (wait_count)
  );

  always @(posedge clk) begin
    if (rst) begin
      lost <= 1'b0;
    end else begin
      lost <= wait_push & ~wait_room;
    end
  end

  wire                   wait_rwqe_valid = wait_head[RECORD_W-1];
  wire [  `DN_IDX_W-1:0] wait_rwqe_index = wait_head[RECORD_W-2-:`DN_IDX_W];
  wire [  `DN_QPN_W-1:0] wait_qpn = wait_head[`DN_PSN_W+`DN_CSLOT_W+:`DN_QPN_W];
  wire [  `DN_PSN_W-1:0] wait_psn = wait_head[`DN_CSLOT_W+:`DN_PSN_W];
  wire [`DN_CSLOT_W-1:0] wait_cslot = wait_head[`DN_CSLOT_W-1:0];

  // one refused READ waits at a time, and staging waits for room
  reg                    refuse_valid_reg;
  reg  [  `DN_QPN_W-1:0] refuse_qpn_reg;
  wire                   refuse_take;
  wire                   refuse_done;

  assign s_refuse_ready = ~refuse_valid_reg & ~rst;
  assign refuse_take    = s_refuse_valid & s_refuse_ready;

  always @(posedge clk) begin
    if (rst) begin
      refuse_valid_reg <= 1'b0;
    end else if (refuse_take) begin
      refuse_valid_reg <= 1'b1;
    end else if (refuse_done) begin
      refuse_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (refuse_take) begin
      refuse_qpn_reg <= s_refuse_qpn;
    end
  end

  // ==========================================================================
  // Failed QPs
  // ==========================================================================
  // An entry drops the QP's later releases from its NAK and marker on. It is
  // freed once the release stage drops the QP itself or the QP's error is
  // settled elsewhere: a QP error notice, a command that creates, destroys
  // or resets the QP, or the completion engine's answer that the QP was
  // already in ERROR. The marker always reaches the completion engine, so
  // one of these always comes.
  reg     [    FAILS-1:0] valid_reg;
  reg     [    FAILS-1:0] noticed_reg;
  reg     [`DN_QPN_W-1:0] qpn_reg     [0:FAILS-1];
  reg     [    FAILS-1:0] psn_valid_reg;
  reg     [`DN_PSN_W-1:0] psn_reg     [0:FAILS-1];
  reg     [    FAILS-1:0] rwqe_valid_reg;
  reg     [`DN_IDX_W-1:0] rwqe_index_reg[0:FAILS-1];
  reg     [    FAILS-1:0] new_hit;
  reg     [    FAILS-1:0] release_hit;
  reg     [    FAILS-1:0] wait_hit;
  reg     [    FAILS-1:0] refuse_hit;
  reg     [    FAILS-1:0] notice_hit;
  reg     [    FAILS-1:0] known_hit;
  reg     [    FAILS-1:0] clear_hit;
  reg     [    FAILS-1:0] free_first;
  reg                     free_found;
  integer                 entry;

  always @* begin
    free_first = {FAILS{1'b0}};
    free_found = 1'b0;
    for (entry = 0; entry < FAILS; entry = entry + 1) begin
      new_hit[entry] = valid_reg[entry] & (qpn_reg[entry] == new_qpn_reg);
      release_hit[entry] = valid_reg[entry] & (qpn_reg[entry] == release_qpn);
      wait_hit[entry] = valid_reg[entry] & (qpn_reg[entry] == wait_qpn);
      refuse_hit[entry] = valid_reg[entry] & (qpn_reg[entry] == refuse_qpn_reg);
      notice_hit[entry] = valid_reg[entry] & (qpn_reg[entry] == s_qperr_qpn);
      known_hit[entry] = valid_reg[entry] & (qpn_reg[entry] == s_known_qpn);
      clear_hit[entry] = valid_reg[entry] & (qpn_reg[entry] == clear_qpn);
      if (!valid_reg[entry] && !free_found) begin
        free_first[entry] = 1'b1;
        free_found        = 1'b1;
      end
    end
  end

  assign new_held = |new_hit;

  // A waiting write failure goes first. A refused READ sends no NAK, since
  // staging has sent it, so it does not wait for the update queue.
  wire wait_merge = wait_valid & (|wait_hit);
  wire refuse_merge = refuse_valid_reg & (|refuse_hit);
  wire wait_go = wait_valid & ~(|wait_hit) & free_found & fail_room & nak_room;
  wire refuse_go = refuse_valid_reg & ~(|refuse_hit) & free_found & fail_room & ~wait_go;
  wire allocate = wait_go | refuse_go;

  assign alloc_qpn = wait_go ? wait_qpn : refuse_qpn_reg;

  assign wait_pop    = wait_merge | wait_go;
  assign refuse_done = refuse_merge | refuse_go;

  always @(posedge clk) begin
    if (rst) begin
      valid_reg   <= {FAILS{1'b0}};
      noticed_reg <= {FAILS{1'b0}};
    end else begin
      for (entry = 0; entry < FAILS; entry = entry + 1) begin
        if (valid_reg[entry] && noticed_reg[entry]) begin
          valid_reg[entry] <= 1'b0;
        end
        if ((s_qperr_valid && notice_hit[entry]) || (s_known_valid && known_hit[entry]) ||
            (clear_valid && clear_hit[entry])) begin
          noticed_reg[entry] <= 1'b1;
        end
        if (allocate && free_first[entry]) begin
          valid_reg[entry]   <= 1'b1;
          noticed_reg[entry] <= alloc_known;
        end
      end
    end
  end

  // Each entry keeps the PSN of its QP's latest failed write, which lies in
  // the QP's latest message with writes.
  always @(posedge clk) begin
    for (entry = 0; entry < FAILS; entry = entry + 1) begin
      if (allocate && free_first[entry]) begin
        qpn_reg[entry]        <= alloc_qpn;
        psn_valid_reg[entry]  <= wait_go;
        psn_reg[entry]        <= wait_psn;
        rwqe_valid_reg[entry] <= wait_go & wait_rwqe_valid;
        rwqe_index_reg[entry] <= wait_rwqe_index;
      end
      if (wait_merge && wait_hit[entry]) begin
        psn_valid_reg[entry] <= 1'b1;
        psn_reg[entry]       <= wait_psn;
      end
    end
  end

  // ==========================================================================
  // Failed PSNs and receive WQEs by QP
  // ==========================================================================
  reg                 release_psn_found;
  reg [`DN_PSN_W-1:0] release_psn_any;
  reg                 notice_psn_found;
  reg [`DN_PSN_W-1:0] notice_psn_any;
  reg                 notice_rwqe_found;
  reg [`DN_IDX_W-1:0] notice_rwqe_any;

  always @* begin
    release_psn_found = 1'b0;
    release_psn_any   = {`DN_PSN_W{1'b0}};
    notice_psn_found  = 1'b0;
    notice_psn_any    = {`DN_PSN_W{1'b0}};
    notice_rwqe_found = 1'b0;
    notice_rwqe_any   = {`DN_IDX_W{1'b0}};
    for (entry = 0; entry < FAILS; entry = entry + 1) begin
      if (release_hit[entry] && psn_valid_reg[entry]) begin
        release_psn_found = 1'b1;
        release_psn_any   = psn_reg[entry];
      end
      if (notice_hit[entry] && psn_valid_reg[entry]) begin
        notice_psn_found = 1'b1;
        notice_psn_any   = psn_reg[entry];
      end
      if (notice_hit[entry] && rwqe_valid_reg[entry]) begin
        notice_rwqe_found = 1'b1;
        notice_rwqe_any   = rwqe_index_reg[entry];
      end
    end
  end

  assign release_psn_valid = release_psn_found;
  assign release_psn       = release_psn_any;
  assign notice_psn_valid  = notice_psn_found;
  assign notice_psn        = notice_psn_any;
  assign notice_rwqe_valid = notice_rwqe_found;
  assign notice_rwqe_index = notice_rwqe_any;
  assign record_valid      = wait_pop;
  assign record_qpn        = wait_qpn;
  assign record_psn        = wait_psn;

  assign release_failed = |release_hit;
  assign hold           = new_valid_reg | wait_valid | refuse_valid_reg;
  assign fail_push      = allocate;
  assign fail_nak       = wait_go;
  assign fail_qpn       = alloc_qpn;
  assign fail_cslot     = wait_cslot;
  assign fail_psn       = wait_psn;
  assign fail_status    = wait_go ? `DN_CQS_LOC_ACCESS_ERR : `DN_CQS_REM_ACCESS_ERR;

endmodule
