// ----------------------------------------------------------------------------
// dn_key_cmd.v
// Key invalidate command sequence
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_key_cmd (
    input wire clk,
    input wire rst,

    // command broadcast and completion
    input  wire                 s_cmd_valid,
    // the key command takes one argument
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`DN_CMD_W-1:0] s_cmd_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output reg                  cmd_done,
    output reg  [          7:0] cmd_status,

    // key entry of the named key, read in the mark cycle
    input wire                 entry_read,
    input wire                 entry_cached,
    // only the translation base, length and page size are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`DN_MPT_W-1:0] entry,
    /* verilator lint_on UNUSEDSIGNAL */

    // invalidate steps toward the caches
    output wire        busy,
    output wire        mark,
    output wire        compare,
    output wire        clear,
    output reg  [23:0] key_index,
    output reg         range_all,
    output reg  [27:0] range_first,
    output reg  [27:0] range_last
);

  // ==========================================================================
  // States
  // ==========================================================================
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_MARK = 3'd1;
  localparam [2:0] ST_ENTRY = 3'd2;
  localparam [2:0] ST_PAGES = 3'd3;
  localparam [2:0] ST_COUNT = 3'd4;
  localparam [2:0] ST_LINES = 3'd5;
  localparam [2:0] ST_COMPARE = 3'd6;
  localparam [2:0] ST_CLEAR = 3'd7;

  reg  [             2:0] state_reg;
  wire [`DN_CMD_OP_W-1:0] cmd_op = s_cmd_data[`DN_CMD_OP];
  wire [            31:0] cmd_arg0 = s_cmd_data[`DN_CMD_ARG0];

  assign busy    = (state_reg != ST_IDLE);
  assign mark    = (state_reg == ST_MARK);
  assign compare = (state_reg == ST_COMPARE);
  assign clear   = (state_reg == ST_CLEAR);

  // ==========================================================================
  // Sequence
  // ==========================================================================
  // Other commands complete at once. An invalidate marks the reads in flight
  // and reads the key's entry, works out the translation lines of the key
  // over four cycles, compares every line tag and then clears the matches
  // and the entry, then completes.
  always @(posedge clk) begin
    if (rst) begin
      state_reg  <= ST_IDLE;
      cmd_done   <= 1'b0;
      cmd_status <= `DN_CMDS_OK;
    end else begin
      cmd_done <= 1'b0;
      case (state_reg)
        ST_IDLE: begin
          if (s_cmd_valid) begin
            if (cmd_op != `DN_CMD_KEY_INVALIDATE) begin
              cmd_done   <= 1'b1;
              cmd_status <= `DN_CMDS_OK;
            end else if (cmd_arg0[31:24] != 8'd0) begin
              cmd_done   <= 1'b1;
              cmd_status <= `DN_CMDS_BAD_ARG;
            end else begin
              state_reg <= ST_MARK;
            end
          end
        end
        ST_MARK:    state_reg <= ST_ENTRY;
        ST_ENTRY:   state_reg <= ST_PAGES;
        ST_PAGES:   state_reg <= ST_COUNT;
        ST_COUNT:   state_reg <= ST_LINES;
        ST_LINES:   state_reg <= ST_COMPARE;
        ST_COMPARE: state_reg <= ST_CLEAR;
        default: begin
          state_reg  <= ST_IDLE;
          cmd_done   <= 1'b1;
          cmd_status <= `DN_CMDS_OK;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (s_cmd_valid && state_reg == ST_IDLE) begin
      key_index <= cmd_arg0[23:0];
    end
  end

  // ==========================================================================
  // Translation lines of the key
  // ==========================================================================
  // Entry i maps page i counted from the page of the base address, so the
  // key uses entries from its translation base up to the page of its last
  // byte, and a line holds 16 entries. Without its entry in the cache, or
  // with a range past the 32-bit entry index, every line is cleared.
  reg entry_known_reg;
  reg [63:0] entry_va_reg;
  reg [63:0] entry_last_reg;
  reg entry_empty_reg;
  reg entry_page_2m_reg;
  reg [31:0] entry_base_reg;
  reg end_known_reg;
  // the offset of the last byte inside its page is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  reg [64:0] end_va_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg pages_known_reg;
  reg [31:0] pages_extra_reg;

  // the offsets inside a page and the entries inside a line are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire [64:0] end_va = {1'b0, entry_va_reg} + {1'b0, entry_last_reg};
  wire [63:0] end_page = entry_page_2m_reg ? {21'd0, end_va_reg[63:21]} :
      {12'd0, end_va_reg[63:12]};
  wire [63:0] first_page = entry_page_2m_reg ? {21'd0, entry_va_reg[63:21]} :
      {12'd0, entry_va_reg[63:12]};
  wire [63:0] page_count = end_page - first_page;
  wire [32:0] last_entry = {1'b0, entry_base_reg} + {1'b0, pages_extra_reg};
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (state_reg == ST_MARK) begin
      entry_known_reg <= 1'b0;
    end else if (state_reg == ST_ENTRY) begin
      entry_known_reg <= entry_read & entry_cached;
    end
    if (state_reg == ST_ENTRY) begin
      entry_va_reg      <= entry[`DN_MPT_BASE_VA];
      entry_last_reg    <= entry[`DN_MPT_LENGTH] - 64'd1;
      entry_empty_reg   <= entry[`DN_MPT_LENGTH] == 64'd0;
      entry_page_2m_reg <= entry[`DN_MPT_PAGE_2M];
      entry_base_reg    <= entry[`DN_MPT_MTT_BASE];
    end
    if (state_reg == ST_PAGES) begin
      end_known_reg <= entry_known_reg && !entry_empty_reg;
      end_va_reg    <= end_va;
    end
    if (state_reg == ST_COUNT) begin
      pages_known_reg <= end_known_reg && !end_va_reg[64] && (page_count[63:32] == 32'd0);
      pages_extra_reg <= page_count[31:0];
    end
    if (state_reg == ST_LINES) begin
      range_all   <= ~pages_known_reg | last_entry[32];
      range_first <= entry_base_reg[31:4];
      range_last  <= last_entry[31:4];
    end
  end

endmodule
