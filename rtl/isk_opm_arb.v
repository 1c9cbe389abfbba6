// Round-robin arbiter
module isk_opm_arb #(
    parameter integer N = 10
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [N-1:0] req,
    input  wire         advance,
    input  wire         restart,
    output reg  [N-1:0] grant
);

  reg     [N-1:0] above_reg;
  reg     [N-1:0] above_next;
  reg     [N-1:0] masked;
  reg             found;
  reg             seen;
  integer         i;
  integer         j;

  // Pick the first request above the last grant, else the first request
  always @(*) begin
    masked = req & above_reg;
    grant  = {N{1'b0}};
    found  = 1'b0;
    for (i = 0; i < N; i = i + 1) begin
      if (masked[i] && !found) begin
        grant[i] = 1'b1;
        found    = 1'b1;
      end
    end
    for (i = 0; i < N; i = i + 1) begin
      if (req[i] && !found) begin
        grant[i] = 1'b1;
        found    = 1'b1;
      end
    end
  end

  // Mark the ports above the granted one
  always @(*) begin
    above_next = {N{1'b0}};
    seen       = 1'b0;
    for (j = 0; j < N; j = j + 1) begin
      above_next[j] = seen;
      if (grant[j]) begin
        seen = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      above_reg <= {N{1'b0}};
    end else if (restart) begin
      above_reg <= {N{1'b0}};
    end else if (advance) begin
      above_reg <= above_next;
    end
  end

endmodule
