// Carry-save reduction tree
module isk_mmul_tree #(
    parameter integer WIDTH    = 64,
    parameter integer ROWS_IN  = 64,
    parameter integer ROWS_OUT = 2
) (
    input  wire [ ROWS_IN*WIDTH-1:0] rows_in,
    output wire [ROWS_OUT*WIDTH-1:0] rows_out
);

  // Row count after a number of 3:2 levels
  function integer rows_at;
    input integer rows;
    input integer levels;
    integer k;
    begin
      rows_at = rows;
      for (k = 0; k < levels; k = k + 1) rows_at = (rows_at / 3) * 2 + rows_at % 3;
    end
  endfunction

  // Levels needed to reach the target row count
  function integer levels_to;
    input integer rows;
    input integer target;
    integer k;
    integer r;
    begin
      levels_to = 0;
      r = rows;
      for (k = 0; k < 64; k = k + 1) begin
        if (r > target) begin
          r = (r / 3) * 2 + r % 3;
          levels_to = levels_to + 1;
        end
      end
    end
  endfunction

  localparam integer LEVELS = levels_to(ROWS_IN, ROWS_OUT);

  wire [ROWS_IN*WIDTH-1:0] stage[0:LEVELS];

  assign stage[0] = rows_in;

  genvar level;
  genvar group;
  generate
    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      localparam integer ROWS = rows_at(ROWS_IN, level);
      localparam integer GROUPS = ROWS / 3;
      localparam integer REST = ROWS % 3;
      localparam integer NEXT = rows_at(ROWS_IN, level + 1);

      // Compress each group of three rows
      for (group = 0; group < GROUPS; group = group + 1) begin : g_group
        wire [WIDTH-1:0] x = stage[level][(3*group)*WIDTH+:WIDTH];
        wire [WIDTH-1:0] y = stage[level][(3*group+1)*WIDTH+:WIDTH];
        wire [WIDTH-1:0] z = stage[level][(3*group+2)*WIDTH+:WIDTH];
        // The top carry leaves the row, which the true sum never reaches
        /* verilator lint_off UNUSEDSIGNAL */
        wire [WIDTH-1:0] majority = (x & y) | (x & z) | (y & z);
        /* verilator lint_on UNUSEDSIGNAL */
        assign stage[level+1][(2*group)*WIDTH+:WIDTH]   = x ^ y ^ z;
        assign stage[level+1][(2*group+1)*WIDTH+:WIDTH] = {majority[WIDTH-2:0], 1'b0};
      end

      // Pass the leftover rows
      if (REST != 0) begin : g_rest
        assign stage[level+1][(2*GROUPS)*WIDTH+:REST*WIDTH] = stage[level][(3*GROUPS)*WIDTH+:REST*WIDTH];
      end

      // Clear the unused rows
      for (group = NEXT; group < ROWS_IN; group = group + 1) begin : g_clear
        assign stage[level+1][group*WIDTH+:WIDTH] = {WIDTH{1'b0}};
      end
    end
  endgenerate

  assign rows_out = stage[LEVELS][ROWS_OUT*WIDTH-1:0];

endmodule
