// ----------------------------------------------------------------------------
// dn_cqe_write.v
// CQE, event and interrupt message writes
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_cqe_write (
    input  wire                    clk,
    input  wire                    rst,
    input  wire [   `DN_CFG_W-1:0] cfg,
    input  wire                    s_cqe_valid,
    output wire                    s_cqe_ready,
    input  wire [           599:0] s_cqe_data,
    input  wire                    s_event_valid,
    output wire                    s_event_ready,
    input  wire [            39:0] s_event_data,
    output wire                    m_cqewr_valid,
    input  wire                    m_cqewr_ready,
    output wire [`DN_WRBEAT_W-1:0] m_cqewr_data,
    input  wire                    s_cqewr_rsp_valid,
    output wire                    m_vec_valid,
    input  wire                    m_vec_ready,
    output wire [   `DN_VEC_W-1:0] m_vec_data,
    input  wire                    s_vec_rsp_valid,
    input  wire [`DN_VECRSP_W-1:0] s_vec_rsp_data,
    output wire                    cqe_written,
    output wire                    interrupt_sent
);

  // ==========================================================================
  // Sizes and encodings
  // ==========================================================================
  localparam NUM_W = `DN_WRNUM_W;
  localparam PEND_DEPTH = 8;
  localparam PEND_W = NUM_W + `DN_VEC_W;
  localparam MSG_DEPTH = 4;
  localparam [2:0] MSG_ROOM = MSG_DEPTH;
  localparam CFG_EQ_ENABLE = 388;

  // write user field: kind, and the QP for a CQE, whose failed write moves
  // that QP to ERROR
  localparam [1:0] USER_CQE = 2'd0;
  localparam [1:0] USER_EQE = 2'd1;
  localparam [1:0] USER_INTR = 2'd2;

  // CQE queue entry: event, marker, address, half, CQE, interrupt, vector, QPN
  localparam O_QPN = 0;
  localparam O_VEC = 14;
  localparam O_FIRE = 20;
  localparam O_CQE = 21;
  localparam O_STATUS = 61;
  localparam O_ADDR = 534;
  localparam O_MARKER = 598;
  localparam O_EVENT = 599;

  // ==========================================================================
  // Write numbers
  // ==========================================================================
  // Each beat loaded counts as issued and each response as done; responses
  // of this client return in issue order, so an interrupt waits for the
  // number of the write it follows.
  reg  [       NUM_W-1:0] issued_reg;
  reg  [       NUM_W-1:0] done_reg;
  reg                     beat_valid_reg;
  reg  [`DN_WRBEAT_W-1:0] beat_reg;
  wire                    beat_free;
  wire                    beat_load;

  assign beat_free = ~beat_valid_reg | m_cqewr_ready;

  always @(posedge clk) begin
    if (rst) begin
      issued_reg <= {NUM_W{1'b0}};
      done_reg   <= {NUM_W{1'b0}};
    end else begin
      if (beat_load) begin
        issued_reg <= issued_reg + 1'b1;
      end
      if (s_cqewr_rsp_valid) begin
        done_reg <= done_reg + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Interrupt messages from vector lookups
  // ==========================================================================
  wire                    msg_valid;
  wire [`DN_VECRSP_W-1:0] msg;
  wire                    msg_pop;
  wire [             2:0] msg_count;

  dn_fifo #(
      .WIDTH(`DN_VECRSP_W),
      .DEPTH(MSG_DEPTH)
  ) u_messages (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_vec_rsp_valid),
      // room is reserved before each lookup
      // slang lint_off empty-output-connection
      /* verilator lint_off PINCONNECTEMPTY */
      .s_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      // slang lint_on empty-output-connection
      .s_data (s_vec_rsp_data),
      .m_valid(msg_valid),
      .m_ready(msg_pop),
      .m_data (msg),
      .count  (msg_count)
  );

  // ==========================================================================
  // Event queue
  // ==========================================================================
  // The event queue settings change only by register write, so they are
  // taken into flops here and the full test starts from registers.
  reg [63:0] eq_base_reg;
  reg [ 3:0] eq_log_reg;
  reg [ 5:0] eq_vector_reg;
  reg [15:0] eq_ci_reg;
  reg        eq_enable_reg;
  reg [15:0] eq_size_reg;

  always @(posedge clk) begin
    if (rst) begin
      eq_base_reg   <= 64'd0;
      eq_log_reg    <= 4'd0;
      eq_vector_reg <= 6'd0;
      eq_ci_reg     <= 16'd0;
      eq_enable_reg <= 1'b0;
      eq_size_reg   <= 16'd1;
    end else begin
      eq_base_reg   <= cfg[`DN_CFG_EQ_BASE];
      eq_log_reg    <= cfg[`DN_CFG_EQ_LOG];
      eq_vector_reg <= cfg[`DN_CFG_EQ_VECTOR];
      eq_ci_reg     <= cfg[`DN_CFG_EQ_CI];
      eq_enable_reg <= cfg[CFG_EQ_ENABLE];
      eq_size_reg   <= 16'd1 << cfg[`DN_CFG_EQ_LOG];
    end
  end

  reg  [15:0] eq_pi_reg;
  wire        eq_full = (eq_pi_reg - eq_ci_reg) == eq_size_reg;
  wire [15:0] eq_index = eq_pi_reg & (eq_size_reg - 16'd1);
  // entries are 16-byte aligned
  /* verilator lint_off UNUSEDSIGNAL */
  wire [63:0] eq_address = eq_base_reg + {44'd0, eq_index, 4'd0};
  /* verilator lint_on UNUSEDSIGNAL */

  // A QP error event comes in the CQE queue behind the QP's CQEs, the others
  // on the event input.
  wire [ 7:0] item_status;
  wire [39:0] item_event;
  wire [39:0] event_word;

  assign item_status = s_cqe_data[O_STATUS+:8];
  assign item_event  = {10'd0, s_cqe_data[O_QPN+:`DN_QPN_W], item_status, `DN_EV_QP_ERROR};
  assign event_word  = s_event_valid ? s_event_data : item_event;

  reg [`DN_EQE_W-1:0] eqe;

  always @* begin
    eqe                   = {`DN_EQE_W{1'b0}};
    eqe[`DN_EQE_TYPE]     = event_word[7:0];
    eqe[`DN_EQE_SYNDROME] = event_word[15:8];
    eqe[`DN_EQE_NUMBER]   = event_word[39:16];
    eqe[`DN_EQE_PHASE]    = ~eq_pi_reg[eq_log_reg];
  end

  // ==========================================================================
  // Write selection
  // ==========================================================================
  // Interrupt messages first, then events, then CQEs, one item a cycle.
  wire                    pend_room;
  wire                    pend_push;
  wire [      PEND_W-1:0] pend_entry;
  wire                    pick_msg;
  wire                    pick_event;
  wire                    pick_cqe;
  wire                    pick_eqe;
  wire                    msg_masked;
  wire                    event_write;
  wire                    cqe_marker;
  wire                    cqe_event;
  wire                    cqe_fire;
  reg  [`DN_WRBEAT_W-1:0] beat_next;
  reg  [            19:0] cqe_user;

  // messages are 4-byte aligned
  /* verilator lint_off UNUSEDSIGNAL */
  wire [            63:0] msg_address = msg[`DN_VECRSP_ADDR];
  /* verilator lint_on UNUSEDSIGNAL */

  assign msg_masked = msg[`DN_VECRSP_MASK];
  assign event_write = eq_enable_reg & ~eq_full;
  assign cqe_marker = s_cqe_data[O_MARKER];
  assign cqe_event = s_cqe_data[O_EVENT];
  assign cqe_fire = s_cqe_data[O_FIRE];

  assign pick_msg = msg_valid & (msg_masked | beat_free);
  assign pick_event = ~msg_valid & s_event_valid & (~event_write | (beat_free & pend_room));
  assign pick_cqe   = ~msg_valid & ~s_event_valid & s_cqe_valid & (cqe_marker ? pend_room :
      cqe_event ? (~event_write | (beat_free & pend_room)) : (beat_free & (~cqe_fire | pend_room)));
  assign pick_eqe = pick_event | (pick_cqe & cqe_event);

  assign msg_pop = pick_msg;
  assign s_event_ready = pick_event;
  assign s_cqe_ready = pick_cqe;
  assign beat_load     = (pick_msg & ~msg_masked) | (pick_eqe & event_write) |
      (pick_cqe & ~cqe_marker & ~cqe_event);

  // an interrupt waits for its own write, a marker for every earlier one
  assign pend_push = (pick_eqe & event_write) | (pick_cqe & cqe_fire);
  assign pend_entry = pick_eqe ? {issued_reg + 1'b1, eq_vector_reg} :
      {cqe_marker ? issued_reg : issued_reg + 1'b1, s_cqe_data[O_VEC+:`DN_VEC_W]};

  always @* begin
    cqe_user                 = {18'd0, USER_CQE};
    cqe_user[`DN_WRUSER_QPV] = 1'b1;
    cqe_user[`DN_WRUSER_QPN] = s_cqe_data[O_QPN+:`DN_QPN_W];
  end

  always @* begin
    beat_next                   = {`DN_WRBEAT_W{1'b0}};
    beat_next[`DN_WRBEAT_BEATS] = 3'd1;
    beat_next[`DN_WRBEAT_LAST]  = 1'b1;
    if (pick_msg) begin
      beat_next[`DN_WRBEAT_ADDR] = {msg_address[63:7], 7'd0};
      beat_next[`DN_WRBEAT_DATA] = {992'd0, msg[`DN_VECRSP_DATA]} << (32 * msg_address[6:2]);
      beat_next[`DN_WRBEAT_STRB] = {124'd0, 4'hf} << (4 * msg_address[6:2]);
      beat_next[`DN_WRBEAT_USER] = {18'd0, USER_INTR};
    end else if (pick_eqe) begin
      beat_next[`DN_WRBEAT_ADDR] = {eq_address[63:7], 7'd0};
      beat_next[`DN_WRBEAT_DATA] = {896'd0, eqe} << (128 * eq_address[6:4]);
      beat_next[`DN_WRBEAT_STRB] = {112'd0, 16'hffff} << (16 * eq_address[6:4]);
      beat_next[`DN_WRBEAT_USER] = {18'd0, USER_EQE};
    end else begin
      beat_next[`DN_WRBEAT_ADDR] = {s_cqe_data[O_ADDR+7+:57], 7'd0};
      beat_next[`DN_WRBEAT_DATA] = s_cqe_data[O_ADDR+6] ?
          {s_cqe_data[O_CQE+:`DN_CQE_W], 512'd0} : {512'd0, s_cqe_data[O_CQE+:`DN_CQE_W]};
      beat_next[`DN_WRBEAT_STRB] = s_cqe_data[O_ADDR+6] ? {64'hffff_ffff_ffff_ffff, 64'd0} :
          {64'd0, 64'hffff_ffff_ffff_ffff};
      beat_next[`DN_WRBEAT_USER] = cqe_user;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      beat_valid_reg <= 1'b0;
      eq_pi_reg      <= 16'd0;
    end else begin
      if (beat_load) begin
        beat_valid_reg <= 1'b1;
      end else if (m_cqewr_ready) begin
        beat_valid_reg <= 1'b0;
      end
      if (!eq_enable_reg) begin
        eq_pi_reg <= 16'd0;
      end else if (pick_eqe && event_write) begin
        eq_pi_reg <= eq_pi_reg + 16'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (beat_load) begin
      beat_reg <= beat_next;
    end
  end

  assign m_cqewr_valid  = beat_valid_reg;
  assign m_cqewr_data   = beat_reg;
  assign cqe_written    = pick_cqe & ~cqe_marker & ~cqe_event;
  assign interrupt_sent = pick_msg & ~msg_masked;

  // ==========================================================================
  // Pending interrupts and vector lookups
  // ==========================================================================
  wire                 pend_valid;
  wire [   PEND_W-1:0] pend_head;
  wire                 pend_ready;
  wire [          3:0] pend_count;
  wire [    NUM_W-1:0] pend_wait;
  wire [    NUM_W-1:0] pend_margin;
  reg                  vec_valid_reg;
  reg  [`DN_VEC_W-1:0] vec_data_reg;
  reg  [          1:0] lookups_reg;
  wire                 vec_load;
  wire                 lookup_room;

  assign pend_room = pend_count < PEND_DEPTH;

  dn_fifo #(
      .WIDTH(PEND_W),
      .DEPTH(PEND_DEPTH)
  ) u_pending (
      .clk    (clk),
      .rst    (rst),
      .s_valid(pend_push),
      // slang lint_off empty-output-connection
      /* verilator lint_off PINCONNECTEMPTY */
      .s_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      // slang lint_on empty-output-connection
      .s_data (pend_entry),
      .m_valid(pend_valid),
      .m_ready(pend_ready),
      .m_data (pend_head),
      .count  (pend_count)
  );

  assign pend_wait = pend_head[PEND_W-1:`DN_VEC_W];
  assign pend_margin = done_reg - pend_wait;

  // lookups in flight and queued messages never exceed the message queue
  assign lookup_room = ({1'b0, msg_count} + {2'b00, lookups_reg} + {3'b000, vec_valid_reg}) <
      {1'b0, MSG_ROOM};
  assign vec_load    = pend_valid & ~pend_margin[NUM_W-1] & (~vec_valid_reg | m_vec_ready) &
      lookup_room;
  assign pend_ready = vec_load;

  always @(posedge clk) begin
    if (rst) begin
      vec_valid_reg <= 1'b0;
      lookups_reg   <= 2'd0;
    end else begin
      if (vec_load) begin
        vec_valid_reg <= 1'b1;
      end else if (m_vec_ready) begin
        vec_valid_reg <= 1'b0;
      end
      lookups_reg <= lookups_reg + {1'b0, vec_valid_reg & m_vec_ready} - {1'b0, s_vec_rsp_valid};
    end
  end

  always @(posedge clk) begin
    if (vec_load) begin
      vec_data_reg <= pend_head[`DN_VEC_W-1:0];
    end
  end

  assign m_vec_valid = vec_valid_reg;
  assign m_vec_data  = vec_data_reg;

endmodule
