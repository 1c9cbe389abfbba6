// CIOS recurrence proof harness

module isk_mmul_cios_formal
  import isk_mmul_formal_pkg::word_product_sum;
#(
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

  if (WORD_W != isk_mmul_formal_pkg::WORD_W || SUM_W != isk_mmul_formal_pkg::SUM_W) begin : g_width
    $error("the word product sum is defined for %0d-bit words", isk_mmul_formal_pkg::WORD_W);
  end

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

  // Sum a b and q m from their word products. The product task checks this sum
  // against the integer product for every pair of two-word factors.
  wire [MOD_W-1:0] q = {quotient[1], quotient[0]};
  wire [SUM_W-1:0] ab_sum = word_product_sum(a, b);
  wire [SUM_W-1:0] qm_sum = word_product_sum(m, q);
  wire [SUM_W-1:0] expanded = ab_sum + qm_sum;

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
