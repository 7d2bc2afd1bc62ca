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
    longint unsigned naks_checked[2];
    longint unsigned resends_checked[2];
    longint unsigned refusals_checked[2];
    longint unsigned drops_checked[2];
    longint unsigned bad_checksum_taken[2];
    bit              lossy;

    // A QP moved to ERROR may still send the frames it had staged
    // (specification, section 10.5) for this many cycles.
    longint unsigned error_grace = 4000;
    longint unsigned staged_after_error[2];
    longint unsigned ring_answers[2];

    // duplicate READs and atomics taken as dropped at the receive port
    longint unsigned duplicates_dropped[2];

    // receive CQEs seen before the ACK that lets the model commit their data
    int              early_side[$];
    int unsigned     early_cqn[$];
    dn_bytes_t       early_data[$];

    // every CQE checked, in the order found, for tests that check an order
    bit              keep_cqes;
    dn_cqe_t         cqe_log[2][$];
    int unsigned     cqe_log_cqn[2][$];

    // frames of QPs whose answers the model does not predict, kept for the test
    bit              aside[2][int unsigned];
    dn_bytes_t       aside_frames[2][$];

    // Responses that the link rewrites (rewrite_match of dn_link_channel), by
    // the side that sends them. On a lossless link the peer model is given
    // the rewritten packet.
    typedef struct {
      bit [7:0]    opcode;
      int unsigned dqpn;
      bit [23:0]   psn;
      bit [7:0]    new_opcode;
      int unsigned cut;
    } rewrite_t;
    rewrite_t        rewrites[2][$];

    // +board_trace=N prints every frame that a QP numbered N on either side
    // sends or is delivered, with the cycle, for finding a first divergence.
    int              trace_qpn = -1;

    function new(dn_model_engine a, dn_model_engine b);
      engines[0]   = a;
      engines[1]   = b;
      side_name[0] = "A";
      side_name[1] = "B";
      if (!$value$plusargs("board_trace=%d", trace_qpn)) begin
        trace_qpn = -1;
      end
    endfunction

    function void rewrite(int side, bit [7:0] opcode, int unsigned dqpn, bit [23:0] psn,
                          bit [7:0] new_opcode, int unsigned cut);
      rewrites[side].push_back('{opcode, dqpn, psn, new_opcode, cut});
    endfunction

    function dn_roce_packet rewritten(int side, dn_roce_packet packet);
      dn_roce_packet other;
      for (int r = 0; r < rewrites[side].size(); r++) begin
        if (rewrites[side][r].opcode == packet.opcode && rewrites[side][r].psn == packet.psn &&
            24'(rewrites[side][r].dqpn) == packet.dqpn) begin
          other = packet.copy();
          rewrite_response(other, rewrites[side][r].new_opcode, rewrites[side][r].cut);
          rewrites[side].delete(r);
          return other;
        end
      end
      return packet;
    endfunction

    function void trace(string what, int side, dn_bytes_t data);
      dn_roce_packet packet;
      string         why;
      int            owner;
      if (trace_qpn < 0) begin
        return;
      end
      packet = new();
      void'(packet.unpack(data, why));
      owner = engines[side].by_dqpn.exists(int'(packet.dqpn)) ?
          int'(engines[side].by_dqpn[int'(packet.dqpn)]) : -1;
      if (owner == trace_qpn || int'(packet.dqpn) == trace_qpn) begin
        $display("board trace %0d: %s %s %s syndrome %02x%s", engines[side].now,
                 side_name[side], what, packet.describe(), packet.aeth_syndrome,
                 (why == "") ? "" : {" unreadable: ", why});
      end
    endfunction

    // Frames reach the peer model as the link delivers them, so frames the
    // link loses or holds are seen by the model as the engine sees them.
    function void set_lossy();
      lossy            = 1'b1;
      engines[0].lossy = 1'b1;
      engines[1].lossy = 1'b1;
    endfunction

    // Frames that side's QP qpn sends are kept in aside_frames unchecked.
    function void set_aside(int side, int unsigned qpn);
      aside[side][qpn] = 1'b1;
    endfunction

    // The engine of one side was reset alone and has a fresh model.
    function void replace_engine(int side, dn_model_engine engine);
      int          sides[$];
      int unsigned cqns[$];
      dn_bytes_t   datas[$];
      engines[side] = engine;
      engine.lossy  = lossy;
      foreach (early_side[i]) begin
        if (early_side[i] != side) begin
          sides.push_back(early_side[i]);
          cqns.push_back(early_cqn[i]);
          datas.push_back(early_data[i]);
        end
      end
      early_side = sides;
      early_cqn  = cqns;
      early_data = datas;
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
    function bit same_frame(int side, dn_roce_packet expected, dn_bytes_t data,
                            bit ackreq_free = 1'b0);
      dn_bytes_t     wanted;
      dn_roce_packet seen;
      string         why;
      string         diff;
      if (ackreq_free || expected.msn_free || expected.orig_free) begin
        seen = new();
        if (seen.unpack(data, why)) begin
          if (ackreq_free) begin
            expected.ackreq = seen.ackreq;
          end
          if (expected.msn_free) begin
            expected.aeth_msn = seen.aeth_msn;
          end
          if (expected.orig_free) begin
            expected.atomic_orig = seen.atomic_orig;
          end
        end
      end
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
      int             next;

      engine = engines[side];
      peer   = engines[1 - side];
      trace("sent", side, data);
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
      note_coverage(side, qp, route, data);
      if (aside[side].exists(qp.qpn)) begin
        aside_frames[side].push_back(data);
        return;
      end
      frames_checked[side]++;
      bytes_checked[side] += data.size();
      if (qp.state == QPS_ERROR) begin
        if (engine.now - qp.error_since > error_grace) begin
          mismatch($sformatf("%s QP %0d in ERROR sent %s PSN %06x %0d cycles after the error",
                             side_name[side], qp.qpn, opcode_name(route.opcode), route.psn,
                             engine.now - qp.error_since));
        end
        staged_after_error[side]++;
        return;
      end

      if (route.opcode == OP_ACKNOWLEDGE) begin
        observe_ack(side, qp, route, data);
        return;
      end
      if (lossy && !is_response(route.opcode)) begin
        observe_request_lossy(side, qp, route, data);
        return;
      end

      if (is_response(route.opcode)) begin
        if (lossy && qp.dropped_duplicate.exists(int'(route.psn))) begin
          qp.dropped_duplicate.delete(int'(route.psn));
          mismatch($sformatf("%s QP %0d sent %s PSN %06x after an ACK beyond that duplicate",
                             side_name[side], qp.qpn, opcode_name(route.opcode), route.psn));
          return;
        end
        // A READ or atomic response shows that its request and every
        // request before it were committed.
        if (qp.commit_on_ack) begin
          engine.commit_held(qp, route.psn);
          recheck_early();
        end
        // A response with an AETH covers the ACKs required before it.
        if (has_aeth(route.opcode)) begin
          while (qp.expected_responses.size() > 0 &&
                 qp.expected_responses[0].opcode == OP_ACKNOWLEDGE &&
                 psn_diff(qp.expected_responses[0].psn, route.psn) < 0) begin
            void'(qp.expected_responses.pop_front());
          end
        end
        // ACK points ahead of a duplicate's answer in the queue may be
        // acknowledged after it.
        next = -1;
        foreach (qp.expected_responses[i]) begin
          if (qp.expected_responses[i].opcode != OP_ACKNOWLEDGE) begin
            next = i;
            break;
          end
        end
        // A held request's answers are queued only when the engine's answer
        // shows it committed, so they can land behind the answers to later
        // duplicates that the engine sends after them. Only such an answer
        // is matched by its PSN out of queue order.
        if (next >= 0 && lossy && qp.expected_responses[next].psn != route.psn) begin
          foreach (qp.held_answers[h]) begin
            if (qp.held_answers[h].opcode == route.opcode &&
                qp.held_answers[h].psn == route.psn) begin
              for (int i = next + 1; i < qp.expected_responses.size(); i++) begin
                if (qp.expected_responses[i] == qp.held_answers[h]) begin
                  next = i;
                  break;
                end
              end
              break;
            end
          end
        end
        // A refused request is answered only after its resend.
        if (!lossy && qp.refused && psn_diff(route.psn, qp.resent_end) >= 0) begin
          mismatch($sformatf("%s QP %0d sent %s PSN %06x, but refused PSN %06x and has been sent again only up to %06x",
                             side_name[side], qp.qpn, opcode_name(route.opcode), route.psn,
                             qp.refused_psn, qp.resent_end));
          return;
        end
        if (!lossy && route.opcode != OP_ACKNOWLEDGE) begin
          qp.any_answer      = 1'b1;
          qp.last_answer_psn = route.psn;
        end
        if ((next < 0 || qp.expected_responses[next].psn != route.psn) &&
            ring_answer(side, qp, route, data)) begin
          ring_answers[side]++;
          return;
        end
        if (next < 0) begin
          mismatch($sformatf("%s QP %0d sent %s PSN %06x, which the model does not expect",
                             side_name[side], qp.qpn, opcode_name(route.opcode), route.psn));
          return;
        end
        expected = qp.expected_responses[next];
        qp.expected_responses.delete(next);
        qp.response_frames++;
        foreach (qp.held_answers[h]) begin
          if (qp.held_answers[h] == expected) begin
            qp.held_answers.delete(h);
            break;
          end
        end
      end else begin
        if ((qp.rewind_due || qp.resending) && observe_resend(side, qp, route, data)) begin
          return;
        end
        if (qp.expected_requests.size() == 0) begin
          void'(engine.build_next(qp.qpn));
        end
        if (qp.expected_requests.size() == 0) begin
          mismatch($sformatf("%s QP %0d sent %s PSN %06x with no WQE left to send",
                             side_name[side], qp.qpn, opcode_name(route.opcode), route.psn));
          return;
        end
        expected = qp.expected_requests.pop_front();
        qp.unacked.push_back(expected);
        qp.sent_end = engine.last_psn_of(qp, expected) + 24'd1;
      end
      void'(same_frame(side, expected, data, qp.ackreq_free && !is_response(route.opcode)));
      if (!lossy) begin
        peer.receive(rewritten(side, expected));
      end
    endfunction

    // Receive WQEs that the frame acknowledges, in any state of the QP. An
    // ACK covers its PSN, and a NAK, READ response or atomic acknowledge the
    // PSNs before it.
    function void note_coverage(int side, dn_model_qp qp, dn_route_t route, dn_bytes_t data);
      dn_roce_packet seen;
      string         why;
      if (!is_response(route.opcode)) begin
        return;
      end
      if (route.opcode == OP_ACKNOWLEDGE) begin
        seen = new();
        if (!seen.unpack(data, why)) begin
          return;
        end
        engines[side].note_covered(qp, (seen.aeth_syndrome[7:5] == 3'b000) ? route.psn :
                                                                           route.psn - 24'd1);
      end else begin
        engines[side].note_covered(qp, route.psn - 24'd1);
      end
    endfunction

    // ------------------------------------------------------------------------
    // Resend after an RNR NAK on a lossless link
    // ------------------------------------------------------------------------
    // Until the engine takes the NAK it may still send new PSNs. Its first
    // frame that does not carry the next new PSN must be the NAKed one, not
    // before the RNR delay, and the resend then runs on in PSN order through
    // every frame sent before (go-back-N). A later RNR NAK during the resend
    // moves the rewind to its own PSN. AckReq is not compared from the first
    // rewind on, since resent frames move the engine's AckReq count. Returns
    // 0 for a new frame, which the caller checks.
    function bit observe_resend(int side, dn_model_qp qp, dn_route_t route, dn_bytes_t data);
      dn_model_engine engine;
      dn_roce_packet  expected;
      engine = engines[side];
      if (qp.rewind_due && route.psn == qp.rewind_psn) begin
        if (engine.now < qp.rewind_after) begin
          mismatch($sformatf("%s QP %0d resent PSN %06x %0d cycles before the end of its RNR delay",
                             side_name[side], qp.qpn, route.psn,
                             qp.rewind_after - engine.now));
        end
        qp.rewind_due   = 1'b0;
        qp.resending    = 1'b1;
        qp.resend_psn   = route.psn;
        qp.ackreq_free  = 1'b1;
        qp.recovery_end = qp.sent_end;
        if (qp.rewind_on_sequence) begin
          qp.sequence_resends++;
        end else begin
          qp.rnr_resends++;
        end
      end else if (!(qp.resending && route.psn == qp.resend_psn)) begin
        if (!qp.resending && route.psn == qp.sent_end) begin
          return 1'b0;
        end
        mismatch($sformatf("%s QP %0d sent %s PSN %06x, where the model expects %s",
                           side_name[side], qp.qpn, opcode_name(route.opcode), route.psn,
                           qp.resending ?
                               $sformatf("its resend to go on at PSN %06x", qp.resend_psn) :
                               $sformatf("new PSN %06x or the resend from the NAKed PSN %06x",
                                         qp.sent_end, qp.rewind_psn)));
        return 1'b1;
      end
      expected = null;
      foreach (qp.unacked[i]) begin
        if (qp.unacked[i].psn == route.psn) begin
          expected = qp.unacked[i];
          break;
        end
      end
      if (expected == null) begin
        mismatch($sformatf("%s QP %0d resent PSN %06x, which it has no unacknowledged frame for",
                           side_name[side], qp.qpn, route.psn));
        qp.resending = 1'b0;
        return 1'b1;
      end
      qp.resend_psn = engines[side].last_psn_of(qp, expected) + 24'd1;
      if (qp.resend_psn == qp.sent_end) begin
        qp.resending = 1'b0;
      end
      qp.resent_frames++;
      resends_checked[side]++;
      void'(same_frame(side, expected, data, 1'b1));
      engines[1 - side].receive(expected);
      return 1'b1;
    endfunction

    // ------------------------------------------------------------------------
    // RNR NAK of rule R22 on a lossless link
    // ------------------------------------------------------------------------
    // The responder may drop a new request that finds no RX room. Every such
    // drop at the expected PSN sends an RNR NAK with MIN_RNR for that PSN,
    // which acknowledges every request before it, so a PSN draws at most one
    // NAK per copy that reached the QP while it could be expected. A resend
    // refused again therefore draws a NAK of its own. The model executed the
    // refused request and those behind it when they were first sent, so it
    // keeps their answers and takes their resend without executing them
    // again. Until the resend reaches a PSN, nothing at or beyond it may be
    // acknowledged or answered.
    function void observe_refusal(int side, dn_model_qp qp, dn_roce_packet seen, dn_bytes_t data);
      dn_model_engine engine;
      bit [23:0]      psn;
      string          why;
      int unsigned    arrivals;
      int unsigned    naks;

      engine   = engines[side];
      psn      = seen.psn;
      why      = "";
      arrivals = qp.expected_arrivals.exists(int'(psn)) ? qp.expected_arrivals[int'(psn)] : 0;
      naks     = qp.rnr_naks_at.exists(int'(psn)) ? qp.rnr_naks_at[int'(psn)] : 0;
      if (qp.seq_nak_at.exists(int'(psn))) begin
        arrivals--;
      end
      if (seen.aeth_syndrome != {3'b001, qp.cfg.min_rnr}) begin
        why = $sformatf("only an RNR NAK with MIN_RNR %0d is allowed", qp.cfg.min_rnr);
      end else if (!qp.msn_before.exists(int'(psn))) begin
        why = "no request the QP received starts at that PSN";
      end else if (qp.any_refusal && psn_diff(psn, qp.refused_psn) < 0) begin
        why = $sformatf("the QP sent one at the later PSN %06x already", qp.refused_psn);
      end else if (naks >= arrivals) begin
        why = $sformatf("%0d copies reached the QP while it could expect that PSN, and %0d RNR NAKs were sent for it",
                        arrivals, naks);
      end else if (psn_diff(psn, qp.last_ack_psn) <= 0) begin
        why = $sformatf("the QP acknowledged PSN %06x before", qp.last_ack_psn);
      end else if (qp.any_answer && psn_diff(psn, qp.last_answer_psn) <= 0) begin
        why = $sformatf("the QP answered PSN %06x before", qp.last_answer_psn);
      end else if (qp.refused && psn_diff(psn, qp.resent_end) >= 0) begin
        why = $sformatf("the QP refused PSN %06x and has been sent again only up to %06x",
                        qp.refused_psn, qp.resent_end);
      end
      if (why != "") begin
        mismatch($sformatf("%s QP %0d sent NAK syndrome %02x PSN %06x, which rule R22 does not allow: %s",
                           side_name[side], qp.qpn, seen.aeth_syndrome, psn, why));
        return;
      end
      check_answer_order(side, qp, psn - 24'd1);

      qp.refusals++;
      if (naks != 0) begin
        qp.repeat_refusals++;
      end
      qp.rnr_naks_at[int'(psn)] = naks + 1;
      qp.refusal_frames += qp.executed - qp.start_index[int'(psn)];
      refusals_checked[side]++;
      take_nak(side, qp, seen, data);
    endfunction

    // The NAK of a refusal or of a drop at once stops the QP at its PSN
    // until the resend reaches it, acknowledges what precedes it, and
    // reaches the requester's model.
    function void take_nak(int side, dn_model_qp qp, dn_roce_packet seen, dn_bytes_t data);
      dn_roce_packet nak;
      dn_roce_packet kept[$];
      bit [23:0]     psn;
      psn             = seen.psn;
      qp.refused      = 1'b1;
      qp.any_refusal  = 1'b1;
      qp.refused_psn  = psn;
      qp.resent_end   = psn;
      qp.any_ack      = 1'b1;
      qp.last_ack_psn = psn - 24'd1;
      foreach (qp.expected_responses[i]) begin
        if (!(qp.expected_responses[i].opcode == OP_ACKNOWLEDGE &&
              psn_diff(qp.expected_responses[i].psn, psn) < 0)) begin
          kept.push_back(qp.expected_responses[i]);
        end
      end
      qp.expected_responses = kept;
      qp.response_frames++;

      nak               = engines[side].make_ack(qp, psn, qp.msn_before[int'(psn)]);
      nak.aeth_syndrome = seen.aeth_syndrome;
      void'(same_frame(side, nak, data));
      engines[1 - side].receive(nak);
    endfunction

    // ------------------------------------------------------------------------
    // Sequence NAK after a request dropped at once on a lossless link
    // ------------------------------------------------------------------------
    // A request that finds every refusal cell in use is dropped at once
    // without a NAK of its own (specification, section 10.4), so the next
    // request of its QP is out of sequence and draws a sequence NAK at the
    // dropped PSN (rule R12). The ports do not show the drop itself. The NAK
    // is taken as one exactly when its PSN starts a request that reached the
    // QP while it could expect it, a later request has reached the QP since,
    // nothing at or beyond it has been acknowledged or answered, and no NAK
    // at that PSN or at a PSN the resend has not yet passed left before,
    // since the flag of rule R12 would still be set. Every such drop is
    // counted in RX_PARK_DROP and every such NAK in RX_SEQ_NAK, which the
    // harness checks.
    function void observe_drop(int side, dn_model_qp qp, dn_roce_packet seen, dn_bytes_t data);
      bit [23:0]   psn;
      string       why;
      int unsigned arrivals;
      psn      = seen.psn;
      why      = "";
      arrivals = qp.expected_arrivals.exists(int'(psn)) ? qp.expected_arrivals[int'(psn)] : 0;
      if (!qp.msn_before.exists(int'(psn))) begin
        why = "no request the QP received starts at that PSN";
      end else if (arrivals == 0) begin
        why = "no copy of that PSN reached the QP while it could expect it";
      end else if (qp.rnr_naks_at.exists(int'(psn)) || qp.seq_nak_at.exists(int'(psn))) begin
        why = "the QP sent a NAK at that PSN before, and no copy of it has been taken since";
      end else if (qp.any_refusal && psn_diff(psn, qp.refused_psn) < 0) begin
        why = $sformatf("the QP sent a NAK at the later PSN %06x already", qp.refused_psn);
      end else if (qp.refused && psn_diff(psn, qp.resent_end) >= 0) begin
        why = $sformatf("the QP NAKed PSN %06x and has been sent again only up to %06x",
                        qp.refused_psn, qp.resent_end);
      end else if (!qp.any_arrival || psn_diff(qp.last_arrival_psn, psn) <= 0) begin
        why = "no later request has reached the QP";
      end else if (psn_diff(psn, qp.last_ack_psn) <= 0) begin
        why = $sformatf("the QP acknowledged PSN %06x before", qp.last_ack_psn);
      end else if (qp.any_answer && psn_diff(psn, qp.last_answer_psn) <= 0) begin
        why = $sformatf("the QP answered PSN %06x before", qp.last_answer_psn);
      end
      if (why != "") begin
        mismatch($sformatf("%s QP %0d sent NAK syndrome %02x PSN %06x, which no request dropped at once explains: %s",
                           side_name[side], qp.qpn, seen.aeth_syndrome, psn, why));
        return;
      end
      check_answer_order(side, qp, psn - 24'd1);

      qp.seq_nak_at[int'(psn)] = 1'b1;
      qp.drops_at_once++;
      qp.drop_frames += qp.executed - qp.start_index[int'(psn)];
      drops_checked[side]++;
      take_nak(side, qp, seen, data);
    endfunction

    // ------------------------------------------------------------------------
    // Answers from the responder resource ring
    // ------------------------------------------------------------------------
    // A QP that holds requests until they are answered keeps one copy per
    // PSN, so when a resent copy reaches the engine before the original is
    // answered, the engine answers both and the model predicts one. A READ
    // response or atomic acknowledge behind the committed PSN that equals
    // what the ring entry holds is taken as that second answer.
    function bit ring_answer(int side, dn_model_qp qp, dn_route_t route, dn_bytes_t data);
      dn_model_engine     engine;
      dn_model_read_entry entry;
      dn_roce_packet      seen;
      dn_roce_packet      answer;
      dn_bytes_t          wanted;
      string              why;
      longint unsigned    offset;
      longint unsigned    length;
      int unsigned        mtu;
      bit                 last;

      engine = engines[side];
      if (!lossy || !qp.commit_on_ack || psn_diff(route.psn, qp.epsn) >= 0) begin
        return 1'b0;
      end
      seen = new();
      if (!seen.unpack(data, why)) begin
        return 1'b0;
      end
      answer        = engine.skeleton(qp);
      answer.opcode = route.opcode;
      answer.psn    = route.psn;
      if (has_aeth(route.opcode)) begin
        answer.aeth_syndrome = AETH_ACK_NO_CREDIT;
        answer.aeth_msn      = seen.aeth_msn;
      end
      if (route.opcode == OP_ATOMIC_ACKNOWLEDGE) begin
        if (!qp.atomic_orig.exists(int'(route.psn))) begin
          return 1'b0;
        end
        answer.atomic_orig = qp.atomic_orig[int'(route.psn)];
      end else begin
        entry = null;
        foreach (qp.read_ring[i]) begin
          if (psn_diff(route.psn, qp.read_ring[i].first_psn) >= 0 &&
              psn_diff(route.psn, qp.read_ring[i].first_psn) < int'(qp.read_ring[i].count)) begin
            entry = qp.read_ring[i];
          end
        end
        if (entry == null) begin
          return 1'b0;
        end
        last = (psn_diff(route.psn, entry.first_psn) == int'(entry.count) - 1);
        if ((route.opcode inside {OP_READ_RESPONSE_LAST, OP_READ_RESPONSE_ONLY}) != last) begin
          return 1'b0;
        end
        mtu    = pmtu_bytes(qp.cfg.pmtu);
        offset = longint'(psn_diff(route.psn, entry.first_psn)) * mtu;
        length = (entry.length - offset < mtu) ? entry.length - offset : mtu;
        answer.payload = engine.read_virtual(entry.rkey, entry.va + offset, length, ACC_REM_READ,
                                             1'b1, qp.cfg.pd);
      end
      wanted = answer.pack();
      return wanted == data;
    endfunction

    // ------------------------------------------------------------------------
    // Requests over a lossy link
    // ------------------------------------------------------------------------
    // The READ request whose response PSNs hold psn past its first one
    function dn_roce_packet read_holding(dn_model_qp qp, bit [23:0] psn);
      dn_roce_packet request;
      int unsigned   mtu;
      int            offset;
      mtu = pmtu_bytes(qp.cfg.pmtu);
      foreach (qp.sent[p]) begin
        request = qp.sent[p];
        if (request.opcode != OP_READ_REQUEST) begin
          continue;
        end
        offset = psn_diff(psn, request.psn);
        if (offset > 0 && offset < int'(packet_count(request.reth_dmalen, mtu))) begin
          return request;
        end
      end
      return null;
    endfunction

    // A new request is the next frame the model builds. A resent one must
    // equal what was sent at its PSN, except a READ resent from its middle,
    // which asks for the rest from the first missing response. AckReq is not
    // compared, since the resent frames move the engine's AckReq count.
    function void observe_request_lossy(int side, dn_model_qp qp, dn_route_t route,
                                        dn_bytes_t data);
      dn_model_engine engine;
      dn_roce_packet  expected;
      dn_roce_packet  original;
      int unsigned    mtu;
      int unsigned    skip;
      int             jump;
      bit             resent;

      engine   = engines[side];
      mtu      = pmtu_bytes(qp.cfg.pmtu);
      resent   = 1'b1;
      expected = null;
      if (qp.sent.exists(int'(route.psn))) begin
        expected = qp.sent[int'(route.psn)];
      end else begin
        original = read_holding(qp, route.psn);
        if (original != null) begin
          skip                 = int'(psn_diff(route.psn, original.psn));
          expected             = original.copy();
          expected.psn         = route.psn;
          expected.reth_va     = original.reth_va + longint'(skip) * mtu;
          expected.reth_dmalen = original.reth_dmalen - 32'(skip * mtu);
        end
      end
      if (expected == null) begin
        resent = 1'b0;
        if (qp.expected_requests.size() == 0) begin
          void'(engine.build_next(qp.qpn));
        end
        if (qp.expected_requests.size() == 0 || qp.expected_requests[0].psn != route.psn) begin
          mismatch($sformatf("%s QP %0d sent %s PSN %06x, which is neither its next PSN nor one it sent before",
                             side_name[side], qp.qpn, opcode_name(route.opcode), route.psn));
          return;
        end
        expected = qp.expected_requests.pop_front();
        qp.sent[int'(route.psn)] = expected;
      end

      // PSNs run on, except a rewind to a PSN sent before or a skip over
      // PSNs that an ACK has already covered
      jump = psn_diff(route.psn, qp.wire_next);
      if (jump < 0 && resent) begin
        qp.restarts++;
      end else if (jump > 0 && psn_diff(route.psn, qp.una_seen) <= 0) begin
        qp.skips++;
      end else if (jump != 0) begin
        mismatch($sformatf("%s QP %0d sent PSN %06x after %06x, which is neither the next PSN nor a rewind (una %06x)",
                           side_name[side], qp.qpn, route.psn, qp.wire_next - 24'd1,
                           qp.una_seen));
      end
      if (resent) begin
        qp.resent_frames++;
        resends_checked[side]++;
      end
      qp.wire_next = route.psn + ((expected.opcode == OP_READ_REQUEST) ?
                                  24'(packet_count(expected.reth_dmalen, mtu)) : 24'd1);
      void'(same_frame(side, expected, data, 1'b1));
    endfunction

    // ------------------------------------------------------------------------
    // Frame delivered to an engine over a lossy link
    // ------------------------------------------------------------------------
    // The engine drops a frame only for the reasons of section 9.1 of the
    // specification. The IPv4 header checksum is not one of them, and the
    // ICRC does not cover it, so a frame whose checksum the link corrupted
    // is taken like any other.
    function void deliver(int side, dn_bytes_t data);
      dn_roce_packet packet;
      string         why;
      trace("delivered", side, data);
      packet = new();
      if (!packet.unpack(data, why)) begin
        if (packet.ipv6 || packet.ipv4_checksum_ok || !packet.icrc_ok) begin
          return;
        end
        bad_checksum_taken[1 - side]++;
      end
      engines[1 - side].receive(packet);
    endfunction

    function void observe_ack(int side, dn_model_qp qp, dn_route_t route, dn_bytes_t data);
      dn_model_engine engine;
      dn_roce_packet  ack;
      dn_roce_packet  kept[$];
      string          why;

      engine = engines[side];
      ack    = new();
      if (!ack.unpack(data, why)) begin
        mismatch($sformatf("%s sent a bad ACK frame (%s)", side_name[side], why));
        return;
      end
      if (ack.aeth_syndrome[7:5] != 3'b000) begin
        if (lossy) begin
          observe_nak(side, qp, ack, data);
        end else if (ack.aeth_syndrome == 8'h60) begin
          observe_drop(side, qp, ack, data);
        end else begin
          observe_refusal(side, qp, ack, data);
        end
        return;
      end
      if (!lossy && qp.refused && psn_diff(route.psn, qp.resent_end) >= 0) begin
        mismatch($sformatf("%s QP %0d ACKs PSN %06x, but refused PSN %06x and has been sent again only up to %06x",
                           side_name[side], qp.qpn, route.psn, qp.refused_psn, qp.resent_end));
        return;
      end
      acks_checked[side]++;
      if (qp.commit_on_ack) begin
        engine.commit_held(qp, route.psn);
        recheck_early();
      end
      if (!qp.msn_at.exists(int'(route.psn)) || psn_diff(route.psn, qp.epsn) >= 0) begin
        mismatch($sformatf("%s QP %0d ACKs PSN %06x, which it has not received (expected PSN %06x)", side_name[side], qp.qpn, route.psn, qp.epsn));
        return;
      end
      if (qp.any_ack && psn_diff(route.psn, qp.last_ack_psn) < 0) begin
        mismatch($sformatf("%s QP %0d ACKs PSN %06x after PSN %06x", side_name[side], qp.qpn,
                           route.psn, qp.last_ack_psn));
      end
      check_answer_order(side, qp, route.psn);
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
      if (!lossy) begin
        engines[1 - side].receive(ack);
      end
    endfunction

    // Rule R14 seen from the ports. An ACK may not pass the response of a
    // READ or atomic it covers. A duplicate's answer is pending from the
    // moment the responder takes it, which the ports do not show, but it
    // takes it after every request that reached it earlier. An ACK beyond
    // the highest of those PSNs was therefore decided while the answer was
    // pending, and one up to it may have been on its way already.
    //
    // On a lossy link a duplicate may also find the receive port without
    // room and be dropped at once (specification, section 10.4), or find
    // the responder's duplicate slots full and be dropped there (rule R15),
    // and it is then never answered. Such an ACK ends the expectation of the
    // duplicate's answer instead. The drop must show in RX_PARK_DROP, and an
    // answer that still comes before another copy of the request is
    // delivered was held past the ACK after all.
    function void check_answer_order(int side, dn_model_qp qp, bit [23:0] psn);
      dn_model_answer answer;
      dn_roce_packet  response;
      dn_roce_packet  kept[$];
      bit             ahead;
      bit             dropped;
      foreach (qp.expected_responses[i]) begin
        response = qp.expected_responses[i];
        dropped  = 1'b0;
        if (response.opcode != OP_ACKNOWLEDGE) begin
          if ($cast(answer, response)) begin
            ahead   = psn_diff(psn, answer.received_end) > 0;
            dropped = ahead && lossy;
          end else begin
            ahead = psn_diff(response.psn, psn) <= 0;
          end
          if (ahead && !dropped) begin
            mismatch($sformatf("%s QP %0d ACKs PSN %06x ahead of its %s PSN %06x",
                               side_name[side], qp.qpn, psn, opcode_name(response.opcode),
                               response.psn));
            return;
          end
        end
        if (dropped) begin
          qp.dropped_duplicate[int'(response.psn)] = 1'b1;
          if (response.opcode inside {OP_ATOMIC_ACKNOWLEDGE, OP_READ_RESPONSE_FIRST,
                                      OP_READ_RESPONSE_ONLY}) begin
            duplicates_dropped[side]++;
          end
        end else begin
          kept.push_back(response);
        end
      end
      qp.expected_responses = kept;
    endfunction

    // A NAK must be one the responder model allowed, once.
    function void observe_nak(int side, dn_model_qp qp, dn_roce_packet seen, dn_bytes_t data);
      dn_roce_packet nak;
      int            found;
      dn_nak_t       allowed;
      if (qp.commit_on_ack) begin
        engines[side].commit_held(qp, seen.psn - 24'd1);
        // An RNR NAK at the expected PSN refuses that request, for an empty
        // receive queue or, by rule R22, for the receive cap. Neither
        // commits it, and the requester sends it again.
        if (seen.aeth_syndrome[7:5] == 3'b001) begin
          if (qp.epsn == seen.psn && seen.aeth_syndrome[4:0] == qp.cfg.min_rnr) begin
            allowed.psn      = seen.psn;
            allowed.syndrome = seen.aeth_syndrome;
            allowed.msn      = qp.msn;
            qp.naks_allowed.push_back(allowed);
            qp.rnr_naks_sent++;
          end
        end else if (seen.aeth_syndrome == 8'h60 && qp.epsn == seen.psn) begin
          allowed.psn      = seen.psn;
          allowed.syndrome = seen.aeth_syndrome;
          allowed.msn      = qp.msn;
          qp.naks_allowed.push_back(allowed);
        end
        recheck_early();
      end
      found = -1;
      foreach (qp.naks_allowed[i]) begin
        if (qp.naks_allowed[i].psn == seen.psn &&
            qp.naks_allowed[i].syndrome == seen.aeth_syndrome) begin
          found = i;
          break;
        end
      end
      if (found < 0) begin
        mismatch($sformatf("%s QP %0d sent NAK syndrome %02x PSN %06x, which the model does not allow (expected PSN %06x)",
                           side_name[side], qp.qpn, seen.aeth_syndrome, seen.psn, qp.epsn));
        return;
      end
      naks_checked[side]++;
      nak               = engines[side].make_ack(qp, seen.psn, qp.naks_allowed[found].msn);
      nak.aeth_syndrome = seen.aeth_syndrome;
      qp.naks_allowed.delete(found);
      qp.response_frames++;
      void'(same_frame(side, nak, data));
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
      if (qp.commit_on_ack && !send && qp.expected_recv_cqes.size() == 0) begin
        early_side.push_back(side);
        early_cqn.push_back(cqn);
        early_data.push_back(data);
        cqes_checked[side]--;
        return;
      end
      if (keep_cqes) begin
        cqe_log[side].push_back(seen);
        cqe_log_cqn[side].push_back(cqn);
      end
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

      // A receive success not yet acknowledged must be by the end of the run,
      // in any state (specification, section 8.5), and one that the QP's
      // error left to the engine's ACKs may be a flush instead.
      if (!send && wanted.status == 8'd0 && psn_diff(wanted.last_psn, qp.covered_psn) > 0) begin
        if (wanted.ack_decides && seen.status == CQE_FLUSHED) begin
          wanted.status         = CQE_FLUSHED;
          wanted.opcode_free    = 1'b1;
          wanted.check_byte_len = 1'b0;
          wanted.flags[CQEF_IMM] = 1'b0;
          qp.flushed_uncovered  = 1'b1;
          qp.flushed_psn        = wanted.last_psn;
        end else if (seen.status == 8'd0) begin
          qp.success_unacked.push_back(wanted.last_psn);
        end
      end
      diff   = "";
      if (!wanted.opcode_free && seen.opcode != wanted.opcode) diff = {diff, " opcode"};
      if (seen.status != wanted.status) diff = {diff, " status"};
      if (seen.wqe_index != wanted.wqe_index) diff = {diff, " index"};
      if (seen.flags != wanted.flags) diff = {diff, " flags"};
      if (wanted.check_byte_len && seen.byte_len != wanted.byte_len) diff = {diff, " length"};
      if (!wanted.opcode_free && seen.imm != wanted.imm) diff = {diff, " immediate"};
      if (seen.srqn != wanted.srqn) diff = {diff, $sformatf(" SRQN %0d/%0d", wanted.srqn, seen.srqn)};
      if (diff != "") begin
        mismatch($sformatf("%s CQ %0d CQE differs in%s: expected %s, seen %s",
                           side_name[side], cqn, diff, describe_cqe(wanted),
                           describe_cqe(seen)));
      end
    endfunction

    // Receive CQEs held back are checked once the model has committed the
    // requests they complete.
    function void recheck_early();
      int          sides[$];
      int unsigned cqns[$];
      dn_bytes_t   datas[$];
      sides      = early_side;
      cqns       = early_cqn;
      datas      = early_data;
      early_side = {};
      early_cqn  = {};
      early_data = {};
      foreach (sides[i]) begin
        check_cqe(sides[i], cqns[i], datas[i]);
      end
    endfunction

    // ------------------------------------------------------------------------
    // End of traffic
    // ------------------------------------------------------------------------
    function bit idle();
      return engines[0].idle() && engines[1].idle() && early_side.size() == 0;
    endfunction

    // answers left to duplicates at the end count as dropped duplicates
    function void give_up_answers();
      for (int side = 0; side < 2; side++) begin
        duplicates_dropped[side] += engines[side].give_up_answers();
      end
    endfunction

    function string busy_reason();
      if (early_side.size() != 0) begin
        return $sformatf("%0d receive CQEs seen ahead of the ACKs for their data",
                         early_side.size());
      end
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
        if (lossy) begin
          $display("board %s: %0d resent requests and %0d NAKs checked", side_name[side],
                   resends_checked[side], naks_checked[side]);
          $display("board %s: %0d duplicate READs and atomics taken as dropped",
                   side_name[side], duplicates_dropped[side]);
        end else begin
          $display("board %s: %0d RNR NAKs of rule R22 and %0d resent requests checked",
                   side_name[side], refusals_checked[side], resends_checked[side]);
          $display("board %s: %0d RNR NAKs repeated a PSN, %0d were ignored in a pause and %0d came near its end",
                   side_name[side], engines[side].repeat_refusals(),
                   engines[1 - side].rnr_naks_ignored(), engines[1 - side].rnr_naks_unsure());
          if (drops_checked[side] != 0) begin
            $display("board %s: %0d sequence NAKs after requests dropped at once checked, %0d resends on them, %0d ignored in a recovery",
                     side_name[side], drops_checked[side], engines[1 - side].sequence_resends(),
                     engines[1 - side].sequence_naks_ignored());
          end
        end
        if (bad_checksum_taken[side] != 0) begin
          $display("board %s: %0d frames taken with an IPv4 header checksum the link corrupted",
                   side_name[side], bad_checksum_taken[side]);
        end
        if (ring_answers[side] != 0) begin
          $display("board %s: %0d second answers to held copies taken from the ring",
                   side_name[side], ring_answers[side]);
        end
        if (staged_after_error[side] != 0) begin
          $display("board %s: %0d frames staged before an error left after it", side_name[side],
                   staged_after_error[side]);
        end
      end
      $display("board: %0d mismatches", mismatches);
    endfunction
  endclass

endpackage
