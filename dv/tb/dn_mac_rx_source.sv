// ----------------------------------------------------------------------------
// dn_mac_rx_source.sv
// AXI4-Stream frame source with gaps and MAC errors
// ----------------------------------------------------------------------------
module dn_mac_rx_source
  import dn_tb_pkg::*;
#(
  parameter int              DATA_BYTES = 128,
  parameter longint unsigned SEED       = 1
) (
  input  wire                     clk,
  input  wire                     rst,
  output logic                    m_axis_tvalid,
  input  wire                     m_axis_tready,
  output logic [DATA_BYTES*8-1:0] m_axis_tdata,
  output logic [  DATA_BYTES-1:0] m_axis_tkeep,
  output logic                    m_axis_tlast,
  output logic                    m_axis_tuser
);

  // --------------------------------------------------------------------------
  // State and settings
  // --------------------------------------------------------------------------
  dn_rand          random = new(SEED);
  dn_frame         queue[$];
  longint unsigned flushed_frames = 0;
  longint unsigned cut_frames     = 0;

  int unsigned     gap_min        = 0;
  int unsigned     gap_max        = 0;
  int unsigned     bubble_percent = 0;

  longint unsigned cycle          = 0;
  longint unsigned frames_sent    = 0;
  longint unsigned bytes_sent     = 0;

  dn_frame         active;
  int unsigned     offset         = 0;
  int unsigned     gap_left       = 0;

  // --------------------------------------------------------------------------
  // User tasks
  // --------------------------------------------------------------------------
  function automatic void send(dn_bytes_t data, bit mac_error = 1'b0);
    dn_frame frame;
    if (data.size() == 0) begin
      $error("%m: empty frame not sent");
      return;
    end
    frame           = new();
    frame.data      = data;
    frame.mac_error = mac_error;
    queue.push_back(frame);
  endfunction

  function automatic void send_frame(dn_frame frame);
    send(frame.data, frame.mac_error);
  endfunction

  function automatic void set_gap(int unsigned minimum, int unsigned maximum);
    gap_min = minimum;
    gap_max = maximum;
  endfunction

  function automatic void set_bubbles(int unsigned percent);
    bubble_percent = percent;
  endfunction

  // Forgets the queued frames. A reset keeps them, as a MAC does for an
  // engine in reset, so a test that wants them gone empties the queue itself.
  function automatic void flush();
    flushed_frames += longint'(queue.size());
    queue = {};
  endfunction

  function automatic void reseed(longint unsigned seed);
    random.reseed(seed);
  endfunction

  function automatic bit idle();
    return (queue.size() == 0) && (active == null);
  endfunction

  task automatic wait_idle();
    while (!idle()) begin
      @(posedge clk);
    end
  endtask

  // --------------------------------------------------------------------------
  // Beat generation
  // --------------------------------------------------------------------------
  function automatic void drive_beat();
    int unsigned remaining;
    remaining = active.data.size() - offset;
    for (int lane = 0; lane < DATA_BYTES; lane++) begin
      m_axis_tdata[8*lane+:8] <= (lane < remaining) ? active.data[offset+lane] : 8'h00;
      m_axis_tkeep[lane]      <= (lane < remaining);
    end
    m_axis_tlast  <= (remaining <= DATA_BYTES);
    m_axis_tuser  <= (remaining <= DATA_BYTES) && active.mac_error;
    m_axis_tvalid <= 1'b1;
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      m_axis_tvalid <= 1'b0;
      m_axis_tdata  <= '0;
      m_axis_tkeep  <= '0;
      m_axis_tlast  <= 1'b0;
      m_axis_tuser  <= 1'b0;
      if (active != null) begin
        cut_frames++;
      end
      active = null;
      offset = 0;
    end else begin
      if (m_axis_tvalid && m_axis_tready === 1'b1) begin
        offset = offset + DATA_BYTES;
        if (offset >= active.data.size()) begin
          frames_sent++;
          bytes_sent += longint'(active.data.size());
          active   = null;
          offset   = 0;
          gap_left = random.range(gap_min, gap_max);
        end
      end

      if (!m_axis_tvalid || m_axis_tready === 1'b1) begin
        if (active == null && gap_left > 0) begin
          gap_left--;
        end else if (active == null && queue.size() > 0) begin
          active = queue.pop_front();
          offset = 0;
        end

        if (active != null && !random.percent(bubble_percent)) begin
          drive_beat();
        end else begin
          m_axis_tvalid <= 1'b0;
        end
      end
    end
    cycle++;
  end

  a_ready_known :
  assert property (@(posedge clk) disable iff (rst) !$isunknown(m_axis_tready))
  else $error("%m: X on tready");

endmodule
