// Montgomery multiplier lane
`include "isk_defs.vh"

module isk_mmul_lane #(
    parameter integer WORD_W      = 64,
    parameter integer CHUNK_WORDS = 4,
    parameter integer MAX_WORDS   = 9,
    parameter integer NW_W        = 4,
    parameter integer SLOT_W      = 4,
    parameter integer REG_IDX_W   = 5,
    parameter integer BEAT_IDX_W  = 2,
    parameter integer CTX_W       = 4,
    parameter integer CTXS        = 16,
    parameter integer GEN_W       = 4,
    parameter integer RD_LAT      = 3
) (
    input wire clk,
    input wire rst_n,

    // micro-op issue
    input  wire                 s_uop_valid,
    output wire                 s_uop_ready,
    input  wire [   SLOT_W-1:0] s_uop_slot,
    input  wire [    CTX_W-1:0] s_uop_ctx,
    input  wire [     NW_W-1:0] s_uop_nw,
    input  wire [REG_IDX_W-1:0] s_uop_dst,
    input  wire [REG_IDX_W-1:0] s_uop_srca,
    input  wire [REG_IDX_W-1:0] s_uop_srcb,
    input  wire                 s_uop_msel,
    output wire                 lane_idle,

    // long micro-ops, to the long context s_uop_lctx
    input  wire                     s_uop_long,
    input  wire [`ISK_UOP_OP_W-1:0] s_uop_op,
    input  wire [  `ISK_LIMM_W-1:0] s_uop_imm,
    input  wire [  `ISK_LCTX_W-1:0] s_uop_lctx,
    output wire [   `ISK_LCTXS-1:0] long_ready,

    // context load generations
    input wire [CTXS*GEN_W-1:0] ctx_gen,

    // modulus fetch, data two cycles after the handshake
    output wire                        m_mod_valid,
    input  wire                        m_mod_ready,
    output wire [           CTX_W-1:0] m_mod_ctx,
    output wire                        m_mod_msel,
    input  wire [WORD_W*MAX_WORDS-1:0] m_mod_m,
    input  wire [          WORD_W-1:0] m_mod_mprime,

    // operand memory read
    output wire                          m_rd_valid,
    input  wire                          m_rd_ready,
    output wire [            SLOT_W-1:0] m_rd_slot,
    output wire [         REG_IDX_W-1:0] m_rd_reg,
    output wire [        BEAT_IDX_W-1:0] m_rd_beat,
    output wire                          m_rd_final,
    input  wire                          m_rd_rsp_valid,
    input  wire [WORD_W*CHUNK_WORDS-1:0] m_rd_rsp_data,

    // operand memory write
    output wire                          m_wr_valid,
    input  wire                          m_wr_ready,
    output wire [            SLOT_W-1:0] m_wr_slot,
    output wire [         REG_IDX_W-1:0] m_wr_reg,
    output wire [        BEAT_IDX_W-1:0] m_wr_beat,
    output wire [WORD_W*CHUNK_WORDS-1:0] m_wr_data,
    output wire                          m_wr_final,

    // completion
    output wire                    m_done_valid,
    output wire [      SLOT_W-1:0] m_done_slot,
    output wire [`ISK_FLAGS_W-1:0] m_done_fmask,
    output wire [`ISK_FLAGS_W-1:0] m_done_fval,

    // a step entering the array
    output wire lane_busy
);

  localparam integer PHASES = 6;
  localparam integer PHASE_W = 3;
  localparam integer BUFS = 2 * PHASES;
  localparam integer BUF_W = PHASE_W + 1;
  localparam integer CHUNK_W = WORD_W * CHUNK_WORDS;
  localparam integer MAX_CHUNKS = (MAX_WORDS + CHUNK_WORDS - 1) / CHUNK_WORDS;
  localparam integer CHUNK_IDX_W = (MAX_CHUNKS > 1) ? $clog2(MAX_CHUNKS) : 1;
  localparam integer CHUNK_SHIFT = $clog2(CHUNK_WORDS);
  localparam integer MOD_W = WORD_W * MAX_WORDS;
  localparam integer ACC_W = WORD_W * (MAX_WORDS + 1) + 2;
  localparam integer MOD_LAT = 2;
  localparam integer TAG_W = 1 + BUF_W + SLOT_W + REG_IDX_W + BEAT_IDX_W;

  // Modulus entries, two per phase
  reg  [      MOD_W-1:0] mod_m_reg     [  0:BUFS-1];
  reg  [     WORD_W-1:0] mod_mprime_reg[  0:BUFS-1];

  // Operand buffers, two per phase
  reg  [      MOD_W-1:0] opa_reg       [  0:BUFS-1];
  reg  [      MOD_W-1:0] opb_reg       [  0:BUFS-1];
  reg  [     WORD_W-1:0] mi_reg        [0:PHASES-1];

  // Phase control: accept, operand loads and the step of the phase in turn
  wire                   long_hold;
  wire                   long_step_req;
  wire                   credit_ok;
  wire                   ec_rd_valid;
  wire                   ec_rd_ready;
  wire [     SLOT_W-1:0] ec_rd_slot;
  wire [  REG_IDX_W-1:0] ec_rd_reg;
  wire [ BEAT_IDX_W-1:0] ec_rd_beat;
  wire                   ec_rd_final;
  wire                   rsp_valid;
  wire [      BUF_W-1:0] rsp_buf;
  wire [ BEAT_IDX_W-1:0] rsp_beat;
  wire [       NW_W-1:0] rsp_nw;
  wire                   rsp_write_a;
  wire                   rsp_write_b;
  wire                   fetch_valid;
  wire [      BUF_W-1:0] fetch_entry;
  wire                   long_grant;
  wire                   credit_take;
  wire                   s1_valid;
  wire                   s1_long;
  wire [    PHASE_W-1:0] s1_phase;
  wire [      BUF_W-1:0] s1_buf;
  wire [      BUF_W-1:0] s1_mod;
  wire                   s1_kind;
  wire [CHUNK_IDX_W-1:0] s1_chunk;
  wire [       NW_W-1:0] s1_iter;
  wire                   s1_first;
  wire                   s1_last;
  wire                   s1_shift;
  wire [     SLOT_W-1:0] s1_slot;
  wire [  REG_IDX_W-1:0] s1_dst;
  wire [CHUNK_IDX_W-1:0] s1_last_chunk;
  // The checker and the testbench read these through the hierarchy
  /* verilator lint_off UNUSEDSIGNAL */
  wire                   lane_empty;
  wire                   accept;
  wire [    PHASE_W-1:0] pick_phase;
  wire [    PHASE_W-1:0] dq;
  wire                   issue_run;
  wire                   issue_start;
  /* verilator lint_on UNUSEDSIGNAL */

  isk_mmul_phase #(
      .CHUNK_WORDS(CHUNK_WORDS),
      .CHUNK_IDX_W(CHUNK_IDX_W),
      .NW_W       (NW_W),
      .SLOT_W     (SLOT_W),
      .REG_IDX_W  (REG_IDX_W),
      .BEAT_IDX_W (BEAT_IDX_W),
      .CTX_W      (CTX_W),
      .CTXS       (CTXS),
      .GEN_W      (GEN_W),
      .RD_LAT     (RD_LAT),
      .PHASES     (PHASES),
      .PHASE_W    (PHASE_W),
      .MOD_LAT    (MOD_LAT)
  ) u_phase (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_uop_valid  (s_uop_valid),
      .s_uop_long   (s_uop_long),
      .s_uop_ready  (s_uop_ready),
      .s_uop_slot   (s_uop_slot),
      .s_uop_ctx    (s_uop_ctx),
      .s_uop_nw     (s_uop_nw),
      .s_uop_dst    (s_uop_dst),
      .s_uop_srca   (s_uop_srca),
      .s_uop_srcb   (s_uop_srcb),
      .s_uop_msel   (s_uop_msel),
      .lane_idle    (lane_idle),
      .lane_empty   (lane_empty),
      .accept       (accept),
      .pick_phase   (pick_phase),
      .ctx_gen      (ctx_gen),
      .m_mod_valid  (m_mod_valid),
      .m_mod_ready  (m_mod_ready),
      .m_mod_ctx    (m_mod_ctx),
      .m_mod_msel   (m_mod_msel),
      .ec_rd_valid  (ec_rd_valid),
      .ec_rd_ready  (ec_rd_ready),
      .ec_rd_slot   (ec_rd_slot),
      .ec_rd_reg    (ec_rd_reg),
      .ec_rd_beat   (ec_rd_beat),
      .ec_rd_final  (ec_rd_final),
      .rsp_valid    (rsp_valid),
      .rsp_buf      (rsp_buf),
      .rsp_beat     (rsp_beat),
      .rsp_nw       (rsp_nw),
      .rsp_write_a  (rsp_write_a),
      .rsp_write_b  (rsp_write_b),
      .fetch_valid  (fetch_valid),
      .fetch_entry  (fetch_entry),
      .long_hold    (long_hold),
      .long_step_req(long_step_req),
      .long_grant   (long_grant),
      .credit_ok    (credit_ok),
      .credit_take  (credit_take),
      .dq           (dq),
      .issue_run    (issue_run),
      .issue_start  (issue_start),
      .s1_valid     (s1_valid),
      .s1_long      (s1_long),
      .s1_phase     (s1_phase),
      .s1_buf       (s1_buf),
      .s1_mod       (s1_mod),
      .s1_kind      (s1_kind),
      .s1_chunk     (s1_chunk),
      .s1_iter      (s1_iter),
      .s1_first     (s1_first),
      .s1_last      (s1_last),
      .s1_shift     (s1_shift),
      .s1_slot      (s1_slot),
      .s1_dst       (s1_dst),
      .s1_last_chunk(s1_last_chunk)
  );

  // Read data timing is tracked locally; the checker compares it with the port
  wire    unused_rsp_valid = m_rd_rsp_valid;
  wire    long_rsp_expected;
  wire    unused_long_rsp = long_rsp_expected;

  // Store read beats, clearing words from nw up
  integer w;
  always @(posedge clk) begin
    if (rsp_valid) begin
      for (w = 0; w < MAX_WORDS; w = w + 1) begin
        if ({{(32 - BEAT_IDX_W) {1'b0}}, rsp_beat} == (w >> CHUNK_SHIFT)) begin
          if (rsp_write_a) begin
            opa_reg[rsp_buf][w*WORD_W+:WORD_W] <= (w < rsp_nw) ?
                m_rd_rsp_data[(w & (CHUNK_WORDS - 1))*WORD_W+:WORD_W] : {WORD_W{1'b0}};
          end
          if (rsp_write_b) begin
            opb_reg[rsp_buf][w*WORD_W+:WORD_W] <= (w < rsp_nw) ?
                m_rd_rsp_data[(w & (CHUNK_WORDS - 1))*WORD_W+:WORD_W] : {WORD_W{1'b0}};
          end
        end
      end
    end
    if (fetch_valid) begin
      mod_m_reg[fetch_entry]      <= m_mod_m;
      mod_mprime_reg[fetch_entry] <= m_mod_mprime;
    end
  end

  // Select the step operands
  wire [MAX_CHUNKS*CHUNK_W-1:0] s1_a_wide;
  wire [MAX_CHUNKS*CHUNK_W-1:0] s1_m_wide;
  assign s1_a_wide[MOD_W-1:0] = opa_reg[s1_buf];
  assign s1_m_wide[MOD_W-1:0] = mod_m_reg[s1_mod];
  generate
    if (MAX_CHUNKS * CHUNK_W > MOD_W) begin : g_pad
      assign s1_a_wide[MAX_CHUNKS*CHUNK_W-1:MOD_W] = {(MAX_CHUNKS * CHUNK_W - MOD_W) {1'b0}};
      assign s1_m_wide[MAX_CHUNKS*CHUNK_W-1:MOD_W] = {(MAX_CHUNKS * CHUNK_W - MOD_W) {1'b0}};
    end
  endgenerate

  wire [MOD_W-1:0] s1_b_all = opb_reg[s1_buf];
  reg [CHUNK_W-1:0] s1_x;
  reg [WORD_W-1:0] s1_b;
  integer c;
  always @* begin
    s1_x = {CHUNK_W{1'b0}};
    s1_b = {WORD_W{1'b0}};
    for (c = 0; c < MAX_CHUNKS; c = c + 1) begin
      if (s1_chunk == c[CHUNK_IDX_W-1:0]) begin
        s1_x = s1_kind ? s1_m_wide[c*CHUNK_W+:CHUNK_W] : s1_a_wide[c*CHUNK_W+:CHUNK_W];
      end
    end
    for (c = 0; c < MAX_WORDS; c = c + 1) begin
      if (s1_iter == c[NW_W-1:0]) s1_b = s1_b_all[c*WORD_W+:WORD_W];
    end
  end

  wire [     WORD_W-1:0] s1_ec_y = s1_kind ? mi_reg[s1_phase] : s1_b;
  wire [    CHUNK_W-1:0] long_s1_x;
  wire [     WORD_W-1:0] long_s1_y;
  wire [    CHUNK_W-1:0] s1_step_x = s1_long ? long_s1_x : s1_x;
  wire [     WORD_W-1:0] s1_y = s1_long ? long_s1_y : s1_ec_y;

  reg                    s2_valid_reg;
  reg                    s2_long_reg;
  reg  [    CHUNK_W-1:0] s2_x_reg;
  reg  [     WORD_W-1:0] s2_y_reg;
  reg  [CHUNK_IDX_W-1:0] s2_chunk_reg;
  reg                    s2_first_reg;
  reg                    s2_shift_reg;
  reg  [      TAG_W-1:0] s2_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg <= 1'b0;
      s2_long_reg  <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid;
      s2_long_reg  <= s1_long;
    end
    s2_x_reg <= s1_step_x;
    s2_y_reg <= s1_y;
    s2_chunk_reg <= s1_chunk;
    s2_first_reg <= s1_first;
    s2_shift_reg <= s1_shift;
    s2_tag_reg <= {
      s1_last, s1_mod, s1_slot, s1_dst, {{(BEAT_IDX_W - CHUNK_IDX_W) {1'b0}}, s1_last_chunk}
    };
  end

  assign lane_busy = s1_valid;

  // Array and accumulator ring
  wire [        WORD_W-1:0] ring_sum_lo;
  wire [        WORD_W-1:0] ring_carry_lo;
  wire                      ring_cin;
  wire                      tap_valid;
  wire [CHUNK_W+WORD_W-1:0] prod_sum;
  wire [CHUNK_W+WORD_W-1:0] prod_carry;
  wire [         TAG_W-1:0] tap_tag;
  wire [         ACC_W-1:0] tap_sum;
  wire [         ACC_W-1:0] tap_carry;

  isk_mmul_array #(
      .WORD_W     (WORD_W),
      .CHUNK_WORDS(CHUNK_WORDS),
      .MAX_WORDS  (MAX_WORDS),
      .CHUNK_IDX_W(CHUNK_IDX_W),
      .TAG_W      (TAG_W)
  ) u_array (
      .clk          (clk),
      .rst_n        (rst_n),
      .step_valid   (s2_valid_reg),
      .step_long    (s2_long_reg),
      .step_x       (s2_x_reg),
      .step_y       (s2_y_reg),
      .step_chunk   (s2_chunk_reg),
      .step_first   (s2_first_reg),
      .step_shift   (s2_shift_reg),
      .step_tag     (s2_tag_reg),
      .ring_sum_lo  (ring_sum_lo),
      .ring_carry_lo(ring_carry_lo),
      .ring_cin     (ring_cin),
      .tap_valid    (tap_valid),
      .tap_tag      (tap_tag),
      .tap_sum      (tap_sum),
      .tap_carry    (tap_carry),
      .prod_sum     (prod_sum),
      .prod_carry   (prod_carry)
  );

  // Quotient side path, launched with the first A-step of each iteration
  // Long steps launch with the long context's accumulator word and m'
  wire mi_valid;
  wire [PHASE_W:0] mi_tag;
  wire [WORD_W-1:0] mi_value;
  wire long_s1_launch;
  wire long_s1_first;
  wire long_s1_lctx;
  wire [WORD_W-1:0] long_s1_b;
  wire [WORD_W-1:0] long_s1_mprime;
  wire [WORD_W-1:0] long_s1_t_sum;
  wire [WORD_W-1:0] long_s1_t_carry;
  wire long_s1_t_cin;
  wire ec_launch = s1_valid && !s1_long && !s1_kind && s1_chunk == {CHUNK_IDX_W{1'b0}};

  isk_mmul_mi #(
      .WORD_W (WORD_W),
      .PHASE_W(PHASE_W + 1)
  ) u_mi (
      .clk(clk),
      .rst_n(rst_n),
      .launch_valid(ec_launch || (s1_long && long_s1_launch)),
      .launch_phase(s1_long ? {1'b1, {(PHASE_W - 1) {1'b0}}, long_s1_lctx} : {1'b0, s1_phase}),
      .launch_first(s1_long ? long_s1_first : s1_first),
      .launch_a0(s1_long ? long_s1_x[WORD_W-1:0] : s1_a_wide[WORD_W-1:0]),
      .launch_b(s1_long ? long_s1_b : s1_b),
      .launch_t_sum(s1_long ? long_s1_t_sum : ring_sum_lo),
      .launch_t_carry(s1_long ? long_s1_t_carry : ring_carry_lo),
      .launch_t_cin(s1_long ? long_s1_t_cin : ring_cin),
      .launch_mprime(s1_long ? long_s1_mprime : mod_mprime_reg[s1_mod]),
      .mi_valid(mi_valid),
      .mi_phase(mi_tag),
      .mi_value(mi_value)
  );

  always @(posedge clk) begin
    if (mi_valid && !mi_tag[PHASE_W]) mi_reg[mi_tag[PHASE_W-1:0]] <= mi_value;
  end

  // Output stage
  wire                  ec_wr_valid;
  wire                  ec_wr_ready;
  wire [    SLOT_W-1:0] ec_wr_slot;
  wire [ REG_IDX_W-1:0] ec_wr_reg;
  wire [BEAT_IDX_W-1:0] ec_wr_beat;
  wire [   CHUNK_W-1:0] ec_wr_data;
  wire                  ec_wr_final;
  wire                  ec_done_valid;
  wire [    SLOT_W-1:0] ec_done_slot;
  wire                  tap_last = tap_tag[TAG_W-1];
  wire [     BUF_W-1:0] tap_mod = tap_tag[TAG_W-2-:BUF_W];
  wire [    SLOT_W-1:0] tap_slot = tap_tag[REG_IDX_W+BEAT_IDX_W+:SLOT_W];
  wire [ REG_IDX_W-1:0] tap_dst = tap_tag[BEAT_IDX_W+:REG_IDX_W];
  wire [BEAT_IDX_W-1:0] tap_last_beat = tap_tag[BEAT_IDX_W-1:0];

  isk_mmul_out #(
      .WORD_W     (WORD_W),
      .CHUNK_WORDS(CHUNK_WORDS),
      .MAX_WORDS  (MAX_WORDS),
      .BEAT_IDX_W (BEAT_IDX_W),
      .SLOT_W     (SLOT_W),
      .REG_IDX_W  (REG_IDX_W)
  ) u_out (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (tap_valid && tap_last),
      .in_sum      (tap_sum),
      .in_carry    (tap_carry),
      .in_modulus  (mod_m_reg[tap_mod]),
      .in_slot     (tap_slot),
      .in_dst      (tap_dst),
      .in_last_beat(tap_last_beat),
      .credit_take (credit_take),
      .credit_ok   (credit_ok),
      .m_wr_valid  (ec_wr_valid),
      .m_wr_ready  (ec_wr_ready),
      .m_wr_slot   (ec_wr_slot),
      .m_wr_reg    (ec_wr_reg),
      .m_wr_beat   (ec_wr_beat),
      .m_wr_data   (ec_wr_data),
      .m_wr_final  (ec_wr_final),
      .m_done_valid(ec_done_valid),
      .m_done_slot (ec_done_slot)
  );

  // Long mode, for lanes of four-word chunks
  wire                    long_rd_valid;
  wire                    long_rd_ready;
  wire [      SLOT_W-1:0] long_rd_slot;
  wire [   REG_IDX_W-1:0] long_rd_reg;
  wire [  BEAT_IDX_W-1:0] long_rd_beat;
  wire                    long_rd_final;
  wire                    long_wr_valid;
  wire                    long_wr_ready;
  wire [      SLOT_W-1:0] long_wr_slot;
  wire [   REG_IDX_W-1:0] long_wr_reg;
  wire [  BEAT_IDX_W-1:0] long_wr_beat;
  wire [     CHUNK_W-1:0] long_wr_data;
  wire                    long_wr_final;
  wire                    long_done_valid;
  wire [      SLOT_W-1:0] long_done_slot;
  wire [`ISK_FLAGS_W-1:0] long_done_fmask;
  wire [`ISK_FLAGS_W-1:0] long_done_fval;

  generate
    if (CHUNK_WORDS == `ISK_BEAT_WORDS) begin : g_long
      isk_mmul_long #(
          .WORD_W    (WORD_W),
          .SLOT_W    (SLOT_W),
          .REG_IDX_W (REG_IDX_W),
          .BEAT_IDX_W(BEAT_IDX_W),
          .RD_LAT    (RD_LAT)
      ) u_long (
          .clk          (clk),
          .rst_n        (rst_n),
          .s_valid      (s_uop_valid && s_uop_long),
          .s_lctx       (s_uop_lctx),
          .s_op         (s_uop_op),
          .s_imm        (s_uop_imm),
          .s_slot       (s_uop_slot),
          .s_dst        (s_uop_dst),
          .s_srca       (s_uop_srca),
          .s_srcb       (s_uop_srcb),
          .long_ready   (long_ready),
          .product_busy (long_hold),
          .step_req     (long_step_req),
          .step_grant   (long_grant),
          .s1_x         (long_s1_x),
          .s1_y         (long_s1_y),
          .s1_launch    (long_s1_launch),
          .s1_first     (long_s1_first),
          .s1_lctx      (long_s1_lctx),
          .s1_b         (long_s1_b),
          .s1_mprime    (long_s1_mprime),
          .s1_t_sum     (long_s1_t_sum),
          .s1_t_carry   (long_s1_t_carry),
          .s1_t_cin     (long_s1_t_cin),
          .prod_sum     (prod_sum),
          .prod_carry   (prod_carry),
          .mi_valid     (mi_valid && mi_tag[PHASE_W]),
          .mi_lctx      (mi_tag[0]),
          .mi_value     (mi_value),
          .m_rd_valid   (long_rd_valid),
          .m_rd_ready   (long_rd_ready),
          .m_rd_slot    (long_rd_slot),
          .m_rd_reg     (long_rd_reg),
          .m_rd_beat    (long_rd_beat),
          .m_rd_final   (long_rd_final),
          .m_rd_rsp_data(m_rd_rsp_data),
          .rsp_expected (long_rsp_expected),
          .m_wr_valid   (long_wr_valid),
          .m_wr_ready   (long_wr_ready),
          .m_wr_slot    (long_wr_slot),
          .m_wr_reg     (long_wr_reg),
          .m_wr_beat    (long_wr_beat),
          .m_wr_data    (long_wr_data),
          .m_wr_final   (long_wr_final),
          .done_valid   (long_done_valid),
          .done_ready   (!ec_done_valid),
          .done_slot    (long_done_slot),
          .done_fmask   (long_done_fmask),
          .done_fval    (long_done_fval)
      );
    end else begin : g_no_long
      // Leave long mode out of lanes of other chunk sizes; such a lane never takes a long micro-op
      wire unused_long = &{1'b0, s_uop_op, s_uop_imm, s_uop_lctx, prod_sum, prod_carry,
                           mi_tag[PHASE_W-1:0], long_s1_x, long_s1_y};
      assign long_ready        = {`ISK_LCTXS{1'b0}};
      assign long_hold         = 1'b0;
      assign long_step_req     = 1'b0;
      assign long_s1_x         = {CHUNK_W{1'b0}};
      assign long_s1_y         = {WORD_W{1'b0}};
      assign long_s1_launch    = 1'b0;
      assign long_s1_first     = 1'b0;
      assign long_s1_lctx      = 1'b0;
      assign long_s1_b         = {WORD_W{1'b0}};
      assign long_s1_mprime    = {WORD_W{1'b0}};
      assign long_s1_t_sum     = {WORD_W{1'b0}};
      assign long_s1_t_carry   = {WORD_W{1'b0}};
      assign long_s1_t_cin     = 1'b0;
      assign long_rd_valid     = 1'b0;
      assign long_rd_slot      = {SLOT_W{1'b0}};
      assign long_rd_reg       = {REG_IDX_W{1'b0}};
      assign long_rd_beat      = {BEAT_IDX_W{1'b0}};
      assign long_rd_final     = 1'b0;
      assign long_rsp_expected = 1'b0;
      assign long_wr_valid     = 1'b0;
      assign long_wr_slot      = {SLOT_W{1'b0}};
      assign long_wr_reg       = {REG_IDX_W{1'b0}};
      assign long_wr_beat      = {BEAT_IDX_W{1'b0}};
      assign long_wr_data      = {CHUNK_W{1'b0}};
      assign long_wr_final     = 1'b0;
      assign long_done_valid   = 1'b0;
      assign long_done_slot    = {SLOT_W{1'b0}};
      assign long_done_fmask   = {`ISK_FLAGS_W{1'b0}};
      assign long_done_fval    = {`ISK_FLAGS_W{1'b0}};
    end
  endgenerate

  // Share the read port, holding a refused request, elliptic-curve loads first
  reg  rd_lock_reg;
  reg  rd_long_reg;
  reg  rd_turn_reg;
  wire rd_long = rd_lock_reg ? rd_long_reg : long_rd_valid && (!ec_rd_valid || rd_turn_reg);
  assign m_rd_valid    = rd_long ? long_rd_valid : ec_rd_valid;
  assign m_rd_slot     = rd_long ? long_rd_slot : ec_rd_slot;
  assign m_rd_reg      = rd_long ? long_rd_reg : ec_rd_reg;
  assign m_rd_beat     = rd_long ? long_rd_beat : ec_rd_beat;
  assign m_rd_final    = rd_long ? long_rd_final : ec_rd_final;
  assign ec_rd_ready   = m_rd_ready && !rd_long;
  assign long_rd_ready = m_rd_ready && rd_long;

  // Share the write port the same way
  reg  wr_lock_reg;
  reg  wr_long_reg;
  reg  wr_turn_reg;
  wire wr_long = wr_lock_reg ? wr_long_reg : long_wr_valid && (!ec_wr_valid || wr_turn_reg);
  assign m_wr_valid    = wr_long ? long_wr_valid : ec_wr_valid;
  assign m_wr_slot     = wr_long ? long_wr_slot : ec_wr_slot;
  assign m_wr_reg      = wr_long ? long_wr_reg : ec_wr_reg;
  assign m_wr_beat     = wr_long ? long_wr_beat : ec_wr_beat;
  assign m_wr_data     = wr_long ? long_wr_data : ec_wr_data;
  assign m_wr_final    = wr_long ? long_wr_final : ec_wr_final;
  assign ec_wr_ready   = m_wr_ready && !wr_long;
  assign long_wr_ready = m_wr_ready && wr_long;

  // Alternate between the kinds while both wait
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_lock_reg <= 1'b0;
      rd_long_reg <= 1'b0;
      rd_turn_reg <= 1'b0;
      wr_lock_reg <= 1'b0;
      wr_long_reg <= 1'b0;
      wr_turn_reg <= 1'b0;
    end else begin
      rd_lock_reg <= m_rd_valid && !m_rd_ready;
      rd_long_reg <= rd_long;
      if (m_rd_valid && m_rd_ready) rd_turn_reg <= !rd_long;
      wr_lock_reg <= m_wr_valid && !m_wr_ready;
      wr_long_reg <= wr_long;
      if (m_wr_valid && m_wr_ready) wr_turn_reg <= !wr_long;
    end
  end

  // Merge the dones, a long one waiting for a cycle without an elliptic-curve one
  assign m_done_valid = ec_done_valid || long_done_valid;
  assign m_done_slot  = ec_done_valid ? ec_done_slot : long_done_slot;
  assign m_done_fmask = ec_done_valid ? {`ISK_FLAGS_W{1'b0}} : long_done_fmask;
  assign m_done_fval  = ec_done_valid ? {`ISK_FLAGS_W{1'b0}} : long_done_fval;

endmodule
