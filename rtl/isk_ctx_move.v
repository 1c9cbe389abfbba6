// Context field moves
`include "isk_defs.vh"

module isk_ctx_move (
    input wire clk,
    input wire rst_n,

    // CLD and CST micro-ops
    input  wire                      s_uop_valid,
    output wire                      s_uop_ready,
    input  wire [   `ISK_SLOT_W-1:0] s_uop_slot,
    input  wire [    `ISK_CTX_W-1:0] s_uop_ctx,
    input  wire [     `ISK_NW_W-1:0] s_uop_nw,
    input  wire [ `ISK_UOP_OP_W-1:0] s_uop_op,
    input  wire [`ISK_REG_IDX_W-1:0] s_uop_dst,
    input  wire [`ISK_REG_IDX_W-1:0] s_uop_srca,
    input  wire [     `ISK_CF_W-1:0] s_uop_field,

    // operand memory
    output wire                       m_rd_valid,
    input  wire                       m_rd_ready,
    output wire [    `ISK_SLOT_W-1:0] m_rd_slot,
    output wire [ `ISK_REG_IDX_W-1:0] m_rd_reg,
    output wire [`ISK_BEAT_IDX_W-1:0] m_rd_beat,
    output wire                       m_rd_final,
    input  wire                       m_rd_rsp_valid,
    input  wire [    `ISK_BEAT_W-1:0] m_rd_rsp_data,
    output wire                       m_wr_valid,
    input  wire                       m_wr_ready,
    output wire [    `ISK_SLOT_W-1:0] m_wr_slot,
    output wire [ `ISK_REG_IDX_W-1:0] m_wr_reg,
    output wire [`ISK_BEAT_IDX_W-1:0] m_wr_beat,
    output wire [    `ISK_BEAT_W-1:0] m_wr_data,
    output wire                       m_wr_final,

    // completion
    output wire                     m_done_valid,
    output wire [  `ISK_SLOT_W-1:0] m_done_slot,
    output wire [`ISK_STATUS_W-1:0] m_done_status
);

  localparam integer ADDR_W = `ISK_CTX_W + `ISK_CF_W + 2;
  localparam integer BEAT_W = `ISK_BEAT_W;
  localparam integer WORD_W = `ISK_WORD_W;
  localparam integer WBUF_DEPTH = 4;
  localparam integer WBUF_PTR_W = 2;
  localparam integer WBUF_COUNT_W = 3;
  localparam [3:0] WBUF_LIMIT = 4'd4;
  localparam integer DONE_DEPTH = 16;
  localparam integer DONE_PTR_W = 4;
  localparam integer DONE_COUNT_W = 5;
  localparam integer RD_LAT = `ISK_OPM_RD_LAT;

  // Last beat index of an nw-word value
  function [1:0] last_beat;
    input [`ISK_NW_W-1:0] nw;
    begin
      if (nw > 4'd8) last_beat = 2'd2;
      else if (nw > 4'd4) last_beat = 2'd1;
      else last_beat = 2'd0;
    end
  endfunction

  // Zero the words of a beat from nw up
  function [BEAT_W-1:0] mask_beat;
    input [BEAT_W-1:0] data;
    input [1:0] beat;
    input [`ISK_NW_W-1:0] nw;
    integer j;
    reg [3:0] index;
    begin
      for (j = 0; j < `ISK_BEAT_WORDS; j = j + 1) begin
        index = {beat, j[1:0]};
        if (index < nw) mask_beat[j*WORD_W+:WORD_W] = data[j*WORD_W+:WORD_W];
        else mask_beat[j*WORD_W+:WORD_W] = {WORD_W{1'b0}};
      end
    end
  endfunction

  wire accept = s_uop_valid && s_uop_ready;
  wire accept_cld = accept && (s_uop_op == `ISK_UOP_CLD);
  wire accept_cst = accept && (s_uop_op == `ISK_UOP_CST);

  // Store port: CST writes take precedence over CLD reads
  wire store_en;
  wire store_we;
  wire [ADDR_W-1:0] store_addr;
  wire [BEAT_W-1:0] store_rdata;

  // CST beat write stage
  reg put_valid_reg;
  reg [ADDR_W-1:0] put_addr_reg;
  reg [BEAT_W-1:0] put_data_reg;
  reg put_final_reg;
  reg [`ISK_SLOT_W-1:0] put_slot_reg;

  // CLD command
  reg cld_active_reg;
  reg [`ISK_SLOT_W-1:0] cld_slot_reg;
  reg [`ISK_CTX_W-1:0] cld_ctx_reg;
  reg [`ISK_CF_W-1:0] cld_field_reg;
  reg [`ISK_REG_IDX_W-1:0] cld_dst_reg;
  reg [`ISK_NW_W-1:0] cld_nw_reg;
  reg [1:0] cld_beat_reg;
  reg [1:0] cld_last_reg;

  // CLD store read in flight
  reg get_valid_reg;
  reg [`ISK_SLOT_W-1:0] get_slot_reg;
  reg [`ISK_REG_IDX_W-1:0] get_dst_reg;
  reg [`ISK_NW_W-1:0] get_nw_reg;
  reg [1:0] get_beat_reg;
  reg get_final_reg;

  // CLD write buffer
  reg [`ISK_SLOT_W-1:0] wbuf_slot_reg[0:WBUF_DEPTH-1];
  reg [`ISK_REG_IDX_W-1:0] wbuf_reg_reg[0:WBUF_DEPTH-1];
  reg [1:0] wbuf_beat_reg[0:WBUF_DEPTH-1];
  reg [BEAT_W-1:0] wbuf_data_reg[0:WBUF_DEPTH-1];
  reg wbuf_final_reg[0:WBUF_DEPTH-1];
  reg [WBUF_PTR_W-1:0] wbuf_head_reg;
  reg [WBUF_PTR_W-1:0] wbuf_tail_reg;
  reg [WBUF_COUNT_W-1:0] wbuf_count_reg;

  wire cld_credit = ({1'b0, wbuf_count_reg} + {3'b000, get_valid_reg}) < WBUF_LIMIT;
  wire cld_read = cld_active_reg && !put_valid_reg && cld_credit;
  wire cld_read_final = cld_read && (cld_beat_reg == cld_last_reg);

  assign store_en   = put_valid_reg || cld_read;
  assign store_we   = put_valid_reg;
  assign store_addr = put_valid_reg ? put_addr_reg : {cld_ctx_reg, cld_field_reg, cld_beat_reg};

  isk_ctx_store u_store (
      .clk  (clk),
      .en   (store_en),
      .we   (store_we),
      .addr (store_addr),
      .wdata(put_data_reg),
      .rdata(store_rdata)
  );

  // Step the CLD command
  always @(posedge clk) begin
    if (!rst_n) begin
      cld_active_reg <= 1'b0;
      cld_beat_reg   <= 2'd0;
    end else if (accept_cld) begin
      cld_active_reg <= 1'b1;
      cld_beat_reg   <= 2'd0;
    end else if (cld_read) begin
      cld_active_reg <= !cld_read_final;
      cld_beat_reg   <= cld_beat_reg + 2'd1;
    end
  end

  always @(posedge clk) begin
    if (accept_cld) begin
      cld_slot_reg  <= s_uop_slot;
      cld_ctx_reg   <= s_uop_ctx;
      cld_field_reg <= s_uop_field;
      cld_dst_reg   <= s_uop_dst;
      cld_nw_reg    <= s_uop_nw;
      cld_last_reg  <= last_beat(s_uop_nw);
    end
  end

  // Track the store read
  always @(posedge clk) begin
    if (!rst_n) get_valid_reg <= 1'b0;
    else get_valid_reg <= cld_read;
  end

  always @(posedge clk) begin
    if (cld_read) begin
      get_slot_reg  <= cld_slot_reg;
      get_dst_reg   <= cld_dst_reg;
      get_nw_reg    <= cld_nw_reg;
      get_beat_reg  <= cld_beat_reg;
      get_final_reg <= cld_read_final;
    end
  end

  // Buffer the beat for the operand memory
  wire wbuf_push = get_valid_reg;
  wire wbuf_pop = m_wr_valid && m_wr_ready;

  always @(posedge clk) begin
    if (wbuf_push) begin
      wbuf_slot_reg[wbuf_tail_reg]  <= get_slot_reg;
      wbuf_reg_reg[wbuf_tail_reg]   <= get_dst_reg;
      wbuf_beat_reg[wbuf_tail_reg]  <= get_beat_reg;
      wbuf_data_reg[wbuf_tail_reg]  <= mask_beat(store_rdata, get_beat_reg, get_nw_reg);
      wbuf_final_reg[wbuf_tail_reg] <= get_final_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wbuf_head_reg  <= {WBUF_PTR_W{1'b0}};
      wbuf_tail_reg  <= {WBUF_PTR_W{1'b0}};
      wbuf_count_reg <= {WBUF_COUNT_W{1'b0}};
    end else begin
      if (wbuf_push) wbuf_tail_reg <= wbuf_tail_reg + 1'b1;
      if (wbuf_pop) wbuf_head_reg <= wbuf_head_reg + 1'b1;
      if (wbuf_push && !wbuf_pop) wbuf_count_reg <= wbuf_count_reg + 1'b1;
      if (wbuf_pop && !wbuf_push) wbuf_count_reg <= wbuf_count_reg - 1'b1;
    end
  end

  assign m_wr_valid = (wbuf_count_reg != 0);
  assign m_wr_slot  = wbuf_slot_reg[wbuf_head_reg];
  assign m_wr_reg   = wbuf_reg_reg[wbuf_head_reg];
  assign m_wr_beat  = wbuf_beat_reg[wbuf_head_reg];
  assign m_wr_data  = wbuf_data_reg[wbuf_head_reg];
  assign m_wr_final = wbuf_final_reg[wbuf_head_reg];

  wire                      cld_done = wbuf_pop && m_wr_final;

  // CST command
  reg                       cst_active_reg;
  reg  [   `ISK_SLOT_W-1:0] cst_slot_reg;
  reg  [    `ISK_CTX_W-1:0] cst_ctx_reg;
  reg  [     `ISK_CF_W-1:0] cst_field_reg;
  reg  [`ISK_REG_IDX_W-1:0] cst_srca_reg;
  reg  [     `ISK_NW_W-1:0] cst_nw_reg;
  reg  [               1:0] cst_beat_reg;
  reg  [               1:0] cst_last_reg;

  wire                      cst_grant = m_rd_valid && m_rd_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      cst_active_reg <= 1'b0;
      cst_beat_reg   <= 2'd0;
    end else if (accept_cst) begin
      cst_active_reg <= 1'b1;
      cst_beat_reg   <= 2'd0;
    end else if (cst_grant) begin
      cst_active_reg <= !m_rd_final;
      cst_beat_reg   <= cst_beat_reg + 2'd1;
    end
  end

  always @(posedge clk) begin
    if (accept_cst) begin
      cst_slot_reg  <= s_uop_slot;
      cst_ctx_reg   <= s_uop_ctx;
      cst_field_reg <= s_uop_field;
      cst_srca_reg  <= s_uop_srca;
      cst_nw_reg    <= s_uop_nw;
      cst_last_reg  <= last_beat(s_uop_nw);
    end
  end

  assign m_rd_valid = cst_active_reg;
  assign m_rd_slot  = cst_slot_reg;
  assign m_rd_reg   = cst_srca_reg;
  assign m_rd_beat  = cst_beat_reg;
  assign m_rd_final = (cst_beat_reg == cst_last_reg);

  // Carry the beat tag along the fixed read latency
  reg     [     RD_LAT-1:0] tag_valid_reg;
  reg     [     ADDR_W-1:0] tag_addr_reg  [0:RD_LAT-1];
  reg     [  `ISK_NW_W-1:0] tag_nw_reg    [0:RD_LAT-1];
  reg     [     RD_LAT-1:0] tag_final_reg;
  reg     [`ISK_SLOT_W-1:0] tag_slot_reg  [0:RD_LAT-1];

  integer                   t;
  always @(posedge clk) begin
    if (!rst_n) tag_valid_reg <= {RD_LAT{1'b0}};
    else tag_valid_reg <= {tag_valid_reg[RD_LAT-2:0], cst_grant};
  end

  always @(posedge clk) begin
    tag_addr_reg[0]  <= {cst_ctx_reg, cst_field_reg, cst_beat_reg};
    tag_nw_reg[0]    <= cst_nw_reg;
    tag_final_reg[0] <= m_rd_final;
    tag_slot_reg[0]  <= cst_slot_reg;
    for (t = 1; t < RD_LAT; t = t + 1) begin
      tag_addr_reg[t]  <= tag_addr_reg[t-1];
      tag_nw_reg[t]    <= tag_nw_reg[t-1];
      tag_final_reg[t] <= tag_final_reg[t-1];
      tag_slot_reg[t]  <= tag_slot_reg[t-1];
    end
  end

  // Register the returned beat before the store
  wire rsp_take = tag_valid_reg[RD_LAT-1] && m_rd_rsp_valid;

  always @(posedge clk) begin
    if (!rst_n) put_valid_reg <= 1'b0;
    else put_valid_reg <= rsp_take;
  end

  always @(posedge clk) begin
    if (rsp_take) begin
      put_addr_reg  <= tag_addr_reg[RD_LAT-1];
      put_data_reg  <= mask_beat(m_rd_rsp_data, tag_addr_reg[RD_LAT-1][1:0], tag_nw_reg[RD_LAT-1]);
      put_final_reg <= tag_final_reg[RD_LAT-1];
      put_slot_reg  <= tag_slot_reg[RD_LAT-1];
    end
  end

  wire                    cst_done = put_valid_reg && put_final_reg;

  // Completion queue; both paths can finish in one cycle
  reg  [ `ISK_SLOT_W-1:0] done_slot_reg                             [0:DONE_DEPTH-1];
  reg  [  DONE_PTR_W-1:0] done_head_reg;
  reg  [  DONE_PTR_W-1:0] done_tail_reg;
  reg  [DONE_COUNT_W-1:0] done_count_reg;
  reg                     done_valid_reg;
  reg  [ `ISK_SLOT_W-1:0] done_out_reg;

  wire                    done_pop = (done_count_reg != 0);
  wire [  DONE_PTR_W-1:0] done_tail_next = done_tail_reg + 1'b1;

  always @(posedge clk) begin
    if (cst_done) done_slot_reg[done_tail_reg] <= put_slot_reg;
    if (cld_done && cst_done) done_slot_reg[done_tail_next] <= m_wr_slot;
    else if (cld_done) done_slot_reg[done_tail_reg] <= m_wr_slot;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      done_head_reg  <= {DONE_PTR_W{1'b0}};
      done_tail_reg  <= {DONE_PTR_W{1'b0}};
      done_count_reg <= {DONE_COUNT_W{1'b0}};
      done_valid_reg <= 1'b0;
    end else begin
      done_tail_reg <= done_tail_reg + {3'b000, cld_done} + {3'b000, cst_done};
      done_head_reg <= done_head_reg + {3'b000, done_pop};
      done_count_reg <= done_count_reg + {4'b0000, cld_done} + {4'b0000, cst_done} -
          {4'b0000, done_pop};
      done_valid_reg <= done_pop;
    end
  end

  always @(posedge clk) begin
    if (done_pop) done_out_reg <= done_slot_reg[done_head_reg];
  end

  assign m_done_valid  = done_valid_reg;
  assign m_done_slot   = done_out_reg;
  assign m_done_status = `ISK_ST_OK;

  // Take a new command only when both paths are idle
  assign s_uop_ready   = !cld_active_reg && !cst_active_reg;

endmodule
