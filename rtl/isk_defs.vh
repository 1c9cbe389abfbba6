// Ishikawa-PKA shared definitions
`ifndef ISK_DEFS_VH
`define ISK_DEFS_VH

// Datapath geometry
`define ISK_WORD_W 64
`define ISK_WORDS 9
`define ISK_REG_W 576
`define ISK_BEAT_W 256
`define ISK_BEAT_WORDS 4
`define ISK_BEATS 3
`define ISK_BEAT_IDX_W 2
`define ISK_NW_W 4
`define ISK_BITLEN_W 10
`define ISK_MPRIME_W 64

// Jobs, registers, contexts, rings
`define ISK_SLOTS 16
`define ISK_SLOT_W 4
`define ISK_NREGS 32
`define ISK_REG_IDX_W 5
`define ISK_BANKS 4
`define ISK_CTXS 16
`define ISK_CTX_W 4
`define ISK_GEN_W 4
`define ISK_RINGS 8
`define ISK_RING_W 3
`define ISK_RING_IDX_W 13
`define ISK_KEY_SLOT_W 5
`define ISK_KEY_SLOTS 32
`define ISK_KEY_W 64
`define ISK_RNG_W 64

// Long operands (MODEXP)
`define ISK_LONG_BITS 4096
`define ISK_LONG_BYTES 512
`define ISK_LONG_WORDS 64
`define ISK_LONG_REGS 8
`define ISK_LONG_REG_WORDS 8
`define ISK_LNW_W 7
`define ISK_LBITLEN_W 13
`define ISK_LCTXS 2
`define ISK_LCTX_W 1
`define ISK_LANES 4
`define ISK_LANE_W 2
`define ISK_LSTORE_ROWS 192
`define ISK_LSTORE_HALF_ROWS 96
`define ISK_LROW_W 8
`define ISK_LVAL_W 5
`define ISK_LIMM_W 8
`define ISK_LONG_LIMIT_W 4
`define ISK_LONG_LIMIT_RESET 4'd4
`define ISK_LONG_HALF_WORDS 16
`define ISK_LONG_W4_WORDS 32

// Host interfaces
`define ISK_AXI_ADDR_W 64
`define ISK_AXI_DATA_W 128
`define ISK_AXI_STRB_W 16
`define ISK_AXI_ID_W 4
`define ISK_AXIL_ADDR_W 12
`define ISK_AXIL_DATA_W 32
`define ISK_DESC_W 512
`define ISK_DESC_BEATS 4
`define ISK_CPL_W 128

// Descriptor fields (bit positions in the 512-bit little-endian descriptor)
`define ISK_DESC_OPCODE 7:0
`define ISK_DESC_CTX 11:8
`define ISK_DESC_KEY 20:16
`define ISK_DESC_FLAGS 31:24
`define ISK_DESC_LEN0 47:32
`define ISK_DESC_LEN1 63:48
`define ISK_DESC_LEN2 79:64
`define ISK_DESC_LEN3 95:80
`define ISK_DESC_TAG 191:128
`define ISK_DESC_ADDR0 255:192
`define ISK_DESC_ADDR1 319:256
`define ISK_DESC_ADDR2 383:320
`define ISK_DESC_ADDR3 447:384
`define ISK_DESC_RESULT 511:448
`define ISK_DESC_LEN_W 16
`define ISK_DESC_COFACTOR 103:96

// Descriptor flag bits
`define ISK_DFLAG_MOD_N 0
`define ISK_DFLAG_Y_ODD 1
`define ISK_DFLAG_FORM 3:2
`define ISK_DFLAG_DERIVE 4

// Curve forms of a context, chosen by the FORM flags of its CTX_LOAD
`define ISK_FORM_W 2
`define ISK_FORM_WEIER 2'd0
`define ISK_FORM_EDWARDS 2'd1
`define ISK_FORM_MONT 2'd2

// Operation form masks: one bit per form, plus EdDSA contexts (E, 255-bit p = 5 mod 8)
`define ISK_FMASK_W 4
`define ISK_FMASK_WEIER 0
`define ISK_FMASK_EDWARDS 1
`define ISK_FMASK_MONT 2
`define ISK_FMASK_EDDSA 3

// Key slot types (build F)
`define ISK_KTYPE_W 2
`define ISK_KTYPE_EC 2'd0
`define ISK_KTYPE_EDDSA 2'd1
`define ISK_KTYPE_XDH 2'd2
`define ISK_CURVE_TAG_W 128

// Completion record fields (bit positions in the 128-bit record)
`define ISK_CPL_TAG 63:0
`define ISK_CPL_STATUS 71:64
`define ISK_CPL_OPCODE 79:72
`define ISK_CPL_INDEX 95:80

// Error log record fields (bit positions in ERR_INFO)
`define ISK_ERR_W 32
`define ISK_ERR_INDEX 12:0
`define ISK_ERR_RING 18:16
`define ISK_ERR_STATUS 23:20
`define ISK_ERR_STATUS_HI 29
`define ISK_ERR_RESP 25:24
`define ISK_ERR_WRITE 26
`define ISK_ERR_CPL 27
`define ISK_ERR_ADDR 28
`define ISK_ERR_VALID 31

// Descriptor opcodes
`define ISK_OPC_W 8
`define ISK_OPC_CTX_LOAD 8'h01
`define ISK_OPC_VERIFY 8'h02
`define ISK_OPC_KEY_CHECK 8'h03
`define ISK_OPC_DECOMPRESS 8'h04
`define ISK_OPC_ED_VERIFY 8'h05
`define ISK_OPC_FADD 8'h10
`define ISK_OPC_FSUB 8'h11
`define ISK_OPC_FMUL 8'h12
`define ISK_OPC_FSQR 8'h13
`define ISK_OPC_FINV 8'h14
`define ISK_OPC_FEXP 8'h15
`define ISK_OPC_PADD 8'h20
`define ISK_OPC_PDBL 8'h21
`define ISK_OPC_PCHECK 8'h22
`define ISK_OPC_PMUL 8'h23
`define ISK_OPC_PMUL2 8'h24
`define ISK_OPC_SIGN 8'h30
`define ISK_OPC_ECDH 8'h31
`define ISK_OPC_KEYGEN 8'h32
`define ISK_OPC_ED_SIGN 8'h33
`define ISK_OPC_ED_KEYGEN 8'h34
`define ISK_OPC_XDH 8'h35
`define ISK_OPC_XDH_KEYGEN 8'h36
`define ISK_OPC_MODEXP 8'h40

// Completion status codes
`define ISK_STATUS_W 5
`define ISK_ST_OK 5'd0
`define ISK_ST_SIG_INVALID 5'd1
`define ISK_ST_RANGE 5'd2
`define ISK_ST_NOT_ON_CURVE 5'd3
`define ISK_ST_NOT_SQUARE 5'd4
`define ISK_ST_INFINITY 5'd5
`define ISK_ST_CTX_INVALID 5'd6
`define ISK_ST_CTX_BUSY 5'd7
`define ISK_ST_CTX_PARAM 5'd8
`define ISK_ST_KEY_EMPTY 5'd9
`define ISK_ST_BAD_OPCODE 5'd10
`define ISK_ST_DESC_ERROR 5'd11
`define ISK_ST_BUS_ERROR 5'd12
`define ISK_ST_ABORTED 5'd13
`define ISK_ST_KEY_INVALID 5'd14
`define ISK_ST_SUBGROUP 5'd15
`define ISK_ST_MODULUS 5'd16
`define ISK_ST_FORM 5'd17
`define ISK_ST_MSG_CHANGED 5'd18

// Context states
`define ISK_CTX_ST_W 2
`define ISK_CTX_INVALID 2'd0
`define ISK_CTX_LOADING 2'd1
`define ISK_CTX_VALID 2'd2

// Curve a-classes
`define ISK_ACLASS_W 2
`define ISK_ACLASS_ZERO 2'd0
`define ISK_ACLASS_M3 2'd1
`define ISK_ACLASS_GEN 2'd2

// Modulus select
`define ISK_MSEL_P 1'b0
`define ISK_MSEL_N 1'b1

// Micro-op word
`define ISK_UOP_W 48
`define ISK_UOP_OP 47:42
`define ISK_UOP_DST 41:37
`define ISK_UOP_SRCA 36:32
`define ISK_UOP_SRCB 31:27
`define ISK_UOP_MSEL 26
`define ISK_UOP_XMODE 25:24
`define ISK_UOP_IMM 23:0
`define ISK_UOP_OP_W 6
`define ISK_UOP_IMM_W 24
`define ISK_UADDR_W 12
`define ISK_UROM_DEPTH 4096

// Index modes of srca (table reads)
`define ISK_XMODE_NONE 2'd0
`define ISK_XMODE_IDX0 2'd1
`define ISK_XMODE_IDX1 2'd2

// Control micro-ops, executed inside isk_seq
`define ISK_UOP_NOP 6'h00
`define ISK_UOP_END 6'h01
`define ISK_UOP_JMP 6'h02
`define ISK_UOP_BR 6'h03
`define ISK_UOP_CALL 6'h04
`define ISK_UOP_RET 6'h05
`define ISK_UOP_LDCNT 6'h06
`define ISK_UOP_LOOP 6'h07
`define ISK_UOP_FAIL 6'h08
`define ISK_UOP_SETF 6'h09
`define ISK_UOP_SYNC 6'h0A
`define ISK_UOP_BRX 6'h0B

// ALU micro-ops
`define ISK_UOP_MADD 6'h10
`define ISK_UOP_MSUB 6'h11
`define ISK_UOP_MHALF 6'h12
`define ISK_UOP_CMP 6'h13
`define ISK_UOP_MSML 6'h14
`define ISK_UOP_ADD 6'h15
`define ISK_UOP_SUB 6'h16
`define ISK_UOP_SHR 6'h17
`define ISK_UOP_COPY 6'h18
`define ISK_UOP_SEL 6'h19
`define ISK_UOP_MNEG 6'h1A
`define ISK_UOP_SETI 6'h1B
`define ISK_UOP_CMPM 6'h1C

// Multiplier micro-op
`define ISK_UOP_MMUL 6'h20

// AUX micro-ops
`define ISK_UOP_LOAD 6'h28
`define ISK_UOP_STORE 6'h29
`define ISK_UOP_CLD 6'h2A
`define ISK_UOP_CST 6'h2B
`define ISK_UOP_PRE 6'h2C
`define ISK_UOP_SCAL 6'h2D
`define ISK_UOP_KLD 6'h2E
`define ISK_UOP_RND 6'h2F
`define ISK_UOP_KST 6'h30
`define ISK_UOP_SCRUB 6'h31
`define ISK_UOP_HASH 6'h32

// Long micro-ops, to the bound lane through the MUL port
`define ISK_UOP_LBIND 6'h38
`define ISK_UOP_LMUL 6'h39
`define ISK_UOP_LRMOD 6'h3A
`define ISK_UOP_LDBL 6'h3B
`define ISK_UOP_LCOPY 6'h3C
`define ISK_UOP_LCMP 6'h3D
`define ISK_UOP_LMVI 6'h3E
`define ISK_UOP_LMVO 6'h3F

// Long micro-op immediate bits
`define ISK_LI_WHOLE 0
`define ISK_LI_ONE 0
`define ISK_LI_CHECK 0

// Long information word, word 1 of the register written by PRE LCHK (word 0 holds m')
`define ISK_LINFO_NW 6:0
`define ISK_LINFO_BITLEN 28:16

// AUX target units (one-hot issue valid per unit)
`define ISK_AUX_UNITS 5
`define ISK_AUX_DMA 0
`define ISK_AUX_CTX 1
`define ISK_AUX_PRE 2
`define ISK_AUX_SCAL 3
`define ISK_AUX_KEY 4

// SEL condition sources, resolved into imm[8] by isk_seq before issue
`define ISK_SEL_PICK 8
`define ISK_SEL_SRC 10:9
`define ISK_SEL_STREAM 11
`define ISK_SEL_IDX 15:12
`define ISK_SEL_FLAG 14:12
`define ISK_SELSRC_IMM 2'd0
`define ISK_SELSRC_INDEX 2'd1
`define ISK_SELSRC_FLAG 2'd2

// Job flags
`define ISK_FLAGS_W 8
`define ISK_FLAG_EQ 0
`define ISK_FLAG_LT 1
`define ISK_FLAG_ZERO 2
`define ISK_FLAG_INF 3
`define ISK_FLAG_DSIGN 4
`define ISK_FLAG_DZERO 5
`define ISK_FLAG_DEND 6
`define ISK_FLAG_CARRY 7

// Control micro-op immediates
`define ISK_CI_TARGET 11:0
`define ISK_CI_FLAG 14:12
`define ISK_CI_NEG 15
`define ISK_CI_XCOND 19:16
`define ISK_CI_COUNT 11:0
`define ISK_CI_CNT 12
`define ISK_CI_CSRC 15:13
`define ISK_CI_STATUS 4:0
`define ISK_CI_FMASK 7:0
`define ISK_CI_FVAL 15:8
`define ISK_CSRC_IMM 3'd0
`define ISK_CSRC_NW 3'd1
`define ISK_CSRC_BITLEN 3'd2

// Extended branch conditions (BRX)
`define ISK_XCOND_ACLASS_ZERO 4'd0
`define ISK_XCOND_ACLASS_M3 4'd1
`define ISK_XCOND_ACLASS_GEN 4'd2
`define ISK_XCOND_FULL_BUILD 4'd3
`define ISK_XCOND_MOD_N 4'd4
`define ISK_XCOND_Y_ODD 4'd5
`define ISK_XCOND_FORM_E 4'd6
`define ISK_XCOND_FORM_M 4'd7
`define ISK_XCOND_DERIVE 4'd8

// LOAD immediate fields
`define ISK_LD_OPND 1:0
`define ISK_LD_PART 3:2
`define ISK_LD_KIND 5:4
`define ISK_LD_PART_WHOLE 2'd0
`define ISK_LD_PART_HI 2'd1
`define ISK_LD_PART_LO 2'd2
`define ISK_LD_KIND_ELEM 2'd0
`define ISK_LD_KIND_DIGEST 2'd1
`define ISK_LD_KIND_RAW 2'd2
`define ISK_LD_KIND_SIG 2'd3
`define ISK_LD_LONG 6
`define ISK_LD_ELEN 7
`define ISK_LD_LE 8
`define ISK_LD_EXACT 9

// STORE immediate fields
`define ISK_ST_ELEM 3:0
`define ISK_ST_LONG 6
`define ISK_ST_LE 8

// SCAL sub-operations: imm[3:0], stream imm[4], window imm[7:5]
`define ISK_SC_SUB 3:0
`define ISK_SC_STREAM 4
`define ISK_SC_WIN 7:5
`define ISK_SC_DIGEST 4'd0
`define ISK_SC_RANGE 4'd1
`define ISK_SC_WNAF 4'd2
`define ISK_SC_FIXED 4'd3
`define ISK_SC_NEXTD 4'd4
`define ISK_SC_BLIND 4'd5
`define ISK_SC_LWIN 4'd6
`define ISK_SC_FIRST 8

// KLD and KST immediate: key slot, placed by isk_seq from the descriptor
`define ISK_KY_SLOT 4:0

// s_key message header word
`define ISK_KH_SLOT 7:0
`define ISK_KH_WORDS 11:8
`define ISK_KH_RSVD 63:12
`define ISK_KEY_WORDS_MAX 9

// PRE sub-operations: imm[3:0]
`define ISK_PR_SUB 3:0
`define ISK_PR_MODCHK 4'd0
`define ISK_PR_ACLASS 4'd1
`define ISK_PR_LCHK 4'd2
`define ISK_PR_FORMCHK 4'd3
`define ISK_PR_HN 4'd4
`define ISK_PR_HASSE 4'd5

// PRE immediate fields placed by isk_seq from the descriptor
`define ISK_PR_FORM 5:4
`define ISK_PR_COFACTOR 15:8

// HASH immediate fields (build F)
`define ISK_HS_FIELDS 2:0
`define ISK_HS_FLEN 4:3
`define ISK_HS_STREAM 5
`define ISK_HS_OPND 7:6
`define ISK_HS_POLY 8
`define ISK_HS_KEY 13:9
`define ISK_HS_PDST 18:14
`define ISK_HS_RSVD 23:19
`define ISK_HS_FLEN_32 2'd0
`define ISK_HS_FLEN_64 2'd1
`define ISK_HS_FLEN_72 2'd2

// Context constant store fields (CLD and CST imm[5:0])
`define ISK_CF_W 6
`define ISK_CF_P 6'd0
`define ISK_CF_N 6'd1
`define ISK_CF_A_M 6'd2
`define ISK_CF_B_M 6'd3
`define ISK_CF_B3_M 6'd4
`define ISK_CF_R2_P 6'd5
`define ISK_CF_R2_N 6'd6
`define ISK_CF_ONE_P 6'd7
`define ISK_CF_ONE_N 6'd8
`define ISK_CF_A 6'd9
`define ISK_CF_B 6'd10
`define ISK_CF_GX_M 6'd11
`define ISK_CF_GY_M 6'd12
`define ISK_CF_P_MINUS_N 6'd13
`define ISK_CF_ORDER 6'd14
`define ISK_CF_D_M 6'd15
`define ISK_CF_D2_M 6'd16
`define ISK_CF_SQRTM1_M 6'd17
`define ISK_CF_A24_M 6'd18
`define ISK_CF_HN 6'd19
`define ISK_CF_TWIST 6'd20
`define ISK_CF_COFACTOR 6'd21
`define ISK_CF_CURVE_TAG 6'd22
`define ISK_CF_TAB 6'd32
`define ISK_CF_FIELDS 64

// Operand memory requester ports
`define ISK_OPM_PORTS 21
`define ISK_OPM_WPORTS 10
`define ISK_OPM_P_LANE_W0 0
`define ISK_OPM_P_ALU_W 4
`define ISK_OPM_P_DMA_W 5
`define ISK_OPM_P_CTX_W 6
`define ISK_OPM_P_SCAL_W 7
`define ISK_OPM_P_PRE_W 8
`define ISK_OPM_P_KEY_W 9
`define ISK_OPM_P_LANE_R0 10
`define ISK_OPM_P_ALU_RA 14
`define ISK_OPM_P_ALU_RB 15
`define ISK_OPM_P_DMA_R 16
`define ISK_OPM_P_CTX_R 17
`define ISK_OPM_P_SCAL_R 18
`define ISK_OPM_P_PRE_R 19
`define ISK_OPM_P_KEY_R 20
`define ISK_OPM_RD_LAT 3

// Unit completion ports into isk_seq
`define ISK_DONE_PORTS 10
`define ISK_DONE_LANE0 0
`define ISK_DONE_ALU 4
`define ISK_DONE_DMA 5
`define ISK_DONE_CTX 6
`define ISK_DONE_PRE 7
`define ISK_DONE_SCAL 8
`define ISK_DONE_KEY 9
`define ISK_IDX_W 4

// Modulus table read ports of isk_ctx
`define ISK_MOD_PORTS 4
`define ISK_MOD_P_LANE 0
`define ISK_MOD_P_ALU 1
`define ISK_MOD_P_SCAL 2
`define ISK_MOD_P_PRE 3

`endif
