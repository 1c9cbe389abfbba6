// DMA gate-level reset test
`timescale 1ns / 10ps
`include "isk_defs.vh"

module tb_gate_isk_dma;

  localparam integer CYCLES = 800;
  localparam integer RESET_CYCLES = 8;
  localparam integer AXI_Q = 16;
  localparam integer RD_LAT = `ISK_OPM_RD_LAT;
  localparam [63:0] ERROR_BASE = 64'h0000_0000_0000_e000;
  localparam integer UOPS = 17;
  localparam integer CPLS = 4;
  localparam integer LONG_STORES = 3;
  localparam integer WRITE_LIMIT = 4;
  localparam [`ISK_AXI_ID_W-1:0] LONG_ID = 4'd4;

  // Stores that meet the long stores
  localparam integer LATE_FROM = RESET_CYCLES + 110;
  localparam integer SECOND_FROM = LATE_FROM + 200;
  localparam integer THIRD_FROM = SECOND_FROM + 200;
  localparam integer THIRD_RELEASE = THIRD_FROM + 100;
  localparam integer B_LATE = 50;
  localparam [`ISK_SLOT_W-1:0] WR_ERROR_SLOT = 4'd6;
  localparam [`ISK_SLOT_W-1:0] LONG_SLOT_FIRST = 4'd8;
  localparam [`ISK_SLOT_W-1:0] LONG_SLOT_SECOND = 4'd14;
  localparam [`ISK_SLOT_W-1:0] LONG_SLOT_THIRD = WR_ERROR_SLOT;
  localparam [`ISK_REG_IDX_W-1:0] LONG_BITLEN_REG = 5'd20;

  `include "isk_gate_tb.svh"

  // DUT ports
  reg  [          `ISK_AXI_ID_W-1:0] m_axi_bid;
  reg  [                        1:0] m_axi_bresp;
  reg                                m_axi_bvalid;
  reg                                m_axi_awready;
  reg                                m_axi_wready;
  reg                                m_axi_arready;
  reg  [          `ISK_AXI_ID_W-1:0] m_axi_rid;
  reg  [        `ISK_AXI_DATA_W-1:0] m_axi_rdata;
  reg  [                        1:0] m_axi_rresp;
  reg                                m_axi_rlast;
  reg                                m_axi_rvalid;
  wire [          `ISK_AXI_ID_W-1:0] m_axi_awid;
  wire [        `ISK_AXI_ADDR_W-1:0] m_axi_awaddr;
  wire [                        7:0] m_axi_awlen;
  wire [                        2:0] m_axi_awsize;
  wire [                        1:0] m_axi_awburst;
  wire                               m_axi_awvalid;
  wire [        `ISK_AXI_DATA_W-1:0] m_axi_wdata;
  wire [        `ISK_AXI_STRB_W-1:0] m_axi_wstrb;
  wire                               m_axi_wlast;
  wire                               m_axi_wvalid;
  wire                               m_axi_bready;
  wire [          `ISK_AXI_ID_W-1:0] m_axi_arid;
  wire [        `ISK_AXI_ADDR_W-1:0] m_axi_araddr;
  wire [                        7:0] m_axi_arlen;
  wire [                        2:0] m_axi_arsize;
  wire [                        1:0] m_axi_arburst;
  wire                               m_axi_arvalid;
  wire                               m_axi_rready;

  reg                                s_fetch_valid;
  reg  [            `ISK_SLOT_W-1:0] s_fetch_slot;
  reg  [        `ISK_AXI_ADDR_W-1:0] s_fetch_addr;
  wire                               s_fetch_ready;
  wire                               m_desc_wr_valid;
  wire [            `ISK_SLOT_W-1:0] m_desc_wr_slot;
  wire [                        1:0] m_desc_wr_beat;
  wire [        `ISK_AXI_DATA_W-1:0] m_desc_wr_data;
  wire                               m_desc_done_valid;
  wire [            `ISK_SLOT_W-1:0] m_desc_done_slot;
  wire                               m_desc_done_error;
  wire [            `ISK_SLOT_W-1:0] m_desc_rd_slot;
  reg  [            `ISK_DESC_W-1:0] m_desc_rd_data;

  reg                                s_cpl_valid;
  reg  [            `ISK_RING_W-1:0] s_cpl_ring;
  reg  [        `ISK_AXI_ADDR_W-1:0] s_cpl_addr;
  reg  [             `ISK_CPL_W-1:0] s_cpl_data;
  wire                               s_cpl_ready;
  wire                               m_cpl_done_valid;
  wire [            `ISK_RING_W-1:0] m_cpl_done_ring;
  wire                               m_cpl_done_error;
  wire [                        1:0] m_cpl_done_resp;
  wire [        `ISK_AXI_ADDR_W-1:0] m_cpl_done_addr;

  wire                               m_rd_err_valid;
  wire [            `ISK_SLOT_W-1:0] m_rd_err_slot;
  wire [                        1:0] m_rd_err_resp;
  wire [        `ISK_AXI_ADDR_W-1:0] m_rd_err_addr;
  wire                               m_wr_err_valid;
  wire [            `ISK_SLOT_W-1:0] m_wr_err_slot;
  wire [                        1:0] m_wr_err_resp;
  wire [        `ISK_AXI_ADDR_W-1:0] m_wr_err_addr;

  reg  [`ISK_CTXS*`ISK_BITLEN_W-1:0] ctx_bitlen_p;
  reg  [`ISK_CTXS*`ISK_BITLEN_W-1:0] ctx_bitlen_n;

  reg                                s_uop_valid;
  reg  [            `ISK_SLOT_W-1:0] s_uop_slot;
  reg  [             `ISK_CTX_W-1:0] s_uop_ctx;
  reg  [              `ISK_NW_W-1:0] s_uop_nw;
  reg  [          `ISK_UOP_OP_W-1:0] s_uop_op;
  reg  [         `ISK_REG_IDX_W-1:0] s_uop_dst;
  reg  [         `ISK_REG_IDX_W-1:0] s_uop_srca;
  reg  [         `ISK_REG_IDX_W-1:0] s_uop_srcb;
  reg                                s_uop_msel;
  reg  [         `ISK_UOP_IMM_W-1:0] s_uop_imm;
  wire                               s_uop_ready;

  wire                               m_rd_valid;
  reg                                m_rd_ready;
  wire [            `ISK_SLOT_W-1:0] m_rd_slot;
  wire [         `ISK_REG_IDX_W-1:0] m_rd_reg;
  wire [        `ISK_BEAT_IDX_W-1:0] m_rd_beat;
  wire                               m_rd_final;
  reg                                m_rd_rsp_valid;
  reg  [            `ISK_BEAT_W-1:0] m_rd_rsp_data;
  wire                               m_wr_valid;
  reg                                m_wr_ready;
  wire [            `ISK_SLOT_W-1:0] m_wr_slot;
  wire [         `ISK_REG_IDX_W-1:0] m_wr_reg;
  wire [        `ISK_BEAT_IDX_W-1:0] m_wr_beat;
  wire [            `ISK_BEAT_W-1:0] m_wr_data;
  wire                               m_wr_final;

  wire                               m_dig_valid;
  wire [            `ISK_SLOT_W-1:0] m_dig_slot;
  wire [        `ISK_DESC_LEN_W-1:0] m_dig_len;
  wire                               m_done_valid;
  wire [            `ISK_SLOT_W-1:0] m_done_slot;
  wire [          `ISK_STATUS_W-1:0] m_done_status;
  reg                                zeroize;

  isk_dma dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .m_axi_awid       (m_axi_awid),
      .m_axi_awaddr     (m_axi_awaddr),
      .m_axi_awlen      (m_axi_awlen),
      .m_axi_awsize     (m_axi_awsize),
      .m_axi_awburst    (m_axi_awburst),
      .m_axi_awvalid    (m_axi_awvalid),
      .m_axi_awready    (m_axi_awready),
      .m_axi_wdata      (m_axi_wdata),
      .m_axi_wstrb      (m_axi_wstrb),
      .m_axi_wlast      (m_axi_wlast),
      .m_axi_wvalid     (m_axi_wvalid),
      .m_axi_wready     (m_axi_wready),
      .m_axi_bid        (m_axi_bid),
      .m_axi_bresp      (m_axi_bresp),
      .m_axi_bvalid     (m_axi_bvalid),
      .m_axi_bready     (m_axi_bready),
      .m_axi_arid       (m_axi_arid),
      .m_axi_araddr     (m_axi_araddr),
      .m_axi_arlen      (m_axi_arlen),
      .m_axi_arsize     (m_axi_arsize),
      .m_axi_arburst    (m_axi_arburst),
      .m_axi_arvalid    (m_axi_arvalid),
      .m_axi_arready    (m_axi_arready),
      .m_axi_rid        (m_axi_rid),
      .m_axi_rdata      (m_axi_rdata),
      .m_axi_rresp      (m_axi_rresp),
      .m_axi_rlast      (m_axi_rlast),
      .m_axi_rvalid     (m_axi_rvalid),
      .m_axi_rready     (m_axi_rready),
      .s_fetch_valid    (s_fetch_valid),
      .s_fetch_ready    (s_fetch_ready),
      .s_fetch_slot     (s_fetch_slot),
      .s_fetch_addr     (s_fetch_addr),
      .m_desc_wr_valid  (m_desc_wr_valid),
      .m_desc_wr_slot   (m_desc_wr_slot),
      .m_desc_wr_beat   (m_desc_wr_beat),
      .m_desc_wr_data   (m_desc_wr_data),
      .m_desc_done_valid(m_desc_done_valid),
      .m_desc_done_slot (m_desc_done_slot),
      .m_desc_done_error(m_desc_done_error),
      .m_desc_rd_slot   (m_desc_rd_slot),
      .m_desc_rd_data   (m_desc_rd_data),
      .s_cpl_valid      (s_cpl_valid),
      .s_cpl_ready      (s_cpl_ready),
      .s_cpl_ring       (s_cpl_ring),
      .s_cpl_addr       (s_cpl_addr),
      .s_cpl_data       (s_cpl_data),
      .m_cpl_done_valid (m_cpl_done_valid),
      .m_cpl_done_ring  (m_cpl_done_ring),
      .m_cpl_done_error (m_cpl_done_error),
      .m_cpl_done_resp  (m_cpl_done_resp),
      .m_cpl_done_addr  (m_cpl_done_addr),
      .m_rd_err_valid   (m_rd_err_valid),
      .m_rd_err_slot    (m_rd_err_slot),
      .m_rd_err_resp    (m_rd_err_resp),
      .m_rd_err_addr    (m_rd_err_addr),
      .m_wr_err_valid   (m_wr_err_valid),
      .m_wr_err_slot    (m_wr_err_slot),
      .m_wr_err_resp    (m_wr_err_resp),
      .m_wr_err_addr    (m_wr_err_addr),
      .ctx_bitlen_p     (ctx_bitlen_p),
      .ctx_bitlen_n     (ctx_bitlen_n),
      .s_uop_valid      (s_uop_valid),
      .s_uop_ready      (s_uop_ready),
      .s_uop_slot       (s_uop_slot),
      .s_uop_ctx        (s_uop_ctx),
      .s_uop_nw         (s_uop_nw),
      .s_uop_op         (s_uop_op),
      .s_uop_dst        (s_uop_dst),
      .s_uop_srca       (s_uop_srca),
      .s_uop_srcb       (s_uop_srcb),
      .s_uop_msel       (s_uop_msel),
      .s_uop_imm        (s_uop_imm),
      .m_rd_valid       (m_rd_valid),
      .m_rd_ready       (m_rd_ready),
      .m_rd_slot        (m_rd_slot),
      .m_rd_reg         (m_rd_reg),
      .m_rd_beat        (m_rd_beat),
      .m_rd_final       (m_rd_final),
      .m_rd_rsp_valid   (m_rd_rsp_valid),
      .m_rd_rsp_data    (m_rd_rsp_data),
      .m_wr_valid       (m_wr_valid),
      .m_wr_ready       (m_wr_ready),
      .m_wr_slot        (m_wr_slot),
      .m_wr_reg         (m_wr_reg),
      .m_wr_beat        (m_wr_beat),
      .m_wr_data        (m_wr_data),
      .m_wr_final       (m_wr_final),
      .m_dig_valid      (m_dig_valid),
      .m_dig_slot       (m_dig_slot),
      .m_dig_len        (m_dig_len),
      .m_done_valid     (m_done_valid),
      .m_done_slot      (m_done_slot),
      .m_done_status    (m_done_status),
      .zeroize          (zeroize)
  );

`ifdef ISK_GATE_NETLIST
  `include "isk_gate_flops.svh"
`else
  task check_flops;
    begin
    end
  endtask
`endif

  // Responder state
  reg [`ISK_AXI_ID_W-1:0] ar_id[0:AXI_Q-1];
  reg [`ISK_AXI_ADDR_W-1:0] ar_addr[0:AXI_Q-1];
  reg [7:0] ar_len[0:AXI_Q-1];
  reg [`ISK_AXI_ID_W-1:0] aw_id[0:AXI_Q-1];
  reg [`ISK_AXI_ADDR_W-1:0] aw_addr[0:AXI_Q-1];
  integer ar_head;
  integer ar_tail;
  integer r_beat;
  integer aw_tail;
  integer b_tail;
  integer w_bursts;
  reg [RD_LAT-1:0] rsp_pipe;
  reg [`ISK_BEAT_W-1:0] rsp_data_pipe[0:RD_LAT-1];
  integer step;
  integer fetch_index;
  integer cpl_index;
  integer uop_index;
  integer aw_cycle[0:AXI_Q-1];
  integer w_cycle[0:AXI_Q-1];
  integer writes_peak;
  integer writes_full;
  integer long_bursts;
  integer long_bursts_shared;
  integer b_total;
  integer b_long;
  integer b_failed;
  integer wr_errors;
  integer long_done;
  reg [`ISK_SLOTS-1:0] stores_pending;
  reg [`ISK_SLOTS-1:0] long_pending;
  reg b_due;
  integer b_held;

  // Build the descriptor of a slot
  function [`ISK_DESC_W-1:0] descriptor;
    input [`ISK_SLOT_W-1:0] slot;
    begin
      descriptor = {`ISK_DESC_W{1'b0}};
      descriptor[`ISK_DESC_OPCODE] = 8'h01;
      descriptor[`ISK_DESC_CTX] = slot;
      descriptor[`ISK_DESC_LEN0] = 16'd32;
      descriptor[`ISK_DESC_LEN1] = 16'd20;
      descriptor[`ISK_DESC_TAG] = {8{4'h5, slot}};
      descriptor[`ISK_DESC_ADDR0] = 64'h0000_0000_0000_4000 + {slot, 8'h00};
      descriptor[`ISK_DESC_ADDR1] = ERROR_BASE + {slot, 8'h00};
      descriptor[`ISK_DESC_RESULT] = (slot == WR_ERROR_SLOT) ? ERROR_BASE + {slot, 8'h10} :
          64'h0000_0000_0000_5000 + {slot, 8'h10};
    end
  endfunction

  // Give the data of a bus address
  function [`ISK_AXI_DATA_W-1:0] memory_data;
    input [`ISK_AXI_ADDR_W-1:0] addr;
    begin
      memory_data = {4{addr[31:0] ^ 32'h9e37_79b9}} ^ {addr[15:0], 112'h0};
    end
  endfunction

  // Give the cycle from which a completion record is due
  function integer cpl_due;
    input integer index;
    begin
      cpl_due = (index < 2) ? RESET_CYCLES + 20 + 6 * index : (index == 2) ? LATE_FROM + 14 :
          SECOND_FROM + 6;
    end
  endfunction

  // Give the cycle from which a micro-op is due
  function integer uop_due;
    input integer index;
    begin
      if (index < 5) uop_due = RESET_CYCLES + 30 + 10 * index;
      else if (index < 10) uop_due = LATE_FROM + 2 * (index - 5);
      else if (index == 13) uop_due = SECOND_FROM + 30;
      else if (index < 14) uop_due = SECOND_FROM + 2 * (index - 10);
      else uop_due = THIRD_FROM + 2 * (index - 14);
    end
  endfunction

  // Give the slot of a micro-op. The last three reuse slots whose jobs have ended.
  function [`ISK_SLOT_W-1:0] uop_slot;
    input integer index;
    begin
      case (index)
        14: uop_slot = 4'd4;
        15: uop_slot = LONG_SLOT_THIRD;
        16: uop_slot = 4'd5;
        default: uop_slot = index + 1;
      endcase
    end
  endfunction

  // Give the bit length a long store reads from word 1 of its srcb. The engine takes 4,200 as
  // 4,096 and 0 as 8.
  function [12:0] long_bitlen;
    input [`ISK_SLOT_W-1:0] slot;
    begin
      case (slot)
        LONG_SLOT_FIRST: long_bitlen = 13'd3000;
        LONG_SLOT_SECOND: long_bitlen = 13'd4200;
        default: long_bitlen = 13'd0;
      endcase
    end
  endfunction

  // Tell whether a micro-op is a long store
  function long_store;
    input integer index;
    begin
      long_store = index == LONG_SLOT_FIRST - 1 || index == LONG_SLOT_SECOND - 1 || index == 15;
    end
  endfunction

  // Drive one micro-op. Loads and element stores come first, then element stores on both sides
  // of the first long store, so that the element engine holds stores while the long bursts go
  // out. The second long store follows element stores whose writes fill the limit. The third
  // sits between element stores again, and its one burst fails.
  task present_uop;
    input integer index;
    begin
      s_uop_valid <= #DRIVE_LAG 1'b1;
      s_uop_slot  <= #DRIVE_LAG uop_slot(index);
      s_uop_ctx   <= #DRIVE_LAG uop_slot(index);
      s_uop_srcb  <= #DRIVE_LAG 5'd9 + index;
      if (index < 5) begin
        s_uop_nw   <= #DRIVE_LAG 4'd4 - index[0];
        s_uop_op   <= #DRIVE_LAG index[0] ? `ISK_UOP_STORE : `ISK_UOP_LOAD;
        s_uop_dst  <= #DRIVE_LAG 5'd5 + index;
        s_uop_srca <= #DRIVE_LAG 5'd7 + index;
        s_uop_msel <= #DRIVE_LAG 1'b1;
        s_uop_imm  <= #DRIVE_LAG(index == 4) ? 24'd1 << `ISK_LD_LONG : (index == 2) ? 24'd1 : 24'd0;
      end else begin
        s_uop_nw   <= #DRIVE_LAG 4'd4;
        s_uop_op   <= #DRIVE_LAG `ISK_UOP_STORE;
        s_uop_dst  <= #DRIVE_LAG 5'd0;
        s_uop_srca <= #DRIVE_LAG 5'd10 + index;
        s_uop_msel <= #DRIVE_LAG index[0];
        s_uop_imm  <= #DRIVE_LAG 24'd0;
      end
      if (long_store(index)) begin
        s_uop_srca <= #DRIVE_LAG 5'd8;
        s_uop_srcb <= #DRIVE_LAG LONG_BITLEN_REG;
        s_uop_imm  <= #DRIVE_LAG(24'd1 << `ISK_ST_LONG) |
            (index + 1 == LONG_SLOT_FIRST ? 24'd5 : 24'd0);
      end
    end
  endtask

  // Present the next request of each channel once it is due and the last was taken
  task schedule;
    begin
      if (!s_fetch_valid || s_fetch_ready) begin
        s_fetch_valid <= #DRIVE_LAG 1'b0;
        if (fetch_index < 3 && cycle >= RESET_CYCLES + 4 + 8 * fetch_index) begin
          s_fetch_valid <= #DRIVE_LAG 1'b1;
          s_fetch_slot <= #DRIVE_LAG fetch_index + 1;
          s_fetch_addr  <= #DRIVE_LAG(fetch_index == 1) ? ERROR_BASE + 64'h40 :
              64'h0000_0000_0000_1000 + 64 * fetch_index;
          fetch_index = fetch_index + 1;
        end
      end

      if (!s_cpl_valid || s_cpl_ready) begin
        s_cpl_valid <= #DRIVE_LAG 1'b0;
        if (cpl_index < CPLS && cycle >= cpl_due(cpl_index)) begin
          s_cpl_valid <= #DRIVE_LAG 1'b1;
          s_cpl_ring <= #DRIVE_LAG 3 + cpl_index;
          s_cpl_addr <= #DRIVE_LAG(cpl_index == 1) ? ERROR_BASE :
              64'h0000_0000_0000_3000 + 64 * cpl_index;
          s_cpl_data <= #DRIVE_LAG{
            32'hc0de_0003 + cpl_index, 32'h1111_2222, 32'h3333_4444, 32'h5555_6666
          };
          cpl_index = cpl_index + 1;
        end
      end

      if (!s_uop_valid || s_uop_ready) begin
        s_uop_valid <= #DRIVE_LAG 1'b0;
        if (uop_index < UOPS && cycle >= uop_due(uop_index)) begin
          present_uop(uop_index);
          uop_index = uop_index + 1;
        end
      end
    end
  endtask

  // Dump every output of one cycle
  task dump_outputs;
    begin
      $fdisplay(
          dump_fd, {
          "%0d m_axi_awid=%b m_axi_awaddr=%b m_axi_awlen=%b m_axi_awsize=%b m_axi_awburst=%b",
          " m_axi_awvalid=%b m_axi_wdata=%b m_axi_wstrb=%b m_axi_wlast=%b m_axi_wvalid=%b",
          " m_axi_bready=%b m_axi_arid=%b m_axi_araddr=%b m_axi_arlen=%b m_axi_arsize=%b",
          " m_axi_arburst=%b m_axi_arvalid=%b m_axi_rready=%b s_fetch_ready=%b",
          " m_desc_wr_valid=%b m_desc_wr_slot=%b m_desc_wr_beat=%b m_desc_wr_data=%b",
          " m_desc_done_valid=%b m_desc_done_slot=%b m_desc_done_error=%b m_desc_rd_slot=%b",
          " s_cpl_ready=%b m_cpl_done_valid=%b m_cpl_done_ring=%b m_cpl_done_error=%b",
          " m_cpl_done_resp=%b m_cpl_done_addr=%b m_rd_err_valid=%b m_rd_err_slot=%b",
          " m_rd_err_resp=%b m_rd_err_addr=%b m_wr_err_valid=%b m_wr_err_slot=%b",
          " m_wr_err_resp=%b m_wr_err_addr=%b s_uop_ready=%b m_rd_valid=%b m_rd_slot=%b",
          " m_rd_reg=%b m_rd_beat=%b m_rd_final=%b m_wr_valid=%b m_wr_slot=%b m_wr_reg=%b",
          " m_wr_beat=%b m_wr_data=%b m_wr_final=%b m_dig_valid=%b m_dig_slot=%b",
          " m_dig_len=%b m_done_valid=%b m_done_slot=%b m_done_status=%b"}, cycle, m_axi_awid,
          m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst, m_axi_awvalid, m_axi_wdata,
          m_axi_wstrb, m_axi_wlast, m_axi_wvalid, m_axi_bready, m_axi_arid, m_axi_araddr,
          m_axi_arlen, m_axi_arsize, m_axi_arburst, m_axi_arvalid, m_axi_rready, s_fetch_ready,
          m_desc_wr_valid, m_desc_wr_slot, m_desc_wr_beat, m_desc_wr_data, m_desc_done_valid,
          m_desc_done_slot, m_desc_done_error, m_desc_rd_slot, s_cpl_ready, m_cpl_done_valid,
          m_cpl_done_ring, m_cpl_done_error, m_cpl_done_resp, m_cpl_done_addr, m_rd_err_valid,
          m_rd_err_slot, m_rd_err_resp, m_rd_err_addr, m_wr_err_valid, m_wr_err_slot,
          m_wr_err_resp, m_wr_err_addr, s_uop_ready, m_rd_valid, m_rd_slot, m_rd_reg, m_rd_beat,
          m_rd_final, m_wr_valid, m_wr_slot, m_wr_reg, m_wr_beat, m_wr_data, m_wr_final,
          m_dig_valid, m_dig_slot, m_dig_len, m_done_valid, m_done_slot, m_done_status);
    end
  endtask

  // Check the outputs defined after reset
  task check_reset_outputs;
    begin
      check_low("m_axi_awvalid", m_axi_awvalid);
      check_low("m_axi_wvalid", m_axi_wvalid);
      check_low("m_axi_arvalid", m_axi_arvalid);
      check_low("m_desc_wr_valid", m_desc_wr_valid);
      check_low("m_desc_done_valid", m_desc_done_valid);
      check_low("m_cpl_done_valid", m_cpl_done_valid);
      check_low("m_rd_err_valid", m_rd_err_valid);
      check_low("m_wr_err_valid", m_wr_err_valid);
      check_low("m_rd_valid", m_rd_valid);
      check_low("m_wr_valid", m_wr_valid);
      check_low("m_dig_valid", m_dig_valid);
      check_low("m_done_valid", m_done_valid);
      check_known("m_axi_bready", !$isunknown(m_axi_bready));
      check_known("m_axi_rready", !$isunknown(m_axi_rready));
      check_known("s_fetch_ready", !$isunknown(s_fetch_ready));
      check_known("s_cpl_ready", !$isunknown(s_cpl_ready));
      check_known("s_uop_ready", !$isunknown(s_uop_ready));
    end
  endtask

  // Answer the bus and the operand memory from the sampled outputs
  task respond;
    begin
      // Take read and write addresses
      if (m_axi_arvalid && m_axi_arready) begin
        ar_id[ar_tail%AXI_Q]   = m_axi_arid;
        ar_addr[ar_tail%AXI_Q] = m_axi_araddr;
        ar_len[ar_tail%AXI_Q]  = m_axi_arlen;
        ar_tail                = ar_tail + 1;
      end
      if (m_axi_awvalid && m_axi_awready) begin
        aw_id[aw_tail%AXI_Q]    = m_axi_awid;
        aw_addr[aw_tail%AXI_Q]  = m_axi_awaddr;
        aw_cycle[aw_tail%AXI_Q] = cycle;
        aw_tail                 = aw_tail + 1;
        if (m_axi_awid == LONG_ID) begin
          long_bursts = long_bursts + 1;
          if (stores_pending != 0) long_bursts_shared = long_bursts_shared + 1;
        end
      end
      if (m_axi_wvalid && m_axi_wready && m_axi_wlast) begin
        w_cycle[w_bursts%AXI_Q] = cycle;
        w_bursts = w_bursts + 1;
      end

      // Retire the read beat and the write response taken this cycle
      if (m_axi_rvalid && m_axi_rready) begin
        if (m_axi_rlast) begin
          ar_head = ar_head + 1;
          r_beat  = 0;
        end else begin
          r_beat = r_beat + 1;
        end
      end
      if (m_axi_bvalid && m_axi_bready) begin
        b_tail  = b_tail + 1;
        b_total = b_total + 1;
        if (m_axi_bid == LONG_ID) b_long = b_long + 1;
        if (m_axi_bresp != 2'b00) b_failed = b_failed + 1;
      end
      if (m_axi_bvalid && !m_axi_bready) b_held = b_held + 1;

      // Follow the writes outstanding on the bus
      if (aw_tail - b_tail > writes_peak) writes_peak = aw_tail - b_tail;
      if (aw_tail - b_tail == WRITE_LIMIT) writes_full = writes_full + 1;
      if (aw_tail - b_tail > WRITE_LIMIT) begin
        errors = errors + 1;
        $display("gate: FAIL: %0d writes outstanding at cycle %0d, above the limit of %0d",
                 aw_tail - b_tail, cycle, WRITE_LIMIT);
      end

      // Present the next read beat
      if (!m_axi_rvalid || m_axi_rready) begin
        m_axi_rvalid <= #DRIVE_LAG 1'b0;
      end
      if ((!m_axi_rvalid || m_axi_rready) && ar_head != ar_tail && random_reg[3:1] != 3'd0) begin
        m_axi_rvalid <= #DRIVE_LAG 1'b1;
        m_axi_rid <= #DRIVE_LAG ar_id[ar_head%AXI_Q];
        m_axi_rdata <= #DRIVE_LAG memory_data(ar_addr[ar_head%AXI_Q] + 16 * r_beat);
        m_axi_rresp <= #DRIVE_LAG(ar_addr[ar_head%AXI_Q] >= ERROR_BASE) ? 2'b10 : 2'b00;
        m_axi_rlast <= #DRIVE_LAG(r_beat == ar_len[ar_head%AXI_Q]);
      end

      // Present the next write response. Bursts addressed from LATE_FROM on are answered B_LATE
      // cycles after their last beat, so that the writes pile up to the limit. Those addressed
      // from THIRD_FROM on are held to THIRD_RELEASE and then answered back to back, so that a
      // response meets m_axi_bready low behind an element store's report.
      if (!m_axi_bvalid || m_axi_bready) begin
        m_axi_bvalid <= #DRIVE_LAG 1'b0;
      end
      if (aw_cycle[b_tail%AXI_Q] < LATE_FROM) begin
        b_due = random_reg[5];
      end else if (aw_cycle[b_tail%AXI_Q] < THIRD_FROM) begin
        b_due = random_reg[5] && cycle >= w_cycle[b_tail%AXI_Q] + B_LATE;
      end else begin
        b_due = cycle >= THIRD_RELEASE;
      end
      if ((!m_axi_bvalid || m_axi_bready) && b_tail < w_bursts && b_tail < aw_tail && b_due) begin
        m_axi_bvalid <= #DRIVE_LAG 1'b1;
        m_axi_bid <= #DRIVE_LAG aw_id[b_tail%AXI_Q];
        m_axi_bresp <= #DRIVE_LAG(aw_addr[b_tail%AXI_Q] >= ERROR_BASE) ? 2'b10 : 2'b00;
      end

      m_axi_arready <= #DRIVE_LAG random_reg[7] | random_reg[8];
      m_axi_awready <= #DRIVE_LAG random_reg[9];
      m_axi_wready <= #DRIVE_LAG random_reg[10] | random_reg[11];
      m_rd_ready <= #DRIVE_LAG random_reg[12] | random_reg[13];
      m_wr_ready <= #DRIVE_LAG random_reg[14] | random_reg[15];

      // Return operand reads after the memory latency
      rsp_pipe = {rsp_pipe[RD_LAT-2:0], m_rd_valid & m_rd_ready};
      for (step = RD_LAT - 1; step > 0; step = step - 1) begin
        rsp_data_pipe[step] = rsp_data_pipe[step-1];
      end
      rsp_data_pipe[0] = {8{3'd0, m_rd_slot, m_rd_reg, m_rd_beat, 16'h6a09, cycle[1:0]}};
      if (long_pending[m_rd_slot] && m_rd_reg == LONG_BITLEN_REG && m_rd_beat == 0) begin
        rsp_data_pipe[0][64+16+:13] = long_bitlen(m_rd_slot);
      end
      m_rd_rsp_valid <= #DRIVE_LAG rsp_pipe[RD_LAT-1];
      m_rd_rsp_data  <= #DRIVE_LAG rsp_data_pipe[RD_LAT-1];

      // Answer the descriptor read port one cycle later
      m_desc_rd_data <= #DRIVE_LAG descriptor(m_desc_rd_slot);

      // Pulse zeroize twice
      zeroize <= #DRIVE_LAG(cycle == RESET_CYCLES + 85 || cycle == CYCLES - 40);

    end
  endtask

  // Follow element stores from issue to done, and the long stores' done
  task track_stores;
    begin
      if (s_uop_valid && s_uop_ready && s_uop_op == `ISK_UOP_STORE) begin
        if (s_uop_imm[`ISK_ST_LONG]) long_pending[s_uop_slot] = 1'b1;
        else stores_pending[s_uop_slot] = 1'b1;
      end
      if (m_done_valid) begin
        stores_pending[m_done_slot] = 1'b0;
        if (long_pending[m_done_slot]) begin
          long_pending[m_done_slot] = 1'b0;
          long_done = long_done + 1;
          $display("gate: cycle %0d long store of slot %0d done with status %0d", cycle,
                   m_done_slot, m_done_status);
        end
      end
      if (m_wr_err_valid) begin
        wr_errors = wr_errors + 1;
        $display("gate: cycle %0d write error of slot %0d, response %b, address %h", cycle,
                 m_wr_err_slot, m_wr_err_resp, m_wr_err_addr);
      end
    end
  endtask

  // Print the write traffic and fail a run in which a long store did not complete
  task report_writes;
    begin
      $display("gate: %0d write bursts, %0d B responses (%0d failing), %0d write errors reported",
               aw_tail, b_total, b_failed, wr_errors);
      $display("gate: %0d long store bursts, %0d with element stores pending, %0d B responses",
               long_bursts, long_bursts_shared, b_long);
      $display("gate: writes outstanding at most %0d, %0d cycles at the limit of %0d", writes_peak,
               writes_full, WRITE_LIMIT);
      $display("gate: %0d cycles with a write response held by m_axi_bready low", b_held);
      if (long_done < LONG_STORES) begin
        errors = errors + 1;
        $display("gate: FAIL: %0d of %0d long stores completed", long_done, LONG_STORES);
      end
    end
  endtask

  // Drive reset and the transactions
  initial begin
    open_dump;
    ar_head = 0;
    ar_tail = 0;
    r_beat = 0;
    aw_tail = 0;
    b_tail = 0;
    w_bursts = 0;
    fetch_index = 0;
    cpl_index = 0;
    uop_index = 0;
    writes_peak = 0;
    writes_full = 0;
    long_bursts = 0;
    long_bursts_shared = 0;
    b_total = 0;
    b_long = 0;
    b_failed = 0;
    wr_errors = 0;
    long_done = 0;
    stores_pending = 0;
    long_pending = 0;
    b_held = 0;
    rsp_pipe = {RD_LAT{1'b0}};
    rst_n = 1'b0;
    m_axi_bid = 0;
    m_axi_bresp = 0;
    m_axi_bvalid = 0;
    m_axi_awready = 0;
    m_axi_wready = 0;
    m_axi_arready = 0;
    m_axi_rid = 0;
    m_axi_rdata = 0;
    m_axi_rresp = 0;
    m_axi_rlast = 0;
    m_axi_rvalid = 0;
    s_fetch_valid = 0;
    s_fetch_slot = 0;
    s_fetch_addr = 0;
    m_desc_rd_data = 0;
    s_cpl_valid = 0;
    s_cpl_ring = 0;
    s_cpl_addr = 0;
    s_cpl_data = 0;
    ctx_bitlen_p = {`ISK_CTXS{10'd256}};
    ctx_bitlen_n = {`ISK_CTXS{10'd255}};
    s_uop_valid = 0;
    s_uop_slot = 0;
    s_uop_ctx = 0;
    s_uop_nw = 0;
    s_uop_op = 0;
    s_uop_dst = 0;
    s_uop_srca = 0;
    s_uop_srcb = 0;
    s_uop_msel = 0;
    s_uop_imm = 0;
    m_rd_ready = 0;
    m_rd_rsp_valid = 0;
    m_rd_rsp_data = 0;
    m_wr_ready = 0;
    zeroize = 0;
    $display("gate: isk_dma from X through %0d reset cycles", RESET_CYCLES);

    for (cycle = 0; cycle < CYCLES; cycle = cycle + 1) begin
      @(posedge clk);
      #SAMPLE_DELAY;
      dump_outputs;
      if (cycle == RESET_CYCLES) begin
        $display("gate: checking outputs and reset registers after reset");
        check_reset_outputs;
        check_flops;
      end
      rst_n <= #DRIVE_LAG(cycle + 1 >= RESET_CYCLES);
      if (cycle >= RESET_CYCLES) begin
        track_stores;
        respond;
        schedule;
      end
      random_reg = random_next(random_reg);
      if (cycle % 100 == 0) begin
        $display("gate: cycle %0d", cycle);
      end
    end
    report_writes;
    finish_test;
  end

endmodule
