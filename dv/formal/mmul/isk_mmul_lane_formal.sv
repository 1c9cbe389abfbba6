// Multiplier lane proof harness

// Free inputs are ports of this top module because read_slang keeps the
// anyseq and anyconst attributes as plain wire attributes.
module isk_mmul_lane_formal #(
    parameter int WORD_W = 8,
    parameter int LATENCY = 64,
    parameter int DATA_CHECKS = 1
) (
    input logic clk,

    // operands, modulus and m', taken in the reset cycle
    input logic [2*WORD_W-1:0] a_pick,
    input logic [2*WORD_W-1:0] b_pick,
    input logic [2*WORD_W-1:0] m_pick,
    input logic [  WORD_W-1:0] mprime_pick,
    input logic [         4:0] srca_pick,
    input logic [         4:0] srcb_pick,
    input logic [         4:0] dst_pick,
    input logic [         3:0] slot_pick,

    // bus values outside their valid cycles
    input logic [2*WORD_W-1:0] mod_junk,
    input logic [  WORD_W-1:0] mprime_junk,
    input logic [  WORD_W-1:0] rsp_junk
);

  localparam int WORDS = 2;
  localparam int MOD_W = WORDS * WORD_W;
  localparam int RD_LAT = 3;
  localparam int COUNT_W = 8;
  localparam int PROD_W = 2 * WORD_W;
  localparam int ACC_W = WORD_W * (WORDS + 1) + 2;
  localparam int SUM_W = 2 * MOD_W + WORD_W;

  // Hold reset for the first cycle
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  wire rst_n = started;

  // Take one multiplication's inputs
  logic [MOD_W-1:0] a_value;
  logic [MOD_W-1:0] b_value;
  logic [MOD_W-1:0] m_value;
  logic [WORD_W-1:0] mprime_value;
  logic [4:0] srca;
  logic [4:0] srcb;
  logic [4:0] dst;
  logic [3:0] slot;
  always_ff @(posedge clk) begin
    a_value <= started ? a_value : a_pick;
    b_value <= started ? b_value : b_pick;
    m_value <= started ? m_value : m_pick;
    mprime_value <= started ? mprime_value : mprime_pick;
    srca <= started ? srca : srca_pick;
    srcb <= started ? srcb : srcb_pick;
    dst <= started ? dst : dst_pick;
    slot <= started ? slot : slot_pick;
  end

  // Keep to an odd two-word modulus with its m', and operands below it
  wire [WORD_W-1:0] mprime_check = m_value[WORD_W-1:0] * mprime_value;
  always_comb begin
    if (started) begin
      assume (m_value[0] && m_value[MOD_W-1:WORD_W] != '0);
      assume (mprime_check == {WORD_W{1'b1}});
      assume (a_value < m_value && b_value < m_value);
      assume (srca != srcb || a_value == b_value);
    end
  end

  // Count cycles from the issue
  logic [COUNT_W-1:0] cycle;
  always_ff @(posedge clk) begin
    if (!rst_n) cycle <= '0;
    else if (cycle != '1) cycle <= cycle + 1'b1;
  end

  wire s_uop_valid = rst_n && cycle == '0;
  wire s_uop_ready;

  // Model the modulus table, data two cycles after the grant
  wire m_mod_valid;
  wire m_mod_ready = 1'b1;
  wire m_mod_ctx;
  wire m_mod_msel;
  logic [1:0] mod_pipe;
  always_ff @(posedge clk) begin
    if (!rst_n) mod_pipe <= '0;
    else mod_pipe <= {mod_pipe[0], m_mod_valid && m_mod_ready};
  end
  wire [MOD_W-1:0] m_mod_m = mod_pipe[1] ? m_value : mod_junk;
  wire [WORD_W-1:0] m_mod_mprime = mod_pipe[1] ? mprime_value : mprime_junk;

  // Model the operand memory read, one word a beat, data RD_LAT cycles after the grant
  wire m_rd_valid;
  wire m_rd_ready = 1'b1;
  wire [3:0] m_rd_slot;
  wire [4:0] m_rd_reg;
  wire [1:0] m_rd_beat;
  wire m_rd_final;
  logic [RD_LAT-1:0] rd_pipe_valid;
  logic [WORD_W-1:0] rd_pipe_data[RD_LAT];

  wire [MOD_W-1:0] rd_register = (m_rd_reg == srca) ? a_value : (m_rd_reg == srcb) ? b_value : '0;
  wire [WORD_W-1:0] rd_beat_data = rd_register[m_rd_beat[0]*WORD_W+:WORD_W];

  always_ff @(posedge clk) begin
    if (!rst_n) rd_pipe_valid <= '0;
    else rd_pipe_valid <= {rd_pipe_valid[RD_LAT-2:0], m_rd_valid && m_rd_ready};
    rd_pipe_data[0] <= rd_beat_data;
    for (int stage = 1; stage < RD_LAT; stage++) rd_pipe_data[stage] <= rd_pipe_data[stage-1];
  end

  wire m_rd_rsp_valid = rd_pipe_valid[RD_LAT-1];
  wire [WORD_W-1:0] m_rd_rsp_data = m_rd_rsp_valid ? rd_pipe_data[RD_LAT-1] : rsp_junk;

  // Model the result write
  wire m_wr_valid;
  wire m_wr_ready = 1'b1;
  wire [3:0] m_wr_slot;
  wire [4:0] m_wr_reg;
  wire [1:0] m_wr_beat;
  wire [WORD_W-1:0] m_wr_data;
  wire m_wr_final;
  wire m_done_valid;
  wire [3:0] m_done_slot;
  wire lane_idle;
  wire lane_busy;

  isk_mmul_lane #(
      .WORD_W     (WORD_W),
      .CHUNK_WORDS(1),
      .MAX_WORDS  (WORDS),
      .NW_W       (4),
      .SLOT_W     (4),
      .REG_IDX_W  (5),
      .BEAT_IDX_W (2),
      .CTX_W      (1),
      .CTXS       (2),
      .GEN_W      (2),
      .RD_LAT     (RD_LAT)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_uop_valid   (s_uop_valid),
      .s_uop_ready   (s_uop_ready),
      .s_uop_slot    (slot),
      .s_uop_ctx     (1'b1),
      .s_uop_nw      (4'd2),
      .s_uop_dst     (dst),
      .s_uop_srca    (srca),
      .s_uop_srcb    (srcb),
      .s_uop_msel    (1'b0),
      .lane_idle     (lane_idle),
      .ctx_gen       (4'b0100),
      .m_mod_valid   (m_mod_valid),
      .m_mod_ready   (m_mod_ready),
      .m_mod_ctx     (m_mod_ctx),
      .m_mod_msel    (m_mod_msel),
      .m_mod_m       (m_mod_m),
      .m_mod_mprime  (m_mod_mprime),
      .m_rd_valid    (m_rd_valid),
      .m_rd_ready    (m_rd_ready),
      .m_rd_slot     (m_rd_slot),
      .m_rd_reg      (m_rd_reg),
      .m_rd_beat     (m_rd_beat),
      .m_rd_final    (m_rd_final),
      .m_rd_rsp_valid(m_rd_rsp_valid),
      .m_rd_rsp_data (m_rd_rsp_data),
      .m_wr_valid    (m_wr_valid),
      .m_wr_ready    (m_wr_ready),
      .m_wr_slot     (m_wr_slot),
      .m_wr_reg      (m_wr_reg),
      .m_wr_beat     (m_wr_beat),
      .m_wr_data     (m_wr_data),
      .m_wr_final    (m_wr_final),
      .m_done_valid  (m_done_valid),
      .m_done_slot   (m_done_slot),
      .lane_busy     (lane_busy)
  );

  // Record the quotient word of each iteration
  logic [WORD_W-1:0] quotient[WORDS];
  logic [1:0] quotient_count;
  always_ff @(posedge clk) begin
    if (!rst_n) quotient_count <= '0;
    else if (dut.u_mi.mi_valid) quotient_count <= quotient_count + 1'b1;
    if (dut.u_mi.mi_valid) quotient[quotient_count[0]] <= dut.u_mi.mi_value;
  end

  // Count the steps as they enter the array
  localparam int STEPS = 8;
  logic [3:0] enter_count;
  always_ff @(posedge clk) begin
    if (!rst_n) enter_count <= '0;
    else if (dut.s2_valid_reg) enter_count <= enter_count + 1'b1;
  end

  // Steps run A then M, chunk 0 then 1, for each iteration
  function automatic logic [WORD_W-1:0] word_of(logic [MOD_W-1:0] value, int index);
    return value[index*WORD_W+:WORD_W];
  endfunction

  logic [WORD_W-1:0] want_x[STEPS];
  logic [WORD_W-1:0] want_y[STEPS];
  always_comb begin
    for (int k = 0; k < STEPS; k++) begin
      want_x[k] = (k % 4 < 2) ? word_of(a_value, k % 2) : word_of(m_value, k % 2);
      want_y[k] = (k % 4 < 2) ? word_of(b_value, k / 4) : quotient[k/4];
    end
  end

  // Record the row sum of each step as it leaves the array
  logic [PROD_W:0] step_rows[STEPS];
  logic [3:0] leave_count;
  wire [PROD_W:0] leave_rows = (PROD_W + 1)'(dut.u_array.a4_sum_reg) +
      (PROD_W + 1)'(dut.u_array.a4_carry_reg);
  always_ff @(posedge clk) begin
    if (!rst_n) leave_count <= '0;
    else if (dut.u_array.a4_valid_reg) leave_count <= leave_count + 1'b1;
    if (dut.u_array.a4_valid_reg) step_rows[leave_count[2:0]] <= leave_rows;
  end

  // Take the row sum as the product of the step's words, which isk_mmul_array_formal
  // and a_operands three cycles earlier prove
  wire [PROD_W-1:0] leave_product = PROD_W'(want_x[leave_count[2:0]]) *
      PROD_W'(want_y[leave_count[2:0]]);
  always_comb begin
    if (DATA_CHECKS != 0 && rst_n && dut.u_array.a4_valid_reg) begin
      assume (leave_rows == (PROD_W + 1)'(leave_product));
    end
  end

  // Expect the accumulator after each step from the row sums
  logic [ACC_W-1:0] expected_step[STEPS];
  always_comb begin
    for (int k = 0; k < STEPS; k++) begin
      expected_step[k] = ACC_W'(step_rows[k]) << (WORD_W * (k % 2));
      if (k % 4 != 0) expected_step[k] = expected_step[k] + expected_step[k-1];
      else if (k != 0) expected_step[k] = expected_step[k] + (expected_step[k-1] >> WORD_W);
    end
  end

  // Expect each quotient word from the low accumulator word, a0 b_i and m'
  logic [WORD_W-1:0] digit_base[WORDS];
  logic [WORD_W-1:0] digit_want[WORDS];
  always_comb begin
    for (int i = 0; i < WORDS; i++) begin
      digit_base[i] = WORD_W'(PROD_W'(a_value[WORD_W-1:0]) * PROD_W'(word_of(b_value, i)));
      if (i != 0)
        digit_base[i] = digit_base[i] + word_of(MOD_W'(expected_step[4*i-1] >> WORD_W), 0);
      digit_want[i] = digit_base[i] * mprime_value;
    end
  end
  wire [WORD_W-1:0] quotient_want = digit_want[quotient_count[0]];

  // Take t + m0 q = 0 mod 2^8 for each recorded q, which isk_mmul_digit_formal and
  // a_quotient at the recording prove
  always_comb begin
    for (int i = 0; i < WORDS; i++) begin
      if (DATA_CHECKS != 0 && rst_n && quotient_count > i) begin
        assume (WORD_W'(digit_base[i] + WORD_W'(PROD_W'(m_value[WORD_W-1:0]) *
                                                PROD_W'(quotient[i]))) == '0);
      end
    end
  end

  logic [3:0] tap_count;
  always_ff @(posedge clk) begin
    if (!rst_n) tap_count <= '0;
    else if (dut.tap_valid) tap_count <= tap_count + 1'b1;
  end

  wire [ACC_W-1:0] tap_value = dut.tap_sum + dut.tap_carry;
  wire [ACC_W-1:0] tap_expected = expected_step[tap_count[2:0]];
  wire [WORD_W-1:0] enter_want_x = want_x[enter_count[2:0]];
  wire [WORD_W-1:0] enter_want_y = want_y[enter_count[2:0]];

  // Gather the written beats
  wire write_beat = m_wr_valid && m_wr_ready;
  wire write_last = write_beat && m_wr_final;
  logic [MOD_W-1:0] written;
  logic [1:0] beats_seen;
  logic finished;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beats_seen <= '0;
      finished   <= 1'b0;
    end else begin
      if (write_beat) beats_seen <= beats_seen + 1'b1;
      if (write_last) finished <= 1'b1;
    end
    if (write_beat) written[m_wr_beat[0]*WORD_W+:WORD_W] <= m_wr_data;
  end

  wire  [MOD_W-1:0] result = {m_wr_data, written[WORD_W-1:0]};

  // Sum the row sums, which are the products of the words a_operands checks: a b + q m
  logic [SUM_W-1:0] certified;
  always_comb begin
    certified = '0;
    for (int k = 0; k < STEPS; k++) begin
      certified = certified + (SUM_W'(step_rows[k]) << (WORD_W * (k % 2 + k / 4)));
    end
  end

  // result R = a b + q m - c m R with c 0 or 1 makes result R = a b mod m
  wire [SUM_W-1:0] scaled = SUM_W'(result) << MOD_W;
  wire [SUM_W-1:0] scaled_more = scaled + (SUM_W'(m_value) << MOD_W);
  wire result_ok = result < m_value && (scaled == certified || scaled_more == certified);

  // Check each step's words, its sum, the dropped low words and the result
  if (DATA_CHECKS != 0) begin : g_data
    a_operands :
    assert property (@(posedge clk) !(rst_n && dut.s2_valid_reg) ||
        (enter_count < STEPS && dut.s2_x_reg == enter_want_x && dut.s2_y_reg == enter_want_y));

    a_quotient :
    assert property (@(posedge clk) !(rst_n && dut.u_mi.mi_valid) ||
        (quotient_count < WORDS && dut.u_mi.mi_value == quotient_want));

    a_accumulator :
    assert property (@(posedge clk) !(rst_n && dut.tap_valid) || tap_value == tap_expected);

    a_low_word :
    assert property (@(posedge clk) !(rst_n && dut.tap_valid && tap_count[1:0] == 2'd3) ||
        tap_expected[WORD_W-1:0] == '0);

    a_product :
    assert property (@(posedge clk) !(rst_n && write_last) || result_ok);
  end

  // Check the result's place, the reads and the latency from issue to the final write
  a_place :
  assert property (@(posedge clk) !(rst_n && write_beat) ||
      (m_wr_slot == slot && m_wr_reg == dst && m_wr_beat == {1'b0, beats_seen[0]} &&
       m_wr_final == beats_seen[0] && !finished));

  a_reads :
  assert property (@(posedge clk) !(rst_n && m_rd_valid) ||
      (m_rd_slot == slot && (m_rd_reg == srca || m_rd_reg == srcb) && m_rd_beat < WORDS));

  a_latency :
  assert property (@(posedge clk) !(rst_n && cycle == LATENCY) || finished || write_last);

  c_square :
  cover property (@(posedge clk) rst_n && write_last && srca == srcb);

  c_product :
  cover property (@(posedge clk) rst_n && write_last && srca != srcb);

endmodule
