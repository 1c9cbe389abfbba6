// Sequencer job context
`include "isk_defs.vh"

module isk_seq_job #(
    parameter integer FULL_BUILD = 0
) (
    input wire clk,
    input wire rst_n,

    // job start
    input wire                       start_valid,
    input wire                       start_accept,
    input wire [  `ISK_STATUS_W-1:0] start_status,
    input wire [   `ISK_UADDR_W-1:0] start_entry,
    input wire                       start_is_load,
    input wire [     `ISK_CTX_W-1:0] start_ctx,
    input wire [`ISK_KEY_SLOT_W-1:0] start_key,
    input wire [                7:0] start_flags,

    // ring abort
    input wire kill,

    // context values
    input wire [  `ISK_CTXS*`ISK_NW_W-1:0]    ctx_nw_p,
    input wire [  `ISK_CTXS*`ISK_NW_W-1:0]    ctx_nw_n,
    input wire [`ISK_CTXS*`ISK_BITLEN_W-1:0]  ctx_bitlen_p,
    input wire [`ISK_CTXS*`ISK_BITLEN_W-1:0]  ctx_bitlen_n,
    input wire [`ISK_CTXS*`ISK_ACLASS_W-1:0]  ctx_aclass,

    // micro-op fetch
    output wire                    fetch_request,
    output wire [`ISK_UADDR_W-1:0] fetch_addr,
    input  wire                    fetch_grant,
    input  wire [  `ISK_UOP_W-1:0] rom_data,

    // scoreboard events
    input wire [`ISK_NREGS-1:0] event_write,
    input wire [`ISK_NREGS-1:0] event_read,

    // unit completions
    input wire [              3:0] done_count,
    input wire                     done_kill,
    input wire [`ISK_STATUS_W-1:0] done_status,
    input wire [ `ISK_FLAGS_W-1:0] done_fmask,
    input wire [ `ISK_FLAGS_W-1:0] done_fval,
    input wire [              1:0] done_idx_we,
    input wire [   `ISK_IDX_W-1:0] done_idx0,
    input wire [   `ISK_IDX_W-1:0] done_idx1,
    input wire                     scal_done,

    // issue request and grant
    input  wire                      mul_free,
    input  wire                      alu_free,
    input  wire                      aux_free,
    input  wire [`ISK_AUX_UNITS-1:0] aux_ready,
    output wire                      request_mul,
    output wire                      request_alu,
    output wire                      request_aux,
    output wire [`ISK_AUX_UNITS-1:0] issue_unit,
    output wire [ `ISK_UOP_OP_W-1:0] issue_op,
    output wire [`ISK_REG_IDX_W-1:0] issue_dst,
    output wire [`ISK_REG_IDX_W-1:0] issue_srca,
    output wire [`ISK_REG_IDX_W-1:0] issue_srcb,
    output wire                      issue_msel,
    output wire [`ISK_UOP_IMM_W-1:0] issue_imm,
    output wire [     `ISK_NW_W-1:0] issue_nw,
    output wire                      issue_writes,
    input  wire                      grant,

    // job done
    output wire                     finish_request,
    input  wire                     finish_ack,
    output wire [`ISK_STATUS_W-1:0] job_status,
    output wire                     job_took_ref,
    output wire                     job_is_load,
    output wire [   `ISK_CTX_W-1:0] job_ctx,

    // observation
    output wire                  job_active,
    output wire [`ISK_NREGS-1:0] pending_write,
    output wire [`ISK_NREGS-1:0] pending_read_lo,
    output wire [`ISK_NREGS-1:0] pending_read_hi,
    output wire                  flag_pending,
    output wire [           5:0] inflight,
    output wire                  branch_resolve,
    output wire                  job_secret,
    output wire                  scrub_request
);

  localparam integer WIN = 4;
  localparam integer INFLIGHT_W = 6;
  localparam integer COUNT_W = 12;
  localparam [2:0] WIN_FULL = 3'd4;

  // Decoded micro-op classes
  localparam integer D_CTRL = 0;
  localparam integer D_MUL = 1;
  localparam integer D_ALU = 2;
  localparam integer D_AUX = 3;
  localparam integer D_UNIT_LO = 4;
  localparam integer D_WR = 9;
  localparam integer D_RDA = 10;
  localparam integer D_RDB = 11;
  localparam integer D_FW = 12;
  localparam integer D_SCAL = 13;
  localparam integer D_STREAM = 14;
  localparam integer D_PRE = 15;
  localparam integer D_CLD = 16;
  localparam integer D_CST = 17;
  localparam integer D_SECRET = 18;
  localparam integer D_FRD = 19;
  localparam integer D_IDXRD = 20;
  localparam integer D_W = 21;

  localparam [`ISK_AUX_UNITS-1:0] UNIT_DMA = 1 << `ISK_AUX_DMA;
  localparam [`ISK_AUX_UNITS-1:0] UNIT_CTX = 1 << `ISK_AUX_CTX;
  localparam [`ISK_AUX_UNITS-1:0] UNIT_PRE = 1 << `ISK_AUX_PRE;
  localparam [`ISK_AUX_UNITS-1:0] UNIT_SCAL = 1 << `ISK_AUX_SCAL;
  localparam [`ISK_AUX_UNITS-1:0] UNIT_KEY = 1 << `ISK_AUX_KEY;

  function [D_W-1:0] decode;
    input [`ISK_UOP_OP_W-1:0] op;
    input [3:0] sub;
    input [1:0] sel_src;
    reg [D_W-1:0] d;
    begin
      d = {D_W{1'b0}};
      case (op)
        `ISK_UOP_MMUL: begin
          d[D_MUL] = 1'b1;
          d[D_WR]  = 1'b1;
          d[D_RDA] = 1'b1;
          d[D_RDB] = 1'b1;
        end
        `ISK_UOP_MADD, `ISK_UOP_MSUB: begin
          d[D_ALU] = 1'b1;
          d[D_WR]  = 1'b1;
          d[D_RDA] = 1'b1;
          d[D_RDB] = 1'b1;
        end
        `ISK_UOP_SEL: begin
          d[D_ALU]   = 1'b1;
          d[D_WR]    = 1'b1;
          d[D_RDA]   = 1'b1;
          d[D_RDB]   = 1'b1;
          d[D_IDXRD] = (FULL_BUILD != 0) && (sel_src == `ISK_SELSRC_INDEX);
          d[D_FRD]   = (FULL_BUILD != 0) && (sel_src == `ISK_SELSRC_FLAG);
        end
        `ISK_UOP_ADD, `ISK_UOP_SUB: begin
          d[D_ALU] = 1'b1;
          d[D_WR]  = 1'b1;
          d[D_RDA] = 1'b1;
          d[D_RDB] = 1'b1;
          d[D_FW]  = 1'b1;
        end
        `ISK_UOP_MHALF, `ISK_UOP_MSML, `ISK_UOP_SHR, `ISK_UOP_COPY, `ISK_UOP_MNEG: begin
          d[D_ALU] = 1'b1;
          d[D_WR]  = 1'b1;
          d[D_RDA] = 1'b1;
        end
        `ISK_UOP_CMP: begin
          d[D_ALU] = 1'b1;
          d[D_RDA] = 1'b1;
          d[D_RDB] = 1'b1;
          d[D_FW]  = 1'b1;
        end
        `ISK_UOP_CMPM: begin
          d[D_ALU] = 1'b1;
          d[D_RDA] = 1'b1;
          d[D_FW]  = 1'b1;
        end
        `ISK_UOP_SETI: begin
          d[D_ALU] = 1'b1;
          d[D_WR]  = 1'b1;
        end
        `ISK_UOP_LOAD: begin
          d[D_AUX] = 1'b1;
          d[D_UNIT_LO+:`ISK_AUX_UNITS] = UNIT_DMA;
          d[D_WR] = 1'b1;
        end
        `ISK_UOP_STORE: begin
          d[D_AUX] = 1'b1;
          d[D_UNIT_LO+:`ISK_AUX_UNITS] = UNIT_DMA;
          d[D_RDA] = 1'b1;
        end
        `ISK_UOP_CLD: begin
          d[D_AUX] = 1'b1;
          d[D_UNIT_LO+:`ISK_AUX_UNITS] = UNIT_CTX;
          d[D_WR] = 1'b1;
          d[D_CLD] = 1'b1;
        end
        `ISK_UOP_CST: begin
          d[D_AUX] = 1'b1;
          d[D_UNIT_LO+:`ISK_AUX_UNITS] = UNIT_CTX;
          d[D_RDA] = 1'b1;
          d[D_CST] = 1'b1;
        end
        `ISK_UOP_PRE: begin
          d[D_AUX] = 1'b1;
          d[D_UNIT_LO+:`ISK_AUX_UNITS] = UNIT_PRE;
          d[D_RDA] = 1'b1;
          d[D_WR] = (sub == `ISK_PR_MODCHK);
          d[D_PRE] = 1'b1;
        end
        `ISK_UOP_SCAL: begin
          d[D_AUX] = 1'b1;
          d[D_UNIT_LO+:`ISK_AUX_UNITS] = UNIT_SCAL;
          d[D_SCAL] = 1'b1;
          d[D_WR] = (sub == `ISK_SC_DIGEST);
          d[D_RDA] = (sub != `ISK_SC_NEXTD);
          d[D_FW] = (sub == `ISK_SC_NEXTD);
          d[D_STREAM] = (sub == `ISK_SC_WNAF) || (sub == `ISK_SC_FIXED) || (sub == `ISK_SC_NEXTD) ||
              ((FULL_BUILD != 0) && (sub == `ISK_SC_BLIND));
          d[D_SECRET] = (FULL_BUILD != 0) && (sub == `ISK_SC_BLIND);
        end
        `ISK_UOP_KLD: begin
          if (FULL_BUILD != 0) begin
            d[D_AUX] = 1'b1;
            d[D_UNIT_LO+:`ISK_AUX_UNITS] = UNIT_KEY;
            d[D_WR] = 1'b1;
            d[D_SECRET] = 1'b1;
          end else begin
            d[D_CTRL] = 1'b1;
          end
        end
        `ISK_UOP_KST: begin
          if (FULL_BUILD != 0) begin
            d[D_AUX] = 1'b1;
            d[D_UNIT_LO+:`ISK_AUX_UNITS] = UNIT_KEY;
            d[D_RDA] = 1'b1;
            d[D_SECRET] = 1'b1;
          end else begin
            d[D_CTRL] = 1'b1;
          end
        end
        `ISK_UOP_RND: begin
          if (FULL_BUILD != 0) begin
            d[D_AUX] = 1'b1;
            d[D_UNIT_LO+:`ISK_AUX_UNITS] = UNIT_SCAL;
            d[D_SCAL] = 1'b1;
            d[D_WR] = 1'b1;
            d[D_SECRET] = 1'b1;
          end else begin
            d[D_CTRL] = 1'b1;
          end
        end
        default: d[D_CTRL] = 1'b1;
      endcase
      decode = d;
    end
  endfunction

  // Job registers
  reg active_reg;
  reg ended_reg;
  reg killed_reg;
  reg took_ref_reg;
  reg is_load_reg;
  reg [`ISK_STATUS_W-1:0] status_reg;
  reg [`ISK_CTX_W-1:0] ctx_reg;
  // Only the descriptor flags that BRX tests are read.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [7:0] dflags_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [`ISK_FLAGS_W-1:0] flags_reg;
  reg [`ISK_UADDR_W-1:0] fpc_reg;
  reg stop_reg;
  reg land_pending_reg;
  reg [1:0] land_index_reg;
  reg [`ISK_UADDR_W-1:0] stack_reg[0:3];
  reg [1:0] sp_reg;
  reg [COUNT_W-1:0] count_reg[0:1];
  reg [`ISK_IDX_W-1:0] idx_reg[0:1];
  reg [INFLIGHT_W-1:0] inflight_reg;
  reg [`ISK_NREGS-1:0] pw_reg;
  reg [`ISK_NREGS-1:0] rc_lo_reg;
  reg [`ISK_NREGS-1:0] rc_hi_reg;
  reg fpend_reg;
  reg [1:0] spend_reg;
  reg scal_busy_reg;
  reg [`ISK_NW_W-1:0] nw_p_reg;
  reg [`ISK_NW_W-1:0] nw_n_reg;
  reg [`ISK_BITLEN_W-1:0] bitlen_p_reg;
  reg [`ISK_BITLEN_W-1:0] bitlen_n_reg;
  reg [`ISK_ACLASS_W-1:0] aclass_reg;
  reg [`ISK_KEY_SLOT_W-1:0] key_reg;
  reg secret_reg;
  reg scrub_issued_reg;

  // Window registers
  reg [1:0] head_reg;
  reg [2:0] used_reg;
  reg [WIN-1:0] occ_reg;
  reg [WIN-1:0] filled_reg;
  reg [WIN-1:0] issued_reg;
  reg [`ISK_UOP_W-1:0] word_reg[0:WIN-1];
  reg [D_W-1:0] class_reg[0:WIN-1];
  reg [`ISK_REG_IDX_W-1:0] srca_reg[0:WIN-1];
  reg [`ISK_CF_W-1:0] field_reg[0:WIN-1];
  reg [WIN-1:0] same_reg;

  wire running = active_reg && !ended_reg && !killed_reg;

  // Latch context values of the job
  always @(posedge clk) begin
    nw_p_reg     <= ctx_nw_p[ctx_reg*`ISK_NW_W+:`ISK_NW_W];
    nw_n_reg     <= ctx_nw_n[ctx_reg*`ISK_NW_W+:`ISK_NW_W];
    bitlen_p_reg <= ctx_bitlen_p[ctx_reg*`ISK_BITLEN_W+:`ISK_BITLEN_W];
    bitlen_n_reg <= ctx_bitlen_n[ctx_reg*`ISK_BITLEN_W+:`ISK_BITLEN_W];
    aclass_reg   <= ctx_aclass[ctx_reg*`ISK_ACLASS_W+:`ISK_ACLASS_W];
  end

  // Decode the landing word
  wire [D_W-1:0] rom_class = decode(rom_data[`ISK_UOP_OP], rom_data[3:0], rom_data[`ISK_SEL_SRC]);
  wire land = land_pending_reg;
  wire land_ctrl = land && rom_class[D_CTRL];

  // Request a fetch while the window has room
  assign fetch_request = running && !stop_reg && (used_reg != WIN_FULL) && !land_ctrl;
  assign fetch_addr = fpc_reg;
  wire [1:0] tail = head_reg + used_reg[1:0];

  // Resolve index modes
  wire [`ISK_IDX_W-1:0] idx_next0 = done_idx_we[0] ? done_idx0 : idx_reg[0];
  wire [`ISK_IDX_W-1:0] idx_next1 = done_idx_we[1] ? done_idx1 : idx_reg[1];
  reg [`ISK_UOP_W-1:0] word_next[0:WIN-1];
  reg [`ISK_REG_IDX_W-1:0] srca_next[0:WIN-1];
  reg [`ISK_CF_W-1:0] field_next[0:WIN-1];
  reg [WIN-1:0] same_next;
  reg [`ISK_IDX_W-1:0] index_sel;
  reg [`ISK_REG_IDX_W-1:0] source_gap;
  reg indexed_srca;
  reg gap_old0;
  reg gap_old1;
  reg gap_new0;
  reg gap_new1;
  integer e;
  always @* begin
    for (e = 0; e < WIN; e = e + 1) begin
      word_next[e] = (land && land_index_reg == e[1:0]) ? rom_data : word_reg[e];
      case (word_next[e][`ISK_UOP_XMODE])
        `ISK_XMODE_IDX0: index_sel = idx_next0;
        `ISK_XMODE_IDX1: index_sel = idx_next1;
        default: index_sel = {`ISK_IDX_W{1'b0}};
      endcase

      // Compare the sources against the index before the index is known. The unit's index
      // update arrives late in the cycle, so it only selects between compares made ahead.
      source_gap = word_next[e][`ISK_UOP_SRCB] - word_next[e][`ISK_UOP_SRCA];
      indexed_srca = (word_next[e][`ISK_UOP_OP] != `ISK_UOP_CLD);
      gap_old0 = ({1'b0, idx_reg[0]} == source_gap);
      gap_old1 = ({1'b0, idx_reg[1]} == source_gap);
      gap_new0 = ({1'b0, done_idx0} == source_gap);
      gap_new1 = ({1'b0, done_idx1} == source_gap);
      if (indexed_srca && word_next[e][`ISK_UOP_XMODE] == `ISK_XMODE_IDX0) begin
        same_next[e] = done_idx_we[0] ? gap_new0 : gap_old0;
      end else if (indexed_srca && word_next[e][`ISK_UOP_XMODE] == `ISK_XMODE_IDX1) begin
        same_next[e] = done_idx_we[1] ? gap_new1 : gap_old1;
      end else begin
        same_next[e] = (source_gap == {`ISK_REG_IDX_W{1'b0}});
      end
      if (word_next[e][`ISK_UOP_OP] == `ISK_UOP_CLD) begin
        srca_next[e]  = word_next[e][`ISK_UOP_SRCA];
        field_next[e] = word_next[e][`ISK_CF_W-1:0] + {1'b0, index_sel, 1'b0};
      end else if ((FULL_BUILD != 0) && (word_next[e][`ISK_UOP_OP] == `ISK_UOP_KLD ||
                                          word_next[e][`ISK_UOP_OP] == `ISK_UOP_KST)) begin
        srca_next[e]  = word_next[e][`ISK_UOP_SRCA] + {1'b0, index_sel};
        field_next[e] = {word_next[e][`ISK_CF_W-1], key_reg};
      end else begin
        srca_next[e]  = word_next[e][`ISK_UOP_SRCA] + {1'b0, index_sel};
        field_next[e] = word_next[e][`ISK_CF_W-1:0];
      end
    end
  end

  // Compare window entries pairwise
  wire [`ISK_REG_IDX_W-1:0] dst[0:WIN-1];
  wire [`ISK_REG_IDX_W-1:0] srcb[0:WIN-1];
  wire [1:0] xmode[0:WIN-1];
  wire [1:0] offset[0:WIN-1];
  wire [WIN-1:0] live = occ_reg & ~issued_reg;
  genvar gi;
  generate
    for (gi = 0; gi < WIN; gi = gi + 1) begin : g_entry
      localparam [1:0] POS = gi;
      assign dst[gi] = word_reg[gi][`ISK_UOP_DST];
      assign srcb[gi] = word_reg[gi][`ISK_UOP_SRCB];
      assign xmode[gi] = word_reg[gi][`ISK_UOP_XMODE];
      assign offset[gi] = POS - head_reg;
    end
  endgenerate

  reg [WIN-1:0] blocked;
  reg hazard;
  integer o;
  integer y;
  always @* begin
    blocked = {WIN{1'b0}};
    for (y = 0; y < WIN; y = y + 1) begin
      for (o = 0; o < WIN; o = o + 1) begin
        hazard = 1'b0;
        if (class_reg[o][D_WR]) begin
          hazard = hazard | (class_reg[y][D_RDA] && srca_reg[y] == dst[o]);
          hazard = hazard | (class_reg[y][D_RDB] && srcb[y] == dst[o]);
          hazard = hazard | (class_reg[y][D_WR] && dst[y] == dst[o]);
        end
        if (class_reg[y][D_WR]) begin
          hazard = hazard | (class_reg[o][D_RDA] && srca_reg[o] == dst[y]);
          hazard = hazard | (class_reg[o][D_RDB] && srcb[o] == dst[y]);
        end
        hazard = hazard | (class_reg[o][D_FW] && class_reg[y][D_FW]);
        hazard = hazard | (class_reg[o][D_SCAL] && (class_reg[y][D_SCAL] || xmode[y] != 2'd0));

        // Hold a digit read behind an older user of the index it replaces
        hazard = hazard | (xmode[o] != 2'd0 && class_reg[y][D_SCAL]);
        hazard = hazard | class_reg[o][D_PRE];
        hazard = hazard | (class_reg[o][D_CST] && (class_reg[y][D_CLD] || class_reg[y][D_CST]));
        hazard = hazard | (class_reg[o][D_CLD] && class_reg[y][D_CST]);

        // Keep resolved selects in order with the flag and index writers they read
        hazard = hazard | (class_reg[o][D_FW] && class_reg[y][D_FRD]);
        hazard = hazard | (class_reg[o][D_FRD] && class_reg[y][D_FW]);
        hazard = hazard | (class_reg[o][D_SCAL] && class_reg[y][D_IDXRD]);
        hazard = hazard | (class_reg[o][D_IDXRD] && class_reg[y][D_SCAL]);
        if (o != y && live[o] && offset[o] < offset[y] && hazard) begin
          blocked[y] = 1'b1;
        end
      end
    end
  end

  // Check the scoreboard per entry
  reg [WIN-1:0] eligible;
  reg operands_ok;
  reg port_ok;
  integer k;
  always @* begin
    for (k = 0; k < WIN; k = k + 1) begin
      operands_ok = 1'b1;
      if (class_reg[k][D_RDA]) begin
        operands_ok = operands_ok && !pw_reg[srca_reg[k]] &&
            !(rc_lo_reg[srca_reg[k]] && rc_hi_reg[srca_reg[k]]);
      end
      if (class_reg[k][D_RDB]) begin
        operands_ok = operands_ok && !pw_reg[srcb[k]] && !(rc_lo_reg[srcb[k]] && rc_hi_reg[srcb[k]]);
      end
      if (class_reg[k][D_WR]) begin
        operands_ok = operands_ok && !pw_reg[dst[k]] && !rc_lo_reg[dst[k]] && !rc_hi_reg[dst[k]];
      end
      if (class_reg[k][D_FW]) begin
        operands_ok = operands_ok && !fpend_reg;
      end
      if (class_reg[k][D_SCAL]) begin
        operands_ok = operands_ok && !scal_busy_reg && !spend_reg[word_reg[k][`ISK_SC_STREAM]];
      end
      if (class_reg[k][D_FRD]) begin
        operands_ok = operands_ok && !fpend_reg;
      end
      if (class_reg[k][D_IDXRD]) begin
        operands_ok = operands_ok && !spend_reg[word_reg[k][`ISK_SEL_STREAM]];
      end
      if (xmode[k] == `ISK_XMODE_IDX0) begin
        operands_ok = operands_ok && !spend_reg[0];
      end
      if (xmode[k] == `ISK_XMODE_IDX1) begin
        operands_ok = operands_ok && !spend_reg[1];
      end
      port_ok = (class_reg[k][D_MUL] && mul_free) || (class_reg[k][D_ALU] && alu_free) ||
          (class_reg[k][D_AUX] && aux_free &&
           |(class_reg[k][D_UNIT_LO+:`ISK_AUX_UNITS] & aux_ready));
      eligible[k] = running && live[k] && filled_reg[k] && !class_reg[k][D_CTRL] && !blocked[k] &&
          operands_ok && port_ok;
    end
  end

  // Pick the oldest eligible entry
  reg candidate_valid;
  reg [1:0] candidate;
  reg [1:0] position;
  integer i;
  always @* begin
    candidate_valid = 1'b0;
    candidate = 2'd0;
    for (i = WIN - 1; i >= 0; i = i - 1) begin
      position = head_reg + i[1:0];
      if (eligible[position]) begin
        candidate_valid = 1'b1;
        candidate = position;
      end
    end
  end

  wire [D_W-1:0] cand_class = class_reg[candidate];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`ISK_UOP_W-1:0] cand_word = word_reg[candidate];
  /* verilator lint_on UNUSEDSIGNAL */
  // Offer a SCRUB once a job that touched secrets has drained
  wire quiet = active_reg && (ended_reg || killed_reg) && inflight_reg == {INFLIGHT_W{1'b0}};
  wire scrub_due = (FULL_BUILD != 0) && quiet && secret_reg && !scrub_issued_reg;
  wire scrub_go = scrub_due && aux_free && aux_ready[`ISK_AUX_KEY];

  assign request_mul = candidate_valid && cand_class[D_MUL];
  assign request_alu = candidate_valid && cand_class[D_ALU];
  assign request_aux = (candidate_valid && cand_class[D_AUX]) || scrub_go;
  assign issue_unit = scrub_due ? UNIT_KEY : cand_class[D_UNIT_LO+:`ISK_AUX_UNITS];
  assign issue_op = scrub_due ? `ISK_UOP_SCRUB : cand_word[`ISK_UOP_OP];
  assign issue_dst = cand_word[`ISK_UOP_DST];
  assign issue_srca = srca_reg[candidate];
  assign issue_srcb = cand_word[`ISK_UOP_SRCB];
  assign issue_msel = cand_word[`ISK_UOP_MSEL];
  assign issue_nw = cand_word[`ISK_UOP_MSEL] ? nw_n_reg : nw_p_reg;
  generate
    if (FULL_BUILD != 0) begin : g_full_issue
      // Resolve select conditions per entry, ahead of the candidate pick
      reg [2:0] resolved_sel[0:WIN-1];
      integer q;
      always @* begin
        for (q = 0; q < WIN; q = q + 1) begin
          resolved_sel[q] = word_reg[q][10:8];
          if (word_reg[q][`ISK_UOP_OP] == `ISK_UOP_SEL) begin
            if (class_reg[q][D_IDXRD]) begin
              resolved_sel[q] = {
                2'b00, idx_reg[word_reg[q][`ISK_SEL_STREAM]] == word_reg[q][`ISK_SEL_IDX]
              };
            end else if (class_reg[q][D_FRD]) begin
              resolved_sel[q] = {2'b00, flags_reg[word_reg[q][`ISK_SEL_FLAG]]};
            end
          end
        end
      end

      assign issue_imm = {
        cand_word[`ISK_UOP_IMM_W-1:11],
        resolved_sel[candidate],
        cand_word[7:`ISK_CF_W],
        field_reg[candidate]
      };
      assign issue_writes = cand_class[D_WR] && !scrub_due;
    end else begin : g_issue
      assign issue_imm = {cand_word[`ISK_UOP_IMM_W-1:`ISK_CF_W], field_reg[candidate]};
      assign issue_writes = cand_class[D_WR];
    end
  endgenerate

  wire issue = grant && candidate_valid;
  wire scrub_issue = grant && scrub_due;

  // Control micro-op at the head
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`ISK_UOP_W-1:0] head_word = word_reg[head_reg];
  wire [`ISK_UOP_IMM_W-1:0] head_imm = head_word[`ISK_UOP_IMM];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`ISK_UOP_OP_W-1:0] head_op = head_word[`ISK_UOP_OP];
  wire head_ctrl = live[head_reg] && filled_reg[head_reg] && class_reg[head_reg][D_CTRL];
  wire reads_flags = (head_op == `ISK_UOP_BR) || (head_op == `ISK_UOP_BRX) ||
      (head_op == `ISK_UOP_SETF);
  wire ctrl_wait = (reads_flags && fpend_reg) ||
      (head_op == `ISK_UOP_SYNC && inflight_reg != {INFLIGHT_W{1'b0}});
  wire ctrl_go = running && head_ctrl && !ctrl_wait;
  assign branch_resolve = ctrl_go && reads_flags;

  // Evaluate branch conditions
  reg xcond;
  always @* begin
    case (head_imm[`ISK_CI_XCOND])
      `ISK_XCOND_ACLASS_ZERO: xcond = (aclass_reg == `ISK_ACLASS_ZERO);
      `ISK_XCOND_ACLASS_M3: xcond = (aclass_reg == `ISK_ACLASS_M3);
      `ISK_XCOND_ACLASS_GEN: xcond = (aclass_reg == `ISK_ACLASS_GEN);
      `ISK_XCOND_FULL_BUILD: xcond = (FULL_BUILD != 0);
      `ISK_XCOND_MOD_N: xcond = dflags_reg[`ISK_DFLAG_MOD_N];
      `ISK_XCOND_Y_ODD: xcond = dflags_reg[`ISK_DFLAG_Y_ODD];
      default: xcond = 1'b0;
    endcase
  end
  wire flag_cond = flags_reg[head_imm[`ISK_CI_FLAG]] ^ head_imm[`ISK_CI_NEG];
  wire ext_cond = xcond ^ head_imm[`ISK_CI_NEG];
  wire count_sel = head_imm[`ISK_CI_CNT];
  wire [COUNT_W-1:0] count_dec = count_reg[count_sel] - {{(COUNT_W - 1) {1'b0}}, 1'b1};
  wire head_msel = head_word[`ISK_UOP_MSEL];
  reg [COUNT_W-1:0] count_load;
  always @* begin
    case (head_imm[`ISK_CI_CSRC])
      `ISK_CSRC_NW: count_load = {{(COUNT_W - `ISK_NW_W) {1'b0}}, head_msel ? nw_n_reg : nw_p_reg};
      `ISK_CSRC_BITLEN:
      count_load = {{(COUNT_W - `ISK_BITLEN_W) {1'b0}}, head_msel ? bitlen_n_reg : bitlen_p_reg};
      default: count_load = head_imm[`ISK_CI_COUNT];
    endcase
  end

  // Retire leading issued entries
  reg [WIN-1:0] gone;
  reg [WIN-1:0] popped;
  reg [2:0] pops;
  reg lead;
  reg [1:0] slot_pos;
  integer p;
  always @* begin
    for (p = 0; p < WIN; p = p + 1) begin
      gone[p] = issued_reg[p] || (issue && candidate == p[1:0]) || (ctrl_go && head_reg == p[1:0]);
    end
    popped = {WIN{1'b0}};
    pops   = 3'd0;
    lead   = 1'b1;
    for (p = 0; p < WIN; p = p + 1) begin
      slot_pos = head_reg + p[1:0];
      lead = lead && occ_reg[slot_pos] && gone[slot_pos];
      if (lead) begin
        popped[slot_pos] = 1'b1;
        pops = pops + 3'd1;
      end
    end
  end

  // Count dones against issues
  wire [INFLIGHT_W-1:0] inflight_next = inflight_reg +
      {{(INFLIGHT_W - 1) {1'b0}}, issue || scrub_issue} - {{(INFLIGHT_W - 4) {1'b0}}, done_count};

  // Update the scoreboard
  wire [`ISK_NREGS-1:0] set_write = (issue && cand_class[D_WR]) ?
      ({{(`ISK_NREGS - 1) {1'b0}}, 1'b1} << issue_dst) : {`ISK_NREGS{1'b0}};
  wire [`ISK_NREGS-1:0] add_read_a = (issue && cand_class[D_RDA]) ?
      ({{(`ISK_NREGS - 1) {1'b0}}, 1'b1} << issue_srca) : {`ISK_NREGS{1'b0}};
  wire [`ISK_NREGS-1:0] add_read_b = (issue && cand_class[D_RDB] && !same_reg[candidate]) ?
      ({{(`ISK_NREGS - 1) {1'b0}}, 1'b1} << issue_srcb) : {`ISK_NREGS{1'b0}};
  wire [`ISK_NREGS-1:0] add_read = add_read_a | add_read_b;
  wire [`ISK_NREGS-1:0] step_up = add_read & ~event_read;
  wire [`ISK_NREGS-1:0] step_down = event_read & ~add_read;
  wire [`ISK_NREGS-1:0] rc_lo_next = rc_lo_reg ^ (step_up | step_down);
  wire [`ISK_NREGS-1:0] rc_hi_next = rc_hi_reg ^ ((step_up & rc_lo_reg) | (step_down & ~rc_lo_reg));

  always @(posedge clk) begin
    if (!rst_n) begin
      pw_reg <= {`ISK_NREGS{1'b0}};
      rc_lo_reg <= {`ISK_NREGS{1'b0}};
      rc_hi_reg <= {`ISK_NREGS{1'b0}};
      fpend_reg <= 1'b0;
      spend_reg <= 2'b00;
      scal_busy_reg <= 1'b0;
      inflight_reg <= {INFLIGHT_W{1'b0}};
      secret_reg <= 1'b0;
      scrub_issued_reg <= 1'b0;
    end else if (start_valid) begin
      pw_reg <= {`ISK_NREGS{1'b0}};
      rc_lo_reg <= {`ISK_NREGS{1'b0}};
      rc_hi_reg <= {`ISK_NREGS{1'b0}};
      fpend_reg <= 1'b0;
      spend_reg <= 2'b00;
      scal_busy_reg <= 1'b0;
      inflight_reg <= {INFLIGHT_W{1'b0}};
      secret_reg <= 1'b0;
      scrub_issued_reg <= 1'b0;
    end else begin
      pw_reg <= (pw_reg & ~event_write) | set_write;

      // Mark a job that touched a key or entropy, and its one SCRUB
      if (issue && cand_class[D_SECRET]) begin
        secret_reg <= 1'b1;
      end
      if (scrub_issue) begin
        scrub_issued_reg <= 1'b1;
      end
      rc_lo_reg <= rc_lo_next;
      rc_hi_reg <= rc_hi_next;
      inflight_reg <= inflight_next;

      if (issue && cand_class[D_FW]) begin
        fpend_reg <= 1'b1;
      end else if (done_fmask != {`ISK_FLAGS_W{1'b0}}) begin
        fpend_reg <= 1'b0;
      end

      // One SCAL micro-op per job is in flight, so its done clears both stream bits.
      if (issue && cand_class[D_SCAL]) begin
        scal_busy_reg <= 1'b1;
        if (cand_class[D_STREAM]) begin
          spend_reg[cand_word[`ISK_SC_STREAM]] <= 1'b1;
        end
      end else if (scal_done) begin
        scal_busy_reg <= 1'b0;
        spend_reg <= 2'b00;
      end
    end
  end

  // Update the window
  integer w;
  integer r;
  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg <= 2'd0;
      used_reg <= 3'd0;
      occ_reg <= {WIN{1'b0}};
      filled_reg <= {WIN{1'b0}};
      issued_reg <= {WIN{1'b0}};
      land_pending_reg <= 1'b0;
      land_index_reg <= 2'd0;
    end else if (start_valid) begin
      head_reg <= 2'd0;
      used_reg <= 3'd0;
      occ_reg <= {WIN{1'b0}};
      filled_reg <= {WIN{1'b0}};
      issued_reg <= {WIN{1'b0}};
      land_pending_reg <= 1'b0;
    end else begin
      head_reg <= head_reg + pops[1:0];
      used_reg <= used_reg - pops + {2'b00, fetch_grant};
      land_pending_reg <= fetch_grant;
      if (fetch_grant) begin
        land_index_reg <= tail;
      end
      for (w = 0; w < WIN; w = w + 1) begin
        if (popped[w]) begin
          occ_reg[w] <= 1'b0;
          filled_reg[w] <= 1'b0;
          issued_reg[w] <= 1'b0;
        end else begin
          if (fetch_grant && tail == w[1:0]) begin
            occ_reg[w] <= 1'b1;
            filled_reg[w] <= 1'b0;
            issued_reg[w] <= 1'b0;
          end
          if (land && land_index_reg == w[1:0]) begin
            filled_reg[w] <= 1'b1;
          end
          if (issue && candidate == w[1:0]) begin
            issued_reg[w] <= 1'b1;
          end
        end
      end
    end
  end

  // Store landing words and resolved fields
  always @(posedge clk) begin
    for (r = 0; r < WIN; r = r + 1) begin
      word_reg[r]  <= word_next[r];
      srca_reg[r]  <= srca_next[r];
      field_reg[r] <= field_next[r];
      same_reg[r]  <= same_next[r];
      if (land && land_index_reg == r[1:0]) begin
        class_reg[r] <= rom_class;
      end
    end
  end

  // Run control micro-ops and track job state
  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg <= 1'b0;
      ended_reg <= 1'b0;
      killed_reg <= 1'b0;
      took_ref_reg <= 1'b0;
      is_load_reg <= 1'b0;
      status_reg <= `ISK_ST_OK;
      ctx_reg <= {`ISK_CTX_W{1'b0}};
      key_reg <= {`ISK_KEY_SLOT_W{1'b0}};
      dflags_reg <= 8'd0;
      flags_reg <= {`ISK_FLAGS_W{1'b0}};
      fpc_reg <= {`ISK_UADDR_W{1'b0}};
      stop_reg <= 1'b0;
      sp_reg <= 2'd0;
      count_reg[0] <= {COUNT_W{1'b0}};
      count_reg[1] <= {COUNT_W{1'b0}};
      idx_reg[0] <= {`ISK_IDX_W{1'b0}};
      idx_reg[1] <= {`ISK_IDX_W{1'b0}};
    end else if (start_valid) begin
      active_reg <= 1'b1;
      ended_reg <= !start_accept;
      killed_reg <= 1'b0;
      took_ref_reg <= start_accept;
      is_load_reg <= start_is_load;
      status_reg <= start_status;
      ctx_reg <= start_ctx;
      key_reg <= start_key;
      dflags_reg <= start_flags;
      flags_reg <= {`ISK_FLAGS_W{1'b0}};
      fpc_reg <= start_entry;
      stop_reg <= 1'b0;
      sp_reg <= 2'd0;
      count_reg[0] <= {COUNT_W{1'b0}};
      count_reg[1] <= {COUNT_W{1'b0}};
      idx_reg[0] <= {`ISK_IDX_W{1'b0}};
      idx_reg[1] <= {`ISK_IDX_W{1'b0}};
    end else begin
      if (fetch_grant) begin
        fpc_reg <= fpc_reg + {{(`ISK_UADDR_W - 1) {1'b0}}, 1'b1};
      end
      if (land_ctrl) begin
        stop_reg <= 1'b1;
      end

      // Execute the head control micro-op
      if (ctrl_go) begin
        stop_reg <= 1'b0;
        case (head_op)
          `ISK_UOP_NOP: ;
          `ISK_UOP_END: ended_reg <= 1'b1;
          `ISK_UOP_JMP: fpc_reg <= head_imm[`ISK_CI_TARGET];
          `ISK_UOP_BR: if (flag_cond) fpc_reg <= head_imm[`ISK_CI_TARGET];
          `ISK_UOP_BRX: if (ext_cond) fpc_reg <= head_imm[`ISK_CI_TARGET];
          `ISK_UOP_CALL: begin
            stack_reg[sp_reg] <= fpc_reg;
            sp_reg <= sp_reg + 2'd1;
            fpc_reg <= head_imm[`ISK_CI_TARGET];
          end
          `ISK_UOP_RET: begin
            sp_reg  <= sp_reg - 2'd1;
            fpc_reg <= stack_reg[sp_reg-2'd1];
          end
          `ISK_UOP_LDCNT: count_reg[count_sel] <= count_load;
          `ISK_UOP_LOOP: begin
            count_reg[count_sel] <= count_dec;
            if (count_dec != {COUNT_W{1'b0}}) begin
              fpc_reg <= head_imm[`ISK_CI_TARGET];
            end
          end
          `ISK_UOP_FAIL: begin
            status_reg <= head_imm[`ISK_CI_STATUS];
            ended_reg  <= 1'b1;
          end
          `ISK_UOP_SETF:
          flags_reg <= (flags_reg & ~head_imm[`ISK_CI_FMASK]) |
              (head_imm[`ISK_CI_FVAL] & head_imm[`ISK_CI_FMASK]);
          `ISK_UOP_SYNC: ;
          default: begin
            status_reg <= `ISK_ST_BAD_OPCODE;
            ended_reg  <= 1'b1;
          end
        endcase
      end

      // Apply unit completions
      if (done_fmask != {`ISK_FLAGS_W{1'b0}}) begin
        flags_reg <= (flags_reg & ~done_fmask) | (done_fval & done_fmask);
      end
      if (done_idx_we[0]) begin
        idx_reg[0] <= done_idx0;
      end
      if (done_idx_we[1]) begin
        idx_reg[1] <= done_idx1;
      end

      // Kill on a failing unit or a ring abort
      if (active_reg && (done_kill || kill)) begin
        killed_reg <= 1'b1;
        if (status_reg == `ISK_ST_OK) begin
          status_reg <= done_kill ? done_status : `ISK_ST_ABORTED;
        end
      end

      if (finish_ack) begin
        active_reg <= 1'b0;
      end
    end
  end

  // Report the job finished
  assign finish_request = quiet && !(FULL_BUILD != 0 && secret_reg && !scrub_issued_reg);
  assign job_status = status_reg;
  assign job_took_ref = took_ref_reg;
  assign job_is_load = is_load_reg;
  assign job_ctx = ctx_reg;

  // Expose scoreboard state
  assign job_active = active_reg;
  assign pending_write = pw_reg;
  assign pending_read_lo = rc_lo_reg;
  assign pending_read_hi = rc_hi_reg;
  assign flag_pending = fpend_reg;
  assign inflight = inflight_reg;
  assign job_secret = secret_reg;
  assign scrub_request = scrub_due;

endmodule
