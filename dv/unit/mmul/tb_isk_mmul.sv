// Multiplier pool unit test
`include "isk_defs.vh"

module tb_isk_mmul;
  import isk_ref_pkg::*;

  localparam int LANES = 4;
  localparam int PHASES = 6;
  localparam int RD_LAT = `ISK_OPM_RD_LAT;
  localparam int SRC_REGS = 8;

  bit clk;
  bit rst_n;
  always #5 clk = !clk;

  // Design ports
  logic s_uop_valid;
  wire s_uop_ready;
  logic [`ISK_SLOT_W-1:0] s_uop_slot;
  logic [`ISK_CTX_W-1:0] s_uop_ctx;
  logic [`ISK_NW_W-1:0] s_uop_nw;
  logic [`ISK_REG_IDX_W-1:0] s_uop_dst;
  logic [`ISK_REG_IDX_W-1:0] s_uop_srca;
  logic [`ISK_REG_IDX_W-1:0] s_uop_srcb;
  logic s_uop_msel;
  logic [`ISK_CTXS*`ISK_GEN_W-1:0] ctx_gen;
  wire [`ISK_CTX_W-1:0] m_mod_ctx;
  wire m_mod_msel;
  logic [`ISK_REG_W-1:0] m_mod_m;
  logic [`ISK_MPRIME_W-1:0] m_mod_mprime;
  wire [LANES-1:0] m_rd_valid;
  logic [LANES-1:0] m_rd_ready;
  wire [LANES*`ISK_SLOT_W-1:0] m_rd_slot;
  wire [LANES*`ISK_REG_IDX_W-1:0] m_rd_reg;
  wire [LANES*`ISK_BEAT_IDX_W-1:0] m_rd_beat;
  wire [LANES-1:0] m_rd_final;
  logic [LANES-1:0] m_rd_rsp_valid;
  logic [LANES*`ISK_BEAT_W-1:0] m_rd_rsp_data;
  wire [LANES-1:0] m_wr_valid;
  logic [LANES-1:0] m_wr_ready;
  wire [LANES*`ISK_SLOT_W-1:0] m_wr_slot;
  wire [LANES*`ISK_REG_IDX_W-1:0] m_wr_reg;
  wire [LANES*`ISK_BEAT_IDX_W-1:0] m_wr_beat;
  wire [LANES*`ISK_BEAT_W-1:0] m_wr_data;
  wire [LANES-1:0] m_wr_final;
  wire [LANES-1:0] m_done_valid;
  wire [LANES*`ISK_SLOT_W-1:0] m_done_slot;
  wire [LANES-1:0] lane_busy;

  isk_mmul #(
      .LANES(LANES)
  ) dut (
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
      .ctx_gen       (ctx_gen),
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

  // Operand memory model
  bit [`ISK_REG_W-1:0] regs[`ISK_SLOTS][`ISK_NREGS];
  bit [`ISK_BEAT_W-1:0] rd_pipe[LANES][RD_LAT];
  bit rd_pipe_valid[LANES][RD_LAT];
  int rd_ready_pct = 100;
  int wr_ready_pct = 100;

  // Modulus table model
  bit [`ISK_REG_W-1:0] tab_m[`ISK_CTXS][2];
  bit [63:0] tab_mprime[`ISK_CTXS][2];
  int tab_nw[`ISK_CTXS][2];

  // Scoreboard
  typedef struct {
    bit [`ISK_REG_W-1:0] expect_value;
    bit [`ISK_REG_W-1:0] modulus;
    bit [`ISK_REG_W-1:0] a;
    bit [`ISK_REG_W-1:0] b;
    int nw;
    int issue_cycle;
  } pending_t;
  pending_t pending[int];
  bit dst_busy[`ISK_SLOTS][`ISK_NREGS];
  int done_count[`ISK_SLOTS];
  int write_count[`ISK_SLOTS];
  int final_grants[LANES];
  int passed;
  int failed;
  longint cycle;
  longint busy_cycles[LANES];
  longint expected_steps;
  longint last_final_cycle;
  longint accept_cycle;
  int accept_phase;
  int accept_pick;
  longint first_busy_cycle;
  longint last_busy_cycle;
  int slot_ctx[`ISK_SLOTS];
  int slot_msel[`ISK_SLOTS];

  function automatic int key(int slot, int register);
    return slot * 64 + register;
  endfunction

  function automatic int chunks(int nw);
    return (nw + 3) / 4;
  endfunction

  // Last result of each lane, for the product assertion one cycle later
  bit product_seen[LANES];
  bit [`ISK_REG_W-1:0] product_value[LANES];
  bit [`ISK_REG_W-1:0] product_a[LANES];
  bit [`ISK_REG_W-1:0] product_b[LANES];
  bit [`ISK_REG_W-1:0] product_m[LANES];
  int product_nw[LANES];

  // Multiply, then reduce: value R = a b mod m with R = 2^(64 nw), value below m
  function automatic bit product_ok(bit [`ISK_REG_W-1:0] value, bit [`ISK_REG_W-1:0] a,
                                    bit [`ISK_REG_W-1:0] b, bit [`ISK_REG_W-1:0] m, int nw);
    bit [2*`ISK_REG_W-1:0] wide_m;
    bit [2*`ISK_REG_W-1:0] shifted;
    bit [2*`ISK_REG_W-1:0] product;
    wide_m = {{`ISK_REG_W{1'b0}}, m};
    shifted = {{`ISK_REG_W{1'b0}}, value} << (64 * nw);
    product = {{`ISK_REG_W{1'b0}}, a} * {{`ISK_REG_W{1'b0}}, b};
    return value < m && shifted % wide_m == product % wide_m;
  endfunction

  for (genvar l = 0; l < LANES; l++) begin : g_product
    a_product :
    assert property (@(posedge clk) disable iff (!rst_n) product_seen[l] |->
        product_ok(product_value[l], product_a[l], product_b[l], product_m[l], product_nw[l]))
    else $error("lane %0d result is not a b R^-1 mod m", l);
  end

  function automatic void fail(string what);
    failed++;
    $display("FAIL: %s (cycle %0d)", what, cycle);
  endfunction

  // Serve reads, writes, modulus fetches and ready backpressure
  always @(posedge clk) begin
    cycle <= cycle + 1;
    m_mod_m <= tab_m[m_mod_ctx][m_mod_msel];
    m_mod_mprime <= tab_mprime[m_mod_ctx][m_mod_msel];
    if (s_uop_valid && s_uop_ready) begin
      accept_cycle = cycle;
      accept_phase = dut.g_lane[0].u_lane.u_phase.dec_phase_reg;
      accept_pick  = dut.g_lane[0].u_lane.pick_phase;
    end
    if (|lane_busy) begin
      if (first_busy_cycle < 0) first_busy_cycle = cycle;
      last_busy_cycle = cycle;
    end
    for (int l = 0; l < LANES; l++) begin
      bit granted;
      product_seen[l] = 0;
      granted = m_rd_valid[l] && m_rd_ready[l];
      for (int s = RD_LAT - 1; s > 0; s--) begin
        rd_pipe[l][s] <= rd_pipe[l][s-1];
        rd_pipe_valid[l][s] <= rd_pipe_valid[l][s-1];
      end
      rd_pipe_valid[l][0] <= granted;
      rd_pipe[l][0] <= mem_read(m_rd_slot[l*4+:4], m_rd_reg[l*5+:5], m_rd_beat[l*2+:2]);
      if (lane_busy[l]) busy_cycles[l]++;
      if (m_wr_valid[l] && m_wr_ready[l]) begin
        int slot;
        int register;
        int beat;
        slot = m_wr_slot[l*4+:4];
        register = m_wr_reg[l*5+:5];
        beat = m_wr_beat[l*2+:2];
        mem_write(slot, register, beat, m_wr_data[l*256+:256]);
        if (m_wr_final[l]) begin
          final_grants[l]++;
          last_final_cycle = cycle;
          check_result(l, slot, register, beat);
        end
      end
      if (m_done_valid[l]) begin
        if (final_grants[l] == 0) fail($sformatf("lane %0d done before its final write", l));
        else final_grants[l]--;
        done_count[m_done_slot[l*4+:4]]++;
      end
      m_rd_ready[l] <= ($urandom_range(99) < rd_ready_pct);
      m_wr_ready[l] <= ($urandom_range(99) < wr_ready_pct);
    end
  end

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      m_rd_rsp_valid[l] = rd_pipe_valid[l][RD_LAT-1];
      m_rd_rsp_data[l*256+:256] = rd_pipe[l][RD_LAT-1];
    end
  end

  // A register holds 9 words, so the last beat keeps only its low word.
  // Words above it read as zero; a writer must send them as zero.
  function automatic bit [`ISK_BEAT_W-1:0] mem_read(int slot, int register, int beat);
    bit [`ISK_BEAT_W-1:0] data;
    int word;
    data = '0;
    for (int w = 0; w < `ISK_BEAT_WORDS; w++) begin
      word = beat * `ISK_BEAT_WORDS + w;
      if (word < `ISK_WORDS) data[w*64+:64] = regs[slot][register][word*64+:64];
    end
    return data;
  endfunction

  function automatic void mem_write(int slot, int register, int beat, bit [`ISK_BEAT_W-1:0] data);
    int word;
    for (int w = 0; w < `ISK_BEAT_WORDS; w++) begin
      word = beat * `ISK_BEAT_WORDS + w;
      if (word < `ISK_WORDS) regs[slot][register][word*64+:64] = data[w*64+:64];
      else if (data[w*64+:64] != '0) begin
        fail($sformatf("slot %0d reg %0d word %0d written nonzero", slot, register, word));
      end
    end
  endfunction

  // Compare a finished register with the reference product
  function automatic void check_result(int lane, int slot, int register, int beat);
    pending_t p;
    bit [`ISK_REG_W-1:0] got;
    bit [`ISK_REG_W-1:0] mask;
    int k;
    k = key(slot, register);
    if (!pending.exists(k)) begin
      fail($sformatf("unexpected write to slot %0d register %0d", slot, register));
      return;
    end
    p = pending[k];
    pending.delete(k);
    dst_busy[slot][register] = 0;
    write_count[slot]++;
    if (beat != chunks(p.nw) - 1) fail($sformatf("final on beat %0d for nw %0d", beat, p.nw));
    mask = '0;
    for (int w = 0; w < 4 * chunks(p.nw) && w < `ISK_WORDS; w++) mask[w*64+:64] = '1;
    got = regs[slot][register] & mask;
    product_seen[lane] = 1;
    product_value[lane] = got;
    product_a[lane] = p.a;
    product_b[lane] = p.b;
    product_m[lane] = p.modulus;
    product_nw[lane] = p.nw;
    if (got != p.expect_value) begin
      fail($sformatf(
           "slot %0d reg %0d nw %0d: got %h expected %h", slot, register, p.nw, got, p.expect_value
           ));
    end else if (got >= p.modulus) begin
      fail($sformatf("slot %0d reg %0d result not below its modulus", slot, register));
    end else begin
      passed++;
    end
  endfunction

  // Load a modulus into a context, bumping its generation
  task automatic load_context(int ctx, int msel, bit [`ISK_REG_W-1:0] m);
    bit [63:0] mp;
    int bits;
    isk_ref_mprime(m, mp);
    bits = 0;
    for (int i = 0; i < `ISK_REG_W; i++) if (m[i]) bits = i + 1;
    tab_m[ctx][msel] = m;
    tab_mprime[ctx][msel] = mp;
    tab_nw[ctx][msel] = (bits + 63) / 64;
    ctx_gen[ctx*4+:4] = ctx_gen[ctx*4+:4] + 1;
  endtask

  // Give a slot a context and fresh sources, garbage above nw
  task automatic bind_slot(int slot, int ctx, int msel);
    bit [`ISK_REG_W-1:0] v;
    int nw;
    slot_ctx[slot] = ctx;
    slot_msel[slot] = msel;
    nw = tab_nw[ctx][msel];
    for (int r = 0; r < SRC_REGS; r++) begin
      isk_ref_rand_below(tab_m[ctx][msel], v);
      for (int w = nw; w < 9; w++) v[w*64+:64] = {$urandom, $urandom};
      regs[slot][r] = v;
    end
  endtask

  function automatic bit [`ISK_REG_W-1:0] masked(bit [`ISK_REG_W-1:0] v, int nw);
    bit [`ISK_REG_W-1:0] r;
    r = '0;
    for (int w = 0; w < nw; w++) r[w*64+:64] = v[w*64+:64];
    return r;
  endfunction

  // Issue one multiplication on a slot when a destination is free, or on dst_pick
  task automatic issue(int slot, int gap_pct, int dst_pick = -1, int srca_pick = -1,
                       int srcb_pick = -1);
    int ctx;
    int msel;
    int nw;
    int dst;
    int srca;
    int srcb;
    int tries;
    bit [`ISK_REG_W-1:0] a;
    bit [`ISK_REG_W-1:0] b;
    bit [`ISK_REG_W-1:0] r;
    pending_t p;
    ctx  = slot_ctx[slot];
    msel = slot_msel[slot];
    nw   = tab_nw[ctx][msel];
    dst  = -1;
    if (dst_pick >= 0) begin
      while (dst_busy[slot][dst_pick]) @(posedge clk);
      dst = dst_pick;
    end
    while (dst < 0) begin
      tries = $urandom_range(`ISK_NREGS - SRC_REGS - 1);
      for (int d = 0; d < `ISK_NREGS - SRC_REGS; d++) begin
        int pick;
        pick = SRC_REGS + (tries + d) % (`ISK_NREGS - SRC_REGS);
        if (!dst_busy[slot][pick]) begin
          dst = pick;
          break;
        end
      end
      if (dst < 0) @(posedge clk);
    end
    srca = $urandom_range(SRC_REGS - 1);
    srcb = ($urandom_range(3) == 0) ? srca : $urandom_range(SRC_REGS - 1);
    if (srca_pick >= 0) srca = srca_pick;
    if (srcb_pick >= 0) srcb = srcb_pick;
    a = masked(regs[slot][srca], nw);
    b = masked(regs[slot][srcb], nw);
    isk_ref_mont_mul(a, b, tab_m[ctx][msel], nw, r);
    p.expect_value = r;
    p.a = a;
    p.b = b;
    p.modulus = tab_m[ctx][msel];
    p.nw = nw;
    p.issue_cycle = int'(cycle);
    dst_busy[slot][dst] = 1;
    pending[key(slot, dst)] = p;
    expected_steps += 2 * nw * chunks(nw);
    while ($urandom_range(99) < gap_pct) @(posedge clk);

    // Drive between edges; ready does not depend on valid
    @(negedge clk);
    s_uop_valid = 1;
    s_uop_slot = slot;
    s_uop_ctx = ctx;
    s_uop_msel = msel;
    s_uop_nw = nw;
    s_uop_dst = dst;
    s_uop_srca = srca;
    s_uop_srcb = srcb;
    while (!s_uop_ready) @(negedge clk);
    @(posedge clk);
    s_uop_valid <= 0;
  endtask

  // Wait until every multiplication has written and reported
  task automatic drain(string name);
    int guard;
    guard = 0;
    while (pending.size() != 0 && guard < 20000) begin
      @(posedge clk);
      guard++;
    end
    repeat (20) @(posedge clk);
    // Stop at a stuck lane, since every later batch would wait out the same limit
    if (pending.size() != 0) begin
      fail($sformatf("%s: %0d multiplications never finished", name, pending.size()));
      show_lanes();
      $display("%0d passed, %0d failed", passed, failed);
      $fatal(1, "watchdog: multiplications stuck");
    end
    for (int s = 0; s < `ISK_SLOTS; s++) begin
      if (done_count[s] != write_count[s]) begin
        fail($sformatf(
             "%s: slot %0d has %0d results and %0d completions",
             name,
             s,
             write_count[s],
             done_count[s]
             ));
      end
      done_count[s]  = 0;
      write_count[s] = 0;
    end
    if (busy_total() != expected_steps) begin
      fail($sformatf("%s: %0d steps counted, %0d expected", name, busy_total(), expected_steps));
    end
    for (int l = 0; l < LANES; l++) busy_cycles[l] = 0;
    expected_steps = 0;
    $display("%s: done, %0d passed, %0d failed so far", name, passed, failed);
  endtask

  // Print the lane phase state after a hang
  function automatic void show_lanes();
    $display(
        "lane 0: next %b%b%b%b%b%b read %b%b%b%b%b%b fetch %b%b%b%b%b%b run %b%b%b%b%b%b queue %0d",
        dut.g_lane[0].u_lane.u_phase.nxt_valid_reg[0], dut.g_lane[0].u_lane.u_phase.nxt_valid_reg[1],
        dut.g_lane[0].u_lane.u_phase.nxt_valid_reg[2], dut.g_lane[0].u_lane.u_phase.nxt_valid_reg[3],
        dut.g_lane[0].u_lane.u_phase.nxt_valid_reg[4], dut.g_lane[0].u_lane.u_phase.nxt_valid_reg[5],
        dut.g_lane[0].u_lane.u_phase.nxt_read_wait_reg[0], dut.g_lane[0].u_lane.u_phase.nxt_read_wait_reg[1],
        dut.g_lane[0].u_lane.u_phase.nxt_read_wait_reg[2], dut.g_lane[0].u_lane.u_phase.nxt_read_wait_reg[3],
        dut.g_lane[0].u_lane.u_phase.nxt_read_wait_reg[4], dut.g_lane[0].u_lane.u_phase.nxt_read_wait_reg[5],
        dut.g_lane[0].u_lane.u_phase.nxt_fetch_wait_reg[0], dut.g_lane[0].u_lane.u_phase.nxt_fetch_wait_reg[1],
        dut.g_lane[0].u_lane.u_phase.nxt_fetch_wait_reg[2], dut.g_lane[0].u_lane.u_phase.nxt_fetch_wait_reg[3],
        dut.g_lane[0].u_lane.u_phase.nxt_fetch_wait_reg[4], dut.g_lane[0].u_lane.u_phase.nxt_fetch_wait_reg[5],
        dut.g_lane[0].u_lane.u_phase.cur_valid_reg[0], dut.g_lane[0].u_lane.u_phase.cur_valid_reg[1],
        dut.g_lane[0].u_lane.u_phase.cur_valid_reg[2], dut.g_lane[0].u_lane.u_phase.cur_valid_reg[3],
        dut.g_lane[0].u_lane.u_phase.cur_valid_reg[4], dut.g_lane[0].u_lane.u_phase.cur_valid_reg[5],
        dut.g_lane[0].u_lane.u_phase.lq_fill_reg);
    $display("lane 0: credit %0d fill %0d wr_valid %b", dut.g_lane[0].u_lane.u_out.credit_reg,
             dut.g_lane[0].u_lane.u_out.fill_reg, m_wr_valid);
  endfunction

  function automatic longint busy_total();
    longint t;
    t = 0;
    for (int l = 0; l < LANES; l++) t += busy_cycles[l];
    return t;
  endfunction

  // Random traffic over the bound slots
  task automatic traffic(int count, int slots, int gap_pct);
    for (int i = 0; i < count; i++) issue($urandom_range(slots - 1), gap_pct);
  endtask

  // Every bit length, a fresh modulus per context each round
  task automatic test_bit_lengths();
    bit [`ISK_REG_W-1:0] m;
    int bits;
    rd_ready_pct = 70;
    wr_ready_pct = 70;
    bits = 160;
    while (bits <= 521) begin
      for (int c = 0; c < 8 && bits <= 521; c++) begin
        isk_ref_rand_modulus(bits, m);
        load_context(c, c % 2, m);
        bind_slot(2 * c, c, c % 2);
        bind_slot(2 * c + 1, c, c % 2);
        bits++;
      end
      traffic(24, 16, 10);
      drain($sformatf("bit lengths up to %0d", bits - 1));
    end
  endtask

  // Named curves, p and n
  task automatic test_curves();
    bit [`ISK_REG_W-1:0] p;
    bit [`ISK_REG_W-1:0] a;
    bit [`ISK_REG_W-1:0] b;
    bit [`ISK_REG_W-1:0] n;
    bit [`ISK_REG_W-1:0] gx;
    bit [`ISK_REG_W-1:0] gy;
    int count;
    int nid;
    rd_ready_pct = 80;
    wr_ready_pct = 60;
    count = isk_ref_curve_count();
    for (int i = 0; i < count; i++) begin
      int c;
      c   = i % 8;
      nid = isk_ref_curve(i, p, a, b, n, gx, gy);
      load_context(c, 0, p);
      load_context(c, 1, n);
      bind_slot(2 * c, c, 0);
      bind_slot(2 * c + 1, c, 1);
      if (c == 7 || i == count - 1) begin
        traffic(64, 2 * c + 2, 5);
        drain($sformatf("named curves up to %s", isk_ref_curve_name(nid)));
      end
    end
  endtask

  // Reload one context with a new modulus between multiplications
  task automatic test_reload();
    bit [`ISK_REG_W-1:0] m;
    rd_ready_pct = 100;
    wr_ready_pct = 100;
    for (int round = 0; round < 12; round++) begin
      isk_ref_rand_modulus((round % 2) ? 256 : 255, m);
      load_context(3, 0, m);
      for (int s = 0; s < `ISK_SLOTS; s++) bind_slot(s, 3, 0);
      traffic(48, 16, 0);
      drain($sformatf("context reload %0d", round));
    end
  endtask

  // Saturate the lanes at one width and report their use
  task automatic test_throughput(int bits);
    bit [`ISK_REG_W-1:0] m;
    longint start;
    longint busy_start;
    real use_pct;
    rd_ready_pct = 100;
    wr_ready_pct = 100;
    for (int c = 0; c < 4; c++) begin
      isk_ref_rand_modulus(bits, m);
      load_context(c, 0, m);
    end
    for (int s = 0; s < `ISK_SLOTS; s++) bind_slot(s, s % 4, 0);
    traffic(48, 16, 0);
    start = cycle;
    busy_start = busy_total();
    traffic(400, 16, 0);
    use_pct = 100.0 * real'(busy_total() - busy_start) / real'((cycle - start) * LANES);
    $display("throughput at %0d bits: lanes busy %0.1f%% of cycles while fed", bits, use_pct);
    if (use_pct < 95.0) fail($sformatf("lane use %0.1f%% at %0d bits", use_pct, bits));
    drain($sformatf("throughput at %0d bits", bits));
  endtask

  // Results of nw 9 to registers r and r + 1 written one cycle apart, so the
  // last beat of r lands between the first and last beats of r + 1
  task automatic test_adjacent_dst();
    bit [`ISK_REG_W-1:0] m;
    rd_ready_pct = 100;
    wr_ready_pct = 100;
    isk_ref_rand_modulus(521, m);
    load_context(6, 0, m);
    bind_slot(0, 6, 0);
    for (int r = SRC_REGS; r < `ISK_NREGS - 1; r++) begin
      repeat (10) @(posedge clk);
      issue(0, 0, r);
      issue(0, 0, r + 1);
      drain($sformatf("adjacent destinations %0d and %0d", r, r + 1));
    end
  endtask

  // Single multiplication latencies on an idle pool
  task automatic test_latency();
    bit [`ISK_REG_W-1:0] m;
    longint accept;
    longint first_step;
    longint last_step;
    rd_ready_pct = 100;
    wr_ready_pct = 100;
    for (int nw = 3; nw <= 9; nw++) begin
      isk_ref_rand_modulus(64 * nw - 3, m);
      load_context(5, 0, m);
      bind_slot(0, 5, 0);
      repeat (10) @(posedge clk);
      first_busy_cycle = -1;
      last_final_cycle = -1;
      issue(0, 0);
      while (last_final_cycle < 0) @(posedge clk);
      accept = accept_cycle;
      first_step = first_busy_cycle;
      last_step = last_busy_cycle;
      $display("latency nw %0d: issue to first step %0d, last step to final write grant %0d", nw,
               first_step - accept, last_final_cycle - last_step);
      if (last_final_cycle - last_step > 6 + chunks(nw)) begin
        fail($sformatf(
             "nw %0d: result write %0d cycles after the last step", nw, last_final_cycle - last_step
             ));
      end
      drain($sformatf("latency nw %0d", nw));
    end
  endtask

  // Tell whether a b R^-1 mod m needs the final subtraction, from the integer definition
  function automatic bit needs_subtract(bit [`ISK_REG_W-1:0] a, bit [`ISK_REG_W-1:0] b,
                                        bit [`ISK_REG_W-1:0] m, int nw);
    localparam int WIDE = 3 * `ISK_REG_W;
    bit [WIDE-1:0] r_mask;
    bit [WIDE-1:0] inverse;
    bit [WIDE-1:0] product;
    bit [WIDE-1:0] quotient;
    bit [WIDE-1:0] total;
    r_mask = ({WIDE{1'b0}} | 1'b1) << (64 * nw);
    r_mask = r_mask - 1;
    inverse = WIDE'(m);
    repeat (10) inverse = (inverse * (WIDE'(2) - WIDE'(m) * inverse)) & r_mask;
    product = WIDE'(a) * WIDE'(b);
    quotient = ((~(product * inverse)) + 1) & r_mask;
    total = (product + quotient * WIDE'(m)) >> (64 * nw);
    return total >= WIDE'(m);
  endfunction

  // Each product takes the same cycles from its first step to its final write grant, whether or
  // not the output stage subtracts the modulus
  task automatic test_path_latency();
    bit [`ISK_REG_W-1:0] m;
    rd_ready_pct = 100;
    wr_ready_pct = 100;
    for (int nw = 3; nw <= 9; nw++) begin
      longint seen[2];
      int count[2];
      bit mismatch;
      seen = '{-1, -1};
      count = '{0, 0};
      mismatch = 0;
      isk_ref_rand_modulus(64 * nw - 1, m);
      load_context(5, 0, m);
      bind_slot(0, 5, 0);
      for (int t = 0; t < 200 && (count[0] < 4 || count[1] < 4); t++) begin
        bit [`ISK_REG_W-1:0] a;
        bit [`ISK_REG_W-1:0] b;
        bit path;
        isk_ref_rand_below(m, a);
        isk_ref_rand_below(m, b);
        regs[0][0] = a;
        regs[0][1] = b;
        path = needs_subtract(a, b, m, nw);
        repeat (10) @(posedge clk);
        first_busy_cycle = -1;
        last_final_cycle = -1;
        issue(0, 0, -1, 0, 1);
        while (last_final_cycle < 0) @(posedge clk);
        count[path]++;
        if (seen[path] < 0) seen[path] = last_final_cycle - first_busy_cycle;
        else if (seen[path] != last_final_cycle - first_busy_cycle) mismatch = 1;
        drain($sformatf("path latency nw %0d", nw));
      end
      $display("path latency nw %0d: first step to final write grant %0d cycles without and %0d with the subtraction (%0d and %0d products)",
               nw, seen[0], seen[1], count[0], count[1]);
      if (count[0] == 0 || count[1] == 0) fail($sformatf("nw %0d: a path was never taken", nw));
      else if (mismatch || seen[0] != seen[1]) fail($sformatf("nw %0d: latency depends on the product", nw));
      else passed++;
    end
  endtask

  // A lone multiplication after a drained pool takes lane 0 whatever ran before it
  task automatic test_restart();
    bit [`ISK_REG_W-1:0] m;
    int lane_seen;
    rd_ready_pct = 100;
    wr_ready_pct = 100;
    isk_ref_rand_modulus(255, m);
    load_context(5, 0, m);
    bind_slot(0, 5, 0);
    for (int round = 0; round < 8; round++) begin
      repeat (round % 4 + 1) issue(0, 0);
      drain($sformatf("restart round %0d warm-up", round));
      lane_seen = -1;
      fork
        issue(0, 0);
        begin
          while (lane_seen < 0) begin
            @(posedge clk);
            for (int l = 0; l < LANES; l++) if (lane_busy[l] && lane_seen < 0) lane_seen = l;
          end
        end
      join
      drain($sformatf("restart round %0d", round));
      if (lane_seen != 0) fail($sformatf("round %0d: lone multiplication took lane %0d", round, lane_seen));
      else passed++;
    end
  endtask

  // Count modulus fetches of every lane
  wire [LANES-1:0] fetch_taken;
  longint fetch_count = 0;
  for (genvar l = 0; l < LANES; l++) begin : g_fetch
    assign fetch_taken[l] = dut.g_lane[l].u_lane.m_mod_valid && dut.g_lane[l].u_lane.m_mod_ready;
  end
  always @(posedge clk) fetch_count <= fetch_count + $countones(fetch_taken);

  // A lone multiplication after a drained pool fetches its modulus, meets the same phase count,
  // takes the same phase and the same cycles to its first step and its final write, whatever the
  // products and idle cycles before it left in the modulus caches and the phase counter
  task automatic test_cache_restart();
    bit [`ISK_REG_W-1:0] m;
    longint fetches_before;
    longint lead;
    longint lead_first = -1;
    longint span;
    longint span_first = -1;
    int phase_first = -1;
    int pick_first = -1;
    rd_ready_pct = 100;
    wr_ready_pct = 100;
    isk_ref_rand_modulus(255, m);
    load_context(5, 0, m);
    isk_ref_rand_modulus(254, m);
    load_context(6, 0, m);
    bind_slot(0, 5, 0);
    bind_slot(1, 6, 0);
    for (int round = 0; round < 8; round++) begin
      repeat (round % 3 + 2) issue(round % 2, 0);
      repeat (round % 4) issue(0, 0);
      drain($sformatf("cache restart round %0d warm-up", round));
      repeat (round) @(posedge clk);
      fetches_before = fetch_count;
      first_busy_cycle = -1;
      last_final_cycle = -1;
      issue(0, 0);
      while (last_final_cycle < 0) @(posedge clk);
      lead = first_busy_cycle - accept_cycle;
      span = last_final_cycle - accept_cycle;
      if (lead_first < 0) begin
        lead_first  = lead;
        span_first  = span;
        phase_first = accept_phase;
        pick_first  = accept_pick;
      end
      $display("cache restart round %0d: %0d fetches, phase count %0d, phase %0d, issue to first step %0d, to final write %0d",
               round, fetch_count - fetches_before, accept_phase, accept_pick, lead, span);
      drain($sformatf("cache restart round %0d", round));
      if (fetch_count - fetches_before != 1)
        fail($sformatf("round %0d: lone multiplication made %0d modulus fetches", round,
                       fetch_count - fetches_before));
      else if (accept_phase != 0 || accept_phase != phase_first || accept_pick != pick_first)
        fail($sformatf("round %0d: phase count %0d and phase %0d against %0d and %0d", round,
                       accept_phase, accept_pick, phase_first, pick_first));
      else if (lead != lead_first || span != span_first)
        fail($sformatf("round %0d: %0d and %0d cycles to the first step and final write against %0d and %0d",
                       round, lead, span, lead_first, span_first));
      else passed++;
    end
  endtask

  initial begin
    s_uop_valid = 0;
    ctx_gen = '0;
    m_rd_ready = '0;
    m_wr_ready = '0;
    for (int c = 0; c < `ISK_CTXS; c++) begin
      bit [`ISK_REG_W-1:0] m;
      isk_ref_rand_modulus(256, m);
      load_context(c, 0, m);
      load_context(c, 1, m);
    end
    rst_n = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1;
    repeat (2) @(posedge clk);
    $display("reset done, starting tests");
    test_latency();
    test_path_latency();
    test_restart();
    test_cache_restart();
    test_reload();
    test_throughput(256);
    test_throughput(521);
    test_curves();
    test_bit_lengths();
    test_adjacent_dst();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "multiplier test failed");
    $finish;
  end

  // Watchdog
  initial begin
    #200ms;
    $display("FAIL: watchdog");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog");
  end

endmodule
