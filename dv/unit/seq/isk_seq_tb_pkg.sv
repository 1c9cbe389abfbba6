// Sequencer test programs and reference interpreter
package isk_seq_tb_pkg;

  typedef bit [47:0] uop_t;

  function automatic uop_t uop(int op, int dst = 0, int srca = 0, int srcb = 0, int msel = 0,
                               int xmode = 0, int imm = 0);
    uop_t w;
    w[47:42] = op[5:0];
    w[41:37] = dst[4:0];
    w[36:32] = srca[4:0];
    w[31:27] = srcb[4:0];
    w[26] = msel[0];
    w[25:24] = xmode[1:0];
    w[23:0] = imm[23:0];
    return w;
  endfunction

  // Operation codes
  localparam int NOP = 'h00, END = 'h01, JMP = 'h02, BR = 'h03, CALL = 'h04, RET = 'h05;
  localparam int LDCNT = 'h06, LOOP = 'h07, FAIL = 'h08, SETF = 'h09, SYNC = 'h0A, BRX = 'h0B;
  localparam int MADD = 'h10, MSUB = 'h11, MHALF = 'h12, CMP = 'h13, MSML = 'h14, ADD = 'h15;
  localparam int SUB = 'h16, SHR = 'h17, COPY = 'h18, SEL = 'h19, MNEG = 'h1A, SETI = 'h1B;
  localparam int CMPM = 'h1C, MMUL = 'h20, LOAD = 'h28, STORE = 'h29, CLD = 'h2A, CST = 'h2B;
  localparam int PRE = 'h2C, SCAL = 'h2D, KLD = 'h2E, RND = 'h2F, KST = 'h30, SCRUB = 'h31;
  localparam int LBIND = 'h38, LMUL = 'h39, LRMOD = 'h3A, LDBL = 'h3B, LCOPY = 'h3C, LCMP = 'h3D;
  localparam int LMVI = 'h3E, LMVO = 'h3F;

  // Long-mode immediates
  localparam int LD_LONG = 'h40, LD_ELEN = 'h80, ST_LONG = 'h40, PR_LCHK = 2, SC_LWIN = 6;
  localparam int SC_FIRST = 'h100, LI_WHOLE = 1, LI_ONE = 1, LI_CHECK = 1;

  // PRE sub-operations of curve forms, and the branch conditions on the form and DERIVE
  localparam int PR_FORMCHK = 3, PR_HN = 4, PR_HASSE = 5;
  localparam int X_FORM_E = 6, X_FORM_M = 7, X_DERIVE = 8;
  localparam int FORM_W = 0, FORM_E = 1, FORM_M = 2;

  // Flags
  localparam int F_EQ = 0, F_LT = 1, F_ZERO = 2, F_INF = 3, F_DSIGN = 4, F_DZERO = 5;
  localparam int F_DEND = 6, F_CARRY = 7;

  // Marker for a LOAD that returns a bus error
  localparam int LOAD_FAULT = 'h800;

  function automatic int br_imm(int flag, int neg, int target);
    return target | (flag << 12) | (neg << 15);
  endfunction
  function automatic int brx_imm(int cond, int neg, int target);
    return target | (cond << 16) | (neg << 15);
  endfunction
  function automatic int ldcnt_imm(int cnt, int src, int value);
    return value | (cnt << 12) | (src << 13);
  endfunction
  function automatic int loop_imm(int cnt, int target);
    return target | (cnt << 12);
  endfunction
  function automatic int sel_index_imm(int stream, int index);
    return (1 << 9) | (stream << 11) | (index << 12);
  endfunction
  function automatic int sel_flag_imm(int flag);
    return (2 << 9) | (flag << 12);
  endfunction

  // Resolve a SEL condition source into imm[8] as the sequencer does before issue
  function automatic int sel_resolve(int imm, bit [3:0] idx0, bit [3:0] idx1, bit [7:0] flags);
    int src;
    bit pick;
    src = (imm >> 9) & 3;
    if (src == 1) pick = (((imm >> 11) & 1) ? idx1 : idx0) == 4'((imm >> 12) & 15);
    else if (src == 2) pick = flags[(imm>>12)&7];
    else return imm;
    return (imm & ~('h7 << 8)) | (int'(pick) << 8);
  endfunction

  // Place the job's form in imm[5:4] and its cofactor in imm[15:8] of a PRE, as the sequencer
  // does at issue
  function automatic int pre_place(int imm, int form, int cofactor);
    return (imm & ~'hff30) | ((cofactor & 'hff) << 8) | ((form & 3) << 4);
  endfunction

  // Entry points
  localparam int P_HAZARD = 0, P_LOOP = 32, P_STREAM = 64, P_CTRL = 96, P_RATE = 128;
  localparam int P_FAULT = 160, P_LOAD = 192, P_MULRATE = 224, P_INDEX = 256;
  localparam int P_SECRET = 288, P_SELECT = 320, P_BLIND = 352, P_SECRET_FAULT = 384;
  localparam int P_DUAL = 416, P_AUX_MIX = 448, P_MUL_RUN = 1024, P_ALU_RUN = 1536;
  localparam int P_LONG = 480;
  localparam int P_PLAIN_SELECT = 576;
  localparam int P_FORM_SUB = 608, P_FORM = 640;
  localparam int RUN_LENGTH = 256;

  // One micro-op of a long run of independent MMUL or ALU micro-ops
  function automatic uop_t run_word(bit alu, int i);
    int ops[4] = '{MADD, MSUB, COPY, MNEG};
    if (i >= RUN_LENGTH) return uop(END);
    if (!alu) return uop(MMUL, i % 16, 16 + i % 16, 16 + (i + 5) % 16);
    return uop(ops[i%4], i % 16, 16 + i % 16, 16 + (i + 3) % 16);
  endfunction

  function automatic uop_t prog_word(int addr);
    if (addr >= P_MUL_RUN && addr <= P_MUL_RUN + RUN_LENGTH) return run_word(0, addr - P_MUL_RUN);
    if (addr >= P_ALU_RUN && addr <= P_ALU_RUN + RUN_LENGTH) return run_word(1, addr - P_ALU_RUN);
    case (addr)
      // Register hazards
      0:  return uop(LOAD, 1, 0, 0, 0, 0, 0);
      1:  return uop(LOAD, 2, 0, 0, 0, 0, 1);
      2:  return uop(MMUL, 3, 1, 2);
      3:  return uop(MADD, 1, 4, 5);
      4:  return uop(STORE, 0, 3, 0, 0, 0, 0);
      5:  return uop(STORE, 0, 1, 0, 0, 0, 1);
      6:  return uop(MMUL, 6, 3, 3);
      7:  return uop(COPY, 3, 7);
      8:  return uop(MMUL, 8, 6, 1);
      9:  return uop(STORE, 0, 8, 0, 0, 0, 2);
      10: return uop(STORE, 0, 3, 0, 0, 0, 3);
      11: return uop(CMP, 0, 8, 6);
      12: return uop(BR, 0, 0, 0, 0, 0, br_imm(F_EQ, 0, 14));
      13: return uop(MADD, 9, 8, 8);
      14: return uop(STORE, 0, 9, 0, 0, 0, 4);
      15: return uop(MSUB, 10, 9, 1);
      16: return uop(MHALF, 10, 10);
      17: return uop(STORE, 0, 10, 0, 0, 0, 5);
      18: return uop(END);

      // Loops, calls and flag writers
      32: return uop(LDCNT, 0, 0, 0, 0, 0, ldcnt_imm(0, 0, 5));
      33: return uop(MMUL, 10, 10, 11);
      34: return uop(MADD, 11, 11, 10);
      35: return uop(CMP, 0, 10, 11);
      36: return uop(BR, 0, 0, 0, 0, 0, br_imm(F_LT, 0, 38));
      37: return uop(SUB, 12, 12, 11);
      38: return uop(LOOP, 0, 0, 0, 0, 0, loop_imm(0, 33));
      39: return uop(CALL, 0, 0, 0, 0, 0, 48);
      40: return uop(STORE, 0, 10, 0, 0, 0, 0);
      41: return uop(STORE, 0, 11, 0, 0, 0, 1);
      42: return uop(STORE, 0, 12, 0, 0, 0, 2);
      43: return uop(LDCNT, 0, 0, 0, 1, 0, ldcnt_imm(1, 1, 0));
      44: return uop(MADD, 15, 15, 10);
      45: return uop(LOOP, 0, 0, 0, 0, 0, loop_imm(1, 44));
      46: return uop(STORE, 0, 15, 0, 0, 0, 5);
      47: return uop(END);
      48: return uop(MSML, 13, 10, 0, 0, 0, 2);
      49: return uop(STORE, 0, 13, 0, 0, 0, 3);
      50: return uop(ADD, 14, 13, 10);
      51: return uop(BR, 0, 0, 0, 0, 0, br_imm(F_CARRY, 0, 53));
      52: return uop(SHR, 14, 14);
      53: return uop(STORE, 0, 14, 0, 0, 0, 4);
      54: return uop(RET);

      // Digit streams and index modes
      64: return uop(LOAD, 1, 0, 0, 0, 0, 0);
      65: return uop(SCAL, 0, 1, 0, 0, 0, 2);
      66: return uop(SCAL, 0, 1, 0, 0, 0, 3 | 16);
      67: return uop(LDCNT, 0, 0, 0, 0, 0, ldcnt_imm(1, 0, 4));
      68: return uop(SCAL, 0, 0, 0, 0, 0, 4);
      69: return uop(CLD, 4, 0, 0, 0, 1, 32);
      70: return uop(MMUL, 5, 16, 4, 0, 1);
      71: return uop(SCAL, 0, 0, 0, 0, 0, 4 | 16);
      72: return uop(MMUL, 6, 16, 5, 0, 2);
      73: return uop(BR, 0, 0, 0, 0, 0, br_imm(F_DZERO, 0, 75));
      74: return uop(MADD, 7, 7, 6);
      75: return uop(LOOP, 0, 0, 0, 0, 0, loop_imm(1, 68));
      76: return uop(STORE, 0, 7, 0, 0, 0, 0);
      77: return uop(STORE, 0, 5, 0, 0, 0, 1);
      78: return uop(STORE, 0, 6, 0, 0, 0, 2);
      79: return uop(SCAL, 0, 7, 0, 0, 0, 1);
      80: return uop(END);

      // Digit reads behind older users of the index
      256: return uop(LOAD, 1, 0, 0, 0, 0, 0);
      257: return uop(LOAD, 5, 0, 0, 0, 0, 1);
      258: return uop(SCAL, 0, 1, 0, 0, 0, 3 | (4 << 5));
      259: return uop(SCAL, 0, 0, 0, 0, 0, 4);
      260: return uop(MMUL, 5, 16, 5, 0, 1);
      261: return uop(SCAL, 0, 0, 0, 0, 0, 4);
      262: return uop(MMUL, 5, 16, 5, 0, 1);
      263: return uop(SCAL, 0, 0, 0, 0, 0, 4);
      264: return uop(MMUL, 5, 16, 5, 0, 1);
      265: return uop(STORE, 0, 5, 0, 0, 0, 0);
      266: return uop(END);

      // Key load and store
      288: return uop(LOAD, 1, 0, 0, 0, 0, 0);
      289: return uop(KLD, 2, 0, 0, 1, 0, 'h3f);
      290: return uop(MMUL, 3, 2, 1, 1);
      291: return uop(KST, 0, 3, 0, 1, 0, 'h20);
      292: return uop(MADD, 4, 3, 2);
      293: return uop(STORE, 0, 4, 0, 0, 0, 0);
      294: return uop(KLD, 5, 0, 0, 1, 0, 0);
      295: return uop(STORE, 0, 5, 0, 0, 0, 1);
      296: return uop(END);

      // Select condition sources
      320: return uop(LOAD, 1, 0, 0, 0, 0, 0);
      321: return uop(LOAD, 2, 0, 0, 0, 0, 1);
      322: return uop(SCAL, 0, 1, 0, 0, 0, 2);
      323: return uop(SCAL, 0, 2, 0, 0, 0, 3 | 16);
      324: return uop(LDCNT, 0, 0, 0, 0, 0, ldcnt_imm(0, 0, 6));
      325: return uop(SCAL, 0, 0, 0, 0, 0, 4);
      326: return uop(SEL, 3, 1, 2, 0, 0, sel_index_imm(0, 5));
      327: return uop(SEL, 4, 2, 1, 0, 0, sel_flag_imm(F_DSIGN));
      328: return uop(SCAL, 0, 0, 0, 0, 0, 4 | 16);
      329: return uop(SEL, 5, 3, 4, 0, 0, sel_index_imm(1, 2));
      330: return uop(CMP, 0, 3, 4);
      331: return uop(SEL, 6, 5, 3, 0, 0, sel_flag_imm(F_LT));
      332: return uop(SEL, 7, 6, 7, 0, 0, sel_index_imm(0, 9) | (1 << 8));
      333: return uop(MADD, 8, 8, 7);
      334: return uop(LOOP, 0, 0, 0, 0, 0, loop_imm(0, 325));
      335: return uop(STORE, 0, 8, 0, 0, 0, 0);
      336: return uop(SEL, 9, 1, 2, 0, 0, 1 << 8);
      337: return uop(STORE, 0, 9, 0, 0, 0, 1);
      338: return uop(END);

      // Blinded recoding and entropy
      352: return uop(LOAD, 1, 0, 0, 0, 0, 0);
      353: return uop(SCAL, 0, 1, 0, 0, 0, 5 | 16 | (4 << 5));
      354: return uop(SCAL, 0, 0, 0, 0, 0, 4 | 16);
      355: return uop(SEL, 2, 1, 0, 0, 0, sel_index_imm(1, 7));
      356: return uop(RND, 3, 0, 0, 1);
      357: return uop(MADD, 4, 3, 2);
      358: return uop(STORE, 0, 4, 0, 0, 0, 0);
      359: return uop(END);

      // Key load, then a failing operand load
      384: return uop(KLD, 2, 0, 0, 1, 0, 0);
      385: return uop(LOAD, 4, 0, 0, 0, 0, LOAD_FAULT);
      386: return uop(MMUL, 5, 4, 2);
      387: return uop(STORE, 0, 5, 0, 0, 0, 0);
      388: return uop(END);

      // Extended branches, SETF, SYNC and FAIL
      96:  return uop(SETF, 0, 0, 0, 0, 0, ((1 << F_INF) | (1 << F_ZERO)) | ((1 << F_INF) << 8));
      97:  return uop(BR, 0, 0, 0, 0, 0, br_imm(F_INF, 0, 99));
      98:  return uop(FAIL, 0, 0, 0, 0, 0, 3);
      99:  return uop(BRX, 0, 0, 0, 0, 0, brx_imm(4, 0, 102));
      100: return uop(SETI, 2, 0, 0, 0, 0, 'h55);
      101: return uop(JMP, 0, 0, 0, 0, 0, 103);
      102: return uop(SETI, 2, 0, 0, 0, 0, 'hAA);
      103: return uop(MMUL, 3, 2, 2);
      104: return uop(SYNC);
      105: return uop(STORE, 0, 3, 0, 0, 0, 0);
      106: return uop(BRX, 0, 0, 0, 0, 0, brx_imm(5, 0, 108));
      107: return uop(FAIL, 0, 0, 0, 0, 0, 1);
      108: return uop(CMPM, 0, 3);
      109: return uop(STORE, 0, 2, 0, 0, 0, 1);
      110: return uop(NOP);
      111: return uop(END);

      // Independent MUL and ALU stream
      128: return uop(MMUL, 0, 16, 24);
      129: return uop(MADD, 8, 16, 24);
      130: return uop(MMUL, 1, 17, 25);
      131: return uop(MADD, 9, 17, 25);
      132: return uop(MMUL, 2, 18, 26);
      133: return uop(MADD, 10, 18, 26);
      134: return uop(MMUL, 3, 19, 27);
      135: return uop(MADD, 11, 19, 27);
      136: return uop(MMUL, 4, 20, 28);
      137: return uop(MADD, 12, 20, 28);
      138: return uop(MMUL, 5, 21, 29);
      139: return uop(MADD, 13, 21, 29);
      140: return uop(MMUL, 6, 22, 30);
      141: return uop(MADD, 14, 22, 30);
      142: return uop(MMUL, 7, 23, 31);
      143: return uop(MADD, 15, 23, 31);
      144: return uop(END);

      // Unit fault
      160: return uop(MMUL, 1, 2, 3);
      161: return uop(LOAD, 4, 0, 0, 0, 0, LOAD_FAULT);
      162: return uop(MMUL, 5, 4, 4);
      163: return uop(MMUL, 6, 1, 1);
      164: return uop(STORE, 0, 6, 0, 0, 0, 0);
      165: return uop(END);

      // Context load
      192: return uop(LOAD, 1, 0, 0, 0, 0, 0);
      193: return uop(PRE, 2, 1, 0, 0, 0, 0);
      194: return uop(SYNC);
      195: return uop(CST, 0, 2, 0, 0, 0, 5);
      196: return uop(CLD, 3, 0, 0, 0, 0, 5);
      197: return uop(STORE, 0, 3, 0, 0, 0, 0);
      198: return uop(CALL, 0, 0, 0, 0, 0, P_FORM_SUB);
      199: return uop(END);

      // Independent MUL stream
      224: return uop(MMUL, 0, 16, 24);
      225: return uop(MMUL, 1, 17, 25);
      226: return uop(MMUL, 2, 18, 26);
      227: return uop(MMUL, 3, 19, 27);
      228: return uop(MMUL, 4, 20, 28);
      229: return uop(MMUL, 5, 21, 29);
      230: return uop(MMUL, 6, 22, 30);
      231: return uop(MMUL, 7, 23, 31);
      232: return uop(MMUL, 8, 16, 25);
      233: return uop(MMUL, 9, 17, 26);
      234: return uop(MMUL, 10, 18, 27);
      235: return uop(MMUL, 11, 19, 28);
      236: return uop(END);
      // Independent MUL, ALU and AUX micro-ops ready together, then their users
      416: return uop(MMUL, 1, 16, 17);
      417: return uop(MADD, 2, 18, 19);
      418: return uop(LOAD, 3, 0, 0, 0, 0, 2);
      419: return uop(MMUL, 4, 20, 21);
      420: return uop(MSUB, 5, 22, 23);
      421: return uop(CLD, 6, 0, 0, 0, 0, 9);
      422: return uop(MMUL, 7, 1, 2);
      423: return uop(MADD, 8, 4, 3);
      424: return uop(STORE, 0, 5, 0, 0, 0, 0);
      425: return uop(MMUL, 16, 24, 25);
      426: return uop(COPY, 17, 26);
      427: return uop(MMUL, 1, 27, 28);
      428: return uop(MNEG, 9, 6);
      429: return uop(MMUL, 10, 29, 30);
      430: return uop(MSUB, 11, 31, 0);
      431: return uop(LOAD, 12, 0, 0, 0, 0, 3);
      432: return uop(MMUL, 13, 10, 11);
      433: return uop(MADD, 14, 12, 9);
      434: return uop(STORE, 0, 7, 0, 0, 0, 1);
      435: return uop(STORE, 0, 13, 0, 0, 0, 2);
      436: return uop(MMUL, 15, 8, 14);
      437: return uop(MHALF, 2, 15);
      438: return uop(STORE, 0, 2, 0, 0, 0, 3);
      439: return uop(STORE, 0, 1, 0, 0, 0, 4);
      440: return uop(END);

      // Traffic for the DMA, context, precompute and scalar units
      448: return uop(LOAD, 1, 0, 0, 0, 0, 1);
      449: return uop(CLD, 2, 0, 0, 0, 0, 7);
      450: return uop(PRE, 3, 1, 0, 0, 0, 0);
      451: return uop(SCAL, 0, 2, 0, 0, 0, 3);
      452: return uop(SCAL, 0, 0, 0, 0, 0, 4);
      453: return uop(STORE, 0, 3, 0, 0, 0, 0);
      454: return uop(CLD, 4, 0, 0, 0, 0, 8);
      455: return uop(LOAD, 5, 0, 0, 0, 0, 2);
      456: return uop(STORE, 0, 4, 0, 0, 0, 1);
      457: return uop(STORE, 0, 5, 0, 0, 0, 2);
      458: return uop(END);

      // Long mode: staging, a binding of the size PRE LCHK reports, and long micro-ops mixed
      // with short products and ALU work on other registers
      480: return uop(BRX, 0, 0, 0, 0, 0, brx_imm(4, 0, 544));
      481: return uop(LOAD, 0, 0, 0, 0, 0, LD_LONG | 0);
      482: return uop(LOAD, 8, 0, 0, 0, 0, LD_LONG | 1);
      483: return uop(LOAD, 16, 0, 0, 0, 0, LD_LONG | LD_ELEN | 2);
      484: return uop(SYNC);
      485: return uop(PRE, 24, 0, 0, 0, 0, PR_LCHK);
      486: return uop(BR, 0, 0, 0, 0, 0, br_imm(F_ZERO, 0, 489));
      487: return uop(LBIND, 0, 24);
      488: return uop(JMP, 0, 0, 0, 0, 0, 490);
      489: return uop(LBIND, 0, 24, 0, 0, 0, LI_WHOLE);
      490: return uop(LMVI, 0, 0);
      491: return uop(LMVI, 4, 8, 0, 0, 0, LI_CHECK);
      492: return uop(BR, 0, 0, 0, 0, 0, br_imm(F_CARRY, 0, 494));
      493: return uop(LCMP, 0, 4, 0);
      494: return uop(LRMOD, 3);
      495: return uop(LDBL, 1, 3);
      496: return uop(LDCNT, 0, 0, 0, 0, 0, ldcnt_imm(0, 0, 3));
      497: return uop(LMUL, 1, 1, 1);
      498: return uop(MADD, 25, 26, 27);
      499: return uop(MMUL, 28, 29, 30);
      500: return uop(LOOP, 0, 0, 0, 0, 0, loop_imm(0, 497));
      501: return uop(SCAL, 0, 16, 0, 0, 0, SC_LWIN | (4 << 5) | SC_FIRST);
      502: return uop(SCAL, 0, 0, 0, 0, 0, 4);
      503: return uop(LMUL, 1, 3, 1, 0, 1);
      504: return uop(MMUL, 29, 28, 31);
      505: return uop(LCOPY, 2, 1);
      506: return uop(LMUL, 1, 1, 0, 0, 0, LI_ONE);
      507: return uop(LMVO, 0, 1);
      508: return uop(STORE, 0, 0, 24, 0, 0, ST_LONG | 0);
      509: return uop(COPY, 31, 3);
      510: return uop(STORE, 0, 31, 0, 0, 0, 1);
      511: return uop(STORE, 0, 25, 0, 0, 0, 2);
      512: return uop(END);

      // Long products that keep the long context busy
      544: return uop(LOAD, 8, 0, 0, 0, 0, LD_LONG | 1);
      545: return uop(LOAD, 16, 0, 0, 0, 0, LD_LONG | LD_ELEN | 2);
      546: return uop(PRE, 24, 8, 0, 0, 0, PR_LCHK);
      547: return uop(BR, 0, 0, 0, 0, 0, br_imm(F_ZERO, 1, 550));
      548: return uop(LBIND, 0, 24, 0, 0, 0, LI_WHOLE);
      549: return uop(JMP, 0, 0, 0, 0, 0, 551);
      550: return uop(LBIND, 0, 24);
      551: return uop(LMVI, 5, 8);
      552: return uop(SETI, 12, 0, 0, 0, 0, 77);
      553: return uop(LDCNT, 1, 0, 0, 0, 0, ldcnt_imm(1, 0, 6));
      554: return uop(LMUL, 5, 5, 5);
      555: return uop(LMUL, 6, 5, 5);
      556: return uop(LOOP, 0, 0, 0, 0, 0, loop_imm(1, 554));
      // Put a short product on the lanes as the LMVO becomes ready, since the LMVO must wait for it
      557: return uop(SYNC);
      558: return uop(MMUL, 29, 28, 30);
      559: return uop(LMVO, 8, 6);
      560: return uop(STORE, 0, 8, 24, 0, 0, ST_LONG | 0);
      561: return uop(END);

      // Selects on an immediate pick, each reading a result still in flight
      576: return uop(LOAD, 1, 0, 0, 0, 0, 0);
      577: return uop(LOAD, 2, 0, 0, 0, 0, 1);
      578: return uop(SEL, 3, 1, 2);
      579: return uop(MMUL, 4, 1, 3);
      580: return uop(SEL, 5, 1, 4);
      581: return uop(MADD, 6, 5, 2);
      582: return uop(SEL, 7, 6, 5, 0, 0, 1 << 8);
      583: return uop(SEL, 8, 2, 7);
      584: return uop(MMUL, 9, 8, 8);
      585: return uop(MMUL, 10, 9, 4);
      586: return uop(SEL, 11, 9, 10, 0, 0, 1 << 8);
      587: return uop(SEL, 4, 3, 11);
      588: return uop(STORE, 0, 4, 0, 0, 0, 0);
      589: return uop(STORE, 0, 7, 0, 0, 0, 1);
      590: return uop(STORE, 0, 8, 0, 0, 0, 2);
      591: return uop(STORE, 0, 11, 0, 0, 0, 3);
      592: return uop(END);

      // Branches on the job's form and DERIVE flag, then PRE micro-ops that carry the form and
      // cofactor, HASSE reading the register HN writes
      608: return uop(BRX, 0, 0, 0, 0, 0, brx_imm(X_FORM_E, 0, 611));
      609: return uop(SETI, 20, 0, 0, 0, 0, 'h11);
      610: return uop(JMP, 0, 0, 0, 0, 0, 612);
      611: return uop(SETI, 20, 0, 0, 0, 0, 'h22);
      612: return uop(BRX, 0, 0, 0, 0, 0, brx_imm(X_FORM_M, 1, 615));
      613: return uop(SETI, 21, 0, 0, 0, 0, 'h33);
      614: return uop(JMP, 0, 0, 0, 0, 0, 616);
      615: return uop(SETI, 21, 0, 0, 0, 0, 'h44);
      616: return uop(BRX, 0, 0, 0, 0, 0, brx_imm(X_DERIVE, 0, 619));
      617: return uop(SETI, 22, 0, 0, 0, 0, 'h55);
      618: return uop(JMP, 0, 0, 0, 0, 0, 620);
      619: return uop(SETI, 22, 0, 0, 0, 0, 'h66);
      620: return uop(PRE, 23, 20, 0, 1, 0, PR_HN);
      621: return uop(PRE, 0, 23, 0, 0, 0, PR_HASSE);
      622: return uop(PRE, 0, 21, 0, 0, 0, PR_FORMCHK);
      623: return uop(RET);

      640: return uop(LOAD, 1, 0, 0, 0, 0, 0);
      641: return uop(CALL, 0, 0, 0, 0, 0, P_FORM_SUB);
      642: return uop(STORE, 0, 20, 0, 0, 0, 0);
      643: return uop(STORE, 0, 21, 0, 0, 0, 1);
      644: return uop(STORE, 0, 22, 0, 0, 0, 2);
      645: return uop(STORE, 0, 23, 0, 0, 0, 3);
      646: return uop(END);
      default: return uop(END);
    endcase
  endfunction

  // Opcode table of the test build
  // Form masks of the test opcodes: 0x26 runs on W only and 0x27 on EdDSA contexts only
  function automatic bit [3:0] forms_of(input bit [7:0] opcode);
    case (opcode)
      8'h26:   return 4'b0001;
      8'h27:   return 4'b1000;
      default: return 4'b1111;
    endcase
  endfunction

  function automatic void entry_of(input bit [7:0] opcode, output int entry, output bit valid,
                                   output bit full_only);
    valid = 1;
    full_only = 0;
    case (opcode)
      8'h01: entry = P_LOAD;
      8'h02: entry = P_CTRL;
      8'h04: entry = P_RATE;
      8'h10: entry = P_HAZARD;
      8'h11: entry = P_FAULT;
      8'h12: entry = P_LOOP;
      8'h13: entry = P_MULRATE;
      8'h14: entry = P_DUAL;
      8'h15: entry = P_AUX_MIX;
      8'h16: entry = P_MUL_RUN;
      8'h17: entry = P_ALU_RUN;
      8'h20: entry = P_HAZARD;
      8'h23: entry = P_STREAM;
      8'h24: entry = P_INDEX;
      8'h25: entry = P_PLAIN_SELECT;
      8'h26: entry = P_RATE;
      8'h27: entry = P_RATE;
      8'h28: entry = P_FORM;
      8'h40: entry = P_LONG;
      8'h30: begin
        entry = P_SECRET;
        full_only = 1;
      end
      8'h31: begin
        entry = P_SELECT;
        full_only = 1;
      end
      8'h32: begin
        entry = P_BLIND;
        full_only = 1;
      end
      8'h33: begin
        entry = P_SECRET_FAULT;
        full_only = 1;
      end
      default: begin
        entry = 0;
        valid = 0;
      end
    endcase
  endfunction

  // Value and flag models shared by the unit stubs and the interpreter
  function automatic bit [31:0] mix(int op, bit [31:0] va, bit [31:0] vb, int imm);
    return va * 32'd31 + vb * 32'd17 + imm * 7 + op + 1;
  endfunction

  function automatic void alu_flags(int op, bit [31:0] va, bit [31:0] vb, output bit [7:0] fmask,
                                    output bit [7:0] fval);
    fmask = 0;
    fval  = 0;
    case (op)
      CMP: begin
        fmask = (1 << F_EQ) | (1 << F_LT) | (1 << F_ZERO);
        fval[F_EQ] = (va[1:0] == vb[1:0]);
        fval[F_LT] = (va[1:0] < vb[1:0]);
        fval[F_ZERO] = (va[2:0] == 0);
      end
      CMPM: begin
        fmask = (1 << F_EQ) | (1 << F_LT) | (1 << F_ZERO);
        fval[F_EQ] = (va[1:0] == 3);
        fval[F_LT] = (va[1:0] < 3);
        fval[F_ZERO] = (va[2:0] == 0);
      end
      ADD: begin
        fmask = (1 << F_CARRY);
        fval[F_CARRY] = va[0] ^ vb[0];
      end
      SUB: begin
        fmask = (1 << F_LT) | (1 << F_ZERO);
        fval[F_LT] = (va[1:0] < vb[1:0]);
        fval[F_ZERO] = (va == vb);
      end
      default: ;
    endcase
  endfunction

  function automatic void next_digit(int slot, int stream, int k, output bit [3:0] idx,
                                     output bit [7:0] fval);
    idx = 4'((k * 5 + slot * 3 + stream * 7) & 15);
    fval = 0;
    fval[F_DZERO] = (idx % 3 == 0);
    fval[F_DSIGN] = idx[0];
    fval[F_DEND] = 0;
  endfunction

  localparam bit [7:0] DIGIT_FMASK = (1 << F_DZERO) | (1 << F_DSIGN) | (1 << F_DEND);

  function automatic bit [31:0] init_value(int slot, int r);
    return (r * 32'h01010101) ^ (slot << 20) ^ 32'h5a5a0000;
  endfunction

  function automatic bit [31:0] op_value(int op, int slot, int ctx, bit [31:0] va, bit [31:0] vb,
                                         int imm);
    case (op)
      SETI: return 32'(imm);
      LOAD: return mix(op, 32'(slot), 0, imm);
      CLD: return mix(op, 32'(ctx), 0, imm & 63);
      default: return mix(op, va, vb, imm);
    endcase
  endfunction

  // Register use of a micro-op
  function automatic void uses(int op, int imm, output bit wr, output bit rda, output bit rdb);
    int sub;
    sub = imm & 15;
    wr  = 0;
    rda = 0;
    rdb = 0;
    case (op)
      MMUL, MADD, MSUB, SEL, ADD, SUB: begin
        wr  = 1;
        rda = 1;
        rdb = 1;
      end
      MHALF, MSML, SHR, COPY, MNEG: begin
        wr  = 1;
        rda = 1;
      end
      CMP: begin
        rda = 1;
        rdb = 1;
      end
      CMPM, CST, LBIND, LMVI: rda = 1;
      STORE: begin
        rda = 1;
        rdb = (imm & ST_LONG) != 0;
      end
      SETI, LOAD, CLD, KLD, RND, LMVO: wr = 1;
      KST: rda = 1;
      PRE: begin
        rda = (sub != PR_FORMCHK && sub != PR_HN);
        wr  = (sub == 0 || sub == PR_LCHK || sub == PR_HN);
      end
      SCAL: begin
        rda = (sub != 4);
        wr  = (sub == 0);
      end
      default: ;
    endcase
  endfunction

  // Long operands, eight registers from a multiple of 8
  function automatic bit long_source(int op, int imm);
    return (op == STORE && (imm & ST_LONG) != 0) || (op == PRE && (imm & 15) == PR_LCHK) ||
        (op == SCAL && (imm & 15) == SC_LWIN) || op == LMVI;
  endfunction
  function automatic bit long_dest(int op, int imm);
    return (op == LOAD && (imm & LD_LONG) != 0) || op == LMVO;
  endfunction
  function automatic bit is_long_op(int op);
    return op >= LBIND && op <= LMVO;
  endfunction

  // Registers a micro-op writes and reads
  function automatic void reg_masks(int op, int imm, int dst, int a, int b, output bit [31:0] wm,
                                    output bit [31:0] rm);
    bit wr, rda, rdb;
    uses(op, imm, wr, rda, rdb);
    wm = 0;
    rm = 0;
    if (wr) wm = long_dest(op, imm) ? (32'hff << (dst & 24)) : (32'd1 << dst);
    if (rda) rm = long_source(op, imm) ? (32'hff << (a & 24)) : (32'd1 << a);
    if (rdb) rm |= 32'd1 << b;
  endfunction

  // Registers an LMVO writes, standing for ceil(N/8) of the value's word count
  function automatic int mvo_regs(bit [31:0] v);
    return 1 + int'(v % 8);
  endfunction

  // Value of register i of a long destination
  function automatic bit [31:0] long_word(bit [31:0] v, int i);
    return v + 32'(i) * 32'h9e37;
  endfunction

  // Effect of a long micro-op on the store values and the flags. va is the fold of the source
  // registers of LMVI.
  function automatic void long_exec(int op, int imm, bit [31:0] la, bit [31:0] lb, bit [31:0] va,
                                    output bit wr, output bit [31:0] value, output bit [7:0] fm,
                                    output bit [7:0] fv);
    wr = 1;
    value = 0;
    fm = 0;
    fv = 0;
    case (op)
      LMUL: value = mix(op, la, (imm & LI_ONE) ? 32'd1 : lb, 0);
      LRMOD: value = mix(op, 0, 0, 0);
      LDBL: value = mix(op, la, 0, 0);
      LCOPY: value = la;
      LMVI: begin
        value = va;
        if (imm & LI_CHECK) begin
          fm = 1 << F_CARRY;
          fv[F_CARRY] = va[0];
        end
      end
      LCMP: begin
        wr = 0;
        fm = (1 << F_EQ) | (1 << F_LT);
        fv[F_EQ] = la[1:0] == lb[1:0];
        fv[F_LT] = la[1:0] < lb[1:0];
      end
      default: wr = 0;
    endcase
  endfunction

  // Flags of PRE LCHK and SCAL LWIN from their folded source
  function automatic void aux_long_flags(int op, bit [31:0] va, output bit [7:0] fm,
                                         output bit [7:0] fv);
    bit [31:0] h;
    fm = 0;
    fv = 0;
    h  = va * 32'h9e3779b1;
    if (op == PRE) begin
      fm = (1 << F_ZERO) | (1 << F_CARRY);
      fv[F_ZERO] = h[29];
      fv[F_CARRY] = h[30];
    end else if (op == SCAL) begin
      fm = 1 << F_ZERO;
    end
  endfunction

  // In-order reference run of one job
  typedef struct {
    bit [31:0] regs[32];
    bit [31:0] stores[int];
    bit [4:0]  status;
    int        uops;
    bit [47:0] longs[$];
  } iss_result_t;

  function automatic void run_iss(int entry, int slot, int ctx, bit [7:0] dflags, int aclass,
                                  int nw_p, int nw_n, int bitlen_p, int bitlen_n, int key, bit full,
                                  int form, int cofactor, output iss_result_t res);
    bit [31:0] regs  [32];
    bit [ 7:0] flags;
    int pc, steps, sp;
    int stack[4];
    int count[2];
    int digit_k[2];
    bit [3:0] idx[2];
    bit [31:0] lv[32];
    for (int r = 0; r < 32; r++) regs[r] = init_value(slot, r);
    for (int v = 0; v < 32; v++) lv[v] = 0;
    res.longs.delete();
    flags = 0;
    pc = entry;
    sp = 0;
    count[0] = 0;
    count[1] = 0;
    digit_k[0] = 0;
    digit_k[1] = 0;
    idx[0] = 0;
    idx[1] = 0;
    res.status = 0;
    res.uops = 0;
    res.stores.delete();
    for (steps = 0; steps < 10000; steps++) begin
      uop_t w;
      int op, dst, a, b, msel, xm, imm, field, sub;
      bit wr, rda, rdb;
      bit [31:0] va, vb;
      w = prog_word(pc);
      op = w[47:42];
      dst = w[41:37];
      a = w[36:32];
      b = w[31:27];
      msel = w[26];
      xm = w[25:24];
      imm = w[23:0];
      sub = imm & 15;
      pc = pc + 1;
      if (xm != 0) begin
        if (op == CLD) imm = (imm & ~63) | (((imm & 63) + 2 * idx[xm-1]) & 63);
        else a = (a + idx[xm-1]) & 31;
      end
      if (full && (op == KLD || op == KST)) imm = (imm & ~31) | (key & 31);
      if (op == SEL) imm = sel_resolve(imm, idx[0], idx[1], flags);
      if (op == PRE) imm = pre_place(imm, form, cofactor);
      uses(op, imm, wr, rda, rdb);
      if (op >= MADD) res.uops++;
      va = rda ? regs[a] : 0;
      vb = rdb ? regs[b] : 0;
      if (long_source(op, imm)) begin
        va = 0;
        for (int r = a & 24; r < (a & 24) + 8; r++) va = va * 32'd31 + regs[r];
      end
      if (is_long_op(op)) begin
        uop_t lw;
        bit lwr;
        bit [31:0] value;
        bit [7:0] fm, fv;
        lw = w;
        lw[36:32] = a[4:0];
        res.longs.push_back(lw);
        long_exec(op, imm, lv[a], lv[b], va, lwr, value, fm, fv);
        if (lwr) lv[dst] = value;
        if (op == LMVO)
          for (int i = 0; i < mvo_regs(lv[a]); i++) regs[(dst&24)+i] = long_word(lv[a], i);
        flags = (flags & ~fm) | (fv & fm);
        continue;
      end
      case (op)
        NOP, SYNC: ;
        END: break;
        JMP: pc = imm & 'h7ff;
        BR: if (flags[(imm>>12)&7] ^ ((imm >> 15) & 1)) pc = imm & 'h7ff;
        BRX: begin
          bit c;
          case ((imm >> 16) & 15)
            0: c = (aclass == 0);
            1: c = (aclass == 1);
            2: c = (aclass == 2);
            3: c = 0;
            4: c = dflags[0];
            5: c = dflags[1];
            X_FORM_E: c = (form == FORM_E);
            X_FORM_M: c = (form == FORM_M);
            X_DERIVE: c = dflags[4];
            default: c = 0;
          endcase
          if (c ^ ((imm >> 15) & 1)) pc = imm & 'h7ff;
        end
        CALL: begin
          stack[sp&3] = pc;
          sp = sp + 1;
          pc = imm & 'h7ff;
        end
        RET: begin
          sp = sp - 1;
          pc = stack[sp&3];
        end
        LDCNT: begin
          int src;
          int v;
          src = (imm >> 13) & 7;
          if (src == 1) v = msel ? nw_n : nw_p;
          else if (src == 2) v = msel ? bitlen_n : bitlen_p;
          else v = imm & 'hfff;
          count[(imm>>12)&1] = v;
        end
        LOOP: begin
          int c;
          c = (imm >> 12) & 1;
          count[c] = (count[c] - 1) & 'hfff;
          if (count[c] != 0) pc = imm & 'h7ff;
        end
        FAIL: begin
          res.status = imm & 31;
          break;
        end
        SETF: flags = (flags & ~imm[7:0]) | (imm[15:8] & imm[7:0]);
        STORE: res.stores[imm&15] = va;
        SCAL: begin
          if (sub == 4) begin
            int s;
            bit [7:0] fv;
            bit [3:0] ix;
            s = (imm >> 4) & 1;
            next_digit(slot, s, digit_k[s], ix, fv);
            digit_k[s]++;
            idx[s] = ix;
            flags  = (flags & ~DIGIT_FMASK) | (fv & DIGIT_FMASK);
          end else if (sub == 2 || sub == 3 || sub == 5 || sub == SC_LWIN) begin
            digit_k[(imm>>4)&1] = 0;
            if (sub == SC_LWIN) begin
              bit [7:0] fm, fv;
              aux_long_flags(op, va, fm, fv);
              flags = (flags & ~fm) | (fv & fm);
            end
          end else if (wr) begin
            regs[dst] = op_value(op, slot, ctx, va, vb, imm);
          end
        end
        default: begin
          bit [7:0] fm, fv;
          alu_flags(op, va, vb, fm, fv);
          if (op == PRE && sub == PR_LCHK) aux_long_flags(op, va, fm, fv);
          flags = (flags & ~fm) | (fv & fm);
          if (wr && long_dest(op, imm)) begin
            for (int i = 0; i < 8; i++)
            regs[(dst&24)+i] = long_word(op_value(op, slot, ctx, va, vb, imm), i);
          end else if (wr) begin
            regs[dst] = op_value(op, slot, ctx, va, vb, imm);
          end
        end
      endcase
    end
    res.regs = regs;
  endfunction

endpackage
