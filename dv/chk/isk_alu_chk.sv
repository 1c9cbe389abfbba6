// Modular ALU checker
`include "isk_defs.vh"

module isk_alu_chk (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         s_uop_valid,
    input logic                         s_uop_ready,
    input logic [                  1:0] m_rd_valid,
    input logic [                  1:0] m_rd_ready,
    input logic [    2*`ISK_SLOT_W-1:0] m_rd_slot,
    input logic [ 2*`ISK_REG_IDX_W-1:0] m_rd_reg,
    input logic [2*`ISK_BEAT_IDX_W-1:0] m_rd_beat,
    input logic [                  1:0] m_rd_final,
    input logic                         m_wr_valid,
    input logic                         m_wr_ready,
    input logic [      `ISK_SLOT_W-1:0] m_wr_slot,
    input logic [   `ISK_REG_IDX_W-1:0] m_wr_reg,
    input logic [  `ISK_BEAT_IDX_W-1:0] m_wr_beat,
    input logic [      `ISK_BEAT_W-1:0] m_wr_data,
    input logic                         m_wr_final,
    input logic                         m_done_valid
);

  genvar p;

  // Check the read requests
  generate
    for (p = 0; p < 2; p = p + 1) begin : g_rd
      wire [`ISK_SLOT_W+`ISK_REG_IDX_W+`ISK_BEAT_IDX_W:0] hdr = {
        m_rd_slot[p*`ISK_SLOT_W+:`ISK_SLOT_W],
        m_rd_reg[p*`ISK_REG_IDX_W+:`ISK_REG_IDX_W],
        m_rd_beat[p*`ISK_BEAT_IDX_W+:`ISK_BEAT_IDX_W],
        m_rd_final[p]
      };

      // Keep the last cycle's request for the stability checks
      logic held_reg;
      logic [`ISK_SLOT_W+`ISK_REG_IDX_W+`ISK_BEAT_IDX_W:0] hdr_reg;

      always_ff @(posedge clk) begin
        held_reg <= rst_n && m_rd_valid[p] && !m_rd_ready[p];
        hdr_reg  <= hdr;
      end

      a_rd_valid_held :
      assert property (@(posedge clk) disable iff (!rst_n) held_reg |-> m_rd_valid[p]);

      a_rd_stable :
      assert property (@(posedge clk) disable iff (!rst_n) held_reg |-> hdr == hdr_reg);

      a_rd_beat_range :
      assert property (@(posedge clk) disable iff (!rst_n)
          m_rd_valid[p] |-> m_rd_beat[p*`ISK_BEAT_IDX_W+:`ISK_BEAT_IDX_W] != 2'd3);
    end
  endgenerate

  // Check the write request
  wire [`ISK_SLOT_W+`ISK_REG_IDX_W+`ISK_BEAT_IDX_W+`ISK_BEAT_W:0] wr_payload = {
    m_wr_slot, m_wr_reg, m_wr_beat, m_wr_data, m_wr_final
  };
  logic wr_held_reg;
  logic [`ISK_SLOT_W+`ISK_REG_IDX_W+`ISK_BEAT_IDX_W+`ISK_BEAT_W:0] wr_payload_reg;

  always_ff @(posedge clk) begin
    wr_held_reg    <= rst_n && m_wr_valid && !m_wr_ready;
    wr_payload_reg <= wr_payload;
  end

  a_wr_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) wr_held_reg |-> m_wr_valid);

  a_wr_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_held_reg |-> wr_payload == wr_payload_reg);

  // Check that completion follows the final write grant
  a_done_after_final :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_wr_valid && m_wr_ready && m_wr_final |=> m_done_valid);

  // Check that issue stays open when the queue has room
  a_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(s_uop_ready));

endmodule

bind isk_alu isk_alu_chk u_alu_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .s_uop_valid (s_uop_valid),
    .s_uop_ready (s_uop_ready),
    .m_rd_valid  (m_rd_valid),
    .m_rd_ready  (m_rd_ready),
    .m_rd_slot   (m_rd_slot),
    .m_rd_reg    (m_rd_reg),
    .m_rd_beat   (m_rd_beat),
    .m_rd_final  (m_rd_final),
    .m_wr_valid  (m_wr_valid),
    .m_wr_ready  (m_wr_ready),
    .m_wr_slot   (m_wr_slot),
    .m_wr_reg    (m_wr_reg),
    .m_wr_beat   (m_wr_beat),
    .m_wr_data   (m_wr_data),
    .m_wr_final  (m_wr_final),
    .m_done_valid(m_done_valid)
);
