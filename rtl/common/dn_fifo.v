// ----------------------------------------------------------------------------
// dn_fifo.v
// Synchronous FIFO with registered output
// ----------------------------------------------------------------------------
// DEPTH words are held in all, the output register included. s_ready is a
// register gated by rst, so it is low during reset and high in the first
// cycle after it.
module dn_fifo #(
    parameter WIDTH = 32,
    parameter DEPTH = 4
) (
    input  wire                        clk,
    input  wire                        rst,
    input  wire                        s_valid,
    output wire                        s_ready,
    input  wire [           WIDTH-1:0] s_data,
    output wire                        m_valid,
    input  wire                        m_ready,
    output wire [           WIDTH-1:0] m_data,
    output wire [clog2(DEPTH + 1)-1:0] count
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

  localparam CW = clog2(DEPTH + 1);

  // Storage of 4,096 bits or more goes to the RAM wrapper
  localparam USE_RAM = (DEPTH * WIDTH >= 4096);
  localparam [31:0] FULL_COUNT = $unsigned(DEPTH);

  // ==========================================================================
  // Occupancy and input handshake
  // ==========================================================================
  reg           s_ready_reg;
  reg  [CW-1:0] count_reg;
  wire [CW-1:0] count_next;
  wire          push;
  wire          pop;

  assign s_ready    = s_ready_reg & ~rst;
  assign push       = s_valid & s_ready;
  assign pop        = m_valid & m_ready;
  assign count_next = count_reg + {{(CW - 1) {1'b0}}, push} - {{(CW - 1) {1'b0}}, pop};

  always @(posedge clk) begin
    if (rst) begin
      count_reg   <= {CW{1'b0}};
      s_ready_reg <= 1'b1;
    end else begin
      count_reg   <= count_next;
      s_ready_reg <= (count_next != FULL_COUNT[CW-1:0]);
    end
  end

  assign count = count_reg;

  generate
    if (!USE_RAM) begin : g_flop
      // ======================================================================
      // Flop storage behind the output register
      // ======================================================================
      localparam MEM_DEPTH = DEPTH - 1;
      localparam PW = clog2(MEM_DEPTH);
      localparam [31:0] LAST_SLOT = $unsigned(MEM_DEPTH - 1);

      reg  [WIDTH-1:0] mem           [0:MEM_DEPTH-1];
      reg  [   PW-1:0] write_ptr_reg;
      reg  [   PW-1:0] read_ptr_reg;
      reg  [   CW-1:0] mem_count_reg;
      reg              out_valid_reg;
      reg  [WIDTH-1:0] out_data_reg;
      wire             out_load;
      wire             from_mem;
      wire             bypass;
      wire             mem_write;

      // The output register loads from the array while it holds words, and
      // straight from the input when it is empty.
      assign out_load  = ~out_valid_reg | m_ready;
      assign from_mem  = out_load & (mem_count_reg != {CW{1'b0}});
      assign bypass    = out_load & (mem_count_reg == {CW{1'b0}}) & push;
      assign mem_write = push & ~bypass;

      always @(posedge clk) begin
        if (rst) begin
          write_ptr_reg <= {PW{1'b0}};
          read_ptr_reg  <= {PW{1'b0}};
          mem_count_reg <= {CW{1'b0}};
          out_valid_reg <= 1'b0;
        end else begin
          if (mem_write) begin
            write_ptr_reg <= (write_ptr_reg == LAST_SLOT[PW-1:0]) ? {PW{1'b0}} :
                write_ptr_reg + 1'b1;
          end
          if (from_mem) begin
            read_ptr_reg <= (read_ptr_reg == LAST_SLOT[PW-1:0]) ? {PW{1'b0}} : read_ptr_reg + 1'b1;
          end
          mem_count_reg <= mem_count_reg + {{(CW - 1) {1'b0}}, mem_write} -
              {{(CW - 1) {1'b0}}, from_mem};
          if (out_load) begin
            out_valid_reg <= from_mem | bypass;
          end
        end
      end

      always @(posedge clk) begin
        if (mem_write) begin
          mem[write_ptr_reg] <= s_data;
        end
      end

      // A depth that is not a power of two is read through an AND-OR mux,
      // so no read can pass the end of the array
      reg [WIDTH-1:0] mem_word;

      if (MEM_DEPTH == (1 << PW)) begin : g_direct
        always @* begin
          mem_word = mem[read_ptr_reg];
        end
      end else begin : g_mux
        integer i;
        always @* begin
          mem_word = {WIDTH{1'b0}};
          for (i = 0; i < MEM_DEPTH; i = i + 1) begin
            mem_word = mem_word | (mem[i] & {WIDTH{read_ptr_reg == i[PW-1:0]}});
          end
        end
      end

      always @(posedge clk) begin
        if (from_mem) begin
          out_data_reg <= mem_word;
        end else if (bypass) begin
          out_data_reg <= s_data;
        end
      end

      assign m_valid = out_valid_reg;
      assign m_data  = out_data_reg;
    end else begin : g_ram
      // ======================================================================
      // RAM storage with a two-word output stage
      // ======================================================================
      // Every word passes through the RAM. A read is issued only while the
      // output stage has room for it counting the read in flight, and the
      // pop of this cycle counts as room so that one word moves each cycle.
      localparam PW = clog2(DEPTH);
      localparam [31:0] LAST_SLOT = $unsigned(DEPTH - 1);

      reg  [   PW-1:0] write_ptr_reg;
      reg  [   PW-1:0] read_ptr_reg;
      reg  [   CW-1:0] ram_count_reg;
      reg              read_pending_reg;
      reg              head_valid_reg;
      reg  [WIDTH-1:0] head_data_reg;
      reg              spare_valid_reg;
      reg  [WIDTH-1:0] spare_data_reg;
      wire [WIDTH-1:0] ram_rd_data;
      wire [      1:0] stage_count;
      wire             ram_read;
      wire             head_free;

      assign stage_count = {1'b0, head_valid_reg} + {1'b0, spare_valid_reg} +
          {1'b0, read_pending_reg};
      assign ram_read = (ram_count_reg != {CW{1'b0}}) &&
          ((stage_count < 2'd2) || (stage_count == 2'd2 && pop));
      assign head_free = ~head_valid_reg | m_ready;

      dn_ram_1r1w #(
          .DEPTH(DEPTH),
          .WIDTH(WIDTH)
      ) u_ram (
          .clk    (clk),
          .wr_en  (push),
          .wr_addr(write_ptr_reg),
          .wr_data(s_data),
          .rd_en  (ram_read),
          .rd_addr(read_ptr_reg),
          .rd_data(ram_rd_data)
      );

      always @(posedge clk) begin
        if (rst) begin
          write_ptr_reg    <= {PW{1'b0}};
          read_ptr_reg     <= {PW{1'b0}};
          ram_count_reg    <= {CW{1'b0}};
          read_pending_reg <= 1'b0;
          head_valid_reg   <= 1'b0;
          spare_valid_reg  <= 1'b0;
        end else begin
          if (push) begin
            write_ptr_reg <= (write_ptr_reg == LAST_SLOT[PW-1:0]) ? {PW{1'b0}} :
                write_ptr_reg + 1'b1;
          end
          if (ram_read) begin
            read_ptr_reg <= (read_ptr_reg == LAST_SLOT[PW-1:0]) ? {PW{1'b0}} : read_ptr_reg + 1'b1;
          end
          ram_count_reg <= ram_count_reg + {{(CW - 1) {1'b0}}, push} -
              {{(CW - 1) {1'b0}}, ram_read};
          read_pending_reg <= ram_read;

          // Head is older than spare, which is older than the arriving word
          if (head_free) begin
            head_valid_reg  <= spare_valid_reg | read_pending_reg;
            spare_valid_reg <= spare_valid_reg & read_pending_reg;
          end else if (read_pending_reg) begin
            spare_valid_reg <= 1'b1;
          end
        end
      end

      always @(posedge clk) begin
        if (head_free) begin
          if (spare_valid_reg) begin
            head_data_reg  <= spare_data_reg;
            spare_data_reg <= ram_rd_data;
          end else begin
            head_data_reg <= ram_rd_data;
          end
        end else if (read_pending_reg) begin
          spare_data_reg <= ram_rd_data;
        end
      end

      assign m_valid = head_valid_reg;
      assign m_data  = head_data_reg;
    end
  endgenerate

endmodule
