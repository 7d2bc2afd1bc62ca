// ----------------------------------------------------------------------------
// dn_link.sv
// Impaired Ethernet link between two engines
// ----------------------------------------------------------------------------
module dn_link #(
  parameter int              DATA_BYTES = 128,
  parameter longint unsigned SEED       = 1
) (
  input  wire                     clk,
  input  wire                     rst,

  // A transmits
  input  wire                     s_axis_a_tvalid,
  output wire                     s_axis_a_tready,
  input  wire [DATA_BYTES*8-1:0]  s_axis_a_tdata,
  input  wire [  DATA_BYTES-1:0]  s_axis_a_tkeep,
  input  wire                     s_axis_a_tlast,

  // B receives
  output wire                     m_axis_b_tvalid,
  input  wire                     m_axis_b_tready,
  output wire [DATA_BYTES*8-1:0]  m_axis_b_tdata,
  output wire [  DATA_BYTES-1:0]  m_axis_b_tkeep,
  output wire                     m_axis_b_tlast,
  output wire                     m_axis_b_tuser,

  // B transmits
  input  wire                     s_axis_b_tvalid,
  output wire                     s_axis_b_tready,
  input  wire [DATA_BYTES*8-1:0]  s_axis_b_tdata,
  input  wire [  DATA_BYTES-1:0]  s_axis_b_tkeep,
  input  wire                     s_axis_b_tlast,

  // A receives
  output wire                     m_axis_a_tvalid,
  input  wire                     m_axis_a_tready,
  output wire [DATA_BYTES*8-1:0]  m_axis_a_tdata,
  output wire [  DATA_BYTES-1:0]  m_axis_a_tkeep,
  output wire                     m_axis_a_tlast,
  output wire                     m_axis_a_tuser
);

  dn_link_channel #(
    .DATA_BYTES (DATA_BYTES),
    .SEED       (SEED)
  ) a_to_b (
    .clk           (clk),
    .rst           (rst),
    .s_axis_tvalid (s_axis_a_tvalid),
    .s_axis_tready (s_axis_a_tready),
    .s_axis_tdata  (s_axis_a_tdata),
    .s_axis_tkeep  (s_axis_a_tkeep),
    .s_axis_tlast  (s_axis_a_tlast),
    .m_axis_tvalid (m_axis_b_tvalid),
    .m_axis_tready (m_axis_b_tready),
    .m_axis_tdata  (m_axis_b_tdata),
    .m_axis_tkeep  (m_axis_b_tkeep),
    .m_axis_tlast  (m_axis_b_tlast),
    .m_axis_tuser  (m_axis_b_tuser)
  );

  dn_link_channel #(
    .DATA_BYTES (DATA_BYTES),
    .SEED       (SEED + 100)
  ) b_to_a (
    .clk           (clk),
    .rst           (rst),
    .s_axis_tvalid (s_axis_b_tvalid),
    .s_axis_tready (s_axis_b_tready),
    .s_axis_tdata  (s_axis_b_tdata),
    .s_axis_tkeep  (s_axis_b_tkeep),
    .s_axis_tlast  (s_axis_b_tlast),
    .m_axis_tvalid (m_axis_a_tvalid),
    .m_axis_tready (m_axis_a_tready),
    .m_axis_tdata  (m_axis_a_tdata),
    .m_axis_tkeep  (m_axis_a_tkeep),
    .m_axis_tlast  (m_axis_a_tlast),
    .m_axis_tuser  (m_axis_a_tuser)
  );

  function automatic void set_lossless();
    a_to_b.set_lossless();
    b_to_a.set_lossless();
  endfunction

  function automatic void set_latency(int unsigned cycles);
    a_to_b.set_latency(cycles);
    b_to_a.set_latency(cycles);
  endfunction

  function automatic void set_impairments(int unsigned drop, int unsigned reorder,
                                          int unsigned duplicate, int unsigned corrupt);
    a_to_b.set_impairments(drop, reorder, duplicate, corrupt);
    b_to_a.set_impairments(drop, reorder, duplicate, corrupt);
  endfunction

  task automatic wait_idle();
    a_to_b.wait_idle();
    b_to_a.wait_idle();
  endtask

  function automatic void report();
    a_to_b.report("a_to_b");
    b_to_a.report("b_to_a");
  endfunction

endmodule
