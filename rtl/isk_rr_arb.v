// Round-robin arbiter
`include "isk_defs.vh"

module isk_rr_arb #(
    parameter integer WIDTH = 16
) (
    input wire clk,
    input wire rst_n,

    input  wire [WIDTH-1:0] request,
    output wire [WIDTH-1:0] grant
);

  // Priority mask: requesters above the last grant go first
  reg  [WIDTH-1:0] mask_reg;
  wire [WIDTH-1:0] masked_request;
  wire [WIDTH-1:0] masked_grant;
  wire [WIDTH-1:0] plain_grant;

  assign masked_request = request & mask_reg;
  assign masked_grant = masked_request & (~masked_request + {{(WIDTH - 1) {1'b0}}, 1'b1});
  assign plain_grant = request & (~request + {{(WIDTH - 1) {1'b0}}, 1'b1});
  assign grant = (|masked_request) ? masked_grant : plain_grant;

  // Move the mask past the winner
  always @(posedge clk) begin
    if (!rst_n) begin
      mask_reg <= {WIDTH{1'b1}};
    end else if (|request) begin
      mask_reg <= ~((grant << 1) -{{(WIDTH - 1) {1'b0}}, 1'b1});
    end
  end

endmodule
