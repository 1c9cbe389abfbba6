// Build F side of the scalar unit: entropy queue, entropy engine and port sharing
`include "isk_defs.vh"

module isk_scal_full (
    input wire clk,
    input wire rst_n,

    // micro-op from the scalar unit issue split
    input  wire                      s_uop_valid,
    output wire                      s_uop_ready,
    input  wire [   `ISK_SLOT_W-1:0] s_uop_slot,
    input  wire [    `ISK_CTX_W-1:0] s_uop_ctx,
    input  wire [     `ISK_NW_W-1:0] s_uop_nw,
    input  wire [`ISK_REG_IDX_W-1:0] s_uop_dst,
    input  wire [`ISK_REG_IDX_W-1:0] s_uop_srca,
    input  wire                      s_uop_msel,
    input  wire                      s_uop_blind,
    input  wire                      s_uop_stream,
    input  wire [               2:0] s_uop_width,

    // ring abort
    input wire                  kill_valid,
    input wire [`ISK_SLOTS-1:0] kill_mask,

    // context bit lengths
    input wire [`ISK_CTXS*`ISK_BITLEN_W-1:0] ctx_bitlen_p,
    input wire [`ISK_CTXS*`ISK_BITLEN_W-1:0] ctx_bitlen_n,

    // entropy source
    input  wire [`ISK_RNG_W-1:0] s_rng_data,
    input  wire                  s_rng_valid,
    output wire                  s_rng_ready,

    // modulus table read port, used by the operand engine from ST_READ to ST_WAIT
    input  wire                  s_op_mod_busy,
    input  wire [`ISK_CTX_W-1:0] s_op_mod_ctx,
    input  wire                  s_op_mod_msel,
    output wire [`ISK_CTX_W-1:0] m_mod_ctx,
    output wire                  m_mod_msel,
    input  wire [`ISK_REG_W-1:0] m_mod_m,

    // operand engine read requests
    input  wire                       s_op_rd_valid,
    output wire                       s_op_rd_ready,
    input  wire [    `ISK_SLOT_W-1:0] s_op_rd_slot,
    input  wire [ `ISK_REG_IDX_W-1:0] s_op_rd_reg,
    input  wire [`ISK_BEAT_IDX_W-1:0] s_op_rd_beat,
    input  wire                       s_op_rd_final,
    output wire                       s_op_rd_rsp_valid,

    // operand engine write requests
    input  wire                       s_op_wr_valid,
    output wire                       s_op_wr_ready,
    input  wire [    `ISK_SLOT_W-1:0] s_op_wr_slot,
    input  wire [ `ISK_REG_IDX_W-1:0] s_op_wr_reg,
    input  wire [`ISK_BEAT_IDX_W-1:0] s_op_wr_beat,
    input  wire [    `ISK_BEAT_W-1:0] s_op_wr_data,
    input  wire                       s_op_wr_final,

    // operand memory
    output wire                       m_rd_valid,
    input  wire                       m_rd_ready,
    output wire [    `ISK_SLOT_W-1:0] m_rd_slot,
    output wire [ `ISK_REG_IDX_W-1:0] m_rd_reg,
    output wire [`ISK_BEAT_IDX_W-1:0] m_rd_beat,
    output wire                       m_rd_final,
    input  wire                       m_rd_rsp_valid,
    input  wire [    `ISK_BEAT_W-1:0] m_rd_rsp_data,
    output wire                       m_wr_valid,
    input  wire                       m_wr_ready,
    output wire [    `ISK_SLOT_W-1:0] m_wr_slot,
    output wire [ `ISK_REG_IDX_W-1:0] m_wr_reg,
    output wire [`ISK_BEAT_IDX_W-1:0] m_wr_beat,
    output wire [    `ISK_BEAT_W-1:0] m_wr_data,
    output wire                       m_wr_final,

    // digit store: reader, recoder and the shared port
    input  wire        s_read_valid,
    input  wire [ 8:0] s_read_addr,
    input  wire        s_recode_valid,
    output wire        s_recode_ready,
    input  wire [ 8:0] s_recode_addr,
    input  wire [63:0] s_recode_data,
    output wire        m_store_en,
    output wire        m_store_we,
    output wire [ 8:0] m_store_addr,
    output wire [63:0] m_store_wdata,

    // stream start state: from the recoder, and to the digit reader
    input  wire                 s_init_valid,
    input  wire [`ISK_SLOT_W:0] s_init_stream,
    input  wire                 s_init_fixed,
    input  wire [          2:0] s_init_width,
    input  wire [          9:0] s_init_ptr,
    input  wire [          9:0] s_init_left,
    input  wire [          2:0] s_init_skip,
    output wire                 m_init_valid,
    output wire [`ISK_SLOT_W:0] m_init_stream,
    output wire                 m_init_fixed,
    output wire [          2:0] m_init_width,
    output wire [          9:0] m_init_ptr,
    output wire [          9:0] m_init_left,
    output wire [          2:0] m_init_skip,
    output wire                 m_init_regular,

    // completion, held until taken
    output wire                     m_done_valid,
    input  wire                     m_done_ready,
    output wire [  `ISK_SLOT_W-1:0] m_done_slot,
    output wire [`ISK_STATUS_W-1:0] m_done_status
);

  localparam integer BEAT_W = `ISK_BEAT_W;

  wire                      rng_valid;
  wire                      rng_ready;
  wire [    `ISK_RNG_W-1:0] rng_data;
  wire                      ent_mod_valid;
  wire [    `ISK_CTX_W-1:0] ent_mod_ctx;
  wire                      ent_mod_msel;
  wire                      ent_rd_valid;
  wire                      ent_rd_ready;
  wire [   `ISK_SLOT_W-1:0] ent_rd_slot;
  wire [`ISK_REG_IDX_W-1:0] ent_rd_reg;
  wire [               1:0] ent_rd_beat;
  wire                      ent_rd_final;
  wire                      ent_rsp_valid;
  wire                      ent_wr_valid;
  wire                      ent_wr_ready;
  wire [   `ISK_SLOT_W-1:0] ent_wr_slot;
  wire [`ISK_REG_IDX_W-1:0] ent_wr_reg;
  wire [               1:0] ent_wr_beat;
  wire [        BEAT_W-1:0] ent_wr_data;
  wire                      ent_wr_final;
  wire                      ent_st_valid;
  wire                      ent_st_ready;
  wire [               8:0] ent_st_addr;
  wire [              63:0] ent_st_data;
  wire                      ent_init_valid;
  wire                      ent_init_ready;
  wire [     `ISK_SLOT_W:0] ent_init_stream;
  wire [               2:0] ent_init_width;
  wire [               9:0] ent_init_ptr;
  wire [               9:0] ent_init_left;

  isk_scal_rng u_rng (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_rng_data (s_rng_data),
      .s_rng_valid(s_rng_valid),
      .s_rng_ready(s_rng_ready),
      .m_valid    (rng_valid),
      .m_ready    (rng_ready),
      .m_data     (rng_data)
  );

  // The operand engine keeps the modulus port while it reads its modulus
  wire ent_mod_grant = ent_mod_valid && !s_op_mod_busy;

  isk_scal_ent u_ent (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_uop_valid   (s_uop_valid),
      .s_uop_ready   (s_uop_ready),
      .s_uop_slot    (s_uop_slot),
      .s_uop_ctx     (s_uop_ctx),
      .s_uop_nw      (s_uop_nw),
      .s_uop_dst     (s_uop_dst),
      .s_uop_srca    (s_uop_srca),
      .s_uop_msel    (s_uop_msel),
      .s_uop_blind   (s_uop_blind),
      .s_uop_stream  (s_uop_stream),
      .s_uop_width   (s_uop_width),
      .kill_valid    (kill_valid),
      .kill_mask     (kill_mask),
      .ctx_bitlen_p  (ctx_bitlen_p),
      .ctx_bitlen_n  (ctx_bitlen_n),
      .s_rng_valid   (rng_valid),
      .s_rng_ready   (rng_ready),
      .s_rng_data    (rng_data),
      .m_mod_valid   (ent_mod_valid),
      .m_mod_ready   (ent_mod_grant),
      .m_mod_ctx     (ent_mod_ctx),
      .m_mod_msel    (ent_mod_msel),
      .m_mod_m       (m_mod_m),
      .m_rd_valid    (ent_rd_valid),
      .m_rd_ready    (ent_rd_ready),
      .m_rd_slot     (ent_rd_slot),
      .m_rd_reg      (ent_rd_reg),
      .m_rd_beat     (ent_rd_beat),
      .m_rd_final    (ent_rd_final),
      .m_rd_rsp_valid(ent_rsp_valid),
      .m_rd_rsp_data (m_rd_rsp_data),
      .m_wr_valid    (ent_wr_valid),
      .m_wr_ready    (ent_wr_ready),
      .m_wr_slot     (ent_wr_slot),
      .m_wr_reg      (ent_wr_reg),
      .m_wr_beat     (ent_wr_beat),
      .m_wr_data     (ent_wr_data),
      .m_wr_final    (ent_wr_final),
      .m_st_valid    (ent_st_valid),
      .m_st_ready    (ent_st_ready),
      .m_st_addr     (ent_st_addr),
      .m_st_data     (ent_st_data),
      .m_init_valid  (ent_init_valid),
      .m_init_ready  (ent_init_ready),
      .m_init_stream (ent_init_stream),
      .m_init_width  (ent_init_width),
      .m_init_ptr    (ent_init_ptr),
      .m_init_left   (ent_init_left),
      .m_done_valid  (m_done_valid),
      .m_done_ready  (m_done_ready),
      .m_done_slot   (m_done_slot),
      .m_done_status (m_done_status)
  );

  assign m_mod_ctx  = ent_mod_grant ? ent_mod_ctx : s_op_mod_ctx;
  assign m_mod_msel = ent_mod_grant ? ent_mod_msel : s_op_mod_msel;

  // Read port: a request left waiting keeps its owner, otherwise the engines alternate
  // The alternation restarts whenever neither engine requests, so that the grants of a job that
  // runs alone do not depend on the jobs before it.
  reg rd_hold_reg;
  reg rd_owner_reg;
  reg rd_last_reg;
  reg [2:0] rd_tag_reg;
  wire rd_pick_ent = rd_hold_reg ? rd_owner_reg : (ent_rd_valid && (!s_op_rd_valid || !rd_last_reg));

  assign m_rd_valid        = rd_pick_ent ? ent_rd_valid : s_op_rd_valid;
  assign m_rd_slot         = rd_pick_ent ? ent_rd_slot : s_op_rd_slot;
  assign m_rd_reg          = rd_pick_ent ? ent_rd_reg : s_op_rd_reg;
  assign m_rd_beat         = rd_pick_ent ? ent_rd_beat : s_op_rd_beat;
  assign m_rd_final        = rd_pick_ent ? ent_rd_final : s_op_rd_final;
  assign ent_rd_ready      = m_rd_ready && rd_pick_ent;
  assign s_op_rd_ready     = m_rd_ready && !rd_pick_ent;

  // Route each response by the owner of its grant
  assign ent_rsp_valid     = m_rd_rsp_valid && rd_tag_reg[`ISK_OPM_RD_LAT-1];
  assign s_op_rd_rsp_valid = m_rd_rsp_valid && !rd_tag_reg[`ISK_OPM_RD_LAT-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_hold_reg  <= 1'b0;
      rd_owner_reg <= 1'b0;
      rd_last_reg  <= 1'b0;
      rd_tag_reg   <= 3'd0;
    end else begin
      rd_hold_reg  <= m_rd_valid && !m_rd_ready;
      rd_owner_reg <= rd_pick_ent;
      if (m_rd_valid && m_rd_ready) rd_last_reg <= rd_pick_ent;
      else if (!s_op_rd_valid && !ent_rd_valid) rd_last_reg <= 1'b0;
      rd_tag_reg <= {rd_tag_reg[1:0], m_rd_valid && m_rd_ready && rd_pick_ent};
    end
  end

  // Write port, shared the same way
  reg wr_hold_reg;
  reg wr_owner_reg;
  reg wr_last_reg;
  wire wr_pick_ent = wr_hold_reg ? wr_owner_reg : (ent_wr_valid && (!s_op_wr_valid || !wr_last_reg));

  assign m_wr_valid    = wr_pick_ent ? ent_wr_valid : s_op_wr_valid;
  assign m_wr_slot     = wr_pick_ent ? ent_wr_slot : s_op_wr_slot;
  assign m_wr_reg      = wr_pick_ent ? ent_wr_reg : s_op_wr_reg;
  assign m_wr_beat     = wr_pick_ent ? ent_wr_beat : s_op_wr_beat;
  assign m_wr_data     = wr_pick_ent ? ent_wr_data : s_op_wr_data;
  assign m_wr_final    = wr_pick_ent ? ent_wr_final : s_op_wr_final;
  assign ent_wr_ready  = m_wr_ready && wr_pick_ent;
  assign s_op_wr_ready = m_wr_ready && !wr_pick_ent;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_hold_reg  <= 1'b0;
      wr_owner_reg <= 1'b0;
      wr_last_reg  <= 1'b0;
    end else begin
      wr_hold_reg  <= m_wr_valid && !m_wr_ready;
      wr_owner_reg <= wr_pick_ent;
      if (m_wr_valid && m_wr_ready) wr_last_reg <= wr_pick_ent;
      else if (!s_op_wr_valid && !ent_wr_valid) wr_last_reg <= 1'b0;
    end
  end

  // Digit store: reads win, then blinded streams, then the recoder
  assign ent_st_ready   = !s_read_valid;
  assign s_recode_ready = !s_read_valid && !ent_st_valid;
  assign m_store_en     = s_read_valid || ent_st_valid || s_recode_valid;
  assign m_store_we     = !s_read_valid;
  assign m_store_addr   = s_read_valid ? s_read_addr : ent_st_valid ? ent_st_addr : s_recode_addr;
  assign m_store_wdata  = ent_st_valid ? ent_st_data : s_recode_data;

  // The recoder's start state is a one-cycle pulse, so a blinded stream waits a cycle for it
  assign ent_init_ready = !s_init_valid;
  assign m_init_valid   = s_init_valid || ent_init_valid;
  assign m_init_stream  = s_init_valid ? s_init_stream : ent_init_stream;
  assign m_init_fixed   = s_init_valid && s_init_fixed;
  assign m_init_width   = s_init_valid ? s_init_width : ent_init_width;
  assign m_init_ptr     = s_init_valid ? s_init_ptr : ent_init_ptr;
  assign m_init_left    = s_init_valid ? s_init_left : ent_init_left;
  assign m_init_skip    = s_init_valid ? s_init_skip : 3'd0;
  assign m_init_regular = !s_init_valid;

endmodule
