// ----------------------------------------------------------------------------
// tb.sv
// PSN bits of QP_MODIFY beside running traffic
// ----------------------------------------------------------------------------
// The expected-PSN bit of QP_MODIFY is taken only from INIT to RTR and the
// SQ-PSN bit only from RTR to RTS. Every other change that sets either bit,
// one that keeps the state included, must end with status 2 and leave the QP
// as it was, which the scoreboard sees in the PSNs, completions and memory
// of the QP and its neighbours.
module tb;

  import dn_tb_pkg::*;
  import dn_model_pkg::*;

  localparam int unsigned NEIGHBOURS = 4;
  localparam int unsigned ROUNDS     = 6;
  localparam int unsigned NEIGHBOUR_A = 40;
  localparam int unsigned NEIGHBOUR_B = 640;

  // both sides in RTS, refused modifies on either side
  localparam int unsigned BUSY_A     = 50;
  localparam int unsigned BUSY_B     = 650;

  // B's QP held in RTR while A sends to it, then moved to RTS with a new PSN
  localparam int unsigned RTR_A      = 51;
  localparam int unsigned RTR_B      = 651;
  localparam bit [23:0]   RTR_LINE_SQ_PSN = 24'h00_3000;
  localparam bit [23:0]   RTR_NEW_SQ_PSN  = 24'h7f_fff0;

  // B's QP held in INIT, then moved to RTR with a new expected PSN
  localparam int unsigned INIT_A     = 52;
  localparam int unsigned INIT_B     = 652;
  localparam bit [23:0]   INIT_LINE_EPSN  = 24'h00_0100;
  localparam bit [23:0]   INIT_NEW_EPSN   = 24'hff_fffa;
  localparam bit [23:0]   INIT_LINE_SQ_PSN = 24'h12_3456;
  localparam bit [23:0]   INIT_NEW_SQ_PSN  = 24'h00_0007;

  localparam bit [23:0]   WILD_PSN   = 24'h55_5555;

  dn_harness h ();

  int unsigned refused;
  int unsigned accepted;
  int unsigned wrong;

  // ==========================================================================
  // Steps
  // ==========================================================================
  task automatic modify(int side, int unsigned qpn, bit [2:0] state, bit set_sq_psn,
                        bit [23:0] sq_psn, bit set_epsn, bit [23:0] epsn);
    bit [7:0] status;
    bit [7:0] expected;
    if (side) begin
      h.b.modify_qp_status(qpn, state, set_sq_psn, sq_psn, set_epsn, epsn, status, expected);
    end else begin
      h.a.modify_qp_status(qpn, state, set_sq_psn, sq_psn, set_epsn, epsn, status, expected);
    end
    $display("top_modify_psn: %s QP %0d to state %0d, SQ PSN bit %0d, expected PSN bit %0d: status %0d, expected %0d",
             side ? "B" : "A", qpn, state, set_sq_psn, set_epsn, status, expected);
    if (expected == 0) begin
      accepted++;
    end else begin
      refused++;
    end
    if (status != expected) begin
      wrong++;
      h.fail($sformatf("%s QP %0d modify to state %0d with SQ PSN bit %0d and expected PSN bit %0d ended with status %0d, expected %0d",
                       side ? "B" : "A", qpn, state, set_sq_psn, set_epsn, status, expected));
    end
  endtask

  task automatic traffic(int unsigned round);
    for (int unsigned n = 0; n < NEIGHBOURS; n++) begin
      h.post_random(0, NEIGHBOUR_A + n, NEIGHBOUR_B + n, 1'b1, 6000);
      h.post_random(1, NEIGHBOUR_B + n, NEIGHBOUR_A + n, 1'b1, 6000);
      h.a.ring_sq(NEIGHBOUR_A + n);
      h.b.ring_sq(NEIGHBOUR_B + n);
    end
    for (int unsigned k = 0; k < 2; k++) begin
      h.post_random(0, BUSY_A, BUSY_B, 1'b1, 6000);
      h.post_random(1, BUSY_B, BUSY_A, 1'b1, 6000);
    end
    h.a.ring_sq(BUSY_A);
    h.b.ring_sq(BUSY_B);

    // B's QP in RTR only receives, so A sends it SENDs and WRITEs
    h.post_transfer(0, RTR_A, RTR_B, h.random.percent(50) ? WOP_SEND : WOP_WRITE_IMM,
                    h.random.range(1, 5000), h.random.range(1, 3));
    h.post_transfer(0, RTR_A, RTR_B, WOP_WRITE, h.random.range(1, 5000), 1);
    h.a.ring_sq(RTR_A);
    if (round >= 4) begin
      h.post_random(1, RTR_B, RTR_A, 1'b1, 6000);
      h.b.ring_sq(RTR_B);
    end
    if (round >= 3) begin
      h.post_random(0, INIT_A, INIT_B, 1'b1, 6000);
      h.post_random(1, INIT_B, INIT_A, 1'b1, 6000);
      h.a.ring_sq(INIT_A);
      h.b.ring_sq(INIT_B);
    end
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================
  initial begin
    dn_qp_config cfg_a;
    dn_qp_config cfg_b;

    h.test_name      = "top_modify_psn";
    h.watchdog_limit = 3_000_000;
    h.seed_from_simulator();
    h.open_captures("top_modify_psn");
    h.a.mem.set_latency(150, 150, 60);
    h.b.mem.set_latency(150, 150, 60);

    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(1, 12);
    h.b.create_cq(1, 12);

    for (int unsigned n = 0; n < NEIGHBOURS; n++) begin
      cfg_a = h.pair_config(PMTU_1024, 1'b0, 24'(n * 701 + 5), 24'(n * 301 + 9), 1);
      cfg_b = h.pair_config(PMTU_1024, 1'b0, 24'(n * 301 + 9), 24'(n * 701 + 5), 1);
      h.connect(NEIGHBOUR_A + n, NEIGHBOUR_B + n, cfg_a, cfg_b);
    end
    cfg_a = h.pair_config(PMTU_1024, 1'b0, 24'hff_ff00, 24'h00_1234, 1);
    cfg_b = h.pair_config(PMTU_1024, 1'b0, 24'h00_1234, 24'hff_ff00, 1);
    h.connect(BUSY_A, BUSY_B, cfg_a, cfg_b);

    // A's expected PSN is the one B's modify will set, not B's line
    cfg_a = h.pair_config(PMTU_2048, 1'b0, 24'h40_0000, RTR_NEW_SQ_PSN, 1);
    cfg_b = h.pair_config(PMTU_2048, 1'b0, RTR_LINE_SQ_PSN, 24'h40_0000, 1);
    h.connect_states(RTR_A, RTR_B, cfg_a, cfg_b, QPS_RTS, QPS_RTR);

    // B's line holds PSNs that neither peer uses
    cfg_a = h.pair_config(PMTU_1024, 1'b0, INIT_NEW_EPSN, INIT_NEW_SQ_PSN, 1);
    cfg_b = h.pair_config(PMTU_1024, 1'b0, INIT_LINE_SQ_PSN, INIT_LINE_EPSN, 1);
    h.connect_states(INIT_A, INIT_B, cfg_a, cfg_b, QPS_RTS, QPS_INIT);

    for (int unsigned round = 0; round < ROUNDS; round++) begin
      traffic(round);
      repeat (h.random.range(100, 600)) @(posedge h.clk);

      case (round)
        // refused on QPs in RTS with packets in flight
        0: begin
          modify(0, BUSY_A, QPS_RTS, 1'b1, WILD_PSN, 1'b0, 0);
          modify(1, BUSY_B, QPS_RTS, 1'b0, 0, 1'b1, WILD_PSN);
          modify(0, BUSY_A, QPS_RTS, 1'b1, WILD_PSN, 1'b1, WILD_PSN);
          modify(1, RTR_B, QPS_RTR, 1'b0, 0, 1'b1, WILD_PSN);
          modify(1, INIT_B, QPS_INIT, 1'b0, 0, 1'b1, WILD_PSN);
        end
        // refused changes to ERROR and RESET that carry a PSN
        1: begin
          modify(1, BUSY_B, QPS_ERROR, 1'b1, WILD_PSN, 1'b0, 0);
          modify(0, BUSY_A, QPS_ERROR, 1'b0, 0, 1'b1, WILD_PSN);
          modify(1, BUSY_B, QPS_RESET, 1'b1, WILD_PSN, 1'b0, 0);
          modify(1, RTR_B, QPS_ERROR, 1'b1, WILD_PSN, 1'b0, 0);
          modify(1, INIT_B, QPS_RTR, 1'b1, WILD_PSN, 1'b0, 0);
          modify(1, INIT_B, QPS_RTR, 1'b1, WILD_PSN, 1'b1, WILD_PSN);
          modify(1, INIT_B, QPS_ERROR, 1'b0, 0, 1'b1, WILD_PSN);
        end
        // INIT to RTR takes the expected PSN, RTR to RTS refuses it
        2: begin
          modify(1, INIT_B, QPS_RTR, 1'b0, 0, 1'b1, INIT_NEW_EPSN);
          modify(1, INIT_B, QPS_RTS, 1'b0, 0, 1'b1, WILD_PSN);
          modify(1, INIT_B, QPS_RTS, 1'b1, INIT_NEW_SQ_PSN, 1'b1, WILD_PSN);
          modify(1, INIT_B, QPS_RTS, 1'b1, INIT_NEW_SQ_PSN, 1'b0, 0);
          modify(1, RTR_B, QPS_RTS, 1'b0, 0, 1'b1, WILD_PSN);
          modify(1, RTR_B, QPS_RTS, 1'b1, RTR_NEW_SQ_PSN, 1'b1, WILD_PSN);
        end
        // RTR to RTS takes the SQ PSN
        3: begin
          modify(1, RTR_B, QPS_RTS, 1'b1, RTR_NEW_SQ_PSN, 1'b0, 0);
          modify(1, RTR_B, QPS_RTS, 1'b1, WILD_PSN, 1'b0, 0);
          modify(0, RTR_A, QPS_RTS, 1'b0, 0, 1'b1, WILD_PSN);
        end
        // again on every busy QP
        default: begin
          modify(0, BUSY_A, QPS_RTS, 1'b1, WILD_PSN + 24'(round), 1'b0, 0);
          modify(1, BUSY_B, QPS_RTS, 1'b0, 0, 1'b1, WILD_PSN + 24'(round));
          modify(1, INIT_B, QPS_RTS, 1'b1, WILD_PSN, 1'b0, 0);
          modify(0, INIT_A, QPS_ERROR, 1'b1, WILD_PSN, 1'b1, WILD_PSN);
          modify(1, RTR_B, QPS_RTR, 1'b1, WILD_PSN, 1'b0, 0);
        end
      endcase
    end

    h.wait_quiet(2_500_000);
    $display("top_modify_psn: %0d modifies refused and %0d accepted as the rule gives, %0d with another status",
             refused, accepted, wrong);
    h.check_counters();
    h.finish();
  end

endmodule
