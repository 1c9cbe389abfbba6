// Digit store
module isk_scal_store #(
    parameter integer ADDR_W = 9,
    parameter integer WIDTH  = 64
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

  // Three 128x64 macros hold 32 streams of 10 words
  localparam integer BANKS = 3;
  localparam integer DEPTH = 128;
  localparam integer ROW_W = 7;

  wire [ADDR_W-ROW_W-1:0] bank = addr[ADDR_W-1:ROW_W];
  wire [ BANKS*WIDTH-1:0] bank_rdata;

  genvar b;
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      isk_ram_sp #(
          .DEPTH (DEPTH),
          .WIDTH (WIDTH),
          .ADDR_W(ROW_W)
      ) u_ram (
          .clk  (clk),
          .en   (en && (bank == b)),
          .we   (we),
          .addr (addr[ROW_W-1:0]),
          .wdata(wdata),
          .rdata(bank_rdata[b*WIDTH+:WIDTH])
      );
    end
  endgenerate

  // Select the macro read last cycle
  reg [ADDR_W-ROW_W-1:0] bank_reg;

  always @(posedge clk) begin
    if (en) bank_reg <= bank;
  end

  assign rdata = (bank_reg == 2'd1) ? bank_rdata[WIDTH+:WIDTH] :
      (bank_reg == 2'd2) ? bank_rdata[2*WIDTH+:WIDTH] : bank_rdata[0+:WIDTH];

endmodule
