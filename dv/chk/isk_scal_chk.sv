// Scalar unit checker
`include "isk_defs.vh"

module isk_scal_chk (
    input logic clk,
    input logic rst_n,
    input logic s_uop_valid,
    input logic s_uop_ready,
    input logic m_rd_valid,
    input logic m_rd_ready,
    input logic [3:0] m_rd_slot,
    input logic [4:0] m_rd_reg,
    input logic [1:0] m_rd_beat,
    input logic m_wr_valid,
    input logic m_wr_ready,
    input logic [3:0] m_wr_slot,
    input logic [4:0] m_wr_reg,
    input logic [1:0] m_wr_beat,
    input logic [255:0] m_wr_data,
    input logic m_done_valid,
    input logic m_done_idx_we,
    input logic [7:0] m_done_fmask
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Hold requests until taken
  a_rd_hold :
  assert property (m_rd_valid && !m_rd_ready |=> m_rd_valid && $stable(
      {m_rd_slot, m_rd_reg, m_rd_beat}
  ));
  a_wr_hold :
  assert property (m_wr_valid && !m_wr_ready |=> m_wr_valid && $stable(
      {m_wr_slot, m_wr_reg, m_wr_beat, m_wr_data}
  ));

  // Digit replies carry the digit flags and the index
  a_digit_reply :
  assert property (m_done_valid && m_done_idx_we |-> m_done_fmask == 8'h70);
  a_other_reply :
  assert property (m_done_valid && !m_done_idx_we |-> m_done_fmask == 8'h00);

  // Queue bounds
  a_opq_bound :
  assert property (isk_scal.opq_count_reg <= 3'd4);
  a_ndq_bound :
  assert property (isk_scal.ndq_count_reg <= 2'd2);

  // The recoder never writes past its stream
  a_recode_word :
  assert property (isk_scal.u_recode.wbuf_valid_reg |-> isk_scal.u_recode.word_reg <= 4'd9 ||
      isk_scal.u_recode.word_reg == 4'hf);

endmodule

bind isk_scal isk_scal_chk u_scal_chk (.*);
