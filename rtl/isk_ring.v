// Ring scheduler and in-order completion
`include "isk_defs.vh"

module isk_ring #(
    parameter integer RINGS  = `ISK_RINGS,
    parameter integer SLOTS  = `ISK_SLOTS,
    parameter integer RING_W = `ISK_RING_W,
    parameter integer SLOT_W = `ISK_SLOT_W
) (
    input wire clk,
    input wire rst_n,

    // ring configuration from isk_regs
    input wire [  RINGS*`ISK_AXI_ADDR_W-1:0]  cfg_sq_base,
    input wire [  RINGS*`ISK_AXI_ADDR_W-1:0]  cfg_cq_base,
    input wire [  RINGS*`ISK_RING_IDX_W-1:0]  cfg_size,
    input wire [  RINGS*`ISK_RING_IDX_W-1:0]  cfg_prod,
    input wire [                 RINGS-1:0]   cfg_level,
    input wire [               RINGS*4-1:0]   cfg_weight,
    input wire [               RINGS*4-1:0]   cfg_limit,
    input wire [                 RINGS-1:0]   ctl_enable_set,
    input wire [                 RINGS-1:0]   ctl_enable_clr,
    input wire [                 RINGS-1:0]   ctl_abort,
    input wire [                 RINGS-1:0]   ctl_idx_clear,

    // ring status to isk_regs
    output wire [RINGS*`ISK_RING_IDX_W-1:0]  sts_fetch,
    output wire [RINGS*`ISK_RING_IDX_W-1:0]  sts_comp,
    output wire [              RINGS*2-1:0]  sts_state,
    output wire [              RINGS*5-1:0]  sts_inflight,
    output wire [                RINGS-1:0]  evt_cpl,
    output wire [                RINGS-1:0]  evt_cpl_error,

    // descriptor fetch through isk_dma
    output wire                         m_fetch_valid,
    input  wire                         m_fetch_ready,
    output wire [          SLOT_W-1:0]  m_fetch_slot,
    output wire [`ISK_AXI_ADDR_W-1:0]   m_fetch_addr,
    input  wire                         s_desc_wr_valid,
    input  wire [          SLOT_W-1:0]  s_desc_wr_slot,
    input  wire [                1:0]   s_desc_wr_beat,
    input  wire [`ISK_AXI_DATA_W-1:0]   s_desc_wr_data,
    input  wire                         s_desc_done_valid,
    input  wire [          SLOT_W-1:0]  s_desc_done_slot,
    input  wire                         s_desc_done_error,

    // descriptor read port for isk_dma
    input  wire [     SLOT_W-1:0]  s_desc_rd_slot,
    output wire [`ISK_DESC_W-1:0]  s_desc_rd_data,

    // job start to isk_seq
    output wire                        m_start_valid,
    input  wire                        m_start_ready,
    output wire [          SLOT_W-1:0] m_start_slot,
    output wire [          RING_W-1:0] m_start_ring,
    output wire [     `ISK_OPC_W-1:0]  m_start_opcode,
    output wire [     `ISK_CTX_W-1:0]  m_start_ctx,
    output wire [`ISK_KEY_SLOT_W-1:0]  m_start_key,
    output wire [                7:0]  m_start_flags,

    // job done from isk_seq
    input wire                       s_job_done_valid,
    input wire [        SLOT_W-1:0]  s_job_done_slot,
    input wire [`ISK_STATUS_W-1:0]   s_job_done_status,

    // abort of running jobs
    output wire              m_kill_valid,
    output wire [SLOTS-1:0]  m_kill_mask,

    // completion record writes through isk_dma
    output wire                         m_cpl_valid,
    input  wire                         m_cpl_ready,
    output wire [          RING_W-1:0]  m_cpl_ring,
    output wire [`ISK_AXI_ADDR_W-1:0]   m_cpl_addr,
    output wire [     `ISK_CPL_W-1:0]   m_cpl_data,
    input  wire                         s_cpl_done_valid,
    input  wire [          RING_W-1:0]  s_cpl_done_ring,
    input  wire                         s_cpl_done_error
);

endmodule
