// Test microcode ROM
`include "isk_defs.vh"
module isk_ucode_rom (
    input  wire        clk,
    input  wire [`ISK_UADDR_W-1:0] addr,
    output reg  [47:0] data
);

  // Read the test programs
  always @(posedge clk) begin
    data <= isk_seq_tb_pkg::prog_word(int'(addr));
  end

endmodule
