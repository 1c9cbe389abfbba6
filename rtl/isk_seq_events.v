// Sequencer events of one job slot
`include "isk_defs.vh"

module isk_seq_events #(
    parameter integer SLOT = 0
) (
    // operand memory scoreboard events
    input wire [               `ISK_BANKS-1:0] s_ev_valid,
    input wire [               `ISK_BANKS-1:0] s_ev_we,
    input wire [   `ISK_BANKS*`ISK_SLOT_W-1:0] s_ev_slot,
    input wire [`ISK_BANKS*`ISK_REG_IDX_W-1:0] s_ev_reg,

    // unit completions
    input wire [              `ISK_DONE_PORTS-1:0] s_done_valid,
    input wire [  `ISK_DONE_PORTS*`ISK_SLOT_W-1:0] s_done_slot,
    input wire [`ISK_DONE_PORTS*`ISK_STATUS_W-1:0] s_done_status,
    input wire [ `ISK_DONE_PORTS*`ISK_FLAGS_W-1:0] s_done_fmask,
    input wire [ `ISK_DONE_PORTS*`ISK_FLAGS_W-1:0] s_done_fval,

    // events of this slot
    output wire [   `ISK_NREGS-1:0] event_write,
    output wire [   `ISK_NREGS-1:0] event_read,
    output wire [              3:0] done_count,
    output reg                      done_kill,
    output reg  [`ISK_STATUS_W-1:0] done_status,
    output reg  [ `ISK_FLAGS_W-1:0] done_fmask,
    output reg  [ `ISK_FLAGS_W-1:0] done_fval,
    output wire                     scal_done,
    output wire [              2:0] lane_done_count
);

  localparam [`ISK_SLOT_W-1:0] SLOT_ID = SLOT[`ISK_SLOT_W-1:0];

  // Decode operand memory events of this slot
  genvar b;
  generate
    for (b = 0; b < `ISK_NREGS; b = b + 1) begin : g_reg
      localparam integer BANK = (b + SLOT) % `ISK_BANKS;
      wire hit = s_ev_valid[BANK] &&
          s_ev_slot[BANK*`ISK_SLOT_W+:`ISK_SLOT_W] == SLOT_ID &&
          s_ev_reg[BANK*`ISK_REG_IDX_W+:`ISK_REG_IDX_W] == b;
      assign event_write[b] = hit && s_ev_we[BANK];
      assign event_read[b]  = hit && !s_ev_we[BANK];
    end
  endgenerate

  // Count unit completions of this slot
  wire [`ISK_DONE_PORTS-1:0] done_match;
  generate
    for (b = 0; b < `ISK_DONE_PORTS; b = b + 1) begin : g_done
      assign done_match[b] = s_done_valid[b] && s_done_slot[b*`ISK_SLOT_W+:`ISK_SLOT_W] == SLOT_ID;
    end
  endgenerate

  isk_seq_popcount #(
      .WIDTH  (`ISK_DONE_PORTS),
      .COUNT_W(4)
  ) u_done_count (
      .bits (done_match),
      .count(done_count)
  );

  // Gather the status and flags of those completions
  integer d;
  always @* begin
    done_kill   = 1'b0;
    done_status = `ISK_ST_OK;
    done_fmask  = {`ISK_FLAGS_W{1'b0}};
    done_fval   = {`ISK_FLAGS_W{1'b0}};
    for (d = `ISK_DONE_PORTS - 1; d >= 0; d = d - 1) begin
      if (done_match[d]) begin
        done_fmask = done_fmask | s_done_fmask[d*`ISK_FLAGS_W+:`ISK_FLAGS_W];
        done_fval  = done_fval | s_done_fval[d*`ISK_FLAGS_W+:`ISK_FLAGS_W];
        if (s_done_status[d*`ISK_STATUS_W+:`ISK_STATUS_W] != `ISK_ST_OK) begin
          done_kill   = 1'b1;
          done_status = s_done_status[d*`ISK_STATUS_W+:`ISK_STATUS_W];
        end
      end
    end
  end
  assign scal_done = done_match[`ISK_DONE_SCAL];

  // Count the lane completions of this slot
  wire [`ISK_LANES-1:0] lane_match = done_match[`ISK_DONE_LANE0+:`ISK_LANES];
  assign lane_done_count = {2'b00, lane_match[0]} + {2'b00, lane_match[1]} +
      {2'b00, lane_match[2]} + {2'b00, lane_match[3]};

endmodule
