// ASAP7 fakeram7_256x32 model
// The module keeps the macro's name and pins, because the netlist instantiates the macro by name.

module fakeram7_256x32 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 7:0] addr_in,
    input  wire [31:0] wd_in,
    output reg  [31:0] rd_out
);

  localparam integer DEPTH = 256;
  localparam integer WIDTH = 32;

  // verilog_lint: waive unpacked-dimensions-range-ordering
  reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
  integer row;

  // Read or write the addressed row
  // Unknown controls or an unknown write address spoil the rows they could reach, so that an X in the
  // netlist shows at the outputs instead of being hidden by the model.
  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b0) begin
      rd_out <= ^addr_in === 1'bx ? {WIDTH{1'bx}} : mem_reg[addr_in];
    end else if (ce_in === 1'b1 && we_in === 1'b1) begin
      if (^addr_in === 1'bx) begin
        for (row = 0; row < DEPTH; row = row + 1) mem_reg[row] <= {WIDTH{1'bx}};
      end else begin
        mem_reg[addr_in] <= wd_in;
      end
    end else if (ce_in !== 1'b0) begin
      rd_out <= {WIDTH{1'bx}};
      for (row = 0; row < DEPTH; row = row + 1) mem_reg[row] <= {WIDTH{1'bx}};
    end
  end

endmodule
