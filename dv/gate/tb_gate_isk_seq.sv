// Sequencer gate-level reset test
`timescale 1ns / 10ps
`include "isk_defs.vh"

module tb_gate_isk_seq;

  localparam integer CYCLES = 400;
  localparam integer RESET_CYCLES = 8;
  localparam integer CTXS = `ISK_CTXS;
  localparam integer BANKS = `ISK_BANKS;
  localparam integer PORTS = `ISK_DONE_PORTS;
  localparam integer AUX = `ISK_AUX_UNITS;
  localparam integer SLOT_W = `ISK_SLOT_W;
  localparam integer REG_W = `ISK_REG_IDX_W;
  localparam integer OPS = 64;
  localparam integer JOBS = 4;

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
  wire                           m_ref_inc_valid;
  wire [         `ISK_CTX_W-1:0] m_ref_inc_ctx;
  wire                           m_ref_dec_valid;
  wire [         `ISK_CTX_W-1:0] m_ref_dec_ctx;
  wire                           m_load_begin_valid;
  wire [         `ISK_CTX_W-1:0] m_load_begin_ctx;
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
      .m_ref_inc_valid   (m_ref_inc_valid),
      .m_ref_inc_ctx     (m_ref_inc_ctx),
      .m_ref_dec_valid   (m_ref_dec_valid),
      .m_ref_dec_ctx     (m_ref_dec_ctx),
      .m_load_begin_valid(m_load_begin_valid),
      .m_load_begin_ctx  (m_load_begin_ctx),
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
`endif

  // Issued micro-ops, answered in order
  reg [SLOT_W-1:0] op_slot[0:OPS-1];
  reg [REG_W-1:0] op_dst[0:OPS-1];
  reg [REG_W-1:0] op_srca[0:OPS-1];
  reg [REG_W-1:0] op_srcb[0:OPS-1];
  integer op_port[0:OPS-1];
  integer op_head;
  integer op_tail;
  integer op_phase;
  integer lane_next;
  integer job_index;
  integer unit;
  integer bank;

  // Record one accepted micro-op
  task take_op;
    input [SLOT_W-1:0] slot;
    input [REG_W-1:0] dst;
    input [REG_W-1:0] srca;
    input [REG_W-1:0] srcb;
    input integer port;
    begin
      op_slot[op_tail%OPS] = slot;
      op_dst[op_tail%OPS]  = dst;
      op_srca[op_tail%OPS] = srca;
      op_srcb[op_tail%OPS] = srcb;
      op_port[op_tail%OPS] = port;
      op_tail              = op_tail + 1;
    end
  endtask

  // Dump every output of one cycle
  task dump_outputs;
    begin
      $fdisplay(dump_fd, {
                "%0d s_start_ready=%b m_job_done_valid=%b m_job_done_slot=%b m_job_done_status=%b",
                " m_ref_inc_valid=%b m_ref_inc_ctx=%b m_ref_dec_valid=%b m_ref_dec_ctx=%b",
                " m_load_begin_valid=%b m_load_begin_ctx=%b m_load_end_valid=%b m_load_end_ctx=%b",
                " m_load_end_ok=%b m_mul_valid=%b m_mul_slot=%b m_mul_ctx=%b m_mul_nw=%b",
                " m_mul_dst=%b m_mul_srca=%b m_mul_srcb=%b m_mul_msel=%b m_alu_valid=%b",
                " m_alu_slot=%b m_alu_ctx=%b m_alu_nw=%b m_alu_op=%b m_alu_dst=%b m_alu_srca=%b",
                " m_alu_srcb=%b m_alu_msel=%b m_alu_imm=%b m_aux_valid=%b m_aux_slot=%b",
                " m_aux_ctx=%b m_aux_nw=%b m_aux_op=%b m_aux_dst=%b m_aux_srca=%b m_aux_srcb=%b",
                " m_aux_msel=%b m_aux_imm=%b"}, cycle, s_start_ready, m_job_done_valid,
                m_job_done_slot, m_job_done_status, m_ref_inc_valid, m_ref_inc_ctx,
                m_ref_dec_valid, m_ref_dec_ctx, m_load_begin_valid, m_load_begin_ctx,
                m_load_end_valid, m_load_end_ctx, m_load_end_ok, m_mul_valid, m_mul_slot,
                m_mul_ctx, m_mul_nw, m_mul_dst, m_mul_srca, m_mul_srcb, m_mul_msel, m_alu_valid,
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

  // Start four jobs: two field operations, an unknown opcode and a context load
  task start_jobs;
    begin
      if (!s_start_valid || s_start_ready) begin
        s_start_valid <= #DRIVE_LAG 1'b0;
        if (job_index < JOBS && cycle >= RESET_CYCLES + 4 + 12 * job_index) begin
          s_start_valid <= #DRIVE_LAG 1'b1;
          s_start_slot <= #DRIVE_LAG 3 + 2 * job_index;
          s_start_ring <= #DRIVE_LAG job_index;
          s_start_opcode <= #DRIVE_LAG(job_index == 0) ? 8'h12 : (job_index == 1) ? 8'h10 :
              (job_index == 2) ? 8'h7f : 8'h01;
          s_start_ctx <= #DRIVE_LAG(job_index == 3) ? 4'd4 : 4'd2;
          s_start_key <= #DRIVE_LAG 5'd0;
          s_start_flags <= #DRIVE_LAG 8'h00;
          job_index = job_index + 1;
        end
      end
    end
  endtask

  // Answer each micro-op with its reads, its write and its completion
  task respond;
    begin
      if (m_mul_valid && m_mul_ready) begin
        take_op(m_mul_slot, m_mul_dst, m_mul_srca, m_mul_srcb, `ISK_DONE_LANE0 + lane_next);
        lane_next = (lane_next + 1) % 4;
      end
      if (m_alu_valid && m_alu_ready) begin
        take_op(m_alu_slot, m_alu_dst, m_alu_srca, m_alu_srcb, `ISK_DONE_ALU);
      end
      for (unit = 0; unit < AUX; unit = unit + 1) begin
        if (m_aux_valid[unit] && m_aux_ready[unit]) begin
          take_op(m_aux_slot, m_aux_dst, m_aux_srca, m_aux_srcb, `ISK_DONE_DMA + unit);
        end
      end

      s_ev_valid   <= #DRIVE_LAG{BANKS{1'b0}};
      s_done_valid <= #DRIVE_LAG{PORTS{1'b0}};
      if (op_head != op_tail && random_reg[1]) begin
        if (op_phase < 2) begin
          bank = ((op_phase == 0 ? op_srca[op_head%OPS] : op_srcb[op_head%OPS]) +
                  op_slot[op_head%OPS]) % BANKS;
          s_ev_valid <= #DRIVE_LAG 4'b0001 << bank;
          s_ev_we <= #DRIVE_LAG 4'b0000;
          s_ev_slot <= #DRIVE_LAG{BANKS{op_slot[op_head%OPS]}};
          s_ev_reg <= #DRIVE_LAG{BANKS{op_phase == 0 ? op_srca[op_head%OPS] : op_srcb[op_head%OPS]}};
          op_phase = op_phase + 1;
        end else begin
          bank = (op_dst[op_head%OPS] + op_slot[op_head%OPS]) % BANKS;
          s_ev_valid <= #DRIVE_LAG 4'b0001 << bank;
          s_ev_we <= #DRIVE_LAG 4'b1111;
          s_ev_slot <= #DRIVE_LAG{BANKS{op_slot[op_head%OPS]}};
          s_ev_reg <= #DRIVE_LAG{BANKS{op_dst[op_head%OPS]}};
          s_done_valid <= #DRIVE_LAG 10'b1 << op_port[op_head%OPS];
          s_done_slot <= #DRIVE_LAG{PORTS{op_slot[op_head%OPS]}};
          s_done_status <= #DRIVE_LAG{PORTS{4'd0}};
          s_done_fmask <= #DRIVE_LAG{PORTS{8'h01}};
          s_done_fval <= #DRIVE_LAG{PORTS{random_reg[9:2]}};
          op_phase = 0;
          op_head  = op_head + 1;
        end
      end

      m_mul_ready <= #DRIVE_LAG random_reg[10] | random_reg[11];
      m_alu_ready <= #DRIVE_LAG random_reg[12] | random_reg[13];
      m_aux_ready <= #DRIVE_LAG random_reg[20:16] | random_reg[25:21];
    end
  endtask

  // Drive reset and the transactions
  initial begin
    open_dump;
    op_head = 0;
    op_tail = 0;
    op_phase = 0;
    lane_next = 0;
    job_index = 0;
    rst_n = 1'b0;
    s_start_valid = 0;
    s_start_slot = 0;
    s_start_ring = 0;
    s_start_opcode = 0;
    s_start_ctx = 0;
    s_start_key = 0;
    s_start_flags = 0;
    kill_valid = 0;
    kill_mask = 0;
    ctx_state = {{11{`ISK_CTX_INVALID}}, `ISK_CTX_INVALID, {3{`ISK_CTX_VALID}}, `ISK_CTX_INVALID};
    ctx_busy = 0;
    ctx_nw_p = {CTXS{4'd4}};
    ctx_nw_n = {CTXS{4'd4}};
    ctx_bitlen_p = {CTXS{10'd256}};
    ctx_bitlen_n = {CTXS{10'd256}};
    ctx_aclass = 0;
    m_mul_ready = 0;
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
    $display("gate: isk_seq from X through %0d reset cycles", RESET_CYCLES);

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
        respond;
        start_jobs;
      end
      random_reg = random_next(random_reg);
      if (cycle % 100 == 0) begin
        $display("gate: cycle %0d", cycle);
      end
    end
    finish_test;
  end

endmodule
