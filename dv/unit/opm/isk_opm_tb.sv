// Operand memory unit test
`include "isk_defs.vh"

module isk_opm_tb;

  localparam integer PORTS = `ISK_OPM_PORTS;
  localparam integer WPORTS = `ISK_OPM_WPORTS;
  localparam integer BANKS = `ISK_BANKS;
  localparam integer SLOT_W = `ISK_SLOT_W;
  localparam integer REG_W = `ISK_REG_IDX_W;
  localparam integer BEAT_IDX_W = `ISK_BEAT_IDX_W;
  localparam integer BEAT_W = `ISK_BEAT_W;
  localparam integer RD_LAT = `ISK_OPM_RD_LAT;
  localparam integer CYCLES_PER_PHASE = 20000;
  localparam integer READ_WAIT_LIMIT = 2000;

  logic                        clk = 1'b0;
  logic                        rst_n = 1'b0;
  logic [           PORTS-1:0] s_req_valid;
  logic [           PORTS-1:0] s_req_ready;
  logic [    PORTS*SLOT_W-1:0] s_req_slot;
  logic [     PORTS*REG_W-1:0] s_req_reg;
  logic [PORTS*BEAT_IDX_W-1:0] s_req_beat;
  logic [    PORTS*BEAT_W-1:0] s_req_wdata;
  logic [           PORTS-1:0] s_req_final;
  logic [           PORTS-1:0] s_rsp_valid;
  logic [    PORTS*BEAT_W-1:0] s_rsp_data;
  logic [           BANKS-1:0] m_ev_valid;
  logic [           BANKS-1:0] m_ev_we;
  logic [    BANKS*SLOT_W-1:0] m_ev_slot;
  logic [     BANKS*REG_W-1:0] m_ev_reg;
  logic [           BANKS-1:0] bank_busy;
  logic [           BANKS-1:0] bank_conflict;

  isk_opm u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_req_valid  (s_req_valid),
      .s_req_ready  (s_req_ready),
      .s_req_slot   (s_req_slot),
      .s_req_reg    (s_req_reg),
      .s_req_beat   (s_req_beat),
      .s_req_wdata  (s_req_wdata),
      .s_req_final  (s_req_final),
      .s_rsp_valid  (s_rsp_valid),
      .s_rsp_data   (s_rsp_data),
      .m_ev_valid   (m_ev_valid),
      .m_ev_we      (m_ev_we),
      .m_ev_slot    (m_ev_slot),
      .m_ev_reg     (m_ev_reg),
      .bank_busy    (bank_busy),
      .bank_conflict(bank_conflict)
  );

  always #5 clk = ~clk;

  // Scoreboard state
  typedef struct {
    longint            due;
    logic [BEAT_W-1:0] data;
    bit                known;
  } expect_t;

  logic    [BEAT_W-1:0] model              [int];
  expect_t              pending            [PORTS] [$];
  longint               cycle = 0;
  longint               issued             [PORTS];
  longint               granted            [PORTS];
  longint               returned           [PORTS];
  longint               wait_now           [PORTS];
  longint               max_read_wait = 0;
  longint               max_write_wait = 0;
  longint               checked_reads = 0;
  longint               conflicts = 0;
  int                   passed = 0;
  int                   failed = 0;
  int                   errors = 0;
  int                   write_pct = 5;
  int                   read_pct = 30;
  int                   slot_span = 4;
  bit                   draining = 1'b0;
  bit                   filling = 1'b0;
  bit                   took               [PORTS];
  bit                   write_held         [BANKS];
  bit                   read_held          [BANKS];
  longint               alu_passes = 0;

  function automatic int key(input logic [SLOT_W-1:0] slot, input logic [REG_W-1:0] register,
                             input logic [BEAT_IDX_W-1:0] beat);
    return {slot, register, beat};
  endfunction

  // Register r of slot s lives in bank (r + s) mod 4
  function automatic int bank_of(input int port);
    return int'(2'(s_req_reg[port*REG_W+:2] + s_req_slot[port*SLOT_W+:2]));
  endfunction

  function automatic logic [BEAT_W-1:0] stored(input int port, input logic [BEAT_W-1:0] data);
    if (s_req_beat[port*BEAT_IDX_W+:BEAT_IDX_W] == 2'd2) return {192'b0, data[63:0]};
    return data;
  endfunction

  task automatic error(input string text);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, text);
  endtask

  // Drive new requests between edges
  task automatic drive();
    if (filling) return;
    for (int p = 0; p < PORTS; p++) begin
      if (s_req_valid[p] && !took[p]) continue;
      took[p] = 1'b0;
      s_req_valid[p] = 1'b0;
      if (draining) continue;
      if ($urandom_range(99) < (p < WPORTS ? write_pct : read_pct)) begin
        s_req_valid[p] = 1'b1;
        s_req_slot[p*SLOT_W+:SLOT_W] = SLOT_W'($urandom_range(slot_span - 1));
        s_req_reg[p*REG_W+:REG_W] = REG_W'($urandom);
        s_req_beat[p*BEAT_IDX_W+:BEAT_IDX_W] = BEAT_IDX_W'($urandom_range(2));
        s_req_final[p] = 1'($urandom);
        for (int w = 0; w < BEAT_W / 32; w++) s_req_wdata[p*BEAT_W+w*32+:32] = $urandom;
        issued[p]++;
      end
    end
  endtask

  // Check grants, events and responses at each edge
  task automatic check_edge();
    if (rst_n) begin
      cycle++;
      for (int b = 0; b < BANKS; b++) begin
        int grants = 0;
        bit exp_ev = 1'b0;
        bit exp_we = 1'b0;
        logic [SLOT_W-1:0] exp_slot = '0;
        logic [REG_W-1:0] exp_reg = '0;
        bit waiting = 1'b0;
        for (int p = 0; p < PORTS; p++) begin
          if (!s_req_valid[p] || bank_of(p) != b) continue;
          if (!s_req_ready[p]) begin
            waiting = 1'b1;
            continue;
          end
          grants++;
          exp_ev   = s_req_final[p];
          exp_we   = p < WPORTS;
          exp_slot = s_req_slot[p*SLOT_W+:SLOT_W];
          exp_reg  = s_req_reg[p*REG_W+:REG_W];
        end
        if (grants > 1) error($sformatf("bank %0d granted %0d requests", b, grants));
        if (waiting && grants == 0) error($sformatf("bank %0d idle with a request waiting", b));
        if (waiting) conflicts++;
        if (bank_conflict[b] != waiting) error($sformatf("bank %0d conflict flag wrong", b));
        if (m_ev_valid[b] != exp_ev) error($sformatf("bank %0d event valid wrong", b));
        if (exp_ev && (m_ev_we[b] != exp_we || m_ev_slot[b*SLOT_W+:SLOT_W] != exp_slot ||
                       m_ev_reg[b*REG_W+:REG_W] != exp_reg))
          error($sformatf("bank %0d event payload wrong", b));
      end

      // Check the bank order: ALU reads, writes, other reads, unless a write or another read
      // was refused on the bank in the last cycle
      for (int b = 0; b < BANKS; b++) begin
        bit alu_wants = 1'b0;
        bit write_wants = 1'b0;
        int winner = -1;
        for (int p = 0; p < PORTS; p++) begin
          if (!s_req_valid[p] || bank_of(p) != b) continue;
          if (s_req_ready[p]) winner = p;
          if (p < WPORTS) write_wants = 1'b1;
          if (p == `ISK_OPM_P_ALU_RA || p == `ISK_OPM_P_ALU_RB) alu_wants = 1'b1;
        end
        if (winner >= WPORTS && write_wants) begin
          if (!alu_wants || write_held[b])
            error($sformatf("read port %0d granted over a write on bank %0d", winner, b));
          else alu_passes++;
        end
        if (winner >= 0 && winner < WPORTS && alu_wants && !write_held[b])
          error($sformatf("write port %0d granted over an ALU read on bank %0d", winner, b));
        if (winner >= WPORTS && winner != `ISK_OPM_P_ALU_RA && winner != `ISK_OPM_P_ALU_RB &&
            alu_wants && !read_held[b])
          error($sformatf("read port %0d granted over an ALU read on bank %0d", winner, b));
      end

      // Note the banks where a read kept a write waiting, or an ALU read kept another read waiting
      for (int b = 0; b < BANKS; b++) begin
        bit write_wants = 1'b0;
        bit other_wants = 1'b0;
        bit alu_won = 1'b0;
        bit read_won = 1'b0;
        for (int p = 0; p < PORTS; p++) begin
          if (!s_req_valid[p] || bank_of(p) != b) continue;
          if (p < WPORTS) write_wants = 1'b1;
          else if (p == `ISK_OPM_P_ALU_RA || p == `ISK_OPM_P_ALU_RB) alu_won |= s_req_ready[p];
          else other_wants = 1'b1;
          if (p >= WPORTS) read_won |= s_req_ready[p];
        end
        write_held[b] = read_won && write_wants;
        read_held[b]  = alu_won && other_wants && !read_held[b];
      end

      // Apply grants to the model
      for (int p = 0; p < PORTS; p++) begin
        if (!s_req_valid[p]) continue;
        if (!s_req_ready[p]) begin
          wait_now[p]++;
          continue;
        end
        granted[p]++;
        took[p] = 1'b1;
        if (p < WPORTS) begin
          if (wait_now[p] > max_write_wait) max_write_wait = wait_now[p];
          model[key(
              s_req_slot[p*SLOT_W+:SLOT_W],
              s_req_reg[p*REG_W+:REG_W],
              s_req_beat[p*BEAT_IDX_W+:BEAT_IDX_W]
          )] = stored(
              p, s_req_wdata[p*BEAT_W+:BEAT_W]
          );
        end else begin
          expect_t e;
          int k = key(
              s_req_slot[p*SLOT_W+:SLOT_W],
              s_req_reg[p*REG_W+:REG_W],
              s_req_beat[p*BEAT_IDX_W+:BEAT_IDX_W]
          );
          if (wait_now[p] > max_read_wait) max_read_wait = wait_now[p];
          e.due   = cycle + RD_LAT;
          e.known = model.exists(k);
          e.data  = e.known ? model[k] : '0;
          pending[p].push_back(e);
        end
        wait_now[p] = 0;
      end

      // Compare responses
      for (int p = WPORTS; p < PORTS; p++) begin
        if (!s_rsp_valid[p]) continue;
        if (pending[p].size() == 0) begin
          error($sformatf("port %0d response without a request", p));
          continue;
        end
        begin
          expect_t e = pending[p].pop_front();
          returned[p]++;
          if (e.due != cycle)
            error($sformatf("port %0d response at %0d, due %0d", p, cycle, e.due));
          if (e.known) begin
            checked_reads++;
            if (s_rsp_data[p*BEAT_W+:BEAT_W] != e.data)
              error($sformatf("port %0d read data wrong", p));
          end
        end
      end
      for (int p = 0; p < PORTS; p++) begin
        // A write can lose every other cycle to an ALU read
        if (p < WPORTS && wait_now[p] >= 2 * WPORTS) error($sformatf("write port %0d starved", p));
        if (p >= WPORTS && wait_now[p] > READ_WAIT_LIMIT)
          error($sformatf("read port %0d starved", p));
      end
    end
  endtask

  always @(posedge clk) check_edge();

  always @(negedge clk) if (rst_n) drive();

  task automatic check(input string name, input bit ok);
    if (ok) passed++;
    else failed++;
    $display("%s %s", ok ? "PASS" : "FAIL", name);
  endtask

  task automatic run_phase(input string name, input int wpct, input int rpct, input int span);
    int errors_before = errors;
    write_pct = wpct;
    read_pct  = rpct;
    slot_span = span;
    $display("phase %s: write %0d%%, read %0d%%, %0d slots", name, wpct, rpct, span);
    repeat (CYCLES_PER_PHASE) @(posedge clk);
    check(name, errors == errors_before);
  endtask

  // Put a request on bank 0 at port p, slot 0, register 0
  task automatic request(input int port);
    s_req_valid[port] = 1'b1;
    s_req_slot[port*SLOT_W+:SLOT_W] = '0;
    s_req_reg[port*REG_W+:REG_W] = '0;
    s_req_beat[port*BEAT_IDX_W+:BEAT_IDX_W] = '0;
    s_req_final[port] = 1'b1;
    for (int w = 0; w < BEAT_W / 32; w++) s_req_wdata[port*BEAT_W+w*32+:32] = $urandom;
    issued[port]++;
  endtask

  task automatic release_port(input int port);
    s_req_valid[port] = 1'b0;
    took[port] = 1'b0;
  endtask

  // Grant the low port alone, leave the memory idle for a cycle, then request the low and the high
  // port at once: the round-robin order has restarted, so the low port must win again
  task automatic restart_order(input int low, input int high, output bit ok);
    @(negedge clk);
    request(low);
    @(negedge clk);
    ok = took[low];
    release_port(low);
    @(negedge clk);
    request(low);
    request(high);
    @(negedge clk);
    ok = ok && took[low] && !took[high];
    $display("restart: port %0d granted alone, then ports %0d and %0d after an idle cycle: port %0d won",
             low, low, high, took[low] ? low : high);
    release_port(low);
    if (!took[high]) @(negedge clk);
    ok = ok && took[high];
    release_port(high);
    @(negedge clk);
  endtask

  initial begin
    s_req_valid = '0;
    s_req_slot  = '0;
    s_req_reg   = '0;
    s_req_beat  = '0;
    s_req_wdata = '0;
    s_req_final = '0;
    for (int p = 0; p < PORTS; p++) begin
      issued[p]   = 0;
      took[p]     = 1'b0;
      granted[p]  = 0;
      returned[p] = 0;
      wait_now[p] = 0;
    end
    repeat (4) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;

    // Fill every address once
    filling = 1'b1;
    for (int k = 0; k < 16 * 32 * 3; k++) begin
      int p;
      p = k % WPORTS;
      @(negedge clk);
      s_req_valid[p] = 1'b1;
      s_req_slot[p*SLOT_W+:SLOT_W] = SLOT_W'(k / 96);
      s_req_reg[p*REG_W+:REG_W] = REG_W'((k / 3) % 32);
      s_req_beat[p*BEAT_IDX_W+:BEAT_IDX_W] = BEAT_IDX_W'(k % 3);
      s_req_final[p] = 1'b1;
      for (int w = 0; w < BEAT_W / 32; w++) s_req_wdata[p*BEAT_W+w*32+:32] = $urandom;
      issued[p]++;
      do @(negedge clk); while (!took[p]);
      s_req_valid[p] = 1'b0;
      took[p] = 1'b0;
    end
    check("fill", errors == 0);
    filling = 1'b0;

    run_phase("light", 2, 10, 16);
    run_phase("read heavy", 3, 60, 2);
    run_phase("saturated reads", 4, 100, 1);
    run_phase("write heavy", 20, 40, 1);

    // Drain and count
    draining = 1'b1;
    repeat (READ_WAIT_LIMIT + 10) @(posedge clk);
    begin
      bit ok = 1'b1;
      for (int p = 0; p < PORTS; p++) begin
        if (issued[p] != granted[p]) ok = 1'b0;
        if (p >= WPORTS && (granted[p] != returned[p] || pending[p].size() != 0)) ok = 1'b0;
      end
      check("every request granted once and answered once", ok);
    end

    // Restart of the round-robin orders after an idle cycle, for writes and for other reads
    filling = 1'b1;
    begin
      int reads[$];
      bit ok;
      for (int p = WPORTS; p < PORTS; p++)
      if (p != `ISK_OPM_P_ALU_RA && p != `ISK_OPM_P_ALU_RB) reads.push_back(p);
      restart_order(1, WPORTS - 1, ok);
      check("write order restarts when idle", ok);
      restart_order(reads[1], reads[reads.size()-1], ok);
      check("read order restarts when idle", ok);
    end
    filling = 1'b0;
    $display("reads checked %0d, conflict bank-cycles %0d", checked_reads, conflicts);
    $display("max wait: write %0d cycles, read %0d cycles", max_write_wait, max_read_wait);
    $display("ALU reads granted over a write %0d times", alu_passes);
    check("ALU reads granted over writes", alu_passes > 0);
    check("reads checked", checked_reads > 10000);
    if (errors != 0) failed++;
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "isk_opm_tb failed");
    $finish;
  end

endmodule
