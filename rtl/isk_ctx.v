// Curve context store
`include "isk_defs.vh"

module isk_ctx (
    input wire clk,
    input wire rst_n,

    // context state outputs
    output wire [`ISK_CTXS*`ISK_CTX_ST_W-1:0]  ctx_state,
    output wire [             `ISK_CTXS-1:0]   ctx_busy,
    output wire [  `ISK_CTXS*`ISK_GEN_W-1:0]   ctx_gen,
    output wire [  `ISK_CTXS*`ISK_NW_W-1:0]    ctx_nw_p,
    output wire [  `ISK_CTXS*`ISK_NW_W-1:0]    ctx_nw_n,
    output wire [`ISK_CTXS*`ISK_BITLEN_W-1:0]  ctx_bitlen_p,
    output wire [`ISK_CTXS*`ISK_BITLEN_W-1:0]  ctx_bitlen_n,
    output wire [`ISK_CTXS*`ISK_ACLASS_W-1:0]  ctx_aclass,

    // reference counting and load bracketing from isk_seq
    input wire                   s_ref_inc_valid,
    input wire [`ISK_CTX_W-1:0]  s_ref_inc_ctx,
    input wire                   s_ref_dec_valid,
    input wire [`ISK_CTX_W-1:0]  s_ref_dec_ctx,
    input wire                   s_load_begin_valid,
    input wire [`ISK_CTX_W-1:0]  s_load_begin_ctx,
    input wire                   s_load_end_valid,
    input wire [`ISK_CTX_W-1:0]  s_load_end_ctx,
    input wire                   s_load_end_ok,

    // software invalidate from isk_regs
    input  wire                  s_inval_valid,
    input  wire [`ISK_CTXS-1:0]  s_inval_mask,
    output wire [`ISK_CTXS-1:0]  inval_refused,

    // modulus table writes and a-class from isk_pre
    input wire                       s_mod_wr_valid,
    input wire [   `ISK_CTX_W-1:0]   s_mod_wr_ctx,
    input wire                       s_mod_wr_msel,
    input wire [   `ISK_REG_W-1:0]   s_mod_wr_m,
    input wire [`ISK_MPRIME_W-1:0]   s_mod_wr_mprime,
    input wire [    `ISK_NW_W-1:0]   s_mod_wr_nw,
    input wire [`ISK_BITLEN_W-1:0]   s_mod_wr_bitlen,
    input wire                       s_aclass_wr_valid,
    input wire [   `ISK_CTX_W-1:0]   s_aclass_wr_ctx,
    input wire [`ISK_ACLASS_W-1:0]   s_aclass_wr_class,

    // modulus table read ports, data one cycle after the address
    input  wire [`ISK_MOD_PORTS*`ISK_CTX_W-1:0]     s_mod_ctx,
    input  wire [           `ISK_MOD_PORTS-1:0]     s_mod_msel,
    output wire [`ISK_MOD_PORTS*`ISK_REG_W-1:0]     s_mod_m,
    output wire [`ISK_MOD_PORTS*`ISK_MPRIME_W-1:0]  s_mod_mprime,

    // CLD and CST micro-ops
    input  wire                        s_uop_valid,
    output wire                        s_uop_ready,
    input  wire [    `ISK_SLOT_W-1:0]  s_uop_slot,
    input  wire [     `ISK_CTX_W-1:0]  s_uop_ctx,
    input  wire [      `ISK_NW_W-1:0]  s_uop_nw,
    input  wire [ `ISK_UOP_OP_W-1:0]   s_uop_op,
    input  wire [`ISK_REG_IDX_W-1:0]   s_uop_dst,
    input  wire [`ISK_REG_IDX_W-1:0]   s_uop_srca,
    input  wire [`ISK_UOP_IMM_W-1:0]   s_uop_imm,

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
