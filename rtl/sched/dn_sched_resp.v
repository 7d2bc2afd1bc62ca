// ----------------------------------------------------------------------------
// dn_sched_resp.v
// Response class staging, ACKs, atomic and READ responses
// ----------------------------------------------------------------------------
`include "dn_defs.vh"
`include "dn_sched_defs.vh"

module dn_sched_resp (
    input wire clk,
    input wire rst,

    // response jobs
    input  wire                  s_rjob_valid,
    output wire                  s_rjob_ready,
    input  wire [`DN_RJOB_W-1:0] s_rjob_data,

    // jobs that end without a packet
    output reg                     drop_valid,
    output reg  [`DN_RJDONE_W-1:0] drop_data,
    input  wire                    drop_ready,

    // READs refused by their key, for the responder's QP error
    output reg                     m_refuse_valid,
    input  wire                    m_refuse_ready,
    output wire [   `DN_QPN_W-1:0] m_refuse_qpn,

    // short pins and connection segments
    output wire                    m_ctx_valid,
    input  wire                    m_ctx_ready,
    output wire [`DN_CTXREQ_W-1:0] m_ctx_data,
    input  wire                    s_ctx_rsp_valid,
    // Only the status, slot and the connection fields are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`DN_CTXRSP_W-1:0] s_ctx_rsp_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // rkey translation
    output wire                  m_key_valid,
    input  wire                  m_key_ready,
    output wire [`DN_KREQ_W-1:0] m_key_data,
    input  wire                  s_key_rsp_valid,
    // One translation is outstanding at a time, so the tag is not read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`DN_KRSP_W-1:0] s_key_rsp_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // cells from the response reserve
    output wire                      m_alloc_valid,
    input  wire                      m_alloc_ready,
    output wire [   `DN_ALLOC_W-1:0] m_alloc_data,
    input  wire                      s_alloc_rsp_valid,
    // The grant and the cells are read, the echoed request is not.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`DN_ALLOCRSP_W-1:0] s_alloc_rsp_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // payload reads
    output wire                    m_prd_valid,
    input  wire                    m_prd_ready,
    output wire [`DN_PRDREQ_W-1:0] m_prd_data,
    input  wire                    prd_room,

    // packet table
    input  wire                     pt_room,
    output wire                     create_valid,
    input  wire                     create_ready,
    input  wire [`DN_PT_ENTRY_W-1:0] create_entry,
    output wire [  `DN_CSLOT_W-1:0] create_cslot,
    output wire [              5:0] create_reads,
    output wire [             13:0] create_bytes,
    output wire                     create_job_last,
    output wire [`DN_RRE_IDX_W-1:0] create_rre,
    output wire [    `DN_PKT_W-1:0] create_desc
);

  // ==========================================================================
  // Sizes and states
  // ==========================================================================
  localparam TRANS = 4;
  localparam FRAME_EXTRA = 64;
  localparam BACKOFF = 4'd15;
  localparam CTX_TAG = 8'h80;
  localparam KEY_TAG_TOP = 5'h10;

  localparam [3:0] R_IDLE = 4'd0;
  localparam [3:0] R_PIN = 4'd1;
  localparam [3:0] R_PIN_WAIT = 4'd2;
  localparam [3:0] R_PLAN = 4'd3;
  localparam [3:0] R_KEY = 4'd4;
  localparam [3:0] R_KEY_WAIT = 4'd5;
  localparam [3:0] R_ALLOC = 4'd6;
  localparam [3:0] R_ALLOC_WAIT = 4'd7;
  localparam [3:0] R_CREATE = 4'd8;
  localparam [3:0] R_READ = 4'd9;
  localparam [3:0] R_NEXT = 4'd10;
  localparam [3:0] R_BACKOFF = 4'd11;
  localparam [3:0] R_DROP = 4'd12;
  localparam [3:0] R_REFUSE = 4'd13;

  reg [3:0] state_reg;
  reg [3:0] resume_reg;
  reg [3:0] backoff_reg;

  // ==========================================================================
  // Job
  // ==========================================================================
  // The slot hint and the first PSN are read from the job only when taken.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [`DN_RJOB_W-1:0] job_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [`DN_CSLOT_W-1:0] cslot_reg;
  reg [`DN_PD_W-1:0] pd_reg;
  reg [2:0] pmtu_reg;
  reg conn_valid_reg;
  reg [31:0] done_reg;
  reg [`DN_PSN_W-1:0] psn_reg;
  reg nak_reg;

  wire [2:0] job_kind = job_reg[`DN_RJOB_KIND];
  wire job_read = (job_kind == `DN_RSPK_READ);
  wire job_atomic = (job_kind == `DN_RSPK_ATOMIC);
  wire [31:0] job_len = job_reg[`DN_RJOB_LEN];
  wire [63:0] job_va = job_reg[`DN_RJOB_VA];
  wire [23:0] job_msn = job_reg[52+:24];

  wire [           2:0] pmtu_code = (pmtu_reg < `DN_PMTU_1024) ? `DN_PMTU_1024 :
                                    (pmtu_reg > `DN_PMTU_4096) ? `DN_PMTU_4096 : pmtu_reg;
  wire [3:0] pmtu_shift = {1'b0, pmtu_code} + 4'd7;
  wire [31:0] pmtu_bytes = 32'd1 << pmtu_shift;
  wire [31:0] remaining = job_len - done_reg;
  wire last_pkt = (remaining <= pmtu_bytes);
  wire [31:0] pay_full = last_pkt ? remaining : pmtu_bytes;
  wire [63:0] pkt_va = job_va + {32'd0, done_reg};

  // ==========================================================================
  // Packet plan
  // ==========================================================================
  reg [12:0] pay_reg;
  reg [7:0] opcode_reg;
  reg [31:0] aeth_reg;
  reg job_last_reg;
  reg [4:0] cells_reg;
  reg [12:0] key_done_reg;
  reg [2:0] trans_count_reg;
  reg [63:0] trans_pa_reg[0:TRANS-1];
  reg [12:0] trans_len_reg[0:TRANS-1];
  reg [5:0] trans_row_reg[0:TRANS-1];
  reg [5:0] reads_reg;
  reg [`DN_PT_ENTRY_W-1:0] entry_reg;

  // The owner QP goes in the user field, so a host memory error on a
  // response's payload read moves that QP alone to ERROR.
  function [23:0] owner_user;
    input [13:0] qpn;
    input [`DN_PT_ENTRY_W-1:0] entry;
    begin
      owner_user                 = {{(24 - `DN_PT_ENTRY_W) {1'b0}}, entry};
      owner_user[`DN_RDUSER_QPV] = 1'b1;
      owner_user[`DN_RDUSER_QPN] = qpn;
    end
  endfunction

  // Rows of a packet fit in six bits, so the top of the sum is dropped.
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

  wire [5:0] pkt_rows = rows_of(pkt_va[6:0], pay_full[12:0]);
  // Row counts halve to cells, so the low bit is dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [6:0] pkt_cells = {1'b0, pkt_rows} + 7'd1;
  /* verilator lint_on UNUSEDSIGNAL */

  // translation of the part not yet covered
  wire [63:0] key_va = pkt_va + {51'd0, key_done_reg};
  wire [12:0] key_len = pay_reg - key_done_reg;
  wire [2:0] krsp_status = s_key_rsp_data[`DN_KRSP_STATUS];
  wire [63:0] krsp_pa = s_key_rsp_data[`DN_KRSP_PA];
  wire [21:0] krsp_left = s_key_rsp_data[`DN_KRSP_PAGE_LEFT];
  wire [12:0] key_part = ((krsp_left != 22'd0) && (krsp_left < {9'd0, key_len})) ?
                         krsp_left[12:0] : key_len;
  // Only the row part of the reach is used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [13:0] key_reach = {7'd0, pkt_va[6:0]} + {1'b0, key_done_reg};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [5:0] key_rows = rows_of(krsp_pa[6:0], key_part);
  wire [2:0] key_first_beats = 3'd4 - {1'b0, krsp_pa[8:7]};
  wire [ 5:0] key_reads = (key_rows <= {3'd0, key_first_beats}) ? 6'd1 :
                          6'd1 + ((key_rows - {3'd0, key_first_beats} + 6'd3) >> 2);

  // ==========================================================================
  // Cells and reads
  // ==========================================================================
  // The grant bit and the cells are read, the echoed request is not.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [`DN_ALLOCRSP_W-1:0] grant_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [2:0] read_trans_reg;
  reg [63:0] read_pa_reg;
  reg [5:0] read_row_reg;
  reg [5:0] read_rows_left_reg;

  // The index stays inside the table, so a wrapped index reads entry 0.
  wire [1:0] read_next = read_trans_reg[1:0] + 2'd1;
  wire [2:0] read_room = 3'd4 - {1'b0, read_pa_reg[8:7]};
  wire [2:0] read_beats = ({3'd0, read_room} < read_rows_left_reg) ? read_room :
                                                                    read_rows_left_reg[2:0];

  // Cells are padded to every value of the row index, so no select leaves
  // the grant.
  wire [`DN_CELL_W-1:0] grant_cell[0:31];

  genvar gc;

  generate
    for (gc = 0; gc < 32; gc = gc + 1) begin : g_cell
      if (gc < `DN_PKT_MAX_CELLS) begin : g_real
        assign grant_cell[gc] = grant_reg[21+gc*`DN_CELL_W+:`DN_CELL_W];
      end else begin : g_pad
        assign grant_cell[gc] = {`DN_CELL_W{1'b0}};
      end
    end
  endgenerate

  function [9:0] row_of;
    input [5:0] row;
    begin
      row_of = {grant_cell[row[5:1]], row[0]};
    end
  endfunction

  // ==========================================================================
  // Output registers
  // ==========================================================================
  reg                    ctx_valid_reg;
  reg                    key_valid_reg;
  reg [  `DN_KREQ_W-1:0] key_data_reg;
  reg                    alloc_valid_reg;
  reg [ `DN_ALLOC_W-1:0] alloc_data;
  reg                    prd_valid_reg;
  reg [`DN_PRDREQ_W-1:0] prd_data_reg;
  reg                    create_valid_reg;

  assign s_rjob_ready  = (state_reg == R_IDLE) && !rst;
  assign m_refuse_qpn  = job_reg[`DN_RJOB_QPN];
  assign m_ctx_valid   = ctx_valid_reg;
  assign m_ctx_data    = {CTX_TAG, `DN_PIN_SHORT, job_reg[`DN_RJOB_QPN]};
  assign m_key_valid   = key_valid_reg;
  assign m_key_data    = key_data_reg;
  assign m_alloc_valid = alloc_valid_reg;
  assign m_alloc_data  = alloc_data;

  always @(*) begin
    alloc_data                  = {`DN_ALLOC_W{1'b0}};
    alloc_data[`DN_ALLOC_CELLS] = cells_reg;
    alloc_data[`DN_ALLOC_CLASS] = `DN_CLASS_RESP;
    alloc_data[`DN_ALLOC_CSLOT] = cslot_reg;
  end
  assign m_prd_valid = prd_valid_reg;
  assign m_prd_data  = prd_data_reg;

  // ==========================================================================
  // Descriptor
  // ==========================================================================
  reg [      `DN_PKT_W-1:0] desc;
  reg [`DN_PKT_PIECE_W-1:0] piece;

  always @(*) begin
    piece                     = {`DN_PKT_PIECE_W{1'b0}};
    piece[`DN_PIECE_ROW]      = 6'd0;
    piece[`DN_PIECE_OFFSET]   = pkt_va[6:0];
    piece[`DN_PIECE_LEN]      = pay_reg;
    desc                      = {`DN_PKT_W{1'b0}};
    desc[`DN_PKT_CSLOT]       = cslot_reg;
    desc[`DN_PKT_QPN]         = job_reg[`DN_RJOB_QPN];
    desc[`DN_PKT_OPCODE]      = opcode_reg;
    desc[`DN_PKT_PSN]         = psn_reg;
    desc[`DN_PKT_PAYLOAD_LEN] = pay_reg;
    desc[`DN_PKT_CLASS]       = `DN_CLASS_RESP;
    desc[`DN_PKT_AETH]        = aeth_reg;
    desc[`DN_PKT_ATOMIC_SWAP] = job_reg[`DN_RJOB_RESULT];
    if (pay_reg != 13'd0) begin
      desc[`DN_PKT_NUM_PIECES]   = 3'd1;
      desc[400+:`DN_PKT_PIECE_W] = piece;
    end
    desc[`DN_PKT_CELLS]     = grant_reg[`DN_ALLOCRSP_CELLS];
    desc[`DN_PKT_NUM_CELLS] = cells_reg;
  end

  assign create_valid    = create_valid_reg;
  assign create_cslot    = cslot_reg;
  assign create_reads    = reads_reg;
  assign create_bytes    = {1'b0, pay_reg} + FRAME_EXTRA[13:0];
  assign create_job_last = job_last_reg;
  assign create_rre      = job_reg[`DN_RJOB_RRE_INDEX];
  assign create_desc     = desc;

  // ==========================================================================
  // Engine
  // ==========================================================================
  always @(posedge clk) begin
    if (rst) begin
      state_reg        <= R_IDLE;
      resume_reg       <= R_IDLE;
      backoff_reg      <= 4'd0;
      ctx_valid_reg    <= 1'b0;
      key_valid_reg    <= 1'b0;
      alloc_valid_reg  <= 1'b0;
      prd_valid_reg    <= 1'b0;
      create_valid_reg <= 1'b0;
      drop_valid       <= 1'b0;
      m_refuse_valid   <= 1'b0;
      conn_valid_reg   <= 1'b0;
      nak_reg          <= 1'b0;
    end else begin
      if (drop_valid && drop_ready) begin
        drop_valid <= 1'b0;
      end

      case (state_reg)
        R_IDLE: begin
          if (s_rjob_valid) begin
            job_reg        <= s_rjob_data;
            psn_reg        <= s_rjob_data[`DN_RJOB_PSN];
            done_reg       <= 32'd0;
            conn_valid_reg <= 1'b0;
            nak_reg        <= 1'b0;
            ctx_valid_reg  <= 1'b1;
            state_reg      <= R_PIN;
          end
        end

        // one short pin for every packet, released by the builder
        R_PIN: begin
          if (m_ctx_ready) begin
            ctx_valid_reg <= 1'b0;
            state_reg     <= R_PIN_WAIT;
          end
        end

        R_PIN_WAIT: begin
          if (s_ctx_rsp_valid) begin
            if (s_ctx_rsp_data[`DN_CTXRSP_STATUS] == `DN_CTXS_OK) begin
              cslot_reg <= s_ctx_rsp_data[`DN_CTXRSP_CSLOT];
              if (!conn_valid_reg) begin
                conn_valid_reg <= 1'b1;
                pd_reg         <= s_ctx_rsp_data[38+480+:`DN_PD_W];
                pmtu_reg       <= s_ctx_rsp_data[38+352+:3];
              end
              state_reg <= R_PLAN;
            end else if (s_ctx_rsp_data[`DN_CTXRSP_STATUS] == `DN_CTXS_RETRY) begin
              backoff_reg <= BACKOFF;
              resume_reg  <= R_PIN;
              state_reg   <= R_BACKOFF;
            end else begin
              // No context, so nothing can be sent. The job still ends
              // with its notice, or the responder would wait for it forever.
              drop_valid                      <= 1'b1;
              drop_data                       <= {`DN_RJDONE_W{1'b0}};
              drop_data[`DN_RJDONE_QPN]       <= job_reg[`DN_RJOB_QPN];
              drop_data[`DN_RJDONE_RRE_INDEX] <= job_reg[`DN_RJOB_RRE_INDEX];
              drop_data[`DN_RJDONE_LAST]      <= 1'b1;
              state_reg                       <= R_DROP;
            end
          end
        end

        R_PLAN: begin
          key_done_reg    <= 13'd0;
          trans_count_reg <= 3'd0;
          reads_reg       <= 6'd0;
          cells_reg       <= 5'd0;
          grant_reg       <= {`DN_ALLOCRSP_W{1'b0}};
          aeth_reg        <= job_reg[`DN_RJOB_AETH];
          if (job_read && !nak_reg) begin
            pay_reg      <= pay_full[12:0];
            job_last_reg <= last_pkt;
            if (done_reg == 32'd0) begin
              opcode_reg <= last_pkt ? `DN_OP_READ_RESP_ONLY : `DN_OP_READ_RESP_FIRST;
            end else begin
              opcode_reg <= last_pkt ? `DN_OP_READ_RESP_LAST : `DN_OP_READ_RESP_MIDDLE;
            end
            state_reg <= (pay_full == 32'd0) ? R_CREATE : R_KEY;
          end else begin
            pay_reg      <= 13'd0;
            job_last_reg <= 1'b1;
            opcode_reg   <= job_atomic ? `DN_OP_ATOMIC_ACK : `DN_OP_ACK;
            if (nak_reg) begin
              opcode_reg <= `DN_OP_ACK;
              aeth_reg   <= {`DN_AETH_NAK, `DN_NAK_REM_ACCESS, job_msn};
            end
            state_reg <= R_CREATE;
          end
        end

        R_KEY: begin
          key_valid_reg                 <= 1'b1;
          key_data_reg                  <= {`DN_KREQ_W{1'b0}};
          key_data_reg[`DN_KREQ_KEY]    <= job_reg[`DN_RJOB_RKEY];
          key_data_reg[`DN_KREQ_VA]     <= key_va;
          key_data_reg[`DN_KREQ_LEN]    <= {19'd0, key_len};
          key_data_reg[`DN_KREQ_ACCESS] <= 4'd1 << `DN_ACC_REM_READ;
          key_data_reg[`DN_KREQ_PD]     <= pd_reg;
          key_data_reg[`DN_KREQ_TAG]    <= {KEY_TAG_TOP, cslot_reg};
          key_data_reg[`DN_KREQ_REMOTE] <= 1'b1;
          state_reg                     <= R_KEY_WAIT;
        end

        R_KEY_WAIT: begin
          if (key_valid_reg && m_key_ready) begin
            key_valid_reg <= 1'b0;
          end
          if (s_key_rsp_valid && !key_valid_reg) begin
            if (krsp_status == `DN_KS_RETRY) begin
              backoff_reg <= BACKOFF;
              resume_reg  <= R_KEY;
              state_reg   <= R_BACKOFF;
            end else if ((krsp_status != `DN_KS_OK) || (trans_count_reg == TRANS[2:0])) begin
              // A READ the key refuses is answered with a remote access NAK
              // at the PSN of the packet that failed, and the job ends. The
              // responder takes the QP to ERROR first.
              m_refuse_valid <= 1'b1;
              state_reg      <= R_REFUSE;
            end else begin
              trans_pa_reg[trans_count_reg[1:0]]  <= krsp_pa;
              trans_len_reg[trans_count_reg[1:0]] <= key_part;
              trans_row_reg[trans_count_reg[1:0]] <= key_reach[12:7];
              trans_count_reg                     <= trans_count_reg + 1'b1;
              reads_reg                           <= reads_reg + key_reads;
              if (key_done_reg + key_part == pay_reg) begin
                cells_reg       <= pkt_cells[5:1];
                alloc_valid_reg <= 1'b1;
                state_reg       <= R_ALLOC;
              end else begin
                key_done_reg <= key_done_reg + key_part;
                state_reg    <= R_KEY;
              end
            end
          end
        end

        R_ALLOC: begin
          if (alloc_valid_reg && m_alloc_ready) begin
            alloc_valid_reg <= 1'b0;
            state_reg       <= R_ALLOC_WAIT;
          end
        end

        R_ALLOC_WAIT: begin
          if (s_alloc_rsp_valid) begin
            if (s_alloc_rsp_data[`DN_ALLOCRSP_GRANT]) begin
              grant_reg <= s_alloc_rsp_data;
              state_reg <= R_CREATE;
            end else begin
              backoff_reg     <= BACKOFF;
              resume_reg      <= R_ALLOC;
              alloc_valid_reg <= 1'b0;
              state_reg       <= R_BACKOFF;
            end
          end
        end

        R_CREATE: begin
          if (!create_valid_reg && pt_room) begin
            create_valid_reg <= 1'b1;
          end
          if (create_valid_reg && create_ready) begin
            create_valid_reg   <= 1'b0;
            entry_reg          <= create_entry;
            read_trans_reg     <= 3'd0;
            read_pa_reg        <= trans_pa_reg[0] & ~64'd127;
            read_row_reg       <= trans_row_reg[0];
            read_rows_left_reg <= rows_of(trans_pa_reg[0][6:0], trans_len_reg[0]);
            state_reg          <= (trans_count_reg == 3'd0) ? R_NEXT : R_READ;
          end
        end

        R_READ: begin
          if (prd_valid_reg && m_prd_ready) begin
            prd_valid_reg <= 1'b0;
          end
          if ((!prd_valid_reg || m_prd_ready) && prd_room) begin
            if (read_trans_reg == trans_count_reg) begin
              state_reg <= R_NEXT;
            end else begin
              prd_valid_reg                  <= 1'b1;
              prd_data_reg                   <= {`DN_PRDREQ_W{1'b0}};
              prd_data_reg[`DN_PRDREQ_ADDR]  <= read_pa_reg;
              prd_data_reg[`DN_PRDREQ_BEATS] <= read_beats;
              prd_data_reg[`DN_PRDREQ_CLASS] <= `DN_CLASS_RESP;
              prd_data_reg[`DN_PRDREQ_ROW0]  <= row_of(read_row_reg);
              prd_data_reg[`DN_PRDREQ_ROW1]  <= row_of(read_row_reg + 6'd1);
              prd_data_reg[`DN_PRDREQ_ROW2]  <= row_of(read_row_reg + 6'd2);
              prd_data_reg[`DN_PRDREQ_ROW3]  <= row_of(read_row_reg + 6'd3);
              prd_data_reg[`DN_PRDREQ_USER]  <= owner_user(job_reg[`DN_RJOB_QPN], entry_reg);
              if ({3'd0, read_beats} == read_rows_left_reg) begin
                read_trans_reg <= read_trans_reg + 1'b1;
                read_pa_reg <= trans_pa_reg[read_next] & ~64'd127;
                read_row_reg <= trans_row_reg[read_next];
                read_rows_left_reg <= rows_of(
                    trans_pa_reg[read_next][6:0], trans_len_reg[read_next]
                );
              end else begin
                read_pa_reg        <= read_pa_reg + {54'd0, read_beats, 7'd0};
                read_row_reg       <= read_row_reg + {3'd0, read_beats};
                read_rows_left_reg <= read_rows_left_reg - {3'd0, read_beats};
              end
            end
          end
        end

        R_NEXT: begin
          done_reg <= done_reg + {19'd0, pay_reg};
          psn_reg  <= psn_reg + 1'b1;
          if (job_last_reg) begin
            state_reg <= R_IDLE;
          end else begin
            ctx_valid_reg <= 1'b1;
            state_reg     <= R_PIN;
          end
        end

        R_BACKOFF: begin
          backoff_reg <= backoff_reg - 1'b1;
          if (backoff_reg == 4'd0) begin
            ctx_valid_reg   <= (resume_reg == R_PIN);
            alloc_valid_reg <= (resume_reg == R_ALLOC);
            state_reg       <= resume_reg;
          end
        end

        R_REFUSE: begin
          if (m_refuse_ready) begin
            m_refuse_valid <= 1'b0;
            nak_reg        <= 1'b1;
            state_reg      <= R_PLAN;
          end
        end

        R_DROP: begin
          if (!drop_valid || drop_ready) begin
            state_reg <= R_IDLE;
          end
        end

        default: begin
          state_reg <= R_IDLE;
        end
      endcase
    end
  end

endmodule
