// Word product sum check

// Every SAT and SMT engine here leaves the equivalence of a 16 by 16 bit product
// with its word products undecided, so the check walks all 2^32 factor pairs.
module isk_mmul_product_check;

  import isk_mmul_formal_pkg::*;

  initial begin
    longint checked;
    longint errors;
    logic [SUM_W-1:0] sum;
    checked = 0;
    errors  = 0;

    // Compare the sum with the product for every pair of factors
    for (int x = 0; x < 2 ** FACTOR_W; x++) begin
      for (int y = 0; y < 2 ** FACTOR_W; y++) begin
        sum = word_product_sum(FACTOR_W'(x), FACTOR_W'(y));
        if (sum != SUM_W'(x) * SUM_W'(y)) begin
          if (errors < 5) $display("product: x %0d y %0d gives %0d", x, y, sum);
          errors++;
        end
        checked++;
      end

      // Report every eighth of the range
      if (x % (2 ** FACTOR_W / 8) == 2 ** FACTOR_W / 8 - 1) begin
        $display("product: x up to %0d, %0d pairs, %0d mismatches", x, checked, errors);
      end
    end

    if (errors == 0 && checked == 64'd1 << (2 * FACTOR_W))
      $display("product: PASS, %0d pairs", checked);
    else $display("product: FAIL, %0d pairs, %0d mismatches", checked, errors);
    $finish;
  end

endmodule
