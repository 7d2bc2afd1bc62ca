// ----------------------------------------------------------------------------
// dn_model_pkg.sv
// Transport reference model of one engine
// ----------------------------------------------------------------------------
package dn_model_pkg;

  import dn_tb_pkg::*;
  import dn_roce_pkg::*;

  // ==========================================================================
  // Host structure sizes and codes
  // ==========================================================================
  localparam int unsigned QPC_BYTES       = 128;
  localparam int unsigned SEND_WQE_BYTES  = 128;
  localparam int unsigned RECV_WQE_BYTES  = 64;
  localparam int unsigned CQE_BYTES       = 64;
  localparam int unsigned MPT_BYTES       = 32;
  localparam int unsigned MTT_BYTES       = 8;
  localparam int unsigned EQE_BYTES       = 16;
  localparam int unsigned RRE_QP_BYTES    = 512;
  localparam int unsigned MAX_SGE         = 4;

  // work request opcodes
  localparam bit [7:0] WOP_SEND           = 8'd0;
  localparam bit [7:0] WOP_SEND_IMM       = 8'd1;
  localparam bit [7:0] WOP_WRITE          = 8'd2;
  localparam bit [7:0] WOP_WRITE_IMM      = 8'd3;
  localparam bit [7:0] WOP_READ           = 8'd4;
  localparam bit [7:0] WOP_CMP_SWAP       = 8'd5;
  localparam bit [7:0] WOP_FETCH_ADD      = 8'd6;

  // send WQE flags
  localparam int unsigned WQEF_SIGNALED   = 0;
  localparam int unsigned WQEF_FENCE      = 1;
  localparam int unsigned WQEF_SOLICITED  = 2;

  // CQE opcodes and flags
  localparam bit [7:0] CQE_OP_RECV        = 8'h80;
  localparam bit [7:0] CQE_OP_RECV_IMM    = 8'h81;
  localparam bit [7:0] CQE_OP_WRITE_IMM   = 8'h82;
  localparam int unsigned CQEF_SEND       = 0;
  localparam int unsigned CQEF_IMM        = 1;
  localparam int unsigned CQEF_SRQ        = 2;

  // QP connection flags
  localparam int unsigned QPF_IPV6        = 0;
  localparam int unsigned QPF_REM_WRITE   = 1;
  localparam int unsigned QPF_REM_READ    = 2;
  localparam int unsigned QPF_REM_ATOMIC  = 3;
  localparam int unsigned QPF_SRQ         = 4;
  localparam int unsigned QPF_RATE_LIMIT  = 5;

  // memory key access
  localparam int unsigned ACC_LOCAL_WRITE = 0;
  localparam int unsigned ACC_REM_READ    = 1;
  localparam int unsigned ACC_REM_WRITE   = 2;
  localparam int unsigned ACC_REM_ATOMIC  = 3;
  localparam int unsigned ACC_VALID       = 7;

  // path MTU codes
  localparam bit [2:0] PMTU_1024          = 3'd3;
  localparam bit [2:0] PMTU_2048          = 3'd4;
  localparam bit [2:0] PMTU_4096          = 3'd5;

  // QP states
  localparam bit [2:0] QPS_RESET          = 3'd0;
  localparam bit [2:0] QPS_INIT           = 3'd1;
  localparam bit [2:0] QPS_RTR            = 3'd2;
  localparam bit [2:0] QPS_RTS            = 3'd3;
  localparam bit [2:0] QPS_ERROR          = 3'd6;

  // completion status
  localparam bit [7:0] CQE_LOCAL_QP_OP    = 8'd2;
  localparam bit [7:0] CQE_FLUSHED        = 8'd4;

  // AETH
  localparam bit [7:0] AETH_ACK_NO_CREDIT = 8'h1f;

  localparam longint unsigned PAGE_4K     = 64'h1000;
  localparam longint unsigned PAGE_2M     = 64'h20_0000;

  // ==========================================================================
  // Host structures
  // ==========================================================================
  typedef struct packed {
    bit [31:0] lkey;
    bit [31:0] length;
    bit [63:0] addr;
  } dn_sge_t;

  typedef struct {
    bit [7:0]  op;
    bit [7:0]  flags;
    bit [7:0]  num_sge;
    bit [31:0] imm;
    bit [63:0] raddr;
    bit [31:0] rkey;
    bit [63:0] compare;
    bit [63:0] swap_add;
    dn_sge_t   sge0;
    dn_sge_t   sge1;
    dn_sge_t   sge2;
    dn_sge_t   sge3;
  } dn_send_wqe_t;

  typedef struct {
    dn_sge_t sge0;
    dn_sge_t sge1;
    dn_sge_t sge2;
    dn_sge_t sge3;
  } dn_recv_wqe_t;

  typedef struct {
    bit [23:0] qpn;
    bit [7:0]  opcode;
    bit [7:0]  status;
    bit [15:0] wqe_index;
    bit [7:0]  flags;
    bit [31:0] byte_len;
    bit        check_byte_len;
    bit        opcode_free;
    bit [31:0] imm;
    bit [7:0]  srqn;
    bit        phase;
    // receive success of a QP gone to ERROR, decided by the engine's ACKs
    bit        ack_decides;
    bit [23:0] last_psn;
  } dn_cqe_t;

  typedef struct {
    longint unsigned addr;
    int unsigned     length;
  } dn_chunk_t;

  // ==========================================================================
  // Byte and field helpers
  // ==========================================================================
  function automatic dn_bytes_t line_to_bytes(bit [1023:0] line, int unsigned count);
    dn_bytes_t data;
    for (int unsigned i = 0; i < count; i++) begin
      data.push_back(line[8*i+:8]);
    end
    return data;
  endfunction

  function automatic bit [1023:0] bytes_to_line(dn_bytes_t data);
    bit [1023:0] line;
    line = '0;
    foreach (data[i]) begin
      if (i < 128) begin
        line[8*i+:8] = data[i];
      end
    end
    return line;
  endfunction

  function automatic dn_sge_t wqe_sge(dn_send_wqe_t wqe, int unsigned n);
    case (n)
      0:       return wqe.sge0;
      1:       return wqe.sge1;
      2:       return wqe.sge2;
      default: return wqe.sge3;
    endcase
  endfunction

  function automatic dn_sge_t recv_sge(dn_recv_wqe_t wqe, int unsigned n);
    case (n)
      0:       return wqe.sge0;
      1:       return wqe.sge1;
      2:       return wqe.sge2;
      default: return wqe.sge3;
    endcase
  endfunction

  function automatic dn_bytes_t pack_send_wqe(dn_send_wqe_t wqe);
    bit [1023:0] line;
    line            = '0;
    line[7:0]       = wqe.op;
    line[15:8]      = wqe.flags;
    line[23:16]     = wqe.num_sge;
    line[63:32]     = wqe.imm;
    line[127:64]    = wqe.raddr;
    line[159:128]   = wqe.rkey;
    line[255:192]   = wqe.compare;
    line[319:256]   = wqe.swap_add;
    line[639:512]   = wqe.sge0;
    line[767:640]   = wqe.sge1;
    line[895:768]   = wqe.sge2;
    line[1023:896]  = wqe.sge3;
    return line_to_bytes(line, SEND_WQE_BYTES);
  endfunction

  function automatic dn_bytes_t pack_recv_wqe(dn_recv_wqe_t wqe);
    bit [1023:0] line;
    line            = '0;
    line[127:0]     = wqe.sge0;
    line[255:128]   = wqe.sge1;
    line[383:256]   = wqe.sge2;
    line[511:384]   = wqe.sge3;
    return line_to_bytes(line, RECV_WQE_BYTES);
  endfunction

  function automatic dn_bytes_t pack_cqe(dn_cqe_t cqe);
    bit [1023:0] line;
    line            = '0;
    line[23:0]      = cqe.qpn;
    line[39:32]     = cqe.opcode;
    line[47:40]     = cqe.status;
    line[63:48]     = cqe.wqe_index;
    line[71:64]     = cqe.flags;
    line[127:96]    = cqe.byte_len;
    line[159:128]   = cqe.imm;
    line[199:192]   = cqe.srqn;
    line[511]       = cqe.phase;
    return line_to_bytes(line, CQE_BYTES);
  endfunction

  // Returns the CQE and, in reserved, every bit outside the defined fields.
  function automatic dn_cqe_t unpack_cqe(dn_bytes_t data, output bit [511:0] reserved);
    bit [1023:0] line;
    dn_cqe_t     cqe;
    line               = bytes_to_line(data);
    cqe.qpn            = line[23:0];
    cqe.opcode         = line[39:32];
    cqe.status         = line[47:40];
    cqe.wqe_index      = line[63:48];
    cqe.flags          = line[71:64];
    cqe.byte_len       = line[127:96];
    cqe.check_byte_len = 1'b1;
    cqe.imm            = line[159:128];
    cqe.srqn           = line[199:192];
    cqe.phase          = line[511];
    reserved           = line[511:0];
    reserved[23:0]     = '0;
    reserved[71:32]    = '0;
    reserved[159:96]   = '0;
    reserved[199:192]  = '0;
    reserved[511]      = 1'b0;
    return cqe;
  endfunction

  function automatic string describe_cqe(dn_cqe_t cqe);
    return $sformatf("qp %0d op %02x status %0d index %0d flags %02x len %0d imm %08x",
                     cqe.qpn, cqe.opcode, cqe.status, cqe.wqe_index, cqe.flags,
                     cqe.byte_len, cqe.imm);
  endfunction

  function automatic int psn_diff(bit [23:0] a, bit [23:0] b);
    bit [23:0] difference;
    difference = a - b;
    return int'(signed'(difference));
  endfunction

  function automatic int unsigned pmtu_bytes(bit [2:0] code);
    case (code)
      PMTU_1024: return 1024;
      PMTU_2048: return 2048;
      PMTU_4096: return 4096;
      default:   return 0;
    endcase
  endfunction

  function automatic int unsigned packet_count(longint unsigned length, int unsigned mtu);
    if (length == 0) begin
      return 1;
    end
    return int'((length + mtu - 1) / mtu);
  endfunction

  // ==========================================================================
  // Engine configuration
  // ==========================================================================
  class dn_engine_config;
    bit [47:0]   mac          = 48'h02_00_00_00_00_01;
    bit [31:0]   ipv4         = 32'h0a00_0001;
    bit [127:0]  ipv6         = 128'hfd00_0000_0000_0000_0000_0000_0000_0001;
    int unsigned ack_req_intv = 16;
    int unsigned ack_coalesce = 8;
    int unsigned timer_tick   = 1024;
  endclass

  // ==========================================================================
  // QP connection segment
  // ==========================================================================
  class dn_qp_config;
    bit [63:0]  sq_base     = 0;
    bit [3:0]   sq_log      = 6;
    bit [63:0]  rq_base     = 0;
    bit [3:0]   rq_log      = 6;
    bit [127:0] dip         = 0;
    bit [47:0]  dmac        = 0;
    bit [15:0]  udp_sport   = 16'hc000;
    bit [23:0]  dqpn        = 0;
    bit [7:0]   flags       = 8'h0e;
    bit [2:0]   pmtu        = PMTU_4096;
    bit [2:0]   class_id    = 0;
    bit [3:0]   prefetch    = 4;
    bit [7:0]   tclass      = 0;
    bit [7:0]   hop_limit   = 8'd64;
    bit [15:0]  pkey        = 16'hffff;
    bit [9:0]   scqn        = 0;
    bit [9:0]   rcqn        = 0;
    bit [7:0]   srqn        = 0;
    bit [2:0]   retry_cnt   = 7;
    bit [2:0]   rnr_retry   = 7;
    bit [4:0]   timeout     = 14;
    bit [4:0]   min_rnr     = 1;
    bit [3:0]   max_rd_atom = 15;
    bit [7:0]   slot_budget = 16;
    bit [15:0]  pd          = 1;
    bit [15:0]  rate        = 0;

    // initial PSNs, written in the engine segments and by the modify commands
    bit [23:0]  sq_psn      = 0;
    bit [23:0]  epsn        = 0;

    function dn_qp_config copy();
      dn_qp_config other;
      other = new();
      other.sq_base     = sq_base;
      other.sq_log      = sq_log;
      other.rq_base     = rq_base;
      other.rq_log      = rq_log;
      other.dip         = dip;
      other.dmac        = dmac;
      other.udp_sport   = udp_sport;
      other.dqpn        = dqpn;
      other.flags       = flags;
      other.pmtu        = pmtu;
      other.class_id    = class_id;
      other.prefetch    = prefetch;
      other.tclass      = tclass;
      other.hop_limit   = hop_limit;
      other.pkey        = pkey;
      other.scqn        = scqn;
      other.rcqn        = rcqn;
      other.srqn        = srqn;
      other.retry_cnt   = retry_cnt;
      other.rnr_retry   = rnr_retry;
      other.timeout     = timeout;
      other.min_rnr     = min_rnr;
      other.max_rd_atom = max_rd_atom;
      other.slot_budget = slot_budget;
      other.pd          = pd;
      other.rate        = rate;
      other.sq_psn      = sq_psn;
      other.epsn        = epsn;
      return other;
    endfunction

    function bit ipv6();
      return flags[QPF_IPV6];
    endfunction

    // Whole 128-byte line as software writes it before QP_CREATE.
    function dn_bytes_t context_bytes();
      bit [1023:0] line;
      line = '0;

      // connection segment
      line[63:0]    = {sq_base[63:4], sq_log};
      line[127:64]  = {rq_base[63:4], rq_log};
      for (int i = 0; i < 16; i++) begin
        line[128+8*i+:8] = dip[127-8*i-:8];
      end
      for (int i = 0; i < 6; i++) begin
        line[256+8*i+:8] = dmac[47-8*i-:8];
      end
      line[319:304] = udp_sport;
      line[343:320] = dqpn;
      line[351:344] = flags;
      line[354:352] = pmtu;
      line[362:360] = class_id;
      line[367:364] = prefetch;
      line[375:368] = tclass;
      line[383:376] = hop_limit;
      line[399:384] = pkey;
      line[409:400] = scqn;
      line[425:416] = rcqn;
      line[439:432] = srqn;
      line[442:440] = retry_cnt;
      line[446:444] = rnr_retry;
      line[452:448] = timeout;
      line[460:456] = min_rnr;
      line[467:464] = max_rd_atom;
      line[479:472] = slot_budget;
      line[495:480] = pd;
      line[511:496] = rate;

      // requester segment
      line[512+23:512]  = sq_psn;
      line[512+26:512+24] = retry_cnt;
      line[512+30:512+28] = rnr_retry;
      line[512+55:512+32] = sq_psn;
      line[512+119:512+96] = sq_psn;

      // responder segment, state RESET
      line[512+279:512+256] = epsn;
      line[512+282:512+280] = QPS_RESET;
      line[512+375:512+352] = epsn - 24'd1;
      return line_to_bytes(line, QPC_BYTES);
    endfunction
  endclass

  // ==========================================================================
  // Memory region
  // ==========================================================================
  class dn_model_region;
    int unsigned     index;
    bit [7:0]        tag;
    bit [63:0]       base_va;
    bit [63:0]       length;
    bit [7:0]        access;
    bit              page_2m;
    bit [15:0]       pd;
    bit [31:0]       mtt_base;
    longint unsigned pages[$];

    function bit [31:0] key();
      return {index[23:0], tag};
    endfunction

    function longint unsigned page_bytes();
      return page_2m ? PAGE_2M : PAGE_4K;
    endfunction

    function dn_bytes_t mpt_bytes();
      bit [1023:0] line;
      line            = '0;
      line[63:0]      = base_va;
      line[127:64]    = length;
      line[135:128]   = tag;
      line[143:136]   = access;
      line[144]       = page_2m;
      line[175:160]   = pd;
      line[223:192]   = mtt_base;
      return line_to_bytes(line, MPT_BYTES);
    endfunction
  endclass

  // ==========================================================================
  // Memory image
  // ==========================================================================
  class dn_model_memory;
    bit [1023:0] lines[longint unsigned];

    function byte unsigned peek(longint unsigned addr);
      longint unsigned line;
      line = addr >> 7;
      if (!lines.exists(line)) begin
        return 8'h00;
      end
      return lines[line][8*(addr%128)+:8];
    endfunction

    function void poke(longint unsigned addr, byte unsigned value);
      longint unsigned line;
      line = addr >> 7;
      if (!lines.exists(line)) begin
        lines[line] = '0;
      end
      lines[line][8*(addr%128)+:8] = value;
    endfunction

    function void write_bytes(longint unsigned addr, dn_bytes_t data);
      foreach (data[i]) begin
        poke(addr + i, data[i]);
      end
    endfunction

    function dn_bytes_t read_bytes(longint unsigned addr, int unsigned length);
      dn_bytes_t data;
      for (int unsigned i = 0; i < length; i++) begin
        data.push_back(peek(addr + i));
      end
      return data;
    endfunction

    function bit [63:0] read64(longint unsigned addr);
      bit [63:0] value;
      for (int i = 0; i < 8; i++) begin
        value[8*i+:8] = peek(addr + i);
      end
      return value;
    endfunction

    function void write64(longint unsigned addr, bit [63:0] value);
      for (int i = 0; i < 8; i++) begin
        poke(addr + i, value[8*i+:8]);
      end
    endfunction
  endclass

  // ==========================================================================
  // Send WQE in flight
  // ==========================================================================
  class dn_model_work;
    int unsigned     index;
    dn_send_wqe_t    wqe;
    longint unsigned length;
    bit [23:0]       first_psn;
    bit [23:0]       last_psn;
    bit              done;
    bit [23:0]       response_next;
    // nonzero for a WQE that fails without a frame
    bit [7:0]        status;
  endclass

  // ==========================================================================
  // Responder resource entry and NAK the responder may send
  // ==========================================================================
  class dn_model_read_entry;
    bit [23:0]       first_psn;
    int unsigned     count;
    bit [63:0]       va;
    bit [31:0]       rkey;
    longint unsigned length;
  endclass

  typedef struct {
    bit [23:0] psn;
    bit [7:0]  syndrome;
    bit [23:0] msn;
  } dn_nak_t;

  // Answer to a duplicate READ or atomic. The responder took the duplicate
  // after every request that reached it earlier, so an ACK beyond the
  // highest PSN of those requests was decided while the answer was pending.
  class dn_model_answer extends dn_roce_packet;
    bit [23:0] received_end;
  endclass

  // ==========================================================================
  // Shared receive queue
  // ==========================================================================
  class dn_model_srq;
    int unsigned  srqn;
    dn_recv_wqe_t ring[int unsigned];
    int unsigned  doorbell;
    int unsigned  taken;
  endclass

  // ==========================================================================
  // QP
  // ==========================================================================
  class dn_model_qp;
    int unsigned     qpn;
    dn_qp_config     cfg;
    bit [2:0]        state;

    // requester
    dn_send_wqe_t    sq[int unsigned];
    bit              sq_unread[int unsigned];
    int unsigned     sq_doorbell;
    int unsigned     sq_built;
    bit [23:0]       next_psn;
    int unsigned     since_ackreq;
    dn_model_work    pending[$];

    // responder
    dn_recv_wqe_t    rq[int unsigned];
    int unsigned     rq_doorbell;
    int unsigned     rq_taken;
    bit [23:0]       epsn;
    bit [23:0]       msn;
    int unsigned     ack_count;
    bit              in_send;
    bit              in_write;
    bit              write_imm_wqe;
    int unsigned     recv_index;
    longint unsigned recv_offset;
    bit [63:0]       write_va;
    bit [31:0]       write_rkey;
    longint unsigned write_length;
    bit [23:0]       msn_at[int unsigned];
    bit [23:0]       last_ack_psn;
    bit              any_ack;

    // Highest PSN that an ACK, NAK or response of the engine has covered,
    // in any state, the last PSN of the newest receive WQE flushed while no
    // such frame covered it, and the last PSNs of receive successes checked
    // while none covered them
    bit [23:0]       covered_psn;
    bit              flushed_uncovered;
    bit [23:0]       flushed_psn;
    bit [23:0]       success_unacked[$];

    // predictions not yet matched
    dn_roce_packet   expected_requests[$];
    dn_roce_packet   expected_responses[$];
    dn_roce_packet   held_answers[$];
    dn_cqe_t         expected_send_cqes[$];
    dn_cqe_t         expected_recv_cqes[$];

    // statistics
    longint unsigned request_frames;
    longint unsigned response_frames;
    longint unsigned send_completions;
    longint unsigned recv_completions;
    longint unsigned dropped_in_error;

    // loss and retransmission
    dn_roce_packet      sent[int unsigned];
    bit [23:0]          wire_next;
    bit                 wire_started;
    bit [23:0]          una_seen;
    bit [23:0]          acked_through;
    bit                 any_acked;
    int unsigned        restarts;
    int unsigned        skips;
    int unsigned        resent_frames;
    bit                 nak_pending;
    dn_nak_t            naks_allowed[$];
    dn_model_read_entry read_ring[$];
    int unsigned        rnr_naks_sent;
    int unsigned        seq_naks_sent;
    int unsigned        rnr_left;
    int unsigned        rnr_naks_taken;
    int unsigned        duplicates;
    bit [63:0]          atomic_orig[int unsigned];

    // Response PSNs of duplicates taken as dropped at the receive port,
    // until another copy of their request is delivered
    bit                 dropped_duplicate[int unsigned];

    // receive WQE of the message in progress, from the RQ or the SRQ
    dn_recv_wqe_t       recv_wqe;

    // Requests held until the engine's ACK or NAK shows they were committed,
    // for a QP whose engine may drop requests before commit.
    bit                 commit_on_ack;
    bit                 committing;
    dn_roce_packet      held[int unsigned];

    // highest PSN of the requests received so far, and before the current one
    bit [23:0]          received_end;
    bit [23:0]          received_before;

    // Lossless refusals of rule R22, requester side: frames sent and not yet
    // acknowledged, the RNR NAK's rewind still to come and the resend under way
    dn_roce_packet      unacked[$];
    bit [23:0]          sent_end;
    bit                 rewind_due;
    bit [23:0]          rewind_psn;
    longint unsigned    rewind_after;
    bit                 resending;
    bit [23:0]          resend_psn;
    bit                 ackreq_free;
    int unsigned        rnr_resends;
    int unsigned        rnr_naks_ignored;
    int unsigned        rnr_naks_unsure;

    // Lossless refusals of rule R22, responder side. The model executes each
    // request once, when it is first sent, so a refused request and the ones
    // behind it are not executed again when they are resent.
    bit [23:0]          msn_before[int unsigned];
    int unsigned        start_index[int unsigned];
    int unsigned        executed;
    bit                 refused;
    bit                 any_refusal;
    bit [23:0]          refused_psn;
    bit [23:0]          resent_end;
    bit [23:0]          last_answer_psn;
    bit                 any_answer;
    int unsigned        refusals;
    int unsigned        refusal_frames;
    int unsigned        repeat_refusals;

    // Copies of each PSN that reached the QP while they could be its
    // expected PSN, and the RNR NAKs of rule R22 sent for each
    int unsigned        expected_arrivals[int unsigned];
    int unsigned        rnr_naks_at[int unsigned];

    // Requests dropped at once for want of a refusal cell on a lossless
    // link, responder side. Each shows as the sequence NAK that the next
    // request draws at its PSN.
    bit                 seq_nak_at[int unsigned];
    int unsigned        drops_at_once;
    int unsigned        drop_frames;
    bit                 any_arrival;
    bit [23:0]          last_arrival_psn;

    // Sequence NAKs after such a drop, requester side, and the recovery of
    // rule R5 that makes it ignore one
    bit                 rewind_on_sequence;
    bit                 recovering;
    bit [23:0]          recovery_end;
    int unsigned        sequence_resends;
    int unsigned        sequence_naks_ignored;

    // left out of the quiescence check, for a QP whose peer never answers
    bit                 abandoned;

    // cycle in which the model moved the QP to ERROR
    longint unsigned    error_since;
  endclass

  // ==========================================================================
  // Engine
  // ==========================================================================
  class dn_model_engine;
    string             name;
    dn_engine_config   cfg;
    dn_model_memory    mem;
    dn_model_region    regions[int unsigned];
    dn_model_qp        qps[int unsigned];
    int unsigned       by_dqpn[int unsigned];
    int unsigned       errors;
    bit                lossy;
    dn_model_srq       srqs[int unsigned];

    // Atomics of different QPs to one address execute in commit order, which
    // the model does not know, so their original values are taken as sent.
    bit                atomic_order_free;

    // After a reset of the engine alone, frames for the QPs it had before
    // are dropped by the engine, and counted here.
    bit                drop_unknown;
    longint unsigned   stale_frames;

    // current cycle, kept by the testbench
    longint unsigned   now;

    function new(string engine_name);
      name = engine_name;
      cfg  = new();
      mem  = new();
    endfunction

    function void fail(string message);
      errors++;
      $error("model %s: %s", name, message);
    endfunction

    // ------------------------------------------------------------------------
    // Objects
    // ------------------------------------------------------------------------
    function void add_region(dn_model_region region);
      regions[region.index] = region;
    endfunction

    function dn_model_qp add_qp(int unsigned qpn, dn_qp_config qp_cfg);
      dn_model_qp qp;
      if (qps.exists(qpn)) begin
        fail($sformatf("QP %0d created twice", qpn));
      end
      if (by_dqpn.exists(qp_cfg.dqpn)) begin
        fail($sformatf("QPs %0d and %0d share destination QP %0d, so frames cannot be routed",
                       by_dqpn[qp_cfg.dqpn], qpn, qp_cfg.dqpn));
      end
      if (pmtu_bytes(qp_cfg.pmtu) == 0) begin
        fail($sformatf("QP %0d has path MTU code %0d", qpn, qp_cfg.pmtu));
      end
      qp              = new();
      qp.qpn          = qpn;
      qp.cfg          = qp_cfg.copy();
      qp.state        = QPS_RESET;
      qp.next_psn     = qp_cfg.sq_psn;
      qp.epsn         = qp_cfg.epsn;
      qp.msn          = 0;
      qp.last_ack_psn = qp_cfg.epsn - 24'd1;
      qp.covered_psn  = qp_cfg.epsn - 24'd1;
      qp.received_end = qp_cfg.epsn - 24'd1;
      qp.wire_next    = qp_cfg.sq_psn;
      qp.una_seen     = qp_cfg.sq_psn;
      qp.sent_end     = qp_cfg.sq_psn;
      qp.rnr_left     = qp_cfg.rnr_retry;
      qps[qpn]        = qp;
      by_dqpn[qp_cfg.dqpn] = qpn;
      return qp;
    endfunction

    function dn_model_qp qp_of(int unsigned qpn);
      if (!qps.exists(qpn)) begin
        fail($sformatf("QP %0d is not known", qpn));
        return null;
      end
      return qps[qpn];
    endfunction

    // Connection segment reloaded by QP_MODIFY. Packets built later use it.
    function void modify_connection(int unsigned qpn, dn_qp_config qp_cfg);
      dn_model_qp qp;
      qp = qp_of(qpn);
      if (qp == null) begin
        return;
      end
      if (qp_cfg.dqpn != qp.cfg.dqpn) begin
        fail($sformatf("QP %0d changes its destination QP, which the model does not follow", qpn));
      end
      qp.cfg = qp_cfg.copy();
    endfunction

    // Status of a QP_MODIFY by the state changes of section 8.1 of the
    // specification, where a modify that keeps the state is a reload. The
    // expected-PSN bit is taken only from INIT to RTR and the SQ-PSN bit only
    // from RTR to RTS, and either on another change, one that keeps the state
    // included, is refused with status 2.
    function bit [7:0] modify_status(int unsigned qpn, bit [2:0] state, bit set_sq_psn,
                                     bit set_epsn);
      dn_model_qp qp;
      bit         allowed;
      qp = qp_of(qpn);
      if (qp == null) begin
        return 8'd2;
      end
      allowed = (qp.state == QPS_RESET && state == QPS_INIT) ||
                (qp.state == QPS_INIT && state == QPS_RTR) ||
                (qp.state == QPS_RTR && state == QPS_RTS) ||
                state == QPS_ERROR || state == QPS_RESET || state == qp.state;
      if (set_epsn && !(qp.state == QPS_INIT && state == QPS_RTR)) begin
        allowed = 1'b0;
      end
      if (set_sq_psn && !(qp.state == QPS_RTR && state == QPS_RTS)) begin
        allowed = 1'b0;
      end
      return allowed ? 8'd0 : 8'd2;
    endfunction

    // Status of QP_CREATE by section 4.2 of the specification: 2 for a QPN
    // out of range or a QP that exists, 3 when the load of its context line
    // meets a host memory error. Only software's QPs are known, so the test
    // says whether the load fails.
    function bit [7:0] create_qp_status(int unsigned qpn, bit load_error);
      if (qpn >= 16384 || qps.exists(qpn)) begin
        return 8'd2;
      end
      return load_error ? 8'd3 : 8'd0;
    endfunction

    // Status of SRQ_CREATE and SRQ_DESTROY, 2 for an SRQ that exists and one
    // that does not. A destroy that succeeds forgets the SRQ.
    function bit [7:0] create_srq_status(int unsigned srqn);
      return srqs.exists(srqn) ? 8'd2 : 8'd0;
    endfunction

    function bit [7:0] destroy_srq_status(int unsigned srqn);
      if (!srqs.exists(srqn)) begin
        return 8'd2;
      end
      srqs.delete(srqn);
      return 8'd0;
    endfunction

    // PSNs that an accepted QP_MODIFY sets. Only a QP that has neither sent
    // nor received a request takes them.
    function void modify_psns(int unsigned qpn, bit set_sq_psn, bit [23:0] sq_psn, bit set_epsn,
                              bit [23:0] epsn);
      dn_model_qp qp;
      qp = qp_of(qpn);
      if (qp == null) begin
        return;
      end
      if (set_sq_psn) begin
        if (qp.sq_built != 0) begin
          fail($sformatf("QP %0d takes a new SQ PSN after it has sent", qpn));
        end
        qp.next_psn   = sq_psn;
        qp.wire_next  = sq_psn;
        qp.una_seen   = sq_psn;
        qp.sent_end   = sq_psn;
        qp.cfg.sq_psn = sq_psn;
      end
      if (set_epsn) begin
        if (qp.msn != 0 || qp.any_ack) begin
          fail($sformatf("QP %0d takes a new expected PSN after it has received", qpn));
        end
        qp.epsn         = epsn;
        qp.last_ack_psn = epsn - 24'd1;
        qp.covered_psn  = epsn - 24'd1;
        qp.received_end = epsn - 24'd1;
        qp.cfg.epsn     = epsn;
      end
    endfunction

    function void set_state(int unsigned qpn, bit [2:0] state);
      dn_model_qp qp;
      qp = qp_of(qpn);
      if (qp != null) begin
        qp.state = state;
        if (state == QPS_ERROR) begin
          qp.error_since = now;
          flush(qp);
        end

        // A QP in RESET sends nothing, so its ACKs are no longer owed.
        if (state == QPS_RESET) begin
          qp.success_unacked = {};
        end
      end
    endfunction

    // ------------------------------------------------------------------------
    // Flush in ERROR
    // ------------------------------------------------------------------------
    // Every send WQE not yet completed, then the receive WQE of a cut SEND and
    // every posted receive WQE not yet taken, completes with status 4 in post
    // order. A receive WQE whose message the engine has acknowledged keeps
    // its own CQE (specification, section 8.5). An ACK may still leave after
    // the error, so a success not yet covered is decided by the engine's
    // frames when its CQE is checked. Frames not yet sent, responses still
    // owed and held requests are forgotten, since a QP in ERROR sends and
    // receives nothing.
    function void flush(dn_model_qp qp);
      dn_model_work work;
      while (qp.pending.size() > 0) begin
        work = qp.pending.pop_front();
        flush_send(qp, work.index, work.wqe);
      end
      qp.expected_requests  = {};
      qp.expected_responses = {};
      qp.held_answers       = {};
      qp.naks_allowed       = {};
      qp.held.delete();
      qp.unacked            = {};
      qp.rewind_due         = 1'b0;
      qp.resending          = 1'b0;
      qp.refused            = 1'b0;

      foreach (qp.expected_recv_cqes[i]) begin
        if (qp.expected_recv_cqes[i].status == 8'd0 &&
            psn_diff(qp.expected_recv_cqes[i].last_psn, qp.covered_psn) > 0) begin
          qp.expected_recv_cqes[i].ack_decides = 1'b1;
        end
      end

      // the receive WQE of a SEND that the error cut short
      if (qp.in_send) begin
        flush_recv(qp, qp.recv_index);
      end
      qp.in_send = 1'b0;
      flush_posted(qp);
    endfunction

    // An ACK, NAK or response with an AETH that the engine sent for the QP
    function void note_covered(dn_model_qp qp, bit [23:0] psn);
      if (psn_diff(psn, qp.covered_psn) > 0) begin
        qp.covered_psn = psn;
      end
      while (qp.success_unacked.size() > 0 &&
             psn_diff(qp.success_unacked[0], qp.covered_psn) <= 0) begin
        void'(qp.success_unacked.pop_front());
      end
      if (qp.flushed_uncovered && psn_diff(qp.flushed_psn, qp.covered_psn) <= 0) begin
        fail($sformatf("QP %0d acknowledged PSN %06x after it flushed the receive WQE of the message ending at PSN %06x",
                       qp.qpn, psn, qp.flushed_psn));
        qp.flushed_uncovered = 1'b0;
      end
    endfunction

    function void flush_posted(dn_model_qp qp);
      while (qp.sq_built != qp.sq_doorbell) begin
        if (qp.sq.exists(qp.sq_built)) begin
          flush_send(qp, qp.sq_built, qp.sq[qp.sq_built]);
        end else begin
          fail($sformatf("QP %0d: doorbell covers index %0d, which was never posted", qp.qpn,
                         qp.sq_built));
        end
        qp.sq_built = (qp.sq_built + 1) % 65536;
      end
      while (qp.rq_taken != qp.rq_doorbell) begin
        flush_recv(qp, qp.rq_taken);
        qp.rq_taken = (qp.rq_taken + 1) % 65536;
      end
    endfunction

    // The oldest unfinished send WQE completes with status and the QP goes to
    // ERROR. Tests call this for errors the model does not predict, such as a
    // failed lkey check or a remote access NAK. A WQE with no frame built yet
    // is taken from the send queue.
    function void fail_next_send(int unsigned qpn, bit [7:0] status);
      dn_model_qp qp;
      dn_cqe_t    cqe;
      qp = qp_of(qpn);
      if (qp == null) begin
        return;
      end
      if (qp.pending.size() > 0) begin
        fail_oldest(qp, status);
        return;
      end
      if (qp.sq_built == qp.sq_doorbell || !qp.sq.exists(qp.sq_built)) begin
        fail($sformatf("QP %0d has no send WQE left to fail", qpn));
        return;
      end
      cqe           = '{default: 0};
      cqe.qpn       = 24'(qpn);
      cqe.opcode    = qp.sq[qp.sq_built].op;
      cqe.status    = status;
      cqe.wqe_index = 16'(qp.sq_built);
      cqe.flags     = 8'h01;
      qp.expected_send_cqes.push_back(cqe);
      qp.send_completions++;
      qp.sq_built = (qp.sq_built + 1) % 65536;
      qp.state    = QPS_ERROR;
      flush(qp);
    endfunction

    // The QP's next receive WQE completes with status and the QP goes to
    // ERROR, for a responder error that takes a receive WQE (specification,
    // section 9.1), such as a SEND longer than its receive WQE. The
    // specification gives no opcode or length for such a CQE, so only the
    // QP, status, index and flags are compared.
    function void fail_next_recv(int unsigned qpn, bit [7:0] status);
      dn_model_qp  qp;
      dn_cqe_t     cqe;
      int unsigned index;
      qp = qp_of(qpn);
      if (qp == null) begin
        return;
      end
      if (qp.state == QPS_ERROR || qp.in_send || qp.in_write) begin
        fail($sformatf("QP %0d cannot fail a new message in state %0d", qpn, qp.state));
        return;
      end
      if (!take_recv_wqe(qp, index)) begin
        return;
      end
      cqe             = '{default: 0};
      cqe.qpn         = 24'(qpn);
      cqe.status      = status;
      cqe.wqe_index   = 16'(index);
      cqe.opcode_free = 1'b1;
      if (uses_srq(qp)) begin
        cqe.flags[CQEF_SRQ] = 1'b1;
        cqe.srqn            = qp.cfg.srqn;
      end
      qp.expected_recv_cqes.push_back(cqe);
      qp.recv_completions++;
      qp.state       = QPS_ERROR;
      qp.error_since = now;
      flush(qp);
    endfunction

    // A send WQE whose fetch returned an error was never read, so its flush
    // CQE carries OPCODE 0 (specification, section 9.2).
    function void fail_fetch(int unsigned qpn, int unsigned index);
      dn_model_qp qp;
      qp = qp_of(qpn);
      if (qp != null) begin
        qp.sq_unread[index % 65536] = 1'b1;
        set_state(qpn, QPS_ERROR);
      end
    endfunction

    function void flush_send(dn_model_qp qp, int unsigned index, dn_send_wqe_t wqe);
      dn_cqe_t cqe;
      cqe           = '{default: 0};
      cqe.qpn       = 24'(qp.qpn);
      cqe.opcode    = qp.sq_unread.exists(index % 65536) ? 8'd0 : wqe.op;
      cqe.status    = CQE_FLUSHED;
      cqe.wqe_index = 16'(index);
      cqe.flags     = 8'h01;
      qp.expected_send_cqes.push_back(cqe);
      qp.send_completions++;
    endfunction

    // The specification gives no opcode, length or immediate for a flushed
    // receive, so only the QP, status, index and flags are compared.
    function void flush_recv(dn_model_qp qp, int unsigned index);
      dn_cqe_t cqe;
      cqe             = '{default: 0};
      cqe.qpn         = 24'(qp.qpn);
      cqe.status      = CQE_FLUSHED;
      cqe.wqe_index   = 16'(index);
      cqe.flags       = 8'h00;
      cqe.opcode_free = 1'b1;
      if (uses_srq(qp)) begin
        cqe.flags[CQEF_SRQ] = 1'b1;
        cqe.srqn            = qp.cfg.srqn;
      end
      qp.expected_recv_cqes.push_back(cqe);
      qp.recv_completions++;
    endfunction

    function void post_send(int unsigned qpn, int unsigned index, dn_send_wqe_t wqe);
      dn_model_qp qp;
      qp = qp_of(qpn);
      if (qp != null) begin
        qp.sq[index % 65536] = wqe;
      end
    endfunction

    function void post_recv(int unsigned qpn, int unsigned index, dn_recv_wqe_t wqe);
      dn_model_qp qp;
      qp = qp_of(qpn);
      if (qp != null) begin
        qp.rq[index % 65536] = wqe;
      end
    endfunction

    function void doorbell_sq(int unsigned qpn, int unsigned index);
      dn_model_qp qp;
      qp = qp_of(qpn);
      if (qp != null) begin
        qp.sq_doorbell = index % 65536;
        if (qp.state == QPS_ERROR) begin
          flush_posted(qp);
        end
      end
    endfunction

    function void doorbell_rq(int unsigned qpn, int unsigned index);
      dn_model_qp qp;
      qp = qp_of(qpn);
      if (qp != null) begin
        qp.rq_doorbell = index % 65536;
        if (qp.state == QPS_ERROR) begin
          flush_posted(qp);
        end
      end
    endfunction

    function void add_srq(int unsigned srqn);
      dn_model_srq srq;
      srq       = new();
      srq.srqn  = srqn;
      srqs[srqn] = srq;
    endfunction

    function void post_srq(int unsigned srqn, int unsigned index, dn_recv_wqe_t wqe);
      if (!srqs.exists(srqn)) begin
        fail($sformatf("SRQ %0d is not known", srqn));
        return;
      end
      srqs[srqn].ring[index % 65536] = wqe;
    endfunction

    function void doorbell_srq(int unsigned srqn, int unsigned index);
      if (!srqs.exists(srqn)) begin
        fail($sformatf("SRQ %0d is not known", srqn));
        return;
      end
      srqs[srqn].doorbell = index % 65536;
    endfunction

    function bit uses_srq(dn_model_qp qp);
      return qp.cfg.flags[QPF_SRQ];
    endfunction

    // ------------------------------------------------------------------------
    // Address translation
    // ------------------------------------------------------------------------
    // Splits a key access into physical chunks, or returns 0 with a reason.
    function bit translate(bit [31:0] key, bit [63:0] va, longint unsigned length,
                           int unsigned access_bit, bit check_access, bit [15:0] pd,
                           output dn_chunk_t chunks[$], output string why);
      dn_model_region  region;
      longint unsigned page;
      longint unsigned offset;
      longint unsigned page_index;
      longint unsigned take;
      longint unsigned done;
      dn_chunk_t       chunk;

      chunks = {};
      why    = "";
      if (length == 0) begin
        return 1'b1;
      end
      if (!regions.exists(int'(key[31:8]))) begin
        why = $sformatf("key %08x has no region", key);
        return 1'b0;
      end
      region = regions[int'(key[31:8])];
      if (region.tag != key[7:0] || !region.access[ACC_VALID]) begin
        why = $sformatf("key %08x tag or valid bit", key);
        return 1'b0;
      end
      if (region.pd != pd) begin
        why = $sformatf("key %08x PD %0d, QP PD %0d", key, region.pd, pd);
        return 1'b0;
      end
      if (check_access && !region.access[access_bit]) begin
        why = $sformatf("key %08x lacks access bit %0d", key, access_bit);
        return 1'b0;
      end
      if (va < region.base_va || va + length > region.base_va + region.length) begin
        why = $sformatf("key %08x range %h+%0d outside the region", key, va, length);
        return 1'b0;
      end

      page = region.page_bytes();
      done = 0;
      while (done < length) begin
        offset     = (va + done) % page;
        page_index = (va + done) / page - region.base_va / page;
        take       = page - offset;
        if (take > length - done) begin
          take = length - done;
        end
        if (page_index >= region.pages.size()) begin
          why = $sformatf("key %08x page %0d has no translation", key, page_index);
          return 1'b0;
        end
        chunk.addr   = region.pages[page_index] + offset;
        chunk.length = int'(take);
        chunks.push_back(chunk);
        done += take;
      end
      return 1'b1;
    endfunction

    function dn_bytes_t read_virtual(bit [31:0] key, bit [63:0] va, longint unsigned length,
                                     int unsigned access_bit, bit check_access, bit [15:0] pd);
      dn_chunk_t chunks[$];
      string     why;
      dn_bytes_t data;
      dn_bytes_t piece;
      if (!translate(key, va, length, access_bit, check_access, pd, chunks, why)) begin
        fail($sformatf("read: %s", why));
        return data;
      end
      foreach (chunks[i]) begin
        piece = mem.read_bytes(chunks[i].addr, chunks[i].length);
        foreach (piece[j]) begin
          data.push_back(piece[j]);
        end
      end
      return data;
    endfunction

    function void write_virtual(bit [31:0] key, bit [63:0] va, dn_bytes_t data,
                                int unsigned access_bit, bit check_access, bit [15:0] pd);
      dn_chunk_t   chunks[$];
      string       why;
      int unsigned position;
      if (!translate(key, va, data.size(), access_bit, check_access, pd, chunks, why)) begin
        fail($sformatf("write: %s", why));
        return;
      end
      position = 0;
      foreach (chunks[i]) begin
        for (int unsigned j = 0; j < chunks[i].length; j++) begin
          mem.poke(chunks[i].addr + j, data[position]);
          position++;
        end
      end
    endfunction

    // Message bytes gathered from a send WQE's SGEs.
    function dn_bytes_t gather(dn_model_qp qp, dn_send_wqe_t wqe);
      dn_bytes_t data;
      dn_bytes_t piece;
      dn_sge_t   sge;
      for (int unsigned n = 0; n < wqe.num_sge && n < MAX_SGE; n++) begin
        sge   = wqe_sge(wqe, n);
        piece = read_virtual(sge.lkey, sge.addr, sge.length, 0, 1'b0, qp.cfg.pd);
        foreach (piece[i]) begin
          data.push_back(piece[i]);
        end
      end
      return data;
    endfunction

    // Places data at a byte offset of a message scattered over SGEs.
    function void scatter(dn_model_qp qp, dn_sge_t sges[$], longint unsigned offset,
                          dn_bytes_t data);
      longint unsigned start;
      longint unsigned skip;
      longint unsigned take;
      int unsigned     position;
      dn_bytes_t       piece;

      start    = 0;
      position = 0;
      foreach (sges[n]) begin
        if (position >= data.size()) begin
          break;
        end
        if (offset + position < start + sges[n].length) begin
          skip = offset + position - start;
          take = sges[n].length - skip;
          if (take > data.size() - position) begin
            take = data.size() - position;
          end
          piece = {};
          for (longint unsigned i = 0; i < take; i++) begin
            piece.push_back(data[position + i]);
          end
          write_virtual(sges[n].lkey, sges[n].addr + skip, piece, ACC_LOCAL_WRITE, 1'b1,
                        qp.cfg.pd);
          position += int'(take);
        end
        start += sges[n].length;
      end
      if (position < data.size()) begin
        fail($sformatf("QP %0d: %0d bytes do not fit the SGEs at offset %0d", qp.qpn,
                       data.size() - position, offset));
      end
    endfunction

    function void send_sges(dn_send_wqe_t wqe, output dn_sge_t sges[$]);
      sges = {};
      for (int unsigned n = 0; n < wqe.num_sge && n < MAX_SGE; n++) begin
        sges.push_back(wqe_sge(wqe, n));
      end
    endfunction

    function void recv_sges(dn_recv_wqe_t wqe, output dn_sge_t sges[$]);
      dn_sge_t sge;
      sges = {};
      for (int unsigned n = 0; n < MAX_SGE; n++) begin
        sge = recv_sge(wqe, n);
        if (sge.length == 0) begin
          break;
        end
        sges.push_back(sge);
      end
    endfunction

    // ------------------------------------------------------------------------
    // Frame skeleton of a QP
    // ------------------------------------------------------------------------
    function dn_roce_packet skeleton(dn_model_qp qp, dn_roce_packet packet = null);
      if (packet == null) begin
        packet = new();
      end
      packet.eth_dst             = qp.cfg.dmac;
      packet.eth_src             = cfg.mac;
      packet.vlan_present        = 1'b0;
      packet.ipv6                = qp.cfg.ipv6();
      packet.ip_tos              = qp.cfg.tclass;
      packet.ip_ttl              = qp.cfg.hop_limit;
      packet.ipv4_id             = 16'h0000;
      packet.ipv4_flags_fragment = 16'h4000;
      packet.ipv4_src            = cfg.ipv4;
      packet.ipv4_dst            = qp.cfg.dip[127:96];
      packet.ipv6_flow_label     = 20'h0;
      packet.ipv6_src            = cfg.ipv6;
      packet.ipv6_dst            = qp.cfg.dip;
      packet.udp_sport           = qp.cfg.udp_sport;
      packet.udp_dport           = ROCE_UDP_PORT;
      packet.udp_checksum        = 16'h0000;
      packet.solicited           = 1'b0;
      packet.migreq              = 1'b1;
      packet.tver                = 4'd0;
      packet.pkey                = qp.cfg.pkey;
      packet.fecn                = 1'b0;
      packet.becn                = 1'b0;
      packet.resv6               = 6'd0;
      packet.dqpn                = qp.cfg.dqpn;
      packet.ackreq              = 1'b0;
      packet.resv7               = 7'd0;
      return packet;
    endfunction

    function dn_roce_packet make_ack(dn_model_qp qp, bit [23:0] psn, bit [23:0] msn);
      dn_roce_packet packet;
      packet               = skeleton(qp);
      packet.opcode        = OP_ACKNOWLEDGE;
      packet.psn           = psn;
      packet.aeth_syndrome = AETH_ACK_NO_CREDIT;
      packet.aeth_msn      = msn;
      return packet;
    endfunction

    // ------------------------------------------------------------------------
    // Requester: frames of the next doorbelled WQE
    // ------------------------------------------------------------------------
    function bit take_ackreq(dn_model_qp qp, bit last);
      qp.since_ackreq++;
      if (last || (cfg.ack_req_intv != 0 && qp.since_ackreq >= cfg.ack_req_intv)) begin
        qp.since_ackreq = 0;
        return 1'b1;
      end
      return 1'b0;
    endfunction

    // Returns the number of frames appended to the QP's expected requests.
    function int unsigned build_next(int unsigned qpn);
      dn_model_qp      qp;
      dn_model_work    work;
      dn_send_wqe_t    wqe;
      dn_bytes_t       message;
      dn_roce_packet   packet;
      int unsigned     mtu;
      int unsigned     count;
      bit              first;
      bit              last;
      longint unsigned length;
      bit              is_send;

      qp = qp_of(qpn);
      if (qp == null || qp.sq_built == qp.sq_doorbell) begin
        return 0;
      end
      if (!qp.sq.exists(qp.sq_built)) begin
        fail($sformatf("QP %0d: doorbell covers index %0d, which was never posted", qpn,
                       qp.sq_built));
        qp.sq_built = (qp.sq_built + 1) % 65536;
        return 0;
      end
      wqe  = qp.sq[qp.sq_built];
      // An unknown OP or more than four SGEs completes with status 2 and
      // sends nothing (specification, section 9.2).
      // The failure completes in post order, after the WQEs in flight.
      if (!(wqe.op inside {WOP_SEND, WOP_SEND_IMM, WOP_WRITE, WOP_WRITE_IMM, WOP_READ,
                           WOP_CMP_SWAP, WOP_FETCH_ADD}) || wqe.num_sge > MAX_SGE) begin
        work           = new();
        work.index     = qp.sq_built;
        work.wqe       = wqe;
        work.first_psn = qp.next_psn;
        work.last_psn  = qp.next_psn - 24'd1;
        work.done      = 1'b1;
        work.status    = CQE_LOCAL_QP_OP;
        qp.sq_built    = (qp.sq_built + 1) % 65536;
        qp.pending.push_back(work);
        retire(qp);
        return 0;
      end
      mtu  = pmtu_bytes(qp.cfg.pmtu);
      work = new();
      work.index     = qp.sq_built;
      work.wqe       = wqe;
      work.first_psn = qp.next_psn;
      work.length    = 0;
      for (int unsigned n = 0; n < wqe.num_sge && n < MAX_SGE; n++) begin
        work.length += wqe_sge(wqe, n).length;
      end
      qp.sq_built = (qp.sq_built + 1) % 65536;

      case (wqe.op)
        WOP_SEND, WOP_SEND_IMM, WOP_WRITE, WOP_WRITE_IMM: begin
          message = gather(qp, wqe);
          length  = message.size();
          count   = packet_count(length, mtu);
          is_send = (wqe.op == WOP_SEND || wqe.op == WOP_SEND_IMM);
          for (int unsigned i = 0; i < count; i++) begin
            first  = (i == 0);
            last   = (i == count - 1);
            packet = skeleton(qp);
            if (is_send) begin
              if (first && last) begin
                packet.opcode = (wqe.op == WOP_SEND_IMM) ? OP_SEND_ONLY_IMM : OP_SEND_ONLY;
              end else if (first) begin
                packet.opcode = OP_SEND_FIRST;
              end else if (last) begin
                packet.opcode = (wqe.op == WOP_SEND_IMM) ? OP_SEND_LAST_IMM : OP_SEND_LAST;
              end else begin
                packet.opcode = OP_SEND_MIDDLE;
              end
              packet.solicited = last && wqe.flags[WQEF_SOLICITED];
            end else begin
              if (first && last) begin
                packet.opcode = (wqe.op == WOP_WRITE_IMM) ? OP_WRITE_ONLY_IMM : OP_WRITE_ONLY;
              end else if (first) begin
                packet.opcode = OP_WRITE_FIRST;
              end else if (last) begin
                packet.opcode = (wqe.op == WOP_WRITE_IMM) ? OP_WRITE_LAST_IMM : OP_WRITE_LAST;
              end else begin
                packet.opcode = OP_WRITE_MIDDLE;
              end
            end
            if (has_reth(packet.opcode)) begin
              packet.reth_va     = wqe.raddr;
              packet.reth_rkey   = wqe.rkey;
              packet.reth_dmalen = 32'(length);
            end
            if (has_immdt(packet.opcode)) begin
              packet.immdt = wqe.imm;
            end
            for (longint unsigned j = longint'(i) * mtu; j < length && j < longint'(i + 1) * mtu;
                 j++) begin
              packet.payload.push_back(message[j]);
            end
            packet.psn    = qp.next_psn;
            packet.ackreq = take_ackreq(qp, last);
            qp.next_psn   = qp.next_psn + 24'd1;
            qp.expected_requests.push_back(packet);
          end
        end

        WOP_READ: begin
          count              = packet_count(work.length, mtu);
          packet             = skeleton(qp);
          packet.opcode      = OP_READ_REQUEST;
          packet.reth_va     = wqe.raddr;
          packet.reth_rkey   = wqe.rkey;
          packet.reth_dmalen = 32'(work.length);
          packet.psn         = qp.next_psn;
          packet.ackreq      = take_ackreq(qp, 1'b1);
          qp.next_psn        = qp.next_psn + 24'(count);
          qp.expected_requests.push_back(packet);
        end

        WOP_CMP_SWAP, WOP_FETCH_ADD: begin
          count                  = 1;
          packet                 = skeleton(qp);
          packet.opcode          = (wqe.op == WOP_CMP_SWAP) ? OP_COMPARE_SWAP : OP_FETCH_ADD;
          packet.atomic_va       = wqe.raddr;
          packet.atomic_rkey     = wqe.rkey;
          packet.atomic_swap_add = wqe.swap_add;
          packet.atomic_compare  = wqe.compare;
          packet.psn             = qp.next_psn;
          packet.ackreq          = take_ackreq(qp, 1'b1);
          qp.next_psn            = qp.next_psn + 24'd1;
          qp.expected_requests.push_back(packet);
        end

        default: begin
          fail($sformatf("QP %0d: WQE %0d has opcode %0d, which the model does not predict",
                         qpn, work.index, wqe.op));
          return 0;
        end
      endcase

      work.last_psn      = qp.next_psn - 24'd1;
      work.response_next = work.first_psn;
      qp.pending.push_back(work);
      qp.request_frames += count;
      return count;
    endfunction

    // ------------------------------------------------------------------------
    // Requester: completions
    // ------------------------------------------------------------------------
    function void retire(dn_model_qp qp);
      dn_model_work work;
      dn_cqe_t      cqe;
      while (qp.pending.size() > 0 && qp.pending[0].done) begin
        work = qp.pending.pop_front();
        qp.send_completions++;
        if (work.status != 8'd0) begin
          cqe           = '{default: 0};
          cqe.qpn       = 24'(qp.qpn);
          cqe.opcode    = work.wqe.op;
          cqe.status    = work.status;
          cqe.wqe_index = 16'(work.index);
          cqe.flags     = 8'h01;
          qp.expected_send_cqes.push_back(cqe);
          qp.state       = QPS_ERROR;
          qp.error_since = now;
          flush(qp);
          return;
        end
        if (work.wqe.flags[WQEF_SIGNALED]) begin
          cqe                = '{default: 0};
          cqe.qpn            = 24'(qp.qpn);
          cqe.opcode         = work.wqe.op;
          cqe.status         = 8'd0;
          cqe.wqe_index      = 16'(work.index);
          cqe.flags          = 8'h01;
          cqe.byte_len       = 32'(work.length);
          cqe.check_byte_len = (work.wqe.op == WOP_READ);
          qp.expected_send_cqes.push_back(cqe);
        end
      end
    endfunction

    // An acknowledgement of psn completes every SEND and WRITE up to it, but
    // never passes an unfinished READ or atomic.
    function void acknowledge(dn_model_qp qp, bit [23:0] psn);
      foreach (qp.pending[i]) begin
        if (qp.pending[i].done) begin
          continue;
        end
        if (psn_diff(qp.pending[i].last_psn, psn) > 0) begin
          break;
        end
        if (qp.pending[i].wqe.op inside {WOP_READ, WOP_CMP_SWAP, WOP_FETCH_ADD}) begin
          break;
        end
        qp.pending[i].done = 1'b1;
      end
      retire(qp);
    endfunction

    function dn_model_work find_work(dn_model_qp qp, bit [23:0] psn);
      foreach (qp.pending[i]) begin
        if (psn_diff(psn, qp.pending[i].first_psn) >= 0 &&
            psn_diff(qp.pending[i].last_psn, psn) >= 0) begin
          return qp.pending[i];
        end
      end
      return null;
    endfunction

    function void requester_receive(dn_model_qp qp, dn_roce_packet packet);
      dn_model_work work;
      dn_sge_t      sges[$];
      dn_bytes_t    orig;
      int unsigned  mtu;

      if (lossy) begin
        requester_receive_lossy(qp, packet);
        return;
      end
      if (packet.opcode == OP_ACKNOWLEDGE && packet.aeth_syndrome[7:5] == 3'b001) begin
        requester_refused(qp, packet);
        return;
      end
      if (packet.opcode == OP_ACKNOWLEDGE && packet.aeth_syndrome == 8'h60) begin
        requester_out_of_sequence(qp, packet);
        return;
      end
      if (packet.aeth_syndrome[7:5] != 3'b000 && has_aeth(packet.opcode)) begin
        fail($sformatf("QP %0d: NAK or RNR syndrome %02x at PSN %06x, which a lossless test never expects", qp.qpn, packet.aeth_syndrome, packet.psn));
        return;
      end

      case (packet.opcode)
        OP_ACKNOWLEDGE: begin
          acknowledge(qp, packet.psn);
          note_una(qp, covered_by_ack(qp, packet.psn));
          prune_unacked(qp, packet.psn);
        end

        OP_READ_RESPONSE_FIRST, OP_READ_RESPONSE_MIDDLE, OP_READ_RESPONSE_LAST,
        OP_READ_RESPONSE_ONLY: begin
          work = find_work(qp, packet.psn);
          if (work == null) begin
            fail($sformatf("QP %0d: READ response PSN %06x matches no READ", qp.qpn,
                           packet.psn));
            return;
          end
          mtu = pmtu_bytes(qp.cfg.pmtu);
          if (response_error(qp, work, packet, mtu)) begin
            return;
          end
          if (packet.opcode inside {OP_READ_RESPONSE_FIRST, OP_READ_RESPONSE_ONLY}) begin
            acknowledge(qp, packet.psn - 24'd1);
          end
          send_sges(work.wqe, sges);
          scatter(qp, sges, longint'(psn_diff(packet.psn, work.first_psn)) * mtu,
                  packet.payload);
          note_una(qp, packet.psn);
          if (packet.opcode inside {OP_READ_RESPONSE_LAST, OP_READ_RESPONSE_ONLY}) begin
            work.done = 1'b1;
            acknowledge(qp, packet.psn);
            prune_unacked(qp, packet.psn);
          end
        end

        OP_ATOMIC_ACKNOWLEDGE: begin
          work = find_work(qp, packet.psn);
          if (work == null) begin
            fail($sformatf("QP %0d: atomic ACK PSN %06x matches no atomic", qp.qpn,
                           packet.psn));
            return;
          end
          if (response_error(qp, work, packet, pmtu_bytes(qp.cfg.pmtu))) begin
            return;
          end
          acknowledge(qp, packet.psn - 24'd1);
          orig = {};
          for (int i = 0; i < 8; i++) begin
            orig.push_back(packet.atomic_orig[8*i+:8]);
          end
          send_sges(work.wqe, sges);
          scatter(qp, sges, 0, orig);
          work.done = 1'b1;
          acknowledge(qp, packet.psn);
          note_una(qp, packet.psn);
          prune_unacked(qp, packet.psn);
        end

        default: begin
          fail($sformatf("QP %0d: opcode %02x is not a response", qp.qpn, packet.opcode));
        end
      endcase
    endfunction

    // A response at the PSN its WQE expects next must have the opcode of that
    // WQE and place (specification, sections 5.2 and 9.2). A READ resent from
    // its middle starts again with FIRST or ONLY. Every response but a READ's
    // last carries a full PMTU, and the last ends the message exactly. The
    // WQE then completes with status 5 for an opcode, or 1 for a length, the
    // response writes nothing, and the QP goes to ERROR.
    function bit response_error(dn_model_qp qp, dn_model_work work, dn_roce_packet packet,
                                int unsigned mtu);
      bit          at_first;
      bit          at_last;
      bit          fits;
      bit [7:0]    status;
      longint unsigned offset;
      at_first = (packet.psn == work.first_psn);
      at_last  = (packet.psn == work.last_psn);
      if (work.wqe.op inside {WOP_CMP_SWAP, WOP_FETCH_ADD}) begin
        fits = (packet.opcode == OP_ATOMIC_ACKNOWLEDGE);
      end else if (work.wqe.op != WOP_READ) begin
        fail($sformatf("QP %0d: response %s PSN %06x falls in a SEND or WRITE", qp.qpn,
                       opcode_name(packet.opcode), packet.psn));
        return 1'b1;
      end else if (at_last) begin
        fits = (packet.opcode == OP_READ_RESPONSE_ONLY) ||
               (packet.opcode == OP_READ_RESPONSE_LAST && !at_first);
      end else begin
        fits = (packet.opcode == OP_READ_RESPONSE_FIRST) ||
               (packet.opcode == OP_READ_RESPONSE_MIDDLE && !at_first);
      end
      status = 8'd0;
      if (!fits) begin
        status = 8'd5;
      end else if (work.wqe.op == WOP_READ) begin
        offset = longint'(psn_diff(packet.psn, work.first_psn)) * mtu;
        if ((!at_last && packet.payload.size() != mtu) ||
            (at_last && offset + packet.payload.size() != work.length)) begin
          status = 8'd1;
        end
      end
      if (status == 8'd0) begin
        return 1'b0;
      end
      acknowledge(qp, packet.psn - 24'd1);
      fail_oldest(qp, status);
      return 1'b1;
    endfunction

    // ------------------------------------------------------------------------
    // Requester: refusals of rule R22 on a lossless link
    // ------------------------------------------------------------------------
    // Last PSN of a request frame
    function bit [23:0] last_psn_of(dn_model_qp qp, dn_roce_packet packet);
      if (packet.opcode == OP_READ_REQUEST) begin
        return packet.psn + 24'(packet_count(packet.reth_dmalen, pmtu_bytes(qp.cfg.pmtu)) - 1);
      end
      return packet.psn;
    endfunction

    // Frames sent are kept until they are acknowledged, for their resend.
    function void prune_unacked(dn_model_qp qp, bit [23:0] psn);
      while (qp.unacked.size() > 0 && psn_diff(last_psn_of(qp, qp.unacked[0]), psn) <= 0) begin
        void'(qp.unacked.pop_front());
      end
    endfunction

    // An RNR NAK acknowledges what precedes its PSN, costs an RNR retry and
    // pauses the QP for 2^code timer ticks, after which it resends from
    // that PSN (section 8.3 of the specification, rules R2, R6 and R7). The
    // board checks the resend against the frames kept in unacked.
    //
    // A second RNR NAK at the PSN the QP waits to resend is ignored while the
    // QP is paused (rule R7). One that left the responder before the earliest
    // end of the pause is taken as ignored. One that left later may find the
    // pause over and be acted on, which the ports do not show until the
    // resend. Either reading is taken, since both resend from the same PSN,
    // and the resend is held to the earlier delay. With a limited RNR retry
    // count such a NAK leaves the remaining retries undecided, which is a
    // failure.
    function void requester_refused(dn_model_qp qp, dn_roce_packet packet);
      longint unsigned ticks;
      qp.rnr_naks_taken++;
      acknowledge(qp, packet.psn - 24'd1);
      note_una(qp, covered_by_ack(qp, packet.psn - 24'd1));
      prune_unacked(qp, packet.psn - 24'd1);
      if (qp.rewind_due && packet.psn == qp.rewind_psn) begin
        if (now < qp.rewind_after) begin
          qp.rnr_naks_ignored++;
          return;
        end
        qp.rnr_naks_unsure++;
        if (qp.rnr_left != 7) begin
          fail($sformatf("QP %0d: RNR NAK at PSN %06x near the end of the pause for the last one, so the RNR retries left are undecided",
                         qp.qpn, packet.psn));
        end
        return;
      end
      if (qp.rnr_left == 0) begin
        fail_oldest(qp, 8'd11);
        return;
      end else if (qp.rnr_left != 7) begin
        qp.rnr_left--;
      end
      ticks                 = longint'(1) << packet.aeth_syndrome[4:0];
      qp.rewind_due         = 1'b1;
      qp.rewind_psn         = packet.psn;
      qp.rewind_after       = now + (ticks - 1) * cfg.timer_tick;
      qp.rewind_on_sequence = 1'b0;
      start_recovery(qp);
    endfunction

    // Rule R5 recovery lasts until una reaches the highest PSN sent before
    // the rewind. The board moves recovery_end up to sent_end when the
    // resend starts, because the engine may send new PSNs until it takes
    // the NAK.
    function void start_recovery(dn_model_qp qp);
      qp.recovering   = 1'b1;
      qp.recovery_end = qp.sent_end;
    endfunction

    function void check_recovery(dn_model_qp qp);
      if (qp.recovering && psn_diff(qp.una_seen, qp.recovery_end - 24'd1) >= 0) begin
        qp.recovering = 1'b0;
      end
    endfunction

    // A sequence NAK on a lossless link follows a request that the peer
    // dropped at once for want of a refusal cell. Its cumulative part is
    // applied first (rule R2). A QP still recovering after that ignores it
    // (rule R5), and is left to its retransmit timer. Otherwise the QP
    // resends from the NAKed PSN at once.
    function void requester_out_of_sequence(dn_model_qp qp, dn_roce_packet packet);
      acknowledge(qp, packet.psn - 24'd1);
      note_una(qp, covered_by_ack(qp, packet.psn - 24'd1));
      prune_unacked(qp, packet.psn - 24'd1);
      check_recovery(qp);
      if (qp.recovering || qp.rewind_due || qp.resending) begin
        qp.sequence_naks_ignored++;
        return;
      end
      qp.rewind_due         = 1'b1;
      qp.rewind_psn         = packet.psn;
      qp.rewind_after       = now;
      qp.rewind_on_sequence = 1'b1;
      start_recovery(qp);
    endfunction

    // Requests refused by rule R22 at this engine, the frames that its
    // RX_PARK_DROP count may include, and the resends of its requesters
    function int unsigned refusals();
      int unsigned total;
      total = 0;
      foreach (qps[q]) begin
        total += qps[q].refusals;
      end
      return total;
    endfunction

    function int unsigned refusal_frames();
      int unsigned total;
      total = 0;
      foreach (qps[q]) begin
        total += qps[q].refusal_frames;
      end
      return total;
    endfunction

    // Requests this engine dropped at once, the frames its RX_PARK_DROP
    // count may include for them, and the resends its requesters made on
    // the sequence NAKs that followed
    function int unsigned drops_at_once();
      int unsigned total;
      total = 0;
      foreach (qps[q]) begin
        total += qps[q].drops_at_once;
      end
      return total;
    endfunction

    function int unsigned drop_frames();
      int unsigned total;
      total = 0;
      foreach (qps[q]) begin
        total += qps[q].drop_frames;
      end
      return total;
    endfunction

    function int unsigned sequence_resends();
      int unsigned total;
      total = 0;
      foreach (qps[q]) begin
        total += qps[q].sequence_resends;
      end
      return total;
    endfunction

    function int unsigned sequence_naks_ignored();
      int unsigned total;
      total = 0;
      foreach (qps[q]) begin
        total += qps[q].sequence_naks_ignored;
      end
      return total;
    endfunction

    function int unsigned rnr_resends();
      int unsigned total;
      total = 0;
      foreach (qps[q]) begin
        total += qps[q].rnr_resends;
      end
      return total;
    endfunction

    // RNR NAKs that reached a requester near the end of its pause, which
    // may or may not have been acted on
    function int unsigned rnr_naks_unsure();
      int unsigned total;
      total = 0;
      foreach (qps[q]) begin
        total += qps[q].rnr_naks_unsure;
      end
      return total;
    endfunction

    function int unsigned rnr_naks_ignored();
      int unsigned total;
      total = 0;
      foreach (qps[q]) begin
        total += qps[q].rnr_naks_ignored;
      end
      return total;
    endfunction

    function int unsigned repeat_refusals();
      int unsigned total;
      total = 0;
      foreach (qps[q]) begin
        total += qps[q].repeat_refusals;
      end
      return total;
    endfunction


    // ------------------------------------------------------------------------
    // Requester over a lossy link
    // ------------------------------------------------------------------------
    // Responses are taken as they are delivered. Duplicates and
    // out-of-sequence responses change nothing here; the engine's resent
    // frames are checked against what it sent before.
    function void note_una(dn_model_qp qp, bit [23:0] psn);
      if (psn_diff(psn + 24'd1, qp.una_seen) > 0) begin
        qp.una_seen = psn + 24'd1;
        qp.rnr_left = qp.cfg.rnr_retry;
      end
    endfunction

    // An ACK or NAK beyond an unfinished READ or atomic still acknowledges
    // the request packets it covers (section 8.3 of the specification), and
    // the SENDs and WRITEs among them complete, in post order, once the READ
    // or atomic ahead of them has.
    function void note_acked(dn_model_qp qp, bit [23:0] psn);
      if (!qp.any_acked || psn_diff(psn, qp.acked_through) > 0) begin
        qp.acked_through = psn;
        qp.any_acked     = 1'b1;
      end
    endfunction

    function void acknowledge_held(dn_model_qp qp);
      if (qp.any_acked) begin
        acknowledge(qp, qp.acked_through);
      end
    endfunction

    // Last PSN that an ACK of psn acknowledges
    function bit [23:0] covered_by_ack(dn_model_qp qp, bit [23:0] psn);
      foreach (qp.pending[i]) begin
        if (!qp.pending[i].done &&
            qp.pending[i].wqe.op inside {WOP_READ, WOP_CMP_SWAP, WOP_FETCH_ADD} &&
            psn_diff(psn, qp.pending[i].response_next) >= 0) begin
          return qp.pending[i].response_next - 24'd1;
        end
      end
      return psn;
    endfunction

    function bit earlier_reads_done(dn_model_qp qp, dn_model_work work);
      foreach (qp.pending[i]) begin
        if (qp.pending[i] == work) begin
          return 1'b1;
        end
        if (!qp.pending[i].done &&
            qp.pending[i].wqe.op inside {WOP_READ, WOP_CMP_SWAP, WOP_FETCH_ADD}) begin
          return 1'b0;
        end
      end
      return 1'b1;
    endfunction

    // The oldest WQE fails with status and the QP goes to ERROR.
    function void fail_oldest(dn_model_qp qp, bit [7:0] status);
      dn_model_work work;
      dn_cqe_t      cqe;
      if (qp.pending.size() == 0) begin
        fail($sformatf("QP %0d: retries exhausted with nothing outstanding", qp.qpn));
        return;
      end
      work          = qp.pending.pop_front();
      cqe           = '{default: 0};
      cqe.qpn       = 24'(qp.qpn);
      cqe.opcode    = work.wqe.op;
      cqe.status    = status;
      cqe.wqe_index = 16'(work.index);
      cqe.flags     = 8'h01;
      qp.expected_send_cqes.push_back(cqe);
      qp.send_completions++;
      qp.state       = QPS_ERROR;
      qp.error_since = now;
      flush(qp);
    endfunction

    function void requester_receive_lossy(dn_model_qp qp, dn_roce_packet packet);
      dn_model_work work;
      dn_sge_t      sges[$];
      dn_bytes_t    orig;
      int unsigned  mtu;

      if (has_aeth(packet.opcode) && packet.aeth_syndrome[7:5] == 3'b001) begin
        qp.rnr_naks_taken++;
        note_acked(qp, packet.psn - 24'd1);
        acknowledge(qp, packet.psn - 24'd1);
        note_una(qp, covered_by_ack(qp, packet.psn - 24'd1));
        if (qp.rnr_left == 0) begin
          fail_oldest(qp, 8'd11);
        end else if (qp.rnr_left != 7) begin
          qp.rnr_left--;
        end
        return;
      end
      if (has_aeth(packet.opcode) && packet.aeth_syndrome == 8'h60) begin
        note_acked(qp, packet.psn - 24'd1);
        acknowledge(qp, packet.psn - 24'd1);
        note_una(qp, covered_by_ack(qp, packet.psn - 24'd1));
        return;
      end
      if (has_aeth(packet.opcode) && packet.aeth_syndrome[7:5] != 3'b000) begin
        fail($sformatf("QP %0d: NAK syndrome %02x at PSN %06x, which the model does not predict",
                       qp.qpn, packet.aeth_syndrome, packet.psn));
        return;
      end

      case (packet.opcode)
        // An ACK beyond an unfinished READ or atomic is an implied NAK: una
        // stops at that WQE's next expected response, so an ACK of the same
        // PSN after the resend still counts.
        OP_ACKNOWLEDGE: begin
          if (psn_diff(packet.psn, qp.una_seen) >= 0) begin
            note_acked(qp, packet.psn);
            acknowledge(qp, packet.psn);
            note_una(qp, covered_by_ack(qp, packet.psn));
          end
        end

        OP_READ_RESPONSE_FIRST, OP_READ_RESPONSE_MIDDLE, OP_READ_RESPONSE_LAST,
        OP_READ_RESPONSE_ONLY: begin
          work = find_work(qp, packet.psn);
          if (work == null) begin
            if (qp.pending.size() == 0 ||
                psn_diff(packet.psn, qp.pending[0].first_psn) < 0) begin
              qp.duplicates++;
              return;
            end
            fail($sformatf("QP %0d: READ response PSN %06x matches no READ", qp.qpn,
                           packet.psn));
            return;
          end
          if (work.wqe.op != WOP_READ) begin
            fail($sformatf("QP %0d: READ response PSN %06x falls in a %0d WQE", qp.qpn,
                           packet.psn, work.wqe.op));
            return;
          end
          if (work.done || packet.psn != work.response_next ||
              (packet.psn == work.first_psn && !earlier_reads_done(qp, work))) begin
            qp.duplicates++;
            return;
          end
          if (packet.psn == work.first_psn) begin
            acknowledge(qp, packet.psn - 24'd1);
          end
          mtu = pmtu_bytes(qp.cfg.pmtu);
          send_sges(work.wqe, sges);
          scatter(qp, sges, longint'(psn_diff(packet.psn, work.first_psn)) * mtu,
                  packet.payload);
          work.response_next = packet.psn + 24'd1;
          note_una(qp, packet.psn);
          if (packet.psn == work.last_psn) begin
            work.done = 1'b1;
            acknowledge(qp, packet.psn);
            acknowledge_held(qp);
          end
        end

        OP_ATOMIC_ACKNOWLEDGE: begin
          work = find_work(qp, packet.psn);
          if (work == null || work.done || !earlier_reads_done(qp, work)) begin
            qp.duplicates++;
            return;
          end
          acknowledge(qp, packet.psn - 24'd1);
          orig = {};
          for (int i = 0; i < 8; i++) begin
            orig.push_back(packet.atomic_orig[8*i+:8]);
          end
          send_sges(work.wqe, sges);
          scatter(qp, sges, 0, orig);
          work.done = 1'b1;
          note_una(qp, packet.psn);
          acknowledge(qp, packet.psn);
          acknowledge_held(qp);
        end

        default: begin
          fail($sformatf("QP %0d: opcode %02x is not a response", qp.qpn, packet.opcode));
        end
      endcase
    endfunction

    // ------------------------------------------------------------------------
    // Responder over a lossy link
    // ------------------------------------------------------------------------
    function void allow_nak(dn_model_qp qp, bit [7:0] syndrome);
      dn_nak_t nak;
      nak.psn      = qp.epsn;
      nak.syndrome = syndrome;
      nak.msn      = qp.msn;
      qp.naks_allowed.push_back(nak);
      qp.nak_pending = 1'b1;
    endfunction

    function bit recv_queue_empty(dn_model_qp qp);
      if (uses_srq(qp)) begin
        return !srqs.exists(qp.cfg.srqn) ||
               srqs[qp.cfg.srqn].taken == srqs[qp.cfg.srqn].doorbell;
      end
      return qp.rq_taken == qp.rq_doorbell;
    endfunction

    // A duplicate READ is answered from its ring entry, from its PSN to the
    // end of the entry. The MSN of these responses is left unchecked.
    function void respond_duplicate_read(dn_model_qp qp, dn_roce_packet request);
      dn_model_read_entry entry;
      dn_model_answer     answer;
      dn_roce_packet      packet;
      dn_bytes_t          data;
      int unsigned        mtu;
      int unsigned        skip;
      int unsigned        count;
      longint unsigned    offset;

      entry = null;
      foreach (qp.read_ring[i]) begin
        if (psn_diff(request.psn, qp.read_ring[i].first_psn) >= 0 &&
            psn_diff(request.psn, qp.read_ring[i].first_psn) < int'(qp.read_ring[i].count)) begin
          entry = qp.read_ring[i];
        end
      end
      if (entry == null) begin
        fail($sformatf("QP %0d: duplicate READ at PSN %06x matches no ring entry", qp.qpn,
                       request.psn));
        return;
      end
      mtu    = pmtu_bytes(qp.cfg.pmtu);
      skip   = int'(psn_diff(request.psn, entry.first_psn));
      offset = longint'(skip) * mtu;
      if (request.reth_va != entry.va + offset || request.reth_rkey != entry.rkey ||
          request.reth_dmalen != 32'(entry.length - offset)) begin
        fail($sformatf("QP %0d: READ resent at PSN %06x asks for %h+%0d, its entry holds %h+%0d from PSN %06x",
                       qp.qpn, request.psn, request.reth_va, request.reth_dmalen, entry.va,
                       entry.length, entry.first_psn));
      end
      data  = read_virtual(entry.rkey, entry.va + offset, entry.length - offset, ACC_REM_READ,
                           1'b1, qp.cfg.pd);
      count = entry.count - skip;
      for (int unsigned i = 0; i < count; i++) begin
        qp.dropped_duplicate.delete(int'(request.psn + 24'(i)));
      end
      for (int unsigned i = 0; i < count; i++) begin
        answer              = new();
        answer.received_end = qp.received_before;
        packet              = skeleton(qp, answer);
        if (count == 1) begin
          packet.opcode = OP_READ_RESPONSE_ONLY;
        end else if (i == 0) begin
          packet.opcode = OP_READ_RESPONSE_FIRST;
        end else if (i == count - 1) begin
          packet.opcode = OP_READ_RESPONSE_LAST;
        end else begin
          packet.opcode = OP_READ_RESPONSE_MIDDLE;
        end
        packet.psn           = request.psn + 24'(i);
        packet.aeth_syndrome = AETH_ACK_NO_CREDIT;
        packet.aeth_msn      = qp.msn;
        packet.msn_free      = 1'b1;
        for (longint unsigned j = longint'(i) * mtu; j < data.size() &&
             j < longint'(i + 1) * mtu; j++) begin
          packet.payload.push_back(data[j]);
        end
        qp.expected_responses.push_back(packet);
      end
    endfunction

    // A duplicate atomic is answered with the original value its first
    // execution stored, and memory is not touched again.
    function void respond_duplicate_atomic(dn_model_qp qp, dn_roce_packet request);
      dn_model_answer answer;
      dn_roce_packet  packet;
      if (!qp.atomic_orig.exists(int'(request.psn))) begin
        fail($sformatf("QP %0d: duplicate atomic at PSN %06x matches no executed atomic",
                       qp.qpn, request.psn));
        return;
      end
      qp.dropped_duplicate.delete(int'(request.psn));
      answer               = new();
      answer.received_end  = qp.received_before;
      packet               = skeleton(qp, answer);
      packet.opcode        = OP_ATOMIC_ACKNOWLEDGE;
      packet.psn           = request.psn;
      packet.aeth_syndrome = AETH_ACK_NO_CREDIT;
      packet.aeth_msn      = qp.msn;
      packet.msn_free      = 1'b1;
      packet.atomic_orig   = qp.atomic_orig[int'(request.psn)];
      packet.orig_free     = atomic_order_free;
      qp.expected_responses.push_back(packet);
    endfunction

    // Returns 1 when the packet is new and should be executed.
    function bit responder_classify(dn_model_qp qp, dn_roce_packet packet);
      int difference;
      bit starts_receive;

      difference = psn_diff(packet.psn, qp.epsn);
      if (difference > 0) begin
        if (!qp.nak_pending) begin
          allow_nak(qp, 8'h60);
          qp.seq_naks_sent++;
        end
        return 1'b0;
      end
      if (difference < 0) begin
        qp.duplicates++;
        if (packet.opcode == OP_READ_REQUEST) begin
          respond_duplicate_read(qp, packet);
        end else if (packet.opcode inside {OP_COMPARE_SWAP, OP_FETCH_ADD}) begin
          respond_duplicate_atomic(qp, packet);
        end
        return 1'b0;
      end

      // the expected PSN clears a pending NAK; RNR is decided on it again
      qp.nak_pending = 1'b0;
      starts_receive = packet.opcode inside {OP_SEND_FIRST, OP_SEND_ONLY, OP_SEND_ONLY_IMM,
                                             OP_WRITE_ONLY_IMM} ||
                       (packet.opcode == OP_WRITE_LAST_IMM);
      if (starts_receive && recv_queue_empty(qp)) begin
        allow_nak(qp, {3'b001, qp.cfg.min_rnr});
        qp.rnr_naks_sent++;
        return 1'b0;
      end
      return 1'b1;
    endfunction

    // ------------------------------------------------------------------------
    // Responder
    // ------------------------------------------------------------------------
    function void count_new_packet(dn_model_qp qp, dn_roce_packet packet);
      qp.msn_at[packet.psn] = qp.msn;
      qp.ack_count++;
      if (packet.ackreq || qp.ack_count >= cfg.ack_coalesce) begin
        qp.expected_responses.push_back(make_ack(qp, packet.psn, qp.msn));
        qp.ack_count = 0;
      end
    endfunction

    function bit take_recv_wqe(dn_model_qp qp, output int unsigned index);
      dn_model_srq srq;
      if (uses_srq(qp)) begin
        if (!srqs.exists(qp.cfg.srqn)) begin
          fail($sformatf("QP %0d uses SRQ %0d, which is not known", qp.qpn, qp.cfg.srqn));
          return 1'b0;
        end
        srq   = srqs[qp.cfg.srqn];
        index = srq.taken;
        if (srq.taken == srq.doorbell) begin
          fail($sformatf("QP %0d: SRQ %0d empty at PSN %06x; the model does not predict RNR",
                         qp.qpn, srq.srqn, qp.epsn));
          return 1'b0;
        end
        if (!srq.ring.exists(index)) begin
          fail($sformatf("SRQ %0d: index %0d was never posted", srq.srqn, index));
          return 1'b0;
        end
        qp.recv_wqe = srq.ring[index];
        srq.taken   = (srq.taken + 1) % 65536;
        return 1'b1;
      end
      index = qp.rq_taken;
      if (qp.rq_taken == qp.rq_doorbell) begin
        fail($sformatf("QP %0d: receive queue empty at PSN %06x; the model does not predict RNR", qp.qpn, qp.epsn));
        return 1'b0;
      end
      if (!qp.rq.exists(index)) begin
        fail($sformatf("QP %0d: receive index %0d was never posted", qp.qpn, index));
        return 1'b0;
      end
      qp.recv_wqe = qp.rq[index];
      qp.rq_taken = (qp.rq_taken + 1) % 65536;
      return 1'b1;
    endfunction

    function void recv_completion(dn_model_qp qp, bit [7:0] opcode, longint unsigned length,
                                  bit immediate, bit [31:0] imm, bit [23:0] last_psn);
      dn_cqe_t cqe;
      cqe                = '{default: 0};
      cqe.qpn            = 24'(qp.qpn);
      cqe.opcode         = opcode;
      cqe.status         = 8'd0;
      cqe.wqe_index      = 16'(qp.recv_index);
      cqe.flags          = immediate ? 8'h02 : 8'h00;
      if (uses_srq(qp)) begin
        cqe.flags[CQEF_SRQ] = 1'b1;
        cqe.srqn            = qp.cfg.srqn;
      end
      cqe.byte_len       = 32'(length);
      cqe.check_byte_len = 1'b1;
      cqe.imm            = immediate ? imm : 32'h0;
      cqe.last_psn       = last_psn;
      qp.expected_recv_cqes.push_back(cqe);
      qp.recv_completions++;
    endfunction

    function void respond_read(dn_model_qp qp, dn_roce_packet request);
      dn_bytes_t       data;
      dn_roce_packet   packet;
      int unsigned     mtu;
      int unsigned     count;
      longint unsigned length;

      mtu    = pmtu_bytes(qp.cfg.pmtu);
      length = request.reth_dmalen;
      count  = packet_count(length, mtu);
      if (!qp.cfg.flags[QPF_REM_READ]) begin
        fail($sformatf("QP %0d: READ without remote read right", qp.qpn));
      end
      data = read_virtual(request.reth_rkey, request.reth_va, length, ACC_REM_READ, 1'b1,
                          qp.cfg.pd);
      qp.msn = qp.msn + 24'd1;
      for (int unsigned i = 0; i < count; i++) begin
        packet = skeleton(qp);
        if (count == 1) begin
          packet.opcode = OP_READ_RESPONSE_ONLY;
        end else if (i == 0) begin
          packet.opcode = OP_READ_RESPONSE_FIRST;
        end else if (i == count - 1) begin
          packet.opcode = OP_READ_RESPONSE_LAST;
        end else begin
          packet.opcode = OP_READ_RESPONSE_MIDDLE;
        end
        packet.psn           = request.psn + 24'(i);
        packet.aeth_syndrome = AETH_ACK_NO_CREDIT;
        packet.aeth_msn      = qp.msn;
        for (longint unsigned j = longint'(i) * mtu; j < length && j < longint'(i + 1) * mtu;
             j++) begin
          packet.payload.push_back(data[j]);
        end
        qp.msn_at[packet.psn] = qp.msn;
        qp.expected_responses.push_back(packet);
      end
      begin
        dn_model_read_entry entry;
        entry           = new();
        entry.first_psn = request.psn;
        entry.count     = count;
        entry.va        = request.reth_va;
        entry.rkey      = request.reth_rkey;
        entry.length    = length;
        qp.read_ring.push_back(entry);
      end
      qp.epsn      = request.psn + 24'(count);
      qp.ack_count = 0;
    endfunction

    function void respond_atomic(dn_model_qp qp, dn_roce_packet request);
      dn_chunk_t     chunks[$];
      string         why;
      bit [63:0]     original;
      bit [63:0]     result;
      dn_roce_packet packet;

      if (!qp.cfg.flags[QPF_REM_ATOMIC]) begin
        fail($sformatf("QP %0d: atomic without remote atomic right", qp.qpn));
      end
      if (!translate(request.atomic_rkey, request.atomic_va, 8, ACC_REM_ATOMIC, 1'b1, qp.cfg.pd,
                     chunks, why) || chunks.size() != 1) begin
        fail($sformatf("QP %0d: atomic target: %s", qp.qpn, why));
        return;
      end
      original = mem.read64(chunks[0].addr);
      if (request.opcode == OP_COMPARE_SWAP) begin
        result = (original == request.atomic_compare) ? request.atomic_swap_add : original;
      end else begin
        result = original + request.atomic_swap_add;
      end
      mem.write64(chunks[0].addr, result);
      qp.msn               = qp.msn + 24'd1;
      packet               = skeleton(qp);
      packet.opcode        = OP_ATOMIC_ACKNOWLEDGE;
      packet.psn           = request.psn;
      packet.aeth_syndrome = AETH_ACK_NO_CREDIT;
      packet.aeth_msn      = qp.msn;
      packet.atomic_orig   = original;
      packet.orig_free     = atomic_order_free;
      qp.atomic_orig[int'(request.psn)] = original;
      qp.msn_at[packet.psn] = qp.msn;
      qp.expected_responses.push_back(packet);
      qp.epsn      = request.psn + 24'd1;
      qp.ack_count = 0;
    endfunction

    function void responder_receive(dn_model_qp qp, dn_roce_packet packet);
      dn_recv_wqe_t rwqe;
      dn_sge_t      sges[$];
      bit           first;
      bit           last;
      bit           is_send;
      int unsigned  index;

      if (!(qp.state inside {QPS_RTR, QPS_RTS})) begin
        fail($sformatf("QP %0d: request in state %0d", qp.qpn, qp.state));
        return;
      end
      // A request behind the committed PSN is a duplicate, and a READ or
      // atomic one is answered again from the ring.
      if (lossy && qp.commit_on_ack && !qp.committing) begin
        if (psn_diff(packet.psn, qp.epsn) >= 0) begin
          qp.held[int'(packet.psn)] = packet;
        end else begin
          void'(responder_classify(qp, packet));
        end
        return;
      end
      if (lossy) begin
        if (!responder_classify(qp, packet)) begin
          return;
        end
      end else if (packet.psn != qp.epsn) begin
        if (psn_diff(packet.psn, qp.epsn) < 0 && qp.refused) begin
          responder_resend(qp, packet);
          return;
        end
        fail($sformatf("QP %0d: request PSN %06x, expected %06x; the model does not predict duplicates or sequence errors", qp.qpn, packet.psn, qp.epsn));
        return;
      end else begin
        // A refused QP's engine drops every new request until the resend
        // reaches it, and sees it again in the resend.
        if (qp.refused) begin
          qp.refusal_frames++;
        end else begin
          note_expected_arrival(qp, packet.psn);
        end
        qp.msn_before[int'(packet.psn)]  = qp.msn;
        qp.start_index[int'(packet.psn)] = qp.executed;
        qp.executed++;
      end

      case (packet.opcode)
        OP_READ_REQUEST: begin
          respond_read(qp, packet);
          return;
        end
        OP_COMPARE_SWAP, OP_FETCH_ADD: begin
          respond_atomic(qp, packet);
          return;
        end
        default: ;
      endcase

      is_send = packet.opcode inside {OP_SEND_FIRST, OP_SEND_MIDDLE, OP_SEND_LAST,
                                      OP_SEND_LAST_IMM, OP_SEND_ONLY, OP_SEND_ONLY_IMM};
      first   = packet.opcode inside {OP_SEND_FIRST, OP_SEND_ONLY, OP_SEND_ONLY_IMM,
                                      OP_WRITE_FIRST, OP_WRITE_ONLY, OP_WRITE_ONLY_IMM};
      last    = packet.opcode inside {OP_SEND_LAST, OP_SEND_LAST_IMM, OP_SEND_ONLY,
                                      OP_SEND_ONLY_IMM, OP_WRITE_LAST, OP_WRITE_LAST_IMM,
                                      OP_WRITE_ONLY, OP_WRITE_ONLY_IMM};

      // opcode order
      if ((is_send && qp.in_write) || (!is_send && qp.in_send) ||
          (first && (qp.in_send || qp.in_write)) ||
          (!first && !(qp.in_send || qp.in_write))) begin
        fail($sformatf("QP %0d: opcode %s out of order at PSN %06x", qp.qpn,
                       opcode_name(packet.opcode), packet.psn));
        return;
      end

      if (is_send) begin
        if (first) begin
          if (!take_recv_wqe(qp, index)) begin
            return;
          end
          qp.in_send     = 1'b1;
          qp.recv_index  = index;
          qp.recv_offset = 0;
        end
        recv_sges(qp.recv_wqe, sges);
        scatter(qp, sges, qp.recv_offset, packet.payload);
        qp.recv_offset += packet.payload.size();
        if (last) begin
          qp.in_send = 1'b0;
          qp.msn     = qp.msn + 24'd1;
          recv_completion(qp, has_immdt(packet.opcode) ? CQE_OP_RECV_IMM : CQE_OP_RECV,
                          qp.recv_offset, has_immdt(packet.opcode), packet.immdt, packet.psn);
        end
      end else begin
        if (first) begin
          if (!qp.cfg.flags[QPF_REM_WRITE]) begin
            fail($sformatf("QP %0d: WRITE without remote write right", qp.qpn));
          end
          qp.in_write      = 1'b1;
          qp.write_va      = packet.reth_va;
          qp.write_rkey    = packet.reth_rkey;
          qp.write_length  = 0;
          qp.write_imm_wqe = 1'b0;
        end
        write_virtual(qp.write_rkey, qp.write_va, packet.payload, ACC_REM_WRITE, 1'b1,
                      qp.cfg.pd);
        qp.write_va     += packet.payload.size();
        qp.write_length += packet.payload.size();
        if (last) begin
          qp.in_write = 1'b0;
          qp.msn      = qp.msn + 24'd1;
          if (has_immdt(packet.opcode)) begin
            if (!take_recv_wqe(qp, index)) begin
              return;
            end
            qp.recv_index = index;
            recv_completion(qp, CQE_OP_WRITE_IMM, qp.write_length, 1'b1, packet.immdt,
                            packet.psn);
          end
        end
      end
      qp.epsn = qp.epsn + 24'd1;
      count_new_packet(qp, packet);
    endfunction

    // A request resent after a refusal was executed when it was first sent.
    // The resend counts only where it goes on from the last PSN resent, since
    // a frame of an earlier pass that follows a later RNR NAK is dropped
    // behind the refused PSN. The refusal ends when the resend reaches the
    // model's expected PSN.
    function void responder_resend(dn_model_qp qp, dn_roce_packet packet);
      if (psn_diff(packet.psn, qp.refused_psn) < 0) begin
        fail($sformatf("QP %0d: request PSN %06x resent below the refused PSN %06x", qp.qpn,
                       packet.psn, qp.refused_psn));
        return;
      end
      if (packet.psn != qp.resent_end) begin
        return;
      end
      note_expected_arrival(qp, packet.psn);
      qp.resent_end = last_psn_of(qp, packet) + 24'd1;
      if (qp.resent_end == qp.epsn) begin
        qp.refused = 1'b0;
      end
    endfunction

    // Each copy that may find its PSN expected may draw an RNR NAK of rule R22
    function void note_expected_arrival(dn_model_qp qp, bit [23:0] psn);
      if (qp.expected_arrivals.exists(int'(psn))) begin
        qp.expected_arrivals[int'(psn)]++;
      end else begin
        qp.expected_arrivals[int'(psn)] = 1;
      end
    endfunction

    // Executes the held requests from the expected PSN through psn, in order.
    // The answers queued here are listed in held_answers, because the engine
    // may have sent answers to later duplicates before them.
    function void commit_held(dn_model_qp qp, bit [23:0] psn);
      dn_roce_packet packet;
      int unsigned   queued;
      queued        = qp.expected_responses.size();
      qp.committing = 1'b1;
      while (psn_diff(psn, qp.epsn) >= 0 && qp.held.exists(int'(qp.epsn))) begin
        packet = qp.held[int'(qp.epsn)];
        qp.held.delete(int'(qp.epsn));
        responder_receive(qp, packet);
        if (qp.nak_pending) begin
          break;
        end
      end
      qp.committing = 1'b0;
      for (int unsigned i = queued; i < qp.expected_responses.size(); i++) begin
        if (qp.expected_responses[i].opcode != OP_ACKNOWLEDGE) begin
          qp.held_answers.push_back(qp.expected_responses[i]);
        end
      end
    endfunction

    // ------------------------------------------------------------------------
    // Frame arriving from the peer
    // ------------------------------------------------------------------------
    // A READ request reaches the PSN of its last response.
    function void note_received(dn_model_qp qp, dn_roce_packet packet);
      bit [23:0] last;
      last = packet.psn;
      if (packet.opcode == OP_READ_REQUEST) begin
        last = packet.psn + 24'(packet_count(packet.reth_dmalen, pmtu_bytes(qp.cfg.pmtu)) - 1);
      end
      if (psn_diff(last, qp.received_end) > 0) begin
        qp.received_end = last;
      end
    endfunction

    function void receive(dn_roce_packet packet);
      dn_model_qp qp;
      if (!qps.exists(int'(packet.dqpn))) begin
        if (drop_unknown) begin
          stale_frames++;
        end else begin
          fail($sformatf("frame %s for a QP the model does not know", packet.describe()));
        end
        return;
      end
      qp = qps[int'(packet.dqpn)];
      if (qp.state == QPS_ERROR) begin
        qp.dropped_in_error++;
        return;
      end
      if (packet.opcode inside {OP_READ_RESPONSE_FIRST, OP_READ_RESPONSE_MIDDLE,
                                OP_READ_RESPONSE_LAST, OP_READ_RESPONSE_ONLY,
                                OP_ACKNOWLEDGE, OP_ATOMIC_ACKNOWLEDGE}) begin
        requester_receive(qp, packet);
      end else begin
        qp.received_before  = qp.received_end;
        qp.any_arrival      = 1'b1;
        qp.last_arrival_psn = packet.psn;
        responder_receive(qp, packet);
        note_received(qp, packet);
      end
    endfunction

    // ------------------------------------------------------------------------
    // Quiescence
    // ------------------------------------------------------------------------
    // On a lossy link the responder may drop a duplicate READ or atomic
    // that finds its duplicate slots full (specification, rule R15). An
    // answer still expected only for duplicates does not keep the engine
    // busy, because a requester that needs it keeps its WQE pending and
    // resends.
    function bit answers_only(dn_model_qp qp);
      dn_model_answer answer;
      if (!lossy) begin
        return 1'b0;
      end
      foreach (qp.expected_responses[i]) begin
        if (!$cast(answer, qp.expected_responses[i])) begin
          return 1'b0;
        end
      end
      return 1'b1;
    endfunction

    function bit responses_due(dn_model_qp qp);
      return qp.expected_responses.size() != 0 && !answers_only(qp);
    endfunction

    // Gives up the answers left to duplicates once traffic has ended, and
    // returns how many duplicates they answered
    function int unsigned give_up_answers();
      int unsigned given_up;
      given_up = 0;
      foreach (qps[q]) begin
        if (qps[q].expected_responses.size() == 0 || !answers_only(qps[q])) begin
          continue;
        end
        foreach (qps[q].expected_responses[i]) begin
          qps[q].dropped_duplicate[int'(qps[q].expected_responses[i].psn)] = 1'b1;
          if (qps[q].expected_responses[i].opcode inside {OP_ATOMIC_ACKNOWLEDGE,
                                                          OP_READ_RESPONSE_FIRST,
                                                          OP_READ_RESPONSE_ONLY}) begin
            given_up++;
          end
        end
        qps[q].expected_responses.delete();
      end
      return given_up;
    endfunction

    function bit idle();
      foreach (qps[q]) begin
        if (qps[q].abandoned) begin
          continue;
        end
        if (qps[q].sq_built != qps[q].sq_doorbell || qps[q].pending.size() != 0 ||
            qps[q].expected_requests.size() != 0 || responses_due(qps[q]) ||
            qps[q].expected_send_cqes.size() != 0 || qps[q].expected_recv_cqes.size() != 0 ||
            qps[q].rewind_due || qps[q].resending || qps[q].refused ||
            qps[q].success_unacked.size() != 0) begin
          return 1'b0;
        end
      end
      return 1'b1;
    endfunction

    function string busy_reason();
      foreach (qps[q]) begin
        if (qps[q].abandoned) begin
          continue;
        end
        if (qps[q].sq_built != qps[q].sq_doorbell) begin
          return $sformatf("QP %0d: WQEs %0d to %0d not sent", q, qps[q].sq_built,
                           qps[q].sq_doorbell);
        end
        if (qps[q].pending.size() != 0) begin
          return $sformatf("QP %0d: %0d WQEs not completed, oldest %0d (PSN %06x to %06x)", q,
                           qps[q].pending.size(), qps[q].pending[0].index,
                           qps[q].pending[0].first_psn, qps[q].pending[0].last_psn);
        end
        if (qps[q].rewind_due) begin
          return $sformatf("QP %0d: no resend from PSN %06x after its RNR NAK", q,
                           qps[q].rewind_psn);
        end
        if (qps[q].resending) begin
          return $sformatf("QP %0d: resend stopped at PSN %06x before %06x", q,
                           qps[q].resend_psn, qps[q].sent_end);
        end
        if (qps[q].refused) begin
          return $sformatf("QP %0d: refused at PSN %06x and resent only to %06x of %06x", q,
                           qps[q].refused_psn, qps[q].resent_end, qps[q].epsn);
        end
        if (qps[q].expected_requests.size() != 0) begin
          return $sformatf("QP %0d: %0d request frames not seen, next %s", q,
                           qps[q].expected_requests.size(),
                           qps[q].expected_requests[0].describe());
        end
        if (responses_due(qps[q])) begin
          return $sformatf("QP %0d: %0d response frames not seen, next %s", q,
                           qps[q].expected_responses.size(),
                           qps[q].expected_responses[0].describe());
        end
        if (qps[q].expected_send_cqes.size() != 0) begin
          return $sformatf("QP %0d: %0d send CQEs not seen, next %s", q,
                           qps[q].expected_send_cqes.size(),
                           describe_cqe(qps[q].expected_send_cqes[0]));
        end
        if (qps[q].success_unacked.size() != 0) begin
          return $sformatf("QP %0d: completed the receive WQE of the message ending at PSN %06x with success, and no ACK covers it",
                           q, qps[q].success_unacked[0]);
        end
        if (qps[q].expected_recv_cqes.size() != 0) begin
          return $sformatf("QP %0d: %0d receive CQEs not seen, next %s", q,
                           qps[q].expected_recv_cqes.size(),
                           describe_cqe(qps[q].expected_recv_cqes[0]));
        end
      end
      return "idle";
    endfunction
  endclass

endpackage
