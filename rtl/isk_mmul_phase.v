// Multiplier lane phase control
`include "isk_defs.vh"

module isk_mmul_phase #(
    parameter integer CHUNK_WORDS = 4,
    parameter integer CHUNK_IDX_W = 2,
    parameter integer NW_W        = 4,
    parameter integer SLOT_W      = 4,
    parameter integer REG_IDX_W   = 5,
    parameter integer BEAT_IDX_W  = 2,
    parameter integer CTX_W       = 4,
    parameter integer CTXS        = 16,
    parameter integer GEN_W       = 4,
    parameter integer RD_LAT      = 3,
    parameter integer PHASES      = 6,
    parameter integer PHASE_W     = 3,
    parameter integer MOD_LAT     = 2
) (
    input wire clk,
    input wire rst_n,

    // micro-op issue
    input  wire                 s_uop_valid,
    input  wire                 s_uop_long,
    output wire                 s_uop_ready,
    input  wire [   SLOT_W-1:0] s_uop_slot,
    input  wire [    CTX_W-1:0] s_uop_ctx,
    input  wire [     NW_W-1:0] s_uop_nw,
    input  wire [REG_IDX_W-1:0] s_uop_dst,
    input  wire [REG_IDX_W-1:0] s_uop_srca,
    input  wire [REG_IDX_W-1:0] s_uop_srcb,
    input  wire                 s_uop_msel,
    output wire                 lane_idle,
    output reg                  lane_empty,
    output wire                 accept,
    output reg  [  PHASE_W-1:0] pick_phase,

    // context load generations
    input wire [CTXS*GEN_W-1:0] ctx_gen,

    // modulus fetch
    output wire             m_mod_valid,
    input  wire             m_mod_ready,
    output wire [CTX_W-1:0] m_mod_ctx,
    output wire             m_mod_msel,

    // operand reads of the load queue's head
    output wire                  ec_rd_valid,
    input  wire                  ec_rd_ready,
    output wire [    SLOT_W-1:0] ec_rd_slot,
    output wire [ REG_IDX_W-1:0] ec_rd_reg,
    output wire [BEAT_IDX_W-1:0] ec_rd_beat,
    output wire                  ec_rd_final,

    // read data and modulus data as they land
    output wire                  rsp_valid,
    output wire [     PHASE_W:0] rsp_buf,
    output wire [BEAT_IDX_W-1:0] rsp_beat,
    output wire [      NW_W-1:0] rsp_nw,
    output wire                  rsp_write_a,
    output wire                  rsp_write_b,
    output wire                  fetch_valid,
    output wire [     PHASE_W:0] fetch_entry,

    // long steps and the output stage
    input  wire long_hold,
    input  wire long_step_req,
    output wire long_grant,
    input  wire credit_ok,
    output wire credit_take,

    // step of the phase in turn, and its first stage
    output wire [    PHASE_W-1:0] dq,
    output wire                   issue_run,
    output wire                   issue_start,
    output reg                    s1_valid,
    output reg                    s1_long,
    output reg  [    PHASE_W-1:0] s1_phase,
    output reg  [      PHASE_W:0] s1_buf,
    output reg  [      PHASE_W:0] s1_mod,
    output reg                    s1_kind,
    output reg  [CHUNK_IDX_W-1:0] s1_chunk,
    output reg  [       NW_W-1:0] s1_iter,
    output reg                    s1_first,
    output reg                    s1_last,
    output reg                    s1_shift,
    output reg  [     SLOT_W-1:0] s1_slot,
    output reg  [  REG_IDX_W-1:0] s1_dst,
    output reg  [CHUNK_IDX_W-1:0] s1_last_chunk
);

  localparam integer BUFS = 2 * PHASES;
  localparam integer BUF_W = PHASE_W + 1;
  localparam integer CHUNK_SHIFT = $clog2(CHUNK_WORDS);
  localparam integer LQ_DEPTH = 8;
  localparam integer LQ_PTR_W = 3;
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

  // Phase counter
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
  reg phase_open[0:PHASES-1];
  always @* begin
    for (q = 0; q < PHASES; q = q + 1) phase_open[q] = !nxt_valid_reg[q] && !(long_hold && q >= 4);
  end

  // Pick a phase for a new multiplication, idle ones first
  reg             pick_found_idle;
  reg             pick_found_free;
  reg [PHASE_W:0] probe;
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
  always @* begin
    lane_empty = 1'b1;
    for (q = 0; q < PHASES; q = q + 1) begin
      if (cur_valid_reg[q] || nxt_valid_reg[q]) lane_empty = 1'b0;
    end
  end

  assign accept = s_uop_valid && !s_uop_long && any_free;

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
  wire rd_handshake = ec_rd_valid && ec_rd_ready;
  assign ec_rd_final = rd_beat_reg == head_last_beat;
  wire rd_finish = rd_handshake && ec_rd_final && (rd_second_reg || head_same);
  wire head_fetch = nxt_fetch_reg[head_phase];
  wire fetch_handshake = m_mod_valid && m_mod_ready;
  wire lq_pop = head_valid && (rd_done_reg || rd_finish) &&
      (!head_fetch || fetch_sent_reg || fetch_handshake);

  assign ec_rd_valid = head_valid && !rd_done_reg;
  assign ec_rd_slot  = nxt_slot_reg[head_phase];
  assign ec_rd_reg   = rd_second_reg ? nxt_srcb_reg[head_phase] : nxt_srca_reg[head_phase];
  assign ec_rd_beat  = rd_beat_reg;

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

  wire [PHASE_W-1:0] rsp_phase = rsp_phase_reg[RD_LAT-1];
  wire [PHASE_W-1:0] fetch_phase = fetch_phase_reg[MOD_LAT-1];
  assign rsp_valid   = rsp_valid_reg[RD_LAT-1];
  assign rsp_buf     = {rsp_phase, !cur_buf_reg[rsp_phase]};
  assign rsp_beat    = rsp_beat_reg[RD_LAT-1];
  assign rsp_nw      = nxt_nw_reg[rsp_phase];
  assign rsp_write_a = rsp_write_a_reg[RD_LAT-1];
  assign rsp_write_b = rsp_write_b_reg[RD_LAT-1];
  assign fetch_valid = fetch_valid_reg[MOD_LAT-1];
  assign fetch_entry = {fetch_phase, nxt_mod_reg[fetch_phase]};

  // Decide the step of the phase in turn
  assign dq          = dec_phase_reg;
  wire dq_run = cur_valid_reg[dq];
  wire [NW_W-1:0] dq_iter_next = cur_iter_reg[dq] + 1'b1;
  wire dq_last = dq_iter_next == cur_nw_reg[dq] && cur_kind_reg[dq] &&
      cur_chunk_reg[dq] == cur_last_chunk_reg[dq];
  assign issue_run = dq_run && (!dq_last || credit_ok);

  // Start as the last operand beat or the modulus lands, because the step reads them a cycle later
  wire dq_read_ready = !nxt_read_wait_reg[dq] ||
      (rsp_valid && rsp_last_reg[RD_LAT-1] && rsp_phase == dq);
  wire dq_fetch_ready = !nxt_fetch_wait_reg[dq] || (fetch_valid && fetch_phase == dq);
  assign issue_start = !dq_run && nxt_valid_reg[dq] && dq_read_ready && dq_fetch_ready;
  assign credit_take = issue_run && dq_last;

  // Give a turn that no phase uses to a long step
  assign long_grant  = long_step_req && !issue_run && !issue_start;

  wire [NW_W-1:0] step_iter = issue_start ? {NW_W{1'b0}} : cur_iter_reg[dq];
  wire step_kind = issue_start ? 1'b0 : cur_kind_reg[dq];
  wire [CHUNK_IDX_W-1:0] step_chunk = issue_start ? {CHUNK_IDX_W{1'b0}} : cur_chunk_reg[dq];
  wire [CHUNK_IDX_W-1:0] step_last_chunk = issue_start ? nxt_last_chunk_reg[dq] :
      cur_last_chunk_reg[dq];
  wire step_chunk_end = step_chunk == step_last_chunk;

  // Register the step for the operand select
  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s1_long  <= 1'b0;
    end else begin
      s1_valid <= issue_run || issue_start || long_grant;
      s1_long  <= long_grant;
    end
    s1_phase      <= dq;
    s1_buf        <= {dq, issue_start ? !cur_buf_reg[dq] : cur_buf_reg[dq]};
    s1_mod        <= {dq, issue_start ? nxt_mod_reg[dq] : cur_mod_reg[dq]};
    s1_kind       <= step_kind;
    s1_chunk      <= step_chunk;
    s1_iter       <= step_iter;
    s1_first      <= issue_start;
    s1_last       <= dq_last && !issue_start;
    s1_shift      <= step_kind && step_chunk_end;
    s1_slot       <= issue_start ? nxt_slot_reg[dq] : cur_slot_reg[dq];
    s1_dst        <= issue_start ? nxt_dst_reg[dq] : cur_dst_reg[dq];
    s1_last_chunk <= step_last_chunk;
  end

  // Turn the decision to the next phase
  always @(posedge clk) begin
    if (!rst_n) begin
      dec_phase_reg <= {PHASE_W{1'b0}};
    end else if (phase_restart || dec_phase_reg == LAST_PHASE[PHASE_W-1:0]) begin
      dec_phase_reg <= {PHASE_W{1'b0}};
    end else begin
      dec_phase_reg <= dec_phase_reg + 1'b1;
    end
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

endmodule
