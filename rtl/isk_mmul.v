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
    input  wire [    `ISK_SLOT_W-1:0]  s_uop_slot,
    input  wire [     `ISK_CTX_W-1:0]  s_uop_ctx,
    input  wire [      `ISK_NW_W-1:0]  s_uop_nw,
    input  wire [`ISK_REG_IDX_W-1:0]   s_uop_dst,
    input  wire [`ISK_REG_IDX_W-1:0]   s_uop_srca,
    input  wire [`ISK_REG_IDX_W-1:0]   s_uop_srcb,
    input  wire                        s_uop_msel,

    // context load generations
    input wire [`ISK_CTXS*`ISK_GEN_W-1:0] ctx_gen,

    // modulus table read port
    output wire [    `ISK_CTX_W-1:0] m_mod_ctx,
    output wire                      m_mod_msel,
    input  wire [     `ISK_REG_W-1:0] m_mod_m,
    input  wire [ `ISK_MPRIME_W-1:0] m_mod_mprime,

    // operand memory, one read and one write port per lane
    output wire [LANES-1:0]                     m_rd_valid,
    input  wire [LANES-1:0]                     m_rd_ready,
    output wire [LANES*`ISK_SLOT_W-1:0]         m_rd_slot,
    output wire [LANES*`ISK_REG_IDX_W-1:0]      m_rd_reg,
    output wire [LANES*`ISK_BEAT_IDX_W-1:0]     m_rd_beat,
    output wire [LANES-1:0]                     m_rd_final,
    input  wire [LANES-1:0]                     m_rd_rsp_valid,
    input  wire [LANES*`ISK_BEAT_W-1:0]         m_rd_rsp_data,
    output wire [LANES-1:0]                     m_wr_valid,
    input  wire [LANES-1:0]                     m_wr_ready,
    output wire [LANES*`ISK_SLOT_W-1:0]         m_wr_slot,
    output wire [LANES*`ISK_REG_IDX_W-1:0]      m_wr_reg,
    output wire [LANES*`ISK_BEAT_IDX_W-1:0]     m_wr_beat,
    output wire [LANES*`ISK_BEAT_W-1:0]         m_wr_data,
    output wire [LANES-1:0]                     m_wr_final,

    // completion, one port per lane
    output wire [LANES-1:0]             m_done_valid,
    output wire [LANES*`ISK_SLOT_W-1:0] m_done_slot,

    // lane activity, a step entering the array
    output wire [LANES-1:0] lane_busy
);

endmodule
