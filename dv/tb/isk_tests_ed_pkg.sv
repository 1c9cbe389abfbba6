// Top-level tests of the Edwards and Montgomery forms
package isk_tests_ed_pkg;
  import isk_model_pkg::*;
  import isk_tb_pkg::*;
  import isk_tests_pkg::*;
  import isk_tests_modexp_pkg::*;

  class isk_tests_ed extends isk_tests_modexp;
    string curve_file = "dv/tests/cases/curves_em.txt";
    string rfc8032_file = "dv/tests/cases/ed25519_rfc8032.txt";
    int edwards25519 = -1;
    int curve25519 = -1;
    int curve448 = -1;

    function new(isk_env env);
      super.new(env);
    endfunction

    // Read the case file once; a missing file or curve fails the test
    function int em_curve(string name);
      int idx;
      if (isk_model_em_load(curve_file) < 0) begin
        fail($sformatf("cannot read %s", curve_file));
        return -1;
      end
      idx = isk_model_em_index(name);
      if (idx < 0) begin
        fail($sformatf("%s has no curve %s", curve_file, name));
        return -1;
      end
      return isk_model_em_curve(idx);
    endfunction

    function void find_named();
      edwards25519 = em_curve("edwards25519");
      curve25519 = em_curve("curve25519");
      curve448 = em_curve("curve448");
    endfunction

    function string describe_curve(int handle);
      return $sformatf("%s curve of %0d bits, h %0d", isk_model_curve_form(handle) == 1 ? "E" : "M",
                       isk_model_curve_bits(handle, 0), isk_model_curve_cofactor(handle));
    endfunction

    // Curves of the case file by PART: the named ones, then the random ones by width. PART 3 names the
    // 384 and 521-bit curves that the case file does not hold yet, so it fails until they are added.
    function void part_curves(ref string names[$]);
      case (part)
        0: names = '{"edwards25519", "curve25519", "e192", "m192"};
        1: names = '{"e255", "e255b", "e255q", "m255", "e224", "m224", "e256", "m256"};
        2: names = '{"curve448"};
        3: names = '{"e384", "m384", "e521", "m521"};
        default:
        names = '{"edwards25519", "curve25519", "e192", "m192", "e255", "e255b", "e255q", "m255", "e224",
                  "m224", "e256", "m256", "curve448"};
      endcase
    endfunction

    function bit too_wide(int handle, string name);
      if (isk_model_curve_bits(handle, 0) <= max_bits) return 0;
      $display("skipping %s (%0d bits) above MAX_BITS", name, isk_model_curve_bits(handle, 0));
      return 1;
    endfunction

    // A raw command that exercises a loaded E or M context
    function isk_job use_job(int handle, int ctx);
      return env.make_job(handle, OpPmul, ctx, 0, EmValid);
    endfunction

    // CTX_LOAD of every curve of the part, each used after its load, then every load fault alone
    task test_em_ctx_load();
      string names[$];
      int ctx = 0;
      part_curves(names);
      env.setup_ring(0, 64, 0, 1, 8);
      foreach (names[i]) begin
        int handle = em_curve(names[i]);
        isk_job q[$];
        if (handle < 0) continue;
        if (too_wide(handle, names[i])) continue;
        $display("loading %s, %s, into context %0d", names[i], describe_curve(handle), ctx);
        env.load_curve(0, ctx, handle);
        expect_ctx_state(ctx, 2, names[i]);
        q.push_back(use_job(handle, ctx));
        env.submit(0, q);
        env.drain(1);

        $display("loading %s with each fault alone", names[i]);
        q.delete();
        for (int which = 0; which < LoadFaults; which++) begin
          isk_job job = env.make_job(handle, OpCtxLoad, ctx + 1);
          job.cofactor = isk_model_em_load_fault(handle, which);
          job.flags = 8'(isk_model_em_load_form() << FlagFormShift);
          for (int k = 0; k < 4; k++) job.operand[k] = isk_model_operand(k);
          q.push_back(job);
          q.push_back(use_job(handle, ctx + 1));
          $display("  fault %0d: %s", which, LoadFaultNames[which]);
        end
        env.submit(0, q);
        env.drain(1);
        ctx = (ctx + 2) % Contexts;
      end
    endtask

    // Contexts of each form for the FORM table: W, a non-EdDSA E, an EdDSA E and an M
    task load_form_contexts(int r, ref int handles[4]);
      handles[0] = secp256k1;
      handles[1] = em_curve("e255q");
      handles[2] = edwards25519;
      handles[3] = curve25519;
      foreach (handles[k]) if (handles[k] >= 0) env.load_curve(r, k, handles[k]);
    endtask

    // Operands for opcode op taken from a curve of the form the opcode is defined on
    function isk_job form_job(int op, int ctx);
      isk_job job;
      int source;
      case (op)
        OpEdVerify, OpEdSign, OpEdKeygen: source = edwards25519;
        OpXdh, OpXdhKeygen: source = curve25519;
        OpPadd, OpPdbl, OpPcheck, OpPmul2: source = edwards25519;
        default: source = secp256k1;
      endcase
      job = env.make_job(source, op, ctx, 0, op == OpEdVerify ? EdValid : GenValid);
      if (op == OpEdSign) job.operand[0] = "616263";
      if (op == OpXdh) job.operand[0] = {"09", {31{"00"}}};
      if (op == OpEdKeygen || op == OpXdhKeygen) job.operand[0] = "";
      return job;
    endfunction

    // Every operation on every form; the model gives FORM, BAD_OPCODE or the outcome on the form it is
    // defined on. Build F's EdDSA and XDH jobs on their own forms are left to their own tests.
    task test_em_form();
      int handles[4];
      int ops[$] = '{OpVerify, OpKeyCheck, OpDecompress, OpPadd, OpPdbl, OpPcheck, OpPmul, OpPmul2, OpFadd, OpFinv,
                     OpFexp, OpSign, OpEcdh, OpKeygen, OpEdVerify, OpEdSign, OpEdKeygen, OpXdh, OpXdhKeygen};
      isk_job q[$];
      find_named();
      env.setup_ring(2, 128, 0, 1, 8);
      load_form_contexts(2, handles);
      foreach (handles[ctx]) begin
        if (handles[ctx] < 0) continue;
        $display("every operation on context %0d, form %0d%s", ctx, isk_model_curve_form(handles[ctx]),
                 isk_model_eddsa_context(handles[ctx]) ? ", EdDSA" : "");
        foreach (ops[i]) begin
          isk_job job = form_job(ops[i], ctx);
          env.predict(job);
          if (job.phase_status[0] == 31) continue;
          q.push_back(job);
        end
        q.push_back(env.random_modexp(256, 64));
      end

      // Jobs on a context that is not VALID
      foreach (ops[i]) begin
        isk_job job = form_job(ops[i], 9);
        q.push_back(job);
      end
      env.submit(2, q);
      env.drain(1 << 2);
    endtask

    // Directed ED_VERIFYs of the RFC 8032 vectors, each also with its message changed
    task run_rfc8032(int r, int ctx);
      int fd = $fopen(rfc8032_file, "r");
      string line;
      int count = 0;
      isk_job q[$];
      if (fd == 0) begin
        fail($sformatf("cannot read %s", rfc8032_file));
        return;
      end
      while ($fgets(line, fd)) begin
        string name, secret, key, message, signature;
        if (line.len() < 2 || line[0] == "#") continue;
        if ($sscanf(line, "%s %s %s %s %s", name, secret, key, message, signature) != 5) begin
          fail($sformatf("unparsed line in %s: %s", rfc8032_file, line));
          continue;
        end
        if (message == "-") message = "";
        for (int flip = 0; flip < 2; flip++) begin
          isk_job job = new();
          string m = message;
          if (flip) m = {m, "00"};
          job.opcode = OpEdVerify;
          job.ctx = ctx;
          job.operand[0] = key;
          job.operand[1] = signature;
          job.operand[2] = isk_model_ed_digest(signature, key, m);
          job.operand[3] = "";
          q.push_back(job);
        end
        $display("RFC 8032 %s, message of %0d bytes, and with a byte appended", name, message.len() / 2);
        count++;
      end
      $fclose(fd);
      if (count != 4) fail($sformatf("%0d RFC 8032 vectors read, expected 4", count));
      env.submit(r, q);
      env.drain(1 << r);
    endtask

    // ED_VERIFYs of every kind on an EdDSA context, rounds times over
    function void queue_ed_kinds(int handle, int ctx, int rounds, ref isk_job q[$]);
      for (int round = 0; round < rounds; round++)
        for (int kind = EdValid; kind < EdKindsEnd; kind++) q.push_back(env.make_job(handle, OpEdVerify, ctx, 0, kind));
    endfunction

    // RFC 8032 vectors and every ED_VERIFY kind on edwards25519 (PART 0) and on the random EdDSA contexts
    // (PART 1)
    task test_ed_verify();
      longint evp_before = isk_model_ed_evp_verdicts();
      find_named();
      env.setup_ring(1, 64, 0, 1, 8);
      if (part <= 0) begin
        isk_job q[$];
        env.load_curve(1, 0, edwards25519);
        run_rfc8032(1, 0);
        $display("every ED_VERIFY kind on edwards25519");
        queue_ed_kinds(edwards25519, 0, 2, q);
        env.submit(1, q);
        env.drain(1 << 1);
        $display("%0d ED_VERIFY verdicts taken from EVP", isk_model_ed_evp_verdicts() - evp_before);
        if (isk_model_ed_evp_verdicts() - evp_before < 8) fail("EVP gave fewer verdicts than the RFC vectors");
      end
      if (part < 0 || part == 1) begin
        string names[$] = '{"e255", "e255b"};
        foreach (names[i]) begin
          isk_job q[$];
          int handle = em_curve(names[i]);
          if (handle < 0) continue;
          $display("every ED_VERIFY kind on %s", names[i]);
          env.load_curve(1, 1 + i, handle);
          queue_ed_kinds(handle, 1 + i, 1, q);
          env.submit(1, q);
          env.drain(1 << 1);
        end
      end
    endtask

    // Raw E and M commands of every kind on the curves of the part
    task test_em_raw();
      string names[$];
      int e_ops[$] = '{OpPadd, OpPdbl, OpPcheck, OpPmul, OpPmul2};
      part_curves(names);
      env.setup_ring(3, 128, 0, 1, 16);
      foreach (names[i]) begin
        int handle = em_curve(names[i]);
        int ctx = 4 + i % 8;
        isk_job q[$];
        if (handle < 0 || too_wide(handle, names[i])) continue;
        $display("raw commands on %s, %s", names[i], describe_curve(handle));
        env.load_curve(3, ctx, handle);
        if (isk_model_curve_bits(handle, 0) > 400) begin
          env.set_ctrl(3, 1, 0, 1, 4);
          env.hang_cycles = 4000000;
        end
        for (int kind = 0; kind < EmKinds; kind++) begin
          if (isk_model_curve_form(handle) == 1)
            foreach (e_ops[k]) q.push_back(env.make_job(handle, e_ops[k], ctx, 0, kind));
          else
            for (int k = 0; k < 2; k++) q.push_back(env.make_job(handle, OpPmul, ctx, 0, kind));
        end
        q.push_back(env.make_job(handle, OpFmul, ctx));
        q.push_back(env.make_job(handle, OpFinv, ctx, FlagModN));
        env.submit(3, q);
        env.drain(1 << 3);
      end
    endtask

    // ED_VERIFY beside VERIFY and MODEXP, with reloads of the contexts in use in ring order
    task test_ed_verify_mix();
      int e255;
      find_named();
      e255 = em_curve("e255");
      if (e255 < 0) return;
      env.setup_ring(0, 64, 0, 1, 8);
      env.setup_ring(5, 64, 1, 2, 8, 1, 1);
      env.load_curve(0, 0, edwards25519);
      env.load_curve(0, 1, secp256k1);
      env.load_curve(0, 2, edwards25519);
      for (int round = 0; round < 2; round++) begin
        isk_job a[$];
        isk_job b[$];
        int first = round == 0 ? edwards25519 : e255;
        int second = round == 0 ? e255 : edwards25519;
        // Context 0 keeps the second curve into the next round, whose first curve it is
        $display("round %0d: ED_VERIFY, VERIFY and MODEXP on ring 0, then reloads of contexts 0 and 1", round);
        for (int i = 0; i < 6; i++) begin
          a.push_back(env.make_job(first, OpEdVerify, 0, 0, i % 3 == 2 ? EdBadS : EdValid));
          a.push_back(env.make_job(secp256k1, OpVerify, 1));
          if (i % 2 == 0) a.push_back(env.random_modexp(512, 128));
        end
        a.push_back(env.make_job(second, OpCtxLoad, 0));
        a.push_back(env.make_job(edwards25519, OpCtxLoad, 1));
        for (int i = 0; i < 4; i++) begin
          a.push_back(env.make_job(second, OpEdVerify, 0, 0, i == 3 ? EdBadMessage : EdValid));
          a.push_back(env.make_job(edwards25519, OpEdVerify, 1));
          a.push_back(env.make_job(secp256k1, OpVerify, 1));
        end
        a.push_back(env.make_job(secp256k1, OpCtxLoad, 1));
        for (int i = 0; i < 8; i++) begin
          b.push_back(env.make_job(edwards25519, OpEdVerify, 2, 0, i % 4 == 3 ? EdASmall : EdValid));
          if (i % 3 == 0) b.push_back(env.random_modexp(1024, 256));
        end
        fork
          env.submit(0, a);
          env.submit(5, b);
        join
        env.drain((1 << 0) | (1 << 5));
      end
    endtask

    // Bus errors on each ED_VERIFY operand and on its completion record
    task test_ed_bus_error();
      bit [1:0] resps[2] = '{RespSlverr, RespDecerr};
      find_named();
      env.setup_ring(4, 16);
      env.load_curve(4, 3, edwards25519);
      for (int k = 0; k < 3; k++) begin
        isk_job q[$];
        isk_job job = env.make_job(edwards25519, OpEdVerify, 3);
        $display("ED_VERIFY operand %0d read error", k);
        q.push_back(env.make_job(edwards25519, OpEdVerify, 3));
        q.push_back(job);
        q.push_back(env.make_job(edwards25519, OpEdVerify, 3));
        env.submit(4, q, 0);
        env.mem.add_error(job.operand_addr[k] + $urandom_range(job.operand[k].len() / 2 - 1), 1, resps[k % 2], 1, 0);
        job.allowed = 32'(1) << StBusError;
        env.axil.write(env.rings[4].reg_addr(RingProd), 32'(env.rings[4].prod));
        env.drain(1 << 4);
        env.mem.clear_errors();
      end
      begin
        isk_job q[$];
        isk_job job = env.make_job(edwards25519, OpEdVerify, 3);
        bit [31:0] irq;
        $display("ED_VERIFY completion record write error");
        job.skip_record = 1;
        q.push_back(job);
        q.push_back(env.make_job(edwards25519, OpEdVerify, 3));
        env.axil.write(env.rings[4].reg_addr(RingIrq), 32'h3);
        env.mem.add_error(env.rings[4].cq_base + 16 * env.rings[4].prod[11:0], 16, RespSlverr, 0, 1);
        env.submit(4, q);
        env.drain(1 << 4);
        env.mem.clear_errors();
        env.axil.read(env.rings[4].reg_addr(RingIrq), irq);
        if (!irq[1]) fail("CPL_ERR not set after a failed ED_VERIFY record write");
      end
    endtask

    // Abort with ED_VERIFYs in flight, then reset with ED_VERIFYs in flight, and use the engine again
    task test_ed_abort();
      isk_job q[$];
      isk_job held[$];
      find_named();
      env.setup_ring(0, 32, 0, 1, 4);
      env.load_curve(0, 0, edwards25519);
      $display("aborting ring 0 with ED_VERIFYs running");
      for (int i = 0; i < 8; i++) begin
        isk_job job = env.make_job(edwards25519, OpEdVerify, 0, 0, i % 4 == 1 ? EdBadR : EdValid);
        env.predict(job);
        job.allowed |= 32'(1) << StAborted;
        q.push_back(job);
      end
      env.submit(0, q);
      repeat (3000) @(posedge axi_vif.clk);
      abort_ring(0, held);
      env.drain(1);
      env.axil.expect_reg(env.rings[0].reg_addr(RingCtrl), 0, "ENABLE after abort", 32'h1);
      $display("re-enabling ring 0 with %0d jobs not yet accepted", held.size());
      restore(0, held);
      env.set_ctrl(0, 1, 0, 1, 4);
      env.drain(1);

      $display("reset with ED_VERIFYs running");
      q.delete();
      for (int i = 0; i < 8; i++) q.push_back(env.make_job(edwards25519, OpEdVerify, 0));
      env.submit(0, q);
      repeat ($urandom_range(2000, 6000)) @(posedge axi_vif.clk);
      first_cycle_access();
      check_reset_values(1);
      $display("fresh ED_VERIFYs after reset");
      env.setup_ring(0, 16);
      q.delete();
      q.push_back(env.make_job(edwards25519, OpEdVerify, 0));
      env.submit(0, q);
      env.drain(1);
      env.load_curve(0, 0, edwards25519);
      q.delete();
      for (int i = 0; i < 4; i++) q.push_back(env.make_job(edwards25519, OpEdVerify, 0, 0, i == 3 ? EdSEqL : EdValid));
      env.submit(0, q);
      env.drain(1);
    endtask

    // Amortized ED_VERIFY cost and multiplier lane use on edwards25519, queued and counted as test_perf
    // does for VERIFY
    task test_perf_ed();
      string name = "perf edwards25519 ED_VERIFY";
      int batches = 4;
      longint evp_before;
      longint start;
      longint finish;
      longint busy_before;
      longint each;
      real busy;
      isk_job q[$];
      find_named();
      if (edwards25519 < 0) return;
      env.slave.set_speed(100, 100, 8);
      env.axil.max_gap = 0;
      env.setup_ring(0, 64, 1, 16, 16);
      env.load_curve(0, 0, edwards25519);
      expect_ctx_state(0, 2, "edwards25519 before the measurement");
      if (errors > 0) begin
        $display("%s: not measured, edwards25519 did not load", name);
        return;
      end

      // Valid signatures only, each verdict from EVP before the clock starts
      evp_before = isk_model_ed_evp_verdicts();
      for (int i = 0; i < 16 * batches; i++) begin
        isk_job job = env.make_job(edwards25519, OpEdVerify, 0, 0, EdValid);
        env.predict(job);
        if (job.phase_status[0] != StOk)
          fail($sformatf("model predicts status %0d for valid ED_VERIFY %0d", job.phase_status[0], i));
        q.push_back(job);
      end
      if (isk_model_ed_evp_verdicts() - evp_before != q.size())
        fail($sformatf("EVP gave %0d verdicts for %0d ED_VERIFYs", isk_model_ed_evp_verdicts() - evp_before,
                       q.size()));
      $display("%0d valid ED_VERIFYs on edwards25519, every verdict also from EVP, 16 in flight on ring 0",
               q.size());

      busy_before = lane_busy_total;
      start = env.cycle();
      env.submit(0, q);
      env.drain(1, 2000000);
      finish = env.cycle();
      each = (finish - start) / q.size();
      $display("%0d ED_VERIFY records checked against the model", q.size());

      // A span with wrong outcomes measures nothing, so it prints no figures
      if (errors > 0) begin
        $display("%s: not measured, %0d errors in the run", name, errors);
        return;
      end

      // Figures beside their targets
      $display("%s: %0d verifications in %0d cycles, %0d cycles each (target 11250)", name, q.size(),
               finish - start, each);
      if (each > 11250) $display("%s: target missed", name);
      if (lane_probe) begin
        busy = 100.0 * (lane_busy_total - busy_before) / (4.0 * (finish - start));
        $display("%s: multiplier lanes busy %0.1f%% (target 65%%)", name, busy);
        if (busy < 65.0) $display("%s: target missed", name);
      end else begin
        $display("%s: multiplier lane use not measured", name);
        fail("ED_VERIFY lane use not measured: the simulator has no lane probe");
      end
    endtask

    function longint cycle_budget(string name);
      case (name)
        "perf_ed": return 6_000_000;
        "em_ctx_load", "em_raw": return 200_000_000;
        "em_form", "ed_verify", "ed_verify_mix", "ed_bus_error", "ed_abort": return 40_000_000;
        default: return super.cycle_budget(name);
      endcase
    endfunction

    task run(string name);
      case (name)
        "em_ctx_load": test_em_ctx_load();
        "em_form": test_em_form();
        "ed_verify": test_ed_verify();
        "em_raw": test_em_raw();
        "ed_verify_mix": test_ed_verify_mix();
        "ed_bus_error": test_ed_bus_error();
        "ed_abort": test_ed_abort();
        "perf_ed": test_perf_ed();
        default: super.run(name);
      endcase
    endtask
  endclass
endpackage
