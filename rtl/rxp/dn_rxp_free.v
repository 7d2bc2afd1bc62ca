// ----------------------------------------------------------------------------
// dn_rxp_free.v
// RX packet release, cell chain walk and unpin
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_rxp_free (
    input wire clk,
    input wire rst,

    // cell chain and count of a stored frame
    input wire                     s_link_valid,
    input wire [`DN_RX_CELL_W-1:0] s_link_cell,
    input wire [`DN_RX_CELL_W-1:0] s_link_next,
    input wire                     s_list_valid,
    input wire [ `DN_RX_PID_W-1:0] s_list_pid,
    input wire [              4:0] s_list_count,

    // frame dropped before commit
    input wire                    s_drop_valid,
    input wire [`DN_RX_PID_W-1:0] s_drop_pid,

    // packet record from the commit stage
    input wire                    s_note_valid,
    input wire [`DN_RX_PID_W-1:0] s_note_pid,
    input wire                    s_note_drop,
    input wire                    s_note_unpin,
    input wire [ `DN_CSLOT_W-1:0] s_note_cslot,

    // response dropped at the head of the response queue
    input wire                    s_rspdrop_valid,
    input wire [`DN_RX_PID_W-1:0] s_rspdrop_pid,

    // pin of a QP error notice, released by the commit stage
    input wire                   s_release_valid,
    input wire [`DN_CSLOT_W-1:0] s_release_cslot,

    // packets released by their consumers
    input wire                    s_rxdone_resp_valid,
    input wire [`DN_RX_PID_W-1:0] s_rxdone_resp_data,
    input wire                    s_rxdone_rel_valid,
    input wire [`DN_RX_PID_W-1:0] s_rxdone_rel_data,

    // cell return
    output reg                     free_valid,
    output reg [`DN_RX_CELL_W-1:0] free_cell,

    // short pin release
    output reg                   m_xunpin_valid,
    output reg [`DN_UNPIN_W-1:0] m_xunpin_data
);

  // ==========================================================================
  // Per-packet and per-cell tables
  // ==========================================================================
  reg [`DN_RX_CELL_W-1:0] next_reg    [0:`DN_RX_CELLS-1];
  reg [              4:0] count_reg   [0:`DN_RX_CELLS-1];
  reg [  `DN_CSLOT_W-1:0] cslot_reg   [0:`DN_RX_CELLS-1];
  reg [ `DN_RX_CELLS-1:0] unpin_reg;
  reg [ `DN_RX_CELLS-1:0] pending_reg;


  always @(posedge clk) begin
    if (s_link_valid) begin
      next_reg[s_link_cell] <= s_link_next;
    end
    if (s_list_valid) begin
      count_reg[s_list_pid] <= s_list_count;
    end
    if (s_note_valid) begin
      cslot_reg[s_note_pid] <= s_note_cslot;
    end
  end

  // ==========================================================================
  // Release walk
  // ==========================================================================
  reg busy_reg;
  reg [`DN_RX_CELL_W-1:0] cell_reg;
  reg [4:0] left_reg;

  localparam GROUP_W = 4;
  localparam GROUP = 1 << GROUP_W;
  localparam GROUPS = `DN_RX_CELLS / GROUP;

  reg [GROUPS-1:0] group_any;
  reg [GROUP_W-1:0] group_first[0:GROUPS-1];
  reg found;
  reg [`DN_RX_PID_W-GROUP_W-1:0] found_group;
  reg [`DN_RX_PID_W-1:0] found_pid;
  reg pick_valid_reg;
  reg [`DN_RX_PID_W-1:0] pick_pid_reg;
  wire start;
  integer i;
  integer g;
  integer h;

  // The search over the pending packets is registered, and the packet picked
  // in the cycle before is left out of it, because if it starts now its
  // pending bit clears only at the end of the cycle. A pick that cannot start
  // is found again a cycle later.
  wire [`DN_RX_CELLS-1:0] search = pending_reg &
                                   ~({`DN_RX_CELLS{pick_valid_reg}} &
                                     ({{(`DN_RX_CELLS - 1) {1'b0}}, 1'b1} << pick_pid_reg));

  // Lowest pending packet, found in groups of 16 to keep the encoder shallow
  always @* begin
    for (g = 0; g < GROUPS; g = g + 1) begin
      group_any[g]   = |search[g*GROUP+:GROUP];
      group_first[g] = {GROUP_W{1'b0}};
      for (i = GROUP - 1; i >= 0; i = i - 1) begin
        if (search[g*GROUP+i]) begin
          group_first[g] = i[GROUP_W-1:0];
        end
      end
    end
  end

  always @* begin
    found       = |group_any;
    found_group = {(`DN_RX_PID_W - GROUP_W) {1'b0}};
    for (h = GROUPS - 1; h >= 0; h = h - 1) begin
      if (group_any[h]) begin
        found_group = h[`DN_RX_PID_W-GROUP_W-1:0];
      end
    end
    found_pid = {found_group, group_first[found_group]};
  end

  always @(posedge clk) begin
    if (rst) begin
      pick_valid_reg <= 1'b0;
    end else begin
      pick_valid_reg <= found;
    end
    pick_pid_reg <= found_pid;
  end

  // A notice's release takes the unpin port, so no packet starts in its cycle
  assign start = ~busy_reg & pick_valid_reg & ~s_release_valid;

  always @(posedge clk) begin
    if (rst) begin
      unpin_reg   <= {`DN_RX_CELLS{1'b0}};
      pending_reg <= {`DN_RX_CELLS{1'b0}};
    end else begin
      if (start) begin
        pending_reg[pick_pid_reg] <= 1'b0;
      end
      if (s_drop_valid) begin
        pending_reg[s_drop_pid] <= 1'b1;
        unpin_reg[s_drop_pid]   <= 1'b0;
      end
      if (s_note_valid) begin
        pending_reg[s_note_pid] <= s_note_drop;
        unpin_reg[s_note_pid]   <= s_note_unpin;
      end
      if (s_rspdrop_valid) begin
        pending_reg[s_rspdrop_pid] <= 1'b1;
      end
      if (s_rxdone_resp_valid) begin
        pending_reg[s_rxdone_resp_data] <= 1'b1;
      end
      if (s_rxdone_rel_valid) begin
        pending_reg[s_rxdone_rel_data] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      busy_reg       <= 1'b0;
      free_valid     <= 1'b0;
      m_xunpin_valid <= 1'b0;
    end else begin
      free_valid     <= start | busy_reg;
      m_xunpin_valid <= (start & unpin_reg[pick_pid_reg]) | s_release_valid;
      if (start) begin
        busy_reg <= count_reg[pick_pid_reg] > 5'd1;
      end else if (busy_reg) begin
        busy_reg <= left_reg > 5'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      free_cell <= pick_pid_reg;
      cell_reg  <= next_reg[pick_pid_reg];
      left_reg  <= count_reg[pick_pid_reg] - 5'd1;
    end else if (busy_reg) begin
      free_cell <= cell_reg;
      cell_reg  <= next_reg[cell_reg];
      left_reg  <= left_reg - 5'd1;
    end
    if (s_release_valid) begin
      m_xunpin_data <= {`DN_PIN_SHORT, s_release_cslot};
    end else if (start) begin
      m_xunpin_data <= {`DN_PIN_SHORT, cslot_reg[pick_pid_reg]};
    end
  end

endmodule
