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

  // Six phases of two multiplications each and two results waiting, and per long context two
  // queued, one running and one done waiting, per lane
  a_flight_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(flight_reg) <= LANES * 22)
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
    .s_uop_valid   (s_uop_valid && !s_uop_long),
    .s_uop_ready   (s_uop_ready),
    .accept_taken  (u_phase.nxt_valid_reg[pick_phase]),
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
    .rsp_expected  (rsp_valid || long_rsp_expected),
    .m_wr_valid    (ec_wr_valid),
    .m_wr_ready    (ec_wr_ready),
    .m_wr_slot     (ec_wr_slot),
    .m_wr_reg      (ec_wr_reg),
    .m_wr_beat     (ec_wr_beat),
    .m_wr_data     (ec_wr_data),
    .m_wr_final    (ec_wr_final),
    .m_done_valid  (ec_done_valid),
    .dec_phase     (u_phase.dec_phase_reg),
    .lane_empty    (lane_empty),
    .step_issue    (issue_run || issue_start),
    .step_start    (issue_start),
    .step_credit   (credit_take),
    .credit_ok     (credit_ok),
    .load_fill     (u_phase.lq_fill_reg)
);

// Long context checker
module isk_mmul_lctx_chk (
    input logic clk,
    input logic rst_n,
    input logic s_valid,
    input logic s_ready,
    input logic [1:0] queue_fill_reg,
    input logic queue_pop,
    input logic done_valid,
    input logic product_busy,
    input logic step_req,
    input logic step_grant,
    input logic st_en,
    input logic st_we,
    input logic m_rd_valid,
    input logic m_rd_ready,
    input logic m_wr_valid,
    input logic m_wr_ready,
    input logic [`ISK_UOP_OP_W-1:0] cur_op_reg,
    input logic cur_imm_reg
);

  // Ready falls only in a cycle that takes a micro-op
  a_ready_fall :
  assert property (@(posedge clk) disable iff (!rst_n) s_ready && !s_valid |=> s_ready)
  else $error("long ready fell without a micro-op taken");

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queue_fill_reg <= 2)
  else $error("long queue overflow");

  // A grant only answers a request
  a_grant_req :
  assert property (@(posedge clk) disable iff (!rst_n) step_grant |-> step_req)
  else $error("long step granted without a request");

  // One micro-op, and so one product, at a time: taken only by an idle engine, done once
  int running;
  always_ff @(posedge clk) begin
    if (!rst_n) running <= 0;
    else running <= running + int'(queue_pop) - int'(done_valid);
  end

  a_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) running >= 0 && running <= 1)
  else $error("long context runs more than one micro-op");

  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> running == 1)
  else $error("long done without a micro-op running");

  a_product_alone :
  assert property (@(posedge clk) disable iff (!rst_n) product_busy |-> running == 1)
  else $error("long product outside a running micro-op");

  // Steps read the store, so a product never writes it
  a_product_no_write :
  assert property (@(posedge clk) disable iff (!rst_n) product_busy |-> !(st_en && st_we))
  else $error("store written while a product steps");

  // Cover each long micro-op run to its done, and each switch of one
  cov_long_uop_lbind :
  cover property (@(posedge clk) disable iff (!rst_n) done_valid && cur_op_reg == `ISK_UOP_LBIND);
  cov_long_uop_lbind_whole :
  cover property (@(posedge clk) disable iff (!rst_n)
      done_valid && cur_op_reg == `ISK_UOP_LBIND && cur_imm_reg);
  cov_long_uop_lmul :
  cover property (@(posedge clk) disable iff (!rst_n) done_valid && cur_op_reg == `ISK_UOP_LMUL);
  cov_long_uop_lmul_one :
  cover property (@(posedge clk) disable iff (!rst_n)
      done_valid && cur_op_reg == `ISK_UOP_LMUL && cur_imm_reg);
  cov_long_uop_lrmod :
  cover property (@(posedge clk) disable iff (!rst_n) done_valid && cur_op_reg == `ISK_UOP_LRMOD);
  cov_long_uop_ldbl :
  cover property (@(posedge clk) disable iff (!rst_n) done_valid && cur_op_reg == `ISK_UOP_LDBL);
  cov_long_uop_lcopy :
  cover property (@(posedge clk) disable iff (!rst_n) done_valid && cur_op_reg == `ISK_UOP_LCOPY);
  cov_long_uop_lcmp :
  cover property (@(posedge clk) disable iff (!rst_n) done_valid && cur_op_reg == `ISK_UOP_LCMP);
  cov_long_uop_lmvi :
  cover property (@(posedge clk) disable iff (!rst_n) done_valid && cur_op_reg == `ISK_UOP_LMVI);
  cov_long_uop_lmvi_check :
  cover property (@(posedge clk) disable iff (!rst_n)
      done_valid && cur_op_reg == `ISK_UOP_LMVI && cur_imm_reg);
  cov_long_uop_lmvo :
  cover property (@(posedge clk) disable iff (!rst_n) done_valid && cur_op_reg == `ISK_UOP_LMVO);

endmodule

bind isk_mmul_lctx isk_mmul_lctx_chk u_lctx_chk (.*);

// Long mode checker of a lane
module isk_mmul_long_chk (
    input logic clk,
    input logic rst_n,
    input logic s_valid,
    input logic [1:0] long_ready,
    input logic s_lctx,
    input logic done_valid,
    input logic done_ready,
    input logic [1:0] ctx_done,
    input logic [1:0] pend_reg,
    input logic m_rd_valid,
    input logic m_rd_ready,
    input logic m_wr_valid,
    input logic m_wr_ready,
    input logic [1:0] st_en,
    input logic [1:0] ctx_whole,
    input logic [1:0] ctx_busy
);

  // A context's done never lands on one still waiting for the port
  a_done_pending :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_done[0] |-> !pend_reg[0] ||
      done_valid && done_ready && !pend_reg[0])
  else $error("long context 0 done lost");

  a_done_pending1 :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_done[1] |-> !pend_reg[1] ||
      done_valid && done_ready && pend_reg == 2'b10)
  else $error("long context 1 done lost");

  // Long context 1 stays idle while long context 0 holds the whole store, which an LBIND of
  // long context 1 replaces
  a_whole_alone :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_whole[0] |-> !st_en[1])
  else $error("long context 1 uses the store bound whole to context 0");

  // A long done waits a bounded time for the port
  a_done_wait :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> ##[0:16] done_ready)
  else $error("long done starved at the done port");

  // Cover both long contexts of the lane in a product at once
  cov_long_both_contexts :
  cover property (@(posedge clk) disable iff (!rst_n) &ctx_busy);

endmodule

bind isk_mmul_long isk_mmul_long_chk u_long_chk (.*);

// Turn sharing between elliptic-curve phases and long steps
module isk_mmul_share_chk #(
    parameter int PHASES = 6
) (
    input logic clk,
    input logic rst_n,
    input logic long_grant,
    input logic issue_run,
    input logic issue_start,
    input logic long_hold,
    input logic long_step_req,
    input logic s_uop_valid,
    input logic s_uop_long,
    input logic s_uop_ready,
    input logic m_done_valid,
    input logic ec_done_valid,
    input logic long_done_valid
);

  // A long step takes only a turn that no phase uses, so no phase waits for one
  a_turn_free :
  assert property (@(posedge clk) disable iff (!rst_n) long_grant |-> !issue_run && !issue_start)
  else $error("long step took a phase's turn");

  // A waiting long product gets a turn within a bounded wait, once phases 4 and 5 drain
  a_long_turn :
  assert property (@(posedge clk) disable iff (!rst_n) long_step_req |-> ##[0:4096] long_grant)
  else $error("long steps starved");

  // Cover a long product that waits while the phases take the turns left to it
  cov_long_wait_phase :
  cover property (@(posedge clk) disable iff (!rst_n)
      long_hold && long_step_req && (issue_run || issue_start));

  // Done port: exactly one done per cycle, nothing lost in the merge
  a_done_merge :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_done_valid == (ec_done_valid || long_done_valid))
  else $error("done merge lost a done");

endmodule

bind isk_mmul_lane isk_mmul_share_chk #(.PHASES(PHASES)) u_share_chk (.*);
