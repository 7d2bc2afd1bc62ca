// ----------------------------------------------------------------------------
// dn_pbuf_formal.sv
// Proof harness for cell admission at reduced size
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_pbuf_formal #(
    parameter int CELLS         = 12,
    parameter int CSLOTS        = 2,
    parameter int CLASS_RESERVE = 1,
    parameter int RESP_RESERVE  = 2,
    parameter int RESP_LIMIT    = 4,
    parameter int REQUEST_CELLS = 18,
    parameter int DECIDE_WAIT   = 2
) (
    input logic                   clk,
    input logic                   s_alloc_valid,
    input logic [`DN_ALLOC_W-1:0] s_alloc_data,
    input logic                   s_pbfree_valid,
    input logic [ `DN_CELL_W-1:0] s_pbfree_data,
    input logic                   s_dfree_valid,
    input logic [ `DN_CELL_W-1:0] s_dfree_data
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam int SHARED = CELLS - 8 * CLASS_RESERVE - RESP_RESERVE;
  localparam int NUM_CLASS = 9;
  localparam int RESP = 8;
  localparam int SLOT_W = $clog2(CSLOTS);
  localparam int COUNT_W = $clog2(CELLS + 1);
  localparam int AGE_W = $clog2(DECIDE_WAIT + REQUEST_CELLS + 2);

  // ==========================================================================
  // Reset and configuration
  // ==========================================================================
  logic rst = 1'b1;

  always_ff @(posedge clk) begin
    rst <= 1'b0;
  end

  // Unset registers that hold their value, so the solver picks one
  // configuration for the whole trace.
  logic [9:0] cap;
  logic [7:0] pass_limit;
  logic [9:0] limit[8];

  always_ff @(posedge clk) begin
    cap        <= cap;
    pass_limit <= pass_limit;
    for (int c = 0; c < 8; c++) limit[c] <= limit[c];
  end

  logic [`DN_CFG_W-1:0] cfg;

  always_comb begin
    cfg                      = '0;
    cfg[`DN_CFG_QP_CELL_CAP] = cap;
    cfg[`DN_CFG_PASS_LIMIT]  = pass_limit;
    for (int c = 0; c < 8; c++) cfg[816+10*c+:10] = limit[c];
  end

  // ==========================================================================
  // Design
  // ==========================================================================
  logic                      init_done;
  logic                      s_alloc_ready;
  logic                      m_alloc_rsp_valid;
  logic [`DN_ALLOCRSP_W-1:0] m_alloc_rsp_data;
  logic                      s_dfree_ready;
  logic [     NUM_CLASS-1:0] class_room;

  dn_pbuf_admit #(
      .CELLS        (CELLS),
      .CSLOTS       (CSLOTS),
      .CLASS_RESERVE(CLASS_RESERVE),
      .RESP_RESERVE (RESP_RESERVE),
      .RESP_LIMIT   (RESP_LIMIT)
  ) dut (
      .clk              (clk),
      .rst              (rst),
      .cfg              (cfg),
      .init_done        (init_done),
      .s_alloc_valid    (s_alloc_valid),
      .s_alloc_ready    (s_alloc_ready),
      .s_alloc_data     (s_alloc_data),
      .m_alloc_rsp_valid(m_alloc_rsp_valid),
      .m_alloc_rsp_data (m_alloc_rsp_data),
      .s_pbfree_valid   (s_pbfree_valid),
      .s_pbfree_data    (s_pbfree_data),
      .s_dfree_valid    (s_dfree_valid),
      .s_dfree_ready    (s_dfree_ready),
      .s_dfree_data     (s_dfree_data),
      .class_room       (class_room)
  );

  // ==========================================================================
  // Client behaviour
  // ==========================================================================
  logic [      CELLS-1:0] held;
  logic                   pbfree_held;
  logic                   dfree_held;
  logic                   last_alloc_wait = 1'b0;
  logic [`DN_ALLOC_W-1:0] last_alloc_data;
  logic                   last_dfree_wait = 1'b0;
  logic [ `DN_CELL_W-1:0] last_dfree_data;

  always_ff @(posedge clk) begin
    last_alloc_wait <= !rst && s_alloc_valid && !s_alloc_ready;
    last_alloc_data <= s_alloc_data;
    last_dfree_wait <= !rst && s_dfree_valid && !s_dfree_ready;
    last_dfree_data <= s_dfree_data;
  end

  always_comb begin
    pbfree_held = 1'b0;
    dfree_held  = 1'b0;
    for (int k = 0; k < CELLS; k++) begin
      if (held[k] && int'(s_pbfree_data) == k) pbfree_held = 1'b1;
      if (held[k] && int'(s_dfree_data) == k) dfree_held = 1'b1;
    end
  end

  always_comb begin
    if (!rst) begin
      if (last_alloc_wait) assume (s_alloc_valid && s_alloc_data == last_alloc_data);
      if (last_dfree_wait) assume (s_dfree_valid && s_dfree_data == last_dfree_data);
      if (s_alloc_valid) begin
        assume (s_alloc_data[`DN_ALLOC_CLASS] <= `DN_CLASS_RESP);
        assume (s_alloc_data[`DN_ALLOC_CSLOT] < CSLOTS);
        assume (s_alloc_data[`DN_ALLOC_WITHDRAW] ||
                (s_alloc_data[`DN_ALLOC_CELLS] >= 1 && s_alloc_data[`DN_ALLOC_CELLS] <= REQUEST_CELLS));
      end
      if (s_pbfree_valid) assume (pbfree_held);
      if (s_dfree_valid) assume (dfree_held);
      if (s_pbfree_valid && s_dfree_valid) assume (s_pbfree_data != s_dfree_data);
    end else begin
      assume (!s_pbfree_valid && !s_dfree_valid);
    end
  end

  // ==========================================================================
  // Requests waiting for their answer
  // ==========================================================================
  // Answers come in request order, and a request can be taken in the cycle
  // before the answer to the one ahead of it, so two can be open.
  logic [`DN_ALLOC_W-1:0] open_data [2];
  logic [      AGE_W-1:0] open_age  [2];
  logic [            1:0] open_count;
  wire                    request_take = !rst && s_alloc_valid && s_alloc_ready &&
                                         !s_alloc_data[`DN_ALLOC_WITHDRAW];
  wire                    answer = m_alloc_rsp_valid && open_count != 2'd0;

  always_ff @(posedge clk) begin
    if (rst) begin
      open_count <= '0;
    end else begin
      open_count <= open_count + 2'(request_take) - 2'(answer);
      if (answer) begin
        open_data[0] <= open_data[1];
        open_age[0]  <= open_age[1] + 1'b1;
      end else begin
        open_age[0] <= open_age[0] + 1'b1;
      end
      open_age[1] <= open_age[1] + 1'b1;
      if (request_take) begin
        if (open_count == 2'd0 || (open_count == 2'd1 && answer)) begin
          open_data[0] <= s_alloc_data;
          open_age[0]  <= '0;
        end else begin
          open_data[1] <= s_alloc_data;
          open_age[1]  <= '0;
        end
      end
    end
  end

  wire [4:0] open_cells = open_data[0][`DN_ALLOC_CELLS];

  // ==========================================================================
  // Cells held by the clients
  // ==========================================================================
  logic [      CELLS-1:0] granted;
  logic                   granted_twice;
  logic                   granted_outside;
  logic [            3:0] owner_class     [CELLS];
  logic [     SLOT_W-1:0] owner_slot      [CELLS];
  logic [ `DN_CELL_W-1:0] grant_cell;
  wire                    grant = answer && m_alloc_rsp_data[`DN_ALLOCRSP_GRANT];

  always_comb begin
    granted         = '0;
    granted_twice   = 1'b0;
    granted_outside = 1'b0;
    for (int n = 0; n < REQUEST_CELLS; n++) begin
      grant_cell = m_alloc_rsp_data[21+9*n+:9];
      if (grant && n < int'(m_alloc_rsp_data[`DN_ALLOCRSP_COUNT])) begin
        if (int'(grant_cell) >= CELLS) granted_outside = 1'b1;
        for (int k = 0; k < CELLS; k++) begin
          if (int'(grant_cell) == k) begin
            granted_twice |= granted[k];
            granted[k] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      held <= '0;
    end else begin
      for (int n = 0; n < CELLS; n++) begin
        if (granted[n]) begin
          held[n]        <= 1'b1;
          owner_class[n] <= m_alloc_rsp_data[`DN_ALLOCRSP_CLASS];
          owner_slot[n]  <= SLOT_W'(m_alloc_rsp_data[`DN_ALLOCRSP_CSLOT]);
        end else if ((s_pbfree_valid && s_pbfree_data == n) ||
                     (s_dfree_valid && s_dfree_ready && s_dfree_data == n)) begin
          held[n] <= 1'b0;
        end
      end
    end
  end

  logic [COUNT_W-1:0] slot_held [CSLOTS];
  logic [COUNT_W-1:0] class_held[NUM_CLASS];
  logic [COUNT_W-1:0] request_held;
  int                 over;

  always_comb begin
    for (int q = 0; q < CSLOTS; q++) slot_held[q] = '0;
    for (int c = 0; c < NUM_CLASS; c++) class_held[c] = '0;
    request_held = '0;
    for (int n = 0; n < CELLS; n++) begin
      if (held[n]) begin
        for (int c = 0; c < NUM_CLASS; c++) begin
          if (owner_class[n] == c) class_held[c] += 1'b1;
        end
        if (owner_class[n] != `DN_CLASS_RESP) begin
          request_held += 1'b1;
          for (int q = 0; q < CSLOTS; q++) begin
            if (owner_slot[n] == q) slot_held[q] += 1'b1;
          end
        end
      end
    end
    over = 0;
    for (int c = 0; c < NUM_CLASS; c++) begin
      if (int'(class_held[c]) > ((c == RESP) ? RESP_RESERVE : CLASS_RESERVE)) begin
        over += int'(class_held[c]) - ((c == RESP) ? RESP_RESERVE : CLASS_RESERVE);
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  wire checking = !rst && init_done;

  always_comb begin
    if (checking) begin
      // conservation
      answer_expected : assert (!m_alloc_rsp_valid || open_count != 2'd0);
      answer_in_order : assert (!answer ||
          (m_alloc_rsp_data[`DN_ALLOCRSP_CLASS] == open_data[0][`DN_ALLOC_CLASS] &&
           m_alloc_rsp_data[`DN_ALLOCRSP_CSLOT] == open_data[0][`DN_ALLOC_CSLOT] &&
           m_alloc_rsp_data[`DN_ALLOCRSP_COUNT] == open_cells));
      // A refusal is due DECIDE_WAIT cycles after its request, a grant one
      // cycle later for each cell.
      answer_in_time : assert (open_count == 2'd0 || int'(open_age[0]) < DECIDE_WAIT + int'(open_cells));
      two_open_at_most : assert (open_count != 2'd3);
      grant_in_range : assert (!granted_outside);
      grant_distinct : assert (!granted_twice);
      grant_only_free : assert ((granted & held) == '0);

      // caps and reserves
      resp_reserve_intact : assert (int'(request_held) <= CELLS - RESP_RESERVE);
      shared_within_pool : assert (over <= SHARED);
      resp_within_limit : assert (int'(class_held[RESP]) <= RESP_LIMIT);
    end
  end

  for (genvar c = 0; c < 8; c++) begin : g_class
    always_comb begin
      if (checking) class_within_limit : assert (int'(class_held[c]) <= int'(limit[c]));
    end
  end

  for (genvar q = 0; q < CSLOTS; q++) begin : g_slot
    always_comb begin
      if (checking) slot_within_cap : assert (int'(slot_held[q]) <= int'(cap));
    end
  end

endmodule
