// AXI4 master for descriptors, operands and completions
`include "isk_defs.vh"

module isk_dma (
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
    output wire [`ISK_STATUS_W-1:0] m_done_status
);

  localparam integer CREDIT_W = 3;
  localparam [CREDIT_W-1:0] LD_CREDITS = 3'd4;
  localparam [CREDIT_W-1:0] ST_CREDITS = 3'd4;
  localparam integer OFF_W = `ISK_DESC_LEN_W;

  wire uop_accept = s_uop_valid && s_uop_ready;
  wire uop_store = (s_uop_op == `ISK_UOP_STORE);

  // decode stage A: accept, address the descriptor
  reg a_valid_reg;
  reg a_store_reg;
  reg [`ISK_SLOT_W-1:0] a_slot_reg;
  reg [`ISK_CTX_W-1:0] a_ctx_reg;
  reg [`ISK_NW_W-1:0] a_nw_reg;
  reg [`ISK_REG_IDX_W-1:0] a_reg_reg;
  reg a_msel_reg;
  reg [5:0] a_imm_reg;

  // decode stage R: wait for the descriptor
  reg r_valid_reg;
  reg r_store_reg;
  reg [`ISK_SLOT_W-1:0] r_slot_reg;
  reg [`ISK_CTX_W-1:0] r_ctx_reg;
  reg [`ISK_NW_W-1:0] r_nw_reg;
  reg [`ISK_REG_IDX_W-1:0] r_reg_reg;
  reg r_msel_reg;
  reg [5:0] r_imm_reg;

  // decode stage B: descriptor fields and bit length
  reg b_valid_reg;
  reg b_store_reg;
  reg [`ISK_SLOT_W-1:0] b_slot_reg;
  reg [`ISK_NW_W-1:0] b_nw_reg;
  reg [`ISK_REG_IDX_W-1:0] b_reg_reg;
  reg [5:0] b_imm_reg;
  reg [`ISK_AXI_ADDR_W-1:0] b_addr_reg;
  reg [`ISK_DESC_LEN_W-1:0] b_len_reg;
  reg [`ISK_BITLEN_W-1:0] b_bitlen_reg;

  // decode stage C: part, truncation and element offset
  reg c_valid_reg;
  reg c_store_reg;
  reg [`ISK_SLOT_W-1:0] c_slot_reg;
  reg [`ISK_NW_W-1:0] c_nw_reg;
  reg [`ISK_REG_IDX_W-1:0] c_reg_reg;
  reg [1:0] c_kind_reg;
  reg [`ISK_AXI_ADDR_W-1:0] c_addr_reg;
  reg [OFF_W-1:0] c_off_reg;
  reg [`ISK_DESC_LEN_W-1:0] c_len_reg;
  reg [`ISK_DESC_LEN_W-1:0] c_dig_len_reg;
  reg [`ISK_STATUS_W-1:0] c_status_reg;

  // decode stage D: final address
  reg d_valid_reg;
  reg d_store_reg;
  reg [`ISK_SLOT_W-1:0] d_slot_reg;
  reg [`ISK_NW_W-1:0] d_nw_reg;
  reg [`ISK_REG_IDX_W-1:0] d_reg_reg;
  reg [1:0] d_kind_reg;
  reg [`ISK_AXI_ADDR_W-1:0] d_addr_reg;
  reg [`ISK_DESC_LEN_W-1:0] d_len_reg;
  reg [`ISK_DESC_LEN_W-1:0] d_dig_len_reg;
  reg [`ISK_STATUS_W-1:0] d_status_reg;

  reg [CREDIT_W-1:0] ld_credit_reg;
  reg [CREDIT_W-1:0] st_credit_reg;
  reg run_reg;

  wire ld_free;
  wire st_free;

  // accept only with room for either kind
  assign s_uop_ready = run_reg && (ld_credit_reg != 0) && (st_credit_reg != 0);

  always @(posedge clk) begin
    if (!rst_n) begin
      run_reg <= 1'b0;
      ld_credit_reg <= LD_CREDITS;
      st_credit_reg <= ST_CREDITS;
    end else begin
      run_reg <= 1'b1;
      ld_credit_reg <= ld_credit_reg - ((uop_accept && !uop_store) ? 3'd1 : 3'd0) +
          (ld_free ? 3'd1 : 3'd0);
      st_credit_reg <= st_credit_reg - ((uop_accept && uop_store) ? 3'd1 : 3'd0) +
          (st_free ? 3'd1 : 3'd0);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      a_valid_reg <= 1'b0;
      a_slot_reg  <= 0;
    end else begin
      a_valid_reg <= uop_accept;
      if (uop_accept) a_slot_reg <= s_uop_slot;
    end
  end

  always @(posedge clk) begin
    if (uop_accept) begin
      a_store_reg <= uop_store;
      a_ctx_reg <= s_uop_ctx;
      a_nw_reg <= s_uop_nw;
      a_reg_reg <= uop_store ? s_uop_srca : s_uop_dst;
      a_msel_reg <= s_uop_msel;
      a_imm_reg <= s_uop_imm[5:0];
    end
  end

  assign m_desc_rd_slot = a_slot_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      r_valid_reg <= 1'b0;
    end else begin
      r_valid_reg <= a_valid_reg;
    end
  end

  always @(posedge clk) begin
    r_store_reg <= a_store_reg;
    r_slot_reg <= a_slot_reg;
    r_ctx_reg <= a_ctx_reg;
    r_nw_reg <= a_nw_reg;
    r_reg_reg <= a_reg_reg;
    r_msel_reg <= a_msel_reg;
    r_imm_reg <= a_imm_reg;
  end

  // select the operand or result fields
  wire [1:0] r_opnd = r_imm_reg[`ISK_LD_OPND];
  wire [`ISK_AXI_ADDR_W-1:0] opnd_addr = m_desc_rd_data[192+`ISK_AXI_ADDR_W*r_opnd+:`ISK_AXI_ADDR_W];
  wire [`ISK_DESC_LEN_W-1:0] opnd_len = m_desc_rd_data[32+`ISK_DESC_LEN_W*r_opnd+:`ISK_DESC_LEN_W];
  wire [`ISK_BITLEN_W-1:0] bitlen_p = ctx_bitlen_p[`ISK_BITLEN_W*r_ctx_reg+:`ISK_BITLEN_W];
  wire [`ISK_BITLEN_W-1:0] bitlen_n = ctx_bitlen_n[`ISK_BITLEN_W*r_ctx_reg+:`ISK_BITLEN_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      b_valid_reg <= 1'b0;
    end else begin
      b_valid_reg <= r_valid_reg;
    end
  end

  always @(posedge clk) begin
    b_store_reg <= r_store_reg;
    b_slot_reg <= r_slot_reg;
    b_nw_reg <= r_nw_reg;
    b_reg_reg <= r_reg_reg;
    b_imm_reg <= r_imm_reg;
    b_addr_reg <= r_store_reg ? m_desc_rd_data[`ISK_DESC_RESULT] : opnd_addr;
    b_len_reg <= opnd_len;
    b_bitlen_reg <= (r_store_reg && (r_msel_reg == `ISK_MSEL_P)) ? bitlen_p : bitlen_n;
  end

  // size the part and the element
  wire [1:0] b_part = b_imm_reg[`ISK_LD_PART];
  wire [1:0] b_kind = b_imm_reg[`ISK_LD_KIND];
  wire b_half = (b_part == `ISK_LD_PART_HI) || (b_part == `ISK_LD_PART_LO);
  wire [`ISK_DESC_LEN_W-1:0] b_part_len = b_half ? {1'b0, b_len_reg[`ISK_DESC_LEN_W-1:1]} : b_len_reg;
  wire [`ISK_DESC_LEN_W-1:0] b_part_off = (b_part == `ISK_LD_PART_LO) ?
      {1'b0, b_len_reg[`ISK_DESC_LEN_W-1:1]} : {`ISK_DESC_LEN_W{1'b0}};
  wire [`ISK_BITLEN_W-1:0] b_bitlen_up = b_bitlen_reg + 10'd7;
  wire [`ISK_BITLEN_W-4:0] b_bytes_raw = b_bitlen_up[`ISK_BITLEN_W-1:3];
  wire [7:0] b_bytes = (b_bytes_raw == 0) ? 8'd1 : {1'b0, b_bytes_raw};
  wire [`ISK_DESC_LEN_W-1:0] b_dig_keep = ({8'd0, b_bytes} < b_part_len) ? {8'd0, b_bytes} : b_part_len;
  wire [11:0] b_elem_off = b_imm_reg[`ISK_ST_ELEM] * b_bytes;

  always @(posedge clk) begin
    if (!rst_n) begin
      c_valid_reg <= 1'b0;
    end else begin
      c_valid_reg <= b_valid_reg;
    end
  end

  always @(posedge clk) begin
    c_store_reg <= b_store_reg;
    c_slot_reg <= b_slot_reg;
    c_nw_reg <= b_nw_reg;
    c_reg_reg <= b_reg_reg;
    c_kind_reg <= b_kind;
    c_addr_reg <= b_addr_reg;
    c_dig_len_reg <= b_part_len;
    c_status_reg <= (b_half && b_len_reg[0]) ? `ISK_ST_RANGE : `ISK_ST_OK;
    if (b_store_reg) begin
      c_off_reg <= {4'd0, b_elem_off};
      c_len_reg <= {8'd0, b_bytes};
    end else begin
      c_off_reg <= b_part_off;
      c_len_reg <= (b_kind == `ISK_LD_KIND_DIGEST) ? b_dig_keep : b_part_len;
    end
  end

  // add the offset
  always @(posedge clk) begin
    if (!rst_n) begin
      d_valid_reg <= 1'b0;
    end else begin
      d_valid_reg <= c_valid_reg;
    end
  end

  always @(posedge clk) begin
    d_store_reg <= c_store_reg;
    d_slot_reg <= c_slot_reg;
    d_nw_reg <= c_nw_reg;
    d_reg_reg <= c_reg_reg;
    d_kind_reg <= c_kind_reg;
    d_addr_reg <= c_addr_reg + {{(`ISK_AXI_ADDR_W - OFF_W) {1'b0}}, c_off_reg};
    d_len_reg <= c_len_reg;
    d_dig_len_reg <= c_dig_len_reg;
    d_status_reg <= c_status_reg;
  end

  // read engine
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
      .s_ld_valid       (d_valid_reg && !d_store_reg),
      .s_ld_slot        (d_slot_reg),
      .s_ld_dst         (d_reg_reg),
      .s_ld_kind        (d_kind_reg),
      .s_ld_nw          (d_nw_reg),
      .s_ld_addr        (d_addr_reg),
      .s_ld_len         (d_len_reg),
      .s_ld_status      (d_status_reg),
      .s_ld_dig_len     (d_dig_len_reg),
      .m_ld_free        (ld_free),
      .m_wr_valid       (m_wr_valid),
      .m_wr_ready       (m_wr_ready),
      .m_wr_slot        (m_wr_slot),
      .m_wr_reg         (m_wr_reg),
      .m_wr_beat        (m_wr_beat),
      .m_wr_data        (m_wr_data),
      .m_wr_final       (m_wr_final),
      .m_dig_valid      (m_dig_valid),
      .m_dig_slot       (m_dig_slot),
      .m_dig_len        (m_dig_len),
      .m_err_valid      (m_rd_err_valid),
      .m_err_slot       (m_rd_err_slot),
      .m_err_resp       (m_rd_err_resp),
      .m_err_addr       (m_rd_err_addr),
      .m_done_valid     (ld_done_valid),
      .m_done_ready     (ld_done_ready),
      .m_done_slot      (ld_done_slot),
      .m_done_status    (ld_done_status)
  );

  // write engine
  wire st_done_valid;
  wire st_done_ready;
  wire [`ISK_SLOT_W-1:0] st_done_slot;
  wire [`ISK_STATUS_W-1:0] st_done_status;

  isk_dma_wr u_wr (
      .clk             (clk),
      .rst_n           (rst_n),
      .m_axi_awid      (m_axi_awid),
      .m_axi_awaddr    (m_axi_awaddr),
      .m_axi_awlen     (m_axi_awlen),
      .m_axi_awvalid   (m_axi_awvalid),
      .m_axi_awready   (m_axi_awready),
      .m_axi_wdata     (m_axi_wdata),
      .m_axi_wstrb     (m_axi_wstrb),
      .m_axi_wlast     (m_axi_wlast),
      .m_axi_wvalid    (m_axi_wvalid),
      .m_axi_wready    (m_axi_wready),
      .m_axi_bid       (m_axi_bid),
      .m_axi_bresp     (m_axi_bresp),
      .m_axi_bvalid    (m_axi_bvalid),
      .m_axi_bready    (m_axi_bready),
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
      .s_st_valid      (d_valid_reg && d_store_reg),
      .s_st_slot       (d_slot_reg),
      .s_st_srca       (d_reg_reg),
      .s_st_nw         (d_nw_reg),
      .s_st_addr       (d_addr_reg),
      .s_st_len        (d_len_reg[7:0]),
      .m_st_free       (st_free),
      .m_rd_valid      (m_rd_valid),
      .m_rd_ready      (m_rd_ready),
      .m_rd_slot       (m_rd_slot),
      .m_rd_reg        (m_rd_reg),
      .m_rd_beat       (m_rd_beat),
      .m_rd_final      (m_rd_final),
      .m_rd_rsp_valid  (m_rd_rsp_valid),
      .m_rd_rsp_data   (m_rd_rsp_data),
      .m_err_valid     (m_wr_err_valid),
      .m_err_slot      (m_wr_err_slot),
      .m_err_resp      (m_wr_err_resp),
      .m_err_addr      (m_wr_err_addr),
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

  always @(posedge clk) begin
    if (!rst_n) begin
      done_valid_reg <= 1'b0;
      done_slot_reg <= 0;
      done_status_reg <= 0;
      prefer_store_reg <= 1'b0;
    end else begin
      done_valid_reg <= ld_done_ready || st_done_ready;
      if (ld_done_ready) begin
        done_slot_reg <= ld_done_slot;
        done_status_reg <= ld_done_status;
        prefer_store_reg <= 1'b1;
      end else if (st_done_ready) begin
        done_slot_reg <= st_done_slot;
        done_status_reg <= st_done_status;
        prefer_store_reg <= 1'b0;
      end
    end
  end

  assign m_done_valid  = done_valid_reg;
  assign m_done_slot   = done_slot_reg;
  assign m_done_status = done_status_reg;

  // tie off bits that carry no information here
  wire unused_bits = &{1'b0, s_uop_imm[`ISK_UOP_IMM_W-1:6], b_bitlen_up[2:0]};

endmodule
