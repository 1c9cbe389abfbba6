// Scalar unit
`include "isk_defs.vh"

module isk_scal #(
    parameter integer FULL_BUILD = 0
) (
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

    // ring abort
    input wire                  kill_valid,
    input wire [`ISK_SLOTS-1:0] kill_mask,

    // unit completions as the sequencer sees them
    input wire [              `ISK_DONE_PORTS-1:0] s_done_valid,
    input wire [  `ISK_DONE_PORTS*`ISK_SLOT_W-1:0] s_done_slot,
    input wire [`ISK_DONE_PORTS*`ISK_STATUS_W-1:0] s_done_status,

    // context bit lengths
    input wire [`ISK_CTXS*`ISK_BITLEN_W-1:0] ctx_bitlen_p,
    input wire [`ISK_CTXS*`ISK_BITLEN_W-1:0] ctx_bitlen_n,

    // digest byte length from isk_dma
    input wire                       s_dig_valid,
    input wire [    `ISK_SLOT_W-1:0] s_dig_slot,
    input wire [`ISK_DESC_LEN_W-1:0] s_dig_len,

    // entropy source
    input  wire [`ISK_RNG_W-1:0] s_rng_data,
    input  wire                  s_rng_valid,
    output wire                  s_rng_ready,

    // modulus table read port (n)
    output wire [`ISK_CTX_W-1:0] m_mod_ctx,
    output wire                  m_mod_msel,
    input  wire [`ISK_REG_W-1:0] m_mod_m,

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

    // completion with flags and digit index
    output wire                     m_done_valid,
    output wire [  `ISK_SLOT_W-1:0] m_done_slot,
    output wire [`ISK_STATUS_W-1:0] m_done_status,
    output wire [ `ISK_FLAGS_W-1:0] m_done_fmask,
    output wire [ `ISK_FLAGS_W-1:0] m_done_fval,
    output wire                     m_done_idx_we,
    output wire                     m_done_idx_stream,
    output wire [   `ISK_IDX_W-1:0] m_done_idx
);

  localparam integer WORD_W = `ISK_WORD_W;
  localparam integer REG_W = `ISK_REG_W;
  localparam integer BEAT_W = `ISK_BEAT_W;

  // Size the operand queue for every job slot: a job has one SCAL micro-op in flight, so it
  // never fills and a NEXTD never waits behind queued recodings at the shared issue port
  localparam integer OPQ_DEPTH = `ISK_SLOTS;
  localparam integer OPQ_PTR_W = `ISK_SLOT_W;
  localparam integer NDQ_DEPTH = 2;
  localparam integer NDQ_PTR_W = 1;
  localparam [OPQ_PTR_W:0] OPQ_FULL = 5'd16;
  localparam [NDQ_PTR_W:0] NDQ_FULL = 2'd2;
  localparam integer SUB_W = 3;
  localparam integer LEN_W = 8;
  localparam [3:0] LAST_WORD = 4'd8;
  localparam [LEN_W-1:0] LEN_MAX = 8'hff;

  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_READ = 4'd1;
  localparam [3:0] ST_WAIT = 4'd2;
  localparam [3:0] ST_LOOP = 4'd3;
  localparam [3:0] ST_DECIDE = 4'd4;
  localparam [3:0] ST_WRITE = 4'd5;
  localparam [3:0] ST_HAND = 4'd6;
  localparam [3:0] ST_REPLY = 4'd7;
  localparam [3:0] ST_LWIN = 4'd8;

  localparam [SUB_W-1:0] SUB_DIGEST = 3'd0;
  localparam [SUB_W-1:0] SUB_RANGE = 3'd1;
  localparam [SUB_W-1:0] SUB_WNAF = 3'd2;
  localparam [SUB_W-1:0] SUB_FIXED = 3'd3;
  localparam [SUB_W-1:0] SUB_LWIN = 3'd6;

  // Last beat index of an nw-word value
  function [1:0] last_beat;
    input [`ISK_NW_W-1:0] nw;
    begin
      if (nw > 4'd8) last_beat = 2'd2;
      else if (nw > 4'd4) last_beat = 2'd1;
      else last_beat = 2'd0;
    end
  endfunction

  // Zero the words of a beat from nw up
  function [BEAT_W-1:0] mask_beat;
    input [BEAT_W-1:0] data;
    input [1:0] beat;
    input [`ISK_NW_W-1:0] nw;
    integer j;
    reg [3:0] index;
    begin
      for (j = 0; j < `ISK_BEAT_WORDS; j = j + 1) begin
        index = {beat, j[1:0]};
        if (index < nw) mask_beat[j*WORD_W+:WORD_W] = data[j*WORD_W+:WORD_W];
        else mask_beat[j*WORD_W+:WORD_W] = {WORD_W{1'b0}};
      end
    end
  endfunction

  // Long exponent window results
  wire                       lwin_rd_valid;
  wire [ `ISK_REG_IDX_W-1:0] lwin_rd_reg;
  wire [`ISK_BEAT_IDX_W-1:0] lwin_rd_beat;
  wire                       lwin_rd_final;
  wire                       lwin_valid;
  wire [          REG_W-1:0] lwin_value;
  wire [  `ISK_BITLEN_W-1:0] lwin_bits;
  wire                       lwin_zero;

  // The scalar unit starts LWIN only from its idle state, when the window unit is idle too
  wire lwin_ready;
  wire unused_scal = ^{s_uop_imm[`ISK_UOP_IMM_W-1:9], s_uop_imm[3], lwin_ready};

  // Kill a slot on its ring's abort or on a failing completion of any unit
  // The sequencer kills a job on the same completions and keeps the first failing status, and the
  // entropy engine answers ABORTED no earlier than the next cycle, so the job keeps that status.
  reg [`ISK_SLOTS-1:0] fail_mask;
  integer port;
  always @* begin
    fail_mask = {`ISK_SLOTS{1'b0}};
    for (port = 0; port < `ISK_DONE_PORTS; port = port + 1) begin
      if (s_done_valid[port] &&
          s_done_status[port*`ISK_STATUS_W+:`ISK_STATUS_W] != `ISK_ST_OK) begin
        fail_mask[s_done_slot[port*`ISK_SLOT_W+:`ISK_SLOT_W]] = 1'b1;
      end
    end
  end

  wire [`ISK_SLOTS-1:0] job_kill_mask = ({`ISK_SLOTS{kill_valid}} & kill_mask) | fail_mask;
  wire job_kill_valid = |job_kill_mask;

  // Digest length per slot, saturated
  reg [LEN_W-1:0] digest_len_reg[0:`ISK_SLOTS-1];

  always @(posedge clk) begin
    if (s_dig_valid) begin
      digest_len_reg[s_dig_slot] <= (s_dig_len > {8'd0, LEN_MAX}) ? LEN_MAX : s_dig_len[LEN_W-1:0];
    end
  end

  // Issue split: NEXTD to the reader queue, RND and BLIND to the entropy engine, the rest to the
  // operand queue
  reg [OPQ_PTR_W:0] opq_count_reg;
  reg [NDQ_PTR_W:0] ndq_count_reg;
  wire is_rnd = (FULL_BUILD != 0) && (s_uop_op == `ISK_UOP_RND);
  wire is_blind = (FULL_BUILD != 0) && !is_rnd && (s_uop_imm[3:0] == `ISK_SC_BLIND);
  wire is_nextd = !is_rnd && (s_uop_imm[3:0] == `ISK_SC_NEXTD);
  wire accept = s_uop_valid && s_uop_ready;
  wire opq_push = accept && !is_nextd && !is_rnd && !is_blind;
  wire ndq_push = accept && is_nextd;
  wire ent_push = accept && (is_rnd || is_blind);
  wire ent_ready;
  wire ent_done_valid;
  wire ent_done_ready;
  wire [`ISK_SLOT_W-1:0] ent_done_slot;
  wire [`ISK_STATUS_W-1:0] ent_done_status;
  wire opq_pop;
  wire ndq_pop;

  assign s_uop_ready = (opq_count_reg != OPQ_FULL) && (ndq_count_reg != NDQ_FULL) && ent_ready;

  // LWIN takes windows of 3 or 4 bits only
  wire uop_lwin_ok = (s_uop_imm[3:0] == `ISK_SC_LWIN) &&
      ((s_uop_imm[`ISK_SC_WIN] == 3'd3) || (s_uop_imm[`ISK_SC_WIN] == 3'd4));

  // Operand queue
  reg [`ISK_SLOT_W-1:0] opq_slot_reg[0:OPQ_DEPTH-1];
  reg [`ISK_CTX_W-1:0] opq_ctx_reg[0:OPQ_DEPTH-1];
  reg [`ISK_NW_W-1:0] opq_nw_reg[0:OPQ_DEPTH-1];
  reg opq_msel_reg[0:OPQ_DEPTH-1];
  reg [`ISK_REG_IDX_W-1:0] opq_dst_reg[0:OPQ_DEPTH-1];
  reg [`ISK_REG_IDX_W-1:0] opq_srca_reg[0:OPQ_DEPTH-1];
  reg [SUB_W-1:0] opq_sub_reg[0:OPQ_DEPTH-1];
  reg opq_stream_reg[0:OPQ_DEPTH-1];
  reg [2:0] opq_width_reg[0:OPQ_DEPTH-1];
  reg opq_bad_reg[0:OPQ_DEPTH-1];
  reg opq_first_reg[0:OPQ_DEPTH-1];
  reg [OPQ_PTR_W-1:0] opq_head_reg;
  reg [OPQ_PTR_W-1:0] opq_tail_reg;

  always @(posedge clk) begin
    if (opq_push) begin
      opq_slot_reg[opq_tail_reg]   <= s_uop_slot;
      opq_ctx_reg[opq_tail_reg]    <= s_uop_ctx;
      opq_nw_reg[opq_tail_reg]     <= s_uop_nw;
      opq_msel_reg[opq_tail_reg]   <= s_uop_msel;
      opq_dst_reg[opq_tail_reg]    <= s_uop_dst;
      opq_srca_reg[opq_tail_reg]   <= s_uop_srca;
      opq_sub_reg[opq_tail_reg]    <= s_uop_imm[SUB_W-1:0];
      opq_stream_reg[opq_tail_reg] <= s_uop_imm[`ISK_SC_STREAM];
      opq_width_reg[opq_tail_reg]  <= s_uop_imm[`ISK_SC_WIN];
      opq_bad_reg[opq_tail_reg]    <= (s_uop_imm[3:0] > `ISK_SC_FIXED) && !uop_lwin_ok;
      opq_first_reg[opq_tail_reg]  <= s_uop_imm[`ISK_SC_FIRST];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      opq_head_reg  <= {OPQ_PTR_W{1'b0}};
      opq_tail_reg  <= {OPQ_PTR_W{1'b0}};
      opq_count_reg <= {(OPQ_PTR_W + 1) {1'b0}};
    end else begin
      if (opq_push) opq_tail_reg <= opq_tail_reg + 1'b1;
      if (opq_pop) opq_head_reg <= opq_head_reg + 1'b1;
      if (opq_push && !opq_pop) opq_count_reg <= opq_count_reg + 1'b1;
      if (opq_pop && !opq_push) opq_count_reg <= opq_count_reg - 1'b1;
    end
  end

  // NEXTD queue
  reg [`ISK_SLOT_W-1:0] ndq_slot_reg  [0:NDQ_DEPTH-1];
  reg                   ndq_stream_reg[0:NDQ_DEPTH-1];
  reg [  NDQ_PTR_W-1:0] ndq_head_reg;
  reg [  NDQ_PTR_W-1:0] ndq_tail_reg;

  always @(posedge clk) begin
    if (ndq_push) begin
      ndq_slot_reg[ndq_tail_reg]   <= s_uop_slot;
      ndq_stream_reg[ndq_tail_reg] <= s_uop_imm[`ISK_SC_STREAM];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ndq_head_reg  <= {NDQ_PTR_W{1'b0}};
      ndq_tail_reg  <= {NDQ_PTR_W{1'b0}};
      ndq_count_reg <= {(NDQ_PTR_W + 1) {1'b0}};
    end else begin
      if (ndq_push) ndq_tail_reg <= ndq_tail_reg + 1'b1;
      if (ndq_pop) ndq_head_reg <= ndq_head_reg + 1'b1;
      if (ndq_push && !ndq_pop) ndq_count_reg <= ndq_count_reg + 1'b1;
      if (ndq_pop && !ndq_push) ndq_count_reg <= ndq_count_reg - 1'b1;
    end
  end

  // Operand engine
  reg  [               3:0] state_reg;
  reg  [   `ISK_SLOT_W-1:0] slot_reg;
  reg  [    `ISK_CTX_W-1:0] ctx_reg;
  reg  [     `ISK_NW_W-1:0] nw_reg;
  reg                       msel_reg;
  reg  [`ISK_REG_IDX_W-1:0] dst_reg;
  reg  [`ISK_REG_IDX_W-1:0] srca_reg;
  reg  [         SUB_W-1:0] sub_reg;
  reg                       stream_reg;
  reg  [               2:0] width_reg;
  reg  [ `ISK_BITLEN_W-1:0] bitlen_reg;
  reg  [         LEN_W-1:0] len_reg;
  reg  [               1:0] last_reg;
  reg  [               1:0] rd_beat_reg;
  reg  [               1:0] rsp_beat_reg;
  reg  [               1:0] wr_beat_reg;
  reg  [               2:0] shift_reg;
  reg  [         REG_W-1:0] value_reg;
  reg  [         REG_W-1:0] modulus_reg;
  reg  [         REG_W-1:0] diff_reg;
  reg  [               3:0] index_reg;
  reg                       borrow_reg;
  reg                       nonzero_reg;
  reg  [ `ISK_STATUS_W-1:0] status_reg;

  wire                      op_rd_valid;
  wire                      op_rd_ready;
  wire                      op_rd_final;
  wire                      op_rsp_valid;
  wire                      op_wr_valid;
  wire                      op_wr_ready;
  wire                      op_wr_final;
  wire [        BEAT_W-1:0] op_wr_data;
  wire                      rd_grant = op_rd_valid && op_rd_ready;
  wire                      wr_grant = op_wr_valid && op_wr_ready;
  wire                      recode_ready;
  wire                      op_done_ready;

  assign opq_pop = (state_reg == ST_IDLE) && (opq_count_reg != 0);

  wire head_bad = opq_bad_reg[opq_head_reg];
  wire head_lwin = (opq_sub_reg[opq_head_reg] == SUB_LWIN) && !head_bad;
  wire lwin_sub = (sub_reg == SUB_LWIN);

  wire [`ISK_CTX_W-1:0] head_ctx = opq_ctx_reg[opq_head_reg];
  wire [`ISK_BITLEN_W-1:0] head_bitlen = opq_msel_reg[opq_head_reg] ?
      ctx_bitlen_n[head_ctx*`ISK_BITLEN_W+:`ISK_BITLEN_W] :
      ctx_bitlen_p[head_ctx*`ISK_BITLEN_W+:`ISK_BITLEN_W];

  // Digest shift: max(0, 8 min(L, ceil(bitlen / 8)) - bitlen)
  wire [`ISK_BITLEN_W:0] bytes_round = {1'b0, bitlen_reg} + 11'd7;
  wire [LEN_W-1:0] bytes = bytes_round[LEN_W+2:3];
  wire [LEN_W-1:0] kept = (len_reg < bytes) ? len_reg : bytes;
  wire [`ISK_BITLEN_W+1:0] excess = {1'b0, kept, 3'b000} - {2'b00, bitlen_reg};
  wire [2:0] shift = excess[`ISK_BITLEN_W+1] ? 3'd0 : excess[2:0];

  // Shift, then subtract n, one word per cycle
  wire [WORD_W-1:0] word_now = value_reg[index_reg*WORD_W+:WORD_W];
  wire [3:0] index_up = index_reg + 4'd1;
  wire [WORD_W-1:0] word_up = (index_reg == LAST_WORD) ? {WORD_W{1'b0}} :
      value_reg[index_up*WORD_W+:WORD_W];
  wire [2*WORD_W-1:0] word_pair = {word_up, word_now} >> shift_reg;
  wire [WORD_W-1:0] word_shifted = word_pair[WORD_W-1:0];
  wire [WORD_W-1:0] n_word = modulus_reg[index_reg*WORD_W+:WORD_W];
  wire [WORD_W:0] sub_word = {1'b0, word_shifted} - {1'b0, n_word} - {{WORD_W{1'b0}}, borrow_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
    end else begin
      case (state_reg)
        ST_IDLE: begin
          if (opq_pop) state_reg <= head_bad ? ST_REPLY : head_lwin ? ST_LWIN : ST_READ;
        end
        ST_READ:   if (rd_grant && op_rd_final) state_reg <= ST_WAIT;
        ST_WAIT: begin
          if (op_rsp_valid && (rsp_beat_reg == last_reg)) begin
            state_reg <= ((sub_reg == SUB_WNAF) || (sub_reg == SUB_FIXED)) ? ST_HAND : ST_LOOP;
          end
        end
        ST_LOOP:   if (index_reg == LAST_WORD) state_reg <= ST_DECIDE;
        ST_DECIDE: state_reg <= (sub_reg == SUB_DIGEST) ? ST_WRITE : ST_REPLY;
        ST_WRITE:  if (wr_grant && op_wr_final) state_reg <= ST_REPLY;
        ST_HAND:   if (recode_ready) state_reg <= ST_IDLE;
        ST_LWIN:   if (lwin_valid) state_reg <= ST_HAND;
        ST_REPLY:  if (op_done_ready) state_reg <= ST_IDLE;
        default:   state_reg <= ST_IDLE;
      endcase
    end
  end

  // Take the queue head
  always @(posedge clk) begin
    if (opq_pop) begin
      slot_reg     <= opq_slot_reg[opq_head_reg];
      ctx_reg      <= head_ctx;
      nw_reg       <= opq_nw_reg[opq_head_reg];
      msel_reg     <= opq_msel_reg[opq_head_reg];
      dst_reg      <= opq_dst_reg[opq_head_reg];
      srca_reg     <= opq_srca_reg[opq_head_reg];
      sub_reg      <= opq_sub_reg[opq_head_reg];
      stream_reg   <= opq_stream_reg[opq_head_reg];
      width_reg    <= opq_width_reg[opq_head_reg];
      bitlen_reg   <= head_bitlen;
      len_reg      <= digest_len_reg[opq_slot_reg[opq_head_reg]];
      last_reg     <= last_beat(opq_nw_reg[opq_head_reg]);
      rd_beat_reg  <= 2'd0;
      rsp_beat_reg <= 2'd0;
      value_reg    <= {REG_W{1'b0}};
      status_reg   <= opq_bad_reg[opq_head_reg] ? `ISK_ST_BAD_OPCODE : `ISK_ST_OK;
    end else begin
      if (rd_grant) rd_beat_reg <= rd_beat_reg + 2'd1;
      if (op_rsp_valid) begin
        rsp_beat_reg <= rsp_beat_reg + 2'd1;
        case (rsp_beat_reg)
          2'd0: value_reg[0+:BEAT_W] <= mask_beat(m_rd_rsp_data, 2'd0, nw_reg);
          2'd1: value_reg[BEAT_W+:BEAT_W] <= mask_beat(m_rd_rsp_data, 2'd1, nw_reg);
          default: begin
            value_reg[2*BEAT_W+:WORD_W] <= mask_beat(m_rd_rsp_data, 2'd2, nw_reg) [WORD_W-1:0];
          end
        endcase
      end
      if (state_reg == ST_LOOP) value_reg[index_reg*WORD_W+:WORD_W] <= word_shifted;
      if ((state_reg == ST_DECIDE) && !borrow_reg) value_reg <= diff_reg;
      if ((state_reg == ST_DECIDE) && (sub_reg == SUB_RANGE) && !(nonzero_reg && borrow_reg)) begin
        status_reg <= `ISK_ST_SIG_INVALID;
      end
    end
  end

  // Word loop
  always @(posedge clk) begin
    if (state_reg == ST_WAIT) begin
      modulus_reg <= m_mod_m;
      shift_reg   <= (sub_reg == SUB_DIGEST) ? shift : 3'd0;
      index_reg   <= 4'd0;
      borrow_reg  <= 1'b0;
      nonzero_reg <= 1'b0;
    end else if (state_reg == ST_LOOP) begin
      diff_reg[index_reg*WORD_W+:WORD_W] <= sub_word[WORD_W-1:0];
      borrow_reg <= sub_word[WORD_W];
      if (word_shifted != 0) nonzero_reg <= 1'b1;
      index_reg <= index_reg + 4'd1;
    end
  end

  // Long exponent windows
  isk_scal_lwin u_lwin (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_dig_valid(s_dig_valid),
      .s_dig_slot (s_dig_slot),
      .s_dig_len  (s_dig_len),
      .s_valid    (opq_pop && head_lwin),
      .s_ready    (lwin_ready),
      .s_slot     (opq_slot_reg[opq_head_reg]),
      .s_srca     (opq_srca_reg[opq_head_reg]),
      .s_three    (opq_width_reg[opq_head_reg] == 3'd3),
      .s_first    (opq_first_reg[opq_head_reg]),
      .m_rd_valid (lwin_rd_valid),
      .m_rd_ready (op_rd_ready),
      .m_rd_reg   (lwin_rd_reg),
      .m_rd_beat  (lwin_rd_beat),
      .m_rd_final (lwin_rd_final),
      .s_rsp_valid(op_rsp_valid && (state_reg == ST_LWIN)),
      .s_rsp_data (m_rd_rsp_data),
      .m_valid    (lwin_valid),
      .m_ready    ((state_reg == ST_HAND) && recode_ready && lwin_sub),
      .m_value    (lwin_value),
      .m_bits     (lwin_bits),
      .m_zero     (lwin_zero)
  );

  // Read srca, or the exponent registers of LWIN
  wire [ `ISK_REG_IDX_W-1:0] op_rd_reg = lwin_rd_valid ? lwin_rd_reg : srca_reg;
  wire [`ISK_BEAT_IDX_W-1:0] op_rd_beat = lwin_rd_valid ? lwin_rd_beat : rd_beat_reg;

  assign op_rd_valid = (state_reg == ST_READ) || lwin_rd_valid;
  assign op_rd_final = lwin_rd_valid ? lwin_rd_final : (rd_beat_reg == last_reg);

  // Write the reduced digest
  always @(posedge clk) begin
    if (state_reg == ST_DECIDE) wr_beat_reg <= 2'd0;
    else if (wr_grant) wr_beat_reg <= wr_beat_reg + 2'd1;
  end

  assign op_wr_valid = (state_reg == ST_WRITE);
  assign op_wr_final = (wr_beat_reg == last_reg);
  assign op_wr_data  = (wr_beat_reg == 2'd2) ?
      {{(BEAT_W - WORD_W) {1'b0}}, value_reg[2*BEAT_W+:WORD_W]} :
      value_reg[wr_beat_reg[0]*BEAT_W+:BEAT_W];

  // Recoder and digit reader
  wire                   recode_wr_valid;
  wire                   recode_wr_ready;
  wire [            8:0] recode_wr_addr;
  wire [           63:0] recode_wr_data;
  wire                   init_valid;
  wire [  `ISK_SLOT_W:0] init_stream;
  wire                   init_fixed;
  wire [            2:0] init_width;
  wire [            9:0] init_ptr;
  wire [            9:0] init_left;
  wire [            2:0] init_skip;
  wire                   recode_done_valid;
  wire                   recode_done_ready;
  wire [`ISK_SLOT_W-1:0] recode_done_slot;

  isk_scal_recode u_recode (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_valid      (state_reg == ST_HAND),
      .s_ready      (recode_ready),
      .s_slot       (slot_reg),
      .s_stream     (stream_reg && !lwin_sub),
      .s_fixed      ((sub_reg == SUB_FIXED) || lwin_sub),
      .s_width      (width_reg),
      .s_bitlen     (lwin_sub ? lwin_bits : bitlen_reg),
      .s_value      (lwin_sub ? lwin_value : value_reg),
      .m_wr_valid   (recode_wr_valid),
      .m_wr_ready   (recode_wr_ready),
      .m_wr_addr    (recode_wr_addr),
      .m_wr_data    (recode_wr_data),
      .m_init_valid (init_valid),
      .m_init_stream(init_stream),
      .m_init_fixed (init_fixed),
      .m_init_width (init_width),
      .m_init_ptr   (init_ptr),
      .m_init_left  (init_left),
      .m_init_skip  (init_skip),
      .m_done_valid (recode_done_valid),
      .m_done_ready (recode_done_ready),
      .m_done_slot  (recode_done_slot)
  );

  wire                   nextd_ready;
  wire                   store_rd_valid;
  wire [            8:0] store_rd_addr;
  wire [           63:0] store_rdata;
  wire                   nextd_done_valid;
  wire                   nextd_done_ready;
  wire [`ISK_SLOT_W-1:0] nextd_done_slot;
  wire                   nextd_done_stream;
  wire                   nextd_done_sign;
  wire                   nextd_done_zero;
  wire                   nextd_done_end;
  wire [ `ISK_IDX_W-1:0] nextd_done_idx;

  assign ndq_pop = nextd_ready && (ndq_count_reg != 0);

  wire                 nextd_init_valid;
  wire [`ISK_SLOT_W:0] nextd_init_stream;
  wire                 nextd_init_fixed;
  wire [          2:0] nextd_init_width;
  wire [          9:0] nextd_init_ptr;
  wire [          9:0] nextd_init_left;
  wire [          2:0] nextd_init_skip;
  wire                 nextd_init_regular;

  isk_scal_nextd #(
      .FULL_BUILD(FULL_BUILD)
  ) u_nextd (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_valid       (ndq_count_reg != 0),
      .s_ready       (nextd_ready),
      .s_slot        (ndq_slot_reg[ndq_head_reg]),
      .s_stream      (ndq_stream_reg[ndq_head_reg]),
      .s_init_valid  (nextd_init_valid),
      .s_init_stream (nextd_init_stream),
      .s_init_fixed  (nextd_init_fixed),
      .s_init_width  (nextd_init_width),
      .s_init_ptr    (nextd_init_ptr),
      .s_init_left   (nextd_init_left),
      .s_init_skip   (nextd_init_skip),
      .s_init_regular(nextd_init_regular),
      .m_rd_valid    (store_rd_valid),
      .m_rd_addr     (store_rd_addr),
      .m_rd_data     (store_rdata),
      .m_done_valid  (nextd_done_valid),
      .m_done_ready  (nextd_done_ready),
      .m_done_slot   (nextd_done_slot),
      .m_done_stream (nextd_done_stream),
      .m_done_sign   (nextd_done_sign),
      .m_done_zero   (nextd_done_zero),
      .m_done_end    (nextd_done_end),
      .m_done_idx    (nextd_done_idx)
  );

  wire        store_en;
  wire        store_we;
  wire [ 8:0] store_addr;
  wire [63:0] store_wdata;

  isk_scal_store u_store (
      .clk  (clk),
      .en   (store_en),
      .we   (store_we),
      .addr (store_addr),
      .wdata(store_wdata),
      .rdata(store_rdata)
  );

  // Entropy engine and port sharing in build F
  generate
    if (FULL_BUILD != 0) begin : g_entropy
      isk_scal_full u_full (
          .clk              (clk),
          .rst_n            (rst_n),
          .s_uop_valid      (ent_push),
          .s_uop_ready      (ent_ready),
          .s_uop_slot       (s_uop_slot),
          .s_uop_ctx        (s_uop_ctx),
          .s_uop_nw         (s_uop_nw),
          .s_uop_dst        (s_uop_dst),
          .s_uop_srca       (s_uop_srca),
          .s_uop_msel       (s_uop_msel),
          .s_uop_blind      (is_blind),
          .s_uop_stream     (s_uop_imm[`ISK_SC_STREAM]),
          .s_uop_width      (s_uop_imm[`ISK_SC_WIN]),
          .kill_valid       (job_kill_valid),
          .kill_mask        (job_kill_mask),
          .ctx_bitlen_p     (ctx_bitlen_p),
          .ctx_bitlen_n     (ctx_bitlen_n),
          .s_rng_data       (s_rng_data),
          .s_rng_valid      (s_rng_valid),
          .s_rng_ready      (s_rng_ready),
          .s_op_mod_busy    ((state_reg == ST_READ) || (state_reg == ST_WAIT)),
          .s_op_mod_ctx     (ctx_reg),
          .s_op_mod_msel    (msel_reg),
          .m_mod_ctx        (m_mod_ctx),
          .m_mod_msel       (m_mod_msel),
          .m_mod_m          (m_mod_m),
          .s_op_rd_valid    (op_rd_valid),
          .s_op_rd_ready    (op_rd_ready),
          .s_op_rd_slot     (slot_reg),
          .s_op_rd_reg      (op_rd_reg),
          .s_op_rd_beat     (op_rd_beat),
          .s_op_rd_final    (op_rd_final),
          .s_op_rd_rsp_valid(op_rsp_valid),
          .s_op_wr_valid    (op_wr_valid),
          .s_op_wr_ready    (op_wr_ready),
          .s_op_wr_slot     (slot_reg),
          .s_op_wr_reg      (dst_reg),
          .s_op_wr_beat     (wr_beat_reg),
          .s_op_wr_data     (op_wr_data),
          .s_op_wr_final    (op_wr_final),
          .m_rd_valid       (m_rd_valid),
          .m_rd_ready       (m_rd_ready),
          .m_rd_slot        (m_rd_slot),
          .m_rd_reg         (m_rd_reg),
          .m_rd_beat        (m_rd_beat),
          .m_rd_final       (m_rd_final),
          .m_rd_rsp_valid   (m_rd_rsp_valid),
          .m_rd_rsp_data    (m_rd_rsp_data),
          .m_wr_valid       (m_wr_valid),
          .m_wr_ready       (m_wr_ready),
          .m_wr_slot        (m_wr_slot),
          .m_wr_reg         (m_wr_reg),
          .m_wr_beat        (m_wr_beat),
          .m_wr_data        (m_wr_data),
          .m_wr_final       (m_wr_final),
          .s_read_valid     (store_rd_valid),
          .s_read_addr      (store_rd_addr),
          .s_recode_valid   (recode_wr_valid),
          .s_recode_ready   (recode_wr_ready),
          .s_recode_addr    (recode_wr_addr),
          .s_recode_data    (recode_wr_data),
          .m_store_en       (store_en),
          .m_store_we       (store_we),
          .m_store_addr     (store_addr),
          .m_store_wdata    (store_wdata),
          .s_init_valid     (init_valid),
          .s_init_stream    (init_stream),
          .s_init_fixed     (init_fixed),
          .s_init_width     (init_width),
          .s_init_ptr       (init_ptr),
          .s_init_left      (init_left),
          .s_init_skip      (init_skip),
          .m_init_valid     (nextd_init_valid),
          .m_init_stream    (nextd_init_stream),
          .m_init_fixed     (nextd_init_fixed),
          .m_init_width     (nextd_init_width),
          .m_init_ptr       (nextd_init_ptr),
          .m_init_left      (nextd_init_left),
          .m_init_skip      (nextd_init_skip),
          .m_init_regular   (nextd_init_regular),
          .m_done_valid     (ent_done_valid),
          .m_done_ready     (ent_done_ready),
          .m_done_slot      (ent_done_slot),
          .m_done_status    (ent_done_status)
      );
    end else begin : g_no_entropy
      wire unused_entropy = ^{
        s_rng_data, s_rng_valid, ent_push, is_blind, ent_done_ready, job_kill_valid, job_kill_mask
      };

      assign s_rng_ready        = 1'b0;
      assign ent_ready          = 1'b1;
      assign ent_done_valid     = 1'b0;
      assign ent_done_slot      = {`ISK_SLOT_W{1'b0}};
      assign ent_done_status    = `ISK_ST_OK;

      assign m_mod_ctx          = ctx_reg;
      assign m_mod_msel         = msel_reg;
      assign m_rd_valid         = op_rd_valid;
      assign m_rd_slot          = slot_reg;
      assign m_rd_reg           = op_rd_reg;
      assign m_rd_beat          = op_rd_beat;
      assign m_rd_final         = op_rd_final;
      assign op_rd_ready        = m_rd_ready;
      assign op_rsp_valid       = m_rd_rsp_valid;
      assign m_wr_valid         = op_wr_valid;
      assign m_wr_slot          = slot_reg;
      assign m_wr_reg           = dst_reg;
      assign m_wr_beat          = wr_beat_reg;
      assign m_wr_data          = op_wr_data;
      assign m_wr_final         = op_wr_final;
      assign op_wr_ready        = m_wr_ready;

      // Digit store: reads win, the recoder holds its word until the port is free
      assign recode_wr_ready    = !store_rd_valid;
      assign store_en           = store_rd_valid || recode_wr_valid;
      assign store_we           = !store_rd_valid;
      assign store_addr         = store_rd_valid ? store_rd_addr : recode_wr_addr;
      assign store_wdata        = recode_wr_data;

      assign nextd_init_valid   = init_valid;
      assign nextd_init_stream  = init_stream;
      assign nextd_init_fixed   = init_fixed;
      assign nextd_init_width   = init_width;
      assign nextd_init_ptr     = init_ptr;
      assign nextd_init_left    = init_left;
      assign nextd_init_skip    = init_skip;
      assign nextd_init_regular = 1'b0;
    end
  endgenerate

  wire unused_math = ^{bytes_round[2:0], excess[`ISK_BITLEN_W:3], word_pair[2*WORD_W-1:WORD_W]};

  // Completion: digit replies first, then recodes, entropy operations and operand results
  wire op_done_valid = (state_reg == ST_REPLY);

  assign nextd_done_ready  = 1'b1;
  assign recode_done_ready = !nextd_done_valid;
  assign ent_done_ready    = !nextd_done_valid && !recode_done_valid;
  assign op_done_ready     = !nextd_done_valid && !recode_done_valid && !ent_done_valid;

  reg                     done_valid_reg;
  reg [  `ISK_SLOT_W-1:0] done_slot_reg;
  reg [`ISK_STATUS_W-1:0] done_status_reg;
  reg                     done_digit_reg;
  reg                     done_lwin_reg;
  reg                     recode_lwin_reg;
  reg                     recode_zero_reg;

  // Remember whether the recoder runs an LWIN piece, and whether none was left
  always @(posedge clk) begin
    if (!rst_n) begin
      recode_lwin_reg <= 1'b0;
      recode_zero_reg <= 1'b0;
    end else if ((state_reg == ST_HAND) && recode_ready) begin
      recode_lwin_reg <= lwin_sub;
      recode_zero_reg <= lwin_sub && lwin_zero;
    end
  end
  reg [`ISK_FLAGS_W-1:0] done_fval_reg;
  reg                    done_stream_reg;
  reg [  `ISK_IDX_W-1:0] done_idx_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      done_valid_reg <= 1'b0;
      done_digit_reg <= 1'b0;
      done_lwin_reg  <= 1'b0;
    end else begin
      done_valid_reg <= nextd_done_valid || recode_done_valid || ent_done_valid || op_done_valid;
      done_digit_reg <= nextd_done_valid;
      done_lwin_reg  <= !nextd_done_valid && recode_done_valid && recode_lwin_reg;
    end
  end

  always @(posedge clk) begin
    done_fval_reg <= {`ISK_FLAGS_W{1'b0}};
    if (nextd_done_valid) begin
      done_slot_reg   <= nextd_done_slot;
      done_status_reg <= `ISK_ST_OK;
      done_stream_reg <= nextd_done_stream;
      done_idx_reg    <= nextd_done_idx;
      done_fval_reg[`ISK_FLAG_DSIGN] <= nextd_done_sign;
      done_fval_reg[`ISK_FLAG_DZERO] <= nextd_done_zero;
      done_fval_reg[`ISK_FLAG_DEND]  <= nextd_done_end;
    end else if (recode_done_valid) begin
      done_slot_reg <= recode_done_slot;
      done_status_reg <= `ISK_ST_OK;
      done_fval_reg[`ISK_FLAG_ZERO] <= recode_zero_reg;
    end else if (ent_done_valid) begin
      done_slot_reg   <= ent_done_slot;
      done_status_reg <= ent_done_status;
    end else begin
      done_slot_reg   <= slot_reg;
      done_status_reg <= status_reg;
    end
  end

  localparam [`ISK_FLAGS_W-1:0] DIGIT_FLAGS = (8'd1 << `ISK_FLAG_DSIGN) |
      (8'd1 << `ISK_FLAG_DZERO) | (8'd1 << `ISK_FLAG_DEND);

  assign m_done_valid  = done_valid_reg;
  assign m_done_slot   = done_slot_reg;
  assign m_done_status = done_status_reg;
  localparam [`ISK_FLAGS_W-1:0] LWIN_FLAGS = 8'd1 << `ISK_FLAG_ZERO;

  assign m_done_fmask      = done_digit_reg ? DIGIT_FLAGS : done_lwin_reg ? LWIN_FLAGS :
      {`ISK_FLAGS_W{1'b0}};
  assign m_done_fval = done_fval_reg;
  assign m_done_idx_we = done_digit_reg;
  assign m_done_idx_stream = done_stream_reg;
  assign m_done_idx = done_idx_reg;

endmodule
