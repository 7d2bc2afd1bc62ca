// ----------------------------------------------------------------------------
// dn_sched_read.v
// Translations and payload read issue for staged packets
// ----------------------------------------------------------------------------
`include "dn_defs.vh"
`include "dn_sched_defs.vh"

module dn_sched_read #(
    parameter CONTEXTS = 16,
    parameter DEPTH    = 4
) (
    input wire clk,
    input wire rst,

    // translations, eight per context
    input wire                    trans_wr_en,
    input wire [             6:0] trans_wr_addr,
    input wire [`DN_STRANS_W-1:0] trans_wr_data,

    // read jobs, one per staged packet
    input  wire                   s_job_valid,
    output wire                   s_job_ready,
    input  wire [`DN_SREAD_W-1:0] s_job_data,

    // a WQE range is still on its way to reliability
    input wire wpsn_busy,

    // payload read room per request class
    input wire [`DN_NUM_CLASS-1:0] prd_room,

    // a job's translations are no longer needed
    output reg       done_valid,
    output reg [3:0] done_ctx,

    // payload reads
    output wire                    m_prd_valid,
    input  wire                    m_prd_ready,
    output wire [`DN_PRDREQ_W-1:0] m_prd_data
);

  localparam TRANS = 8;

  // ==========================================================================
  // Translation RAM and job queue
  // ==========================================================================
  reg                     fetch_reg;
  reg  [             6:0] fetch_addr;
  wire [`DN_STRANS_W-1:0] fetched;

  dn_ram_1r1w #(
      .DEPTH(CONTEXTS * TRANS),
      .WIDTH(`DN_STRANS_W)
  ) u_trans_ram (
      .clk    (clk),
      .wr_en  (trans_wr_en),
      .wr_addr(trans_wr_addr),
      .wr_data(trans_wr_data),
      .rd_en  (fetch_reg),
      .rd_addr(fetch_addr),
      .rd_data(fetched)
  );

  wire                   head_valid;
  wire                   head_take;
  wire [`DN_SREAD_W-1:0] head_data;

  dn_fifo #(
      .WIDTH(`DN_SREAD_W),
      .DEPTH(DEPTH)
  ) u_job_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_job_valid),
      .s_ready(s_job_ready),
      .s_data (s_job_data),
      .m_valid(head_valid),
      .m_ready(head_take),
      .m_data (head_data),
      // slang lint_off empty-output-connection
      /* verilator lint_off PINCONNECTEMPTY */
      .count  ()
      /* verilator lint_on PINCONNECTEMPTY */
      // slang lint_on empty-output-connection
  );

  // ==========================================================================
  // Current job
  // ==========================================================================
  // A translation is read from the RAM in the cycle before its first payload
  // read, so each translation costs one cycle more than its reads.
  reg                     busy_reg;
  reg                     loading_reg;
  // The range flag of a job is read at the head of the queue only.
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [ `DN_SREAD_W-1:0] job_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [             2:0] trans_reg;
  reg  [            63:0] pa_reg;
  reg  [             5:0] row_reg;
  reg  [             5:0] rows_left_reg;
  reg                     prd_valid_reg;
  reg  [`DN_PRDREQ_W-1:0] prd_data_reg;

  wire [`DN_CELL_W-1:0] grant_cell[0:31];

  genvar g;

  // Cells are padded to every value of the index.
  generate
    for (g = 0; g < 32; g = g + 1) begin : g_cell
      if (g < `DN_PKT_MAX_CELLS) begin : g_real
        assign grant_cell[g] = job_reg[8+g*`DN_CELL_W+:`DN_CELL_W];
      end else begin : g_pad
        assign grant_cell[g] = {`DN_CELL_W{1'b0}};
      end
    end
  endgenerate

  // The low bits of the sum are dropped by the row division.
  /* verilator lint_off UNUSEDSIGNAL */
  function [5:0] rows_of;
    input [6:0] lead;
    input [12:0] length;
    reg [13:0] sum;
    begin
      sum     = {7'd0, lead} + {1'b0, length} + 14'd127;
      rows_of = sum[12:7];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function [9:0] row_of;
    input [5:0] row;
    begin
      row_of = {grant_cell[row[5:1]], row[0]};
    end
  endfunction

  // The owner QP goes in the user field, so a host memory error on the read
  // moves that QP alone to ERROR.
  function [23:0] owner_user;
    input [13:0] qpn;
    input [`DN_PT_ENTRY_W-1:0] entry;
    begin
      owner_user                 = {{(24 - `DN_PT_ENTRY_W) {1'b0}}, entry};
      owner_user[`DN_RDUSER_QPV] = 1'b1;
      owner_user[`DN_RDUSER_QPN] = qpn;
    end
  endfunction

  wire [2:0] room = 3'd4 - {1'b0, pa_reg[8:7]};
  wire [2:0] beats = ({3'd0, room} < rows_left_reg) ? room : rows_left_reg[2:0];
  wire       step = busy_reg && !loading_reg && (!prd_valid_reg || m_prd_ready) &&
                    prd_room[job_reg[`DN_SREAD_CLASS]];
  wire       part_end = ({3'd0, beats} == rows_left_reg);
  wire       job_end = part_end && ({1'b0, trans_reg} + 4'd1 == job_reg[`DN_SREAD_COUNT]);

  // A first packet's reads wait until its WQE range has left, so reliability
  // knows the range before the packet can be sent.
  assign head_take = !busy_reg && head_valid && !(head_data[`DN_SREAD_AFTER_WPSN] && wpsn_busy);

  always @(*) begin
    fetch_reg  = head_take || (step && part_end && !job_end);
    fetch_addr = head_take ? {head_data[`DN_SREAD_CTX], 3'd0} :
                             {job_reg[`DN_SREAD_CTX], trans_reg + 3'd1};
  end

  always @(posedge clk) begin
    if (rst) begin
      busy_reg      <= 1'b0;
      loading_reg   <= 1'b0;
      prd_valid_reg <= 1'b0;
      done_valid    <= 1'b0;
      done_ctx      <= 4'd0;
    end else begin
      done_valid <= 1'b0;
      if (prd_valid_reg && m_prd_ready) begin
        prd_valid_reg <= 1'b0;
      end

      if (head_take) begin
        busy_reg    <= 1'b1;
        loading_reg <= 1'b1;
        job_reg     <= head_data;
        trans_reg   <= 3'd0;
      end

      if (loading_reg) begin
        loading_reg   <= 1'b0;
        pa_reg        <= fetched[`DN_STRANS_PA] & ~64'd127;
        row_reg       <= fetched[`DN_STRANS_ROW];
        rows_left_reg <= rows_of(fetched[6:0], fetched[`DN_STRANS_LEN]);
      end

      if (step) begin
        prd_valid_reg                  <= 1'b1;
        prd_data_reg                   <= {`DN_PRDREQ_W{1'b0}};
        prd_data_reg[`DN_PRDREQ_ADDR]  <= pa_reg;
        prd_data_reg[`DN_PRDREQ_BEATS] <= beats;
        prd_data_reg[`DN_PRDREQ_CLASS] <= {1'b0, job_reg[`DN_SREAD_CLASS]};
        prd_data_reg[`DN_PRDREQ_ROW0]  <= row_of(row_reg);
        prd_data_reg[`DN_PRDREQ_ROW1]  <= row_of(row_reg + 6'd1);
        prd_data_reg[`DN_PRDREQ_ROW2]  <= row_of(row_reg + 6'd2);
        prd_data_reg[`DN_PRDREQ_ROW3]  <= row_of(row_reg + 6'd3);
        prd_data_reg[`DN_PRDREQ_USER]  <= owner_user(job_reg[`DN_SREAD_QPN], job_reg[`DN_SREAD_ENTRY]);
        pa_reg                         <= pa_reg + {54'd0, beats, 7'd0};
        row_reg                        <= row_reg + {3'd0, beats};
        rows_left_reg                  <= rows_left_reg - {3'd0, beats};
        if (job_end) begin
          busy_reg   <= 1'b0;
          done_valid <= 1'b1;
          done_ctx   <= job_reg[`DN_SREAD_CTX];
        end else if (part_end) begin
          trans_reg   <= trans_reg + 1'b1;
          loading_reg <= 1'b1;
        end
      end
    end
  end

  assign m_prd_valid = prd_valid_reg;
  assign m_prd_data  = prd_data_reg;

endmodule
