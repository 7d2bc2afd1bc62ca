// ----------------------------------------------------------------------------
// dn_pbuf_admit.v
// Payload cell admission, allocation and return
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_pbuf_admit #(
    parameter CELLS         = `DN_CELLS,
    parameter CSLOTS        = `DN_CSLOTS,
    parameter CLASS_RESERVE = 16,
    parameter RESP_RESERVE  = 64,
    parameter RESP_LIMIT    = 192
) (
    input  wire                 clk,
    input  wire                 rst,
    // Only the admission fields of the configuration are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`DN_CFG_W-1:0] cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                 init_done,

    // cell requests from the scheduler
    input  wire                      s_alloc_valid,
    output wire                      s_alloc_ready,
    input  wire [   `DN_ALLOC_W-1:0] s_alloc_data,
    output wire                      m_alloc_rsp_valid,
    output wire [`DN_ALLOCRSP_W-1:0] m_alloc_rsp_data,

    // cells returned by the builder and by discards
    input  wire                  s_pbfree_valid,
    input  wire [`DN_CELL_W-1:0] s_pbfree_data,
    input  wire                  s_dfree_valid,
    output wire                  s_dfree_ready,
    input  wire [`DN_CELL_W-1:0] s_dfree_data,

    // classes with room for a full packet
    output wire [`DN_NUM_CLASS:0] class_room
);

  function integer clog2;
    input integer value;
    begin
      clog2 = 1;
      while ((1 << clog2) < value) begin
        clog2 = clog2 + 1;
      end
    end
  endfunction

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam NUM_CLASS = `DN_NUM_CLASS + 1;
  localparam RESP_CLASS = `DN_NUM_CLASS;
  localparam CELL_AW = clog2(CELLS);
  localparam SLOT_AW = clog2(CSLOTS);
  localparam SHARED = CELLS - `DN_NUM_CLASS * CLASS_RESERVE - RESP_RESERVE;
  localparam OWNER_W = `DN_CLASS_W + SLOT_AW;
  localparam PKT_CELLS = `DN_PKT_MAX_CELLS;
  localparam CELLS_VEC_W = PKT_CELLS * `DN_CELL_W;
  localparam NUM_W = 5;
  localparam CFG_LIMIT_W = 10;
  localparam PASS_W = 8;
  localparam COUNT_W = 11;
  localparam ROOM_CELLS = 16;

  // ==========================================================================
  // Configuration
  // ==========================================================================
  wire [CFG_LIMIT_W-1:0] cfg_qp_cap = cfg[`DN_CFG_QP_CELL_CAP];
  wire [     PASS_W-1:0] cfg_pass_limit = cfg[`DN_CFG_PASS_LIMIT];
  wire [           79:0] cfg_limits = cfg[`DN_CFG_CLASS_LIMITS];

  // ==========================================================================
  // Initialization walk over the per-slot counters
  // ==========================================================================
  reg                    init_busy_reg;
  reg  [    SLOT_AW-1:0] init_addr_reg;
  reg                    init_walk_done_reg;
  wire                   alloc_init_done;
  reg                    init_done_reg;

  always @(posedge clk) begin
    if (rst) begin
      init_busy_reg      <= 1'b1;
      init_addr_reg      <= {SLOT_AW{1'b0}};
      init_walk_done_reg <= 1'b0;
      init_done_reg      <= 1'b0;
    end else begin
      if (init_busy_reg) begin
        init_addr_reg <= init_addr_reg + 1'b1;
        if (init_addr_reg == CSLOTS[SLOT_AW-1:0] - 1'b1) begin
          init_busy_reg      <= 1'b0;
          init_walk_done_reg <= 1'b1;
        end
      end
      init_done_reg <= init_walk_done_reg && alloc_init_done;
    end
  end

  assign init_done = init_done_reg;

  // ==========================================================================
  // Request stage
  // ==========================================================================
  reg                    s1_valid_reg;
  reg                    s1_withdraw_reg;
  reg  [    SLOT_AW-1:0] s1_cslot_reg;
  reg  [`DN_CLASS_W-1:0] s1_class_reg;
  reg  [      NUM_W-1:0] s1_cells_reg;
  reg  [  NUM_CLASS-1:0] s1_select_reg;
  reg  [            3:0] s1_index_reg;

  reg  [      NUM_W-1:0] pop_left_reg;
  reg  [      NUM_W-1:0] pop_index_reg;
  reg  [      NUM_W-1:0] pop_count_reg;
  reg  [    SLOT_AW-1:0] pop_cslot_reg;
  reg  [`DN_CLASS_W-1:0] pop_class_reg;
  reg  [CELLS_VEC_W-1:0] pop_cells_reg;

  wire                   alloc_request;
  wire                   alloc_available;
  wire [    CELL_AW-1:0] alloc_cell;
  wire                   alloc_take;
  wire                   pop_last;
  wire                   pop_free_next;
  wire                   request_take;

  assign alloc_request = (pop_left_reg != {NUM_W{1'b0}});
  assign alloc_take    = alloc_request && alloc_available;
  assign pop_last      = alloc_take && (pop_left_reg == {{(NUM_W - 1) {1'b0}}, 1'b1});
  assign pop_free_next = (pop_left_reg == {NUM_W{1'b0}}) || pop_last;
  assign s_alloc_ready = init_done_reg && !s1_valid_reg && pop_free_next;
  assign request_take  = s_alloc_valid && s_alloc_ready;

  always @(posedge clk) begin
    if (rst) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= request_take;
    end
  end

  // class index and one-hot select
  wire [`DN_CLASS_W-1:0] request_class = s_alloc_data[`DN_ALLOC_CLASS];
  wire [            3:0] request_index = (request_class == `DN_CLASS_RESP) ? RESP_CLASS[3:0] :
                                         {1'b0, request_class[2:0]};
  reg [NUM_CLASS-1:0] request_select;
  integer k;

  always @(*) begin
    for (k = 0; k < NUM_CLASS; k = k + 1) begin
      request_select[k] = (request_index == k[3:0]);
    end
  end

  always @(posedge clk) begin
    if (request_take) begin
      s1_withdraw_reg <= s_alloc_data[`DN_ALLOC_WITHDRAW];
      s1_cslot_reg    <= s_alloc_data[`DN_ALLOC_CSLOT];
      s1_class_reg    <= request_class;
      s1_cells_reg    <= s_alloc_data[`DN_ALLOC_CELLS];
      s1_select_reg   <= request_select;
      s1_index_reg    <= request_index;
    end
  end

  // ==========================================================================
  // Per-slot cell counts
  // ==========================================================================
  // Each slot's count is its admitted cells minus its returned cells. The two
  // halves live in separate RAMs so that admission and return each own one
  // write port. The returned count has a second copy for the admission read,
  // and a return in the same cycle as that read is seen one cycle late, which
  // only makes the cap check stricter.
  wire               inc_wr_en;
  wire [SLOT_AW-1:0] inc_wr_addr;
  wire [COUNT_W-1:0] inc_wr_data;
  wire [COUNT_W-1:0] inc_rd_data;
  wire               dec_wr_en;
  wire [SLOT_AW-1:0] dec_wr_addr;
  wire [COUNT_W-1:0] dec_wr_data;
  wire [COUNT_W-1:0] dec_admit_rd_data;
  wire [COUNT_W-1:0] dec_return_rd_data;
  wire               dec_return_rd_en;
  wire [SLOT_AW-1:0] dec_return_rd_addr;

  dn_ram_1r1w #(
      .DEPTH(CSLOTS),
      .WIDTH(COUNT_W)
  ) u_inc_ram (
      .clk    (clk),
      .wr_en  (inc_wr_en),
      .wr_addr(inc_wr_addr),
      .wr_data(inc_wr_data),
      .rd_en  (request_take),
      .rd_addr(s_alloc_data[`DN_ALLOC_CSLOT]),
      .rd_data(inc_rd_data)
  );

  dn_ram_1r1w #(
      .DEPTH(CSLOTS),
      .WIDTH(COUNT_W)
  ) u_dec_admit_ram (
      .clk    (clk),
      .wr_en  (dec_wr_en),
      .wr_addr(dec_wr_addr),
      .wr_data(dec_wr_data),
      .rd_en  (request_take),
      .rd_addr(s_alloc_data[`DN_ALLOC_CSLOT]),
      .rd_data(dec_admit_rd_data)
  );

  dn_ram_1r1w #(
      .DEPTH(CSLOTS),
      .WIDTH(COUNT_W)
  ) u_dec_return_ram (
      .clk    (clk),
      .wr_en  (dec_wr_en),
      .wr_addr(dec_wr_addr),
      .wr_data(dec_wr_data),
      .rd_en  (dec_return_rd_en),
      .rd_addr(dec_return_rd_addr),
      .rd_data(dec_return_rd_data)
  );

  // ==========================================================================
  // Admission decision
  // ==========================================================================
  reg  [COUNT_W-1:0] used_reg                                       [0:NUM_CLASS-1];
  reg  [COUNT_W-1:0] shared_reg;
  reg                waiter_valid_reg                               [0:NUM_CLASS-1];
  reg  [SLOT_AW-1:0] waiter_cslot_reg                               [0:NUM_CLASS-1];
  reg  [ PASS_W-1:0] waiter_pass_reg                                [0:NUM_CLASS-1];
  reg  [  NUM_W-1:0] waiter_cells_reg                               [0:NUM_CLASS-1];
  reg                pool_valid_reg;
  reg  [SLOT_AW-1:0] pool_cslot_reg;
  reg  [        3:0] pool_class_reg;

  // per-class terms
  reg  [COUNT_W-1:0] class_reserve                                  [0:NUM_CLASS-1];
  reg  [COUNT_W-1:0] class_limit                                    [0:NUM_CLASS-1];
  reg  [COUNT_W-1:0] class_under                                    [0:NUM_CLASS-1];
  reg  [COUNT_W-1:0] class_headroom                                 [0:NUM_CLASS-1];
  wire [COUNT_W-1:0] shared_free = SHARED[COUNT_W-1:0] - shared_reg;

  always @(*) begin
    for (k = 0; k < NUM_CLASS; k = k + 1) begin
      class_reserve[k] = (k == RESP_CLASS) ? RESP_RESERVE[COUNT_W-1:0] : CLASS_RESERVE[COUNT_W-1:0];
      class_limit[k]    = (k == RESP_CLASS) ? RESP_LIMIT[COUNT_W-1:0] :
                          {{(COUNT_W - CFG_LIMIT_W) {1'b0}}, cfg_limits[k*CFG_LIMIT_W+:CFG_LIMIT_W]};
      class_under[k]    = (used_reg[k] < class_reserve[k]) ? class_reserve[k] - used_reg[k] :
                                                             {COUNT_W{1'b0}};
      class_headroom[k] = class_under[k] + shared_free;
    end
  end

  // class select
  reg [COUNT_W-1:0] s1_used;
  reg [COUNT_W-1:0] s1_reserve;
  reg [COUNT_W-1:0] s1_limit;
  reg [COUNT_W-1:0] s1_under;
  reg [COUNT_W-1:0] s1_headroom;
  reg               s1_waiter_valid;
  reg [SLOT_AW-1:0] s1_waiter_cslot;
  reg [ PASS_W-1:0] s1_waiter_pass;
  reg [  NUM_W-1:0] s1_waiter_cells;

  always @(*) begin
    s1_used         = {COUNT_W{1'b0}};
    s1_reserve      = {COUNT_W{1'b0}};
    s1_limit        = {COUNT_W{1'b0}};
    s1_under        = {COUNT_W{1'b0}};
    s1_headroom     = {COUNT_W{1'b0}};
    s1_waiter_valid = 1'b0;
    s1_waiter_cslot = {SLOT_AW{1'b0}};
    s1_waiter_pass  = {PASS_W{1'b0}};
    s1_waiter_cells = {NUM_W{1'b0}};
    for (k = 0; k < NUM_CLASS; k = k + 1) begin
      s1_used         = s1_used | (used_reg[k] & {COUNT_W{s1_select_reg[k]}});
      s1_reserve      = s1_reserve | (class_reserve[k] & {COUNT_W{s1_select_reg[k]}});
      s1_limit        = s1_limit | (class_limit[k] & {COUNT_W{s1_select_reg[k]}});
      s1_under        = s1_under | (class_under[k] & {COUNT_W{s1_select_reg[k]}});
      s1_headroom     = s1_headroom | (class_headroom[k] & {COUNT_W{s1_select_reg[k]}});
      s1_waiter_valid = s1_waiter_valid | (waiter_valid_reg[k] & s1_select_reg[k]);
      s1_waiter_cslot = s1_waiter_cslot | (waiter_cslot_reg[k] & {SLOT_AW{s1_select_reg[k]}});
      s1_waiter_pass  = s1_waiter_pass | (waiter_pass_reg[k] & {PASS_W{s1_select_reg[k]}});
      s1_waiter_cells = s1_waiter_cells | (waiter_cells_reg[k] & {NUM_W{s1_select_reg[k]}});
    end
  end

  // A request fits the shared pool when its cells beyond the class reserve
  // still left are no more than the free shared cells. This is the same test
  // as the shared count after the grant staying within the pool.
  wire s1_is_resp = s1_select_reg[RESP_CLASS];
  wire [COUNT_W-1:0] s1_cells = {{(COUNT_W - NUM_W) {1'b0}}, s1_cells_reg};
  wire [COUNT_W-1:0] s1_cap = {{(COUNT_W - CFG_LIMIT_W) {1'b0}}, cfg_qp_cap};
  wire [COUNT_W:0] s1_cap_left = {1'b0, s1_cap} - {1'b0, s1_cells};
  wire [COUNT_W-1:0] s1_qp_used = inc_rd_data - dec_admit_rd_data;
  wire s1_qp_ok = s1_is_resp || (!s1_cap_left[COUNT_W] && (s1_qp_used <= s1_cap_left[COUNT_W-1:0]));
  wire s1_class_ok = (s1_used + s1_cells <= s1_limit);
  wire s1_pool_ok = (s1_cells <= s1_headroom);
  wire s1_fits = s1_qp_ok && s1_class_ok && s1_pool_ok;

  // A request that can never fit is refused without holding its class.
  wire s1_never = (!s1_is_resp && (s1_cells > s1_cap)) || (s1_cells > s1_limit) ||
                  (s1_cells > s1_reserve + SHARED[COUNT_W-1:0]) ||
                  (s1_cells > PKT_CELLS[COUNT_W-1:0]) || (s1_cells == {COUNT_W{1'b0}});
  wire s1_is_waiter = s1_waiter_valid && (s1_waiter_cslot == s1_cslot_reg);

  // A waiter whose QP never asks again would hold its class for good, so a
  // waiter found while its class holds no cells is dropped. Its request would
  // fit an empty class anyway, so a waiter that does ask again loses nothing.
  wire s1_waiter_stale = s1_waiter_valid && !s1_is_waiter && (s1_used == {COUNT_W{1'b0}});
  wire s1_waiter_live = s1_waiter_valid && !s1_waiter_stale;
  wire s1_held = s1_waiter_live && !s1_is_waiter && (s1_waiter_pass >= cfg_pass_limit);

  // A grant passes the waiter only while the waiter's own request would not
  // fit the class. Otherwise the waiter has room and is simply not asking,
  // and counting the grant would soon hold the class's free cells for a QP
  // that may be a full ring round away.
  wire [COUNT_W-1:0] s1_waiter_size = {{(COUNT_W - NUM_W) {1'b0}}, s1_waiter_cells};
  wire s1_waiter_fits = (s1_used + s1_waiter_size <= s1_limit) && (s1_waiter_size <= s1_headroom);

  // A request refused only for want of shared cells holds the shared pool,
  // and no other request that needs shared cells passes it. Passing here
  // would let a lightly weighted class take the cells that a heavier class
  // waits for. Requests that stay within their own class reserve are never
  // held.
  wire s1_pool_need = (s1_cells > s1_under);
  wire s1_is_pool_waiter = pool_valid_reg && (pool_cslot_reg == s1_cslot_reg) &&
                           (pool_class_reg == s1_index_reg);

  // The pool waiter can be abandoned like a class waiter, so it is dropped by
  // a request decided while the shared pool holds no cells.
  wire s1_pool_stale = pool_valid_reg && !s1_is_pool_waiter && (shared_reg == {COUNT_W{1'b0}});
  wire s1_pool_live = pool_valid_reg && !s1_pool_stale;
  wire s1_pool_held = s1_pool_live && !s1_is_pool_waiter && s1_pool_need;
  wire s1_grant = s1_valid_reg && !s1_withdraw_reg && s1_fits && !s1_held && !s1_pool_held && !s1_never;
  wire s1_pool_take = s1_valid_reg && !s1_withdraw_reg && !s1_never && !s1_held && !s1_pool_live &&
                      s1_qp_ok && s1_class_ok && !s1_pool_ok;

  always @(posedge clk) begin
    if (rst) begin
      pool_valid_reg <= 1'b0;
      pool_cslot_reg <= {SLOT_AW{1'b0}};
      pool_class_reg <= 4'd0;
    end else if (s1_valid_reg) begin
      if (s1_is_pool_waiter && (s1_withdraw_reg || s1_grant)) begin
        pool_valid_reg <= 1'b0;
      end else if (s1_pool_take) begin
        pool_valid_reg <= 1'b1;
        pool_cslot_reg <= s1_cslot_reg;
        pool_class_reg <= s1_index_reg;
      end else if (s1_pool_stale) begin
        pool_valid_reg <= 1'b0;
      end
    end
  end

  // slot count write-back
  assign inc_wr_en   = init_busy_reg || (s1_grant && !s1_is_resp);
  assign inc_wr_addr = init_busy_reg ? init_addr_reg : s1_cslot_reg;
  assign inc_wr_data = init_busy_reg ? {COUNT_W{1'b0}} : inc_rd_data + s1_cells;

  // waiters and passes
  always @(posedge clk) begin
    if (rst) begin
      for (k = 0; k < NUM_CLASS; k = k + 1) begin
        waiter_valid_reg[k] <= 1'b0;
        waiter_cslot_reg[k] <= {SLOT_AW{1'b0}};
        waiter_pass_reg[k]  <= {PASS_W{1'b0}};
        waiter_cells_reg[k] <= {NUM_W{1'b0}};
      end
    end else if (s1_valid_reg) begin
      for (k = 0; k < NUM_CLASS; k = k + 1) begin
        if (s1_select_reg[k]) begin
          if (s1_withdraw_reg || (s1_is_waiter && s1_grant)) begin
            if (s1_is_waiter) begin
              waiter_valid_reg[k] <= 1'b0;
            end
          end else if (s1_grant && s1_waiter_live) begin
            if (!s1_waiter_fits) begin
              waiter_pass_reg[k] <= s1_waiter_pass + 1'b1;
            end
          end else if (!s1_grant && !s1_never && !s1_waiter_live) begin
            waiter_valid_reg[k] <= 1'b1;
            waiter_cslot_reg[k] <= s1_cslot_reg;
            waiter_pass_reg[k]  <= {PASS_W{1'b0}};
            waiter_cells_reg[k] <= s1_cells_reg;
          end else if (s1_waiter_stale) begin
            waiter_valid_reg[k] <= 1'b0;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Grant applied to the class counts
  // ==========================================================================
  // The counts take a grant one cycle after the decision. Requests are at
  // least two cycles apart, so the next decision still sees every grant.
  reg                 grant_valid_reg;
  reg [NUM_CLASS-1:0] grant_select_reg;
  reg [  COUNT_W-1:0] grant_cells_reg;

  always @(posedge clk) begin
    if (rst) begin
      grant_valid_reg <= 1'b0;
    end else begin
      grant_valid_reg <= s1_grant;
    end
  end

  always @(posedge clk) begin
    if (s1_grant) begin
      grant_select_reg <= s1_select_reg;
      grant_cells_reg  <= s1_cells;
    end
  end

  // ==========================================================================
  // Room for a full packet
  // ==========================================================================
  // The scheduler starts a streaming QP's staging step only when its class
  // could take a full packet, so steps are not spent on certain refusals.
  // The flag is registered. It counts the grant being applied and the request
  // being decided at their whole size, and a return only once it reaches the
  // counts, so it can fall early but never rises early.
  wire s1_pending = s1_valid_reg && !s1_withdraw_reg;
  wire [    COUNT_W-1:0] room_shared = shared_reg +
                                       (grant_valid_reg ? grant_cells_reg : {COUNT_W{1'b0}}) +
                                       (s1_pending ? s1_cells : {COUNT_W{1'b0}});
  reg [COUNT_W-1:0] room_used;
  reg [COUNT_W-1:0] room_over_before;
  reg [COUNT_W-1:0] room_over_after;
  reg [NUM_CLASS-1:0] room_next;
  reg [NUM_CLASS-1:0] room_reg;

  always @(*) begin
    for (k = 0; k < NUM_CLASS; k = k + 1) begin
      room_used        = used_reg[k] +
                         ((grant_valid_reg && grant_select_reg[k]) ? grant_cells_reg : {COUNT_W{1'b0}}) +
                         ((s1_pending && s1_select_reg[k]) ? s1_cells : {COUNT_W{1'b0}});
      room_over_before = (room_used > class_reserve[k]) ? room_used - class_reserve[k] : {COUNT_W{1'b0}};
      room_over_after  = (room_used + ROOM_CELLS[COUNT_W-1:0] > class_reserve[k]) ?
                         room_used + ROOM_CELLS[COUNT_W-1:0] - class_reserve[k] : {COUNT_W{1'b0}};
      // A class that holds nothing always has room, so a limit set below a
      // full packet cannot stop it for good.
      room_next[k]     = ((room_used + ROOM_CELLS[COUNT_W-1:0] <= class_limit[k]) &&
                          (room_shared + room_over_after - room_over_before <= SHARED[COUNT_W-1:0]) &&
                          !(pool_valid_reg && (room_shared != {COUNT_W{1'b0}}) &&
                            (pool_class_reg != k[3:0])) &&
                          !(s1_pool_take && !s1_select_reg[k])) ||
                         (room_used == {COUNT_W{1'b0}});
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      room_reg <= {NUM_CLASS{1'b1}};
    end else begin
      room_reg <= room_next;
    end
  end

  assign class_room = room_reg;

  // ==========================================================================
  // Cell pop
  // ==========================================================================
  reg                       rsp_valid_reg;
  reg  [`DN_ALLOCRSP_W-1:0] rsp_data_reg;
  wire                      owner_wr_en = alloc_take;
  wire [       OWNER_W-1:0] owner_wr_data = {pop_class_reg, pop_cslot_reg};
  wire [       OWNER_W-1:0] owner_rd_data;
  wire [    `DN_CELL_W-1:0] alloc_cell_wide = {{(`DN_CELL_W - CELL_AW) {1'b0}}, alloc_cell};
  reg  [   CELLS_VEC_W-1:0] pop_cells_next;

  always @(*) begin
    pop_cells_next = pop_cells_reg;
    pop_cells_next[pop_index_reg*`DN_CELL_W+:`DN_CELL_W] = alloc_cell_wide;
  end

  always @(posedge clk) begin
    if (rst) begin
      pop_left_reg  <= {NUM_W{1'b0}};
      pop_index_reg <= {NUM_W{1'b0}};
    end else if (s1_grant) begin
      pop_left_reg  <= s1_cells_reg;
      pop_index_reg <= {NUM_W{1'b0}};
    end else if (alloc_take) begin
      pop_left_reg  <= pop_left_reg - 1'b1;
      pop_index_reg <= pop_last ? {NUM_W{1'b0}} : pop_index_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (s1_grant) begin
      pop_count_reg <= s1_cells_reg;
      pop_cslot_reg <= s1_cslot_reg;
      pop_class_reg <= s1_class_reg;
      pop_cells_reg <= {CELLS_VEC_W{1'b0}};
    end else if (alloc_take) begin
      pop_cells_reg <= pop_cells_next;
    end
  end

  // response, one cycle after the decision or the last cell
  always @(posedge clk) begin
    if (rst) begin
      rsp_valid_reg <= 1'b0;
    end else begin
      rsp_valid_reg <= pop_last || (s1_valid_reg && !s1_withdraw_reg && !s1_grant);
    end
  end

  always @(posedge clk) begin
    if (pop_last) begin
      rsp_data_reg                     <= {`DN_ALLOCRSP_W{1'b0}};
      rsp_data_reg[`DN_ALLOCRSP_GRANT] <= 1'b1;
      rsp_data_reg[`DN_ALLOCRSP_CSLOT] <= {{(`DN_CSLOT_W - SLOT_AW) {1'b0}}, pop_cslot_reg};
      rsp_data_reg[`DN_ALLOCRSP_CLASS] <= pop_class_reg;
      rsp_data_reg[`DN_ALLOCRSP_COUNT] <= pop_count_reg;
      rsp_data_reg[`DN_ALLOCRSP_CELLS] <= pop_cells_next;
    end else if (s1_valid_reg) begin
      rsp_data_reg                     <= {`DN_ALLOCRSP_W{1'b0}};
      rsp_data_reg[`DN_ALLOCRSP_CSLOT] <= {{(`DN_CSLOT_W - SLOT_AW) {1'b0}}, s1_cslot_reg};
      rsp_data_reg[`DN_ALLOCRSP_CLASS] <= s1_class_reg;
      rsp_data_reg[`DN_ALLOCRSP_COUNT] <= s1_cells_reg;
    end
  end

  assign m_alloc_rsp_valid = rsp_valid_reg;
  assign m_alloc_rsp_data  = rsp_data_reg;

  // ==========================================================================
  // Cell return
  // ==========================================================================
  reg                    f1_valid_reg;
  reg  [    CELL_AW-1:0] f1_cell_reg;
  reg                    f2_valid_reg;
  reg  [    CELL_AW-1:0] f2_cell_reg;
  reg  [`DN_CLASS_W-1:0] f2_class_reg;
  reg  [    SLOT_AW-1:0] f2_cslot_reg;
  reg                    last_valid_reg;
  reg  [    SLOT_AW-1:0] last_cslot_reg;
  reg  [    COUNT_W-1:0] last_value_reg;
  wire                   return_take;
  wire [ `DN_CELL_W-1:0] return_cell;
  wire [`DN_CLASS_W-1:0] f1_class = owner_rd_data[OWNER_W-1:SLOT_AW];
  wire                   f2_is_resp = (f2_class_reg == `DN_CLASS_RESP);
  wire [            3:0] f2_index = f2_is_resp ? RESP_CLASS[3:0] : {1'b0, f2_class_reg[2:0]};
  wire [    COUNT_W-1:0] f2_dec_value;
  wire                   f2_dec = f2_valid_reg && !f2_is_resp;

  // The builder's notice cannot wait, so discards take the idle cycles.
  assign s_dfree_ready = init_done_reg && !s_pbfree_valid;
  assign return_take   = s_pbfree_valid || (s_dfree_valid && s_dfree_ready);
  assign return_cell   = s_pbfree_valid ? s_pbfree_data : s_dfree_data;

  dn_ram_1r1w #(
      .DEPTH(CELLS),
      .WIDTH(OWNER_W)
  ) u_owner_ram (
      .clk    (clk),
      .wr_en  (owner_wr_en),
      .wr_addr(alloc_cell),
      .wr_data(owner_wr_data),
      .rd_en  (return_take),
      .rd_addr(return_cell[CELL_AW-1:0]),
      .rd_data(owner_rd_data)
  );

  assign dec_return_rd_en = f1_valid_reg;
  assign dec_return_rd_addr = owner_rd_data[SLOT_AW-1:0];

  // A return to the slot written last cycle reads the old count, so take the
  // written value instead.
  assign f2_dec_value       = ((last_valid_reg && (last_cslot_reg == f2_cslot_reg)) ?
                              last_value_reg : dec_return_rd_data) + 1'b1;
  assign dec_wr_en = init_busy_reg || f2_dec;
  assign dec_wr_addr = init_busy_reg ? init_addr_reg : f2_cslot_reg;
  assign dec_wr_data = init_busy_reg ? {COUNT_W{1'b0}} : f2_dec_value;

  always @(posedge clk) begin
    if (rst) begin
      f1_valid_reg   <= 1'b0;
      f2_valid_reg   <= 1'b0;
      last_valid_reg <= 1'b0;
    end else begin
      f1_valid_reg   <= return_take;
      f2_valid_reg   <= f1_valid_reg;
      last_valid_reg <= f2_dec;
    end
  end

  always @(posedge clk) begin
    f1_cell_reg    <= return_cell[CELL_AW-1:0];
    f2_cell_reg    <= f1_cell_reg;
    f2_class_reg   <= f1_class;
    f2_cslot_reg   <= owner_rd_data[SLOT_AW-1:0];
    last_cslot_reg <= f2_cslot_reg;
    last_value_reg <= f2_dec_value;
  end

  // ==========================================================================
  // Class and shared pool counts
  // ==========================================================================
  // Apply the return first, then the grant, so that a grant and a return in
  // one class in one cycle move the shared count by the true amount. A return
  // leaves one more cell of reserve when the class is at or under it.
  wire [    COUNT_W-1:0] f2_reserve = f2_is_resp ? RESP_RESERVE[COUNT_W-1:0] : CLASS_RESERVE[COUNT_W-1:0];
  wire [COUNT_W-1:0] f2_used = f2_is_resp ? used_reg[RESP_CLASS] : used_reg[{1'b0, f2_class_reg[2:0]}];
  wire f2_shared = f2_valid_reg && (f2_used > f2_reserve);
  reg [NUM_CLASS-1:0] f2_select;
  reg [COUNT_W-1:0] grant_under;
  wire [COUNT_W-1:0] grant_shared;

  always @(*) begin
    grant_under = {COUNT_W{1'b0}};
    for (k = 0; k < NUM_CLASS; k = k + 1) begin
      f2_select[k] = f2_valid_reg && (f2_index == k[3:0]);
      grant_under  = grant_under | ((class_under[k] +
                                    {{(COUNT_W - 1) {1'b0}}, (f2_select[k] && (used_reg[k] <= class_reserve[k]))}) &
                                    {COUNT_W{grant_select_reg[k]}});
    end
  end

  assign grant_shared = (grant_valid_reg && (grant_cells_reg > grant_under)) ?
                        grant_cells_reg - grant_under : {COUNT_W{1'b0}};

  always @(posedge clk) begin
    if (rst) begin
      for (k = 0; k < NUM_CLASS; k = k + 1) begin
        used_reg[k] <= {COUNT_W{1'b0}};
      end
      shared_reg <= {COUNT_W{1'b0}};
    end else begin
      for (k = 0; k < NUM_CLASS; k = k + 1) begin
        used_reg[k] <= used_reg[k] +
                       ((grant_valid_reg && grant_select_reg[k]) ? grant_cells_reg : {COUNT_W{1'b0}}) -
                       {{(COUNT_W - 1) {1'b0}}, f2_select[k]};
      end
      shared_reg <= shared_reg + grant_shared - {{(COUNT_W - 1) {1'b0}}, f2_shared};
    end
  end

  // ==========================================================================
  // Free list
  // ==========================================================================
  dn_cell_alloc #(
      .CELLS(CELLS)
  ) u_cell_alloc (
      .clk        (clk),
      .rst        (rst),
      .init_done  (alloc_init_done),
      .alloc_valid(alloc_request),
      .alloc_ready(alloc_available),
      .alloc_cell (alloc_cell),
      .free_valid (f2_valid_reg),
      .free_cell  (f2_cell_reg),
      // The list count is read only by the bound checker.
      // slang lint_off empty-output-connection
      /* verilator lint_off PINCONNECTEMPTY */
      .free_count ()
      /* verilator lint_on PINCONNECTEMPTY */
      // slang lint_on empty-output-connection
  );

endmodule
