// Curve context store
`include "isk_defs.vh"

module isk_ctx (
    input wire clk,
    input wire rst_n,

    // context state outputs
    output wire [`ISK_CTXS*`ISK_CTX_ST_W-1:0] ctx_state,
    output wire [              `ISK_CTXS-1:0] ctx_busy,
    output wire [   `ISK_CTXS*`ISK_GEN_W-1:0] ctx_gen,
    output wire [    `ISK_CTXS*`ISK_NW_W-1:0] ctx_nw_p,
    output wire [    `ISK_CTXS*`ISK_NW_W-1:0] ctx_nw_n,
    output wire [`ISK_CTXS*`ISK_BITLEN_W-1:0] ctx_bitlen_p,
    output wire [`ISK_CTXS*`ISK_BITLEN_W-1:0] ctx_bitlen_n,
    output wire [`ISK_CTXS*`ISK_ACLASS_W-1:0] ctx_aclass,
    output wire [  `ISK_CTXS*`ISK_FORM_W-1:0] ctx_form,
    output wire [              `ISK_CTXS-1:0] ctx_eddsa,

    // reference counting and load bracketing from isk_seq
    input wire                   s_ref_inc_valid,
    input wire [ `ISK_CTX_W-1:0] s_ref_inc_ctx,
    input wire                   s_ref_dec_valid,
    input wire [ `ISK_CTX_W-1:0] s_ref_dec_ctx,
    input wire                   s_load_begin_valid,
    input wire [ `ISK_CTX_W-1:0] s_load_begin_ctx,
    input wire [`ISK_FORM_W-1:0] s_load_begin_form,
    input wire                   s_load_end_valid,
    input wire [ `ISK_CTX_W-1:0] s_load_end_ctx,
    input wire                   s_load_end_ok,

    // software invalidate from isk_regs
    input  wire                 s_inval_valid,
    input  wire [`ISK_CTXS-1:0] s_inval_mask,
    output wire [`ISK_CTXS-1:0] inval_refused,

    // modulus table writes and a-class from isk_pre
    input wire                     s_mod_wr_valid,
    input wire [   `ISK_CTX_W-1:0] s_mod_wr_ctx,
    input wire                     s_mod_wr_msel,
    input wire [   `ISK_REG_W-1:0] s_mod_wr_m,
    input wire [`ISK_MPRIME_W-1:0] s_mod_wr_mprime,
    input wire [    `ISK_NW_W-1:0] s_mod_wr_nw,
    input wire [`ISK_BITLEN_W-1:0] s_mod_wr_bitlen,
    input wire                     s_aclass_wr_valid,
    input wire [   `ISK_CTX_W-1:0] s_aclass_wr_ctx,
    input wire [`ISK_ACLASS_W-1:0] s_aclass_wr_class,

    // modulus table read ports, data one cycle after the address
    input  wire [   `ISK_MOD_PORTS*`ISK_CTX_W-1:0] s_mod_ctx,
    input  wire [              `ISK_MOD_PORTS-1:0] s_mod_msel,
    output wire [   `ISK_MOD_PORTS*`ISK_REG_W-1:0] s_mod_m,
    output wire [`ISK_MOD_PORTS*`ISK_MPRIME_W-1:0] s_mod_mprime,

    // CLD and CST micro-ops
    input  wire                      s_uop_valid,
    output wire                      s_uop_ready,
    input  wire [   `ISK_SLOT_W-1:0] s_uop_slot,
    input  wire [    `ISK_CTX_W-1:0] s_uop_ctx,
    input  wire [     `ISK_NW_W-1:0] s_uop_nw,
    input  wire [ `ISK_UOP_OP_W-1:0] s_uop_op,
    input  wire [`ISK_REG_IDX_W-1:0] s_uop_dst,
    input  wire [`ISK_REG_IDX_W-1:0] s_uop_srca,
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

    // completion
    output wire                     m_done_valid,
    output wire [  `ISK_SLOT_W-1:0] m_done_slot,
    output wire [`ISK_STATUS_W-1:0] m_done_status
);

  localparam integer CTXS = `ISK_CTXS;
  localparam integer ENTRIES = 2 * `ISK_CTXS;
  localparam integer ENTRY_W = `ISK_CTX_W + 1;
  localparam integer COUNT_W = 5;
  localparam integer PORTS = `ISK_MOD_PORTS;
  localparam [COUNT_W-1:0] COUNT_ONE = 1;
  localparam [`ISK_BITLEN_W-1:0] EDDSA_BITS = 10'd255;
  localparam [2:0] EDDSA_P_MOD8 = 3'd5;

  // Per-context state
  reg  [`ISK_CTXS-1:0] refused_reg;
  wire [`ISK_CTXS-1:0] refused_next;

  genvar k;
  generate
    for (k = 0; k < CTXS; k = k + 1) begin : g_ctx
      reg [`ISK_CTX_ST_W-1:0] state_reg;
      reg [`ISK_CTX_ST_W-1:0] state_next;
      reg [COUNT_W-1:0] count_reg;
      reg [COUNT_W-1:0] count_next;
      reg busy_reg;
      reg [`ISK_GEN_W-1:0] gen_reg;
      reg [`ISK_ACLASS_W-1:0] aclass_reg;
      reg [`ISK_FORM_W-1:0] load_form_reg;
      reg [`ISK_FORM_W-1:0] form_reg;
      reg eddsa_prime_reg;
      reg eddsa_reg;

      wire inc_hit = s_ref_inc_valid && (s_ref_inc_ctx == k);
      wire dec_hit = s_ref_dec_valid && (s_ref_dec_ctx == k);
      wire begin_hit = s_load_begin_valid && (s_load_begin_ctx == k);
      wire end_hit = s_load_end_valid && (s_load_end_ctx == k);
      wire inval_hit = s_inval_valid && s_inval_mask[k];
      wire p_wr_hit = s_mod_wr_valid && (s_mod_wr_ctx == k) && (s_mod_wr_msel == `ISK_MSEL_P);

      // Refuse an invalidate of a context in use or about to be
      wire inval_ok = inval_hit && (state_reg != `ISK_CTX_LOADING) && (count_reg == 0) &&
          !inc_hit && !begin_hit;

      assign refused_next[k] = inval_hit && !inval_ok;

      // Count references
      always @(*) begin
        count_next = count_reg;
        if (inc_hit && !dec_hit) count_next = count_reg + COUNT_ONE;
        if (dec_hit && !inc_hit) count_next = count_reg - COUNT_ONE;
      end

      // Step the state
      always @(*) begin
        state_next = state_reg;
        if (begin_hit) state_next = `ISK_CTX_LOADING;
        else if (end_hit) state_next = s_load_end_ok ? `ISK_CTX_VALID : `ISK_CTX_INVALID;
        else if (inval_ok) state_next = `ISK_CTX_INVALID;
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          state_reg  <= `ISK_CTX_INVALID;
          count_reg  <= {COUNT_W{1'b0}};
          busy_reg   <= 1'b0;
          gen_reg    <= {`ISK_GEN_W{1'b0}};
          aclass_reg <= `ISK_ACLASS_GEN;
          load_form_reg <= `ISK_FORM_WEIER;
          form_reg <= `ISK_FORM_WEIER;
          eddsa_prime_reg <= 1'b0;
          eddsa_reg <= 1'b0;
        end else begin
          state_reg <= state_next;
          count_reg <= count_next;
          busy_reg  <= (count_next != 0);
          if (begin_hit) gen_reg <= gen_reg + 1'b1;
          if (s_aclass_wr_valid && (s_aclass_wr_ctx == k)) aclass_reg <= s_aclass_wr_class;

          // Take the form of a load that ends OK
          if (begin_hit) begin
            load_form_reg <= s_load_begin_form;
            form_reg <= `ISK_FORM_WEIER;
            eddsa_reg <= 1'b0;
          end else if (end_hit && s_load_end_ok) begin
            form_reg  <= load_form_reg;
            eddsa_reg <= (load_form_reg == `ISK_FORM_EDWARDS) && eddsa_prime_reg;
          end
          if (p_wr_hit)
            eddsa_prime_reg <= (s_mod_wr_bitlen == EDDSA_BITS) && (s_mod_wr_m[2:0] == EDDSA_P_MOD8);
        end
      end

      // Show the form only while the context is VALID
      wire valid = (state_reg == `ISK_CTX_VALID);
      assign ctx_form[k*`ISK_FORM_W+:`ISK_FORM_W] = valid ? form_reg : `ISK_FORM_WEIER;
      assign ctx_eddsa[k] = valid && eddsa_reg;

      assign ctx_state[k*`ISK_CTX_ST_W+:`ISK_CTX_ST_W] = state_reg;
      assign ctx_busy[k] = busy_reg;
      assign ctx_gen[k*`ISK_GEN_W+:`ISK_GEN_W] = gen_reg;
      assign ctx_aclass[k*`ISK_ACLASS_W+:`ISK_ACLASS_W] = aclass_reg;
    end
  endgenerate

  // Keep the refused mask of the last request
  always @(posedge clk) begin
    if (!rst_n) refused_reg <= {`ISK_CTXS{1'b0}};
    else if (s_inval_valid) refused_reg <= refused_next;
  end

  assign inval_refused = refused_reg;

  // Modulus table
  reg     [   `ISK_REG_W-1:0] mod_m_reg                                [0:ENTRIES-1];
  reg     [`ISK_MPRIME_W-1:0] mod_mprime_reg                           [0:ENTRIES-1];
  reg     [    `ISK_NW_W-1:0] mod_nw_reg                               [0:ENTRIES-1];
  reg     [`ISK_BITLEN_W-1:0] mod_bitlen_reg                           [0:ENTRIES-1];

  wire    [      ENTRY_W-1:0] wr_entry = {s_mod_wr_ctx, s_mod_wr_msel};

  integer                     e;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (e = 0; e < ENTRIES; e = e + 1) begin
        mod_nw_reg[e]     <= {`ISK_NW_W{1'b0}};
        mod_bitlen_reg[e] <= {`ISK_BITLEN_W{1'b0}};
      end
    end else if (s_mod_wr_valid) begin
      mod_nw_reg[wr_entry]     <= s_mod_wr_nw;
      mod_bitlen_reg[wr_entry] <= s_mod_wr_bitlen;
    end
  end

  // Table data needs no reset because no entry is read before its context loads
  always @(posedge clk) begin
    if (s_mod_wr_valid) begin
      mod_m_reg[wr_entry]      <= s_mod_wr_m;
      mod_mprime_reg[wr_entry] <= s_mod_wr_mprime;
    end
  end

  generate
    for (k = 0; k < CTXS; k = k + 1) begin : g_lens
      assign ctx_nw_p[k*`ISK_NW_W+:`ISK_NW_W] = mod_nw_reg[2*k];
      assign ctx_nw_n[k*`ISK_NW_W+:`ISK_NW_W] = mod_nw_reg[2*k+1];
      assign ctx_bitlen_p[k*`ISK_BITLEN_W+:`ISK_BITLEN_W] = mod_bitlen_reg[2*k];
      assign ctx_bitlen_n[k*`ISK_BITLEN_W+:`ISK_BITLEN_W] = mod_bitlen_reg[2*k+1];
    end
  endgenerate

  // Registered read ports
  genvar p;
  generate
    for (p = 0; p < PORTS; p = p + 1) begin : g_port
      reg [`ISK_REG_W-1:0] m_reg;
      reg [`ISK_MPRIME_W-1:0] mprime_reg;
      wire [ENTRY_W-1:0] entry = {s_mod_ctx[p*`ISK_CTX_W+:`ISK_CTX_W], s_mod_msel[p]};

      always @(posedge clk) begin
        m_reg      <= mod_m_reg[entry];
        mprime_reg <= mod_mprime_reg[entry];
      end

      assign s_mod_m[p*`ISK_REG_W+:`ISK_REG_W] = m_reg;
      assign s_mod_mprime[p*`ISK_MPRIME_W+:`ISK_MPRIME_W] = mprime_reg;
    end
  endgenerate

  // Constant moves
  wire unused_imm = ^s_uop_imm[`ISK_UOP_IMM_W-1:`ISK_CF_W];

  isk_ctx_move u_move (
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
      .s_uop_field   (s_uop_imm[`ISK_CF_W-1:0]),
      .m_rd_valid    (m_rd_valid),
      .m_rd_ready    (m_rd_ready),
      .m_rd_slot     (m_rd_slot),
      .m_rd_reg      (m_rd_reg),
      .m_rd_beat     (m_rd_beat),
      .m_rd_final    (m_rd_final),
      .m_rd_rsp_valid(m_rd_rsp_valid),
      .m_rd_rsp_data (m_rd_rsp_data),
      .m_wr_valid    (m_wr_valid),
      .m_wr_ready    (m_wr_ready),
      .m_wr_slot     (m_wr_slot),
      .m_wr_reg      (m_wr_reg),
      .m_wr_beat     (m_wr_beat),
      .m_wr_data     (m_wr_data),
      .m_wr_final    (m_wr_final),
      .m_done_valid  (m_done_valid),
      .m_done_slot   (m_done_slot),
      .m_done_status (m_done_status)
  );

endmodule
