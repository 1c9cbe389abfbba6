// Ring scheduler checker
`include "isk_defs.vh"

module isk_ring_chk #(
    parameter int RINGS  = `ISK_RINGS,
    parameter int SLOTS  = `ISK_SLOTS,
    parameter int RING_W = `ISK_RING_W,
    parameter int SLOT_W = `ISK_SLOT_W
) (
    input logic clk,
    input logic rst_n,
    input logic [RINGS*`ISK_RING_IDX_W-1:0] cfg_size,
    input logic [RINGS-1:0] ctl_idx_clear,
    input logic [RINGS-1:0] ctl_enable_clr,
    input logic [RINGS-1:0] ctl_abort,
    input logic [RINGS*`ISK_RING_IDX_W-1:0] sts_fetch,
    input logic [RINGS*`ISK_RING_IDX_W-1:0] sts_comp,
    input logic [RINGS*2-1:0] sts_state,
    input logic [RINGS*5-1:0] sts_inflight,
    input logic m_fetch_valid,
    input logic m_fetch_ready,
    input logic [SLOT_W-1:0] m_fetch_slot,
    input logic [`ISK_AXI_ADDR_W-1:0] m_fetch_addr,
    input logic s_desc_done_valid,
    input logic [SLOT_W-1:0] s_desc_done_slot,
    input logic s_desc_done_error,
    input logic m_start_valid,
    input logic m_start_ready,
    input logic [SLOT_W-1:0] m_start_slot,
    input logic [RING_W-1:0] m_start_ring,
    input logic [`ISK_OPC_W-1:0] m_start_opcode,
    input logic s_job_done_valid,
    input logic [SLOT_W-1:0] s_job_done_slot,
    input logic m_kill_valid,
    input logic [SLOTS-1:0] m_kill_mask,
    input logic m_cpl_valid,
    input logic m_cpl_ready,
    input logic [RING_W-1:0] m_cpl_ring,
    input logic [`ISK_AXI_ADDR_W-1:0] m_cpl_addr,
    input logic [`ISK_CPL_W-1:0] m_cpl_data,
    input logic s_cpl_done_valid,
    input logic [RING_W-1:0] s_cpl_done_ring,
    input logic [RINGS-1:0] cfg_level,
    input logic [RINGS-1:0] fetch_eligible,
    input logic [SLOTS-1:0] slot_busy_reg,
    input logic [RINGS-1:0] ring_long,
    input logic [`ISK_LONG_LIMIT_W-1:0] long_limit,
    input logic [SLOT_W:0] long_used,
    input logic fetch_grant,
    input logic [RING_W-1:0] fetch_ring,
    input logic [SLOT_W-1:0] free_slot,
    input logic [RINGS*`ISK_RING_IDX_W-1:0] cfg_prod,
    input logic [`ISK_RING_IDX_W-1:0] issue_reg[RINGS],
    input logic [1:0] state_reg[RINGS]
);

  localparam int IDX_W = `ISK_RING_IDX_W;

  wire fetch_fire = m_fetch_valid && m_fetch_ready;
  wire start_fire = m_start_valid && m_start_ready;
  wire cpl_fire = m_cpl_valid && m_cpl_ready;

  // Track slots and records
  logic [SLOTS-1:0] reading;
  logic [SLOTS-1:0] readable;
  logic [SLOTS-1:0] running;
  logic [RINGS-1:0] writing;
  logic [IDX_W-1:0] expect_index[RINGS];
  logic [IDX_W-1:0] fetch_last[RINGS];
  logic [RINGS-1:0] clear_last;
  int unsigned accepted[RINGS];
  int unsigned recorded[RINGS];

  function automatic logic [IDX_W-1:0] advance(logic [IDX_W-1:0] index, logic [IDX_W-1:0] size);
    if ({1'b0, index[IDX_W-2:0]} == size - 1'b1) return {~index[IDX_W-1], {(IDX_W - 1) {1'b0}}};
    return index + 1'b1;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reading  <= '0;
      readable <= '0;
      running  <= '0;
      writing  <= '0;
      for (int r = 0; r < RINGS; r++) begin
        expect_index[r] <= '0;
        fetch_last[r]   <= '0;
        accepted[r]     <= 0;
        recorded[r]     <= 0;
      end
      clear_last <= '0;
    end else begin
      if (s_desc_done_valid) begin
        reading[s_desc_done_slot]  <= 1'b0;
        readable[s_desc_done_slot] <= !s_desc_done_error;
      end
      if (fetch_fire) begin
        reading[m_fetch_slot]  <= 1'b1;
        readable[m_fetch_slot] <= 1'b0;
      end
      if (s_job_done_valid) running[s_job_done_slot] <= 1'b0;
      if (start_fire) running[m_start_slot] <= 1'b1;
      clear_last <= ctl_idx_clear;
      for (int r = 0; r < RINGS; r++) begin
        fetch_last[r] <= sts_fetch[r*IDX_W+:IDX_W];
        if (ctl_idx_clear[r]) begin
          expect_index[r] <= '0;
        end else if (cpl_fire && m_cpl_ring == RING_W'(r)) begin
          expect_index[r] <= advance(expect_index[r], cfg_size[r*IDX_W+:IDX_W]);
        end
        if (!clear_last[r] && sts_fetch[r*IDX_W+:IDX_W] != fetch_last[r]) begin
          accepted[r] <= accepted[r] + 1;
        end
        if (cpl_fire && m_cpl_ring == RING_W'(r)) begin
          recorded[r] <= recorded[r] + 1;
          writing[r]  <= 1'b1;
        end else if (s_cpl_done_valid && s_cpl_done_ring == RING_W'(r)) begin
          writing[r] <= 1'b0;
        end
      end
    end
  end

  // Hold requests until taken
  a_fetch_hold :
  assert property (@(posedge clk) disable iff (!rst_n) m_fetch_valid && !m_fetch_ready |=>
      m_fetch_valid && $stable(
      m_fetch_slot
  ) && $stable(
      m_fetch_addr
  ));
  a_start_hold :
  assert property (@(posedge clk) disable iff (!rst_n) m_start_valid && !m_start_ready |=>
      m_start_valid && $stable(
      m_start_slot
  ) && $stable(
      m_start_ring
  ) && $stable(
      m_start_opcode
  ));
  a_cpl_hold :
  assert property (@(posedge clk) disable iff (!rst_n) m_cpl_valid && !m_cpl_ready |=>
      m_cpl_valid && $stable(
      m_cpl_ring
  ) && $stable(
      m_cpl_addr
  ) && $stable(
      m_cpl_data
  ));

  // Keep slots exclusive
  a_fetch_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_fire |->
      !reading[m_fetch_slot] && !running[m_fetch_slot]);
  a_start_slot_read :
  assert property (@(posedge clk) disable iff (!rst_n) start_fire |->
      readable[m_start_slot] && !running[m_start_slot] && !reading[m_start_slot]);
  a_status_width :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_fire |->
      m_cpl_data[`ISK_CPL_STATUS] < 8'(1 << `ISK_STATUS_W));
  a_kill_mask :
  assert property (@(posedge clk) disable iff (!rst_n) m_kill_valid == (m_kill_mask != '0));

  // Write records in order, once each
  for (genvar gr = 0; gr < RINGS; gr++) begin : g_ring
    a_record_order :
    assert property (@(posedge clk) disable iff (!rst_n) cpl_fire && m_cpl_ring == RING_W'(gr) |->
        m_cpl_data[`ISK_CPL_INDEX] == 16'(expect_index[gr]));
    a_record_accepted :
    assert property (@(posedge clk) disable iff (!rst_n) cpl_fire && m_cpl_ring == RING_W'(gr) |->
        recorded[gr] < accepted[gr]);
    a_record_single :
    assert property (@(posedge clk) disable iff (!rst_n) cpl_fire && m_cpl_ring == RING_W'(gr) |->
        !writing[gr]);
    a_comp_follows :
    assert property (@(posedge clk) disable iff (!rst_n)
        !writing[gr] && !m_cpl_valid |-> sts_comp[gr*IDX_W+:IDX_W] == expect_index[gr] ||
        clear_last[gr]);
    a_state_legal :
    assert property (@(posedge clk) disable iff (!rst_n) sts_state[gr*2+:2] != 2'd3);
    a_inflight_bound :
    assert property (@(posedge clk) disable iff (!rst_n) sts_inflight[gr*5+:5] <= 5'(SLOTS));

    // Accept at the grant, stop granting at the edge that takes a stop, clear only an idle ring
    a_fetch_at_grant :
    assert property (@(posedge clk) disable iff (!rst_n)
        fetch_grant && fetch_ring == RING_W'(gr) |=> sts_fetch[gr*IDX_W+:IDX_W] == advance(
        $past(sts_fetch[gr*IDX_W+:IDX_W]), $past(cfg_size[gr*IDX_W+:IDX_W])
    ));
    a_stop_no_grant :
    assert property (@(posedge clk) disable iff (!rst_n) ctl_enable_clr[gr] || ctl_abort[gr] |=>
        !(fetch_grant && fetch_ring == RING_W'(gr)));
    a_clear_idle :
    assert property (@(posedge clk) disable iff (!rst_n) ctl_idx_clear[gr] |->
        sts_state[gr*2+:2] == 2'd0 && sts_inflight[gr*5+:5] == 5'd0);
  end

  // Mark each slot taken by a long ring at its grant
  logic [SLOTS-1:0] long_slot;
  logic live_q;
  wire long_grant = fetch_grant && ring_long[fetch_ring];
  wire [SLOTS-1:0] held_long = long_slot & slot_busy_reg;

  always_ff @(posedge clk) begin
    live_q <= rst_n;
    if (!rst_n) begin
      long_slot <= '0;
    end else if (fetch_grant) begin
      long_slot[free_slot] <= ring_long[fetch_ring];
    end
  end

  // Count each held long slot once, from its grant until it is freed
  a_long_used_held :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(long_used) == $countones(held_long));
  a_long_used_step :
  assert property (@(posedge clk) disable iff (!rst_n) live_q |->
      32'(long_used) == 32'($past(long_used)) + 32'($past(long_grant)) -
      $countones($past(held_long) & ~slot_busy_reg));
  a_long_grant_free :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_grant |-> !slot_busy_reg[free_slot]);

  // Grant a long ring only below the limit, so no fetch takes the count past it
  a_long_limit_grant :
  assert property (@(posedge clk) disable iff (!rst_n) long_grant |->
      32'(long_used) < 32'(long_limit));
  a_long_used_rise :
  assert property (@(posedge clk) disable iff (!rst_n) live_q && long_used > $past(long_used) |->
      32'(long_used) <= 32'($past(long_limit)) && long_used == $past(long_used) + 1'b1);
  a_long_used_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(long_used) <= SLOTS);

  // Cover the limit reached, lowered below use, and short rings fetching past it
  cov_long_at_limit :
  cover property (@(posedge clk) disable iff (!rst_n)
      long_limit != 0 && 32'(long_used) == 32'(long_limit));
  cov_long_over_limit :
  cover property (@(posedge clk) disable iff (!rst_n) 32'(long_used) > 32'(long_limit));
  cov_short_fetch_at_limit :
  cover property (@(posedge clk) disable iff (!rst_n)
      fetch_grant && !ring_long[fetch_ring] && 32'(long_used) >= 32'(long_limit));

  // Find long rings that hold a descriptor to fetch
  localparam logic [1:0] RING_RUNNING = 2'd1;
  logic [RINGS-1:0] long_pending;
  always_comb begin
    for (int r = 0; r < RINGS; r++) begin
      long_pending[r] = ring_long[r] && state_reg[r] == RING_RUNNING &&
          cfg_prod[r*IDX_W+:IDX_W] != issue_reg[r];
    end
  end

  cov_long_limit_reached :
  cover property (@(posedge clk) disable iff (!rst_n)
      32'(long_used) == 32'(long_limit) && |long_pending);

  // Cover slot, level, wrap and abort corners
  wire [IDX_W-1:0] cpl_expect = expect_index[m_cpl_ring];
  wire [IDX_W-1:0] cpl_size = cfg_size[m_cpl_ring*IDX_W+:IDX_W];
  wire [`ISK_STATUS_W-1:0] cpl_status = m_cpl_data[`ISK_CPL_STATUS];

  cov_slots_all_busy :
  cover property (@(posedge clk) disable iff (!rst_n) &slot_busy_reg);
  cov_levels_both_waiting :
  cover property (@(posedge clk) disable iff (!rst_n)
      |(fetch_eligible & cfg_level) && |(fetch_eligible & ~cfg_level));
  cov_ring_wrap :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_fire && {1'b0, cpl_expect[IDX_W-2:0]} == cpl_size - 1'b1);
  cov_abort_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n) m_kill_valid && m_kill_mask != '0);

  // Cover every completion status
  cov_status_ok :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_fire && cpl_status == `ISK_ST_OK);
  cov_status_sig_invalid :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_fire && cpl_status == `ISK_ST_SIG_INVALID);
  cov_status_range :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_fire && cpl_status == `ISK_ST_RANGE);
  cov_status_not_on_curve :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_fire && cpl_status == `ISK_ST_NOT_ON_CURVE);
  cov_status_not_square :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_fire && cpl_status == `ISK_ST_NOT_SQUARE);
  cov_status_infinity :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_fire && cpl_status == `ISK_ST_INFINITY);
  cov_status_ctx_invalid :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_fire && cpl_status == `ISK_ST_CTX_INVALID);
  cov_status_ctx_busy :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_fire && cpl_status == `ISK_ST_CTX_BUSY);
  cov_status_ctx_param :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_fire && cpl_status == `ISK_ST_CTX_PARAM);
  cov_status_key_empty :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_fire && cpl_status == `ISK_ST_KEY_EMPTY);
  cov_status_bad_opcode :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_fire && cpl_status == `ISK_ST_BAD_OPCODE);
  cov_status_desc_error :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_fire && cpl_status == `ISK_ST_DESC_ERROR);
  cov_status_bus_error :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_fire && cpl_status == `ISK_ST_BUS_ERROR);
  cov_status_aborted :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_fire && cpl_status == `ISK_ST_ABORTED);
  cov_status_key_invalid :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_fire && cpl_status == `ISK_ST_KEY_INVALID);
  cov_status_modulus :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_fire && cpl_status == `ISK_ST_MODULUS);

  // Cover every status a MODEXP can end with
  wire modexp_fire = cpl_fire && m_cpl_data[`ISK_CPL_OPCODE] == `ISK_OPC_MODEXP;

  cov_modexp_status_ok :
  cover property (@(posedge clk) disable iff (!rst_n) modexp_fire && cpl_status == `ISK_ST_OK);
  cov_modexp_status_range :
  cover property (@(posedge clk) disable iff (!rst_n) modexp_fire && cpl_status == `ISK_ST_RANGE);
  cov_modexp_status_modulus :
  cover property (@(posedge clk) disable iff (!rst_n) modexp_fire && cpl_status == `ISK_ST_MODULUS);
  cov_modexp_status_bus_error :
  cover property (@(posedge clk) disable iff (!rst_n) modexp_fire && cpl_status == `ISK_ST_BUS_ERROR);
  cov_modexp_status_aborted :
  cover property (@(posedge clk) disable iff (!rst_n) modexp_fire && cpl_status == `ISK_ST_ABORTED);

endmodule

bind isk_ring isk_ring_chk #(
    .RINGS (RINGS),
    .SLOTS (SLOTS),
    .RING_W(RING_W),
    .SLOT_W(SLOT_W)
) u_isk_ring_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .cfg_size         (cfg_size),
    .ctl_idx_clear    (ctl_idx_clear),
    .ctl_enable_clr   (ctl_enable_clr),
    .ctl_abort        (ctl_abort),
    .sts_fetch        (sts_fetch),
    .sts_comp         (sts_comp),
    .sts_state        (sts_state),
    .sts_inflight     (sts_inflight),
    .m_fetch_valid    (m_fetch_valid),
    .m_fetch_ready    (m_fetch_ready),
    .m_fetch_slot     (m_fetch_slot),
    .m_fetch_addr     (m_fetch_addr),
    .s_desc_done_valid(s_desc_done_valid),
    .s_desc_done_slot (s_desc_done_slot),
    .s_desc_done_error(s_desc_done_error),
    .m_start_valid    (m_start_valid),
    .m_start_ready    (m_start_ready),
    .m_start_slot     (m_start_slot),
    .m_start_ring     (m_start_ring),
    .m_start_opcode   (m_start_opcode),
    .s_job_done_valid (s_job_done_valid),
    .s_job_done_slot  (s_job_done_slot),
    .m_kill_valid     (m_kill_valid),
    .m_kill_mask      (m_kill_mask),
    .m_cpl_valid      (m_cpl_valid),
    .m_cpl_ready      (m_cpl_ready),
    .m_cpl_ring       (m_cpl_ring),
    .m_cpl_addr       (m_cpl_addr),
    .m_cpl_data       (m_cpl_data),
    .s_cpl_done_valid (s_cpl_done_valid),
    .s_cpl_done_ring  (s_cpl_done_ring),
    .cfg_level        (cfg_level),
    .fetch_eligible   (fetch_eligible),
    .slot_busy_reg    (slot_busy_reg),
    .ring_long        (ring_long),
    .long_limit       (long_limit),
    .long_used        (long_used),
    .fetch_grant      (fetch_grant),
    .fetch_ring       (fetch_ring),
    .free_slot        (free_slot),
    .cfg_prod         (cfg_prod),
    .issue_reg        (issue_reg),
    .state_reg        (state_reg)
);
