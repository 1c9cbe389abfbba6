// Montgomery digit proof harness

// The lane proof takes this as an assumption: with m m' = -1 mod 2^W, adding
// m (t m' mod 2^W) to t clears the low word.
module isk_mmul_digit_formal #(
    parameter int WORD_W = 8
) (
    input logic [WORD_W-1:0] low,
    input logic [WORD_W-1:0] m_low,
    input logic [WORD_W-1:0] mprime
);

  wire [WORD_W-1:0] check = m_low * mprime;
  wire [WORD_W-1:0] digit = low * mprime;
  wire [WORD_W-1:0] cleared = low + m_low * digit;

  always_comb begin
    assume (check == {WORD_W{1'b1}});
    assert (cleared == '0);
  end

endmodule
