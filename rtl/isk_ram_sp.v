// One-port RAM wrapper
module isk_ram_sp #(
    parameter integer DEPTH  = 256,
    parameter integer WIDTH  = 256,
    parameter integer ADDR_W = 8
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

`ifdef ISK_ASAP7_MACROS

  localparam integer FLOP_MAX_BITS = 4096;

  // Select the platform macro
  generate
    if (DEPTH == 256 && WIDTH == 256) begin : g_256x256
      fakeram7_256x256 u_macro (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (DEPTH == 128 && WIDTH == 64) begin : g_128x64
      fakeram7_128x64 u_macro (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (DEPTH == 64 && WIDTH == 256) begin : g_64x256
      fakeram7_64x256 u_macro (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if ((DEPTH == 128 || DEPTH == 96) && WIDTH == 256) begin : g_128x256
      // Split the rows over two 64-row macros by the top address bit; a 96-row half of the long
      // store leaves the upper macro's top 32 rows unused
      wire [WIDTH-1:0] rdata_lo;
      wire [WIDTH-1:0] rdata_hi;
      reg              high_reg;

      fakeram7_64x256 u_macro_lo (
          .clk    (clk),
          .ce_in  (en && !addr[ADDR_W-1]),
          .we_in  (we),
          .addr_in(addr[ADDR_W-2:0]),
          .wd_in  (wdata),
          .rd_out (rdata_lo)
      );

      fakeram7_64x256 u_macro_hi (
          .clk    (clk),
          .ce_in  (en && addr[ADDR_W-1]),
          .we_in  (we),
          .addr_in(addr[ADDR_W-2:0]),
          .wd_in  (wdata),
          .rd_out (rdata_hi)
      );

      always @(posedge clk) begin
        if (en && !we) begin
          high_reg <= addr[ADDR_W-1];
        end
      end

      assign rdata = high_reg ? rdata_hi : rdata_lo;
    end else if (DEPTH == 96 && WIDTH == 32) begin : g_96x32
      // Place a 96-row half of an 8-bit lane's long store at the bottom of a 256-row macro.
      // Its top 160 rows stay unused.
      localparam integer MACRO_ADDR_W = 8;

      fakeram7_256x32 u_macro (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in({{(MACRO_ADDR_W - ADDR_W) {1'b0}}, addr}),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (DEPTH == 2048 && WIDTH == 39) begin : g_2048x39
      fakeram7_2048x39 u_macro (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (DEPTH == 256 && WIDTH == 32) begin : g_256x32
      fakeram7_256x32 u_macro (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (DEPTH == 256 && WIDTH == 34) begin : g_256x34
      fakeram7_256x34 u_macro (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (DEPTH == 64 && WIDTH == 21) begin : g_64x21
      fakeram7_64x21 u_macro (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (DEPTH == 64 && WIDTH == 25) begin : g_64x25
      fakeram7_64x25 u_macro (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (DEPTH == 64 && WIDTH == 28) begin : g_64x28
      fakeram7_64x28 u_macro (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flops
      // Keep a small array without a macro in flops, as the behavioral model does
      // verilog_lint: waive unpacked-dimensions-range-ordering
      reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      always @(posedge clk) begin
        if (en) begin
          if (we) begin
            mem_reg[addr] <= wdata;
          end else begin
            rdata_reg <= mem_reg[addr];
          end
        end
      end

      assign rdata = rdata_reg;
    end else begin : g_no_macro
      // Stop elaboration: the platform has no macro of this size.
      isk_ram_sp_error_no_macro_for_this_size u_error ();
    end
  endgenerate

`else

  // Behavioral model
  // verilog_lint: waive unpacked-dimensions-range-ordering
  reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
  reg [WIDTH-1:0] rdata_reg;

  always @(posedge clk) begin
    if (en) begin
      if (we) begin
        mem_reg[addr] <= wdata;
      end else begin
        rdata_reg <= mem_reg[addr];
      end
    end
  end

  assign rdata = rdata_reg;

`endif

endmodule
