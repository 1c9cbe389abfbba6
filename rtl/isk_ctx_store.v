// Context constant store
`include "isk_defs.vh"

module isk_ctx_store (
    input  wire                              clk,
    input  wire                              en,
    input  wire                              we,
    input  wire [`ISK_CTX_W+`ISK_CF_W+2-1:0] addr,
    input  wire [           `ISK_BEAT_W-1:0] wdata,
    output wire [           `ISK_BEAT_W-1:0] rdata
);

  // Words 0..7 sit in 256x256 macros and word 8 in 128x64 macros, one of each per context pair
  localparam integer BANKS = `ISK_CTXS / 2;
  localparam integer LOW_DEPTH = 256;
  localparam integer LOW_ADDR_W = 8;
  localparam integer TOP_DEPTH = 128;
  localparam integer TOP_ADDR_W = 7;
  localparam integer BANK_W = `ISK_CTX_W - 1;

  wire [       `ISK_CTX_W-1:0] ctx = addr[`ISK_CTX_W+`ISK_CF_W+1:`ISK_CF_W+2];
  wire [        `ISK_CF_W-1:0] field = addr[`ISK_CF_W+1:2];
  wire [                  1:0] beat = addr[1:0];
  wire                         top_word = beat[1];
  wire [           BANK_W-1:0] bank = ctx[`ISK_CTX_W-1:1];
  wire [       LOW_ADDR_W-1:0] low_row = {ctx[0], field, beat[0]};
  wire [       TOP_ADDR_W-1:0] top_row = {ctx[0], field};

  wire [BANKS*`ISK_BEAT_W-1:0] low_rdata;
  wire [BANKS*`ISK_WORD_W-1:0] top_rdata;

  genvar b;
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      wire hit = en && (bank == b);

      isk_ram_sp #(
          .DEPTH (LOW_DEPTH),
          .WIDTH (`ISK_BEAT_W),
          .ADDR_W(LOW_ADDR_W)
      ) u_low (
          .clk  (clk),
          .en   (hit && !top_word),
          .we   (we),
          .addr (low_row),
          .wdata(wdata),
          .rdata(low_rdata[b*`ISK_BEAT_W+:`ISK_BEAT_W])
      );

      isk_ram_sp #(
          .DEPTH (TOP_DEPTH),
          .WIDTH (`ISK_WORD_W),
          .ADDR_W(TOP_ADDR_W)
      ) u_top (
          .clk  (clk),
          .en   (hit && top_word),
          .we   (we),
          .addr (top_row),
          .wdata(wdata[`ISK_WORD_W-1:0]),
          .rdata(top_rdata[b*`ISK_WORD_W+:`ISK_WORD_W])
      );
    end
  endgenerate

  // Select the macro read last cycle
  reg [BANK_W-1:0] bank_reg;
  reg              top_word_reg;

  always @(posedge clk) begin
    if (en) begin
      bank_reg     <= bank;
      top_word_reg <= top_word;
    end
  end

  assign rdata = top_word_reg ?
      {{(`ISK_BEAT_W - `ISK_WORD_W) {1'b0}}, top_rdata[bank_reg*`ISK_WORD_W+:`ISK_WORD_W]} :
      low_rdata[bank_reg*`ISK_BEAT_W+:`ISK_BEAT_W];

endmodule
