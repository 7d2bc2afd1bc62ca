// ----------------------------------------------------------------------------
// dn_sched_send.v
// Staged packet table, class arbitration and descriptors
// ----------------------------------------------------------------------------
`include "dn_defs.vh"
`include "dn_sched_defs.vh"

module dn_sched_send #(
    parameter PT_ENTRIES = 1 << `DN_PT_ENTRY_W,
    parameter PT_RESERVE = 4
) (
    input wire                 clk,
    input wire                 rst,
    // Only the weights and the response share are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`DN_CFG_W-1:0] cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // new staged packets
    output wire [            8:0] pt_avail,
    output reg  [`DN_PT_ENTRY_W-1:0] pt_free_entry,
    input  wire                   create_valid,
    input  wire [`DN_PT_ENTRY_W-1:0] create_entry,
    input  wire [`DN_CSLOT_W-1:0] create_cslot,
    input  wire [`DN_WSLOT_W-1:0] create_wslot,
    input  wire [`DN_CLASS_W-1:0] create_class,
    input  wire [  `DN_PSN_W-1:0] create_psn,
    input  wire [           13:0] create_bytes,
    input  wire [            5:0] create_reads,
    input  wire [  `DN_PKT_W-1:0] create_desc,
    input  wire                   create_job_last,
    input  wire [`DN_RRE_IDX_W-1:0] create_rre,
    input  wire                   create_held,
    input  wire                   create_discard,

    // entries held by request staging ahead of their packets
    input wire       hold_valid,
    input wire [2:0] hold_class,
    input wire       unhold_valid,
    input wire [2:0] unhold_class,
    input wire       drop_valid,
    input wire [2:0] drop_class,
    input wire       return_valid,
    input wire [2:0] return_class,

    // payload reads landed
    input wire                     s_prddone_valid,
    // The owner QP in the user field is not read.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`DN_PRDDONE_W-1:0] s_prddone_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // discards and pauses
    input wire                   disc_valid,
    input wire [`DN_CSLOT_W-1:0] disc_cslot,
    input wire                   disc_kind,
    input wire [  `DN_PSN_W-1:0] disc_psn,
    input wire                   pause_valid,
    input wire [`DN_CSLOT_W-1:0] pause_cslot,
    input wire                   pause_set,

    // descriptors to the builder
    output wire                 m_pkt_valid,
    input  wire                 m_pkt_ready,
    output wire [`DN_PKT_W-1:0] m_pkt_data,

    // cells of discarded packets
    output wire                  m_dfree_valid,
    input  wire                  m_dfree_ready,
    output wire [`DN_CELL_W-1:0] m_dfree_data,

    // response jobs whose last packet went to the builder
    output wire                    m_rjdone_valid,
    output wire [`DN_RJDONE_W-1:0] m_rjdone_data,

    // WQE slot uses ended
    output reg                   use_dec_valid,
    output reg [`DN_WSLOT_W-1:0] use_dec_wslot,

    // request packets that left the table
    output reg        sent_valid,
    output reg [ 2:0] sent_class,
    output reg [13:0] sent_bytes,

    // WQE of a request packet whose payload read failed
    output reg                   rdfail_valid,
    output reg [`DN_WSLOT_W-1:0] rdfail_wslot
);

  localparam N = PT_ENTRIES;
  localparam NCLASS = `DN_NUM_CLASS + 1;
  localparam SHARED = N - NCLASS * PT_RESERVE;
  localparam CREDIT_W = 20;
  localparam CNT_W = `DN_PT_ENTRY_W + 1;
  localparam PICK_PAD = 16;
  localparam GROUP_W = 4;
  localparam GROUP_SIZE = 1 << GROUP_W;
  localparam GROUPS = N / GROUP_SIZE;

  genvar g;

  // ==========================================================================
  // Entries
  // ==========================================================================
  reg     [          N-1:0] valid_reg;
  reg     [          N-1:0] has_prev_reg;
  reg     [          N-1:0] next_valid_reg;
  reg     [          N-1:0] discard_reg;
  reg     [          N-1:0] paused_reg;
  reg     [          N-1:0] job_last_reg;
  reg     [          N-1:0] resp_reg;
  reg     [          N-1:0] nak_reg;
  reg     [          N-1:0] empty_reg;
  reg     [          N-1:0] closed_reg;
  reg     [`DN_RRE_IDX_W-1:0] rre_reg    [     0:N-1];
  reg     [`DN_CSLOT_W-1:0] cslot_reg      [     0:N-1];
  reg     [`DN_WSLOT_W-1:0] wslot_reg      [     0:N-1];
  reg     [`DN_CLASS_W-1:0] class_reg      [     0:N-1];
  // Every entry's PSN is compared at once, so the PSNs are one register
  // vector and not a memory.
  reg     [N*`DN_PSN_W-1:0] psn_reg;
  reg     [           13:0] bytes_reg      [     0:N-1];
  reg     [            5:0] reads_reg      [     0:N-1];
  reg     [`DN_PT_ENTRY_W-1:0] next_reg       [     0:N-1];
  reg     [      CNT_W-1:0] count_reg      [0:NCLASS-1];
  reg     [      CNT_W-1:0] shared_used;

  integer                   i;
  integer                   j;
  integer                   k;

  // entries above the class reserves
  always @(*) begin
    shared_used = {CNT_W{1'b0}};
    for (k = 0; k < NCLASS; k = k + 1) begin
      if (count_reg[k] > PT_RESERVE[CNT_W-1:0]) begin
        shared_used = shared_used + count_reg[k] - PT_RESERVE[CNT_W-1:0];
      end
    end
  end

  // ==========================================================================
  // Lowest entry of a set
  // ==========================================================================
  // Searched in groups of 16 and then over the groups, so no search runs
  // along all 256 entries in one chain.
  function [`DN_PT_ENTRY_W-1:0] lowest_entry;
    input [N-1:0] bits;
    reg [GROUPS-1:0] group_hit;
    reg [GROUPS*GROUP_W-1:0] group_first;
    integer group;
    integer entry;
    begin
      for (group = 0; group < GROUPS; group = group + 1) begin
        group_hit[group] = |bits[group*GROUP_SIZE+:GROUP_SIZE];
        group_first[group*GROUP_W+:GROUP_W] = {GROUP_W{1'b0}};
        for (entry = GROUP_SIZE - 1; entry >= 0; entry = entry - 1) begin
          if (bits[group*GROUP_SIZE+entry]) begin
            group_first[group*GROUP_W+:GROUP_W] = entry[GROUP_W-1:0];
          end
        end
      end
      lowest_entry = {`DN_PT_ENTRY_W{1'b0}};
      for (group = GROUPS - 1; group >= 0; group = group - 1) begin
        if (group_hit[group]) begin
          lowest_entry = {group[`DN_PT_ENTRY_W-GROUP_W-1:0], group_first[group*GROUP_W+:GROUP_W]};
        end
      end
    end
  endfunction

  // ==========================================================================
  // Free entry and class reserves
  // ==========================================================================
  // Two staging engines each check for room before they create, so a shared
  // entry is given only while two are left.
  always @(*) begin
    pt_free_entry = lowest_entry(~valid_reg);
  end

  generate
    for (g = 0; g < NCLASS; g = g + 1) begin : g_avail
      assign pt_avail[g] = !(&valid_reg) &&
                           ((count_reg[g] < PT_RESERVE[CNT_W-1:0]) || (shared_used + {{(CNT_W - 2) {1'b0}}, 2'd2} <= SHARED[CNT_W-1:0]));
    end
  endgenerate

  // ==========================================================================
  // Readiness
  // ==========================================================================
  reg [N-1:0] ready;
  reg [N-1:0] tail_hit;
  reg [N-1:0] seen_reg;
  reg [N-1:0] phase_reg;
  reg [NCLASS-1:0] round_reg;
  // Rounds are padded to every value of a class number.
  wire [PICK_PAD-1:0] round_pad = {{(PICK_PAD - NCLASS) {1'b0}}, round_reg};

  always @(*) begin
    for (i = 0; i < N; i = i + 1) begin
      ready[i]    = valid_reg[i] && !has_prev_reg[i] && (reads_reg[i] == 6'd0) &&
                    !paused_reg[i] && !discard_reg[i] && (!nak_reg[i] || closed_reg[i]);
      tail_hit[i] = valid_reg[i] && !next_valid_reg[i] && (cslot_reg[i] == create_cslot) &&
                    (resp_reg[i] == (create_class == `DN_CLASS_RESP));
    end
  end

  // ==========================================================================
  // Group winners
  // ==========================================================================
  // The round robin of each class takes two cycles. Each group of 16 entries
  // registers its lowest entry in the pool, and the group that holds the
  // class's turn also its lowest entry at or after the turn. A pick always
  // follows a cycle without one, so the winners it reads include the last
  // pick. An entry joins in the cycle after it becomes ready, as it did
  // through seen_reg, and with the phase that seen_reg then gives it.
  reg [`DN_PT_ENTRY_W-1:0] rr_reg[0:NCLASS-1];
  reg [N-1:0] class_hit;
  reg [N-1:0] round_hit;
  reg [N-1:0] pool;
  reg [GROUP_SIZE-1:0] turn_bits;
  reg [NCLASS-1:0] class_any_next;
  reg [NCLASS-1:0] round_any_next;
  reg [NCLASS*GROUPS-1:0] group_any_next;
  reg [GROUP_W-1:0] group_low_next[0:NCLASS*GROUPS-1];
  reg [NCLASS-1:0] turn_any_next;
  reg [GROUP_W-1:0] turn_low_next[0:NCLASS-1];

  always @(*) begin
    for (k = 0; k < NCLASS; k = k + 1) begin
      for (i = 0; i < N; i = i + 1) begin
        class_hit[i] = ready[i] && (class_reg[i] == k[`DN_CLASS_W-1:0]);
        round_hit[i] = class_hit[i] && seen_reg[i] && (phase_reg[i] == round_reg[k]);
      end
      class_any_next[k] = |class_hit;
      round_any_next[k] = |round_hit;
      pool = round_any_next[k] ? round_hit : class_hit;

      for (j = 0; j < GROUPS; j = j + 1) begin
        group_any_next[k*GROUPS+j] = |pool[j*GROUP_SIZE+:GROUP_SIZE];
        group_low_next[k*GROUPS+j] = {GROUP_W{1'b0}};
        for (i = GROUP_SIZE - 1; i >= 0; i = i - 1) begin
          if (pool[j*GROUP_SIZE+i]) begin
            group_low_next[k*GROUPS+j] = i[GROUP_W-1:0];
          end
        end
      end

      turn_bits = pool[rr_reg[k][`DN_PT_ENTRY_W-1:GROUP_W]*GROUP_SIZE+:GROUP_SIZE];
      turn_any_next[k] = 1'b0;
      turn_low_next[k] = {GROUP_W{1'b0}};
      for (i = GROUP_SIZE - 1; i >= 0; i = i - 1) begin
        if (turn_bits[i] && (i >= rr_reg[k][GROUP_W-1:0])) begin
          turn_any_next[k] = 1'b1;
          turn_low_next[k] = i[GROUP_W-1:0];
        end
      end
    end
  end

  reg [NCLASS-1:0] class_any_reg;
  reg [NCLASS-1:0] round_any_reg;
  reg [NCLASS*GROUPS-1:0] group_any_reg;
  reg [GROUP_W-1:0] group_low_reg[0:NCLASS*GROUPS-1];
  reg [NCLASS-1:0] turn_any_reg;
  reg [GROUP_W-1:0] turn_low_reg[0:NCLASS-1];

  always @(posedge clk) begin
    if (rst) begin
      class_any_reg <= {NCLASS{1'b0}};
      round_any_reg <= {NCLASS{1'b0}};
      group_any_reg <= {(NCLASS * GROUPS) {1'b0}};
      turn_any_reg  <= {NCLASS{1'b0}};
    end else begin
      class_any_reg <= class_any_next;
      round_any_reg <= round_any_next;
      group_any_reg <= group_any_next;
      turn_any_reg  <= turn_any_next;
    end
    for (k = 0; k < NCLASS * GROUPS; k = k + 1) begin
      group_low_reg[k] <= group_low_next[k];
    end
    for (k = 0; k < NCLASS; k = k + 1) begin
      turn_low_reg[k] <= turn_low_next[k];
    end
  end

  // ==========================================================================
  // Round robin within each class
  // ==========================================================================
  // The first entry at or after the turn, else the lowest entry. Each
  // group's winner is checked against its entry's readiness beside the
  // choice.
  reg [`DN_PT_ENTRY_W-1:0] rr_pick[0:PICK_PAD-1];
  reg [PICK_PAD-1:0] rr_ready;
  reg [`DN_PT_ENTRY_W-1:0] after_pick;
  reg [`DN_PT_ENTRY_W-1:0] wrap_pick;
  reg after_any;
  reg after_ready;
  reg wrap_ready;
  reg [`DN_PT_ENTRY_W-1:0] candidate;

  always @(*) begin
    for (k = 0; k < PICK_PAD; k = k + 1) begin
      rr_pick[k]  = {`DN_PT_ENTRY_W{1'b0}};
      rr_ready[k] = 1'b0;
    end
    for (k = 0; k < NCLASS; k = k + 1) begin
      after_any   = 1'b0;
      after_pick  = {`DN_PT_ENTRY_W{1'b0}};
      after_ready = 1'b0;
      wrap_pick   = {`DN_PT_ENTRY_W{1'b0}};
      wrap_ready  = 1'b0;
      for (j = GROUPS - 1; j >= 0; j = j - 1) begin
        candidate = {j[`DN_PT_ENTRY_W-GROUP_W-1:0], group_low_reg[k*GROUPS+j]};
        if (group_any_reg[k*GROUPS+j]) begin
          wrap_pick  = candidate;
          wrap_ready = ready[candidate];
        end
        if (group_any_reg[k*GROUPS+j] && (j > rr_reg[k][`DN_PT_ENTRY_W-1:GROUP_W])) begin
          after_any   = 1'b1;
          after_pick  = candidate;
          after_ready = ready[candidate];
        end
      end
      candidate = {rr_reg[k][`DN_PT_ENTRY_W-1:GROUP_W], turn_low_reg[k]};
      if (turn_any_reg[k]) begin
        rr_pick[k]  = candidate;
        rr_ready[k] = ready[candidate];
      end else if (after_any) begin
        rr_pick[k]  = after_pick;
        rr_ready[k] = after_ready;
      end else begin
        rr_pick[k]  = wrap_pick;
        rr_ready[k] = wrap_ready;
      end
    end
  end

  // ==========================================================================
  // Class arbitration
  // ==========================================================================
  // Request classes share by byte credits refilled by weight. The response
  // class earns the configured share of every byte sent and goes first while
  // its credit lasts, or whenever no request class is ready.
  reg signed [CREDIT_W-1:0] credit_reg[0:7];
  reg signed [CREDIT_W-1:0] resp_credit_reg;
  reg [2:0] class_rr_reg;
  reg [7:0] class_ok;
  reg req_pick_valid;
  reg [2:0] req_pick;
  wire resp_first = class_any_reg[8] && ((resp_credit_reg >= 0) || (class_any_reg[7:0] == 8'd0));
  wire [15:0] weight[0:7];

  generate
    for (g = 0; g < 8; g = g + 1) begin : g_weight
      assign weight[g] = (cfg[624+g*16+:16] == 16'd0) ? 16'd1 : cfg[624+g*16+:16];
    end
  endgenerate

  always @(*) begin
    for (k = 0; k < 8; k = k + 1) begin
      class_ok[k] = class_any_reg[k] && (credit_reg[k] > 0);
    end
    req_pick_valid = 1'b0;
    req_pick       = 3'd0;
    for (k = 7; k >= 0; k = k - 1) begin
      if (class_ok[(class_rr_reg+k[2:0])&3'd7]) begin
        req_pick_valid = 1'b1;
        req_pick       = class_rr_reg + k[2:0];
      end
    end
  end

  // ==========================================================================
  // Pick, one packet every two cycles
  // ==========================================================================
  // An entry that stopped being ready since its group registered it, by a
  // discard or a pause, is not taken, and the winners are formed again.
  reg out_valid_reg;
  reg [`DN_PKT_W-1:0] out_data_reg;
  reg inflight_reg;
  reg [`DN_PT_ENTRY_W-1:0] inflight_entry_reg;
  reg [3:0] inflight_class_reg;
  reg out_job_last_reg;
  reg [`DN_RRE_IDX_W-1:0] out_rre_reg;
  wire out_free = !out_valid_reg || m_pkt_ready;
  wire pick_slot = !inflight_reg && out_free;
  wire disc_finish;
  wire pick_try = pick_slot && !disc_finish && (resp_first || req_pick_valid);
  wire [3:0] pick_class = resp_first ? 4'd8 : {1'b0, req_pick};
  wire [`DN_PT_ENTRY_W-1:0] pick_entry = rr_pick[pick_class];
  wire pick = pick_try && rr_ready[pick_class];
  wire [PICK_PAD-1:0] round_any_pad = {{(PICK_PAD - NCLASS) {1'b0}}, round_any_reg};
  wire round_flip = pick && !round_any_pad[pick_class];
  wire replenish = pick_slot && !resp_first && !req_pick_valid && (class_any_reg[7:0] != 8'd0);

  // Each class serves in rounds. An entry that becomes ready joins the next
  // round, so every QP with a ready packet is served once before any QP is
  // served twice, whatever the entry numbers. A pick from an empty round
  // starts the next one.
  always @(posedge clk) begin
    if (rst) begin
      seen_reg  <= {N{1'b0}};
      round_reg <= {NCLASS{1'b0}};
    end else begin
      seen_reg <= ready;
      for (i = 0; i < N; i = i + 1) begin
        if (ready[i] && !seen_reg[i]) begin
          phase_reg[i] <= !round_pad[class_reg[i]];
        end
      end
      for (k = 0; k < NCLASS; k = k + 1) begin
        if (round_flip && (pick_class == k[3:0])) begin
          round_reg[k] <= !round_reg[k];
        end
      end
    end
  end

  // ==========================================================================
  // Discards
  // ==========================================================================
  reg [N-1:0] disc_ready;
  reg disc_pick_valid;
  reg [`DN_PT_ENTRY_W-1:0] disc_pick;
  reg disc_busy_reg;
  reg disc_read_reg;
  reg [`DN_PT_ENTRY_W-1:0] disc_entry_reg;
  reg [4:0] disc_left_reg;
  reg [4:0] disc_index_reg;
  reg [`DN_QPN_W-1:0] disc_qpn_reg;
  reg [`DN_PKT_MAX_CELLS*`DN_CELL_W-1:0] disc_cells_reg;
  wire [`DN_CELL_W-1:0] disc_cell[0:31];
  wire disc_start = !pick_try && !disc_busy_reg && disc_pick_valid;
  wire [`DN_PKT_W-1:0] desc_rd_data;

  always @(*) begin
    for (i = 0; i < N; i = i + 1) begin
      disc_ready[i] = valid_reg[i] && discard_reg[i] && !has_prev_reg[i] && (reads_reg[i] == 6'd0);
    end
    disc_pick_valid = |disc_ready;
    disc_pick       = lowest_entry(disc_ready);
  end

  assign disc_finish = disc_busy_reg && !disc_read_reg &&
                       ((disc_left_reg == 5'd0) || ((disc_left_reg == 5'd1) && m_dfree_ready));

  always @(posedge clk) begin
    if (rst) begin
      disc_busy_reg  <= 1'b0;
      disc_read_reg  <= 1'b0;
      disc_left_reg  <= 5'd0;
      disc_entry_reg <= {`DN_PT_ENTRY_W{1'b0}};
    end else begin
      disc_read_reg <= disc_start;
      if (disc_start) begin
        disc_busy_reg  <= 1'b1;
        disc_entry_reg <= disc_pick;
      end
      if (disc_read_reg) begin
        disc_cells_reg <= desc_rd_data[`DN_PKT_CELLS];
        disc_left_reg  <= empty_reg[disc_entry_reg] ? 5'd0 : desc_rd_data[`DN_PKT_NUM_CELLS];
        disc_index_reg <= 5'd0;
        disc_qpn_reg   <= desc_rd_data[`DN_PKT_QPN];
      end else if (disc_busy_reg && (disc_left_reg != 5'd0) && m_dfree_ready) begin
        disc_left_reg  <= disc_left_reg - 1'b1;
        disc_index_reg <= disc_index_reg + 1'b1;
      end
      if (disc_finish) begin
        disc_busy_reg <= 1'b0;
      end
    end
  end

  assign m_dfree_valid = disc_busy_reg && !disc_read_reg && (disc_left_reg != 5'd0);
  assign m_dfree_data  = disc_cell[disc_index_reg];

  // The cells are padded to every value of the index.
  generate
    for (g = 0; g < 32; g = g + 1) begin : g_disc_cell
      if (g < `DN_PKT_MAX_CELLS) begin : g_real
        assign disc_cell[g] = disc_cells_reg[g*`DN_CELL_W+:`DN_CELL_W];
      end else begin : g_pad
        assign disc_cell[g] = {`DN_CELL_W{1'b0}};
      end
    end
  endgenerate

  // ==========================================================================
  // Descriptor RAM
  // ==========================================================================
  dn_ram_1r1w #(
      .DEPTH(N),
      .WIDTH(`DN_PKT_W)
  ) u_desc_ram (
      .clk    (clk),
      .wr_en  (create_valid),
      .wr_addr(create_entry),
      .wr_data(create_desc),
      .rd_en  (pick_try || disc_start),
      .rd_addr(pick_try ? pick_entry : disc_pick),
      .rd_data(desc_rd_data)
  );

  always @(posedge clk) begin
    if (rst) begin
      out_valid_reg    <= 1'b0;
      inflight_reg     <= 1'b0;
      out_job_last_reg <= 1'b0;
    end else begin
      inflight_reg <= pick;
      if (pick) begin
        inflight_entry_reg <= pick_entry;
        inflight_class_reg <= pick_class;
      end
      if (inflight_reg) begin
        out_job_last_reg <= job_last_reg[inflight_entry_reg];
        out_rre_reg      <= rre_reg[inflight_entry_reg];
        out_valid_reg <= 1'b1;
      end else if (m_pkt_ready) begin
        out_valid_reg <= 1'b0;
      end
    end
  end

  // A response whose payload read failed leaves as a NAK at its PSN, with
  // no payload, since its cells went back through the discard path.
  // Only the MSN of the response's own AETH is kept.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [             31:0] desc_aeth = desc_rd_data[`DN_PKT_AETH];
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [    `DN_PKT_W-1:0] nak_desc;

  always @(*) begin
    nak_desc                      = desc_rd_data;
    nak_desc[`DN_PKT_OPCODE]      = `DN_OP_ACK;
    nak_desc[`DN_PKT_PAYLOAD_LEN] = 13'd0;
    nak_desc[`DN_PKT_NUM_PIECES]  = 3'd0;
    nak_desc[`DN_PKT_NUM_CELLS]   = 5'd0;
    nak_desc[`DN_PKT_AETH]        = {`DN_AETH_NAK, `DN_NAK_REM_OP, desc_aeth[23:0]};
  end

  always @(posedge clk) begin
    if (inflight_reg) begin
      out_data_reg <= nak_reg[inflight_entry_reg] ? nak_desc : desc_rd_data;
    end
  end

  assign m_pkt_valid = out_valid_reg;
  assign m_pkt_data  = out_data_reg;

  // A response job is done once its last packet is with the builder, or
  // once that packet's discard has returned its cells. A discarded one waits
  // a cycle when it meets a sent one.
  wire                     sent_job_done = out_valid_reg && m_pkt_ready && out_job_last_reg;
  reg                      disc_done_reg;
  reg [`DN_RRE_IDX_W-1:0]  disc_done_rre_reg;
  reg [      `DN_QPN_W-1:0] disc_done_qpn_reg;

  assign m_rjdone_valid = sent_job_done || disc_done_reg;
  assign m_rjdone_data  = {
    {(`DN_RJDONE_W - `DN_QPN_W - `DN_RRE_IDX_W - 1) {1'b0}},
    1'b1,
    sent_job_done ? out_rre_reg : disc_done_rre_reg,
    sent_job_done ? out_data_reg[`DN_PKT_QPN] : disc_done_qpn_reg
  };

  // ==========================================================================
  // Table updates
  // ==========================================================================
  // An entry leaves when it is sent or when its discard has returned every
  // cell, and its successor becomes the head of its QP. A NAK stays after
  // its discard and is sent.
  // A discard that finishes holds off the pick, so one entry leaves a cycle.
  wire         disc_keep = disc_finish && nak_reg[disc_entry_reg];
  wire         leave = pick || (disc_finish && !disc_keep);
  wire [`DN_PT_ENTRY_W-1:0] leave_entry = pick ? pick_entry : disc_entry_reg;
  wire [`DN_CLASS_W-1:0] leave_class = pick ? pick_class : class_reg[disc_entry_reg];
  wire [N-1:0] leave_mask = leave ? ({{(N - 1) {1'b0}}, 1'b1} << leave_entry) : {N{1'b0}};
  wire         tail_found = |(tail_hit & ~leave_mask);
  wire         disc_job_done = leave && !pick && resp_reg[leave_entry] && job_last_reg[leave_entry];
  wire [`DN_PT_ENTRY_W-1:0] prd_entry = s_prddone_data[`DN_PT_ENTRY_W-1:0];
  wire         read_failed = s_prddone_valid && s_prddone_data[`DN_PRDDONE_ERR];
  wire         read_error = read_failed && !resp_reg[prd_entry];
  wire [`DN_CSLOT_W-1:0] read_error_cslot = cslot_reg[prd_entry];

  // Reliability gives the WQE of a failed read status 6 when its QP is
  // flushed. A packet already discarded may belong to a WQE that has
  // retired, whose slot may hold another WQE by now, so it names none.
  always @(posedge clk) begin
    if (rst) begin
      rdfail_valid <= 1'b0;
    end else begin
      rdfail_valid <= read_error && valid_reg[prd_entry] && !discard_reg[prd_entry];
    end
    rdfail_wslot <= wslot_reg[prd_entry];
  end

  // Response failures. The first failed packet of a response job becomes a
  // NAK, and every later packet of the job is discarded, including those
  // staged after the failure behind a failed tail. The NAK holds its place
  // until the job's last packet is staged, so that chain stays unbroken.
  wire                   resp_error = read_failed && resp_reg[prd_entry] && !discard_reg[prd_entry] &&
                                      !nak_reg[prd_entry];
  wire [  `DN_PSN_W-1:0] resp_error_psn = psn_reg[prd_entry*`DN_PSN_W+:`DN_PSN_W];
  wire                   create_resp = (create_class == `DN_CLASS_RESP);
  wire                   create_at_error = resp_error && create_resp && (create_cslot == read_error_cslot);
  wire                   create_failed = create_resp &&
                                         (create_at_error || |(tail_hit & ~leave_mask & (discard_reg | nak_reg)));
  reg  [          N-1:0] fail_hit;

  always @(*) begin
    for (i = 0; i < N; i = i + 1) begin
      fail_hit[i] = resp_error && valid_reg[i] && resp_reg[i] && (cslot_reg[i] == read_error_cslot) &&
                    ($signed(psn_reg[i*`DN_PSN_W+:`DN_PSN_W] - resp_error_psn) >= 0);
    end
  end

  wire fail_closed = |(fail_hit & job_last_reg) || (create_at_error && create_job_last);

  always @(posedge clk) begin
    if (rst) begin
      valid_reg      <= {N{1'b0}};
      has_prev_reg   <= {N{1'b0}};
      next_valid_reg <= {N{1'b0}};
      discard_reg    <= {N{1'b0}};
      paused_reg     <= {N{1'b0}};
      nak_reg        <= {N{1'b0}};
      empty_reg      <= {N{1'b0}};
      closed_reg     <= {N{1'b0}};
      disc_done_reg  <= 1'b0;
      for (k = 0; k < NCLASS; k = k + 1) begin
        count_reg[k] <= {CNT_W{1'b0}};
        rr_reg[k]    <= {`DN_PT_ENTRY_W{1'b0}};
      end
      use_dec_valid <= 1'b0;
      sent_valid    <= 1'b0;
    end else begin
      use_dec_valid <= 1'b0;
      sent_valid    <= leave && !resp_reg[leave_entry];
      sent_class    <= leave_class[2:0];
      sent_bytes    <= bytes_reg[leave_entry];

      // discards and pauses by QP
      for (i = 0; i < N; i = i + 1) begin
        if (disc_valid && valid_reg[i] && !resp_reg[i] && (cslot_reg[i] == disc_cslot) &&
            ((disc_kind == `DN_DISC_ALL) || ($signed(
                psn_reg[i*`DN_PSN_W+:`DN_PSN_W] - disc_psn
            ) < 0))) begin
          discard_reg[i] <= 1'b1;
        end
        if (pause_valid && valid_reg[i] && !resp_reg[i] && (cslot_reg[i] == pause_cslot)) begin
          paused_reg[i] <= pause_set;
        end
        // A payload read that failed discards its QP's request packets, so
        // no frame leaves with data that was never read. The QP goes to
        // ERROR through the completion engine.
        if (read_error && valid_reg[i] && !resp_reg[i] && (cslot_reg[i] == read_error_cslot)) begin
          discard_reg[i] <= 1'b1;
        end
      end

      // a kept NAK has no cells left
      if (disc_keep) begin
        discard_reg[disc_entry_reg] <= 1'b0;
        empty_reg[disc_entry_reg]   <= 1'b1;
      end

      // response failures
      for (i = 0; i < N; i = i + 1) begin
        if (fail_hit[i]) begin
          discard_reg[i] <= 1'b1;
          nak_reg[i]     <= (i[`DN_PT_ENTRY_W-1:0] == prd_entry);
          closed_reg[i]  <= fail_closed;
        end
        if (create_valid && create_failed && create_job_last && nak_reg[i] && valid_reg[i] &&
            resp_reg[i] && (cslot_reg[i] == create_cslot)) begin
          closed_reg[i] <= 1'b1;
        end
      end

      // discarded last packets of response jobs
      if (disc_done_reg && !sent_job_done) begin
        disc_done_reg <= 1'b0;
      end
      if (disc_job_done) begin
        disc_done_reg     <= 1'b1;
        disc_done_rre_reg <= rre_reg[leave_entry];
        disc_done_qpn_reg <= disc_qpn_reg;
      end

      // payload landed
      if (s_prddone_valid) begin
        reads_reg[prd_entry] <= reads_reg[prd_entry] - 1'b1;
      end

      // leaving entries
      if (pick) begin
        rr_reg[pick_class] <= pick_entry + 1'b1;
      end
      if (leave) begin
        valid_reg[leave_entry]      <= 1'b0;
        next_valid_reg[leave_entry] <= 1'b0;
        if (next_valid_reg[leave_entry]) begin
          has_prev_reg[next_reg[leave_entry]] <= 1'b0;
        end
        use_dec_valid <= !resp_reg[leave_entry];
        use_dec_wslot <= wslot_reg[leave_entry];
      end

      // new entry, linked behind its QP's last one
      if (create_valid) begin
        valid_reg[create_entry]      <= 1'b1;
        has_prev_reg[create_entry]   <= tail_found;
        next_valid_reg[create_entry] <= 1'b0;
        discard_reg[create_entry]    <= create_discard || create_failed;
        paused_reg[create_entry]     <= 1'b0;
        nak_reg[create_entry]        <= 1'b0;
        empty_reg[create_entry]      <= 1'b0;
        closed_reg[create_entry]     <= 1'b0;
        job_last_reg[create_entry]   <= create_job_last;
        resp_reg[create_entry]       <= (create_class == `DN_CLASS_RESP);
        rre_reg[create_entry]        <= create_rre;
        cslot_reg[create_entry]      <= create_cslot;
        wslot_reg[create_entry]      <= create_wslot;
        class_reg[create_entry]      <= create_class;
        psn_reg[create_entry*`DN_PSN_W+:`DN_PSN_W] <= create_psn;
        bytes_reg[create_entry]      <= create_bytes;
        reads_reg[create_entry]      <= create_reads;
        for (i = 0; i < N; i = i + 1) begin
          if (tail_hit[i] && !(leave && (leave_entry == i[`DN_PT_ENTRY_W-1:0]))) begin
            next_valid_reg[i] <= 1'b1;
            next_reg[i]       <= create_entry;
          end
        end
      end

      // Class counts take a held entry when it is held, not when its packet
      // is created.
      for (k = 0; k < NCLASS; k = k + 1) begin
        count_reg[k] <= count_reg[k] +
                        {{(CNT_W - 1) {1'b0}}, (create_valid && !create_held && (create_class == k[`DN_CLASS_W-1:0]))} +
                        {{(CNT_W - 1) {1'b0}}, (hold_valid && ({1'b0, hold_class} == k[`DN_CLASS_W-1:0]))} -
                        {{(CNT_W - 1) {1'b0}}, (unhold_valid && ({1'b0, unhold_class} == k[`DN_CLASS_W-1:0]))} -
                        {{(CNT_W - 1) {1'b0}}, (drop_valid && ({1'b0, drop_class} == k[`DN_CLASS_W-1:0]))} -
                        {{(CNT_W - 1) {1'b0}}, (return_valid && ({1'b0, return_class} == k[`DN_CLASS_W-1:0]))} -
                        {{(CNT_W - 1) {1'b0}}, (leave && (leave_class == k[`DN_CLASS_W-1:0]))};
      end
    end
  end

  // ==========================================================================
  // Credits
  // ==========================================================================
  // The credits of a pick are charged in the cycle after it, which takes the
  // byte count and the share product off the pick path. No pick or refill
  // reads the credits in that cycle.
  wire [13:0] pick_bytes = bytes_reg[inflight_entry_reg];
  // The share is in 256ths, so the low byte of the product is dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [21:0] resp_earn = pick_bytes * cfg[`DN_CFG_RESP_SHARE];
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (rst) begin
      for (k = 0; k < 8; k = k + 1) begin
        credit_reg[k] <= {CREDIT_W{1'b0}};
      end
      resp_credit_reg <= {CREDIT_W{1'b0}};
      class_rr_reg    <= 3'd0;
    end else begin
      // A class whose packets are staged but still waiting for their payload
      // is refilled too, up to two quanta, so a pipeline bubble does not
      // cost it its share.
      if (replenish) begin
        for (k = 0; k < 8; k = k + 1) begin
          if ((class_any_reg[k] || (count_reg[k] != {CNT_W{1'b0}})) && (credit_reg[k] <= $signed(
                  {4'd0, weight[k]}
              ))) begin
            credit_reg[k] <= credit_reg[k] + $signed({4'd0, weight[k]});
          end
        end
      end
      if (pick && (pick_class != 4'd8)) begin
        class_rr_reg <= req_pick + 1'b1;
      end
      if (inflight_reg) begin
        if (inflight_class_reg == 4'd8) begin
          resp_credit_reg <= resp_credit_reg - $signed({6'd0, pick_bytes}) +
              $signed({6'd0, resp_earn[21:8]});
        end else begin
          credit_reg[inflight_class_reg[2:0]] <= credit_reg[inflight_class_reg[2:0]] -
              $signed({6'd0, pick_bytes});
          if (resp_credit_reg < $signed(20'd16384)) begin
            resp_credit_reg <= resp_credit_reg + $signed({6'd0, resp_earn[21:8]});
          end
        end
      end
    end
  end

endmodule
