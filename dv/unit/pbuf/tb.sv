// ----------------------------------------------------------------------------
// tb.sv
// Unit test of the payload buffer and admission
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module tb;
  import dn_tb_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam int CELLS = 512;
  localparam int CSLOTS = 1040;
  localparam int CLASS_RESERVE = 16;
  localparam int RESP_RESERVE = 64;
  localparam int RESP_LIMIT = 192;
  localparam int SHARED = CELLS - 8 * CLASS_RESERVE - RESP_RESERVE;
  localparam int SKID_DEPTH = 4;
  localparam int NUM_CLASS = 9;
  localparam int TEST_QPS = 24;
  localparam int ADMIT_CYCLES = 60000;
  localparam int ALIGNED_CYCLES = 200000;
  localparam int MIXED_CYCLES = 100000;

  // ==========================================================================
  // Design under test
  // ==========================================================================
  logic                      clk;
  logic                      rst;
  logic [     `DN_CFG_W-1:0] cfg;
  wire                       init_done;
  logic                      s_prow_valid;
  logic [    `DN_PROW_W-1:0] s_prow_data;
  logic                      s_pbrd_valid;
  wire                       s_pbrd_ready;
  logic [    `DN_PBRD_W-1:0] s_pbrd_data;
  wire                       m_pbrd_rsp_valid;
  wire  [    `DN_DATA_W-1:0] m_pbrd_rsp_data;
  logic                      s_pbfree_valid;
  logic [    `DN_CELL_W-1:0] s_pbfree_data;
  logic                      s_alloc_valid;
  wire                       s_alloc_ready;
  logic [   `DN_ALLOC_W-1:0] s_alloc_data;
  wire                       m_alloc_rsp_valid;
  wire  [`DN_ALLOCRSP_W-1:0] m_alloc_rsp_data;
  logic                      s_dfree_valid;
  wire                       s_dfree_ready;
  logic [    `DN_CELL_W-1:0] s_dfree_data;
  wire  [   `DN_NUM_CLASS:0] class_room;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  dn_pbuf #(
      .CELLS        (CELLS),
      .CSLOTS       (CSLOTS),
      .CLASS_RESERVE(CLASS_RESERVE),
      .RESP_RESERVE (RESP_RESERVE),
      .RESP_LIMIT   (RESP_LIMIT),
      .SKID_DEPTH   (SKID_DEPTH)
  ) dut (
      .clk              (clk),
      .rst              (rst),
      .cfg              (cfg),
      .init_done        (init_done),
      .s_prow_valid     (s_prow_valid),
      .s_prow_data      (s_prow_data),
      .s_pbrd_valid     (s_pbrd_valid),
      .s_pbrd_ready     (s_pbrd_ready),
      .s_pbrd_data      (s_pbrd_data),
      .m_pbrd_rsp_valid (m_pbrd_rsp_valid),
      .m_pbrd_rsp_data  (m_pbrd_rsp_data),
      .s_pbfree_valid   (s_pbfree_valid),
      .s_pbfree_data    (s_pbfree_data),
      .s_alloc_valid    (s_alloc_valid),
      .s_alloc_ready    (s_alloc_ready),
      .s_alloc_data     (s_alloc_data),
      .m_alloc_rsp_valid(m_alloc_rsp_valid),
      .m_alloc_rsp_data (m_alloc_rsp_data),
      .s_dfree_valid    (s_dfree_valid),
      .s_dfree_ready    (s_dfree_ready),
      .s_dfree_data     (s_dfree_data),
      .class_room       (class_room)
  );

  // ==========================================================================
  // Common state
  // ==========================================================================
  dn_rand      rng;
  longint      cycle;
  int          errors;
  int          phase;
  int unsigned cfg_cap;
  int unsigned cfg_pass;
  int unsigned cfg_limit[8];

  localparam int PHASE_IDLE = 0;
  localparam int PHASE_ADMIT = 1;
  localparam int PHASE_ROWS = 2;
  localparam int PHASE_DIRECT = 3;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  task automatic fail(input string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
  endtask

  function automatic logic [`DN_CFG_W-1:0] make_cfg();
    logic [`DN_CFG_W-1:0] value;
    value                      = '0;
    value[`DN_CFG_QP_CELL_CAP] = cfg_cap[9:0];
    value[`DN_CFG_PASS_LIMIT]  = cfg_pass[7:0];
    for (int c = 0; c < 8; c++) begin
      value[816+10*c+:10] = cfg_limit[c][9:0];
    end
    return value;
  endfunction

  // ==========================================================================
  // Admission reference model
  // ==========================================================================
  // The model applies a returned cell to the class and pool counts for
  // requests accepted two or more cycles after the return, and to the slot
  // counts three or more cycles after it (interface, payload buffer timing).
  typedef struct {
    int cslot;
    int cls;
    int cells;
    bit withdraw;
    longint accepted;
  } request_t;

  typedef struct {
    int cslot;
    int cls;
    longint cycle;
  } return_t;

  request_t requests      [        $];
  return_t  returns       [        $];
  int       qp_used       [   CSLOTS];
  int       class_used    [NUM_CLASS];
  bit       waiter_valid  [NUM_CLASS];
  int       waiter_cslot  [NUM_CLASS];
  int       waiter_pass   [NUM_CLASS];
  int       waiter_cells  [NUM_CLASS];
  int       owner_cslot   [    CELLS];
  int       owner_class   [    CELLS];
  bit       pool_valid;
  int       pool_cslot;
  int       pool_class;
  int       pool_holds;
  int       class_applied;
  int       qp_applied;
  bit       held          [    CELLS];
  int       held_list     [        $];
  int       grants;
  int       refusals;
  int       held_refusals;
  int       passes;
  int       stale_drops;

  function automatic int reserve_of(int cls);
    return (cls == 8) ? RESP_RESERVE : CLASS_RESERVE;
  endfunction

  function automatic int limit_of(int cls);
    return (cls == 8) ? RESP_LIMIT : int'(cfg_limit[cls]);
  endfunction

  function automatic int over_of(int cls, int used);
    return (used > reserve_of(cls)) ? used - reserve_of(cls) : 0;
  endfunction

  function automatic int shared_used();
    int total;
    total = 0;
    for (int c = 0; c < NUM_CLASS; c++) begin
      total += over_of(c, class_used[c]);
    end
    return total;
  endfunction

  task automatic model_reset();
    requests.delete();
    returns.delete();
    held_list.delete();
    for (int q = 0; q < CSLOTS; q++) qp_used[q] = 0;
    for (int c = 0; c < NUM_CLASS; c++) begin
      class_used[c]   = 0;
      waiter_valid[c] = 0;
      waiter_cslot[c] = 0;
      waiter_pass[c]  = 0;
      waiter_cells[c] = 0;
    end
    for (int n = 0; n < CELLS; n++) held[n] = 0;
    class_applied = 0;
    qp_applied    = 0;
    pool_valid    = 0;
  endtask

  // Returns seen by a request accepted at the given cycle
  task automatic model_apply_returns(input longint accepted);
    while (class_applied < returns.size() && returns[class_applied].cycle <= accepted - 2) begin
      class_used[returns[class_applied].cls]--;
      class_applied++;
    end
    while (qp_applied < returns.size() && returns[qp_applied].cycle <= accepted - 3) begin
      if (returns[qp_applied].cls != 8) begin
        qp_used[returns[qp_applied].cslot]--;
      end
      qp_applied++;
    end
    while (class_applied > 0 && qp_applied > 0) begin
      void'(returns.pop_front());
      class_applied--;
      qp_applied--;
    end
  endtask

  // Decision for the oldest accepted request, 1 to grant
  task automatic model_decide(input request_t request, output bit grant, output bit answers);
    bit fits;
    bit never;
    bit is_waiter;
    bit waiter_stale;
    bit waiter_live;
    bit hold;
    bit class_fits;
    bit slot_fits;
    bit pool_fits;
    bit pool_need;
    bit is_pool_waiter;
    bit pool_stale;
    bit pool_live;
    bit pool_hold;
    bit waiter_fits;
    int cls;
    int used_after;
    int waiter_after;
    cls = request.cls;
    model_apply_returns(request.accepted);
    used_after = class_used[cls] + request.cells;
    class_fits = (used_after <= limit_of(cls));
    pool_fits = (shared_used() - over_of(cls, class_used[cls]) + over_of(cls, used_after) <=
                 SHARED);
    slot_fits = (cls == 8 || qp_used[request.cslot] + request.cells <= int'(cfg_cap));
    pool_need = over_of(cls, used_after) > over_of(cls, class_used[cls]);
    fits = class_fits && pool_fits && slot_fits;
    never = (cls != 8 && request.cells > int'(cfg_cap)) || (request.cells > limit_of(cls)) ||
        (request.cells > reserve_of(cls) + SHARED);
    is_waiter = waiter_valid[cls] && waiter_cslot[cls] == request.cslot;
    waiter_stale = waiter_valid[cls] && !is_waiter && class_used[cls] == 0;
    waiter_live = waiter_valid[cls] && !waiter_stale;
    hold = waiter_live && !is_waiter && waiter_pass[cls] >= int'(cfg_pass);
    // a grant counts as a pass only while the waiter's request would not fit
    waiter_after = class_used[cls] + waiter_cells[cls];
    waiter_fits = (waiter_after <= limit_of(cls)) &&
        (shared_used() - over_of(cls, class_used[cls]) + over_of(cls, waiter_after) <= SHARED);
    never = never || request.cells > 18 || request.cells == 0;
    is_pool_waiter = pool_valid && pool_cslot == request.cslot && pool_class == cls;
    pool_stale = pool_valid && !is_pool_waiter && shared_used() == 0;
    pool_live = pool_valid && !pool_stale;
    pool_hold = pool_live && !is_pool_waiter && pool_need;
    grant = !request.withdraw && fits && !hold && !pool_hold && !never;
    answers = !request.withdraw;
    if (is_pool_waiter && (request.withdraw || grant)) begin
      pool_valid = 0;
    end else if (!request.withdraw && !grant && !never && !hold && !pool_live && slot_fits && class_fits && !pool_fits) begin
      pool_valid = 1;
      pool_cslot = request.cslot;
      pool_class = cls;
    end else if (pool_stale) begin
      pool_valid = 0;
      stale_drops++;
    end
    if (!request.withdraw && !grant && pool_hold && !hold) pool_holds++;
    if (request.withdraw || (is_waiter && grant)) begin
      if (is_waiter) waiter_valid[cls] = 0;
    end else if (grant && waiter_live) begin
      if (!waiter_fits) begin
        waiter_pass[cls]++;
        passes++;
      end
    end else if (!grant && !never && !waiter_live) begin
      waiter_valid[cls] = 1;
      waiter_cslot[cls] = request.cslot;
      waiter_pass[cls]  = 0;
      waiter_cells[cls] = request.cells;
    end else if (waiter_stale) begin
      waiter_valid[cls] = 0;
      stale_drops++;
    end
    if (grant) begin
      class_used[cls] += request.cells;
      if (cls != 8) qp_used[request.cslot] += request.cells;
    end
    if (!request.withdraw && !grant && hold) held_refusals++;
  endtask

  // ==========================================================================
  // Request driver
  // ==========================================================================
  request_t driver_request;
  request_t directed      [$];
  bit       driver_busy;
  int       outstanding;
  bit       last_grant;
  int       last_cslot;
  int       answered;

  always @(posedge clk) begin
    if (rst) begin
      s_alloc_valid <= 1'b0;
      driver_busy = 0;
    end else begin
      if (s_alloc_valid && s_alloc_ready) begin
        driver_request.accepted = cycle;
        requests.push_back(driver_request);
        s_alloc_valid <= 1'b0;
        driver_busy = 0;
      end
      if (!driver_busy && phase == PHASE_ADMIT && rng.percent(60) && outstanding < 3) begin
        driver_request.cslot    = rng.below(TEST_QPS);
        driver_request.cls      = rng.below(NUM_CLASS);
        driver_request.withdraw = rng.percent(4);
        case (rng.below(
            4
        ))
          0: driver_request.cells = 1;
          1: driver_request.cells = rng.range(1, 4);
          2: driver_request.cells = 16;
          default: driver_request.cells = rng.range(1, 18);
        endcase
        if (driver_request.withdraw) driver_request.cells = 0;
        s_alloc_valid                    <= 1'b1;
        s_alloc_data                     <= '0;
        s_alloc_data[`DN_ALLOC_CSLOT]    <= driver_request.cslot[10:0];
        s_alloc_data[`DN_ALLOC_CLASS]    <= driver_request.cls[3:0];
        s_alloc_data[`DN_ALLOC_CELLS]    <= driver_request.cells[4:0];
        s_alloc_data[`DN_ALLOC_WITHDRAW] <= driver_request.withdraw;
        driver_busy = 1;
      end else if (!driver_busy && phase == PHASE_DIRECT && directed.size() > 0 && outstanding == 0) begin
        driver_request = directed.pop_front();
        s_alloc_valid                    <= 1'b1;
        s_alloc_data                     <= '0;
        s_alloc_data[`DN_ALLOC_CSLOT]    <= driver_request.cslot[10:0];
        s_alloc_data[`DN_ALLOC_CLASS]    <= driver_request.cls[3:0];
        s_alloc_data[`DN_ALLOC_CELLS]    <= driver_request.cells[4:0];
        s_alloc_data[`DN_ALLOC_WITHDRAW] <= driver_request.withdraw;
        driver_busy = 1;
      end
    end
  end

  always_comb begin
    outstanding = 0;
    foreach (requests[n]) begin
      if (!requests[n].withdraw) outstanding++;
    end
  end

  // ==========================================================================
  // Response checker
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst && m_alloc_rsp_valid) begin
      request_t request;
      bit grant;
      bit answers;
      int count;
      answers = 0;
      while (requests.size() > 0 && !answers) begin
        request = requests.pop_front();
        model_decide(request, grant, answers);
      end
      if (!answers) begin
        fail("response with no request");
      end else begin
        if (m_alloc_rsp_data[`DN_ALLOCRSP_CSLOT] != request.cslot[10:0] ||
            m_alloc_rsp_data[`DN_ALLOCRSP_CLASS] != request.cls[3:0]) begin
          fail($sformatf(
               "response for slot %0d class %0d, expected slot %0d class %0d",
               m_alloc_rsp_data[`DN_ALLOCRSP_CSLOT],
               m_alloc_rsp_data[`DN_ALLOCRSP_CLASS],
               request.cslot,
               request.cls
               ));
        end
        if (m_alloc_rsp_data[`DN_ALLOCRSP_GRANT] != grant) begin
          fail($sformatf(
               "slot %0d class %0d cells %0d: grant %0b, model says %0b (slot %0d, class %0d, waiter %0b)",
               request.cslot,
               request.cls,
               request.cells,
               m_alloc_rsp_data[`DN_ALLOCRSP_GRANT],
               grant,
               qp_used[request.cslot],
               class_used[request.cls],
               waiter_valid[request.cls]
               ));
        end
        last_grant = m_alloc_rsp_data[`DN_ALLOCRSP_GRANT];
        last_cslot = request.cslot;
        answered++;
        if (m_alloc_rsp_data[`DN_ALLOCRSP_GRANT]) begin
          grants++;
          count = m_alloc_rsp_data[`DN_ALLOCRSP_COUNT];
          if (count != request.cells)
            fail($sformatf("granted %0d cells of %0d", count, request.cells));
          for (int n = 0; n < count; n++) begin
            int cell_number;
            cell_number = m_alloc_rsp_data[21+9*n+:9];
            if (cell_number >= CELLS || held[cell_number]) begin
              fail($sformatf("cell %0d granted twice", cell_number));
            end else begin
              held[cell_number]        = 1;
              owner_cslot[cell_number] = request.cslot;
              owner_class[cell_number] = request.cls;
              held_list.push_back(cell_number);
            end
          end
        end else begin
          refusals++;
        end
      end
    end
  end

  // ==========================================================================
  // Return driver
  // ==========================================================================
  int return_permille;
  bit return_all;

  function automatic int take_held();
    int index;
    int cell_number;
    index = rng.below(held_list.size());
    cell_number = held_list[index];
    held_list.delete(index);
    held[cell_number] = 0;
    return cell_number;
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      s_pbfree_valid <= 1'b0;
      s_dfree_valid  <= 1'b0;
    end else begin
      s_pbfree_valid <= 1'b0;
      if (s_dfree_valid && s_dfree_ready) begin
        returns.push_back('{cslot: owner_cslot[s_dfree_data], cls: owner_class[s_dfree_data],
                          cycle: cycle});
        s_dfree_valid <= 1'b0;
      end
      if (s_pbfree_valid) begin
        returns.push_back('{cslot: owner_cslot[s_pbfree_data], cls: owner_class[s_pbfree_data],
                          cycle: cycle});
      end
      if (held_list.size() > 0 &&
          ((phase == PHASE_ADMIT && rng.permille(return_permille)) || return_all)) begin
        s_pbfree_valid <= 1'b1;
        s_pbfree_data  <= 9'(take_held());
      end
      if (phase == PHASE_ADMIT && held_list.size() > 0 && rng.permille(
              return_permille / 2
          ) && !(s_dfree_valid && !s_dfree_ready)) begin
        s_dfree_valid <= 1'b1;
        s_dfree_data  <= 9'(take_held());
      end
    end
  end

  // ==========================================================================
  // Row traffic
  // ==========================================================================
  // Writer bursts of 1 to 4 consecutive rows and reader packets of
  // consecutive rows, either aligned (4-row bursts and 32-row packets from an
  // even row) or from any row with a set duty.
  logic [`DN_DATA_W-1:0] memory        [2*CELLS];
  bit                    row_written   [2*CELLS];
  logic [`DN_DATA_W-1:0] read_expect   [      $];
  bit                    read_known    [      $];
  bit                    rows_aligned;
  bit                    rows_chase;
  int                    chase_step;
  int                    write_percent;
  int                    read_percent;
  int                    write_row;
  int                    write_left;
  int                    read_row;
  int                    read_left;
  int                    writes_done;
  int                    reads_done;
  int                    reads_checked;
  int                    skid_high     [      2];
  bit                    rows_one_bank;
  int                    burst_step;
  int                    read_refusals;
  int                    forwarded     [      2];

  function automatic logic [`DN_DATA_W-1:0] random_row();
    logic [`DN_DATA_W-1:0] value;
    for (int w = 0; w < `DN_DATA_W / 64; w++) value[64*w+:64] = rng.next64();
    return value;
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      s_prow_valid <= 1'b0;
      s_pbrd_valid <= 1'b0;
    end else begin
      logic [`DN_DATA_W-1:0] data;
      s_prow_valid <= 1'b0;
      s_pbrd_valid <= 1'b0;
      if (s_prow_valid) begin
        memory[s_prow_data[9:0]]      = s_prow_data[`DN_PROW_DATA];
        row_written[s_prow_data[9:0]] = 1;
        writes_done++;
      end
      if (s_pbrd_valid && s_pbrd_ready) begin
        read_expect.push_back(memory[s_pbrd_data[9:0]]);
        read_known.push_back(row_written[s_pbrd_data[9:0]]);
        reads_done++;
      end
      if (phase == PHASE_ROWS && init_done && rows_chase) begin
        // A write meets a read of its own bank and waits in the skid, the
        // next cycle reads it back from there, and an idle cycle drains it.
        if (chase_step == 0) begin
          s_prow_valid               <= 1'b1;
          s_prow_data[`DN_PROW_ROW]  <= 10'(write_row);
          s_prow_data[`DN_PROW_DATA] <= random_row();
          s_pbrd_valid               <= 1'b1;
          s_pbrd_data                <= 10'((write_row + 2 * CELLS - 2) % (2 * CELLS));
        end else if (chase_step == 1) begin
          s_pbrd_valid <= 1'b1;
          s_pbrd_data  <= 10'(write_row);
          write_row = (write_row + 2) % (2 * CELLS);
        end
        chase_step = (chase_step + 1) % 3;
      end else if (phase == PHASE_ROWS && init_done && rows_one_bank) begin
        // Bursts of writes to one bank while the reader holds that bank, as
        // interleaved DMA beats can deliver them. A refused read is held.
        if (burst_step == 0) begin
          write_row = (write_row + 1) % (2 * CELLS);
          read_row  = (read_row + 1) % (2 * CELLS);
        end
        if (s_pbrd_valid && !s_pbrd_ready) begin
          s_pbrd_valid <= 1'b1;
          read_refusals++;
        end else if (burst_step < 24) begin
          s_pbrd_valid <= 1'b1;
          s_pbrd_data  <= 10'(read_row);
          read_row = (read_row + 2) % (2 * CELLS);
        end
        if (burst_step < 24) begin
          s_prow_valid               <= 1'b1;
          s_prow_data[`DN_PROW_ROW]  <= 10'(write_row);
          s_prow_data[`DN_PROW_DATA] <= random_row();
          write_row = (write_row + 2) % (2 * CELLS);
        end
        burst_step = (burst_step + 1) % 32;
      end else if (phase == PHASE_ROWS && init_done) begin
        if (rng.percent(write_percent)) begin
          if (write_left == 0) begin
            write_left = rows_aligned ? 4 : rng.range(1, 4);
            write_row  = rows_aligned ? 2 * rng.below(CELLS) : rng.below(2 * CELLS);
            if (rows_aligned) write_row = write_row & ~3;
          end
          data = random_row();
          s_prow_valid               <= 1'b1;
          s_prow_data[`DN_PROW_ROW]  <= 10'(write_row);
          s_prow_data[`DN_PROW_DATA] <= data;
          write_row  = (write_row + 1) % (2 * CELLS);
          write_left = write_left - 1;
        end
        if (rng.percent(read_percent)) begin
          if (read_left == 0) begin
            read_left = rows_aligned ? 32 : rng.range(1, 32);
            read_row  = rows_aligned ? 2 * rng.below(CELLS) : rng.below(2 * CELLS);
          end
          s_pbrd_valid <= 1'b1;
          s_pbrd_data  <= 10'(read_row);
          read_row  = (read_row + 1) % (2 * CELLS);
          read_left = read_left - 1;
        end
      end
    end
  end

  // A read answers exactly two cycles after it is taken.
  always @(posedge clk) begin
    if (!rst && m_pbrd_rsp_valid) begin
      if (read_expect.size() == 0) begin
        fail("row read answer with no read");
      end else begin
        logic [`DN_DATA_W-1:0] expect_data;
        bit known;
        expect_data = read_expect.pop_front();
        known = read_known.pop_front();
        if (known) begin
          reads_checked++;
          if (m_pbrd_rsp_data !== expect_data) fail("row read returned the wrong data");
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst) begin
      for (int bank = 0; bank < 2; bank++) begin
        if (int'(dut.skid_count_reg[bank]) > skid_high[bank])
          skid_high[bank] = dut.skid_count_reg[bank];
      end
      // reads answered from a waiting skid entry and from the write beside them
      if (dut.rd1_valid_reg && dut.rd1_forward_reg) forwarded[dut.rd1_write_reg]++;
    end
  end

  // ==========================================================================
  // Sequences
  // ==========================================================================
  task automatic do_reset(input int length);
    rst = 1'b1;
    repeat (length) @(posedge clk);
    model_reset();
    read_expect.delete();
    read_known.delete();
    rst = 1'b0;
  endtask

  task automatic wait_init();
    int waited;
    waited = 0;
    while (!init_done) begin
      @(posedge clk);
      waited++;
      if (waited > 4000) begin
        fail("init_done never rose");
        return;
      end
    end
  endtask

  // A request waits from the first cycle after reset and must not be taken
  // before init_done.
  task automatic first_cycle_access();
    bit taken_early;
    bit rsp_seen;
    do_reset(4);
    taken_early = 0;
    driver_request = '{cslot: 3, cls: 2, cells: 1, withdraw: 0, accepted: 0};
    force s_alloc_valid = 1'b1;
    force s_alloc_data = {1'b0, 11'd3, 4'd2, 5'd1};
    force s_pbrd_valid = 1'b1;
    force s_pbrd_data = 10'd0;
    forever begin
      @(posedge clk);
      #1;
      if (init_done) break;
      if (s_alloc_ready || s_pbrd_ready) taken_early = 1;
    end
    if (!s_alloc_ready) fail("request not taken in the first cycle after init_done");
    @(posedge clk);
    #1;
    release s_alloc_valid;
    release s_alloc_data;
    release s_pbrd_valid;
    release s_pbrd_data;
    s_alloc_valid = 1'b0;
    s_pbrd_valid = 1'b0;
    rsp_seen = 0;
    repeat (6) begin
      @(posedge clk);
      if (m_alloc_rsp_valid && m_alloc_rsp_data[`DN_ALLOCRSP_GRANT] &&
          m_alloc_rsp_data[`DN_ALLOCRSP_CSLOT] == 11'd3)
        rsp_seen = 1;
    end
    if (taken_early) fail("a port was ready before init_done");
    if (!rsp_seen) fail("first request after reset not granted");
    do_reset(3);
    wait_init();
  endtask

  task automatic admit_run(input int cycles, input int reset_at);
    phase = PHASE_ADMIT;
    for (int n = 0; n < cycles; n++) begin
      @(posedge clk);
      if (n == reset_at) begin
        phase = PHASE_IDLE;
        do_reset(rng.range(1, 6));
        wait_init();
        phase = PHASE_ADMIT;
      end
    end
    phase = PHASE_IDLE;
    repeat (40) @(posedge clk);
  endtask

  task automatic directed_request(input int cslot, input int cls, input int cells);
    directed.push_back('{cslot: cslot, cls: cls, cells: cells, withdraw: 0, accepted: 0});
  endtask

  task automatic directed_wait(input int count);
    int waited;
    waited = 0;
    while ((directed.size() > 0 || answered < count) && waited < 1000) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 1000) fail("directed requests not answered");
  endtask

  task automatic drain_cells();
    return_all = 1;
    while (held_list.size() > 0) @(posedge clk);
    return_all = 0;
    repeat (10) @(posedge clk);
  endtask

  // The waiter of class 3 (slot 6) never asks again after its class empties.
  // A later request that fits must still be granted.
  task automatic waiter_leak();
    int start;
    phase = PHASE_DIRECT;
    drain_cells();
    cfg_cap  = 144;
    cfg_pass = 1;
    for (int c = 0; c < 8; c++) cfg_limit[c] = 14;
    cfg = make_cfg();
    repeat (4) @(posedge clk);
    start = answered;
    directed_request(5, 3, 10);
    directed_request(6, 3, 10);
    directed_request(7, 3, 3);
    directed_request(8, 3, 1);
    directed_wait(start + 4);
    if (!waiter_valid[3] || waiter_cslot[3] != 6 || last_grant)
      fail("waiter setup for slot 6 not reached");
    drain_cells();
    directed_request(8, 3, 4);
    directed_wait(start + 5);
    if (!(last_grant && last_cslot == 8))
      fail("class held behind a waiter that never asks again");
    directed_request(9, 3, 10);
    directed_request(10, 3, 10);
    directed_request(10, 3, 10);
    directed_wait(start + 8);
    drain_cells();
    phase = PHASE_IDLE;
  endtask

  // The shared pool is filled by classes 0 to 3, slot 20 of class 4 becomes
  // the pool waiter, and it never asks again after the pool empties. A later
  // request that needs shared cells must still be granted.
  task automatic pool_leak();
    int start;
    phase = PHASE_DIRECT;
    drain_cells();
    cfg_cap  = 144;
    cfg_pass = 4;
    for (int c = 0; c < 8; c++) cfg_limit[c] = CLASS_RESERVE + SHARED / 4;
    cfg = make_cfg();
    repeat (4) @(posedge clk);
    start = answered;
    for (int c = 0; c < 4; c++) begin
      for (int n = 0; n < (CLASS_RESERVE + SHARED / 4) / 16; n++) directed_request(30 + 6 * c + n, c, 16);
    end
    directed_request(20, 4, 18);
    directed_wait(start + 4 * ((CLASS_RESERVE + SHARED / 4) / 16) + 1);
    if (!pool_valid || pool_cslot != 20 || last_grant) fail("pool waiter setup for slot 20 not reached");
    drain_cells();
    directed_request(21, 5, 18);
    directed_wait(start + 4 * ((CLASS_RESERVE + SHARED / 4) / 16) + 2);
    if (!(last_grant && last_cslot == 21)) fail("shared pool held by a waiter that never asks again");
    drain_cells();
    $display("admission: waiter of an empty class or pool dropped %0d times", stale_drops);
    if (stale_drops == 0) fail("stale waiter never dropped");
    phase = PHASE_IDLE;
  endtask

  task automatic rows_run(input bit aligned, input int wpercent, input int rpercent,
                          input int cycles);
    int start_writes;
    int start_reads;
    rows_aligned  = aligned;
    write_percent = wpercent;
    read_percent  = rpercent;
    write_left    = 0;
    read_left     = 0;
    skid_high[0]  = 0;
    skid_high[1]  = 0;
    start_writes  = writes_done;
    start_reads   = reads_done;
    phase         = PHASE_ROWS;
    repeat (cycles) @(posedge clk);
    phase = PHASE_IDLE;
    repeat (8) @(posedge clk);
    $display(
        "rows: aligned %0d, duty %0d%%/%0d%%, %0d writes and %0d reads in %0d cycles, skid high water %0d/%0d",
        aligned, wpercent, rpercent, writes_done - start_writes, reads_done - start_reads, cycles,
        skid_high[0], skid_high[1]);
    if (aligned && wpercent == 100 && rpercent == 100) begin
      if (writes_done - start_writes < cycles - 2 || reads_done - start_reads < cycles - 2) begin
        fail("full-rate rows not sustained");
      end
      if (skid_high[0] > 1 || skid_high[1] > 1)
        fail("aligned full-rate rows needed more than one skid beat");
    end
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = $urandom;
    rng    = new(longint'(seed));
    errors = 0;
    phase  = PHASE_IDLE;
    cycle  = 0;
    cfg_cap  = 144;
    cfg_pass = 4;
    for (int c = 0; c < 8; c++) cfg_limit[c] = 192;
    cfg = make_cfg();
    s_alloc_data = '0;
    s_prow_data = '0;
    s_pbrd_data = '0;
    s_pbfree_data = '0;
    s_dfree_data = '0;
    return_permille = 200;
    for (int n = 0; n < 2 * CELLS; n++) row_written[n] = 0;

    first_cycle_access();

    // defaults, moderate pressure
    admit_run(ADMIT_CYCLES / 3, -1);

    // tight caps and limits, heavy pressure, a reset in mid-traffic
    cfg_cap  = 40;
    cfg_pass = 2;
    for (int c = 0; c < 8; c++) cfg_limit[c] = rng.range(30, 120);
    cfg = make_cfg();
    return_permille = 60;
    admit_run(ADMIT_CYCLES / 3, ADMIT_CYCLES / 6);

    // caps below a packet: such requests are refused without holding the class
    cfg_cap  = 12;
    cfg_pass = 0;
    for (int c = 0; c < 8; c++) cfg_limit[c] = 14;
    cfg = make_cfg();
    return_permille = 300;
    admit_run(ADMIT_CYCLES / 3, -1);
    $display(
        "admission: %0d grants, %0d refusals (%0d held for a waiter in the class, %0d for the shared pool), %0d passes",
        grants, refusals, held_refusals, pool_holds, passes);

    waiter_leak();
    pool_leak();

    rows_run(1, 100, 100, ALIGNED_CYCLES);
    rows_run(0, 62, 62, MIXED_CYCLES);
    rows_run(0, 100, 40, MIXED_CYCLES / 4);
    rows_chase = 1;
    chase_step = 0;
    write_row  = 2 * rng.below(CELLS);
    rows_run(0, 33, 67, MIXED_CYCLES / 10);
    rows_chase = 0;

    // writes to one bank while the reader holds it
    rows_one_bank = 1;
    burst_step    = 0;
    read_refusals = 0;
    write_row     = 2 * rng.below(CELLS);
    read_row      = (write_row + 2 * CELLS - 24) % (2 * CELLS);
    rows_run(0, 75, 75, MIXED_CYCLES / 10);
    rows_one_bank = 0;
    $display("rows: one bank, %0d reads refused for a full skid", read_refusals);
    if (read_refusals == 0 || skid_high[0] < SKID_DEPTH && skid_high[1] < SKID_DEPTH)
      fail("one-bank writes never filled a skid");

    $display("rows: %0d reads checked against written data, %0d taken from a skid and %0d from the write beside them",
             reads_checked, forwarded[0], forwarded[1]);

    if (grants < 1000 || refusals < 100 || passes < 10 || held_refusals < 10 || reads_checked < 100000 ||
        forwarded[0] < 1000 || forwarded[1] < 100) begin
      fail("coverage of grants, refusals, passes, holds, checked or forwarded reads too low");
    end

    if (errors == 0) begin
      $display("PASS: pbuf unit test");
    end else begin
      $display("FAIL: pbuf unit test, %0d errors", errors);
    end
    $finish;
  end

endmodule
