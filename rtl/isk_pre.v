// Context preparation
`include "isk_defs.vh"

module isk_pre (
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

    // modulus table read port (p for the a-class)
    output wire [ `ISK_CTX_W-1:0] m_mod_ctx,
    output wire                   m_mod_msel,
    input  wire [ `ISK_REG_W-1:0] m_mod_m,

    // modulus table and a-class writes
    output wire                       m_mod_wr_valid,
    output wire [   `ISK_CTX_W-1:0]   m_mod_wr_ctx,
    output wire                       m_mod_wr_msel,
    output wire [   `ISK_REG_W-1:0]   m_mod_wr_m,
    output wire [`ISK_MPRIME_W-1:0]   m_mod_wr_mprime,
    output wire [    `ISK_NW_W-1:0]   m_mod_wr_nw,
    output wire [`ISK_BITLEN_W-1:0]   m_mod_wr_bitlen,
    output wire                       m_aclass_wr_valid,
    output wire [   `ISK_CTX_W-1:0]   m_aclass_wr_ctx,
    output wire [`ISK_ACLASS_W-1:0]   m_aclass_wr_class,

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

    // completion
    output wire                       m_done_valid,
    output wire [   `ISK_SLOT_W-1:0]  m_done_slot,
    output wire [ `ISK_STATUS_W-1:0]  m_done_status
);

endmodule
