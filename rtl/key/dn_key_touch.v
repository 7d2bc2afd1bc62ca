// ----------------------------------------------------------------------------
// dn_key_touch.v
// Touch queues of the parser and prefetcher
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_key_touch #(
    parameter DEPTH = 4
) (
    input wire clk,
    input wire rst,

    // receive parser touches
    input  wire                  s_touch_valid,
    input  wire [`DN_KREQ_W-1:0] s_touch_data,
    output wire                  touch_room,

    // prefetcher touches
    input  wire                  s_wtouch_valid,
    input  wire [`DN_KREQ_W-1:0] s_wtouch_data,
    output wire                  wtouch_room,

    // head to the arbiter
    output wire                  touch_valid,
    input  wire                  touch_take,
    output wire [`DN_KREQ_W-1:0] touch_data,
    output wire                  rtouch_valid,
    output wire                  wtouch_valid,
    output wire                  wtouch_pick
);

  // A touch only warms the caches, so one that finds its queue full is
  // dropped and neither the receive parser nor the prefetcher ever waits.
  wire [`DN_KREQ_W-1:0] rtouch_data;
  wire [`DN_KREQ_W-1:0] wtouch_data;

  dn_fifo #(
      .WIDTH(`DN_KREQ_W),
      .DEPTH(DEPTH)
  ) u_touch_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_touch_valid & touch_room),
      .s_ready(touch_room),
      .s_data (s_touch_data),
      .m_valid(rtouch_valid),
      .m_ready(touch_take & ~wtouch_pick),
      .m_data (rtouch_data),
      // slang lint_off empty-output-connection
      /* verilator lint_off PINCONNECTEMPTY */
      .count  ()
      /* verilator lint_on PINCONNECTEMPTY */
      // slang lint_on empty-output-connection
  );

  dn_fifo #(
      .WIDTH(`DN_KREQ_W),
      .DEPTH(DEPTH)
  ) u_wtouch_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_wtouch_valid & wtouch_room),
      .s_ready(wtouch_room),
      .s_data (s_wtouch_data),
      .m_valid(wtouch_valid),
      .m_ready(touch_take & wtouch_pick),
      .m_data (wtouch_data),
      // slang lint_off empty-output-connection
      /* verilator lint_off PINCONNECTEMPTY */
      .count  ()
      /* verilator lint_on PINCONNECTEMPTY */
      // slang lint_on empty-output-connection
  );

  // round robin between the two queues
  reg wtouch_turn_reg;

  assign wtouch_pick = wtouch_valid & (~rtouch_valid | wtouch_turn_reg);
  assign touch_valid = rtouch_valid | wtouch_valid;
  assign touch_data  = wtouch_pick ? wtouch_data : rtouch_data;

  always @(posedge clk) begin
    if (rst) begin
      wtouch_turn_reg <= 1'b0;
    end else if (touch_take) begin
      wtouch_turn_reg <= ~wtouch_pick;
    end
  end

endmodule
