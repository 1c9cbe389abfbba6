// CIOS recurrence proof harness

module isk_mmul_cios_formal #(
    parameter int WORD_W = 8,
    parameter int PART   = 0
) (
    input logic [2*WORD_W-1:0] a,
    input logic [2*WORD_W-1:0] b,
    input logic [2*WORD_W-1:0] m,
    input logic [  WORD_W-1:0] mprime
);

  localparam int MOD_W = 2 * WORD_W;
  localparam int SUM_W = 2 * MOD_W + WORD_W;
  localparam int ACC_W = WORD_W * 3 + 2;

  logic [WORD_W-1:0] step_x[8];
  logic [WORD_W-1:0] step_y[8];
  logic [MOD_W-1:0] step_product[8];
  logic [WORD_W-1:0] quotient[2];
  logic [ACC_W-1:0] step_acc[8];
  logic [MOD_W:0] final_value;
  logic [MOD_W-1:0] result;

  isk_mmul_cios_model #(
      .WORD_W(WORD_W)
  ) model (
      .a           (a),
      .b           (b),
      .m           (m),
      .mprime      (mprime),
      .step_x      (step_x),
      .step_y      (step_y),
      .step_product(step_product),
      .quotient    (quotient),
      .step_acc    (step_acc),
      .final_value (final_value),
      .result      (result)
  );

  // Sum a b + q m word by word
  logic [SUM_W-1:0] expanded;
  always_comb begin
    expanded = '0;
    for (int i = 0; i < 2; i++) begin
      for (int j = 0; j < 2; j++) begin
        expanded = expanded + (SUM_W'(MOD_W'(a[j*WORD_W+:WORD_W]) * MOD_W'(b[i*WORD_W+:WORD_W]))
            << (WORD_W * (i + j)));
      end
      for (int j = 0; j < 2; j++) begin
        expanded = expanded + (SUM_W'(MOD_W'(m[j*WORD_W+:WORD_W]) * MOD_W'(quotient[i]))
            << (WORD_W * (i + j)));
      end
    end
  end

  wire [WORD_W-1:0] mprime_check = m[WORD_W-1:0] * mprime;
  wire subtracted = final_value >= {1'b0, m};
  wire [SUM_W-1:0] scaled = (SUM_W'(result) + (subtracted ? SUM_W'(m) : '0)) << MOD_W;

  // Keep to an odd two-word modulus with its m', and operands below it
  always_comb begin
    assume (m[0] && m[MOD_W-1:WORD_W] != '0);
    assume (mprime_check == {WORD_W{1'b1}});
    assume (a < m && b < m);
  end

  // Check one part: 0 the dropped low words, 1 (t + c m) R = a b + q m with the
  // low words taken from part 0, 2 t < m
  wire low_words_zero = step_acc[3][WORD_W-1:0] == '0 && step_acc[7][WORD_W-1:0] == '0;
  always_comb begin
    case (PART)
      0: a_low_words : assert (low_words_zero);
      1: begin
        assume (low_words_zero);
        a_expansion : assert (scaled == expanded);
      end
      default: a_reduced : assert (result < m);
    endcase
  end

endmodule
