// Entropy engine original against mutant from reset, outputs and state compared
`include "isk_defs.vh"

`define SAME(x) (g.x == t.x)

// Free inputs are ports of this top module, shared by both copies.
module scal_ent_miter (
    input logic clk,
    input logic rst_n,
    input logic s_uop_valid,
    input logic [`ISK_SLOT_W-1:0] s_uop_slot,
    input logic [`ISK_CTX_W-1:0] s_uop_ctx,
    input logic [`ISK_NW_W-1:0] s_uop_nw,
    input logic [`ISK_REG_IDX_W-1:0] s_uop_dst,
    input logic [`ISK_REG_IDX_W-1:0] s_uop_srca,
    input logic s_uop_msel,
    input logic s_uop_blind,
    input logic s_uop_stream,
    input logic [3-1:0] s_uop_width,
    input logic kill_valid,
    input logic [`ISK_SLOTS-1:0] kill_mask,
    input logic [`ISK_CTXS*`ISK_BITLEN_W-1:0] ctx_bitlen_p,
    input logic [`ISK_CTXS*`ISK_BITLEN_W-1:0] ctx_bitlen_n,
    input logic s_rng_valid,
    input logic [`ISK_RNG_W-1:0] s_rng_data,
    input logic m_mod_ready,
    input logic [`ISK_REG_W-1:0] m_mod_m,
    input logic m_rd_ready,
    input logic m_rd_rsp_valid,
    input logic [`ISK_BEAT_W-1:0] m_rd_rsp_data,
    input logic m_wr_ready,
    input logic m_st_ready,
    input logic m_init_ready,
    input logic m_done_ready
);

  localparam int LATENCY = 6;
  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_LOOP = 4'd5;
  localparam [3:0] ST_SELECT = 4'd6;
  localparam [3:0] ST_MAC = 4'd11;

  // Outputs of both copies
  wire g_s_uop_ready;
  wire t_s_uop_ready;
  wire g_s_rng_ready;
  wire t_s_rng_ready;
  wire g_m_mod_valid;
  wire t_m_mod_valid;
  wire [`ISK_CTX_W-1:0] g_m_mod_ctx;
  wire [`ISK_CTX_W-1:0] t_m_mod_ctx;
  wire g_m_mod_msel;
  wire t_m_mod_msel;
  wire g_m_rd_valid;
  wire t_m_rd_valid;
  wire [`ISK_SLOT_W-1:0] g_m_rd_slot;
  wire [`ISK_SLOT_W-1:0] t_m_rd_slot;
  wire [`ISK_REG_IDX_W-1:0] g_m_rd_reg;
  wire [`ISK_REG_IDX_W-1:0] t_m_rd_reg;
  wire [`ISK_BEAT_IDX_W-1:0] g_m_rd_beat;
  wire [`ISK_BEAT_IDX_W-1:0] t_m_rd_beat;
  wire g_m_rd_final;
  wire t_m_rd_final;
  wire g_m_wr_valid;
  wire t_m_wr_valid;
  wire [`ISK_SLOT_W-1:0] g_m_wr_slot;
  wire [`ISK_SLOT_W-1:0] t_m_wr_slot;
  wire [`ISK_REG_IDX_W-1:0] g_m_wr_reg;
  wire [`ISK_REG_IDX_W-1:0] t_m_wr_reg;
  wire [`ISK_BEAT_IDX_W-1:0] g_m_wr_beat;
  wire [`ISK_BEAT_IDX_W-1:0] t_m_wr_beat;
  wire [`ISK_BEAT_W-1:0] g_m_wr_data;
  wire [`ISK_BEAT_W-1:0] t_m_wr_data;
  wire g_m_wr_final;
  wire t_m_wr_final;
  wire g_m_st_valid;
  wire t_m_st_valid;
  wire [9-1:0] g_m_st_addr;
  wire [9-1:0] t_m_st_addr;
  wire [64-1:0] g_m_st_data;
  wire [64-1:0] t_m_st_data;
  wire g_m_init_valid;
  wire t_m_init_valid;
  wire [`ISK_SLOT_W+1-1:0] g_m_init_stream;
  wire [`ISK_SLOT_W+1-1:0] t_m_init_stream;
  wire [3-1:0] g_m_init_width;
  wire [3-1:0] t_m_init_width;
  wire [10-1:0] g_m_init_ptr;
  wire [10-1:0] t_m_init_ptr;
  wire [10-1:0] g_m_init_left;
  wire [10-1:0] t_m_init_left;
  wire g_m_done_valid;
  wire t_m_done_valid;
  wire [`ISK_SLOT_W-1:0] g_m_done_slot;
  wire [`ISK_SLOT_W-1:0] t_m_done_slot;
  wire [`ISK_STATUS_W-1:0] g_m_done_status;
  wire [`ISK_STATUS_W-1:0] t_m_done_status;

  isk_scal_ent g (
      .clk,
      .rst_n,
      .s_uop_valid,
      .s_uop_slot,
      .s_uop_ctx,
      .s_uop_nw,
      .s_uop_dst,
      .s_uop_srca,
      .s_uop_msel,
      .s_uop_blind,
      .s_uop_stream,
      .s_uop_width,
      .kill_valid,
      .kill_mask,
      .ctx_bitlen_p,
      .ctx_bitlen_n,
      .s_rng_valid,
      .s_rng_data,
      .m_mod_ready,
      .m_mod_m,
      .m_rd_ready,
      .m_rd_rsp_valid,
      .m_rd_rsp_data,
      .m_wr_ready,
      .m_st_ready,
      .m_init_ready,
      .m_done_ready,
      .s_uop_ready(g_s_uop_ready),
      .s_rng_ready(g_s_rng_ready),
      .m_mod_valid(g_m_mod_valid),
      .m_mod_ctx(g_m_mod_ctx),
      .m_mod_msel(g_m_mod_msel),
      .m_rd_valid(g_m_rd_valid),
      .m_rd_slot(g_m_rd_slot),
      .m_rd_reg(g_m_rd_reg),
      .m_rd_beat(g_m_rd_beat),
      .m_rd_final(g_m_rd_final),
      .m_wr_valid(g_m_wr_valid),
      .m_wr_slot(g_m_wr_slot),
      .m_wr_reg(g_m_wr_reg),
      .m_wr_beat(g_m_wr_beat),
      .m_wr_data(g_m_wr_data),
      .m_wr_final(g_m_wr_final),
      .m_st_valid(g_m_st_valid),
      .m_st_addr(g_m_st_addr),
      .m_st_data(g_m_st_data),
      .m_init_valid(g_m_init_valid),
      .m_init_stream(g_m_init_stream),
      .m_init_width(g_m_init_width),
      .m_init_ptr(g_m_init_ptr),
      .m_init_left(g_m_init_left),
      .m_done_valid(g_m_done_valid),
      .m_done_slot(g_m_done_slot),
      .m_done_status(g_m_done_status)
  );

  isk_scal_ent_gate t (
      .clk,
      .rst_n,
      .s_uop_valid,
      .s_uop_slot,
      .s_uop_ctx,
      .s_uop_nw,
      .s_uop_dst,
      .s_uop_srca,
      .s_uop_msel,
      .s_uop_blind,
      .s_uop_stream,
      .s_uop_width,
      .kill_valid,
      .kill_mask,
      .ctx_bitlen_p,
      .ctx_bitlen_n,
      .s_rng_valid,
      .s_rng_data,
      .m_mod_ready,
      .m_mod_m,
      .m_rd_ready,
      .m_rd_rsp_valid,
      .m_rd_rsp_data,
      .m_wr_ready,
      .m_st_ready,
      .m_init_ready,
      .m_done_ready,
      .s_uop_ready(t_s_uop_ready),
      .s_rng_ready(t_s_rng_ready),
      .m_mod_valid(t_m_mod_valid),
      .m_mod_ctx(t_m_mod_ctx),
      .m_mod_msel(t_m_mod_msel),
      .m_rd_valid(t_m_rd_valid),
      .m_rd_slot(t_m_rd_slot),
      .m_rd_reg(t_m_rd_reg),
      .m_rd_beat(t_m_rd_beat),
      .m_rd_final(t_m_rd_final),
      .m_wr_valid(t_m_wr_valid),
      .m_wr_slot(t_m_wr_slot),
      .m_wr_reg(t_m_wr_reg),
      .m_wr_beat(t_m_wr_beat),
      .m_wr_data(t_m_wr_data),
      .m_wr_final(t_m_wr_final),
      .m_st_valid(t_m_st_valid),
      .m_st_addr(t_m_st_addr),
      .m_st_data(t_m_st_data),
      .m_init_valid(t_m_init_valid),
      .m_init_stream(t_m_init_stream),
      .m_init_width(t_m_init_width),
      .m_init_ptr(t_m_init_ptr),
      .m_init_left(t_m_init_left),
      .m_done_valid(t_m_done_valid),
      .m_done_slot(t_m_done_slot),
      .m_done_status(t_m_done_status)
  );

  // Outputs in one vector
  wire [$bits({
      g_s_uop_ready, g_s_rng_ready, g_m_mod_valid, g_m_mod_ctx, g_m_mod_msel, g_m_rd_valid,
      g_m_rd_slot, g_m_rd_reg, g_m_rd_beat, g_m_rd_final, g_m_wr_valid, g_m_wr_slot, g_m_wr_reg,
      g_m_wr_beat, g_m_wr_data, g_m_wr_final, g_m_st_valid, g_m_st_addr, g_m_st_data,
      g_m_init_valid, g_m_init_stream, g_m_init_width, g_m_init_ptr, g_m_init_left,
      g_m_done_valid, g_m_done_slot, g_m_done_status
  })-1:0] g_out = {
      g_s_uop_ready, g_s_rng_ready, g_m_mod_valid, g_m_mod_ctx, g_m_mod_msel, g_m_rd_valid,
      g_m_rd_slot, g_m_rd_reg, g_m_rd_beat, g_m_rd_final, g_m_wr_valid, g_m_wr_slot, g_m_wr_reg,
      g_m_wr_beat, g_m_wr_data, g_m_wr_final, g_m_st_valid, g_m_st_addr, g_m_st_data,
      g_m_init_valid, g_m_init_stream, g_m_init_width, g_m_init_ptr, g_m_init_left,
      g_m_done_valid, g_m_done_slot, g_m_done_status
  };
  wire [$bits(g_out)-1:0] t_out = {
      t_s_uop_ready, t_s_rng_ready, t_m_mod_valid, t_m_mod_ctx, t_m_mod_msel, t_m_rd_valid,
      t_m_rd_slot, t_m_rd_reg, t_m_rd_beat, t_m_rd_final, t_m_wr_valid, t_m_wr_slot, t_m_wr_reg,
      t_m_wr_beat, t_m_wr_data, t_m_wr_final, t_m_st_valid, t_m_st_addr, t_m_st_data,
      t_m_init_valid, t_m_init_stream, t_m_init_width, t_m_init_ptr, t_m_init_left,
      t_m_done_valid, t_m_done_slot, t_m_done_status
  };

  // Cycles since power-up; reset in the first cycle, and later of any length at any time
  logic [2:0] cycle_reg = 3'd0;
  always_ff @(posedge clk) if (cycle_reg != LATENCY) cycle_reg <= cycle_reg + 3'd1;
  wire powered = cycle_reg != 3'd0;
  always_comb if (!powered) assume (!rst_n);

  // Operation sizes within the specification, 160 to 521 bits
  always_comb if (s_uop_valid) assume (s_uop_nw >= 4'd3 && s_uop_nw <= `ISK_WORDS);

  // Multiplier operands of each copy, in step with its valid bits
  logic [127:0] g_operand_reg[LATENCY];
  logic [127:0] t_operand_reg[LATENCY];
  always_ff @(posedge clk) begin
    g_operand_reg[0] <= {g.lambda_reg, g.feed_word};
    t_operand_reg[0] <= {t.lambda_reg, t.feed_word};
    for (int i = 1; i < LATENCY; i++) begin
      g_operand_reg[i] <= g_operand_reg[i-1];
      t_operand_reg[i] <= t_operand_reg[i-1];
    end
  end

  // The products are cut free, so they are the same function of the operands in both copies
  always_comb begin
    if (cycle_reg < LATENCY || g_operand_reg[LATENCY-1] == t_operand_reg[LATENCY-1]) begin
      assume (g.u_mul.product_reg == t.u_mul.product_reg);
    end
  end

  // Whether a queue entry has been taken since power-up
  logic loaded_reg = 1'b0;
  always_ff @(posedge clk) if (powered && g.queue_pop) loaded_reg <= 1'b1;

  // State compared in full, the queue entry by entry
  wire same_state =
      `SAME(answer_held_reg) && `SAME(answer_hold_reg) && `SAME(bitlen_reg) && `SAME(blind_reg)
      && `SAME(carry_reg) && `SAME(ctx_reg) && `SAME(dst_reg) && `SAME(even_reg) &&
      `SAME(feed_index_reg) && `SAME(feed_reg) && `SAME(feeding_reg) &&
      `SAME(high_reg) && `SAME(lambda_reg) && `SAME(last_reg) && `SAME(modulus_reg) &&
      `SAME(msb_reg) && `SAME(msel_reg) && `SAME(nw_reg) && `SAME(operand_index_reg) &&
      `SAME(operand_valid_reg) && `SAME(out_index_reg) && `SAME(product_reg) &&
      `SAME(queue_answered_reg) && `SAME(queue_count_reg) && `SAME(queue_head_reg) &&
      `SAME(queue_killed_reg) && `SAME(queue_tail_reg) && `SAME(rd_beat_reg) && `SAME(round_reg)
      && `SAME(rsp_beat_reg) && `SAME(run_killed_reg) && `SAME(scalar_word_reg) &&
      `SAME(slot_reg) && `SAME(srca_reg) && `SAME(state_reg) && `SAME(status_reg) &&
      `SAME(stream_reg) && `SAME(value_reg) && `SAME(width_reg) && `SAME(word_reg) &&
      `SAME(wr_beat_reg) && `SAME(u_mul.valid_reg) && `SAME(u_regular.acc_reg) &&
      `SAME(u_regular.bits_reg) && `SAME(u_regular.count_reg) && `SAME(u_regular.digits_reg) &&
      `SAME(u_regular.pos_reg) && `SAME(u_regular.state_reg) && `SAME(u_regular.stream_reg) &&
      `SAME(u_regular.target_reg) && `SAME(u_regular.value_reg) &&
      `SAME(u_regular.wbuf_addr_reg) && `SAME(u_regular.wbuf_data_reg) &&
      `SAME(u_regular.wbuf_valid_reg) && `SAME(u_regular.width_reg) &&
      `SAME(u_regular.word_reg);
  logic same_queue;
  always_comb begin
    same_queue = 1'b1;
    for (int n = 0; n < 16; n++) begin
      same_queue &= `SAME(queue_slot_reg[n]) && `SAME(queue_ctx_reg[n]) && `SAME(queue_nw_reg[n]) &&
          `SAME(queue_dst_reg[n]) && `SAME(queue_srca_reg[n]) && `SAME(queue_msel_reg[n]) &&
          `SAME(queue_blind_reg[n]) && `SAME(queue_stream_reg[n]) && `SAME(queue_width_reg[n]);
    end
  end

  // Queued sizes stay within the limit
  logic queue_sized;
  always_comb begin
    queue_sized = 1'b1;
    for (int n = 0; n < 16; n++) begin
      if (g.queue_live[n]) begin
        queue_sized &= g.queue_nw_reg[n] >= 4'd3 && g.queue_nw_reg[n] <= `ISK_WORDS;
      end
    end
  end

  // Multiplier operands wherever their product will be valid
  logic same_operands;
  always_comb begin
    same_operands = 1'b1;
    for (int i = 0; i < LATENCY; i++) begin
      if (g.u_mul.valid_reg[i]) same_operands &= g_operand_reg[i] == t_operand_reg[i];
    end
  end

  // Words fed in the running blind
  wire [4:0] fed = g.feeding_reg ? 5'(g.feed_index_reg) : 5'(g.nw_reg) + 5'd1;

  // Same power-up state, then equal outputs and state, with the invariants that keep every
  // modulus word index below nine; registers that may hold a stale word count only where read
  always_comb begin
    if (!powered) begin
      assume (same_state && same_queue);
      assume (`SAME(borrow_reg) && `SAME(diff_reg) && `SAME(extra_word_reg));
      for (int i = 0; i < LATENCY; i++) assume (g_operand_reg[i] == t_operand_reg[i]);
    end else begin
      assert (g_out == t_out);
      assert (cycle_reg <= LATENCY);
      assert (same_state);
      assert (same_queue);
      assert (same_operands);
      assert (queue_sized);
      assert (g.queue_count_reg <= 5'd16);
      assert (g.queue_tail_reg == g.queue_head_reg + g.queue_count_reg[3:0]);
      if (g.state_reg == ST_LOOP || g.state_reg == ST_SELECT) assert (`SAME(diff_reg));
      if ((g.state_reg == ST_LOOP && g.word_reg != 4'd0) || g.state_reg == ST_SELECT) begin
        assert (`SAME(borrow_reg));
      end
      if (g.operand_valid_reg) assert (`SAME(extra_word_reg));
      if (g.state_reg == ST_LOOP) assert (g.word_reg < g.nw_reg);
      if (loaded_reg) assert (g.nw_reg >= 4'd3 && g.nw_reg <= `ISK_WORDS);
      if (g.state_reg != ST_IDLE) assert (loaded_reg);
      if (g.state_reg == ST_MAC) begin
        assert (!g.feeding_reg || g.feed_index_reg <= g.nw_reg);
        assert (fed == 5'(g.out_index_reg) + 5'($countones(g.u_mul.valid_reg)));
        if (g.operand_valid_reg) assert (g.operand_index_reg + 4'd1 == g.out_index_reg);
      end
      if (g.state_reg != ST_MAC) begin
        assert (!g.feeding_reg && g.u_mul.valid_reg == '0 && !g.operand_valid_reg);
      end
    end
  end

endmodule
