// Corner-case cover points
`include "isk_defs.vh"

package isk_cover_pkg;

  localparam int ROM_WORDS = 1 << `ISK_UADDR_W;

  // Fetches and branch outcomes of every ROM word, summed over the job contexts
  int unsigned rom_fetched[ROM_WORDS];
  int unsigned rom_taken[ROM_WORDS];
  int unsigned rom_not_taken[ROM_WORDS];

endpackage

// Microcode words and branch outcomes of one job context
module isk_cover_job_chk #(
    // Branch words, found by dv/cov/isk_rom_words.py --check
    parameter int ADD_SITES = 6,
    parameter logic [ADD_SITES*`ISK_UADDR_W-1:0] ADD_EQUAL_BRANCH = {
      12'd75, 12'd100, 12'd125, 12'd154, 12'd184, 12'd214
    },
    parameter int CURVE_SITES = 3,
    parameter logic [CURVE_SITES*`ISK_UADDR_W-1:0] VERIFY_CURVE_BRANCH = {
      12'd879, 12'd1066, 12'd1258
    },
    parameter logic [`ISK_UADDR_W-1:0] VERIFY_INF_BRANCH = 12'd1284,
    parameter logic [`ISK_UADDR_W-1:0] PEER_CURVE_BRANCH = 12'd2618
) (
    input wire                     clk,
    input wire                     rst_n,
    input wire                     fetch_grant,
    input wire [ `ISK_UADDR_W-1:0] fetch_addr,
    input wire                     ctrl_go,
    input wire [`ISK_UOP_OP_W-1:0] head_op,
    input wire                     flag_cond,
    input wire                     ext_cond,
    input wire                     loop_again,
    input wire [ `ISK_UADDR_W-1:0] fpc_reg
);

  // Name the branch at the head. Fetch stops behind a control word, so the
  // fetch address is still the one after it when the word runs.
  wire [`ISK_UADDR_W-1:0] head_addr = fpc_reg - 1'b1;
  wire branch_go = ctrl_go && (head_op == `ISK_UOP_BR || head_op == `ISK_UOP_BRX ||
      head_op == `ISK_UOP_LOOP);
  wire taken = (head_op == `ISK_UOP_BR) ? flag_cond :
      (head_op == `ISK_UOP_BRX) ? ext_cond : loop_again;

  function automatic bit in_list(logic [`ISK_UADDR_W-1:0] addr, int count,
                                 logic [15*`ISK_UADDR_W-1:0] list);
    for (int i = 0; i < count; i++) begin
      if (list[i*`ISK_UADDR_W+:`ISK_UADDR_W] == addr) return 1'b1;
    end
    return 1'b0;
  endfunction

  wire at_add = in_list(head_addr, ADD_SITES, (15 * `ISK_UADDR_W)'(ADD_EQUAL_BRANCH));
  wire at_curve = in_list(head_addr, CURVE_SITES, (15 * `ISK_UADDR_W)'(VERIFY_CURVE_BRANCH));

`ifdef ISK_ROM_TRACE
  // Count fetches and branch outcomes
  always @(posedge clk) begin
    if (rst_n && fetch_grant) isk_cover_pkg::rom_fetched[fetch_addr]++;
    if (rst_n && branch_go && taken) isk_cover_pkg::rom_taken[head_addr]++;
    if (rst_n && branch_go && !taken) isk_cover_pkg::rom_not_taken[head_addr]++;
  end
`endif

  // Cover the variable-time corners
  cov_add_equal :
  cover property (@(posedge clk) disable iff (!rst_n) branch_go && at_add && taken);
  cov_add_opposite :
  cover property (@(posedge clk) disable iff (!rst_n) branch_go && at_add && !taken);
  cov_verify_infinity :
  cover property (@(posedge clk) disable iff (!rst_n)
      branch_go && head_addr == VERIFY_INF_BRANCH && taken);
  cov_verify_off_curve :
  cover property (@(posedge clk) disable iff (!rst_n) branch_go && at_curve && taken);
  cov_peer_off_curve :
  cover property (@(posedge clk) disable iff (!rst_n)
      branch_go && head_addr == PEER_CURVE_BRANCH && taken);

endmodule

// Trace file of the ROM words
module isk_cover_seq_chk;

`ifdef ISK_ROM_TRACE
  // Write every word with a count
  final begin
    string name;
    int handle;
    if ($value$plusargs("ROM_TRACE=%s", name)) begin
      handle = $fopen(name, "w");
      for (int addr = 0; addr < isk_cover_pkg::ROM_WORDS; addr++) begin
        if (isk_cover_pkg::rom_fetched[addr] != 0 || isk_cover_pkg::rom_taken[addr] != 0 ||
            isk_cover_pkg::rom_not_taken[addr] != 0) begin
          $fdisplay(handle, "%0d %0d %0d %0d", addr, isk_cover_pkg::rom_fetched[addr],
                    isk_cover_pkg::rom_taken[addr], isk_cover_pkg::rom_not_taken[addr]);
        end
      end
      $fclose(handle);
    end
  end
`endif

endmodule

// Signature and digest corners of the scalar unit
module isk_cover_scal_chk #(
    parameter logic [`ISK_REG_IDX_W-1:0] R_REG = 5'd11,
    parameter logic [`ISK_REG_IDX_W-1:0] S_REG = 5'd14
) (
    input wire                      clk,
    input wire                      rst_n,
    input wire                      range_decide,
    input wire                      digest_decide,
    input wire                      nonzero_reg,
    input wire                      borrow_reg,
    input wire [`ISK_REG_IDX_W-1:0] srca_reg,
    input wire [               2:0] shift_reg
);

  // A zero value never sets the nonzero flag, one at least n ends without a borrow
  wire zero = !nonzero_reg;
  wire high = nonzero_reg && !borrow_reg;

  cov_verify_r_zero :
  cover property (@(posedge clk) disable iff (!rst_n) range_decide && srca_reg == R_REG && zero);
  cov_verify_r_high :
  cover property (@(posedge clk) disable iff (!rst_n) range_decide && srca_reg == R_REG && high);
  cov_verify_s_zero :
  cover property (@(posedge clk) disable iff (!rst_n) range_decide && srca_reg == S_REG && zero);
  cov_verify_s_high :
  cover property (@(posedge clk) disable iff (!rst_n) range_decide && srca_reg == S_REG && high);
  cov_digest_shifted :
  cover property (@(posedge clk) disable iff (!rst_n) digest_decide && shift_reg != 3'd0);

endmodule

// Bus errors by transfer
module isk_cover_dma_rd_chk #(
    parameter int FETCH_BIT = 3
) (
    input wire                     clk,
    input wire                     rst_n,
    input wire                     m_axi_rvalid,
    input wire                     m_axi_rready,
    input wire [`ISK_AXI_ID_W-1:0] m_axi_rid,
    input wire [              1:0] m_axi_rresp
);

  wire beat = m_axi_rvalid && m_axi_rready;
  wire fetch = m_axi_rid[FETCH_BIT];

  cov_desc_slverr :
  cover property (@(posedge clk) disable iff (!rst_n) beat && fetch && m_axi_rresp == 2'b10);
  cov_desc_decerr :
  cover property (@(posedge clk) disable iff (!rst_n) beat && fetch && m_axi_rresp == 2'b11);
  cov_operand_slverr :
  cover property (@(posedge clk) disable iff (!rst_n) beat && !fetch && m_axi_rresp == 2'b10);
  cov_operand_decerr :
  cover property (@(posedge clk) disable iff (!rst_n) beat && !fetch && m_axi_rresp == 2'b11);

endmodule

module isk_cover_dma_wr_chk (
    input wire       clk,
    input wire       rst_n,
    input wire       m_axi_bvalid,
    input wire       m_axi_bready,
    input wire [1:0] m_axi_bresp,
    input wire       record
);

  wire response = m_axi_bvalid && m_axi_bready;

  cov_result_slverr :
  cover property (@(posedge clk) disable iff (!rst_n) response && !record && m_axi_bresp == 2'b10);
  cov_result_decerr :
  cover property (@(posedge clk) disable iff (!rst_n) response && !record && m_axi_bresp == 2'b11);
  cov_record_slverr :
  cover property (@(posedge clk) disable iff (!rst_n) response && record && m_axi_bresp == 2'b10);
  cov_record_decerr :
  cover property (@(posedge clk) disable iff (!rst_n) response && record && m_axi_bresp == 2'b11);

endmodule

// Ring wrap at the largest size
module isk_cover_ring_chk #(
    parameter int RINGS  = `ISK_RINGS,
    parameter int RING_W = `ISK_RING_W
) (
    input wire                             clk,
    input wire                             rst_n,
    input wire [RINGS*`ISK_RING_IDX_W-1:0] cfg_size,
    input wire                             m_cpl_valid,
    input wire                             m_cpl_ready,
    input wire [               RING_W-1:0] m_cpl_ring,
    input wire [           `ISK_CPL_W-1:0] m_cpl_data
);

  localparam int IDX_W = `ISK_RING_IDX_W;
  localparam logic [IDX_W-1:0] LARGEST = IDX_W'(4096);

  wire [IDX_W-1:0] size = cfg_size[m_cpl_ring*IDX_W+:IDX_W];
  wire [15:0] index = m_cpl_data[`ISK_CPL_INDEX];

  cov_ring_wrap_4096 :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_cpl_valid && m_cpl_ready && size == LARGEST && index[IDX_W-2:0] == (IDX_W - 1)'(4095));

endmodule

// Interrupt coalescing by count and by timeout
module isk_cover_coal_chk #(
    parameter int RINGS = `ISK_RINGS
) (
    input wire                clk,
    input wire                rst_n,
    input wire [   RINGS-1:0] cpl_set,
    input wire [   RINGS-1:0] cpl_ack,
    input wire [RINGS*32-1:0] coal_value,
    input wire [RINGS*13-1:0] pending_value
);

  logic [RINGS-1:0] by_count;
  logic [RINGS-1:0] by_timeout;

  // Split each CPL set outside an acknowledgement by the compare that made it
  always_comb begin
    for (int ring = 0; ring < RINGS; ring++) begin
      logic [12:0] count;
      logic [12:0] pending;
      logic [15:0] timeout;
      count = coal_value[ring*32+:13];
      timeout = coal_value[ring*32+16+:16];
      pending = pending_value[ring*13+:13];
      by_count[ring] = cpl_set[ring] && !cpl_ack[ring] && count > 13'd1 && pending >= count;
      by_timeout[ring] = cpl_set[ring] && !cpl_ack[ring] && timeout != 16'd0 && pending < count;
    end
  end

  cov_coal_count :
  cover property (@(posedge clk) disable iff (!rst_n) |by_count);
  cov_coal_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) |by_timeout);

endmodule

// Context reload while other contexts are in use
module isk_cover_ctx_chk (
    input wire                               clk,
    input wire                               rst_n,
    input wire                               s_load_begin_valid,
    input wire [             `ISK_CTX_W-1:0] s_load_begin_ctx,
    input wire [`ISK_CTXS*`ISK_CTX_ST_W-1:0] ctx_state,
    input wire [              `ISK_CTXS-1:0] ctx_busy
);

  wire [`ISK_CTX_ST_W-1:0] state = ctx_state[s_load_begin_ctx*`ISK_CTX_ST_W+:`ISK_CTX_ST_W];
  wire [`ISK_CTXS-1:0] others = ctx_busy & ~(`ISK_CTXS'(1) << s_load_begin_ctx);

  cov_ctx_reload_busy :
  cover property (@(posedge clk) disable iff (!rst_n)
      s_load_begin_valid && state == `ISK_CTX_VALID && others != '0);

endmodule

bind isk_seq_job isk_cover_job_chk u_cover_job_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .fetch_grant(fetch_grant),
    .fetch_addr (fetch_addr),
    .ctrl_go    (ctrl_go),
    .head_op    (head_op),
    .flag_cond  (flag_cond),
    .ext_cond   (ext_cond),
    .loop_again (count_dec != '0),
    .fpc_reg    (fpc_reg)
);

bind isk_seq isk_cover_seq_chk u_cover_seq_chk ();

bind isk_scal isk_cover_scal_chk u_cover_scal_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .range_decide (state_reg == ST_DECIDE && sub_reg == SUB_RANGE),
    .digest_decide(state_reg == ST_DECIDE && sub_reg == SUB_DIGEST),
    .nonzero_reg  (nonzero_reg),
    .borrow_reg   (borrow_reg),
    .srca_reg     (srca_reg),
    .shift_reg    (shift_reg)
);

bind isk_dma_rd isk_cover_dma_rd_chk #(
    .FETCH_BIT(FETCH_ID_BIT)
) u_cover_rd_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .m_axi_rvalid(m_axi_rvalid),
    .m_axi_rready(m_axi_rready),
    .m_axi_rid   (m_axi_rid),
    .m_axi_rresp (m_axi_rresp)
);

bind isk_dma_wr isk_cover_dma_wr_chk u_cover_wr_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .m_axi_bvalid(m_axi_bvalid),
    .m_axi_bready(m_axi_bready),
    .m_axi_bresp (m_axi_bresp),
    .record      (id_cpl_reg[b_id])
);

bind isk_ring isk_cover_ring_chk #(
    .RINGS (RINGS),
    .RING_W(RING_W)
) u_cover_ring_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .cfg_size   (cfg_size),
    .m_cpl_valid(m_cpl_valid),
    .m_cpl_ready(m_cpl_ready),
    .m_cpl_ring (m_cpl_ring),
    .m_cpl_data (m_cpl_data)
);

bind isk_regs_coal isk_cover_coal_chk #(
    .RINGS(RINGS)
) u_cover_coal_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .cpl_set      (cpl_set),
    .cpl_ack      (cpl_ack),
    .coal_value   (coal_value),
    .pending_value(pending_value)
);

bind isk_ctx isk_cover_ctx_chk u_cover_ctx_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .s_load_begin_valid(s_load_begin_valid),
    .s_load_begin_ctx  (s_load_begin_ctx),
    .ctx_state         (ctx_state),
    .ctx_busy          (ctx_busy)
);
