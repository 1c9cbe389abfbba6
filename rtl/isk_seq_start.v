// Sequencer job start check
`include "isk_defs.vh"

module isk_seq_start #(
    parameter integer FULL_BUILD = 0
) (
    input wire clk,
    input wire rst_n,

    // job start from isk_ring
    input  wire                  s_start_valid,
    output wire                  s_start_ready,
    input  wire [`ISK_OPC_W-1:0] s_start_opcode,
    input  wire [`ISK_CTX_W-1:0] s_start_ctx,
    input  wire [           7:0] s_start_flags,

    // context state
    input wire [`ISK_CTXS*`ISK_CTX_ST_W-1:0] ctx_state,
    input wire [              `ISK_CTXS-1:0] ctx_busy,
    input wire [  `ISK_CTXS*`ISK_FORM_W-1:0] ctx_form,
    input wire [              `ISK_CTXS-1:0] ctx_eddsa,

    // checked start
    output wire                     start_fire,
    output wire [`ISK_STATUS_W-1:0] start_status,
    output wire                     start_accept,
    output wire                     start_is_load,
    output wire                     start_is_long,
    output wire [  `ISK_FORM_W-1:0] start_form,
    output wire [ `ISK_UADDR_W-1:0] entry_addr,

    // reference counting
    output wire                   m_ref_inc_valid,
    output wire [ `ISK_CTX_W-1:0] m_ref_inc_ctx,
    output wire                   m_load_begin_valid,
    output wire [ `ISK_CTX_W-1:0] m_load_begin_ctx,
    output wire [`ISK_FORM_W-1:0] m_load_begin_form
);

  // Look up the entry point
  wire entry_valid;
  wire entry_full_only;
  wire [`ISK_FMASK_W-1:0] entry_forms;

  isk_ucode_entry u_entry (
      .opcode   (s_start_opcode),
      .entry    (entry_addr),
      .valid    (entry_valid),
      .full_only(entry_full_only),
      .forms    (entry_forms)
  );

  // Check the start against the build and the context. MODEXP uses no context.
  reg ref_inc_valid_reg;
  reg [`ISK_CTX_W-1:0] ref_inc_ctx_reg;
  reg load_begin_valid_reg;
  reg [`ISK_FORM_W-1:0] load_begin_form_reg;

  assign start_fire = s_start_valid && s_start_ready;
  assign start_is_load = (s_start_opcode == `ISK_OPC_CTX_LOAD);
  assign start_is_long = (s_start_opcode == `ISK_OPC_MODEXP);
  wire [`ISK_CTX_ST_W-1:0] ctx_state_raw = ctx_state[s_start_ctx*`ISK_CTX_ST_W+:`ISK_CTX_ST_W];
  wire recent_ref = ref_inc_valid_reg && ref_inc_ctx_reg == s_start_ctx;
  wire recent_load = recent_ref && load_begin_valid_reg;

  // The context store sees last cycle's ref_inc and load_begin one cycle late, so overlay them.
  wire [`ISK_CTX_ST_W-1:0] ctx_state_now = recent_load ? `ISK_CTX_LOADING : ctx_state_raw;
  wire ctx_busy_now = ctx_busy[s_start_ctx] || recent_ref;
  wire bad_opcode = !entry_valid || (entry_full_only && FULL_BUILD == 0);

  // Match the entry's forms against the context, EDDSA standing for an EdDSA context
  wire [`ISK_FORM_W-1:0] form_now = ctx_form[s_start_ctx*`ISK_FORM_W+:`ISK_FORM_W];
  wire eddsa_now = ctx_eddsa[s_start_ctx];
  wire form_known = (form_now != `ISK_FORM_W'd3);
  wire form_ok = (form_known && entry_forms[form_now]) ||
      (eddsa_now && entry_forms[`ISK_FMASK_EDDSA]);

  // Form of the job. A CTX_LOAD takes its FORM flags and MODEXP, with no context, takes the
  // short Weierstrass form.
  assign start_form = start_is_load ? s_start_flags[`ISK_DFLAG_FORM] :
      start_is_long ? `ISK_FORM_WEIER : form_now;

  reg [`ISK_STATUS_W-1:0] status;
  always @* begin
    if (bad_opcode) begin
      status = `ISK_ST_BAD_OPCODE;
    end else if (start_is_long) begin
      status = `ISK_ST_OK;
    end else if (start_is_load) begin
      status = (ctx_state_now == `ISK_CTX_LOADING || ctx_busy_now) ? `ISK_ST_CTX_BUSY : `ISK_ST_OK;
    end else begin
      if (ctx_state_now != `ISK_CTX_VALID) status = `ISK_ST_CTX_INVALID;
      else if (!form_ok) status = `ISK_ST_FORM;
      else status = `ISK_ST_OK;
    end
  end
  assign start_status = status;
  assign start_accept = (status == `ISK_ST_OK);

  reg start_ready_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      start_ready_reg <= 1'b0;
      ref_inc_valid_reg <= 1'b0;
      ref_inc_ctx_reg <= {`ISK_CTX_W{1'b0}};
      load_begin_valid_reg <= 1'b0;
    end else begin
      start_ready_reg <= 1'b1;
      ref_inc_valid_reg <= start_fire && start_accept && !start_is_long;
      ref_inc_ctx_reg <= s_start_ctx;
      load_begin_valid_reg <= start_fire && start_accept && start_is_load;
    end
    load_begin_form_reg <= s_start_flags[`ISK_DFLAG_FORM];
  end

  assign s_start_ready = start_ready_reg;
  assign m_ref_inc_valid = ref_inc_valid_reg;
  assign m_ref_inc_ctx = ref_inc_ctx_reg;
  assign m_load_begin_valid = load_begin_valid_reg;
  assign m_load_begin_ctx = ref_inc_ctx_reg;
  assign m_load_begin_form = load_begin_form_reg;

  wire unused_flags = ^{s_start_flags[7:4], s_start_flags[1:0]};

endmodule
