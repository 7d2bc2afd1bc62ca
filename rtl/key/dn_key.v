// ----------------------------------------------------------------------------
// dn_key.v
// Memory key and translation cache
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_key (
    input  wire                 clk,
    input  wire                 rst,
    // only the table bases are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`DN_CFG_W-1:0] cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                 init_done,
    input  wire                 halt,

    // scheduler lookups
    input  wire                  s_skey_valid,
    output wire                  s_skey_ready,
    input  wire [`DN_KREQ_W-1:0] s_skey_data,
    output wire                  m_skey_rsp_valid,
    output wire [`DN_KRSP_W-1:0] m_skey_rsp_data,

    // responder lookups
    input  wire                  s_pkey_valid,
    output wire                  s_pkey_ready,
    input  wire [`DN_KREQ_W-1:0] s_pkey_data,
    output wire                  m_pkey_rsp_valid,
    output wire [`DN_KRSP_W-1:0] m_pkey_rsp_data,

    // reliability lookups
    input  wire                  s_lkey_valid,
    output wire                  s_lkey_ready,
    input  wire [`DN_KREQ_W-1:0] s_lkey_data,
    output wire                  m_lkey_rsp_valid,
    output wire [`DN_KRSP_W-1:0] m_lkey_rsp_data,

    // receive parser touches, never answered
    input wire                  s_touch_valid,
    input wire [`DN_KREQ_W-1:0] s_touch_data,

    // prefetcher touches, never answered
    input wire                  s_wtouch_valid,
    input wire [`DN_KREQ_W-1:0] s_wtouch_data,

    // key and translation fills
    output wire                   m_keyrd_valid,
    input  wire                   m_keyrd_ready,
    output wire [`DN_RDREQ_W-1:0] m_keyrd_data,
    input  wire                   s_keyrd_rsp_valid,
    input  wire [`DN_RDDAT_W-1:0] s_keyrd_rsp_data,

    // commands
    input  wire                 s_cmd_valid,
    input  wire [`DN_CMD_W-1:0] s_cmd_data,
    output wire                 cmd_done,
    output wire [          7:0] cmd_status
);

  // ==========================================================================
  // Sizes and encodings
  // ==========================================================================
  // Eight miss entries are shared by the three ports and two more are kept
  // for the responder's port, so the requester's misses never leave the
  // receive path without one.
  localparam SHARED_ENTRIES = 8;
  localparam ENTRIES = 10;
  localparam EW = 4;
  localparam COUNT_W = 4;

  // Touches hold at most four miss entries, and take one only while three
  // shared entries are free, so the ports that wait for answers keep two.
  localparam TOUCH_DEPTH = 4;
  localparam [COUNT_W-1:0] TOUCH_ENTRIES = 4'd4;
  localparam [COUNT_W-1:0] TOUCH_SPARE = 4'd2;

  // Line checks of whole WQEs hold at most six and follow the same spare
  // rule, so the piece checks of packets in flight and the first checks of
  // other QPs keep two shared entries whatever the walks ask for.
  localparam [COUNT_W-1:0] LINE_ENTRIES = 4'd6;
  localparam [COUNT_W-1:0] LINE_SPARE = 4'd2;
  localparam SLOTS = `DN_KEY_ENTRIES;
  localparam SLOT_W = `DN_KEY_SLOT_W;
  localparam MPT_TAG_W = `DN_KEY_MPT_TAG_W;
  localparam MPT_RAM_W = `DN_MPT_W + MPT_TAG_W;
  localparam LINES = `DN_MTT_ENTRIES / 16;
  localparam LINE_W = `DN_KEY_LINE_W;
  localparam ID_W = `DN_KEY_FILL_ID_W;

  localparam [1:0] PORT_S = 2'd0;
  localparam [1:0] PORT_P = 2'd1;
  localparam [1:0] PORT_L = 2'd2;
  localparam [1:0] PORT_T = 2'd3;

  localparam [21:0] PAGE_4K = 22'd4096;
  localparam [21:0] PAGE_2M = 22'd2097152;

  // pipeline control bundle
  localparam CTL_PORT = `DN_KREQ_W;
  localparam CTL_REPLAY = `DN_KREQ_W + 2;
  localparam CTL_INDEX = `DN_KREQ_W + 3;
  localparam CTL_HAS_MPT = `DN_KREQ_W + 3 + EW;
  localparam CTL_HAS_MTT = CTL_HAS_MPT + 1;
  localparam CTL_ERR = CTL_HAS_MPT + 2;
  localparam CTL_OWN = CTL_HAS_MPT + 3;
  localparam CTL_W = CTL_OWN + 1;

  // The table bases change only by register write, so they are taken into
  // flops here and the fill address adders start from a register.
  reg [63:0] mpt_base_reg;
  reg [63:0] mtt_base_reg;

  always @(posedge clk) begin
    mpt_base_reg <= cfg[`DN_CFG_MPT_BASE];
    mtt_base_reg <= cfg[`DN_CFG_MTT_BASE];
  end

  // ==========================================================================
  // Initialization
  // ==========================================================================
  // The valid bits of both caches are flops and clear with the reset itself.
  reg init_done_reg;

  always @(posedge clk) begin
    if (rst) begin
      init_done_reg <= 1'b0;
    end else begin
      init_done_reg <= 1'b1;
    end
  end

  assign init_done = init_done_reg;

  // ==========================================================================
  // Miss table
  // ==========================================================================
  wire replay_valid;
  wire replay_take;
  wire [EW-1:0] replay_index;
  wire [`DN_KREQ_W-1:0] replay_req;
  wire [1:0] replay_port;
  wire replay_has_mpt;
  wire replay_has_mtt;
  wire replay_err;
  wire replay_own;
  wire [EW-1:0] fwd_mpt_index;
  wire [`DN_MPT_W-1:0] fwd_mpt_data;
  wire [EW-1:0] fwd_mtt_index;
  wire [63:0] fwd_mtt_data;
  wire [15:0] fwd_mtt_valid;
  wire miss_room;
  wire miss_room_shared;
  wire [COUNT_W-1:0] miss_shared_free;
  wire miss_join;
  wire miss_valid;
  reg [63:0] miss_addr;
  reg [3:0] miss_word;
  reg [ID_W-1:0] miss_id;
  reg release_valid;
  wire inv_busy;
  wire inv_mark;
  wire inv_compare;
  wire inv_clear;
  wire inv_range_all;
  wire [27:0] inv_range_first;
  wire [27:0] inv_range_last;
  wire [23:0] inv_key_index;
  wire mpt_install_valid;
  wire [SLOT_W-1:0] mpt_install_slot;
  wire [MPT_TAG_W-1:0] mpt_install_tag;
  wire [`DN_MPT_W-1:0] mpt_install_data;
  wire mtt_install_valid;
  wire mtt_install_ahead;
  wire [LINE_W-1:0] mtt_install_line;
  wire [`DN_DATA_W-1:0] mtt_install_data;

  // ==========================================================================
  // Stage A: arbitration and key reads
  // ==========================================================================
  // A translation line write takes the line RAM port from stage E, so stages
  // A to E hold for that cycle. A translation fill picks its way in the cycle
  // after it lands and is written in the cycle after that.
  wire line_write;
  wire freeze = line_write;
  wire accept_enable = ~rst & init_done_reg & ~inv_busy & ~mpt_install_valid & ~freeze;

  // The arbiter sees every request and only its grant is gated, so the
  // request select does not wait for reset and the holds to settle.
  // Reliability's lookups go first, because a READ response is placed
  // within a bound from its first beat. After a taken lookup of that port
  // the others have one cycle of their own, so they are never shut out.
  reg        lkey_first_reg;
  wire [3:0] all_request = {s_lkey_valid, s_pkey_valid, s_skey_valid, replay_valid};
  wire       lkey_first = s_lkey_valid & lkey_first_reg;
  wire [3:0] arb_request = lkey_first ? 4'b1000 : all_request;
  wire [3:0] arb_grant;
  wire [1:0] arb_index;
  wire arb_valid;
  wire touch_valid;
  wire [`DN_KREQ_W-1:0] touch_data;

  // A touch is taken only in a cycle that no other port or replay asks for.
  wire port_take = arb_valid & accept_enable;
  wire touch_take = touch_valid & ~arb_valid & accept_enable;
  wire a_take = port_take | touch_take;

  dn_rr_arb #(
      .N(4)
  ) u_arb (
      .clk        (clk),
      .rst        (rst),
      .request    (arb_request),
      .advance    (port_take),
      .grant      (arb_grant),
      .grant_index(arb_index),
      .grant_valid(arb_valid)
  );

  always @(posedge clk) begin
    if (rst) begin
      lkey_first_reg <= 1'b1;
    end else if (port_take) begin
      lkey_first_reg <= ~(arb_grant[3] & (all_request[2:0] != 3'b000));
    end
  end

  assign replay_take  = arb_grant[0] & accept_enable;
  assign s_skey_ready = arb_grant[1] & accept_enable;
  assign s_pkey_ready = arb_grant[2] & accept_enable;
  assign s_lkey_ready = arb_grant[3] & accept_enable;

  // ==========================================================================
  // Touch queues
  // ==========================================================================
  // read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire touch_room;
  wire wtouch_room;
  wire rtouch_valid;
  wire wtouch_valid;
  wire wtouch_pick;
  /* verilator lint_on UNUSEDSIGNAL */

  dn_key_touch #(
      .DEPTH(TOUCH_DEPTH)
  ) u_touch (
      .clk           (clk),
      .rst           (rst),
      .s_touch_valid (s_touch_valid),
      .s_touch_data  (s_touch_data),
      .touch_room    (touch_room),
      .s_wtouch_valid(s_wtouch_valid),
      .s_wtouch_data (s_wtouch_data),
      .wtouch_room   (wtouch_room),
      .touch_valid   (touch_valid),
      .touch_take    (touch_take),
      .touch_data    (touch_data),
      .rtouch_valid  (rtouch_valid),
      .wtouch_valid  (wtouch_valid),
      .wtouch_pick   (wtouch_pick)
  );

  reg [CTL_W-1:0] a_ctl;

  always @* begin
    a_ctl = {CTL_W{1'b0}};
    case (arb_index)
      2'd0: begin
        a_ctl[`DN_KREQ_W-1:0] = replay_req;
        a_ctl[CTL_PORT+:2]    = replay_port;
        a_ctl[CTL_REPLAY]     = 1'b1;
        a_ctl[CTL_INDEX+:EW]  = replay_index;
        a_ctl[CTL_HAS_MPT]    = replay_has_mpt;
        a_ctl[CTL_HAS_MTT]    = replay_has_mtt;
        a_ctl[CTL_ERR]        = replay_err;
        a_ctl[CTL_OWN]        = replay_own;
      end
      2'd1: begin
        a_ctl[`DN_KREQ_W-1:0] = s_skey_data;
        a_ctl[CTL_PORT+:2]    = PORT_S;
      end
      2'd2: begin
        a_ctl[`DN_KREQ_W-1:0] = s_pkey_data;
        a_ctl[CTL_PORT+:2]    = PORT_P;
      end
      default: begin
        a_ctl[`DN_KREQ_W-1:0] = s_lkey_data;
        a_ctl[CTL_PORT+:2]    = PORT_L;
      end
    endcase
    if (!arb_valid) begin
      a_ctl                 = {CTL_W{1'b0}};
      a_ctl[`DN_KREQ_W-1:0] = touch_data;
      a_ctl[CTL_PORT+:2]    = PORT_T;
    end
  end

  // the slot is the low index bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire [         31:0] a_key = a_ctl[`DN_KREQ_KEY];
  wire [         23:0] a_key_index = a_key[`DN_KEY_INDEX];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [   SLOT_W-1:0] a_slot = a_key_index[SLOT_W-1:0];

  // key entries, tag above the entry
  reg  [    SLOTS-1:0] mpt_valid_reg;
  wire [MPT_RAM_W-1:0] mpt_rdata;
  wire [   SLOT_W-1:0] inv_slot = inv_key_index[SLOT_W-1:0];

  // An invalidate reads the named key's entry in its mark cycle, when no
  // lookup is taken. An install in that cycle leaves the entry unread.
  wire                 inv_entry_read = inv_mark & ~mpt_install_valid;
  reg                  inv_entry_read_reg;

  always @(posedge clk) begin
    if (rst) begin
      inv_entry_read_reg <= 1'b0;
    end else begin
      inv_entry_read_reg <= inv_entry_read;
    end
  end

  dn_ram_sp #(
      .DEPTH(SLOTS),
      .WIDTH(MPT_RAM_W)
  ) u_mpt_ram (
      .clk  (clk),
      .en   ((a_take | mpt_install_valid | inv_entry_read) & ~rst),
      .we   (mpt_install_valid),
      .addr (mpt_install_valid ? mpt_install_slot : (inv_mark ? inv_slot : a_slot)),
      .wdata({mpt_install_tag, mpt_install_data}),
      .rdata(mpt_rdata)
  );

  wire inv_entry_cached = mpt_valid_reg[inv_slot] &&
      (mpt_rdata[MPT_RAM_W-1:`DN_MPT_W] == inv_key_index[23:SLOT_W]);

  // A clear by an invalidate wins over an install in the same cycle, since
  // that install may carry the entry as it stood before the command.
  always @(posedge clk) begin
    if (rst) begin
      mpt_valid_reg <= {SLOTS{1'b0}};
    end else begin
      if (mpt_install_valid) begin
        mpt_valid_reg[mpt_install_slot] <= 1'b1;
      end
      if (inv_clear) begin
        mpt_valid_reg[inv_slot] <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Stage B: key entry
  // ==========================================================================
  reg                 b_valid_reg;
  reg [    CTL_W-1:0] b_ctl_reg;
  reg                 b_slot_valid_reg;
  reg                 freeze_last_reg;
  reg [MPT_RAM_W-1:0] b_rdata_reg;

  always @(posedge clk) begin
    if (rst) begin
      b_valid_reg     <= 1'b0;
      freeze_last_reg <= 1'b0;
    end else begin
      freeze_last_reg <= freeze;
      if (!freeze) begin
        b_valid_reg <= a_take;
      end
    end
  end

  always @(posedge clk) begin
    if (!freeze) begin
      b_ctl_reg        <= a_ctl;
      b_slot_valid_reg <= mpt_valid_reg[a_slot];
    end
  end

  // The key RAM does not promise to hold its output, so the entry read for
  // stage B is kept in the first cycle of a hold and used until B moves on.
  always @(posedge clk) begin
    if (freeze && !freeze_last_reg) begin
      b_rdata_reg <= mpt_rdata;
    end
  end

  wire [MPT_RAM_W-1:0] b_rdata = freeze_last_reg ? b_rdata_reg : mpt_rdata;

  // the cache tag is the high index bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] b_key = b_ctl_reg[`DN_KREQ_KEY];
  wire [23:0] b_key_index = b_key[`DN_KEY_INDEX];
  /* verilator lint_on UNUSEDSIGNAL */
  wire b_has_mpt = b_ctl_reg[CTL_HAS_MPT];
  wire b_tag_match = (b_rdata[MPT_RAM_W-1:`DN_MPT_W] == b_key_index[23:SLOT_W]);
  wire b_hit = b_has_mpt | (b_slot_valid_reg & b_tag_match);

  assign fwd_mpt_index = b_ctl_reg[CTL_INDEX+:EW];

  wire [`DN_MPT_W-1:0] b_mpt = b_has_mpt ? fwd_mpt_data : b_rdata[`DN_MPT_W-1:0];

  // ==========================================================================
  // Stages C and D: key checks and region offsets
  // ==========================================================================
  wire                 d_valid;
  wire [    CTL_W-1:0] d_ctl;
  wire                 d_hit;
  wire [          2:0] d_status;
  wire [         32:0] d_offset_high;
  wire [         31:0] d_length_high;
  wire [         32:0] d_remaining_low;
  wire [         31:0] d_entry;
  wire [         31:0] d_first;
  wire [         31:0] d_last;
  wire                 d_page_2m;

  dn_key_region #(
      .CTL_W   (CTL_W),
      .CTL_PORT(CTL_PORT)
  ) u_region (
      .clk            (clk),
      .rst            (rst),
      .freeze         (freeze),
      .b_valid        (b_valid_reg),
      .b_ctl          (b_ctl_reg),
      .b_mpt          (b_mpt),
      .b_hit          (b_hit),
      .d_valid        (d_valid),
      .d_ctl          (d_ctl),
      .d_hit          (d_hit),
      .d_status       (d_status),
      .d_offset_high  (d_offset_high),
      .d_length_high  (d_length_high),
      .d_remaining_low(d_remaining_low),
      .d_entry        (d_entry),
      .d_first        (d_first),
      .d_last         (d_last),
      .d_page_2m      (d_page_2m)
  );

  // ==========================================================================
  // Stage E: translation line read
  // ==========================================================================
  reg e_valid_reg;
  reg [CTL_W-1:0] e_ctl_reg;
  reg e_hit_reg;
  reg [2:0] e_status_reg;
  reg e_below_reg;
  reg [31:0] e_offset_high_reg;
  reg [31:0] e_length_high_reg;
  reg [31:0] e_remaining_low_reg;
  reg e_remaining_borrow_reg;
  reg [31:0] e_entry_reg;
  reg [31:0] e_first_reg;
  reg [31:0] e_last_reg;
  reg e_page_2m_reg;

  always @(posedge clk) begin
    if (rst) begin
      e_valid_reg <= 1'b0;
    end else if (!freeze) begin
      e_valid_reg <= d_valid;
    end
  end

  always @(posedge clk) begin
    if (!freeze) begin
      e_ctl_reg              <= d_ctl;
      e_hit_reg              <= d_hit;
      e_status_reg           <= d_status;
      e_below_reg            <= d_offset_high[32];
      e_offset_high_reg      <= d_offset_high[31:0];
      e_length_high_reg      <= d_length_high;
      e_remaining_low_reg    <= d_remaining_low[31:0];
      e_remaining_borrow_reg <= d_remaining_low[32];
      e_entry_reg            <= d_entry;
      e_first_reg            <= d_first;
      e_last_reg             <= d_last;
      e_page_2m_reg          <= d_page_2m;
    end
  end

  wire [     32:0] e_remaining_high = {1'b0, e_length_high_reg} - {1'b0, e_offset_high_reg} -
                                      {32'd0, e_remaining_borrow_reg};
  wire [63:0] e_remaining = {e_remaining_high[31:0], e_remaining_low_reg};
  wire e_outside = e_below_reg | e_remaining_high[32];

  // entries of the read line that the request covers
  wire [3:0] e_low = (e_first_reg[31:4] == e_entry_reg[31:4]) ? e_first_reg[3:0] : 4'd0;
  wire [3:0] e_high = (e_last_reg[31:4] == e_entry_reg[31:4]) ? e_last_reg[3:0] : 4'd15;
  reg [15:0] e_cover;
  integer e_word;

  always @* begin
    for (e_word = 0; e_word < 16; e_word = e_word + 1) begin
      e_cover[e_word] = (e_word[3:0] >= e_low) && (e_word[3:0] <= e_high);
    end
  end

  wire e_read = e_valid_reg & e_hit_reg & (e_status_reg == `DN_KS_OK) &
                ~e_ctl_reg[CTL_HAS_MTT] & ~e_ctl_reg[CTL_ERR] & ~freeze;

  // later steps of a whole-WQE check
  wire e_ahead = e_ctl_reg[`DN_KREQ_LINE_CHECK] & (e_ctl_reg[`DN_KREQ_STEP] != 17'd0) &
                 (e_ctl_reg[CTL_PORT+:2] == PORT_S);

  // Lines are tagged by translation line number, so regions that share a
  // line share its copy. An invalidate clears the lines of the key's range,
  // or every line when the key's entry is not cached.
  wire [63:0] line_word;
  wire [15:0] line_valid_bits;
  wire line_hit;

  dn_key_lines #(
      .LINES(LINES)
  ) u_lines (
      .clk          (clk),
      .rst          (rst),
      .read_valid   (e_read),
      .read_line    (e_entry_reg[4+:LINE_W]),
      .read_word    (e_entry_reg[3:0]),
      .read_ahead   (e_ahead),
      .read_hit     (line_hit),
      .read_data    (line_word),
      .read_valid_bits(line_valid_bits),
      .install_valid(mtt_install_valid),
      .install_line (mtt_install_line),
      .install_data (mtt_install_data),
      .install_ahead(mtt_install_ahead),
      .write_busy   (line_write),
      .compare      (inv_compare),
      .clear        (inv_clear),
      .range_all    (inv_range_all),
      .range_first  (inv_range_first),
      .range_last   (inv_range_last)
  );

  // ==========================================================================
  // Stage F: line hit, word select, length check, fill addresses
  // ==========================================================================
  reg             f_valid_reg;
  reg [CTL_W-1:0] f_ctl_reg;
  reg             f_hit_reg;
  reg [      2:0] f_status_reg;
  reg             f_outside_reg;
  reg [     63:0] f_remaining_reg;
  reg [     31:0] f_entry_reg;
  reg [     15:0] f_cover_reg;
  reg             f_page_2m_reg;

  always @(posedge clk) begin
    if (rst) begin
      f_valid_reg <= 1'b0;
    end else begin
      f_valid_reg <= e_valid_reg & ~freeze;
    end
  end

  always @(posedge clk) begin
    f_ctl_reg       <= e_ctl_reg;
    f_hit_reg       <= e_hit_reg;
    f_status_reg    <= e_status_reg;
    f_outside_reg   <= e_outside;
    f_remaining_reg <= e_remaining;
    f_entry_reg     <= e_entry_reg;
    f_cover_reg     <= e_cover;
    f_page_2m_reg   <= e_page_2m_reg;
  end

  // the key index is read here
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] f_key = f_ctl_reg[`DN_KREQ_KEY];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [23:0] f_key_index = f_key[`DN_KEY_INDEX];
  wire f_line_hit = f_ctl_reg[CTL_HAS_MTT] | line_hit;

  assign fwd_mtt_index = f_ctl_reg[CTL_INDEX+:EW];

  wire [63:0] f_word = f_ctl_reg[CTL_HAS_MTT] ? fwd_mtt_data : line_word;
  wire [15:0] f_valid_bits = f_ctl_reg[CTL_HAS_MTT] ? fwd_mtt_valid : line_valid_bits;
  wire f_all_valid = &(f_valid_bits | ~f_cover_reg);
  wire [63:0] f_length = {32'd0, f_ctl_reg[`DN_KREQ_LEN]};
  wire f_outside = f_outside_reg | (f_length > f_remaining_reg);

  // key entry at MPT base + 32 index, translation line at MTT base + 8 entry,
  // both read as the 128-byte beat that holds them
  wire [63:0] f_mpt_addr = mpt_base_reg + {35'd0, f_key_index, 5'd0};
  wire [63:0] f_mtt_addr = mtt_base_reg + {29'd0, f_entry_reg[31:4], 7'd0};

  // ==========================================================================
  // Stage G: answer or miss
  // ==========================================================================
  reg g_valid_reg;
  reg [CTL_W-1:0] g_ctl_reg;
  reg g_hit_reg;
  reg [2:0] g_status_reg;
  reg g_outside_reg;
  reg g_line_hit_reg;
  reg g_all_valid_reg;
  // the page offset bits of a translation entry are flags
  /* verilator lint_off UNUSEDSIGNAL */
  reg [63:0] g_word_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [31:0] g_entry_reg;
  reg g_page_2m_reg;
  // the key entry is found inside its beat
  /* verilator lint_off UNUSEDSIGNAL */
  reg [63:0] g_mpt_addr_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [63:0] g_mtt_addr_reg;

  always @(posedge clk) begin
    if (rst) begin
      g_valid_reg <= 1'b0;
    end else begin
      g_valid_reg <= f_valid_reg;
    end
  end

  always @(posedge clk) begin
    g_ctl_reg      <= f_ctl_reg;
    g_hit_reg      <= f_hit_reg;
    g_status_reg   <= f_status_reg;
    g_outside_reg  <= f_outside;
    g_line_hit_reg <= f_line_hit;
    g_all_valid_reg <= f_all_valid;
    g_word_reg     <= f_word;
    g_entry_reg    <= f_entry_reg;
    g_page_2m_reg  <= f_page_2m_reg;
    g_mpt_addr_reg <= f_mpt_addr;
    g_mtt_addr_reg <= f_mtt_addr;
  end

  // only the in-page address bits reach the answer
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] g_key = g_ctl_reg[`DN_KREQ_KEY];
  wire [23:0] g_key_index = g_key[`DN_KEY_INDEX];
  wire [63:0] g_va = g_ctl_reg[`DN_KREQ_VA];
  /* verilator lint_on UNUSEDSIGNAL */
  wire        g_replay = g_ctl_reg[CTL_REPLAY];
  wire [ 1:0] g_port = g_ctl_reg[CTL_PORT+:2];

  // miss entries held by touches
  reg  [COUNT_W-1:0] touch_held_reg;
  wire               touch_room_miss = miss_room_shared & (touch_held_reg < TOUCH_ENTRIES) &
                                       (miss_shared_free > TOUCH_SPARE);

  // miss entries held by line checks
  reg  [COUNT_W-1:0] line_held_reg;
  wire               g_line_check = g_ctl_reg[`DN_KREQ_LINE_CHECK] & (g_port == PORT_S);
  wire               line_room_miss = miss_room_shared & (line_held_reg < LINE_ENTRIES) &
                                      (miss_shared_free > LINE_SPARE);

  reg         g_respond;
  reg         g_miss;
  reg         g_miss_mtt;
  reg         g_alone;
  reg  [ 2:0] g_status;

  // An invalid translation word is answered only from a read issued for this
  // request. Software writes the entries of a new region without an
  // invalidate, and a cached line or an older read may still hold them as
  // zero, so any other copy is read again, without merging.
  always @* begin
    g_respond  = 1'b0;
    g_miss     = 1'b0;
    g_miss_mtt = 1'b0;
    g_alone    = 1'b0;
    g_status   = `DN_KS_OK;
    if (g_valid_reg) begin
      if (g_ctl_reg[CTL_ERR]) begin
        g_respond = 1'b1;
        g_status  = `DN_KS_HOST_ERR;
      end else if (!g_hit_reg) begin
        g_miss = 1'b1;
      end else if (g_status_reg != `DN_KS_OK) begin
        g_respond = 1'b1;
        g_status  = g_status_reg;
      end else if (g_outside_reg) begin
        g_respond = 1'b1;
        g_status  = `DN_KS_BOUNDS;
      end else if (!g_line_hit_reg) begin
        g_miss     = 1'b1;
        g_miss_mtt = 1'b1;
      end else if (!g_all_valid_reg) begin
        if (g_ctl_reg[CTL_HAS_MTT] && g_ctl_reg[CTL_OWN]) begin
          g_respond = 1'b1;
          g_status  = `DN_KS_BAD_KEY;
        end else begin
          g_miss     = 1'b1;
          g_miss_mtt = 1'b1;
          g_alone    = 1'b1;
        end
      end else begin
        g_respond = 1'b1;
      end
    end

    // a new request that finds no entry open to its port is answered with a
    // retry
    if (g_miss && !g_replay && !((g_port == PORT_P) ? miss_room :
                                 (g_port == PORT_T) ? touch_room_miss :
                                 g_line_check ? line_room_miss : miss_room_shared)) begin
      g_miss    = 1'b0;
      g_respond = 1'b1;
      g_status  = `DN_KS_RETRY;
    end

    // After a fatal error no fill is read, so a miss is answered as a host
    // error instead of waiting for a read that never starts.
    if (g_miss && halt) begin
      g_miss     = 1'b0;
      g_miss_mtt = 1'b0;
      g_respond  = 1'b1;
      g_status   = `DN_KS_HOST_ERR;
    end
  end

  // A new touch whose miss would join a read in flight is ended there, since
  // that read already warms the entry.
  wire g_touch = g_port == PORT_T;
  wire touch_joins = g_miss & g_touch & ~g_replay & miss_join;

  assign miss_valid = g_miss & ~touch_joins;

  always @* begin
    release_valid = g_respond & g_replay;
    if (g_miss_mtt) begin
      miss_addr = g_mtt_addr_reg;
      miss_word = g_entry_reg[3:0];
      miss_id   = g_entry_reg[31:4];
    end else begin
      miss_addr = {g_mpt_addr_reg[63:7], 7'd0};
      miss_word = {2'b00, g_mpt_addr_reg[6:5]};
      miss_id   = {{(ID_W - 24) {1'b0}}, g_key_index};
    end
  end

  // physical address and bytes to the end of the page
  wire [63:0] g_pa = g_page_2m_reg ? {g_word_reg[63:21], g_va[20:0]} :
                                     {g_word_reg[63:12], g_va[11:0]};
  wire [21:0] g_page_left = g_page_2m_reg ? (PAGE_2M - {1'b0, g_va[20:0]}) :
                                            (PAGE_4K - {10'd0, g_va[11:0]});

  reg rsp_valid_reg[0:2];
  reg [`DN_KRSP_W-1:0] rsp_data_reg;

  always @(posedge clk) begin
    if (rst) begin
      rsp_valid_reg[0] <= 1'b0;
      rsp_valid_reg[1] <= 1'b0;
      rsp_valid_reg[2] <= 1'b0;
    end else begin
      rsp_valid_reg[0] <= g_respond & (g_port == PORT_S);
      rsp_valid_reg[1] <= g_respond & (g_port == PORT_P);
      rsp_valid_reg[2] <= g_respond & (g_port == PORT_L);
    end
  end

  always @(posedge clk) begin
    if (g_respond) begin
      rsp_data_reg                  <= {`DN_KRSP_W{1'b0}};
      rsp_data_reg[`DN_KRSP_STATUS] <= g_status;
      rsp_data_reg[`DN_KRSP_TAG]    <= g_ctl_reg[`DN_KREQ_TAG];
      if (g_status == `DN_KS_OK) begin
        rsp_data_reg[`DN_KRSP_PA]        <= g_pa;
        rsp_data_reg[`DN_KRSP_PAGE_LEFT] <= g_page_left;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      touch_held_reg <= {COUNT_W{1'b0}};
    end else if (miss_valid && g_touch && !g_replay) begin
      touch_held_reg <= touch_held_reg + 1'b1;
    end else if (release_valid && g_touch) begin
      touch_held_reg <= touch_held_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      line_held_reg <= {COUNT_W{1'b0}};
    end else if (miss_valid && g_line_check && !g_replay) begin
      line_held_reg <= line_held_reg + 1'b1;
    end else if (release_valid && g_line_check) begin
      line_held_reg <= line_held_reg - 1'b1;
    end
  end

  assign m_skey_rsp_valid = rsp_valid_reg[0];
  assign m_pkey_rsp_valid = rsp_valid_reg[1];
  assign m_lkey_rsp_valid = rsp_valid_reg[2];
  assign m_skey_rsp_data  = rsp_data_reg;
  assign m_pkey_rsp_data  = rsp_data_reg;
  assign m_lkey_rsp_data  = rsp_data_reg;

  dn_key_miss #(
      .ENTRIES(ENTRIES),
      .SHARED (SHARED_ENTRIES)
  ) u_miss (
      .clk              (clk),
      .rst              (rst),
      .replay_valid     (replay_valid),
      .replay_take      (replay_take),
      .replay_index     (replay_index),
      .replay_req       (replay_req),
      .replay_port      (replay_port),
      .replay_has_mpt   (replay_has_mpt),
      .replay_has_mtt   (replay_has_mtt),
      .replay_err       (replay_err),
      .replay_own       (replay_own),
      .fwd_mpt_index    (fwd_mpt_index),
      .fwd_mpt_data     (fwd_mpt_data),
      .fwd_mtt_index    (fwd_mtt_index),
      .fwd_mtt_data     (fwd_mtt_data),
      .fwd_mtt_valid    (fwd_mtt_valid),
      .miss_room        (miss_room),
      .miss_room_shared (miss_room_shared),
      .shared_free      (miss_shared_free),
      .miss_join        (miss_join),
      .miss_valid       (miss_valid),
      .miss_replay      (g_replay),
      .miss_index       (g_ctl_reg[CTL_INDEX+:EW]),
      .miss_req         (g_ctl_reg[`DN_KREQ_W-1:0]),
      .miss_port        (g_port),
      .miss_mtt         (g_miss_mtt),
      .miss_alone       (g_alone),
      .miss_addr        (miss_addr),
      .miss_word        (miss_word),
      .miss_id          (miss_id),
      .release_valid    (release_valid),
      .release_index    (g_ctl_reg[CTL_INDEX+:EW]),
      .inv_valid        (inv_mark),
      .inv_key_index    (inv_key_index),
      .inv_resolve      (inv_clear),
      .inv_range_all    (inv_range_all),
      .inv_range_first  (inv_range_first),
      .inv_range_last   (inv_range_last),
      .m_keyrd_valid    (m_keyrd_valid),
      .m_keyrd_ready    (m_keyrd_ready),
      .m_keyrd_data     (m_keyrd_data),
      .s_keyrd_rsp_valid(s_keyrd_rsp_valid),
      .s_keyrd_rsp_data (s_keyrd_rsp_data),
      .mpt_install_valid(mpt_install_valid),
      .mpt_install_slot (mpt_install_slot),
      .mpt_install_tag  (mpt_install_tag),
      .mpt_install_data (mpt_install_data),
      .mtt_install_valid(mtt_install_valid),
      .mtt_install_line (mtt_install_line),
      .mtt_install_data (mtt_install_data),
      .mtt_install_ahead(mtt_install_ahead)
  );

  // ==========================================================================
  // Key invalidate command
  // ==========================================================================
  // New lookups are held while the command marks the reads in flight and then
  // clears the key entry and the translation lines of its range, so every
  // lookup of the key accepted after the command completes reads the host
  // tables again.
  dn_key_cmd u_cmd (
      .clk         (clk),
      .rst         (rst),
      .s_cmd_valid (s_cmd_valid),
      .s_cmd_data  (s_cmd_data),
      .cmd_done    (cmd_done),
      .cmd_status  (cmd_status),
      .entry_read  (inv_entry_read_reg),
      .entry_cached(inv_entry_cached),
      .entry       (mpt_rdata[`DN_MPT_W-1:0]),
      .busy        (inv_busy),
      .mark        (inv_mark),
      .compare     (inv_compare),
      .clear       (inv_clear),
      .key_index   (inv_key_index),
      .range_all   (inv_range_all),
      .range_first (inv_range_first),
      .range_last  (inv_range_last)
  );

endmodule
