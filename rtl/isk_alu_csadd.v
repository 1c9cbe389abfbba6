// Three-input carry-select adder
module isk_alu_csadd #(
    parameter integer WIDTH = 580
) (
    input  wire             clk,
    input  wire [WIDTH-1:0] x,
    input  wire [WIDTH-1:0] y,
    input  wire [WIDTH-1:0] z,
    input  wire             cin,
    output reg  [WIDTH-1:0] sum
);

  localparam integer SEG_W = 64;
  localparam integer SEGS = (WIDTH + SEG_W - 1) / SEG_W;
  localparam integer PAD_W = SEGS * SEG_W;

  wire    [         PAD_W-1:0] save_sum;
  wire    [         PAD_W-1:0] save_carry;
  // The top majority bit and the pad bits of the sum fall outside the width.
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [         WIDTH-1:0] majority;

  reg     [SEGS*(SEG_W+1)-1:0] low_reg;
  reg     [SEGS*(SEG_W+1)-1:0] high_reg;
  reg                          cin_reg;

  reg     [         PAD_W-1:0] sum_pad;
  /* verilator lint_on UNUSEDSIGNAL */
  reg                          carry;
  integer                      i;

  genvar s;

  // Compress three operands to two
  assign majority   = (x & y) | (x & z) | (y & z);
  assign save_sum   = {{(PAD_W - WIDTH) {1'b0}}, x ^ y ^ z};
  assign save_carry = {{(PAD_W - WIDTH) {1'b0}}, majority[WIDTH-2:0], 1'b0};

  // Add each segment for both carry-ins
  // The carry-in of one is set as a low bit of both operands, so the high sum
  // is one prefix adder wide rather than an adder followed by an incrementer.
  generate
    for (s = 0; s < SEGS; s = s + 1) begin : g_seg
      // The low bit of the high sum is always zero.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [SEG_W+1:0] high_sum = {1'b0, save_sum[s*SEG_W+:SEG_W], 1'b1} +
          {1'b0, save_carry[s*SEG_W+:SEG_W], 1'b1};
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        low_reg[s*(SEG_W+1)+:SEG_W+1]  <= {1'b0, save_sum[s*SEG_W+:SEG_W]} +
            {1'b0, save_carry[s*SEG_W+:SEG_W]};
        high_reg[s*(SEG_W+1)+:SEG_W+1] <= high_sum[SEG_W+1:1];
      end
    end
  endgenerate

  always @(posedge clk) begin
    cin_reg <= cin;
  end

  // Resolve segment carries in the next cycle
  always @(*) begin
    carry   = cin_reg;
    sum_pad = {PAD_W{1'b0}};
    for (i = 0; i < SEGS; i = i + 1) begin
      if (carry) begin
        sum_pad[i*SEG_W+:SEG_W] = high_reg[i*(SEG_W+1)+:SEG_W];
        carry                   = high_reg[i*(SEG_W+1)+SEG_W];
      end else begin
        sum_pad[i*SEG_W+:SEG_W] = low_reg[i*(SEG_W+1)+:SEG_W];
        carry                   = low_reg[i*(SEG_W+1)+SEG_W];
      end
    end
    sum = sum_pad[WIDTH-1:0];
  end

endmodule
