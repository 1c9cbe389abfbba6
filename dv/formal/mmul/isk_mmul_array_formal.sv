// Multiplier array proof harness

// Free inputs are ports of this top module because read_slang keeps the
// anyseq and anyconst attributes as plain wire attributes.
module isk_mmul_array_formal #(
    parameter int WORD_W = 8,
    parameter int CHUNK_WORDS = 1
) (
    input logic                          clk,
    input logic                          step_valid,
    input logic [WORD_W*CHUNK_WORDS-1:0] step_x,
    input logic [            WORD_W-1:0] step_y,
    input logic                          step_chunk,
    input logic                          step_first,
    input logic                          step_shift
);

  localparam int PROD_W = WORD_W * (CHUNK_WORDS + 1);
  localparam int ACC_W = WORD_W * 3 + 2;

  // Hold reset for the first cycle
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  wire rst_n = started;

  wire [WORD_W-1:0] ring_sum_lo;
  wire [WORD_W-1:0] ring_carry_lo;
  wire ring_cin;
  wire tap_valid;
  wire tap_tag;
  wire [ACC_W-1:0] tap_sum;
  wire [ACC_W-1:0] tap_carry;

  isk_mmul_array #(
      .WORD_W     (WORD_W),
      .CHUNK_WORDS(CHUNK_WORDS),
      .MAX_WORDS  (2),
      .CHUNK_IDX_W(1),
      .TAG_W      (1)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .step_valid   (step_valid),
      .step_x       (step_x),
      .step_y       (step_y),
      .step_chunk   (step_chunk),
      .step_first   (step_first),
      .step_shift   (step_shift),
      .step_tag     (1'b0),
      .ring_sum_lo  (ring_sum_lo),
      .ring_carry_lo(ring_carry_lo),
      .ring_cin     (ring_cin),
      .tap_valid    (tap_valid),
      .tap_tag      (tap_tag),
      .tap_sum      (tap_sum),
      .tap_carry    (tap_carry)
  );

  // Delay the plain product to the last tree stage
  logic [PROD_W-1:0] product_one;
  logic [PROD_W-1:0] product_two;
  logic [PROD_W-1:0] product_three;
  logic [2:0] product_valid;
  always_ff @(posedge clk) begin
    if (!rst_n) product_valid <= '0;
    else product_valid <= {product_valid[1:0], step_valid};
    product_one   <= PROD_W'(step_x) * PROD_W'(step_y);
    product_two   <= product_one;
    product_three <= product_two;
  end

  // Check that the two rows of the tree sum to x y with no carry out
  a_rows :
  assert property (@(posedge clk) !(rst_n && product_valid[2]) ||
      (PROD_W + 1)'(dut.a4_sum_reg) + (PROD_W + 1)'(dut.a4_carry_reg) == (PROD_W + 1)'(product_three));

endmodule
