// Operand memory model
`include "isk_defs.vh"

module isk_opm_model #(
    parameter int READY_PCT  = 70,
    parameter int RD_LATENCY = `ISK_OPM_RD_LAT
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       m_rd_valid,
    output logic                       m_rd_ready,
    input  logic [    `ISK_SLOT_W-1:0] m_rd_slot,
    input  logic [ `ISK_REG_IDX_W-1:0] m_rd_reg,
    input  logic [`ISK_BEAT_IDX_W-1:0] m_rd_beat,
    input  logic                       m_rd_final,
    output logic                       m_rd_rsp_valid,
    output logic [    `ISK_BEAT_W-1:0] m_rd_rsp_data,
    input  logic                       m_wr_valid,
    output logic                       m_wr_ready,
    input  logic [    `ISK_SLOT_W-1:0] m_wr_slot,
    input  logic [ `ISK_REG_IDX_W-1:0] m_wr_reg,
    input  logic [`ISK_BEAT_IDX_W-1:0] m_wr_beat,
    input  logic [    `ISK_BEAT_W-1:0] m_wr_data,
    input  logic                       m_wr_final
);

  localparam int SLOTS = `ISK_SLOTS;
  localparam int REGS = 1 << `ISK_REG_IDX_W;
  localparam int BEATS = `ISK_BEATS;
  localparam int REG_W = `ISK_REG_W;
  localparam int BEAT_W = `ISK_BEAT_W;
  localparam int SPAN_W = (1 << `ISK_BEAT_IDX_W) * BEAT_W;

  bit [REG_W-1:0] regs[SLOTS][REGS];
  int ready_pct;
  int final_writes;

  logic [RD_LATENCY-1:0] rsp_pipe_valid;
  logic [BEAT_W-1:0] rsp_pipe_data[RD_LATENCY];

  // Take the ready percentage from the command line
  initial begin
    final_writes = 0;
    if (!$value$plusargs("ready=%d", ready_pct)) ready_pct = READY_PCT;
  end

  // Helpers for the test sequences
  function automatic void preload(bit [`ISK_SLOT_W-1:0] slot, bit [`ISK_REG_IDX_W-1:0] index,
                                  bit [REG_W-1:0] value);
    regs[slot][index] = value;
  endfunction

  function automatic bit [REG_W-1:0] read_back(bit [`ISK_SLOT_W-1:0] slot,
                                               bit [`ISK_REG_IDX_W-1:0] index);
    return regs[slot][index];
  endfunction

  function automatic void set_ready(int pct);
    ready_pct = pct;
  endfunction

  // Draw both ready bits each cycle, read before write
  always @(posedge clk) begin
    m_rd_ready <= ($urandom_range(99) < ready_pct);
    m_wr_ready <= ($urandom_range(99) < ready_pct);
  end

  // Serve the accepted beats
  always @(posedge clk) begin
    bit [SPAN_W-1:0] span;
    bit granted;
    granted = rst_n && m_rd_valid && m_rd_ready;
    rsp_pipe_valid <= (rsp_pipe_valid << 1) | RD_LATENCY'(granted);
    for (int stage = 1; stage < RD_LATENCY; stage++) rsp_pipe_data[stage] <= rsp_pipe_data[stage-1];

    if (granted) begin
      span = SPAN_W'(regs[m_rd_slot][m_rd_reg]);
      rsp_pipe_data[0] <= span[m_rd_beat*BEAT_W+:BEAT_W];
    end

    // Write the registers at once, so that a test thread woken by the same edge reads the new value
    if (m_wr_valid && m_wr_ready) begin
      /* verilator lint_off BLKSEQ */
      span = SPAN_W'(regs[m_wr_slot][m_wr_reg]);
      span[m_wr_beat*BEAT_W+:BEAT_W] = m_wr_data;
      regs[m_wr_slot][m_wr_reg] = span[REG_W-1:0];
      if (m_wr_final) final_writes++;
      /* verilator lint_on BLKSEQ */
    end
  end

  assign m_rd_rsp_valid = rsp_pipe_valid[RD_LATENCY-1];
  assign m_rd_rsp_data  = rsp_pipe_data[RD_LATENCY-1];

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Hold requests until taken
  a_rd_hold :
  assert property (m_rd_valid && !m_rd_ready |=> m_rd_valid && $stable(
      {m_rd_slot, m_rd_reg, m_rd_beat, m_rd_final}
  ));
  a_wr_hold :
  assert property (m_wr_valid && !m_wr_ready |=> m_wr_valid && $stable(
      {m_wr_slot, m_wr_reg, m_wr_beat, m_wr_data, m_wr_final}
  ));

  // Address only the beats of a register
  a_rd_beat :
  assert property (m_rd_valid |-> int'(m_rd_beat) < BEATS);
  a_wr_beat :
  assert property (m_wr_valid |-> int'(m_wr_beat) < BEATS);

  // Answer every read after the fixed latency and never otherwise
  a_rsp_after_grant :
  assert property (m_rd_valid && m_rd_ready |-> ##RD_LATENCY m_rd_rsp_valid);
  a_rsp_from_grant :
  assert property (m_rd_rsp_valid |-> $past(m_rd_valid && m_rd_ready, RD_LATENCY));

endmodule
