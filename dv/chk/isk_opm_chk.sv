// Operand memory checker
`include "isk_defs.vh"

module isk_opm_chk #(
    parameter integer PORTS  = `ISK_OPM_PORTS,
    parameter integer WPORTS = `ISK_OPM_WPORTS
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic [                PORTS-1:0] s_req_valid,
    input logic [                PORTS-1:0] s_req_ready,
    input logic [    PORTS*`ISK_SLOT_W-1:0] s_req_slot,
    input logic [ PORTS*`ISK_REG_IDX_W-1:0] s_req_reg,
    input logic [PORTS*`ISK_BEAT_IDX_W-1:0] s_req_beat,
    input logic [    PORTS*`ISK_BEAT_W-1:0] s_req_wdata,
    input logic [                PORTS-1:0] s_req_final,
    input logic [                PORTS-1:0] s_rsp_valid,
    input logic [           `ISK_BANKS-1:0] m_ev_valid,
    input logic [           `ISK_BANKS-1:0] bank_busy,
    input logic [           `ISK_BANKS-1:0] bank_conflict
);

  localparam integer RD_LAT = `ISK_OPM_RD_LAT;

  genvar p;
  genvar b;

  // Check each requester handshake
  generate
    for (p = 0; p < PORTS; p = p + 1) begin : g_port
      wire [`ISK_SLOT_W+`ISK_REG_IDX_W+`ISK_BEAT_IDX_W:0] hdr = {
        s_req_slot[p*`ISK_SLOT_W+:`ISK_SLOT_W],
        s_req_reg[p*`ISK_REG_IDX_W+:`ISK_REG_IDX_W],
        s_req_beat[p*`ISK_BEAT_IDX_W+:`ISK_BEAT_IDX_W],
        s_req_final[p]
      };

      // Keep the last cycle's request for the stability checks
      logic held_reg;
      logic [`ISK_SLOT_W+`ISK_REG_IDX_W+`ISK_BEAT_IDX_W:0] hdr_reg;
      logic [`ISK_BEAT_W-1:0] wdata_reg;

      always_ff @(posedge clk) begin
        held_reg  <= rst_n && s_req_valid[p] && !s_req_ready[p];
        hdr_reg   <= hdr;
        wdata_reg <= s_req_wdata[p*`ISK_BEAT_W+:`ISK_BEAT_W];
      end

      a_valid_held :
      assert property (@(posedge clk) disable iff (!rst_n) held_reg |-> s_req_valid[p]);

      a_header_stable :
      assert property (@(posedge clk) disable iff (!rst_n) held_reg |-> hdr == hdr_reg);

      a_ready_needs_valid :
      assert property (@(posedge clk) disable iff (!rst_n) s_req_ready[p] |-> s_req_valid[p]);

      if (p < WPORTS) begin : g_write
        a_wdata_stable :
        assert property (@(posedge clk) disable iff (!rst_n)
            held_reg |-> s_req_wdata[p*`ISK_BEAT_W+:`ISK_BEAT_W] == wdata_reg);

        a_no_write_response :
        assert property (@(posedge clk) disable iff (!rst_n) !s_rsp_valid[p]);
      end else begin : g_read
        // Keep the handshakes of the last RD_LAT cycles. A reset edge clears them, so that no response
        // is expected from a request sampled at or before it.
        logic [RD_LAT:0] taken_reg;
        always_ff @(posedge clk) begin
          if (!rst_n) taken_reg <= '0;
          else taken_reg <= {taken_reg[RD_LAT-1:0], s_req_valid[p] && s_req_ready[p]};
        end

        a_response_latency :
        assert property (@(posedge clk) disable iff (!rst_n) s_rsp_valid[p] == taken_reg[RD_LAT-1]);
      end
    end
  endgenerate

  // Check one grant per bank
  generate
    for (b = 0; b < `ISK_BANKS; b = b + 1) begin : g_bank
      logic [PORTS-1:0] bank_grant;
      for (p = 0; p < PORTS; p = p + 1) begin : g_bit
        assign bank_grant[p] = s_req_valid[p] && s_req_ready[p] &&
            (2'(s_req_reg[p*`ISK_REG_IDX_W+:2] + s_req_slot[p*`ISK_SLOT_W+:2]) == b);
      end

      a_one_grant :
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bank_grant));

      a_busy_matches :
      assert property (@(posedge clk) disable iff (!rst_n) bank_busy[b] == |bank_grant);

      a_event_needs_grant :
      assert property (@(posedge clk) disable iff (!rst_n) m_ev_valid[b] |-> |bank_grant);
    end
  endgenerate

  // Cover a bank conflict and every bank busy at once
  cov_bank_conflict :
  cover property (@(posedge clk) disable iff (!rst_n) |bank_conflict);
  cov_banks_all_busy :
  cover property (@(posedge clk) disable iff (!rst_n) &bank_busy);

endmodule

bind isk_opm isk_opm_chk #(
    .PORTS (PORTS),
    .WPORTS(WPORTS)
) u_opm_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_req_valid  (s_req_valid),
    .s_req_ready  (s_req_ready),
    .s_req_slot   (s_req_slot),
    .s_req_reg    (s_req_reg),
    .s_req_beat   (s_req_beat),
    .s_req_wdata  (s_req_wdata),
    .s_req_final  (s_req_final),
    .s_rsp_valid  (s_rsp_valid),
    .m_ev_valid   (m_ev_valid),
    .bank_busy    (bank_busy),
    .bank_conflict(bank_conflict)
);
