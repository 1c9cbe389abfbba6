// Multiplier lane gate-level test
`timescale 1ns / 10ps
`include "isk_defs.vh"

module tb_gate_isk_mmul_lane #(
    parameter integer WORD_W      = 64,
    parameter integer CHUNK_WORDS = 4,
    parameter integer MAX_WORDS   = 9
);

  localparam integer CYCLES = 3000;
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
  integer ctx;
  integer nw;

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

  // Dump every output of one cycle
  task dump_outputs;
    begin
      $fdisplay(dump_fd, {
                "%0d s_uop_ready=%b lane_idle=%b m_mod_valid=%b m_mod_ctx=%b m_mod_msel=%b",
                " m_rd_valid=%b m_rd_slot=%b m_rd_reg=%b m_rd_beat=%b m_rd_final=%b",
                " m_wr_valid=%b m_wr_slot=%b m_wr_reg=%b m_wr_beat=%b m_wr_data=%b",
                " m_wr_final=%b m_done_valid=%b m_done_slot=%b lane_busy=%b"}, cycle, s_uop_ready,
                lane_idle, m_mod_valid, m_mod_ctx, m_mod_msel, m_rd_valid, m_rd_slot, m_rd_reg,
                m_rd_beat, m_rd_final, m_wr_valid, m_wr_slot, m_wr_reg, m_wr_beat, m_wr_data,
                m_wr_final, m_done_valid, m_done_slot, lane_busy);
    end
  endtask

  // Check the outputs defined after reset
  task check_reset_outputs;
    begin
      check_known("s_uop_ready", !$isunknown(s_uop_ready));
      check_known("lane_idle", !$isunknown(lane_idle));
      check_low("m_mod_valid", m_mod_valid);
      check_low("m_rd_valid", m_rd_valid);
      check_low("m_wr_valid", m_wr_valid);
      check_low("m_done_valid", m_done_valid);
      check_low("lane_busy", lane_busy);
    end
  endtask

  // Count the handshakes and completions of this cycle
  task observe;
    begin
      if (s_uop_valid) uops_shown = uops_shown + 1;
      if (s_uop_valid && s_uop_ready) begin
        uops_taken = uops_taken + 1;
        taken_at_nw[s_uop_nw] = taken_at_nw[s_uop_nw] + 1;
        outstanding[s_uop_slot] = outstanding[s_uop_slot] + 1;
      end
      if (m_done_valid) begin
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
      if (m_wr_valid && m_wr_ready) write_beats = write_beats + 1;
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

  // Issue products on random contexts, busy for most of each period and sparse at its end
  // Each product carries its context as its slot, so that a completion names the context it frees.
  task issue;
    reg [4:0] srca;
    integer msel;
    integer entry;
    integer issue_pct;
    begin
      issue_pct = ((cycle / SPARSE_PERIOD) % 4 == 3) ? SPARSE_PCT : BUSY_PCT;
      if (!s_uop_valid || s_uop_ready) begin
        s_uop_valid <= #DRIVE_LAG 1'b0;
        if (cycle < ISSUE_CYCLES && draw(100) < issue_pct) begin
          ctx   = draw(CTXS);
          msel  = draw(2);
          entry = 2 * ctx + msel;
          srca  = draw(32);
          s_uop_valid <= #DRIVE_LAG 1'b1;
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
    for (nw = 1; nw <= MAX_WORDS; nw = nw + 1) taken_at_nw[nw] = 0;
    uops_taken = 0;
    uops_shown = 0;
    uops_done = 0;
    read_beats = 0;
    write_beats = 0;
    fetches = 0;
    reloads = 0;
    rst_n = 1'b0;
    s_uop_valid = 0;
    s_uop_slot = 0;
    s_uop_ctx = 0;
    s_uop_nw = 0;
    s_uop_dst = 0;
    s_uop_srca = 0;
    s_uop_srcb = 0;
    s_uop_msel = 0;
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
        $display("gate: cycle %0d, %0d micro-ops taken, %0d done", cycle, uops_taken, uops_done);
      end
    end
    report_traffic;
    finish_test;
  end

endmodule
