// Engine core shared by both builds
`include "isk_defs.vh"

module isk_core #(
    parameter integer FULL_BUILD = 0
) (
    input wire clk,
    input wire rst_n,

    // AXI4-Lite control
    input  wire [`ISK_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  wire                        s_axil_awvalid,
    output wire                        s_axil_awready,
    input  wire [`ISK_AXIL_DATA_W-1:0] s_axil_wdata,
    input  wire [                 3:0] s_axil_wstrb,
    input  wire                        s_axil_wvalid,
    output wire                        s_axil_wready,
    output wire [                 1:0] s_axil_bresp,
    output wire                        s_axil_bvalid,
    input  wire                        s_axil_bready,
    input  wire [`ISK_AXIL_ADDR_W-1:0] s_axil_araddr,
    input  wire                        s_axil_arvalid,
    output wire                        s_axil_arready,
    output wire [`ISK_AXIL_DATA_W-1:0] s_axil_rdata,
    output wire [                 1:0] s_axil_rresp,
    output wire                        s_axil_rvalid,
    input  wire                        s_axil_rready,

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

    // key messages and entropy (build F)
    input  wire [`ISK_KEY_W-1:0] s_key_data,
    input  wire                  s_key_last,
    input  wire                  s_key_valid,
    output wire                  s_key_ready,
    input  wire [`ISK_RNG_W-1:0] s_rng_data,
    input  wire                  s_rng_valid,
    output wire                  s_rng_ready,

    // ring interrupts
    output wire [`ISK_RINGS-1:0] irq
);

  localparam integer LANES = 4;
  localparam integer NP = `ISK_OPM_PORTS;

  // ring configuration and status
  wire [`ISK_RINGS*`ISK_AXI_ADDR_W-1:0] cfg_sq_base;
  wire [`ISK_RINGS*`ISK_AXI_ADDR_W-1:0] cfg_cq_base;
  wire [`ISK_RINGS*`ISK_RING_IDX_W-1:0] cfg_size;
  wire [`ISK_RINGS*`ISK_RING_IDX_W-1:0] cfg_prod;
  wire [`ISK_RINGS-1:0] cfg_level;
  wire [`ISK_RINGS*4-1:0] cfg_weight;
  wire [`ISK_RINGS*4-1:0] cfg_limit;
  wire [`ISK_RINGS-1:0] ctl_enable_set;
  wire [`ISK_RINGS-1:0] ctl_enable_clr;
  wire [`ISK_RINGS-1:0] ctl_abort;
  wire [`ISK_RINGS-1:0] ctl_idx_clear;
  wire [`ISK_RINGS*`ISK_RING_IDX_W-1:0] sts_fetch;
  wire [`ISK_RINGS*`ISK_RING_IDX_W-1:0] sts_comp;
  wire [`ISK_RINGS*2-1:0] sts_state;
  wire [`ISK_RINGS*5-1:0] sts_inflight;
  wire [`ISK_RINGS-1:0] evt_cpl;
  wire [`ISK_RINGS-1:0] evt_cpl_error;

  // long rings and the long-slot limit
  wire [`ISK_RINGS-1:0] ring_long;
  wire [`ISK_LONG_LIMIT_W-1:0] long_limit;
  wire [`ISK_SLOT_W:0] long_used;

  // error records and failing transfers
  wire evt_err_valid;
  wire [`ISK_ERR_W-1:0] evt_err_info;
  wire [`ISK_AXI_ADDR_W-1:0] evt_err_addr;
  wire [1:0] cpl_done_resp;
  wire [`ISK_AXI_ADDR_W-1:0] cpl_done_addr;
  wire rd_err_valid;
  wire [`ISK_SLOT_W-1:0] rd_err_slot;
  wire [1:0] rd_err_resp;
  wire [`ISK_AXI_ADDR_W-1:0] rd_err_addr;
  wire wr_err_valid;
  wire [`ISK_SLOT_W-1:0] wr_err_slot;
  wire [1:0] wr_err_resp;
  wire [`ISK_AXI_ADDR_W-1:0] wr_err_addr;

  // context state
  wire [`ISK_CTXS*`ISK_CTX_ST_W-1:0] ctx_state;
  wire [`ISK_CTXS-1:0] ctx_busy;
  wire [`ISK_CTXS*`ISK_GEN_W-1:0] ctx_gen;
  wire [`ISK_CTXS*`ISK_NW_W-1:0] ctx_nw_p;
  wire [`ISK_CTXS*`ISK_NW_W-1:0] ctx_nw_n;
  wire [`ISK_CTXS*`ISK_BITLEN_W-1:0] ctx_bitlen_p;
  wire [`ISK_CTXS*`ISK_BITLEN_W-1:0] ctx_bitlen_n;
  wire [`ISK_CTXS*`ISK_ACLASS_W-1:0] ctx_aclass;
  wire [`ISK_CTXS*`ISK_FORM_W-1:0] ctx_form;
  wire [`ISK_CTXS-1:0] ctx_eddsa;
  wire inval_valid;
  wire [`ISK_CTXS-1:0] inval_mask;
  wire [`ISK_CTXS-1:0] inval_refused;
  wire ref_inc_valid;
  wire [`ISK_CTX_W-1:0] ref_inc_ctx;
  wire ref_dec_valid;
  wire [`ISK_CTX_W-1:0] ref_dec_ctx;
  wire load_begin_valid;
  wire [`ISK_CTX_W-1:0] load_begin_ctx;
  wire [`ISK_FORM_W-1:0] load_begin_form;
  wire load_end_valid;
  wire [`ISK_CTX_W-1:0] load_end_ctx;
  wire load_end_ok;

  // modulus table
  wire mod_wr_valid;
  wire [`ISK_CTX_W-1:0] mod_wr_ctx;
  wire mod_wr_msel;
  wire [`ISK_REG_W-1:0] mod_wr_m;
  wire [`ISK_MPRIME_W-1:0] mod_wr_mprime;
  wire [`ISK_NW_W-1:0] mod_wr_nw;
  wire [`ISK_BITLEN_W-1:0] mod_wr_bitlen;
  wire aclass_wr_valid;
  wire [`ISK_CTX_W-1:0] aclass_wr_ctx;
  wire [`ISK_ACLASS_W-1:0] aclass_wr_class;
  wire [`ISK_MOD_PORTS*`ISK_CTX_W-1:0] mod_ctx;
  wire [`ISK_MOD_PORTS-1:0] mod_msel;
  wire [`ISK_MOD_PORTS*`ISK_REG_W-1:0] mod_m;
  wire [`ISK_MOD_PORTS*`ISK_MPRIME_W-1:0] mod_mprime;

  // descriptor fetch and completion
  wire fetch_valid;
  wire fetch_ready;
  wire [`ISK_SLOT_W-1:0] fetch_slot;
  wire [`ISK_AXI_ADDR_W-1:0] fetch_addr;
  wire desc_wr_valid;
  wire [`ISK_SLOT_W-1:0] desc_wr_slot;
  wire [1:0] desc_wr_beat;
  wire [`ISK_AXI_DATA_W-1:0] desc_wr_data;
  wire desc_done_valid;
  wire [`ISK_SLOT_W-1:0] desc_done_slot;
  wire desc_done_error;
  wire [`ISK_SLOT_W-1:0] desc_rd_slot;
  wire [`ISK_DESC_W-1:0] desc_rd_data;
  wire cpl_valid;
  wire cpl_ready;
  wire [`ISK_RING_W-1:0] cpl_ring;
  wire [`ISK_AXI_ADDR_W-1:0] cpl_addr;
  wire [`ISK_CPL_W-1:0] cpl_data;
  wire cpl_done_valid;
  wire [`ISK_RING_W-1:0] cpl_done_ring;
  wire cpl_done_error;

  // job start, done and kill
  wire start_valid;
  wire start_ready;
  wire [`ISK_SLOT_W-1:0] start_slot;
  wire [`ISK_RING_W-1:0] start_ring;
  wire [`ISK_OPC_W-1:0] start_opcode;
  wire [`ISK_CTX_W-1:0] start_ctx;
  wire [`ISK_KEY_SLOT_W-1:0] start_key;
  wire [7:0] start_flags;
  wire [7:0] start_cofactor;
  wire job_done_valid;
  wire [`ISK_SLOT_W-1:0] job_done_slot;
  wire [`ISK_STATUS_W-1:0] job_done_status;
  wire kill_valid;
  wire [`ISK_SLOTS-1:0] kill_mask;

  // issue ports
  wire mul_valid;
  wire mul_ready;
  wire [`ISK_SLOT_W-1:0] mul_slot;
  wire [`ISK_CTX_W-1:0] mul_ctx;
  wire [`ISK_NW_W-1:0] mul_nw;
  wire [`ISK_REG_IDX_W-1:0] mul_dst;
  wire [`ISK_REG_IDX_W-1:0] mul_srca;
  wire [`ISK_REG_IDX_W-1:0] mul_srcb;
  wire mul_msel;
  wire mul_long;
  wire [`ISK_UOP_OP_W-1:0] mul_op;
  wire [`ISK_LIMM_W-1:0] mul_imm;
  wire [`ISK_LANE_W-1:0] mul_lane;
  wire [`ISK_LCTX_W-1:0] mul_lctx;
  wire [LANES*`ISK_LCTXS-1:0] long_ready;
  wire alu_valid;
  wire alu_ready;
  wire [`ISK_SLOT_W-1:0] alu_slot;
  wire [`ISK_CTX_W-1:0] alu_ctx;
  wire [`ISK_NW_W-1:0] alu_nw;
  wire [`ISK_UOP_OP_W-1:0] alu_op;
  wire [`ISK_REG_IDX_W-1:0] alu_dst;
  wire [`ISK_REG_IDX_W-1:0] alu_srca;
  wire [`ISK_REG_IDX_W-1:0] alu_srcb;
  wire alu_msel;
  wire [`ISK_UOP_IMM_W-1:0] alu_imm;
  wire [`ISK_AUX_UNITS-1:0] aux_valid;
  wire [`ISK_AUX_UNITS-1:0] aux_ready;
  wire [`ISK_SLOT_W-1:0] aux_slot;
  wire [`ISK_CTX_W-1:0] aux_ctx;
  wire [`ISK_NW_W-1:0] aux_nw;
  wire [`ISK_UOP_OP_W-1:0] aux_op;
  wire [`ISK_REG_IDX_W-1:0] aux_dst;
  wire [`ISK_REG_IDX_W-1:0] aux_srca;
  wire [`ISK_REG_IDX_W-1:0] aux_srcb;
  wire aux_msel;
  wire [`ISK_UOP_IMM_W-1:0] aux_imm;

  // operand memory ports
  wire [NP-1:0] opm_valid;
  wire [NP-1:0] opm_ready;
  wire [NP*`ISK_SLOT_W-1:0] opm_slot;
  wire [NP*`ISK_REG_IDX_W-1:0] opm_reg;
  wire [NP*`ISK_BEAT_IDX_W-1:0] opm_beat;
  wire [NP*`ISK_BEAT_W-1:0] opm_wdata;
  wire [NP-1:0] opm_final;
  wire [NP-1:0] opm_rsp_valid;
  wire [NP*`ISK_BEAT_W-1:0] opm_rsp_data;
  wire [`ISK_BANKS-1:0] ev_valid;
  wire [`ISK_BANKS-1:0] ev_we;
  wire [`ISK_BANKS*`ISK_SLOT_W-1:0] ev_slot;
  wire [`ISK_BANKS*`ISK_REG_IDX_W-1:0] ev_reg;
  wire [`ISK_BANKS-1:0] bank_busy;
  wire [`ISK_BANKS-1:0] bank_conflict;

  // unit completions
  wire [`ISK_DONE_PORTS-1:0] done_valid;
  wire [`ISK_DONE_PORTS*`ISK_SLOT_W-1:0] done_slot;
  wire [`ISK_DONE_PORTS*`ISK_STATUS_W-1:0] done_status;
  wire [`ISK_DONE_PORTS*`ISK_FLAGS_W-1:0] done_fmask;
  wire [`ISK_DONE_PORTS*`ISK_FLAGS_W-1:0] done_fval;
  wire [`ISK_DONE_PORTS-1:0] done_idx_we;
  wire [`ISK_DONE_PORTS-1:0] done_idx_stream;
  wire [`ISK_DONE_PORTS*`ISK_IDX_W-1:0] done_idx;

  wire [LANES-1:0] lane_done_valid;
  wire [LANES*`ISK_SLOT_W-1:0] lane_done_slot;
  wire [LANES*`ISK_FLAGS_W-1:0] lane_done_fmask;
  wire [LANES*`ISK_FLAGS_W-1:0] lane_done_fval;
  wire alu_done_valid;
  wire [`ISK_SLOT_W-1:0] alu_done_slot;
  wire [`ISK_FLAGS_W-1:0] alu_done_fmask;
  wire [`ISK_FLAGS_W-1:0] alu_done_fval;
  wire dma_done_valid;
  wire [`ISK_SLOT_W-1:0] dma_done_slot;
  wire [`ISK_STATUS_W-1:0] dma_done_status;
  wire ctx_done_valid;
  wire [`ISK_SLOT_W-1:0] ctx_done_slot;
  wire [`ISK_STATUS_W-1:0] ctx_done_status;
  wire pre_done_valid;
  wire [`ISK_SLOT_W-1:0] pre_done_slot;
  wire [`ISK_STATUS_W-1:0] pre_done_status;
  wire [`ISK_FLAGS_W-1:0] pre_done_fmask;
  wire [`ISK_FLAGS_W-1:0] pre_done_fval;
  wire scal_done_valid;
  wire [`ISK_SLOT_W-1:0] scal_done_slot;
  wire [`ISK_STATUS_W-1:0] scal_done_status;
  wire [`ISK_FLAGS_W-1:0] scal_done_fmask;
  wire [`ISK_FLAGS_W-1:0] scal_done_fval;
  wire scal_done_idx_we;
  wire scal_done_idx_stream;
  wire [`ISK_IDX_W-1:0] scal_done_idx;

  wire key_done_valid;
  wire [`ISK_SLOT_W-1:0] key_done_slot;
  wire [`ISK_STATUS_W-1:0] key_done_status;

  // key store controls and status
  wire zeroize;
  wire key_err_clear;
  wire [`ISK_KEY_SLOTS-1:0] key_valid;
  wire key_busy;
  wire key_msg_err;
  wire [2:0] key_err_reason;
  wire [7:0] key_err_count;
  wire [7:0] key_err_slot;

  wire dig_valid;
  wire [`ISK_SLOT_W-1:0] dig_slot;
  wire [`ISK_DESC_LEN_W-1:0] dig_len;

  wire [LANES-1:0] lane_busy;
  wire alu_busy;

  // gather unit completions
  assign done_valid = {
    key_done_valid,
    scal_done_valid,
    pre_done_valid,
    ctx_done_valid,
    dma_done_valid,
    alu_done_valid,
    lane_done_valid
  };
  assign done_slot = {
    key_done_slot,
    scal_done_slot,
    pre_done_slot,
    ctx_done_slot,
    dma_done_slot,
    alu_done_slot,
    lane_done_slot
  };
  assign done_status = {
    key_done_status,
    scal_done_status,
    pre_done_status,
    ctx_done_status,
    dma_done_status,
    {(LANES + 1) * `ISK_STATUS_W{1'b0}}
  };
  assign done_fmask = {
    {`ISK_FLAGS_W{1'b0}},
    scal_done_fmask,
    pre_done_fmask,
    {2 * `ISK_FLAGS_W{1'b0}},
    alu_done_fmask,
    lane_done_fmask
  };
  assign done_fval = {
    {`ISK_FLAGS_W{1'b0}},
    scal_done_fval,
    pre_done_fval,
    {2 * `ISK_FLAGS_W{1'b0}},
    alu_done_fval,
    lane_done_fval
  };
  assign done_idx_we = {1'b0, scal_done_idx_we, {(`ISK_DONE_PORTS - 2) {1'b0}}};
  assign done_idx_stream = {1'b0, scal_done_idx_stream, {(`ISK_DONE_PORTS - 2) {1'b0}}};
  assign done_idx = {{`ISK_IDX_W{1'b0}}, scal_done_idx, {(`ISK_DONE_PORTS - 2) * `ISK_IDX_W{1'b0}}};

  // Instantiate the key store in build F only
  generate
    if (FULL_BUILD != 0) begin : g_key
      isk_key u_key (
          .clk           (clk),
          .rst_n         (rst_n),
          .s_key_data    (s_key_data),
          .s_key_last    (s_key_last),
          .s_key_valid   (s_key_valid),
          .s_key_ready   (s_key_ready),
          .zeroize       (zeroize),
          .key_err_clear (key_err_clear),
          .key_valid     (key_valid),
          .key_busy      (key_busy),
          .key_msg_err   (key_msg_err),
          .key_err_reason(key_err_reason),
          .key_err_count (key_err_count),
          .key_err_slot  (key_err_slot),
          .s_uop_valid   (aux_valid[`ISK_AUX_KEY]),
          .s_uop_ready   (aux_ready[`ISK_AUX_KEY]),
          .s_uop_slot    (aux_slot),
          .s_uop_nw      (aux_nw),
          .s_uop_op      (aux_op),
          .s_uop_dst     (aux_dst),
          .s_uop_srca    (aux_srca),
          .s_uop_imm     (aux_imm),
          .m_rd_valid    (opm_valid[`ISK_OPM_P_KEY_R]),
          .m_rd_ready    (opm_ready[`ISK_OPM_P_KEY_R]),
          .m_rd_slot     (opm_slot[`ISK_OPM_P_KEY_R*`ISK_SLOT_W+:`ISK_SLOT_W]),
          .m_rd_reg      (opm_reg[`ISK_OPM_P_KEY_R*`ISK_REG_IDX_W+:`ISK_REG_IDX_W]),
          .m_rd_beat     (opm_beat[`ISK_OPM_P_KEY_R*`ISK_BEAT_IDX_W+:`ISK_BEAT_IDX_W]),
          .m_rd_final    (opm_final[`ISK_OPM_P_KEY_R]),
          .m_rd_rsp_valid(opm_rsp_valid[`ISK_OPM_P_KEY_R]),
          .m_rd_rsp_data (opm_rsp_data[`ISK_OPM_P_KEY_R*`ISK_BEAT_W+:`ISK_BEAT_W]),
          .m_wr_valid    (opm_valid[`ISK_OPM_P_KEY_W]),
          .m_wr_ready    (opm_ready[`ISK_OPM_P_KEY_W]),
          .m_wr_slot     (opm_slot[`ISK_OPM_P_KEY_W*`ISK_SLOT_W+:`ISK_SLOT_W]),
          .m_wr_reg      (opm_reg[`ISK_OPM_P_KEY_W*`ISK_REG_IDX_W+:`ISK_REG_IDX_W]),
          .m_wr_beat     (opm_beat[`ISK_OPM_P_KEY_W*`ISK_BEAT_IDX_W+:`ISK_BEAT_IDX_W]),
          .m_wr_data     (opm_wdata[`ISK_OPM_P_KEY_W*`ISK_BEAT_W+:`ISK_BEAT_W]),
          .m_wr_final    (opm_final[`ISK_OPM_P_KEY_W]),
          .m_done_valid  (key_done_valid),
          .m_done_slot   (key_done_slot),
          .m_done_status (key_done_status)
      );
    end else begin : g_no_key
      assign opm_valid[`ISK_OPM_P_KEY_W] = 1'b0;
      assign opm_slot[`ISK_OPM_P_KEY_W*`ISK_SLOT_W+:`ISK_SLOT_W] = {`ISK_SLOT_W{1'b0}};
      assign opm_reg[`ISK_OPM_P_KEY_W*`ISK_REG_IDX_W+:`ISK_REG_IDX_W] = {`ISK_REG_IDX_W{1'b0}};
      assign opm_beat[`ISK_OPM_P_KEY_W*`ISK_BEAT_IDX_W+:`ISK_BEAT_IDX_W] = {`ISK_BEAT_IDX_W{1'b0}};
      assign opm_wdata[`ISK_OPM_P_KEY_W*`ISK_BEAT_W+:`ISK_BEAT_W] = {`ISK_BEAT_W{1'b0}};
      assign opm_final[`ISK_OPM_P_KEY_W] = 1'b0;
      assign opm_valid[`ISK_OPM_P_KEY_R] = 1'b0;
      assign opm_slot[`ISK_OPM_P_KEY_R*`ISK_SLOT_W+:`ISK_SLOT_W] = {`ISK_SLOT_W{1'b0}};
      assign opm_reg[`ISK_OPM_P_KEY_R*`ISK_REG_IDX_W+:`ISK_REG_IDX_W] = {`ISK_REG_IDX_W{1'b0}};
      assign opm_beat[`ISK_OPM_P_KEY_R*`ISK_BEAT_IDX_W+:`ISK_BEAT_IDX_W] = {`ISK_BEAT_IDX_W{1'b0}};
      assign opm_final[`ISK_OPM_P_KEY_R] = 1'b0;
      assign aux_ready[`ISK_AUX_KEY] = 1'b0;
      assign key_done_valid = 1'b0;
      assign key_done_slot = {`ISK_SLOT_W{1'b0}};
      assign key_done_status = {`ISK_STATUS_W{1'b0}};
      assign s_key_ready = 1'b0;
      assign key_valid = {`ISK_KEY_SLOTS{1'b0}};
      assign key_busy = 1'b0;
      assign key_msg_err = 1'b0;
      assign key_err_reason = 3'd0;
      assign key_err_count = 8'd0;
      assign key_err_slot = 8'd0;
    end
  endgenerate

  // read ports carry no write data
  genvar gi;
  generate
    for (gi = `ISK_OPM_WPORTS; gi < NP; gi = gi + 1) begin : g_rd_wdata
      assign opm_wdata[gi*`ISK_BEAT_W+:`ISK_BEAT_W] = {`ISK_BEAT_W{1'b0}};
    end
  endgenerate

  isk_regs #(
      .FULL_BUILD(FULL_BUILD)
  ) u_regs (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_axil_awaddr  (s_axil_awaddr),
      .s_axil_awvalid (s_axil_awvalid),
      .s_axil_awready (s_axil_awready),
      .s_axil_wdata   (s_axil_wdata),
      .s_axil_wstrb   (s_axil_wstrb),
      .s_axil_wvalid  (s_axil_wvalid),
      .s_axil_wready  (s_axil_wready),
      .s_axil_bresp   (s_axil_bresp),
      .s_axil_bvalid  (s_axil_bvalid),
      .s_axil_bready  (s_axil_bready),
      .s_axil_araddr  (s_axil_araddr),
      .s_axil_arvalid (s_axil_arvalid),
      .s_axil_arready (s_axil_arready),
      .s_axil_rdata   (s_axil_rdata),
      .s_axil_rresp   (s_axil_rresp),
      .s_axil_rvalid  (s_axil_rvalid),
      .s_axil_rready  (s_axil_rready),
      .cfg_sq_base    (cfg_sq_base),
      .cfg_cq_base    (cfg_cq_base),
      .cfg_size       (cfg_size),
      .cfg_prod       (cfg_prod),
      .cfg_level      (cfg_level),
      .cfg_weight     (cfg_weight),
      .cfg_limit      (cfg_limit),
      .ctl_enable_set (ctl_enable_set),
      .ctl_enable_clr (ctl_enable_clr),
      .ctl_abort      (ctl_abort),
      .ctl_idx_clear  (ctl_idx_clear),
      .ring_long      (ring_long),
      .long_limit     (long_limit),
      .sts_fetch      (sts_fetch),
      .sts_comp       (sts_comp),
      .sts_state      (sts_state),
      .sts_inflight   (sts_inflight),
      .evt_cpl        (evt_cpl),
      .evt_cpl_error  (evt_cpl_error),
      .long_used      (long_used),
      .evt_err_valid  (evt_err_valid),
      .evt_err_info   (evt_err_info),
      .evt_err_addr   (evt_err_addr),
      .ctx_state      (ctx_state),
      .ctx_busy       (ctx_busy),
      .m_inval_valid  (inval_valid),
      .m_inval_mask   (inval_mask),
      .inval_refused  (inval_refused),
      .m_zeroize      (zeroize),
      .m_key_err_clear(key_err_clear),
      .key_valid      (key_valid),
      .key_busy       (key_busy),
      .key_msg_err    (key_msg_err),
      .key_err_reason (key_err_reason),
      .key_err_count  (key_err_count),
      .key_err_slot   (key_err_slot),
      .irq            (irq)
  );

  isk_ring u_ring (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_sq_base      (cfg_sq_base),
      .cfg_cq_base      (cfg_cq_base),
      .cfg_size         (cfg_size),
      .cfg_prod         (cfg_prod),
      .cfg_level        (cfg_level),
      .cfg_weight       (cfg_weight),
      .cfg_limit        (cfg_limit),
      .ctl_enable_set   (ctl_enable_set),
      .ctl_enable_clr   (ctl_enable_clr),
      .ctl_abort        (ctl_abort),
      .ctl_idx_clear    (ctl_idx_clear),
      .ring_long        (ring_long),
      .long_limit       (long_limit),
      .sts_fetch        (sts_fetch),
      .sts_comp         (sts_comp),
      .sts_state        (sts_state),
      .sts_inflight     (sts_inflight),
      .evt_cpl          (evt_cpl),
      .evt_cpl_error    (evt_cpl_error),
      .long_used        (long_used),
      .evt_err_valid    (evt_err_valid),
      .evt_err_info     (evt_err_info),
      .evt_err_addr     (evt_err_addr),
      .m_fetch_valid    (fetch_valid),
      .m_fetch_ready    (fetch_ready),
      .m_fetch_slot     (fetch_slot),
      .m_fetch_addr     (fetch_addr),
      .s_desc_wr_valid  (desc_wr_valid),
      .s_desc_wr_slot   (desc_wr_slot),
      .s_desc_wr_beat   (desc_wr_beat),
      .s_desc_wr_data   (desc_wr_data),
      .s_desc_done_valid(desc_done_valid),
      .s_desc_done_slot (desc_done_slot),
      .s_desc_done_error(desc_done_error),
      .s_desc_rd_slot   (desc_rd_slot),
      .s_desc_rd_data   (desc_rd_data),
      .m_start_valid    (start_valid),
      .m_start_ready    (start_ready),
      .m_start_slot     (start_slot),
      .m_start_ring     (start_ring),
      .m_start_opcode   (start_opcode),
      .m_start_ctx      (start_ctx),
      .m_start_key      (start_key),
      .m_start_flags    (start_flags),
      .m_start_cofactor (start_cofactor),
      .s_job_done_valid (job_done_valid),
      .s_job_done_slot  (job_done_slot),
      .s_job_done_status(job_done_status),
      .m_kill_valid     (kill_valid),
      .m_kill_mask      (kill_mask),
      .m_cpl_valid      (cpl_valid),
      .m_cpl_ready      (cpl_ready),
      .m_cpl_ring       (cpl_ring),
      .m_cpl_addr       (cpl_addr),
      .m_cpl_data       (cpl_data),
      .s_cpl_done_valid (cpl_done_valid),
      .s_cpl_done_ring  (cpl_done_ring),
      .s_cpl_done_error (cpl_done_error),
      .s_cpl_done_resp  (cpl_done_resp),
      .s_cpl_done_addr  (cpl_done_addr),
      .s_rd_err_valid   (rd_err_valid),
      .s_rd_err_slot    (rd_err_slot),
      .s_rd_err_resp    (rd_err_resp),
      .s_rd_err_addr    (rd_err_addr),
      .s_wr_err_valid   (wr_err_valid),
      .s_wr_err_slot    (wr_err_slot),
      .s_wr_err_resp    (wr_err_resp),
      .s_wr_err_addr    (wr_err_addr)
  );

  isk_dma u_dma (
      .clk              (clk),
      .rst_n            (rst_n),
      .m_axi_awid       (m_axi_awid),
      .m_axi_awaddr     (m_axi_awaddr),
      .m_axi_awlen      (m_axi_awlen),
      .m_axi_awsize     (m_axi_awsize),
      .m_axi_awburst    (m_axi_awburst),
      .m_axi_awvalid    (m_axi_awvalid),
      .m_axi_awready    (m_axi_awready),
      .m_axi_wdata      (m_axi_wdata),
      .m_axi_wstrb      (m_axi_wstrb),
      .m_axi_wlast      (m_axi_wlast),
      .m_axi_wvalid     (m_axi_wvalid),
      .m_axi_wready     (m_axi_wready),
      .m_axi_bid        (m_axi_bid),
      .m_axi_bresp      (m_axi_bresp),
      .m_axi_bvalid     (m_axi_bvalid),
      .m_axi_bready     (m_axi_bready),
      .m_axi_arid       (m_axi_arid),
      .m_axi_araddr     (m_axi_araddr),
      .m_axi_arlen      (m_axi_arlen),
      .m_axi_arsize     (m_axi_arsize),
      .m_axi_arburst    (m_axi_arburst),
      .m_axi_arvalid    (m_axi_arvalid),
      .m_axi_arready    (m_axi_arready),
      .m_axi_rid        (m_axi_rid),
      .m_axi_rdata      (m_axi_rdata),
      .m_axi_rresp      (m_axi_rresp),
      .m_axi_rlast      (m_axi_rlast),
      .m_axi_rvalid     (m_axi_rvalid),
      .m_axi_rready     (m_axi_rready),
      .s_fetch_valid    (fetch_valid),
      .s_fetch_ready    (fetch_ready),
      .s_fetch_slot     (fetch_slot),
      .s_fetch_addr     (fetch_addr),
      .m_desc_wr_valid  (desc_wr_valid),
      .m_desc_wr_slot   (desc_wr_slot),
      .m_desc_wr_beat   (desc_wr_beat),
      .m_desc_wr_data   (desc_wr_data),
      .m_desc_done_valid(desc_done_valid),
      .m_desc_done_slot (desc_done_slot),
      .m_desc_done_error(desc_done_error),
      .m_desc_rd_slot   (desc_rd_slot),
      .m_desc_rd_data   (desc_rd_data),
      .s_cpl_valid      (cpl_valid),
      .s_cpl_ready      (cpl_ready),
      .s_cpl_ring       (cpl_ring),
      .s_cpl_addr       (cpl_addr),
      .s_cpl_data       (cpl_data),
      .m_cpl_done_valid (cpl_done_valid),
      .m_cpl_done_ring  (cpl_done_ring),
      .m_cpl_done_error (cpl_done_error),
      .m_cpl_done_resp  (cpl_done_resp),
      .m_cpl_done_addr  (cpl_done_addr),
      .m_rd_err_valid   (rd_err_valid),
      .m_rd_err_slot    (rd_err_slot),
      .m_rd_err_resp    (rd_err_resp),
      .m_rd_err_addr    (rd_err_addr),
      .m_wr_err_valid   (wr_err_valid),
      .m_wr_err_slot    (wr_err_slot),
      .m_wr_err_resp    (wr_err_resp),
      .m_wr_err_addr    (wr_err_addr),
      .ctx_bitlen_p     (ctx_bitlen_p),
      .ctx_bitlen_n     (ctx_bitlen_n),
      .s_uop_valid      (aux_valid[`ISK_AUX_DMA]),
      .s_uop_ready      (aux_ready[`ISK_AUX_DMA]),
      .s_uop_slot       (aux_slot),
      .s_uop_ctx        (aux_ctx),
      .s_uop_nw         (aux_nw),
      .s_uop_op         (aux_op),
      .s_uop_dst        (aux_dst),
      .s_uop_srca       (aux_srca),
      .s_uop_srcb       (aux_srcb),
      .s_uop_msel       (aux_msel),
      .s_uop_imm        (aux_imm),
      .m_rd_valid       (opm_valid[`ISK_OPM_P_DMA_R]),
      .m_rd_ready       (opm_ready[`ISK_OPM_P_DMA_R]),
      .m_rd_slot        (opm_slot[`ISK_OPM_P_DMA_R*`ISK_SLOT_W+:`ISK_SLOT_W]),
      .m_rd_reg         (opm_reg[`ISK_OPM_P_DMA_R*`ISK_REG_IDX_W+:`ISK_REG_IDX_W]),
      .m_rd_beat        (opm_beat[`ISK_OPM_P_DMA_R*`ISK_BEAT_IDX_W+:`ISK_BEAT_IDX_W]),
      .m_rd_final       (opm_final[`ISK_OPM_P_DMA_R]),
      .m_rd_rsp_valid   (opm_rsp_valid[`ISK_OPM_P_DMA_R]),
      .m_rd_rsp_data    (opm_rsp_data[`ISK_OPM_P_DMA_R*`ISK_BEAT_W+:`ISK_BEAT_W]),
      .m_wr_valid       (opm_valid[`ISK_OPM_P_DMA_W]),
      .m_wr_ready       (opm_ready[`ISK_OPM_P_DMA_W]),
      .m_wr_slot        (opm_slot[`ISK_OPM_P_DMA_W*`ISK_SLOT_W+:`ISK_SLOT_W]),
      .m_wr_reg         (opm_reg[`ISK_OPM_P_DMA_W*`ISK_REG_IDX_W+:`ISK_REG_IDX_W]),
      .m_wr_beat        (opm_beat[`ISK_OPM_P_DMA_W*`ISK_BEAT_IDX_W+:`ISK_BEAT_IDX_W]),
      .m_wr_data        (opm_wdata[`ISK_OPM_P_DMA_W*`ISK_BEAT_W+:`ISK_BEAT_W]),
      .m_wr_final       (opm_final[`ISK_OPM_P_DMA_W]),
      .m_dig_valid      (dig_valid),
      .m_dig_slot       (dig_slot),
      .m_dig_len        (dig_len),
      .m_done_valid     (dma_done_valid),
      .m_done_slot      (dma_done_slot),
      .m_done_status    (dma_done_status)
  );

  isk_seq #(
      .FULL_BUILD(FULL_BUILD)
  ) u_seq (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_start_valid     (start_valid),
      .s_start_ready     (start_ready),
      .s_start_slot      (start_slot),
      .s_start_ring      (start_ring),
      .s_start_opcode    (start_opcode),
      .s_start_ctx       (start_ctx),
      .s_start_key       (start_key),
      .s_start_flags     (start_flags),
      .s_start_cofactor  (start_cofactor),
      .m_job_done_valid  (job_done_valid),
      .m_job_done_slot   (job_done_slot),
      .m_job_done_status (job_done_status),
      .kill_valid        (kill_valid),
      .kill_mask         (kill_mask),
      .ctx_state         (ctx_state),
      .ctx_busy          (ctx_busy),
      .ctx_nw_p          (ctx_nw_p),
      .ctx_nw_n          (ctx_nw_n),
      .ctx_bitlen_p      (ctx_bitlen_p),
      .ctx_bitlen_n      (ctx_bitlen_n),
      .ctx_aclass        (ctx_aclass),
      .ctx_form          (ctx_form),
      .ctx_eddsa         (ctx_eddsa),
      .m_ref_inc_valid   (ref_inc_valid),
      .m_ref_inc_ctx     (ref_inc_ctx),
      .m_ref_dec_valid   (ref_dec_valid),
      .m_ref_dec_ctx     (ref_dec_ctx),
      .m_load_begin_valid(load_begin_valid),
      .m_load_begin_ctx  (load_begin_ctx),
      .m_load_begin_form (load_begin_form),
      .m_load_end_valid  (load_end_valid),
      .m_load_end_ctx    (load_end_ctx),
      .m_load_end_ok     (load_end_ok),
      .m_mul_valid       (mul_valid),
      .m_mul_ready       (mul_ready),
      .m_mul_slot        (mul_slot),
      .m_mul_ctx         (mul_ctx),
      .m_mul_nw          (mul_nw),
      .m_mul_dst         (mul_dst),
      .m_mul_srca        (mul_srca),
      .m_mul_srcb        (mul_srcb),
      .m_mul_msel        (mul_msel),
      .m_mul_long        (mul_long),
      .m_mul_op          (mul_op),
      .m_mul_imm         (mul_imm),
      .m_mul_lane        (mul_lane),
      .m_mul_lctx        (mul_lctx),
      .long_ready        (long_ready),
      .m_alu_valid       (alu_valid),
      .m_alu_ready       (alu_ready),
      .m_alu_slot        (alu_slot),
      .m_alu_ctx         (alu_ctx),
      .m_alu_nw          (alu_nw),
      .m_alu_op          (alu_op),
      .m_alu_dst         (alu_dst),
      .m_alu_srca        (alu_srca),
      .m_alu_srcb        (alu_srcb),
      .m_alu_msel        (alu_msel),
      .m_alu_imm         (alu_imm),
      .m_aux_valid       (aux_valid),
      .m_aux_ready       (aux_ready),
      .m_aux_slot        (aux_slot),
      .m_aux_ctx         (aux_ctx),
      .m_aux_nw          (aux_nw),
      .m_aux_op          (aux_op),
      .m_aux_dst         (aux_dst),
      .m_aux_srca        (aux_srca),
      .m_aux_srcb        (aux_srcb),
      .m_aux_msel        (aux_msel),
      .m_aux_imm         (aux_imm),
      .s_ev_valid        (ev_valid),
      .s_ev_we           (ev_we),
      .s_ev_slot         (ev_slot),
      .s_ev_reg          (ev_reg),
      .s_done_valid      (done_valid),
      .s_done_slot       (done_slot),
      .s_done_status     (done_status),
      .s_done_fmask      (done_fmask),
      .s_done_fval       (done_fval),
      .s_done_idx_we     (done_idx_we),
      .s_done_idx_stream (done_idx_stream),
      .s_done_idx        (done_idx)
  );

  isk_ctx u_ctx (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctx_state         (ctx_state),
      .ctx_busy          (ctx_busy),
      .ctx_gen           (ctx_gen),
      .ctx_nw_p          (ctx_nw_p),
      .ctx_nw_n          (ctx_nw_n),
      .ctx_bitlen_p      (ctx_bitlen_p),
      .ctx_bitlen_n      (ctx_bitlen_n),
      .ctx_aclass        (ctx_aclass),
      .ctx_form          (ctx_form),
      .ctx_eddsa         (ctx_eddsa),
      .s_ref_inc_valid   (ref_inc_valid),
      .s_ref_inc_ctx     (ref_inc_ctx),
      .s_ref_dec_valid   (ref_dec_valid),
      .s_ref_dec_ctx     (ref_dec_ctx),
      .s_load_begin_valid(load_begin_valid),
      .s_load_begin_ctx  (load_begin_ctx),
      .s_load_begin_form (load_begin_form),
      .s_load_end_valid  (load_end_valid),
      .s_load_end_ctx    (load_end_ctx),
      .s_load_end_ok     (load_end_ok),
      .s_inval_valid     (inval_valid),
      .s_inval_mask      (inval_mask),
      .inval_refused     (inval_refused),
      .s_mod_wr_valid    (mod_wr_valid),
      .s_mod_wr_ctx      (mod_wr_ctx),
      .s_mod_wr_msel     (mod_wr_msel),
      .s_mod_wr_m        (mod_wr_m),
      .s_mod_wr_mprime   (mod_wr_mprime),
      .s_mod_wr_nw       (mod_wr_nw),
      .s_mod_wr_bitlen   (mod_wr_bitlen),
      .s_aclass_wr_valid (aclass_wr_valid),
      .s_aclass_wr_ctx   (aclass_wr_ctx),
      .s_aclass_wr_class (aclass_wr_class),
      .s_mod_ctx         (mod_ctx),
      .s_mod_msel        (mod_msel),
      .s_mod_m           (mod_m),
      .s_mod_mprime      (mod_mprime),
      .s_uop_valid       (aux_valid[`ISK_AUX_CTX]),
      .s_uop_ready       (aux_ready[`ISK_AUX_CTX]),
      .s_uop_slot        (aux_slot),
      .s_uop_ctx         (aux_ctx),
      .s_uop_nw          (aux_nw),
      .s_uop_op          (aux_op),
      .s_uop_dst         (aux_dst),
      .s_uop_srca        (aux_srca),
      .s_uop_imm         (aux_imm),
      .m_rd_valid        (opm_valid[`ISK_OPM_P_CTX_R]),
      .m_rd_ready        (opm_ready[`ISK_OPM_P_CTX_R]),
      .m_rd_slot         (opm_slot[`ISK_OPM_P_CTX_R*`ISK_SLOT_W+:`ISK_SLOT_W]),
      .m_rd_reg          (opm_reg[`ISK_OPM_P_CTX_R*`ISK_REG_IDX_W+:`ISK_REG_IDX_W]),
      .m_rd_beat         (opm_beat[`ISK_OPM_P_CTX_R*`ISK_BEAT_IDX_W+:`ISK_BEAT_IDX_W]),
      .m_rd_final        (opm_final[`ISK_OPM_P_CTX_R]),
      .m_rd_rsp_valid    (opm_rsp_valid[`ISK_OPM_P_CTX_R]),
      .m_rd_rsp_data     (opm_rsp_data[`ISK_OPM_P_CTX_R*`ISK_BEAT_W+:`ISK_BEAT_W]),
      .m_wr_valid        (opm_valid[`ISK_OPM_P_CTX_W]),
      .m_wr_ready        (opm_ready[`ISK_OPM_P_CTX_W]),
      .m_wr_slot         (opm_slot[`ISK_OPM_P_CTX_W*`ISK_SLOT_W+:`ISK_SLOT_W]),
      .m_wr_reg          (opm_reg[`ISK_OPM_P_CTX_W*`ISK_REG_IDX_W+:`ISK_REG_IDX_W]),
      .m_wr_beat         (opm_beat[`ISK_OPM_P_CTX_W*`ISK_BEAT_IDX_W+:`ISK_BEAT_IDX_W]),
      .m_wr_data         (opm_wdata[`ISK_OPM_P_CTX_W*`ISK_BEAT_W+:`ISK_BEAT_W]),
      .m_wr_final        (opm_final[`ISK_OPM_P_CTX_W]),
      .m_done_valid      (ctx_done_valid),
      .m_done_slot       (ctx_done_slot),
      .m_done_status     (ctx_done_status)
  );

  isk_pre u_pre (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_uop_valid      (aux_valid[`ISK_AUX_PRE]),
      .s_uop_ready      (aux_ready[`ISK_AUX_PRE]),
      .s_uop_slot       (aux_slot),
      .s_uop_ctx        (aux_ctx),
      .s_uop_nw         (aux_nw),
      .s_uop_op         (aux_op),
      .s_uop_dst        (aux_dst),
      .s_uop_srca       (aux_srca),
      .s_uop_msel       (aux_msel),
      .s_uop_imm        (aux_imm),
      .m_mod_ctx        (mod_ctx[`ISK_MOD_P_PRE*`ISK_CTX_W+:`ISK_CTX_W]),
      .m_mod_msel       (mod_msel[`ISK_MOD_P_PRE]),
      .m_mod_m          (mod_m[`ISK_MOD_P_PRE*`ISK_REG_W+:`ISK_REG_W]),
      .m_mod_wr_valid   (mod_wr_valid),
      .m_mod_wr_ctx     (mod_wr_ctx),
      .m_mod_wr_msel    (mod_wr_msel),
      .m_mod_wr_m       (mod_wr_m),
      .m_mod_wr_mprime  (mod_wr_mprime),
      .m_mod_wr_nw      (mod_wr_nw),
      .m_mod_wr_bitlen  (mod_wr_bitlen),
      .m_aclass_wr_valid(aclass_wr_valid),
      .m_aclass_wr_ctx  (aclass_wr_ctx),
      .m_aclass_wr_class(aclass_wr_class),
      .m_rd_valid       (opm_valid[`ISK_OPM_P_PRE_R]),
      .m_rd_ready       (opm_ready[`ISK_OPM_P_PRE_R]),
      .m_rd_slot        (opm_slot[`ISK_OPM_P_PRE_R*`ISK_SLOT_W+:`ISK_SLOT_W]),
      .m_rd_reg         (opm_reg[`ISK_OPM_P_PRE_R*`ISK_REG_IDX_W+:`ISK_REG_IDX_W]),
      .m_rd_beat        (opm_beat[`ISK_OPM_P_PRE_R*`ISK_BEAT_IDX_W+:`ISK_BEAT_IDX_W]),
      .m_rd_final       (opm_final[`ISK_OPM_P_PRE_R]),
      .m_rd_rsp_valid   (opm_rsp_valid[`ISK_OPM_P_PRE_R]),
      .m_rd_rsp_data    (opm_rsp_data[`ISK_OPM_P_PRE_R*`ISK_BEAT_W+:`ISK_BEAT_W]),
      .m_wr_valid       (opm_valid[`ISK_OPM_P_PRE_W]),
      .m_wr_ready       (opm_ready[`ISK_OPM_P_PRE_W]),
      .m_wr_slot        (opm_slot[`ISK_OPM_P_PRE_W*`ISK_SLOT_W+:`ISK_SLOT_W]),
      .m_wr_reg         (opm_reg[`ISK_OPM_P_PRE_W*`ISK_REG_IDX_W+:`ISK_REG_IDX_W]),
      .m_wr_beat        (opm_beat[`ISK_OPM_P_PRE_W*`ISK_BEAT_IDX_W+:`ISK_BEAT_IDX_W]),
      .m_wr_data        (opm_wdata[`ISK_OPM_P_PRE_W*`ISK_BEAT_W+:`ISK_BEAT_W]),
      .m_wr_final       (opm_final[`ISK_OPM_P_PRE_W]),
      .m_done_valid     (pre_done_valid),
      .m_done_slot      (pre_done_slot),
      .m_done_status    (pre_done_status),
      .m_done_fmask     (pre_done_fmask),
      .m_done_fval      (pre_done_fval)
  );

  // The entropy port reaches the scalar unit in build F only

  isk_scal #(
      .FULL_BUILD(FULL_BUILD)
  ) u_scal (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_uop_valid      (aux_valid[`ISK_AUX_SCAL]),
      .s_uop_ready      (aux_ready[`ISK_AUX_SCAL]),
      .s_uop_slot       (aux_slot),
      .s_uop_ctx        (aux_ctx),
      .s_uop_nw         (aux_nw),
      .s_uop_op         (aux_op),
      .s_uop_dst        (aux_dst),
      .s_uop_srca       (aux_srca),
      .s_uop_msel       (aux_msel),
      .s_uop_imm        (aux_imm),
      .kill_valid       (kill_valid),
      .kill_mask        (kill_mask),
      .s_done_valid     (done_valid),
      .s_done_slot      (done_slot),
      .s_done_status    (done_status),
      .ctx_bitlen_p     (ctx_bitlen_p),
      .ctx_bitlen_n     (ctx_bitlen_n),
      .s_rng_data       (s_rng_data),
      .s_rng_valid      (s_rng_valid),
      .s_rng_ready      (s_rng_ready),
      .s_dig_valid      (dig_valid),
      .s_dig_slot       (dig_slot),
      .s_dig_len        (dig_len),
      .m_mod_ctx        (mod_ctx[`ISK_MOD_P_SCAL*`ISK_CTX_W+:`ISK_CTX_W]),
      .m_mod_msel       (mod_msel[`ISK_MOD_P_SCAL]),
      .m_mod_m          (mod_m[`ISK_MOD_P_SCAL*`ISK_REG_W+:`ISK_REG_W]),
      .m_rd_valid       (opm_valid[`ISK_OPM_P_SCAL_R]),
      .m_rd_ready       (opm_ready[`ISK_OPM_P_SCAL_R]),
      .m_rd_slot        (opm_slot[`ISK_OPM_P_SCAL_R*`ISK_SLOT_W+:`ISK_SLOT_W]),
      .m_rd_reg         (opm_reg[`ISK_OPM_P_SCAL_R*`ISK_REG_IDX_W+:`ISK_REG_IDX_W]),
      .m_rd_beat        (opm_beat[`ISK_OPM_P_SCAL_R*`ISK_BEAT_IDX_W+:`ISK_BEAT_IDX_W]),
      .m_rd_final       (opm_final[`ISK_OPM_P_SCAL_R]),
      .m_rd_rsp_valid   (opm_rsp_valid[`ISK_OPM_P_SCAL_R]),
      .m_rd_rsp_data    (opm_rsp_data[`ISK_OPM_P_SCAL_R*`ISK_BEAT_W+:`ISK_BEAT_W]),
      .m_wr_valid       (opm_valid[`ISK_OPM_P_SCAL_W]),
      .m_wr_ready       (opm_ready[`ISK_OPM_P_SCAL_W]),
      .m_wr_slot        (opm_slot[`ISK_OPM_P_SCAL_W*`ISK_SLOT_W+:`ISK_SLOT_W]),
      .m_wr_reg         (opm_reg[`ISK_OPM_P_SCAL_W*`ISK_REG_IDX_W+:`ISK_REG_IDX_W]),
      .m_wr_beat        (opm_beat[`ISK_OPM_P_SCAL_W*`ISK_BEAT_IDX_W+:`ISK_BEAT_IDX_W]),
      .m_wr_data        (opm_wdata[`ISK_OPM_P_SCAL_W*`ISK_BEAT_W+:`ISK_BEAT_W]),
      .m_wr_final       (opm_final[`ISK_OPM_P_SCAL_W]),
      .m_done_valid     (scal_done_valid),
      .m_done_slot      (scal_done_slot),
      .m_done_status    (scal_done_status),
      .m_done_fmask     (scal_done_fmask),
      .m_done_fval      (scal_done_fval),
      .m_done_idx_we    (scal_done_idx_we),
      .m_done_idx_stream(scal_done_idx_stream),
      .m_done_idx       (scal_done_idx)
  );

  isk_mmul #(
      .LANES(LANES)
  ) u_mmul (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_uop_valid   (mul_valid),
      .s_uop_ready   (mul_ready),
      .s_uop_slot    (mul_slot),
      .s_uop_ctx     (mul_ctx),
      .s_uop_nw      (mul_nw),
      .s_uop_dst     (mul_dst),
      .s_uop_srca    (mul_srca),
      .s_uop_srcb    (mul_srcb),
      .s_uop_msel    (mul_msel),
      .s_uop_long    (mul_long),
      .s_uop_op      (mul_op),
      .s_uop_imm     (mul_imm),
      .s_uop_lane    (mul_lane),
      .s_uop_lctx    (mul_lctx),
      .long_ready    (long_ready),
      .ctx_gen       (ctx_gen),
      .m_mod_ctx     (mod_ctx[`ISK_MOD_P_LANE*`ISK_CTX_W+:`ISK_CTX_W]),
      .m_mod_msel    (mod_msel[`ISK_MOD_P_LANE]),
      .m_mod_m       (mod_m[`ISK_MOD_P_LANE*`ISK_REG_W+:`ISK_REG_W]),
      .m_mod_mprime  (mod_mprime[`ISK_MOD_P_LANE*`ISK_MPRIME_W+:`ISK_MPRIME_W]),
      .m_rd_valid    (opm_valid[`ISK_OPM_P_LANE_R0+:LANES]),
      .m_rd_ready    (opm_ready[`ISK_OPM_P_LANE_R0+:LANES]),
      .m_rd_slot     (opm_slot[`ISK_OPM_P_LANE_R0*`ISK_SLOT_W+:LANES*`ISK_SLOT_W]),
      .m_rd_reg      (opm_reg[`ISK_OPM_P_LANE_R0*`ISK_REG_IDX_W+:LANES*`ISK_REG_IDX_W]),
      .m_rd_beat     (opm_beat[`ISK_OPM_P_LANE_R0*`ISK_BEAT_IDX_W+:LANES*`ISK_BEAT_IDX_W]),
      .m_rd_final    (opm_final[`ISK_OPM_P_LANE_R0+:LANES]),
      .m_rd_rsp_valid(opm_rsp_valid[`ISK_OPM_P_LANE_R0+:LANES]),
      .m_rd_rsp_data (opm_rsp_data[`ISK_OPM_P_LANE_R0*`ISK_BEAT_W+:LANES*`ISK_BEAT_W]),
      .m_wr_valid    (opm_valid[`ISK_OPM_P_LANE_W0+:LANES]),
      .m_wr_ready    (opm_ready[`ISK_OPM_P_LANE_W0+:LANES]),
      .m_wr_slot     (opm_slot[`ISK_OPM_P_LANE_W0*`ISK_SLOT_W+:LANES*`ISK_SLOT_W]),
      .m_wr_reg      (opm_reg[`ISK_OPM_P_LANE_W0*`ISK_REG_IDX_W+:LANES*`ISK_REG_IDX_W]),
      .m_wr_beat     (opm_beat[`ISK_OPM_P_LANE_W0*`ISK_BEAT_IDX_W+:LANES*`ISK_BEAT_IDX_W]),
      .m_wr_data     (opm_wdata[`ISK_OPM_P_LANE_W0*`ISK_BEAT_W+:LANES*`ISK_BEAT_W]),
      .m_wr_final    (opm_final[`ISK_OPM_P_LANE_W0+:LANES]),
      .m_done_valid  (lane_done_valid),
      .m_done_slot   (lane_done_slot),
      .m_done_fmask  (lane_done_fmask),
      .m_done_fval   (lane_done_fval),
      .lane_busy     (lane_busy)
  );

  isk_alu u_alu (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_uop_valid   (alu_valid),
      .s_uop_ready   (alu_ready),
      .s_uop_slot    (alu_slot),
      .s_uop_ctx     (alu_ctx),
      .s_uop_nw      (alu_nw),
      .s_uop_op      (alu_op),
      .s_uop_dst     (alu_dst),
      .s_uop_srca    (alu_srca),
      .s_uop_srcb    (alu_srcb),
      .s_uop_msel    (alu_msel),
      .s_uop_imm     (alu_imm),
      .m_mod_ctx     (mod_ctx[`ISK_MOD_P_ALU*`ISK_CTX_W+:`ISK_CTX_W]),
      .m_mod_msel    (mod_msel[`ISK_MOD_P_ALU]),
      .m_mod_m       (mod_m[`ISK_MOD_P_ALU*`ISK_REG_W+:`ISK_REG_W]),
      .m_rd_valid    (opm_valid[`ISK_OPM_P_ALU_RA+:2]),
      .m_rd_ready    (opm_ready[`ISK_OPM_P_ALU_RA+:2]),
      .m_rd_slot     (opm_slot[`ISK_OPM_P_ALU_RA*`ISK_SLOT_W+:2*`ISK_SLOT_W]),
      .m_rd_reg      (opm_reg[`ISK_OPM_P_ALU_RA*`ISK_REG_IDX_W+:2*`ISK_REG_IDX_W]),
      .m_rd_beat     (opm_beat[`ISK_OPM_P_ALU_RA*`ISK_BEAT_IDX_W+:2*`ISK_BEAT_IDX_W]),
      .m_rd_final    (opm_final[`ISK_OPM_P_ALU_RA+:2]),
      .m_rd_rsp_valid(opm_rsp_valid[`ISK_OPM_P_ALU_RA+:2]),
      .m_rd_rsp_data (opm_rsp_data[`ISK_OPM_P_ALU_RA*`ISK_BEAT_W+:2*`ISK_BEAT_W]),
      .m_wr_valid    (opm_valid[`ISK_OPM_P_ALU_W]),
      .m_wr_ready    (opm_ready[`ISK_OPM_P_ALU_W]),
      .m_wr_slot     (opm_slot[`ISK_OPM_P_ALU_W*`ISK_SLOT_W+:`ISK_SLOT_W]),
      .m_wr_reg      (opm_reg[`ISK_OPM_P_ALU_W*`ISK_REG_IDX_W+:`ISK_REG_IDX_W]),
      .m_wr_beat     (opm_beat[`ISK_OPM_P_ALU_W*`ISK_BEAT_IDX_W+:`ISK_BEAT_IDX_W]),
      .m_wr_data     (opm_wdata[`ISK_OPM_P_ALU_W*`ISK_BEAT_W+:`ISK_BEAT_W]),
      .m_wr_final    (opm_final[`ISK_OPM_P_ALU_W]),
      .m_done_valid  (alu_done_valid),
      .m_done_slot   (alu_done_slot),
      .m_done_fmask  (alu_done_fmask),
      .m_done_fval   (alu_done_fval),
      .alu_busy      (alu_busy)
  );

  isk_opm u_opm (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_req_valid  (opm_valid),
      .s_req_ready  (opm_ready),
      .s_req_slot   (opm_slot),
      .s_req_reg    (opm_reg),
      .s_req_beat   (opm_beat),
      .s_req_wdata  (opm_wdata),
      .s_req_final  (opm_final),
      .s_rsp_valid  (opm_rsp_valid),
      .s_rsp_data   (opm_rsp_data),
      .m_ev_valid   (ev_valid),
      .m_ev_we      (ev_we),
      .m_ev_slot    (ev_slot),
      .m_ev_reg     (ev_reg),
      .bank_busy    (bank_busy),
      .bank_conflict(bank_conflict)
  );

endmodule
