// ----------------------------------------------------------------------------
// dn_rel_touch.v
// lkey warm-up for READs and atomics as they are sent
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_rel_touch (
    input wire clk,
    input wire rst,

    // READ and atomic WQEs as their PSN ranges arrive
    input wire                   s_touch_valid,
    input wire [`DN_WSLOT_W-1:0] s_touch_wslot,
    input wire [   `DN_PD_W-1:0] s_touch_pd,

    // placement's WQE body reads and lkey checks
    input  wire                    s_lwrd_valid,
    output wire                    s_lwrd_ready,
    input  wire [`DN_WRDREQ_W-1:0] s_lwrd_data,
    output wire                    m_lwrd_rsp_valid,
    output wire [   `DN_WQE_W-1:0] m_lwrd_rsp_data,
    input  wire                    s_lkey_valid,
    output wire                    s_lkey_ready,
    input  wire [  `DN_KREQ_W-1:0] s_lkey_data,
    output wire                    m_lkey_rsp_valid,
    output wire [  `DN_KRSP_W-1:0] m_lkey_rsp_data,

    // shared ports
    output wire                    m_lwrd_valid,
    input  wire                    m_lwrd_ready,
    output wire [`DN_WRDREQ_W-1:0] m_lwrd_data,
    input  wire                    s_lwrd_rsp_valid,
    input  wire [   `DN_WQE_W-1:0] s_lwrd_rsp_data,
    output wire                    m_lkey_valid,
    input  wire                    m_lkey_ready,
    output wire [  `DN_KREQ_W-1:0] m_lkey_data,
    input  wire                    s_lkey_rsp_valid,
    input  wire [  `DN_KRSP_W-1:0] s_lkey_rsp_data
);

  localparam WW = `DN_WSLOT_W;

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam PD_W = `DN_PD_W;
  localparam WAITING = 8;
  localparam TAGS = 4;
  localparam TAG_W = 2;
  localparam READS = 8;
  localparam TOUCH_TAG_BIT = 15;
  localparam RECENT = 8;
  localparam RECENT_W = 3;

  // ==========================================================================
  // WQEs waiting for a touch
  // ==========================================================================
  // A touch is a hint, so a WQE that finds the queue full is not touched.
  wire            waiting_room;
  wire            waiting_valid;
  wire            waiting_take;
  wire [  WW-1:0] waiting_wslot;
  wire [PD_W-1:0] waiting_pd;

  dn_fifo #(
      .WIDTH(WW + PD_W),
      .DEPTH(WAITING)
  ) u_waiting_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_touch_valid & waiting_room),
      .s_ready(waiting_room),
      .s_data ({s_touch_pd, s_touch_wslot}),
      .m_valid(waiting_valid),
      .m_ready(waiting_take),
      .m_data ({waiting_pd, waiting_wslot}),
      /* verilator lint_off PINCONNECTEMPTY */
      .count  ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // ==========================================================================
  // WQE body reads, placement first
  // ==========================================================================
  // One touch is in flight from its body read until its lkey check is
  // taken. A touch read that was offered stays on the port until taken.
  reg             busy_reg;
  reg             read_held_reg;
  reg  [PD_W-1:0] pd_reg;

  wire            read_touch = read_held_reg | (~s_lwrd_valid & waiting_valid & ~busy_reg);
  wire            read_fire = m_lwrd_valid & m_lwrd_ready;

  assign m_lwrd_valid = (s_lwrd_valid | read_touch) & ~rst;
  assign m_lwrd_data  = read_touch ? waiting_wslot : s_lwrd_data;
  assign s_lwrd_ready = m_lwrd_ready & ~read_touch;
  assign waiting_take = read_touch & m_lwrd_ready & ~rst;

  // Placement keeps at most four reads out and a touch one, so the owner
  // queue never fills.
  wire owner_valid;
  wire owner_touch;

  dn_fifo #(
      .WIDTH(1),
      .DEPTH(READS)
  ) u_owner_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(read_fire),
      /* verilator lint_off PINCONNECTEMPTY */
      .s_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      .s_data (read_touch),
      .m_valid(owner_valid),
      .m_ready(s_lwrd_rsp_valid),
      .m_data (owner_touch),
      /* verilator lint_off PINCONNECTEMPTY */
      .count  ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  wire body_touch = s_lwrd_rsp_valid & owner_valid & owner_touch;

  assign m_lwrd_rsp_valid = s_lwrd_rsp_valid & ~(owner_valid & owner_touch);
  assign m_lwrd_rsp_data  = s_lwrd_rsp_data;

  // first SGE of the body
  wire    [         7:0] body_sges = s_lwrd_rsp_data[`DN_WQE_NUM_SGE];
  wire    [        63:0] body_va = s_lwrd_rsp_data[`DN_WQE_SGE_BASE+:64];
  wire    [        31:0] body_length = s_lwrd_rsp_data[`DN_WQE_SGE_BASE+64+:32];
  wire    [        31:0] body_lkey = s_lwrd_rsp_data[`DN_WQE_SGE_BASE+96+:32];

  // lkeys of the last touches; the WQEs of one QP mostly share theirs
  reg     [  RECENT-1:0] recent_valid_reg;
  reg     [        31:0] recent_lkey_reg                                        [0:RECENT-1];
  reg     [RECENT_W-1:0] recent_next_reg;
  reg                    recent_hit;
  integer                entry;

  always @* begin
    recent_hit = 1'b0;
    for (entry = 0; entry < RECENT; entry = entry + 1) begin
      if (recent_valid_reg[entry] && recent_lkey_reg[entry] == body_lkey) begin
        recent_hit = 1'b1;
      end
    end
  end

  wire body_useful = (body_sges != 8'd0) & (body_length != 32'd0) & ~recent_hit;

  // ==========================================================================
  // lkey checks, placement first
  // ==========================================================================
  reg check_valid_reg;
  reg check_held_reg;
  reg [31:0] check_lkey_reg;
  reg [63:0] check_va_reg;
  reg [TAG_W-1:0] tag_reg;
  reg [TAGS-1:0] open_reg;

  wire check_touch = check_held_reg | (~s_lkey_valid & check_valid_reg & ~open_reg[tag_reg]);
  wire check_fire = check_touch & m_lkey_ready & ~rst;
  reg [`DN_KREQ_W-1:0] check_data;

  always @* begin
    check_data                  = {`DN_KREQ_W{1'b0}};
    check_data[`DN_KREQ_KEY]    = check_lkey_reg;
    check_data[`DN_KREQ_VA]     = check_va_reg;
    check_data[`DN_KREQ_LEN]    = 32'd1;
    check_data[`DN_KREQ_ACCESS] = 4'd1 << `DN_ACC_LOCAL_WRITE;
    check_data[`DN_KREQ_PD]     = pd_reg;
    check_data[`DN_KREQ_TAG]    = {1'b1, {(15 - TAG_W) {1'b0}}, tag_reg};
    check_data[`DN_KREQ_REMOTE] = 1'b0;
  end

  assign m_lkey_valid = (s_lkey_valid | check_touch) & ~rst;
  assign m_lkey_data  = check_touch ? check_data : s_lkey_data;
  assign s_lkey_ready = m_lkey_ready & ~check_touch;

  // answers to touches are dropped
  wire [15:0] answer_tag = s_lkey_rsp_data[`DN_KRSP_TAG];
  wire answer_touch = answer_tag[TOUCH_TAG_BIT];

  assign m_lkey_rsp_valid = s_lkey_rsp_valid & ~answer_touch;
  assign m_lkey_rsp_data  = s_lkey_rsp_data;

  // The answer's tag is read only with its valid, so a tag left undefined
  // between answers never reaches the open marks.
  reg [TAGS-1:0] answer_clear;
  reg [TAGS-1:0] fire_set;

  always @* begin
    answer_clear = {TAGS{1'b0}};
    fire_set     = {TAGS{1'b0}};
    if (s_lkey_rsp_valid && answer_touch) begin
      answer_clear[answer_tag[TAG_W-1:0]] = 1'b1;
    end
    if (check_fire) begin
      fire_set[tag_reg] = 1'b1;
    end
  end

  // ==========================================================================
  // State
  // ==========================================================================
  always @(posedge clk) begin
    if (rst) begin
      busy_reg        <= 1'b0;
      read_held_reg   <= 1'b0;
      check_valid_reg <= 1'b0;
      check_held_reg  <= 1'b0;
      tag_reg         <= {TAG_W{1'b0}};
      open_reg        <= {TAGS{1'b0}};
    end else begin
      read_held_reg  <= read_touch & ~m_lwrd_ready;
      check_held_reg <= check_touch & ~m_lkey_ready;
      if (waiting_take) begin
        busy_reg <= 1'b1;
      end else if (check_fire || (body_touch && !body_useful)) begin
        busy_reg <= 1'b0;
      end
      if (body_touch && body_useful) begin
        check_valid_reg <= 1'b1;
      end else if (check_fire) begin
        check_valid_reg <= 1'b0;
      end
      if (check_fire) begin
        tag_reg <= tag_reg + {{(TAG_W - 1) {1'b0}}, 1'b1};
      end
      open_reg <= (open_reg & ~answer_clear) | fire_set;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      recent_valid_reg <= {RECENT{1'b0}};
      recent_next_reg  <= {RECENT_W{1'b0}};
    end else if (check_fire) begin
      recent_valid_reg[recent_next_reg] <= 1'b1;
      recent_next_reg                   <= recent_next_reg + {{(RECENT_W - 1) {1'b0}}, 1'b1};
    end
  end

  always @(posedge clk) begin
    if (check_fire) begin
      recent_lkey_reg[recent_next_reg] <= check_lkey_reg;
    end
  end

  always @(posedge clk) begin
    if (waiting_take) begin
      pd_reg <= waiting_pd;
    end
    if (body_touch) begin
      check_lkey_reg <= body_lkey;
      check_va_reg   <= body_va;
    end
  end

endmodule
