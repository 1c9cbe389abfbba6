// Long product proof harness
`include "isk_defs.vh"

// Free inputs are ports of this top module because read_slang keeps the
// anyseq and anyconst attributes as plain wire attributes.
module isk_mmul_long_formal #(
    parameter int WORD_W = 8,
    parameter int WORDS = 9,
    parameter int LATENCY = 217,
    parameter int FIXED = 1,
    parameter int FREE_BITS = 8,
    parameter logic [WORDS*WORD_W-1:0] M_FIXED = 72'hC9_3A5E_71F0_2B8D_64E3,
    parameter logic [WORDS*WORD_W-1:0] A_FIXED = 72'h5D_E217_94C6_3F0B_A871,
    parameter logic [WORDS*WORD_W-1:0] B_FIXED = 72'hB4_07F9_2E6D_C158_3A9F,
    parameter logic LCTX_FIXED = 1'b0,
    parameter logic [4:0] VA_FIXED = 5'd5,
    parameter logic [4:0] VB_FIXED = 5'd11,
    parameter logic [4:0] VD_FIXED = 5'd5,
    parameter int RESTARTS = 0
) (
    input logic clk,
    input logic restart,

    // operands, modulus, long context, store values and slot, taken in the reset cycle
    input logic [WORDS*WORD_W-1:0] a_pick,
    input logic [WORDS*WORD_W-1:0] b_pick,
    input logic [WORDS*WORD_W-1:0] m_pick,
    input logic                    lctx_pick,
    input logic [             4:0] va_pick,
    input logic [             4:0] vb_pick,
    input logic [             4:0] vd_pick,
    input logic [             3:0] slot_pick,

    // register words from N up and bus values outside their valid cycles
    input logic [4*WORD_W-1:0] rsp_junk
);

  localparam int VAL_W = WORDS * WORD_W;
  localparam int ROW_W = 4 * WORD_W;
  localparam int ROWS = (WORDS + 3) / 4;
  localparam int RD_LAT = 3;
  localparam int OPS = 5;
  localparam int COUNT_W = 10;
  localparam logic [VAL_W-1:0] FREE_MASK = (VAL_W'(1) << FREE_BITS) - 1'b1;

  // Register groups of the bind word, m, A and B
  localparam logic [4:0] BIND_REG = 5'd0;
  localparam logic [4:0] M_REGS = 5'd8;
  localparam logic [4:0] A_REGS = 5'd16;
  localparam logic [4:0] B_REGS = 5'd24;

  // Hold reset for the first cycle of each run
  logic started = 1'b0;
  always_ff @(posedge clk) started <= (RESTARTS != 0) ? !restart : 1'b1;
  wire rst_n = started;

  // Take one run's inputs
  logic [VAL_W-1:0] a_held;
  logic [VAL_W-1:0] b_held;
  logic [VAL_W-1:0] m_held;
  logic lctx_held;
  logic [4:0] va_held;
  logic [4:0] vb_held;
  logic [4:0] vd_held;
  logic [3:0] slot;
  always_ff @(posedge clk) begin
    a_held <= started ? a_held : a_pick;
    b_held <= started ? b_held : b_pick;
    m_held <= started ? m_held : m_pick;
    lctx_held <= started ? lctx_held : lctx_pick;
    va_held <= started ? va_held : va_pick;
    vb_held <= started ? vb_held : vb_pick;
    vd_held <= started ? vd_held : vd_pick;
    slot <= started ? slot : slot_pick;
  end

  // Fix m, B, the long context, the store values and all but the low bits of A in the proof
  wire [VAL_W-1:0] a_in = (FIXED != 0) ? (A_FIXED & ~FREE_MASK) | (a_pick & FREE_MASK) : a_pick;
  wire [VAL_W-1:0] b_in = (FIXED != 0) ? B_FIXED : b_pick;
  wire [VAL_W-1:0] m_in = (FIXED != 0) ? M_FIXED : m_pick;
  wire [VAL_W-1:0] a_value = (FIXED != 0) ? (A_FIXED & ~FREE_MASK) | (a_held & FREE_MASK) : a_held;
  wire [VAL_W-1:0] b_value = (FIXED != 0) ? B_FIXED : b_held;
  wire [VAL_W-1:0] m_value = (FIXED != 0) ? M_FIXED : m_held;
  wire lctx = (FIXED != 0) ? LCTX_FIXED : lctx_held;
  wire [4:0] va = (FIXED != 0) ? VA_FIXED : va_held;
  wire [4:0] vb = (FIXED != 0) ? VB_FIXED : vb_held;
  wire [4:0] vd = (FIXED != 0) ? VD_FIXED : vd_held;

  // Keep to an odd N-word modulus, operands below it and values of one region
  always_comb begin
    if (started) begin
      assume (m_value[0] && m_value[VAL_W-1-:WORD_W] != '0);
      assume (a_value < m_value && b_value < m_value);
      assume (va != 5'd0 && vb != 5'd0 && vd != 5'd0);
      assume (va < 5'd24 && vb < 5'd24 && vd < 5'd24);
      assume (va != vb || a_value == b_value);
    end
  end

  // Form m' = -m^-1 mod 2^WORD_W for the bind register
  function automatic logic [WORD_W-1:0] word_mprime(logic [WORD_W-1:0] m0);
    logic [WORD_W-1:0] inverse;
    inverse = m0;
    for (int bits = 3; bits < WORD_W; bits = 2 * bits)
    inverse = inverse * (WORD_W'(2) - m0 * inverse);
    return -inverse;
  endfunction

  // Form R^-1 mod m as (m (-m^-1 mod R) + 1) / R, with R = 2^(WORD_W N)
  function automatic logic [VAL_W-1:0] r_inverse(logic [VAL_W-1:0] m);
    logic [  VAL_W-1:0] inverse;
    logic [  VAL_W-1:0] negated;
    logic [2*VAL_W-1:0] lifted;
    inverse = m;
    for (int bits = 3; bits < VAL_W; bits = 2 * bits) inverse = inverse * (VAL_W'(2) - m * inverse);
    negated = -inverse;
    lifted  = (2 * VAL_W)'(m) * (2 * VAL_W)'(negated) + 1'b1;
    return lifted[2*VAL_W-1:VAL_W];
  endfunction

  // Reduce a double-width value mod m by restoring division at the width of m. The solver takes
  // this far more easily than the full-width divider that the % operator maps to.
  function automatic logic [VAL_W-1:0] reduce(logic [2*VAL_W-1:0] value, logic [VAL_W-1:0] m);
    logic [VAL_W:0] rest;
    rest = '0;
    for (int k = 2 * VAL_W - 1; k >= 0; k--) begin
      rest = {rest[VAL_W-1:0], value[k]};
      if (rest >= {1'b0, m}) rest = rest - {1'b0, m};
    end
    return rest[VAL_W-1:0];
  endfunction

  // Multiply, then reduce: A (B R^-1 mod m) mod m
  wire  [ VAL_W-1:0] b_scaled = reduce((2 * VAL_W)'(b_in) * (2 * VAL_W)'(r_inverse(m_in)), m_in);
  wire  [ VAL_W-1:0] pick_result = reduce((2 * VAL_W)'(a_in) * (2 * VAL_W)'(b_scaled), m_in);
  wire  [WORD_W-1:0] pick_mprime = word_mprime(m_in[WORD_W-1:0]);

  // Hold them from the reset cycle, so that the solver forms them once
  logic [ VAL_W-1:0] want_result;
  logic [WORD_W-1:0] mprime;
  always_ff @(posedge clk) begin
    if (!started) begin
      want_result <= pick_result;
      mprime <= pick_mprime;
    end
  end

  // Count cycles and issue LBIND, three LMVI and LMUL in turn
  logic [COUNT_W-1:0] cycle;
  logic [2:0] issued;
  wire [`ISK_LCTXS-1:0] long_ready;
  wire s_uop_valid = rst_n && issued < 3'(OPS) && long_ready[lctx];
  logic [`ISK_UOP_OP_W-1:0] uop_op;
  logic [4:0] uop_dst;
  logic [4:0] uop_srca;
  logic [4:0] uop_srcb;
  always_comb begin
    uop_op   = `ISK_UOP_LMVI;
    uop_dst  = '0;
    uop_srca = '0;
    uop_srcb = '0;
    case (issued)
      3'd0: begin
        uop_op   = `ISK_UOP_LBIND;
        uop_srca = BIND_REG;
      end
      3'd1: uop_srca = M_REGS;
      3'd2: begin
        uop_dst  = va;
        uop_srca = A_REGS;
      end
      3'd3: begin
        uop_dst  = vb;
        uop_srca = B_REGS;
      end
      default: begin
        uop_op   = `ISK_UOP_LMUL;
        uop_dst  = vd;
        uop_srca = va;
        uop_srcb = vb;
      end
    endcase
  end

  wire product_accept = s_uop_valid && issued == 3'd4;
  logic product_taken;
  logic [COUNT_W-1:0] product_age;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= '0;
      issued <= '0;
      product_taken <= 1'b0;
      product_age <= '0;
    end else begin
      if (cycle != '1) cycle <= cycle + 1'b1;
      if (s_uop_valid) issued <= issued + 1'b1;
      if (product_accept) product_taken <= 1'b1;
      if ((product_taken || product_accept) && product_age != '1) product_age <= product_age + 1'b1;
    end
  end

  // Model the register reads, one beat of four words, data RD_LAT cycles after the grant
  wire m_rd_valid;
  wire m_rd_ready = 1'b1;
  wire [3:0] m_rd_slot;
  wire [4:0] m_rd_reg;
  wire [1:0] m_rd_beat;
  wire m_rd_final;

  logic [VAL_W-1:0] group_value;
  always_comb begin
    case (m_rd_reg[4:3])
      2'd1: group_value = m_value;
      2'd2: group_value = a_value;
      2'd3: group_value = b_value;
      default: group_value = '0;
    endcase
  end

  // Give free words from N up, which LMVI must clear
  wire [3:0] rd_beat_index = {m_rd_reg[2:0], m_rd_beat[0]};
  logic [ROWS*ROW_W-1:0] group_rows;
  logic [ROW_W-1:0] rd_beat_data;
  always_comb begin
    for (int k = 0; k < ROWS; k++) group_rows[k*ROW_W+:ROW_W] = rsp_junk;
    group_rows[VAL_W-1:0] = group_value;
    rd_beat_data = rsp_junk;
    for (int k = 0; k < ROWS; k++) begin
      if (rd_beat_index == 4'(k)) rd_beat_data = group_rows[k*ROW_W+:ROW_W];
    end
    if (m_rd_reg == BIND_REG) begin
      rd_beat_data = {rsp_junk[ROW_W-1:2*WORD_W], WORD_W'(WORDS), mprime};
    end
  end

  logic [RD_LAT-1:0] rd_pipe_valid;
  logic [ ROW_W-1:0] rd_pipe_data  [RD_LAT];
  always_ff @(posedge clk) begin
    if (!rst_n) rd_pipe_valid <= '0;
    else rd_pipe_valid <= {rd_pipe_valid[RD_LAT-2:0], m_rd_valid && m_rd_ready};
    rd_pipe_data[0] <= rd_beat_data;
    for (int stage = 1; stage < RD_LAT; stage++) rd_pipe_data[stage] <= rd_pipe_data[stage-1];
  end

  wire m_rd_rsp_valid = rd_pipe_valid[RD_LAT-1];
  wire [ROW_W-1:0] m_rd_rsp_data = m_rd_rsp_valid ? rd_pipe_data[RD_LAT-1] : rsp_junk;

  // Take register writes and dones
  wire m_wr_valid;
  wire m_wr_ready = 1'b1;
  wire m_done_valid;
  wire [3:0] m_done_slot;
  wire [`ISK_FLAGS_W-1:0] m_done_fmask;
  wire s_uop_ready;
  wire lane_idle;
  wire lane_busy;
  wire m_mod_valid;

  isk_mmul_lane #(
      .WORD_W     (WORD_W),
      .CHUNK_WORDS(4),
      .MAX_WORDS  (4),
      .NW_W       (4),
      .SLOT_W     (4),
      .REG_IDX_W  (5),
      .BEAT_IDX_W (2),
      .CTX_W      (1),
      .CTXS       (2),
      .GEN_W      (2),
      .RD_LAT     (RD_LAT)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_uop_valid   (s_uop_valid),
      .s_uop_ready   (s_uop_ready),
      .s_uop_slot    (slot),
      .s_uop_ctx     (1'b0),
      .s_uop_nw      (4'd9),
      .s_uop_dst     (uop_dst),
      .s_uop_srca    (uop_srca),
      .s_uop_srcb    (uop_srcb),
      .s_uop_msel    (1'b0),
      .lane_idle     (lane_idle),
      .s_uop_long    (1'b1),
      .s_uop_op      (uop_op),
      .s_uop_imm     ('0),
      .s_uop_lctx    (lctx),
      .long_ready    (long_ready),
      .ctx_gen       ('0),
      .m_mod_valid   (m_mod_valid),
      .m_mod_ready   (1'b1),
      .m_mod_ctx     (),
      .m_mod_msel    (),
      .m_mod_m       (rsp_junk),
      .m_mod_mprime  (rsp_junk[WORD_W-1:0]),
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
      .m_wr_slot     (),
      .m_wr_reg      (),
      .m_wr_beat     (),
      .m_wr_data     (),
      .m_wr_final    (),
      .m_done_valid  (m_done_valid),
      .m_done_slot   (m_done_slot),
      .m_done_fmask  (m_done_fmask),
      .m_done_fval   (),
      .lane_busy     (lane_busy)
  );

  // Count the dones
  logic [2:0] done_count;
  always_ff @(posedge clk) begin
    if (!rst_n) done_count <= '0;
    else if (m_done_valid) done_count <= done_count + 1'b1;
  end

  // Watch the bound long context's store port while the product runs
  wire [1:0] st_en = dut.g_long.u_long.st_en;
  wire [1:0] st_we = dut.g_long.u_long.st_we;
  wire [2*`ISK_LROW_W-1:0] st_row = dut.g_long.u_long.st_row;
  wire [2*ROW_W-1:0] st_wdata = dut.g_long.u_long.st_wdata;
  wire product_running = done_count == 3'd4;
  wire store_write = product_running && st_en[lctx] && st_we[lctx];
  wire [`ISK_LROW_W-1:0] store_row = st_row[lctx*`ISK_LROW_W+:`ISK_LROW_W];
  wire [ROW_W-1:0] store_data = st_wdata[lctx*ROW_W+:ROW_W];

  // Gather the result rows
  logic [2:0] rows_seen;
  logic finished;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rows_seen <= '0;
      finished  <= 1'b0;
    end else if (store_write) begin
      rows_seen <= rows_seen + 1'b1;
      if (rows_seen == 3'(ROWS - 1)) finished <= 1'b1;
    end
  end

  wire [`ISK_LROW_W-1:0] region_base = lctx ? `ISK_LROW_W'(`ISK_LSTORE_HALF_ROWS) : '0;
  wire [`ISK_LROW_W-1:0] want_row = region_base + {1'b0, vd, 2'b00} + `ISK_LROW_W'(rows_seen);
  logic [ROW_W-1:0] want_data;
  always_comb begin
    want_data = '0;
    for (int k = 0; k < ROWS; k++) begin
      if (rows_seen == 3'(k)) want_data = ROW_W'(want_result >> (k * ROW_W));
    end
  end

  // Check each result row, its place, the latency and the other ports
  a_result :
  assert property (@(posedge clk) !(rst_n && store_write) ||
      (rows_seen < 3'(ROWS) && store_data == want_data));

  a_place :
  assert property (@(posedge clk) !(rst_n && store_write) || (store_row == want_row && !finished));

  a_latency :
  assert property (@(posedge clk) !(rst_n && product_age == COUNT_W'(LATENCY)) ||
      finished || (store_write && rows_seen == 3'(ROWS - 1)));

  a_other_context :
  assert property (@(posedge clk) !(rst_n && st_en[!lctx]));

  a_reads :
  assert property (@(posedge clk) !(rst_n && m_rd_valid) ||
      (m_rd_slot == slot && m_rd_beat < 2'd2 &&
       (m_rd_reg == BIND_REG || (m_rd_reg[4:3] != 2'd0 && m_rd_final == m_rd_beat[0]))));

  a_done :
  assert property (@(posedge clk) !(rst_n && m_done_valid) ||
      (m_done_slot == slot && m_done_fmask == '0 && done_count < 3'(OPS)));

  a_quiet :
  assert property (@(posedge clk) !(rst_n && (m_wr_valid || m_mod_valid ||
      (lane_busy && !dut.s1_long))));

endmodule
