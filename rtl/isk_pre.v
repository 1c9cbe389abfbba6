// Context preparation
`include "isk_defs.vh"

module isk_pre (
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
    input  wire                      s_uop_msel,
    input  wire [`ISK_UOP_IMM_W-1:0] s_uop_imm,

    // modulus table read port (p for the a-class)
    output wire [`ISK_CTX_W-1:0] m_mod_ctx,
    output wire                  m_mod_msel,
    input  wire [`ISK_REG_W-1:0] m_mod_m,

    // modulus table and a-class writes
    output wire                     m_mod_wr_valid,
    output wire [   `ISK_CTX_W-1:0] m_mod_wr_ctx,
    output wire                     m_mod_wr_msel,
    output wire [   `ISK_REG_W-1:0] m_mod_wr_m,
    output wire [`ISK_MPRIME_W-1:0] m_mod_wr_mprime,
    output wire [    `ISK_NW_W-1:0] m_mod_wr_nw,
    output wire [`ISK_BITLEN_W-1:0] m_mod_wr_bitlen,
    output wire                     m_aclass_wr_valid,
    output wire [   `ISK_CTX_W-1:0] m_aclass_wr_ctx,
    output wire [`ISK_ACLASS_W-1:0] m_aclass_wr_class,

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

    // completion with the flags of LCHK
    output wire                     m_done_valid,
    output wire [  `ISK_SLOT_W-1:0] m_done_slot,
    output wire [`ISK_STATUS_W-1:0] m_done_status,
    output wire [ `ISK_FLAGS_W-1:0] m_done_fmask,
    output wire [ `ISK_FLAGS_W-1:0] m_done_fval
);

  localparam integer WORD_W = `ISK_WORD_W;
  localparam integer WORDS = `ISK_WORDS;
  localparam integer REG_W = `ISK_REG_W;
  localparam integer BEAT_W = `ISK_BEAT_W;
  localparam integer WIDX_W = 4;
  localparam integer POS_W = 6;
  localparam integer COUNT_W = 11;
  localparam [WIDX_W-1:0] LAST_WORD = 4'd8;
  localparam [POS_W-1:0] LAST_BIT = 6'd63;
  localparam [`ISK_BITLEN_W-1:0] P_MIN = 10'd160;
  localparam [`ISK_BITLEN_W-1:0] P_MAX = 10'd521;
  localparam [`ISK_BITLEN_W-1:0] N_MIN = 10'd160;

  localparam integer SUB_W = 4;
  localparam integer STATE_W = 5;
  localparam [STATE_W-1:0] ST_IDLE = 5'd0;
  localparam [STATE_W-1:0] ST_READ = 5'd1;
  localparam [STATE_W-1:0] ST_WAIT = 5'd2;
  localparam [STATE_W-1:0] ST_FIND_WORD = 5'd3;
  localparam [STATE_W-1:0] ST_FIND_BIT = 5'd4;
  localparam [STATE_W-1:0] ST_CHECK = 5'd5;
  localparam [STATE_W-1:0] ST_MPRIME = 5'd6;
  localparam [STATE_W-1:0] ST_RINIT = 5'd7;
  localparam [STATE_W-1:0] ST_DOUBLE = 5'd8;
  localparam [STATE_W-1:0] ST_SELECT = 5'd9;
  localparam [STATE_W-1:0] ST_WRITE = 5'd10;
  localparam [STATE_W-1:0] ST_CLASS = 5'd11;
  localparam [STATE_W-1:0] ST_DONE = 5'd12;
  localparam [STATE_W-1:0] ST_LREAD = 5'd13;
  localparam [STATE_W-1:0] ST_LWAIT = 5'd14;
  localparam [STATE_W-1:0] ST_LBIT = 5'd15;
  localparam [STATE_W-1:0] ST_LCHECK = 5'd16;
  localparam [STATE_W-1:0] ST_LWRITE = 5'd17;
  localparam [STATE_W-1:0] ST_FWAIT = 5'd18;
  localparam [STATE_W-1:0] ST_FCHECK = 5'd19;
  localparam [STATE_W-1:0] ST_FSTART = 5'd20;
  localparam [STATE_W-1:0] ST_FRUN = 5'd21;
  localparam [STATE_W-1:0] ST_HWRITE = 5'd22;

  // Long moduli: 8 registers of 2 beats, word counts above 16 and 32
  localparam integer LBEAT_W = 4;
  localparam [LBEAT_W-1:0] LBEAT_LAST = 4'd15;
  localparam integer LWIDX_W = 6;
  localparam [`ISK_LNW_W-1:0] LNW_HALF = `ISK_LONG_HALF_WORDS;
  localparam [`ISK_LNW_W-1:0] LNW_W4 = `ISK_LONG_W4_WORDS;

  // Last beat index of an nw-word value
  function [1:0] last_beat;
    input [`ISK_NW_W-1:0] nw;
    begin
      if (nw > 4'd8) last_beat = 2'd2;
      else if (nw > 4'd4) last_beat = 2'd1;
      else last_beat = 2'd0;
    end
  endfunction

  reg  [       STATE_W-1:0] state_reg;

  // Request
  reg  [   `ISK_SLOT_W-1:0] slot_reg;
  reg  [    `ISK_CTX_W-1:0] ctx_reg;
  reg                       msel_reg;
  reg  [`ISK_REG_IDX_W-1:0] dst_reg;
  reg  [`ISK_REG_IDX_W-1:0] srca_reg;
  reg  [     `ISK_NW_W-1:0] nw_reg;
  reg                       aclass_reg;
  reg  [               1:0] last_reg;
  reg  [               1:0] rd_beat_reg;
  reg  [               1:0] rsp_beat_reg;
  reg  [ `ISK_STATUS_W-1:0] status_reg;
  reg  [         SUB_W-1:0] sub_reg;
  reg  [               1:0] form_reg;
  reg  [               7:0] cofactor_reg;

  // Datapath
  reg  [         REG_W-1:0] value_reg;
  reg  [         REG_W-1:0] x_reg;
  reg  [         REG_W-1:0] diff_reg;
  reg  [        WIDX_W-1:0] index_reg;
  reg  [        WORD_W-1:0] top_word_reg;
  reg  [        WIDX_W-1:0] top_index_reg;
  reg  [ `ISK_BITLEN_W-1:0] bitlen_reg;
  reg  [        WORD_W-1:0] hensel_reg;
  reg  [        WORD_W-1:0] mprime_reg;
  reg  [         POS_W-1:0] bit_reg;
  reg  [       COUNT_W-1:0] doubles_reg;
  reg                       carry_reg;
  reg                       borrow_reg;
  reg                       zero_reg;
  reg                       m3_reg;
  reg  [               1:0] wr_beat_reg;

  // Bit length of p per context for the n check
  reg  [ `ISK_BITLEN_W-1:0] pbits_reg                           [0:`ISK_CTXS-1];

  // Cofactor product and Hasse check results
  wire                      form_done;
  wire                      form_pass;
  wire                      form_msel;
  wire [         REG_W-1:0] form_product;

  wire [         SUB_W-1:0] sub = s_uop_imm[`ISK_PR_SUB];
  wire                      accept = s_uop_valid && s_uop_ready;
  wire                      rd_grant = m_rd_valid && m_rd_ready;
  wire                      wr_grant = m_wr_valid && m_wr_ready;

  assign s_uop_ready = (state_reg == ST_IDLE);

  // Long check state
  reg long_reg;
  reg [LBEAT_W-1:0] lrd_beat_reg;
  reg [LBEAT_W-1:0] lrsp_beat_reg;
  reg [LWIDX_W-1:0] ltop_index_reg;
  reg lhigh_reg;
  reg [`ISK_LBITLEN_W-1:0] lbitlen_reg;
  reg lok_reg;
  reg [1:0] lwr_beat_reg;

  // Select word index_reg
  wire [WORD_W-1:0] x_word = x_reg[index_reg*WORD_W+:WORD_W];
  wire [WORD_W-1:0] m_word = value_reg[index_reg*WORD_W+:WORD_W];
  wire [WORD_W-1:0] p_word = m_mod_m[index_reg*WORD_W+:WORD_W];
  wire index_in_nw = ({1'b0, index_reg} < {1'b0, nw_reg});
  wire index_last = (index_reg == LAST_WORD);

  // Double one word and subtract the modulus
  wire [WORD_W-1:0] twice_word = {x_word[WORD_W-2:0], carry_reg};
  wire [WORD_W:0] sub_word = {1'b0, twice_word} - {1'b0, m_word} - {{WORD_W{1'b0}}, borrow_reg};
  wire double_last = ({1'b0, index_reg} == {1'b0, nw_reg} - 5'd1);

  // Compare one word of a with zero and p - 3
  wire [WORD_W-1:0] a_word = index_in_nw ? m_word : {WORD_W{1'b0}};
  wire [WORD_W-1:0] three = (index_reg == 0) ? 64'd3 : 64'd0;
  wire [WORD_W:0] pm3_word = {1'b0, p_word} - {1'b0, three} - {{WORD_W{1'b0}}, borrow_reg};

  // Find the top nonzero word
  reg [WIDX_W-1:0] top_index;
  integer w;
  always @(*) begin
    top_index = {WIDX_W{1'b0}};
    for (w = 0; w < WORDS; w = w + 1) begin
      if (value_reg[w*WORD_W+:WORD_W] != 0) top_index = w[WIDX_W-1:0];
    end
  end

  // Find the top set bit of that word
  reg [POS_W-1:0] top_bit;
  integer b;
  always @(*) begin
    top_bit = {POS_W{1'b0}};
    for (b = 0; b < WORD_W; b = b + 1) begin
      if (top_word_reg[b]) top_bit = b[POS_W-1:0];
    end
  end

  wire top_zero = (top_word_reg == 0);

  // Range checks
  wire [`ISK_BITLEN_W-1:0] pbits = pbits_reg[ctx_reg];
  wire [`ISK_BITLEN_W:0] n_max = {1'b0, pbits} + 11'd1;
  wire p_ok = (bitlen_reg >= P_MIN) && (bitlen_reg <= P_MAX);
  wire n_ok = (bitlen_reg >= N_MIN) && ({1'b0, bitlen_reg} <= n_max);
  wire range_ok = (msel_reg == `ISK_MSEL_N) ? n_ok : p_ok;
  wire odd_ok = value_reg[0];
  wire [`ISK_BITLEN_W:0] bitlen_round = {1'b0, bitlen_reg} + 11'd63;
  wire [`ISK_NW_W-1:0] bitlen_nw = bitlen_round[`ISK_NW_W+5:6];

  // Start point 2^(bitlen-1)
  wire [`ISK_BITLEN_W-1:0] top_pos = bitlen_reg - 1'b1;
  wire [`ISK_BITLEN_W:0] double_count = {1'b0, nw_reg, 6'd0} - {1'b0, bitlen_reg} + 11'd1;

  // Hensel lifting, one bit of m' per cycle
  wire [WORD_W:0] hensel_sum = {1'b0, hensel_reg} + {1'b0, value_reg[WORD_W-1:0]};

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
    end else begin
      case (state_reg)
        ST_IDLE: begin
          if (accept) begin
            case (sub)
              `ISK_PR_LCHK: state_reg <= ST_LREAD;
              `ISK_PR_FORMCHK: state_reg <= ST_FWAIT;
              `ISK_PR_HN: state_reg <= ST_FSTART;
              default: state_reg <= ST_READ;
            endcase
          end
        end
        ST_READ: begin
          if (rd_grant && m_rd_final) state_reg <= ST_WAIT;
        end
        ST_WAIT: begin
          if (m_rd_rsp_valid && (rsp_beat_reg == last_reg)) begin
            if (aclass_reg) state_reg <= ST_CLASS;
            else if (sub_reg == `ISK_PR_HASSE) state_reg <= ST_FSTART;
            else state_reg <= ST_FIND_WORD;
          end
        end
        ST_FIND_WORD: state_reg <= ST_FIND_BIT;
        ST_FIND_BIT: state_reg <= ST_CHECK;
        ST_CHECK: state_reg <= (odd_ok && range_ok) ? ST_MPRIME : ST_DONE;
        ST_MPRIME: begin
          if (bit_reg == LAST_BIT) state_reg <= long_reg ? ST_LWRITE : ST_RINIT;
        end
        ST_RINIT: state_reg <= ST_DOUBLE;
        ST_DOUBLE: begin
          if (double_last) state_reg <= ST_SELECT;
        end
        ST_SELECT: begin
          if (doubles_reg == 1) state_reg <= ST_WRITE;
          else state_reg <= ST_DOUBLE;
        end
        ST_WRITE: begin
          if (wr_grant && m_wr_final) state_reg <= ST_DONE;
        end
        ST_CLASS: begin
          if (index_last) state_reg <= ST_DONE;
        end
        ST_DONE: state_reg <= ST_IDLE;
        ST_LREAD: begin
          if (rd_grant && (lrd_beat_reg == LBEAT_LAST)) state_reg <= ST_LWAIT;
        end
        ST_LWAIT: begin
          if (m_rd_rsp_valid && (lrsp_beat_reg == LBEAT_LAST)) state_reg <= ST_LBIT;
        end
        ST_LBIT: state_reg <= ST_LCHECK;
        ST_LCHECK: state_reg <= lok_reg ? ST_MPRIME : ST_DONE;
        ST_LWRITE: begin
          if (wr_grant && m_wr_final) state_reg <= ST_DONE;
        end
        ST_FWAIT: state_reg <= ST_FCHECK;
        ST_FCHECK: state_reg <= ST_DONE;
        ST_FSTART: state_reg <= ST_FRUN;
        ST_FRUN: begin
          if (form_done) state_reg <= (sub_reg == `ISK_PR_HN) ? ST_HWRITE : ST_DONE;
        end
        ST_HWRITE: begin
          if (wr_grant && m_wr_final) state_reg <= ST_DONE;
        end
        default: state_reg <= ST_IDLE;
      endcase
    end
  end

  // Latch the request
  always @(posedge clk) begin
    if (accept) begin
      slot_reg     <= s_uop_slot;
      ctx_reg      <= s_uop_ctx;
      msel_reg     <= s_uop_msel;
      dst_reg      <= s_uop_dst;
      srca_reg     <= s_uop_srca;
      nw_reg       <= s_uop_nw;
      aclass_reg   <= (sub == `ISK_PR_ACLASS);
      long_reg     <= (sub == `ISK_PR_LCHK);
      last_reg     <= (sub == `ISK_PR_ACLASS) ? last_beat(s_uop_nw) : 2'd2;
      sub_reg      <= sub;
      form_reg     <= s_uop_imm[`ISK_PR_FORM];
      cofactor_reg <= s_uop_imm[`ISK_PR_COFACTOR];
    end else if (state_reg == ST_CHECK) begin
      nw_reg <= bitlen_nw;
    end
  end

  // Read the source
  always @(posedge clk) begin
    if (accept) begin
      rd_beat_reg  <= 2'd0;
      rsp_beat_reg <= 2'd0;
    end else begin
      if (rd_grant) rd_beat_reg <= rd_beat_reg + 2'd1;
      if (m_rd_rsp_valid) rsp_beat_reg <= rsp_beat_reg + 2'd1;
    end
  end

  // Read beats 0 and 1 of the eight long registers
  always @(posedge clk) begin
    if (accept) begin
      lrd_beat_reg  <= {LBEAT_W{1'b0}};
      lrsp_beat_reg <= {LBEAT_W{1'b0}};
    end else begin
      if (rd_grant) lrd_beat_reg <= lrd_beat_reg + 1'b1;
      if (m_rd_rsp_valid) lrsp_beat_reg <= lrsp_beat_reg + 1'b1;
    end
  end

  wire lread = (state_reg == ST_LREAD);

  assign m_rd_valid = (state_reg == ST_READ) || lread;
  assign m_rd_slot  = slot_reg;
  assign m_rd_reg   = lread ? srca_reg + {2'b00, lrd_beat_reg[LBEAT_W-1:1]} : srca_reg;
  assign m_rd_beat  = lread ? {1'b0, lrd_beat_reg[0]} : rd_beat_reg;
  assign m_rd_final = lread ? lrd_beat_reg[0] : (rd_beat_reg == last_reg);

  // Find the top nonzero word of a long beat
  reg           lbeat_nonzero;
  reg     [1:0] lbeat_top;
  integer       k;
  always @(*) begin
    lbeat_nonzero = 1'b0;
    lbeat_top     = 2'd0;
    for (k = 0; k < `ISK_BEAT_WORDS; k = k + 1) begin
      if (m_rd_rsp_data[k*WORD_W+:WORD_W] != 0) begin
        lbeat_nonzero = 1'b1;
        lbeat_top     = k[1:0];
      end
    end
  end

  wire [WORD_W-1:0] lbeat_word = m_rd_rsp_data[lbeat_top*WORD_W+:WORD_W];
  wire lbeat_first = (lrsp_beat_reg == 0);
  wire lbeat_high = lbeat_first ? ((m_rd_rsp_data[BEAT_W-1:WORD_W] != 0) ||
      (m_rd_rsp_data[WORD_W-1:0] >= 64'd3)) : lbeat_nonzero;

  // Track the top word, the low word and m >= 3 over the beats
  always @(posedge clk) begin
    if (accept) begin
      ltop_index_reg <= {LWIDX_W{1'b0}};
      lhigh_reg      <= 1'b0;
    end else if (long_reg && m_rd_rsp_valid) begin
      if (lbeat_nonzero) ltop_index_reg <= {lrsp_beat_reg, lbeat_top};
      if (lbeat_high) lhigh_reg <= 1'b1;
    end
  end

  // Bit length, N and the checks
  wire [`ISK_LNW_W-1:0] lnw = {1'b0, ltop_index_reg} + 1'b1;

  always @(posedge clk) begin
    if (state_reg == ST_LBIT) begin
      lbitlen_reg <= top_zero ? {`ISK_LBITLEN_W{1'b0}} : {1'b0, ltop_index_reg, top_bit} + 1'b1;
      lok_reg     <= value_reg[0] && lhigh_reg;
    end
  end

  // Collect the returned beats
  always @(posedge clk) begin
    if (accept) begin
      value_reg <= {REG_W{1'b0}};
    end else if (long_reg && m_rd_rsp_valid) begin
      if (lbeat_first) value_reg[WORD_W-1:0] <= m_rd_rsp_data[WORD_W-1:0];
    end else if (m_rd_rsp_valid) begin
      case (rsp_beat_reg)
        2'd0: value_reg[0+:BEAT_W] <= m_rd_rsp_data;
        2'd1: value_reg[BEAT_W+:BEAT_W] <= m_rd_rsp_data;
        default: value_reg[2*BEAT_W+:WORD_W] <= m_rd_rsp_data[WORD_W-1:0];
      endcase
    end
  end

  // Bit length
  always @(posedge clk) begin
    if (state_reg == ST_FIND_WORD) begin
      top_index_reg <= top_index;
      top_word_reg  <= value_reg[top_index*WORD_W+:WORD_W];
    end
    if (state_reg == ST_FIND_BIT) begin
      bitlen_reg <= top_zero ? {`ISK_BITLEN_W{1'b0}} : {top_index_reg, top_bit} + 1'b1;
    end
    if (accept) begin
      top_word_reg <= {WORD_W{1'b0}};
    end else if (long_reg && m_rd_rsp_valid && lbeat_nonzero) begin
      top_word_reg <= lbeat_word;
    end
  end

  // Record p's bit length for the n check of the same load
  integer c;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (c = 0; c < `ISK_CTXS; c = c + 1) pbits_reg[c] <= {`ISK_BITLEN_W{1'b0}};
    end else if ((state_reg == ST_CHECK) && (msel_reg == `ISK_MSEL_P)) begin
      pbits_reg[ctx_reg] <= (odd_ok && range_ok) ? bitlen_reg : {`ISK_BITLEN_W{1'b0}};
    end
  end

  // Check the form, and for E and M the cofactor, against p
  wire form_curve = (form_reg == `ISK_FORM_EDWARDS) || (form_reg == `ISK_FORM_MONT);
  wire form_ok = (form_reg == `ISK_FORM_WEIER) || (form_curve && (cofactor_reg != 8'd0) &&
      ((form_reg != `ISK_FORM_EDWARDS) || (m_mod_m[1:0] == 2'b01)));

  // Status
  wire sub_known = (sub == `ISK_PR_MODCHK) || (sub == `ISK_PR_ACLASS) || (sub == `ISK_PR_LCHK) ||
      (sub == `ISK_PR_FORMCHK) || (sub == `ISK_PR_HN) || (sub == `ISK_PR_HASSE);

  always @(posedge clk) begin
    if (accept) begin
      status_reg <= sub_known ? `ISK_ST_OK : `ISK_ST_BAD_OPCODE;
    end else if ((state_reg == ST_CHECK) && !(odd_ok && range_ok)) begin
      status_reg <= `ISK_ST_CTX_PARAM;
    end else if ((state_reg == ST_LCHECK) && !lok_reg) begin
      status_reg <= `ISK_ST_MODULUS;
    end else if ((state_reg == ST_FCHECK) && !form_ok) begin
      status_reg <= `ISK_ST_CTX_PARAM;
    end else if ((state_reg == ST_FRUN) && form_done && (sub_reg == `ISK_PR_HASSE) && !form_pass) begin
      status_reg <= `ISK_ST_CTX_PARAM;
    end
  end

  // h n and the Hasse check

  isk_pre_form u_form (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (state_reg == ST_FSTART),
      .hasse   (sub_reg == `ISK_PR_HASSE),
      .cofactor(cofactor_reg),
      .hn      (value_reg),
      .mod_msel(form_msel),
      .mod_m   (m_mod_m),
      .done    (form_done),
      .pass    (form_pass),
      .product (form_product)
  );

  // Word count and m'
  always @(posedge clk) begin
    if ((state_reg == ST_CHECK) || (state_reg == ST_LCHECK)) begin
      hensel_reg <= 64'd1;
      bit_reg    <= {POS_W{1'b0}};
      mprime_reg <= {WORD_W{1'b0}};
    end else if (state_reg == ST_MPRIME) begin
      bit_reg <= bit_reg + 1'b1;
      if (hensel_reg[0]) begin
        mprime_reg[bit_reg] <= 1'b1;
        hensel_reg <= hensel_sum[WORD_W:1];
      end else begin
        hensel_reg <= hensel_reg >> 1;
      end
    end
  end

  // Modular doubling from 2^(bitlen-1) up to R mod m
  integer i;
  always @(posedge clk) begin
    case (state_reg)
      ST_RINIT: begin
        for (i = 0; i < WORDS; i = i + 1) begin
          x_reg[i*WORD_W+:WORD_W] <= (top_pos[`ISK_BITLEN_W-1:6] == i[3:0]) ?
              ({{(WORD_W - 1) {1'b0}}, 1'b1} << top_pos[5:0]) : {WORD_W{1'b0}};
        end
        diff_reg    <= {REG_W{1'b0}};
        doubles_reg <= double_count;
        index_reg   <= {WIDX_W{1'b0}};
        carry_reg   <= 1'b0;
        borrow_reg  <= 1'b0;
      end
      ST_DOUBLE: begin
        x_reg[index_reg*WORD_W+:WORD_W] <= twice_word;
        diff_reg[index_reg*WORD_W+:WORD_W] <= sub_word[WORD_W-1:0];
        carry_reg <= x_word[WORD_W-1];
        borrow_reg <= sub_word[WORD_W];
        index_reg <= index_reg + 1'b1;
      end
      ST_SELECT: begin
        // A carry out of the top word means 2x is past R, so it is above m
        if (carry_reg || !borrow_reg) x_reg <= diff_reg;
        doubles_reg <= doubles_reg - 1'b1;
        index_reg   <= {WIDX_W{1'b0}};
        carry_reg   <= 1'b0;
        borrow_reg  <= 1'b0;
      end
      ST_WAIT: begin
        index_reg  <= {WIDX_W{1'b0}};
        borrow_reg <= 1'b0;
        zero_reg   <= 1'b1;
        m3_reg     <= 1'b1;
      end
      ST_CLASS: begin
        if (a_word != 0) zero_reg <= 1'b0;
        if (a_word != pm3_word[WORD_W-1:0]) m3_reg <= 1'b0;
        borrow_reg <= pm3_word[WORD_W];
        index_reg  <= index_reg + 1'b1;
      end
      default: ;
    endcase
  end

  // Write R mod m and the table entry
  always @(posedge clk) begin
    if ((state_reg == ST_SELECT) || (state_reg == ST_FSTART)) wr_beat_reg <= 2'd0;
    else if (wr_grant) wr_beat_reg <= wr_beat_reg + 2'd1;
  end

  reg table_wr_reg;
  reg class_wr_reg;
  reg [`ISK_ACLASS_W-1:0] class_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      table_wr_reg <= 1'b0;
      class_wr_reg <= 1'b0;
    end else begin
      table_wr_reg <= (state_reg == ST_SELECT) && (doubles_reg == 1);
      class_wr_reg <= (state_reg == ST_CLASS) && index_last;
    end
  end

  always @(posedge clk) begin
    if ((state_reg == ST_CLASS) && index_last) begin
      if (zero_reg && (a_word == 0)) class_reg <= `ISK_ACLASS_ZERO;
      else if (m3_reg && (a_word == pm3_word[WORD_W-1:0])) class_reg <= `ISK_ACLASS_M3;
      else class_reg <= `ISK_ACLASS_GEN;
    end
  end

  assign m_mod_ctx = ctx_reg;
  assign m_mod_msel = form_msel;

  assign m_mod_wr_valid = table_wr_reg;
  assign m_mod_wr_ctx = ctx_reg;
  assign m_mod_wr_msel = msel_reg;
  assign m_mod_wr_m = value_reg;
  assign m_mod_wr_mprime = mprime_reg;
  assign m_mod_wr_nw = nw_reg;
  assign m_mod_wr_bitlen = bitlen_reg;

  assign m_aclass_wr_valid = class_wr_reg;
  assign m_aclass_wr_ctx = ctx_reg;
  assign m_aclass_wr_class = class_reg;

  wire [1:0] wr_last = last_beat(nw_reg);

  // Write m' and the long information word, zeros elsewhere
  always @(posedge clk) begin
    if (state_reg == ST_LCHECK) lwr_beat_reg <= 2'd0;
    else if (wr_grant) lwr_beat_reg <= lwr_beat_reg + 2'd1;
  end

  reg [WORD_W-1:0] linfo;
  always @(*) begin
    linfo = {WORD_W{1'b0}};
    linfo[`ISK_LINFO_NW] = lnw;
    linfo[`ISK_LINFO_BITLEN] = lbitlen_reg;
  end

  wire lwrite = (state_reg == ST_LWRITE);
  wire [BEAT_W-1:0] lwr_data = (lwr_beat_reg == 2'd0) ?
      {{(BEAT_W - 2 * WORD_W) {1'b0}}, linfo, mprime_reg} : {BEAT_W{1'b0}};

  // HN writes its product over all three beats
  wire hwrite = (state_reg == ST_HWRITE);
  wire [REG_W-1:0] wr_value = hwrite ? form_product : x_reg;

  assign m_wr_valid = (state_reg == ST_WRITE) || lwrite || hwrite;
  assign m_wr_slot = slot_reg;
  assign m_wr_reg = dst_reg;
  assign m_wr_beat = lwrite ? lwr_beat_reg : wr_beat_reg;
  assign m_wr_final = lwrite ? (lwr_beat_reg == 2'd2) : hwrite ? (wr_beat_reg == 2'd2) :
      (wr_beat_reg == wr_last);
  assign m_wr_data = lwrite ? lwr_data : (wr_beat_reg == 2'd2) ?
      {{(BEAT_W - WORD_W) {1'b0}}, wr_value[2*BEAT_W+:WORD_W]} :
      wr_value[wr_beat_reg[0]*BEAT_W+:BEAT_W];

  wire unused_pre = ^{s_uop_op, s_uop_imm[`ISK_UOP_IMM_W-1:16], s_uop_imm[7:6],
      bitlen_round[`ISK_BITLEN_W],
      bitlen_round[5:0], hensel_sum[0]};

  // Completion
  reg done_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) done_valid_reg <= 1'b0;
    else done_valid_reg <= (state_reg == ST_DONE);
  end

  // Report the store size and window width of a checked long modulus
  localparam [`ISK_FLAGS_W-1:0] LCHK_FLAGS = (8'd1 << `ISK_FLAG_ZERO) | (8'd1 << `ISK_FLAG_CARRY);
  wire lflags = long_reg && (status_reg == `ISK_ST_OK);
  reg [`ISK_FLAGS_W-1:0] lfval;
  always @(*) begin
    lfval = {`ISK_FLAGS_W{1'b0}};
    lfval[`ISK_FLAG_ZERO] = (lnw > LNW_HALF);
    lfval[`ISK_FLAG_CARRY] = (lnw > LNW_W4);
  end

  assign m_done_valid  = done_valid_reg;
  assign m_done_slot   = slot_reg;
  assign m_done_status = status_reg;
  assign m_done_fmask  = lflags ? LCHK_FLAGS : {`ISK_FLAGS_W{1'b0}};
  assign m_done_fval   = lflags ? lfval : {`ISK_FLAGS_W{1'b0}};

endmodule
