// Modular ALU unit test
`include "isk_defs.vh"

module isk_alu_tb;
  import isk_ref_pkg::*;

  localparam integer SLOT_W = `ISK_SLOT_W;
  localparam integer REG_IDX_W = `ISK_REG_IDX_W;
  localparam integer BEAT_W = `ISK_BEAT_W;
  localparam integer BEAT_IDX_W = `ISK_BEAT_IDX_W;
  localparam integer FLAGS_W = `ISK_FLAGS_W;
  localparam integer RD_LAT = `ISK_OPM_RD_LAT;
  localparam integer MAX_IN_FLIGHT = 12;
  localparam integer LATENCY_LIMIT = 8;

  logic                      clk = 1'b0;
  logic                      rst_n = 1'b0;
  logic                      s_uop_valid;
  logic                      s_uop_ready;
  logic [        SLOT_W-1:0] s_uop_slot;
  logic [    `ISK_CTX_W-1:0] s_uop_ctx;
  logic [     `ISK_NW_W-1:0] s_uop_nw;
  logic [ `ISK_UOP_OP_W-1:0] s_uop_op;
  logic [     REG_IDX_W-1:0] s_uop_dst;
  logic [     REG_IDX_W-1:0] s_uop_srca;
  logic [     REG_IDX_W-1:0] s_uop_srcb;
  logic                      s_uop_msel;
  logic [`ISK_UOP_IMM_W-1:0] s_uop_imm;
  logic [    `ISK_CTX_W-1:0] m_mod_ctx;
  logic                      m_mod_msel;
  logic [    `ISK_REG_W-1:0] m_mod_m;
  logic [               1:0] m_rd_valid;
  logic [               1:0] m_rd_ready;
  logic [      2*SLOT_W-1:0] m_rd_slot;
  logic [   2*REG_IDX_W-1:0] m_rd_reg;
  logic [  2*BEAT_IDX_W-1:0] m_rd_beat;
  logic [               1:0] m_rd_final;
  logic [               1:0] m_rd_rsp_valid;
  logic [      2*BEAT_W-1:0] m_rd_rsp_data;
  logic                      m_wr_valid;
  logic                      m_wr_ready;
  logic [        SLOT_W-1:0] m_wr_slot;
  logic [     REG_IDX_W-1:0] m_wr_reg;
  logic [    BEAT_IDX_W-1:0] m_wr_beat;
  logic [        BEAT_W-1:0] m_wr_data;
  logic                      m_wr_final;
  logic                      m_done_valid;
  logic [        SLOT_W-1:0] m_done_slot;
  logic [       FLAGS_W-1:0] m_done_fmask;
  logic [       FLAGS_W-1:0] m_done_fval;
  logic                      alu_busy;

  isk_alu u_dut (.*);

  always #5 clk = ~clk;

  // Operand memory and modulus table models
  isk_val_t mem[16][32];
  isk_val_t mod_table[32];
  int rd_pct = 100;
  int wr_pct = 100;
  logic [BEAT_W-1:0] rsp_pipe[2][RD_LAT];
  logic rsp_valid_pipe[2][RD_LAT];

  function automatic logic [BEAT_W-1:0] beat_of(input isk_val_t v, input int beat);
    if (beat == 2) return {192'b0, v[575:512]};
    return v[beat*256+:256];
  endfunction

  always @(negedge clk) begin
    for (int p = 0; p < 2; p++) m_rd_ready[p] = ($urandom_range(99) < rd_pct);
    m_wr_ready = ($urandom_range(99) < wr_pct);
  end

  // Per-op bookkeeping
  typedef struct {
    int       id;
    int       op;
    int       nw;
    int       slot;
    int       dst;
    int       srca;
    int       srcb;
    int       imm;
    bit       modular;
    isk_val_t m;
    isk_val_t expect_value;
    int       expect_flags;
    int       fmask;
    longint   issue_cycle;
    int       beats_written;
    longint   first_write;
    int       ctx;
  } op_t;

  op_t    outstanding            [ $];
  op_t    drive_q                [ $];
  longint cycle = 0;
  int     passed = 0;
  int     failed = 0;
  int     errors = 0;
  int     op_count = 0;
  longint max_latency = 0;
  bit     measure_latency = 1'b0;
  longint last_done_latency = -1;
  longint last_write_latency = -1;
  int     reg_busy               [16] [32];

  task automatic error(input string text);
    errors++;
    if (errors <= 30) $display("ERROR cycle %0d: %s", cycle, text);
  endtask

  function automatic int beats_of(input int nw);
    return (nw + 3) / 4;
  endfunction

  function automatic isk_val_t low_words(input isk_val_t v, input int nw);
    isk_val_t r = '0;
    for (int w = 0; w < nw; w++) r[w*64+:64] = v[w*64+:64];
    return r;
  endfunction

  task automatic serve_edge();
    if (rst_n) begin
      cycle++;

      // Move an accepted op to the outstanding list
      if (s_uop_valid && s_uop_ready) begin
        op_t o = drive_q.pop_front();
        o.issue_cycle = cycle;
        outstanding.push_back(o);
      end

      // Serve the modulus port
      m_mod_m <= mod_table[{m_mod_ctx, m_mod_msel}];

      // Serve reads with the fixed latency
      for (int p = 0; p < 2; p++) begin
        m_rd_rsp_valid[p] <= rsp_valid_pipe[p][RD_LAT-2];
        m_rd_rsp_data[p*BEAT_W+:BEAT_W] <= rsp_pipe[p][RD_LAT-2];
        for (int s = RD_LAT - 2; s > 0; s--) begin
          rsp_valid_pipe[p][s] = rsp_valid_pipe[p][s-1];
          rsp_pipe[p][s] = rsp_pipe[p][s-1];
        end
        rsp_valid_pipe[p][0] = m_rd_valid[p] && m_rd_ready[p];
        rsp_pipe[p][0] = beat_of(
            mem[m_rd_slot[p*SLOT_W+:SLOT_W]][m_rd_reg[p*REG_IDX_W+:REG_IDX_W]],
            m_rd_beat[p*BEAT_IDX_W+:BEAT_IDX_W]
        );
      end

      // Apply writes
      if (m_wr_valid && m_wr_ready) begin
        int found = 0;
        if (m_wr_beat == 2) mem[m_wr_slot][m_wr_reg][575:512] = m_wr_data[63:0];
        else mem[m_wr_slot][m_wr_reg][m_wr_beat*256+:256] = m_wr_data;
        if (m_wr_beat == 2 && m_wr_data[255:64] != '0) error("beat 2 write above word 8");
        foreach (outstanding[i]) begin
          if (found || outstanding[i].slot != m_wr_slot || outstanding[i].dst != m_wr_reg) continue;
          if (outstanding[i].op == `ISK_UOP_CMP || outstanding[i].op == `ISK_UOP_CMPM) continue;
          found = 1;
          if (m_wr_beat != outstanding[i].beats_written) error("write beats out of order");
          if (m_wr_final != (m_wr_beat == beats_of(outstanding[i].nw) - 1))
            error("write final on the wrong beat");
          if (outstanding[i].beats_written == 0) begin
            outstanding[i].first_write = cycle;
            if (measure_latency && outstanding[i].nw <= 4) begin
              if (cycle - outstanding[i].issue_cycle > max_latency)
                max_latency = cycle - outstanding[i].issue_cycle;
            end
          end
          outstanding[i].beats_written++;
        end
        if (!found) error($sformatf("write to slot %0d reg %0d unexpected", m_wr_slot, m_wr_reg));
      end

      // Check completions
      if (m_done_valid) begin
        int idx = -1;
        foreach (outstanding[i]) if (idx < 0 && outstanding[i].slot == m_done_slot) idx = i;
        if (idx < 0) error("done without an outstanding op");
        else begin
          op_t o = outstanding[idx];
          isk_val_t got = mem[o.slot][o.dst];
          bit writes = !(o.op == `ISK_UOP_CMP || o.op == `ISK_UOP_CMPM);
          isk_val_t span = '0;
          outstanding.delete(idx);
          last_done_latency  = cycle - o.issue_cycle;
          last_write_latency = writes ? o.first_write - o.issue_cycle : -1;
          reg_busy[o.slot][o.dst]--;
          reg_busy[o.slot][o.srca]--;
          reg_busy[o.slot][o.srcb]--;
          if (writes && o.beats_written != beats_of(o.nw))
            error($sformatf(
                  "op %0d done after %0d of %0d beats", o.id, o.beats_written, beats_of(o.nw)));
          for (int w = 0; w < beats_of(o.nw) * 4 && w < 9; w++) span[w*64+:64] = '1;
          if (writes && (got & span) != (o.expect_value & span))
            error($sformatf(
                  "op %0d (op %02h nw %0d imm %0h) result\n  got %h\n  exp %h",
                  o.id,
                  o.op,
                  o.nw,
                  o.imm,
                  got,
                  o.expect_value
                  ));
          if (writes && o.modular && (got & span) >= o.m)
            error($sformatf("op %0d result not below m", o.id));
          if (m_done_fmask != o.fmask[7:0])
            error($sformatf("op %0d flag mask %02h, expected %02h", o.id, m_done_fmask, o.fmask));
          if ((m_done_fval & m_done_fmask) != (o.expect_flags[7:0] & o.fmask[7:0]))
            error($sformatf(
                  "op %0d (op %02h) flags %02h, expected %02h",
                  o.id,
                  o.op,
                  m_done_fval & m_done_fmask,
                  o.expect_flags & o.fmask
                  ));
          op_count++;
        end
      end
    end
  endtask

  always @(posedge clk) serve_edge();

  // Operand generators
  function automatic isk_val_t rand_words(input int nw);
    isk_val_t v;
    for (int i = 0; i < 18; i++) v[i*32+:32] = $urandom;
    return low_words(v, nw);
  endfunction

  function automatic isk_val_t rand_below(input isk_val_t m);
    isk_val_t r;
    int k = $urandom_range(15);
    if (k == 0) return '0;
    if (k == 1) return m - 1;
    if (k == 2) return 1;
    isk_ref_rand_below(m, r);
    return r;
  endfunction

  // Put garbage in the ignored words of the read beats
  function automatic isk_val_t with_garbage(input isk_val_t v, input int nw);
    isk_val_t g = rand_words(9);
    for (int w = nw; w < beats_of(nw) * 4 && w < 9; w++) v[w*64+:64] = g[w*64+:64];
    return v;
  endfunction

  int next_reg = 0;
  int next_mod = 0;

  task automatic issue(input int op, input isk_val_t m, input int nw, input bit same);
    isk_val_t a, b;
    int imm;
    bit modular;
    modular = (op inside {`ISK_UOP_MADD, `ISK_UOP_MSUB, `ISK_UOP_MHALF, `ISK_UOP_MSML,
                          `ISK_UOP_MNEG});
    if (modular || $urandom_range(1)) begin
      a = rand_below(m);
      b = rand_below(m);
    end else begin
      a = rand_words(nw);
      b = rand_words(nw);
    end
    if (op == `ISK_UOP_CMPM && $urandom_range(3) == 0) a = m;
    if ((op == `ISK_UOP_CMP || op == `ISK_UOP_SUB) && $urandom_range(3) == 0) b = a;
    imm = $urandom & 24'hffffff;
    if (op == `ISK_UOP_MSML) imm = imm & 3;
    issue_values(op, m, nw, same, a, b, imm);
  endtask

  task automatic issue_values(input int op, input isk_val_t m, input int nw, input bit same,
                              input isk_val_t a, input isk_val_t b, input int imm);
    op_t o;
    isk_val_t r;
    int flags;
    int entry;
    bit modular;
    while (outstanding.size() + drive_q.size() >= MAX_IN_FLIGHT) @(posedge clk);

    // Pick free registers
    forever begin
      o.slot = next_reg / 32;
      o.srca = next_reg % 32;
      o.srcb = same ? o.srca : (next_reg + 1) % 32;
      o.dst = (next_reg + 2) % 32;
      next_reg = (next_reg + 3) % (16 * 32 - 3);
      if (reg_busy[o.slot][o.srca] == 0 && reg_busy[o.slot][o.srcb] == 0 &&
          reg_busy[o.slot][o.dst] == 0)
        break;
      @(posedge clk);
    end

    // Make operands
    modular = (op inside {`ISK_UOP_MADD, `ISK_UOP_MSUB, `ISK_UOP_MHALF, `ISK_UOP_MSML,
                          `ISK_UOP_MNEG});
    if (same) b = a;
    isk_ref_alu(op, a, b, m, nw, imm, r, flags);

    entry = next_mod;
    next_mod = (next_mod + 1) % 32;
    mod_table[entry] = m;
    mem[o.slot][o.srca] = with_garbage(a, nw);
    if (!same) mem[o.slot][o.srcb] = with_garbage(b, nw);
    mem[o.slot][o.dst] = rand_words(9);

    o.id = op_count + outstanding.size();
    o.op = op;
    o.nw = nw;
    o.imm = imm;
    o.modular = modular;
    o.m = m;
    o.expect_value = r;
    o.expect_flags = flags;
    o.fmask = (op == `ISK_UOP_CMP || op == `ISK_UOP_CMPM) ? 8'h07 :
        (op == `ISK_UOP_ADD) ? 8'h80 : (op == `ISK_UOP_SUB) ? 8'h06 : 8'h00;
    o.beats_written = 0;
    o.ctx = entry;
    reg_busy[o.slot][o.dst]++;
    reg_busy[o.slot][o.srca]++;
    reg_busy[o.slot][o.srcb]++;

    drive_q.push_back(o);
  endtask

  // Present queued ops back to back
  always @(negedge clk) begin
    if (drive_q.size() != 0) begin
      s_uop_valid = 1'b1;
      s_uop_slot  = SLOT_W'(drive_q[0].slot);
      s_uop_ctx   = 4'(drive_q[0].ctx >> 1);
      s_uop_msel  = 1'(drive_q[0].ctx);
      s_uop_nw    = 4'(drive_q[0].nw);
      s_uop_op    = 6'(drive_q[0].op);
      s_uop_dst   = 5'(drive_q[0].dst);
      s_uop_srca  = 5'(drive_q[0].srca);
      s_uop_srcb  = 5'(drive_q[0].srcb);
      s_uop_imm   = 24'(drive_q[0].imm);
    end else begin
      s_uop_valid = 1'b0;
    end
  end

  task automatic drain();
    int waited = 0;
    while ((outstanding.size() != 0 || drive_q.size() != 0) && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    if (outstanding.size() != 0) error($sformatf("%0d ops never completed", outstanding.size()));
  endtask

  task automatic check(input string name, input bit ok);
    if (ok) passed++;
    else failed++;
    $display("%s %s", ok ? "PASS" : "FAIL", name);
  endtask

  int ops[13] = '{
      `ISK_UOP_MADD,
      `ISK_UOP_MSUB,
      `ISK_UOP_MHALF,
      `ISK_UOP_CMP,
      `ISK_UOP_MSML,
      `ISK_UOP_ADD,
      `ISK_UOP_SUB,
      `ISK_UOP_SHR,
      `ISK_UOP_COPY,
      `ISK_UOP_SEL,
      `ISK_UOP_MNEG,
      `ISK_UOP_SETI,
      `ISK_UOP_CMPM
  };

  task automatic run_modulus(input isk_val_t m, input int bits, input int reps);
    int nw = (bits + 63) / 64;
    for (int r = 0; r < reps; r++) foreach (ops[i]) issue(ops[i], m, nw, $urandom_range(7) == 0);
  endtask

  // Take a from the low or the high end of [0, m)
  function automatic isk_val_t pick_end(input isk_val_t m, input bit high);
    isk_val_t r;
    isk_ref_rand_below(m >> 3, r);
    return high ? m - 1 - r : r;
  endfunction

  // Each modular operation takes the same cycles whichever correction its operands need
  task automatic test_path_latency();
    int path_ops[6] = '{`ISK_UOP_MADD, `ISK_UOP_MSUB, `ISK_UOP_MHALF, `ISK_UOP_MSML,
                        `ISK_UOP_MNEG, `ISK_UOP_SEL};
    int nws[2] = '{4, 9};
    isk_val_t m;
    rd_pct = 100;
    wr_pct = 100;
    foreach (nws[k])
    foreach (path_ops[i]) begin
      longint done_seen[2];
      longint write_seen[2];
      bit mismatch = 1'b0;
      done_seen = '{-1, -1};
      write_seen = '{-1, -1};
      isk_ref_rand_modulus(64 * nws[k] - 1 - $urandom_range(30), m);
      for (int r = 0; r < 16; r++) begin
        bit path = r[0];
        isk_val_t a;
        isk_val_t b;
        int imm = 0;
        case (path_ops[i])
          `ISK_UOP_MADD: begin
            a = pick_end(m, path);
            b = pick_end(m, path);
          end
          `ISK_UOP_MSUB: begin
            a = pick_end(m, !path);
            b = pick_end(m, path);
          end
          `ISK_UOP_MHALF: begin
            a = pick_end(m, r[1]);
            a[0] = path;
            b = '0;
          end
          `ISK_UOP_MSML: begin
            a = pick_end(m, path);
            b = '0;
            imm = r >> 2 & 3;
          end
          `ISK_UOP_MNEG: begin
            a = path ? pick_end(m, r[1]) : '0;
            b = '0;
          end
          default: begin
            a = pick_end(m, 1'b0);
            b = pick_end(m, 1'b1);
            imm = path ? 24'h000100 : 24'h000000;
          end
        endcase
        issue_values(path_ops[i], m, nws[k], 1'b0, a, b, imm);
        drain();
        repeat (4) @(posedge clk);
        if (done_seen[path] < 0) begin
          done_seen[path]  = last_done_latency;
          write_seen[path] = last_write_latency;
        end else if (done_seen[path] != last_done_latency ||
                     write_seen[path] != last_write_latency) begin
          mismatch = 1'b1;
        end
      end
      if (done_seen[0] != done_seen[1] || write_seen[0] != write_seen[1]) mismatch = 1'b1;
      $display("op %02h nw %0d: issue to write %0d and %0d, to done %0d and %0d cycles by path",
               path_ops[i], nws[k], write_seen[0], write_seen[1], done_seen[0], done_seen[1]);
      check($sformatf("op %02h nw %0d latency independent of the operands", path_ops[i], nws[k]),
            !mismatch);
    end
  endtask

  initial begin
    isk_val_t m, p, a, b, n, gx, gy;
    int errors_before;
    int streak;
    s_uop_valid = 1'b0;
    m_rd_ready = 2'b11;
    m_wr_ready = 1'b1;
    m_rd_rsp_valid = '0;
    for (int p = 0; p < 2; p++)
    for (int s = 0; s < RD_LAT; s++) begin
      rsp_valid_pipe[p][s] = 1'b0;
      rsp_pipe[p][s] = '0;
    end
    foreach (reg_busy[i, j]) reg_busy[i][j] = 0;
    repeat (4) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;

    // Latency and throughput with free ports
    errors_before   = errors;
    measure_latency = 1'b1;
    for (int bits = 160; bits <= 256; bits += 8) begin
      isk_ref_rand_modulus(bits, m);
      run_modulus(m, bits, 1);
    end
    drain();
    measure_latency = 1'b0;
    $display("max issue to first write grant at one beat: %0d cycles", max_latency);
    check("one-beat latency", max_latency <= LATENCY_LIMIT && max_latency > 0);
    check("one-beat results", errors == errors_before);

    // Every bit length with random backpressure
    errors_before = errors;
    for (int bits = 160; bits <= 521; bits++) begin
      rd_pct = 40 + $urandom_range(60);
      wr_pct = 40 + $urandom_range(60);
      isk_ref_rand_modulus(bits, m);
      run_modulus(m, bits, 2);
      if (bits % 64 == 0) $display("bit length %0d done, %0d ops", bits, op_count);
    end
    drain();
    check("random moduli 160 to 521 bits", errors == errors_before);

    // Named curves
    errors_before = errors;
    for (int c = 0; c < isk_ref_curve_count(); c++) begin
      int nid;
      int pbits;
      int nbits;
      nid   = isk_ref_curve(c, p, a, b, n, gx, gy);
      pbits = 0;
      nbits = 0;
      for (int i = 0; i < 576; i++) begin
        if (p[i]) pbits = i + 1;
        if (n[i]) nbits = i + 1;
      end
      rd_pct = 50 + $urandom_range(50);
      wr_pct = 50 + $urandom_range(50);
      run_modulus(p, pbits, 3);
      if (nbits >= 160) run_modulus(n, nbits, 3);
      $display("curve %s done", isk_ref_curve_name(nid));
    end
    drain();
    check("named curves", errors == errors_before);

    // Back-to-back acceptance
    rd_pct = 100;
    wr_pct = 100;
    streak = 0;
    fork
      begin
        isk_ref_rand_modulus(255, m);
        run_modulus(m, 255, 1);
      end
      begin
        repeat (20) begin
          @(posedge clk);
          if (s_uop_valid && s_uop_ready) streak++;
        end
      end
    join
    drain();
    check("single-beat ops accepted without stalls", streak >= 12);

    // Operand-dependent paths
    errors_before = errors;
    test_path_latency();
    check("path latency results", errors == errors_before);

    $display("%0d ops checked", op_count);
    if (errors != 0) failed++;
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "isk_alu_tb failed");
    $finish;
  end

endmodule
