// Long row resolve and subtract
module isk_mmul_lrow #(
    parameter integer WORD_W = 64,
    parameter integer HIGH_W = 66,
    parameter integer TAG_W  = 8
) (
    input wire clk,
    input wire rst_n,

    // one row per cycle, the first and last of a pass flagged
    input wire                in_valid,
    input wire [         1:0] in_mode,
    input wire                in_first,
    input wire                in_last,
    input wire [   TAG_W-1:0] in_tag,
    input wire [4*WORD_W-1:0] in_sum,
    input wire [4*WORD_W-1:0] in_carry,
    input wire [4*WORD_W-1:0] in_sub,
    input wire                in_cin,
    input wire [  HIGH_W-1:0] in_top_sum,
    input wire [  HIGH_W-1:0] in_top_carry,

    // value and value minus the subtrahend, five cycles later
    output wire                out_valid,
    output wire                out_last,
    output wire [   TAG_W-1:0] out_tag,
    output wire [4*WORD_W-1:0] out_value,
    output wire [4*WORD_W-1:0] out_diff,
    output wire                out_ge,
    output wire                out_eq
);

  localparam [1:0] MODE_ADD = 2'd0;
  localparam [1:0] MODE_SHIFT = 2'd1;
  localparam integer ROW_W = 4 * WORD_W;
  localparam integer SEG_W = WORD_W + 1;

  // Place the top words of the last row over word 3
  wire top_use = in_mode == MODE_ADD && in_last;
  wire [ROW_W-1:0] add_sum = top_use ? {in_top_sum[WORD_W-1:0], in_sum[3*WORD_W-1:0]} : in_sum;
  wire [ROW_W-1:0] add_carry = top_use ? {in_top_carry[WORD_W-1:0], in_carry[3*WORD_W-1:0]} :
      in_carry;
  wire [2:0] top_high = top_use ? {1'b0, in_top_sum[HIGH_W-1:WORD_W]} +
      {1'b0, in_top_carry[HIGH_W-1:WORD_W]} : 3'd0;

  // Shift in the top bit of the previous row
  reg shift_bit_reg;
  wire shift_in = in_first ? 1'b0 : shift_bit_reg;
  wire [ROW_W-1:0] shifted = {in_sum[ROW_W-2:0], shift_in};

  always @(posedge clk) begin
    if (!rst_n) begin
      shift_bit_reg <= 1'b0;
    end else if (in_valid && in_mode == MODE_SHIFT) begin
      shift_bit_reg <= in_sum[ROW_W-1];
    end
  end

  // Add each word for both carries in
  wire [ROW_W-1:0] left = in_mode == MODE_ADD ? add_sum : in_mode == MODE_SHIFT ? shifted : in_sum;
  wire [ROW_W-1:0] right = in_mode == MODE_ADD ? add_carry : {ROW_W{1'b0}};
  wire [4*SEG_W-1:0] add_zero;
  wire [4*SEG_W-1:0] add_one;
  genvar w;
  generate
    for (w = 0; w < 4; w = w + 1) begin : g_add
      wire [WORD_W-1:0] x = left[w*WORD_W+:WORD_W];
      wire [WORD_W-1:0] y = right[w*WORD_W+:WORD_W];
      // Add one through the low bit, so each sum stays one adder
      /* verilator lint_off UNUSEDSIGNAL */
      wire [WORD_W+1:0] inc = {1'b0, x, 1'b1} + {1'b0, y, 1'b1};
      /* verilator lint_on UNUSEDSIGNAL */
      assign add_zero[w*SEG_W+:SEG_W] = {1'b0, x} + {1'b0, y};
      assign add_one[w*SEG_W+:SEG_W]  = inc[WORD_W+1:1];
    end
  endgenerate

  reg               r2_valid_reg;
  reg               r2_first_reg;
  reg               r2_last_reg;
  reg [  TAG_W-1:0] r2_tag_reg;
  reg [4*SEG_W-1:0] r2_zero_reg;
  reg [4*SEG_W-1:0] r2_one_reg;
  reg               r2_cin_reg;
  reg [        2:0] r2_high_reg;
  reg [  ROW_W-1:0] r2_sub_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      r2_valid_reg <= 1'b0;
    end else begin
      r2_valid_reg <= in_valid;
    end
    r2_first_reg <= in_first;
    r2_last_reg  <= in_last;
    r2_tag_reg   <= in_tag;
    r2_zero_reg  <= add_zero;
    r2_one_reg   <= add_one;
    r2_cin_reg   <= in_mode == MODE_ADD && in_cin;
    r2_high_reg  <= in_mode == MODE_SHIFT ? {2'b00, in_last && in_sum[ROW_W-1]} : top_high;
    r2_sub_reg   <= in_sub;
  end

  // Select the words along the carry chain, which runs on from the previous row
  reg                 row_carry_reg;
  reg     [ROW_W-1:0] value;
  reg                 chain;
  integer             k;
  always @* begin
    chain = r2_first_reg ? r2_cin_reg : row_carry_reg;
    for (k = 0; k < 4; k = k + 1) begin
      value[k*WORD_W+:WORD_W] = chain ? r2_one_reg[k*SEG_W+:WORD_W] : r2_zero_reg[k*SEG_W+:WORD_W];
      chain = chain ? r2_one_reg[k*SEG_W+WORD_W] : r2_zero_reg[k*SEG_W+WORD_W];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      row_carry_reg <= 1'b0;
    end else if (r2_valid_reg) begin
      row_carry_reg <= chain;
    end
  end

  reg             r3_valid_reg;
  reg             r3_first_reg;
  reg             r3_last_reg;
  reg [TAG_W-1:0] r3_tag_reg;
  reg [ROW_W-1:0] r3_value_reg;
  reg             r3_over_reg;
  reg [ROW_W-1:0] r3_sub_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      r3_valid_reg <= 1'b0;
    end else begin
      r3_valid_reg <= r2_valid_reg;
    end
    r3_first_reg <= r2_first_reg;
    r3_last_reg  <= r2_last_reg;
    r3_tag_reg   <= r2_tag_reg;
    r3_value_reg <= value;
    r3_over_reg  <= chain || r2_high_reg != 3'd0;
    r3_sub_reg   <= r2_sub_reg;
  end

  // Subtract each word for both borrows in
  wire [4*SEG_W-1:0] sub_zero;
  wire [4*SEG_W-1:0] sub_one;
  generate
    for (w = 0; w < 4; w = w + 1) begin : g_sub
      wire [WORD_W-1:0] x = r3_value_reg[w*WORD_W+:WORD_W];
      wire [WORD_W-1:0] y = ~r3_sub_reg[w*WORD_W+:WORD_W];
      /* verilator lint_off UNUSEDSIGNAL */
      wire [WORD_W+1:0] inc = {1'b0, x, 1'b1} + {1'b0, y, 1'b1};
      /* verilator lint_on UNUSEDSIGNAL */
      assign sub_zero[w*SEG_W+:SEG_W] = {1'b0, x} + {1'b0, y};
      assign sub_one[w*SEG_W+:SEG_W]  = inc[WORD_W+1:1];
    end
  endgenerate

  reg               r4_valid_reg;
  reg               r4_first_reg;
  reg               r4_last_reg;
  reg [  TAG_W-1:0] r4_tag_reg;
  reg [  ROW_W-1:0] r4_value_reg;
  reg               r4_over_reg;
  reg [4*SEG_W-1:0] r4_zero_reg;
  reg [4*SEG_W-1:0] r4_one_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      r4_valid_reg <= 1'b0;
    end else begin
      r4_valid_reg <= r3_valid_reg;
    end
    r4_first_reg <= r3_first_reg;
    r4_last_reg  <= r3_last_reg;
    r4_tag_reg   <= r3_tag_reg;
    r4_value_reg <= r3_value_reg;
    r4_over_reg  <= r3_over_reg;
    r4_zero_reg  <= sub_zero;
    r4_one_reg   <= sub_one;
  end

  // Select along the borrow chain, a carry of one meaning no borrow
  reg             sub_carry_reg;
  reg             zero_run_reg;
  reg [ROW_W-1:0] diff;
  reg             sub_chain;
  always @* begin
    sub_chain = r4_first_reg ? 1'b1 : sub_carry_reg;
    for (k = 0; k < 4; k = k + 1) begin
      diff[k*WORD_W+:WORD_W] = sub_chain ? r4_one_reg[k*SEG_W+:WORD_W] :
          r4_zero_reg[k*SEG_W+:WORD_W];
      sub_chain = sub_chain ? r4_one_reg[k*SEG_W+WORD_W] : r4_zero_reg[k*SEG_W+WORD_W];
    end
  end

  wire zero_run = (r4_first_reg || zero_run_reg) && diff == {ROW_W{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      sub_carry_reg <= 1'b0;
      zero_run_reg  <= 1'b0;
    end else if (r4_valid_reg) begin
      sub_carry_reg <= sub_chain;
      zero_run_reg  <= zero_run;
    end
  end

  reg             r5_valid_reg;
  reg             r5_last_reg;
  reg [TAG_W-1:0] r5_tag_reg;
  reg [ROW_W-1:0] r5_value_reg;
  reg [ROW_W-1:0] r5_diff_reg;
  reg             r5_ge_reg;
  reg             r5_eq_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      r5_valid_reg <= 1'b0;
    end else begin
      r5_valid_reg <= r4_valid_reg;
    end
    r5_last_reg  <= r4_last_reg;
    r5_tag_reg   <= r4_tag_reg;
    r5_value_reg <= r4_value_reg;
    r5_diff_reg  <= diff;
    r5_ge_reg    <= r4_over_reg || sub_chain;
    r5_eq_reg    <= zero_run && sub_chain;
  end

  assign out_valid = r5_valid_reg;
  assign out_last  = r5_last_reg;
  assign out_tag   = r5_tag_reg;
  assign out_value = r5_value_reg;
  assign out_diff  = r5_diff_reg;
  assign out_ge    = r5_ge_reg;
  assign out_eq    = r5_eq_reg;

endmodule
