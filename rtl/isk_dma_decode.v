// DMA micro-op decode
`include "isk_defs.vh"

module isk_dma_decode (
    input wire clk,
    input wire rst_n,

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

    // descriptor read port into isk_ring, data one cycle after the slot
    output wire [`ISK_SLOT_W-1:0] m_desc_rd_slot,
    input  wire [`ISK_DESC_W-1:0] m_desc_rd_data,

    // context bit lengths for element sizes and digest truncation
    input wire [`ISK_CTXS*`ISK_BITLEN_W-1:0] ctx_bitlen_p,
    input wire [`ISK_CTXS*`ISK_BITLEN_W-1:0] ctx_bitlen_n,

    // engines freeing room
    input wire s_ld_free,
    input wire s_st_free,
    input wire s_long_free,
    input wire s_lstore_free,

    // decoded transfer
    output wire                       m_valid,
    output wire                       m_store,
    output wire [    `ISK_SLOT_W-1:0] m_slot,
    output wire [      `ISK_NW_W-1:0] m_nw,
    output wire [ `ISK_REG_IDX_W-1:0] m_reg,
    output wire [ `ISK_REG_IDX_W-1:0] m_srcb,
    output wire [                1:0] m_kind,
    output wire [`ISK_AXI_ADDR_W-1:0] m_addr,
    output wire [`ISK_DESC_LEN_W-1:0] m_len,
    output wire [`ISK_DESC_LEN_W-1:0] m_dig_len,
    output wire [  `ISK_STATUS_W-1:0] m_status,
    output wire                       m_long,
    output wire                       m_elen,
    output wire                       m_le,
    output wire                       m_lstore,
    output wire [                3:0] m_elem
);

  localparam integer CREDIT_W = 3;
  localparam [CREDIT_W-1:0] LD_CREDITS = 3'd4;
  localparam [CREDIT_W-1:0] ST_CREDITS = 3'd4;
  localparam integer OFF_W = `ISK_DESC_LEN_W;
  localparam integer IMM_W = 10;
  localparam [`ISK_DESC_LEN_W-1:0] RAW_BYTES = `ISK_REG_W / 8;

  wire uop_accept = s_uop_valid && s_uop_ready;
  wire uop_store = (s_uop_op == `ISK_UOP_STORE);

  // decode stage A: accept, address the descriptor
  reg a_valid_reg;
  reg a_store_reg;
  reg [`ISK_SLOT_W-1:0] a_slot_reg;
  reg [`ISK_CTX_W-1:0] a_ctx_reg;
  reg [`ISK_NW_W-1:0] a_nw_reg;
  reg [`ISK_REG_IDX_W-1:0] a_reg_reg;
  reg [`ISK_REG_IDX_W-1:0] a_srcb_reg;
  reg a_msel_reg;
  reg [IMM_W-1:0] a_imm_reg;

  // decode stage R: wait for the descriptor
  reg r_valid_reg;
  reg r_store_reg;
  reg [`ISK_SLOT_W-1:0] r_slot_reg;
  reg [`ISK_CTX_W-1:0] r_ctx_reg;
  reg [`ISK_NW_W-1:0] r_nw_reg;
  reg [`ISK_REG_IDX_W-1:0] r_reg_reg;
  reg [`ISK_REG_IDX_W-1:0] r_srcb_reg;
  reg r_msel_reg;
  reg [IMM_W-1:0] r_imm_reg;

  // decode stage B: descriptor fields and bit length
  reg b_valid_reg;
  reg b_store_reg;
  reg [`ISK_SLOT_W-1:0] b_slot_reg;
  reg [`ISK_NW_W-1:0] b_nw_reg;
  reg [`ISK_REG_IDX_W-1:0] b_reg_reg;
  reg [`ISK_REG_IDX_W-1:0] b_srcb_reg;
  reg [IMM_W-1:0] b_imm_reg;
  reg [`ISK_AXI_ADDR_W-1:0] b_addr_reg;
  reg [`ISK_DESC_LEN_W-1:0] b_len_reg;
  reg [`ISK_BITLEN_W-1:0] b_bitlen_reg;
  reg [`ISK_BITLEN_W-1:0] b_exact_bitlen_reg;

  // decode stage C: part, truncation and element offset
  reg c_valid_reg;
  reg c_store_reg;
  reg [`ISK_SLOT_W-1:0] c_slot_reg;
  reg [`ISK_NW_W-1:0] c_nw_reg;
  reg [`ISK_REG_IDX_W-1:0] c_reg_reg;
  reg [`ISK_REG_IDX_W-1:0] c_srcb_reg;
  reg [1:0] c_kind_reg;
  reg [`ISK_AXI_ADDR_W-1:0] c_addr_reg;
  reg [OFF_W-1:0] c_off_reg;
  reg [`ISK_DESC_LEN_W-1:0] c_len_reg;
  reg [`ISK_DESC_LEN_W-1:0] c_dig_len_reg;
  reg [`ISK_STATUS_W-1:0] c_status_reg;
  reg c_long_reg;
  reg c_elen_reg;
  reg c_le_reg;
  reg c_lstore_reg;
  reg [3:0] c_elem_reg;

  // decode stage D: final address
  reg d_valid_reg;
  reg d_store_reg;
  reg [`ISK_SLOT_W-1:0] d_slot_reg;
  reg [`ISK_NW_W-1:0] d_nw_reg;
  reg [`ISK_REG_IDX_W-1:0] d_reg_reg;
  reg [`ISK_REG_IDX_W-1:0] d_srcb_reg;
  reg [1:0] d_kind_reg;
  reg [`ISK_AXI_ADDR_W-1:0] d_addr_reg;
  reg [`ISK_DESC_LEN_W-1:0] d_len_reg;
  reg [`ISK_DESC_LEN_W-1:0] d_dig_len_reg;
  reg [`ISK_STATUS_W-1:0] d_status_reg;
  reg d_long_reg;
  reg d_elen_reg;
  reg d_le_reg;
  reg d_lstore_reg;
  reg [3:0] d_elem_reg;

  reg [CREDIT_W-1:0] ld_credit_reg;
  reg [CREDIT_W-1:0] st_credit_reg;
  reg run_reg;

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
          (s_ld_free ? 3'd1 : 3'd0) + (s_long_free ? 3'd1 : 3'd0);
      st_credit_reg <= st_credit_reg - ((uop_accept && uop_store) ? 3'd1 : 3'd0) +
          (s_st_free ? 3'd1 : 3'd0) + (s_lstore_free ? 3'd1 : 3'd0);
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
      a_srcb_reg <= s_uop_srcb;
      a_msel_reg <= s_uop_msel;
      a_imm_reg <= s_uop_imm[IMM_W-1:0];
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
    r_srcb_reg <= a_srcb_reg;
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
    b_srcb_reg <= r_srcb_reg;
    b_imm_reg <= r_imm_reg;
    b_addr_reg <= r_store_reg ? m_desc_rd_data[`ISK_DESC_RESULT] : opnd_addr;
    b_len_reg <= opnd_len;
    b_bitlen_reg <= (r_store_reg && (r_msel_reg == `ISK_MSEL_P)) ? bitlen_p : bitlen_n;
    b_exact_bitlen_reg <= (r_msel_reg == `ISK_MSEL_P) ? bitlen_p : bitlen_n;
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
  wire b_long_load = !b_store_reg && b_imm_reg[`ISK_LD_LONG];
  wire b_long_store = b_store_reg && b_imm_reg[`ISK_ST_LONG];

  // A little-endian digest loads its first 72 bytes as a raw value
  wire b_le = b_imm_reg[`ISK_LD_LE];
  wire b_digest = (b_kind == `ISK_LD_KIND_DIGEST);
  wire b_le_digest = b_le && b_digest;
  wire [`ISK_DESC_LEN_W-1:0] b_raw_keep = (RAW_BYTES < b_part_len) ? RAW_BYTES : b_part_len;

  // check an exact length: one element of the modulus, two for a half or a digest
  wire [`ISK_BITLEN_W-1:0] b_exact_up = b_exact_bitlen_reg + 10'd7;
  wire [`ISK_BITLEN_W-4:0] b_exact_bytes = b_exact_up[`ISK_BITLEN_W-1:3];
  wire [`ISK_BITLEN_W-3:0] b_exact_len = (b_half || b_digest) ? {b_exact_bytes, 1'b0} :
      {1'b0, b_exact_bytes};
  wire b_exact_bad = b_imm_reg[`ISK_LD_EXACT] &&
      (b_len_reg != {{(`ISK_DESC_LEN_W - `ISK_BITLEN_W + 2) {1'b0}}, b_exact_len});
  wire b_short_bad = (b_half && b_len_reg[0]) || b_exact_bad;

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
    c_srcb_reg <= b_srcb_reg;
    c_elem_reg <= b_imm_reg[`ISK_ST_ELEM];
    c_lstore_reg <= b_long_store;
    c_kind_reg <= b_le_digest ? `ISK_LD_KIND_RAW : b_kind;
    c_addr_reg <= b_addr_reg;
    c_dig_len_reg <= b_part_len;
    c_status_reg <= (b_short_bad && !b_store_reg && !b_long_load) ? `ISK_ST_RANGE : `ISK_ST_OK;
    c_long_reg <= b_long_load;
    c_elen_reg <= b_imm_reg[`ISK_LD_ELEN];
    c_le_reg <= b_le;
    if (b_long_load) begin
      c_off_reg <= {OFF_W{1'b0}};
      c_len_reg <= b_len_reg;
    end else if (b_long_store) begin
      c_off_reg <= {OFF_W{1'b0}};
      c_len_reg <= {`ISK_DESC_LEN_W{1'b0}};
    end else if (b_store_reg) begin
      c_off_reg <= {4'd0, b_elem_off};
      c_len_reg <= {8'd0, b_bytes};
    end else begin
      c_off_reg <= b_part_off;
      c_len_reg <= b_le_digest ? b_raw_keep : b_digest ? b_dig_keep : b_part_len;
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
    d_srcb_reg <= c_srcb_reg;
    d_elem_reg <= c_elem_reg;
    d_lstore_reg <= c_lstore_reg;
    d_kind_reg <= c_kind_reg;
    d_addr_reg <= c_addr_reg + {{(`ISK_AXI_ADDR_W - OFF_W) {1'b0}}, c_off_reg};
    d_len_reg <= c_len_reg;
    d_dig_len_reg <= c_dig_len_reg;
    d_status_reg <= c_status_reg;
    d_long_reg <= c_long_reg;
    d_elen_reg <= c_elen_reg;
    d_le_reg <= c_le_reg;
  end

  assign m_valid   = d_valid_reg;
  assign m_store   = d_store_reg;
  assign m_slot    = d_slot_reg;
  assign m_nw      = d_nw_reg;
  assign m_reg     = d_reg_reg;
  assign m_srcb    = d_srcb_reg;
  assign m_kind    = d_kind_reg;
  assign m_addr    = d_addr_reg;
  assign m_len     = d_len_reg;
  assign m_dig_len = d_dig_len_reg;
  assign m_status  = d_status_reg;
  assign m_long    = d_long_reg;
  assign m_elen    = d_elen_reg;
  assign m_le      = d_le_reg;
  assign m_lstore  = d_lstore_reg;
  assign m_elem    = d_elem_reg;

  // tie off bits that carry no information here
  wire unused_bits = &{1'b0, s_uop_imm[`ISK_UOP_IMM_W-1:IMM_W], b_bitlen_up[2:0], b_exact_up[2:0]};

endmodule
