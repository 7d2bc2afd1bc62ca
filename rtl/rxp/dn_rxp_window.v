// ----------------------------------------------------------------------------
// dn_rxp_window.v
// Pre-commit park list and context lookups
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_rxp_window #(
    parameter ENTRIES      = 32,
    parameter SPARES       = 4,
    parameter ENTRY_W      = 6,
    parameter QP_ENTRIES   = 4,
    parameter RESP_ENTRIES = 8
) (
    input wire clk,
    input wire rst,

    // stored frame end
    input wire                    s_end_valid,
    input wire [`DN_RX_PID_W-1:0] s_end_pid,
    input wire [   `DN_QPN_W-1:0] s_end_qpn,
    input wire                    s_end_response,
    input wire                    s_end_refused,
    input wire [             2:0] s_end_drop,

    // frame dropped before the lookup
    output reg                    m_drop_valid,
    output reg [`DN_RX_PID_W-1:0] m_drop_pid,
    output reg [             2:0] m_drop_kind,

    // context lookup
    output reg                     m_rctx_valid,
    input  wire                    m_rctx_ready,
    output wire [`DN_CTXREQ_W-1:0] m_rctx_data,
    input  wire                    s_rctx_rsp_valid,
    input  wire [`DN_CTXRSP_W-1:0] s_rctx_rsp_data,

    // packet to the commit stage
    output wire                    m_pick_valid,
    input  wire                    m_pick_ready,
    output wire [`DN_RX_PID_W-1:0] m_pick_pid,
    output wire [   `DN_QPN_W-1:0] m_pick_qpn,
    output wire                    m_pick_response,
    output wire [             1:0] m_pick_status,
    output wire [   `DN_QPS_W-1:0] m_pick_state,
    output wire [ `DN_CSLOT_W-1:0] m_pick_cslot,
    output wire [             2:0] m_pick_pmtu,
    output wire [             7:0] m_pick_flags,
    output wire [  `DN_SRQN_W-1:0] m_pick_srqn,
    output wire [             4:0] m_pick_min_rnr,
    output wire                    m_pick_refused
);

  // ==========================================================================
  // Encodings
  // ==========================================================================
  localparam STEP_LOOKUP = 2'd0;
  localparam STEP_WAIT = 2'd1;
  localparam STEP_READY = 2'd2;

  localparam DROP_NONE = 3'd0;
  localparam DROP_PARK = 3'd5;

  localparam SLOTS = ENTRIES + SPARES;
  // Arrays take a power-of-two depth so that no read index can pass their
  // end; entries from SLOTS up are never used.
  localparam DEPTH = 1 << ENTRY_W;

  // ==========================================================================
  // Entries
  // ==========================================================================
  reg     [       SLOTS-1:0] valid_reg;
  reg     [             1:0] step_reg       [0:DEPTH-1];
  reg     [`DN_RX_PID_W-1:0] pid_reg        [0:DEPTH-1];
  reg     [   `DN_QPN_W-1:0] qpn_reg        [0:DEPTH-1];
  reg     [       SLOTS-1:0] response_reg;
  reg     [       SLOTS-1:0] refused_reg;
  reg     [       ENTRY_W:0] older_reg      [0:DEPTH-1];
  reg     [             1:0] status_reg     [0:DEPTH-1];
  reg     [   `DN_QPS_W-1:0] state_reg      [0:DEPTH-1];
  reg     [ `DN_CSLOT_W-1:0] cslot_reg      [0:DEPTH-1];
  reg     [             2:0] pmtu_reg       [0:DEPTH-1];
  reg     [             7:0] flags_reg      [0:DEPTH-1];
  reg     [  `DN_SRQN_W-1:0] srqn_reg       [0:DEPTH-1];
  reg     [             4:0] min_rnr_reg    [0:DEPTH-1];

  integer                    i;

  // ==========================================================================
  // Pick of the oldest ready packet of a QP
  // ==========================================================================
  // Picks and lookups go round robin over the entries, so an entry whose
  // lookup is retried never starves the entries above it.
  reg     [       SLOTS-1:0] pick_request;
  reg     [       SLOTS-1:0] lookup_request;
  wire                       pick_found;
  wire    [     ENTRY_W-1:0] pick_entry;

  always @* begin
    for (i = 0; i < SLOTS; i = i + 1) begin
      pick_request[i]   = valid_reg[i] && step_reg[i] == STEP_READY && older_reg[i] == 0;
      lookup_request[i] = valid_reg[i] && step_reg[i] == STEP_LOOKUP;
    end
  end

  wire pick_fire = pick_found & m_pick_ready;

  dn_rr_arb #(
      .N(SLOTS)
  ) u_pick_arb (
      .clk        (clk),
      .rst        (rst),
      .request    (pick_request),
      .advance    (pick_fire),
      // slang lint_off empty-output-connection
      /* verilator lint_off PINCONNECTEMPTY */
      .grant      (),
      /* verilator lint_on PINCONNECTEMPTY */
      // slang lint_on empty-output-connection
      .grant_index(pick_entry),
      .grant_valid(pick_found)
  );

  wire [DEPTH-1:0] response_all = {{(DEPTH - SLOTS) {1'b0}}, response_reg};
  wire [DEPTH-1:0] refused_all = {{(DEPTH - SLOTS) {1'b0}}, refused_reg};

  assign m_pick_valid    = pick_found;
  assign m_pick_pid      = pid_reg[pick_entry];
  assign m_pick_qpn      = qpn_reg[pick_entry];
  assign m_pick_response = response_all[pick_entry];
  assign m_pick_status   = status_reg[pick_entry];
  assign m_pick_state    = state_reg[pick_entry];
  assign m_pick_cslot    = cslot_reg[pick_entry];
  assign m_pick_pmtu     = pmtu_reg[pick_entry];
  assign m_pick_flags    = flags_reg[pick_entry];
  assign m_pick_srqn     = srqn_reg[pick_entry];
  assign m_pick_min_rnr  = min_rnr_reg[pick_entry];
  assign m_pick_refused  = refused_all[pick_entry];

  wire [`DN_QPN_W-1:0] pick_qpn = qpn_reg[pick_entry];

  // ==========================================================================
  // Insertion
  // ==========================================================================
  reg                  free_found;
  reg  [  ENTRY_W-1:0] free_entry;
  reg                  spare_found;
  reg  [  ENTRY_W-1:0] spare_entry;
  reg  [    ENTRY_W:0] same_count;
  reg                  same_refused;

  always @* begin
    free_found   = 1'b0;
    free_entry   = {ENTRY_W{1'b0}};
    spare_found  = 1'b0;
    spare_entry  = {ENTRY_W{1'b0}};
    same_count   = {(ENTRY_W + 1) {1'b0}};
    same_refused = 1'b0;
    for (i = ENTRIES - 1; i >= 0; i = i - 1) begin
      if (!valid_reg[i]) begin
        free_found = 1'b1;
        free_entry = i[ENTRY_W-1:0];
      end
    end
    for (i = SLOTS - 1; i >= ENTRIES; i = i - 1) begin
      if (!valid_reg[i]) begin
        spare_found = 1'b1;
        spare_entry = i[ENTRY_W-1:0];
      end
    end
    for (i = 0; i < SLOTS; i = i + 1) begin
      if (valid_reg[i] && qpn_reg[i] == s_end_qpn &&
          !(pick_fire && pick_entry == i[ENTRY_W-1:0])) begin
        same_count = same_count + 1'b1;
        if (refused_reg[i]) begin
          same_refused = 1'b1;
        end
      end
    end
  end

  // A request that finds the list or its QP's share full, or that the intake
  // refused for room, takes a spare entry marked refused, so the commit stage
  // drops it with an RNR NAK.
  // One refused entry per QP is enough, because that NAK covers every later
  // PSN of the QP.
  // Requests leave RESP_ENTRIES of the list to response packets, so a
  // response is never dropped for entries that requests hold.
  reg [ENTRY_W:0] used_reg;

  wire end_good = s_end_valid & (s_end_drop == DROP_NONE);
  wire request_room = used_reg < ENTRIES - RESP_ENTRIES;
  wire park_full = ~free_found | (~s_end_response & (~request_room | (same_count >= QP_ENTRIES)));
  wire insert_normal = end_good & ~park_full & ~s_end_refused;
  wire insert_spare = end_good & (park_full | s_end_refused) & ~s_end_response & spare_found &
                      ~same_refused;
  wire insert = insert_normal | insert_spare;
  wire [ENTRY_W-1:0] insert_entry = insert_normal ? free_entry : spare_entry;

  wire pick_normal = pick_fire & (pick_entry < ENTRIES);

  always @(posedge clk) begin
    if (rst) begin
      used_reg <= {(ENTRY_W + 1) {1'b0}};
    end else if (insert_normal & ~pick_normal) begin
      used_reg <= used_reg + 1'b1;
    end else if (pick_normal & ~insert_normal) begin
      used_reg <= used_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      m_drop_valid <= 1'b0;
    end else begin
      m_drop_valid <= s_end_valid & ~insert;
    end
  end

  always @(posedge clk) begin
    m_drop_pid  <= s_end_pid;
    m_drop_kind <= end_good ? DROP_PARK : s_end_drop;
  end

  // ==========================================================================
  // Lookup issue
  // ==========================================================================
  wire                 lookup_found;
  wire [  ENTRY_W-1:0] lookup_entry;
  reg  [  ENTRY_W-1:0] request_entry_reg;
  reg  [`DN_QPN_W-1:0] request_qpn_reg;
  wire                 request_load;

  dn_rr_arb #(
      .N(SLOTS)
  ) u_lookup_arb (
      .clk        (clk),
      .rst        (rst),
      .request    (lookup_request),
      .advance    (request_load),
      // slang lint_off empty-output-connection
      /* verilator lint_off PINCONNECTEMPTY */
      .grant      (),
      /* verilator lint_on PINCONNECTEMPTY */
      // slang lint_on empty-output-connection
      .grant_index(lookup_entry),
      .grant_valid(lookup_found)
  );

  assign request_load = lookup_found & (~m_rctx_valid | m_rctx_ready);

  always @(posedge clk) begin
    if (rst) begin
      m_rctx_valid <= 1'b0;
    end else if (~m_rctx_valid | m_rctx_ready) begin
      m_rctx_valid <= lookup_found;
    end
  end

  always @(posedge clk) begin
    if (request_load) begin
      request_entry_reg <= lookup_entry;
      request_qpn_reg   <= qpn_reg[lookup_entry];
    end
  end

  assign m_rctx_data = {{(8 - ENTRY_W) {1'b0}}, request_entry_reg, `DN_PIN_SHORT, request_qpn_reg};

  // ==========================================================================
  // Entry updates
  // ==========================================================================
  // The tag is the entry number, so its upper bits are zero. Only the MTU,
  // flags, SRQN and RNR delay of the connection segment are needed here.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  `DN_CTXRSP_W-1:0] response_data = s_rctx_rsp_data;
  wire [               7:0] response_tag = response_data[`DN_CTXRSP_TAG];
  wire [`DN_QPC_CONN_W-1:0] response_conn = response_data[`DN_CTXRSP_CONN];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [       ENTRY_W-1:0] response_entry = response_tag[ENTRY_W-1:0];
  wire [               1:0] response_status = response_data[`DN_CTXRSP_STATUS];

  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= {SLOTS{1'b0}};
    end else begin
      for (i = 0; i < SLOTS; i = i + 1) begin
        if (pick_fire && pick_entry == i[ENTRY_W-1:0]) begin
          valid_reg[i] <= 1'b0;
        end else if (insert && insert_entry == i[ENTRY_W-1:0]) begin
          valid_reg[i] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < SLOTS; i = i + 1) begin
      if (insert && insert_entry == i[ENTRY_W-1:0]) begin
        step_reg[i]     <= STEP_LOOKUP;
        pid_reg[i]      <= s_end_pid;
        qpn_reg[i]      <= s_end_qpn;
        response_reg[i] <= s_end_response;
        refused_reg[i]  <= insert_spare;
        older_reg[i]    <= same_count;
      end else begin
        if (pick_fire && valid_reg[i] && qpn_reg[i] == pick_qpn && older_reg[i] != 0) begin
          older_reg[i] <= older_reg[i] - 1'b1;
        end
        if (request_load && lookup_entry == i[ENTRY_W-1:0]) begin
          step_reg[i] <= STEP_WAIT;
        end else if (s_rctx_rsp_valid && response_entry == i[ENTRY_W-1:0]) begin
          step_reg[i]    <= (response_status == `DN_CTXS_RETRY) ? STEP_LOOKUP : STEP_READY;
          status_reg[i]  <= response_status;
          state_reg[i]   <= s_rctx_rsp_data[`DN_CTXRSP_STATE];
          cslot_reg[i]   <= s_rctx_rsp_data[`DN_CTXRSP_CSLOT];
          pmtu_reg[i]    <= response_conn[`DN_QPC_PMTU];
          flags_reg[i]   <= response_conn[`DN_QPC_FLAGS];
          srqn_reg[i]    <= response_conn[`DN_QPC_SRQN];
          min_rnr_reg[i] <= response_conn[`DN_QPC_MIN_RNR];
        end
      end
    end
  end

endmodule
