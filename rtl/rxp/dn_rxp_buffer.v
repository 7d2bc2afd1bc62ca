// ----------------------------------------------------------------------------
// dn_rxp_buffer.v
// RX packet buffer banks, cell lists and row readers
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_rxp_buffer (
    input wire clk,
    input wire rst,
    input wire enable,

    // row write from intake
    input  wire                     s_row_valid,
    output wire                     s_row_ready,
    input  wire [`DN_RX_CELL_W-1:0] s_row_cell,
    input  wire [              1:0] s_row_slot,
    input  wire [   `DN_DATA_W-1:0] s_row_data,

    // cell list of a stored frame
    input wire                                      s_list_valid,
    input wire [                  `DN_RX_PID_W-1:0] s_list_pid,
    input wire [`DN_RX_PKT_CELLS*`DN_RX_CELL_W-1:0] s_list_cells,

    // responder row reads
    input  wire                  s_rxrd_resp_valid,
    output wire                  s_rxrd_resp_ready,
    input  wire [`DN_RXRD_W-1:0] s_rxrd_resp_data,
    output reg                   m_rxrd_resp_rsp_valid,
    output reg  [`DN_DATA_W-1:0] m_rxrd_resp_rsp_data,

    // reliability row reads
    input  wire                  s_rxrd_rel_valid,
    output wire                  s_rxrd_rel_ready,
    input  wire [`DN_RXRD_W-1:0] s_rxrd_rel_data,
    output reg                   m_rxrd_rel_rsp_valid,
    output reg  [`DN_DATA_W-1:0] m_rxrd_rel_rsp_data
);

  localparam LIST_W = `DN_RX_PKT_CELLS * `DN_RX_CELL_W;
  localparam BANK_DEPTH = `DN_RX_CELLS * `DN_RX_CELL_ROWS / 2;
  localparam BANK_W = `DN_RX_CELL_W + 1;

  // ==========================================================================
  // Read arbitration
  // ==========================================================================
  // One row is read a cycle, and reliability's reads go first. They place
  // READ responses, which have a latency bound, and come no faster than
  // response rows arrive, so the responder takes the cycles left over.
  //
  // A row taken from the intake is written in the next cycle, while a read
  // granted now is in stage 2, so no read is granted on that row's bank. The
  // intake then never waits for the buffer, and a frame's beats are not held
  // at the receive port while the responder drains a backlog of rows.
  wire intake_bank = s_row_slot[0];
  wire resp_open = s_rxrd_resp_valid &
                   ~(s_row_valid & (s_rxrd_resp_data[`DN_RXRD_BANK] == intake_bank));
  wire rel_open = s_rxrd_rel_valid &
                  ~(s_row_valid & (s_rxrd_rel_data[`DN_RXRD_BANK] == intake_bank));

  wire grant_rel = enable & rel_open;
  wire grant_resp = enable & resp_open & ~rel_open;

  assign s_rxrd_resp_ready = grant_resp;
  assign s_rxrd_rel_ready  = grant_rel;

  wire [`DN_RXRD_W-1:0] read_request = grant_rel ? s_rxrd_rel_data : s_rxrd_resp_data;

  // ==========================================================================
  // Stage 1: cell list
  // ==========================================================================
  wire [LIST_W-1:0] list_data;

  dn_ram_1r1w #(
      .DEPTH(`DN_RX_CELLS),
      .WIDTH(LIST_W)
  ) u_list_ram (
      .clk    (clk),
      .wr_en  (s_list_valid),
      .wr_addr(s_list_pid),
      .wr_data(s_list_cells),
      .rd_en  (grant_resp | grant_rel),
      .rd_addr(read_request[`DN_RXRD_PID]),
      .rd_data(list_data)
  );

  reg       list_valid_reg;
  reg       list_rel_reg;
  reg [5:0] list_row_reg;

  always @(posedge clk) begin
    if (rst) begin
      list_valid_reg <= 1'b0;
    end else begin
      list_valid_reg <= grant_resp | grant_rel;
    end
  end

  always @(posedge clk) begin
    list_rel_reg <= grant_rel;
    list_row_reg <= read_request[`DN_RXRD_ROW];
  end

  // ==========================================================================
  // Stage 2: bank read and row write
  // ==========================================================================
  // Padded to every value of the cell index, so no select runs past the end
  wire [16*`DN_RX_CELL_W-1:0] list_padded = {{(16 * `DN_RX_CELL_W - LIST_W) {1'b0}}, list_data};
  wire [`DN_RX_CELL_W-1:0] read_cell = list_padded[list_row_reg[5:2]*`DN_RX_CELL_W+:`DN_RX_CELL_W];
  wire read_bank = list_row_reg[0];
  wire [BANK_W-1:0] read_address = {read_cell, list_row_reg[1]};

  reg hold_valid_reg;
  reg [`DN_RX_CELL_W-1:0] hold_cell_reg;
  reg hold_half_reg;
  reg hold_bank_reg;
  reg [`DN_DATA_W-1:0] hold_data_reg;

  assign s_row_ready = 1'b1;

  always @(posedge clk) begin
    if (rst) begin
      hold_valid_reg <= 1'b0;
    end else begin
      hold_valid_reg <= s_row_valid;
    end
  end

  always @(posedge clk) begin
    if (s_row_valid) begin
      hold_cell_reg <= s_row_cell;
      hold_half_reg <= s_row_slot[1];
      hold_bank_reg <= s_row_slot[0];
      hold_data_reg <= s_row_data;
    end
  end

  wire [`DN_DATA_W-1:0] even_rdata;
  wire [`DN_DATA_W-1:0] odd_rdata;
  wire                  even_read = list_valid_reg & ~read_bank;
  wire                  odd_read = list_valid_reg & read_bank;
  wire                  even_write = hold_valid_reg & ~hold_bank_reg;
  wire                  odd_write = hold_valid_reg & hold_bank_reg;
  wire [    BANK_W-1:0] write_address = {hold_cell_reg, hold_half_reg};

  dn_ram_sp #(
      .DEPTH(BANK_DEPTH),
      .WIDTH(`DN_DATA_W)
  ) u_even_ram (
      .clk  (clk),
      .en   (even_read | even_write),
      .we   (even_write),
      .addr (even_write ? write_address : read_address),
      .wdata(hold_data_reg),
      .rdata(even_rdata)
  );

  dn_ram_sp #(
      .DEPTH(BANK_DEPTH),
      .WIDTH(`DN_DATA_W)
  ) u_odd_ram (
      .clk  (clk),
      .en   (odd_read | odd_write),
      .we   (odd_write),
      .addr (odd_write ? write_address : read_address),
      .wdata(hold_data_reg),
      .rdata(odd_rdata)
  );

  // ==========================================================================
  // Stage 3: response
  // ==========================================================================
  reg data_valid_reg;
  reg data_rel_reg;
  reg data_bank_reg;

  always @(posedge clk) begin
    if (rst) begin
      data_valid_reg <= 1'b0;
    end else begin
      data_valid_reg <= list_valid_reg;
    end
  end

  always @(posedge clk) begin
    data_rel_reg  <= list_rel_reg;
    data_bank_reg <= read_bank;
  end

  wire [`DN_DATA_W-1:0] read_data = data_bank_reg ? odd_rdata : even_rdata;

  always @(posedge clk) begin
    if (rst) begin
      m_rxrd_resp_rsp_valid <= 1'b0;
      m_rxrd_rel_rsp_valid  <= 1'b0;
    end else begin
      m_rxrd_resp_rsp_valid <= data_valid_reg & ~data_rel_reg;
      m_rxrd_rel_rsp_valid  <= data_valid_reg & data_rel_reg;
    end
  end

  always @(posedge clk) begin
    m_rxrd_resp_rsp_data <= read_data;
    m_rxrd_rel_rsp_data  <= read_data;
  end

endmodule
