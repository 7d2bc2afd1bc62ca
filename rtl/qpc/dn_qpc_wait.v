// ----------------------------------------------------------------------------
// dn_qpc_wait.v
// Parked context requests awaiting a fill or resources
// ----------------------------------------------------------------------------
module dn_qpc_wait #(
    parameter ENTRIES = 16,
    parameter INDEX_W = 4,
    parameter REQ_W   = 29
) (
    input  wire               clk,
    input  wire               rst,
    // park or re-park from the tag stage
    input  wire               park_valid,
    input  wire               park_replay,
    input  wire [INDEX_W-1:0] park_replay_index,
    input  wire [  REQ_W-1:0] park_req,
    input  wire               park_on_mshr,
    input  wire [        2:0] park_mshr,
    input  wire               park_wake,
    // replay resolved
    input  wire               release_valid,
    input  wire [INDEX_W-1:0] release_index,
    // wakeups
    input  wire               wake_mshr_valid,
    input  wire [        2:0] wake_mshr,
    input  wire               wake_resource,
    // replay toward the tag stage
    output wire               replay_valid,
    output wire [INDEX_W-1:0] replay_index,
    output wire [  REQ_W-1:0] replay_req,
    input  wire               replay_take,
    // room for new requests
    output wire               room
);

  // ==========================================================================
  // Entry state
  // ==========================================================================
  reg     [ENTRIES-1:0] busy_reg;
  reg     [ENTRIES-1:0] ready_reg;
  reg     [ENTRIES-1:0] on_mshr_reg;
  reg     [ENTRIES-1:0] flight_reg;
  reg     [  REQ_W-1:0] req_reg     [0:ENTRIES-1];
  reg     [        2:0] mshr_reg    [0:ENTRIES-1];

  // ==========================================================================
  // Free entry and replay pick
  // ==========================================================================
  reg     [INDEX_W-1:0] free_index;
  reg     [INDEX_W-1:0] ready_index;
  reg     [  INDEX_W:0] free_count;
  integer               i;

  always @(*) begin
    free_index  = {INDEX_W{1'b0}};
    ready_index = {INDEX_W{1'b0}};
    free_count  = {(INDEX_W + 1) {1'b0}};
    for (i = ENTRIES - 1; i >= 0; i = i - 1) begin
      if (!busy_reg[i]) free_index = i[INDEX_W-1:0];
      if (ready_reg[i]) ready_index = i[INDEX_W-1:0];
    end
    for (i = 0; i < ENTRIES; i = i + 1) begin
      free_count = free_count + {{INDEX_W{1'b0}}, !busy_reg[i]};
    end
  end

  assign replay_valid = |ready_reg;
  assign replay_index = ready_index;
  assign replay_req   = req_reg[ready_index];

  // One entry is kept back for a new request already in the tag stage.
  assign room         = free_count >= 2;

  // ==========================================================================
  // Entry update
  // ==========================================================================
  wire [INDEX_W-1:0] park_index = park_replay ? park_replay_index : free_index;

  always @(posedge clk) begin
    if (rst) begin
      busy_reg    <= {ENTRIES{1'b0}};
      ready_reg   <= {ENTRIES{1'b0}};
      on_mshr_reg <= {ENTRIES{1'b0}};
      flight_reg  <= {ENTRIES{1'b0}};
    end else begin
      for (i = 0; i < ENTRIES; i = i + 1) begin
        if (busy_reg[i] && !ready_reg[i] && !flight_reg[i] &&
            ((on_mshr_reg[i] && wake_mshr_valid && mshr_reg[i] == wake_mshr) ||
             (!on_mshr_reg[i] && wake_resource))) begin
          ready_reg[i] <= 1'b1;
        end
      end

      if (replay_take) begin
        ready_reg[ready_index]  <= 1'b0;
        flight_reg[ready_index] <= 1'b1;
      end

      if (release_valid) begin
        busy_reg[release_index]   <= 1'b0;
        ready_reg[release_index]  <= 1'b0;
        flight_reg[release_index] <= 1'b0;
      end

      if (park_valid) begin
        busy_reg[park_index]    <= 1'b1;
        ready_reg[park_index]   <= park_wake;
        flight_reg[park_index]  <= 1'b0;
        on_mshr_reg[park_index] <= park_on_mshr;
        mshr_reg[park_index]    <= park_mshr;
        req_reg[park_index]     <= park_req;
      end
    end
  end

endmodule
