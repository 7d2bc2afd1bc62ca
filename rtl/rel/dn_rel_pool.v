// ----------------------------------------------------------------------------
// dn_rel_pool.v
// Placement pieces parked per QP until their lkey answers
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_rel_pool #(
    parameter SW = 10
) (
    input wire clk,
    input wire rst,

    // pieces from the walker, in job order
    input  wire                    s_piece_valid,
    output wire                    s_piece_ready,
    input  wire [             1:0] s_piece_kind,
    input  wire                    s_piece_fail,
    input  wire                    s_piece_end,
    input  wire [          SW-1:0] s_piece_seq,
    input  wire                    s_piece_atomic,
    input  wire [`DN_RX_PID_W-1:0] s_piece_pid,
    input  wire [ `DN_CSLOT_W-1:0] s_piece_cslot,
    input  wire [ `DN_WSLOT_W-1:0] s_piece_wslot,
    input  wire [            12:0] s_piece_source,
    input  wire [            12:0] s_piece_length,
    input  wire [            63:0] s_piece_va,
    input  wire [   `DN_KEY_W-1:0] s_piece_lkey,
    input  wire [    `DN_PD_W-1:0] s_piece_pd,
    input  wire [            63:0] s_piece_value,

    // QPs asked about by the event stage and by the job park, and whether
    // each crowds the pool
    input  wire [`DN_CSLOT_W-1:0] crowd_cslot,
    output reg                    crowded,
    input  wire [`DN_CSLOT_W-1:0] pick_cslot,
    output reg                    pick_crowded,

    // lkey checks, tagged by pool entry
    output wire                  m_lkey_valid,
    input  wire                  m_lkey_ready,
    output reg  [`DN_KREQ_W-1:0] m_lkey_data,
    input  wire                  s_lkey_rsp_valid,
    input  wire [`DN_KRSP_W-1:0] s_lkey_rsp_data,

    // pieces in PSN order per QP, with their address and outcome
    output wire                    m_issue_valid,
    input  wire                    m_issue_ready,
    output wire [             1:0] m_issue_kind,
    output wire                    m_issue_end,
    output wire [          SW-1:0] m_issue_seq,
    output wire                    m_issue_atomic,
    output wire [`DN_RX_PID_W-1:0] m_issue_pid,
    output wire [ `DN_CSLOT_W-1:0] m_issue_cslot,
    output wire [ `DN_WSLOT_W-1:0] m_issue_wslot,
    output wire [            12:0] m_issue_source,
    output wire [            12:0] m_issue_length,
    output wire [            63:0] m_issue_value,
    output wire [            63:0] m_issue_pa,
    output wire [             7:0] m_issue_status
);

  // ==========================================================================
  // Sizes and field layout
  // ==========================================================================
  localparam CW = `DN_CSLOT_W;
  localparam WW = `DN_WSLOT_W;
  localparam POOL = 64;
  localparam PW = 6;
  localparam ASKS_OUT = 4;
  localparam ISSUE_DEPTH = 8;
  localparam RESERVE = 24;
  localparam SHARE = 16;

  // parked piece record, value in the low bits
  localparam R_LENGTH = 64;
  localparam R_SOURCE = R_LENGTH + 13;
  localparam R_WSLOT = R_SOURCE + 13;
  localparam R_CSLOT = R_WSLOT + WW;
  localparam R_PID = R_CSLOT + CW;
  localparam R_ATOMIC = R_PID + `DN_RX_PID_W;
  localparam R_END = R_ATOMIC + 1;
  localparam R_FAIL = R_END + 1;
  localparam R_KIND = R_FAIL + 1;
  localparam R_SEQ = R_KIND + 2;
  localparam RECORD_W = R_SEQ + SW;

  // lkey check fields, lkey answer, issued piece
  localparam ASK_W = `DN_KEY_W + 64 + 13 + `DN_PD_W;
  localparam ANSWER_W = 3 + 22 + 64;
  localparam ISSUE_W = RECORD_W + 8 + 64;

  localparam [1:0] KIND_PIECE = 2'd0;

  // ==========================================================================
  // Park list: one list per QP
  // ==========================================================================
  // Every piece waits in its QP's list from the walker to the writer. A
  // list's head goes once its lkey is answered, so a piece that waits for a
  // key or translation fill holds back only the pieces of its own QP. The
  // lists keep the order only, and each record is read by its entry.
  wire pool_init;
  wire pool_ready;
  wire [PW-1:0] push_entry;
  wire [POOL-1:0] heads;
  wire [PW:0] free_count;
  // a picked head is never missing, the bound checker asserts it
  /* verilator lint_off UNUSEDSIGNAL */
  wire pool_rsp_valid;
  wire pool_rsp_empty;
  wire pool_rsp_data;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [RECORD_W-1:0] pool_record;
  wire pick;
  wire [PW-1:0] pick_entry;
  reg pick_valid_reg;
  reg [PW-1:0] pick_entry_reg;
  reg [CW-1:0] pick_key_reg;

  wire push = s_piece_valid & pool_ready;
  wire needs_key = (s_piece_kind == KIND_PIECE) & ~s_piece_fail;
  wire [RECORD_W-1:0] piece_record = {
    s_piece_seq,
    s_piece_kind,
    s_piece_fail,
    s_piece_end,
    s_piece_atomic,
    s_piece_pid,
    s_piece_cslot,
    s_piece_wslot,
    s_piece_source,
    s_piece_length,
    s_piece_value
  };

  assign s_piece_ready = pool_ready;

  dn_park #(
      .KEYS   (`DN_CSLOTS),
      .ENTRIES(POOL),
      .WIDTH  (1)
  ) u_lists (
      .clk           (clk),
      .rst           (rst),
      .init_done     (pool_init),
      .s_valid       (s_piece_valid),
      .s_ready       (pool_ready),
      .s_key         (s_piece_cslot),
      .s_data        (1'b0),
      .s_entry       (push_entry),
      .head_valid    (pick_valid_reg),
      .head_key      (pick_key_reg),
      .head_rsp_valid(pool_rsp_valid),
      .head_rsp_empty(pool_rsp_empty),
      .head_rsp_data (pool_rsp_data),
      /* verilator lint_off PINCONNECTEMPTY */
      .head_rsp_entry(),
      /* verilator lint_on PINCONNECTEMPTY */
      .pop_valid     (pick_valid_reg),
      .pop_key       (pick_key_reg),
      .free_count    (free_count),
      .head_flags    (heads)
  );

  dn_ram_1r1w #(
      .DEPTH(POOL),
      .WIDTH(RECORD_W)
  ) u_records (
      .clk    (clk),
      .wr_en  (push),
      .wr_addr(push_entry),
      .wr_data(piece_record),
      .rd_en  (pick),
      .rd_addr(pick_entry),
      .rd_data(pool_record)
  );

  // entry state
  integer index;
  reg [POOL-1:0] answered_reg;
  reg [CW-1:0] entry_key_reg[0:POOL-1];

  wire [2:0] answer_status = s_lkey_rsp_data[`DN_KRSP_STATUS];
  // tags are pool entries
  /* verilator lint_off UNUSEDSIGNAL */
  wire [15:0] answer_tag = s_lkey_rsp_data[`DN_KRSP_TAG];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [PW-1:0] answer_entry = answer_tag[PW-1:0];
  wire answer_retry = s_lkey_rsp_valid & (answer_status == `DN_KS_RETRY);
  wire answer_done = s_lkey_rsp_valid & (answer_status != `DN_KS_RETRY);

  always @(posedge clk) begin
    if (rst) begin
      answered_reg <= {POOL{1'b0}};
    end else begin
      if (answer_done) begin
        answered_reg[answer_entry] <= 1'b1;
      end
      if (push) begin
        answered_reg[push_entry] <= ~needs_key;
      end
    end
  end

  always @(posedge clk) begin
    if (push) begin
      entry_key_reg[push_entry] <= s_piece_cslot;
    end
  end

  // ==========================================================================
  // Share of the pool held by one QP
  // ==========================================================================
  // The walker sends pieces in job order, so a piece that found no entry
  // would hold every QP behind it. While RESERVE or fewer entries are free,
  // the jobs of a QP that holds SHARE or more are therefore parked before
  // the walker, and a QP whose lkey stays cold cannot take the last entries
  // from the others.
  reg [POOL-1:0] used_reg;
  reg [PW:0] held;
  reg [POOL-1:0] held_match;
  reg [PW:0] pick_held;
  reg [POOL-1:0] pick_match;
  wire [POOL-1:0] push_mask = {{(POOL - 1) {1'b0}}, push} << push_entry;
  wire [POOL-1:0] pop_mask = {{(POOL - 1) {1'b0}}, pick_valid_reg} << pick_entry_reg;

  always @(posedge clk) begin
    if (rst) begin
      used_reg <= {POOL{1'b0}};
    end else begin
      used_reg <= (used_reg & ~pop_mask) | push_mask;
    end
  end

  always @* begin
    held = {(PW + 1) {1'b0}};
    for (index = 0; index < POOL; index = index + 1) begin
      held_match[index] = used_reg[index] & (entry_key_reg[index] == crowd_cslot);
      held = held + {{PW{1'b0}}, held_match[index]};
    end
  end

  always @* begin
    pick_held = {(PW + 1) {1'b0}};
    for (index = 0; index < POOL; index = index + 1) begin
      pick_match[index] = used_reg[index] & (entry_key_reg[index] == pick_cslot);
      pick_held = pick_held + {{PW{1'b0}}, pick_match[index]};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      crowded      <= 1'b0;
      pick_crowded <= 1'b0;
    end else begin
      crowded      <= (free_count <= RESERVE) & (held >= SHARE);
      pick_crowded <= (free_count <= RESERVE) & (pick_held >= SHARE);
    end
  end

  // ==========================================================================
  // lkey checks by pool entry
  // ==========================================================================
  // A piece that finds no check waiting asks the key cache as it enters the
  // pool, and a register holds that check until the key cache takes it.
  // Otherwise new checks go first and retried ones fill the gaps. An entry
  // is in at most one of the two queues, so neither fills.
  wire                direct_valid;
  reg                 held_valid_reg;
  reg  [PW+ASK_W-1:0] held_reg;
  wire                new_valid;
  wire [      PW-1:0] new_entry;
  wire                new_take;
  wire                retry_valid;
  wire [      PW-1:0] retry_entry;
  wire                retry_take;

  dn_fifo #(
      .WIDTH(PW),
      .DEPTH(POOL)
  ) u_new_checks (
      .clk    (clk),
      .rst    (rst),
      .s_valid(push & needs_key & ~direct_valid),
      /* verilator lint_off PINCONNECTEMPTY */
      .s_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      .s_data (push_entry),
      .m_valid(new_valid),
      .m_ready(new_take),
      .m_data (new_entry),
      /* verilator lint_off PINCONNECTEMPTY */
      .count  ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  dn_fifo #(
      .WIDTH(PW),
      .DEPTH(POOL)
  ) u_retry_checks (
      .clk    (clk),
      .rst    (rst),
      .s_valid(answer_retry),
      /* verilator lint_off PINCONNECTEMPTY */
      .s_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      .s_data (answer_entry),
      .m_valid(retry_valid),
      .m_ready(retry_take),
      .m_data (retry_entry),
      /* verilator lint_off PINCONNECTEMPTY */
      .count  ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // check fields, read back for the request and for each retry
  reg              ask_read_reg;
  reg  [   PW-1:0] ask_read_entry_reg;
  wire [      2:0] ask_count;
  wire [ASK_W-1:0] ask_fields;
  wire             ask_room = ({1'b0, ask_count} + {3'd0, ask_read_reg}) < ASKS_OUT;

  assign new_take   = new_valid & ask_room & ~rst;
  assign retry_take = retry_valid & ~new_valid & ask_room & ~rst;

  wire          ask_read = new_take | retry_take;
  wire [PW-1:0] ask_read_entry = new_valid ? new_entry : retry_entry;

  dn_ram_1r1w #(
      .DEPTH(POOL),
      .WIDTH(ASK_W)
  ) u_check_fields (
      .clk    (clk),
      .wr_en  (push & needs_key),
      .wr_addr(push_entry),
      .wr_data({s_piece_lkey, s_piece_va, s_piece_length, s_piece_pd}),
      .rd_en  (ask_read),
      .rd_addr(ask_read_entry),
      .rd_data(ask_fields)
  );

  always @(posedge clk) begin
    if (rst) begin
      ask_read_reg <= 1'b0;
    end else begin
      ask_read_reg <= ask_read;
    end
    ask_read_entry_reg <= ask_read_entry;
  end

  wire                ask_valid;
  wire [PW+ASK_W-1:0] ask_out;

  dn_fifo #(
      .WIDTH(PW + ASK_W),
      .DEPTH(ASKS_OUT)
  ) u_check_out (
      .clk    (clk),
      .rst    (rst),
      .s_valid(ask_read_reg),
      /* verilator lint_off PINCONNECTEMPTY */
      .s_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      .s_data ({ask_read_entry_reg, ask_fields}),
      .m_valid(ask_valid),
      .m_ready(m_lkey_ready & ~held_valid_reg),
      .m_data (ask_out),
      .count  (ask_count)
  );

  wire [PW+ASK_W-1:0] ask_direct = {
    push_entry, s_piece_lkey, s_piece_va, s_piece_length, s_piece_pd
  };

  assign direct_valid = push & needs_key & ~new_valid & ~retry_valid & ~ask_read_reg & ~ask_valid &
                        ~held_valid_reg;
  assign m_lkey_valid = (held_valid_reg | ask_valid | direct_valid) & ~rst;

  always @(posedge clk) begin
    if (rst) begin
      held_valid_reg <= 1'b0;
    end else if (m_lkey_ready) begin
      held_valid_reg <= 1'b0;
    end else if (direct_valid) begin
      held_valid_reg <= 1'b1;
    end
    if (direct_valid) begin
      held_reg <= ask_direct;
    end
  end

  wire [PW+ASK_W-1:0] ask = held_valid_reg ? held_reg : ask_valid ? ask_out : ask_direct;

  always @* begin
    m_lkey_data                  = {`DN_KREQ_W{1'b0}};
    m_lkey_data[`DN_KREQ_KEY]    = ask[ASK_W-1-:`DN_KEY_W];
    m_lkey_data[`DN_KREQ_VA]     = ask[`DN_PD_W+13+:64];
    m_lkey_data[`DN_KREQ_LEN]    = {19'd0, ask[`DN_PD_W+:13]};
    m_lkey_data[`DN_KREQ_ACCESS] = 4'd1 << `DN_ACC_LOCAL_WRITE;
    m_lkey_data[`DN_KREQ_PD]     = ask[`DN_PD_W-1:0];
    m_lkey_data[`DN_KREQ_TAG]    = {{(16 - PW) {1'b0}}, ask[ASK_W+:PW]};
    m_lkey_data[`DN_KREQ_REMOTE] = 1'b0;
  end

  // answers, read again when their piece leaves the pool
  wire [ANSWER_W-1:0] answer_in = {
    answer_status, s_lkey_rsp_data[`DN_KRSP_PAGE_LEFT], s_lkey_rsp_data[`DN_KRSP_PA]
  };
  wire [ANSWER_W-1:0] answer_q;

  dn_ram_1r1w #(
      .DEPTH(POOL),
      .WIDTH(ANSWER_W)
  ) u_answers (
      .clk    (clk),
      .wr_en  (answer_done),
      .wr_addr(answer_entry),
      .wr_data(answer_in),
      .rd_en  (pick),
      .rd_addr(pick_entry),
      .rd_data(answer_q)
  );

  // A head can be picked in the cycle its answer arrives. The RAM read in
  // that cycle misses the answer, so the answer is kept for one cycle and
  // used in place of the read.
  reg                answer_done_reg;
  reg [      PW-1:0] answer_entry_reg;
  reg [ANSWER_W-1:0] answer_reg;

  always @(posedge clk) begin
    if (rst) begin
      answer_done_reg <= 1'b0;
    end else begin
      answer_done_reg <= answer_done;
    end
    answer_entry_reg <= answer_entry;
    answer_reg       <= answer_in;
  end

  // ==========================================================================
  // Pick of list heads that are answered
  // ==========================================================================
  // A pick reads the piece's record and answer at once and pops its list in
  // the next cycle, when the piece is offered for issue. Picks stop while the
  // issue queue could not take every pick in flight.
  wire [3:0] issue_count;
  wire pick_room = ({1'b0, issue_count} + {4'd0, pick_valid_reg}) < ISSUE_DEPTH;
  wire [      POOL-1:0] pick_busy = pick_valid_reg ? ({{(POOL - 1) {1'b0}}, 1'b1} << pick_entry_reg) :
                                                     {POOL{1'b0}};
  wire [POOL-1:0] answer_mask = answer_done ? ({{(POOL - 1) {1'b0}}, 1'b1} << answer_entry) :
                                              {POOL{1'b0}};
  wire [POOL-1:0] ready = heads & (answered_reg | answer_mask) & ~pick_busy;

  dn_rr_arb #(
      .N(POOL)
  ) u_pick (
      .clk        (clk),
      .rst        (rst),
      .request    (ready & {POOL{pick_room & pool_init}}),
      .advance    (1'b1),
      /* verilator lint_off PINCONNECTEMPTY */
      .grant      (),
      /* verilator lint_on PINCONNECTEMPTY */
      .grant_index(pick_entry),
      .grant_valid(pick)
  );

  always @(posedge clk) begin
    if (rst) begin
      pick_valid_reg <= 1'b0;
    end else begin
      pick_valid_reg <= pick;
    end
    pick_entry_reg <= pick_entry;
    pick_key_reg   <= entry_key_reg[pick_entry];
  end

  wire [ANSWER_W-1:0] got_answer = (answer_done_reg && answer_entry_reg == pick_entry_reg) ?
                                   answer_reg : answer_q;
  wire [2:0] got_status = got_answer[ANSWER_W-1-:3];
  wire [21:0] got_left = got_answer[64+:22];
  wire [63:0] got_pa = got_answer[63:0];
  wire [12:0] got_length = pool_record[R_LENGTH+:13];
  wire got_short = (got_left < {9'd0, got_length});
  reg [7:0] got_outcome;

  always @* begin
    if (pool_record[R_FAIL]) begin
      got_outcome = `DN_CQS_LOC_LEN_ERR;
    end else if (pool_record[R_KIND+:2] != KIND_PIECE) begin
      got_outcome = `DN_CQS_SUCCESS;
    end else if (got_status == `DN_KS_HOST_ERR) begin
      got_outcome = `DN_CQS_FATAL_ERR;
    end else if (got_status != `DN_KS_OK || got_short) begin
      got_outcome = `DN_CQS_LOC_PROT_ERR;
    end else begin
      got_outcome = `DN_CQS_SUCCESS;
    end
  end

  // ==========================================================================
  // Issue queue
  // ==========================================================================
  // A picked piece that finds the queue empty is offered at once, and waits
  // in the queue only while the writer does not take it.
  wire               queued_valid;
  wire [ISSUE_W-1:0] queued_entry;
  wire [ISSUE_W-1:0] picked_entry = {got_outcome, got_pa, pool_record};
  wire               picked_alone = pick_valid_reg & (issue_count == 4'd0);
  wire [ISSUE_W-1:0] issue_entry = queued_valid ? queued_entry : picked_entry;

  assign m_issue_valid = queued_valid | picked_alone;

  dn_fifo #(
      .WIDTH(ISSUE_W),
      .DEPTH(ISSUE_DEPTH)
  ) u_issue_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(pick_valid_reg & ~(picked_alone & m_issue_ready)),
      /* verilator lint_off PINCONNECTEMPTY */
      .s_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      .s_data (picked_entry),
      .m_valid(queued_valid),
      .m_ready(m_issue_ready & queued_valid),
      .m_data (queued_entry),
      .count  (issue_count)
  );

  // the fail bit is folded into the outcome
  assign m_issue_value  = issue_entry[63:0];
  assign m_issue_length = issue_entry[R_LENGTH+:13];
  assign m_issue_source = issue_entry[R_SOURCE+:13];
  assign m_issue_wslot  = issue_entry[R_WSLOT+:WW];
  assign m_issue_cslot  = issue_entry[R_CSLOT+:CW];
  assign m_issue_pid    = issue_entry[R_PID+:`DN_RX_PID_W];
  assign m_issue_atomic = issue_entry[R_ATOMIC];
  assign m_issue_end    = issue_entry[R_END];
  assign m_issue_kind   = issue_entry[R_KIND+:2];
  assign m_issue_seq    = issue_entry[R_SEQ+:SW];
  assign m_issue_pa     = issue_entry[RECORD_W+:64];
  assign m_issue_status = issue_entry[RECORD_W+64+:8];

endmodule
