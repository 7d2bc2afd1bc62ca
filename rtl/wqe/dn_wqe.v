// ----------------------------------------------------------------------------
// dn_wqe.v
// WQE prefetcher with per-QP and per-class slot budgets
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_wqe (
    input  wire                     clk,
    input  wire                     rst,
    // no configuration field is read here
    // slang lint_off unused-port
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [    `DN_CFG_W-1:0] cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    // slang lint_on unused-port
    output reg                      init_done,
    // active QPs and active bit requests
    input  wire                     s_act_valid,
    output wire                     s_act_ready,
    input  wire [    `DN_ACT_W-1:0] s_act_data,
    output wire                     m_actreq_valid,
    input  wire                     m_actreq_ready,
    output wire [ `DN_ACTREQ_W-1:0] m_actreq_data,
    // context lookup and pin release
    output wire                     m_wctx_valid,
    input  wire                     m_wctx_ready,
    output reg  [ `DN_CTXREQ_W-1:0] m_wctx_data,
    input  wire                     s_wctx_rsp_valid,
    // the QPN comes back from the visit table
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ `DN_CTXRSP_W-1:0] s_wctx_rsp_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                     m_wunpin_valid,
    output wire [  `DN_UNPIN_W-1:0] m_wunpin_data,
    // dynamic half
    input  wire                     s_dynfill_valid,
    input  wire [`DN_DYNFILL_W-1:0] s_dynfill_data,
    input  wire                     s_dyngather_valid,
    input  wire [  `DN_CSLOT_W-1:0] s_dyngather_data,
    output wire [`DN_QPC_DYN_W-1:0] m_gather_data,
    // QP errors
    input  wire                     s_qperr_valid,
    // the slot names the QP while it is pinned
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  `DN_QPERR_W-1:0] s_qperr_data,
    /* verilator lint_on UNUSEDSIGNAL */
    // fetched WQEs
    output wire                     m_wqev_valid,
    input  wire                     m_wqev_ready,
    output wire [   `DN_WQEV_W-1:0] m_wqev_data,
    input  wire                     s_swrd_valid,
    output wire                     s_swrd_ready,
    input  wire [  `DN_WSLOT_W-1:0] s_swrd_data,
    output wire                     m_swrd_rsp_valid,
    output wire [    `DN_WQE_W-1:0] m_swrd_rsp_data,
    input  wire                     s_lwrd_valid,
    output wire                     s_lwrd_ready,
    input  wire [  `DN_WSLOT_W-1:0] s_lwrd_data,
    output wire                     m_lwrd_rsp_valid,
    output wire [    `DN_WQE_W-1:0] m_lwrd_rsp_data,
    input  wire                     s_wfree_valid,
    output wire                     s_wfree_ready,
    input  wire [  `DN_WFREE_W-1:0] s_wfree_data,
    // host reads
    output wire                     m_wqerd_valid,
    input  wire                     m_wqerd_ready,
    output wire [  `DN_RDREQ_W-1:0] m_wqerd_data,
    input  wire                     s_wqerd_rsp_valid,
    input  wire [  `DN_RDDAT_W-1:0] s_wqerd_rsp_data,
    // key cache touches
    output wire                     m_touch_valid,
    output wire [   `DN_KREQ_W-1:0] m_touch_data,
    // classes short of slots
    output reg  [`DN_NUM_CLASS-1:0] slot_short
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam CSLOTS = `DN_CSLOTS;
  localparam CSLOT_W = `DN_CSLOT_W;
  localparam QPN_W = `DN_QPN_W;
  localparam IDX_W = `DN_IDX_W;
  localparam CLASSES = `DN_NUM_CLASS;
  localparam VISITS = 8;
  localparam VISIT_W = 3;
  localparam USE_W = 9;
  localparam CUSE_W = 10;
  localparam QUEUE_DEPTH = 8;
  localparam QUEUE_ROOM = 4'd5;
  localparam FREE_ROOM = 4'd4;

  // Each class keeps CLASS_RESERVE slots of its own and may hold at most
  // CLASS_MAX, so QPs of one class stuck on a dead peer cannot hold the
  // whole buffer.
  localparam CLASS_RESERVE = 10'd8;
  localparam CLASS_MAX = 10'd384;
  localparam SHARED_SLOTS = 10'd448;

  // A class with less room than this asks reliability to release the slots
  // of QPs that only wait on their peer.
  localparam SHORT_ROOM = 10'd16;

  // response entry fields
  localparam BASE_W = `DN_HADDR_W - 7;
  localparam RSP_W = 2 + 3 + CSLOT_W + BASE_W + 4 + 3 + 4 + 8 + VISIT_W;

  integer i;

  // ==========================================================================
  // Initialization: clear the slot counts
  // ==========================================================================
  reg [CSLOT_W-1:0] clear_slot_reg;

  always @(posedge clk) begin
    if (rst) begin
      init_done      <= 1'b0;
      clear_slot_reg <= {CSLOT_W{1'b0}};
    end else if (!init_done) begin
      clear_slot_reg <= clear_slot_reg + 1'b1;
      if (clear_slot_reg == CSLOTS - 1) begin
        init_done <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Outputs held low in reset
  // ==========================================================================
  reg  m_wctx_valid_reg;
  wire unpin_valid;
  wire actreq_valid;
  wire wqerd_valid;
  wire wqev_valid;
  wire swrd_rsp_valid;
  wire lwrd_rsp_valid;
  wire touch_valid;

  assign m_wctx_valid     = m_wctx_valid_reg && !rst;
  assign m_wunpin_valid   = unpin_valid && !rst;
  assign m_actreq_valid   = actreq_valid && !rst;
  assign m_wqerd_valid    = wqerd_valid && !rst;
  assign m_wqev_valid     = wqev_valid && !rst;
  assign m_swrd_rsp_valid = swrd_rsp_valid && !rst;
  assign m_touch_valid    = touch_valid && !rst;
  assign m_lwrd_rsp_valid = lwrd_rsp_valid && !rst;

  // ==========================================================================
  // Visits
  // ==========================================================================
  reg [VISITS-1:0] visit_busy_reg;
  reg [QPN_W-1:0] visit_qpn_reg[0:VISITS-1];
  reg [IDX_W-1:0] visit_pi_reg[0:VISITS-1];
  reg [VISIT_W-1:0] visit_free_index;

  always @(*) begin
    visit_free_index = {VISIT_W{1'b0}};
    for (i = VISITS - 1; i >= 0; i = i - 1) begin
      if (!visit_busy_reg[i]) visit_free_index = i[VISIT_W-1:0];
    end
  end

  wire act_take = init_done && !rst && s_act_valid && !(&visit_busy_reg) &&
                  (!m_wctx_valid_reg || m_wctx_ready);

  assign s_act_ready = act_take;

  always @(posedge clk) begin
    if (rst) begin
      m_wctx_valid_reg <= 1'b0;
    end else if (act_take) begin
      m_wctx_valid_reg <= 1'b1;
    end else if (m_wctx_ready) begin
      m_wctx_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (act_take) begin
      m_wctx_data                     <= {`DN_CTXREQ_W{1'b0}};
      m_wctx_data[`DN_CTXREQ_QPN]     <= s_act_data[`DN_ACT_QPN];
      m_wctx_data[`DN_CTXREQ_PIN]     <= `DN_PIN_LONG;
      m_wctx_data[`DN_CTXREQ_TAG]     <= {{(8 - VISIT_W) {1'b0}}, visit_free_index};
      visit_qpn_reg[visit_free_index] <= s_act_data[`DN_ACT_QPN];
      visit_pi_reg[visit_free_index]  <= s_act_data[`DN_ACT_PI];
    end
  end

  // ==========================================================================
  // Response queue
  // ==========================================================================
  // At most one entry per visit, so the queue never overflows.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`DN_QPC_CONN_W-1:0] rsp_conn = s_wctx_rsp_data[`DN_CTXRSP_CONN];
  wire [7:0] rsp_tag = s_wctx_rsp_data[`DN_CTXRSP_TAG];
  wire [`DN_HADDR_W-1:0] rsp_base = rsp_conn[`DN_QPC_SQ_BASE];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [RSP_W-1:0] rsp_entry = {
    rsp_tag[VISIT_W-1:0],
    rsp_conn[`DN_QPC_SLOT_BUDGET],
    rsp_conn[`DN_QPC_PREFETCH],
    rsp_conn[`DN_QPC_CLASS],
    rsp_conn[`DN_QPC_SQ_LOG],
    rsp_base[`DN_HADDR_W-1:7],
    s_wctx_rsp_data[`DN_CTXRSP_CSLOT],
    s_wctx_rsp_data[`DN_CTXRSP_STATE],
    s_wctx_rsp_data[`DN_CTXRSP_STATUS]
  };

  reg [RSP_W-1:0] rq_entry_reg[0:VISITS-1];
  reg [VISIT_W-1:0] rq_head_reg;
  reg [VISIT_W-1:0] rq_tail_reg;
  reg [VISIT_W:0] rq_count_reg;
  wire rq_valid = rq_count_reg != {(VISIT_W + 1) {1'b0}};
  wire [RSP_W-1:0] rq_head = rq_entry_reg[rq_head_reg];
  wire c_pop;

  always @(posedge clk) begin
    if (rst) begin
      rq_head_reg  <= {VISIT_W{1'b0}};
      rq_tail_reg  <= {VISIT_W{1'b0}};
      rq_count_reg <= {(VISIT_W + 1) {1'b0}};
    end else begin
      if (s_wctx_rsp_valid) begin
        rq_tail_reg <= rq_tail_reg + 1'b1;
      end
      if (c_pop) begin
        rq_head_reg <= rq_head_reg + 1'b1;
      end
      rq_count_reg <= rq_count_reg + {{VISIT_W{1'b0}}, s_wctx_rsp_valid} - {{VISIT_W{1'b0}}, c_pop};
    end
  end

  always @(posedge clk) begin
    if (s_wctx_rsp_valid) begin
      rq_entry_reg[rq_tail_reg] <= rsp_entry;
    end
  end

  // An error notice marks the visits already answered, whose context state
  // was read before the QP entered ERROR.
  wire [CSLOT_W-1:0] qperr_cslot = s_qperr_data[`DN_QPERR_CSLOT];
  reg  [ VISITS-1:0] rq_flush_reg;

  always @(posedge clk) begin
    for (i = 0; i < VISITS; i = i + 1) begin
      if (s_qperr_valid && rq_entry_reg[i][5+:CSLOT_W] == qperr_cslot) begin
        rq_flush_reg[i] <= 1'b1;
      end
    end
    if (s_wctx_rsp_valid) begin
      rq_flush_reg[rq_tail_reg] <= s_qperr_valid &&
                                   (s_wctx_rsp_data[`DN_CTXRSP_CSLOT] == qperr_cslot);
    end
  end

  wire [VISIT_W-1:0] c_visit = rq_head[RSP_W-1-:VISIT_W];
  wire [CSLOT_W-1:0] c_cslot = rq_head[5+:CSLOT_W];

  always @(posedge clk) begin
    if (rst) begin
      visit_busy_reg <= {VISITS{1'b0}};
    end else begin
      if (c_pop) begin
        visit_busy_reg[c_visit] <= 1'b0;
      end
      if (act_take) begin
        visit_busy_reg[visit_free_index] <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Per-slot fetch index
  // ==========================================================================
  wire                     dynfill_write = s_dynfill_valid;
  wire [      CSLOT_W-1:0] dynfill_slot = s_dynfill_data[`DN_DYNFILL_CSLOT];
  // only the SQ fetch index of the dynamic half is owned here
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`DN_QPC_DYN_W-1:0] dynfill_dyn = s_dynfill_data[`DN_DYNFILL_DATA];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [        IDX_W-1:0] dynfill_index = dynfill_dyn[`DN_DYN_SQ_FETCH];
  wire                     d_write;
  wire [        IDX_W-1:0] d_write_index;
  wire                     unpark_write;
  wire                     idx_write;
  wire [      CSLOT_W-1:0] idx_write_slot;
  wire [        IDX_W-1:0] idx_write_index;
  wire [        IDX_W-1:0] fidx_rd_data;
  wire                     fidx_late_valid;
  wire [      CSLOT_W-1:0] fidx_late_slot;
  wire [        IDX_W-1:0] fidx_late_index;

  dn_wqe_index u_index (
      .clk              (clk),
      .rst              (rst),
      .fill_valid       (dynfill_write),
      .fill_slot        (dynfill_slot),
      .fill_index       (dynfill_index),
      .wr_en            (idx_write),
      .wr_slot          (idx_write_slot),
      .wr_index         (idx_write_index),
      .rd_en            (c_pop),
      .rd_slot          (c_cslot),
      .rd_index         (fidx_rd_data),
      .late_valid       (fidx_late_valid),
      .late_slot        (fidx_late_slot),
      .late_index       (fidx_late_index),
      .s_dyngather_valid(s_dyngather_valid),
      .s_dyngather_data (s_dyngather_data),
      .m_gather_data    (m_gather_data)
  );

  // ==========================================================================
  // Per-slot and per-class counts
  // ==========================================================================
  reg [CSLOTS-1:0] pinned_reg;
  reg [CSLOTS-1:0] budget_clear_reg;
  reg [CSLOTS-1:0] err_reg;
  reg [CSLOTS-1:0] parked_reg;
  reg [CSLOTS-1:0] keep_reg;
  // release generation, turned at every park
  reg [CSLOTS-1:0] rgen_reg;
  reg [CUSE_W-1:0] class_use_reg    [0:CLASSES-1];

  // Slot numbers past the last overflow entry never occur, and reads of them
  // are given a fixed value so synthesis and simulation agree.

  function flag_of;
    input [CSLOTS-1:0] flags;
    input [CSLOT_W-1:0] slot;
    begin
      flag_of = (slot < CSLOTS) ? flags[slot] : 1'b0;
    end
  endfunction

  // ==========================================================================
  // Decision stage
  // ==========================================================================
  reg              d_valid_reg;
  reg              d_first_reg;
  reg              d_flush_reg;
  reg              d_parked_reg;
  // the visit number is spent once the entry leaves the queue
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [RSP_W-1:0] d_entry_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [IDX_W-1:0] d_index_reg;
  reg  [QPN_W-1:0] d_qpn_reg;
  reg  [IDX_W-1:0] d_pi_reg;
  reg              bypass_hit_reg;
  reg  [IDX_W-1:0] bypass_index_reg;
  wire             d_go;

  assign c_pop = rq_valid && (!d_valid_reg || d_go);

  // the ring size shares the low bits of the 128-byte aligned base
  wire [1:0] d_status = d_entry_reg[1:0];
  wire [`DN_QPS_W-1:0] d_state = d_entry_reg[4:2];
  wire [CSLOT_W-1:0] d_cslot = d_entry_reg[5+:CSLOT_W];
  wire [`DN_HADDR_W-1:0] d_base = {d_entry_reg[16+:BASE_W], 7'd0};
  wire [3:0] d_log = d_entry_reg[16+BASE_W+:4];
  wire [2:0] d_class = d_entry_reg[20+BASE_W+:3];
  wire [3:0] d_prefetch = d_entry_reg[23+BASE_W+:4];
  wire [7:0] d_budget = d_entry_reg[27+BASE_W+:8];
  wire d_ok = d_status == `DN_CTXS_OK;
  wire d_noqp = d_status == `DN_CTXS_NO_QP;
  wire [      IDX_W-1:0] d_index = d_first_reg ?
                                   (bypass_hit_reg ? bypass_index_reg : fidx_rd_data) :
                                   d_index_reg;

  // ==========================================================================
  // Slot counts
  // ==========================================================================
  // A slot's use is its fetched count minus its freed count, modulo 2^USE_W.
  // The decision stage alone adds to the fetched counts and the free stage
  // alone to the freed counts, so each RAM has one writer. Each reader has its
  // own copy, and a word written at the edge that ends its read is taken from
  // the writer instead.
  reg f2_valid_reg;
  reg [QPN_W-1:0] f2_qpn_reg;
  wire [CSLOT_W+2:0] f2_owner;
  reg [1:0] f2_kind_reg;
  reg [CSLOT_W-1:0] f2_notice_cslot_reg;
  reg [IDX_W-1:0] f2_index_reg;
  wire f2_free = f2_kind_reg == `DN_WFREEK_FREE;
  wire [CSLOT_W-1:0] f2_cslot = f2_free ? f2_owner[CSLOT_W-1:0] : f2_notice_cslot_reg;
  wire [2:0] f2_class = f2_owner[CSLOT_W+:3];
  wire f2_in_range = f2_cslot < CSLOTS;
  wire c_in_range = c_cslot < CSLOTS;

  reg f3_valid_reg;
  reg f3_in_range_reg;
  reg f3_free_reg;
  reg f3_park_reg;
  reg f3_unpark_reg;
  reg [IDX_W-1:0] f3_index_reg;
  wire f3_freed = f3_valid_reg && f3_free_reg;
  reg [QPN_W-1:0] f3_qpn_reg;
  reg [CSLOT_W-1:0] f3_cslot_reg;
  reg [2:0] f3_class_reg;

  wire fetched_write;
  wire [USE_W-1:0] fetched_write_data;
  wire freed_write;
  wire [USE_W-1:0] freed_write_data;
  wire [USE_W-1:0] d_fetched_rdata;
  wire [USE_W-1:0] d_freed_rdata;
  wire [USE_W-1:0] f_fetched_rdata;
  wire [USE_W-1:0] f_freed_rdata;
  wire [CSLOT_W-1:0] fetched_write_slot = init_done ? d_cslot : clear_slot_reg;
  wire [CSLOT_W-1:0] freed_write_slot = init_done ? f3_cslot_reg : clear_slot_reg;

  // Fetched count writes reach both copies a cycle after the decision, which
  // keeps the wide write fan-out of the tiled RAMs off the fetch count. A read
  // issued while such a write lands takes the write's data instead.
  reg fetched_landing_reg;
  reg [CSLOT_W-1:0] fetched_landing_slot_reg;
  reg [USE_W-1:0] fetched_landing_data_reg;

  always @(posedge clk) begin
    if (rst) begin
      fetched_landing_reg <= 1'b0;
    end else begin
      fetched_landing_reg <= fetched_write;
    end
  end

  always @(posedge clk) begin
    fetched_landing_slot_reg <= fetched_write_slot;
    fetched_landing_data_reg <= fetched_write_data;
  end

  dn_ram_1r1w #(
      .DEPTH(CSLOTS),
      .WIDTH(USE_W)
  ) u_d_fetched_ram (
      .clk    (clk),
      .wr_en  (fetched_landing_reg),
      .wr_addr(fetched_landing_slot_reg),
      .wr_data(fetched_landing_data_reg),
      .rd_en  (c_pop && c_in_range),
      .rd_addr(c_cslot),
      .rd_data(d_fetched_rdata)
  );

  dn_ram_1r1w #(
      .DEPTH(CSLOTS),
      .WIDTH(USE_W)
  ) u_d_freed_ram (
      .clk    (clk),
      .wr_en  (freed_write),
      .wr_addr(freed_write_slot),
      .wr_data(freed_write_data),
      .rd_en  (c_pop && c_in_range),
      .rd_addr(c_cslot),
      .rd_data(d_freed_rdata)
  );

  dn_ram_1r1w #(
      .DEPTH(CSLOTS),
      .WIDTH(USE_W)
  ) u_f_fetched_ram (
      .clk    (clk),
      .wr_en  (fetched_landing_reg),
      .wr_addr(fetched_landing_slot_reg),
      .wr_data(fetched_landing_data_reg),
      .rd_en  (f2_valid_reg && f2_in_range),
      .rd_addr(f2_cslot),
      .rd_data(f_fetched_rdata)
  );

  dn_ram_1r1w #(
      .DEPTH(CSLOTS),
      .WIDTH(USE_W)
  ) u_f_freed_ram (
      .clk    (clk),
      .wr_en  (freed_write),
      .wr_addr(freed_write_slot),
      .wr_data(freed_write_data),
      .rd_en  (f2_valid_reg && f2_in_range),
      .rd_addr(f2_cslot),
      .rd_data(f_freed_rdata)
  );

  // decision view, held while the decision waits
  reg d_in_range_reg;
  reg d_fetched_bypass_reg;
  reg d_freed_bypass_reg;
  reg [USE_W-1:0] d_fetched_reg;
  reg [USE_W-1:0] d_freed_reg;
  wire d_fetched_same = d_write && (d_cslot == c_cslot);
  wire d_fetched_landing = fetched_landing_reg && (fetched_landing_slot_reg == c_cslot);
  wire [USE_W-1:0] d_fetched_now = (d_first_reg && !d_fetched_bypass_reg) ? d_fetched_rdata :
                                                                             d_fetched_reg;
  wire [USE_W-1:0] d_freed_now = (d_first_reg && !d_freed_bypass_reg) ? d_freed_rdata : d_freed_reg;
  wire [USE_W-1:0] use_d = d_in_range_reg ? d_fetched_now - d_freed_now : {USE_W{1'b0}};

  // free view, one cycle
  reg f_fetched_bypass_reg;
  reg f_freed_bypass_reg;
  reg [USE_W-1:0] f_fetched_hold_reg;
  reg [USE_W-1:0] f_freed_hold_reg;
  wire f_fetched_same = d_write && (d_cslot == f2_cslot);
  wire f_fetched_landing = fetched_landing_reg && (fetched_landing_slot_reg == f2_cslot);
  wire [USE_W-1:0] f_fetched_now = f_fetched_bypass_reg ? f_fetched_hold_reg : f_fetched_rdata;
  wire [USE_W-1:0] f_freed_now = f_freed_bypass_reg ? f_freed_hold_reg : f_freed_rdata;
  wire [USE_W-1:0] use_f = f3_in_range_reg ? f_fetched_now - f_freed_now : {USE_W{1'b0}};

  // park state
  // A visit that saw its QP parked fetches nothing even if the QP is
  // unparked before it decides, because its fetch index was read before the
  // unpark moved it.
  wire park_now = f3_valid_reg && f3_park_reg;
  wire parked_now = flag_of(parked_reg, d_cslot) || (park_now && f3_cslot_reg == d_cslot);
  wire d_parked = d_parked_reg || parked_now;
  wire keep_now = flag_of(keep_reg, d_cslot) || (park_now && f3_cslot_reg == d_cslot);

  // free being applied this cycle
  wire free_same = f3_freed && (f3_cslot_reg == d_cslot);

  // per-QP room
  // Context answers come out of order, so a visit can carry an older producer
  // index than the fetch index already reached. Its difference wraps past the
  // ring size and is taken as nothing to fetch.
  wire [IDX_W-1:0] pi_ahead = d_pi_reg - d_index;
  wire [16:0] ring_entries = 17'd1 << d_log;
  wire [IDX_W-1:0] avail = ({1'b0, pi_ahead} > ring_entries) ? {IDX_W{1'b0}} : pi_ahead;
  wire [USE_W-1:0] budget = (d_budget == 8'd0) ? 9'd1 : {1'b0, d_budget};
  wire [USE_W-1:0] use_now = use_d - {8'd0, free_same};
  wire [USE_W-1:0] room_qp = (budget > use_now) ? budget - use_now : {USE_W{1'b0}};

  // per-class room
  // The room of every class is registered from the counts of the cycle
  // before. That view misses the decision of the cycle before, so its count
  // is taken off whatever the class. A free it misses only leaves the room
  // short until the next visit.
  reg  [CUSE_W-1:0] shared_used;
  reg  [CUSE_W-1:0] reserve_left;
  reg  [CUSE_W-1:0] class_cap;
  reg  [CUSE_W-1:0] class_pool;
  reg  [CUSE_W-1:0] class_room_next[0:CLASSES-1];
  reg  [CUSE_W-1:0] class_room_reg [0:CLASSES-1];
  reg  [       3:0] last_count_reg;
  wire [3:0]        count;
  wire              d_act;

  always @(*) begin
    shared_used = {CUSE_W{1'b0}};
    for (i = 0; i < CLASSES; i = i + 1) begin
      if (class_use_reg[i] > CLASS_RESERVE) begin
        shared_used = shared_used + class_use_reg[i] - CLASS_RESERVE;
      end
    end
  end

  wire [CUSE_W-1:0] shared_left = (shared_used < SHARED_SLOTS) ? SHARED_SLOTS - shared_used :
                                                                {CUSE_W{1'b0}};

  always @(*) begin
    for (i = 0; i < CLASSES; i = i + 1) begin
      reserve_left = (class_use_reg[i] < CLASS_RESERVE) ? CLASS_RESERVE - class_use_reg[i] :
                                                          {CUSE_W{1'b0}};
      class_cap = (class_use_reg[i] < CLASS_MAX) ? CLASS_MAX - class_use_reg[i] :
                                                   {CUSE_W{1'b0}};
      class_pool = reserve_left + shared_left;
      class_room_next[i] = (class_pool < class_cap) ? class_pool : class_cap;
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < CLASSES; i = i + 1) begin
      if (rst) begin
        class_room_reg[i] <= {CUSE_W{1'b0}};
      end else begin
        class_room_reg[i] <= class_room_next[i];
      end
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < CLASSES; i = i + 1) begin
      if (rst) begin
        slot_short[i] <= 1'b0;
      end else begin
        slot_short[i] <= class_room_reg[i] < SHORT_ROOM;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      last_count_reg <= 4'd0;
    end else begin
      last_count_reg <= d_act ? count : 4'd0;
    end
  end

  wire [CUSE_W-1:0] class_room_seen = class_room_reg[d_class];
  wire [CUSE_W-1:0] class_room = (class_room_seen > {6'd0, last_count_reg}) ?
                                 class_room_seen - {6'd0, last_count_reg} : {CUSE_W{1'b0}};

  // fetch count
  // Every limit is clamped to four bits before the minimum is taken, which
  // leaves the least of them unchanged because the depth is at most 15.
  wire [3:0] depth = (d_prefetch == 4'd0) ? 4'd1 : d_prefetch;
  wire       room_qp_big = room_qp > 9'd15;
  wire       class_room_big = class_room > 10'd15;
  wire       avail_big = avail > 16'd15;
  wire [3:0] room_qp_small = room_qp_big ? 4'd15 : room_qp[3:0];
  wire [3:0] class_room_small = class_room_big ? 4'd15 : class_room[3:0];
  wire [3:0] avail_small = avail_big ? 4'd15 : avail[3:0];
  wire [3:0] depth_room_min = (room_qp_small < depth) ? room_qp_small : depth;
  wire [3:0] class_avail_min = (avail_small < class_room_small) ? avail_small : class_room_small;

  wire [3:0] count_open = (class_avail_min < depth_room_min) ? class_avail_min : depth_room_min;

  wire d_flushed = (d_state == `DN_QPS_ERROR) || flag_of(
      err_reg, d_cslot
  ) || d_flush_reg || (s_qperr_valid && qperr_cslot == d_cslot);

  // send gate
  // A QP that is neither in RTS nor flushing fetches nothing. Its active bit
  // is cleared only while the doorbell manager has not seen it enter RTS or
  // ERROR, so a visit answered just before the change cannot drop its
  // doorbells.
  wire d_held = d_ok && !d_flushed && (d_state != `DN_QPS_RTS);

  assign count = (d_parked || d_held) ? 4'd0 : count_open;

  wire count_zero = d_parked || d_held || (room_qp_small == 4'd0) ||
                    (class_room_small == 4'd0) || (avail_small == 4'd0);
  wire fetch_all = !d_parked && !d_held && !avail_big && (count == avail_small);
  wire budget_full = !d_parked && !d_held && !fetch_all && !room_qp_big &&
                     (count == room_qp_small);
  wire load_ready;
  wire [3:0] actreq_count;
  wire [3:0] unpin_count;
  wire queues_room = (actreq_count <= QUEUE_ROOM) && (unpin_count <= QUEUE_ROOM);

  // A free lands in the queues two cycles after it is taken, so it needs one
  // more entry of room than a decision.
  wire free_room = (actreq_count <= FREE_ROOM) && (unpin_count <= FREE_ROOM);

  // A free that waits for room holds the decisions back until the queues
  // drain. Decisions that find no slot to fetch into unpin at the rate the
  // queue drains, so without this the frees that would give them slots are
  // never taken.
  reg free_wait_reg;

  always @(posedge clk) begin
    if (rst) begin
      free_wait_reg <= 1'b0;
    end else begin
      free_wait_reg <= init_done && s_wfree_valid && !free_room;
    end
  end

  assign d_go = d_valid_reg && !dynfill_write && !unpark_write && queues_room && !free_wait_reg &&
                (!d_ok || count_zero || load_ready);
  assign d_write = d_go && d_ok && !count_zero;

  assign fetched_write = !init_done || (d_write && d_in_range_reg);
  assign fetched_write_data = init_done ? d_fetched_now + {5'd0, count} : {USE_W{1'b0}};
  assign d_write_index = d_index + {12'd0, count};

  // unpark hold
  // A fill takes the index port in any cycle, so an unpark waits here until
  // its index is written, and the QP stays parked until then.
  reg               unpark_hold_reg;
  reg [CSLOT_W-1:0] unpark_cslot_reg;
  reg [  IDX_W-1:0] unpark_index_reg;
  reg [  QPN_W-1:0] unpark_qpn_reg;

  assign unpark_write = unpark_hold_reg && !dynfill_write;
  assign idx_write = d_write || unpark_write;
  assign idx_write_slot = unpark_write ? unpark_cslot_reg : d_cslot;
  assign idx_write_index = unpark_write ? unpark_index_reg : d_write_index;

  always @(posedge clk) begin
    if (rst) begin
      unpark_hold_reg <= 1'b0;
    end else if (f3_valid_reg && f3_unpark_reg && f3_in_range_reg) begin
      unpark_hold_reg <= 1'b1;
    end else if (unpark_write) begin
      unpark_hold_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (f3_valid_reg && f3_unpark_reg) begin
      unpark_cslot_reg <= f3_cslot_reg;
      unpark_index_reg <= f3_index_reg;
      unpark_qpn_reg   <= f3_qpn_reg;
    end
  end

  assign d_act = d_go && d_ok;

  always @(posedge clk) begin
    if (rst) begin
      d_valid_reg <= 1'b0;
    end else if (c_pop) begin
      d_valid_reg <= 1'b1;
    end else if (d_go) begin
      d_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (c_pop) begin
      d_entry_reg <= rq_head;
      d_flush_reg <= rq_flush_reg[rq_head_reg] || (s_qperr_valid && qperr_cslot == c_cslot);
      d_first_reg <= 1'b1;
      d_qpn_reg <= visit_qpn_reg[c_visit];
      d_pi_reg <= visit_pi_reg[c_visit];
      bypass_hit_reg   <= (idx_write && idx_write_slot == c_cslot) ||
                          (dynfill_write && dynfill_slot == c_cslot) ||
                          (fidx_late_valid && fidx_late_slot == c_cslot);
      bypass_index_reg <= (dynfill_write && dynfill_slot == c_cslot) ? dynfill_index :
                          (idx_write && idx_write_slot == c_cslot) ? idx_write_index :
                                                                     fidx_late_index;
      d_parked_reg <= flag_of(parked_reg, c_cslot) || (park_now && f3_cslot_reg == c_cslot);
      d_in_range_reg <= c_in_range;
      d_fetched_bypass_reg <= d_fetched_same || d_fetched_landing;
      d_freed_bypass_reg <= freed_write && (f3_cslot_reg == c_cslot);
      d_fetched_reg <= d_fetched_same ? fetched_write_data : fetched_landing_data_reg;
      d_freed_reg <= freed_write_data;
    end else begin
      d_first_reg   <= 1'b0;
      d_index_reg   <= d_index;
      d_fetched_reg <= d_fetched_now;
      d_freed_reg   <= d_freed_now + {8'd0, free_same};
      if (s_qperr_valid && qperr_cslot == d_cslot) begin
        d_flush_reg <= 1'b1;
      end
      if (parked_now) begin
        d_parked_reg <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Slot release
  // ==========================================================================
  // One unpark at a time is in the pipeline or waiting for the index port.
  wire [1:0] f1_kind = s_wfree_data[`DN_WFREE_KIND];
  wire unpark_busy = unpark_hold_reg || (f2_valid_reg && f2_kind_reg == `DN_WFREEK_UNPARK) ||
                     (f3_valid_reg && f3_unpark_reg);
  wire f1_take = init_done && !rst && s_wfree_valid && free_room &&
                 !(f1_kind == `DN_WFREEK_UNPARK && unpark_busy);

  assign s_wfree_ready = f1_take;

  always @(posedge clk) begin
    if (rst) begin
      f2_valid_reg <= 1'b0;
      f3_valid_reg <= 1'b0;
    end else begin
      f2_valid_reg <= f1_take;
      f3_valid_reg <= f2_valid_reg;
    end
  end

  // count read at the owner's slot, applied in the next cycle
  always @(posedge clk) begin
    if (f2_valid_reg) begin
      f3_free_reg          <= f2_free;
      f3_park_reg          <= f2_kind_reg == `DN_WFREEK_PARK;
      f3_unpark_reg        <= f2_kind_reg == `DN_WFREEK_UNPARK;
      f3_index_reg         <= f2_index_reg;
      f3_qpn_reg           <= f2_qpn_reg;
      f3_cslot_reg         <= f2_cslot;
      f3_class_reg         <= f2_class;
      f3_in_range_reg      <= f2_in_range;
      f_fetched_bypass_reg <= f_fetched_same || f_fetched_landing;
      f_freed_bypass_reg   <= freed_write && (f3_cslot_reg == f2_cslot);
      f_fetched_hold_reg   <= f_fetched_same ? fetched_write_data : fetched_landing_data_reg;
      f_freed_hold_reg     <= freed_write_data;
    end
  end

  assign freed_write      = !init_done || (f3_freed && f3_in_range_reg);
  assign freed_write_data = init_done ? f_freed_now + 9'd1 : {USE_W{1'b0}};

  always @(posedge clk) begin
    f2_qpn_reg          <= s_wfree_data[`DN_WFREE_QPN];
    f2_kind_reg         <= f1_kind;
    f2_notice_cslot_reg <= s_wfree_data[`DN_WFREE_CSLOT];
    f2_index_reg        <= s_wfree_data[`DN_WFREE_INDEX];
  end

  reg [`DN_WSLOT_W-1:0] f2_slot_reg;
  always @(posedge clk) begin
    f2_slot_reg <= s_wfree_data[`DN_WFREE_WSLOT];
  end

  // ==========================================================================
  // Counts, pins and wakeups
  // ==========================================================================
  // The slot stays in use after the decision when it fetches or already
  // holds more than the free of this cycle takes away
  wire d_target = !count_zero || (use_d != {8'd0, free_same}) || keep_now;
  wire [1:0] d_release = {1'b0, flag_of(pinned_reg, d_cslot)} + 2'd1 - {1'b0, d_target};
  wire f_alone = f3_freed && !(d_act && free_same);
  wire [USE_W-1:0] f_use_after = use_f - 9'd1;
  wire f_kept = flag_of(keep_reg, f3_cslot_reg);
  wire f_last = f_alone && (f_use_after == {USE_W{1'b0}}) && !f_kept;
  wire f_release = f_last && flag_of(pinned_reg, f3_cslot_reg);
  wire [1:0] d_rel = d_act ? d_release : 2'd0;

  wire unpin_first = (d_rel != 2'd0) || f_release;
  wire [CSLOT_W-1:0] unpin_first_slot = (d_rel != 2'd0) ? d_cslot : f3_cslot_reg;
  wire unpin_second = (d_rel == 2'd2) || ((d_rel != 2'd0) && f_release);
  wire [CSLOT_W-1:0] unpin_second_slot = (d_rel == 2'd2) ? d_cslot : f3_cslot_reg;
  wire [`DN_UNPIN_W-1:0] unpin_out;

  dn_wqe_queue #(
      .WIDTH  (CSLOT_W),
      .DEPTH  (QUEUE_DEPTH),
      .INDEX_W(3)
  ) u_unpin_queue (
      .clk         (clk),
      .rst         (rst),
      .first_valid (unpin_first),
      .first_data  (unpin_first_slot),
      .second_valid(unpin_second),
      .second_data (unpin_second_slot),
      .m_valid     (unpin_valid),
      .m_ready     (1'b1),
      .m_data      (unpin_out[CSLOT_W-1:0]),
      .count       (unpin_count)
  );

  assign unpin_out[`DN_UNPIN_PIN] = `DN_PIN_LONG;
  assign m_wunpin_data = unpin_out;

  // active bit requests: a free's SET goes ahead of the decision's clear
  // An unpark write holds the decision, so at most two requests come in a
  // cycle.
  wire set_push = f3_freed && flag_of(budget_clear_reg, f3_cslot_reg);
  wire clear_push = (d_act && (d_parked ? parked_now : (d_held || fetch_all || budget_full))) ||
                    (d_go && d_noqp);
  wire [`DN_ACTREQ_W-1:0] set_req = {16'd0, f3_qpn_reg, `DN_ACTOP_SET};
  wire [`DN_ACTREQ_W-1:0] unpark_req = {16'd0, unpark_qpn_reg, `DN_ACTOP_SET};
  wire [1:0] clear_op = (d_held && !d_parked) ? `DN_ACTOP_CLEAR_IDLE :
                       (d_act && !fetch_all) ? `DN_ACTOP_CLEAR_BUDGET : `DN_ACTOP_CLEAR_IF_PI;
  wire [`DN_ACTREQ_W-1:0] clear_req = {d_pi_reg, d_qpn_reg, clear_op};
  wire later_push = unpark_write || clear_push;
  wire [`DN_ACTREQ_W-1:0] later_req = unpark_write ? unpark_req : clear_req;

  dn_wqe_queue #(
      .WIDTH  (`DN_ACTREQ_W),
      .DEPTH  (QUEUE_DEPTH),
      .INDEX_W(3)
  ) u_actreq_queue (
      .clk         (clk),
      .rst         (rst),
      .first_valid (set_push || later_push),
      .first_data  (set_push ? set_req : later_req),
      .second_valid(set_push && later_push),
      .second_data (later_req),
      .m_valid     (actreq_valid),
      .m_ready     (m_actreq_ready),
      .m_data      (m_actreq_data),
      .count       (actreq_count)
  );

  always @(posedge clk) begin
    if (rst) begin
      pinned_reg       <= {CSLOTS{1'b0}};
      budget_clear_reg <= {CSLOTS{1'b0}};
      err_reg          <= {CSLOTS{1'b0}};
      parked_reg       <= {CSLOTS{1'b0}};
      keep_reg         <= {CSLOTS{1'b0}};
      rgen_reg         <= {CSLOTS{1'b0}};
      for (i = 0; i < CLASSES; i = i + 1) begin
        class_use_reg[i] <= {CUSE_W{1'b0}};
      end
    end else begin
      if (s_qperr_valid && flag_of(pinned_reg, qperr_cslot)) begin
        err_reg[qperr_cslot] <= 1'b1;
      end

      if (f3_valid_reg) begin
        budget_clear_reg[f3_cslot_reg] <= 1'b0;
      end

      if (f_last) begin
        pinned_reg[f3_cslot_reg] <= 1'b0;
        err_reg[f3_cslot_reg]    <= 1'b0;
      end

      // park and unpark
      // A parked QP keeps its long pin until its first fetch after the
      // unpark, because reliability keeps its timer per cache slot.
      if (f3_valid_reg && f3_in_range_reg && f3_park_reg) begin
        parked_reg[f3_cslot_reg] <= 1'b1;
        keep_reg[f3_cslot_reg]   <= 1'b1;
        rgen_reg[f3_cslot_reg]   <= ~flag_of(rgen_reg, f3_cslot_reg);
      end
      if (dynfill_write && (dynfill_slot < CSLOTS)) begin
        rgen_reg[dynfill_slot] <= 1'b0;
      end
      if (unpark_write) begin
        parked_reg[unpark_cslot_reg] <= 1'b0;
      end
      if (d_write && d_in_range_reg) begin
        keep_reg[d_cslot] <= 1'b0;
      end

      if (d_act) begin
        pinned_reg[d_cslot] <= d_target;
        if (!d_target) begin
          err_reg[d_cslot] <= 1'b0;
        end
        if (budget_full) begin
          budget_clear_reg[d_cslot] <= 1'b1;
        end
      end

      for (i = 0; i < CLASSES; i = i + 1) begin
        class_use_reg[i] <= class_use_reg[i] +
                            ((d_act && d_class == i[2:0]) ? {6'd0, count} : {CUSE_W{1'b0}}) -
                            ((f3_freed && f3_class_reg == i[2:0]) ? 10'd1 : {CUSE_W{1'b0}});
      end
    end
  end

  // ==========================================================================
  // Fetch and slot buffer
  // ==========================================================================
  dn_wqe_fetch u_fetch (
      .clk              (clk),
      .rst              (rst),
      .load_valid       (d_write),
      .load_ready       (load_ready),
      .load_qpn         (d_qpn_reg),
      .load_cslot       (d_cslot),
      .load_class       (d_class),
      .load_flushed     (d_flushed),
      .load_base        (d_base),
      .load_log         (d_log),
      .load_index       (d_index),
      .load_count       (count),
      .load_rgen        (flag_of(rgen_reg, d_cslot)),
      .qperr_valid      (s_qperr_valid),
      .qperr_cslot      (qperr_cslot),
      .park_valid       (park_now),
      .park_cslot       (f3_cslot_reg),
      .free_valid       (f2_valid_reg && f2_free),
      .free_slot        (f2_slot_reg),
      .owner_rd_en      (f1_take),
      .owner_rd_slot    (s_wfree_data[`DN_WFREE_WSLOT]),
      .owner_rd_data    (f2_owner),
      .m_wqerd_valid    (wqerd_valid),
      .m_wqerd_ready    (m_wqerd_ready),
      .m_wqerd_data     (m_wqerd_data),
      .s_wqerd_rsp_valid(s_wqerd_rsp_valid),
      .s_wqerd_rsp_data (s_wqerd_rsp_data),
      .m_wqev_valid     (wqev_valid),
      .m_wqev_ready     (m_wqev_ready),
      .m_wqev_data      (m_wqev_data),
      .s_swrd_valid     (s_swrd_valid),
      .s_swrd_ready     (s_swrd_ready),
      .s_swrd_data      (s_swrd_data),
      .m_swrd_rsp_valid (swrd_rsp_valid),
      .m_swrd_rsp_data  (m_swrd_rsp_data),
      .s_lwrd_valid     (s_lwrd_valid),
      .s_lwrd_ready     (s_lwrd_ready),
      .s_lwrd_data      (s_lwrd_data),
      .m_lwrd_rsp_valid (lwrd_rsp_valid),
      .m_lwrd_rsp_data  (m_lwrd_rsp_data),
      .m_touch_valid    (touch_valid),
      .m_touch_data     (m_touch_data)
  );

endmodule
