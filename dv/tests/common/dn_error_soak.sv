// ----------------------------------------------------------------------------
// dn_error_soak.sv
// QP errors under load, checked QP by QP
// ----------------------------------------------------------------------------
module dn_error_soak
  import dn_tb_pkg::*;
  import dn_roce_pkg::*;
  import dn_model_pkg::*;
  import dn_board_pkg::*;
#(
  parameter string NAME     = "top_error_soak",
  parameter bit    KEYS     = 1'b0,
  parameter bit    SGE_PAGE = 1'b0
) ();

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam int unsigned     HEALTHY        = 6;
  localparam int unsigned     VICTIMS        = 16;
  localparam int unsigned     SRQ_VICTIMS    = 4;
  localparam int unsigned     PAIRS          = VICTIMS + 1;
  localparam int unsigned     SRQ_PAIR       = VICTIMS;
  localparam int unsigned     WAVES          = 4;
  localparam int unsigned     BATCHES        = 3;
  localparam int unsigned     BATCH_WQES     = 6;
  localparam int unsigned     LATE_WQES      = 3;
  localparam int unsigned     BATCH_GAP      = 2000;
  localparam int unsigned     WAVE_FIRST     = 800;
  localparam int unsigned     WAVE_LAST      = 5500;
  localparam int unsigned     HEALTHY_ROUNDS = 4;
  localparam int unsigned     HEALTHY_WQES   = 6;
  localparam int unsigned     SRQ_SENDS      = 12;
  localparam int unsigned     LONGEST        = 4000;
  localparam int unsigned     SLOT           = 8192;
  localparam int unsigned     SLOTS          = 40;
  localparam int unsigned     FAULT_SLOT     = SLOTS;
  localparam int unsigned     HEALTHY_QP_A   = 100;
  localparam int unsigned     HEALTHY_QP_B   = 600;
  localparam int unsigned     SRQ_QP_A       = 120;
  localparam int unsigned     SRQ_QP_B       = 620;
  localparam int unsigned     VICTIM_SET_A   = 5;
  localparam int unsigned     VICTIM_SET_B   = 9;
  localparam int unsigned     SRQN           = 3;
  localparam int unsigned     SRQ_LOG        = 8;
  localparam int unsigned     SRQ_WQES       = 112;
  localparam int unsigned     HEALTHY_CQ     = 1;
  localparam int unsigned     OWN_CQ         = 2;
  localparam int unsigned     CQ_LOG         = 12;
  localparam int unsigned     QUIET_CYCLES   = 2000;
  localparam int unsigned     SETTLE_LIMIT   = 30_000;
  localparam int unsigned     REFILL_LIMIT   = 15_000;
  localparam int unsigned     POLL_CYCLES    = 64;
  localparam int unsigned     ACCESS_BYTE    = 17;
  localparam bit [3:0]        KEY_INVALIDATE = 4'd4;
  localparam bit [7:0]        EVENT_QP_ERROR = 8'd2;
  localparam int unsigned     REFILL_LONGEST = 2048;

  // fault kinds
  localparam int unsigned     MODIFY_A          = 0;
  localparam int unsigned     MODIFY_B          = 1;
  localparam int unsigned     MODIFY_BOTH       = 2;
  localparam int unsigned     B_PLACE           = 3;
  localparam int unsigned     B_READ            = 4;
  localparam int unsigned     A_PAYLOAD         = 5;
  localparam int unsigned     A_PLACE           = 6;
  localparam int unsigned     A_FETCH           = 7;
  localparam int unsigned     CONTEXT_A         = 8;
  localparam int unsigned     CONTEXT_B         = 9;
  localparam int unsigned     LKEY_INVALIDATE   = 10;
  localparam int unsigned     RKEY_INVALIDATE   = 11;
  localparam int unsigned     REMOTE_PAGE       = 12;
  localparam int unsigned     OP_HIGH           = 13;
  localparam int unsigned     LOCAL_PAGE        = 14;
  localparam int unsigned     NO_FAULT          = 15;

  localparam int unsigned     MEMORY_KINDS[VICTIMS - SRQ_VICTIMS] =
                              '{MODIFY_A, MODIFY_B, MODIFY_BOTH, B_PLACE, B_PLACE, B_READ,
                                A_PAYLOAD, A_PLACE, A_FETCH, CONTEXT_A, CONTEXT_B, B_READ};
  localparam int unsigned     KEY_KINDS[VICTIMS - SRQ_VICTIMS] =
                              '{LKEY_INVALIDATE, LKEY_INVALIDATE, RKEY_INVALIDATE,
                                RKEY_INVALIDATE, REMOTE_PAGE, REMOTE_PAGE, REMOTE_PAGE, OP_HIGH,
                                OP_HIGH, MODIFY_A, MODIFY_B, MODIFY_BOTH};
  localparam int unsigned     PAGE_KINDS[VICTIMS - SRQ_VICTIMS] =
                              '{LKEY_INVALIDATE, RKEY_INVALIDATE, REMOTE_PAGE, REMOTE_PAGE,
                                OP_HIGH, LOCAL_PAGE, LOCAL_PAGE, LOCAL_PAGE, LOCAL_PAGE,
                                MODIFY_A, MODIFY_B, MODIFY_BOTH};
  localparam int unsigned     MEMORY_SRQ_KINDS[SRQ_VICTIMS] =
                              '{MODIFY_A, MODIFY_B, MODIFY_BOTH, B_PLACE};
  localparam int unsigned     KEY_SRQ_KINDS[SRQ_VICTIMS] =
                              '{MODIFY_B, MODIFY_BOTH, RKEY_INVALIDATE, OP_HIGH};

  dn_harness h ();

  // ==========================================================================
  // Pairs checked by the test
  // ==========================================================================
  // Pairs 0 to VICTIMS-1 fail, pair SRQ_PAIR shares the SRQ and must not.
  int unsigned     qp_a[PAIRS];
  int unsigned     qp_b[PAIRS];
  int unsigned     kind[PAIRS];
  bit              on_srq[PAIRS];
  int unsigned     wave_of[PAIRS];
  bit [2:0]        mtu_code[PAIRS];
  bit [23:0]       first_psn[PAIRS];
  dn_model_region  local_region[PAIRS];
  dn_model_region  remote_region[PAIRS];
  dn_model_region  recv_region[PAIRS];
  dn_model_region  srq_region;

  dn_send_wqe_t    wqes[PAIRS][$];
  int unsigned     slots[PAIRS][$];
  dn_bytes_t       message[PAIRS][$];
  int unsigned     consumers[PAIRS][$];
  int unsigned     recv_posted[PAIRS];
  int              fault_index[PAIRS];
  longint unsigned fault_cycle[PAIRS];

  dn_cqe_t         send_seen[PAIRS][$];
  dn_cqe_t         recv_seen[PAIRS][$];
  bit [7:0]        syndromes[2][PAIRS][$];
  bit              early_event[2][PAIRS];
  bit              hit[2][PAIRS];
  bit [23:0]       request_psns[PAIRS][$];
  bit [7:0]        naks[PAIRS][$];

  int unsigned     srq_owner[int unsigned];
  int unsigned     pair_of_a[int unsigned];
  int unsigned     pair_of_b[int unsigned];
  bit              healthy_a[int unsigned];
  bit              healthy_b[int unsigned];

  // host ranges that answer with errors, mirrored to tell which pairs met one
  typedef struct {
    int              side;
    longint unsigned lowest;
    longint unsigned highest;
    bit              on_read;
    bit              on_write;
    int unsigned     pair;
  } fault_range_t;

  fault_range_t    ranges[$];
  bit              command_busy[2];
  bit              polling        = 1'b0;
  int unsigned     running        = 0;
  int unsigned     wave_cycle[WAVES];
  longint unsigned start_cycle;
  int unsigned     problems       = 0;
  int unsigned     events_unknown = 0;
  bit              trace          = 1'b0;

  function automatic void fail(string message);
    problems++;
    h.fail(message);
  endfunction

  function automatic string kind_name(int unsigned fault);
    case (fault)
      MODIFY_A:        return "QP_MODIFY of A";
      MODIFY_B:        return "QP_MODIFY of B";
      MODIFY_BOTH:     return "QP_MODIFY of both";
      B_PLACE:         return "B placement write error";
      B_READ:          return "B payload read error";
      A_PAYLOAD:       return "A payload read error";
      A_PLACE:         return "A placement write error";
      A_FETCH:         return "A WQE read error";
      CONTEXT_A:       return "A context write error";
      CONTEXT_B:       return "B context write error";
      LKEY_INVALIDATE: return "lkey invalidated";
      RKEY_INVALIDATE: return "rkey invalidated";
      REMOTE_PAGE:     return "invalid page in the remote range";
      OP_HIGH:         return "OP above 15";
      LOCAL_PAGE:      return "invalid page in the SGE";
      default:         return "none";
    endcase
  endfunction

  function automatic string pair_name(int unsigned p);
    return $sformatf("pair %0d (A QP %0d, B QP %0d, %s%s)", p, qp_a[p], qp_b[p],
                     kind_name(kind[p]), on_srq[p] ? ", SRQ" : "");
  endfunction

  // ==========================================================================
  // Commands, one at a time on each side
  // ==========================================================================
  task automatic lock(int side);
    while (command_busy[side]) begin
      @(posedge h.clk);
    end
    command_busy[side] = 1'b1;
  endtask

  task automatic unlock(int side);
    command_busy[side] = 1'b0;
  endtask

  task automatic modify_error(int side, int unsigned qpn);
    lock(side);
    if (side) begin
      h.b.modify_qp(qpn, QPS_ERROR, 1'b0, 0, 1'b0, 0);
    end else begin
      h.a.modify_qp(qpn, QPS_ERROR, 1'b0, 0, 1'b0, 0);
    end
    unlock(side);
  endtask

  // MPT valid bit cleared in host memory, then the cached entry dropped
  task automatic invalidate_key(int side, dn_model_region region);
    dn_bytes_t       entry;
    longint unsigned address;
    bit [7:0]        status;
    address = (side ? h.b.MPT_BASE : h.a.MPT_BASE) + MPT_BYTES * region.index;
    lock(side);
    if (side) begin
      entry = h.b.mem.read_bytes(address, MPT_BYTES);
      entry[ACCESS_BYTE][ACC_VALID] = 1'b0;
      h.b.mem.write_bytes(address, entry);
      h.b.command(KEY_INVALIDATE, region.index, 0, 0, 0, 0, status);
    end else begin
      entry = h.a.mem.read_bytes(address, MPT_BYTES);
      entry[ACCESS_BYTE][ACC_VALID] = 1'b0;
      h.a.mem.write_bytes(address, entry);
      h.a.command(KEY_INVALIDATE, region.index, 0, 0, 0, 0, status);
    end
    unlock(side);
    if (status != 0) begin
      fail($sformatf("KEY_INVALIDATE of key index %0d on %s ended with status %0d",
                     region.index, side ? "B" : "A", status));
    end
  endtask

  // Translation entry of one page written with its valid bit clear, before
  // any access can have cached it
  function automatic void invalidate_page(int side, dn_model_region region, int unsigned page);
    longint unsigned address;
    address = (side ? h.b.MTT_BASE : h.a.MTT_BASE) + MTT_BYTES * (region.mtt_base + page);
    if (side) begin
      h.b.mem.write64(address, 64'h0);
    end else begin
      h.a.mem.write64(address, 64'h0);
    end
  endfunction

  function automatic void fail_range(int side, longint unsigned lowest, longint unsigned highest,
                                     bit on_read, bit on_write, int unsigned p);
    ranges.push_back(fault_range_t'{side, lowest, highest, on_read, on_write, p});
    if (side) begin
      h.b.mem.add_error_range(lowest, highest, on_read, on_write);
    end else begin
      h.a.mem.add_error_range(lowest, highest, on_read, on_write);
    end
  endfunction

  // every page of a region
  function automatic void fail_region(int side, dn_model_region region, bit on_read,
                                      bit on_write, int unsigned p);
    foreach (region.pages[i]) begin
      fail_range(side, region.pages[i], region.pages[i] + region.page_bytes() - 1, on_read,
                 on_write, p);
    end
  endfunction

  function automatic void clear_ranges();
    ranges = {};
    h.a.mem.clear_error_ranges();
    h.b.mem.clear_error_ranges();
  endfunction

  // The host model answers a burst with an error when it overlaps a range
  // at its address handshake.
  function automatic void note_burst(int side, longint unsigned address, int unsigned length,
                                     bit write);
    longint unsigned last;
    last = address + 128 * (length + 1) - 1;
    foreach (ranges[i]) begin
      if (ranges[i].side == side && (write ? ranges[i].on_write : ranges[i].on_read) &&
          address <= ranges[i].highest && last >= ranges[i].lowest) begin
        hit[side][ranges[i].pair] = 1'b1;
      end
    end
  endfunction

  always @(posedge h.clk) begin
    if (ranges.size() != 0) begin
      if (h.a.axi_arvalid === 1'b1 && h.a.axi_arready === 1'b1) begin
        note_burst(0, h.a.axi_araddr, h.a.axi_arlen, 1'b0);
      end
      if (h.a.axi_awvalid === 1'b1 && h.a.axi_awready === 1'b1) begin
        note_burst(0, h.a.axi_awaddr, h.a.axi_awlen, 1'b1);
      end
      if (h.b.axi_arvalid === 1'b1 && h.b.axi_arready === 1'b1) begin
        note_burst(1, h.b.axi_araddr, h.b.axi_arlen, 1'b0);
      end
      if (h.b.axi_awvalid === 1'b1 && h.b.axi_awready === 1'b1) begin
        note_burst(1, h.b.axi_awaddr, h.b.axi_awlen, 1'b1);
      end
    end
  end

  // ==========================================================================
  // Work requests of the checked pairs
  // ==========================================================================
  function automatic bit takes_receive(bit [7:0] op);
    return op inside {WOP_SEND, WOP_SEND_IMM, WOP_WRITE_IMM};
  endfunction

  function automatic bit is_atomic(bit [7:0] op);
    return op inside {WOP_CMP_SWAP, WOP_FETCH_ADD};
  endfunction

  function automatic bit [7:0] random_op(int unsigned p);
    int unsigned pick;
    pick = h.random.below(100);
    if (p == SRQ_PAIR) begin
      return WOP_SEND;
    end
    if (on_srq[p]) begin
      return (pick < 50) ? WOP_SEND : (pick < 70) ? WOP_WRITE : WOP_READ;
    end
    return (pick < 20) ? WOP_SEND :
           (pick < 28) ? WOP_SEND_IMM :
           (pick < 48) ? WOP_WRITE :
           (pick < 56) ? WOP_WRITE_IMM :
           (pick < 86) ? WOP_READ :
           (pick < 93) ? WOP_CMP_SWAP : WOP_FETCH_ADD;
  endfunction

  function automatic longint unsigned bytes_read(int side, dn_model_region region,
                                                 longint unsigned offset,
                                                 longint unsigned length,
                                                 output dn_bytes_t data);
    dn_chunk_t       chunks[$];
    dn_model_engine  model;
    string           why;
    dn_bytes_t       piece;
    model = side ? h.b.model : h.a.model;
    data  = {};
    if (!model.translate(region.key(), region.base_va + offset, length, 0, 1'b0, region.pd,
                         chunks, why)) begin
      return 0;
    end
    foreach (chunks[i]) begin
      piece = side ? h.b.mem.read_bytes(chunks[i].addr, chunks[i].length)
                   : h.a.mem.read_bytes(chunks[i].addr, chunks[i].length);
      data = {data, piece};
    end
    return data.size();
  endfunction

  // One WQE of pair p in slot of its regions, starting offset bytes into the
  // slot, with the receive WQE it takes on B. The doorbells are left to the
  // caller.
  function automatic void post_wqe(int unsigned p, bit [7:0] op, longint unsigned length,
                                   int unsigned slot, longint unsigned offset, bit signaled);
    dn_send_wqe_t    wqe;
    dn_recv_wqe_t    rwqe;
    dn_bytes_t       data;
    longint unsigned local_va;
    longint unsigned remote_va;

    local_va  = local_region[p].base_va + longint'(slot) * SLOT + offset;
    remote_va = remote_region[p].base_va + longint'(slot) * SLOT + offset;
    if (is_atomic(op)) begin
      length = 8;
    end
    wqe         = '{default: 0};
    wqe.op      = op;
    wqe.flags   = {7'h0, signaled};
    wqe.num_sge = (length == 0) ? 8'd0 : 8'd1;
    wqe.imm     = 32'(h.random.next64());
    wqe.raddr   = remote_va;
    wqe.rkey    = remote_region[p].key();
    wqe.sge0.addr   = local_va;
    wqe.sge0.length = 32'(length);
    wqe.sge0.lkey   = local_region[p].key();

    data = {};
    if (op inside {WOP_SEND, WOP_SEND_IMM, WOP_WRITE, WOP_WRITE_IMM}) begin
      data = h.a.random_bytes(length);
      if (length != 0) begin
        h.a.write_virtual(local_region[p].key(), local_va, data);
      end
    end else if (op == WOP_READ) begin
      data = h.b.random_bytes(length);
      if (length != 0) begin
        h.b.write_virtual(remote_region[p].key(), remote_va, data);
      end
    end else if (is_atomic(op)) begin
      wqe.raddr    = remote_va + 8;
      wqe.swap_add = h.random.next64();
      h.b.write_virtual(remote_region[p].key(), remote_va, h.b.random_bytes(16));
      void'(bytes_read(1, remote_region[p], longint'(slot) * SLOT + offset + 8, 8, data));
      if (op == WOP_CMP_SWAP && h.random.percent(50)) begin
        for (int i = 0; i < 8; i++) begin
          wqe.compare[8*i+:8] = data[i];
        end
      end
    end

    if (takes_receive(op)) begin
      if (!on_srq[p]) begin
        rwqe      = '{default: 0};
        rwqe.sge0 = h.sge_of(recv_region[p], longint'(recv_posted[p]) * SLOT, SLOT);
        h.b.post_recv(qp_b[p], rwqe);
        recv_posted[p]++;
      end
      consumers[p].push_back(wqes[p].size());
    end
    h.a.post_send(qp_a[p], wqe);
    wqes[p].push_back(wqe);
    slots[p].push_back(slot);
    message[p].push_back(data);
  endfunction

  function automatic void post_random(int unsigned p, bit signaled);
    bit [7:0]        op;
    longint unsigned length;
    op     = random_op(p);
    length = h.random.percent(5) ? 0 : h.random.range(1, LONGEST);
    post_wqe(p, op, length, wqes[p].size(), 0, signaled);
  endfunction

  task automatic ring(int unsigned p);
    if (!on_srq[p]) begin
      h.b.ring_rq(qp_b[p]);
    end
    h.a.ring_sq(qp_a[p]);
  endtask

  // ==========================================================================
  // Faults
  // ==========================================================================
  // The WQE that meets an injected fault goes first into the late batch, so
  // it is fetched, read or placed after the fault is in place.
  task automatic apply_fault(int unsigned p);
    longint unsigned line;
    longint unsigned length;
    longint unsigned offset;
    bit [7:0]        op;

    fault_cycle[p] = h.cycle;
    case (kind[p])
      MODIFY_A: begin
        modify_error(0, qp_a[p]);
      end
      MODIFY_B: begin
        modify_error(1, qp_b[p]);
      end
      MODIFY_BOTH: begin
        fork
          modify_error(0, qp_a[p]);
          modify_error(1, qp_b[p]);
        join
      end
      B_PLACE: begin
        fail_region(1, remote_region[p], 1'b0, 1'b1, p);
        if (!on_srq[p]) begin
          fail_region(1, recv_region[p], 1'b0, 1'b1, p);
        end
        post_wqe(p, WOP_WRITE, h.random.range(1, LONGEST), wqes[p].size(), 0, 1'b1);
      end
      B_READ: begin
        fail_region(1, remote_region[p], 1'b1, 1'b0, p);
        post_wqe(p, WOP_READ, h.random.range(1, LONGEST), wqes[p].size(), 0, 1'b1);
      end
      A_PAYLOAD: begin
        fail_region(0, local_region[p], 1'b1, 1'b0, p);
        post_wqe(p, WOP_WRITE, h.random.range(1, LONGEST), wqes[p].size(), 0, 1'b1);
      end
      A_PLACE: begin
        fail_region(0, local_region[p], 1'b0, 1'b1, p);
        post_wqe(p, WOP_READ, h.random.range(1, LONGEST), wqes[p].size(), 0, 1'b1);
      end
      A_FETCH: begin
        fail_range(0, h.a.rings[qp_a[p]].sq_base,
                   h.a.rings[qp_a[p]].sq_base + (SEND_WQE_BYTES << h.a.rings[qp_a[p]].sq_log) - 1,
                   1'b1, 1'b0, p);
      end
      CONTEXT_A: begin
        line = h.a.QPC_BASE + QPC_BYTES * qp_a[p];
        fail_range(0, line, line + QPC_BYTES - 1, 1'b0, 1'b1, p);
      end
      CONTEXT_B: begin
        line = h.b.QPC_BASE + QPC_BYTES * qp_b[p];
        fail_range(1, line, line + QPC_BYTES - 1, 1'b0, 1'b1, p);
      end
      LKEY_INVALIDATE: begin
        invalidate_key(0, local_region[p]);
        post_wqe(p, on_srq[p] ? WOP_WRITE : WOP_SEND, h.random.range(1, LONGEST),
                 wqes[p].size(), 0, 1'b1);
      end
      RKEY_INVALIDATE: begin
        invalidate_key(1, remote_region[p]);
        post_wqe(p, h.random.percent(50) ? WOP_WRITE : WOP_READ, h.random.range(1, LONGEST),
                 wqes[p].size(), 0, 1'b1);
      end
      REMOTE_PAGE, LOCAL_PAGE: begin
        length = h.random.range(1500, LONGEST);
        offset = PAGE_4K - h.random.range(1, 1400);
        if (kind[p] == REMOTE_PAGE) begin
          op = h.random.percent(50) ? WOP_WRITE : WOP_READ;
        end else begin
          op = (h.random.below(3) == 0) ? WOP_SEND : h.random.percent(50) ? WOP_WRITE : WOP_READ;
        end
        fault_index[p] = wqes[p].size();
        post_wqe(p, op, length, FAULT_SLOT, offset, 1'b1);
      end
      OP_HIGH: begin
        fault_index[p] = wqes[p].size();
        post_wqe(p, 8'(h.random.range(16, 255)), h.random.range(1, 2000), wqes[p].size(), 0,
                 h.random.percent(50));
      end
      default: ;
    endcase
    for (int unsigned w = 0; w < LATE_WQES; w++) begin
      post_random(p, h.random.percent(80));
    end
    ring(p);
  endtask

  // ==========================================================================
  // Traffic
  // ==========================================================================
  task automatic wait_until(longint unsigned cycle);
    while (h.cycle < cycle) begin
      @(posedge h.clk);
    end
  endtask

  task automatic run_victim(int unsigned p);
    longint unsigned fault_at;
    bit              faulted;
    running++;
    fault_at = start_cycle + wave_cycle[wave_of[p]];
    faulted  = 1'b0;
    for (int unsigned b = 0; b < BATCHES; b++) begin
      wait_until(start_cycle + b * BATCH_GAP + h.random.range(0, 300));
      if (!faulted && h.cycle >= fault_at) begin
        apply_fault(p);
        faulted = 1'b1;
      end
      for (int unsigned w = 0; w < BATCH_WQES; w++) begin
        post_random(p, h.random.percent(85));
      end
      ring(p);
    end
    if (!faulted) begin
      wait_until(fault_at);
      apply_fault(p);
    end
    running--;
  endtask

  task automatic run_srq_pair();
    running++;
    for (int unsigned b = 0; b < BATCHES; b++) begin
      wait_until(start_cycle + b * BATCH_GAP + h.random.range(0, 300));
      for (int unsigned w = 0; w < SRQ_SENDS / BATCHES + 1; w++) begin
        post_wqe(SRQ_PAIR, WOP_SEND, h.random.range(1, LONGEST), wqes[SRQ_PAIR].size(), 0, 1'b1);
      end
      ring(SRQ_PAIR);
    end
    running--;
  endtask

  // Model-checked pairs, A to B and B to A
  task automatic run_healthy(int unsigned i);
    int side;
    running++;
    side = (i % 3 == 2) ? 1 : 0;
    for (int unsigned r = 0; r < HEALTHY_ROUNDS; r++) begin
      wait_until(start_cycle + r * (WAVE_LAST / HEALTHY_ROUNDS) + h.random.range(0, 400));
      for (int unsigned w = 0; w < HEALTHY_WQES; w++) begin
        if (side) begin
          h.post_random(1, HEALTHY_QP_B + i, HEALTHY_QP_A + i, 1'b1, LONGEST);
        end else begin
          h.post_random(0, HEALTHY_QP_A + i, HEALTHY_QP_B + i, 1'b1, LONGEST);
        end
      end
      h.ring_sq_on(side, side ? HEALTHY_QP_B + i : HEALTHY_QP_A + i);
    end
    running--;
  endtask

  // ==========================================================================
  // Completions, events and frames of the checked pairs
  // ==========================================================================
  task automatic take_own_cqes();
    dn_bytes_t   data;
    dn_cqe_t     cqe;
    bit [511:0]  reserved;
    int unsigned qpn;
    for (int side = 0; side < 2; side++) begin
      while (side ? h.b.take_cqe(OWN_CQ, data) : h.a.take_cqe(OWN_CQ, data)) begin
        cqe = unpack_cqe(data, reserved);
        qpn = int'(cqe.qpn);
        if (trace) begin
          $display("%s: cycle %0d %s CQE %s SRQN %0d", NAME, h.cycle, side ? "B" : "A",
                   describe_cqe(cqe), cqe.srqn);
        end
        if (reserved != '0) begin
          fail($sformatf("%s CQE %s has reserved bits set", side ? "B" : "A", describe_cqe(cqe)));
        end
        if (side == 0 && pair_of_a.exists(qpn) && cqe.flags[CQEF_SEND]) begin
          send_seen[pair_of_a[qpn]].push_back(cqe);
        end else if (side == 1 && pair_of_b.exists(qpn) && !cqe.flags[CQEF_SEND]) begin
          recv_seen[pair_of_b[qpn]].push_back(cqe);
        end else begin
          fail($sformatf("%s wrote CQE %s on CQ %0d, which no checked QP expects",
                         side ? "B" : "A", describe_cqe(cqe), OWN_CQ));
        end
      end
      if (side) begin
        h.b.return_cqes(OWN_CQ);
      end else begin
        h.a.return_cqes(OWN_CQ);
      end
    end
  endtask

  function automatic void take_events();
    bit [127:0]  entry;
    int unsigned qpn;
    for (int side = 0; side < 2; side++) begin
      while (side ? h.b.take_event(entry) : h.a.take_event(entry)) begin
        qpn = int'(entry[55:32]);
        if (trace) begin
          $display("%s: cycle %0d %s event type %0d syndrome %0d QP %0d", NAME, h.cycle,
                   side ? "B" : "A", entry[7:0], entry[15:8], qpn);
        end
        if (entry[7:0] == EVENT_QP_ERROR && side == 0 && pair_of_a.exists(qpn)) begin
          syndromes[0][pair_of_a[qpn]].push_back(entry[15:8]);
        end else if (entry[7:0] == EVENT_QP_ERROR && side == 1 && pair_of_b.exists(qpn)) begin
          syndromes[1][pair_of_b[qpn]].push_back(entry[15:8]);
        end else begin
          events_unknown++;
          fail($sformatf("%s wrote event type %0d syndrome %0d for QP or CQ %0d, which never failed",
                         side ? "B" : "A", entry[7:0], entry[15:8], qpn));
        end
      end
    end
  endfunction

  // Request PSNs that A sent on each checked pair, and B's NAKs
  function automatic void take_frames();
    dn_bytes_t     data;
    dn_route_t     route;
    dn_roce_packet packet;
    string         why;
    while (h.board.aside_frames[0].size() > 0) begin
      data = h.board.aside_frames[0].pop_front();
      if (route_of(data, route, why) && pair_of_b.exists(int'(route.dqpn)) &&
          !is_response(route.opcode)) begin
        request_psns[pair_of_b[int'(route.dqpn)]].push_back(route.psn);
      end
    end
    while (h.board.aside_frames[1].size() > 0) begin
      data   = h.board.aside_frames[1].pop_front();
      packet = new();
      if (route_of(data, route, why) && pair_of_a.exists(int'(route.dqpn)) &&
          route.opcode == OP_ACKNOWLEDGE && packet.unpack(data, why) &&
          packet.aeth_syndrome[7:5] == 3'b011) begin
        naks[pair_of_a[int'(route.dqpn)]].push_back(packet.aeth_syndrome);
      end
    end
  endfunction

  task automatic poll();
    while (polling) begin
      repeat (POLL_CYCLES) @(posedge h.clk);
      h.drain_cqs();
      take_own_cqes();
      take_events();
      take_frames();
    end
  endtask

  function automatic bit ports_busy();
    return h.a.axi_awvalid === 1'b1 || h.a.axi_wvalid === 1'b1 || h.a.axi_arvalid === 1'b1 ||
           h.a.axi_rvalid === 1'b1 || h.a.axi_bvalid === 1'b1 || h.a_tx_tvalid === 1'b1 ||
           h.a_rx_tvalid === 1'b1 ||
           h.b.axi_awvalid === 1'b1 || h.b.axi_wvalid === 1'b1 || h.b.axi_arvalid === 1'b1 ||
           h.b.axi_rvalid === 1'b1 || h.b.axi_bvalid === 1'b1 || h.b_tx_tvalid === 1'b1 ||
           h.b_rx_tvalid === 1'b1;
  endfunction

  // Until the model-checked pairs are idle and both engines' ports have been
  // quiet for a while
  task automatic settle(string step);
    longint unsigned start;
    int unsigned     idle;
    start = h.cycle;
    idle  = 0;
    while (idle < QUIET_CYCLES || !h.board.idle()) begin
      @(posedge h.clk);
      idle = ports_busy() ? 0 : idle + 1;
      if (h.cycle - start > SETTLE_LIMIT) begin
        fail($sformatf("not quiet %0d cycles after %s: %s, ports %s", SETTLE_LIMIT, step,
                       h.board.busy_reason(), ports_busy() ? "busy" : "idle"));
        break;
      end
    end
    repeat (2 * POLL_CYCLES) @(posedge h.clk);
    $display("%s: quiet %0d cycles after %s, at cycle %0d", NAME, h.cycle - start, step,
             h.cycle);
  endtask

  // ==========================================================================
  // Rules of a failing pair
  // ==========================================================================
  // First error status of A's send queue, of B's receive queue and QP error
  // syndromes. The cleanup QP_MODIFY adds status 4 wherever the fault need
  // not have moved the QP, and a QP whose host answered one of its accesses
  // with an error must carry syndrome 6 (specification, sections 5.7, 8.5,
  // 9.1 and 9.2).
  function automatic void rules_of(int unsigned p, output bit [7:0] send[$],
                                   output bit [7:0] recv[$], output bit [7:0] syndrome_a[$],
                                   output bit [7:0] syndrome_b[$], output bit opcode_free);
    send        = '{8'd4};
    recv        = '{8'd4};
    syndrome_a  = '{8'd4};
    syndrome_b  = '{8'd4};
    opcode_free = 1'b0;
    case (kind[p])
      NO_FAULT: begin
        send = {};
        recv = {};
      end
      B_PLACE: begin
        // A may also have retired the PSN of the failed write before its NAK
        send       = '{8'd9, 8'd4};
        syndrome_a = '{8'd9, 8'd4};
        recv       = '{8'd6, 8'd4};
        if (hit[1][p]) syndrome_b = '{8'd6};
      end
      B_READ: begin
        if (hit[1][p]) begin
          send       = '{8'd9};
          syndrome_a = '{8'd9};
          syndrome_b = '{8'd6};
        end
      end
      A_PAYLOAD: begin
        if (hit[0][p]) begin
          send       = '{8'd6};
          syndrome_a = '{8'd6};
        end
      end
      A_PLACE: begin
        if (hit[0][p]) begin
          send       = '{8'd6};
          syndrome_a = '{8'd6};
        end
      end
      A_FETCH: begin
        opcode_free = 1'b1;
        if (hit[0][p]) syndrome_a = '{8'd6};
      end
      CONTEXT_A: begin
        if (hit[0][p]) syndrome_a = '{8'd6};
      end
      CONTEXT_B: begin
        if (hit[1][p]) syndrome_b = '{8'd6};
      end
      LKEY_INVALIDATE, LOCAL_PAGE: begin
        send       = '{8'd3};
        syndrome_a = '{8'd3};
      end
      RKEY_INVALIDATE, REMOTE_PAGE: begin
        send       = '{8'd8};
        syndrome_a = '{8'd8};
        recv       = '{8'd8, 8'd4};
        syndrome_b = '{8'd8};
      end
      OP_HIGH: begin
        send       = '{8'd2};
        syndrome_a = '{8'd2};
      end
      default: ;
    endcase
  endfunction

  function automatic bit listed(bit [7:0] value, bit [7:0] allowed[$]);
    foreach (allowed[i]) begin
      if (allowed[i] == value) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic string list_text(bit [7:0] allowed[$]);
    string text;
    text = "";
    foreach (allowed[i]) begin
      text = {text, (i == 0) ? "" : " or ", $sformatf("%0d", allowed[i])};
    end
    return text;
  endfunction

  function automatic bit same_bytes(dn_bytes_t seen, dn_bytes_t wanted);
    if (seen.size() != wanted.size()) return 1'b0;
    foreach (seen[i]) begin
      if (seen[i] != wanted[i]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit [7:0] receive_opcode(bit [7:0] op);
    return (op == WOP_SEND) ? CQE_OP_RECV : (op == WOP_SEND_IMM) ? CQE_OP_RECV_IMM
                                                                 : CQE_OP_WRITE_IMM;
  endfunction

  // Send CQEs of A in post order, each WQE once: successes, skipping only
  // unsignaled WQEs, then a flush of every later WQE but the one that failed,
  // whose error CQE keeps its place in post order.
  function automatic int check_send_queue(int unsigned p, bit [7:0] allowed[$],
                                          bit opcode_free, output int last_success);
    dn_cqe_t     cqe;
    int unsigned next;
    int unsigned index;
    int unsigned failed;
    bit          errored;
    bit          reported;
    string       where;
    next         = 0;
    failed       = 0;
    reported     = 1'b0;
    errored      = 1'b0;
    last_success = -1;
    where        = pair_name(p);
    for (int i = 0; i < send_seen[p].size(); i++) begin
      cqe   = send_seen[p][i];
      index = int'(cqe.wqe_index);
      if (index >= wqes[p].size() || index < next) begin
        fail($sformatf("%s: A completed SQ index %0d after index %0d, out of post order or twice (%s)",
                       where, index, next - 1, describe_cqe(cqe)));
        return -1;
      end
      if (errored && index != next) begin
        fail($sformatf("%s: A flushed SQ index %0d after %0d, skipping a WQE", where, index,
                       next - 1));
        return -1;
      end
      for (int unsigned w = next; w < index; w++) begin
        if (wqes[p][w].flags[WQEF_SIGNALED]) begin
          fail($sformatf("%s: A wrote no CQE for signaled SQ index %0d before index %0d",
                         where, w, index));
          return -1;
        end
      end
      if (cqe.status == 0) begin
        if (errored) begin
          fail($sformatf("%s: A completed SQ index %0d with success after an error", where,
                         index));
          return -1;
        end
        if (!wqes[p][index].flags[WQEF_SIGNALED]) begin
          fail($sformatf("%s: A wrote a CQE of unsignaled SQ index %0d that succeeded", where,
                         index));
        end
        if (cqe.opcode != wqes[p][index].op ||
            (cqe.opcode == WOP_READ && cqe.byte_len != wqes[p][index].sge0.length)) begin
          fail($sformatf("%s: A's CQE %s does not match its WQE (OP %0d, %0d bytes)", where,
                         describe_cqe(cqe), wqes[p][index].op, wqes[p][index].sge0.length));
        end
        last_success = int'(index);
      end else if (cqe.status != CQE_FLUSHED && !reported) begin
        errored  = 1'b1;
        reported = 1'b1;
        failed   = index;
        if (!listed(cqe.status, allowed)) begin
          fail($sformatf("%s: A completed SQ index %0d with status %0d, expected %s", where,
                         index, cqe.status, list_text(allowed)));
        end
        if (cqe.opcode != wqes[p][index].op && !(opcode_free && cqe.opcode == 0)) begin
          fail($sformatf("%s: A's error CQE %s carries OPCODE %0d, the WQE has OP %0d", where,
                         describe_cqe(cqe), cqe.opcode, wqes[p][index].op));
        end
      end else begin
        errored = 1'b1;
        if (cqe.status != CQE_FLUSHED) begin
          fail($sformatf("%s: A completed SQ index %0d with status %0d after the error CQE of SQ index %0d, expected the flush status 4",
                         where, index, cqe.status, failed));
        end
        if (cqe.opcode != wqes[p][index].op && !(opcode_free && cqe.opcode == 0)) begin
          fail($sformatf("%s: A's flush CQE %s carries OPCODE %0d, the WQE has OP %0d", where,
                         describe_cqe(cqe), cqe.opcode, wqes[p][index].op));
        end
      end
      if (cqe.flags != 8'h01 || cqe.qpn != 24'(qp_a[p])) begin
        fail($sformatf("%s: A's send CQE %s has flags %02x", where, describe_cqe(cqe),
                       cqe.flags));
      end
      next = index + 1;
    end
    if (errored && !reported && !listed(CQE_FLUSHED, allowed)) begin
      fail($sformatf("%s: A flushed its send queue without the error CQE, expected status %s",
                     where, list_text(allowed)));
    end
    if (next != wqes[p].size()) begin
      fail($sformatf("%s: A completed SQ indices up to %0d of %0d posted, the rest never flushed",
                     where, next, wqes[p].size()));
    end
    return next;
  endfunction

  // Bytes a message left at B, against what A sent
  function automatic void check_received(int unsigned p, int unsigned w, dn_model_region region,
                                         longint unsigned offset, string what);
    dn_bytes_t seen;
    void'(bytes_read(1, region, offset, message[p][w].size(), seen));
    if (!same_bytes(seen, message[p][w])) begin
      fail($sformatf("%s: %s of SQ index %0d (%0d bytes) differ from what A sent",
                     pair_name(p), what, w, message[p][w].size()));
    end
  endfunction

  // Receive CQEs of a QP on its own RQ: every receive WQE once in post order,
  // successes, then at most one error and the flushes.
  function automatic void check_receive_queue(int unsigned p, bit [7:0] allowed[$]);
    dn_cqe_t     cqe;
    int unsigned w;
    bit          errored;
    string       where;
    errored = 1'b0;
    where   = pair_name(p);
    for (int i = 0; i < recv_seen[p].size(); i++) begin
      cqe = recv_seen[p][i];
      if (int'(cqe.wqe_index) != i || i >= recv_posted[p]) begin
        fail($sformatf("%s: B's receive CQE %0d names RQ index %0d, expected %0d of %0d posted",
                       where, i, cqe.wqe_index, i, recv_posted[p]));
        return;
      end
      if (cqe.status == 0) begin
        if (errored) begin
          fail($sformatf("%s: B completed RQ index %0d with success after an error", where, i));
          return;
        end
        w = consumers[p][i];
        if (cqe.opcode != receive_opcode(wqes[p][w].op) ||
            cqe.byte_len != wqes[p][w].sge0.length ||
            cqe.flags != ((wqes[p][w].op == WOP_SEND) ? 8'h00 : 8'h02) ||
            (wqes[p][w].op != WOP_SEND && cqe.imm != wqes[p][w].imm)) begin
          fail($sformatf("%s: B's receive CQE %s does not match SQ index %0d (OP %0d, %0d bytes)",
                         where, describe_cqe(cqe), w, wqes[p][w].op, wqes[p][w].sge0.length));
        end else if (wqes[p][w].op == WOP_WRITE_IMM) begin
          check_received(p, w, remote_region[p], longint'(slots[p][w]) * SLOT,
                         "WRITE with immediate bytes");
        end else begin
          check_received(p, w, recv_region[p], longint'(i) * SLOT, "SEND bytes");
        end
      end else if (!errored) begin
        errored = 1'b1;
        if (!listed(cqe.status, allowed)) begin
          fail($sformatf("%s: B completed RQ index %0d with status %0d, expected %s", where, i,
                         cqe.status, list_text(allowed)));
        end
      end else if (cqe.status != CQE_FLUSHED) begin
        fail($sformatf("%s: B completed RQ index %0d with status %0d after the error, expected 4",
                       where, i, cqe.status));
      end
    end
    if (recv_seen[p].size() != recv_posted[p]) begin
      fail($sformatf("%s: B completed %0d of its %0d receive WQEs", where, recv_seen[p].size(),
                     recv_posted[p]));
    end
  endfunction

  // Receive CQEs of a QP on the SRQ: its messages in order, each SRQ WQE
  // once, and after a cut nothing more.
  function automatic void check_srq_receives(int unsigned p, bit [7:0] allowed[$]);
    dn_cqe_t     cqe;
    int unsigned w;
    int unsigned taken;
    int          previous;
    bit          errored;
    string       where;
    errored  = 1'b0;
    taken    = 0;
    previous = -1;
    where    = pair_name(p);
    for (int i = 0; i < recv_seen[p].size(); i++) begin
      cqe = recv_seen[p][i];
      if (!cqe.flags[CQEF_SRQ] || int'(cqe.wqe_index) >= SRQ_WQES) begin
        fail($sformatf("%s: B's CQE %s is not one of SRQ %0d's %0d WQEs", where,
                       describe_cqe(cqe), SRQN, SRQ_WQES));
        continue;
      end
      if (cqe.srqn != 8'(SRQN)) begin
        fail($sformatf("%s: B's CQE %s of an SRQ WQE carries SRQN %0d, expected %0d", where,
                       describe_cqe(cqe), cqe.srqn, SRQN));
      end
      if (srq_owner.exists(int'(cqe.wqe_index))) begin
        fail($sformatf("SRQ WQE %0d completed twice, on B QPs %0d and %0d", cqe.wqe_index,
                       srq_owner[int'(cqe.wqe_index)], qp_b[p]));
        continue;
      end
      srq_owner[int'(cqe.wqe_index)] = qp_b[p];
      if (int'(cqe.wqe_index) <= previous) begin
        fail($sformatf("%s: B completed SRQ index %0d after %0d, against queue order", where,
                       cqe.wqe_index, previous));
      end
      previous = int'(cqe.wqe_index);
      if (errored) begin
        if (cqe.status != CQE_FLUSHED) begin
          fail($sformatf("%s: B completed SRQ index %0d with status %0d after the error CQE, expected 4",
                         where, cqe.wqe_index, cqe.status));
        end
      end else if (cqe.status != 0) begin
        errored = 1'b1;
        if (p == SRQ_PAIR || !listed(cqe.status, allowed)) begin
          fail($sformatf("%s: B completed SRQ index %0d with status %0d, expected %s", where,
                         cqe.wqe_index, cqe.status, (p == SRQ_PAIR) ? "0" : list_text(allowed)));
        end
      end else if (taken >= consumers[p].size()) begin
        fail($sformatf("%s: B completed more SEND messages than A posted", where));
      end else begin
        w = consumers[p][taken];
        if (cqe.opcode != receive_opcode(wqes[p][w].op) ||
            cqe.byte_len != wqes[p][w].sge0.length) begin
          fail($sformatf("%s: B's receive CQE %s does not match SQ index %0d (OP %0d, %0d bytes)",
                         where, describe_cqe(cqe), w, wqes[p][w].op, wqes[p][w].sge0.length));
        end else begin
          check_received(p, w, srq_region, longint'(cqe.wqe_index) * SLOT, "SEND bytes");
        end
      end
      if (cqe.status == 0) begin
        taken++;
      end
    end
  endfunction

  // READ data, atomic originals and WRITE bytes of the WQEs known to have
  // completed, which are all WQEs up to the last success in post order
  function automatic void check_sent_data(int unsigned p, int last_success);
    dn_bytes_t       seen;
    longint unsigned offset;
    for (int w = 0; w <= last_success; w++) begin
      offset = longint'(slots[p][w]) * SLOT;
      case (wqes[p][w].op)
        WOP_READ: begin
          void'(bytes_read(0, local_region[p], offset, message[p][w].size(), seen));
          if (!same_bytes(seen, message[p][w])) begin
            fail($sformatf("%s: READ of SQ index %0d placed bytes that differ from B's",
                           pair_name(p), w));
          end
        end
        WOP_CMP_SWAP, WOP_FETCH_ADD: begin
          void'(bytes_read(0, local_region[p], offset, 8, seen));
          if (!same_bytes(seen, message[p][w])) begin
            fail($sformatf("%s: atomic of SQ index %0d returned another original value",
                           pair_name(p), w));
          end
        end
        WOP_WRITE: begin
          if (kind[p] != B_PLACE) begin
            check_received(p, w, remote_region[p], offset, "WRITE bytes");
          end
        end
        default: ;
      endcase
    end
  endfunction

  // Frames of a WQE that fails its lkey check before its first packet
  function automatic void check_nothing_sent(int unsigned p);
    bit [23:0]   psn;
    int unsigned mtu;
    int unsigned sent;
    if (fault_index[p] < 0 || kind[p] != LOCAL_PAGE) begin
      return;
    end
    mtu = pmtu_bytes(mtu_code[p]);
    psn = first_psn[p];
    for (int w = 0; w < fault_index[p]; w++) begin
      psn += is_atomic(wqes[p][w].op) ? 24'd1 : 24'(packet_count(wqes[p][w].sge0.length, mtu));
    end
    sent = 0;
    for (int i = 0; i < request_psns[p].size(); i++) begin
      if (psn_diff(request_psns[p][i], psn) >= 0) begin
        sent++;
      end
    end
    if (sent != 0) begin
      fail($sformatf("%s: SQ index %0d, whose SGE reaches a page with a clear valid bit, fails its lkey check over the whole SGE and sends nothing, but A sent %0d frames from PSN %06x",
                     pair_name(p), fault_index[p], sent, psn));
    end
  endfunction

  function automatic void check_pair(int unsigned p);
    bit [7:0] send[$];
    bit [7:0] recv[$];
    bit [7:0] syndrome[2][$];
    bit       opcode_free;
    int       last_success;
    string    text;

    rules_of(p, send, recv, syndrome[0], syndrome[1], opcode_free);
    void'(check_send_queue(p, send, opcode_free, last_success));
    if (on_srq[p]) begin
      check_srq_receives(p, recv);
    end else begin
      check_receive_queue(p, recv);
    end
    check_sent_data(p, last_success);
    check_nothing_sent(p);

    for (int side = 0; side < 2; side++) begin
      if (p == SRQ_PAIR) begin
        if (syndromes[side][p].size() != 0) begin
          fail($sformatf("%s wrote a QP error event for the healthy SRQ QP", side ? "B" : "A"));
        end
        continue;
      end
      if (syndromes[side][p].size() != 1) begin
        fail($sformatf("%s: %s wrote %0d QP error events for its QP, expected one",
                       pair_name(p), side ? "B" : "A", syndromes[side][p].size()));
      end else if (!listed(syndromes[side][p][0], syndrome[side])) begin
        fail($sformatf("%s: %s's QP error event carries syndrome %0d, expected %s",
                       pair_name(p), side ? "B" : "A", syndromes[side][p][0],
                       list_text(syndrome[side])));
      end
    end

    text = "";
    for (int i = 0; i < send_seen[p].size(); i++) begin
      if (!(send_seen[p][i].status inside {8'd0, CQE_FLUSHED}) && text == "") begin
        text = $sformatf(", error CQE index %0d status %0d", send_seen[p][i].wqe_index,
                         send_seen[p][i].status);
      end
    end
    $display("%s: %s, fault at cycle %0d, host errors A %0d B %0d, %0d WQEs (%0d succeeded)%s, events A%s B%s, before cleanup A %0d B %0d, %0d receive CQEs, NAKs %0d",
             NAME, pair_name(p), fault_cycle[p], hit[0][p], hit[1][p], wqes[p].size(),
             last_success + 1, text,
             (syndromes[0][p].size() != 0) ? $sformatf(" %0d", syndromes[0][p][0]) : " none",
             (syndromes[1][p].size() != 0) ? $sformatf(" %0d", syndromes[1][p][0]) : " none",
             early_event[0][p], early_event[1][p], recv_seen[p].size(), naks[p].size());
  endfunction

  // ==========================================================================
  // Test
  // ==========================================================================
  initial begin
    dn_qp_config     cfg_a;
    dn_qp_config     cfg_b;
    dn_recv_wqe_t    rwqe;
    int unsigned     kinds[$];
    int unsigned     pick;
    int unsigned     swap;
    int unsigned     left;
    int unsigned     sent_before;
    int unsigned     srq_needed;
    longint unsigned differ;
    longint unsigned start;

    h.test_name      = NAME;
    trace            = $test$plusargs("soak_trace");
    h.watchdog_limit = 2_000_000;
    h.seed_from_simulator();
    h.a.mem.set_latency(100, 150, 60);
    h.b.mem.set_latency(100, 150, 60);

    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(HEALTHY_CQ, CQ_LOG);
    h.b.create_cq(HEALTHY_CQ, CQ_LOG);
    h.a.create_cq(OWN_CQ, CQ_LOG);
    h.b.create_cq(OWN_CQ, CQ_LOG);
    h.own_cqs[0][OWN_CQ] = 1'b1;
    h.own_cqs[1][OWN_CQ] = 1'b1;

    // shared receive queue of B
    h.b.create_srq(SRQN, SRQ_LOG);
    srq_region = h.b.create_region(longint'(SRQ_WQES) * SLOT, 0, 1'b0, 1'b1, 8'h8f, 16'd1, 1'b0);
    for (int unsigned n = 0; n < SRQ_WQES; n++) begin
      rwqe      = '{default: 0};
      rwqe.sge0 = h.sge_of(srq_region, longint'(n) * SLOT, SLOT);
      h.b.post_srq(SRQN, rwqe);
    end
    h.b.ring_srq(SRQN);

    // model-checked pairs
    for (int unsigned i = 0; i < HEALTHY; i++) begin
      cfg_a = h.pair_config(i % 2 ? PMTU_2048 : PMTU_4096, i % 2, 24'(i * 7001 + 3),
                            24'(i * 503 + 9), HEALTHY_CQ);
      cfg_b = h.pair_config(i % 2 ? PMTU_2048 : PMTU_4096, i % 2, 24'(i * 503 + 9),
                            24'(i * 7001 + 3), HEALTHY_CQ);
      h.connect(HEALTHY_QP_A + i, HEALTHY_QP_B + i, cfg_a, cfg_b);
      healthy_a[HEALTHY_QP_A + i] = 1'b1;
      healthy_b[HEALTHY_QP_B + i] = 1'b1;
    end

    // fault of each failing pair, in a random order within its group
    if (KEYS) begin
      for (int unsigned v = 0; v < VICTIMS - SRQ_VICTIMS; v++) begin
        kinds.push_back(SGE_PAGE ? PAGE_KINDS[v] : KEY_KINDS[v]);
      end
    end else begin
      for (int unsigned v = 0; v < VICTIMS - SRQ_VICTIMS; v++) begin
        kinds.push_back(MEMORY_KINDS[v]);
      end
    end
    for (int i = kinds.size() - 1; i > 0; i--) begin
      pick        = h.random.range(0, i);
      swap        = kinds[i];
      kinds[i]    = kinds[pick];
      kinds[pick] = swap;
    end
    for (int unsigned v = 0; v < SRQ_VICTIMS; v++) begin
      kinds.push_back(KEYS ? KEY_SRQ_KINDS[v] : MEMORY_SRQ_KINDS[v]);
    end
    kinds.push_back(NO_FAULT);

    // Pairs checked by the test, their frames kept from the models. A's
    // QPs share one context set and B's another.
    for (int unsigned p = 0; p < PAIRS; p++) begin
      qp_a[p]        = (p == SRQ_PAIR) ? SRQ_QP_A : VICTIM_SET_A + 256 * p;
      qp_b[p]        = (p == SRQ_PAIR) ? SRQ_QP_B : VICTIM_SET_B + 256 * p;
      kind[p]        = kinds[p];
      on_srq[p]      = (p >= VICTIMS - SRQ_VICTIMS);
      wave_of[p]     = h.random.below(WAVES);
      fault_index[p] = -1;
      mtu_code[p]    = (p % 3 == 0) ? PMTU_1024 : (p % 3 == 1) ? PMTU_2048 : PMTU_4096;
      first_psn[p]   = 24'(p * 40_009 + 11);
      cfg_a = h.pair_config(mtu_code[p], p % 2, first_psn[p], 24'(p * 777 + 1), OWN_CQ);
      cfg_b = h.pair_config(mtu_code[p], p % 2, 24'(p * 777 + 1), first_psn[p], OWN_CQ);
      if (on_srq[p]) begin
        cfg_b.flags = cfg_b.flags | (8'h1 << QPF_SRQ);
        cfg_b.srqn  = 8'(SRQN);
      end
      h.connect(qp_a[p], qp_b[p], cfg_a, cfg_b);
      h.board.set_aside(0, qp_a[p]);
      h.board.set_aside(1, qp_b[p]);
      h.a.model.qps[qp_a[p]].abandoned = 1'b1;
      h.b.model.qps[qp_b[p]].abandoned = 1'b1;
      pair_of_a[qp_a[p]] = p;
      pair_of_b[qp_b[p]] = p;
      local_region[p]  = h.a.create_region(longint'(SLOTS + 1) * SLOT, 0, 1'b0, 1'b1, 8'h8f,
                                           16'd1, 1'b0);
      remote_region[p] = h.b.create_region(longint'(SLOTS + 1) * SLOT, 0, 1'b0, 1'b1, 8'h8f,
                                           16'd1, 1'b0);
      if (!on_srq[p]) begin
        recv_region[p] = h.b.create_region(longint'(SLOTS + 1) * SLOT, 0, 1'b0, 1'b1, 8'h8f,
                                           16'd1, 1'b0);
      end
      if (kind[p] == REMOTE_PAGE) begin
        invalidate_page(1, remote_region[p], 2 * FAULT_SLOT + 1);
      end
      if (kind[p] == LOCAL_PAGE) begin
        invalidate_page(0, local_region[p], 2 * FAULT_SLOT + 1);
      end
    end
    // The SRQ pair gets its SENDs now and in the refill, one slot each.
    local_region[SRQ_PAIR] = h.a.create_region(longint'(SRQ_WQES + SLOTS) * SLOT, 0, 1'b0,
                                               1'b1, 8'h8f, 16'd1, 1'b0);

    // waves of faults within the traffic
    for (int unsigned w = 0; w < WAVES; w++) begin
      wave_cycle[w] = h.random.range(WAVE_FIRST, WAVE_LAST);
    end
    for (int unsigned p = 0; p < VICTIMS; p++) begin
      $display("%s: %s, wave %0d at %0d cycles", NAME, pair_name(p), wave_of[p],
               wave_cycle[wave_of[p]]);
    end

    // traffic
    start_cycle = h.cycle;
    polling     = 1'b1;
    fork
      poll();
    join_none
    for (int unsigned p = 0; p < VICTIMS; p++) begin
      fork
        automatic int unsigned pair = p;
        run_victim(pair);
      join_none
    end
    fork
      run_srq_pair();
    join_none
    for (int unsigned i = 0; i < HEALTHY; i++) begin
      fork
        automatic int unsigned index = i;
        run_healthy(index);
      join_none
    end
    @(posedge h.clk);
    while (running != 0) begin
      @(posedge h.clk);
    end
    $display("%s: traffic and faults posted by cycle %0d", NAME, h.cycle);
    settle("the faults");
    take_events();
    for (int unsigned p = 0; p < VICTIMS; p++) begin
      early_event[0][p] = syndromes[0][p].size() != 0;
      early_event[1][p] = syndromes[1][p].size() != 0;
    end

    // Cleanup as software does it: one more WQE posted on each failing pair,
    // and every QP without its error event moved to ERROR.
    clear_ranges();
    for (int unsigned p = 0; p < VICTIMS; p++) begin
      post_wqe(p, WOP_SEND, 64, wqes[p].size(), 0, 1'b1);
      ring(p);
    end
    fork
      begin
        for (int unsigned p = 0; p < VICTIMS; p++) begin
          if (!early_event[0][p]) modify_error(0, qp_a[p]);
        end
      end
      begin
        for (int unsigned p = 0; p < VICTIMS; p++) begin
          if (!early_event[1][p]) modify_error(1, qp_b[p]);
        end
      end
    join
    settle("the cleanup");

    // SRQ WQEs no cut QP took stay for the healthy SRQ QP
    take_own_cqes();
    srq_needed = SRQ_WQES;
    for (int unsigned p = 0; p < PAIRS; p++) begin
      if (on_srq[p]) begin
        srq_needed -= recv_seen[p].size();
      end
    end
    sent_before = wqes[SRQ_PAIR].size();
    $display("%s: %0d of %0d SRQ WQEs left for the healthy SRQ QP", NAME, srq_needed, SRQ_WQES);
    for (int unsigned n = 0; n < srq_needed; n++) begin
      post_wqe(SRQ_PAIR, WOP_SEND, h.random.range(1, REFILL_LONGEST), wqes[SRQ_PAIR].size(), 0,
               1'b1);
    end
    ring(SRQ_PAIR);
    start = h.cycle;
    while ((recv_seen[SRQ_PAIR].size() < consumers[SRQ_PAIR].size() ||
            send_seen[SRQ_PAIR].size() < wqes[SRQ_PAIR].size()) &&
           h.cycle - start < REFILL_LIMIT) begin
      @(posedge h.clk);
    end
    settle("the SRQ refill");
    polling = 1'b0;
    repeat (2 * POLL_CYCLES) @(posedge h.clk);
    h.drain_cqs();
    take_own_cqes();
    take_events();
    take_frames();
    $display("%s: the healthy SRQ QP's %0d SENDs after the cleanup: %0d send and %0d receive CQEs of %0d",
             NAME, wqes[SRQ_PAIR].size() - sent_before, send_seen[SRQ_PAIR].size(),
             recv_seen[SRQ_PAIR].size(), wqes[SRQ_PAIR].size());

    // checks
    for (int unsigned p = 0; p < PAIRS; p++) begin
      check_pair(p);
    end
    left = 0;
    for (int unsigned n = 0; n < SRQ_WQES; n++) begin
      if (!srq_owner.exists(n)) begin
        left++;
      end
    end
    if (left != 0) begin
      fail($sformatf("%0d of SRQ %0d's %0d WQEs have no CQE at the end", left, SRQN, SRQ_WQES));
    end
    if (!h.board.idle()) begin
      fail($sformatf("work of the model-checked pairs left at the end: %s",
                     h.board.busy_reason()));
    end
    h.check_refusals(1'b0);
    differ = h.a.compare_memory() + h.b.compare_memory() + h.a.check_connections() +
             h.b.check_connections();
    if (differ != 0) begin
      fail($sformatf("%0d host memory bytes of the model-checked pairs differ from the model",
                     differ));
    end
    h.board.report();
    h.link.report();
    h.a.mem.report();
    h.b.mem.report();
    $display("%s: %0d problems found at the end, cycle %0d", NAME, problems, h.cycle);
    if (h.board.mismatches == 0 && h.a.model.errors == 0 && h.b.model.errors == 0 &&
        h.failures == 0) begin
      $display("PASS");
    end else begin
      $error("%s: %0d mismatches", NAME, h.board.mismatches);
    end
    $finish;
  end

endmodule
