// ----------------------------------------------------------------------------
// dn_link_channel.sv
// One link direction with delay, loss, reordering and corruption
// ----------------------------------------------------------------------------
module dn_link_channel
  import dn_tb_pkg::*;
  import dn_roce_pkg::*;
#(
  parameter int              DATA_BYTES = 128,
  parameter longint unsigned SEED       = 1
) (
  input  wire                     clk,
  input  wire                     rst,

  input  wire                     s_axis_tvalid,
  output wire                     s_axis_tready,
  input  wire [DATA_BYTES*8-1:0]  s_axis_tdata,
  input  wire [  DATA_BYTES-1:0]  s_axis_tkeep,
  input  wire                     s_axis_tlast,

  output wire                     m_axis_tvalid,
  input  wire                     m_axis_tready,
  output wire [DATA_BYTES*8-1:0]  m_axis_tdata,
  output wire [  DATA_BYTES-1:0]  m_axis_tkeep,
  output wire                     m_axis_tlast,
  output wire                     m_axis_tuser
);

  typedef struct {
    dn_frame         frame;
    longint unsigned due;
  } delayed_t;

  // A value of -1 in opcode or psn matches any frame.
  typedef struct {
    int              opcode;
    int unsigned     dqpn;
    int              psn;
    int unsigned     skip;
    int unsigned     count;
    bit              drop;
    int unsigned     delay;
    int unsigned     matched;
    int              rewrite;
    int unsigned     cut;
  } match_rule_t;

  // The first ACK or NAK to dqpn leaves delay cycles late as a NAK with this
  // syndrome and PSN, and answers to dqpn that arrive before it leaves are
  // dropped.
  typedef struct {
    int unsigned     dqpn;
    bit [23:0]       psn;
    bit [7:0]        syndrome;
    int unsigned     delay;
    bit              used;
    longint unsigned due;
  } nak_rule_t;

  // --------------------------------------------------------------------------
  // Settings and counters
  // --------------------------------------------------------------------------
  dn_rand          random            = new(SEED);
  int unsigned     latency           = 0;
  int unsigned     drop_permille     = 0;
  int unsigned     reorder_permille  = 0;
  int unsigned     duplicate_permille = 0;
  int unsigned     corrupt_permille  = 0;
  int unsigned     reorder_timeout   = 2000;
  bit              drop_numbers[int unsigned];
  bit              keep_observed     = 0;
  dn_frame         observed[$];
  bit              keep_delivered    = 0;
  dn_frame         delivered[$];
  match_rule_t     rules[$];
  nak_rule_t       nak_rules[$];

  longint unsigned cycle             = 0;
  longint unsigned frames_in         = 0;
  longint unsigned dropped           = 0;
  longint unsigned reordered         = 0;
  longint unsigned duplicated        = 0;
  longint unsigned corrupted         = 0;
  longint unsigned released_held     = 0;
  longint unsigned rule_dropped      = 0;
  longint unsigned rule_delayed      = 0;
  longint unsigned rule_rewritten    = 0;
  longint unsigned last_late_cycle   = 0;

  delayed_t        delay_queue[$];
  delayed_t        late_queue[$];
  dn_frame         held;
  longint unsigned held_since        = 0;
  longint unsigned held_due          = 0;

  // --------------------------------------------------------------------------
  // Ends
  // --------------------------------------------------------------------------
  dn_mac_tx_sink #(
    .DATA_BYTES (DATA_BYTES),
    .SEED       (SEED + 1)
  ) sink (
    .clk           (clk),
    .rst           (rst),
    .s_axis_tvalid (s_axis_tvalid),
    .s_axis_tready (s_axis_tready),
    .s_axis_tdata  (s_axis_tdata),
    .s_axis_tkeep  (s_axis_tkeep),
    .s_axis_tlast  (s_axis_tlast)
  );

  dn_mac_rx_source #(
    .DATA_BYTES (DATA_BYTES),
    .SEED       (SEED + 2)
  ) source (
    .clk           (clk),
    .rst           (rst),
    .m_axis_tvalid (m_axis_tvalid),
    .m_axis_tready (m_axis_tready),
    .m_axis_tdata  (m_axis_tdata),
    .m_axis_tkeep  (m_axis_tkeep),
    .m_axis_tlast  (m_axis_tlast),
    .m_axis_tuser  (m_axis_tuser)
  );

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------
  function automatic void set_lossless();
    drop_permille      = 0;
    reorder_permille   = 0;
    duplicate_permille = 0;
    corrupt_permille   = 0;
    drop_numbers.delete();
    rules = {};
  endfunction

  function automatic void set_impairments(int unsigned drop, int unsigned reorder,
                                          int unsigned duplicate, int unsigned corrupt);
    drop_permille      = drop;
    reorder_permille   = reorder;
    duplicate_permille = duplicate;
    corrupt_permille   = corrupt;
  endfunction

  function automatic void set_latency(int unsigned cycles);
    latency = cycles;
  endfunction

  function automatic void drop_frame(int unsigned number);
    drop_numbers[number] = 1'b1;
  endfunction

  // Drops the frame that is the (skip + 1)th to match.
  function automatic void drop_match(int opcode, int unsigned dqpn, int psn,
                                     int unsigned skip = 0);
    match_rule_t rule;
    rule = '{opcode, dqpn, psn, skip, 1, 1'b1, 0, 0, -1, 0};
    rules.push_back(rule);
  endfunction

  // Drops every frame for dqpn from now on, as a peer that never answers.
  function automatic void drop_all(int unsigned dqpn);
    match_rule_t rule;
    rule = '{-1, dqpn, -1, 0, 0, 1'b1, 0, 0, -1, 0};
    rules.push_back(rule);
  endfunction

  // Holds count matching frames, after the first skip, for cycles cycles
  // each, while later frames pass them. A count of 0 holds every match.
  function automatic void delay_match(int opcode, int unsigned dqpn, int psn,
                                      int unsigned cycles, int unsigned skip = 0,
                                      int unsigned count = 1);
    match_rule_t rule;
    rule = '{opcode, dqpn, psn, skip, count, 1'b0, cycles, 0, -1, 0};
    rules.push_back(rule);
  endfunction

  // Sends every frame that a delay rule holds at the next edge, for tests
  // that release a held frame on an event rather than after a fixed time.
  function automatic void release_held();
    foreach (late_queue[i]) begin
      late_queue[i].due = cycle;
    end
  endfunction

  // A peer that answers the request at psn of the QP behind dqpn with a NAK,
  // whatever the engine answered first, and answers nothing else until the
  // NAK has left
  function automatic void nak_first(int unsigned dqpn, bit [23:0] psn, bit [7:0] syndrome,
                                    int unsigned delay = 0);
    nak_rules.push_back('{dqpn, psn, syndrome, delay, 1'b0, 0});
  endfunction

  // The first frame that matches is sent with the new opcode and cut bytes
  // taken off its payload (rewrite_response in dn_roce_pkg).
  function automatic void rewrite_match(int opcode, int unsigned dqpn, int psn,
                                        bit [7:0] new_opcode, int unsigned cut = 0);
    match_rule_t rule;
    rule = '{opcode, dqpn, psn, 0, 1, 1'b0, 0, 0, int'(new_opcode), cut};
    rules.push_back(rule);
  endfunction

  // Frames that each rule has acted on so far
  function automatic int unsigned rule_hits(int unsigned index);
    if (index >= rules.size() || rules[index].matched <= rules[index].skip) begin
      return 0;
    end
    return rules[index].matched - rules[index].skip;
  endfunction

  function automatic void reseed(longint unsigned seed);
    random.reseed(seed);
  endfunction

  function automatic longint unsigned frames_out();
    return source.frames_sent;
  endfunction

  function automatic bit idle();
    return (sink.frames.size() == 0) && (delay_queue.size() == 0) && (held == null) &&
           (late_queue.size() == 0) && source.idle();
  endfunction

  task automatic wait_idle();
    while (!idle()) begin
      @(posedge clk);
    end
  endtask

  function automatic void report(string name);
    $display("%m %s: in %0d out %0d dropped %0d reordered %0d duplicated %0d corrupted %0d held by rule %0d",
             name, frames_in, source.frames_sent, dropped, reordered, duplicated, corrupted,
             rule_delayed);
  endfunction

  // --------------------------------------------------------------------------
  // Impairment
  // --------------------------------------------------------------------------
  function automatic void push_delayed(dn_frame frame, longint unsigned due);
    delayed_t item;
    item.frame = frame;
    item.due   = due;
    delay_queue.push_back(item);
  endfunction

  function automatic void corrupt(dn_frame frame);
    int unsigned position;
    position = random.below(frame.data.size() * 8);
    frame.data[position / 8] = frame.data[position / 8] ^ byte'(1 << (position % 8));
  endfunction

  // Returns the first rule that takes this frame: 1 drop, 2 delay, 3 rewrite,
  // 0 none.
  function automatic int unsigned apply_rules(dn_frame frame, output int unsigned delay,
                                              output int rewrite, output int unsigned cut);
    int unsigned bth;
    bit [7:0]    opcode;
    bit [23:0]   dqpn;
    bit [23:0]   psn;

    delay   = 0;
    rewrite = -1;
    cut     = 0;
    if (rules.size() == 0 || frame.data.size() < 14) begin
      return 0;
    end
    bth = ({frame.data[12], frame.data[13]} == 16'h86dd) ? 62 : 42;
    if (frame.data.size() < bth + 12) begin
      return 0;
    end
    opcode = frame.data[bth];
    dqpn   = {frame.data[bth+5], frame.data[bth+6], frame.data[bth+7]};
    psn    = {frame.data[bth+9], frame.data[bth+10], frame.data[bth+11]};
    foreach (rules[r]) begin
      if ((rules[r].opcode >= 0 && opcode != 8'(rules[r].opcode)) ||
          dqpn != 24'(rules[r].dqpn) ||
          (rules[r].psn >= 0 && psn != 24'(rules[r].psn))) begin
        continue;
      end
      if (rules[r].count != 0 && rules[r].matched >= rules[r].skip + rules[r].count) begin
        continue;
      end
      rules[r].matched++;
      if (rules[r].matched <= rules[r].skip) begin
        continue;
      end
      delay   = rules[r].delay;
      rewrite = rules[r].rewrite;
      cut     = rules[r].cut;
      if (rewrite >= 0) begin
        return 3;
      end
      return rules[r].drop ? 1 : 2;
    end
    return 0;
  endfunction

  // What the NAK rules do with a frame: 0 nothing, 1 rewritten as frame to
  // leave at due, 2 dropped
  function automatic int unsigned nak_answer(dn_frame arrived, output dn_frame frame,
                                             output longint unsigned due);
    dn_roce_packet packet;
    string         why;
    frame = null;
    due   = 0;
    if (nak_rules.size() == 0) begin
      return 0;
    end
    packet = new();
    if (!packet.unpack(arrived.data, why) || packet.opcode != OP_ACKNOWLEDGE) begin
      return 0;
    end
    foreach (nak_rules[r]) begin
      if (packet.dqpn != 24'(nak_rules[r].dqpn)) begin
        continue;
      end
      if (nak_rules[r].used) begin
        return (cycle <= nak_rules[r].due) ? 2 : 0;
      end
      nak_rules[r].used    = 1'b1;
      nak_rules[r].due     = cycle + latency + nak_rules[r].delay;
      packet.psn           = nak_rules[r].psn;
      packet.aeth_syndrome = nak_rules[r].syndrome;
      packet.icrc_override = 1'b0;
      frame                = arrived.copy();
      frame.data           = packet.pack();
      due                  = nak_rules[r].due;
      return 1;
    end
    return 0;
  endfunction

  function automatic void impair(dn_frame arrived);
    dn_frame     frame;
    int unsigned number;
    bit          lose;
    bit          twice;
    int unsigned action;
    int unsigned delay;
    int          rewrite;
    int unsigned cut;
    dn_roce_packet packet;
    string         why;
    longint unsigned due;

    number = int'(frames_in);
    frames_in++;
    if (keep_observed) begin
      observed.push_back(arrived);
    end
    case (nak_answer(arrived, frame, due))
      1: begin
        frame.number = number;
        rule_rewritten++;
        late_queue.push_back('{frame, due});
        return;
      end
      2: begin
        dropped++;
        rule_dropped++;
        return;
      end
      default: ;
    endcase
    action = apply_rules(arrived, delay, rewrite, cut);
    if (action == 3) begin
      packet = new();
      if (!packet.unpack(arrived.data, why)) begin
        $error("%m: a frame to rewrite does not unpack (%s)", why);
      end
      rewrite_response(packet, 8'(rewrite), cut);
      frame        = arrived.copy();
      frame.data   = packet.pack();
      frame.number = number;
      rule_rewritten++;
      push_delayed(frame, cycle + latency);
      return;
    end
    if (action == 1) begin
      dropped++;
      rule_dropped++;
      return;
    end
    if (action == 2) begin
      frame        = arrived.copy();
      frame.number = number;
      rule_delayed++;
      late_queue.push_back('{frame, cycle + latency + delay});
      return;
    end
    lose = drop_numbers.exists(number);
    lose = random.permille(drop_permille) || lose;
    if (lose) begin
      dropped++;
      return;
    end

    frame = arrived.copy();
    frame.number = number;
    if (random.permille(corrupt_permille)) begin
      corrupt(frame);
      corrupted++;
    end
    twice = random.permille(duplicate_permille);

    // A held frame goes out right behind the first frame that passes it.
    if (held == null && !twice && random.permille(reorder_permille)) begin
      held       = frame;
      held_since = cycle;
      held_due   = cycle + latency;
      return;
    end

    push_delayed(frame, cycle + latency);
    if (twice) begin
      push_delayed(frame.copy(), cycle + latency);
      duplicated++;
    end
    if (held != null) begin
      push_delayed(held, held_due);
      held = null;
      reordered++;
    end
  endfunction

  function automatic void deliver(dn_frame frame);
    if (keep_delivered) begin
      delivered.push_back(frame);
    end
    source.send_frame(frame);
  endfunction

  // Frames that the sender finished and the receiver has not yet taken in
  // full. A frame cut by the receiver's reset is not counted.
  function automatic longint unsigned in_flight();
    return longint'(sink.frames.size()) + frames_in - dropped + duplicated -
           source.frames_sent - source.cut_frames - source.flushed_frames;
  endfunction

  function automatic void take_sent();
    while (sink.frames.size() > 0) begin
      impair(sink.frames.pop_front());
    end
  endfunction

  // The wire has no reset. Frames on it when the engines are reset reach
  // the receiver once it has initialized.
  always @(posedge clk) begin
    take_sent();
    if (held != null && cycle - held_since >= reorder_timeout) begin
      push_delayed(held, held_due);
      held = null;
      released_held++;
    end
    while (delay_queue.size() > 0 && delay_queue[0].due <= cycle) begin
      deliver(delay_queue.pop_front().frame);
    end
    for (int i = 0; i < late_queue.size(); i++) begin
      if (late_queue[i].due <= cycle) begin
        last_late_cycle = cycle;
        deliver(late_queue[i].frame);
        late_queue.delete(i);
        i--;
      end
    end
    cycle++;
  end

endmodule
