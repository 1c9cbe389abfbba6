// Scalar unit checker
`include "isk_defs.vh"

module isk_scal_chk (
    input logic clk,
    input logic rst_n,
    input logic s_uop_valid,
    input logic s_uop_ready,
    input logic [3:0] s_uop_slot,
    input logic kill_valid,
    input logic [15:0] kill_mask,
    input logic [`ISK_DONE_PORTS-1:0] s_done_valid,
    input logic [`ISK_DONE_PORTS*4-1:0] s_done_slot,
    input logic [`ISK_DONE_PORTS*`ISK_STATUS_W-1:0] s_done_status,
    input logic s_rng_valid,
    input logic s_rng_ready,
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
    input logic [`ISK_STATUS_W-1:0] m_done_status,
    input logic m_done_idx_we,
    input logic [7:0] m_done_fmask,
    input logic [7:0] m_done_fval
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

  // Digit replies carry the digit flags and the index
  a_digit_reply :
  assert property (m_done_valid && m_done_idx_we |-> m_done_fmask == 8'h70);
  a_other_reply :
  assert property (m_done_valid && !m_done_idx_we |-> m_done_fmask == 8'h00 ||
      (m_done_fmask == 8'h04 && m_done_status == `ISK_ST_OK));

  // No flag value outside the mask, since the sequencer ORs the values of all units finishing together
  a_fval_in_mask :
  assert property (m_done_valid |-> (m_done_fval & ~m_done_fmask) == 8'h00);

  // Queue bounds
  a_opq_bound :
  assert property (isk_scal.opq_count_reg <= 5'd16);
  a_ndq_bound :
  assert property (isk_scal.ndq_count_reg <= 2'd2);

  // The recoder never writes past its stream
  a_recode_word :
  assert property (isk_scal.u_recode.wbuf_valid_reg |-> isk_scal.u_recode.word_reg <= 4'd9 ||
      isk_scal.u_recode.word_reg == 4'hf);

  // No entropy word is taken in reset
  a_rng_reset :
  assert property (disable iff (1'b0) !rst_n |-> !s_rng_ready);

  // One completion per accepted micro-op
  logic [4:0] owed_reg[16];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < 16; s++) owed_reg[s] <= 5'd0;
    end else begin
      for (int s = 0; s < 16; s++) begin
        owed_reg[s] <= owed_reg[s] + 5'((s_uop_valid && s_uop_ready && s_uop_slot == s) ? 1 : 0) -
            5'((m_done_valid && m_done_slot == s) ? 1 : 0);
      end
    end
  end

  a_done_owed :
  assert property (m_done_valid |-> owed_reg[m_done_slot] != 5'd0);

  // A killed slot is owed at most one completion, since its job has one SCAL micro-op in flight
  for (genvar s = 0; s < 16; s++) begin : g_killed
    a_killed_one :
    assert property (isk_scal.job_kill_mask[s] |-> owed_reg[s] <= 5'd1);
  end

  // A failing completion of any unit kills its slot as a ring abort does, and nothing else does
  for (genvar p = 0; p < `ISK_DONE_PORTS; p++) begin : g_done_kill
    a_done_kill :
    assert property (s_done_valid[p] && s_done_status[p*`ISK_STATUS_W+:`ISK_STATUS_W] != `ISK_ST_OK |->
        isk_scal.job_kill_mask[s_done_slot[p*4+:4]]);
  end

  logic [15:0] fail_expect;
  always_comb begin
    fail_expect = kill_valid ? kill_mask : 16'd0;
    for (int p = 0; p < `ISK_DONE_PORTS; p++) begin
      if (s_done_valid[p] && s_done_status[p*`ISK_STATUS_W+:`ISK_STATUS_W] != `ISK_ST_OK) begin
        fail_expect[s_done_slot[p*4+:4]] = 1'b1;
      end
    end
  end

  a_kill_only_failed :
  assert property (isk_scal.job_kill_mask == fail_expect);

  wire unused_chk = s_rng_valid;

endmodule

// Entropy queue: bounded, and words leave in the order they came
module isk_scal_rng_chk (
    input logic clk,
    input logic rst_n,
    input logic [63:0] s_rng_data,
    input logic s_rng_valid,
    input logic s_rng_ready,
    input logic m_valid,
    input logic m_ready,
    input logic [63:0] m_data
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  a_rng_bound :
  assert property (isk_scal_rng.count_reg <= 3'd4);
  a_rng_no_overflow :
  assert property (isk_scal_rng.count_reg == 3'd4 |-> !s_rng_ready);
  a_rng_valid :
  assert property (m_valid == (isk_scal_rng.count_reg != 3'd0));

  logic [63:0] shadow[$];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow.delete();
    end else begin
      if (m_valid && m_ready) begin
        a_rng_order : assert (shadow.size() != 0 && shadow[0] == m_data);
        void'(shadow.pop_front());
      end
      if (s_rng_valid && s_rng_ready) shadow.push_back(s_rng_data);
    end
  end

endmodule

// Entropy engine: its queue and its stream stay in bounds
module isk_scal_ent_chk (
    input logic clk,
    input logic rst_n,
    input logic s_uop_valid,
    input logic s_uop_ready,
    input logic [3:0] s_uop_slot,
    input logic kill_valid,
    input logic [15:0] kill_mask,
    input logic s_rng_valid,
    input logic s_rng_ready,
    input logic m_mod_valid,
    input logic m_rd_valid,
    input logic m_rd_ready,
    input logic [1:0] m_rd_beat,
    input logic m_wr_valid,
    input logic m_wr_ready,
    input logic [1:0] m_wr_beat,
    input logic [255:0] m_wr_data,
    input logic m_st_valid,
    input logic m_st_ready,
    input logic [8:0] m_st_addr,
    input logic [63:0] m_st_data,
    input logic m_init_valid,
    input logic m_init_ready,
    input logic [4:0] m_init_stream,
    input logic [9:0] m_init_left,
    input logic m_done_valid,
    input logic m_done_ready,
    input logic [3:0] m_done_slot,
    input logic [`ISK_STATUS_W-1:0] m_done_status
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Requests of the engine hold until taken
  a_ent_rd_hold :
  assert property (m_rd_valid && !m_rd_ready |=> m_rd_valid && $stable(m_rd_beat));
  a_ent_wr_hold :
  assert property (m_wr_valid && !m_wr_ready |=> m_wr_valid && $stable({m_wr_beat, m_wr_data}));
  a_ent_st_hold :
  assert property (m_st_valid && !m_st_ready |=> m_st_valid && $stable({m_st_addr, m_st_data}));
  a_ent_init_hold :
  assert property (m_init_valid && !m_init_ready |=> m_init_valid && $stable(
      {m_init_stream, m_init_left}
  ));
  a_ent_done_hold :
  assert property (m_done_valid && !m_done_ready |=> m_done_valid && $stable(m_done_slot));

  // One request at a time: entropy, modulus, operand memory or digit store
  wire own_reply = isk_scal_ent.state_reg == 4'd15;
  a_ent_one_request :
  assert property ($onehot0({s_rng_ready, m_mod_valid, m_rd_valid, m_wr_valid, own_reply}));

  // Feed the multiplier only in the multiply state, so that no feed outlives a reset
  a_ent_feed_in_mac :
  assert property (isk_scal_ent.feeding_reg |-> isk_scal_ent.state_reg == 4'd11);

  // The queue has one entry per job slot, so it fills only while an entry answered out of order
  // still waits for its turn at the head
  a_ent_queue_bound :
  assert property (isk_scal_ent.queue_count_reg <= 5'd16);
  a_ent_queue_push :
  assert property (s_uop_valid && isk_scal_ent.queue_answered_reg == 16'd0 |-> s_uop_ready);

  // Kill: a killed operation takes no entropy word and stops waiting for one at once
  a_ent_kill_no_entropy :
  assert property (isk_scal_ent.run_killed_reg |-> !s_rng_ready);
  a_ent_kill_stops :
  assert property (isk_scal_ent.run_killed_reg &&
      (isk_scal_ent.state_reg == 4'd3 || isk_scal_ent.state_reg == 4'd10) |=>
      isk_scal_ent.state_reg == 4'd15 && m_done_status == `ISK_ST_ABORTED);

  // A kill reaches the running operation and every queued entry of its slot
  a_ent_kill_running :
  assert property (isk_scal_ent.run_hit |=> isk_scal_ent.run_killed_reg);
  for (genvar n = 0; n < 16; n++) begin : g_queue_kill
    a_ent_kill_queued :
    assert property (isk_scal_ent.queue_hit[n] && !isk_scal_ent.queue_answered_reg[n] &&
        !(isk_scal_ent.queue_pop && isk_scal_ent.queue_head_reg == n) &&
        !(isk_scal_ent.answer_take && isk_scal_ent.answer_pick == n) |=>
        isk_scal_ent.queue_killed_reg[n]);
  end

  // A killed entry is answered once, with ABORTED, and never starts
  a_ent_kill_answer_once :
  assert property ((isk_scal_ent.queue_killed_reg & isk_scal_ent.queue_answered_reg) == 16'd0);
  a_ent_kill_answer_status :
  assert property (isk_scal_ent.answer_valid |-> m_done_status == `ISK_ST_ABORTED &&
      isk_scal_ent.queue_killed_reg[isk_scal_ent.answer_pick]);
  a_ent_kill_no_start :
  assert property (isk_scal_ent.queue_pop && isk_scal_ent.head_killed |=>
      isk_scal_ent.state_reg == 4'd0 || isk_scal_ent.state_reg == 4'd15);

  // A micro-op accepted in the cycle of its slot's kill is queued as killed
  a_ent_kill_push :
  assert property (s_uop_valid && s_uop_ready && kill_valid && kill_mask[s_uop_slot] |=>
      isk_scal_ent.queue_killed_reg[$past(isk_scal_ent.queue_tail_reg)]);
  // The bit count is loaded with each request, so it is bounded only while the recoder runs
  a_ent_stream_bits :
  assert property (isk_scal_ent.u_regular.state_reg != 3'd0 |->
      isk_scal_ent.u_regular.bits_reg <= 10'd640);
  a_ent_carry_word :
  assert property (isk_scal_ent.state_reg == 4'd12 && isk_scal_ent.nw_reg == 4'd9 |->
      isk_scal_ent.carry_reg == 2'd0);

  // Cover a job left waiting 16 cycles for entropy and a kill while it waits
  logic [4:0] starved_reg;
  always_ff @(posedge clk) begin
    if (!rst_n || !s_rng_ready || s_rng_valid) starved_reg <= 5'd0;
    else if (!starved_reg[4]) starved_reg <= starved_reg + 5'd1;
  end

  cov_rng_paused :
  cover property (starved_reg[4]);
  cov_kill_entropy_wait :
  cover property (s_rng_ready && isk_scal_ent.run_hit);

endmodule

// Blinding multiplier: a product leaves exactly six cycles after its operands
module isk_scal_mul_chk (
    input logic clk,
    input logic rst_n,
    input logic s_valid,
    input logic [63:0] s_a,
    input logic [63:0] s_b,
    input logic m_valid,
    input logic [127:0] m_product
);

  localparam int LATENCY = 6;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Accepted operands and their products, cleared by reset
  logic [LATENCY-1:0] started_reg;
  logic [127:0] expect_reg[LATENCY];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started_reg <= '0;
    end else begin
      started_reg <= {started_reg[LATENCY-2:0], s_valid};
    end
    expect_reg[0] <= {64'd0, s_a} * {64'd0, s_b};
    for (int i = 1; i < LATENCY; i++) expect_reg[i] <= expect_reg[i-1];
  end

  // Nothing is valid after reset that was not started after it
  a_mul_valid :
  assert property (m_valid == started_reg[LATENCY-1]);
  a_mul_product :
  assert property (m_valid |-> m_product == expect_reg[LATENCY-1]);

endmodule

bind isk_scal isk_scal_chk u_scal_chk (.*);
bind isk_scal_rng isk_scal_rng_chk u_rng_chk (.*);
bind isk_scal_ent isk_scal_ent_chk u_ent_chk (.*);
bind isk_scal_mul isk_scal_mul_chk u_mul_chk (.*);

// Long exponent windows: cursor, reads and piece size
module isk_scal_lwin_chk (
    input logic clk,
    input logic rst_n,
    input logic s_valid,
    input logic s_ready,
    input logic m_rd_valid,
    input logic m_rd_ready,
    input logic [4:0] m_rd_reg,
    input logic [1:0] m_rd_beat,
    input logic m_rd_final,
    input logic m_valid,
    input logic m_ready,
    input logic [9:0] m_bits,
    input logic m_zero,
    input logic [2:0] state_reg,
    input logic [4:0] srca_reg,
    input logic three_reg,
    input logic [3:0] slot_reg,
    input logic [3:0] piece_reg,
    input logic [3:0] pieces_reg,
    input logic zero_reg
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Hold the piece until the recoder takes it, and take one request at a time
  a_piece_hold :
  assert property (m_valid && !m_ready |=> m_valid && $stable({m_bits, m_zero}));
  a_one_request :
  assert property (s_valid && s_ready |=> !s_ready);

  // Read only beats 0 and 1 of the eight exponent registers, and only for a piece
  a_read_range :
  assert property (m_rd_valid |-> m_rd_beat < 2'd2 && 5'(m_rd_reg - srca_reg) < 5'd8 &&
      m_rd_final == m_rd_beat[0] && !zero_reg);

  // A piece holds 1 to 128 whole windows; none when the cursor ran out
  a_piece_bits :
  assert property (m_valid |-> m_zero ? m_bits == 0 : (m_bits != 0 && m_bits <= (three_reg ?
      10'd384 : 10'd512) && (three_reg ? m_bits % 3 == 0 : m_bits[1:0] == 2'b00)));

  // The cursor only steps down: after a piece it names the piece below
  a_cursor_step :
  assert property (state_reg == 3'd4 |-> isk_scal_lwin.cursor_reg[slot_reg] ==
      (zero_reg ? 4'd0 : piece_reg));
  a_piece_below_count :
  assert property (state_reg == 3'd4 && !zero_reg |-> piece_reg < pieces_reg ||
      !isk_scal_lwin.first_reg);
  for (genvar s = 0; s < 16; s++) begin : g_cursor
    a_cursor_bound :
    assert property (isk_scal_lwin.cursor_reg[s] <= 4'd11);
    a_length_bound :
    assert property (isk_scal_lwin.len_reg[s] <= 10'd512);
  end

  // Cover an LWIN that hands a piece to the recoder
  cov_long_uop_lwin :
  cover property (m_valid && m_ready);

endmodule

bind isk_scal_lwin isk_scal_lwin_chk u_scal_lwin_chk (.*);

// NEXTD of a job whose digits an LWIN recoded
module isk_scal_long_cov (
    input logic clk,
    input logic rst_n,
    input logic op_pop,
    input logic op_lwin,
    input logic [3:0] op_slot,
    input logic nextd_done,
    input logic [3:0] nextd_slot
);

  // Note for each slot whether its last scalar operation was an LWIN
  logic [15:0] lwin_slot;
  always_ff @(posedge clk) begin
    if (!rst_n) lwin_slot <= '0;
    else if (op_pop) lwin_slot[op_slot] <= op_lwin;
  end

  cov_long_uop_nextd :
  cover property (@(posedge clk) disable iff (!rst_n) nextd_done && lwin_slot[nextd_slot]);

endmodule

bind isk_scal isk_scal_long_cov u_scal_long_cov (
    .clk       (clk),
    .rst_n     (rst_n),
    .op_pop    (opq_pop),
    .op_lwin   (head_lwin),
    .op_slot   (opq_slot_reg[opq_head_reg]),
    .nextd_done(nextd_done_valid && nextd_done_ready),
    .nextd_slot(nextd_done_slot)
);
