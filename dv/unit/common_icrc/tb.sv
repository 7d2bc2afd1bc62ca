// ----------------------------------------------------------------------------
// tb.sv
// Unit test of the parallel ICRC
// ----------------------------------------------------------------------------
module tb;

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam int LATENCY = 4;
  localparam int LANES = 128;
  localparam int RANDOM_FRAMES = 400;
  localparam int MAX_FRAME = 4200;
  localparam int RESETS = 3;

  // Masked RoCEv2 pseudo-frame (IPv4, SEND only, 16 payload bytes) and its
  // ICRC as given by Python's zlib.crc32 when the test was written
  localparam logic [511:0] KNOWN_FRAME = {
    128'hffffffffffffffff45ff003c04d24000,
    128'hff11ffff0a0000010a000002c00012b7,
    128'h0028ffff0440ffffff00001180000100,
    128'h000102030405060708090a0b0c0d0e0f
  };
  localparam logic [31:0] KNOWN_CRC = 32'h21e480a8;

  // ==========================================================================
  // Design under test
  // ==========================================================================
  logic          clk;
  logic          rst;
  logic          s_valid;
  logic          s_sop;
  logic          s_eop;
  logic [1023:0] s_data;
  logic [ 127:0] s_keep;
  wire           m_valid;
  wire  [  31:0] m_crc;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  dn_icrc dut (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_valid),
      .s_sop  (s_sop),
      .s_eop  (s_eop),
      .s_data (s_data),
      .s_keep (s_keep),
      .m_valid(m_valid),
      .m_crc  (m_crc)
  );

  // ==========================================================================
  // Reference CRC, bit at a time
  // ==========================================================================
  function automatic logic [31:0] crc32_reference(input byte unsigned frame[$]);
    logic [31:0] state;
    state = 32'hffffffff;
    foreach (frame[n]) begin
      state = state ^ {24'd0, frame[n]};
      for (int b = 0; b < 8; b++) begin
        state = state[0] ? ((state >> 1) ^ 32'hedb88320) : (state >> 1);
      end
    end
    return ~state;
  endfunction

  // ==========================================================================
  // Beat queue and expected results
  // ==========================================================================
  typedef struct {
    logic          valid;
    logic          sop;
    logic          eop;
    logic [1023:0] data;
    logic [127:0]  keep;
    logic [31:0]   crc;
  } beat_t;

  beat_t        beats          [$];
  int           due            [$];
  logic  [31:0] due_crc        [$];
  int           cycle;
  int           errors;
  int           frames_checked;
  int           frames_sent;

  // Split a frame into beats starting at lane lead, with random idle beats
  task automatic queue_frame(input byte unsigned frame[$], input int lead, input int gap_percent,
                             input bit at_front);
    beat_t        beat;
    beat_t        framed   [$];
    int           lane;
    int           position;
    logic  [31:0] crc;
    crc      = crc32_reference(frame);
    lane     = lead;
    position = 0;
    beat.sop = 1'b1;
    while (position < frame.size()) begin
      beat.valid = 1'b1;
      beat.data  = '0;
      beat.keep  = '0;
      for (int l = 0; l < LANES; l++) begin
        beat.data[l*8+:8] = 8'($urandom);
      end
      while (lane < LANES && position < frame.size()) begin
        beat.data[lane*8+:8] = frame[position];
        beat.keep[lane]      = 1'b1;
        lane++;
        position++;
      end
      beat.eop = (position == frame.size());
      beat.crc = crc;
      framed.push_back(beat);
      beat.sop = 1'b0;
      lane     = 0;
      while (int'($urandom_range(
          99
      )) < gap_percent) begin
        beat_t idle;
        idle       = beat;
        idle.valid = 1'b0;
        framed.push_back(idle);
      end
    end
    if (at_front) begin
      for (int n = framed.size() - 1; n >= 0; n--) beats.push_front(framed[n]);
    end else begin
      foreach (framed[n]) beats.push_back(framed[n]);
    end
    frames_sent++;
  endtask

  task automatic queue_random_frame();
    byte unsigned frame  [$];
    int           length;
    int           lead;
    case ($urandom_range(
        3
    ))
      0: length = $urandom_range(1, 8);
      1: length = $urandom_range(1, 300);
      default: length = $urandom_range(1, MAX_FRAME);
    endcase
    for (int n = 0; n < length; n++) begin
      frame.push_back(8'($urandom));
    end
    lead = ($urandom_range(1) == 0) ? 0 : $urandom_range(LANES - 1);
    queue_frame(frame, lead, ($urandom_range(3) == 0) ? 30 : 0, 1'b0);
  endtask

  task automatic queue_known_frame(input int lead, input bit at_front);
    byte unsigned frame[$];
    for (int n = 0; n < 64; n++) begin
      frame.push_back(KNOWN_FRAME[511-8*n-:8]);
    end
    if (crc32_reference(frame) !== KNOWN_CRC) begin
      $error("reference CRC of the known frame is %08x, expected %08x", crc32_reference(frame),
             KNOWN_CRC);
      errors++;
    end
    queue_frame(frame, lead, 0, at_front);
  endtask

  // ==========================================================================
  // Checks
  // ==========================================================================
  task automatic check_cycle(input int observed);
    if (due.size() != 0 && due[0] == observed) begin
      if (!m_valid) begin
        $error("cycle %0d: no result, expected %08x", observed, due_crc[0]);
        errors++;
      end else if (m_crc !== due_crc[0]) begin
        $error("cycle %0d: CRC %08x, expected %08x", observed, m_crc, due_crc[0]);
        errors++;
      end else begin
        frames_checked++;
      end
      void'(due.pop_front());
      void'(due_crc.pop_front());
    end else if (m_valid !== 1'b0) begin
      $error("cycle %0d: unexpected result %08x", observed, m_crc);
      errors++;
    end
  endtask

  // ==========================================================================
  // Drive and check, one step per rising edge
  // ==========================================================================
  // Outputs read at an edge are those of the cycle that it ends, and inputs
  // set there belong to the next cycle. A reset cuts the frame in flight and
  // drops every result not yet out, and the known frame follows in the first
  // cycle after it.
  int reset_left;
  int reset_points [RESETS];
  bit reset_driven;

  initial begin
    errors         = 0;
    frames_checked = 0;
    frames_sent    = 0;
    cycle          = 0;
    for (int r = 0; r < RESETS; r++) begin
      reset_points[r] = 800 + r * 1100 + $urandom_range(300);
    end

    queue_known_frame(0, 1'b0);
    queue_known_frame(100, 1'b0);
    queue_known_frame(127, 1'b0);
    for (int f = 0; f < RANDOM_FRAMES; f++) begin
      queue_random_frame();
    end

    rst          = 1'b1;
    reset_driven = 1'b1;
    reset_left   = 4;
    s_valid      = 1'b0;
    s_sop        = 1'b0;
    s_eop        = 1'b0;
    s_data       = '0;
    s_keep       = '0;

    while (beats.size() != 0 || due.size() != 0 || reset_left != 0) begin
      @(posedge clk);
      cycle++;
      if (cycle > 1) check_cycle(cycle - 1);
      if (reset_driven) begin
        while (due.size() != 0 && due[$] > cycle - 1) begin
          void'(due.pop_back());
          void'(due_crc.pop_back());
        end
      end

      foreach (reset_points[r]) begin
        if (cycle == reset_points[r]) begin
          reset_left = $urandom_range(1, 4);
          while (beats.size() != 0 && !(beats[0].valid && beats[0].sop)) begin
            void'(beats.pop_front());
          end
          queue_known_frame(3, 1'b1);
        end
      end

      if (reset_left != 0) begin
        reset_left--;
        reset_driven = 1'b1;
        rst     <= 1'b1;
        s_valid <= 1'b0;
      end else begin
        reset_driven = 1'b0;
        rst <= 1'b0;
        if (beats.size() != 0) begin
          beat_t beat;
          beat = beats.pop_front();
          s_valid <= beat.valid;
          s_sop   <= beat.sop;
          s_eop   <= beat.eop;
          s_data  <= beat.data;
          s_keep  <= beat.keep;
          if (beat.valid && beat.eop) begin
            due.push_back(cycle + LATENCY);
            due_crc.push_back(beat.crc);
          end
        end else begin
          s_valid <= 1'b0;
        end
      end
    end

    if (frames_checked < RANDOM_FRAMES / 2) begin
      $error("only %0d of %0d frames checked", frames_checked, frames_sent);
      errors++;
    end
    if (errors != 0) begin
      $fatal(1, "%0d errors", errors);
    end
    $display("PASS %0d frames checked of %0d sent", frames_checked, frames_sent);
    $finish;
  end

endmodule
