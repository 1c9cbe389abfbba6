// DMA load register write-back
`include "isk_defs.vh"

module isk_dma_writeback #(
    parameter integer LD_CTXS = 4
) (
    input wire clk,
    input wire rst_n,

    // finished load contexts
    input  wire [                LD_CTXS-1:0] s_done_req,
    input  wire [    LD_CTXS*`ISK_SLOT_W-1:0] s_slot,
    input  wire [ LD_CTXS*`ISK_REG_IDX_W-1:0] s_dst,
    input  wire [              2*LD_CTXS-1:0] s_kind,
    input  wire [      LD_CTXS*`ISK_NW_W-1:0] s_nw,
    input  wire [     LD_CTXS*`ISK_REG_W-1:0] s_acc,
    input  wire [                LD_CTXS-1:0] s_err,
    input  wire [                LD_CTXS-1:0] s_range,
    input  wire [  LD_CTXS*`ISK_STATUS_W-1:0] s_status,
    input  wire [LD_CTXS*`ISK_DESC_LEN_W-1:0] s_dig_len,
    output wire                               m_pick,
    output wire [                        1:0] m_pick_ctx,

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

    // context freed
    output wire m_ld_free,

    // load completion
    output wire                     m_done_valid,
    input  wire                     m_done_ready,
    output wire [  `ISK_SLOT_W-1:0] m_done_slot,
    output wire [`ISK_STATUS_W-1:0] m_done_status
);

  localparam [1:0] OUT_IDLE = 2'd0;
  localparam [1:0] OUT_WRITE = 2'd1;
  localparam [1:0] OUT_DONE = 2'd2;

  integer i;

  // context fields by number
  wire [`ISK_SLOT_W-1:0] ctx_slot[0:LD_CTXS-1];
  wire [`ISK_REG_IDX_W-1:0] ctx_dst[0:LD_CTXS-1];
  wire [1:0] ctx_kind[0:LD_CTXS-1];
  wire [`ISK_NW_W-1:0] ctx_nw[0:LD_CTXS-1];
  wire [`ISK_REG_W-1:0] ctx_acc[0:LD_CTXS-1];
  wire ctx_err[0:LD_CTXS-1];
  wire ctx_range[0:LD_CTXS-1];
  wire [`ISK_STATUS_W-1:0] ctx_status[0:LD_CTXS-1];
  wire [`ISK_DESC_LEN_W-1:0] ctx_dig_len[0:LD_CTXS-1];

  genvar c;
  generate
    for (c = 0; c < LD_CTXS; c = c + 1) begin : g_ctx
      assign ctx_slot[c] = s_slot[`ISK_SLOT_W*c+:`ISK_SLOT_W];
      assign ctx_dst[c] = s_dst[`ISK_REG_IDX_W*c+:`ISK_REG_IDX_W];
      assign ctx_kind[c] = s_kind[2*c+:2];
      assign ctx_nw[c] = s_nw[`ISK_NW_W*c+:`ISK_NW_W];
      assign ctx_acc[c] = s_acc[`ISK_REG_W*c+:`ISK_REG_W];
      assign ctx_err[c] = s_err[c];
      assign ctx_range[c] = s_range[c];
      assign ctx_status[c] = s_status[`ISK_STATUS_W*c+:`ISK_STATUS_W];
      assign ctx_dig_len[c] = s_dig_len[`ISK_DESC_LEN_W*c+:`ISK_DESC_LEN_W];
    end
  endgenerate

  // write-back state
  reg [1:0] out_state_reg;
  reg [LD_CTXS-1:0] out_last_reg;
  reg [`ISK_REG_W-1:0] out_data_reg;
  reg [`ISK_SLOT_W-1:0] out_slot_reg;
  reg [`ISK_REG_IDX_W-1:0] out_dst_reg;
  reg [`ISK_BEAT_IDX_W-1:0] out_beat_reg;
  reg [`ISK_BEAT_IDX_W-1:0] out_last_beat_reg;
  reg [`ISK_STATUS_W-1:0] out_status_reg;
  reg dig_valid_reg;
  reg [`ISK_SLOT_W-1:0] dig_slot_reg;
  reg [`ISK_DESC_LEN_W-1:0] dig_len_reg;
  reg ld_free_reg;

  // pick a finished context for write-back
  reg [LD_CTXS-1:0] done_above;
  reg [LD_CTXS-1:0] done_masked;
  reg [1:0] out_ctx;
  always @(*) begin
    done_above[0] = 1'b0;
    for (i = 1; i < LD_CTXS; i = i + 1) begin
      done_above[i] = done_above[i-1] | out_last_reg[i-1];
    end
    done_masked = s_done_req & done_above;
    if (done_masked == 0) done_masked = s_done_req;
    out_ctx = 2'd0;
    for (i = LD_CTXS - 1; i >= 0; i = i - 1) begin
      if (done_masked[i]) out_ctx = i[1:0];
    end
  end

  wire out_pick = (out_state_reg == OUT_IDLE) && (s_done_req != 0);

  // mask words from nw up, keep all nine for raw
  wire [1:0] pick_kind = ctx_kind[out_ctx];
  wire [`ISK_NW_W-1:0] pick_nw = (pick_kind == `ISK_LD_KIND_RAW) ? `ISK_WORDS :
      (ctx_nw[out_ctx] == 0) ? 4'd1 : ctx_nw[out_ctx];
  reg [`ISK_REG_W-1:0] pick_data;
  always @(*) begin
    for (i = 0; i < `ISK_WORDS; i = i + 1) begin
      pick_data[`ISK_WORD_W*i+:`ISK_WORD_W] = (i < pick_nw) ?
          ctx_acc[out_ctx][`ISK_WORD_W*i+:`ISK_WORD_W] : {`ISK_WORD_W{1'b0}};
    end
  end

  wire [`ISK_NW_W-1:0] pick_nw_up = pick_nw + 4'd3;
  wire [`ISK_BEAT_IDX_W-1:0] pick_last_beat = pick_nw_up[3:2] - 1'b1;

  reg [`ISK_STATUS_W-1:0] pick_status;
  always @(*) begin
    if (ctx_err[out_ctx]) pick_status = `ISK_ST_BUS_ERROR;
    else if (ctx_status[out_ctx] != `ISK_ST_OK) pick_status = ctx_status[out_ctx];
    else if (ctx_range[out_ctx])
      pick_status = (pick_kind == `ISK_LD_KIND_SIG) ? `ISK_ST_SIG_INVALID : `ISK_ST_RANGE;
    else pick_status = `ISK_ST_OK;
  end

  // write the register back and report done
  wire wr_hs = m_wr_valid && m_wr_ready;
  wire wr_final = (out_beat_reg == out_last_beat_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      out_state_reg <= OUT_IDLE;
      out_last_reg <= 0;
      out_slot_reg <= 0;
      out_dst_reg <= 0;
      out_beat_reg <= 0;
      out_last_beat_reg <= 0;
      out_status_reg <= 0;
      dig_valid_reg <= 1'b0;
      dig_slot_reg <= 0;
      dig_len_reg <= 0;
      ld_free_reg <= 1'b0;
    end else begin
      dig_valid_reg <= 1'b0;
      ld_free_reg   <= 1'b0;
      case (out_state_reg)
        OUT_IDLE: begin
          if (out_pick) begin
            out_state_reg <= OUT_WRITE;
            out_last_reg <= 0;
            out_last_reg[out_ctx] <= 1'b1;
            out_slot_reg <= ctx_slot[out_ctx];
            out_dst_reg <= ctx_dst[out_ctx];
            out_beat_reg <= 0;
            out_last_beat_reg <= pick_last_beat;
            out_status_reg <= pick_status;
            dig_valid_reg <= (pick_kind == `ISK_LD_KIND_DIGEST);
            dig_slot_reg <= ctx_slot[out_ctx];
            dig_len_reg <= ctx_dig_len[out_ctx];
            ld_free_reg <= 1'b1;
          end else begin
            out_last_reg <= 0;
          end
        end
        OUT_WRITE: begin
          if (wr_hs) begin
            out_beat_reg <= out_beat_reg + 1'b1;
            if (wr_final) out_state_reg <= OUT_DONE;
          end
        end
        default: begin
          if (m_done_ready) out_state_reg <= OUT_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (out_pick) out_data_reg <= pick_data;
  end

  assign m_wr_valid = (out_state_reg == OUT_WRITE);
  assign m_wr_slot = out_slot_reg;
  assign m_wr_reg = out_dst_reg;
  assign m_wr_beat = out_beat_reg;
  assign m_wr_data = (out_beat_reg == 2'd0) ? out_data_reg[0+:`ISK_BEAT_W] :
      (out_beat_reg == 2'd1) ? out_data_reg[`ISK_BEAT_W+:`ISK_BEAT_W] :
      {{(3 * `ISK_BEAT_W - `ISK_REG_W) {1'b0}}, out_data_reg[`ISK_REG_W-1:2*`ISK_BEAT_W]};
  assign m_wr_final = wr_final;

  assign m_dig_valid = dig_valid_reg;
  assign m_dig_slot = dig_slot_reg;
  assign m_dig_len = dig_len_reg;

  assign m_ld_free = ld_free_reg;

  assign m_done_valid = (out_state_reg == OUT_DONE);
  assign m_done_slot = out_slot_reg;
  assign m_done_status = out_status_reg;

  assign m_pick = out_pick;
  assign m_pick_ctx = out_ctx;

  // tie off bits that carry no information here
  wire unused_bits = &{1'b0, pick_nw_up[1:0]};

endmodule
