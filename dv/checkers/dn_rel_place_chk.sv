// ----------------------------------------------------------------------------
// dn_rel_place_chk.sv
// READ placement pool, release and marker windows
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_rel_place_chk #(
    parameter  POOL    = 64,
    parameter  SEQ_W   = 10,
    localparam PIECE_W = `DN_CSLOT_W + SEQ_W + 4 + `DN_RX_PID_W + 26
) (
    input wire                      clk,
    input wire                      rst,
    input wire [               3:0] loaded_reg,
    input wire [               3:0] done_reg,
    input wire [         SEQ_W-1:0] jobs_taken_reg,
    input wire [         SEQ_W-1:0] jobs_released_reg,
    input wire [    (1<<SEQ_W)-1:0] released_reg,
    input wire                      data_take,
    input wire                      release_pop,
    input wire [         SEQ_W-1:0] release_job,
    input wire                      push,
    input wire [      PIECE_W-1:0] piece_fields,
    input wire                      pick,
    input wire                      pool_rsp_valid,
    input wire                      pool_rsp_empty,
    input wire [    $clog2(POOL)-1:0] pool_rsp_entry,
    input wire [    $clog2(POOL)-1:0] pick_entry_reg,
    input wire [          POOL-1:0] heads,
    input wire [               3:0] issue_count,
    input wire                      pick_valid_reg,
    input wire [               2:0] ask_count,
    input wire                      ask_read_reg,
    input wire                      head_pop,
    input wire [      PIECE_W-1:0] head_fields,
    input wire                      pool_pop,
    input wire [`DN_CSLOT_W-1:0]    pool_pop_key
);

  // ==========================================================================
  // Release and marker counts
  // ==========================================================================
  // The release and marker queues compare counts as signed differences, so
  // the pieces in the row writer and the data jobs in placement must stay
  // below half of each count's range.
  wire [3:0] pieces_in_writer = loaded_reg - done_reg;
  wire [SEQ_W-1:0] jobs_in_flight = jobs_taken_reg - jobs_released_reg;
  wire [SEQ_W-1:0] release_ahead = release_job - jobs_released_reg;

  a_pieces_in_writer :
  assert property (@(posedge clk) disable iff (rst) pieces_in_writer < 4'd8);

  a_jobs_in_flight :
  assert property (@(posedge clk) disable iff (rst) jobs_in_flight < (1 << (SEQ_W - 1)));

  // every release answers a data job taken before it and not yet released
  a_release_after_job :
  assert property (@(posedge clk) disable iff (rst)
      release_pop |-> (jobs_in_flight != '0) || data_take);

  a_release_in_window :
  assert property (@(posedge clk) disable iff (rst)
      release_pop |-> release_ahead < jobs_in_flight);

  a_release_once :
  assert property (@(posedge clk) disable iff (rst)
      release_pop |-> !released_reg[release_job]);

  // ==========================================================================
  // Pool lists
  // ==========================================================================
  // A picked head is present, its list answers three cycles after the pick,
  // and the issue queue has room for the picked piece.
  a_pick_found :
  assert property (@(posedge clk) disable iff (rst) pool_rsp_valid |-> !pool_rsp_empty);

  a_pick_head :
  assert property (@(posedge clk) disable iff (rst) pick |-> heads != '0);

  a_pick_lands :
  assert property (@(posedge clk) disable iff (rst) pick |-> ##3 pool_rsp_valid);

  // the entry picked, whose record is read by its number, heads its list
  a_pick_is_head :
  assert property (@(posedge clk) disable iff (rst)
      pool_rsp_valid |-> pool_rsp_entry == $past(pick_entry_reg, 2));

  a_issue_room :
  assert property (@(posedge clk) disable iff (rst) 5'(issue_count) + 5'(pick_valid_reg) <= 5'd8);

  a_check_room :
  assert property (@(posedge clk) disable iff (rst) 4'(ask_count) + 4'(ask_read_reg) <= 4'd4);

  // Every piece that enters the pool leaves the issue queue once, and the
  // pieces of one QP leave in the order they entered.
  typedef bit [PIECE_W-1:0] piece_t;
  piece_t expected[int unsigned][$];
  int unsigned in_pool;

  always @(posedge clk) begin
    int unsigned key;
    if (rst) begin
      expected.delete();
      in_pool = 0;
    end else begin
      if (head_pop) begin
        key = head_fields[PIECE_W-1-:`DN_CSLOT_W];
        if (!expected.exists(key) || expected[key].size() == 0) begin
          $error("dn_rel_place_chk: a piece of slot %0d left the pool without entering it", key);
        end else begin
          if (expected[key][0] !== head_fields) begin
            $error("dn_rel_place_chk: slot %0d piece of job %0d left out of order, job %0d first",
                   key, head_fields[PIECE_W-1-`DN_CSLOT_W-:SEQ_W],
                   expected[key][0][PIECE_W-1-`DN_CSLOT_W-:SEQ_W]);
          end
          void'(expected[key].pop_front());
          in_pool--;
        end
      end
      if (push) begin
        expected[piece_fields[PIECE_W-1-:`DN_CSLOT_W]].push_back(piece_fields);
        in_pool++;
      end
    end
  end

  // the pool, the issue queue and the picks in flight between them
  a_pool_bound :
  assert property (@(posedge clk) disable iff (rst) in_pool <= POOL + 8);

  // ==========================================================================
  // Share of the pool held by one QP
  // ==========================================================================
  int held_reg[int];
  int held_peak_reg = 0;

  always @(posedge clk) begin
    int unsigned key;
    if (rst) begin
      held_reg.delete();
    end else begin
      if (pool_pop) begin
        held_reg[int'(pool_pop_key)]--;
      end
      if (push) begin
        key = piece_fields[PIECE_W-1-:`DN_CSLOT_W];
        if (!held_reg.exists(int'(key))) begin
          held_reg[int'(key)] = 0;
        end
        held_reg[int'(key)]++;
        if (held_reg[int'(key)] > held_peak_reg) begin
          held_peak_reg = held_reg[int'(key)];
        end
      end
    end
  end

  final $display("%m: most pool entries held by one QP %0d", held_peak_reg);

endmodule

bind dn_rel_place dn_rel_place_chk #(
    .SEQ_W(JOB_SEQ_W)
) chk (
    .clk              (clk),
    .rst              (rst),
    .loaded_reg       (loaded_reg),
    .done_reg         (done_reg),
    .jobs_taken_reg   (jobs_taken_reg),
    .jobs_released_reg(jobs_released_reg),
    .released_reg     (released_reg),
    .data_take        (data_take),
    .release_pop      (release_pop),
    .release_job      (release_job),
    .push             (piece_valid & piece_ready),
    .piece_fields     ({piece_cslot, piece_seq, piece_kind, piece_end, piece_atomic, piece_pid,
                        piece_source, piece_length}),
    .pick             (u_pool.pick),
    .pool_rsp_valid   (u_pool.pool_rsp_valid),
    .pool_rsp_empty   (u_pool.pool_rsp_empty),
    .pool_rsp_entry   (u_pool.u_lists.head_rsp_entry),
    .pick_entry_reg   (u_pool.pick_entry_reg),
    .heads            (u_pool.heads),
    .issue_count      (u_pool.issue_count),
    .pick_valid_reg   (u_pool.pick_valid_reg),
    .ask_count        (u_pool.ask_count),
    .ask_read_reg     (u_pool.ask_read_reg),
    .head_pop         (head_pop),
    .head_fields      ({head_cslot, head_seq, head_kind, head_ends_job, head_atomic, head_pid,
                        head_source, head_length}),
    .pool_pop         (u_pool.pick_valid_reg),
    .pool_pop_key     (u_pool.pick_key_reg)
);
