// Multiplier lane proof harness
`include "isk_defs.vh"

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
      .s_uop_long    (1'b0),
      .s_uop_op      (`ISK_UOP_MMUL),
      .s_uop_imm     ('0),
      .s_uop_lctx    ('0),
      .long_ready    (),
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
      .m_done_fmask  (),
      .m_done_fval   (),
      .lane_busy     (lane_busy)
  );

  // Run the reference recurrence on the picked words
  localparam int STEPS = 4 * WORDS;
  logic [WORD_W-1:0] pick_x[STEPS];
  logic [WORD_W-1:0] pick_y[STEPS];
  logic [PROD_W-1:0] pick_product[STEPS];
  logic [WORD_W-1:0] pick_quotient[WORDS];
  logic [ACC_W-1:0] pick_acc[STEPS];
  logic [MOD_W-1:0] pick_result;

  isk_mmul_cios_model #(
      .WORD_W(WORD_W)
  ) model (
      .a           (a_pick),
      .b           (b_pick),
      .m           (m_pick),
      .mprime      (mprime_pick),
      .step_x      (pick_x),
      .step_y      (pick_y),
      .step_product(pick_product),
      .quotient    (pick_quotient),
      .step_acc    (pick_acc),
      .final_value (),
      .result      (pick_result)
  );

  // Hold its values from the reset cycle. Registering them forms each product once
  // in the unrolled trace instead of once per step, which the solver needs.
  logic [WORD_W-1:0] want_x[STEPS];
  logic [WORD_W-1:0] want_y[STEPS];
  logic [PROD_W-1:0] want_product[STEPS];
  logic [WORD_W-1:0] want_quotient[WORDS];
  logic [ACC_W-1:0] want_acc[STEPS];
  logic [MOD_W-1:0] want_result;
  always_ff @(posedge clk) begin
    if (!started) begin
      for (int k = 0; k < STEPS; k++) begin
        want_x[k] <= pick_x[k];
        want_y[k] <= pick_y[k];
        want_product[k] <= pick_product[k];
        want_acc[k] <= pick_acc[k];
      end
      for (int i = 0; i < WORDS; i++) want_quotient[i] <= pick_quotient[i];
      want_result <= pick_result;
    end
  end

  // Take the dropped low words as zero, which the cios_low task proves
  always_comb begin
    if (DATA_CHECKS != 0 && started) begin
      for (int i = 0; i < WORDS; i++) assume (want_acc[4*i+3][WORD_W-1:0] == '0);
    end
  end

  // Count the quotient launches and results
  wire launch_valid = dut.u_mi.launch_valid;
  logic [1:0] launch_count;
  logic [1:0] quotient_count;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      launch_count   <= '0;
      quotient_count <= '0;
    end else begin
      if (launch_valid) launch_count <= launch_count + 1'b1;
      if (dut.u_mi.mi_valid) quotient_count <= quotient_count + 1'b1;
    end
  end

  // Expect a launch to carry a0, b_i, m' and the low word left by the last iteration
  wire [WORD_W-1:0] launch_low = dut.u_mi.launch_t_sum + dut.u_mi.launch_t_carry +
      WORD_W'(dut.u_mi.launch_t_cin);
  wire [WORD_W-1:0] launch_want_low = (launch_count == 2'd1) ? want_acc[3][2*WORD_W-1:WORD_W] : '0;
  wire [WORD_W-1:0] launch_want_b = (launch_count == 2'd1) ? b_value[2*WORD_W-1:WORD_W] :
      b_value[WORD_W-1:0];
  wire launch_ok = launch_count < WORDS && dut.u_mi.launch_first == (launch_count == 2'd0) &&
      dut.u_mi.launch_a0 == a_value[WORD_W-1:0] && dut.u_mi.launch_b == launch_want_b &&
      dut.u_mi.launch_mprime == mprime_value &&
      (dut.u_mi.launch_first || launch_low == launch_want_low);

  // Take each quotient word as the recurrence's, which the mi task proves from the
  // launch values that a_launch checks five cycles earlier
  always_comb begin
    if (DATA_CHECKS != 0 && rst_n && dut.u_mi.mi_valid && quotient_count < WORDS) begin
      assume (dut.u_mi.mi_value == want_quotient[quotient_count[0]]);
    end
  end

  // Count the steps as they enter and leave the array
  logic [3:0] enter_count;
  logic [3:0] leave_count;
  logic [3:0] tap_count;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enter_count <= '0;
      leave_count <= '0;
      tap_count   <= '0;
    end else begin
      if (dut.s2_valid_reg) enter_count <= enter_count + 1'b1;
      if (dut.u_array.a4_valid_reg) leave_count <= leave_count + 1'b1;
      if (dut.tap_valid) tap_count <= tap_count + 1'b1;
    end
  end

  // Take the row sum as the product of the step's words, which the array task
  // proves from the words that a_operands checks three cycles earlier
  wire [PROD_W:0] leave_rows = (PROD_W + 1)'(dut.u_array.a4_sum_reg) +
      (PROD_W + 1)'(dut.u_array.a4_carry_reg);
  always_comb begin
    if (DATA_CHECKS != 0 && rst_n && dut.u_array.a4_valid_reg && leave_count < STEPS) begin
      assume (leave_rows == (PROD_W + 1)'(want_product[leave_count[2:0]]));
    end
  end

  wire [ACC_W-1:0] tap_value = dut.tap_sum + dut.tap_carry;
  wire [ACC_W-1:0] tap_expected = want_acc[tap_count[2:0]];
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

  wire [MOD_W-1:0] result = {m_wr_data, written[WORD_W-1:0]};

  // Check each step's words, each launch, each accumulator value and the result
  if (DATA_CHECKS != 0) begin : g_data
    a_operands :
    assert property (@(posedge clk) !(rst_n && dut.s2_valid_reg) ||
        (enter_count < STEPS && dut.s2_x_reg == enter_want_x && dut.s2_y_reg == enter_want_y));

    a_launch :
    assert property (@(posedge clk) !(rst_n && launch_valid) || launch_ok);

    a_quotient :
    assert property (@(posedge clk) !(rst_n && dut.u_mi.mi_valid) || quotient_count < WORDS);

    a_accumulator :
    assert property (@(posedge clk) !(rst_n && dut.tap_valid) ||
        (tap_count < STEPS && tap_value == tap_expected));

    a_result :
    assert property (@(posedge clk) !(rst_n && write_last) || result == want_result);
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
