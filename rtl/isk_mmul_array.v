// Lane multiplier array and accumulator ring
module isk_mmul_array #(
    parameter integer WORD_W      = 64,
    parameter integer CHUNK_WORDS = 4,
    parameter integer MAX_WORDS   = 9,
    parameter integer CHUNK_IDX_W = 2,
    parameter integer TAG_W       = 8
) (
    input wire clk,
    input wire rst_n,

    // step operands, registered by the lane
    input wire                          step_valid,
    input wire                          step_long,
    input wire [WORD_W*CHUNK_WORDS-1:0] step_x,
    input wire [            WORD_W-1:0] step_y,
    input wire [       CHUNK_IDX_W-1:0] step_chunk,
    input wire                          step_first,
    input wire                          step_shift,
    input wire [             TAG_W-1:0] step_tag,

    // accumulator low word one rotation after a step entered
    output wire [WORD_W-1:0] ring_sum_lo,
    output wire [WORD_W-1:0] ring_carry_lo,
    output wire              ring_cin,

    // accumulator after the merge, before the shift
    output wire                              tap_valid,
    output wire [                 TAG_W-1:0] tap_tag,
    output wire [WORD_W*(MAX_WORDS+1)+2-1:0] tap_sum,
    output wire [WORD_W*(MAX_WORDS+1)+2-1:0] tap_carry,

    // product of a long step, which leaves the ring alone
    output wire [WORD_W*(CHUNK_WORDS+1)-1:0] prod_sum,
    output wire [WORD_W*(CHUNK_WORDS+1)-1:0] prod_carry
);

  localparam integer CHUNK_W = WORD_W * CHUNK_WORDS;
  localparam integer MAX_CHUNKS = (MAX_WORDS + CHUNK_WORDS - 1) / CHUNK_WORDS;
  localparam integer PROD_W = CHUNK_W + WORD_W;
  localparam integer ACC_W = WORD_W * (MAX_WORDS + 1) + 2;
  localparam integer FIRST_ROWS = (WORD_W > 10) ? 10 : WORD_W;
  localparam integer MID_ROWS = 4;
  localparam integer RING = 6;

  // Form the partial products of x y
  wire [WORD_W*PROD_W-1:0] product_rows;
  genvar row;
  generate
    for (row = 0; row < WORD_W; row = row + 1) begin : g_row
      wire [PROD_W-1:0] shifted = {{WORD_W{1'b0}}, step_x} << row;
      assign product_rows[row*PROD_W+:PROD_W] = step_y[row] ? shifted : {PROD_W{1'b0}};
    end
  endgenerate

  // Reduce in three stages
  wire [FIRST_ROWS*PROD_W-1:0] first_rows;

  isk_mmul_tree #(
      .WIDTH   (PROD_W),
      .ROWS_IN (WORD_W),
      .ROWS_OUT(FIRST_ROWS)
  ) u_tree_first (
      .rows_in (product_rows),
      .rows_out(first_rows)
  );

  reg                         a2_valid_reg;
  reg                         a2_long_reg;
  reg [FIRST_ROWS*PROD_W-1:0] a2_rows_reg;
  reg [      CHUNK_IDX_W-1:0] a2_chunk_reg;
  reg                         a2_first_reg;
  reg                         a2_shift_reg;
  reg [            TAG_W-1:0] a2_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      a2_valid_reg <= 1'b0;
      a2_long_reg  <= 1'b0;
    end else begin
      a2_valid_reg <= step_valid;
      a2_long_reg  <= step_long;
    end
    a2_rows_reg  <= first_rows;
    a2_chunk_reg <= step_chunk;
    a2_first_reg <= step_first;
    a2_shift_reg <= step_shift;
    a2_tag_reg   <= step_tag;
  end

  wire [MID_ROWS*PROD_W-1:0] mid_rows;

  isk_mmul_tree #(
      .WIDTH   (PROD_W),
      .ROWS_IN (FIRST_ROWS),
      .ROWS_OUT(MID_ROWS)
  ) u_tree_mid (
      .rows_in (a2_rows_reg),
      .rows_out(mid_rows)
  );

  reg                       a3_valid_reg;
  reg                       a3_long_reg;
  reg [MID_ROWS*PROD_W-1:0] a3_rows_reg;
  reg [    CHUNK_IDX_W-1:0] a3_chunk_reg;
  reg                       a3_first_reg;
  reg                       a3_shift_reg;
  reg [          TAG_W-1:0] a3_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      a3_valid_reg <= 1'b0;
      a3_long_reg  <= 1'b0;
    end else begin
      a3_valid_reg <= a2_valid_reg;
      a3_long_reg  <= a2_long_reg;
    end
    a3_rows_reg  <= mid_rows;
    a3_chunk_reg <= a2_chunk_reg;
    a3_first_reg <= a2_first_reg;
    a3_shift_reg <= a2_shift_reg;
    a3_tag_reg   <= a2_tag_reg;
  end

  wire [2*PROD_W-1:0] last_rows;

  isk_mmul_tree #(
      .WIDTH   (PROD_W),
      .ROWS_IN (MID_ROWS),
      .ROWS_OUT(2)
  ) u_tree_last (
      .rows_in (a3_rows_reg),
      .rows_out(last_rows)
  );

  reg                   a4_valid_reg;
  reg                   a4_long_reg;
  reg [     PROD_W-1:0] a4_sum_reg;
  reg [     PROD_W-1:0] a4_carry_reg;
  reg [CHUNK_IDX_W-1:0] a4_chunk_reg;
  reg                   a4_first_reg;
  reg                   a4_shift_reg;
  reg [      TAG_W-1:0] a4_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      a4_valid_reg <= 1'b0;
      a4_long_reg  <= 1'b0;
    end else begin
      a4_valid_reg <= a3_valid_reg;
      a4_long_reg  <= a3_long_reg;
    end
    a4_sum_reg   <= last_rows[PROD_W-1:0];
    a4_carry_reg <= last_rows[2*PROD_W-1:PROD_W];
    a4_chunk_reg <= a3_chunk_reg;
    a4_first_reg <= a3_first_reg;
    a4_shift_reg <= a3_shift_reg;
    a4_tag_reg   <= a3_tag_reg;
  end

  // Accumulator ring, one entry per phase
  reg  [           ACC_W-1:0] ring_sum_reg                                           [0:RING-1];
  reg  [           ACC_W-1:0] ring_carry_reg                                         [0:RING-1];
  reg                         ring_cin_reg                                           [0:RING-1];

  // Place the product at its chunk
  wire [           ACC_W-1:0] wide_sum = {{(ACC_W - PROD_W) {1'b0}}, a4_sum_reg};
  wire [           ACC_W-1:0] wide_carry = {{(ACC_W - PROD_W) {1'b0}}, a4_carry_reg};
  wire [MAX_CHUNKS*ACC_W-1:0] placed_sum_all;
  wire [MAX_CHUNKS*ACC_W-1:0] placed_carry_all;
  genvar chunk;
  generate
    for (chunk = 0; chunk < MAX_CHUNKS; chunk = chunk + 1) begin : g_place
      assign placed_sum_all[chunk*ACC_W+:ACC_W]   = wide_sum << (chunk * CHUNK_W);
      assign placed_carry_all[chunk*ACC_W+:ACC_W] = wide_carry << (chunk * CHUNK_W);
    end
  endgenerate

  reg [ACC_W-1:0] placed_sum;
  reg [ACC_W-1:0] placed_carry;
  integer k;
  always @* begin
    placed_sum   = {ACC_W{1'b0}};
    placed_carry = {ACC_W{1'b0}};
    for (k = 0; k < MAX_CHUNKS; k = k + 1) begin
      if (a4_chunk_reg == k[CHUNK_IDX_W-1:0]) begin
        placed_sum   = placed_sum_all[k*ACC_W+:ACC_W];
        placed_carry = placed_carry_all[k*ACC_W+:ACC_W];
      end
    end
  end

  wire ring_step = a4_valid_reg && !a4_long_reg;

  // Merge the product and the pending carry into the accumulator
  wire [ACC_W-1:0] acc_sum = a4_first_reg ? {ACC_W{1'b0}} : ring_sum_reg[RING-1];
  wire [ACC_W-1:0] acc_carry = a4_first_reg ? {ACC_W{1'b0}} : ring_carry_reg[RING-1];
  wire acc_cin = a4_first_reg ? 1'b0 : ring_cin_reg[RING-1];
  wire [5*ACC_W-1:0] merge_rows = {
    {{(ACC_W - 1) {1'b0}}, acc_cin}, placed_carry, placed_sum, acc_carry, acc_sum
  };
  wire [2*ACC_W-1:0] merged;

  isk_mmul_tree #(
      .WIDTH   (ACC_W),
      .ROWS_IN (5),
      .ROWS_OUT(2)
  ) u_merge (
      .rows_in (merge_rows),
      .rows_out(merged)
  );

  reg             a5_valid_reg;
  reg             a5_shift_reg;
  reg [TAG_W-1:0] a5_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      a5_valid_reg <= 1'b0;
    end else begin
      a5_valid_reg <= ring_step;
    end
    a5_shift_reg <= a4_shift_reg;
    a5_tag_reg   <= a4_tag_reg;
    if (ring_step) begin
      ring_sum_reg[0]   <= merged[ACC_W-1:0];
      ring_carry_reg[0] <= merged[2*ACC_W-1:ACC_W];
      ring_cin_reg[0]   <= 1'b0;
    end else begin
      ring_sum_reg[0]   <= ring_sum_reg[RING-1];
      ring_carry_reg[0] <= ring_carry_reg[RING-1];
      ring_cin_reg[0]   <= ring_cin_reg[RING-1];
    end
  end

  // Drop the zero low word and keep its carry
  wire [WORD_W-1:0] low_sum = ring_sum_reg[0][WORD_W-1:0];
  wire [WORD_W-1:0] low_carry = ring_carry_reg[0][WORD_W-1:0];

  always @(posedge clk) begin
    if (a5_valid_reg && a5_shift_reg) begin
      ring_sum_reg[1]   <= {{WORD_W{1'b0}}, ring_sum_reg[0][ACC_W-1:WORD_W]};
      ring_carry_reg[1] <= {{WORD_W{1'b0}}, ring_carry_reg[0][ACC_W-1:WORD_W]};
      ring_cin_reg[1]   <= |(low_sum | low_carry);
    end else begin
      ring_sum_reg[1]   <= ring_sum_reg[0];
      ring_carry_reg[1] <= ring_carry_reg[0];
      ring_cin_reg[1]   <= ring_cin_reg[0];
    end
  end

  // Delay to the next step of the same phase
  integer stage;
  always @(posedge clk) begin
    for (stage = 2; stage < RING; stage = stage + 1) begin
      ring_sum_reg[stage]   <= ring_sum_reg[stage-1];
      ring_carry_reg[stage] <= ring_carry_reg[stage-1];
      ring_cin_reg[stage]   <= ring_cin_reg[stage-1];
    end
  end

  assign ring_sum_lo   = ring_sum_reg[1][WORD_W-1:0];
  assign ring_carry_lo = ring_carry_reg[1][WORD_W-1:0];
  assign ring_cin      = ring_cin_reg[1];

  assign tap_valid     = a5_valid_reg;
  assign tap_tag       = a5_tag_reg;
  assign tap_sum       = ring_sum_reg[0];
  assign tap_carry     = ring_carry_reg[0];
  assign prod_sum      = a4_sum_reg;
  assign prod_carry    = a4_carry_reg;

endmodule
