// ----------------------------------------------------------------------------
// dn_key_lines.v
// Translation line store of the key cache
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_key_lines #(
    parameter LINES = 256
) (
    input wire clk,
    input wire rst,

    // line read, hit and word in the next cycle
    input  wire                      read_valid,
    input  wire [`DN_KEY_LINE_W-1:0] read_line,
    input  wire [               3:0] read_word,
    input  wire                      read_ahead,
    output wire                      read_hit,
    output wire [              63:0] read_data,
    output wire [              15:0] read_valid_bits,

    // fill install, its way chosen here and written in the next cycle, in
    // which the caller holds its reads
    input  wire                      install_valid,
    input  wire [`DN_KEY_LINE_W-1:0] install_line,
    input  wire [    `DN_DATA_W-1:0] install_data,
    input  wire                      install_ahead,
    output wire                      write_busy,

    // invalidate: lines of a range compared, then dropped
    input wire        compare,
    input wire        clear,
    input wire        range_all,
    input wire [27:0] range_first,
    input wire [27:0] range_last
);

  localparam WAYS = `DN_KEY_WAYS;
  localparam WAY_W = 2;
  localparam SETS = LINES / WAYS;
  localparam SET_W = `DN_KEY_SET_W;
  localparam TAG_W = `DN_KEY_LINE_TAG_W;
  localparam LINE_W = `DN_KEY_LINE_W;
  localparam AGES_W = WAYS * WAY_W;
  localparam [WAY_W-1:0] OLDEST = 2'd3;

  // ==========================================================================
  // Set index
  // ==========================================================================
  // The low six line bits are folded with the next six, so the streams of
  // regions that are a multiple of 64 lines apart spread over the sets instead
  // of meeting in one. The tag keeps every bit above the set.
  function [SET_W-1:0] set_of;
    input [2*SET_W-1:0] low_bits;
    begin
      set_of = low_bits[SET_W-1:0] ^ low_bits[2*SET_W-1:SET_W];
    end
  endfunction

  // Order of use in a set, age 0 for the most recent way. The four ages of a
  // set always hold the values 0 to 3 once each.
  function [AGES_W-1:0] use_way;
    input [AGES_W-1:0] ages;
    input [WAY_W-1:0] used;
    integer v;
    begin
      use_way = ages;
      for (v = 0; v < WAYS; v = v + 1) begin
        if (v[WAY_W-1:0] == used) begin
          use_way[v*WAY_W+:WAY_W] = {WAY_W{1'b0}};
        end else if (ages[v*WAY_W+:WAY_W] < ages[used*WAY_W+:WAY_W]) begin
          use_way[v*WAY_W+:WAY_W] = ages[v*WAY_W+:WAY_W] + 1'b1;
        end else begin
          use_way[v*WAY_W+:WAY_W] = ages[v*WAY_W+:WAY_W];
        end
      end
    end
  endfunction

  // The way made the oldest, the ways that were older moving up by one.
  function [AGES_W-1:0] drop_way;
    input [AGES_W-1:0] ages;
    input [WAY_W-1:0] used;
    integer v;
    begin
      drop_way = ages;
      for (v = 0; v < WAYS; v = v + 1) begin
        if (v[WAY_W-1:0] == used) begin
          drop_way[v*WAY_W+:WAY_W] = OLDEST;
        end else if (ages[v*WAY_W+:WAY_W] > ages[used*WAY_W+:WAY_W]) begin
          drop_way[v*WAY_W+:WAY_W] = ages[v*WAY_W+:WAY_W] - 1'b1;
        end else begin
          drop_way[v*WAY_W+:WAY_W] = ages[v*WAY_W+:WAY_W];
        end
      end
    end
  endfunction

  // a written way's order of use
  function [AGES_W-1:0] write_way;
    input [AGES_W-1:0] ages;
    input [WAY_W-1:0] used;
    input ahead;
    begin
      write_way = ahead ? drop_way(ages, used) : use_way(ages, used);
    end
  endfunction

  wire    [      SET_W-1:0] read_set = set_of(read_line[2*SET_W-1:0]);
  wire    [      TAG_W-1:0] read_tag = read_line[LINE_W-1:SET_W];
  wire    [      SET_W-1:0] install_set = set_of(install_line[2*SET_W-1:0]);
  wire    [      TAG_W-1:0] install_tag = install_line[LINE_W-1:SET_W];

  // ==========================================================================
  // Line state in flops
  // ==========================================================================
  // Line l of the flops is way l mod 4 of set l / 4.
  reg     [LINES*TAG_W-1:0] tag_bits_reg;
  reg     [      LINES-1:0] valid_reg;
  reg     [SETS*AGES_W-1:0] ages_reg;
  reg     [      LINES-1:0] line_hit;
  reg     [      LINES-1:0] hit_reg;
  reg     [     LINE_W-1:0] line_number;
  reg     [      SET_W-1:0] line_set;
  integer                   line;

  // hit of the last line compare, applied to its set's ages
  reg                       used_valid_reg;
  reg     [      SET_W-1:0] used_set_reg;
  reg     [      WAY_W-1:0] used_way_reg;

  // install whose way is chosen, written in this cycle
  reg                       write_valid_reg;
  reg     [      SET_W-1:0] write_set_reg;
  reg     [      WAY_W-1:0] write_way_reg;
  reg     [      TAG_W-1:0] write_tag_reg;
  reg                       write_ahead_reg;
  reg     [ `DN_DATA_W-1:0] write_data_reg;

  assign write_busy = write_valid_reg;

  always @(posedge clk) begin
    if (write_valid_reg) begin
      tag_bits_reg[{write_set_reg, write_way_reg}*TAG_W+:TAG_W] <= write_tag_reg;
    end
  end

  // invalidate compare, line number rebuilt from tag and set
  always @* begin
    for (line = 0; line < LINES; line = line + 1) begin
      line_set = line[WAY_W+:SET_W] ^ tag_bits_reg[line*TAG_W+:SET_W];
      line_number = {tag_bits_reg[line*TAG_W+:TAG_W], line_set};
      line_hit[line] = range_all || (line_number >= range_first && line_number <= range_last);
    end
  end

  always @(posedge clk) begin
    if (compare) begin
      hit_reg <= line_hit;
    end
  end

  // The miss table keeps every line read before an invalidate out of the
  // installs, so an install here is always current and wins over a clear.
  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= {LINES{1'b0}};
    end else begin
      if (clear) begin
        valid_reg <= valid_reg & ~hit_reg;
      end
      if (write_valid_reg) begin
        valid_reg[{write_set_reg, write_way_reg}] <= 1'b1;
      end
    end
  end

  // A hit makes its way the most recent one cycle after the compare, and a
  // write makes its own way the most recent after that. A line read ahead of
  // its packets by a whole-WQE check is written as the oldest way and its
  // hits leave the order alone, so it never pushes out a line in use.
  reg     [SETS*AGES_W-1:0] ages_next;
  reg     [     AGES_W-1:0] set_ages;
  integer                   set;
  integer                   age_way;

  always @* begin
    for (set = 0; set < SETS; set = set + 1) begin
      set_ages = ages_reg[set*AGES_W+:AGES_W];
      if (used_valid_reg && used_set_reg == set[SET_W-1:0]) begin
        set_ages = use_way(set_ages, used_way_reg);
      end
      if (write_valid_reg && write_set_reg == set[SET_W-1:0]) begin
        set_ages = write_way(set_ages, write_way_reg, write_ahead_reg);
      end
      ages_next[set*AGES_W+:AGES_W] = set_ages;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      for (age_way = 0; age_way < LINES; age_way = age_way + 1) begin
        ages_reg[age_way*WAY_W+:WAY_W] <= age_way[WAY_W-1:0];
      end
    end else begin
      ages_reg <= ages_next;
    end
  end

  // ==========================================================================
  // Way choice
  // ==========================================================================
  // An install takes the way that already holds its line, which a second read
  // of a line with an invalid word makes, or else the first invalid way, or
  // else the oldest. The way is chosen in the install cycle and written in
  // the next, so the flops of the set are seen with the hit and the write of
  // this cycle applied, and the install never takes the way just used or
  // just written.
  wire install_after_use = used_valid_reg & (used_set_reg == install_set);
  wire install_after_write = write_valid_reg & (write_set_reg == install_set);
  wire [AGES_W-1:0] install_ages_held = ages_reg[install_set*AGES_W+:AGES_W];
  wire [AGES_W-1:0] install_ages_used = install_after_use ? use_way(
      install_ages_held, used_way_reg
  ) : install_ages_held;
  wire [AGES_W-1:0] install_ages = install_after_write ? write_way(
      install_ages_used, write_way_reg, write_ahead_reg
  ) : install_ages_used;
  wire [WAYS-1:0] install_ways_held = valid_reg[install_set*WAYS+:WAYS];
  wire [WAYS*TAG_W-1:0] install_tags_held = tag_bits_reg[install_set*WAYS*TAG_W+:WAYS*TAG_W];
  reg [WAYS-1:0] install_ways_valid;
  reg [WAYS*TAG_W-1:0] install_ways_tag;
  reg [WAY_W-1:0] match_way;
  reg match_found;
  reg [WAY_W-1:0] empty_way;
  reg empty_found;
  reg [WAY_W-1:0] oldest_way;
  wire [WAY_W-1:0] install_way;
  integer way;

  always @* begin
    install_ways_valid = install_ways_held;
    install_ways_tag   = install_tags_held;
    if (install_after_write) begin
      install_ways_valid[write_way_reg] = 1'b1;
      install_ways_tag[write_way_reg*TAG_W+:TAG_W] = write_tag_reg;
    end
  end

  always @* begin
    match_way   = {WAY_W{1'b0}};
    match_found = 1'b0;
    empty_way   = {WAY_W{1'b0}};
    empty_found = 1'b0;
    oldest_way  = {WAY_W{1'b0}};
    for (way = WAYS - 1; way >= 0; way = way - 1) begin
      if (install_ways_valid[way] && install_ways_tag[way*TAG_W+:TAG_W] == install_tag) begin
        match_way   = way[WAY_W-1:0];
        match_found = 1'b1;
      end
      if (!install_ways_valid[way]) begin
        empty_way   = way[WAY_W-1:0];
        empty_found = 1'b1;
      end
      if (install_ages[way*WAY_W+:WAY_W] == OLDEST) begin
        oldest_way = way[WAY_W-1:0];
      end
    end
  end

  assign install_way = match_found ? match_way : (empty_found ? empty_way : oldest_way);

  always @(posedge clk) begin
    if (rst) begin
      write_valid_reg <= 1'b0;
    end else begin
      write_valid_reg <= install_valid;
    end
  end

  always @(posedge clk) begin
    if (install_valid) begin
      write_set_reg  <= install_set;
      write_way_reg  <= install_way;
      write_tag_reg  <= install_tag;
      write_ahead_reg <= install_ahead;
      write_data_reg <= install_data;
    end
  end

  // ==========================================================================
  // Line data, one RAM per way
  // ==========================================================================
  reg                   read_valid_reg;
  reg                   read_ahead_reg;
  reg  [     TAG_W-1:0] read_tag_reg;
  reg  [           3:0] read_word_reg;
  reg  [     SET_W-1:0] read_set_reg;
  reg  [      WAYS-1:0] read_ways_valid_reg;
  reg  [WAYS*TAG_W-1:0] read_ways_tag_reg;
  wire [      WAYS-1:0] way_hit;
  wire [   WAYS*64-1:0] way_word;
  wire [   WAYS*16-1:0] way_valid_bits;
  wire [`DN_DATA_W-1:0] way_rdata           [0:WAYS-1];

  always @(posedge clk) begin
    if (rst) begin
      read_valid_reg <= 1'b0;
    end else begin
      read_valid_reg <= read_valid;
    end
  end

  always @(posedge clk) begin
    if (read_valid) begin
      read_tag_reg        <= read_tag;
      read_ahead_reg      <= read_ahead;
      read_word_reg       <= read_word;
      read_set_reg        <= read_set;
      read_ways_valid_reg <= valid_reg[read_set*WAYS+:WAYS];
      read_ways_tag_reg   <= tag_bits_reg[read_set*WAYS*TAG_W+:WAYS*TAG_W];
    end
  end

  genvar g;
  genvar entry;
  generate
    for (g = 0; g < WAYS; g = g + 1) begin : g_way
      assign way_hit[g] = read_valid_reg & read_ways_valid_reg[g] &
          (read_ways_tag_reg[g*TAG_W+:TAG_W] == read_tag_reg);
      assign way_word[g*64+:64] = way_rdata[g][read_word_reg*64+:64];

      for (entry = 0; entry < 16; entry = entry + 1) begin : g_entry
        assign way_valid_bits[g*16+entry] = way_rdata[g][entry*64+`DN_MTT_VALID];
      end

      dn_ram_sp #(
          .DEPTH(SETS),
          .WIDTH(`DN_DATA_W)
      ) u_data_ram (
          .clk  (clk),
          .en   ((read_valid | write_valid_reg) & ~rst),
          .we   (write_valid_reg & (write_way_reg == g)),
          .addr (write_valid_reg ? write_set_reg : read_set),
          .wdata(write_data_reg),
          .rdata(way_rdata[g])
      );
    end
  endgenerate

  // one way at most holds a line
  reg     [     63:0] hit_word;
  reg     [     15:0] hit_valid_bits;
  reg     [WAY_W-1:0] hit_way;
  integer             hit_index;

  always @* begin
    hit_word       = 64'd0;
    hit_valid_bits = 16'd0;
    hit_way        = {WAY_W{1'b0}};
    for (hit_index = 0; hit_index < WAYS; hit_index = hit_index + 1) begin
      if (way_hit[hit_index]) begin
        hit_word       = hit_word | way_word[hit_index*64+:64];
        hit_valid_bits = hit_valid_bits | way_valid_bits[hit_index*16+:16];
        hit_way        = hit_way | hit_index[WAY_W-1:0];
      end
    end
  end

  assign read_hit        = |way_hit;
  assign read_data       = hit_word;
  assign read_valid_bits = hit_valid_bits;

  always @(posedge clk) begin
    if (rst) begin
      used_valid_reg <= 1'b0;
    end else begin
      used_valid_reg <= read_hit & ~read_ahead_reg;
    end
  end

  always @(posedge clk) begin
    used_set_reg <= read_set_reg;
    used_way_reg <= hit_way;
  end

endmodule
