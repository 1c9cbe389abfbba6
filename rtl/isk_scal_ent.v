// Entropy engine: RND and SCAL BLIND
`include "isk_defs.vh"

module isk_scal_ent (
    input wire clk,
    input wire rst_n,

    // micro-op from the scalar unit issue split
    input  wire                      s_uop_valid,
    output wire                      s_uop_ready,
    input  wire [   `ISK_SLOT_W-1:0] s_uop_slot,
    input  wire [    `ISK_CTX_W-1:0] s_uop_ctx,
    input  wire [     `ISK_NW_W-1:0] s_uop_nw,
    input  wire [`ISK_REG_IDX_W-1:0] s_uop_dst,
    input  wire [`ISK_REG_IDX_W-1:0] s_uop_srca,
    input  wire                      s_uop_msel,
    input  wire                      s_uop_blind,
    input  wire                      s_uop_stream,
    input  wire [               2:0] s_uop_width,

    // ring abort
    input wire                  kill_valid,
    input wire [`ISK_SLOTS-1:0] kill_mask,

    // context bit lengths
    input wire [`ISK_CTXS*`ISK_BITLEN_W-1:0] ctx_bitlen_p,
    input wire [`ISK_CTXS*`ISK_BITLEN_W-1:0] ctx_bitlen_n,

    // entropy words
    input  wire                  s_rng_valid,
    output wire                  s_rng_ready,
    input  wire [`ISK_RNG_W-1:0] s_rng_data,

    // modulus table read port, data one cycle after the grant
    output wire                  m_mod_valid,
    input  wire                  m_mod_ready,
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

    // digit store write
    output wire        m_st_valid,
    input  wire        m_st_ready,
    output wire [ 8:0] m_st_addr,
    output wire [63:0] m_st_data,

    // stream start state for the digit reader
    output wire                 m_init_valid,
    input  wire                 m_init_ready,
    output wire [`ISK_SLOT_W:0] m_init_stream,
    output wire [          2:0] m_init_width,
    output wire [          9:0] m_init_ptr,
    output wire [          9:0] m_init_left,

    // completion, held until taken
    output wire                     m_done_valid,
    input  wire                     m_done_ready,
    output wire [  `ISK_SLOT_W-1:0] m_done_slot,
    output wire [`ISK_STATUS_W-1:0] m_done_status
);

  localparam integer WORD_W = `ISK_WORD_W;
  localparam integer REG_W = `ISK_REG_W;
  localparam integer BEAT_W = `ISK_BEAT_W;
  localparam integer VALUE_W = 640;
  localparam integer QUEUE_DEPTH = 16;
  localparam integer QUEUE_PTR_W = 4;
  localparam [QUEUE_PTR_W:0] QUEUE_FULL = 5'd16;
  localparam [6:0] LAST_ROUND = 7'd64;
  localparam [2:0] WIDTH_MAX = 3'd5;

  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_MOD = 4'd1;
  localparam [3:0] ST_MOD_TAKE = 4'd2;
  localparam [3:0] ST_DRAW = 4'd3;
  localparam [3:0] ST_START = 4'd4;
  localparam [3:0] ST_LOOP = 4'd5;
  localparam [3:0] ST_SELECT = 4'd6;
  localparam [3:0] ST_WRITE = 4'd7;
  localparam [3:0] ST_READ = 4'd8;
  localparam [3:0] ST_WAIT = 4'd9;
  localparam [3:0] ST_LAMBDA = 4'd10;
  localparam [3:0] ST_MAC = 4'd11;
  localparam [3:0] ST_CARRY = 4'd12;
  localparam [3:0] ST_RECODE = 4'd13;
  localparam [3:0] ST_RECODE_WAIT = 4'd14;
  localparam [3:0] ST_REPLY = 4'd15;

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

  // Word j of the modulus, zero past its nine words
  function [WORD_W-1:0] modulus_word;
    input [REG_W-1:0] modulus;
    input [3:0] j;
    begin
      if (j < `ISK_WORDS) modulus_word = modulus[j*WORD_W+:WORD_W];
      else modulus_word = {WORD_W{1'b0}};
    end
  endfunction

  // Operation queue: one entry per job slot, so it fills only if a job sends two at once
  reg [`ISK_SLOT_W-1:0] queue_slot_reg[0:QUEUE_DEPTH-1];
  reg [`ISK_CTX_W-1:0] queue_ctx_reg[0:QUEUE_DEPTH-1];
  reg [`ISK_NW_W-1:0] queue_nw_reg[0:QUEUE_DEPTH-1];
  reg [`ISK_REG_IDX_W-1:0] queue_dst_reg[0:QUEUE_DEPTH-1];
  reg [`ISK_REG_IDX_W-1:0] queue_srca_reg[0:QUEUE_DEPTH-1];
  reg queue_msel_reg[0:QUEUE_DEPTH-1];
  reg queue_blind_reg[0:QUEUE_DEPTH-1];
  reg queue_stream_reg[0:QUEUE_DEPTH-1];
  reg [2:0] queue_width_reg[0:QUEUE_DEPTH-1];
  reg [QUEUE_PTR_W-1:0] queue_head_reg;
  reg [QUEUE_PTR_W-1:0] queue_tail_reg;
  reg [QUEUE_PTR_W:0] queue_count_reg;

  reg [3:0] state_reg;

  wire queue_push = s_uop_valid && s_uop_ready;
  wire queue_pop = (state_reg == ST_IDLE) && (queue_count_reg != 0);

  // Killed entries: an entry whose job was killed owes a reply without entropy, and an entry
  // already answered out of order is dropped when it reaches the head
  reg [QUEUE_DEPTH-1:0] queue_killed_reg;
  reg [QUEUE_DEPTH-1:0] queue_answered_reg;
  reg [QUEUE_DEPTH-1:0] queue_live;
  reg [QUEUE_DEPTH-1:0] queue_hit;
  reg [QUEUE_PTR_W-1:0] answer_index;
  reg answer_found;
  reg [QUEUE_PTR_W:0] age;
  integer n;

  always @* begin
    queue_live = {QUEUE_DEPTH{1'b0}};
    queue_hit  = {QUEUE_DEPTH{1'b0}};
    for (n = 0; n < QUEUE_DEPTH; n = n + 1) begin
      age = {1'b0, n[QUEUE_PTR_W-1:0] - queue_head_reg};
      queue_live[n] = age < queue_count_reg;
      queue_hit[n] = queue_live[n] && kill_valid && kill_mask[queue_slot_reg[n]];
    end
  end

  // Answer a killed entry behind the head while the engine works on another operation
  wire answer_window = (state_reg != ST_IDLE) && (state_reg != ST_REPLY);
  always @* begin
    answer_index = {QUEUE_PTR_W{1'b0}};
    answer_found = 1'b0;
    for (n = 0; n < QUEUE_DEPTH; n = n + 1) begin
      if (queue_killed_reg[n] && !answer_found) begin
        answer_index = n[QUEUE_PTR_W-1:0];
        answer_found = 1'b1;
      end
    end
  end

  // An answer left waiting keeps the done port, and the engine's own reply waits behind it
  reg answer_hold_reg;
  reg [QUEUE_PTR_W-1:0] answer_held_reg;
  wire [QUEUE_PTR_W-1:0] answer_pick = answer_hold_reg ? answer_held_reg : answer_index;
  wire answer_valid = answer_hold_reg || (answer_window && answer_found);
  wire answer_take = answer_valid && m_done_ready;
  wire reply_take = (state_reg == ST_REPLY) && m_done_ready && !answer_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      answer_hold_reg <= 1'b0;
    end else begin
      answer_hold_reg <= answer_valid && !m_done_ready;
    end
    answer_held_reg <= answer_pick;
  end

  // Mark entries as their jobs are killed, answered and popped
  wire head_killed = queue_killed_reg[queue_head_reg] || queue_hit[queue_head_reg];
  wire head_answered = queue_answered_reg[queue_head_reg];
  wire push_killed = kill_valid && kill_mask[s_uop_slot];

  always @(posedge clk) begin
    if (!rst_n) begin
      queue_killed_reg   <= {QUEUE_DEPTH{1'b0}};
      queue_answered_reg <= {QUEUE_DEPTH{1'b0}};
    end else begin
      queue_killed_reg <= (queue_killed_reg | queue_hit) & ~queue_answered_reg;
      if (answer_take) begin
        queue_killed_reg[answer_pick]   <= 1'b0;
        queue_answered_reg[answer_pick] <= 1'b1;
      end
      if (queue_pop) begin
        queue_killed_reg[queue_head_reg]   <= 1'b0;
        queue_answered_reg[queue_head_reg] <= 1'b0;
      end
      if (queue_push) begin
        queue_killed_reg[queue_tail_reg]   <= push_killed;
        queue_answered_reg[queue_tail_reg] <= 1'b0;
      end
    end
  end

  assign s_uop_ready = (queue_count_reg != QUEUE_FULL);

  always @(posedge clk) begin
    if (queue_push) begin
      queue_slot_reg[queue_tail_reg]   <= s_uop_slot;
      queue_ctx_reg[queue_tail_reg]    <= s_uop_ctx;
      queue_nw_reg[queue_tail_reg]     <= s_uop_nw;
      queue_dst_reg[queue_tail_reg]    <= s_uop_dst;
      queue_srca_reg[queue_tail_reg]   <= s_uop_srca;
      queue_msel_reg[queue_tail_reg]   <= s_uop_msel;
      queue_blind_reg[queue_tail_reg]  <= s_uop_blind;
      queue_stream_reg[queue_tail_reg] <= s_uop_stream;
      queue_width_reg[queue_tail_reg]  <= s_uop_width;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      queue_head_reg  <= {QUEUE_PTR_W{1'b0}};
      queue_tail_reg  <= {QUEUE_PTR_W{1'b0}};
      queue_count_reg <= {(QUEUE_PTR_W + 1) {1'b0}};
    end else begin
      if (queue_push) queue_tail_reg <= queue_tail_reg + 1'b1;
      if (queue_pop) queue_head_reg <= queue_head_reg + 1'b1;
      if (queue_push && !queue_pop) queue_count_reg <= queue_count_reg + 1'b1;
      if (queue_pop && !queue_push) queue_count_reg <= queue_count_reg - 1'b1;
    end
  end

  wire [`ISK_CTX_W-1:0] head_ctx = queue_ctx_reg[queue_head_reg];
  wire head_msel = queue_msel_reg[queue_head_reg];
  wire [2:0] head_width = queue_width_reg[queue_head_reg];
  wire head_bad = queue_blind_reg[queue_head_reg] &&
      ((head_width == 3'd0) || (head_width > WIDTH_MAX));
  wire [`ISK_BITLEN_W-1:0] head_bitlen = head_msel ?
      ctx_bitlen_n[head_ctx*`ISK_BITLEN_W+:`ISK_BITLEN_W] :
      ctx_bitlen_p[head_ctx*`ISK_BITLEN_W+:`ISK_BITLEN_W];

  // Operation state
  reg [`ISK_SLOT_W-1:0] slot_reg;
  reg [`ISK_CTX_W-1:0] ctx_reg;
  reg [`ISK_NW_W-1:0] nw_reg;
  reg [`ISK_REG_IDX_W-1:0] dst_reg;
  reg [`ISK_REG_IDX_W-1:0] srca_reg;
  reg msel_reg;
  reg blind_reg;
  reg stream_reg;
  reg [2:0] width_reg;
  reg [`ISK_BITLEN_W-1:0] bitlen_reg;
  reg [1:0] last_reg;
  reg [`ISK_STATUS_W-1:0] status_reg;
  reg [VALUE_W-1:0] value_reg;
  reg [REG_W-1:0] modulus_reg;
  reg [REG_W-1:0] diff_reg;
  reg [64:0] feed_reg;
  reg [3:0] word_reg;
  reg [6:0] round_reg;
  reg borrow_reg;
  reg msb_reg;
  reg [1:0] rd_beat_reg;
  reg [1:0] rsp_beat_reg;
  reg [1:0] wr_beat_reg;
  reg [WORD_W-1:0] lambda_reg;
  reg even_reg;
  reg feeding_reg;
  reg [3:0] feed_index_reg;
  reg [3:0] out_index_reg;

  // A killed operation that waits for entropy stops waiting and answers at once
  reg run_killed_reg;
  wire run_hit = kill_valid && kill_mask[slot_reg] && (state_reg != ST_IDLE);
  wire run_stop = run_killed_reg && ((state_reg == ST_DRAW) || (state_reg == ST_LAMBDA));

  always @(posedge clk) begin
    if (!rst_n) run_killed_reg <= 1'b0;
    else if (queue_pop) run_killed_reg <= 1'b0;
    else if (run_hit) run_killed_reg <= 1'b1;
  end

  wire rd_grant = m_rd_valid && m_rd_ready;
  wire wr_grant = m_wr_valid && m_wr_ready;
  wire rng_take = s_rng_valid && s_rng_ready;
  wire [3:0] last_word = nw_reg - 4'd1;
  wire recode_ready;
  wire recode_done;
  wire mac_last;

  // Reduction step: shift one entropy bit into r, subtract m a word at a time
  wire [WORD_W-1:0] r_word = value_reg[word_reg*WORD_W+:WORD_W];
  wire [WORD_W-1:0] m_word = modulus_word(modulus_reg, word_reg);
  wire shift_in = (word_reg == 4'd0) ? feed_reg[64] : msb_reg;
  wire [WORD_W-1:0] shift_word = {r_word[WORD_W-2:0], shift_in};
  wire borrow_in = (word_reg != 4'd0) && borrow_reg;
  wire [WORD_W:0] diff_word = {1'b0, shift_word} - {1'b0, m_word} - {{WORD_W{1'b0}}, borrow_in};

  // 2 r + b is at least m when a bit leaves the top word or the subtraction does not borrow
  wire take_diff = msb_reg || !borrow_reg;
  wire result_nonzero = take_diff ? (|diff_reg) : (|value_reg[REG_W-1:0]);

  // Drawn words past bitlen(m) + 64 bits are dropped
  wire [5:0] top_bits = bitlen_reg[5:0];
  wire [WORD_W-1:0] top_mask = (top_bits == 6'd0) ? {WORD_W{1'b1}} : ~({WORD_W{1'b1}} << top_bits);
  wire [WORD_W-1:0] draw_word = (word_reg == nw_reg) ? (s_rng_data & top_mask) : s_rng_data;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
    end else begin
      case (state_reg)
        ST_IDLE: begin
          if (queue_pop && !head_answered)
            state_reg <= (head_bad || head_killed) ? ST_REPLY : ST_MOD;
        end
        ST_MOD: if (m_mod_ready) state_reg <= ST_MOD_TAKE;
        ST_MOD_TAKE: state_reg <= blind_reg ? ST_READ : ST_DRAW;
        ST_DRAW: begin
          if (run_stop) state_reg <= ST_REPLY;
          else if (rng_take && (word_reg == nw_reg)) state_reg <= ST_START;
        end
        ST_START: state_reg <= ST_LOOP;
        ST_LOOP: if (word_reg == last_word) state_reg <= ST_SELECT;
        ST_SELECT: begin
          if (round_reg != LAST_ROUND) state_reg <= ST_LOOP;
          else state_reg <= result_nonzero ? ST_WRITE : ST_DRAW;
        end
        ST_WRITE: if (wr_grant && m_wr_final) state_reg <= ST_REPLY;
        ST_READ: if (rd_grant && m_rd_final) state_reg <= ST_WAIT;
        ST_WAIT: if (m_rd_rsp_valid && (rsp_beat_reg == last_reg)) state_reg <= ST_LAMBDA;
        ST_LAMBDA: begin
          if (run_stop) state_reg <= ST_REPLY;
          else if (rng_take) state_reg <= ST_MAC;
        end
        ST_MAC: if (mac_last) state_reg <= ST_CARRY;
        ST_CARRY: state_reg <= ST_RECODE;
        ST_RECODE: if (recode_ready) state_reg <= ST_RECODE_WAIT;
        ST_RECODE_WAIT: if (recode_done) state_reg <= ST_REPLY;
        ST_REPLY: if (reply_take) state_reg <= ST_IDLE;
        default: state_reg <= ST_IDLE;
      endcase
    end
  end

  // Take the queue head
  always @(posedge clk) begin
    if (queue_pop) begin
      slot_reg   <= queue_slot_reg[queue_head_reg];
      ctx_reg    <= head_ctx;
      nw_reg     <= queue_nw_reg[queue_head_reg];
      dst_reg    <= queue_dst_reg[queue_head_reg];
      srca_reg   <= queue_srca_reg[queue_head_reg];
      msel_reg   <= head_msel;
      blind_reg  <= queue_blind_reg[queue_head_reg];
      stream_reg <= queue_stream_reg[queue_head_reg];
      width_reg  <= head_width;
      bitlen_reg <= head_bitlen;
      last_reg   <= last_beat(queue_nw_reg[queue_head_reg]);
      status_reg <= head_killed ? `ISK_ST_ABORTED : head_bad ? `ISK_ST_BAD_OPCODE : `ISK_ST_OK;
    end else if (run_stop) begin
      status_reg <= `ISK_ST_ABORTED;
    end
  end

  always @(posedge clk) begin
    if (state_reg == ST_MOD_TAKE) modulus_reg <= m_mod_m;
  end

  // Per-state word counters
  always @(posedge clk) begin
    case (state_reg)
      ST_MOD_TAKE: word_reg <= 4'd0;
      ST_DRAW: if (rng_take) word_reg <= word_reg + 4'd1;
      ST_START: word_reg <= 4'd0;
      ST_LOOP: word_reg <= (word_reg == last_word) ? 4'd0 : word_reg + 4'd1;
      ST_SELECT: word_reg <= 4'd0;
      default: word_reg <= word_reg;
    endcase
  end

  // Value register: entropy, remainder, scalar and blinded scalar in turn
  reg  [WORD_W-1:0] high_reg;
  reg  [       1:0] carry_reg;
  wire [       3:0] carry_word = nw_reg + 4'd1;
  wire              mac_valid;
  wire [       3:0] mac_index;
  wire [WORD_W+1:0] mac_sum;

  always @(posedge clk) begin
    case (state_reg)
      ST_MOD_TAKE: value_reg <= {VALUE_W{1'b0}};
      ST_DRAW: if (rng_take) value_reg[word_reg*WORD_W+:WORD_W] <= draw_word;
      ST_START: value_reg <= {65'd0, value_reg[VALUE_W-1:65]};
      ST_LOOP: value_reg[word_reg*WORD_W+:WORD_W] <= shift_word;
      ST_SELECT: begin
        if (take_diff) value_reg[REG_W-1:0] <= diff_reg;
        if ((round_reg == LAST_ROUND) && !result_nonzero) value_reg <= {VALUE_W{1'b0}};
      end
      ST_READ, ST_WAIT: begin
        if (m_rd_rsp_valid) begin
          case (rsp_beat_reg)
            2'd0: value_reg[0+:BEAT_W] <= mask_beat(m_rd_rsp_data, 2'd0, nw_reg);
            2'd1: value_reg[BEAT_W+:BEAT_W] <= mask_beat(m_rd_rsp_data, 2'd1, nw_reg);
            default: begin
              value_reg[2*BEAT_W+:WORD_W] <= mask_beat(m_rd_rsp_data, 2'd2, nw_reg) [WORD_W-1:0];
            end
          endcase
        end
      end
      ST_MAC: if (mac_valid) value_reg[mac_index*WORD_W+:WORD_W] <= mac_sum[WORD_W-1:0];
      ST_CARRY: begin
        if (nw_reg < `ISK_WORDS) begin
          value_reg[carry_word*WORD_W+:WORD_W] <= {{(WORD_W - 2) {1'b0}}, carry_reg};
        end
      end
      default: value_reg <= value_reg;
    endcase
  end

  // Reduction rounds
  always @(posedge clk) begin
    case (state_reg)
      ST_START: begin
        feed_reg  <= value_reg[64:0];
        round_reg <= 7'd0;
        diff_reg  <= {REG_W{1'b0}};
      end
      ST_LOOP: begin
        diff_reg[word_reg*WORD_W+:WORD_W] <= diff_word[WORD_W-1:0];
        borrow_reg <= diff_word[WORD_W];
        msb_reg <= r_word[WORD_W-1];
      end
      ST_SELECT: begin
        feed_reg  <= {feed_reg[63:0], 1'b0};
        round_reg <= round_reg + 7'd1;
      end
      default: begin
        feed_reg  <= feed_reg;
        round_reg <= round_reg;
      end
    endcase
  end

  // Entropy words
  assign s_rng_ready = ((state_reg == ST_DRAW) || (state_reg == ST_LAMBDA)) && !run_killed_reg;

  // Modulus
  assign m_mod_valid = (state_reg == ST_MOD);
  assign m_mod_ctx   = ctx_reg;
  assign m_mod_msel  = msel_reg;

  // Read the scalar
  always @(posedge clk) begin
    if (state_reg == ST_MOD_TAKE) begin
      rd_beat_reg  <= 2'd0;
      rsp_beat_reg <= 2'd0;
    end else begin
      if (rd_grant) rd_beat_reg <= rd_beat_reg + 2'd1;
      if (m_rd_rsp_valid) rsp_beat_reg <= rsp_beat_reg + 2'd1;
    end
  end

  assign m_rd_valid = (state_reg == ST_READ);
  assign m_rd_slot  = slot_reg;
  assign m_rd_reg   = srca_reg;
  assign m_rd_beat  = rd_beat_reg;
  assign m_rd_final = (rd_beat_reg == last_reg);

  // Blinding: k + lambda n, plus n once more when that is even
  always @(posedge clk) begin
    if (!rst_n) begin
      feeding_reg <= 1'b0;
    end else if ((state_reg == ST_LAMBDA) && rng_take) begin
      feeding_reg <= 1'b1;
    end else if (feeding_reg && (feed_index_reg == nw_reg)) begin
      feeding_reg <= 1'b0;
    end
  end

  // Lambda, parity and fed word
  always @(posedge clk) begin
    if ((state_reg == ST_LAMBDA) && rng_take) begin
      lambda_reg     <= s_rng_data;
      even_reg       <= !(value_reg[0] ^ (s_rng_data[0] & modulus_reg[0]));
      feed_index_reg <= 4'd0;
    end else if (feeding_reg) begin
      feed_index_reg <= feed_index_reg + 4'd1;
    end
  end

  wire product_valid;
  wire [127:0] product;
  wire [WORD_W-1:0] feed_word = (feed_index_reg < nw_reg) ? modulus_word(
      modulus_reg, feed_index_reg
  ) : {WORD_W{1'b0}};
  wire [WORD_W-1:0] extra_word = (even_reg && (out_index_reg < nw_reg)) ? modulus_word(
      modulus_reg, out_index_reg
  ) : {WORD_W{1'b0}};

  isk_scal_mul u_mul (
      .clk      (clk),
      .rst_n    (rst_n),
      .s_valid  (feeding_reg),
      .s_a      (lambda_reg),
      .s_b      (feed_word),
      .m_valid  (product_valid),
      .m_product(product)
  );

  // Operand stage: the scalar word and the select of n line up with the product
  reg              operand_valid_reg;
  reg [       3:0] operand_index_reg;
  reg [     127:0] product_reg;
  reg [WORD_W-1:0] scalar_word_reg;
  reg [WORD_W-1:0] extra_word_reg;

  always @(posedge clk) begin
    if (!rst_n) operand_valid_reg <= 1'b0;
    else operand_valid_reg <= product_valid;
  end

  always @(posedge clk) begin
    if (state_reg == ST_LAMBDA) begin
      out_index_reg <= 4'd0;
    end else if (product_valid) begin
      out_index_reg     <= out_index_reg + 4'd1;
      operand_index_reg <= out_index_reg;
      product_reg       <= product;
      scalar_word_reg   <= value_reg[out_index_reg*WORD_W+:WORD_W];
      extra_word_reg    <= extra_word;
    end
  end

  // Accumulate stage: two carry-save rows, then one carry-propagate add

  wire [WORD_W+1:0] acc_a = {2'b00, scalar_word_reg};
  wire [WORD_W+1:0] acc_b = {2'b00, product_reg[WORD_W-1:0]};
  wire [WORD_W+1:0] acc_c = {2'b00, high_reg};
  wire [WORD_W+1:0] acc_d = {2'b00, extra_word_reg};
  wire [WORD_W+1:0] save_sum1 = acc_a ^ acc_b ^ acc_c;
  wire [WORD_W+1:0] save_major1 = (acc_a & acc_b) | (acc_a & acc_c) | (acc_b & acc_c);
  wire [WORD_W+1:0] save_carry1 = {save_major1[WORD_W:0], 1'b0};
  wire [WORD_W+1:0] save_sum2 = save_sum1 ^ save_carry1 ^ acc_d;
  wire [WORD_W+1:0] save_major2 = (save_sum1 & save_carry1) | (save_sum1 & acc_d) |
      (save_carry1 & acc_d);
  wire [WORD_W+1:0] save_carry2 = {save_major2[WORD_W:0], 1'b0};

  assign mac_sum   = save_sum2 + save_carry2 + {{WORD_W{1'b0}}, carry_reg};
  assign mac_valid = operand_valid_reg;
  assign mac_index = operand_index_reg;
  assign mac_last  = operand_valid_reg && (operand_index_reg == nw_reg);

  always @(posedge clk) begin
    if (state_reg == ST_LAMBDA) begin
      high_reg  <= {WORD_W{1'b0}};
      carry_reg <= 2'd0;
    end else if (operand_valid_reg) begin
      high_reg  <= product_reg[127:WORD_W];
      carry_reg <= mac_sum[WORD_W+1:WORD_W];
    end
  end

  // Recode into the regular stream
  isk_scal_regular u_regular (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_valid      (state_reg == ST_RECODE),
      .s_ready      (recode_ready),
      .s_slot       (slot_reg),
      .s_stream     (stream_reg),
      .s_width      (width_reg),
      .s_bitlen     (bitlen_reg),
      .s_value      (value_reg),
      .m_wr_valid   (m_st_valid),
      .m_wr_ready   (m_st_ready),
      .m_wr_addr    (m_st_addr),
      .m_wr_data    (m_st_data),
      .m_init_valid (m_init_valid),
      .m_init_ready (m_init_ready),
      .m_init_stream(m_init_stream),
      .m_init_width (m_init_width),
      .m_init_ptr   (m_init_ptr),
      .m_init_left  (m_init_left),
      .m_done       (recode_done)
  );

  // Write the random value
  always @(posedge clk) begin
    if (state_reg == ST_SELECT) wr_beat_reg <= 2'd0;
    else if (wr_grant) wr_beat_reg <= wr_beat_reg + 2'd1;
  end

  assign m_wr_valid = (state_reg == ST_WRITE);
  assign m_wr_slot = slot_reg;
  assign m_wr_reg = dst_reg;
  assign m_wr_beat = wr_beat_reg;
  assign m_wr_final = (wr_beat_reg == last_reg);
  assign m_wr_data = (wr_beat_reg == 2'd2) ?
      {{(BEAT_W - WORD_W) {1'b0}}, value_reg[2*BEAT_W+:WORD_W]} :
      value_reg[wr_beat_reg[0]*BEAT_W+:BEAT_W];

  // Reply, or answer a killed entry out of order
  assign m_done_valid = (state_reg == ST_REPLY) || answer_valid;
  assign m_done_slot = answer_valid ? queue_slot_reg[answer_pick] : slot_reg;
  assign m_done_status = answer_valid ? `ISK_ST_ABORTED : status_reg;

  wire unused_ent = ^{save_major1[WORD_W+1], save_major2[WORD_W+1]};

endmodule
