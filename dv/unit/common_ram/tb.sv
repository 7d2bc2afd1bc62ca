// ----------------------------------------------------------------------------
// tb.sv
// Unit test of the RAM wrappers
// ----------------------------------------------------------------------------
// The same test runs on flops and, with DN_ASAP7_MACROS, on macro tiles. The
// wrappers have no reset, so none is applied.
// verilator lint_off DECLFILENAME

// ============================================================================
// Single-port wrapper
// ============================================================================
module sp_harness #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 64
) (
    input  logic clk,
    output int   errors,
    output int   reads
);

  localparam int AW = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic             en;
  logic             we;
  logic [   AW-1:0] addr;
  logic [WIDTH-1:0] wdata;
  wire  [WIDTH-1:0] rdata;

  dn_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  logic [WIDTH-1:0] model      [int];
  logic             check_next;
  logic [WIDTH-1:0] expected;
  int               span;

  initial begin
    errors     = 0;
    reads      = 0;
    en         = 1'b0;
    we         = 1'b0;
    addr       = '0;
    wdata      = '0;
    check_next = 1'b0;
    span       = DEPTH;
  end

  always begin
    @(posedge clk);

    if (check_next) begin
      if (rdata !== expected) begin
        $error("sp %0dx%0d: read %0h, expected %0h", DEPTH, WIDTH, rdata, expected);
        errors++;
      end
      reads++;
    end
    check_next = 1'b0;
    if (en && we) begin
      model[int'(addr)] = wdata;
    end else if (en && model.exists(int'(addr))) begin
      expected   = model[int'(addr)];
      check_next = 1'b1;
    end

    // Narrow address windows now and then, so reads find written words
    if ($urandom_range(255) == 0) span = ($urandom_range(1) == 0) ? DEPTH : $urandom_range(1, 8);
    en    <= ($urandom_range(3) != 0);
    we    <= ($urandom_range(1) == 0);
    addr  <= AW'($urandom_range(span - 1));
    wdata <= WIDTH'({$urandom, $urandom, $urandom, $urandom});
  end

endmodule

// ============================================================================
// One-read one-write wrapper
// ============================================================================
module rf_harness #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 64
) (
    input  logic clk,
    output int   errors,
    output int   reads
);

  localparam int AW = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic             wr_en;
  logic [   AW-1:0] wr_addr;
  logic [WIDTH-1:0] wr_data;
  logic             rd_en;
  logic [   AW-1:0] rd_addr;
  wire  [WIDTH-1:0] rd_data;

  dn_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  logic [WIDTH-1:0] model      [int];
  logic             check_next;
  logic             read_known;
  logic [WIDTH-1:0] expected;
  int               span;

  initial begin
    errors     = 0;
    reads      = 0;
    wr_en      = 1'b0;
    wr_addr    = '0;
    wr_data    = '0;
    rd_en      = 1'b0;
    rd_addr    = '0;
    check_next = 1'b0;
    read_known = 1'b0;
    span       = DEPTH;
  end

  always begin
    @(posedge clk);

    if (check_next) begin
      if (rd_data !== expected) begin
        $error("1r1w %0dx%0d: read %0h, expected %0h", DEPTH, WIDTH, rd_data, expected);
        errors++;
      end
      reads++;
    end
    read_known = rd_en && model.exists(int'(rd_addr));
    if (read_known) expected = model[int'(rd_addr)];
    check_next = read_known;

    // A read of the address written in the same cycle returns the old word
    if (wr_en) begin
      model[int'(wr_addr)] = wr_data;
    end

    if ($urandom_range(255) == 0) span = ($urandom_range(1) == 0) ? DEPTH : $urandom_range(1, 4);
    wr_en   <= ($urandom_range(1) == 0);
    wr_addr <= AW'($urandom_range(span - 1));
    wr_data <= WIDTH'({$urandom, $urandom, $urandom, $urandom});
    rd_en   <= ($urandom_range(2) != 0);
    rd_addr <= AW'($urandom_range(span - 1));
  end

endmodule

// ============================================================================
// Top
// ============================================================================
module tb;

  localparam int CASES = 10;

  logic clk;
  int errors[CASES];
  int reads[CASES];
  int total_errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  sp_harness #(
      .DEPTH(16),
      .WIDTH(8)
  ) case0 (
      .clk(clk),
      .errors(errors[0]),
      .reads(reads[0])
  );
  sp_harness #(
      .DEPTH(256),
      .WIDTH(64)
  ) case1 (
      .clk(clk),
      .errors(errors[1]),
      .reads(reads[1])
  );
  sp_harness #(
      .DEPTH(300),
      .WIDTH(70)
  ) case2 (
      .clk(clk),
      .errors(errors[2]),
      .reads(reads[2])
  );
  sp_harness #(
      .DEPTH(4096),
      .WIDTH(16)
  ) case3 (
      .clk(clk),
      .errors(errors[3]),
      .reads(reads[3])
  );
  sp_harness #(
      .DEPTH(512),
      .WIDTH(1024)
  ) case4 (
      .clk(clk),
      .errors(errors[4]),
      .reads(reads[4])
  );
  rf_harness #(
      .DEPTH(16),
      .WIDTH(8)
  ) case5 (
      .clk(clk),
      .errors(errors[5]),
      .reads(reads[5])
  );
  rf_harness #(
      .DEPTH(128),
      .WIDTH(128)
  ) case6 (
      .clk(clk),
      .errors(errors[6]),
      .reads(reads[6])
  );
  rf_harness #(
      .DEPTH(300),
      .WIDTH(70)
  ) case7 (
      .clk(clk),
      .errors(errors[7]),
      .reads(reads[7])
  );
  rf_harness #(
      .DEPTH(512),
      .WIDTH(9)
  ) case8 (
      .clk(clk),
      .errors(errors[8]),
      .reads(reads[8])
  );
  rf_harness #(
      .DEPTH(33),
      .WIDTH(46)
  ) case9 (
      .clk(clk),
      .errors(errors[9]),
      .reads(reads[9])
  );

  initial begin
    total_errors = 0;
    repeat (20000) @(posedge clk);
    foreach (errors[c]) begin
      total_errors += errors[c];
      if (reads[c] < 1000) begin
        $error("case %0d: only %0d reads checked", c, reads[c]);
        total_errors++;
      end
    end
    if (total_errors != 0) begin
      $fatal(1, "%0d errors", total_errors);
    end
    $display("PASS %0d reads", reads.sum());
    $finish;
  end

endmodule
