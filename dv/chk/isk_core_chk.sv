// Core result checker
//
// Keeps a shadow copy of every job register from the operand memory's write
// grants and recomputes each multiplier and ALU result from the shadow
// operands at issue time with the OpenSSL reference functions. A mismatch at
// the final write means the unit computed a wrong value or an operand changed
// between issue and read. Issue of a micro-op whose source still waits for an
// older result is reported as a read-after-write violation.
//
// The blinding factor of a SCAL BLIND stream is not observed, so its digits
// are not predicted. The checker checks the stream's shape instead and
// rebuilds k' from the digits read, which must equal the scalar mod n.
`include "isk_defs.vh"

module isk_core_chk
  import isk_ref_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [`ISK_OPM_PORTS-1:0]                  opm_valid,
    input logic [`ISK_OPM_PORTS-1:0]                  opm_ready,
    input logic [`ISK_OPM_PORTS*`ISK_SLOT_W-1:0]      opm_slot,
    input logic [`ISK_OPM_PORTS*`ISK_REG_IDX_W-1:0]   opm_reg,
    input logic [`ISK_OPM_PORTS*`ISK_BEAT_IDX_W-1:0]  opm_beat,
    input logic [`ISK_OPM_PORTS*`ISK_BEAT_W-1:0]      opm_wdata,
    input logic [`ISK_OPM_PORTS-1:0]                  opm_final,

    input logic                       mul_valid,
    input logic                       mul_ready,
    input logic [    `ISK_SLOT_W-1:0] mul_slot,
    input logic [     `ISK_CTX_W-1:0] mul_ctx,
    input logic [      `ISK_NW_W-1:0] mul_nw,
    input logic [`ISK_REG_IDX_W-1:0]  mul_dst,
    input logic [`ISK_REG_IDX_W-1:0]  mul_srca,
    input logic [`ISK_REG_IDX_W-1:0]  mul_srcb,
    input logic                       mul_msel,
    input logic                       mul_long,
    input logic [ `ISK_UOP_OP_W-1:0]  mul_op,

    input logic                       alu_valid,
    input logic                       alu_ready,
    input logic [    `ISK_SLOT_W-1:0] alu_slot,
    input logic [     `ISK_CTX_W-1:0] alu_ctx,
    input logic [      `ISK_NW_W-1:0] alu_nw,
    input logic [ `ISK_UOP_OP_W-1:0]  alu_op,
    input logic [`ISK_REG_IDX_W-1:0]  alu_dst,
    input logic [`ISK_REG_IDX_W-1:0]  alu_srca,
    input logic [`ISK_REG_IDX_W-1:0]  alu_srcb,
    input logic                       alu_msel,
    input logic [`ISK_UOP_IMM_W-1:0]  alu_imm,

    input logic                      alu_done_valid,
    input logic [   `ISK_SLOT_W-1:0] alu_done_slot,
    input logic [  `ISK_FLAGS_W-1:0] alu_done_fmask,
    input logic [  `ISK_FLAGS_W-1:0] alu_done_fval,

    input logic [`ISK_AUX_UNITS-1:0]  aux_valid,
    input logic [`ISK_AUX_UNITS-1:0]  aux_ready,
    input logic [    `ISK_SLOT_W-1:0] aux_slot,
    input logic [     `ISK_CTX_W-1:0] aux_ctx,
    input logic [      `ISK_NW_W-1:0] aux_nw,
    input logic [ `ISK_UOP_OP_W-1:0]  aux_op,
    input logic [`ISK_REG_IDX_W-1:0]  aux_dst,
    input logic [`ISK_REG_IDX_W-1:0]  aux_srca,
    input logic                       aux_msel,
    input logic [`ISK_UOP_IMM_W-1:0]  aux_imm,

    input logic                      pre_done_valid,
    input logic [   `ISK_SLOT_W-1:0] pre_done_slot,
    input logic [ `ISK_STATUS_W-1:0] pre_done_status,

    input logic                      scal_done_valid,
    input logic [   `ISK_SLOT_W-1:0] scal_done_slot,
    input logic [ `ISK_STATUS_W-1:0] scal_done_status,
    input logic [  `ISK_FLAGS_W-1:0] scal_done_fmask,
    input logic [  `ISK_FLAGS_W-1:0] scal_done_fval,
    input logic                      scal_done_idx_we,
    input logic                      scal_done_idx_stream,
    input logic [    `ISK_IDX_W-1:0] scal_done_idx,

    input logic                          dig_valid,
    input logic [         `ISK_SLOT_W-1:0] dig_slot,
    input logic [`ISK_DESC_LEN_W-1:0]      dig_len,

    input logic                      mod_wr_valid,
    input logic [    `ISK_CTX_W-1:0] mod_wr_ctx,
    input logic                      mod_wr_msel,
    input logic [    `ISK_REG_W-1:0] mod_wr_m
);

  localparam int Slots = `ISK_SLOTS;
  localparam int Regs = `ISK_NREGS;
  localparam int WritePorts = `ISK_OPM_WPORTS;
  localparam int LanePorts = 4;

  typedef bit [575:0] value_t;
  typedef bit [767:0] wide_t;

  value_t shadow[Slots][Regs];
  value_t modulus[`ISK_CTXS][2];
  value_t expect_value[Slots][Regs];
  int expect_nw[Slots][Regs];
  bit expect_valid[Slots][Regs];
  int pre_dst[Slots];
  string expect_what[Slots][Regs];
  bit [`ISK_FLAGS_W-1:0] expect_flags[Slots];
  bit expect_flags_valid[Slots];
  bit expect_unknown[Slots][Regs];
  value_t context_store[`ISK_CTXS][64];
  int digits[Slots][2][$];
  bit digits_wnaf[Slots][2];
  int next_digit[Slots];
  bit next_digit_valid[Slots];
  bit next_digit_stream[Slots];
  bit regular[Slots][2];
  int regular_width[Slots][2];
  int regular_total[Slots][2];
  int regular_read[Slots][2];
  int regular_bits[Slots][2];
  value_t regular_scalar[Slots][2];
  value_t regular_order[Slots][2];
  wide_t regular_value[Slots][2];
  int exp_len[Slots];
  int piece_cursor[Slots];
  int errors = 0;
  int checked = 0;

  // Mask a value to nw words
  function automatic value_t words(value_t v, int nw);
    value_t mask;
    mask = '0;
    for (int w = 0; w < nw; w++) mask[w*64+:64] = '1;
    return v & mask;
  endfunction

  // Report a mismatch, a few times at most
  function automatic void report(string text);
    errors++;
    if (errors <= 20) $display("[%0t] ERROR core check: %s", $time, text);
  endfunction

  // Flag a source that still waits for an older result
  function automatic void check_source(int slot, int register, string what);
    if (expect_valid[slot][register])
      report($sformatf("%s in slot %0d reads r%0d while %s is still pending", what, slot, register,
                       expect_what[slot][register]));
  endfunction

  // Record the value a unit must write
  function automatic void expect_write(int slot, int register, value_t v, int nw, string what);
    if (expect_valid[slot][register])
      report($sformatf("%s in slot %0d writes r%0d while %s is still pending", what, slot, register,
                       expect_what[slot][register]));
    expect_value[slot][register] = words(v, nw);
    expect_nw[slot][register] = nw;
    expect_valid[slot][register] = 1'b1;
    expect_unknown[slot][register] = 1'b0;
    expect_what[slot][register] = what;
  endfunction

  // Record a write whose value is not predicted
  function automatic void expect_any(int slot, int register, string what);
    expect_write(slot, register, '0, 1, what);
    expect_unknown[slot][register] = 1'b1;
  endfunction

  // Bit length of a value
  function automatic int bit_length(value_t v);
    for (int i = 575; i >= 0; i--) if (v[i]) return i + 1;
    return 0;
  endfunction

  // Bit length of a blinded scalar, which can pass 576 bits on the widest curves
  function automatic int wide_bit_length(wide_t v);
    for (int i = 767; i >= 0; i--) if (v[i]) return i + 1;
    return 0;
  endfunction

  // Recode a scalar into a digit stream, most significant digit first
  function automatic void recode(int slot, int stream, value_t k, int width, bit wnaf, int length);
    int lsb_first[$];
    value_t rest;
    rest = k;
    digits[slot][stream].delete();
    if (wnaf) begin
      while (rest != 0) begin
        int d;
        if (rest[0]) begin
          d = int'(rest[7:0]) & ((1 << width) - 1);
          if (d >= (1 << (width - 1))) d = d - (1 << width);
          if (d >= 0) rest = rest - value_t'(d);
          else rest = rest + value_t'(-d);
        end else d = 0;
        lsb_first.push_back(d);
        rest = rest >> 1;
      end
      while (lsb_first.size() < length) lsb_first.push_back(0);
    end else begin
      for (int i = 0; i < length; i++) lsb_first.push_back(int'((k >> (i * width)) & ((1 << width) - 1)));
    end
    for (int i = lsb_first.size() - 1; i >= 0; i--) digits[slot][stream].push_back(lsb_first[i]);
    digits_wnaf[slot][stream] = wnaf;
  endfunction

  // Check one NEXTD result of a regular stream and, at its end, the value it encodes
  function automatic void check_regular(int slot, int stream, bit [`ISK_FLAGS_W-1:0] flags,
                                        bit [`ISK_IDX_W-1:0] index);
    int width;
    int total;
    int read;
    int magnitude;
    wide_t order;
    width = regular_width[slot][stream];
    total = regular_total[slot][stream];
    read = regular_read[slot][stream];
    order = wide_t'(regular_order[slot][stream]);
    if (read == total) begin
      wide_t value;
      value = regular_value[slot][stream];
      if (!flags[`ISK_FLAG_DEND])
        report($sformatf("slot %0d stream %0d: stream end not flagged after %0d regular digits", slot,
                         stream, total));
      else if (!value[0] || wide_bit_length(value) > regular_bits[slot][stream] + 65)
        report($sformatf("slot %0d stream %0d: blinded scalar %0h is even or too wide", slot, stream,
                         value));
      else if (order != 0 && value % order != wide_t'(regular_scalar[slot][stream]) % order)
        report($sformatf("slot %0d stream %0d: blinded scalar %0h is not %0h mod n", slot, stream,
                         value, regular_scalar[slot][stream]));
      else checked++;
      regular[slot][stream] = 1'b0;
      return;
    end
    magnitude = 2 * int'(index) + 1;
    if (flags[`ISK_FLAG_DEND] || flags[`ISK_FLAG_DZERO] || magnitude > (1 << width) - 1 ||
        (read == 0 && (flags[`ISK_FLAG_DSIGN] || magnitude != 1)))
      report($sformatf("slot %0d stream %0d: regular digit %0d of %0d seen with flags %0h index %0d",
                       slot, stream, read, total, flags, index));
    else checked++;
    if (flags[`ISK_FLAG_DSIGN])
      regular_value[slot][stream] = (regular_value[slot][stream] << width) - wide_t'(magnitude);
    else regular_value[slot][stream] = (regular_value[slot][stream] << width) + wide_t'(magnitude);
    regular_read[slot][stream] = read + 1;
  endfunction

  // Track operand memory writes and compare final beats
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < Slots; s++) begin
        for (int r = 0; r < Regs; r++) expect_valid[s][r] = 1'b0;
        expect_flags_valid[s] = 1'b0;
        next_digit_valid[s] = 1'b0;
        pre_dst[s] = -1;
        exp_len[s] = 0;
        piece_cursor[s] = 0;
        for (int stream = 0; stream < 2; stream++) begin
          regular[s][stream] = 1'b0;
          digits[s][stream].delete();
        end
      end
    end else begin
      for (int p = 0; p < WritePorts; p++) begin
        if (opm_valid[p] && opm_ready[p]) begin
          int slot;
          int register;
          int beat;
          bit [255:0] data;
          slot = opm_slot[p*`ISK_SLOT_W+:`ISK_SLOT_W];
          register = opm_reg[p*`ISK_REG_IDX_W+:`ISK_REG_IDX_W];
          beat = opm_beat[p*`ISK_BEAT_IDX_W+:`ISK_BEAT_IDX_W];
          data = opm_wdata[p*`ISK_BEAT_W+:`ISK_BEAT_W];
          if (beat < 2) shadow[slot][register][beat*256+:256] = data;
          else shadow[slot][register][575:512] = data[63:0];
          if (opm_final[p] && expect_valid[slot][register] && expect_unknown[slot][register]) begin
            expect_valid[slot][register] = 1'b0;
          end else if (opm_final[p] && expect_valid[slot][register]) begin
            value_t seen;
            seen = words(shadow[slot][register], expect_nw[slot][register]);
            checked++;
            if (seen !== expect_value[slot][register])
              report($sformatf("%s slot %0d r%0d: expected %0h, seen %0h", expect_what[slot][register],
                               slot, register, expect_value[slot][register], seen));
            expect_valid[slot][register] = 1'b0;
          end else if (opm_final[p]) begin
            // results of other units are not predicted here
          end
        end
      end

      // Keep the moduli loaded by context preparation
      if (mod_wr_valid) modulus[mod_wr_ctx][mod_wr_msel] = mod_wr_m;

      // Keep the effective exponent length of each job
      if (dig_valid) exp_len[dig_slot] = int'(dig_len);

      // Check the registers that long micro-ops read; the lane's values are not predicted here
      if (mul_valid && mul_ready && mul_long) begin
        if (mul_op == `ISK_UOP_LBIND) check_source(mul_slot, mul_srca, "LBIND");
        if (mul_op == `ISK_UOP_LMVI)
          for (int r = 0; r < `ISK_LONG_REGS; r++)
            check_source(mul_slot, (mul_srca & 5'b11000) + r, "LMVI");
      end

      // Predict multiplier results
      if (mul_valid && mul_ready && !mul_long) begin
        value_t a;
        value_t b;
        value_t r;
        a = words(shadow[mul_slot][mul_srca], mul_nw);
        b = words(shadow[mul_slot][mul_srcb], mul_nw);
        check_source(mul_slot, mul_srca, "MMUL");
        check_source(mul_slot, mul_srcb, "MMUL");
        isk_ref_mont_mul(a, b, modulus[mul_ctx][mul_msel], mul_nw, r);
        expect_write(mul_slot, mul_dst, r, mul_nw, $sformatf("MMUL r%0d*r%0d", mul_srca, mul_srcb));
      end

      // Predict ALU results and flags
      if (alu_valid && alu_ready) begin
        value_t a;
        value_t b;
        value_t r;
        int flags;
        bit reads_a;
        bit reads_b;
        bit writes;
        bit sets_flags;
        a = words(shadow[alu_slot][alu_srca], alu_nw);
        b = words(shadow[alu_slot][alu_srcb], alu_nw);
        reads_a = alu_op != `ISK_UOP_SETI;
        reads_b = alu_op inside {`ISK_UOP_MADD, `ISK_UOP_MSUB, `ISK_UOP_CMP, `ISK_UOP_ADD,
                                 `ISK_UOP_SUB, `ISK_UOP_SEL};
        writes = !(alu_op inside {`ISK_UOP_CMP, `ISK_UOP_CMPM});
        sets_flags = alu_op inside {`ISK_UOP_CMP, `ISK_UOP_CMPM, `ISK_UOP_ADD, `ISK_UOP_SUB};
        if (reads_a) check_source(alu_slot, alu_srca, "ALU");
        if (reads_b) check_source(alu_slot, alu_srcb, "ALU");
        isk_ref_alu(int'(alu_op), a, b, modulus[alu_ctx][alu_msel], alu_nw, int'(alu_imm), r, flags);
        if (writes && alu_op != `ISK_UOP_SEL)
          expect_write(alu_slot, alu_dst, r, alu_nw, $sformatf("ALU op %0h r%0d,r%0d", alu_op,
                                                               alu_srca, alu_srcb));
        if (sets_flags) begin
          expect_flags[alu_slot] = flags[`ISK_FLAGS_W-1:0];
          expect_flags_valid[alu_slot] = 1'b1;
        end
      end

      // Predict AUX results and digit streams
      if (|(aux_valid & aux_ready)) begin
        value_t a;
        int sub;
        a = words(shadow[aux_slot][aux_srca], aux_nw);
        sub = int'(aux_imm[3:0]);
        case (aux_op)
          `ISK_UOP_LOAD: expect_any(aux_slot, aux_dst, "LOAD");
          `ISK_UOP_RND: expect_any(aux_slot, aux_dst, "RND");
          `ISK_UOP_KLD: expect_any(aux_slot, aux_dst, "KLD");
          `ISK_UOP_KST: check_source(aux_slot, aux_srca, "KST");
          `ISK_UOP_STORE: check_source(aux_slot, aux_srca, "STORE");
          `ISK_UOP_CST: begin
            check_source(aux_slot, aux_srca, "CST");
            context_store[aux_ctx][aux_imm[5:0]] = a;
          end
          `ISK_UOP_CLD:
          expect_write(aux_slot, aux_dst, context_store[aux_ctx][aux_imm[5:0]], aux_nw,
                       $sformatf("CLD field %0d", aux_imm[5:0]));
          `ISK_UOP_PRE: begin
            if (sub != `ISK_PR_FORMCHK && sub != `ISK_PR_HN) check_source(aux_slot, aux_srca, "PRE");
            if (sub == `ISK_PR_MODCHK || sub == `ISK_PR_HN) begin
              expect_any(aux_slot, aux_dst, "PRE");
              pre_dst[aux_slot] = int'(aux_dst);
            end else pre_dst[aux_slot] = -1;
          end
          `ISK_UOP_SCAL: begin
            if (sub != 4) check_source(aux_slot, aux_srca, "SCAL");
            case (sub)
              0: expect_any(aux_slot, aux_dst, "SCAL DIGEST");
              2: begin
                regular[aux_slot][aux_imm[4]] = 1'b0;
                recode(aux_slot, aux_imm[4], a, int'(aux_imm[7:5]), 1'b1,
                       bit_length(modulus[aux_ctx][1]) + 1);
              end
              3: begin
                int bits;
                int width;
                bits = bit_length(modulus[aux_ctx][aux_msel]);
                width = int'(aux_imm[7:5]);
                regular[aux_slot][aux_imm[4]] = 1'b0;
                recode(aux_slot, aux_imm[4], a, width, 1'b0, (bits + width - 1) / width);
              end
              5: begin
                int stream;
                int width;
                stream = aux_imm[4];
                width = int'(aux_imm[7:5]);
                digits[aux_slot][stream].delete();
                regular[aux_slot][stream] = width >= 1 && width <= 5;
                regular_width[aux_slot][stream] = width;
                regular_bits[aux_slot][stream] = bit_length(modulus[aux_ctx][1]);
                if (width >= 1 && width <= 5)
                  regular_total[aux_slot][stream] = (regular_bits[aux_slot][stream] + 65 + width - 1) /
                      width + 1;
                regular_read[aux_slot][stream] = 0;
                regular_scalar[aux_slot][stream] = a;
                regular_order[aux_slot][stream] = modulus[aux_ctx][1];
                regular_value[aux_slot][stream] = '0;
              end
              6: begin
                bit [`ISK_LONG_BITS-1:0] e;
                int width;
                int count;
                int base;
                width = int'(aux_imm[7:5]);
                base = int'(aux_srca) & 24;
                for (int j = 0; j < `ISK_LONG_WORDS; j++)
                  e[j*64+:64] = shadow[aux_slot][base+j/8][(j%8)*64+:64];
                if (aux_imm[`ISK_SC_FIRST] && width > 0)
                  piece_cursor[aux_slot] = (8 * exp_len[aux_slot] + width - 1) / width;
                count = piece_cursor[aux_slot] - 128 * ((piece_cursor[aux_slot] - 1) / 128);
                if (piece_cursor[aux_slot] == 0) count = 0;
                regular[aux_slot][0] = 1'b0;
                digits_wnaf[aux_slot][0] = 1'b0;
                digits[aux_slot][0].delete();
                for (int k = piece_cursor[aux_slot] - 1; k >= piece_cursor[aux_slot] - count; k--)
                  digits[aux_slot][0].push_back(int'((e >> (k * width)) & ((1 << width) - 1)));
                piece_cursor[aux_slot] = piece_cursor[aux_slot] - count;
              end
              4: begin
                int stream;
                stream = aux_imm[4];
                next_digit_stream[aux_slot] = stream;
                next_digit_valid[aux_slot] = 1'b1;
                if (digits[aux_slot][stream].size() == 0) next_digit[aux_slot] = 'h7fffffff;
                else next_digit[aux_slot] = digits[aux_slot][stream].pop_front();
              end
              default: ;
            endcase
          end
          default: ;
        endcase
      end

      // Drop the expected write of a PRE that failed its check, which writes nothing
      if (pre_done_valid && pre_done_status != `ISK_ST_OK && pre_dst[pre_done_slot] >= 0) begin
        int register;
        register = pre_dst[pre_done_slot];
        if (expect_valid[pre_done_slot][register] && expect_unknown[pre_done_slot][register] &&
            expect_what[pre_done_slot][register] == "PRE")
          expect_valid[pre_done_slot][register] = 1'b0;
      end

      // Compare digits
      if (scal_done_valid && scal_done_idx_we) begin
        int d;
        int idx;
        bit wnaf;
        d = next_digit[scal_done_slot];
        wnaf = digits_wnaf[scal_done_slot][next_digit_stream[scal_done_slot]];
        if (!next_digit_valid[scal_done_slot]) report("digit without NEXTD");
        else if (scal_done_idx_stream != next_digit_stream[scal_done_slot])
          report($sformatf("slot %0d: digit of the wrong stream", scal_done_slot));
        else if (regular[scal_done_slot][scal_done_idx_stream])
          check_regular(scal_done_slot, scal_done_idx_stream, scal_done_fval, scal_done_idx);
        else if (d == 'h7fffffff) begin
          if (!scal_done_fval[`ISK_FLAG_DEND])
            report($sformatf("slot %0d: stream end not flagged", scal_done_slot));
        end else begin
          idx = wnaf ? ((d < 0 ? -d : d) - 1) / 2 : d;
          if (scal_done_fval[`ISK_FLAG_DEND] || scal_done_fval[`ISK_FLAG_DZERO] != (d == 0) ||
              (d != 0 && (scal_done_fval[`ISK_FLAG_DSIGN] != (d < 0) || scal_done_idx != idx[3:0])))
            report($sformatf("slot %0d stream %0d: digit %0d expected, seen flags %0h index %0d",
                             scal_done_slot, scal_done_idx_stream, d, scal_done_fval,
                             scal_done_idx));
          else checked++;
        end
        next_digit_valid[scal_done_slot] = 1'b0;
      end

      // Compare ALU flags
      if (alu_done_valid && alu_done_fmask != 0) begin
        if (!expect_flags_valid[alu_done_slot]) report("ALU flags without a flag-setting op");
        else if ((alu_done_fval & alu_done_fmask) !== (expect_flags[alu_done_slot] & alu_done_fmask))
          report($sformatf("ALU flags slot %0d: expected %0h, seen %0h under mask %0h",
                           alu_done_slot, expect_flags[alu_done_slot], alu_done_fval,
                           alu_done_fmask));
        expect_flags_valid[alu_done_slot] = 1'b0;
      end
    end
  end

  final $display("core check: %0d results compared, %0d errors", checked, errors);

endmodule

bind isk_core isk_core_chk u_core_chk (
    .pre_done_valid (pre_done_valid),
    .pre_done_slot  (pre_done_slot),
    .pre_done_status(pre_done_status),
    .clk           (clk),
    .rst_n         (rst_n),
    .opm_valid     (opm_valid),
    .opm_ready     (opm_ready),
    .opm_slot      (opm_slot),
    .opm_reg       (opm_reg),
    .opm_beat      (opm_beat),
    .opm_wdata     (opm_wdata),
    .opm_final     (opm_final),
    .mul_valid     (mul_valid),
    .mul_ready     (mul_ready),
    .mul_slot      (mul_slot),
    .mul_ctx       (mul_ctx),
    .mul_nw        (mul_nw),
    .mul_dst       (mul_dst),
    .mul_srca      (mul_srca),
    .mul_srcb      (mul_srcb),
    .mul_msel      (mul_msel),
    .mul_long      (mul_long),
    .mul_op        (mul_op),
    .alu_valid     (alu_valid),
    .alu_ready     (alu_ready),
    .alu_slot      (alu_slot),
    .alu_ctx       (alu_ctx),
    .alu_nw        (alu_nw),
    .alu_op        (alu_op),
    .alu_dst       (alu_dst),
    .alu_srca      (alu_srca),
    .alu_srcb      (alu_srcb),
    .alu_msel      (alu_msel),
    .alu_imm       (alu_imm),
    .alu_done_valid(alu_done_valid),
    .alu_done_slot (alu_done_slot),
    .alu_done_fmask(alu_done_fmask),
    .alu_done_fval (alu_done_fval),
    .aux_valid     (aux_valid),
    .aux_ready     (aux_ready),
    .aux_slot      (aux_slot),
    .aux_ctx       (aux_ctx),
    .aux_nw        (aux_nw),
    .aux_op        (aux_op),
    .aux_dst       (aux_dst),
    .aux_srca      (aux_srca),
    .aux_msel      (aux_msel),
    .aux_imm       (aux_imm),
    .scal_done_valid(scal_done_valid),
    .scal_done_slot(scal_done_slot),
    .scal_done_status(scal_done_status),
    .scal_done_fmask(scal_done_fmask),
    .scal_done_fval(scal_done_fval),
    .scal_done_idx_we(scal_done_idx_we),
    .scal_done_idx_stream(scal_done_idx_stream),
    .scal_done_idx (scal_done_idx),
    .dig_valid     (dig_valid),
    .dig_slot      (dig_slot),
    .dig_len       (dig_len),
    .mod_wr_valid  (mod_wr_valid),
    .mod_wr_ctx    (mod_wr_ctx),
    .mod_wr_msel   (mod_wr_msel),
    .mod_wr_m      (mod_wr_m)
);
