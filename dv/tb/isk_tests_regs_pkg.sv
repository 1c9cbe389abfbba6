// Interrupt coalescing and error log tests
package isk_tests_regs_pkg;
  import isk_model_pkg::*;
  import isk_tb_pkg::*;
  import isk_tests_pkg::*;
  import isk_regs_model_pkg::*;

  class isk_regs_tests extends isk_tests;
    isk_regs_model model;
    bit traffic_on = 0;
    bit field_jobs = 0;
    int kinds_seen[6] = '{0, 0, 0, 0, 0, 0};

    function new(isk_env env);
      super.new(env);
      model = new(env);
    endfunction

    // Job that ends without a context: BAD_OPCODE or CTX_INVALID
    function isk_job quick_job();
      case ($urandom_range(
          2
      ))
        0: return env.make_job(-1, 8'h00, 15);
        1: return env.make_job(-1, 8'hFF, 14);
        default: return env.make_job(-1, OpFmul, 15);
      endcase
    endfunction

    // Quick job or, once secp256k1 is in context 0, a raw field command on it
    function isk_job traffic_job();
      int ops[4] = '{OpFadd, OpFsub, OpFmul, OpFsqr};
      if (field_jobs && $urandom_range(2) == 0)
        return env.make_job(secp256k1, ops[$urandom_range(3)], 0, $urandom_range(1));
      return quick_job();
    endfunction

    task set_coal(int r, int count, int timeout);
      env.axil.write(env.rings[r].reg_addr(RingCoal), {16'(timeout), 3'd0, 13'(count)});
    endtask

    task set_irq_enable(int r, bit [2:0] enable);
      env.axil.write(env.rings[r].reg_addr(RingIrqEn), 32'(enable));
    endtask

    function bit busy(bit [Rings-1:0] mask);
      for (int r = 0; r < Rings; r++) if (mask[r] && env.rings[r].pending.size() > 0) return 1;
      return 0;
    endfunction

    // Acknowledge raised rings and check their records until traffic stops and the rings drain
    task service(bit [Rings-1:0] mask, int poll = 400);
      longint last = env.cycle();
      while (traffic_on || busy(
          mask
      )) begin
        fork
          begin
            fork
              @(posedge axi_vif.clk iff (axi_vif.irq & mask) != 0);
              repeat (poll) @(posedge axi_vif.clk);
            join_any
            disable fork;
          end
        join
        if ((axi_vif.irq & mask) != 0) begin
          bit [31:0] status;
          env.axil.read(RegIrqStatus, status);
        end
        for (int r = 0; r < Rings; r++) begin
          isk_ring ring = env.rings[r];
          int queued = ring.pending.size();
          bit [31:0] value;
          if (!mask[r]) continue;
          if (axi_vif.irq[r]) begin
            env.axil.read(ring.reg_addr(RingIrq), value);
            env.axil.read(ring.reg_addr(RingPending), value);
            env.axil.write(ring.reg_addr(RingIrq), IrqCpl);
          end
          env.collect(r);
          if (ring.pending.size() != queued || traffic_on) last = env.cycle();
        end
        if (busy(mask) && env.cycle() - last > env.hang_cycles) begin
          env.report_rings();
          fail($sformatf("hang: rings %b still have jobs pending", mask));
          env.stop_after_hang();
        end
      end
    endtask

    // Submit waves of jobs on every ring of the mask while service runs
    task traffic(bit [Rings-1:0] mask, int waves, int per_wave, int gap);
      traffic_on = 1;
      fork
        begin
          for (int r = 0; r < Rings; r++) begin
            automatic int ring = r;
            if (mask[ring])
              fork
                for (int w = 0; w < waves; w++) begin
                  isk_job q[$];
                  int count = $urandom_range(1, per_wave);
                  for (int i = 0; i < count; i++) q.push_back(traffic_job());
                  env.submit(ring, q);
                  repeat ($urandom_range(gap)) @(posedge axi_vif.clk);
                end
              join_none
          end
          wait fork;
          traffic_on = 0;
        end
        service(mask);
      join
    endtask

    // Pick distinct rings and set them up with random sizes, levels, weights and limits
    function bit [Rings-1:0] pick_rings(int count);
      bit [Rings-1:0] mask = 0;
      while ($countones(mask) < count) mask[$urandom_range(Rings-1)] = 1;
      return mask;
    endfunction

    task setup_rings(bit [Rings-1:0] mask);
      int sizes[3] = '{8, 16, 32};
      for (int r = 0; r < Rings; r++)
        if (mask[r])
          env.setup_ring(r, sizes[$urandom_range(2)], $urandom_range(1), $urandom_range(1, 4),
                         $urandom_range(2, 16));
    endtask

    // Wait out every timer, then acknowledge each ring and read its state twice
    task settle(bit [Rings-1:0] mask);
      longint wait_cycles = 0;
      for (int r = 0; r < Rings; r++)
        if (mask[r] && model.timer_on[r] && model.timer_armed[r] && model.fire_late[r] > model.now)
          if (model.fire_late[r] - model.now > wait_cycles)
            wait_cycles = model.fire_late[r] - model.now;
      repeat (wait_cycles + 10) @(posedge axi_vif.clk);
      for (int r = 0; r < Rings; r++) begin
        bit [31:0] value;
        if (!mask[r]) continue;
        env.axil.read(env.rings[r].reg_addr(RingPending), value);
        env.axil.read(env.rings[r].reg_addr(RingIrq), value);
        env.axil.write(env.rings[r].reg_addr(RingIrq), IrqCpl);
        env.axil.expect_reg(env.rings[r].reg_addr(RingPending), 0,
                            "PENDING after an acknowledgement");
      end
    endtask

    // Load secp256k1 into context 0 through ring r for field traffic
    task load_field_context(int r);
      env.load_curve(r, 0, secp256k1);
      field_jobs = 1;
    endtask

    function void require(bit condition, string what);
      if (!condition) fail($sformatf("coverage: %s", what));
    endfunction

    // Coalescing by count on three rings
    task test_coal_count();
      bit [Rings-1:0] mask = pick_rings(3);
      setup_rings(mask);
      for (int r = 0; r < Rings; r++)
        if (mask[r]) begin
          int count = $urandom_range(1, 8);
          $display("ring %0d: COUNT %0d, no timeout", r, count);
          set_coal(r, count, 0);
          set_irq_enable(r, 3'b011);
        end
      traffic(mask, 12, 12, 800);
      settle(mask);
      model.summary("coal_count");
      require(model.count_sets.sum() >= 10, "fewer than 10 CPL sets by count");
      require(model.irq_rises.sum() >= 10, "fewer than 10 irq rises");
      require(model.timer_windows.sum() == 0, "a timer window opened with TIMEOUT 0");
    endtask

    // Coalescing by timeout with a short tick
    task test_coal_timeout();
      bit [Rings-1:0] mask = pick_rings(3);
      int tick = $urandom_range(15, 40);
      setup_rings(mask);
      $display("COAL_TICK %0d", tick);
      env.axil.write(RegCoalTick, tick);
      for (int r = 0; r < Rings; r++)
        if (mask[r]) begin
          int timeout = $urandom_range(1, 4);
          $display("ring %0d: COUNT 8191, TIMEOUT %0d", r, timeout);
          set_coal(r, 13'h1FFF, timeout);
          set_irq_enable(r, 3'b001);
        end
      traffic(mask, 16, 6, 1500);
      settle(mask);
      model.summary("coal_timeout");
      require(model.timer_windows.sum() >= 8, "fewer than 8 timer windows opened");
      require(model.count_sets.sum() == 0, "a CPL set by count with COUNT 8191");
      require(model.irq_rises.sum() >= 8, "fewer than 8 irq rises");
    endtask

    // Count and timeout together, with field commands of varying length
    task test_coal_both();
      bit [Rings-1:0] mask = pick_rings(4);
      int tick = $urandom_range(20, 80);
      setup_rings(mask);
      load_field_context($clog2(mask & -mask));
      env.axil.write(RegCoalTick, tick);
      $display("COAL_TICK %0d", tick);
      for (int r = 0; r < Rings; r++)
        if (mask[r]) begin
          int count = r == $clog2(mask & -mask) ? 0 : $urandom_range(2, 6);
          int timeout = $urandom_range(1, 3);
          $display("ring %0d: COUNT %0d, TIMEOUT %0d", r, count, timeout);
          set_coal(r, count, timeout);
          set_irq_enable(r, 3'b011);
        end
      traffic(mask, 6, 10, 2000);
      settle(mask);
      model.summary("coal_both");
      require(model.count_sets.sum() >= 5, "fewer than 5 CPL sets by count");
      require(model.timer_windows.sum() >= 3, "fewer than 3 timer windows opened");
    endtask

    // Change COAL, COAL_TICK and IRQ_EN while traffic runs
    task change_settings(bit [Rings-1:0] mask);
      while (traffic_on) begin
        int r = $urandom_range(Rings - 1);
        repeat ($urandom_range(100, 1200)) @(posedge axi_vif.clk);
        if (!mask[r]) continue;
        case ($urandom_range(
            5
        ))
          0: env.axil.write(RegCoalTick, $urandom_range(10, 60));
          1: set_irq_enable(r, $urandom_range(7));
          2: env.axil.write(env.rings[r].reg_addr(RingCoal), $urandom_range(15), 4'b0001);
          3:
          env.axil.write(env.rings[r].reg_addr(RingCoal), {16'($urandom_range(4)), 16'd0}, 4'b1100);
          default: set_coal(r, $urandom_range(0, 10), $urandom_range(0, 4));
        endcase
      end
    endtask

    task test_coal_change();
      bit [Rings-1:0] mask = pick_rings(3);
      int r = $clog2(mask & -mask);
      setup_rings(mask);
      env.axil.write(RegCoalTick, 30);
      for (int i = 0; i < Rings; i++) if (mask[i]) set_coal(i, 4, 2);

      $display("ring %0d: COUNT lowered below PENDING", r);
      set_coal(r, 100, 0);
      set_irq_enable(r, 3'b001);
      begin
        isk_job q[$];
        for (int i = 0; i < 5; i++) q.push_back(quick_job());
        env.submit(r, q);
        env.drain(1 << r);
      end
      env.axil.expect_reg(env.rings[r].reg_addr(RingPending), 5, "PENDING after 5 completions");
      if (axi_vif.irq[r]) fail("irq high with PENDING 5 below COUNT 100");
      set_coal(r, 3, 0);
      repeat (Lag + 2) @(posedge axi_vif.clk);
      if (!axi_vif.irq[r]) fail("irq low after COUNT was lowered to 3 with PENDING 5");
      env.axil.expect_reg(env.rings[r].reg_addr(RingIrq), IrqCpl, "IRQ after COUNT lowered", 32'h1);
      env.axil.write(env.rings[r].reg_addr(RingIrq), IrqCpl);

      $display("ring %0d: TIMEOUT shortened below the elapsed time", r);
      set_coal(r, 100, 1000);
      begin
        isk_job q[$];
        for (int i = 0; i < 2; i++) q.push_back(quick_job());
        env.submit(r, q);
        env.drain(1 << r);
      end
      repeat (200) @(posedge axi_vif.clk);
      if (axi_vif.irq[r]) fail("irq high long before a 1000-tick timeout");
      set_coal(r, 100, 1);
      repeat (Lag + 3) @(posedge axi_vif.clk);
      if (!axi_vif.irq[r]) begin
        longint start = env.cycle();
        fail("irq low after TIMEOUT was shortened below the elapsed time");

        // Tell a late timer from one that never fires
        while (!axi_vif.irq[r] && env.cycle() - start < 3000) @(posedge axi_vif.clk);
        if (axi_vif.irq[r]) $display("  irq rose %0d cycles later", env.cycle() - start);
        else $display("  irq still low 3000 cycles later");
      end
      env.axil.write(env.rings[r].reg_addr(RingIrq), IrqCpl);
      env.axil.expect_reg(env.rings[r].reg_addr(RingPending), 0,
                          "PENDING after an acknowledgement");

      $display("random traffic with settings changed on the fly");
      for (int i = 0; i < Rings; i++) if (mask[i]) set_irq_enable(i, 3'b011);
      traffic_on = 1;
      fork
        traffic(mask, 12, 12, 1000);
        change_settings(mask);
      join
      for (int i = 0; i < Rings; i++)
        if (mask[i]) begin
          set_coal(i, 1, 0);
          set_irq_enable(i, 3'b001);
        end
      settle(mask);
      model.summary("coal_change");
      require(model.count_sets.sum() >= 5, "fewer than 5 CPL sets by count");
    endtask

    // Acknowledge back to back while completions stream in
    task hammer_acks(int r);
      int saved_gap = env.axil.max_gap;
      env.axil.max_gap = 0;
      while (traffic_on) begin
        bit [31:0] value;
        env.axil.write(env.rings[r].reg_addr(RingIrq), IrqCpl);
        if ($urandom_range(2) == 0) env.axil.read(env.rings[r].reg_addr(RingPending), value);
      end
      env.axil.max_gap = saved_gap;
    endtask

    task test_coal_ack_race();
      int r = $urandom_range(Rings - 1);
      env.slave.set_speed(100, 100, 4);
      env.setup_ring(r, 32, 0, 1, 16);
      $display("ring %0d: COUNT 1, acknowledgements back to back", r);
      set_coal(r, 1, 0);
      set_irq_enable(r, 3'b001);
      for (int round = 0; round < 3 && model.races[r] < 8; round++) begin
        traffic_on = 1;
        fork
          begin
            for (int w = 0; w < 10; w++) begin
              isk_job q[$];
              for (int i = 0; i < 24; i++) q.push_back(quick_job());
              env.submit(r, q);
              env.drain(1 << r);
            end
            traffic_on = 0;
          end
          hammer_acks(r);
        join
        $display("round %0d: %0d acknowledgements met a completion", round, model.races[r]);
      end
      $display("ring %0d: COUNT 3, TIMEOUT 2, acknowledgements back to back", r);
      env.axil.write(RegCoalTick, 20);
      set_coal(r, 3, 2);
      traffic_on = 1;
      fork
        begin
          for (int w = 0; w < 6; w++) begin
            isk_job q[$];
            for (int i = 0; i < 16; i++) q.push_back(quick_job());
            env.submit(r, q);
            env.drain(1 << r);
          end
          traffic_on = 0;
        end
        hammer_acks(r);
      join
      env.slave.set_speed(70, 80, 30);
      settle(1 << r);
      model.summary("coal_ack_race");
      require(model.races[r] >= 3, "fewer than 3 acknowledgements in a completion cycle");
    endtask

    // Offer a write with its address and data together and wait until s_axil has taken both. A
    // write not taken within limit cycles releases any held response, counted in released.
    task offer_write(bit [11:0] addr, bit [31:0] data, int limit, output longint taken,
                     output int released);
      bit aw_done = 0;
      bit w_done = 0;
      int cycles = 0;
      released = 0;
      axil_vif.awaddr  <= addr;
      axil_vif.awvalid <= 1;
      axil_vif.wdata   <= data;
      axil_vif.wstrb   <= 4'hF;
      axil_vif.wvalid  <= 1;
      while (!(aw_done && w_done)) begin
        @(posedge axi_vif.clk);
        cycles++;
        if (axil_vif.bvalid && axil_vif.bready) released++;
        if (axil_vif.awvalid && axil_vif.awready) begin
          aw_done = 1;
          axil_vif.awvalid <= 0;
        end
        if (axil_vif.wvalid && axil_vif.wready) begin
          w_done = 1;
          axil_vif.wvalid <= 0;
        end
        if (cycles == limit) axil_vif.bready <= 1;
      end
      taken = env.cycle();
      if (cycles >= limit) axil_vif.bready <= 0;
    endtask

    // Offer a read at once and return its data with the cycle its address was taken
    task read_now(bit [11:0] addr, output bit [31:0] value, output longint accepted);
      axil_vif.araddr  <= addr;
      axil_vif.arvalid <= 1;
      do @(posedge axi_vif.clk); while (!axil_vif.arready);
      accepted = env.cycle();
      axil_vif.arvalid <= 0;
      axil_vif.rready  <= 1;
      do @(posedge axi_vif.clk); while (!axil_vif.rvalid);
      value = axil_vif.rdata;
      axil_vif.rready <= 0;
    endtask

    task take_response();
      axil_vif.bready <= 1;
      do @(posedge axi_vif.clk); while (!axil_vif.bvalid);
      if (axil_vif.bresp != RespOkay) fail($sformatf("s_axil write response %0d", axil_vif.bresp));
      axil_vif.bready <= 0;
    endtask

    // Write, then read at the given edge after the write's address and data were taken
    task write_then_read(bit [11:0] waddr, bit [31:0] data, bit [11:0] raddr, int edge_after,
                         bit [31:0] expect_value, bit [31:0] mask, string what);
      longint taken;
      longint accepted;
      int released;
      bit [31:0] value;
      env.axil.lock.get();
      offer_write(waddr, data, 100, taken, released);
      repeat (edge_after - 1) @(posedge axi_vif.clk);
      read_now(raddr, value, accepted);
      take_response();
      env.axil.lock.put();
      $display("  %s: write %h taken, read of %h taken %0d cycles later, read %h", what, waddr,
               raddr, accepted - taken, value);
      if (accepted != taken + edge_after)
        fail($sformatf("%s: read taken %0d cycles after the write, not %0d", what,
                       accepted - taken, edge_after));
      if ((value & mask) != (expect_value & mask))
        fail($sformatf(
             "%s: read %h %0d edges after the write was taken, expected %h under mask %h",
             what,
             value,
             edge_after,
             expect_value,
             mask
             ));
    endtask

    task submit_quick(int r, int count);
      isk_job q[$];
      for (int i = 0; i < count; i++) q.push_back(quick_job());
      env.submit(r, q);
      env.drain(1 << r);
    endtask

    // Reads at the edge after a write acts, then a write taken while the previous response is held
    task test_coal_write_timing();
      int r = $urandom_range(Rings - 1);
      bit [11:0] coal = env.rings[r].reg_addr(RingCoal);
      bit [11:0] irq = env.rings[r].reg_addr(RingIrq);
      bit [11:0] pending = env.rings[r].reg_addr(RingPending);
      bit [31:0] value;
      longint taken_first;
      longint taken_second;
      longint accepted;
      longint released;
      int responses;
      bit [1:0] after_record = 0;
      env.setup_ring(r, 16);
      set_coal(r, 100, 0);
      set_irq_enable(r, 3'b001);

      $display("ring %0d: five completions under COUNT 100", r);
      submit_quick(r, 5);
      env.axil.expect_reg(pending, 5, "PENDING after 5 completions");

      $display("reads at the first and second edge after a write");
      write_then_read(coal, 32'h0000_0003, coal, 1, 32'h0000_0064, '1, "COAL lowered to 3");
      write_then_read(coal, 32'h0000_0004, coal, 2, 32'h0000_0004, '1, "COAL set to 4");
      write_then_read(irq, IrqCpl, pending, 1, 5, '1, "CPL acknowledged");
      submit_quick(r, 4);
      env.axil.expect_reg(irq, IrqCpl, "IRQ after 4 completions over COUNT 4", IrqCpl);
      write_then_read(irq, IrqCpl, pending, 2, 0, '1, "CPL acknowledged again");
      submit_quick(r, 4);
      env.axil.expect_reg(irq, IrqCpl, "IRQ after 4 more completions", IrqCpl);
      write_then_read(irq, IrqCpl, irq, 1, IrqCpl, IrqCpl, "CPL acknowledged, IRQ read");
      submit_quick(r, 4);
      env.axil.expect_reg(irq, IrqCpl, "IRQ after 4 more completions", IrqCpl);
      write_then_read(irq, IrqCpl, irq, 2, 0, IrqCpl, "CPL acknowledged, IRQ read later");
      write_then_read(RegCoalTick, 77, RegCoalTick, 1, CoalTickReset, '1, "COAL_TICK written");
      write_then_read(RegCoalTick, 78, RegCoalTick, 2, 78, '1, "COAL_TICK written again");
      write_then_read(coal, 32'h0000_0064, coal, 2, 32'h0000_0064, '1, "COAL raised to 100");

      // Quick jobs write no result, so the only m_axi write response is the record's
      $display("PENDING read at the first and second edge after a record's write response");
      for (int k = 1; k <= 2; k++) begin
        isk_job q[$];
        longint response;
        q.push_back(quick_job());
        env.submit(r, q);
        env.axil.lock.get();
        do @(posedge axi_vif.clk); while (!(axi_vif.bvalid && axi_vif.bready));
        response = env.cycle();
        repeat (k - 1) @(posedge axi_vif.clk);
        read_now(pending, value, accepted);
        env.axil.lock.put();
        $display("  PENDING read %h, taken %0d cycles after the record's write response", value,
                 accepted - response);
        if (accepted - response == k) after_record[k-1] = 1;
        if (accepted - response == 1 && value != 0)
          fail($sformatf("PENDING %0d at the edge after the record's response, expected 0", value));
        if (accepted - response == 2 && value != 2)
          fail($sformatf("PENDING %0d two edges after the record's response, expected 2", value));
        env.drain(1 << r);
      end
      env.axil.write(irq, IrqCpl);

      $display("a write response held while an acknowledgement is taken behind it");
      submit_quick(r, 4);
      env.axil.expect_reg(pending, 4, "PENDING after 4 completions under COUNT 100");
      env.axil.lock.get();
      offer_write(coal, 32'h0000_0002, 100, taken_first, responses);
      read_now(coal, value, accepted);
      $display("  COAL lowered to 2 with its response held: read %h taken %0d cycle later", value,
               accepted - taken_first);
      if (accepted == taken_first + 1 && value != 32'h0000_0064)
        fail($sformatf("COAL read %h at the edge after the write was taken, expected 64", value));
      while (!axil_vif.bvalid) @(posedge axi_vif.clk);

      offer_write(irq, IrqCpl, 12, taken_second, responses);
      if (responses > 0) begin
        $display("  acknowledgement taken only after the held response was released");
        require(0, "no write taken while the previous response waited");
        take_response();
      end else begin
        $display("  acknowledgement taken %0d cycles after the held write",
                 taken_second - taken_first);
        read_now(pending, value, accepted);
        $display("  PENDING read %h inside the held write's window", value);
        repeat (3) @(posedge axi_vif.clk);

        // Release the first response, then read PENDING at the next edge
        axil_vif.bready <= 1;
        do @(posedge axi_vif.clk); while (!axil_vif.bvalid);
        released = env.cycle();
        axil_vif.bready <= 0;
        read_now(pending, value, accepted);
        $display("  PENDING read %h, taken %0d cycle after the held response was taken", value,
                 accepted - released);
        if (value != 0) fail($sformatf("PENDING %0d after the held acknowledgement acted", value));
        take_response();
      end
      env.axil.lock.put();
      env.axil.expect_reg(irq, 0, "IRQ after the held acknowledgement", IrqCpl);

      set_coal(r, 1, 0);
      env.axil.write(RegCoalTick, CoalTickReset);
      settle(1 << r);
      model.summary("coal_write_timing");
      require(model.reads_after_write >= 5, "fewer than 5 reads at the edge after a write acted");
      require(model.held_writes >= 1, "no write held behind a response");
      require(model.window_reads >= 1, "no read inside a held write's window");
      require(after_record == 2'b11,
              "PENDING not read at both the first and the second edge after a record's response");
    endtask

    // Offer a write with its address and data together and a read that s_axil takes edge_after edges
    // after the edge that takes the write (0: the same edge), and leave the read data to the model
    task write_read_edge(bit [11:0] waddr, bit [31:0] data, bit [3:0] strb, bit [11:0] raddr,
                         int edge_after, output bit on_time);
      bit [31:0] value;
      write_read_value(waddr, data, strb, raddr, edge_after, value, on_time);
    endtask

    // The same, returning the read data; edges are counted here rather than by the bus model
    task write_read_value(bit [11:0] waddr, bit [31:0] data, bit [3:0] strb, bit [11:0] raddr,
                          int edge_after, output bit [31:0] value, output bit on_time);
      bit aw_done = 0;
      bit w_done = 0;
      bit ar_done = 0;
      int edges = 0;
      int taken = -1;
      int accepted = -1;
      env.axil.lock.get();
      axil_vif.awaddr  <= waddr;
      axil_vif.awvalid <= 1;
      axil_vif.wdata   <= data;
      axil_vif.wstrb   <= strb;
      axil_vif.wvalid  <= 1;
      axil_vif.araddr  <= raddr;
      if (edge_after == 0) axil_vif.arvalid <= 1;
      while (!(aw_done && w_done && ar_done)) begin
        @(posedge axi_vif.clk);
        edges++;
        if (axil_vif.awvalid && axil_vif.awready) begin
          aw_done = 1;
          axil_vif.awvalid <= 0;
        end
        if (axil_vif.wvalid && axil_vif.wready) begin
          w_done = 1;
          axil_vif.wvalid <= 0;
        end
        if (axil_vif.arvalid && axil_vif.arready) begin
          ar_done  = 1;
          accepted = edges;
          axil_vif.arvalid <= 0;
        end
        if (aw_done && w_done && taken < 0) taken = edges;
        if (taken >= 0 && !ar_done && edges == taken + edge_after - 1) axil_vif.arvalid <= 1;
      end
      axil_vif.rready <= 1;
      do @(posedge axi_vif.clk); while (!axil_vif.rvalid);
      value = axil_vif.rdata;
      axil_vif.rready <= 0;
      take_response();
      env.axil.lock.put();
      on_time = taken >= 0 && accepted == taken + edge_after;
    endtask

    // Write, read at edge e + edge_after where edge e took the write, and compare under a mask
    task expect_after_write(string what, bit [11:0] waddr, bit [31:0] data, bit [11:0] raddr,
                            int edge_after, bit [31:0] want, bit [31:0] mask);
      bit [31:0] value;
      bit on_time;
      write_read_value(waddr, data, 4'hF, raddr, edge_after, value, on_time);
      $display("  %s: write %h of %h, read of %h at edge e + %0d returned %h, expected %h under mask %h", what,
               waddr, data, raddr, edge_after, value, want, mask);
      if (!on_time) fail($sformatf("%s: read not taken at edge e + %0d", what, edge_after));
      else if ((value & mask) != (want & mask))
        fail($sformatf("%s: read %h at edge e + %0d, expected %h under mask %h", what, value, edge_after, want,
                       mask));
    endtask

    // Write settings and read them back at the write's edge and the two after it while traffic runs
    task edge_reads(bit [Rings-1:0] mask, output int pairs, output int late);
      bit [11:0] global_regs[3] = '{RegCoalTick, RegLongLimit, RegIrqStatus};
      pairs = 0;
      late  = 0;
      while (traffic_on) begin
        int r = $urandom_range(Rings - 1);
        isk_ring ring = env.rings[r];
        bit [11:0] waddr;
        bit [11:0] raddr;
        bit [31:0] data;
        bit [3:0] strb = 4'hF;
        bit on_time;
        int edge_after;
        if (!mask[r]) continue;
        case ($urandom_range(6))
          0, 1: begin
            waddr = ring.reg_addr(RingIrq);
            data  = $urandom_range(1) ? IrqCpl : 32'($urandom_range(7));
          end
          2: begin
            waddr = ring.reg_addr(RingCoal);
            data  = {16'($urandom_range(3)), 3'd0, 13'($urandom_range(1, 6))};
            if ($urandom_range(3) == 0) strb = $urandom_range(1) ? 4'b0011 : 4'b1100;
          end
          3: begin
            waddr = ring.reg_addr(RingIrqEn);
            data  = 32'($urandom_range(7));
          end
          4: begin
            waddr = RegCoalTick;
            data  = 32'($urandom_range(10, 40));
          end
          default: begin
            waddr = RegLongLimit;
            data  = 32'($urandom_range(1, 15));
          end
        endcase
        case ($urandom_range(5))
          0: raddr = ring.reg_addr(RingPending);
          1: raddr = ring.reg_addr(RingIrq);
          2: raddr = ring.reg_addr(RingCoal);
          3: raddr = ring.reg_addr(RingIrqEn);
          default: raddr = waddr == RegCoalTick || waddr == RegLongLimit ? waddr :
              global_regs[$urandom_range(2)];
        endcase

        // Read PENDING behind half the acknowledgements, and aim half the reads at the next edge
        if (waddr == ring.reg_addr(RingIrq) && data[0] && $urandom_range(1))
          raddr = ring.reg_addr(RingPending);
        edge_after = $urandom_range(3);
        if (edge_after == 3) edge_after = 1;
        write_read_edge(waddr, data, strb, raddr, edge_after, on_time);
        pairs++;
        if (!on_time) late++;
        repeat ($urandom_range(40)) @(posedge axi_vif.clk);
      end
    endtask

    // Read at the edge of a write and the two after it, and let the model check each read against the
    // value before the write or after it
    task test_coal_read_edges();
      bit [Rings-1:0] mask = pick_rings(3);
      int pairs;
      int late;
      setup_rings(mask);
      env.axil.write(RegCoalTick, 20);
      for (int i = 0; i < Rings; i++)
        if (mask[i]) begin
          set_coal(i, $urandom_range(1, 4), $urandom_range(3));
          set_irq_enable(i, 3'b001);
        end
      $display("rings %b: writes with a read at their edge, at the next edge or at the one after", mask);
      traffic_on = 1;
      fork
        traffic(mask, 40, 12, 600);
        edge_reads(mask, pairs, late);
      join
      $display("%0d writes with a read beside them, %0d reads not taken at the edge aimed at", pairs, late);
      for (int i = 0; i < Rings; i++)
        if (mask[i]) begin
          set_coal(i, 1, 0);
          set_irq_enable(i, 3'b001);
        end
      env.axil.write(RegCoalTick, CoalTickReset);
      env.axil.write(RegLongLimit, LongLimitReset);
      settle(mask);
      model.summary("coal_read_edges");
      require(late == 0, $sformatf("%0d reads not taken at the edge aimed at", late));
      require(model.reads_before_write >= 100,
              "fewer than 100 reads checked at the edge after a write against the value before it");
      require(model.acks_read_after >= 10,
              "fewer than 10 reads of PENDING at the edge after an acknowledgement");
    endtask

    // Pop every record and check it against the model's queues in per-ring order
    task check_log(int expect_lost = 0, bit expect_overflow = 0);
      bit [31:0] status;
      int total = model.expected_total();
      env.axil.read(RegErrStatus, status);
      $display("ERR_STATUS %h with %0d records expected", status, total);
      if (status[4:0] != (total > LogDepth ? LogDepth : total))
        fail($sformatf("ERR_STATUS count %0d, expected %0d", status[4:0], total));
      if (status[8] != expect_overflow) fail($sformatf("OVERFLOW %0d", status[8]));
      if (status[31:16] != expect_lost)
        fail($sformatf("lost count %0d, expected %0d", status[31:16], expect_lost));
      for (int i = 0; i < status[4:0]; i++) pop_one_checked();
      env.axil.expect_reg(RegErrStatus, {16'(expect_lost), 7'd0, expect_overflow, 8'd0},
                          "ERR_STATUS once every record is popped");
      env.axil.expect_reg(RegErrInfo, 0, "ERR_INFO of an empty log");
      foreach (model.expected[r])
        if (model.expected[r].size() > 0) begin
          fail($sformatf(
               "ring %0d: %0d expected records never logged, first %s",
               r,
               model.expected[r].size(),
               record_text(
                   model.expected[r][0]
               )
               ));
          model.expected[r].delete();
        end
    endtask

    // Read the oldest record and pop it, then compare it with the head of its ring's queue when asked
    task pop_one(bit compare, output bit [31:0] info, output bit [63:0] addr);
      bit [31:0] lo;
      bit [31:0] hi;
      env.axil.read(RegErrInfo, info);
      env.axil.read(RegErrAddrLo, lo);
      env.axil.read(RegErrAddrHi, hi);
      if (info[31]) env.axil.write(RegErrCtrl, ErrPop);
      addr = {hi, lo};
      if (compare) compare_record(info, addr);
    endtask

    task pop_one_checked();
      bit [31:0] info;
      bit [63:0] addr;
      pop_one(1, info, addr);
    endtask

    function void compare_record(bit [31:0] info, bit [63:0] addr);
      int r = info[18:16];
      err_record_t rec;
      bit [31:0] mask = 32'hFFFF_FFFF;
      if (!info[31]) begin
        fail($sformatf("ERR_INFO %h without VALID while records are counted", info));
        return;
      end
      if (model.expected[r].size() == 0) begin
        fail($sformatf("record %h for ring %0d, none expected", info, r));
        return;
      end
      rec = model.expected[r].pop_front();
      if (!rec.known) return;
      if ((info & mask) != record_info(rec))
        fail($sformatf("ERR_INFO %h, expected %h (%s)", info, record_info(rec), record_text(rec)));
      else if (addr != (rec.has_addr ? rec.addr : 64'd0))
        fail(
            $sformatf(
            "ERR_ADDR %h, expected %h (%s)", addr, rec.has_addr ? rec.addr : 64'd0, record_text(rec)
            ));
      else $display("  record %s", record_text(rec));
    endfunction

    // One job of each error kind on ring r, in random order
    task error_jobs(int r);
      int order[6] = '{0, 1, 2, 3, 4, 5};
      isk_ring ring = env.rings[r];
      order.shuffle();
      foreach (order[k]) begin
        isk_job q[$];
        isk_job job;
        bit [63:0] slot = ring.sq_base + 64 * ring.prod[11:0];
        case (order[k])
          0: begin
            job = env.make_job(secp256k1, OpFmul, 0);
            q.push_back(job);
            env.submit(r, q, 0);
            env.mem.add_error(job.operand_addr[1] + 3, 1, RespSlverr, 1, 0);
            job.allowed = 32'(1) << StBusError;
          end
          1: begin
            job = env.make_job(secp256k1, OpFadd, 0);
            q.push_back(job);
            env.submit(r, q, 0);
            env.mem.add_error(job.operand_addr[0], 1, RespDecerr, 1, 0);
            job.allowed = 32'(1) << StBusError;
          end
          2: begin
            job = env.make_job(secp256k1, OpFmul, 0);
            q.push_back(job);
            env.submit(r, q, 0);
            env.mem.add_error(job.result_addr + 5, 1, $urandom_range(1) ? RespSlverr : RespDecerr,
                              0, 1);
            job.allowed = 32'(1) << StBusError;
          end
          3: begin
            job = env.make_job(secp256k1, OpFsqr, 0);
            job.allowed = 32'(1) << StDescError;
            job.check_untouched = 0;
            env.mem.add_error(slot + 16 * $urandom_range(3), 1, $urandom_range(1
                              ) ? RespSlverr : RespDecerr, 1, 0);
            q.push_back(job);
            env.submit(r, q, 0);
          end
          4: begin
            job = env.make_job(secp256k1, OpFadd, 0);
            job.skip_record = 1;
            env.mem.add_error(ring.cq_base + 16 * ring.prod[11:0], 16, $urandom_range(1
                              ) ? RespSlverr : RespDecerr, 0, 1);
            q.push_back(job);
            env.submit(r, q, 0);
          end
          default: begin
            job = env.make_job(secp256k1, OpFadd, 0, 0, GenQRange);
            env.predict(job);
            if (job.allowed != 32'(1) << StRange)
              fail($sformatf("model predicts mask %h for an out-of-range operand", job.allowed));
            q.push_back(job);
            env.submit(r, q, 0);
          end
        endcase
        kinds_seen[order[k]]++;

        // A good job between the faulty ones
        q.delete();
        q.push_back(env.make_job(secp256k1, OpFmul, 0));
        env.submit(r, q, 0);
      end
    endtask

    // Every error kind on two rings, then the log fields against the model
    task test_errlog_kinds();
      int rings[2] = '{1, 6};
      env.setup_ring(1, 16);
      env.setup_ring(6, 16, 1);
      load_field_context(1);
      foreach (rings[i]) set_irq_enable(rings[i], 3'b111);
      for (int round = 0; round < 2; round++) begin
        $display("round %0d: one fault of each kind on rings 1 and 6", round);
        foreach (rings[i]) error_jobs(rings[i]);
        foreach (rings[i])
        env.axil.write(env.rings[rings[i]].reg_addr(RingProd), 32'(env.rings[rings[i]].prod));
        env.drain(8'b0100_0010);
        env.mem.clear_errors();
        foreach (rings[i]) begin
          bit [31:0] irq;
          env.axil.read(env.rings[rings[i]].reg_addr(RingIrq), irq);
          if (!irq[2]) fail($sformatf("ring %0d: ERR not set after logged errors", rings[i]));
          if (!irq[1])
            fail($sformatf("ring %0d: CPL_ERR not set after a failed record write", rings[i]));
          if (!axi_vif.irq[rings[i]])
            fail($sformatf("irq[%0d] low with ERR set and enabled", rings[i]));
        end
        check_log();
        foreach (rings[i]) env.axil.write(env.rings[rings[i]].reg_addr(RingIrq), 32'h7);
      end
      foreach (rings[i]) begin
        env.axil.expect_reg(env.rings[rings[i]].reg_addr(RingIrq), 0, "IRQ after clearing", 32'h6);
        if (axi_vif.irq[rings[i]]) fail($sformatf("irq[%0d] high after clearing", rings[i]));
      end
      $display("a POP of an empty log");
      env.axil.write(RegErrCtrl, ErrPop);
      env.axil.expect_reg(RegErrStatus, 0, "ERR_STATUS after a POP of an empty log");
      foreach (kinds_seen[k])
        require(kinds_seen[k] == 4, $sformatf("error kind %0d injected %0d times", k, kinds_seen[k]
                ));
    endtask

    // Queue count descriptor reads that fail on ring r
    task desc_errors(int r, int count);
      isk_job q[$];
      isk_ring ring = env.rings[r];
      for (int i = 0; i < count; i++) begin
        isk_job job = quick_job();
        job.allowed = 32'(1) << StDescError;
        job.check_untouched = 0;
        q.push_back(job);
      end
      env.submit(r, q);
    endtask

    // Keep the records that fit after `held` records and drop the rest of a batch from the model
    function int drop_lost(int r, int held, int batch);
      int keep = LogDepth - held;
      int lost = 0;
      if (keep < 0) keep = 0;
      while (model.expected[r].size() > held + keep) begin
        void'(model.expected[r].pop_back());
        lost++;
      end
      return lost;
    endfunction

    task test_errlog_overflow();
      int r = 2;
      int lost;
      bit [31:0] status;
      err_record_t popped[$];
      err_record_t pushed_records[$];
      int pop_count = 0;
      env.setup_ring(r, 32);
      set_irq_enable(r, 3'b100);
      env.mem.add_error(env.rings[r].sq_base, 64 * 32, RespSlverr, 1, 0);

      $display("20 descriptor errors into an empty log");
      desc_errors(r, 20);
      env.drain(1 << r);
      lost = drop_lost(r, 0, 20);
      env.axil.read(RegErrStatus, status);
      if (status != {16'(lost), 7'd0, 1'b1, 8'd16})
        fail($sformatf(
             "ERR_STATUS %h after 20 errors, expected 16 records, OVERFLOW and %0d lost",
             status,
             lost
             ));
      if (!axi_vif.irq[r]) fail("irq low with ERR set and enabled");

      $display("popping 3 records, then CLEAR");
      for (int i = 0; i < 3; i++) pop_one_checked();
      env.axil.expect_reg(RegErrStatus, {16'(lost), 7'd0, 1'b1, 8'd13}, "ERR_STATUS after 3 pops");
      env.axil.write(RegErrCtrl, ErrClear);
      env.axil.expect_reg(RegErrStatus, 32'd13, "ERR_STATUS after CLEAR");

      $display("5 more errors into a log holding 13");
      desc_errors(r, 5);
      env.drain(1 << r);
      lost = drop_lost(r, 13, 5);
      env.axil.expect_reg(RegErrStatus, {16'(lost), 7'd0, 1'b1, 8'd16}, "ERR_STATUS after 5 more");
      check_log(lost, 1);
      env.axil.write(RegErrCtrl, ErrClear | ErrPop);
      env.axil.expect_reg(RegErrStatus, 0, "ERR_STATUS after CLEAR and POP of an empty log");

      $display("pops racing pushes into a full log");
      desc_errors(r, 16);
      env.drain(1 << r);
      void'(drop_lost(r, 0, 16));
      pushed_records = model.expected[r];
      model.expected[r].delete();
      traffic_on = 1;
      fork
        begin
          for (int w = 0; w < 4; w++) begin
            desc_errors(r, 12);
            env.drain(1 << r);
          end
          traffic_on = 0;
        end
        begin
          // Pop slower than descriptor errors arrive, so that the log stays full and loses records
          while (traffic_on) begin
            bit [31:0] info;
            bit [63:0] addr;
            repeat ($urandom_range(40)) @(posedge axi_vif.clk);
            pop_one(0, info, addr);
            popped.push_back('{info[12:0], info[18:16], info[23:20], info[25:24], info[26],
                             info[27], info[28], addr, info[31]});
            pop_count++;
          end
        end
      join
      for (int i = 0; i < model.expected[r].size(); i++)
        pushed_records.push_back(model.expected[r][i]);
      model.expected[r].delete();

      // Drain the rest of the log, then match what was popped as a subsequence of what was pushed
      env.axil.read(RegErrStatus, status);
      for (int i = 0; i < status[4:0]; i++) begin
        bit [31:0] info;
        bit [63:0] addr;
        pop_one(0, info, addr);
        popped.push_back('{info[12:0], info[18:16], info[23:20], info[25:24], info[26], info[27],
                         info[28], addr, info[31]});
      end
      begin
        int next = 0;
        int skipped = 0;
        int empty_pops = 0;
        foreach (popped[i]) begin
          if (!popped[i].known) begin
            empty_pops++;
            continue;
          end
          while (next < pushed_records.size() && record_info(
              pushed_records[next]
          ) != record_info(
              popped[i]
          )) begin
            next++;
            skipped++;
          end
          if (next == pushed_records.size()) begin
            fail($sformatf("popped record %s out of order or never pushed", record_text(popped[i])
                 ));
            break;
          end
          if (popped[i].addr != pushed_records[next].addr)
            fail($sformatf(
                 "popped record %s, expected address %h",
                 record_text(
                     popped[i]
                 ),
                 pushed_records[next].addr
                 ));
          next++;
        end
        skipped += pushed_records.size() - next;
        $display(
            "%0d records pushed, %0d popped, %0d pops of an empty log, %0d lost, lost count %0d",
            pushed_records.size(), popped.size() - empty_pops, empty_pops, skipped, status[31:16]);
        require(skipped > 0, "no record lost while pops raced pushes into a full log");
        if (status[31:16] != skipped)
          fail($sformatf(
               "lost count %0d, but %0d pushed records were never popped", status[31:16], skipped));
      end
      env.axil.write(RegErrCtrl, ErrClear);
      env.axil.expect_reg(RegErrStatus, 0, "ERR_STATUS at the end");
      env.mem.clear_errors();
      env.axil.write(env.rings[r].reg_addr(RingIrq), 32'h7);
      env.axil.expect_reg(env.rings[r].reg_addr(RingIrq), 0, "IRQ after clearing", 32'h7);
    endtask

    // Read or write one register in the first cycle after a reset
    task first_cycle_read(bit [11:0] addr, bit [31:0] value, string what);
      bit [31:0] data;
      axi_vif.rst_n <= 0;
      env.axil.idle();
      repeat (4) @(posedge axi_vif.clk);
      axi_vif.rst_n <= 1;
      axil_vif.araddr <= addr;
      axil_vif.arvalid <= 1;
      @(posedge axi_vif.clk);
      if (!axil_vif.arready) begin
        @(posedge axi_vif.clk);
        if (!axil_vif.arready)
          fail($sformatf("%s: read not accepted in the first cycle after reset", what));
      end
      while (!axil_vif.arready) @(posedge axi_vif.clk);
      axil_vif.arvalid <= 0;
      axil_vif.rready  <= 1;
      do @(posedge axi_vif.clk); while (!axil_vif.rvalid);
      data = axil_vif.rdata;
      axil_vif.rready <= 0;
      if (data != value)
        fail($sformatf("%s: read %h in the first cycle after reset, expected %h", what, data, value
             ));
      env.forget();
    endtask

    task check_coal_reset(bit [Rings-1:0] skip_enable = 0);
      env.axil.expect_reg(RegCoalTick, CoalTickReset, "COAL_TICK after reset");
      env.axil.expect_reg(RegErrStatus, 0, "ERR_STATUS after reset");
      env.axil.expect_reg(RegErrInfo, 0, "ERR_INFO after reset");
      for (int r = 0; r < Rings; r++) begin
        env.axil.expect_reg(env.rings[r].reg_addr(RingCoal), CoalReset, "COAL after reset");
        env.axil.expect_reg(env.rings[r].reg_addr(RingPending), 0, "PENDING after reset");
        env.axil.expect_reg(env.rings[r].reg_addr(RingIrq), 0, "IRQ after reset");
      end
      if (axi_vif.irq != 0) fail($sformatf("irq %h after reset", axi_vif.irq));
    endtask

    // Reset with records in the log, timers running and traffic in flight
    task test_reset_busy();
      bit [31:0] status;
      env.setup_ring(3, 32);
      env.setup_ring(5, 32, 1);
      env.axil.write(RegCoalTick, 100);
      set_coal(3, 50, 40);
      set_coal(5, 50, 40);
      set_irq_enable(5, 3'b111);
      env.mem.add_error(env.rings[3].sq_base, 64 * 32, RespDecerr, 1, 0);
      desc_errors(3, 6);
      env.drain(1 << 3);
      env.axil.read(RegErrStatus, status);
      if (status[4:0] != 6)
        fail($sformatf("ERR_STATUS %h before the reset, expected 6 records", status));
      begin
        isk_job q[$];
        for (int i = 0; i < 20; i++) q.push_back(quick_job());
        env.submit(5, q);
      end
      repeat ($urandom_range(20, 120)) @(posedge axi_vif.clk);
      for (int r = 0; r < Rings; r++)
        if (model.timer_on[r])
          $display("ring %0d timer running with PENDING %0d", r, model.state[r].pending);
      if (!model.timer_on[3]) fail("coverage: ring 3 timer not running at the reset");

      $display("reset, then ERR_STATUS in the first cycle");
      first_cycle_read(RegErrStatus, 0, "ERR_STATUS");
      env.mem.clear_errors();
      $display("reset, then COAL_TICK in the first cycle");
      first_cycle_read(RegCoalTick, CoalTickReset, "COAL_TICK");
      $display("reset, then the first-cycle ID read and IRQ_EN write");
      first_cycle_access();
      check_coal_reset();

      $display("traffic on reset settings");
      env.setup_ring(3, 16);
      env.setup_ring(5, 16, 1);
      set_irq_enable(3, 3'b001);
      set_irq_enable(5, 3'b001);
      traffic(8'b0010_1000, 4, 8, 400);
      settle(8'b0010_1000);
      model.summary("reset_busy");
      require(model.count_sets[3] + model.count_sets[5] >= 4, "fewer than 4 CPL sets after reset");
    endtask

    // Stop ring r after jobs quick jobs, write SIZE and read one index register at edge e + edge_after,
    // which returns the index before the write at the first edge and zero from the second
    task size_clear(int r, int jobs, bit [11:0] offset, string name, int edge_after);
      isk_ring ring = env.rings[r];
      env.set_ctrl(r, 1);
      submit_quick(r, jobs);
      env.set_ctrl(r, 0);
      expect_after_write($sformatf("SIZE written after %0d jobs, %s", jobs, name), ring.reg_addr(RingSize),
                         32'(ring.size), ring.reg_addr(offset), edge_after, edge_after == 1 ? 32'(ring.prod) : 32'h0,
                         32'h1FFF);
      ring.prod = 0;
      ring.comp = 0;
    endtask

    // Command writes and plain register writes, each read at the first and at the second edge after the
    // edge that takes the write
    task test_cmd_write_timing();
      int r = $urandom_range(Rings - 1);
      isk_ring ring = env.rings[r];
      int curve = named("secp160r1");
      bit [11:0] ctrl = ring.reg_addr(RingCtrl);
      bit [11:0] status = ring.reg_addr(RingStatus);
      bit [11:0] prod = ring.reg_addr(RingProd);
      bit [11:0] irq = ring.reg_addr(RingIrq);
      bit [31:0] ctrl_on = 32'h0000_F001;
      bit [31:0] ctrl_off = 32'h0000_F000;
      bit [31:0] ctrl_mask = 32'h0000_FF33;
      bit [31:0] status_mask = 32'h0000_1F03;
      env.setup_ring(r, 16, 0, 1, 16);
      $display("ring %0d: loading secp160r1 into contexts 1 and 2", r);
      env.load_curve(r, 1, curve);
      env.load_curve(r, 2, curve);

      $display("CTX_INVAL of idle VALID contexts");
      expect_after_write("CTX_INVAL of context 1, CTX_STATE", RegCtxInval, 32'h2, RegCtxState, 1, 32'h28, 32'h3C);
      expect_after_write("CTX_INVAL of context 2, CTX_STATE", RegCtxInval, 32'h4, RegCtxState, 2, 32'h0, 32'h3C);
      env.ctx_handle[1] = -1;
      env.ctx_handle[2] = -1;

      $display("ring %0d: CTRL clearing and setting ENABLE of an idle ring", r);
      expect_after_write("ENABLE cleared, STATUS", ctrl, ctrl_off, status, 1, 32'h1, status_mask);
      expect_after_write("ENABLE set, STATUS", ctrl, ctrl_on, status, 1, 32'h0, status_mask);
      expect_after_write("ENABLE cleared, STATUS", ctrl, ctrl_off, status, 2, 32'h0, status_mask);
      expect_after_write("ENABLE set, STATUS", ctrl, ctrl_on, status, 2, 32'h1, status_mask);
      expect_after_write("ENABLE cleared, CTRL", ctrl, ctrl_off, ctrl, 1, ctrl_on, ctrl_mask);
      expect_after_write("ENABLE set, CTRL", ctrl, ctrl_on, ctrl, 1, ctrl_off, ctrl_mask);
      expect_after_write("ENABLE cleared, CTRL", ctrl, ctrl_off, ctrl, 2, ctrl_off, ctrl_mask);
      expect_after_write("ENABLE set, CTRL", ctrl, ctrl_on, ctrl, 2, ctrl_on, ctrl_mask);

      // The abort clears ENABLE even when the write sets it
      $display("ring %0d: ABORT of an idle running ring", r);
      expect_after_write("ABORT with ENABLE written, CTRL", ctrl, ctrl_on | 32'h2, ctrl, 1, ctrl_on, ctrl_mask);
      env.axil.write(ctrl, ctrl_on);
      expect_after_write("ABORT with ENABLE written, CTRL", ctrl, ctrl_on | 32'h2, ctrl, 2, ctrl_off, ctrl_mask);
      env.axil.write(ctrl, ctrl_on);
      expect_after_write("ABORT with ENABLE written, STATUS", ctrl, ctrl_on | 32'h2, status, 2, 32'h0,
                         status_mask);
      env.axil.write(ctrl, ctrl_on);
      expect_after_write("ABORT alone, CTRL", ctrl, ctrl_off | 32'h2, ctrl, 2, ctrl_off, ctrl_mask);

      $display("ring %0d: accepted SIZE writes clear FETCH and COMP", r);
      size_clear(r, 3, RingFetch, "FETCH", 1);
      size_clear(r, 3, RingFetch, "FETCH", 2);
      size_clear(r, 2, RingComp, "COMP", 1);
      size_clear(r, 2, RingComp, "COMP", 2);
      size_clear(r, 1, RingProd, "PROD", 2);

      $display("ring %0d: plain registers PROD, LONG_LIMIT, IRQ and ERR_CTRL", r);
      expect_after_write("PROD of a stopped ring", prod, 32'h3, prod, 1, 32'h0, 32'h1FFF);
      expect_after_write("PROD of a stopped ring", prod, 32'h5, prod, 2, 32'h5, 32'h1FFF);
      env.axil.write(ring.reg_addr(RingSize), 32'(ring.size));
      expect_after_write("LONG_LIMIT", RegLongLimit, 32'h7, RegLongLimit, 1, 32'(LongLimitReset), 32'hF);
      expect_after_write("LONG_LIMIT", RegLongLimit, 32'h9, RegLongLimit, 2, 32'h9, 32'hF);
      env.axil.write(RegLongLimit, LongLimitReset);
      env.set_ctrl(r, 1);
      submit_quick(r, 1);
      expect_after_write("IRQ CPL acknowledged", irq, IrqCpl, irq, 1, IrqCpl, IrqCpl);
      submit_quick(r, 1);
      expect_after_write("IRQ CPL acknowledged", irq, IrqCpl, irq, 2, 32'h0, IrqCpl);
      env.mem.add_error(ring.sq_base, 64 * ring.size, RespSlverr, 1, 0);
      desc_errors(r, 2);
      env.drain(1 << r);
      env.mem.clear_errors();
      env.axil.expect_reg(RegErrStatus, 32'h2, "ERR_STATUS after two descriptor errors", 32'h1F);
      expect_after_write("ERR_CTRL.POP, ERR_STATUS", RegErrCtrl, ErrPop, RegErrStatus, 1, 32'h2, 32'h1F);
      expect_after_write("ERR_CTRL.POP, ERR_STATUS", RegErrCtrl, ErrPop, RegErrStatus, 2, 32'h0, 32'h1F);
      model.expected[r].delete();
    endtask

    // Take a PROD write of ring r at edge p and then, at edge p + offset, a CTRL write of ctrl_value
    // together with a read of FETCH. PROD's write response is taken as soon as it comes, so that the CTRL
    // write acts in the cycle that begins at its own edge.
    task race_stop(int r, bit [31:0] ctrl_value, int offset, output bit [31:0] fetch_read, output bit on_time);
      isk_ring ring = env.rings[r];
      bit aw_done = 0;
      bit w_done = 0;
      int edges = 0;
      int responses = 0;
      int prod_taken = -1;
      int prod_response = -1;
      int ctrl_taken = -1;
      int fetch_taken = -1;
      env.axil.lock.get();
      axil_vif.awaddr  <= ring.reg_addr(RingProd);
      axil_vif.wdata   <= 32'(ring.prod);
      axil_vif.wstrb   <= 4'hF;
      axil_vif.awvalid <= 1;
      axil_vif.wvalid  <= 1;
      axil_vif.bready  <= 1;
      while ((ctrl_taken < 0 || fetch_taken < 0) && edges < 1000) begin
        @(posedge axi_vif.clk);
        edges++;
        if (axil_vif.bvalid && axil_vif.bready) begin
          responses++;
          if (responses == 1) prod_response = edges;
        end
        if (axil_vif.awvalid && axil_vif.awready) begin
          aw_done = 1;
          axil_vif.awvalid <= 0;
        end
        if (axil_vif.wvalid && axil_vif.wready) begin
          w_done = 1;
          axil_vif.wvalid <= 0;
        end
        if (axil_vif.arvalid && axil_vif.arready) begin
          fetch_taken = edges;
          axil_vif.arvalid <= 0;
        end
        if (aw_done && w_done) begin
          if (prod_taken < 0) prod_taken = edges;
          else ctrl_taken = edges;
          aw_done = 0;
          w_done  = 0;
        end
        if (prod_taken >= 0 && edges == prod_taken + offset - 1) begin
          axil_vif.awaddr  <= ring.reg_addr(RingCtrl);
          axil_vif.wdata   <= ctrl_value;
          axil_vif.awvalid <= 1;
          axil_vif.wvalid  <= 1;
          axil_vif.araddr  <= ring.reg_addr(RingFetch);
          axil_vif.arvalid <= 1;
        end
      end

      // Take the read data and both write responses
      axil_vif.rready <= 1;
      do begin
        @(posedge axi_vif.clk);
        edges++;
        if (axil_vif.bvalid && axil_vif.bready) begin
          responses++;
          if (responses == 1) prod_response = edges;
        end
      end while (!axil_vif.rvalid && edges < 2000);
      fetch_read = axil_vif.rdata;
      axil_vif.rready <= 0;
      while (responses < 2 && edges < 2000) begin
        @(posedge axi_vif.clk);
        edges++;
        if (axil_vif.bvalid && axil_vif.bready) begin
          responses++;
          if (responses == 1) prod_response = edges;
        end
      end
      axil_vif.bready <= 0;
      env.axil.lock.put();
      on_time = prod_taken >= 0 && ctrl_taken == prod_taken + offset && fetch_taken == ctrl_taken &&
          prod_response >= 0 && prod_response <= ctrl_taken && responses == 2;
      if (!on_time)
        fail($sformatf(
             "ring %0d: PROD taken at edge %0d with its response at %0d, CTRL at %0d and FETCH read at %0d, not at PROD + %0d",
             r,
             prod_taken,
             prod_response,
             ctrl_taken,
             fetch_taken,
             offset
             ));
    endtask

    // Six FINVs on a fresh ring, then a stop taken offset edges after the PROD write with a read of FETCH
    // at the stop's edge. That read returns FETCH as of the cycle before the stop acts, so at most the
    // fetch decided in that cycle and the one that meets the stop in its own cycle come after it.
    task stop_race(int r, int curve, bit abort, int offset, ref int worst);
      isk_ring ring = env.rings[r];
      isk_job q[$];
      bit fetched_index[int];
      bit [31:0] fetch_read;
      bit [31:0] fetch;
      bit [31:0] comp;
      bit [31:0] status;
      bit [31:0] ctrl;
      bit on_time;
      int fetched;
      int checked;
      int ok = 0;
      int aborted = 0;
      longint start;
      string what = $sformatf("ENABLE cleared at PROD + %0d", offset);
      if (abort) what = $sformatf("ABORT at PROD + %0d", offset);
      env.setup_ring(r, 64, 0, 1, 16);
      ring.abort_tail = abort;
      for (int i = 0; i < 6; i++) begin
        isk_job job = env.make_job(curve, OpFinv, 0);
        env.predict(job);
        if (abort) job.allowed |= 32'(1) << StAborted;
        q.push_back(job);
      end
      env.submit(r, q, 0);
      env.slave.read_log_addr.delete();
      env.slave.read_log_len.delete();
      env.slave.read_log_cycle.delete();
      env.slave.log_reads = 1;
      race_stop(r, abort ? 32'h0000_F003 : 32'h0000_F000, offset, fetch_read, on_time);

      // Wait until the ring is stopped with nothing accepted
      start = env.cycle();
      do env.axil.read(ring.reg_addr(RingStatus), status);
      while ((status[1:0] != 0 || status[12:8] != 0) && env.cycle() - start < 200000);
      env.slave.log_reads = 0;
      if (status[1:0] != 0 || status[12:8] != 0) begin
        fail($sformatf("%s: ring %0d STATUS %h 200,000 cycles after the stop", what, r, status));
        env.report_rings();
        env.stop_after_hang();
      end

      // Count the descriptors read on m_axi
      foreach (env.slave.read_log_addr[i]) begin
        bit [63:0] lo = env.slave.read_log_addr[i];
        bit [63:0] hi = lo + env.slave.read_log_len[i];
        for (bit [63:0] a = lo & ~64'hF; a < hi; a += 16)
        if (a >= ring.sq_base && a < ring.sq_base + 64 * ring.size) fetched_index[int'((a-ring.sq_base)/64)] = 1;
      end
      fetched = fetched_index.num();
      for (int i = 0; i < fetched; i++)
      if (!fetched_index.exists(i)) fail($sformatf("%s: descriptor %0d not read, but a later one was", what, i));

      // Check the records of the fetched descriptors; the others must have none
      env.axil.read(ring.reg_addr(RingFetch), fetch);
      env.axil.read(ring.reg_addr(RingComp), comp);
      env.axil.read(ring.reg_addr(RingCtrl), ctrl);
      checked = env.jobs_checked;
      for (int i = 0; i < q.size(); i++) q[i].status = -1;
      env.collect(r);
      checked = env.jobs_checked - checked;
      foreach (q[i]) begin
        bit [63:0] slot = ring.cq_base + 16 * i;
        if (q[i].status == StOk) ok++;
        if (q[i].status == StAborted) aborted++;
        if (q[i].status < 0 && env.mem.beat_writes.exists(slot) && env.mem.beat_writes[slot] != 0)
          fail($sformatf("%s: record written for descriptor %0d, which COMP never passed", what, i));
      end
      ring.pending.delete();
      ring.abort_tail = 0;
      $display("  %s: FETCH read %0d at the stop's edge; %0d descriptors read, FETCH %0d, COMP %0d, %0d records (%0d OK, %0d ABORTED)",
               what, fetch_read[12:0], fetched, fetch[12:0], comp[12:0], checked, ok, aborted);
      if (fetched - int'(fetch_read[12:0]) > worst) worst = fetched - int'(fetch_read[12:0]);
      if (!on_time) return;
      if (fetched > fetch_read[12:0] + 2)
        fail($sformatf("%s: %0d descriptors fetched, FETCH read %0d at the stop's edge, more than 2 beyond it", what,
                       fetched, fetch_read[12:0]));
      if (fetched < fetch_read[12:0])
        fail($sformatf("%s: FETCH read %0d, but only %0d descriptors fetched", what, fetch_read[12:0], fetched));
      if (fetch[12:0] != 13'(fetched) || comp[12:0] != 13'(fetched) || checked != fetched)
        fail($sformatf("%s: %0d descriptors fetched, but FETCH %0d, COMP %0d and %0d records", what, fetched,
                       fetch[12:0], comp[12:0], checked));
      if (ctrl[0]) fail($sformatf("%s: ENABLE set after the ring stopped", what));
      if (abort ? ok + aborted != checked : ok != checked)
        fail($sformatf("%s: %0d OK and %0d ABORTED among %0d records", what, ok, aborted, checked));
    endtask

    // A stop that meets the first fetches of a ring, from the second to the ninth edge after PROD
    task test_stop_fetch_race();
      int r = $urandom_range(Rings - 1);
      int curve = named("secp160r1");
      int worst = 0;
      env.setup_ring(r, 64, 0, 1, 16);
      $display("ring %0d: loading secp160r1 into context 0", r);
      env.load_curve(r, 0, curve);
      for (int abort = 0; abort < 2; abort++) begin
        if (abort) $display("ring %0d: six FINVs, then ABORT with a FETCH read at its edge", r);
        else $display("ring %0d: six FINVs, then ENABLE cleared with a FETCH read at its edge", r);
        for (int offset = 2; offset <= 9; offset++) stop_race(r, curve, abort, offset, worst);
      end
      $display("at most %0d descriptors fetched beyond the FETCH read at the stop's edge", worst);
    endtask

    function longint cycle_budget(string name);
      case (name)
        "coal_count", "coal_timeout", "coal_both", "coal_change", "coal_ack_race": return 3_000_000;
        "coal_write_timing", "coal_read_edges": return 3_000_000;
        "errlog_kinds", "errlog_overflow", "reset_busy": return 3_000_000;
        "cmd_write_timing", "stop_fetch_race": return 3_000_000;
        default: return super.cycle_budget(name);
      endcase
    endfunction

    // Check the coalescing and error log registers every cycle. The top module calls this from a
    // process of its own, since a model forked by the test would be caught by a test's wait fork.
    task run_model();
      model.run();
    endtask

    task run(string name);
      case (name)
        "coal_count": test_coal_count();
        "coal_timeout": test_coal_timeout();
        "coal_both": test_coal_both();
        "coal_change": test_coal_change();
        "coal_ack_race": test_coal_ack_race();
        "coal_write_timing": test_coal_write_timing();
        "coal_read_edges": test_coal_read_edges();
        "errlog_kinds": test_errlog_kinds();
        "errlog_overflow": test_errlog_overflow();
        "reset_busy": test_reset_busy();
        "cmd_write_timing": test_cmd_write_timing();
        "stop_fetch_race": test_stop_fetch_race();
        default: super.run(name);
      endcase
    endtask
  endclass
endpackage
