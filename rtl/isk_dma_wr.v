// DMA write engine
`include "isk_defs.vh"

module isk_dma_wr (
    input wire clk,
    input wire rst_n,

    // AXI4 write channels
    output wire [  `ISK_AXI_ID_W-1:0] m_axi_awid,
    output wire [`ISK_AXI_ADDR_W-1:0] m_axi_awaddr,
    output wire [                7:0] m_axi_awlen,
    output wire                       m_axi_awvalid,
    input  wire                       m_axi_awready,
    output wire [`ISK_AXI_DATA_W-1:0] m_axi_wdata,
    output wire [`ISK_AXI_STRB_W-1:0] m_axi_wstrb,
    output wire                       m_axi_wlast,
    output wire                       m_axi_wvalid,
    input  wire                       m_axi_wready,
    input  wire [  `ISK_AXI_ID_W-1:0] m_axi_bid,
    input  wire [                1:0] m_axi_bresp,
    input  wire                       m_axi_bvalid,
    output wire                       m_axi_bready,

    // completion records
    input  wire                       s_cpl_valid,
    output wire                       s_cpl_ready,
    input  wire [    `ISK_RING_W-1:0] s_cpl_ring,
    input  wire [`ISK_AXI_ADDR_W-1:0] s_cpl_addr,
    input  wire [     `ISK_CPL_W-1:0] s_cpl_data,
    output wire                       m_cpl_done_valid,
    output wire [    `ISK_RING_W-1:0] m_cpl_done_ring,
    output wire                       m_cpl_done_error,
    output wire [                1:0] m_cpl_done_resp,
    output wire [`ISK_AXI_ADDR_W-1:0] m_cpl_done_addr,

    // decoded stores, queue space guaranteed by the caller
    input  wire                       s_st_valid,
    input  wire [    `ISK_SLOT_W-1:0] s_st_slot,
    input  wire [ `ISK_REG_IDX_W-1:0] s_st_srca,
    input  wire [      `ISK_NW_W-1:0] s_st_nw,
    input  wire [`ISK_AXI_ADDR_W-1:0] s_st_addr,
    input  wire [                7:0] s_st_len,
    input  wire                       s_st_le,
    output wire                       m_st_free,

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

    // write channel hand-over with the long store engine, and the master's writes in flight
    input  wire       s_hold,
    output wire       m_idle,
    input  wire       s_other_aw,
    output wire [2:0] m_writes,

    // store completion
    output wire                     m_done_valid,
    input  wire                     m_done_ready,
    output wire [  `ISK_SLOT_W-1:0] m_done_slot,
    output wire [`ISK_STATUS_W-1:0] m_done_status
);

  localparam integer QUEUE = 4;
  localparam integer IDS = 4;
  localparam [2:0] MAX_WRITES = 3'd4;
  localparam integer ADDR_HI_W = `ISK_AXI_ADDR_W - 4;
  localparam integer PAGE_W = `ISK_AXI_ADDR_W - 12;
  localparam integer LANES = `ISK_AXI_DATA_W / 8;
  localparam integer TOP_W = 9;
  localparam signed [TOP_W:0] TOP_STEP = 16;

  localparam integer LONG_ID_BIT = 2;

  localparam [1:0] JOB_IDLE = 2'd0;
  localparam [1:0] JOB_CPL = 2'd1;
  localparam [1:0] JOB_STORE = 2'd2;

  integer i;

  // store queue
  reg [`ISK_SLOT_W-1:0] q_slot_reg[0:QUEUE-1];
  reg [`ISK_REG_IDX_W-1:0] q_srca_reg[0:QUEUE-1];
  reg [`ISK_NW_W-1:0] q_nw_reg[0:QUEUE-1];
  reg [ADDR_HI_W-1:0] q_addr_reg[0:QUEUE-1];
  reg [PAGE_W-1:0] q_page_reg[0:QUEUE-1];
  reg [3:0] q_total_reg[0:QUEUE-1];
  reg [3:0] q_first_reg[0:QUEUE-1];
  reg [TOP_W-1:0] q_top_reg[0:QUEUE-1];
  reg [3:0] q_lo_reg[0:QUEUE-1];
  reg q_le_reg[0:QUEUE-1];
  reg [1:0] q_wr_ptr_reg;
  reg [1:0] q_rd_ptr_reg;
  reg [2:0] q_count_reg;

  // completion record request
  reg cpl_pend_reg;
  reg [`ISK_RING_W-1:0] cpl_ring_reg;
  reg [ADDR_HI_W-1:0] cpl_addr_reg;
  reg [`ISK_CPL_W-1:0] cpl_data_reg;

  // current job
  reg [1:0] job_reg;
  reg [`ISK_SLOT_W-1:0] job_slot_reg;
  reg [`ISK_REG_IDX_W-1:0] job_srca_reg;
  reg [`ISK_NW_W-1:0] job_nw_reg;
  reg [PAGE_W-1:0] job_page_reg;
  reg [3:0] job_total_reg;
  reg [3:0] job_first_reg;
  reg [1:0] job_bursts_reg;
  reg [1:0] job_aw_sent_reg;
  reg [3:0] job_w_idx_reg;
  reg signed [TOP_W:0] job_top_reg;
  reg [3:0] job_lo_reg;
  reg job_le_reg;
  reg [7:0] job_pos_reg;
  reg [`ISK_BEAT_IDX_W-1:0] job_rd_beat_reg;
  reg [`ISK_BEAT_IDX_W-1:0] job_last_beat_reg;
  reg job_rd_busy_reg;
  reg [1:0] job_rsp_beat_reg;
  reg job_data_reg;
  reg [`ISK_REG_W-1:0] job_value_reg;
  reg prefer_cpl_reg;
  reg run_reg;

  // AXI write state
  reg aw_valid_reg;
  reg [1:0] aw_id_reg;
  reg [ADDR_HI_W-1:0] aw_addr_reg;
  reg [7:0] aw_len_reg;
  reg w_valid_reg;
  reg [`ISK_AXI_DATA_W-1:0] w_data_reg;
  reg [`ISK_AXI_STRB_W-1:0] w_strb_reg;
  reg w_last_reg;
  reg [2:0] writes_reg;

  // write ids in flight
  reg [IDS-1:0] id_busy_reg;
  reg [1:0] id_count_reg[0:IDS-1];
  reg id_err_reg[0:IDS-1];
  reg id_cpl_reg[0:IDS-1];
  reg [`ISK_SLOT_W-1:0] id_tag_reg[0:IDS-1];
  reg [ADDR_HI_W-1:0] id_addr_reg[0:IDS-1];

  // completions
  reg cpl_done_reg;
  reg [`ISK_RING_W-1:0] cpl_done_ring_reg;
  reg cpl_done_error_reg;
  reg [1:0] cpl_done_resp_reg;
  reg [ADDR_HI_W-1:0] cpl_done_addr_reg;
  reg err_valid_reg;
  reg [`ISK_SLOT_W-1:0] err_slot_reg;
  reg [1:0] err_resp_reg;
  reg [ADDR_HI_W-1:0] err_addr_reg;
  reg done_pend_reg;
  reg [`ISK_SLOT_W-1:0] done_slot_reg;
  reg [`ISK_STATUS_W-1:0] done_status_reg;
  reg st_free_reg;

  // pick the next job when the id and burst budget allow
  wire [3:0] head_total = q_total_reg[q_rd_ptr_reg];
  wire [3:0] head_first = q_first_reg[q_rd_ptr_reg];
  wire [1:0] head_bursts = (head_total > head_first) ? 2'd2 : 2'd1;
  wire can_cpl = cpl_pend_reg && (writes_reg < MAX_WRITES);
  wire can_store = (q_count_reg != 0) && ({1'b0, writes_reg} + {2'b00, head_bursts} <= {1'b0, MAX_WRITES});
  wire job_idle = (job_reg == JOB_IDLE);
  wire pick_cpl = job_idle && !s_hold && can_cpl && (prefer_cpl_reg || !can_store);
  wire pick_store = job_idle && !s_hold && can_store && !pick_cpl;

  reg [1:0] free_id;
  always @(*) begin
    free_id = 2'd0;
    for (i = IDS - 1; i >= 0; i = i - 1) begin
      if (!id_busy_reg[i]) free_id = i[1:0];
    end
  end

  wire aw_hs = aw_valid_reg && m_axi_awready;
  wire w_hs = w_valid_reg && m_axi_wready;
  wire b_hs = m_axi_bvalid && m_axi_bready && !m_axi_bid[LONG_ID_BIT];
  wire b_other_hs = m_axi_bvalid && m_axi_bready && m_axi_bid[LONG_ID_BIT];
  wire [1:0] b_id = m_axi_bid[1:0];
  wire b_final = (id_count_reg[b_id] == 2'd1);
  wire [1:0] aw_sent_next = job_aw_sent_reg + (aw_hs ? 2'd1 : 2'd0);

  // queue decoded stores
  always @(posedge clk) begin
    if (!rst_n) begin
      q_wr_ptr_reg <= 0;
      q_rd_ptr_reg <= 0;
      q_count_reg  <= 0;
    end else begin
      if (s_st_valid) q_wr_ptr_reg <= q_wr_ptr_reg + 1'b1;
      if (pick_store) q_rd_ptr_reg <= q_rd_ptr_reg + 1'b1;
      q_count_reg <= q_count_reg + (s_st_valid ? 3'd1 : 3'd0) - (pick_store ? 3'd1 : 3'd0);
    end
  end

  // size the store: beats in all, beats before the 4 KB page end, first top byte
  wire [TOP_W-1:0] st_top = {1'b0, s_st_len} - 1'b1 + {{(TOP_W - 4) {1'b0}}, s_st_addr[3:0]};
  wire [3:0] st_total = st_top[7:4] + 1'b1;
  wire [8:0] st_to_page = 9'd256 - {1'b0, s_st_addr[11:4]};
  wire [3:0] st_first = ({5'd0, st_total} > st_to_page) ? st_to_page[3:0] : st_total;

  always @(posedge clk) begin
    if (s_st_valid) begin
      q_slot_reg[q_wr_ptr_reg] <= s_st_slot;
      q_srca_reg[q_wr_ptr_reg] <= s_st_srca;
      q_nw_reg[q_wr_ptr_reg] <= s_st_nw;
      q_addr_reg[q_wr_ptr_reg] <= s_st_addr[`ISK_AXI_ADDR_W-1:4];
      q_page_reg[q_wr_ptr_reg] <= s_st_addr[`ISK_AXI_ADDR_W-1:12] + 1'b1;
      q_total_reg[q_wr_ptr_reg] <= st_total;
      q_first_reg[q_wr_ptr_reg] <= st_first;
      q_top_reg[q_wr_ptr_reg] <= st_top;
      q_lo_reg[q_wr_ptr_reg] <= s_st_addr[3:0];
      q_le_reg[q_wr_ptr_reg] <= s_st_le;
    end
  end

  // hold one completion record
  assign s_cpl_ready = run_reg && !cpl_pend_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cpl_pend_reg <= 1'b0;
      cpl_ring_reg <= 0;
    end else begin
      if (pick_cpl) cpl_pend_reg <= 1'b0;
      if (s_cpl_valid && s_cpl_ready) begin
        cpl_pend_reg <= 1'b1;
        cpl_ring_reg <= s_cpl_ring;
      end
    end
  end

  always @(posedge clk) begin
    if (s_cpl_valid && s_cpl_ready) begin
      cpl_addr_reg <= s_cpl_addr[`ISK_AXI_ADDR_W-1:4];
      cpl_data_reg <= s_cpl_data;
    end
  end

  // read the store's register
  wire rd_hs = m_rd_valid && m_rd_ready;
  wire rd_final = (job_rd_beat_reg == job_last_beat_reg);
  wire [`ISK_NW_W-1:0] head_nw = q_nw_reg[q_rd_ptr_reg];
  wire [`ISK_NW_W-1:0] head_nw_up = ((head_nw == 0) ? 4'd1 : head_nw) + 4'd3;

  // mask the words from nw up
  reg [`ISK_BEAT_W-1:0] rsp_masked;
  always @(*) begin
    for (i = 0; i < `ISK_BEAT_WORDS; i = i + 1) begin
      rsp_masked[`ISK_WORD_W*i+:`ISK_WORD_W] =
          ({2'b00, job_rsp_beat_reg, 2'b00} + i[5:0] < {2'b00, job_nw_reg}) ?
          m_rd_rsp_data[`ISK_WORD_W*i+:`ISK_WORD_W] : {`ISK_WORD_W{1'b0}};
    end
  end

  // build the next W beat from the value
  wire w_first = (job_w_idx_reg == 0);
  wire w_second_burst = (job_w_idx_reg >= job_first_reg);
  wire w_aw_ok = w_second_burst ? (job_aw_sent_reg == 2'd2) : (job_aw_sent_reg != 2'd0);
  wire w_more = (job_w_idx_reg != job_total_reg);
  wire w_room = !w_valid_reg || m_axi_wready;
  wire w_load = (job_reg != JOB_IDLE) && job_data_reg && w_more && w_aw_ok && w_room;
  wire w_last_beat = (job_w_idx_reg + 1'b1 == job_first_reg) ||
      (job_w_idx_reg + 1'b1 == job_total_reg);

  reg [LANES-1:0] st_strb;
  always @(*) begin
    for (i = 0; i < LANES; i = i + 1) begin
      st_strb[i] = (job_top_reg >= $signed({6'd0, i[3:0]})) && (!w_first || (job_lo_reg <= i[3:0]));
    end
  end

  // Shift the value by the beat's top byte in big-endian order and by 15 - lo + 16 w bytes in
  // little-endian order (w the beat's index), then reverse only a big-endian beat
  wire [7:0] st_shift = job_le_reg ? job_pos_reg : job_top_reg[7:0];
  wire [`ISK_REG_W+8*(LANES-1)-1:0] st_wide =
      {job_value_reg, {(8 * (LANES - 1)) {1'b0}}} >> {st_shift, 3'b000};
  reg [`ISK_AXI_DATA_W-1:0] st_data;
  always @(*) begin
    for (i = 0; i < LANES; i = i + 1) begin
      if (!st_strb[i]) st_data[8*i+:8] = 8'h00;
      else if (job_le_reg) st_data[8*i+:8] = st_wide[8*i+:8];
      else st_data[8*i+:8] = st_wide[8*(LANES-1-i)+:8];
    end
  end

  // run the current job
  always @(posedge clk) begin
    if (!rst_n) begin
      job_reg <= JOB_IDLE;
      job_slot_reg <= 0;
      job_srca_reg <= 0;
      job_nw_reg <= 0;
      job_page_reg <= 0;
      job_total_reg <= 0;
      job_first_reg <= 0;
      job_bursts_reg <= 0;
      job_aw_sent_reg <= 0;
      job_w_idx_reg <= 0;
      job_top_reg <= 0;
      job_lo_reg <= 0;
      job_le_reg <= 1'b0;
      job_pos_reg <= 0;
      job_rd_beat_reg <= 0;
      job_last_beat_reg <= 0;
      job_rd_busy_reg <= 1'b0;
      job_rsp_beat_reg <= 0;
      job_data_reg <= 1'b0;
      prefer_cpl_reg <= 1'b0;
      run_reg <= 1'b0;
      aw_valid_reg <= 1'b0;
      aw_id_reg <= 0;
      aw_addr_reg <= 0;
      aw_len_reg <= 0;
      w_valid_reg <= 1'b0;
      w_strb_reg <= 0;
      w_last_reg <= 1'b0;
      st_free_reg <= 1'b0;
    end else begin
      run_reg <= 1'b1;
      st_free_reg <= pick_store;

      if (pick_cpl) begin
        job_reg <= JOB_CPL;
        job_total_reg <= 4'd1;
        job_first_reg <= 4'd1;
        job_bursts_reg <= 2'd1;
        job_aw_sent_reg <= 0;
        job_w_idx_reg <= 0;
        job_data_reg <= 1'b1;
        job_rd_busy_reg <= 1'b0;
        prefer_cpl_reg <= 1'b0;
        aw_valid_reg <= 1'b1;
        aw_id_reg <= free_id;
        aw_addr_reg <= cpl_addr_reg;
        aw_len_reg <= 8'd0;
      end

      if (pick_store) begin
        job_reg <= JOB_STORE;
        job_slot_reg <= q_slot_reg[q_rd_ptr_reg];
        job_srca_reg <= q_srca_reg[q_rd_ptr_reg];
        job_nw_reg <= q_nw_reg[q_rd_ptr_reg];
        job_page_reg <= q_page_reg[q_rd_ptr_reg];
        job_total_reg <= head_total;
        job_first_reg <= head_first;
        job_bursts_reg <= head_bursts;
        job_aw_sent_reg <= 0;
        job_w_idx_reg <= 0;
        job_top_reg <= {1'b0, q_top_reg[q_rd_ptr_reg]};
        job_lo_reg <= q_lo_reg[q_rd_ptr_reg];
        job_le_reg <= q_le_reg[q_rd_ptr_reg];
        job_pos_reg <= {4'd0, 4'd15 - q_lo_reg[q_rd_ptr_reg]};
        job_rd_beat_reg <= 0;
        job_last_beat_reg <= head_nw_up[3:2] - 1'b1;
        job_rd_busy_reg <= 1'b1;
        job_rsp_beat_reg <= 0;
        job_data_reg <= 1'b0;
        prefer_cpl_reg <= 1'b1;
        aw_valid_reg <= 1'b1;
        aw_id_reg <= free_id;
        aw_addr_reg <= q_addr_reg[q_rd_ptr_reg];
        aw_len_reg <= {4'd0, head_first} - 1'b1;
      end

      // Restart the turn of stores and records while neither waits
      if (!cpl_pend_reg && q_count_reg == 0) prefer_cpl_reg <= 1'b0;

      // issue the second burst at the page start
      if (!job_idle && aw_hs) begin
        job_aw_sent_reg <= aw_sent_next;
        if (aw_sent_next == job_bursts_reg) begin
          aw_valid_reg <= 1'b0;
        end else begin
          aw_addr_reg <= {job_page_reg, 8'h00};
          aw_len_reg  <= {4'd0, job_total_reg - job_first_reg} - 1'b1;
        end
      end

      if (rd_hs) begin
        job_rd_beat_reg <= job_rd_beat_reg + 1'b1;
        if (rd_final) job_rd_busy_reg <= 1'b0;
      end

      if (m_rd_rsp_valid && (job_reg == JOB_STORE)) begin
        job_rsp_beat_reg <= job_rsp_beat_reg + 1'b1;
        if (job_rsp_beat_reg[1:0] == job_last_beat_reg) job_data_reg <= 1'b1;
      end

      if (w_hs) w_valid_reg <= 1'b0;
      if (w_load) begin
        w_valid_reg <= 1'b1;
        w_strb_reg <= (job_reg == JOB_CPL) ? {LANES{1'b1}} : st_strb;
        w_last_reg <= w_last_beat;
        job_w_idx_reg <= job_w_idx_reg + 1'b1;
        job_top_reg <= job_top_reg - TOP_STEP;
        job_pos_reg <= job_pos_reg + TOP_STEP[7:0];
        if (job_w_idx_reg + 1'b1 == job_total_reg) job_reg <= JOB_IDLE;
      end
    end
  end

  always @(posedge clk) begin
    if (m_rd_rsp_valid) begin
      case (job_rsp_beat_reg)
        2'd0: job_value_reg[0+:`ISK_BEAT_W] <= rsp_masked;
        2'd1: job_value_reg[`ISK_BEAT_W+:`ISK_BEAT_W] <= rsp_masked;
        default:
        job_value_reg[`ISK_REG_W-1:2*`ISK_BEAT_W] <= rsp_masked[`ISK_REG_W-2*`ISK_BEAT_W-1:0];
      endcase
    end
    if (pick_store) job_value_reg <= {`ISK_REG_W{1'b0}};
    if (pick_cpl) job_value_reg[`ISK_CPL_W-1:0] <= cpl_data_reg;
    if (w_load) w_data_reg <= (job_reg == JOB_CPL) ? job_value_reg[`ISK_CPL_W-1:0] : st_data;
  end

  assign m_rd_valid = job_rd_busy_reg;
  assign m_rd_slot = job_slot_reg;
  assign m_rd_reg = job_srca_reg;
  assign m_rd_beat = job_rd_beat_reg;
  assign m_rd_final = rd_final;

  assign m_axi_awvalid = aw_valid_reg & rst_n;
  assign m_axi_awid = {2'b00, aw_id_reg};
  assign m_axi_awaddr = {aw_addr_reg, 4'b0000};
  assign m_axi_awlen = aw_len_reg;
  assign m_axi_wvalid = w_valid_reg & rst_n;
  assign m_axi_wdata = w_data_reg;
  assign m_axi_wstrb = w_strb_reg;
  assign m_axi_wlast = w_last_reg;
  assign m_axi_bready = run_reg && !done_pend_reg && rst_n;

  // count the bursts of both engines and retire write ids on B
  always @(posedge clk) begin
    if (!rst_n) begin
      writes_reg <= 0;
      id_busy_reg <= 0;
      cpl_done_reg <= 1'b0;
      cpl_done_ring_reg <= 0;
      cpl_done_error_reg <= 1'b0;
      done_pend_reg <= 1'b0;
      done_slot_reg <= 0;
      done_status_reg <= 0;
      for (i = 0; i < IDS; i = i + 1) begin
        id_count_reg[i] <= 0;
        id_err_reg[i]   <= 1'b0;
        id_cpl_reg[i]   <= 1'b0;
        id_tag_reg[i]   <= 0;
      end
    end else begin
      cpl_done_reg <= 1'b0;
      if (m_done_ready) done_pend_reg <= 1'b0;
      writes_reg <= writes_reg + (pick_cpl ? 3'd1 : 3'd0) +
          (s_other_aw ? 3'd1 : 3'd0) - (b_other_hs ? 3'd1 : 3'd0) +
          (pick_store ? {1'b0, head_bursts} : 3'd0) - (b_hs ? 3'd1 : 3'd0);

      if (b_hs) begin
        id_count_reg[b_id] <= id_count_reg[b_id] - 1'b1;
        id_err_reg[b_id]   <= id_err_reg[b_id] || m_axi_bresp[1];
        if (b_final) begin
          id_busy_reg[b_id] <= 1'b0;
          if (id_cpl_reg[b_id]) begin
            cpl_done_reg <= 1'b1;
            cpl_done_ring_reg <= id_tag_reg[b_id][`ISK_RING_W-1:0];
            cpl_done_error_reg <= id_err_reg[b_id] || m_axi_bresp[1];
          end else begin
            done_pend_reg <= 1'b1;
            done_slot_reg <= id_tag_reg[b_id];
            done_status_reg <= (id_err_reg[b_id] || m_axi_bresp[1]) ? `ISK_ST_BUS_ERROR : `ISK_ST_OK;
          end
        end
      end

      if (pick_cpl || pick_store) begin
        id_busy_reg[free_id] <= 1'b1;
        id_count_reg[free_id] <= pick_cpl ? 2'd1 : head_bursts;
        id_err_reg[free_id] <= 1'b0;
        id_cpl_reg[free_id] <= pick_cpl;
        id_tag_reg[free_id] <= pick_cpl ? {{(`ISK_SLOT_W - `ISK_RING_W) {1'b0}}, cpl_ring_reg} : q_slot_reg[q_rd_ptr_reg];
      end
    end
  end

  // track the burst each response answers, a store's second burst starting at the next page
  always @(posedge clk) begin
    if (pick_cpl) begin
      id_addr_reg[free_id] <= cpl_addr_reg;
    end else if (pick_store) begin
      id_addr_reg[free_id] <= q_addr_reg[q_rd_ptr_reg];
    end
    if (b_hs && !b_final) begin
      id_addr_reg[b_id] <= {id_addr_reg[b_id][ADDR_HI_W-1:8] + 1'b1, 8'h00};
    end
  end

  // report failing bursts and the response of each record write
  always @(posedge clk) begin
    if (!rst_n) begin
      cpl_done_resp_reg <= 2'b00;
      cpl_done_addr_reg <= 0;
      err_valid_reg <= 1'b0;
      err_slot_reg <= 0;
      err_resp_reg <= 2'b00;
      err_addr_reg <= 0;
    end else begin
      err_valid_reg <= b_hs && m_axi_bresp[1] && !id_cpl_reg[b_id];
      if (b_hs) begin
        cpl_done_resp_reg <= m_axi_bresp;
        cpl_done_addr_reg <= id_addr_reg[b_id];
        err_slot_reg <= id_tag_reg[b_id];
        err_resp_reg <= m_axi_bresp;
        err_addr_reg <= id_addr_reg[b_id];
      end
    end
  end

  assign m_cpl_done_resp = cpl_done_resp_reg;
  assign m_cpl_done_addr = {cpl_done_addr_reg, 4'b0000};
  assign m_err_valid = err_valid_reg;
  assign m_err_slot = err_slot_reg;
  assign m_err_resp = err_resp_reg;
  assign m_err_addr = {err_addr_reg, 4'b0000};

  assign m_cpl_done_valid = cpl_done_reg;
  assign m_cpl_done_ring = cpl_done_ring_reg;
  assign m_cpl_done_error = cpl_done_error_reg;

  assign m_st_free = st_free_reg;
  assign m_idle = job_idle && !aw_valid_reg && !w_valid_reg;
  assign m_writes = writes_reg;

  assign m_done_valid = done_pend_reg;
  assign m_done_slot = done_slot_reg;
  assign m_done_status = done_status_reg;

  // tie off bits that carry no information here
  wire unused_bits = &{1'b0, m_axi_bid[`ISK_AXI_ID_W-1:3], s_cpl_addr[3:0], head_nw_up[1:0]};

endmodule
