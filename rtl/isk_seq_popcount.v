// Balanced ones count

module isk_seq_popcount #(
    parameter integer WIDTH   = 10,
    parameter integer COUNT_W = 4
) (
    input  wire [  WIDTH-1:0] bits,
    output wire [COUNT_W-1:0] count
);

  localparam integer LEVELS = (WIDTH > 1) ? $clog2(WIDTH) : 1;
  localparam integer LEAVES = 1 << LEVELS;

  // Node n adds nodes 2n and 2n+1, so the leaves sit at LEAVES and above
  wire [COUNT_W-1:0] node[1:2*LEAVES-1];

  genvar n;
  generate
    for (n = 0; n < LEAVES; n = n + 1) begin : g_leaf
      if (n < WIDTH) begin : g_bit
        assign node[LEAVES+n] = {{(COUNT_W - 1) {1'b0}}, bits[n]};
      end else begin : g_pad
        assign node[LEAVES+n] = {COUNT_W{1'b0}};
      end
    end

    for (n = 1; n < LEAVES; n = n + 1) begin : g_add
      assign node[n] = node[2*n] + node[2*n+1];
    end
  endgenerate

  assign count = node[1];

endmodule
