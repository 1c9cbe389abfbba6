// Sequencer job context
`include "isk_defs.vh"
`include "isk_seq_class.vh"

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
    input wire                       start_is_long,
    input wire [     `ISK_CTX_W-1:0] start_ctx,
    input wire [`ISK_KEY_SLOT_W-1:0] start_key,
    input wire [                7:0] start_flags,
    input wire [    `ISK_FORM_W-1:0] start_form,
    input wire [                7:0] start_cofactor,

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
    input wire [              2:0] lane_done_count,

    // long context binding
    output wire                   bind_request,
    output wire                   bind_whole,
    input  wire                   bind_grant,
    input  wire [`ISK_LANE_W-1:0] bind_lane,
    input  wire [`ISK_LCTX_W-1:0] bind_lctx,
    output wire                   job_bound,
    output wire                   job_whole,
    output wire [`ISK_LANE_W-1:0] job_lane,
    output wire [`ISK_LCTX_W-1:0] job_lctx,

    // issue request and grant
    input  wire                          mul_free,
    input  wire [`ISK_SEQ_MUL_UNITS-1:0] mul_ready,
    input  wire                          alu_free,
    input  wire                          aux_free,
    input  wire [    `ISK_AUX_UNITS-1:0] aux_ready,
    output wire                          request_mul,
    output wire                          request_alu,
    output wire                          request_aux,
    output wire [    `ISK_AUX_UNITS-1:0] issue_unit,
    output wire [`ISK_SEQ_MUL_UNITS-1:0] issue_mul_unit,
    output wire                          issue_long,
    output wire [     `ISK_UOP_OP_W-1:0] issue_op,
    output wire [    `ISK_REG_IDX_W-1:0] issue_dst,
    output wire [    `ISK_REG_IDX_W-1:0] issue_srca,
    output wire [    `ISK_REG_IDX_W-1:0] issue_srcb,
    output wire                          issue_msel,
    output wire [    `ISK_UOP_IMM_W-1:0] issue_imm,
    output wire [         `ISK_NW_W-1:0] issue_nw,
    output wire                          issue_writes,
    input  wire                          grant,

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
    output wire                  part_read_busy,
    output wire [           1:0] part_read_group,
    output wire [           5:0] inflight,
    output wire                  branch_resolve,
    output wire                  job_secret,
    output wire                  scrub_request,
    output wire                  offer,
    output wire [           1:0] offer_entry,
    output wire [           1:0] cand_entry,
    output wire [           3:0] window_issued
);

  localparam integer INFLIGHT_W = 6;
  localparam integer COUNT_W = 12;

  localparam [`ISK_AUX_UNITS-1:0] UNIT_KEY = 1 << `ISK_AUX_KEY;
  localparam [`ISK_NW_W-1:0] LONG_NW = `ISK_WORDS;
  localparam [`ISK_SEQ_MUL_UNITS-1:0] MUL_SHORT = 1 << `ISK_SEQ_MUL_SHORT;

  // Job registers
  reg active_reg;
  reg ended_reg;
  reg killed_reg;
  reg took_ref_reg;
  reg is_load_reg;
  reg is_long_reg;
  reg bind_wait_reg;
  reg bound_reg;
  reg whole_reg;
  reg [`ISK_LANE_W-1:0] lane_reg;
  reg [`ISK_LCTX_W-1:0] lctx_reg;
  reg [`ISK_STATUS_W-1:0] status_reg;
  reg [`ISK_CTX_W-1:0] ctx_reg;
  // Only the descriptor flags that BRX tests are read.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [7:0] dflags_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [`ISK_FLAGS_W-1:0] flags_reg;
  reg [`ISK_UADDR_W-1:0] fpc_reg;
  reg [`ISK_UADDR_W-1:0] stack_reg[0:3];
  reg [1:0] sp_reg;
  reg [COUNT_W-1:0] count_reg[0:1];
  reg [`ISK_IDX_W-1:0] idx_reg[0:1];
  reg [`ISK_NW_W-1:0] nw_p_reg;
  reg [`ISK_NW_W-1:0] nw_n_reg;
  reg [`ISK_BITLEN_W-1:0] bitlen_p_reg;
  reg [`ISK_BITLEN_W-1:0] bitlen_n_reg;
  reg [`ISK_ACLASS_W-1:0] aclass_reg;
  reg [`ISK_KEY_SLOT_W-1:0] key_reg;
  reg [`ISK_FORM_W-1:0] form_reg;
  reg [7:0] cofactor_reg;

  wire running = active_reg && !ended_reg && !killed_reg;

  // Latch context values of the job
  always @(posedge clk) begin
    nw_p_reg     <= ctx_nw_p[ctx_reg*`ISK_NW_W+:`ISK_NW_W];
    nw_n_reg     <= ctx_nw_n[ctx_reg*`ISK_NW_W+:`ISK_NW_W];
    bitlen_p_reg <= ctx_bitlen_p[ctx_reg*`ISK_BITLEN_W+:`ISK_BITLEN_W];
    bitlen_n_reg <= ctx_bitlen_n[ctx_reg*`ISK_BITLEN_W+:`ISK_BITLEN_W];
    aclass_reg   <= ctx_aclass[ctx_reg*`ISK_ACLASS_W+:`ISK_ACLASS_W];
  end

  assign fetch_addr = fpc_reg;

  // Hold and choose micro-ops in the window
  wire candidate_valid;
  // Only the operation, register and stream fields of the words are read here.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`ISK_UOP_W-1:0] cand_word;
  wire [`ISK_UOP_W-1:0] head_word;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`ISK_REG_IDX_W-1:0] cand_srca;
  wire [`ISK_UOP_IMM_W-1:0] cand_imm;
  wire cand_mul;
  wire cand_alu;
  wire cand_aux;
  wire [`ISK_AUX_UNITS-1:0] cand_unit;
  wire cand_write;
  wire cand_long;
  wire head_ctrl;
  wire head_bind;
  wire long_free;
  wire [1:0] stream_pending;
  wire scal_busy;
  wire part_write_busy;
  wire lane_quiet;
  wire ctrl_go;
  wire issue;
  wire window_offer;
  wire [`ISK_NREGS-1:0] offer_write_mask;
  wire [`ISK_NREGS-1:0] offer_read_mask;
  wire offer_flag_write;
  wire offer_mul;
  wire offer_part_read;
  wire offer_part_write;
  wire [1:0] offer_read_group;
  wire [1:0] offer_write_group;
  wire offer_scal;
  wire offer_stream;
  wire offer_stream_sel;
  wire offer_secret;

  isk_seq_window #(
      .FULL_BUILD(FULL_BUILD)
  ) u_window (
      .clk              (clk),
      .rst_n            (rst_n),
      .start_valid      (start_valid),
      .running          (running),
      .ctrl_go          (ctrl_go),
      .grant            (grant),
      .fetch_request    (fetch_request),
      .fetch_grant      (fetch_grant),
      .rom_data         (rom_data),
      .index0           (idx_reg[0]),
      .index1           (idx_reg[1]),
      .done_idx_we      (done_idx_we),
      .done_idx0        (done_idx0),
      .done_idx1        (done_idx1),
      .flags            (flags_reg),
      .key              (key_reg),
      .pending_write    (pending_write),
      .pending_read_lo  (pending_read_lo),
      .pending_read_hi  (pending_read_hi),
      .flag_pending     (flag_pending),
      .stream_pending   (stream_pending),
      .scal_busy        (scal_busy),
      .mul_free         (mul_free),
      .alu_free         (alu_free),
      .aux_free         (aux_free),
      .aux_ready        (aux_ready),
      .long_free        (long_free),
      .part_read_busy   (part_read_busy),
      .part_read_group  (part_read_group),
      .part_write_busy  (part_write_busy),
      .lane_quiet       (lane_quiet),
      .candidate_valid  (candidate_valid),
      .cand_word        (cand_word),
      .cand_srca        (cand_srca),
      .cand_imm         (cand_imm),
      .cand_mul         (cand_mul),
      .cand_alu         (cand_alu),
      .cand_aux         (cand_aux),
      .cand_unit        (cand_unit),
      .cand_write       (cand_write),
      .cand_long        (cand_long),
      .cand_entry       (cand_entry),
      .offer            (window_offer),
      .issue            (issue),
      .offer_entry      (offer_entry),
      .offer_write_mask (offer_write_mask),
      .offer_read_mask  (offer_read_mask),
      .offer_flag_write (offer_flag_write),
      .offer_mul        (offer_mul),
      .offer_part_read  (offer_part_read),
      .offer_part_write (offer_part_write),
      .offer_read_group (offer_read_group),
      .offer_write_group(offer_write_group),
      .offer_scal       (offer_scal),
      .offer_stream     (offer_stream),
      .offer_stream_sel (offer_stream_sel),
      .offer_secret     (offer_secret),
      .issued           (window_issued),
      .head_ctrl        (head_ctrl),
      .head_bind        (head_bind),
      .head_word        (head_word)
  );

  // Offer a SCRUB once a job that touched secrets has drained
  reg scrub_offer_reg;
  wire offer_any = window_offer || scrub_offer_reg;
  wire quiet = active_reg && (ended_reg || killed_reg) && inflight == {INFLIGHT_W{1'b0}} &&
      !offer_any && !bind_wait_reg && !bind_grant;
  wire scrub_go = scrub_request && aux_free && aux_ready[`ISK_AUX_KEY];

  // Give a PRE micro-op the form and cofactor of the job
  wire [`ISK_UOP_IMM_W-1:0] pre_imm;
  assign pre_imm[`ISK_UOP_IMM_W-1:16] = cand_imm[`ISK_UOP_IMM_W-1:16];
  assign pre_imm[`ISK_PR_COFACTOR] = cofactor_reg;
  assign pre_imm[7:6] = cand_imm[7:6];
  assign pre_imm[`ISK_PR_FORM] = form_reg;
  assign pre_imm[3:0] = cand_imm[3:0];

  assign request_mul = candidate_valid && cand_mul;
  assign request_alu = candidate_valid && cand_alu;
  assign request_aux = (candidate_valid && cand_aux) || scrub_go;
  assign issue_unit = scrub_request ? UNIT_KEY : cand_unit;
  assign issue_op = scrub_request ? `ISK_UOP_SCRUB : cand_word[`ISK_UOP_OP];
  assign issue_dst = cand_word[`ISK_UOP_DST];
  assign issue_srca = cand_srca;
  assign issue_srcb = cand_word[`ISK_UOP_SRCB];
  assign issue_msel = cand_word[`ISK_UOP_MSEL];
  assign issue_nw = is_long_reg ? LONG_NW : cand_word[`ISK_UOP_MSEL] ? nw_n_reg : nw_p_reg;
  assign issue_imm = (cand_word[`ISK_UOP_OP] == `ISK_UOP_PRE) ? pre_imm : cand_imm;
  assign issue_writes = cand_write && !scrub_request;

  wire scrub_issue = grant && scrub_offer_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      scrub_offer_reg <= 1'b0;
    end else begin
      scrub_offer_reg <= scrub_go;
    end
  end

  // Aim long micro-ops at the bound long context
  localparam integer LONG_TARGETS = `ISK_LANES * `ISK_LCTXS;
  wire [LONG_TARGETS-1:0] target_bits = {{(LONG_TARGETS - 1) {1'b0}}, 1'b1} << {lane_reg, lctx_reg};
  wire [`ISK_SEQ_MUL_UNITS-1:0] long_unit = {target_bits, 1'b0};
  assign long_free = bound_reg && |(mul_ready & long_unit);

  assign issue_mul_unit = cand_long ? long_unit : MUL_SHORT;
  assign issue_long = cand_long;

  // Wait for a long context while an LBIND heads the window. A grant may still arrive in the
  // cycle after the request drops, so the job reports done only after that cycle.
  wire bind_wait_next = running && head_bind && !bound_reg && !bind_grant;

  always @(posedge clk) begin
    if (!rst_n) begin
      bind_wait_reg <= 1'b0;
      bound_reg <= 1'b0;
      whole_reg <= 1'b0;
      lane_reg <= {`ISK_LANE_W{1'b0}};
      lctx_reg <= {`ISK_LCTX_W{1'b0}};
    end else if (start_valid) begin
      bind_wait_reg <= 1'b0;
      bound_reg <= 1'b0;
      whole_reg <= 1'b0;
    end else begin
      bind_wait_reg <= bind_wait_next;
      if (bind_wait_next) begin
        whole_reg <= head_word[`ISK_LI_WHOLE];
      end
      if (bind_grant) begin
        bound_reg <= 1'b1;
        lane_reg  <= bind_lane;
        lctx_reg  <= bind_lctx;
      end else if (finish_ack) begin
        bound_reg <= 1'b0;
      end
    end
  end

  assign bind_request = bind_wait_reg;
  assign bind_whole = whole_reg;
  assign job_bound = bound_reg;
  assign job_whole = whole_reg;
  assign job_lane = lane_reg;
  assign job_lctx = lctx_reg;

  // Control micro-op at the head
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`ISK_UOP_IMM_W-1:0] head_imm = head_word[`ISK_UOP_IMM];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`ISK_UOP_OP_W-1:0] head_op = head_word[`ISK_UOP_OP];
  wire reads_flags = (head_op == `ISK_UOP_BR) || (head_op == `ISK_UOP_BRX) ||
      (head_op == `ISK_UOP_SETF);
  wire ctrl_wait = (reads_flags && flag_pending) ||
      (head_op == `ISK_UOP_SYNC && (inflight != {INFLIGHT_W{1'b0}} || offer_any));
  assign ctrl_go = running && head_ctrl && !ctrl_wait;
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
      `ISK_XCOND_FORM_E: xcond = (form_reg == `ISK_FORM_EDWARDS);
      `ISK_XCOND_FORM_M: xcond = (form_reg == `ISK_FORM_MONT);
      `ISK_XCOND_DERIVE: xcond = dflags_reg[`ISK_DFLAG_DERIVE];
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

  // Track the registers, flags and streams in flight
  wire scrub_pending;

  isk_seq_score #(
      .FULL_BUILD(FULL_BUILD),
      .INFLIGHT_W(INFLIGHT_W)
  ) u_score (
      .clk              (clk),
      .rst_n            (rst_n),
      .start_valid      (start_valid),
      .issue            (issue),
      .scrub_issue      (scrub_issue),
      .offer_write_mask (offer_write_mask),
      .offer_read_mask  (offer_read_mask),
      .offer_flag_write (offer_flag_write),
      .offer_mul        (offer_mul),
      .offer_part_read  (offer_part_read),
      .offer_part_write (offer_part_write),
      .offer_read_group (offer_read_group),
      .offer_write_group(offer_write_group),
      .offer_scal       (offer_scal),
      .offer_stream     (offer_stream),
      .offer_stream_sel (offer_stream_sel),
      .offer_secret     (offer_secret),
      .event_write      (event_write),
      .event_read       (event_read),
      .done_count       (done_count),
      .done_fmask       (done_fmask),
      .scal_done        (scal_done),
      .lane_done_count  (lane_done_count),
      .quiet            (quiet),
      .pending_write    (pending_write),
      .pending_read_lo  (pending_read_lo),
      .pending_read_hi  (pending_read_hi),
      .flag_pending     (flag_pending),
      .stream_pending   (stream_pending),
      .scal_busy        (scal_busy),
      .part_read_busy   (part_read_busy),
      .part_read_group  (part_read_group),
      .part_write_busy  (part_write_busy),
      .lane_quiet       (lane_quiet),
      .inflight         (inflight),
      .secret           (job_secret),
      .scrub_request    (scrub_request),
      .scrub_pending    (scrub_pending)
  );

  // Run control micro-ops and track job state
  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg <= 1'b0;
      ended_reg <= 1'b0;
      killed_reg <= 1'b0;
      took_ref_reg <= 1'b0;
      is_load_reg <= 1'b0;
      is_long_reg <= 1'b0;
      status_reg <= `ISK_ST_OK;
      ctx_reg <= {`ISK_CTX_W{1'b0}};
      key_reg <= {`ISK_KEY_SLOT_W{1'b0}};
      dflags_reg <= 8'd0;
      form_reg <= `ISK_FORM_WEIER;
      cofactor_reg <= 8'd0;
      flags_reg <= {`ISK_FLAGS_W{1'b0}};
      fpc_reg <= {`ISK_UADDR_W{1'b0}};
      sp_reg <= 2'd0;
      count_reg[0] <= {COUNT_W{1'b0}};
      count_reg[1] <= {COUNT_W{1'b0}};
      idx_reg[0] <= {`ISK_IDX_W{1'b0}};
      idx_reg[1] <= {`ISK_IDX_W{1'b0}};
    end else if (start_valid) begin
      active_reg <= 1'b1;
      ended_reg <= !start_accept;
      killed_reg <= 1'b0;
      took_ref_reg <= start_accept && !start_is_long;
      is_load_reg <= start_is_load;
      is_long_reg <= start_is_long;
      status_reg <= start_status;
      ctx_reg <= start_ctx;
      key_reg <= start_key;
      dflags_reg <= start_flags;
      form_reg <= start_form;
      cofactor_reg <= start_cofactor;
      flags_reg <= {`ISK_FLAGS_W{1'b0}};
      fpc_reg <= start_entry;
      sp_reg <= 2'd0;
      count_reg[0] <= {COUNT_W{1'b0}};
      count_reg[1] <= {COUNT_W{1'b0}};
      idx_reg[0] <= {`ISK_IDX_W{1'b0}};
      idx_reg[1] <= {`ISK_IDX_W{1'b0}};
    end else begin
      if (fetch_grant) begin
        fpc_reg <= fpc_reg + {{(`ISK_UADDR_W - 1) {1'b0}}, 1'b1};
      end

      // Execute the head control micro-op
      if (ctrl_go) begin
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
  assign finish_request = quiet && !scrub_pending;
  assign job_status = status_reg;
  assign job_took_ref = took_ref_reg;
  assign job_is_load = is_load_reg;
  assign job_ctx = ctx_reg;

  // Expose scoreboard state
  assign job_active = active_reg;
  assign offer = offer_any;

endmodule
