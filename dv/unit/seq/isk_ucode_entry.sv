// Test microcode entry table
`include "isk_defs.vh"
module isk_ucode_entry (
    input  wire [             7:0] opcode,
    output reg  [`ISK_UADDR_W-1:0] entry,
    output reg                     valid,
    output reg                     full_only,
    output reg  [`ISK_FMASK_W-1:0] forms
);

  // Look up the test opcode
  always @* begin
    int e;
    bit v;
    bit f;
    isk_seq_tb_pkg::entry_of(opcode, e, v, f);
    entry = e[`ISK_UADDR_W-1:0];
    valid = v;
    full_only = f;
    forms = isk_seq_tb_pkg::forms_of(opcode);
  end

endmodule
