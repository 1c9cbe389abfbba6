// Sequencer job scoreboard
`include "isk_defs.vh"

module isk_seq_score #(
    parameter integer FULL_BUILD = 0,
    parameter integer INFLIGHT_W = 6
) (
    input wire clk,
    input wire rst_n,

    // job start
    input wire start_valid,

    // issue of the offered micro-op
    input wire                  issue,
    input wire                  scrub_issue,
    input wire [`ISK_NREGS-1:0] offer_write_mask,
    input wire [`ISK_NREGS-1:0] offer_read_mask,
    input wire                  offer_flag_write,
    input wire                  offer_mul,
    input wire                  offer_part_read,
    input wire                  offer_part_write,
    input wire [           1:0] offer_read_group,
    input wire [           1:0] offer_write_group,
    input wire                  offer_scal,
    input wire                  offer_stream,
    input wire                  offer_stream_sel,
    input wire                  offer_secret,

    // scoreboard events and unit completions
    input wire [  `ISK_NREGS-1:0] event_write,
    input wire [  `ISK_NREGS-1:0] event_read,
    input wire [             3:0] done_count,
    input wire [`ISK_FLAGS_W-1:0] done_fmask,
    input wire                    scal_done,
    input wire [             2:0] lane_done_count,

    // job drained
    input wire quiet,

    // scoreboard state
    output wire [`ISK_NREGS-1:0] pending_write,
    output wire [`ISK_NREGS-1:0] pending_read_lo,
    output wire [`ISK_NREGS-1:0] pending_read_hi,
    output wire                  flag_pending,
    output wire [           1:0] stream_pending,
    output wire                  scal_busy,
    output wire                  part_read_busy,
    output wire [           1:0] part_read_group,
    output wire                  part_write_busy,
    output wire                  lane_quiet,
    output wire [INFLIGHT_W-1:0] inflight,

    // secrets and their SCRUB
    output wire secret,
    output wire scrub_request,
    output wire scrub_pending
);

  reg [INFLIGHT_W-1:0] inflight_reg;
  reg [`ISK_NREGS-1:0] pw_reg;
  reg [`ISK_NREGS-1:0] rc_lo_reg;
  reg [`ISK_NREGS-1:0] rc_hi_reg;
  reg fpend_reg;
  reg [1:0] spend_reg;
  reg scal_busy_reg;
  reg secret_reg;
  reg scrub_issued_reg;
  reg part_read_reg;
  reg [1:0] part_read_group_reg;
  reg part_write_reg;
  reg [1:0] part_write_group_reg;
  reg [INFLIGHT_W-1:0] lane_inflight_reg;

  // Count dones against issues
  wire [INFLIGHT_W-1:0] inflight_next = inflight_reg +
      {{(INFLIGHT_W - 1) {1'b0}}, issue || scrub_issue} - {{(INFLIGHT_W - 4) {1'b0}}, done_count};

  // Update the scoreboard
  wire [`ISK_NREGS-1:0] set_write = issue ? offer_write_mask : {`ISK_NREGS{1'b0}};
  wire [`ISK_NREGS-1:0] add_read = issue ? offer_read_mask : {`ISK_NREGS{1'b0}};
  // Drop the read events of a partial reader. It reads only some registers of its group, and
  // holds the group alone while it runs.
  localparam [`ISK_NREGS-1:0] ONE_GROUP = {
    {(`ISK_NREGS - `ISK_LONG_REGS) {1'b0}}, {`ISK_LONG_REGS{1'b1}}
  };
  wire [`ISK_NREGS-1:0] part_read_mask = part_read_reg ?
      (ONE_GROUP << {part_read_group_reg, 3'b000}) : {`ISK_NREGS{1'b0}};
  wire [`ISK_NREGS-1:0] counted_read = event_read & ~part_read_mask;
  wire [`ISK_NREGS-1:0] step_up = add_read & ~counted_read;
  wire [`ISK_NREGS-1:0] step_down = counted_read & ~add_read;

  // Clear the pending writes that a partial writer left, at its completion. It runs alone on
  // the lanes, so the first lane completion of the job is its own.
  wire part_write_done = part_write_reg && lane_done_count != 3'd0;
  wire [`ISK_NREGS-1:0] part_write_clear = part_write_done ?
      (ONE_GROUP << {part_write_group_reg, 3'b000}) : {`ISK_NREGS{1'b0}};

  // Count the job's micro-ops on the lanes
  wire [INFLIGHT_W-1:0] lane_inflight_next = lane_inflight_reg +
      {{(INFLIGHT_W - 1) {1'b0}}, issue && offer_mul} - {{(INFLIGHT_W - 3) {1'b0}}, lane_done_count};
  wire [`ISK_NREGS-1:0] rc_lo_next = rc_lo_reg ^ (step_up | step_down);
  wire [`ISK_NREGS-1:0] rc_hi_next = rc_hi_reg ^ ((step_up & rc_lo_reg) | (step_down & ~rc_lo_reg));

  always @(posedge clk) begin
    if (!rst_n) begin
      pw_reg <= {`ISK_NREGS{1'b0}};
      rc_lo_reg <= {`ISK_NREGS{1'b0}};
      rc_hi_reg <= {`ISK_NREGS{1'b0}};
      fpend_reg <= 1'b0;
      spend_reg <= 2'b00;
      scal_busy_reg <= 1'b0;
      inflight_reg <= {INFLIGHT_W{1'b0}};
      secret_reg <= 1'b0;
      scrub_issued_reg <= 1'b0;
      part_read_reg <= 1'b0;
      part_read_group_reg <= 2'd0;
      part_write_reg <= 1'b0;
      part_write_group_reg <= 2'd0;
      lane_inflight_reg <= {INFLIGHT_W{1'b0}};
    end else if (start_valid) begin
      pw_reg <= {`ISK_NREGS{1'b0}};
      rc_lo_reg <= {`ISK_NREGS{1'b0}};
      rc_hi_reg <= {`ISK_NREGS{1'b0}};
      fpend_reg <= 1'b0;
      spend_reg <= 2'b00;
      scal_busy_reg <= 1'b0;
      inflight_reg <= {INFLIGHT_W{1'b0}};
      secret_reg <= 1'b0;
      scrub_issued_reg <= 1'b0;
      part_read_reg <= 1'b0;
      part_write_reg <= 1'b0;
      lane_inflight_reg <= {INFLIGHT_W{1'b0}};
    end else begin
      lane_inflight_reg <= lane_inflight_next;

      // Track the one partial reader and the one partial writer in flight
      if (issue && offer_part_read) begin
        part_read_reg <= 1'b1;
        part_read_group_reg <= offer_read_group;
      end else if (scal_done) begin
        part_read_reg <= 1'b0;
      end
      if (issue && offer_part_write) begin
        part_write_reg <= 1'b1;
        part_write_group_reg <= offer_write_group;
      end else if (part_write_done) begin
        part_write_reg <= 1'b0;
      end
      pw_reg <= (pw_reg & ~event_write & ~part_write_clear) | set_write;

      // Mark a job that touched a key or entropy, and its one SCRUB
      if (issue && offer_secret) begin
        secret_reg <= 1'b1;
      end
      if (scrub_issue) begin
        scrub_issued_reg <= 1'b1;
      end
      rc_lo_reg <= rc_lo_next;
      rc_hi_reg <= rc_hi_next;
      inflight_reg <= inflight_next;

      if (issue && offer_flag_write) begin
        fpend_reg <= 1'b1;
      end else if (done_fmask != {`ISK_FLAGS_W{1'b0}}) begin
        fpend_reg <= 1'b0;
      end

      // One SCAL micro-op per job is in flight, so its done clears both stream bits.
      if (issue && offer_scal) begin
        scal_busy_reg <= 1'b1;
        if (offer_stream) begin
          spend_reg[offer_stream_sel] <= 1'b1;
        end
      end else if (scal_done) begin
        scal_busy_reg <= 1'b0;
        spend_reg <= 2'b00;
      end
    end
  end

  // Offer the SCRUB of a drained job that touched secrets, and hold its done until then
  wire scrub_due = (FULL_BUILD != 0) && quiet && secret_reg && !scrub_issued_reg;
  assign scrub_request = scrub_due;
  assign scrub_pending = FULL_BUILD != 0 && secret_reg && !scrub_issued_reg;

  // Expose scoreboard state
  assign pending_write = pw_reg;
  assign pending_read_lo = rc_lo_reg;
  assign pending_read_hi = rc_hi_reg;
  assign flag_pending = fpend_reg;
  assign stream_pending = spend_reg;
  assign scal_busy = scal_busy_reg;
  assign part_read_busy = part_read_reg;
  assign part_read_group = part_read_group_reg;
  assign part_write_busy = part_write_reg;
  assign lane_quiet = lane_inflight_reg == {INFLIGHT_W{1'b0}};
  assign inflight = inflight_reg;
  assign secret = secret_reg;

endmodule
