// Scalar unit testbench
`include "isk_defs.vh"

module tb_scal;
  import isk_ref_pkg::*;

  typedef bit [1023:0] big_t;

  bit clk = 0;
  bit rst_n = 0;
  always #5 clk = !clk;

  int passed = 0;
  int failed = 0;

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

  wire m_rd_valid;
  logic m_rd_ready;
  wire [3:0] m_rd_slot;
  wire [4:0] m_rd_reg;
  wire [1:0] m_rd_beat;
  wire m_rd_final;
  logic m_rd_rsp_valid;
  logic [255:0] m_rd_rsp_data;
  wire m_wr_valid;
  logic m_wr_ready;
  wire [3:0] m_wr_slot;
  wire [4:0] m_wr_reg;
  wire [1:0] m_wr_beat;
  wire [255:0] m_wr_data;
  wire m_wr_final;

  wire m_done_valid;
  wire [3:0] m_done_slot;
  wire [3:0] m_done_status;
  wire [7:0] m_done_fmask;
  wire [7:0] m_done_fval;
  wire m_done_idx_we;
  wire m_done_idx_stream;
  wire [3:0] m_done_idx;

  isk_scal dut (.*);

  // Operand memory and modulus table models
  bit [575:0] regs[16][32];
  bit [575:0] mods[16][2];
  int ready_pct = 70;

  always @(posedge clk) m_mod_m <= mods[m_mod_ctx][m_mod_msel];

  logic [  2:0] rsp_pipe_valid;
  logic [255:0] rsp_pipe_data  [3];

  always @(posedge clk) begin
    m_rd_ready <= ($urandom_range(99) < ready_pct);
    m_wr_ready <= ($urandom_range(99) < ready_pct);
  end

  always @(posedge clk) begin
    bit [767:0] wide;
    rsp_pipe_valid   <= {rsp_pipe_valid[1:0], 1'b0};
    rsp_pipe_data[1] <= rsp_pipe_data[0];
    rsp_pipe_data[2] <= rsp_pipe_data[1];
    if (m_rd_valid && m_rd_ready) begin
      wide = {192'b0, regs[m_rd_slot][m_rd_reg]};
      rsp_pipe_valid[0] <= 1'b1;
      rsp_pipe_data[0]  <= wide[m_rd_beat*256+:256];
    end
    if (m_wr_valid && m_wr_ready) begin
      wide = {192'b0, regs[m_wr_slot][m_wr_reg]};
      wide[m_wr_beat*256+:256] = m_wr_data;
      regs[m_wr_slot][m_wr_reg] = wide[575:0];
    end
  end

  assign m_rd_rsp_valid = rsp_pipe_valid[2];
  assign m_rd_rsp_data  = rsp_pipe_data[2];

  // Completions per slot
  typedef struct {
    bit [3:0] status;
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
    port.get(1);
    @(negedge clk);
    s_uop_valid = 1;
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
        $display("FAIL: slot %0d timed out", slot);
        failed++;
        d.status = 4'hf;
        return;
      end
    end
    d = dones[slot].pop_front();
  endtask

  function automatic int nw_of(int bits);
    return (bits + 63) / 64;
  endfunction

  function automatic void check(bit ok, string what);
    if (ok) passed++;
    else begin
      failed++;
      $display("FAIL: %s", what);
    end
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
      regs[slot][3] = vals[i];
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
    regs[slot][5] = kept[575:0];
    regs[slot][6] = '1;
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
    check((big_t'(regs[slot][6]) & mask) == (expect_e & mask), $sformatf(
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
    regs[slot][7+stream] = k;
    issue(slot, slot, nw_of(bits), 7 + stream, 0,
          (fixed ? `ISK_SC_FIXED : `ISK_SC_WNAF) | (stream << 4) | (w << 5));
    wait_done(slot, d);
    check(d.status == `ISK_ST_OK && !d.idx_we, $sformatf("recode done slot %0d", slot));
    read_stream(slot, stream, fixed, w, bits, big_t'(k), worst);
    check(worst <= 16, $sformatf("NEXTD worst latency %0d cycles", worst));
  endtask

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

  int widths[] = '{160, 161, 192, 224, 255, 256, 320, 384, 448, 512, 521};
  int digest_bits[] = '{160, 161, 256, 384, 521};
  int digest_lens[] = '{20, 32, 48, 64, 66, 80};

  initial begin
    if (!$value$plusargs("ready=%d", ready_pct)) ready_pct = 70;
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

    repeat (20) @(posedge clk);
    foreach (dones[s]) check(dones[s].size() == 0, $sformatf("extra completions on slot %0d", s));
    $display("scal: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "scal: failures");
    $finish;
  end

  initial begin
    #20000000;
    $display("scal: watchdog expired");
    $display("scal: %0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "scal: timeout");
  end

endmodule
