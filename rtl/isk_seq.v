// Microcoded job sequencer
`include "isk_defs.vh"

module isk_seq #(
    parameter integer FULL_BUILD = 0
) (
    input wire clk,
    input wire rst_n,

    // job start from isk_ring
    input  wire                        s_start_valid,
    output wire                        s_start_ready,
    input  wire [    `ISK_SLOT_W-1:0]  s_start_slot,
    input  wire [    `ISK_RING_W-1:0]  s_start_ring,
    input  wire [     `ISK_OPC_W-1:0]  s_start_opcode,
    input  wire [     `ISK_CTX_W-1:0]  s_start_ctx,
    input  wire [`ISK_KEY_SLOT_W-1:0]  s_start_key,
    input  wire [                7:0]  s_start_flags,

    // job done to isk_ring
    output wire                       m_job_done_valid,
    output wire [   `ISK_SLOT_W-1:0]  m_job_done_slot,
    output wire [ `ISK_STATUS_W-1:0]  m_job_done_status,

    // ring abort
    input wire                    kill_valid,
    input wire [`ISK_SLOTS-1:0]   kill_mask,

    // context state and reference counting
    input  wire [`ISK_CTXS*`ISK_CTX_ST_W-1:0]  ctx_state,
    input  wire [             `ISK_CTXS-1:0]   ctx_busy,
    input  wire [  `ISK_CTXS*`ISK_NW_W-1:0]    ctx_nw_p,
    input  wire [  `ISK_CTXS*`ISK_NW_W-1:0]    ctx_nw_n,
    input  wire [`ISK_CTXS*`ISK_BITLEN_W-1:0]  ctx_bitlen_p,
    input  wire [`ISK_CTXS*`ISK_BITLEN_W-1:0]  ctx_bitlen_n,
    input  wire [`ISK_CTXS*`ISK_ACLASS_W-1:0]  ctx_aclass,
    output wire                                m_ref_inc_valid,
    output wire [            `ISK_CTX_W-1:0]   m_ref_inc_ctx,
    output wire                                m_ref_dec_valid,
    output wire [            `ISK_CTX_W-1:0]   m_ref_dec_ctx,
    output wire                                m_load_begin_valid,
    output wire [            `ISK_CTX_W-1:0]   m_load_begin_ctx,
    output wire                                m_load_end_valid,
    output wire [            `ISK_CTX_W-1:0]   m_load_end_ctx,
    output wire                                m_load_end_ok,

    // MUL issue port
    output wire                        m_mul_valid,
    input  wire                        m_mul_ready,
    output wire [    `ISK_SLOT_W-1:0]  m_mul_slot,
    output wire [     `ISK_CTX_W-1:0]  m_mul_ctx,
    output wire [      `ISK_NW_W-1:0]  m_mul_nw,
    output wire [`ISK_REG_IDX_W-1:0]   m_mul_dst,
    output wire [`ISK_REG_IDX_W-1:0]   m_mul_srca,
    output wire [`ISK_REG_IDX_W-1:0]   m_mul_srcb,
    output wire                        m_mul_msel,

    // ALU issue port
    output wire                        m_alu_valid,
    input  wire                        m_alu_ready,
    output wire [    `ISK_SLOT_W-1:0]  m_alu_slot,
    output wire [     `ISK_CTX_W-1:0]  m_alu_ctx,
    output wire [      `ISK_NW_W-1:0]  m_alu_nw,
    output wire [ `ISK_UOP_OP_W-1:0]   m_alu_op,
    output wire [`ISK_REG_IDX_W-1:0]   m_alu_dst,
    output wire [`ISK_REG_IDX_W-1:0]   m_alu_srca,
    output wire [`ISK_REG_IDX_W-1:0]   m_alu_srcb,
    output wire                        m_alu_msel,
    output wire [`ISK_UOP_IMM_W-1:0]   m_alu_imm,

    // AUX issue port, one valid per target unit
    output wire [ `ISK_AUX_UNITS-1:0]  m_aux_valid,
    input  wire [ `ISK_AUX_UNITS-1:0]  m_aux_ready,
    output wire [    `ISK_SLOT_W-1:0]  m_aux_slot,
    output wire [     `ISK_CTX_W-1:0]  m_aux_ctx,
    output wire [      `ISK_NW_W-1:0]  m_aux_nw,
    output wire [ `ISK_UOP_OP_W-1:0]   m_aux_op,
    output wire [`ISK_REG_IDX_W-1:0]   m_aux_dst,
    output wire [`ISK_REG_IDX_W-1:0]   m_aux_srca,
    output wire [`ISK_REG_IDX_W-1:0]   m_aux_srcb,
    output wire                        m_aux_msel,
    output wire [`ISK_UOP_IMM_W-1:0]   m_aux_imm,

    // operand memory scoreboard events
    input wire [`ISK_BANKS-1:0]                 s_ev_valid,
    input wire [`ISK_BANKS-1:0]                 s_ev_we,
    input wire [`ISK_BANKS*`ISK_SLOT_W-1:0]     s_ev_slot,
    input wire [`ISK_BANKS*`ISK_REG_IDX_W-1:0]  s_ev_reg,

    // unit completions
    input wire [`ISK_DONE_PORTS-1:0]                s_done_valid,
    input wire [`ISK_DONE_PORTS*`ISK_SLOT_W-1:0]    s_done_slot,
    input wire [`ISK_DONE_PORTS*`ISK_STATUS_W-1:0]  s_done_status,
    input wire [`ISK_DONE_PORTS*`ISK_FLAGS_W-1:0]   s_done_fmask,
    input wire [`ISK_DONE_PORTS*`ISK_FLAGS_W-1:0]   s_done_fval,
    input wire [`ISK_DONE_PORTS-1:0]                s_done_idx_we,
    input wire [`ISK_DONE_PORTS-1:0]                s_done_idx_stream,
    input wire [`ISK_DONE_PORTS*`ISK_IDX_W-1:0]     s_done_idx
);

endmodule
