// Error log queue
`include "isk_defs.vh"

module isk_regs_errlog #(
    parameter integer DEPTH = 16,
    parameter integer PTR_W = 4
) (
    input wire clk,
    input wire rst_n,

    // records from isk_ring
    input wire                       s_push_valid,
    input wire [     `ISK_ERR_W-1:0] s_push_info,
    input wire [`ISK_AXI_ADDR_W-1:0] s_push_addr,

    // ERR_CTRL commands
    input wire pop,
    input wire clear,

    // oldest record and status
    output wire [     `ISK_ERR_W-1:0] head_info,
    output wire [`ISK_AXI_ADDR_W-1:0] head_addr,
    output wire [            PTR_W:0] count,
    output wire                       overflow,
    output wire [               15:0] lost
);

  localparam integer INFO_W = `ISK_ERR_W;
  localparam integer ADDR_W = `ISK_AXI_ADDR_W;
  localparam [PTR_W:0] FULL_COUNT = DEPTH[PTR_W:0];
  localparam [15:0] LOST_MAX = 16'hFFFF;

  reg [INFO_W-1:0] info_mem[0:DEPTH-1];
  reg [ADDR_W-1:0] addr_mem[0:DEPTH-1];
  reg [PTR_W-1:0] wr_ptr_reg;
  reg [PTR_W-1:0] rd_ptr_reg;
  reg [PTR_W:0] count_reg;
  reg overflow_reg;
  reg [15:0] lost_reg;

  // A pop acts on the log before the push of the same cycle.
  wire empty = (count_reg == {(PTR_W + 1) {1'b0}});
  wire full = (count_reg == FULL_COUNT);
  wire do_pop = pop && !empty;
  wire do_push = s_push_valid && (!full || do_pop);
  wire lose = s_push_valid && full && !do_pop;

  // Store the record
  always @(posedge clk) begin
    if (do_push) begin
      info_mem[wr_ptr_reg] <= s_push_info;
      addr_mem[wr_ptr_reg] <= s_push_addr;
    end
  end

  // Move the pointers
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg <= {PTR_W{1'b0}};
      rd_ptr_reg <= {PTR_W{1'b0}};
      count_reg  <= {(PTR_W + 1) {1'b0}};
    end else begin
      if (do_push) begin
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
      end
      if (do_pop) begin
        rd_ptr_reg <= rd_ptr_reg + 1'b1;
      end
      if (do_push && !do_pop) begin
        count_reg <= count_reg + 1'b1;
      end else if (do_pop && !do_push) begin
        count_reg <= count_reg - 1'b1;
      end
    end
  end

  // Count lost records, a loss in the cycle of a clear after the clear
  always @(posedge clk) begin
    if (!rst_n) begin
      overflow_reg <= 1'b0;
      lost_reg     <= 16'd0;
    end else if (clear) begin
      overflow_reg <= lose;
      lost_reg     <= {15'd0, lose};
    end else if (lose) begin
      overflow_reg <= 1'b1;
      if (lost_reg != LOST_MAX) begin
        lost_reg <= lost_reg + 1'b1;
      end
    end
  end

  // Show the oldest record
  reg [INFO_W-1:0] head_info_value;

  always @(*) begin
    head_info_value = {INFO_W{1'b0}};
    if (!empty) begin
      head_info_value = info_mem[rd_ptr_reg];
      head_info_value[`ISK_ERR_VALID] = 1'b1;
    end
  end

  assign head_info = head_info_value;
  assign head_addr = empty ? {ADDR_W{1'b0}} : addr_mem[rd_ptr_reg];
  assign count     = count_reg;
  assign overflow  = overflow_reg;
  assign lost      = lost_reg;

endmodule
