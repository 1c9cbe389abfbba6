// Sequencer issue port buffer

module isk_seq_port #(
    parameter integer PAYLOAD_W = 32,
    parameter integer UNITS = 1,
    parameter [UNITS-1:0] FREE_UNITS = {UNITS{1'b0}}
) (
    input wire clk,
    input wire rst_n,

    // winner of the port's arbiter
    input wire                 s_push,
    input wire [    UNITS-1:0] s_unit,
    input wire [PAYLOAD_W-1:0] s_payload,

    // issue port, one valid per target unit
    output wire [    UNITS-1:0] m_valid,
    input  wire [    UNITS-1:0] m_ready,
    output wire [PAYLOAD_W-1:0] m_payload,

    // state read by every job and by the checkers
    output wire             room,
    output wire [UNITS-1:0] skid_unit,
    output wire [UNITS-1:0] unit_ok
);

  reg [UNITS-1:0] valid_reg;
  reg [UNITS-1:0] skid_unit_reg;
  reg room_reg;
  reg [UNITS-1:0] unit_ok_reg;
  reg [PAYLOAD_W-1:0] payload_reg;
  reg [PAYLOAD_W-1:0] skid_payload_reg;

  wire advance = !(|valid_reg) || (|(valid_reg & m_ready));
  wire skid_valid = |skid_unit_reg;

  // Move the skid entry or the winner forward
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {UNITS{1'b0}};
      skid_unit_reg <= {UNITS{1'b0}};
      room_reg <= 1'b1;
      unit_ok_reg <= FREE_UNITS;
    end else begin
      // Grant toward a unit only on last cycle's ready, while the port holds no micro-op for it,
      // and not in the two cycles after a micro-op was presented to it, because the unit may
      // turn busy on taking it. A micro-op that waited in the shared register for a busy unit
      // would hold back the other units.
      unit_ok_reg <= (m_ready & ~valid_reg & ~skid_unit_reg & ~(s_push ? s_unit : {UNITS{1'b0}})) |
          FREE_UNITS;
      if (advance) begin
        if (skid_valid) begin
          valid_reg <= skid_unit_reg;
        end else if (s_push) begin
          valid_reg <= s_unit;
        end else begin
          valid_reg <= {UNITS{1'b0}};
        end
        skid_unit_reg <= {UNITS{1'b0}};
        room_reg <= 1'b1;
      end else if (s_push) begin
        skid_unit_reg <= s_unit;
        room_reg <= 1'b0;
      end
    end
    if (advance) begin
      payload_reg <= skid_valid ? skid_payload_reg : s_payload;
    end
    if (!skid_valid) begin
      skid_payload_reg <= s_payload;
    end
  end

  assign m_valid = valid_reg;
  assign m_payload = payload_reg;
  assign room = room_reg;
  assign skid_unit = skid_unit_reg;
  assign unit_ok = unit_ok_reg;

endmodule
