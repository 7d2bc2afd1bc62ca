// ----------------------------------------------------------------------------
// dn_key_miss.v
// Key cache miss table, fills and replays
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_key_miss #(
    parameter ENTRIES = 8,
    parameter SHARED  = 8
) (
    input wire clk,
    input wire rst,

    // replay toward the arbiter
    output wire                      replay_valid,
    input  wire                      replay_take,
    output wire [clog2(ENTRIES)-1:0] replay_index,
    output wire [    `DN_KREQ_W-1:0] replay_req,
    output wire [               1:0] replay_port,
    output wire                      replay_has_mpt,
    output wire                      replay_has_mtt,
    output wire                      replay_err,
    output wire                      replay_own,

    // forwarded fill data
    input  wire [clog2(ENTRIES)-1:0] fwd_mpt_index,
    output wire [     `DN_MPT_W-1:0] fwd_mpt_data,
    input  wire [clog2(ENTRIES)-1:0] fwd_mtt_index,
    output wire [              63:0] fwd_mtt_data,
    output wire [              15:0] fwd_mtt_valid,

    // miss from the last stage, a new request or a replay that missed again
    output wire                         miss_room,
    output wire                         miss_room_shared,
    output wire [       clog2(SHARED):0] shared_free,
    output wire                         miss_join,
    input  wire                         miss_valid,
    input  wire                         miss_replay,
    input  wire [   clog2(ENTRIES)-1:0] miss_index,
    input  wire [       `DN_KREQ_W-1:0] miss_req,
    input  wire [                  1:0] miss_port,
    input  wire                         miss_mtt,
    input  wire                         miss_alone,
    input  wire [                 63:0] miss_addr,
    input  wire [                  3:0] miss_word,
    input  wire [`DN_KEY_FILL_ID_W-1:0] miss_id,

    // request answered
    input wire                      release_valid,
    input wire [clog2(ENTRIES)-1:0] release_index,

    // key invalidated, then its translation range known
    input wire        inv_valid,
    input wire [23:0] inv_key_index,
    input wire        inv_resolve,
    input wire        inv_range_all,
    input wire [27:0] inv_range_first,
    input wire [27:0] inv_range_last,

    // host reads
    output wire                   m_keyrd_valid,
    input  wire                   m_keyrd_ready,
    output wire [`DN_RDREQ_W-1:0] m_keyrd_data,
    input  wire                   s_keyrd_rsp_valid,
    // fills are single beats
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`DN_RDDAT_W-1:0] s_keyrd_rsp_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // cache installs, one cycle after the fill
    output reg                          mpt_install_valid,
    output reg [    `DN_KEY_SLOT_W-1:0] mpt_install_slot,
    output reg [ `DN_KEY_MPT_TAG_W-1:0] mpt_install_tag,
    output reg [         `DN_MPT_W-1:0] mpt_install_data,
    output reg                          mtt_install_valid,
    output reg [    `DN_KEY_LINE_W-1:0] mtt_install_line,
    output reg [        `DN_DATA_W-1:0] mtt_install_data,
    output reg                          mtt_install_ahead
);

  function integer clog2;
    input integer value;
    begin
      clog2 = 1;
      while ((1 << clog2) < value) begin
        clog2 = clog2 + 1;
      end
    end
  endfunction

  localparam EW = clog2(ENTRIES);

  // ==========================================================================
  // Entry states
  // ==========================================================================
  localparam [1:0] ST_FREE = 2'd0;
  localparam [1:0] ST_WAIT = 2'd1;
  localparam [1:0] ST_READY = 2'd2;
  localparam [1:0] ST_PIPE = 2'd3;

  localparam [2:0] ONE_BEAT = 3'd1;
  localparam ID_W = `DN_KEY_FILL_ID_W;
  // Arrays take a power-of-two depth so that no read index can pass their
  // end; entries from ENTRIES up stay free.
  localparam DEPTH = 1 << EW;

  reg [1:0] state_reg[0:DEPTH-1];
  reg [`DN_KREQ_W-1:0] req_reg[0:DEPTH-1];
  reg [1:0] port_reg[0:DEPTH-1];
  reg has_mpt_reg[0:DEPTH-1];
  reg has_mtt_reg[0:DEPTH-1];
  reg err_reg[0:DEPTH-1];
  reg issuer_reg[0:DEPTH-1];
  reg mtt_own_reg[0:DEPTH-1];
  reg [EW-1:0] owner_reg[0:DEPTH-1];
  reg no_install_reg[0:DEPTH-1];
  reg pending_reg[0:DEPTH-1];
  reg kind_mtt_reg[0:DEPTH-1];
  reg [3:0] word_reg[0:DEPTH-1];
  reg [ID_W-1:0] id_reg[0:DEPTH-1];
  reg [`DN_MPT_W-1:0] mpt_data_reg[0:DEPTH-1];
  reg [63:0] mtt_data_reg[0:DEPTH-1];
  reg [15:0] mtt_valid_reg[0:DEPTH-1];

  // ==========================================================================
  // Fill decode
  // ==========================================================================
  // the user field holds the number of the entry that issued the read
  /* verilator lint_off UNUSEDSIGNAL */
  wire [23:0] fill_user = s_keyrd_rsp_data[`DN_RDDAT_USER];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [EW-1:0] fill_index = fill_user[EW-1:0];
  wire fill_err = s_keyrd_rsp_data[`DN_RDDAT_ERR];
  wire [`DN_DATA_W-1:0] fill_beat = s_keyrd_rsp_data[`DN_RDDAT_DATA];
  wire fill_mtt = kind_mtt_reg[fill_index];
  // every waiter on a key fill wants the same entry, so the issuer's word serves all
  wire [1:0] fill_mpt_word = word_reg[fill_index][1:0];
  wire [`DN_MPT_W-1:0] fill_mpt = fill_beat[fill_mpt_word*`DN_MPT_W+:`DN_MPT_W];
  reg [15:0] fill_valid_bits;
  integer entry;

  always @* begin
    for (entry = 0; entry < 16; entry = entry + 1) begin
      fill_valid_bits[entry] = fill_beat[entry*64+`DN_MTT_VALID];
    end
  end
  // A fill in the mark cycle is not yet marked, so it is kept out here.
  wire fill_marked = inv_valid & (fill_mtt | (id_reg[fill_index][23:0] == inv_key_index));
  wire fill_install = s_keyrd_rsp_valid & ~fill_err & ~no_install_reg[fill_index] &
      ~pending_reg[fill_index] & ~fill_marked;

  // ==========================================================================
  // Free entry, replay selection and merge
  // ==========================================================================
  reg free_found;
  reg free_shared_found;
  reg [EW-1:0] free_index;
  reg ready_found;
  reg [EW-1:0] ready_index;
  reg merge_found;
  reg [EW-1:0] merge_index;
  reg [clog2(SHARED):0] free_shared_count;
  reg [ENTRIES-1:0] wake;
  integer i;

  // A miss joins a read already in flight for the same key entry or the same
  // translation line. It issues a read of its own instead when that read lands
  // in this cycle, when it was made before an invalidate, or when the miss is
  // a second look at an invalid translation word.
  always @* begin
    free_found  = 1'b0;
    free_shared_found = 1'b0;
    free_index  = {EW{1'b0}};
    ready_found = 1'b0;
    ready_index = {EW{1'b0}};
    merge_found = 1'b0;
    merge_index = {EW{1'b0}};
    free_shared_count = {(clog2(SHARED) + 1) {1'b0}};
    for (i = ENTRIES - 1; i >= 0; i = i - 1) begin
      if (state_reg[i] == ST_FREE) begin
        free_found = 1'b1;
        free_index = i[EW-1:0];
        if (i < SHARED) begin
          free_shared_found = 1'b1;
          free_shared_count = free_shared_count + 1'b1;
        end
      end
      if (state_reg[i] == ST_READY) begin
        ready_found = 1'b1;
        ready_index = i[EW-1:0];
      end
      if (!miss_alone && state_reg[i] == ST_WAIT && issuer_reg[i] && !no_install_reg[i] &&
          !pending_reg[i] &&
          kind_mtt_reg[i] == miss_mtt && id_reg[i] == miss_id &&
          !(s_keyrd_rsp_valid && fill_index == i[EW-1:0])) begin
        merge_found = 1'b1;
        merge_index = i[EW-1:0];
      end
    end
  end

  always @* begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      wake[i] = s_keyrd_rsp_valid && state_reg[i] == ST_WAIT && owner_reg[i] == fill_index;
    end
  end

  // Entries from SHARED up are kept for the responder's port. The lowest
  // free entry is taken, so that port fills the shared entries first.
  assign miss_room        = free_found;
  assign miss_room_shared = free_shared_found;
  assign shared_free      = free_shared_count;
  assign miss_join        = merge_found;
  assign replay_valid   = ready_found;
  assign replay_index   = ready_index;
  assign replay_req     = req_reg[ready_index];
  assign replay_port    = port_reg[ready_index];
  assign replay_has_mpt = has_mpt_reg[ready_index];
  assign replay_has_mtt = has_mtt_reg[ready_index];
  assign replay_err     = err_reg[ready_index];
  assign replay_own     = mtt_own_reg[ready_index];

  assign fwd_mpt_data   = mpt_data_reg[fwd_mpt_index];
  assign fwd_mtt_data   = mtt_data_reg[fwd_mtt_index];
  assign fwd_mtt_valid  = mtt_valid_reg[fwd_mtt_index];

  wire [EW-1:0] alloc_index = miss_replay ? miss_index : free_index;
  wire          read_issue = miss_valid & ~merge_found;

  // ==========================================================================
  // Entry updates
  // ==========================================================================
  // An invalidate marks every translation read in flight as pending, since
  // the key's range is known only some cycles later. A pending read installs
  // nothing and takes no merge. Once the range is known, the reads of lines
  // in it are barred and the others are released.
  function line_in_range;
    input [ID_W-1:0] line_number;
    begin
      line_in_range = inv_range_all ||
          (line_number[27:0] >= inv_range_first && line_number[27:0] <= inv_range_last);
    end
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      for (i = 0; i < DEPTH; i = i + 1) begin
        pending_reg[i] <= 1'b0;
      end
    end else begin
      for (i = 0; i < ENTRIES; i = i + 1) begin
        if (inv_valid && state_reg[i] != ST_FREE && kind_mtt_reg[i]) begin
          pending_reg[i] <= 1'b1;
        end else if (inv_resolve || (miss_valid && alloc_index == i[EW-1:0])) begin
          pending_reg[i] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      for (i = 0; i < DEPTH; i = i + 1) begin
        state_reg[i] <= ST_FREE;
      end
    end else begin
      if (miss_valid) begin
        state_reg[alloc_index] <= ST_WAIT;
      end
      if (replay_take) begin
        state_reg[ready_index] <= ST_PIPE;
      end
      if (release_valid) begin
        state_reg[release_index] <= ST_FREE;
      end
      for (i = 0; i < ENTRIES; i = i + 1) begin
        if (wake[i]) begin
          state_reg[i] <= ST_READY;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (miss_valid) begin
      req_reg[alloc_index]        <= miss_req;
      port_reg[alloc_index]       <= miss_port;
      kind_mtt_reg[alloc_index]   <= miss_mtt;
      word_reg[alloc_index]       <= miss_word;
      id_reg[alloc_index]         <= miss_id;
      err_reg[alloc_index]        <= 1'b0;
      issuer_reg[alloc_index]     <= ~merge_found;
      owner_reg[alloc_index]      <= merge_found ? merge_index : alloc_index;
      no_install_reg[alloc_index] <= 1'b0;
      if (!miss_replay) begin
        has_mpt_reg[alloc_index] <= 1'b0;
        has_mtt_reg[alloc_index] <= 1'b0;
      end
    end

    // Reads barred by an invalidate still answer their waiters from the data.
    if (inv_valid) begin
      for (i = 0; i < ENTRIES; i = i + 1) begin
        if (state_reg[i] != ST_FREE && !kind_mtt_reg[i] && id_reg[i][23:0] == inv_key_index) begin
          no_install_reg[i] <= 1'b1;
        end
      end
    end
    if (inv_resolve) begin
      for (i = 0; i < ENTRIES; i = i + 1) begin
        if (pending_reg[i] && line_in_range(id_reg[i])) begin
          no_install_reg[i] <= 1'b1;
        end
      end
    end

    // The data is taken whatever the error bit says, which keeps the error
    // out of the wide enables. An entry with the error set never uses it.
    for (i = 0; i < ENTRIES; i = i + 1) begin
      if (wake[i]) begin
        if (fill_err) begin
          err_reg[i] <= 1'b1;
        end else if (kind_mtt_reg[i]) begin
          has_mtt_reg[i] <= 1'b1;
          mtt_own_reg[i] <= issuer_reg[i];
        end else begin
          has_mpt_reg[i] <= 1'b1;
        end
        if (kind_mtt_reg[i]) begin
          mtt_data_reg[i]  <= fill_beat[word_reg[i]*64+:64];
          mtt_valid_reg[i] <= fill_valid_bits;
        end else begin
          mpt_data_reg[i] <= fill_mpt;
        end
      end
    end
  end

  // ==========================================================================
  // Cache installs
  // ==========================================================================
  wire [ID_W-1:0] fill_id = id_reg[fill_index];

  // line read by a later step of a whole-WQE check
  // only the line check bit and the step are read
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`DN_KREQ_W-1:0] fill_req = req_reg[fill_index];
  /* verilator lint_on UNUSEDSIGNAL */
  wire fill_ahead = (port_reg[fill_index] == 2'd0) && fill_req[`DN_KREQ_LINE_CHECK] &&
                    (fill_req[`DN_KREQ_STEP] != 17'd0);

  always @(posedge clk) begin
    if (rst) begin
      mpt_install_valid <= 1'b0;
      mtt_install_valid <= 1'b0;
    end else begin
      mpt_install_valid <= fill_install & ~fill_mtt;
      mtt_install_valid <= fill_install & fill_mtt;
    end
  end

  always @(posedge clk) begin
    if (s_keyrd_rsp_valid) begin
      mpt_install_slot <= fill_id[0+:`DN_KEY_SLOT_W];
      mpt_install_tag  <= fill_id[`DN_KEY_SLOT_W+:`DN_KEY_MPT_TAG_W];
      mpt_install_data <= fill_mpt;
      mtt_install_line <= fill_id[0+:`DN_KEY_LINE_W];
      mtt_install_data <= fill_beat;
      mtt_install_ahead <= fill_ahead;
    end
  end

  // ==========================================================================
  // Host read queue
  // ==========================================================================
  // Each entry issues at most one read, so the queue never fills and needs no
  // back-pressure toward the pipeline. The request is registered before the
  // queue because the merge decision depends on the fill arriving that cycle.
  reg                   read_valid_reg;
  reg [`DN_RDREQ_W-1:0] read_request_reg;

  always @(posedge clk) begin
    if (rst) begin
      read_valid_reg <= 1'b0;
    end else begin
      read_valid_reg <= read_issue;
    end
  end

  always @(posedge clk) begin
    read_request_reg                  <= {`DN_RDREQ_W{1'b0}};
    read_request_reg[`DN_RDREQ_ADDR]  <= miss_addr;
    read_request_reg[`DN_RDREQ_BEATS] <= ONE_BEAT;
    read_request_reg[`DN_RDREQ_USER]  <= {{(24 - EW) {1'b0}}, alloc_index};
  end

  dn_fifo #(
      .WIDTH(`DN_RDREQ_W),
      .DEPTH(ENTRIES)
  ) u_read_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(read_valid_reg),
      // room is implied by the entry count
      // slang lint_off empty-output-connection
      /* verilator lint_off PINCONNECTEMPTY */
      .s_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      // slang lint_on empty-output-connection
      .s_data (read_request_reg),
      .m_valid(m_keyrd_valid),
      .m_ready(m_keyrd_ready),
      .m_data (m_keyrd_data),
      // slang lint_off empty-output-connection
      /* verilator lint_off PINCONNECTEMPTY */
      .count  ()
      /* verilator lint_on PINCONNECTEMPTY */
      // slang lint_on empty-output-connection
  );

endmodule
