// DMA protocol checker
`include "isk_defs.vh"

module isk_dma_chk (
    input wire clk,
    input wire rst_n,

    input wire [  `ISK_AXI_ID_W-1:0] m_axi_awid,
    input wire [`ISK_AXI_ADDR_W-1:0] m_axi_awaddr,
    input wire [                7:0] m_axi_awlen,
    input wire [                2:0] m_axi_awsize,
    input wire [                1:0] m_axi_awburst,
    input wire                       m_axi_awvalid,
    input wire                       m_axi_awready,
    input wire [`ISK_AXI_DATA_W-1:0] m_axi_wdata,
    input wire [`ISK_AXI_STRB_W-1:0] m_axi_wstrb,
    input wire                       m_axi_wlast,
    input wire                       m_axi_wvalid,
    input wire                       m_axi_wready,
    input wire                       m_axi_bvalid,
    input wire                       m_axi_bready,
    input wire [  `ISK_AXI_ID_W-1:0] m_axi_arid,
    input wire [`ISK_AXI_ADDR_W-1:0] m_axi_araddr,
    input wire [                7:0] m_axi_arlen,
    input wire [                2:0] m_axi_arsize,
    input wire [                1:0] m_axi_arburst,
    input wire                       m_axi_arvalid,
    input wire                       m_axi_arready,
    input wire                       m_axi_rlast,
    input wire                       m_axi_rvalid,
    input wire                       m_axi_rready,

    input wire                       s_uop_valid,
    input wire                       s_uop_ready,
    input wire                       m_rd_valid,
    input wire                       m_rd_ready,
    input wire [    `ISK_SLOT_W-1:0] m_rd_slot,
    input wire [ `ISK_REG_IDX_W-1:0] m_rd_reg,
    input wire [`ISK_BEAT_IDX_W-1:0] m_rd_beat,
    input wire                       m_rd_final,
    input wire                       m_wr_valid,
    input wire                       m_wr_ready,
    input wire [    `ISK_SLOT_W-1:0] m_wr_slot,
    input wire [ `ISK_REG_IDX_W-1:0] m_wr_reg,
    input wire [`ISK_BEAT_IDX_W-1:0] m_wr_beat,
    input wire [    `ISK_BEAT_W-1:0] m_wr_data,
    input wire                       m_wr_final,
    input wire                       m_done_valid,
    input wire                       s_fetch_valid,
    input wire                       s_fetch_ready,
    input wire                       m_desc_done_valid,
    input wire                       s_cpl_valid,
    input wire                       s_cpl_ready,
    input wire                       m_cpl_done_valid
);

  localparam int MAX_READS = 8;
  localparam int MAX_WRITES = 4;
  localparam int PAGE = 4096;
  localparam int BEAT_BYTES = `ISK_AXI_DATA_W / 8;

  // count bursts in flight
  int reads;
  int writes;
  int uops;
  int fetches;
  int cpls;
  int aw_lens[$];
  int w_beat;

  // Set only after a reset edge, so that the first reset cycle from power-up is not checked
  bit in_reset = 1'b0;

  wire ar_hs = m_axi_arvalid && m_axi_arready;
  wire r_last_hs = m_axi_rvalid && m_axi_rready && m_axi_rlast;
  wire aw_hs = m_axi_awvalid && m_axi_awready;
  wire w_hs = m_axi_wvalid && m_axi_wready;
  wire b_hs = m_axi_bvalid && m_axi_bready;

  always @(posedge clk) begin
    in_reset <= !rst_n;
    if (!rst_n) begin
      reads <= 0;
      writes <= 0;
      uops <= 0;
      fetches <= 0;
      cpls <= 0;
      aw_lens.delete();
      w_beat <= 0;
    end else begin
      reads <= reads + int'(ar_hs) - int'(r_last_hs);
      writes <= writes + int'(aw_hs) - int'(b_hs);
      uops <= uops + int'(s_uop_valid && s_uop_ready) - int'(m_done_valid);
      fetches <= fetches + int'(s_fetch_valid && s_fetch_ready) - int'(m_desc_done_valid);
      cpls <= cpls + int'(s_cpl_valid && s_cpl_ready) - int'(m_cpl_done_valid);
      if (aw_hs) aw_lens.push_back(int'(m_axi_awlen));
      if (w_hs) begin
        if (aw_lens.size() == 0) begin
          $error("isk_dma_chk: W beat before its AW");
        end else if (m_axi_wlast != (w_beat == aw_lens[0])) begin
          $error("isk_dma_chk: WLAST %0d on beat %0d of a %0d-beat burst", m_axi_wlast, w_beat,
                 aw_lens[0] + 1);
        end
        if (m_axi_wlast) begin
          w_beat <= 0;
          if (aw_lens.size() != 0) aw_lens.pop_front();
        end else begin
          w_beat <= w_beat + 1;
        end
      end
    end
  end

  // check outstanding limits
  a_reads :
  assert property (@(posedge clk) disable iff (!rst_n) reads <= MAX_READS);
  a_writes :
  assert property (@(posedge clk) disable iff (!rst_n) writes <= MAX_WRITES);
  a_uops :
  assert property (@(posedge clk) disable iff (!rst_n) uops >= 0);
  a_fetches :
  assert property (@(posedge clk) disable iff (!rst_n) fetches >= 0);
  a_cpls :
  assert property (@(posedge clk) disable iff (!rst_n) cpls >= 0);

  // hold AXI requests until accepted
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      m_axi_arid
  ) && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arlen
  ));
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awid
  ) && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ));
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wstrb
  ) && $stable(
      m_axi_wlast
  ));

  // keep bursts inside a 4 KB page
  a_ar_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> (int'(m_axi_araddr[11:0]) + (int'(m_axi_arlen) + 1) * BEAT_BYTES <= PAGE));
  a_aw_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> (int'(m_axi_awaddr[11:0]) + (int'(m_axi_awlen) + 1) * BEAT_BYTES <= PAGE));
  a_ar_form :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> m_axi_arsize == 3'd4 && m_axi_arburst == 2'b01 && m_axi_araddr[3:0] == 0);
  a_aw_form :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> m_axi_awsize == 3'd4 && m_axi_awburst == 2'b01 && m_axi_awaddr[3:0] == 0);

  // keep both response readies low in reset
  a_reset_ready :
  assert property (@(posedge clk) !rst_n |-> !m_axi_bready && !m_axi_rready);

  // keep every valid low in reset
  a_reset_quiet :
  assert property (@(posedge clk)
      !rst_n && in_reset |-> !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid &&
      !m_rd_valid && !m_wr_valid && !m_done_valid);

  // hold operand memory requests until granted
  a_rd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rd_valid && !m_rd_ready |=> m_rd_valid && $stable(
      m_rd_slot
  ) && $stable(
      m_rd_reg
  ) && $stable(
      m_rd_beat
  ) && $stable(
      m_rd_final
  ));
  a_wr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_wr_valid && !m_wr_ready |=> m_wr_valid && $stable(
      m_wr_slot
  ) && $stable(
      m_wr_reg
  ) && $stable(
      m_wr_beat
  ) && $stable(
      m_wr_data
  ) && $stable(
      m_wr_final
  ));

endmodule

// DMA read engine: its read order restarts while nothing waits
module isk_dma_rd_chk (
    input wire       clk,
    input wire       rst_n,
    input wire [5:0] ar_req,
    input wire [5:0] ar_last_reg,
    input wire       s_ld_valid,
    input wire [1:0] free_ctx
);

  // Restart the read order whenever nothing requests a read
  a_ar_restart :
  assert property (@(posedge clk) disable iff (!rst_n) ar_req == 6'd0 |=> ar_last_reg == 6'd0)
  else $error("read round-robin order kept across a cycle without requests");

  // A load into an idle engine takes the first context
  wire all_free = isk_dma_rd.ctx_state_reg[0] == 2'd0 && isk_dma_rd.ctx_state_reg[1] == 2'd0 &&
      isk_dma_rd.ctx_state_reg[2] == 2'd0 && isk_dma_rd.ctx_state_reg[3] == 2'd0;

  a_first_ctx :
  assert property (@(posedge clk) disable iff (!rst_n) s_ld_valid && all_free |-> free_ctx == 2'd0)
  else $error("load into an idle engine not given the first context");

endmodule

// DMA write engine: the turn of stores and records restarts while neither waits
module isk_dma_wr_chk (
    input wire       clk,
    input wire       rst_n,
    input wire       cpl_pend_reg,
    input wire [2:0] q_count_reg,
    input wire       prefer_cpl_reg
);

  a_turn_restart :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cpl_pend_reg && q_count_reg == 3'd0 |=> !prefer_cpl_reg)
  else $error("store and record turn kept across an idle write engine");

endmodule

// DMA load write-back: its order restarts while no load waits
module isk_dma_writeback_chk (
    input wire       clk,
    input wire       rst_n,
    input wire [3:0] s_done_req,
    input wire [3:0] out_last_reg,
    input wire [1:0] out_state_reg
);

  // Restart the write-back order whenever no load waits for it
  a_out_restart :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_state_reg == 2'd0 && s_done_req == 4'd0 |=> out_last_reg == 4'd0)
  else $error("write-back order kept across an idle write-back");

endmodule

bind isk_dma isk_dma_chk u_chk (.*);
bind isk_dma_rd isk_dma_rd_chk u_rd_chk (.*);
bind isk_dma_writeback isk_dma_writeback_chk u_writeback_chk (.*);
bind isk_dma_wr isk_dma_wr_chk u_wr_chk (.*);

// Long load engine: bursts, the eight-register write, its reports and the staging clear
module isk_dma_lrd_chk #(
    parameter integer FULL_BUILD = 0
) (
    input wire clk,
    input wire rst_n,
    input wire m_ar_valid,
    input wire m_ar_grant,
    input wire [`ISK_AXI_ADDR_W-5:0] m_ar_addr,
    input wire [4:0] m_ar_beats,
    input wire s_r_valid,
    input wire m_wr_valid,
    input wire m_wr_ready,
    input wire [`ISK_REG_IDX_W-1:0] m_wr_reg,
    input wire [`ISK_BEAT_IDX_W-1:0] m_wr_beat,
    input wire [`ISK_BEAT_W-1:0] m_wr_data,
    input wire m_wr_final,
    input wire m_dig_valid,
    input wire m_dig_ready,
    input wire [`ISK_DESC_LEN_W-1:0] m_dig_len,
    input wire m_done_valid,
    input wire m_done_ready,
    input wire [`ISK_STATUS_W-1:0] m_done_status,
    input wire [2:0] state_reg,
    input wire [`ISK_REG_IDX_W-1:0] dst_reg,
    input wire [4:0] out_index_reg,
    input wire [12:0] rx_left_reg,
    input wire [12:0] ar_left_reg,
    input wire zeroize,
    input wire even_en,
    input wire odd_en,
    input wire bank_we,
    input wire [3:0] bank_addr,
    input wire [`ISK_AXI_DATA_W-1:0] bank_wdata
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Bursts of 1 to 16 beats inside one 4 KB page, never more than the beats left
  a_burst_size :
  assert property (m_ar_valid |-> m_ar_beats != 0 && m_ar_beats <= 5'd16 &&
      {1'b0, m_ar_addr[7:0]} + 9'(m_ar_beats) <= 9'd256 && 13'(m_ar_beats) <= ar_left_reg);
  a_grant_valid :
  assert property (m_ar_grant |-> m_ar_valid);

  // Beats only while streaming, and no more than were requested
  a_beat_expected :
  assert property (s_r_valid |-> state_reg == 3'd1 && rx_left_reg != 0);

  // Write registers dst to dst + 7, beats 0 to 2 in order, word 8 zero, final on beat 2
  a_wr_hold :
  assert property (m_wr_valid && !m_wr_ready |=> m_wr_valid && $stable(
      {m_wr_reg, m_wr_beat, m_wr_data, m_wr_final}
  ));
  a_wr_order :
  assert property (m_wr_valid |-> dst_reg[2:0] == 3'd0 &&
      m_wr_reg == dst_reg + 5'(out_index_reg / 3) && m_wr_beat == 2'(out_index_reg % 3) &&
      m_wr_final == (m_wr_beat == 2'd2) && (m_wr_beat != 2'd2 || m_wr_data == '0));
  a_wr_count :
  assert property (m_wr_valid |-> out_index_reg <= 5'd23);
  a_wr_all :
  assert property (state_reg == 3'd4 ##1 state_reg == 3'd5 |-> $past(
      m_wr_valid && m_wr_ready && out_index_reg == 5'd23
  ));

  // Effective lengths of at most 512 bytes, held until taken, before the done
  a_dig_hold :
  assert property (m_dig_valid && !m_dig_ready |=> m_dig_valid && $stable(m_dig_len));
  a_dig_len :
  assert property (m_dig_valid |-> m_dig_len <= 16'd512);
  a_done_after_dig :
  assert property (m_done_valid |-> !m_dig_valid);
  a_done_hold :
  assert property (m_done_valid && !m_done_ready |=> m_done_valid && $stable(m_done_status));
  a_done_status :
  assert property (m_done_valid |-> m_done_status == `ISK_ST_OK ||
      m_done_status == `ISK_ST_RANGE || m_done_status == `ISK_ST_BUS_ERROR);

  // Cover a long LOAD run to its done
  cov_long_uop_load :
  cover property (m_done_valid && m_done_ready);

  // Model the staging banks from their write port; a row is unknown until written
  localparam int ROWS = 16;
  localparam bit [2:0] ST_IDLE = 3'd0;
  localparam bit [2:0] ST_CLEAR = 3'd6;

  logic [`ISK_AXI_DATA_W-1:0] even_model[ROWS];
  logic [`ISK_AXI_DATA_W-1:0] odd_model[ROWS];
  bit even_known[ROWS] = '{default: 1'b0};
  bit odd_known[ROWS] = '{default: 1'b0};
  bit staged_zero;

  always @(posedge clk) begin
    if (even_en && bank_we) begin
      even_model[bank_addr] <= bank_wdata;
      even_known[bank_addr] <= 1'b1;
    end
    if (odd_en && bank_we) begin
      odd_model[bank_addr] <= bank_wdata;
      odd_known[bank_addr] <= 1'b1;
    end
  end

  always_comb begin
    staged_zero = 1'b1;
    for (int r = 0; r < ROWS; r++) begin
      if (!even_known[r] || even_model[r] != '0 || !odd_known[r] || odd_model[r] != '0)
        staged_zero = 1'b0;
    end
  end

  // In build F the banks hold zero whenever the engine is idle and when a load reports done
  generate
    if (FULL_BUILD != 0) begin : g_clear
      a_clear_idle :
      assert property (state_reg == ST_IDLE |-> staged_zero)
      else $error("long load staging banks not clear while the engine is idle");
      a_clear_done :
      assert property (m_done_valid |-> staged_zero)
      else $error("long load staging banks not clear at the load's done");
      a_clear_zero :
      assert property (state_reg == ST_CLEAR |-> bank_we && even_en && odd_en && bank_wdata == '0);

      cov_clear_zeroize :
      cover property (state_reg == ST_IDLE && zeroize ##2 state_reg == ST_CLEAR);
    end
  endgenerate

endmodule

bind isk_dma_lrd isk_dma_lrd_chk #(.FULL_BUILD(FULL_BUILD)) u_lrd_chk (.*);

// Long store engine: channel hand-over, bursts and the writes in flight
module isk_dma_lwr_chk (
    input wire clk,
    input wire rst_n,
    input wire m_hold,
    input wire s_other_idle,
    input wire m_owner,
    input wire [`ISK_AXI_ADDR_W-1:0] m_axi_awaddr,
    input wire [7:0] m_axi_awlen,
    input wire m_axi_awvalid,
    input wire m_axi_awready,
    input wire [`ISK_AXI_STRB_W-1:0] m_axi_wstrb,
    input wire m_axi_wlast,
    input wire m_axi_wvalid,
    input wire m_axi_wready,
    input wire m_rd_valid,
    input wire m_rd_ready,
    input wire [`ISK_REG_IDX_W-1:0] m_rd_reg,
    input wire [`ISK_BEAT_IDX_W-1:0] m_rd_beat,
    input wire m_rd_final,
    input wire m_done_valid,
    input wire m_done_ready,
    input wire [3:0] state_reg,
    input wire [2:0] s_writes,
    input wire [5:0] w_index_reg,
    input wire [5:0] aw_taken_reg,
    input wire [5:0] total_reg
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Take the channels only from an idle element store engine, after holding it a cycle
  a_take_idle :
  assert property (!m_owner ##1 m_owner |-> $past(s_other_idle && m_hold));
  a_owner_held :
  assert property (m_owner |-> m_hold);
  a_traffic_owner :
  assert property (m_axi_awvalid || m_axi_wvalid || m_rd_valid |-> m_owner);

  // Hold AW, W and register reads until taken
  a_aw_hold :
  assert property (m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      {m_axi_awaddr, m_axi_awlen}
  ));
  a_w_hold :
  assert property (m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      {m_axi_wstrb, m_axi_wlast}
  ));
  a_rd_hold :
  assert property (m_rd_valid && !m_rd_ready |=> m_rd_valid && $stable(
      {m_rd_reg, m_rd_beat, m_rd_final}
  ));

  // Bursts of at most 16 beats inside one 4 KB page, at most 4 writes in flight on the master
  a_burst_size :
  assert property (m_axi_awvalid |-> m_axi_awlen < 8'd16 &&
      {1'b0, m_axi_awaddr[11:4]} + 9'(m_axi_awlen) < 9'd256);
  a_writes :
  assert property (s_writes <= 3'd4);

  // W beats only for bursts whose address was taken, never more than the store's beats
  a_w_after_aw :
  assert property (w_index_reg <= aw_taken_reg && aw_taken_reg <= total_reg);
  a_w_strobe :
  assert property (m_axi_wvalid |-> m_axi_wstrb != 0);

  a_done_hold :
  assert property (m_done_valid && !m_done_ready |=> m_done_valid);

  // Cover a long STORE run to its done
  cov_long_uop_store :
  cover property (m_done_valid && m_done_ready);

endmodule

bind isk_dma_lwr isk_dma_lwr_chk u_lwr_chk (.*);
