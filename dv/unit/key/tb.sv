// ----------------------------------------------------------------------------
// tb.sv
// Key cache unit test against a key table model
// ----------------------------------------------------------------------------
`timescale 1ns / 1ps
`include "dn_defs.vh"

module tb;
  import dn_tb_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam logic [63:0] MPT_BASE = 64'h0000_0010_0000_0060;
  localparam logic [63:0] MTT_BASE = 64'h0000_0020_0000_0000;
  localparam int PORTS = 3;
  localparam int TIMEOUT = 400000;
  // miss table size and hit latency from accept to answer, as documented
  localparam int MISS_ENTRIES = 8;
  localparam int HIT_LATENCY = 7;
  // touch queue depth, miss entries open to touches, and shared entries a
  // touch leaves free, as documented
  localparam int TOUCH_QUEUE = 4;
  localparam int TOUCH_ENTRIES = 4;
  localparam int TOUCH_SPARE = 2;
  localparam int TOUCH_KEYS = 44;
  localparam int TOUCH_KEY = 7700;
  localparam int LINE_KEY = 7900;
  localparam int KEPT_KEY = 7800;
  localparam int KEPT_LINE = 1600;
  localparam int KEPT_STRIDE = 4096;
  localparam int KEPT_OTHERS = 12;

  // ==========================================================================
  // Clock, reset and design
  // ==========================================================================
  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1.5625 clk = ~clk;

  logic [  `DN_CFG_W-1:0] cfg;
  wire                    init_done;

  logic                   req_valid       [PORTS];
  logic [ `DN_KREQ_W-1:0] req_data        [PORTS];
  wire                    req_ready       [PORTS];
  wire                    rsp_valid       [PORTS];
  wire  [ `DN_KRSP_W-1:0] rsp_data        [PORTS];

  wire                    keyrd_valid;
  logic                   keyrd_ready;
  wire  [`DN_RDREQ_W-1:0] keyrd_data;
  logic                   keyrd_rsp_valid;
  logic [`DN_RDDAT_W-1:0] keyrd_rsp_data;

  logic                   touch_valid;
  logic [ `DN_KREQ_W-1:0] touch_data;
  logic                   wtouch_valid;
  logic [ `DN_KREQ_W-1:0] wtouch_data;

  logic                   cmd_valid;
  logic [  `DN_CMD_W-1:0] cmd_data;
  wire                    cmd_done;
  wire  [            7:0] cmd_status;

  dn_key dut (
      .clk              (clk),
      .rst              (rst),
      .cfg              (cfg),
      .init_done        (init_done),
      .halt             (1'b0),
      .s_skey_valid     (req_valid[0]),
      .s_skey_ready     (req_ready[0]),
      .s_skey_data      (req_data[0]),
      .m_skey_rsp_valid (rsp_valid[0]),
      .m_skey_rsp_data  (rsp_data[0]),
      .s_pkey_valid     (req_valid[1]),
      .s_pkey_ready     (req_ready[1]),
      .s_pkey_data      (req_data[1]),
      .m_pkey_rsp_valid (rsp_valid[1]),
      .m_pkey_rsp_data  (rsp_data[1]),
      .s_lkey_valid     (req_valid[2]),
      .s_lkey_ready     (req_ready[2]),
      .s_lkey_data      (req_data[2]),
      .m_lkey_rsp_valid (rsp_valid[2]),
      .m_lkey_rsp_data  (rsp_data[2]),
      .s_touch_valid    (touch_valid),
      .s_touch_data     (touch_data),
      .s_wtouch_valid   (wtouch_valid),
      .s_wtouch_data    (wtouch_data),
      .m_keyrd_valid    (keyrd_valid),
      .m_keyrd_ready    (keyrd_ready),
      .m_keyrd_data     (keyrd_data),
      .s_keyrd_rsp_valid(keyrd_rsp_valid),
      .s_keyrd_rsp_data (keyrd_rsp_data),
      .s_cmd_valid      (cmd_valid),
      .s_cmd_data       (cmd_data),
      .cmd_done         (cmd_done),
      .cmd_status       (cmd_status)
  );

  initial begin
    cfg                   = '0;
    cfg[`DN_CFG_MPT_BASE] = MPT_BASE;
    cfg[`DN_CFG_MTT_BASE] = MTT_BASE;
    cfg[`DN_CFG_ENABLE]   = 1'b1;
  end

  // ==========================================================================
  // Host key tables
  // ==========================================================================
  typedef struct {
    logic [63:0]        base;
    logic [63:0]        length;
    logic [7:0]         tag;
    logic [7:0] access;
    logic               page_2m;
    logic [15:0]        pd;
    logic [31:0]        mtt_first;
  } mpt_t;

  mpt_t        host_mpt  [int];
  logic [63:0] host_mtt  [longint];
  bit          host_error[longint];

  function automatic logic [255:0] mpt_bits(mpt_t m);
    logic [255:0] bits = '0;
    bits[`DN_MPT_BASE_VA]  = m.base;
    bits[`DN_MPT_LENGTH]   = m.length;
    bits[`DN_MPT_KEY_TAG]  = m.tag;
    bits[`DN_MPT_ACCESS]   = m.access;
    bits[`DN_MPT_PAGE_2M]  = m.page_2m;
    bits[`DN_MPT_PD]       = m.pd;
    bits[`DN_MPT_MTT_BASE] = m.mtt_first;
    return bits;
  endfunction

  function automatic logic [1023:0] host_beat(logic [63:0] addr);
    logic [1023:0] beat = '0;
    for (int b = 0; b < 16; b++) begin
      longint unsigned a = addr + 64'(8 * b);
      if (a >= MPT_BASE && a < MPT_BASE + 64'h2000_0000) begin
        int index = int'((a - MPT_BASE) >> 5);
        int part = int'(((a - MPT_BASE) >> 3) & 3);
        logic [255:0] bits = '0;
        if (host_mpt.exists(index)) bits = mpt_bits(host_mpt[index]);
        beat[64*b+:64] = bits[64*part+:64];
      end else if (a >= MTT_BASE) begin
        longint entry = longint'((a - MTT_BASE) >> 3);
        beat[64*b+:64] = host_mtt.exists(entry) ? host_mtt[entry] : 64'd0;
      end
    end
    return beat;
  endfunction

  // ==========================================================================
  // Reference check, from the specification
  // ==========================================================================
  typedef struct {
    logic [2:0]  status;
    logic [63:0] pa;
    logic [21:0] left;
  } answer_t;

  function automatic answer_t predict(logic [`DN_KREQ_W-1:0] r);
    answer_t                a;
    logic            [31:0] key = r[`DN_KREQ_KEY];
    int                     index = int'(key[31:8]);
    logic            [63:0] va = r[`DN_KREQ_VA];
    logic            [63:0] len = 64'(r[`DN_KREQ_LEN]);
    logic            [ 3:0] want = r[`DN_KREQ_ACCESS];
    logic            [ 3:0] need;
    mpt_t                   m;
    logic            [64:0] end_offset;
    longint unsigned        page_bytes;
    logic            [31:0] entry;
    logic            [31:0] first;
    logic            [31:0] last;
    logic            [31:0] span;
    logic            [31:0] reach;
    logic            [63:0] mtt_line;
    logic            [63:0] word;
    longint unsigned        mpt_line;
    bit                     all_valid;
    a = '{status: `DN_KS_OK, pa: 64'd0, left: 22'd0};
    mpt_line = (MPT_BASE + 64'(index) * 32) & ~64'd127;
    if (host_error.exists(mpt_line)) begin
      a.status = `DN_KS_HOST_ERR;
      return a;
    end
    m = '{default: '0};
    if (host_mpt.exists(index)) m = host_mpt[index];
    need = r[`DN_KREQ_REMOTE] ? want : {3'b000, want[0]};
    end_offset = {1'b0, va} - {1'b0, m.base} + {1'b0, len};
    if (!m.access[7] || m.tag != key[7:0]) begin
      a.status = `DN_KS_BAD_KEY;
    end else if (m.pd != r[`DN_KREQ_PD]) begin
      a.status = `DN_KS_BAD_PD;
    end else if ((need & ~m.access[3:0]) != 0) begin
      a.status = `DN_KS_BAD_ACCESS;
    end else if (va < m.base || end_offset > {1'b0, m.length}) begin
      a.status = `DN_KS_BOUNDS;
    end else begin
      // A line check covers every entry of the SGE that lies in the line of
      // the entry 16 times its step past the first, or of the last entry.
      page_bytes = m.page_2m ? 64'd2097152 : 64'd4096;
      first = m.mtt_first + 32'((va / page_bytes) - (m.base / page_bytes));
      span = 0;
      if (r[`DN_KREQ_LINE_CHECK] && len != 0) begin
        span = 32'(((va % page_bytes) + len - 1) / page_bytes);
      end
      reach = 32'(r[`DN_KREQ_STEP]) * 16;
      if (reach > span) reach = span;
      last  = first + span;
      entry = first + reach;
      mtt_line = MTT_BASE + {28'd0, entry[31:4], 7'd0};
      if (host_error.exists(mtt_line)) begin
        a.status = `DN_KS_HOST_ERR;
        return a;
      end
      all_valid = 1;
      for (int e = 0; e < 16; e++) begin
        logic [31:0] covered = {entry[31:4], 4'(e)};
        logic [63:0] other;
        if (covered >= first && covered <= last) begin
          other = host_mtt.exists(longint'(covered)) ? host_mtt[longint'(covered)] : 64'd0;
          if (!other[0]) all_valid = 0;
        end
      end
      word = host_mtt.exists(longint'(entry)) ? host_mtt[longint'(entry)] : 64'd0;
      if (!all_valid) begin
        a.status = `DN_KS_BAD_KEY;
      end else begin
        a.pa   = (word & ~(page_bytes - 1)) | (va & (page_bytes - 1));
        a.left = 22'(page_bytes - (va & (page_bytes - 1)));
      end
    end
    return a;
  endfunction

  // ==========================================================================
  // Host read responder with latency, reordering and slow lines
  // ==========================================================================
  // the beat is taken when the read is accepted, as a host would
  typedef struct {
    logic [63:0]   addr;
    logic [23:0]   user;
    longint        due;
    logic [1023:0] beat;
    bit            err;
  } fill_t;

  fill_t  fills                 [$];
  longint cycle = 0;
  dn_rand host_rand = new(11);
  int     ready_chance = 80;
  int     latency_low = 4;
  int     latency_high = 40;
  longint slow_line = -1;
  longint watch_line = -1;
  int     watch_count = 0;
  int     fill_count = 0;
  // held reads stay queued until released, and are then answered newest first
  bit     host_hold = 0;
  bit     host_newest_first = 0;

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    keyrd_rsp_valid <= 1'b0;
    if (rst) begin
      fills.delete();
      keyrd_ready <= 1'b0;
    end else begin
      keyrd_ready <= host_rand.percent(ready_chance);
      if (keyrd_valid && keyrd_ready) begin
        automatic fill_t f;
        f.addr = keyrd_data[`DN_RDREQ_ADDR];
        f.user = keyrd_data[`DN_RDREQ_USER];
        f.due  = cycle + host_rand.range(latency_low, latency_high);
        f.beat = host_beat(f.addr);
        f.err  = host_error.exists(longint'(f.addr));
        if (longint'(f.addr) == slow_line) f.due = cycle + 600;
        if (longint'(f.addr) == watch_line) watch_count++;
        fills.push_back(f);
        fill_count++;
      end
      begin
        automatic int due_list[$];
        for (int i = 0; i < fills.size(); i++) begin
          if (fills[i].due <= cycle) due_list.push_back(i);
        end
        if (due_list.size() != 0 && !host_hold) begin
          automatic
          int
          pick = host_newest_first ? due_list[$] : due_list[host_rand.below(
              due_list.size()
          )];
          automatic logic [`DN_RDDAT_W-1:0] d = '0;
          d[`DN_RDDAT_DATA] = fills[pick].beat;
          d[`DN_RDDAT_LAST] = 1'b1;
          d[`DN_RDDAT_ERR]  = fills[pick].err;
          d[`DN_RDDAT_USER] = fills[pick].user;
          keyrd_rsp_valid <= 1'b1;
          keyrd_rsp_data  <= d;
          fills.delete(pick);
        end
      end
    end
  end

  // ==========================================================================
  // Lookup ports
  // ==========================================================================
  typedef struct {
    logic [`DN_KREQ_W-1:0] req;
    answer_t               want;
    longint                sent;
    int                    serial;
  } open_t;

  logic   [`DN_KREQ_W-1:0] send_queue             [PORTS] [$];
  open_t                   open_list              [PORTS] [int];
  int                      next_tag               [PORTS];
  int                      gap_chance = 30;
  dn_rand                  port_rand = new(5);
  int                      answers = 0;
  int                      retries = 0;
  int                      errors = 0;
  int                      status_seen            [    8];
  longint                  answer_cycle           [PORTS] [int];
  bit                      keep_answer_cycles = 0;
  int                      serial = 0;
  bit                      touches_on = 0;
  logic   [`DN_KREQ_W-1:0] touch_queue            [$];
  logic   [`DN_KREQ_W-1:0] wtouch_queue           [$];
  bit                      take_watch = 0;
  bit                      take_from_prefetcher   [$];
  bit                      take_contended         [$];
  int                      touches_sent = 0;

  // per-request figures kept while a measurement runs
  bit                      measuring = 0;
  longint                  accept_log             [    $];
  int                      answer_log             [    $];
  int                      latency_max = 0;
  int                      latency_count = 0;

  task automatic fail(string text);
    errors++;
    $error("%s", text);
  endtask

  function automatic logic [`DN_KREQ_W-1:0] make_req(logic [31:0] key, logic [63:0] va,
                                                     logic [31:0] len, logic [3:0] access,
                                                     logic [15:0] pd, bit remote);
    logic [`DN_KREQ_W-1:0] r = '0;
    r[`DN_KREQ_KEY]    = key;
    r[`DN_KREQ_VA]     = va;
    r[`DN_KREQ_LEN]    = len;
    r[`DN_KREQ_ACCESS] = access;
    r[`DN_KREQ_PD]     = pd;
    r[`DN_KREQ_REMOTE] = remote;
    return r;
  endfunction

  function automatic logic [`DN_KREQ_W-1:0] line_req(logic [31:0] key, logic [63:0] va,
                                                     logic [31:0] len, logic [3:0] access,
                                                     logic [15:0] pd, int step);
    logic [`DN_KREQ_W-1:0] r = make_req(key, va, len, access, pd, 0);
    r[`DN_KREQ_LINE_CHECK] = 1'b1;
    r[`DN_KREQ_STEP]       = 17'(step);
    return r;
  endfunction

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    always @(posedge clk) begin
      if (rst) begin
        req_valid[p] <= 1'b0;
        send_queue[p].delete();
        open_list[p].delete();
      end else begin
        if (req_valid[p] && req_ready[p]) begin
          automatic open_t o;
          o.req = req_data[p];
          o.want = predict(req_data[p]);
          o.sent = cycle;
          o.serial = serial++;
          open_list[p][int'(req_data[p][`DN_KREQ_TAG])] = o;
          if (measuring) accept_log.push_back(cycle);
          req_valid[p] <= 1'b0;
        end
        if ((!req_valid[p] || req_ready[p]) && send_queue[p].size() != 0 && !port_rand.percent(
                gap_chance
            )) begin
          automatic logic [`DN_KREQ_W-1:0] r = send_queue[p].pop_front();
          r[`DN_KREQ_TAG] = 16'(next_tag[p]);
          next_tag[p] = (next_tag[p] + 1) % 65536;
          req_valid[p] <= 1'b1;
          req_data[p]  <= r;
        end

        if (rsp_valid[p]) begin
          automatic int tag = int'(rsp_data[p][`DN_KRSP_TAG]);
          if (!open_list[p].exists(tag)) begin
            fail($sformatf("port %0d answer for tag %0d that is not open", p, tag));
          end else begin
            automatic open_t o = open_list[p][tag];
            automatic logic [2:0] got = rsp_data[p][`DN_KRSP_STATUS];
            answers++;
            status_seen[got]++;
            if (keep_answer_cycles) answer_cycle[p][tag] = cycle;
            if (measuring) begin
              answer_log.push_back(o.serial);
              latency_max = int'(cycle - o.sent) > latency_max ? int'(cycle - o.sent) : latency_max;
              latency_count++;
            end
            if (got == `DN_KS_RETRY) begin
              // the table holds one open request per entry, and this one too,
              // less the entries that touches may hold
              if (accepted_open() < MISS_ENTRIES + 1 - (touches_on ? TOUCH_ENTRIES : 0)) begin
                fail($sformatf(
                     "port %0d tag %0d: retry with %0d requests open", p, tag, accepted_open()));
              end
              retries++;
              send_queue[p].push_back(o.req);
            end else if (got != o.want.status) begin
              fail($sformatf(
                   "port %0d tag %0d key %h va %h: status %0d, model %0d",
                   p,
                   tag,
                   o.req[`DN_KREQ_KEY],
                   o.req[`DN_KREQ_VA],
                   got,
                   o.want.status
                   ));
            end else if (got == `DN_KS_OK &&
                         (rsp_data[p][`DN_KRSP_PA] != o.want.pa ||
                          rsp_data[p][`DN_KRSP_PAGE_LEFT] != o.want.left)) begin
              fail($sformatf(
                   "port %0d tag %0d: pa %h left %0d, model pa %h left %0d",
                   p,
                   tag,
                   rsp_data[p][`DN_KRSP_PA],
                   rsp_data[p][`DN_KRSP_PAGE_LEFT],
                   o.want.pa,
                   o.want.left
                   ));
            end
            open_list[p].delete(tag);
          end
        end
      end
    end
  end

  // touches go out one a cycle and are never answered
  always @(posedge clk) begin
    if (rst) begin
      touch_valid <= 1'b0;
      touch_queue.delete();
    end else begin
      touch_valid <= 1'b0;
      if (touch_queue.size() != 0) begin
        touch_valid <= 1'b1;
        touch_data  <= touch_queue.pop_front();
        touches_sent++;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      wtouch_valid <= 1'b0;
      wtouch_queue.delete();
    end else begin
      wtouch_valid <= 1'b0;
      if (wtouch_queue.size() != 0) begin
        wtouch_valid <= 1'b1;
        wtouch_data  <= wtouch_queue.pop_front();
        touches_sent++;
      end
    end
  end

  // queue of each touch taken
  always @(posedge clk) begin
    if (!rst && take_watch && dut.touch_take) begin
      take_from_prefetcher.push_back(dut.wtouch_pick);
      take_contended.push_back(dut.rtouch_valid && dut.wtouch_valid);
    end
  end

  function automatic int accepted_open();
    int total = 0;
    for (int p = 0; p < PORTS; p++) total += open_list[p].size();
    return total;
  endfunction

  function automatic int open_total();
    int total = 0;
    for (int p = 0; p < PORTS; p++)
    total += open_list[p].size() + send_queue[p].size() + int'(req_valid[p]);
    return total;
  endfunction

  task automatic drain();
    int waited = 0;
    while (open_total() != 0) begin
      @(posedge clk);
      waited++;
      if (waited > 20000) begin
        fail($sformatf("drain timed out with %0d open", open_total()));
        return;
      end
    end
    repeat (4) @(posedge clk);
  endtask

  task automatic command(logic [3:0] op, logic [31:0] arg0, logic [7:0] want);
    int waited = 0;
    @(posedge clk);
    cmd_valid <= 1'b1;
    cmd_data <= '0;
    cmd_data[`DN_CMD_OP] <= op;
    cmd_data[`DN_CMD_ARG0] <= arg0;
    @(posedge clk);
    cmd_valid <= 1'b0;
    while (!cmd_done) begin
      @(posedge clk);
      waited++;
      if (waited > 100) begin
        fail("command not answered");
        return;
      end
    end
    if (cmd_status != want)
      fail($sformatf("command %0d status %0d, want %0d", op, cmd_status, want));
  endtask

  // ==========================================================================
  // Key set
  // ==========================================================================
  localparam logic [15:0] PD_A = 16'h0005;

  // key index and tag of the keys the random test draws from
  int         key_index[$];
  logic [7:0] key_tag  [$];

  function automatic logic [31:0] key_of(int k);
    return {key_index[k][23:0], key_tag[k]};
  endfunction

  task automatic make_region(int index, logic [7:0] tag, logic [7:0] access, bit big,
                             logic [63:0] base, logic [63:0] length, logic [31:0] first,
                             logic [15:0] pd);
    mpt_t m;
    longint unsigned page = big ? 64'd2097152 : 64'd4096;
    longint unsigned pages = ((base + length + page - 1) / page) - (base / page);
    m.base = base;
    m.length = length;
    m.tag = tag;
    m.access = access;
    m.page_2m = big;
    m.pd = pd;
    m.mtt_first = first;
    host_mpt[index] = m;
    for (longint unsigned i = 0; i < pages; i++) begin
      host_mtt[longint'(first) + longint'(i)] = (64'h0000_0080_0000_0000 +
                                                 64'(i * page * 3) + 64'(index) * page) |
                                                64'd1;
    end
    key_index.push_back(index);
    key_tag.push_back(tag);
  endtask

  task automatic setup_keys();
    // 4 KB region with every right
    make_region(100, 8'h11, 8'h8f, 0, 64'h0000_7000_0000_1800, 64'h0000_0000_0003_0000, 32'd1000,
                PD_A);
    // 2 MB region, remote read only
    make_region(2148, 8'h22, 8'h82, 1, 64'h0000_0400_0010_0000, 64'h0000_0000_0100_0000, 32'd5000,
                PD_A);
    // a third key in the same slot as keys 100 and 2,148
    make_region(4196, 8'h33, 8'h83, 0, 64'h0000_1000_0000_0000, 64'h0000_0000_0001_0000, 32'd1010,
                PD_A);
    // invalid entry
    make_region(300, 8'h44, 8'h0f, 0, 64'h0000_2000_0000_0000, 64'h1000, 32'd2000, PD_A);
    // other PD, local write only
    make_region(301, 8'h55, 8'h81, 0, 64'h0000_3000_0000_0000, 64'h8000, 32'd2010, 16'h0009);
    // translation entry left invalid in its middle
    make_region(302, 8'h66, 8'h8f, 0, 64'h0000_4000_0000_0000, 64'h4000, 32'd2100, PD_A);
    host_mtt[2102] = 64'h0000_0099_0000_0000;
    // translation line that answers with a host error
    make_region(303, 8'h77, 8'h8f, 0, 64'h0000_5000_0000_0000, 64'h4000, 32'd2400, PD_A);
    host_error[longint'(MTT_BASE+64'(2400/16)*128)] = 1'b1;
    // key entry that answers with a host error
    make_region(304, 8'h88, 8'h8f, 0, 64'h0000_6000_0000_0000, 64'h4000, 32'd2500, PD_A);
    host_error[longint'((MPT_BASE+64'd304*32)&~64'd127)] = 1'b1;
    // region across a 4 GB boundary, so the offset borrows between halves
    make_region(305, 8'h99, 8'h8f, 0, 64'h0000_0a00_ffff_f000, 64'h4000, 32'd2600, PD_A);
    // cold keys for the held-miss cases, each in a translation line of its own
    for (int i = 0; i < MISS_ENTRIES + 1; i++) begin
      make_region(7000 + i, 8'(8'h30 + i), 8'h8f, 0, 64'h0000_0900_0000_0000 + (64'(i) << 32),
                  64'h4000, 32'(6100 + 16 * i), PD_A);
    end
    // cold keys for the responder's own miss entries
    for (int i = 0; i < MISS_ENTRIES + 3; i++) begin
      make_region(7600 + i, 8'(8'h40 + i), 8'h8f, 0, 64'h0000_0b00_0000_0000 + (64'(i) << 32),
                  64'h4000, 32'(6800 + 16 * i), PD_A);
    end
    // two regions whose translation entries share line 375
    make_region(7100, 8'h5a, 8'h8f, 0, 64'h0000_0a10_0000_0000, 64'h8000, 32'd6000, PD_A);
    make_region(7101, 8'h5b, 8'h8f, 0, 64'h0000_0a20_0000_0000, 64'h8000, 32'd6008, PD_A);
    // region for the merge case, 16 pages in line 400
    make_region(7300, 8'h6c, 8'h8f, 0, 64'h0000_0a30_0000_0000, 64'h1_0000, 32'd6400, PD_A);
    // region whose line 412 is cached before a neighbour is written into it
    make_region(7500, 8'h8e, 8'h8f, 0, 64'h0000_0a50_0000_0000, 64'h4000, 32'd6600, PD_A);
    // region at the end of line 413, whose start is written later
    make_region(7503, 8'ha0, 8'h8f, 0, 64'h0000_0a80_0000_0000, 64'h4000, 32'd6620, PD_A);
    // region of 256 pages whose lines start at its page 8, with page 100
    // invalid, for the line checks
    make_region(LINE_KEY, 8'hb1, 8'h8f, 0, 64'h0000_0e00_0000_0800, 64'h10_0000, 32'd20008,
                PD_A);
    host_mtt[20008+100] = 64'h0000_0077_0000_0000;
    // region of 256 pages spread over sets 0 to 15
    make_region(7200, 8'h7d, 8'h8f, 0, 64'h0000_0a40_0000_0000, 64'h10_0000, 32'd8192, PD_A);
    // cold keys for the touch cases, each in a translation line of its own
    for (int i = 0; i < TOUCH_KEYS; i++) begin
      make_region(TOUCH_KEY + i, 8'(8'hc0 + i), 8'h8f, 0,
                  64'h0000_0c00_0000_0000 + (64'(i) << 32), 64'h4000, 32'(11488 + 16 * i), PD_A);
    end
    // keys sharing translation lines and key slots
    for (int i = 0; i < 24; i++) begin
      make_region(1000 + i * 2048 * (i % 3) + i, 8'(i * 7 + 1), 8'h8f, i % 4 == 3,
                  64'h0000_0800_0000_0000 + 64'(i) * 64'h0000_0001_0000_0000 + 64'(i * 520),
                  (i % 4 == 3) ? 64'h0000_0000_0080_0000 : 64'h0000_0000_0002_0000,
                  32'(3000 + i * 12), PD_A);
    end
  endtask

  // ==========================================================================
  // Directed cases
  // ==========================================================================
  task automatic push(int p, logic [`DN_KREQ_W-1:0] r);
    send_queue[p].push_back(r);
  endtask

  task automatic directed_checks();
    logic [31:0] k100 = {24'd100, 8'h11};
    logic [31:0] k2148 = {24'd2148, 8'h22};
    logic [63:0] b100 = 64'h0000_7000_0000_1800;
    logic [63:0] b2148 = 64'h0000_0400_0010_0000;
    // hits after a first miss, page ends
    push(0, make_req(k100, b100, 32'd64, 4'h1, PD_A, 0));
    push(0, make_req(k100, b100 + 64'h7ff, 32'd1, 4'h1, PD_A, 0));
    push(1, make_req(k100, b100 + 64'h800, 32'd4096, 4'h6, PD_A, 1));
    push(2, make_req(k100, b100 + 64'hfff, 32'd100, 4'h0, PD_A, 0));
    push(1, make_req(k100, b100 + 64'h2_e7ff, 32'd1, 4'h8, PD_A, 1));
    push(1, make_req(k100, b100 + 64'h2_e800, 32'd0, 4'h8, PD_A, 1));
    // bounds: below, past the end, straddling the end, length zero at the end
    push(0, make_req(k100, b100 - 1, 32'd1, 4'h0, PD_A, 0));
    push(0, make_req(k100, b100 + 64'h3_0000, 32'd1, 4'h0, PD_A, 0));
    push(0, make_req(k100, b100 + 64'h2_fff0, 32'd17, 4'h0, PD_A, 0));
    push(0, make_req(k100, b100 + 64'h3_0000, 32'd0, 4'h0, PD_A, 0));
    // 2 MB pages, remote read only
    push(2, make_req(k2148, b2148, 32'd4096, 4'h2, PD_A, 1));
    push(2, make_req(k2148, b2148 + 64'h000f_ffff, 32'd1, 4'h2, PD_A, 1));
    push(2, make_req(k2148, b2148 + 64'h0010_0000, 32'd1, 4'h2, PD_A, 1));
    push(2, make_req(k2148, b2148 + 64'h00ef_ffff, 32'd1, 4'h0, PD_A, 0));
    push(2, make_req(k2148, b2148, 32'd8, 4'h4, PD_A, 1));
    push(2, make_req(k2148, b2148, 32'd8, 4'h1, PD_A, 0));
    // offsets across the 4 GB boundary of key 305
    push(0, make_req({24'd305, 8'h99}, 64'h0000_0a00_ffff_fff0, 32'd32, 4'h1, PD_A, 0));
    push(1, make_req({24'd305, 8'h99}, 64'h0000_0a01_0000_0800, 32'd64, 4'h1, PD_A, 0));
    push(1, make_req({24'd305, 8'h99}, 64'h0000_0a01_0000_2ff0, 32'd16, 4'h0, PD_A, 0));
    push(2, make_req({24'd305, 8'h99}, 64'h0000_0a01_0000_2ff0, 32'd17, 4'h0, PD_A, 0));
    push(2, make_req({24'd305, 8'h99}, 64'h0000_0a00_ffff_efff, 32'd1, 4'h0, PD_A, 0));
    // every check failure
    push(0, make_req({24'd100, 8'h12}, b100, 32'd1, 4'h0, PD_A, 0));
    push(0, make_req({24'd300, 8'h44}, 64'h0000_2000_0000_0000, 32'd1, 4'h0, PD_A, 0));
    push(0, make_req({24'd301, 8'h55}, 64'h0000_3000_0000_0000, 32'd1, 4'h1, PD_A, 0));
    push(0, make_req({24'd301, 8'h55}, 64'h0000_3000_0000_0000, 32'd1, 4'h1, 16'h0009, 0));
    push(0, make_req({24'd301, 8'h55}, 64'h0000_3000_0000_0000, 32'd1, 4'h2, 16'h0009, 1));
    push(0, make_req({24'd302, 8'h66}, 64'h0000_4000_0000_2010, 32'd1, 4'h1, PD_A, 0));
    push(0, make_req({24'd302, 8'h66}, 64'h0000_4000_0000_1010, 32'd1, 4'h1, PD_A, 0));
    push(1, make_req({24'd303, 8'h77}, 64'h0000_5000_0000_0010, 32'd1, 4'h1, PD_A, 0));
    push(1, make_req({24'd304, 8'h88}, 64'h0000_6000_0000_0010, 32'd1, 4'h1, PD_A, 0));
    push(1, make_req({24'd777, 8'h00}, 64'h0, 32'd1, 4'h0, 16'h0, 0));
    drain();
  endtask

  // Line checks walk an SGE one translation line a step, from step 0 to
  // the step past its last line, and each step covers the SGE's entries in
  // its line only.
  task automatic walk(int p, logic [31:0] key, logic [63:0] va, logic [31:0] len,
                      logic [15:0] pd, bit page_2m);
    int pages = int'(((va % 4096) + len - 1) / 4096);
    for (int step = 0; step <= (pages + 15) / 16; step++) begin
      push(p, line_req(key, va, len, 4'h1, pd, step));
    end
  endtask

  task automatic line_checks();
    logic [31:0] kline = {24'(LINE_KEY), 8'hb1};
    logic [63:0] bline = 64'h0000_0e00_0000_0800;
    // whole region, the invalid page in its seventh line
    walk(0, kline, bline, 32'h10_0000, PD_A, 0);
    // ends in page 99, starts in page 101, covers only page 100
    walk(1, kline, bline + 64'h7ff, 32'(99 * 4096 - 64'h7ff), PD_A, 0);
    walk(2, kline, bline + 64'h6_5000, 32'h8_0000, PD_A, 0);
    walk(0, kline, bline + 64'h6_4010, 32'd16, PD_A, 0);
    // lines that hold the entries of two SGEs' ends
    walk(1, kline, bline + 64'h5_8000, 32'h1_0000, PD_A, 0);
    walk(2, kline, bline + 64'h6_5000, 32'h1000, PD_A, 0);
    // key 302 has its third page invalid, which a first-page check misses
    push(0, make_req({24'd302, 8'h66}, 64'h0000_4000_0000_0010, 32'h3000, 4'h1, PD_A, 0));
    walk(0, {24'd302, 8'h66}, 64'h0000_4000_0000_0010, 32'h3000, PD_A, 0);
    walk(0, {24'd302, 8'h66}, 64'h0000_4000_0000_0010, 32'h1ff0, PD_A, 0);
    // 2 MB pages walked at the 4 KB stride, steps past the last line
    walk(1, {24'd2148, 8'h22}, 64'h0000_0400_0010_0000, 32'h0050_0000, PD_A, 1);
    // steps of an SGE that fails its range or rights
    walk(2, kline, bline + 64'hf_f000, 32'h2000, PD_A, 0);
    walk(2, kline, bline, 32'h2_0000, 16'h0009, 0);
    drain();
  endtask

  // A miss whose fill is held for 600 cycles must not hold up hits on other
  // ports and keys.
  task automatic miss_does_not_block();
    logic   [31:0] slow_key = {24'd1003, 8'(3 * 7 + 1)};
    longint        start;
    int            hits_first = 0;
    drain();
    slow_line = longint'((MPT_BASE + 64'd1003 * 32) & ~64'd127);
    keep_answer_cycles = 1;
    answer_cycle[0].delete();
    answer_cycle[1].delete();
    push(0, make_req(slow_key, 64'h0000_0803_0000_0000 + 64'd1560, 32'd8, 4'h1, PD_A, 0));
    repeat (20) @(posedge clk);
    start = cycle;
    for (int i = 0; i < 40; i++) begin
      push(1, make_req({24'd100, 8'h11}, 64'h0000_7000_0000_1800 + 64'(i * 64), 32'd8, 4'h1, PD_A, 0
           ));
    end
    drain();
    begin
      longint hit_cycles [int] = answer_cycle[1];
      longint miss_cycles[int] = answer_cycle[0];
      foreach (hit_cycles[t]) begin
        foreach (miss_cycles[s]) begin
          if (hit_cycles[t] < miss_cycles[s]) hits_first++;
        end
      end
    end
    if (answer_cycle[0].size() != 1 || hits_first != answer_cycle[1].size() || hits_first < 40) begin
      fail($sformatf("%0d of %0d answers passed the held miss", hits_first, answer_cycle[1].size()
           ));
    end
    $display("miss_does_not_block: %0d hits answered ahead of the held miss", hits_first);
    keep_answer_cycles = 0;
    slow_line = -1;
  endtask

  // More misses than table entries: some are told to retry, and all finish.
  task automatic full_table();
    int retries_then = retries;
    drain();
    latency_low  = 200;
    latency_high = 260;
    for (int i = 0; i < 20; i++) begin
      push(i % 3, make_req({24'(5000 + i * 37), 8'h00}, 64'h0, 32'd1, 4'h0, 16'h0, 0));
    end
    drain();
    latency_low  = 4;
    latency_high = 40;
    if (retries == retries_then) fail("a full miss table gave no retry");
    $display("full_table: %0d retries", retries - retries_then);
  endtask

  // An entry changed in the host is seen only after its invalidate.
  task automatic invalidate_checks();
    logic [31:0] k100 = {24'd100, 8'h11};
    logic [63:0] b100 = 64'h0000_7000_0000_1800;
    drain();
    push(0, make_req(k100, b100 + 64'h1000, 32'd8, 4'h1, PD_A, 0));
    drain();
    host_mpt[100].pd = 16'h0007;
    host_mtt[1001]   = 64'h0000_00aa_bbbb_c001;
    command(`DN_CMD_KEY_INVALIDATE, 32'd100, `DN_CMDS_OK);
    push(0, make_req(k100, b100 + 64'h1000, 32'd8, 4'h1, PD_A, 0));
    push(1, make_req(k100, b100 + 64'h1000, 32'd8, 4'h1, 16'h0007, 0));
    drain();
    command(`DN_CMD_KEY_INVALIDATE, 32'h0100_0000, `DN_CMDS_BAD_ARG);
    command(`DN_CMD_CQ_CREATE, 32'd1, `DN_CMDS_OK);
  endtask

  // ==========================================================================
  // Hits under misses, merging, sharing and fills under load
  // ==========================================================================
  function automatic logic [`DN_KREQ_W-1:0] page_req(int index, int page, int offset);
    mpt_t m = host_mpt[index];
    logic [63:0] va = m.base + 64'(page) * 64'h1000 + 64'(offset);
    return make_req({index[23:0], m.tag}, va, 32'd64, 4'h1, m.pd, 0);
  endfunction

  task automatic wait_open(int left);
    int waited = 0;
    while (open_total() > left) begin
      @(posedge clk);
      waited++;
      if (waited > 20000) begin
        fail($sformatf("wait for %0d open timed out with %0d", left, open_total()));
        return;
      end
    end
  endtask

  task automatic start_measure();
    accept_log.delete();
    answer_log.delete();
    latency_max   = 0;
    latency_count = 0;
    measuring     = 1;
  endtask

  // Eight misses are held in the host while 120 hits stream in on all three
  // ports. Every hit must be answered at the documented latency and the
  // hits must be taken one a cycle. A ninth miss is then told to retry, and
  // the eight are answered newest first once the host lets them go.
  task automatic hits_under_misses();
    int first_serial;
    int retries_then;
    int inversions = 0;
    int hit_answers;
    longint span;
    drain();
    for (int page = 0; page < 48; page++) begin
      push(page % PORTS, make_req(
           {24'd100, 8'h11}, 64'h0000_7000_0000_1800 + 64'(page) * 64'h1000, 32'd8, 4'h1, PD_A, 0));
    end
    drain();
    ready_chance = 100;
    gap_chance   = 0;
    host_hold    = 1;
    first_serial = serial;
    retries_then = retries;
    for (int i = 0; i < MISS_ENTRIES; i++) push(i % PORTS, page_req(7000 + i, i % 4, 16));
    wait_open(MISS_ENTRIES);
    repeat (20) @(posedge clk);
    if (accepted_open() != MISS_ENTRIES || retries != retries_then) begin
      fail($sformatf(
           "%0d of %0d held misses open, %0d retries",
           accepted_open(),
           MISS_ENTRIES,
           retries - retries_then
           ));
    end

    // hits with the table full
    start_measure();
    for (int i = 0; i < 120; i++) begin
      push(i % PORTS, make_req(
           {
             24'd100, 8'h11
           },
           64'h0000_7000_0000_1800 + 64'(i * 397) % 64'h2_f000,
           32'd8,
           4'h1,
           PD_A,
           0
           ));
    end
    wait_open(MISS_ENTRIES);
    measuring = 0;
    hit_answers = latency_count;
    span = accept_log[$] - accept_log[0] + 1;
    $display("hits_under_misses: %0d hits over %0d cycles, latency at most %0d", hit_answers, span,
             latency_max);
    if (hit_answers != 120) fail($sformatf("%0d of 120 hits answered under misses", hit_answers));
    if (latency_max > HIT_LATENCY) begin
      fail($sformatf("hit latency %0d under misses, documented %0d", latency_max, HIT_LATENCY));
    end
    if (span != 120) fail($sformatf("120 hits took %0d cycles to accept", span));

    // a further miss finds the table full
    retries_then = retries;
    push(0, page_req(7000 + MISS_ENTRIES, 0, 16));
    repeat (40) @(posedge clk);
    if (retries == retries_then) fail("a miss with a full table was not told to retry");

    // the held misses land newest first and are answered out of order
    start_measure();
    host_newest_first = 1;
    host_hold         = 0;
    drain();
    measuring         = 0;
    host_newest_first = 0;
    for (int i = 0; i < answer_log.size(); i++) begin
      for (int j = i + 1; j < answer_log.size(); j++) begin
        if (answer_log[i] < first_serial + MISS_ENTRIES &&
            answer_log[j] < first_serial + MISS_ENTRIES && answer_log[i] > answer_log[j]) begin
          inversions++;
        end
      end
    end
    $display("hits_under_misses: held misses answered with %0d order inversions", inversions);
    if (inversions == 0) fail("eight held misses were answered in request order");
    ready_chance = 80;
    gap_chance   = 30;
  endtask

  // Eight misses of the scheduler's port fill the shared entries. Two misses
  // of the responder's port still take the entries kept for it, and a further
  // miss of the scheduler's port is told to retry.
  task automatic responder_reserve();
    int retries_then;
    drain();
    ready_chance = 100;
    gap_chance   = 0;
    host_hold    = 1;
    for (int i = 0; i < MISS_ENTRIES; i++) push(0, page_req(7600 + i, 0, 16));
    wait_open(MISS_ENTRIES);
    repeat (20) @(posedge clk);
    retries_then = retries;
    push(1, page_req(7600 + MISS_ENTRIES, 0, 16));
    push(1, page_req(7600 + MISS_ENTRIES + 1, 0, 16));
    repeat (40) @(posedge clk);
    if (retries != retries_then) fail("a responder miss was told to retry");
    if (accepted_open() != MISS_ENTRIES + 2) begin
      fail($sformatf("%0d misses open, expected %0d", accepted_open(), MISS_ENTRIES + 2));
    end
    push(0, page_req(7600 + MISS_ENTRIES + 2, 0, 16));
    repeat (40) @(posedge clk);
    if (retries == retries_then) fail("a scheduler miss took an entry kept for the responder");
    $display("responder_reserve: %0d misses open, %0d retries", accepted_open(),
             retries - retries_then);
    host_hold = 0;
    drain();
    ready_chance = 80;
    gap_chance   = 30;
  endtask

  // Four misses on one cold key and one translation line share one key read
  // and one line read.
  task automatic merged_misses();
    int reads_then;
    drain();
    latency_low  = 30;
    latency_high = 30;
    reads_then   = fill_count;
    for (int i = 0; i < 4; i++) push(i % PORTS, page_req(7300, i, 8 * i));
    drain();
    $display("merged_misses: %0d host reads for four misses", fill_count - reads_then);
    if (fill_count - reads_then != 2) begin
      fail($sformatf(
           "four misses on one key and line made %0d host reads, want 2", fill_count - reads_then));
    end
    latency_low  = 4;
    latency_high = 40;
  endtask

  // Keys 7100 and 7101 are in different key slots and their translation
  // entries share one line. Once both keys are cached, lookups that alternate
  // between them make no host read.
  task automatic shared_line();
    int reads_then;
    drain();
    push(0, page_req(7100, 0, 0));
    drain();
    reads_then = fill_count;
    push(1, page_req(7101, 7, 0));
    drain();
    if (fill_count - reads_then != 1) begin
      fail($sformatf(
           "first lookup of the second region made %0d host reads, want 1", fill_count - reads_then
           ));
    end
    reads_then = fill_count;
    for (int i = 0; i < 64; i++) begin
      push(i % PORTS, page_req(i % 2 ? 7101 : 7100, (i * 5) % 8, i * 24));
    end
    drain();
    $display("shared_line: %0d host reads over 64 alternating lookups", fill_count - reads_then);
    if (fill_count != reads_then) begin
      fail($sformatf("regions sharing a line made %0d host reads", fill_count - reads_then));
    end
  endtask

  // Eight translation fills land on consecutive cycles while hits keep the
  // line RAM read every cycle. Each line must be installed, so a second
  // lookup of every line makes no host read.
  task automatic fills_under_hits();
    int reads_then;
    drain();
    push(0, page_req(7200, 0, 0));
    drain();
    ready_chance = 100;
    host_hold    = 1;
    for (int i = 1; i <= MISS_ENTRIES; i++) push(i % PORTS, page_req(7200, 16 * i, 0));
    wait_open(MISS_ENTRIES);
    repeat (20) @(posedge clk);
    gap_chance = 0;
    for (int i = 0; i < 150; i++) begin
      push(i % PORTS, make_req(
           {
             24'd100, 8'h11
           },
           64'h0000_7000_0000_1800 + 64'(i * 397) % 64'h2_f000,
           32'd8,
           4'h1,
           PD_A,
           0
           ));
    end
    repeat (10) @(posedge clk);
    host_hold = 0;
    drain();
    gap_chance = 30;
    reads_then = fill_count;
    for (int i = 1; i <= MISS_ENTRIES; i++) push(i % PORTS, page_req(7200, 16 * i + 1, 8));
    drain();
    $display("fills_under_hits: %0d host reads for the eight lines filled under hits",
             fill_count - reads_then);
    if (fill_count != reads_then) begin
      fail($sformatf("%0d of eight lines filled under hits were lost", fill_count - reads_then));
    end
    ready_chance = 80;
  endtask

  // A line stays cached while fewer than four other lines are used between
  // its uses. The other lines share the low 12 bits of the kept line's
  // number, so they all compete for its place in the cache.
  task automatic kept_line();
    drain();
    make_region(KEPT_KEY, 8'hd0, 8'h8f, 0, 64'h0000_0d00_0000_0000, 64'h1000, 32'(16 * KEPT_LINE),
                PD_A);
    for (int k = 1; k <= KEPT_OTHERS; k++) begin
      make_region(KEPT_KEY + k, 8'(8'hd0 + k), 8'h8f, 0, 64'h0000_0d00_0000_0000 + (64'(k) << 32),
                  64'h1000, 32'(16 * (KEPT_LINE + KEPT_STRIDE * k)), PD_A);
    end
    push(0, page_req(KEPT_KEY, 0, 0));
    drain();
    watch_line  = longint'(MTT_BASE + 64'(KEPT_LINE) * 128);
    watch_count = 0;
    for (int k = 1; k <= KEPT_OTHERS; k++) begin
      push(k % PORTS, page_req(KEPT_KEY + k, 0, 0));
      drain();
      if (k % 3 == 0) begin
        push(0, page_req(KEPT_KEY, 0, 8 * k));
        drain();
      end
    end
    $display("kept_line: %0d reads of the kept line over %0d other lines", watch_count, KEPT_OTHERS);
    if (watch_count != 0) begin
      fail($sformatf("line used between every three others was read again %0d times",
                     watch_count));
    end
    watch_line = -1;
  endtask

  // A region written into a translation line that is already cached, with no
  // invalidate, is seen at its first lookup. So is one whose line is still
  // being read from before the region was written.
  task automatic late_region();
    drain();
    push(0, page_req(7500, 0, 0));
    drain();
    make_region(7501, 8'h9f, 8'h8f, 0, 64'h0000_0a60_0000_0000, 64'h4000, 32'd6604, PD_A);
    push(1, page_req(7501, 0, 0));
    drain();

    push(0, page_req(7503, 0, 0));
    drain();
    command(`DN_CMD_KEY_INVALIDATE, 32'd7500, `DN_CMDS_OK);
    slow_line = longint'(MTT_BASE + 64'd413 * 128);
    push(0, page_req(7503, 1, 0));
    repeat (60) @(posedge clk);
    make_region(7502, 8'h11, 8'h8f, 0, 64'h0000_0a70_0000_0000, 64'h4000, 32'd6608, PD_A);
    push(1, page_req(7502, 0, 0));
    drain();
    slow_line = -1;
  endtask

  // A translation changed in the host and invalidated while a read of its line
  // is held is seen by the lookups taken after the command, and the lookup
  // that was waiting on the old read is answered from it.
  task automatic invalidate_in_flight();
    drain();
    ready_chance = 100;
    host_hold    = 1;
    push(0, page_req(7200, 200, 0));
    wait_open(1);
    repeat (20) @(posedge clk);
    host_mtt[8392] = 64'h0000_00cc_dddd_e001;
    command(`DN_CMD_KEY_INVALIDATE, 32'd7200, `DN_CMDS_OK);
    push(1, page_req(7200, 200, 8));
    push(2, page_req(7200, 200, 16));
    repeat (40) @(posedge clk);
    host_hold = 0;
    drain();
    push(0, page_req(7200, 200, 24));
    drain();
    ready_chance = 80;
  endtask

  // ==========================================================================
  // Touches from the receive parser
  // ==========================================================================
  // A touch carries the rkey, address and length of a request and no PD,
  // rights or tag, as the parser sends it.
  function automatic logic [`DN_KREQ_W-1:0] touch_of(logic [`DN_KREQ_W-1:0] r);
    logic [`DN_KREQ_W-1:0] t = r;
    t[`DN_KREQ_PD]     = '0;
    t[`DN_KREQ_ACCESS] = '0;
    t[`DN_KREQ_TAG]    = '0;
    t[`DN_KREQ_REMOTE] = 1'b1;
    return t;
  endfunction

  task automatic touch(logic [`DN_KREQ_W-1:0] r);
    touch_queue.push_back(touch_of(r));
  endtask

  // The prefetcher's touch carries the lkey, address and length of a WQE's
  // first SGE.
  task automatic wtouch(logic [`DN_KREQ_W-1:0] r);
    logic [`DN_KREQ_W-1:0] t = touch_of(r);
    t[`DN_KREQ_REMOTE] = 1'b0;
    wtouch_queue.push_back(t);
  endtask

  task automatic wait_quiet(int cycles);
    int waited = 0;
    while (touch_queue.size() != 0 || wtouch_queue.size() != 0 || fills.size() != 0 ||
           waited < cycles) begin
      @(posedge clk);
      waited++;
      if (waited > 20000) begin
        fail("touch fills did not settle");
        return;
      end
    end
  endtask

  // Touches of four cold keys read each key and its translation line. The
  // lookups that follow are hits, answered at the hit latency with no host
  // read, and no touch is answered on any port.
  task automatic touch_warms();
    int reads_then;
    int answers_then;
    drain();
    reads_then   = fill_count;
    answers_then = answers;
    for (int i = 0; i < 4; i++) touch(page_req(TOUCH_KEY + i, 1, 32));
    wait_quiet(200);
    if (answers != answers_then) fail($sformatf("%0d touches answered", answers - answers_then));
    if (fill_count - reads_then != 8) begin
      fail($sformatf("four touches of cold keys made %0d host reads, want 8",
                     fill_count - reads_then));
    end
    reads_then = fill_count;
    start_measure();
    for (int i = 0; i < 4; i++) push(1, page_req(TOUCH_KEY + i, 1, 64));
    drain();
    measuring = 0;
    $display("touch_warms: %0d host reads after the touches, latency at most %0d",
             fill_count - reads_then, latency_max);
    if (fill_count != reads_then) fail("a lookup after its touch read the host");
    if (latency_max > HIT_LATENCY) begin
      fail($sformatf("lookup after a touch took %0d cycles, hit latency %0d", latency_max,
                     HIT_LATENCY));
    end
  endtask

  // Touches that fail a check fill only the cache. Lookups that follow are
  // answered as the tables say, whatever the touches found.
  task automatic touch_silent();
    int answers_then;
    drain();
    answers_then = answers;
    touch(make_req({24'(TOUCH_KEY + 4), 8'hc4 ^ 8'h01}, 64'h0000_0c04_0000_0010, 32'd64, 4'h0,
                   16'h0, 1));
    touch(make_req({24'd301, 8'h55}, 64'h0000_3000_0000_0010, 32'd64, 4'h0, 16'h0, 1));
    touch(make_req({24'd304, 8'h88}, 64'h0000_6000_0000_0010, 32'd64, 4'h0, 16'h0, 1));
    touch(make_req({24'(TOUCH_KEY + 5), 8'hc5}, 64'h0000_0c05_0000_3ff0, 32'd64, 4'h0, 16'h0, 1));
    touch(make_req({24'd303, 8'h77}, 64'h0000_5000_0000_0010, 32'd64, 4'h0, 16'h0, 1));
    wait_quiet(200);
    if (answers != answers_then) fail($sformatf("%0d touches answered", answers - answers_then));
    push(0, make_req({24'(TOUCH_KEY + 4), 8'hc4}, 64'h0000_0c04_0000_0010, 32'd64, 4'h1, PD_A,
                     0));
    push(1, make_req({24'd301, 8'h55}, 64'h0000_3000_0000_0010, 32'd8, 4'h1, PD_A, 0));
    push(1, make_req({24'd301, 8'h55}, 64'h0000_3000_0000_0010, 32'd8, 4'h2, 16'h0009, 1));
    push(2, make_req({24'd304, 8'h88}, 64'h0000_6000_0000_0010, 32'd8, 4'h1, PD_A, 0));
    push(2, make_req({24'(TOUCH_KEY + 5), 8'hc5}, 64'h0000_0c05_0000_3ff0, 32'd64, 4'h1, PD_A,
                     0));
    push(0, make_req({24'd303, 8'h77}, 64'h0000_5000_0000_0010, 32'd8, 4'h1, PD_A, 0));
    drain();
  endtask

  // While the ports ask in every cycle, touches are not taken and the queue
  // keeps only its first four. The hits are still taken one a cycle.
  task automatic touch_queue_drop();
    int     reads_then;
    longint span;
    drain();
    push(0, make_req({24'd100, 8'h11}, 64'h0000_7000_0000_1800, 32'd8, 4'h1, PD_A, 0));
    drain();
    ready_chance = 100;
    gap_chance   = 0;
    reads_then   = fill_count;
    start_measure();
    for (int i = 0; i < 150; i++) begin
      push(i % PORTS, make_req(
           {24'd100, 8'h11}, 64'h0000_7000_0000_1800 + 64'(i * 397) % 64'h2_f000, 32'd8, 4'h1,
           PD_A, 0));
    end
    repeat (6) @(posedge clk);
    for (int i = 0; i < 20; i++) touch(page_req(TOUCH_KEY + 8 + i % 8, i / 8, 0));
    drain();
    measuring = 0;
    span = accept_log[$] - accept_log[0] + 1;
    wait_quiet(200);
    $display("touch_queue_drop: 150 hits over %0d cycles, %0d host reads for 20 touches", span,
             fill_count - reads_then);
    if (span != 150) fail($sformatf("150 hits beside touches took %0d cycles to accept", span));
    if (fill_count - reads_then > 2 * TOUCH_QUEUE) begin
      fail($sformatf("touches past a full queue made %0d host reads, at most %0d kept",
                     fill_count - reads_then, TOUCH_QUEUE));
    end
    ready_chance = 80;
    gap_chance   = 30;
  endtask

  // Touches held in the host take at most their four miss entries, and the
  // scheduler's port then takes the other four shared entries before it is
  // told to retry. A touch that would leave fewer than three shared entries
  // free takes none.
  task automatic touch_share();
    int reads_then;
    int retries_then;
    drain();
    ready_chance = 100;
    gap_chance   = 0;
    host_hold    = 1;
    reads_then   = fill_count;
    retries_then = retries;
    for (int i = 0; i < 8; i++) touch(page_req(TOUCH_KEY + 16 + i, 0, 0));
    repeat (60) @(posedge clk);
    if (fill_count - reads_then != TOUCH_ENTRIES) begin
      fail($sformatf("eight held touches made %0d host reads, want %0d", fill_count - reads_then,
                     TOUCH_ENTRIES));
    end
    for (int i = 0; i < MISS_ENTRIES - TOUCH_ENTRIES; i++) push(0, page_req(TOUCH_KEY + 24 + i, 0, 0));
    wait_open(MISS_ENTRIES - TOUCH_ENTRIES);
    repeat (20) @(posedge clk);
    if (retries != retries_then) fail("a scheduler miss was retried beside four touches");
    push(0, page_req(TOUCH_KEY + 28, 0, 0));
    repeat (40) @(posedge clk);
    if (retries == retries_then) fail("touches took more than their share of the miss table");
    $display("touch_share: %0d host reads held, %0d retries", fill_count - reads_then,
             retries - retries_then);
    host_hold = 0;
    drain();
    wait_quiet(100);

    // six misses held leave two shared entries, which a touch does not take
    host_hold  = 1;
    reads_then = fill_count;
    for (int i = 0; i < 6; i++) push(0, page_req(TOUCH_KEY + 30 + i, 0, 0));
    wait_open(6);
    repeat (20) @(posedge clk);
    touch(page_req(TOUCH_KEY + 36, 0, 0));
    repeat (40) @(posedge clk);
    if (fill_count - reads_then != 6) begin
      fail($sformatf("a touch beside six held misses made %0d host reads, want none",
                     fill_count - reads_then - 6));
    end
    host_hold = 0;
    drain();
    wait_quiet(100);
    ready_chance = 80;
    gap_chance   = 30;
  endtask

  // Touches from the prefetcher warm the caches as the parser's do. While
  // the ports ask in every cycle both touch queues fill, and the idle cycles
  // that follow take them in turn, four from each.
  task automatic touch_fair();
    int reads_then;
    int answers_then;
    int taken_prefetcher;
    drain();
    reads_then   = fill_count;
    answers_then = answers;
    for (int i = 0; i < 2; i++) begin
      touch(page_req(TOUCH_KEY + 40 + i, 1, 32));
      wtouch(page_req(TOUCH_KEY + 42 + i, 2, 64));
    end
    wait_quiet(200);
    if (answers != answers_then) fail($sformatf("%0d touches answered", answers - answers_then));
    if (fill_count - reads_then != 8) begin
      fail($sformatf("four touches of cold keys from two queues made %0d host reads, want 8",
                     fill_count - reads_then));
    end
    reads_then = fill_count;
    for (int i = 0; i < 4; i++) push(i % PORTS, page_req(TOUCH_KEY + 40 + i, 1 + i / 2, 96));
    drain();
    if (fill_count != reads_then) fail("a lookup after a prefetcher touch read the host");

    ready_chance = 100;
    gap_chance   = 0;
    take_watch   = 1;
    take_from_prefetcher.delete();
    take_contended.delete();
    for (int i = 0; i < 150; i++) begin
      push(i % PORTS, make_req(
           {24'd100, 8'h11}, 64'h0000_7000_0000_1800 + 64'(i * 397) % 64'h2_f000, 32'd8, 4'h1,
           PD_A, 0));
    end
    repeat (6) @(posedge clk);
    for (int i = 0; i < 2 * TOUCH_QUEUE; i++) begin
      touch(page_req(TOUCH_KEY + 40 + i % 2, 1, 0));
      wtouch(page_req(TOUCH_KEY + 42 + i % 2, 2, 0));
    end
    drain();
    wait_quiet(100);
    take_watch       = 0;
    taken_prefetcher = 0;
    foreach (take_from_prefetcher[k]) begin
      if (take_from_prefetcher[k]) taken_prefetcher++;
      if (k > 0 && take_contended[k] && take_contended[k-1] &&
          take_from_prefetcher[k] == take_from_prefetcher[k-1]) begin
        fail($sformatf("touch %0d taken from the queue of the touch before it", k));
      end
    end
    $display("touch_fair: %0d touches taken, %0d from the prefetcher", take_from_prefetcher.size(),
             taken_prefetcher);
    if (take_from_prefetcher.size() != 2 * TOUCH_QUEUE || taken_prefetcher != TOUCH_QUEUE) begin
      fail($sformatf("full queues gave %0d touches, %0d from the prefetcher, want %0d and %0d",
                     take_from_prefetcher.size(), taken_prefetcher, 2 * TOUCH_QUEUE,
                     TOUCH_QUEUE));
    end
    ready_chance = 80;
    gap_chance   = 30;
  endtask

  // ==========================================================================
  // Random traffic
  // ==========================================================================
  dn_rand draw = new(1);

  function automatic logic [`DN_KREQ_W-1:0] random_req();
    int          k = draw.below(key_index.size());
    int          index = key_index[k];
    mpt_t        m = host_mpt[index];
    logic [63:0] va;
    logic [31:0] len;
    int          shape = draw.below(100);
    if (shape < 70) begin
      va = m.base + 64'(draw.below(int'(m.length[31:0])));
    end else if (shape < 80) begin
      va = m.base + m.length - 64'(draw.below(64));
    end else if (shape < 90) begin
      va = m.base - 64'(draw.below(64));
    end else begin
      va = m.base + (64'(draw.below(64)) << 12) - 64'(draw.below(2));
    end
    len = 32'(draw.below(9000));
    if (draw.percent(25)) begin
      if (draw.percent(30)) len = 32'(draw.below(200000));
      return line_req({index[23:0], draw.percent(95) ? key_tag[k] : key_tag[k] ^ 8'h01}, va, len,
                      4'(draw.below(2)), draw.percent(95) ? m.pd : m.pd ^ 16'h1,
                      draw.below(4));
    end
    return make_req(
        {
          index[23:0], draw.percent(95) ? key_tag[k] : key_tag[k] ^ 8'h01
        },
        va,
        len,
        4'(draw.below(
            16
        )),
        draw.percent(
            95
        ) ? m.pd : m.pd ^ 16'h1,
        draw.percent(
            50)
    );
  endfunction

  task automatic random_phase(int count);
    for (int i = 0; i < count; i++) begin
      push(draw.below(PORTS), random_req());
      if (touches_on && draw.percent(40)) begin
        if (draw.percent(50)) touch(random_req());
        else wtouch(random_req());
      end
      if (draw.percent(40)) @(posedge clk);
      while (send_queue[0].size() + send_queue[1].size() + send_queue[2].size() > 12) begin
        @(posedge clk);
      end
    end
  endtask

  // ==========================================================================
  // Reset and first access
  // ==========================================================================
  // A request is held on the scheduler port through initialization and must
  // be taken in the first cycle that init_done is high.
  task automatic reset_with_early_request();
    longint first_ready = -1;
    rst = 1'b1;
    repeat (3) @(posedge clk);
    rst <= 1'b0;
    @(posedge clk);
    req_valid[0] <= 1'b1;
    req_data[0]  <= make_req({24'd100, 8'h11}, 64'h0000_7000_0000_1800, 32'd8, 4'h1, PD_A, 0);
    next_tag[0] = 1;
    while (!(req_valid[0] && req_ready[0])) begin
      if (req_ready[0] && !init_done) fail("ready before init_done");
      @(negedge clk);
      if (init_done && first_ready < 0) first_ready = cycle;
      if (req_ready[0]) begin
        if (cycle != first_ready) fail("early request not taken in the first cycle");
        break;
      end
    end
    @(posedge clk);
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = $urandom;
    draw.reseed(longint'(seed));
    host_rand.reseed(longint'(seed) * 3 + 1);
    port_rand.reseed(longint'(seed) * 7 + 2);
    for (int p = 0; p < PORTS; p++) begin
      req_valid[p] = 1'b0;
      req_data[p]  = '0;
      next_tag[p]  = 0;
    end
    cmd_valid = 1'b0;
    cmd_data = '0;
    touch_valid = 1'b0;
    touch_data = '0;
    wtouch_valid = 1'b0;
    wtouch_data = '0;
    keyrd_ready = 1'b0;
    keyrd_rsp_valid = 1'b0;
    keyrd_rsp_data = '0;
    setup_keys();

    reset_with_early_request();
    directed_checks();
    line_checks();
    miss_does_not_block();
    full_table();
    invalidate_checks();
    hits_under_misses();
    responder_reserve();
    merged_misses();
    shared_line();
    fills_under_hits();
    kept_line();
    late_region();
    invalidate_in_flight();
    touches_on = 1;
    touch_warms();
    touch_silent();
    touch_queue_drop();
    touch_share();
    touch_fair();

    ready_chance = 50;
    gap_chance   = 50;
    touches_on = 0;
    random_phase(1500);

    // reset in the middle of traffic, then run again
    repeat (30) @(posedge clk);
    reset_with_early_request();
    ready_chance = 90;
    gap_chance   = 5;
    random_phase(1500);
    drain();

    // random touches beside the lookups
    touches_on   = 1;
    ready_chance = 70;
    gap_chance   = 30;
    random_phase(1500);
    drain();
    wait_quiet(100);
    touches_on = 0;
    $display("touches sent %0d", touches_sent);

    $display("answers %0d retries %0d fills %0d", answers, retries, fill_count);
    for (int s = 0; s < 8; s++) $display("  status %0d: %0d", s, status_seen[s]);
    if (status_seen[`DN_KS_OK] == 0 || status_seen[`DN_KS_BAD_KEY] == 0 ||
        status_seen[`DN_KS_BAD_PD] == 0 || status_seen[`DN_KS_BAD_ACCESS] == 0 ||
        status_seen[`DN_KS_BOUNDS] == 0 || status_seen[`DN_KS_HOST_ERR] == 0) begin
      fail("a status was never answered");
    end
    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

  initial begin
    #(TIMEOUT * 3.125);
    $error("timeout");
    $finish;
  end

endmodule
