// ----------------------------------------------------------------------------
// dn_qpc_wb.v
// Context write-back buffer and host write issue
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_qpc_wb #(
    parameter ENTRIES = 8
) (
    input  wire                         clk,
    input  wire                         rst,
    input  wire [      `DN_HADDR_W-1:0] qpc_base,
    // allocation at eviction
    input  wire                         alloc_valid,
    input  wire [        `DN_QPN_W-1:0] alloc_qpn,
    output wire                         free_any,
    output wire                         free_spare,
    output wire [                  2:0] free_index,
    // lookup view
    output wire [          ENTRIES-1:0] live,
    output wire [ENTRIES*`DN_QPN_W-1:0] qpns,
    output wire [          ENTRIES-1:0] failed,
    // gathered dynamic half
    input  wire                         capture_valid,
    input  wire [                  2:0] capture_index,
    input  wire [    `DN_QPC_DYN_W-1:0] capture_data,
    // fills served from the buffer
    input  wire                         lock_valid,
    input  wire [                  2:0] lock_index,
    input  wire                         unlock_valid,
    input  wire [                  2:0] unlock_index,
    input  wire                         unlock_err,
    // destroyed QP whose write-back failed
    input  wire                         drop_valid,
    input  wire [                  2:0] drop_index,
    input  wire [                  2:0] rd_index,
    output wire [    `DN_QPC_DYN_W-1:0] rd_data,
    output wire                         free_event,
    output wire                         fail_event,
    // reload of a kept line
    output wire                         reload_valid,
    input  wire                         reload_ready,
    output wire [        `DN_QPN_W-1:0] reload_qpn,
    // host write
    output reg                          m_ctxwr_valid,
    input  wire                         m_ctxwr_ready,
    output reg  [     `DN_WRBEAT_W-1:0] m_ctxwr_data,
    input  wire                         s_ctxwr_rsp_valid,
    // the entry number is the low bits of the user field
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [     `DN_WRDONE_W-1:0] s_ctxwr_rsp_data
    /* verilator lint_on UNUSEDSIGNAL */
);

  // ==========================================================================
  // Entries
  // ==========================================================================
  reg     [      ENTRIES-1:0] valid_reg;
  reg     [      ENTRIES-1:0] live_reg;
  reg     [      ENTRIES-1:0] data_reg_valid;
  reg     [      ENTRIES-1:0] written_reg;
  reg     [      ENTRIES-1:0] locked_reg;
  reg     [      ENTRIES-1:0] failed_reg;
  reg     [      ENTRIES-1:0] taken_reg;
  reg     [      ENTRIES-1:0] ask_reg;
  reg     [    `DN_QPN_W-1:0] qpn_reg        [0:ENTRIES-1];
  reg     [`DN_QPC_DYN_W-1:0] data_reg       [0:ENTRIES-1];

  reg     [              2:0] first_free;
  reg     [              3:0] free_count;
  integer                     i;

  always @(*) begin
    first_free = 3'd0;
    free_count = 4'd0;
    for (i = ENTRIES - 1; i >= 0; i = i - 1) begin
      if (!valid_reg[i]) first_free = i[2:0];
      free_count = free_count + {3'd0, !valid_reg[i]};
    end
  end

  assign free_any   = !(&valid_reg);
  assign free_spare = free_count >= 4'd2;
  assign free_index = first_free;
  assign live       = live_reg;
  assign failed     = failed_reg;
  assign rd_data    = data_reg[rd_index];

  genvar g;
  generate
    for (g = 0; g < ENTRIES; g = g + 1) begin : g_qpn
      assign qpns[`DN_QPN_W*g+:`DN_QPN_W] = qpn_reg[g];
    end
  endgenerate

  // ==========================================================================
  // Issue order
  // ==========================================================================
  reg [2:0] order_reg[0:ENTRIES-1];
  reg [2:0] order_head_reg;
  reg [2:0] order_tail_reg;
  reg [3:0] order_count_reg;

  wire [2:0] head_index = order_head_reg;
  wire head_entry_ready = (order_count_reg != 4'd0) && data_reg_valid[order_reg[head_index]];
  wire issue_load = head_entry_ready && (!m_ctxwr_valid || m_ctxwr_ready);
  wire [2:0] issue_entry = order_reg[head_index];

  // ==========================================================================
  // Write response and release
  // ==========================================================================
  wire [2:0] done_index = s_ctxwr_rsp_data[2:0];
  wire done_err = s_ctxwr_rsp_data[`DN_WRDONE_ERR];
  wire [ENTRIES-1:0] lock_vec = lock_valid ? ({{(ENTRIES - 1) {1'b0}}, 1'b1} << lock_index) :
                                             {ENTRIES{1'b0}};
  wire [ENTRIES-1:0] drop_vec = drop_valid ? ({{(ENTRIES - 1) {1'b0}}, 1'b1} << drop_index) :
                                             {ENTRIES{1'b0}};

  // An entry being locked by a new miss this cycle stays, because the miss
  // will take its data when the fill returns. An entry whose write failed
  // holds the only good copy of its line. It stays and serves the QP's
  // misses until a fill has taken its data, a newer eviction of the QP
  // hides it or the QP is destroyed, so the stale host copy is never loaded.
  // A fill that took the data before the error came leaves nothing to keep.
  wire [ENTRIES-1:0] kept_vec = failed_reg & live_reg & ~drop_vec;
  wire [ENTRIES-1:0] release_vec = valid_reg & written_reg & ~locked_reg & ~lock_vec & ~kept_vec;

  assign free_event = |release_vec;
  assign fail_event = s_ctxwr_rsp_valid && done_err;

  // ==========================================================================
  // Reload of kept lines
  // ==========================================================================
  // A kept entry asks for a lookup of its QP, whose miss loads the line from
  // the entry and so frees it. The ask is repeated every 1,024 cycles while
  // the entry is kept, because a lookup answered RETRY or a fill that fails
  // leaves it kept.
  reg  [        9:0] tick_reg;
  reg  [        2:0] ask_index;
  wire [ENTRIES-1:0] waiting_vec = valid_reg & failed_reg & live_reg & ~locked_reg;
  wire [ENTRIES-1:0] ask_vec = waiting_vec & ask_reg;
  wire               tick = tick_reg == 10'd0;

  always @(*) begin
    ask_index = 3'd0;
    for (i = ENTRIES - 1; i >= 0; i = i - 1) begin
      if (ask_vec[i]) ask_index = i[2:0];
    end
  end

  assign reload_valid = |ask_vec;
  assign reload_qpn   = qpn_reg[ask_index];

  always @(posedge clk) begin
    if (rst) begin
      tick_reg <= 10'd0;
      ask_reg  <= {ENTRIES{1'b0}};
    end else begin
      tick_reg <= tick_reg + 10'd1;
      if (tick) begin
        ask_reg <= ask_reg | waiting_vec;
      end
      if (reload_valid && reload_ready) begin
        ask_reg[ask_index] <= 1'b0;
      end
      if (s_ctxwr_rsp_valid && done_err) begin
        ask_reg[done_index] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      valid_reg       <= {ENTRIES{1'b0}};
      live_reg        <= {ENTRIES{1'b0}};
      data_reg_valid  <= {ENTRIES{1'b0}};
      written_reg     <= {ENTRIES{1'b0}};
      locked_reg      <= {ENTRIES{1'b0}};
      failed_reg      <= {ENTRIES{1'b0}};
      taken_reg       <= {ENTRIES{1'b0}};
      order_head_reg  <= 3'd0;
      order_tail_reg  <= 3'd0;
      order_count_reg <= 4'd0;
    end else begin
      for (i = 0; i < ENTRIES; i = i + 1) begin
        if (release_vec[i]) begin
          valid_reg[i]      <= 1'b0;
          live_reg[i]       <= 1'b0;
          data_reg_valid[i] <= 1'b0;
          written_reg[i]    <= 1'b0;
          failed_reg[i]     <= 1'b0;
        end
        // a newer eviction of the same QP hides the older entry
        if (alloc_valid && valid_reg[i] && qpn_reg[i] == alloc_qpn) begin
          live_reg[i] <= 1'b0;
        end
      end

      if (alloc_valid) begin
        valid_reg[first_free]      <= 1'b1;
        live_reg[first_free]       <= 1'b1;
        data_reg_valid[first_free] <= 1'b0;
        written_reg[first_free]    <= 1'b0;
        locked_reg[first_free]     <= 1'b0;
        failed_reg[first_free]     <= 1'b0;
        taken_reg[first_free]      <= 1'b0;
        order_reg[order_tail_reg]  <= first_free;
        order_tail_reg             <= order_tail_reg + 3'd1;
      end

      if (capture_valid) begin
        data_reg_valid[capture_index] <= 1'b1;
      end

      if (s_ctxwr_rsp_valid) begin
        written_reg[done_index] <= 1'b1;
        failed_reg[done_index]  <= done_err && !taken_reg[done_index];
      end

      if (unlock_valid) begin
        locked_reg[unlock_index] <= 1'b0;
        if (!unlock_err) begin
          failed_reg[unlock_index] <= 1'b0;
          taken_reg[unlock_index]  <= 1'b1;
        end
      end
      if (lock_valid) begin
        locked_reg[lock_index] <= 1'b1;
      end

      if (issue_load) begin
        order_head_reg <= order_head_reg + 3'd1;
      end
      order_count_reg <= order_count_reg + {3'd0, alloc_valid} - {3'd0, issue_load};
    end
  end

  always @(posedge clk) begin
    if (alloc_valid) begin
      qpn_reg[first_free] <= alloc_qpn;
    end
    if (capture_valid) begin
      data_reg[capture_index] <= capture_data;
    end
  end

  // ==========================================================================
  // Host write beat
  // ==========================================================================
  // Only bytes 64 to 127 are written, so software's connection segment in the
  // host table is never overwritten by an eviction.
  wire [`DN_WRBEAT_W-1:0] beat;
  reg  [            19:0] write_user;

  // owner QP above the entry number
  always @(*) begin
    write_user                 = {17'd0, issue_entry};
    write_user[`DN_WRUSER_QPV] = 1'b1;
    write_user[`DN_WRUSER_QPN] = qpn_reg[issue_entry];
  end

  assign beat[`DN_WRBEAT_DATA] = {data_reg[issue_entry], {`DN_QPC_CONN_W{1'b0}}};
  assign beat[`DN_WRBEAT_STRB] = {{(`DN_KEEP_W / 2) {1'b1}}, {(`DN_KEEP_W / 2) {1'b0}}};
  assign beat[`DN_WRBEAT_ADDR]  = qpc_base + {{(`DN_HADDR_W - `DN_QPN_W - 7) {1'b0}},
                                              qpn_reg[issue_entry], 7'd0};
  assign beat[`DN_WRBEAT_BEATS] = 3'd1;
  assign beat[`DN_WRBEAT_LAST] = 1'b1;
  assign beat[`DN_WRBEAT_USER] = write_user;

  always @(posedge clk) begin
    if (rst) begin
      m_ctxwr_valid <= 1'b0;
    end else if (issue_load) begin
      m_ctxwr_valid <= 1'b1;
    end else if (m_ctxwr_ready) begin
      m_ctxwr_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (issue_load) begin
      m_ctxwr_data <= beat;
    end
  end

endmodule
