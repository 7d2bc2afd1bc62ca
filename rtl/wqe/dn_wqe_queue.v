// ----------------------------------------------------------------------------
// dn_wqe_queue.v
// Small FIFO taking two entries a cycle
// ----------------------------------------------------------------------------
module dn_wqe_queue #(
    parameter WIDTH   = 16,
    parameter DEPTH   = 8,
    parameter INDEX_W = 3
) (
    input  wire             clk,
    input  wire             rst,
    input  wire             first_valid,
    input  wire [WIDTH-1:0] first_data,
    input  wire             second_valid,
    input  wire [WIDTH-1:0] second_data,
    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data,
    output reg  [INDEX_W:0] count
);

  reg [WIDTH-1:0] entry_reg[0:DEPTH-1];
  reg [INDEX_W-1:0] head_reg;
  reg [INDEX_W-1:0] tail_reg;

  wire pop = m_valid && m_ready;
  wire [INDEX_W-1:0] second_tail = first_valid ? tail_reg + 1'b1 : tail_reg;
  wire [INDEX_W:0] pushes = {{INDEX_W{1'b0}}, first_valid} + {{INDEX_W{1'b0}}, second_valid};

  assign m_valid = count != {(INDEX_W + 1) {1'b0}};
  assign m_data  = entry_reg[head_reg];

  always @(posedge clk) begin
    if (rst) begin
      head_reg <= {INDEX_W{1'b0}};
      tail_reg <= {INDEX_W{1'b0}};
      count    <= {(INDEX_W + 1) {1'b0}};
    end else begin
      if (pop) begin
        head_reg <= head_reg + 1'b1;
      end
      tail_reg <= tail_reg + pushes[INDEX_W-1:0];
      count    <= count + pushes - {{INDEX_W{1'b0}}, pop};
    end
  end

  always @(posedge clk) begin
    if (first_valid) begin
      entry_reg[tail_reg] <= first_data;
    end
    if (second_valid) begin
      entry_reg[second_tail] <= second_data;
    end
  end

endmodule
