// Multiplier lane gate-level reset test
`timescale 1ns / 10ps
`include "isk_defs.vh"

module tb_gate_isk_mmul_lane;

  localparam integer CYCLES = 120;
  localparam integer RESET_CYCLES = 8;
  localparam integer WORD_W = 64;
  localparam integer CHUNK_WORDS = 4;
  localparam integer MAX_WORDS = 9;
  localparam integer CTXS = 16;
  localparam integer GEN_W = 4;
  localparam integer RD_LAT = 3;
  localparam integer MOD_LAT = 2;
  localparam integer UOPS = 3;

  `include "isk_gate_tb.svh"

  // DUT ports
  reg                           s_uop_valid;
  wire                          s_uop_ready;
  reg  [                   3:0] s_uop_slot;
  reg  [                   3:0] s_uop_ctx;
  reg  [                   3:0] s_uop_nw;
  reg  [                   4:0] s_uop_dst;
  reg  [                   4:0] s_uop_srca;
  reg  [                   4:0] s_uop_srcb;
  reg                           s_uop_msel;
  wire                          lane_idle;
  reg  [        CTXS*GEN_W-1:0] ctx_gen;
  wire                          m_mod_valid;
  reg                           m_mod_ready;
  wire [                   3:0] m_mod_ctx;
  wire                          m_mod_msel;
  reg  [  WORD_W*MAX_WORDS-1:0] m_mod_m;
  reg  [            WORD_W-1:0] m_mod_mprime;
  wire                          m_rd_valid;
  reg                           m_rd_ready;
  wire [                   3:0] m_rd_slot;
  wire [                   4:0] m_rd_reg;
  wire [                   1:0] m_rd_beat;
  wire                          m_rd_final;
  reg                           m_rd_rsp_valid;
  reg  [WORD_W*CHUNK_WORDS-1:0] m_rd_rsp_data;
  wire                          m_wr_valid;
  reg                           m_wr_ready;
  wire [                   3:0] m_wr_slot;
  wire [                   4:0] m_wr_reg;
  wire [                   1:0] m_wr_beat;
  wire [WORD_W*CHUNK_WORDS-1:0] m_wr_data;
  wire                          m_wr_final;
  wire                          m_done_valid;
  wire [                   3:0] m_done_slot;
  wire                          lane_busy;

  isk_mmul_lane dut (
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
      .lane_idle     (lane_idle),
      .ctx_gen       (ctx_gen),
      .m_mod_valid   (m_mod_valid),
      .m_mod_ready   (m_mod_ready),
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
      .lane_busy     (lane_busy)
  );

`ifdef ISK_GATE_NETLIST
  `include "isk_gate_flops.svh"
`else
  task check_flops;
    begin
    end
  endtask
`endif

  // Responder state
  reg [RD_LAT-1:0] rsp_pipe;
  reg [WORD_W*CHUNK_WORDS-1:0] rsp_data_pipe[0:RD_LAT-1];
  reg [MOD_LAT-1:0] mod_pipe;
  integer uop_index;
  integer step;

  // Dump every output of one cycle
  task dump_outputs;
    begin
      $fdisplay(dump_fd, {
                "%0d s_uop_ready=%b lane_idle=%b m_mod_valid=%b m_mod_ctx=%b m_mod_msel=%b",
                " m_rd_valid=%b m_rd_slot=%b m_rd_reg=%b m_rd_beat=%b m_rd_final=%b",
                " m_wr_valid=%b m_wr_slot=%b m_wr_reg=%b m_wr_beat=%b m_wr_data=%b",
                " m_wr_final=%b m_done_valid=%b m_done_slot=%b lane_busy=%b"}, cycle, s_uop_ready,
                lane_idle, m_mod_valid, m_mod_ctx, m_mod_msel, m_rd_valid, m_rd_slot, m_rd_reg,
                m_rd_beat, m_rd_final, m_wr_valid, m_wr_slot, m_wr_reg, m_wr_beat, m_wr_data,
                m_wr_final, m_done_valid, m_done_slot, lane_busy);
    end
  endtask

  // Check the outputs defined after reset
  task check_reset_outputs;
    begin
      check_known("s_uop_ready", !$isunknown(s_uop_ready));
      check_known("lane_idle", !$isunknown(lane_idle));
      check_low("m_mod_valid", m_mod_valid);
      check_low("m_rd_valid", m_rd_valid);
      check_low("m_wr_valid", m_wr_valid);
      check_low("m_done_valid", m_done_valid);
      check_low("lane_busy", lane_busy);
    end
  endtask

  // Issue three products of three and four words
  task issue;
    begin
      if (!s_uop_valid || s_uop_ready) begin
        s_uop_valid <= #DRIVE_LAG 1'b0;
        if (uop_index < UOPS && cycle >= RESET_CYCLES + 4 + 6 * uop_index) begin
          s_uop_valid <= #DRIVE_LAG 1'b1;
          s_uop_slot  <= #DRIVE_LAG 2 + uop_index;
          s_uop_ctx   <= #DRIVE_LAG 1 + uop_index;
          s_uop_nw    <= #DRIVE_LAG(uop_index == 1) ? 4'd3 : 4'd4;
          s_uop_dst   <= #DRIVE_LAG 8 + uop_index;
          s_uop_srca  <= #DRIVE_LAG 1 + uop_index;
          s_uop_srcb  <= #DRIVE_LAG 4 + uop_index;
          s_uop_msel  <= #DRIVE_LAG uop_index[0];
          uop_index = uop_index + 1;
        end
      end
    end
  endtask

  // Answer modulus fetches and operand reads after their latencies
  task respond;
    begin
      mod_pipe = {mod_pipe[MOD_LAT-2:0], m_mod_valid & m_mod_ready};
      m_mod_ready <= #DRIVE_LAG random_reg[3] | random_reg[4];
      m_mod_m <= #DRIVE_LAG mod_pipe[MOD_LAT-1] ?
          {{5{64'h0}}, 64'hffff_ffff_0000_0001, 64'h0, 64'h0000_0000_ffff_ffff,
           64'hffff_ffff_ffff_ffff} : {MAX_WORDS{64'h0}};
      m_mod_mprime <= #DRIVE_LAG mod_pipe[MOD_LAT-1] ? 64'h0000_0000_0000_0001 : 64'h0;

      rsp_pipe = {rsp_pipe[RD_LAT-2:0], m_rd_valid & m_rd_ready};
      for (step = RD_LAT - 1; step > 0; step = step - 1) begin
        rsp_data_pipe[step] = rsp_data_pipe[step-1];
      end
      rsp_data_pipe[0] = {4{m_rd_slot, m_rd_reg, m_rd_beat, 21'h0a_5a5a, random_reg}};
      m_rd_rsp_valid <= #DRIVE_LAG rsp_pipe[RD_LAT-1];
      m_rd_rsp_data  <= #DRIVE_LAG rsp_data_pipe[RD_LAT-1];

      m_rd_ready     <= #DRIVE_LAG random_reg[6] | random_reg[7];
      m_wr_ready     <= #DRIVE_LAG random_reg[8] | random_reg[9];
    end
  endtask

  // Drive reset and the transactions
  initial begin
    open_dump;
    rsp_pipe = {RD_LAT{1'b0}};
    mod_pipe = {MOD_LAT{1'b0}};
    uop_index = 0;
    rst_n = 1'b0;
    s_uop_valid = 0;
    s_uop_slot = 0;
    s_uop_ctx = 0;
    s_uop_nw = 0;
    s_uop_dst = 0;
    s_uop_srca = 0;
    s_uop_srcb = 0;
    s_uop_msel = 0;
    ctx_gen = 0;
    m_mod_ready = 0;
    m_mod_m = 0;
    m_mod_mprime = 0;
    m_rd_ready = 0;
    m_rd_rsp_valid = 0;
    m_rd_rsp_data = 0;
    m_wr_ready = 0;
    $display("gate: isk_mmul_lane from X through %0d reset cycles", RESET_CYCLES);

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
        issue;
      end
      random_reg = random_next(random_reg);
      if (cycle % 50 == 0) begin
        $display("gate: cycle %0d", cycle);
      end
    end
    finish_test;
  end

endmodule
