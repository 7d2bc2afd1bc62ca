// ----------------------------------------------------------------------------
// tb.sv
// Unit test of the host DMA engine against an AXI memory model
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module tb;

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam int CTL_READS = 150;
  localparam int PAY_READS = 500;
  localparam int WRITES = 200;
  localparam int TIMEOUT_CYCLES = 200000;
  localparam logic [63:0] ERROR_BIT = 64'h0000_0080_0000_0000;

  // ==========================================================================
  // Design under test
  // ==========================================================================
  logic                     clk;
  logic                     rst;
  logic [    `DN_CFG_W-1:0] cfg;
  wire                      init_done;
  wire  [  `DN_NUM_CNT-1:0] cnt_event;

  logic [              3:0] ctl_valid;
  wire  [              3:0] ctl_ready;
  logic [  `DN_RDREQ_W-1:0] ctl_data      [4];
  wire  [              3:0] ctl_rsp_valid;
  wire  [  `DN_RDDAT_W-1:0] ctl_rsp_data  [4];
  logic                     prd_valid;
  wire                      prd_ready;
  logic [ `DN_PRDREQ_W-1:0] prd_data;
  wire                      prddone_valid;
  wire  [`DN_PRDDONE_W-1:0] prddone_data;
  wire                      prow_valid;
  wire  [   `DN_PROW_W-1:0] prow_data;
  wire  [`DN_NUM_CLASS:0]    prd_room;
  logic [              3:0] wr_valid;
  wire  [              3:0] wr_ready;
  logic [ `DN_WRBEAT_W-1:0] wr_data       [4];
  wire  [              3:0] wr_rsp_valid;
  wire  [ `DN_WRDONE_W-1:0] wr_rsp_data   [4];
  wire                      dmaerr_valid;
  logic                     dmaerr_ready;
  wire  [ `DN_DMAERR_W-1:0] dmaerr_data;
  logic                     halt;
  int                       notice_ready_percent;
  bit                       notice_recent;
  wire  [  `DN_WRNUM_W-1:0] wr_issued;
  wire  [  `DN_WRNUM_W-1:0] wr_done;

  wire                      awvalid;
  logic                     awready;
  wire  [              7:0] awid;
  wire  [             63:0] awaddr;
  wire  [              7:0] awlen;
  wire  [              2:0] awsize;
  wire  [              1:0] awburst;
  wire                      wvalid;
  logic                     wready;
  wire  [           1023:0] wdata;
  wire  [            127:0] wstrb;
  wire                      wlast;
  logic                     bvalid;
  wire                      bready;
  logic [              1:0] bresp;
  wire                      arvalid;
  logic                     arready;
  wire  [              7:0] arid;
  wire  [             63:0] araddr;
  wire  [              7:0] arlen;
  wire  [              2:0] arsize;
  wire  [              1:0] arburst;
  logic                     rvalid;
  wire                      rready;
  logic [              7:0] rid;
  logic [           1023:0] rdata;
  logic [              1:0] rresp;
  logic                     rlast;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  dn_dma dut (
      .clk              (clk),
      .rst              (rst),
      .cfg              (cfg),
      .init_done        (init_done),
      .engine_init_done (init_done),
      .halt             (halt),
      .cnt_event        (cnt_event),
      .s_keyrd_valid    (ctl_valid[0]),
      .s_keyrd_ready    (ctl_ready[0]),
      .s_keyrd_data     (ctl_data[0]),
      .m_keyrd_rsp_valid(ctl_rsp_valid[0]),
      .m_keyrd_rsp_data (ctl_rsp_data[0]),
      .s_ctxrd_valid    (ctl_valid[1]),
      .s_ctxrd_ready    (ctl_ready[1]),
      .s_ctxrd_data     (ctl_data[1]),
      .m_ctxrd_rsp_valid(ctl_rsp_valid[1]),
      .m_ctxrd_rsp_data (ctl_rsp_data[1]),
      .s_wqerd_valid    (ctl_valid[2]),
      .s_wqerd_ready    (ctl_ready[2]),
      .s_wqerd_data     (ctl_data[2]),
      .m_wqerd_rsp_valid(ctl_rsp_valid[2]),
      .m_wqerd_rsp_data (ctl_rsp_data[2]),
      .s_rsprd_valid    (ctl_valid[3]),
      .s_rsprd_ready    (ctl_ready[3]),
      .s_rsprd_data     (ctl_data[3]),
      .m_rsprd_rsp_valid(ctl_rsp_valid[3]),
      .m_rsprd_rsp_data (ctl_rsp_data[3]),
      .s_prd_valid      (prd_valid),
      .s_prd_ready      (prd_ready),
      .s_prd_data       (prd_data),
      .m_prddone_valid  (prddone_valid),
      .m_prddone_data   (prddone_data),
      .m_prow_valid     (prow_valid),
      .m_prow_data      (prow_data),
      .prd_room         (prd_room),
      .s_ctxwr_valid    (wr_valid[0]),
      .s_ctxwr_ready    (wr_ready[0]),
      .s_ctxwr_data     (wr_data[0]),
      .m_ctxwr_rsp_valid(wr_rsp_valid[0]),
      .m_ctxwr_rsp_data (wr_rsp_data[0]),
      .s_rspwr_valid    (wr_valid[1]),
      .s_rspwr_ready    (wr_ready[1]),
      .s_rspwr_data     (wr_data[1]),
      .m_rspwr_rsp_valid(wr_rsp_valid[1]),
      .m_rspwr_rsp_data (wr_rsp_data[1]),
      .s_relwr_valid    (wr_valid[2]),
      .s_relwr_ready    (wr_ready[2]),
      .s_relwr_data     (wr_data[2]),
      .m_relwr_rsp_valid(wr_rsp_valid[2]),
      .m_relwr_rsp_data (wr_rsp_data[2]),
      .s_cqewr_valid    (wr_valid[3]),
      .s_cqewr_ready    (wr_ready[3]),
      .s_cqewr_data     (wr_data[3]),
      .m_cqewr_rsp_valid(wr_rsp_valid[3]),
      .m_cqewr_rsp_data (wr_rsp_data[3]),
      .m_dmaerr_valid   (dmaerr_valid),
      .m_dmaerr_ready   (dmaerr_ready),
      .m_dmaerr_data    (dmaerr_data),
      .wr_issued        (wr_issued),
      .wr_done          (wr_done),
      .m_axi_awvalid    (awvalid),
      .m_axi_awready    (awready),
      .m_axi_awid       (awid),
      .m_axi_awaddr     (awaddr),
      .m_axi_awlen      (awlen),
      .m_axi_awsize     (awsize),
      .m_axi_awburst    (awburst),
      .m_axi_wvalid     (wvalid),
      .m_axi_wready     (wready),
      .m_axi_wdata      (wdata),
      .m_axi_wstrb      (wstrb),
      .m_axi_wlast      (wlast),
      .m_axi_bvalid     (bvalid),
      .m_axi_bready     (bready),
      .m_axi_bid        (8'd0),
      .m_axi_bresp      (bresp),
      .m_axi_arvalid    (arvalid),
      .m_axi_arready    (arready),
      .m_axi_arid       (arid),
      .m_axi_araddr     (araddr),
      .m_axi_arlen      (arlen),
      .m_axi_arsize     (arsize),
      .m_axi_arburst    (arburst),
      .m_axi_rvalid     (rvalid),
      .m_axi_rready     (rready),
      .m_axi_rid        (rid),
      .m_axi_rdata      (rdata),
      .m_axi_rresp      (rresp),
      .m_axi_rlast      (rlast)
  );

  // ==========================================================================
  // Host memory model
  // ==========================================================================
  // Read data is a fixed function of the line address; written lines are kept.
  logic [1023:0] written       [longint];
  int            errors;
  int            cycle;
  int            latency_min;
  int            latency_max;
  int            ready_percent;

  function automatic logic [1023:0] line_value(input logic [63:0] line);
    logic [1023:0] v;
    for (int i = 0; i < 32; i++) v[32*i+:32] = line[38:7] * 32'h9e3779b1 + i * 32'h85ebca6b;
    return v;
  endfunction

  function automatic logic [1023:0] memory_line(input logic [63:0] line);
    if (written.exists(line)) return written[line];
    return line_value(line);
  endfunction

  typedef struct {
    logic [7:0]  id;
    logic [63:0] addr;
    int          beats;
    int          sent;
    int          due;
  } read_burst_t;

  read_burst_t read_active[  $];
  bit          tag_busy   [256];

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // read address channel
  always @(posedge clk) begin
    if (rst) begin
      arready <= 1'b0;
      read_active.delete();
      foreach (tag_busy[i]) tag_busy[i] = 1'b0;
    end else begin
      if (arvalid && arready) begin
        read_burst_t b;
        if (tag_busy[arid]) begin
          $error("ARID %0d reused while outstanding", arid);
          errors++;
        end
        if ((araddr[8:7] + arlen) > 3 || araddr[6:0] != 0 || arsize != 3'd7 ||
            arburst != 2'b01) begin
          $error("read burst %h len %0d breaks the burst rules", araddr, arlen);
          errors++;
        end
        tag_busy[arid] = 1'b1;
        b.id    = arid;
        b.addr  = araddr;
        b.beats = arlen + 1;
        b.sent  = 0;
        b.due   = cycle + $urandom_range(latency_min, latency_max);
        read_active.push_back(b);
      end
      arready <= ($urandom_range(99) < ready_percent);
    end
  end

  // read data: any due burst, beats of different IDs interleaved
  always @(posedge clk) begin
    if (rst) begin
      rvalid <= 1'b0;
    end else begin
      if (rvalid && !rready && !dmaerr_valid && !notice_recent) begin
        $error("rready low after initialization with no error notice waiting");
        errors++;
      end
      // a beat that was not taken is held
      if (!rvalid || rready) rvalid <= 1'b0;
      if ((!rvalid || rready) && $urandom_range(99) < 85) begin
        int eligible[$];
        eligible.delete();
        foreach (read_active[i]) if (read_active[i].due <= cycle) eligible.push_back(i);
        if (eligible.size() > 0) begin
          int pick;
          logic [63:0] line;
          pick = eligible[$urandom_range(eligible.size()-1)];
          line = read_active[pick].addr + 128 * read_active[pick].sent;
          rvalid <= 1'b1;
          rid    <= read_active[pick].id;
          rdata  <= memory_line({line[63:7], 7'd0});
          rresp  <= (line & ERROR_BIT) ? 2'b10 : 2'b00;
          read_active[pick].sent++;
          rlast <= (read_active[pick].sent == read_active[pick].beats);
          if (read_active[pick].sent == read_active[pick].beats) begin
            tag_busy[read_active[pick].id] = 1'b0;
            read_active.delete(pick);
          end
        end
      end
    end
  end

  // write channels: data may come before its address
  typedef struct {
    logic [63:0] addr;
    int          beats;
  } write_burst_t;

  write_burst_t          aw_queue    [$];
  logic         [1023:0] w_data_queue[$];
  logic         [ 127:0] w_strb_queue[$];
  bit                    w_last_queue[$];
  int                    b_due       [$];
  bit                    b_error     [$];

  always @(posedge clk) begin
    if (rst) begin
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
      aw_queue.delete();
      w_data_queue.delete();
      w_strb_queue.delete();
      w_last_queue.delete();
      b_due.delete();
      b_error.delete();
    end else begin
      if (awvalid && awready) begin
        write_burst_t b;
        if ((awaddr[8:7] + awlen) > 3 || awaddr[6:0] != 0 || awid != 0 || awsize != 3'd7 ||
            awburst != 2'b01) begin
          $error("write burst %h len %0d breaks the burst rules", awaddr, awlen);
          errors++;
        end
        b.addr  = awaddr;
        b.beats = awlen + 1;
        aw_queue.push_back(b);
      end
      if (wvalid && wready) begin
        w_data_queue.push_back(wdata);
        w_strb_queue.push_back(wstrb);
        w_last_queue.push_back(wlast);
      end
      if (aw_queue.size() > 0 && w_data_queue.size() >= aw_queue[0].beats) begin
        write_burst_t b;
        int           due;
        b = aw_queue.pop_front();
        for (int n = 0; n < b.beats; n++) begin
          logic [  63:0] line;
          logic [1023:0] value;
          logic [ 127:0] strb;
          logic [1023:0] data;
          bit            last;
          line = b.addr + 128 * n;
          data = w_data_queue.pop_front();
          strb = w_strb_queue.pop_front();
          last = w_last_queue.pop_front();
          if (last != (n == b.beats - 1)) begin
            $error("WLAST on beat %0d of %0d", n, b.beats);
            errors++;
          end
          value = memory_line(line);
          for (int k = 0; k < 128; k++) if (strb[k]) value[8*k+:8] = data[8*k+:8];
          if (!(line & ERROR_BIT)) written[line] = value;
        end
        due = cycle + $urandom_range(latency_min / 2, latency_max / 2);
        if (b_due.size() > 0 && due <= b_due[$]) due = b_due[$] + 1;
        b_due.push_back(due);
        b_error.push_back((b.addr & ERROR_BIT) != 0);
      end
      if (bvalid && bready) begin
        void'(b_due.pop_front());
        void'(b_error.pop_front());
      end
      if (b_due.size() > 0) begin
        bvalid <= (b_due[0] <= cycle);
        bresp  <= b_error[0] ? 2'b10 : 2'b00;
      end else begin
        bvalid <= 1'b0;
      end
      awready <= ($urandom_range(99) < ready_percent);
      wready  <= ($urandom_range(99) < ready_percent);
    end
  end

  // ==========================================================================
  // Read clients
  // ==========================================================================
  typedef struct {
    logic [63:0] addr;
    int          beats;
    int          client;
    int          klass;
    logic [39:0] rows;
    int          seen;
  } read_t;

  read_t read_expect   [int];
  int    next_user;
  int    ctl_todo      [4];
  int    pay_todo;
  int    reads_done;
  int    read_errors;
  int    error_notices;
  int    qp_notices;
  int    error_counts;
  int    class_mask;
  int    class_issued  [9];
  bit    error_reads;

  function automatic logic [63:0] random_burst(input int client, input int beats);
    logic [63:0] a;
    a        = '0;
    a[47:40] = 8'(client);
    a[38:9]  = 30'($urandom);
    a        = a + 128 * $urandom_range(0, 4 - beats);
    if (error_reads && $urandom_range(99) < 5) a = a | ERROR_BIT;
    return a;
  endfunction

  // control clients
  for (genvar g = 0; g < 4; g++) begin : g_ctl
    always @(posedge clk) begin
      if (rst) begin
        ctl_valid[g] <= 1'b0;
      end else if (!ctl_valid[g] || ctl_ready[g]) begin
        ctl_valid[g] <= 1'b0;
        if (ctl_todo[g] > 0 && $urandom_range(99) < 60) begin
          read_t r;
          logic [`DN_RDREQ_W-1:0] d;
          r.beats  = $urandom_range(1, 4);
          r.addr   = random_burst(g, r.beats);
          r.client = g;
          r.klass  = -1;
          r.rows   = '0;
          r.seen   = 0;
          next_user++;
          d                      = '0;
          d[`DN_RDREQ_ADDR]      = r.addr;
          d[`DN_RDREQ_BEATS]     = 3'(r.beats);
          d[`DN_RDREQ_USER]      = owned_read_user(next_user);
          read_expect[int'(d[`DN_RDREQ_USER])] = r;
          ctl_todo[g]--;
          ctl_valid[g] <= 1'b1;
          ctl_data[g]  <= d;
        end
      end
    end

    always @(posedge clk) begin
      if (!rst && ctl_rsp_valid[g]) begin
        check_read_beat(g, int'(ctl_rsp_data[g][`DN_RDDAT_USER]), ctl_rsp_data[g][`DN_RDDAT_BEAT],
                        ctl_rsp_data[g][`DN_RDDAT_LAST], ctl_rsp_data[g][`DN_RDDAT_ERR],
                        ctl_rsp_data[g][`DN_RDDAT_DATA]);
      end
    end
  end

  // payload reads
  always @(posedge clk) begin
    if (rst) begin
      prd_valid <= 1'b0;
    end else if (!prd_valid || prd_ready) begin
      prd_valid <= 1'b0;
      // a read is started only for a class that shows room, as the scheduler does
      if (pay_todo > 0 && $urandom_range(99) < 80 && (9'(class_mask) & prd_room) != 9'd0) begin
        read_t r;
        logic [`DN_PRDREQ_W-1:0] d;
        do r.klass = $urandom_range(8); while (!class_mask[r.klass] || !prd_room[r.klass]);
        r.beats  = $urandom_range(1, 4);
        r.addr   = random_burst(4 + r.klass, r.beats);
        r.client = 4;
        r.rows   = {$urandom, $urandom};
        r.seen   = 0;
        next_user++;
        d                      = '0;
        d[`DN_PRDREQ_ADDR]     = r.addr;
        d[`DN_PRDREQ_BEATS]    = 3'(r.beats);
        d[`DN_PRDREQ_CLASS]    = 4'(r.klass);
        d[`DN_PRDREQ_ROW0]     = r.rows[9:0];
        d[`DN_PRDREQ_ROW1]     = r.rows[19:10];
        d[`DN_PRDREQ_ROW2]     = r.rows[29:20];
        d[`DN_PRDREQ_ROW3]     = r.rows[39:30];
        d[`DN_PRDREQ_USER]     = owned_read_user(next_user);
        read_expect[int'(d[`DN_PRDREQ_USER])] = r;
        pay_todo--;
        prd_valid <= 1'b1;
        prd_data  <= d;
      end
    end
  end

  // payload beats land by row; the tag tells which read they belong to

  always @(posedge clk) begin
    if (!rst && prow_valid) begin
      int hits;
      hits = 0;
      foreach (read_expect[u]) begin
        if (read_expect[u].client == 4 && read_expect[u].seen < read_expect[u].beats &&
            read_expect[u].rows[10*read_expect[u].seen+:10] == prow_data[`DN_PROW_ROW] &&
            memory_line(
                read_expect[u].addr + 128 * read_expect[u].seen
            ) == prow_data[`DN_PROW_DATA]) begin
          read_expect[u].seen++;
          hits++;
          break;
        end
      end
      if (hits == 0) begin
        $error("payload row %0d with data matching no read", prow_data[`DN_PROW_ROW]);
        errors++;
      end
    end
    if (!rst && prddone_valid) begin
      int u;
      u = int'(prddone_data[`DN_PRDDONE_USER]);
      if (!read_expect.exists(u) || read_expect[u].client != 4) begin
        $error("prddone for unknown user %0d", u);
        errors++;
      end else begin
        if (read_expect[u].seen != read_expect[u].beats) begin
          $error("prddone user %0d after %0d of %0d beats", u, read_expect[u].seen,
                 read_expect[u].beats);
          errors++;
        end
        if (prddone_data[`DN_PRDDONE_ERR] != ((read_expect[u].addr & ERROR_BIT) != 0)) begin
          $error("prddone user %0d error bit", u);
          errors++;
        end
        if (read_expect[u].addr & ERROR_BIT) read_errors++;
        read_expect.delete(u);
        reads_done++;
      end
    end
  end

  task automatic check_read_beat(input int client, input int user, input int beat, input bit last,
                                 input bit err, input logic [1023:0] data);
    if (!read_expect.exists(user) || read_expect[user].client != client) begin
      $error("client %0d got data for unknown user %0d", client, user);
      errors++;
      return;
    end
    if (beat != read_expect[user].seen || last != (beat == read_expect[user].beats - 1)) begin
      $error("client %0d user %0d beat %0d last %0d out of order", client, user, beat, last);
      errors++;
    end
    if ((read_expect[user].addr & ERROR_BIT) == 0 && data != memory_line(
            read_expect[user].addr + 128 * beat
        )) begin
      $error("client %0d user %0d beat %0d data", client, user, beat);
      errors++;
    end
    if (err != ((read_expect[user].addr & ERROR_BIT) != 0)) begin
      $error("client %0d user %0d error bit %0d", client, user, err);
      errors++;
    end
    read_expect[user].seen++;
    if (last) begin
      if (read_expect[user].addr & ERROR_BIT) read_errors++;
      read_expect.delete(user);
      reads_done++;
    end
  endtask

  // request payload never takes a reserved tag, control never a response tag
  always @(posedge clk) begin
    if (!rst && arvalid && arready) begin
      int owner;
      owner = araddr[47:40];
      if (owner >= 4 && owner < 12) class_issued[owner-4] += arlen + 1;
      if (owner >= 4 && owner < 12 && arid < 32) begin
        $error("request payload read on reserved tag %0d", arid);
        errors++;
      end
      if (owner < 4 && arid >= 16 && arid < 32) begin
        $error("control read on response tag %0d", arid);
        errors++;
      end
      if (owner == 12 && arid < 16) begin
        $error("response payload read on control tag %0d", arid);
        errors++;
      end
    end
  end

  // ==========================================================================
  // Write clients
  // ==========================================================================
  typedef struct {
    int          user;
    logic [63:0] addr;
  } write_t;

  write_t          wr_expect    [4]       [$];
  int              wr_todo      [4];
  int              wr_beats_left[4];
  int              wr_beat_index[4];
  logic   [  63:0] wr_addr_cur  [4];
  int              wr_count_cur [4];
  int              writes_done;
  int              write_errors;
  int              b_count;
  logic   [1023:0] expect_line  [longint];

  for (genvar g = 0; g < 4; g++) begin : g_wr
    always @(posedge clk) begin
      if (rst) begin
        wr_valid[g] <= 1'b0;
        wr_beats_left[g] = 0;
      end else if (!wr_valid[g] || wr_ready[g]) begin
        wr_valid[g] <= 1'b0;
        if ((wr_beats_left[g] > 0 || wr_todo[g] > 0) && $urandom_range(99) < 70) begin
          logic [`DN_WRBEAT_W-1:0] d;
          logic [          1023:0] data;
          logic [           127:0] strb;
          logic [            63:0] line;
          d = '0;
          if (wr_beats_left[g] == 0) begin
            write_t w;
            wr_count_cur[g] = $urandom_range(1, 4);
            wr_addr_cur[g] = {16'd0, 8'(16 + g), 40'd0} | ({$urandom_range(0, 63)} << 9) |
                (128 * $urandom_range(0, 4 - wr_count_cur[g]));
            if (error_reads && $urandom_range(99) < 5) wr_addr_cur[g] |= ERROR_BIT;
            wr_beats_left[g] = wr_count_cur[g];
            wr_beat_index[g] = 0;
            next_user++;
            // half the writes name an owning QP
            w.user = (next_user & 20'h7ffff) | (20'($urandom_range(1)) << `DN_WRUSER_QPV);
            w.addr = wr_addr_cur[g];
            wr_expect[g].push_back(w);
            wr_todo[g]--;
            d[`DN_WRBEAT_ADDR]  = wr_addr_cur[g];
            d[`DN_WRBEAT_BEATS] = 3'(wr_count_cur[g]);
            d[`DN_WRBEAT_USER]  = 20'(w.user);
          end
          for (int i = 0; i < 32; i++) data[32*i+:32] = $urandom;
          strb = {$urandom, $urandom, $urandom, $urandom};
          if ($urandom_range(1)) strb = '1;
          line = wr_addr_cur[g] + 128 * wr_beat_index[g];
          if (!(line & ERROR_BIT)) begin
            logic [1023:0] v;
            v = expect_line.exists(line) ? expect_line[line] : line_value(line);
            for (int k = 0; k < 128; k++) if (strb[k]) v[8*k+:8] = data[8*k+:8];
            expect_line[line] = v;
          end
          d[`DN_WRBEAT_DATA] = data;
          d[`DN_WRBEAT_STRB] = strb;
          d[`DN_WRBEAT_LAST] = (wr_beats_left[g] == 1);
          wr_beat_index[g]++;
          wr_beats_left[g]--;
          wr_valid[g] <= 1'b1;
          wr_data[g]  <= d;
        end
      end
    end

    // done in issue order, one per write
    always @(posedge clk) begin
      if (!rst && wr_rsp_valid[g]) begin
        write_t w;
        if (wr_expect[g].size() == 0) begin
          $error("write done on client %0d with none outstanding", g);
          errors++;
        end else begin
          w = wr_expect[g].pop_front();
          if (wr_rsp_data[g][`DN_WRDONE_USER] != 20'(w.user) ||
              wr_rsp_data[g][`DN_WRDONE_ERR] != ((w.addr & ERROR_BIT) != 0)) begin
            $error("write done client %0d user %0h error %0d, expected %0h", g,
                   wr_rsp_data[g][`DN_WRDONE_USER], wr_rsp_data[g][`DN_WRDONE_ERR], w.user);
            errors++;
          end
          if (w.addr & ERROR_BIT) write_errors++;
          writes_done++;
        end
      end
    end
  end

  // ==========================================================================
  // Write numbers and error notices
  // ==========================================================================
  logic [`DN_WRNUM_W-1:0] issued_model;
  logic [`DN_WRNUM_W-1:0] done_model;

  always @(posedge clk) begin
    if (rst) begin
      issued_model <= '0;
      done_model   <= '0;
    end else begin
      int firsts;
      firsts = 0;
      for (int g = 0; g < 4; g++) begin
        if (wr_valid[g] && wr_ready[g] && wr_data[g][`DN_WRBEAT_BEATS] != 0) begin
          firsts++;
        end
      end
      issued_model <= issued_model + firsts;
      done_model   <= done_model + (bvalid && bready);
      if (wr_issued !== issued_model || wr_done !== done_model) begin
        $error("write numbers %0d/%0d, expected %0d/%0d", wr_issued, wr_done, issued_model,
               done_model);
        errors++;
      end
      if ($signed(wr_issued - wr_done) < 0) begin
        $error("wr_done passed wr_issued");
        errors++;
      end
      if (dmaerr_valid && dmaerr_ready) begin
        error_notices++;
        if (dmaerr_data[`DN_DMAERR_OWNER] == `DN_DMAO_QP) qp_notices++;
        if (dmaerr_data[`DN_DMAERR_CLIENT] > (dmaerr_data[`DN_DMAERR_WRITE] ? 3'd3 : 3'd4)) begin
          $error("dmaerr names no client");
          errors++;
        end
        if (dmaerr_data[`DN_DMAERR_OWNER] != expected_owner(dmaerr_data) ||
            (dmaerr_data[`DN_DMAERR_OWNER] == `DN_DMAO_QP &&
             dmaerr_data[`DN_DMAERR_QPN] != expected_qpn(dmaerr_data))) begin
          $error("dmaerr owner %0d QPN %0d for client %0d write %0d user %h",
                 dmaerr_data[`DN_DMAERR_OWNER], dmaerr_data[`DN_DMAERR_QPN],
                 dmaerr_data[`DN_DMAERR_CLIENT], dmaerr_data[`DN_DMAERR_WRITE],
                 dmaerr_data[`DN_DMAERR_USER]);
          errors++;
        end
      end
      if (cnt_event[`DN_CNT_DMA_ERROR]) error_counts++;
      if ((cnt_event & ~(1 << `DN_CNT_DMA_ERROR)) != 0) begin
        $error("DMA drives a counter it does not own");
        errors++;
      end
    end
  end

  // half the reads name an owning QP; the low bits keep users unique
  function automatic logic [23:0] owned_read_user(input int serial);
    return (24'(serial) & 24'h7fffff) | (24'($urandom_range(1)) << `DN_RDUSER_QPV);
  endfunction

  // ==========================================================================
  // Error notice owner rule and notice back-pressure
  // ==========================================================================
  function automatic logic [1:0] expected_owner(input logic [`DN_DMAERR_W-1:0] n);
    logic [23:0] user = n[`DN_DMAERR_USER];
    if (n[`DN_DMAERR_WRITE]) begin
      if (n[`DN_DMAERR_CLIENT] == `DN_DMAC_RELWR || n[`DN_DMAERR_CLIENT] == `DN_DMAC_RSPWR)
        return `DN_DMAO_CLIENT;
      return user[`DN_WRUSER_QPV] ? `DN_DMAO_QP : `DN_DMAO_FATAL;
    end
    if (n[`DN_DMAERR_CLIENT] == `DN_DMAC_KEYRD) return `DN_DMAO_FATAL;
    if (user[`DN_RDUSER_QPV]) return `DN_DMAO_QP;
    return (n[`DN_DMAERR_CLIENT] == `DN_DMAC_RSPRD || n[`DN_DMAERR_CLIENT] == `DN_DMAC_CTXRD) ?
        `DN_DMAO_CLIENT : `DN_DMAO_FATAL;
  endfunction

  function automatic logic [13:0] expected_qpn(input logic [`DN_DMAERR_W-1:0] n);
    logic [23:0] user = n[`DN_DMAERR_USER];
    return n[`DN_DMAERR_WRITE] ? user[`DN_WRUSER_QPN] : user[`DN_RDUSER_QPN];
  endfunction

  always @(posedge clk) begin
    dmaerr_ready  <= $urandom_range(99) < notice_ready_percent;
    notice_recent <= dmaerr_valid;
  end

  // requests started while halted
  int halt_age;
  int halt_reads;
  int halt_writes;

  always @(posedge clk) begin
    halt_age <= halt ? halt_age + 1 : 0;
    if (halt && halt_age > 2 && arvalid && arready) halt_reads++;
    for (int g = 0; g < 3; g++) begin
      if (halt && wr_valid[g] && wr_ready[g] && wr_data[g][`DN_WRBEAT_BEATS] != 0) halt_writes++;
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================
  task automatic run_until_idle();
    int guard;
    guard = 0;
    while ((read_expect.size() > 0 || pay_todo > 0 || ctl_todo.sum() > 0 ||
            wr_todo.sum() > 0 || wr_expect[0].size() + wr_expect[1].size() +
            wr_expect[2].size() + wr_expect[3].size() > 0 || wr_beats_left.sum() > 0) &&
           guard < TIMEOUT_CYCLES) begin
      @(posedge clk);
      guard++;
    end
    if (guard >= TIMEOUT_CYCLES) begin
      $error("timeout: %0d reads, %0d payload and %0d writes left", read_expect.size(), pay_todo,
             wr_todo.sum());
      errors++;
    end
    repeat (20) @(posedge clk);
  endtask

  // Each backlogged class's share of the beats must be within 0.07 of its
  // share of the weights.
  task automatic check_shares(input int weights[4]);
    int  beats_total;
    int  weight_total;
    real share;
    real expected;
    beats_total  = 0;
    weight_total = 0;
    for (int c = 0; c < 4; c++) begin
      beats_total += class_issued[c];
      weight_total += weights[c];
    end
    if (beats_total == 0) begin
      $error("no payload beats were issued for the class shares");
      errors++;
    end else begin
      for (int c = 0; c < 4; c++) begin
        share    = real'(class_issued[c]) / beats_total;
        expected = real'(weights[c]) / weight_total;
        if (share < expected - 0.07 || share > expected + 0.07) begin
          $error("class %0d took %0.3f of the beats against a weight share of %0.3f", c, share,
                 expected);
          errors++;
        end
      end
    end
  endtask

  task automatic set_weights(input int w0, input int w1, input int w2, input int w3);
    int w[8];
    w = '{w0, w1, w2, w3, 4096, 4096, 4096, 4096};
    for (int i = 0; i < 8; i++) cfg[624+16*i+:16] = 16'(w[i]);
  endtask

  initial begin
    errors        = 0;
    cycle         = 0;
    next_user     = 0;
    reads_done    = 0;
    read_errors   = 0;
    writes_done   = 0;
    write_errors  = 0;
    error_notices = 0;
    qp_notices    = 0;
    error_counts  = 0;
    latency_min   = 20;
    latency_max   = 120;
    ready_percent = 100;
    class_mask    = 9'h1ff;
    error_reads   = 1'b0;
    halt          = 1'b0;
    notice_ready_percent = 100;
    pay_todo      = 0;
    foreach (ctl_todo[i]) ctl_todo[i] = 0;
    foreach (wr_todo[i]) wr_todo[i] = 0;
    foreach (wr_beat_index[i]) wr_beat_index[i] = 0;
    foreach (class_issued[i]) class_issued[i] = 0;
    cfg = '0;
    set_weights(4096, 4096, 4096, 4096);

    // reset with requests waiting in the first cycle after it
    rst = 1'b1;
    repeat (4) @(posedge clk);
    foreach (ctl_todo[i]) ctl_todo[i] = 2;
    pay_todo = 4;
    foreach (wr_todo[i]) wr_todo[i] = 2;
    rst <= 1'b0;
    run_until_idle();

    // every client at once, reordering, interleaving and backpressure
    for (int phase = 0; phase < 3; phase++) begin
      ready_percent = (phase == 1) ? 60 : 100;
      error_reads   = (phase == 2);
      notice_ready_percent = (phase == 2) ? 5 : 100;
      foreach (ctl_todo[i]) ctl_todo[i] = CTL_READS / 4;
      pay_todo = PAY_READS / 3;
      foreach (wr_todo[i]) wr_todo[i] = WRITES / 4;
      run_until_idle();
    end
    error_reads = 1'b0;
    notice_ready_percent = 100;

    // class weights 4:2:1:1, all backlogged, beats counted at the address channel
    set_weights(4096, 2048, 1024, 1024);
    class_mask    = 9'h00f;
    latency_min   = 200;
    latency_max   = 400;
    ready_percent = 100;
    foreach (class_issued[i]) class_issued[i] = 0;
    pay_todo = 1200;
    repeat (3000) @(posedge clk);
    $display("class beats at the address channel: %0d %0d %0d %0d", class_issued[0],
             class_issued[1], class_issued[2], class_issued[3]);
    check_shares('{4096, 2048, 1024, 1024});
    run_until_idle();
    class_mask  = 9'h1ff;
    latency_min = 20;
    latency_max = 120;

    // after a fatal error only the completion engine starts writes
    halt        = 1'b1;
    halt_reads  = 0;
    halt_writes = 0;
    foreach (ctl_todo[i]) ctl_todo[i] = 4;
    pay_todo = 4;
    foreach (wr_todo[i]) wr_todo[i] = 4;
    repeat (600) @(posedge clk);
    if (halt_reads != 0 || halt_writes != 0 || wr_todo[3] != 0 || wr_expect[3].size() != 0) begin
      $error("halted engine started %0d reads and %0d writes, %0d completion writes left",
             halt_reads, halt_writes, wr_todo[3] + wr_expect[3].size());
      errors++;
    end

    // reset in mid-traffic, then traffic again
    foreach (ctl_todo[i]) ctl_todo[i] = 40;
    pay_todo = 100;
    foreach (wr_todo[i]) wr_todo[i] = 40;
    repeat (150) @(posedge clk);
    rst  <= 1'b1;
    halt <= 1'b0;
    repeat (3) @(posedge clk);
    read_expect.delete();
    foreach (wr_expect[i]) wr_expect[i].delete();
    rst <= 1'b0;
    run_until_idle();

    // the memory image written by the DMA equals the model's
    foreach (expect_line[a]) begin
      if (!written.exists(a) || written[a] != expect_line[a]) begin
        if (!rst_lost(a)) begin
          $error("line %h differs from the model", a);
          errors++;
          break;
        end
      end
    end
    $display("reads %0d (%0d with error), writes %0d (%0d with error)", reads_done, read_errors,
             writes_done, write_errors);
    $display("error notices %0d, %0d of them naming a QP", error_notices, qp_notices);
    if (error_notices != read_errors + write_errors || error_counts != error_notices) begin
      $error("%0d error notices and %0d counts for %0d errored transfers", error_notices,
             error_counts, read_errors + write_errors);
      errors++;
    end
    if (errors == 0) $display("PASS");
    else $error("FAIL with %0d errors", errors);
    $finish;
  end

  // lines touched around the mid-traffic reset may or may not have been written
  longint reset_lines[longint];

  function automatic bit rst_lost(input longint a);
    return reset_lines.exists(a);
  endfunction

  always @(posedge clk) begin
    if (rst && cycle > 10) begin
      foreach (expect_line[a]) reset_lines[a] = 1;
    end
  end

  initial begin
    #(10 * TIMEOUT_CYCLES * 6);
    $error("global timeout");
    $finish;
  end

endmodule
