// SHA-512 unit checker
`include "isk_defs.vh"

module isk_sha_chk (
    input logic clk,
    input logic rst_n,
    input logic s_uop_valid,
    input logic s_uop_ready,
    input logic [3:0] s_uop_slot,
    input logic m_msg_valid,
    input logic m_msg_ready,
    input logic [3:0] m_msg_slot,
    input logic [1:0] m_msg_opnd,
    input logic s_msg_valid,
    input logic s_msg_ready,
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
    input logic [3:0] m_done_slot,
    input logic queue_pop,
    input logic [3:0] head_slot,
    input logic [3:0] run_slot,
    input logic idle,
    input logic [511:0] digest,
    input logic [1023:0] block,
    input logic [63:0] work[8],
    input logic [63:0] window[16],
    input logic [7*64-1:0] round_temps,
    input logic [16:0] pack_length,
    input logic [5*128+16:0] poly_state,
    input logic [255:0] beat
);

  localparam int SLOTS = `ISK_SLOTS;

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
  a_msg_hold :
  assert property (m_msg_valid && !m_msg_ready |=> m_msg_valid && $stable(
      {m_msg_slot, m_msg_opnd}
  ));

  // Issue stays open and known
  a_uop_ready_known :
  assert property (!$isunknown(s_uop_ready));

  // Read, write, stream and request only for the HASH being served
  a_rd_own :
  assert property (m_rd_valid |-> !idle && m_rd_slot == run_slot);
  a_wr_own :
  assert property (m_wr_valid |-> !idle && m_wr_slot == run_slot);
  a_msg_own :
  assert property (m_msg_valid |-> !idle && m_msg_slot == run_slot);
  a_stream_busy :
  assert property (s_msg_ready |-> !idle);
  a_done_own :
  assert property (m_done_valid |-> !idle && m_done_slot == run_slot);

  // Hold nothing of a finished HASH: the whole datapath is zero whenever the unit is idle
  wire [63:0] work_or = work[0] | work[1] | work[2] | work[3] | work[4] | work[5] | work[6] | work[7];
  logic [63:0] window_or;
  always_comb begin
    window_or = '0;
    for (int i = 0; i < 16; i++) window_or |= window[i];
  end

  a_clear_idle :
  assert property (idle |-> digest == '0 && block == '0 && work_or == '0 && window_or == '0 &&
      round_temps == '0 && pack_length == '0 && poly_state == '0 && beat == '0);
  a_write_zero :
  assert property (!m_wr_valid |-> m_wr_data == '0);

  // Track waiting HASHes by slot: one per slot, served oldest first, each passed by fewer than 16
  logic [SLOTS-1:0] waiting;
  logic [3:0] ahead[SLOTS];
  logic [4:0] passed[SLOTS];
  logic [4:0] waiting_count;
  wire push = s_uop_valid && s_uop_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting <= '0;
      waiting_count <= '0;
      for (int s = 0; s < SLOTS; s++) begin
        ahead[s]  <= '0;
        passed[s] <= '0;
      end
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (queue_pop && waiting[s] && s != int'(head_slot)) begin
          ahead[s]  <= ahead[s] - 4'd1;
          passed[s] <= passed[s] + 5'd1;
        end
      end
      if (queue_pop) waiting[head_slot] <= 1'b0;
      if (push) begin
        waiting[s_uop_slot] <= 1'b1;
        ahead[s_uop_slot]   <= 4'(waiting_count - 5'(queue_pop));
        passed[s_uop_slot]  <= '0;
      end
      waiting_count <= waiting_count + 5'(push) - 5'(queue_pop);
    end
  end

  a_push_new_slot :
  assert property (push |-> !waiting[s_uop_slot] && (idle || s_uop_slot != run_slot));
  a_pop_oldest :
  assert property (queue_pop |-> waiting[head_slot] && ahead[head_slot] == 4'd0);
  a_pop_waiting :
  assert property (waiting_count != 0 && idle |-> queue_pop);

  genvar g;
  generate
    for (g = 0; g < SLOTS; g++) begin : g_slot
      a_bounded_grant :
      assert property (waiting[g] |-> passed[g] < 5'd16);
    end
  endgenerate

endmodule

bind isk_sha isk_sha_chk u_sha_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_uop_valid(s_uop_valid),
    .s_uop_ready(s_uop_ready),
    .s_uop_slot(s_uop_slot),
    .m_msg_valid(m_msg_valid),
    .m_msg_ready(m_msg_ready),
    .m_msg_slot(m_msg_slot),
    .m_msg_opnd(m_msg_opnd),
    .s_msg_valid(s_msg_valid),
    .s_msg_ready(s_msg_ready),
    .m_rd_valid(m_rd_valid),
    .m_rd_ready(m_rd_ready),
    .m_rd_slot(m_rd_slot),
    .m_rd_reg(m_rd_reg),
    .m_rd_beat(m_rd_beat),
    .m_rd_final(m_rd_final),
    .m_wr_valid(m_wr_valid),
    .m_wr_ready(m_wr_ready),
    .m_wr_slot(m_wr_slot),
    .m_wr_reg(m_wr_reg),
    .m_wr_beat(m_wr_beat),
    .m_wr_data(m_wr_data),
    .m_wr_final(m_wr_final),
    .m_done_valid(m_done_valid),
    .m_done_slot(m_done_slot),
    .queue_pop(queue_pop),
    .head_slot(queue_slot_reg[queue_head_reg]),
    .run_slot(slot_reg),
    .idle(state_reg == 4'd0),
    .digest(digest),
    .block(block_data),
    .work(u_round.work_reg),
    .window(u_round.window_reg),
    .round_temps({
      u_round.partial_reg,
      u_round.constant_reg,
      u_round.schedule_reg,
      u_round.a_sum_reg,
      u_round.a_carry_reg,
      u_round.e_sum_reg,
      u_round.e_carry_reg
    }),
    .pack_length(u_pack.length_reg),
    .poly_state({
      u_poly.key_reg, u_poly.acc_reg, u_poly.operand_reg, u_poly.collect_reg, tag, u_poly.length_reg
    }),
    .beat(data_reg)
);
