// ----------------------------------------------------------------------------
// dn_key_hold_chk.sv
// RX cell hold of WRITE frames and rkey touches
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_key_hold_chk (
    input logic                    clk,
    input logic                    rst,
    input logic                    desc_valid,
    input logic [`DN_RX_PID_W-1:0] desc_pid,
    input logic [ `DN_RXPKT_W-1:0] desc_data,
    input logic                    list_valid,
    input logic [`DN_RX_PID_W-1:0] list_pid,
    input logic [             4:0] list_count,
    input logic                    s_rxdone_resp_valid,
    input logic [`DN_RX_PID_W-1:0] s_rxdone_resp_data,
    input logic                    m_touch_valid,
    input logic [  `DN_KREQ_W-1:0] m_touch_data
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (rst);

  // ==========================================================================
  // Touch fields
  // ==========================================================================
  // a touch carries no tag, PD or rights, and always asks as a remote lookup
  a_touch_fields :
  assert property (m_touch_valid |->
    m_touch_data[`DN_KREQ_TAG] == '0 && m_touch_data[`DN_KREQ_PD] == '0 &&
      m_touch_data[`DN_KREQ_ACCESS] == '0 && m_touch_data[`DN_KREQ_REMOTE]);

  // ==========================================================================
  // Hold of stored WRITE frames, parse to release
  // ==========================================================================
  function automatic bit is_write(logic [7:0] opcode);
    return opcode inside {`DN_OP_WRITE_FIRST, `DN_OP_WRITE_MIDDLE, `DN_OP_WRITE_LAST,
                          `DN_OP_WRITE_LAST_IMM, `DN_OP_WRITE_ONLY, `DN_OP_WRITE_ONLY_IMM};
  endfunction

  longint cycle = 0;
  longint start_cycle[int];
  int     cells[int];
  int     frames = 0;
  int     touches = 0;
  longint hold_sum = 0;
  longint hold_max = 0;
  longint cell_cycles = 0;
  int     held_now = 0;
  int     held_peak = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst) begin
      start_cycle.delete();
      cells.delete();
      held_now = 0;
    end else begin
      if (m_touch_valid) touches++;
      if (s_rxdone_resp_valid && start_cycle.exists(int'(s_rxdone_resp_data))) begin
        automatic int     pid = int'(s_rxdone_resp_data);
        automatic longint hold = cycle - start_cycle[pid];
        automatic int     count = cells.exists(pid) ? cells[pid] : 1;
        frames++;
        hold_sum += hold;
        if (hold > hold_max) hold_max = hold;
        cell_cycles += hold * count;
        held_now -= count;
        start_cycle.delete(pid);
        cells.delete(pid);
      end
      if (desc_valid && is_write(desc_data[`DN_RXPKT_OPCODE]) &&
          desc_data[`DN_RXPKT_PAYLOAD_LEN] != '0) begin
        start_cycle[int'(desc_pid)] = cycle;
        cells[int'(desc_pid)] = 1;
        held_now++;
      end
      if (list_valid && start_cycle.exists(int'(list_pid))) begin
        held_now += int'(list_count) - cells[int'(list_pid)];
        cells[int'(list_pid)] = int'(list_count);
      end
      if (held_now > held_peak) held_peak = held_now;
    end
  end

  final begin
    $display("%m: %0d rkey touches, %0d WRITE frames placed, hold mean %0d max %0d cycles, %0d cell-cycles, peak %0d WRITE cells held",
             touches, frames, frames ? hold_sum / frames : 0, hold_max, cell_cycles,
             held_peak);
  end

endmodule

bind dn_rxp dn_key_hold_chk u_key_hold_chk (
    .clk                (clk),
    .rst                (rst),
    .desc_valid         (desc_valid),
    .desc_pid           (desc_pid),
    .desc_data          (desc_data),
    .list_valid         (list_valid),
    .list_pid           (list_pid),
    .list_count         (list_count),
    .s_rxdone_resp_valid(s_rxdone_resp_valid),
    .s_rxdone_resp_data (s_rxdone_resp_data),
    .m_touch_valid      (m_touch_valid),
    .m_touch_data       (m_touch_data)
);
