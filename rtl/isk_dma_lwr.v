// DMA long result store
`include "isk_defs.vh"

module isk_dma_lwr (
    input wire clk,
    input wire rst_n,

    // decoded long stores, queue space guaranteed by the caller
    input  wire                       s_st_valid,
    input  wire [    `ISK_SLOT_W-1:0] s_st_slot,
    input  wire [ `ISK_REG_IDX_W-1:0] s_st_srca,
    input  wire [ `ISK_REG_IDX_W-1:0] s_st_srcb,
    input  wire [                3:0] s_st_elem,
    input  wire [`ISK_AXI_ADDR_W-1:0] s_st_addr,
    output wire                       m_st_free,

    // write channel hand-over with the element store engine, and the master's writes in flight
    output wire       m_hold,
    input  wire       s_other_idle,
    output wire       m_owner,
    input  wire [2:0] s_writes,
    output wire       m_aw_issue,

    // AXI4 write channels while the owner
    output wire [`ISK_AXI_ADDR_W-1:0] m_axi_awaddr,
    output wire [                7:0] m_axi_awlen,
    output wire                       m_axi_awvalid,
    input  wire                       m_axi_awready,
    output wire [`ISK_AXI_DATA_W-1:0] m_axi_wdata,
    output wire [`ISK_AXI_STRB_W-1:0] m_axi_wstrb,
    output wire                       m_axi_wlast,
    output wire                       m_axi_wvalid,
    input  wire                       m_axi_wready,
    input  wire                       s_b_valid,
    input  wire [                1:0] s_b_resp,

    // operand memory read port
    output wire                       m_rd_valid,
    input  wire                       m_rd_ready,
    output wire [    `ISK_SLOT_W-1:0] m_rd_slot,
    output wire [ `ISK_REG_IDX_W-1:0] m_rd_reg,
    output wire [`ISK_BEAT_IDX_W-1:0] m_rd_beat,
    output wire                       m_rd_final,
    input  wire                       m_rd_rsp_valid,
    input  wire [    `ISK_BEAT_W-1:0] m_rd_rsp_data,

    // failing store bursts
    output wire                       m_err_valid,
    output wire [    `ISK_SLOT_W-1:0] m_err_slot,
    output wire [                1:0] m_err_resp,
    output wire [`ISK_AXI_ADDR_W-1:0] m_err_addr,

    // store completion, held until taken
    output wire                     m_done_valid,
    input  wire                     m_done_ready,
    output wire [  `ISK_SLOT_W-1:0] m_done_slot,
    output wire [`ISK_STATUS_W-1:0] m_done_status
);

  localparam integer QUEUE = 4;
  localparam integer PTR_W = 2;
  localparam integer ADDR_HI_W = `ISK_AXI_ADDR_W - 4;
  localparam integer LANES = `ISK_AXI_DATA_W / 8;
  localparam integer GROUP_W = `ISK_AXI_DATA_W;
  localparam integer BYTES_W = 10;
  localparam integer TOP_W = 11;
  localparam integer BEATS_W = 6;
  localparam integer ROWS = 16;
  localparam integer ROW_W = 4;
  localparam integer MAX_BURST = 16;
  localparam [2:0] MAX_WRITES = 3'd4;
  localparam signed [TOP_W:0] TOP_STEP = LANES[TOP_W:0];

  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_WAIT = 4'd1;
  localparam [3:0] ST_INFO = 4'd2;
  localparam [3:0] ST_INFO_RSP = 4'd3;
  localparam [3:0] ST_SIZE = 4'd4;
  localparam [3:0] ST_PLACE = 4'd5;
  localparam [3:0] ST_VALUE = 4'd6;
  localparam [3:0] ST_SEND = 4'd7;
  localparam [3:0] ST_DRAIN = 4'd8;
  localparam [3:0] ST_DONE = 4'd9;

  integer i;

  // store queue
  reg [`ISK_SLOT_W-1:0] q_slot_reg[0:QUEUE-1];
  reg [`ISK_REG_IDX_W-1:0] q_srca_reg[0:QUEUE-1];
  reg [`ISK_REG_IDX_W-1:0] q_srcb_reg[0:QUEUE-1];
  reg [3:0] q_elem_reg[0:QUEUE-1];
  reg [`ISK_AXI_ADDR_W-1:0] q_addr_reg[0:QUEUE-1];
  reg [PTR_W-1:0] q_wr_ptr_reg;
  reg [PTR_W-1:0] q_rd_ptr_reg;
  reg [PTR_W:0] q_count_reg;

  // current store
  reg [3:0] state_reg;
  reg [`ISK_SLOT_W-1:0] slot_reg;
  reg [`ISK_REG_IDX_W-1:0] srca_reg;
  reg [`ISK_REG_IDX_W-1:0] srcb_reg;
  reg [3:0] elem_reg;
  reg [`ISK_AXI_ADDR_W-1:0] base_reg;
  reg [BYTES_W-1:0] bytes_reg;
  reg [`ISK_AXI_ADDR_W-1:0] addr_reg;
  reg [4:0] rd_index_reg;
  reg [4:0] rsp_index_reg;
  reg rd_busy_reg;
  reg free_reg;
  reg err_reg;

  // bursts and beats
  reg [ADDR_HI_W-1:0] aw_addr_reg;
  reg [BEATS_W-1:0] aw_left_reg;
  reg [4:0] aw_beats_reg;
  reg aw_fresh_reg;
  reg aw_valid_reg;
  reg [BEATS_W-1:0] aw_sent_reg;
  reg [BEATS_W-1:0] aw_taken_reg;
  reg [4:0] burst_len_reg[0:QUEUE-1];
  reg [ADDR_HI_W-1:0] burst_addr_reg[0:QUEUE-1];
  reg [PTR_W-1:0] burst_wr_ptr_reg;
  reg [PTR_W-1:0] burst_w_ptr_reg;
  reg [PTR_W-1:0] burst_b_ptr_reg;
  reg [BEATS_W-1:0] total_reg;
  reg [BEATS_W-1:0] fetch_index_reg;
  reg [BEATS_W-1:0] w_index_reg;
  reg [4:0] w_burst_beat_reg;
  reg signed [TOP_W:0] fetch_top_reg;
  reg signed [TOP_W:0] data_top_reg;
  reg [3:0] lo_reg;
  reg data_pend_reg;
  reg data_first_reg;
  reg w_valid_reg;
  reg [`ISK_AXI_DATA_W-1:0] w_data_reg;
  reg [`ISK_AXI_STRB_W-1:0] w_strb_reg;
  reg w_last_reg;
  reg [BEATS_W-1:0] b_left_reg;
  reg [ADDR_HI_W-1:0] aw_out_addr_reg;
  reg [7:0] aw_out_len_reg;

  wire pop = (state_reg == ST_IDLE) && (q_count_reg != 0);
  wire rd_grant = m_rd_valid && m_rd_ready;

  // queue decoded stores
  always @(posedge clk) begin
    if (!rst_n) begin
      q_wr_ptr_reg <= 0;
      q_rd_ptr_reg <= 0;
      q_count_reg  <= 0;
    end else begin
      if (s_st_valid) q_wr_ptr_reg <= q_wr_ptr_reg + 1'b1;
      if (pop) q_rd_ptr_reg <= q_rd_ptr_reg + 1'b1;
      q_count_reg <= q_count_reg + (s_st_valid ? 3'd1 : 3'd0) - (pop ? 3'd1 : 3'd0);
    end
  end

  always @(posedge clk) begin
    if (s_st_valid) begin
      q_slot_reg[q_wr_ptr_reg] <= s_st_slot;
      q_srca_reg[q_wr_ptr_reg] <= s_st_srca;
      q_srcb_reg[q_wr_ptr_reg] <= s_st_srcb;
      q_elem_reg[q_wr_ptr_reg] <= s_st_elem;
      q_addr_reg[q_wr_ptr_reg] <= s_st_addr;
    end
  end

  wire info_rsp = m_rd_rsp_valid && (state_reg == ST_INFO_RSP);
  wire value_done = m_rd_rsp_valid && (state_reg == ST_VALUE) && (rsp_index_reg == 5'd15);
  wire send_done = (w_index_reg == total_reg) && !w_valid_reg && (aw_left_reg == 0) &&
      !aw_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
    end else begin
      case (state_reg)
        ST_IDLE:     if (pop) state_reg <= ST_WAIT;
        ST_WAIT:     if (s_other_idle) state_reg <= ST_INFO;
        ST_INFO:     if (rd_grant) state_reg <= ST_INFO_RSP;
        ST_INFO_RSP: if (info_rsp) state_reg <= ST_SIZE;
        ST_SIZE:     state_reg <= ST_PLACE;
        ST_PLACE:    state_reg <= ST_VALUE;
        ST_VALUE:    if (value_done) state_reg <= ST_SEND;
        ST_SEND:     if (send_done) state_reg <= ST_DRAIN;
        ST_DRAIN:    if (b_left_reg == 0) state_reg <= ST_DONE;
        ST_DONE:     if (m_done_ready) state_reg <= ST_IDLE;
        default:     state_reg <= ST_IDLE;
      endcase
    end
  end

  // Hand the channels back once every burst and beat is out. The element engine then waits only
  // for room among the master's writes in flight, not for this store's responses.
  assign m_hold  = (state_reg != ST_IDLE) && (state_reg != ST_DRAIN) && (state_reg != ST_DONE);
  assign m_owner = m_hold && (state_reg != ST_WAIT);

  // take the store and size it from bit length, element and result address
  wire [`ISK_LBITLEN_W-1:0] info_bitlen = m_rd_rsp_data[`ISK_WORD_W+16+:`ISK_LBITLEN_W];
  wire [`ISK_LBITLEN_W-1:0] info_bits_up = info_bitlen + 13'd7;
  wire [BYTES_W-1:0] info_bytes = info_bits_up[`ISK_LBITLEN_W-1:3];
  wire [13:0] elem_offset = elem_reg * bytes_reg;

  always @(posedge clk) begin
    if (pop) begin
      slot_reg <= q_slot_reg[q_rd_ptr_reg];
      srca_reg <= q_srca_reg[q_rd_ptr_reg];
      srcb_reg <= q_srcb_reg[q_rd_ptr_reg];
      elem_reg <= q_elem_reg[q_rd_ptr_reg];
      base_reg <= q_addr_reg[q_rd_ptr_reg];
    end
    if (info_rsp) begin
      bytes_reg <= (info_bytes > 10'd512) ? 10'd512 : (info_bytes == 0) ? 10'd1 : info_bytes;
    end
    if (state_reg == ST_SIZE) addr_reg <= base_reg + {50'd0, elem_offset};
  end

  // read the information word, then beats 0 and 1 of the eight value registers
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_busy_reg <= 1'b0;
    end else begin
      if ((state_reg == ST_WAIT) && s_other_idle) rd_busy_reg <= 1'b1;
      else if ((state_reg == ST_INFO) && rd_grant) rd_busy_reg <= 1'b0;
      else if (state_reg == ST_SIZE) rd_busy_reg <= 1'b1;
      else if ((state_reg == ST_VALUE) && rd_grant && (rd_index_reg == 5'd15)) begin
        rd_busy_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (state_reg == ST_SIZE) begin
      rd_index_reg  <= 5'd0;
      rsp_index_reg <= 5'd0;
    end else if (state_reg == ST_VALUE) begin
      if (rd_grant) rd_index_reg <= rd_index_reg + 1'b1;
      if (m_rd_rsp_valid) rsp_index_reg <= rsp_index_reg + 1'b1;
    end
  end

  wire info_phase = (state_reg == ST_INFO);

  assign m_rd_valid = rd_busy_reg && ((state_reg == ST_INFO) || (state_reg == ST_VALUE));
  assign m_rd_slot  = slot_reg;
  assign m_rd_reg   = info_phase ? srcb_reg : srca_reg + {2'b00, rd_index_reg[3:1]};
  assign m_rd_beat  = info_phase ? 2'd0 : {1'b0, rd_index_reg[0]};
  assign m_rd_final = info_phase ? 1'b1 : rd_index_reg[0];

  // stage the value as groups of 16 bytes, even groups in one bank and odd in the other
  wire [TOP_W-1:0] first_top = {1'b0, bytes_reg} - 1'b1 + {{(TOP_W - 4) {1'b0}}, addr_reg[3:0]};
  wire fill = m_rd_rsp_valid && (state_reg == ST_VALUE);
  wire [ROW_W-1:0] fill_row = rsp_index_reg[ROW_W-1:0];

  // Read the two groups under the next W beat: its top byte's group and the one below
  wire signed [TOP_W:0] fetch_group_hi = fetch_top_reg >>> 4;
  wire signed [TOP_W:0] fetch_group_lo = fetch_group_hi - 1'b1;
  wire fetch_more = (fetch_index_reg != total_reg) && (state_reg == ST_SEND);
  wire w_load = data_pend_reg && (!w_valid_reg || m_axi_wready) && (w_index_reg < aw_taken_reg);
  wire fetch = fetch_more && (!data_pend_reg || w_load);
  wire [ROW_W-1:0] even_row = fetch_group_hi[0] ? fetch_group_lo[ROW_W:1] : fetch_group_hi[ROW_W:1];
  wire [ROW_W-1:0] odd_row = fetch_group_hi[0] ? fetch_group_hi[ROW_W:1] : fetch_group_lo[ROW_W:1];
  wire [GROUP_W-1:0] even_rdata;
  wire [GROUP_W-1:0] odd_rdata;

  isk_ram_sp #(
      .DEPTH (ROWS),
      .WIDTH (GROUP_W),
      .ADDR_W(ROW_W)
  ) u_even (
      .clk  (clk),
      .en   (fill || fetch),
      .we   (fill),
      .addr (fill ? fill_row : even_row),
      .wdata(m_rd_rsp_data[0+:GROUP_W]),
      .rdata(even_rdata)
  );

  isk_ram_sp #(
      .DEPTH (ROWS),
      .WIDTH (GROUP_W),
      .ADDR_W(ROW_W)
  ) u_odd (
      .clk  (clk),
      .en   (fill || fetch),
      .we   (fill),
      .addr (fill ? fill_row : odd_row),
      .wdata(m_rd_rsp_data[GROUP_W+:GROUP_W]),
      .rdata(odd_rdata)
  );

  // form the beat: the 16 value bytes from top - 15 to top, most significant in lane 0
  reg data_hi_odd_reg;
  reg data_hi_ok_reg;
  reg data_lo_ok_reg;
  wire [GROUP_W-1:0] group_hi = !data_hi_ok_reg ? {GROUP_W{1'b0}} :
      data_hi_odd_reg ? odd_rdata : even_rdata;
  wire [GROUP_W-1:0] group_lo = !data_lo_ok_reg ? {GROUP_W{1'b0}} :
      data_hi_odd_reg ? even_rdata : odd_rdata;
  wire [2*GROUP_W-1:0] window_pair = {group_hi, group_lo} >> {data_top_reg[3:0] + 5'd1, 3'b000};
  reg [`ISK_AXI_DATA_W-1:0] beat_data;
  reg [LANES-1:0] beat_strb;
  always @(*) begin
    for (i = 0; i < LANES; i = i + 1) begin
      beat_strb[i] = (data_top_reg >= $signed(i[TOP_W:0])) && (!data_first_reg || (lo_reg <= i[3:0]));
      beat_data[8*i+:8] = beat_strb[i] ? window_pair[8*(LANES-1-i)+:8] : 8'h00;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      data_pend_reg <= 1'b0;
    end else begin
      if (fetch) data_pend_reg <= 1'b1;
      else if (w_load) data_pend_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (state_reg == ST_PLACE) begin
      fetch_index_reg <= 0;
      fetch_top_reg   <= {1'b0, first_top};
      lo_reg          <= addr_reg[3:0];
    end else if (fetch) begin
      fetch_index_reg <= fetch_index_reg + 1'b1;
      fetch_top_reg   <= fetch_top_reg - TOP_STEP;
      data_top_reg    <= fetch_top_reg;
      data_first_reg  <= (fetch_index_reg == 0);
      data_hi_odd_reg <= fetch_group_hi[0];
      data_hi_ok_reg  <= (fetch_group_hi >= 0) && (fetch_group_hi < 32);
      data_lo_ok_reg  <= (fetch_group_lo >= 0) && (fetch_group_lo < 32);
    end
  end

  // size the bursts: up to 16 beats, never past the 4 KB page, at most 4 in flight
  wire [4:0] burst_cap = (aw_addr_reg[7:4] == 4'hf) ? 5'd16 - {1'b0, aw_addr_reg[3:0]} :
      MAX_BURST[4:0];
  wire aw_hs = aw_valid_reg && m_axi_awready;
  wire aw_load = (state_reg == ST_SEND) && (aw_left_reg != 0) && aw_fresh_reg &&
      (!aw_valid_reg || m_axi_awready) && (s_writes < MAX_WRITES);
  wire b_take = s_b_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_valid_reg <= 1'b0;
      aw_left_reg <= 0;
      aw_fresh_reg <= 1'b0;
      aw_beats_reg <= 0;
      aw_sent_reg <= 0;
      aw_taken_reg <= 0;
      burst_wr_ptr_reg <= 0;
      burst_w_ptr_reg <= 0;
      burst_b_ptr_reg <= 0;
      b_left_reg <= 0;
      total_reg <= 0;
      err_reg <= 1'b0;
    end else begin
      aw_fresh_reg <= !aw_load;
      aw_beats_reg <= (aw_left_reg < {1'b0, burst_cap}) ? aw_left_reg[4:0] : burst_cap;
      if (aw_hs) begin
        aw_valid_reg <= 1'b0;
        aw_taken_reg <= aw_taken_reg + {1'b0, aw_out_len_reg[4:0]} + 1'b1;
      end
      if (aw_load) begin
        aw_valid_reg <= 1'b1;
        aw_left_reg <= aw_left_reg - {1'b0, aw_beats_reg};
        aw_sent_reg <= aw_sent_reg + {1'b0, aw_beats_reg};
        burst_wr_ptr_reg <= burst_wr_ptr_reg + 1'b1;
        b_left_reg <= b_left_reg + 1'b1;
      end
      if (b_take) begin
        burst_b_ptr_reg <= burst_b_ptr_reg + 1'b1;
        err_reg <= err_reg || s_b_resp[1];
      end
      if (aw_load && b_take) b_left_reg <= b_left_reg;
      else if (b_take) b_left_reg <= b_left_reg - 1'b1;
      if (w_load && (w_burst_beat_reg + 1'b1 == burst_len_reg[burst_w_ptr_reg])) begin
        burst_w_ptr_reg <= burst_w_ptr_reg + 1'b1;
      end
      if (state_reg == ST_PLACE) begin
        aw_left_reg <= first_top[TOP_W-2:4] + 1'b1;
        total_reg <= first_top[TOP_W-2:4] + 1'b1;
        aw_sent_reg <= 0;
        aw_taken_reg <= 0;
        aw_fresh_reg <= 1'b0;
        err_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (aw_load) begin
      aw_addr_reg <= aw_addr_reg + {{(ADDR_HI_W - 5) {1'b0}}, aw_beats_reg};
      burst_len_reg[burst_wr_ptr_reg] <= aw_beats_reg;
      burst_addr_reg[burst_wr_ptr_reg] <= aw_addr_reg;
    end
    if (state_reg == ST_PLACE) aw_addr_reg <= addr_reg[`ISK_AXI_ADDR_W-1:4];
  end

  always @(posedge clk) begin
    if (aw_load) begin
      aw_out_addr_reg <= aw_addr_reg;
      aw_out_len_reg  <= {3'b000, aw_beats_reg} - 1'b1;
    end
  end

  assign m_axi_awvalid = aw_valid_reg & rst_n;
  assign m_axi_awaddr  = {aw_out_addr_reg, 4'b0000};
  assign m_axi_awlen   = aw_out_len_reg;
  assign m_aw_issue    = aw_load;

  // send W beats of bursts whose address went out
  always @(posedge clk) begin
    if (!rst_n) begin
      w_valid_reg <= 1'b0;
      w_index_reg <= 0;
      w_burst_beat_reg <= 0;
    end else begin
      if (m_axi_wready) w_valid_reg <= 1'b0;
      if (w_load) begin
        w_valid_reg <= 1'b1;
        w_index_reg <= w_index_reg + 1'b1;
        if (w_burst_beat_reg + 1'b1 == burst_len_reg[burst_w_ptr_reg]) w_burst_beat_reg <= 0;
        else w_burst_beat_reg <= w_burst_beat_reg + 1'b1;
      end
      if (state_reg == ST_PLACE) begin
        w_index_reg <= 0;
        w_burst_beat_reg <= 0;
      end
    end
  end

  always @(posedge clk) begin
    if (w_load) begin
      w_data_reg <= beat_data;
      w_strb_reg <= beat_strb;
      w_last_reg <= (w_burst_beat_reg + 1'b1 == burst_len_reg[burst_w_ptr_reg]);
    end
  end

  assign m_axi_wvalid = w_valid_reg & rst_n;
  assign m_axi_wdata  = w_data_reg;
  assign m_axi_wstrb  = w_strb_reg;
  assign m_axi_wlast  = w_last_reg;

  // report failing bursts
  reg err_valid_reg;
  reg [1:0] err_resp_reg;
  reg [ADDR_HI_W-1:0] err_addr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      err_valid_reg <= 1'b0;
      err_resp_reg  <= 2'b00;
      err_addr_reg  <= 0;
    end else begin
      err_valid_reg <= b_take && s_b_resp[1];
      err_resp_reg  <= s_b_resp;
      err_addr_reg  <= burst_addr_reg[burst_b_ptr_reg];
    end
  end

  assign m_err_valid = err_valid_reg;
  assign m_err_slot  = slot_reg;
  assign m_err_resp  = err_resp_reg;
  assign m_err_addr  = {err_addr_reg, 4'b0000};

  always @(posedge clk) begin
    if (!rst_n) free_reg <= 1'b0;
    else free_reg <= pop;
  end

  assign m_st_free     = free_reg;
  assign m_done_valid  = (state_reg == ST_DONE);
  assign m_done_slot   = slot_reg;
  assign m_done_status = err_reg ? `ISK_ST_BUS_ERROR : `ISK_ST_OK;

  // tie off bits that carry no information here
  wire unused_bits = &{1'b0, info_bits_up[2:0], window_pair[2*GROUP_W-1:GROUP_W], m_rd_rsp_data,
      fetch_group_hi[TOP_W:ROW_W+1], fetch_group_lo[TOP_W:ROW_W+1], rsp_index_reg[4],
      rd_index_reg[4], aw_out_len_reg[7:5], aw_sent_reg};

endmodule
