// Entropy word queue
`include "isk_defs.vh"

module isk_scal_rng (
    input wire clk,
    input wire rst_n,

    // entropy source
    input  wire [`ISK_RNG_W-1:0] s_rng_data,
    input  wire                  s_rng_valid,
    output wire                  s_rng_ready,

    // words to the entropy engine
    output wire                  m_valid,
    input  wire                  m_ready,
    output wire [`ISK_RNG_W-1:0] m_data
);

  localparam integer DEPTH = 4;
  localparam integer PTR_W = 2;
  localparam [PTR_W:0] FULL = 3'd4;

  reg  [`ISK_RNG_W-1:0] word_reg                          [0:DEPTH-1];
  reg  [     PTR_W-1:0] head_reg;
  reg  [     PTR_W-1:0] tail_reg;
  reg  [       PTR_W:0] count_reg;

  wire                  push = s_rng_valid && s_rng_ready;
  wire                  pop = m_valid && m_ready;

  // Refuse words while in reset so that none is taken before the queue is cleared
  assign s_rng_ready = rst_n && (count_reg != FULL);

  always @(posedge clk) begin
    if (push) word_reg[tail_reg] <= s_rng_data;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg  <= {PTR_W{1'b0}};
      tail_reg  <= {PTR_W{1'b0}};
      count_reg <= {(PTR_W + 1) {1'b0}};
    end else begin
      if (push) tail_reg <= tail_reg + 1'b1;
      if (pop) head_reg <= head_reg + 1'b1;
      if (push && !pop) count_reg <= count_reg + 1'b1;
      if (pop && !push) count_reg <= count_reg - 1'b1;
    end
  end

  assign m_valid = (count_reg != 0);
  assign m_data  = word_reg[head_reg];

endmodule
