// Sequencer issue port

module isk_seq_issue #(
    parameter integer JOBS = 16,
    parameter integer PAYLOAD_W = 32,
    parameter integer UNITS = 1,
    // Units that take micro-ops back to back, with no wait for their ready
    parameter [UNITS-1:0] FREE_UNITS = {UNITS{1'b0}}
) (
    input wire clk,
    input wire rst_n,

    // job offers
    input wire [          JOBS-1:0] s_request,
    input wire [    JOBS*UNITS-1:0] s_unit,
    input wire [JOBS*PAYLOAD_W-1:0] s_payload,

    // per-job registers returned to the jobs
    output wire [      JOBS-1:0] granted,
    output wire [      JOBS-1:0] room_hint,
    output wire [JOBS*UNITS-1:0] unit_hint,

    // issue port, one valid per target unit
    output wire [    UNITS-1:0] m_valid,
    input  wire [    UNITS-1:0] m_ready,
    output wire [PAYLOAD_W-1:0] m_payload,

    // observation
    output wire [ JOBS-1:0] arb_request,
    output wire [ JOBS-1:0] arb_grant,
    output wire             room,
    output wire [UNITS-1:0] skid_unit,
    output wire [UNITS-1:0] unit_ok
);

  // Mask the offers with the exact port state
  genvar j;
  generate
    for (j = 0; j < JOBS; j = j + 1) begin : g_mask
      if (UNITS > 1) begin : g_unit
        assign arb_request[j] = s_request[j] && room && (|(s_unit[j*UNITS+:UNITS] & unit_ok));
      end else begin : g_port
        assign arb_request[j] = s_request[j] && room;
      end
    end
  endgenerate

  isk_seq_arb #(
      .WIDTH(JOBS)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(arb_request),
      .grant  (arb_grant)
  );

  // Select the winner's payload and unit
  reg [PAYLOAD_W-1:0] push_payload;
  reg [UNITS-1:0] push_unit;
  integer s;
  always @* begin
    push_payload = {PAYLOAD_W{1'b0}};
    push_unit = {UNITS{1'b0}};
    for (s = 0; s < JOBS; s = s + 1) begin
      push_payload = push_payload | (s_payload[s*PAYLOAD_W+:PAYLOAD_W] & {PAYLOAD_W{arb_grant[s]}});
      push_unit = push_unit | (s_unit[s*UNITS+:UNITS] & {UNITS{arb_grant[s]}});
    end
  end

  isk_seq_port #(
      .PAYLOAD_W (PAYLOAD_W),
      .UNITS     (UNITS),
      .FREE_UNITS(FREE_UNITS)
  ) u_port (
      .clk      (clk),
      .rst_n    (rst_n),
      .s_push   (|arb_grant),
      .s_unit   (push_unit),
      .s_payload(push_payload),
      .m_valid  (m_valid),
      .m_ready  (m_ready),
      .m_payload(m_payload),
      .room     (room),
      .skid_unit(skid_unit),
      .unit_ok  (unit_ok)
  );

  // Predict the port state of the next cycle without this cycle's push
  wire advance = !(|m_valid) || (|(m_valid & m_ready));
  wire room_hint_next = advance || room;
  wire [UNITS-1:0] unit_hint_next = (m_ready & ~m_valid & ~skid_unit) | FREE_UNITS;

  // Keep one register of each kind per job, so that no register of the issue loop drives all
  // jobs. Yosys merges equal registers despite keep on the register, so keep is also set on the
  // process. It leaves the reset of these copies as logic in front of a plain flop.
  generate
    for (j = 0; j < JOBS; j = j + 1) begin : g_job
      (* keep *) reg granted_reg;
      (* keep *) reg room_hint_reg;
      (* keep *) reg [UNITS-1:0] unit_hint_reg;

      (* keep *) always @(posedge clk) begin
        if (!rst_n) begin
          granted_reg   <= 1'b0;
          room_hint_reg <= 1'b1;
          unit_hint_reg <= FREE_UNITS;
        end else begin
          granted_reg   <= arb_grant[j];
          room_hint_reg <= room_hint_next;
          unit_hint_reg <= unit_hint_next;
        end
      end

      assign granted[j] = granted_reg;
      assign room_hint[j] = room_hint_reg;
      assign unit_hint[j*UNITS+:UNITS] = unit_hint_reg;
    end
  endgenerate

endmodule
