// ----------------------------------------------------------------------------
// dn_qpc_miss.v
// Miss table, context reads and fills
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_qpc_miss #(
    parameter MSHRS = 8
) (
    input  wire                       clk,
    input  wire                       rst,
    input  wire [    `DN_HADDR_W-1:0] qpc_base,
    // allocation
    input  wire                       alloc_valid,
    input  wire [      `DN_QPN_W-1:0] alloc_qpn,
    input  wire [    `DN_CSLOT_W-1:0] alloc_slot,
    input  wire                       alloc_wb_hit,
    input  wire [                2:0] alloc_wb_index,
    input  wire                       alloc_create,
    // lookup view
    output wire [          MSHRS-1:0] mshr_valid,
    output wire [MSHRS*`DN_QPN_W-1:0] mshr_qpns,
    output wire                       mshr_free,
    output reg  [                2:0] mshr_free_index,
    // command reload of the connection segment
    input  wire                       refresh_valid,
    output wire                       refresh_ready,
    input  wire [      `DN_QPN_W-1:0] refresh_qpn,
    input  wire [    `DN_CSLOT_W-1:0] refresh_slot,
    input  wire                       refresh_patch,
    input  wire                       refresh_patch_req,
    input  wire [  `DN_QPC_DYN_W-1:0] refresh_patch_data,
    output wire                       refresh_done,
    output wire                       refresh_err,
    // fill results
    output wire                       fill_write,
    output wire                       fill_done,
    output wire [                2:0] fill_mshr,
    output wire [    `DN_CSLOT_W-1:0] fill_slot,
    output wire                       fill_err,
    output wire [ `DN_QPC_CONN_W-1:0] fill_conn,
    output wire [      `DN_QPS_W-1:0] fill_state,
    // fills served from the write-back buffer
    output wire [                2:0] wb_rd_index,
    input  wire [  `DN_QPC_DYN_W-1:0] wb_rd_data,
    output wire                       wb_unlock,
    output wire [                2:0] wb_unlock_index,
    output wire                       wb_unlock_err,
    // dynamic half broadcast
    output wire                       m_dynfill_valid,
    output reg  [  `DN_DYNFILL_W-1:0] m_dynfill_data,
    output reg                        m_dynfill_req,
    // host reads
    output wire                       m_ctxrd_valid,
    input  wire                       m_ctxrd_ready,
    output reg  [    `DN_RDREQ_W-1:0] m_ctxrd_data,
    input  wire                       s_ctxrd_rsp_valid,
    // a context line is one beat, so beat number and last are not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [    `DN_RDDAT_W-1:0] s_ctxrd_rsp_data
    /* verilator lint_on UNUSEDSIGNAL */
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam QPN_W = `DN_QPN_W;
  localparam SLOT_W = `DN_CSLOT_W;
  localparam READ_DELAY = 3'd4;
  localparam REFRESH_ID = 4'd8;

  integer i;
  genvar g;

  // ==========================================================================
  // Miss entries
  // ==========================================================================
  reg [ MSHRS-1:0] mshr_valid_reg;
  reg [ MSHRS-1:0] mshr_issued_reg;
  reg [ MSHRS-1:0] mshr_wb_hit_reg;
  reg [ MSHRS-1:0] mshr_create_reg;
  reg [ QPN_W-1:0] mshr_qpn_reg     [0:MSHRS-1];
  reg [SLOT_W-1:0] mshr_slot_reg    [0:MSHRS-1];
  reg [       2:0] mshr_wb_index_reg[0:MSHRS-1];
  reg [       2:0] mshr_delay_reg   [0:MSHRS-1];

  generate
    for (g = 0; g < MSHRS; g = g + 1) begin : g_mshr_qpn
      assign mshr_qpns[QPN_W*g+:QPN_W] = mshr_qpn_reg[g];
    end
  endgenerate

  always @(*) begin
    mshr_free_index = 3'd0;
    for (i = MSHRS - 1; i >= 0; i = i - 1) begin
      if (!mshr_valid_reg[i]) mshr_free_index = i[2:0];
    end
  end

  assign mshr_valid = mshr_valid_reg;
  assign mshr_free  = !(&mshr_valid_reg);

  wire mshr_read_load;
  reg [2:0] mshr_read_index;

  always @(posedge clk) begin
    if (rst) begin
      mshr_valid_reg  <= {MSHRS{1'b0}};
      mshr_issued_reg <= {MSHRS{1'b0}};
      mshr_wb_hit_reg <= {MSHRS{1'b0}};
      mshr_create_reg <= {MSHRS{1'b0}};
      for (i = 0; i < MSHRS; i = i + 1) begin
        mshr_delay_reg[i] <= 3'd0;
      end
    end else begin
      for (i = 0; i < MSHRS; i = i + 1) begin
        if (mshr_delay_reg[i] != 3'd0) begin
          mshr_delay_reg[i] <= mshr_delay_reg[i] - 3'd1;
        end
      end

      if (alloc_valid) begin
        mshr_valid_reg[mshr_free_index]    <= 1'b1;
        mshr_issued_reg[mshr_free_index]   <= 1'b0;
        mshr_wb_hit_reg[mshr_free_index]   <= alloc_wb_hit;
        mshr_create_reg[mshr_free_index]   <= alloc_create;
        mshr_qpn_reg[mshr_free_index]      <= alloc_qpn;
        mshr_slot_reg[mshr_free_index]     <= alloc_slot;
        mshr_wb_index_reg[mshr_free_index] <= alloc_wb_index;
        mshr_delay_reg[mshr_free_index]    <= READ_DELAY;
      end

      if (mshr_read_load) begin
        mshr_issued_reg[mshr_read_index] <= 1'b1;
      end

      if (fill_done) begin
        mshr_valid_reg[fill_mshr] <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Host read issue
  // ==========================================================================
  reg m_ctxrd_valid_reg;
  reg mshr_read_any;

  always @(*) begin
    mshr_read_index = 3'd0;
    mshr_read_any   = 1'b0;
    for (i = MSHRS - 1; i >= 0; i = i - 1) begin
      if (mshr_valid_reg[i] && !mshr_issued_reg[i] && mshr_delay_reg[i] == 3'd0) begin
        mshr_read_index = i[2:0];
        mshr_read_any   = 1'b1;
      end
    end
  end

  wire read_free = !m_ctxrd_valid_reg || m_ctxrd_ready;
  // a reload for a command goes first, it is rare and holds the command queue
  assign mshr_read_load = read_free && mshr_read_any && !refresh_valid;
  assign refresh_ready  = read_free && refresh_valid;

  // The read is chosen without the ready, which arrives late from the host
  // port and only enables the load.
  wire             read_mshr = mshr_read_any && !refresh_valid;
  wire [QPN_W-1:0] read_qpn = read_mshr ? mshr_qpn_reg[mshr_read_index] : refresh_qpn;
  wire [      3:0] read_id = read_mshr ? {1'b0, mshr_read_index} : REFRESH_ID;
  reg  [     23:0] read_user;

  // Owner QP above the read number. The load of a create names no owner,
  // so an error on it raises no event for a QP that does not exist yet.
  always @(*) begin
    read_user                 = {20'd0, read_id};
    read_user[`DN_RDUSER_QPV] = !(read_mshr && mshr_create_reg[mshr_read_index]);
    read_user[`DN_RDUSER_QPN] = read_qpn;
  end

  assign m_ctxrd_valid = m_ctxrd_valid_reg && !rst;

  always @(posedge clk) begin
    if (rst) begin
      m_ctxrd_valid_reg <= 1'b0;
    end else if (mshr_read_load || refresh_ready) begin
      m_ctxrd_valid_reg <= 1'b1;
    end else if (m_ctxrd_ready) begin
      m_ctxrd_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (mshr_read_load || refresh_ready) begin
      m_ctxrd_data <= {`DN_RDREQ_W{1'b0}};
      m_ctxrd_data[`DN_RDREQ_ADDR]   <= qpc_base +
                                        {{(`DN_HADDR_W - QPN_W - 7) {1'b0}}, read_qpn, 7'd0};
      m_ctxrd_data[`DN_RDREQ_BEATS] <= 3'd1;
      m_ctxrd_data[`DN_RDREQ_USER] <= read_user;
    end
  end

  // ==========================================================================
  // Fill stage
  // ==========================================================================
  reg                  fill_valid_reg;
  reg  [          3:0] fill_id_reg;
  reg                  fill_err_reg;
  reg  [`DN_QPC_W-1:0] fill_data_reg;

  // the user field carries the miss number or the reload mark
  /* verilator lint_off UNUSEDSIGNAL */
  wire [         23:0] fill_user = s_ctxrd_rsp_data[`DN_RDDAT_USER];
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (rst) begin
      fill_valid_reg <= 1'b0;
    end else begin
      fill_valid_reg <= s_ctxrd_rsp_valid;
    end
  end

  always @(posedge clk) begin
    fill_id_reg   <= fill_user[3:0];
    fill_err_reg  <= s_ctxrd_rsp_data[`DN_RDDAT_ERR];
    fill_data_reg <= s_ctxrd_rsp_data[`DN_RDDAT_DATA];
  end

  wire fill_refresh = fill_id_reg == REFRESH_ID;
  wire fill_wb_hit = mshr_wb_hit_reg[fill_mshr];
  wire [`DN_QPC_DYN_W-1:0] fill_dyn = fill_wb_hit ? wb_rd_data :
                                      fill_data_reg[`DN_QPC_W-1:`DN_QPC_CONN_W];
  wire [`DN_QPC_DYN_W-1:0] dynfill_dyn = fill_refresh ? refresh_patch_data : fill_dyn;
  wire dynfill_load = fill_valid_reg && !fill_err_reg && (!fill_refresh || refresh_patch);

  assign fill_mshr       = fill_id_reg[2:0];
  assign fill_done       = fill_valid_reg && !fill_refresh;
  assign fill_slot       = fill_refresh ? refresh_slot : mshr_slot_reg[fill_mshr];
  assign fill_err        = fill_err_reg;
  assign fill_write      = fill_valid_reg && !fill_err_reg;
  assign fill_conn       = fill_data_reg[`DN_QPC_CONN_W-1:0];
  assign fill_state      = fill_dyn[`DN_DYN_STATE];
  assign refresh_done    = fill_valid_reg && fill_refresh;
  assign refresh_err     = fill_err_reg;
  assign wb_rd_index     = mshr_wb_index_reg[fill_mshr];
  assign wb_unlock       = fill_done && fill_wb_hit;
  assign wb_unlock_index = mshr_wb_index_reg[fill_mshr];
  assign wb_unlock_err   = fill_err_reg;

  // ==========================================================================
  // Dynamic half broadcast
  // ==========================================================================
  reg m_dynfill_valid_reg;

  assign m_dynfill_valid = m_dynfill_valid_reg && !rst;

  always @(posedge clk) begin
    if (rst) begin
      m_dynfill_valid_reg <= 1'b0;
    end else begin
      m_dynfill_valid_reg <= dynfill_load;
    end
  end

  always @(posedge clk) begin
    if (dynfill_load) begin
      m_dynfill_data                    <= {`DN_DYNFILL_W{1'b0}};
      m_dynfill_data[`DN_DYNFILL_CSLOT] <= fill_slot;
      m_dynfill_data[`DN_DYNFILL_DATA]  <= dynfill_dyn;
      m_dynfill_req                     <= fill_refresh && refresh_patch_req;
    end
  end

endmodule
