// Sequencer long context binding table
`include "isk_defs.vh"

module isk_seq_bind #(
    parameter integer SLOTS = `ISK_SLOTS
) (
    input wire clk,
    input wire rst_n,

    // waiting LBINDs, one per job
    input wire [SLOTS-1:0] s_request,
    input wire [SLOTS-1:0] s_whole,

    // grant, one register per job, and the granted long context
    output wire [      SLOTS-1:0] grant,
    output wire [`ISK_LANE_W-1:0] grant_lane,
    output wire [`ISK_LCTX_W-1:0] grant_lctx,

    // release at job done
    input wire [            SLOTS-1:0] s_release,
    input wire [SLOTS*`ISK_LANE_W-1:0] s_release_lane,
    input wire [SLOTS*`ISK_LCTX_W-1:0] s_release_lctx,
    input wire [            SLOTS-1:0] s_release_whole,

    // observation
    output wire [`ISK_LANES*`ISK_LCTXS-1:0] bound,
    output wire [                SLOTS-1:0] oldest
);

  localparam integer REGIONS = `ISK_LANES * `ISK_LCTXS;
  localparam [REGIONS-1:0] ONE_REGION = {{(REGIONS - 1) {1'b0}}, 1'b1};
  localparam [REGIONS-1:0] BOTH_HALVES = {{(REGIONS - 2) {1'b0}}, 2'b11};

  reg [REGIONS-1:0] bound_reg;

  // Mask the job granted last cycle, whose request drops a cycle later
  reg [SLOTS-1:0] grant_reg;
  wire [SLOTS-1:0] waiting = s_request & ~grant_reg;

  // Order the waiters by the cycle in which they started waiting, lower slot first on a tie.
  // Bit row*SLOTS+col, row < col, is set while row is ahead of col.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [SLOTS*SLOTS-1:0] ahead_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar row;
  genvar col;
  generate
    for (row = 0; row < SLOTS; row = row + 1) begin : g_row
      wire [SLOTS-1:0] behind;
      for (col = 0; col < SLOTS; col = col + 1) begin : g_col
        if (row < col) begin : g_upper
          assign behind[col] = ahead_reg[row*SLOTS+col] || !waiting[col];
        end else if (row > col) begin : g_lower
          assign behind[col] = !ahead_reg[col*SLOTS+row] || !waiting[col];
        end else begin : g_self
          assign behind[col] = 1'b1;
        end
      end
      assign oldest[row] = waiting[row] && (&behind);
    end

    // Put a job that does not wait behind every waiter, so it joins the queue at its tail
    for (row = 0; row < SLOTS; row = row + 1) begin : g_update_row
      for (col = row + 1; col < SLOTS; col = col + 1) begin : g_update_col
        always @(posedge clk) begin
          if (!rst_n) begin
            ahead_reg[row*SLOTS+col] <= 1'b1;
          end else if (!s_request[row] && !s_request[col]) begin
            ahead_reg[row*SLOTS+col] <= 1'b1;
          end else if (!s_request[row]) begin
            ahead_reg[row*SLOTS+col] <= 1'b0;
          end else if (!s_request[col]) begin
            ahead_reg[row*SLOTS+col] <= 1'b1;
          end
        end
      end
    end
  endgenerate

  // Take the size the oldest waiter asks for
  wire head_valid = |oldest;
  wire head_whole = |(oldest & s_whole);

  // Find the free regions. A half goes first to a lane whose other half is bound, so that free
  // lanes stay whole for the jobs that need a whole store.
  reg [REGIONS-1:0] lane_free;
  reg [REGIONS-1:0] half_packed;
  reg [REGIONS-1:0] half_free;
  integer l;
  always @* begin
    for (l = 0; l < `ISK_LANES; l = l + 1) begin
      lane_free[2*l] = !bound_reg[2*l] && !bound_reg[2*l+1];
      lane_free[2*l+1] = 1'b0;
      half_free[2*l] = !bound_reg[2*l];
      half_free[2*l+1] = !bound_reg[2*l+1];
      half_packed[2*l] = !bound_reg[2*l] && bound_reg[2*l+1];
      half_packed[2*l+1] = !bound_reg[2*l+1] && bound_reg[2*l];
    end
  end

  // Pick the lowest region of the preferred kind
  wire [REGIONS-1:0] choices = head_whole ? lane_free : (|half_packed) ? half_packed : half_free;
  reg found;
  reg [`ISK_LANE_W+`ISK_LCTX_W-1:0] pick;
  integer r;
  always @* begin
    found = 1'b0;
    pick  = {(`ISK_LANE_W + `ISK_LCTX_W) {1'b0}};
    for (r = REGIONS - 1; r >= 0; r = r - 1) begin
      if (choices[r]) begin
        found = 1'b1;
        pick  = r[`ISK_LANE_W+`ISK_LCTX_W-1:0];
      end
    end
  end

  wire grant_now = head_valid && found;
  wire [REGIONS-1:0] grant_mask = !grant_now ? {REGIONS{1'b0}} :
      head_whole ? (BOTH_HALVES << pick) : (ONE_REGION << pick);

  // Select the region of the job that is done
  reg [REGIONS-1:0] release_mask;
  reg [`ISK_LANE_W+`ISK_LCTX_W-1:0] release_pick;
  integer s;
  always @* begin
    release_mask = {REGIONS{1'b0}};
    for (s = 0; s < SLOTS; s = s + 1) begin
      release_pick = {
        s_release_lane[s*`ISK_LANE_W+:`ISK_LANE_W], s_release_lctx[s*`ISK_LCTX_W+:`ISK_LCTX_W]
      };
      if (s_release[s]) begin
        release_mask = release_mask |
            (s_release_whole[s] ? (BOTH_HALVES << release_pick) : (ONE_REGION << release_pick));
      end
    end
  end

  // Update the table
  reg [`ISK_LANE_W-1:0] grant_lane_reg;
  reg [`ISK_LCTX_W-1:0] grant_lctx_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      bound_reg <= {REGIONS{1'b0}};
      grant_reg <= {SLOTS{1'b0}};
      grant_lane_reg <= {`ISK_LANE_W{1'b0}};
      grant_lctx_reg <= {`ISK_LCTX_W{1'b0}};
    end else begin
      bound_reg <= (bound_reg & ~release_mask) | grant_mask;
      grant_reg <= grant_now ? oldest : {SLOTS{1'b0}};
      if (grant_now) begin
        grant_lane_reg <= pick[`ISK_LANE_W+`ISK_LCTX_W-1:`ISK_LCTX_W];
        grant_lctx_reg <= pick[`ISK_LCTX_W-1:0];
      end
    end
  end

  assign grant = grant_reg;
  assign grant_lane = grant_lane_reg;
  assign grant_lctx = grant_lctx_reg;
  assign bound = bound_reg;

endmodule
