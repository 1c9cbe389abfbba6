// Top-level tests of build F
package isk_tests_f_pkg;
  import isk_model_pkg::*;
  import isk_tb_pkg::*;
  import isk_tests_pkg::*;
  import isk_tests_regs_pkg::*;
  import isk_tests_modexp_pkg::*;
  import isk_tests_ed_pkg::*;

  // Directed cases: curves with a chosen generator, chosen draws and digests that make s zero
  import "DPI-C" function int isk_model_curve_moved(
    input int handle,
    input string gx
  );
  import "DPI-C" function string isk_model_scalar_parity(
    input int handle,
    input int odd
  );
  import "DPI-C" function string isk_model_value_draw(
    input int handle,
    input int of_n,
    input string value
  );
  import "DPI-C" function string isk_model_zero_s_digest(
    input int handle,
    input string key,
    input string nonce
  );

  // A context whose n is not prime, and scalars and points built on n's smallest prime factor
  import "DPI-C" function int isk_model_curve_composite();
  import "DPI-C" function int isk_model_smallest_factor(input int handle);
  import "DPI-C" function string isk_model_factor_scalar(
    input int handle,
    input int kind
  );
  import "DPI-C" function string isk_model_multiple_of_g(
    input int handle,
    input string u
  );
  import "DPI-C" function string isk_model_public_hex(
    input int handle,
    input int key
  );
  import "DPI-C" function int isk_model_ecdsa_verify(
    input int handle,
    input string key,
    input string signature,
    input string digest
  );

  // Entropy words that s_rng can hand a job with its own port stopped: the four-word queue and the
  // word offered beside it
  localparam int EntropyHeld = 5;

  class isk_tests_f extends isk_tests_ed;
    // Curves of the keyed tests; PART picks one, and the per-change run keeps those up to 256 bits
    string keyed_curves[$] = '{
        "secp160r1",
        "secp256k1",
        "prime256v1",
        "brainpoolP256r1",
        "secp384r1",
        "brainpoolP384r1",
        "brainpoolP512r1",
        "secp521r1"
    };

    function new(isk_env env);
      super.new(env);
    endfunction

    // Keyed jobs in flight together finish late and close together, so allow long stretches without a
    // completion
    function void require_full();
      if (!full_build) fail("build F test run on a simulator without isk_top_f");
      env.hang_cycles = 4_000_000;
    endfunction

    function longint max_long(longint a, longint b);
      return a > b ? a : b;
    endfunction

    // Wait for the zeroize walker, at most 200 cycles plus the read latency
    task wait_walker(string what);
      bit [31:0] value;
      longint start = env.cycle();
      do env.axil.read(RegKeyStatus, value); while (value[0] && env.cycle() - start < 2000);
      if (value[0]) fail($sformatf("%s: KEY_STATUS.BUSY still set after %0d cycles", what, env.cycle() - start));
    endtask

    task expect_key_valid(string what);
      repeat (8) @(posedge axi_vif.clk);
      env.axil.expect_reg(RegKeyValid, 32'(isk_model_key_valid_mask()), what);
    endtask

    // KEY_STATUS message error fields
    task expect_key_status(bit msg_err, int reason, int count, int slot_field, string what);
      bit [31:0] value;
      env.axil.read(RegKeyStatus, value);
      if (value[1] != msg_err || value[6:4] != 3'(reason) || value[15:8] != 8'(count) ||
          value[23:16] != 8'(slot_field))
        fail($sformatf(
             "%s: KEY_STATUS %h, expected MSG_ERR %0d reason %0d count %0d slot %0d",
             what,
             value,
             msg_err,
             reason,
             count,
             slot_field
             ));
    endtask

    task load_key(int slot, string key_hex);
      int slot_field;
      env.load_key(slot, key_hex, MsgGood, slot_field);
    endtask

    function isk_job keyed_job(int handle, int opcode, int ctx, int slot, int kind = GenValid,
                               int digest_len = 32);
      isk_job job = env.make_job(handle, opcode, ctx, 0, kind, digest_len);
      job.key_slot = slot;
      return job;
    endfunction

    // Run one job alone, so that the model knows which entropy words it drew
    task run_single(int r, isk_job job);
      isk_job q[$];
      job.rng_lo = max_long(env.rng_floor, isk_model_rng_count() - 6);
      q.push_back(job);
      env.submit(r, q);
      env.drain(1 << r);
    endtask

    // Keys in every slot, then SIGN and ECDH with each
    task test_key_slots();
      int handles[2] = '{p256, secp256k1};
      isk_job q[$];
      require_full();
      env.setup_ring(0, 128, 0, 1, 16);
      env.load_curve(0, 0, p256);
      env.load_curve(0, 1, secp256k1);
      wait_walker("after reset");
      $display("loading 32 key slots");
      for (int slot = 0; slot < KeySlots; slot++) begin
        int kind = slot == 0 ? KeyOne : slot == 1 ? KeyNMinus1 : slot % 5 == 2 ? KeyPadded : KeyRandom;
        load_key(slot, isk_model_gen_key(handles[slot%2], kind));
      end
      expect_key_valid("KEY_VALID after loading every slot");
      $display("SIGN and ECDH with every slot");
      for (int slot = 0; slot < KeySlots; slot++) begin
        q.push_back(keyed_job(handles[slot%2], OpSign, slot % 2, slot, GenValid, 32));
        q.push_back(keyed_job(handles[slot%2], OpEcdh, slot % 2, slot));
      end
      env.submit(0, q);
      env.drain(1);
      expect_key_valid("KEY_VALID after the jobs");
    endtask

    // Zeroize in mid-message and with jobs in flight
    task test_key_zeroize();
      bit [63:0] words[$];
      bit lasts[$];
      int slot_field;
      bit completed;
      bit [31:0] valid;
      isk_job q[$];
      isk_job keygens[$];
      require_full();
      env.setup_ring(0, 64, 0, 1, 16);
      env.load_curve(0, 0, p256);
      wait_walker("after reset");
      for (int slot = 0; slot < 8; slot++) load_key(slot, isk_model_gen_key(p256, KeyRandom));

      $display("zeroize in the middle of a message to slot 9");
      env.keys.build(9, isk_model_gen_key(p256, KeyRandom), MsgGood, words, lasts, slot_field);
      fork
        env.keys.send(words, lasts, completed);
        begin
          wait (env.keys.words_sent >= 2);
          env.keys.hold = 1;
          repeat ($urandom_range(1, 20)) @(posedge axi_vif.clk);
          env.axil.write(RegKeyCtrl, 32'h1);
          isk_model_key_clear();
          env.keys.hold = 0;
        end
      join
      load_key(10, isk_model_gen_key(p256, KeyRandom));
      wait_walker("after ZEROIZE");
      expect_key_valid("KEY_VALID after a zeroize in mid-message and a later message");
      expect_key_status(0, 0, 0, 0, "no KEY_STATUS record for a message cut by ZEROIZE");
      q.push_back(keyed_job(p256, OpSign, 0, 9));
      q.push_back(keyed_job(p256, OpSign, 0, 0));
      q.push_back(keyed_job(p256, OpEcdh, 0, 3));
      q.push_back(keyed_job(p256, OpSign, 0, 10));
      env.submit(0, q);
      env.drain(1);

      $display("zeroize with SIGN, ECDH and KEYGEN in flight");
      for (int slot = 0; slot < 8; slot++) load_key(slot, isk_model_gen_key(p256, KeyRandom));
      q.delete();
      for (int i = 0; i < 16; i++) begin
        isk_job job;
        if (i % 4 == 3) begin
          job = keyed_job(p256, OpKeygen, 0, 20 + i / 4);
          keygens.push_back(job);
        end else job = keyed_job(p256, i % 2 ? OpEcdh : OpSign, 0, i % 8);
        env.predict(job);
        job.allowed |= 32'(1) << StKeyEmpty;
        q.push_back(job);
      end
      env.submit(0, q);
      repeat ($urandom_range(2000, 30000)) @(posedge axi_vif.clk);
      env.axil.write(RegKeyCtrl, 32'h1);
      isk_model_key_clear();
      env.drain(1);
      wait_walker("after ZEROIZE with jobs in flight");

      // Only a KEYGEN that completed OK may have stored its key after the walker
      env.axil.read(RegKeyValid, valid);
      for (int slot = 0; slot < KeySlots; slot++) begin
        bit kept = 0;
        foreach (keygens[i]) if (keygens[i].key_slot == slot && keygens[i].status == StOk) kept = 1;
        if (valid[slot] && !kept) fail($sformatf("slot %0d valid after ZEROIZE without a KEYGEN", slot));
      end
      foreach (keygens[i]) begin
        $display("  KEYGEN into slot %0d: status %0d, slot %s", keygens[i].key_slot, keygens[i].status,
                 valid[keygens[i].key_slot] ? "kept" : "erased");
      end
      rebuild_valid(valid, keygens);
      q.delete();
      for (int slot = 0; slot < 8; slot++) q.push_back(keyed_job(p256, OpSign, 0, slot));
      foreach (keygens[i]) q.push_back(keyed_job(p256, OpSign, 0, keygens[i].key_slot));
      env.submit(0, q);
      env.drain(1);
    endtask

    // Make the model's slots match KEY_VALID after a zeroize that raced KEYGENs
    function void rebuild_valid(bit [31:0] valid, isk_job keygens[$]);
      isk_model_key_clear();
      foreach (keygens[i])
      if (valid[keygens[i].key_slot] && keygens[i].status == StOk)
        isk_model_key_assign(keygens[i].key_slot, keygens[i].key_id);
    endfunction

    // Reset with every port active in the first cycle after it
    task reset_all_ports();
      bit [63:0] words[$];
      bit lasts[$];
      int slot_field;
      bit completed;
      bit [31:0] status;
      string key_hex;
      longint release_cycle;
      longint busy_issue = -1;
      longint rng_before;
      axi_vif.rst_n <= 0;
      env.axil.idle();
      env.keys.abandon = 1;
      env.keys.hold = 0;
      repeat (6) @(posedge axi_vif.clk);
      env.forget();
      env.keys.first_accept = -1;
      env.keys.stall_percent = 0;
      key_hex = isk_model_gen_key(p256, KeyRandom);
      env.keys.build(4, key_hex, MsgGood, words, lasts, slot_field);
      rng_before = isk_model_rng_count();
      axi_vif.rst_n <= 1;
      axil_vif.araddr <= RegKeyStatus;
      axil_vif.arvalid <= 1;
      release_cycle = env.keys.cycle + 1;
      fork
        env.keys.send(words, lasts, completed);
        begin
          @(posedge axi_vif.clk);
          if (!axil_vif.arready) begin
            @(posedge axi_vif.clk);
            if (!axil_vif.arready) fail("KEY_STATUS read not accepted in the first cycle after reset");
          end
          while (!axil_vif.arready) @(posedge axi_vif.clk);
          axil_vif.arvalid <= 0;
          axil_vif.rready  <= 1;
          do @(posedge axi_vif.clk); while (!axil_vif.rvalid);
          axil_vif.rready <= 0;
          if (!axil_vif.rdata[0]) fail("KEY_STATUS.BUSY clear in the first read after reset");
          if (axil_vif.rdata[0]) busy_issue = release_cycle;

          // Poll BUSY; s_key must not have taken a word before a read that still saw BUSY was issued
          do begin
            longint issued = env.keys.cycle;
            env.axil.read(RegKeyStatus, status);
            if (status[0]) busy_issue = issued;
          end while (status[0] && env.keys.cycle - release_cycle < 2000);
        end
      join
      $display("  s_key took its first word %0d cycles after reset, BUSY last seen at %0d",
               env.keys.first_accept - release_cycle, busy_issue - release_cycle);
      if (env.keys.first_accept < 0 || env.keys.first_accept - release_cycle > 200)
        fail($sformatf("s_key not ready within 200 cycles of reset (first word at %0d)",
                       env.keys.first_accept - release_cycle));
      if (env.keys.first_accept >= 0 && env.keys.first_accept < busy_issue)
        fail("s_key took a word while KEY_STATUS.BUSY was set");
      if (isk_model_rng_count() == rng_before) fail("s_rng took no word after reset");
      if (completed) begin
        void'(isk_model_key_set(4, key_hex));
        env.leaks.add_key(key_hex);
      end else fail("message sent from the first cycle after reset did not complete");
      env.keys.stall_percent = 30;
    endtask

    // Reset in mid-message and in mid-traffic
    task test_key_reset();
      bit [63:0] words[$];
      bit lasts[$];
      int slot_field;
      bit completed;
      isk_job q[$];
      require_full();
      env.setup_ring(0, 32, 0, 1, 16);
      env.load_curve(0, 0, p256);
      wait_walker("after reset");
      for (int slot = 0; slot < 4; slot++) load_key(slot, isk_model_gen_key(p256, KeyRandom));
      for (int i = 0; i < 12; i++) q.push_back(keyed_job(p256, i % 3 == 2 ? OpKeygen : i % 2 ? OpEcdh : OpSign, 0,
                                                          i % 3 == 2 ? 8 + i : i % 4));
      env.submit(0, q);
      repeat ($urandom_range(3000, 20000)) @(posedge axi_vif.clk);

      $display("reset in the middle of a message, with jobs running");
      env.keys.build(5, isk_model_gen_key(p256, KeyRandom), MsgGood, words, lasts, slot_field);
      fork
        env.keys.send(words, lasts, completed);
        begin
          wait (env.keys.words_sent >= 2);
          env.keys.hold = 1;
          repeat ($urandom_range(1, 10)) @(posedge axi_vif.clk);
          reset_all_ports();
          env.keys.hold = 0;
        end
      join
      if (completed) fail("message cut by reset reported complete");

      // The message sent from the first cycle after reset is kept
      expect_key_valid("KEY_VALID after reset and one message");
      check_reset_values(0);

      $display("fresh traffic after reset");
      env.setup_ring(0, 32, 0, 1, 16);
      env.load_curve(0, 0, p256);
      load_key(6, isk_model_gen_key(p256, KeyRandom));
      q.delete();
      q.push_back(keyed_job(p256, OpSign, 0, 0));
      q.push_back(keyed_job(p256, OpSign, 0, 6));
      q.push_back(keyed_job(p256, OpEcdh, 0, 5));
      env.submit(0, q);
      env.drain(1);
      run_single(0, keyed_job(p256, OpSign, 0, 6));
    endtask

    // Every malformed message kind, KEY_STATUS, empty and invalid keys
    task test_key_errors();
      int kinds[5] = '{MsgSlot, MsgWords, MsgReserved, MsgLastEarly, MsgLastMissing};
      int slot_field;
      int count = 0;
      isk_job q[$];
      require_full();
      env.setup_ring(0, 64, 0, 1, 16);
      env.load_curve(0, 0, p256);
      wait_walker("after reset");
      expect_key_status(0, 0, 0, 0, "KEY_STATUS after reset");
      load_key(5, isk_model_gen_key(p256, KeyRandom));
      foreach (kinds[k]) begin
        $display("malformed message, reason %0d", kinds[k]);
        env.load_key(5, isk_model_gen_key(p256, KeyRandom), kinds[k], slot_field);
        count++;
        repeat (8) @(posedge axi_vif.clk);
        expect_key_status(1, kinds[k], count, slot_field, $sformatf("after a message of reason %0d", kinds[k]));
        expect_key_valid($sformatf("KEY_VALID after a message of reason %0d", kinds[k]));
        load_key(6 + k, isk_model_gen_key(p256, KeyRandom));
        expect_key_valid($sformatf("KEY_VALID after a good message behind reason %0d", kinds[k]));
      end

      $display("slot 5 keeps its key");
      run_single(0, keyed_job(p256, OpSign, 0, 5));
      run_single(0, keyed_job(p256, OpEcdh, 0, 5));

      $display("KEY_CTRL.CLEAR, then 260 dropped messages");
      env.axil.write(RegKeyCtrl, 32'h2);
      expect_key_status(0, 0, 0, 0, "KEY_STATUS after CLEAR");
      env.keys.stall_percent = 0;
      for (int i = 0; i < 260; i++) begin
        string key = isk_model_gen_key(p256, KeyRandom);
        env.load_key($urandom_range(31), key.substr(0, 15), kinds[i%5], slot_field);
      end
      env.keys.stall_percent = 30;
      repeat (8) @(posedge axi_vif.clk);
      begin
        bit [31:0] value;
        env.axil.read(RegKeyStatus, value);
        if (value[15:8] != 8'd255 || !value[1]) fail($sformatf("KEY_STATUS %h after 260 drops", value));
      end
      expect_key_valid("KEY_VALID after 260 drops");

      $display("empty and invalid keys");
      load_key(12, isk_model_gen_key(p256, KeyZero));
      load_key(13, isk_model_gen_key(p256, KeyN));
      load_key(14, isk_model_gen_key(p256, KeyWide));
      load_key(15, isk_model_gen_key(named("secp521r1"), KeyNMinus1));
      for (int slot = 12; slot < 17; slot++) begin
        q.push_back(keyed_job(p256, OpSign, 0, slot));
        q.push_back(keyed_job(p256, OpEcdh, 0, slot));
      end
      q.push_back(keyed_job(p256, OpSign, 0, 31));
      q.push_back(keyed_job(p256, OpKeygen, 3, 17));
      q.push_back(keyed_job(p256, OpSign, 3, 5));
      env.submit(0, q);
      env.drain(1);
    endtask

    // Long s_rng pauses: keyed jobs wait, other jobs go on
    task test_rng_pause();
      isk_job q[$];
      bit [31:0] comp;
      bit [12:0] comp_before;
      require_full();
      env.setup_ring(0, 16, 0, 1, 16);
      env.setup_ring(1, 16, 0, 1, 16);
      env.load_curve(0, 0, p256);
      wait_walker("after reset");
      load_key(0, isk_model_gen_key(p256, KeyRandom));

      $display("s_rng stopped: SIGN and KEYGEN wait, verifications complete");
      env.rng.paused = 1;
      comp_before = env.rings[0].comp;
      q.push_back(keyed_job(p256, OpSign, 0, 0));
      q.push_back(keyed_job(p256, OpKeygen, 0, 1));
      env.submit(0, q);
      q.delete();
      for (int i = 0; i < 6; i++) q.push_back(env.make_job(p256, OpVerify, 0));
      env.submit(1, q);
      env.drain(1 << 1);
      repeat (20000) @(posedge axi_vif.clk);
      env.axil.read(env.rings[0].reg_addr(RingComp), comp);
      if (comp[12:0] != comp_before) fail("a keyed job completed with s_rng stopped");
      env.rng.paused = 0;
      env.drain(1);

      $display("long pauses on s_rng under traffic");
      env.rng.pause_percent = 10;
      env.rng.pause_min = 2000;
      env.rng.pause_max = 20000;
      q.delete();
      for (int i = 0; i < 8; i++)
      q.push_back(keyed_job(p256, i % 3 == 0 ? OpKeygen : i % 3 == 1 ? OpSign : OpEcdh, 0, i % 3 == 0 ? 2 + i : 0));
      env.submit(0, q);
      q.delete();
      for (int i = 0; i < 4; i++) q.push_back(env.make_job(p256, OpVerify, 0));
      env.submit(1, q);
      env.drain(2'b11);
      run_single(0, keyed_job(p256, OpSign, 0, 0));
      run_single(0, keyed_job(p256, OpKeygen, 0, 3));
      run_single(0, keyed_job(p256, OpSign, 0, 3));
      $display("  %0d pauses", env.rng.pauses);
      env.rng.pause_percent = 0;
    endtask

    // An abort ends keyed jobs that wait for entropy while s_rng stays stopped
    task test_rng_abort();
      isk_job q[$];
      isk_job held[$];
      bit [31:0] comp;
      bit [12:0] comp_before;
      require_full();
      env.setup_ring(0, 16, 0, 1, 16);
      env.load_curve(0, 0, p256);
      wait_walker("after reset");
      load_key(0, isk_model_gen_key(p256, KeyRandom));

      $display("s_rng stopped: SIGN and KEYGEN wait for entropy");
      env.rng.paused = 1;
      comp_before = env.rings[0].comp;
      q.push_back(keyed_job(p256, OpSign, 0, 0));
      q.push_back(keyed_job(p256, OpKeygen, 0, 1));
      q.push_back(keyed_job(p256, OpSign, 0, 0));
      foreach (q[i]) q[i].allowed = 32'(1) << StAborted;
      env.submit(0, q);
      repeat (20000) @(posedge axi_vif.clk);
      env.axil.read(env.rings[0].reg_addr(RingComp), comp);
      if (comp[12:0] != comp_before) fail("a keyed job completed with s_rng stopped");

      $display("aborting ring 0 with s_rng still stopped");
      abort_ring(0, held);
      env.drain(1);
      if (held.size() != 0) fail($sformatf("%0d jobs held back by the abort", held.size()));

      $display("s_rng restarted: keyed jobs run again");
      restore(0, held);
      env.set_ctrl(0, 1, 0, 1, 16);
      env.rng.paused = 0;
      run_single(0, keyed_job(p256, OpSign, 0, 0));
      run_single(0, keyed_job(p256, OpKeygen, 0, 2));
    endtask

    // Raw point commands on a random curve of even order
    task test_pmul_even();
      string curves[2] = '{"secp256k1", "prime256v1"};
      int point_ops[4] = '{OpPmul, OpPmul, OpPmul2, OpPadd};
      env.setup_ring(2, 64, 0, 1, 16);
      foreach (curves[c]) begin
        int handle = isk_model_curve_even(isk_model_curve_index(curves[c]), $urandom_range(0, 2));
        isk_job q[$];
        $display("k P on a curve of even order over the prime of %s", curves[c]);
        env.load_curve(2, 4 + c, handle);
        for (int i = 0; i < 12; i++) q.push_back(env.make_job(handle, point_ops[i%4], 4 + c));
        q.push_back(env.make_job(handle, OpPdbl, 4 + c));
        q.push_back(env.make_job(handle, OpPmul, 4 + c, 0, GenMax));
        env.submit(2, q);
        env.drain(1 << 2);
      end
    endtask

    // SIGN, ECDH and KEYGEN alone on one curve, each result recomputed from the entropy it drew
    task test_keyed();
      require_full();
      env.setup_ring(0, 16, 0, 1, 16);
      foreach (keyed_curves[c]) begin
        int handle;
        int bits;
        int nbits;
        int digests[$];
        isk_job q[$];
        if (part >= 0 && c != part) continue;
        handle = named(keyed_curves[c]);
        bits = isk_model_curve_bits(handle, 0);
        nbits = isk_model_curve_bits(handle, 1);
        if (bits > max_bits) begin
          $display("skipping %s (%0d bits) above MAX_BITS", keyed_curves[c], bits);
          continue;
        end
        if (bits > 400) env.hang_cycles = 8_000_000;
        $display("keyed jobs on %s (n %0d bits)", keyed_curves[c], nbits);
        env.load_curve(0, c, handle);
        wait_walker("before loading keys");
        load_key(0, isk_model_gen_key(handle, KeyRandom));
        load_key(1, isk_model_gen_key(handle, KeyOne));
        load_key(2, isk_model_gen_key(handle, KeyNMinus1));
        load_key(3, isk_model_gen_key(handle, KeyPadded));

        // Digests shorter and longer than n, and of n's length
        digests = '{(nbits + 7) / 8, 20, 64, 80};
        for (int slot = 0; slot < 4; slot++) begin
          $display("  SIGN with slot %0d, %0d-byte digest", slot, digests[slot]);
          run_single(0, keyed_job(handle, OpSign, c, slot, GenValid, digests[slot]));
        end
        for (int slot = 0; slot < 3; slot++) begin
          $display("  ECDH with slot %0d", slot);
          run_single(0, keyed_job(handle, OpEcdh, c, slot));
        end
        $display("  ECDH with a peer key off the curve, out of range, wide and padded");
        q.push_back(keyed_job(handle, OpEcdh, c, 0, GenOffCurve));
        q.push_back(keyed_job(handle, OpEcdh, c, 0, GenQRange));
        q.push_back(keyed_job(handle, OpEcdh, c, 0, GenWide));
        q.push_back(keyed_job(handle, OpEcdh, c, 3, GenPadded));
        env.submit(0, q);
        env.drain(1);
        $display("  KEYGEN into slot 4, then SIGN and ECDH with it");
        run_single(0, keyed_job(handle, OpKeygen, c, 4));
        run_single(0, keyed_job(handle, OpSign, c, 4, GenValid, 66));
        run_single(0, keyed_job(handle, OpEcdh, c, 4));
      end
    endtask

    // Keyed jobs mixed with build V traffic on several rings
    task test_keyed_random();
      int handles[2] = '{secp256k1, p256};
      int opcodes[$] = '{OpSign, OpSign, OpEcdh, OpEcdh, OpKeygen, OpVerify, OpPmul, OpFmul, OpKeyCheck, OpModexp};
      require_full();
      env.rng.pause_percent = 5;
      env.rng.pause_max = 10000;
      for (int r = 0; r < 3; r++) env.setup_ring(r, 1 << $urandom_range(2, 5), $urandom_range(1), $urandom_range(1, 4),
                                                $urandom_range(2, 16));
      env.load_curve(0, 0, secp256k1);
      env.load_curve(0, 1, p256);
      wait_walker("after reset");
      for (int slot = 0; slot < 16; slot++) load_key(slot, isk_model_gen_key(handles[slot%2], KeyRandom));
      for (int round = 0; round < 2; round++) begin
        isk_job queues[3][$];
        $display("keyed random round %0d", round);
        env.slave.set_speed($urandom_range(30, 100), $urandom_range(30, 100), $urandom_range(0, 40));
        for (int r = 0; r < 3; r++)
        for (int i = 0; i < 6; i++) begin
          int h = $urandom_range(1);
          int opcode = opcodes[$urandom_range(opcodes.size() - 1)];
          int slot = opcode == OpKeygen ? 16 + 2 * $urandom_range(7) + h : 2 * $urandom_range(7) + h;
          isk_job job = opcode == OpModexp ? env.random_modexp(256, 64) :
              keyed_job(handles[h], opcode, h, slot, GenValid, $urandom_range(20, 66));
          queues[r].push_back(job);
        end
        fork
          env.submit(0, queues[0]);
          env.submit(1, queues[1]);
          env.submit(2, queues[2]);
        join
        env.drain();
      end
      env.slave.set_speed(70, 80, 30);
      env.rng.pause_percent = 0;
    endtask

    // Directed constant-time case: key, scalar draws, lambda and ECDH peer, "-" where the job takes random
    // data, and whether the leak monitor searches for the key
    typedef struct {
      string name;
      string key;
      string draws;
      string lambda;
      string peer;
      string watch;
    } ct_case_t;

    // Read the cases of one operation from a case file; any other line than a comment or a case fails
    task read_ct_cases(string path, string op_name, ref ct_case_t cases[$]);
      int fd = $fopen(path, "r");
      string line;
      int number = 0;
      if (fd == 0) begin
        fail($sformatf("ct: cannot open case file %s", path));
        return;
      end
      while ($fgets(line, fd) > 0) begin
        string op;
        ct_case_t c;
        int fields;
        number++;
        if (line.len() > 0 && line[line.len()-1] == "\n") line = line.substr(0, line.len() - 2);
        if (line.len() == 0 || line[0] == "#") continue;
        fields = $sscanf(line, "%s %s %s %s %s %s %s", op, c.name, c.key, c.draws, c.lambda, c.peer, c.watch);
        if (fields != 7 || (op != "sign" && op != "ecdh" && op != "keygen") ||
            (c.watch != "watch" && c.watch != "public")) begin
          fail($sformatf("ct: %s line %0d not parsed: %s", path, number, line));
          continue;
        end
        if (op == op_name) cases.push_back(c);
      end
      $fclose(fd);
    endtask

    // Scalar draws of a case: its comma-separated list, or one random draw for "-"
    function int case_draws(ct_case_t c);
      int count = 1;
      foreach (c.draws[i]) if (c.draws[i] == ",") count++;
      return count;
    endfunction

    // Place the scalar draws of a case, words words each, and then its lambda from entropy offset at on
    function void place_ct_case(ct_case_t c, longint at, bit draws, int words);
      string what = $sformatf("ct case %s", c.name);
      if (draws) begin
        string rest = c.draws;
        while (rest.len() > 0) begin
          int cut = 0;
          while (cut < rest.len() && rest[cut] != ",") cut++;
          if (rest.substr(0, cut - 1) != "-") force_draw(at, rest.substr(0, cut - 1), what);
          at += words;
          rest = cut < rest.len() ? rest.substr(cut + 1, rest.len() - 1) : "";
        end
      end
      if (c.lambda != "-") force_draw(at, c.lambda, what);
    endfunction

    // Take a public-valued key off the leak monitor. Public results of the mix can carry the same bytes (a
    // mod-n subtraction from zero gives n - 1, for example), and the monitor would report them as a leak.
    function void forget_ct_key(string hex);
      for (int i = 0; i + 16 <= hex.len(); i += 16) begin
        bit [63:0] word = hex_word(hex.substr(i, i + 15));
        bit [63:0] swapped = {<<8{word}};
        env.leaks.secret64.delete(word);
        env.leaks.secret64.delete(swapped);
        for (int h = 0; h < 2; h++) begin
          bit [31:0] half = word[32*h+:32];
          bit [31:0] half_swapped = {<<8{half}};
          env.leaks.secret32.delete(half);
          env.leaks.secret32.delete(half_swapped);
        end
      end
    endfunction

    // Constant time: one job in flight, N random keys and nonces, cycles and issued micro-ops compared.
    // With +CT_CASES the jobs after the first take the directed cases of a case file instead.
    task test_ct();
      string curve = "prime256v1";
      string op_name = "sign";
      int count = 1000;
      int redraw_every = 50;
      int handle;
      int opcode;
      int draw;
      longint span_ref = -1;
      longint e2e_ref = -1;
      longint seq_ref = -1;
      int unsigned hash_ref = 0;
      uop_trace_t trace_ref[$];
      longint match_prev = -1;
      longint stride = -1;
      longint forced_at = -1;
      string replay_key;
      string replay_operand;
      longint replay_match = -1;
      longint span_of[$];
      int unsigned hash_of[$];
      uop_trace_t trace_1[$];
      int normal = 0;
      int redraws = 0;
      int differ = 0;
      longint redraw_spans[$];
      int mix = 0;
      int mix_total = 0;
      string cases_path = "";
      ct_case_t cases[$];
      bit directed;
      longint planned = -1;
      int words_p;
      void'($value$plusargs("CT_CURVE=%s", curve));
      void'($value$plusargs("CT_OP=%s", op_name));
      void'($value$plusargs("CT_N=%d", count));
      void'($value$plusargs("CT_REDRAW=%d", redraw_every));
      void'($value$plusargs("CT_MIX=%d", mix));
      directed = $value$plusargs("CT_CASES=%s", cases_path);
      require_full();
      if (!probe_built) fail("the simulator was built without ISK_CT_PROBE");
      opcode = op_name == "ecdh" ? OpEcdh : op_name == "keygen" ? OpKeygen : OpSign;
      handle = named(curve);
      draw = isk_model_draw_words(handle, 1);
      words_p = isk_model_draw_words(handle, 0);
      if (directed) begin
        read_ct_cases(cases_path, op_name, cases);
        $display("ct %s %s: directed set %s, %0d cases after one job with random data", curve, op_name, cases_path,
                 cases.size());
        if (count != cases.size() + 1)
          fail($sformatf("ct: CT_N=%0d for %0d directed cases and the first job", count, cases.size()));
        if (cases.size() == 0) fail($sformatf("ct: %s has no %s case", cases_path, op_name));
      end
      env.hang_cycles = 20000000;

      // Deterministic bus, register and stream timing
      env.slave.set_speed(100, 100, 0);
      env.slave.in_order = 1;
      env.axil.max_gap = 0;
      env.keys.stall_percent = 0;
      env.rng.stall_percent = 0;
      env.rng.pause_percent = 0;
      env.fixed_layout = 1;
      env.setup_ring(0, 4, 0, 1, 1);
      env.load_curve(0, 0, handle);
      wait_walker("after reset");
      watch_sq_lo = env.rings[0].sq_base;
      watch_sq_hi = env.rings[0].sq_base + 64 * 4;
      watch_cq_lo = env.rings[0].cq_base;
      watch_cq_hi = env.rings[0].cq_base + 16 * 4;
      $display("ct %s %s: %0d jobs, one in flight", curve, op_name, count);
      if (mix > 0)
        $display("ct %s %s: job 0 runs on an otherwise idle engine, every later job after %0d public jobs", curve,
                 op_name, mix);

      for (int j = 0; j < count; j++) begin
        isk_job job;
        longint span;
        longint e2e;
        longint seq;
        int unsigned hash = 0;
        bit forced = 0;
        string key_hex = isk_model_gen_key(handle, KeyRandom);
        bit replay = j == 3 && !directed;
        ct_case_t this_case;
        if (directed && j > 0) begin
          this_case = cases[j-1];
          $display("ct %s %s job %0d: directed case %s", curve, op_name, j, this_case.name);
          if (this_case.key != "-") key_hex = this_case.key;
        end
        if (replay) key_hex = replay_key;
        if (opcode != OpKeygen) load_key(0, key_hex);
        if (directed && j > 0 && this_case.watch == "public" && opcode != OpKeygen) forget_ct_key(key_hex);
        job = keyed_job(handle, opcode, 0, 0, GenValid, (isk_model_curve_bits(handle, 1) + 7) / 8);
        if (directed && j > 0 && this_case.peer != "-") job.operand[0] = this_case.peer;
        if (replay) job.operand[0] = replay_operand;
        if (j == 1) begin
          replay_key = key_hex;
          replay_operand = job.operand[0];
        end

        // Once the stride of the draws is known, make every CT_REDRAW-th job draw a zero first. Its words
        // are placed one job ahead, because the queue has taken the current job's first words already,
        // and only words the driver has not yet drawn can be replaced.
        if (opcode != OpEcdh && stride > 0) begin
          job.rng_lo = match_prev + stride;
          forced = job.rng_lo == forced_at;

          // Job 3 repeats job 1's key, operand and entropy, so that a difference between the two
          // comes from engine state rather than from the data
          if (j == 2 && match_prev + 2 * stride >= isk_model_rng_count() + 2)
            for (longint k = 0; k < stride; k++)
            env.rng.forced[match_prev+2*stride+k] = isk_model_rng_word(replay_match + k);
          if (j % redraw_every == redraw_every / 2 - 1 && match_prev + 2 * stride >= isk_model_rng_count() + 2) begin
            forced_at = match_prev + 2 * stride;
            env.rng.force_words(forced_at, isk_model_zero_draw(handle, 1));
          end
        end else if (opcode != OpEcdh) job.rng_lo = max_long(env.rng_floor, isk_model_rng_count() - 6);

        // Run the public mix to its last record, then the keyed job on the settled bus
        $display("ct %s %s job %0d: begins at cycle %0d", curve, op_name, j, env.cycle());
        if (mix > 0 && j > 0) begin
          if (j == 1) setup_ct_mix(curve, handle);
          run_ct_mix(mix);
          mix_total += mix;
        end

        // Place the next case's entropy words a job ahead, because the queue holds this job's first words
        // already. With the queue full, this job draws from its oldest word on, and a job takes its scalar
        // draws (one more for each zero draw), lambda and z.
        if (directed) begin
          longint head;
          settle_entropy(head);
          if (j > 0 && head != planned)
            fail($sformatf("ct job %0d: draws from entropy offset %0d, its case was placed at %0d", j, head, planned));
          job.rng_lo = head;
          if (j + 1 < count) begin
            planned = head + 1 + words_p + (opcode == OpEcdh ? 0 : draw * (j > 0 ? case_draws(this_case) : 1));
            place_ct_case(cases[j], planned, opcode != OpEcdh, draw);
          end
        end
        probe_trace.delete();
        probe_first = -1;
        watch_fetch = -1;
        watch_record = -1;
        probe_start = -1;
        probe_done = -1;
        probe_on = 1;
        run_single_traced(job);
        probe_on = 0;
        if (directed && j > 0 && this_case.watch == "public" && opcode == OpKeygen) forget_ct_key(this_case.draws);
        span = probe_last - probe_first;
        e2e  = watch_record - watch_fetch;
        seq  = probe_done - probe_start;
        if (probe_start < 0 || probe_done < 0)
          fail($sformatf("ct job %0d: no start handshake or job-done report seen at the sequencer ports", j));
        hash = trace_hash();
        span_of.push_back(span);
        hash_of.push_back(hash);
        if (j == 1) begin
          replay_match = job.rng_match;
          trace_1 = probe_trace;
        end
        if (j == 3) begin
          if (span == span_of[1] && hash == hash_of[1])
            $display("ct %s %s: job 3 repeats job 1's data and matches it", curve, op_name);
          else begin
            $display("ct %s %s: job 3 repeats job 1's data but takes %0d cycles against %0d", curve, op_name,
                     span, span_of[1]);
            first_difference(trace_1, probe_trace);
          end
        end

        // Hold a directed case to the draw placed for it and to the redraw it asks for
        if (directed && opcode != OpEcdh) begin
          int zero_draws = j > 0 ? case_draws(this_case) - 1 : 0;
          if (job.rng_match != job.rng_lo + zero_draws * draw)
            fail($sformatf("ct job %0d: drew at entropy offset %0d, the case placed its draw at %0d", j, job.rng_match,
                           job.rng_lo + zero_draws * draw));
          if (job.rng_redraw != (zero_draws > 0))
            fail($sformatf("ct job %0d: redraw %0b, the case asks for %0d zero draws", j, job.rng_redraw, zero_draws));
        end

        // Learn the stride from the first two draws, then hold every job to it
        if (opcode != OpEcdh && !directed) begin
          if (job.rng_match < 0) fail($sformatf("ct job %0d: no draw matched", j));
          else if (stride > 0 && !job.rng_redraw && job.rng_match != match_prev + stride)
            fail($sformatf("ct job %0d: drew at offset %0d, expected %0d", j, job.rng_match, match_prev + stride));
          if (forced && !job.rng_redraw) fail($sformatf("ct job %0d: forced zero draw not seen as a redraw", j));
          if (match_prev >= 0 && stride < 0) begin
            stride = job.rng_match - match_prev;
            $display("ct %s %s: each job takes %0d entropy words, %0d per draw", curve, op_name, stride, draw);
          end
          match_prev = job.rng_match;
        end

        // Report every job for the ct result files
        if (job.rng_redraw)
          $display("ct %s %s job %0d: %0d cycles, %0d from fetch to record, %0d from start to done, hash %h, redraw",
                   curve, op_name, j, span, e2e, seq, hash);
        else
          $display("ct %s %s job %0d: %0d cycles, %0d from fetch to record, %0d from start to done, hash %h", curve,
                   op_name, j, span, e2e, seq, hash);
        if (job.rng_redraw) begin
          redraws++;
          redraw_spans.push_back(span);
          $display("ct %s %s: job %0d redrew: %0d cycles", curve, op_name, j, span);
          continue;
        end
        if (span_ref < 0) begin
          span_ref = span;
          e2e_ref = e2e;
          seq_ref = seq;
          hash_ref = hash;
          trace_ref = probe_trace;
          $display("ct %s %s: reference %0d cycles from first to last issue, %0d from fetch to record, %0d from start to done, %0d micro-ops, hash %h",
                   curve, op_name, span, e2e, seq, probe_trace.size(), hash);
        end else if (span != span_ref || e2e != e2e_ref || seq != seq_ref || hash != hash_ref) begin
          differ++;
          fail($sformatf("ct %s %s job %0d: %0d cycles (reference %0d), %0d fetch to record (reference %0d), %0d start to done (reference %0d), hash %h (reference %h)",
                         curve, op_name, j, span, span_ref, e2e, e2e_ref, seq, seq_ref, hash, hash_ref));
          first_difference(trace_ref, probe_trace);
        end else normal++;
        if (j % 50 == 49) $display("ct %s %s: %0d jobs done", curve, op_name, j + 1);
      end
      $display("ct %s %s: %0d jobs alike at %0d cycles, %0d differ, %0d with a redraw", curve, op_name,
               normal + (span_ref >= 0), span_ref, differ, redraws);
      if (mix > 0)
        $display("ct %s %s: %0d public jobs ran between the keyed jobs, %0d after each", curve, op_name,
                 mix_total, mix);
      $display("ct %s %s: %0d cycles simulated", curve, op_name, env.cycle());
    endtask

    // Hash the traced micro-ops. With after set, take only those issued after that cycle, their cycles
    // counted from it.
    function int unsigned trace_hash(longint after = -1);
      int unsigned hash = 0;
      foreach (probe_trace[i]) begin
        uop_trace_t entry = probe_trace[i];
        longint at = probe_first + longint'(entry[95:64]);
        if (after >= 0) begin
          if (at <= after) continue;
          entry[95:64] = 32'(at - after);
        end
        for (int part = 0; part < 3; part++) hash = (hash ^ entry[32*part+:32]) * 32'h01000193;
      end
      return hash;
    endfunction

    // Directed MODEXP exponent: length of m in bits, effective length of e in bytes, name and e in hex
    typedef struct {
      int bits;
      int effective;
      string name;
      string exponent;
    } ct_modexp_case_t;

    function bit hex_byte(string value);
      foreach (value[i])
      if (!(value[i] inside {["0" : "9"], ["a" : "f"]})) return 0;
      return value.len() == 2;
    endfunction

    // Expand runs of bytes "<count>x<byte>" joined by commas, the byte in hex or rr for random bytes
    function string expand_runs(string pattern, output bit ok);
      string hex = "";
      string rest = pattern;
      ok = 0;
      while (rest.len() > 0) begin
        int cut = 0;
        int count;
        string piece;
        string value;
        while (cut < rest.len() && rest[cut] != ",") cut++;
        piece = rest.substr(0, cut - 1);
        rest  = cut < rest.len() ? rest.substr(cut + 1, rest.len() - 1) : "";
        if (piece.len() < 4 || piece[piece.len()-3] != "x") return "";
        count = piece.substr(0, piece.len() - 4).atoi();
        value = piece.substr(piece.len() - 2, piece.len() - 1);
        if (count < 1 || $sformatf("%0dx%s", count, value) != piece || (value != "rr" && !hex_byte(value)))
          return "";
        for (int i = 0; i < count; i++) hex = {hex, value == "rr" ? $sformatf("%02x", $urandom_range(255)) : value};
      end
      ok = hex.len() > 0;
      return hex;
    endfunction

    // Read the cases of one length of m; a line that is neither a comment nor a case fails, and so does a
    // case whose exponent does not have the effective length that its line gives
    task read_ct_modexp_cases(string path, int bits, ref ct_modexp_case_t cases[$]);
      int fd = $fopen(path, "r");
      string line;
      int number = 0;
      if (fd == 0) begin
        fail($sformatf("ct modexp: cannot open case file %s", path));
        return;
      end
      while ($fgets(line, fd) > 0) begin
        ct_modexp_case_t c;
        string pattern;
        int length;
        bit ok;
        number++;
        if (line.len() > 0 && line[line.len()-1] == "\n") line = line.substr(0, line.len() - 2);
        if (line.len() == 0 || line[0] == "#") continue;
        if ($sscanf(line, "%d %d %s %s", c.bits, c.effective, c.name, pattern) != 4) begin
          fail($sformatf("ct modexp: %s line %0d not parsed: %s", path, number, line));
          continue;
        end
        c.exponent = expand_runs(pattern, ok);
        length = c.exponent.len() / 2;
        if (!ok) fail($sformatf("ct modexp: %s line %0d: exponent %s not parsed", path, number, pattern));
        else if (c.effective != (length < ModexpBytes ? length : ModexpBytes))
          fail($sformatf("ct modexp: %s line %0d: %0d exponent bytes, effective %0d given", path, number, length,
                         c.effective));
        else if (c.bits == bits) cases.push_back(c);
      end
      $fclose(fd);
    endtask

    // MODEXP constant time: one job in flight, random m, b and e of CT_BITS bits, each job timed on the bus
    // and at the sequencer and its issued micro-ops hashed. With +CT_CASES the jobs after the first take
    // the exponents of that length from a case file, each with random m and b.
    task test_ct_modexp();
      int bits = 1024;
      int count = 100;
      string cases_path = "";
      ct_modexp_case_t cases[$];
      bit directed;
      longint compute_ref[int];
      int unsigned tail_ref[int];
      longint e2e_ref[int];
      longint seq_ref[int];
      int unsigned hash_ref[int];
      uop_trace_t trace_ref[int][$];
      int differ = 0;
      void'($value$plusargs("CT_BITS=%d", bits));
      void'($value$plusargs("CT_N=%d", count));
      directed = $value$plusargs("CT_CASES=%s", cases_path);
      require_full();
      if (!probe_built) fail("the simulator was built without ISK_CT_PROBE");
      if (bits < 2 || bits > 8 * ModexpBytes) fail($sformatf("ct modexp: CT_BITS=%0d", bits));
      if (directed) begin
        read_ct_modexp_cases(cases_path, bits, cases);
        $display("ct modexp %0d: directed set %s, %0d cases after one job with random data", bits, cases_path,
                 cases.size());
        if (count != cases.size() + 1)
          fail($sformatf("ct modexp: CT_N=%0d for %0d directed cases and the first job", count, cases.size()));
        if (cases.size() == 0) fail($sformatf("ct modexp: %s has no case at %0d bits", cases_path, bits));
      end
      env.hang_cycles = 40_000_000;

      // Deterministic bus and register timing
      env.slave.set_speed(100, 100, 0);
      env.slave.in_order = 1;
      env.axil.max_gap = 0;
      env.keys.stall_percent = 0;
      env.rng.stall_percent = 0;
      env.rng.pause_percent = 0;
      env.fixed_layout = 1;
      env.setup_ring(0, 4, 0, 1, 1, 1, 1);
      wait_walker("after reset");
      $display("ct modexp %0d: %0d jobs, one in flight", bits, count);

      for (int j = 0; j < count && (!directed || j <= cases.size()); j++) begin
        isk_job job = env.make_modexp(bits, bits);
        longint compute;
        longint e2e;
        longint seq;
        int unsigned hash;
        int unsigned tail;
        int length;
        int effective;
        if (directed && j > 0) begin
          $display("ct modexp %0d job %0d: directed case %s", bits, j, cases[j-1].name);
          job.operand[2] = cases[j-1].exponent;
        end
        job.cross_page = 0;
        length = job.operand[2].len() / 2;
        effective = length < ModexpBytes ? length : ModexpBytes;
        probe_trace.delete();
        probe_first = -1;
        probe_start = -1;
        probe_done = -1;
        run_timed(job, compute, e2e);
        if (job.status != StOk) fail($sformatf("ct modexp %0d job %0d: status %0d", bits, j, job.status));
        if (probe_start < 0 || probe_done < 0)
          fail($sformatf("ct modexp job %0d: no start handshake or job-done report seen at the sequencer ports", j));
        seq  = probe_done - probe_start;
        hash = trace_hash();
        tail = trace_hash(watch_read_last);
        $display("ct modexp %0d job %0d: %0d cycles from fetch to record, %0d from the last operand beat to the result, %0d from start to done, hash %h, tail %h, exponent %0d bytes, %0d effective",
                 bits, j, e2e, compute, seq, hash, tail, length, effective);

        // Hold every job to the first of its effective exponent length, and of its exponent byte length.
        // A longer exponent read moves the operand beats, so only the span and micro-ops after the last
        // beat are held across byte lengths.
        if (!compute_ref.exists(effective)) begin
          compute_ref[effective] = compute;
          tail_ref[effective] = tail;
          $display("ct modexp %0d: reference for %0d effective exponent bytes is job %0d, %0d micro-ops", bits,
                   effective, j, probe_trace.size());
        end else if (compute != compute_ref[effective] || tail != tail_ref[effective]) begin
          differ++;
          fail($sformatf("ct modexp %0d job %0d: %0d cycles from the last operand beat (reference %0d), tail %h (reference %h)",
                         bits, j, compute, compute_ref[effective], tail, tail_ref[effective]));
        end
        if (!e2e_ref.exists(length)) begin
          e2e_ref[length] = e2e;
          seq_ref[length] = seq;
          hash_ref[length] = hash;
          trace_ref[length] = probe_trace;
        end else if (e2e != e2e_ref[length] || seq != seq_ref[length] || hash != hash_ref[length]) begin
          differ++;
          fail($sformatf("ct modexp %0d job %0d: %0d cycles from fetch to record (reference %0d), %0d start to done (reference %0d), hash %h (reference %h)",
                         bits, j, e2e, e2e_ref[length], seq, seq_ref[length], hash, hash_ref[length]));
          first_difference(trace_ref[length], probe_trace);
        end
        if (j % 10 == 9) $display("ct modexp %0d: %0d jobs done at cycle %0d", bits, j + 1, env.cycle());
      end
      $display("ct modexp %0d: %0d jobs, %0d differ", bits, count, differ);
      $display("ct modexp %0d: %0d cycles simulated", bits, env.cycle());
    endtask

    // Load the public mix of ct: three other curves of up to 256 bits in contexts 1 to 3, a random curve over
    // the keyed curve's prime in context 4, and rings 1 to 3 of random level, weight and in-flight limit
    int ct_mix_handles[5];

    task setup_ct_mix(string curve, int handle);
      string others[$] = '{"secp160r1", "prime192v1", "secp224r1", "secp256k1", "prime256v1", "brainpoolP256r1"};
      string picked[$];
      int keyed_idx = isk_model_curve_index(curve);
      others.shuffle();
      foreach (others[i]) if (picked.size() < 3 && others[i] != curve) picked.push_back(others[i]);
      for (int r = 1; r < 4; r++)
        env.setup_ring(r, 16, $urandom_range(1), $urandom_range(1, 4), $urandom_range(1, 16));
      ct_mix_handles[0] = handle;
      foreach (picked[i]) begin
        ct_mix_handles[1+i] = named(picked[i]);
        env.load_curve(1 + i, 1 + i, ct_mix_handles[1+i]);
      end
      ct_mix_handles[4] = keyed_idx >= 0 ? isk_model_curve_random(keyed_idx) : named("secp256k1");
      env.load_curve(1, 4, ct_mix_handles[4]);
      $display("ct mix: contexts 1 to 3 hold %s, %s and %s, context 4 a random curve over the keyed prime",
               picked[0], picked[1], picked[2]);
    endtask

    // Submit count public jobs across rings 1 to 3 under random bus timing and wait for every record. The
    // keyed curve's contexts 0 and 4 take only field commands and single point steps, so that a wide keyed
    // curve does not make the mix long.
    task run_ct_mix(int count);
      int wide_ops[$] = '{
          OpVerify,
          OpVerify,
          OpKeyCheck,
          OpDecompress,
          OpFmul,
          OpFinv,
          OpFexp,
          OpPadd,
          OpPdbl,
          OpPmul,
          OpPmul2,
          OpPcheck
      };
      int cheap_ops[$] = '{OpFadd, OpFsub, OpFmul, OpFsqr, OpKeyCheck, OpPcheck, OpPadd, OpPdbl};
      int verify_kinds[$] = '{
          GenValid,
          GenValid,
          GenFlipSig,
          GenFlipDigest,
          GenSGeN,
          GenInfinity,
          GenQEqG,
          GenOffCurve
      };
      int other_kinds[$] = '{GenValid, GenValid, GenValid, GenZero, GenMax, GenPadded, GenOffCurve};
      isk_job queues[4][$];
      for (int i = 0; i < count; i++) begin
        int ctx = $urandom_range(4);
        bit cheap = ctx == 0 || ctx == 4;
        int opcode = cheap ? cheap_ops[$urandom_range(cheap_ops.size() - 1)] :
            wide_ops[$urandom_range(wide_ops.size() - 1)];
        int kind = opcode == OpVerify ? verify_kinds[$urandom_range(verify_kinds.size() - 1)] :
            other_kinds[$urandom_range(other_kinds.size() - 1)];
        int flags = 0;
        if (opcode >= OpFadd && opcode <= OpFexp) flags = $urandom_range(1) ? FlagModN : 0;
        if (opcode == OpDecompress) flags = $urandom_range(1) ? FlagYOdd : 0;
        queues[$urandom_range(1, 3)].push_back(env.make_job(ct_mix_handles[ctx], opcode, ctx, flags, kind,
                                                            $urandom_range(20, 66)));
      end
      env.slave.in_order = 0;
      env.slave.set_speed($urandom_range(30, 100), $urandom_range(30, 100), $urandom_range(0, 40));
      fork
        begin
          for (int r = 1; r < 4; r++) begin
            automatic int ring = r;
            if (queues[ring].size() > 0)
              fork
                env.submit(ring, queues[ring]);
              join_none
          end
          wait fork;
        end
      join
      env.drain(4'b1110);

      // Restore the keyed job's bus timing
      env.slave.set_speed(100, 100, 0);
      env.slave.in_order = 1;
    endtask

    task run_single_traced(isk_job job);
      isk_job q[$];
      q.push_back(job);
      env.submit(0, q);
      env.drain(1);
    endtask

    function string describe_uop(uop_trace_t u);
      string ports[7] = '{"MUL", "ALU", "DMA", "CTX", "PRE", "SCAL", "KEY"};
      return $sformatf("cycle %0d %s op %02h dst %0d srca %0d srcb %0d imm %h", u[95:64],
                       u[63:56] < 7 ? ports[u[63:56]] : "?", u[55:48], u[47:40], u[39:32], u[31:24], u[23:0]);
    endfunction

    // Print the first micro-op where two traces part, with the four before it
    function void first_difference(uop_trace_t want[$], uop_trace_t seen[$]);
      int count = want.size() < seen.size() ? want.size() : seen.size();
      for (int i = 0; i < count; i++)
      if (want[i] != seen[i]) begin
        for (int k = i < 4 ? 0 : i - 4; k < i; k++) $display("  micro-op %0d: %s", k, describe_uop(want[k]));
        $display("  first difference at micro-op %0d: reference %s", i, describe_uop(want[i]));
        $display("  first difference at micro-op %0d: seen      %s", i, describe_uop(seen[i]));
        for (int k = i + 1; k < count && k < i + 4; k++)
        $display("  micro-op %0d: reference %s, seen %s", k, describe_uop(want[k]), describe_uop(seen[k]));
        return;
      end
      $display("  traces agree over %0d micro-ops; lengths %0d and %0d", count, want.size(), seen.size());
    endfunction

    // Wait until no entropy word has arrived for 100 cycles, so that the queue is full, and return the
    // arrival offset of its oldest word, where the next job alone starts drawing
    task settle_entropy(output longint head);
      longint count;
      do begin
        count = isk_model_rng_count();
        repeat (100) @(posedge axi_vif.clk);
      end while (isk_model_rng_count() != count);
      head = count - 4;
    endtask

    // Place the words of a draw; the driver has chosen every word up to the arrival count already
    function void force_draw(longint offset, string hex, string what);
      if (offset <= isk_model_rng_count())
        fail($sformatf("%s: entropy offset %0d is already offered (%0d words taken)", what, offset,
                       isk_model_rng_count()));
      env.rng.force_words(offset, hex);
    endfunction

    function string word_hex(bit [63:0] word);
      return $sformatf("%016h", word);
    endfunction

    // Run one job alone from entropy offset lo; a SIGN or KEYGEN must draw the value it used at offset want
    task run_drawn(isk_job job, longint lo, longint want, string what);
      isk_job q[$];
      job.rng_lo = lo;
      q.push_back(job);
      env.submit(0, q);
      env.drain(1);
      if (job.opcode == OpEcdh) begin
        $display("  %s: status %0d", what, job.status);
        return;
      end
      $display("  %s: status %0d, value drawn at offset %0d", what, job.status, job.rng_match);
      if (job.status == StOk && job.rng_match != want)
        fail($sformatf("%s: value drawn at entropy offset %0d, expected %0d", what, job.rng_match, want));
    endtask

    // SIGN redraws: nonces 1 and n - 1 with G at x = 0 give r = 0, and a digest of -r d gives s = 0
    task test_sign_redraw();
      int moved;
      int draw_n;
      int draw_p;
      int per_try;
      longint head;
      longint start;
      longint at;
      string key_named;
      string nonce;
      isk_job job;
      require_full();
      moved = isk_model_curve_moved(p256, "00");
      if (moved < 0) begin
        fail("prime256v1 has no point with x = 0");
        return;
      end
      draw_n = isk_model_draw_words(p256, 1);
      draw_p = isk_model_draw_words(p256, 0);
      per_try = draw_n + 1 + draw_p;
      env.setup_ring(0, 16, 0, 1, 16);
      $display("loading prime256v1, and prime256v1 with G = (0, sqrt(b))");
      env.load_curve(0, 0, p256);
      env.load_curve(0, 1, moved);
      wait_walker("after reset");
      key_named = isk_model_gen_key(p256, KeyRandom);
      load_key(0, isk_model_gen_key(p256, KeyRandom));
      load_key(1, key_named);
      load_key(2, isk_model_gen_key(p256, KeyRandom));

      // Plan the draws: an ECDH takes lambda and Z from the queue, so the SIGNs behind it start at words
      // the driver has not offered yet
      settle_entropy(head);
      start = head + 1 + draw_p;
      force_draw(start, isk_model_value_draw(moved, 1, "01"), "nonce 1");
      force_draw(start + per_try, isk_model_value_draw(moved, 1, isk_model_gen_key(p256, KeyNMinus1)),
                 "nonce n - 1");
      at = start + 3 * per_try;
      nonce = isk_model_scalar_parity(p256, $urandom_range(1));
      force_draw(at, isk_model_value_draw(p256, 1, nonce), "nonce of s = 0");

      $display("ECDH from the queue head at offset %0d", head);
      run_drawn(keyed_job(p256, OpEcdh, 0, 2), -1, -1, "ECDH");

      $display("SIGN with G at x = 0: nonce 1 at offset %0d, n - 1 at %0d, both r = 0", start, start + per_try);
      run_drawn(keyed_job(moved, OpSign, 1, 0, GenValid, 32), start, start + 2 * per_try,
                "SIGN after two r = 0 draws");

      $display("SIGN with a digest of -r d for the nonce at offset %0d, so s = 0", at);
      job = keyed_job(p256, OpSign, 0, 1, GenValid, 32);
      job.operand[0] = isk_model_zero_s_digest(p256, key_named, nonce);
      run_drawn(job, at, at + per_try, "SIGN after an s = 0 draw");
    endtask

    // Blinded scalars that come out even (d + lambda n, k + lambda n). Z draws zero once after each forced
    // lambda, so the offset of the next nonce shows that lambda was taken before Z, as specified.
    task test_blind_even();
      int h = secp256k1;
      int draw_n;
      int draw_p;
      int per_sign;
      int per_ecdh;
      longint head;
      longint at;
      longint sign_odd_at;
      longint sign_even_at;
      longint keygen_at;
      longint last_at;
      bit [63:0] lambda_head;
      string zeros = word_hex(0);
      string ones = word_hex('1);
      string zero_z;
      require_full();
      draw_n = isk_model_draw_words(h, 1);
      draw_p = isk_model_draw_words(h, 0);
      per_sign = draw_n + 1 + draw_p;
      per_ecdh = 1 + draw_p;
      zero_z = isk_model_zero_draw(h, 0);
      env.setup_ring(0, 16, 0, 1, 16);
      env.load_curve(0, 0, h);
      wait_walker("after reset");

      // The first ECDH takes the word at the queue head as lambda, so its key gets lambda's parity
      settle_entropy(head);
      lambda_head = isk_model_rng_word(head);
      load_key(0, isk_model_scalar_parity(h, lambda_head[0]));
      load_key(1, isk_model_gen_key(h, KeyRandom));
      load_key(2, isk_model_scalar_parity(h, 0));
      load_key(3, isk_model_scalar_parity(h, 1));
      if (isk_model_rng_count() != head + 4) fail("entropy taken while the engine was idle");

      // Plan every later draw
      at = head + per_ecdh;
      sign_odd_at = at;
      force_draw(at, isk_model_value_draw(h, 1, isk_model_scalar_parity(h, 1)), "odd nonce");
      force_draw(at + draw_n, word_hex({$urandom, $urandom} | 64'd1), "odd lambda");
      force_draw(at + draw_n + 1, zero_z, "zero Z of SIGN");
      at += per_sign + draw_p;
      force_draw(at, zeros, "lambda 0 of ECDH");
      force_draw(at + 1, zero_z, "zero Z of ECDH");
      at += per_ecdh + draw_p;
      sign_even_at = at;
      force_draw(at, isk_model_value_draw(h, 1, isk_model_scalar_parity(h, 0)), "even nonce");
      force_draw(at + draw_n, zeros, "lambda 0 of SIGN");
      at += per_sign;
      force_draw(at, ones, "lambda 2^64 - 1 of ECDH");
      at += per_ecdh;
      keygen_at = at;
      force_draw(at, isk_model_value_draw(h, 1, isk_model_scalar_parity(h, 1)), "odd key");
      force_draw(at + draw_n, ones, "lambda 2^64 - 1 of KEYGEN");
      force_draw(at + draw_n + 1, zero_z, "zero Z of KEYGEN");
      last_at = at + per_sign + draw_p;

      $display("ECDH, key of the parity of lambda %h at offset %0d", lambda_head, head);
      run_drawn(keyed_job(h, OpEcdh, 0, 0), -1, -1, "ECDH, d + lambda n even");
      $display("SIGN, odd nonce and odd lambda at offset %0d, then Z zero once", sign_odd_at);
      run_drawn(keyed_job(h, OpSign, 0, 1, GenValid, 32), sign_odd_at, sign_odd_at, "SIGN, odd k and lambda");
      $display("ECDH, even key and lambda 0, then Z zero once");
      run_drawn(keyed_job(h, OpEcdh, 0, 2), -1, -1, "ECDH, even d and lambda 0");
      $display("SIGN, even nonce and lambda 0 at offset %0d", sign_even_at);
      run_drawn(keyed_job(h, OpSign, 0, 1, GenValid, 32), sign_even_at, sign_even_at, "SIGN, even k and lambda 0");
      $display("ECDH, odd key and lambda 2^64 - 1");
      run_drawn(keyed_job(h, OpEcdh, 0, 3), -1, -1, "ECDH, odd d and lambda 2^64 - 1");
      $display("KEYGEN, odd key and lambda 2^64 - 1 at offset %0d, then Z zero once", keygen_at);
      run_drawn(keyed_job(h, OpKeygen, 0, 4), keygen_at, keygen_at, "KEYGEN, odd d and lambda 2^64 - 1");
      $display("SIGN with the generated key at offset %0d", last_at);
      run_drawn(keyed_job(h, OpSign, 0, 4, GenValid, 32), last_at, last_at, "SIGN with the generated key");
    endtask

    // Digest value of the leftmost bits of n's byte length, shifted so that they hold value
    function string digest_of(int handle, string value_hex);
      bit [575:0] value;
      int nbits = isk_model_curve_bits(handle, 1);
      int nbytes = (nbits + 7) / 8;
      string hex = "";
      void'($sscanf(value_hex, "%h", value));
      value = value << (8 * nbytes - nbits);
      for (int i = nbytes - 1; i >= 0; i--) hex = {hex, $sformatf("%02h", value[8*i+:8])};
      return hex;
    endfunction

    // Peer keys with no point behind them, and digests reduced mod a 161-bit n
    task test_keyed_operands();
      int short_curve = named("secp160r1");
      int pbytes = (isk_model_curve_bits(p256, 0) + 7) / 8;
      string peers[3] = '{"", "00", ""};
      string n_hex;
      string n_plus_one;
      string all_ones;
      isk_job q[$];
      isk_job job;
      require_full();
      env.setup_ring(0, 16, 0, 1, 16);
      env.load_curve(0, 0, p256);
      env.load_curve(0, 1, short_curve);
      wait_walker("after reset");
      load_key(0, isk_model_gen_key(p256, KeyRandom));
      load_key(1, isk_model_gen_key(short_curve, KeyRandom));

      // (0, 0) at full width, one zero byte and no bytes at all, then points off the curve and out of range
      $display("ECDH peer keys (0, 0), 00, empty, off the curve and out of range");
      for (int i = 0; i < 2 * pbytes; i++) peers[0] = {peers[0], "00"};
      foreach (peers[i]) begin
        job = keyed_job(p256, OpEcdh, 0, 0);
        job.operand[0] = peers[i];
        env.predict(job);

        // The specification does not say whether an empty point is malformed or (0, 0)
        if (peers[i] == "") job.allowed |= 32'(1) << StRange;
        q.push_back(job);
      end
      q.push_back(keyed_job(p256, OpEcdh, 0, 0, GenOffCurve));
      q.push_back(keyed_job(p256, OpEcdh, 0, 0, GenQRange));
      env.submit(0, q);
      env.drain(1);
      foreach (q[i]) $display("  peer of %0d bytes: status %0d", q[i].operand[0].len() / 2, q[i].status);

      // n's leftmost 161 bits reduce to 0, n + 1 to 1, and all ones to 2^161 - 1 - n
      n_hex = isk_model_curve_field(short_curve, 5);
      begin
        bit [575:0] value;
        void'($sscanf(n_hex, "%h", value));
        n_plus_one = $sformatf("%0h", value + 1);
      end
      all_ones = "";
      for (int i = 0; i < 64; i++) all_ones = {all_ones, "ff"};
      $display("SIGN on secp160r1 with digests whose 161 leftmost bits are n, n + 1 and all ones");
      job = keyed_job(short_curve, OpSign, 1, 1);
      job.operand[0] = digest_of(short_curve, n_hex);
      run_single(0, job);
      job = keyed_job(short_curve, OpSign, 1, 1);
      job.operand[0] = digest_of(short_curve, n_plus_one);
      run_single(0, job);
      job = keyed_job(short_curve, OpSign, 1, 1);
      job.operand[0] = all_ones;
      run_single(0, job);
      job = keyed_job(short_curve, OpSign, 1, 1);
      job.operand[0] = all_ones.substr(0, 39);
      run_single(0, job);
    endtask

    // Run one job alone with the entropy queue full and s_rng offering a word, and fail when the queue took a
    // word during the job, which shows as an arrival
    task run_without_draw(isk_job job, string what);
      longint head;
      longint arrived_before;
      settle_entropy(head);
      arrived_before = isk_model_rng_count();
      run_single(0, job);
      repeat (200) @(posedge axi_vif.clk);
      $display("  %s: status %0d, %0d entropy words taken", what, job.status,
               isk_model_rng_count() - arrived_before);
      if (isk_model_rng_count() != arrived_before)
        fail($sformatf("%s: %0d entropy words taken by a job that draws none", what,
                       isk_model_rng_count() - arrived_before));
    endtask

    // ECDH on a curve of even order whose G has order n and whose group order is not certainly n: a peer of
    // order n gives x(d Q), a peer of order 2, 4, 2n or 4n completes with SUBGROUP without a draw, and P-256
    // shows the same peers' outcomes on a curve of prime order
    task test_ecdh_even_order();
      int even_curve = isk_model_order_curve(0);
      require_full();
      if (even_curve < 0) begin
        fail("no curve of known even order over the prime of prime256v1");
        return;
      end
      env.setup_ring(0, 16, 0, 1, 16);
      $display("loading a curve of even order over the prime of prime256v1 (group order %s n) and prime256v1",
               isk_model_order_certain(even_curve) ? "certainly" : "not certainly");
      env.load_curve(0, 0, even_curve);
      env.load_curve(0, 1, p256);
      wait_walker("after reset");
      load_key(0, isk_model_gen_key(even_curve, KeyRandom));
      load_key(1, isk_model_gen_key(p256, KeyRandom));
      load_key(2, isk_model_gen_key(even_curve, KeyNMinus1));
      load_key(3, isk_model_gen_key(even_curve, KeyN));

      // Part 0 takes the peers of every order, part 1 the slots and raw jobs, part 2 SIGN, KEYGEN and P-256
      if (part < 0 || part == 0) ecdh_peer_orders(even_curve);
      if (part < 0 || part == 1) ecdh_slots(even_curve);
      if (part < 0 || part == 2) ecdh_sign_p256(even_curve);
    endtask

    task ecdh_peer_orders(int even_curve);
      string orders[5] = '{"2", "4", "n", "2n", "4n"};
      string peer;
      string label;
      isk_job job;
      $display("ECDH with peers of every order");
      for (int code = 0; code < 5; code++) begin
        if (!isk_model_gen_order(even_curve, OpEcdh, code, GenValid)) begin
          fail($sformatf("the model found no point of order %s", orders[code]));
          continue;
        end
        peer = isk_model_operand(0);
        job  = keyed_job(even_curve, OpEcdh, 0, 0);
        job.operand[0] = peer;

        // Name the job in a variable: a formatted temporary passed to a timed task was freed twice by the
        // simulator here
        label = {"peer of order ", orders[code]};
        if (code == 2) begin
          run_single(0, job);
          $display("  peer of order n: status %0d", job.status);
        end else run_without_draw(job, label);
      end
    endtask

    task ecdh_slots(int even_curve);
      int slots[3] = '{9, 3, 2};
      string slot_names[3] = '{"empty slot", "key n", "key n - 1"};
      string peer;
      string label;
      isk_job job;
      $display("ECDH with a peer of order 2n and an empty slot, an invalid key and the key n - 1");
      void'(isk_model_gen_order(even_curve, OpEcdh, 3, GenValid));
      peer = isk_model_operand(0);
      foreach (slots[i]) begin
        job = keyed_job(even_curve, OpEcdh, 0, slots[i]);
        job.operand[0] = peer;
        label = slot_names[i];
        run_without_draw(job, label);
      end

      $display("ECDH of a random multiple of G, KEY_CHECK of a peer of order 4n, raw k T for T of order 2");
      run_single(0, keyed_job(even_curve, OpEcdh, 0, 2));
      void'(isk_model_gen_order(even_curve, OpKeyCheck, 4, GenValid));
      job = last_operands_job(OpKeyCheck, 0);
      run_single(0, job);
      $display("  KEY_CHECK: status %0d", job.status);
      void'(isk_model_gen_order(even_curve, OpPmul, 0, GenValid));
      job = last_operands_job(OpPmul, 0);
      job.operand[1] = isk_model_scalar_parity(even_curve, 1);
      run_single(0, job);
      $display("  k T with an odd k: status %0d", job.status);
    endtask

    task ecdh_sign_p256(int even_curve);
      $display("SIGN and KEYGEN on the curve of even order, then SIGN with the new key");
      run_single(0, keyed_job(even_curve, OpSign, 0, 0, GenValid, 32));
      run_single(0, keyed_job(even_curve, OpKeygen, 0, 5));
      run_single(0, keyed_job(even_curve, OpSign, 0, 5, GenValid, 32));

      $display("prime256v1, whose group order is certainly n: ECDH of a random peer and one off the curve");
      run_single(0, keyed_job(p256, OpEcdh, 1, 1));
      run_single(0, keyed_job(p256, OpEcdh, 1, 1, GenOffCurve));
    endtask

    // Offer s_rng words one at a time while it is paused, until one stays unaccepted for 200 cycles,
    // and return how many s_rng took. The entropy queue is then full and that word stays offered.
    task fill_entropy(output int taken);
      longint start = isk_model_rng_count();
      int idle = 0;
      while (idle < 200) begin
        longint count = isk_model_rng_count();
        if (!env.rng.offered && env.rng.grant == 0) env.rng.grant = 1;
        @(posedge axi_vif.clk);
        if (isk_model_rng_count() != count) idle = 0;
        else idle++;
      end
      taken = int'(isk_model_rng_count() - start);
      if (!env.rng.offered || env.rng.grant != 0) fail("s_rng word not left offered after filling the queue");
    endtask

    // Words a job took from a full queue with one word offered, counted from the words s_rng took
    // during the job and the words that fill the queue again after it
    task entropy_taken(longint arrived_before, string what, output int taken);
      int refill;
      longint during = isk_model_rng_count() - arrived_before;
      fill_entropy(refill);
      taken = int'(during) + refill;
      $display("  %s: took %0d entropy words of the %0d that s_rng held for it", what, taken, EntropyHeld);
    endtask

    // A job that took every word held for it needs more, because SIGN and ECDH on P-256 draw more
    // than the queue and the offered word hold
    function void expect_waiting(int taken, string what);
      if (taken != EntropyHeld)
        fail($sformatf("%s: took %0d entropy words, so it was not waiting for entropy when it failed",
                       what, taken));
    endfunction

    // A keyed job that fails on its operand read with s_rng stopped completes with BUS_ERROR and writes
    // no result, and the words it took before the failure are counted; the keyed jobs after it run once
    // s_rng resumes
    task kill_by_read_error(isk_job job, bit [1:0] resp, bit hold, string what);
      isk_job q[$];
      bytes_t result;
      int taken;
      longint arrived_before = isk_model_rng_count();
      longint arrived_held;
      longint start = env.cycle();
      q.push_back(job);
      env.submit(0, q, 0);
      if (hold) env.mem.add_hold(job.operand_addr[0], job.operand[0].len() / 2);
      env.mem.add_error(job.operand_addr[0] + job.operand[0].len() / 4, 1, resp, 1, 0);
      job.allowed = 32'(1) << StBusError;
      env.axil.write(env.rings[0].reg_addr(RingProd), 32'(env.rings[0].prod));

      // Hold the read for 5,000 cycles, then answer it with the error
      if (hold) begin
        repeat (5000) @(posedge axi_vif.clk);
        arrived_held = isk_model_rng_count();
        env.mem.release_holds();
      end
      env.drain(1, 400000);
      env.mem.clear_errors();
      result = env.mem.read(job.result_addr, job.result_len);
      foreach (result[i])
      if (result[i] != 8'hA5) begin
        fail($sformatf("%s: result bytes written by a job that failed before its result", what));
        break;
      end
      $display("  %s: status %0d after %0d cycles with s_rng stopped", what, job.status, env.cycle() - start);
      if (hold && arrived_held == arrived_before)
        $display("  %s: no entropy word taken while the read was held", what);
      entropy_taken(arrived_before, what, taken);
      if (taken == EntropyHeld) $display("  %s: was waiting for entropy when it failed", what);
    endtask

    // Run a keyed job with its predicted failing status while s_rng stays stopped
    task fail_without_entropy(isk_job job, string what);
      isk_job q[$];
      int taken;
      longint arrived_before = isk_model_rng_count();
      longint start = env.cycle();
      q.push_back(job);
      env.submit(0, q);
      env.drain(1, 400000);
      $display("  %s: status %0d after %0d cycles with s_rng stopped", what, job.status, env.cycle() - start);
      entropy_taken(arrived_before, what, taken);
    endtask

    // Before every keyed job the queue is full and one more s_rng word is offered, so s_rng takes a
    // word only when a job draws, and the words that refill the queue after the job count the rest
    task test_kill_entropy();
      isk_job q[$];
      isk_job held[$];
      int filled;
      int taken;
      longint arrived_before;
      require_full();
      env.setup_ring(0, 16, 0, 1, 16);
      env.load_curve(0, 0, p256);
      wait_walker("after reset");
      load_key(0, isk_model_gen_key(p256, KeyRandom));

      // Fill the queue with s_rng stopped, then abort a SIGN that has taken every word held for it
      $display("s_rng stopped: a SIGN takes the words held for it, waits and is aborted");
      env.rng.paused = 1;
      fill_entropy(filled);
      $display("  %0d words filled the queue, one more is offered", filled);
      arrived_before = isk_model_rng_count();
      q.push_back(keyed_job(p256, OpSign, 0, 0));
      q[0].allowed = 32'(1) << StAborted;
      env.submit(0, q);
      repeat (20000) @(posedge axi_vif.clk);
      abort_ring(0, held);
      env.drain(1);
      if (q[0].status != StAborted) fail($sformatf("waiting SIGN: status %0d, expected ABORTED", q[0].status));
      entropy_taken(arrived_before, "aborted SIGN", taken);
      expect_waiting(taken, "aborted SIGN");
      restore(0, held);
      env.set_ctrl(0, 1, 0, 1, 16);

      $display("keyed jobs killed by an error on their operand read");
      kill_by_read_error(keyed_job(p256, OpSign, 0, 0), RespSlverr, 1, "SIGN, SLVERR on the digest read");
      kill_by_read_error(keyed_job(p256, OpEcdh, 0, 0), RespDecerr, 1, "ECDH, DECERR on the peer read");
      kill_by_read_error(keyed_job(p256, OpSign, 0, 0), RespDecerr, 0, "SIGN, DECERR on the digest read at once");
      kill_by_read_error(keyed_job(p256, OpEcdh, 0, 0), RespSlverr, 0, "ECDH, SLVERR on the peer read at once");

      $display("keyed jobs with another failing status: empty slot, key n, peer off the curve");
      load_key(3, isk_model_gen_key(p256, KeyN));
      fail_without_entropy(keyed_job(p256, OpSign, 0, 9), "SIGN, empty slot");
      fail_without_entropy(keyed_job(p256, OpSign, 0, 3), "SIGN, key n");
      fail_without_entropy(keyed_job(p256, OpEcdh, 0, 0, GenOffCurve), "ECDH, peer off the curve");
      fail_without_entropy(keyed_job(p256, OpEcdh, 0, 9), "ECDH, empty slot");

      $display("s_rng resumed: SIGN, KEYGEN, ECDH and SIGN with the new key");
      env.rng.paused = 0;
      run_single(0, keyed_job(p256, OpSign, 0, 0));
      run_single(0, keyed_job(p256, OpKeygen, 0, 2));
      run_single(0, keyed_job(p256, OpEcdh, 0, 0));
      run_single(0, keyed_job(p256, OpSign, 0, 2));
    endtask

    // Fail unless a job completed with the status the specification gives it
    function void expect_status(isk_job job, int want, string what, bit quiet = 0);
      if (!quiet) $display("  %s: status %0d", what, job.status);
      if (job.status != want) fail($sformatf("%s: status %0d, expected %0d", what, job.status, want));
    endfunction

    // Keyed jobs on a context whose n is not prime. The model takes secp160k1's p and trace from OpenSSL and
    // picks the twist y^2 = x^3 + b whose number of points n is odd and a product of five distinct primes,
    // the smallest of them 2521. G is a point of order exactly n, so the context is valid in every respect
    // that CTX_LOAD checks. SIGN must give s = k^(n - 2) (e + r d) for the nonce it drew, which is no
    // signature, and VERIFY of that result must give ECDSA_do_verify's answer.
    task test_keyed_composite();
      int h = isk_model_curve_composite();
      int factor;
      int nbytes;
      int draw_p;
      int checked_before;
      int submitted = 0;
      int answer;
      longint head;
      longint at;
      bit [31:0] value;
      string signature;
      string label;
      isk_job sign_job;
      isk_job job;
      require_full();
      if (h < 0) begin
        fail("the model found no twist of secp160k1 of odd composite order");
        return;
      end
      factor = isk_model_smallest_factor(h);
      nbytes = (isk_model_curve_bits(h, 1) + 7) / 8;
      draw_p = isk_model_draw_words(h, 0);
      checked_before = env.jobs_checked;
      env.setup_ring(0, 16, 0, 1, 16);
      $display("loading a twist of secp160k1 whose n of %0d bits has the factor %0d", isk_model_curve_bits(h, 1),
               factor);
      env.load_curve(0, 0, h);
      submitted++;
      env.axil.read(RegCtxState, value);
      if (value[1:0] != 2'd2) fail($sformatf("context 0 is in state %0d after CTX_LOAD, not VALID", value[1:0]));
      wait_walker("after reset");
      load_key(0, isk_model_gen_key(h, KeyRandom));
      load_key(1, isk_model_gen_key(h, KeyOne));
      load_key(2, isk_model_gen_key(h, KeyNMinus1));
      load_key(3, isk_model_factor_scalar(h, 0));
      load_key(4, isk_model_gen_key(h, KeyN));

      $display("SIGN with a random key, 1, n - 1 and n / %0d", factor);
      for (int slot = 0; slot < 4; slot++) begin
        job = keyed_job(h, OpSign, 0, slot, GenValid, slot == 1 ? 20 : slot == 2 ? 64 : nbytes);
        run_single(0, job);
        submitted++;
        expect_status(job, StOk, $sformatf("SIGN, slot %0d", slot));
        if (slot == 0) sign_job = job;
      end

      // An ECDH takes lambda and Z from the full queue, so the nonce of the SIGN behind it can be placed
      settle_entropy(head);
      at = head + 1 + draw_p;
      force_draw(at, isk_model_value_draw(h, 1, isk_model_factor_scalar(h, 1)), "nonce that shares a factor");
      $display("ECDH from the queue head at offset %0d, then SIGN with a multiple of %0d as nonce at %0d",
               head, factor, at);
      job = keyed_job(h, OpEcdh, 0, 0);
      run_drawn(job, -1, -1, "ECDH, random key");
      expect_status(job, StOk, "ECDH, random key", 1);
      job = keyed_job(h, OpSign, 0, 0, GenValid, nbytes);
      run_drawn(job, at, at, "SIGN, nonce sharing a factor with n");
      expect_status(job, StOk, "SIGN, nonce sharing a factor with n", 1);
      submitted += 2;

      $display("VERIFY of the first SIGN result, which must give ECDSA_do_verify's answer");
      signature = bytes_to_hex(env.mem.read(sign_job.result_addr, 2 * nbytes));
      job = env.make_job(h, OpVerify, 0);
      job.operand[0] = isk_model_public_hex(sign_job.handle, sign_job.key_id);
      job.operand[1] = signature;
      job.operand[2] = sign_job.operand[0];
      answer = isk_model_ecdsa_verify(sign_job.handle, job.operand[0], job.operand[1], job.operand[2]);
      if (answer < 0) fail("ECDSA_do_verify did not run on the SIGN result");
      run_single(0, job);
      submitted++;
      label = $sformatf("VERIFY, ECDSA_do_verify gives %0d", answer);
      expect_status(job, answer == 1 ? StOk : StSigInvalid, label);

      $display("ECDH with the keys 1, n - 1 and n / %0d", factor);
      for (int slot = 1; slot < 4; slot++) begin
        job = keyed_job(h, OpEcdh, 0, slot);
        run_single(0, job);
        submitted++;
        $display("  ECDH, slot %0d: status %0d, expected %0d", slot, job.status, job.phase_status[0]);
      end
      job = keyed_job(h, OpEcdh, 0, 3);
      job.operand[0] = isk_model_multiple_of_g(h, isk_model_factor_scalar(h, 1));
      run_single(0, job);
      submitted++;
      expect_status(job, StInfinity, $sformatf("ECDH of key n / %0d and a multiple of %0d G", factor, factor));
      job = keyed_job(h, OpEcdh, 0, 0, GenOffCurve);
      run_single(0, job);
      submitted++;
      expect_status(job, StNotOnCurve, "ECDH, peer off the curve");

      $display("SIGN and ECDH with the key n");
      job = keyed_job(h, OpSign, 0, 4, GenValid, nbytes);
      run_single(0, job);
      submitted++;
      expect_status(job, StKeyInvalid, "SIGN, key n");
      job = keyed_job(h, OpEcdh, 0, 4);
      run_single(0, job);
      submitted++;
      expect_status(job, StKeyInvalid, "ECDH, key n");

      $display("KEYGEN into slot 5, then SIGN and ECDH with the new key");
      job = keyed_job(h, OpKeygen, 0, 5);
      run_single(0, job);
      expect_status(job, StOk, "KEYGEN");
      job = keyed_job(h, OpSign, 0, 5, GenValid, 32);
      run_single(0, job);
      expect_status(job, StOk, "SIGN, generated key");
      job = keyed_job(h, OpEcdh, 0, 5);
      run_single(0, job);
      submitted += 3;
      $display("  ECDH, generated key: status %0d, expected %0d", job.status, job.phase_status[0]);

      // Every descriptor has one record, and nothing stays accepted
      env.axil.read(env.rings[0].reg_addr(RingStatus), value);
      $display("%0d descriptors submitted, %0d records checked, %0d still accepted", submitted,
               env.jobs_checked - checked_before, value[12:8]);
      if (env.jobs_checked - checked_before != submitted || value[12:8] != 0)
        fail($sformatf("%0d descriptors submitted but %0d records checked and %0d still accepted", submitted,
                       env.jobs_checked - checked_before, value[12:8]));
    endtask

    // Wait until KEY_VALID shows every key the model holds, so that no commit is still running
    task settle_key_store(string what);
      bit [31:0] value;
      bit [31:0] want = 32'(isk_model_key_valid_mask());
      longint start = env.cycle();
      do env.axil.read(RegKeyValid, value); while ((value & want) != want && env.cycle() - start < 400);
      if ((value & want) != want) fail($sformatf("%s: KEY_VALID %h, expected %h", what, value, want));
      repeat (4) @(posedge axi_vif.clk);
    endtask

    // Offer the words of one message on s_key from the cycles in offer (relative to the cycle that begins
    // at edge E), each no earlier than the edge after its predecessor was taken, and a ZEROIZE write in
    // cycle E - 1. Returns the edges, relative to E, that took each word and the write.
    task drive_zeroize_race(bit [63:0] words[$], bit lasts[$], int offer[$], ref int taken[$],
                            output int write_edge, output bit done);
      virtual isk_stream_if key_vif = env.keys.vif;
      bit aw_done = 0;
      bit w_done = 0;
      int responses = 0;
      int next = 0;
      int now = offer[0] < -2 ? offer[0] : -2;
      taken.delete();
      write_edge = 1 << 30;
      env.axil.lock.get();
      axil_vif.bready <= 1;
      @(posedge axi_vif.clk);
      while ((next < words.size() || write_edge == 1 << 30 || responses == 0) && now < 4000) begin
        // Drive cycle now
        if (now == -1) begin
          axil_vif.awaddr  <= RegKeyCtrl;
          axil_vif.wdata   <= 32'h1;
          axil_vif.wstrb   <= 4'hF;
          axil_vif.awvalid <= 1;
          axil_vif.wvalid  <= 1;
        end
        if (next < words.size() && now >= offer[next]) begin
          key_vif.data  <= words[next];
          key_vif.last  <= lasts[next];
          key_vif.valid <= 1;
        end else begin
          key_vif.valid <= 0;
          key_vif.last  <= 0;
        end

        // Sample the edge that ends it
        @(posedge axi_vif.clk);
        now++;
        if (key_vif.valid && key_vif.ready && key_vif.rst_n) begin
          taken.push_back(now);
          next++;
        end
        if (axil_vif.awvalid && axil_vif.awready) begin
          aw_done = 1;
          axil_vif.awvalid <= 0;
        end
        if (axil_vif.wvalid && axil_vif.wready) begin
          w_done = 1;
          axil_vif.wvalid <= 0;
        end
        if (aw_done && w_done && write_edge == 1 << 30) write_edge = now;
        if (axil_vif.bvalid && axil_vif.bready) responses++;
      end
      key_vif.valid <= 0;
      key_vif.last <= 0;
      axil_vif.bready <= 0;
      env.axil.lock.put();
      done = next == words.size() && write_edge != 1 << 30 && responses == 1;
    endtask

    // One ZEROIZE write with a message for slot 6 on s_key and a key in slot 7, then KEY_VALID, KEY_STATUS
    // and a SIGN with slot 6. The outcome follows from the edges that took the header and the last word,
    // relative to edge e that took the write:
    //   last word taken at e + 1 or earlier  the slot ends empty (written before the command, or its
    //                                        last word shares cycle e with the command)
    //   header taken at e or earlier         the slot ends empty (the message was in progress)
    //   header taken at e + 1                either outcome (the header shares cycle e with the command,
    //                                        and whether the message was then in progress is left open)
    //   header taken at e + 2 or later       the message is kept (written wholly after the command)
    // No case leaves a KEY_STATUS record.
    task zeroize_race(int curve, int offer[$], string what, output int last_edge);
      bit [63:0] words[$];
      bit lasts[$];
      int taken[$];
      int slot_field;
      int write_edge;
      int header;
      int last;
      bit done;
      bit [31:0] valid;
      bit [31:0] status;
      string key_hex = isk_model_gen_key(curve, KeyRandom);
      string outcome;
      int want;
      longint start;
      isk_job job;
      load_key(7, isk_model_gen_key(curve, KeyRandom));
      settle_key_store(what);
      env.keys.build(6, key_hex, MsgGood, words, lasts, slot_field);
      env.leaks.add_key(key_hex);
      drive_zeroize_race(words, lasts, offer, taken, write_edge, done);
      isk_model_key_clear();
      last_edge = 1 << 30;
      if (!done) begin
        fail($sformatf("%s: %0d of %0d words taken, write taken at %0d", what, taken.size(), words.size(),
                       write_edge));
        return;
      end
      header = taken[0] - write_edge;
      last = taken[$] - write_edge;
      last_edge = last;
      wait_walker(what);

      // Give a commit that follows the last word time to set the valid bit
      start = env.cycle();
      do env.axil.read(RegKeyValid, valid); while (!valid[6] && env.cycle() - start < 400);
      env.axil.read(RegKeyStatus, status);
      if (last <= 1) want = 0;
      else if (header <= 0) want = 0;
      else if (header == 1) want = -1;
      else want = 1;
      outcome = "either";
      if (want == 0) outcome = "empty";
      if (want == 1) outcome = "kept";
      $display("  %s: write at e = %0d, header at e + %0d, last word at e + %0d; slot 6 valid %0d, expected %s",
               what, write_edge, header, last, valid[6], outcome);
      if (valid[6] && want == 0) fail($sformatf("%s: slot 6 valid after ZEROIZE, expected empty", what));
      if (!valid[6] && want == 1)
        fail($sformatf("%s: message begun after ZEROIZE lost, slot 6 empty", what));
      if ((valid & ~32'h40) != 0) fail($sformatf("%s: KEY_VALID %h after ZEROIZE", what, valid));
      if ((status & 32'h00FF_FF73) != 0)
        fail($sformatf("%s: KEY_STATUS %h, expected no record and BUSY clear", what, status));

      // Tell the model what the slot holds, and let a SIGN show it
      if (valid[6] && want != 0) void'(isk_model_key_set(6, key_hex));
      job = keyed_job(curve, OpSign, 0, 6, GenValid, 20);
      run_single(0, job);
      expect_status(job, valid[6] && want != 0 ? StOk : StKeyEmpty, $sformatf("%s, SIGN with slot 6", what));
    endtask

    // Command writes of KEY_CTRL read at the first and second edge, then ZEROIZE against s_key messages
    // that end or begin around it
    task test_key_zeroize_race();
      int curve = named("secp160r1");
      int last_edge;
      int hits = 0;
      int offer[$];
      require_full();
      env.setup_ring(0, 16, 0, 1, 16);
      env.load_curve(0, 0, curve);
      wait_walker("after reset");

      $display("KEY_CTRL.CLEAR after a dropped message, KEY_STATUS read at the first and second edge");
      for (int edge_after = 1; edge_after <= 2; edge_after++) begin
        int slot_field;
        bit [31:0] old_value;
        env.load_key(4, isk_model_gen_key(curve, KeyRandom), MsgSlot, slot_field);
        repeat (8) @(posedge axi_vif.clk);
        expect_key_status(1, MsgSlot, 1, slot_field, "KEY_STATUS after a dropped message");
        old_value = {8'd0, 8'(slot_field), 8'd1, 1'b0, 3'(MsgSlot), 4'b0010};
        expect_after_write("KEY_CTRL.CLEAR, KEY_STATUS", RegKeyCtrl, 32'h2, RegKeyStatus, edge_after,
                           edge_after == 1 ? old_value : 32'h0, 32'h00FF_FF72);
      end

      $display("KEY_CTRL.ZEROIZE with keys loaded, KEY_VALID and KEY_STATUS read at the first and second edge");
      for (int edge_after = 1; edge_after <= 2; edge_after++) begin
        bit [31:0] old_value;
        for (int slot = 0; slot < 4; slot++) load_key(slot, isk_model_gen_key(curve, KeyRandom));
        settle_key_store("keys loaded before ZEROIZE");
        old_value = 32'(isk_model_key_valid_mask());
        expect_after_write("KEY_CTRL.ZEROIZE, KEY_VALID", RegKeyCtrl, 32'h1, RegKeyValid, edge_after,
                           edge_after == 1 ? old_value : 32'h0, 32'hFFFF_FFFF);
        isk_model_key_clear();
        wait_walker("after ZEROIZE");
        expect_after_write("KEY_CTRL.ZEROIZE, KEY_STATUS.BUSY", RegKeyCtrl, 32'h1, RegKeyStatus, edge_after,
                           edge_after == 1 ? 32'h0 : 32'h1, 32'h1);
        wait_walker("after ZEROIZE");
      end

      $display("ZEROIZE at edge e, a three-word key for slot 6 offered from cycle e + k");
      for (int k = -1; k <= 2; k++) begin
        offer.delete();
        for (int i = 0; i < 4; i++) offer.push_back(k + i);
        zeroize_race(curve, offer, $sformatf("header offered from cycle e + %0d", k), last_edge);
      end

      $display("ZEROIZE at edge e, the last word of a three-word key for slot 6 aimed at edge e + d");
      for (int d = -4; d <= 2; d++) begin
        offer = '{-40, -39, -38, d - 1};
        zeroize_race(curve, offer, $sformatf("last word aimed at edge e + %0d", d), last_edge);
        if (last_edge == d) hits++;
        else if (d <= 0) fail($sformatf("last word aimed at edge e + %0d taken at e + %0d", d, last_edge));
      end
      $display("%0d of 7 last words taken at the edge aimed at", hits);
    endtask

    function longint cycle_budget(string name);
      case (name)
        "key_slots", "key_zeroize", "key_reset", "key_errors", "key_zeroize_race": return 20_000_000;
        "rng_pause", "rng_abort", "keyed_random", "pmul_even": return 40_000_000;
        "keyed": return 400_000_000;
        "sign_redraw", "blind_even", "keyed_operands", "ecdh_even_order", "kill_entropy": return 20_000_000;
        "keyed_composite": return 40_000_000;
        "ct", "ct_modexp": return 64'd1_000_000_000_000;
        default: return super.cycle_budget(name);
      endcase
    endfunction

    task run(string name);
      case (name)
        "key_slots": test_key_slots();
        "key_zeroize": test_key_zeroize();
        "key_reset": test_key_reset();
        "key_errors": test_key_errors();
        "key_zeroize_race": test_key_zeroize_race();
        "rng_pause": test_rng_pause();
        "rng_abort": test_rng_abort();
        "pmul_even": test_pmul_even();
        "keyed": test_keyed();
        "keyed_random": test_keyed_random();
        "sign_redraw": test_sign_redraw();
        "blind_even": test_blind_even();
        "keyed_operands": test_keyed_operands();
        "ecdh_even_order": test_ecdh_even_order();
        "kill_entropy": test_kill_entropy();
        "keyed_composite": test_keyed_composite();
        "ct": test_ct();
        "ct_modexp": test_ct_modexp();
        default: super.run(name);
      endcase
    endtask
  endclass
endpackage
