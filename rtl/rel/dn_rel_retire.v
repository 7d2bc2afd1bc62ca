// ----------------------------------------------------------------------------
// dn_rel_retire.v
// WQE lists, retirement in post order, scheduler commands
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_rel_retire (
    input wire clk,
    input wire rst,

    // retire requests from the event stage, in event order
    input  wire                    s_req_valid,
    output wire                    s_req_ready,
    input  wire [`DN_RELREQ_W-1:0] s_req_data,

    // WQE errors back to the event stage
    output wire                   stop_valid,
    input  wire                   stop_room,
    output wire [`DN_CSLOT_W-1:0] stop_cslot,

    // retirements to the hold queue
    output wire                  hold_valid,
    input  wire                  hold_room,
    output reg  [`DN_RCMD_W-1:0] hold_rcmd,
    output reg  [ `DN_CPL_W-1:0] hold_cpl,
    output wire                  hold_cpl_valid,
    output wire                  hold_error,
    output wire                  hold_wait,
    output wire                  hold_credit,
    input  wire                  notice_room,

    // marker jobs of retired READs and atomics
    output wire          marker_valid,
    input  wire          marker_room,

    // rewind, advance, pause and resume commands
    output wire                  m_cmd_valid,
    input  wire                  m_cmd_ready,
    output reg  [`DN_RCMD_W-1:0] m_cmd_data,

    // dynamic context fields
    input  wire                     s_dynfill_valid,
    input  wire [`DN_DYNFILL_W-1:0] s_dynfill_data,
    input  wire                     s_dyngather_valid,
    input  wire [`DN_SLOTREQ_W-1:0] s_dyngather_data,
    output reg  [`DN_QPC_DYN_W-1:0] gather_part,

    // WQE of a request packet whose payload read failed
    input wire                   s_rdfail_valid,
    input wire [`DN_WSLOT_W-1:0] s_rdfail_data
);

  localparam CW = `DN_CSLOT_W;
  localparam WW = `DN_WSLOT_W;

  // ==========================================================================
  // Sizes and layouts
  // ==========================================================================
  localparam CSLOTS = `DN_CSLOTS;
  localparam WSLOTS = `DN_WSLOTS;
  localparam PW = `DN_PSN_W;
  localparam REQ_W = `DN_RELREQ_W;

  // per-QP list word
  localparam L_HEAD = 0;
  localparam L_TAIL = L_HEAD + WW;
  localparam L_COUNT = L_TAIL + WW;
  localparam L_RETIRE = L_COUNT + WW + 1;
  localparam L_OUTST = L_RETIRE + 16;
  localparam L_STOPPED = L_OUTST + 8;
  localparam L_QPN = L_STOPPED + 1;
  localparam L_SCQN = L_QPN + `DN_QPN_W;
  localparam L_PEND = L_SCQN + `DN_CQN_W;
  localparam L_PSTATUS = L_PEND + 1;
  localparam L_W = L_PSTATUS + 8;

  // per-WQE record
  localparam W_INDEX = 0;
  localparam W_FIRST = 16;
  localparam W_LAST = W_FIRST + PW;
  localparam W_OP = W_LAST + PW;
  localparam W_SIGNALED = W_OP + `DN_WOP_W;
  localparam W_FLUSHED = W_SIGNALED + 1;
  localparam W_ERROR = W_FLUSHED + 1;
  localparam W_LENGTH = W_ERROR + 8;
  localparam W_W = W_LENGTH + `DN_LEN_W;

  // command bundle: four kinds, then QPN, slot, PSN and WQE slot
  localparam B_W = 4 + `DN_QPN_W + CW + PW + WW;

  function older;
    input [PW-1:0] a;
    input [PW-1:0] b;
    reg [PW-1:0] difference;
    begin
      difference = a - b;
      older = difference[PW-1];
    end
  endfunction

  function is_read_op;
    input [`DN_WOP_W-1:0] op;
    begin
      is_read_op = (op == `DN_WOP_READ) | (op == `DN_WOP_CMP_SWAP) | (op == `DN_WOP_FETCH_ADD);
    end
  endfunction

  // ==========================================================================
  // List RAM with bypass
  // ==========================================================================
  wire [CW-1:0] fill_cslot = s_dynfill_data[`DN_DYNFILL_CSLOT];
  // other units own the rest of the dynamic half
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`DN_QPC_DYN_W-1:0] fill_dyn = s_dynfill_data[`DN_DYNFILL_DATA];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CW-1:0] gather_cslot = s_dyngather_data[CW-1:0];
  reg [L_W-1:0] fill_word;

  always @* begin
    fill_word              = {L_W{1'b0}};
    fill_word[L_RETIRE+:16] = fill_dyn[`DN_DYN_SQ_RETIRE];
    fill_word[L_OUTST+:8]   = fill_dyn[`DN_DYN_RD_OUTST];
  end

  wire load;
  wire step_final;
  reg [CW-1:0] s_cslot_reg;
  reg [L_W-1:0] s_list;
  reg [L_W-1:0] s_list_next;
  reg s_stale_reg;
  wire [CW-1:0] req_cslot = s_req_data[`DN_RELREQ_CSLOT];

  // A fill takes the write port first, so a final step waits a cycle.
  wire list_write = step_final & ~s_stale_reg & ~(s_dynfill_valid & (fill_cslot == s_cslot_reg));
  wire l_wr_en = s_dynfill_valid | list_write;
  wire [CW-1:0] l_wr_addr = s_dynfill_valid ? fill_cslot : s_cslot_reg;
  wire [L_W-1:0] l_wr_data = s_dynfill_valid ? fill_word : s_list_next;
  wire l_rd_en = load | s_dyngather_valid;
  wire [CW-1:0] l_rd_addr = s_dyngather_valid ? gather_cslot : req_cslot;
  wire [L_W-1:0] l_view;

  dn_rel_ram #(
      .DEPTH(CSLOTS),
      .WIDTH(L_W)
  ) u_list_ram (
      .clk    (clk),
      .rst    (rst),
      .wr_en  (l_wr_en),
      .wr_addr(l_wr_addr),
      .wr_data(l_wr_data),
      .rd_en  (l_rd_en),
      .rd_addr(l_rd_addr),
      .rd_data(l_view)
  );

  // ==========================================================================
  // Gather, fixed latency
  // ==========================================================================
  reg gather_1_reg;

  always @(posedge clk) begin
    if (rst) begin
      gather_1_reg <= 1'b0;
    end else begin
      gather_1_reg <= s_dyngather_valid;
    end
  end

  always @(posedge clk) begin
    if (gather_1_reg) begin
      gather_part                    <= {`DN_QPC_DYN_W{1'b0}};
      gather_part[`DN_DYN_SQ_RETIRE] <= l_view[L_RETIRE+:16];
      gather_part[`DN_DYN_RD_OUTST]  <= l_view[L_OUTST+:8];
    end
  end

  // ==========================================================================
  // Head stage: append, read the head record
  // ==========================================================================
  reg h_valid_reg;
  reg h_first_reg;
  reg h_stale_reg;
  reg [REQ_W-1:0] h_req_reg;
  reg [L_W-1:0] h_hold_reg;
  reg s_valid_reg;
  wire head_go;

  wire [L_W-1:0] h_list_in = h_first_reg ? l_view : h_hold_reg;
  wire [CW-1:0] h_cslot = h_req_reg[`DN_RELREQ_CSLOT];
  wire h_append = h_req_reg[`DN_RELREQ_APPEND];
  wire [WW-1:0] h_wslot = h_req_reg[`DN_RELREQ_WSLOT];
  wire [WW:0] h_count_in = h_list_in[L_COUNT+:WW+1];
  wire [WW-1:0] h_tail_in = h_list_in[L_TAIL+:WW];
  wire h_empty_in = (h_count_in == {(WW + 1) {1'b0}});

  // A WQE whose later packet fails its key check after its first packet
  // left is named again by a failed range in its own slot. The range takes
  // the error into the record the list already holds, so the WQE completes
  // once, with the error, when it reaches the head.
  wire h_merge = h_append & ~h_empty_in & (h_wslot == h_tail_in) &
                 (h_req_reg[`DN_RELREQ_ERROR] != 8'd0);

  wire [W_W-1:0] append_record = {
    h_req_reg[`DN_RELREQ_LENGTH],
    h_req_reg[`DN_RELREQ_ERROR],
    h_req_reg[`DN_RELREQ_FLUSHED],
    h_req_reg[`DN_RELREQ_SIGNALED],
    h_req_reg[`DN_RELREQ_OP],
    h_req_reg[`DN_RELREQ_LAST],
    h_req_reg[`DN_RELREQ_FIRST],
    h_req_reg[`DN_RELREQ_INDEX]
  };

  reg [L_W-1:0] h_list;

  always @* begin
    h_list = h_list_in;
    if (h_append && !h_merge) begin
      h_list[L_TAIL+:WW]     = h_wslot;
      h_list[L_COUNT+:WW+1]  = h_count_in + {{WW{1'b0}}, 1'b1};
      h_list[L_QPN+:`DN_QPN_W] = h_req_reg[`DN_RELREQ_QPN];
      h_list[L_SCQN+:`DN_CQN_W] = h_req_reg[`DN_RELREQ_SCQN];
      if (h_empty_in) begin
        h_list[L_HEAD+:WW] = h_wslot;
      end
      if (is_read_op(h_req_reg[`DN_RELREQ_OP])) begin
        h_list[L_OUTST+:8] = h_list_in[L_OUTST+:8] + 8'd1;
      end
    end
  end

  // The head record is written in this cycle when the list was empty, and
  // the head's link when it held one WQE, so both are taken from the
  // request rather than from the RAMs.
  wire h_one_in = (h_count_in == {{WW{1'b0}}, 1'b1});
  wire h_record_bypass = h_append & (h_empty_in | (h_merge & h_one_in));
  wire h_link_bypass = h_append & ~h_merge & h_one_in;

  // ==========================================================================
  // WQE records and links
  // ==========================================================================
  wire step_read;
  wire [WW-1:0] step_read_slot;
  wire [W_W-1:0] w_rdata;
  wire [WW-1:0] n_rdata;
  wire record_read = (head_go | step_read) & ~rst;
  wire [WW-1:0] record_slot = step_read ? step_read_slot : h_list[L_HEAD+:WW];

  dn_ram_1r1w #(
      .DEPTH(WSLOTS),
      .WIDTH(W_W)
  ) u_wqe_ram (
      .clk    (clk),
      .wr_en  (head_go & h_append & ~rst),
      .wr_addr(h_wslot),
      .wr_data(append_record),
      .rd_en  (record_read),
      .rd_addr(record_slot),
      .rd_data(w_rdata)
  );

  dn_ram_1r1w #(
      .DEPTH(WSLOTS),
      .WIDTH(WW)
  ) u_next_ram (
      .clk    (clk),
      .wr_en  (head_go & h_append & ~h_empty_in & ~h_merge & ~rst),
      .wr_addr(h_tail_in),
      .wr_data(h_wslot),
      .rd_en  (record_read),
      .rd_addr(record_slot),
      .rd_data(n_rdata)
  );

  // ==========================================================================
  // Step stage: retire from the head while the request allows
  // ==========================================================================
  // the append fields and the slot are used in the head stage
  /* verilator lint_off UNUSEDSIGNAL */
  reg [REQ_W-1:0] s_req_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg s_bypass_reg;
  reg s_link_bypass_reg;
  reg s_forced_reg;
  reg s_found_empty_reg;
  reg [W_W-1:0] s_record_reg;

  wire [W_W-1:0] record = s_bypass_reg ? s_record_reg : w_rdata;
  wire [WW-1:0] record_next = s_link_bypass_reg ? s_req_reg[`DN_RELREQ_WSLOT] : n_rdata;
  wire [PW-1:0] rec_last = record[W_LAST+:PW];
  wire [`DN_WOP_W-1:0] rec_op = record[W_OP+:`DN_WOP_W];
  wire rec_signaled = record[W_SIGNALED];
  wire rec_flushed = record[W_FLUSHED];
  wire [7:0] rec_error = record[W_ERROR+:8];
  wire rec_read = is_read_op(rec_op);

  wire [WW:0] s_count = s_list[L_COUNT+:WW+1];
  wire [WW-1:0] s_head = s_list[L_HEAD+:WW];
  wire s_any = (s_count != {(WW + 1) {1'b0}});
  wire s_one = (s_count == {{WW{1'b0}}, 1'b1});
  wire [PW-1:0] s_una = s_req_reg[`DN_RELREQ_UNA];
  // An advance on an append that una has passed goes to the end of the
  // appended range, and one on a range that una has entered goes to una.
  wire s_passed = s_req_reg[`DN_RELREQ_APPEND] & older(s_req_reg[`DN_RELREQ_LAST], s_una);
  wire s_release = s_req_reg[`DN_RELREQ_RELEASE];
  wire s_refetch = s_req_reg[`DN_RELREQ_REFETCH];

  // A rewind or advance that finds the list empty would name a slot that an
  // earlier request retired and that may hold another QP's WQE by now. The
  // scheduler has not reached una in that case, so the command is left out,
  // and the next range appended takes an advance to una instead.
  wire [3:0] s_cmds = {
    s_req_reg[`DN_RELREQ_RESUME],
    s_req_reg[`DN_RELREQ_PAUSE],
    s_req_reg[`DN_RELREQ_REWIND] & ~s_found_empty_reg,
    s_req_reg[`DN_RELREQ_ADVANCE] & ~s_found_empty_reg
  };

  // WQE slots whose payload read failed
  reg [WSLOTS-1:0] read_failed_reg;
  wire head_read_failed = read_failed_reg[s_head];

  reg step_retire;
  reg step_drop;
  reg step_error;
  reg step_stop;
  reg [7:0] step_status;

  // A release drops every WQE of the list without a completion. An error
  // left pending by a refetch takes the first WQE appended after it.
  always @* begin
    step_retire = 1'b0;
    step_drop   = 1'b0;
    step_error  = 1'b0;
    step_stop   = 1'b0;
    step_status = `DN_CQS_SUCCESS;
    if (s_any && !s_refetch) begin
      if (s_release) begin
        step_retire = 1'b1;
        step_drop   = 1'b1;
      end else if (s_list[L_PEND]) begin
        step_retire = 1'b1;
        step_error  = 1'b1;
        step_status = s_list[L_PSTATUS+:8];
      end else if (s_req_reg[`DN_RELREQ_FLUSH] || rec_flushed) begin
        step_retire = 1'b1;
        step_status = head_read_failed ? `DN_CQS_LOC_ACCESS_ERR : `DN_CQS_WR_FLUSH_ERR;
      end else if (s_list[L_STOPPED]) begin
        step_retire = 1'b0;
      end else if (rec_error != 8'd0) begin
        step_retire = 1'b1;
        step_error  = 1'b1;
        step_stop   = 1'b1;
        step_status = rec_error;
      end else if (older(rec_last, s_una)) begin
        step_retire = 1'b1;
      end else if (s_req_reg[`DN_RELREQ_FORCE] && !s_forced_reg) begin
        step_retire = 1'b1;
        step_error  = 1'b1;
        step_status = s_req_reg[`DN_RELREQ_STATUS];
      end
    end
  end

  // The request ends when nothing more retires or the list empties. Its
  // commands name the head, which is the WQE holding una or, in an empty
  // list, the last one retired. They are queued no later than that
  // WQE's RETIRE, so the scheduler reads the slot before it frees it.
  wire cmd_room;
  wire empties = step_retire & s_one;

  // While refetched ranges are still on their way, an acknowledgement can
  // take una past the end of the last WQE in the list. A command that
  // empties the list then goes to the end of the WQE it names, because the
  // scheduler starts that WQE's successor at the command's PSN. The
  // successor's range takes the advance to una as it is appended.
  wire [PW-1:0] rec_end = rec_last + {{(PW - 1) {1'b0}}, 1'b1};
  wire rec_sends = ~rec_flushed & (rec_error == 8'd0);
  wire s_beyond = empties & rec_sends & older(rec_end, s_una);
  wire [PW-1:0] s_cmd_psn = s_passed ? s_req_reg[`DN_RELREQ_LAST] + {{(PW - 1) {1'b0}}, 1'b1} :
                            s_beyond ? rec_end : s_una;
  wire ends = ~step_retire | empties;
  wire need_cmd = ends & (s_cmds != 4'd0);
  wire notice = ends & s_refetch;
  wire hold_push = step_retire | notice;
  wire marker_need = step_retire & rec_read & ~step_drop;
  wire step_room = (~hold_push | (hold_room & (~marker_need | marker_room) & (~step_stop |
                   stop_room))) & (~notice | notice_room) & (~need_cmd | cmd_room);
  wire step_fire = s_valid_reg & step_room & ~(ends & s_dynfill_valid & ~s_stale_reg &
                   (fill_cslot != s_cslot_reg));

  assign step_final = step_fire & ends;
  assign step_read = step_fire & ~ends;
  assign step_read_slot = record_next;

  // list word after this step; the last WQE stays the head of an empty list

  always @* begin
    s_list_next = s_list;
    if (step_retire) begin
      if (!s_one) begin
        s_list_next[L_HEAD+:WW] = record_next;
      end
      s_list_next[L_COUNT+:WW+1] = s_count - {{WW{1'b0}}, 1'b1};
      if (!step_drop) begin
        s_list_next[L_RETIRE+:16] = s_list[L_RETIRE+:16] + 16'd1;
        s_list_next[L_PEND]       = 1'b0;
      end
      if (rec_read) begin
        s_list_next[L_OUTST+:8] = s_list[L_OUTST+:8] - 8'd1;
      end
      if (step_error) begin
        s_list_next[L_STOPPED] = 1'b1;
      end
    end
    if (ends && s_req_reg[`DN_RELREQ_EMPTY] && !s_any && s_req_reg[`DN_RELREQ_FORCE]) begin
      s_list_next[L_PEND]        = 1'b1;
      s_list_next[L_PSTATUS+:8]  = s_req_reg[`DN_RELREQ_STATUS];
    end
  end

  // The payload read error has moved the QP to ERROR by the completion
  // engine, so the WQE is found here as its QP flushes. A retirement clears
  // the slot's mark and wins over a mark in the same cycle.
  always @(posedge clk) begin
    if (rst) begin
      read_failed_reg <= {WSLOTS{1'b0}};
    end else begin
      if (s_rdfail_valid) begin
        read_failed_reg[s_rdfail_data] <= 1'b1;
      end
      if (step_fire && step_retire) begin
        read_failed_reg[s_head] <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Hold entry, marker, stop notice
  // ==========================================================================
  assign hold_valid     = step_fire & hold_push;
  assign hold_cpl_valid = step_retire & ~step_drop & ~step_error &
                          (rec_signaled | (step_status != 8'd0));
  assign hold_error     = step_error;
  assign hold_wait      = marker_need;
  // A READ or atomic dropped by a release or as stale was counted against
  // the QP's READ credit at its commit, so its drop returns the credit.
  assign hold_credit    = step_retire & step_drop & rec_read & ~rec_flushed & (rec_error == 8'd0);
  assign marker_valid   = step_fire & marker_need;
  assign stop_valid     = step_fire & step_retire & step_stop;
  assign stop_cslot     = s_cslot_reg;

  always @* begin
    hold_rcmd                    = {`DN_RCMD_W{1'b0}};
    hold_rcmd[`DN_RCMD_KIND]     = notice ? `DN_RCMDK_REFETCH : `DN_RCMDK_RETIRE;
    hold_rcmd[`DN_RCMD_QPN]      = s_list[L_QPN+:`DN_QPN_W];
    hold_rcmd[`DN_RCMD_CSLOT]    = s_cslot_reg;
    hold_rcmd[`DN_RCMD_PSN]      = step_drop ? record[W_FIRST+:PW] : s_una;
    hold_rcmd[`DN_RCMD_WSLOT]    = s_head;
    hold_rcmd[`DN_RCMD_INDEX]    = s_list[L_RETIRE+:16];
    hold_rcmd[`DN_RCMD_FAIL]     = s_req_reg[`DN_RELREQ_FORCE];
    hold_rcmd[`DN_RCMD_DROP]     = step_drop;
    hold_rcmd[`DN_RCMD_RGEN]     = s_req_reg[`DN_RELREQ_RGEN];
    hold_cpl                     = {`DN_CPL_W{1'b0}};
    hold_cpl[`DN_CPL_QPN]        = s_list[L_QPN+:`DN_QPN_W];
    hold_cpl[`DN_CPL_CQN]        = s_list[L_SCQN+:`DN_CQN_W];
    hold_cpl[`DN_CPL_OPCODE]     = rec_op;
    hold_cpl[`DN_CPL_STATUS]     = step_status;
    hold_cpl[`DN_CPL_INDEX]      = record[W_INDEX+:16];
    hold_cpl[`DN_CPL_FLAGS]      = 8'd1 << `DN_CQEF_SEND;
    hold_cpl[`DN_CPL_BYTE_LEN]   = (rec_op == `DN_WOP_READ) ? record[W_LENGTH+:`DN_LEN_W] :
                                   {`DN_LEN_W{1'b0}};
  end

  // ==========================================================================
  // Stage control
  // ==========================================================================
  // A request may load behind one of the same QP only in the cycle that
  // one writes its list back, which the bypass then covers.
  wire h_leaves = head_go;
  wire s_frees = ~s_valid_reg | step_final;

  assign head_go = h_valid_reg & s_frees;
  assign load = s_req_valid & ~s_dyngather_valid & ~rst & (~h_valid_reg | h_leaves) &
                ~(h_valid_reg & (h_cslot == req_cslot)) &
                ~(s_valid_reg & (s_cslot_reg == req_cslot) & ~list_write);
  assign s_req_ready = load;

  always @(posedge clk) begin
    if (rst) begin
      h_valid_reg <= 1'b0;
      h_first_reg <= 1'b0;
      s_valid_reg <= 1'b0;
    end else begin
      h_first_reg <= load;
      if (load) begin
        h_valid_reg <= 1'b1;
      end else if (head_go) begin
        h_valid_reg <= 1'b0;
      end
      if (head_go) begin
        s_valid_reg <= 1'b1;
      end else if (step_final) begin
        s_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (load) begin
      h_req_reg   <= s_req_data;
      h_stale_reg <= 1'b0;
    end else if (s_dynfill_valid && fill_cslot == h_cslot) begin
      h_stale_reg <= 1'b1;
    end
    if (h_first_reg) begin
      h_hold_reg <= l_view;
    end
  end

  always @(posedge clk) begin
    if (head_go) begin
      s_req_reg             <= h_req_reg;
      s_cslot_reg           <= h_cslot;
      s_list                <= h_list;
      s_stale_reg           <= h_stale_reg | (s_dynfill_valid & (fill_cslot == h_cslot));
      s_bypass_reg          <= h_record_bypass;
      s_link_bypass_reg     <= h_link_bypass;
      s_record_reg          <= append_record;
      s_forced_reg          <= 1'b0;
      s_found_empty_reg     <= h_empty_in & ~h_append;
    end else begin
      if (s_valid_reg && s_dynfill_valid && fill_cslot == s_cslot_reg) begin
        s_stale_reg <= 1'b1;
      end
      if (step_fire && step_retire) begin
        s_bypass_reg      <= 1'b0;
        s_link_bypass_reg <= 1'b0;
        s_list            <= s_list_next;
        if (step_error && !step_stop) begin
          s_forced_reg <= 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Command bundles, sent one command at a time
  // ==========================================================================
  reg [B_W-1:0] bundle_in;

  always @* begin
    bundle_in = {s_cmds, s_list[L_QPN+:`DN_QPN_W], s_cslot_reg, s_cmd_psn, s_head};
  end

  wire bundle_valid;
  wire bundle_pop;
  wire [B_W-1:0] bundle;

  dn_fifo #(
      .WIDTH(B_W),
      .DEPTH(4)
  ) u_bundle_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(step_fire & need_cmd),
      .s_ready(cmd_room),
      .s_data (bundle_in),
      .m_valid(bundle_valid),
      .m_ready(bundle_pop),
      .m_data (bundle),
      /* verilator lint_off PINCONNECTEMPTY */
      .count  ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // kinds go out as advance, rewind, pause, resume
  reg [3:0] sent_reg;
  wire [3:0] left = bundle[B_W-1-:4] & ~sent_reg;
  wire [3:0] pick = left & (~left + 4'd1);
  wire cmd_fire = m_cmd_valid & m_cmd_ready;

  assign m_cmd_valid = bundle_valid & (left != 4'd0);
  assign bundle_pop  = bundle_valid & ((left == 4'd0) | (cmd_fire & (left == pick)));

  always @(posedge clk) begin
    if (rst) begin
      sent_reg <= 4'd0;
    end else if (bundle_pop) begin
      sent_reg <= 4'd0;
    end else if (cmd_fire) begin
      sent_reg <= sent_reg | pick;
    end
  end

  always @* begin
    m_cmd_data                 = {`DN_RCMD_W{1'b0}};
    m_cmd_data[`DN_RCMD_QPN]   = bundle[WW+PW+CW+:`DN_QPN_W];
    m_cmd_data[`DN_RCMD_CSLOT] = bundle[WW+PW+:CW];
    m_cmd_data[`DN_RCMD_PSN]   = bundle[WW+:PW];
    m_cmd_data[`DN_RCMD_WSLOT] = bundle[WW-1:0];
    case (pick)
      4'b0001: m_cmd_data[`DN_RCMD_KIND] = `DN_RCMDK_ACK_ADVANCE;
      4'b0010: m_cmd_data[`DN_RCMD_KIND] = `DN_RCMDK_REWIND;
      4'b0100: m_cmd_data[`DN_RCMD_KIND] = `DN_RCMDK_PAUSE;
      default: m_cmd_data[`DN_RCMD_KIND] = `DN_RCMDK_RESUME;
    endcase
  end

endmodule
