// Context store testbench
`include "isk_defs.vh"

module tb_ctx;
  import isk_unit_pkg::*;

  bit clk = 0;
  bit rst_n = 0;
  always #5 clk = !clk;

  wire [31:0] ctx_state;
  wire [15:0] ctx_busy;
  wire [63:0] ctx_gen;
  wire [63:0] ctx_nw_p;
  wire [63:0] ctx_nw_n;
  wire [159:0] ctx_bitlen_p;
  wire [159:0] ctx_bitlen_n;
  wire [31:0] ctx_aclass;
  wire [31:0] ctx_form;
  wire [15:0] ctx_eddsa;
  logic s_ref_inc_valid = 0;
  logic [3:0] s_ref_inc_ctx = 0;
  logic s_ref_dec_valid = 0;
  logic [3:0] s_ref_dec_ctx = 0;
  logic s_load_begin_valid = 0;
  logic [3:0] s_load_begin_ctx = 0;
  logic [1:0] s_load_begin_form = 0;
  logic s_load_end_valid = 0;
  logic [3:0] s_load_end_ctx = 0;
  logic s_load_end_ok = 0;
  logic s_inval_valid = 0;
  logic [15:0] s_inval_mask = 0;
  wire [15:0] inval_refused;
  logic s_mod_wr_valid = 0;
  logic [3:0] s_mod_wr_ctx = 0;
  logic s_mod_wr_msel = 0;
  logic [575:0] s_mod_wr_m = 0;
  logic [63:0] s_mod_wr_mprime = 0;
  logic [3:0] s_mod_wr_nw = 0;
  logic [9:0] s_mod_wr_bitlen = 0;
  logic s_aclass_wr_valid = 0;
  logic [3:0] s_aclass_wr_ctx = 0;
  logic [1:0] s_aclass_wr_class = 0;
  logic [15:0] s_mod_ctx = 0;
  logic [3:0] s_mod_msel = 0;
  wire [4*576-1:0] s_mod_m;
  wire [4*64-1:0] s_mod_mprime;

  logic s_uop_valid = 0;
  wire s_uop_ready;
  logic [3:0] s_uop_slot = 0;
  logic [3:0] s_uop_ctx = 0;
  logic [3:0] s_uop_nw = 0;
  logic [5:0] s_uop_op = 0;
  logic [4:0] s_uop_dst = 0;
  logic [4:0] s_uop_srca = 0;
  logic [23:0] s_uop_imm = 0;

  `include "isk_opm_wires.svh"
  wire m_done_valid;
  wire [3:0] m_done_slot;
  wire [3:0] m_done_status;

  isk_ctx dut (.*);

  isk_opm_model #(.READY_PCT(60)) opm (.*);

  int dones[16];
  int bad_status = 0;
  always @(posedge clk) begin
    if (m_done_valid) begin
      dones[m_done_slot]++;
      if (m_done_status != `ISK_ST_OK) bad_status++;
    end
  end

  // Reference state model
  int model_state[16];
  int model_count[16];
  int model_gen[16];
  bit [15:0] model_refused;
  int eddsa_cycles = 0;
  int model_load_form[16];
  int model_form[16];
  bit model_eddsa_prime[16];
  bit model_eddsa[16];

  task automatic step_model();
    bit [15:0] refused = 0;
    for (int k = 0; k < 16; k++) begin
      bit inc = s_ref_inc_valid && s_ref_inc_ctx == k;
      bit dec = s_ref_dec_valid && s_ref_dec_ctx == k;
      bit beg = s_load_begin_valid && s_load_begin_ctx == k;
      bit fin = s_load_end_valid && s_load_end_ctx == k;
      bit inv = s_inval_valid && s_inval_mask[k];
      bit ok = inv && model_state[k] != 1 && model_count[k] == 0 && !inc && !beg;
      if (inv && !ok) refused[k] = 1;
      if (beg) begin
        model_state[k] = 1;
        model_gen[k] = (model_gen[k] + 1) % 16;
        model_load_form[k] = s_load_begin_form;
        model_form[k] = 0;
        model_eddsa[k] = 0;
      end else if (fin) begin
        model_state[k] = s_load_end_ok ? 2 : 0;
        if (s_load_end_ok) begin
          model_form[k]  = model_load_form[k];
          model_eddsa[k] = model_load_form[k] == 1 && model_eddsa_prime[k];
        end
      end else if (ok) model_state[k] = 0;
      if (s_mod_wr_valid && s_mod_wr_ctx == k && s_mod_wr_msel == 0) begin
        model_eddsa_prime[k] = s_mod_wr_bitlen == 255 && s_mod_wr_m[2:0] == 3'd5;
      end
      model_count[k] += int'(inc) - int'(dec);
    end
    if (s_inval_valid) model_refused = refused;
  endtask

  task automatic compare_model(string when);
    bit ok = 1;
    for (int k = 0; k < 16; k++) begin
      if (ctx_state[2*k+:2] != model_state[k]) ok = 0;
      if (ctx_busy[k] != (model_count[k] != 0)) ok = 0;
      if (ctx_gen[4*k+:4] != model_gen[k]) ok = 0;
      if (ctx_form[2*k+:2] != (model_state[k] == 2 ? model_form[k] : 0)) ok = 0;
      if (ctx_eddsa[k] != (model_state[k] == 2 && model_eddsa[k])) ok = 0;
    end
    if (inval_refused != model_refused) ok = 0;
    check(ok, $sformatf("context state after %s", when));
    if (ctx_eddsa != 0) eddsa_cycles++;
  endtask

  // Drive one cycle of control inputs and check the registered result
  task automatic control_cycle(string when);
    @(posedge clk);
    step_model();
    @(negedge clk);
    compare_model(when);
    s_ref_inc_valid = 0;
    s_ref_dec_valid = 0;
    s_load_begin_valid = 0;
    s_load_end_valid = 0;
    s_inval_valid = 0;
    s_mod_wr_valid = 0;
  endtask

  task automatic test_directed();
    @(negedge clk);
    compare_model("reset");

    // Start a load of context 3
    s_ref_inc_valid = 1;
    s_ref_inc_ctx = 3;
    s_load_begin_valid = 1;
    s_load_begin_ctx = 3;
    control_cycle("load begin");

    // Invalidate while loading is refused
    s_inval_valid = 1;
    s_inval_mask  = 16'h0008;
    control_cycle("invalidate while loading");
    check(inval_refused == 16'h0008, "refused while loading");

    s_load_end_valid = 1;
    s_load_end_ctx = 3;
    s_load_end_ok = 1;
    s_ref_dec_valid = 1;
    s_ref_dec_ctx = 3;
    control_cycle("load end");
    check(ctx_state[7:6] == `ISK_CTX_VALID && !ctx_busy[3], "context 3 valid and idle");

    // Same-cycle increment and decrement on one context
    s_ref_inc_valid = 1;
    s_ref_inc_ctx   = 3;
    control_cycle("inc");
    s_ref_inc_valid = 1;
    s_ref_inc_ctx   = 3;
    s_ref_dec_valid = 1;
    s_ref_dec_ctx   = 3;
    control_cycle("inc and dec same context");
    check(ctx_busy[3], "still busy");

    // Invalidate in use and with an increment in the same cycle
    s_ref_inc_valid = 1;
    s_ref_inc_ctx = 3;
    s_load_begin_valid = 1;
    s_load_begin_ctx = 5;
    control_cycle("inc other");
    s_load_end_valid = 1;
    s_load_end_ctx = 5;
    s_load_end_ok = 1;
    control_cycle("load 5");
    s_ref_inc_valid = 1;
    s_ref_inc_ctx = 5;
    s_inval_valid = 1;
    s_inval_mask = 16'h0028;
    control_cycle("invalidate in use");
    check(inval_refused == 16'h0028, "refused in use and on increment");

    // Failed load
    s_ref_dec_valid = 1;
    s_ref_dec_ctx = 5;
    s_load_begin_valid = 1;
    s_load_begin_ctx = 7;
    control_cycle("load 7");
    s_load_end_valid = 1;
    s_load_end_ctx = 7;
    s_load_end_ok = 0;
    control_cycle("load 7 fails");
    check(ctx_state[15:14] == `ISK_CTX_INVALID, "failed load invalid");

    // Idle invalidate succeeds
    s_inval_valid = 1;
    s_inval_mask  = 16'h0020;
    control_cycle("invalidate idle");
    check(ctx_state[11:10] == `ISK_CTX_INVALID && inval_refused == 0, "idle invalidate");
  endtask

  task automatic test_random_control(int cycles);
    for (int c = 0; c < cycles; c++) begin
      int k;
      if ($urandom_range(99) < 50) begin
        s_ref_inc_valid = 1;
        s_ref_inc_ctx   = $urandom_range(15);
        if (model_count[s_ref_inc_ctx] >= 15) s_ref_inc_valid = 0;
      end
      k = $urandom_range(15);
      if ($urandom_range(99) < 50 && model_count[k] > 0) begin
        s_ref_dec_valid = 1;
        s_ref_dec_ctx   = k;
      end
      k = $urandom_range(15);
      if ($urandom_range(99) < 10 && model_state[k] != 1) begin
        s_load_begin_valid = 1;
        s_load_begin_ctx   = k;
        s_load_begin_form  = 2'($urandom);
      end
      if ($urandom_range(99) < 20) begin
        // Moduli of 255 bits with p = 5 mod 8 and others
        s_mod_wr_valid = 1;
        s_mod_wr_ctx = 4'($urandom);
        s_mod_wr_msel = $urandom_range(3) == 0;
        s_mod_wr_bitlen = 10'(253 + $urandom_range(3));
        s_mod_wr_m = {$urandom, $urandom} | 576'd1;
        if ($urandom_range(1)) s_mod_wr_m[2:0] = 3'd5;
      end
      k = $urandom_range(15);
      if ($urandom_range(
              99
          ) < 20 && model_state[k] == 1 && !(s_load_begin_valid && s_load_begin_ctx == k)) begin
        s_load_end_valid = 1;
        s_load_end_ctx = k;
        s_load_end_ok = $urandom_range(3) != 0;
      end
      if ($urandom_range(99) < 15) begin
        s_inval_valid = 1;
        s_inval_mask  = 16'($urandom);
      end
      control_cycle($sformatf("random cycle %0d", c));
    end
  endtask

  // Modulus table through all four ports
  task automatic test_table();
    bit [575:0] m[16][2];
    bit [63:0] mp[16][2];
    bit ok = 1;
    for (int k = 0; k < 16; k++) begin
      for (int s = 0; s < 2; s++) begin
        m[k][s] = {
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom
        };
        mp[k][s] = {$urandom, $urandom};
        @(negedge clk);
        s_mod_wr_valid = 1;
        s_mod_wr_ctx = k;
        s_mod_wr_msel = s;
        s_mod_wr_m = m[k][s];
        s_mod_wr_mprime = mp[k][s];
        s_mod_wr_nw = 3 + k % 7;
        s_mod_wr_bitlen = 160 + k * 20 + s;
      end
    end
    @(negedge clk);
    s_mod_wr_valid = 0;
    for (int k = 0; k < 16; k++) begin
      if (ctx_nw_p[4*k+:4] != 3 + k % 7 || ctx_bitlen_n[10*k+:10] != 160 + k * 20 + 1) ok = 0;
    end
    check(ok, "table lengths");
    for (int t = 0; t < 200; t++) begin
      int c[4];
      int s[4];
      for (int p = 0; p < 4; p++) begin
        c[p] = $urandom_range(15);
        s[p] = $urandom_range(1);
        s_mod_ctx[4*p+:4] = c[p];
        s_mod_msel[p] = s[p];
      end
      @(negedge clk);
      for (int p = 0; p < 4; p++) begin
        if (s_mod_m[576*p+:576] != m[c[p]][s[p]] || s_mod_mprime[64*p+:64] != mp[c[p]][s[p]]) begin
          ok = 0;
        end
      end
    end
    check(ok, "table read ports");
  endtask

  // Issue one move
  task automatic issue(int op, int slot, int ctx, int nw, int reg_idx, int field);
    @(negedge clk);
    s_uop_valid = 1;
    s_uop_op = op;
    s_uop_slot = slot;
    s_uop_ctx = ctx;
    s_uop_nw = nw;
    s_uop_dst = reg_idx;
    s_uop_srca = reg_idx;
    s_uop_imm = field;
    @(posedge clk);
    while (!s_uop_ready) @(posedge clk);
    @(negedge clk);
    s_uop_valid = 0;
  endtask

  function automatic bit [575:0] keep_words(bit [575:0] v, int nw);
    bit [575:0] mask = (576'b1 << (64 * nw)) - 1;
    if (nw >= 9) return v;
    return v & mask;
  endfunction

  task automatic wait_dones(int expect_count[16], string what);
    int waited = 0;
    bit ok;
    do begin
      @(posedge clk);
      ok = 1;
      foreach (expect_count[s]) if (dones[s] != expect_count[s]) ok = 0;
      waited++;
    end while (!ok && waited < 5000);
    repeat (5) @(posedge clk);
    ok = 1;
    foreach (expect_count[s]) if (dones[s] != expect_count[s]) ok = 0;
    check(ok && bad_status == 0, $sformatf("%s completions", what));
  endtask

  // CST then CLD round trips, many in flight
  task automatic test_moves(int rounds);
    bit [575:0] fields[16][64];
    bit written[16][64];
    int stored_nw[16][64];
    int expect_count[16];
    foreach (expect_count[s]) expect_count[s] = dones[s];
    for (int r = 0; r < rounds; r++) begin
      int ctx[12], field[12], nw[12];
      bit [575:0] value[12];
      bit ok;

      // Store twelve fields from twelve slots
      for (int i = 0; i < 12; i++) begin
        ctx[i] = $urandom_range(15);
        field[i] = (r * 12 + i) % 64;
        nw[i] = $urandom_range(1, 9);
        for (int w = 0; w < 18; w++) value[i][32*w+:32] = $urandom;
        opm.preload(i, 20, value[i]);
      end
      for (int i = 0; i < 12; i++) begin
        issue(`ISK_UOP_CST, i, ctx[i], nw[i], 20, field[i]);
        expect_count[i]++;
      end
      wait_dones(expect_count, $sformatf("CST round %0d", r));
      for (int i = 0; i < 12; i++) begin
        fields[ctx[i]][field[i]] = keep_words(value[i], nw[i]);
        stored_nw[ctx[i]][field[i]] = nw[i];
        written[ctx[i]][field[i]] = 1;
      end

      // Load them back with other word counts
      for (int i = 0; i < 12; i++) begin
        nw[i] = $urandom_range(1, 9);
        opm.preload(i, 9, '1);
        issue(`ISK_UOP_CLD, i, ctx[i], nw[i], 9, field[i]);
        expect_count[i]++;
      end
      wait_dones(expect_count, $sformatf("CLD round %0d", r));
      ok = 1;
      for (int i = 0; i < 12; i++) begin
        int top = (nw[i] <= 4) ? 4 : (nw[i] <= 8) ? 8 : 9;
        bit [575:0] expect_value = keep_words(fields[ctx[i]][field[i]], nw[i]);
        bit [575:0] got = keep_words(opm.read_back(i, 9), top);

        // Words a CST did not store are undefined up to the reader's nw
        for (int w = stored_nw[ctx[i]][field[i]]; w < nw[i]; w++) got[64*w+:64] = 64'd0;
        if (got != expect_value) begin
          ok = 0;
          $display("  slot %0d ctx %0d field %0d nw %0d mismatch", i, ctx[i], field[i], nw[i]);
          for (int w = 0; w < 9; w++)
          if (got[64*w+:64] != expect_value[64*w+:64])
            $display("    word %0d got %h expected %h", w, got[64*w+:64], expect_value[64*w+:64]);
        end
      end
      check(ok, $sformatf("CLD round %0d data", r));
    end
  endtask

  // Every context keeps its own fields, word 8 included
  task automatic test_banks();
    bit [575:0] value[16];
    int expect_count[16];
    bit ok = 1;
    foreach (expect_count[s]) expect_count[s] = dones[s];

    // Store the same field of every context
    for (int c = 0; c < 16; c++) begin
      for (int w = 0; w < 18; w++) value[c][32*w+:32] = $urandom;
      opm.preload(0, 20, value[c]);
      issue(`ISK_UOP_CST, 0, c, 9, 20, 7);
      expect_count[0]++;
      wait_dones(expect_count, $sformatf("CST of context %0d", c));
    end

    // Load each one back
    for (int c = 0; c < 16; c++) begin
      opm.preload(0, 9, '1);
      issue(`ISK_UOP_CLD, 0, c, 9, 9, 7);
      expect_count[0]++;
      wait_dones(expect_count, $sformatf("CLD of context %0d", c));
      if (opm.read_back(0, 9) != value[c]) begin
        ok = 0;
        $display("  context %0d field 7 mismatch", c);
      end
    end
    check(ok, "every context keeps its own field 7");
  endtask

  initial begin
    repeat (5) @(posedge clk);
    rst_n = 1;
    @(negedge clk);

    $display("ctx: modulus lengths after reset");
    check(ctx_nw_p == 0 && ctx_nw_n == 0 && ctx_bitlen_p == 0 && ctx_bitlen_n == 0,
          "modulus lengths zero after reset");
    $display("ctx: directed state sequence");
    test_directed();
    $display("ctx: random state sequence with forms and EdDSA moduli");
    test_random_control(4000);
    check(eddsa_cycles > 0, $sformatf("an EdDSA context VALID in %0d cycles", eddsa_cycles));
    $display("ctx: modulus table");
    test_table();
    $display("ctx: CLD and CST round trips");
    test_moves(24);
    $display("ctx: the same field in every context");
    test_banks();

    repeat (10) @(posedge clk);
    report_result("ctx");
  end

  initial begin
    #100000000;
    report_timeout("ctx");
  end

endmodule
