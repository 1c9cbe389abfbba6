// Multiplier proof functions

package isk_mmul_formal_pkg;

  localparam int WORD_W = 8;
  localparam int FACTOR_W = 2 * WORD_W;
  localparam int SUM_W = 5 * WORD_W;

  // Sum the four word products of two two-word factors, each shifted to its place
  function automatic logic [SUM_W-1:0] word_product_sum(logic [FACTOR_W-1:0] x,
                                                        logic [FACTOR_W-1:0] y);
    logic [SUM_W-1:0] sum;
    sum = '0;
    for (int i = 0; i < 2; i++) begin
      for (int j = 0; j < 2; j++) begin
        sum = sum + (SUM_W'(FACTOR_W'(x[j*WORD_W+:WORD_W]) * FACTOR_W'(y[i*WORD_W+:WORD_W]))
            << (WORD_W * (i + j)));
      end
    end
    return sum;
  endfunction

endpackage
