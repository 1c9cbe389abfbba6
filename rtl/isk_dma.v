// AXI4 master for descriptors, operands and completions
`include "isk_defs.vh"

module isk_dma #(
    parameter integer FULL_BUILD = 0
) (
    input wire clk,
    input wire rst_n,

    // AXI4 master
    output wire [  `ISK_AXI_ID_W-1:0] m_axi_awid,
    output wire [`ISK_AXI_ADDR_W-1:0] m_axi_awaddr,
    output wire [                7:0] m_axi_awlen,
    output wire [                2:0] m_axi_awsize,
    output wire [                1:0] m_axi_awburst,
    output wire                       m_axi_awvalid,
    input  wire                       m_axi_awready,
    output wire [`ISK_AXI_DATA_W-1:0] m_axi_wdata,
    output wire [`ISK_AXI_STRB_W-1:0] m_axi_wstrb,
    output wire                       m_axi_wlast,
    output wire                       m_axi_wvalid,
    input  wire                       m_axi_wready,
    input  wire [  `ISK_AXI_ID_W-1:0] m_axi_bid,
    input  wire [                1:0] m_axi_bresp,
    input  wire                       m_axi_bvalid,
    output wire                       m_axi_bready,
    output wire [  `ISK_AXI_ID_W-1:0] m_axi_arid,
    output wire [`ISK_AXI_ADDR_W-1:0] m_axi_araddr,
    output wire [                7:0] m_axi_arlen,
    output wire [                2:0] m_axi_arsize,
    output wire [                1:0] m_axi_arburst,
    output wire                       m_axi_arvalid,
    input  wire                       m_axi_arready,
    input  wire [  `ISK_AXI_ID_W-1:0] m_axi_rid,
    input  wire [`ISK_AXI_DATA_W-1:0] m_axi_rdata,
    input  wire [                1:0] m_axi_rresp,
    input  wire                       m_axi_rlast,
    input  wire                       m_axi_rvalid,
    output wire                       m_axi_rready,

    // descriptor fetch requests from isk_ring
    input  wire                       s_fetch_valid,
    output wire                       s_fetch_ready,
    input  wire [    `ISK_SLOT_W-1:0] s_fetch_slot,
    input  wire [`ISK_AXI_ADDR_W-1:0] s_fetch_addr,

    // descriptor beats and fetch completion to isk_ring
    output wire                       m_desc_wr_valid,
    output wire [    `ISK_SLOT_W-1:0] m_desc_wr_slot,
    output wire [                1:0] m_desc_wr_beat,
    output wire [`ISK_AXI_DATA_W-1:0] m_desc_wr_data,
    output wire                       m_desc_done_valid,
    output wire [    `ISK_SLOT_W-1:0] m_desc_done_slot,
    output wire                       m_desc_done_error,

    // descriptor read port into isk_ring, data one cycle after the slot
    output wire [`ISK_SLOT_W-1:0] m_desc_rd_slot,
    input  wire [`ISK_DESC_W-1:0] m_desc_rd_data,

    // completion record writes from isk_ring
    input  wire                       s_cpl_valid,
    output wire                       s_cpl_ready,
    input  wire [    `ISK_RING_W-1:0] s_cpl_ring,
    input  wire [`ISK_AXI_ADDR_W-1:0] s_cpl_addr,
    input  wire [     `ISK_CPL_W-1:0] s_cpl_data,
    output wire                       m_cpl_done_valid,
    output wire [    `ISK_RING_W-1:0] m_cpl_done_ring,
    output wire                       m_cpl_done_error,
    output wire [                1:0] m_cpl_done_resp,
    output wire [`ISK_AXI_ADDR_W-1:0] m_cpl_done_addr,

    // failing transfers: reads of descriptors and operands, result writes
    output wire                       m_rd_err_valid,
    output wire [    `ISK_SLOT_W-1:0] m_rd_err_slot,
    output wire [                1:0] m_rd_err_resp,
    output wire [`ISK_AXI_ADDR_W-1:0] m_rd_err_addr,
    output wire                       m_wr_err_valid,
    output wire [    `ISK_SLOT_W-1:0] m_wr_err_slot,
    output wire [                1:0] m_wr_err_resp,
    output wire [`ISK_AXI_ADDR_W-1:0] m_wr_err_addr,

    // context bit lengths for element sizes and digest truncation
    input wire [`ISK_CTXS*`ISK_BITLEN_W-1:0] ctx_bitlen_p,
    input wire [`ISK_CTXS*`ISK_BITLEN_W-1:0] ctx_bitlen_n,

    // micro-op issue
    input  wire                      s_uop_valid,
    output wire                      s_uop_ready,
    input  wire [   `ISK_SLOT_W-1:0] s_uop_slot,
    input  wire [    `ISK_CTX_W-1:0] s_uop_ctx,
    input  wire [     `ISK_NW_W-1:0] s_uop_nw,
    input  wire [ `ISK_UOP_OP_W-1:0] s_uop_op,
    input  wire [`ISK_REG_IDX_W-1:0] s_uop_dst,
    input  wire [`ISK_REG_IDX_W-1:0] s_uop_srca,
    input  wire [`ISK_REG_IDX_W-1:0] s_uop_srcb,
    input  wire                      s_uop_msel,
    input  wire [`ISK_UOP_IMM_W-1:0] s_uop_imm,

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

    // digest byte length to isk_scal
    output wire                       m_dig_valid,
    output wire [    `ISK_SLOT_W-1:0] m_dig_slot,
    output wire [`ISK_DESC_LEN_W-1:0] m_dig_len,

    // completion
    output wire                     m_done_valid,
    output wire [  `ISK_SLOT_W-1:0] m_done_slot,
    output wire [`ISK_STATUS_W-1:0] m_done_status,

    // key zeroize command
    input wire zeroize
);

  localparam integer LONG_ID_BIT = 2;
  localparam [`ISK_AXI_ID_W-1:0] LONG_WRITE_ID = 4'b0100;

  // decode: descriptor fields, part, truncation and address
  wire ld_free;
  wire st_free;
  wire long_free;
  wire lstore_free;
  wire dec_valid;
  wire dec_store;
  wire [`ISK_SLOT_W-1:0] dec_slot;
  wire [`ISK_NW_W-1:0] dec_nw;
  wire [`ISK_REG_IDX_W-1:0] dec_reg;
  wire [`ISK_REG_IDX_W-1:0] dec_srcb;
  wire [1:0] dec_kind;
  wire [`ISK_AXI_ADDR_W-1:0] dec_addr;
  wire [`ISK_DESC_LEN_W-1:0] dec_len;
  wire [`ISK_DESC_LEN_W-1:0] dec_dig_len;
  wire [`ISK_STATUS_W-1:0] dec_status;
  wire dec_long;
  wire dec_elen;
  wire dec_le;
  wire dec_lstore;
  wire [3:0] dec_elem;

  isk_dma_decode u_decode (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_uop_valid   (s_uop_valid),
      .s_uop_ready   (s_uop_ready),
      .s_uop_slot    (s_uop_slot),
      .s_uop_ctx     (s_uop_ctx),
      .s_uop_nw      (s_uop_nw),
      .s_uop_op      (s_uop_op),
      .s_uop_dst     (s_uop_dst),
      .s_uop_srca    (s_uop_srca),
      .s_uop_srcb    (s_uop_srcb),
      .s_uop_msel    (s_uop_msel),
      .s_uop_imm     (s_uop_imm),
      .m_desc_rd_slot(m_desc_rd_slot),
      .m_desc_rd_data(m_desc_rd_data),
      .ctx_bitlen_p  (ctx_bitlen_p),
      .ctx_bitlen_n  (ctx_bitlen_n),
      .s_ld_free     (ld_free),
      .s_st_free     (st_free),
      .s_long_free   (long_free),
      .s_lstore_free (lstore_free),
      .m_valid       (dec_valid),
      .m_store       (dec_store),
      .m_slot        (dec_slot),
      .m_nw          (dec_nw),
      .m_reg         (dec_reg),
      .m_srcb        (dec_srcb),
      .m_kind        (dec_kind),
      .m_addr        (dec_addr),
      .m_len         (dec_len),
      .m_dig_len     (dec_dig_len),
      .m_status      (dec_status),
      .m_long        (dec_long),
      .m_elen        (dec_elen),
      .m_le          (dec_le),
      .m_lstore      (dec_lstore),
      .m_elem        (dec_elem)
  );

  // read engine and long load engine
  wire long_ar_valid;
  wire long_ar_grant;
  wire [`ISK_AXI_ADDR_W-5:0] long_ar_addr;
  wire [4:0] long_ar_beats;
  wire long_r_valid;
  wire [`ISK_AXI_DATA_W-1:0] long_r_data;
  wire [1:0] long_r_resp;
  wire long_r_last;
  wire rd_wr_valid;
  wire rd_wr_ready;
  wire [`ISK_SLOT_W-1:0] rd_wr_slot;
  wire [`ISK_REG_IDX_W-1:0] rd_wr_reg;
  wire [`ISK_BEAT_IDX_W-1:0] rd_wr_beat;
  wire [`ISK_BEAT_W-1:0] rd_wr_data;
  wire rd_wr_final;
  wire rd_dig_valid;
  wire [`ISK_SLOT_W-1:0] rd_dig_slot;
  wire [`ISK_DESC_LEN_W-1:0] rd_dig_len;
  wire rd_err_valid;
  wire [`ISK_SLOT_W-1:0] rd_err_slot;
  wire [1:0] rd_err_resp;
  wire [`ISK_AXI_ADDR_W-1:0] rd_err_addr;
  wire ld_done_valid;
  wire ld_done_ready;
  wire [`ISK_SLOT_W-1:0] ld_done_slot;
  wire [`ISK_STATUS_W-1:0] ld_done_status;

  isk_dma_rd u_rd (
      .clk              (clk),
      .rst_n            (rst_n),
      .m_axi_arid       (m_axi_arid),
      .m_axi_araddr     (m_axi_araddr),
      .m_axi_arlen      (m_axi_arlen),
      .m_axi_arvalid    (m_axi_arvalid),
      .m_axi_arready    (m_axi_arready),
      .m_axi_rid        (m_axi_rid),
      .m_axi_rdata      (m_axi_rdata),
      .m_axi_rresp      (m_axi_rresp),
      .m_axi_rlast      (m_axi_rlast),
      .m_axi_rvalid     (m_axi_rvalid),
      .m_axi_rready     (m_axi_rready),
      .s_fetch_valid    (s_fetch_valid),
      .s_fetch_ready    (s_fetch_ready),
      .s_fetch_slot     (s_fetch_slot),
      .s_fetch_addr     (s_fetch_addr),
      .m_desc_wr_valid  (m_desc_wr_valid),
      .m_desc_wr_slot   (m_desc_wr_slot),
      .m_desc_wr_beat   (m_desc_wr_beat),
      .m_desc_wr_data   (m_desc_wr_data),
      .m_desc_done_valid(m_desc_done_valid),
      .m_desc_done_slot (m_desc_done_slot),
      .m_desc_done_error(m_desc_done_error),
      .s_ld_valid       (dec_valid && !dec_store && !dec_long),
      .s_ld_slot        (dec_slot),
      .s_ld_dst         (dec_reg),
      .s_ld_kind        (dec_kind),
      .s_ld_nw          (dec_nw),
      .s_ld_addr        (dec_addr),
      .s_ld_len         (dec_len),
      .s_ld_status      (dec_status),
      .s_ld_dig_len     (dec_dig_len),
      .s_ld_le          (dec_le),
      .m_ld_free        (ld_free),
      .s_long_ar_valid  (long_ar_valid),
      .s_long_ar_grant  (long_ar_grant),
      .s_long_ar_addr   (long_ar_addr),
      .s_long_ar_beats  (long_ar_beats),
      .m_long_r_valid   (long_r_valid),
      .m_long_r_data    (long_r_data),
      .m_long_r_resp    (long_r_resp),
      .m_long_r_last    (long_r_last),
      .m_wr_valid       (rd_wr_valid),
      .m_wr_ready       (rd_wr_ready),
      .m_wr_slot        (rd_wr_slot),
      .m_wr_reg         (rd_wr_reg),
      .m_wr_beat        (rd_wr_beat),
      .m_wr_data        (rd_wr_data),
      .m_wr_final       (rd_wr_final),
      .m_dig_valid      (rd_dig_valid),
      .m_dig_slot       (rd_dig_slot),
      .m_dig_len        (rd_dig_len),
      .m_err_valid      (rd_err_valid),
      .m_err_slot       (rd_err_slot),
      .m_err_resp       (rd_err_resp),
      .m_err_addr       (rd_err_addr),
      .m_done_valid     (ld_done_valid),
      .m_done_ready     (ld_done_ready),
      .m_done_slot      (ld_done_slot),
      .m_done_status    (ld_done_status)
  );

  wire lg_wr_valid;
  wire lg_wr_ready;
  wire [`ISK_SLOT_W-1:0] lg_wr_slot;
  wire [`ISK_REG_IDX_W-1:0] lg_wr_reg;
  wire [`ISK_BEAT_IDX_W-1:0] lg_wr_beat;
  wire [`ISK_BEAT_W-1:0] lg_wr_data;
  wire lg_wr_final;
  wire lg_dig_valid;
  wire [`ISK_SLOT_W-1:0] lg_dig_slot;
  wire [`ISK_DESC_LEN_W-1:0] lg_dig_len;
  wire lg_err_valid;
  wire [`ISK_SLOT_W-1:0] lg_err_slot;
  wire [1:0] lg_err_resp;
  wire [`ISK_AXI_ADDR_W-1:0] lg_err_addr;
  wire lg_done_valid;
  wire lg_done_ready;
  wire [`ISK_SLOT_W-1:0] lg_done_slot;
  wire [`ISK_STATUS_W-1:0] lg_done_status;

  isk_dma_lrd #(
      .FULL_BUILD(FULL_BUILD)
  ) u_lrd (
      .clk          (clk),
      .rst_n        (rst_n),
      .zeroize      (zeroize),
      .s_ld_valid   (dec_valid && !dec_store && dec_long),
      .s_ld_slot    (dec_slot),
      .s_ld_dst     (dec_reg),
      .s_ld_elen    (dec_elen),
      .s_ld_addr    (dec_addr),
      .s_ld_len     (dec_len),
      .m_ld_free    (long_free),
      .m_ar_valid   (long_ar_valid),
      .m_ar_grant   (long_ar_grant),
      .m_ar_addr    (long_ar_addr),
      .m_ar_beats   (long_ar_beats),
      .s_r_valid    (long_r_valid),
      .s_r_data     (long_r_data),
      .s_r_resp     (long_r_resp),
      .s_r_last     (long_r_last),
      .m_err_valid  (lg_err_valid),
      .m_err_slot   (lg_err_slot),
      .m_err_resp   (lg_err_resp),
      .m_err_addr   (lg_err_addr),
      .m_wr_valid   (lg_wr_valid),
      .m_wr_ready   (lg_wr_ready),
      .m_wr_slot    (lg_wr_slot),
      .m_wr_reg     (lg_wr_reg),
      .m_wr_beat    (lg_wr_beat),
      .m_wr_data    (lg_wr_data),
      .m_wr_final   (lg_wr_final),
      .m_dig_valid  (lg_dig_valid),
      .m_dig_ready  (!rd_dig_valid),
      .m_dig_slot   (lg_dig_slot),
      .m_dig_len    (lg_dig_len),
      .m_done_valid (lg_done_valid),
      .m_done_ready (lg_done_ready),
      .m_done_slot  (lg_done_slot),
      .m_done_status(lg_done_status)
  );

  // Share the register write port by whole registers: switch owners only between registers
  //
  // The other engine takes the port in the same cycle when the owner has nothing to write. A
  // handover cycle would make a MODEXP's cycle count depend on the loads of the jobs before it.
  reg  wr_long_reg;
  wire wr_owner_idle = wr_long_reg ? !lg_wr_valid : !rd_wr_valid;
  wire wr_use_long = wr_owner_idle ? lg_wr_valid : wr_long_reg;
  wire wr_other_valid = wr_use_long ? rd_wr_valid : lg_wr_valid;
  wire wr_final_hs = m_wr_valid && m_wr_ready && m_wr_final;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_long_reg <= 1'b0;
    end else if (wr_final_hs && wr_other_valid) begin
      wr_long_reg <= !wr_use_long;
    end else if (m_wr_valid) begin
      wr_long_reg <= wr_use_long;
    end
  end

  assign m_wr_valid  = lg_wr_valid || rd_wr_valid;
  assign m_wr_slot   = wr_use_long ? lg_wr_slot : rd_wr_slot;
  assign m_wr_reg    = wr_use_long ? lg_wr_reg : rd_wr_reg;
  assign m_wr_beat   = wr_use_long ? lg_wr_beat : rd_wr_beat;
  assign m_wr_data   = wr_use_long ? lg_wr_data : rd_wr_data;
  assign m_wr_final  = wr_use_long ? lg_wr_final : rd_wr_final;
  assign rd_wr_ready = m_wr_ready && !wr_use_long;
  assign lg_wr_ready = m_wr_ready && wr_use_long;

  // Send lengths of both engines; a long one waits a cycle for a digest length
  assign m_dig_valid = rd_dig_valid || lg_dig_valid;
  assign m_dig_slot  = rd_dig_valid ? rd_dig_slot : lg_dig_slot;
  assign m_dig_len   = rd_dig_valid ? rd_dig_len : lg_dig_len;

  // Merge the failing beats, which come from distinct R beats and never meet
  assign m_rd_err_valid = rd_err_valid || lg_err_valid;
  assign m_rd_err_slot  = lg_err_valid ? lg_err_slot : rd_err_slot;
  assign m_rd_err_resp  = lg_err_valid ? lg_err_resp : rd_err_resp;
  assign m_rd_err_addr  = lg_err_valid ? lg_err_addr : rd_err_addr;

  // write engine and long store engine
  wire [`ISK_AXI_ID_W-1:0] wr_awid;
  wire [`ISK_AXI_ADDR_W-1:0] wr_awaddr;
  wire [7:0] wr_awlen;
  wire wr_awvalid;
  wire [`ISK_AXI_DATA_W-1:0] wr_wdata;
  wire [`ISK_AXI_STRB_W-1:0] wr_wstrb;
  wire wr_wlast;
  wire wr_wvalid;
  wire wr_bready;
  wire wr_rd_valid;
  wire [`ISK_SLOT_W-1:0] wr_rd_slot;
  wire [`ISK_REG_IDX_W-1:0] wr_rd_reg;
  wire [`ISK_BEAT_IDX_W-1:0] wr_rd_beat;
  wire wr_rd_final;
  wire wr_err_valid;
  wire [`ISK_SLOT_W-1:0] wr_err_slot;
  wire [1:0] wr_err_resp;
  wire [`ISK_AXI_ADDR_W-1:0] wr_err_addr;
  wire wr_idle;
  wire [2:0] writes;
  wire lw_aw_issue;
  wire lw_hold;
  wire lw_owner;
  wire [`ISK_AXI_ADDR_W-1:0] lw_awaddr;
  wire [7:0] lw_awlen;
  wire lw_awvalid;
  wire [`ISK_AXI_DATA_W-1:0] lw_wdata;
  wire [`ISK_AXI_STRB_W-1:0] lw_wstrb;
  wire lw_wlast;
  wire lw_wvalid;
  wire lw_rd_valid;
  wire [`ISK_SLOT_W-1:0] lw_rd_slot;
  wire [`ISK_REG_IDX_W-1:0] lw_rd_reg;
  wire [`ISK_BEAT_IDX_W-1:0] lw_rd_beat;
  wire lw_rd_final;
  wire lw_err_valid;
  wire [`ISK_SLOT_W-1:0] lw_err_slot;
  wire [1:0] lw_err_resp;
  wire [`ISK_AXI_ADDR_W-1:0] lw_err_addr;
  wire lw_done_valid;
  wire lw_done_ready;
  wire [`ISK_SLOT_W-1:0] lw_done_slot;
  wire [`ISK_STATUS_W-1:0] lw_done_status;
  wire b_long = m_axi_bid[LONG_ID_BIT];

  isk_dma_lwr u_lwr (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_st_valid    (dec_valid && dec_store && dec_lstore),
      .s_st_slot     (dec_slot),
      .s_st_srca     (dec_reg),
      .s_st_srcb     (dec_srcb),
      .s_st_elem     (dec_elem),
      .s_st_addr     (dec_addr),
      .m_st_free     (lstore_free),
      .m_hold        (lw_hold),
      .s_other_idle  (wr_idle),
      .m_owner       (lw_owner),
      .s_writes      (writes),
      .m_aw_issue    (lw_aw_issue),
      .m_axi_awaddr  (lw_awaddr),
      .m_axi_awlen   (lw_awlen),
      .m_axi_awvalid (lw_awvalid),
      .m_axi_awready (m_axi_awready && lw_owner),
      .m_axi_wdata   (lw_wdata),
      .m_axi_wstrb   (lw_wstrb),
      .m_axi_wlast   (lw_wlast),
      .m_axi_wvalid  (lw_wvalid),
      .m_axi_wready  (m_axi_wready && lw_owner),
      .s_b_valid     (m_axi_bvalid && m_axi_bready && b_long),
      .s_b_resp      (m_axi_bresp),
      .m_rd_valid    (lw_rd_valid),
      .m_rd_ready    (m_rd_ready && lw_owner),
      .m_rd_slot     (lw_rd_slot),
      .m_rd_reg      (lw_rd_reg),
      .m_rd_beat     (lw_rd_beat),
      .m_rd_final    (lw_rd_final),
      .m_rd_rsp_valid(m_rd_rsp_valid),
      .m_rd_rsp_data (m_rd_rsp_data),
      .m_err_valid   (lw_err_valid),
      .m_err_slot    (lw_err_slot),
      .m_err_resp    (lw_err_resp),
      .m_err_addr    (lw_err_addr),
      .m_done_valid  (lw_done_valid),
      .m_done_ready  (lw_done_ready),
      .m_done_slot   (lw_done_slot),
      .m_done_status (lw_done_status)
  );

  // Hand the write channels and the register read port to the long store engine while it owns them
  assign m_axi_awid = lw_owner ? LONG_WRITE_ID : wr_awid;
  assign m_axi_awaddr = lw_owner ? lw_awaddr : wr_awaddr;
  assign m_axi_awlen = lw_owner ? lw_awlen : wr_awlen;
  assign m_axi_awvalid = lw_owner ? lw_awvalid : wr_awvalid;
  assign m_axi_wdata = lw_owner ? lw_wdata : wr_wdata;
  assign m_axi_wstrb = lw_owner ? lw_wstrb : wr_wstrb;
  assign m_axi_wlast = lw_owner ? lw_wlast : wr_wlast;
  assign m_axi_wvalid = lw_owner ? lw_wvalid : wr_wvalid;
  assign m_axi_bready = wr_bready;
  assign m_rd_valid = lw_owner ? lw_rd_valid : wr_rd_valid;
  assign m_rd_slot = lw_owner ? lw_rd_slot : wr_rd_slot;
  assign m_rd_reg = lw_owner ? lw_rd_reg : wr_rd_reg;
  assign m_rd_beat = lw_owner ? lw_rd_beat : wr_rd_beat;
  assign m_rd_final = lw_owner ? lw_rd_final : wr_rd_final;

  // Merge failing bursts, which come from distinct write responses and never meet
  assign m_wr_err_valid = wr_err_valid || lw_err_valid;
  assign m_wr_err_slot = lw_err_valid ? lw_err_slot : wr_err_slot;
  assign m_wr_err_resp = lw_err_valid ? lw_err_resp : wr_err_resp;
  assign m_wr_err_addr = lw_err_valid ? lw_err_addr : wr_err_addr;

  wire st_done_valid;
  wire st_done_ready;
  wire [`ISK_SLOT_W-1:0] st_done_slot;
  wire [`ISK_STATUS_W-1:0] st_done_status;

  isk_dma_wr u_wr (
      .clk             (clk),
      .rst_n           (rst_n),
      .m_axi_awid      (wr_awid),
      .m_axi_awaddr    (wr_awaddr),
      .m_axi_awlen     (wr_awlen),
      .m_axi_awvalid   (wr_awvalid),
      .m_axi_awready   (m_axi_awready && !lw_owner),
      .m_axi_wdata     (wr_wdata),
      .m_axi_wstrb     (wr_wstrb),
      .m_axi_wlast     (wr_wlast),
      .m_axi_wvalid    (wr_wvalid),
      .m_axi_wready    (m_axi_wready && !lw_owner),
      .m_axi_bid       (m_axi_bid),
      .m_axi_bresp     (m_axi_bresp),
      .m_axi_bvalid    (m_axi_bvalid),
      .m_axi_bready    (wr_bready),
      .s_cpl_valid     (s_cpl_valid),
      .s_cpl_ready     (s_cpl_ready),
      .s_cpl_ring      (s_cpl_ring),
      .s_cpl_addr      (s_cpl_addr),
      .s_cpl_data      (s_cpl_data),
      .m_cpl_done_valid(m_cpl_done_valid),
      .m_cpl_done_ring (m_cpl_done_ring),
      .m_cpl_done_error(m_cpl_done_error),
      .m_cpl_done_resp (m_cpl_done_resp),
      .m_cpl_done_addr (m_cpl_done_addr),
      .s_st_valid      (dec_valid && dec_store && !dec_lstore),
      .s_st_slot       (dec_slot),
      .s_st_srca       (dec_reg),
      .s_st_nw         (dec_nw),
      .s_st_addr       (dec_addr),
      .s_st_len        (dec_len[7:0]),
      .s_st_le         (dec_le),
      .m_st_free       (st_free),
      .m_rd_valid      (wr_rd_valid),
      .m_rd_ready      (m_rd_ready && !lw_owner),
      .m_rd_slot       (wr_rd_slot),
      .m_rd_reg        (wr_rd_reg),
      .m_rd_beat       (wr_rd_beat),
      .m_rd_final      (wr_rd_final),
      .m_rd_rsp_valid  (m_rd_rsp_valid),
      .m_rd_rsp_data   (m_rd_rsp_data),
      .m_err_valid     (wr_err_valid),
      .m_err_slot      (wr_err_slot),
      .m_err_resp      (wr_err_resp),
      .m_err_addr      (wr_err_addr),
      .s_hold          (lw_hold),
      .m_idle          (wr_idle),
      .s_other_aw      (lw_aw_issue),
      .m_writes        (writes),
      .m_done_valid    (st_done_valid),
      .m_done_ready    (st_done_ready),
      .m_done_slot     (st_done_slot),
      .m_done_status   (st_done_status)
  );

  assign m_axi_awsize  = 3'd4;
  assign m_axi_awburst = 2'b01;
  assign m_axi_arsize  = 3'd4;
  assign m_axi_arburst = 2'b01;

  // alternate done reports between loads and stores
  reg done_valid_reg;
  reg [`ISK_SLOT_W-1:0] done_slot_reg;
  reg [`ISK_STATUS_W-1:0] done_status_reg;
  reg prefer_store_reg;

  assign ld_done_ready = ld_done_valid && (!st_done_valid || !prefer_store_reg);
  assign st_done_ready = st_done_valid && !ld_done_ready;

  // Long loads take the port when neither engine reports
  assign lg_done_ready = lg_done_valid && !ld_done_valid && !st_done_valid;
  assign lw_done_ready = lw_done_valid && !ld_done_valid && !st_done_valid && !lg_done_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      done_valid_reg <= 1'b0;
      done_slot_reg <= 0;
      done_status_reg <= 0;
      prefer_store_reg <= 1'b0;
    end else begin
      done_valid_reg <= ld_done_ready || st_done_ready || lg_done_ready || lw_done_ready;
      if (ld_done_ready) begin
        done_slot_reg <= ld_done_slot;
        done_status_reg <= ld_done_status;
        prefer_store_reg <= 1'b1;
      end else if (st_done_ready) begin
        done_slot_reg <= st_done_slot;
        done_status_reg <= st_done_status;
        prefer_store_reg <= 1'b0;
      end else if (lg_done_ready) begin
        done_slot_reg   <= lg_done_slot;
        done_status_reg <= lg_done_status;
      end else if (lw_done_ready) begin
        done_slot_reg   <= lw_done_slot;
        done_status_reg <= lw_done_status;
      end
    end
  end

  assign m_done_valid  = done_valid_reg;
  assign m_done_slot   = done_slot_reg;
  assign m_done_status = done_status_reg;

endmodule
