// ----------------------------------------------------------------------------
// dn_bitmap_find.v
// Two-level bitmap with round-robin find
// ----------------------------------------------------------------------------
// Bits are kept as 128-bit words in RAM and a summary bit per word in flops.
// A set and a clear of different words in one cycle are two word writes, and
// the RAM wrapper has one write port, so each bit is held as the XOR of a
// set plane, written only by sets, and a clear plane, written only by
// clears. Each plane has a read copy for the set path, the clear path and the
// find path. A set and a clear of the same index in one cycle leave the bit
// set.
//
// The find path reads the next word whose summary bit is set and hands its
// bits out in ascending order, one a cycle. A bit set after its word was read
// is found on the next pass. A clear removes its index from every word
// already read and withdraws it from m_index, and a take in the cycle of the
// clear counts as before it.
module dn_bitmap_find #(
    parameter N = 16384
) (
    input  wire                clk,
    input  wire                rst,
    output wire                init_done,
    input  wire                set_valid,
    input  wire [clog2(N)-1:0] set_index,
    input  wire                clear_valid,
    input  wire [clog2(N)-1:0] clear_index,
    output wire                m_valid,
    input  wire                m_ready,
    output wire [clog2(N)-1:0] m_index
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

  localparam IW = clog2(N);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam WORD = 128;
  localparam BW = 7;
  localparam WORDS = N / WORD;
  localparam WW = IW - BW;
  localparam SLOTS = 3;
  localparam [31:0] SLOT_LIMIT = $unsigned(SLOTS);
  localparam [31:0] LAST_WORD = $unsigned(WORDS - 1);
  localparam [WORD-1:0] WORD_ONE = {{(WORD - 1) {1'b0}}, 1'b1};

  // Bit b is set where any bit below b is set, from eight-bit groups and a
  // prefix OR across the groups. The lowest set bit is the one with nothing
  // below it, which x & (~x + 1) maps to a ripple chain as long as the word.
  localparam GROUP = 8;
  localparam GROUPS = WORD / GROUP;

  function [WORD-1:0] bits_below;
    input [WORD-1:0] bits;
    reg     [GROUPS-1:0] group_any;
    reg     [GROUPS-1:0] group_below;
    reg     [ GROUP-1:0] inside_below;
    integer              group;
    integer              step;
    begin
      bits_below = {WORD{1'b0}};
      for (group = 0; group < GROUPS; group = group + 1) begin
        group_any[group] = |bits[group*GROUP+:GROUP];
      end
      group_below = group_any << 1;
      for (step = 1; step < GROUPS; step = step * 2) begin
        group_below = group_below | (group_below << step);
      end
      for (group = 0; group < GROUPS; group = group + 1) begin
        inside_below = bits[group*GROUP+:GROUP] << 1;
        for (step = 1; step < GROUP; step = step * 2) begin
          inside_below = inside_below | (inside_below << step);
        end
        bits_below[group*GROUP+:GROUP] = inside_below | {GROUP{group_below[group]}};
      end
    end
  endfunction

  // No more than one bit set, by a tree of pairs
  function at_most_one;
    input [WORD-1:0] bits;
    reg     [WORD-1:0] level_any;
    reg     [WORD-1:0] level_many;
    reg     [WORD-1:0] next_any;
    reg     [WORD-1:0] next_many;
    integer            width;
    integer            pair;
    begin
      level_any  = bits;
      level_many = {WORD{1'b0}};
      for (width = WORD / 2; width >= 1; width = width / 2) begin
        next_any  = {WORD{1'b0}};
        next_many = {WORD{1'b0}};
        for (pair = 0; pair < width; pair = pair + 1) begin
          next_any[pair] = level_any[2*pair] | level_any[2*pair+1];
          next_many[pair] = level_many[2*pair] | level_many[2*pair+1] |
              (level_any[2*pair] & level_any[2*pair+1]);
        end
        level_any  = next_any;
        level_many = next_many;
      end
      at_most_one = ~level_many[0];
    end
  endfunction

  // Lowest set word and whether there is one, from a tree of pairs that
  // keeps the lower half where it holds a set bit
  function [WW:0] lowest_word;
    input [WORDS-1:0] bits;
    reg     [   WORDS-1:0] level_any;
    reg     [WORDS*WW-1:0] level_index;
    reg     [   WORDS-1:0] next_any;
    reg     [WORDS*WW-1:0] next_index;
    integer                width;
    integer                pair;
    integer                depth;
    begin
      level_any   = bits;
      level_index = {(WORDS * WW) {1'b0}};
      depth       = 0;
      for (width = WORDS / 2; width >= 1; width = width / 2) begin
        next_any   = {WORDS{1'b0}};
        next_index = {(WORDS * WW) {1'b0}};
        for (pair = 0; pair < width; pair = pair + 1) begin
          next_any[pair] = level_any[2*pair] | level_any[2*pair+1];
          if (level_any[2*pair]) begin
            next_index[pair*WW+:WW] = level_index[2*pair*WW+:WW];
          end else begin
            next_index[pair*WW+:WW]   = level_index[(2*pair+1)*WW+:WW];
            next_index[pair*WW+depth] = 1'b1;
          end
        end
        level_any   = next_any;
        level_index = next_index;
        depth       = depth + 1;
      end
      lowest_word = {level_any[0], level_index[WW-1:0]};
    end
  endfunction

  // ==========================================================================
  // Clear of the RAM after reset
  // ==========================================================================
  reg          init_done_reg;
  reg [WW-1:0] init_word_reg;

  always @(posedge clk) begin
    if (rst) begin
      init_done_reg <= 1'b0;
      init_word_reg <= {WW{1'b0}};
    end else if (!init_done_reg) begin
      init_word_reg <= init_word_reg + 1'b1;
      if (init_word_reg == LAST_WORD[WW-1:0]) begin
        init_done_reg <= 1'b1;
      end
    end
  end

  assign init_done = init_done_reg;

  // ==========================================================================
  // Accepted updates
  // ==========================================================================
  wire          set_take;
  wire          clear_take;
  wire          clear_now;
  wire [WW-1:0] set_word;
  wire [WW-1:0] clear_word;

  assign set_take   = set_valid & init_done_reg;
  assign clear_take = clear_valid & init_done_reg;
  assign clear_now  = clear_take & ~(set_take && set_index == clear_index);
  assign set_word   = set_index[IW-1:BW];
  assign clear_word = clear_index[IW-1:BW];

  reg          set_stage_valid_reg;
  reg [IW-1:0] set_stage_index_reg;
  reg          clear_stage_valid_reg;
  reg          clear_stage_now_reg;
  reg [IW-1:0] clear_stage_index_reg;

  always @(posedge clk) begin
    if (rst) begin
      set_stage_valid_reg   <= 1'b0;
      clear_stage_valid_reg <= 1'b0;
      clear_stage_now_reg   <= 1'b0;
    end else begin
      set_stage_valid_reg   <= set_take;
      clear_stage_valid_reg <= clear_take;
      clear_stage_now_reg   <= clear_now;
    end
  end

  always @(posedge clk) begin
    set_stage_index_reg   <= set_index;
    clear_stage_index_reg <= clear_index;
  end

  // ==========================================================================
  // Planes
  // ==========================================================================
  wire            set_plane_wr_en;
  wire [  WW-1:0] set_plane_wr_word;
  wire [WORD-1:0] set_plane_wr_data;
  wire            clear_plane_wr_en;
  wire [  WW-1:0] clear_plane_wr_word;
  wire [WORD-1:0] clear_plane_wr_data;
  wire            find_read;
  wire [  WW-1:0] find_word;
  wire [WORD-1:0] set_path_set_q;
  wire [WORD-1:0] set_path_clear_q;
  wire [WORD-1:0] clear_path_set_q;
  wire [WORD-1:0] clear_path_clear_q;
  wire [WORD-1:0] find_path_set_q;
  wire [WORD-1:0] find_path_clear_q;
  wire [WORD-1:0] set_plane_new;
  wire [WORD-1:0] clear_plane_new;

  assign set_plane_wr_en     = ~init_done_reg | set_stage_valid_reg;
  assign set_plane_wr_word   = init_done_reg ? set_stage_index_reg[IW-1:BW] : init_word_reg;
  assign set_plane_wr_data   = init_done_reg ? set_plane_new : {WORD{1'b0}};
  assign clear_plane_wr_en   = ~init_done_reg | clear_stage_valid_reg;
  assign clear_plane_wr_word = init_done_reg ? clear_stage_index_reg[IW-1:BW] : init_word_reg;
  assign clear_plane_wr_data = init_done_reg ? clear_plane_new : {WORD{1'b0}};

  dn_ram_1r1w #(
      .DEPTH(WORDS),
      .WIDTH(WORD)
  ) u_set_plane_for_set (
      .clk    (clk),
      .wr_en  (set_plane_wr_en),
      .wr_addr(set_plane_wr_word),
      .wr_data(set_plane_wr_data),
      .rd_en  (set_take),
      .rd_addr(set_word),
      .rd_data(set_path_set_q)
  );

  dn_ram_1r1w #(
      .DEPTH(WORDS),
      .WIDTH(WORD)
  ) u_clear_plane_for_set (
      .clk    (clk),
      .wr_en  (clear_plane_wr_en),
      .wr_addr(clear_plane_wr_word),
      .wr_data(clear_plane_wr_data),
      .rd_en  (set_take),
      .rd_addr(set_word),
      .rd_data(set_path_clear_q)
  );

  dn_ram_1r1w #(
      .DEPTH(WORDS),
      .WIDTH(WORD)
  ) u_set_plane_for_clear (
      .clk    (clk),
      .wr_en  (set_plane_wr_en),
      .wr_addr(set_plane_wr_word),
      .wr_data(set_plane_wr_data),
      .rd_en  (clear_take),
      .rd_addr(clear_word),
      .rd_data(clear_path_set_q)
  );

  dn_ram_1r1w #(
      .DEPTH(WORDS),
      .WIDTH(WORD)
  ) u_clear_plane_for_clear (
      .clk    (clk),
      .wr_en  (clear_plane_wr_en),
      .wr_addr(clear_plane_wr_word),
      .wr_data(clear_plane_wr_data),
      .rd_en  (clear_take),
      .rd_addr(clear_word),
      .rd_data(clear_path_clear_q)
  );

  dn_ram_1r1w #(
      .DEPTH(WORDS),
      .WIDTH(WORD)
  ) u_set_plane_for_find (
      .clk    (clk),
      .wr_en  (set_plane_wr_en),
      .wr_addr(set_plane_wr_word),
      .wr_data(set_plane_wr_data),
      .rd_en  (find_read),
      .rd_addr(find_word),
      .rd_data(find_path_set_q)
  );

  dn_ram_1r1w #(
      .DEPTH(WORDS),
      .WIDTH(WORD)
  ) u_clear_plane_for_find (
      .clk    (clk),
      .wr_en  (clear_plane_wr_en),
      .wr_addr(clear_plane_wr_word),
      .wr_data(clear_plane_wr_data),
      .rd_en  (find_read),
      .rd_addr(find_word),
      .rd_data(find_path_clear_q)
  );

  // Writes of the last cycle, which reads issued in that cycle missed
  reg            set_plane_last_valid_reg;
  reg [  WW-1:0] set_plane_last_word_reg;
  reg [WORD-1:0] set_plane_last_data_reg;
  reg            clear_plane_last_valid_reg;
  reg [  WW-1:0] clear_plane_last_word_reg;
  reg [WORD-1:0] clear_plane_last_data_reg;

  always @(posedge clk) begin
    if (rst) begin
      set_plane_last_valid_reg   <= 1'b0;
      clear_plane_last_valid_reg <= 1'b0;
    end else begin
      set_plane_last_valid_reg   <= set_plane_wr_en;
      clear_plane_last_valid_reg <= clear_plane_wr_en;
    end
  end

  always @(posedge clk) begin
    set_plane_last_word_reg   <= set_plane_wr_word;
    set_plane_last_data_reg   <= set_plane_wr_data;
    clear_plane_last_word_reg <= clear_plane_wr_word;
    clear_plane_last_data_reg <= clear_plane_wr_data;
  end

  // ==========================================================================
  // Read-modify-write of both planes
  // ==========================================================================
  // The clear is applied first and the set on top of it, so a set and a
  // clear of one word in one cycle both land and a set of the same bit wins.
  wire [  WW-1:0] set_stage_word;
  wire [  WW-1:0] clear_stage_word;
  wire [WORD-1:0] set_stage_bit;
  wire [WORD-1:0] clear_stage_bit;
  wire [WORD-1:0] set_path_set_word;
  wire [WORD-1:0] set_path_clear_word;
  wire [WORD-1:0] clear_path_set_word;
  wire [WORD-1:0] clear_path_clear_word;
  wire            same_word;
  wire [WORD-1:0] clear_plane_for_set;
  wire [WORD-1:0] set_plane_for_clear;
  wire            cleared_word_nonzero;

  assign set_stage_word = set_stage_index_reg[IW-1:BW];
  assign clear_stage_word = clear_stage_index_reg[IW-1:BW];
  assign set_stage_bit = WORD_ONE << set_stage_index_reg[BW-1:0];
  assign clear_stage_bit = WORD_ONE << clear_stage_index_reg[BW-1:0];

  assign set_path_set_word =
      (set_plane_last_valid_reg && set_plane_last_word_reg == set_stage_word) ?
      set_plane_last_data_reg : set_path_set_q;
  assign set_path_clear_word =
      (clear_plane_last_valid_reg && clear_plane_last_word_reg == set_stage_word) ?
      clear_plane_last_data_reg : set_path_clear_q;
  assign clear_path_set_word =
      (set_plane_last_valid_reg && set_plane_last_word_reg == clear_stage_word) ?
      set_plane_last_data_reg : clear_path_set_q;
  assign clear_path_clear_word =
      (clear_plane_last_valid_reg && clear_plane_last_word_reg == clear_stage_word) ?
      clear_plane_last_data_reg : clear_path_clear_q;

  // Clear: the clear plane bit takes the set plane bit
  assign clear_plane_new = clear_path_clear_word ^
      (clear_stage_bit & (clear_path_clear_word ^ clear_path_set_word));

  // Set: the set plane bit takes the inverse of the clear plane bit
  assign same_word = set_stage_valid_reg && clear_stage_valid_reg &&
      (set_stage_word == clear_stage_word);
  assign clear_plane_for_set = same_word ? clear_plane_new : set_path_clear_word;
  assign set_plane_new = set_path_set_word ^
      (set_stage_bit & ~(set_path_set_word ^ clear_plane_for_set));

  assign set_plane_for_clear = same_word ? set_plane_new : clear_path_set_word;
  assign cleared_word_nonzero = |(set_plane_for_clear ^ clear_plane_new);

  // ==========================================================================
  // Summary
  // ==========================================================================
  reg [WORDS-1:0] summary_reg;

  always @(posedge clk) begin
    if (rst) begin
      summary_reg <= {WORDS{1'b0}};
    end else begin
      if (clear_stage_valid_reg) begin
        summary_reg[clear_stage_word] <= cleared_word_nonzero;
      end
      if (set_stage_valid_reg) begin
        summary_reg[set_stage_word] <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Find: next word after the last one read
  // ==========================================================================
  reg     [   WW-1:0] pointer_reg;
  reg     [WORDS-1:0] above_pointer;
  wire    [WORDS-1:0] summary_above;
  wire    [   WW-1:0] pick_word;
  wire    [     WW:0] pick_above;
  wire    [     WW:0] pick_any;
  reg                 read_stage_valid_reg;
  reg     [   WW-1:0] read_stage_word_reg;
  wire    [      1:0] slot_count;
  integer             w;

  always @* begin
    for (w = 0; w < WORDS; w = w + 1) begin
      above_pointer[w] = (w[WW-1:0] > pointer_reg);
    end
  end

  assign summary_above = summary_reg & above_pointer;
  assign pick_above = lowest_word(summary_above);
  assign pick_any = lowest_word(summary_reg);
  assign pick_word = pick_above[WW] ? pick_above[WW-1:0] : pick_any[WW-1:0];

  // A read is issued only while the slots have room for it and the read
  // already in flight
  assign find_read = init_done_reg && pick_any[WW] &&
      ({1'b0, slot_count} + {2'b00, read_stage_valid_reg} < SLOT_LIMIT[2:0]);
  assign find_word = pick_word;

  always @(posedge clk) begin
    if (rst) begin
      pointer_reg          <= {WW{1'b0}};
      read_stage_valid_reg <= 1'b0;
    end else begin
      read_stage_valid_reg <= find_read;
      if (find_read) begin
        pointer_reg <= pick_word;
      end
    end
  end

  always @(posedge clk) begin
    read_stage_word_reg <= pick_word;
  end

  // Word as read, with the writes the read missed and the clear staged in
  // the cycle of the read
  wire [WORD-1:0] find_set_word;
  wire [WORD-1:0] find_clear_word;
  wire [WORD-1:0] read_word_bits;

  assign find_set_word =
      (set_plane_last_valid_reg && set_plane_last_word_reg == read_stage_word_reg) ?
      set_plane_last_data_reg : find_path_set_q;
  assign find_clear_word =
      (clear_plane_last_valid_reg && clear_plane_last_word_reg == read_stage_word_reg) ?
      clear_plane_last_data_reg : find_path_clear_q;
  assign read_word_bits = (find_set_word ^ find_clear_word) &
      ~((clear_stage_now_reg && clear_stage_word == read_stage_word_reg) ?
        clear_stage_bit : {WORD{1'b0}});

  // ==========================================================================
  // Find: slots of words read, handed out a bit at a time
  // ==========================================================================
  // A clear is applied to the slots as they are written, so the slots hold
  // no index cleared before this cycle. The head is searched from its
  // register alone to keep the clear off the hand-out path. An index handed
  // out in the cycle of its clear is hidden from m_valid in the next cycle
  // and replaced as if withdrawn.
  reg     [SLOTS-1:0] slot_valid_reg;
  reg     [   WW-1:0] slot_word_reg   [0:SLOTS-1];
  reg     [ WORD-1:0] slot_bits_reg   [0:SLOTS-1];
  reg     [ WORD-1:0] slot_kept       [0:SLOTS-1];
  reg     [SLOTS-1:0] slot_valid_next;
  reg     [   WW-1:0] slot_word_next  [0:SLOTS-1];
  reg     [ WORD-1:0] slot_bits_next  [0:SLOTS-1];
  reg                 m_valid_reg;
  reg     [   IW-1:0] m_index_reg;
  wire    [ WORD-1:0] clear_now_bit;
  wire    [ WORD-1:0] read_kept;
  wire                withdraw;
  wire                stale;
  wire                out_free;
  wire    [ WORD-1:0] head_bits;
  wire    [ WORD-1:0] head_below;
  wire    [ WORD-1:0] head_low;
  wire                head_any;
  wire                head_single;
  wire                emit;
  wire    [ WORD-1:0] head_rest;
  wire                head_pop;
  wire                slot_push;
  reg     [   BW-1:0] head_bit;
  reg     [      1:0] fill;
  integer             s;
  integer             b;

  assign slot_count = {1'b0, slot_valid_reg[0]} + {1'b0, slot_valid_reg[1]} +
      {1'b0, slot_valid_reg[2]};

  // Clear of this cycle
  assign clear_now_bit = WORD_ONE << clear_index[BW-1:0];
  assign read_kept = read_word_bits &
      ~((clear_now && clear_word == read_stage_word_reg) ? clear_now_bit : {WORD{1'b0}});

  // Output
  assign withdraw = m_valid_reg && clear_now && (clear_index == m_index_reg);
  assign stale = m_valid_reg && clear_stage_now_reg && (clear_stage_index_reg == m_index_reg);
  assign out_free = ~m_valid_reg | m_ready | withdraw | stale;

  // Head
  assign head_bits = slot_bits_reg[0];
  assign head_below = bits_below(head_bits);
  assign head_low = head_bits & ~head_below;
  assign head_any = head_bits != {WORD{1'b0}};
  assign head_single = at_most_one(head_bits);
  assign emit = out_free && slot_valid_reg[0] && head_any;
  assign head_rest = emit ? (head_bits & ~head_low) : head_bits;
  // The head empties when it holds nothing, or one bit that goes out now
  assign head_pop = slot_valid_reg[0] && (!head_any || (out_free && head_single));
  assign slot_push = read_stage_valid_reg && (read_word_bits != {WORD{1'b0}});

  always @* begin
    head_bit = {BW{1'b0}};
    for (b = 0; b < WORD; b = b + 1) begin
      head_bit = head_bit | (b[BW-1:0] & {BW{head_low[b]}});
    end
  end

  always @* begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      slot_kept[s] = ((s == 0) ? head_rest : slot_bits_reg[s]) &
          ~((clear_now && clear_word == slot_word_reg[s]) ? clear_now_bit : {WORD{1'b0}});
    end
  end

  // Slots stay packed from slot 0. The head loses the bit handed out, an
  // empty head leaves, and a word read joins behind the last one.
  always @* begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      slot_valid_next[s] = slot_valid_reg[s];
      slot_word_next[s]  = slot_word_reg[s];
      slot_bits_next[s]  = slot_kept[s];
    end
    fill = slot_count;
    if (head_pop) begin
      for (s = 0; s < SLOTS - 1; s = s + 1) begin
        slot_valid_next[s] = slot_valid_reg[s+1];
        slot_word_next[s]  = slot_word_reg[s+1];
        slot_bits_next[s]  = slot_kept[s+1];
      end
      slot_valid_next[SLOTS-1] = 1'b0;
      fill = slot_count - 2'd1;
    end
    if (slot_push) begin
      slot_valid_next[fill] = 1'b1;
      slot_word_next[fill]  = read_stage_word_reg;
      slot_bits_next[fill]  = read_kept;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      slot_valid_reg <= {SLOTS{1'b0}};
      m_valid_reg    <= 1'b0;
    end else begin
      slot_valid_reg <= slot_valid_next;
      if (out_free) begin
        m_valid_reg <= emit;
      end
    end
  end

  always @(posedge clk) begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      slot_word_reg[s] <= slot_word_next[s];
      slot_bits_reg[s] <= slot_bits_next[s];
    end
    if (emit) begin
      m_index_reg <= {slot_word_reg[0], head_bit};
    end
  end

  assign m_valid = m_valid_reg & ~stale;
  assign m_index = m_index_reg;

endmodule
