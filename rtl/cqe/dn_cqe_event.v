// ----------------------------------------------------------------------------
// dn_cqe_event.v
// Fatal and CQ error events
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_cqe_event (
    input  wire                 clk,
    input  wire                 rst,
    input  wire                 fatal_valid,
    input  wire                 s_cqerr_valid,
    input  wire [`DN_CQN_W-1:0] s_cqerr_cqn,
    output wire                 cqerr_room,
    output wire                 m_event_valid,
    input  wire                 m_event_ready,
    output wire [         39:0] m_event_data
);

  localparam EVENT_DEPTH = 8;
  localparam [3:0] EVENT_ROOM = EVENT_DEPTH;

  // ==========================================================================
  // CQ error queue
  // ==========================================================================
  wire                 cq_event_valid;
  wire [`DN_CQN_W-1:0] cq_event_cqn;
  wire [          3:0] cq_event_count;
  wire                 cq_event_pop;
  reg                  fatal_pending_reg;

  assign cqerr_room = cq_event_count < EVENT_ROOM - 4'd2;

  dn_fifo #(
      .WIDTH(`DN_CQN_W),
      .DEPTH(EVENT_DEPTH)
  ) u_cq_events (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_cqerr_valid),
      // slang lint_off empty-output-connection
      /* verilator lint_off PINCONNECTEMPTY */
      .s_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      // slang lint_on empty-output-connection
      .s_data (s_cqerr_cqn),
      .m_valid(cq_event_valid),
      .m_ready(cq_event_pop),
      .m_data (cq_event_cqn),
      .count  (cq_event_count)
  );

  // ==========================================================================
  // Event out, fatal first
  // ==========================================================================
  reg event_valid_reg;
  reg [39:0] event_data_reg;
  wire event_load = (~event_valid_reg | m_event_ready) & (fatal_pending_reg | cq_event_valid);
  wire fatal_load = event_load & fatal_pending_reg;

  assign cq_event_pop = event_load & ~fatal_pending_reg;

  always @(posedge clk) begin
    if (rst) begin
      fatal_pending_reg <= 1'b0;
      event_valid_reg   <= 1'b0;
    end else begin
      // one fatal event, so a failing event queue write cannot repeat it
      if (fatal_valid) begin
        fatal_pending_reg <= 1'b1;
      end else if (fatal_load) begin
        fatal_pending_reg <= 1'b0;
      end
      if (event_load) begin
        event_valid_reg <= 1'b1;
      end else if (m_event_ready) begin
        event_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (event_load) begin
      event_data_reg <= fatal_pending_reg ? {24'd0, 8'd0, `DN_EV_FATAL} :
          {14'd0, cq_event_cqn, 8'd0, `DN_EV_CQ_ERROR};
    end
  end

  assign m_event_valid = event_valid_reg;
  assign m_event_data  = event_data_reg;

endmodule
