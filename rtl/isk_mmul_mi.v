// Montgomery quotient side path
module isk_mmul_mi #(
    parameter integer WORD_W  = 64,
    parameter integer PHASE_W = 3
) (
    input wire clk,
    input wire rst_n,

    // launch with the first A-step of an iteration
    input wire               launch_valid,
    input wire [PHASE_W-1:0] launch_phase,
    input wire               launch_first,
    input wire [ WORD_W-1:0] launch_a0,
    input wire [ WORD_W-1:0] launch_b,
    input wire [ WORD_W-1:0] launch_t_sum,
    input wire [ WORD_W-1:0] launch_t_carry,
    input wire               launch_t_cin,
    input wire [ WORD_W-1:0] launch_mprime,

    // quotient word, registered by the lane six cycles after launch
    output wire               mi_valid,
    output wire [PHASE_W-1:0] mi_phase,
    output wire [ WORD_W-1:0] mi_value
);

  localparam integer MID_ROWS = (WORD_W > 10) ? 10 : WORD_W;

  // Form the low partial products of a0 b
  wire [WORD_W*WORD_W-1:0] ab_rows;
  genvar row;
  generate
    for (row = 0; row < WORD_W; row = row + 1) begin : g_ab_row
      wire [WORD_W-1:0] shifted = launch_a0 << row;
      assign ab_rows[row*WORD_W+:WORD_W] = launch_b[row] ? shifted : {WORD_W{1'b0}};
    end
  endgenerate

  wire [MID_ROWS*WORD_W-1:0] ab_mid;

  isk_mmul_tree #(
      .WIDTH   (WORD_W),
      .ROWS_IN (WORD_W),
      .ROWS_OUT(MID_ROWS)
  ) u_ab_first (
      .rows_in (ab_rows),
      .rows_out(ab_mid)
  );

  // Stage 1 registers
  reg                       x1_valid_reg;
  reg [        PHASE_W-1:0] x1_phase_reg;
  reg [MID_ROWS*WORD_W-1:0] x1_ab_reg;
  reg [         WORD_W-1:0] x1_t_sum_reg;
  reg [         WORD_W-1:0] x1_t_carry_reg;
  reg                       x1_t_cin_reg;
  reg [         WORD_W-1:0] x1_mprime_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      x1_valid_reg <= 1'b0;
    end else begin
      x1_valid_reg <= launch_valid;
    end
    x1_phase_reg <= launch_phase;
    x1_ab_reg <= ab_mid;
    x1_mprime_reg <= launch_mprime;

    // Zero the accumulator word on the first iteration
    x1_t_sum_reg <= launch_first ? {WORD_W{1'b0}} : launch_t_sum;
    x1_t_carry_reg <= launch_first ? {WORD_W{1'b0}} : launch_t_carry;
    x1_t_cin_reg <= launch_first ? 1'b0 : launch_t_cin;
  end

  // Stage 2: finish a0 b to two rows
  wire [2*WORD_W-1:0] ab_pair;

  isk_mmul_tree #(
      .WIDTH   (WORD_W),
      .ROWS_IN (MID_ROWS),
      .ROWS_OUT(2)
  ) u_ab_second (
      .rows_in (x1_ab_reg),
      .rows_out(ab_pair)
  );

  reg                x2_valid_reg;
  reg [ PHASE_W-1:0] x2_phase_reg;
  reg [2*WORD_W-1:0] x2_ab_reg;
  reg [  WORD_W-1:0] x2_t_sum_reg;
  reg [  WORD_W-1:0] x2_t_carry_reg;
  reg                x2_t_cin_reg;
  reg [  WORD_W-1:0] x2_mprime_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      x2_valid_reg <= 1'b0;
    end else begin
      x2_valid_reg <= x1_valid_reg;
    end
    x2_phase_reg <= x1_phase_reg;
    x2_ab_reg <= ab_pair;
    x2_t_sum_reg <= x1_t_sum_reg;
    x2_t_carry_reg <= x1_t_carry_reg;
    x2_t_cin_reg <= x1_t_cin_reg;
    x2_mprime_reg <= x1_mprime_reg;
  end

  // Stage 3: u = t + lo(a0 b), one carry-propagate add
  wire [5*WORD_W-1:0] u_rows = {
    {{(WORD_W - 1) {1'b0}}, x2_t_cin_reg}, x2_t_carry_reg, x2_t_sum_reg, x2_ab_reg
  };
  wire [2*WORD_W-1:0] u_pair;

  isk_mmul_tree #(
      .WIDTH   (WORD_W),
      .ROWS_IN (5),
      .ROWS_OUT(2)
  ) u_u_sum (
      .rows_in (u_rows),
      .rows_out(u_pair)
  );

  wire [ WORD_W-1:0] u_value = u_pair[WORD_W-1:0] + u_pair[2*WORD_W-1:WORD_W];

  reg                x3_valid_reg;
  reg  [PHASE_W-1:0] x3_phase_reg;
  reg  [ WORD_W-1:0] x3_u_reg;
  reg  [ WORD_W-1:0] x3_mprime_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      x3_valid_reg <= 1'b0;
    end else begin
      x3_valid_reg <= x2_valid_reg;
    end
    x3_phase_reg <= x2_phase_reg;
    x3_u_reg <= u_value;
    x3_mprime_reg <= x2_mprime_reg;
  end

  // Stage 4: low partial products of u m'
  wire [WORD_W*WORD_W-1:0] um_rows;
  generate
    for (row = 0; row < WORD_W; row = row + 1) begin : g_um_row
      wire [WORD_W-1:0] shifted = x3_mprime_reg << row;
      assign um_rows[row*WORD_W+:WORD_W] = x3_u_reg[row] ? shifted : {WORD_W{1'b0}};
    end
  endgenerate

  wire [MID_ROWS*WORD_W-1:0] um_mid;

  isk_mmul_tree #(
      .WIDTH   (WORD_W),
      .ROWS_IN (WORD_W),
      .ROWS_OUT(MID_ROWS)
  ) u_um_first (
      .rows_in (um_rows),
      .rows_out(um_mid)
  );

  reg                       x4_valid_reg;
  reg [        PHASE_W-1:0] x4_phase_reg;
  reg [MID_ROWS*WORD_W-1:0] x4_um_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      x4_valid_reg <= 1'b0;
    end else begin
      x4_valid_reg <= x3_valid_reg;
    end
    x4_phase_reg <= x3_phase_reg;
    x4_um_reg <= um_mid;
  end

  // Stage 5: finish u m' to two rows
  wire [2*WORD_W-1:0] um_pair;

  isk_mmul_tree #(
      .WIDTH   (WORD_W),
      .ROWS_IN (MID_ROWS),
      .ROWS_OUT(2)
  ) u_um_second (
      .rows_in (x4_um_reg),
      .rows_out(um_pair)
  );

  reg                x5_valid_reg;
  reg [ PHASE_W-1:0] x5_phase_reg;
  reg [2*WORD_W-1:0] x5_um_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      x5_valid_reg <= 1'b0;
    end else begin
      x5_valid_reg <= x4_valid_reg;
    end
    x5_phase_reg <= x4_phase_reg;
    x5_um_reg <= um_pair;
  end

  // Stage 6: resolve m_i
  assign mi_valid = x5_valid_reg;
  assign mi_phase = x5_phase_reg;
  assign mi_value = x5_um_reg[WORD_W-1:0] + x5_um_reg[2*WORD_W-1:WORD_W];

endmodule
