// Top-level MODEXP tests
package isk_tests_modexp_pkg;
  import isk_model_pkg::*;
  import isk_tb_pkg::*;
  import isk_tests_pkg::*;
  import isk_regs_model_pkg::*;
  import isk_tests_regs_pkg::*;

  class isk_tests_modexp extends isk_regs_tests;
    // Widest modulus that takes an exponent of its own length; wider ones take a short exponent
    int full_bits = 1024;

    // LONG_USED samples of the running test
    int long_used_peak = 0;
    int long_limit_hits = 0;
    int long_samples = 0;
    bit sampling = 0;

    function new(isk_env env);
      super.new(env);
      void'($value$plusargs("MODEXP_FULL_BITS=%d", full_bits));
    endfunction

    function string zeros(int count);
      string hex = "";
      for (int i = 0; i < count; i++) hex = {hex, "00"};
      return hex;
    endfunction

    // Operand of total bytes whose top byte is nonzero, above the value hex
    function string widen(string hex, int total);
      return {$sformatf("%02x", $urandom_range(1, 255)), zeros(total - 1 - hex.len() / 2), hex};
    endfunction

    // Exponent length for a modulus: its own length up to full_bits, a few words beyond
    function int exponent_bits(int m_bits);
      return m_bits <= full_bits ? m_bits : $urandom_range(17, 40);
    endfunction

    function isk_job modexp(int m_bits, int e_bits, int m_kind = ModOdd, int b_kind = BaseRandom,
                            int e_kind = ExpRandom);
      isk_job job = env.make_modexp(m_bits, e_bits, m_kind, b_kind, e_kind);
      job.cross_page = 5'($urandom_range(7) == 0 ? $urandom : 0);
      return job;
    endfunction

    // Print one line per job of a finished batch
    function void report(string what, isk_job q[$]);
      int counts[int];
      string line = "";
      foreach (q[i]) counts[q[i].status] = counts.exists(q[i].status) ? counts[q[i].status] + 1 : 1;
      foreach (counts[st]) line = {line, $sformatf(" status %0d: %0d", st, counts[st])};
      $display("%s: %0d jobs,%s, at cycle %0d", what, q.size(), line, env.cycle());
    endfunction

    // Sample LONG_USED against LONG_LIMIT until sampling is cleared
    task sample_long_used(int limit);
      bit [31:0] used;
      while (sampling) begin
        env.axil.read(RegLongUsed, used);
        long_samples++;
        if (used > long_used_peak) long_used_peak = used;
        if (used == limit) long_limit_hits++;
        if (used > limit) fail($sformatf("LONG_USED %0d above LONG_LIMIT %0d", used, limit));
        repeat ($urandom_range(50, 400)) @(posedge axi_vif.clk);
      end
    endtask

    // Read every record of the error log, compare it with the model and pop it
    task pop_log();
      bit [31:0] status;
      env.axil.read(RegErrStatus, status);
      for (int i = 0; i < status[4:0]; i++) pop_one_checked();
      env.axil.expect_reg(RegErrStatus, 0, "ERR_STATUS after popping the log", 32'h1F);
    endtask

    // Moduli of each word count in this run's share, at a length of whole words and one that is not
    task test_modexp_sizes();
      int first = 1;
      int last = 64;
      isk_job q[$];
      if (part >= 0) begin
        first = 16 * part + 1;
        last  = 16 * part + 16;
      end
      env.hang_cycles = 8_000_000;
      env.setup_ring(0, 64, 0, 1, 16, 1, 1);
      env.setup_ring(1, 64, 1, 1, 16, 1, 1);
      env.setup_ring(2, 64);
      $display("modexp sizes: %0d to %0d words, exponents of the modulus length up to %0d bits", first, last,
               full_bits);
      for (int words = first; words <= last; words++) begin
        int lengths[2];
        isk_job pair[$];
        lengths[0] = 64 * words;
        lengths[1] = words == 17 ? 1025 : words == 1 ? $urandom_range(2, 63) : 64 * words - $urandom_range(1, 63);
        foreach (lengths[i]) pair.push_back(modexp(lengths[i], exponent_bits(lengths[i])));

        // Square back to back: an exponent of ones at every fourth word count
        if (words % 4 == 0) pair.push_back(modexp(lengths[1], exponent_bits(lengths[1]), ModOdd, BaseRandom, ExpOnes));
        foreach (pair[i]) begin
          isk_job one[$];
          one.push_back(pair[i]);
          env.submit(words % 3, one);
          q.push_back(pair[i]);
        end
        $display("  %0d words: moduli of %0d and %0d bits submitted at cycle %0d", words, lengths[0], lengths[1],
                 env.cycle());
      end
      env.drain();
      report("modexp sizes", q);
      foreach (q[i]) if (q[i].status != StOk) fail($sformatf("%s: status %0d", q[i].describe(), q[i].status));
    endtask

    // Edge values of each operand, the checks in order, lengths and placement
    task test_modexp_values();
      int sizes[$] = '{$urandom_range(2, 63), 64, 65, 127, 521, 1024, 1025};
      bit [31:0] value;
      isk_job q[$];
      env.hang_cycles = 4_000_000;
      env.setup_ring(0, 64, 0, 1, 16, 1, 1);
      env.setup_ring(5, 64);
      env.load_curve(5, 3, secp256k1);
      if (env.ctx_handle[9] >= 0) fail("context 9 is expected INVALID");
      foreach (sizes[s]) begin
        int bits = sizes[s];
        int e_bits = bits > 256 ? 64 : bits;
        isk_job job;

        // Part 0 takes the sizes up to 521 bits, part 1 1,024 bits and part 2 1,025 bits
        if (part >= 0 && (s < 5 ? 0 : s - 4) != part) continue;
        $display("modexp values at %0d bits", bits);
        q.delete();

        // Bases 0, 1 and m - 1, exponents 0, 1, 2, empty and longer than m
        q.push_back(modexp(bits, e_bits, ModOdd, BaseZero));
        q.push_back(modexp(bits, e_bits, ModOdd, BaseOne));
        q.push_back(modexp(bits, e_bits, ModOdd, BaseMMinus1));
        q.push_back(modexp(bits, 0, ModOdd, BaseRandom, ExpZero));
        job = modexp(bits, 0, ModOdd, BaseRandom, ExpZero);
        job.operand[2] = zeros($urandom_range(2, 70));
        q.push_back(job);
        q.push_back(modexp(bits, 0, ModOdd, BaseRandom, ExpEmpty));
        q.push_back(modexp(bits, 1, ModOdd, BaseRandom, ExpOne));
        q.push_back(modexp(bits, 2, ModOdd, BaseRandom, ExpTwo));
        q.push_back(modexp(bits, bits + $urandom_range(1, 200), ModOdd, BaseRandom));
        q.push_back(modexp(bits, e_bits, ModOnes, BaseMMinus1));

        // Leading zero bytes on each operand, and past 512 bytes on m and b, and on e at the small sizes
        // only, since build F runs its windows over all 512 bytes of such an e
        for (int k = 0; k < 3; k++) begin
          job = modexp(bits, e_bits);
          job.operand[k] = {zeros($urandom_range(1, 40)), job.operand[k]};
          q.push_back(job);
        end
        job = modexp(bits, e_bits);
        for (int k = 0; k < (bits <= 127 ? 3 : 2); k++)
          job.operand[k] = {zeros(ModexpBytes + $urandom_range(1, 90)), job.operand[k]};
        q.push_back(job);

        // Modulus faults: even, 1, 0, empty
        q.push_back(modexp(bits, e_bits, ModEven));
        q.push_back(modexp(bits, e_bits, ModOne));
        q.push_back(modexp(bits, e_bits, ModZero));
        job = modexp(bits, e_bits, ModOne);
        job.operand[0] = "";
        q.push_back(job);

        // Bases not below m, and an even m with such a base, which MODULUS reports first
        q.push_back(modexp(bits, e_bits, ModOdd, BaseM));
        q.push_back(modexp(bits, e_bits, ModOdd, BaseAboveM));
        q.push_back(modexp(bits, e_bits, ModEven, BaseAboveM));

        // A nonzero byte above 4,096 bits in each operand, also ahead of an even m
        for (int k = 0; k < 3; k++) begin
          job = modexp(bits, e_bits);
          job.operand[k] = widen(job.operand[k], ModexpBytes + $urandom_range(1, 40));
          q.push_back(job);
        end
        job = modexp(bits, e_bits, ModEven, BaseAboveM);
        job.operand[2] = widen(job.operand[2], ModexpBytes + 1);
        q.push_back(job);

        // Context field on a VALID context and on an INVALID one
        job = modexp(bits, e_bits);
        job.ctx = 3;
        q.push_back(job);
        job = modexp(bits, e_bits);
        job.ctx = 9;
        q.push_back(job);

        // Every operand and the result across a 4 KB boundary
        job = modexp(bits, e_bits);
        job.cross_page = 5'b10111;
        q.push_back(job);
        env.submit(s % 2 ? 5 : 0, q);

        // A running MODEXP holds no context reference
        repeat (2000) @(posedge axi_vif.clk);
        env.axil.read(RegCtxBusy, value);
        if (value[3] || value[9]) fail($sformatf("CTX_BUSY %h with only MODEXPs naming contexts 3 and 9", value));
        env.drain();
        report($sformatf("modexp values at %0d bits", bits), q);
        pop_log();
      end
      env.axil.expect_reg(RegCtxState, 32'h0000_0080, "CTX_STATE after MODEXPs naming contexts 3 and 9",
                          32'h000C_00C0);
    endtask

    // A 3-bit window exponent of two LWIN pieces whose top piece is all zero
    task test_modexp_pieces();
      isk_job q[$];
      isk_job job;
      env.hang_cycles = 4_000_000;
      env.setup_ring(0, 64, 0, 1, 16, 1, 1);

      // Pad a 384-bit exponent to 49 bytes, so that its 131 digits span two pieces and the top three are zero
      job = modexp(2112, 384);
      job.operand[2] = {zeros(49 - job.operand[2].len() / 2), job.operand[2]};
      q.push_back(job);
      $display("modexp pieces: a 2,112-bit modulus and a 49-byte exponent with a zero top byte");
      env.submit(0, q);
      env.drain();
      report("modexp pieces", q);
      foreach (q[i]) if (q[i].status != StOk) fail($sformatf("%s: status %0d", q[i].describe(), q[i].status));
    endtask

    // SLVERR and DECERR on each operand read and on the result write, and a failed record write of MODULUS
    task test_modexp_bus_error();
      bit [1:0] resps[2] = '{RespSlverr, RespDecerr};
      bit [31:0] info;
      bit [63:0] addr;
      isk_job q[$];
      isk_job job;
      env.hang_cycles = 4_000_000;
      env.setup_ring(2, 32, 0, 1, 16, 1, 1);
      foreach (resps[i])
        for (int k = 0; k < 4; k++) begin
          string what = k == 3 ? "result write" : $sformatf("operand %0d read", k);
          $display("modexp %s error, response %0d", what, resps[i]);
          q.delete();
          q.push_back(modexp(512, 64));
          job = modexp(k == 3 && i == 1 ? 1100 : 700, 80);
          if (k == 3 && i == 1) job.cross_page = 5'b10000;
          q.push_back(job);
          q.push_back(modexp(300, 64));
          env.submit(2, q, 0);
          if (k < 3) env.mem.add_error(job.operand_addr[k] + $urandom_range(job.operand[k].len() / 2 - 1), 1,
                                       resps[i], 1, 0);
          else if (job.cross_page[4]) env.mem.add_error((job.result_addr + 4095) & ~64'hFFF, 1, resps[i], 0, 1);
          else env.mem.add_error(job.result_addr + $urandom_range(job.result_len - 1), 1, resps[i], 0, 1);
          job.allowed = 32'(1) << StBusError;
          job.check_untouched = 0;
          env.axil.write(env.rings[2].reg_addr(RingProd), 32'(env.rings[2].prod));
          env.drain(1 << 2);
          env.mem.clear_errors();
          report($sformatf("modexp %s error", what), q);
          pop_log();
        end

      $display("record write error of a MODEXP completing with MODULUS");
      q.delete();
      job = modexp(256, 64, ModEven);
      job.skip_record = 1;
      q.push_back(job);
      q.push_back(modexp(256, 64));
      env.axil.write(env.rings[2].reg_addr(RingIrq), 32'h7);
      env.mem.add_error(env.rings[2].cq_base + 16 * env.rings[2].prod[11:0], 16, RespSlverr, 0, 1);
      env.submit(2, q);
      env.drain(1 << 2);
      env.mem.clear_errors();
      env.axil.read(RegErrInfo, info);
      if (!info[31] || !info[29] || info[23:20] != 4'(StModulus) || !info[27])
        fail($sformatf("ERR_INFO %h for a failed record of MODULUS, expected STATUS_HI, CPL and status 0", info));
      pop_log();
      env.axil.write(env.rings[2].reg_addr(RingIrq), 32'h7);
      q.delete();
      for (int i = 0; i < 4; i++) q.push_back(modexp($urandom_range(64, 1024), 64));
      env.submit(2, q);
      env.drain(1 << 2);
      report("modexp after the bus errors", q);
    endtask

    // Abort a long ring while its MODEXPs run and wait, then run MODEXPs on the freed lanes
    task test_modexp_abort();
      isk_job q[$];
      isk_job held[$];
      bit [31:0] value;
      int bits = full_bits >= 2048 ? 2048 : 1024;
      env.hang_cycles = 8_000_000;
      env.setup_ring(0, 32, 0, 1, 16, 1, 1);
      env.setup_ring(1, 32, 0, 1, 16, 1, 1);
      env.axil.write(RegLongLimit, 12);
      for (int i = 0; i < 12; i++) begin
        isk_job job = modexp(bits, bits);
        env.predict(job);
        job.allowed |= 32'(1) << StAborted;
        q.push_back(job);
      end
      env.submit(0, q);
      repeat (30000) @(posedge axi_vif.clk);
      env.axil.read(RegLongUsed, value);
      $display("aborting ring 0 with %0d MODEXPs of %0d bits running or waiting, LONG_USED %0d", q.size(), bits,
               value[4:0]);
      abort_ring(0, held);
      env.drain(1);
      report("aborted ring", q);
      repeat (100) @(posedge axi_vif.clk);
      env.axil.expect_reg(env.rings[0].reg_addr(RingStatus), 0, "STATUS after abort", 32'h1F03);
      env.axil.expect_reg(RegLongUsed, 0, "LONG_USED after the abort");

      $display("MODEXPs on ring 1 after the abort");
      q.delete();
      for (int i = 0; i < 8; i++) q.push_back(modexp(bits, 64));
      env.submit(1, q);
      env.drain(1 << 1);
      report("after the abort", q);
      restore(0, held);
      env.set_ctrl(0, 1, 0, 1, 16, 1);
      env.drain(1);
      env.axil.write(RegLongLimit, LongLimitReset);
    endtask

    // Reset while MODEXPs run, then MODEXPs and verifies on reset settings
    task test_modexp_reset();
      isk_job q[$];
      int bits = full_bits >= 2048 ? 2048 : 1024;
      env.hang_cycles = 8_000_000;
      env.setup_ring(3, 16, 0, 1, 16, 1, 1);
      env.setup_ring(4, 16);
      for (int i = 0; i < 10; i++) q.push_back(modexp(bits, bits));
      env.submit(3, q);
      q.delete();
      for (int i = 0; i < 6; i++) q.push_back(modexp(bits / 2, bits / 2));
      env.submit(4, q);
      repeat ($urandom_range(20000, 60000)) @(posedge axi_vif.clk);
      $display("reset with MODEXPs running at cycle %0d", env.cycle());
      first_cycle_access();
      check_reset_values(1);

      $display("fresh MODEXPs after the reset");
      env.setup_ring(3, 16, 0, 1, 16, 1, 1);
      env.setup_ring(4, 16);
      q.delete();
      for (int i = 0; i < 8; i++) q.push_back(modexp(bits, 128));
      env.submit(3, q);
      env.load_curve(4, 0, secp256k1);
      use_context(4, 0, secp256k1, 4);
      env.drain();
      report("after the reset", q);
    endtask

    // MODEXPs beside verifies, raw commands and reloads of the contexts the MODEXPs name
    task test_modexp_mix();
      int curves[2] = '{secp256k1, p256};
      isk_job queues[4][$];
      env.hang_cycles = 4_000_000;
      env.setup_ring(0, 32, 0, 1, 16, 1, 1);
      env.setup_ring(1, 32, 1, 2, 8);
      env.setup_ring(2, 16);
      env.setup_ring(3, 32, 0, 3, 16);
      env.load_curve(1, 0, secp256k1);
      env.load_curve(1, 1, p256);
      for (int round = 0; round < 3; round++) begin
        if (part >= 0 && round != part) continue;
        $display("modexp mix round %0d", round);
        env.slave.set_speed($urandom_range(30, 100), $urandom_range(30, 100), $urandom_range(0, 40));
        foreach (queues[r]) queues[r].delete();
        for (int i = 0; i < 10; i++) begin
          isk_job job = modexp($urandom_range(64, 1024), $urandom_range(8, 256));
          job.ctx = 4'($urandom_range(5, 7));
          queues[0].push_back(job);
        end
        for (int i = 0; i < 12; i++) begin
          int h = $urandom_range(1);
          queues[1].push_back(env.make_job(curves[h], OpVerify, h));
        end

        // Reload contexts 5 to 7, which only MODEXPs name, while the MODEXPs run
        for (int i = 0; i < 3; i++) queues[2].push_back(env.make_job(curves[i % 2], OpCtxLoad, 5 + i));
        for (int i = 0; i < 10; i++) begin
          int ops[4] = '{OpFmul, OpPdbl, OpModexp, OpPmul};
          int op = ops[$urandom_range(3)];
          int h = $urandom_range(1);
          queues[3].push_back(op == OpModexp ? env.random_modexp(512, 128) : env.make_job(curves[h], op, h));
        end
        fork
          env.submit(0, queues[0]);
          env.submit(1, queues[1]);
          env.submit(2, queues[2]);
          env.submit(3, queues[3]);
        join
        env.drain();
        report("modexp ring", queues[0]);
        report("verify ring", queues[1]);
        report("context loads", queues[2]);
        report("raw commands", queues[3]);
        foreach (queues[2][i])
        if (queues[2][i].status != StOk) fail($sformatf("%s: CTX_LOAD beside MODEXPs ended with %0d",
                                                        queues[2][i].describe(), queues[2][i].status));
      end
      env.slave.set_speed(70, 80, 30);
    endtask

    // Long rings under several limits, a lowered limit, and a ring of verifies that keeps completing
    task test_modexp_limit();
      int limits[4] = '{1, 2, 3, LongLimitReset};
      env.hang_cycles = 4_000_000;
      env.setup_ring(0, 16);
      env.load_curve(0, 0, secp256k1);
      foreach (limits[l]) begin
        isk_job queues[4][$];
        int limit = limits[l];
        if (part >= 0 && l != part) continue;
        env.setup_ring(0, 16);
        for (int r = 1; r < 4; r++) env.setup_ring(r, 16, r == 3, 1, 16, 1, 1);
        env.axil.write(RegLongLimit, limit);
        $display("LONG_LIMIT %0d: 30 MODEXPs on three long rings beside 12 verifies", limit);
        for (int r = 1; r < 4; r++)
          for (int i = 0; i < 10; i++) queues[r].push_back(modexp($urandom_range(64, 512), $urandom_range(64, 256)));
        for (int i = 0; i < 12; i++) queues[0].push_back(env.make_job(secp256k1, OpVerify, 0));
        long_used_peak = 0;
        long_limit_hits = 0;
        long_samples = 0;
        sampling = 1;
        fork
          sample_long_used(limit);
          begin
            fork
              env.submit(1, queues[1]);
              env.submit(2, queues[2]);
              env.submit(3, queues[3]);
            join
            repeat (500) @(posedge axi_vif.clk);
            env.submit(0, queues[0]);
            env.drain(1);
            $display("  verifies done at cycle %0d with MODEXPs still queued", env.cycle());
            env.drain();
            sampling = 0;
          end
        join
        $display("  LONG_USED peak %0d over %0d samples, at the limit in %0d", long_used_peak, long_samples,
                 long_limit_hits);
        if (long_limit_hits == 0) fail($sformatf("coverage: LONG_USED never reached LONG_LIMIT %0d", limit));
        foreach (queues[r]) report($sformatf("  ring %0d", r), queues[r]);
      end
      if (part < 0 || part == 4) lower_limit();
    endtask

    // Lower LONG_LIMIT below LONG_USED: no long fetch until enough of the long descriptors complete
    task lower_limit();
      isk_job q[$];
      bit [31:0] used;
      bit [31:0] previous;
      longint start;
      env.setup_ring(1, 32, 0, 1, 16, 1, 1);
      env.axil.write(RegLongLimit, 6);
      for (int i = 0; i < 20; i++) q.push_back(modexp($urandom_range(256, 1024), $urandom_range(64, 256)));
      env.submit(1, q);
      start = env.cycle();
      do env.axil.read(RegLongUsed, used); while (used < 6 && env.cycle() - start < 100000);
      env.axil.write(RegLongLimit, 2);
      env.axil.read(RegLongUsed, previous);
      $display("LONG_LIMIT lowered from 6 to 2 with LONG_USED %0d", previous);
      if (previous < 3) fail($sformatf("coverage: LONG_USED %0d when LONG_LIMIT fell to 2", previous));
      while (previous >= 2 && env.rings[1].pending.size() > 0) begin
        repeat (100) @(posedge axi_vif.clk);
        env.collect(1);
        env.axil.read(RegLongUsed, used);
        if (used > previous)
          fail($sformatf("LONG_USED rose from %0d to %0d after LONG_LIMIT fell to 2", previous, used));
        previous = used;
      end
      sampling = 1;
      fork
        sample_long_used(2);
        begin
          env.drain(1 << 1);
          sampling = 0;
        end
      join
      report("lowered limit", q);
      env.axil.write(RegLongLimit, LongLimitReset);
    endtask

    // Build F: one MODEXP in flight, its compute time against the word count of m and e's effective length
    task test_modexp_ct();
      int word_counts[2] = '{1, 2};
      if (!full_build) fail("build F test run on a simulator without isk_top_f");
      env.hang_cycles = 4_000_000;
      env.slave.set_speed(100, 100, 0);
      env.slave.in_order = 1;
      env.axil.max_gap = 0;
      env.fixed_layout = 1;
      env.setup_ring(0, 4, 0, 1, 1, 1, 1);
      foreach (word_counts[w]) begin
        int bits = 64 * word_counts[w];
        longint compute_ref = -1;
        longint e2e_ref = -1;
        int base_bits = bits - $urandom_range(0, 40);
        isk_job base = modexp(base_bits, 8 * ModexpBytes);
        for (int variant = 0; variant < 4; variant++) begin
          isk_job job;
          longint compute;
          longint e2e;
          string what;
          case (variant)
            0: begin
              job = base;
              what = "512-byte exponent";
            end
            1: begin
              job = env.make_modexp(bits, 8);
              job.operand = base.operand;
              job.operand[2] = {zeros(8), base.operand[2]};
              what = "the same exponent as 520 bytes";
            end
            2: begin
              job = modexp(base_bits, 8 * ModexpBytes);
              what = "other m, b and e of the same lengths";
            end
            default: begin
              job = modexp(base_bits, 8, ModOdd, BaseOne, ExpOne);
              job.operand[2] = {zeros(ModexpBytes - 1), "01"};
              what = "e = 1 as 512 bytes and b = 1";
            end
          endcase
          job.cross_page = 0;
          run_timed(job, compute, e2e);
          $display("modexp ct %0d words, %s: %0d cycles from the last operand beat to the result, %0d from fetch to record",
                   word_counts[w], what, compute, e2e);
          if (job.status != StOk) fail($sformatf("modexp ct %s: status %0d", what, job.status));
          if (compute_ref < 0) begin
            compute_ref = compute;
            e2e_ref = e2e;
          end else if (compute != compute_ref)
            fail($sformatf("modexp ct %0d words, %s: %0d cycles, the 512-byte exponent took %0d", word_counts[w], what,
                           compute, compute_ref));
          else if (variant >= 2 && e2e != e2e_ref)
            fail($sformatf("modexp ct %0d words, %s: %0d cycles from fetch to record, reference %0d", word_counts[w],
                           what, e2e, e2e_ref));
        end
      end
      env.slave.set_speed(70, 80, 30);
      env.slave.in_order = 0;
    endtask

    // Run one job alone and time it on the bus
    task run_timed(isk_job job, output longint compute, output longint e2e);
      isk_job q[$];
      q.push_back(job);
      watch_sq_lo = env.rings[0].sq_base;
      watch_sq_hi = env.rings[0].sq_base + 64 * env.rings[0].size;
      watch_cq_lo = env.rings[0].cq_base;
      watch_cq_hi = env.rings[0].cq_base + 16 * env.rings[0].size;
      watch_fetch = -1;
      watch_record = -1;
      watch_read_last = -1;
      watch_result = -1;
      env.submit(0, q, 0);
      watch_result_lo = job.result_addr & ~64'hF;
      watch_result_hi = job.result_addr + job.result_len;
      probe_on = 1;
      env.axil.write(env.rings[0].reg_addr(RingProd), 32'(env.rings[0].prod));
      env.drain(1);
      probe_on = 0;
      compute = watch_result - watch_read_last;
      e2e = watch_record - watch_fetch;
      if (watch_result < 0 || watch_read_last < 0 || watch_fetch < 0 || watch_record < 0)
        fail("modexp ct: a fetch, operand beat, result write or record write was not seen");
    endtask

    // Four 4,096-bit MODEXPs beside a stream of verifies
    task test_modexp_long_verify();
      isk_job q[$];
      bit done = 0;
      int batches = 0;
      longint gap_peak = 0;
      env.hang_cycles = 30_000_000;
      env.setup_ring(0, 8, 0, 1, 16, 1, 1);
      env.setup_ring(1, 32, 1);
      env.load_curve(1, 0, secp256k1);
      for (int i = 0; i < 4; i++) q.push_back(modexp(4096, 4096));
      $display("four 4,096-bit MODEXPs beside verifies");
      fork
        begin
          env.submit(0, q);
          env.drain(1);
          done = 1;
        end
        while (!done) begin
          isk_job v[$];
          longint start = env.cycle();
          for (int i = 0; i < 8; i++) v.push_back(env.make_job(secp256k1, OpVerify, 0));
          env.submit(1, v);
          env.drain(1 << 1);
          batches++;
          if (env.cycle() - start > gap_peak) gap_peak = env.cycle() - start;
          if (batches % 20 == 0) $display("  %0d verify batches done at cycle %0d", batches, env.cycle());
        end
      join
      report("4,096-bit MODEXPs", q);
      $display("%0d batches of 8 verifies, the slowest in %0d cycles", batches, gap_peak);
    endtask

    // Sixteen 4,096-bit MODEXPs on four long rings beside a ring of verifies
    task test_modexp_long_rings();
      isk_job queues[4][$];
      bit done = 0;
      int batches = 0;
      longint gap_peak = 0;
      env.hang_cycles = 60_000_000;
      for (int r = 0; r < 4; r++) env.setup_ring(r, 8, 0, 1, 16, 1, 1);
      env.setup_ring(4, 32);
      env.load_curve(4, 0, secp256k1);
      for (int r = 0; r < 4; r++) for (int i = 0; i < 4; i++) queues[r].push_back(modexp(4096, 4096));
      $display("sixteen 4,096-bit MODEXPs on long rings beside verifies, LONG_LIMIT %0d", LongLimitReset);
      long_used_peak = 0;
      long_limit_hits = 0;
      sampling = 1;
      fork
        sample_long_used(LongLimitReset);
        begin
          fork
            env.submit(0, queues[0]);
            env.submit(1, queues[1]);
            env.submit(2, queues[2]);
            env.submit(3, queues[3]);
          join
          env.drain(4'hF);
          done = 1;
          sampling = 0;
        end
        while (!done) begin
          isk_job v[$];
          longint start = env.cycle();
          for (int i = 0; i < 8; i++) v.push_back(env.make_job(secp256k1, OpVerify, 0));
          env.submit(4, v);
          env.drain(1 << 4);
          batches++;
          if (env.cycle() - start > gap_peak) gap_peak = env.cycle() - start;
          if (batches % 20 == 0) $display("  %0d verify batches done at cycle %0d", batches, env.cycle());
        end
      join
      foreach (queues[r]) report($sformatf("long ring %0d", r), queues[r]);
      $display("%0d batches of 8 verifies, the slowest in %0d cycles; LONG_USED peak %0d", batches, gap_peak,
               long_used_peak);
      if (gap_peak > 2_000_000) fail($sformatf("a batch of 8 verifies took %0d cycles beside the MODEXPs", gap_peak));
    endtask

    // Build F: one MODEXP alone at 2,048 bits (PART 0) and 4,096 bits (PART 1), and eight 1,024-bit
    // MODEXPs in flight (PART 2)
    task test_perf_rsa();
      if (!full_build) fail("perf_rsa run on a simulator without isk_top_f");
      if (!lane_probe) fail("perf_rsa run on a simulator without the lane probe");
      if (part < 0 || part == 0) perf_rsa_alone(2048, 1_450_000);
      if (part < 0 || part == 1) perf_rsa_alone(4096, 11_800_000);
      if (part < 0 || part == 2) perf_rsa_lanes(1024, 8, 85);
    endtask

    // One MODEXP of bits-long m and e alone on a bus at full speed, from descriptor fetch to record
    task perf_rsa_alone(int bits, longint target);
      int words = bits / 64;
      int steps = 2 * words * ((words + 3) / 4);
      int tail_budget = 6 + 2 * ((words + 3) / 4) + 3;
      longint compute;
      longint e2e;
      longint product_cycles;
      bit done = 0;
      isk_job job;
      env.hang_cycles = 2 * target;
      env.slave.set_speed(100, 100, 0);
      env.slave.in_order = 1;
      env.axil.max_gap = 0;
      env.fixed_layout = 1;
      env.setup_ring(0, 4, 0, 1, 1, 1, 1);
      job = modexp(bits, bits);
      job.cross_page = 0;
      $display("perf_rsa: one %0d-bit MODEXP with a %0d-bit exponent at cycle %0d", bits, bits, env.cycle());
      clear_long_probe();
      fork
        begin
          run_timed(job, compute, e2e);
          done = 1;
        end
        while (!done) begin
          repeat (1000) @(posedge axi_vif.clk);
          if (env.cycle() % 1_000_000 < 1000)
            $display("perf_rsa: %0d products at cycle %0d", long_products, env.cycle());
        end
      join
      if (job.status != StOk) fail($sformatf("perf_rsa %0d bits: status %0d", bits, job.status));

      // Print the job's span, then its products
      $display("perf_rsa %0d-bit MODEXP alone: %0d cycles from descriptor fetch to completion record (target at most %0d)",
               bits, e2e, target);
      $display("perf_rsa %0d-bit MODEXP alone: %0d cycles from the last operand beat to the first result write",
               bits, compute);
      if (long_products == 0 || long_chained == 0 || long_writes != long_products) begin
        fail($sformatf("perf_rsa %0d bits: the probe saw %0d products, %0d result writes and %0d chained pairs",
                       bits, long_products, long_writes, long_chained));
        return;
      end
      if (long_steps != longint'(steps) * long_products)
        fail($sformatf("perf_rsa %0d bits: %0d steps in %0d products, expected %0d each", bits, long_steps,
                       long_products, steps));
      $display("perf_rsa long product at %0d words: %0d steps in %0.1f cycles from first to last step, %0.3f steps per cycle, over %0d products, longest %0d cycles",
               words, steps, 1.0 * long_span / long_products, 1.0 * long_steps / long_span, long_products,
               long_span_peak);
      $display("perf_rsa serial tail at %0d words: %0.1f cycles from the last step to the result written, %0.1f to the next product's first step, over %0d pairs, longest %0d (design budget %0d)",
               words, 1.0 * long_to_write / long_writes, 1.0 * long_tail / long_chained, long_chained,
               long_tail_peak, tail_budget);
      product_cycles = long_span + long_tail;
      $display("perf_rsa %0d-bit MODEXP alone: %0d products, %0d cycles in their steps, %0d in %0d chained tails, %0d elsewhere (%0.1f%%)",
               bits, long_products, long_span, long_tail, long_chained, e2e - product_cycles,
               100.0 * (e2e - product_cycles) / e2e);
      if (e2e > target) $display("perf_rsa %0d-bit MODEXP alone: target missed", bits);
      env.slave.set_speed(70, 80, 30);
      env.slave.in_order = 0;
      env.fixed_layout = 0;
    endtask

    // MODEXPs of bits-long m and e on one ring, two to a lane, and the lanes' busy share from the last
    // job's first product step to the earliest last product step of any job
    task perf_rsa_lanes(int bits, int jobs, int target);
      isk_job q[$];
      longint start = -1;
      longint finish = -1;
      int ends_first = -1;
      int starts_last = -1;
      int per_lane[int];
      real busy;
      env.hang_cycles = 4_000_000;
      env.slave.set_speed(100, 100, 8);
      env.axil.max_gap = 0;
      env.setup_ring(0, 16, 0, 1, 16);
      for (int i = 0; i < jobs; i++) q.push_back(modexp(bits, bits));
      $display("perf_rsa: %0d MODEXPs of %0d bits with %0d-bit exponents at cycle %0d", jobs, bits, bits, env.cycle());
      clear_long_probe();
      env.submit(0, q);
      env.drain(1);
      report("perf_rsa", q);
      foreach (q[i]) if (q[i].status != StOk) fail($sformatf("%s: status %0d", q[i].describe(), q[i].status));

      // Find the span in which every job runs its products
      foreach (long_first_at[c]) begin
        int lane = long_lane[c];
        per_lane[lane] = per_lane.exists(lane) ? per_lane[lane] + 1 : 1;
        if (long_first_at[c] > start) begin
          start = long_first_at[c];
          starts_last = c;
        end
        if (finish < 0 || long_last_at[c] < finish) begin
          finish = long_last_at[c];
          ends_first = c;
        end
      end
      foreach (per_lane[lane]) begin
        $display("perf_rsa: lane %0d ran %0d of the MODEXPs", lane, per_lane[lane]);
        if (per_lane[lane] != 2) fail($sformatf("perf_rsa: lane %0d ran %0d MODEXPs, expected 2", lane, per_lane[lane]));
      end
      if (long_first_at.size() != jobs || finish <= start) begin
        fail($sformatf("perf_rsa: %0d long contexts ran products, and the %0d jobs never all ran at once",
                       long_first_at.size(), jobs));
        return;
      end
      busy = 100.0 * (long_last_busy[ends_first] - long_first_busy[starts_last]) / (4.0 * (finish - start));
      $display("perf_rsa %0d %0d-bit MODEXPs: %0.1f%% of lane cycles busy over %0d cycles with all %0d running (target at least %0d%%)",
               jobs, bits, busy, finish - start, jobs, target);
      $display("perf_rsa %0d %0d-bit MODEXPs: %0d products, %0.1f cycles from first to last step, %0.1f from the last step to the next product's first",
               jobs, bits, long_products, 1.0 * long_span / long_products,
               long_chained > 0 ? 1.0 * long_tail / long_chained : 0.0);
      if (busy < target) $display("perf_rsa %0d %0d-bit MODEXPs: target missed", jobs, bits);
      env.slave.set_speed(70, 80, 30);
    endtask

    function longint cycle_budget(string name);
      case (name)
        "modexp_sizes", "modexp_values", "modexp_mix", "modexp_limit": return 40_000_000;
        "modexp_bus_error", "modexp_abort", "modexp_reset", "modexp_ct", "modexp_pieces": return 20_000_000;
        "modexp_long_verify": return 100_000_000;
        "modexp_long_rings": return 400_000_000;
        "perf_rsa": return 40_000_000;
        default: return super.cycle_budget(name);
      endcase
    endfunction

    task run(string name);
      case (name)
        "modexp_sizes": test_modexp_sizes();
        "modexp_values": test_modexp_values();
        "modexp_pieces": test_modexp_pieces();
        "modexp_bus_error": test_modexp_bus_error();
        "modexp_abort": test_modexp_abort();
        "modexp_reset": test_modexp_reset();
        "modexp_mix": test_modexp_mix();
        "modexp_limit": test_modexp_limit();
        "modexp_ct": test_modexp_ct();
        "modexp_long_verify": test_modexp_long_verify();
        "modexp_long_rings": test_modexp_long_rings();
        "perf_rsa": test_perf_rsa();
        default: super.run(name);
      endcase
    endtask
  endclass
endpackage
