// Interrupt coalescing
`include "isk_defs.vh"

module isk_regs_coal #(
    parameter integer RINGS = `ISK_RINGS
) (
    input wire clk,
    input wire rst_n,

    // register writes, strobes already merged
    input wire             tick_wr_valid,
    input wire [     15:0] tick_wr_value,
    input wire [RINGS-1:0] coal_wr_valid,
    input wire [     31:0] coal_wr_value,

    // completions and acknowledgements
    input wire [RINGS-1:0] cpl_event,
    input wire [RINGS-1:0] cpl_ack,

    // register values
    output wire [        15:0] tick_value,
    output wire [RINGS*32-1:0] coal_value,
    output wire [RINGS*13-1:0] pending_value,

    // set CPL at the next edge
    output wire [RINGS-1:0] cpl_set
);

  localparam integer COUNT_W = 13;
  localparam integer TIMEOUT_W = 16;
  localparam integer TIMER_W = TIMEOUT_W + 1;
  localparam integer TICK_W = 16;

  localparam [TICK_W-1:0] TICK_RESET = 16'd449;
  localparam [COUNT_W-1:0] COUNT_RESET = 13'd1;
  localparam [COUNT_W-1:0] PENDING_MAX = 13'd4096;

  // Shared prescaler
  reg [TICK_W-1:0] tick_div_reg;
  reg [TICK_W-1:0] prescaler_reg;
  reg tick_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      tick_div_reg  <= TICK_RESET;
      prescaler_reg <= {TICK_W{1'b0}};
      tick_reg      <= 1'b0;
    end else begin
      if (tick_wr_valid) begin
        tick_div_reg <= tick_wr_value;
      end

      // Wrap at the divider, also when a smaller one was just written
      if (prescaler_reg >= tick_div_reg) begin
        prescaler_reg <= {TICK_W{1'b0}};
        tick_reg      <= 1'b1;
      end else begin
        prescaler_reg <= prescaler_reg + 1'b1;
        tick_reg      <= 1'b0;
      end
    end
  end

  assign tick_value = tick_div_reg;

  // Per-ring count, timer and settings
  genvar gr;
  generate
    for (gr = 0; gr < RINGS; gr = gr + 1) begin : g_ring
      reg [COUNT_W-1:0] count_reg;
      reg [TIMEOUT_W-1:0] timeout_reg;
      reg [COUNT_W-1:0] pending_reg;
      reg [TIMER_W-1:0] timer_reg;

      // Include the completion whose COMP advance took effect at the start of this cycle
      wire [COUNT_W-1:0] pending_now = (cpl_event[gr] && (pending_reg != PENDING_MAX)) ?
          pending_reg + 1'b1 : pending_reg;
      wire active = pending_now != {COUNT_W{1'b0}};

      // Compare the count and timer every cycle
      wire count_hit = active && (pending_now >= count_reg);

      // The timer counts the ticks seen since PENDING rose from zero and fires once it has seen
      // TIMEOUT + 1 of them. Its extra top bit saturates it above any TIMEOUT.
      wire time_hit = active && (timeout_reg != {TIMEOUT_W{1'b0}}) &&
          (timer_reg > {1'b0, timeout_reg});

      // Set CPL in an acknowledgement cycle only for a completion counted after it
      wire ack_hit = cpl_event[gr] && (count_reg[COUNT_W-1:1] == {(COUNT_W - 1) {1'b0}});

      assign cpl_set[gr] = cpl_ack[gr] ? ack_hit : (count_hit || time_hit);

      always @(posedge clk) begin
        if (!rst_n) begin
          count_reg   <= COUNT_RESET;
          timeout_reg <= {TIMEOUT_W{1'b0}};
          pending_reg <= {COUNT_W{1'b0}};
          timer_reg   <= {TIMER_W{1'b0}};
        end else begin
          // Take new settings
          if (coal_wr_valid[gr]) begin
            count_reg   <= coal_wr_value[COUNT_W-1:0];
            timeout_reg <= coal_wr_value[31:16];
          end

          // Keep the completion of an acknowledgement cycle and restart the timer
          if (cpl_ack[gr]) begin
            pending_reg <= {{(COUNT_W - 1) {1'b0}}, cpl_event[gr]};
            timer_reg   <= {TIMER_W{1'b0}};
          end else begin
            pending_reg <= pending_now;
            if (active && tick_reg && !timer_reg[TIMER_W-1]) begin
              timer_reg <= timer_reg + 1'b1;
            end
          end
        end
      end

      assign coal_value[gr*32+:32]              = {timeout_reg, 3'd0, count_reg};
      assign pending_value[gr*COUNT_W+:COUNT_W] = pending_now;
    end
  endgenerate

  // Drop the reserved bits of COAL
  wire unused_bits = &{1'b0, coal_wr_value[15:13]};

endmodule
