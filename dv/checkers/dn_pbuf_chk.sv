// ----------------------------------------------------------------------------
// dn_pbuf_chk.sv
// Handshake, conservation and reserve checks of the payload buffer
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_pbuf_chk #(
    parameter int CELLS         = `DN_CELLS,
    parameter int CSLOTS        = `DN_CSLOTS,
    parameter int CLASS_RESERVE = 16,
    parameter int RESP_RESERVE  = 64,
    parameter int RESP_LIMIT    = 192,
    parameter int SKID_DEPTH    = 4
) (
    input logic                      clk,
    input logic                      rst,
    input logic [     `DN_CFG_W-1:0] cfg,
    input logic                      init_done,
    input logic                      s_pbrd_valid,
    input logic                      s_pbrd_ready,
    input logic                      m_pbrd_rsp_valid,
    input logic                      s_pbfree_valid,
    input logic [    `DN_CELL_W-1:0] s_pbfree_data,
    input logic                      s_alloc_valid,
    input logic                      s_alloc_ready,
    input logic [   `DN_ALLOC_W-1:0] s_alloc_data,
    input logic                      m_alloc_rsp_valid,
    input logic [`DN_ALLOCRSP_W-1:0] m_alloc_rsp_data,
    input logic                      s_dfree_valid,
    input logic                      s_dfree_ready,
    input logic [    `DN_CELL_W-1:0] s_dfree_data,
    input logic [               9:0] free_count,
    input logic [               4:0] pop_left,
    input logic                      grant_valid,
    input logic [              10:0] grant_cells,
    input logic                      decide_valid,
    input logic                      decide_held,
    input logic [              10:0] decide_used,
    input logic [               8:0] class_room,
    input logic [              10:0] used_class       [0:8],
    input logic [              10:0] shared_used,
    input logic [$clog2(SKID_DEPTH):0] skid_count     [0:1],
    input logic                      skid_push        [0:1],
    input logic                      skid_pop         [0:1]
);

  localparam int SHARED = CELLS - 8 * CLASS_RESERVE - RESP_RESERVE;

  // ==========================================================================
  // Handshakes
  // ==========================================================================
  a_alloc_hold :
  assert property (@(posedge clk) disable iff (rst)
    s_alloc_valid && !s_alloc_ready |=> s_alloc_valid && $stable(
      s_alloc_data
  ));

  a_dfree_hold :
  assert property (@(posedge clk) disable iff (rst)
    s_dfree_valid && !s_dfree_ready |=> s_dfree_valid && $stable(
      s_dfree_data
  ));

  a_ready_after_init :
  assert property (@(posedge clk) !init_done |-> !s_alloc_ready && !s_dfree_ready && !s_pbrd_ready);

  a_quiet_in_reset :
  assert property (@(posedge clk) rst |=> !m_alloc_rsp_valid && !m_pbrd_rsp_valid);

  a_read_latency :
  assert property (@(posedge clk) disable iff (rst)
    s_pbrd_valid && s_pbrd_ready |-> ##2 m_pbrd_rsp_valid);

  a_read_no_extra :
  assert property (@(posedge clk) disable iff (rst) m_pbrd_rsp_valid |-> $past(
      s_pbrd_valid && s_pbrd_ready, 2
  ));

  a_return_after_init :
  assert property (@(posedge clk) disable iff (rst) s_pbfree_valid |-> init_done);

  a_class_known :
  assert property (@(posedge clk) disable iff (rst)
    s_alloc_valid |-> s_alloc_data[`DN_ALLOC_CLASS] <= `DN_CLASS_RESP);

  a_request_size :
  assert property (@(posedge clk) disable iff (rst)
    s_alloc_valid && !s_alloc_data[`DN_ALLOC_WITHDRAW] |->
      s_alloc_data[`DN_ALLOC_CELLS] >= 1 && s_alloc_data[`DN_ALLOC_CELLS] <= `DN_PKT_MAX_CELLS);

  // ==========================================================================
  // Row skid
  // ==========================================================================
  for (genvar b = 0; b < 2; b++) begin : g_skid
    a_skid_no_overflow :
    assert property (@(posedge clk) disable iff (rst)
      skid_push[b] && !skid_pop[b] |-> int'(skid_count[b]) < SKID_DEPTH);

    a_skid_bound :
    assert property (@(posedge clk) disable iff (rst) int'(skid_count[b]) <= SKID_DEPTH);
  end

  // A read is refused only to drain a full skid.
  a_read_refused_full :
  assert property (@(posedge clk) disable iff (rst)
    init_done && !s_pbrd_ready |->
      int'(skid_count[0]) == SKID_DEPTH || int'(skid_count[1]) == SKID_DEPTH);

  // ==========================================================================
  // Waiters
  // ==========================================================================
  // A class with no cells is never held for its waiter, because that waiter
  // may never ask again.
  a_empty_class_not_held :
  assert property (@(posedge clk) disable iff (rst)
    decide_valid && decide_used == '0 |-> !decide_held);

  // ==========================================================================
  // Cell accounting
  // ==========================================================================
  // An admitted cell is either out of the free list or still owed to its
  // grant, so the free list and the admitted count add up to the whole buffer
  // plus the owed cells.
  a_cells_conserved :
  assert property (@(posedge clk) disable iff (rst || !init_done)
    int'(free_count) + admitted_sum + (grant_valid ? int'(grant_cells) : 0) == CELLS + int'(pop_left));

  // The class counts take a grant one cycle after its decision, which is safe
  // only while decisions are at least two cycles apart.
  a_grant_applied_first :
  assert property (@(posedge clk) disable iff (rst) grant_valid |-> !decide_valid);

  int over_sum;
  int admitted_sum;

  always_comb begin
    over_sum     = 0;
    admitted_sum = 0;
    for (int c = 0; c < 9; c++) admitted_sum += int'(used_class[c]);
    for (int c = 0; c < 9; c++) begin
      if (int'(used_class[c]) > ((c == 8) ? RESP_RESERVE : CLASS_RESERVE)) begin
        over_sum += int'(used_class[c]) - ((c == 8) ? RESP_RESERVE : CLASS_RESERVE);
      end
    end
  end

  a_shared_count :
  assert property (@(posedge clk) disable iff (rst) int'(shared_used) == over_sum);

  a_reserves_intact :
  assert property (@(posedge clk) disable iff (rst) over_sum <= SHARED);

  logic [7:0][10:0] used_packed;

  always_comb begin
    for (int c = 0; c < 8; c++) used_packed[c] = used_class[c];
  end

  for (genvar c = 0; c < 8; c++) begin : g_class
    a_class_limit_grow :
    assert property (@(posedge clk) disable iff (rst) $stable(
        cfg
    ) && $past($stable(cfg)) && (used_packed[c] > $past(
        used_packed[c]
    )) |-> int'(used_packed[c]) <= int'(cfg[816+10*c+:10]));
  end

  a_resp_limit :
  assert property (@(posedge clk) disable iff (rst) int'(used_class[8]) <= RESP_LIMIT);

  // ==========================================================================
  // Room flags
  // ==========================================================================
  // A room flag may fall early but must never claim room that the counts
  // lack, whether for the class limit or for the shared pool.
  int room_used [9];
  int room_limit[9];
  int room_over [9];

  always_comb begin
    for (int c = 0; c < 9; c++) begin
      room_used[c]  = int'(used_class[c]) + 16;
      room_limit[c] = (c == 8) ? RESP_LIMIT : int'(cfg[816+10*c+:10]);
      room_over[c]  = ((room_used[c] > ((c == 8) ? RESP_RESERVE : CLASS_RESERVE)) ?
                       room_used[c] - ((c == 8) ? RESP_RESERVE : CLASS_RESERVE) : 0) -
                      ((int'(used_class[c]) > ((c == 8) ? RESP_RESERVE : CLASS_RESERVE)) ?
                       int'(used_class[c]) - ((c == 8) ? RESP_RESERVE : CLASS_RESERVE) : 0);
    end
  end

  for (genvar c = 0; c < 9; c++) begin : g_room
    a_room_not_early :
    assert property (@(posedge clk) disable iff (rst) $stable(cfg) && class_room[c] |->
      used_class[c] == 0 ||
      (room_used[c] <= room_limit[c] && int'(shared_used) + room_over[c] <= SHARED));
  end

  // ==========================================================================
  // Per-slot cap, tracked from grants and returns
  // ==========================================================================
  int  slot_cells   [CSLOTS];
  int  cell_owner   [CELLS];
  bit  cell_request [CELLS];
  int  grant_slot;
  int  grant_count;
  bit  grant_request;

  always_comb begin
    grant_slot    = int'(m_alloc_rsp_data[`DN_ALLOCRSP_CSLOT]);
    grant_count   = int'(m_alloc_rsp_data[`DN_ALLOCRSP_COUNT]);
    grant_request = m_alloc_rsp_data[`DN_ALLOCRSP_CLASS] != `DN_CLASS_RESP;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int q = 0; q < CSLOTS; q++) slot_cells[q] <= 0;
    end else begin
      if (m_alloc_rsp_valid && m_alloc_rsp_data[`DN_ALLOCRSP_GRANT]) begin
        for (int n = 0; n < grant_count; n++) begin
          cell_owner[m_alloc_rsp_data[21+9*n+:9]]   <= grant_slot;
          cell_request[m_alloc_rsp_data[21+9*n+:9]] <= grant_request;
        end
      end
      for (int q = 0; q < CSLOTS; q++) begin
        slot_cells[q] <= slot_cells[q] +
            ((m_alloc_rsp_valid && m_alloc_rsp_data[`DN_ALLOCRSP_GRANT] && grant_request &&
              grant_slot == q) ? grant_count : 0) -
            ((s_pbfree_valid && cell_request[s_pbfree_data] && cell_owner[s_pbfree_data] == q) ? 1 : 0) -
            ((s_dfree_valid && s_dfree_ready && cell_request[s_dfree_data] &&
              cell_owner[s_dfree_data] == q) ? 1 : 0);
      end
    end
  end

  a_slot_cap :
  assert property (@(posedge clk) disable iff (rst)
    m_alloc_rsp_valid && m_alloc_rsp_data[`DN_ALLOCRSP_GRANT] && grant_request && $stable(
      cfg
  ) |-> slot_cells[grant_slot] + grant_count <= int'(cfg[`DN_CFG_QP_CELL_CAP]));

endmodule

bind dn_pbuf dn_pbuf_chk #(
    .CELLS        (CELLS),
    .CSLOTS       (CSLOTS),
    .CLASS_RESERVE(CLASS_RESERVE),
    .RESP_RESERVE (RESP_RESERVE),
    .RESP_LIMIT   (RESP_LIMIT),
    .SKID_DEPTH   (SKID_DEPTH)
) u_pbuf_chk (
    .clk              (clk),
    .rst              (rst),
    .cfg              (cfg),
    .init_done        (init_done),
    .s_pbrd_valid     (s_pbrd_valid),
    .s_pbrd_ready     (s_pbrd_ready),
    .m_pbrd_rsp_valid (m_pbrd_rsp_valid),
    .s_pbfree_valid   (s_pbfree_valid),
    .s_pbfree_data    (s_pbfree_data),
    .s_alloc_valid    (s_alloc_valid),
    .s_alloc_ready    (s_alloc_ready),
    .s_alloc_data     (s_alloc_data),
    .m_alloc_rsp_valid(m_alloc_rsp_valid),
    .m_alloc_rsp_data (m_alloc_rsp_data),
    .s_dfree_valid    (s_dfree_valid),
    .s_dfree_ready    (s_dfree_ready),
    .s_dfree_data     (s_dfree_data),
    .free_count       (u_admit.u_cell_alloc.free_count),
    .pop_left         (u_admit.pop_left_reg),
    .grant_valid      (u_admit.grant_valid_reg),
    .grant_cells      (u_admit.grant_cells_reg),
    .decide_valid     (u_admit.s1_valid_reg),
    .decide_held      (u_admit.s1_held),
    .decide_used      (u_admit.s1_used),
    .class_room       (class_room),
    .used_class       (u_admit.used_reg),
    .shared_used      (u_admit.shared_reg),
    .skid_count       (skid_count_reg),
    .skid_push        (skid_push),
    .skid_pop         (skid_pop)
);
