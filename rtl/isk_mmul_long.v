// Lane long mode
`include "isk_defs.vh"

module isk_mmul_long #(
    parameter integer WORD_W     = 64,
    parameter integer SLOT_W     = 4,
    parameter integer REG_IDX_W  = 5,
    parameter integer BEAT_IDX_W = 2,
    parameter integer RD_LAT     = 3
) (
    input wire clk,
    input wire rst_n,

    // long micro-ops
    input  wire                     s_valid,
    input  wire                     s_lctx,
    input  wire [`ISK_UOP_OP_W-1:0] s_op,
    input  wire [  `ISK_LIMM_W-1:0] s_imm,
    input  wire [       SLOT_W-1:0] s_slot,
    input  wire [    REG_IDX_W-1:0] s_dst,
    input  wire [    REG_IDX_W-1:0] s_srca,
    input  wire [    REG_IDX_W-1:0] s_srcb,
    output wire [   `ISK_LCTXS-1:0] long_ready,
    output wire                     product_busy,

    // array turns
    output wire step_req,
    input  wire step_grant,

    // step operands and side path launch, the cycle after the grant
    output wire [4*WORD_W-1:0] s1_x,
    output wire [  WORD_W-1:0] s1_y,
    output wire                s1_launch,
    output wire                s1_first,
    output wire                s1_lctx,
    output wire [  WORD_W-1:0] s1_b,
    output wire [  WORD_W-1:0] s1_mprime,
    output wire [  WORD_W-1:0] s1_t_sum,
    output wire [  WORD_W-1:0] s1_t_carry,
    output wire                s1_t_cin,

    // product of a long step, five cycles after its grant
    input wire [5*WORD_W-1:0] prod_sum,
    input wire [5*WORD_W-1:0] prod_carry,

    // quotient word of a long step
    input wire              mi_valid,
    input wire              mi_lctx,
    input wire [WORD_W-1:0] mi_value,

    // operand memory read, held until ready
    output wire                  m_rd_valid,
    input  wire                  m_rd_ready,
    output wire [    SLOT_W-1:0] m_rd_slot,
    output wire [ REG_IDX_W-1:0] m_rd_reg,
    output wire [BEAT_IDX_W-1:0] m_rd_beat,
    output wire                  m_rd_final,
    input  wire [  4*WORD_W-1:0] m_rd_rsp_data,
    output wire                  rsp_expected,

    // operand memory write, held until ready
    output wire                  m_wr_valid,
    input  wire                  m_wr_ready,
    output wire [    SLOT_W-1:0] m_wr_slot,
    output wire [ REG_IDX_W-1:0] m_wr_reg,
    output wire [BEAT_IDX_W-1:0] m_wr_beat,
    output wire [  4*WORD_W-1:0] m_wr_data,
    output wire                  m_wr_final,

    // completion, taken in any cycle without another done
    output wire                    done_valid,
    input  wire                    done_ready,
    output wire [      SLOT_W-1:0] done_slot,
    output wire [`ISK_FLAGS_W-1:0] done_fmask,
    output wire [`ISK_FLAGS_W-1:0] done_fval
);

  localparam integer ROW_W = 4 * WORD_W;
  localparam integer POS_W = 6;
  localparam integer SIZE_W = 7;
  localparam integer HIGH_W = WORD_W + 2;
  localparam integer HALF_ADDR_W = 7;
  localparam [`ISK_LROW_W-1:0] HALF_ROWS = `ISK_LSTORE_HALF_ROWS;

  // Long contexts
  wire [1:0] ctx_ready;
  wire [1:0] ctx_busy;
  wire [1:0] ctx_whole;
  wire [1:0] st_en;
  wire [1:0] st_we;
  wire [2*`ISK_LROW_W-1:0] st_row;
  wire [2*ROW_W-1:0] st_wdata;
  wire [2*ROW_W-1:0] st_rdata;
  wire [1:0] step_req_ctx;
  wire [1:0] step_grant_ctx;
  wire [1:0] step_kind;
  wire [1:0] step_first;
  wire [1:0] step_chunk0;
  wire [1:0] step_last;
  wire [2*POS_W-1:0] step_base;
  wire [2*SIZE_W-1:0] step_size;
  wire [2*POS_W-1:0] step_start;
  wire [2*ROW_W-1:0] ctx_s1_x;
  wire [2*WORD_W-1:0] ctx_s1_y;
  wire [1:0] ctx_s1_launch;
  wire [1:0] ctx_s1_first;
  wire [2*WORD_W-1:0] ctx_s1_b;
  wire [2*WORD_W-1:0] ctx_mprime;
  wire [2*POS_W-1:0] row_rd_base;
  wire [2*SIZE_W-1:0] row_rd_size;
  wire [2*POS_W-1:0] row_rd_start;
  wire [2*ROW_W-1:0] row_rd_sum;
  wire [2*ROW_W-1:0] row_rd_carry;
  wire [1:0] row_wr_valid;
  wire [2*POS_W-1:0] row_wr_start;
  wire [2*ROW_W-1:0] row_wr_sum;
  wire [2*ROW_W-1:0] row_wr_carry;
  wire [2*HIGH_W-1:0] top_sum;
  wire [2*HIGH_W-1:0] top_carry;
  wire [1:0] low_cin;
  wire [2*WORD_W-1:0] low_sum;
  wire [2*WORD_W-1:0] low_carry;
  wire [1:0] rd_valid;
  wire [1:0] rd_ready;
  wire [2*REG_IDX_W-1:0] rd_reg;
  wire [2*BEAT_IDX_W-1:0] rd_beat;
  wire [1:0] rd_final;
  wire [1:0] rsp_valid;
  wire [1:0] wr_valid;
  wire [1:0] wr_ready;
  wire [2*REG_IDX_W-1:0] wr_reg;
  wire [2*BEAT_IDX_W-1:0] wr_beat;
  wire [2*ROW_W-1:0] wr_data;
  wire [1:0] wr_final;
  wire [1:0] ctx_done;
  wire [2*SLOT_W-1:0] ctx_done_slot;
  wire [2*`ISK_FLAGS_W-1:0] ctx_done_fmask;
  wire [2*`ISK_FLAGS_W-1:0] ctx_done_fval;
  wire [2*SLOT_W-1:0] ctx_slot;
  wire [1:0] ctx_bind;

  genvar c;
  generate
    for (c = 0; c < 2; c = c + 1) begin : g_ctx
      isk_mmul_lctx #(
          .WORD_W    (WORD_W),
          .SLOT_W    (SLOT_W),
          .REG_IDX_W (REG_IDX_W),
          .BEAT_IDX_W(BEAT_IDX_W),
          .LCTX      (c),
          .MC_ROWS   ((c == 0) ? 16 : 4),
          .POS_W     (POS_W),
          .SIZE_W    (SIZE_W),
          .HIGH_W    (HIGH_W)
      ) u_ctx (
          .clk           (clk),
          .rst_n         (rst_n),
          .s_valid       (s_valid && s_lctx == c),
          .s_ready       (ctx_ready[c]),
          .s_op          (s_op),
          .s_flag        (s_imm[0]),
          .s_slot        (s_slot),
          .s_dst         (s_dst),
          .s_srca        (s_srca),
          .s_srcb        (s_srcb),
          .product_busy  (ctx_busy[c]),
          .bound_whole   (ctx_whole[c]),
          .other_bind    (ctx_bind[1-c]),
          .cur_slot      (ctx_slot[c*SLOT_W+:SLOT_W]),
          .st_en         (st_en[c]),
          .st_we         (st_we[c]),
          .st_row        (st_row[c*`ISK_LROW_W+:`ISK_LROW_W]),
          .st_wdata      (st_wdata[c*ROW_W+:ROW_W]),
          .st_rdata      (st_rdata[c*ROW_W+:ROW_W]),
          .step_req      (step_req_ctx[c]),
          .step_grant    (step_grant_ctx[c]),
          .step_kind     (step_kind[c]),
          .step_first    (step_first[c]),
          .step_chunk0   (step_chunk0[c]),
          .step_last     (step_last[c]),
          .step_base     (step_base[c*POS_W+:POS_W]),
          .step_size     (step_size[c*SIZE_W+:SIZE_W]),
          .step_start    (step_start[c*POS_W+:POS_W]),
          .s1_x          (ctx_s1_x[c*ROW_W+:ROW_W]),
          .s1_y          (ctx_s1_y[c*WORD_W+:WORD_W]),
          .s1_launch     (ctx_s1_launch[c]),
          .s1_first      (ctx_s1_first[c]),
          .s1_b          (ctx_s1_b[c*WORD_W+:WORD_W]),
          .mprime        (ctx_mprime[c*WORD_W+:WORD_W]),
          .mi_valid      (mi_valid && mi_lctx == c),
          .mi_value      (mi_value),
          .row_rd_base   (row_rd_base[c*POS_W+:POS_W]),
          .row_rd_size   (row_rd_size[c*SIZE_W+:SIZE_W]),
          .row_rd_start  (row_rd_start[c*POS_W+:POS_W]),
          .row_rd_sum    (row_rd_sum[c*ROW_W+:ROW_W]),
          .row_rd_carry  (row_rd_carry[c*ROW_W+:ROW_W]),
          .row_wr_valid  (row_wr_valid[c]),
          .row_wr_start  (row_wr_start[c*POS_W+:POS_W]),
          .row_wr_sum    (row_wr_sum[c*ROW_W+:ROW_W]),
          .row_wr_carry  (row_wr_carry[c*ROW_W+:ROW_W]),
          .top_sum       (top_sum[c*HIGH_W+:HIGH_W]),
          .top_carry     (top_carry[c*HIGH_W+:HIGH_W]),
          .low_cin       (low_cin[c]),
          .m_rd_valid    (rd_valid[c]),
          .m_rd_ready    (rd_ready[c]),
          .m_rd_reg      (rd_reg[c*REG_IDX_W+:REG_IDX_W]),
          .m_rd_beat     (rd_beat[c*BEAT_IDX_W+:BEAT_IDX_W]),
          .m_rd_final    (rd_final[c]),
          .m_rd_rsp_valid(rsp_valid[c]),
          .m_rd_rsp_data (m_rd_rsp_data),
          .m_wr_valid    (wr_valid[c]),
          .m_wr_ready    (wr_ready[c]),
          .m_wr_reg      (wr_reg[c*REG_IDX_W+:REG_IDX_W]),
          .m_wr_beat     (wr_beat[c*BEAT_IDX_W+:BEAT_IDX_W]),
          .m_wr_data     (wr_data[c*ROW_W+:ROW_W]),
          .m_wr_final    (wr_final[c]),
          .done_valid    (ctx_done[c]),
          .done_slot     (ctx_done_slot[c*SLOT_W+:SLOT_W]),
          .done_fmask    (ctx_done_fmask[c*`ISK_FLAGS_W+:`ISK_FLAGS_W]),
          .done_fval     (ctx_done_fval[c*`ISK_FLAGS_W+:`ISK_FLAGS_W])
      );

      // Note each context taking an LBIND
      assign ctx_bind[c] = s_valid && s_lctx == c && ctx_ready[c] && s_op == `ISK_UOP_LBIND;
    end
  endgenerate

  // Every long operation keeps its one flag at immediate bit 0
  wire unused_imm = |s_imm[`ISK_LIMM_W-1:1];

  assign long_ready   = ctx_ready;
  assign product_busy = |ctx_busy;

  // Store halves, the upper one driven by long context 0 while it holds the whole store
  wire [`ISK_LROW_W-1:0] row0 = st_row[0+:`ISK_LROW_W];
  wire [`ISK_LROW_W-1:0] row1 = st_row[`ISK_LROW_W+:`ISK_LROW_W];
  wire row0_high = row0 >= HALF_ROWS;
  wire [`ISK_LROW_W-1:0] row0_upper = row0 - HALF_ROWS;
  wire [`ISK_LROW_W-1:0] row1_upper = row1 - HALF_ROWS;
  wire unused_upper = row0_upper[`ISK_LROW_W-1] ^ row1_upper[`ISK_LROW_W-1];
  wire upper_whole = ctx_whole[0];
  wire unused_whole = ctx_whole[1];
  wire [ROW_W-1:0] half0_rdata;
  wire [ROW_W-1:0] half1_rdata;
  reg row0_high_reg;

  isk_ram_sp #(
      .DEPTH (`ISK_LSTORE_HALF_ROWS),
      .WIDTH (ROW_W),
      .ADDR_W(HALF_ADDR_W)
  ) u_half0 (
      .clk  (clk),
      .en   (st_en[0] && !row0_high),
      .we   (st_we[0]),
      .addr (row0[HALF_ADDR_W-1:0]),
      .wdata(st_wdata[0+:ROW_W]),
      .rdata(half0_rdata)
  );

  isk_ram_sp #(
      .DEPTH (`ISK_LSTORE_HALF_ROWS),
      .WIDTH (ROW_W),
      .ADDR_W(HALF_ADDR_W)
  ) u_half1 (
      .clk  (clk),
      .en   (upper_whole ? st_en[0] && row0_high : st_en[1]),
      .we   (upper_whole ? st_we[0] : st_we[1]),
      .addr (upper_whole ? row0_upper[HALF_ADDR_W-1:0] : row1_upper[HALF_ADDR_W-1:0]),
      .wdata(upper_whole ? st_wdata[0+:ROW_W] : st_wdata[ROW_W+:ROW_W]),
      .rdata(half1_rdata)
  );

  always @(posedge clk) begin
    if (st_en[0] && !st_we[0]) row0_high_reg <= row0_high;
  end

  assign st_rdata = {half1_rdata, row0_high_reg ? half1_rdata : half0_rdata};

  // Accumulator banks
  reg  step_ptr_reg;
  wire step_pick = step_req_ctx[1] && (!step_req_ctx[0] || step_ptr_reg);
  assign step_req       = |step_req_ctx;
  assign step_grant_ctx = {step_grant && step_pick, step_grant && !step_pick};

  always @(posedge clk) begin
    if (!rst_n) begin
      step_ptr_reg <= 1'b0;
    end else if (step_grant) begin
      step_ptr_reg <= !step_pick;
    end
  end

  // Carry the step to the accumulator read, four cycles after the grant
  localparam integer INFO_W = 1 + 4 + POS_W + SIZE_W + POS_W;
  localparam integer INFO_STAGES = 4;
  reg info_valid_reg[0:INFO_STAGES-1];
  reg [INFO_W-1:0] info_reg[0:INFO_STAGES-1];
  wire [INFO_W-1:0] grant_info = {
    step_pick,
    step_kind[step_pick],
    step_first[step_pick],
    step_chunk0[step_pick],
    step_last[step_pick],
    step_base[step_pick*POS_W+:POS_W],
    step_size[step_pick*SIZE_W+:SIZE_W],
    step_start[step_pick*POS_W+:POS_W]
  };
  integer stage;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (stage = 0; stage < INFO_STAGES; stage = stage + 1) info_valid_reg[stage] <= 1'b0;
    end else begin
      info_valid_reg[0] <= step_grant;
      for (stage = 1; stage < INFO_STAGES; stage = stage + 1) begin
        info_valid_reg[stage] <= info_valid_reg[stage-1];
      end
    end
    info_reg[0] <= grant_info;
    for (stage = 1; stage < INFO_STAGES; stage = stage + 1) info_reg[stage] <= info_reg[stage-1];
  end

  wire [INFO_W-1:0] read_info = info_reg[INFO_STAGES-1];

  isk_mmul_tacc #(
      .WORD_W(WORD_W),
      .POS_W (POS_W),
      .SIZE_W(SIZE_W),
      .HIGH_W(HIGH_W)
  ) u_tacc (
      .clk           (clk),
      .rst_n         (rst_n),
      .step_rd_valid (info_valid_reg[INFO_STAGES-1]),
      .step_rd_ctx   (read_info[INFO_W-1]),
      .step_rd_kind  (read_info[INFO_W-2]),
      .step_rd_first (read_info[INFO_W-3]),
      .step_rd_chunk0(read_info[INFO_W-4]),
      .step_rd_last  (read_info[INFO_W-5]),
      .step_rd_base  (read_info[SIZE_W+POS_W+:POS_W]),
      .step_rd_size  (read_info[POS_W+:SIZE_W]),
      .step_rd_start (read_info[0+:POS_W]),
      .prod_sum      (prod_sum),
      .prod_carry    (prod_carry),
      .top_sum       (top_sum),
      .top_carry     (top_carry),
      .low_cin       (low_cin),
      .low_sum       (low_sum),
      .low_carry     (low_carry),
      .row_rd_base   (row_rd_base),
      .row_rd_size   (row_rd_size),
      .row_rd_start  (row_rd_start),
      .row_rd_sum    (row_rd_sum),
      .row_rd_carry  (row_rd_carry),
      .row_wr_valid  (row_wr_valid),
      .row_wr_start  (row_wr_start),
      .row_wr_sum    (row_wr_sum),
      .row_wr_carry  (row_wr_carry)
  );

  // Select the operands of the granted context
  reg s1_lctx_reg;
  always @(posedge clk) s1_lctx_reg <= step_pick;

  assign s1_lctx    = s1_lctx_reg;
  assign s1_x       = ctx_s1_x[s1_lctx_reg*ROW_W+:ROW_W];
  assign s1_y       = ctx_s1_y[s1_lctx_reg*WORD_W+:WORD_W];
  assign s1_launch  = ctx_s1_launch[s1_lctx_reg];
  assign s1_first   = ctx_s1_first[s1_lctx_reg];
  assign s1_b       = ctx_s1_b[s1_lctx_reg*WORD_W+:WORD_W];
  assign s1_mprime  = ctx_mprime[s1_lctx_reg*WORD_W+:WORD_W];
  assign s1_t_sum   = low_sum[s1_lctx_reg*WORD_W+:WORD_W];
  assign s1_t_carry = low_carry[s1_lctx_reg*WORD_W+:WORD_W];
  assign s1_t_cin   = low_cin[s1_lctx_reg];

  // Share the read port, holding a refused request
  reg  rd_lock_reg;
  reg  rd_owner_reg;
  wire rd_owner = rd_lock_reg ? rd_owner_reg : !rd_valid[0];
  assign m_rd_valid = rd_valid[rd_owner];
  assign m_rd_slot  = ctx_slot[rd_owner*SLOT_W+:SLOT_W];
  assign m_rd_reg   = rd_reg[rd_owner*REG_IDX_W+:REG_IDX_W];
  assign m_rd_beat  = rd_beat[rd_owner*BEAT_IDX_W+:BEAT_IDX_W];
  assign m_rd_final = rd_final[rd_owner];
  assign rd_ready   = {m_rd_ready && rd_owner, m_rd_ready && !rd_owner};

  // Share the write port the same way
  reg  wr_lock_reg;
  reg  wr_owner_reg;
  wire wr_owner = wr_lock_reg ? wr_owner_reg : !wr_valid[0];
  assign m_wr_valid = wr_valid[wr_owner];
  assign m_wr_slot  = ctx_slot[wr_owner*SLOT_W+:SLOT_W];
  assign m_wr_reg   = wr_reg[wr_owner*REG_IDX_W+:REG_IDX_W];
  assign m_wr_beat  = wr_beat[wr_owner*BEAT_IDX_W+:BEAT_IDX_W];
  assign m_wr_data  = wr_data[wr_owner*ROW_W+:ROW_W];
  assign m_wr_final = wr_final[wr_owner];
  assign wr_ready   = {m_wr_ready && wr_owner, m_wr_ready && !wr_owner};

  // Track read data in flight
  reg [RD_LAT-1:0] rsp_valid_reg;
  reg [RD_LAT-1:0] rsp_ctx_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_lock_reg   <= 1'b0;
      rd_owner_reg  <= 1'b0;
      wr_lock_reg   <= 1'b0;
      wr_owner_reg  <= 1'b0;
      rsp_valid_reg <= {RD_LAT{1'b0}};
      rsp_ctx_reg   <= {RD_LAT{1'b0}};
    end else begin
      rd_lock_reg   <= m_rd_valid && !m_rd_ready;
      rd_owner_reg  <= rd_owner;
      wr_lock_reg   <= m_wr_valid && !m_wr_ready;
      wr_owner_reg  <= wr_owner;
      rsp_valid_reg <= {rsp_valid_reg[RD_LAT-2:0], m_rd_valid && m_rd_ready};
      rsp_ctx_reg   <= {rsp_ctx_reg[RD_LAT-2:0], rd_owner};
    end
  end

  assign rsp_expected = rsp_valid_reg[RD_LAT-1];
  assign rsp_valid = {
    rsp_valid_reg[RD_LAT-1] && rsp_ctx_reg[RD_LAT-1],
    rsp_valid_reg[RD_LAT-1] && !rsp_ctx_reg[RD_LAT-1]
  };

  // Hold each context's done until the lane's done port is free
  reg [1:0] pend_reg;
  reg [SLOT_W-1:0] pend_slot_reg[0:1];
  reg [`ISK_FLAGS_W-1:0] pend_fmask_reg[0:1];
  reg [`ISK_FLAGS_W-1:0] pend_fval_reg[0:1];
  wire done_pick = !pend_reg[0];
  wire done_take = done_valid && done_ready;
  integer k;
  always @(posedge clk) begin
    if (!rst_n) begin
      pend_reg <= 2'b00;
    end else begin
      for (k = 0; k < 2; k = k + 1) begin
        if (ctx_done[k]) begin
          pend_reg[k] <= 1'b1;
        end else if (done_take && done_pick == k[0]) begin
          pend_reg[k] <= 1'b0;
        end
      end
    end
    for (k = 0; k < 2; k = k + 1) begin
      if (ctx_done[k]) begin
        pend_slot_reg[k]  <= ctx_done_slot[k*SLOT_W+:SLOT_W];
        pend_fmask_reg[k] <= ctx_done_fmask[k*`ISK_FLAGS_W+:`ISK_FLAGS_W];
        pend_fval_reg[k]  <= ctx_done_fval[k*`ISK_FLAGS_W+:`ISK_FLAGS_W];
      end
    end
  end

  assign done_valid = |pend_reg;
  assign done_slot  = pend_slot_reg[done_pick];
  assign done_fmask = pend_fmask_reg[done_pick];
  assign done_fval  = pend_fval_reg[done_pick];

endmodule
