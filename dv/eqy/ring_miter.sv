// Ring original against mutant from reset, outputs and state compared
`include "isk_defs.vh"

`define SAME(x) (g.x == t.x)

// Free inputs are ports of this top module, shared by both copies.
module ring_miter #(
    parameter int RINGS  = `ISK_RINGS,
    parameter int SLOTS  = `ISK_SLOTS,
    parameter int RING_W = `ISK_RING_W,
    parameter int SLOT_W = `ISK_SLOT_W
) (
    input logic clk,
    input logic rst_n,
    input logic [RINGS*`ISK_AXI_ADDR_W-1:0] cfg_sq_base,
    input logic [RINGS*`ISK_AXI_ADDR_W-1:0] cfg_cq_base,
    input logic [RINGS*`ISK_RING_IDX_W-1:0] cfg_size,
    input logic [RINGS*`ISK_RING_IDX_W-1:0] cfg_prod,
    input logic [RINGS-1:0] cfg_level,
    input logic [RINGS*4-1:0] cfg_weight,
    input logic [RINGS*4-1:0] cfg_limit,
    input logic [RINGS-1:0] ctl_enable_set,
    input logic [RINGS-1:0] ctl_enable_clr,
    input logic [RINGS-1:0] ctl_abort,
    input logic [RINGS-1:0] ctl_idx_clear,
    input logic [RINGS-1:0] ring_long,
    input logic [`ISK_LONG_LIMIT_W-1:0] long_limit,
    input logic m_fetch_ready,
    input logic s_desc_wr_valid,
    input logic [SLOT_W-1:0] s_desc_wr_slot,
    input logic [1:0] s_desc_wr_beat,
    input logic [`ISK_AXI_DATA_W-1:0] s_desc_wr_data,
    input logic s_desc_done_valid,
    input logic [SLOT_W-1:0] s_desc_done_slot,
    input logic s_desc_done_error,
    input logic [SLOT_W-1:0] s_desc_rd_slot,
    input logic m_start_ready,
    input logic s_job_done_valid,
    input logic [SLOT_W-1:0] s_job_done_slot,
    input logic [`ISK_STATUS_W-1:0] s_job_done_status,
    input logic m_cpl_ready,
    input logic s_cpl_done_valid,
    input logic [RING_W-1:0] s_cpl_done_ring,
    input logic s_cpl_done_error,
    input logic [1:0] s_cpl_done_resp,
    input logic [`ISK_AXI_ADDR_W-1:0] s_cpl_done_addr,
    input logic s_rd_err_valid,
    input logic [SLOT_W-1:0] s_rd_err_slot,
    input logic [1:0] s_rd_err_resp,
    input logic [`ISK_AXI_ADDR_W-1:0] s_rd_err_addr,
    input logic s_wr_err_valid,
    input logic [SLOT_W-1:0] s_wr_err_slot,
    input logic [1:0] s_wr_err_resp,
    input logic [`ISK_AXI_ADDR_W-1:0] s_wr_err_addr
);

  // Reset in the first cycle
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb if (!started) assume (!rst_n);

  // Outputs of both copies
  localparam int OUT_W = RINGS * (2 * `ISK_RING_IDX_W + 2 + 5 + 2) + 1 + SLOT_W + `ISK_AXI_ADDR_W +
      `ISK_DESC_W + 1 + SLOT_W + RING_W + `ISK_OPC_W + `ISK_CTX_W + `ISK_KEY_SLOT_W + 8 + 8 + 1 +
      SLOTS +
      1 + RING_W + `ISK_AXI_ADDR_W + `ISK_CPL_W;

  // Output field positions
  localparam int P_START = RINGS * (2 * `ISK_RING_IDX_W + 9) + 1 + SLOT_W + `ISK_AXI_ADDR_W + `ISK_DESC_W;
  localparam int P_CTX = P_START + 1 + SLOT_W + RING_W + `ISK_OPC_W;
  localparam int P_KILL = P_CTX + `ISK_CTX_W + `ISK_KEY_SLOT_W + 8 + 8;
  localparam int P_CPL = P_KILL + 1 + SLOTS;

  wire [OUT_W-1:0] g_out;
  wire [OUT_W-1:0] t_out;
  wire [SLOT_W:0] g_used;
  wire [SLOT_W:0] t_used;

  isk_ring g (
      .clk, .rst_n, .cfg_sq_base, .cfg_cq_base, .cfg_size, .cfg_prod, .cfg_level, .cfg_weight,
      .cfg_limit, .ctl_enable_set, .ctl_enable_clr, .ctl_abort, .ctl_idx_clear, .ring_long, .long_limit,
      .m_fetch_ready,
      .s_desc_wr_valid, .s_desc_wr_slot, .s_desc_wr_beat, .s_desc_wr_data, .s_desc_done_valid,
      .s_desc_done_slot, .s_desc_done_error, .s_desc_rd_slot, .m_start_ready, .s_job_done_valid,
      .s_job_done_slot, .s_job_done_status, .m_cpl_ready, .s_cpl_done_valid, .s_cpl_done_ring,
      .s_cpl_done_error, .s_cpl_done_resp, .s_cpl_done_addr, .s_rd_err_valid, .s_rd_err_slot,
      .s_rd_err_resp, .s_rd_err_addr, .s_wr_err_valid, .s_wr_err_slot, .s_wr_err_resp,
      .s_wr_err_addr,
      .sts_fetch(g_out[0+:RINGS*`ISK_RING_IDX_W]),
      .sts_comp(g_out[RINGS*`ISK_RING_IDX_W+:RINGS*`ISK_RING_IDX_W]),
      .sts_state(g_out[2*RINGS*`ISK_RING_IDX_W+:RINGS*2]),
      .sts_inflight(g_out[RINGS*(2*`ISK_RING_IDX_W+2)+:RINGS*5]),
      .evt_cpl(g_out[RINGS*(2*`ISK_RING_IDX_W+7)+:RINGS]),
      .evt_cpl_error(g_out[RINGS*(2*`ISK_RING_IDX_W+8)+:RINGS]),
      .m_fetch_valid(g_out[RINGS*(2*`ISK_RING_IDX_W+9)]),
      .m_fetch_slot(g_out[RINGS*(2*`ISK_RING_IDX_W+9)+1+:SLOT_W]),
      .m_fetch_addr(g_out[RINGS*(2*`ISK_RING_IDX_W+9)+1+SLOT_W+:`ISK_AXI_ADDR_W]),
      .s_desc_rd_data(g_out[RINGS*(2*`ISK_RING_IDX_W+9)+1+SLOT_W+`ISK_AXI_ADDR_W+:`ISK_DESC_W]),
      .m_start_valid(g_out[P_START]),
      .m_start_slot(g_out[P_START+1+:SLOT_W]),
      .m_start_ring(g_out[P_START+1+SLOT_W+:RING_W]),
      .m_start_opcode(g_out[P_START+1+SLOT_W+RING_W+:`ISK_OPC_W]),
      .m_start_ctx(g_out[P_CTX+:`ISK_CTX_W]),
      .m_start_key(g_out[P_CTX+`ISK_CTX_W+:`ISK_KEY_SLOT_W]),
      .m_start_flags(g_out[P_CTX+`ISK_CTX_W+`ISK_KEY_SLOT_W+:8]),
      .m_start_cofactor(g_out[P_CTX+`ISK_CTX_W+`ISK_KEY_SLOT_W+8+:8]),
      .m_kill_valid(g_out[P_KILL]),
      .m_kill_mask(g_out[P_KILL+1+:SLOTS]),
      .m_cpl_valid(g_out[P_CPL]),
      .m_cpl_ring(g_out[P_CPL+1+:RING_W]),
      .m_cpl_addr(g_out[P_CPL+1+RING_W+:`ISK_AXI_ADDR_W]),
      .m_cpl_data(g_out[P_CPL+1+RING_W+`ISK_AXI_ADDR_W+:`ISK_CPL_W]),
      .long_used(g_used)
  );

  isk_ring_gate t (
      .clk, .rst_n, .cfg_sq_base, .cfg_cq_base, .cfg_size, .cfg_prod, .cfg_level, .cfg_weight,
      .cfg_limit, .ctl_enable_set, .ctl_enable_clr, .ctl_abort, .ctl_idx_clear, .ring_long, .long_limit,
      .m_fetch_ready,
      .s_desc_wr_valid, .s_desc_wr_slot, .s_desc_wr_beat, .s_desc_wr_data, .s_desc_done_valid,
      .s_desc_done_slot, .s_desc_done_error, .s_desc_rd_slot, .m_start_ready, .s_job_done_valid,
      .s_job_done_slot, .s_job_done_status, .m_cpl_ready, .s_cpl_done_valid, .s_cpl_done_ring,
      .s_cpl_done_error, .s_cpl_done_resp, .s_cpl_done_addr, .s_rd_err_valid, .s_rd_err_slot,
      .s_rd_err_resp, .s_rd_err_addr, .s_wr_err_valid, .s_wr_err_slot, .s_wr_err_resp,
      .s_wr_err_addr,
      .sts_fetch(t_out[0+:RINGS*`ISK_RING_IDX_W]),
      .sts_comp(t_out[RINGS*`ISK_RING_IDX_W+:RINGS*`ISK_RING_IDX_W]),
      .sts_state(t_out[2*RINGS*`ISK_RING_IDX_W+:RINGS*2]),
      .sts_inflight(t_out[RINGS*(2*`ISK_RING_IDX_W+2)+:RINGS*5]),
      .evt_cpl(t_out[RINGS*(2*`ISK_RING_IDX_W+7)+:RINGS]),
      .evt_cpl_error(t_out[RINGS*(2*`ISK_RING_IDX_W+8)+:RINGS]),
      .m_fetch_valid(t_out[RINGS*(2*`ISK_RING_IDX_W+9)]),
      .m_fetch_slot(t_out[RINGS*(2*`ISK_RING_IDX_W+9)+1+:SLOT_W]),
      .m_fetch_addr(t_out[RINGS*(2*`ISK_RING_IDX_W+9)+1+SLOT_W+:`ISK_AXI_ADDR_W]),
      .s_desc_rd_data(t_out[RINGS*(2*`ISK_RING_IDX_W+9)+1+SLOT_W+`ISK_AXI_ADDR_W+:`ISK_DESC_W]),
      .m_start_valid(t_out[P_START]),
      .m_start_slot(t_out[P_START+1+:SLOT_W]),
      .m_start_ring(t_out[P_START+1+SLOT_W+:RING_W]),
      .m_start_opcode(t_out[P_START+1+SLOT_W+RING_W+:`ISK_OPC_W]),
      .m_start_ctx(t_out[P_CTX+:`ISK_CTX_W]),
      .m_start_key(t_out[P_CTX+`ISK_CTX_W+:`ISK_KEY_SLOT_W]),
      .m_start_flags(t_out[P_CTX+`ISK_CTX_W+`ISK_KEY_SLOT_W+:8]),
      .m_start_cofactor(t_out[P_CTX+`ISK_CTX_W+`ISK_KEY_SLOT_W+8+:8]),
      .m_kill_valid(t_out[P_KILL]),
      .m_kill_mask(t_out[P_KILL+1+:SLOTS]),
      .m_cpl_valid(t_out[P_CPL]),
      .m_cpl_ring(t_out[P_CPL+1+:RING_W]),
      .m_cpl_addr(t_out[P_CPL+1+RING_W+:`ISK_AXI_ADDR_W]),
      .m_cpl_data(t_out[P_CPL+1+RING_W+`ISK_AXI_ADDR_W+:`ISK_CPL_W]),
      .long_used(t_used)
  );

  // Every state register but the completion base
  wire same_state =
      `SAME(state_reg) && `SAME(issue_reg) && `SAME(comp_reg) &&
      `SAME(count_reg) && `SAME(head_reg) && `SAME(start_reg) && `SAME(tail_reg) &&
      `SAME(order_reg) && `SAME(fence_reg) && `SAME(cpl_busy_reg) && `SAME(evt_cpl_reg) &&
      `SAME(evt_cpl_error_reg) && `SAME(slot_busy_reg) && `SAME(slot_fetched_reg) &&
      `SAME(slot_desc_error_reg) && `SAME(slot_issued_reg) && `SAME(slot_started_reg) &&
      `SAME(slot_done_reg) && `SAME(slot_ring_reg) && `SAME(slot_status_reg) &&
      `SAME(desc_buf_reg) && `SAME(desc_rd_reg) && `SAME(turn_reg) && `SAME(credit_reg) &&
      `SAME(fa_valid_reg) && `SAME(fa_slot_reg) && `SAME(fa_base_reg) &&
      `SAME(fa_index_reg) && `SAME(fb_valid_reg) && `SAME(fb_slot_reg) &&
      `SAME(fb_addr_reg) && `SAME(start_turn_reg) && `SAME(sv_valid_reg) && `SAME(sv_slot_reg) &&
      `SAME(sv_ring_reg) && `SAME(sv_opcode_reg) && `SAME(sv_ctx_reg) && `SAME(sv_key_reg) &&
      `SAME(sv_flags_reg) && `SAME(sv_cofactor_reg) && `SAME(kill_mask_reg) && `SAME(cpl_turn_reg) && `SAME(ca_valid_reg) &&
      `SAME(ca_ring_reg) && `SAME(ca_index_reg) && `SAME(ca_data_reg) && `SAME(cb_valid_reg) &&
      `SAME(cb_ring_reg) && `SAME(cb_addr_reg) && `SAME(cb_data_reg) && `SAME(slot_long_reg) &&
      `SAME(long_used_reg);

  // Same power-up state, then equal outputs; the base counts only while valid
  always_comb begin
    if (!started) begin
      assume (same_state && `SAME(ca_base_reg));
    end else begin
      assert (g_out == t_out);
      assert (g_used == t_used);
      assert (same_state);
      assert (!g.ca_valid_reg || `SAME(ca_base_reg));
    end
  end

endmodule
