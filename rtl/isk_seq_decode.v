// Sequencer micro-op decoder
`include "isk_defs.vh"
`include "isk_seq_class.vh"

module isk_seq_decode #(
    parameter integer FULL_BUILD = 0
) (
    input  wire [ `ISK_UOP_OP_W-1:0] op,
    input  wire [`ISK_UOP_IMM_W-1:0] imm,
    output reg  [  `ISK_SEQ_D_W-1:0] uop_class
);

  localparam integer D_CTRL = `ISK_SEQ_D_CTRL;
  localparam integer D_MUL = `ISK_SEQ_D_MUL;
  localparam integer D_ALU = `ISK_SEQ_D_ALU;
  localparam integer D_AUX = `ISK_SEQ_D_AUX;
  localparam integer D_UNIT_LO = `ISK_SEQ_D_UNIT_LO;
  localparam integer D_WR = `ISK_SEQ_D_WR;
  localparam integer D_RDA = `ISK_SEQ_D_RDA;
  localparam integer D_RDB = `ISK_SEQ_D_RDB;
  localparam integer D_FW = `ISK_SEQ_D_FW;
  localparam integer D_SCAL = `ISK_SEQ_D_SCAL;
  localparam integer D_STREAM = `ISK_SEQ_D_STREAM;
  localparam integer D_PRE = `ISK_SEQ_D_PRE;
  localparam integer D_CLD = `ISK_SEQ_D_CLD;
  localparam integer D_CST = `ISK_SEQ_D_CST;
  localparam integer D_SECRET = `ISK_SEQ_D_SECRET;
  localparam integer D_FRD = `ISK_SEQ_D_FRD;
  localparam integer D_IDXRD = `ISK_SEQ_D_IDXRD;
  localparam integer D_LONG = `ISK_SEQ_D_LONG;
  localparam integer D_LBIND = `ISK_SEQ_D_LBIND;
  localparam integer D_RDA8 = `ISK_SEQ_D_RDA8;
  localparam integer D_WR8 = `ISK_SEQ_D_WR8;
  localparam integer D_PART_RD = `ISK_SEQ_D_PART_RD;
  localparam integer D_PART_WR = `ISK_SEQ_D_PART_WR;

  localparam [`ISK_AUX_UNITS-1:0] UNIT_DMA = 1 << `ISK_AUX_DMA;
  localparam [`ISK_AUX_UNITS-1:0] UNIT_CTX = 1 << `ISK_AUX_CTX;
  localparam [`ISK_AUX_UNITS-1:0] UNIT_PRE = 1 << `ISK_AUX_PRE;
  localparam [`ISK_AUX_UNITS-1:0] UNIT_SCAL = 1 << `ISK_AUX_SCAL;
  localparam [`ISK_AUX_UNITS-1:0] UNIT_KEY = 1 << `ISK_AUX_KEY;

  // Only the sub-operation, selector and long-mode bits of the immediate are decoded.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`ISK_UOP_IMM_W-1:0] unused_imm = imm;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [3:0] sub = imm[3:0];
  wire [1:0] sel_src = imm[`ISK_SEL_SRC];

  always @* begin
    uop_class = {`ISK_SEQ_D_W{1'b0}};
    case (op)
      `ISK_UOP_MMUL: begin
        uop_class[D_MUL] = 1'b1;
        uop_class[D_WR]  = 1'b1;
        uop_class[D_RDA] = 1'b1;
        uop_class[D_RDB] = 1'b1;
      end
      `ISK_UOP_MADD, `ISK_UOP_MSUB: begin
        uop_class[D_ALU] = 1'b1;
        uop_class[D_WR]  = 1'b1;
        uop_class[D_RDA] = 1'b1;
        uop_class[D_RDB] = 1'b1;
      end
      `ISK_UOP_SEL: begin
        uop_class[D_ALU]   = 1'b1;
        uop_class[D_WR]    = 1'b1;
        uop_class[D_RDA]   = 1'b1;
        uop_class[D_RDB]   = 1'b1;
        uop_class[D_IDXRD] = (FULL_BUILD != 0) && (sel_src == `ISK_SELSRC_INDEX);
        uop_class[D_FRD]   = (FULL_BUILD != 0) && (sel_src == `ISK_SELSRC_FLAG);
      end
      `ISK_UOP_ADD, `ISK_UOP_SUB: begin
        uop_class[D_ALU] = 1'b1;
        uop_class[D_WR]  = 1'b1;
        uop_class[D_RDA] = 1'b1;
        uop_class[D_RDB] = 1'b1;
        uop_class[D_FW]  = 1'b1;
      end
      `ISK_UOP_MHALF, `ISK_UOP_MSML, `ISK_UOP_SHR, `ISK_UOP_COPY, `ISK_UOP_MNEG: begin
        uop_class[D_ALU] = 1'b1;
        uop_class[D_WR]  = 1'b1;
        uop_class[D_RDA] = 1'b1;
      end
      `ISK_UOP_CMP: begin
        uop_class[D_ALU] = 1'b1;
        uop_class[D_RDA] = 1'b1;
        uop_class[D_RDB] = 1'b1;
        uop_class[D_FW]  = 1'b1;
      end
      `ISK_UOP_CMPM: begin
        uop_class[D_ALU] = 1'b1;
        uop_class[D_RDA] = 1'b1;
        uop_class[D_FW]  = 1'b1;
      end
      `ISK_UOP_SETI: begin
        uop_class[D_ALU] = 1'b1;
        uop_class[D_WR]  = 1'b1;
      end

      // A load with ELEN brings the exponent, so build F scrubs the job's registers at its end
      `ISK_UOP_LOAD: begin
        uop_class[D_AUX] = 1'b1;
        uop_class[D_UNIT_LO+:`ISK_AUX_UNITS] = UNIT_DMA;
        uop_class[D_WR] = 1'b1;
        uop_class[D_WR8] = imm[`ISK_LD_LONG];
        uop_class[D_SECRET] = (FULL_BUILD != 0) && imm[`ISK_LD_ELEN];
      end
      `ISK_UOP_STORE: begin
        uop_class[D_AUX] = 1'b1;
        uop_class[D_UNIT_LO+:`ISK_AUX_UNITS] = UNIT_DMA;
        uop_class[D_RDA] = 1'b1;
        uop_class[D_RDA8] = imm[`ISK_ST_LONG];
        uop_class[D_RDB] = imm[`ISK_ST_LONG];
      end
      `ISK_UOP_CLD: begin
        uop_class[D_AUX] = 1'b1;
        uop_class[D_UNIT_LO+:`ISK_AUX_UNITS] = UNIT_CTX;
        uop_class[D_WR] = 1'b1;
        uop_class[D_CLD] = 1'b1;
      end
      `ISK_UOP_CST: begin
        uop_class[D_AUX] = 1'b1;
        uop_class[D_UNIT_LO+:`ISK_AUX_UNITS] = UNIT_CTX;
        uop_class[D_RDA] = 1'b1;
        uop_class[D_CST] = 1'b1;
      end
      `ISK_UOP_PRE: begin
        uop_class[D_AUX] = 1'b1;
        uop_class[D_UNIT_LO+:`ISK_AUX_UNITS] = UNIT_PRE;
        uop_class[D_RDA] = (sub != `ISK_PR_FORMCHK) && (sub != `ISK_PR_HN);
        uop_class[D_WR] = (sub == `ISK_PR_MODCHK) || (sub == `ISK_PR_LCHK) || (sub == `ISK_PR_HN);
        uop_class[D_RDA8] = (sub == `ISK_PR_LCHK);
        uop_class[D_FW] = (sub == `ISK_PR_LCHK);
        uop_class[D_PRE] = 1'b1;
      end
      `ISK_UOP_SCAL: begin
        uop_class[D_AUX] = 1'b1;
        uop_class[D_UNIT_LO+:`ISK_AUX_UNITS] = UNIT_SCAL;
        uop_class[D_SCAL] = 1'b1;
        uop_class[D_WR] = (sub == `ISK_SC_DIGEST);
        uop_class[D_RDA] = (sub != `ISK_SC_NEXTD);
        uop_class[D_RDA8] = (sub == `ISK_SC_LWIN);
        uop_class[D_PART_RD] = (sub == `ISK_SC_LWIN);
        uop_class[D_FW] = (sub == `ISK_SC_NEXTD) || (sub == `ISK_SC_LWIN);
        uop_class[D_STREAM] = (sub == `ISK_SC_WNAF) || (sub == `ISK_SC_FIXED) ||
            (sub == `ISK_SC_NEXTD) || (sub == `ISK_SC_LWIN) ||
            ((FULL_BUILD != 0) && (sub == `ISK_SC_BLIND));
        uop_class[D_SECRET] = (FULL_BUILD != 0) && (sub == `ISK_SC_BLIND);
      end
      `ISK_UOP_KLD: begin
        if (FULL_BUILD != 0) begin
          uop_class[D_AUX] = 1'b1;
          uop_class[D_UNIT_LO+:`ISK_AUX_UNITS] = UNIT_KEY;
          uop_class[D_WR] = 1'b1;
          uop_class[D_SECRET] = 1'b1;
        end else begin
          uop_class[D_CTRL] = 1'b1;
        end
      end
      `ISK_UOP_KST: begin
        if (FULL_BUILD != 0) begin
          uop_class[D_AUX] = 1'b1;
          uop_class[D_UNIT_LO+:`ISK_AUX_UNITS] = UNIT_KEY;
          uop_class[D_RDA] = 1'b1;
          uop_class[D_SECRET] = 1'b1;
        end else begin
          uop_class[D_CTRL] = 1'b1;
        end
      end
      `ISK_UOP_RND: begin
        if (FULL_BUILD != 0) begin
          uop_class[D_AUX] = 1'b1;
          uop_class[D_UNIT_LO+:`ISK_AUX_UNITS] = UNIT_SCAL;
          uop_class[D_SCAL] = 1'b1;
          uop_class[D_WR] = 1'b1;
          uop_class[D_SECRET] = 1'b1;
        end else begin
          uop_class[D_CTRL] = 1'b1;
        end
      end

      // Long micro-ops name store values, apart from the registers of LBIND, LMVI and LMVO
      `ISK_UOP_LBIND: begin
        uop_class[D_MUL]   = 1'b1;
        uop_class[D_LONG]  = 1'b1;
        uop_class[D_LBIND] = 1'b1;
        uop_class[D_RDA]   = 1'b1;
      end
      `ISK_UOP_LMUL, `ISK_UOP_LRMOD, `ISK_UOP_LDBL, `ISK_UOP_LCOPY: begin
        uop_class[D_MUL]  = 1'b1;
        uop_class[D_LONG] = 1'b1;
      end
      `ISK_UOP_LCMP: begin
        uop_class[D_MUL]  = 1'b1;
        uop_class[D_LONG] = 1'b1;
        uop_class[D_FW]   = 1'b1;
      end
      `ISK_UOP_LMVI: begin
        uop_class[D_MUL]  = 1'b1;
        uop_class[D_LONG] = 1'b1;
        uop_class[D_RDA]  = 1'b1;
        uop_class[D_RDA8] = 1'b1;
        uop_class[D_FW]   = imm[`ISK_LI_CHECK];
      end
      `ISK_UOP_LMVO: begin
        uop_class[D_MUL] = 1'b1;
        uop_class[D_LONG] = 1'b1;
        uop_class[D_WR] = 1'b1;
        uop_class[D_WR8] = 1'b1;
        uop_class[D_PART_WR] = 1'b1;
      end
      default: uop_class[D_CTRL] = 1'b1;
    endcase
  end

endmodule
