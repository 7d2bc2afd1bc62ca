// ----------------------------------------------------------------------------
// dn_dma_rd.v
// Host read tags, class queues and read data steering
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_dma_rd (
  input wire                 clk,
  input wire                 rst,
  input wire [`DN_CFG_W-1:0] cfg,
  input wire                 enable,
  input wire                 halt,
  input wire                 err_room,

  // control reads: key, context, WQE, responder
  input  wire [              3:0] s_ctl_valid,
  output wire [              3:0] s_ctl_ready,
  input  wire [4*`DN_RDREQ_W-1:0] s_ctl_data,
  output reg  [              3:0] m_ctl_rsp_valid,
  output reg  [  `DN_RDDAT_W-1:0] m_ctl_rsp_data,

  // payload reads
  input  wire                     s_prd_valid,
  output wire                     s_prd_ready,
  input  wire [ `DN_PRDREQ_W-1:0] s_prd_data,
  output reg                      m_prddone_valid,
  output reg  [`DN_PRDDONE_W-1:0] m_prddone_data,
  output reg                      m_prow_valid,
  output reg  [   `DN_PROW_W-1:0] m_prow_data,
  output reg  [  `DN_NUM_CLASS:0] prd_room,

  // error of a read, client and user field
  output reg        err_valid,
  output reg [ 2:0] err_client,
  output reg [23:0] err_user,

  // AXI4 read address and data
  output wire                    m_axi_arvalid,
  input  wire                    m_axi_arready,
  output wire [`DN_AXI_ID_W-1:0] m_axi_arid,
  output wire [ `DN_HADDR_W-1:0] m_axi_araddr,
  output wire [             7:0] m_axi_arlen,
  output wire [             2:0] m_axi_arsize,
  output wire [             1:0] m_axi_arburst,
  input  wire                    m_axi_rvalid,
  output wire                    m_axi_rready,
  // tags are 0 to 127 and OKAY and EXOKAY are alike
  /* verilator lint_off UNUSEDSIGNAL */
  input  wire [`DN_AXI_ID_W-1:0] m_axi_rid,
  /* verilator lint_on UNUSEDSIGNAL */
  input  wire [  `DN_DATA_W-1:0] m_axi_rdata,
  // only bit 1 tells an error
  /* verilator lint_off UNUSEDSIGNAL */
  input  wire [             1:0] m_axi_rresp,
  /* verilator lint_on UNUSEDSIGNAL */
  input  wire                    m_axi_rlast
);

  // ==========================================================================
  // Sizes and encodings
  // ==========================================================================
  localparam TAGS = `DN_TAGS;
  localparam TAG_W = `DN_TAG_W;
  localparam RESP_FIRST = `DN_CTRL_TAGS;
  localparam SHARED_FIRST = `DN_CTRL_TAGS + `DN_RESP_TAGS;
  localparam CLASSES = `DN_NUM_CLASS + 1;
  localparam CLASS_DEPTH = 4;
  localparam COUNT_W = 3;
  localparam CREDIT_W = 12;
  localparam ROWS_W = 40;
  localparam ENTRY_W = 3 + 24 + ROWS_W;

  localparam CLIENT_PAYLOAD = 3'd4;

  localparam [1:0] BURST_INCR = 2'b01;
  localparam [2:0] SIZE_128 = 3'd7;

  // ==========================================================================
  // Helpers
  // ==========================================================================
  // lowest set bit of a tag mask, and whether there is one
  function [TAG_W:0] first_tag;
    input [TAGS-1:0] mask;
    integer i;
    begin
      first_tag = {1'b0, {TAG_W{1'b0}}};
      for (i = TAGS - 1; i >= 0; i = i - 1) begin
        if (mask[i]) begin
          first_tag = {1'b1, i[TAG_W-1:0]};
        end
      end
    end
  endfunction

  // ==========================================================================
  // Tag pools
  // ==========================================================================
  reg [TAGS-1:0] tag_free_reg;

  wire [TAGS-1:0] ctrl_pool = {{(TAGS - RESP_FIRST) {1'b0}}, {RESP_FIRST{1'b1}}};
  wire [TAGS-1:0] resp_pool = {
    {(TAGS - SHARED_FIRST) {1'b0}}, {`DN_RESP_TAGS{1'b1}}, {RESP_FIRST{1'b0}}
  };
  wire [TAGS-1:0] shared_pool = {{(TAGS - SHARED_FIRST) {1'b1}}, {SHARED_FIRST{1'b0}}};

  wire [TAG_W:0] ctrl_pick = first_tag(tag_free_reg & ctrl_pool);
  wire [TAG_W:0] resp_pick = first_tag(tag_free_reg & resp_pool);
  wire [TAG_W:0] shared_pick = first_tag(tag_free_reg & shared_pool);

  wire ctrl_tag_ok = ctrl_pick[TAG_W] | shared_pick[TAG_W];
  wire resp_tag_ok = resp_pick[TAG_W] | shared_pick[TAG_W];
  wire shared_tag_ok = shared_pick[TAG_W];

  // ==========================================================================
  // Payload class queues
  // ==========================================================================
  wire [`DN_CLASS_W-1:0] prd_class = s_prd_data[`DN_PRDREQ_CLASS];
  wire [CLASSES-1:0] class_in_ready;
  wire [CLASSES-1:0] class_valid;
  wire [CLASSES-1:0] class_pop;
  wire [CLASSES*`DN_PRDREQ_W-1:0] class_head;
  wire [CLASSES*COUNT_W-1:0] class_count;
  wire [CLASSES-1:0] class_push;

  // Class vectors padded to every value of a 4-bit class number
  localparam CLASS_SPAN = 16;

  wire [CLASS_SPAN-1:0] class_in_ready_padded = {{(CLASS_SPAN - CLASSES) {1'b0}}, class_in_ready};

  // The class is decoded only under valid, because the data is not held
  // known while the channel is idle.
  assign s_prd_ready = s_prd_valid & enable & ~rst & (prd_class < CLASSES) &
                       class_in_ready_padded[prd_class];

  genvar c;
  generate
    for (c = 0; c < CLASSES; c = c + 1) begin : g_class
      dn_fifo #(
          .WIDTH(`DN_PRDREQ_W),
          .DEPTH(CLASS_DEPTH)
      ) queue (
          .clk    (clk),
          .rst    (rst),
          .s_valid(class_push[c]),
          .s_ready(class_in_ready[c]),
          .s_data (s_prd_data),
          .m_valid(class_valid[c]),
          .m_ready(class_pop[c]),
          .m_data (class_head[c*`DN_PRDREQ_W+:`DN_PRDREQ_W]),
          .count  (class_count[c*COUNT_W+:COUNT_W])
      );

      assign class_push[c] = s_prd_valid & s_prd_ready & (prd_class == c);
    end
  endgenerate

  // ==========================================================================
  // Class queue room
  // ==========================================================================
  // The scheduler holds one started read in its output register, so a bit
  // stays high only while two more reads fit. The pop of this cycle is left
  // out to keep the arbiter off this path, which returns room a cycle late.
  localparam [COUNT_W-1:0] ROOM_LIMIT = CLASS_DEPTH - 2;

  integer r;

  always @(posedge clk) begin
    if (rst) begin
      prd_room <= {CLASSES{1'b0}};
    end else begin
      for (r = 0; r < CLASSES; r = r + 1) begin
        prd_room[r] <= enable &
                       (class_count[r*COUNT_W+:COUNT_W] + {{(COUNT_W - 1) {1'b0}}, class_push[r]}
                        <= ROOM_LIMIT);
      end
    end
  end

  // ==========================================================================
  // Class weights, round robin on beats
  // ==========================================================================
  // Each backlogged class spends its quantum of beats (its DRR weight in
  // bytes over 128). When no backlogged class has credit left, every class is
  // refilled at once, and the arbiter already grants on the refilled credits
  // in that cycle, so a round costs no idle cycle.
  localparam REQ_CLASSES = `DN_NUM_CLASS;

  reg     [REQ_CLASSES*CREDIT_W-1:0] credit_reg;
  reg     [REQ_CLASSES*CREDIT_W-1:0] credit_refilled;
  reg     [         REQ_CLASSES-1:0] class_has_credit;
  reg     [         REQ_CLASSES-1:0] class_refilled_credit;
  reg     [         REQ_CLASSES-1:0] class_eligible;
  reg     [         REQ_CLASSES-1:0] class_backlog;
  reg     [REQ_CLASSES*CREDIT_W-1:0] quantum_next;
  reg     [REQ_CLASSES*CREDIT_W-1:0] quantum;
  wire                               starved;
  integer                            k;

  // The quanta are registered from the weights, so a new weight counts from
  // the cycle after it is written and the configuration stays off the grant.
  always @* begin
    for (k = 0; k < REQ_CLASSES; k = k + 1) begin
      quantum_next[k*CREDIT_W+:CREDIT_W] = {3'd0, cfg[624+16*k+7+:9]};
      if (cfg[624+16*k+7+:9] == 9'd0) begin
        quantum_next[k*CREDIT_W+:CREDIT_W] = {{(CREDIT_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  always @(posedge clk) begin
    quantum <= quantum_next;
  end

  assign starved = ((class_valid[REQ_CLASSES-1:0] & class_has_credit) == {REQ_CLASSES{1'b0}}) &
                   (class_backlog != {REQ_CLASSES{1'b0}});

  always @* begin
    for (k = 0; k < REQ_CLASSES; k = k + 1) begin
      class_backlog[k] = class_valid[k];
      class_has_credit[k] = ~credit_reg[k*CREDIT_W+CREDIT_W-1] &
                            (credit_reg[k*CREDIT_W+:CREDIT_W] != {CREDIT_W{1'b0}});
      if (class_backlog[k]) begin
        credit_refilled[k*CREDIT_W+:CREDIT_W] = credit_reg[k*CREDIT_W+:CREDIT_W] +
                                                quantum[k*CREDIT_W+:CREDIT_W];
      end else begin
        credit_refilled[k*CREDIT_W+:CREDIT_W] = quantum[k*CREDIT_W+:CREDIT_W];
      end
      class_refilled_credit[k] = ~credit_refilled[k*CREDIT_W+CREDIT_W-1] &
                                 (credit_refilled[k*CREDIT_W+:CREDIT_W] != {CREDIT_W{1'b0}});
      class_eligible[k] = class_valid[k] & shared_tag_ok &
                          (starved ? class_refilled_credit[k] : class_has_credit[k]);
    end
  end

  wire [REQ_CLASSES-1:0] class_grant;
  wire [            2:0] class_index;
  wire                   class_grant_valid;
  wire                   class_advance;

  dn_rr_arb #(
      .N(REQ_CLASSES)
  ) class_arb (
      .clk        (clk),
      .rst        (rst),
      .request    (class_eligible),
      .advance    (class_advance),
      .grant      (class_grant),
      .grant_index(class_index),
      .grant_valid(class_grant_valid)
  );

  wire refill = starved & shared_tag_ok;

  // ==========================================================================
  // Control client arbitration
  // ==========================================================================
  wire [3:0] ctl_grant;
  wire [1:0] ctl_index;
  wire ctl_grant_valid;
  wire ctl_advance;

  dn_rr_arb #(
      .N(4)
  ) ctl_arb (
      .clk        (clk),
      .rst        (rst),
      .request    (s_ctl_valid & {4{ctrl_tag_ok & enable & ~halt}}),
      .advance    (ctl_advance),
      .grant      (ctl_grant),
      .grant_index(ctl_index),
      .grant_valid(ctl_grant_valid)
  );

  // ==========================================================================
  // Read address issue
  // ==========================================================================
  reg ar_valid_reg;
  reg [TAG_W-1:0] ar_tag_reg;
  reg [`DN_HADDR_W-1:0] ar_addr_reg;
  reg [1:0] ar_len_reg;
  reg prefer_payload_reg;

  wire ar_free = ~ar_valid_reg | m_axi_arready;
  wire resp_ready = class_valid[CLASSES-1] & resp_tag_ok;
  wire pace_ok;
  wire pay_ready = enable & ~halt & pace_ok & (resp_ready | class_grant_valid);
  wire ctl_ready = ctl_grant_valid;
  wire pick_payload = pay_ready & (~ctl_ready | prefer_payload_reg);
  wire pick_control = ctl_ready & ~pick_payload;
  wire issue = ar_free & (pick_payload | pick_control);

  // payload source: response class first, it is bounded by its link share
  wire [3:0] pay_class = resp_ready ? `DN_CLASS_RESP : {1'b0, class_index};
  // class and spare bits are not part of the address phase
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CLASS_SPAN*`DN_PRDREQ_W-1:0] class_head_padded = {
    {((CLASS_SPAN - CLASSES) * `DN_PRDREQ_W) {1'b0}}, class_head
  };
  wire [`DN_PRDREQ_W-1:0] pay_req = class_head_padded[pay_class*`DN_PRDREQ_W+:`DN_PRDREQ_W];
  /* verilator lint_on UNUSEDSIGNAL */
  // spare bits of the request
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`DN_RDREQ_W-1:0] ctl_req = s_ctl_data[ctl_index*`DN_RDREQ_W+:`DN_RDREQ_W];
  /* verilator lint_on UNUSEDSIGNAL */

  wire [ `DN_HADDR_W-1:0] issue_addr   = pick_payload ? pay_req[`DN_PRDREQ_ADDR] :
                                                        ctl_req[`DN_RDREQ_ADDR];
  wire [2:0] issue_beats = pick_payload ? pay_req[`DN_PRDREQ_BEATS] : ctl_req[`DN_RDREQ_BEATS];
  wire [23:0] issue_user = pick_payload ? pay_req[`DN_PRDREQ_USER] : ctl_req[`DN_RDREQ_USER];
  wire [2:0] issue_client = pick_payload ? CLIENT_PAYLOAD : {1'b0, ctl_index};
  wire [ROWS_W-1:0] issue_rows = {
    pay_req[`DN_PRDREQ_ROW3],
    pay_req[`DN_PRDREQ_ROW2],
    pay_req[`DN_PRDREQ_ROW1],
    pay_req[`DN_PRDREQ_ROW0]
  };

  reg [TAG_W-1:0] issue_tag;

  always @* begin
    if (pick_control) begin
      issue_tag = ctrl_pick[TAG_W] ? ctrl_pick[TAG_W-1:0] : shared_pick[TAG_W-1:0];
    end else if (resp_ready) begin
      issue_tag = resp_pick[TAG_W] ? resp_pick[TAG_W-1:0] : shared_pick[TAG_W-1:0];
    end else begin
      issue_tag = shared_pick[TAG_W-1:0];
    end
  end

  assign s_ctl_ready = ctl_grant & {4{issue & pick_control & ~rst}};
  assign ctl_advance = issue & pick_control;
  assign class_pop     = (resp_ready ? {1'b1, {REQ_CLASSES{1'b0}}} :
                                       {1'b0, class_grant}) & {CLASSES{issue & pick_payload}};
  assign class_advance = issue & pick_payload & ~resp_ready;

  always @(posedge clk) begin
    if (rst) begin
      ar_valid_reg       <= 1'b0;
      prefer_payload_reg <= 1'b0;
    end else begin
      if (issue) begin
        ar_valid_reg       <= 1'b1;
        prefer_payload_reg <= pick_control;
      end else if (m_axi_arready) begin
        ar_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      ar_tag_reg  <= issue_tag;
      ar_addr_reg <= issue_addr;
      ar_len_reg  <= issue_beats[1:0] - 2'd1;
    end
  end

  assign m_axi_arvalid = ar_valid_reg & ~rst;
  assign m_axi_arid    = {{(`DN_AXI_ID_W - TAG_W) {1'b0}}, ar_tag_reg};
  assign m_axi_araddr  = ar_addr_reg;
  assign m_axi_arlen   = {6'd0, ar_len_reg};
  assign m_axi_arsize  = SIZE_128;
  assign m_axi_arburst = BURST_INCR;

  // ==========================================================================
  // Read pacing
  // ==========================================================================
  // Payload reads are issued no faster than the read data channel returns
  // beats, one a cycle. A burst of reads issued faster would come due at the
  // host together and have its beats interleaved, so every packet would land
  // late. Paced reads come due in issue order and each packet's beats arrive
  // close together. Control reads are charged but never held.
  // The level is the beat credit plus PACE_ZERO, so it never goes below zero.
  localparam PACE_W = 6;
  localparam [PACE_W-1:0] PACE_ZERO = 6'd16;
  localparam [PACE_W-1:0] PACE_TOP = 6'd20;

  reg  [PACE_W-1:0] pace_reg;
  wire [       2:0] pace_charge = issue ? issue_beats : 3'd0;
  // the level plus one cycle's credit, raised by PACE_ZERO to stay positive
  wire [  PACE_W:0] pace_raised = {1'b0, pace_reg} + {1'b0, PACE_ZERO} + {{PACE_W{1'b0}}, 1'b1} -
                                  {{(PACE_W - 2) {1'b0}}, pace_charge};

  assign pace_ok = (pace_reg >= PACE_ZERO);

  always @(posedge clk) begin
    if (rst) begin
      pace_reg <= PACE_TOP;
    end else if (pace_raised < {1'b0, PACE_ZERO}) begin
      pace_reg <= {PACE_W{1'b0}};
    end else if (pace_raised - {1'b0, PACE_ZERO} > {1'b0, PACE_TOP}) begin
      pace_reg <= PACE_TOP;
    end else begin
      pace_reg <= pace_raised[PACE_W-1:0] - PACE_ZERO;
    end
  end

  // class credits
  integer m;

  always @(posedge clk) begin
    if (rst) begin
      credit_reg <= {REQ_CLASSES * CREDIT_W{1'b0}};
    end else begin
      for (m = 0; m < REQ_CLASSES; m = m + 1) begin
        if (refill) begin
          if (class_advance && (class_index == m[2:0])) begin
            credit_reg[m*CREDIT_W+:CREDIT_W] <= credit_refilled[m*CREDIT_W+:CREDIT_W] -
                                                {{(CREDIT_W - 3) {1'b0}}, issue_beats};
          end else begin
            credit_reg[m*CREDIT_W+:CREDIT_W] <= credit_refilled[m*CREDIT_W+:CREDIT_W];
          end
        end else if (class_advance && (class_index == m[2:0])) begin
          credit_reg[m*CREDIT_W+:CREDIT_W] <= credit_reg[m*CREDIT_W+:CREDIT_W] -
                                              {{(CREDIT_W - 3) {1'b0}}, issue_beats};
        end
      end
    end
  end

  // ==========================================================================
  // Tag table
  // ==========================================================================
  // Client, user field and rows live in a RAM read by ID on each beat. Beat
  // counts and error bits change on every beat, so they stay in flops.
  wire [ENTRY_W-1:0] entry_read;
  wire [  TAG_W-1:0] beat_tag = m_axi_rid[TAG_W-1:0];
  wire               r_beat = m_axi_rvalid & m_axi_rready;

  dn_ram_1r1w #(
      .DEPTH(TAGS),
      .WIDTH(ENTRY_W)
  ) tag_table (
      .clk    (clk),
      .wr_en  (issue),
      .wr_addr(issue_tag),
      .wr_data({issue_client, issue_user, issue_rows}),
      .rd_en  (r_beat),
      .rd_addr(beat_tag),
      .rd_data(entry_read)
  );

  reg  [    2*TAGS-1:0] beat_count_reg;
  reg  [      TAGS-1:0] tag_error_reg;

  wire [           1:0] beat_number = beat_count_reg[beat_tag*2+:2];
  wire                  beat_error = m_axi_rresp[1];

  // ==========================================================================
  // Read data, stage 1
  // ==========================================================================
  reg                   r1_valid_reg;
  reg  [`DN_DATA_W-1:0] r1_data_reg;
  reg  [     TAG_W-1:0] r1_tag_reg;
  reg  [           1:0] r1_beat_reg;
  reg                   r1_last_reg;
  reg                   r1_error_reg;

  always @(posedge clk) begin
    if (rst) begin
      r1_valid_reg <= 1'b0;
    end else begin
      r1_valid_reg <= r_beat;
    end
  end

  always @(posedge clk) begin
    if (r_beat) begin
      r1_data_reg  <= m_axi_rdata;
      r1_tag_reg   <= beat_tag;
      r1_beat_reg  <= beat_number;
      r1_last_reg  <= m_axi_rlast;
      r1_error_reg <= beat_error | tag_error_reg[beat_tag];
    end
  end

  // tag state: freed after the last beat has landed
  always @(posedge clk) begin
    if (rst) begin
      tag_free_reg   <= {TAGS{1'b1}};
      beat_count_reg <= {2 * TAGS{1'b0}};
      tag_error_reg  <= {TAGS{1'b0}};
    end else begin
      if (issue) begin
        tag_free_reg[issue_tag]        <= 1'b0;
        beat_count_reg[issue_tag*2+:2] <= 2'd0;
        tag_error_reg[issue_tag]       <= 1'b0;
      end
      if (r_beat) begin
        beat_count_reg[beat_tag*2+:2] <= beat_number + 2'd1;
        tag_error_reg[beat_tag]       <= tag_error_reg[beat_tag] | beat_error;
      end
      if (r1_valid_reg & r1_last_reg) begin
        tag_free_reg[r1_tag_reg] <= 1'b1;
      end
    end
  end

  // Held low only while error notices back up. The payload buffer takes a row
  // in every cycle, so payload beats never hold the channel.
  assign m_axi_rready = enable & err_room & ~rst;

  // ==========================================================================
  // Read data, stage 2: steering
  // ==========================================================================
  wire [       2:0] r1_client = entry_read[ENTRY_W-1-:3];
  wire [      23:0] r1_user = entry_read[ROWS_W+:24];
  wire [ROWS_W-1:0] r1_rows = entry_read[ROWS_W-1:0];
  wire              r1_pay = (r1_client == CLIENT_PAYLOAD);

  always @(posedge clk) begin
    if (rst) begin
      m_ctl_rsp_valid <= 4'd0;
      m_prow_valid    <= 1'b0;
      m_prddone_valid <= 1'b0;
      err_valid       <= 1'b0;
    end else begin
      m_ctl_rsp_valid <= {4{r1_valid_reg & ~r1_pay}} & (4'd1 << r1_client[1:0]);
      m_prow_valid    <= r1_valid_reg & r1_pay;
      m_prddone_valid <= r1_valid_reg & r1_pay & r1_last_reg;
      err_valid       <= r1_valid_reg & r1_last_reg & r1_error_reg;
    end
  end

  always @(posedge clk) begin
    if (r1_valid_reg) begin
      m_ctl_rsp_data <= {r1_user, 4'd0, r1_error_reg, r1_last_reg, r1_beat_reg, r1_data_reg};
      m_prow_data    <= {r1_data_reg, r1_rows[r1_beat_reg*10+:10]};
      m_prddone_data <= {r1_error_reg, r1_user};
      err_client     <= r1_client;
      err_user       <= r1_user;
    end
  end

endmodule
