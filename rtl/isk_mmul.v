// Montgomery multiplier lane pool
`include "isk_defs.vh"

module isk_mmul #(
    parameter integer LANES = 4
) (
    input wire clk,
    input wire rst_n,

    // micro-op issue
    input  wire                        s_uop_valid,
    output wire                        s_uop_ready,
    input  wire [     `ISK_SLOT_W-1:0] s_uop_slot,
    input  wire [      `ISK_CTX_W-1:0] s_uop_ctx,
    input  wire [       `ISK_NW_W-1:0] s_uop_nw,
    input  wire [  `ISK_REG_IDX_W-1:0] s_uop_dst,
    input  wire [  `ISK_REG_IDX_W-1:0] s_uop_srca,
    input  wire [  `ISK_REG_IDX_W-1:0] s_uop_srcb,
    input  wire                        s_uop_msel,
    input  wire                        s_uop_long,
    input  wire [   `ISK_UOP_OP_W-1:0] s_uop_op,
    input  wire [     `ISK_LIMM_W-1:0] s_uop_imm,
    input  wire [     `ISK_LANE_W-1:0] s_uop_lane,
    input  wire [     `ISK_LCTX_W-1:0] s_uop_lctx,
    output wire [LANES*`ISK_LCTXS-1:0] long_ready,

    // context load generations
    input wire [`ISK_CTXS*`ISK_GEN_W-1:0] ctx_gen,

    // modulus table read port
    output wire [   `ISK_CTX_W-1:0] m_mod_ctx,
    output wire                     m_mod_msel,
    input  wire [   `ISK_REG_W-1:0] m_mod_m,
    input  wire [`ISK_MPRIME_W-1:0] m_mod_mprime,

    // operand memory, one read and one write port per lane
    output wire [                LANES-1:0] m_rd_valid,
    input  wire [                LANES-1:0] m_rd_ready,
    output wire [    LANES*`ISK_SLOT_W-1:0] m_rd_slot,
    output wire [ LANES*`ISK_REG_IDX_W-1:0] m_rd_reg,
    output wire [LANES*`ISK_BEAT_IDX_W-1:0] m_rd_beat,
    output wire [                LANES-1:0] m_rd_final,
    input  wire [                LANES-1:0] m_rd_rsp_valid,
    input  wire [    LANES*`ISK_BEAT_W-1:0] m_rd_rsp_data,
    output wire [                LANES-1:0] m_wr_valid,
    input  wire [                LANES-1:0] m_wr_ready,
    output wire [    LANES*`ISK_SLOT_W-1:0] m_wr_slot,
    output wire [ LANES*`ISK_REG_IDX_W-1:0] m_wr_reg,
    output wire [LANES*`ISK_BEAT_IDX_W-1:0] m_wr_beat,
    output wire [    LANES*`ISK_BEAT_W-1:0] m_wr_data,
    output wire [                LANES-1:0] m_wr_final,

    // completion, one port per lane
    output wire [             LANES-1:0] m_done_valid,
    output wire [ LANES*`ISK_SLOT_W-1:0] m_done_slot,
    output wire [LANES*`ISK_FLAGS_W-1:0] m_done_fmask,
    output wire [LANES*`ISK_FLAGS_W-1:0] m_done_fval,

    // lane activity, a step entering the array
    output wire [LANES-1:0] lane_busy
);

  localparam integer LANE_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam integer LAST_LANE = LANES - 1;
  localparam [LANE_W:0] LANE_COUNT = LANES[LANE_W:0];

  wire [LANES-1:0] lane_ready;
  wire [LANES-1:0] lane_idle;
  wire [LANES-1:0] lane_mod_valid;
  wire [LANES*`ISK_CTX_W-1:0] lane_mod_ctx;
  wire [LANES-1:0] lane_mod_msel;
  reg [LANES-1:0] lane_mod_ready;
  reg [LANE_W-1:0] issue_ptr_reg;
  reg [LANE_W-1:0] mod_ptr_reg;

  // Pick a lane, one with an idle phase first, round-robin from the pointer
  reg [LANES-1:0] lane_pick;
  reg [LANE_W-1:0] pick_index;
  reg pick_found_idle;
  reg pick_found_ready;
  reg [LANE_W:0] probe;
  integer k;
  always @* begin
    lane_pick = {LANES{1'b0}};
    pick_index = {LANE_W{1'b0}};
    pick_found_idle = 1'b0;
    pick_found_ready = 1'b0;
    for (k = 0; k < LANES; k = k + 1) begin
      probe = {1'b0, issue_ptr_reg} + k[LANE_W:0];
      if (probe >= LANE_COUNT) probe = probe - LANE_COUNT;
      if (lane_idle[probe[LANE_W-1:0]] && !pick_found_idle) begin
        pick_index = probe[LANE_W-1:0];
        pick_found_idle = 1'b1;
      end else if (lane_ready[probe[LANE_W-1:0]] && !pick_found_idle && !pick_found_ready) begin
        pick_index = probe[LANE_W-1:0];
        pick_found_ready = 1'b1;
      end
    end
    if (pick_found_idle || pick_found_ready) lane_pick[pick_index] = 1'b1;
  end

  // Take a long micro-op only at its bound long context
  wire [`ISK_LANE_W+`ISK_LCTX_W-1:0] long_target = {s_uop_lane, s_uop_lctx};
  assign s_uop_ready = s_uop_long ? long_ready[long_target] : |lane_ready;

  // Count multiplications from issue to completion
  localparam integer FLIGHT_W = $clog2(LANES * 16 + 1);
  reg [FLIGHT_W-1:0] flight_reg;
  reg [FLIGHT_W-1:0] done_count;
  integer d;
  always @* begin
    done_count = {FLIGHT_W{1'b0}};
    for (d = 0; d < LANES; d = d + 1) begin
      done_count = done_count + {{(FLIGHT_W - 1) {1'b0}}, m_done_valid[d]};
    end
  end

  wire issue_take = s_uop_valid && s_uop_ready;
  wire ec_take = issue_take && !s_uop_long;
  wire pool_empty = flight_reg == {FLIGHT_W{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      flight_reg <= {FLIGHT_W{1'b0}};
    end else begin
      flight_reg <= flight_reg + {{(FLIGHT_W - 1) {1'b0}}, issue_take} - done_count;
    end
  end

  // Restart the pointer whenever the pool drains, so that the lane order of a job does not
  // depend on the work before it
  always @(posedge clk) begin
    if (!rst_n) begin
      issue_ptr_reg <= {LANE_W{1'b0}};
    end else if (ec_take) begin
      issue_ptr_reg <= (pick_index == LAST_LANE[LANE_W-1:0]) ? {LANE_W{1'b0}} : pick_index + 1'b1;
    end else if (pool_empty) begin
      issue_ptr_reg <= {LANE_W{1'b0}};
    end
  end

  // Share the modulus port, address registered, data one cycle later
  reg [LANE_W-1:0] mod_grant_index;
  reg mod_grant_found;
  reg [LANE_W:0] mod_probe;
  always @* begin
    lane_mod_ready  = {LANES{1'b0}};
    mod_grant_index = {LANE_W{1'b0}};
    mod_grant_found = 1'b0;
    for (k = 0; k < LANES; k = k + 1) begin
      mod_probe = {1'b0, mod_ptr_reg} + k[LANE_W:0];
      if (mod_probe >= LANE_COUNT) mod_probe = mod_probe - LANE_COUNT;
      if (lane_mod_valid[mod_probe[LANE_W-1:0]] && !mod_grant_found) begin
        mod_grant_index = mod_probe[LANE_W-1:0];
        mod_grant_found = 1'b1;
      end
    end
    if (mod_grant_found) lane_mod_ready[mod_grant_index] = 1'b1;
  end

  reg [`ISK_CTX_W-1:0] mod_ctx_reg;
  reg mod_msel_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      mod_ptr_reg  <= {LANE_W{1'b0}};
      mod_ctx_reg  <= {`ISK_CTX_W{1'b0}};
      mod_msel_reg <= 1'b0;
    end else if (mod_grant_found) begin
      mod_ptr_reg  <= (mod_grant_index == LAST_LANE[LANE_W-1:0]) ? {LANE_W{1'b0}} : mod_grant_index + 1'b1;
      mod_ctx_reg <= lane_mod_ctx[mod_grant_index*`ISK_CTX_W+:`ISK_CTX_W];
      mod_msel_reg <= lane_mod_msel[mod_grant_index];
    end else if (pool_empty) begin
      mod_ptr_reg <= {LANE_W{1'b0}};
    end
  end

  assign m_mod_ctx  = mod_ctx_reg;
  assign m_mod_msel = mod_msel_reg;

  // Lanes
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      isk_mmul_lane #(
          .WORD_W     (`ISK_WORD_W),
          .CHUNK_WORDS(`ISK_BEAT_WORDS),
          .MAX_WORDS  (`ISK_WORDS),
          .NW_W       (`ISK_NW_W),
          .SLOT_W     (`ISK_SLOT_W),
          .REG_IDX_W  (`ISK_REG_IDX_W),
          .BEAT_IDX_W (`ISK_BEAT_IDX_W),
          .CTX_W      (`ISK_CTX_W),
          .CTXS       (`ISK_CTXS),
          .GEN_W      (`ISK_GEN_W),
          .RD_LAT     (`ISK_OPM_RD_LAT)
      ) u_lane (
          .clk           (clk),
          .rst_n         (rst_n),
          .s_uop_valid   (s_uop_valid && (s_uop_long ? s_uop_lane == lane : lane_pick[lane])),
          .s_uop_ready   (lane_ready[lane]),
          .s_uop_slot    (s_uop_slot),
          .s_uop_ctx     (s_uop_ctx),
          .s_uop_nw      (s_uop_nw),
          .s_uop_dst     (s_uop_dst),
          .s_uop_srca    (s_uop_srca),
          .s_uop_srcb    (s_uop_srcb),
          .s_uop_msel    (s_uop_msel),
          .lane_idle     (lane_idle[lane]),
          .s_uop_long    (s_uop_long),
          .s_uop_op      (s_uop_op),
          .s_uop_imm     (s_uop_imm),
          .s_uop_lctx    (s_uop_lctx),
          .long_ready    (long_ready[lane*`ISK_LCTXS+:`ISK_LCTXS]),
          .ctx_gen       (ctx_gen),
          .m_mod_valid   (lane_mod_valid[lane]),
          .m_mod_ready   (lane_mod_ready[lane]),
          .m_mod_ctx     (lane_mod_ctx[lane*`ISK_CTX_W+:`ISK_CTX_W]),
          .m_mod_msel    (lane_mod_msel[lane]),
          .m_mod_m       (m_mod_m),
          .m_mod_mprime  (m_mod_mprime),
          .m_rd_valid    (m_rd_valid[lane]),
          .m_rd_ready    (m_rd_ready[lane]),
          .m_rd_slot     (m_rd_slot[lane*`ISK_SLOT_W+:`ISK_SLOT_W]),
          .m_rd_reg      (m_rd_reg[lane*`ISK_REG_IDX_W+:`ISK_REG_IDX_W]),
          .m_rd_beat     (m_rd_beat[lane*`ISK_BEAT_IDX_W+:`ISK_BEAT_IDX_W]),
          .m_rd_final    (m_rd_final[lane]),
          .m_rd_rsp_valid(m_rd_rsp_valid[lane]),
          .m_rd_rsp_data (m_rd_rsp_data[lane*`ISK_BEAT_W+:`ISK_BEAT_W]),
          .m_wr_valid    (m_wr_valid[lane]),
          .m_wr_ready    (m_wr_ready[lane]),
          .m_wr_slot     (m_wr_slot[lane*`ISK_SLOT_W+:`ISK_SLOT_W]),
          .m_wr_reg      (m_wr_reg[lane*`ISK_REG_IDX_W+:`ISK_REG_IDX_W]),
          .m_wr_beat     (m_wr_beat[lane*`ISK_BEAT_IDX_W+:`ISK_BEAT_IDX_W]),
          .m_wr_data     (m_wr_data[lane*`ISK_BEAT_W+:`ISK_BEAT_W]),
          .m_wr_final    (m_wr_final[lane]),
          .m_done_valid  (m_done_valid[lane]),
          .m_done_slot   (m_done_slot[lane*`ISK_SLOT_W+:`ISK_SLOT_W]),
          .m_done_fmask  (m_done_fmask[lane*`ISK_FLAGS_W+:`ISK_FLAGS_W]),
          .m_done_fval   (m_done_fval[lane*`ISK_FLAGS_W+:`ISK_FLAGS_W]),
          .lane_busy     (lane_busy[lane])
      );
    end
  endgenerate

endmodule
