// Top port checker
module isk_top_chk (
    input logic         clk,
    input logic         rst_n,
    input logic [ 11:0] s_axil_awaddr,
    input logic         s_axil_awvalid,
    input logic         s_axil_awready,
    input logic [ 31:0] s_axil_wdata,
    input logic [  3:0] s_axil_wstrb,
    input logic         s_axil_wvalid,
    input logic         s_axil_wready,
    input logic [  1:0] s_axil_bresp,
    input logic         s_axil_bvalid,
    input logic         s_axil_bready,
    input logic [ 11:0] s_axil_araddr,
    input logic         s_axil_arvalid,
    input logic         s_axil_arready,
    input logic [ 31:0] s_axil_rdata,
    input logic [  1:0] s_axil_rresp,
    input logic         s_axil_rvalid,
    input logic         s_axil_rready,
    input logic [  3:0] m_axi_awid,
    input logic [ 63:0] m_axi_awaddr,
    input logic [  7:0] m_axi_awlen,
    input logic [  2:0] m_axi_awsize,
    input logic [  1:0] m_axi_awburst,
    input logic         m_axi_awvalid,
    input logic         m_axi_awready,
    input logic [127:0] m_axi_wdata,
    input logic [ 15:0] m_axi_wstrb,
    input logic         m_axi_wlast,
    input logic         m_axi_wvalid,
    input logic         m_axi_wready,
    input logic [  3:0] m_axi_bid,
    input logic [  1:0] m_axi_bresp,
    input logic         m_axi_bvalid,
    input logic         m_axi_bready,
    input logic [  3:0] m_axi_arid,
    input logic [ 63:0] m_axi_araddr,
    input logic [  7:0] m_axi_arlen,
    input logic [  2:0] m_axi_arsize,
    input logic [  1:0] m_axi_arburst,
    input logic         m_axi_arvalid,
    input logic         m_axi_arready,
    input logic [  3:0] m_axi_rid,
    input logic [127:0] m_axi_rdata,
    input logic [  1:0] m_axi_rresp,
    input logic         m_axi_rlast,
    input logic         m_axi_rvalid,
    input logic         m_axi_rready,
    input logic [  7:0] irq
);
  localparam int ReadLimit = 8;
  localparam int WriteLimit = 4;
  localparam logic [2:0] BeatSize = 3'd4;
  localparam logic [1:0] BurstIncr = 2'b01;

  // Count outstanding bursts
  logic [4:0] reads_out;
  logic [4:0] writes_out;
  logic       ar_fire;
  logic       r_last_fire;
  logic       aw_fire;
  logic       b_fire;

  assign ar_fire = m_axi_arvalid && m_axi_arready;
  assign r_last_fire = m_axi_rvalid && m_axi_rready && m_axi_rlast;
  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign b_fire = m_axi_bvalid && m_axi_bready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_out  <= '0;
      writes_out <= '0;
    end else begin
      reads_out  <= reads_out + 5'(ar_fire) - 5'(r_last_fire);
      writes_out <= writes_out + 5'(aw_fire) - 5'(b_fire);
    end
  end

  // Check ports quiet in reset
  a_reset_axil_ready :
  assert property (@(posedge clk) !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready);
  a_reset_awvalid :
  assert property (@(posedge clk) !rst_n |-> !m_axi_awvalid);
  a_reset_wvalid :
  assert property (@(posedge clk) !rst_n |-> !m_axi_wvalid);
  a_reset_arvalid :
  assert property (@(posedge clk) !rst_n |-> !m_axi_arvalid);

  // Check control outputs known
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        s_axil_awready,
        s_axil_wready,
        s_axil_bvalid,
        s_axil_arready,
        s_axil_rvalid,
        m_axi_awvalid,
        m_axi_wvalid,
        m_axi_bready,
        m_axi_arvalid,
        m_axi_rready,
        irq
      }
  ));

  // Check valid held with stable payload until ready
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid && !m_axi_awready |=>
      m_axi_awvalid && $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst}
  ));
  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid && !m_axi_wready |=>
      m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ));
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid && !m_axi_arready |=>
      m_axi_arvalid && $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst}
  ));
  a_axil_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid && !s_axil_bready |=>
      s_axil_bvalid && $stable(
      s_axil_bresp
  ));
  a_axil_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid && !s_axil_rready |=>
      s_axil_rvalid && $stable(
      {s_axil_rdata, s_axil_rresp}
  ));

  // Check burst shape and 4 KB lines
  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |->
      m_axi_arsize == BeatSize && m_axi_arburst == BurstIncr &&
      ({1'b0, m_axi_araddr[11:4]} + {1'b0, m_axi_arlen}) < 9'd256);
  a_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |->
      m_axi_awsize == BeatSize && m_axi_awburst == BurstIncr &&
      ({1'b0, m_axi_awaddr[11:4]} + {1'b0, m_axi_awlen}) < 9'd256);

  // Check outstanding limits
  a_read_limit :
  assert property (@(posedge clk) disable iff (!rst_n) reads_out <= ReadLimit);
  a_write_limit :
  assert property (@(posedge clk) disable iff (!rst_n) writes_out <= WriteLimit);

  // Check that responses are OKAY on the control port
  a_axil_bresp :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> s_axil_bresp == 2'b00);
  a_axil_rresp :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> s_axil_rresp == 2'b00);

  // Cover bus errors and full outstanding limits
  cov_bus_error_read :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_axi_rvalid && m_axi_rready && m_axi_rresp[1]);
  cov_bus_error_write :
  cover property (@(posedge clk) disable iff (!rst_n) b_fire && m_axi_bresp[1]);
  cov_reads_at_limit :
  cover property (@(posedge clk) disable iff (!rst_n) reads_out == ReadLimit);
  cov_writes_at_limit :
  cover property (@(posedge clk) disable iff (!rst_n) writes_out == WriteLimit);
endmodule
