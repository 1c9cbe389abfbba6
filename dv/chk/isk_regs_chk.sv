// Register file checker
`include "isk_defs.vh"

module isk_regs_chk (
    input logic clk,
    input logic rst_n,
    input logic s_axil_awvalid,
    input logic s_axil_awready,
    input logic s_axil_wvalid,
    input logic s_axil_wready,
    input logic [1:0] s_axil_bresp,
    input logic s_axil_bvalid,
    input logic s_axil_bready,
    input logic s_axil_arvalid,
    input logic s_axil_arready,
    input logic [`ISK_AXIL_DATA_W-1:0] s_axil_rdata,
    input logic [1:0] s_axil_rresp,
    input logic s_axil_rvalid,
    input logic s_axil_rready,
    input logic [`ISK_RINGS-1:0] ctl_enable_set,
    input logic [`ISK_RINGS-1:0] ctl_enable_clr,
    input logic [`ISK_RINGS-1:0] ctl_idx_clear,
    input logic m_inval_valid
);

  // Count writes and reads in flight
  int unsigned aw_count;
  int unsigned w_count;
  int unsigned b_count;
  int unsigned ar_count;
  int unsigned r_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_count <= 0;
      w_count  <= 0;
      b_count  <= 0;
      ar_count <= 0;
      r_count  <= 0;
    end else begin
      aw_count <= aw_count + 32'(s_axil_awvalid && s_axil_awready);
      w_count  <= w_count + 32'(s_axil_wvalid && s_axil_wready);
      b_count  <= b_count + 32'(s_axil_bvalid && s_axil_bready);
      ar_count <= ar_count + 32'(s_axil_arvalid && s_axil_arready);
      r_count  <= r_count + 32'(s_axil_rvalid && s_axil_rready);
    end
  end

  // Refuse transfers in reset
  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready);

  // Hold responses until taken
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid && !s_axil_bready |=>
      s_axil_bvalid);
  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid && !s_axil_rready |=>
      s_axil_rvalid && $stable(
      s_axil_rdata
  ));
  a_okay :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bresp == 2'b00 &&
      s_axil_rresp == 2'b00);

  // Answer each request once
  a_b_matches :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |->
      b_count < aw_count && b_count < w_count);
  a_r_matches :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> r_count < ar_count);
  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) aw_count <= b_count + 1 &&
      w_count <= b_count + 1);

  // Keep control pulses exclusive
  a_enable_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) (ctl_enable_set & ctl_enable_clr) == '0);
  a_pulse_short :
  assert property (@(posedge clk) disable iff (!rst_n) m_inval_valid |=> !m_inval_valid);
  a_clear_short :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_idx_clear != '0 |=> ctl_idx_clear == '0);

endmodule

bind isk_regs isk_regs_chk u_isk_regs_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rdata  (s_axil_rdata),
    .s_axil_rresp  (s_axil_rresp),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .ctl_enable_set(ctl_enable_set),
    .ctl_enable_clr(ctl_enable_clr),
    .ctl_idx_clear (ctl_idx_clear),
    .m_inval_valid (m_inval_valid)
);
