// Scalar unit testbench
`include "isk_defs.vh"

module tb_scal #(
    parameter int FULL_BUILD = 1
);
  import isk_ref_pkg::*;
  import isk_unit_pkg::*;

  typedef bit [1023:0] big_t;
  typedef bit [639:0] wide_t;

  import "DPI-C" function void scal_ref_rnd(
    input wide_t entropy, input int bits, input bit [575:0] m, output bit [575:0] r);
  import "DPI-C" function void scal_ref_blind(
    input bit [575:0] k, input bit [63:0] lambda, input bit [575:0] n, output wide_t kp);

  import "DPI-C" function int scal_ref_lwin_digit(
    input bit [4095:0] e, input int le, input int w, input int k);

  bit clk = 0;
  bit rst_n = 0;
  always #5 clk = !clk;

  // Issue port
  logic s_uop_valid = 0;
  wire s_uop_ready;
  logic [3:0] s_uop_slot = 0;
  logic [3:0] s_uop_ctx = 0;
  logic [3:0] s_uop_nw = 0;
  logic [5:0] s_uop_op = `ISK_UOP_SCAL;
  logic [4:0] s_uop_dst = 0;
  logic [4:0] s_uop_srca = 0;
  logic s_uop_msel = 1;
  logic [23:0] s_uop_imm = 0;

  logic [`ISK_CTXS*`ISK_BITLEN_W-1:0] ctx_bitlen_p = 0;
  logic [`ISK_CTXS*`ISK_BITLEN_W-1:0] ctx_bitlen_n = 0;
  logic s_dig_valid = 0;
  logic [3:0] s_dig_slot = 0;
  logic [15:0] s_dig_len = 0;

  wire [3:0] m_mod_ctx;
  wire m_mod_msel;
  logic [575:0] m_mod_m;

  logic [63:0] s_rng_data = 0;
  logic s_rng_valid = 0;
  wire s_rng_ready;

  logic kill_valid = 0;
  logic [15:0] kill_mask = 0;

  // Completion bus: other units' ports driven by the test, the unit's own port as in the core
  logic [`ISK_DONE_PORTS-1:0] unit_done_valid = 0;
  logic [`ISK_DONE_PORTS*4-1:0] unit_done_slot = 0;
  logic [`ISK_DONE_PORTS*`ISK_STATUS_W-1:0] unit_done_status = 0;
  logic [`ISK_DONE_PORTS-1:0] s_done_valid;
  logic [`ISK_DONE_PORTS*4-1:0] s_done_slot;
  logic [`ISK_DONE_PORTS*`ISK_STATUS_W-1:0] s_done_status;

  `include "isk_opm_wires.svh"

  wire m_done_valid;
  wire [3:0] m_done_slot;
  wire [`ISK_STATUS_W-1:0] m_done_status;
  wire [7:0] m_done_fmask;
  wire [7:0] m_done_fval;
  wire m_done_idx_we;
  wire m_done_idx_stream;
  wire [3:0] m_done_idx;

  isk_scal #(
      .FULL_BUILD(FULL_BUILD)
  ) dut (
      .*
  );

  isk_opm_model #(.READY_PCT(70)) opm (.*);

  always_comb begin
    s_done_valid = unit_done_valid;
    s_done_slot = unit_done_slot;
    s_done_status = unit_done_status;
    s_done_valid[`ISK_DONE_SCAL] = m_done_valid;
    s_done_slot[`ISK_DONE_SCAL*4+:4] = m_done_slot;
    s_done_status[`ISK_DONE_SCAL*`ISK_STATUS_W+:`ISK_STATUS_W] = m_done_status;
  end

  // Modulus table model
  bit [575:0] mods[16][2];

  always @(posedge clk) m_mod_m <= mods[m_mod_ctx][m_mod_msel];

  // Completions per slot
  typedef struct {
    bit [`ISK_STATUS_W-1:0] status;
    bit [7:0] fmask;
    bit [7:0] fval;
    bit idx_we;
    bit idx_stream;
    bit [3:0] idx;
    longint cycle;
  } done_t;
  done_t dones[16][$];
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (m_done_valid) begin
      done_t d;
      d.status = m_done_status;
      d.fmask = m_done_fmask;
      d.fval = m_done_fval;
      d.idx_we = m_done_idx_we;
      d.idx_stream = m_done_idx_stream;
      d.idx = m_done_idx;
      d.cycle = cycle;
      dones[m_done_slot].push_back(d);
    end
  end

  // Issue one micro-op; the port is shared by all job threads
  semaphore port = new(1);

  task automatic issue(input int slot, input int ctx, input int nw, input int srca, input int dst,
                       input int imm);
    issue_op(`ISK_UOP_SCAL, slot, ctx, nw, 1, srca, dst, imm);
  endtask

  task automatic issue_op(input int op, input int slot, input int ctx, input int nw, input bit msel,
                          input int srca, input int dst, input int imm);
    port.get(1);
    @(negedge clk);
    s_uop_valid = 1;
    s_uop_op = op;
    s_uop_msel = msel;
    s_uop_slot = slot;
    s_uop_ctx = ctx;
    s_uop_nw = nw;
    s_uop_srca = srca;
    s_uop_dst = dst;
    s_uop_imm = imm;
    @(posedge clk);
    while (!s_uop_ready) @(posedge clk);
    @(negedge clk);
    s_uop_valid = 0;
    port.put(1);
  endtask

  task automatic wait_done(input int slot, output done_t d);
    int waited = 0;
    while (dones[slot].size() == 0) begin
      @(posedge clk);
      waited++;
      if (waited > 20000) begin
        check(0, $sformatf("slot %0d timed out", slot));
        d.status = 4'hf;
        return;
      end
    end
    d = dones[slot].pop_front();
  endtask

  function automatic int nw_of(int bits);
    return (bits + 63) / 64;
  endfunction

  // Set up context ctx with modulus n
  task automatic set_modulus(int ctx, bit [575:0] n, int bits);
    mods[ctx][1] = n;
    mods[ctx][0] = n;
    ctx_bitlen_n[ctx*10+:10] = bits;
    ctx_bitlen_p[ctx*10+:10] = bits;
  endtask

  // RANGE at 0, 1, n-1, n, n+1
  task automatic test_range(int slot, int bits);
    bit [575:0] n;
    bit [575:0] vals[5];
    done_t d;
    isk_ref_rand_modulus(bits, n);
    set_modulus(slot, n, bits);
    vals = '{0, 1, n - 1, n, n + 1};
    for (int i = 0; i < 5; i++) begin
      opm.preload(slot, 3, vals[i]);
      issue(slot, slot, nw_of(bits), 3, 0, `ISK_SC_RANGE);
      wait_done(slot, d);
      check(d.status == ((i == 1 || i == 2) ? `ISK_ST_OK : `ISK_ST_SIG_INVALID), $sformatf(
            "RANGE bits %0d case %0d status %0d", bits, i, d.status));
    end
  endtask

  // DIGEST against the leftmost min(8L, bitlen) bits of the bytes
  task automatic test_digest(int slot, int bits, int len);
    bit [575:0] n;
    big_t digest, kept, expect_e;
    big_t mask;
    int keep_bytes, take_bits;
    done_t d;
    isk_ref_rand_modulus(bits, n);
    set_modulus(slot, n, bits);
    digest = 0;
    for (int i = 0; i < len; i++) digest = (digest << 8) | big_t'($urandom_range(255));
    if (len >= 64 && $urandom_range(1)) digest = digest | (big_t'(1) << (8 * len - 1));
    keep_bytes = (len < (bits + 7) / 8) ? len : (bits + 7) / 8;
    kept = digest >> (8 * (len - keep_bytes));
    take_bits = (8 * len < bits) ? 8 * len : bits;
    expect_e = digest >> (8 * len - take_bits);
    if (expect_e >= big_t'(n)) expect_e = expect_e - big_t'(n);
    opm.preload(slot, 5, kept[575:0]);
    opm.preload(slot, 6, '1);
    @(negedge clk);
    s_dig_valid = 1;
    s_dig_slot  = slot;
    s_dig_len   = len;
    @(negedge clk);
    s_dig_valid = 0;
    issue(slot, slot, nw_of(bits), 5, 6, `ISK_SC_DIGEST);
    wait_done(slot, d);
    check(d.status == `ISK_ST_OK, $sformatf("DIGEST bits %0d len %0d status", bits, len));
    mask = (big_t'(1) << (64 * nw_of(bits))) - 1;
    check((big_t'(opm.read_back(slot, 6)) & mask) == (expect_e & mask), $sformatf(
          "DIGEST bits %0d len %0d value", bits, len));
  endtask

  // Read a stream back with NEXTD and check it; returns the worst reply latency
  task automatic read_stream(int slot, int stream, bit fixed, int w, int bits, big_t k,
                             output int worst);
    big_t sum;
    int digits, last_nonzero, count;
    bit ok;
    done_t d;
    longint start;
    sum = 0;
    digits = 0;
    last_nonzero = -100;
    ok = 1;
    worst = 0;
    count = fixed ? (bits + w - 1) / w : bits + 1;
    forever begin
      issue(slot, slot, nw_of(bits), 0, 0, `ISK_SC_NEXTD | (stream << 4));
      start = cycle;
      wait_done(slot, d);
      if (d.cycle - start > worst) worst = int'(d.cycle - start);
      if (d.fmask != 8'h70 || !d.idx_we || d.idx_stream != stream) begin
        ok = 0;
        $display("  bad NEXTD reply fields mask %h we %0d stream %0d", d.fmask, d.idx_we,
                 d.idx_stream);
      end
      if (d.fval[`ISK_FLAG_DEND]) break;
      if (fixed) begin
        sum = (sum << w) + big_t'(d.idx);
        if (d.fval[`ISK_FLAG_DZERO] != (d.idx == 0)) ok = 0;
      end else begin
        int mag;
        mag = 2 * d.idx + 1;
        if (d.fval[`ISK_FLAG_DZERO]) sum = sum << 1;
        else begin
          if (mag >= (1 << (w - 1))) ok = 0;
          if (digits - last_nonzero < w) ok = 0;
          last_nonzero = digits;
          sum = d.fval[`ISK_FLAG_DSIGN] ? (sum << 1) - big_t'(mag) : (sum << 1) + big_t'(mag);
        end
      end
      digits++;
      if (digits > 700) break;
    end
    check(ok, $sformatf("%s w %0d bits %0d digit rules", fixed ? "FIXED" : "WNAF", w, bits));
    check(
        digits == count, $sformatf(
        "%s w %0d bits %0d count %0d expected %0d", fixed ? "FIXED" : "WNAF", w, bits, digits, count
        ));
    check(sum == k, $sformatf("%s w %0d bits %0d value", fixed ? "FIXED" : "WNAF", w, bits));
  endtask

  // Recode k into a stream and read it back
  task automatic test_recode(int slot, int stream, bit fixed, int w, int bits, bit [575:0] k);
    done_t d;
    int worst;
    opm.preload(slot, 7 + stream, k);
    issue(slot, slot, nw_of(bits), 7 + stream, 0,
          (fixed ? `ISK_SC_FIXED : `ISK_SC_WNAF) | (stream << 4) | (w << 5));
    wait_done(slot, d);
    check(d.status == `ISK_ST_OK && !d.idx_we, $sformatf("recode done slot %0d", slot));
    read_stream(slot, stream, fixed, w, bits, big_t'(k), worst);
    check(worst <= 16, $sformatf("NEXTD worst latency %0d cycles", worst));
  endtask

  // Send the effective length of a long exponent
  task automatic send_len(int slot, int len);
    @(negedge clk);
    s_dig_valid = 1;
    s_dig_slot = slot;
    s_dig_len = len;
    @(negedge clk);
    s_dig_valid = 0;
  endtask

  // Recode a long exponent piece by piece with LWIN and read every digit, top first
  task automatic test_lwin(int slot, int srca, int le, int w, bit [4095:0] e, string name,
                           output longint recode_cycles);
    done_t d;
    int digits, count, k, pieces, expect_pieces;
    bit ok, first;
    longint start;
    count = (8 * le + w - 1) / w;
    expect_pieces = (count + 127) / 128;
    for (int r = 0; r < 8; r++) begin
      bit [63:0] word8;
      word8 = {$urandom, $urandom};
      opm.preload(slot, srca + r, {word8, e[512*r+:512]});
    end
    send_len(slot, le);
    k = count - 1;
    ok = 1;
    pieces = 0;
    first = 1;
    recode_cycles = 0;
    forever begin
      issue(slot, slot, 0, srca, 0, `ISK_SC_LWIN | (w << 5) | (first << 8));
      start = cycle;
      wait_done(slot, d);
      recode_cycles += d.cycle - start;
      first = 0;
      if (d.status != `ISK_ST_OK || d.fmask != 8'h04 || d.idx_we) begin
        ok = 0;
        $display("  bad LWIN reply status %0d mask %h", d.status, d.fmask);
        break;
      end
      if (d.fval[`ISK_FLAG_ZERO]) break;
      pieces++;
      digits = 0;
      forever begin
        issue(slot, slot, 0, 0, 0, `ISK_SC_NEXTD);
        wait_done(slot, d);
        if (d.fmask != 8'h70 || !d.idx_we || d.idx_stream != 0) ok = 0;
        if (d.fval[`ISK_FLAG_DEND]) break;
        if (k < 0 || d.idx != scal_ref_lwin_digit(e, le, w, k) ||
            d.fval[`ISK_FLAG_DZERO] != (d.idx == 0) || d.fval[`ISK_FLAG_DSIGN]) begin
          if (ok) $display("  digit %0d: %0d expected %0d", k, d.idx,
                           k < 0 ? -1 : scal_ref_lwin_digit(e, le, w, k));
          ok = 0;
        end
        k--;
        digits++;
        if (digits > 200) break;
      end
      if (digits != ((pieces == 1) ? count - 128 * (expect_pieces - 1) : 128)) ok = 0;
      if (pieces > 12) break;
    end
    check(ok && k == -1 && pieces == expect_pieces, $sformatf(
          "LWIN %s le %0d w %0d: %0d pieces expected %0d, digits left %0d", name, le, w, pieces,
          expect_pieces, k + 1));
    // Check that the stream is empty after the last piece
    issue(slot, slot, 0, 0, 0, `ISK_SC_NEXTD);
    wait_done(slot, d);
    check(d.fval[`ISK_FLAG_DEND], $sformatf("LWIN %s le %0d w %0d stream empty", name, le, w));
  endtask

  // Random long exponent of le bytes, with nonzero bits above it when dirty
  function automatic bit [4095:0] long_exponent(int le, bit dirty);
    bit [4095:0] e;
    for (int i = 0; i < 128; i++) e[32*i+:32] = $urandom;
    if (!dirty && le < 512) e &= (4096'(1) << (8 * le)) - 1;
    return e;
  endfunction

  // Scalar with a random odd digit every w+1 positions, top digit positive
  function automatic bit [575:0] dense(int bits, int w);
    big_t k = 0;
    int   top = 0;
    for (int i = 0; i < bits - w - 1; i += w + 1) top = i;
    for (int i = 0; i <= top; i += w + 1) begin
      int mag = 2 * $urandom_range((1 << (w - 2)) - 1) + 1;
      if (i != top && $urandom_range(1)) k = k - (big_t'(mag) << i);
      else k = k + (big_t'(mag) << i);
    end
    return k[575:0];
  endfunction

  // Entropy words: the driver sends ent_words in order with random pauses
  semaphore ent_order = new(1);
  bit [63:0] ent_words[$];
  int ent_sent = 0;
  int ent_used = 0;
  int rng_pause_pct = 40;
  bit rng_hold = 0;
  bit rng_fire;

  always @(posedge clk) rng_fire <= s_rng_valid && s_rng_ready;

  initial begin
    forever begin
      @(negedge clk);
      if (rng_fire) begin
        ent_sent++;
        s_rng_valid = 0;
      end
      if (!rst_n || !s_rng_valid) begin
        s_rng_data = {$urandom, $urandom};
        // Offer junk early in reset; the unit must take none of it
        if (!rst_n) s_rng_valid = (cycle < 3) && $urandom_range(1);
        else if (ent_sent < ent_words.size() && !rng_hold &&
                 $urandom_range(99) >= rng_pause_pct) begin
          s_rng_valid = 1;
          s_rng_data  = ent_words[ent_sent];
        end
      end
    end
  end

  // Word i past the last one consumed, drawn at random when first asked for
  function automatic bit [63:0] ent_peek(int i);
    while (ent_words.size() <= ent_used + i) ent_words.push_back({$urandom, $urandom});
    return ent_words[ent_used+i];
  endfunction

  // Replace a word that the driver has not sent yet
  function automatic void ent_plant(int i, bit [63:0] word);
    void'(ent_peek(i));
    if (ent_sent > ent_used + i) $fatal(1, "scal: entropy word %0d already sent", ent_used + i);
    ent_words[ent_used+i] = word;
  endfunction

  // Expected RND result from the words it will draw, redrawing on zero
  function automatic bit [575:0] rnd_expect(bit [575:0] m, int bits, output int draws);
    bit [575:0] r;
    wide_t entropy;
    int words = nw_of(bits) + 1;
    draws = 0;
    do begin
      entropy = 0;
      for (int i = 0; i < words; i++) entropy[64*i+:64] = ent_peek(i);
      scal_ref_rnd(entropy, bits + 64, m, r);
      ent_used += words;
      draws++;
    end while (r == 0);
    return r;
  endfunction

  // Set up context ctx with different moduli p and n
  task automatic set_curve(int ctx, int bits_p, int bits_n);
    bit [575:0] p, n;
    isk_ref_rand_modulus(bits_p, p);
    isk_ref_rand_modulus(bits_n, n);
    mods[ctx][0] = p;
    mods[ctx][1] = n;
    ctx_bitlen_p[ctx*10+:10] = bits_p;
    ctx_bitlen_n[ctx*10+:10] = bits_n;
  endtask

  // RND into register 12; a planted multiple of m forces a redraw
  task automatic test_rnd(int slot, int ctx, bit msel, bit zero_first, output longint cycles);
    bit [575:0] m, expect_r, got;
    int bits, nw, draws;
    done_t d;
    longint start;
    m = mods[ctx][msel];
    bits = msel ? ctx_bitlen_n[ctx*10+:10] : ctx_bitlen_p[ctx*10+:10];
    nw = nw_of(bits);
    if (zero_first) begin
      wide_t x;
      x = wide_t'(m) * wide_t'({$urandom, $urandom});
      for (int i = 0; i <= nw; i++) ent_plant(i, x[64*i+:64]);
    end
    opm.preload(slot, 12, '1);
    ent_order.get(1);
    expect_r = rnd_expect(m, bits, draws);
    start = cycle;
    issue_op(`ISK_UOP_RND, slot, ctx, nw, msel, 0, 12, 0);
    ent_order.put(1);
    wait_done(slot, d);
    cycles = d.cycle - start;
    got = opm.read_back(slot, 12);
    for (int i = 256 * ((nw + 3) / 4); i < 576; i++) got[i] = 1'b0;
    check(d.status == `ISK_ST_OK && !d.idx_we && d.fmask == 0, $sformatf(
          "RND %s %0d bits status %0d", msel ? "n" : "p", bits, d.status));
    check(got == expect_r, $sformatf("RND %s %0d bits value %h expected %h", msel ? "n" : "p", bits, got, expect_r));
    check(!zero_first || draws == 2, $sformatf("RND %0d bits planted zero draws %0d", bits, draws));
  endtask

  // Read a regular stream back and check the digit rules and the value
  task automatic read_regular(int slot, int stream, int w, int bits, wide_t kp);
    big_t sum;
    int digits, count;
    bit ok;
    done_t d;
    sum = 0;
    digits = 0;
    ok = 1;
    count = (bits + 65 + w - 1) / w + 1;
    forever begin
      int mag;
      issue(slot, slot, nw_of(bits), 0, 0, `ISK_SC_NEXTD | (stream << 4));
      wait_done(slot, d);
      if (d.fmask != 8'h70 || !d.idx_we || d.idx_stream != stream || d.status != `ISK_ST_OK) begin
        ok = 0;
        $display("  bad NEXTD reply fields mask %h we %0d stream %0d", d.fmask, d.idx_we,
                 d.idx_stream);
      end
      if (d.fval[`ISK_FLAG_DEND]) break;
      mag = 2 * d.idx + 1;
      if (d.fval[`ISK_FLAG_DZERO]) ok = 0;
      if (mag > (1 << w) - 1) ok = 0;
      if (digits == 0 && d.fval[`ISK_FLAG_DSIGN]) ok = 0;
      sum = d.fval[`ISK_FLAG_DSIGN] ? (sum << w) - big_t'(mag) : (sum << w) + big_t'(mag);
      digits++;
      if (digits > 700) break;
    end
    check(ok, $sformatf("BLIND w %0d bits %0d digit rules", w, bits));
    check(digits == count, $sformatf("BLIND w %0d bits %0d count %0d expected %0d", w, bits, digits,
                                     count));
    check(sum == big_t'(kp), $sformatf("BLIND w %0d bits %0d value", w, bits));
    issue(slot, slot, nw_of(bits), 0, 0, `ISK_SC_NEXTD | (stream << 4));
    wait_done(slot, d);
    check(d.fval[`ISK_FLAG_DEND], $sformatf("BLIND w %0d bits %0d end repeats", w, bits));
  endtask

  // BLIND of a random scalar in register 13; parity 0 forces k + lambda n even, 1 odd
  task automatic test_blind(int slot, int ctx, int w, int stream, int parity, bit read,
                            output longint cycles);
    bit [575:0] n, k;
    bit [63:0] lambda;
    wide_t kp;
    int bits;
    done_t d;
    longint start;
    n = mods[ctx][1];
    bits = ctx_bitlen_n[ctx*10+:10];
    isk_ref_rand_below(n, k);
    ent_order.get(1);
    lambda = ent_peek(0);
    if (parity >= 0 && ((k[0] ^ (lambda[0] & n[0])) != parity[0])) begin
      k[0] = !k[0];
      if (k >= n) k = k - 2;
    end
    scal_ref_blind(k, lambda, n, kp);
    ent_used++;
    opm.preload(slot, 13, k);
    start = cycle;
    issue_op(`ISK_UOP_SCAL, slot, ctx, nw_of(bits), 1, 13, 0,
             `ISK_SC_BLIND | (stream << 4) | (w << 5));
    ent_order.put(1);
    wait_done(slot, d);
    cycles = d.cycle - start;
    check(d.status == `ISK_ST_OK && !d.idx_we && d.fmask == 0, $sformatf(
          "BLIND w %0d bits %0d status %0d", w, bits, d.status));
    if (read) read_regular(slot, stream, w, bits, kp);
  endtask

  // Run a set of operations on one curve with steady entropy and ready ports; all must take
  // the same number of cycles
  task automatic test_timing(int bits);
    longint cycles, first;
    bit same;
    int saved_ready = opm.ready_pct;
    int saved_pause = rng_pause_pct;
    opm.set_ready(100);
    rng_pause_pct = 0;
    set_curve(14, bits, bits);
    for (int op = 0; op < 4; op++) begin
      same = 1;
      for (int t = 0; t < 6; t++) begin
        void'(ent_peek(nw_of(bits)));
        repeat (12) @(posedge clk);
        case (op)
          0: test_rnd(14, 14, 0, 0, cycles);
          1: test_rnd(14, 14, 1, 0, cycles);
          2: test_blind(14, 14, 3, 0, t & 1, 0, cycles);
          default: test_blind(14, 14, 5, 1, t & 1, 0, cycles);
        endcase
        if (t == 0) first = cycles;
        else if (cycles != first) same = 0;
      end
      $display("scal: %0d bits %s: %0d cycles from issue to done%s", bits,
               op == 0 ? "RND p" : op == 1 ? "RND n" : op == 2 ? "BLIND w 3" : "BLIND w 5", first,
               same ? " for every value" : ", varies");
      check(same, $sformatf("%0d bits operation %0d cycle count varies with the data", bits, op));
    end
    opm.set_ready(saved_ready);
    rng_pause_pct = saved_pause;
  endtask

  // An RND starved of entropy must not hold up another job's recoding or NEXTD
  task automatic test_stall();
    bit [575:0] m, k, expect_r;
    int draws, worst;
    done_t d;
    set_curve(9, 256, 256);
    set_modulus(10, mods[9][1], 256);
    repeat (40) @(posedge clk);
    rng_hold = 1;
    expect_r = rnd_expect(mods[9][0], 256, draws);
    opm.preload(9, 12, 0);
    issue_op(`ISK_UOP_RND, 9, 9, 4, 0, 0, 12, 0);
    isk_ref_rand_below(mods[10][1], k);
    test_recode(10, 0, 0, 4, 256, k);
    check(dones[9].size() == 0, "RND waiting for entropy completed early");
    test_range(11, 192);
    check(dones[9].size() == 0, "RND waiting for entropy completed early");
    rng_hold = 0;
    wait_done(9, d);
    check(d.status == `ISK_ST_OK && opm.read_back(9, 12) == expect_r, "RND after an entropy stall");
  endtask

  // Kill the slots of a mask for one cycle, as a ring abort does
  task automatic kill(input bit [15:0] mask);
    @(negedge clk);
    kill_valid = 1;
    kill_mask  = mask;
    @(negedge clk);
    kill_valid = 0;
    kill_mask  = 0;
  endtask

  // Wait for a slot's completion for at most a few cycles
  task automatic wait_done_soon(input int slot, input int limit, output done_t d, output bit seen);
    for (int t = 0; t < limit && dones[slot].size() == 0; t++) @(posedge clk);
    seen = dones[slot].size() != 0;
    if (seen) d = dones[slot].pop_front();
  endtask

  // With entropy stopped, killed RND and BLIND micro-ops end at once with ABORTED, whether they
  // run, wait behind one that still waits, or wait for lambda; the others keep waiting, no killed
  // operation takes a word, and the slots work again afterwards
  task automatic test_kill();
    done_t d;
    bit seen;
    int sent_at_kill;
    longint cycles;
    set_curve(9, 521, 521);
    set_curve(10, 256, 256);
    set_curve(11, 384, 384);
    set_curve(12, 256, 256);
    set_curve(15, 521, 521);
    opm.preload(10, 13, 5);
    opm.preload(12, 13, 7);
    repeat (20) @(posedge clk);
    rng_hold = 1;
    repeat (10) @(posedge clk);

    // A running RND, a BLIND and an RND of other jobs behind it, and an RND that is not killed
    issue_op(`ISK_UOP_RND, 9, 9, 9, 0, 0, 12, 0);
    issue_op(`ISK_UOP_SCAL, 10, 10, 4, 1, 13, 0, `ISK_SC_BLIND | (5 << 5));
    issue_op(`ISK_UOP_RND, 11, 11, 6, 1, 0, 12, 0);
    issue_op(`ISK_UOP_RND, 15, 15, 9, 0, 0, 12, 0);
    repeat (200) @(posedge clk);
    check(dones[9].size() == 0 && dones[10].size() == 0 && dones[11].size() == 0 &&
          dones[15].size() == 0, "kill: RND and BLIND wait while entropy is stopped");

    kill(16'h0400);
    wait_done_soon(10, 20, d, seen);
    check(seen && d.status == `ISK_ST_ABORTED && d.fmask == 0, $sformatf(
          "kill: queued BLIND behind a waiting RND answered %0d with status %0d", seen, d.status));
    check(dones[9].size() == 0 && dones[11].size() == 0, "kill: other slots keep waiting");

    sent_at_kill = ent_sent;
    kill(16'h0a00);
    wait_done_soon(9, 20, d, seen);
    check(seen && d.status == `ISK_ST_ABORTED, $sformatf(
          "kill: RND waiting for entropy answered %0d with status %0d", seen, d.status));
    wait_done_soon(11, 20, d, seen);
    check(seen && d.status == `ISK_ST_ABORTED, $sformatf(
          "kill: queued RND answered %0d with status %0d", seen, d.status));
    repeat (50) @(posedge clk);
    check(dones[15].size() == 0, "kill: an RND that was not killed keeps waiting");

    // Kill the last RND as it waits in turn, then a BLIND waiting for lambda
    kill(16'h8000);
    wait_done_soon(15, 20, d, seen);
    check(seen && d.status == `ISK_ST_ABORTED, "kill: second waiting RND");
    issue_op(`ISK_UOP_SCAL, 12, 12, 4, 1, 13, 0, `ISK_SC_BLIND | (3 << 5));
    repeat (40) @(posedge clk);
    check(dones[12].size() == 0, "kill: BLIND waits for lambda");
    kill(16'h1000);
    wait_done_soon(12, 20, d, seen);
    check(seen && d.status == `ISK_ST_ABORTED, "kill: BLIND waiting for lambda");
    check(ent_sent == sent_at_kill, "kill: no entropy word offered while stopped");

    // Every word sent so far went to the first RND; the queue refills and nothing drains it
    ent_used = ent_sent;
    rng_hold = 0;
    repeat (100) @(posedge clk);
    check(ent_sent == ent_used + 4, $sformatf(
          "kill: killed operations took %0d words after the restart", ent_used + 4 - ent_sent));

    // The killed slots serve new micro-ops
    test_rnd(9, 9, 0, 0, cycles);
    test_blind(10, 10, 5, 0, -1, 1, cycles);
    test_rnd(15, 15, 1, 0, cycles);
  endtask

  // Count the reset cycles that find the multiplier feed running, to show that the reset case hits it
  int feed_resets = 0;

  generate
    if (FULL_BUILD != 0) begin : g_feed_probe
      always @(posedge clk) begin
        if (!rst_n && dut.g_entropy.u_full.u_ent.feeding_reg) feed_resets++;
      end
    end
  endgenerate

  // Reset for one cycle while a BLIND of slot 9 feeds its multiplier, offset cycles after the
  // source refills the word its lambda took, then BLIND slot 10 at once and check its stream
  task automatic test_reset_feed(int bits, int offset);
    bit [575:0] k;
    bit [575:0] n;
    bit [63:0] lambda;
    wide_t kp;
    int sent_at_reset;
    int failed_before;
    done_t d;
    set_curve(9, 521, 521);
    set_curve(10, bits, bits);
    isk_ref_rand_below(mods[9][1], k);
    opm.preload(9, 13, k);
    n = mods[10][1];
    isk_ref_rand_below(n, k);
    opm.preload(10, 13, k);
    void'(ent_peek(40));
    repeat (20) @(posedge clk);

    // The entropy queue is full, so the first word the source sends follows the lambda take
    issue_op(`ISK_UOP_SCAL, 9, 9, 9, 1, 13, 0, `ISK_SC_BLIND | (5 << 5));
    do @(negedge clk); while (!rng_fire);
    repeat (offset) @(negedge clk);

    // One cycle of reset, with the next BLIND offered as it ends
    rst_n = 0;
    @(posedge clk);
    sent_at_reset = ent_sent;
    fork
      begin
        @(negedge clk);
        rst_n = 1;
      end
      issue_op(`ISK_UOP_SCAL, 10, 10, nw_of(bits), 1, 13, 0, `ISK_SC_BLIND | (5 << 5));
    join

    // Words queued before the reset are lost, so lambda is the first word sent after it
    ent_used = sent_at_reset;
    wait_done(10, d);
    check(d.status == `ISK_ST_OK && !d.idx_we && d.fmask == 0, $sformatf(
          "reset during feed: BLIND %0d bits offset %0d status %0d", bits, offset, d.status));
    lambda = ent_words[ent_used];
    ent_used++;
    scal_ref_blind(k, lambda, n, kp);
    failed_before = failed;
    read_regular(10, 0, 5, bits, kp);
    if (failed != failed_before) begin
      $display("  reset during feed: the failures above are at offset %0d", offset);
    end
    check(dones[9].size() == 0, $sformatf(
          "reset during feed: BLIND cut by the reset completed at offset %0d", offset));
  endtask

  // Put one completion of another unit on the bus for a cycle and return the cycle it is seen in
  task automatic unit_done(input int unit_port, input int slot, input int status,
                           output longint seen_at);
    @(negedge clk);
    unit_done_valid[unit_port] = 1;
    unit_done_slot[unit_port*4+:4] = slot;
    unit_done_status[unit_port*`ISK_STATUS_W+:`ISK_STATUS_W] = status;
    seen_at = cycle;
    @(negedge clk);
    unit_done_valid[unit_port] = 0;
  endtask

  // Check that a slot's waiting entropy micro-op ended with ABORTED after a failing completion
  task automatic check_ended(input int slot, input longint failed_at, input string what);
    done_t d;
    bit seen;
    wait_done_soon(slot, 20, d, seen);
    check(seen && d.status == `ISK_ST_ABORTED && d.fmask == 0 && d.cycle > failed_at, $sformatf(
          "done kill: %s answered %0d with status %0d, %0d cycles after the failing completion",
          what, seen, d.status, d.cycle - failed_at));
  endtask

  // With entropy stopped, RND and BLIND micro-ops end at once with ABORTED when another unit
  // reports a failing status for their slot, whether they run, wait in the queue, wait for lambda
  // or arrive in the cycle of the failure. Passing completions and failures of other slots leave
  // them waiting, and no ended operation takes an entropy word.
  task automatic test_done_kill();
    longint failed_at;
    longint cycles;
    int sent_at_stop;
    set_curve(9, 521, 521);
    set_curve(10, 256, 256);
    set_curve(11, 384, 384);
    set_curve(12, 256, 256);
    set_curve(13, 320, 320);
    opm.preload(10, 13, 5);
    opm.preload(12, 13, 7);
    repeat (20) @(posedge clk);
    rng_hold = 1;
    repeat (10) @(posedge clk);
    sent_at_stop = ent_sent;

    // A running RND, and a BLIND and an RND of other jobs behind it
    issue_op(`ISK_UOP_RND, 9, 9, 9, 0, 0, 12, 0);
    issue_op(`ISK_UOP_SCAL, 10, 10, 4, 1, 13, 0, `ISK_SC_BLIND | (5 << 5));
    issue_op(`ISK_UOP_RND, 11, 11, 6, 1, 0, 12, 0);
    repeat (200) @(posedge clk);
    check(dones[9].size() == 0 && dones[10].size() == 0 && dones[11].size() == 0,
          "done kill: RND and BLIND wait while entropy is stopped");

    // Passing completions of the same slots and failures of other slots change nothing
    unit_done(`ISK_DONE_DMA, 10, `ISK_ST_OK, failed_at);
    unit_done(`ISK_DONE_KEY, 9, `ISK_ST_OK, failed_at);
    unit_done(`ISK_DONE_DMA, 3, `ISK_ST_BUS_ERROR, failed_at);
    unit_done(`ISK_DONE_CTX, 5, `ISK_ST_CTX_PARAM, failed_at);
    repeat (50) @(posedge clk);
    check(dones[9].size() == 0 && dones[10].size() == 0 && dones[11].size() == 0,
          "done kill: other slots' failures and passing completions leave the waits alone");

    // A bus error on the queued BLIND's slot, then failures of the running and the queued RND
    unit_done(`ISK_DONE_DMA, 10, `ISK_ST_BUS_ERROR, failed_at);
    check_ended(10, failed_at, "queued BLIND behind a waiting RND");
    check(dones[9].size() == 0 && dones[11].size() == 0, "done kill: other slots keep waiting");
    unit_done(`ISK_DONE_KEY, 9, `ISK_ST_KEY_EMPTY, failed_at);
    check_ended(9, failed_at, "RND waiting for entropy");
    check(dones[11].size() == 0, "done kill: the queued RND keeps waiting");
    unit_done(`ISK_DONE_PRE, 11, `ISK_ST_NOT_ON_CURVE, failed_at);
    check_ended(11, failed_at, "RND waiting in turn");

    // A BLIND waiting for lambda
    issue_op(`ISK_UOP_SCAL, 12, 12, 4, 1, 13, 0, `ISK_SC_BLIND | (3 << 5));
    repeat (40) @(posedge clk);
    check(dones[12].size() == 0, "done kill: BLIND waits for lambda");
    unit_done(`ISK_DONE_DMA, 12, `ISK_ST_DESC_ERROR, failed_at);
    check_ended(12, failed_at, "BLIND waiting for lambda");

    // An RND taken in the cycle of its slot's failing completion
    fork
      issue_op(`ISK_UOP_RND, 13, 13, 5, 1, 0, 12, 0);
      unit_done(`ISK_DONE_DMA, 13, `ISK_ST_BUS_ERROR, failed_at);
    join
    check_ended(13, failed_at, "RND taken with its slot's failure");
    check(ent_sent == sent_at_stop, "done kill: no entropy word offered while stopped");

    // Nothing drains the entropy queue once it refills
    ent_used = ent_sent;
    void'(ent_peek(7));
    rng_hold = 0;
    repeat (100) @(posedge clk);
    check(ent_sent == ent_used + 4, $sformatf(
          "done kill: ended operations took %0d words after the restart", ent_used + 4 - ent_sent));

    // The slots serve new micro-ops
    test_rnd(9, 9, 0, 0, cycles);
    test_blind(10, 10, 5, 0, -1, 1, cycles);
    test_rnd(13, 13, 1, 0, cycles);
  endtask

  // A RECODE of slot 15 reads its operand while a BLIND of slot 14 still waits for its read beats;
  // the entropy engine must take only the beats of its own grants
  task automatic test_blind_beside_read();
    for (int delay = 0; delay < 4; delay++) begin
      longint cycles;
      bit [575:0] n, k;
      set_curve(14, 521, 521);
      isk_ref_rand_modulus(521, n);
      set_modulus(15, n, 521);
      isk_ref_rand_below(n, k);
      fork
        test_blind(14, 14, 5, 0, -1, 1, cycles);
        begin
          @(posedge clk);
          while (!(m_rd_valid && m_rd_slot == 4'd14)) @(posedge clk);
          repeat (delay) @(posedge clk);
          test_recode(15, 1, 0, 4, 521, k);
        end
      join
    end
  endtask

  int widths[] = '{160, 161, 192, 224, 255, 256, 320, 384, 448, 512, 521};
  int digest_bits[] = '{160, 161, 256, 384, 521};
  int digest_lens[] = '{20, 32, 48, 64, 66, 80};
  int lwin_lens[] = '{0, 1, 47, 48, 49, 64, 65, 128, 511, 512};
  int rnd_bits[] = '{160, 193, 255, 256, 320, 384, 448, 512, 521};
  int blind_bits[] = '{160, 161, 192, 256, 257, 384, 448, 512, 521, 522};
  int timing_bits[] = '{160, 256, 521};
  int reset_bits[] = '{160, 256, 521};

  initial begin
    repeat (5) @(posedge clk);
    rst_n = 1;
    repeat (2) @(posedge clk);

    $display("scal: RANGE");
    foreach (widths[i]) test_range(i, widths[i]);

    $display("scal: DIGEST");
    foreach (digest_bits[i])
    foreach (digest_lens[j]) test_digest(j, digest_bits[i], digest_lens[j]);

    $display("scal: WNAF, several jobs at once");
    foreach (widths[i]) begin
      int bits = widths[i];
      fork
        begin
          bit [575:0] n, k;
          isk_ref_rand_modulus(bits, n);
          set_modulus(0, n, bits);
          set_modulus(1, n, bits);
          set_modulus(2, n, bits);
          set_modulus(3, n, bits);
          isk_ref_rand_below(n, k);
          fork
            test_recode(0, 0, 0, 6, bits, k);
            test_recode(1, 1, 0, 4, bits, n - 1);
            test_recode(2, 0, 0, 6, bits, dense(bits, 6));
            test_recode(3, 1, 0, 4, bits, dense(bits, 4));
          join
        end
      join
    end

    $display("scal: WNAF, random widths");
    for (int t = 0; t < 40; t++) begin
      int bits = $urandom_range(160, 521);
      bit [575:0] n, k;
      isk_ref_rand_modulus(bits, n);
      set_modulus(4, n, bits);
      isk_ref_rand_below(n, k);
      test_recode(4, t & 1, 0, (t & 2) ? 6 : 4, bits, k);
    end

    $display("scal: FIXED");
    foreach (widths[i]) begin
      for (int w = 1; w <= 4; w++) begin
        bit [575:0] n, k;
        isk_ref_rand_modulus(widths[i], n);
        set_modulus(5, n, widths[i]);
        isk_ref_rand_below(n, k);
        test_recode(5, w & 1, 1, w, widths[i], k);
      end
    end

    $display("scal: LWIN");
    begin
      longint cycles, cycles_zero, cycles_ones;
      foreach (lwin_lens[i]) begin
        for (int w = 3; w <= 4; w++) begin
          test_lwin(9, 16, lwin_lens[i], w, long_exponent(lwin_lens[i], i & 1), "random",
                    cycles);
          test_lwin(10, 8 * (i % 4), lwin_lens[i], w, '1, "ones", cycles);
        end
      end
      for (int t = 0; t < 12; t++) begin
        int le = $urandom_range(1, 512);
        test_lwin(11, 8, le, 3 + (t & 1), long_exponent(le, t & 2), "random length", cycles);
      end
      $display("scal: LWIN recoding time against the exponent's value");
      opm.set_ready(100);
      for (int w = 3; w <= 4; w++) begin
        foreach (lwin_lens[i]) begin
          test_lwin(12, 16, lwin_lens[i], w, long_exponent(lwin_lens[i], 0), "timed", cycles);
          test_lwin(12, 16, lwin_lens[i], w, 0, "timed zero", cycles_zero);
          test_lwin(12, 16, lwin_lens[i], w, '1, "timed ones", cycles_ones);
          check(cycles == cycles_zero && cycles == cycles_ones, $sformatf(
                "LWIN le %0d w %0d cycles %0d, %0d for zero, %0d for ones", lwin_lens[i], w,
                cycles, cycles_zero, cycles_ones));
        end
      end
      opm.set_ready(70);
      begin
        done_t d;
        issue(9, 9, 0, 16, 0, `ISK_SC_LWIN | (5 << 5) | (1 << 8));
        wait_done(9, d);
        check(d.status == `ISK_ST_BAD_OPCODE, "LWIN w 5 status");
      end
    end
    $display("scal: NEXTD while another job recodes");
    begin
      bit [575:0] n, k;
      int worst;
      isk_ref_rand_modulus(521, n);
      set_modulus(6, n, 521);
      set_modulus(7, n, 521);
      set_modulus(8, n, 521);
      isk_ref_rand_below(n, k);
      test_recode(6, 0, 0, 6, 521, k);
      fork
        test_recode(7, 1, 0, 4, 521, n - 2);
        begin
          test_recode(8, 0, 1, 1, 521, k);
        end
      join
    end

    if (FULL_BUILD != 0) begin
      longint cycles;

      $display("scal: RND mod p and mod n");
      foreach (rnd_bits[i]) begin
        set_curve(12, rnd_bits[i], rnd_bits[i] - (i % 3));
        for (int t = 0; t < 3; t++) begin
          test_rnd(12, 12, 0, 0, cycles);
          test_rnd(12, 12, 1, 0, cycles);
        end
      end

      $display("scal: RND zero redraw");
      foreach (rnd_bits[i]) begin
        set_curve(12, rnd_bits[i], rnd_bits[i]);
        test_rnd(12, 12, i & 1, 1, cycles);
      end

      $display("scal: BLIND and NEXTD, both parities, w 3 and 5, and w 1, 2 and 4");
      foreach (blind_bits[i]) begin
        set_curve(13, blind_bits[i] > 521 ? 521 : blind_bits[i], blind_bits[i]);
        for (int t = 0; t < 4; t++) test_blind(13, 13, (t & 2) ? 5 : 3, t & 1, t & 1, 1, cycles);
        test_blind(13, 13, 1 + 3 * (i % 2), i & 1, -1, 1, cycles);
        test_blind(13, 13, 2, 0, -1, 1, cycles);
      end

      $display("scal: BLIND on several jobs beside WNAF and RND");
      for (int i = 0; i < 3; i++) set_curve(i, 256 + 133 * i, 256 + 133 * i);
      fork
        test_blind(0, 0, 5, 0, -1, 1, cycles);
        test_recode(1, 1, 0, 4, 389, dense(389, 4));
        begin
          longint rnd_cycles;
          test_rnd(2, 2, 1, 0, rnd_cycles);
        end
      join

      $display("scal: BLIND reading its scalar while a RECODE of another job reads");
      test_blind_beside_read();

      $display("scal: bad window width");
      begin
        done_t d;
        set_curve(13, 256, 256);
        opm.preload(13, 13, 5);
        issue_op(`ISK_UOP_SCAL, 13, 13, 4, 1, 13, 0, `ISK_SC_BLIND | (6 << 5));
        wait_done(13, d);
        check(d.status == `ISK_ST_BAD_OPCODE, "BLIND w 6 status");
        issue_op(`ISK_UOP_SCAL, 13, 13, 4, 1, 13, 0, `ISK_SC_BLIND);
        wait_done(13, d);
        check(d.status == `ISK_ST_BAD_OPCODE, "BLIND w 0 status");
      end

      $display("scal: entropy stall beside another job's recoding and NEXTD");
      test_stall();

      $display("scal: cycle counts");
      foreach (timing_bits[i]) test_timing(timing_bits[i]);
      check(ent_sent >= ent_used && ent_sent <= ent_used + 4, $sformatf(
            "entropy words sent %0d used %0d", ent_sent, ent_used));

      $display("scal: kill of RND and BLIND with entropy stopped");
      test_kill();

      $display("scal: failing completions of other units end RND and BLIND with entropy stopped");
      test_done_kill();

      $display("scal: one-cycle reset while a BLIND feeds its multiplier");
      opm.set_ready(100);
      rng_pause_pct = 0;
      foreach (reset_bits[i]) begin
        int hits;
        hits = feed_resets;
        for (int offset = 0; offset < 10; offset++) test_reset_feed(reset_bits[i], offset);
        hits = feed_resets - hits;
        $display("scal: reset during feed, %0d-bit BLIND after it, %0d of 10 resets cut a feed",
                 reset_bits[i], hits);
        check(hits >= 5, $sformatf("reset during feed: only %0d of 10 resets cut a feed", hits));
      end
    end else begin
      done_t d;
      $display("scal: build V has no entropy path");
      set_modulus(13, 1, 256);
      repeat (10) @(posedge clk);
      check(!s_rng_ready, "s_rng_ready low in build V");
      issue(13, 13, 4, 13, 0, `ISK_SC_BLIND | (3 << 5));
      wait_done(13, d);
      check(d.status == `ISK_ST_BAD_OPCODE, "BLIND in build V status");
    end

    repeat (20) @(posedge clk);
    foreach (dones[s]) check(dones[s].size() == 0, $sformatf("extra completions on slot %0d", s));
    report_result("scal");
  end

  initial begin
    #20000000;
    report_timeout("scal");
  end

endmodule
