// Context store checker
`include "isk_defs.vh"

module isk_ctx_chk (
    input logic clk,
    input logic rst_n,
    input logic [`ISK_CTXS*`ISK_CTX_ST_W-1:0] ctx_state,
    input logic [`ISK_CTXS-1:0] ctx_busy,
    input logic s_ref_inc_valid,
    input logic [3:0] s_ref_inc_ctx,
    input logic s_ref_dec_valid,
    input logic [3:0] s_ref_dec_ctx,
    input logic s_load_begin_valid,
    input logic [3:0] s_load_begin_ctx,
    input logic s_load_end_valid,
    input logic [3:0] s_load_end_ctx,
    input logic s_load_end_ok,
    input logic s_inval_valid,
    input logic [`ISK_CTXS-1:0] s_inval_mask,
    input logic m_rd_valid,
    input logic m_rd_ready,
    input logic [3:0] m_rd_slot,
    input logic [4:0] m_rd_reg,
    input logic [1:0] m_rd_beat,
    input logic m_rd_final,
    input logic m_wr_valid,
    input logic m_wr_ready,
    input logic [3:0] m_wr_slot,
    input logic [4:0] m_wr_reg,
    input logic [1:0] m_wr_beat,
    input logic [255:0] m_wr_data,
    input logic m_wr_final
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Hold requests until taken
  a_rd_hold :
  assert property (m_rd_valid && !m_rd_ready |=> m_rd_valid && $stable(
      {m_rd_slot, m_rd_reg, m_rd_beat, m_rd_final}
  ));
  a_wr_hold :
  assert property (m_wr_valid && !m_wr_ready |=> m_wr_valid && $stable(
      {m_wr_slot, m_wr_reg, m_wr_beat, m_wr_data, m_wr_final}
  ));

  // Never release a reference that was not taken
  a_no_underflow :
  assert property (s_ref_dec_valid && !(s_ref_inc_valid && s_ref_inc_ctx == s_ref_dec_ctx) |->
      ctx_busy[s_ref_dec_ctx]);

  // Never overflow the completion queue
  a_done_bound :
  assert property (isk_ctx.u_move.done_count_reg <= 5'd16);

  genvar k;
  generate
    for (k = 0; k < `ISK_CTXS; k = k + 1) begin : g_ctx
      wire [1:0] state = ctx_state[k*2+:2];
      wire begin_hit = s_load_begin_valid && s_load_begin_ctx == k;
      wire end_hit = s_load_end_valid && s_load_end_ctx == k;

      // Legal state transitions
      a_state_code :
      assert property (state != 2'd3);
      // Keep last cycle's state and requests, and whether that cycle was out of reset
      logic [1:0] prev_state;
      logic prev_live, prev_begin, prev_end_ok, prev_end, prev_inval_idle;
      always_ff @(posedge clk) begin
        prev_live <= rst_n;
        prev_state <= state;
        prev_begin <= begin_hit;
        prev_end <= end_hit;
        prev_end_ok <= end_hit && s_load_end_ok;
        prev_inval_idle <= s_inval_valid && s_inval_mask[k] && !ctx_busy[k];
      end

      a_to_loading :
      assert property (prev_live && state == `ISK_CTX_LOADING && prev_state != `ISK_CTX_LOADING |->
          prev_begin);
      a_to_valid :
      assert property (prev_live && state == `ISK_CTX_VALID && prev_state != `ISK_CTX_VALID |->
          prev_end_ok);
      a_leave_loading :
      assert property (prev_live && state != `ISK_CTX_LOADING && prev_state == `ISK_CTX_LOADING |->
          prev_end);
      a_inval_idle :
      assert property (prev_live && state == `ISK_CTX_INVALID && prev_state == `ISK_CTX_VALID |->
          prev_end || prev_inval_idle);
    end
  endgenerate

  // Cover an invalidation of a context in use
  cov_inval_busy :
  cover property (s_inval_valid && |(s_inval_mask & ctx_busy));

endmodule

bind isk_ctx isk_ctx_chk u_ctx_chk (.*);
