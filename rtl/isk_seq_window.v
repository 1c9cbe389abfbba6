// Sequencer micro-op window
`include "isk_defs.vh"
`include "isk_seq_class.vh"

module isk_seq_window #(
    parameter integer FULL_BUILD = 0
) (
    input wire clk,
    input wire rst_n,

    // job control
    input wire start_valid,
    input wire running,
    input wire ctrl_go,
    input wire grant,

    // micro-op fetch
    output wire                  fetch_request,
    input  wire                  fetch_grant,
    input  wire [`ISK_UOP_W-1:0] rom_data,

    // index, flag and key values of the job
    input wire [     `ISK_IDX_W-1:0] index0,
    input wire [     `ISK_IDX_W-1:0] index1,
    input wire [                1:0] done_idx_we,
    input wire [     `ISK_IDX_W-1:0] done_idx0,
    input wire [     `ISK_IDX_W-1:0] done_idx1,
    // Only build F resolves select conditions from the flags.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [   `ISK_FLAGS_W-1:0] flags,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`ISK_KEY_SLOT_W-1:0] key,

    // scoreboard of the job
    input wire [`ISK_NREGS-1:0] pending_write,
    input wire [`ISK_NREGS-1:0] pending_read_lo,
    input wire [`ISK_NREGS-1:0] pending_read_hi,
    input wire                  flag_pending,
    input wire [           1:0] stream_pending,
    input wire                  scal_busy,

    // issue port room
    input wire                      mul_free,
    input wire                      alu_free,
    input wire                      aux_free,
    input wire [`ISK_AUX_UNITS-1:0] aux_ready,
    input wire                      long_free,

    // partial long operands in flight
    input wire       part_read_busy,
    input wire [1:0] part_read_group,
    input wire       part_write_busy,
    input wire       lane_quiet,

    // oldest eligible entry
    output wire                      candidate_valid,
    output wire [    `ISK_UOP_W-1:0] cand_word,
    output wire [`ISK_REG_IDX_W-1:0] cand_srca,
    output wire [`ISK_UOP_IMM_W-1:0] cand_imm,
    output wire                      cand_mul,
    output wire                      cand_alu,
    output wire                      cand_aux,
    output wire [`ISK_AUX_UNITS-1:0] cand_unit,
    output wire                      cand_write,
    output wire                      cand_long,
    output wire [               1:0] cand_entry,

    // entry offered last cycle
    output wire                  offer,
    output wire                  issue,
    output wire [           1:0] offer_entry,
    output wire [`ISK_NREGS-1:0] offer_write_mask,
    output wire [`ISK_NREGS-1:0] offer_read_mask,
    output wire                  offer_flag_write,
    output wire                  offer_mul,
    output wire                  offer_part_read,
    output wire                  offer_part_write,
    output wire [           1:0] offer_read_group,
    output wire [           1:0] offer_write_group,
    output wire                  offer_scal,
    output wire                  offer_stream,
    output wire                  offer_stream_sel,
    output wire                  offer_secret,
    output wire [           3:0] issued,

    // entry at the head
    output wire                  head_ctrl,
    output wire                  head_bind,
    output wire [`ISK_UOP_W-1:0] head_word
);

  localparam integer WIN = 4;
  localparam [2:0] WIN_FULL = 3'd4;

  // Decoded micro-op classes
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
  localparam integer D_W = `ISK_SEQ_D_W;
  localparam integer GROUPS = `ISK_NREGS / `ISK_LONG_REGS;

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
  reg land_pending_reg;
  reg [1:0] land_index_reg;
  reg stop_reg;
  reg offer_reg;
  reg [1:0] offer_entry_reg;
  reg [`ISK_REG_IDX_W-1:0] offer_dst_reg;
  reg [`ISK_REG_IDX_W-1:0] offer_srca_reg;
  reg [`ISK_REG_IDX_W-1:0] offer_srcb_reg;
  reg [D_W-1:0] offer_class_reg;
  reg offer_stream_sel_reg;

  // Decode the landing word
  wire [D_W-1:0] rom_class;

  isk_seq_decode #(
      .FULL_BUILD(FULL_BUILD)
  ) u_decode (
      .op       (rom_data[`ISK_UOP_OP]),
      .imm      (rom_data[`ISK_UOP_IMM]),
      .uop_class(rom_class)
  );

  wire land = land_pending_reg;
  wire land_ctrl = land && rom_class[D_CTRL];

  // Request a fetch while the window has room
  assign fetch_request = running && !stop_reg && (used_reg != WIN_FULL) && !land_ctrl;
  wire [1:0] tail = head_reg + used_reg[1:0];

  // Resolve index modes
  wire [`ISK_IDX_W-1:0] idx_next0 = done_idx_we[0] ? done_idx0 : index0;
  wire [`ISK_IDX_W-1:0] idx_next1 = done_idx_we[1] ? done_idx1 : index1;
  reg [`ISK_UOP_W-1:0] word_next[0:WIN-1];
  reg [`ISK_REG_IDX_W-1:0] srca_next[0:WIN-1];
  reg [`ISK_CF_W-1:0] field_next[0:WIN-1];
  reg [`ISK_IDX_W-1:0] index_sel;
  integer e;
  always @* begin
    for (e = 0; e < WIN; e = e + 1) begin
      word_next[e] = (land && land_index_reg == e[1:0]) ? rom_data : word_reg[e];
      case (word_next[e][`ISK_UOP_XMODE])
        `ISK_XMODE_IDX0: index_sel = idx_next0;
        `ISK_XMODE_IDX1: index_sel = idx_next1;
        default: index_sel = {`ISK_IDX_W{1'b0}};
      endcase

      if (word_next[e][`ISK_UOP_OP] == `ISK_UOP_CLD) begin
        srca_next[e]  = word_next[e][`ISK_UOP_SRCA];
        field_next[e] = word_next[e][`ISK_CF_W-1:0] + {1'b0, index_sel, 1'b0};
      end else if ((FULL_BUILD != 0) && (word_next[e][`ISK_UOP_OP] == `ISK_UOP_KLD ||
                                          word_next[e][`ISK_UOP_OP] == `ISK_UOP_KST)) begin
        srca_next[e]  = word_next[e][`ISK_UOP_SRCA] + {1'b0, index_sel};
        field_next[e] = {word_next[e][`ISK_CF_W-1], key};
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

  // A long operand covers the eight registers of its group, so it overlaps a register of the
  // group and any operand whose group is the same
  function overlap;
    input [`ISK_REG_IDX_W-1:0] reg_a;
    input long_a;
    input [`ISK_REG_IDX_W-1:0] reg_b;
    input long_b;
    begin
      if (long_a || long_b) begin
        overlap = reg_a[`ISK_REG_IDX_W-1:3] == reg_b[`ISK_REG_IDX_W-1:3];
      end else begin
        overlap = reg_a == reg_b;
      end
    end
  endfunction

  // Mark the register groups each entry reads or writes
  reg [GROUPS-1:0] touch_mask[0:WIN-1];
  integer t;
  always @(*) begin
    for (t = 0; t < WIN; t = t + 1) begin
      touch_mask[t] = {GROUPS{1'b0}};
      if (class_reg[t][D_RDA]) touch_mask[t][srca_reg[t][`ISK_REG_IDX_W-1:3]] = 1'b1;
      if (class_reg[t][D_RDB]) touch_mask[t][srcb[t][`ISK_REG_IDX_W-1:3]] = 1'b1;
      if (class_reg[t][D_WR]) touch_mask[t][dst[t][`ISK_REG_IDX_W-1:3]] = 1'b1;
    end
  end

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
          hazard = hazard | (class_reg[y][D_RDA] && overlap(srca_reg[y], class_reg[y][D_RDA8],
                                                            dst[o], class_reg[o][D_WR8]));
          hazard = hazard |
              (class_reg[y][D_RDB] && overlap(srcb[y], 1'b0, dst[o], class_reg[o][D_WR8]));
          hazard = hazard | (class_reg[y][D_WR] &&
                             overlap(dst[y], class_reg[y][D_WR8], dst[o], class_reg[o][D_WR8]));
        end
        if (class_reg[y][D_WR]) begin
          hazard = hazard | (class_reg[o][D_RDA] && overlap(srca_reg[o], class_reg[o][D_RDA8],
                                                            dst[y], class_reg[y][D_WR8]));
          hazard = hazard |
              (class_reg[o][D_RDB] && overlap(srcb[o], 1'b0, dst[y], class_reg[y][D_WR8]));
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

        // Let nothing that touches the group of a partial reader pass it either way
        hazard = hazard |
            (class_reg[o][D_PART_RD] && touch_mask[y][srca_reg[o][`ISK_REG_IDX_W-1:3]]);
        hazard = hazard |
            (class_reg[y][D_PART_RD] && touch_mask[o][srca_reg[y][`ISK_REG_IDX_W-1:3]]);

        // Keep long micro-ops in program order. The long context runs them in the order it
        // takes them, so store values need no scoreboard.
        hazard = hazard | (class_reg[o][D_LONG] && class_reg[y][D_LONG]);
        if (o != y && live[o] && offset[o] < offset[y] && hazard) begin
          blocked[y] = 1'b1;
        end
      end
    end
  end

  // Expand the offered micro-op's operands into register masks
  localparam [`ISK_NREGS-1:0] ONE_REG = {{(`ISK_NREGS - 1) {1'b0}}, 1'b1};
  localparam [`ISK_NREGS-1:0] ONE_GROUP = {
    {(`ISK_NREGS - `ISK_LONG_REGS) {1'b0}}, {`ISK_LONG_REGS{1'b1}}
  };
  wire [`ISK_NREGS-1:0] offer_dst_bits = offer_class_reg[D_WR8] ?
      (ONE_GROUP << {offer_dst_reg[`ISK_REG_IDX_W-1:3], 3'b000}) : (ONE_REG << offer_dst_reg);
  wire [`ISK_NREGS-1:0] offer_srca_bits = offer_class_reg[D_RDA8] ?
      (ONE_GROUP << {offer_srca_reg[`ISK_REG_IDX_W-1:3], 3'b000}) : (ONE_REG << offer_srca_reg);
  wire [`ISK_NREGS-1:0] offer_srcb_bits = ONE_REG << offer_srcb_reg;
  wire [`ISK_NREGS-1:0] offer_write_bits = offer_class_reg[D_WR] ? offer_dst_bits :
      {`ISK_NREGS{1'b0}};
  wire [`ISK_NREGS-1:0] offer_read_bits =
      ((offer_class_reg[D_RDA] && !offer_class_reg[D_PART_RD]) ?
       offer_srca_bits : {`ISK_NREGS{1'b0}}) |
      (offer_class_reg[D_RDB] ? offer_srcb_bits : {`ISK_NREGS{1'b0}});

  // Hold back the entry offered last cycle once its grant returns. Its issued mark is set
  // only at the end of this cycle.
  wire issue_now = grant && offer_reg;
  wire [WIN-1:0] offered = issue_now ? (4'b0001 << offer_entry_reg) : {WIN{1'b0}};

  // Count the granted micro-op's reads as pending. A register's read count saturates at three,
  // and the grant reaches the count only at the end of this cycle.
  wire [`ISK_NREGS-1:0] granted_reads = issue_now ? offer_read_bits : {`ISK_NREGS{1'b0}};
  wire [`ISK_NREGS-1:0] read_full = pending_read_hi & (pending_read_lo | granted_reads);
  wire [`ISK_NREGS-1:0] read_any = pending_read_hi | pending_read_lo;

  // Gather the scoreboard per group of eight registers for long operands
  reg [GROUPS-1:0] group_write;
  reg [GROUPS-1:0] group_full;
  reg [GROUPS-1:0] group_read;
  reg [GROUPS-1:0] group_read_now;
  integer g;
  always @* begin
    for (g = 0; g < GROUPS; g = g + 1) begin
      group_write[g] = |pending_write[g*`ISK_LONG_REGS+:`ISK_LONG_REGS];
      group_full[g] = |read_full[g*`ISK_LONG_REGS+:`ISK_LONG_REGS];
      group_read[g] = |read_any[g*`ISK_LONG_REGS+:`ISK_LONG_REGS];
      group_read_now[g] = |(read_any[g*`ISK_LONG_REGS+:`ISK_LONG_REGS] |
                            granted_reads[g*`ISK_LONG_REGS+:`ISK_LONG_REGS]);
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
      if (class_reg[k][D_RDA] && class_reg[k][D_RDA8]) begin
        operands_ok = !group_write[srca_reg[k][`ISK_REG_IDX_W-1:3]] &&
            !group_full[srca_reg[k][`ISK_REG_IDX_W-1:3]];
      end else if (class_reg[k][D_RDA]) begin
        operands_ok = !pending_write[srca_reg[k]] && !read_full[srca_reg[k]];
      end
      if (class_reg[k][D_RDB]) begin
        operands_ok = operands_ok && !pending_write[srcb[k]] && !read_full[srcb[k]];
      end
      if (class_reg[k][D_WR] && class_reg[k][D_WR8]) begin
        operands_ok = operands_ok && !group_write[dst[k][`ISK_REG_IDX_W-1:3]] &&
            !group_read[dst[k][`ISK_REG_IDX_W-1:3]];
      end else if (class_reg[k][D_WR]) begin
        operands_ok = operands_ok && !pending_write[dst[k]] && !read_any[dst[k]];
      end
      if (class_reg[k][D_FW]) begin
        operands_ok = operands_ok && !flag_pending;
      end
      if (class_reg[k][D_SCAL]) begin
        operands_ok = operands_ok && !scal_busy && !stream_pending[word_reg[k][`ISK_SC_STREAM]];
      end
      if (class_reg[k][D_FRD]) begin
        operands_ok = operands_ok && !flag_pending;
      end
      if (class_reg[k][D_IDXRD]) begin
        operands_ok = operands_ok && !stream_pending[word_reg[k][`ISK_SEL_STREAM]];
      end
      if (xmode[k] == `ISK_XMODE_IDX0) begin
        operands_ok = operands_ok && !stream_pending[0];
      end
      if (xmode[k] == `ISK_XMODE_IDX1) begin
        operands_ok = operands_ok && !stream_pending[1];
      end

      // Give a partial reader its group alone. Its read events then need no count, since no
      // other reader of the group is pending while it runs.
      if (part_read_busy && touch_mask[k][part_read_group]) begin
        operands_ok = 1'b0;
      end
      if (class_reg[k][D_PART_RD] && group_read_now[srca_reg[k][`ISK_REG_IDX_W-1:3]]) begin
        operands_ok = 1'b0;
      end

      // Keep a partial writer alone on the lanes, so that the next lane completion is its own
      if (class_reg[k][D_MUL] && part_write_busy) begin
        operands_ok = 1'b0;
      end
      if (class_reg[k][D_PART_WR] && (!lane_quiet || (issue_now && offer_class_reg[D_MUL]))) begin
        operands_ok = 1'b0;
      end

      // Send a long micro-op only to the bound long context, when it can take one at once
      if (class_reg[k][D_LONG]) begin
        port_ok = mul_free && long_free;
      end else begin
        port_ok = (class_reg[k][D_MUL] && mul_free) || (class_reg[k][D_ALU] && alu_free) ||
            (class_reg[k][D_AUX] && aux_free &&
             |(class_reg[k][D_UNIT_LO+:`ISK_AUX_UNITS] & aux_ready));
      end
      eligible[k] = running && live[k] && !offered[k] && filled_reg[k] && !class_reg[k][D_CTRL] &&
          !blocked[k] && operands_ok && port_ok;
    end
  end

  // Pick the oldest eligible entry
  reg candidate_found;
  reg [1:0] candidate;
  reg [1:0] position;
  integer i;
  always @* begin
    candidate_found = 1'b0;
    candidate = 2'd0;
    for (i = WIN - 1; i >= 0; i = i - 1) begin
      position = head_reg + i[1:0];
      if (eligible[position]) begin
        candidate_found = 1'b1;
        candidate = position;
      end
    end
  end

  assign candidate_valid = candidate_found;

  // Present the candidate
  wire [D_W-1:0] cand_class = class_reg[candidate];
  assign cand_word = word_reg[candidate];
  assign cand_srca = srca_reg[candidate];
  assign cand_mul = cand_class[D_MUL];
  assign cand_alu = cand_class[D_ALU];
  assign cand_aux = cand_class[D_AUX];
  assign cand_unit = cand_class[D_UNIT_LO+:`ISK_AUX_UNITS];
  assign cand_write = cand_class[D_WR];
  assign cand_long = cand_class[D_LONG];
  assign cand_entry = candidate;

  // Present the offered micro-op for the scoreboard
  assign offer = offer_reg;
  assign issue = issue_now;
  assign offer_entry = offer_entry_reg;
  assign offer_write_mask = offer_write_bits;
  assign offer_read_mask = offer_read_bits;
  assign offer_flag_write = offer_class_reg[D_FW];
  assign offer_mul = offer_class_reg[D_MUL];
  assign offer_part_read = offer_class_reg[D_PART_RD];
  assign offer_part_write = offer_class_reg[D_PART_WR];
  assign offer_read_group = offer_srca_reg[`ISK_REG_IDX_W-1:3];
  assign offer_write_group = offer_dst_reg[`ISK_REG_IDX_W-1:3];
  assign offer_scal = offer_class_reg[D_SCAL];
  assign offer_stream = offer_class_reg[D_STREAM];
  assign offer_stream_sel = offer_stream_sel_reg;
  assign offer_secret = offer_class_reg[D_SECRET];
  assign issued = issued_reg;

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
                2'b00, (word_reg[q][`ISK_SEL_STREAM] ? index1 : index0) == word_reg[q][`ISK_SEL_IDX]
              };
            end else if (class_reg[q][D_FRD]) begin
              resolved_sel[q] = {2'b00, flags[word_reg[q][`ISK_SEL_FLAG]]};
            end
          end
        end
      end

      assign cand_imm = {
        cand_word[`ISK_UOP_IMM_W-1:11],
        resolved_sel[candidate],
        cand_word[7:`ISK_CF_W],
        field_reg[candidate]
      };
    end else begin : g_issue
      assign cand_imm = {cand_word[`ISK_UOP_IMM_W-1:`ISK_CF_W], field_reg[candidate]};
    end
  endgenerate

  // Entry at the head
  assign head_word = word_reg[head_reg];
  assign head_ctrl = live[head_reg] && filled_reg[head_reg] && class_reg[head_reg][D_CTRL];
  assign head_bind = live[head_reg] && filled_reg[head_reg] && class_reg[head_reg][D_LBIND];

  // Retire leading issued entries
  reg [WIN-1:0] gone;
  reg [WIN-1:0] popped;
  reg [2:0] pops;
  reg lead;
  reg [1:0] slot_pos;
  integer p;
  always @* begin
    for (p = 0; p < WIN; p = p + 1) begin
      gone[p] = issued_reg[p] || (issue_now && offer_entry_reg == p[1:0]) ||
          (ctrl_go && head_reg == p[1:0]);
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
      offer_reg <= 1'b0;
    end else if (start_valid) begin
      head_reg <= 2'd0;
      used_reg <= 3'd0;
      occ_reg <= {WIN{1'b0}};
      filled_reg <= {WIN{1'b0}};
      issued_reg <= {WIN{1'b0}};
      land_pending_reg <= 1'b0;
      offer_reg <= 1'b0;
    end else begin
      offer_reg <= candidate_found;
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
          if (issue_now && offer_entry_reg == w[1:0]) begin
            issued_reg[w] <= 1'b1;
          end
        end
      end
    end
  end

  // Store the offered micro-op
  always @(posedge clk) begin
    offer_entry_reg <= candidate;
    offer_dst_reg <= cand_word[`ISK_UOP_DST];
    offer_srca_reg <= cand_srca;
    offer_srcb_reg <= cand_word[`ISK_UOP_SRCB];
    offer_class_reg <= cand_class;
    offer_stream_sel_reg <= cand_word[`ISK_SC_STREAM];
  end

  // Store landing words and resolved fields
  always @(posedge clk) begin
    for (r = 0; r < WIN; r = r + 1) begin
      word_reg[r]  <= word_next[r];
      srca_reg[r]  <= srca_next[r];
      field_reg[r] <= field_next[r];
      if (land && land_index_reg == r[1:0]) begin
        class_reg[r] <= rom_class;
      end
    end
  end

  // Stop fetching at a control micro-op until it has run
  always @(posedge clk) begin
    if (!rst_n || start_valid) begin
      stop_reg <= 1'b0;
    end else if (ctrl_go) begin
      stop_reg <= 1'b0;
    end else if (land_ctrl) begin
      stop_reg <= 1'b1;
    end
  end

endmodule
