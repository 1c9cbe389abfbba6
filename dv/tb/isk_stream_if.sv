// Key and entropy stream bus
interface isk_stream_if (
    input logic clk
);
  logic        rst_n;
  logic [63:0] data;
  logic        last;
  logic        valid;
  logic        ready;
endinterface
