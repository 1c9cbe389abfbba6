// Modular ALU
`include "isk_defs.vh"

module isk_alu (
    input wire clk,
    input wire rst_n,

    // micro-op issue
    input  wire                        s_uop_valid,
    output wire                        s_uop_ready,
    input  wire [    `ISK_SLOT_W-1:0]  s_uop_slot,
    input  wire [     `ISK_CTX_W-1:0]  s_uop_ctx,
    input  wire [      `ISK_NW_W-1:0]  s_uop_nw,
    input  wire [`ISK_UOP_OP_W-1:0]    s_uop_op,
    input  wire [`ISK_REG_IDX_W-1:0]   s_uop_dst,
    input  wire [`ISK_REG_IDX_W-1:0]   s_uop_srca,
    input  wire [`ISK_REG_IDX_W-1:0]   s_uop_srcb,
    input  wire                        s_uop_msel,
    input  wire [`ISK_UOP_IMM_W-1:0]   s_uop_imm,

    // modulus table read port
    output wire [    `ISK_CTX_W-1:0] m_mod_ctx,
    output wire                      m_mod_msel,
    input  wire [     `ISK_REG_W-1:0] m_mod_m,

    // operand memory, two read ports and one write port
    output wire [1:0]                     m_rd_valid,
    input  wire [1:0]                     m_rd_ready,
    output wire [2*`ISK_SLOT_W-1:0]       m_rd_slot,
    output wire [2*`ISK_REG_IDX_W-1:0]    m_rd_reg,
    output wire [2*`ISK_BEAT_IDX_W-1:0]   m_rd_beat,
    output wire [1:0]                     m_rd_final,
    input  wire [1:0]                     m_rd_rsp_valid,
    input  wire [2*`ISK_BEAT_W-1:0]       m_rd_rsp_data,
    output wire                           m_wr_valid,
    input  wire                           m_wr_ready,
    output wire [    `ISK_SLOT_W-1:0]     m_wr_slot,
    output wire [ `ISK_REG_IDX_W-1:0]     m_wr_reg,
    output wire [`ISK_BEAT_IDX_W-1:0]     m_wr_beat,
    output wire [    `ISK_BEAT_W-1:0]     m_wr_data,
    output wire                           m_wr_final,

    // completion
    output wire                      m_done_valid,
    output wire [  `ISK_SLOT_W-1:0]  m_done_slot,
    output wire [ `ISK_FLAGS_W-1:0]  m_done_fmask,
    output wire [ `ISK_FLAGS_W-1:0]  m_done_fval,

    // activity
    output wire alu_busy
);

endmodule
