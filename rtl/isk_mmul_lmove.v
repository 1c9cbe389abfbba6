// Long context operand memory moves
`include "isk_defs.vh"

module isk_mmul_lmove #(
    parameter integer WORD_W     = 64,
    parameter integer REG_IDX_W  = 5,
    parameter integer BEAT_IDX_W = 2
) (
    input wire clk,
    input wire rst_n,

    // current micro-op
    input wire                  start,
    input wire                  run_bind,
    input wire                  run_mvi,
    input wire                  run_mvo,
    input wire [`ISK_LNW_W-1:0] nw,
    input wire [           3:0] last_row,
    input wire [           4:0] row,
    input wire [ REG_IDX_W-1:0] srca,
    input wire [ REG_IDX_W-1:0] dst,

    // LMVI rows toward the store
    output wire [         4:0] mvi_back,
    output reg  [4*WORD_W-1:0] mvi_row,
    output reg                 mvi_high,

    // LMVO rows from the store, read data a cycle after the request
    output wire                mvo_issue,
    output wire                mvo_done,
    input  wire [4*WORD_W-1:0] st_rdata,

    // operand memory read
    output wire                  m_rd_valid,
    input  wire                  m_rd_ready,
    output wire [ REG_IDX_W-1:0] m_rd_reg,
    output wire [BEAT_IDX_W-1:0] m_rd_beat,
    output wire                  m_rd_final,
    input  wire                  m_rd_rsp_valid,
    input  wire [  4*WORD_W-1:0] m_rd_rsp_data,

    // operand memory write
    output wire                  m_wr_valid,
    input  wire                  m_wr_ready,
    output wire [ REG_IDX_W-1:0] m_wr_reg,
    output wire [BEAT_IDX_W-1:0] m_wr_beat,
    output wire [  4*WORD_W-1:0] m_wr_data,
    output wire                  m_wr_final
);

  localparam integer ROW_W = 4 * WORD_W;

  // Operand memory reads of LBIND and LMVI
  reg [4:0] rd_issue_reg;
  reg [4:0] rd_back_reg;
  wire rd_active = (run_bind && rd_issue_reg == 5'd0) || (run_mvi && !rd_issue_reg[4]);
  assign m_rd_valid = rd_active;
  assign m_rd_reg   = srca + {{(REG_IDX_W - 3) {1'b0}}, rd_issue_reg[3:1]};
  assign m_rd_beat  = {{(BEAT_IDX_W - 1) {1'b0}}, rd_issue_reg[0]};
  assign m_rd_final = run_bind || rd_issue_reg[0];
  wire rd_take = m_rd_valid && m_rd_ready;
  assign mvi_back = rd_back_reg;

  // Mask words from N up and look for them
  reg     [6:0] word_index;
  integer       w;
  always @* begin
    mvi_row  = m_rd_rsp_data;
    mvi_high = 1'b0;
    for (w = 0; w < 4; w = w + 1) begin
      word_index = {1'b0, rd_back_reg[3:0], w[1:0]};
      if (word_index >= nw) begin
        mvi_row[w*WORD_W+:WORD_W] = {WORD_W{1'b0}};
        mvi_high = mvi_high || m_rd_rsp_data[w*WORD_W+:WORD_W] != {WORD_W{1'b0}};
      end
    end
  end

  // LMVO beats through a four-entry buffer, so that reads never wait for the write grant
  reg [ROW_W-1:0] mvo_buf_reg[0:3];
  reg [1:0] mvo_wr_ptr_reg;
  reg [1:0] mvo_rd_ptr_reg;
  reg [2:0] mvo_fill_reg;
  reg mvo_flight_reg;
  reg [4:0] mvo_sent_reg;
  assign mvo_issue = run_mvo && !row[4] && row[3:0] <= last_row &&
      (mvo_fill_reg + {2'b00, mvo_flight_reg}) < 3'd3;
  wire mvo_pop = m_wr_valid && m_wr_ready;
  assign mvo_done   = mvo_pop && mvo_sent_reg[3:0] == last_row;
  assign m_wr_valid = run_mvo && mvo_fill_reg != 3'd0;
  assign m_wr_reg   = dst + {{(REG_IDX_W - 3) {1'b0}}, mvo_sent_reg[3:1]};
  assign m_wr_beat  = {{(BEAT_IDX_W - 1) {1'b0}}, mvo_sent_reg[0]};
  assign m_wr_final = mvo_sent_reg[0] || mvo_sent_reg[3:0] == last_row;
  assign m_wr_data  = mvo_buf_reg[mvo_rd_ptr_reg];

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_issue_reg   <= 5'd0;
      rd_back_reg    <= 5'd0;
      mvo_wr_ptr_reg <= 2'd0;
      mvo_rd_ptr_reg <= 2'd0;
      mvo_fill_reg   <= 3'd0;
      mvo_flight_reg <= 1'b0;
      mvo_sent_reg   <= 5'd0;
    end else begin
      if (start) begin
        rd_issue_reg <= 5'd0;
        rd_back_reg  <= 5'd0;
        mvo_sent_reg <= 5'd0;
      end

      // Read m' and the word count
      if (run_bind && rd_take) rd_issue_reg <= 5'd1;

      // Read all sixteen beats
      if (run_mvi) begin
        if (rd_take) rd_issue_reg <= rd_issue_reg + 1'b1;
        if (m_rd_rsp_valid) rd_back_reg <= rd_back_reg + 1'b1;
      end

      // Buffer each row read and send it as a beat
      if (run_mvo) begin
        mvo_flight_reg <= mvo_issue;
        if (mvo_flight_reg) begin
          mvo_buf_reg[mvo_wr_ptr_reg] <= st_rdata;
          mvo_wr_ptr_reg <= mvo_wr_ptr_reg + 1'b1;
        end
        if (mvo_pop) begin
          mvo_rd_ptr_reg <= mvo_rd_ptr_reg + 1'b1;
          mvo_sent_reg   <= mvo_sent_reg + 1'b1;
        end
        mvo_fill_reg <= mvo_fill_reg + {2'b00, mvo_flight_reg} - {2'b00, mvo_pop};
      end
    end
  end

endmodule
