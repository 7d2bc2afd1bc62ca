// ----------------------------------------------------------------------------
// dn_rxp_window.v
// Pre-commit park list and context lookups
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_rxp_window #(
    parameter ENTRIES = 256,
    parameter ENTRY_W = 8
) (
    input wire clk,
    input wire rst,

    // stored frame start
    input wire                    s_start_valid,
    input wire [`DN_RX_PID_W-1:0] s_start_pid,
    input wire [   `DN_QPN_W-1:0] s_start_qpn,
    input wire                    s_start_response,
    input wire                    s_start_refused,

    // stored frame end, ICRC checked
    input wire                    s_end_valid,
    input wire [`DN_RX_PID_W-1:0] s_end_pid,
    input wire                    s_end_parked,
    input wire [             2:0] s_end_drop,

    // frame dropped at its end, and freed there when it was never parked
    output reg                    m_drop_valid,
    output reg                    m_drop_free,
    output reg [`DN_RX_PID_W-1:0] m_drop_pid,
    output reg [             2:0] m_drop_kind,

    // end result of a parked packet
    input  wire [`DN_RX_PID_W-1:0] verdict_pid,
    output wire                    verdict_checked,
    output wire                    verdict_bad,

    // context lookup
    output reg                     m_rctx_valid,
    input  wire                    m_rctx_ready,
    output wire [`DN_CTXREQ_W-1:0] m_rctx_data,
    input  wire                    s_rctx_rsp_valid,
    input  wire [`DN_CTXRSP_W-1:0] s_rctx_rsp_data,

    // packet to the commit stage
    output reg                     m_pick_valid,
    input  wire                    m_pick_ready,
    output reg  [`DN_RX_PID_W-1:0] m_pick_pid,
    output reg  [   `DN_QPN_W-1:0] m_pick_qpn,
    output reg                     m_pick_response,
    output reg  [             1:0] m_pick_status,
    output reg  [   `DN_QPS_W-1:0] m_pick_state,
    output reg  [ `DN_CSLOT_W-1:0] m_pick_cslot,
    output reg  [             2:0] m_pick_pmtu,
    output reg  [             7:0] m_pick_flags,
    output reg  [  `DN_SRQN_W-1:0] m_pick_srqn,
    output reg  [             4:0] m_pick_min_rnr,
    output reg                     m_pick_refused,
    output reg                     m_pick_checked,
    output reg                     m_pick_bad
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam DROP_NONE = 3'd0;
  localparam TAG_W = 8;
  localparam INFO_W = `DN_QPN_W + 2;
  localparam CTX_W = 2 + `DN_QPS_W + `DN_CSLOT_W + 3 + 8 + `DN_SRQN_W + 5;

  // ==========================================================================
  // Entry state
  // ==========================================================================
  // An entry is named by the packet's first RX cell, which the packet holds
  // until after its commit, so every stored packet has an entry of its own.
  reg     [  ENTRIES-1:0] valid_reg;
  reg     [  ENTRIES-1:0] head_reg;
  reg     [  ENTRIES-1:0] tail_reg;
  reg     [  ENTRIES-1:0] next_valid_reg;
  reg     [  ENTRIES-1:0] pending_reg;
  reg     [  ENTRIES-1:0] ready_reg;
  reg     [  ENTRIES-1:0] response_reg;
  reg     [  ENTRIES-1:0] checked_reg;
  reg     [  ENTRIES-1:0] bad_reg;
  reg     [`DN_QPN_W-1:0] qpn_reg        [0:ENTRIES-1];

  integer                 i;

  // ==========================================================================
  // Insertion at the tail of the QP's list
  // ==========================================================================
  reg     [  ENTRIES-1:0] tail_match;
  reg     [  ENTRY_W-1:0] tail_entry;

  always @* begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      tail_match[i] = tail_reg[i] && (qpn_reg[i] == s_start_qpn);
    end
  end

  always @* begin
    tail_entry = {ENTRY_W{1'b0}};
    for (i = 0; i < ENTRIES; i = i + 1) begin
      tail_entry = tail_entry | (i[ENTRY_W-1:0] & {ENTRY_W{tail_match[i]}});
    end
  end

  wire               insert = s_start_valid;
  wire [ENTRY_W-1:0] insert_entry = s_start_pid[ENTRY_W-1:0];
  wire               tail_found = (tail_match != {ENTRIES{1'b0}});

  // ==========================================================================
  // Frame end
  // ==========================================================================
  // A parked packet is marked checked at its frame end, and bad when the
  // frame is to be dropped. It then leaves the list in its turn, and the
  // commit stage frees it.
  wire               end_bad = s_end_drop != DROP_NONE;
  wire               verdict = s_end_valid & s_end_parked;
  wire [ENTRY_W-1:0] verdict_entry = s_end_pid[ENTRY_W-1:0];

  always @(posedge clk) begin
    if (rst) begin
      m_drop_valid <= 1'b0;
      m_drop_free  <= 1'b0;
    end else begin
      m_drop_valid <= s_end_valid & end_bad;
      m_drop_free  <= s_end_valid & ~s_end_parked;
    end
  end

  always @(posedge clk) begin
    m_drop_pid  <= s_end_pid;
    m_drop_kind <= s_end_drop;
  end

  assign verdict_checked = checked_reg[verdict_pid[ENTRY_W-1:0]];
  assign verdict_bad = checked_reg[verdict_pid[ENTRY_W-1:0]] & bad_reg[verdict_pid[ENTRY_W-1:0]];

  // ==========================================================================
  // Pick of a QP's oldest packet with its context
  // ==========================================================================
  // A pick reads the entry's records in the cycle it is made and hands them
  // over two cycles later, so a pick is made only when the hand-over register
  // will be free by then.
  reg                read_valid_reg;
  reg  [ENTRY_W-1:0] read_entry_reg;
  reg                read_next_reg;
  reg                read_checked_reg;
  reg                read_bad_reg;
  wire               pick_fire = m_pick_valid & m_pick_ready;
  wire               pick_room = ~read_valid_reg & (~m_pick_valid | pick_fire);
  wire [ENTRIES-1:0] pick_ready_head = valid_reg & head_reg & ready_reg;
  wire               checked_found;
  wire [ENTRY_W-1:0] checked_entry;
  wire               early_found;
  wire [ENTRY_W-1:0] early_entry;
  wire               pick_found = checked_found | early_found;
  wire [ENTRY_W-1:0] pick_entry = checked_found ? checked_entry : early_entry;
  wire               pick = pick_found & pick_room;

  // Checked packets go first. A response may also leave before its frame
  // end, because the commit stage changes no state for it and holds it until
  // the end is checked. Requests wait for the check.
  dn_rxp_arb #(
      .N(ENTRIES)
  ) u_pick_arb (
      .clk        (clk),
      .rst        (rst),
      .request    (pick_ready_head & checked_reg),
      .advance    (pick & checked_found),
      .grant_index(checked_entry),
      .grant_valid(checked_found)
  );

  dn_rxp_arb #(
      .N(ENTRIES)
  ) u_early_arb (
      .clk        (clk),
      .rst        (rst),
      .request    (pick_ready_head & response_reg & ~checked_reg),
      .advance    (pick & ~checked_found),
      .grant_index(early_entry),
      .grant_valid(early_found)
  );

  // A pick that empties the list in the cycle of an insert to it leaves the
  // inserted entry alone in the list, so it becomes the head. The link
  // written into the picked entry is never followed.
  wire               pick_tail = pick & tail_reg[pick_entry];
  wire               pick_takes_tail = pick_tail & tail_match[pick_entry];
  wire               insert_head = ~tail_found | pick_takes_tail;
  wire               insert_links = insert & tail_found;
  wire               pick_has_next = next_valid_reg[pick_entry];

  // successor pointers
  wire [ENTRY_W-1:0] next_entry;

  dn_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH(ENTRY_W)
  ) u_next_ram (
      .clk    (clk),
      .wr_en  (insert_links),
      .wr_addr(tail_entry),
      .wr_data(insert_entry),
      .rd_en  (pick),
      .rd_addr(pick_entry),
      .rd_data(next_entry)
  );

  always @(posedge clk) begin
    if (rst) begin
      read_valid_reg <= 1'b0;
    end else begin
      read_valid_reg <= pick;
    end
  end

  always @(posedge clk) begin
    if (pick) begin
      read_entry_reg   <= pick_entry;
      read_next_reg    <= pick_has_next;
      read_checked_reg <= checked_reg[pick_entry];
      read_bad_reg     <= checked_reg[pick_entry] & bad_reg[pick_entry];
    end
  end

  // The successor becomes the head once its pointer has been read, so the
  // QP has no head for that one cycle and no second pick can be made.
  wire                 promote = read_valid_reg & read_next_reg;

  // ==========================================================================
  // Context lookup issue
  // ==========================================================================
  // Lookups go round robin over the entries, so an entry whose lookup is
  // retried never holds up the others.
  wire                 lookup_found;
  wire [  ENTRY_W-1:0] lookup_entry;
  wire                 lookup_load;
  reg  [  ENTRY_W-1:0] request_entry_reg;
  reg  [`DN_QPN_W-1:0] request_qpn_reg;

  dn_rxp_arb #(
      .N(ENTRIES)
  ) u_lookup_arb (
      .clk        (clk),
      .rst        (rst),
      .request    (pending_reg),
      .advance    (lookup_load),
      .grant_index(lookup_entry),
      .grant_valid(lookup_found)
  );

  assign lookup_load = lookup_found & (~m_rctx_valid | m_rctx_ready);

  always @(posedge clk) begin
    if (rst) begin
      m_rctx_valid <= 1'b0;
    end else if (~m_rctx_valid | m_rctx_ready) begin
      m_rctx_valid <= lookup_found;
    end
  end

  always @(posedge clk) begin
    if (lookup_load) begin
      request_entry_reg <= lookup_entry;
      request_qpn_reg   <= qpn_reg[lookup_entry];
    end
  end

  wire [TAG_W-1:0] request_tag = request_entry_reg;

  assign m_rctx_data = {request_tag, `DN_PIN_SHORT, request_qpn_reg};

  // ==========================================================================
  // Context answer
  // ==========================================================================
  // The tag is the entry number. Only the MTU, flags, SRQN and RNR delay of
  // the connection segment are needed here.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`DN_CTXRSP_W-1:0] answer_data = s_rctx_rsp_data;
  wire [TAG_W-1:0] answer_tag = answer_data[`DN_CTXRSP_TAG];
  wire [`DN_QPC_CONN_W-1:0] answer_conn = answer_data[`DN_CTXRSP_CONN];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ENTRY_W-1:0] answer_entry = answer_tag[ENTRY_W-1:0];
  wire [1:0] answer_status = answer_data[`DN_CTXRSP_STATUS];
  wire answer_retry = answer_status == `DN_CTXS_RETRY;
  wire answer_take = s_rctx_rsp_valid & ~answer_retry;

  wire [CTX_W-1:0] answer_record = {
    answer_status,
    answer_data[`DN_CTXRSP_STATE],
    answer_data[`DN_CTXRSP_CSLOT],
    answer_conn[`DN_QPC_PMTU],
    answer_conn[`DN_QPC_FLAGS],
    answer_conn[`DN_QPC_SRQN],
    answer_conn[`DN_QPC_MIN_RNR]
  };

  // ==========================================================================
  // Entry records
  // ==========================================================================
  wire [INFO_W-1:0] info_record = {s_start_qpn, s_start_response, s_start_refused};
  wire [INFO_W-1:0] info_read;
  wire [CTX_W-1:0] ctx_read;

  dn_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH(INFO_W)
  ) u_info_ram (
      .clk    (clk),
      .wr_en  (insert),
      .wr_addr(insert_entry),
      .wr_data(info_record),
      .rd_en  (pick),
      .rd_addr(pick_entry),
      .rd_data(info_read)
  );

  dn_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH(CTX_W)
  ) u_ctx_ram (
      .clk    (clk),
      .wr_en  (answer_take),
      .wr_addr(answer_entry),
      .wr_data(answer_record),
      .rd_en  (pick),
      .rd_addr(pick_entry),
      .rd_data(ctx_read)
  );

  // ==========================================================================
  // Hand-over register
  // ==========================================================================
  always @(posedge clk) begin
    if (rst) begin
      m_pick_valid <= 1'b0;
    end else if (read_valid_reg) begin
      m_pick_valid <= 1'b1;
    end else if (pick_fire) begin
      m_pick_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (read_valid_reg) begin
      m_pick_pid <= read_entry_reg;
      m_pick_checked <= read_checked_reg;
      m_pick_bad <= read_bad_reg;
      {m_pick_qpn, m_pick_response, m_pick_refused} <= info_read;
      {m_pick_status, m_pick_state, m_pick_cslot, m_pick_pmtu, m_pick_flags, m_pick_srqn,
       m_pick_min_rnr} <= ctx_read;
    end
  end

  // ==========================================================================
  // Entry updates
  // ==========================================================================
  wire [ENTRIES-1:0] entry_one = {{(ENTRIES - 1) {1'b0}}, 1'b1};
  wire [ENTRIES-1:0] insert_onehot = insert ? (entry_one << insert_entry) : {ENTRIES{1'b0}};
  wire [ENTRIES-1:0] pick_onehot = pick ? (entry_one << pick_entry) : {ENTRIES{1'b0}};
  wire [ENTRIES-1:0] promote_onehot = promote ? (entry_one << next_entry) : {ENTRIES{1'b0}};
  wire [ENTRIES-1:0] link_onehot = insert_links ? tail_match : {ENTRIES{1'b0}};
  wire [ENTRIES-1:0] load_onehot = lookup_load ? (entry_one << lookup_entry) : {ENTRIES{1'b0}};
  wire [ENTRIES-1:0] answer_onehot = s_rctx_rsp_valid ? (entry_one << answer_entry) :
                                                        {ENTRIES{1'b0}};
  wire [ENTRIES-1:0] verdict_onehot = verdict ? (entry_one << verdict_entry) : {ENTRIES{1'b0}};

  always @(posedge clk) begin
    if (rst) begin
      valid_reg      <= {ENTRIES{1'b0}};
      head_reg       <= {ENTRIES{1'b0}};
      tail_reg       <= {ENTRIES{1'b0}};
      next_valid_reg <= {ENTRIES{1'b0}};
      pending_reg    <= {ENTRIES{1'b0}};
      ready_reg      <= {ENTRIES{1'b0}};
      checked_reg    <= {ENTRIES{1'b0}};
    end else begin
      valid_reg <= (valid_reg & ~pick_onehot) | insert_onehot;
      head_reg <= (head_reg & ~pick_onehot) | promote_onehot |
          (insert_head ? insert_onehot : {ENTRIES{1'b0}});
      tail_reg <= (tail_reg & ~pick_onehot & ~link_onehot) | insert_onehot;
      next_valid_reg <= (next_valid_reg & ~insert_onehot) | link_onehot;
      pending_reg <= (pending_reg & ~load_onehot) | insert_onehot |
          (answer_retry ? answer_onehot : {ENTRIES{1'b0}});
      ready_reg <= (ready_reg & ~insert_onehot) | (answer_retry ? {ENTRIES{1'b0}} : answer_onehot);
      checked_reg <= (checked_reg & ~insert_onehot) | verdict_onehot;
    end
  end

  always @(posedge clk) begin
    if (insert) begin
      qpn_reg[insert_entry]      <= s_start_qpn;
      response_reg[insert_entry] <= s_start_response;
    end
    if (verdict) begin
      bad_reg[verdict_entry] <= end_bad;
    end
  end

endmodule
