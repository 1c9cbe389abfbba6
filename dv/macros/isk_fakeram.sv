// One-port fakeram macro model

module isk_fakeram #(
    parameter integer DEPTH  = 64,
    parameter integer WIDTH  = 256,
    parameter integer ADDR_W = 6
) (
    input  wire              clk,
    input  wire              ce_in,
    input  wire              we_in,
    input  wire [ADDR_W-1:0] addr_in,
    input  wire [ WIDTH-1:0] wd_in,
    output reg  [ WIDTH-1:0] rd_out
);

  // verilog_lint: waive unpacked-dimensions-range-ordering
  reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
  integer row;

  // Write the addressed row
  // Unknown controls or an unknown address spoil every row that the write could reach, so that an X in a
  // netlist shows at the outputs instead of being hidden by the model.
  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b1 && !$isunknown(addr_in)) begin
      mem_reg[addr_in] <= wd_in;
    end else if (ce_in !== 1'b0 && we_in !== 1'b0) begin
      for (row = 0; row < DEPTH; row = row + 1) mem_reg[row] <= {WIDTH{1'bx}};
    end
  end

  // Read the addressed row
  // The macro reads in every enabled cycle, a write cycle included, where it gives the row's old value.
  // It holds its output while disabled.
  always @(posedge clk) begin
    if (ce_in === 1'b1 && !$isunknown(addr_in)) begin
      rd_out <= mem_reg[addr_in];
    end else if (ce_in !== 1'b0) begin
      rd_out <= {WIDTH{1'bx}};
    end
  end

endmodule
