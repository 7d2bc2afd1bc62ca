// ----------------------------------------------------------------------------
// dn_park.v
// Per-key FIFO lists over a shared entry pool
// ----------------------------------------------------------------------------
// Each entry in use carries its key, its successor and head and tail flags,
// and a key's head or tail is found by a match over the entries. A push, a
// head lookup and a pop can each name any key in every cycle, which per-key
// pointer RAMs could serve only with three read copies of two planes. The
// match scales with ENTRIES and not with KEYS.
//
// A head lookup sees the lists as they stood at the start of its cycle and
// answers two cycles later. A pop and a push of one key in one cycle are
// both applied, the pop taking the old head. A pop of an empty list is not
// allowed.
module dn_park #(
    parameter  KEYS    = 16384,
    parameter  ENTRIES = 256,
    parameter  WIDTH   = 64
) (
    input  wire                      clk,
    input  wire                      rst,
    output wire                      init_done,
    input  wire                      s_valid,
    output wire                      s_ready,
    input  wire [   clog2(KEYS)-1:0] s_key,
    input  wire [         WIDTH-1:0] s_data,
    output wire [clog2(ENTRIES)-1:0] s_entry,
    input  wire                      head_valid,
    input  wire [   clog2(KEYS)-1:0] head_key,
    output wire                      head_rsp_valid,
    output wire                      head_rsp_empty,
    output wire [         WIDTH-1:0] head_rsp_data,
    output wire [clog2(ENTRIES)-1:0] head_rsp_entry,
    input  wire                      pop_valid,
    input  wire [   clog2(KEYS)-1:0] pop_key,
    output wire [  clog2(ENTRIES):0] free_count,
    output wire [       ENTRIES-1:0] head_flags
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

  localparam KW = clog2(KEYS);
  localparam EW = clog2(ENTRIES);
  localparam CNTW = clog2(ENTRIES + 1);

  // ==========================================================================
  // Entry pool
  // ==========================================================================
  wire            push;
  wire            pop;
  wire [  EW-1:0] pop_entry;
  wire [CNTW-1:0] pool_count;

  dn_cell_alloc #(
      .CELLS(ENTRIES)
  ) u_pool (
      .clk        (clk),
      .rst        (rst),
      .init_done  (init_done),
      .alloc_valid(s_valid),
      .alloc_ready(s_ready),
      .alloc_cell (s_entry),
      .free_valid (pop),
      .free_cell  (pop_entry),
      .free_count (pool_count)
  );

  generate
    if (CNTW > EW) begin : g_count_full
      assign free_count = pool_count;
    end else begin : g_count_pad
      assign free_count = {{(EW + 1 - CNTW) {1'b0}}, pool_count};
    end
  endgenerate

  // ==========================================================================
  // Entry state and matches
  // ==========================================================================
  reg     [ENTRIES-1:0] is_head_reg;
  reg     [ENTRIES-1:0] is_tail_reg;
  reg     [ENTRIES-1:0] next_valid_reg;
  reg     [     KW-1:0] key_reg        [0:ENTRIES-1];
  reg     [     EW-1:0] next_reg       [0:ENTRIES-1];
  reg     [ENTRIES-1:0] head_match;
  reg     [ENTRIES-1:0] pop_match;
  reg     [ENTRIES-1:0] tail_match;
  reg     [     EW-1:0] head_entry;
  reg     [     EW-1:0] pop_index;
  reg     [     EW-1:0] tail_entry;
  reg     [     EW-1:0] pop_next;
  integer               e;

  always @* begin
    for (e = 0; e < ENTRIES; e = e + 1) begin
      head_match[e] = is_head_reg[e] && (key_reg[e] == head_key);
      pop_match[e]  = is_head_reg[e] && (key_reg[e] == pop_key);
      tail_match[e] = is_tail_reg[e] && (key_reg[e] == s_key);
    end
  end

  // One-hot matches to entry numbers, and the popped entry's successor
  always @* begin
    head_entry = {EW{1'b0}};
    pop_index  = {EW{1'b0}};
    tail_entry = {EW{1'b0}};
    pop_next   = {EW{1'b0}};
    for (e = 0; e < ENTRIES; e = e + 1) begin
      head_entry = head_entry | (e[EW-1:0] & {EW{head_match[e]}});
      pop_index  = pop_index | (e[EW-1:0] & {EW{pop_match[e]}});
      tail_entry = tail_entry | (e[EW-1:0] & {EW{tail_match[e]}});
      pop_next   = pop_next | (next_reg[e] & {EW{pop_match[e]}});
    end
  end

  wire               head_found;
  wire               pop_found;
  wire               tail_found;
  wire               pop_has_next;
  wire               pop_is_tail;
  wire               pop_takes_tail;
  wire               push_is_head;
  wire               push_links;
  wire [ENTRIES-1:0] pop_onehot;
  wire [ENTRIES-1:0] next_onehot;
  wire [ENTRIES-1:0] push_onehot;
  wire [ENTRIES-1:0] tail_onehot;
  wire [ENTRIES-1:0] entry_one;

  assign entry_one      = {{(ENTRIES - 1) {1'b0}}, 1'b1};
  assign head_found     = (head_match != {ENTRIES{1'b0}});
  assign pop_found      = (pop_match != {ENTRIES{1'b0}});
  assign tail_found     = (tail_match != {ENTRIES{1'b0}});
  assign pop_has_next   = |(pop_match & next_valid_reg);
  assign pop_is_tail    = |(pop_match & is_tail_reg);
  assign push           = s_valid & s_ready;
  assign pop            = pop_valid & init_done & pop_found;
  assign pop_entry      = pop_index;

  // A pop that empties the list in the cycle of a push to it leaves the
  // pushed entry alone in the list, so it becomes the head. The link written
  // into the freed entry is never followed and is cleared when it is reused.
  assign pop_takes_tail = pop && pop_is_tail && (pop_key == s_key);
  assign push_is_head   = !tail_found || pop_takes_tail;
  assign push_links     = push && tail_found;

  assign pop_onehot     = pop ? pop_match : {ENTRIES{1'b0}};
  assign next_onehot    = (pop && pop_has_next) ? (entry_one << pop_next) : {ENTRIES{1'b0}};
  assign push_onehot    = push ? (entry_one << s_entry) : {ENTRIES{1'b0}};
  assign tail_onehot    = push_links ? tail_match : {ENTRIES{1'b0}};

  // ==========================================================================
  // Entry updates
  // ==========================================================================
  always @(posedge clk) begin
    if (rst) begin
      is_head_reg    <= {ENTRIES{1'b0}};
      is_tail_reg    <= {ENTRIES{1'b0}};
      next_valid_reg <= {ENTRIES{1'b0}};
    end else begin
      is_head_reg <= (is_head_reg & ~pop_onehot) | next_onehot |
          (push_is_head ? push_onehot : {ENTRIES{1'b0}});
      is_tail_reg <= (is_tail_reg & ~pop_onehot & ~tail_onehot) | push_onehot;
      next_valid_reg <= (next_valid_reg & ~push_onehot) | tail_onehot;
    end
  end

  assign head_flags = is_head_reg;

  always @(posedge clk) begin
    if (push) begin
      key_reg[s_entry] <= s_key;
    end
    if (push_links) begin
      next_reg[tail_entry] <= s_entry;
    end
  end

  // ==========================================================================
  // Data and head lookup
  // ==========================================================================
  wire             head_take;
  wire [WIDTH-1:0] data_q;

  assign head_take = head_valid & init_done;

  dn_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH(WIDTH)
  ) u_data (
      .clk    (clk),
      .wr_en  (push),
      .wr_addr(s_entry),
      .wr_data(s_data),
      .rd_en  (head_take),
      .rd_addr(head_entry),
      .rd_data(data_q)
  );

  reg             lookup_valid_reg;
  reg             lookup_found_reg;
  reg [   EW-1:0] lookup_entry_reg;
  reg             rsp_valid_reg;
  reg             rsp_empty_reg;
  reg [   EW-1:0] rsp_entry_reg;
  reg [WIDTH-1:0] rsp_data_reg;

  always @(posedge clk) begin
    if (rst) begin
      lookup_valid_reg <= 1'b0;
      rsp_valid_reg    <= 1'b0;
    end else begin
      lookup_valid_reg <= head_take;
      rsp_valid_reg    <= lookup_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (head_take) begin
      lookup_found_reg <= head_found;
      lookup_entry_reg <= head_entry;
    end
    if (lookup_valid_reg) begin
      rsp_empty_reg <= ~lookup_found_reg;
      rsp_entry_reg <= lookup_entry_reg;
      rsp_data_reg  <= data_q;
    end
  end

  assign head_rsp_valid = rsp_valid_reg;
  assign head_rsp_empty = rsp_empty_reg;
  assign head_rsp_entry = rsp_entry_reg;
  assign head_rsp_data  = rsp_data_reg;

endmodule
