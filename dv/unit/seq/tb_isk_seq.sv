// Sequencer unit testbench
`include "isk_defs.vh"

module tb_isk_seq;
  import isk_seq_tb_pkg::*;

  localparam int SLOTS = 16;
  localparam int CTXS = 16;
  localparam int UNITS = `ISK_AUX_UNITS;
  localparam int PORTS = `ISK_DONE_PORTS;
`ifdef SEQ_FULL
  localparam bit FULL = 1;
`else
  localparam bit FULL = 0;
`endif

  // Clock and reset
  logic clk = 0;
  logic rst_n = 0;
  always #5 clk = ~clk;

  // Device ports
  logic s_start_valid = 0;
  wire s_start_ready;
  logic [3:0] s_start_slot = 0;
  logic [2:0] s_start_ring = 0;
  logic [7:0] s_start_opcode = 0;
  logic [3:0] s_start_ctx = 0;
  logic [4:0] s_start_key = 0;
  logic [7:0] s_start_flags = 0;
  logic [7:0] s_start_cofactor = 0;
  wire m_job_done_valid;
  wire [3:0] m_job_done_slot;
  wire [`ISK_STATUS_W-1:0] m_job_done_status;
  logic kill_valid = 0;
  logic [SLOTS-1:0] kill_mask = 0;
  logic [CTXS*2-1:0] ctx_state;
  logic [CTXS-1:0] ctx_busy;
  logic [CTXS*4-1:0] ctx_nw_p;
  logic [CTXS*4-1:0] ctx_nw_n;
  logic [CTXS*10-1:0] ctx_bitlen_p;
  logic [CTXS*10-1:0] ctx_bitlen_n;
  logic [CTXS*2-1:0] ctx_aclass;
  logic [CTXS*2-1:0] ctx_form;
  logic [CTXS-1:0] ctx_eddsa;
  wire m_ref_inc_valid;
  wire [3:0] m_ref_inc_ctx;
  wire m_ref_dec_valid;
  wire [3:0] m_ref_dec_ctx;
  wire m_load_begin_valid;
  wire [3:0] m_load_begin_ctx;
  wire [1:0] m_load_begin_form;
  wire m_load_end_valid;
  wire [3:0] m_load_end_ctx;
  wire m_load_end_ok;
  wire m_mul_valid;
  logic m_mul_ready = 0;
  wire [3:0] m_mul_slot;
  wire [3:0] m_mul_ctx;
  wire [3:0] m_mul_nw;
  wire [4:0] m_mul_dst;
  wire [4:0] m_mul_srca;
  wire [4:0] m_mul_srcb;
  wire m_mul_msel;
  wire m_alu_valid;
  logic m_alu_ready = 0;
  wire [3:0] m_alu_slot;
  wire [3:0] m_alu_ctx;
  wire [3:0] m_alu_nw;
  wire [5:0] m_alu_op;
  wire [4:0] m_alu_dst;
  wire [4:0] m_alu_srca;
  wire [4:0] m_alu_srcb;
  wire m_alu_msel;
  wire [23:0] m_alu_imm;
  wire [UNITS-1:0] m_aux_valid;
  logic [UNITS-1:0] m_aux_ready = 0;
  wire [3:0] m_aux_slot;
  wire [3:0] m_aux_ctx;
  wire [3:0] m_aux_nw;
  wire [5:0] m_aux_op;
  wire [4:0] m_aux_dst;
  wire [4:0] m_aux_srca;
  wire [4:0] m_aux_srcb;
  wire m_aux_msel;
  wire [23:0] m_aux_imm;
  logic [3:0] s_ev_valid = 0;
  logic [3:0] s_ev_we = 0;
  logic [15:0] s_ev_slot = 0;
  logic [19:0] s_ev_reg = 0;
  logic [PORTS-1:0] s_done_valid = 0;
  logic [PORTS*4-1:0] s_done_slot = 0;
  logic [PORTS*`ISK_STATUS_W-1:0] s_done_status = 0;
  logic [PORTS*8-1:0] s_done_fmask = 0;
  logic [PORTS*8-1:0] s_done_fval = 0;
  logic [PORTS-1:0] s_done_idx_we = 0;
  logic [PORTS-1:0] s_done_idx_stream = 0;
  logic [PORTS*4-1:0] s_done_idx = 0;

  // Long contexts: one micro-op at a time, the owner of each region and the values of each job
  localparam int TARGETS = 8;
  bit [TARGETS-1:0] long_ready = '1;
  wire m_mul_long;
  wire [5:0] m_mul_op;
  wire [7:0] m_mul_imm;
  wire [1:0] m_mul_lane;
  wire m_mul_lctx;
  bit lbusy[TARGETS];
  int region_owner[TARGETS];
  int job_target[SLOTS];
  int job_binds[SLOTS];
  bit [31:0] lvals[SLOTS][32];
  int long_checked = 0;
  int binds_whole = 0;
  int binds_half = 0;
  int bind_waits = 0;
  int short_while_long = 0;
  int long_busy_cycles = 0;

  isk_seq #(
      .FULL_BUILD(FULL)
  ) dut (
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

  // Results
  int passed = 0;
  int failed = 0;
  int cyc = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 40) $display("FAIL [%0d] %s", cyc, what);
    end
  endfunction

  // Statuses of jobs killed at a grant
  bit kill_strict = 0;
  int killed_aborted = 0;
  int killed_failed = 0;

  // Stub context store
  int ctx_st[CTXS];
  int ctx_ref[CTXS];
  int true_st[CTXS];
  int true_ref[CTXS];
  bit pend_inc_v, pend_dec_v, pend_begin_v, pend_end_v, pend_end_ok;
  int load_form_exp = 0;
  int load_begins = 0;
  int last_slot = 0;
  int pend_inc_c, pend_dec_c, pend_begin_c, pend_end_c;

  function automatic int nw_p_of(int c);
    return 3 + (c % 7);
  endfunction
  function automatic int nw_n_of(int c);
    return 3 + ((c + 2) % 7);
  endfunction

  always_comb begin
    for (int c = 0; c < CTXS; c++) begin
      ctx_state[c*2+:2] = 2'(ctx_st[c]);
      ctx_busy[c] = (ctx_ref[c] != 0);
      ctx_nw_p[c*4+:4] = 4'(nw_p_of(c));
      ctx_nw_n[c*4+:4] = 4'(nw_n_of(c));
      ctx_bitlen_p[c*10+:10] = 10'(nw_p_of(c) * 64 - 3);
      ctx_bitlen_n[c*10+:10] = 10'(nw_n_of(c) * 64 - 5);
      ctx_aclass[c*2+:2] = 2'(c % 3);
      ctx_form[c*2+:2] = (ctx_st[c] == `ISK_CTX_VALID) ? 2'(form_of(c)) : 2'd0;
      ctx_eddsa[c] = (ctx_st[c] == `ISK_CTX_VALID) && eddsa_of(c);
    end
  end

  // Context c has form c mod 3, and context 4 is an EdDSA context
  function automatic int form_of(int c);
    return c % 3;
  endfunction
  function automatic bit eddsa_of(int c);
    return c == 4;
  endfunction

  // Job bookkeeping
  bit active[SLOTS];
  bit accepted[SLOTS];
  bit aborted[SLOTS];
  bit is_load[SLOTS];
  bit is_long_job[SLOTS];
  int exp_status[SLOTS];
  int job_entry[SLOTS];
  int job_ctx[SLOTS];
  int outstanding[SLOTS];
  int kill_seen[SLOTS];
  int job_key[SLOTS];
  int job_form[SLOTS];
  int job_cofactor[SLOTS];
  bit secret_exp[SLOTS];
  int scrub_seen[SLOTS];
  int scrubs_after_end = 0;
  int scrubs_after_kill = 0;
  int key_imm_checked = 0;
  int sel_checked = 0;
  int pre_imm_checked = 0;
  iss_result_t expect_res[SLOTS];
  bit [31:0] regs[SLOTS][32];
  bit [31:0] stores[SLOTS][int];
  int digit_k[SLOTS][2];
  int tb_pw[SLOTS][32];
  int tb_rc[SLOTS][32];
  int starts = 0;
  int dones = 0;
  int done_checked = 0;

  // Unit model. A long operand is read and written one register per cycle, lowest first.
  typedef struct {
    int slot, op, sub, dst, a, b, imm, ctx, port, lane, target;
    bit wr, rda, rdb, long_a, long_w, partial;
    bit read_a, read_b, wrote;
    bit [31:0] left_a, left_w;
    bit [31:0] va, vb;
    int t_a, t_b, t_w, t_done;
  } op_rec_t;
  op_rec_t ops[$];
  int lane_next = 0;

  // Stimulus controls
  int ready_pct = 70;
  int hold_pct = 15;
  int max_delay = 6;
  bit fast_units = 0;

  // Draw from a fixed sequence while a scenario is replayed, so that each replay meets the same
  // units up to its kill
  bit det_mode = 0;
  int unsigned det_state = 1;

  function automatic int unsigned rnd();
    if (!det_mode) return $urandom;
    det_state ^= det_state << 13;
    det_state ^= det_state >> 17;
    det_state ^= det_state << 5;
    return det_state;
  endfunction

  // Program order of jobs whose programs run straight to their END
  typedef struct {
    int op, dst, a, b, imm, port;
    bit wr, rda, rdb;
    int t_present, t_accept;
  } prog_rec_t;
  prog_rec_t plist[SLOTS][$];
  bit track[SLOTS];
  int head[SLOTS];
  int port_rec_slot[3] = '{-1, -1, -1};
  int port_rec_idx[3] = '{0, 0, 0};
  int order_checked = 0;
  int job_uops[SLOTS];
  bit checked_ok[SLOTS];

  // Issues of one job on two ports
  int last_present[SLOTS][3];
  int prev_present[SLOTS][3];
  int same_cycle_pairs = 0;
  int next_cycle_pairs = 0;

  // Waits of ready jobs on a port
  localparam int FAIR_LIMIT = 16;
  bit fair_on = 0;
  bit ready_prev[SLOTS][3];
  int fair_wait[SLOTS][3];
  int fair_max[3] = '{0, 0, 0};
  int fair_issues[3] = '{0, 0, 0};

  // Unit that turns busy when a micro-op is presented to it
  int busy_unit = -1;
  bit busy_pending = 0;
  int busy_hold = 0;
  int busy_after = 0;
  int busy_held = 0;
  int busy_taken = 0;
  int other_aux_total = 0;
  int other_aux_in_hold = 0;
  int other_aux_in_busy = 0;

  // Presentation log of a replayed scenario
  typedef struct {int t, port, slot;} pres_t;
  pres_t pres_log[$];
  bit log_on = 0;
  int log_base = 0;

  function automatic int lowest(bit [31:0] m);
    for (int r = 0; r < 32; r++) if (m[r]) return r;
    return 0;
  endfunction

  // Keep a long context busy for a while on products, so short work has to flow beside it
  function automatic int long_time(op_rec_t r);
    if (r.op == LMUL || r.op == LDBL || r.op == LRMOD) return 10 + int'(rnd() % 30);
    return 0;
  endfunction

  // Drive events and completions for this cycle
  task automatic step_units();
    bit [3:0] bank_used;
    bit [PORTS-1:0] port_used;
    bank_used = 0;
    port_used = 0;
    s_ev_valid = 0;
    s_ev_we = 0;
    s_done_valid = 0;
    s_done_idx_we = 0;
    s_done_fmask = 0;
    s_done_fval = 0;
    s_done_status = 0;
    for (int i = 0; i < ops.size(); i++) begin
      int bk;
      int r;
      // Writes first
      if (ops[i].wr && !ops[i].wrote && ops[i].read_a && ops[i].read_b && cyc >= ops[i].t_w &&
          !(ops[i].op == LOAD && ops[i].imm == LOAD_FAULT)) begin
        r  = lowest(ops[i].left_w);
        bk = (r + ops[i].slot) % 4;
        if (!bank_used[bk]) begin
          bit [31:0] value;
          bank_used[bk] = 1;
          s_ev_valid[bk] = 1;
          s_ev_we[bk] = 1;
          s_ev_slot[bk*4+:4] = 4'(ops[i].slot);
          s_ev_reg[bk*5+:5] = 5'(r);
          if (ops[i].op == LMVO) value = lvals[ops[i].slot][ops[i].a];
          else
            value = op_value(ops[i].op, ops[i].slot, ops[i].ctx, ops[i].va, ops[i].vb, ops[i].imm);
          regs[ops[i].slot][r] = ops[i].long_w ? long_word(value, r & 7) : value;
          tb_event(ops[i].slot, r, 1);
          ops[i].left_w[r] = 0;
          if (ops[i].left_w == 0) begin
            ops[i].wrote  = 1;
            ops[i].t_done = cyc + ((rnd() % 3 == 0) ? int'(rnd() % 3) : 0);
          end
        end
      end
    end
    for (int i = 0; i < ops.size(); i++) begin
      int bk;
      int r;
      if (!ops[i].read_a && cyc >= ops[i].t_a) begin
        r  = lowest(ops[i].left_a);
        bk = (r + ops[i].slot) % 4;
        if (!bank_used[bk]) begin
          bank_used[bk] = 1;
          s_ev_valid[bk] = 1;
          s_ev_we[bk] = 0;
          s_ev_slot[bk*4+:4] = 4'(ops[i].slot);
          s_ev_reg[bk*5+:5] = 5'(r);
          ops[i].va = ops[i].long_a ? ops[i].va * 32'd31 + regs[ops[i].slot][r] :
              regs[ops[i].slot][r];
          if (!ops[i].partial) tb_event(ops[i].slot, r, 0);
          ops[i].left_a[r] = 0;
          if (ops[i].left_a == 0) begin
            if (ops[i].rdb && ops[i].b == ops[i].a && !ops[i].long_a) ops[i].vb = ops[i].va;
            ops[i].read_a = 1;
            if (ops[i].read_b) ops[i].t_w = cyc + 1 + int'(rnd() % max_delay) + long_time(ops[i]);
          end
        end
      end
      if (!ops[i].read_b && cyc >= ops[i].t_b) begin
        bk = (ops[i].b + ops[i].slot) % 4;
        if (!bank_used[bk]) begin
          bank_used[bk] = 1;
          s_ev_valid[bk] = 1;
          s_ev_we[bk] = 0;
          s_ev_slot[bk*4+:4] = 4'(ops[i].slot);
          s_ev_reg[bk*5+:5] = 5'(ops[i].b);
          ops[i].vb = regs[ops[i].slot][ops[i].b];
          tb_event(ops[i].slot, ops[i].b, 0);
          ops[i].read_b = 1;
          if (ops[i].read_a) ops[i].t_w = cyc + 1 + int'(rnd() % max_delay) + long_time(ops[i]);
        end
      end
      if (ops[i].read_a && ops[i].read_b && ops[i].op == STORE && ops[i].t_done < 0) begin
        stores[ops[i].slot][ops[i].imm&15] = ops[i].va;
        ops[i].t_done = cyc + int'(rnd() % max_delay);
      end
      if (ops[i].read_a && ops[i].read_b && !ops[i].wr && ops[i].t_done < 0) begin
        ops[i].t_done = ops[i].t_w;
      end
      if (ops[i].read_a && ops[i].read_b && ops[i].op == LOAD && ops[i].imm == LOAD_FAULT &&
          ops[i].t_done < 0) begin
        ops[i].t_done = ops[i].t_w;
      end
    end

    // Completions, one per port
    for (int i = 0; i < ops.size(); i++) begin
      int p;
      p = ops[i].port;
      if (ops[i].t_done >= 0 && cyc >= ops[i].t_done && !port_used[p]) begin
        bit [7:0] fm, fv;
        port_used[p] = 1;
        s_done_valid[p] = 1;
        s_done_slot[p*4+:4] = 4'(ops[i].slot);
        alu_flags(ops[i].op, ops[i].va, ops[i].vb, fm, fv);
        if (ops[i].op == LOAD && ops[i].imm == LOAD_FAULT)
          s_done_status[p*`ISK_STATUS_W+:`ISK_STATUS_W] = `ISK_ST_BUS_ERROR;
        if (ops[i].op == SCAL && ops[i].sub == 4) begin
          bit [3:0] ix;
          int s;
          s = (ops[i].imm >> 4) & 1;
          next_digit(ops[i].slot, s, digit_k[ops[i].slot][s], ix, fv);
          digit_k[ops[i].slot][s]++;
          fm = DIGIT_FMASK;
          s_done_idx_we[p] = 1;
          s_done_idx_stream[p] = s[0];
          s_done_idx[p*4+:4] = ix;
        end
        if (ops[i].op == SCAL && (ops[i].sub == 2 || ops[i].sub == 3 || ops[i].sub == 5 ||
                                  ops[i].sub == SC_LWIN)) begin
          digit_k[ops[i].slot][(ops[i].imm>>4)&1] = 0;
        end
        if ((ops[i].op == SCAL && ops[i].sub == SC_LWIN) ||
            (ops[i].op == PRE && ops[i].sub == PR_LCHK)) begin
          aux_long_flags(ops[i].op, ops[i].va, fm, fv);
        end

        // Apply a long micro-op when its long context completes it
        if (is_long_op(ops[i].op)) begin
          bit lwr;
          bit [31:0] value;
          long_exec(ops[i].op, ops[i].imm, lvals[ops[i].slot][ops[i].a],
                    lvals[ops[i].slot][ops[i].b], ops[i].va, lwr, value, fm, fv);
          if (lwr) lvals[ops[i].slot][ops[i].dst] = value;
          lbusy[ops[i].target] = 0;
          // Clear the registers an LMVO left unwritten, as the sequencer does at its done
          if (ops[i].op == LMVO) begin
            for (int r = ops[i].dst & 24; r < (ops[i].dst & 24) + 8; r++)
            if (r - (ops[i].dst & 24) >= mvo_regs(lvals[ops[i].slot][ops[i].a]))
              tb_event(ops[i].slot, r, 1);
          end
        end
        s_done_fmask[p*8+:8] = fm;
        s_done_fval[p*8+:8]  = fv;
        outstanding[ops[i].slot]--;
        ops.delete(i);
        i--;
      end
    end
  endtask

  // Apply an operand memory event to the reference scoreboard a cycle late
  typedef struct {
    int slot, r;
    bit we;
  } ev_rec_t;
  ev_rec_t ev_late[$];
  ev_rec_t ev_now [$];
  function automatic void tb_event(int slot, int r, bit we);
    ev_rec_t e;
    e.slot = slot;
    e.r = r;
    e.we = we;
    ev_now.push_back(e);
  endfunction

  // Accept a micro-op from an issue port
  function automatic void accept_op(int port, int slot, int op, int dst, int a, int b, int imm,
                                    int ctx);
    op_rec_t r;
    int hold;
    r.slot = slot;
    r.op = op;
    r.sub = imm & 15;
    r.dst = dst;
    r.a = a;
    r.b = b;
    r.imm = imm;
    r.ctx = ctx;
    uses(op, imm, r.wr, r.rda, r.rdb);
    r.long_a  = long_source(op, imm);
    r.long_w  = long_dest(op, imm);
    r.left_a  = r.rda ? (r.long_a ? (32'hff << (a & 24)) : (32'd1 << a)) : 0;
    r.left_w  = r.wr ? (r.long_w ? (32'hff << (dst & 24)) : (32'd1 << dst)) : 0;
    // Read two registers of the exponent for SCAL LWIN, and write ceil(N/8) registers for LMVO
    r.partial = op == SCAL && r.sub == SC_LWIN;
    if (r.partial) r.left_a = 32'd3 << ((a & 24) + int'(rnd() % 7));
    if (op == LMVO) r.left_w = ((32'd1 << mvo_regs(lvals[slot][a])) - 1) << (dst & 24);
    r.target = -1;
    if (port < -1) begin
      r.target = -2 - port;
      r.port   = r.target / 2;
    end else if (port < 0) begin
      r.port = lane_next;
      lane_next = (lane_next + 1) % 4;
    end else begin
      r.port = port;
    end
    hold = (rnd() % 100 < hold_pct) ? 20 + int'(rnd() % 20) : 0;
    r.read_a = !r.rda;
    r.read_b = !r.rdb || (r.b == r.a && r.rda && !r.long_a);
    r.t_a = cyc + 1 + (fast_units ? 0 : int'(rnd() % max_delay)) + hold;
    r.t_b = cyc + 1 + (fast_units ? 0 : int'(rnd() % max_delay)) + hold;
    r.t_w = cyc + 1 + (fast_units ? 0 : int'(rnd() % max_delay));
    if (!r.rda && !r.rdb) r.t_w += long_time(r);
    r.t_done = -1;
    r.wrote = 0;
    r.va = 0;
    r.vb = 0;
    if (r.read_a && r.read_b) begin
      if (!r.wr) r.t_done = r.t_w;
      if (op == LOAD && imm == LOAD_FAULT) r.t_done = r.t_w;
    end
    ops.push_back(r);
  endfunction

  // Check a long micro-op against the job's program order and its binding
  function automatic void check_long(int slot, int op, int dst, int a, int b, int imm);
    uop_t w;
    int   t;
    t = 2 * m_mul_lane + m_mul_lctx;
    check(expect_res[slot].longs.size() > 0, $sformatf(
          "slot %0d long micro-op beyond its program", slot));
    if (expect_res[slot].longs.size() == 0) return;
    w = expect_res[slot].longs.pop_front();
    check(
        w[47:42] == 6'(op) && w[41:37] == 5'(dst) && w[36:32] == 5'(a) && w[31:27] == 5'(b) &&
          w[7:0] == 8'(imm),
        $sformatf("slot %0d long micro-op %0h %0d %0d %0d out of program order", slot, op, dst, a, b
        ));
    if (op == LBIND) begin
      bit whole;
      whole = (imm & LI_WHOLE) != 0;
      check(job_binds[slot] == 0, $sformatf("slot %0d binds twice", slot));
      check(!whole || m_mul_lctx == 0, "whole store bound through long context 1");
      check(region_owner[t] < 0 && (!whole || region_owner[t^1] < 0), $sformatf(
            "slot %0d bound to a region of slot %0d", slot, region_owner[t]));
      region_owner[t] = slot;
      if (whole) region_owner[t^1] = slot;
      if (whole) binds_whole++;
      else binds_half++;
      job_target[slot] = t;
      job_binds[slot]++;
    end
    check(job_target[slot] == t, $sformatf(
          "slot %0d long micro-op to long context %0d, bound %0d", slot, t, job_target[slot]));
    long_checked++;
  endfunction

  // Check a newly visible micro-op against the reference scoreboard
  function automatic void check_issue(string port, int slot, int op, int dst, int a, int b, int imm,
                                      int queued_since, int nw_seen);
    bit [31:0] wm, rm;
    check(active[slot] && accepted[slot], $sformatf("%s issue from idle slot %0d", port, slot));
    check(scrub_seen[slot] == 0, $sformatf("%s issue from slot %0d after its SCRUB", port, slot));
    if (op == SCRUB) begin
      check(FULL && secret_exp[slot], $sformatf("SCRUB of slot %0d without secrets", slot));
      check(outstanding[slot] == 0, $sformatf(
            "SCRUB of slot %0d with %0d micro-ops in flight", slot, outstanding[slot]));
      scrub_seen[slot]++;
      if (kill_seen[slot] >= 0) scrubs_after_kill++;
      else scrubs_after_end++;
      outstanding[slot]++;
      return;
    end
    // Allow the micro-op that waited behind a stalled one in the port's skid entry
    check(kill_seen[slot] < 0 || cyc <= kill_seen[slot] + 2 || queued_since <= kill_seen[slot] + 1,
          $sformatf("%s issue from killed slot %0d", port, slot));
    if (op == KLD || op == KST) begin
      check(imm[4:0] == 5'(job_key[slot]), $sformatf(
            "%s key slot %0d in the immediate, expected %0d", port, imm[4:0], job_key[slot]));
      key_imm_checked++;
    end
    if (op == SEL) begin
      check(imm[10:9] == 0, "SEL condition resolved before issue");
      sel_checked++;
    end
    if (op == PRE) begin
      check(imm[5:4] == 2'(job_form[slot]) && imm[15:8] == 8'(job_cofactor[slot]), $sformatf(
            "%s PRE of slot %0d form %0d cofactor %0d, expected %0d and %0d",
            port,
            slot,
            imm[5:4],
            imm[15:8],
            job_form[slot],
            job_cofactor[slot]
            ));
      pre_imm_checked++;
    end
    if (op == KLD || op == KST || op == RND || (op == SCAL && (imm & 15) == 5) ||
        (FULL && op == LOAD && (imm & LD_ELEN) != 0))
      secret_exp[slot] = 1;
    if (is_long_job[slot]) check(nw_seen == 9, $sformatf("%s nw %0d of a MODEXP", port, nw_seen));
    reg_masks(op, imm, dst, a, b, wm, rm);
    for (int r = 0; r < 32; r++) begin
      if (wm[r])
        check(tb_pw[slot][r] == 0 && tb_rc[slot][r] == 0, $sformatf(
              "%s slot %0d writes r%0d with pending write %0d reads %0d",
              port,
              slot,
              r,
              tb_pw[slot][r],
              tb_rc[slot][r]
              ));
      if (rm[r])
        check(tb_pw[slot][r] == 0, $sformatf(
              "%s slot %0d reads r%0d before its write", port, slot, r));
    end
    for (int r = 0; r < 32; r++) begin
      if (wm[r]) tb_pw[slot][r]++;
      if (rm[r] && !(op == SCAL && (imm & 15) == SC_LWIN)) tb_rc[slot][r]++;
    end
    if (is_long_op(op)) check_long(slot, op, dst, a, b, imm);
    outstanding[slot]++;
    job_uops[slot]++;
  endfunction

  function automatic int port_of(int op);
    if (op == MMUL) return 0;
    if (op >= MADD && op <= CMPM) return 1;
    return 2;
  endfunction

  function automatic bit depends(prog_rec_t older, prog_rec_t younger);
    if (older.wr && ((younger.rda && younger.a == older.dst) ||
                     (younger.rdb && younger.b == older.dst) ||
                     (younger.wr && younger.dst == older.dst)))
      return 1;
    if (younger.wr && ((older.rda && older.a == younger.dst) ||
                       (older.rdb && older.b == younger.dst)))
      return 1;
    return 0;
  endfunction

  function automatic bit same_uop(prog_rec_t r, int op, int dst, int a, int b, int imm);
    return r.op == op && r.imm == imm && (!r.wr || r.dst == dst) && (!r.rda || r.a == a) &&
        (!r.rdb || r.b == b);
  endfunction

  // Load the program of a job that runs straight to its END
  function automatic void track_program(int slot, int entry);
    plist[slot].delete();
    head[slot] = 0;
    for (int pc = entry; pc < entry + 1000; pc++) begin
      uop_t w;
      prog_rec_t r;
      w = prog_word(pc);
      if (w[47:42] == END) break;
      r.op  = w[47:42];
      r.dst = w[41:37];
      r.a   = w[36:32];
      r.b   = w[31:27];
      r.imm = w[23:0];
      if (r.op == PRE) r.imm = pre_place(r.imm, job_form[slot], job_cofactor[slot]);
      uses(r.op, r.imm & 15, r.wr, r.rda, r.rdb);
      r.port = port_of(r.op);
      r.t_present = -1;
      r.t_accept = -1;
      plist[slot].push_back(r);
    end
  endfunction

  // Match a presented micro-op to its program entry and check it against the older ones
  function automatic void track_present(int port, int slot, int op, int dst, int a, int b, int imm);
    int k;
    k = -1;
    for (int i = head[slot]; i < plist[slot].size(); i++) begin
      if (plist[slot][i].t_present < 0 && same_uop(plist[slot][i], op, dst, a, b, imm)) begin
        k = i;
        break;
      end
    end
    check(k >= 0, $sformatf(
          "slot %0d op %0h r%0d has no unissued entry in its program", slot, op, dst));
    if (k < 0) return;
    check(plist[slot][k].port == port, $sformatf("slot %0d micro-op %0d on port %0d", slot, k, port
          ));
    for (int i = 0; i < k; i++) begin
      if (!depends(plist[slot][i], plist[slot][k])) continue;
      check(plist[slot][i].t_present >= 0, $sformatf(
            "slot %0d micro-op %0d issued ahead of micro-op %0d it depends on", slot, k, i));
      check(
          plist[slot][i].t_accept >= 0 && plist[slot][i].t_accept < cyc, $sformatf(
          "slot %0d micro-op %0d issued before micro-op %0d it depends on left its port", slot, k, i
          ));
    end
    plist[slot][k].t_present = cyc;
    order_checked++;
    while (head[slot] < plist[slot].size() && plist[slot][head[slot]].t_present >= 0) head[slot]++;
    port_rec_slot[port] = slot;
    port_rec_idx[port]  = k;
  endfunction

  // Count the other jobs' issues that a ready job waits behind. An issue counts against a job only
  // when the job was ready in the cycle before, in which a port with room grants.
  function automatic void fair_note(int port, int slot);
    if (!fair_on) return;
    fair_issues[port]++;
    for (int s = 0; s < SLOTS; s++) begin
      if (s == slot) begin
        fair_wait[s][port] = 0;
      end else if (ready_prev[s][port]) begin
        fair_wait[s][port]++;
        if (fair_wait[s][port] > fair_max[port]) fair_max[port] = fair_wait[s][port];
        check(fair_wait[s][port] < FAIR_LIMIT, $sformatf(
              "slot %0d waits behind %0d issues of other jobs on port %0d",
              s,
              fair_wait[s][port],
              port
              ));
      end
    end
  endfunction

  // Decide whether a job holds a micro-op for a port that may issue now
  function automatic bit ready_for(int s, int port);
    int n;
    if (!track[s] || !active[s] || !accepted[s] || kill_seen[s] >= 0) return 0;
    // Start counting at the job's first issue, since the cycles a new job takes to fill its window
    // are not specified
    if (job_uops[s] == 0) return 0;
    n = 0;
    for (int i = head[s]; i < plist[s].size() && n < 4; i++) begin
      prog_rec_t r;
      bit free;
      r = plist[s][i];
      n++;
      if (r.t_present >= 0 || r.port != port) continue;
      free = (!r.rda || (tb_pw[s][r.a] == 0 && tb_rc[s][r.a] < 3)) &&
          (!r.rdb || (tb_pw[s][r.b] == 0 && tb_rc[s][r.b] < 3)) &&
          (!r.wr || (tb_pw[s][r.dst] == 0 && tb_rc[s][r.dst] == 0));
      for (int j = head[s]; j < i; j++) begin
        if (plist[s][j].t_present < 0 && depends(plist[s][j], r)) free = 0;
      end
      if (free) return 1;
    end
    return 0;
  endfunction

  function automatic void update_ready();
    if (!fair_on) return;
    for (int s = 0; s < SLOTS; s++) begin
      for (int p = 0; p < 3; p++) ready_prev[s][p] = ready_for(s, p);
    end
  endfunction

  // Record a newly presented micro-op
  function automatic void note_present(int port, int slot, int op, int dst, int a, int b, int imm);
    if (log_on) pres_log.push_back('{cyc - log_base, port, slot});
    fair_note(port, slot);
    port_rec_slot[port] = -1;
    if (op == SCRUB) return;
    for (int q = 0; q < 3; q++) begin
      if (q == port) continue;
      if (last_present[slot][q] == cyc) same_cycle_pairs++;
      if (last_present[slot][q] == cyc - 1 ||
          (last_present[slot][q] == cyc && prev_present[slot][q] == cyc - 1))
        next_cycle_pairs++;
    end
    prev_present[slot][port] = last_present[slot][port];
    last_present[slot][port] = cyc;
    if (track[slot]) track_present(port, slot, op, dst, a, b, imm);
  endfunction

  // Port monitors
  bit mul_prev_fire = 1, alu_prev_fire = 1, aux_prev_fire = 1;
  bit mul_prev_valid = 0, alu_prev_valid = 0, aux_prev_valid = 0;
  int mul_present = 0, alu_present = 0, aux_present = 0;
  int issue_count = 0;
  int first_issue = -1;
  int last_issue = -1;
  bit mul_new = 0, alu_new = 0, aux_new = 0;
  logic [127:0] mul_held, alu_held, aux_held;

  function automatic logic [127:0] mul_payload();
    return 128'({
      m_mul_slot,
      m_mul_ctx,
      m_mul_nw,
      m_mul_dst,
      m_mul_srca,
      m_mul_srcb,
      m_mul_msel,
      m_mul_long,
      m_mul_op,
      m_mul_imm,
      m_mul_lane,
      m_mul_lctx
    });
  endfunction

  function automatic logic [127:0] alu_payload();
    return 128'({
      m_alu_slot,
      m_alu_ctx,
      m_alu_nw,
      m_alu_op,
      m_alu_dst,
      m_alu_srca,
      m_alu_srcb,
      m_alu_msel,
      m_alu_imm
    });
  endfunction

  function automatic logic [127:0] aux_payload();
    return 128'({
      m_aux_valid,
      m_aux_slot,
      m_aux_ctx,
      m_aux_nw,
      m_aux_op,
      m_aux_dst,
      m_aux_srca,
      m_aux_srcb,
      m_aux_msel,
      m_aux_imm
    });
  endfunction

  task automatic monitor_ports();
    int queued_since;
    mul_new = m_mul_valid && (!mul_prev_valid || mul_prev_fire);
    alu_new = m_alu_valid && (!alu_prev_valid || alu_prev_fire);
    aux_new = |m_aux_valid && (!aux_prev_valid || aux_prev_fire);

    // Check that a micro-op its unit holds off stays on the port unchanged
    if (mul_prev_valid && !mul_prev_fire)
      check(m_mul_valid && mul_payload() == mul_held, "MUL micro-op kept while held off");
    if (alu_prev_valid && !alu_prev_fire)
      check(m_alu_valid && alu_payload() == alu_held, "ALU micro-op kept while held off");
    if (aux_prev_valid && !aux_prev_fire)
      check(|m_aux_valid && aux_payload() == aux_held, "AUX micro-op kept while held off");

    if (mul_new) begin
      int op, imm;
      op = m_mul_long ? int'(m_mul_op) : MMUL;
      imm = m_mul_long ? int'(m_mul_imm) : 0;
      queued_since = (mul_prev_valid && cyc - mul_present >= 2) ? mul_present : cyc;
      check_issue("MUL", m_mul_slot, op, m_mul_dst, m_mul_srca, m_mul_srcb, imm, queued_since,
                  m_mul_nw);
      if (!is_long_job[m_mul_slot])
        check(m_mul_nw == 4'(m_mul_msel ? nw_n_of(job_ctx[m_mul_slot]) : nw_p_of(job_ctx[m_mul_slot]
              )), "MUL nw of the job's context");
      if (!m_mul_long) begin
        for (int t = 0; t < TARGETS; t++) if (lbusy[t]) short_while_long++;
      end
      mul_present = cyc;
      mul_held = mul_payload();
      note_issue();
      note_present(0, m_mul_slot, op, m_mul_dst, m_mul_srca, m_mul_srcb, imm);
    end
    if (alu_new) begin
      queued_since = (alu_prev_valid && cyc - alu_present >= 2) ? alu_present : cyc;
      check_issue("ALU", m_alu_slot, m_alu_op, m_alu_dst, m_alu_srca, m_alu_srcb, m_alu_imm,
                  queued_since, m_alu_nw);
      alu_present = cyc;
      alu_held = alu_payload();
      note_issue();
      note_present(1, m_alu_slot, m_alu_op, m_alu_dst, m_alu_srca, m_alu_srcb, m_alu_imm);
    end
    if (aux_new) begin
      queued_since = (aux_prev_valid && cyc - aux_present >= 2) ? aux_present : cyc;
      check_issue("AUX", m_aux_slot, m_aux_op, m_aux_dst, m_aux_srca, m_aux_srcb, m_aux_imm,
                  queued_since, m_aux_nw);
      check($onehot(m_aux_valid), "AUX valid one-hot");
      aux_present = cyc;
      aux_held = aux_payload();
      note_issue();
      note_present(2, m_aux_slot, m_aux_op, m_aux_dst, m_aux_srca, m_aux_srcb, m_aux_imm);
    end
  endtask

  function automatic void note_issue();
    issue_count++;
    if (first_issue < 0) first_issue = cyc;
    last_issue = cyc;
  endfunction

  // Note the cycle in which a tracked micro-op leaves its port
  function automatic void note_accept(int port);
    if (port_rec_slot[port] >= 0) plist[port_rec_slot[port]][port_rec_idx[port]].t_accept = cyc;
    port_rec_slot[port] = -1;
  endfunction

  task automatic drive_ready_and_accept();
    if (m_mul_valid && m_mul_ready) note_accept(0);
    if (m_alu_valid && m_alu_ready) note_accept(1);
    if (|(m_aux_valid & m_aux_ready)) note_accept(2);

    // Count the other AUX units' micro-ops while the busy unit holds off
    if (busy_unit >= 0 && busy_unit < UNITS && |(m_aux_valid & m_aux_ready) &&
        !m_aux_valid[busy_unit]) begin
      other_aux_total++;
      if (busy_pending) other_aux_in_hold++;
      else if (!m_aux_ready[busy_unit]) other_aux_in_busy++;
    end

    // Accept transfers at the coming edge
    if (m_mul_valid && m_mul_ready && m_mul_long) begin
      int t;
      t = 2 * m_mul_lane + m_mul_lctx;
      check(!lbusy[t], $sformatf("long context %0d takes a second micro-op", t));
      lbusy[t] = 1;
      accept_op(-2 - t, m_mul_slot, m_mul_op, m_mul_dst, m_mul_srca, m_mul_srcb, m_mul_imm,
                m_mul_ctx);
    end else if (m_mul_valid && m_mul_ready) begin
      accept_op(-1, m_mul_slot, MMUL, m_mul_dst, m_mul_srca, m_mul_srcb, 0, m_mul_ctx);
    end
    if (m_alu_valid && m_alu_ready)
      accept_op(4, m_alu_slot, m_alu_op, m_alu_dst, m_alu_srca, m_alu_srcb, m_alu_imm, m_alu_ctx);
    if (|(m_aux_valid & m_aux_ready)) begin
      int p;
      p = m_aux_valid[`ISK_AUX_DMA] ? 5 : m_aux_valid[`ISK_AUX_CTX] ? 6 :
          m_aux_valid[`ISK_AUX_PRE] ? 7 : m_aux_valid[`ISK_AUX_KEY] ? 9 : 8;
      accept_op(p, m_aux_slot, m_aux_op, m_aux_dst, m_aux_srca, m_aux_srcb, m_aux_imm, m_aux_ctx);
    end
    mul_prev_fire  = m_mul_valid && m_mul_ready;
    alu_prev_fire  = m_alu_valid && m_alu_ready;
    aux_prev_fire  = |(m_aux_valid & m_aux_ready);
    mul_prev_valid = m_mul_valid;
    alu_prev_valid = m_alu_valid;
    aux_prev_valid = |m_aux_valid;
  endtask

  task automatic randomize_ready();
    for (int t = 0; t < TARGETS; t++) begin
      long_ready[t] = !lbusy[t];
      if (lbusy[t]) long_busy_cycles++;
    end
    m_mul_ready = (rnd() % 100) < ready_pct;
    m_alu_ready = (rnd() % 100) < ready_pct;
    for (int u = 0; u < UNITS; u++) m_aux_ready[u] = (rnd() % 100) < ready_pct;
    if (busy_unit >= 0) apply_busy();
    // Take a long micro-op exactly when its long context is ready
    if (m_mul_valid && m_mul_long) m_mul_ready = long_ready[2*m_mul_lane+m_mul_lctx];
  endtask

  function automatic void set_busy_ready(bit r);
    if (busy_unit < UNITS) m_aux_ready[busy_unit] = r;
    else if (busy_unit == UNITS) m_mul_ready = r;
    else m_alu_ready = r;
  endfunction

  // Drop the unit's ready in the cycle a micro-op reaches it, then take it after 1 to 20 cycles
  task automatic apply_busy();
    bit rise;
    if (busy_unit < UNITS) rise = aux_new && m_aux_valid[busy_unit];
    else if (busy_unit == UNITS) rise = mul_new;
    else rise = alu_new;
    if (rise) begin
      check(!busy_pending, "busy unit presented a second micro-op");
      busy_pending = 1;
      busy_hold = 1 + int'(rnd() % 20);
      busy_held++;
    end
    if (busy_pending) begin
      if (busy_hold > 0) begin
        set_busy_ready(0);
        busy_hold--;
      end else begin
        set_busy_ready(1);
        busy_pending = 0;
        busy_taken++;
        // Stay busy after taking it, as an AUX unit does while it works
        if (busy_unit < UNITS) busy_after = int'(rnd() % 21);
      end
    end else if (busy_after > 0) begin
      set_busy_ready(0);
      busy_after--;
    end
  endtask

  // Apply context updates seen last cycle
  task automatic step_ctx();
    if (pend_inc_v) ctx_ref[pend_inc_c]++;
    if (pend_dec_v) ctx_ref[pend_dec_c]--;
    if (pend_begin_v) ctx_st[pend_begin_c] = `ISK_CTX_LOADING;
    if (pend_end_v) ctx_st[pend_end_c] = pend_end_ok ? `ISK_CTX_VALID : `ISK_CTX_INVALID;
    pend_inc_v   = m_ref_inc_valid;
    pend_inc_c   = m_ref_inc_ctx;
    pend_dec_v   = m_ref_dec_valid;
    pend_dec_c   = m_ref_dec_ctx;
    pend_begin_v = m_load_begin_valid;
    pend_begin_c = m_load_begin_ctx;
    if (m_load_begin_valid) begin
      check(m_load_begin_form == load_form_exp, $sformatf(
            "load_begin form %0d expected %0d", m_load_begin_form, load_form_exp));
      load_begins++;
    end
    pend_end_v  = m_load_end_valid;
    pend_end_c  = m_load_end_ctx;
    pend_end_ok = m_load_end_ok;
  endtask

  // Check a finished job
  task automatic monitor_done();
    int s;
    if (!m_job_done_valid) return;
    s = m_job_done_slot;
    dones++;
    check(active[s], $sformatf("done for idle slot %0d", s));
    check(outstanding[s] == 0, $sformatf(
          "slot %0d done with %0d micro-ops in flight", s, outstanding[s]));
    check(m_ref_dec_valid == (accepted[s] && !is_long_job[s]), $sformatf(
          "slot %0d ref_dec %0b", s, m_ref_dec_valid));
    check(job_binds[s] <= 1, $sformatf("slot %0d bound %0d times", s, job_binds[s]));
    for (int t = 0; t < TARGETS; t++) if (region_owner[t] == s) region_owner[t] = -1;
    if (is_long_job[s] && accepted[s] && !aborted[s])
      check(expect_res[s].longs.size() == 0, $sformatf(
            "slot %0d done with %0d long micro-ops not issued", s, expect_res[s].longs.size()));
    check(scrub_seen[s] == int'(secret_exp[s]), $sformatf(
          "slot %0d done after %0d SCRUBs, secrets %0b", s, scrub_seen[s], secret_exp[s]));
    if (accepted[s] && !is_long_job[s]) check(m_ref_dec_ctx == 4'(job_ctx[s]), "ref_dec context");
    check(m_load_end_valid == (accepted[s] && is_load[s]), $sformatf("slot %0d load_end", s));
    // Require a job killed while it ran to end ABORTED or with its own earlier failure
    if (kill_strict && aborted[s]) begin
      if (m_job_done_status == `ISK_ST_ABORTED) killed_aborted++;
      else if (m_job_done_status != `ISK_ST_OK) killed_failed++;
      check(m_job_done_status != `ISK_ST_OK, $sformatf("slot %0d killed while running ends OK", s));
    end
    if (aborted[s] && m_job_done_status == `ISK_ST_ABORTED) begin
      check(1, "aborted");
    end else if (aborted[s] && exp_status[s] < 0) begin
      check(1, "aborted late");
    end else begin
      check(m_job_done_status == 5'(exp_status[s]), $sformatf(
            "slot %0d status %0d expected %0d (entry %0d)",
            s,
            m_job_done_status,
            exp_status[s],
            job_entry[s]
            ));
      if (accepted[s] && exp_status[s] >= 0 && job_entry[s] != P_FAULT &&
          job_entry[s] != P_SECRET_FAULT) begin
        for (int r = 0; r < 32; r++) begin
          check(regs[s][r] == expect_res[s].regs[r], $sformatf(
                "slot %0d entry %0d r%0d = %h expected %h",
                s,
                job_entry[s],
                r,
                regs[s][r],
                expect_res[s].regs[r]
                ));
        end
        check(stores[s].size() == expect_res[s].stores.size(), $sformatf(
              "slot %0d store count %0d expected %0d",
              s,
              stores[s].size(),
              expect_res[s].stores.size()
              ));
        foreach (expect_res[s].stores[k]) begin
          check(stores[s].exists(k) && stores[s][k] == expect_res[s].stores[k], $sformatf(
                "slot %0d store %0d", s, k));
        end
        check(job_uops[s] == expect_res[s].uops, $sformatf(
              "slot %0d entry %0d issued %0d micro-ops, program has %0d",
              s,
              job_entry[s],
              job_uops[s],
              expect_res[s].uops
              ));
        if (track[s])
          check(head[s] == plist[s].size(), $sformatf("slot %0d program fully issued", s));
        checked_ok[s] = 1;
        done_checked++;
      end
    end
    if (m_load_end_valid) check(m_load_end_ok == (m_job_done_status == `ISK_ST_OK), "load_end ok");
    if (accepted[s] && !is_long_job[s]) begin
      true_ref[job_ctx[s]]--;
      if (is_load[s])
        true_st[job_ctx[s]] = (m_job_done_status == `ISK_ST_OK) ? `ISK_CTX_VALID : `ISK_CTX_INVALID;
    end
    active[s] = 0;
  endtask

  // Start a job and predict its start status
  task automatic start_job(int slot, bit [7:0] opcode, int ctx, bit [7:0] flags);
    int entry;
    bit valid, full_only, load;
    int st;
    entry_of(opcode, entry, valid, full_only);
    load = (opcode == 8'h01);
    is_long_job[slot] = (opcode == 8'h40);
    job_binds[slot] = 0;
    job_target[slot] = -1;
    for (int v = 0; v < 32; v++) lvals[slot][v] = 0;
    if (!valid || (full_only && !FULL)) st = `ISK_ST_BAD_OPCODE;
    else if (is_long_job[slot]) st = 0;
    else if (load)
      st = (true_st[ctx] == `ISK_CTX_LOADING || true_ref[ctx] != 0) ? `ISK_ST_CTX_BUSY : 0;
    else if (true_st[ctx] != `ISK_CTX_VALID) st = `ISK_ST_CTX_INVALID;
    else if (!forms_of(opcode) [form_of(ctx)] && !(eddsa_of(ctx) && forms_of(opcode) [3]))
      st = `ISK_ST_FORM;
    else st = 0;
    s_start_valid = 1;
    s_start_slot = 4'(slot);
    s_start_opcode = opcode;
    s_start_ctx = 4'(ctx);
    s_start_flags = flags;
    if (load) load_form_exp = flags[3:2];
    s_start_ring = 3'(rnd() % 8);
    s_start_key = 5'(rnd());
    job_key[slot] = s_start_key;
    s_start_cofactor = 8'(rnd());
    job_cofactor[slot] = s_start_cofactor;
    job_form[slot] = load ? int'(flags[3:2]) : is_long_job[slot] ? FORM_W : form_of(ctx);
    secret_exp[slot] = 0;
    scrub_seen[slot] = 0;
    active[slot] = 1;
    accepted[slot] = (st == 0);
    aborted[slot] = 0;
    is_load[slot] = load;
    job_entry[slot] = entry;
    job_ctx[slot] = ctx;
    kill_seen[slot] = -1;
    job_uops[slot] = 0;
    checked_ok[slot] = 0;
    track[slot] = (st == 0) && (entry == P_DUAL || entry == P_AUX_MIX || entry == P_MUL_RUN ||
                                entry == P_ALU_RUN);
    if (track[slot]) track_program(slot, entry);
    for (int p = 0; p < 3; p++) begin
      fair_wait[slot][p] = 0;
      ready_prev[slot][p] = 0;
      last_present[slot][p] = -10;
      prev_present[slot][p] = -10;
    end
    digit_k[slot][0] = 0;
    digit_k[slot][1] = 0;
    stores[slot].delete();
    for (int r = 0; r < 32; r++) begin
      regs[slot][r]  = init_value(slot, r);
      tb_pw[slot][r] = 0;
      tb_rc[slot][r] = 0;
    end
    starts++;
    if (st != 0) begin
      exp_status[slot] = st;
    end else begin
      if (!is_long_job[slot]) true_ref[ctx]++;
      if (load) true_st[ctx] = `ISK_CTX_LOADING;
      run_iss(entry, slot, ctx, flags, ctx % 3, nw_p_of(ctx), nw_n_of(ctx), nw_p_of(ctx) * 64 - 3,
              nw_n_of(ctx) * 64 - 5, job_key[slot], FULL, job_form[slot], job_cofactor[slot],
              expect_res[slot]);
      exp_status[slot] = (entry == P_FAULT || entry == P_SECRET_FAULT) ? `ISK_ST_BUS_ERROR :
          expect_res[slot].status;
    end
  endtask

  // One testbench cycle, between two rising edges
  task automatic tick();
    @(negedge clk);
    cyc++;
    s_start_valid = 0;
    kill_valid = 0;
    foreach (ev_late[i]) begin
      if (ev_late[i].we) tb_pw[ev_late[i].slot][ev_late[i].r]--;
      else tb_rc[ev_late[i].slot][ev_late[i].r]--;
    end
    monitor_ports();
    update_ready();
    ev_late = ev_now;
    ev_now.delete();
    randomize_ready();
    drive_ready_and_accept();
    step_units();
    step_ctx();
  endtask

  task automatic finish_cycle_checks();
    monitor_done();
  endtask

  task automatic run_cycles(int n);
    repeat (n) begin
      tick();
      finish_cycle_checks();
    end
  endtask

  function automatic int free_slot();
    int c[$];
    for (int s = 0; s < SLOTS; s++) if (!active[s]) c.push_back(s);
    if (c.size() == 0) return -1;
    return c[$urandom%c.size()];
  endfunction

  task automatic drain(int limit);
    int n;
    n = 0;
    while (n < limit) begin
      bit any;
      any = 0;
      for (int s = 0; s < SLOTS; s++) any |= active[s];
      if (!any) break;
      run_cycles(1);
      n++;
    end
    check(n < limit, "drain finished");
  endtask

  // Start one job, wait for it and report
  task automatic single(string name, bit [7:0] opcode, int ctx, bit [7:0] flags);
    int s;
    s = free_slot();
    tick();
    start_job(s, opcode, ctx, flags);
    last_slot = s;
    finish_cycle_checks();
    drain(3000);
    $display("  %-28s status %0d", name, exp_status[s]);
  endtask

  function automatic bit all_idle();
    for (int s = 0; s < SLOTS; s++) if (active[s]) return 0;
    return 1;
  endfunction

  // Start a job from a list in a free slot with the given chance, on contexts 0 to 2
  task automatic start_some(bit [7:0] opcs[$], int pct);
    int s;
    if (int'($urandom % 100) >= pct) return;
    s = free_slot();
    if (s < 0) return;
    start_job(s, opcs[$urandom%opcs.size()], int'($urandom % 3), 8'($urandom % 4));
  endtask

  // FORM at job start, by the entry's form mask and the context's form
  task automatic case_forms();
    int s;
    $display("case forms");
    for (int c = 0; c < 6; c++) begin
      single($sformatf("W-only job on context %0d", c), 8'h26, c, 8'h00);
      s = last_slot;
      check(exp_status[s] == ((ctx_st[c] != `ISK_CTX_VALID) ? `ISK_ST_CTX_INVALID : (form_of(c
            ) == 0) ? 0 : `ISK_ST_FORM), $sformatf(
            "W-only job on context %0d status %0d", c, exp_status[s]));
      single($sformatf("EdDSA-only job on context %0d", c), 8'h27, c, 8'h00);
      s = last_slot;
      check(exp_status[s] == ((ctx_st[c] != `ISK_CTX_VALID) ? `ISK_ST_CTX_INVALID : eddsa_of(c
            ) ? 0 : `ISK_ST_FORM), $sformatf(
            "EdDSA-only job on context %0d status %0d", c, exp_status[s]));
    end
    single("CTX_LOAD of form M", 8'h01, 5, 8'h08);
    single("W-only job after the load", 8'h26, 5, 8'h00);
    check(load_begins > 0, $sformatf("%0d load_begin forms checked", load_begins));
  endtask

  // Branches on the job's form and DERIVE flag. A CTX_LOAD takes the form of its FORM flags and
  // any other job the form of its context.
  int form_taken[3][2];

  task automatic form_job(string name, bit [7:0] opcode, int ctx, int form, bit derive);
    int s;
    bit [31:0] want[3];
    single(name, opcode, ctx, 8'(form << 2) | (derive ? 8'h10 : 8'h00));
    s = last_slot;
    want[0] = (form == FORM_E) ? 'h22 : 'h11;
    want[1] = (form == FORM_M) ? 'h33 : 'h44;
    want[2] = derive ? 'h66 : 'h55;
    for (int r = 0; r < 3; r++) begin
      check(regs[s][20+r] == want[r], $sformatf(
            "%s: r%0d = %h expected %h", name, 20 + r, regs[s][20+r], want[r]));
    end
    form_taken[0][form==FORM_E]++;
    form_taken[1][form==FORM_M]++;
    form_taken[2][derive]++;
  endtask

  task automatic case_form_branches();
    int checked0;
    $display("case form branches");
    checked0 = pre_imm_checked;
    for (int c = 0; c < 3; c++) begin
      for (int d = 0; d < 2; d++) begin
        form_job($sformatf("form job on context %0d derive %0d", c, d), 8'h28, c, form_of(c), d[0]);
      end
    end
    // Context 13 has form E, so the loads of other forms show that a load follows its flags
    for (int f = 0; f < 4; f++) begin
      form_job($sformatf("CTX_LOAD of form %0d", f), 8'h01, 13, f, f[0]);
    end
    form_job("form job after the loads", 8'h28, 13, form_of(13), 1'b0);
    for (int x = 0; x < 3; x++) begin
      check(form_taken[x][0] > 0 && form_taken[x][1] > 0, $sformatf(
            "condition %0d taken %0d times and not taken %0d times",
            X_FORM_E + x,
            form_taken[x][1],
            form_taken[x][0]
            ));
    end
    $display("  %0d PRE immediates checked", pre_imm_checked - checked0);
    check(pre_imm_checked - checked0 >= 3 * 11, "PRE immediates of the form jobs checked");
  endtask

  // One job on two ports
  task automatic case_two_ports();
    bit [7:0] mix[$];
    int pairs_alone, same_alone, checked0;
    $display("tb_isk_seq: one job on two ports");
    same_cycle_pairs = 0;
    next_cycle_pairs = 0;
    checked0 = order_checked;
    for (int rep = 0; rep < 8; rep++) begin
      fast_units = (rep % 2 == 1);
      ready_pct  = (rep % 4 < 2) ? 100 : 70;
      hold_pct   = fast_units ? 0 : 15;
      single("two ports alone", 8'h14, 1 + rep % 2, 8'h00);
      single("AUX mix alone", 8'h15, 2, 8'h00);
    end
    fast_units = 0;
    ready_pct = 70;
    hold_pct = 15;
    pairs_alone = next_cycle_pairs;
    same_alone = same_cycle_pairs;
    $display("  alone: %0d issues on two ports in consecutive cycles, %0d in one cycle",
             pairs_alone, same_alone);
    mix = '{8'h14, 8'h14, 8'h14, 8'h15, 8'h10, 8'h12, 8'h23, 8'h04, 8'h13, 8'h02, 8'h25};
    if (FULL) mix = {mix, 8'h30, 8'h31};
    for (int c = 0; c < 4000; c++) begin
      if (c % 1000 == 0)
        $display(
            "  with other jobs: cycle %0d, %0d micro-ops checked in order",
            c,
            order_checked - checked0
        );
      tick();
      start_some(mix, 40);
      finish_cycle_checks();
    end
    drain(5000);
    $display("  with other jobs: %0d issues on two ports in consecutive cycles, %0d in one cycle",
             next_cycle_pairs - pairs_alone, same_cycle_pairs - same_alone);
    $display("  %0d micro-ops of straight programs checked against program order",
             order_checked - checked0);
    check(next_cycle_pairs > 0, "issues of one job on two ports in consecutive cycles occurred");
    check(order_checked > checked0, "micro-ops checked against program order");
  endtask

  // Unit busy when its micro-op is presented
  task automatic case_busy_unit();
    string names[7] = '{"DMA", "CTX", "PRE", "SCAL", "KEY", "MUL", "ALU"};
    bit [7:0] mix[$];
    $display("tb_isk_seq: unit busy when its micro-op is presented");
    mix = '{8'h14, 8'h15, 8'h15, 8'h23, 8'h10, 8'h12, 8'h04, 8'h13, 8'h02, 8'h25};
    if (FULL) mix = {mix, 8'h30, 8'h30, 8'h32, 8'h31};
    for (int u = 0; u < UNITS + 2; u++) begin
      if (u == `ISK_AUX_KEY && !FULL) begin
        $display("  KEY: skipped, build V issues nothing to the key unit");
        continue;
      end
      busy_unit = u;
      busy_pending = 0;
      busy_hold = 0;
      busy_after = 0;
      busy_held = 0;
      busy_taken = 0;
      other_aux_total = 0;
      other_aux_in_hold = 0;
      other_aux_in_busy = 0;
      for (int c = 0; c < 1500; c++) begin
        tick();
        start_some(mix, 35);
        finish_cycle_checks();
      end
      drain(5000);
      check(!busy_pending && busy_held == busy_taken, $sformatf(
            "%s: %0d micro-ops held, %0d taken", names[u], busy_held, busy_taken));
      check(busy_held > 0, $sformatf("%s: micro-ops held off", names[u]));
      $display("  %-4s %0d micro-ops held off and taken once", names[u], busy_held);
      if (u < UNITS) begin
        $display("       other AUX units took %0d, %0d while it was busy, %0d while it held one",
                 other_aux_total, other_aux_in_hold + other_aux_in_busy, other_aux_in_hold);
        check(other_aux_total == 0 || other_aux_in_hold + other_aux_in_busy > 0, $sformatf(
              "%s: other AUX units served while it was busy", names[u]));
      end
    end
    busy_unit = -1;
  endtask

  // Reset the sequencer between two runs of a scenario
  task automatic reset_dut();
    @(negedge clk);
    rst_n = 0;
    s_start_valid = 0;
    kill_valid = 0;
    s_ev_valid = 0;
    s_done_valid = 0;
    m_mul_ready = 0;
    m_alu_ready = 0;
    m_aux_ready = 0;
    repeat (3) @(negedge clk);
    rst_n = 1;
    repeat (2) @(negedge clk);
    mul_prev_fire = 1;
    alu_prev_fire = 1;
    aux_prev_fire = 1;
    mul_prev_valid = 0;
    alu_prev_valid = 0;
    aux_prev_valid = 0;
    pend_inc_v = 0;
    pend_dec_v = 0;
    pend_begin_v = 0;
    pend_end_v = 0;
    ev_late.delete();
    ev_now.delete();
    lane_next = 0;
    port_rec_slot = '{-1, -1, -1};
  endtask

  // Run the kill scenario from reset, killing a slot at a scenario cycle, then reuse the slot
  bit [7:0] scen_opc[$];
  int reuse_t;

  task automatic run_scenario(int kill_slot, int kill_at, output bit reuse_ok);
    bit reused;
    check(all_idle() && ops.size() == 0, "scenario starts idle");
    reset_dut();
    det_mode  = 1;
    det_state = 32'h2545f491;
    pres_log.delete();
    log_on   = 1;
    log_base = cyc;
    reused   = 0;
    reuse_t  = 5000;
    for (int t = 1; t < 5000; t++) begin
      tick();
      if (t <= scen_opc.size()) begin
        check(s_start_ready, "start ready in the kill scenario");
        start_job(t - 1, scen_opc[t-1], (t - 1) % 3, 0);
      end else if (kill_slot >= 0 && t > kill_at && !reused && !active[kill_slot]) begin
        start_job(kill_slot, 8'h10, 1, 0);
        reused  = 1;
        reuse_t = t;
      end
      if (t == kill_at) begin
        kill_valid = 1;
        kill_mask  = 16'(1 << kill_slot);
        if (active[kill_slot]) begin
          aborted[kill_slot]   = 1;
          kill_seen[kill_slot] = cyc;
        end
      end
      finish_cycle_checks();
      if (t > scen_opc.size() && all_idle() && (kill_slot < 0 || reused)) break;
    end
    check(all_idle(), "kill scenario drained");
    reuse_ok = kill_slot < 0 || (reused && checked_ok[kill_slot]);
    det_mode = 0;
    log_on   = 0;
  endtask

  // Kill in the cycle of a grant
  task automatic case_kill_at_grant();
    pres_t cal_log[$];
    int faithful[6][3];
    int trials = 0;
    int late_issues = 0;
    string pnames[3] = '{"MUL", "ALU", "AUX"};
    $display("tb_isk_seq: kill in the cycle of a grant");
    scen_opc = '{8'h14, 8'h13, 8'h04, 8'h10, 8'h12, 8'h23, 8'h11, 8'h15, 8'h14};
    if (FULL) scen_opc = {scen_opc, 8'h30, 8'h32};
    for (int o = 0; o < 6; o++) for (int p = 0; p < 3; p++) faithful[o][p] = 0;
    ready_pct = 70;
    hold_pct = 15;
    kill_strict = 1;
    begin
      bit ok;
      run_scenario(-1, -1, ok);
    end
    cal_log = pres_log;
    $display("  reference run: %0d micro-ops presented", cal_log.size());
    for (int p = 0; p < 3; p++) begin
      int cand[$];
      bit used[SLOTS];
      int picked;
      foreach (used[s]) used[s] = 0;
      foreach (cal_log[i]) begin
        if (cal_log[i].port == p && cal_log[i].t - 2 > cal_log[i].slot + 1) cand.push_back(i);
      end
      cand.shuffle();
      // Aim first at the job whose operand load fails, so that some kills meet its own failure
      for (int n = cand.size() - 1; n >= 0; n--) begin
        int i;
        i = cand[n];
        if (scen_opc[cal_log[i].slot] == 8'h11) begin
          cand.delete(n);
          cand.push_front(i);
          break;
        end
      end
      picked = 0;
      foreach (cand[n]) begin
        pres_t target;
        target = cal_log[cand[n]];
        if (used[target.slot] || picked == 4) continue;
        used[target.slot] = 1;
        picked++;
        for (int off = -2; off <= 3; off++) begin
          bit reuse_ok;
          bit same;
          int kill_at;
          int n_cal, n_run;
          pres_t run_log[$];
          kill_at = target.t + off;
          run_scenario(target.slot, kill_at, reuse_ok);
          trials++;
          run_log = pres_log;
          // Compare the presentations up to the kill with the reference run
          n_cal   = 0;
          n_run   = 0;
          foreach (cal_log[i]) if (cal_log[i].t <= kill_at) n_cal++;
          foreach (run_log[i]) if (run_log[i].t <= kill_at) n_run++;
          same = (n_cal == n_run);
          for (int i = 0; same && i < n_cal; i++)
          same = cal_log[i].t == run_log[i].t && cal_log[i].port == run_log[i].port &&
                 cal_log[i].slot == run_log[i].slot;
          if (same) faithful[off+2][p]++;
          foreach (run_log[i]) begin
            if (run_log[i].slot == target.slot && run_log[i].t > kill_at && run_log[i].t < reuse_t)
              late_issues++;
          end
          check(reuse_ok, $sformatf(
                "slot %0d runs a new job correctly after a kill at offset %0d on %s",
                target.slot,
                off,
                pnames[p]
                ));
        end
      end
      $display("  %s: %0d jobs killed at offsets -2 to 3", pnames[p], picked);
    end
    kill_strict = 0;
    $display("  %0d kills, %0d micro-ops of a killed job presented after its kill", trials,
             late_issues);
    $display("  killed jobs ended %0d times ABORTED and %0d times with their own failure",
             killed_aborted, killed_failed);
    for (int p = 0; p < 3; p++) begin
      $display("  %s kills that met the reference run at offsets -2..3: %0d %0d %0d %0d %0d %0d",
               pnames[p], faithful[0][p], faithful[1][p], faithful[2][p], faithful[3][p],
               faithful[4][p], faithful[5][p]);
      for (int o = 0; o < 6; o++)
      check(faithful[o][p] > 0, $sformatf("%s kill at offset %0d covered", pnames[p], o - 2));
    end
  endtask

  // Sixteen jobs on one port
  task automatic case_long_runs();
    string pnames[3] = '{"MUL", "ALU", "AUX"};
    $display("tb_isk_seq: sixteen jobs on one port");
    ready_pct = 70;
    hold_pct  = 15;
    for (int run = 0; run < 2; run++) begin
      bit [7:0] opc;
      int p;
      int c;
      int t0;
      opc = run ? 8'h17 : 8'h16;
      t0 = cyc;
      p = run;
      fair_max[p] = 0;
      fair_issues[p] = 0;
      fair_on = 1;
      for (c = 0; c < 6000; c++) begin
        int s;
        if (c % 1500 == 0)
          $display(
              "  %s: cycle %0d, %0d issues, longest wait %0d issues of other jobs",
              pnames[p],
              c,
              fair_issues[p],
              fair_max[p]
          );
        tick();
        s = free_slot();
        if (s >= 0) start_job(s, opc, int'($urandom % 3), 0);
        finish_cycle_checks();
      end
      drain(8000);
      fair_on = 0;
      $display("  %s: %0d issues in %0d cycles, longest wait %0d issues of other jobs (limit %0d)",
               pnames[p], fair_issues[p], cyc - t0, fair_max[p], FAIR_LIMIT - 1);
      check(fair_issues[p] > 1000, $sformatf("%s issues in the long run", pnames[p]));
    end
  endtask

  // Count the jobs waiting for a long context
  int max_waiters = 0;
  always @(negedge clk) begin
    if (rst_n) begin
      if ($countones(dut.bind_request) > max_waiters) max_waiters = $countones(dut.bind_request);
      bind_waits += $countones(dut.bind_request);
    end
  end

  // Kill one slot in the current cycle
  task automatic kill_slot(int s);
    tick();
    kill_valid = 1;
    kill_mask  = 16'(1 << s);
    if (active[s]) begin
      aborted[s]   = 1;
      kill_seen[s] = cyc;
    end
    finish_cycle_checks();
  endtask

  // Long mode: binding, waiting, release, ordering and short work beside long contexts
  task automatic case_long_mode();
    int s0;
    int waited;
    int short0;
    bit [7:0] mix[$];
    $display("tb_isk_seq: long mode");
    for (int rep = 0; rep < 4; rep++) begin
      single("long program", 8'h40, 10 + rep % 3, 8'h00);
      single("long products", 8'h40, rep, 8'h01);
    end
    check(long_checked > 0, "long micro-ops checked against program order");

    // Start more jobs than there are regions, so that LBINDs wait and are served in turn
    $display("  sixteen long jobs at once");
    max_waiters = 0;
    for (int rep = 0; rep < 3; rep++) begin
      for (int s = 0; s < SLOTS; s++) begin
        tick();
        start_job(s, 8'h40, s % 16, 8'h01);
        finish_cycle_checks();
      end
      drain(40000);
    end
    $display("  %0d whole and %0d half bindings, up to %0d jobs waiting at once", binds_whole,
             binds_half, max_waiters);
    check(max_waiters >= 2, "LBINDs waited for a region");
    check(binds_whole > 0 && binds_half > 0, "whole and half bindings");

    // Kill a job that waits for LBIND
    $display("  kill while waiting for LBIND");
    for (int rep = 0; rep < 4; rep++) begin
      for (int s = 0; s < 9; s++) begin
        tick();
        start_job(s, 8'h40, 1, 8'h01);
        finish_cycle_checks();
      end
      waited = 0;
      s0 = -1;
      for (int c = 0; c < 4000 && s0 < 0; c++) begin
        run_cycles(1);
        for (int s = 0; s < 9; s++) if (dut.bind_request[s] && s0 < 0) s0 = s;
      end
      check(s0 >= 0, "a job waits for LBIND");
      if (s0 >= 0) begin
        run_cycles(int'($urandom % 4));
        kill_slot(s0);
        waited++;
      end
      drain(40000);
    end

    // Kill a job while its long context runs a product
    $display("  kill with long micro-ops in flight");
    for (int rep = 0; rep < 6; rep++) begin
      bit seen;
      s0 = free_slot();
      tick();
      start_job(s0, 8'h40, 2, 8'h01);
      finish_cycle_checks();
      seen = 0;
      for (int c = 0; c < 3000 && !seen; c++) begin
        run_cycles(1);
        seen = job_target[s0] >= 0 && lbusy[job_target[s0]];
      end
      check(seen, "long micro-op in flight before the kill");
      kill_slot(s0);
      check(active[s0], "killed job waits for its long micro-op");
      drain(5000);
      // Bind the whole store again, which needs the released region
      for (int s = 0; s < 4; s++) begin
        tick();
        start_job(s, 8'h40, 3, 8'h01);
        finish_cycle_checks();
      end
      drain(40000);
    end

    // Run short products and ALU work beside long products
    $display("  short work beside long contexts");
    short0 = short_while_long;
    mix = '{8'h40, 8'h40, 8'h13, 8'h04, 8'h10, 8'h14, 8'h23};
    for (int c = 0; c < 6000; c++) begin
      tick();
      start_some(mix, 40);
      finish_cycle_checks();
    end
    drain(40000);
    $display("  %0d short products presented while a long context was busy",
             short_while_long - short0);
    check(short_while_long > short0, "short products flow while a long context is busy");
    $display("  %0d long micro-ops checked, %0d job-cycles waiting for LBIND", long_checked,
             bind_waits);
  endtask

  initial begin
    int s0, s1;
    int started;
    for (int c = 0; c < CTXS; c++) begin
      ctx_st[c]   = (c >= 10 && c <= 12) ? `ISK_CTX_INVALID : `ISK_CTX_VALID;
      true_st[c]  = ctx_st[c];
      ctx_ref[c]  = 0;
      true_ref[c] = 0;
    end
    for (int t = 0; t < TARGETS; t++) begin
      region_owner[t] = -1;
      lbusy[t] = 0;
    end
    for (int s = 0; s < SLOTS; s++) begin
      job_target[s] = -1;
      job_binds[s] = 0;
      is_long_job[s] = 0;
      active[s] = 0;
      outstanding[s] = 0;
      kill_seen[s] = -1;
      secret_exp[s] = 0;
      scrub_seen[s] = 0;
    end
    $display("tb_isk_seq: reset");
    repeat (4) @(negedge clk);
    rst_n = 1;
    repeat (2) @(negedge clk);
    check(s_start_ready, "start ready after reset");

    $display("tb_isk_seq: directed programs");
    for (int rep = 0; rep < 6; rep++) begin
      single("register hazards", 8'h10, 1, 8'h00);
      single("loops and calls", 8'h12, 2, 8'h00);
      single("digit streams", 8'h23, 3, 8'h00);
      single("index reuse", 8'h24, 3, 8'h00);
      single("control, MOD_N", 8'h02, 4, 8'h01);
      single("control, Y_ODD", 8'h02, 5, 8'h02);
      single("unit fault", 8'h11, 6, 8'h00);
      single("context load", 8'h01, 7, 8'h00);
      single("selects on in-flight results", 8'h25, 1 + rep % 3, 8'h00);
    end

    if (FULL) begin
      $display("tb_isk_seq: build F programs");
      for (int rep = 0; rep < 6; rep++) begin
        single("key load and store", 8'h30, 1 + rep % 3, 8'h00);
        single("select sources", 8'h31, 2, 8'h00);
        single("blinded recoding", 8'h32, 3, 8'h00);
        single("key load, then a fault", 8'h33, 4, 8'h00);
      end
      $display("tb_isk_seq: build F aborts");
      for (int rep = 0; rep < 12; rep++) begin
        s0 = free_slot();
        tick();
        start_job(s0, 8'h30 + 8'(rep % 3), 1 + rep % 4, 0);
        finish_cycle_checks();
        run_cycles(3 + int'($urandom % 30));
        if (active[s0]) begin
          tick();
          kill_valid = 1;
          kill_mask = 16'(1 << s0);
          aborted[s0] = 1;
          kill_seen[s0] = cyc;
          finish_cycle_checks();
        end
        drain(3000);
      end
      $display("  %0d SCRUBs after an end, %0d after a kill", scrubs_after_end, scrubs_after_kill);
      check(scrubs_after_end > 0, "SCRUB after an ended job");
      check(scrubs_after_kill > 0, "SCRUB after a killed job");
      check(key_imm_checked > 0, "key slot immediates checked");
    end
    check(sel_checked > 0, "selects checked");

    $display("tb_isk_seq: start rejects");
    single("bad opcode", 8'h77, 1, 0);
    if (!FULL) single("full-only opcode", 8'h30, 1, 0);
    single("invalid context", 8'h10, 11, 0);
    // Start a job and a load of its context back to back
    s0 = free_slot();
    tick();
    start_job(s0, 8'h12, 3, 0);
    finish_cycle_checks();
    s1 = free_slot();
    tick();
    start_job(s1, 8'h01, 3, 0);
    finish_cycle_checks();
    check(exp_status[s1] == `ISK_ST_CTX_BUSY, "load behind a running job is busy");
    drain(3000);
    // Start a load and a job on the loading context back to back
    s0 = free_slot();
    tick();
    start_job(s0, 8'h01, 4, 0);
    finish_cycle_checks();
    s1 = free_slot();
    tick();
    start_job(s1, 8'h10, 4, 0);
    finish_cycle_checks();
    check(exp_status[s1] == `ISK_ST_CTX_INVALID, "job behind a load is invalid");
    drain(3000);

    $display("tb_isk_seq: issue rate");
    ready_pct  = 100;
    hold_pct   = 0;
    fast_units = 1;
    for (int t = 0; t < 2; t++) begin
      bit [7:0] opc;
      int expect_ops;
      opc = (t == 0) ? 8'h04 : 8'h13;
      expect_ops = (t == 0) ? 16 : 12;
      issue_count = 0;
      first_issue = -1;
      s0 = free_slot();
      tick();
      start_job(s0, opc, 1, 0);
      finish_cycle_checks();
      drain(500);
      $display("  %0d micro-ops issued in %0d cycles", issue_count, last_issue - first_issue + 1);
      check(issue_count == expect_ops, "issue count");
      check(last_issue - first_issue + 1 <= expect_ops + 1, "one micro-op per cycle");
    end
    fast_units = 0;
    ready_pct  = 70;
    hold_pct   = 15;

    $display("tb_isk_seq: abort and drain");
    for (int rep = 0; rep < 20; rep++) begin
      s0 = free_slot();
      tick();
      start_job(s0, (rep % 2) ? 8'h12 : 8'h23, 1 + rep % 5, 0);
      finish_cycle_checks();
      run_cycles(5 + int'($urandom % 40));
      if (active[s0]) begin
        tick();
        kill_valid = 1;
        kill_mask = 16'(1 << s0);
        aborted[s0] = 1;
        kill_seen[s0] = cyc;
        finish_cycle_checks();
      end
      drain(3000);
    end

    $display("tb_isk_seq: random traffic");
    for (int c = 0; c < 20000; c++) begin
      tick();
      started = -1;
      if ($urandom % 100 < 40) begin
        int s;
        s = free_slot();
        if (s >= 0) begin
          bit [7:0] opcs[16] = '{
              8'h10,
              8'h12,
              8'h23,
              8'h02,
              8'h02,
              8'h11,
              8'h04,
              8'h13,
              8'h20,
              8'h01,
              8'h77,
              8'h30,
              8'h31,
              8'h32,
              8'h33,
              8'h25
          };
          started = s;
          start_job(s, opcs[$urandom%16],
                    ($urandom % 4 == 0) ? int'($urandom % 16) : int'($urandom % 3),
                    8'($urandom % 4));
        end
      end
      if ($urandom % 1000 < 3) begin
        kill_valid = 1;
        kill_mask  = 16'($urandom);
        for (int s = 0; s < SLOTS; s++) begin
          // A job starting in the kill cycle is not killed
          if (kill_mask[s] && active[s] && s != started) begin
            aborted[s]   = 1;
            kill_seen[s] = cyc;
          end
        end
      end
      finish_cycle_checks();
    end
    drain(5000);

    case_long_mode();
    case_two_ports();
    case_busy_unit();
    case_kill_at_grant();
    case_long_runs();
    case_forms();
    case_form_branches();

    $display("tb_isk_seq: %0d jobs started, %0d done, %0d checked against the interpreter", starts,
             dones, done_checked);
    check(starts == dones, "every start reported done");
    $display("tb_isk_seq: %0d selects issued with their condition resolved", sel_checked);
    $display("tb_isk_seq: %0d PRE micro-ops issued with the job's form and cofactor",
             pre_imm_checked);
    if (FULL) begin
      $display("tb_isk_seq: %0d SCRUBs after an end, %0d after a kill, %0d key immediates",
               scrubs_after_end, scrubs_after_kill, key_imm_checked);
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_isk_seq failed");
    $finish;
  end

  // Stop a hung run
  initial begin
    #20000000;
    $display("tb_isk_seq: timeout");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "timeout");
  end

endmodule
