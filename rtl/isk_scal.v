// Scalar unit
`include "isk_defs.vh"

module isk_scal #(
    parameter integer FULL_BUILD = 0
) (
    input wire clk,
    input wire rst_n,

    // micro-op issue
    input  wire                        s_uop_valid,
    output wire                        s_uop_ready,
    input  wire [    `ISK_SLOT_W-1:0]  s_uop_slot,
    input  wire [     `ISK_CTX_W-1:0]  s_uop_ctx,
    input  wire [      `ISK_NW_W-1:0]  s_uop_nw,
    input  wire [ `ISK_UOP_OP_W-1:0]   s_uop_op,
    input  wire [`ISK_REG_IDX_W-1:0]   s_uop_dst,
    input  wire [`ISK_REG_IDX_W-1:0]   s_uop_srca,
    input  wire                        s_uop_msel,
    input  wire [`ISK_UOP_IMM_W-1:0]   s_uop_imm,

    // context bit lengths
    input wire [`ISK_CTXS*`ISK_BITLEN_W-1:0] ctx_bitlen_p,
    input wire [`ISK_CTXS*`ISK_BITLEN_W-1:0] ctx_bitlen_n,

    // digest byte length from isk_dma
    input wire                        s_dig_valid,
    input wire [   `ISK_SLOT_W-1:0]   s_dig_slot,
    input wire [`ISK_DESC_LEN_W-1:0]  s_dig_len,

    // modulus table read port (n)
    output wire [   `ISK_CTX_W-1:0] m_mod_ctx,
    output wire                     m_mod_msel,
    input  wire [   `ISK_REG_W-1:0] m_mod_m,

    // operand memory
    output wire                        m_rd_valid,
    input  wire                        m_rd_ready,
    output wire [    `ISK_SLOT_W-1:0]  m_rd_slot,
    output wire [ `ISK_REG_IDX_W-1:0]  m_rd_reg,
    output wire [`ISK_BEAT_IDX_W-1:0]  m_rd_beat,
    output wire                        m_rd_final,
    input  wire                        m_rd_rsp_valid,
    input  wire [    `ISK_BEAT_W-1:0]  m_rd_rsp_data,
    output wire                        m_wr_valid,
    input  wire                        m_wr_ready,
    output wire [    `ISK_SLOT_W-1:0]  m_wr_slot,
    output wire [ `ISK_REG_IDX_W-1:0]  m_wr_reg,
    output wire [`ISK_BEAT_IDX_W-1:0]  m_wr_beat,
    output wire [    `ISK_BEAT_W-1:0]  m_wr_data,
    output wire                        m_wr_final,

    // completion with flags and digit index
    output wire                       m_done_valid,
    output wire [   `ISK_SLOT_W-1:0]  m_done_slot,
    output wire [ `ISK_STATUS_W-1:0]  m_done_status,
    output wire [  `ISK_FLAGS_W-1:0]  m_done_fmask,
    output wire [  `ISK_FLAGS_W-1:0]  m_done_fval,
    output wire                       m_done_idx_we,
    output wire                       m_done_idx_stream,
    output wire [    `ISK_IDX_W-1:0]  m_done_idx
);

endmodule
