// Microcoded job sequencer
`include "isk_defs.vh"
`include "isk_seq_class.vh"

module isk_seq #(
    parameter integer FULL_BUILD = 0,
    // Fewer slots serve the reduced layout only, because the ring starts any slot
    parameter integer SLOTS = `ISK_SLOTS
) (
    input wire clk,
    input wire rst_n,

    // job start from isk_ring
    input  wire                       s_start_valid,
    output wire                       s_start_ready,
    input  wire [    `ISK_SLOT_W-1:0] s_start_slot,
    input  wire [    `ISK_RING_W-1:0] s_start_ring,
    input  wire [     `ISK_OPC_W-1:0] s_start_opcode,
    input  wire [     `ISK_CTX_W-1:0] s_start_ctx,
    input  wire [`ISK_KEY_SLOT_W-1:0] s_start_key,
    input  wire [                7:0] s_start_flags,
    input  wire [                7:0] s_start_cofactor,

    // job done to isk_ring
    output wire                     m_job_done_valid,
    output wire [  `ISK_SLOT_W-1:0] m_job_done_slot,
    output wire [`ISK_STATUS_W-1:0] m_job_done_status,

    // ring abort
    input wire                  kill_valid,
    input wire [`ISK_SLOTS-1:0] kill_mask,

    // context state and reference counting
    input  wire [`ISK_CTXS*`ISK_CTX_ST_W-1:0] ctx_state,
    input  wire [              `ISK_CTXS-1:0] ctx_busy,
    input  wire [    `ISK_CTXS*`ISK_NW_W-1:0] ctx_nw_p,
    input  wire [    `ISK_CTXS*`ISK_NW_W-1:0] ctx_nw_n,
    input  wire [`ISK_CTXS*`ISK_BITLEN_W-1:0] ctx_bitlen_p,
    input  wire [`ISK_CTXS*`ISK_BITLEN_W-1:0] ctx_bitlen_n,
    input  wire [`ISK_CTXS*`ISK_ACLASS_W-1:0] ctx_aclass,
    input  wire [  `ISK_CTXS*`ISK_FORM_W-1:0] ctx_form,
    input  wire [              `ISK_CTXS-1:0] ctx_eddsa,
    output wire                               m_ref_inc_valid,
    output wire [             `ISK_CTX_W-1:0] m_ref_inc_ctx,
    output wire                               m_ref_dec_valid,
    output wire [             `ISK_CTX_W-1:0] m_ref_dec_ctx,
    output wire                               m_load_begin_valid,
    output wire [             `ISK_CTX_W-1:0] m_load_begin_ctx,
    output wire [            `ISK_FORM_W-1:0] m_load_begin_form,
    output wire                               m_load_end_valid,
    output wire [             `ISK_CTX_W-1:0] m_load_end_ctx,
    output wire                               m_load_end_ok,

    // MUL issue port
    output wire                             m_mul_valid,
    input  wire                             m_mul_ready,
    output wire [          `ISK_SLOT_W-1:0] m_mul_slot,
    output wire [           `ISK_CTX_W-1:0] m_mul_ctx,
    output wire [            `ISK_NW_W-1:0] m_mul_nw,
    output wire [       `ISK_REG_IDX_W-1:0] m_mul_dst,
    output wire [       `ISK_REG_IDX_W-1:0] m_mul_srca,
    output wire [       `ISK_REG_IDX_W-1:0] m_mul_srcb,
    output wire                             m_mul_msel,
    output wire                             m_mul_long,
    output wire [        `ISK_UOP_OP_W-1:0] m_mul_op,
    output wire [          `ISK_LIMM_W-1:0] m_mul_imm,
    output wire [          `ISK_LANE_W-1:0] m_mul_lane,
    output wire [          `ISK_LCTX_W-1:0] m_mul_lctx,
    input  wire [`ISK_LANES*`ISK_LCTXS-1:0] long_ready,

    // ALU issue port
    output wire                      m_alu_valid,
    input  wire                      m_alu_ready,
    output wire [   `ISK_SLOT_W-1:0] m_alu_slot,
    output wire [    `ISK_CTX_W-1:0] m_alu_ctx,
    output wire [     `ISK_NW_W-1:0] m_alu_nw,
    output wire [ `ISK_UOP_OP_W-1:0] m_alu_op,
    output wire [`ISK_REG_IDX_W-1:0] m_alu_dst,
    output wire [`ISK_REG_IDX_W-1:0] m_alu_srca,
    output wire [`ISK_REG_IDX_W-1:0] m_alu_srcb,
    output wire                      m_alu_msel,
    output wire [`ISK_UOP_IMM_W-1:0] m_alu_imm,

    // AUX issue port, one valid per target unit
    output wire [`ISK_AUX_UNITS-1:0] m_aux_valid,
    input  wire [`ISK_AUX_UNITS-1:0] m_aux_ready,
    output wire [   `ISK_SLOT_W-1:0] m_aux_slot,
    output wire [    `ISK_CTX_W-1:0] m_aux_ctx,
    output wire [     `ISK_NW_W-1:0] m_aux_nw,
    output wire [ `ISK_UOP_OP_W-1:0] m_aux_op,
    output wire [`ISK_REG_IDX_W-1:0] m_aux_dst,
    output wire [`ISK_REG_IDX_W-1:0] m_aux_srca,
    output wire [`ISK_REG_IDX_W-1:0] m_aux_srcb,
    output wire                      m_aux_msel,
    output wire [`ISK_UOP_IMM_W-1:0] m_aux_imm,

    // operand memory scoreboard events
    input wire [               `ISK_BANKS-1:0] s_ev_valid,
    input wire [               `ISK_BANKS-1:0] s_ev_we,
    input wire [   `ISK_BANKS*`ISK_SLOT_W-1:0] s_ev_slot,
    input wire [`ISK_BANKS*`ISK_REG_IDX_W-1:0] s_ev_reg,

    // unit completions
    input wire [              `ISK_DONE_PORTS-1:0] s_done_valid,
    input wire [  `ISK_DONE_PORTS*`ISK_SLOT_W-1:0] s_done_slot,
    input wire [`ISK_DONE_PORTS*`ISK_STATUS_W-1:0] s_done_status,
    input wire [ `ISK_DONE_PORTS*`ISK_FLAGS_W-1:0] s_done_fmask,
    input wire [ `ISK_DONE_PORTS*`ISK_FLAGS_W-1:0] s_done_fval,
    input wire [              `ISK_DONE_PORTS-1:0] s_done_idx_we,
    input wire [              `ISK_DONE_PORTS-1:0] s_done_idx_stream,
    input wire [   `ISK_DONE_PORTS*`ISK_IDX_W-1:0] s_done_idx
);

  localparam integer FETCH_PORTS = 4;
  localparam integer FETCH_JOBS = SLOTS / FETCH_PORTS;
  localparam integer UNITS = `ISK_AUX_UNITS;
  localparam integer MUL_UNITS = `ISK_SEQ_MUL_UNITS;
  localparam integer REGIONS = `ISK_LANES * `ISK_LCTXS;

  // The ring of a job and the index fields of units other than the scalar unit are not
  // needed here.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_start = ^s_start_ring;
  wire unused_done_idx = ^{s_done_idx_we, s_done_idx_stream, s_done_idx};
  /* verilator lint_on UNUSEDSIGNAL */

  // Check the start against the build and the context
  wire start_fire;
  wire [`ISK_STATUS_W-1:0] start_status;
  wire start_accept;
  wire start_is_load;
  wire start_is_long;
  wire [`ISK_FORM_W-1:0] start_form;
  wire [`ISK_UADDR_W-1:0] entry_addr;

  isk_seq_start #(
      .FULL_BUILD(FULL_BUILD)
  ) u_start (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_start_valid     (s_start_valid),
      .s_start_ready     (s_start_ready),
      .s_start_opcode    (s_start_opcode),
      .s_start_ctx       (s_start_ctx),
      .s_start_flags     (s_start_flags),
      .ctx_state         (ctx_state),
      .ctx_busy          (ctx_busy),
      .ctx_form          (ctx_form),
      .ctx_eddsa         (ctx_eddsa),
      .start_fire        (start_fire),
      .start_status      (start_status),
      .start_accept      (start_accept),
      .start_is_load     (start_is_load),
      .start_is_long     (start_is_long),
      .start_form        (start_form),
      .entry_addr        (entry_addr),
      .m_ref_inc_valid   (m_ref_inc_valid),
      .m_ref_inc_ctx     (m_ref_inc_ctx),
      .m_load_begin_valid(m_load_begin_valid),
      .m_load_begin_ctx  (m_load_begin_ctx),
      .m_load_begin_form (m_load_begin_form)
  );

  // Offers of the jobs, and the grant and port state registers returned to each job
  wire [SLOTS-1:0] mul_offer;
  wire [SLOTS-1:0] alu_offer;
  wire [SLOTS-1:0] aux_offer;
  wire [SLOTS-1:0] mul_granted;
  wire [SLOTS-1:0] alu_granted;
  wire [SLOTS-1:0] aux_granted;
  wire [SLOTS-1:0] mul_room_hint;
  wire [SLOTS-1:0] alu_room_hint;
  wire [SLOTS-1:0] aux_room_hint;
  wire [SLOTS*UNITS-1:0] aux_unit_hint;
  wire [SLOTS*MUL_UNITS-1:0] mul_unit_hint;

  // Long context binding
  wire [SLOTS-1:0] bind_request;
  wire [SLOTS-1:0] bind_whole;
  wire [SLOTS-1:0] bind_grant;
  wire [`ISK_LANE_W-1:0] bind_lane;
  wire [`ISK_LCTX_W-1:0] bind_lctx;
  wire [SLOTS-1:0] job_bound;
  wire [SLOTS-1:0] job_whole;
  wire [SLOTS*`ISK_LANE_W-1:0] job_lane;
  wire [SLOTS*`ISK_LCTX_W-1:0] job_lctx;
  // Binding views for the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [REGIONS-1:0] bind_bound;
  wire [SLOTS-1:0] bind_oldest;
  /* verilator lint_on UNUSEDSIGNAL */

  // Job arrays
  wire [SLOTS-1:0] fetch_request;
  wire [SLOTS*`ISK_UADDR_W-1:0] fetch_addr;
  wire [SLOTS-1:0] fetch_grant;
  wire [FETCH_PORTS*`ISK_UOP_W-1:0] rom_data;
  wire [SLOTS*UNITS-1:0] job_unit;
  wire [SLOTS*MUL_UNITS-1:0] job_mul_unit;
  wire [SLOTS-1:0] job_long;
  wire [SLOTS*`ISK_UOP_OP_W-1:0] job_op;
  wire [SLOTS*`ISK_REG_IDX_W-1:0] job_dst;
  wire [SLOTS*`ISK_REG_IDX_W-1:0] job_srca;
  wire [SLOTS*`ISK_REG_IDX_W-1:0] job_srcb;
  wire [SLOTS-1:0] job_msel;
  wire [SLOTS*`ISK_UOP_IMM_W-1:0] job_imm;
  wire [SLOTS*`ISK_NW_W-1:0] job_nw;
  // Scoreboard views for the bound checker and the formal harness
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SLOTS-1:0] job_writes;
  wire [SLOTS-1:0] finish_request;
  wire [SLOTS-1:0] finish_grant;
  wire [SLOTS*`ISK_STATUS_W-1:0] job_status;
  wire [SLOTS-1:0] job_took_ref;
  wire [SLOTS-1:0] job_is_load;
  wire [SLOTS*`ISK_CTX_W-1:0] job_ctx;
  wire [SLOTS-1:0] job_active;
  wire [SLOTS*`ISK_NREGS-1:0] job_pending_write;
  wire [SLOTS*`ISK_NREGS-1:0] job_pending_read_lo;
  wire [SLOTS*`ISK_NREGS-1:0] job_pending_read_hi;
  wire [SLOTS-1:0] job_flag_pending;
  wire [SLOTS-1:0] job_part_read;
  wire [SLOTS*2-1:0] job_part_group;
  wire [SLOTS*6-1:0] job_inflight;
  wire [SLOTS-1:0] job_branch_resolve;
  wire [SLOTS-1:0] job_secret;
  wire [SLOTS-1:0] job_scrub_request;
  wire [SLOTS-1:0] job_offer;
  wire [SLOTS*2-1:0] job_offer_entry;
  wire [SLOTS*2-1:0] job_cand_entry;
  wire [SLOTS*4-1:0] job_window_issued;
  /* verilator lint_on UNUSEDSIGNAL */

  // Exact port state for the bound checker. Unit readiness is tracked by the AUX port only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SLOTS-1:0] mul_arb_req;
  wire [SLOTS-1:0] alu_arb_req;
  wire [SLOTS-1:0] aux_arb_req;
  wire [SLOTS-1:0] mul_arb_grant;
  wire [SLOTS-1:0] alu_arb_grant;
  wire [SLOTS-1:0] aux_arb_grant;
  wire mul_room;
  wire alu_room;
  wire aux_room;
  wire [UNITS-1:0] aux_unit_ok;
  wire [MUL_UNITS-1:0] mul_skid_unit;
  wire alu_skid_valid;
  wire [UNITS-1:0] aux_skid_unit;
  wire [MUL_UNITS-1:0] mul_unit_ok;
  wire alu_unit_ok;
  wire [SLOTS-1:0] alu_unit_hint;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar j;
  generate
    for (j = 0; j < SLOTS; j = j + 1) begin : g_job

      wire [`ISK_NREGS-1:0] write_hits;
      wire [`ISK_NREGS-1:0] read_hits;
      wire [3:0] done_count;
      wire done_kill;
      wire [`ISK_STATUS_W-1:0] done_status;
      wire [`ISK_FLAGS_W-1:0] done_fmask;
      wire [`ISK_FLAGS_W-1:0] done_fval;
      wire scal_done;
      wire [2:0] lane_done_count;

      isk_seq_events #(
          .SLOT(j)
      ) u_events (
          .s_ev_valid     (s_ev_valid),
          .s_ev_we        (s_ev_we),
          .s_ev_slot      (s_ev_slot),
          .s_ev_reg       (s_ev_reg),
          .s_done_valid   (s_done_valid),
          .s_done_slot    (s_done_slot),
          .s_done_status  (s_done_status),
          .s_done_fmask   (s_done_fmask),
          .s_done_fval    (s_done_fval),
          .event_write    (write_hits),
          .event_read     (read_hits),
          .done_count     (done_count),
          .done_kill      (done_kill),
          .done_status    (done_status),
          .done_fmask     (done_fmask),
          .done_fval      (done_fval),
          .scal_done      (scal_done),
          .lane_done_count(lane_done_count)
      );

      // Take digit indices from the scalar unit only, the one unit that reports them
      wire scal_idx_we = scal_done && s_done_idx_we[`ISK_DONE_SCAL];
      wire scal_stream = s_done_idx_stream[`ISK_DONE_SCAL];
      wire [`ISK_IDX_W-1:0] scal_idx = s_done_idx[`ISK_DONE_SCAL*`ISK_IDX_W+:`ISK_IDX_W];
      wire [1:0] done_idx_we = {scal_idx_we && scal_stream, scal_idx_we && !scal_stream};

      isk_seq_job #(
          .FULL_BUILD(FULL_BUILD)
      ) u_job (
          .clk            (clk),
          .rst_n          (rst_n),
          .start_valid    (start_fire && s_start_slot == j),
          .start_accept   (start_accept),
          .start_status   (start_status),
          .start_entry    (entry_addr),
          .start_is_load  (start_is_load),
          .start_is_long  (start_is_long),
          .start_ctx      (s_start_ctx),
          .start_key      (s_start_key),
          .start_flags    (s_start_flags),
          .start_form     (start_form),
          .start_cofactor (s_start_cofactor),
          .kill           (kill_valid && kill_mask[j]),
          .ctx_nw_p       (ctx_nw_p),
          .ctx_nw_n       (ctx_nw_n),
          .ctx_bitlen_p   (ctx_bitlen_p),
          .ctx_bitlen_n   (ctx_bitlen_n),
          .ctx_aclass     (ctx_aclass),
          .fetch_request  (fetch_request[j]),
          .fetch_addr     (fetch_addr[j*`ISK_UADDR_W+:`ISK_UADDR_W]),
          .fetch_grant    (fetch_grant[j]),
          .rom_data       (rom_data[(j%FETCH_PORTS)*`ISK_UOP_W+:`ISK_UOP_W]),
          .event_write    (write_hits),
          .event_read     (read_hits),
          .done_count     (done_count),
          .done_kill      (done_kill),
          .done_status    (done_status),
          .done_fmask     (done_fmask),
          .done_fval      (done_fval),
          .done_idx_we    (done_idx_we),
          .done_idx0      (scal_idx),
          .done_idx1      (scal_idx),
          .scal_done      (scal_done),
          .lane_done_count(lane_done_count),
          .bind_request   (bind_request[j]),
          .bind_whole     (bind_whole[j]),
          .bind_grant     (bind_grant[j]),
          .bind_lane      (bind_lane),
          .bind_lctx      (bind_lctx),
          .job_bound      (job_bound[j]),
          .job_whole      (job_whole[j]),
          .job_lane       (job_lane[j*`ISK_LANE_W+:`ISK_LANE_W]),
          .job_lctx       (job_lctx[j*`ISK_LCTX_W+:`ISK_LCTX_W]),
          .mul_free       (mul_room_hint[j]),
          .mul_ready      (mul_unit_hint[j*MUL_UNITS+:MUL_UNITS]),
          .alu_free       (alu_room_hint[j]),
          .aux_free       (aux_room_hint[j]),
          .aux_ready      (aux_unit_hint[j*UNITS+:UNITS]),
          .request_mul    (mul_offer[j]),
          .request_alu    (alu_offer[j]),
          .request_aux    (aux_offer[j]),
          .issue_unit     (job_unit[j*UNITS+:UNITS]),
          .issue_mul_unit (job_mul_unit[j*MUL_UNITS+:MUL_UNITS]),
          .issue_long     (job_long[j]),
          .issue_op       (job_op[j*`ISK_UOP_OP_W+:`ISK_UOP_OP_W]),
          .issue_dst      (job_dst[j*`ISK_REG_IDX_W+:`ISK_REG_IDX_W]),
          .issue_srca     (job_srca[j*`ISK_REG_IDX_W+:`ISK_REG_IDX_W]),
          .issue_srcb     (job_srcb[j*`ISK_REG_IDX_W+:`ISK_REG_IDX_W]),
          .issue_msel     (job_msel[j]),
          .issue_imm      (job_imm[j*`ISK_UOP_IMM_W+:`ISK_UOP_IMM_W]),
          .issue_nw       (job_nw[j*`ISK_NW_W+:`ISK_NW_W]),
          .issue_writes   (job_writes[j]),
          .grant          (mul_granted[j] || alu_granted[j] || aux_granted[j]),
          .finish_request (finish_request[j]),
          .finish_ack     (finish_grant[j]),
          .job_status     (job_status[j*`ISK_STATUS_W+:`ISK_STATUS_W]),
          .job_took_ref   (job_took_ref[j]),
          .job_is_load    (job_is_load[j]),
          .job_ctx        (job_ctx[j*`ISK_CTX_W+:`ISK_CTX_W]),
          .job_active     (job_active[j]),
          .pending_write  (job_pending_write[j*`ISK_NREGS+:`ISK_NREGS]),
          .pending_read_lo(job_pending_read_lo[j*`ISK_NREGS+:`ISK_NREGS]),
          .pending_read_hi(job_pending_read_hi[j*`ISK_NREGS+:`ISK_NREGS]),
          .flag_pending   (job_flag_pending[j]),
          .part_read_busy (job_part_read[j]),
          .part_read_group(job_part_group[j*2+:2]),
          .inflight       (job_inflight[j*6+:6]),
          .branch_resolve (job_branch_resolve[j]),
          .job_secret     (job_secret[j]),
          .scrub_request  (job_scrub_request[j]),
          .offer          (job_offer[j]),
          .offer_entry    (job_offer_entry[j*2+:2]),
          .cand_entry     (job_cand_entry[j*2+:2]),
          .window_issued  (job_window_issued[j*4+:4])
      );
    end
  endgenerate

  // Fetch ports, each serving the slots with the same low index bits
  genvar f;
  genvar n;
  generate
    for (f = 0; f < FETCH_PORTS; f = f + 1) begin : g_fetch
      wire [FETCH_JOBS-1:0] request;
      wire [FETCH_JOBS-1:0] grant;
      reg [`ISK_UADDR_W-1:0] addr;
      integer m;

      for (n = 0; n < FETCH_JOBS; n = n + 1) begin : g_member
        assign request[n] = fetch_request[n*FETCH_PORTS+f];
        assign fetch_grant[n*FETCH_PORTS+f] = grant[n];
      end

      isk_rr_arb #(
          .WIDTH(FETCH_JOBS)
      ) u_arb (
          .clk    (clk),
          .rst_n  (rst_n),
          .request(request),
          .grant  (grant)
      );

      // Select the granted fetch address
      always @* begin
        addr = {`ISK_UADDR_W{1'b0}};
        for (m = 0; m < FETCH_JOBS; m = m + 1) begin
          if (grant[m]) begin
            addr = addr | fetch_addr[(m*FETCH_PORTS+f)*`ISK_UADDR_W+:`ISK_UADDR_W];
          end
        end
      end

      isk_ucode_rom u_rom (
          .clk (clk),
          .addr(addr),
          .data(rom_data[f*`ISK_UOP_W+:`ISK_UOP_W])
      );
    end
  endgenerate

  // Issue ports
  localparam integer COMMON_W = `ISK_SLOT_W + `ISK_CTX_W + `ISK_NW_W + 3 * `ISK_REG_IDX_W + 1;
  localparam integer MUL_PAYLOAD_W = COMMON_W + 1 + `ISK_UOP_OP_W + `ISK_LIMM_W + `ISK_LANE_W +
      `ISK_LCTX_W;
  localparam integer ALU_PAYLOAD_W = COMMON_W + `ISK_UOP_OP_W + `ISK_UOP_IMM_W;
  localparam integer AUX_PAYLOAD_W = ALU_PAYLOAD_W;

  wire [SLOTS*MUL_PAYLOAD_W-1:0] mul_offer_payload;
  wire [SLOTS*ALU_PAYLOAD_W-1:0] alu_offer_payload;
  wire [SLOTS*AUX_PAYLOAD_W-1:0] aux_offer_payload;

  // Gather each job's payloads
  generate
    for (j = 0; j < SLOTS; j = j + 1) begin : g_payload
      localparam [`ISK_SLOT_W-1:0] SLOT = j;
      wire [COMMON_W-1:0] common = {
        SLOT,
        job_ctx[j*`ISK_CTX_W+:`ISK_CTX_W],
        job_nw[j*`ISK_NW_W+:`ISK_NW_W],
        job_dst[j*`ISK_REG_IDX_W+:`ISK_REG_IDX_W],
        job_srca[j*`ISK_REG_IDX_W+:`ISK_REG_IDX_W],
        job_srcb[j*`ISK_REG_IDX_W+:`ISK_REG_IDX_W],
        job_msel[j]
      };
      wire [ALU_PAYLOAD_W-1:0] full = {
        common, job_op[j*`ISK_UOP_OP_W+:`ISK_UOP_OP_W], job_imm[j*`ISK_UOP_IMM_W+:`ISK_UOP_IMM_W]
      };
      wire [MUL_PAYLOAD_W-1:0] mul = {
        common,
        job_long[j],
        job_op[j*`ISK_UOP_OP_W+:`ISK_UOP_OP_W],
        job_imm[j*`ISK_UOP_IMM_W+:`ISK_LIMM_W],
        job_lane[j*`ISK_LANE_W+:`ISK_LANE_W],
        job_lctx[j*`ISK_LCTX_W+:`ISK_LCTX_W]
      };
      assign mul_offer_payload[j*MUL_PAYLOAD_W+:MUL_PAYLOAD_W] = mul;
      assign alu_offer_payload[j*ALU_PAYLOAD_W+:ALU_PAYLOAD_W] = full;
      assign aux_offer_payload[j*AUX_PAYLOAD_W+:AUX_PAYLOAD_W] = full;
    end
  endgenerate

  // Arbitrate and buffer the MUL port. Short products go to any lane and take no wait for a
  // ready. A long micro-op goes to its long context, which must take it when presented, so that
  // it never holds the port. isk_mmul is ready for a long micro-op exactly when its target is.
  localparam [MUL_UNITS-1:0] MUL_FREE = {{(MUL_UNITS - 1) {1'b0}}, 1'b1};
  wire [MUL_PAYLOAD_W-1:0] mul_payload;
  wire [MUL_UNITS-1:0] mul_valid;

  isk_seq_issue #(
      .JOBS      (SLOTS),
      .PAYLOAD_W (MUL_PAYLOAD_W),
      .UNITS     (MUL_UNITS),
      .FREE_UNITS(MUL_FREE)
  ) u_mul_issue (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_request  (mul_offer),
      .s_unit     (job_mul_unit),
      .s_payload  (mul_offer_payload),
      .granted    (mul_granted),
      .room_hint  (mul_room_hint),
      .unit_hint  (mul_unit_hint),
      .m_valid    (mul_valid),
      .m_ready    ({long_ready, m_mul_ready}),
      .m_payload  (mul_payload),
      .arb_request(mul_arb_req),
      .arb_grant  (mul_arb_grant),
      .room       (mul_room),
      .skid_unit  (mul_skid_unit),
      .unit_ok    (mul_unit_ok)
  );

  assign m_mul_valid = |mul_valid;
  assign {m_mul_slot, m_mul_ctx, m_mul_nw, m_mul_dst, m_mul_srca, m_mul_srcb, m_mul_msel,
          m_mul_long, m_mul_op, m_mul_imm, m_mul_lane, m_mul_lctx} = mul_payload;

  // Arbitrate and buffer the ALU port
  wire [ALU_PAYLOAD_W-1:0] alu_payload;

  isk_seq_issue #(
      .JOBS     (SLOTS),
      .PAYLOAD_W(ALU_PAYLOAD_W),
      .UNITS    (1)
  ) u_alu_issue (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_request  (alu_offer),
      .s_unit     ({SLOTS{1'b1}}),
      .s_payload  (alu_offer_payload),
      .granted    (alu_granted),
      .room_hint  (alu_room_hint),
      .unit_hint  (alu_unit_hint),
      .m_valid    (m_alu_valid),
      .m_ready    (m_alu_ready),
      .m_payload  (alu_payload),
      .arb_request(alu_arb_req),
      .arb_grant  (alu_arb_grant),
      .room       (alu_room),
      .skid_unit  (alu_skid_valid),
      .unit_ok    (alu_unit_ok)
  );

  assign {m_alu_slot, m_alu_ctx, m_alu_nw, m_alu_dst, m_alu_srca, m_alu_srcb, m_alu_msel,
          m_alu_op, m_alu_imm} = alu_payload;

  // Arbitrate and buffer the AUX port, with the target unit held in place of a valid bit
  wire [AUX_PAYLOAD_W-1:0] aux_payload;

  isk_seq_issue #(
      .JOBS     (SLOTS),
      .PAYLOAD_W(AUX_PAYLOAD_W),
      .UNITS    (UNITS)
  ) u_aux_issue (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_request  (aux_offer),
      .s_unit     (job_unit),
      .s_payload  (aux_offer_payload),
      .granted    (aux_granted),
      .room_hint  (aux_room_hint),
      .unit_hint  (aux_unit_hint),
      .m_valid    (m_aux_valid),
      .m_ready    (m_aux_ready),
      .m_payload  (aux_payload),
      .arb_request(aux_arb_req),
      .arb_grant  (aux_arb_grant),
      .room       (aux_room),
      .skid_unit  (aux_skid_unit),
      .unit_ok    (aux_unit_ok)
  );

  assign {m_aux_slot, m_aux_ctx, m_aux_nw, m_aux_dst, m_aux_srca, m_aux_srcb, m_aux_msel,
          m_aux_op, m_aux_imm} = aux_payload;

  // Bind long contexts and release them at job done
  isk_seq_bind #(
      .SLOTS(SLOTS)
  ) u_bind (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_request      (bind_request),
      .s_whole        (bind_whole),
      .grant          (bind_grant),
      .grant_lane     (bind_lane),
      .grant_lctx     (bind_lctx),
      .s_release      (finish_grant & job_bound),
      .s_release_lane (job_lane),
      .s_release_lctx (job_lctx),
      .s_release_whole(job_whole),
      .bound          (bind_bound),
      .oldest         (bind_oldest)
  );

  // Report one finished job per cycle
  isk_rr_arb #(
      .WIDTH(SLOTS)
  ) u_finish_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(finish_request),
      .grant  (finish_grant)
  );

  reg [`ISK_SLOT_W-1:0] finish_slot;
  integer t;
  always @* begin
    finish_slot = {`ISK_SLOT_W{1'b0}};
    for (t = 0; t < SLOTS; t = t + 1) begin
      if (finish_grant[t]) finish_slot = finish_slot | t[`ISK_SLOT_W-1:0];
    end
  end

  reg job_done_valid_reg;
  reg [`ISK_SLOT_W-1:0] job_done_slot_reg;
  reg [`ISK_STATUS_W-1:0] job_done_status_reg;
  reg ref_dec_valid_reg;
  reg load_end_valid_reg;
  reg [`ISK_CTX_W-1:0] done_ctx_reg;
  wire finish_any = |finish_grant;
  always @(posedge clk) begin
    if (!rst_n) begin
      job_done_valid_reg <= 1'b0;
      ref_dec_valid_reg  <= 1'b0;
      load_end_valid_reg <= 1'b0;
    end else begin
      job_done_valid_reg <= finish_any;
      ref_dec_valid_reg  <= finish_any && job_took_ref[finish_slot];
      load_end_valid_reg <= finish_any && job_took_ref[finish_slot] && job_is_load[finish_slot];
    end
    job_done_slot_reg   <= finish_slot;
    job_done_status_reg <= job_status[finish_slot*`ISK_STATUS_W+:`ISK_STATUS_W];
    done_ctx_reg        <= job_ctx[finish_slot*`ISK_CTX_W+:`ISK_CTX_W];
  end

  assign m_job_done_valid = job_done_valid_reg;
  assign m_job_done_slot = job_done_slot_reg;
  assign m_job_done_status = job_done_status_reg;
  assign m_ref_dec_valid = ref_dec_valid_reg;
  assign m_ref_dec_ctx = done_ctx_reg;
  assign m_load_end_valid = load_end_valid_reg;
  assign m_load_end_ctx = done_ctx_reg;
  assign m_load_end_ok = (job_done_status_reg == `ISK_ST_OK);

endmodule
