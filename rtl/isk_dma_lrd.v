// DMA long operand load
`include "isk_defs.vh"

module isk_dma_lrd #(
    parameter integer FULL_BUILD = 0
) (
    input wire clk,
    input wire rst_n,

    // key zeroize command
    input wire zeroize,

    // decoded long loads, queue space guaranteed by the caller
    input  wire                       s_ld_valid,
    input  wire [    `ISK_SLOT_W-1:0] s_ld_slot,
    input  wire [ `ISK_REG_IDX_W-1:0] s_ld_dst,
    input  wire                       s_ld_elen,
    input  wire [`ISK_AXI_ADDR_W-1:0] s_ld_addr,
    input  wire [`ISK_DESC_LEN_W-1:0] s_ld_len,
    output wire                       m_ld_free,

    // burst requests into the read arbiter
    output wire                       m_ar_valid,
    input  wire                       m_ar_grant,
    output wire [`ISK_AXI_ADDR_W-5:0] m_ar_addr,
    output wire [                4:0] m_ar_beats,

    // read beats of the long id
    input wire                       s_r_valid,
    input wire [`ISK_AXI_DATA_W-1:0] s_r_data,
    input wire [                1:0] s_r_resp,
    input wire                       s_r_last,

    // failing read beats, with the start address of their burst
    output wire                       m_err_valid,
    output wire [    `ISK_SLOT_W-1:0] m_err_slot,
    output wire [                1:0] m_err_resp,
    output wire [`ISK_AXI_ADDR_W-1:0] m_err_addr,

    // operand memory write port
    output wire                       m_wr_valid,
    input  wire                       m_wr_ready,
    output wire [    `ISK_SLOT_W-1:0] m_wr_slot,
    output wire [ `ISK_REG_IDX_W-1:0] m_wr_reg,
    output wire [`ISK_BEAT_IDX_W-1:0] m_wr_beat,
    output wire [    `ISK_BEAT_W-1:0] m_wr_data,
    output wire                       m_wr_final,

    // effective length, held until taken
    output wire                       m_dig_valid,
    input  wire                       m_dig_ready,
    output wire [    `ISK_SLOT_W-1:0] m_dig_slot,
    output wire [`ISK_DESC_LEN_W-1:0] m_dig_len,

    // load completion, held until taken
    output wire                     m_done_valid,
    input  wire                     m_done_ready,
    output wire [  `ISK_SLOT_W-1:0] m_done_slot,
    output wire [`ISK_STATUS_W-1:0] m_done_status
);

  localparam integer QUEUE = 4;
  localparam integer PTR_W = 2;
  localparam integer ADDR_HI_W = `ISK_AXI_ADDR_W - 4;
  localparam integer LANES = `ISK_AXI_DATA_W / 8;
  localparam integer BEATS_W = 13;
  localparam integer TOP_W = 18;
  localparam integer GROUP_W = 14;
  localparam integer LEN_W = 10;
  localparam integer ROWS = 16;
  localparam integer ROW_W = 4;
  localparam integer OUT_W = 5;
  localparam integer MAX_BURST = 16;
  localparam [LEN_W-1:0] LEN_MAX = `ISK_LONG_BYTES;
  localparam [OUT_W-1:0] OUT_LAST = 5'd23;
  localparam signed [TOP_W-1:0] TOP_STEP = LANES[TOP_W-1:0];

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_STREAM = 3'd1;
  localparam [2:0] ST_FLUSH = 3'd2;
  localparam [2:0] ST_FETCH = 3'd3;
  localparam [2:0] ST_WRITE = 3'd4;
  localparam [2:0] ST_DONE = 3'd5;
  localparam [2:0] ST_CLEAR = 3'd6;
  localparam [ROW_W-1:0] ROW_LAST = {ROW_W{1'b1}};
  localparam FULL = (FULL_BUILD != 0);

  integer i;

  // load queue
  reg [`ISK_SLOT_W-1:0] q_slot_reg[0:QUEUE-1];
  reg [`ISK_REG_IDX_W-1:0] q_dst_reg[0:QUEUE-1];
  reg q_elen_reg[0:QUEUE-1];
  reg [`ISK_AXI_ADDR_W-1:0] q_addr_reg[0:QUEUE-1];
  reg [`ISK_DESC_LEN_W-1:0] q_len_reg[0:QUEUE-1];
  reg [PTR_W-1:0] q_wr_ptr_reg;
  reg [PTR_W-1:0] q_rd_ptr_reg;
  reg [PTR_W:0] q_count_reg;

  // current load
  reg [2:0] state_reg;
  reg [`ISK_SLOT_W-1:0] slot_reg;
  reg [`ISK_REG_IDX_W-1:0] dst_reg;
  reg elen_reg;
  reg [LEN_W-1:0] le_reg;
  reg [ADDR_HI_W-1:0] ar_addr_reg;
  reg [BEATS_W-1:0] ar_left_reg;
  reg [4:0] ar_beats_reg;
  reg ar_fresh_reg;
  reg [BEATS_W-1:0] rx_left_reg;
  reg signed [TOP_W-1:0] top_reg;
  reg first_reg;
  reg [3:0] lo_reg;
  reg [3:0] offset_reg;
  reg err_reg;
  reg range_reg;
  reg [ADDR_HI_W-1:0] rx_addr_reg;
  reg [ADDR_HI_W-1:0] rx_burst_reg;
  reg rx_new_reg;

  // realign stage
  reg a_valid_reg;
  reg a_last_reg;
  reg [`ISK_AXI_DATA_W-1:0] a_rev_reg;
  reg signed [GROUP_W-1:0] a_group_reg;
  reg [`ISK_AXI_DATA_W-1:0] prev_rev_reg;

  // write-out
  reg [OUT_W-1:0] out_index_reg;
  reg [`ISK_REG_IDX_W-1:0] out_reg_reg;
  reg [1:0] out_beat_reg;
  reg dig_pend_reg;
  reg free_reg;

  // staging clear
  wire clear_pend;
  wire clear_last;
  wire clear_load;
  wire [ROW_W-1:0] clear_row;

  wire clearing = FULL && (state_reg == ST_CLEAR);
  wire pop = (state_reg == ST_IDLE) && !clear_pend && (q_count_reg != 0);

  // queue decoded loads
  always @(posedge clk) begin
    if (!rst_n) begin
      q_wr_ptr_reg <= 0;
      q_rd_ptr_reg <= 0;
      q_count_reg  <= 0;
    end else begin
      if (s_ld_valid) q_wr_ptr_reg <= q_wr_ptr_reg + 1'b1;
      if (pop) q_rd_ptr_reg <= q_rd_ptr_reg + 1'b1;
      q_count_reg <= q_count_reg + (s_ld_valid ? 3'd1 : 3'd0) - (pop ? 3'd1 : 3'd0);
    end
  end

  always @(posedge clk) begin
    if (s_ld_valid) begin
      q_slot_reg[q_wr_ptr_reg] <= s_ld_slot;
      q_dst_reg[q_wr_ptr_reg]  <= s_ld_dst;
      q_elen_reg[q_wr_ptr_reg] <= s_ld_elen;
      q_addr_reg[q_wr_ptr_reg] <= s_ld_addr;
      q_len_reg[q_wr_ptr_reg]  <= s_ld_len;
    end
  end

  // size the head load
  wire [`ISK_AXI_ADDR_W-1:0] head_addr = q_addr_reg[q_rd_ptr_reg];
  wire [`ISK_DESC_LEN_W-1:0] head_len = q_len_reg[q_rd_ptr_reg];
  wire head_empty = (head_len == 0);
  wire [TOP_W-1:0] head_top = {{(TOP_W - `ISK_DESC_LEN_W) {1'b0}}, head_len} - 1'b1 +
      {{(TOP_W - 4) {1'b0}}, head_addr[3:0]};
  wire [BEATS_W-1:0] head_beats = head_top[TOP_W-2:4] + 1'b1;
  wire [LEN_W-1:0] head_le = (head_len > {6'd0, LEN_MAX}) ? LEN_MAX : head_len[LEN_W-1:0];

  // Take each 128-bit group of the value from the aligned pair of beats at this byte offset
  wire [3:0] head_offset = 4'd15 - head_top[3:0];

  wire flush_needed = (offset_reg != 0) && (a_group_reg > 0);
  wire wr_hs = m_wr_valid && m_wr_ready;
  wire out_final = (out_beat_reg == 2'd2);

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= FULL ? ST_CLEAR : ST_IDLE;
    end else begin
      case (state_reg)
        ST_IDLE: begin
          if (clear_pend) state_reg <= ST_CLEAR;
          else if (pop) state_reg <= head_empty ? ST_FETCH : ST_STREAM;
        end
        ST_STREAM: begin
          if (a_valid_reg && a_last_reg) state_reg <= flush_needed ? ST_FLUSH : ST_FETCH;
        end
        ST_FLUSH: state_reg <= ST_FETCH;
        ST_FETCH: state_reg <= ST_WRITE;
        ST_WRITE: begin
          if (wr_hs && (out_index_reg == OUT_LAST)) state_reg <= FULL ? ST_CLEAR : ST_DONE;
        end
        ST_CLEAR: if (clear_last) state_reg <= clear_load ? ST_DONE : ST_IDLE;
        ST_DONE:  if (m_done_ready && !dig_pend_reg) state_reg <= ST_IDLE;
        default:  state_reg <= ST_IDLE;
      endcase
    end
  end

  // Clear the staging banks after each load, on zeroize and after reset (build F)
  //
  // The walk writes zero to one row of both banks per cycle. It runs between loads only, so the
  // next load waits in the queue until the walk has ended. A load's own walk ends before its done.
  generate
    if (FULL) begin : g_clear
      reg [ROW_W-1:0] row_reg;
      reg pend_reg;
      reg load_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          row_reg  <= {ROW_W{1'b0}};
          pend_reg <= 1'b0;
          load_reg <= 1'b0;
        end else begin
          if (clearing) row_reg <= row_reg + 1'b1;
          pend_reg <= zeroize || (pend_reg && !(clearing && clear_last));
          if (state_reg == ST_WRITE) load_reg <= 1'b1;
          else if (state_reg == ST_IDLE) load_reg <= 1'b0;
        end
      end

      assign clear_pend = pend_reg;
      assign clear_row  = row_reg;
      assign clear_last = (row_reg == ROW_LAST);
      assign clear_load = load_reg;
    end else begin : g_no_clear
      assign clear_pend = 1'b0;
      assign clear_row  = {ROW_W{1'b0}};
      assign clear_last = 1'b0;
      assign clear_load = 1'b0;

      wire unused_zeroize = zeroize;
    end
  endgenerate

  // size the next burst: up to 16 beats, never past the 4 KB page
  wire [4:0] burst_cap = (ar_addr_reg[7:4] == 4'hf) ? 5'd16 - {1'b0, ar_addr_reg[3:0]} :
      MAX_BURST[4:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_left_reg  <= 0;
      ar_fresh_reg <= 1'b0;
      ar_beats_reg <= 0;
    end else begin
      ar_fresh_reg <= !m_ar_grant;
      ar_beats_reg <= (ar_left_reg < {{(BEATS_W - 5) {1'b0}}, burst_cap}) ? ar_left_reg[4:0] :
          burst_cap;
      if (m_ar_grant) begin
        ar_left_reg <= ar_left_reg - {{(BEATS_W - 5) {1'b0}}, ar_beats_reg};
      end
      if (pop) begin
        ar_left_reg  <= head_empty ? {BEATS_W{1'b0}} : head_beats;
        ar_fresh_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (m_ar_grant) ar_addr_reg <= ar_addr_reg + {{(ADDR_HI_W - 5) {1'b0}}, ar_beats_reg};
    if (pop) ar_addr_reg <= head_addr[`ISK_AXI_ADDR_W-1:4];
  end

  assign m_ar_valid = (state_reg == ST_STREAM) && (ar_left_reg != 0) && ar_fresh_reg;
  assign m_ar_addr  = ar_addr_reg;
  assign m_ar_beats = ar_beats_reg;

  // take the load
  always @(posedge clk) begin
    if (pop) begin
      slot_reg   <= q_slot_reg[q_rd_ptr_reg];
      dst_reg    <= q_dst_reg[q_rd_ptr_reg];
      elen_reg   <= q_elen_reg[q_rd_ptr_reg];
      le_reg     <= head_le;
      lo_reg     <= head_addr[3:0];
      offset_reg <= head_offset;
    end
  end

  // mask lanes outside the string, zero the leading bytes and check them
  wire signed [TOP_W-1:0] lead_top = top_reg - $signed({{(TOP_W - LEN_W) {1'b0}}, le_reg});
  reg [`ISK_AXI_DATA_W-1:0] r_rev;
  reg r_range;
  always @(*) begin
    r_range = 1'b0;
    for (i = 0; i < LANES; i = i + 1) begin
      r_rev[8*(LANES-1-i)+:8] = 8'h00;
      if ((top_reg >= $signed(i[TOP_W-1:0])) && (!first_reg || (lo_reg <= i[3:0]))) begin
        if (lead_top >= $signed(i[TOP_W-1:0])) begin
          if (s_r_data[8*i+:8] != 8'h00) r_range = 1'b1;
        end else begin
          r_rev[8*(LANES-1-i)+:8] = s_r_data[8*i+:8];
        end
      end
    end
  end

  // follow the beats and their bursts
  wire [ADDR_HI_W-1:0] burst_addr = rx_new_reg ? rx_addr_reg : rx_burst_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rx_left_reg <= 0;
      top_reg <= 0;
      first_reg <= 1'b0;
      err_reg <= 1'b0;
      range_reg <= 1'b0;
      rx_new_reg <= 1'b1;
      a_valid_reg <= 1'b0;
      a_last_reg <= 1'b0;
      a_group_reg <= 0;
    end else begin
      a_valid_reg <= s_r_valid;
      if (s_r_valid) begin
        rx_left_reg <= rx_left_reg - 1'b1;
        top_reg <= top_reg - TOP_STEP;
        first_reg <= 1'b0;
        err_reg <= err_reg || s_r_resp[1];
        range_reg <= range_reg || r_range;
        rx_new_reg <= s_r_last;
        a_last_reg <= (rx_left_reg == 1);
        a_group_reg <= top_reg[TOP_W-1:4];
      end
      if (pop) begin
        rx_left_reg <= head_empty ? {BEATS_W{1'b0}} : head_beats;
        top_reg <= $signed(head_top);
        first_reg <= 1'b1;
        err_reg <= 1'b0;
        range_reg <= 1'b0;
        rx_new_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (s_r_valid) begin
      rx_addr_reg  <= rx_addr_reg + 1'b1;
      rx_burst_reg <= burst_addr;
      a_rev_reg    <= r_rev;
    end
    if (pop) rx_addr_reg <= head_addr[`ISK_AXI_ADDR_W-1:4];
  end

  // report each failing beat
  reg err_valid_reg;
  reg [1:0] err_resp_reg;
  reg [ADDR_HI_W-1:0] err_addr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      err_valid_reg <= 1'b0;
      err_resp_reg  <= 2'b00;
      err_addr_reg  <= 0;
    end else begin
      err_valid_reg <= s_r_valid && s_r_resp[1];
      err_resp_reg  <= s_r_resp;
      err_addr_reg  <= burst_addr;
    end
  end

  assign m_err_valid = err_valid_reg;
  assign m_err_slot  = slot_reg;
  assign m_err_resp  = err_resp_reg;
  assign m_err_addr  = {err_addr_reg, 4'b0000};

  // align groups: a beat completes one group, and the flush takes the last beat's lower part
  wire flushing = (state_reg == ST_FLUSH);
  wire [2*`ISK_AXI_DATA_W-1:0] pair = flushing ? {prev_rev_reg, {`ISK_AXI_DATA_W{1'b0}}} :
      {prev_rev_reg, a_rev_reg};
  wire [2*`ISK_AXI_DATA_W-1:0] pair_shifted = pair >> {offset_reg, 3'b000};
  wire [`ISK_AXI_DATA_W-1:0] group_data = pair_shifted[`ISK_AXI_DATA_W-1:0];
  wire signed [GROUP_W-1:0] group = flushing ? a_group_reg - 1'b1 : a_group_reg;
  wire group_kept = (group >= 0) && ($signed(
      {group, 4'b0000}
  ) < $signed(
      {{(GROUP_W + 4 - LEN_W) {1'b0}}, le_reg}
  ));
  wire group_write = ((a_valid_reg && (state_reg == ST_STREAM)) || flushing) && group_kept;

  always @(posedge clk) begin
    if (pop) prev_rev_reg <= {`ISK_AXI_DATA_W{1'b0}};
    else if (a_valid_reg) prev_rev_reg <= a_rev_reg;
  end

  // stage the value in two banks of groups, even and odd
  wire [ROW_W-1:0] write_row = group[ROW_W:1];
  // Read the row of the next beat at each handshake, so that it waits in the banks' outputs
  wire fetch = (state_reg == ST_FETCH) || wr_hs;
  wire [2:0] fetch_reg = (state_reg == ST_FETCH) ? 3'd0 : out_final ? out_reg_reg[2:0] + 1'b1 :
      out_reg_reg[2:0];
  wire fetch_beat = (state_reg != ST_FETCH) && !out_final;
  wire [ROW_W-1:0] read_row = {fetch_reg, fetch_beat};
  wire [`ISK_AXI_DATA_W-1:0] even_rdata;
  wire [`ISK_AXI_DATA_W-1:0] odd_rdata;

  // bank ports, the clear walk first
  wire bank_we = group_write || clearing;
  wire even_en = (group_write && !group[0]) || fetch || clearing;
  wire odd_en = (group_write && group[0]) || fetch || clearing;
  wire [ROW_W-1:0] bank_addr = clearing ? clear_row : group_write ? write_row : read_row;
  wire [`ISK_AXI_DATA_W-1:0] bank_wdata = clearing ? {`ISK_AXI_DATA_W{1'b0}} : group_data;

  isk_ram_sp #(
      .DEPTH (ROWS),
      .WIDTH (`ISK_AXI_DATA_W),
      .ADDR_W(ROW_W)
  ) u_even (
      .clk  (clk),
      .en   (even_en),
      .we   (bank_we),
      .addr (bank_addr),
      .wdata(bank_wdata),
      .rdata(even_rdata)
  );

  isk_ram_sp #(
      .DEPTH (ROWS),
      .WIDTH (`ISK_AXI_DATA_W),
      .ADDR_W(ROW_W)
  ) u_odd (
      .clk  (clk),
      .en   (odd_en),
      .we   (bank_we),
      .addr (bank_addr),
      .wdata(bank_wdata),
      .rdata(odd_rdata)
  );

  // write registers dst to dst + 7, beats 0 to 2, zero above the value
  wire [LEN_W:0] beat_base = {2'b00, out_reg_reg[2:0], out_beat_reg[0], 5'd0};
  wire even_kept = (beat_base < {1'b0, le_reg});
  wire odd_kept = (beat_base + 11'd16 < {1'b0, le_reg});
  wire [`ISK_BEAT_W-1:0] out_data = out_final ? {`ISK_BEAT_W{1'b0}} : {
    odd_kept ? odd_rdata : {`ISK_AXI_DATA_W{1'b0}}, even_kept ? even_rdata : {`ISK_AXI_DATA_W{1'b0}}
  };

  always @(posedge clk) begin
    if (state_reg == ST_FETCH) begin
      out_index_reg <= {OUT_W{1'b0}};
      out_reg_reg   <= dst_reg;
      out_beat_reg  <= 2'd0;
    end else if (wr_hs) begin
      out_index_reg <= out_index_reg + 1'b1;
      out_beat_reg  <= out_final ? 2'd0 : out_beat_reg + 1'b1;
      if (out_final) out_reg_reg <= out_reg_reg + 1'b1;
    end
  end

  assign m_wr_valid = (state_reg == ST_WRITE);
  assign m_wr_slot  = slot_reg;
  assign m_wr_reg   = out_reg_reg;
  assign m_wr_beat  = out_beat_reg;
  assign m_wr_data  = out_data;
  assign m_wr_final = out_final;

  // send the effective length, then report done
  always @(posedge clk) begin
    if (!rst_n) begin
      dig_pend_reg <= 1'b0;
      free_reg <= 1'b0;
    end else begin
      free_reg <= pop;
      if (state_reg == ST_FETCH) dig_pend_reg <= elen_reg;
      else if (m_dig_ready) dig_pend_reg <= 1'b0;
    end
  end

  assign m_dig_valid = dig_pend_reg;
  assign m_dig_slot = slot_reg;
  assign m_dig_len = {{(`ISK_DESC_LEN_W - LEN_W) {1'b0}}, le_reg};

  assign m_ld_free = free_reg;

  assign m_done_valid = (state_reg == ST_DONE) && !dig_pend_reg;
  assign m_done_slot = slot_reg;
  assign m_done_status = err_reg ? `ISK_ST_BUS_ERROR : range_reg ? `ISK_ST_RANGE : `ISK_ST_OK;

  // tie off bits that carry no information here
  wire unused_bits = &{1'b0, pair_shifted[2*`ISK_AXI_DATA_W-1:`ISK_AXI_DATA_W], head_top[TOP_W-1],
      group[GROUP_W-1:ROW_W+1], out_reg_reg[`ISK_REG_IDX_W-1:3]};

endmodule
