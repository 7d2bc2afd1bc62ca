// ----------------------------------------------------------------------------
// tb.sv
// Unit test of the packet plan pipeline
// ----------------------------------------------------------------------------
`include "dn_defs.vh"
`include "dn_sched_defs.vh"

module tb;
  import dn_tb_pkg::*;

  localparam int PLANS = 4000;

  // ==========================================================================
  // Design under test
  // ==========================================================================
  logic                         clk;
  logic                         rst;
  logic                         in_valid;
  logic [                  3:0] in_ctx;
  logic [        `DN_WQE_W-1:0] in_body;
  logic [                 31:0] in_offset;
  logic [                  2:0] in_pmtu;
  wire                          out_valid;
  wire  [                  3:0] out_ctx;
  wire  [                  1:0] out_kind;
  wire  [                  7:0] out_error;
  wire  [                 31:0] out_total;
  wire  [                 12:0] out_pay;
  wire                          out_last;
  wire  [        `DN_PSN_W-1:0] out_span;
  wire  [        `DN_PSN_W-1:0] out_wqe_span;
  wire  [                 31:0] out_new_offset;
  wire  [                  7:0] out_opcode;
  wire  [                  2:0] out_pieces;
  wire  [`DN_SPIECE_W*4-1:0]    out_piece;
  wire  [                  4:0] out_cells;
  wire  [                  3:0] out_check;
  wire                          out_check_write;
  wire  [`DN_WQE_SGE_W*4-1:0]   out_check_sge;

  dn_sched_plan #(
      .CTX_W(4)
  ) dut (
      .clk           (clk),
      .rst           (rst),
      .in_valid      (in_valid),
      .in_ctx        (in_ctx),
      .in_body       (in_body),
      .in_offset     (in_offset),
      .in_pmtu       (in_pmtu),
      .out_valid     (out_valid),
      .out_ctx       (out_ctx),
      .out_kind      (out_kind),
      .out_error     (out_error),
      .out_total     (out_total),
      .out_pay       (out_pay),
      .out_last      (out_last),
      .out_span      (out_span),
      .out_wqe_span  (out_wqe_span),
      .out_new_offset(out_new_offset),
      .out_opcode    (out_opcode),
      .out_pieces    (out_pieces),
      .out_piece     (out_piece),
      .out_cells     (out_cells),
      .out_check     (out_check),
      .out_check_write(out_check_write),
      .out_check_sge (out_check_sge)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ==========================================================================
  // Reference model
  // ==========================================================================
  typedef struct {
    int unsigned ctx;
    int unsigned kind;
    int unsigned error;
    bit [31:0]   total;
    int unsigned pay;
    bit          last;
    int unsigned span;
    int unsigned wqe_span;
    bit [31:0]   new_offset;
    int unsigned opcode;
    int unsigned pieces;
    longint unsigned va [4];
    int unsigned len [4];
    int unsigned row [4];
    int unsigned key [4];
    int unsigned cells;
    bit [3:0]    check;
    bit          check_write;
    bit [127:0]  sge [4];
  } plan_t;

  dn_rand rng;
  plan_t  expected[$];
  bit    second_row;
  int    errors;
  int    checked;
  int    kinds [4];

  function automatic int unsigned ceil_div(bit [31:0] value, int unsigned unit);
    return int'((longint'(value) + unit - 1) / unit);
  endfunction

  function automatic plan_t model(int unsigned ctx, logic [`DN_WQE_W-1:0] body,
                                  bit [31:0] offset, int unsigned pmtu);
    plan_t       p;
    int unsigned sges;
    int unsigned mtu;
    bit [31:0]   remaining;
    bit [31:0]   from;
    bit [31:0]   upto;
    bit [31:0]   start;
    bit          fetch;
    bit          atomic;
    bit          send;
    bit          imm;
    int unsigned rows;
    int unsigned first_row;
    int unsigned lead;

    int unsigned op;
    p.ctx    = ctx;
    op       = int'(body[7:0]);
    sges     = (body[23:16] > 4) ? 4 : int'(body[23:16]);
    mtu      = 1 << (pmtu + 7);
    fetch    = (op == `DN_WOP_READ) || (op == `DN_WOP_CMP_SWAP) || (op == `DN_WOP_FETCH_ADD);
    atomic   = (op == `DN_WOP_CMP_SWAP) || (op == `DN_WOP_FETCH_ADD);
    send     = (op == `DN_WOP_SEND) || (op == `DN_WOP_SEND_IMM);
    imm      = (op == `DN_WOP_SEND_IMM) || (op == `DN_WOP_WRITE_IMM);
    p.total  = 0;
    for (int s = 0; s < sges; s++) p.total += body[512+128*s+64+:32];
    remaining = p.total - offset;

    // length, PSNs and offset
    if (fetch) begin
      p.pay  = 0;
      p.last = 1;
    end else begin
      p.pay  = (remaining > mtu) ? mtu : int'(remaining);
      p.last = (remaining <= mtu);
    end
    p.wqe_span   = atomic ? 1 : ((p.total == 0) ? 1 : ceil_div(p.total, mtu));
    p.span       = !fetch ? 1 : atomic ? 1 : ((remaining == 0) ? 1 : ceil_div(remaining, mtu));
    p.new_offset = fetch ? 0 : offset + p.pay;

    // opcode
    if (op == `DN_WOP_READ) p.opcode = `DN_OP_READ_REQ;
    else if (op == `DN_WOP_CMP_SWAP) p.opcode = `DN_OP_CMP_SWAP;
    else if (op == `DN_WOP_FETCH_ADD) p.opcode = `DN_OP_FETCH_ADD;
    else if (offset == 0 && p.last)
      p.opcode = send ? (imm ? `DN_OP_SEND_ONLY_IMM : `DN_OP_SEND_ONLY) :
                        (imm ? `DN_OP_WRITE_ONLY_IMM : `DN_OP_WRITE_ONLY);
    else if (offset == 0) p.opcode = send ? `DN_OP_SEND_FIRST : `DN_OP_WRITE_FIRST;
    else if (p.last)
      p.opcode = send ? (imm ? `DN_OP_SEND_LAST_IMM : `DN_OP_SEND_LAST) :
                        (imm ? `DN_OP_WRITE_LAST_IMM : `DN_OP_WRITE_LAST);
    else p.opcode = send ? `DN_OP_SEND_MIDDLE : `DN_OP_WRITE_MIDDLE;

    // pieces, the parts of the SGEs inside the packet's window
    p.pieces = 0;
    rows     = 0;
    start    = 0;
    for (int s = 0; s < 4; s++) begin
      p.va[s] = 0; p.len[s] = 0; p.row[s] = 0; p.key[s] = 0;
    end
    for (int s = 0; s < sges; s++) begin
      bit [31:0] length;
      length = body[512+128*s+64+:32];
      from   = (offset > start) ? offset : start;
      upto   = (offset + p.pay < start + length) ? offset + p.pay : start + length;
      if (!fetch && upto > from) begin
        p.va[p.pieces]  = body[512+128*s+:64] + (from - start);
        p.len[p.pieces] = upto - from;
        p.key[p.pieces] = body[512+128*s+96+:32];
        lead            = int'(p.va[p.pieces] % 128);
        p.row[p.pieces] = rows;
        rows += (lead + p.len[p.pieces] + 127) / 128;
        p.pieces++;
      end
      start += length;
    end

    // every other odd row count starts one row in
    first_row = 0;
    if (rows % 2 == 1) begin
      first_row  = second_row;
      second_row = !second_row;
    end
    for (int n = 0; n < p.pieces; n++) p.row[n] += first_row;
    p.cells = (first_row + rows + 1) / 2;

    // kind, with status 2 for an unknown OP or more than four SGEs
    p.error = 0;
    if (body[23:16] > 4 ||
        !(send || op == `DN_WOP_WRITE || op == `DN_WOP_WRITE_IMM || op == `DN_WOP_READ ||
          (atomic && `DN_ATOMIC_EN))) begin
      p.kind  = `DN_SKIND_ERROR;
      p.error = `DN_CQS_LOC_QP_OP_ERR;
    end else if (!fetch && p.total != 0 && offset >= p.total) begin
      p.kind = `DN_SKIND_SKIP;
    end else if (p.cells > `DN_PKT_MAX_CELLS) begin
      p.kind  = `DN_SKIND_ERROR;
      p.error = `DN_CQS_LOC_LEN_ERR;
    end else begin
      p.kind = `DN_SKIND_PACKET;
    end

    // Every SGE of nonzero length is checked whole with the first packet of
    // a message longer than one packet, and with every READ or atomic.
    p.check       = '0;
    p.check_write = fetch;
    for (int s = 0; s < 4; s++) begin
      p.sge[s] = body[512+128*s+:128];
      if (s >= sges) p.sge[s][95:64] = 0;
      if (p.kind == `DN_SKIND_PACKET && p.sge[s][95:64] != 0 &&
          (fetch || (offset == 0 && p.total > mtu)))
        p.check[s] = 1'b1;
    end
    return p;
  endfunction

  // ==========================================================================
  // Checks
  // ==========================================================================
  task automatic fail(input string text);
    errors++;
    if (errors < 50) $error("%s", text);
  endtask

  always @(posedge clk) begin
    if (!rst && out_valid) begin
      plan_t p;
      if (expected.size() == 0) begin
        fail("plan with none expected");
      end else begin
        p = expected.pop_front();
        checked++;
        kinds[p.kind]++;
        if (out_ctx != 4'(p.ctx)) fail($sformatf("context %0d, model %0d", out_ctx, p.ctx));
        if (out_kind != 2'(p.kind) || out_error != 8'(p.error))
          fail($sformatf("kind %0d error %0d, model %0d %0d", out_kind, out_error, p.kind, p.error));
        // A step without a packet reads only its kind and status.
        if (p.kind == `DN_SKIND_PACKET) begin
          if (out_total != p.total) fail($sformatf("total %0d, model %0d", out_total, p.total));
          if (out_pay != 13'(p.pay) || out_last != p.last)
            fail($sformatf("payload %0d last %0b, model %0d %0b", out_pay, out_last, p.pay, p.last));
          if (out_span != 24'(p.span) || out_wqe_span != 24'(p.wqe_span))
            fail($sformatf("spans %0d %0d, model %0d %0d", out_span, out_wqe_span, p.span,
                           p.wqe_span));
          if (out_new_offset != p.new_offset)
            fail($sformatf("next offset %0d, model %0d", out_new_offset, p.new_offset));
          if (out_opcode != 8'(p.opcode))
            fail($sformatf("opcode %h, model %h", out_opcode, p.opcode));
          if (out_pieces != 3'(p.pieces))
            fail($sformatf("%0d pieces, model %0d", out_pieces, p.pieces));
          for (int n = 0; n < p.pieces; n++) begin
            logic [`DN_SPIECE_W-1:0] piece;
            piece = out_piece[n*`DN_SPIECE_W+:`DN_SPIECE_W];
            if (piece[`DN_SPIECE_VA] != p.va[n] || piece[`DN_SPIECE_LEN] != 13'(p.len[n]) ||
                piece[`DN_SPIECE_ROW] != 6'(p.row[n]) || piece[`DN_SPIECE_KEY] != p.key[n])
              fail($sformatf("piece %0d: %h %0d row %0d key %h, model %h %0d row %0d key %h", n,
                             piece[`DN_SPIECE_VA], piece[`DN_SPIECE_LEN], piece[`DN_SPIECE_ROW],
                             piece[`DN_SPIECE_KEY], p.va[n], p.len[n], p.row[n], p.key[n]));
          end
          if (out_cells != 5'(p.cells))
            fail($sformatf("%0d cells, model %0d", out_cells, p.cells));
        end
        if (out_check != p.check)
          fail($sformatf("whole checks %b, model %b", out_check, p.check));
        if (p.check != 0 && out_check_write != p.check_write)
          fail($sformatf("whole check local write %b, model %b", out_check_write,
                         p.check_write));
        for (int s = 0; s < 4; s++) begin
          if (p.check[s] && out_check_sge[s*128+:128] != p.sge[s])
            fail($sformatf("whole check %0d of SGE %h, model %h", s, out_check_sge[s*128+:128],
                           p.sge[s]));
        end
      end
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  function automatic logic [`DN_WQE_W-1:0] random_body(int unsigned op, int unsigned sges,
                                                       int unsigned limit);
    logic [`DN_WQE_W-1:0] body;
    body        = '0;
    body[7:0]   = 8'(op);
    body[23:16] = 8'(sges);
    for (int s = 0; s < 4; s++) begin
      body[512+128*s+:64]    = rng.next64();
      body[512+128*s+64+:32] = (rng.range(0, 5) == 0) ? 0 : rng.range(0, limit);
      body[512+128*s+96+:32] = 32'(rng.next64());
    end
    return body;
  endfunction

  task automatic plan(int unsigned op, int unsigned sges, int unsigned limit);
    logic [`DN_WQE_W-1:0] body;
    int unsigned          pmtu;
    int unsigned          mtu;
    bit [31:0]            total;
    bit [31:0]            offset;
    body  = random_body(op, sges, limit);
    pmtu  = rng.range(`DN_PMTU_1024, `DN_PMTU_4096);
    mtu   = 1 << (pmtu + 7);
    total = 0;
    for (int s = 0; s < ((sges > 4) ? 4 : sges); s++) total += body[512+128*s+64+:32];
    // A READ restarts inside its response, a SEND or WRITE may also be
    // past its end after a rewind.
    if (op == `DN_WOP_READ) offset = mtu * rng.range(0, total / mtu);
    else offset = mtu * rng.range(0, (total + mtu - 1) / mtu + 1);
    if (rng.range(0, 3) == 0) offset = 0;
    @(posedge clk);
    in_valid  <= 1'b1;
    in_ctx    <= 4'(rng.below(16));
    in_body   <= body;
    in_offset <= offset;
    in_pmtu   <= 3'(pmtu);
    #1;
    expected.push_back(model(in_ctx, body, offset, pmtu));
    @(posedge clk);
    in_valid <= 1'b0;
    repeat (rng.range(0, 1)) @(posedge clk);
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = $urandom;
    rng        = new(longint'(seed));
    errors     = 0;
    checked    = 0;
    second_row = 0;
    in_valid   = 1'b0;
    in_ctx     = '0;
    in_body    = '0;
    in_offset  = '0;
    in_pmtu    = 3'(`DN_PMTU_1024);
    rst        = 1'b1;
    repeat (4) @(posedge clk);
    rst <= 1'b0;
    for (int n = 0; n < PLANS; n++) begin
      case (rng.range(0, 7))
        0: plan(rng.range(0, 7), rng.range(0, 5), 8000);
        6: plan(rng.range(0, 255), rng.range(0, 6), 8000);
        7: plan(rng.range(0, 6), rng.range(0, 255), 8000);
        1: plan(`DN_WOP_SEND, 1, 64);
        2: plan(`DN_WOP_WRITE, 1, 70000);
        3: plan(rng.range(0, 3), 4, 3000);
        4: plan(`DN_WOP_READ, rng.range(0, 4), 20000);
        default: plan(rng.range(`DN_WOP_CMP_SWAP, `DN_WOP_FETCH_ADD), 1, 8);
      endcase
    end
    repeat (20) @(posedge clk);
    if (expected.size() != 0) fail($sformatf("%0d plans never came out", expected.size()));
    $display("plans: %0d checked, %0d packets, %0d failed, %0d skipped", checked,
             kinds[`DN_SKIND_PACKET], kinds[`DN_SKIND_ERROR], kinds[`DN_SKIND_SKIP]);
    if (errors == 0) $display("PASS: sched_plan unit test");
    else $display("FAIL: sched_plan unit test, %0d errors", errors);
    $finish;
  end

endmodule
