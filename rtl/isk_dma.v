// AXI4 master for descriptors, operands and completions
`include "isk_defs.vh"

module isk_dma (
    input wire clk,
    input wire rst_n,

    // AXI4 master
    output wire [  `ISK_AXI_ID_W-1:0]  m_axi_awid,
    output wire [`ISK_AXI_ADDR_W-1:0]  m_axi_awaddr,
    output wire [                7:0]  m_axi_awlen,
    output wire [                2:0]  m_axi_awsize,
    output wire [                1:0]  m_axi_awburst,
    output wire                        m_axi_awvalid,
    input  wire                        m_axi_awready,
    output wire [`ISK_AXI_DATA_W-1:0]  m_axi_wdata,
    output wire [`ISK_AXI_STRB_W-1:0]  m_axi_wstrb,
    output wire                        m_axi_wlast,
    output wire                        m_axi_wvalid,
    input  wire                        m_axi_wready,
    input  wire [  `ISK_AXI_ID_W-1:0]  m_axi_bid,
    input  wire [                1:0]  m_axi_bresp,
    input  wire                        m_axi_bvalid,
    output wire                        m_axi_bready,
    output wire [  `ISK_AXI_ID_W-1:0]  m_axi_arid,
    output wire [`ISK_AXI_ADDR_W-1:0]  m_axi_araddr,
    output wire [                7:0]  m_axi_arlen,
    output wire [                2:0]  m_axi_arsize,
    output wire [                1:0]  m_axi_arburst,
    output wire                        m_axi_arvalid,
    input  wire                        m_axi_arready,
    input  wire [  `ISK_AXI_ID_W-1:0]  m_axi_rid,
    input  wire [`ISK_AXI_DATA_W-1:0]  m_axi_rdata,
    input  wire [                1:0]  m_axi_rresp,
    input  wire                        m_axi_rlast,
    input  wire                        m_axi_rvalid,
    output wire                        m_axi_rready,

    // descriptor fetch requests from isk_ring
    input  wire                         s_fetch_valid,
    output wire                         s_fetch_ready,
    input  wire [    `ISK_SLOT_W-1:0]   s_fetch_slot,
    input  wire [`ISK_AXI_ADDR_W-1:0]   s_fetch_addr,

    // descriptor beats and fetch completion to isk_ring
    output wire                         m_desc_wr_valid,
    output wire [    `ISK_SLOT_W-1:0]   m_desc_wr_slot,
    output wire [                1:0]   m_desc_wr_beat,
    output wire [`ISK_AXI_DATA_W-1:0]   m_desc_wr_data,
    output wire                         m_desc_done_valid,
    output wire [    `ISK_SLOT_W-1:0]   m_desc_done_slot,
    output wire                         m_desc_done_error,

    // descriptor read port into isk_ring, data one cycle after the slot
    output wire [`ISK_SLOT_W-1:0]  m_desc_rd_slot,
    input  wire [ `ISK_DESC_W-1:0]  m_desc_rd_data,

    // completion record writes from isk_ring
    input  wire                         s_cpl_valid,
    output wire                         s_cpl_ready,
    input  wire [    `ISK_RING_W-1:0]   s_cpl_ring,
    input  wire [`ISK_AXI_ADDR_W-1:0]   s_cpl_addr,
    input  wire [     `ISK_CPL_W-1:0]   s_cpl_data,
    output wire                         m_cpl_done_valid,
    output wire [    `ISK_RING_W-1:0]   m_cpl_done_ring,
    output wire                         m_cpl_done_error,

    // context bit lengths for element sizes and digest truncation
    input wire [`ISK_CTXS*`ISK_BITLEN_W-1:0] ctx_bitlen_p,
    input wire [`ISK_CTXS*`ISK_BITLEN_W-1:0] ctx_bitlen_n,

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

    // digest byte length to isk_scal
    output wire                        m_dig_valid,
    output wire [   `ISK_SLOT_W-1:0]   m_dig_slot,
    output wire [`ISK_DESC_LEN_W-1:0]  m_dig_len,

    // completion
    output wire                       m_done_valid,
    output wire [   `ISK_SLOT_W-1:0]  m_done_slot,
    output wire [ `ISK_STATUS_W-1:0]  m_done_status
);

endmodule
