// Top-level testbench
module tb;
  import isk_tb_pkg::*;
  import isk_tests_pkg::*;
  import isk_tests_f_pkg::*;
  import isk_model_pkg::*;
  import isk_tests_regs_pkg::*;
  import isk_tests_modexp_pkg::*;
  import isk_tests_ed_pkg::*;

  logic clk = 0;
  longint unsigned cycles = 0;
  longint unsigned max_cycles = 20_000_000;

  isk_axil_if axil (.clk(clk));
  isk_axi_if axi (.clk(clk));
  isk_stream_if key_bus (.clk(clk));
  isk_stream_if rng_bus (.clk(clk));

  assign key_bus.rst_n = axi.rst_n;
  assign rng_bus.rst_n = axi.rst_n;

  always #1 clk = ~clk;
  always @(posedge clk) cycles <= cycles + 1;

`ifdef ISK_BUILD_F
  isk_top_f dut (
`else
  isk_top_v dut (
`endif
      .clk           (clk),
      .rst_n         (axi.rst_n),
      .s_axil_awaddr (axil.awaddr),
      .s_axil_awvalid(axil.awvalid),
      .s_axil_awready(axil.awready),
      .s_axil_wdata  (axil.wdata),
      .s_axil_wstrb  (axil.wstrb),
      .s_axil_wvalid (axil.wvalid),
      .s_axil_wready (axil.wready),
      .s_axil_bresp  (axil.bresp),
      .s_axil_bvalid (axil.bvalid),
      .s_axil_bready (axil.bready),
      .s_axil_araddr (axil.araddr),
      .s_axil_arvalid(axil.arvalid),
      .s_axil_arready(axil.arready),
      .s_axil_rdata  (axil.rdata),
      .s_axil_rresp  (axil.rresp),
      .s_axil_rvalid (axil.rvalid),
      .s_axil_rready (axil.rready),
      .m_axi_awid    (axi.awid),
      .m_axi_awaddr  (axi.awaddr),
      .m_axi_awlen   (axi.awlen),
      .m_axi_awsize  (axi.awsize),
      .m_axi_awburst (axi.awburst),
      .m_axi_awvalid (axi.awvalid),
      .m_axi_awready (axi.awready),
      .m_axi_wdata   (axi.wdata),
      .m_axi_wstrb   (axi.wstrb),
      .m_axi_wlast   (axi.wlast),
      .m_axi_wvalid  (axi.wvalid),
      .m_axi_wready  (axi.wready),
      .m_axi_bid     (axi.bid),
      .m_axi_bresp   (axi.bresp),
      .m_axi_bvalid  (axi.bvalid),
      .m_axi_bready  (axi.bready),
      .m_axi_arid    (axi.arid),
      .m_axi_araddr  (axi.araddr),
      .m_axi_arlen   (axi.arlen),
      .m_axi_arsize  (axi.arsize),
      .m_axi_arburst (axi.arburst),
      .m_axi_arvalid (axi.arvalid),
      .m_axi_arready (axi.arready),
      .m_axi_rid     (axi.rid),
      .m_axi_rdata   (axi.rdata),
      .m_axi_rresp   (axi.rresp),
      .m_axi_rlast   (axi.rlast),
      .m_axi_rvalid  (axi.rvalid),
      .m_axi_rready  (axi.rready),
`ifdef ISK_BUILD_F
      .s_key_data    (key_bus.data),
      .s_key_last    (key_bus.last),
      .s_key_valid   (key_bus.valid),
      .s_key_ready   (key_bus.ready),
      .s_rng_data    (rng_bus.data),
      .s_rng_valid   (rng_bus.valid),
      .s_rng_ready   (rng_bus.ready),
`endif
      .irq           (axi.irq)
  );

`ifdef ISK_BUILD_F
  bind isk_top_f isk_top_chk u_chk (.*);
`else
  bind isk_top_v isk_top_chk u_chk (.*);
  assign key_bus.ready = 1'b0;
  assign rng_bus.ready = 1'b0;
`endif

`ifdef ISK_LANE_PROBE
  // Sum busy multiplier lanes
  initial lane_probe = 1;
  always @(posedge clk)
    lane_busy_total <= lane_busy_total + longint'($countones(
        dut.u_core.u_mmul.lane_busy
    ));

  // Time each multiplication from lane accept to first step and from last step to write grant. Only
  // elliptic-curve writes close a product, because long moves share the lane's write port.
  longint probe_products[4];
  longint probe_to_first[4];
  longint probe_to_write[4];
  longint probe_read_stalls[4];
  for (genvar l = 0; l < 4; l++) begin : g_lane_probe
    longint accept_at[6];
    longint last_at[$];
    initial begin
      probe_products[l] = 0;
      probe_to_first[l] = 0;
      probe_to_write[l] = 0;
      probe_read_stalls[l] = 0;
    end
    always @(posedge clk) begin
      if (dut.u_core.u_mmul.g_lane[l].u_lane.accept)
        accept_at[dut.u_core.u_mmul.g_lane[l].u_lane.pick_phase] = cycles;
      if (dut.u_core.u_mmul.g_lane[l].u_lane.issue_start)
        probe_to_first[l] += cycles + 1 - accept_at[dut.u_core.u_mmul.g_lane[l].u_lane.dq];
      if (dut.u_core.u_mmul.g_lane[l].u_lane.credit_take) last_at.push_back(cycles + 1);
      if (dut.u_core.u_mmul.g_lane[l].u_lane.ec_wr_valid && dut.u_core.u_mmul.g_lane[l].u_lane.ec_wr_ready &&
          dut.u_core.u_mmul.g_lane[l].u_lane.ec_wr_final) begin
        probe_to_write[l] += cycles - last_at.pop_front();
        probe_products[l]++;
      end
      if (dut.u_core.u_mmul.m_rd_valid[l] && !dut.u_core.u_mmul.m_rd_ready[l])
        probe_read_stalls[l]++;
    end
  end

  // Count refused ALU issues and bank conflicts
  longint probe_alu_stalls = 0;
  longint probe_conflicts = 0;
  always @(posedge clk) begin
    if (dut.u_core.u_seq.m_alu_valid && !dut.u_core.u_seq.m_alu_ready) probe_alu_stalls++;
    probe_conflicts += $countones(dut.u_core.u_opm.bank_conflict);
  end

  // Time long products and mark each binding's first and last product steps
  for (genvar l = 0; l < `ISK_LANES; l++) begin : g_long_lane
    for (genvar c = 0; c < `ISK_LCTXS; c++) begin : g_long_ctx
      localparam int Context = l * `ISK_LCTXS + c;
      wire step_grant = dut.u_core.u_mmul.g_lane[l].u_lane.g_long.u_long.g_ctx[c].u_ctx.step_grant;
      wire first_step = step_grant && dut.u_core.u_mmul.g_lane[l].u_lane.g_long.u_long.g_ctx[c].u_ctx.step_first &&
          !dut.u_core.u_mmul.g_lane[l].u_lane.g_long.u_long.g_ctx[c].u_ctx.pass_reg &&
          dut.u_core.u_mmul.g_lane[l].u_lane.g_long.u_long.g_ctx[c].u_ctx.chunk_reg == 4'd0;
      wire last_step = step_grant && dut.u_core.u_mmul.g_lane[l].u_lane.g_long.u_long.g_ctx[c].u_ctx.prod_last_step;
      wire row_write = dut.u_core.u_mmul.g_lane[l].u_lane.g_long.u_long.g_ctx[c].u_ctx.st_en &&
          dut.u_core.u_mmul.g_lane[l].u_lane.g_long.u_long.g_ctx[c].u_ctx.st_we &&
          dut.u_core.u_mmul.g_lane[l].u_lane.g_long.u_long.g_ctx[c].u_ctx.out_valid &&
          dut.u_core.u_mmul.g_lane[l].u_lane.g_long.u_long.g_ctx[c].u_ctx.out_last;
      wire op_pop = dut.u_core.u_mmul.g_lane[l].u_lane.g_long.u_long.g_ctx[c].u_ctx.queue_pop;
      wire [`ISK_UOP_OP_W-1:0] op = dut.u_core.u_mmul.g_lane[l].u_lane.g_long.u_long.g_ctx[c].u_ctx.head_op;
      longint first_at = -1;
      longint last_at = -1;
      longint steps = 0;
      bit writing = 0;
      bit chained = 0;
      always @(posedge clk) begin
        longint gap;

        // Start a binding, and break the chain at any micro-op but a product
        if (op_pop && op == `ISK_UOP_LBIND) begin
          long_lane.delete(Context);
          long_first_at.delete(Context);
          long_first_busy.delete(Context);
          long_last_at.delete(Context);
          long_last_busy.delete(Context);
        end
        if (op_pop && op != `ISK_UOP_LMUL) chained = 0;

        // Count the tail behind the previous product at the next one's first step
        if (first_step) begin
          if (chained) begin
            gap = cycles - last_at - 1;
            long_tail += gap;
            if (gap > long_tail_peak) long_tail_peak = gap;
            long_chained++;
          end
          chained  = 0;
          first_at = cycles;
          steps    = 0;
          if (!long_first_at.exists(Context)) begin
            long_lane[Context]       = l;
            long_first_at[Context]   = cycles;
            long_first_busy[Context] = lane_busy_total;
          end
        end
        if (step_grant) steps++;

        // Close the product at its last step and at its last result row
        if (last_step) begin
          gap = cycles - first_at + 1;
          long_span += gap;
          if (gap > long_span_peak) long_span_peak = gap;
          long_steps += steps;
          long_products++;
          last_at = cycles;
          writing = 1;
          long_last_at[Context] = cycles;
          long_last_busy[Context] = lane_busy_total;
        end
        if (writing && row_write) begin
          long_to_write += cycles - last_at;
          long_writes++;
          writing = 0;
          chained = 1;
        end
      end
    end
  end

  // Report the whole run, context loads included
  final begin
    longint products = 0;
    longint to_first = 0;
    longint to_write = 0;
    longint read_stalls = 0;
    for (int l = 0; l < 4; l++) begin
      products += probe_products[l];
      to_first += probe_to_first[l];
      to_write += probe_to_write[l];
      read_stalls += probe_read_stalls[l];
    end
    if (products != 0)
      $display("probe: %0d products, accept to first step %0.2f, last step to write grant %0.2f cycles",
               products, 1.0 * to_first / products, 1.0 * to_write / products);
    $display("probe: lane read stalls %0d, ALU issue stalls %0d, bank conflict cycles %0d", read_stalls,
             probe_alu_stalls, probe_conflicts);
  end
`endif

`ifdef ISK_CT_PROBE
  // Record every micro-op the sequencer issues, with its issue cycle, and the probed job's start and done
  localparam int AuxUnits = `ISK_AUX_UNITS;
  initial probe_built = 1;

  // Record the first source of an LMUL that names a MODEXP table entry (v3 to v18) as TablePick. The index
  // mode fills in the entry from the exponent's digit, and the lane reads every entry in the same cycles, so
  // the entry number is data rather than timing.
  localparam int TablePick = 'hFF;
  wire long_table_pick = dut.u_core.u_seq.m_mul_op == `ISK_UOP_LMUL && dut.u_core.u_seq.m_mul_srca >= 3 &&
      dut.u_core.u_seq.m_mul_srca <= 18;
  always @(posedge clk) begin
    if (dut.u_core.u_seq.s_start_valid && dut.u_core.u_seq.s_start_ready)
      probe_job(cycles, 1, int'(dut.u_core.u_seq.s_start_slot));
    if (dut.u_core.u_seq.m_job_done_valid) probe_job(cycles, 0, int'(dut.u_core.u_seq.m_job_done_slot));
    if (dut.u_core.u_seq.m_mul_valid && dut.u_core.u_seq.m_mul_ready && !dut.u_core.u_seq.m_mul_long)
      probe_issue(cycles, 0, 'h20, int'(dut.u_core.u_seq.m_mul_dst), int'(dut.u_core.u_seq.m_mul_srca),
                  int'(dut.u_core.u_seq.m_mul_srcb), int'(dut.u_core.u_seq.m_mul_msel));
    if (dut.u_core.u_seq.m_mul_valid && dut.u_core.u_seq.m_mul_ready && dut.u_core.u_seq.m_mul_long)
      probe_issue(cycles, 0, int'(dut.u_core.u_seq.m_mul_op), int'(dut.u_core.u_seq.m_mul_dst),
                  long_table_pick ? TablePick : int'(dut.u_core.u_seq.m_mul_srca), int'(dut.u_core.u_seq.m_mul_srcb),
                  int'({dut.u_core.u_seq.m_mul_lane, dut.u_core.u_seq.m_mul_lctx, dut.u_core.u_seq.m_mul_imm,
                        dut.u_core.u_seq.m_mul_msel}));
    if (dut.u_core.u_seq.m_alu_valid && dut.u_core.u_seq.m_alu_ready)
      probe_issue(cycles, 1, int'(dut.u_core.u_seq.m_alu_op), int'(dut.u_core.u_seq.m_alu_dst),
                  int'(dut.u_core.u_seq.m_alu_srca), int'(dut.u_core.u_seq.m_alu_srcb),
                  int'(dut.u_core.u_seq.m_alu_imm));
    for (int unit = 0; unit < AuxUnits; unit++)
      if (dut.u_core.u_seq.m_aux_valid[unit] && dut.u_core.u_seq.m_aux_ready[unit])
        probe_issue(cycles, 2 + unit, int'(dut.u_core.u_seq.m_aux_op), int'(dut.u_core.u_seq.m_aux_dst),
                    int'(dut.u_core.u_seq.m_aux_srca), int'(dut.u_core.u_seq.m_aux_srcb),
                    int'(dut.u_core.u_seq.m_aux_imm));
  end
`endif

`ifdef ISK_HANG_PROBE
  // Engine state for hang reports
  localparam int Slots = `ISK_SLOTS;
  localparam int RingCount = `ISK_RINGS;
  initial hang_probe = 1;

  logic [Slots-1:0] job_active;
  logic [Slots-1:0] job_ended;
  logic [Slots-1:0] job_killed;
  logic [Slots-1:0] job_stop;
  logic [Slots-1:0] job_secret;
  logic [Slots-1:0] job_scrubbed;
  logic [Slots-1:0] job_scal_busy;
  logic [11:0] job_pc[Slots];
  logic [5:0] job_inflight[Slots];
  logic [3:0] job_status[Slots];
  logic [3:0] job_window[Slots];
  logic [12:0] coal_pending[RingCount];
  logic [16:0] coal_timer[RingCount];
  logic [12:0] coal_count[RingCount];
  logic [15:0] coal_timeout[RingCount];

  for (genvar s = 0; s < Slots; s++) begin : g_job_probe
    assign job_active[s] = dut.u_core.u_seq.g_job[s].u_job.active_reg;
    assign job_ended[s] = dut.u_core.u_seq.g_job[s].u_job.ended_reg;
    assign job_killed[s] = dut.u_core.u_seq.g_job[s].u_job.killed_reg;
    assign job_stop[s] = dut.u_core.u_seq.g_job[s].u_job.u_window.stop_reg;
    assign job_secret[s] = dut.u_core.u_seq.g_job[s].u_job.u_score.secret_reg;
    assign job_scrubbed[s] = dut.u_core.u_seq.g_job[s].u_job.u_score.scrub_issued_reg;
    assign job_scal_busy[s] = dut.u_core.u_seq.g_job[s].u_job.u_score.scal_busy_reg;
    assign job_pc[s] = 12'(dut.u_core.u_seq.g_job[s].u_job.fpc_reg);
    assign job_inflight[s] = 6'(dut.u_core.u_seq.g_job[s].u_job.u_score.inflight_reg);
    assign job_status[s] = 4'(dut.u_core.u_seq.g_job[s].u_job.status_reg);
    assign job_window[s] = 4'(dut.u_core.u_seq.g_job[s].u_job.u_window.occ_reg);
  end

  for (genvar r = 0; r < RingCount; r++) begin : g_coal_probe
    assign coal_pending[r] = 13'(dut.u_core.u_regs.u_coal.g_ring[r].pending_reg);
    assign coal_timer[r] = 17'(dut.u_core.u_regs.u_coal.g_ring[r].timer_reg);
    assign coal_count[r] = 13'(dut.u_core.u_regs.u_coal.g_ring[r].count_reg);
    assign coal_timeout[r] = 16'(dut.u_core.u_regs.u_coal.g_ring[r].timeout_reg);
  end

  always @(posedge clk)
    if (hang_probe_ask) begin
      // Print the ring pointers and slot bookkeeping
      $display("  engine at cycle %0d:", cycles);
      for (int r = 0; r < RingCount; r++) begin
        $write("  isk_ring %0d: state %0d fetch %h comp %h count %0d", r,
               dut.u_core.u_ring.state_reg[r], dut.u_core.u_ring.issue_reg[r],
               dut.u_core.u_ring.comp_reg[r], dut.u_core.u_ring.count_reg[r]);
        $display(" head %0d start %0d tail %0d fence %0b cpl_busy %0b", dut.u_core.u_ring.head_reg[r],
                 dut.u_core.u_ring.start_reg[r], dut.u_core.u_ring.tail_reg[r],
                 dut.u_core.u_ring.fence_reg[r], dut.u_core.u_ring.cpl_busy_reg[r]);
        $display("  isk_regs ring %0d: irq %b irq_en %b, coalescing pending %0d count %0d timeout %0d timer %0d",
                 r, dut.u_core.u_regs.irq_reg[r], dut.u_core.u_regs.irq_en_reg[r], coal_pending[r],
                 coal_count[r], coal_timeout[r], coal_timer[r]);
      end
      $display("  isk_ring slots: busy %b fetched %b issued %b started %b done %b desc_error %b",
               dut.u_core.u_ring.slot_busy_reg, dut.u_core.u_ring.slot_fetched_reg,
               dut.u_core.u_ring.slot_issued_reg, dut.u_core.u_ring.slot_started_reg,
               dut.u_core.u_ring.slot_done_reg, dut.u_core.u_ring.slot_desc_error_reg);
      $display("  isk_ring stages: fetch %0b/%0b start %0b completion %0b/%0b kill %b",
               dut.u_core.u_ring.fa_valid_reg, dut.u_core.u_ring.fb_valid_reg,
               dut.u_core.u_ring.sv_valid_reg, dut.u_core.u_ring.ca_valid_reg,
               dut.u_core.u_ring.cb_valid_reg, dut.u_core.u_ring.kill_mask_reg);

      // Print every job slot that holds a job
      for (int s = 0; s < Slots; s++)
        if (dut.u_core.u_ring.slot_busy_reg[s] || job_active[s]) begin
          $write("  slot %0d: ring %0d, isk_seq active %0b ended %0b killed %0b stop %0b pc %h", s,
                 dut.u_core.u_ring.slot_ring_reg[s], job_active[s], job_ended[s], job_killed[s],
                 job_stop[s], job_pc[s]);
          $display(" in flight %0d window %b status %0d secret %0b scrubbed %0b scalar busy %0b",
                   job_inflight[s], job_window[s], job_status[s], job_secret[s], job_scrubbed[s],
                   job_scal_busy[s]);
        end

      // Print the bus and scalar unit queues
      $display("  isk_dma: stages %0b%0b%0b%0b%0b, load credit %0d, store credit %0d",
               dut.u_core.u_dma.u_decode.a_valid_reg, dut.u_core.u_dma.u_decode.r_valid_reg,
               dut.u_core.u_dma.u_decode.b_valid_reg, dut.u_core.u_dma.u_decode.c_valid_reg,
               dut.u_core.u_dma.u_decode.d_valid_reg, dut.u_core.u_dma.u_decode.ld_credit_reg,
               dut.u_core.u_dma.u_decode.st_credit_reg);
      $display("  isk_dma_rd: load contexts %0d %0d %0d %0d, fetches %b, reads %0d, ar %0b",
               dut.u_core.u_dma.u_rd.ctx_state_reg[0], dut.u_core.u_dma.u_rd.ctx_state_reg[1],
               dut.u_core.u_dma.u_rd.ctx_state_reg[2], dut.u_core.u_dma.u_rd.ctx_state_reg[3],
               dut.u_core.u_dma.u_rd.u_fetch.fetch_busy_reg, dut.u_core.u_dma.u_rd.reads_reg,
               dut.u_core.u_dma.u_rd.ar_valid_reg);
      $display("  isk_dma_wr: queue %0d, job %0d, record pending %0b, writes %0d, ids %b, aw %0b w %0b",
               dut.u_core.u_dma.u_wr.q_count_reg, dut.u_core.u_dma.u_wr.job_reg,
               dut.u_core.u_dma.u_wr.cpl_pend_reg, dut.u_core.u_dma.u_wr.writes_reg,
               dut.u_core.u_dma.u_wr.id_busy_reg, dut.u_core.u_dma.u_wr.aw_valid_reg,
               dut.u_core.u_dma.u_wr.w_valid_reg);
      $display("  isk_scal: operand queue %0d, NEXTD queue %0d, state %0d, slot %0d",
               dut.u_core.u_scal.opq_count_reg, dut.u_core.u_scal.ndq_count_reg,
               dut.u_core.u_scal.state_reg, dut.u_core.u_scal.slot_reg);
`ifdef ISK_BUILD_F
      $display("  isk_scal entropy: words queued %0d, draws queued %0d, state %0d, slot %0d",
               dut.u_core.u_scal.g_entropy.u_full.u_rng.count_reg,
               dut.u_core.u_scal.g_entropy.u_full.u_ent.queue_count_reg,
               dut.u_core.u_scal.g_entropy.u_full.u_ent.state_reg,
               dut.u_core.u_scal.g_entropy.u_full.u_ent.slot_reg);
`endif
      $display("  m_axi valid/ready: ar %0b/%0b r %0b/%0b aw %0b/%0b w %0b/%0b b %0b/%0b", axi.arvalid,
               axi.arready, axi.rvalid, axi.rready, axi.awvalid, axi.awready, axi.wvalid, axi.wready,
               axi.bvalid, axi.bready);
      hang_probe_ask = 0;
    end
`endif

  // Time the watched ring's descriptor fetches and record writes
  always @(posedge clk) begin
    if (axi.rst_n && axi.arvalid && axi.arready) watch_bus(cycles, axi.araddr, 0);
    if (axi.rst_n && axi.awvalid && axi.awready) watch_bus(cycles, axi.awaddr, 1);
    if (axi.rst_n && axi.rvalid && axi.rready) watch_read_beat(cycles);
  end

  isk_env env;
  isk_tests_f tests_f;
  bit env_ready = 0;
  bit test_started = 0;

  // Run the memory model in its own process so that a test's disable fork never reaches it
  initial begin
    wait (env_ready);
    env.slave.run();
  end

  // Run the stream drivers, the key search and the progress watchdog the same way
  initial begin
    wait (env_ready);
    fork
      env.leaks.run();
      env.keys.count_cycles();
      env.watch();
    join_none
    if (full_build)
      fork
        env.rng.run();
      join_none
  end

  // Run the register model from the first cycle of the test, apart from the test's own processes
  initial begin
    wait (test_started);
    tests_f.run_model();
  end

  // Flush the log now and then so that progress shows while a test runs
  initial
    forever begin
      repeat (20000) @(posedge clk);
      $fflush();
    end

  // Stop a hung test
  initial begin
    wait (env_ready);
    wait (cycles >= max_cycles);
    fail($sformatf("hang: cycle limit %0d reached", max_cycles));
    $display("  last read %s, last write %s", env.slave.last_read, env.slave.last_write);
    $display("test failed: 0 passed, 1 failed");
    $fatal(1, "cycle limit");
  end

  initial begin
    string name = "reg_reset";
    longint seed = 1;
    int reset_cycles;
    void'($value$plusargs("TEST=%s", name));
    void'($value$plusargs("SEED=%d", seed));
    process::self().srandom(int'(seed));
    isk_model_seed(seed);
    isk_model_rng_seed(seed);
`ifdef ISK_BUILD_F
    full_build = 1;
`endif
    isk_model_set_full(int'(full_build));
    $display("test %s, seed %0d", name, seed);

    // Reset with every input idle
    axi.rst_n = 0;
    axil.awvalid = 0;
    axil.wvalid = 0;
    axil.arvalid = 0;
    axil.bready = 0;
    axil.rready = 0;
    env = new(axi, axil);
    env.attach_streams(key_bus, rng_bus);
    env.slave.trace = $test$plusargs("AXI_TRACE");
    void'($value$plusargs("HANG_CYCLES=%d", env.hang_cycles));
    env_ready = 1;
    tests_f = new(env);
    max_cycles = tests_f.cycle_budget(name);
    void'($value$plusargs("MAX_CYCLES=%d", max_cycles));
    reset_cycles = tests_f.first_reset_cycles(name);
    void'($value$plusargs("RESET_CYCLES=%d", reset_cycles));
    if (reset_cycles < 1) reset_cycles = 1;
    $display("rst_n low for %0d cycles from power-up", reset_cycles);
    repeat (reset_cycles) @(posedge clk);
    axi.rst_n <= 1;
    @(posedge clk);

    test_started = 1;
    tests_f.run(name);
    repeat (20) @(posedge clk);
    $display("test %s: %0d jobs checked, %0d errors, peak %0d reads and %0d writes outstanding",
             name, env.jobs_checked, errors, env.slave.peak_reads, env.slave.peak_writes);
    if (full_build)
      $display("test %s: %0d write beats and %0d register reads searched for %0d keys and %0d exponents", name,
               env.leaks.beats, env.leaks.reads, env.leaks.keys, env.leaks.secrets);
    if (errors == 0) $display("1 passed, 0 failed");
    else $display("0 passed, 1 failed");
    if (errors != 0) $fatal(1, "test %s failed", name);
    $finish;
  end
endmodule
