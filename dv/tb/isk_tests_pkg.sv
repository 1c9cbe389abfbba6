// Top-level tests
package isk_tests_pkg;
  import isk_model_pkg::*;
  import isk_tb_pkg::*;

  class isk_tests;
    isk_env env;
    virtual isk_axi_if axi_vif;
    virtual isk_axil_if axil_vif;
    int secp256k1;
    int p256;
    int lane_probe_cycles;

    // Share of a split test to run, or every share when negative
    int part = -1;

    // Widest curve a run takes; wider ones are left to the long runs
    int max_bits = 1024;

    function new(isk_env env);
      this.env = env;
      void'($value$plusargs("PART=%d", part));
      void'($value$plusargs("MAX_BITS=%d", max_bits));
      axi_vif = env.axi_vif;
      axil_vif = env.axil_vif;
      secp256k1 = isk_model_curve_named(isk_model_curve_index("secp256k1"));
      p256 = isk_model_curve_named(isk_model_curve_index("prime256v1"));
    endfunction

    function int named(string name);
      int idx = isk_model_curve_index(name);
      if (idx < 0) begin
        fail($sformatf("OpenSSL has no curve %s", name));
        return secp256k1;
      end
      return isk_model_curve_named(idx);
    endfunction

    // Hold reset for some cycles and release it on a clock edge
    task reset(int cycles = 8);
      axi_vif.rst_n <= 0;
      env.axil.idle();
      repeat (cycles) @(posedge axi_vif.clk);
      axi_vif.rst_n <= 1;
      env.forget();
    endtask

    // Access a register in the first cycle after reset
    task first_cycle_access();
      bit [31:0] data;
      axi_vif.rst_n <= 0;
      axil_vif.arvalid <= 0;
      axil_vif.awvalid <= 0;
      axil_vif.wvalid <= 0;
      repeat (4) @(posedge axi_vif.clk);
      axi_vif.rst_n <= 1;
      axil_vif.araddr <= RegId;
      axil_vif.arvalid <= 1;
      @(posedge axi_vif.clk);

      // Take the address at the edge that samples rst_n high or at the next one
      if (!axil_vif.arready) begin
        @(posedge axi_vif.clk);
        if (!axil_vif.arready) fail("read address not accepted in the first cycle after reset");
      end
      while (!axil_vif.arready) @(posedge axi_vif.clk);
      axil_vif.arvalid <= 0;
      axil_vif.rready  <= 1;
      do @(posedge axi_vif.clk); while (!axil_vif.rvalid);
      data = axil_vif.rdata;
      axil_vif.rready <= 0;
      if (data != IdValue) fail($sformatf("ID read %h in the first access after reset", data));
      env.forget();

      // Repeat with a write in the first cycle
      axi_vif.rst_n <= 0;
      repeat (4) @(posedge axi_vif.clk);
      axi_vif.rst_n <= 1;
      axil_vif.awaddr <= RingBase + RingIrqEn;
      axil_vif.awvalid <= 1;
      axil_vif.wdata <= 32'h3;
      axil_vif.wstrb <= 4'hF;
      axil_vif.wvalid <= 1;
      @(posedge axi_vif.clk);
      if (!axil_vif.awready || !axil_vif.wready) begin
        if (axil_vif.awready) axil_vif.awvalid <= 0;
        if (axil_vif.wready) axil_vif.wvalid <= 0;
        @(posedge axi_vif.clk);
        if (!(axil_vif.awready || !axil_vif.awvalid) || !(axil_vif.wready || !axil_vif.wvalid))
          fail("write not accepted in the first cycle after reset");
      end
      while (axil_vif.awvalid || axil_vif.wvalid) begin
        if (axil_vif.awready) axil_vif.awvalid <= 0;
        if (axil_vif.wready) axil_vif.wvalid <= 0;
        @(posedge axi_vif.clk);
      end
      axil_vif.bready <= 1;
      do @(posedge axi_vif.clk); while (!axil_vif.bvalid);
      axil_vif.bready <= 0;
      env.axil.expect_reg(RingBase + RingIrqEn, 32'h3, "IRQ_EN written in the first cycle");
    endtask

    // Ring 0's IRQ_EN holds 3 after first_cycle_access, which writes it
    task check_reset_values(bit irq_enable_written = 0);
      env.axil.expect_reg(RegId, IdValue, "ID");
      env.axil.expect_reg(RegVersion, VersionValue, "VERSION");
      env.axil.expect_reg(RegBuild, BuildValue | 32'(full_build), "BUILD");
      env.axil.expect_reg(RegCtxState, 0, "CTX_STATE");
      env.axil.expect_reg(RegCtxBusy, 0, "CTX_BUSY");
      env.axil.expect_reg(RegCtxRefused, 0, "CTX_REFUSED");
      env.axil.expect_reg(RegIrqStatus, 0, "IRQ_STATUS");
      env.axil.expect_reg(RegLongLimit, LongLimitReset, "LONG_LIMIT");
      env.axil.expect_reg(RegLongUsed, 0, "LONG_USED");
      for (int r = 0; r < Rings; r++)
        for (int offset = 0; offset < 'h40; offset += 4) begin
          bit [11:0] addr = RingBase + RingStride * r + offset;
          bit [31:0] value = offset == RingSize ? 2 : offset == RingCoal ? 1 : 0;
          if (irq_enable_written && r == 0 && offset == RingIrqEn) value = 3;
          env.axil.expect_reg(addr, value, $sformatf("ring %0d register %02h", r, offset));
        end
      if (axi_vif.irq != 0) fail($sformatf("irq %h after reset", axi_vif.irq));
    endtask

    // Register reset values
    task test_reg_reset();
      $display("checking reset values");
      check_reset_values();
      $display("checking reserved and unmapped offsets");
      env.axil.expect_reg(12'h00C, 0, "unmapped offset");
      env.axil.expect_reg(RegCoalTick, 449, "COAL_TICK");
      for (int addr = 'h24; addr < 'h100; addr += 4)
        if (addr != RegCoalTick && addr != RegLongLimit) env.axil.expect_reg(12'(addr), 0, "reserved offset");
      for (int addr = 'h300; addr < 'h1000; addr += 'h44)
        env.axil.expect_reg(12'(addr), 0, "unmapped offset");
      env.axil.write(12'hFFC, 32'hFFFF_FFFF);
      env.axil.expect_reg(12'hFFC, 0, "unmapped offset after a write");
    endtask

    // Register access rules
    task test_reg_access();
      isk_ring ring = env.rings[3];
      $display("checking base registers and strobes");
      env.axil.write(ring.reg_addr(RingSqBaseLo), 32'hFFFF_FFFF);
      env.axil.expect_reg(ring.reg_addr(RingSqBaseLo), 32'hFFFF_FFC0, "SQ_BASE_LO low bits");
      env.axil.write(ring.reg_addr(RingCqBaseLo), 32'hFFFF_FFFF);
      env.axil.expect_reg(ring.reg_addr(RingCqBaseLo), 32'hFFFF_FFF0, "CQ_BASE_LO low bits");
      env.axil.write(ring.reg_addr(RingSqBaseHi), 32'h1234_5678);
      env.axil.write(ring.reg_addr(RingSqBaseHi), 32'hAB00_0000, 4'b1000);
      env.axil.expect_reg(ring.reg_addr(RingSqBaseHi), 32'hAB34_5678, "SQ_BASE_HI byte strobe");
      env.axil.write(ring.reg_addr(RingCqBaseHi), 32'h0000_00CD, 4'b0001);
      env.axil.expect_reg(ring.reg_addr(RingCqBaseHi), 32'h0000_00CD, "CQ_BASE_HI byte strobe");

      $display("checking SIZE clamping");
      env.axil.write(ring.reg_addr(RingSize), 1);
      env.axil.expect_reg(ring.reg_addr(RingSize), 2, "SIZE below 2");
      env.axil.write(ring.reg_addr(RingSize), 5000);
      env.axil.expect_reg(ring.reg_addr(RingSize), 4096, "SIZE above 4096", 32'h1FFF);
      env.axil.write(ring.reg_addr(RingSize), 100);
      env.axil.expect_reg(ring.reg_addr(RingSize), 100, "SIZE 100", 32'h1FFF);

      $display("checking CTRL, IRQ_EN and read-only registers");
      env.axil.write(ring.reg_addr(RingCtrl), 32'h0000_5330);
      env.axil.expect_reg(ring.reg_addr(RingCtrl), 32'h0000_5330, "CTRL level, long, weight, limit",
                          32'h0000_FF33);
      env.axil.write(ring.reg_addr(RingCtrl), 32'h0000_5310);
      env.axil.expect_reg(ring.reg_addr(RingCtrl), 32'h0000_5310, "CTRL long cleared", 32'h0000_FF33);
      env.axil.write(ring.reg_addr(RingCtrl), 32'h0000_0002);
      env.axil.expect_reg(ring.reg_addr(RingCtrl), 0, "CTRL after ABORT of an idle ring", 32'h3);
      env.axil.write(ring.reg_addr(RingIrqEn), 32'h3);
      env.axil.expect_reg(ring.reg_addr(RingIrqEn), 32'h3, "IRQ_EN");
      env.axil.write(ring.reg_addr(RingFetch), 32'h5);
      env.axil.expect_reg(ring.reg_addr(RingFetch), 0, "FETCH is read-only");
      env.axil.write(ring.reg_addr(RingComp), 32'h5);
      env.axil.expect_reg(ring.reg_addr(RingComp), 0, "COMP is read-only");
      env.axil.write(RegId, 0);
      env.axil.expect_reg(RegId, IdValue, "ID is read-only");
      env.axil.write(RegCtxInval, 32'hFFFF);
      env.axil.expect_reg(RegCtxRefused, 0, "CTX_REFUSED after invalidating idle contexts");
      env.axil.write(ring.reg_addr(RingProd), 32'h0000_1003);
      env.axil.expect_reg(ring.reg_addr(RingProd), 32'h0000_1003, "PROD");
      env.axil.write(ring.reg_addr(RingSize), 64);
      env.axil.expect_reg(ring.reg_addr(RingProd), 0, "PROD after a SIZE write");

      $display("checking LONG_LIMIT and LONG_USED");
      env.axil.write(RegLongLimit, 0);
      env.axil.expect_reg(RegLongLimit, 1, "LONG_LIMIT written with 0");
      env.axil.write(RegLongLimit, 32'hFFFF_FFF7);
      env.axil.expect_reg(RegLongLimit, 7, "LONG_LIMIT written with 7 and upper bits set");
      env.axil.write(RegLongLimit, 32'h0000_000F, 4'b1110);
      env.axil.expect_reg(RegLongLimit, 7, "LONG_LIMIT written without its byte strobe");
      env.axil.write(RegLongLimit, 32'h0000_001F);
      env.axil.expect_reg(RegLongLimit, 15, "LONG_LIMIT written with 15");
      env.axil.write(RegLongUsed, 32'h0000_0005);
      env.axil.expect_reg(RegLongUsed, 0, "LONG_USED is read-only");
      env.axil.write(RegLongLimit, LongLimitReset);

      $display("checking that a running ring keeps its bases");
      env.setup_ring(2, 8);
      env.axil.write(env.rings[2].reg_addr(RingSqBaseLo), 32'h0000_1000);
      env.axil.expect_reg(env.rings[2].reg_addr(RingSqBaseLo), env.rings[2].sq_base[31:0],
                          "SQ_BASE_LO written while running");
      env.axil.write(env.rings[2].reg_addr(RingSize), 4);
      env.axil.expect_reg(env.rings[2].reg_addr(RingSize), 8, "SIZE written while running",
                          32'h1FFF);

      $display("checking the first cycle after reset");
      first_cycle_access();
    endtask

    task test_reset_first_cycle();
      first_cycle_access();
      reset();
      check_reset_values();
    endtask

    // Read CTX_STATE of one context
    task expect_ctx_state(int ctx, int state, string what);
      bit [31:0] value;
      env.axil.read(RegCtxState, value);
      if (value[2*ctx+:2] != state)
        fail($sformatf("%s: context %0d state %0d, expected %0d", what, ctx, value[2*ctx+:2], state
             ));
    endtask

    // A valid verify and a key check on a loaded context
    task use_context(int r, int ctx, int handle, int count = 1);
      isk_job q[$];
      for (int i = 0; i < count; i++)
        q.push_back(env.make_job(handle, OpVerify, ctx, 0, GenValid, 32));
      q.push_back(env.make_job(handle, OpKeyCheck, ctx));
      env.submit(r, q);
      env.drain(1 << r);
    endtask

    // CTX_LOAD of every named prime curve
    task test_ctx_load();
      int count = isk_model_curve_count();
      env.setup_ring(0, 16);
      for (int i = 0; i < 2; i++) begin
        int handle = i == 0 ? secp256k1 : p256;
        if (part > 0) break;
        $display("loading %s", i == 0 ? "secp256k1" : "prime256v1");
        env.load_curve(0, i, handle);
        expect_ctx_state(i, 2, "after CTX_LOAD");
        use_context(0, i, handle);
      end
      for (int idx = 0; idx < count; idx++) begin
        int handle;
        int ctx = 2 + idx % 14;
        if (part >= 0 && idx % 4 != part) continue;
        handle = isk_model_curve_named(idx);
        if (isk_model_curve_bits(handle, 0) > max_bits) begin
          $display("skipping %s (%0d bits) above MAX_BITS", isk_model_curve_name(idx),
                   isk_model_curve_bits(handle, 0));
          continue;
        end
        $display("loading %s into context %0d (%0d bits)", isk_model_curve_name(idx), ctx,
                 isk_model_curve_bits(handle, 0));
        env.load_curve(0, ctx, handle);
        expect_ctx_state(ctx, 2, isk_model_curve_name(idx));
        use_context(0, ctx, handle);
      end
      if (part > 0) return;
      $display("loading rejected parameters");
      begin
        isk_job q[$];
        string generator;
        isk_job job = env.make_job(p256, OpCtxLoad, 4);
        job.operand[3] = "02";
        q.push_back(job);
        job = env.make_job(p256, OpCtxLoad, 5);
        generator = job.operand[2];
        generator.putc(generator.len() - 1, generator.getc(generator.len() - 1) == "0" ? "1" : "0");
        job.operand[2] = generator;
        q.push_back(job);
        q.push_back(env.make_job(p256, OpVerify, 4));
        q.push_back(env.make_job(p256, OpVerify, 5));
        env.submit(0, q);
        env.drain(1);
        expect_ctx_state(4, 0, "after a rejected CTX_LOAD");
      end
    endtask

    // Every verify class on a set of curves and digest lengths
    task test_verify();
      string curves[$] = '{
          "secp256k1",
          "prime256v1",
          "secp160r1",
          "secp521r1",
          "secp384r1",
          "brainpoolP320r1"
      };
      int kinds[$] = '{
          GenValid,
          GenRZero,
          GenSZero,
          GenREqN,
          GenSGeN,
          GenFlipSig,
          GenFlipDigest,
          GenOffCurve,
          GenQRange,
          GenForgedR,
          GenForgedPN,
          GenInfinity,
          GenPEqQ,
          GenQEqG,
          GenQNegG,
          GenPadded,
          GenXGeN,
          GenWide
      };
      int lengths[$] = '{20, 32, 48, 64, 65, 66, 80};
      env.setup_ring(1, 64, 1, 2, 16);
      foreach (curves[c]) begin
        int handle;
        int bits;
        isk_job q[$];
        if (part >= 0 && c != part) continue;
        handle = named(curves[c]);
        bits   = isk_model_curve_bits(handle, 0);
        if (bits > max_bits) begin
          $display("skipping %s (%0d bits) above MAX_BITS", curves[c], bits);
          continue;
        end
        $display("verifying on %s", curves[c]);
        env.load_curve(1, c, handle);

        // Keep few wide verifies in flight, so that each completes within the hang limit
        if (bits > 400) begin
          env.set_ctrl(1, 1, 1, 2, 2);
          env.hang_cycles = 4000000;
          lengths = '{64, 65, 66};
        end
        foreach (kinds[k])
        q.push_back(env.make_job(
                    handle, OpVerify, c, 0, kinds[k], lengths[$urandom_range(lengths.size()-1)]));
        if (bits <= 400) begin
          foreach (lengths[l])
          q.push_back(env.make_job(handle, OpVerify, c, 0, GenValid, lengths[l]));
          foreach (lengths[l])
          q.push_back(env.make_job(handle, OpVerify, c, 0, GenFlipDigest, lengths[l]));
        end
        q.push_back(env.make_job(handle, OpKeyCheck, c, 0, GenOffCurve));
        q.push_back(env.make_job(handle, OpKeyCheck, c, 0, GenQRange));
        env.submit(1, q);
        env.drain(1 << 1);
      end
    endtask

    // Ordering across two rings at both levels
    task test_ring_order();
      isk_job q[$];
      env.setup_ring(0, 8, 0, 3, 4);
      env.setup_ring(5, 32, 1, 1, 16);
      env.setup_ring(6, 16, 0, 2, 8);
      env.load_curve(0, 0, secp256k1);
      env.load_curve(5, 1, p256);
      $display("queuing verifies on three rings");
      for (int round = 0; round < 2; round++) begin
        fork
          begin
            isk_job a[$];
            for (int i = 0; i < 12; i++)
            a.push_back(env.make_job(secp256k1, OpVerify, 0, 0, i % 5 == 0 ? GenFlipSig : GenValid
                        ));
            env.submit(0, a);
          end
          begin
            isk_job b[$];
            for (int i = 0; i < 20; i++) b.push_back(env.make_job(p256, OpVerify, 1, 0, GenValid));
            env.submit(5, b);
          end
          begin
            isk_job c[$];
            for (int i = 0; i < 10; i++) c.push_back(env.make_job(p256, OpFmul, 1, i & 1));
            env.submit(6, c);
          end
        join
        env.drain();
      end
      check_level_priority();
      check_weights();
    endtask

    // Fill every job slot from one ring, so that later backlogs meet at the arbiter
    task fill_slots(int r);
      isk_job q[$];
      bit [31:0] fetch;
      longint start;
      env.setup_ring(r, 16, 0, 1, 16);
      for (int i = 0; i < 16; i++) q.push_back(env.make_job(secp256k1, OpFinv, 0));
      env.submit(r, q);
      start = env.cycle();
      do
        env.axil.read(env.rings[r].reg_addr(RingFetch), fetch);
      while (fetch[12:0] != env.rings[r].prod && env.cycle() - start < env.hang_cycles);
      if (fetch[12:0] != env.rings[r].prod) begin
        fail($sformatf("hang: ring %0d FETCH %h, PROD %h", r, fetch[12:0], env.rings[r].prod));
        env.stop_after_hang();
      end
    endtask

    // Descriptor fetches per ring, in the order the reads were issued
    function void fetch_order(int watched[$], ref int order[$]);
      order.delete();
      foreach (env.slave.read_log_addr[i])
      foreach (watched[w]) begin
        isk_ring ring = env.rings[watched[w]];
        bit [63:0] lo = env.slave.read_log_addr[i];
        bit [63:0] hi = lo + env.slave.read_log_len[i];
        if (lo < ring.sq_base + 64 * ring.size && ring.sq_base < hi) begin
          for (bit [63:0] slot = lo - (lo - ring.sq_base) % 64; slot < hi; slot += 64)
          order.push_back(watched[w]);
        end
      end
    endfunction

    // A high ring with a backlog takes every fetch before a low ring gets one
    task check_level_priority();
      isk_job high[$];
      isk_job low[$];
      int order[$];
      int high_seen = 0;
      $display("checking strict level priority");
      env.drain();
      env.setup_ring(2, 16, 1, 1, 16, 0);
      env.setup_ring(3, 16, 0, 1, 16, 0);
      for (int i = 0; i < 12; i++) high.push_back(env.make_job(secp256k1, OpFmul, 0));
      for (int i = 0; i < 12; i++) low.push_back(env.make_job(secp256k1, OpFmul, 0));
      fill_slots(4);
      env.submit(2, high);
      env.submit(3, low);
      env.slave.read_log_addr.delete();
      env.slave.read_log_len.delete();
      env.slave.log_reads = 1;
      env.set_ctrl(2, 1, 1, 1, 16);
      env.set_ctrl(3, 1, 0, 1, 16);
      env.drain();
      env.slave.log_reads = 0;
      fetch_order('{2, 3}, order);
      foreach (order[i])
        if (order[i] == 2) high_seen++;
        else if (high_seen < high.size()) begin
          fail($sformatf(
               "low ring 3 fetched with %0d of %0d high-ring descriptors still queued",
               high.size() - high_seen,
               high.size()
               ));
          break;
        end
      if (order.size() < high.size() + low.size())
        fail($sformatf(
             "%0d descriptor fetches seen for %0d descriptors",
             order.size(),
             high.size() + low.size()
             ));
    endtask

    // Two rings of one level with weights 3 and 1 share fetches about 3 to 1
    task check_weights();
      isk_job heavy[$];
      isk_job light[$];
      int order[$];
      int heavy_count = 0;
      int light_count = 0;
      int window = 0;
      real share;
      $display("checking weighted round-robin");
      env.setup_ring(5, 64, 1, 3, 16, 0);
      env.setup_ring(6, 64, 1, 1, 16, 0);
      for (int i = 0; i < 40; i++) heavy.push_back(env.make_job(secp256k1, OpFmul, 0));
      for (int i = 0; i < 40; i++) light.push_back(env.make_job(secp256k1, OpFmul, 0));
      fill_slots(4);
      env.submit(5, heavy);
      env.submit(6, light);
      env.slave.read_log_addr.delete();
      env.slave.read_log_len.delete();
      env.slave.log_reads = 1;
      env.set_ctrl(5, 1, 1, 3, 16);
      env.set_ctrl(6, 1, 1, 1, 16);
      env.drain();
      env.slave.log_reads = 0;
      fetch_order('{5, 6}, order);

      // Count while both rings still had a backlog
      foreach (order[i]) begin
        if (heavy_count == heavy.size() || light_count == light.size()) break;
        if (order[i] == 5) heavy_count++;
        else light_count++;
      end
      window = heavy_count + light_count;
      share  = window > 0 ? real'(heavy_count) / window : 0.0;
      $display("  weight 3 ring took %0d and weight 1 ring %0d of %0d contended fetches",
               heavy_count, light_count, window);
      if (window < 20 || share < 0.65 || share > 0.85)
        fail($sformatf(
             "weight 3 ring share %0.2f of %0d fetches, expected 0.65 to 0.85", share, window));
    endtask

    // CTX_INVAL of a busy context is refused, of an idle one taken
    task test_ctx_inval();
      isk_job q[$];
      bit [31:0] busy_before;
      bit [31:0] busy_after;
      bit [31:0] refused;
      longint start;
      env.setup_ring(0, 16, 0, 1, 16);
      env.load_curve(0, 2, secp256k1);
      env.load_curve(0, 3, p256);
      $display("invalidating context 2 while verifies run on it, and idle context 3");
      for (int i = 0; i < 4; i++) q.push_back(env.make_job(secp256k1, OpVerify, 2));
      env.submit(0, q);
      start = env.cycle();
      do
        env.axil.read(RegCtxBusy, busy_before);
      while (!busy_before[2] && env.cycle() - start < 20000);
      if (!busy_before[2]) fail("CTX_BUSY bit 2 never set with verifies queued on context 2");
      env.axil.write(RegCtxInval, 32'h0000_000C);
      env.axil.read(RegCtxRefused, refused);
      env.axil.read(RegCtxBusy, busy_after);
      if (!busy_after[2]) fail("context 2 went idle during the check; lengthen the jobs");
      if (refused[15:0] != 16'h0004)
        fail($sformatf(
             "CTX_REFUSED %h after invalidating busy context 2 and idle context 3", refused));
      expect_ctx_state(2, 2, "busy context after a refused CTX_INVAL");
      expect_ctx_state(3, 0, "idle context after CTX_INVAL");
      env.ctx_handle[3] = -1;
      env.drain(1);

      $display("invalidating context 2 once idle");
      env.axil.write(RegCtxInval, 32'h0000_0004);
      env.axil.expect_reg(RegCtxRefused, 0, "CTX_REFUSED after invalidating idle context 2");
      expect_ctx_state(2, 0, "context after CTX_INVAL");
      env.ctx_handle[2] = -1;
      q.delete();
      q.push_back(env.make_job(secp256k1, OpVerify, 2));
      q.push_back(env.make_job(p256, OpVerify, 3));
      env.submit(0, q);
      env.drain(1);
    endtask

    // CTX_LOAD fence on one ring
    task test_ctx_fence();
      isk_job q[$];
      env.setup_ring(2, 64, 0, 1, 16);
      env.load_curve(2, 3, secp256k1);
      $display("16 verifies, a reload with P-256, then verifies on the new curve");
      for (int i = 0; i < 16; i++) q.push_back(env.make_job(secp256k1, OpVerify, 3));
      q.push_back(env.make_job(p256, OpCtxLoad, 3));
      q.push_back(env.make_job(p256, OpVerify, 3));
      for (int i = 0; i < 8; i++) q.push_back(env.make_job(p256, OpVerify, 3));
      q.push_back(env.make_job(secp256k1, OpCtxLoad, 3));
      q.push_back(env.make_job(secp256k1, OpVerify, 3));
      q.push_back(env.make_job(secp256k1, OpCtxLoad, 7));
      q.push_back(env.make_job(secp256k1, OpVerify, 7));
      env.submit(2, q);
      env.drain(1 << 2);
    endtask

    // Context reload from one ring under traffic on another
    task test_ctx_reload_traffic();
      isk_job q[$];
      isk_job load;
      int old_handle;
      int new_handle;
      bit [31:0] state;
      env.setup_ring(0, 64, 0, 1, 16);
      env.setup_ring(1, 8, 1, 1, 4);
      env.load_curve(0, 5, secp256k1);
      old_handle = env.ctx_handle[5];
      for (int round = 0; round < 3; round++) begin
        int target = round % 2 ? secp256k1 : p256;
        $display("reload round %0d", round);
        env.rings[0].phase = 0;
        q.delete();
        for (int i = 0; i < 24; i++) begin
          isk_job job = env.make_job(round % 2 ? p256 : secp256k1, i % 3 ? OpVerify : OpFmul, 5);
          env.predict(job);
          env.predict_also(job, target);
          env.predict_also(job, -1);
          q.push_back(job);
        end
        load = env.make_job(target, OpCtxLoad, 5);
        env.predict(load);
        new_handle = load.load_handle;
        load.allowed |= 32'(1) << StCtxBusy;
        fork
          env.submit(0, q);
          begin
            isk_job l[$];
            repeat ($urandom_range(200, 3000)) @(posedge axi_vif.clk);
            l.push_back(load);
            env.submit(1, l);
          end
        join
        env.drain(2'b11);

        // Check the context against the load outcome
        env.axil.read(RegCtxState, state);
        begin
          bytes_t rec = env.mem.read(
              env.rings[1].cq_base + 16 * ((env.rings[1].comp[11:0] + env.rings[1].size - 1) % env.rings[1].size),
              16
          );
          if (rec[8] == StCtxBusy) begin
            $display("  reload refused with CTX_BUSY");
            env.ctx_handle[5] = old_handle;
            if (state[11:10] != 2) fail("context not VALID after a refused reload");
          end else begin
            $display("  reload status %0d", rec[8]);
            env.ctx_handle[5] = rec[8] == StOk ? new_handle : -1;
            old_handle = env.ctx_handle[5];
          end
        end
        if (env.ctx_handle[5] < 0) begin
          env.load_curve(1, 5, target);
          old_handle = env.ctx_handle[5];
        end
        use_context(0, 5, env.ctx_handle[5]);
      end
    endtask

    // Abort in mid-job, then traffic on another ring
    task test_abort();
      isk_job q[$];
      isk_job held[$];
      bit [31:0] value;
      int curve = named(max_bits >= 521 ? "secp521r1" : "secp256k1");
      env.setup_ring(0, 32, 0, 1, 4);
      env.setup_ring(1, 16, 0, 1, 2);
      if (max_bits >= 521) env.hang_cycles = 4000000;
      env.load_curve(0, 0, curve);
      $display("aborting ring 0 with verifies running");
      for (int i = 0; i < 8; i++) begin
        isk_job job = env.make_job(curve, OpVerify, 0);
        env.predict(job);
        job.allowed |= 32'(1) << StAborted;
        q.push_back(job);
      end
      env.submit(0, q);
      repeat (3000) @(posedge axi_vif.clk);
      abort_ring(0, held);
      env.drain(1);
      env.axil.expect_reg(env.rings[0].reg_addr(RingCtrl), 0, "ENABLE after abort", 32'h1);
      env.axil.expect_reg(env.rings[0].reg_addr(RingStatus), 0, "STATUS after abort", 32'h1F03);

      $display("traffic on ring 1");
      use_context(1, 0, curve, 1);
      $display("re-enabling ring 0 with %0d jobs not yet accepted", held.size());
      restore(0, held);
      env.set_ctrl(0, 1, 0, 1, 4);
      env.drain(1);
      use_context(0, 0, curve, 1);
      env.axil.read(RegCtxBusy, value);
      if (value != 0) fail($sformatf("CTX_BUSY %h with nothing running", value));
    endtask

    // Abort ring r and hold back the jobs it had not accepted
    task abort_ring(int r, ref isk_job held[$]);
      bit [31:0] fetch;
      isk_ring ring = env.rings[r];
      env.axil.write(ring.reg_addr(RingCtrl), 32'h2);
      env.axil.read(ring.reg_addr(RingFetch), fetch);
      $display("  ring %0d FETCH %h at the abort", r, fetch[12:0]);
      held.delete();
      foreach (ring.pending[i])
        if (ring.pending[i].index == fetch[12:0]) begin
          while (ring.pending.size() > i) held.push_front(ring.pending.pop_back());
          break;
        end
      foreach (held[i]) held[i].allowed &= ~(32'(1) << StAborted);
      ring.abort_tail = 1;
    endtask

    // Put held jobs back after the aborted ones have drained
    function void restore(int r, isk_job held[$]);
      foreach (held[i]) env.rings[r].pending.push_back(held[i]);
      env.rings[r].abort_tail = 0;
    endfunction

    // Abort while a descriptor read is held in the memory model
    task test_abort_desc_read();
      isk_job q[$];
      isk_job held[$];
      env.setup_ring(0, 8);
      env.setup_ring(3, 8);
      env.load_curve(3, 0, secp256k1);
      env.set_ctrl(0, 0);
      $display("holding the descriptor read of ring 0");
      env.mem.add_hold(env.rings[0].sq_base, 64 * 8);
      for (int i = 0; i < 3; i++) begin
        isk_job job = env.make_job(secp256k1, OpVerify, 0);
        env.predict(job);
        job.allowed |= 32'(1) << StAborted;
        q.push_back(job);
      end
      env.submit(0, q);
      env.set_ctrl(0, 1);
      repeat (200) @(posedge axi_vif.clk);
      abort_ring(0, held);
      repeat (100) @(posedge axi_vif.clk);
      $display("releasing the held read");
      env.mem.release_holds();
      env.drain(1);
      env.axil.expect_reg(env.rings[0].reg_addr(RingCtrl), 0, "ENABLE after abort", 32'h1);
      $display("traffic on ring 3");
      use_context(3, 0, secp256k1, 4);
      restore(0, held);
      env.set_ctrl(0, 1);
      env.drain(1);
      use_context(0, 0, secp256k1, 1);
    endtask

    // Descriptor read error
    task test_desc_error();
      isk_job q[$];
      env.setup_ring(4, 8);
      env.load_curve(4, 1, p256);
      $display("descriptor read errors on entries 2 and 5");
      for (int i = 0; i < 7; i++) q.push_back(env.make_job(p256, OpVerify, 1));
      env.mem.add_error(env.rings[4].sq_base + 64 * ((env.rings[4].prod[11:0] + 2) % 8) + 8, 1,
                        RespSlverr, 1, 0);
      env.mem.add_error(env.rings[4].sq_base + 64 * ((env.rings[4].prod[11:0] + 5) % 8) + 40, 1,
                        RespDecerr, 1, 0);
      foreach (q[i]) env.predict(q[i]);
      q[2].allowed = 32'(1) << StDescError;
      q[5].allowed = 32'(1) << StDescError;
      q[2].check_untouched = 0;
      q[5].check_untouched = 0;
      env.submit(4, q);
      env.drain(1 << 4);
      env.mem.clear_errors();
      use_context(4, 1, p256, 2);
    endtask

    // Bus errors on an operand read, a result write and a record write
    task test_bus_error();
      isk_job q[$];
      isk_job job;
      bit [31:0] irq;
      bit [1:0] result_resps[2] = '{RespDecerr, RespSlverr};
      env.setup_ring(0, 16);
      env.load_curve(0, 2, secp256k1);
      $display("operand read error");
      q.push_back(env.make_job(secp256k1, OpVerify, 2));
      job = env.make_job(secp256k1, OpVerify, 2);
      q.push_back(job);
      q.push_back(env.make_job(secp256k1, OpVerify, 2));
      env.submit(0, q, 0);
      env.mem.add_error(job.operand_addr[1] + 3, 1, RespSlverr, 1, 0);
      job.allowed = 32'(1) << StBusError;
      env.axil.write(env.rings[0].reg_addr(RingProd), 32'(env.rings[0].prod));
      env.drain(1);
      env.mem.clear_errors();

      foreach (result_resps[r]) begin
        $display("result write error, response %0d", result_resps[r]);
        q.delete();
        job = env.make_job(secp256k1, OpPmul, 2);
        q.push_back(env.make_job(secp256k1, OpFmul, 2));
        q.push_back(job);
        q.push_back(env.make_job(secp256k1, OpPdbl, 2));
        env.submit(0, q, 0);
        env.mem.add_error(job.result_addr + 5, 1, result_resps[r], 0, 1);
        job.allowed = 32'(1) << StBusError;
        env.axil.write(env.rings[0].reg_addr(RingProd), 32'(env.rings[0].prod));
        env.drain(1);
        env.mem.clear_errors();
      end

      $display("completion record write error");
      q.delete();
      job = env.make_job(secp256k1, OpVerify, 2);
      job.skip_record = 1;
      q.push_back(job);
      q.push_back(env.make_job(secp256k1, OpVerify, 2));
      env.axil.write(env.rings[0].reg_addr(RingIrq), 32'h3);
      env.mem.add_error(env.rings[0].cq_base + 16 * env.rings[0].prod[11:0], 16, RespSlverr, 0, 1);
      env.submit(0, q);
      env.drain(1);
      env.mem.clear_errors();
      env.axil.read(env.rings[0].reg_addr(RingIrq), irq);
      if (!irq[1]) fail("CPL_ERR not set after a failed record write");
      if (!axi_vif.irq[0]) fail("irq[0] low with CPL_ERR set and enabled");
      env.axil.write(env.rings[0].reg_addr(RingIrq), 32'h3);
      env.axil.expect_reg(env.rings[0].reg_addr(RingIrq), 0, "IRQ after clearing", 32'h3);
      use_context(0, 2, secp256k1, 2);
    endtask

    // A killed CTX_LOAD, then a reload and a verify
    task test_ctx_load_killed();
      isk_job q[$];
      isk_job held[$];
      isk_job load;
      env.setup_ring(1, 16);
      $display("bus error on G during CTX_LOAD");
      load = env.make_job(p256, OpCtxLoad, 6);
      q.push_back(load);
      q.push_back(env.make_job(p256, OpVerify, 6));
      env.submit(1, q, 0);
      env.mem.add_error(load.operand_addr[2] + 7, 1, RespSlverr, 1, 0);
      load.allowed = 32'(1) << StBusError;
      env.ctx_handle[6] = -1;
      q[1].allowed = 0;
      env.predict(q[1]);
      env.axil.write(env.rings[1].reg_addr(RingProd), 32'(env.rings[1].prod));
      env.drain(1 << 1);
      env.mem.clear_errors();
      expect_ctx_state(6, 0, "after a CTX_LOAD killed by a bus error");
      env.load_curve(1, 6, p256);
      use_context(1, 6, p256);

      $display("abort during CTX_LOAD");
      q.delete();
      load = env.make_job(named("secp521r1"), OpCtxLoad, 6);
      env.predict(load);
      load.allowed |= 32'(1) << StAborted;
      q.push_back(load);
      env.submit(1, q);
      repeat ($urandom_range(20, 400)) @(posedge axi_vif.clk);
      abort_ring(1, held);
      env.drain(1 << 1);
      restore(1, held);
      begin
        bytes_t rec = env.mem.read(
            env.rings[1].cq_base + 16 * ((env.rings[1].comp[11:0] + 15) % 16), 16
        );
        $display("  load completed with status %0d", rec[8]);
        expect_ctx_state(6, rec[8] == StOk ? 2 : 0, "after an aborted CTX_LOAD");
      end
      env.set_ctrl(1, 1);
      env.load_curve(1, 6, secp256k1);
      use_context(1, 6, secp256k1);
    endtask

    // Raw field and point commands at several widths
    task test_field_raw();
      string curves[$] = '{
          "secp160r1",
          "prime192v1",
          "secp224r1",
          "secp256k1",
          "brainpoolP320r1",
          "secp384r1",
          "brainpoolP512r1",
          "secp521r1"
      };
      int field_ops[$] = '{OpFadd, OpFsub, OpFmul, OpFsqr, OpFinv, OpFexp};
      int point_ops[$] = '{OpPadd, OpPdbl, OpPcheck, OpPmul, OpPmul2, OpKeyCheck, OpDecompress};
      int field_kinds[$] = '{GenValid, GenPadded, GenZero, GenMax, GenQRange, GenSZero, GenWide};
      int point_kinds[$] = '{
          GenValid,
          GenPadded,
          GenSame,
          GenNegated,
          GenZero,
          GenMax,
          GenInfinity,
          GenOffCurve,
          GenQRange,
          GenWide
      };
      env.setup_ring(7, 128, 0, 1, 16);
      foreach (curves[c]) begin
        int idx;
        int handle;
        int random_handle;
        isk_job q[$];
        if (part >= 0 && c != part) continue;
        idx = isk_model_curve_index(curves[c]);
        handle = named(curves[c]);
        random_handle = isk_model_curve_random(idx);
        if (isk_model_curve_bits(handle, 0) > max_bits) begin
          $display("skipping %s above MAX_BITS", curves[c]);
          continue;
        end
        $display("raw commands on %s and a random curve over its prime", curves[c]);
        env.load_curve(7, 8, handle);
        env.load_curve(7, 9, random_handle);
        if (isk_model_curve_bits(handle, 0) > 400) begin
          env.set_ctrl(7, 1, 0, 1, 4);
          env.hang_cycles = 4000000;
        end
        foreach (field_ops[o])
        foreach (field_kinds[k])
        q.push_back(env.make_job(handle, field_ops[o], 8, k % 2, field_kinds[k]));
        foreach (point_ops[o])
        foreach (point_kinds[k]) begin
          q.push_back(env.make_job(handle, point_ops[o], 8, 0, point_kinds[k]));
          if (point_ops[o] == OpDecompress)
            q.push_back(env.make_job(handle, point_ops[o], 8, FlagYOdd, point_kinds[k]));
        end
        foreach (point_ops[o])
        if (point_ops[o] != OpPmul && point_ops[o] != OpPmul2)
          q.push_back(env.make_job(random_handle, point_ops[o], 9, 0, GenValid));
        foreach (field_ops[o])
        q.push_back(env.make_job(random_handle, field_ops[o], 9, FlagModN, GenValid));
        q.push_back(env.make_job(handle, OpSign, 8));
        q.push_back(env.make_job(handle, 8'h00, 8));
        q.push_back(env.make_job(handle, 8'hFF, 8));
        q.push_back(env.make_job(handle, OpFadd, 10));
        env.submit(7, q);
        env.drain(1 << 7);
      end
    endtask

    // Raw point commands on curves of even order, with the point T of order two and sums with it
    task test_even_order();
      string primes[$] = '{"secp160r1", "secp224r1", "secp256k1", "prime256v1"};
      int point_ops[$] = '{OpPadd, OpPdbl, OpPmul, OpPmul2};
      int point_kinds[$] = '{GenTwo, GenPlusTwo, GenTwoPlus};
      env.setup_ring(7, 128, 0, 1, 16);
      foreach (primes[c]) begin
        int idx;
        if (part >= 0 && c != part) continue;
        idx = isk_model_curve_index(primes[c]);
        if (idx < 0) begin
          fail($sformatf("OpenSSL has no curve %s", primes[c]));
          continue;
        end
        for (int a_class = 0; a_class < 3; a_class++) begin
          int handle = isk_model_curve_even(idx, a_class);
          isk_job q[$];
          $display("raw point commands on a curve of even order over %s, a class %0d", primes[c],
                   a_class);
          env.load_curve(7, 8 + a_class, handle);
          foreach (point_ops[o])
          foreach (point_kinds[k])
          for (int i = 0; i < 4; i++)
          q.push_back(env.make_job(handle, point_ops[o], 8 + a_class, 0, point_kinds[k]));
          env.submit(7, q);
          env.drain(1 << 7);
        end
      end
    endtask

    // Job from the operands of the last generator call
    function isk_job last_operands_job(int opcode, int ctx, int flags = 0);
      isk_job job = env.make_job(-1, opcode, ctx, flags);
      for (int k = 0; k < 4; k++) job.operand[k] = isk_model_operand(k);
      return job;
    endfunction

    // VERIFY, KEY_CHECK, DECOMPRESS and point steps on curves of known even order whose G has order n, with
    // Q of order 2, 4, n, 2n and 4n; PART picks the curve
    task test_even_order_verify();
      string orders[5] = '{"2", "4", "n", "2n", "4n"};
      int kinds[4] = '{GenValid, GenXBelowN, GenFlipSig, GenInfinity};
      string kind_names[4] = '{"valid", "valid with x below n", "r flipped", "u1 G + u2 Q at infinity"};
      env.setup_ring(5, 128, 0, 1, 16);
      for (int which = 0; which < isk_model_order_curve_count(); which++) begin
        int handle;
        int bits;
        isk_job q[$];
        string labels[$];
        if (part >= 0 && which != part) continue;
        handle = isk_model_order_curve(which);
        if (handle < 0) begin
          fail($sformatf("no twist over the prime of %s takes its number of points",
                         isk_model_order_curve_name(which)));
          continue;
        end
        bits = isk_model_curve_bits(handle, 0);
        if (bits > max_bits) begin
          $display("skipping the curve over the prime of %s above MAX_BITS", isk_model_order_curve_name(which));
          continue;
        end
        $display("curve of even order over the prime of %s: n of %0d bits, group order %s n",
                 isk_model_order_curve_name(which), isk_model_curve_bits(handle, 1),
                 isk_model_order_certain(handle) ? "certainly" : "not certainly");
        env.load_curve(5, 10, handle);

        // One group of jobs per order of Q
        for (int code = 0; code < 5; code++) begin
          if (!isk_model_gen_order(handle, OpKeyCheck, code, GenValid)) begin
            fail($sformatf("the model found no point of order %s", orders[code]));
            continue;
          end
          q.push_back(last_operands_job(OpKeyCheck, 10));
          labels.push_back($sformatf("KEY_CHECK, Q of order %s", orders[code]));
          q.push_back(last_operands_job(OpPcheck, 10));
          labels.push_back($sformatf("PCHECK, Q of order %s", orders[code]));
          q.push_back(last_operands_job(OpPdbl, 10));
          labels.push_back($sformatf("PDBL, Q of order %s", orders[code]));
          foreach (kinds[k]) begin
            // Look for an x below n only where n is close to p
            if (kinds[k] == GenXBelowN && bits - isk_model_curve_bits(handle, 1) > 10) continue;
            void'(isk_model_gen_order(handle, OpVerify, code, kinds[k]));
            if (!isk_model_gen_hit()) begin
              fail($sformatf("the model found no signature with x below n for Q of order %s", orders[code]));
              continue;
            end
            q.push_back(last_operands_job(OpVerify, 10));
            labels.push_back($sformatf("VERIFY, Q of order %s, %s", orders[code], kind_names[k]));
          end
          for (int odd = 0; odd < 2; odd++) begin
            void'(isk_model_gen_order(handle, OpDecompress, code, GenValid));
            q.push_back(last_operands_job(OpDecompress, 10, odd ? FlagYOdd : 0));
            labels.push_back($sformatf("DECOMPRESS, x of a point of order %s, %s root", orders[code],
                                       odd ? "odd" : "even"));
          end
        end

        // ECDSA operands of the usual generator, which draws Q as a multiple of G
        q.push_back(env.make_job(handle, OpVerify, 10, 0, GenValid));
        labels.push_back("VERIFY, Q = d G, valid");
        q.push_back(env.make_job(handle, OpVerify, 10, 0, GenInfinity));
        labels.push_back("VERIFY, Q = d G, u1 G + u2 Q at infinity");
        q.push_back(env.make_job(handle, OpVerify, 10, 0, GenPEqQ));
        labels.push_back("VERIFY, Q = d G, u1 G = u2 Q");
        q.push_back(env.make_job(handle, OpVerify, 10, 0, GenOffCurve));
        labels.push_back("VERIFY, Q off the curve");
        env.submit(5, q);
        env.drain(1 << 5);
        foreach (q[i]) $display("  %s: status %0d", labels[i], q[i].status);
      end
    endtask

    // Reset in mid-traffic, then fresh traffic
    task test_reset_traffic();
      isk_job q[$];
      env.setup_ring(0, 32);
      env.setup_ring(6, 32, 1);
      env.load_curve(0, 0, secp256k1);
      env.load_curve(6, 1, p256);
      for (int i = 0; i < 20; i++) q.push_back(env.make_job(secp256k1, OpVerify, 0));
      env.submit(0, q);
      q.delete();
      for (int i = 0; i < 20; i++) q.push_back(env.make_job(p256, OpPmul, 1));
      env.submit(6, q);
      repeat ($urandom_range(2000, 6000)) @(posedge axi_vif.clk);
      $display("reset with traffic running");
      first_cycle_access();
      check_reset_values(1);
      $display("fresh traffic after reset");
      env.setup_ring(0, 16);
      env.setup_ring(6, 16, 1);
      q.delete();
      q.push_back(env.make_job(secp256k1, OpVerify, 0));
      env.submit(0, q);
      env.drain(1);
      env.load_curve(0, 0, secp256k1);
      env.load_curve(6, 1, p256);
      use_context(0, 0, secp256k1, 4);
      use_context(6, 1, p256, 4);
    endtask

    // Random mix with backpressure
    task test_random();
      int handles[3] = '{secp256k1, p256, named(max_bits >= 384 ? "secp384r1" : "secp224r1")};
      int opcodes[$] = '{
          OpVerify,
          OpVerify,
          OpVerify,
          OpKeyCheck,
          OpFadd,
          OpFmul,
          OpFinv,
          OpFexp,
          OpPadd,
          OpPdbl,
          OpPmul,
          OpPmul2,
          OpDecompress,
          OpPcheck,
          OpModexp
      };
      bit [Rings-1:0] used = 0;
      isk_job submit_queue[Rings][$];
      for (int i = 0; i < 4; i++) begin
        int r = $urandom_range(Rings - 1);
        if (used[r]) continue;
        used[r] = 1;
        env.setup_ring(r, 1 << $urandom_range(1, 6), $urandom_range(1), $urandom_range(1, 16),
                       $urandom_range(1, 16), 1, $urandom_range(3) == 0);
      end
      foreach (handles[h]) env.load_curve($clog2(used & -used), h, handles[h]);
      for (int round = 0; round < 3; round++) begin
        $display("random round %0d", round);
        env.slave.set_speed($urandom_range(10, 100), $urandom_range(10, 100), $urandom_range(0, 60
                            ));
        env.use_irq = $urandom_range(1);
        for (int r = 0; r < Rings; r++) begin
          isk_job q[$];
          int count = $urandom_range(4, 12);
          if (!used[r]) continue;
          for (int i = 0; i < count; i++) begin
            isk_job job = new();
            int h;
            int opcode;
            int flags = 0;
            if (!job.randomize()) fail("randomize failed");
            h = job.ctx % 3;
            opcode = opcodes[job.kind%opcodes.size()];
            if (opcode >= OpFadd && opcode <= OpFexp) flags = job.flags & FlagModN;
            if (opcode == OpDecompress) flags = job.flags & FlagYOdd;
            if (opcode == OpModexp) begin
              q.push_back(env.random_modexp(256, 64));
              continue;
            end
            q.push_back(env.make_job(
                        handles[h],
                        opcode,
                        h,
                        flags,
                        job.kind % 10 == 0 ? GenFlipDigest : GenValid,
                        1 + job.digest_len
                        ));
          end
          submit_queue[r] = q;
        end

        // Wait inside a guard process, whose only children are the submissions, so that the wait does
        // not also take in processes that the test's caller left running
        fork
          begin
            for (int r = 0; r < Rings; r++) begin
              automatic int ring = r;
              if (used[ring])
                fork
                  env.submit(ring, submit_queue[ring]);
                join_none
            end
            wait fork;
          end
        join
        env.drain();
      end
      env.slave.set_speed(70, 80, 30);
    endtask

    // Amortized verify cost and multiplier lane use
    task test_perf();
      int handles[2] = '{secp256k1, p256};
      string names[2] = '{"secp256k1", "P-256"};
      int batches = 4;
      env.slave.set_speed(100, 100, 8);
      env.axil.max_gap = 0;
      env.setup_ring(0, 64, 1, 16, 16);
      foreach (handles[h]) begin
        longint start;
        longint finish;
        longint busy_before;
        longint busy;
        isk_job q[$];
        env.load_curve(0, h, handles[h]);
        for (int i = 0; i < 16 * batches; i++) q.push_back(env.make_job(handles[h], OpVerify, h));
        busy_before = lane_busy_total;
        start = env.cycle();
        env.submit(0, q);
        env.drain(1, 2000000);
        finish = env.cycle();
        busy   = lane_busy_total - busy_before;
        $display("perf %s: %0d verifications in %0d cycles, %0d cycles each (target 11250)",
                 names[h], q.size(), finish - start, (finish - start) / q.size());
        if (lane_probe) begin
          $display(
              "perf %s: multiplier lanes busy %0.1f%% (target 65%%)",
              names[h],
              100.0 * busy / (4.0 * (finish - start))
          );
          if (100.0 * busy / (4.0 * (finish - start)) < 65.0) $display("perf %s: target missed", names[h]);
        end else $display("perf %s: multiplier lane use not measured", names[h]);
        if ((finish - start) / q.size() > 11250) $display("perf %s: target missed", names[h]);
      end
    endtask

    // Lane use with 16 verifications in flight at one width, curve chosen by PART
    task test_perf_width();
      string curves[7] = '{
          "prime192v1",
          "secp224r1",
          "secp256k1",
          "brainpoolP320r1",
          "secp384r1",
          "brainpoolP512r1",
          "secp521r1"
      };
      int jobs = 32;
      env.slave.set_speed(100, 100, 8);
      env.axil.max_gap = 0;
      env.hang_cycles = 4000000;
      env.setup_ring(0, 64, 1, 16, 16);
      foreach (curves[c]) begin
        int handle;
        longint start;
        longint finish;
        longint busy_before;
        isk_job q[$];
        if (part >= 0 && c != part) continue;
        handle = named(curves[c]);
        env.load_curve(0, 0, handle);
        for (int i = 0; i < jobs; i++) q.push_back(env.make_job(handle, OpVerify, 0));
        busy_before = lane_busy_total;
        start = env.cycle();
        env.submit(0, q);
        env.drain(1, 400000000);
        finish = env.cycle();
        $display("perf %s (%0d bits): %0d verifications in %0d cycles, %0d cycles each",
                 curves[c], isk_model_curve_bits(handle, 0), jobs, finish - start,
                 (finish - start) / jobs);
        if (lane_probe)
          $display("perf %s: multiplier lanes busy %0.1f%% (target 65%%)", curves[c],
                   100.0 * (lane_busy_total - busy_before) / (4.0 * (finish - start)));
        else $display("perf %s: multiplier lane use not measured", curves[c]);
      end
    endtask

    // A ring of 4,096 descriptors filled past its end with field commands
    task test_ring_wrap();
      isk_job q[$];
      bit [31:0] comp;
      int curve = named("secp160r1");
      int count = 4096 + 64;
      env.setup_ring(3, 4096, 0, 1, 16);
      env.load_curve(3, 0, curve);
      $display("%0d field additions and subtractions on a ring of 4,096 descriptors", count);
      for (int i = 0; i < count; i++)
        q.push_back(env.make_job(curve, i % 2 ? OpFsub : OpFadd, 0, 0, GenValid));

      // Submit in blocks so that progress shows as the ring fills
      while (q.size() > 0) begin
        isk_job block[$];
        while (q.size() > 0 && block.size() < 512) block.push_back(q.pop_front());
        env.submit(3, block);
        $display("  submitted to index %0d wrap %0d, %0d records checked", env.rings[3].prod[11:0],
                 env.rings[3].prod[12], env.rings[3].completed);
      end
      env.drain(1 << 3);

      // Check that COMP wrapped past the last index
      env.axil.read(env.rings[3].reg_addr(RingComp), comp);
      if (comp[12:0] != {1'b1, 12'(count + 1 - 4096)})
        fail($sformatf("COMP %h after %0d descriptors on a ring of 4,096", comp[12:0], count + 1));
      if (env.rings[3].completed != count + 1)
        fail($sformatf("%0d records checked, expected %0d", env.rings[3].completed, count + 1));
    endtask

    // Reload of an idle valid context while verifies hold another context
    task test_ctx_reload_busy();
      isk_job q[$];
      bit [31:0] busy;
      bit [31:0] state;
      longint start;
      env.setup_ring(0, 32, 0, 1, 16);
      env.setup_ring(1, 16, 0, 1, 4);
      env.load_curve(1, 2, secp256k1);
      env.load_curve(1, 3, p256);
      for (int round = 0; round < 2; round++) begin
        int target = round == 0 ? secp256k1 : p256;
        string curve = round == 0 ? "secp256k1" : "prime256v1";
        $display("round %0d: verifies on context 2, then a reload of context 3 with %s", round,
                 curve);

        // Hold context 2 with verifies on ring 0
        q.delete();
        for (int i = 0; i < 8; i++) q.push_back(env.make_job(secp256k1, OpVerify, 2));
        env.submit(0, q);
        start = env.cycle();
        do
          env.axil.read(RegCtxBusy, busy);
        while (!busy[2] && env.cycle() - start < 20000);
        if (!busy[2]) fail("CTX_BUSY bit 2 never set with verifies queued on context 2");
        expect_ctx_state(3, 2, "context 3 before the reload");

        // Reload context 3 on ring 1 and use it behind the load
        q.delete();
        q.push_back(env.make_job(target, OpCtxLoad, 3));
        q.push_back(env.make_job(target, OpVerify, 3));
        q.push_back(env.make_job(target, OpKeyCheck, 3));
        q.push_back(env.make_job(target, OpFmul, 3));
        env.submit(1, q);

        // Check that context 2 is still held once the load has begun
        start = env.cycle();
        do
          env.axil.read(RegCtxState, state);
        while (state[7:6] != 1 && env.cycle() - start < 20000);
        env.axil.read(RegCtxBusy, busy);
        if (state[7:6] != 1) fail("context 3 never seen LOADING after its CTX_LOAD was submitted");
        else if (!busy[2])
          fail("context 2 went idle before the reload of context 3 began; lengthen the jobs");
        else $display("  context 3 LOADING at cycle %0d with context 2 held", env.cycle());
        env.drain(1 << 1);
        expect_ctx_state(3, 2, "context 3 after the reload");
        env.drain(1 << 0);
        $display("  verifies on context 2 drained at cycle %0d", env.cycle());
        expect_ctx_state(2, 2, "context 2 after its verifies");
      end
      use_context(0, 2, secp256k1);
      use_context(1, 3, p256);
    endtask

    // Power-up reset length of a test
    function int first_reset_cycles(string name);
      if (name == "reset_short") return part < 0 ? 1 : part % 3 + 1;
      return 10;
    endfunction

    // Field additions and subtractions on a 160-bit context, some results across a 4 KB page
    function void field_batch(ref isk_job q[$], input int handle, int ctx, int count);
      for (int i = 0; i < count; i++) begin
        isk_job job = env.make_job(
            handle, $urandom_range(1) ? OpFadd : OpFsub, ctx, $urandom_range(1), GenValid
        );
        if ($urandom_range(3) == 0) job.cross_page = 5'b10000;
        q.push_back(job);
      end
    endfunction

    // MODEXP result stores beside element stores and records, with write responses held back
    task test_write_limit();
      int handle = named("secp160r1");
      int sizes[$] = '{1025, $urandom_range(1026, 2048), $urandom_range(2049, 4095), 4096};
      isk_job long_jobs[$];
      isk_job q[$];
      int rounds = 0;
      env.hang_cycles = 2_000_000;
      env.slave.set_b_delay(60, 260);
      env.setup_ring(0, 16, 0, 1, 16, 1, 1);
      env.setup_ring(1, 64);
      env.setup_ring(2, 64);
      env.load_curve(1, 4, handle);
      $display("write responses 60 to 260 cycles after each last beat, context loaded at cycle %0d",
               env.cycle());

      // Start the MODEXPs on the long ring
      foreach (sizes[i]) begin
        isk_job job = env.make_modexp(sizes[i], $urandom_range(2, 5));
        if (i % 2 == 1) job.cross_page = 5'b10000;
        long_jobs.push_back(job);
        if (job.cross_page[4]) $display("  MODEXP of %0d bits, result across a page", sizes[i]);
        else $display("  MODEXP of %0d bits", sizes[i]);
      end
      env.submit(0, long_jobs);

      // Keep two rings busy with element stores until the MODEXPs are done
      while (env.rings[0].pending.size() > 0) begin
        for (int r = 1; r <= 2; r++) begin
          q.delete();
          field_batch(q, handle, 4, 6);
          env.submit(r, q);
        end
        repeat ($urandom_range(200, 600)) @(posedge axi_vif.clk);
        for (int r = 0; r <= 2; r++) env.collect(r);
        rounds++;
        if (rounds % 20 == 0)
          $display(
              "  round %0d at cycle %0d: %0d MODEXPs pending, %0d jobs checked, peak %0d writes",
              rounds,
              env.cycle(),
              env.rings[0].pending.size(),
              env.jobs_checked,
              env.slave.peak_writes
          );
      end
      env.drain(3'b111);
      foreach (long_jobs[i])
        if (long_jobs[i].status != StOk)
          fail($sformatf("%s: status %0d", long_jobs[i].describe(), long_jobs[i].status));
      $display("write limit: %0d rounds, %0d jobs checked, peak %0d writes outstanding", rounds,
               env.jobs_checked, env.slave.peak_writes);
    endtask

    // Top-level ports for the path check
    string port_names[$];
    logic [127:0] port_values[$];
    bit comb_on = 0;
    bit comb_running = 0;
    longint comb_changes = 0;
    int comb_hits[string];

    function void port(string name, logic [127:0] value);
      port_names.push_back(name);
      port_values.push_back(value);
    endfunction

    function void sample_ports();
      port_names.delete();
      port_values.delete();
      port("s_axil_awready", 128'(axil_vif.awready));
      port("s_axil_wready", 128'(axil_vif.wready));
      port("s_axil_bresp", 128'(axil_vif.bresp));
      port("s_axil_bvalid", 128'(axil_vif.bvalid));
      port("s_axil_arready", 128'(axil_vif.arready));
      port("s_axil_rdata", 128'(axil_vif.rdata));
      port("s_axil_rresp", 128'(axil_vif.rresp));
      port("s_axil_rvalid", 128'(axil_vif.rvalid));
      port("m_axi_awid", 128'(axi_vif.awid));
      port("m_axi_awaddr", 128'(axi_vif.awaddr));
      port("m_axi_awlen", 128'(axi_vif.awlen));
      port("m_axi_awsize", 128'(axi_vif.awsize));
      port("m_axi_awburst", 128'(axi_vif.awburst));
      port("m_axi_awvalid", 128'(axi_vif.awvalid));
      port("m_axi_wdata", 128'(axi_vif.wdata));
      port("m_axi_wstrb", 128'(axi_vif.wstrb));
      port("m_axi_wlast", 128'(axi_vif.wlast));
      port("m_axi_wvalid", 128'(axi_vif.wvalid));
      port("m_axi_bready", 128'(axi_vif.bready));
      port("m_axi_arid", 128'(axi_vif.arid));
      port("m_axi_araddr", 128'(axi_vif.araddr));
      port("m_axi_arlen", 128'(axi_vif.arlen));
      port("m_axi_arsize", 128'(axi_vif.arsize));
      port("m_axi_arburst", 128'(axi_vif.arburst));
      port("m_axi_arvalid", 128'(axi_vif.arvalid));
      port("m_axi_rready", 128'(axi_vif.rready));
      port("irq", 128'(axi_vif.irq));
      if (full_build) begin
        port("s_key_ready", 128'(env.keys.vif.ready));
        port("s_rng_ready", 128'(env.rng.vif.ready));
      end
    endfunction

    // Inputs the path check changes, with their widths
    function int input_count();
      return full_build ? 25 : 20;
    endfunction

    function string input_name(int which);
      string names[25] = '{
          "m_axi_bid",
          "m_axi_bvalid",
          "m_axi_bresp",
          "m_axi_rid",
          "m_axi_rvalid",
          "m_axi_rdata",
          "m_axi_rresp",
          "m_axi_rlast",
          "m_axi_arready",
          "m_axi_awready",
          "m_axi_wready",
          "s_axil_awaddr",
          "s_axil_awvalid",
          "s_axil_wdata",
          "s_axil_wstrb",
          "s_axil_wvalid",
          "s_axil_bready",
          "s_axil_araddr",
          "s_axil_arvalid",
          "s_axil_rready",
          "s_key_data",
          "s_key_last",
          "s_key_valid",
          "s_rng_data",
          "s_rng_valid"
      };
      return names[which];
    endfunction

    function int input_width(int which);
      case (which)
        0, 3, 14: return 4;
        2, 6: return 2;
        5: return 128;
        11, 17: return 12;
        13: return 32;
        20, 23: return 64;
        default: return 1;
      endcase
    endfunction

    function logic [127:0] get_input(int which);
      case (which)
        0: return 128'(axi_vif.bid);
        1: return 128'(axi_vif.bvalid);
        2: return 128'(axi_vif.bresp);
        3: return 128'(axi_vif.rid);
        4: return 128'(axi_vif.rvalid);
        5: return axi_vif.rdata;
        6: return 128'(axi_vif.rresp);
        7: return 128'(axi_vif.rlast);
        8: return 128'(axi_vif.arready);
        9: return 128'(axi_vif.awready);
        10: return 128'(axi_vif.wready);
        11: return 128'(axil_vif.awaddr);
        12: return 128'(axil_vif.awvalid);
        13: return 128'(axil_vif.wdata);
        14: return 128'(axil_vif.wstrb);
        15: return 128'(axil_vif.wvalid);
        16: return 128'(axil_vif.bready);
        17: return 128'(axil_vif.araddr);
        18: return 128'(axil_vif.arvalid);
        19: return 128'(axil_vif.rready);
        20: return 128'(env.keys.vif.data);
        21: return 128'(env.keys.vif.last);
        22: return 128'(env.keys.vif.valid);
        23: return 128'(env.rng.vif.data);
        default: return 128'(env.rng.vif.valid);
      endcase
    endfunction

    function void set_input(int which, logic [127:0] value);
      case (which)
        0: axi_vif.bid = 4'(value);
        1: axi_vif.bvalid = value[0];
        2: axi_vif.bresp = 2'(value);
        3: axi_vif.rid = 4'(value);
        4: axi_vif.rvalid = value[0];
        5: axi_vif.rdata = value;
        6: axi_vif.rresp = 2'(value);
        7: axi_vif.rlast = value[0];
        8: axi_vif.arready = value[0];
        9: axi_vif.awready = value[0];
        10: axi_vif.wready = value[0];
        11: axil_vif.awaddr = 12'(value);
        12: axil_vif.awvalid = value[0];
        13: axil_vif.wdata = 32'(value);
        14: axil_vif.wstrb = 4'(value);
        15: axil_vif.wvalid = value[0];
        16: axil_vif.bready = value[0];
        17: axil_vif.araddr = 12'(value);
        18: axil_vif.arvalid = value[0];
        19: axil_vif.rready = value[0];
        20: env.keys.vif.data = 64'(value);
        21: env.keys.vif.last = value[0];
        22: env.keys.vif.valid = value[0];
        23: env.rng.vif.data = 64'(value);
        default: env.rng.vif.valid = value[0];
      endcase
    endfunction

    // Change each input in turn in the first half of every cycle, while clk is high, let the logic
    // settle and compare every output. Each input is restored 0.4 ns or more before the falling edge, so
    // no flop, monitor or checker samples a change.
    task change_inputs();
      int round = 0;
      comb_running = 1;
      while (comb_on) begin
        logic [127:0] settled[$];
        @(posedge axi_vif.clk);
        #0.1;
        if (!axi_vif.rst_n) continue;
        sample_ports();
        settled = port_values;
        for (int which = 0; which < input_count(); which++) begin
          logic [127:0] old;
          logic [127:0] mask;
          string name = input_name(which);
          int width = input_width(which);
          mask = round % 2 == 0 ? {128{1'b1}} >> (128 - width) :
              128'(1) << $urandom_range(width - 1);
          old = get_input(which);
          set_input(which, old ^ mask);
          #0.01;
          sample_ports();
          comb_changes++;
          foreach (port_values[i]) begin
            string pair;
            if (port_values[i] === settled[i]) continue;

            // The stream readies may follow their own valid
            if (name == "s_key_valid" && port_names[i] == "s_key_ready") continue;
            if (name == "s_rng_valid" && port_names[i] == "s_rng_ready") continue;
            pair = {port_names[i], " from ", name};
            if (!comb_hits.exists(pair)) begin
              comb_hits[pair] = 0;
              fail($sformatf(
                   "%s follows %s within cycle %0d: %0h to %0h with %s %0h to %0h",
                   port_names[i],
                   name,
                   env.cycle(),
                   settled[i],
                   port_values[i],
                   name,
                   old,
                   old ^ mask
                   ));
            end
            comb_hits[pair]++;
          end
          set_input(which, old);
          #0.01;
          sample_ports();
          foreach (port_values[i])
          if (port_values[i] !== settled[i])
            fail($sformatf(
                 "%s did not return to %0h after %s was restored in cycle %0d",
                 port_names[i],
                 settled[i],
                 name,
                 env.cycle()
                 ));
        end
        round++;
      end
      comb_running = 0;
    endtask

    // Traffic on every port while each input changes within a cycle
    task test_comb_paths();
      int handle = named("secp160r1");
      isk_job q[$];
      int ops[$] = '{OpFmul, OpFadd, OpFsub, OpFinv, OpPadd, OpPmul, OpVerify, OpKeyCheck};
      env.setup_ring(0, 16, 0, 1, 16, 1, 1);
      env.setup_ring(1, 64);
      env.setup_ring(2, 64, 1);
      env.use_irq = 1;
      comb_on = 1;
      fork
        change_inputs();
      join_none
      $display("changing every input within every cycle from cycle %0d", env.cycle());
      env.load_curve(1, 6, handle);

      // Keys on s_key in build F
      if (full_build)
        for (int slot = 0; slot < 2; slot++) begin
          int slot_field;
          env.load_key(slot, isk_model_gen_key(handle, KeyRandom), MsgGood, slot_field);
        end
      q.push_back(env.make_modexp(1025, 3));
      env.submit(0, q);
      for (int r = 1; r <= 2; r++) begin
        q.delete();
        foreach (ops[i]) q.push_back(env.make_job(handle, ops[i], 6));
        field_batch(q, handle, 6, 4);
        env.submit(r, q);
      end
      env.drain(3'b111);
      $display("  traffic done at cycle %0d, %0d input changes", env.cycle(), comb_changes);
      comb_on = 0;
      wait (!comb_running);
      $display("comb paths: %0d input changes, %0d output and input pairs seen to follow",
               comb_changes, comb_hits.num());
      foreach (comb_hits[pair]) $display("  %s in %0d cycles", pair, comb_hits[pair]);
    endtask

    // Resets of 1 to 3 cycles from power-up, in mid-traffic and during a CTX_LOAD, each followed by
    // checked traffic
    task traffic_after_reset(int handle, string what);
      isk_job q[$];
      int ops[$] = '{OpFmul, OpFadd, OpFsub, OpFsqr};
      env.setup_ring(0, 16);
      env.setup_ring(3, 16, 1);
      env.load_curve(0, 1, handle);
      foreach (ops[i]) q.push_back(env.make_job(handle, ops[i], 1, $urandom_range(1)));
      env.submit(0, q);
      q.delete();
      q.push_back(env.make_job(handle, OpPmul, 1));
      q.push_back(env.make_job(handle, OpVerify, 1));
      env.submit(3, q);
      env.drain(4'b1001);
      $display("  %s: checked at cycle %0d", what, env.cycle());
    endtask

    task expect_reset_state(string what);
      env.axil.expect_reg(RegCtxState, 0, {"CTX_STATE ", what});
      env.axil.expect_reg(RegIrqStatus, 0, {"IRQ_STATUS ", what});
      for (int r = 0; r < 4; r += 3) begin
        string ring = $sformatf("ring %0d", r);
        env.axil.expect_reg(env.rings[r].reg_addr(RingCtrl), 0, {ring, " CTRL ", what});
        env.axil.expect_reg(env.rings[r].reg_addr(RingFetch), 0, {ring, " FETCH ", what});
        env.axil.expect_reg(env.rings[r].reg_addr(RingComp), 0, {ring, " COMP ", what});
      end
    endtask

    task test_reset_short();
      int handle = named("secp160r1");
      int lengths[$];
      isk_job q[$];
      longint load_cycles;
      longint start;
      if (part < 0) lengths = '{1, 2, 3};
      else lengths = '{part % 3 + 1};

      $display("register access and one FMUL after the reset from power-up");
      env.axil.expect_reg(RegId, IdValue, "ID after a short reset");
      env.axil.write(env.rings[0].reg_addr(RingIrqEn), 32'h3);
      env.axil.expect_reg(env.rings[0].reg_addr(RingIrqEn), 32'h3, "IRQ_EN after a short reset");
      env.setup_ring(0, 16);
      start = env.cycle();
      env.load_curve(0, 1, handle);
      load_cycles = env.cycle() - start;
      q.push_back(env.make_job(handle, OpFmul, 1));
      env.submit(0, q);
      env.drain(1);
      $display("  CTX_LOAD and FMUL checked at cycle %0d, the load in %0d cycles", env.cycle(),
               load_cycles);

      foreach (lengths[i]) begin
        bit [31:0] state;
        $display("reset of %0d cycles in mid-traffic", lengths[i]);
        env.setup_ring(3, 16, 1);
        q.delete();
        for (int k = 0; k < 4; k++) q.push_back(env.make_job(handle, k % 2 ? OpFmul : OpPmul, 1));
        env.submit(0, q);
        q.delete();
        for (int k = 0; k < 4; k++) q.push_back(env.make_job(handle, k % 2 ? OpFadd : OpVerify, 1));
        env.submit(3, q);
        repeat ($urandom_range(100, 3000)) @(posedge axi_vif.clk);
        reset(lengths[i]);
        expect_reset_state($sformatf("after a %0d-cycle reset in mid-traffic", lengths[i]));

        $display("reset of %0d cycles during a CTX_LOAD", lengths[i]);
        env.setup_ring(0, 16);
        q.delete();
        q.push_back(env.make_job(handle, OpCtxLoad, 2));
        env.submit(0, q);
        repeat ($urandom_range(20, int'(load_cycles) / 2)) @(posedge axi_vif.clk);
        env.axil.read(RegCtxState, state);
        $display("  context 2 in state %0d at the reset", state[5:4]);
        reset(lengths[i]);
        expect_reset_state($sformatf("after a %0d-cycle reset during a CTX_LOAD", lengths[i]));
        traffic_after_reset(handle, "traffic after the reset");
      end
    endtask

    // Cycle limit of a whole test run
    function longint cycle_budget(string name);
      case (name)
        "reg_reset", "reg_access", "reset_first_cycle": return 200_000;
        "ctx_load", "verify", "field_raw", "even_order", "abort", "even_order_verify": return 3_000_000;
        "perf": return 4_000_000;
        "perf_width": return 400_000_000;
        "random": return 5_000_000;
        "write_limit": return 4_000_000;
        default: return 2_000_000;
      endcase
    endfunction

    task run(string name);
      case (name)
        "reg_reset": test_reg_reset();
        "reg_access": test_reg_access();
        "reset_first_cycle": test_reset_first_cycle();
        "ctx_load": test_ctx_load();
        "perf_width": test_perf_width();
        "verify": test_verify();
        "ring_order": test_ring_order();
        "ctx_inval": test_ctx_inval();
        "ctx_fence": test_ctx_fence();
        "ctx_reload_traffic": test_ctx_reload_traffic();
        "abort": test_abort();
        "abort_desc_read": test_abort_desc_read();
        "desc_error": test_desc_error();
        "bus_error": test_bus_error();
        "ctx_load_killed": test_ctx_load_killed();
        "field_raw": test_field_raw();
        "even_order": test_even_order();
        "even_order_verify": test_even_order_verify();
        "reset_traffic": test_reset_traffic();
        "random": test_random();
        "ring_wrap": test_ring_wrap();
        "ctx_reload_busy": test_ctx_reload_busy();
        "perf": test_perf();
        "write_limit": test_write_limit();
        "comb_paths": test_comb_paths();
        "reset_short": test_reset_short();
        default: fail($sformatf("no test named %s", name));
      endcase
    endtask
  endclass
endpackage
