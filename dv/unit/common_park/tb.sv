// ----------------------------------------------------------------------------
// tb.sv
// Unit test of the per-key park lists
// ----------------------------------------------------------------------------
// verilator lint_off DECLFILENAME

// ============================================================================
// One park with its users, model and checks
// ============================================================================
module park_harness #(
    parameter int KEYS    = 16384,
    parameter int ENTRIES = 256,
    parameter int WIDTH   = 64
) (
    input  logic clk,
    input  logic rst,
    input  int   phase,
    output int   errors,
    output int   pushes
);

  localparam int KW = (KEYS > 1) ? $clog2(KEYS) : 1;
  localparam int EW = (ENTRIES > 1) ? $clog2(ENTRIES) : 1;
  localparam int KEY_POOL = 12;

  // Phases set by the top: random traffic, stream with a pop every cycle,
  // no pops so the pool fills
  localparam int PHASE_STREAM = 1;
  localparam int PHASE_FILL = 2;

  wire              init_done;
  logic             s_valid;
  wire              s_ready;
  logic [   KW-1:0] s_key;
  logic [WIDTH-1:0] s_data;
  wire  [   EW-1:0] s_entry;
  logic             head_drive;
  logic             pop_drive;
  wire              head_valid;
  logic [   KW-1:0] head_key;
  wire              head_rsp_valid;
  wire              head_rsp_empty;
  wire  [WIDTH-1:0] head_rsp_data;
  wire  [   EW-1:0] head_rsp_entry;
  wire              pop_valid;
  logic [   KW-1:0] pop_key;
  wire  [     EW:0] free_count;

  // Lookups and pops wait for init_done without a cycle lost
  assign head_valid = head_drive & init_done;
  assign pop_valid  = pop_drive & init_done;

  dn_park #(
      .KEYS   (KEYS),
      .ENTRIES(ENTRIES),
      .WIDTH  (WIDTH)
  ) dut (
      .clk           (clk),
      .rst           (rst),
      .init_done     (init_done),
      .s_valid       (s_valid),
      .s_ready       (s_ready),
      .s_key         (s_key),
      .s_data        (s_data),
      .s_entry       (s_entry),
      .head_valid    (head_valid),
      .head_key      (head_key),
      .head_rsp_valid(head_rsp_valid),
      .head_rsp_empty(head_rsp_empty),
      .head_rsp_data (head_rsp_data),
      .head_rsp_entry(head_rsp_entry),
      .pop_valid     (pop_valid),
      .pop_key       (pop_key),
      .free_count    (free_count),
      .head_flags    ()
  );

  // Model: entry numbers per key in order, data per entry, entries in use,
  // and the responses due
  typedef struct {
    int               due;
    bit               empty;
    int               entry;
    logic [WIDTH-1:0] data;
  } response_t;

  int                    lists        [    KEYS] [$];
  logic      [WIDTH-1:0] entry_data   [ ENTRIES];
  bit                    busy         [ ENTRIES];
  int                    key_pool     [KEY_POOL];
  response_t             due          [       $];
  int                    cycle;
  int                    total;
  int                    push_percent;
  int                    pop_percent;
  int                    head_percent;

  function automatic int pick_key();
    return key_pool[$urandom_range(KEY_POOL-1)];
  endfunction

  // A key with entries, preferring the one just pushed, or -1
  function automatic int pick_held_key(input int prefer);
    if (prefer >= 0 && lists[prefer].size() != 0) return prefer;
    for (int tries = 0; tries < 4; tries++) begin
      int key;
      key = pick_key();
      if (lists[key].size() != 0) return key;
    end
    foreach (key_pool[p]) begin
      if (lists[key_pool[p]].size() != 0) return key_pool[p];
    end
    return -1;
  endfunction

  initial begin
    errors       = 0;
    pushes       = 0;
    cycle        = 0;
    total        = 0;
    s_valid      = 1'b0;
    s_key        = '0;
    s_data       = '0;
    head_drive   = 1'b0;
    head_key     = '0;
    pop_drive    = 1'b0;
    pop_key      = '0;
    push_percent = 50;
    pop_percent  = 40;
    head_percent = 50;
    for (int p = 0; p < KEY_POOL; p++) key_pool[p] = $urandom_range(KEYS - 1);
    key_pool[0] = 0;
    key_pool[1] = KEYS - 1;
  end

  always begin
    int held_key;
    @(posedge clk);
    cycle++;

    // Response of a lookup two cycles back
    if (due.size() != 0 && due[0].due == cycle - 1) begin
      if (!head_rsp_valid || head_rsp_empty !== due[0].empty ||
          (!due[0].empty && (int'(head_rsp_entry) != due[0].entry ||
                             head_rsp_data !== due[0].data))) begin
        $error(
            "park %0d/%0d: response %b empty %b entry %0d data %0h, expected empty %b entry %0d data %0h",
            KEYS, ENTRIES, head_rsp_valid, head_rsp_empty, head_rsp_entry, head_rsp_data,
            due[0].empty, due[0].entry, due[0].data);
        errors++;
      end
      void'(due.pop_front());
    end else if (head_rsp_valid !== 1'b0 && !rst && cycle > 2) begin
      $error("park %0d/%0d: response without a lookup", KEYS, ENTRIES);
      errors++;
    end

    // Operations of the cycle that ends here, lookup first
    if (rst) begin
      foreach (lists[k]) lists[k].delete();
      foreach (busy[e]) busy[e] = 1'b0;
      total = 0;
      while (due.size() != 0 && due[$].due > cycle - 1) void'(due.pop_back());
    end else if (init_done) begin
      if (int'(free_count) != ENTRIES - total) begin
        $error("park %0d/%0d: free_count %0d, model %0d", KEYS, ENTRIES, free_count,
               ENTRIES - total);
        errors++;
      end
      if (head_valid) begin
        response_t response;
        response.due   = cycle + 1;
        response.empty = (lists[head_key].size() == 0);
        response.entry = response.empty ? 0 : lists[head_key][0];
        response.data  = response.empty ? '0 : entry_data[response.entry];
        due.push_back(response);
      end
      if (pop_valid) begin
        if (lists[pop_key].size() == 0) begin
          $error("park %0d/%0d: test popped an empty list", KEYS, ENTRIES);
          errors++;
        end else begin
          busy[lists[pop_key].pop_front()] = 1'b0;
          total--;
        end
      end
      if (s_valid && s_ready) begin
        if (busy[s_entry]) begin
          $error("park %0d/%0d: entry %0d handed out while in a list", KEYS, ENTRIES, s_entry);
          errors++;
        end
        busy[s_entry]       = 1'b1;
        entry_data[s_entry] = s_data;
        lists[s_key].push_back(int'(s_entry));
        total++;
        pushes++;
      end
    end else if (s_ready !== 1'b0) begin
      $error("park %0d/%0d: ready before init_done", KEYS, ENTRIES);
      errors++;
    end

    // Inputs of the next cycle
    case (phase)
      PHASE_STREAM: begin
        push_percent = 100;
        pop_percent  = 100;
        head_percent = 100;
      end
      PHASE_FILL: begin
        push_percent = 100;
        pop_percent  = 0;
        head_percent = 50;
      end
      default: begin
        if ($urandom_range(127) == 0) begin
          push_percent = $urandom_range(100);
          pop_percent  = $urandom_range(100);
          head_percent = $urandom_range(100);
        end
      end
    endcase

    if (rst || !s_valid || s_ready) begin
      s_valid <= rst || (int'($urandom_range(99)) < push_percent);
      s_key   <= KW'(pick_key());
      s_data  <= WIDTH'({$urandom, $urandom});
    end

    // Pops name a key with entries, often the key pushed in the same or the
    // previous cycle, so both hazards come up
    held_key = pick_held_key(($urandom_range(1) == 0) ? int'(s_key) : -1);
    if (!rst && held_key >= 0 && int'($urandom_range(99)) < pop_percent) begin
      pop_drive <= 1'b1;
      pop_key   <= KW'(held_key);
    end else begin
      pop_drive <= 1'b0;
    end
    head_drive <= (int'($urandom_range(99)) < head_percent);
    case ($urandom_range(
        2
    ))
      0: head_key <= s_key;
      1: head_key <= (held_key >= 0) ? KW'(held_key) : KW'(pick_key());
      default: head_key <= KW'(pick_key());
    endcase
  end

endmodule

// ============================================================================
// Top
// ============================================================================
module tb;

  localparam int CASES = 3;

  logic clk;
  logic rst;
  int phase;
  int errors[CASES];
  int pushes[CASES];
  int total_errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  park_harness #(
      .KEYS(16384),
      .ENTRIES(256),
      .WIDTH(64)
  ) case0 (
      .clk(clk),
      .rst(rst),
      .phase(phase),
      .errors(errors[0]),
      .pushes(pushes[0])
  );
  park_harness #(
      .KEYS(64),
      .ENTRIES(16),
      .WIDTH(8)
  ) case1 (
      .clk(clk),
      .rst(rst),
      .phase(phase),
      .errors(errors[1]),
      .pushes(pushes[1])
  );
  park_harness #(
      .KEYS(9),
      .ENTRIES(5),
      .WIDTH(32)
  ) case2 (
      .clk(clk),
      .rst(rst),
      .phase(phase),
      .errors(errors[2]),
      .pushes(pushes[2])
  );

  task automatic run_phase(input int next_phase, input int cycles);
    phase = next_phase;
    repeat (cycles) @(posedge clk);
  endtask

  task automatic pulse_reset(input int cycles);
    rst <= 1'b1;
    repeat (cycles) @(posedge clk);
    rst <= 1'b0;
  endtask

  // With a pop every cycle the pool never runs dry, so a push is taken
  // every cycle
  task automatic check_stream(input int cycles);
    int start_pushes[CASES];
    phase = 1;
    repeat (300) @(posedge clk);
    foreach (pushes[c]) start_pushes[c] = pushes[c];
    repeat (cycles) @(posedge clk);
    foreach (pushes[c]) begin
      if (c < 2 && pushes[c] - start_pushes[c] != cycles) begin
        $error("case %0d: %0d pushes in %0d open cycles", c, pushes[c] - start_pushes[c], cycles);
        total_errors++;
      end
    end
  endtask

  initial begin
    total_errors = 0;
    phase        = 0;
    rst          = 1'b1;
    repeat (3) @(posedge clk);
    rst <= 1'b0;

    run_phase(0, 4000);
    check_stream(400);
    run_phase(2, 400);
    run_phase(0, 3000);
    pulse_reset(1);
    run_phase(0, 3000);
    run_phase(2, 400);
    pulse_reset(2);
    run_phase(0, 3000);
    check_stream(400);

    foreach (errors[c]) total_errors += errors[c];
    if (total_errors != 0) begin
      $fatal(1, "%0d errors", total_errors);
    end
    $display("PASS %0d pushes", pushes.sum());
    $finish;
  end

endmodule
