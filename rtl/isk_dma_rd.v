// DMA read engine
`include "isk_defs.vh"

module isk_dma_rd (
    input wire clk,
    input wire rst_n,

    // AXI4 read channels
    output wire [  `ISK_AXI_ID_W-1:0] m_axi_arid,
    output wire [`ISK_AXI_ADDR_W-1:0] m_axi_araddr,
    output wire [                7:0] m_axi_arlen,
    output wire                       m_axi_arvalid,
    input  wire                       m_axi_arready,
    input  wire [  `ISK_AXI_ID_W-1:0] m_axi_rid,
    input  wire [`ISK_AXI_DATA_W-1:0] m_axi_rdata,
    input  wire [                1:0] m_axi_rresp,
    input  wire                       m_axi_rlast,
    input  wire                       m_axi_rvalid,
    output wire                       m_axi_rready,

    // descriptor fetch
    input  wire                       s_fetch_valid,
    output wire                       s_fetch_ready,
    input  wire [    `ISK_SLOT_W-1:0] s_fetch_slot,
    input  wire [`ISK_AXI_ADDR_W-1:0] s_fetch_addr,
    output wire                       m_desc_wr_valid,
    output wire [    `ISK_SLOT_W-1:0] m_desc_wr_slot,
    output wire [                1:0] m_desc_wr_beat,
    output wire [`ISK_AXI_DATA_W-1:0] m_desc_wr_data,
    output wire                       m_desc_done_valid,
    output wire [    `ISK_SLOT_W-1:0] m_desc_done_slot,
    output wire                       m_desc_done_error,

    // decoded loads, one free context guaranteed by the caller
    input  wire                       s_ld_valid,
    input  wire [    `ISK_SLOT_W-1:0] s_ld_slot,
    input  wire [ `ISK_REG_IDX_W-1:0] s_ld_dst,
    input  wire [                1:0] s_ld_kind,
    input  wire [      `ISK_NW_W-1:0] s_ld_nw,
    input  wire [`ISK_AXI_ADDR_W-1:0] s_ld_addr,
    input  wire [`ISK_DESC_LEN_W-1:0] s_ld_len,
    input  wire [  `ISK_STATUS_W-1:0] s_ld_status,
    input  wire [`ISK_DESC_LEN_W-1:0] s_ld_dig_len,
    input  wire                       s_ld_le,
    output wire                       m_ld_free,

    // long load bursts and their beats
    input  wire                       s_long_ar_valid,
    output wire                       s_long_ar_grant,
    input  wire [`ISK_AXI_ADDR_W-5:0] s_long_ar_addr,
    input  wire [                4:0] s_long_ar_beats,
    output wire                       m_long_r_valid,
    output wire [`ISK_AXI_DATA_W-1:0] m_long_r_data,
    output wire [                1:0] m_long_r_resp,
    output wire                       m_long_r_last,

    // operand memory write port
    output wire                       m_wr_valid,
    input  wire                       m_wr_ready,
    output wire [    `ISK_SLOT_W-1:0] m_wr_slot,
    output wire [ `ISK_REG_IDX_W-1:0] m_wr_reg,
    output wire [`ISK_BEAT_IDX_W-1:0] m_wr_beat,
    output wire [    `ISK_BEAT_W-1:0] m_wr_data,
    output wire                       m_wr_final,

    // digest length
    output wire                       m_dig_valid,
    output wire [    `ISK_SLOT_W-1:0] m_dig_slot,
    output wire [`ISK_DESC_LEN_W-1:0] m_dig_len,

    // failing read beats, with the start address of their burst
    output wire                       m_err_valid,
    output wire [    `ISK_SLOT_W-1:0] m_err_slot,
    output wire [                1:0] m_err_resp,
    output wire [`ISK_AXI_ADDR_W-1:0] m_err_addr,

    // load completion
    output wire                     m_done_valid,
    input  wire                     m_done_ready,
    output wire [  `ISK_SLOT_W-1:0] m_done_slot,
    output wire [`ISK_STATUS_W-1:0] m_done_status
);

  localparam integer LD_CTXS = 4;
  localparam integer REQS = LD_CTXS + 2;
  localparam integer REQ_FETCH = LD_CTXS;
  localparam integer REQ_LONG = LD_CTXS + 1;
  localparam [3:0] MAX_READS = 4'd8;
  localparam integer MAX_BURST = 16;
  localparam integer BEATS_W = 13;
  localparam integer TOP_W = 18;
  localparam integer RTOP_W = 19;
  localparam integer BYTES = `ISK_REG_W / 8;
  localparam integer LANES = `ISK_AXI_DATA_W / 8;
  localparam integer SHIFT_W = 7;
  localparam integer LAND_MAX = BYTES + LANES - 2;
  localparam integer WIDE_W = `ISK_AXI_DATA_W + 8 * (LAND_MAX + 1);
  localparam signed [RTOP_W-1:0] LAND_TOP = LAND_MAX[RTOP_W-1:0];
  localparam signed [RTOP_W-1:0] TOP_STEP = LANES[RTOP_W-1:0];
  localparam integer ADDR_HI_W = `ISK_AXI_ADDR_W - 4;
  localparam integer FETCH_ID_BIT = 3;
  localparam integer LONG_ID_BIT = 2;

  localparam [1:0] CTX_FREE = 2'd0;
  localparam [1:0] CTX_BUSY = 2'd1;
  localparam [1:0] CTX_DONE = 2'd2;

  integer i;

  // lane mask of a beat: lanes at or below top, and from lo on in the first beat
  function [LANES-1:0] lane_mask;
    input signed [RTOP_W-1:0] top;
    input first;
    input [3:0] lo;
    integer l;
    begin
      for (l = 0; l < LANES; l = l + 1) begin
        lane_mask[l] = (top >= $signed({{(RTOP_W - 5) {1'b0}}, l[4:0]})) &&
            (!first || (lo <= l[3:0]));
      end
    end
  endfunction

  // round-robin pick after the previous grant
  function [REQS-1:0] rr_pick;
    input [REQS-1:0] req;
    input [REQS-1:0] last;
    reg [REQS-1:0] above;
    reg [REQS-1:0] masked;
    reg found;
    integer k;
    begin
      above[0] = 1'b0;
      for (k = 1; k < REQS; k = k + 1) begin
        above[k] = above[k-1] | last[k-1];
      end
      masked = req & above;
      if (masked == 0) masked = req;
      rr_pick = 0;
      found   = 1'b0;
      for (k = 0; k < REQS; k = k + 1) begin
        if (masked[k] && !found) begin
          rr_pick[k] = 1'b1;
          found = 1'b1;
        end
      end
    end
  endfunction

  // load contexts
  reg [1:0] ctx_state_reg[0:LD_CTXS-1];
  reg [`ISK_SLOT_W-1:0] ctx_slot_reg[0:LD_CTXS-1];
  reg [`ISK_REG_IDX_W-1:0] ctx_dst_reg[0:LD_CTXS-1];
  reg [1:0] ctx_kind_reg[0:LD_CTXS-1];
  reg [`ISK_NW_W-1:0] ctx_nw_reg[0:LD_CTXS-1];
  reg [ADDR_HI_W-1:0] ctx_addr_reg[0:LD_CTXS-1];
  reg [BEATS_W-1:0] ctx_ar_left_reg[0:LD_CTXS-1];
  reg [4:0] ctx_ar_len_reg[0:LD_CTXS-1];
  reg ctx_ar_fresh_reg[0:LD_CTXS-1];
  reg [BEATS_W-1:0] ctx_rx_left_reg[0:LD_CTXS-1];
  reg signed [RTOP_W-1:0] ctx_top_reg[0:LD_CTXS-1];
  reg signed [RTOP_W-1:0] ctx_rtop_reg[0:LD_CTXS-1];
  reg signed [RTOP_W-1:0] ctx_pos_reg[0:LD_CTXS-1];
  reg ctx_le_reg[0:LD_CTXS-1];
  reg ctx_first_reg[0:LD_CTXS-1];
  reg [3:0] ctx_lo_reg[0:LD_CTXS-1];
  reg ctx_err_reg[0:LD_CTXS-1];
  reg ctx_range_reg[0:LD_CTXS-1];
  reg [`ISK_STATUS_W-1:0] ctx_status_reg[0:LD_CTXS-1];
  reg [`ISK_DESC_LEN_W-1:0] ctx_dig_len_reg[0:LD_CTXS-1];
  reg [`ISK_REG_W-1:0] ctx_acc_reg[0:LD_CTXS-1];
  reg [ADDR_HI_W-1:0] ctx_rx_addr_reg[0:LD_CTXS-1];
  reg [ADDR_HI_W-1:0] ctx_rx_burst_reg[0:LD_CTXS-1];
  reg ctx_rx_new_reg[0:LD_CTXS-1];

  // descriptor fetch requests and beats
  wire fetch_req_valid;
  wire [1:0] fetch_req_id;
  wire [ADDR_HI_W-1:0] fetch_req_addr;
  wire [`ISK_SLOT_W-1:0] fetch_beat_slot;
  wire [ADDR_HI_W-1:0] fetch_beat_addr;

  // AR channel
  reg ar_valid_reg;
  reg [`ISK_AXI_ID_W-1:0] ar_id_reg;
  reg [ADDR_HI_W-1:0] ar_addr_reg;
  reg [7:0] ar_len_reg;
  reg [3:0] reads_reg;
  reg [REQS-1:0] ar_last_reg;

  // R pipeline
  reg rready_reg;
  reg r0_valid_reg;
  reg [`ISK_AXI_ID_W-1:0] r0_id_reg;
  reg [`ISK_AXI_DATA_W-1:0] r0_data_reg;
  reg r0_err_reg;
  reg [1:0] r0_resp_reg;
  reg r0_last_reg;
  reg r1_valid_reg;
  reg [1:0] r1_ctx_reg;
  reg [`ISK_AXI_DATA_W-1:0] r1_beat_reg;
  reg [SHIFT_W-1:0] r1_shift_reg;
  reg r1_land_reg;
  reg r1_final_reg;

  // pick a context for a new load
  reg [1:0] free_ctx;
  always @(*) begin
    free_ctx = 2'd0;
    for (i = LD_CTXS - 1; i >= 0; i = i - 1) begin
      if (ctx_state_reg[i] == CTX_FREE) free_ctx = i[1:0];
    end
  end

  // size a new load
  wire [TOP_W-1:0] ld_top = {{(TOP_W - `ISK_DESC_LEN_W) {1'b0}}, s_ld_len} - 1'b1 +
      {{(TOP_W - 4) {1'b0}}, s_ld_addr[3:0]};
  wire [8:0] ld_limit = (s_ld_kind == `ISK_LD_KIND_RAW) ? BYTES[8:0] :
      (s_ld_kind == `ISK_LD_KIND_DIGEST) ? 9'h1ff : {2'b00, s_ld_nw, 3'b000};
  wire ld_empty = (s_ld_len == 0) || (s_ld_status != `ISK_ST_OK);
  wire [BEATS_W-1:0] ld_beats = ld_top[TOP_W-2:4] + 1'b1;

  // A little-endian beat starts at byte 15 - lo of the wide shift and steps up by 16, and its
  // lanes from limit + lo on, minus 16 per beat, lie above the width
  wire signed [RTOP_W-1:0] ld_le_pos = {{(RTOP_W - 4) {1'b0}}, 4'd15 - s_ld_addr[3:0]};
  wire signed [RTOP_W-1:0] ld_le_rtop = {{(RTOP_W - 9) {1'b0}}, ld_limit} +
      {{(RTOP_W - 4) {1'b0}}, s_ld_addr[3:0]} - 1'b1;

  // cap a burst at 16 beats and at the 4 KB page end
  reg [8:0] burst_cap[0:LD_CTXS-1];
  always @(*) begin
    for (i = 0; i < LD_CTXS; i = i + 1) begin
      if (ctx_addr_reg[i][7:4] == 4'hf) burst_cap[i] = 9'd16 - {5'd0, ctx_addr_reg[i][3:0]};
      else burst_cap[i] = MAX_BURST[8:0];
    end
  end

  // arbitrate AR between fetches and load contexts
  reg [REQS-1:0] ar_req;
  always @(*) begin
    for (i = 0; i < LD_CTXS; i = i + 1) begin
      ar_req[i] = (ctx_state_reg[i] == CTX_BUSY) && (ctx_ar_left_reg[i] != 0) && ctx_ar_fresh_reg[i];
    end
    ar_req[REQ_FETCH] = fetch_req_valid;
    ar_req[REQ_LONG]  = s_long_ar_valid;
  end

  wire r_hs = m_axi_rvalid && rready_reg;
  wire r_last_hs = r_hs && m_axi_rlast;
  wire ar_hs = ar_valid_reg && m_axi_arready;
  wire ar_free = !ar_valid_reg || m_axi_arready;
  wire ar_room = (reads_reg < MAX_READS);
  wire ar_load = ar_free && ar_room && (ar_req != 0);
  wire [REQS-1:0] ar_grant = ar_load ? rr_pick(ar_req, ar_last_reg) : {REQS{1'b0}};

  reg [1:0] ar_ctx;
  always @(*) begin
    ar_ctx = 2'd0;
    for (i = 0; i < LD_CTXS; i = i + 1) begin
      if (ar_grant[i]) ar_ctx = i[1:0];
    end
  end

  wire ar_ctx_load = ar_load && !ar_grant[REQ_FETCH] && !ar_grant[REQ_LONG];

  assign s_long_ar_grant = ar_grant[REQ_LONG];

  // issue AR
  always @(posedge clk) begin
    if (!rst_n) begin
      ar_valid_reg <= 1'b0;
      ar_id_reg <= 0;
      ar_addr_reg <= 0;
      ar_len_reg <= 0;
      ar_last_reg <= 0;
      reads_reg <= 0;
    end else begin
      if (ar_load) begin
        ar_valid_reg <= 1'b1;
        ar_last_reg  <= ar_grant;
        if (ar_grant[REQ_FETCH]) begin
          ar_id_reg   <= {1'b1, 1'b0, fetch_req_id};
          ar_addr_reg <= fetch_req_addr;
          ar_len_reg  <= `ISK_DESC_BEATS - 1;
        end else if (ar_grant[REQ_LONG]) begin
          ar_id_reg   <= {2'b01, 2'b00};
          ar_addr_reg <= s_long_ar_addr;
          ar_len_reg  <= {3'b000, s_long_ar_beats} - 1'b1;
        end else begin
          ar_id_reg   <= {2'b00, ar_ctx};
          ar_addr_reg <= ctx_addr_reg[ar_ctx];
          ar_len_reg  <= {3'b000, ctx_ar_len_reg[ar_ctx]} - 1'b1;
        end
      end else if (ar_hs) begin
        ar_valid_reg <= 1'b0;
      end
      reads_reg <= reads_reg + (ar_load ? 4'd1 : 4'd0) - (r_last_hs ? 4'd1 : 4'd0);

      // Restart the round-robin order whenever nothing requests, so that the reads of a job that
      // runs alone meet the same order whatever ran before
      if (ar_req == {REQS{1'b0}}) ar_last_reg <= {REQS{1'b0}};
    end
  end

  assign m_axi_arvalid = ar_valid_reg & rst_n;
  assign m_axi_arid = ar_id_reg;
  assign m_axi_araddr = {ar_addr_reg, 4'b0000};
  assign m_axi_arlen = ar_len_reg;
  assign m_axi_rready = rready_reg & rst_n;

  // capture R beats
  always @(posedge clk) begin
    if (!rst_n) begin
      rready_reg <= 1'b0;
      r0_valid_reg <= 1'b0;
      r0_id_reg <= 0;
      r0_err_reg <= 1'b0;
      r0_resp_reg <= 2'b00;
      r0_last_reg <= 1'b0;
    end else begin
      rready_reg <= 1'b1;
      r0_valid_reg <= r_hs;
      r0_id_reg <= m_axi_rid;
      r0_err_reg <= m_axi_rresp[1];
      r0_resp_reg <= m_axi_rresp;
      r0_last_reg <= m_axi_rlast;
    end
  end

  always @(posedge clk) begin
    r0_data_reg <= m_axi_rdata;
  end

  // mask, reverse and range-check the beat of a load
  wire r0_fetch = r0_id_reg[FETCH_ID_BIT];
  wire r0_long = !r0_fetch && r0_id_reg[LONG_ID_BIT];
  wire r0_load = r0_valid_reg && !r0_fetch && !r0_long;

  assign m_long_r_valid = r0_valid_reg && r0_long;
  assign m_long_r_data  = r0_data_reg;
  assign m_long_r_resp  = r0_resp_reg;
  assign m_long_r_last  = r0_last_reg;
  wire [1:0] r0_ctx = r0_id_reg[1:0];
  wire signed [RTOP_W-1:0] r0_top = ctx_top_reg[r0_ctx];
  wire signed [RTOP_W-1:0] r0_rtop = ctx_rtop_reg[r0_ctx];
  wire r0_le = ctx_le_reg[r0_ctx];
  wire signed [RTOP_W-1:0] r0_pos = r0_le ? ctx_pos_reg[r0_ctx] : r0_top;
  wire [LANES-1:0] r0_mask = lane_mask(r0_top, ctx_first_reg[r0_ctx], ctx_lo_reg[r0_ctx]);
  wire [LANES-1:0] r0_below = lane_mask(r0_rtop, 1'b0, 4'd0);

  // Lanes at or below rtop lie above the width of a big-endian string, and lanes above it lie
  // above the width of a little-endian one
  wire [LANES-1:0] r0_high = r0_le ? ~r0_below : r0_below;

  // Keep a little-endian beat in lane order and reverse a big-endian one
  reg [`ISK_AXI_DATA_W-1:0] r0_fwd;
  reg [`ISK_AXI_DATA_W-1:0] r0_rev;
  reg r0_range;
  always @(*) begin
    r0_range = 1'b0;
    for (i = 0; i < LANES; i = i + 1) begin
      r0_fwd[8*i+:8] = r0_mask[i] ? r0_data_reg[8*i+:8] : 8'h00;
      r0_rev[8*(LANES-1-i)+:8] = r0_mask[i] ? r0_data_reg[8*i+:8] : 8'h00;
      if (r0_mask[i] && r0_high[i] && (r0_data_reg[8*i+:8] != 8'h00)) r0_range = 1'b1;
    end
  end

  wire [`ISK_AXI_DATA_W-1:0] r0_beat = r0_le ? r0_fwd : r0_rev;

  wire r0_land = (r0_pos <= LAND_TOP);

  always @(posedge clk) begin
    if (!rst_n) begin
      r1_valid_reg <= 1'b0;
      r1_ctx_reg   <= 0;
      r1_shift_reg <= 0;
      r1_land_reg  <= 1'b0;
      r1_final_reg <= 1'b0;
    end else begin
      r1_valid_reg <= r0_load;
      r1_ctx_reg   <= r0_ctx;
      r1_shift_reg <= r0_pos[SHIFT_W-1:0];
      r1_land_reg  <= r0_land;
      r1_final_reg <= (ctx_rx_left_reg[r0_ctx] == 1);
    end
  end

  always @(posedge clk) begin
    r1_beat_reg <= r0_beat;
  end

  // place the beat under the accumulator
  wire [WIDE_W-1:0] r1_wide = {{(8 * (LAND_MAX + 1)) {1'b0}}, r1_beat_reg} << {r1_shift_reg, 3'b000};
  wire [`ISK_REG_W-1:0] r1_part = r1_land_reg ? r1_wide[8*(LANES-1)+:`ISK_REG_W] : {`ISK_REG_W{1'b0}};

  // descriptor fetches
  wire [1:0] r0_fetch_id = r0_id_reg[1:0];

  isk_dma_fetch u_fetch (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_fetch_valid    (s_fetch_valid),
      .s_fetch_ready    (s_fetch_ready),
      .s_fetch_slot     (s_fetch_slot),
      .s_fetch_addr     (s_fetch_addr),
      .s_open           (rready_reg),
      .m_req_valid      (fetch_req_valid),
      .s_req_grant      (ar_grant[REQ_FETCH]),
      .m_req_id         (fetch_req_id),
      .m_req_addr       (fetch_req_addr),
      .s_beat_valid     (r0_valid_reg && r0_fetch),
      .s_beat_id        (r0_fetch_id),
      .s_beat_data      (r0_data_reg),
      .s_beat_err       (r0_err_reg),
      .m_beat_slot      (fetch_beat_slot),
      .m_beat_addr      (fetch_beat_addr),
      .m_desc_wr_valid  (m_desc_wr_valid),
      .m_desc_wr_slot   (m_desc_wr_slot),
      .m_desc_wr_beat   (m_desc_wr_beat),
      .m_desc_wr_data   (m_desc_wr_data),
      .m_desc_done_valid(m_desc_done_valid),
      .m_desc_done_slot (m_desc_done_slot),
      .m_desc_done_error(m_desc_done_error)
  );

  // follow the burst of each load beat, relying on bursts of one id returning in order
  wire [ADDR_HI_W-1:0] r0_beat_addr = ctx_rx_addr_reg[r0_ctx];
  wire [ADDR_HI_W-1:0] r0_burst_addr = ctx_rx_new_reg[r0_ctx] ? r0_beat_addr : ctx_rx_burst_reg[r0_ctx];

  always @(posedge clk) begin
    if (r0_load) begin
      ctx_rx_addr_reg[r0_ctx]  <= r0_beat_addr + 1'b1;
      ctx_rx_burst_reg[r0_ctx] <= r0_burst_addr;
    end
    if (s_ld_valid) begin
      ctx_rx_addr_reg[free_ctx] <= s_ld_addr[`ISK_AXI_ADDR_W-1:4];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < LD_CTXS; i = i + 1) begin
        ctx_rx_new_reg[i] <= 1'b1;
      end
    end else begin
      if (r0_load) ctx_rx_new_reg[r0_ctx] <= r0_last_reg;
      if (s_ld_valid) ctx_rx_new_reg[free_ctx] <= 1'b1;
    end
  end

  // report each failing beat
  reg err_valid_reg;
  reg [`ISK_SLOT_W-1:0] err_slot_reg;
  reg [1:0] err_resp_reg;
  reg [ADDR_HI_W-1:0] err_addr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      err_valid_reg <= 1'b0;
      err_slot_reg  <= 0;
      err_resp_reg  <= 2'b00;
      err_addr_reg  <= 0;
    end else begin
      err_valid_reg <= r0_valid_reg && r0_err_reg && !r0_long;
      err_resp_reg  <= r0_resp_reg;
      if (r0_fetch) begin
        err_slot_reg <= fetch_beat_slot;
        err_addr_reg <= fetch_beat_addr;
      end else begin
        err_slot_reg <= ctx_slot_reg[r0_ctx];
        err_addr_reg <= r0_burst_addr;
      end
    end
  end

  assign m_err_valid = err_valid_reg;
  assign m_err_slot  = err_slot_reg;
  assign m_err_resp  = err_resp_reg;
  assign m_err_addr  = {err_addr_reg, 4'b0000};

  // write finished contexts back
  reg [LD_CTXS-1:0] done_req;
  always @(*) begin
    for (i = 0; i < LD_CTXS; i = i + 1) begin
      done_req[i] = (ctx_state_reg[i] == CTX_DONE);
    end
  end

  wire out_pick;
  wire [1:0] out_ctx;
  wire [LD_CTXS*`ISK_SLOT_W-1:0] ctx_slot_bus;
  wire [LD_CTXS*`ISK_REG_IDX_W-1:0] ctx_dst_bus;
  wire [2*LD_CTXS-1:0] ctx_kind_bus;
  wire [LD_CTXS*`ISK_NW_W-1:0] ctx_nw_bus;
  wire [LD_CTXS*`ISK_REG_W-1:0] ctx_acc_bus;
  wire [LD_CTXS-1:0] ctx_err_bus;
  wire [LD_CTXS-1:0] ctx_range_bus;
  wire [LD_CTXS*`ISK_STATUS_W-1:0] ctx_status_bus;
  wire [LD_CTXS*`ISK_DESC_LEN_W-1:0] ctx_dig_len_bus;

  genvar c;
  generate
    for (c = 0; c < LD_CTXS; c = c + 1) begin : g_ctx
      assign ctx_slot_bus[`ISK_SLOT_W*c+:`ISK_SLOT_W] = ctx_slot_reg[c];
      assign ctx_dst_bus[`ISK_REG_IDX_W*c+:`ISK_REG_IDX_W] = ctx_dst_reg[c];
      assign ctx_kind_bus[2*c+:2] = ctx_kind_reg[c];
      assign ctx_nw_bus[`ISK_NW_W*c+:`ISK_NW_W] = ctx_nw_reg[c];
      assign ctx_acc_bus[`ISK_REG_W*c+:`ISK_REG_W] = ctx_acc_reg[c];
      assign ctx_err_bus[c] = ctx_err_reg[c];
      assign ctx_range_bus[c] = ctx_range_reg[c];
      assign ctx_status_bus[`ISK_STATUS_W*c+:`ISK_STATUS_W] = ctx_status_reg[c];
      assign ctx_dig_len_bus[`ISK_DESC_LEN_W*c+:`ISK_DESC_LEN_W] = ctx_dig_len_reg[c];
    end
  endgenerate

  isk_dma_writeback #(
      .LD_CTXS(LD_CTXS)
  ) u_writeback (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_done_req   (done_req),
      .s_slot       (ctx_slot_bus),
      .s_dst        (ctx_dst_bus),
      .s_kind       (ctx_kind_bus),
      .s_nw         (ctx_nw_bus),
      .s_acc        (ctx_acc_bus),
      .s_err        (ctx_err_bus),
      .s_range      (ctx_range_bus),
      .s_status     (ctx_status_bus),
      .s_dig_len    (ctx_dig_len_bus),
      .m_pick       (out_pick),
      .m_pick_ctx   (out_ctx),
      .m_wr_valid   (m_wr_valid),
      .m_wr_ready   (m_wr_ready),
      .m_wr_slot    (m_wr_slot),
      .m_wr_reg     (m_wr_reg),
      .m_wr_beat    (m_wr_beat),
      .m_wr_data    (m_wr_data),
      .m_wr_final   (m_wr_final),
      .m_dig_valid  (m_dig_valid),
      .m_dig_slot   (m_dig_slot),
      .m_dig_len    (m_dig_len),
      .m_ld_free    (m_ld_free),
      .m_done_valid (m_done_valid),
      .m_done_ready (m_done_ready),
      .m_done_slot  (m_done_slot),
      .m_done_status(m_done_status)
  );

  // update load contexts
  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < LD_CTXS; i = i + 1) begin
        ctx_state_reg[i] <= CTX_FREE;
        ctx_slot_reg[i] <= 0;
        ctx_dst_reg[i] <= 0;
        ctx_kind_reg[i] <= 0;
        ctx_nw_reg[i] <= 0;
        ctx_addr_reg[i] <= 0;
        ctx_ar_left_reg[i] <= 0;
        ctx_ar_len_reg[i] <= 0;
        ctx_ar_fresh_reg[i] <= 1'b0;
        ctx_rx_left_reg[i] <= 0;
        ctx_top_reg[i] <= 0;
        ctx_rtop_reg[i] <= 0;
        ctx_pos_reg[i] <= 0;
        ctx_le_reg[i] <= 1'b0;
        ctx_first_reg[i] <= 1'b0;
        ctx_lo_reg[i] <= 0;
        ctx_err_reg[i] <= 1'b0;
        ctx_range_reg[i] <= 1'b0;
        ctx_status_reg[i] <= 0;
        ctx_dig_len_reg[i] <= 0;
      end
    end else begin
      for (i = 0; i < LD_CTXS; i = i + 1) begin
        // size the next burst: up to 16 beats, never past the 4 KB page
        ctx_ar_fresh_reg[i] <= !ar_grant[i];
        if (ctx_ar_left_reg[i] < {{(BEATS_W - 9) {1'b0}}, burst_cap[i]}) begin
          ctx_ar_len_reg[i] <= ctx_ar_left_reg[i][4:0];
        end else begin
          ctx_ar_len_reg[i] <= burst_cap[i][4:0];
        end
      end

      if (ar_ctx_load) begin
        ctx_addr_reg[ar_ctx] <= ctx_addr_reg[ar_ctx] + {{(ADDR_HI_W - 5) {1'b0}}, ctx_ar_len_reg[ar_ctx]};
        ctx_ar_left_reg[ar_ctx] <= ctx_ar_left_reg[ar_ctx] - {{(BEATS_W - 5) {1'b0}}, ctx_ar_len_reg[ar_ctx]};
      end

      if (r0_load) begin
        ctx_top_reg[r0_ctx] <= r0_top - TOP_STEP;
        ctx_rtop_reg[r0_ctx] <= r0_rtop - TOP_STEP;
        ctx_pos_reg[r0_ctx] <= ctx_pos_reg[r0_ctx] + TOP_STEP;
        ctx_first_reg[r0_ctx] <= 1'b0;
        ctx_rx_left_reg[r0_ctx] <= ctx_rx_left_reg[r0_ctx] - 1'b1;
        ctx_err_reg[r0_ctx] <= ctx_err_reg[r0_ctx] || r0_err_reg;
        ctx_range_reg[r0_ctx] <= ctx_range_reg[r0_ctx] || r0_range;
      end

      if (r1_valid_reg && r1_final_reg) ctx_state_reg[r1_ctx_reg] <= CTX_DONE;

      if (out_pick) ctx_state_reg[out_ctx] <= CTX_FREE;

      if (s_ld_valid) begin
        ctx_state_reg[free_ctx] <= ld_empty ? CTX_DONE : CTX_BUSY;
        ctx_slot_reg[free_ctx] <= s_ld_slot;
        ctx_dst_reg[free_ctx] <= s_ld_dst;
        ctx_kind_reg[free_ctx] <= s_ld_kind;
        ctx_nw_reg[free_ctx] <= s_ld_nw;
        ctx_addr_reg[free_ctx] <= s_ld_addr[`ISK_AXI_ADDR_W-1:4];
        ctx_ar_left_reg[free_ctx] <= ld_empty ? {BEATS_W{1'b0}} : ld_beats;
        ctx_ar_fresh_reg[free_ctx] <= 1'b0;
        ctx_rx_left_reg[free_ctx] <= ld_beats;
        ctx_top_reg[free_ctx] <= {1'b0, ld_top};
        ctx_rtop_reg[free_ctx] <= s_ld_le ? ld_le_rtop : {1'b0, ld_top} - {{(RTOP_W - 9) {1'b0}}, ld_limit};
        ctx_pos_reg[free_ctx] <= ld_le_pos;
        ctx_le_reg[free_ctx] <= s_ld_le;
        ctx_first_reg[free_ctx] <= 1'b1;
        ctx_lo_reg[free_ctx] <= s_ld_addr[3:0];
        ctx_err_reg[free_ctx] <= 1'b0;
        ctx_range_reg[free_ctx] <= 1'b0;
        ctx_status_reg[free_ctx] <= s_ld_status;
        ctx_dig_len_reg[free_ctx] <= s_ld_dig_len;
      end
    end
  end

  // accumulate load bytes
  always @(posedge clk) begin
    if (r1_valid_reg) ctx_acc_reg[r1_ctx_reg] <= ctx_acc_reg[r1_ctx_reg] | r1_part;
    if (s_ld_valid) ctx_acc_reg[free_ctx] <= {`ISK_REG_W{1'b0}};
  end

  // tie off bits that carry no information here
  wire unused_bits = &{1'b0, r1_wide[8*(LANES-1)-1:0], r1_wide[$bits(
      r1_wide
  )-1:8*(LANES-1)+`ISK_REG_W]};

endmodule
