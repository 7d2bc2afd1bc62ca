// ----------------------------------------------------------------------------
// tb.sv
// Solicited arming of a receive CQ
// ----------------------------------------------------------------------------
// B's receive CQ has a moderation count of 1 and its own vector. Armed with
// bit 14 of DB_CQ_ARM, it must not interrupt for a SEND without the solicited
// bit, and must interrupt for the next SEND whose last packet has it set.
// Armed for any completion, a SEND without the bit interrupts too. Every
// interrupt message must follow the write of the CQE that fired it.
module tb;

  import dn_tb_pkg::*;
  import dn_model_pkg::*;

  localparam int unsigned QP_A          = 140;
  localparam int unsigned QP_B          = 740;
  localparam int unsigned CQ_A          = 1;
  localparam int unsigned CQ_B          = 2;
  localparam int unsigned CQ_LOG        = 8;
  localparam int unsigned VECTOR        = 5;
  localparam int unsigned MODERATION    = 1;
  localparam bit [31:0]   MESSAGE       = 32'h5a17_0c1e;
  localparam bit [3:0]    CMD_CQ_CREATE = 4'd5;
  localparam bit [3:0]    CMD_CQ_DESTROY = 4'd6;
  localparam bit [19:0]   REG_DB_CQ_ARM = 20'h01010;
  localparam bit [19:0]   REG_VECTOR    = 20'h02000;
  localparam int unsigned ARM_SOLICITED = 14;
  localparam int unsigned CNT_INTERRUPT = 14;
  localparam int unsigned QUIET_CYCLES  = 200_000;

  dn_harness h ();

  longint unsigned message_address;
  int unsigned     messages = 0;
  int unsigned     early    = 0;
  int unsigned     expected_cqes = 0;

  // B's CQEs in the ring, found by their phase bits on the first pass
  function automatic int unsigned cqes_written();
    int unsigned count;
    count = 0;
    while (count < (1 << CQ_LOG) &&
           h.b.mem.peek(h.b.cqs[CQ_B].base + CQE_BYTES * count + 63) >= 8'h80) begin
      count++;
    end
    return count;
  endfunction

  always @(posedge h.clk) begin
    if (!h.rst && h.b.axi_awvalid === 1'b1 && h.b.axi_awready === 1'b1 &&
        h.b.axi_awaddr == message_address && message_address != 0) begin
      messages++;
      if (cqes_written() < expected_cqes) begin
        early++;
        $error("top_solicited_arm: interrupt message with %0d of %0d CQEs written",
               cqes_written(), expected_cqes);
      end
    end
  end

  task automatic arm(bit solicited);
    h.b.reg_write(REG_DB_CQ_ARM, {16'(h.b.cqs[CQ_B].consumer), 1'b0, solicited, 14'(CQ_B)});
  endtask

  // One SEND from A to B, then the expected count of interrupt messages.
  task automatic phase(string name, bit solicited, int unsigned want);
    h.post_transfer(0, QP_A, QP_B, WOP_SEND, 1500, 2, 0, 1'b0, 1'b1, solicited);
    expected_cqes++;
    h.a.ring_sq(QP_A);
    h.wait_quiet(QUIET_CYCLES);
    $display("top_solicited_arm: %s, %0d interrupt messages after %0d receive CQEs", name,
             messages, expected_cqes);
    if (messages != want) begin
      h.fail($sformatf("%s: %0d interrupt messages, expected %0d", name, messages, want));
    end
  endtask

  initial begin
    dn_qp_config cfg_a;
    dn_qp_config cfg_b;
    bit [31:0]   value;
    dn_bytes_t   written;

    h.test_name      = "top_solicited_arm";
    h.watchdog_limit = 2_000_000;
    h.seed_from_simulator();
    h.open_captures("top_solicited_arm");

    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(CQ_A, CQ_LOG);

    // receive CQ with its moderation count and vector
    h.b.create_cq(CQ_B, CQ_LOG);
    h.b.command_ok(CMD_CQ_DESTROY, CQ_B, 0, 0, 0, 0);
    h.b.command_ok(CMD_CQ_CREATE, CQ_B, h.b.cqs[CQ_B].base[31:0],
                   h.b.cqs[CQ_B].base[63:32], CQ_LOG | (VECTOR << 4) | (MODERATION << 16), 0);
    message_address = h.b.alloc(64, 64);
    h.b.reg_write(REG_VECTOR + 20'(16 * VECTOR), message_address[31:0]);
    h.b.reg_write(REG_VECTOR + 20'(16 * VECTOR) + 4, message_address[63:32]);
    h.b.reg_write(REG_VECTOR + 20'(16 * VECTOR) + 8, MESSAGE);
    h.b.reg_write(REG_VECTOR + 20'(16 * VECTOR) + 12, 32'h0);

    cfg_a = h.pair_config(PMTU_1024, 1'b0, 24'd900, 24'd77, CQ_A);
    cfg_b = h.pair_config(PMTU_1024, 1'b0, 24'd77, 24'd900, CQ_B);
    h.connect(QP_A, QP_B, cfg_a, cfg_b);

    arm(1'b1);
    phase("solicited arming, SEND without the solicited bit", 1'b0, 0);
    phase("solicited arming, SEND with the solicited bit", 1'b1, 1);
    arm(1'b0);
    phase("arming for any completion, SEND without the solicited bit", 1'b0, 2);

    written = h.b.mem.read_bytes(message_address, 4);
    for (int i = 0; i < 4; i++) begin
      if (written[i] != MESSAGE[8*i+:8]) begin
        h.fail($sformatf("byte %0d of the interrupt message is %02x, expected %02x", i,
                         written[i], MESSAGE[8*i+:8]));
      end
    end
    h.b.read_counter(CNT_INTERRUPT, value);
    if (value != messages || h.b.interrupt_writes != 0) begin
      h.fail($sformatf("B counts %0d interrupt messages and wrote %0d on vector 0, expected %0d and 0",
                       value, h.b.interrupt_writes, messages));
    end
    h.finish();
  end

endmodule
