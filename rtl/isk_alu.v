// Modular ALU
`include "isk_defs.vh"

module isk_alu (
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

    // modulus table read port
    output wire [`ISK_CTX_W-1:0] m_mod_ctx,
    output wire                  m_mod_msel,
    input  wire [`ISK_REG_W-1:0] m_mod_m,

    // operand memory, two read ports and one write port
    output wire [                  1:0] m_rd_valid,
    input  wire [                  1:0] m_rd_ready,
    output wire [    2*`ISK_SLOT_W-1:0] m_rd_slot,
    output wire [ 2*`ISK_REG_IDX_W-1:0] m_rd_reg,
    output wire [2*`ISK_BEAT_IDX_W-1:0] m_rd_beat,
    output wire [                  1:0] m_rd_final,
    input  wire [                  1:0] m_rd_rsp_valid,
    input  wire [    2*`ISK_BEAT_W-1:0] m_rd_rsp_data,
    output wire                         m_wr_valid,
    input  wire                         m_wr_ready,
    output wire [      `ISK_SLOT_W-1:0] m_wr_slot,
    output wire [   `ISK_REG_IDX_W-1:0] m_wr_reg,
    output wire [  `ISK_BEAT_IDX_W-1:0] m_wr_beat,
    output wire [      `ISK_BEAT_W-1:0] m_wr_data,
    output wire                         m_wr_final,

    // completion
    output wire                    m_done_valid,
    output wire [ `ISK_SLOT_W-1:0] m_done_slot,
    output wire [`ISK_FLAGS_W-1:0] m_done_fmask,
    output wire [`ISK_FLAGS_W-1:0] m_done_fval,

    // activity
    output wire alu_busy
);

  localparam integer SLOT_W = `ISK_SLOT_W;
  localparam integer CTX_W = `ISK_CTX_W;
  localparam integer NW_W = `ISK_NW_W;
  localparam integer OP_W = `ISK_UOP_OP_W;
  localparam integer REG_IDX_W = `ISK_REG_IDX_W;
  localparam integer IMM_W = `ISK_UOP_IMM_W;
  localparam integer BEAT_IDX_W = `ISK_BEAT_IDX_W;
  localparam integer BEAT_W = `ISK_BEAT_W;
  localparam integer WORD_W = `ISK_WORD_W;
  localparam integer WORDS = `ISK_WORDS;
  localparam integer REG_W = `ISK_REG_W;
  localparam integer FLAGS_W = `ISK_FLAGS_W;
  localparam integer EXT_W = REG_W + 4;
  localparam integer RES_DEPTH = 10;
  localparam integer RES_PTR_W = 4;
  localparam integer CREDIT_W = 4;
  localparam [CREDIT_W-1:0] CREDITS = 4'd10;
  localparam [RES_PTR_W-1:0] RES_LAST = 4'd9;
  localparam integer META_W = SLOT_W + NW_W + OP_W + REG_IDX_W + IMM_W + 1;

  localparam [OP_W-1:0] OP_MADD = `ISK_UOP_MADD;
  localparam [OP_W-1:0] OP_MSUB = `ISK_UOP_MSUB;
  localparam [OP_W-1:0] OP_MHALF = `ISK_UOP_MHALF;
  localparam [OP_W-1:0] OP_CMP = `ISK_UOP_CMP;
  localparam [OP_W-1:0] OP_MSML = `ISK_UOP_MSML;
  localparam [OP_W-1:0] OP_ADD = `ISK_UOP_ADD;
  localparam [OP_W-1:0] OP_SUB = `ISK_UOP_SUB;
  localparam [OP_W-1:0] OP_SHR = `ISK_UOP_SHR;
  localparam [OP_W-1:0] OP_SEL = `ISK_UOP_SEL;
  localparam [OP_W-1:0] OP_MNEG = `ISK_UOP_MNEG;
  localparam [OP_W-1:0] OP_SETI = `ISK_UOP_SETI;
  localparam [OP_W-1:0] OP_CMPM = `ISK_UOP_CMPM;

  localparam [1:0] SML_3 = 2'd1;
  localparam [1:0] SML_8 = 2'd3;
  localparam integer SEL_IMM_BIT = 8;

  // Helpers
  function automatic [1:0] beats_of(input [NW_W-1:0] nw);
    beats_of = (nw > 4'd8) ? 2'd3 : (nw > 4'd4) ? 2'd2 : 2'd1;
  endfunction

  function automatic [REG_W-1:0] word_mask(input [NW_W-1:0] nw);
    integer w;
    begin
      word_mask = {REG_W{1'b0}};
      for (w = 0; w < WORDS; w = w + 1) begin
        if (w < nw) begin
          word_mask[w*WORD_W+:WORD_W] = {WORD_W{1'b1}};
        end
      end
    end
  endfunction

  // Issue queue
  reg  [   SLOT_W-1:0] uq_slot_reg  [0:1];
  reg  [    CTX_W-1:0] uq_ctx_reg   [0:1];
  reg  [     NW_W-1:0] uq_nw_reg    [0:1];
  reg  [     OP_W-1:0] uq_op_reg    [0:1];
  reg  [REG_IDX_W-1:0] uq_dst_reg   [0:1];
  reg  [REG_IDX_W-1:0] uq_srca_reg  [0:1];
  reg  [REG_IDX_W-1:0] uq_srcb_reg  [0:1];
  reg                  uq_msel_reg  [0:1];
  reg  [    IMM_W-1:0] uq_imm_reg   [0:1];
  reg                  uq_wptr_reg;
  reg                  uq_rptr_reg;
  reg  [          1:0] uq_count_reg;

  wire                 push;
  wire                 pop;

  assign s_uop_ready = (uq_count_reg != 2'd2);
  assign push = s_uop_valid && s_uop_ready;

  always @(posedge clk) begin
    if (push) begin
      uq_slot_reg[uq_wptr_reg] <= s_uop_slot;
      uq_ctx_reg[uq_wptr_reg]  <= s_uop_ctx;
      uq_nw_reg[uq_wptr_reg]   <= s_uop_nw;
      uq_op_reg[uq_wptr_reg]   <= s_uop_op;
      uq_dst_reg[uq_wptr_reg]  <= s_uop_dst;
      uq_srca_reg[uq_wptr_reg] <= s_uop_srca;
      uq_srcb_reg[uq_wptr_reg] <= s_uop_srcb;
      uq_msel_reg[uq_wptr_reg] <= s_uop_msel;
      uq_imm_reg[uq_wptr_reg]  <= s_uop_imm;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      uq_wptr_reg  <= 1'b0;
      uq_rptr_reg  <= 1'b0;
      uq_count_reg <= 2'd0;
    end else begin
      if (push) begin
        uq_wptr_reg <= ~uq_wptr_reg;
      end
      if (pop) begin
        uq_rptr_reg <= ~uq_rptr_reg;
      end
      uq_count_reg <= uq_count_reg + {1'b0, push} - {1'b0, pop};
    end
  end

  // Decode the head micro-op
  wire head_valid = (uq_count_reg != 2'd0);
  wire [SLOT_W-1:0] head_slot = uq_slot_reg[uq_rptr_reg];
  wire [NW_W-1:0] head_nw = uq_nw_reg[uq_rptr_reg];
  wire [OP_W-1:0] head_op = uq_op_reg[uq_rptr_reg];
  wire [REG_IDX_W-1:0] head_srca = uq_srca_reg[uq_rptr_reg];
  wire [REG_IDX_W-1:0] head_srcb = uq_srcb_reg[uq_rptr_reg];
  wire [1:0] head_beats = beats_of(head_nw);
  wire                 head_uses_b = (head_op == OP_MADD) || (head_op == OP_MSUB) ||
      (head_op == OP_CMP) || (head_op == OP_ADD) || (head_op == OP_SUB) || (head_op == OP_SEL);
  wire head_same = head_uses_b && (head_srca == head_srcb);
  wire [1:0] head_need;

  assign head_need[0] = (head_op != OP_SETI);
  assign head_need[1] = head_uses_b && !head_same;

  // Result credits
  reg  [CREDIT_W-1:0] credit_used_reg;
  wire                retire;
  wire                credit_ok = (credit_used_reg < CREDITS);

  always @(posedge clk) begin
    if (!rst_n) begin
      credit_used_reg <= {CREDIT_W{1'b0}};
    end else begin
      credit_used_reg <= credit_used_reg + {{(CREDIT_W - 1) {1'b0}}, pop} -
          {{(CREDIT_W - 1) {1'b0}}, retire};
    end
  end

  // Read the sources beat by beat
  reg  [BEAT_IDX_W-1:0] rd_beat_reg [0:1];
  reg  [           1:0] rd_done_reg;
  wire [           1:0] rd_grant;
  wire [           1:0] rd_last;
  wire [           1:0] rd_finished;

  genvar p;
  generate
    for (p = 0; p < 2; p = p + 1) begin : g_rd
      assign m_rd_valid[p] = head_valid && credit_ok && head_need[p] && !rd_done_reg[p];
      assign m_rd_slot[p*SLOT_W+:SLOT_W] = head_slot;
      assign m_rd_reg[p*REG_IDX_W+:REG_IDX_W] = (p == 0) ? head_srca : head_srcb;
      assign m_rd_beat[p*BEAT_IDX_W+:BEAT_IDX_W] = rd_beat_reg[p];
      assign m_rd_final[p] = (rd_beat_reg[p] == head_beats - 2'd1);
      assign rd_grant[p] = m_rd_valid[p] && m_rd_ready[p];
      assign rd_last[p] = rd_grant[p] && m_rd_final[p];
      assign rd_finished[p] = !head_need[p] || rd_done_reg[p] || rd_last[p];

      always @(posedge clk) begin
        if (!rst_n) begin
          rd_beat_reg[p] <= {BEAT_IDX_W{1'b0}};
          rd_done_reg[p] <= 1'b0;
        end else if (pop) begin
          rd_beat_reg[p] <= {BEAT_IDX_W{1'b0}};
          rd_done_reg[p] <= 1'b0;
        end else if (rd_grant[p]) begin
          rd_beat_reg[p] <= rd_beat_reg[p] + {{(BEAT_IDX_W - 1) {1'b0}}, 1'b1};
          rd_done_reg[p] <= m_rd_final[p];
        end
      end
    end
  endgenerate

  assign pop = head_valid && credit_ok && (&rd_finished);
  assign m_mod_ctx = uq_ctx_reg[uq_rptr_reg];
  assign m_mod_msel = uq_msel_reg[uq_rptr_reg];

  // Track the beat of each read in flight
  reg  [BEAT_IDX_W-1:0] tag0_reg  [0:1];
  reg  [BEAT_IDX_W-1:0] tag1_reg  [0:1];
  reg  [BEAT_IDX_W-1:0] tag2_reg  [0:1];
  reg  [    BEAT_W-1:0] gather_reg[0:5];
  wire [     REG_W-1:0] source    [0:1];

  generate
    for (p = 0; p < 2; p = p + 1) begin : g_gather
      wire [BEAT_W-1:0] rsp = m_rd_rsp_data[p*BEAT_W+:BEAT_W];
      wire              hit0 = m_rd_rsp_valid[p] && (tag2_reg[p] == 2'd0);
      wire              hit1 = m_rd_rsp_valid[p] && (tag2_reg[p] == 2'd1);
      wire              hit2 = m_rd_rsp_valid[p] && (tag2_reg[p] == 2'd2);

      always @(posedge clk) begin
        tag0_reg[p] <= rd_beat_reg[p];
        tag1_reg[p] <= tag0_reg[p];
        tag2_reg[p] <= tag1_reg[p];
        if (hit0) begin
          gather_reg[3*p] <= rsp;
        end
        if (hit1) begin
          gather_reg[3*p+1] <= rsp;
        end
        if (hit2) begin
          gather_reg[3*p+2] <= rsp;
        end
      end

      // Take the last beats straight from the response
      assign source[p] = {
        hit2 ? rsp[WORD_W-1:0] : gather_reg[3*p+2][WORD_W-1:0],
        hit1 ? rsp : gather_reg[3*p+1],
        hit0 ? rsp : gather_reg[3*p]
      };
    end
  endgenerate

  // Carry the micro-op down the pipe
  reg [5:0] valid_reg;
  reg [META_W-1:0] meta_reg[1:6];
  reg same_reg[1:3];
  wire [META_W-1:0] head_meta = {
    head_slot,
    head_nw,
    head_op,
    uq_dst_reg[uq_rptr_reg],
    uq_imm_reg[uq_rptr_reg],
    head_op != OP_CMP && head_op != OP_CMPM
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 6'd0;
    end else begin
      valid_reg <= {valid_reg[4:0], pop};
    end
  end

  always @(posedge clk) begin
    meta_reg[1] <= head_meta;
    meta_reg[2] <= meta_reg[1];
    meta_reg[3] <= meta_reg[2];
    meta_reg[4] <= meta_reg[3];
    meta_reg[5] <= meta_reg[4];
    meta_reg[6] <= meta_reg[5];
    same_reg[1] <= head_same;
    same_reg[2] <= same_reg[1];
    same_reg[3] <= same_reg[2];
  end

  // Unpack the metadata per stage
  wire [ NW_W-1:0] nw1 = meta_reg[1][META_W-SLOT_W-1-:NW_W];
  wire [ NW_W-1:0] nw3 = meta_reg[3][META_W-SLOT_W-1-:NW_W];
  wire [ OP_W-1:0] op3 = meta_reg[3][META_W-SLOT_W-NW_W-1-:OP_W];
  wire [IMM_W-1:0] imm3 = meta_reg[3][IMM_W:1];
  wire [ NW_W-1:0] nw4 = meta_reg[4][META_W-SLOT_W-1-:NW_W];
  wire [ OP_W-1:0] op4 = meta_reg[4][META_W-SLOT_W-NW_W-1-:OP_W];
  wire [ OP_W-1:0] op5 = meta_reg[5][META_W-SLOT_W-NW_W-1-:OP_W];
  wire [      1:0] sml5 = meta_reg[5][2:1];
  wire [ NW_W-1:0] nw6 = meta_reg[6][META_W-SLOT_W-1-:NW_W];
  wire [ OP_W-1:0] op6 = meta_reg[6][META_W-SLOT_W-NW_W-1-:OP_W];

  // Fetch the modulus and form 3m
  wire [REG_W-1:0] mod_in = m_mod_m & word_mask(nw1);
  wire [EXT_W-1:0] mod3;
  reg  [REG_W-1:0] mod2_reg;
  reg  [REG_W-1:0] mod3_reg;
  reg  [EXT_W-1:0] mod3x_reg;

  isk_alu_csadd #(
      .WIDTH(EXT_W)
  ) u_mod3 (
      .clk(clk),
      .x  ({4'd0, mod_in}),
      .y  ({3'd0, mod_in, 1'b0}),
      .z  ({EXT_W{1'b0}}),
      .cin(1'b0),
      .sum(mod3)
  );

  always @(posedge clk) begin
    mod2_reg  <= mod_in;
    mod3_reg  <= mod2_reg;
    mod3x_reg <= mod3;
  end

  // Stage 1: select operands and start the first adders
  wire [REG_W-1:0] mask3 = word_mask(nw3);
  wire [REG_W-1:0] a3 = source[0] & mask3;
  wire [REG_W-1:0] b3 = (same_reg[3] ? source[0] : source[1]) & mask3;
  wire [EXT_W-1:0] a3x = {4'd0, a3};
  wire [EXT_W-1:0] m3x = {4'd0, mod3_reg};

  reg  [EXT_W-1:0] x1;
  reg  [EXT_W-1:0] y1;
  reg  [EXT_W-1:0] z1                                                 [0:3];
  reg  [      3:0] cin1;
  reg  [      2:0] count1;
  wire [EXT_W-1:0] sum1                                               [0:3];

  always @(*) begin
    x1     = a3x;
    y1     = {EXT_W{1'b0}};
    z1[0]  = {EXT_W{1'b0}};
    z1[1]  = ~m3x;
    z1[2]  = ~{m3x[EXT_W-2:0], 1'b0};
    z1[3]  = ~mod3x_reg;
    cin1   = 4'b1110;
    count1 = 3'd1;
    case (op3)
      OP_MADD: begin
        y1     = {4'd0, b3};
        count1 = 3'd2;
      end
      OP_MSUB: begin
        y1     = ~{4'd0, b3};
        z1[0]  = m3x;
        z1[1]  = {EXT_W{1'b0}};
        cin1   = 4'b1111;
        count1 = 3'd2;
      end
      OP_MHALF: begin
        z1[0] = a3[0] ? m3x : {EXT_W{1'b0}};
      end
      OP_CMP, OP_SUB: begin
        y1   = ~{4'd0, b3};
        cin1 = 4'b1111;
      end
      OP_CMPM: begin
        y1   = ~m3x;
        cin1 = 4'b1111;
      end
      OP_MSML: begin
        if (imm3[1]) begin
          x1     = {2'd0, a3, 2'd0};
          count1 = 3'd4;
        end else begin
          x1     = {3'd0, a3, 1'd0};
          count1 = 3'd2;
        end
      end
      OP_ADD: begin
        y1 = {4'd0, b3};
      end
      OP_SEL: begin
        x1 = imm3[SEL_IMM_BIT] ? a3x : {4'd0, b3};
      end
      OP_MNEG: begin
        x1   = m3x;
        y1   = ~a3x;
        cin1 = 4'b1111;
      end
      OP_SETI: begin
        x1 = {{(EXT_W - IMM_W) {1'b0}}, imm3};
      end
      default: begin
      end
    endcase
  end

  genvar j;
  generate
    for (j = 0; j < 4; j = j + 1) begin : g_step1
      isk_alu_csadd #(
          .WIDTH(EXT_W)
      ) u_add (
          .clk(clk),
          .x  (x1),
          .y  (y1),
          .z  (z1[j]),
          .cin(cin1[j]),
          .sum(sum1[j])
      );
    end
  endgenerate

  // Compare in parallel with the adders
  reg [      2:0] count4_reg;
  reg             eq_ab4_reg;
  reg             eq_am4_reg;
  reg             zero4_reg;
  reg [REG_W-1:0] a4_reg;
  reg [REG_W-1:0] m4_reg;

  always @(posedge clk) begin
    count4_reg <= count1;
    eq_ab4_reg <= (a3 == b3);
    eq_am4_reg <= (a3 == mod3_reg);
    zero4_reg  <= (a3 == {REG_W{1'b0}});
    a4_reg     <= a3;
    m4_reg     <= mod3_reg;
  end

  // Stage 2: pick the largest candidate that is not negative
  reg     [EXT_W-1:0] r1;
  reg                 carry4;
  integer             w;

  always @(*) begin
    r1 = sum1[0];
    if (count4_reg > 3'd1 && !sum1[1][EXT_W-1]) begin
      r1 = sum1[1];
    end
    if (count4_reg > 3'd2 && !sum1[2][EXT_W-1]) begin
      r1 = sum1[2];
    end
    if (count4_reg > 3'd3 && !sum1[3][EXT_W-1]) begin
      r1 = sum1[3];
    end
    carry4 = 1'b0;
    for (w = 1; w <= WORDS; w = w + 1) begin
      if (nw4 == w[NW_W-1:0]) begin
        carry4 = sum1[0][w*WORD_W];
      end
    end
  end

  reg [  EXT_W-1:0] r1_reg;
  reg [  REG_W-1:0] a5_reg;
  reg [  REG_W-1:0] m5_reg;
  reg [FLAGS_W-1:0] fmask5_reg;
  reg [FLAGS_W-1:0] fval5_reg;
  reg               zero5_reg;
  reg [FLAGS_W-1:0] fmask4;
  reg [FLAGS_W-1:0] fval4;

  always @(*) begin
    fmask4 = {FLAGS_W{1'b0}};
    fval4  = {FLAGS_W{1'b0}};
    case (op4)
      OP_CMP, OP_CMPM: begin
        fmask4[`ISK_FLAG_EQ]   = 1'b1;
        fmask4[`ISK_FLAG_LT]   = 1'b1;
        fmask4[`ISK_FLAG_ZERO] = 1'b1;
        fval4[`ISK_FLAG_EQ]    = (op4 == OP_CMP) ? eq_ab4_reg : eq_am4_reg;
        fval4[`ISK_FLAG_LT]    = sum1[0][EXT_W-1];
        fval4[`ISK_FLAG_ZERO]  = zero4_reg;
      end
      OP_ADD: begin
        fmask4[`ISK_FLAG_CARRY] = 1'b1;
        fval4[`ISK_FLAG_CARRY]  = carry4;
      end
      OP_SUB: begin
        fmask4[`ISK_FLAG_LT]   = 1'b1;
        fmask4[`ISK_FLAG_ZERO] = 1'b1;
        fval4[`ISK_FLAG_LT]    = sum1[0][EXT_W-1];
        fval4[`ISK_FLAG_ZERO]  = eq_ab4_reg;
      end
      default: begin
      end
    endcase
  end

  always @(posedge clk) begin
    r1_reg     <= r1;
    a5_reg     <= a4_reg;
    m5_reg     <= m4_reg;
    fmask5_reg <= fmask4;
    fval5_reg  <= fval4;
    zero5_reg  <= zero4_reg;
  end

  // Stage 3: second step of 3a and 8a
  wire             second5 = (op5 == OP_MSML) && (sml5 == SML_3 || sml5 == SML_8);
  wire [EXT_W-1:0] x5 = (second5 && sml5 == SML_8) ? {r1_reg[EXT_W-2:0], 1'b0} : r1_reg;
  wire [EXT_W-1:0] y5 = (second5 && sml5 == SML_3) ? {4'd0, a5_reg} : {EXT_W{1'b0}};
  wire [EXT_W-1:0] sum2                                                                 [0:1];

  isk_alu_csadd #(
      .WIDTH(EXT_W)
  ) u_step2_keep (
      .clk(clk),
      .x  (x5),
      .y  (y5),
      .z  ({EXT_W{1'b0}}),
      .cin(1'b0),
      .sum(sum2[0])
  );

  isk_alu_csadd #(
      .WIDTH(EXT_W)
  ) u_step2_reduce (
      .clk(clk),
      .x  (x5),
      .y  (y5),
      .z  (~{4'd0, m5_reg}),
      .cin(1'b1),
      .sum(sum2[1])
  );

  reg               second6_reg;
  reg               zero6_reg;
  reg [FLAGS_W-1:0] fmask6_reg;
  reg [FLAGS_W-1:0] fval6_reg;

  always @(posedge clk) begin
    second6_reg <= second5;
    zero6_reg   <= zero5_reg;
    fmask6_reg  <= fmask5_reg;
    fval6_reg   <= fval5_reg;
  end

  // Stage 4: finish and trim to nw words
  // Bits above the register width are zero after reduction.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [EXT_W-1:0] r2;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [REG_W-1:0] result6;

  always @(*) begin
    r2 = (second6_reg && !sum2[1][EXT_W-1]) ? sum2[1] : sum2[0];
    case (op6)
      OP_MHALF, OP_SHR: result6 = r2[REG_W:1];
      OP_MNEG: result6 = zero6_reg ? {REG_W{1'b0}} : r2[REG_W-1:0];
      default: result6 = r2[REG_W-1:0];
    endcase
    result6 = result6 & word_mask(nw6);
  end

  // Result queue
  reg  [     REG_W-1:0] rq_data_reg                                    [0:RES_DEPTH-1];
  reg  [    META_W-1:0] rq_meta_reg                                    [0:RES_DEPTH-1];
  reg  [   FLAGS_W-1:0] rq_fmask_reg                                   [0:RES_DEPTH-1];
  reg  [   FLAGS_W-1:0] rq_fval_reg                                    [0:RES_DEPTH-1];
  reg  [ RES_PTR_W-1:0] rq_wptr_reg;
  reg  [ RES_PTR_W-1:0] rq_rptr_reg;
  reg  [ RES_PTR_W-1:0] rq_count_reg;
  reg  [BEAT_IDX_W-1:0] wr_beat_reg;

  wire                  rq_push = valid_reg[5];
  wire                  rq_valid = (rq_count_reg != {RES_PTR_W{1'b0}});
  // The write side reads only the slot, nw, destination and write bit.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [    META_W-1:0] rq_meta = rq_meta_reg[rq_rptr_reg];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [     REG_W-1:0] rq_data = rq_data_reg[rq_rptr_reg];
  wire [      NW_W-1:0] rq_nw = rq_meta[META_W-SLOT_W-1-:NW_W];
  wire                  rq_writes = rq_meta[0];
  wire                  wr_grant;

  always @(posedge clk) begin
    if (rq_push) begin
      rq_data_reg[rq_wptr_reg]  <= result6;
      rq_meta_reg[rq_wptr_reg]  <= meta_reg[6];
      rq_fmask_reg[rq_wptr_reg] <= fmask6_reg;
      rq_fval_reg[rq_wptr_reg]  <= fval6_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rq_wptr_reg  <= {RES_PTR_W{1'b0}};
      rq_rptr_reg  <= {RES_PTR_W{1'b0}};
      rq_count_reg <= {RES_PTR_W{1'b0}};
      wr_beat_reg  <= {BEAT_IDX_W{1'b0}};
    end else begin
      if (rq_push) begin
        rq_wptr_reg <= (rq_wptr_reg == RES_LAST) ? {RES_PTR_W{1'b0}} :
            rq_wptr_reg + {{(RES_PTR_W - 1) {1'b0}}, 1'b1};
      end
      if (retire) begin
        rq_rptr_reg <= (rq_rptr_reg == RES_LAST) ? {RES_PTR_W{1'b0}} :
            rq_rptr_reg + {{(RES_PTR_W - 1) {1'b0}}, 1'b1};
        wr_beat_reg <= {BEAT_IDX_W{1'b0}};
      end else if (wr_grant) begin
        wr_beat_reg <= wr_beat_reg + {{(BEAT_IDX_W - 1) {1'b0}}, 1'b1};
      end
      rq_count_reg <= rq_count_reg + {{(RES_PTR_W - 1) {1'b0}}, rq_push} -
          {{(RES_PTR_W - 1) {1'b0}}, retire};
    end
  end

  // Write the result beat by beat
  assign m_wr_valid = rq_valid && rq_writes;
  assign m_wr_slot  = rq_meta[META_W-1-:SLOT_W];
  assign m_wr_reg   = rq_meta[IMM_W+REG_IDX_W:IMM_W+1];
  assign m_wr_beat  = wr_beat_reg;
  assign m_wr_final = (wr_beat_reg == beats_of(rq_nw) - 2'd1);
  wire [BEAT_W-1:0] top_beat = {{(BEAT_W - WORD_W) {1'b0}}, rq_data[2*BEAT_W+:WORD_W]};

  assign m_wr_data = (wr_beat_reg == 2'd2) ? top_beat :
      (wr_beat_reg == 2'd1) ? rq_data[BEAT_W+:BEAT_W] : rq_data[0+:BEAT_W];
  assign wr_grant = m_wr_valid && m_wr_ready;
  assign retire = (wr_grant && m_wr_final) || (rq_valid && !rq_writes);

  // Report completion after the final write grant
  reg               done_valid_reg;
  reg [ SLOT_W-1:0] done_slot_reg;
  reg [FLAGS_W-1:0] done_fmask_reg;
  reg [FLAGS_W-1:0] done_fval_reg;
  reg               busy_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      done_valid_reg <= 1'b0;
      busy_reg       <= 1'b0;
    end else begin
      done_valid_reg <= retire;
      busy_reg       <= (|rd_grant) || (pop && !head_need[0]);
    end
  end

  always @(posedge clk) begin
    done_slot_reg  <= m_wr_slot;
    done_fmask_reg <= rq_fmask_reg[rq_rptr_reg];
    done_fval_reg  <= rq_fval_reg[rq_rptr_reg];
  end

  assign m_done_valid = done_valid_reg;
  assign m_done_slot = done_slot_reg;
  assign m_done_fmask = done_fmask_reg;
  assign m_done_fval = done_fval_reg;
  assign alu_busy = busy_reg;

endmodule
