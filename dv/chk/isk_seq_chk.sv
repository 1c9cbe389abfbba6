// Sequencer checker
`include "isk_defs.vh"
`include "isk_seq_class.vh"

module isk_seq_chk (
    input wire clk,
    input wire rst_n,

    input wire [`ISK_SLOTS-1:0] mul_arb_req,
    input wire [`ISK_SLOTS-1:0] mul_arb_grant,
    input wire [`ISK_SLOTS-1:0] alu_arb_req,
    input wire [`ISK_SLOTS-1:0] alu_arb_grant,
    input wire [`ISK_SLOTS-1:0] aux_arb_req,
    input wire [`ISK_SLOTS-1:0] aux_arb_grant,
    input wire [`ISK_SLOTS-1:0] mul_offer,
    input wire [`ISK_SLOTS-1:0] alu_offer,
    input wire [`ISK_SLOTS-1:0] aux_offer,
    input wire [`ISK_SLOTS-1:0] mul_granted,
    input wire [`ISK_SLOTS-1:0] alu_granted,
    input wire [`ISK_SLOTS-1:0] aux_granted,

    input wire [    `ISK_SLOTS*`ISK_NREGS-1:0] job_pending_write,
    input wire [    `ISK_SLOTS*`ISK_NREGS-1:0] job_pending_read_lo,
    input wire [    `ISK_SLOTS*`ISK_NREGS-1:0] job_pending_read_hi,
    input wire [               `ISK_SLOTS-1:0] job_flag_pending,
    input wire [               `ISK_SLOTS-1:0] job_part_read,
    input wire [             `ISK_SLOTS*2-1:0] job_part_group,
    input wire [               `ISK_SLOTS-1:0] job_branch_resolve,
    input wire [               `ISK_SLOTS-1:0] job_writes,
    input wire [`ISK_SLOTS*`ISK_REG_IDX_W-1:0] job_dst,
    input wire [ `ISK_SLOTS*`ISK_UOP_OP_W-1:0] job_op,
    input wire [             `ISK_SLOTS*6-1:0] job_inflight,
    input wire [               `ISK_SLOTS-1:0] finish_grant,
    input wire [               `ISK_SLOTS-1:0] job_offer,
    input wire [             `ISK_SLOTS*2-1:0] job_offer_entry,
    input wire [             `ISK_SLOTS*2-1:0] job_cand_entry,
    input wire [             `ISK_SLOTS*4-1:0] job_window_issued,
    input wire [               `ISK_SLOTS-1:0] job_scrub_request,

    input wire [             `ISK_SLOTS-1:0] job_long,
    input wire [             `ISK_SLOTS-1:0] job_bound,
    input wire [             `ISK_SLOTS-1:0] job_whole,
    input wire [ `ISK_SLOTS*`ISK_LANE_W-1:0] job_lane,
    input wire [ `ISK_SLOTS*`ISK_LCTX_W-1:0] job_lctx,
    input wire [             `ISK_SLOTS-1:0] bind_grant,
    input wire [            `ISK_LANE_W-1:0] bind_lane,
    input wire [            `ISK_LCTX_W-1:0] bind_lctx,
    input wire [`ISK_LANES*`ISK_LCTXS-1:0] long_ready,
    input wire                             m_mul_long,
    input wire [            `ISK_LANE_W-1:0] m_mul_lane,
    input wire [            `ISK_LCTX_W-1:0] m_mul_lctx,

    input wire [                  `ISK_BANKS-1:0] s_ev_valid,
    input wire [                  `ISK_BANKS-1:0] s_ev_we,
    input wire [      `ISK_BANKS*`ISK_SLOT_W-1:0] s_ev_slot,
    input wire [   `ISK_BANKS*`ISK_REG_IDX_W-1:0] s_ev_reg,
    input wire [             `ISK_DONE_PORTS-1:0] s_done_valid,
    input wire [ `ISK_DONE_PORTS*`ISK_SLOT_W-1:0] s_done_slot,
    input wire [`ISK_DONE_PORTS*`ISK_FLAGS_W-1:0] s_done_fmask,

    input wire                      mul_room,
    input wire                      alu_room,
    input wire                      aux_room,
    input wire                      mul_skid_valid_reg,
    input wire                      alu_skid_valid_reg,
    input wire [`ISK_AUX_UNITS-1:0] aux_skid_unit_reg,

    input wire                      m_mul_valid,
    input wire                      m_mul_ready,
    input wire [   `ISK_SLOT_W-1:0] m_mul_slot,
    input wire [`ISK_REG_IDX_W-1:0] m_mul_dst,
    input wire [`ISK_REG_IDX_W-1:0] m_mul_srca,
    input wire [`ISK_REG_IDX_W-1:0] m_mul_srcb,
    input wire [     `ISK_NW_W-1:0] m_mul_nw,
    input wire                      m_alu_valid,
    input wire                      m_alu_ready,
    input wire [   `ISK_SLOT_W-1:0] m_alu_slot,
    input wire [ `ISK_UOP_OP_W-1:0] m_alu_op,
    input wire [`ISK_REG_IDX_W-1:0] m_alu_dst,
    input wire [`ISK_REG_IDX_W-1:0] m_alu_srca,
    input wire [`ISK_REG_IDX_W-1:0] m_alu_srcb,
    input wire [`ISK_UOP_IMM_W-1:0] m_alu_imm,
    input wire [`ISK_AUX_UNITS-1:0] m_aux_valid,
    input wire [`ISK_AUX_UNITS-1:0] m_aux_ready,
    input wire [   `ISK_SLOT_W-1:0] m_aux_slot,
    input wire [ `ISK_UOP_OP_W-1:0] m_aux_op,
    input wire [`ISK_REG_IDX_W-1:0] m_aux_dst,
    input wire [`ISK_REG_IDX_W-1:0] m_aux_srca,
    input wire [`ISK_UOP_IMM_W-1:0] m_aux_imm,
    input wire                      m_job_done_valid,

    input wire                       start_fire,
    input wire [    `ISK_SLOT_W-1:0] s_start_slot,
    input wire [    `ISK_FORM_W-1:0] start_form,
    input wire [                7:0] s_start_cofactor
);

  // Port payloads
  wire [35:0] mul_payload = {m_mul_slot, m_mul_dst, m_mul_srca, m_mul_srcb, m_mul_nw, 13'd0};
  wire [62:0] alu_payload = {
    m_alu_slot, m_alu_op, m_alu_dst, m_alu_srca, m_alu_srcb, m_alu_imm, 14'd0
  };
  wire [62:0] aux_payload = {m_aux_slot, m_aux_op, m_aux_dst, m_aux_srca, m_aux_imm, 19'd0};
  wire aux_fire = |(m_aux_valid & m_aux_ready);

  // Hold valid and payload until ready
  mul_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_mul_valid && !m_mul_ready |=> m_mul_valid && $stable(
      mul_payload
  ));
  alu_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_alu_valid && !m_alu_ready |=> m_alu_valid && $stable(
      alu_payload
  ));
  aux_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (|m_aux_valid) && !aux_fire |=> $stable(
      m_aux_valid
  ) && $stable(
      aux_payload
  ));
  aux_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(m_aux_valid));

  // Give every PRE the form and cofactor its job started with since reset
  reg [`ISK_SLOTS-1:0] job_started;
  reg [`ISK_FORM_W-1:0] job_form[`ISK_SLOTS];
  reg [7:0] job_cofactor[`ISK_SLOTS];

  always @(posedge clk) begin
    if (!rst_n) begin
      job_started <= '0;
    end else if (start_fire) begin
      job_started[s_start_slot] <= 1'b1;
      job_form[s_start_slot] <= start_form;
      job_cofactor[s_start_slot] <= s_start_cofactor;
    end
  end

  pre_form_cofactor :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|m_aux_valid) && m_aux_op == `ISK_UOP_PRE |-> job_started[m_aux_slot] &&
      m_aux_imm[`ISK_PR_FORM] == job_form[m_aux_slot] &&
      m_aux_imm[`ISK_PR_COFACTOR] == job_cofactor[m_aux_slot]);

  // Grant only requesters, at most one per port
  mul_grant_ok :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      mul_arb_grant
  ) && (mul_arb_grant & ~mul_arb_req) == 0);
  alu_grant_ok :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      alu_arb_grant
  ) && (alu_arb_grant & ~alu_arb_req) == 0);
  aux_grant_ok :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      aux_arb_grant
  ) && (aux_arb_grant & ~aux_arb_req) == 0);
  one_issue_per_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      (mul_arb_grant & alu_arb_grant) == 0 && (mul_arb_grant & aux_arb_grant) == 0 &&
      (alu_arb_grant & aux_arb_grant) == 0);

  // Grant only into a port buffer with room
  mul_grant_room :
  assert property (@(posedge clk) disable iff (!rst_n) |mul_arb_grant |-> mul_room);
  alu_grant_room :
  assert property (@(posedge clk) disable iff (!rst_n) |alu_arb_grant |-> alu_room);
  aux_grant_room :
  assert property (@(posedge clk) disable iff (!rst_n) |aux_arb_grant |-> aux_room);
  mul_room_held :
  assert property (@(posedge clk) disable iff (!rst_n) mul_room == !mul_skid_valid_reg);
  alu_room_held :
  assert property (@(posedge clk) disable iff (!rst_n) alu_room == !alu_skid_valid_reg);
  aux_room_held :
  assert property (@(posedge clk) disable iff (!rst_n) aux_room == !(|aux_skid_unit_reg));
  aux_skid_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(aux_skid_unit_reg));

  // Fill the skid entry only behind a held output
  mul_skid_behind :
  assert property (@(posedge clk) disable iff (!rst_n) mul_skid_valid_reg |-> m_mul_valid);
  alu_skid_behind :
  assert property (@(posedge clk) disable iff (!rst_n) alu_skid_valid_reg |-> m_alu_valid);
  aux_skid_behind :
  assert property (@(posedge clk) disable iff (!rst_n) (|aux_skid_unit_reg) |-> (|m_aux_valid));

  // Empty the skid entry in the cycle after its unit takes the output
  mul_skid_drains :
  assert property (@(posedge clk) disable iff (!rst_n)
      mul_skid_valid_reg && m_mul_ready |=> !mul_skid_valid_reg);
  alu_skid_drains :
  assert property (@(posedge clk) disable iff (!rst_n)
      alu_skid_valid_reg && m_alu_ready |=> !alu_skid_valid_reg);
  aux_skid_drains :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|aux_skid_unit_reg) && aux_fire |=> !(|aux_skid_unit_reg));

  // Count the cycles in which a job requests a port and loses. Each loss puts one job that
  // was ahead of it behind it, so a job is issued within ISSUE_WAIT_LIMIT cycles in which it
  // requests, however its requests come and go.
  localparam int ISSUE_WAIT_LIMIT = `ISK_SLOTS;
  reg [4:0] mul_wait[`ISK_SLOTS];
  reg [4:0] alu_wait[`ISK_SLOTS];
  reg [4:0] aux_wait[`ISK_SLOTS];

  // Note the jobs that sent their SCRUB, whose register writes have no pending bit
  reg [`ISK_SLOTS-1:0] scrub_sent;

  genvar j;
  generate
    for (j = 0; j < `ISK_SLOTS; j = j + 1) begin : g_job
      wire won = mul_arb_grant[j] || alu_arb_grant[j] || aux_arb_grant[j];
      wire granted = mul_granted[j] || alu_granted[j] || aux_granted[j];
      wire offering = (mul_offer[j] || alu_offer[j] || aux_offer[j]) && !job_scrub_request[j];
      wire [1:0] cand_entry = job_cand_entry[j*2+:2];

      always @(posedge clk) begin
        if (!rst_n || finish_grant[j]) begin
          scrub_sent[j] <= 1'b0;
        end else if (aux_arb_grant[j] && job_op[j*`ISK_UOP_OP_W+:`ISK_UOP_OP_W] == `ISK_UOP_SCRUB) begin
          scrub_sent[j] <= 1'b1;
        end
      end

      // Take the destination of the winner, which reaches the scoreboard a cycle later
      reg won_writes;
      reg [`ISK_REG_IDX_W-1:0] won_dst;
      always @(posedge clk) begin
        won_writes <= rst_n && won && job_writes[j];
        won_dst <= job_dst[j*`ISK_REG_IDX_W+:`ISK_REG_IDX_W];
      end
      wire dst_busy = job_pending_write[j*`ISK_NREGS+won_dst] ||
          job_pending_read_lo[j*`ISK_NREGS+won_dst] || job_pending_read_hi[j*`ISK_NREGS+won_dst];

      always @(posedge clk) begin
        if (!rst_n || mul_arb_grant[j]) mul_wait[j] <= 5'd0;
        else if (mul_arb_req[j]) mul_wait[j] <= mul_wait[j] + 5'd1;
        if (!rst_n || alu_arb_grant[j]) alu_wait[j] <= 5'd0;
        else if (alu_arb_req[j]) alu_wait[j] <= alu_wait[j] + 5'd1;
        if (!rst_n || aux_arb_grant[j]) aux_wait[j] <= 5'd0;
        else if (aux_arb_req[j]) aux_wait[j] <= aux_wait[j] + 5'd1;
      end

      mul_bounded :
      assert property (@(posedge clk) disable iff (!rst_n) mul_wait[j] < ISSUE_WAIT_LIMIT);
      alu_bounded :
      assert property (@(posedge clk) disable iff (!rst_n) alu_wait[j] < ISSUE_WAIT_LIMIT);
      aux_bounded :
      assert property (@(posedge clk) disable iff (!rst_n) aux_wait[j] < ISSUE_WAIT_LIMIT);

      write_after_clear :
      assert property (@(posedge clk) disable iff (!rst_n) granted && won_writes |-> !dst_busy);

      // Return a grant only for an offer, and never offer a granted entry again
      grant_after_offer :
      assert property (@(posedge clk) disable iff (!rst_n) granted |-> job_offer[j]);
      one_grant_per_job :
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
          {mul_granted[j], alu_granted[j], aux_granted[j]}
      ));
      offer_not_repeated :
      assert property (@(posedge clk) disable iff (!rst_n)
          offering && granted |-> cand_entry != job_offer_entry[j*2+:2]);
      offer_not_issued :
      assert property (@(posedge clk) disable iff (!rst_n)
          offering |-> !job_window_issued[j*4+cand_entry]);
      finish_after_offer :
      assert property (@(posedge clk) disable iff (!rst_n) finish_grant[j] |-> !job_offer[j]);
      branch_after_flags :
      assert property (@(posedge clk) disable iff (!rst_n)
          job_branch_resolve[j] |-> !job_flag_pending[j]);
      done_when_drained :
      assert property (@(posedge clk) disable iff (!rst_n)
          finish_grant[j] |-> job_inflight[j*6+:6] == 6'd0);
    end
  endgenerate

  // Find the pending bit of every scoreboard event set. The scoreboard takes an issue one
  // cycle after the port buffer took the micro-op, so a unit may report nothing on it
  // in the cycle in which it takes the micro-op. A SCRUB writes registers that no
  // micro-op left pending, and the reads of a partial reader (SCAL LWIN) are not counted.
  genvar b;
  generate
    for (b = 0; b < `ISK_BANKS; b = b + 1) begin : g_event
      wire [`ISK_SLOT_W-1:0] slot = s_ev_slot[b*`ISK_SLOT_W+:`ISK_SLOT_W];
      wire [`ISK_REG_IDX_W-1:0] register = s_ev_reg[b*`ISK_REG_IDX_W+:`ISK_REG_IDX_W];
      wire [`ISK_SLOT_W+`ISK_REG_IDX_W-1:0] bit_index = {slot, register};
      write_event_pending :
      assert property (@(posedge clk) disable iff (!rst_n)
          s_ev_valid[b] && s_ev_we[b] |-> job_pending_write[bit_index] || scrub_sent[slot]);
      read_event_pending :
      assert property (@(posedge clk) disable iff (!rst_n)
          s_ev_valid[b] && !s_ev_we[b] |->
          job_pending_read_lo[bit_index] || job_pending_read_hi[bit_index] ||
          (job_part_read[slot] && job_part_group[slot*2+:2] == register[`ISK_REG_IDX_W-1:3]));
    end
    for (b = 0; b < `ISK_DONE_PORTS; b = b + 1) begin : g_done
      wire [`ISK_SLOT_W-1:0] slot = s_done_slot[b*`ISK_SLOT_W+:`ISK_SLOT_W];
      done_in_flight :
      assert property (@(posedge clk) disable iff (!rst_n)
          s_done_valid[b] |-> job_inflight[slot*6+:6] != 6'd0);
      flag_done_pending :
      assert property (@(posedge clk) disable iff (!rst_n)
          s_done_valid[b] && s_done_fmask[b*`ISK_FLAGS_W+:`ISK_FLAGS_W] != 0 |->
          job_flag_pending[slot]);
    end
  endgenerate

  // Long micro-ops: isk_mmul takes one exactly when its target is ready, and the target is the
  // long context bound to the job
  wire [`ISK_LANE_W+`ISK_LCTX_W-1:0] mul_target = {m_mul_lane, m_mul_lctx};
  wire [`ISK_LANE_W+`ISK_LCTX_W-1:0] slot_target = {
    job_lane[m_mul_slot*`ISK_LANE_W+:`ISK_LANE_W], job_lctx[m_mul_slot*`ISK_LCTX_W+:`ISK_LCTX_W]
  };
  long_ready_contract :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_mul_valid && m_mul_long |-> m_mul_ready == long_ready[mul_target]);
  long_to_bound_target :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_mul_valid && m_mul_long |-> job_bound[m_mul_slot] && mul_target == slot_target);

  // Keep the owner of every region, and release each binding once, at the done of its job
  localparam int Regions = `ISK_LANES * `ISK_LCTXS;
  logic [Regions-1:0] owned;
  logic [`ISK_SLOT_W-1:0] owner[Regions];
  logic [`ISK_SLOTS-1:0] holds;
  logic [Regions-1:0] grant_regions;
  logic [Regions-1:0] release_regions;
  logic [`ISK_SLOT_W-1:0] release_slot;
  logic release_valid;
  always_comb begin
    grant_regions = '0;
    release_regions = '0;
    release_slot = '0;
    release_valid = 1'b0;
    for (int s = 0; s < `ISK_SLOTS; s++) begin
      if (bind_grant[s]) begin
        grant_regions = grant_regions | (Regions'(job_whole[s] ? 3 : 1) << {bind_lane, bind_lctx});
      end
      if (finish_grant[s] && job_bound[s]) begin
        release_valid = 1'b1;
        release_slot = s[`ISK_SLOT_W-1:0];
        release_regions = release_regions | (Regions'(job_whole[s] ? 3 : 1) <<
            {job_lane[s*`ISK_LANE_W+:`ISK_LANE_W], job_lctx[s*`ISK_LCTX_W+:`ISK_LCTX_W]});
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owned <= '0;
      holds <= '0;
    end else begin
      for (int r = 0; r < Regions; r++) begin
        if (release_regions[r]) owned[r] <= 1'b0;
        if (grant_regions[r]) begin
          owned[r] <= 1'b1;
          for (int s = 0; s < `ISK_SLOTS; s++) if (bind_grant[s]) owner[r] <= s[`ISK_SLOT_W-1:0];
        end
      end
      holds <= (holds | bind_grant) & ~(finish_grant & job_bound);
    end
  end

  region_bound_once :
  assert property (@(posedge clk) disable iff (!rst_n) (grant_regions & owned) == '0);
  one_bind_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bind_grant));
  genvar r;
  generate
    for (r = 0; r < Regions; r = r + 1) begin : g_region
      release_by_owner :
      assert property (@(posedge clk) disable iff (!rst_n)
          release_valid && release_regions[r] |-> owned[r] && owner[r] == release_slot);
    end
  endgenerate

  generate
    for (j = 0; j < `ISK_SLOTS; j = j + 1) begin : g_bind
      grant_unbound_job :
      assert property (@(posedge clk) disable iff (!rst_n) bind_grant[j] |-> !holds[j]);
      bound_while_held :
      assert property (@(posedge clk) disable iff (!rst_n)
          !bind_grant[j] |-> job_bound[j] == holds[j]);
      release_at_done :
      assert property (@(posedge clk) disable iff (!rst_n)
          finish_grant[j] |-> !bind_grant[j] && holds[j] == job_bound[j]);
      long_issue_bound :
      assert property (@(posedge clk) disable iff (!rst_n)
          mul_arb_grant[j] && job_long[j] |-> job_bound[j]);
    end
  endgenerate

  // Cover a wait of many grants and an issue on every port
  cover_long_wait :
  cover property (@(posedge clk) disable iff (!rst_n) mul_wait[0] >= 5'd8);
  cov_issue_all_ports :
  cover property (@(posedge clk) disable iff (!rst_n)
      |mul_arb_grant && |alu_arb_grant && |aux_arb_grant);

endmodule

bind isk_seq isk_seq_chk u_isk_seq_chk (
    .*,
    .mul_skid_valid_reg(|mul_skid_unit),
    .alu_skid_valid_reg(alu_skid_valid),
    .aux_skid_unit_reg (aux_skid_unit)
);

// Round-robin arbiter: each grant goes to the first requester after the last grant
module isk_rr_arb_chk #(
    parameter int WIDTH = 16
) (
    input logic clk,
    input logic rst_n,
    input logic [WIDTH-1:0] request,
    input logic [WIDTH-1:0] grant
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Last grant, none after reset
  logic [WIDTH-1:0] last_reg;
  always_ff @(posedge clk) begin
    if (!rst_n) last_reg <= '0;
    else if (|request) last_reg <= grant;
  end

  // Expected grant from the requester after the last grant, wrapping
  logic [WIDTH-1:0] expect_grant;
  always_comb begin
    int start;
    int j;
    start = 0;
    expect_grant = '0;
    for (int i = 0; i < WIDTH; i++) if (last_reg[i]) start = i + 1;
    for (int k = WIDTH - 1; k >= 0; k--) begin
      j = (start + k) % WIDTH;
      if (request[j]) expect_grant = WIDTH'(1) << j;
    end
  end

  a_rr_order :
  assert property (grant == expect_grant);

endmodule

bind isk_rr_arb isk_rr_arb_chk #(.WIDTH(WIDTH)) u_rr_arb_chk (.*);

// Window checker: long micro-ops of a job issue in program order
module isk_seq_window_chk (
    input wire clk,
    input wire rst_n,
    input wire issue_now,
    input wire [1:0] offer_entry_reg,
    input wire [1:0] head_reg,
    input wire [3:0] live,
    input wire [3:0] long_entries,
    input wire offer_long
);

  // Find no older live long entry when a long entry issues
  logic older_long;
  always_comb begin
    logic [1:0] issued_offset;
    issued_offset = offer_entry_reg - head_reg;
    older_long = 1'b0;
    for (int e = 0; e < 4; e++) begin
      if (e[1:0] != offer_entry_reg && live[e] && long_entries[e] &&
          2'(e[1:0] - head_reg) < issued_offset) begin
        older_long = 1'b1;
      end
    end
  end

  long_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) issue_now && offer_long |-> !older_long);

endmodule

bind isk_seq_window isk_seq_window_chk u_isk_seq_window_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .issue_now      (issue_now),
    .offer_entry_reg(offer_entry_reg),
    .head_reg       (head_reg),
    .live           (live),
    .long_entries   ({
      class_reg[3][`ISK_SEQ_D_LONG],
      class_reg[2][`ISK_SEQ_D_LONG],
      class_reg[1][`ISK_SEQ_D_LONG],
      class_reg[0][`ISK_SEQ_D_LONG]
    }),
    .offer_long     (offer_class_reg[`ISK_SEQ_D_LONG])
);

// Binding checker: waiting LBINDs are served oldest first, and a region is bound once
module isk_seq_bind_chk #(
    parameter int SLOTS = 16
) (
    input wire clk,
    input wire rst_n,
    input wire [SLOTS-1:0] waiting,
    input wire [SLOTS-1:0] s_request,
    input wire grant_now,
    input wire [SLOTS-1:0] oldest,
    input wire [`ISK_LANES*`ISK_LCTXS-1:0] bound_reg,
    input wire [`ISK_LANES*`ISK_LCTXS-1:0] grant_mask,
    input wire [`ISK_LANES*`ISK_LCTXS-1:0] release_mask,
    input wire head_valid,
    input wire found
);

  // Count the cycles each job has waited
  int unsigned waited[SLOTS];
  always_ff @(posedge clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      if (!rst_n || !s_request[s]) waited[s] <= 0;
      else waited[s] <= waited[s] + 1;
    end
  end

  // Find a waiter that has waited longer than the one served, or as long with a lower slot
  logic passed_over;
  always_comb begin
    passed_over = 1'b0;
    for (int g = 0; g < SLOTS; g++) begin
      if (oldest[g]) begin
        for (int s = 0; s < SLOTS; s++) begin
          if (s != g && waiting[s] && (waited[s] > waited[g] || (waited[s] == waited[g] && s < g)))
            passed_over = 1'b1;
        end
      end
    end
  end

  oldest_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(oldest));
  oldest_first :
  assert property (@(posedge clk) disable iff (!rst_n) grant_now |-> !passed_over);
  grant_free_region :
  assert property (@(posedge clk) disable iff (!rst_n) (grant_mask & bound_reg) == '0);
  release_bound_region :
  assert property (@(posedge clk) disable iff (!rst_n) (release_mask & ~bound_reg) == '0);

  // Cover two waiters and a whole store bound beside halves
  cov_two_waiters :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(waiting) >= 2);
  cov_full_table :
  cover property (@(posedge clk) disable iff (!rst_n) &bound_reg);

  // Cover the oldest BIND waiting because no region of its size is free
  cov_bind_wait :
  cover property (@(posedge clk) disable iff (!rst_n) head_valid && !found);

endmodule

bind isk_seq_bind isk_seq_bind_chk #(
    .SLOTS(SLOTS)
) u_isk_seq_bind_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .waiting     (waiting),
    .s_request   (s_request),
    .grant_now   (grant_now),
    .oldest      (oldest),
    .bound_reg   (bound_reg),
    .grant_mask  (grant_mask),
    .release_mask(release_mask),
    .head_valid  (head_valid),
    .found       (found)
);
