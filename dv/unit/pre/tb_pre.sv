// Context preparation testbench
`include "isk_defs.vh"

module tb_pre;
  import isk_ref_pkg::*;
  import isk_unit_pkg::*;

  import "DPI-C" function void isk_pre_ref_rmod(
    input isk_val_t m,
    input int nw,
    output isk_val_t r
  );
  import "DPI-C" function int isk_pre_ref_bits(input isk_val_t m);
  import "DPI-C" function int isk_pre_ref_long(
    input  bit [4095:0] m,
    output bit [  63:0] mprime
  );
  import "DPI-C" function void isk_pre_ref_hn(
    input int h,
    input isk_val_t n,
    output isk_val_t hn
  );
  import "DPI-C" function int isk_pre_ref_hasse(
    input isk_val_t p,
    input isk_val_t n,
    input isk_val_t hn
  );
  import "DPI-C" function void isk_pre_ref_hasse_edge(
    input isk_val_t p,
    input int sign,
    input int delta,
    output isk_val_t hn
  );

  bit clk = 0;
  bit rst_n = 0;
  always #5 clk = !clk;

  logic s_uop_valid = 0;
  wire s_uop_ready;
  logic [3:0] s_uop_slot = 0;
  logic [3:0] s_uop_ctx = 0;
  logic [3:0] s_uop_nw = 0;
  logic [5:0] s_uop_op = `ISK_UOP_PRE;
  logic [4:0] s_uop_dst = 0;
  logic [4:0] s_uop_srca = 0;
  logic s_uop_msel = 0;
  logic [23:0] s_uop_imm = 0;

  wire [3:0] m_mod_ctx;
  wire m_mod_msel;
  logic [575:0] m_mod_m;
  wire m_mod_wr_valid;
  wire [3:0] m_mod_wr_ctx;
  wire m_mod_wr_msel;
  wire [575:0] m_mod_wr_m;
  wire [63:0] m_mod_wr_mprime;
  wire [3:0] m_mod_wr_nw;
  wire [9:0] m_mod_wr_bitlen;
  wire m_aclass_wr_valid;
  wire [3:0] m_aclass_wr_ctx;
  wire [1:0] m_aclass_wr_class;

  `include "isk_opm_wires.svh"
  wire m_done_valid;
  wire [3:0] m_done_slot;
  wire [4:0] m_done_status;
  wire [7:0] m_done_fmask;
  wire [7:0] m_done_fval;

  isk_pre dut (.*);

  isk_opm_model #(.READY_PCT(70)) opm (.*);

  // Modulus table model
  bit [575:0] mods[16][2];
  bit [63:0] mprimes[16][2];
  int nws[16][2];
  int bitlens[16][2];
  int table_writes = 0;
  int aclass[16];

  always @(posedge clk) m_mod_m <= mods[m_mod_ctx][m_mod_msel];

  always @(posedge clk) begin
    if (m_mod_wr_valid) begin
      mods[m_mod_wr_ctx][m_mod_wr_msel] = m_mod_wr_m;
      mprimes[m_mod_wr_ctx][m_mod_wr_msel] = m_mod_wr_mprime;
      nws[m_mod_wr_ctx][m_mod_wr_msel] = m_mod_wr_nw;
      bitlens[m_mod_wr_ctx][m_mod_wr_msel] = m_mod_wr_bitlen;
      table_writes++;
    end
    if (m_aclass_wr_valid) aclass[m_aclass_wr_ctx] = m_aclass_wr_class;
  end

  // Run one micro-op and wait for its completion
  task automatic run(input int ctx, input bit msel, input int nw, input int imm, output int status);
    int waited = 0;
    @(negedge clk);
    s_uop_valid = 1;
    s_uop_slot = ctx;
    s_uop_ctx = ctx;
    s_uop_msel = msel;
    s_uop_nw = nw;
    s_uop_srca = 2;
    s_uop_dst = 3;
    s_uop_imm = imm;
    @(posedge clk);
    while (!s_uop_ready) @(posedge clk);
    @(negedge clk);
    s_uop_valid = 0;
    while (!m_done_valid) begin
      @(posedge clk);
      waited++;
      if (waited > 20000) begin
        status = -1;
        return;
      end
    end
    check(m_done_slot == ctx, "done slot");
    status = m_done_status;
    @(posedge clk);
    check(!m_done_valid, "single done");
  endtask

  // MODCHK that should pass
  task automatic modchk_ok(int ctx, bit msel, bit [575:0] m, string name);
    bit [575:0] r;
    bit [ 63:0] mp;
    bit [575:0] mask;
    bit [575:0] got;
    int bits, nw, status;
    bits = isk_pre_ref_bits(m);
    nw   = (bits + 63) / 64;
    isk_ref_mprime(m, mp);
    isk_pre_ref_rmod(m, nw, r);
    opm.preload(ctx, 2, m);
    opm.preload(ctx, 3, '1);
    run(ctx, msel, 0, `ISK_PR_MODCHK, status);
    check(status == `ISK_ST_OK, $sformatf("%s MODCHK status %0d", name, status));
    check(mods[ctx][msel] == m, $sformatf("%s table m", name));
    check(mprimes[ctx][msel] == mp, $sformatf("%s m' %h expected %h", name, mprimes[ctx][msel], mp
          ));
    check(nws[ctx][msel] == nw && bitlens[ctx][msel] == bits, $sformatf(
          "%s nw %0d bits %0d", name, nws[ctx][msel], bitlens[ctx][msel]));
    mask = (576'b1 << (64 * nw)) - 1;
    got  = opm.read_back(ctx, 3);
    check((got & mask) == r, $sformatf("%s R mod m", name));
    if (nw < 9 && nw % 4 != 0) check(got[64*nw+:64] == 64'd0, $sformatf("%s zero above nw", name));
  endtask

  // MODCHK that should fail without writes
  task automatic modchk_bad(int ctx, bit msel, bit [575:0] m, string name);
    int status, tables, writes;
    tables = table_writes;
    writes = opm.final_writes;
    opm.preload(ctx, 2, m);
    run(ctx, msel, 0, `ISK_PR_MODCHK, status);
    check(status == `ISK_ST_CTX_PARAM, $sformatf("%s rejected, status %0d", name, status));
    check(tables == table_writes && writes == opm.final_writes, $sformatf("%s no writes", name));
  endtask

  task automatic aclass_check(int ctx, bit [575:0] a, int expect_class, string name);
    int status;
    opm.preload(ctx, 2, a);
    aclass[ctx] = -1;
    run(ctx, 0, nws[ctx][0], `ISK_PR_ACLASS, status);
    check(status == `ISK_ST_OK && aclass[ctx] == expect_class, $sformatf(
          "%s a-class %0d expected %0d", name, aclass[ctx], expect_class));
  endtask

  // LCHK of a long modulus in registers 8 to 15 into register 24
  task automatic lchk(int slot, bit [4095:0] m, string name);
    bit [ 63:0] mp;
    bit [575:0] got;
    bit [575:0] expect_info;
    int bits, nw, status, waited, writes;
    bit [7:0] fmask, fval;
    bits = isk_pre_ref_long(m, mp);
    nw   = (bits + 63) / 64;
    for (int r = 0; r < 8; r++) begin
      bit [575:0] word8;
      word8 = {$urandom, $urandom};
      opm.preload(slot, 8 + r, {word8[63:0], m[512*r+:512]});
    end
    opm.preload(slot, 24, '1);
    writes = opm.final_writes;
    @(negedge clk);
    s_uop_valid = 1;
    s_uop_slot = slot;
    s_uop_ctx = 15 - slot;
    s_uop_nw = 4'($urandom);
    s_uop_srca = 8;
    s_uop_dst = 24;
    s_uop_imm = `ISK_PR_LCHK;
    @(posedge clk);
    while (!s_uop_ready) @(posedge clk);
    @(negedge clk);
    s_uop_valid = 0;
    waited = 0;
    while (!m_done_valid && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    status = m_done_status;
    fmask  = m_done_fmask;
    fval   = m_done_fval;
    check(m_done_valid && m_done_slot == slot, {name, " done"});
    if (m[0] == 1'b1 && bits >= 2) begin
      check(status == `ISK_ST_OK, $sformatf("%s LCHK status %0d", name, status));
      expect_info = '0;
      expect_info[63:0] = mp;
      expect_info[64+:7] = 7'(nw);
      expect_info[80+:13] = 13'(bits);
      got = opm.read_back(slot, 24);
      check(got == expect_info, $sformatf(
            "%s register %h expected %h", name, got[127:0], expect_info[127:0]));
      check(fmask == 8'h84, $sformatf("%s flag mask %h", name, fmask));
      check(fval[2] == (nw > 16) && fval[7] == (nw > 32) && (fval & 8'h7b) == 0, $sformatf(
            "%s flags %h for N %0d", name, fval, nw));
    end else begin
      check(status == `ISK_ST_MODULUS, $sformatf("%s rejected, status %0d", name, status));
      check(fmask == 0, $sformatf("%s no flags", name));
      check(opm.final_writes == writes && opm.read_back(slot, 24) == '1, {name, " no writes"});
    end
    @(posedge clk);
  endtask

  // Immediate of a PRE with the descriptor's form and cofactor placed
  function automatic int form_imm(bit [3:0] sub, int form, int h);
    return int'(sub) | (form << 4) | (h << 8);
  endfunction

  // FORMCHK against the rule on form, p mod 4 and h
  task automatic formchk_check(int ctx, bit [575:0] p, int form, int h, string name);
    int status, tables, writes;
    bit fine;
    mods[ctx][0] = p;
    fine = (form == 0) || (form == 2 && h != 0) || (form == 1 && h != 0 && p[1:0] == 2'b01);
    tables = table_writes;
    writes = opm.final_writes;
    run(ctx, $urandom_range(0, 1), $urandom_range(1, 9), form_imm(`ISK_PR_FORMCHK, form, h),
        status);
    check(status == (fine ? `ISK_ST_OK : `ISK_ST_CTX_PARAM), $sformatf(
          "%s FORMCHK form %0d h %0d p mod 4 = %0d: status %0d", name, form, h, p[1:0], status));
    check(tables == table_writes && writes == opm.final_writes, $sformatf("%s no writes", name));
  endtask

  // HN of the table's n into register 3
  task automatic hn_check(int ctx, bit [575:0] n, int h, string name);
    bit [575:0] expect_hn;
    int status;
    mods[ctx][1] = n;
    isk_pre_ref_hn(h, n, expect_hn);
    opm.preload(ctx, 3, '1);
    run(ctx, 1, $urandom_range(1, 9), form_imm(`ISK_PR_HN, 2, h), status);
    check(status == `ISK_ST_OK, $sformatf("%s HN status %0d", name, status));
    check(opm.read_back(ctx, 3) == expect_hn, $sformatf("%s HN h %0d", name, h));
  endtask

  // HASSE of hn in register 2 against the table's p and n
  int hasse_cycles_max = 0;
  task automatic hasse_check(int ctx, bit [575:0] p, bit [575:0] n, bit [575:0] hn, string name);
    int status, expect_pass, writes, started;
    mods[ctx][0] = p;
    mods[ctx][1] = n;
    expect_pass  = isk_pre_ref_hasse(p, n, hn);
    opm.preload(ctx, 2, hn);
    writes  = opm.final_writes;
    started = cycle;
    run(ctx, 0, $urandom_range(1, 9), form_imm(`ISK_PR_HASSE, 2, $urandom_range(1, 255)), status);
    if (cycle - started > hasse_cycles_max) hasse_cycles_max = cycle - started;
    check(status == (expect_pass ? `ISK_ST_OK : `ISK_ST_CTX_PARAM), $sformatf(
          "%s HASSE status %0d, expected pass %0d", name, status, expect_pass));
    check(writes == opm.final_writes, $sformatf("%s HASSE writes nothing", name));
  endtask

  int cycle = 0;
  always @(posedge clk) cycle++;

  // Draw an odd long modulus of exactly bits bits
  function automatic bit [4095:0] long_modulus(int bits);
    bit [4095:0] m;
    for (int w = 0; w < 128; w++) m[32*w+:32] = $urandom;
    if (bits < 4096) m &= (4096'(1) << bits) - 1;
    m[bits-1] = 1'b1;
    m[0] = 1'b1;
    return m;
  endfunction

  // Count doubling steps that address a word at or above the word count
  int wild_steps = 0;
  always @(posedge clk) begin
    if (rst_n && dut.state_reg == dut.ST_DOUBLE && dut.index_reg >= dut.nw_reg) wild_steps++;
  end

  int long_bits[] = '{
      2,
      63,
      127,
      128,
      129,
      512,
      1023,
      1024,
      1025,
      1088,
      2047,
      2048,
      2049,
      2112,
      3071,
      4032,
      4033,
      4095
  };

  initial begin
    bit [575:0] p, a, b, n, gx, gy, m;
    int count, nid;
    repeat (5) @(posedge clk);
    rst_n = 1;
    repeat (2) @(posedge clk);

    $display("pre: named curves");
    count = isk_ref_curve_count();
    for (int c = 0; c < count; c++) begin
      string name;
      int ctx = c % 16;
      nid  = isk_ref_curve(c, p, a, b, n, gx, gy);
      name = isk_ref_curve_name(nid);
      modchk_ok(ctx, 0, p, {name, " p"});
      modchk_ok(ctx, 1, n, {name, " n"});
      aclass_check(ctx, a,
                   (a == 0) ? `ISK_ACLASS_ZERO : (a == p - 3) ? `ISK_ACLASS_M3 : `ISK_ACLASS_GEN, {
                   name, " a"});
      aclass_check(ctx, 0, `ISK_ACLASS_ZERO, {name, " zero"});
      aclass_check(ctx, p - 3, `ISK_ACLASS_M3, {name, " p-3"});
      aclass_check(ctx, p - 4, `ISK_ACLASS_GEN, {name, " p-4"});
      aclass_check(ctx, 3, `ISK_ACLASS_GEN, {name, " three"});
    end
    $display("pre: %0d curves", count);

    $display("pre: random moduli of every width");
    for (int bits = 160; bits <= 521; bits++) begin
      int ctx = bits % 16;
      int nbits;
      isk_ref_rand_modulus(bits, m);
      modchk_ok(ctx, 0, m, $sformatf("p%0d", bits));
      nbits = $urandom_range(160, bits + 1);
      isk_ref_rand_modulus(nbits, m);
      modchk_ok(ctx, 1, m, $sformatf("n%0d", nbits));
      isk_ref_rand_below(mods[ctx][0], a);
      aclass_check(
          ctx, a,
          (a == 0) ? `ISK_ACLASS_ZERO : (a == mods[ctx][0] - 3) ? `ISK_ACLASS_M3 : `ISK_ACLASS_GEN,
          $sformatf("random a %0d", bits));
    end

    $display("pre: rejections");
    isk_ref_rand_modulus(256, m);
    modchk_bad(1, 0, m + 1, "even p");
    isk_ref_rand_modulus(159, m);
    modchk_bad(1, 0, m, "p of 159 bits");
    isk_ref_rand_modulus(522, m);
    modchk_bad(1, 0, m, "p of 522 bits");
    modchk_bad(1, 0, 0, "zero p");
    isk_ref_rand_modulus(256, m);
    modchk_ok(2, 0, m, "p256");
    isk_ref_rand_modulus(258, m);
    modchk_bad(2, 1, m, "n of bitlen(p)+2");
    isk_ref_rand_modulus(159, m);
    modchk_bad(2, 1, m, "n of 159 bits");
    isk_ref_rand_modulus(200, m);
    modchk_bad(2, 1, m + 1, "even n");
    isk_ref_rand_modulus(257, m);
    modchk_ok(2, 1, m, "n of bitlen(p)+1");
    isk_ref_rand_modulus(521, m);
    modchk_ok(3, 0, m, "p521");
    isk_ref_rand_modulus(522, m);
    modchk_ok(3, 1, m, "n of 522 bits");

    $display("pre: form checks");
    begin
      bit [575:0] p25519, n25519, p448, n448, hn, n_edge, n_rand;
      bit [575:0] edge_ps[2];
      int pass_count, h, bits;
      int check_hs[4] = '{0, 1, 8, 255};
      int hn_hs[8] = '{0, 1, 2, 4, 8, 127, 128, 255};
      p25519 = (576'd1 << 255) - 19;
      n25519 = (576'd1 << 252) + 576'h14def9dea2f79cd65812631a5cf5d3ed;
      p448   = (576'd1 << 448) - (576'd1 << 224) - 1;
      n448   = (576'd1 << 446) - 576'h8335dc163bb124b65129c96fde933d8d723a70aadc873d6d54a7bb0d;
      for (int form = 0; form < 4; form++) begin
        foreach (check_hs[i]) begin
          h = check_hs[i];
          formchk_check(form + 4 * i, p25519, form, h, "p25519");
          formchk_check(form + 4 * i, p448, form, h, "p448");
          isk_ref_rand_modulus($urandom_range(160, 521), m);
          formchk_check(form + 4 * i, m, form, h, "random p");
        end
      end

      foreach (hn_hs[i]) begin
        h = hn_hs[i];
        hn_check(i, n25519, h, "n25519");
        hn_check(i, n448, h, "n448");
        hn_check(i, '1 >> 54, h, "n of 522 ones");
      end
      for (int i = 0; i < 40; i++) begin
        isk_ref_rand_modulus($urandom_range(160, 522), m);
        hn_check(i % 16, m, $urandom_range(0, 255), "random n");
      end

      isk_pre_ref_hn(8, n25519, hn);
      hasse_check(1, p25519, n25519, hn, "curve25519 h 8");
      isk_pre_ref_hn(4, n25519, hn);
      hasse_check(1, p25519, n25519, hn, "curve25519 h 4");
      isk_pre_ref_hn(4, n448, hn);
      hasse_check(2, p448, n448, hn, "curve448 h 4");
      isk_pre_ref_hn(2, n448, hn);
      hasse_check(2, p448, n448, hn, "curve448 h 2");
      hasse_check(3, p25519, n25519, 0, "hn 0");
      hasse_check(3, p25519, n25519, '1 >> 47, "hn of 529 ones");

      // Both sides of the trace bound, with hn below and above p + 1
      edge_ps[0] = p25519;
      edge_ps[1] = p448;
      foreach (edge_ps[i]) begin
        for (int sign = -1; sign <= 1; sign += 2) begin
          for (int delta = -2; delta <= 2; delta++) begin
            isk_pre_ref_hasse_edge(edge_ps[i], sign, delta, hn);
            hasse_check(4, edge_ps[i], i ? n448 : n25519, hn, $sformatf(
                        "trace bound p%0d sign %0d delta %0d", i ? 448 : 255, sign, delta));
          end
        end
      end

      // Both sides of the order bound n^2 > 16 p, with hn = p + 1
      for (bits = 160; bits <= 521; bits += 19) begin
        isk_ref_rand_modulus(bits, m);
        n_edge = 576'd1 << ((bits + 4) / 2);
        for (int delta = -3; delta <= 3; delta++) begin
          hasse_check(5, m, n_edge + 576'(delta), m + 1, $sformatf(
                      "order bound p%0d n = 2^%0d plus %0d", bits, (bits + 4) / 2, delta));
        end
        hasse_check(5, m, (576'd1 << 320) + 1, m + 1, $sformatf("n of six words p%0d", bits));
      end

      pass_count = 0;
      for (int i = 0; i < 40; i++) begin
        h = $urandom_range(1, 8);
        bits = $urandom_range(160, 521);
        isk_ref_rand_modulus(bits, m);
        isk_ref_rand_modulus(bits - $clog2(h + 1) + 1, n_rand);
        isk_pre_ref_hasse_edge(m, $urandom_range(0, 1) ? 1 : -1, -int'($urandom_range(0, 4)), hn);
        if (i % 2) isk_pre_ref_hn(h, n_rand, hn);
        pass_count += isk_pre_ref_hasse(m, n_rand, hn);
        hasse_check(i % 16, m, n_rand, hn, $sformatf("random p%0d", bits));
      end
      $display("pre: HASSE at most %0d cycles, %0d of 40 random cases pass", hasse_cycles_max,
               pass_count);
    end

    $display("pre: long moduli");
    lchk(1, 0, "m = 0");
    lchk(2, 1, "m = 1");
    lchk(3, 2, "m = 2");
    lchk(4, 3, "m = 3");
    lchk(5, long_modulus(2048) - 1, "even 2048-bit m");
    lchk(6, long_modulus(4096) ^ 1, "even 4096-bit m");
    lchk(7, long_modulus(64), "64-bit m");
    lchk(8, long_modulus(65), "65-bit m");
    lchk(9, long_modulus(4096), "4096-bit m");
    lchk(10, '1, "all ones");
    foreach (long_bits[i]) begin
      lchk(i % 16, long_modulus(long_bits[i]), $sformatf("%0d-bit m", long_bits[i]));
    end
    for (int i = 0; i < 60; i++) begin
      int bits = $urandom_range(2, 4096);
      lchk(i % 16, long_modulus(bits), $sformatf("random %0d-bit m", bits));
    end

    check(wild_steps == 0, $sformatf("doubling steps past the word count: %0d", wild_steps));
    repeat (10) @(posedge clk);
    report_result("pre");
  end

  initial begin
    #200000000;
    report_timeout("pre");
  end

endmodule
