// ----------------------------------------------------------------------------
// dn_mac_tx_sink.sv
// AXI4-Stream frame sink with backpressure and capture
// ----------------------------------------------------------------------------
module dn_mac_tx_sink
  import dn_tb_pkg::*;
#(
  parameter int              DATA_BYTES = 128,
  parameter longint unsigned SEED       = 1
) (
  input  wire                    clk,
  input  wire                    rst,
  input  wire                    s_axis_tvalid,
  output logic                   s_axis_tready,
  input  wire [DATA_BYTES*8-1:0] s_axis_tdata,
  input  wire [  DATA_BYTES-1:0] s_axis_tkeep,
  input  wire                    s_axis_tlast
);

  import "DPI-C" function int dn_pcap_open(input string path);
  import "DPI-C" function int dn_pcap_byte(input int handle, input int value);
  import "DPI-C" function int dn_pcap_frame(input int handle, input int seconds, input int microseconds);
  import "DPI-C" function int dn_pcap_close(input int handle);

  localparam longint unsigned CYCLES_PER_US = 320;
  localparam longint unsigned US_PER_SECOND = 1000000;

  // --------------------------------------------------------------------------
  // State and settings
  // --------------------------------------------------------------------------
  dn_rand          random = new(SEED);
  dn_frame         frames[$];
  bit              keep_frames      = 1;

  dn_bp_mode_e     bp_mode          = DN_BP_NONE;
  int unsigned     ready_percent    = 100;
  int unsigned     burst_on_min     = 1;
  int unsigned     burst_on_max     = 1;
  int unsigned     burst_off_min    = 0;
  int unsigned     burst_off_max    = 0;
  int unsigned     rate_millibytes  = DATA_BYTES * 1000;

  longint unsigned cycle            = 0;
  longint unsigned frame_count      = 0;
  longint unsigned byte_count       = 0;
  longint unsigned beat_count       = 0;
  longint unsigned error_count      = 0;

  longint unsigned window_start     = 0;
  longint unsigned window_bytes     = 0;
  longint unsigned window_frames    = 0;

  int              pcap_handle      = -1;

  dn_bytes_t       current;
  longint unsigned current_first    = 0;
  bit              burst_ready      = 1;
  int unsigned     burst_left       = 0;

  // Set while the sending engine alone is in reset. The sink then takes no
  // beat and drops the frame it was taking, as a MAC drops a frame cut
  // without tlast.
  bit              sender_reset     = 1'b0;
  longint unsigned cut_frames       = 0;
  longint          rate_credit      = 0;

  // --------------------------------------------------------------------------
  // Settings tasks
  // --------------------------------------------------------------------------
  function automatic void set_backpressure_none();
    bp_mode = DN_BP_NONE;
  endfunction

  function automatic void set_backpressure_random(int unsigned percent_ready);
    bp_mode       = DN_BP_RANDOM;
    ready_percent = percent_ready;
  endfunction

  function automatic void set_backpressure_burst(int unsigned on_min, int unsigned on_max,
                                                 int unsigned off_min, int unsigned off_max);
    bp_mode       = DN_BP_BURST;
    burst_on_min  = on_min;
    burst_on_max  = on_max;
    burst_off_min = off_min;
    burst_off_max = off_max;
    burst_left    = 0;
  endfunction

  // Accepts on average millibytes / 1000 bytes a cycle (78125 for 200 Gb/s).
  function automatic void set_backpressure_rate(int unsigned millibytes);
    bp_mode         = DN_BP_RATE;
    rate_millibytes = millibytes;
    rate_credit     = 0;
  endfunction

  function automatic void reseed(longint unsigned seed);
    random.reseed(seed);
  endfunction

  // --------------------------------------------------------------------------
  // Capture access
  // --------------------------------------------------------------------------
  function automatic int unsigned pending();
    return frames.size();
  endfunction

  task automatic wait_frames(longint unsigned count);
    while (frame_count < count) begin
      @(posedge clk);
    end
  endtask

  task automatic pop_frame(output dn_frame frame);
    while (frames.size() == 0) begin
      @(posedge clk);
    end
    frame = frames.pop_front();
  endtask

  // --------------------------------------------------------------------------
  // Throughput window
  // --------------------------------------------------------------------------
  function automatic void window_begin();
    window_start  = cycle;
    window_bytes  = 0;
    window_frames = 0;
  endfunction

  function automatic longint unsigned window_cycles();
    return cycle - window_start;
  endfunction

  function automatic real window_rate();
    if (cycle == window_start) begin
      return 0.0;
    end
    return real'(window_bytes) / real'(cycle - window_start);
  endfunction

  // --------------------------------------------------------------------------
  // Pcap output
  // --------------------------------------------------------------------------
  function automatic void open_pcap(string path);
    if (pcap_handle >= 0) begin
      close_pcap();
    end
    pcap_handle = dn_pcap_open(path);
    if (pcap_handle < 0) begin
      $error("%m: cannot open pcap file %s", path);
    end
  endfunction

  function automatic void close_pcap();
    if (pcap_handle >= 0) begin
      if (dn_pcap_close(pcap_handle) != 0) begin
        $error("%m: pcap file close failed");
      end
      pcap_handle = -1;
    end
  endfunction

  function automatic void write_pcap(dn_bytes_t data, longint unsigned first);
    longint unsigned microseconds;
    int              status;
    microseconds = first / CYCLES_PER_US;
    status       = 0;
    foreach (data[i]) begin
      status = status | dn_pcap_byte(pcap_handle, int'(data[i]));
    end
    status = status | dn_pcap_frame(pcap_handle,
                                    int'(microseconds / US_PER_SECOND),
                                    int'(microseconds % US_PER_SECOND));
    if (status != 0) begin
      $error("%m: pcap write failed");
    end
  endfunction

  // --------------------------------------------------------------------------
  // Ready generation
  // --------------------------------------------------------------------------
  function automatic bit draw_ready(bit beat_taken, int unsigned beat_bytes);
    case (bp_mode)
      DN_BP_RANDOM: return random.percent(ready_percent);

      DN_BP_BURST: begin
        if (burst_left == 0) begin
          burst_ready = !burst_ready;
          burst_left  = burst_ready ? random.range(burst_on_min, burst_on_max)
                                    : random.range(burst_off_min, burst_off_max);
          if (burst_left == 0) begin
            burst_ready = !burst_ready;
            burst_left  = burst_ready ? random.range(burst_on_min, burst_on_max)
                                      : random.range(burst_off_min, burst_off_max);
          end
        end
        burst_left = burst_left - 1;
        return burst_ready;
      end

      DN_BP_RATE: begin
        if (beat_taken) begin
          rate_credit = rate_credit - longint'(beat_bytes) * 1000;
        end
        rate_credit = rate_credit + longint'(rate_millibytes);
        if (rate_credit > longint'(DATA_BYTES) * 1000) begin
          rate_credit = longint'(DATA_BYTES) * 1000;
        end
        return rate_credit > 0;
      end

      default: return 1'b1;
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Beat capture
  // --------------------------------------------------------------------------
  function automatic int unsigned keep_count(logic [DATA_BYTES-1:0] keep);
    int unsigned count;
    count = 0;
    for (int lane = 0; lane < DATA_BYTES; lane++) begin
      if (keep[lane] === 1'b1) begin
        count = lane + 1;
      end
    end
    return count;
  endfunction

  function automatic bit keep_contiguous(logic [DATA_BYTES-1:0] keep);
    logic [DATA_BYTES-1:0] plus_one;
    plus_one = keep + 1'b1;
    return (keep != '0) && ((keep & plus_one) == '0);
  endfunction

  function automatic int unsigned take_beat();
    int unsigned lanes;
    dn_frame     frame;

    if ($isunknown(s_axis_tkeep) || $isunknown(s_axis_tlast)) begin
      $error("%m: X on tkeep or tlast in a beat");
      error_count++;
      return 0;
    end
    if (!keep_contiguous(s_axis_tkeep)) begin
      $error("%m: tkeep %h not contiguous from lane 0", s_axis_tkeep);
      error_count++;
    end
    if (!s_axis_tlast && !(&s_axis_tkeep)) begin
      $error("%m: partial tkeep on a beat without tlast");
      error_count++;
    end

    lanes = keep_count(s_axis_tkeep);
    if (current.size() == 0) begin
      current_first = cycle;
    end
    for (int lane = 0; lane < DATA_BYTES; lane++) begin
      if (lane < lanes) begin
        if ($isunknown(s_axis_tdata[8*lane+:8])) begin
          $error("%m: X in byte %0d of frame %0d", current.size(), frame_count);
          error_count++;
        end
        current.push_back(byte'(s_axis_tdata[8*lane+:8]));
      end
    end
    beat_count++;
    byte_count   += longint'(lanes);
    window_bytes += longint'(lanes);

    if (s_axis_tlast) begin
      frame             = new();
      frame.data        = current;
      frame.first_cycle = current_first;
      frame.last_cycle  = cycle;
      frame.number      = int'(frame_count);
      if (pcap_handle >= 0) begin
        write_pcap(current, current_first);
      end
      if (keep_frames) begin
        frames.push_back(frame);
      end
      frame_count++;
      window_frames++;
      current = {};
    end
    return lanes;
  endfunction

  always @(posedge clk) begin
    bit          taken;
    int unsigned lanes;

    taken = 1'b0;
    lanes = 0;
    if (rst) begin
      s_axis_tready <= 1'b0;
      current = {};
    end else if (sender_reset) begin
      s_axis_tready <= 1'b0;
      if (current.size() != 0) begin
        cut_frames++;
      end
      current = {};
    end else begin
      if (s_axis_tvalid === 1'b1 && s_axis_tready) begin
        taken = 1'b1;
        lanes = take_beat();
      end
      s_axis_tready <= draw_ready(taken, lanes);
    end
    cycle++;
  end

  // --------------------------------------------------------------------------
  // Stream rules
  // --------------------------------------------------------------------------
  a_valid_known :
  assert property (@(posedge clk) disable iff (rst || sender_reset) !$isunknown(s_axis_tvalid))
  else $error("%m: X on tvalid");

  a_valid_held :
  assert property (@(posedge clk) disable iff (rst || sender_reset)
                   s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid)
  else $error("%m: tvalid dropped before tready");

  // Lanes outside tkeep may hold X, so only kept lanes are compared.
  logic [DATA_BYTES*8-1:0] kept_data;

  always_comb begin
    for (int lane = 0; lane < DATA_BYTES; lane++) begin
      kept_data[8*lane+:8] = s_axis_tkeep[lane] ? s_axis_tdata[8*lane+:8] : 8'h00;
    end
  end

  a_beat_stable :
  assert property (@(posedge clk) disable iff (rst || sender_reset)
                   s_axis_tvalid && !s_axis_tready |=>
                   $stable(s_axis_tkeep) && $stable(s_axis_tlast) && $stable(kept_data))
  else $error("%m: beat changed while stalled");

  final begin
    close_pcap();
  end

endmodule
