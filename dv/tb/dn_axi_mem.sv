// ----------------------------------------------------------------------------
// dn_axi_mem.sv
// AXI4 host memory model with latency and reordering
// ----------------------------------------------------------------------------
module dn_axi_mem
  import dn_tb_pkg::*;
#(
  parameter int              ID_WIDTH   = 8,
  parameter int              ADDR_WIDTH = 64,
  parameter int              DATA_BYTES = 128,
  parameter longint unsigned SEED       = 1
) (
  input  wire                     clk,
  input  wire                     rst,

  input  wire                     s_axi_awvalid,
  output logic                    s_axi_awready,
  input  wire [ID_WIDTH-1:0]      s_axi_awid,
  input  wire [ADDR_WIDTH-1:0]    s_axi_awaddr,
  input  wire [7:0]               s_axi_awlen,
  input  wire [2:0]               s_axi_awsize,
  input  wire [1:0]               s_axi_awburst,

  input  wire                     s_axi_wvalid,
  output logic                    s_axi_wready,
  input  wire [DATA_BYTES*8-1:0]  s_axi_wdata,
  input  wire [DATA_BYTES-1:0]    s_axi_wstrb,
  input  wire                     s_axi_wlast,

  output logic                    s_axi_bvalid,
  input  wire                     s_axi_bready,
  output logic [ID_WIDTH-1:0]     s_axi_bid,
  output logic [1:0]              s_axi_bresp,

  input  wire                     s_axi_arvalid,
  output logic                    s_axi_arready,
  input  wire [ID_WIDTH-1:0]      s_axi_arid,
  input  wire [ADDR_WIDTH-1:0]    s_axi_araddr,
  input  wire [7:0]               s_axi_arlen,
  input  wire [2:0]               s_axi_arsize,
  input  wire [1:0]               s_axi_arburst,

  output logic                    s_axi_rvalid,
  input  wire                     s_axi_rready,
  output logic [ID_WIDTH-1:0]     s_axi_rid,
  output logic [DATA_BYTES*8-1:0] s_axi_rdata,
  output logic [1:0]              s_axi_rresp,
  output logic                    s_axi_rlast
);

  localparam int          LINE_SHIFT    = $clog2(DATA_BYTES);
  localparam int          BEAT_SIZE     = LINE_SHIFT;
  localparam int          MAX_LEN       = 3;
  localparam int          BOUNDARY      = 512;
  localparam int          W_BUFFER      = 8;
  localparam int          AW_BUFFER     = 16;
  localparam logic [1:0]  BURST_INCR    = 2'b01;
  localparam logic [1:0]  RESP_OKAY     = 2'b00;
  localparam logic [1:0]  RESP_SLVERR   = 2'b10;
  localparam logic [1:0]  RESP_DECERR   = 2'b11;

  typedef bit [DATA_BYTES*8-1:0] line_t;

  typedef struct {
    longint unsigned serial;
    int unsigned     id;
    longint unsigned addr;
    int unsigned     len;
    int unsigned     beat;
    longint unsigned due;
    bit              error;
    bit              decode;
  } burst_t;

  typedef struct {
    longint unsigned serial;
    int unsigned     id;
    longint unsigned due;
    bit              error;
    bit              decode;
  } response_t;

  typedef struct {
    line_t                 data;
    bit [DATA_BYTES-1:0]   strb;
    bit                    last;
  } wbeat_t;

  typedef struct {
    longint unsigned lowest;
    longint unsigned highest;
    bit              on_read;
    bit              on_write;
    bit              decode;
  } error_range_t;

  typedef struct {
    longint unsigned lowest;
    longint unsigned highest;
    int unsigned     extra;
  } delay_range_t;

  // --------------------------------------------------------------------------
  // Storage, settings and statistics
  // --------------------------------------------------------------------------
  line_t           lines[longint unsigned];
  dn_rand          random = new(SEED);

  int unsigned     read_latency          = 20;
  int unsigned     write_latency         = 10;
  int unsigned     jitter                = 0;
  bit              reorder               = 1;
  bit              interleave            = 1;
  int unsigned     aw_ready_percent      = 100;
  int unsigned     w_ready_percent       = 100;
  int unsigned     ar_ready_percent      = 100;
  int unsigned     r_valid_percent       = 100;
  int unsigned     b_valid_percent       = 100;
  int unsigned     read_limit            = 256;
  bit              expect_violations     = 0;
  bit [7:0]        error_byte            = 8'h00;
  error_range_t    error_ranges[$];
  delay_range_t    read_delays[$];

  longint unsigned cycle                 = 0;
  longint unsigned reads                 = 0;
  longint unsigned read_beats            = 0;
  longint unsigned writes                = 0;
  longint unsigned write_beats           = 0;
  longint unsigned read_errors           = 0;
  longint unsigned write_errors          = 0;
  longint unsigned reordered_reads       = 0;
  longint unsigned interleaved_beats     = 0;
  longint unsigned violations            = 0;
  int unsigned     outstanding_reads     = 0;
  int unsigned     max_outstanding_reads = 0;

  burst_t          read_queue[$];
  burst_t          write_queue[$];
  wbeat_t          wbeat_queue[$];
  response_t       b_queue[$];
  bit              read_busy[int unsigned];
  longint unsigned read_serial           = 0;
  longint unsigned write_serial          = 0;
  longint unsigned r_serial              = 0;
  bit              r_locked              = 0;
  longint unsigned r_lock_serial         = 0;
  longint unsigned b_serial              = 0;
  longint unsigned previous_serial       = 0;
  bit              previous_open         = 0;

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------
  function automatic void set_latency(int unsigned read_cycles, int unsigned write_cycles,
                                      int unsigned jitter_cycles = 0);
    read_latency  = read_cycles;
    write_latency = write_cycles;
    jitter        = jitter_cycles;
  endfunction

  function automatic void set_ordering(bit reorder_ids, bit interleave_ids);
    reorder    = reorder_ids;
    interleave = interleave_ids;
  endfunction

  function automatic void set_backpressure(int unsigned aw_percent, int unsigned w_percent,
                                           int unsigned ar_percent, int unsigned r_percent,
                                           int unsigned b_percent);
    aw_ready_percent = aw_percent;
    w_ready_percent  = w_percent;
    ar_ready_percent = ar_percent;
    r_valid_percent  = r_percent;
    b_valid_percent  = b_percent;
  endfunction

  function automatic void add_error_range(longint unsigned lowest, longint unsigned highest,
                                          bit on_read = 1'b1, bit on_write = 1'b1,
                                          bit decode = 1'b0);
    error_range_t item;
    item.lowest   = lowest;
    item.highest  = highest;
    item.on_read  = on_read;
    item.on_write = on_write;
    item.decode   = decode;
    error_ranges.push_back(item);
  endfunction

  function automatic void clear_error_ranges();
    error_ranges = {};
  endfunction

  // Reads that touch lowest to highest are answered extra cycles later.
  function automatic void add_read_delay(longint unsigned lowest, longint unsigned highest,
                                         int unsigned extra);
    delay_range_t item;
    item.lowest  = lowest;
    item.highest = highest;
    item.extra   = extra;
    read_delays.push_back(item);
  endfunction

  function automatic void clear_read_delays();
    read_delays = {};
  endfunction

  function automatic void reseed(longint unsigned seed);
    random.reseed(seed);
  endfunction

  function automatic void clear_statistics();
    reads                 = 0;
    read_beats            = 0;
    writes                = 0;
    write_beats           = 0;
    read_errors           = 0;
    write_errors          = 0;
    reordered_reads       = 0;
    interleaved_beats     = 0;
    max_outstanding_reads = outstanding_reads;
  endfunction

  function automatic void report();
    $display("%m: reads %0d (%0d beats), writes %0d (%0d beats), max outstanding reads %0d",
             reads, read_beats, writes, write_beats, max_outstanding_reads);
    $display("%m: slverr reads %0d, slverr writes %0d, reordered %0d, interleaved beats %0d",
             read_errors, write_errors, reordered_reads, interleaved_beats);
  endfunction

  // --------------------------------------------------------------------------
  // Backdoor access
  // --------------------------------------------------------------------------
  function automatic byte unsigned peek(longint unsigned addr);
    longint unsigned line;
    int unsigned     lane;
    line = addr >> LINE_SHIFT;
    lane = int'(addr % DATA_BYTES);
    if (!lines.exists(line)) begin
      return 8'h00;
    end
    return lines[line][8*lane+:8];
  endfunction

  function automatic void poke(longint unsigned addr, byte unsigned value);
    longint unsigned line;
    int unsigned     lane;
    line = addr >> LINE_SHIFT;
    lane = int'(addr % DATA_BYTES);
    if (!lines.exists(line)) begin
      lines[line] = '0;
    end
    lines[line][8*lane+:8] = value;
  endfunction

  function automatic void write_bytes(longint unsigned addr, dn_bytes_t data);
    foreach (data[i]) begin
      poke(addr + i, data[i]);
    end
  endfunction

  function automatic dn_bytes_t read_bytes(longint unsigned addr, int unsigned length);
    dn_bytes_t data;
    for (int unsigned i = 0; i < length; i++) begin
      data.push_back(peek(addr + i));
    end
    return data;
  endfunction

  function automatic void write32(longint unsigned addr, bit [31:0] value);
    for (int i = 0; i < 4; i++) begin
      poke(addr + i, value[8*i+:8]);
    end
  endfunction

  function automatic bit [31:0] read32(longint unsigned addr);
    bit [31:0] value;
    for (int i = 0; i < 4; i++) begin
      value[8*i+:8] = peek(addr + i);
    end
    return value;
  endfunction

  function automatic void write64(longint unsigned addr, bit [63:0] value);
    for (int i = 0; i < 8; i++) begin
      poke(addr + i, value[8*i+:8]);
    end
  endfunction

  function automatic bit [63:0] read64(longint unsigned addr);
    bit [63:0] value;
    for (int i = 0; i < 8; i++) begin
      value[8*i+:8] = peek(addr + i);
    end
    return value;
  endfunction

  function automatic line_t read_line(longint unsigned addr);
    longint unsigned line;
    line = addr >> LINE_SHIFT;
    return lines.exists(line) ? lines[line] : '0;
  endfunction

  function automatic void clear();
    lines.delete();
  endfunction

  // --------------------------------------------------------------------------
  // Checks and helpers
  // --------------------------------------------------------------------------
  function automatic void violation(string message);
    violations++;
    if (!expect_violations) begin
      $error("%m: %s", message);
    end
  endfunction

  function automatic bit in_error_range(longint unsigned addr, int unsigned len, bit is_write);
    longint unsigned last;
    last = addr + (len + 1) * DATA_BYTES - 1;
    foreach (error_ranges[i]) begin
      if ((is_write ? error_ranges[i].on_write : error_ranges[i].on_read) &&
          addr <= error_ranges[i].highest && last >= error_ranges[i].lowest) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // DECERR when the first range that a failing burst touches asks for it
  function automatic bit in_decode_range(longint unsigned addr, int unsigned len, bit is_write);
    longint unsigned last;
    last = addr + (len + 1) * DATA_BYTES - 1;
    foreach (error_ranges[i]) begin
      if ((is_write ? error_ranges[i].on_write : error_ranges[i].on_read) &&
          addr <= error_ranges[i].highest && last >= error_ranges[i].lowest) begin
        return error_ranges[i].decode;
      end
    end
    return 1'b0;
  endfunction

  function automatic void check_request(string channel, longint unsigned addr,
                                        int unsigned len, int unsigned size,
                                        logic [1:0] burst);
    if (len > MAX_LEN) begin
      violation($sformatf("%s length %0d beats over %0d", channel, len + 1, MAX_LEN + 1));
    end
    if (size != BEAT_SIZE) begin
      violation($sformatf("%s size %0d, expected %0d", channel, size, BEAT_SIZE));
    end
    if (burst != BURST_INCR) begin
      violation($sformatf("%s burst type %0d is not INCR", channel, burst));
    end
    if (addr % DATA_BYTES != 0) begin
      violation($sformatf("%s address %h not aligned to a beat", channel, addr));
    end
    if ((addr % BOUNDARY) + (len + 1) * DATA_BYTES > BOUNDARY) begin
      violation($sformatf("%s address %h length %0d crosses %0d bytes",
                          channel, addr, len + 1, BOUNDARY));
    end
  endfunction

  function automatic int unsigned read_delay_of(longint unsigned addr, int unsigned len);
    longint unsigned last;
    last = addr + (len + 1) * DATA_BYTES - 1;
    foreach (read_delays[i]) begin
      if (addr <= read_delays[i].highest && last >= read_delays[i].lowest) begin
        return read_delays[i].extra;
      end
    end
    return 0;
  endfunction

  function automatic longint unsigned draw_due(int unsigned latency);
    return cycle + latency + random.range(0, jitter);
  endfunction

  // --------------------------------------------------------------------------
  // Read address
  // --------------------------------------------------------------------------
  function automatic void take_read_request();
    burst_t burst;
    check_request("AR", s_axi_araddr, s_axi_arlen, s_axi_arsize, s_axi_arburst);
    if (read_busy.exists(s_axi_arid)) begin
      violation($sformatf("ARID %0d reused before its last beat", s_axi_arid));
    end
    burst.serial = read_serial++;
    burst.id     = s_axi_arid;
    burst.addr   = s_axi_araddr;
    burst.len    = (s_axi_arlen > MAX_LEN) ? MAX_LEN : s_axi_arlen;
    burst.beat   = 0;
    burst.due    = draw_due(read_latency + read_delay_of(burst.addr, burst.len));
    burst.error  = in_error_range(burst.addr, burst.len, 1'b0);
    burst.decode = in_decode_range(burst.addr, burst.len, 1'b0);
    read_queue.push_back(burst);
    read_busy[burst.id] = 1'b1;
    reads++;
    outstanding_reads++;
    if (outstanding_reads > max_outstanding_reads) begin
      max_outstanding_reads = outstanding_reads;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Read data
  // --------------------------------------------------------------------------
  function automatic int find_read(longint unsigned serial);
    foreach (read_queue[i]) begin
      if (read_queue[i].serial == serial) begin
        return i;
      end
    end
    return -1;
  endfunction

  function automatic void retire_read_beat();
    int index;
    index = find_read(r_serial);
    read_beats++;
    previous_serial = r_serial;
    previous_open   = (read_queue[index].beat != read_queue[index].len);
    if (read_queue[index].beat == read_queue[index].len) begin
      if (read_queue[index].serial != read_queue[0].serial) begin
        reordered_reads++;
      end
      if (read_queue[index].error) begin
        read_errors++;
      end
      read_busy.delete(read_queue[index].id);
      read_queue.delete(index);
      outstanding_reads--;
      r_locked = 1'b0;
    end else begin
      read_queue[index].beat++;
    end
  endfunction

  // Same-ID bursts stay in order, and without reordering only the oldest goes.
  function automatic int pick_read();
    int         candidates[$];
    bit         seen[int unsigned];
    int         index;

    if (r_locked) begin
      index = find_read(r_lock_serial);
      if (index >= 0) begin
        return index;
      end
    end
    if (read_queue.size() == 0) begin
      return -1;
    end
    if (!reorder) begin
      return (read_queue[0].due <= cycle) ? 0 : -1;
    end
    foreach (read_queue[i]) begin
      if (!seen.exists(read_queue[i].id)) begin
        seen[read_queue[i].id] = 1'b1;
        if (read_queue[i].due <= cycle) begin
          candidates.push_back(i);
        end
      end
    end
    if (candidates.size() == 0) begin
      return -1;
    end
    return candidates[random.below(candidates.size())];
  endfunction

  function automatic void present_read_beat(int index);
    burst_t          burst;
    longint unsigned addr;
    burst = read_queue[index];
    addr  = burst.addr + burst.beat * DATA_BYTES;
    if (previous_open && previous_serial != burst.serial) begin
      interleaved_beats++;
    end
    r_serial      = burst.serial;
    r_locked      = !interleave;
    r_lock_serial = burst.serial;
    s_axi_rvalid <= 1'b1;
    s_axi_rid    <= ID_WIDTH'(burst.id);
    s_axi_rdata  <= burst.error ? {DATA_BYTES{error_byte}} : read_line(addr);
    s_axi_rresp  <= !burst.error ? RESP_OKAY : burst.decode ? RESP_DECERR : RESP_SLVERR;
    s_axi_rlast  <= (burst.beat == burst.len);
  endfunction

  // --------------------------------------------------------------------------
  // Write address and data
  // --------------------------------------------------------------------------
  function automatic void take_write_request();
    burst_t burst;
    check_request("AW", s_axi_awaddr, s_axi_awlen, s_axi_awsize, s_axi_awburst);
    if (s_axi_awid != 0) begin
      violation($sformatf("AWID %0d is not 0", s_axi_awid));
    end
    burst.serial = write_serial++;
    burst.id     = s_axi_awid;
    burst.addr   = s_axi_awaddr;
    burst.len    = (s_axi_awlen > MAX_LEN) ? MAX_LEN : s_axi_awlen;
    burst.beat   = 0;
    burst.due    = 0;
    burst.error  = in_error_range(burst.addr, burst.len, 1'b1);
    burst.decode = in_decode_range(burst.addr, burst.len, 1'b1);
    write_queue.push_back(burst);
    writes++;
  endfunction

  function automatic void apply_write_beats();
    wbeat_t          beat;
    longint unsigned addr;
    response_t       response;
    while (write_queue.size() > 0 && wbeat_queue.size() > 0) begin
      beat = wbeat_queue.pop_front();
      addr = write_queue[0].addr + write_queue[0].beat * DATA_BYTES;
      if (beat.last != (write_queue[0].beat == write_queue[0].len)) begin
        violation($sformatf("WLAST %0d on beat %0d of a %0d-beat burst at %h",
                            beat.last, write_queue[0].beat, write_queue[0].len + 1,
                            write_queue[0].addr));
      end
      if (!write_queue[0].error) begin
        for (int lane = 0; lane < DATA_BYTES; lane++) begin
          if (beat.strb[lane]) begin
            poke(addr + lane, beat.data[8*lane+:8]);
          end
        end
      end
      write_beats++;
      if (write_queue[0].beat == write_queue[0].len) begin
        response.serial = write_queue[0].serial;
        response.id     = write_queue[0].id;
        response.due    = draw_due(write_latency);
        response.error  = write_queue[0].error;
        response.decode = write_queue[0].decode;
        b_queue.push_back(response);
        void'(write_queue.pop_front());
      end else begin
        write_queue[0].beat++;
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Write response
  // --------------------------------------------------------------------------
  function automatic int pick_response();
    bit seen[int unsigned];
    int candidates[$];
    foreach (b_queue[i]) begin
      if (!seen.exists(b_queue[i].id)) begin
        seen[b_queue[i].id] = 1'b1;
        if (b_queue[i].due <= cycle && (reorder || i == 0)) begin
          candidates.push_back(i);
        end
      end
    end
    if (candidates.size() == 0) begin
      return -1;
    end
    return candidates[random.below(candidates.size())];
  endfunction

  // --------------------------------------------------------------------------
  // Cycle
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    int index;

    if (rst) begin
      s_axi_awready <= 1'b0;
      s_axi_wready  <= 1'b0;
      s_axi_arready <= 1'b0;
      s_axi_bvalid  <= 1'b0;
      s_axi_bid     <= '0;
      s_axi_bresp   <= RESP_OKAY;
      s_axi_rvalid  <= 1'b0;
      s_axi_rid     <= '0;
      s_axi_rdata   <= '0;
      s_axi_rresp   <= RESP_OKAY;
      s_axi_rlast   <= 1'b0;
      read_queue         = {};
      write_queue        = {};
      wbeat_queue        = {};
      b_queue            = {};
      read_busy.delete();
      outstanding_reads  = 0;
      r_locked           = 1'b0;
      previous_open      = 1'b0;
    end else begin
      // requests
      if (s_axi_arvalid === 1'b1 && s_axi_arready) begin
        take_read_request();
      end
      if (s_axi_awvalid === 1'b1 && s_axi_awready) begin
        take_write_request();
      end
      if (s_axi_wvalid === 1'b1 && s_axi_wready) begin
        wbeat_t beat;
        for (int lane = 0; lane < DATA_BYTES; lane++) begin
          if (s_axi_wstrb[lane] && $isunknown(s_axi_wdata[8*lane+:8])) begin
            violation($sformatf("X in strobed W byte lane %0d", lane));
            break;
          end
        end
        beat.data = s_axi_wdata;
        beat.strb = s_axi_wstrb;
        beat.last = s_axi_wlast;
        wbeat_queue.push_back(beat);
      end
      apply_write_beats();

      // read data
      if (s_axi_rvalid && s_axi_rready === 1'b1) begin
        retire_read_beat();
      end
      if (!s_axi_rvalid || s_axi_rready === 1'b1) begin
        index = random.percent(r_valid_percent) ? pick_read() : -1;
        if (index >= 0) begin
          present_read_beat(index);
        end else begin
          s_axi_rvalid <= 1'b0;
        end
      end

      // write response
      if (s_axi_bvalid && s_axi_bready === 1'b1) begin
        index = -1;
        foreach (b_queue[i]) begin
          if (b_queue[i].serial == b_serial && index < 0) begin
            index = i;
          end
        end
        if (b_queue[index].error) begin
          write_errors++;
        end
        b_queue.delete(index);
      end
      if (!s_axi_bvalid || s_axi_bready === 1'b1) begin
        index = random.percent(b_valid_percent) ? pick_response() : -1;
        if (index >= 0) begin
          b_serial = b_queue[index].serial;
          s_axi_bvalid <= 1'b1;
          s_axi_bid    <= ID_WIDTH'(b_queue[index].id);
          s_axi_bresp  <= !b_queue[index].error ? RESP_OKAY :
                          b_queue[index].decode ? RESP_DECERR : RESP_SLVERR;
        end else begin
          s_axi_bvalid <= 1'b0;
        end
      end

      // readiness
      s_axi_arready <= random.percent(ar_ready_percent) && (outstanding_reads < read_limit);
      s_axi_awready <= random.percent(aw_ready_percent) && (write_queue.size() < AW_BUFFER);
      s_axi_wready  <= random.percent(w_ready_percent) && (wbeat_queue.size() < W_BUFFER);
    end
    cycle++;
  end

  // --------------------------------------------------------------------------
  // Protocol rules
  // --------------------------------------------------------------------------
  a_valid_known :
  assert property (@(posedge clk) disable iff (rst)
                   !$isunknown({s_axi_awvalid, s_axi_wvalid, s_axi_arvalid,
                                s_axi_bready, s_axi_rready}))
  else violation("X on a valid or ready input");

  a_ar_known :
  assert property (@(posedge clk) disable iff (rst)
                   s_axi_arvalid |-> !$isunknown({s_axi_arid, s_axi_araddr, s_axi_arlen,
                                                  s_axi_arsize, s_axi_arburst}))
  else violation("X on AR payload");

  a_aw_known :
  assert property (@(posedge clk) disable iff (rst)
                   s_axi_awvalid |-> !$isunknown({s_axi_awid, s_axi_awaddr, s_axi_awlen,
                                                  s_axi_awsize, s_axi_awburst}))
  else violation("X on AW payload");

  a_w_known :
  assert property (@(posedge clk) disable iff (rst)
                   s_axi_wvalid |-> !$isunknown({s_axi_wstrb, s_axi_wlast}))
  else violation("X on W strobes or last");

  a_ar_stable :
  assert property (@(posedge clk) disable iff (rst)
                   s_axi_arvalid && !s_axi_arready |=>
                   s_axi_arvalid && $stable({s_axi_arid, s_axi_araddr, s_axi_arlen,
                                             s_axi_arsize, s_axi_arburst}))
  else violation("AR dropped or changed before ready");

  a_aw_stable :
  assert property (@(posedge clk) disable iff (rst)
                   s_axi_awvalid && !s_axi_awready |=>
                   s_axi_awvalid && $stable({s_axi_awid, s_axi_awaddr, s_axi_awlen,
                                             s_axi_awsize, s_axi_awburst}))
  else violation("AW dropped or changed before ready");

  a_w_stable :
  assert property (@(posedge clk) disable iff (rst)
                   s_axi_wvalid && !s_axi_wready |=>
                   s_axi_wvalid && $stable({s_axi_wstrb, s_axi_wlast}))
  else violation("W dropped or changed before ready");

endmodule
