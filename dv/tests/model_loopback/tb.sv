// ----------------------------------------------------------------------------
// tb.sv
// Model-to-model loopback through the scoreboard
// ----------------------------------------------------------------------------
// Two model engines stand in for the design and exchange frames in a random
// interleaving, with ACKs coalesced at random. Every frame and CQE they make
// goes through the scoreboard against a second pair of models.
module tb;

  import dn_tb_pkg::*;
  import dn_roce_pkg::*;
  import dn_model_pkg::*;
  import dn_board_pkg::*;

  import "DPI-C" function int dn_pcap_open(input string path);
  import "DPI-C" function int dn_pcap_byte(input int handle, input int value);
  import "DPI-C" function int dn_pcap_frame(input int handle, input int seconds, input int microseconds);
  import "DPI-C" function int dn_pcap_close(input int handle);

  localparam int unsigned QPS        = 12;
  localparam int unsigned WQES_PER_QP = 24;

  typedef struct {
    int              from;
    bit [31:0]       from_key;
    bit [63:0]       from_va;
    int              to;
    bit [31:0]       to_key;
    bit [63:0]       to_va;
    longint unsigned length;
  } copy_t;

  dn_model_engine  board_models[2];
  dn_model_engine  stand_in[2];
  dn_board         board;
  dn_rand          random;
  copy_t           copies[$];
  int              pcap;
  longint unsigned pa_next[2];
  int unsigned     mpt_next[2];
  int unsigned     mtt_next[2];
  longint unsigned va_next[2];
  int unsigned     errors;
  int unsigned     recv_index[int unsigned];

  // ==========================================================================
  // Setup applied alike to the stand-ins and the scoreboard's models
  // ==========================================================================
  function automatic dn_model_region make_region(int side, longint unsigned length,
                                                 longint unsigned offset, bit page_2m);
    dn_model_region  region;
    longint unsigned page;
    int unsigned     count;
    page             = page_2m ? PAGE_2M : PAGE_4K;
    count            = int'((offset + length + page - 1) / page);
    va_next[side]    = (va_next[side] + page - 1) / page * page;
    pa_next[side]    = (pa_next[side] + page - 1) / page * page;
    region           = new();
    region.index     = mpt_next[side]++;
    region.tag       = 8'(region.index * 37 + 5);
    region.base_va   = va_next[side] + offset;
    region.length    = length;
    region.access    = 8'h8f;
    region.page_2m   = page_2m;
    region.pd        = 16'd1;
    region.mtt_base  = mtt_next[side];
    mtt_next[side]  += count;
    va_next[side]   += longint'(count + 1) * page;
    for (int unsigned i = 0; i < count; i++) begin
      region.pages.push_back(pa_next[side] + longint'(2 * (count - 1 - i)) * page);
    end
    pa_next[side]   += longint'(2 * count) * page;
    board_models[side].add_region(region);
    stand_in[side].add_region(region);
    return region;
  endfunction

  function automatic void fill(int side, dn_model_region region);
    dn_bytes_t data;
    for (longint unsigned i = 0; i < region.length; i++) begin
      data.push_back(random.next_byte());
    end
    board_models[side].write_virtual(region.key(), region.base_va, data, 0, 1'b0, region.pd);
    stand_in[side].write_virtual(region.key(), region.base_va, data, 0, 1'b0, region.pd);
  endfunction

  function automatic void add_pair(int unsigned qpn_a, int unsigned qpn_b, bit [2:0] pmtu,
                                   bit ipv6, bit [23:0] psn_a, bit [23:0] psn_b);
    dn_qp_config cfg[2];
    for (int side = 0; side < 2; side++) begin
      cfg[side]           = new();
      cfg[side].pmtu      = pmtu;
      cfg[side].flags     = 8'h0e | (ipv6 ? 8'h01 : 8'h00);
      cfg[side].scqn      = 10'(side + 1);
      cfg[side].rcqn      = 10'(side + 1);
      cfg[side].tclass    = 8'h68;
      cfg[side].hop_limit = 8'd63;
      cfg[side].udp_sport = 16'hc000 | 16'(qpn_a);
      cfg[side].dmac      = side ? board_models[0].cfg.mac : board_models[1].cfg.mac;
      cfg[side].dip       = ipv6 ? (side ? board_models[0].cfg.ipv6 : board_models[1].cfg.ipv6)
                                 : {side ? board_models[0].cfg.ipv4 : board_models[1].cfg.ipv4,
                                    96'h0};
    end
    cfg[0].dqpn   = qpn_b;
    cfg[1].dqpn   = qpn_a;
    cfg[0].sq_psn = psn_a;
    cfg[0].epsn   = psn_b;
    cfg[1].sq_psn = psn_b;
    cfg[1].epsn   = psn_a;
    for (int side = 0; side < 2; side++) begin
      void'(board_models[side].add_qp(side ? qpn_b : qpn_a, cfg[side]));
      void'(stand_in[side].add_qp(side ? qpn_b : qpn_a, cfg[side]));
      board_models[side].set_state(side ? qpn_b : qpn_a, QPS_RTS);
      stand_in[side].set_state(side ? qpn_b : qpn_a, QPS_RTS);
    end
  endfunction

  function automatic dn_sge_t sge_of(dn_model_region region, longint unsigned offset,
                                     longint unsigned length);
    dn_sge_t sge;
    sge.addr   = region.base_va + offset;
    sge.length = 32'(length);
    sge.lkey   = region.key();
    return sge;
  endfunction

  // One random WQE from side on qpn to the peer's QP, with its own buffers.
  function automatic void post_random(int side, int unsigned qpn, int unsigned peer_qpn,
                                      int unsigned index);
    dn_send_wqe_t    wqe;
    dn_recv_wqe_t    rwqe;
    dn_model_region  local_region;
    dn_model_region  remote_region;
    longint unsigned length;
    longint unsigned pieces[4];
    int unsigned     count;
    int unsigned     kind;
    copy_t           copy;

    wqe        = '{default: 0};
    kind       = random.below(100);
    length     = random.percent(10) ? 0 : random.range(1, 9000);
    wqe.flags  = random.percent(80) ? 8'h01 : 8'h00;
    wqe.imm    = 32'(random.next64());
    count      = (length == 0) ? 0 : random.range(1, 4);
    if (kind < 10) begin
      count  = 1;
      length = 8;
    end

    // buffers crossing a page boundary now and then; atomics stay aligned
    local_region  = make_region(side, length + 64, random.percent(50) ? 4096 - 37 : 0,
                                random.percent(15));
    remote_region = make_region(1 - side, length + 64,
                                (kind >= 10 && random.percent(50)) ? 4096 - 11 : 0,
                                random.percent(15));
    fill(side, local_region);
    fill(1 - side, remote_region);

    pieces = '{0, 0, 0, 0};
    for (int unsigned n = 0; n < count; n++) begin
      pieces[n] = (n == count - 1) ? length - (pieces[0] + pieces[1] + pieces[2])
                                   : random.range(0, length / count);
    end
    wqe.num_sge = 8'(count);
    wqe.sge0    = sge_of(local_region, 0, pieces[0]);
    wqe.sge1    = sge_of(local_region, pieces[0], pieces[1]);
    wqe.sge2    = sge_of(local_region, pieces[0] + pieces[1], pieces[2]);
    wqe.sge3    = sge_of(local_region, pieces[0] + pieces[1] + pieces[2], pieces[3]);
    wqe.raddr   = remote_region.base_va;
    wqe.rkey    = remote_region.key();

    if (kind < 5) begin
      wqe.op       = WOP_FETCH_ADD;
      wqe.raddr    = remote_region.base_va + 8;
      wqe.swap_add = random.next64();
    end else if (kind < 10) begin
      wqe.op       = WOP_CMP_SWAP;
      wqe.raddr    = remote_region.base_va + 16;
      wqe.compare  = 64'h1;
      if (random.percent(50)) begin
        dn_bytes_t current;
        current = board_models[1 - side].read_virtual(remote_region.key(),
                                                      remote_region.base_va + 16, 8, 0, 1'b0,
                                                      16'd1);
        foreach (current[i]) begin
          wqe.compare[8*i+:8] = current[i];
        end
      end
      wqe.swap_add = random.next64();
    end else if (kind < 40) begin
      wqe.op = random.percent(50) ? WOP_SEND : WOP_SEND_IMM;
    end else if (kind < 70) begin
      wqe.op = random.percent(50) ? WOP_WRITE : WOP_WRITE_IMM;
    end else begin
      wqe.op = WOP_READ;
    end

    // receive WQE for SENDs and WRITEs with immediate
    if (wqe.op inside {WOP_SEND, WOP_SEND_IMM, WOP_WRITE_IMM}) begin
      rwqe      = '{default: 0};
      rwqe.sge0 = sge_of(remote_region, 0, length / 2);
      rwqe.sge1 = sge_of(remote_region, length / 2, length - length / 2 + 64);
      if (length / 2 == 0) begin
        rwqe.sge0 = sge_of(remote_region, 0, length + 64);
      end
      board_models[1 - side].post_recv(peer_qpn, recv_index[peer_qpn], rwqe);
      stand_in[1 - side].post_recv(peer_qpn, recv_index[peer_qpn], rwqe);
      recv_index[peer_qpn]++;
      board_models[1 - side].doorbell_rq(peer_qpn, recv_index[peer_qpn]);
      stand_in[1 - side].doorbell_rq(peer_qpn, recv_index[peer_qpn]);
    end

    board_models[side].post_send(qpn, index, wqe);
    stand_in[side].post_send(qpn, index, wqe);
    board_models[side].doorbell_sq(qpn, index + 1);
    stand_in[side].doorbell_sq(qpn, index + 1);

    if (wqe.op inside {WOP_SEND, WOP_SEND_IMM, WOP_WRITE, WOP_WRITE_IMM}) begin
      copy = '{side, local_region.key(), local_region.base_va, 1 - side, remote_region.key(),
               remote_region.base_va, length};
      copies.push_back(copy);
    end else if (wqe.op == WOP_READ) begin
      copy = '{1 - side, remote_region.key(), remote_region.base_va, side, local_region.key(),
               local_region.base_va, length};
      copies.push_back(copy);
    end
  endfunction

  // ==========================================================================
  // Stand-in transmit and completion
  // ==========================================================================
  function automatic void capture(dn_bytes_t data, longint unsigned number);
    int status;
    status = 0;
    foreach (data[i]) begin
      status = status | dn_pcap_byte(pcap, int'(data[i]));
    end
    status = status | dn_pcap_frame(pcap, 0, int'(number));
    if (status != 0) begin
      $error("pcap write failed");
    end
  endfunction

  function automatic bit send_one(int side, longint unsigned number, bit damage);
    int unsigned   keys[$];
    dn_model_qp    qp;
    dn_roce_packet packet;
    dn_bytes_t     data;
    int unsigned   start;

    foreach (stand_in[side].qps[q]) keys.push_back(q);
    start = random.below(keys.size());
    for (int unsigned k = 0; k < keys.size(); k++) begin
      qp = stand_in[side].qps[keys[(start + k) % keys.size()]];
      if (qp.expected_requests.size() == 0) begin
        void'(stand_in[side].build_next(qp.qpn));
      end
      packet = null;
      if (qp.expected_responses.size() > 0 &&
          (qp.expected_requests.size() == 0 || random.percent(50))) begin
        packet = qp.expected_responses.pop_front();
        // coalesce: an ACK directly followed by another ACK may be left out
        if (packet.opcode == OP_ACKNOWLEDGE && qp.expected_responses.size() > 0 &&
            qp.expected_responses[0].opcode == OP_ACKNOWLEDGE && random.percent(40)) begin
          return 1'b1;
        end
      end else if (qp.expected_requests.size() > 0) begin
        packet = qp.expected_requests.pop_front();
      end
      if (packet != null) begin
        data = packet.pack();
        capture(data, number);
        if (damage) begin
          data[data.size() - 1] = data[data.size() - 1] ^ 8'h10;
        end
        board.observe(side, data);
        stand_in[1 - side].receive(packet);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void complete_all();
    dn_cqe_t cqe;
    for (int side = 0; side < 2; side++) begin
      foreach (stand_in[side].qps[q]) begin
        while (stand_in[side].qps[q].expected_send_cqes.size() > 0) begin
          cqe       = stand_in[side].qps[q].expected_send_cqes.pop_front();
          cqe.phase = 1'b1;
          board.check_cqe(side, stand_in[side].qps[q].cfg.scqn, pack_cqe(cqe));
        end
        while (stand_in[side].qps[q].expected_recv_cqes.size() > 0) begin
          cqe       = stand_in[side].qps[q].expected_recv_cqes.pop_front();
          cqe.phase = 1'b1;
          board.check_cqe(side, stand_in[side].qps[q].cfg.rcqn, pack_cqe(cqe));
        end
      end
    end
  endfunction

  // ==========================================================================
  // Run
  // ==========================================================================
  initial begin
    longint unsigned seed;
    longint unsigned number;
    int unsigned     mismatches_before;
    bit              sent;
    dn_bytes_t       want;
    dn_bytes_t       seen;

    seed = {32'($urandom), 32'($urandom)};
    $display("model_loopback: seed %0d", seed);
    random = new(seed);
    for (int side = 0; side < 2; side++) begin
      board_models[side] = new(side ? "B" : "A");
      stand_in[side]     = new(side ? "B stand-in" : "A stand-in");
      pa_next[side]      = side ? 64'h20_1000_0000 : 64'h10_1000_0000;
      va_next[side]      = side ? 64'h7000_0000_0000 : 64'h6000_0000_0000;
      mpt_next[side]     = 1;
      mtt_next[side]     = 0;
    end
    board_models[1].cfg.mac  = 48'h02_00_00_00_00_02;
    board_models[1].cfg.ipv4 = 32'h0a00_0002;
    board_models[1].cfg.ipv6 = 128'hfd00_0000_0000_0000_0000_0000_0000_0002;
    stand_in[1].cfg.mac      = board_models[1].cfg.mac;
    stand_in[1].cfg.ipv4     = board_models[1].cfg.ipv4;
    stand_in[1].cfg.ipv6     = board_models[1].cfg.ipv6;
    board = new(board_models[0], board_models[1]);
    pcap  = dn_pcap_open("model_loopback.pcap");
    if (pcap < 0) begin
      $fatal(1, "cannot open model_loopback.pcap");
    end

    // QP pairs over every path MTU, both IP versions and PSNs near the wrap
    for (int unsigned i = 0; i < QPS; i++) begin
      add_pair(16 + i * 256, 300 + i, 3'(PMTU_1024 + i % 3), i % 2,
               (i % 4 == 3) ? 24'hff_fff0 : 24'(i * 1000),
               (i % 4 == 1) ? 24'hff_fffa : 24'(i * 77));
      recv_index[16 + i * 256] = 0;
      recv_index[300 + i]      = 0;
    end
    for (int unsigned w = 0; w < WQES_PER_QP; w++) begin
      for (int unsigned i = 0; i < QPS; i++) begin
        post_random(0, 16 + i * 256, 300 + i, w);
        if (w % 2 == 0) begin
          post_random(1, 300 + i, 16 + i * 256, w / 2);
        end
      end
    end

    // exchange until both stand-ins are idle, damaging frame 40 once
    number = 0;
    do begin
      sent = 1'b0;
      for (int side = 0; side < 2; side++) begin
        if (random.percent(70)) begin
          mismatches_before = board.mismatches;
          board.expect_mismatches = (number == 40);
          if (send_one(side, number, number == 40)) begin
            sent = 1'b1;
            if (number == 40 && board.mismatches != mismatches_before + 1) begin
              $error("the damaged frame was not caught");
              errors++;
            end
            board.expect_mismatches = 1'b0;
            number++;
          end
        end else begin
          sent = 1'b1;
        end
      end
      if (random.percent(10)) begin
        complete_all();
      end
    end while (sent || !stand_in[0].idle() || !stand_in[1].idle());
    complete_all();
    void'(dn_pcap_close(pcap));

    // stand-in memories against the scoreboard's models, region by region
    for (int side = 0; side < 2; side++) begin
      foreach (stand_in[side].regions[r]) begin
        dn_model_region region;
        region = stand_in[side].regions[r];
        want = board_models[side].read_virtual(region.key(), region.base_va, region.length, 0,
                                               1'b0, region.pd);
        seen = stand_in[side].read_virtual(region.key(), region.base_va, region.length, 0,
                                           1'b0, region.pd);
        if (want != seen) begin
          $error("side %0d region %0d differs between the models", side, r);
          errors++;
        end
      end
    end

    // independent check: every SEND, WRITE and READ left a copy of its source
    foreach (copies[c]) begin
      want = board_models[copies[c].from].read_virtual(copies[c].from_key, copies[c].from_va,
                                                       copies[c].length, 0, 1'b0, 16'd1);
      seen = board_models[copies[c].to].read_virtual(copies[c].to_key, copies[c].to_va,
                                                     copies[c].length, 0, 1'b0, 16'd1);
      if (want != seen) begin
        $error("copy %0d of %0d bytes did not arrive intact", c, copies[c].length);
        errors++;
      end
    end

    board.report();
    $display("model_loopback: %0d steps, %0d copies checked", number, copies.size());
    if (errors == 0 && board.mismatches == 1 && board.idle() && board_models[0].errors == 0 &&
        board_models[1].errors == 0 && stand_in[0].errors == 0 && stand_in[1].errors == 0) begin
      $display("PASS");
    end else begin
      $error("model_loopback: %0d errors, %0d mismatches", errors, board.mismatches);
    end
    $finish;
  end

endmodule
