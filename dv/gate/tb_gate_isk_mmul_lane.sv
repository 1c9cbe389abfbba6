// Multiplier lane gate-level test
`timescale 1ns / 10ps
`include "isk_defs.vh"

module tb_gate_isk_mmul_lane #(
    parameter integer WORD_W      = 64,
    parameter integer CHUNK_WORDS = 4,
    parameter integer MAX_WORDS   = 9
);

  localparam integer RESET_CYCLES = 8;
  localparam integer CTXS = 16;
  localparam integer GEN_W = 4;
  localparam integer RD_LAT = 3;
  localparam integer MOD_LAT = 2;
  localparam integer MOD_W = WORD_W * MAX_WORDS;
  localparam integer CHUNK_W = WORD_W * CHUNK_WORDS;
  localparam integer MAX_CHUNKS = (MAX_WORDS + CHUNK_WORDS - 1) / CHUNK_WORDS;
  localparam integer MIN_UOPS = 100;
  localparam integer READY_PCT = 75;
  localparam integer BUSY_PCT = 60;
  localparam integer SPARSE_PCT = 2;
  localparam integer SPARSE_PERIOD = 512;
  localparam integer RELOAD_ODDS = 40;

  // Long mode exists only in lanes of four-word chunks
  localparam integer LONG_ON = CHUNK_WORDS == `ISK_BEAT_WORDS;
  localparam integer LONG_WORDS = `ISK_LONG_WORDS;
  localparam integer LONG_W = WORD_W * LONG_WORDS;
  localparam integer LCTXS = `ISK_LCTXS;
  localparam integer NREGS = `ISK_NREGS;
  localparam integer REG_BEATS = 3;
  localparam integer INFO_REG = 24;
  localparam integer GROUP_REGS = `ISK_LONG_REG_WORDS;
  localparam integer VALUES = 8;
  localparam integer JOBS = 2;
  localparam integer JOB_OPS = 13;
  localparam integer LONG_PCT = 50;

  // Keep the last slots for the long jobs, one per long context
  localparam integer EC_CTXS = LONG_ON ? CTXS - LCTXS : CTXS;
  localparam integer LONG_SLOT = CTXS - LCTXS;

  localparam integer CYCLES = LONG_ON ? 4000 : 3000;
  localparam integer REPORT_CYCLES = CYCLES / 6;

  // Stop issuing in time for the slowest product to leave a full lane
  localparam integer DRAIN_CYCLES = 24 * MAX_WORDS * MAX_CHUNKS + 200;
  localparam integer ISSUE_CYCLES = CYCLES - DRAIN_CYCLES;

  `include "isk_gate_tb.svh"

  // DUT ports
  reg                           s_uop_valid;
  wire                          s_uop_ready;
  reg  [                   3:0] s_uop_slot;
  reg  [                   3:0] s_uop_ctx;
  reg  [                   3:0] s_uop_nw;
  reg  [                   4:0] s_uop_dst;
  reg  [                   4:0] s_uop_srca;
  reg  [                   4:0] s_uop_srcb;
  reg                           s_uop_msel;
  wire                          lane_idle;
  reg                           s_uop_long;
  reg  [     `ISK_UOP_OP_W-1:0] s_uop_op;
  reg  [       `ISK_LIMM_W-1:0] s_uop_imm;
  reg  [       `ISK_LCTX_W-1:0] s_uop_lctx;
  wire [        `ISK_LCTXS-1:0] long_ready;
  reg  [        CTXS*GEN_W-1:0] ctx_gen;
  wire                          m_mod_valid;
  reg                           m_mod_ready;
  wire [                   3:0] m_mod_ctx;
  wire                          m_mod_msel;
  reg  [  WORD_W*MAX_WORDS-1:0] m_mod_m;
  reg  [            WORD_W-1:0] m_mod_mprime;
  wire                          m_rd_valid;
  reg                           m_rd_ready;
  wire [                   3:0] m_rd_slot;
  wire [                   4:0] m_rd_reg;
  wire [                   1:0] m_rd_beat;
  wire                          m_rd_final;
  reg                           m_rd_rsp_valid;
  reg  [WORD_W*CHUNK_WORDS-1:0] m_rd_rsp_data;
  wire                          m_wr_valid;
  reg                           m_wr_ready;
  wire [                   3:0] m_wr_slot;
  wire [                   4:0] m_wr_reg;
  wire [                   1:0] m_wr_beat;
  wire [WORD_W*CHUNK_WORDS-1:0] m_wr_data;
  wire                          m_wr_final;
  wire                          m_done_valid;
  wire [                   3:0] m_done_slot;
  wire [      `ISK_FLAGS_W-1:0] m_done_fmask;
  wire [      `ISK_FLAGS_W-1:0] m_done_fval;
  wire                          lane_busy;

  isk_mmul_lane dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_uop_valid   (s_uop_valid),
      .s_uop_ready   (s_uop_ready),
      .s_uop_slot    (s_uop_slot),
      .s_uop_ctx     (s_uop_ctx),
      .s_uop_nw      (s_uop_nw),
      .s_uop_dst     (s_uop_dst),
      .s_uop_srca    (s_uop_srca),
      .s_uop_srcb    (s_uop_srcb),
      .s_uop_msel    (s_uop_msel),
      .lane_idle     (lane_idle),
      .s_uop_long    (s_uop_long),
      .s_uop_op      (s_uop_op),
      .s_uop_imm     (s_uop_imm),
      .s_uop_lctx    (s_uop_lctx),
      .long_ready    (long_ready),
      .ctx_gen       (ctx_gen),
      .m_mod_valid   (m_mod_valid),
      .m_mod_ready   (m_mod_ready),
      .m_mod_ctx     (m_mod_ctx),
      .m_mod_msel    (m_mod_msel),
      .m_mod_m       (m_mod_m),
      .m_mod_mprime  (m_mod_mprime),
      .m_rd_valid    (m_rd_valid),
      .m_rd_ready    (m_rd_ready),
      .m_rd_slot     (m_rd_slot),
      .m_rd_reg      (m_rd_reg),
      .m_rd_beat     (m_rd_beat),
      .m_rd_final    (m_rd_final),
      .m_rd_rsp_valid(m_rd_rsp_valid),
      .m_rd_rsp_data (m_rd_rsp_data),
      .m_wr_valid    (m_wr_valid),
      .m_wr_ready    (m_wr_ready),
      .m_wr_slot     (m_wr_slot),
      .m_wr_reg      (m_wr_reg),
      .m_wr_beat     (m_wr_beat),
      .m_wr_data     (m_wr_data),
      .m_wr_final    (m_wr_final),
      .m_done_valid  (m_done_valid),
      .m_done_slot   (m_done_slot),
      .m_done_fmask  (m_done_fmask),
      .m_done_fval   (m_done_fval),
      .lane_busy     (lane_busy)
  );

`ifdef ISK_GATE_NETLIST
  `include "isk_gate_flops.svh"
`else
  task check_flops;
    begin
    end
  endtask

  // Set the sizes with defparams, because the netlist is built at its sizes and has no parameter
  // that an override in the instance could name
  defparam dut.WORD_W = WORD_W;
  defparam dut.CHUNK_WORDS = CHUNK_WORDS;
  defparam dut.MAX_WORDS = MAX_WORDS;
`endif

  // Moduli, two per context
  reg [MOD_W-1:0] table_m[0:2*CTXS-1];
  reg [WORD_W-1:0] table_mprime[0:2*CTXS-1];
  integer table_nw[0:2*CTXS-1];
  integer outstanding[0:CTXS-1];
  integer seed;

  // Long jobs, their micro-ops in program order, and the values the testbench expects
  reg [`ISK_UOP_OP_W-1:0] prog_op[0:LCTXS*JOBS*JOB_OPS-1];
  integer prog_dst[0:LCTXS*JOBS*JOB_OPS-1];
  integer prog_srca[0:LCTXS*JOBS*JOB_OPS-1];
  integer prog_srcb[0:LCTXS*JOBS*JOB_OPS-1];
  integer prog_imm[0:LCTXS*JOBS*JOB_OPS-1];
  integer prog_job[0:LCTXS*JOBS*JOB_OPS-1];
  reg [LONG_W-1:0] prog_value[0:LCTXS*JOBS*JOB_OPS-1];
  integer job_nw[0:LCTXS*JOBS-1];
  integer job_bits[0:LCTXS*JOBS-1];
  reg [LONG_W-1:0] job_m[0:LCTXS*JOBS-1];
  reg [LONG_W-1:0] shadow[0:LCTXS*VALUES-1];
  reg [CHUNK_W-1:0] long_regs[0:LCTXS*NREGS*REG_BEATS-1];
  integer long_next[0:LCTXS-1];
  integer long_inflight[0:LCTXS-1];
  integer long_last[0:LCTXS-1];

  // Long micro-ops in flight per long context, oldest first, with the done each must give
  integer flight_op[0:LCTXS*4-1];
  reg [`ISK_FLAGS_W-1:0] flight_fmask[0:LCTXS*4-1];
  reg [`ISK_FLAGS_W-1:0] flight_fval[0:LCTXS*4-1];
  reg [LONG_W-1:0] flight_value[0:LCTXS*4-1];
  integer flight_head[0:LCTXS-1];
  integer flight_tail[0:LCTXS-1];

  // Responder state
  reg [RD_LAT-1:0] rsp_pipe;
  reg [CHUNK_W-1:0] rsp_data_pipe[0:RD_LAT-1];
  reg [MOD_LAT-1:0] mod_pipe;
  integer mod_entry_pipe[0:MOD_LAT-1];
  integer step;

  // Traffic counts
  integer uops_taken;
  integer uops_shown;
  integer uops_done;
  integer taken_at_nw[1:MAX_WORDS];
  integer read_beats;
  integer write_beats;
  integer fetches;
  integer reloads;
  integer long_taken;
  integer long_done;
  integer long_products;
  integer long_words_checked;
  integer long_values_checked;
  integer long_flags_checked;
  integer ctx;
  integer nw;
  integer lctx;

  // Draw a number below range
  function integer draw;
    input integer range;
    begin
      draw = $unsigned($random(seed)) % range;
    end
  endfunction

  // Draw a random value as wide as a modulus
  function [MOD_W-1:0] random_value();
    reg [MOD_W+31:0] value;
    integer position;
    begin
      value = 0;
      for (position = 0; position < MOD_W; position = position + 32) begin
        value[position+:32] = $random(seed);
      end
      random_value = value[MOD_W-1:0];
    end
  endfunction

  // Ones in the low words of a long value
  function [LONG_W-1:0] low_mask;
    input integer words;
    begin
      low_mask = ~({LONG_W{1'b1}} << (WORD_W * words));
    end
  endfunction

  // Draw a random long value of some words
  function [LONG_W-1:0] random_long;
    input integer words;
    reg [LONG_W+31:0] value;
    integer position;
    begin
      value = 0;
      for (position = 0; position < WORD_W * words; position = position + 32) begin
        value[position+:32] = $random(seed);
      end
      random_long = value[LONG_W-1:0] & low_mask(words);
    end
  endfunction

  // Negate the inverse of the low modulus word, doubling the correct bits in each round from three
  function [WORD_W-1:0] mprime_of;
    input [WORD_W-1:0] low_word;
    reg [WORD_W-1:0] inverse;
    integer round;
    begin
      inverse = low_word;
      for (round = 0; round < 6; round = round + 1) begin
        inverse = inverse * (2 - low_word * inverse);
      end
      mprime_of = -inverse;
    end
  endfunction

  // Montgomery product a b 2^(-WORD_W words) mod m, reduced whole and then halved modulo m bit by
  // bit, so that it shares no step with the lane's word-serial reduction
  function [LONG_W-1:0] mont_model;
    input [LONG_W-1:0] a;
    input [LONG_W-1:0] b;
    input [LONG_W-1:0] modulus;
    input integer words;
    reg [2*LONG_W-1:0] product;
    reg [2*LONG_W-1:0] remainder;
    reg [LONG_W:0] value;
    integer halving;
    begin
      product = {{LONG_W{1'b0}}, a} * {{LONG_W{1'b0}}, b};
      remainder = product % {{LONG_W{1'b0}}, modulus};
      value = remainder[LONG_W:0];
      for (halving = 0; halving < WORD_W * words; halving = halving + 1) begin
        value = value[0] ? (value + {1'b0, modulus}) >> 1 : value >> 1;
      end
      mont_model = value[LONG_W-1:0];
    end
  endfunction

  // Give both moduli of a context a new word count of at most MAX_WORDS and new odd values
  task load_context;
    input integer index;
    integer msel;
    integer entry;
    reg [MOD_W-1:0] modulus;
    reg [WORD_W-1:0] product;
    begin
      for (msel = 0; msel < 2; msel = msel + 1) begin
        entry = 2 * index + msel;
        table_nw[entry] = 1 + draw(MAX_WORDS);
        modulus = random_value() & ~({MOD_W{1'b1}} << (WORD_W * table_nw[entry]));
        modulus[WORD_W*table_nw[entry]-1] = 1'b1;
        modulus[0] = 1'b1;
        table_m[entry] = modulus;
        table_mprime[entry] = mprime_of(modulus[WORD_W-1:0]);
        product = modulus[WORD_W-1:0] * table_mprime[entry];
        if (product != {WORD_W{1'b1}}) begin
          errors = errors + 1;
          $display("gate: FAIL: no Montgomery constant for context %0d modulus %0d", index, msel);
        end
      end
    end
  endtask

  // Append one long micro-op to a context's program
  task add_op;
    input integer context_index;
    input integer job;
    input [`ISK_UOP_OP_W-1:0] op;
    input integer dst;
    input integer srca;
    input integer srcb;
    input integer imm;
    input [LONG_W-1:0] value;
    integer index;
    begin
      index = long_last[context_index];
      prog_op[index] = op;
      prog_dst[index] = dst;
      prog_srca[index] = srca;
      prog_srcb[index] = srcb;
      prog_imm[index] = imm;
      prog_job[index] = job;
      prog_value[index] = value;
      long_last[context_index] = index + 1;
    end
  endtask

  // Write a long job: bind, load m, a and b, three products, a copy, two compares and three moves out
  // The job's slot is its context's own, and b is staged with junk above its words for the range check.
  task plan_job;
    input integer context_index;
    input integer job;
    input integer words;
    input integer top_bits;
    reg [LONG_W-1:0] modulus;
    reg [LONG_W-1:0] a;
    reg [LONG_W-1:0] b;
    reg [LONG_W-1:0] junk;
    integer bits;
    begin
      bits = WORD_W * (words - 1) + top_bits;
      modulus = random_long(words) & ~({LONG_W{1'b1}} << bits);
      modulus[bits-1] = 1'b1;
      modulus[0] = 1'b1;
      job_nw[job] = words;
      job_bits[job] = bits;
      job_m[job] = modulus;
      a = random_long(words) % modulus;
      b = random_long(words) % modulus;
      add_op(context_index, job, `ISK_UOP_LBIND, 0, INFO_REG, 0, 0, 0);
      add_op(context_index, job, `ISK_UOP_LMVI, 0, 0, 0, 1, modulus);
      add_op(context_index, job, `ISK_UOP_LMVI, 1, GROUP_REGS, 0, 0, a);
      junk = random_long(LONG_WORDS) & ~low_mask(words);
      add_op(context_index, job, `ISK_UOP_LMVI, 2, 2 * GROUP_REGS, 0, 1, b | junk);
      add_op(context_index, job, `ISK_UOP_LMUL, 3, 1, 2, 0, 0);
      add_op(context_index, job, `ISK_UOP_LMUL, 4, 3, 3, 0, 0);
      add_op(context_index, job, `ISK_UOP_LMUL, 5, 2, 0, 1, 0);
      add_op(context_index, job, `ISK_UOP_LCOPY, 6, 4, 0, 0, 0);
      add_op(context_index, job, `ISK_UOP_LCMP, 0, 6, 4, 0, 0);
      add_op(context_index, job, `ISK_UOP_LCMP, 0, 1, 2, 0, 0);
      add_op(context_index, job, `ISK_UOP_LMVO, 0, 4, 0, 0, 0);
      add_op(context_index, job, `ISK_UOP_LMVO, GROUP_REGS, 5, 0, 0, 0);
      add_op(context_index, job, `ISK_UOP_LMVO, 2 * GROUP_REGS, 3, 0, 0, 0);
    end
  endtask

  // Give each long context two jobs of different word counts, one with its modulus's top bit set
  task plan_long;
    begin
      for (lctx = 0; lctx < LCTXS; lctx = lctx + 1) begin
        long_next[lctx] = lctx * JOBS * JOB_OPS;
        long_last[lctx] = lctx * JOBS * JOB_OPS;
        long_inflight[lctx] = 0;
        flight_head[lctx] = 0;
        flight_tail[lctx] = 0;
      end
      if (LONG_ON) begin
        plan_job(0, 0, 8, WORD_W);
        plan_job(0, 1, 5, 1 + draw(WORD_W - 1));
        plan_job(1, 2, 3, WORD_W);
        plan_job(1, 3, 1, 2 + draw(WORD_W - 2));
      end
    end
  endtask

  // Register beat of a long slot's staging memory
  function integer reg_index;
    input integer context_index;
    input integer register;
    input integer beat;
    begin
      reg_index = (context_index * NREGS + register) * REG_BEATS + beat;
    end
  endfunction

  // Stage a long value in the eight registers from first, words 0 to 7 of each
  task stage_value;
    input integer context_index;
    input integer first;
    input [LONG_W-1:0] value;
    integer row;
    begin
      for (row = 0; row < 2 * GROUP_REGS; row = row + 1) begin
        long_regs[reg_index(context_index, first+row/2, row%2)] = value[row*CHUNK_W+:CHUNK_W];
      end
    end
  endtask

  // Work out a micro-op's effect on the model as it is issued, and the done it must give
  task model_op;
    input integer context_index;
    input integer index;
    reg [LONG_W-1:0] a;
    reg [LONG_W-1:0] b;
    reg [LONG_W-1:0] result;
    reg [CHUNK_W-1:0] info;
    integer job;
    integer words;
    integer slot_index;
    begin
      job = prog_job[index];
      words = job_nw[job];
      slot_index = context_index * 4 + flight_tail[context_index] % 4;
      flight_op[slot_index] = index;
      flight_fmask[slot_index] = 0;
      flight_fval[slot_index] = 0;
      flight_value[slot_index] = 0;
      a = shadow[context_index*VALUES+prog_srca[index]];
      b = shadow[context_index*VALUES+prog_srcb[index]];
      case (prog_op[index])
        `ISK_UOP_LBIND: begin
          info = 0;
          info[WORD_W-1:0] = mprime_of(job_m[job][WORD_W-1:0]);
          info[WORD_W+:`ISK_LNW_W] = words;
          info[WORD_W+16+:`ISK_LBITLEN_W] = job_bits[job];
          long_regs[reg_index(context_index, INFO_REG, 0)] = info;
        end
        `ISK_UOP_LMVI: begin
          stage_value(context_index, prog_srca[index], prog_value[index]);
          shadow[context_index*VALUES+prog_dst[index]] = prog_value[index] & low_mask(words);
          if (prog_imm[index] != 0) begin
            flight_fmask[slot_index][`ISK_FLAG_CARRY] = 1'b1;
            flight_fval[slot_index][`ISK_FLAG_CARRY]  = (prog_value[index] & ~low_mask(words)) != 0;
          end
        end
        `ISK_UOP_LMUL: begin
          if (prog_imm[index] != 0) b = 1;
          result = mont_model(a, b, job_m[job], words);
          shadow[context_index*VALUES+prog_dst[index]] = result;
        end
        `ISK_UOP_LCOPY: begin
          shadow[context_index*VALUES+prog_dst[index]] = a;
        end
        `ISK_UOP_LCMP: begin
          flight_fmask[slot_index][`ISK_FLAG_EQ] = 1'b1;
          flight_fmask[slot_index][`ISK_FLAG_LT] = 1'b1;
          flight_fval[slot_index][`ISK_FLAG_EQ]  = a == b;
          flight_fval[slot_index][`ISK_FLAG_LT]  = a < b;
        end
        `ISK_UOP_LMVO: begin
          flight_value[slot_index] = a;
        end
        default: ;
      endcase
      flight_tail[context_index] = flight_tail[context_index] + 1;
    end
  endtask

  // Compare a long done with the model: its flags, and for a move out the registers it wrote
  task check_long_done;
    input integer context_index;
    integer slot_index;
    integer index;
    integer row;
    integer words;
    reg [CHUNK_W-1:0] expected;
    reg [CHUNK_W-1:0] written;
    begin
      if (flight_head[context_index] == flight_tail[context_index]) begin
        errors = errors + 1;
        $display("gate: FAIL: cycle %0d long done on slot %0d with no long micro-op in flight",
                 cycle, m_done_slot);
      end else begin
        slot_index = context_index * 4 + flight_head[context_index] % 4;
        index = flight_op[slot_index];
        words = job_nw[prog_job[index]];
        flight_head[context_index] = flight_head[context_index] + 1;
        long_inflight[context_index] = long_inflight[context_index] - 1;
        long_done = long_done + 1;
        if (m_done_fmask !== flight_fmask[slot_index] || m_done_fval !== flight_fval[slot_index]) begin
          errors = errors + 1;
          $display("gate: FAIL: cycle %0d long op %0d (%h) flags %b/%b, model %b/%b", cycle, index,
                   prog_op[index], m_done_fmask, m_done_fval, flight_fmask[slot_index],
                   flight_fval[slot_index]);
        end
        if (flight_fmask[slot_index] != 0) long_flags_checked = long_flags_checked + 1;
        if (prog_op[index] == `ISK_UOP_LMUL) long_products = long_products + 1;
        if (prog_op[index] == `ISK_UOP_LMVO) begin
          for (row = 0; row < (words + 3) / 4; row = row + 1) begin
            expected = flight_value[slot_index][row*CHUNK_W+:CHUNK_W];
            written  = long_regs[reg_index(context_index, prog_dst[index]+row/2, row%2)];
            if (written !== expected) begin
              errors = errors + 1;
              $display("gate: FAIL: long op %0d row %0d wrote %h, model %h", index, row, written,
                       expected);
            end
          end
          long_values_checked = long_values_checked + 1;
          long_words_checked  = long_words_checked + 4 * ((words + 3) / 4);
        end
      end
    end
  endtask

  // Dump every output of one cycle
  task dump_outputs;
    begin
      $fdisplay(dump_fd, {
                "%0d s_uop_ready=%b lane_idle=%b long_ready=%b m_mod_valid=%b m_mod_ctx=%b",
                " m_mod_msel=%b m_rd_valid=%b m_rd_slot=%b m_rd_reg=%b m_rd_beat=%b m_rd_final=%b",
                " m_wr_valid=%b m_wr_slot=%b m_wr_reg=%b m_wr_beat=%b m_wr_data=%b",
                " m_wr_final=%b m_done_valid=%b m_done_slot=%b m_done_fmask=%b m_done_fval=%b",
                " lane_busy=%b"}, cycle, s_uop_ready, lane_idle, long_ready, m_mod_valid,
                m_mod_ctx, m_mod_msel, m_rd_valid, m_rd_slot, m_rd_reg, m_rd_beat, m_rd_final,
                m_wr_valid, m_wr_slot, m_wr_reg, m_wr_beat, m_wr_data, m_wr_final, m_done_valid,
                m_done_slot, m_done_fmask, m_done_fval, lane_busy);
    end
  endtask

  // Check the outputs defined after reset
  task check_reset_outputs;
    begin
      check_known("s_uop_ready", !$isunknown(s_uop_ready));
      check_known("lane_idle", !$isunknown(lane_idle));
      check_known("long_ready", !$isunknown(long_ready));
      check_low("m_mod_valid", m_mod_valid);
      check_low("m_rd_valid", m_rd_valid);
      check_low("m_wr_valid", m_wr_valid);
      check_low("m_done_valid", m_done_valid);
      check_low("lane_busy", lane_busy);
    end
  endtask

  // Count the handshakes and completions of this cycle
  task observe;
    integer register;
    integer beat;
    begin
      if (s_uop_valid) uops_shown = uops_shown + 1;
      if (s_uop_valid && !s_uop_long && s_uop_ready) begin
        uops_taken = uops_taken + 1;
        taken_at_nw[s_uop_nw] = taken_at_nw[s_uop_nw] + 1;
        outstanding[s_uop_slot] = outstanding[s_uop_slot] + 1;
      end
      if (s_uop_valid && s_uop_long && long_ready[s_uop_lctx]) begin
        long_taken = long_taken + 1;
        long_inflight[s_uop_lctx] = long_inflight[s_uop_lctx] + 1;
      end
      if (m_done_valid && LONG_ON && m_done_slot >= LONG_SLOT) begin
        check_long_done(m_done_slot - LONG_SLOT);
      end else if (m_done_valid) begin
        if (outstanding[m_done_slot] == 0) begin
          errors = errors + 1;
          $display("gate: FAIL: cycle %0d done on slot %0d with no product in flight", cycle,
                   m_done_slot);
        end else begin
          outstanding[m_done_slot] = outstanding[m_done_slot] - 1;
        end
        uops_done = uops_done + 1;
      end
      if (m_rd_valid && m_rd_ready) read_beats = read_beats + 1;
      if (m_wr_valid && m_wr_ready) begin
        write_beats = write_beats + 1;
        if (LONG_ON && m_wr_slot >= LONG_SLOT) begin
          register = m_wr_reg;
          beat = m_wr_beat;
          long_regs[reg_index(m_wr_slot-LONG_SLOT, register, beat)] = m_wr_data;
        end
      end
      if (m_mod_valid && m_mod_ready) fetches = fetches + 1;
    end
  endtask

  // Reload an idle context, as the context store does only while no product of it is in flight
  task reload;
    reg chosen;
    reg idle;
    begin
      ctx = draw(CTXS);
      chosen = draw(RELOAD_ODDS) == 0;
      idle = outstanding[ctx] == 0 && !(s_uop_valid && s_uop_ctx == ctx);
      if (chosen && idle) begin
        load_context(ctx);
        ctx_gen[ctx*GEN_W+:GEN_W] <= #DRIVE_LAG ctx_gen[ctx*GEN_W+:GEN_W] + 1'b1;
        reloads = reloads + 1;
      end
    end
  endtask

  // Say whether a long context may be offered its next micro-op
  // A micro-op that reads or writes registers waits for the context to drain and holds back the
  // next one until it is done, as the sequencer's scoreboard would.
  function long_can_issue;
    input integer context_index;
    integer index;
    reg moves;
    begin
      index = long_next[context_index];
      long_can_issue = 1'b0;
      if (index < long_last[context_index]) begin
        moves = prog_op[index] == `ISK_UOP_LBIND || prog_op[index] == `ISK_UOP_LMVI ||
            prog_op[index] == `ISK_UOP_LMVO;
        if (index > context_index * JOBS * JOB_OPS) begin
          moves = moves || prog_op[index-1] == `ISK_UOP_LBIND ||
              prog_op[index-1] == `ISK_UOP_LMVI || prog_op[index-1] == `ISK_UOP_LMVO;
        end
        long_can_issue = moves ? long_inflight[context_index] == 0 : long_inflight[context_index] < 2;
      end
    end
  endfunction

  // Offer the next long micro-op of a context
  task issue_long;
    input integer context_index;
    integer index;
    begin
      index = long_next[context_index];
      model_op(context_index, index);
      long_next[context_index] = index + 1;
      s_uop_valid <= #DRIVE_LAG 1'b1;
      s_uop_long <= #DRIVE_LAG 1'b1;
      s_uop_lctx <= #DRIVE_LAG context_index;
      s_uop_op <= #DRIVE_LAG prog_op[index];
      s_uop_imm <= #DRIVE_LAG prog_imm[index];
      s_uop_slot <= #DRIVE_LAG LONG_SLOT + context_index;
      s_uop_ctx <= #DRIVE_LAG 0;
      s_uop_nw <= #DRIVE_LAG 0;
      s_uop_dst <= #DRIVE_LAG prog_dst[index];
      s_uop_srca <= #DRIVE_LAG prog_srca[index];
      s_uop_srcb <= #DRIVE_LAG prog_srcb[index];
      s_uop_msel <= #DRIVE_LAG 1'b0;
    end
  endtask

  // Issue products on random contexts, busy for most of each period and sparse at its end, and long
  // micro-ops in program order in between
  // Each product carries its context as its slot, so that a completion names the context it frees.
  task issue;
    reg [4:0] srca;
    reg taken;
    integer msel;
    integer entry;
    integer issue_pct;
    integer pick;
    begin
      issue_pct = ((cycle / SPARSE_PERIOD) % 4 == 3) ? SPARSE_PCT : BUSY_PCT;
      taken = s_uop_long ? long_ready[s_uop_lctx] : s_uop_ready;
      if (!s_uop_valid || taken) begin
        s_uop_valid <= #DRIVE_LAG 1'b0;
        pick = draw(LCTXS);
        if (cycle < ISSUE_CYCLES && draw(100) < LONG_PCT && long_can_issue(pick)) begin
          issue_long(pick);
        end else if (cycle < ISSUE_CYCLES && draw(100) < issue_pct) begin
          ctx   = draw(EC_CTXS);
          msel  = draw(2);
          entry = 2 * ctx + msel;
          srca  = draw(32);
          s_uop_valid <= #DRIVE_LAG 1'b1;
          s_uop_long <= #DRIVE_LAG 1'b0;
          s_uop_lctx <= #DRIVE_LAG 0;
          s_uop_op <= #DRIVE_LAG 0;
          s_uop_imm <= #DRIVE_LAG 0;
          s_uop_slot <= #DRIVE_LAG ctx;
          s_uop_ctx <= #DRIVE_LAG ctx;
          s_uop_nw <= #DRIVE_LAG table_nw[entry];
          s_uop_dst <= #DRIVE_LAG draw(32);
          s_uop_srca <= #DRIVE_LAG srca;
          s_uop_srcb <= #DRIVE_LAG(draw(4) == 0) ? srca : draw(32);
          s_uop_msel <= #DRIVE_LAG msel;
        end
      end
    end
  endtask

  // Answer modulus fetches and operand reads after their latencies, with junk between answers
  // Reads of the long slots return the staged registers, and every other read returns junk.
  task respond;
    begin
      mod_pipe = {mod_pipe[MOD_LAT-2:0], m_mod_valid & m_mod_ready};
      for (step = MOD_LAT - 1; step > 0; step = step - 1) begin
        mod_entry_pipe[step] = mod_entry_pipe[step-1];
      end
      mod_entry_pipe[0] = 2 * m_mod_ctx + m_mod_msel;
      m_mod_ready <= #DRIVE_LAG draw(100) < READY_PCT;
      m_mod_m <= #DRIVE_LAG mod_pipe[MOD_LAT-1] ? table_m[mod_entry_pipe[MOD_LAT-1]] :
          random_value();
      m_mod_mprime <= #DRIVE_LAG mod_pipe[MOD_LAT-1] ? table_mprime[mod_entry_pipe[MOD_LAT-1]] :
          random_value();

      rsp_pipe = {rsp_pipe[RD_LAT-2:0], m_rd_valid & m_rd_ready};
      for (step = RD_LAT - 1; step > 0; step = step - 1) begin
        rsp_data_pipe[step] = rsp_data_pipe[step-1];
      end
      rsp_data_pipe[0] = random_value();
      if (LONG_ON && m_rd_valid && m_rd_ready && m_rd_slot >= LONG_SLOT) begin
        rsp_data_pipe[0] = long_regs[reg_index(m_rd_slot-LONG_SLOT, m_rd_reg, m_rd_beat)];
      end
      m_rd_rsp_valid <= #DRIVE_LAG rsp_pipe[RD_LAT-1];
      m_rd_rsp_data  <= #DRIVE_LAG rsp_data_pipe[RD_LAT-1];

      m_rd_ready     <= #DRIVE_LAG draw(100) < READY_PCT;
      m_wr_ready     <= #DRIVE_LAG draw(100) < READY_PCT;
    end
  endtask

  // Print the traffic counts and fail a run that did too little or left products behind
  task report_traffic;
    begin
      $display("gate: %0d micro-ops taken in %0d valid cycles, %0d done", uops_taken, uops_shown,
               uops_done);
      $display("gate: %0d read beats, %0d write beats, %0d modulus fetches, %0d context reloads",
               read_beats, write_beats, fetches, reloads);
      for (nw = 1; nw <= MAX_WORDS; nw = nw + 1) begin
        $display("gate: %0d micro-ops taken at %0d words", taken_at_nw[nw], nw);
        if (taken_at_nw[nw] == 0) begin
          errors = errors + 1;
          $display("gate: FAIL: no micro-op taken at %0d words", nw);
        end
      end
      if (uops_done != uops_taken) begin
        errors = errors + 1;
        $display("gate: FAIL: %0d micro-ops taken but %0d done", uops_taken, uops_done);
      end
      if (uops_done < MIN_UOPS) begin
        errors = errors + 1;
        $display("gate: FAIL: fewer than %0d micro-ops done", MIN_UOPS);
      end
      if (LONG_ON) begin
        $display({"gate: %0d long micro-ops taken, %0d done, %0d long products, %0d values of %0d",
                  " words moved out and %0d flag results matched the model"}, long_taken, long_done,
                   long_products, long_values_checked, long_words_checked, long_flags_checked);
        if (long_done != LCTXS * JOBS * JOB_OPS) begin
          errors = errors + 1;
          $display("gate: FAIL: %0d of %0d long micro-ops done", long_done, LCTXS * JOBS * JOB_OPS);
        end
      end else begin
        $display("gate: no long mode at CHUNK_WORDS=%0d, so no long micro-op issued", CHUNK_WORDS);
      end
    end
  endtask

  // Drive reset and the transactions
  initial begin
    open_dump;
    seed = 32'h1d87_2b41;
    rsp_pipe = {RD_LAT{1'b0}};
    mod_pipe = {MOD_LAT{1'b0}};
    for (step = 0; step < MOD_LAT; step = step + 1) mod_entry_pipe[step] = 0;
    for (ctx = 0; ctx < CTXS; ctx = ctx + 1) begin
      outstanding[ctx] = 0;
      load_context(ctx);
    end
    for (step = 0; step < LCTXS * NREGS * REG_BEATS; step = step + 1) long_regs[step] = 0;
    for (step = 0; step < LCTXS * VALUES; step = step + 1) shadow[step] = 0;
    plan_long;
    for (nw = 1; nw <= MAX_WORDS; nw = nw + 1) taken_at_nw[nw] = 0;
    uops_taken = 0;
    uops_shown = 0;
    uops_done = 0;
    read_beats = 0;
    write_beats = 0;
    fetches = 0;
    reloads = 0;
    long_taken = 0;
    long_done = 0;
    long_products = 0;
    long_words_checked = 0;
    long_values_checked = 0;
    long_flags_checked = 0;
    rst_n = 1'b0;
    s_uop_valid = 0;
    s_uop_slot = 0;
    s_uop_ctx = 0;
    s_uop_nw = 0;
    s_uop_dst = 0;
    s_uop_srca = 0;
    s_uop_srcb = 0;
    s_uop_msel = 0;
    s_uop_long = 0;
    s_uop_op = 0;
    s_uop_imm = 0;
    s_uop_lctx = 0;
    ctx_gen = 0;
    m_mod_ready = 0;
    m_mod_m = 0;
    m_mod_mprime = 0;
    m_rd_ready = 0;
    m_rd_rsp_valid = 0;
    m_rd_rsp_data = 0;
    m_wr_ready = 0;
    $display("gate: isk_mmul_lane at WORD_W=%0d CHUNK_WORDS=%0d MAX_WORDS=%0d", WORD_W,
             CHUNK_WORDS, MAX_WORDS);
    $display("gate: from X through %0d reset cycles", RESET_CYCLES);

    for (cycle = 0; cycle < CYCLES; cycle = cycle + 1) begin
      @(posedge clk);
      #SAMPLE_DELAY;
      dump_outputs;
      if (cycle == RESET_CYCLES) begin
        $display("gate: checking outputs and reset registers after reset");
        check_reset_outputs;
        check_flops;
      end
      rst_n <= #DRIVE_LAG(cycle + 1 >= RESET_CYCLES);
      if (cycle >= RESET_CYCLES) begin
        observe;
        respond;
        reload;
        issue;
      end
      if (cycle % REPORT_CYCLES == 0) begin
        $display("gate: cycle %0d, %0d micro-ops taken, %0d done, %0d long done", cycle,
                 uops_taken, uops_done, long_done);
        $fflush();
      end
    end
    report_traffic;
    finish_test;
  end

endmodule
