// Key store checker
`include "isk_defs.vh"

module isk_key_chk (
    input logic clk,
    input logic rst_n,
    input logic [`ISK_KEY_W-1:0] s_key_data,
    input logic s_key_last,
    input logic s_key_valid,
    input logic s_key_ready,
    input logic zeroize,
    input logic key_busy,
    input logic [`ISK_KEY_SLOTS-1:0] key_valid,
    input logic s_uop_valid,
    input logic s_uop_ready,
    input logic [`ISK_SLOT_W-1:0] s_uop_slot,
    input logic [`ISK_NW_W-1:0] s_uop_nw,
    input logic [`ISK_UOP_OP_W-1:0] s_uop_op,
    input logic [`ISK_REG_IDX_W-1:0] s_uop_dst,
    input logic [`ISK_REG_IDX_W-1:0] s_uop_srca,
    input logic [`ISK_UOP_IMM_W-1:0] s_uop_imm,
    input logic m_rd_valid,
    input logic m_rd_ready,
    input logic [`ISK_SLOT_W-1:0] m_rd_slot,
    input logic [`ISK_REG_IDX_W-1:0] m_rd_reg,
    input logic [`ISK_BEAT_IDX_W-1:0] m_rd_beat,
    input logic m_rd_final,
    input logic m_wr_valid,
    input logic m_wr_ready,
    input logic [`ISK_SLOT_W-1:0] m_wr_slot,
    input logic [`ISK_REG_IDX_W-1:0] m_wr_reg,
    input logic [`ISK_BEAT_IDX_W-1:0] m_wr_beat,
    input logic [`ISK_BEAT_W-1:0] m_wr_data,
    input logic m_wr_final,
    input logic m_done_valid,
    input logic [`ISK_SLOT_W-1:0] m_done_slot
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  wire uop_fire = s_uop_valid && s_uop_ready;

  // Hold key words and micro-ops until taken
  a_key_hold :
  assert property (s_key_valid && !s_key_ready |=> s_key_valid && $stable({s_key_data, s_key_last}));
  a_uop_hold :
  assert property (s_uop_valid && !s_uop_ready |=> s_uop_valid && $stable(
      {s_uop_slot, s_uop_nw, s_uop_op, s_uop_dst, s_uop_srca, s_uop_imm}
  ));

  // Hold operand memory requests until taken
  a_rd_hold :
  assert property (m_rd_valid && !m_rd_ready |=> m_rd_valid && $stable(
      {m_rd_slot, m_rd_reg, m_rd_beat, m_rd_final}
  ));
  a_wr_hold :
  assert property (m_wr_valid && !m_wr_ready |=> m_wr_valid && $stable(
      {m_wr_slot, m_wr_reg, m_wr_beat, m_wr_data, m_wr_final}
  ));

  // Refuse key words in reset and while the walker runs
  a_key_ready_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> !s_key_ready);
  a_key_ready_walk :
  assert property (key_busy |-> !s_key_ready);
  a_busy_after_reset :
  assert property (@(posedge clk) $rose(rst_n) |-> key_busy && key_valid == '0);
  a_zeroize_clears :
  assert property (zeroize |=> key_busy && key_valid == '0);

  // Set no valid bit before the walker has ended
  a_busy_empty :
  assert property (key_busy |-> key_valid == '0);

  // Keep the write data at zero while no write is offered
  a_wr_data_quiet :
  assert property (!m_wr_valid |-> m_wr_data == '0);

  // Serve one micro-op at a time and report it exactly once
  logic open_reg;
  logic [`ISK_SLOT_W-1:0] open_slot_reg;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_reg <= 1'b0;
    end else if (uop_fire) begin
      open_reg <= 1'b1;
      open_slot_reg <= s_uop_slot;
    end else if (m_done_valid) begin
      open_reg <= 1'b0;
    end
  end

  a_one_at_a_time :
  assert property (uop_fire |-> !open_reg || m_done_valid);
  a_done_matches :
  assert property (m_done_valid |-> open_reg && m_done_slot == open_slot_reg);
  a_no_request_idle :
  assert property (m_rd_valid || m_wr_valid |-> open_reg);

  // Cover a zeroize inside a key message and a full key store
  logic message_reg;
  always_ff @(posedge clk) begin
    if (!rst_n || zeroize) message_reg <= 1'b0;
    else if (s_key_valid && s_key_ready) message_reg <= !s_key_last;
  end

  cov_zeroize_mid_message :
  cover property (zeroize && message_reg);
  cov_key_slots_full :
  cover property (&key_valid);

endmodule

bind isk_key isk_key_chk u_key_chk (.*);
