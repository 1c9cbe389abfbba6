// Multiplier long mode unit test
`include "isk_defs.vh"

module tb_isk_mmul_long;
  import isk_ref_pkg::*;
  import isk_unit_pkg::*;

  localparam int LANES = 4;
  localparam int TARGETS = LANES * `ISK_LCTXS;
  localparam int SLOTS = `ISK_SLOTS;
  localparam int NREGS = `ISK_NREGS;
  localparam int RD_LAT = `ISK_OPM_RD_LAT;
  localparam int WORDS = `ISK_LONG_WORDS;
  localparam int REG_WORDS = `ISK_LONG_REG_WORDS;
  localparam int GROUPS = 3;
  localparam int INFO_REG = 24;
  localparam int EC_SLOT_FIRST = 8;
  localparam int EC_SRC_REGS = 8;
  localparam int EC_CTXS = 4;
  localparam int PHASES = 6;

  typedef bit [`ISK_LONG_BITS-1:0] long_t;
  typedef bit [`ISK_REG_W-1:0] reg_t;

  import "DPI-C" function void isk_long_ref_mont(
    input long_t a,
    input long_t b,
    input long_t m,
    input int n,
    output long_t r
  );
  import "DPI-C" function void isk_long_ref_rmod(
    input long_t m,
    input int n,
    output long_t r
  );
  import "DPI-C" function void isk_long_ref_double(
    input long_t a,
    input long_t m,
    input int n,
    output long_t r
  );
  import "DPI-C" function void isk_long_ref_mprime(
    input long_t m,
    output bit [63:0] mprime
  );
  import "DPI-C" function void isk_long_ref_seed(input int seed);
  import "DPI-C" function void isk_long_ref_modulus(
    input int bits,
    output long_t m
  );
  import "DPI-C" function void isk_long_ref_below(
    input  long_t m,
    output long_t r
  );
  import "DPI-C" function void isk_long_ref_bits(
    input int bits,
    output long_t r
  );

  bit clk;
  bit rst_n;
  always #5 clk = !clk;

  // Design ports
  logic s_uop_valid;
  wire s_uop_ready;
  logic [`ISK_SLOT_W-1:0] s_uop_slot;
  logic [`ISK_CTX_W-1:0] s_uop_ctx;
  logic [`ISK_NW_W-1:0] s_uop_nw;
  logic [`ISK_REG_IDX_W-1:0] s_uop_dst;
  logic [`ISK_REG_IDX_W-1:0] s_uop_srca;
  logic [`ISK_REG_IDX_W-1:0] s_uop_srcb;
  logic s_uop_msel;
  logic s_uop_long;
  logic [`ISK_UOP_OP_W-1:0] s_uop_op;
  logic [`ISK_LIMM_W-1:0] s_uop_imm;
  logic [`ISK_LANE_W-1:0] s_uop_lane;
  logic [`ISK_LCTX_W-1:0] s_uop_lctx;
  wire [TARGETS-1:0] long_ready;
  logic [`ISK_CTXS*`ISK_GEN_W-1:0] ctx_gen;
  wire [`ISK_CTX_W-1:0] m_mod_ctx;
  wire m_mod_msel;
  logic [`ISK_REG_W-1:0] m_mod_m;
  logic [`ISK_MPRIME_W-1:0] m_mod_mprime;
  wire [LANES-1:0] m_rd_valid;
  logic [LANES-1:0] m_rd_ready;
  wire [LANES*`ISK_SLOT_W-1:0] m_rd_slot;
  wire [LANES*`ISK_REG_IDX_W-1:0] m_rd_reg;
  wire [LANES*`ISK_BEAT_IDX_W-1:0] m_rd_beat;
  wire [LANES-1:0] m_rd_final;
  logic [LANES-1:0] m_rd_rsp_valid;
  logic [LANES*`ISK_BEAT_W-1:0] m_rd_rsp_data;
  wire [LANES-1:0] m_wr_valid;
  logic [LANES-1:0] m_wr_ready;
  wire [LANES*`ISK_SLOT_W-1:0] m_wr_slot;
  wire [LANES*`ISK_REG_IDX_W-1:0] m_wr_reg;
  wire [LANES*`ISK_BEAT_IDX_W-1:0] m_wr_beat;
  wire [LANES*`ISK_BEAT_W-1:0] m_wr_data;
  wire [LANES-1:0] m_wr_final;
  wire [LANES-1:0] m_done_valid;
  wire [LANES*`ISK_SLOT_W-1:0] m_done_slot;
  wire [LANES*`ISK_FLAGS_W-1:0] m_done_fmask;
  wire [LANES*`ISK_FLAGS_W-1:0] m_done_fval;
  wire [LANES-1:0] lane_busy;

  isk_mmul #(
      .LANES(LANES)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_uop_valid   (s_uop_valid),
      .s_uop_ready   (s_uop_ready),
      .s_uop_slot    (s_uop_slot),
      .s_uop_ctx     (s_uop_ctx),
      .s_uop_nw      (s_uop_nw),
      .s_uop_dst     (s_uop_dst),
      .s_uop_srca    (s_uop_srca),
      .s_uop_srcb    (s_uop_srcb),
      .s_uop_msel    (s_uop_msel),
      .s_uop_long    (s_uop_long),
      .s_uop_op      (s_uop_op),
      .s_uop_imm     (s_uop_imm),
      .s_uop_lane    (s_uop_lane),
      .s_uop_lctx    (s_uop_lctx),
      .long_ready    (long_ready),
      .ctx_gen       (ctx_gen),
      .m_mod_ctx     (m_mod_ctx),
      .m_mod_msel    (m_mod_msel),
      .m_mod_m       (m_mod_m),
      .m_mod_mprime  (m_mod_mprime),
      .m_rd_valid    (m_rd_valid),
      .m_rd_ready    (m_rd_ready),
      .m_rd_slot     (m_rd_slot),
      .m_rd_reg      (m_rd_reg),
      .m_rd_beat     (m_rd_beat),
      .m_rd_final    (m_rd_final),
      .m_rd_rsp_valid(m_rd_rsp_valid),
      .m_rd_rsp_data (m_rd_rsp_data),
      .m_wr_valid    (m_wr_valid),
      .m_wr_ready    (m_wr_ready),
      .m_wr_slot     (m_wr_slot),
      .m_wr_reg      (m_wr_reg),
      .m_wr_beat     (m_wr_beat),
      .m_wr_data     (m_wr_data),
      .m_wr_final    (m_wr_final),
      .m_done_valid  (m_done_valid),
      .m_done_slot   (m_done_slot),
      .m_done_fmask  (m_done_fmask),
      .m_done_fval   (m_done_fval),
      .lane_busy     (lane_busy)
  );

  // Long micro-op record
  typedef struct {
    int target;
    int slot;
    int op;
    int dst;
    int srca;
    int srcb;
    int imm;
    int n;
    int reg_first;
    int reg_last;
    bit [`ISK_FLAGS_W-1:0] fmask;
    bit [`ISK_FLAGS_W-1:0] fval;
    int beats;
    bit last_final;
    longint accept_cycle;
    longint done_cycle;
    longint busy_accept;
    longint busy_done;
    bit done;
  } long_op_t;

  // Elliptic-curve product record
  typedef struct {
    int slot;
    int ctx;
    int nw;
    int dst;
    int srca;
    int srcb;
    reg_t expect_value;
    reg_t modulus;
    longint accept_cycle;
  } ec_op_t;

  // Operand memory model
  reg_t regs[SLOTS][NREGS];
  bit [`ISK_BEAT_W-1:0] rd_pipe[LANES][RD_LAT];
  bit rd_pipe_valid[LANES][RD_LAT];
  int rd_ready_pct = 100;
  int wr_ready_pct = 100;

  // Modulus table model
  reg_t ec_m[EC_CTXS];
  bit [63:0] ec_mprime[EC_CTXS];
  int ec_nw[EC_CTXS];

  // Long jobs, one per target
  int job_slot[TARGETS];
  int job_n[TARGETS];
  long_t job_m[TARGETS];
  long_t shadow[TARGETS][24];
  bit defined[TARGETS][24];
  bit below_m[TARGETS][24];
  int group_busy[SLOTS][4];
  int next_group[TARGETS];

  // Micro-op bookkeeping
  long_op_t ops[int];
  reg_t lmvo_image[int];
  int next_id;
  int present_queue[TARGETS][$];
  int inflight[SLOTS][$];
  longint last_present[TARGETS];
  ec_op_t ec_queue[$];
  ec_op_t ec_pending[int];
  bit ec_dst_busy[SLOTS][NREGS];
  int ec_done_count[SLOTS];
  int ec_write_count[SLOTS];
  int ec_lane_count[LANES];
  longint ec_worst_latency;
  int ec_worst_bound;

  // Port driver state
  bit port_held;
  bit presented_long;
  int presented_id;
  ec_op_t presented_ec;
  int pick_start;
  bit prefer_ec;
  bit eager_pacing;
  bit aborting;

  longint cycle;
  longint busy_count[LANES];
  bit long_sweep;

  function automatic int rows(int n);
    return (n + 3) / 4;
  endfunction

  function automatic int ec_key(int slot, int register);
    return slot * NREGS + register;
  endfunction

  function automatic string op_name(int op);
    case (op)
      `ISK_UOP_LBIND: return "LBIND";
      `ISK_UOP_LMUL: return "LMUL";
      `ISK_UOP_LRMOD: return "LRMOD";
      `ISK_UOP_LDBL: return "LDBL";
      `ISK_UOP_LCOPY: return "LCOPY";
      `ISK_UOP_LCMP: return "LCMP";
      `ISK_UOP_LMVI: return "LMVI";
      `ISK_UOP_LMVO: return "LMVO";
      default: return $sformatf("op %h", op);
    endcase
  endfunction

  function automatic string op_text(int id);
    long_op_t o;
    o = ops[id];
    return $sformatf(
        "%s dst %0d srca %0d srcb %0d imm %0d (lane %0d lctx %0d slot %0d N %0d, op %0d)",
        op_name(
            o.op
        ),
        o.dst,
        o.srca,
        o.srcb,
        o.imm,
        o.target / 2,
        o.target % 2,
        o.slot,
        o.n,
        id
    );
  endfunction

  // Keep the low n words
  function automatic long_t low_words(long_t v, int n);
    long_t r;
    r = '0;
    for (int w = 0; w < n; w++) r[w*64+:64] = v[w*64+:64];
    return r;
  endfunction

  function automatic reg_t masked(reg_t v, int nw);
    reg_t r;
    r = '0;
    for (int w = 0; w < nw; w++) r[w*64+:64] = v[w*64+:64];
    return r;
  endfunction

  // Serve reads, writes, completions and modulus fetches
  always @(posedge clk) begin
    cycle++;
    m_mod_m <= ec_m[m_mod_ctx%EC_CTXS];
    m_mod_mprime <= ec_mprime[m_mod_ctx%EC_CTXS];
    for (int l = 0; l < LANES; l++) if (lane_busy[l]) busy_count[l]++;
    if (!rst_n) begin
      for (int l = 0; l < LANES; l++) for (int s = 0; s < RD_LAT; s++) rd_pipe_valid[l][s] <= 0;
    end else begin
      accept_uop();
      for (int l = 0; l < LANES; l++) begin
        serve_read(l);
        serve_write(l);
        if (m_done_valid[l]) take_done(l);
        m_rd_ready[l] <= ($urandom_range(99) < rd_ready_pct);
        m_wr_ready[l] <= ($urandom_range(99) < wr_ready_pct);
      end
    end
  end

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      m_rd_rsp_valid[l] = rd_pipe_valid[l][RD_LAT-1];
      m_rd_rsp_data[l*256+:256] = rd_pipe[l][RD_LAT-1];
    end
  end

  // A register holds 9 words, so beat 2 keeps only word 8
  function automatic bit [`ISK_BEAT_W-1:0] mem_read(int slot, int register, int beat);
    bit [`ISK_BEAT_W-1:0] data;
    data = '0;
    for (int w = 0; w < 4; w++) begin
      if (beat * 4 + w < `ISK_WORDS) data[w*64+:64] = regs[slot][register][(beat*4+w)*64+:64];
    end
    return data;
  endfunction

  function automatic void mem_write(int slot, int register, int beat, bit [`ISK_BEAT_W-1:0] data);
    for (int w = 0; w < 4; w++) begin
      if (beat * 4 + w < `ISK_WORDS) regs[slot][register][(beat*4+w)*64+:64] = data[w*64+:64];
      else if (data[w*64+:64] != '0) begin
        check(0, $sformatf("slot %0d reg %0d word %0d written nonzero", slot, register, beat * 4 + w
              ));
      end
    end
  endfunction

  // Take the presented micro-op
  function automatic void accept_uop();
    int target;
    target = 2 * s_uop_lane + s_uop_lctx;
    if (s_uop_valid && s_uop_long && s_uop_ready != long_ready[target]) begin
      check(0, $sformatf(
            "s_uop_ready %0d differs from long_ready %0d of its target",
            s_uop_ready,
            long_ready[target]
            ));
    end
    if (!(s_uop_valid && s_uop_ready)) return;
    port_held = 0;
    if (presented_long) begin
      ops[presented_id].accept_cycle = cycle;
      ops[presented_id].busy_accept  = busy_count[target/2];
      inflight[ops[presented_id].slot].push_back(presented_id);
    end else begin
      presented_ec.accept_cycle = cycle;
      ec_pending[ec_key(presented_ec.slot, presented_ec.dst)] = presented_ec;
    end
  endfunction

  // Find the in-flight long micro-op of a slot whose registers hold this beat
  function automatic int owner(int slot, int register, bit write);
    for (int i = 0; i < inflight[slot].size(); i++) begin
      int id;
      bit writer;
      bit reader;
      id = inflight[slot][i];
      writer = ops[id].op == `ISK_UOP_LMVO;
      reader = ops[id].op == `ISK_UOP_LMVI || ops[id].op == `ISK_UOP_LBIND;
      if ((write ? writer : reader) && register >= ops[id].reg_first &&
          register <= ops[id].reg_last)
        return id;
    end
    return -1;
  endfunction

  function automatic void serve_read(int l);
    int slot;
    int register;
    int beat;
    for (int s = RD_LAT - 1; s > 0; s--) begin
      rd_pipe[l][s] <= rd_pipe[l][s-1];
      rd_pipe_valid[l][s] <= rd_pipe_valid[l][s-1];
    end
    rd_pipe_valid[l][0] <= m_rd_valid[l] && m_rd_ready[l];
    slot = m_rd_slot[l*4+:4];
    register = m_rd_reg[l*5+:5];
    beat = m_rd_beat[l*2+:2];
    rd_pipe[l][0] <= mem_read(slot, register, beat);
    if (!(m_rd_valid[l] && m_rd_ready[l]) || slot >= EC_SLOT_FIRST) return;

    // Attribute long reads to the micro-op that owns the registers
    begin
      int id;
      id = owner(slot, register, 0);
      if (id < 0) begin
        check(0, $sformatf(
              "lane %0d read slot %0d reg %0d beat %0d with no long micro-op to own it",
              l,
              slot,
              register,
              beat
              ));
      end else begin
        if (ops[id].target / 2 != l || beat > 1) begin
          check(0, $sformatf("lane %0d read reg %0d beat %0d for %s", l, register, beat, op_text(id)
                ));
        end
        ops[id].beats++;
        ops[id].last_final = m_rd_final[l];
      end
    end
  endfunction

  function automatic void serve_write(int l);
    int slot;
    int register;
    int beat;
    if (!(m_wr_valid[l] && m_wr_ready[l])) return;
    slot = m_wr_slot[l*4+:4];
    register = m_wr_reg[l*5+:5];
    beat = m_wr_beat[l*2+:2];
    mem_write(slot, register, beat, m_wr_data[l*256+:256]);
    if (slot >= EC_SLOT_FIRST) begin
      if (m_wr_final[l]) ec_result(l, slot, register, beat);
      return;
    end

    // Attribute long writes to the LMVO that owns the registers
    begin
      int id;
      id = owner(slot, register, 1);
      if (id < 0) begin
        check(0, $sformatf(
              "lane %0d wrote slot %0d reg %0d beat %0d with no LMVO to own it",
              l,
              slot,
              register,
              beat
              ));
      end else begin
        if (ops[id].target / 2 != l || beat > 1 || 2 * (register - ops[id].dst) + beat >= rows(
                ops[id].n
            )) begin
          check(0, $sformatf(
                "lane %0d wrote reg %0d beat %0d for %s", l, register, beat, op_text(id)));
        end
        ops[id].beats++;
        ops[id].last_final = m_wr_final[l];
      end
    end
  endfunction

  // Compare a finished elliptic-curve product with the reference
  function automatic void ec_result(int l, int slot, int register, int beat);
    ec_op_t p;
    reg_t got;
    int k;
    int bound;
    k = ec_key(slot, register);
    if (!ec_pending.exists(k)) begin
      check(0, $sformatf("unexpected product write to slot %0d reg %0d", slot, register));
      return;
    end
    p = ec_pending[k];
    ec_pending.delete(k);
    ec_dst_busy[slot][register] = 0;
    ec_write_count[slot]++;
    ec_lane_count[l]++;
    got = masked(regs[slot][register], 4 * rows(p.nw) < `ISK_WORDS ? 4 * rows(p.nw) : `ISK_WORDS);
    check(beat == rows(p.nw) - 1, $sformatf("product final on beat %0d for nw %0d", beat, p.nw));
    check(got == p.expect_value, $sformatf(
          "product slot %0d reg %0d nw %0d: got %h expected %h",
          slot,
          register,
          p.nw,
          got,
          p.expect_value
          ));

    // Bound the latency by its own steps and those of the largest product ahead of it in its phase
    bound = PHASES * (2 * p.nw * rows(p.nw) + 2 * `ISK_WORDS * rows(`ISK_WORDS)) + 100;
    if (cycle - p.accept_cycle > ec_worst_latency) ec_worst_latency = cycle - p.accept_cycle;
    if (bound > ec_worst_bound) ec_worst_bound = bound;
    check(cycle - p.accept_cycle <= bound, $sformatf(
          "product slot %0d reg %0d nw %0d took %0d cycles, bound %0d",
          slot,
          register,
          p.nw,
          cycle - p.accept_cycle,
          bound
          ));
  endfunction

  // Retire the oldest long micro-op of the slot and check its effect
  function automatic void take_done(int l);
    int slot;
    int id;
    bit [`ISK_FLAGS_W-1:0] fmask;
    bit [`ISK_FLAGS_W-1:0] fval;
    slot  = m_done_slot[l*4+:4];
    fmask = m_done_fmask[l*8+:8];
    fval  = m_done_fval[l*8+:8];
    if (slot >= EC_SLOT_FIRST) begin
      ec_done_count[slot]++;
      check(fmask == '0, $sformatf("product done of slot %0d with flag mask %b", slot, fmask));
      return;
    end
    if (inflight[slot].size() == 0) begin
      check(0, $sformatf("lane %0d done for slot %0d with no long micro-op in flight", l, slot));
      return;
    end
    id = inflight[slot].pop_front();
    ops[id].done = 1;
    ops[id].done_cycle = cycle;
    ops[id].busy_done = busy_count[l];
    check(ops[id].target / 2 == l, $sformatf("done on lane %0d for %s", l, op_text(id)));
    check(fmask == ops[id].fmask && (fval & fmask) == ops[id].fval, $sformatf(
          "%s: flags mask %b value %b, expected mask %b value %b",
          op_text(
              id
          ),
          fmask,
          fval & fmask,
          ops[id].fmask,
          ops[id].fval
          ));
    case (ops[id].op)
      `ISK_UOP_LBIND, `ISK_UOP_LMVI: begin
        int least;
        least = ops[id].op == `ISK_UOP_LBIND ? 1 :
            ops[id].imm[`ISK_LI_CHECK] ? 16 : rows(ops[id].n);
        check(ops[id].beats >= least && ops[id].beats <= 16 && ops[id].last_final, $sformatf(
              "%s: %0d beats read, at least %0d expected, last final %0d",
              op_text(
                  id
              ),
              ops[id].beats,
              least,
              ops[id].last_final
              ));
        group_busy[slot][ops[id].reg_first/REG_WORDS]--;
      end
      `ISK_UOP_LMVO: begin
        check_lmvo(id);
        group_busy[slot][ops[id].reg_first/REG_WORDS]--;
      end
      default: ;
    endcase
  endfunction

  // Compare the eight registers of an LMVO with the value and the untouched words
  function automatic void check_lmvo(int id);
    bit ok;
    ok = ops[id].beats == rows(ops[id].n) && ops[id].last_final;
    for (int r = 0; r < REG_WORDS; r++) begin
      if (regs[ops[id].slot][ops[id].dst+r] != lmvo_image[id*REG_WORDS+r]) begin
        ok = 0;
        $display("  reg %0d: got      %h", ops[id].dst + r, regs[ops[id].slot][ops[id].dst+r]);
        $display("  reg %0d: expected %h", ops[id].dst + r, lmvo_image[id*REG_WORDS+r]);
      end
      lmvo_image.delete(id * REG_WORDS + r);
    end
    check(ok, $sformatf(
          "%s: %0d beats written of %0d, last final %0d, value %s",
          op_text(
              id
          ),
          ops[id].beats,
          rows(
              ops[id].n
          ),
          ops[id].last_final,
          ok ? "ok" : "wrong"
          ));
  endfunction

  // Present one micro-op per cycle, long ones only to a ready target
  always @(negedge clk) begin
    if (!rst_n) begin
      s_uop_valid = 0;
      port_held   = 0;
    end else if (!port_held) begin
      int pick;
      s_uop_valid = 0;
      pick = -1;
      for (int k = 0; k < TARGETS && pick < 0; k++) begin
        int t;
        t = (pick_start + k) % TARGETS;
        if (present_queue[t].size() != 0 && long_ready[t] &&
            (eager_pacing || cycle - last_present[t] >= 3))
          pick = t;
      end
      if (ec_queue.size() != 0 && (pick < 0 || prefer_ec)) begin
        presented_ec   = ec_queue.pop_front();
        presented_long = 0;
        drive(0, presented_ec.slot, 0, presented_ec.dst, presented_ec.srca, presented_ec.srcb, 0, 0,
              0);
        s_uop_ctx = presented_ec.ctx;
        s_uop_nw  = presented_ec.nw;
        prefer_ec = 0;
      end else if (pick >= 0) begin
        presented_id = present_queue[pick].pop_front();
        presented_long = 1;
        last_present[pick] = cycle;
        pick_start = (pick + 1) % TARGETS;
        prefer_ec = 1;
        drive(1, ops[presented_id].slot, ops[presented_id].op, ops[presented_id].dst,
              ops[presented_id].srca, ops[presented_id].srcb, ops[presented_id].imm, pick / 2,
              pick % 2);
      end
    end
  end

  function automatic void drive(bit long_op, int slot, int op, int dst, int srca, int srcb, int imm,
                                int lane, int lctx);
    s_uop_valid = 1;
    s_uop_long = long_op;
    s_uop_slot = slot;
    s_uop_op = long_op ? op : `ISK_UOP_MMUL;
    s_uop_dst = dst;
    s_uop_srca = srca;
    s_uop_srcb = srcb;
    s_uop_imm = imm;
    s_uop_lane = lane;
    s_uop_lctx = lctx;
    s_uop_ctx = 0;
    s_uop_nw = 0;
    s_uop_msel = 0;
    port_held = 1;
  endfunction

  // Readiness rules
  for (genvar t = 0; t < TARGETS; t++) begin : g_ready
    a_ready_falls_on_take :
    assert property (@(posedge clk) disable iff (!rst_n)
        long_ready[t] && !(s_uop_valid && s_uop_long && 2 * s_uop_lane + s_uop_lctx == t)
        |=> long_ready[t])
    else check(0, $sformatf("long_ready %0d fell without a take", t));
  end

  // Wait for one long micro-op, or stop the run when it hangs
  task automatic wait_op(int id);
    int guard;
    guard = 0;
    while (!ops[id].done && !aborting) begin
      @(posedge clk);
      guard++;
      if (guard > 400000) begin
        $display("FAIL: no done for %s after %0d cycles, accepted in cycle %0d", op_text(id),
                 guard, ops[id].accept_cycle);
        show_state();
        report_timeout("mmul-long");
      end
    end
  endtask

  function automatic void show_state();
    $display("long_ready %b lane_busy %b", long_ready, lane_busy);
    for (int t = 0; t < TARGETS; t++) begin
      $display("target %0d: %0d to present", t, present_queue[t].size());
    end
    for (int s = 0; s < EC_SLOT_FIRST; s++) begin
      for (int i = 0; i < inflight[s].size(); i++) begin
        $display("slot %0d in flight: %s", s, op_text(inflight[s][i]));
      end
    end
  endfunction

  task automatic wait_group(int slot, int group);
    int guard;
    guard = 0;
    while (group_busy[slot][group] != 0 && !aborting) begin
      @(posedge clk);
      guard++;
      if (guard > 400000) begin
        $display("FAIL: registers of group %0d of slot %0d never freed", group, slot);
        show_state();
        report_timeout("mmul-long");
      end
    end
  endtask

  // Long micro-op request of a job, with the value an LMVI stages or the info an LBIND reads
  typedef struct {
    int id;
    int op;
    int dst;
    int srca;
    int srcb;
    int imm;
    long_t value;
    long_t upper;
  } request_t;
  request_t requests[TARGETS][$];

  // Queue a request in program order and name its micro-op
  function automatic int request(int t, int op, int dst, int srca, int srcb, int imm,
                                 long_t value = '0, long_t upper = '0);
    request_t r;
    r.id = next_id++;
    r.op = op;
    r.dst = dst;
    r.srca = srca;
    r.srcb = srcb;
    r.imm = imm;
    r.value = value;
    r.upper = upper;
    ops[r.id] = '{default: 0};
    ops[r.id].done = aborting;
    requests[t].push_back(r);

    // Track the region's values in program order, since later picks are made before prepare runs
    case (op)
      `ISK_UOP_LBIND: begin
        for (int v = 0; v < 24; v++) begin
          defined[t][v] = 0;
          below_m[t][v] = 0;
        end
      end
      `ISK_UOP_LMVI: begin
        defined[t][dst] = 1;
        below_m[t][dst] = low_words(value, job_n[t]) < job_m[t] && dst != 0;
      end
      `ISK_UOP_LMUL, `ISK_UOP_LRMOD, `ISK_UOP_LDBL: begin
        defined[t][dst] = 1;
        below_m[t][dst] = 1;
      end
      `ISK_UOP_LCOPY: begin
        defined[t][dst] = 1;
        below_m[t][dst] = below_m[t][srca];
      end
      default: ;
    endcase
    return r.id;
  endfunction

  // Prepare each target's requests in order, since the shadow store follows program order
  for (genvar t = 0; t < TARGETS; t++) begin : g_target
    initial
      forever begin
        request_t r;
        while (requests[t].size() == 0) @(posedge clk);
        r = requests[t].pop_front();
        prepare(t, r);
      end
  end

  // Stage registers, work out the expected effect and queue the micro-op for presentation
  task automatic prepare(int t, request_t r);
    long_op_t o;
    long_t a;
    long_t b;
    long_t result;
    int slot;
    int n;
    int group;
    slot = job_slot[t];
    n = job_n[t];
    o = '{default: 0};
    o.target = t;
    o.slot = slot;
    o.op = r.op;
    o.dst = r.dst;
    o.srca = r.srca;
    o.srcb = r.srcb;
    o.imm = r.imm;
    o.n = n;
    o.reg_first = -1;
    o.reg_last = -1;

    // Take registers the way the scoreboard would
    group = -1;
    if (r.op == `ISK_UOP_LBIND) group = INFO_REG / REG_WORDS;
    else if (r.op == `ISK_UOP_LMVI || r.op == `ISK_UOP_LMVO) group = take_group(t);
    if (group >= 0) wait_group(slot, group);
    if (aborting) begin
      o.done = 1;
      ops[r.id] = o;
      return;
    end

    case (r.op)
      `ISK_UOP_LBIND: begin
        regs[slot][INFO_REG] = r.value[`ISK_REG_W-1:0];
        o.srca = INFO_REG;
        o.reg_first = INFO_REG;
        o.reg_last = INFO_REG;
      end
      `ISK_UOP_LMVI: begin
        long_t full;
        o.srca = group * REG_WORDS;
        o.reg_first = o.srca;
        o.reg_last = o.srca + REG_WORDS - 1;
        full = low_words(r.value, n) | (r.upper & ~low_words('1, n));
        for (int w = 0; w < WORDS; w++) begin
          regs[slot][o.srca+w/REG_WORDS][(w%REG_WORDS)*64+:64] = full[w*64+:64];
        end
        for (int k = 0; k < REG_WORDS; k++) regs[slot][o.srca+k][8*64+:64] = '0;
        shadow[t][r.dst] = low_words(full, n);
        if (r.imm[`ISK_LI_CHECK]) begin
          o.fmask = 1 << `ISK_FLAG_CARRY;
          o.fval[`ISK_FLAG_CARRY] = full != low_words(full, n);
        end
      end
      `ISK_UOP_LMUL: begin
        a = shadow[t][r.srca];
        b = r.imm[`ISK_LI_ONE] ? long_t'(1) : shadow[t][r.srcb];
        isk_long_ref_mont(a, b, job_m[t], n, result);
        shadow[t][r.dst] = result;
      end
      `ISK_UOP_LRMOD: begin
        isk_long_ref_rmod(job_m[t], n, result);
        shadow[t][r.dst] = result;
      end
      `ISK_UOP_LDBL: begin
        isk_long_ref_double(shadow[t][r.srca], job_m[t], n, result);
        shadow[t][r.dst] = result;
      end
      `ISK_UOP_LCOPY: begin
        shadow[t][r.dst] = shadow[t][r.srca];
      end
      `ISK_UOP_LCMP: begin
        a = shadow[t][r.srca];
        b = shadow[t][r.srcb];
        o.fmask = (1 << `ISK_FLAG_EQ) | (1 << `ISK_FLAG_LT);
        o.fval[`ISK_FLAG_EQ] = a == b;
        o.fval[`ISK_FLAG_LT] = a < b;
      end
      `ISK_UOP_LMVO: begin
        o.dst = group * REG_WORDS;
        o.reg_first = o.dst;
        o.reg_last = o.dst + REG_WORDS - 1;
        for (int k = 0; k < REG_WORDS; k++) begin
          reg_t image;
          image = regs[slot][o.dst+k];
          for (int w = 0; w < REG_WORDS; w++) begin
            if (2 * k + w / 4 < rows(n)) image[w*64+:64] = shadow[t][r.srca][(k*8+w)*64+:64];
          end
          lmvo_image[r.id*REG_WORDS+k] = image;
        end
      end
      default: ;
    endcase
    if (group >= 0) group_busy[slot][group]++;
    ops[r.id] = o;
    present_queue[t].push_back(r.id);
  endtask

  function automatic int take_group(int t);
    int g;
    g = next_group[t];
    next_group[t] = (g + 1) % GROUPS;
    return g;
  endfunction

  // Bind a long context and load m into value 0
  task automatic bind_job(int t, int slot, long_t m, int bits);
    int n;
    long_t info;
    bit [63:0] mprime;
    n = (bits + 63) / 64;
    job_slot[t] = slot;
    job_n[t] = n;
    job_m[t] = m;
    isk_long_ref_mprime(m, mprime);
    info = '0;
    info[63:0] = mprime;
    info[64+:64] = {35'd0, 13'(bits), 9'd0, 7'(n)};
    void'(request(
        t, `ISK_UOP_LBIND, 0, 0, 0, n > `ISK_LONG_HALF_WORDS ? 1 << `ISK_LI_WHOLE : 0, info
    ));
    load_value(t, 0, m, 1);
  endtask

  // Load a value through a register group
  function automatic void load_value(int t, int v, long_t value, bit check_upper,
                                     long_t upper = '0);
    void'(request(t, `ISK_UOP_LMVI, v, 0, 0, check_upper ? 1 << `ISK_LI_CHECK : 0, value, upper));
  endfunction

  // Move a value out, checked when its done arrives
  function automatic void store_value(int t, int v);
    void'(request(t, `ISK_UOP_LMVO, 0, v, 0, 0));
  endfunction

  function automatic void op2(int t, int op, int dst, int srca, int srcb, int imm = 0);
    void'(request(t, op, dst, srca, srcb, imm));
  endfunction

  // Wait until every queued micro-op of a target has reported done
  task automatic finish_job(int t);
    wait_op(request(t, `ISK_UOP_LCMP, 0, 0, 0, 0));
  endtask

  // Random modulus of N words, with the top bit set or a shorter length
  function automatic int pick_bits(int n, bit full);
    if (full) return 64 * n;
    if (n == 1) return $urandom_range(63, 2);
    return 64 * (n - 1) + $urandom_range(63, 1);
  endfunction

  // Average a chain's cycles per product and its lane's busy share
  task automatic chain_figures(int chain_ids[$], output real accept_to_done,
                               output real done_to_done, output real busy_pct);
    longint total;
    int first_id;
    int last_id;
    first_id = chain_ids[0];
    last_id = chain_ids[chain_ids.size()-1];
    total = 0;
    foreach (chain_ids[i]) total += ops[chain_ids[i]].done_cycle - ops[chain_ids[i]].accept_cycle;
    accept_to_done = real'(total) / chain_ids.size();
    done_to_done = chain_ids.size() > 1 ?
        real'(ops[last_id].done_cycle - ops[first_id].done_cycle) / (chain_ids.size() - 1) : 0.0;
    busy_pct = 100.0 * real'(ops[last_id].busy_done - ops[first_id].busy_accept) /
        real'(ops[last_id].done_cycle - ops[first_id].accept_cycle + 1);
  endtask

  // One modulus of N words: compare, R mod m, doubling, copy, products and a squaring chain
  task automatic width_job(int t, int slot, int bits, int chain, int moved);
    long_t m;
    long_t a;
    long_t b;
    int n;
    int chain_ids[$];
    real accept_to_done;
    real done_to_done;
    real busy_pct;
    n = (bits + 63) / 64;
    isk_long_ref_modulus(bits, m);
    isk_long_ref_below(m, a);
    isk_long_ref_below(m, b);
    bind_job(t, slot, m, bits);
    load_value(t, 1, a, 0);
    load_value(t, 2, b, 1);
    op2(t, `ISK_UOP_LCMP, 0, 1, 2);
    op2(t, `ISK_UOP_LCMP, 0, 2, 1);
    op2(t, `ISK_UOP_LCMP, 0, 1, 1);
    op2(t, `ISK_UOP_LCMP, 0, 2, 0);
    op2(t, `ISK_UOP_LRMOD, 3, 0, 0);
    op2(t, `ISK_UOP_LDBL, 4, 1, 0);
    op2(t, `ISK_UOP_LCOPY, 5, 1, 0);
    op2(t, `ISK_UOP_LMUL, 6, 1, 2);
    op2(t, `ISK_UOP_LMUL, 7, 2, 0, 1 << `ISK_LI_ONE);
    finish_job(t);

    // Square back to back, each offered as soon as the context takes one
    for (int k = 0; k < chain; k++) chain_ids.push_back(request(t, `ISK_UOP_LMUL, 5, 5, 5, 0));
    finish_job(t);
    chain_figures(chain_ids, accept_to_done, done_to_done, busy_pct);
    $display(
        "N %0d bits %0d: %0d squarings, %0.1f cycles accept to done, %0.1f done to done, lane busy %0.1f%%",
        n, bits, chain, accept_to_done, done_to_done, busy_pct);
    for (int v = 1; v <= 7; v++) store_value(t, v);

    // Square a few more times, moving each result out
    for (int k = 0; k < moved; k++) begin
      op2(t, `ISK_UOP_LMUL, 8 + k % 2, k == 0 ? 5 : 8 + (k + 1) % 2, k == 0 ? 5 : 8 + (k + 1) % 2);
      store_value(t, 8 + k % 2);
    end
    finish_job(t);
  endtask

  // Every N from 1 to 64, four widths at a time, one per lane
  // A single modulus per N alternates between full and shorter bit lengths over N
  task automatic test_widths(int moduli, int chain, int moved);
    eager_pacing = 1;
    for (int first = 1; first <= WORDS; first += LANES) begin
      int failed_before;
      failed_before = failed;
      for (int round = 0; round < moduli; round++) begin
        fork
          width_job(0, 0, pick_bits(first, (first + round) % 2 == 0), chain, moved);
          width_job(2, 1, pick_bits(first + 1, (first + 1 + round) % 2 == 0), chain, moved);
          width_job(4, 2, pick_bits(first + 2, (first + round) % 2 == 0), chain, moved);
          width_job(first + 3 > `ISK_LONG_HALF_WORDS ? 6 : 7, 3, pick_bits(
                    first + 3, (first + 1 + round) % 2 == 0), chain, moved);
        join
      end
      $display("widths %0d to %0d: %0d passed, %0d failed so far, %0d new failures", first,
               first + LANES - 1, passed, failed, failed - failed_before);
    end
  endtask

  // Zero, m - 1, ONE, equal and ordered compares, and destinations equal to a source
  task automatic edge_job(int t, int slot, int bits);
    long_t m;
    long_t a;
    long_t top;
    long_t zero;
    int n;
    n = (bits + 63) / 64;
    isk_long_ref_modulus(bits, m);
    isk_long_ref_below(m, a);
    top  = m - 1;
    zero = '0;
    bind_job(t, slot, m, bits);
    load_value(t, 1, zero, 0);
    load_value(t, 2, top, 0);
    load_value(t, 3, a, 0);
    op2(t, `ISK_UOP_LMUL, 4, 1, 3);
    op2(t, `ISK_UOP_LMUL, 5, 2, 2);
    op2(t, `ISK_UOP_LMUL, 6, 2, 3);
    op2(t, `ISK_UOP_LMUL, 7, 2, 0, 1 << `ISK_LI_ONE);
    op2(t, `ISK_UOP_LMUL, 8, 1, 0, 1 << `ISK_LI_ONE);
    op2(t, `ISK_UOP_LDBL, 9, 2, 0);
    op2(t, `ISK_UOP_LDBL, 10, 1, 0);
    op2(t, `ISK_UOP_LCOPY, 11, 2, 0);
    op2(t, `ISK_UOP_LCMP, 0, 2, 11);
    op2(t, `ISK_UOP_LCMP, 0, 2, 0);
    op2(t, `ISK_UOP_LCMP, 0, 0, 2);
    op2(t, `ISK_UOP_LCMP, 0, 1, 3);
    op2(t, `ISK_UOP_LCMP, 0, 0, 0);
    for (int v = 4; v <= 11; v++) store_value(t, v);

    // Write each kind over its own source
    op2(t, `ISK_UOP_LMUL, 3, 3, 2);
    op2(t, `ISK_UOP_LMUL, 2, 3, 2);
    op2(t, `ISK_UOP_LDBL, 3, 3, 0);
    op2(t, `ISK_UOP_LCOPY, 3, 3, 0);
    op2(t, `ISK_UOP_LMUL, 3, 3, 0, 1 << `ISK_LI_ONE);
    store_value(t, 2);
    store_value(t, 3);

    // Check words at and above N, and keep only the low N words
    for (int c = 0; c < 4; c++) begin
      long_t upper;
      upper = '0;
      case (c)
        0: ;
        1: if (n < WORDS) upper[n*64+:64] = 64'd1;
        2: if (n < WORDS) upper[(WORDS-1)*64+:64] = {1'b1, 63'd0};
        3: for (int w = n; w < WORDS; w++) upper[w*64+:64] = {$urandom, $urandom};
      endcase
      load_value(t, 1, a, 1, upper);
      store_value(t, 1);
    end
    finish_job(t);
  endtask

  task automatic test_edges();
    eager_pacing = 0;
    fork
      edge_job(1, 0, pick_bits(1, 1));
      edge_job(3, 1, pick_bits(2, 0));
      edge_job(5, 2, pick_bits(5, 1));
      edge_job(7, 3, pick_bits(16, 0));
    join
    $display("edges N 1, 2, 5, 16: %0d passed, %0d failed so far", passed, failed);
    fork
      edge_job(0, 0, pick_bits(17, 1));
      edge_job(2, 1, pick_bits(33, 0));
      edge_job(4, 2, pick_bits(63, 1));
      edge_job(6, 3, pick_bits(64, 0));
    join
    $display("edges N 17, 33, 63, 64: %0d passed, %0d failed so far", passed, failed);
  endtask

  // Half bindings on both contexts of a lane whose context 0 last held a whole binding
  task automatic test_rebind();
    eager_pacing = 0;
    for (int l = 0; l < LANES; l++) begin
      int failed_before;
      failed_before = failed;
      random_job(2 * l, l, pick_bits(17 + 3 * l, 1), 8);
      fork
        random_job(2 * l, l, pick_bits(4 + l, 0), 16);
        random_job(2 * l + 1, LANES + l, pick_bits(8 - l, 1), 16);
      join
      $display(
          "halves after a whole binding on lane %0d: %0d passed, %0d failed so far, %0d new failures",
          l, passed, failed, failed - failed_before);
    end
  endtask

  // Random long micro-ops over one bound context
  task automatic random_job(int t, int slot, int bits, int count);
    long_t m;
    long_t v;
    int values;
    isk_long_ref_modulus(bits, m);
    bind_job(t, slot, m, bits);
    values = job_n[t] > `ISK_LONG_W4_WORDS ? 12 : 24;
    for (int k = 1; k < 4; k++) begin
      isk_long_ref_below(m, v);
      load_value(t, k, v, 0);
    end
    for (int i = 0; i < count && !aborting; i++) begin
      int kind;
      int dst;
      int srca;
      int srcb;
      kind = $urandom_range(99);
      dst  = $urandom_range(values - 1, 1);
      srca = pick_value(t, values, 1);
      srcb = pick_value(t, values, 1);
      if (kind < 45) op2(t, `ISK_UOP_LMUL, dst, srca, srcb, $urandom_range(9) == 0);
      else if (kind < 52) op2(t, `ISK_UOP_LDBL, dst, srca, 0);
      else if (kind < 60) op2(t, `ISK_UOP_LCOPY, dst, srca, 0);
      else if (kind < 70) op2(t, `ISK_UOP_LCMP, 0, pick_value(t, values, 0), srcb);
      else if (kind < 74) op2(t, `ISK_UOP_LRMOD, dst, 0, 0);
      else if (kind < 84) begin
        isk_long_ref_below(m, v);
        load_value(t, dst, v, $urandom_range(1));
      end else store_value(t, pick_value(t, values, 0));
    end
    for (int k = 1; k < values; k++) if (defined[t][k]) store_value(t, k);
    finish_job(t);
  endtask

  // Pick a defined value, below m when asked
  function automatic int pick_value(int t, int values, bit below);
    int start;
    start = $urandom_range(values - 1);
    for (int k = 0; k < values; k++) begin
      int v;
      v = (start + k) % values;
      if (below ? below_m[t][v] : defined[t][v]) return v;
    end
    return below ? 1 : 0;
  endfunction

  // Two half bindings on every lane at once, paced as the sequencer and then back to back
  task automatic test_two_contexts();
    for (int pass = 0; pass < 2; pass++) begin
      eager_pacing = pass;
      fork
        random_job(0, 0, pick_bits($urandom_range(16, 1), 1), 40);
        random_job(1, 1, pick_bits($urandom_range(16, 1), 0), 40);
        random_job(2, 2, pick_bits(16, 1), 40);
        random_job(3, 3, pick_bits(13, 0), 40);
        random_job(4, 4, pick_bits(4, 1), 40);
        random_job(5, 5, pick_bits(1, 0), 40);
        random_job(6, 6, pick_bits(9, 0), 40);
        random_job(7, 7, pick_bits(8, 1), 40);
      join
      $display("two contexts per lane, %s pacing: %0d passed, %0d failed so far",
               pass ? "back-to-back" : "sequencer", passed, failed);
    end
  endtask

  // A whole-store binding on lane 0 beside half bindings on the other lanes
  task automatic test_whole_beside_halves();
    eager_pacing = 0;
    fork
      random_job(0, 0, pick_bits(40, 0), 24);
      random_job(2, 1, pick_bits(16, 1), 40);
      random_job(3, 2, pick_bits(11, 0), 40);
      random_job(4, 3, pick_bits(24, 1), 24);
      random_job(6, 4, pick_bits(3, 0), 40);
      random_job(7, 5, pick_bits(12, 1), 40);
    join
    $display("whole store beside halves: %0d passed, %0d failed so far", passed, failed);
  endtask

  // Load four contexts for products, p of 192 to 521 bits
  task automatic load_ec_contexts();
    int sizes[EC_CTXS] = '{256, 521, 384, 192};
    for (int c = 0; c < EC_CTXS; c++) begin
      isk_ref_rand_modulus(sizes[c], ec_m[c]);
      isk_ref_mprime(ec_m[c], ec_mprime[c]);
      ec_nw[c] = (sizes[c] + 63) / 64;
      ctx_gen[c*`ISK_GEN_W+:`ISK_GEN_W] = ctx_gen[c*`ISK_GEN_W+:`ISK_GEN_W] + 1;
    end
    for (int s = EC_SLOT_FIRST; s < SLOTS; s++) begin
      for (int r = 0; r < EC_SRC_REGS; r++) begin
        reg_t v;
        isk_ref_rand_below(ec_m[s%EC_CTXS], v);
        for (int w = ec_nw[s%EC_CTXS]; w < `ISK_WORDS; w++) v[w*64+:64] = {$urandom, $urandom};
        regs[s][r] = v;
      end
    end
  endtask

  // Queue elliptic-curve products while the flag is set
  task automatic ec_traffic(int count);
    for (int i = 0; i < count && !aborting; i++) begin
      ec_op_t p;
      int dst;
      int guard;
      p.slot = $urandom_range(SLOTS - 1, EC_SLOT_FIRST);
      p.ctx = p.slot % EC_CTXS;
      p.nw = ec_nw[p.ctx];
      p.srca = $urandom_range(EC_SRC_REGS - 1);
      p.srcb = $urandom_range(EC_SRC_REGS - 1);
      p.modulus = ec_m[p.ctx];
      dst = -1;
      guard = 0;
      while (dst < 0 && !aborting) begin
        int start;
        while (ec_queue.size() >= 2 && !aborting) @(posedge clk);
        start = $urandom_range(NREGS - EC_SRC_REGS - 1);
        for (int k = 0; k < NREGS - EC_SRC_REGS && dst < 0; k++) begin
          int r;
          r = EC_SRC_REGS + (start + k) % (NREGS - EC_SRC_REGS);
          if (!ec_dst_busy[p.slot][r]) dst = r;
        end
        if (dst < 0) @(posedge clk);
        if (++guard > 400000) report_timeout("mmul-long");
      end
      if (aborting) break;
      p.dst = dst;
      isk_ref_mont_mul(masked(regs[p.slot][p.srca], p.nw), masked(regs[p.slot][p.srcb], p.nw),
                       p.modulus, p.nw, p.expect_value);
      ec_dst_busy[p.slot][dst] = 1;
      ec_queue.push_back(p);
    end
  endtask

  // Wait until every queued product has written and reported
  task automatic ec_drain(string name);
    int guard;
    guard = 0;
    while ((ec_queue.size() != 0 || ec_pending.size() != 0 || port_held) && guard < 400000) begin
      @(posedge clk);
      guard++;
    end
    repeat (20) @(posedge clk);
    if (ec_queue.size() != 0 || ec_pending.size() != 0) begin
      $display("FAIL: %s: %0d products never finished", name, ec_queue.size() + ec_pending.size());
      report_timeout("mmul-long");
    end
    for (int s = EC_SLOT_FIRST; s < SLOTS; s++) begin
      check(ec_done_count[s] == ec_write_count[s], $sformatf(
            "%s: slot %0d has %0d products written and %0d done",
            name,
            s,
            ec_write_count[s],
            ec_done_count[s]
            ));
      ec_done_count[s]  = 0;
      ec_write_count[s] = 0;
    end
  endtask

  // Products with long traffic on every lane
  task automatic test_mixed();
    int sizes[4] = '{64, 40, 16, 7};
    int products[LANES];
    eager_pacing = 0;
    rd_ready_pct = 80;
    wr_ready_pct = 80;
    ec_worst_latency = 0;
    ec_traffic(40);
    ec_drain("products alone");
    $display("products alone: worst latency %0d cycles, bound %0d", ec_worst_latency,
             ec_worst_bound);
    ec_worst_latency = 0;
    for (int l = 0; l < LANES; l++) ec_lane_count[l] = 0;
    fork
      random_job(0, 0, pick_bits(sizes[0], 1), 12);
      random_job(2, 1, pick_bits(sizes[1], 0), 16);
      random_job(4, 2, pick_bits(sizes[2], 1), 40);
      random_job(6, 3, pick_bits(sizes[3], 0), 60);
      random_job(7, 4, pick_bits(5, 1), 60);
      ec_traffic(300);
    join
    ec_drain("products beside long traffic");
    for (int l = 0; l < LANES; l++) products[l] = ec_lane_count[l];
    $display("products beside long traffic: %0d %0d %0d %0d per lane, worst latency %0d cycles",
             products[0], products[1], products[2], products[3], ec_worst_latency);
    for (int l = 0; l < LANES; l++) begin
      check(products[l] != 0, $sformatf("no product ran on lane %0d beside its long context", l));
    end
    rd_ready_pct = 100;
    wr_ready_pct = 100;
    $display("mixed: %0d passed, %0d failed so far", passed, failed);
  endtask

  // Clear every record of work in flight
  function automatic void forget_work();
    for (int t = 0; t < TARGETS; t++) begin
      present_queue[t].delete();
      requests[t].delete();
    end
    for (int s = 0; s < SLOTS; s++) begin
      inflight[s].delete();
      for (int g = 0; g < 4; g++) group_busy[s][g] = 0;
      for (int r = 0; r < NREGS; r++) ec_dst_busy[s][r] = 0;
      ec_done_count[s]  = 0;
      ec_write_count[s] = 0;
    end
    foreach (ops[id]) ops[id].done = 1;
    lmvo_image.delete();
    ec_queue.delete();
    ec_pending.delete();
  endfunction

  // Reset in the middle of long and product traffic, then run new traffic
  task automatic test_reset();
    int wait_cycles;
    eager_pacing = 0;
    for (int round = 0; round < 3; round++) begin
      fork
        random_job(0, 0, pick_bits(48, 1), 20);
        random_job(2, 1, pick_bits(12, 0), 40);
        random_job(3, 2, pick_bits(16, 1), 40);
        random_job(5, 3, pick_bits(2, 0), 40);
        ec_traffic(100);
        begin
          repeat (3000 + 2000 * round) @(posedge clk);
          aborting = 1;
          @(negedge clk);
          rst_n = 0;
        end
      join
      repeat (4) @(posedge clk);
      forget_work();
      @(negedge clk);
      rst_n = 1;
      aborting = 0;
      wait_cycles = 0;
      while (long_ready != '1 && wait_cycles < 1000) begin
        @(posedge clk);
        wait_cycles++;
      end
      check(long_ready == '1, $sformatf(
            "long_ready %b %0d cycles after reset", long_ready, wait_cycles));
      fork
        width_job(0, 0, pick_bits(20, 0), 3, 1);
        width_job(3, 1, pick_bits(9, 1), 3, 1);
        random_job(4, 2, pick_bits(6, 1), 30);
        ec_traffic(30);
      join
      ec_drain($sformatf("after reset %0d", round));
      $display("reset round %0d: long_ready back after %0d cycles, %0d passed, %0d failed so far",
               round, wait_cycles, passed, failed);
    end
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    long_sweep = $test$plusargs("long_sweep");
    isk_long_ref_seed(seed);
    s_uop_valid = 0;
    s_uop_long = 0;
    ctx_gen = '0;
    m_rd_ready = '0;
    m_wr_ready = '0;
    next_id = 0;
    load_ec_contexts();
    rst_n = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1;
    repeat (2) @(posedge clk);
    $display("mmul-long: reset done, seed %0d%s", seed, long_sweep ? ", long sweep" : "");
    test_two_contexts();
    test_widths(long_sweep ? 2 : 1, long_sweep ? 16 : 4, long_sweep ? 3 : 2);
    test_rebind();
    test_edges();
    test_whole_beside_halves();
    test_mixed();
    test_reset();
    report_result("mmul-long");
  end

  // Watchdog
  initial begin
    repeat (40_000_000) @(posedge clk);
    report_timeout("mmul-long");
  end

endmodule
