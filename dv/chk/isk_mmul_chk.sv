// Multiplier lane checker
module isk_mmul_chk #(
    parameter int SLOT_W     = 4,
    parameter int REG_IDX_W  = 5,
    parameter int BEAT_IDX_W = 2,
    parameter int BEAT_W     = 256,
    parameter int CTX_W      = 4,
    parameter int PHASE_W    = 3,
    parameter int PHASES     = 6
) (
    input logic clk,
    input logic rst_n,

    input logic s_uop_valid,
    input logic s_uop_ready,
    input logic accept_taken,

    input logic             m_mod_valid,
    input logic             m_mod_ready,
    input logic [CTX_W-1:0] m_mod_ctx,
    input logic             m_mod_msel,

    input logic                  m_rd_valid,
    input logic                  m_rd_ready,
    input logic [    SLOT_W-1:0] m_rd_slot,
    input logic [ REG_IDX_W-1:0] m_rd_reg,
    input logic [BEAT_IDX_W-1:0] m_rd_beat,
    input logic                  m_rd_final,
    input logic                  m_rd_rsp_valid,
    input logic                  rsp_expected,

    input logic                  m_wr_valid,
    input logic                  m_wr_ready,
    input logic [    SLOT_W-1:0] m_wr_slot,
    input logic [ REG_IDX_W-1:0] m_wr_reg,
    input logic [BEAT_IDX_W-1:0] m_wr_beat,
    input logic [    BEAT_W-1:0] m_wr_data,
    input logic                  m_wr_final,

    input logic m_done_valid,

    input logic [PHASE_W-1:0] dec_phase,
    input logic               lane_empty,
    input logic               step_issue,
    input logic               step_start,
    input logic               step_credit,
    input logic               credit_ok,
    input logic [        3:0] load_fill
);

  // Hold requests until accepted
  a_rd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rd_valid && !m_rd_ready |=> m_rd_valid && $stable(
      {m_rd_slot, m_rd_reg, m_rd_beat, m_rd_final}
  ))
  else $error("read request changed before its grant");

  a_wr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_wr_valid && !m_wr_ready |=> m_wr_valid &&
      $stable(
      {m_wr_slot, m_wr_reg, m_wr_beat, m_wr_final, m_wr_data}
  ))
  else $error("write request changed before its grant");

  a_mod_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_mod_valid && !m_mod_ready |=> m_mod_valid && $stable(
      {m_mod_ctx, m_mod_msel}
  ))
  else $error("modulus fetch changed before its grant");

  // Read data arrives exactly when expected
  a_rsp_timing :
  assert property (@(posedge clk) disable iff (!rst_n) m_rd_rsp_valid == rsp_expected)
  else $error("read data out of step with the grants");

  // A new multiplication takes a phase whose next buffer is free
  a_phase_owner :
  assert property (@(posedge clk) disable iff (!rst_n) s_uop_valid && s_uop_ready |-> !accept_taken)
  else $error("multiplication given to a phase that already holds one");

  // Phases turn in order
  a_phase_range :
  assert property (@(posedge clk) disable iff (!rst_n) dec_phase < PHASES)
  else $error("phase pointer out of range");

  a_phase_turn :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(lane_empty && !s_uop_valid) && dec_phase != PHASES - 1 |=> dec_phase == $past(
      dec_phase
  ) + 1'b1)
  else $error("phase pointer skipped");

  // An empty lane that takes nothing restarts its phases
  a_phase_restart :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_empty && !s_uop_valid |=> dec_phase == '0)
  else $error("phase pointer kept across an empty lane");

  // A last step needs a free result entry
  a_credit :
  assert property (@(posedge clk) disable iff (!rst_n) step_credit |-> credit_ok && step_issue)
  else $error("last step issued without a result entry");

  a_start_is_issue :
  assert property (@(posedge clk) disable iff (!rst_n) step_start |-> step_issue)
  else $error("start without a step");

  // At most one load queued per phase
  a_load_fill :
  assert property (@(posedge clk) disable iff (!rst_n) load_fill <= PHASES)
  else $error("load queue overflow");

  // Completion no earlier than the final write grant
  int finals_pending;
  always_ff @(posedge clk) begin
    if (!rst_n) finals_pending <= 0;
    else
      finals_pending <= finals_pending + int'(m_wr_valid && m_wr_ready && m_wr_final) -
        int'(m_done_valid);
  end

  a_done_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_done_valid |-> finals_pending + int'(m_wr_valid && m_wr_ready && m_wr_final) > 0)
  else $error("completion before the final write grant");

endmodule

// Multiplier pool checker
module isk_mmul_pool_chk #(
    parameter integer LANES = 4
) (
    input logic clk,
    input logic rst_n,
    input logic issue_take,
    input logic pool_empty,
    input logic [LANES-1:0] m_done_valid,
    input logic [$clog2(LANES * 16 + 1)-1:0] flight_reg,
    input logic [((LANES > 1) ? $clog2(LANES) : 1)-1:0] issue_ptr_reg,
    input logic [LANES-1:0] lane_busy
);

  // Never more completions than multiplications in flight
  a_flight_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      $countones(m_done_valid) <= int'(flight_reg) + int'(issue_take))
  else $error("completion without a multiplication in flight");

  // Six phases of two multiplications each, and two results waiting, per lane
  a_flight_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(flight_reg) <= LANES * 14)
  else $error("more multiplications in flight than the lanes hold");

  // A drained pool starts the next job from lane 0
  a_restart :
  assert property (@(posedge clk) disable iff (!rst_n)
      pool_empty && !issue_take |=> issue_ptr_reg == '0)
  else $error("lane pointer kept across an empty pool");

  // Cover every lane busy at once
  cov_lanes_all_busy :
  cover property (@(posedge clk) disable iff (!rst_n) &lane_busy);

endmodule

bind isk_mmul isk_mmul_pool_chk #(.LANES(LANES)) u_pool_chk (.*);

bind isk_mmul_lane isk_mmul_chk #(
    .SLOT_W    (SLOT_W),
    .REG_IDX_W (REG_IDX_W),
    .BEAT_IDX_W(BEAT_IDX_W),
    .BEAT_W    (WORD_W * CHUNK_WORDS),
    .CTX_W     (CTX_W),
    .PHASE_W   (PHASE_W),
    .PHASES    (PHASES)
) u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_uop_valid   (s_uop_valid),
    .s_uop_ready   (s_uop_ready),
    .accept_taken  (nxt_valid_reg[pick_phase]),
    .m_mod_valid   (m_mod_valid),
    .m_mod_ready   (m_mod_ready),
    .m_mod_ctx     (m_mod_ctx),
    .m_mod_msel    (m_mod_msel),
    .m_rd_valid    (m_rd_valid),
    .m_rd_ready    (m_rd_ready),
    .m_rd_slot     (m_rd_slot),
    .m_rd_reg      (m_rd_reg),
    .m_rd_beat     (m_rd_beat),
    .m_rd_final    (m_rd_final),
    .m_rd_rsp_valid(m_rd_rsp_valid),
    .rsp_expected  (rsp_valid),
    .m_wr_valid    (m_wr_valid),
    .m_wr_ready    (m_wr_ready),
    .m_wr_slot     (m_wr_slot),
    .m_wr_reg      (m_wr_reg),
    .m_wr_beat     (m_wr_beat),
    .m_wr_data     (m_wr_data),
    .m_wr_final    (m_wr_final),
    .m_done_valid  (m_done_valid),
    .dec_phase     (dec_phase_reg),
    .lane_empty    (lane_empty),
    .step_issue    (issue_run || issue_start),
    .step_start    (issue_start),
    .step_credit   (credit_take),
    .credit_ok     (credit_ok),
    .load_fill     (lq_fill_reg)
);
