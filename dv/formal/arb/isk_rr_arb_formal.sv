// Round-robin arbiter proof harness

// Free inputs are ports of this top module because read_slang keeps the
// anyseq and anyconst attributes as plain wire attributes.
module isk_rr_arb_formal #(
    parameter int WIDTH = 4,
    parameter int INDEX_W = $clog2(WIDTH)
) (
    input logic clk,
    input logic [WIDTH-1:0] request,
    input logic [INDEX_W-1:0] watch_pick
);

  localparam int COUNT_W = $clog2(WIDTH) + 1;

  // Hold reset for the first cycle
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  wire rst_n = started;

  wire [WIDTH-1:0] grant;

  isk_rr_arb #(
      .WIDTH(WIDTH)
  ) dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(request),
      .grant  (grant)
  );

  // Watch one requester, picked once
  logic [INDEX_W-1:0] watch;
  always_ff @(posedge clk) watch <= started ? watch : watch_pick;

  wire waiting = request[watch] && !grant[watch];

  // Count grants to others while the watched request is held
  logic [COUNT_W-1:0] passed;
  logic held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      passed <= '0;
      held   <= 1'b0;
    end else begin
      held <= waiting;
      if (!waiting) begin
        passed <= '0;
      end else if (passed != COUNT_W'(WIDTH)) begin
        passed <= passed + 1'b1;
      end
    end
  end

  // Keep a request up until it is granted
  always_comb begin
    assume (!rst_n || !held || request[watch]);
  end

  always_comb begin
    // Grant one requester at a time
    assert (!rst_n || (grant & (grant - 1'b1)) == '0);
    assert (!rst_n || (grant & ~request) == '0);
    assert (!rst_n || (grant != '0) == (request != '0));

    // Grant a held request within WIDTH grants
    assert (!rst_n || passed < COUNT_W'(WIDTH));
  end

  // Reach the longest wait
  always_comb begin
    cover (rst_n && passed == COUNT_W'(WIDTH - 1) && grant[watch]);
  end

endmodule
