// Two-word CIOS reference recurrence

module isk_mmul_cios_model #(
    parameter int WORD_W = 8
) (
    input logic [2*WORD_W-1:0] a,
    input logic [2*WORD_W-1:0] b,
    input logic [2*WORD_W-1:0] m,
    input logic [  WORD_W-1:0] mprime,

    // step words and products, A then M, chunk 0 then 1, for each iteration
    output logic [  WORD_W-1:0] step_x      [8],
    output logic [  WORD_W-1:0] step_y      [8],
    output logic [2*WORD_W-1:0] step_product[8],

    // quotient words and the accumulator after each step
    output logic [  WORD_W-1:0] quotient[2],
    output logic [WORD_W*3+1:0] step_acc[8],

    // T before the final subtraction, and the result
    output logic [  2*WORD_W:0] final_value,
    output logic [2*WORD_W-1:0] result
);

  localparam int WORDS = 2;
  localparam int STEPS = 4 * WORDS;
  localparam int PROD_W = 2 * WORD_W;
  localparam int ACC_W = WORD_W * 3 + 2;

  function automatic logic [WORD_W-1:0] word_of(logic [2*WORD_W-1:0] value, int index);
    return value[index*WORD_W+:WORD_W];
  endfunction

  logic [ACC_W-1:0] carried[WORDS];
  logic [WORD_W-1:0] digit_base[WORDS];

  always_comb begin
    for (int i = 0; i < WORDS; i++) begin
      // Take the accumulator left by the last iteration, shifted by one word
      carried[i] = (i == 0) ? '0 : step_acc[4*i-1] >> WORD_W;

      // Run the A-steps
      for (int c = 0; c < WORDS; c++) begin
        step_x[4*i+c] = word_of(a, c);
        step_y[4*i+c] = word_of(b, i);
      end

      // Choose the quotient word that clears the low word
      digit_base[i] = WORD_W'(carried[i]) +
          WORD_W'(PROD_W'(word_of(a, 0)) * PROD_W'(word_of(b, i)));
      quotient[i] = digit_base[i] * mprime;

      // Run the M-steps
      for (int c = 0; c < WORDS; c++) begin
        step_x[4*i+2+c] = word_of(m, c);
        step_y[4*i+2+c] = quotient[i];
      end

      // Accumulate the products at their chunks
      for (int s = 4 * i; s < 4 * i + 4; s++) begin
        step_product[s] = PROD_W'(step_x[s]) * PROD_W'(step_y[s]);
        step_acc[s] = (ACC_W'(step_product[s]) << (WORD_W * (s % 2))) +
            ((s == 4 * i) ? carried[i] : step_acc[s-1]);
      end
    end

    // Drop the last low word and subtract m once if needed
    final_value = (2 * WORD_W + 1)'(step_acc[STEPS-1] >> WORD_W);
    result = (final_value >= {1'b0, m}) ? (2 * WORD_W)'(final_value - {1'b0, m}) :
        (2 * WORD_W)'(final_value);
  end

endmodule
