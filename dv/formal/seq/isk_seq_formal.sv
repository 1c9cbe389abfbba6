// Sequencer issue proof harness
`include "isk_defs.vh"
`include "isk_seq_class.vh"

// Free inputs are ports of this top module because read_slang keeps the
// anyseq and anyconst attributes as plain wire attributes. The job contexts,
// the microcode ROM and the entry table are cut points, so every job output is
// a free input constrained only by the assumptions below.
module isk_seq_formal #(
    parameter int FAIR_STALL = 2,
    parameter int PORT = 0
) (
    input logic clk,

    input logic                                     s_start_valid,
    input logic [                  `ISK_SLOT_W-1:0] s_start_slot,
    input logic [                  `ISK_RING_W-1:0] s_start_ring,
    input logic [                   `ISK_OPC_W-1:0] s_start_opcode,
    input logic [                   `ISK_CTX_W-1:0] s_start_ctx,
    input logic [              `ISK_KEY_SLOT_W-1:0] s_start_key,
    input logic [                              7:0] s_start_flags,
    input logic [                              7:0] s_start_cofactor,
    input logic                                     kill_valid,
    input logic [                   `ISK_SLOTS-1:0] kill_mask,
    input logic [      `ISK_CTXS*`ISK_CTX_ST_W-1:0] ctx_state,
    input logic [                    `ISK_CTXS-1:0] ctx_busy,
    input logic [          `ISK_CTXS*`ISK_NW_W-1:0] ctx_nw_p,
    input logic [          `ISK_CTXS*`ISK_NW_W-1:0] ctx_nw_n,
    input logic [      `ISK_CTXS*`ISK_BITLEN_W-1:0] ctx_bitlen_p,
    input logic [      `ISK_CTXS*`ISK_BITLEN_W-1:0] ctx_bitlen_n,
    input logic [      `ISK_CTXS*`ISK_ACLASS_W-1:0] ctx_aclass,
    input logic [        `ISK_CTXS*`ISK_FORM_W-1:0] ctx_form,
    input logic [                    `ISK_CTXS-1:0] ctx_eddsa,
    input logic                                     m_mul_ready,
    input logic [        `ISK_LANES*`ISK_LCTXS-1:0] long_ready,
    input logic                                     m_alu_ready,
    input logic [               `ISK_AUX_UNITS-1:0] m_aux_ready,
    input logic [                   `ISK_BANKS-1:0] s_ev_valid,
    input logic [                   `ISK_BANKS-1:0] s_ev_we,
    input logic [       `ISK_BANKS*`ISK_SLOT_W-1:0] s_ev_slot,
    input logic [    `ISK_BANKS*`ISK_REG_IDX_W-1:0] s_ev_reg,
    input logic [              `ISK_DONE_PORTS-1:0] s_done_valid,
    input logic [  `ISK_DONE_PORTS*`ISK_SLOT_W-1:0] s_done_slot,
    input logic [`ISK_DONE_PORTS*`ISK_STATUS_W-1:0] s_done_status,
    input logic [ `ISK_DONE_PORTS*`ISK_FLAGS_W-1:0] s_done_fmask,
    input logic [ `ISK_DONE_PORTS*`ISK_FLAGS_W-1:0] s_done_fval,
    input logic [              `ISK_DONE_PORTS-1:0] s_done_idx_we,
    input logic [              `ISK_DONE_PORTS-1:0] s_done_idx_stream,
    input logic [   `ISK_DONE_PORTS*`ISK_IDX_W-1:0] s_done_idx,

    // jobs to watch, picked once
    input logic [`ISK_SLOT_W-1:0] watch_pick_mul,
    input logic [`ISK_SLOT_W-1:0] watch_pick_alu,
    input logic [`ISK_SLOT_W-1:0] watch_pick_aux
);

  localparam int SLOTS = `ISK_SLOTS;
  localparam int UNITS = `ISK_AUX_UNITS;
  localparam int MUL_UNITS = `ISK_SEQ_MUL_UNITS;
  localparam int WAIT_W = 8;
  // Longest run of cycles in which a waiting job cannot request: a full MUL or ALU skid
  // entry drains at most FAIR_STALL + 1 cycles after it filled, and an AUX unit is usable
  // again at most 4 * (FAIR_STALL + 1) cycles after it was granted to another job.
  localparam int MUL_GAP = FAIR_STALL + 1;
  localparam int AUX_GAP = 4 * (FAIR_STALL + 1);
  localparam int MUL_LIMIT = SLOTS * (MUL_GAP + 1);
  localparam int AUX_LIMIT = SLOTS * (AUX_GAP + 1);

  // Hold reset for the first cycle
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  wire rst_n = started;

  wire m_job_done_valid;
  wire [`ISK_SLOT_W-1:0] m_job_done_slot;
  wire [`ISK_STATUS_W-1:0] m_job_done_status;
  wire s_start_ready;
  wire m_ref_inc_valid;
  wire [`ISK_CTX_W-1:0] m_ref_inc_ctx;
  wire m_ref_dec_valid;
  wire [`ISK_CTX_W-1:0] m_ref_dec_ctx;
  wire m_load_begin_valid;
  wire [`ISK_CTX_W-1:0] m_load_begin_ctx;
  wire [`ISK_FORM_W-1:0] m_load_begin_form;
  wire m_load_end_valid;
  wire [`ISK_CTX_W-1:0] m_load_end_ctx;
  wire m_load_end_ok;
  wire m_mul_valid;
  wire [`ISK_SLOT_W-1:0] m_mul_slot;
  wire [`ISK_CTX_W-1:0] m_mul_ctx;
  wire [`ISK_NW_W-1:0] m_mul_nw;
  wire [`ISK_REG_IDX_W-1:0] m_mul_dst;
  wire [`ISK_REG_IDX_W-1:0] m_mul_srca;
  wire [`ISK_REG_IDX_W-1:0] m_mul_srcb;
  wire m_mul_msel;
  wire m_mul_long;
  wire [`ISK_UOP_OP_W-1:0] m_mul_op;
  wire [`ISK_LIMM_W-1:0] m_mul_imm;
  wire [`ISK_LANE_W-1:0] m_mul_lane;
  wire [`ISK_LCTX_W-1:0] m_mul_lctx;
  wire m_alu_valid;
  wire [`ISK_SLOT_W-1:0] m_alu_slot;
  wire [`ISK_CTX_W-1:0] m_alu_ctx;
  wire [`ISK_NW_W-1:0] m_alu_nw;
  wire [`ISK_UOP_OP_W-1:0] m_alu_op;
  wire [`ISK_REG_IDX_W-1:0] m_alu_dst;
  wire [`ISK_REG_IDX_W-1:0] m_alu_srca;
  wire [`ISK_REG_IDX_W-1:0] m_alu_srcb;
  wire m_alu_msel;
  wire [`ISK_UOP_IMM_W-1:0] m_alu_imm;
  wire [UNITS-1:0] m_aux_valid;
  wire [`ISK_SLOT_W-1:0] m_aux_slot;
  wire [`ISK_CTX_W-1:0] m_aux_ctx;
  wire [`ISK_NW_W-1:0] m_aux_nw;
  wire [`ISK_UOP_OP_W-1:0] m_aux_op;
  wire [`ISK_REG_IDX_W-1:0] m_aux_dst;
  wire [`ISK_REG_IDX_W-1:0] m_aux_srca;
  wire [`ISK_REG_IDX_W-1:0] m_aux_srcb;
  wire m_aux_msel;
  wire [`ISK_UOP_IMM_W-1:0] m_aux_imm;

  isk_seq #(
      .FULL_BUILD(0)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_start_valid     (s_start_valid),
      .s_start_ready     (s_start_ready),
      .s_start_slot      (s_start_slot),
      .s_start_ring      (s_start_ring),
      .s_start_opcode    (s_start_opcode),
      .s_start_ctx       (s_start_ctx),
      .s_start_key       (s_start_key),
      .s_start_flags     (s_start_flags),
      .s_start_cofactor  (s_start_cofactor),
      .m_job_done_valid  (m_job_done_valid),
      .m_job_done_slot   (m_job_done_slot),
      .m_job_done_status (m_job_done_status),
      .kill_valid        (kill_valid),
      .kill_mask         (kill_mask),
      .ctx_state         (ctx_state),
      .ctx_busy          (ctx_busy),
      .ctx_nw_p          (ctx_nw_p),
      .ctx_nw_n          (ctx_nw_n),
      .ctx_bitlen_p      (ctx_bitlen_p),
      .ctx_bitlen_n      (ctx_bitlen_n),
      .ctx_aclass        (ctx_aclass),
      .ctx_form          (ctx_form),
      .ctx_eddsa         (ctx_eddsa),
      .m_ref_inc_valid   (m_ref_inc_valid),
      .m_ref_inc_ctx     (m_ref_inc_ctx),
      .m_ref_dec_valid   (m_ref_dec_valid),
      .m_ref_dec_ctx     (m_ref_dec_ctx),
      .m_load_begin_valid(m_load_begin_valid),
      .m_load_begin_ctx  (m_load_begin_ctx),
      .m_load_begin_form (m_load_begin_form),
      .m_load_end_valid  (m_load_end_valid),
      .m_load_end_ctx    (m_load_end_ctx),
      .m_load_end_ok     (m_load_end_ok),
      .m_mul_valid       (m_mul_valid),
      .m_mul_ready       (m_mul_ready),
      .m_mul_slot        (m_mul_slot),
      .m_mul_ctx         (m_mul_ctx),
      .m_mul_nw          (m_mul_nw),
      .m_mul_dst         (m_mul_dst),
      .m_mul_srca        (m_mul_srca),
      .m_mul_srcb        (m_mul_srcb),
      .m_mul_msel        (m_mul_msel),
      .m_mul_long        (m_mul_long),
      .m_mul_op          (m_mul_op),
      .m_mul_imm         (m_mul_imm),
      .m_mul_lane        (m_mul_lane),
      .m_mul_lctx        (m_mul_lctx),
      .long_ready        (long_ready),
      .m_alu_valid       (m_alu_valid),
      .m_alu_ready       (m_alu_ready),
      .m_alu_slot        (m_alu_slot),
      .m_alu_ctx         (m_alu_ctx),
      .m_alu_nw          (m_alu_nw),
      .m_alu_op          (m_alu_op),
      .m_alu_dst         (m_alu_dst),
      .m_alu_srca        (m_alu_srca),
      .m_alu_srcb        (m_alu_srcb),
      .m_alu_msel        (m_alu_msel),
      .m_alu_imm         (m_alu_imm),
      .m_aux_valid       (m_aux_valid),
      .m_aux_ready       (m_aux_ready),
      .m_aux_slot        (m_aux_slot),
      .m_aux_ctx         (m_aux_ctx),
      .m_aux_nw          (m_aux_nw),
      .m_aux_op          (m_aux_op),
      .m_aux_dst         (m_aux_dst),
      .m_aux_srca        (m_aux_srca),
      .m_aux_srcb        (m_aux_srcb),
      .m_aux_msel        (m_aux_msel),
      .m_aux_imm         (m_aux_imm),
      .s_ev_valid        (s_ev_valid),
      .s_ev_we           (s_ev_we),
      .s_ev_slot         (s_ev_slot),
      .s_ev_reg          (s_ev_reg),
      .s_done_valid      (s_done_valid),
      .s_done_slot       (s_done_slot),
      .s_done_status     (s_done_status),
      .s_done_fmask      (s_done_fmask),
      .s_done_fval       (s_done_fval),
      .s_done_idx_we     (s_done_idx_we),
      .s_done_idx_stream (s_done_idx_stream),
      .s_done_idx        (s_done_idx)
  );

  // Job requests and grants inside the sequencer
  wire [SLOTS-1:0] mul_request = dut.mul_arb_req;
  wire [SLOTS-1:0] alu_request = dut.alu_arb_req;
  wire [SLOTS-1:0] aux_request = dut.aux_arb_req;
  wire [SLOTS-1:0] mul_grant = dut.mul_arb_grant;
  wire [SLOTS-1:0] alu_grant = dut.alu_arb_grant;
  wire [SLOTS-1:0] aux_grant = dut.aux_arb_grant;
  wire [SLOTS*UNITS-1:0] job_unit = dut.job_unit;
  wire [SLOTS*MUL_UNITS-1:0] job_mul_unit = dut.job_mul_unit;
  wire [SLOTS*`ISK_REG_IDX_W-1:0] job_dst = dut.job_dst;
  wire [SLOTS*`ISK_UOP_OP_W-1:0] job_op = dut.job_op;
  wire mul_room = dut.mul_room;
  wire alu_room = dut.alu_room;
  wire aux_room = dut.aux_room;
  wire [UNITS-1:0] aux_unit_ok = dut.aux_unit_ok;
  wire [MUL_UNITS-1:0] mul_unit_ok = dut.mul_unit_ok;
  wire [MUL_UNITS-1:0] mul_valid = dut.mul_valid;
  wire [MUL_UNITS-1:0] mul_ready = {long_ready, m_mul_ready};
  wire mul_fire = |(mul_valid & mul_ready);

  // Assume what a job context guarantees on the checked port: a request only into the port
  // with room, and for MUL and AUX only toward one target that the sequencer marks usable
  genvar j;
  generate
    for (j = 0; j < SLOTS; j = j + 1) begin : g_job_contract
      wire [UNITS-1:0] unit = job_unit[j*UNITS+:UNITS];
      wire [MUL_UNITS-1:0] mul_unit = job_mul_unit[j*MUL_UNITS+:MUL_UNITS];
      always_comb begin
        assume (!rst_n || PORT != 0 || !mul_request[j] || (mul_room && (mul_unit & mul_unit_ok) != '0));
        assume (!rst_n || PORT != 0 || !mul_request[j] || (mul_unit & (mul_unit - 1'b1)) == '0);
        assume (!rst_n || PORT != 1 || !alu_request[j] || alu_room);
        assume (!rst_n || PORT != 2 || !aux_request[j] || (aux_room && (unit & aux_unit_ok) != '0));
        assume (!rst_n || PORT != 2 || !aux_request[j] || (unit & (unit - 1'b1)) == '0);
      end
    end
  endgenerate

  // Assume each unit takes a held micro-op within FAIR_STALL cycles
  logic [3:0] mul_stall;
  logic [3:0] alu_stall;
  logic [3:0] aux_stall;
  wire aux_fire = |(m_aux_valid & m_aux_ready);
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mul_stall <= '0;
      alu_stall <= '0;
      aux_stall <= '0;
    end else begin
      mul_stall <= (m_mul_valid && !mul_fire) ? mul_stall + 1'b1 : '0;
      alu_stall <= (m_alu_valid && !m_alu_ready) ? alu_stall + 1'b1 : '0;
      aux_stall <= ((|m_aux_valid) && !aux_fire) ? aux_stall + 1'b1 : '0;
    end
  end
  always_comb begin
    assume (!rst_n || PORT != 0 || mul_stall < 4'(FAIR_STALL) || mul_fire);
    assume (!rst_n || PORT != 1 || alu_stall < 4'(FAIR_STALL) || m_alu_ready);
    assume (!rst_n || PORT != 2 || aux_stall < 4'(FAIR_STALL) || aux_fire);
  end

  // Assume an AUX unit is never unready for more than FAIR_STALL cycles in a row, and that
  // its ready falls only after it takes a micro-op
  logic [UNITS-1:0][3:0] unit_low;
  logic [UNITS-1:0] ready_before;
  logic [UNITS-1:0] taken_before;
  always_ff @(posedge clk) begin
    ready_before <= m_aux_ready;
    taken_before <= m_aux_valid & m_aux_ready;
  end
  genvar u;
  generate
    for (u = 0; u < UNITS; u = u + 1) begin : g_unit_fair
      always_ff @(posedge clk) begin
        if (!rst_n || m_aux_ready[u]) unit_low[u] <= '0;
        else unit_low[u] <= unit_low[u] + 1'b1;
      end
      always_comb begin
        assume (!rst_n || PORT != 2 || unit_low[u] < 4'(FAIR_STALL) || m_aux_ready[u]);
        assume (!rst_n || PORT != 2 || !started || !ready_before[u] || taken_before[u] ||
                m_aux_ready[u]);
      end
    end
  endgenerate

  // Assume the same of each long context's ready, as isk_mmul promises
  localparam int LONG_TARGETS = MUL_UNITS - 1;
  logic [LONG_TARGETS-1:0][3:0] long_low;
  logic [LONG_TARGETS-1:0] long_ready_before;
  logic [LONG_TARGETS-1:0] long_taken_before;
  always_ff @(posedge clk) begin
    long_ready_before <= long_ready;
    long_taken_before <= mul_valid[MUL_UNITS-1:1] & long_ready;
  end
  generate
    for (u = 0; u < LONG_TARGETS; u = u + 1) begin : g_long_fair
      always_ff @(posedge clk) begin
        if (!rst_n || long_ready[u]) long_low[u] <= '0;
        else long_low[u] <= long_low[u] + 1'b1;
      end
      always_comb begin
        assume (!rst_n || PORT != 0 || long_low[u] < 4'(FAIR_STALL) || long_ready[u]);
        assume (!rst_n || PORT != 0 || !started || !long_ready_before[u] || long_taken_before[u] ||
                long_ready[u]);
      end
    end
  endgenerate

  // Pick the watched jobs once
  logic [`ISK_SLOT_W-1:0] watch_mul;
  logic [`ISK_SLOT_W-1:0] watch_alu;
  logic [`ISK_SLOT_W-1:0] watch_aux;
  logic [UNITS-1:0] watch_unit;
  logic [MUL_UNITS-1:0] watch_mul_unit;
  always_ff @(posedge clk) begin
    watch_mul <= started ? watch_mul : watch_pick_mul;
    watch_alu <= started ? watch_alu : watch_pick_alu;
    watch_aux <= started ? watch_aux : watch_pick_aux;
  end

  // Count, for each watched job, the cycles it requests and loses, the cycles it waits and
  // the current run of waiting cycles in which its port or unit cannot take its micro-op.
  // While it waits, the job keeps its micro-op: it requests in every cycle it can.
  logic mul_waiting;
  logic alu_waiting;
  logic aux_waiting;
  logic [WAIT_W-1:0] mul_losses;
  logic [WAIT_W-1:0] alu_losses;
  logic [WAIT_W-1:0] aux_losses;
  logic [WAIT_W-1:0] mul_cycles;
  logic [WAIT_W-1:0] alu_cycles;
  logic [WAIT_W-1:0] aux_cycles;
  logic [WAIT_W-1:0] mul_gap;
  logic [WAIT_W-1:0] alu_gap;
  logic [WAIT_W-1:0] aux_gap;
  wire [MUL_UNITS-1:0] mul_unit_now =
      mul_waiting ? watch_mul_unit : job_mul_unit[watch_mul*MUL_UNITS+:MUL_UNITS];
  wire mul_can = mul_room && (mul_unit_now & mul_unit_ok) != '0;
  // A short product waits only for room, so its wait is bounded in cycles as well
  wire mul_short = mul_unit_now[0];
  wire alu_can = alu_room;
  wire [UNITS-1:0] aux_unit_now = aux_waiting ? watch_unit : job_unit[watch_aux*UNITS+:UNITS];
  wire aux_can = aux_room && (aux_unit_now & aux_unit_ok) != '0;
  wire mul_pending = mul_waiting || mul_request[watch_mul];
  wire alu_pending = alu_waiting || alu_request[watch_alu];
  wire aux_pending = aux_waiting || aux_request[watch_aux];
  always_ff @(posedge clk) begin
    if (!rst_n || mul_grant[watch_mul]) begin
      mul_waiting <= 1'b0;
      mul_losses  <= '0;
      mul_cycles  <= '0;
      mul_gap     <= '0;
    end else if (mul_pending) begin
      mul_waiting <= 1'b1;
      if (mul_cycles != '1) mul_cycles <= mul_cycles + 1'b1;
      if (mul_request[watch_mul] && mul_losses != '1) mul_losses <= mul_losses + 1'b1;
      if (mul_can) mul_gap <= '0;
      else if (mul_gap != '1) mul_gap <= mul_gap + 1'b1;
    end
    if (!rst_n || alu_grant[watch_alu]) begin
      alu_waiting <= 1'b0;
      alu_losses  <= '0;
      alu_cycles  <= '0;
      alu_gap     <= '0;
    end else if (alu_pending) begin
      alu_waiting <= 1'b1;
      if (alu_cycles != '1) alu_cycles <= alu_cycles + 1'b1;
      if (alu_request[watch_alu] && alu_losses != '1) alu_losses <= alu_losses + 1'b1;
      if (alu_can) alu_gap <= '0;
      else if (alu_gap != '1) alu_gap <= alu_gap + 1'b1;
    end
    if (!rst_n || aux_grant[watch_aux]) begin
      aux_waiting <= 1'b0;
      aux_losses  <= '0;
      aux_cycles  <= '0;
      aux_gap     <= '0;
    end else if (aux_pending) begin
      aux_waiting <= 1'b1;
      if (aux_cycles != '1) aux_cycles <= aux_cycles + 1'b1;
      if (aux_request[watch_aux] && aux_losses != '1) aux_losses <= aux_losses + 1'b1;
      if (aux_can) aux_gap <= '0;
      else if (aux_gap != '1) aux_gap <= aux_gap + 1'b1;
    end
    if (!aux_waiting && aux_request[watch_aux]) begin
      watch_unit <= job_unit[watch_aux*UNITS+:UNITS];
    end
    if (!mul_waiting && mul_request[watch_mul]) begin
      watch_mul_unit <= job_mul_unit[watch_mul*MUL_UNITS+:MUL_UNITS];
    end
  end
  always_comb begin
    assume (!rst_n || PORT != 0 || !mul_waiting || !mul_can || mul_request[watch_mul]);
    assume (!rst_n || PORT != 0 || !mul_waiting || !mul_request[watch_mul] ||
            job_mul_unit[watch_mul*MUL_UNITS+:MUL_UNITS] == watch_mul_unit);
    assume (!rst_n || PORT != 1 || !alu_waiting || !alu_can || alu_request[watch_alu]);
    assume (!rst_n || PORT != 2 || !aux_waiting || !aux_can || aux_request[watch_aux]);
    assume (!rst_n || PORT != 2 || !aux_waiting || !aux_request[watch_aux] ||
            job_unit[watch_aux*UNITS+:UNITS] == watch_unit);
  end

  // Check each port buffer against a two-entry queue of slots, registers and operations
  localparam int TAG_W = `ISK_SLOT_W + `ISK_REG_IDX_W + `ISK_UOP_OP_W;
  logic [TAG_W+MUL_UNITS-1:0] mul_head;
  logic [TAG_W+MUL_UNITS-1:0] mul_next;
  logic [TAG_W-1:0] alu_head;
  logic [TAG_W-1:0] alu_next;
  logic [TAG_W+UNITS-1:0] aux_head;
  logic [TAG_W+UNITS-1:0] aux_next;
  logic [1:0] mul_count;
  logic [1:0] alu_count;
  logic [1:0] aux_count;

  // Name the winner of each port
  logic [`ISK_SLOT_W-1:0] mul_winner;
  logic [`ISK_SLOT_W-1:0] alu_winner;
  logic [`ISK_SLOT_W-1:0] aux_winner;
  always_comb begin
    mul_winner = '0;
    alu_winner = '0;
    aux_winner = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (mul_grant[s]) mul_winner = `ISK_SLOT_W'(s);
      if (alu_grant[s]) alu_winner = `ISK_SLOT_W'(s);
      if (aux_grant[s]) aux_winner = `ISK_SLOT_W'(s);
    end
  end
  wire [TAG_W+MUL_UNITS-1:0] mul_tag_in = {
    mul_winner,
    job_dst[mul_winner*`ISK_REG_IDX_W+:`ISK_REG_IDX_W],
    job_op[mul_winner*`ISK_UOP_OP_W+:`ISK_UOP_OP_W],
    job_mul_unit[mul_winner*MUL_UNITS+:MUL_UNITS]
  };
  wire [TAG_W-1:0] alu_tag_in = {
    alu_winner,
    job_dst[alu_winner*`ISK_REG_IDX_W+:`ISK_REG_IDX_W],
    job_op[alu_winner*`ISK_UOP_OP_W+:`ISK_UOP_OP_W]
  };
  wire [TAG_W+UNITS-1:0] aux_tag_in = {
    aux_winner,
    job_dst[aux_winner*`ISK_REG_IDX_W+:`ISK_REG_IDX_W],
    job_op[aux_winner*`ISK_UOP_OP_W+:`ISK_UOP_OP_W],
    job_unit[aux_winner*UNITS+:UNITS]
  };
  wire [TAG_W+MUL_UNITS-1:0] mul_tag_out = {m_mul_slot, m_mul_dst, m_mul_op, mul_valid};
  wire [TAG_W-1:0] alu_tag_out = {m_alu_slot, m_alu_dst, m_alu_op};
  wire [TAG_W+UNITS-1:0] aux_tag_out = {m_aux_slot, m_aux_dst, m_aux_op, m_aux_valid};

  wire mul_push = |mul_grant;
  wire alu_push = |alu_grant;
  wire aux_push = |aux_grant;
  wire mul_pop = mul_fire;
  wire alu_pop = m_alu_valid && m_alu_ready;
  wire aux_pop = aux_fire;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mul_count <= '0;
      alu_count <= '0;
      aux_count <= '0;
    end else begin
      mul_count <= mul_count + 2'(mul_push) - 2'(mul_pop);
      alu_count <= alu_count + 2'(alu_push) - 2'(alu_pop);
      aux_count <= aux_count + 2'(aux_push) - 2'(aux_pop);
    end
  end

  // Shift the reference queues: pop the head, then append the new micro-op
  always_ff @(posedge clk) begin
    if (mul_pop) mul_head <= mul_next;
    if (mul_push && mul_count - 2'(mul_pop) == 2'd0) mul_head <= mul_tag_in;
    if (mul_push) mul_next <= mul_tag_in;
    if (alu_pop) alu_head <= alu_next;
    if (alu_push && alu_count - 2'(alu_pop) == 2'd0) alu_head <= alu_tag_in;
    if (alu_push) alu_next <= alu_tag_in;
    if (aux_pop) aux_head <= aux_next;
    if (aux_push && aux_count - 2'(aux_pop) == 2'd0) aux_head <= aux_tag_in;
    if (aux_push) aux_next <= aux_tag_in;
  end

  // Read each port's issue order: order(rank, a, k) is set when job a goes ahead of job k
  function automatic logic order(input logic [SLOTS*SLOTS-1:0] rank, input int a, input int k);
    if (a < k) return rank[a*SLOTS+k];
    else if (a > k) return !rank[k*SLOTS+a];
    else return 1'b0;
  endfunction

  // Count the jobs ahead of a watched one and check that the order has no cycle
  function automatic logic [WAIT_W-1:0] ahead(input logic [SLOTS*SLOTS-1:0] rank, input int j);
    logic [WAIT_W-1:0] count;
    count = '0;
    for (int k = 0; k < SLOTS; k++) begin
      if (k != j && order(rank, k, j)) count = count + 1'b1;
    end
    return count;
  endfunction

  function automatic logic ordered(input logic [SLOTS*SLOTS-1:0] rank);
    logic ok;
    ok = 1'b1;
    for (int a = 0; a < SLOTS; a++) begin
      for (int b = 0; b < SLOTS; b++) begin
        for (int c = 0; c < SLOTS; c++) begin
          if (a != b && b != c && a != c && order(
                  rank, a, b
              ) && order(
                  rank, b, c
              ) && !order(
                  rank, a, c
              )) begin
            ok = 1'b0;
          end
        end
      end
    end
    return ok;
  endfunction

  wire [SLOTS*SLOTS-1:0] mul_before = dut.u_mul_issue.u_arb.before_reg;
  wire [SLOTS*SLOTS-1:0] alu_before = dut.u_alu_issue.u_arb.before_reg;
  wire [SLOTS*SLOTS-1:0] aux_before = dut.u_aux_issue.u_arb.before_reg;

  // Name the buffer registers the queues are checked against
  localparam int COMMON_W = `ISK_SLOT_W + `ISK_CTX_W + `ISK_NW_W + 3 * `ISK_REG_IDX_W + 1;
  localparam int MUL_OP_LO = `ISK_LIMM_W + `ISK_LANE_W + `ISK_LCTX_W;
  localparam int MUL_PAYLOAD_W = COMMON_W + 1 + `ISK_UOP_OP_W + MUL_OP_LO;
  localparam int ALU_PAYLOAD_W = COMMON_W + `ISK_UOP_OP_W + `ISK_UOP_IMM_W;
  localparam int DST_BELOW = `ISK_SLOT_W + `ISK_CTX_W + `ISK_NW_W + `ISK_REG_IDX_W;
  localparam int MUL_DST_LO = MUL_PAYLOAD_W - DST_BELOW;
  localparam int ALU_DST_LO = ALU_PAYLOAD_W - DST_BELOW;
  localparam int ALU_OP_LO = `ISK_UOP_IMM_W;
  wire [MUL_PAYLOAD_W-1:0] mul_skid = dut.u_mul_issue.u_port.skid_payload_reg;
  wire [ALU_PAYLOAD_W-1:0] alu_skid = dut.u_alu_issue.u_port.skid_payload_reg;
  wire [ALU_PAYLOAD_W-1:0] aux_skid = dut.u_aux_issue.u_port.skid_payload_reg;
  wire [TAG_W+MUL_UNITS-1:0] mul_skid_tag = {
    mul_skid[MUL_PAYLOAD_W-1-:`ISK_SLOT_W],
    mul_skid[MUL_DST_LO+:`ISK_REG_IDX_W],
    mul_skid[MUL_OP_LO+:`ISK_UOP_OP_W],
    dut.mul_skid_unit
  };
  wire [TAG_W-1:0] alu_skid_tag = {
    alu_skid[ALU_PAYLOAD_W-1-:`ISK_SLOT_W],
    alu_skid[ALU_DST_LO+:`ISK_REG_IDX_W],
    alu_skid[ALU_OP_LO+:`ISK_UOP_OP_W]
  };
  wire [TAG_W+UNITS-1:0] aux_skid_tag = {
    aux_skid[ALU_PAYLOAD_W-1-:`ISK_SLOT_W],
    aux_skid[ALU_DST_LO+:`ISK_REG_IDX_W],
    aux_skid[ALU_OP_LO+:`ISK_UOP_OP_W],
    dut.aux_skid_unit
  };
  wire mul_held = |dut.mul_skid_unit;
  wire alu_held = dut.alu_skid_valid;
  wire aux_held = |dut.aux_skid_unit;

  generate
    if (PORT == 0) begin : g_check_mul
      always_comb begin
        // Grant at most one job, and only a requester
        assert (!rst_n || (mul_grant & (mul_grant - 1'b1)) == '0);
        assert (!rst_n || (mul_grant & ~mul_request) == '0);
        assert (!rst_n || (mul_grant != '0) == (mul_request != '0));

        // Hold at most two micro-ops and present the oldest, in grant order
        assert (!rst_n || mul_count <= 2'd2);
        assert (!rst_n || m_mul_valid == (mul_count != '0));
        assert (!rst_n || !m_mul_valid || mul_tag_out == mul_head);
        assert (!rst_n || mul_count == 2'(m_mul_valid) + 2'(mul_held));
        assert (!rst_n || mul_count != 2'd2 || mul_skid_tag == mul_next);
        assert (!rst_n || !mul_held || (m_mul_valid));
        assert (!rst_n || mul_room == !mul_held);

        // Present a long micro-op only to a ready long context, so that it never holds the port
        assert (!rst_n || (mul_valid[MUL_UNITS-1:1] & ~long_ready) == '0);
        assert (!rst_n || (dut.mul_skid_unit[MUL_UNITS-1:1] & ~long_ready) == '0);
        assert (!rst_n || (mul_unit_ok[MUL_UNITS-1:1] & ~long_ready) == '0);
        assert (!rst_n || mul_unit_ok[0]);
        assert (!rst_n || !mul_waiting ||
                (watch_mul_unit != '0 && (watch_mul_unit & (watch_mul_unit - 1'b1)) == '0));
        assert (!rst_n || mul_waiting || (mul_losses == '0 && mul_cycles == '0 && mul_gap == '0));

        // Issue a job within SLOTS cycles in which it requests, and a short product within
        // MUL_LIMIT cycles, through the bounded run of cycles in which it cannot request
        assert (!rst_n || ordered(mul_before));
        assert (!rst_n || mul_losses + ahead(mul_before, watch_mul) <= WAIT_W'(SLOTS - 1));
        assert (!rst_n || mul_losses < WAIT_W'(SLOTS));
        assert (!rst_n || mul_stall <= 4'(FAIR_STALL));
        assert (!rst_n || !mul_short || mul_room || !mul_waiting || 4'(mul_gap) < mul_stall);
        assert (!rst_n || !mul_short || mul_gap <= WAIT_W'(MUL_GAP));
        assert (!rst_n || !mul_short ||
                32'(mul_cycles) <= (MUL_GAP + 1) * 32'(mul_losses) + 32'(mul_gap));
        assert (!rst_n || !mul_short || mul_cycles < WAIT_W'(MUL_LIMIT));
      end
      always_comb begin
        cover (rst_n && mul_count == 2'd2);
        cover (rst_n && mul_losses == WAIT_W'(SLOTS - 1) && mul_grant[watch_mul]);
        cover (rst_n && m_mul_valid && !m_mul_long && !m_mul_ready &&
               dut.mul_skid_unit[MUL_UNITS-1:1] != '0);
      end
    end else if (PORT == 1) begin : g_check_alu
      always_comb begin
        assert (!rst_n || (alu_grant & (alu_grant - 1'b1)) == '0);
        assert (!rst_n || (alu_grant & ~alu_request) == '0);
        assert (!rst_n || (alu_grant != '0) == (alu_request != '0));
        assert (!rst_n || alu_count <= 2'd2);
        assert (!rst_n || m_alu_valid == (alu_count != '0));
        assert (!rst_n || !m_alu_valid || alu_tag_out == alu_head);
        assert (!rst_n || alu_count == 2'(m_alu_valid) + 2'(alu_held));
        assert (!rst_n || alu_count != 2'd2 || alu_skid_tag == alu_next);
        assert (!rst_n || !alu_held || (m_alu_valid));
        assert (!rst_n || alu_room == !alu_held);
        assert (!rst_n || ordered(alu_before));
        assert (!rst_n || alu_losses + ahead(alu_before, watch_alu) <= WAIT_W'(SLOTS - 1));
        assert (!rst_n || alu_losses < WAIT_W'(SLOTS));
        assert (!rst_n || alu_stall <= 4'(FAIR_STALL));
        assert (!rst_n || alu_room || !alu_waiting || 4'(alu_gap) < alu_stall);
        assert (!rst_n || alu_gap <= WAIT_W'(MUL_GAP));
        assert (!rst_n || 32'(alu_cycles) <= (MUL_GAP + 1) * 32'(alu_losses) + 32'(alu_gap));
        assert (!rst_n || alu_cycles < WAIT_W'(MUL_LIMIT));
      end
      always_comb begin
        cover (rst_n && alu_count == 2'd2);
        cover (rst_n && alu_losses == WAIT_W'(SLOTS - 1) && alu_grant[watch_alu]);
      end
    end else begin : g_check_aux
      always_comb begin
        assert (!rst_n || (aux_grant & (aux_grant - 1'b1)) == '0);
        assert (!rst_n || (aux_grant & ~aux_request) == '0);
        assert (!rst_n || (aux_grant != '0) == (aux_request != '0));
        assert (!rst_n || aux_count <= 2'd2);
        assert (!rst_n || (m_aux_valid != '0) == (aux_count != '0));
        assert (!rst_n || m_aux_valid == '0 || aux_tag_out == aux_head);
        assert (!rst_n || aux_count == 2'(m_aux_valid != '0) + 2'(aux_held));
        assert (!rst_n || aux_count != 2'd2 || aux_skid_tag == aux_next);
        assert (!rst_n || !aux_held || (m_aux_valid != '0));
        assert (!rst_n || aux_room == !aux_held);
        assert (!rst_n || ordered(aux_before));
        assert (!rst_n || aux_losses + ahead(aux_before, watch_aux) <= WAIT_W'(SLOTS - 1));
        assert (!rst_n || aux_losses < WAIT_W'(SLOTS));
      end
      always_comb begin
        cover (rst_n && aux_count == 2'd2);
        cover (rst_n && aux_losses == WAIT_W'(SLOTS - 1) && aux_grant[watch_aux]);
      end
    end
  endgenerate

endmodule
