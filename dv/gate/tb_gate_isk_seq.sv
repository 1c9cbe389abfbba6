// Sequencer gate-level test
`timescale 1ns / 10ps
`include "isk_defs.vh"

module tb_gate_isk_seq;

  localparam integer RESET_CYCLES = 8;
  localparam integer CTXS = `ISK_CTXS;
  localparam integer BANKS = `ISK_BANKS;
  localparam integer PORTS = `ISK_DONE_PORTS;
  localparam integer AUX = `ISK_AUX_UNITS;
  localparam integer SLOT_W = `ISK_SLOT_W;
  localparam integer REG_W = `ISK_REG_IDX_W;
  localparam integer NREGS = `ISK_NREGS;
  localparam integer LANES = `ISK_LANES;
  localparam integer LCTXS = `ISK_LCTXS;
  localparam integer LONG_TARGETS = LANES * LCTXS;
  localparam integer LONG_DEPTH = 2;
  localparam integer SHORT_DEPTH = 8;
  localparam integer DEPTH = SHORT_DEPTH + LCTXS * LONG_DEPTH;
  localparam integer MIN_UOPS = 100;
  localparam integer READY_PCT = 85;
  localparam integer STALL_PCT = 20;
  localparam integer KILL_AGE = 1000;
  localparam integer LONG_OPS = 8;

`ifdef ISK_GATE_SLOTS
  localparam integer SLOTS = `ISK_GATE_SLOTS;
`else
  localparam integer SLOTS = `ISK_SLOTS;
`endif

  // Run longer at fewer job slots, so that the least used units still take a few hundred micro-ops
  localparam integer CYCLES = 4000 * `ISK_SLOTS / SLOTS;
  localparam integer REPORT_CYCLES = CYCLES / 8;

  `include "isk_gate_tb.svh"

  // DUT ports
  reg                            s_start_valid;
  wire                           s_start_ready;
  reg  [             SLOT_W-1:0] s_start_slot;
  reg  [        `ISK_RING_W-1:0] s_start_ring;
  reg  [         `ISK_OPC_W-1:0] s_start_opcode;
  reg  [         `ISK_CTX_W-1:0] s_start_ctx;
  reg  [    `ISK_KEY_SLOT_W-1:0] s_start_key;
  reg  [                    7:0] s_start_flags;
  reg  [                    7:0] s_start_cofactor;
  wire                           m_job_done_valid;
  wire [             SLOT_W-1:0] m_job_done_slot;
  wire [      `ISK_STATUS_W-1:0] m_job_done_status;
  reg                            kill_valid;
  reg  [         `ISK_SLOTS-1:0] kill_mask;
  reg  [ CTXS*`ISK_CTX_ST_W-1:0] ctx_state;
  reg  [               CTXS-1:0] ctx_busy;
  reg  [     CTXS*`ISK_NW_W-1:0] ctx_nw_p;
  reg  [     CTXS*`ISK_NW_W-1:0] ctx_nw_n;
  reg  [ CTXS*`ISK_BITLEN_W-1:0] ctx_bitlen_p;
  reg  [ CTXS*`ISK_BITLEN_W-1:0] ctx_bitlen_n;
  reg  [ CTXS*`ISK_ACLASS_W-1:0] ctx_aclass;
  reg  [   CTXS*`ISK_FORM_W-1:0] ctx_form;
  reg  [               CTXS-1:0] ctx_eddsa;
  wire                           m_ref_inc_valid;
  wire [         `ISK_CTX_W-1:0] m_ref_inc_ctx;
  wire                           m_ref_dec_valid;
  wire [         `ISK_CTX_W-1:0] m_ref_dec_ctx;
  wire                           m_load_begin_valid;
  wire [         `ISK_CTX_W-1:0] m_load_begin_ctx;
  wire [        `ISK_FORM_W-1:0] m_load_begin_form;
  wire                           m_load_end_valid;
  wire [         `ISK_CTX_W-1:0] m_load_end_ctx;
  wire                           m_load_end_ok;
  wire                           m_mul_valid;
  reg                            m_mul_ready;
  wire [             SLOT_W-1:0] m_mul_slot;
  wire [         `ISK_CTX_W-1:0] m_mul_ctx;
  wire [          `ISK_NW_W-1:0] m_mul_nw;
  wire [              REG_W-1:0] m_mul_dst;
  wire [              REG_W-1:0] m_mul_srca;
  wire [              REG_W-1:0] m_mul_srcb;
  wire                           m_mul_msel;
  wire                           m_mul_long;
  wire [      `ISK_UOP_OP_W-1:0] m_mul_op;
  wire [        `ISK_LIMM_W-1:0] m_mul_imm;
  wire [        `ISK_LANE_W-1:0] m_mul_lane;
  wire [        `ISK_LCTX_W-1:0] m_mul_lctx;
  reg  [       LONG_TARGETS-1:0] long_ready;
  wire                           m_alu_valid;
  reg                            m_alu_ready;
  wire [             SLOT_W-1:0] m_alu_slot;
  wire [         `ISK_CTX_W-1:0] m_alu_ctx;
  wire [          `ISK_NW_W-1:0] m_alu_nw;
  wire [      `ISK_UOP_OP_W-1:0] m_alu_op;
  wire [              REG_W-1:0] m_alu_dst;
  wire [              REG_W-1:0] m_alu_srca;
  wire [              REG_W-1:0] m_alu_srcb;
  wire                           m_alu_msel;
  wire [     `ISK_UOP_IMM_W-1:0] m_alu_imm;
  wire [                AUX-1:0] m_aux_valid;
  reg  [                AUX-1:0] m_aux_ready;
  wire [             SLOT_W-1:0] m_aux_slot;
  wire [         `ISK_CTX_W-1:0] m_aux_ctx;
  wire [          `ISK_NW_W-1:0] m_aux_nw;
  wire [      `ISK_UOP_OP_W-1:0] m_aux_op;
  wire [              REG_W-1:0] m_aux_dst;
  wire [              REG_W-1:0] m_aux_srca;
  wire [              REG_W-1:0] m_aux_srcb;
  wire                           m_aux_msel;
  wire [     `ISK_UOP_IMM_W-1:0] m_aux_imm;
  reg  [              BANKS-1:0] s_ev_valid;
  reg  [              BANKS-1:0] s_ev_we;
  reg  [       BANKS*SLOT_W-1:0] s_ev_slot;
  reg  [        BANKS*REG_W-1:0] s_ev_reg;
  reg  [              PORTS-1:0] s_done_valid;
  reg  [       PORTS*SLOT_W-1:0] s_done_slot;
  reg  [PORTS*`ISK_STATUS_W-1:0] s_done_status;
  reg  [ PORTS*`ISK_FLAGS_W-1:0] s_done_fmask;
  reg  [ PORTS*`ISK_FLAGS_W-1:0] s_done_fval;
  reg  [              PORTS-1:0] s_done_idx_we;
  reg  [              PORTS-1:0] s_done_idx_stream;
  reg  [   PORTS*`ISK_IDX_W-1:0] s_done_idx;

  isk_seq dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_start_valid     (s_start_valid),
      .s_start_ready     (s_start_ready),
      .s_start_slot      (s_start_slot),
      .s_start_ring      (s_start_ring),
      .s_start_opcode    (s_start_opcode),
      .s_start_ctx       (s_start_ctx),
      .s_start_key       (s_start_key),
      .s_start_flags     (s_start_flags),
      .s_start_cofactor  (s_start_cofactor),
      .m_job_done_valid  (m_job_done_valid),
      .m_job_done_slot   (m_job_done_slot),
      .m_job_done_status (m_job_done_status),
      .kill_valid        (kill_valid),
      .kill_mask         (kill_mask),
      .ctx_state         (ctx_state),
      .ctx_busy          (ctx_busy),
      .ctx_nw_p          (ctx_nw_p),
      .ctx_nw_n          (ctx_nw_n),
      .ctx_bitlen_p      (ctx_bitlen_p),
      .ctx_bitlen_n      (ctx_bitlen_n),
      .ctx_aclass        (ctx_aclass),
      .ctx_form          (ctx_form),
      .ctx_eddsa         (ctx_eddsa),
      .m_ref_inc_valid   (m_ref_inc_valid),
      .m_ref_inc_ctx     (m_ref_inc_ctx),
      .m_ref_dec_valid   (m_ref_dec_valid),
      .m_ref_dec_ctx     (m_ref_dec_ctx),
      .m_load_begin_valid(m_load_begin_valid),
      .m_load_begin_ctx  (m_load_begin_ctx),
      .m_load_begin_form (m_load_begin_form),
      .m_load_end_valid  (m_load_end_valid),
      .m_load_end_ctx    (m_load_end_ctx),
      .m_load_end_ok     (m_load_end_ok),
      .m_mul_valid       (m_mul_valid),
      .m_mul_ready       (m_mul_ready),
      .m_mul_slot        (m_mul_slot),
      .m_mul_ctx         (m_mul_ctx),
      .m_mul_nw          (m_mul_nw),
      .m_mul_dst         (m_mul_dst),
      .m_mul_srca        (m_mul_srca),
      .m_mul_srcb        (m_mul_srcb),
      .m_mul_msel        (m_mul_msel),
      .m_mul_long        (m_mul_long),
      .m_mul_op          (m_mul_op),
      .m_mul_imm         (m_mul_imm),
      .m_mul_lane        (m_mul_lane),
      .m_mul_lctx        (m_mul_lctx),
      .long_ready        (long_ready),
      .m_alu_valid       (m_alu_valid),
      .m_alu_ready       (m_alu_ready),
      .m_alu_slot        (m_alu_slot),
      .m_alu_ctx         (m_alu_ctx),
      .m_alu_nw          (m_alu_nw),
      .m_alu_op          (m_alu_op),
      .m_alu_dst         (m_alu_dst),
      .m_alu_srca        (m_alu_srca),
      .m_alu_srcb        (m_alu_srcb),
      .m_alu_msel        (m_alu_msel),
      .m_alu_imm         (m_alu_imm),
      .m_aux_valid       (m_aux_valid),
      .m_aux_ready       (m_aux_ready),
      .m_aux_slot        (m_aux_slot),
      .m_aux_ctx         (m_aux_ctx),
      .m_aux_nw          (m_aux_nw),
      .m_aux_op          (m_aux_op),
      .m_aux_dst         (m_aux_dst),
      .m_aux_srca        (m_aux_srca),
      .m_aux_srcb        (m_aux_srcb),
      .m_aux_msel        (m_aux_msel),
      .m_aux_imm         (m_aux_imm),
      .s_ev_valid        (s_ev_valid),
      .s_ev_we           (s_ev_we),
      .s_ev_slot         (s_ev_slot),
      .s_ev_reg          (s_ev_reg),
      .s_done_valid      (s_done_valid),
      .s_done_slot       (s_done_slot),
      .s_done_status     (s_done_status),
      .s_done_fmask      (s_done_fmask),
      .s_done_fval       (s_done_fval),
      .s_done_idx_we     (s_done_idx_we),
      .s_done_idx_stream (s_done_idx_stream),
      .s_done_idx        (s_done_idx)
  );

`ifdef ISK_GATE_NETLIST
  `include "isk_gate_flops.svh"
`else
  task check_flops;
    begin
    end
  endtask

  // Set the slot count with a defparam, because the netlist is built at its count and has no parameter
  // that an override in the instance could name
  defparam dut.SLOTS = SLOTS;
`endif

  // Unit queues, one per done port
  reg [SLOT_W-1:0] queue_slot[0:PORTS*DEPTH-1];
  reg [`ISK_UOP_OP_W-1:0] queue_op[0:PORTS*DEPTH-1];
  reg [`ISK_UOP_IMM_W-1:0] queue_imm[0:PORTS*DEPTH-1];
  reg [NREGS-1:0] queue_reads[0:PORTS*DEPTH-1];
  reg [NREGS-1:0] queue_writes[0:PORTS*DEPTH-1];
  integer queue_target[0:PORTS*DEPTH-1];
  integer queue_head[0:PORTS-1];
  integer queue_fill[0:PORTS-1];
  integer lane_next;
  integer long_count[0:LONG_TARGETS-1];
  integer rotate;
  integer seed;

  // Job and context models
  reg [`ISK_SLOTS-1:0] slot_busy;
  reg [`ISK_SLOTS-1:0] slot_modexp;
  integer slot_start[0:`ISK_SLOTS-1];
  integer ctx_refs[0:CTXS-1];

  // Next-cycle unit outputs
  reg [BANKS-1:0] ev_valid_next;
  reg [BANKS-1:0] ev_we_next;
  reg [BANKS*SLOT_W-1:0] ev_slot_next;
  reg [BANKS*REG_W-1:0] ev_reg_next;
  reg [PORTS-1:0] done_valid_next;
  reg [PORTS*SLOT_W-1:0] done_slot_next;
  reg [PORTS*`ISK_STATUS_W-1:0] done_status_next;
  reg [PORTS*`ISK_FLAGS_W-1:0] done_fmask_next;
  reg [PORTS*`ISK_FLAGS_W-1:0] done_fval_next;
  reg [PORTS-1:0] done_idx_we_next;
  reg [PORTS-1:0] done_idx_stream_next;
  reg [PORTS*`ISK_IDX_W-1:0] done_idx_next;
  reg [BANKS-1:0] bank_used;

  // Traffic counts
  integer mul_taken;
  integer alu_taken;
  integer aux_taken[0:AUX-1];
  integer mul_shown;
  integer alu_shown;
  integer aux_shown[0:AUX-1];
  integer long_taken[0:LONG_TARGETS-1];
  integer long_op_taken[0:LONG_OPS-1];
  integer long_total;
  integer long_refused;
  integer modexp_started;
  integer modexp_done;
  integer modexp_ok;
  integer jobs_started;
  integer jobs_done;
  integer kills;
  integer status_count[0:31];
  integer port;
  integer unit;
  integer slot;
  integer ctx;

  // Draw a number below range
  function integer draw;
    input integer range;
    begin
      draw = $unsigned($random(seed)) % range;
    end
  endfunction

  // Registers a micro-op writes and reads, as {write, read a, read b}
  function [2:0] register_use;
    input [`ISK_UOP_OP_W-1:0] op;
    input [3:0] sub;
    begin
      case (op)
        `ISK_UOP_MMUL, `ISK_UOP_MADD, `ISK_UOP_MSUB, `ISK_UOP_SEL, `ISK_UOP_ADD, `ISK_UOP_SUB:
        register_use = 3'b111;
        `ISK_UOP_MHALF, `ISK_UOP_MSML, `ISK_UOP_SHR, `ISK_UOP_COPY, `ISK_UOP_MNEG:
        register_use = 3'b110;
        `ISK_UOP_CMP: register_use = 3'b011;
        `ISK_UOP_CMPM, `ISK_UOP_STORE, `ISK_UOP_CST, `ISK_UOP_KST, `ISK_UOP_LBIND: register_use = 3'b010;
        `ISK_UOP_SETI, `ISK_UOP_LOAD, `ISK_UOP_CLD, `ISK_UOP_KLD, `ISK_UOP_RND:
        register_use = 3'b100;
        `ISK_UOP_PRE:
        register_use = {sub == `ISK_PR_MODCHK || sub == `ISK_PR_LCHK || sub == `ISK_PR_HN, 2'b10};
        `ISK_UOP_SCAL: register_use = {sub == `ISK_SC_DIGEST, sub != `ISK_SC_NEXTD, 1'b0};
        default: register_use = 3'b000;
      endcase
    end
  endfunction

  // Eight registers from a long operand's base
  function [NREGS-1:0] group_mask;
    input [REG_W-1:0] base;
    begin
      group_mask = {{(NREGS - 8) {1'b0}}, 8'hff} << base;
    end
  endfunction

  // Widen a long operand's part of the register use. LWIN reads the two registers of its piece,
  // and LMVO writes the rows of its value, here a random count of one to eight registers.
  task long_use;
    input [`ISK_UOP_OP_W-1:0] op;
    input [`ISK_UOP_IMM_W-1:0] imm;
    input [REG_W-1:0] dst;
    input [REG_W-1:0] srca;
    inout [NREGS-1:0] reads;
    inout [NREGS-1:0] writes;
    begin
      case (op)
        `ISK_UOP_LOAD: if (imm[`ISK_LD_LONG]) writes = group_mask(dst);
        `ISK_UOP_STORE: if (imm[`ISK_ST_LONG]) reads = reads | group_mask(srca);
        `ISK_UOP_PRE: if (imm[3:0] == `ISK_PR_LCHK) reads = group_mask(srca);
        `ISK_UOP_SCAL: if (imm[3:0] == `ISK_SC_LWIN) reads = group_mask(srca) & (group_mask(srca) >> 6);
        `ISK_UOP_LMVI: reads = group_mask(srca);
        `ISK_UOP_LMVO: writes = group_mask(dst) & ~(group_mask(dst) << (1 + draw(8)));
        default: ;
      endcase
    end
  endtask

  // Queue one accepted micro-op at its unit. A long micro-op names its long context in
  // long_target, else long_target is negative.
  task take_uop;
    input integer target;
    input [`ISK_UOP_OP_W-1:0] op;
    input [SLOT_W-1:0] uop_slot;
    input [REG_W-1:0] dst;
    input [REG_W-1:0] srca;
    input [REG_W-1:0] srcb;
    input [`ISK_UOP_IMM_W-1:0] imm;
    input integer long_target;
    reg [2:0] use_bits;
    reg [NREGS-1:0] reads;
    reg [NREGS-1:0] writes;
    integer index;
    begin
      if (queue_fill[target] == DEPTH) begin
        errors = errors + 1;
        $display("gate: FAIL: unit %0d took a micro-op with its queue full", target);
      end else begin
        use_bits = register_use(op, imm[3:0]);
        reads = 0;
        writes = 0;
        if (use_bits[2]) writes[dst] = 1'b1;
        if (use_bits[1]) reads[srca] = 1'b1;
        if (use_bits[0]) reads[srcb] = 1'b1;
        long_use(op, imm, dst, srca, reads, writes);
        index = target * DEPTH + (queue_head[target] + queue_fill[target]) % DEPTH;
        queue_slot[index] = uop_slot;
        queue_op[index] = op;
        queue_imm[index] = imm;
        queue_reads[index] = reads;
        queue_writes[index] = writes;
        queue_target[index] = long_target;
        queue_fill[target] = queue_fill[target] + 1;
      end
    end
  endtask

  // Report one register access on its bank's event port
  task post_event;
    input integer index;
    input [REG_W-1:0] register;
    input write;
    output taken;
    integer bank;
    begin
      bank  = (register + queue_slot[index]) % BANKS;
      taken = !bank_used[bank] && (write ? queue_writes[index][register] : queue_reads[index][register]);
      if (taken) begin
        bank_used[bank] = 1'b1;
        ev_valid_next[bank] = 1'b1;
        ev_we_next[bank] = write;
        ev_slot_next[bank*SLOT_W+:SLOT_W] = queue_slot[index];
        ev_reg_next[bank*REG_W+:REG_W] = register;
      end
    end
  endtask

  // Complete the oldest micro-op of a unit with its status, flags and digit index. Compares mostly
  // find operands in range and nonzero, so that most jobs run past their input checks.
  task complete_uop;
    input integer target;
    input integer index;
    reg [`ISK_STATUS_W-1:0] status;
    reg [`ISK_FLAGS_W-1:0] fmask;
    reg [`ISK_FLAGS_W-1:0] fval;
    reg [3:0] sub;
    begin
      sub = queue_imm[index][3:0];
      status = `ISK_ST_OK;
      fmask = 0;
      fval = draw(256);
      done_idx_we_next[target] = 1'b0;
      case (queue_op[index])
        `ISK_UOP_CMP, `ISK_UOP_CMPM, `ISK_UOP_SUB: begin
          fmask = (1 << `ISK_FLAG_LT) | (1 << `ISK_FLAG_ZERO);
          if (queue_op[index] != `ISK_UOP_SUB) fmask[`ISK_FLAG_EQ] = 1'b1;
          fval[`ISK_FLAG_EQ]   = draw(100) < 5;
          fval[`ISK_FLAG_ZERO] = draw(100) < 5;
          fval[`ISK_FLAG_LT]   = (queue_op[index] == `ISK_UOP_CMPM) ? draw(100) < 95 : draw(2);
        end
        `ISK_UOP_ADD: fmask = 1 << `ISK_FLAG_CARRY;
        `ISK_UOP_LOAD: begin
          if (draw(100) < 2) status = `ISK_ST_BUS_ERROR;
          else if (queue_imm[index][`ISK_LD_LONG] && draw(100) < 2) status = `ISK_ST_RANGE;
        end
        `ISK_UOP_PRE: begin
          if (sub == `ISK_PR_MODCHK && draw(100) < 50) status = `ISK_ST_CTX_PARAM;
          if (sub == `ISK_PR_LCHK) begin
            // Ask for half a store in most cases, so that the two halves of a lane are both bound
            fmask = (1 << `ISK_FLAG_ZERO) | (1 << `ISK_FLAG_CARRY);
            fval[`ISK_FLAG_ZERO] = draw(100) < 20;
            fval[`ISK_FLAG_CARRY] = draw(100) < 10;
            if (draw(100) < 3) status = `ISK_ST_MODULUS;
          end
        end
        `ISK_UOP_LMVI: begin
          if (queue_imm[index][0]) fmask = 1 << `ISK_FLAG_CARRY;
          fval[`ISK_FLAG_CARRY] = draw(100) < 3;
        end
        `ISK_UOP_LCMP: begin
          fmask = (1 << `ISK_FLAG_EQ) | (1 << `ISK_FLAG_LT);
          fval[`ISK_FLAG_EQ] = draw(100) < 3;
          fval[`ISK_FLAG_LT] = draw(100) < 95;
        end
        `ISK_UOP_SCAL: begin
          if (sub == `ISK_SC_LWIN) begin
            fmask = 1 << `ISK_FLAG_ZERO;
            fval[`ISK_FLAG_ZERO] = draw(100) < 35;
          end else if (sub == `ISK_SC_NEXTD) begin
            fmask = (1 << `ISK_FLAG_DSIGN) | (1 << `ISK_FLAG_DZERO) | (1 << `ISK_FLAG_DEND);
            // End an exponent's piece sooner, so that MODEXP jobs reach their end within the run
            fval[`ISK_FLAG_DEND] = draw(100) < (slot_modexp[queue_slot[index]] ? 20 : 2);
            done_idx_we_next[target] = 1'b1;
            done_idx_stream_next[target] = queue_imm[index][`ISK_SC_STREAM];
            done_idx_next[target*`ISK_IDX_W+:`ISK_IDX_W] = draw(8);
          end else if (sub == `ISK_SC_RANGE && draw(100) < 3) begin
            status = `ISK_ST_SIG_INVALID;
          end
        end
        default: ;
      endcase
      done_valid_next[target] = 1'b1;
      done_slot_next[target*SLOT_W+:SLOT_W] = queue_slot[index];
      done_status_next[target*`ISK_STATUS_W+:`ISK_STATUS_W] = status;
      done_fmask_next[target*`ISK_FLAGS_W+:`ISK_FLAGS_W] = fmask;
      done_fval_next[target*`ISK_FLAGS_W+:`ISK_FLAGS_W] = fval;
      if (queue_target[index] >= 0) long_count[queue_target[index]] = long_count[queue_target[index]] - 1;
      queue_head[target] = (queue_head[target] + 1) % DEPTH;
      queue_fill[target] = queue_fill[target] - 1;
    end
  endtask

  // Complete each unit's oldest micro-op once it has no access left, and give its oldest three their
  // source reads, or their write once both reads are done
  task serve_units;
    integer step;
    integer entry;
    integer index;
    integer register;
    reg reads_done;
    reg taken;
    begin
      bank_used = 0;
      ev_valid_next = 0;
      ev_we_next = 0;
      done_valid_next = 0;
      done_idx_we_next = 0;
      for (step = 0; step < PORTS; step = step + 1) begin
        unit = (rotate + step) % PORTS;
        if (queue_fill[unit] != 0 && draw(100) >= STALL_PCT) begin
          index = unit * DEPTH + queue_head[unit];
          if (queue_reads[index] == 0 && queue_writes[index] == 0) begin
            complete_uop(unit, index);
          end
          for (entry = 0; entry < queue_fill[unit] && entry < 3; entry = entry + 1) begin
            index = unit * DEPTH + (queue_head[unit] + entry) % DEPTH;
            reads_done = queue_reads[index] == 0;
            for (register = 0; register < NREGS; register = register + 1) begin
              if (reads_done) begin
                post_event(index, register, 1'b1, taken);
                if (taken) queue_writes[index][register] = 1'b0;
              end else begin
                post_event(index, register, 1'b0, taken);
                if (taken) queue_reads[index][register] = 1'b0;
              end
            end
          end
        end
      end
      rotate = (rotate + 1) % PORTS;

      s_ev_valid <= #DRIVE_LAG ev_valid_next;
      s_ev_we <= #DRIVE_LAG ev_we_next;
      s_ev_slot <= #DRIVE_LAG ev_slot_next;
      s_ev_reg <= #DRIVE_LAG ev_reg_next;
      s_done_valid <= #DRIVE_LAG done_valid_next;
      s_done_slot <= #DRIVE_LAG done_slot_next;
      s_done_status <= #DRIVE_LAG done_status_next;
      s_done_fmask <= #DRIVE_LAG done_fmask_next;
      s_done_fval <= #DRIVE_LAG done_fval_next;
      s_done_idx_we <= #DRIVE_LAG done_idx_we_next;
      s_done_idx_stream <= #DRIVE_LAG done_idx_stream_next;
      s_done_idx <= #DRIVE_LAG done_idx_next;
    end
  endtask

  // Index of a long micro-op in the traffic counts
  function integer long_op_index;
    input [`ISK_UOP_OP_W-1:0] op;
    begin
      long_op_index = op - `ISK_UOP_LBIND;
    end
  endfunction

  // Take the micro-ops presented this cycle and set the next readies. A long micro-op goes to the
  // queue of its lane behind the lane's products, and its long context holds up to two.
  task take_issue;
    reg [AUX-1:0] aux_ready_next;
    reg lane_room;
    integer target;
    begin
      if (m_mul_valid) mul_shown = mul_shown + 1;
      if (m_alu_valid) alu_shown = alu_shown + 1;
      for (unit = 0; unit < AUX; unit = unit + 1) begin
        if (m_aux_valid[unit]) aux_shown[unit] = aux_shown[unit] + 1;
      end

      if (m_mul_valid && m_mul_long) begin
        target = m_mul_lane * LCTXS + m_mul_lctx;
        if (!long_ready[target]) begin
          long_refused = long_refused + 1;
          errors = errors + 1;
          $display("gate: FAIL: cycle %0d long micro-op %h presented to long context %0d, which is not ready",
                   cycle, m_mul_op, target);
        end else begin
          take_uop(`ISK_DONE_LANE0 + m_mul_lane, m_mul_op, m_mul_slot, m_mul_dst, m_mul_srca,
                   m_mul_srcb, m_mul_imm, target);
          long_count[target] = long_count[target] + 1;
          long_taken[target] = long_taken[target] + 1;
          long_op_taken[long_op_index(m_mul_op)] = long_op_taken[long_op_index(m_mul_op)] + 1;
          long_total = long_total + 1;
          mul_taken = mul_taken + 1;
        end
      end else if (m_mul_valid && m_mul_ready) begin
        take_uop(`ISK_DONE_LANE0 + lane_next, `ISK_UOP_MMUL, m_mul_slot, m_mul_dst, m_mul_srca,
                 m_mul_srcb, 0, -1);
        lane_next = (lane_next + 1) % LANES;
        mul_taken = mul_taken + 1;
      end
      if (m_alu_valid && m_alu_ready) begin
        take_uop(`ISK_DONE_ALU, m_alu_op, m_alu_slot, m_alu_dst, m_alu_srca, m_alu_srcb, m_alu_imm,
                 -1);
        alu_taken = alu_taken + 1;
      end
      for (unit = 0; unit < AUX; unit = unit + 1) begin
        if (m_aux_valid[unit] && m_aux_ready[unit]) begin
          take_uop(`ISK_DONE_DMA + unit, m_aux_op, m_aux_slot, m_aux_dst, m_aux_srca, m_aux_srcb,
                   m_aux_imm, -1);
          aux_taken[unit] = aux_taken[unit] + 1;
        end
      end

      // Hold a unit off while its queue has no room for one more in flight. A lane keeps room for
      // the long micro-ops of its long contexts.
      lane_room = queue_fill[`ISK_DONE_LANE0+lane_next] < SHORT_DEPTH - 1;
      m_mul_ready <= #DRIVE_LAG lane_room && draw(100) < READY_PCT;
      m_alu_ready <= #DRIVE_LAG queue_fill[`ISK_DONE_ALU] < SHORT_DEPTH - 1 && draw(100) < READY_PCT;
      for (unit = 0; unit < AUX; unit = unit + 1) begin
        aux_ready_next[unit] = queue_fill[`ISK_DONE_DMA+unit] < SHORT_DEPTH - 1 &&
            draw(100) < READY_PCT;
      end
      m_aux_ready <= #DRIVE_LAG aux_ready_next;
    end
  endtask

  // Set each long context ready while it holds fewer than two micro-ops, so that its ready falls
  // only in a cycle in which it takes one
  task set_long_ready;
    reg [LONG_TARGETS-1:0] ready_next;
    integer target;
    begin
      for (target = 0; target < LONG_TARGETS; target = target + 1) begin
        ready_next[target] = long_count[target] < LONG_DEPTH;
      end
      long_ready <= #DRIVE_LAG ready_next;
    end
  endtask

  // Follow context references and loads as the context store does
  task track_contexts;
    reg [CTXS*`ISK_CTX_ST_W-1:0] state_next;
    reg [CTXS-1:0] busy_next;
    begin
      state_next = ctx_state;
      if (m_ref_inc_valid) ctx_refs[m_ref_inc_ctx] = ctx_refs[m_ref_inc_ctx] + 1;
      if (m_ref_dec_valid) begin
        if (ctx_refs[m_ref_dec_ctx] == 0) begin
          errors = errors + 1;
          $display("gate: FAIL: reference of context %0d released below zero", m_ref_dec_ctx);
        end else begin
          ctx_refs[m_ref_dec_ctx] = ctx_refs[m_ref_dec_ctx] - 1;
        end
      end
      if (m_load_begin_valid) begin
        state_next[m_load_begin_ctx*`ISK_CTX_ST_W+:`ISK_CTX_ST_W] = `ISK_CTX_LOADING;
      end
      if (m_load_end_valid) begin
        state_next[m_load_end_ctx*`ISK_CTX_ST_W+:`ISK_CTX_ST_W] =
            m_load_end_ok ? `ISK_CTX_VALID : `ISK_CTX_INVALID;
      end
      for (ctx = 0; ctx < CTXS; ctx = ctx + 1) busy_next[ctx] = ctx_refs[ctx] != 0;
      ctx_state <= #DRIVE_LAG state_next;
      ctx_busy  <= #DRIVE_LAG busy_next;
    end
  endtask

  // Pick an opcode, mostly field and point commands, some context loads and a few rejects
  function [`ISK_OPC_W-1:0] pick_opcode;
    input integer choice;
    begin
      case (choice)
        0: pick_opcode = `ISK_OPC_FMUL;
        1: pick_opcode = `ISK_OPC_FADD;
        2: pick_opcode = `ISK_OPC_FSUB;
        3: pick_opcode = `ISK_OPC_FSQR;
        4: pick_opcode = `ISK_OPC_FINV;
        5: pick_opcode = `ISK_OPC_FEXP;
        6: pick_opcode = `ISK_OPC_PADD;
        7: pick_opcode = `ISK_OPC_PDBL;
        8: pick_opcode = `ISK_OPC_PCHECK;
        9, 10: pick_opcode = `ISK_OPC_PMUL;
        11, 12: pick_opcode = `ISK_OPC_PMUL2;
        13, 14: pick_opcode = `ISK_OPC_VERIFY;
        15: pick_opcode = `ISK_OPC_KEY_CHECK;
        16: pick_opcode = `ISK_OPC_DECOMPRESS;
        17: pick_opcode = `ISK_OPC_SIGN;
        18: pick_opcode = 8'h7f;
        19, 20, 21, 22: pick_opcode = `ISK_OPC_MODEXP;
        default: pick_opcode = `ISK_OPC_CTX_LOAD;
      endcase
    end
  endfunction

  // Start a job on a free slot, and free the slot of each finished job
  task start_jobs;
    reg [`ISK_OPC_W-1:0] opcode;
    integer first;
    integer pick;
    begin
      if (m_job_done_valid) begin
        if (!slot_busy[m_job_done_slot]) begin
          errors = errors + 1;
          $display("gate: FAIL: job done on idle slot %0d", m_job_done_slot);
        end
        slot_busy[m_job_done_slot] = 1'b0;
        status_count[m_job_done_status] = status_count[m_job_done_status] + 1;
        jobs_done = jobs_done + 1;
        if (slot_modexp[m_job_done_slot]) begin
          modexp_done = modexp_done + 1;
          if (m_job_done_status == `ISK_ST_OK) modexp_ok = modexp_ok + 1;
        end
      end
      if (s_start_valid && s_start_ready) begin
        slot_busy[s_start_slot] = 1'b1;
        slot_modexp[s_start_slot] = s_start_opcode == `ISK_OPC_MODEXP;
        slot_start[s_start_slot] = cycle;
        jobs_started = jobs_started + 1;
        if (s_start_opcode == `ISK_OPC_MODEXP) modexp_started = modexp_started + 1;
      end

      if (!s_start_valid || s_start_ready) begin
        s_start_valid <= #DRIVE_LAG 1'b0;
        first = draw(SLOTS);
        pick  = -1;
        for (slot = 0; slot < SLOTS; slot = slot + 1) begin
          if (pick < 0 && !slot_busy[(first+slot)%SLOTS]) pick = (first + slot) % SLOTS;
        end
        if (pick >= 0 && draw(100) < 50) begin
          opcode = pick_opcode(draw(32));
          s_start_valid <= #DRIVE_LAG 1'b1;
          s_start_slot <= #DRIVE_LAG pick;
          s_start_ring <= #DRIVE_LAG draw(`ISK_RINGS);
          s_start_opcode <= #DRIVE_LAG opcode;
          s_start_ctx <= #DRIVE_LAG(opcode == `ISK_OPC_CTX_LOAD || draw(
              8
          ) == 0) ? 8 + draw(
              8
          ) : draw(
              8
          );
          s_start_key <= #DRIVE_LAG draw(`ISK_KEY_SLOTS);
          s_start_flags <= #DRIVE_LAG draw(4);
          s_start_cofactor <= #DRIVE_LAG draw(256);
        end
      end
    end
  endtask

  // Abort jobs that have run long, a few slots at a time
  task kill_jobs;
    reg [`ISK_SLOTS-1:0] mask;
    begin
      mask = 0;
      if (cycle % 200 == 100) begin
        for (slot = 0; slot < SLOTS; slot = slot + 1) begin
          if (slot_busy[slot] && (cycle - slot_start[slot] > KILL_AGE || draw(100) < 5)) begin
            mask[slot] = 1'b1;
          end
        end
      end
      kill_valid <= #DRIVE_LAG mask != 0;
      kill_mask  <= #DRIVE_LAG mask;
      if (mask != 0) kills = kills + 1;
    end
  endtask

  // Print the traffic counts and fail any port or unit that carried too little
  task report_traffic;
    begin
      $display("gate: %0d jobs started, %0d done, %0d kills", jobs_started, jobs_done, kills);
      $display(
          "gate: job status counts OK %0d, RANGE/SIG_INVALID %0d/%0d, CTX_INVALID %0d, CTX_BUSY %0d, CTX_PARAM %0d, BAD_OPCODE %0d, BUS_ERROR %0d, ABORTED %0d, MODULUS %0d",
          status_count[`ISK_ST_OK], status_count[`ISK_ST_RANGE], status_count[`ISK_ST_SIG_INVALID],
          status_count[`ISK_ST_CTX_INVALID], status_count[`ISK_ST_CTX_BUSY],
          status_count[`ISK_ST_CTX_PARAM], status_count[`ISK_ST_BAD_OPCODE],
          status_count[`ISK_ST_BUS_ERROR], status_count[`ISK_ST_ABORTED],
          status_count[`ISK_ST_MODULUS]);
      $display("gate: MODEXP %0d started, %0d done, %0d of them OK", modexp_started, modexp_done,
               modexp_ok);
      $display("gate: MUL port %0d micro-ops taken in %0d valid cycles, %0d of them long", mul_taken,
               mul_shown, long_total);
      $display(
          "gate: long micro-ops LBIND %0d LMUL %0d LRMOD %0d LDBL %0d LCOPY %0d LCMP %0d LMVI %0d LMVO %0d",
          long_op_taken[0], long_op_taken[1], long_op_taken[2], long_op_taken[3], long_op_taken[4],
          long_op_taken[5], long_op_taken[6], long_op_taken[7]);
      $display("gate: long contexts took %0d %0d %0d %0d %0d %0d %0d %0d (lane 0 context 0 first)",
               long_taken[0], long_taken[1], long_taken[2], long_taken[3], long_taken[4],
               long_taken[5], long_taken[6], long_taken[7]);
      $display("gate: ALU port %0d micro-ops taken in %0d valid cycles", alu_taken, alu_shown);
      for (unit = 0; unit < AUX; unit = unit + 1) begin
        $display("gate: AUX unit %0d %0d micro-ops taken in %0d valid cycles", unit,
                 aux_taken[unit], aux_shown[unit]);
      end
      if (mul_taken < MIN_UOPS || alu_taken < MIN_UOPS || long_total < MIN_UOPS) begin
        errors = errors + 1;
        $display("gate: FAIL: fewer than %0d micro-ops on the MUL or ALU port, or long ones", MIN_UOPS);
      end
      if (long_op_taken[long_op_index(`ISK_UOP_LBIND)] == 0 ||
          long_op_taken[long_op_index(`ISK_UOP_LMVO)] == 0) begin
        errors = errors + 1;
        $display("gate: FAIL: no MODEXP bound a long context or reached its LMVO");
      end
      // Leave out the key unit, which only build F's programs use, because the netlist is build V's
      $display("gate: AUX unit %0d is not held to %0d micro-ops, because only build F addresses it",
               `ISK_AUX_KEY, MIN_UOPS);
      for (unit = 0; unit < AUX; unit = unit + 1) begin
        if (unit != `ISK_AUX_KEY && aux_taken[unit] < MIN_UOPS) begin
          errors = errors + 1;
          $display("gate: FAIL: fewer than %0d micro-ops on AUX unit %0d", MIN_UOPS, unit);
        end
      end
    end
  endtask

  // Dump every output of one cycle
  task dump_outputs;
    begin
      $fdisplay(dump_fd, {
                "%0d s_start_ready=%b m_job_done_valid=%b m_job_done_slot=%b m_job_done_status=%b",
                " m_ref_inc_valid=%b m_ref_inc_ctx=%b m_ref_dec_valid=%b m_ref_dec_ctx=%b",
                " m_load_begin_valid=%b m_load_begin_ctx=%b m_load_begin_form=%b m_load_end_valid=%b",
                " m_load_end_ctx=%b m_load_end_ok=%b m_mul_valid=%b m_mul_slot=%b m_mul_ctx=%b",
                " m_mul_nw=%b m_mul_dst=%b m_mul_srca=%b m_mul_srcb=%b m_mul_msel=%b m_mul_long=%b",
                " m_mul_op=%b m_mul_imm=%b m_mul_lane=%b m_mul_lctx=%b m_alu_valid=%b",
                " m_alu_slot=%b m_alu_ctx=%b m_alu_nw=%b m_alu_op=%b m_alu_dst=%b m_alu_srca=%b",
                " m_alu_srcb=%b m_alu_msel=%b m_alu_imm=%b m_aux_valid=%b m_aux_slot=%b",
                " m_aux_ctx=%b m_aux_nw=%b m_aux_op=%b m_aux_dst=%b m_aux_srca=%b m_aux_srcb=%b",
                " m_aux_msel=%b m_aux_imm=%b"}, cycle, s_start_ready, m_job_done_valid,
                m_job_done_slot, m_job_done_status, m_ref_inc_valid, m_ref_inc_ctx,
                m_ref_dec_valid, m_ref_dec_ctx, m_load_begin_valid, m_load_begin_ctx,
                m_load_begin_form, m_load_end_valid, m_load_end_ctx, m_load_end_ok, m_mul_valid,
                m_mul_slot, m_mul_ctx, m_mul_nw, m_mul_dst, m_mul_srca, m_mul_srcb, m_mul_msel,
                m_mul_long, m_mul_op, m_mul_imm, m_mul_lane, m_mul_lctx, m_alu_valid,
                m_alu_slot, m_alu_ctx, m_alu_nw, m_alu_op, m_alu_dst, m_alu_srca, m_alu_srcb,
                m_alu_msel, m_alu_imm, m_aux_valid, m_aux_slot, m_aux_ctx, m_aux_nw, m_aux_op,
                m_aux_dst, m_aux_srca, m_aux_srcb, m_aux_msel, m_aux_imm);
    end
  endtask

  // Check the outputs defined after reset
  task check_reset_outputs;
    begin
      check_known("s_start_ready", !$isunknown(s_start_ready));
      check_low("m_job_done_valid", m_job_done_valid);
      check_low("m_ref_inc_valid", m_ref_inc_valid);
      check_low("m_ref_dec_valid", m_ref_dec_valid);
      check_low("m_load_begin_valid", m_load_begin_valid);
      check_low("m_load_end_valid", m_load_end_valid);
      check_low("m_mul_valid", m_mul_valid);
      check_low("m_alu_valid", m_alu_valid);
      check_low("m_aux_valid", |m_aux_valid);
    end
  endtask

  // Give contexts 0 to 11 curves of 256 and 160 bits over every a-class and leave the rest for loads
  task set_contexts;
    begin
      for (ctx = 0; ctx < CTXS; ctx = ctx + 1) begin
        ctx_refs[ctx] = 0;
        ctx_state[ctx*`ISK_CTX_ST_W+:`ISK_CTX_ST_W] = (ctx < 12) ? `ISK_CTX_VALID : `ISK_CTX_INVALID;
        ctx_nw_p[ctx*`ISK_NW_W+:`ISK_NW_W] = ctx[0] ? 3 : 4;
        ctx_nw_n[ctx*`ISK_NW_W+:`ISK_NW_W] = ctx[0] ? 3 : 4;
        ctx_bitlen_p[ctx*`ISK_BITLEN_W+:`ISK_BITLEN_W] = ctx[0] ? 160 : 256;
        ctx_bitlen_n[ctx*`ISK_BITLEN_W+:`ISK_BITLEN_W] = ctx[0] ? 161 : 256;
        ctx_aclass[ctx*`ISK_ACLASS_W+:`ISK_ACLASS_W] = ctx % 3;
        ctx_form[ctx*`ISK_FORM_W+:`ISK_FORM_W] = `ISK_FORM_WEIER;
      end
      ctx_eddsa = 0;
      ctx_busy = 0;
    end
  endtask

  // Drive reset and the transactions
  initial begin
    open_dump;
    seed = 32'h2b41_1d87;
    lane_next = 0;
    rotate = 0;
    slot_busy = 0;
    slot_modexp = 0;
    long_total = 0;
    long_refused = 0;
    modexp_started = 0;
    modexp_done = 0;
    modexp_ok = 0;
    for (unit = 0; unit < LONG_TARGETS; unit = unit + 1) begin
      long_count[unit] = 0;
      long_taken[unit] = 0;
    end
    for (unit = 0; unit < LONG_OPS; unit = unit + 1) long_op_taken[unit] = 0;
    mul_taken = 0;
    alu_taken = 0;
    mul_shown = 0;
    alu_shown = 0;
    jobs_started = 0;
    jobs_done = 0;
    kills = 0;
    for (port = 0; port < PORTS; port = port + 1) begin
      queue_head[port] = 0;
      queue_fill[port] = 0;
    end
    for (unit = 0; unit < AUX; unit = unit + 1) begin
      aux_taken[unit] = 0;
      aux_shown[unit] = 0;
    end
    for (port = 0; port < 32; port = port + 1) status_count[port] = 0;
    for (slot = 0; slot < `ISK_SLOTS; slot = slot + 1) slot_start[slot] = 0;
    done_slot_next = 0;
    done_status_next = 0;
    done_fmask_next = 0;
    done_fval_next = 0;
    done_idx_stream_next = 0;
    done_idx_next = 0;
    ev_slot_next = 0;
    ev_reg_next = 0;
    rst_n = 1'b0;
    s_start_valid = 0;
    s_start_slot = 0;
    s_start_ring = 0;
    s_start_opcode = 0;
    s_start_ctx = 0;
    s_start_key = 0;
    s_start_flags = 0;
    s_start_cofactor = 0;
    kill_valid = 0;
    kill_mask = 0;
    set_contexts;
    m_mul_ready = 0;
    long_ready = 0;
    m_alu_ready = 0;
    m_aux_ready = 0;
    s_ev_valid = 0;
    s_ev_we = 0;
    s_ev_slot = 0;
    s_ev_reg = 0;
    s_done_valid = 0;
    s_done_slot = 0;
    s_done_status = 0;
    s_done_fmask = 0;
    s_done_fval = 0;
    s_done_idx_we = 0;
    s_done_idx_stream = 0;
    s_done_idx = 0;
    $display("gate: isk_seq at %0d job slots from X through %0d reset cycles", SLOTS, RESET_CYCLES);

    for (cycle = 0; cycle < CYCLES; cycle = cycle + 1) begin
      @(posedge clk);
      #SAMPLE_DELAY;
      dump_outputs;
      if (cycle == RESET_CYCLES) begin
        $display("gate: checking outputs and reset registers after reset");
        check_reset_outputs;
        check_flops;
      end
      rst_n <= #DRIVE_LAG(cycle + 1 >= RESET_CYCLES);
      if (cycle >= RESET_CYCLES) begin
        take_issue;
        serve_units;
        set_long_ready;
        track_contexts;
        start_jobs;
        kill_jobs;
      end
      if (cycle % REPORT_CYCLES == 0) begin
        $display(
            "gate: cycle %0d, %0d jobs started, micro-ops taken MUL %0d (long %0d) ALU %0d AUX %0d %0d %0d %0d %0d",
            cycle, jobs_started, mul_taken, long_total, alu_taken, aux_taken[0], aux_taken[1],
            aux_taken[2], aux_taken[3], aux_taken[4]);
      end
    end
    report_traffic;
    finish_test;
  end

endmodule
