// ----------------------------------------------------------------------------
// dn_key_chk.sv
// Key cache handshake, answer and command checks
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_key_chk (
    input wire                   clk,
    input wire                   rst,
    input wire                   init_done,
    input wire                   s_skey_valid,
    input wire                   s_skey_ready,
    input wire [ `DN_KREQ_W-1:0] s_skey_data,
    input wire                   m_skey_rsp_valid,
    input wire [ `DN_KRSP_W-1:0] m_skey_rsp_data,
    input wire                   s_pkey_valid,
    input wire                   s_pkey_ready,
    input wire [ `DN_KREQ_W-1:0] s_pkey_data,
    input wire                   m_pkey_rsp_valid,
    input wire [ `DN_KRSP_W-1:0] m_pkey_rsp_data,
    input wire                   s_lkey_valid,
    input wire                   s_lkey_ready,
    input wire [ `DN_KREQ_W-1:0] s_lkey_data,
    input wire                   m_lkey_rsp_valid,
    input wire [ `DN_KRSP_W-1:0] m_lkey_rsp_data,
    input wire                   m_keyrd_valid,
    input wire                   m_keyrd_ready,
    input wire [`DN_RDREQ_W-1:0] m_keyrd_data,
    input wire                   s_keyrd_rsp_valid,
    input wire [`DN_RDDAT_W-1:0] s_keyrd_rsp_data,
    input wire                   s_cmd_valid,
    input wire                   cmd_done,
    input wire                   inv_busy,
    input wire                   e_read,
    input wire                   mpt_install_valid,
    input wire                   mtt_install_valid,
    input wire                   a_take,
    input wire                   fill_install,
    input wire                   miss_room,
    input wire                   miss_room_shared,
    input wire                   read_issue,
    input wire                   read_queue_room,
    input wire                   s_touch_valid,
    input wire                   touch_room,
    input wire                   s_wtouch_valid,
    input wire                   wtouch_room,
    input wire                   rtouch_valid,
    input wire                   wtouch_valid,
    input wire                   wtouch_pick,
    input wire                   touch_take,
    input wire                   port_take,
    input wire [            3:0] touch_held,
    input wire                   line_check,
    input wire                   line_room,
    input wire [            3:0] line_held,
    input wire                   g_touch_new,
    input wire                   g_touch_miss,
    input wire                   g_touch_join,
    input wire                   g_touch_retry,
    input wire                   line_write,
    input wire [`DN_KEY_WAYS-1:0] line_way_hit,
    input wire [             7:0] install_ages
);

  // miss entries open to touches (microarchitecture, section 9.4)
  localparam int TOUCH_LIMIT = 4;
  localparam int LINE_LIMIT = 6;

  // ==========================================================================
  // Handshakes hold until taken
  // ==========================================================================
  property hold(valid, ready, data);
    @(posedge clk) disable iff (rst) valid && !ready |=> valid && $stable(
        data
    );
  endproperty

  a_skey_hold :
  assert property (hold(s_skey_valid, s_skey_ready, s_skey_data));
  a_pkey_hold :
  assert property (hold(s_pkey_valid, s_pkey_ready, s_pkey_data));
  a_lkey_hold :
  assert property (hold(s_lkey_valid, s_lkey_ready, s_lkey_data));
  a_keyrd_hold :
  assert property (hold(m_keyrd_valid, m_keyrd_ready, m_keyrd_data));

  // nothing is taken or answered in reset or before the caches are cleared
  a_reset_ready :
  assert property (@(posedge clk)
    (rst || !init_done) |-> !s_skey_ready && !s_pkey_ready && !s_lkey_ready);
  bit reset_edge_reg = 1'b0;

  always @(posedge clk) reset_edge_reg <= rst;

  a_reset_valid :
  assert property (@(posedge clk)
    rst && reset_edge_reg |-> !m_skey_rsp_valid && !m_pkey_rsp_valid && !m_lkey_rsp_valid &&
      !m_keyrd_valid && !cmd_done);

  // a ready is only given to a port that asks
  a_ready_valid :
  assert property (@(posedge clk) disable iff (rst)
    (!s_skey_ready || s_skey_valid) && (!s_pkey_ready || s_pkey_valid) &&
    (!s_lkey_ready || s_lkey_valid));

  // one lookup a cycle in all, and one answer
  a_one_take :
  assert property (@(posedge clk) disable iff (rst) $onehot0(
      {s_skey_ready, s_pkey_ready, s_lkey_ready}
  ));
  a_one_answer :
  assert property (@(posedge clk) disable iff (rst) $onehot0(
      {m_skey_rsp_valid, m_pkey_rsp_valid, m_lkey_rsp_valid}
  ));

  // fills are one beat
  a_fill_beats :
  assert property (@(posedge clk) disable iff (rst)
    m_keyrd_valid |-> m_keyrd_data[`DN_RDREQ_BEATS] == 3'd1 &&
      m_keyrd_data[6:0] == 7'd0);

  // ==========================================================================
  // Internal ordering
  // ==========================================================================
  // the key RAM port and the line RAM port are never asked twice
  a_mpt_port :
  assert property (@(posedge clk) disable iff (rst) !(a_take && mpt_install_valid));
  a_line_port :
  assert property (@(posedge clk) disable iff (rst) !(e_read && line_write));
  a_line_freeze :
  assert property (@(posedge clk) disable iff (rst) !(a_take && line_write));

  // a translation fill is written in the cycle after its way is chosen
  a_line_write :
  assert property (@(posedge clk) disable iff (rst) mtt_install_valid |=> line_write);

  // a line is held by one way of its set at most
  a_line_one_way :
  assert property (@(posedge clk) disable iff (rst) $onehot0(line_way_hit));

  // the order of use of the set that takes a fill names each way once
  a_install_ages :
  assert property (@(posedge clk) disable iff (rst)
    mtt_install_valid |->
      $onehot({install_ages[1:0] == 2'd0, install_ages[3:2] == 2'd0,
               install_ages[5:4] == 2'd0, install_ages[7:6] == 2'd0}) &&
      $onehot({install_ages[1:0] == 2'd1, install_ages[3:2] == 2'd1,
               install_ages[5:4] == 2'd1, install_ages[7:6] == 2'd1}) &&
      $onehot({install_ages[1:0] == 2'd2, install_ages[3:2] == 2'd2,
               install_ages[5:4] == 2'd2, install_ages[7:6] == 2'd2}));

  // every fill that is not barred by an invalidate is installed
  a_fill_installed :
  assert property (@(posedge clk) disable iff (rst)
    fill_install |=> mpt_install_valid || mtt_install_valid);

  // a host read always finds room in its queue
  a_read_room :
  assert property (@(posedge clk) disable iff (rst) read_issue |-> read_queue_room);

  // a retry is answered only when the miss table had no entry open to the
  // port, which is any entry for the responder's port, a shared one within
  // the line checks' share for a line check and a shared one for the others
  wire [2:0] answer_status = m_skey_rsp_valid ? m_skey_rsp_data[`DN_KRSP_STATUS] :
                             m_pkey_rsp_valid ? m_pkey_rsp_data[`DN_KRSP_STATUS] :
                                                m_lkey_rsp_data[`DN_KRSP_STATUS];
  wire answer_any = m_skey_rsp_valid || m_pkey_rsp_valid || m_lkey_rsp_valid;

  a_retry_full :
  assert property (@(posedge clk) disable iff (rst)
    answer_any && answer_status == `DN_KS_RETRY |->
      (m_pkey_rsp_valid ? !$past(miss_room) :
       $past(line_check) ? !$past(line_room) : !$past(miss_room_shared)));

  // line checks hold at most their share of the miss table
  a_line_held :
  assert property (@(posedge clk) disable iff (rst) line_held <= LINE_LIMIT);

  // no lookup starts while an invalidate marks and clears
  a_inv_quiet :
  assert property (@(posedge clk) disable iff (rst) inv_busy |-> !a_take);

  // ==========================================================================
  // Touches
  // ==========================================================================
  // a touch takes only a cycle that no port or replay asks for
  a_touch_idle :
  assert property (@(posedge clk) disable iff (rst) touch_take |-> !port_take);

  // touches hold at most their share of the miss table
  a_touch_held :
  assert property (@(posedge clk) disable iff (rst) touch_held <= TOUCH_LIMIT);

  // a touch never raises a port's ready
  a_touch_no_ready :
  assert property (@(posedge clk) disable iff (rst)
    touch_take |-> !s_skey_ready && !s_pkey_ready && !s_lkey_ready);

  // Two waiting queues are taken in turn. The first take after reset has no
  // turn to check.
  logic last_pick_reg;
  logic last_known_reg;

  always @(posedge clk) begin
    if (rst) begin
      last_known_reg <= 1'b0;
    end else if (touch_take) begin
      last_known_reg <= 1'b1;
      last_pick_reg  <= wtouch_pick;
    end
  end

  a_touch_turn :
  assert property (@(posedge clk) disable iff (rst)
    touch_take && rtouch_valid && wtouch_valid && last_known_reg |-> wtouch_pick != last_pick_reg);

  // a take names a queue that holds a touch
  a_touch_pick :
  assert property (@(posedge clk) disable iff (rst)
    touch_take |-> (wtouch_pick ? wtouch_valid : rtouch_valid));

  int touches_offered = 0;
  int touches_dropped = 0;
  int touches_done = 0;
  int touches_missed = 0;
  int touches_joined = 0;
  int touches_refused = 0;

  always @(posedge clk) begin
    if (!rst) begin
      if (s_touch_valid) begin
        touches_offered++;
        if (!touch_room) touches_dropped++;
      end
      if (s_wtouch_valid) begin
        touches_offered++;
        if (!wtouch_room) touches_dropped++;
      end
      if (g_touch_new) begin
        touches_done++;
        if (g_touch_miss) touches_missed++;
        if (g_touch_join) touches_joined++;
        if (g_touch_retry) touches_refused++;
      end
    end
  end

  final begin
    if (touches_offered != 0)
      $display("%m: %0d touches offered, %0d dropped on a full queue, %0d looked up, %0d took a miss entry, %0d met a read in flight, %0d found no entry",
               touches_offered, touches_dropped, touches_done, touches_missed, touches_joined,
               touches_refused);
  end

  // ==========================================================================
  // Answers only for open requests, commands answered once
  // ==========================================================================
  bit         open_reg  [3] [int];
  wire        take      [3];
  wire [15:0] take_tag  [3];
  wire        answer    [3];
  wire [15:0] answer_tag[3];

  assign take[0]       = s_skey_valid && s_skey_ready;
  assign take[1]       = s_pkey_valid && s_pkey_ready;
  assign take[2]       = s_lkey_valid && s_lkey_ready;
  assign take_tag[0]   = s_skey_data[`DN_KREQ_TAG];
  assign take_tag[1]   = s_pkey_data[`DN_KREQ_TAG];
  assign take_tag[2]   = s_lkey_data[`DN_KREQ_TAG];
  assign answer[0]     = m_skey_rsp_valid;
  assign answer[1]     = m_pkey_rsp_valid;
  assign answer[2]     = m_lkey_rsp_valid;
  assign answer_tag[0] = m_skey_rsp_data[`DN_KRSP_TAG];
  assign answer_tag[1] = m_pkey_rsp_data[`DN_KRSP_TAG];
  assign answer_tag[2] = m_lkey_rsp_data[`DN_KRSP_TAG];

  bit answer_open[3];
  bit take_fresh [3];

  always @(posedge clk) begin
    for (int c = 0; c < 3; c++) begin
      if (rst) begin
        open_reg[c].delete();
      end else begin
        if (answer[c]) open_reg[c].delete(int'(answer_tag[c]));
        if (take[c]) open_reg[c][int'(take_tag[c])] = 1'b1;
      end
    end
  end

  always @* begin
    for (int c = 0; c < 3; c++) begin
      answer_open[c] = open_reg[c].exists(int'(answer_tag[c]));
      take_fresh[c]  = !open_reg[c].exists(int'(take_tag[c]));
    end
  end

  genvar g;
  generate
    for (g = 0; g < 3; g = g + 1) begin : g_port
      a_answer_open :
      assert property (@(posedge clk) disable iff (rst) answer[g] |-> answer_open[g]);
      a_take_new :
      assert property (@(posedge clk) disable iff (rst) take[g] |-> take_fresh[g]);
    end
  endgenerate

  reg cmd_busy_reg;

  always @(posedge clk) begin
    if (rst) begin
      cmd_busy_reg <= 1'b0;
    end else if (s_cmd_valid) begin
      cmd_busy_reg <= 1'b1;
    end else if (cmd_done) begin
      cmd_busy_reg <= 1'b0;
    end
  end

  a_cmd_answer :
  assert property (@(posedge clk) disable iff (rst) cmd_done |-> cmd_busy_reg);

endmodule

bind dn_key dn_key_chk chk (
    .clk              (clk),
    .rst              (rst),
    .init_done        (init_done),
    .s_skey_valid     (s_skey_valid),
    .s_skey_ready     (s_skey_ready),
    .s_skey_data      (s_skey_data),
    .m_skey_rsp_valid (m_skey_rsp_valid),
    .m_skey_rsp_data  (m_skey_rsp_data),
    .s_pkey_valid     (s_pkey_valid),
    .s_pkey_ready     (s_pkey_ready),
    .s_pkey_data      (s_pkey_data),
    .m_pkey_rsp_valid (m_pkey_rsp_valid),
    .m_pkey_rsp_data  (m_pkey_rsp_data),
    .s_lkey_valid     (s_lkey_valid),
    .s_lkey_ready     (s_lkey_ready),
    .s_lkey_data      (s_lkey_data),
    .m_lkey_rsp_valid (m_lkey_rsp_valid),
    .m_lkey_rsp_data  (m_lkey_rsp_data),
    .m_keyrd_valid    (m_keyrd_valid),
    .m_keyrd_ready    (m_keyrd_ready),
    .m_keyrd_data     (m_keyrd_data),
    .s_keyrd_rsp_valid(s_keyrd_rsp_valid),
    .s_keyrd_rsp_data (s_keyrd_rsp_data),
    .s_cmd_valid      (s_cmd_valid),
    .cmd_done         (cmd_done),
    .inv_busy         (inv_busy),
    .e_read           (e_read),
    .mpt_install_valid(mpt_install_valid),
    .mtt_install_valid(mtt_install_valid),
    .a_take           (a_take),
    .fill_install     (u_miss.fill_install),
    .miss_room        (miss_room),
    .miss_room_shared (miss_room_shared),
    .read_issue       (u_miss.read_valid_reg),
    .read_queue_room  (u_miss.u_read_queue.s_ready),
    .s_touch_valid    (s_touch_valid),
    .touch_room       (touch_room),
    .s_wtouch_valid   (s_wtouch_valid),
    .wtouch_room      (wtouch_room),
    .rtouch_valid     (rtouch_valid),
    .wtouch_valid     (wtouch_valid),
    .wtouch_pick      (wtouch_pick),
    .touch_take       (touch_take),
    .port_take        (port_take),
    .touch_held       (touch_held_reg),
    .line_check       (g_line_check),
    .line_room        (line_room_miss),
    .line_held        (line_held_reg),
    .g_touch_new      (g_valid_reg && g_touch && !g_replay),
    .g_touch_miss     (miss_valid),
    .g_touch_join     (touch_joins),
    .g_touch_retry    (g_respond && g_status == `DN_KS_RETRY),
    .line_write       (line_write),
    .line_way_hit     (u_lines.way_hit),
    .install_ages     (u_lines.install_ages)
);
