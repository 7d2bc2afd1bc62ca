// ----------------------------------------------------------------------------
// dn_qpc.v
// QP context cache, four ways with overflow
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_qpc (
    input  wire                      clk,
    input  wire                      rst,
    // only the context table base is read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [     `DN_CFG_W-1:0] cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                      init_done,
    // commands
    input  wire                      s_cmd_valid,
    input  wire [     `DN_CMD_W-1:0] s_cmd_data,
    output wire                      cmd_done,
    output wire [               7:0] cmd_status,
    // context lookups
    input  wire                      s_wctx_valid,
    output wire                      s_wctx_ready,
    input  wire [  `DN_CTXREQ_W-1:0] s_wctx_data,
    output wire                      m_wctx_rsp_valid,
    output wire [  `DN_CTXRSP_W-1:0] m_wctx_rsp_data,
    input  wire                      s_sctx_valid,
    output wire                      s_sctx_ready,
    input  wire [  `DN_CTXREQ_W-1:0] s_sctx_data,
    output wire                      m_sctx_rsp_valid,
    output wire [  `DN_CTXRSP_W-1:0] m_sctx_rsp_data,
    input  wire                      s_cctx_valid,
    output wire                      s_cctx_ready,
    input  wire [  `DN_CTXREQ_W-1:0] s_cctx_data,
    output wire                      m_cctx_rsp_valid,
    output wire [  `DN_CTXRSP_W-1:0] m_cctx_rsp_data,
    input  wire                      s_rctx_valid,
    output wire                      s_rctx_ready,
    input  wire [  `DN_CTXREQ_W-1:0] s_rctx_data,
    output wire                      m_rctx_rsp_valid,
    output wire [  `DN_CTXRSP_W-1:0] m_rctx_rsp_data,
    // pin releases
    input  wire                      s_wunpin_valid,
    input  wire [   `DN_UNPIN_W-1:0] s_wunpin_data,
    input  wire                      s_bunpin_valid,
    input  wire [   `DN_UNPIN_W-1:0] s_bunpin_data,
    input  wire                      s_xunpin_valid,
    input  wire [   `DN_UNPIN_W-1:0] s_xunpin_data,
    input  wire                      s_punpin_valid,
    input  wire [   `DN_UNPIN_W-1:0] s_punpin_data,
    input  wire                      s_cunpin_valid,
    input  wire [   `DN_UNPIN_W-1:0] s_cunpin_data,
    // connection segment reads
    input  wire                      s_bconn_valid,
    output wire                      s_bconn_ready,
    input  wire [   `DN_CSLOT_W-1:0] s_bconn_data,
    output wire                      m_bconn_rsp_valid,
    output wire [`DN_QPC_CONN_W-1:0] m_bconn_rsp_data,
    input  wire                      s_rconn_valid,
    output wire                      s_rconn_ready,
    input  wire [   `DN_CSLOT_W-1:0] s_rconn_data,
    output wire                      m_rconn_rsp_valid,
    output wire [`DN_QPC_CONN_W-1:0] m_rconn_rsp_data,
    // dynamic half
    output wire                      m_dynfill_valid,
    output reg  [ `DN_DYNFILL_W-1:0] m_dynfill_data,
    output wire                      m_dyngather_valid,
    output reg  [   `DN_CSLOT_W-1:0] m_dyngather_data,
    input  wire [ `DN_QPC_DYN_W-1:0] s_gather_data,
    // QP state changes
    input  wire                      s_qpst_valid,
    output wire                      s_qpst_ready,
    input  wire [    `DN_QPST_W-1:0] s_qpst_data,
    // host reads
    output wire                      m_ctxrd_valid,
    input  wire                      m_ctxrd_ready,
    output reg  [   `DN_RDREQ_W-1:0] m_ctxrd_data,
    input  wire                      s_ctxrd_rsp_valid,
    // a context line is one beat, so beat number and last are not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [   `DN_RDDAT_W-1:0] s_ctxrd_rsp_data,
    /* verilator lint_on UNUSEDSIGNAL */
    // host writes
    output wire                      m_ctxwr_valid,
    input  wire                      m_ctxwr_ready,
    output wire [  `DN_WRBEAT_W-1:0] m_ctxwr_data,
    input  wire                      s_ctxwr_rsp_valid,
    input  wire [  `DN_WRDONE_W-1:0] s_ctxwr_rsp_data
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam SETS = `DN_QPC_SETS;
  localparam SET_SLOTS = `DN_QPC_SETS * `DN_QPC_WAYS;
  localparam OVF = `DN_QPC_OVERFLOW;
  localparam SLOTS = `DN_CSLOTS;
  localparam SLOT_W = `DN_CSLOT_W;
  localparam QPN_W = `DN_QPN_W;
  localparam MSHRS = 8;
  localparam WBS = 8;
  localparam WAITERS = 16;
  localparam WAIT_W = 4;
  localparam READ_DELAY = 3'd4;
  localparam REFRESH_ID = 4'd8;

  // request bundle
  localparam REQ_W = 29;
  localparam SRC_WCTX = 3'd0;
  localparam SRC_SCTX = 3'd1;
  localparam SRC_CCTX = 3'd2;
  localparam SRC_RCTX = 3'd3;
  localparam SRC_CMD = 3'd4;
  localparam SRC_QPST = 3'd5;
  localparam OP_LOOKUP = 2'd0;
  localparam OP_CREATE = 2'd1;
  localparam OP_DESTROY = 2'd2;
  localparam OP_STATE = 2'd3;

  // ==========================================================================
  // Request bundle helpers
  // ==========================================================================
  function [REQ_W-1:0] pack_req;
    input [2:0] source;
    input [1:0] op;
    input [`DN_CTXREQ_W-1:0] request;
    begin
      pack_req = {
        source, op, request[`DN_CTXREQ_PIN], request[`DN_CTXREQ_TAG], request[`DN_CTXREQ_QPN]
      };
    end
  endfunction

  function [3:0] mark_used;
    input [3:0] used;
    input [1:0] way;
    reg [3:0] marked;
    begin
      marked = used | (4'b0001 << way);
      mark_used = (marked == 4'b1111) ? (4'b0001 << way) : marked;
    end
  endfunction

  function [2:0] pick5;
    input [4:0] request;
    input [2:0] last;
    integer k;
    reg [3:0] index;
    reg [7:0] padded;
    reg found;
    begin
      padded = {3'b000, request};
      pick5  = 3'd0;
      found  = 1'b0;
      for (k = 1; k <= 5; k = k + 1) begin
        index = {1'b0, last} + k[3:0];
        if (index >= 4'd5) index = index - 4'd5;
        if (!found && padded[index[2:0]]) begin
          pick5 = index[2:0];
          found = 1'b1;
        end
      end
    end
  endfunction

  // ==========================================================================
  // Slot state
  // ==========================================================================
  reg  [    SLOTS-1:0] slot_valid_reg;
  reg  [    SLOTS-1:0] slot_reserved_reg;
  reg  [    QPN_W-1:0] ovf_qpn_reg       [  0:OVF-1];
  reg  [`DN_QPS_W-1:0] slot_state_reg    [0:SLOTS-1];
  reg  [SET_SLOTS-1:0] recent_reg;
  reg  [     SETS-1:0] contended_reg;
  reg  [          5:0] contended_tag_reg [ 0:SETS-1];

  wire [    SLOTS-1:0] pinned_vec;
  wire [    SLOTS-1:0] long_vec;


  genvar g;

  // ==========================================================================
  // Misses
  // ==========================================================================
  reg     [      MSHRS-1:0] mshr_valid_reg;
  reg     [      MSHRS-1:0] mshr_issued_reg;
  reg     [      MSHRS-1:0] mshr_wb_hit_reg;
  reg     [      QPN_W-1:0] mshr_qpn_reg     [0:MSHRS-1];
  reg     [     SLOT_W-1:0] mshr_slot_reg    [0:MSHRS-1];
  reg     [            2:0] mshr_wb_index_reg[0:MSHRS-1];
  reg     [            2:0] mshr_delay_reg   [0:MSHRS-1];

  wire    [MSHRS*QPN_W-1:0] mshr_qpns;
  reg     [            2:0] mshr_free_index;
  integer                   i;

  generate
    for (g = 0; g < MSHRS; g = g + 1) begin : g_mshr_qpn
      assign mshr_qpns[QPN_W*g+:QPN_W] = mshr_qpn_reg[g];
    end
  endgenerate

  always @(*) begin
    mshr_free_index = 3'd0;
    for (i = MSHRS - 1; i >= 0; i = i - 1) begin
      if (!mshr_valid_reg[i]) mshr_free_index = i[2:0];
    end
  end

  wire                 mshr_free = !(&mshr_valid_reg);
  reg  [          2:0] mshr_read_index;
  reg                  mshr_read_any;
  wire                 mshr_read_load;

  wire [OVF*QPN_W-1:0] ovf_qpns;
  generate
    for (g = 0; g < OVF; g = g + 1) begin : g_ovf_qpn
      assign ovf_qpns[QPN_W*g+:QPN_W] = ovf_qpn_reg[g];
    end
  endgenerate

  // ==========================================================================
  // Outputs held low in reset
  // ==========================================================================
  reg  m_dynfill_valid_reg;
  reg  m_dyngather_valid_reg;
  reg  m_ctxrd_valid_reg;
  wire ctxwr_valid;
  wire cmd_done_pulse;
  wire bconn_rsp_valid;
  wire rconn_rsp_valid;
  wire rctx_rsp_valid;

  assign m_dynfill_valid   = m_dynfill_valid_reg && !rst;
  assign m_dyngather_valid = m_dyngather_valid_reg && !rst;
  assign m_ctxrd_valid     = m_ctxrd_valid_reg && !rst;
  assign m_ctxwr_valid     = ctxwr_valid && !rst;
  assign cmd_done          = cmd_done_pulse && !rst;
  assign m_bconn_rsp_valid = bconn_rsp_valid && !rst;
  assign m_rconn_rsp_valid = rconn_rsp_valid && !rst;
  assign m_rctx_rsp_valid  = rctx_rsp_valid && !rst;

  // ==========================================================================
  // Shared submodules
  // ==========================================================================
  wire             valid_init_done;
  wire [    127:0] tx_word;
  wire [    127:0] rx_word;
  wire             bitmap_wr_en;
  wire [      6:0] bitmap_wr_addr;
  wire [    127:0] bitmap_wr_data;
  wire             tx_bitmap_rd;
  wire             rx_bitmap_rd;
  wire [REQ_W-1:0] tx_sel_req;
  wire [REQ_W-1:0] rx_sel_req;

  assign init_done = valid_init_done;

  dn_qpc_valid u_valid (
      .clk       (clk),
      .rst       (rst),
      .init_done (valid_init_done),
      .tx_rd_en  (tx_bitmap_rd),
      .tx_rd_addr(tx_sel_req[13:7]),
      .tx_rd_data(tx_word),
      .rx_rd_en  (rx_bitmap_rd),
      .rx_rd_addr(rx_sel_req[13:7]),
      .rx_rd_data(rx_word),
      .wr_en     (bitmap_wr_en),
      .wr_addr   (bitmap_wr_addr),
      .wr_data   (bitmap_wr_data)
  );

  // write-back buffer
  wire                     wb_alloc;
  wire [        QPN_W-1:0] wb_alloc_qpn;
  wire                     wb_free_any;
  wire [              2:0] wb_free_index;
  wire [          WBS-1:0] wb_live;
  wire [    WBS*QPN_W-1:0] wb_qpns;
  wire                     wb_capture;
  wire [              2:0] wb_capture_index;
  wire [`DN_QPC_DYN_W-1:0] capture_data;
  wire                     wb_lock;
  wire [              2:0] wb_lock_index;
  wire                     wb_unlock;
  wire [              2:0] wb_unlock_index;
  wire [              2:0] wb_rd_index;
  wire [`DN_QPC_DYN_W-1:0] wb_rd_data;
  wire                     wb_free_event;

  dn_qpc_wb #(
      .ENTRIES(WBS)
  ) u_wb (
      .clk              (clk),
      .rst              (rst),
      .qpc_base         (cfg[`DN_CFG_QPC_BASE]),
      .alloc_valid      (wb_alloc),
      .alloc_qpn        (wb_alloc_qpn),
      .free_any         (wb_free_any),
      .free_index       (wb_free_index),
      .live             (wb_live),
      .qpns             (wb_qpns),
      .capture_valid    (wb_capture),
      .capture_index    (wb_capture_index),
      .capture_data     (capture_data),
      .lock_valid       (wb_lock),
      .lock_index       (wb_lock_index),
      .unlock_valid     (wb_unlock),
      .unlock_index     (wb_unlock_index),
      .rd_index         (wb_rd_index),
      .rd_data          (wb_rd_data),
      .free_event       (wb_free_event),
      .m_ctxwr_valid    (ctxwr_valid),
      .m_ctxwr_ready    (m_ctxwr_ready),
      .m_ctxwr_data     (m_ctxwr_data),
      .s_ctxwr_rsp_valid(s_ctxwr_rsp_valid),
      .s_ctxwr_rsp_data (s_ctxwr_rsp_data)
  );

  // commands
  wire                     cmd_req_valid;
  wire                     cmd_req_ready;
  wire [              1:0] cmd_req_op;
  wire [              1:0] cmd_req_pin;
  wire [        QPN_W-1:0] cmd_req_qpn;
  wire                     cmd_rsp_valid;
  wire [              1:0] cmd_rsp_status;
  wire [       SLOT_W-1:0] cmd_rsp_slot;
  wire                     cmd_gather_valid;
  wire                     cmd_gather_grant;
  wire                     cmd_gather_done;
  wire                     cmd_refresh_valid;
  wire                     cmd_refresh_ready;
  wire                     cmd_refresh_done;
  wire                     cmd_refresh_err;
  wire [       SLOT_W-1:0] cmd_slot;
  wire                     cmd_patch;
  wire [`DN_QPC_DYN_W-1:0] cmd_patch_data;
  wire                     cmd_state_valid;
  wire [    `DN_QPS_W-1:0] cmd_state_value;
  wire                     cmd_unpin_valid;

  dn_qpc_cmd u_cmd (
      .clk              (clk),
      .rst              (rst),
      .s_cmd_valid      (s_cmd_valid && valid_init_done),
      .s_cmd_data       (s_cmd_data),
      .cmd_done         (cmd_done_pulse),
      .cmd_status       (cmd_status),
      .req_valid        (cmd_req_valid),
      .req_ready        (cmd_req_ready),
      .req_op           (cmd_req_op),
      .req_pin          (cmd_req_pin),
      .req_qpn          (cmd_req_qpn),
      .rsp_valid        (cmd_rsp_valid),
      .rsp_status       (cmd_rsp_status),
      .rsp_slot         (cmd_rsp_slot),
      .gather_valid     (cmd_gather_valid),
      .gather_grant     (cmd_gather_grant),
      .gather_data_valid(cmd_gather_done),
      .gather_data      (capture_data),
      .refresh_valid    (cmd_refresh_valid),
      .refresh_ready    (cmd_refresh_ready),
      .refresh_done     (cmd_refresh_done),
      .refresh_err      (cmd_refresh_err),
      .slot             (cmd_slot),
      .patch            (cmd_patch),
      .patch_data       (cmd_patch_data),
      .state_valid      (cmd_state_valid),
      .state_value      (cmd_state_value),
      .unpin_valid      (cmd_unpin_valid)
  );

  // ==========================================================================
  // Transmit-side request selection
  // ==========================================================================
  wire tx_replay_valid;
  wire [WAIT_W-1:0] tx_replay_index;
  wire [REQ_W-1:0] tx_replay_req;
  wire tx_room;
  reg [2:0] tx_last_reg;
  reg tx_last_replay_reg;

  wire [4:0] tx_new = {s_qpst_valid, cmd_req_valid, s_cctx_valid, s_sctx_valid, s_wctx_valid};
  wire [2:0] tx_pick = pick5(tx_new, tx_last_reg);
  wire tx_any_new = (|tx_new) && tx_room && valid_init_done && !rst;
  wire tx_take_replay = tx_replay_valid && !rst && (!tx_any_new || !tx_last_replay_reg);
  wire tx_take_new = tx_any_new && !tx_take_replay;

  reg [REQ_W-1:0] tx_new_req;
  always @(*) begin
    case (tx_pick)
      3'd0: tx_new_req = pack_req(SRC_WCTX, OP_LOOKUP, s_wctx_data);
      3'd1: tx_new_req = pack_req(SRC_SCTX, OP_LOOKUP, s_sctx_data);
      3'd2: tx_new_req = pack_req(SRC_CCTX, OP_LOOKUP, s_cctx_data);
      3'd3: tx_new_req = {SRC_CMD, cmd_req_op, cmd_req_pin, 8'd0, cmd_req_qpn};
      default: begin
        tx_new_req = {
          SRC_QPST,
          OP_STATE,
          `DN_PIN_NONE,
          5'd0,
          s_qpst_data[`DN_QPST_STATE],
          s_qpst_data[`DN_QPST_QPN]
        };
      end
    endcase
  end

  assign s_wctx_ready  = tx_take_new && (tx_pick == 3'd0);
  assign s_sctx_ready  = tx_take_new && (tx_pick == 3'd1);
  assign s_cctx_ready  = tx_take_new && (tx_pick == 3'd2);
  assign cmd_req_ready = tx_take_new && (tx_pick == 3'd3);
  assign s_qpst_ready  = tx_take_new && (tx_pick == 3'd4);
  assign tx_sel_req    = tx_take_replay ? tx_replay_req : tx_new_req;
  assign tx_bitmap_rd  = tx_take_replay || tx_take_new;

  // ==========================================================================
  // Receive-side request selection
  // ==========================================================================
  wire rx_replay_valid;
  wire [WAIT_W-1:0] rx_replay_index;
  wire [REQ_W-1:0] rx_replay_req;
  wire rx_room;
  reg rx_last_replay_reg;

  wire rx_any_new = s_rctx_valid && rx_room && valid_init_done && !rst;
  wire rx_take_replay = rx_replay_valid && !rst && (!rx_any_new || !rx_last_replay_reg);
  wire rx_take_new = rx_any_new && !rx_take_replay;

  assign s_rctx_ready = rx_take_new;
  assign rx_sel_req   = rx_take_replay ? rx_replay_req : pack_req(SRC_RCTX, OP_LOOKUP, s_rctx_data);
  assign rx_bitmap_rd = rx_take_replay || rx_take_new;

  // ==========================================================================
  // Tag stage registers
  // ==========================================================================
  reg              tx_st1_valid;
  reg              tx_st1_replay;
  reg [WAIT_W-1:0] tx_st1_widx;
  reg [ REQ_W-1:0] tx_st1_req;
  reg              rx_st1_valid;
  reg              rx_st1_replay;
  reg [WAIT_W-1:0] rx_st1_widx;
  reg [ REQ_W-1:0] rx_st1_req;

  always @(posedge clk) begin
    if (rst) begin
      tx_st1_valid       <= 1'b0;
      rx_st1_valid       <= 1'b0;
      tx_last_reg        <= 3'd4;
      tx_last_replay_reg <= 1'b0;
      rx_last_replay_reg <= 1'b0;
    end else begin
      tx_st1_valid       <= tx_take_replay || tx_take_new;
      rx_st1_valid       <= rx_take_replay || rx_take_new;
      tx_last_replay_reg <= tx_take_replay;
      rx_last_replay_reg <= rx_take_replay;
      if (tx_take_new) begin
        tx_last_reg <= tx_pick;
      end
    end
  end

  always @(posedge clk) begin
    tx_st1_req    <= tx_sel_req;
    tx_st1_replay <= tx_take_replay;
    tx_st1_widx   <= tx_replay_index;
    rx_st1_req    <= rx_sel_req;
    rx_st1_replay <= rx_take_replay;
    rx_st1_widx   <= rx_replay_index;
  end

  wire [QPN_W-1:0] tx_qpn = tx_st1_req[13:0];
  wire [      7:0] tx_tag = tx_st1_req[21:14];
  wire [      1:0] tx_pin = tx_st1_req[23:22];
  wire [      1:0] tx_op = tx_st1_req[25:24];
  wire [      2:0] tx_src = tx_st1_req[28:26];
  wire [      7:0] tx_set = tx_qpn[7:0];
  wire [QPN_W-1:0] rx_qpn = rx_st1_req[13:0];
  wire [      7:0] rx_tag = rx_st1_req[21:14];
  wire [      1:0] rx_pin = rx_st1_req[23:22];
  wire [      7:0] rx_set = rx_qpn[7:0];

  // ==========================================================================
  // Way tags, one word of four tags per set
  // ==========================================================================
  // Each probe side reads its own copy, and both copies take every write. A
  // set written at the edge that ends a read returns the old word, so the last
  // written word is held one cycle and replaces it.
  wire             tag_write;
  wire [      7:0] tag_write_set;
  wire [     23:0] tag_write_word;
  wire [     23:0] tx_tag_rdata;
  wire [     23:0] rx_tag_rdata;
  reg              tag_last_valid_reg;
  reg  [      7:0] tag_last_set_reg;
  reg  [     23:0] tag_last_word_reg;

  dn_ram_1r1w #(
      .DEPTH(SETS),
      .WIDTH(24)
  ) u_tx_tag_ram (
      .clk    (clk),
      .wr_en  (tag_write),
      .wr_addr(tag_write_set),
      .wr_data(tag_write_word),
      .rd_en  (tx_bitmap_rd),
      .rd_addr(tx_sel_req[7:0]),
      .rd_data(tx_tag_rdata)
  );

  dn_ram_1r1w #(
      .DEPTH(SETS),
      .WIDTH(24)
  ) u_rx_tag_ram (
      .clk    (clk),
      .wr_en  (tag_write),
      .wr_addr(tag_write_set),
      .wr_data(tag_write_word),
      .rd_en  (rx_bitmap_rd),
      .rd_addr(rx_sel_req[7:0]),
      .rd_data(rx_tag_rdata)
  );

  always @(posedge clk) begin
    if (rst) begin
      tag_last_valid_reg <= 1'b0;
    end else begin
      tag_last_valid_reg <= tag_write;
    end
  end

  always @(posedge clk) begin
    if (tag_write) begin
      tag_last_set_reg  <= tag_write_set;
      tag_last_word_reg <= tag_write_word;
    end
  end

  wire tx_tag_bypass = tag_last_valid_reg && (tag_last_set_reg == tx_set);
  wire rx_tag_bypass = tag_last_valid_reg && (tag_last_set_reg == rx_set);

  // ==========================================================================
  // Set views
  // ==========================================================================
  wire [3:0] tx_way_valid = slot_valid_reg[{1'b0, tx_set, 2'b00}+:4];
  wire [3:0] tx_way_reserved = slot_reserved_reg[{1'b0, tx_set, 2'b00}+:4];
  wire [3:0] tx_way_pinned = pinned_vec[{1'b0, tx_set, 2'b00}+:4];
  wire [3:0] tx_way_long = long_vec[{1'b0, tx_set, 2'b00}+:4];
  wire [3:0] tx_way_recent = recent_reg[{tx_set, 2'b00}+:4];
  wire [23:0] tx_way_tags = tx_tag_bypass ? tag_last_word_reg : tx_tag_rdata;
  wire [3:0] rx_way_valid = slot_valid_reg[{1'b0, rx_set, 2'b00}+:4];
  wire [3:0] rx_way_reserved = slot_reserved_reg[{1'b0, rx_set, 2'b00}+:4];
  wire [3:0] rx_way_pinned = pinned_vec[{1'b0, rx_set, 2'b00}+:4];
  wire [3:0] rx_way_long = long_vec[{1'b0, rx_set, 2'b00}+:4];
  wire [3:0] rx_way_recent = recent_reg[{rx_set, 2'b00}+:4];
  wire [23:0] rx_way_tags = rx_tag_bypass ? tag_last_word_reg : rx_tag_rdata;

  // The other side's hit in this cycle is kept out of the victims, because its
  // pin lands at the same edge as the eviction would.
  wire [3:0] tx_way_exclude;
  wire [3:0] rx_way_exclude;
  wire [15:0] tx_ovf_exclude;
  wire [15:0] rx_ovf_exclude;

  generate
    for (g = 0; g < 4; g = g + 1) begin : g_way_exclude
      assign tx_way_exclude[g] = rx_st1_valid && (rx_set == tx_set) && tx_way_valid[g] &&
                                 (tx_way_tags[6*g+:6] == rx_qpn[13:8]);
      assign rx_way_exclude[g] = tx_st1_valid && (tx_set == rx_set) && rx_way_valid[g] &&
                                 (rx_way_tags[6*g+:6] == tx_qpn[13:8]);
    end
    for (g = 0; g < OVF; g = g + 1) begin : g_ovf_exclude
      assign tx_ovf_exclude[g] = rx_st1_valid && slot_valid_reg[SET_SLOTS+g] &&
                                 (ovf_qpn_reg[g] == rx_qpn);
      assign rx_ovf_exclude[g] = tx_st1_valid && slot_valid_reg[SET_SLOTS+g] &&
                                 (ovf_qpn_reg[g] == tx_qpn);
    end
  endgenerate

  // ==========================================================================
  // Probes
  // ==========================================================================
  // the receive side never changes state or the bitmap, and the raw hits
  // stay inside the probes
  // slang lint_off unused-but-set-net
  /* verilator lint_off UNUSEDSIGNAL */
  wire              tx_hit;
  wire              rx_hit;
  wire              rx_state_write;
  wire              rx_bitmap_set;
  wire              rx_bitmap_clear;
  /* verilator lint_on UNUSEDSIGNAL */
  // slang lint_on unused-but-set-net
  wire [SLOT_W-1:0] tx_hit_slot;
  wire              tx_want;
  wire              tx_respond;
  wire [       1:0] tx_status;
  wire              tx_do_pin;
  wire              tx_join;
  wire [       2:0] tx_join_mshr;
  wire              tx_park;
  wire              tx_alloc;
  wire [SLOT_W-1:0] tx_alloc_slot;
  wire              tx_alloc_set;
  wire [       3:0] tx_alloc_ovf;
  wire              tx_evict;
  wire [SLOT_W-1:0] tx_evict_slot;
  wire [ QPN_W-1:0] tx_evict_qpn;
  wire              tx_wb_hit;
  wire [       2:0] tx_wb_index;
  wire              tx_state_write;
  wire              tx_mark;
  wire [       1:0] tx_mark_way;
  wire              tx_set_contended;
  wire              tx_clear_contended;
  wire              tx_bitmap_set;
  wire              tx_bitmap_clear;
  wire              tx_grant;

  wire [SLOT_W-1:0] rx_hit_slot;
  wire              rx_want;
  wire              rx_respond;
  wire [       1:0] rx_status;
  wire              rx_do_pin;
  wire              rx_join;
  wire [       2:0] rx_join_mshr;
  wire              rx_park;
  wire              rx_alloc;
  wire [SLOT_W-1:0] rx_alloc_slot;
  wire              rx_alloc_set;
  wire [       3:0] rx_alloc_ovf;
  wire              rx_evict;
  wire [SLOT_W-1:0] rx_evict_slot;
  wire [ QPN_W-1:0] rx_evict_qpn;
  wire              rx_wb_hit;
  wire [       2:0] rx_wb_index;
  wire              rx_mark;
  wire [       1:0] rx_mark_way;
  wire              rx_set_contended;
  wire              rx_clear_contended;
  wire              rx_grant;

  reg               prio_tx_reg;

  assign tx_grant = tx_want && (!rx_want || prio_tx_reg);
  assign rx_grant = rx_want && !tx_grant;

  dn_qpc_probe #(
      .MSHRS(MSHRS),
      .WBS  (WBS)
  ) u_tx_probe (
      .req_valid      (tx_st1_valid),
      .req_create     (tx_op == OP_CREATE),
      .req_destroy    (tx_op == OP_DESTROY),
      .req_state      (tx_op == OP_STATE),
      .req_pin        (tx_pin),
      .req_qpn        (tx_qpn),
      .valid_bit      (tx_word[tx_qpn[6:0]]),
      .way_valid      (tx_way_valid),
      .way_reserved   (tx_way_reserved),
      .way_pinned     (tx_way_pinned),
      .way_long       (tx_way_long),
      .way_recent     (tx_way_recent),
      .way_exclude    (tx_way_exclude),
      .way_tags       (tx_way_tags),
      .ovf_valid      (slot_valid_reg[SLOTS-1:SET_SLOTS]),
      .ovf_reserved   (slot_reserved_reg[SLOTS-1:SET_SLOTS]),
      .ovf_pinned     (pinned_vec[SLOTS-1:SET_SLOTS]),
      .ovf_exclude    (tx_ovf_exclude),
      .ovf_qpns       (ovf_qpns),
      .mshr_valid     (mshr_valid_reg),
      .mshr_qpns      (mshr_qpns),
      .mshr_free      (mshr_free),
      .wb_live        (wb_live),
      .wb_qpns        (wb_qpns),
      .wb_free        (wb_free_any),
      .contended      (contended_reg[tx_set]),
      .contended_tag  (contended_tag_reg[tx_set]),
      .grant          (tx_grant),
      .hit            (tx_hit),
      .hit_slot       (tx_hit_slot),
      .want_alloc     (tx_want),
      .respond        (tx_respond),
      .status         (tx_status),
      .pin            (tx_do_pin),
      .merge          (tx_join),
      .merge_mshr     (tx_join_mshr),
      .park           (tx_park),
      .alloc          (tx_alloc),
      .alloc_slot     (tx_alloc_slot),
      .alloc_set_way  (tx_alloc_set),
      .alloc_ovf      (tx_alloc_ovf),
      .evict          (tx_evict),
      .evict_slot     (tx_evict_slot),
      .evict_qpn      (tx_evict_qpn),
      .wb_hit         (tx_wb_hit),
      .wb_index       (tx_wb_index),
      .state_write    (tx_state_write),
      .mark_recent    (tx_mark),
      .mark_way       (tx_mark_way),
      .set_contended  (tx_set_contended),
      .clear_contended(tx_clear_contended),
      .bitmap_set     (tx_bitmap_set),
      .bitmap_clear   (tx_bitmap_clear)
  );

  dn_qpc_probe #(
      .MSHRS(MSHRS),
      .WBS  (WBS)
  ) u_rx_probe (
      .req_valid      (rx_st1_valid),
      .req_create     (1'b0),
      .req_destroy    (1'b0),
      .req_state      (1'b0),
      .req_pin        (rx_pin),
      .req_qpn        (rx_qpn),
      .valid_bit      (rx_word[rx_qpn[6:0]]),
      .way_valid      (rx_way_valid),
      .way_reserved   (rx_way_reserved),
      .way_pinned     (rx_way_pinned),
      .way_long       (rx_way_long),
      .way_recent     (rx_way_recent),
      .way_exclude    (rx_way_exclude),
      .way_tags       (rx_way_tags),
      .ovf_valid      (slot_valid_reg[SLOTS-1:SET_SLOTS]),
      .ovf_reserved   (slot_reserved_reg[SLOTS-1:SET_SLOTS]),
      .ovf_pinned     (pinned_vec[SLOTS-1:SET_SLOTS]),
      .ovf_exclude    (rx_ovf_exclude),
      .ovf_qpns       (ovf_qpns),
      .mshr_valid     (mshr_valid_reg),
      .mshr_qpns      (mshr_qpns),
      .mshr_free      (mshr_free),
      .wb_live        (wb_live),
      .wb_qpns        (wb_qpns),
      .wb_free        (wb_free_any),
      .contended      (contended_reg[rx_set]),
      .contended_tag  (contended_tag_reg[rx_set]),
      .grant          (rx_grant),
      .hit            (rx_hit),
      .hit_slot       (rx_hit_slot),
      .want_alloc     (rx_want),
      .respond        (rx_respond),
      .status         (rx_status),
      .pin            (rx_do_pin),
      .merge          (rx_join),
      .merge_mshr     (rx_join_mshr),
      .park           (rx_park),
      .alloc          (rx_alloc),
      .alloc_slot     (rx_alloc_slot),
      .alloc_set_way  (rx_alloc_set),
      .alloc_ovf      (rx_alloc_ovf),
      .evict          (rx_evict),
      .evict_slot     (rx_evict_slot),
      .evict_qpn      (rx_evict_qpn),
      .wb_hit         (rx_wb_hit),
      .wb_index       (rx_wb_index),
      .state_write    (rx_state_write),
      .mark_recent    (rx_mark),
      .mark_way       (rx_mark_way),
      .set_contended  (rx_set_contended),
      .clear_contended(rx_clear_contended),
      .bitmap_set     (rx_bitmap_set),
      .bitmap_clear   (rx_bitmap_clear)
  );

  // ==========================================================================
  // Granted allocation
  // ==========================================================================
  wire any_alloc = tx_alloc || rx_alloc;
  wire any_evict = tx_evict || rx_evict;
  wire [SLOT_W-1:0] alloc_slot = tx_alloc ? tx_alloc_slot : rx_alloc_slot;
  wire alloc_set = tx_alloc ? tx_alloc_set : rx_alloc_set;
  wire [3:0] alloc_ovf = tx_alloc ? tx_alloc_ovf : rx_alloc_ovf;
  wire [QPN_W-1:0] alloc_qpn = tx_alloc ? tx_qpn : rx_qpn;
  wire alloc_wb_hit = tx_alloc ? tx_wb_hit : rx_wb_hit;
  wire [2:0] alloc_wb_index = tx_alloc ? tx_wb_index : rx_wb_index;
  wire [SLOT_W-1:0] evict_slot = tx_evict ? tx_evict_slot : rx_evict_slot;
  wire [QPN_W-1:0] evict_qpn = tx_evict ? tx_evict_qpn : rx_evict_qpn;

  // tag write, the other three ways from the allocating side's read
  wire [23:0] alloc_tags = tx_alloc ? tx_way_tags : rx_way_tags;
  wire [3:0] alloc_way_bit = 4'b0001 << alloc_slot[1:0];

  generate
    for (g = 0; g < 4; g = g + 1) begin : g_tag_word
      assign tag_write_word[6*g+:6] = alloc_way_bit[g] ? alloc_qpn[13:8] : alloc_tags[6*g+:6];
    end
  endgenerate

  assign tag_write     = any_alloc && alloc_set;
  assign tag_write_set = alloc_slot[9:2];

  assign wb_alloc      = any_evict;
  assign wb_alloc_qpn  = evict_qpn;
  assign wb_lock       = any_alloc && alloc_wb_hit;
  assign wb_lock_index = alloc_wb_index;

  // bitmap read-modify-write, only commands change it
  wire [127:0] tx_bit = {127'd0, 1'b1} << tx_qpn[6:0];
  assign bitmap_wr_en   = tx_bitmap_set || tx_bitmap_clear;
  assign bitmap_wr_addr = tx_qpn[13:7];
  assign bitmap_wr_data = tx_bitmap_set ? (tx_word | tx_bit) : (tx_word & ~tx_bit);

  // Slot numbers past the last overflow entry never occur, and reads of them
  // are given a fixed value so synthesis and simulation agree.
  wire [`DN_QPS_W-1:0] cmd_state = (cmd_slot < SLOTS) ? slot_state_reg[cmd_slot] : `DN_QPS_RESET;
  wire [`DN_QPS_W-1:0] evict_state = (evict_slot < SLOTS) ? slot_state_reg[evict_slot] : `DN_QPS_RESET;
  wire [`DN_QPS_W-1:0] rx_hit_state = (rx_hit_slot < SLOTS) ? slot_state_reg[rx_hit_slot] : `DN_QPS_RESET;
  wire [`DN_QPS_W-1:0] tx_hit_state = (tx_hit_slot < SLOTS) ? slot_state_reg[tx_hit_slot] : `DN_QPS_RESET;

  // ==========================================================================
  // Fill stage
  // ==========================================================================
  reg fill_valid_reg;
  reg [3:0] fill_id_reg;
  reg fill_err_reg;
  reg [`DN_QPC_W-1:0] fill_data_reg;

  wire fill_refresh = fill_id_reg == REFRESH_ID;
  wire [2:0] fill_mshr = fill_id_reg[2:0];
  wire fill_done = fill_valid_reg && !fill_refresh;
  wire [SLOT_W-1:0] fill_slot = fill_refresh ? cmd_slot : mshr_slot_reg[fill_mshr];
  wire fill_wb_hit = mshr_wb_hit_reg[fill_mshr];
  wire [`DN_QPC_DYN_W-1:0] fill_dyn = fill_wb_hit ? wb_rd_data :
                                      fill_data_reg[`DN_QPC_W-1:`DN_QPC_CONN_W];
  wire [`DN_QPC_DYN_W-1:0] dynfill_dyn = fill_refresh ? cmd_patch_data : fill_dyn;
  wire dynfill_load = fill_valid_reg && !fill_err_reg && (!fill_refresh || cmd_patch);
  wire resource_event = fill_done || wb_free_event;

  assign wb_rd_index      = mshr_wb_index_reg[fill_mshr];
  assign wb_unlock        = fill_done && fill_wb_hit;
  assign wb_unlock_index  = mshr_wb_index_reg[fill_mshr];
  assign cmd_refresh_done = fill_valid_reg && fill_refresh;
  assign cmd_refresh_err  = fill_err_reg;

  // the user field carries the miss number or the reload mark
  /* verilator lint_off UNUSEDSIGNAL */
  wire [23:0] fill_user = s_ctxrd_rsp_data[`DN_RDDAT_USER];
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (rst) begin
      fill_valid_reg <= 1'b0;
    end else begin
      fill_valid_reg <= s_ctxrd_rsp_valid;
    end
  end

  always @(posedge clk) begin
    fill_id_reg   <= fill_user[3:0];
    fill_err_reg  <= s_ctxrd_rsp_data[`DN_RDDAT_ERR];
    fill_data_reg <= s_ctxrd_rsp_data[`DN_RDDAT_DATA];
  end

  always @(posedge clk) begin
    if (rst) begin
      m_dynfill_valid_reg <= 1'b0;
    end else begin
      m_dynfill_valid_reg <= dynfill_load;
    end
  end

  always @(posedge clk) begin
    if (dynfill_load) begin
      m_dynfill_data                    <= {`DN_DYNFILL_W{1'b0}};
      m_dynfill_data[`DN_DYNFILL_CSLOT] <= fill_slot;
      m_dynfill_data[`DN_DYNFILL_DATA]  <= dynfill_dyn;
    end
  end

  // ==========================================================================
  // Waiter pools
  // ==========================================================================
  wire [2:0] alloc_mshr = mshr_free_index;

  wire tx_park_any = tx_park || tx_join;
  wire tx_on_mshr = tx_alloc || tx_join;
  wire [2:0] tx_park_mshr = tx_alloc ? alloc_mshr : tx_join_mshr;
  wire       tx_park_wake = tx_on_mshr ? (tx_join && fill_done && fill_mshr == tx_join_mshr) :
                                         ((tx_want && !tx_grant) || resource_event);
  wire rx_park_any = rx_park || rx_join;
  wire rx_on_mshr = rx_alloc || rx_join;
  wire [2:0] rx_park_mshr = rx_alloc ? alloc_mshr : rx_join_mshr;
  wire       rx_park_wake = rx_on_mshr ? (rx_join && fill_done && fill_mshr == rx_join_mshr) :
                                         ((rx_want && !rx_grant) || resource_event);

  dn_qpc_wait #(
      .ENTRIES(WAITERS),
      .INDEX_W(WAIT_W),
      .REQ_W  (REQ_W)
  ) u_tx_wait (
      .clk              (clk),
      .rst              (rst),
      .park_valid       (tx_st1_valid && tx_park_any),
      .park_replay      (tx_st1_replay),
      .park_replay_index(tx_st1_widx),
      .park_req         (tx_st1_req),
      .park_on_mshr     (tx_on_mshr),
      .park_mshr        (tx_park_mshr),
      .park_wake        (tx_park_wake),
      .release_valid    (tx_st1_valid && tx_st1_replay && tx_respond),
      .release_index    (tx_st1_widx),
      .wake_mshr_valid  (fill_done),
      .wake_mshr        (fill_mshr),
      .wake_resource    (resource_event),
      .replay_valid     (tx_replay_valid),
      .replay_index     (tx_replay_index),
      .replay_req       (tx_replay_req),
      .replay_take      (tx_take_replay),
      .room             (tx_room)
  );

  dn_qpc_wait #(
      .ENTRIES(WAITERS),
      .INDEX_W(WAIT_W),
      .REQ_W  (REQ_W)
  ) u_rx_wait (
      .clk              (clk),
      .rst              (rst),
      .park_valid       (rx_st1_valid && rx_park_any),
      .park_replay      (rx_st1_replay),
      .park_replay_index(rx_st1_widx),
      .park_req         (rx_st1_req),
      .park_on_mshr     (rx_on_mshr),
      .park_mshr        (rx_park_mshr),
      .park_wake        (rx_park_wake),
      .release_valid    (rx_st1_valid && rx_st1_replay && rx_respond),
      .release_index    (rx_st1_widx),
      .wake_mshr_valid  (fill_done),
      .wake_mshr        (fill_mshr),
      .wake_resource    (resource_event),
      .replay_valid     (rx_replay_valid),
      .replay_index     (rx_replay_index),
      .replay_req       (rx_replay_req),
      .replay_take      (rx_take_replay),
      .room             (rx_room)
  );

  // ==========================================================================
  // Tag and MSHR update
  // ==========================================================================
  always @(posedge clk) begin
    if (rst) begin
      slot_valid_reg    <= {SLOTS{1'b0}};
      slot_reserved_reg <= {SLOTS{1'b0}};
      recent_reg        <= {SET_SLOTS{1'b0}};
      contended_reg     <= {SETS{1'b0}};
      mshr_valid_reg    <= {MSHRS{1'b0}};
      mshr_issued_reg   <= {MSHRS{1'b0}};
      mshr_wb_hit_reg   <= {MSHRS{1'b0}};
      prio_tx_reg       <= 1'b0;
      for (i = 0; i < SLOTS; i = i + 1) begin
        slot_state_reg[i] <= `DN_QPS_RESET;
      end
      for (i = 0; i < MSHRS; i = i + 1) begin
        mshr_delay_reg[i] <= 3'd0;
      end
    end else begin
      if (tx_want && rx_want) begin
        prio_tx_reg <= !prio_tx_reg;
      end

      for (i = 0; i < MSHRS; i = i + 1) begin
        if (mshr_delay_reg[i] != 3'd0) begin
          mshr_delay_reg[i] <= mshr_delay_reg[i] - 3'd1;
        end
      end

      // eviction
      if (any_evict) begin
        slot_valid_reg[evict_slot] <= 1'b0;
      end

      // allocation for a miss
      if (any_alloc) begin
        slot_valid_reg[alloc_slot]    <= 1'b0;
        slot_reserved_reg[alloc_slot] <= 1'b1;
        mshr_valid_reg[alloc_mshr]    <= 1'b1;
        mshr_issued_reg[alloc_mshr]   <= 1'b0;
        mshr_wb_hit_reg[alloc_mshr]   <= alloc_wb_hit;
        mshr_qpn_reg[alloc_mshr]      <= alloc_qpn;
        mshr_slot_reg[alloc_mshr]     <= alloc_slot;
        mshr_wb_index_reg[alloc_mshr] <= alloc_wb_index;
        mshr_delay_reg[alloc_mshr]    <= READ_DELAY;
        if (!alloc_set) begin
          ovf_qpn_reg[alloc_ovf] <= alloc_qpn;
        end
      end

      // read issue
      if (mshr_read_load) begin
        mshr_issued_reg[mshr_read_index] <= 1'b1;
      end

      // fill completion
      if (fill_done) begin
        mshr_valid_reg[fill_mshr]    <= 1'b0;
        slot_reserved_reg[fill_slot] <= 1'b0;
        slot_valid_reg[fill_slot]    <= !fill_err_reg;
        slot_state_reg[fill_slot]    <= fill_dyn[`DN_DYN_STATE];
      end

      // state changes
      if (tx_st1_valid && tx_state_write) begin
        slot_state_reg[tx_hit_slot] <= tx_tag[`DN_QPS_W-1:0];
      end
      if (cmd_state_valid) begin
        slot_state_reg[cmd_slot] <= cmd_state_value;
      end

      // recently used ways
      if (tx_mark) begin
        recent_reg[{tx_set, 2'b00}+:4] <= mark_used(recent_reg[{tx_set, 2'b00}+:4], tx_mark_way);
      end
      if (rx_mark && !(tx_mark && tx_set == rx_set)) begin
        recent_reg[{rx_set, 2'b00}+:4] <= mark_used(recent_reg[{rx_set, 2'b00}+:4], rx_mark_way);
      end

      // contended sets
      if (tx_set_contended) begin
        contended_reg[tx_set]     <= 1'b1;
        contended_tag_reg[tx_set] <= tx_qpn[13:8];
      end else if (tx_clear_contended) begin
        contended_reg[tx_set] <= 1'b0;
      end
      if (rx_set_contended && !(tx_st1_valid && tx_set == rx_set)) begin
        contended_reg[rx_set]     <= 1'b1;
        contended_tag_reg[rx_set] <= rx_qpn[13:8];
      end else if (rx_clear_contended && !(tx_st1_valid && tx_set == rx_set)) begin
        contended_reg[rx_set] <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Pin counts
  // ==========================================================================
  dn_qpc_pins u_pins (
      .clk(clk),
      .rst(rst),
      .tx_pin_valid(tx_st1_valid && tx_do_pin),
      .tx_pin_kind(tx_pin),
      .tx_pin_slot(tx_hit_slot),
      .rx_pin_valid(rx_st1_valid && rx_do_pin),
      .rx_pin_kind(rx_pin),
      .rx_pin_slot(rx_hit_slot),
      .unpin_valid({
        cmd_unpin_valid,
        s_cunpin_valid,
        s_punpin_valid,
        s_xunpin_valid,
        s_bunpin_valid,
        s_wunpin_valid
      }),
      .unpin_data({
        `DN_PIN_SHORT,
        cmd_slot,
        s_cunpin_data,
        s_punpin_data,
        s_xunpin_data,
        s_bunpin_data,
        s_wunpin_data
      }),
      .pinned_vec(pinned_vec),
      .long_vec(long_vec)
  );

  // ==========================================================================
  // Gather issue and capture
  // ==========================================================================
  reg                 gather_cmd_reg;
  reg [          2:0] gather_wb_reg;
  reg [`DN_QPS_W-1:0] gather_state_reg;
  reg [          2:0] delay_valid_reg;
  reg [          2:0] delay_cmd_reg;
  reg [          2:0] delay_wb_reg     [0:2];
  reg [`DN_QPS_W-1:0] delay_state_reg  [0:2];

  assign cmd_gather_grant = cmd_gather_valid && !any_evict;

  always @(posedge clk) begin
    if (rst) begin
      m_dyngather_valid_reg <= 1'b0;
      delay_valid_reg <= 3'd0;
    end else begin
      m_dyngather_valid_reg <= any_evict || cmd_gather_grant;
      delay_valid_reg <= {delay_valid_reg[1:0], m_dyngather_valid_reg};
    end
  end

  always @(posedge clk) begin
    if (any_evict) begin
      m_dyngather_data <= evict_slot;
      gather_cmd_reg   <= 1'b0;
      gather_wb_reg    <= wb_free_index;
      gather_state_reg <= evict_state;
    end else begin
      m_dyngather_data <= cmd_slot;
      gather_cmd_reg   <= 1'b1;
      gather_wb_reg    <= 3'd0;
      gather_state_reg <= cmd_state;
    end
    delay_cmd_reg      <= {delay_cmd_reg[1:0], gather_cmd_reg};
    delay_wb_reg[0]    <= gather_wb_reg;
    delay_wb_reg[1]    <= delay_wb_reg[0];
    delay_wb_reg[2]    <= delay_wb_reg[1];
    delay_state_reg[0] <= gather_state_reg;
    delay_state_reg[1] <= delay_state_reg[0];
    delay_state_reg[2] <= delay_state_reg[1];
  end

  reg [`DN_QPC_DYN_W-1:0] gathered;
  always @(*) begin
    gathered                = s_gather_data;
    gathered[`DN_DYN_STATE] = delay_state_reg[2];
  end

  assign capture_data     = gathered;
  assign wb_capture       = delay_valid_reg[2] && !delay_cmd_reg[2];
  assign wb_capture_index = delay_wb_reg[2];
  assign cmd_gather_done  = delay_valid_reg[2] && delay_cmd_reg[2];

  // ==========================================================================
  // Host read issue
  // ==========================================================================
  always @(*) begin
    mshr_read_index = 3'd0;
    mshr_read_any   = 1'b0;
    for (i = MSHRS - 1; i >= 0; i = i - 1) begin
      if (mshr_valid_reg[i] && !mshr_issued_reg[i] && mshr_delay_reg[i] == 3'd0) begin
        mshr_read_index = i[2:0];
        mshr_read_any   = 1'b1;
      end
    end
  end

  wire read_free = !m_ctxrd_valid_reg || m_ctxrd_ready;
  // a reload for a command goes first, it is rare and holds the command queue
  assign mshr_read_load = read_free && mshr_read_any && !cmd_refresh_valid;
  wire [QPN_W-1:0] read_qpn = mshr_read_load ? mshr_qpn_reg[mshr_read_index] : cmd_req_qpn;
  wire [3:0] read_id = mshr_read_load ? {1'b0, mshr_read_index} : REFRESH_ID;

  assign cmd_refresh_ready = read_free && cmd_refresh_valid;

  always @(posedge clk) begin
    if (rst) begin
      m_ctxrd_valid_reg <= 1'b0;
    end else if (mshr_read_load || cmd_refresh_ready) begin
      m_ctxrd_valid_reg <= 1'b1;
    end else if (m_ctxrd_ready) begin
      m_ctxrd_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (mshr_read_load || cmd_refresh_ready) begin
      m_ctxrd_data <= {`DN_RDREQ_W{1'b0}};
      m_ctxrd_data[`DN_RDREQ_ADDR]   <= cfg[`DN_CFG_QPC_BASE] +
                                        {{(`DN_HADDR_W - QPN_W - 7) {1'b0}}, read_qpn, 7'd0};
      m_ctxrd_data[`DN_RDREQ_BEATS] <= 3'd1;
      m_ctxrd_data[`DN_RDREQ_USER] <= {20'd0, read_id};
    end
  end

  // ==========================================================================
  // Response stages
  // ==========================================================================
  wire                      tx_conn_rd;
  wire [        SLOT_W-1:0] tx_conn_slot;
  wire [`DN_QPC_CONN_W-1:0] tx_conn;
  wire                      rx_conn_rd;
  wire [        SLOT_W-1:0] rx_conn_slot;
  wire [`DN_QPC_CONN_W-1:0] rx_conn;
  wire                      tx_rsp_valid;
  wire [               2:0] tx_rsp_source;
  wire [  `DN_CTXRSP_W-1:0] tx_rsp;
  // the receive side answers one client only
  // slang lint_off unused-but-set-net
  /* verilator lint_off UNUSEDSIGNAL */
  wire [               2:0] rx_rsp_source;
  /* verilator lint_on UNUSEDSIGNAL */
  // slang lint_on unused-but-set-net

  dn_qpc_rsp u_tx_rsp (
      .clk         (clk),
      .rst         (rst),
      .s_valid     (tx_st1_valid && tx_respond),
      .s_source    (tx_src),
      .s_status    (tx_status),
      .s_slot      (tx_hit_slot),
      .s_state     (tx_state_write ? tx_tag[`DN_QPS_W-1:0] : tx_hit_state),
      .s_tag       (tx_tag),
      .s_qpn       (tx_qpn),
      .conn_rd_en  (tx_conn_rd),
      .conn_rd_slot(tx_conn_slot),
      .conn_rd_data(tx_conn),
      .m_valid     (tx_rsp_valid),
      .m_source    (tx_rsp_source),
      .m_data      (tx_rsp)
  );

  dn_qpc_rsp u_rx_rsp (
      .clk         (clk),
      .rst         (rst),
      .s_valid     (rx_st1_valid && rx_respond),
      .s_source    (SRC_RCTX),
      .s_status    (rx_status),
      .s_slot      (rx_hit_slot),
      .s_state     (rx_hit_state),
      .s_tag       (rx_tag),
      .s_qpn       (rx_qpn),
      .conn_rd_en  (rx_conn_rd),
      .conn_rd_slot(rx_conn_slot),
      .conn_rd_data(rx_conn),
      .m_valid     (rctx_rsp_valid),
      .m_source    (rx_rsp_source),
      .m_data      (m_rctx_rsp_data)
  );

  dn_qpc_conn u_conn (
      .clk              (clk),
      .rst              (rst),
      .wr_en            (fill_valid_reg && !fill_err_reg),
      .wr_slot          (fill_slot),
      .wr_data          (fill_data_reg[`DN_QPC_CONN_W-1:0]),
      .tx_rd_en         (tx_conn_rd),
      .tx_rd_slot       (tx_conn_slot),
      .tx_rd_data       (tx_conn),
      .rx_rd_en         (rx_conn_rd),
      .rx_rd_slot       (rx_conn_slot),
      .rx_rd_data       (rx_conn),
      .s_bconn_valid    (s_bconn_valid),
      .s_bconn_ready    (s_bconn_ready),
      .s_bconn_data     (s_bconn_data),
      .m_bconn_rsp_valid(bconn_rsp_valid),
      .m_bconn_rsp_data (m_bconn_rsp_data),
      .s_rconn_valid    (s_rconn_valid),
      .s_rconn_ready    (s_rconn_ready),
      .s_rconn_data     (s_rconn_data),
      .m_rconn_rsp_valid(rconn_rsp_valid),
      .m_rconn_rsp_data (m_rconn_rsp_data)
  );

  assign m_wctx_rsp_valid = tx_rsp_valid && !rst && (tx_rsp_source == SRC_WCTX);
  assign m_sctx_rsp_valid = tx_rsp_valid && !rst && (tx_rsp_source == SRC_SCTX);
  assign m_cctx_rsp_valid = tx_rsp_valid && !rst && (tx_rsp_source == SRC_CCTX);
  assign m_wctx_rsp_data  = tx_rsp;
  assign m_sctx_rsp_data  = tx_rsp;
  assign m_cctx_rsp_data  = tx_rsp;
  assign cmd_rsp_valid    = tx_rsp_valid && (tx_rsp_source == SRC_CMD);
  assign cmd_rsp_status   = tx_rsp[`DN_CTXRSP_STATUS];
  assign cmd_rsp_slot     = tx_rsp[`DN_CTXRSP_CSLOT];

endmodule
