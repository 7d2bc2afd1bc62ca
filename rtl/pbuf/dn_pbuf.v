// ----------------------------------------------------------------------------
// dn_pbuf.v
// Payload buffer banks, row skid and admission
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_pbuf #(
    parameter CELLS         = `DN_CELLS,
    parameter CSLOTS        = `DN_CSLOTS,
    parameter CLASS_RESERVE = 16,
    parameter RESP_RESERVE  = 64,
    parameter RESP_LIMIT    = 192,
    parameter SKID_DEPTH    = 32
) (
    input  wire                 clk,
    input  wire                 rst,
    input  wire [`DN_CFG_W-1:0] cfg,
    output wire                 init_done,

    // payload row writes from the DMA engine
    input  wire                  s_prow_valid,
    input  wire [`DN_PROW_W-1:0] s_prow_data,

    // payload row reads from the builder
    output wire                  frame_room,
    input  wire                  s_pbrd_valid,
    output wire                  s_pbrd_ready,
    input  wire [`DN_PBRD_W-1:0] s_pbrd_data,
    output wire                  m_pbrd_rsp_valid,
    output wire [`DN_DATA_W-1:0] m_pbrd_rsp_data,

    // cells returned by the builder
    input wire                  s_pbfree_valid,
    input wire [`DN_CELL_W-1:0] s_pbfree_data,

    // cell requests from the scheduler
    input  wire                      s_alloc_valid,
    output wire                      s_alloc_ready,
    input  wire [   `DN_ALLOC_W-1:0] s_alloc_data,
    output wire                      m_alloc_rsp_valid,
    output wire [`DN_ALLOCRSP_W-1:0] m_alloc_rsp_data,

    // cells of discarded packets from the scheduler
    input  wire                  s_dfree_valid,
    output wire                  s_dfree_ready,
    input  wire [`DN_CELL_W-1:0] s_dfree_data,

    // classes with room for a full packet, to the scheduler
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

  localparam CELL_AW = clog2(CELLS);
  localparam ROW_W = CELL_AW + 1;
  localparam SKID_AW = clog2(SKID_DEPTH);
  localparam BANK_ODD = 1;
  localparam FRAME_ROWS = `DN_PKT_MAX_CELLS;
  localparam FRAME_LIMIT = (SKID_DEPTH > FRAME_ROWS) ? SKID_DEPTH - 1 - FRAME_ROWS : 0;

  // ==========================================================================
  // Admission
  // ==========================================================================
  wire admit_init_done;

  dn_pbuf_admit #(
      .CELLS        (CELLS),
      .CSLOTS       (CSLOTS),
      .CLASS_RESERVE(CLASS_RESERVE),
      .RESP_RESERVE (RESP_RESERVE),
      .RESP_LIMIT   (RESP_LIMIT)
  ) u_admit (
      .clk              (clk),
      .rst              (rst),
      .cfg              (cfg),
      .init_done        (admit_init_done),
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

  assign init_done = admit_init_done;

  // ==========================================================================
  // Row write skid, one queue per bank
  // ==========================================================================
  // A row write is a notice, so it always lands here. It goes straight to its
  // bank unless the reader holds that bank or older writes wait for it, and
  // then it queues behind them. A taken read always wins its bank, which keeps
  // the read latency fixed.
  //
  // A full skid that is about to take one more write refuses the read for
  // that cycle, and its bank drains one entry instead. Ready looks only at the
  // skid counts and the registered write, not at the read address, to keep
  // it off the builder's row address path.
  wire    [     ROW_W-1:0] write_row = s_prow_data[ROW_W-1:0];
  wire                     write_bank = write_row[0];
  wire    [     ROW_W-1:0] read_row = s_pbrd_data[ROW_W-1:0];
  wire                     read_take;
  wire                     read_bank = read_row[0];
  wire                     skid_block;

  reg     [     ROW_W-1:0] skid_row_reg                                [0:2*SKID_DEPTH-1];
  // Each bank's queue data is one packed word of all its entries. Synthesis
  // builds an unpacked array written by index as a memory, and these are too
  // large for that but are read in the cycle they are picked, so they stay in
  // flops.
  reg     [SKID_DEPTH*`DN_DATA_W-1:0] skid_even_data_reg;
  reg     [SKID_DEPTH*`DN_DATA_W-1:0] skid_odd_data_reg;
  reg     [   SKID_AW-1:0] skid_head_reg                               [             0:1];
  reg     [   SKID_AW-1:0] skid_tail_reg                               [             0:1];
  reg     [     SKID_AW:0] skid_count_reg                              [             0:1];

  reg                      bank_en                                     [             0:1];
  reg                      bank_we                                     [             0:1];
  reg     [   CELL_AW-1:0] bank_addr                                   [             0:1];
  reg     [`DN_DATA_W-1:0] bank_wdata                                  [             0:1];
  wire    [`DN_DATA_W-1:0] bank_rdata                                  [             0:1];
  reg                      skid_pop                                    [             0:1];
  reg                      skid_push                                   [             0:1];

  integer                  b;

  // Frame start room
  // A skid gains an entry only in a cycle in which a taken read holds its
  // bank, and a frame reads at most FRAME_ROWS rows of each bank. The builder
  // starts a frame's row reads only while both skids hold at most FRAME_LIMIT
  // entries, so no skid passes SKID_DEPTH - 1, and no read is ever refused.
  localparam [SKID_AW:0] START_LIMIT = FRAME_LIMIT;

  assign frame_room = (SKID_DEPTH > FRAME_ROWS) &&
                      (skid_count_reg[0] <= START_LIMIT) &&
                      (skid_count_reg[1] <= START_LIMIT);

  // Read refusal on a full skid, which a builder that honours frame_room
  // never meets.
  assign skid_block   = s_prow_valid &&
                        (skid_count_reg[write_bank] == SKID_DEPTH[SKID_AW:0]);
  assign s_pbrd_ready = admit_init_done && !skid_block;
  assign read_take    = s_pbrd_valid && s_pbrd_ready;

  always @(*) begin
    for (b = 0; b < 2; b = b + 1) begin
      skid_pop[b]   = 1'b0;
      skid_push[b]  = 1'b0;
      bank_en[b]    = 1'b0;
      bank_we[b]    = 1'b0;
      bank_addr[b]  = {CELL_AW{1'b0}};
      bank_wdata[b] = s_prow_data[`DN_PROW_DATA];
      if (read_take && (read_bank == b[0])) begin
        bank_en[b]   = 1'b1;
        bank_addr[b] = read_row[ROW_W-1:1];
        skid_push[b] = s_prow_valid && (write_bank == b[0]);
      end else if (skid_count_reg[b] != {(SKID_AW + 1) {1'b0}}) begin
        bank_en[b]    = 1'b1;
        bank_we[b]    = 1'b1;
        bank_addr[b]  = skid_row_reg[{b[0], skid_head_reg[b]}][ROW_W-1:1];
        bank_wdata[b] = b[0] ? skid_odd_data_reg[skid_head_reg[b]*`DN_DATA_W+:`DN_DATA_W] :
                                 skid_even_data_reg[skid_head_reg[b]*`DN_DATA_W+:`DN_DATA_W];
        skid_pop[b]   = 1'b1;
        skid_push[b]  = s_prow_valid && (write_bank == b[0]);
      end else if (s_prow_valid && (write_bank == b[0])) begin
        bank_en[b]   = 1'b1;
        bank_we[b]   = 1'b1;
        bank_addr[b] = write_row[ROW_W-1:1];
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      for (b = 0; b < 2; b = b + 1) begin
        skid_head_reg[b]  <= {SKID_AW{1'b0}};
        skid_tail_reg[b]  <= {SKID_AW{1'b0}};
        skid_count_reg[b] <= {(SKID_AW + 1) {1'b0}};
      end
    end else begin
      for (b = 0; b < 2; b = b + 1) begin
        if (skid_pop[b]) begin
          skid_head_reg[b] <= skid_head_reg[b] + 1'b1;
        end
        if (skid_push[b]) begin
          skid_tail_reg[b] <= skid_tail_reg[b] + 1'b1;
        end
        skid_count_reg[b] <= skid_count_reg[b] + {{SKID_AW{1'b0}}, skid_push[b]} -
                             {{SKID_AW{1'b0}}, skid_pop[b]};
      end
    end
  end

  always @(posedge clk) begin
    for (b = 0; b < 2; b = b + 1) begin
      if (skid_push[b]) begin
        skid_row_reg[{b[0], skid_tail_reg[b]}] <= write_row;
      end
    end
    if (skid_push[0]) begin
      skid_even_data_reg[skid_tail_reg[0]*`DN_DATA_W+:`DN_DATA_W] <= s_prow_data[`DN_PROW_DATA];
    end
    if (skid_push[1]) begin
      skid_odd_data_reg[skid_tail_reg[1]*`DN_DATA_W+:`DN_DATA_W] <= s_prow_data[`DN_PROW_DATA];
    end
  end

  // ==========================================================================
  // Row banks
  // ==========================================================================
  genvar g;

  generate
    for (g = 0; g < 2; g = g + 1) begin : g_bank
      dn_ram_sp #(
          .DEPTH(CELLS),
          .WIDTH(`DN_DATA_W)
      ) u_bank (
          .clk  (clk),
          .en   (bank_en[g]),
          .we   (bank_we[g]),
          .addr (bank_addr[g]),
          .wdata(bank_wdata[g]),
          .rdata(bank_rdata[g])
      );
    end
  endgenerate

  // ==========================================================================
  // Read pipeline
  // ==========================================================================
  // A read of a row that still waits in a skid, or arrives in the same cycle,
  // takes the waiting data instead of the stale bank word. Only the match is
  // found in the read cycle, and the data is picked a cycle later. The entry
  // stays put until then, because the read holds its bank and so nothing
  // leaves that skid.
  reg                      forward_hit;
  reg                      forward_write;
  reg     [   SKID_AW-1:0] forward_entry;
  reg     [   SKID_AW-1:0] skid_entry;
  reg                      rd1_valid_reg;
  reg                      rd1_bank_reg;
  reg                      rd1_forward_reg;
  reg                      rd1_write_reg;
  reg     [   SKID_AW-1:0] rd1_entry_reg;
  reg     [`DN_DATA_W-1:0] rd1_write_data_reg;
  reg     [`DN_DATA_W-1:0] rd1_forward_data;
  reg                      rd2_valid_reg;
  reg     [`DN_DATA_W-1:0] rd2_data_reg;
  integer                  e;

  always @(*) begin
    forward_hit   = 1'b0;
    forward_write = 1'b0;
    forward_entry = {SKID_AW{1'b0}};
    skid_entry    = {SKID_AW{1'b0}};
    for (e = 0; e < SKID_DEPTH; e = e + 1) begin
      skid_entry = skid_head_reg[read_bank] + e[SKID_AW-1:0];
      if ((e[SKID_AW:0] < skid_count_reg[read_bank]) &&
          (skid_row_reg[{read_bank, skid_entry}] == read_row)) begin
        forward_hit   = 1'b1;
        forward_entry = skid_entry;
      end
    end
    if (s_prow_valid && (write_row == read_row)) begin
      forward_hit   = 1'b1;
      forward_write = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      rd1_valid_reg <= 1'b0;
      rd2_valid_reg <= 1'b0;
    end else begin
      rd1_valid_reg <= read_take;
      rd2_valid_reg <= rd1_valid_reg;
    end
  end

  always @(*) begin
    if (rd1_write_reg) begin
      rd1_forward_data = rd1_write_data_reg;
    end else if (rd1_bank_reg == BANK_ODD[0]) begin
      rd1_forward_data = skid_odd_data_reg[rd1_entry_reg*`DN_DATA_W+:`DN_DATA_W];
    end else begin
      rd1_forward_data = skid_even_data_reg[rd1_entry_reg*`DN_DATA_W+:`DN_DATA_W];
    end
  end

  always @(posedge clk) begin
    rd1_bank_reg       <= read_bank;
    rd1_forward_reg    <= forward_hit;
    rd1_write_reg      <= forward_write;
    rd1_entry_reg      <= forward_entry;
    rd1_write_data_reg <= s_prow_data[`DN_PROW_DATA];
    rd2_data_reg       <= rd1_forward_reg ? rd1_forward_data :
                          (rd1_bank_reg == BANK_ODD[0]) ? bank_rdata[1] : bank_rdata[0];
  end

  assign m_pbrd_rsp_valid = rd2_valid_reg;
  assign m_pbrd_rsp_data  = rd2_data_reg;

endmodule
