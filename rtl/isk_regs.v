// AXI4-Lite register file
`include "isk_defs.vh"

module isk_regs #(
    parameter integer FULL_BUILD = 0
) (
    input wire clk,
    input wire rst_n,

    // AXI4-Lite slave
    input  wire [`ISK_AXIL_ADDR_W-1:0]  s_axil_awaddr,
    input  wire                         s_axil_awvalid,
    output wire                         s_axil_awready,
    input  wire [`ISK_AXIL_DATA_W-1:0]  s_axil_wdata,
    input  wire [                 3:0]  s_axil_wstrb,
    input  wire                         s_axil_wvalid,
    output wire                         s_axil_wready,
    output wire [                 1:0]  s_axil_bresp,
    output wire                         s_axil_bvalid,
    input  wire                         s_axil_bready,
    input  wire [`ISK_AXIL_ADDR_W-1:0]  s_axil_araddr,
    input  wire                         s_axil_arvalid,
    output wire                         s_axil_arready,
    output wire [`ISK_AXIL_DATA_W-1:0]  s_axil_rdata,
    output wire [                 1:0]  s_axil_rresp,
    output wire                         s_axil_rvalid,
    input  wire                         s_axil_rready,

    // ring configuration and control
    output wire [`ISK_RINGS*`ISK_AXI_ADDR_W-1:0]  cfg_sq_base,
    output wire [`ISK_RINGS*`ISK_AXI_ADDR_W-1:0]  cfg_cq_base,
    output wire [`ISK_RINGS*`ISK_RING_IDX_W-1:0]  cfg_size,
    output wire [`ISK_RINGS*`ISK_RING_IDX_W-1:0]  cfg_prod,
    output wire [                `ISK_RINGS-1:0]  cfg_level,
    output wire [              `ISK_RINGS*4-1:0]  cfg_weight,
    output wire [              `ISK_RINGS*4-1:0]  cfg_limit,
    output wire [                `ISK_RINGS-1:0]  ctl_enable_set,
    output wire [                `ISK_RINGS-1:0]  ctl_enable_clr,
    output wire [                `ISK_RINGS-1:0]  ctl_abort,
    output wire [                `ISK_RINGS-1:0]  ctl_idx_clear,

    // ring status
    input wire [`ISK_RINGS*`ISK_RING_IDX_W-1:0]  sts_fetch,
    input wire [`ISK_RINGS*`ISK_RING_IDX_W-1:0]  sts_comp,
    input wire [              `ISK_RINGS*2-1:0]  sts_state,
    input wire [              `ISK_RINGS*5-1:0]  sts_inflight,
    input wire [                `ISK_RINGS-1:0]  evt_cpl,
    input wire [                `ISK_RINGS-1:0]  evt_cpl_error,

    // context status and invalidate
    input  wire [`ISK_CTXS*`ISK_CTX_ST_W-1:0]  ctx_state,
    input  wire [             `ISK_CTXS-1:0]   ctx_busy,
    output wire                                m_inval_valid,
    output wire [             `ISK_CTXS-1:0]   m_inval_mask,
    input  wire [             `ISK_CTXS-1:0]   inval_refused,

    // one level interrupt per ring
    output wire [`ISK_RINGS-1:0] irq
);

endmodule
