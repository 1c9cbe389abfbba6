// Context preparation checker
`include "isk_defs.vh"

module isk_pre_chk (
    input logic clk,
    input logic rst_n,
    input logic s_uop_valid,
    input logic s_uop_ready,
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
    input logic m_wr_final,
    input logic m_done_valid,
    input logic [4:0] m_done_status,
    input logic [7:0] m_done_fmask,
    input logic [7:0] m_done_fval,
    input logic m_mod_wr_valid,
    input logic [9:0] m_mod_wr_bitlen,
    input logic [4:0] state_reg,
    input logic long_reg,
    input logic [4:0] srca_reg,
    input logic [1:0] lwr_beat_reg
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

  // One request at a time: not ready while busy
  a_busy :
  assert property (s_uop_valid && s_uop_ready |=> !s_uop_ready);
  a_done_idle :
  assert property (m_done_valid |-> !m_rd_valid && !m_wr_valid);

  // Table entries only for moduli in range
  a_table_range :
  assert property (m_mod_wr_valid |-> m_mod_wr_bitlen >= 10'd160 && m_mod_wr_bitlen <= 10'd522);

  // Long check reads words 0 to 7 of its eight registers only
  a_long_read :
  assert property (m_rd_valid && long_reg |-> m_rd_beat < 2'd2 &&
      5'(m_rd_reg - srca_reg) < 5'd8 && m_rd_final == m_rd_beat[0]);

  // Long check writes beats 0, 1, 2 in order, the last one final
  a_long_write :
  assert property (m_wr_valid && long_reg |-> m_wr_beat == lwr_beat_reg &&
      m_wr_final == (m_wr_beat == 2'd2) && (m_wr_beat == 2'd0 || m_wr_data == '0));

  // Flags only on a long check that passed, within ZERO and CARRY
  a_long_flags :
  assert property (m_done_valid && m_done_fmask != 0 |-> long_reg && m_done_status == 0 &&
      m_done_fmask == 8'h84 && (m_done_fval & ~m_done_fmask) == 0);
  a_long_carry_zero :
  assert property (m_done_valid && m_done_fval[7] |-> m_done_fval[2]);

  // A rejected modulus writes nothing in its last two cycles, counted from reset
  logic [1:0] wr_seen_reg;
  always_ff @(posedge clk) begin
    if (!rst_n) wr_seen_reg <= '0;
    else wr_seen_reg <= {wr_seen_reg[0], m_wr_valid};
  end

  a_modulus_no_write :
  assert property (m_done_valid && m_done_status == 5'd16 |-> long_reg && wr_seen_reg == 2'b00);

  // Cover a long check run to its done
  cov_long_uop_lchk :
  cover property (m_done_valid && long_reg);

endmodule

bind isk_pre isk_pre_chk u_pre_chk (.*);
