// Pipelined 64x64 multiplier
module isk_scal_mul (
    input wire clk,
    input wire rst_n,

    input wire        s_valid,
    input wire [63:0] s_a,
    input wire [63:0] s_b,

    output wire         m_valid,
    output wire [127:0] m_product
);

  localparam integer STAGES = 6;

  integer c;
  integer d;

  reg [STAGES-1:0] valid_reg;

  always @(posedge clk) begin
    if (!rst_n) valid_reg <= {STAGES{1'b0}};
    else valid_reg <= {valid_reg[STAGES-2:0], s_valid};
  end

  // Stage 1: register the operands, which arrive through word selects
  reg [63:0] a_reg;
  reg [63:0] b_reg;

  always @(posedge clk) begin
    a_reg <= s_a;
    b_reg <= s_b;
  end

  // Stage 2: sixteen 16x16 partial products
  reg [31:0] part_reg[0:15];

  always @(posedge clk) begin
    for (c = 0; c < 4; c = c + 1) begin
      for (d = 0; d < 4; d = d + 1) begin
        part_reg[4*c+d] <= a_reg[16*c+:16] * b_reg[16*d+:16];
      end
    end
  end

  // Stage 3: one row per 16-bit slice of a; the even and odd products do not overlap
  reg [79:0] row_reg[0:3];

  genvar r;
  generate
    for (r = 0; r < 4; r = r + 1) begin : g_row
      wire [63:0] row_even = {part_reg[4*r+2], part_reg[4*r]};
      wire [63:0] row_odd = {part_reg[4*r+3], part_reg[4*r+1]};
      wire [63:0] row_high = {16'd0, row_even[63:16]} + row_odd;

      always @(posedge clk) row_reg[r] <= {row_high, row_even[15:0]};
    end
  endgenerate

  // Stage 4: compress the four shifted rows to a sum and a carry vector
  wire [127:0] row0 = {48'd0, row_reg[0]};
  wire [127:0] row1 = {32'd0, row_reg[1], 16'd0};
  wire [127:0] row2 = {16'd0, row_reg[2], 32'd0};
  wire [127:0] row3 = {row_reg[3], 48'd0};
  wire [127:0] sum1 = row0 ^ row1 ^ row2;
  wire [127:0] major1 = (row0 & row1) | (row0 & row2) | (row1 & row2);
  wire [127:0] carry1 = {major1[126:0], 1'b0};
  wire [127:0] sum2 = sum1 ^ carry1 ^ row3;
  wire [127:0] major2 = (sum1 & carry1) | (sum1 & row3) | (carry1 & row3);
  wire [127:0] carry2 = {major2[126:0], 1'b0};

  reg  [127:0] sum_reg;
  reg  [127:0] carry_reg;

  always @(posedge clk) begin
    sum_reg   <= sum2;
    carry_reg <= carry2;
  end

  // Stage 5: low half
  wire [64:0] low = {1'b0, sum_reg[63:0]} + {1'b0, carry_reg[63:0]};

  reg  [63:0] low_reg;
  reg         low_carry_reg;
  reg  [63:0] sum_high_reg;
  reg  [63:0] carry_high_reg;

  always @(posedge clk) begin
    low_reg        <= low[63:0];
    low_carry_reg  <= low[64];
    sum_high_reg   <= sum_reg[127:64];
    carry_high_reg <= carry_reg[127:64];
  end

  // Stage 6: high half
  reg [127:0] product_reg;

  always @(posedge clk) begin
    product_reg <= {sum_high_reg + carry_high_reg + {63'd0, low_carry_reg}, low_reg};
  end

  assign m_valid   = valid_reg[STAGES-1];
  assign m_product = product_reg;

  // Carries out of bit 127 fall away: the product fits in 128 bits
  wire unused_mul = ^{major1[127], major2[127]};

endmodule
