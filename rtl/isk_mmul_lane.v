// Montgomery multiplier lane
`include "isk_defs.vh"

module isk_mmul_lane #(
    parameter integer WORD_W      = 64,
    parameter integer CHUNK_WORDS = 4,
    parameter integer MAX_WORDS   = 9,
    parameter integer NW_W        = 4,
    parameter integer SLOT_W      = 4,
    parameter integer REG_IDX_W   = 5,
    parameter integer BEAT_IDX_W  = 2,
    parameter integer CTX_W       = 4,
    parameter integer CTXS        = 16,
    parameter integer GEN_W       = 4,
    parameter integer RD_LAT      = 3
) (
    input wire clk,
    input wire rst_n,

    // micro-op issue
    input  wire                 s_uop_valid,
    output wire                 s_uop_ready,
    input  wire [   SLOT_W-1:0] s_uop_slot,
    input  wire [    CTX_W-1:0] s_uop_ctx,
    input  wire [     NW_W-1:0] s_uop_nw,
    input  wire [REG_IDX_W-1:0] s_uop_dst,
    input  wire [REG_IDX_W-1:0] s_uop_srca,
    input  wire [REG_IDX_W-1:0] s_uop_srcb,
    input  wire                 s_uop_msel,
    output wire                 lane_idle,

    // long micro-ops, to the long context s_uop_lctx
    input  wire                     s_uop_long,
    input  wire [`ISK_UOP_OP_W-1:0] s_uop_op,
    input  wire [  `ISK_LIMM_W-1:0] s_uop_imm,
    input  wire [  `ISK_LCTX_W-1:0] s_uop_lctx,
    output wire [   `ISK_LCTXS-1:0] long_ready,

    // context load generations
    input wire [CTXS*GEN_W-1:0] ctx_gen,

    // modulus fetch, data two cycles after the handshake
    output wire                        m_mod_valid,
    input  wire                        m_mod_ready,
    output wire [           CTX_W-1:0] m_mod_ctx,
    output wire                        m_mod_msel,
    input  wire [WORD_W*MAX_WORDS-1:0] m_mod_m,
    input  wire [          WORD_W-1:0] m_mod_mprime,

    // operand memory read
    output wire                          m_rd_valid,
    input  wire                          m_rd_ready,
    output wire [            SLOT_W-1:0] m_rd_slot,
    output wire [         REG_IDX_W-1:0] m_rd_reg,
    output wire [        BEAT_IDX_W-1:0] m_rd_beat,
    output wire                          m_rd_final,
    input  wire                          m_rd_rsp_valid,
    input  wire [WORD_W*CHUNK_WORDS-1:0] m_rd_rsp_data,

    // operand memory write
    output wire                          m_wr_valid,
    input  wire                          m_wr_ready,
    output wire [            SLOT_W-1:0] m_wr_slot,
    output wire [         REG_IDX_W-1:0] m_wr_reg,
    output wire [        BEAT_IDX_W-1:0] m_wr_beat,
    output wire [WORD_W*CHUNK_WORDS-1:0] m_wr_data,
    output wire                          m_wr_final,

    // completion
    output wire                    m_done_valid,
    output wire [      SLOT_W-1:0] m_done_slot,
    output wire [`ISK_FLAGS_W-1:0] m_done_fmask,
    output wire [`ISK_FLAGS_W-1:0] m_done_fval,

    // a step entering the array
    output wire lane_busy
);

  localparam integer PHASES = 6;
  localparam integer PHASE_W = 3;
  localparam integer BUFS = 2 * PHASES;
  localparam integer BUF_W = PHASE_W + 1;
  localparam integer CHUNK_W = WORD_W * CHUNK_WORDS;
  localparam integer MAX_CHUNKS = (MAX_WORDS + CHUNK_WORDS - 1) / CHUNK_WORDS;
  localparam integer CHUNK_IDX_W = (MAX_CHUNKS > 1) ? $clog2(MAX_CHUNKS) : 1;
  localparam integer CHUNK_SHIFT = $clog2(CHUNK_WORDS);
  localparam integer MOD_W = WORD_W * MAX_WORDS;
  localparam integer ACC_W = WORD_W * (MAX_WORDS + 1) + 2;
  localparam integer MOD_LAT = 2;
  localparam integer LQ_DEPTH = 8;
  localparam integer LQ_PTR_W = 3;
  localparam integer TAG_W = 1 + BUF_W + SLOT_W + REG_IDX_W + BEAT_IDX_W;
  localparam integer LAST_PHASE = PHASES - 1;
  localparam [PHASE_W:0] PHASE_COUNT = PHASES[PHASE_W:0];
  // Turns from accept to the last operand beat, for k beats to read per source, ahead and own
  localparam integer LEAD_1 = (RD_LAT + 2) % PHASES;
  localparam integer LEAD_2 = (RD_LAT + 4) % PHASES;
  localparam integer LEAD_3 = (RD_LAT + 6) % PHASES;
  localparam integer LEAD_4 = (RD_LAT + 8) % PHASES;
  localparam integer LEAD_6 = (RD_LAT + 12) % PHASES;
  localparam integer LEAD_9 = (RD_LAT + 18) % PHASES;

  // Phase state: running multiplication
  reg                   cur_valid_reg     [0:PHASES-1];
  reg [     SLOT_W-1:0] cur_slot_reg      [0:PHASES-1];
  reg [  REG_IDX_W-1:0] cur_dst_reg       [0:PHASES-1];
  reg [       NW_W-1:0] cur_nw_reg        [0:PHASES-1];
  reg [CHUNK_IDX_W-1:0] cur_last_chunk_reg[0:PHASES-1];
  reg                   cur_buf_reg       [0:PHASES-1];
  reg                   cur_mod_reg       [0:PHASES-1];
  reg [       NW_W-1:0] cur_iter_reg      [0:PHASES-1];
  reg                   cur_kind_reg      [0:PHASES-1];
  reg [CHUNK_IDX_W-1:0] cur_chunk_reg     [0:PHASES-1];

  // Phase state: next multiplication
  reg                   nxt_valid_reg     [0:PHASES-1];
  reg [     SLOT_W-1:0] nxt_slot_reg      [0:PHASES-1];
  reg [  REG_IDX_W-1:0] nxt_dst_reg       [0:PHASES-1];
  reg [       NW_W-1:0] nxt_nw_reg        [0:PHASES-1];
  reg [CHUNK_IDX_W-1:0] nxt_last_chunk_reg[0:PHASES-1];
  reg [  REG_IDX_W-1:0] nxt_srca_reg      [0:PHASES-1];
  reg [  REG_IDX_W-1:0] nxt_srcb_reg      [0:PHASES-1];
  reg [      CTX_W-1:0] nxt_ctx_reg       [0:PHASES-1];
  reg                   nxt_msel_reg      [0:PHASES-1];
  reg [      GEN_W-1:0] nxt_gen_reg       [0:PHASES-1];
  reg                   nxt_mod_reg       [0:PHASES-1];
  reg                   nxt_fetch_reg     [0:PHASES-1];
  reg                   nxt_read_wait_reg [0:PHASES-1];
  reg                   nxt_fetch_wait_reg[0:PHASES-1];

  // Modulus entries, two per phase
  reg                   mod_valid_reg     [  0:BUFS-1];
  reg [      CTX_W-1:0] mod_ctx_reg       [  0:BUFS-1];
  reg                   mod_msel_reg      [  0:BUFS-1];
  reg [      GEN_W-1:0] mod_gen_reg       [  0:BUFS-1];
  reg [      MOD_W-1:0] mod_m_reg         [  0:BUFS-1];
  reg [     WORD_W-1:0] mod_mprime_reg    [  0:BUFS-1];

  // Operand buffers, two per phase
  reg [      MOD_W-1:0] opa_reg           [  0:BUFS-1];
  reg [      MOD_W-1:0] opb_reg           [  0:BUFS-1];
  reg [     WORD_W-1:0] mi_reg            [0:PHASES-1];

  reg [    PHASE_W-1:0] dec_phase_reg;

  function automatic [PHASE_W-1:0] phase_ahead(input [PHASE_W-1:0] base, input [PHASE_W:0] ahead);
    reg [PHASE_W:0] sum;
    begin
      sum = {1'b0, base} + ahead;
      if (sum >= PHASE_COUNT) sum = sum - PHASE_COUNT;
      phase_ahead = sum[PHASE_W-1:0];
    end
  endfunction

  integer                   q;
  integer                   e;
  integer                   w;

  // Only the chunk bits of nw - 1 give the last chunk
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [       NW_W-1:0] uop_nw_less = s_uop_nw - 1'b1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [CHUNK_IDX_W-1:0] uop_last_chunk = uop_nw_less[CHUNK_SHIFT+:CHUNK_IDX_W];

  // Aim at the phase whose turn comes as the operands land
  // Reads start a cycle after accept and take two per beat for this and each queued load ahead.
  reg     [     LQ_PTR_W:0] lq_fill_reg;
  wire    [            1:0] aim_loads = (lq_fill_reg > 4'd2) ? 2'd3 : lq_fill_reg[1:0] + 2'd1;
  reg     [    PHASE_W-1:0] aim_phase;
  always @* begin
    case ({
      uop_last_chunk, aim_loads
    })
      4'b00_01: aim_phase = phase_ahead(dec_phase_reg, LEAD_1[PHASE_W:0]);
      4'b00_10, 4'b01_01: aim_phase = phase_ahead(dec_phase_reg, LEAD_2[PHASE_W:0]);
      4'b00_11, 4'b10_01: aim_phase = phase_ahead(dec_phase_reg, LEAD_3[PHASE_W:0]);
      4'b01_10: aim_phase = phase_ahead(dec_phase_reg, LEAD_4[PHASE_W:0]);
      4'b01_11, 4'b10_10: aim_phase = phase_ahead(dec_phase_reg, LEAD_6[PHASE_W:0]);
      default: aim_phase = phase_ahead(dec_phase_reg, LEAD_9[PHASE_W:0]);
    endcase
  end

  // Close phases 4 and 5 to new products while a long product runs
  wire long_hold;
  reg  phase_open[0:PHASES-1];
  always @* begin
    for (q = 0; q < PHASES; q = q + 1) phase_open[q] = !nxt_valid_reg[q] && !(long_hold && q >= 4);
  end

  // Pick a phase for a new multiplication, idle ones first
  reg [PHASE_W-1:0] pick_phase;
  reg               pick_found_idle;
  reg               pick_found_free;
  reg [  PHASE_W:0] probe;
  always @* begin
    pick_phase = {PHASE_W{1'b0}};
    pick_found_idle = 1'b0;
    pick_found_free = 1'b0;
    for (q = 0; q < PHASES; q = q + 1) begin
      probe = {1'b0, aim_phase} + q[PHASE_W:0];
      if (probe >= PHASE_COUNT) probe = probe - PHASE_COUNT;
      if (phase_open[probe[PHASE_W-1:0]]) begin
        if (!cur_valid_reg[probe[PHASE_W-1:0]]) begin
          if (!pick_found_idle) begin
            pick_phase = probe[PHASE_W-1:0];
            pick_found_idle = 1'b1;
          end
        end else if (!pick_found_idle && !pick_found_free) begin
          pick_phase = probe[PHASE_W-1:0];
          pick_found_free = 1'b1;
        end
      end
    end
  end

  // Form ready and idle from the phase flags alone
  // The search above probes every phase, so they do not depend on the aimed phase, but built from
  // the search they would wait for the issued word count, which arrives late from the sequencer.
  reg any_free;
  reg any_idle;
  always @* begin
    any_free = 1'b0;
    any_idle = 1'b0;
    for (q = 0; q < PHASES; q = q + 1) begin
      if (phase_open[q]) any_free = 1'b1;
      if (phase_open[q] && !cur_valid_reg[q]) any_idle = 1'b1;
    end
  end

  assign s_uop_ready = any_free;
  assign lane_idle   = any_idle;

  // The lane is empty when no phase holds a running or a waiting multiplication. A product that an
  // empty lane accepts always fetches its modulus, and an empty lane drops every cached modulus, so
  // that the first products of a job that runs alone meet the same cache whatever ran before.
  reg lane_empty;
  always @* begin
    lane_empty = 1'b1;
    for (q = 0; q < PHASES; q = q + 1) begin
      if (cur_valid_reg[q] || nxt_valid_reg[q]) lane_empty = 1'b0;
    end
  end

  wire accept = s_uop_valid && !s_uop_long && any_free;

  // Restart the phase counter while the lane is empty and takes nothing, so that a job alone meets
  // the same phase whatever ran before. A product taken this cycle was aimed from the running count.
  wire phase_restart = lane_empty && !accept;
  wire [GEN_W-1:0] uop_gen = ctx_gen[s_uop_ctx*GEN_W+:GEN_W];
  wire [BUF_W-1:0] pick_entry0 = {pick_phase, 1'b0};
  wire [BUF_W-1:0] pick_entry1 = {pick_phase, 1'b1};
  wire hit0 = !lane_empty && mod_valid_reg[pick_entry0] && mod_ctx_reg[pick_entry0] == s_uop_ctx &&
      mod_msel_reg[pick_entry0] == s_uop_msel && mod_gen_reg[pick_entry0] == uop_gen;
  wire hit1 = !lane_empty && mod_valid_reg[pick_entry1] && mod_ctx_reg[pick_entry1] == s_uop_ctx &&
      mod_msel_reg[pick_entry1] == s_uop_msel && mod_gen_reg[pick_entry1] == uop_gen;
  wire pick_mod = hit0 ? 1'b0 : hit1 ? 1'b1 : !cur_mod_reg[pick_phase];
  wire pick_fetch = !(hit0 || hit1);

  // Load queue of phases waiting for operands
  reg [PHASE_W-1:0] lq_phase_reg[0:LQ_DEPTH-1];
  reg [LQ_PTR_W-1:0] lq_wr_reg;
  reg [LQ_PTR_W-1:0] lq_rd_reg;
  reg rd_second_reg;
  reg [BEAT_IDX_W-1:0] rd_beat_reg;
  reg rd_done_reg;
  reg fetch_sent_reg;

  wire head_valid = lq_fill_reg != {(LQ_PTR_W + 1) {1'b0}};
  wire [PHASE_W-1:0] head_phase = lq_phase_reg[lq_rd_reg];
  wire head_same = nxt_srca_reg[head_phase] == nxt_srcb_reg[head_phase];
  wire [BEAT_IDX_W-1:0] head_last_beat = {
    {(BEAT_IDX_W - CHUNK_IDX_W) {1'b0}}, nxt_last_chunk_reg[head_phase]
  };
  wire ec_rd_valid;
  wire ec_rd_ready;
  wire rd_handshake = ec_rd_valid && ec_rd_ready;
  wire ec_rd_final = rd_beat_reg == head_last_beat;
  wire rd_finish = rd_handshake && ec_rd_final && (rd_second_reg || head_same);
  wire head_fetch = nxt_fetch_reg[head_phase];
  wire fetch_handshake = m_mod_valid && m_mod_ready;
  wire lq_pop = head_valid && (rd_done_reg || rd_finish) &&
      (!head_fetch || fetch_sent_reg || fetch_handshake);

  assign ec_rd_valid = head_valid && !rd_done_reg;
  wire [SLOT_W-1:0] ec_rd_slot = nxt_slot_reg[head_phase];
  wire [REG_IDX_W-1:0] ec_rd_reg = rd_second_reg ? nxt_srcb_reg[head_phase] :
      nxt_srca_reg[head_phase];
  wire [BEAT_IDX_W-1:0] ec_rd_beat = rd_beat_reg;

  assign m_mod_valid = head_valid && head_fetch && !fetch_sent_reg;
  assign m_mod_ctx   = nxt_ctx_reg[head_phase];
  assign m_mod_msel  = nxt_msel_reg[head_phase];

  // Walk the head's reads and fetch
  always @(posedge clk) begin
    if (!rst_n) begin
      lq_wr_reg      <= {LQ_PTR_W{1'b0}};
      lq_rd_reg      <= {LQ_PTR_W{1'b0}};
      lq_fill_reg    <= {(LQ_PTR_W + 1) {1'b0}};
      rd_second_reg  <= 1'b0;
      rd_beat_reg    <= {BEAT_IDX_W{1'b0}};
      rd_done_reg    <= 1'b0;
      fetch_sent_reg <= 1'b0;
    end else begin
      if (accept) lq_wr_reg <= lq_wr_reg + 1'b1;
      if (lq_pop) lq_rd_reg <= lq_rd_reg + 1'b1;
      lq_fill_reg <= lq_fill_reg + {{LQ_PTR_W{1'b0}}, accept} - {{LQ_PTR_W{1'b0}}, lq_pop};
      if (lq_pop) begin
        rd_second_reg  <= 1'b0;
        rd_beat_reg    <= {BEAT_IDX_W{1'b0}};
        rd_done_reg    <= 1'b0;
        fetch_sent_reg <= 1'b0;
      end else begin
        if (rd_handshake) begin
          if (rd_finish) begin
            rd_done_reg <= 1'b1;
          end else if (ec_rd_final) begin
            rd_second_reg <= 1'b1;
            rd_beat_reg   <= {BEAT_IDX_W{1'b0}};
          end else begin
            rd_beat_reg <= rd_beat_reg + 1'b1;
          end
        end
        if (fetch_handshake) fetch_sent_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (accept) lq_phase_reg[lq_wr_reg] <= pick_phase;
  end

  // Track read data and modulus data in flight
  reg                      rsp_valid_reg  [ 0:RD_LAT-1];
  reg     [   PHASE_W-1:0] rsp_phase_reg  [ 0:RD_LAT-1];
  reg                      rsp_write_a_reg[ 0:RD_LAT-1];
  reg                      rsp_write_b_reg[ 0:RD_LAT-1];
  reg     [BEAT_IDX_W-1:0] rsp_beat_reg   [ 0:RD_LAT-1];
  reg                      rsp_last_reg   [ 0:RD_LAT-1];
  reg                      fetch_valid_reg[0:MOD_LAT-1];
  reg     [   PHASE_W-1:0] fetch_phase_reg[0:MOD_LAT-1];

  integer                  stage;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (stage = 0; stage < RD_LAT; stage = stage + 1) rsp_valid_reg[stage] <= 1'b0;
      for (stage = 0; stage < MOD_LAT; stage = stage + 1) fetch_valid_reg[stage] <= 1'b0;
    end else begin
      rsp_valid_reg[0]   <= rd_handshake;
      fetch_valid_reg[0] <= fetch_handshake;
      for (stage = 1; stage < RD_LAT; stage = stage + 1) begin
        rsp_valid_reg[stage] <= rsp_valid_reg[stage-1];
      end
      for (stage = 1; stage < MOD_LAT; stage = stage + 1) begin
        fetch_valid_reg[stage] <= fetch_valid_reg[stage-1];
      end
    end
    rsp_phase_reg[0]   <= head_phase;
    rsp_write_a_reg[0] <= !rd_second_reg;
    rsp_write_b_reg[0] <= rd_second_reg || head_same;
    rsp_beat_reg[0]    <= rd_beat_reg;
    rsp_last_reg[0]    <= rd_finish;
    fetch_phase_reg[0] <= head_phase;
    for (stage = 1; stage < RD_LAT; stage = stage + 1) begin
      rsp_phase_reg[stage]   <= rsp_phase_reg[stage-1];
      rsp_write_a_reg[stage] <= rsp_write_a_reg[stage-1];
      rsp_write_b_reg[stage] <= rsp_write_b_reg[stage-1];
      rsp_beat_reg[stage]    <= rsp_beat_reg[stage-1];
      rsp_last_reg[stage]    <= rsp_last_reg[stage-1];
    end
    for (stage = 1; stage < MOD_LAT; stage = stage + 1) begin
      fetch_phase_reg[stage] <= fetch_phase_reg[stage-1];
    end
  end

  wire                  rsp_valid = rsp_valid_reg[RD_LAT-1];
  wire [   PHASE_W-1:0] rsp_phase = rsp_phase_reg[RD_LAT-1];
  wire [     BUF_W-1:0] rsp_buf = {rsp_phase, !cur_buf_reg[rsp_phase]};
  wire [BEAT_IDX_W-1:0] rsp_beat = rsp_beat_reg[RD_LAT-1];
  wire [      NW_W-1:0] rsp_nw = nxt_nw_reg[rsp_phase];
  wire                  fetch_valid = fetch_valid_reg[MOD_LAT-1];
  wire [   PHASE_W-1:0] fetch_phase = fetch_phase_reg[MOD_LAT-1];
  wire [     BUF_W-1:0] fetch_entry = {fetch_phase, nxt_mod_reg[fetch_phase]};

  // Read data timing is tracked locally; the checker compares it with the port
  wire                  unused_rsp_valid = m_rd_rsp_valid;
  wire                  long_rsp_expected;
  wire                  unused_long_rsp = long_rsp_expected;

  // Store read beats, clearing words from nw up
  always @(posedge clk) begin
    if (rsp_valid) begin
      for (w = 0; w < MAX_WORDS; w = w + 1) begin
        if ({{(32 - BEAT_IDX_W) {1'b0}}, rsp_beat} == (w >> CHUNK_SHIFT)) begin
          if (rsp_write_a_reg[RD_LAT-1]) begin
            opa_reg[rsp_buf][w*WORD_W+:WORD_W] <= (w < rsp_nw) ?
                m_rd_rsp_data[(w & (CHUNK_WORDS - 1))*WORD_W+:WORD_W] : {WORD_W{1'b0}};
          end
          if (rsp_write_b_reg[RD_LAT-1]) begin
            opb_reg[rsp_buf][w*WORD_W+:WORD_W] <= (w < rsp_nw) ?
                m_rd_rsp_data[(w & (CHUNK_WORDS - 1))*WORD_W+:WORD_W] : {WORD_W{1'b0}};
          end
        end
      end
    end
    if (fetch_valid) begin
      mod_m_reg[fetch_entry]      <= m_mod_m;
      mod_mprime_reg[fetch_entry] <= m_mod_mprime;
    end
  end

  // Decide the step of the phase in turn
  wire [PHASE_W-1:0] dq = dec_phase_reg;
  wire dq_run = cur_valid_reg[dq];
  wire [NW_W-1:0] dq_iter_next = cur_iter_reg[dq] + 1'b1;
  wire dq_last = dq_iter_next == cur_nw_reg[dq] && cur_kind_reg[dq] &&
      cur_chunk_reg[dq] == cur_last_chunk_reg[dq];
  wire credit_ok;
  wire issue_run = dq_run && (!dq_last || credit_ok);

  // Start as the last operand beat or the modulus lands, because the step reads them a cycle later
  wire dq_read_ready = !nxt_read_wait_reg[dq] ||
      (rsp_valid && rsp_last_reg[RD_LAT-1] && rsp_phase == dq);
  wire dq_fetch_ready = !nxt_fetch_wait_reg[dq] || (fetch_valid && fetch_phase == dq);
  wire issue_start = !dq_run && nxt_valid_reg[dq] && dq_read_ready && dq_fetch_ready;
  wire credit_take = issue_run && dq_last;

  // Give a turn that no phase uses to a long step
  wire long_step_req;
  wire long_grant = long_step_req && !issue_run && !issue_start;

  wire [NW_W-1:0] step_iter = issue_start ? {NW_W{1'b0}} : cur_iter_reg[dq];
  wire step_kind = issue_start ? 1'b0 : cur_kind_reg[dq];
  wire [CHUNK_IDX_W-1:0] step_chunk = issue_start ? {CHUNK_IDX_W{1'b0}} : cur_chunk_reg[dq];
  wire [CHUNK_IDX_W-1:0] step_last_chunk = issue_start ? nxt_last_chunk_reg[dq] :
      cur_last_chunk_reg[dq];
  wire step_chunk_end = step_chunk == step_last_chunk;

  reg s1_valid_reg;
  reg s1_long_reg;
  reg [PHASE_W-1:0] s1_phase_reg;
  reg [BUF_W-1:0] s1_buf_reg;
  reg [BUF_W-1:0] s1_mod_reg;
  reg s1_kind_reg;
  reg [CHUNK_IDX_W-1:0] s1_chunk_reg;
  reg [NW_W-1:0] s1_iter_reg;
  reg s1_first_reg;
  reg s1_last_reg;
  reg s1_shift_reg;
  reg [SLOT_W-1:0] s1_slot_reg;
  reg [REG_IDX_W-1:0] s1_dst_reg;
  reg [CHUNK_IDX_W-1:0] s1_last_chunk_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg  <= 1'b0;
      s1_long_reg   <= 1'b0;
      dec_phase_reg <= {PHASE_W{1'b0}};
    end else begin
      s1_valid_reg <= issue_run || issue_start || long_grant;
      s1_long_reg  <= long_grant;
      if (phase_restart || dec_phase_reg == LAST_PHASE[PHASE_W-1:0]) begin
        dec_phase_reg <= {PHASE_W{1'b0}};
      end else begin
        dec_phase_reg <= dec_phase_reg + 1'b1;
      end
    end
    s1_phase_reg      <= dq;
    s1_buf_reg        <= {dq, issue_start ? !cur_buf_reg[dq] : cur_buf_reg[dq]};
    s1_mod_reg        <= {dq, issue_start ? nxt_mod_reg[dq] : cur_mod_reg[dq]};
    s1_kind_reg       <= step_kind;
    s1_chunk_reg      <= step_chunk;
    s1_iter_reg       <= step_iter;
    s1_first_reg      <= issue_start;
    s1_last_reg       <= dq_last && !issue_start;
    s1_shift_reg      <= step_kind && step_chunk_end;
    s1_slot_reg       <= issue_start ? nxt_slot_reg[dq] : cur_slot_reg[dq];
    s1_dst_reg        <= issue_start ? nxt_dst_reg[dq] : cur_dst_reg[dq];
    s1_last_chunk_reg <= step_last_chunk;
  end

  // Update the phase state
  always @(posedge clk) begin
    if (!rst_n) begin
      for (q = 0; q < PHASES; q = q + 1) begin
        cur_valid_reg[q]      <= 1'b0;
        cur_buf_reg[q]        <= 1'b0;
        cur_mod_reg[q]        <= 1'b0;
        cur_iter_reg[q]       <= {NW_W{1'b0}};
        cur_kind_reg[q]       <= 1'b0;
        cur_chunk_reg[q]      <= {CHUNK_IDX_W{1'b0}};
        nxt_valid_reg[q]      <= 1'b0;
        nxt_read_wait_reg[q]  <= 1'b0;
        nxt_fetch_wait_reg[q] <= 1'b0;
      end
      for (e = 0; e < BUFS; e = e + 1) mod_valid_reg[e] <= 1'b0;
    end else begin
      // Drop entries whose context was reloaded, and every entry while the lane is empty
      // The modulus words stay, since the output stage may still resolve the last product with them.
      for (e = 0; e < BUFS; e = e + 1) begin
        if (ctx_gen[mod_ctx_reg[e]*GEN_W+:GEN_W] != mod_gen_reg[e]) mod_valid_reg[e] <= 1'b0;
        if (lane_empty) mod_valid_reg[e] <= 1'b0;
      end

      // Advance the phase in turn
      if (issue_run || issue_start) begin
        if (step_chunk_end) begin
          cur_chunk_reg[dq] <= {CHUNK_IDX_W{1'b0}};
          cur_kind_reg[dq]  <= !step_kind;
          cur_iter_reg[dq]  <= step_kind ? step_iter + 1'b1 : step_iter;
        end else begin
          cur_chunk_reg[dq] <= step_chunk + 1'b1;
          cur_kind_reg[dq]  <= step_kind;
          cur_iter_reg[dq]  <= step_iter;
        end
      end
      if (issue_start) begin
        cur_valid_reg[dq] <= 1'b1;
        cur_buf_reg[dq]   <= !cur_buf_reg[dq];
        cur_mod_reg[dq]   <= nxt_mod_reg[dq];
        nxt_valid_reg[dq] <= 1'b0;
      end else if (credit_take) begin
        cur_valid_reg[dq] <= 1'b0;
      end

      // Take a new multiplication
      if (accept) begin
        nxt_valid_reg[pick_phase]      <= 1'b1;
        nxt_read_wait_reg[pick_phase]  <= 1'b1;
        nxt_fetch_wait_reg[pick_phase] <= pick_fetch;
        if (pick_fetch) mod_valid_reg[{pick_phase, pick_mod}] <= 1'b0;
      end

      // Mark loads complete
      if (rsp_valid && rsp_last_reg[RD_LAT-1]) nxt_read_wait_reg[rsp_phase] <= 1'b0;
      if (fetch_valid) begin
        nxt_fetch_wait_reg[fetch_phase] <= 1'b0;
        mod_valid_reg[fetch_entry] <= ctx_gen[nxt_ctx_reg[fetch_phase]*GEN_W+:GEN_W] ==
            nxt_gen_reg[fetch_phase];
      end
    end
  end

  // Keep the fields of started and fetched multiplications
  always @(posedge clk) begin
    if (issue_start) begin
      cur_slot_reg[dq]       <= nxt_slot_reg[dq];
      cur_dst_reg[dq]        <= nxt_dst_reg[dq];
      cur_nw_reg[dq]         <= nxt_nw_reg[dq];
      cur_last_chunk_reg[dq] <= nxt_last_chunk_reg[dq];
    end
    if (accept) begin
      nxt_slot_reg[pick_phase]       <= s_uop_slot;
      nxt_dst_reg[pick_phase]        <= s_uop_dst;
      nxt_nw_reg[pick_phase]         <= s_uop_nw;
      nxt_last_chunk_reg[pick_phase] <= uop_last_chunk;
      nxt_srca_reg[pick_phase]       <= s_uop_srca;
      nxt_srcb_reg[pick_phase]       <= s_uop_srcb;
      nxt_ctx_reg[pick_phase]        <= s_uop_ctx;
      nxt_msel_reg[pick_phase]       <= s_uop_msel;
      nxt_gen_reg[pick_phase]        <= uop_gen;
      nxt_mod_reg[pick_phase]        <= pick_mod;
      nxt_fetch_reg[pick_phase]      <= pick_fetch;
    end
    if (fetch_valid) begin
      mod_ctx_reg[fetch_entry]  <= nxt_ctx_reg[fetch_phase];
      mod_msel_reg[fetch_entry] <= nxt_msel_reg[fetch_phase];
      mod_gen_reg[fetch_entry]  <= nxt_gen_reg[fetch_phase];
    end
  end

  // Select the step operands
  wire [MAX_CHUNKS*CHUNK_W-1:0] s1_a_wide;
  wire [MAX_CHUNKS*CHUNK_W-1:0] s1_m_wide;
  assign s1_a_wide[MOD_W-1:0] = opa_reg[s1_buf_reg];
  assign s1_m_wide[MOD_W-1:0] = mod_m_reg[s1_mod_reg];
  generate
    if (MAX_CHUNKS * CHUNK_W > MOD_W) begin : g_pad
      assign s1_a_wide[MAX_CHUNKS*CHUNK_W-1:MOD_W] = {(MAX_CHUNKS * CHUNK_W - MOD_W) {1'b0}};
      assign s1_m_wide[MAX_CHUNKS*CHUNK_W-1:MOD_W] = {(MAX_CHUNKS * CHUNK_W - MOD_W) {1'b0}};
    end
  endgenerate

  wire [MOD_W-1:0] s1_b_all = opb_reg[s1_buf_reg];
  reg [CHUNK_W-1:0] s1_x;
  reg [WORD_W-1:0] s1_b;
  integer c;
  always @* begin
    s1_x = {CHUNK_W{1'b0}};
    s1_b = {WORD_W{1'b0}};
    for (c = 0; c < MAX_CHUNKS; c = c + 1) begin
      if (s1_chunk_reg == c[CHUNK_IDX_W-1:0]) begin
        s1_x = s1_kind_reg ? s1_m_wide[c*CHUNK_W+:CHUNK_W] : s1_a_wide[c*CHUNK_W+:CHUNK_W];
      end
    end
    for (c = 0; c < MAX_WORDS; c = c + 1) begin
      if (s1_iter_reg == c[NW_W-1:0]) s1_b = s1_b_all[c*WORD_W+:WORD_W];
    end
  end

  wire [     WORD_W-1:0] s1_ec_y = s1_kind_reg ? mi_reg[s1_phase_reg] : s1_b;
  wire [    CHUNK_W-1:0] long_s1_x;
  wire [     WORD_W-1:0] long_s1_y;
  wire [    CHUNK_W-1:0] s1_step_x = s1_long_reg ? long_s1_x : s1_x;
  wire [     WORD_W-1:0] s1_y = s1_long_reg ? long_s1_y : s1_ec_y;

  reg                    s2_valid_reg;
  reg                    s2_long_reg;
  reg  [    CHUNK_W-1:0] s2_x_reg;
  reg  [     WORD_W-1:0] s2_y_reg;
  reg  [CHUNK_IDX_W-1:0] s2_chunk_reg;
  reg                    s2_first_reg;
  reg                    s2_shift_reg;
  reg  [      TAG_W-1:0] s2_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg <= 1'b0;
      s2_long_reg  <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
      s2_long_reg  <= s1_long_reg;
    end
    s2_x_reg <= s1_step_x;
    s2_y_reg <= s1_y;
    s2_chunk_reg <= s1_chunk_reg;
    s2_first_reg <= s1_first_reg;
    s2_shift_reg <= s1_shift_reg;
    s2_tag_reg <= {
      s1_last_reg,
      s1_mod_reg,
      s1_slot_reg,
      s1_dst_reg,
      {{(BEAT_IDX_W - CHUNK_IDX_W) {1'b0}}, s1_last_chunk_reg}
    };
  end

  assign lane_busy = s1_valid_reg;

  // Array and accumulator ring
  wire [        WORD_W-1:0] ring_sum_lo;
  wire [        WORD_W-1:0] ring_carry_lo;
  wire                      ring_cin;
  wire                      tap_valid;
  wire [CHUNK_W+WORD_W-1:0] prod_sum;
  wire [CHUNK_W+WORD_W-1:0] prod_carry;
  wire [         TAG_W-1:0] tap_tag;
  wire [         ACC_W-1:0] tap_sum;
  wire [         ACC_W-1:0] tap_carry;

  isk_mmul_array #(
      .WORD_W     (WORD_W),
      .CHUNK_WORDS(CHUNK_WORDS),
      .MAX_WORDS  (MAX_WORDS),
      .CHUNK_IDX_W(CHUNK_IDX_W),
      .TAG_W      (TAG_W)
  ) u_array (
      .clk          (clk),
      .rst_n        (rst_n),
      .step_valid   (s2_valid_reg),
      .step_long    (s2_long_reg),
      .step_x       (s2_x_reg),
      .step_y       (s2_y_reg),
      .step_chunk   (s2_chunk_reg),
      .step_first   (s2_first_reg),
      .step_shift   (s2_shift_reg),
      .step_tag     (s2_tag_reg),
      .ring_sum_lo  (ring_sum_lo),
      .ring_carry_lo(ring_carry_lo),
      .ring_cin     (ring_cin),
      .tap_valid    (tap_valid),
      .tap_tag      (tap_tag),
      .tap_sum      (tap_sum),
      .tap_carry    (tap_carry),
      .prod_sum     (prod_sum),
      .prod_carry   (prod_carry)
  );

  // Quotient side path, launched with the first A-step of each iteration
  // Long steps launch with the long context's accumulator word and m'
  wire mi_valid;
  wire [PHASE_W:0] mi_tag;
  wire [WORD_W-1:0] mi_value;
  wire long_s1_launch;
  wire long_s1_first;
  wire long_s1_lctx;
  wire [WORD_W-1:0] long_s1_b;
  wire [WORD_W-1:0] long_s1_mprime;
  wire [WORD_W-1:0] long_s1_t_sum;
  wire [WORD_W-1:0] long_s1_t_carry;
  wire long_s1_t_cin;
  wire ec_launch = s1_valid_reg && !s1_long_reg && !s1_kind_reg &&
      s1_chunk_reg == {CHUNK_IDX_W{1'b0}};

  isk_mmul_mi #(
      .WORD_W (WORD_W),
      .PHASE_W(PHASE_W + 1)
  ) u_mi (
      .clk(clk),
      .rst_n(rst_n),
      .launch_valid(ec_launch || (s1_long_reg && long_s1_launch)),
      .launch_phase  (s1_long_reg ? {1'b1, {(PHASE_W - 1) {1'b0}}, long_s1_lctx} :
                                    {1'b0, s1_phase_reg}),
      .launch_first(s1_long_reg ? long_s1_first : s1_first_reg),
      .launch_a0(s1_long_reg ? long_s1_x[WORD_W-1:0] : s1_a_wide[WORD_W-1:0]),
      .launch_b(s1_long_reg ? long_s1_b : s1_b),
      .launch_t_sum(s1_long_reg ? long_s1_t_sum : ring_sum_lo),
      .launch_t_carry(s1_long_reg ? long_s1_t_carry : ring_carry_lo),
      .launch_t_cin(s1_long_reg ? long_s1_t_cin : ring_cin),
      .launch_mprime(s1_long_reg ? long_s1_mprime : mod_mprime_reg[s1_mod_reg]),
      .mi_valid(mi_valid),
      .mi_phase(mi_tag),
      .mi_value(mi_value)
  );

  always @(posedge clk) begin
    if (mi_valid && !mi_tag[PHASE_W]) mi_reg[mi_tag[PHASE_W-1:0]] <= mi_value;
  end

  // Output stage
  wire                  ec_wr_valid;
  wire                  ec_wr_ready;
  wire [    SLOT_W-1:0] ec_wr_slot;
  wire [ REG_IDX_W-1:0] ec_wr_reg;
  wire [BEAT_IDX_W-1:0] ec_wr_beat;
  wire [   CHUNK_W-1:0] ec_wr_data;
  wire                  ec_wr_final;
  wire                  ec_done_valid;
  wire [    SLOT_W-1:0] ec_done_slot;
  wire                  tap_last = tap_tag[TAG_W-1];
  wire [     BUF_W-1:0] tap_mod = tap_tag[TAG_W-2-:BUF_W];
  wire [    SLOT_W-1:0] tap_slot = tap_tag[REG_IDX_W+BEAT_IDX_W+:SLOT_W];
  wire [ REG_IDX_W-1:0] tap_dst = tap_tag[BEAT_IDX_W+:REG_IDX_W];
  wire [BEAT_IDX_W-1:0] tap_last_beat = tap_tag[BEAT_IDX_W-1:0];

  isk_mmul_out #(
      .WORD_W     (WORD_W),
      .CHUNK_WORDS(CHUNK_WORDS),
      .MAX_WORDS  (MAX_WORDS),
      .BEAT_IDX_W (BEAT_IDX_W),
      .SLOT_W     (SLOT_W),
      .REG_IDX_W  (REG_IDX_W)
  ) u_out (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (tap_valid && tap_last),
      .in_sum      (tap_sum),
      .in_carry    (tap_carry),
      .in_modulus  (mod_m_reg[tap_mod]),
      .in_slot     (tap_slot),
      .in_dst      (tap_dst),
      .in_last_beat(tap_last_beat),
      .credit_take (credit_take),
      .credit_ok   (credit_ok),
      .m_wr_valid  (ec_wr_valid),
      .m_wr_ready  (ec_wr_ready),
      .m_wr_slot   (ec_wr_slot),
      .m_wr_reg    (ec_wr_reg),
      .m_wr_beat   (ec_wr_beat),
      .m_wr_data   (ec_wr_data),
      .m_wr_final  (ec_wr_final),
      .m_done_valid(ec_done_valid),
      .m_done_slot (ec_done_slot)
  );

  // Long mode, for lanes of four-word chunks
  wire                    long_rd_valid;
  wire                    long_rd_ready;
  wire [      SLOT_W-1:0] long_rd_slot;
  wire [   REG_IDX_W-1:0] long_rd_reg;
  wire [  BEAT_IDX_W-1:0] long_rd_beat;
  wire                    long_rd_final;
  wire                    long_wr_valid;
  wire                    long_wr_ready;
  wire [      SLOT_W-1:0] long_wr_slot;
  wire [   REG_IDX_W-1:0] long_wr_reg;
  wire [  BEAT_IDX_W-1:0] long_wr_beat;
  wire [     CHUNK_W-1:0] long_wr_data;
  wire                    long_wr_final;
  wire                    long_done_valid;
  wire [      SLOT_W-1:0] long_done_slot;
  wire [`ISK_FLAGS_W-1:0] long_done_fmask;
  wire [`ISK_FLAGS_W-1:0] long_done_fval;

  generate
    if (CHUNK_WORDS == `ISK_BEAT_WORDS) begin : g_long
      isk_mmul_long #(
          .WORD_W    (WORD_W),
          .SLOT_W    (SLOT_W),
          .REG_IDX_W (REG_IDX_W),
          .BEAT_IDX_W(BEAT_IDX_W),
          .RD_LAT    (RD_LAT)
      ) u_long (
          .clk          (clk),
          .rst_n        (rst_n),
          .s_valid      (s_uop_valid && s_uop_long),
          .s_lctx       (s_uop_lctx),
          .s_op         (s_uop_op),
          .s_imm        (s_uop_imm),
          .s_slot       (s_uop_slot),
          .s_dst        (s_uop_dst),
          .s_srca       (s_uop_srca),
          .s_srcb       (s_uop_srcb),
          .long_ready   (long_ready),
          .product_busy (long_hold),
          .step_req     (long_step_req),
          .step_grant   (long_grant),
          .s1_x         (long_s1_x),
          .s1_y         (long_s1_y),
          .s1_launch    (long_s1_launch),
          .s1_first     (long_s1_first),
          .s1_lctx      (long_s1_lctx),
          .s1_b         (long_s1_b),
          .s1_mprime    (long_s1_mprime),
          .s1_t_sum     (long_s1_t_sum),
          .s1_t_carry   (long_s1_t_carry),
          .s1_t_cin     (long_s1_t_cin),
          .prod_sum     (prod_sum),
          .prod_carry   (prod_carry),
          .mi_valid     (mi_valid && mi_tag[PHASE_W]),
          .mi_lctx      (mi_tag[0]),
          .mi_value     (mi_value),
          .m_rd_valid   (long_rd_valid),
          .m_rd_ready   (long_rd_ready),
          .m_rd_slot    (long_rd_slot),
          .m_rd_reg     (long_rd_reg),
          .m_rd_beat    (long_rd_beat),
          .m_rd_final   (long_rd_final),
          .m_rd_rsp_data(m_rd_rsp_data),
          .rsp_expected (long_rsp_expected),
          .m_wr_valid   (long_wr_valid),
          .m_wr_ready   (long_wr_ready),
          .m_wr_slot    (long_wr_slot),
          .m_wr_reg     (long_wr_reg),
          .m_wr_beat    (long_wr_beat),
          .m_wr_data    (long_wr_data),
          .m_wr_final   (long_wr_final),
          .done_valid   (long_done_valid),
          .done_ready   (!ec_done_valid),
          .done_slot    (long_done_slot),
          .done_fmask   (long_done_fmask),
          .done_fval    (long_done_fval)
      );
    end else begin : g_no_long
      // Leave long mode out of lanes of other chunk sizes; such a lane never takes a long micro-op
      wire unused_long = &{1'b0, s_uop_op, s_uop_imm, s_uop_lctx, prod_sum, prod_carry,
                           mi_tag[PHASE_W-1:0], long_s1_x, long_s1_y};
      assign long_ready        = {`ISK_LCTXS{1'b0}};
      assign long_hold         = 1'b0;
      assign long_step_req     = 1'b0;
      assign long_s1_x         = {CHUNK_W{1'b0}};
      assign long_s1_y         = {WORD_W{1'b0}};
      assign long_s1_launch    = 1'b0;
      assign long_s1_first     = 1'b0;
      assign long_s1_lctx      = 1'b0;
      assign long_s1_b         = {WORD_W{1'b0}};
      assign long_s1_mprime    = {WORD_W{1'b0}};
      assign long_s1_t_sum     = {WORD_W{1'b0}};
      assign long_s1_t_carry   = {WORD_W{1'b0}};
      assign long_s1_t_cin     = 1'b0;
      assign long_rd_valid     = 1'b0;
      assign long_rd_slot      = {SLOT_W{1'b0}};
      assign long_rd_reg       = {REG_IDX_W{1'b0}};
      assign long_rd_beat      = {BEAT_IDX_W{1'b0}};
      assign long_rd_final     = 1'b0;
      assign long_rsp_expected = 1'b0;
      assign long_wr_valid     = 1'b0;
      assign long_wr_slot      = {SLOT_W{1'b0}};
      assign long_wr_reg       = {REG_IDX_W{1'b0}};
      assign long_wr_beat      = {BEAT_IDX_W{1'b0}};
      assign long_wr_data      = {CHUNK_W{1'b0}};
      assign long_wr_final     = 1'b0;
      assign long_done_valid   = 1'b0;
      assign long_done_slot    = {SLOT_W{1'b0}};
      assign long_done_fmask   = {`ISK_FLAGS_W{1'b0}};
      assign long_done_fval    = {`ISK_FLAGS_W{1'b0}};
    end
  endgenerate

  // Share the read port, holding a refused request, elliptic-curve loads first
  reg  rd_lock_reg;
  reg  rd_long_reg;
  reg  rd_turn_reg;
  wire rd_long = rd_lock_reg ? rd_long_reg : long_rd_valid && (!ec_rd_valid || rd_turn_reg);
  assign m_rd_valid    = rd_long ? long_rd_valid : ec_rd_valid;
  assign m_rd_slot     = rd_long ? long_rd_slot : ec_rd_slot;
  assign m_rd_reg      = rd_long ? long_rd_reg : ec_rd_reg;
  assign m_rd_beat     = rd_long ? long_rd_beat : ec_rd_beat;
  assign m_rd_final    = rd_long ? long_rd_final : ec_rd_final;
  assign ec_rd_ready   = m_rd_ready && !rd_long;
  assign long_rd_ready = m_rd_ready && rd_long;

  // Share the write port the same way
  reg  wr_lock_reg;
  reg  wr_long_reg;
  reg  wr_turn_reg;
  wire wr_long = wr_lock_reg ? wr_long_reg : long_wr_valid && (!ec_wr_valid || wr_turn_reg);
  assign m_wr_valid    = wr_long ? long_wr_valid : ec_wr_valid;
  assign m_wr_slot     = wr_long ? long_wr_slot : ec_wr_slot;
  assign m_wr_reg      = wr_long ? long_wr_reg : ec_wr_reg;
  assign m_wr_beat     = wr_long ? long_wr_beat : ec_wr_beat;
  assign m_wr_data     = wr_long ? long_wr_data : ec_wr_data;
  assign m_wr_final    = wr_long ? long_wr_final : ec_wr_final;
  assign ec_wr_ready   = m_wr_ready && !wr_long;
  assign long_wr_ready = m_wr_ready && wr_long;

  // Alternate between the kinds while both wait
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_lock_reg <= 1'b0;
      rd_long_reg <= 1'b0;
      rd_turn_reg <= 1'b0;
      wr_lock_reg <= 1'b0;
      wr_long_reg <= 1'b0;
      wr_turn_reg <= 1'b0;
    end else begin
      rd_lock_reg <= m_rd_valid && !m_rd_ready;
      rd_long_reg <= rd_long;
      if (m_rd_valid && m_rd_ready) rd_turn_reg <= !rd_long;
      wr_lock_reg <= m_wr_valid && !m_wr_ready;
      wr_long_reg <= wr_long;
      if (m_wr_valid && m_wr_ready) wr_turn_reg <= !wr_long;
    end
  end

  // Merge the dones, a long one waiting for a cycle without an elliptic-curve one
  assign m_done_valid = ec_done_valid || long_done_valid;
  assign m_done_slot  = ec_done_valid ? ec_done_slot : long_done_slot;
  assign m_done_fmask = ec_done_valid ? {`ISK_FLAGS_W{1'b0}} : long_done_fmask;
  assign m_done_fval  = ec_done_valid ? {`ISK_FLAGS_W{1'b0}} : long_done_fval;

endmodule
