// ----------------------------------------------------------------------------
// dn_resp_ahead.v
// Receive WQE read ahead of its message
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_resp_ahead #(
    parameter SRQ_EN = 1
) (
    input wire clk,
    input wire rst,

    // WQE posted behind one just taken
    input wire                    s_hint_valid,
    input wire [`DN_RAHEAD_W-1:0] s_hint_data,

    // connection segment, fixed latency 2
    output wire                      m_conn_valid,
    input  wire                      m_conn_ready,
    output wire [ `DN_SLOTREQ_W-1:0] m_conn_data,
    input  wire                      s_conn_valid,
    // only the receive queue and SRQ fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`DN_QPC_CONN_W-1:0] s_conn_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // SRQ table entry of the connection answered a cycle before
    input wire [`DN_HADDR_W-1:6] srq_base,
    input wire [            3:0] srq_log,

    // one-beat host reads, answered by tag
    output wire                   m_read_valid,
    input  wire                   m_read_ready,
    output wire [`DN_HADDR_W-1:7] m_read_line,
    output wire [            1:0] m_read_tag,
    input  wire                   s_read_valid,
    input  wire [            1:0] s_read_tag,
    input  wire                   s_read_error,

    // WQE read, to the table of messages in progress
    output wire                      fill_valid,
    output wire [`DN_RWQE_KEY_W-1:0] fill_key,
    output wire                      fill_high,

    // any QP error makes the reads in flight stale
    input wire s_qperr_valid
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam HINT_DEPTH = 4;
  localparam TAGS = 4;
  localparam RQ_ADDR_HIGH = 127;
  localparam RQ_ADDR_LOW = 70;

  // ==========================================================================
  // Hints waiting for a read tag
  // ==========================================================================
  // A hint only saves a host round trip, so one that finds the queue full is
  // dropped and the message's first packet reads its WQE itself.
  wire                    hint_valid;
  wire [`DN_RAHEAD_W-1:0] hint;
  wire                    hint_take;
  wire                    hint_room;

  dn_fifo #(
      .WIDTH(`DN_RAHEAD_W),
      .DEPTH(HINT_DEPTH)
  ) u_hint_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_hint_valid & hint_room),
      .s_ready(hint_room),
      .s_data (s_hint_data),
      .m_valid(hint_valid),
      .m_ready(hint_take),
      .m_data (hint),
      // slang lint_off empty-output-connection
      /* verilator lint_off PINCONNECTEMPTY */
      .count  ()
      /* verilator lint_on PINCONNECTEMPTY */
      // slang lint_on empty-output-connection
  );

  // ==========================================================================
  // Read tags
  // ==========================================================================
  reg     [          TAGS-1:0] tag_busy_reg;
  reg     [          TAGS-1:0] tag_stale_reg;
  reg     [`DN_RWQE_KEY_W-1:0] tag_key_reg   [0:TAGS-1];
  reg     [          TAGS-1:0] tag_high_reg;
  reg     [               1:0] free_tag;
  reg                          free_found;
  integer                      tag;

  always @* begin
    free_tag   = 2'd0;
    free_found = 1'b0;
    for (tag = TAGS - 1; tag >= 0; tag = tag - 1) begin
      if (!tag_busy_reg[tag]) begin
        free_tag   = tag[1:0];
        free_found = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Connection read, queue base and WQE address
  // ==========================================================================
  // One hint at a time goes from its connection read to its host reads, one
  // read every two cycles for each WQE it names.
  reg busy_reg;
  reg address_step_reg;
  reg read_step_reg;
  // the slot is used only for the connection read
  /* verilator lint_off UNUSEDSIGNAL */
  reg [`DN_RAHEAD_W-1:0] hint_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [`DN_HADDR_W-1:6] rq_base_reg;
  reg [3:0] rq_log_reg;
  reg [`DN_SRQN_W-1:0] conn_srqn_reg;
  reg [`DN_HADDR_W-1:6] address_reg;
  reg [1:0] read_tag_reg;
  reg [`DN_IDX_W-1:0] index_reg;
  reg [1:0] left_reg;

  wire hint_srq = (SRQ_EN != 0) & hint_reg[`DN_RAHEAD_SRQ];
  wire [`DN_QPN_W-1:0] hint_queue = hint_reg[`DN_RAHEAD_QN];
  wire [`DN_IDX_W-1:0] hint_index = index_reg;
  // the SRQ entry is registered before the sum
  reg [`DN_HADDR_W-1:6] queue_base;
  reg [3:0] queue_log;
  reg sum_step_reg;
  wire [`DN_IDX_W-1:0] index_mask = ~({`DN_IDX_W{1'b1}} << queue_log);
  wire [`DN_HADDR_W-1:6]  wqe_address = queue_base +
                                        {{(`DN_HADDR_W - `DN_IDX_W - 6) {1'b0}},
                                         hint_index & index_mask};
  // a slot reused by another QP names another SRQ, and its WQE is not read
  wire queue_match = ~hint_srq | (conn_srqn_reg == hint_queue[`DN_SRQN_W-1:0]);

  // Consecutive hints of one queue overlap, so the WQEs that the last hint
  // already read are left out, and a hint with none left is taken without a
  // connection read.
  reg                  last_srq_reg;
  reg  [`DN_QPN_W-1:0] last_queue_reg;
  reg  [`DN_IDX_W-1:0] last_end_reg;
  reg                  last_valid_reg;

  wire [`DN_IDX_W-1:0] hint_first = hint[`DN_RAHEAD_INDEX];
  wire [1:0] hint_count = hint[`DN_RAHEAD_COUNT];
  wire [`DN_IDX_W-1:0] overlap = last_end_reg - hint_first;
  wire same_queue = last_valid_reg & (last_srq_reg == hint[`DN_RAHEAD_SRQ]) &
                    (last_queue_reg == hint[`DN_RAHEAD_QN]);
  wire overlaps = same_queue & ~overlap[`DN_IDX_W-1] & (overlap != {`DN_IDX_W{1'b0}}) &
                  (overlap < 16'd4);
  wire none_left = overlaps & (overlap[2:0] >= {1'b0, hint_count});
  wire [1:0] left_count = overlaps ? hint_count - overlap[1:0] : hint_count;
  wire [`DN_IDX_W-1:0] start_index = overlaps ? last_end_reg : hint_first;

  assign m_conn_valid = hint_valid & ~busy_reg & ~none_left;
  assign m_conn_data  = hint[`DN_RAHEAD_CSLOT];
  wire hint_skip = hint_valid & ~busy_reg & none_left;
  assign hint_take = (m_conn_valid & m_conn_ready) | hint_skip;
  wire hint_start = m_conn_valid & m_conn_ready;

  always @(posedge clk) begin
    if (rst) begin
      last_valid_reg <= 1'b0;
    end else if (s_qperr_valid) begin
      last_valid_reg <= 1'b0;
    end else if (hint_start) begin
      last_valid_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (hint_start) begin
      last_srq_reg   <= hint[`DN_RAHEAD_SRQ];
      last_queue_reg <= hint[`DN_RAHEAD_QN];
      last_end_reg   <= start_index + {{(`DN_IDX_W - 2) {1'b0}}, left_count};
    end
  end

  assign m_read_valid = read_step_reg;
  assign m_read_line  = address_reg[`DN_HADDR_W-1:7];
  assign m_read_tag   = read_tag_reg;

  wire read_fire = m_read_valid & m_read_ready;
  wire read_more = read_fire & (left_reg > 2'd1);
  wire tag_take = sum_step_reg & free_found;

  always @(posedge clk) begin
    if (rst) begin
      busy_reg         <= 1'b0;
      address_step_reg <= 1'b0;
      sum_step_reg     <= 1'b0;
      read_step_reg    <= 1'b0;
    end else begin
      address_step_reg <= s_conn_valid & busy_reg;
      if (address_step_reg && queue_match) begin
        sum_step_reg <= 1'b1;
      end
      if (hint_start) begin
        busy_reg <= 1'b1;
      end
      if (address_step_reg && !queue_match) begin
        busy_reg <= 1'b0;
      end

      // the address is summed again for each further WQE of the hint
      if (tag_take) begin
        sum_step_reg  <= 1'b0;
        read_step_reg <= 1'b1;
      end
      if (read_fire) begin
        read_step_reg <= 1'b0;
        sum_step_reg  <= read_more;
        busy_reg      <= read_more;
      end
    end
  end

  always @(posedge clk) begin
    if (hint_start) begin
      hint_reg  <= hint;
      index_reg <= start_index;
      left_reg  <= left_count;
    end
    if (read_fire) begin
      index_reg <= index_reg + 1'b1;
      left_reg  <= left_reg - 1'b1;
    end
    if (tag_take) begin
      read_tag_reg <= free_tag;
    end
    if (s_conn_valid) begin
      rq_base_reg   <= s_conn_data[RQ_ADDR_HIGH:RQ_ADDR_LOW];
      rq_log_reg    <= s_conn_data[`DN_QPC_RQ_LOG];
      conn_srqn_reg <= s_conn_data[`DN_QPC_SRQN];
    end
    if (address_step_reg) begin
      queue_base <= hint_srq ? srq_base : rq_base_reg;
      queue_log  <= hint_srq ? srq_log : rq_log_reg;
    end
    if (tag_take) begin
      address_reg <= wqe_address;
    end
  end

  // ==========================================================================
  // Reads in flight and their fills
  // ==========================================================================
  wire [`DN_RWQE_INDEX_W-1:0] entry = hint_srq ? hint_index[`DN_RWQE_INDEX_W-1:0] :
                                                 {hint_queue[`DN_RWQE_INDEX_W-3:0], hint_index[1:0]};
  wire [`DN_RWQE_KEY_W-1:0] read_key = {hint_srq, hint_queue, address_reg, hint_index, entry};

  always @(posedge clk) begin
    if (rst) begin
      tag_busy_reg  <= {TAGS{1'b0}};
      tag_stale_reg <= {TAGS{1'b0}};
    end else begin
      for (tag = 0; tag < TAGS; tag = tag + 1) begin
        if (s_read_valid && s_read_tag == tag[1:0]) begin
          tag_busy_reg[tag] <= 1'b0;
        end
        if (s_qperr_valid) begin
          tag_stale_reg[tag] <= 1'b1;
        end
        if (read_fire && read_tag_reg == tag[1:0]) begin
          tag_busy_reg[tag]  <= 1'b1;
          tag_stale_reg[tag] <= s_qperr_valid;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (tag = 0; tag < TAGS; tag = tag + 1) begin
      if (read_fire && read_tag_reg == tag[1:0]) begin
        tag_key_reg[tag]  <= read_key;
        tag_high_reg[tag] <= address_reg[6];
      end
    end
  end

  assign fill_valid = s_read_valid & ~s_read_error & ~tag_stale_reg[s_read_tag];
  assign fill_key   = tag_key_reg[s_read_tag];
  assign fill_high  = tag_high_reg[s_read_tag];

endmodule
