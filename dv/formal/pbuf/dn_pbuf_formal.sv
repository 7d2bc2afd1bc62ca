// ----------------------------------------------------------------------------
// dn_pbuf_formal.sv
// Proof harness for cell admission at reduced size
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_pbuf_formal (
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
  localparam int CELLS = 12;
  localparam int CSLOTS = 2;
  localparam int CLASS_RESERVE = 1;
  localparam int RESP_RESERVE = 2;
  localparam int RESP_LIMIT = 4;
  localparam int SHARED = CELLS - 8 * CLASS_RESERVE - RESP_RESERVE;
  localparam int NUM_CLASS = 9;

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
      .s_dfree_data     (s_dfree_data)
  );

  // ==========================================================================
  // Client behaviour
  // ==========================================================================
  logic [      CELLS-1:0] held = '0;
  logic [      CELLS-1:0] granted;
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
    if (!rst) begin
      if (last_alloc_wait) assume (s_alloc_valid && s_alloc_data == last_alloc_data);
      if (last_dfree_wait) assume (s_dfree_valid && s_dfree_data == last_dfree_data);
      if (s_alloc_valid) begin
        assume (s_alloc_data[`DN_ALLOC_CLASS] <= `DN_CLASS_RESP);
        assume (s_alloc_data[`DN_ALLOC_CSLOT] < CSLOTS);
        assume (s_alloc_data[`DN_ALLOC_WITHDRAW] ||
                (s_alloc_data[`DN_ALLOC_CELLS] >= 1 && s_alloc_data[`DN_ALLOC_CELLS] <= 18));
      end
      if (s_pbfree_valid) assume (s_pbfree_data < CELLS && held[s_pbfree_data[3:0]]);
      if (s_dfree_valid) assume (s_dfree_data < CELLS && held[s_dfree_data[3:0]]);
      if (s_pbfree_valid && s_dfree_valid) assume (s_pbfree_data != s_dfree_data);
    end else begin
      assume (!s_pbfree_valid && !s_dfree_valid);
    end
  end

  // ==========================================================================
  // Observed holdings
  // ==========================================================================
  logic [      3:0] owner_class[CELLS];
  logic [CELLS-1:0] owner_slot;
  int               rsp_count;

  always_comb begin
    granted   = '0;
    rsp_count = int'(m_alloc_rsp_data[`DN_ALLOCRSP_COUNT]);
    if (m_alloc_rsp_valid && m_alloc_rsp_data[`DN_ALLOCRSP_GRANT]) begin
      for (int n = 0; n < 18; n++) begin
        if (n < rsp_count) granted[m_alloc_rsp_data[21+9*n+:4]] = 1'b1;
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
          owner_slot[n]  <= m_alloc_rsp_data[`DN_ALLOCRSP_CSLOT] != 0;
        end else if ((s_pbfree_valid && s_pbfree_data == n) ||
                     (s_dfree_valid && s_dfree_ready && s_dfree_data == n)) begin
          held[n] <= 1'b0;
        end
      end
    end
  end

  logic [CSLOTS-1:0][5:0] slot_held;
  logic [5:0] class_held[NUM_CLASS];

  always_comb begin
    for (int q = 0; q < CSLOTS; q++) slot_held[q] = '0;
    for (int c = 0; c < NUM_CLASS; c++) class_held[c] = '0;
    for (int n = 0; n < CELLS; n++) begin
      for (int c = 0; c < NUM_CLASS; c++) begin
        if (held[n] && owner_class[n] == c) class_held[c] = class_held[c] + 1'b1;
      end
      for (int q = 0; q < CSLOTS; q++) begin
        if (held[n] && owner_class[n] != `DN_CLASS_RESP && owner_slot[n] == (q != 0))
          slot_held[q] = slot_held[q] + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  int admitted;
  int over;

  always_comb begin
    admitted = 0;
    over     = 0;
    for (int c = 0; c < NUM_CLASS; c++) begin
      admitted += int'(dut.used_reg[c]);
      if (int'(dut.used_reg[c]) > ((c == 8) ? RESP_RESERVE : CLASS_RESERVE)) begin
        over += int'(dut.used_reg[c]) - ((c == 8) ? RESP_RESERVE : CLASS_RESERVE);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst && init_done) begin
      // cells conserved
      assert (int'(dut.u_cell_alloc.free_count) + admitted +
              (dut.grant_valid_reg ? int'(dut.grant_cells_reg) : 0) == CELLS + int'(dut.pop_left_reg));
      // a grant reaches the class counts before the next decision
      assert (!(dut.grant_valid_reg && dut.s1_valid_reg));
      // a cell is granted only while it is free
      assert ((granted & held) == '0);
      // reserves intact
      assert (over <= SHARED);
      assert (int'(dut.shared_reg) == over);
      // no class over its limit
      for (int c = 0; c < 8; c++) assert (int'(dut.used_reg[c]) <= int'(limit[c]));
      assert (int'(dut.used_reg[8]) <= RESP_LIMIT);
      for (int c = 0; c < NUM_CLASS; c++) assert (int'(class_held[c]) <= int'(dut.used_reg[c]));
      // an empty class or pool holds no request for its waiter
      assert (!(dut.s1_valid_reg && dut.s1_used == '0 && dut.s1_held));
      assert (!(dut.s1_valid_reg && dut.shared_reg == '0 && dut.s1_pool_held));
      // no slot over its cap
      for (int q = 0; q < CSLOTS; q++) assert (int'(slot_held[q]) <= int'(cap));
    end
  end

endmodule
