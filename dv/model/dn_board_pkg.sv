// ----------------------------------------------------------------------------
// dn_board_pkg.sv
// Scoreboard matching two engines against their models
// ----------------------------------------------------------------------------
package dn_board_pkg;

  import dn_tb_pkg::*;
  import dn_roce_pkg::*;
  import dn_model_pkg::*;

  // ==========================================================================
  // Header fields needed to route a frame
  // ==========================================================================
  typedef struct {
    bit [7:0]  opcode;
    bit [23:0] dqpn;
    bit [23:0] psn;
  } dn_route_t;

  function automatic bit route_of(dn_bytes_t data, output dn_route_t route, output string why);
    int unsigned ip_offset;
    int unsigned bth_offset;
    bit [15:0]   ethertype;

    route = '{default: 0};
    why   = "";
    if (data.size() < 14) begin
      why = "shorter than an Ethernet header";
      return 1'b0;
    end
    ethertype = {data[12], data[13]};
    ip_offset = 14;
    if (ethertype == ETHERTYPE_IPV4) begin
      bth_offset = ip_offset + IPV4_BYTES + UDP_BYTES;
    end else if (ethertype == ETHERTYPE_IPV6) begin
      bth_offset = ip_offset + IPV6_BYTES + UDP_BYTES;
    end else begin
      why = $sformatf("ethertype %04x", ethertype);
      return 1'b0;
    end
    if (data.size() < bth_offset + BTH_BYTES + ICRC_BYTES) begin
      why = "shorter than its BTH";
      return 1'b0;
    end
    route.opcode = data[bth_offset];
    route.dqpn   = {data[bth_offset+5], data[bth_offset+6], data[bth_offset+7]};
    route.psn    = {data[bth_offset+9], data[bth_offset+10], data[bth_offset+11]};
    return 1'b1;
  endfunction

  function automatic bit is_response(bit [7:0] opcode);
    return opcode inside {OP_READ_RESPONSE_FIRST, OP_READ_RESPONSE_MIDDLE,
                          OP_READ_RESPONSE_LAST, OP_READ_RESPONSE_ONLY, OP_ACKNOWLEDGE,
                          OP_ATOMIC_ACKNOWLEDGE};
  endfunction

  // ==========================================================================
  // Scoreboard
  // ==========================================================================
  class dn_board;
    dn_model_engine  engines[2];
    string           side_name[2];
    int unsigned     mismatches;
    bit              expect_mismatches;
    longint unsigned frames_checked[2];
    longint unsigned acks_checked[2];
    longint unsigned cqes_checked[2];
    longint unsigned bytes_checked[2];

    function new(dn_model_engine a, dn_model_engine b);
      engines[0]   = a;
      engines[1]   = b;
      side_name[0] = "A";
      side_name[1] = "B";
    endfunction

    function void mismatch(string message);
      mismatches++;
      if (expect_mismatches) begin
        $display("board: expected mismatch: %s", message);
      end else begin
        $error("board: %s", message);
      end
    endfunction

    // ------------------------------------------------------------------------
    // Frame comparison
    // ------------------------------------------------------------------------
    function bit same_frame(int side, dn_roce_packet expected, dn_bytes_t data);
      dn_bytes_t     wanted;
      dn_roce_packet seen;
      string         why;
      string         diff;
      wanted = expected.pack();
      if (wanted.size() == data.size()) begin
        bit equal;
        equal = 1'b1;
        foreach (wanted[i]) begin
          if (wanted[i] != data[i]) begin
            equal = 1'b0;
            break;
          end
        end
        if (equal) begin
          return 1'b1;
        end
      end
      seen = new();
      if (!seen.unpack(data, why)) begin
        mismatch($sformatf("%s sent a bad frame (%s), expected %s: %s", side_name[side], why,
                           expected.describe(), bytes_to_hex(data, 96)));
        return 1'b0;
      end
      void'(expected.compare(seen, diff));
      if (diff == "" && wanted.size() != data.size()) begin
        diff = $sformatf(" length %0d/%0d", wanted.size(), data.size());
      end
      if (diff == "") begin
        diff = " ICRC or pad";
      end
      mismatch($sformatf("%s frame %s differs from the model (expected/seen):%s",
                         side_name[side], seen.describe(), diff));
      return 1'b0;
    endfunction

    // ------------------------------------------------------------------------
    // Frame sent by one engine
    // ------------------------------------------------------------------------
    function void observe(int side, dn_bytes_t data);
      dn_model_engine engine;
      dn_model_engine peer;
      dn_model_qp     qp;
      dn_roce_packet  expected;
      dn_route_t      route;
      string          why;

      engine = engines[side];
      peer   = engines[1 - side];
      if (!route_of(data, route, why)) begin
        mismatch($sformatf("%s sent a frame that is not RoCEv2 (%s): %s", side_name[side], why,
                           bytes_to_hex(data, 64)));
        return;
      end
      if (!engine.by_dqpn.exists(int'(route.dqpn))) begin
        mismatch($sformatf("%s sent %s to QP %0d, which no QP of it targets", side_name[side],
                           opcode_name(route.opcode), route.dqpn));
        return;
      end
      qp = engine.qps[engine.by_dqpn[int'(route.dqpn)]];
      frames_checked[side]++;
      bytes_checked[side] += data.size();

      if (route.opcode == OP_ACKNOWLEDGE) begin
        observe_ack(side, qp, route, data);
        return;
      end

      if (is_response(route.opcode)) begin
        // A response with an AETH covers the ACKs required before it.
        if (has_aeth(route.opcode)) begin
          while (qp.expected_responses.size() > 0 &&
                 qp.expected_responses[0].opcode == OP_ACKNOWLEDGE &&
                 psn_diff(qp.expected_responses[0].psn, route.psn) < 0) begin
            void'(qp.expected_responses.pop_front());
          end
        end
        if (qp.expected_responses.size() == 0) begin
          mismatch($sformatf("%s QP %0d sent %s PSN %06x, which the model does not expect",
                             side_name[side], qp.qpn, opcode_name(route.opcode), route.psn));
          return;
        end
        expected = qp.expected_responses.pop_front();
        qp.response_frames++;
      end else begin
        if (qp.expected_requests.size() == 0) begin
          void'(engine.build_next(qp.qpn));
        end
        if (qp.expected_requests.size() == 0) begin
          mismatch($sformatf("%s QP %0d sent %s PSN %06x with no WQE left to send",
                             side_name[side], qp.qpn, opcode_name(route.opcode), route.psn));
          return;
        end
        expected = qp.expected_requests.pop_front();
      end
      void'(same_frame(side, expected, data));
      peer.receive(expected);
    endfunction

    function void observe_ack(int side, dn_model_qp qp, dn_route_t route, dn_bytes_t data);
      dn_model_engine engine;
      dn_roce_packet  ack;
      dn_roce_packet  kept[$];

      engine = engines[side];
      acks_checked[side]++;
      if (!qp.msn_at.exists(int'(route.psn)) || psn_diff(route.psn, qp.epsn) >= 0) begin
        mismatch($sformatf("%s QP %0d ACKs PSN %06x, which it has not received (expected PSN %06x)", side_name[side], qp.qpn, route.psn, qp.epsn));
        return;
      end
      if (qp.any_ack && psn_diff(route.psn, qp.last_ack_psn) < 0) begin
        mismatch($sformatf("%s QP %0d ACKs PSN %06x after PSN %06x", side_name[side], qp.qpn,
                           route.psn, qp.last_ack_psn));
      end
      foreach (qp.expected_responses[i]) begin
        if (qp.expected_responses[i].opcode != OP_ACKNOWLEDGE &&
            psn_diff(qp.expected_responses[i].psn, route.psn) <= 0) begin
          mismatch($sformatf("%s QP %0d ACKs PSN %06x ahead of its %s PSN %06x",
                             side_name[side], qp.qpn, route.psn,
                             opcode_name(qp.expected_responses[i].opcode),
                             qp.expected_responses[i].psn));
          break;
        end
      end
      qp.any_ack      = 1'b1;
      qp.last_ack_psn = route.psn;

      ack = engine.make_ack(qp, route.psn, qp.msn_at[int'(route.psn)]);
      void'(same_frame(side, ack, data));

      foreach (qp.expected_responses[i]) begin
        if (!(qp.expected_responses[i].opcode == OP_ACKNOWLEDGE &&
              psn_diff(qp.expected_responses[i].psn, route.psn) <= 0)) begin
          kept.push_back(qp.expected_responses[i]);
        end
      end
      qp.expected_responses = kept;
      qp.response_frames++;
      engines[1 - side].receive(ack);
    endfunction

    // ------------------------------------------------------------------------
    // CQE written by one engine, found by its phase bit
    // ------------------------------------------------------------------------
    function void check_cqe(int side, int unsigned cqn, dn_bytes_t data);
      dn_model_engine engine;
      dn_model_qp     qp;
      dn_cqe_t        seen;
      dn_cqe_t        wanted;
      bit [511:0]     reserved;
      bit             send;
      string          diff;

      engine = engines[side];
      seen   = unpack_cqe(data, reserved);
      cqes_checked[side]++;
      if (reserved != '0) begin
        mismatch($sformatf("%s CQ %0d CQE has reserved bits set: %s", side_name[side], cqn,
                           bytes_to_hex(data, 64)));
      end
      if (!engine.qps.exists(int'(seen.qpn))) begin
        mismatch($sformatf("%s CQ %0d CQE names unknown %s", side_name[side], cqn,
                           describe_cqe(seen)));
        return;
      end
      qp   = engine.qps[int'(seen.qpn)];
      send = seen.flags[CQEF_SEND];
      if ((send ? qp.cfg.scqn : qp.cfg.rcqn) != cqn) begin
        mismatch($sformatf("%s CQE %s is on CQ %0d, the QP uses CQ %0d", side_name[side],
                           describe_cqe(seen), cqn, send ? qp.cfg.scqn : qp.cfg.rcqn));
      end
      if (send ? qp.expected_send_cqes.size() == 0 : qp.expected_recv_cqes.size() == 0) begin
        mismatch($sformatf("%s CQ %0d CQE %s is not expected", side_name[side], cqn,
                           describe_cqe(seen)));
        return;
      end
      wanted = send ? qp.expected_send_cqes.pop_front() : qp.expected_recv_cqes.pop_front();
      diff   = "";
      if (seen.opcode != wanted.opcode) diff = {diff, " opcode"};
      if (seen.status != wanted.status) diff = {diff, " status"};
      if (seen.wqe_index != wanted.wqe_index) diff = {diff, " index"};
      if (seen.flags != wanted.flags) diff = {diff, " flags"};
      if (wanted.check_byte_len && seen.byte_len != wanted.byte_len) diff = {diff, " length"};
      if (seen.imm != wanted.imm) diff = {diff, " immediate"};
      if (seen.srqn != wanted.srqn) diff = {diff, " SRQN"};
      if (diff != "") begin
        mismatch($sformatf("%s CQ %0d CQE differs in%s: expected %s, seen %s",
                           side_name[side], cqn, diff, describe_cqe(wanted),
                           describe_cqe(seen)));
      end
    endfunction

    // ------------------------------------------------------------------------
    // End of traffic
    // ------------------------------------------------------------------------
    function bit idle();
      return engines[0].idle() && engines[1].idle();
    endfunction

    function string busy_reason();
      if (!engines[0].idle()) begin
        return {"A ", engines[0].busy_reason()};
      end
      if (!engines[1].idle()) begin
        return {"B ", engines[1].busy_reason()};
      end
      return "idle";
    endfunction

    function void report();
      for (int side = 0; side < 2; side++) begin
        $display("board %s: %0d frames (%0d ACKs, %0d bytes) and %0d CQEs checked, model errors %0d", side_name[side], frames_checked[side], acks_checked[side],
                 bytes_checked[side], cqes_checked[side], engines[side].errors);
      end
      $display("board: %0d mismatches", mismatches);
    endfunction
  endclass

endpackage
