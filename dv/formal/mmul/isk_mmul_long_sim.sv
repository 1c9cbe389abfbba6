// Long product harness in simulation

// Run the long product harness with random operands, moduli, contexts and values, so that the
// simulator checks the same assertions beyond the proof's fixed modulus and operand B.
module isk_mmul_long_sim;

  localparam int WORD_W = 8;
  localparam int WORDS = 9;
  localparam int VAL_W = WORDS * WORD_W;
  localparam int RUNS = 2000;
  localparam int RUN_CYCLES = 280;

  logic clk = 1'b0;
  always #1 clk = !clk;

  logic restart;
  logic [VAL_W-1:0] a_pick;
  logic [VAL_W-1:0] b_pick;
  logic [VAL_W-1:0] m_pick;
  logic lctx_pick;
  logic [4:0] va_pick;
  logic [4:0] vb_pick;
  logic [4:0] vd_pick;
  logic [3:0] slot_pick;
  logic [4*WORD_W-1:0] rsp_junk;

  isk_mmul_long_formal #(
      .WORD_W  (WORD_W),
      .WORDS   (WORDS),
      .FIXED   (0),
      .RESTARTS(1)
  ) u_harness (
      .clk      (clk),
      .restart  (restart),
      .a_pick   (a_pick),
      .b_pick   (b_pick),
      .m_pick   (m_pick),
      .lctx_pick(lctx_pick),
      .va_pick  (va_pick),
      .vb_pick  (vb_pick),
      .vd_pick  (vd_pick),
      .slot_pick(slot_pick),
      .rsp_junk (rsp_junk)
  );

  function automatic logic [VAL_W-1:0] random_value();
    logic [VAL_W-1:0] value;
    for (int k = 0; k < VAL_W; k += 32) value[k+:32] = $urandom();
    return value;
  endfunction

  // Pick a modulus, the top word nonzero, with a few edge shapes
  function automatic logic [VAL_W-1:0] pick_modulus(int run);
    logic [VAL_W-1:0] m;
    case (run % 8)
      0: m = '1;
      1: m = {8'h01, {(VAL_W - WORD_W) {1'b0}}} | VAL_W'(1);
      2: m = {8'h01, (VAL_W - WORD_W)'(random_value())};
      default: m = random_value();
    endcase
    m[0] = 1'b1;
    if (m[VAL_W-1-:WORD_W] == '0) m[VAL_W-1] = 1'b1;
    return m;
  endfunction

  // Pick an operand below m, with zero, one and m - 1 among them
  function automatic logic [VAL_W-1:0] pick_operand(logic [VAL_W-1:0] m, int shape);
    case (shape)
      0: return '0;
      1: return VAL_W'(1);
      2: return m - 1'b1;
      default: return random_value() % m;
    endcase
  endfunction

  // Record the longest and shortest time from LMUL acceptance to its last row
  int longest = 0;
  int shortest = 1 << 30;
  int first_accept = 0;
  always @(posedge clk) begin
    if (u_harness.rst_n && u_harness.store_write && u_harness.rows_seen == 3'd2) begin
      if (int'(u_harness.product_age) > longest) longest = int'(u_harness.product_age);
      if (int'(u_harness.product_age) < shortest) shortest = int'(u_harness.product_age);
    end
    if (u_harness.rst_n && u_harness.product_accept) first_accept = int'(u_harness.cycle);
  end

  int finished_runs;
  int squares;
  initial begin
    finished_runs = 0;
    squares = 0;
    restart = 1'b1;
    rsp_junk = '0;
    for (int run = 0; run < RUNS; run++) begin
      m_pick = pick_modulus(run);
      a_pick = pick_operand(m_pick, int'($urandom() % 8));
      b_pick = pick_operand(m_pick, int'($urandom() % 8));
      lctx_pick = 1'($urandom());
      va_pick = 5'(1 + $urandom() % 23);
      vb_pick = 5'(1 + $urandom() % 23);
      vd_pick = 5'(1 + $urandom() % 23);
      slot_pick = 4'($urandom());
      if (run % 5 == 0) vb_pick = va_pick;
      if (va_pick == vb_pick) b_pick = a_pick;
      if (va_pick == vb_pick) squares++;
      restart = 1'b1;
      @(negedge clk);
      restart = 1'b0;
      for (int k = 0; k < RUN_CYCLES; k++) begin
        rsp_junk = $urandom();
        @(negedge clk);
      end
      if (!u_harness.finished) begin
        $display("isk_mmul_long_sim: FAIL, run %0d wrote no result", run);
        $finish;
      end
      finished_runs++;
      if (run % 100 == 99) $display("isk_mmul_long_sim: %0d runs done", run + 1);
    end
    $display("isk_mmul_long_sim: PASS, %0d runs, %0d squares, LMUL accepted at cycle %0d,",
             finished_runs, squares, first_accept, " last row %0d to %0d cycles later", shortest,
             longest);
    $finish;
  end

endmodule
