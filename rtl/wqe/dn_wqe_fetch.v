// ----------------------------------------------------------------------------
// dn_wqe_fetch.v
// WQE bursts, slot buffer and in-order announcement
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_wqe_fetch #(
    parameter FETCHES = 16,
    parameter FETCH_W = 4
) (
    input  wire                   clk,
    input  wire                   rst,
    // fetch from the decision stage
    input  wire                   load_valid,
    output wire                   load_ready,
    input  wire [  `DN_QPN_W-1:0] load_qpn,
    input  wire [`DN_CSLOT_W-1:0] load_cslot,
    input  wire [            2:0] load_class,
    input  wire                   load_flushed,
    input  wire [`DN_HADDR_W-1:0] load_base,
    input  wire [            3:0] load_log,
    input  wire [  `DN_IDX_W-1:0] load_index,
    input  wire [            3:0] load_count,
    input  wire                   load_rgen,
    // QP error
    input  wire                   qperr_valid,
    input  wire [`DN_CSLOT_W-1:0] qperr_cslot,
    // QP parked, its fetches in flight go out stale
    input  wire                   park_valid,
    input  wire [`DN_CSLOT_W-1:0] park_cslot,
    // slot release and owner lookup
    input  wire                   free_valid,
    input  wire [`DN_WSLOT_W-1:0] free_slot,
    input  wire                   owner_rd_en,
    input  wire [`DN_WSLOT_W-1:0] owner_rd_slot,
    output wire [`DN_CSLOT_W+2:0] owner_rd_data,
    // host reads
    output reg                    m_wqerd_valid,
    input  wire                   m_wqerd_ready,
    output reg  [`DN_RDREQ_W-1:0] m_wqerd_data,
    input  wire                   s_wqerd_rsp_valid,
    // beats of a burst arrive in order, so last is not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`DN_RDDAT_W-1:0] s_wqerd_rsp_data,
    /* verilator lint_on UNUSEDSIGNAL */
    // announcements
    output reg                    m_wqev_valid,
    input  wire                   m_wqev_ready,
    output reg  [ `DN_WQEV_W-1:0] m_wqev_data,
    // WQE body reads
    input  wire                   s_swrd_valid,
    output wire                   s_swrd_ready,
    input  wire [`DN_WSLOT_W-1:0] s_swrd_data,
    output reg                    m_swrd_rsp_valid,
    output reg  [  `DN_WQE_W-1:0] m_swrd_rsp_data,
    input  wire                   s_lwrd_valid,
    output wire                   s_lwrd_ready,
    input  wire [`DN_WSLOT_W-1:0] s_lwrd_data,
    output reg                    m_lwrd_rsp_valid,
    output reg  [  `DN_WQE_W-1:0] m_lwrd_rsp_data,
    // key cache touches, never answered
    output reg                    m_touch_valid,
    output reg  [ `DN_KREQ_W-1:0] m_touch_data
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam WSLOTS = `DN_WSLOTS;
  localparam WSLOT_W = `DN_WSLOT_W;
  localparam QPN_W = `DN_QPN_W;
  localparam CSLOT_W = `DN_CSLOT_W;
  localparam BEATS = 4;
  localparam OWNER_W = `DN_CSLOT_W + 3;
  localparam BEAT_LOG = 7;

  integer i;

  // ==========================================================================
  // Burst generator
  // ==========================================================================
  reg gen_valid_reg;
  reg [QPN_W-1:0] gen_qpn_reg;
  reg [CSLOT_W-1:0] gen_cslot_reg;
  reg [2:0] gen_class_reg;
  reg gen_flushed_reg;
  reg gen_stale_reg;
  reg gen_rgen_reg;
  reg [`DN_HADDR_W-1:0] gen_base_reg;
  reg [3:0] gen_log_reg;
  reg [`DN_IDX_W-1:0] gen_index_reg;
  reg [3:0] gen_left_reg;

  wire [16:0] ring_size = 17'd1 << gen_log_reg;
  wire [`DN_IDX_W-1:0] ring_mask = ring_size[15:0] - 16'd1;
  wire [`DN_IDX_W-1:0] ring_index = gen_index_reg & ring_mask;
  wire [`DN_HADDR_W-1:0] burst_addr = gen_base_reg +
                                      {{(`DN_HADDR_W - `DN_IDX_W - BEAT_LOG) {1'b0}},
                                       ring_index, {BEAT_LOG{1'b0}}};
  wire [2:0] to_boundary = 3'd4 - {1'b0, burst_addr[8:7]};
  wire [16:0] to_end = ring_size - {1'b0, ring_index};

  reg [2:0] burst_beats;
  always @(*) begin
    burst_beats = to_boundary;
    if ({1'b0, gen_left_reg} < {2'b00, burst_beats}) burst_beats = gen_left_reg[2:0];
    if (to_end < {14'd0, burst_beats}) burst_beats = to_end[2:0];
  end

  // ==========================================================================
  // Fetch table
  // ==========================================================================
  reg [  FETCHES-1:0] fe_valid_reg;
  reg [  FETCHES-1:0] fe_flushed_reg;
  reg [  FETCHES-1:0] fe_stale_reg;
  reg [  FETCHES-1:0] fe_rgen_reg;
  reg [  FETCHES-1:0] fe_youngest_reg;
  reg [  FETCHES-1:0] fe_pred_valid_reg;
  reg [  FETCH_W-1:0] fe_pred_reg       [      0:FETCHES-1];
  reg [    QPN_W-1:0] fe_qpn_reg        [      0:FETCHES-1];
  reg [  CSLOT_W-1:0] fe_cslot_reg      [      0:FETCHES-1];
  reg [          2:0] fe_class_reg      [      0:FETCHES-1];
  reg [`DN_IDX_W-1:0] fe_index_reg      [      0:FETCHES-1];
  reg [          2:0] fe_beats_reg      [      0:FETCHES-1];
  reg [          2:0] fe_landed_reg     [      0:FETCHES-1];
  reg [  WSLOT_W-1:0] fe_slot_reg       [0:FETCHES*BEATS-1];
  reg [`DN_WOP_W-1:0] fe_op_reg         [0:FETCHES*BEATS-1];
  reg [          2:0] fe_flags_reg      [0:FETCHES*BEATS-1];

  reg [  FETCH_W-1:0] fe_free_index;
  reg [  FETCH_W-1:0] pred_index;
  reg                 pred_any;

  always @(*) begin
    fe_free_index = {FETCH_W{1'b0}};
    pred_index    = {FETCH_W{1'b0}};
    pred_any      = 1'b0;
    for (i = FETCHES - 1; i >= 0; i = i - 1) begin
      if (!fe_valid_reg[i]) fe_free_index = i[FETCH_W-1:0];
      if (fe_valid_reg[i] && fe_youngest_reg[i] && fe_cslot_reg[i] == gen_cslot_reg) begin
        pred_index = i[FETCH_W-1:0];
        pred_any   = 1'b1;
      end
    end
  end

  wire fe_free_any = !(&fe_valid_reg);
  wire issue = gen_valid_reg && fe_free_any && (!m_wqerd_valid || m_wqerd_ready);
  wire gen_done = issue && (gen_left_reg == {1'b0, burst_beats});

  assign load_ready = !gen_valid_reg || gen_done;

  always @(posedge clk) begin
    if (rst) begin
      gen_valid_reg <= 1'b0;
    end else if (load_valid && load_ready) begin
      gen_valid_reg <= 1'b1;
    end else if (gen_done) begin
      gen_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (load_valid && load_ready) begin
      gen_qpn_reg     <= load_qpn;
      gen_cslot_reg   <= load_cslot;
      gen_class_reg   <= load_class;
      gen_flushed_reg <= load_flushed || (qperr_valid && qperr_cslot == load_cslot);
      gen_stale_reg   <= park_valid && park_cslot == load_cslot;
      gen_rgen_reg    <= load_rgen;
      gen_base_reg    <= load_base;
      gen_log_reg     <= load_log;
      gen_index_reg   <= load_index;
      gen_left_reg    <= load_count;
    end else begin
      if (issue) begin
        gen_index_reg <= gen_index_reg + {13'd0, burst_beats};
        gen_left_reg  <= gen_left_reg - {1'b0, burst_beats};
      end
      if (qperr_valid && qperr_cslot == gen_cslot_reg) begin
        gen_flushed_reg <= 1'b1;
      end
      if (park_valid && park_cslot == gen_cslot_reg) begin
        gen_stale_reg <= 1'b1;
      end
    end
  end

  reg [23:0] fetch_user;

  // owner QP above the fetch entry
  always @(*) begin
    fetch_user                 = {{(24 - FETCH_W) {1'b0}}, fe_free_index};
    fetch_user[`DN_RDUSER_QPV] = 1'b1;
    fetch_user[`DN_RDUSER_QPN] = gen_qpn_reg;
  end

  always @(posedge clk) begin
    if (rst) begin
      m_wqerd_valid <= 1'b0;
    end else if (issue) begin
      m_wqerd_valid <= 1'b1;
    end else if (m_wqerd_ready) begin
      m_wqerd_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      m_wqerd_data                  <= {`DN_RDREQ_W{1'b0}};
      m_wqerd_data[`DN_RDREQ_ADDR]  <= burst_addr;
      m_wqerd_data[`DN_RDREQ_BEATS] <= burst_beats;
      m_wqerd_data[`DN_RDREQ_USER]  <= fetch_user;
    end
  end

  // ==========================================================================
  // Free slots
  // ==========================================================================
  // A two-level search moves one free slot a cycle into a short queue, and a
  // landing beat takes the queue head. The group summary is registered from
  // the next value of the free vector, so it is exact in every cycle.
  localparam GROUPS = 16;
  localparam GROUP_W = 4;
  localparam GROUP_SLOTS = WSLOTS / GROUPS;
  localparam SPARE = 4;

  reg  [     WSLOTS-1:0] slot_free_reg;
  reg  [     WSLOTS-1:0] slot_free_next;
  reg  [     GROUPS-1:0] group_any_reg;
  reg  [    GROUP_W-1:0] find_group;
  reg  [GROUP_SLOTS-1:0] find_bits;
  reg  [            4:0] find_bit;
  wire                   spare_room;
  // read by the bound checker, a landing beat always finds a spare slot
  /* verilator lint_off UNUSEDSIGNAL */
  wire                   spare_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [    WSLOT_W-1:0] spare_slot;
  wire                   land;

  always @(*) begin
    find_group = {GROUP_W{1'b0}};
    for (i = GROUPS - 1; i >= 0; i = i - 1) begin
      if (group_any_reg[i]) find_group = i[GROUP_W-1:0];
    end
    find_bits = slot_free_reg[find_group*GROUP_SLOTS+:GROUP_SLOTS];
    find_bit  = 5'd0;
    for (i = GROUP_SLOTS - 1; i >= 0; i = i - 1) begin
      if (find_bits[i]) find_bit = i[4:0];
    end
  end

  wire               find_take = (|group_any_reg) && spare_room;
  wire [WSLOT_W-1:0] find_slot = {find_group, find_bit};

  always @(*) begin
    slot_free_next = slot_free_reg;
    if (find_take) begin
      slot_free_next[find_slot] = 1'b0;
    end
    if (free_valid) begin
      slot_free_next[free_slot] = 1'b1;
    end
  end

  dn_fifo #(
      .WIDTH(WSLOT_W),
      .DEPTH(SPARE)
  ) u_spare_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(find_take),
      .s_ready(spare_room),
      .s_data (find_slot),
      .m_valid(spare_valid),
      .m_ready(land),
      .m_data (spare_slot),
      // slang lint_off empty-output-connection
      /* verilator lint_off PINCONNECTEMPTY */
      .count  ()
      /* verilator lint_on PINCONNECTEMPTY */
      // slang lint_on empty-output-connection
  );

  wire [  WSLOT_W-1:0] slot_pick = spare_slot;

  // ==========================================================================
  // Landing
  // ==========================================================================
  /* verilator lint_off UNUSEDSIGNAL */
  wire [         23:0] land_user = s_wqerd_rsp_data[`DN_RDDAT_USER];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [  FETCH_W-1:0] land_entry = land_user[FETCH_W-1:0];
  wire [          1:0] land_beat = s_wqerd_rsp_data[`DN_RDDAT_BEAT];
  wire                 land_err = s_wqerd_rsp_data[`DN_RDDAT_ERR];
  // A beat that returned an error lands as a zero WQE, so the flush
  // completion of its entry carries OP 0 instead of the error data.
  wire [`DN_WQE_W-1:0] land_data = land_err ? {`DN_WQE_W{1'b0}} :
                                              s_wqerd_rsp_data[`DN_RDDAT_DATA];
  assign land = s_wqerd_rsp_valid;

  genvar g;
  generate
    for (g = 0; g < 2; g = g + 1) begin : g_body
      wire                 rd_en = (g == 0) ? s_swrd_valid : s_lwrd_valid;
      wire [  WSLOT_W-1:0] rd_slot = (g == 0) ? s_swrd_data : s_lwrd_data;
      wire [`DN_WQE_W-1:0] rd_data;

      dn_ram_1r1w #(
          .DEPTH(WSLOTS),
          .WIDTH(`DN_WQE_W)
      ) u_ram (
          .clk    (clk),
          .wr_en  (land),
          .wr_addr(slot_pick),
          .wr_data(land_data),
          .rd_en  (rd_en),
          .rd_addr(rd_slot),
          .rd_data(rd_data)
      );
    end
  endgenerate

  dn_ram_1r1w #(
      .DEPTH(WSLOTS),
      .WIDTH(OWNER_W)
  ) u_owner_ram (
      .clk    (clk),
      .wr_en  (land),
      .wr_addr(slot_pick),
      .wr_data({fe_class_reg[land_entry], fe_cslot_reg[land_entry]}),
      .rd_en  (owner_rd_en),
      .rd_addr(owner_rd_slot),
      .rd_data(owner_rd_data)
  );

  // ==========================================================================
  // lkey touch of a landing SEND or WRITE
  // ==========================================================================
  // A touch that repeats the last one's key and 64 KB window is not sent, so
  // the WQEs of one buffer leave the touch queue to other keys.
  localparam WINDOW_LOG = 16;

  wire [`DN_WOP_W-1:0] land_op = land_data[`DN_WQE_OP];
  wire [7:0] land_sges = land_data[`DN_WQE_NUM_SGE];
  wire [63:0] land_va = land_data[`DN_WQE_SGE_BASE+:64];
  wire [31:0] land_length = land_data[`DN_WQE_SGE_BASE+64+:32];
  wire [31:0] land_lkey = land_data[`DN_WQE_SGE_BASE+96+:32];
  wire [63-WINDOW_LOG:0] land_window = land_va[63:WINDOW_LOG];

  reg last_valid_reg;
  reg [31:0] last_lkey_reg;
  reg [63-WINDOW_LOG:0] last_window_reg;

  wire land_gathers = (land_op == `DN_WOP_SEND) | (land_op == `DN_WOP_SEND_IMM) |
                      (land_op == `DN_WOP_WRITE) | (land_op == `DN_WOP_WRITE_IMM);
  wire land_repeat = last_valid_reg & (last_lkey_reg == land_lkey) &
                     (last_window_reg == land_window);
  wire land_touch = land & ~land_err & land_gathers & (land_sges != 8'd0) &
                    (land_length != 32'd0) & ~land_repeat;

  always @(posedge clk) begin
    if (rst) begin
      m_touch_valid  <= 1'b0;
      last_valid_reg <= 1'b0;
    end else begin
      m_touch_valid <= land_touch;
      if (land_touch) begin
        last_valid_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (land_touch) begin
      last_lkey_reg              <= land_lkey;
      last_window_reg            <= land_window;
      m_touch_data               <= {`DN_KREQ_W{1'b0}};
      m_touch_data[`DN_KREQ_KEY] <= land_lkey;
      m_touch_data[`DN_KREQ_VA]  <= land_va;
      m_touch_data[`DN_KREQ_LEN] <= land_length;
    end
  end

  // ==========================================================================
  // Body read responses
  // ==========================================================================
  reg swrd_stage_reg;
  reg lwrd_stage_reg;

  assign s_swrd_ready = 1'b1;
  assign s_lwrd_ready = 1'b1;

  always @(posedge clk) begin
    if (rst) begin
      swrd_stage_reg   <= 1'b0;
      lwrd_stage_reg   <= 1'b0;
      m_swrd_rsp_valid <= 1'b0;
      m_lwrd_rsp_valid <= 1'b0;
    end else begin
      swrd_stage_reg   <= s_swrd_valid;
      lwrd_stage_reg   <= s_lwrd_valid;
      m_swrd_rsp_valid <= swrd_stage_reg;
      m_lwrd_rsp_valid <= lwrd_stage_reg;
    end
  end

  always @(posedge clk) begin
    m_swrd_rsp_data <= g_body[0].rd_data;
    m_lwrd_rsp_data <= g_body[1].rd_data;
  end

  // ==========================================================================
  // Announcement in post order
  // ==========================================================================
  reg               an_busy_reg;
  reg [FETCH_W-1:0] an_entry_reg;
  reg [        1:0] an_beat_reg;
  reg [FETCH_W-1:0] an_pick;
  reg               an_any;

  always @(*) begin
    an_pick = {FETCH_W{1'b0}};
    an_any  = 1'b0;
    for (i = FETCHES - 1; i >= 0; i = i - 1) begin
      if (fe_valid_reg[i] && !fe_pred_valid_reg[i] && (fe_landed_reg[i] == fe_beats_reg[i])) begin
        an_pick = i[FETCH_W-1:0];
        an_any  = 1'b1;
      end
    end
  end

  wire an_load = an_busy_reg && (!m_wqev_valid || m_wqev_ready);
  wire an_last = an_load && ({1'b0, an_beat_reg} + 3'd1 == fe_beats_reg[an_entry_reg]);
  wire [FETCH_W+1:0] an_cell = {an_entry_reg, an_beat_reg};

  always @(posedge clk) begin
    if (rst) begin
      an_busy_reg  <= 1'b0;
      m_wqev_valid <= 1'b0;
    end else begin
      if (an_load) begin
        m_wqev_valid <= 1'b1;
      end else if (m_wqev_ready) begin
        m_wqev_valid <= 1'b0;
      end
      if (!an_busy_reg || an_last) begin
        an_busy_reg <= an_any && !(an_last && an_pick == an_entry_reg);
      end
    end
  end

  always @(posedge clk) begin
    if (!an_busy_reg || an_last) begin
      an_entry_reg <= an_pick;
      an_beat_reg  <= 2'd0;
    end else if (an_load) begin
      an_beat_reg <= an_beat_reg + 2'd1;
    end
    if (an_load) begin
      m_wqev_data <= {`DN_WQEV_W{1'b0}};
      m_wqev_data[`DN_WQEV_QPN] <= fe_qpn_reg[an_entry_reg];
      m_wqev_data[`DN_WQEV_CSLOT] <= fe_cslot_reg[an_entry_reg];
      m_wqev_data[`DN_WQEV_WSLOT] <= fe_slot_reg[an_cell];
      m_wqev_data[`DN_WQEV_INDEX] <= fe_index_reg[an_entry_reg] + {14'd0, an_beat_reg};
      m_wqev_data[`DN_WQEV_FLUSHED] <= fe_flushed_reg[an_entry_reg] ||
                                       (qperr_valid && qperr_cslot == fe_cslot_reg[an_entry_reg]);
      m_wqev_data[`DN_WQEV_OP] <= fe_op_reg[an_cell];
      m_wqev_data[`DN_WQEV_FLAGS] <= fe_flags_reg[an_cell];
      m_wqev_data[`DN_WQEV_CLASS] <= {1'b0, fe_class_reg[an_entry_reg]};
      m_wqev_data[`DN_WQEV_STALE] <= fe_stale_reg[an_entry_reg] ||
                                     (park_valid && park_cslot == fe_cslot_reg[an_entry_reg]);
      m_wqev_data[`DN_WQEV_RGEN] <= fe_rgen_reg[an_entry_reg];
    end
  end

  // ==========================================================================
  // Table update
  // ==========================================================================
  wire               release_entry = an_last;
  wire [FETCH_W-1:0] release_index = an_entry_reg;
  wire [FETCH_W+1:0] land_cell = {land_entry, land_beat};

  always @(posedge clk) begin
    if (rst) begin
      fe_valid_reg      <= {FETCHES{1'b0}};
      fe_youngest_reg   <= {FETCHES{1'b0}};
      fe_pred_valid_reg <= {FETCHES{1'b0}};
      slot_free_reg     <= {WSLOTS{1'b1}};
      group_any_reg     <= {GROUPS{1'b1}};
    end else begin
      for (i = 0; i < FETCHES; i = i + 1) begin
        if (qperr_valid && fe_cslot_reg[i] == qperr_cslot) begin
          fe_flushed_reg[i] <= 1'b1;
        end
        if (park_valid && fe_cslot_reg[i] == park_cslot) begin
          fe_stale_reg[i] <= 1'b1;
        end
        if (release_entry && fe_pred_reg[i] == release_index) begin
          fe_pred_valid_reg[i] <= 1'b0;
        end
        if (issue && pred_any && i[FETCH_W-1:0] == pred_index) begin
          fe_youngest_reg[i] <= 1'b0;
        end
      end

      if (release_entry) begin
        fe_valid_reg[release_index]    <= 1'b0;
        fe_youngest_reg[release_index] <= 1'b0;
      end

      if (issue) begin
        fe_valid_reg[fe_free_index] <= 1'b1;
        fe_youngest_reg[fe_free_index] <= 1'b1;
        fe_pred_valid_reg[fe_free_index] <= pred_any && !(release_entry && release_index == pred_index);
        fe_pred_reg[fe_free_index] <= pred_index;
        fe_flushed_reg[fe_free_index]    <= gen_flushed_reg ||
                                            (qperr_valid && qperr_cslot == gen_cslot_reg);
        fe_stale_reg[fe_free_index]      <= gen_stale_reg ||
                                            (park_valid && park_cslot == gen_cslot_reg);
        fe_landed_reg[fe_free_index] <= 3'd0;
      end

      if (land) begin
        fe_landed_reg[land_entry] <= fe_landed_reg[land_entry] + 3'd1;
        if (land_err) begin
          fe_flushed_reg[land_entry] <= 1'b1;
        end
      end

      slot_free_reg <= slot_free_next;
      for (i = 0; i < GROUPS; i = i + 1) begin
        group_any_reg[i] <= |slot_free_next[i*GROUP_SLOTS+:GROUP_SLOTS];
      end
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      fe_qpn_reg[fe_free_index]   <= gen_qpn_reg;
      fe_cslot_reg[fe_free_index] <= gen_cslot_reg;
      fe_class_reg[fe_free_index] <= gen_class_reg;
      fe_index_reg[fe_free_index] <= gen_index_reg;
      fe_beats_reg[fe_free_index] <= burst_beats;
      fe_rgen_reg[fe_free_index]  <= gen_rgen_reg;
    end
    if (land) begin
      fe_slot_reg[land_cell]  <= slot_pick;
      fe_op_reg[land_cell]    <= land_data[`DN_WQE_OP];
      fe_flags_reg[land_cell] <= land_data[`DN_WQEF_SOLICITED+8:8];
    end
  end

endmodule
