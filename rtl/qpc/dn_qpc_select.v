// ----------------------------------------------------------------------------
// dn_qpc_select.v
// Lookup selection and tag stage registers
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_qpc_select #(
    parameter WAIT_W = 4
) (
    input  wire                    clk,
    input  wire                    rst,
    input  wire                    init_done,
    // transmit-side clients
    input  wire                    s_wctx_valid,
    output wire                    s_wctx_ready,
    input  wire [`DN_CTXREQ_W-1:0] s_wctx_data,
    input  wire                    s_sctx_valid,
    output wire                    s_sctx_ready,
    input  wire [`DN_CTXREQ_W-1:0] s_sctx_data,
    input  wire                    s_cctx_valid,
    output wire                    s_cctx_ready,
    input  wire [`DN_CTXREQ_W-1:0] s_cctx_data,
    input  wire                    cmd_valid,
    output wire                    cmd_ready,
    input  wire [             1:0] cmd_op,
    input  wire [             1:0] cmd_pin,
    input  wire [   `DN_QPN_W-1:0] cmd_qpn,
    input  wire                    s_qpst_valid,
    output wire                    s_qpst_ready,
    input  wire [  `DN_QPST_W-1:0] s_qpst_data,
    input  wire                    reload_valid,
    output wire                    reload_ready,
    input  wire [   `DN_QPN_W-1:0] reload_qpn,
    // receive-side client
    input  wire                    s_rctx_valid,
    output wire                    s_rctx_ready,
    input  wire [`DN_CTXREQ_W-1:0] s_rctx_data,
    // parked requests
    input  wire                    tx_replay_valid,
    input  wire [      WAIT_W-1:0] tx_replay_index,
    input  wire [`DN_QPCREQ_W-1:0] tx_replay_req,
    input  wire                    tx_room,
    output wire                    tx_take_replay,
    input  wire                    rx_replay_valid,
    input  wire [      WAIT_W-1:0] rx_replay_index,
    input  wire [`DN_QPCREQ_W-1:0] rx_replay_req,
    input  wire                    rx_room,
    output wire                    rx_take_replay,
    // table reads of the selected requests
    output wire                    tx_rd_en,
    output wire [   `DN_QPN_W-1:0] tx_rd_qpn,
    output wire                    rx_rd_en,
    output wire [   `DN_QPN_W-1:0] rx_rd_qpn,
    // tag stage
    output reg                     tx_st1_valid,
    output reg                     tx_st1_replay,
    output reg  [      WAIT_W-1:0] tx_st1_widx,
    output reg  [`DN_QPCREQ_W-1:0] tx_st1_req,
    output reg                     rx_st1_valid,
    output reg                     rx_st1_replay,
    output reg  [      WAIT_W-1:0] rx_st1_widx,
    output reg  [`DN_QPCREQ_W-1:0] rx_st1_req
);

  // ==========================================================================
  // Request bundle helpers
  // ==========================================================================
  function [`DN_QPCREQ_W-1:0] pack_req;
    input [2:0] source;
    input [`DN_CTXREQ_W-1:0] request;
    begin
      pack_req = {
        source,
        `DN_QPCOP_LOOKUP,
        request[`DN_CTXREQ_PIN],
        request[`DN_CTXREQ_TAG],
        request[`DN_CTXREQ_QPN]
      };
    end
  endfunction

  function [2:0] pick5;
    input [4:0] request;
    input [2:0] last;
    integer k;
    reg [3:0] index;
    reg [7:0] padded;
    reg found;
    begin
      padded = {3'b000, request};
      pick5  = 3'd0;
      found  = 1'b0;
      for (k = 1; k <= 5; k = k + 1) begin
        index = {1'b0, last} + k[3:0];
        if (index >= 4'd5) index = index - 4'd5;
        if (!found && padded[index[2:0]]) begin
          pick5 = index[2:0];
          found = 1'b1;
        end
      end
    end
  endfunction

  // ==========================================================================
  // Transmit side
  // ==========================================================================
  reg  [2:0] tx_last_reg;
  reg        tx_last_replay_reg;

  // a kept line's reload shares the state change's turn and yields to it
  wire       state_turn = s_qpst_valid || reload_valid;
  wire [4:0] tx_new = {state_turn, cmd_valid, s_cctx_valid, s_sctx_valid, s_wctx_valid};
  wire [2:0] tx_pick = pick5(tx_new, tx_last_reg);
  wire       tx_any_new = (|tx_new) && tx_room && init_done && !rst;
  wire       tx_take_new = tx_any_new && !tx_take_replay;

  assign tx_take_replay = tx_replay_valid && !rst && (!tx_any_new || !tx_last_replay_reg);

  reg [`DN_QPCREQ_W-1:0] tx_new_req;
  always @(*) begin
    case (tx_pick)
      3'd0: tx_new_req = pack_req(`DN_QPCSRC_WCTX, s_wctx_data);
      3'd1: tx_new_req = pack_req(`DN_QPCSRC_SCTX, s_sctx_data);
      3'd2: tx_new_req = pack_req(`DN_QPCSRC_CCTX, s_cctx_data);
      3'd3: tx_new_req = {`DN_QPCSRC_CMD, cmd_op, cmd_pin, 8'd0, cmd_qpn};
      default: begin
        if (s_qpst_valid) begin
          tx_new_req = {
            `DN_QPCSRC_QPST,
            `DN_QPCOP_STATE,
            `DN_PIN_NONE,
            5'd0,
            s_qpst_data[`DN_QPST_STATE],
            s_qpst_data[`DN_QPST_QPN]
          };
        end else begin
          tx_new_req = {`DN_QPCSRC_QPST, `DN_QPCOP_LOOKUP, `DN_PIN_NONE, 8'd0, reload_qpn};
        end
      end
    endcase
  end

  assign s_wctx_ready = tx_take_new && (tx_pick == 3'd0);
  assign s_sctx_ready = tx_take_new && (tx_pick == 3'd1);
  assign s_cctx_ready = tx_take_new && (tx_pick == 3'd2);
  assign cmd_ready    = tx_take_new && (tx_pick == 3'd3);
  assign s_qpst_ready = tx_take_new && (tx_pick == 3'd4) && s_qpst_valid;
  assign reload_ready = tx_take_new && (tx_pick == 3'd4) && !s_qpst_valid;
  wire [`DN_QPCREQ_W-1:0] tx_sel_req = tx_take_replay ? tx_replay_req : tx_new_req;

  assign tx_rd_qpn = tx_sel_req[`DN_QPCREQ_QPN];
  assign tx_rd_en  = tx_take_replay || tx_take_new;

  // ==========================================================================
  // Receive side
  // ==========================================================================
  reg  rx_last_replay_reg;

  wire rx_any_new = s_rctx_valid && rx_room && init_done && !rst;
  wire rx_take_new = rx_any_new && !rx_take_replay;

  assign rx_take_replay = rx_replay_valid && !rst && (!rx_any_new || !rx_last_replay_reg);
  wire [`DN_QPCREQ_W-1:0] rx_sel_req = rx_take_replay ? rx_replay_req : pack_req(
      `DN_QPCSRC_RCTX, s_rctx_data
  );

  assign s_rctx_ready = rx_take_new;
  assign rx_rd_qpn    = rx_sel_req[`DN_QPCREQ_QPN];
  assign rx_rd_en     = rx_take_replay || rx_take_new;

  // ==========================================================================
  // Tag stage registers
  // ==========================================================================
  always @(posedge clk) begin
    if (rst) begin
      tx_st1_valid       <= 1'b0;
      rx_st1_valid       <= 1'b0;
      tx_last_reg        <= 3'd4;
      tx_last_replay_reg <= 1'b0;
      rx_last_replay_reg <= 1'b0;
    end else begin
      tx_st1_valid       <= tx_rd_en;
      rx_st1_valid       <= rx_rd_en;
      tx_last_replay_reg <= tx_take_replay;
      rx_last_replay_reg <= rx_take_replay;
      if (tx_take_new) begin
        tx_last_reg <= tx_pick;
      end
    end
  end

  always @(posedge clk) begin
    tx_st1_req    <= tx_sel_req;
    tx_st1_replay <= tx_take_replay;
    tx_st1_widx   <= tx_replay_index;
    rx_st1_req    <= rx_sel_req;
    rx_st1_replay <= rx_take_replay;
    rx_st1_widx   <= rx_replay_index;
  end

endmodule
