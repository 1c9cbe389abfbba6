// Cut microcode ROM and entry table
`include "isk_defs.vh"

// The sequencer proof cuts the job contexts, so the programs never matter.
module isk_ucode_rom (
    input  wire                    clk,
    input  wire [`ISK_UADDR_W-1:0] addr,
    output reg  [  `ISK_UOP_W-1:0] data
);

  // Read nothing
  always @(posedge clk) begin
    data <= {`ISK_UOP_W{1'b0}} & {`ISK_UOP_W{^addr}};
  end

endmodule

module isk_ucode_entry (
    input  wire [  `ISK_OPC_W-1:0] opcode,
    output wire [`ISK_UADDR_W-1:0] entry,
    output wire                    valid,
    output wire                    full_only,
    output wire [`ISK_FMASK_W-1:0] forms
);

  // Accept every opcode
  assign entry = {`ISK_UADDR_W{1'b0}} & {`ISK_UADDR_W{^opcode}};
  assign valid = 1'b1;
  assign full_only = 1'b0;
  assign forms = {`ISK_FMASK_W{1'b1}};

endmodule
