// Quotient path proof harness

// Free inputs are ports of this top module because read_slang keeps the
// anyseq and anyconst attributes as plain wire attributes.
module isk_mmul_mi_formal #(
    parameter int WORD_W = 8
) (
    input logic              clk,
    input logic              launch_valid,
    input logic [       2:0] launch_phase,
    input logic              launch_first,
    input logic [WORD_W-1:0] launch_a0,
    input logic [WORD_W-1:0] launch_b,
    input logic [WORD_W-1:0] launch_t_sum,
    input logic [WORD_W-1:0] launch_t_carry,
    input logic              launch_t_cin,
    input logic [WORD_W-1:0] launch_mprime
);

  localparam int PROD_W = 2 * WORD_W;
  localparam int LATENCY = 5;

  // Hold reset for the first cycle
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  wire rst_n = started;

  wire mi_valid;
  wire [2:0] mi_phase;
  wire [WORD_W-1:0] mi_value;

  isk_mmul_mi #(
      .WORD_W (WORD_W),
      .PHASE_W(3)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .launch_valid  (launch_valid),
      .launch_phase  (launch_phase),
      .launch_first  (launch_first),
      .launch_a0     (launch_a0),
      .launch_b      (launch_b),
      .launch_t_sum  (launch_t_sum),
      .launch_t_carry(launch_t_carry),
      .launch_t_cin  (launch_t_cin),
      .launch_mprime (launch_mprime),
      .mi_valid      (mi_valid),
      .mi_phase      (mi_phase),
      .mi_value      (mi_value)
  );

  // Form the quotient word from the launch values
  wire [WORD_W-1:0] low_word = launch_first ? '0 :
      launch_t_sum + launch_t_carry + WORD_W'(launch_t_cin);
  wire [WORD_W-1:0] low_product = WORD_W'(PROD_W'(launch_a0) * PROD_W'(launch_b));
  wire [WORD_W-1:0] digit = (low_word + low_product) * launch_mprime;

  // Delay it by the path latency
  logic [LATENCY-1:0] want_valid;
  logic [2:0] want_phase[LATENCY];
  logic [WORD_W-1:0] want_value[LATENCY];
  always_ff @(posedge clk) begin
    if (!rst_n) want_valid <= '0;
    else want_valid <= {want_valid[LATENCY-2:0], launch_valid};
    want_phase[0] <= launch_phase;
    want_value[0] <= digit;
    for (int stage = 1; stage < LATENCY; stage++) begin
      want_phase[stage] <= want_phase[stage-1];
      want_value[stage] <= want_value[stage-1];
    end
  end

  wire [2:0] want_phase_out = want_phase[LATENCY-1];
  wire [WORD_W-1:0] want_value_out = want_value[LATENCY-1];

  // Check that each launch gives its quotient word five cycles later, and nothing else does
  a_valid :
  assert property (@(posedge clk) !rst_n || mi_valid == want_valid[LATENCY-1]);

  a_value :
  assert property (@(posedge clk) !(rst_n && mi_valid) ||
      (mi_phase == want_phase_out && mi_value == want_value_out));

endmodule
