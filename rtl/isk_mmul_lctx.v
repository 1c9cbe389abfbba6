// Long context of a multiplier lane
`include "isk_defs.vh"

module isk_mmul_lctx #(
    parameter integer WORD_W     = 64,
    parameter integer SLOT_W     = 4,
    parameter integer REG_IDX_W  = 5,
    parameter integer BEAT_IDX_W = 2,
    parameter integer LCTX       = 0,
    parameter integer MC_ROWS    = 16,
    parameter integer POS_W      = 6,
    parameter integer SIZE_W     = 7,
    parameter integer HIGH_W     = 66
) (
    input wire clk,
    input wire rst_n,

    // long micro-ops in order
    input  wire                     s_valid,
    output wire                     s_ready,
    input  wire [`ISK_UOP_OP_W-1:0] s_op,
    input  wire                     s_flag,
    input  wire [       SLOT_W-1:0] s_slot,
    input  wire [    REG_IDX_W-1:0] s_dst,
    input  wire [    REG_IDX_W-1:0] s_srca,
    input  wire [    REG_IDX_W-1:0] s_srcb,
    output wire                     product_busy,
    output wire                     bound_whole,
    input  wire                     other_bind,
    output wire [       SLOT_W-1:0] cur_slot,

    // store port, read data a cycle after the request
    output reg                    st_en,
    output reg                    st_we,
    output reg  [`ISK_LROW_W-1:0] st_row,
    output reg  [   4*WORD_W-1:0] st_wdata,
    input  wire [   4*WORD_W-1:0] st_rdata,

    // array steps, granted in turns the lane leaves free
    output wire              step_req,
    input  wire              step_grant,
    output wire              step_kind,
    output wire              step_first,
    output wire              step_chunk0,
    output wire              step_last,
    output wire [ POS_W-1:0] step_base,
    output wire [SIZE_W-1:0] step_size,
    output wire [ POS_W-1:0] step_start,

    // step operands, the cycle after the grant
    output wire [4*WORD_W-1:0] s1_x,
    output wire [  WORD_W-1:0] s1_y,
    output wire                s1_launch,
    output wire                s1_first,
    output wire [  WORD_W-1:0] s1_b,
    output wire [  WORD_W-1:0] mprime,

    // quotient word of the side path
    input wire              mi_valid,
    input wire [WORD_W-1:0] mi_value,

    // accumulator row port
    output wire [   POS_W-1:0] row_rd_base,
    output wire [  SIZE_W-1:0] row_rd_size,
    output wire [   POS_W-1:0] row_rd_start,
    input  wire [4*WORD_W-1:0] row_rd_sum,
    input  wire [4*WORD_W-1:0] row_rd_carry,
    output wire                row_wr_valid,
    output wire [   POS_W-1:0] row_wr_start,
    output wire [4*WORD_W-1:0] row_wr_sum,
    output wire [4*WORD_W-1:0] row_wr_carry,
    input  wire [  HIGH_W-1:0] top_sum,
    input  wire [  HIGH_W-1:0] top_carry,
    input  wire                low_cin,

    // operand memory read
    output wire                  m_rd_valid,
    input  wire                  m_rd_ready,
    output wire [ REG_IDX_W-1:0] m_rd_reg,
    output wire [BEAT_IDX_W-1:0] m_rd_beat,
    output wire                  m_rd_final,
    input  wire                  m_rd_rsp_valid,
    input  wire [  4*WORD_W-1:0] m_rd_rsp_data,

    // operand memory write
    output wire                  m_wr_valid,
    input  wire                  m_wr_ready,
    output wire [ REG_IDX_W-1:0] m_wr_reg,
    output wire [BEAT_IDX_W-1:0] m_wr_beat,
    output wire [  4*WORD_W-1:0] m_wr_data,
    output wire                  m_wr_final,

    // completion
    output reg                    done_valid,
    output reg [      SLOT_W-1:0] done_slot,
    output reg [`ISK_FLAGS_W-1:0] done_fmask,
    output reg [`ISK_FLAGS_W-1:0] done_fval
);

  localparam integer ROW_W = 4 * WORD_W;
  localparam integer MC_IDX_W = (MC_ROWS > 1) ? $clog2(MC_ROWS) : 1;
  localparam [`ISK_LROW_W-1:0] STORE_BASE = (LCTX == 1) ? `ISK_LSTORE_HALF_ROWS : 0;
  localparam [POS_W-1:0] T_BASE = (LCTX == 1) ? (1 << (POS_W - 1)) : 0;
  localparam integer STATE_W = 4;
  localparam [STATE_W-1:0] ST_IDLE = 4'd0;
  localparam [STATE_W-1:0] ST_BIND = 4'd1;
  localparam [STATE_W-1:0] ST_MVI = 4'd2;
  localparam [STATE_W-1:0] ST_MVO = 4'd3;
  localparam [STATE_W-1:0] ST_COPY = 4'd4;
  localparam [STATE_W-1:0] ST_CMP = 4'd5;
  localparam [STATE_W-1:0] ST_LOAD = 4'd6;
  localparam [STATE_W-1:0] ST_SEED = 4'd7;
  localparam [STATE_W-1:0] ST_DBL = 4'd8;
  localparam [STATE_W-1:0] ST_EMIT = 4'd9;
  localparam [STATE_W-1:0] ST_PROD = 4'd10;
  localparam [STATE_W-1:0] ST_DRAIN = 4'd11;
  localparam [STATE_W-1:0] ST_OUT = 4'd12;
  localparam [STATE_W-1:0] ST_WAIT = 4'd13;
  localparam [1:0] MODE_ADD = 2'd0;
  localparam [1:0] MODE_SHIFT = 2'd1;
  localparam [1:0] MODE_PASS = 2'd2;
  localparam integer DBL_GAP = 6;
  localparam integer DRAIN_CYCLES = 5;
  localparam [6:0] RMOD_DOUBLINGS = 7'd64;
  localparam integer QUEUE_W = `ISK_UOP_OP_W + 1 + SLOT_W + 3 * REG_IDX_W;

  // Queue of accepted micro-ops
  reg  [QUEUE_W-1:0] queue_reg                       [0:1];
  reg                queue_wr_reg;
  reg                queue_rd_reg;
  reg  [        1:0] queue_fill_reg;
  wire               queue_push = s_valid && s_ready;
  reg                queue_pop;

  assign s_ready = queue_fill_reg != 2'd2;

  always @(posedge clk) begin
    if (queue_push) queue_reg[queue_wr_reg] <= {s_op, s_flag, s_slot, s_dst, s_srca, s_srcb};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      queue_wr_reg   <= 1'b0;
      queue_rd_reg   <= 1'b0;
      queue_fill_reg <= 2'd0;
    end else begin
      if (queue_push) queue_wr_reg <= !queue_wr_reg;
      if (queue_pop) queue_rd_reg <= !queue_rd_reg;
      queue_fill_reg <= queue_fill_reg + {1'b0, queue_push} - {1'b0, queue_pop};
    end
  end

  wire [`ISK_UOP_OP_W-1:0] head_op = queue_reg[queue_rd_reg][QUEUE_W-1-:`ISK_UOP_OP_W];

  // Current micro-op and binding
  reg  [      STATE_W-1:0] state_reg;
  reg  [`ISK_UOP_OP_W-1:0] cur_op_reg;
  reg                      cur_imm_reg;
  reg  [       SLOT_W-1:0] cur_slot_reg;
  reg  [    REG_IDX_W-1:0] cur_dst_reg;
  reg  [    REG_IDX_W-1:0] cur_srca_reg;
  reg  [    REG_IDX_W-1:0] cur_srcb_reg;
  reg  [   `ISK_LNW_W-1:0] nw_reg;
  reg  [       WORD_W-1:0] mprime_reg;
  reg                      whole_reg;

  // Rows per value and value stride
  wire [   `ISK_LNW_W-1:0] nw_less = nw_reg - 1'b1;
  wire [              4:0] rows = {1'b0, nw_less[5:2]} + 5'd1;
  wire [              3:0] last_row = nw_less[5:2];
  wire [       SIZE_W-1:0] t_size = {rows, 2'b00};

  function automatic [`ISK_LROW_W-1:0] value_row(input [`ISK_LNW_W-1:0] nw,
                                                 input [REG_IDX_W-1:0] value, input [3:0] k);
    reg [`ISK_LROW_W-1:0] offset;
    begin
      if (nw <= `ISK_LONG_HALF_WORDS) offset = {{(`ISK_LROW_W - REG_IDX_W) {1'b0}}, value} << 2;
      else if (nw <= `ISK_LONG_W4_WORDS) offset = {{(`ISK_LROW_W - REG_IDX_W) {1'b0}}, value} << 3;
      else offset = {{(`ISK_LROW_W - REG_IDX_W) {1'b0}}, value} << 4;
      value_row = STORE_BASE + offset + {{(`ISK_LROW_W - 4) {1'b0}}, k};
    end
  endfunction

  // Counters shared by the operations
  reg [4:0] row_reg;
  reg [4:0] feed_reg;
  reg phase_reg;
  reg [6:0] count_reg;
  reg [3:0] wait_reg;
  reg sel_reg;
  reg ge_reg;
  reg flag_reg;
  reg [ROW_W-1:0] hold_reg;

  // Product position
  reg [`ISK_LNW_W-1:0] iter_reg;
  reg pass_reg;
  reg [3:0] chunk_reg;
  reg [POS_W-1:0] ibase_reg;
  reg b_fresh_reg;
  reg b_fetch_reg;
  reg [ROW_W-1:0] b_row_reg;
  reg [4:0] history_reg;
  reg [WORD_W-1:0] mi_reg;

  // Allow a step only while fewer than max(K-1, 1) steps entered in the last five cycles
  wire [2:0] recent = {2'b00, history_reg[0]} + {2'b00, history_reg[1]} +
      {2'b00, history_reg[2]} + {2'b00, history_reg[3]} + {2'b00, history_reg[4]};
  wire [4:0] lag = (rows > 5'd2) ? rows - 5'd1 : 5'd1;
  wire step_room = {2'b00, recent} < lag;

  wire need_fetch = !pass_reg && chunk_reg == 4'd0 && iter_reg[1:0] == 2'b00 && !b_fresh_reg;
  wire prod_last_step = pass_reg && chunk_reg == last_row && iter_reg == nw_less;
  wire [POS_W-1:0] chunk_pos = {chunk_reg, 2'b00};

  function automatic [POS_W-1:0] wrap(input [POS_W-1:0] a, input [POS_W-1:0] b,
                                      input [SIZE_W-1:0] size);
    reg [SIZE_W-1:0] sum;
    begin
      sum = {1'b0, a} + {1'b0, b};
      if (sum >= size) sum = sum - size;
      wrap = sum[POS_W-1:0];
    end
  endfunction

  assign step_req    = state_reg == ST_PROD && !need_fetch && step_room;
  assign step_kind   = pass_reg;
  assign step_first  = iter_reg == {`ISK_LNW_W{1'b0}};
  assign step_chunk0 = chunk_reg == 4'd0;
  assign step_last   = chunk_reg == last_row;
  assign step_base   = T_BASE;
  assign step_size   = t_size;
  assign step_start  = wrap(ibase_reg, chunk_pos, t_size);

  // m cache, refreshed by every write of value 0
  reg [ROW_W-1:0] mcache_reg[0:MC_ROWS-1];

  always @(posedge clk) begin
    if (st_en && st_we && cur_dst_reg == {REG_IDX_W{1'b0}}) begin
      mcache_reg[st_row[MC_IDX_W-1:0]] <= st_wdata;
    end
  end

  // Step operands
  reg                s1_kind_reg;
  reg [MC_IDX_W-1:0] s1_chunk_reg;
  reg [         1:0] s1_word_reg;
  reg                s1_launch_reg;
  reg                s1_first_reg;

  always @(posedge clk) begin
    s1_kind_reg   <= pass_reg;
    s1_chunk_reg  <= chunk_reg[MC_IDX_W-1:0];
    s1_word_reg   <= iter_reg[1:0];
    s1_launch_reg <= step_grant && !pass_reg && chunk_reg == 4'd0;
    s1_first_reg  <= step_first;
  end

  wire [WORD_W-1:0] b_word = b_row_reg[s1_word_reg*WORD_W+:WORD_W];
  assign s1_x      = s1_kind_reg ? mcache_reg[s1_chunk_reg] : st_rdata;
  assign s1_y      = s1_kind_reg ? mi_reg : b_word;
  assign s1_launch = s1_launch_reg;
  assign s1_first  = s1_first_reg;
  assign s1_b      = b_word;
  assign mprime    = mprime_reg;

  always @(posedge clk) begin
    if (mi_valid) mi_reg <= mi_value;
  end

  // Row engine
  reg feed_valid_reg;
  reg [1:0] feed_mode_reg;
  reg feed_first_reg;
  reg feed_last_reg;
  reg [4:0] feed_tag_reg;
  reg feed_direct_reg;
  wire out_valid;
  wire out_last;
  wire [4:0] out_tag;
  wire [ROW_W-1:0] out_value;
  wire [ROW_W-1:0] out_diff;
  wire out_ge;
  wire out_eq;

  wire [ROW_W-1:0] field = sel_reg ? row_rd_carry : row_rd_sum;
  wire [ROW_W-1:0] feed_sum = feed_direct_reg ? st_rdata :
      (feed_mode_reg == MODE_ADD) ? row_rd_sum : field;
  wire [ROW_W-1:0] feed_carry = (feed_mode_reg == MODE_ADD) ? row_rd_carry : {ROW_W{1'b0}};
  wire [ROW_W-1:0] feed_sub = feed_direct_reg ? hold_reg : mcache_reg[feed_tag_reg[MC_IDX_W-1:0]];

  isk_mmul_lrow #(
      .WORD_W(WORD_W),
      .HIGH_W(HIGH_W),
      .TAG_W (5)
  ) u_row (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (feed_valid_reg),
      .in_mode     (feed_mode_reg),
      .in_first    (feed_first_reg),
      .in_last     (feed_last_reg),
      .in_tag      (feed_tag_reg),
      .in_sum      (feed_sum),
      .in_carry    (feed_carry),
      .in_sub      (feed_sub),
      .in_cin      (low_cin),
      .in_top_sum  (top_sum),
      .in_top_carry(top_carry),
      .out_valid   (out_valid),
      .out_last    (out_last),
      .out_tag     (out_tag),
      .out_value   (out_value),
      .out_diff    (out_diff),
      .out_ge      (out_ge),
      .out_eq      (out_eq)
  );

  // Accumulator rows: windows of the product, aligned rows otherwise
  wire feed_now = (state_reg == ST_OUT || state_reg == ST_DBL || state_reg == ST_EMIT) &&
      wait_reg == 4'd0;
  wire [3:0] feed_row = feed_reg[3:0];
  assign row_rd_base = T_BASE;
  assign row_rd_size = t_size;
  assign row_rd_start = (state_reg == ST_OUT) ? wrap(
      ibase_reg, {feed_row, 2'b00}, t_size
  ) : {feed_row, 2'b00};

  // Write loaded, seeded and doubled rows
  wire load_write = state_reg == ST_LOAD && phase_reg;
  wire dbl_write = state_reg == ST_DBL && out_valid;
  wire [3:0] seed_row = nw_less[5:2];
  wire [ROW_W-1:0] seed_value = {{(ROW_W - 1) {1'b0}}, 1'b1} << {nw_less[1:0], 6'd0};
  assign row_wr_valid = load_write || state_reg == ST_SEED || dbl_write;
  assign row_wr_start = T_BASE + {dbl_write ? out_tag[3:0] : row_reg[3:0], 2'b00};
  assign row_wr_sum = dbl_write ? out_value : load_write ? st_rdata :
      (row_reg[3:0] == seed_row) ? seed_value : {ROW_W{1'b0}};
  assign row_wr_carry = dbl_write ? out_diff : {ROW_W{1'b0}};

  // Operand memory moves of LBIND, LMVI and LMVO
  wire [4:0] mvi_back;
  wire [ROW_W-1:0] mvi_row;
  wire mvi_high;
  wire mvo_issue;
  wire mvo_done;

  isk_mmul_lmove #(
      .WORD_W    (WORD_W),
      .REG_IDX_W (REG_IDX_W),
      .BEAT_IDX_W(BEAT_IDX_W)
  ) u_move (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (queue_pop),
      .run_bind      (state_reg == ST_BIND),
      .run_mvi       (state_reg == ST_MVI),
      .run_mvo       (state_reg == ST_MVO),
      .nw            (nw_reg),
      .last_row      (last_row),
      .row           (row_reg),
      .srca          (cur_srca_reg),
      .dst           (cur_dst_reg),
      .mvi_back      (mvi_back),
      .mvi_row       (mvi_row),
      .mvi_high      (mvi_high),
      .mvo_issue     (mvo_issue),
      .mvo_done      (mvo_done),
      .st_rdata      (st_rdata),
      .m_rd_valid    (m_rd_valid),
      .m_rd_ready    (m_rd_ready),
      .m_rd_reg      (m_rd_reg),
      .m_rd_beat     (m_rd_beat),
      .m_rd_final    (m_rd_final),
      .m_rd_rsp_valid(m_rd_rsp_valid),
      .m_rd_rsp_data (m_rd_rsp_data),
      .m_wr_valid    (m_wr_valid),
      .m_wr_ready    (m_wr_ready),
      .m_wr_reg      (m_wr_reg),
      .m_wr_beat     (m_wr_beat),
      .m_wr_data     (m_wr_data),
      .m_wr_final    (m_wr_final)
  );

  // Store port
  always @* begin
    st_en    = 1'b0;
    st_we    = 1'b0;
    st_row   = value_row(nw_reg, cur_srca_reg, row_reg[3:0]);
    st_wdata = {ROW_W{1'b0}};
    case (state_reg)
      ST_MVI: begin
        st_en    = m_rd_rsp_valid && !mvi_back[4] && mvi_back[3:0] <= last_row;
        st_we    = 1'b1;
        st_row   = value_row(nw_reg, cur_dst_reg, mvi_back[3:0]);
        st_wdata = mvi_row;
      end
      ST_MVO:  st_en = mvo_issue;
      ST_COPY: begin
        st_en    = 1'b1;
        st_we    = phase_reg;
        st_row   = value_row(nw_reg, phase_reg ? cur_dst_reg : cur_srca_reg, row_reg[3:0]);
        st_wdata = st_rdata;
      end
      ST_CMP: begin
        st_en  = !row_reg[4];
        st_row = value_row(nw_reg, phase_reg ? cur_srca_reg : cur_srcb_reg, row_reg[3:0]);
      end
      ST_LOAD: st_en = !phase_reg;
      ST_PROD: begin
        st_en = 1'b1;
        st_row = need_fetch ? value_row(nw_reg, cur_srcb_reg, {iter_reg[5:2]}) :
            value_row(nw_reg, cur_srca_reg, chunk_reg);
      end
      ST_OUT, ST_EMIT: begin
        st_en    = out_valid && out_tag[4];
        st_we    = 1'b1;
        st_row   = value_row(nw_reg, cur_dst_reg, out_tag[3:0]);
        st_wdata = (state_reg == ST_OUT && ge_reg) ? out_diff : out_value;
      end
      default: st_en = 1'b0;
    endcase
  end

  assign product_busy = state_reg == ST_PROD || state_reg == ST_DRAIN;
  assign bound_whole  = whole_reg;
  assign cur_slot     = cur_slot_reg;

  // Start the next micro-op from an idle engine
  always @* begin
    queue_pop = state_reg == ST_IDLE && queue_fill_reg != 2'd0;
  end

  wire head_flag = queue_reg[queue_rd_reg][QUEUE_W-`ISK_UOP_OP_W-1];
  wire [QUEUE_W-`ISK_UOP_OP_W-2:0] head_rest = queue_reg[queue_rd_reg][QUEUE_W-`ISK_UOP_OP_W-2:0];

  reg [STATE_W-1:0] start_state;
  always @* begin
    case (head_op)
      `ISK_UOP_LBIND: start_state = ST_BIND;
      `ISK_UOP_LMUL:  start_state = ST_PROD;
      `ISK_UOP_LRMOD: start_state = ST_SEED;
      `ISK_UOP_LDBL:  start_state = ST_LOAD;
      `ISK_UOP_LCOPY: start_state = ST_COPY;
      `ISK_UOP_LCMP:  start_state = ST_CMP;
      `ISK_UOP_LMVI:  start_state = ST_MVI;
      default:        start_state = ST_MVO;
    endcase
  end

  // Sequence the current micro-op
  // The flag of each long operation sits at immediate bit 0
  wire is_check = cur_imm_reg;
  wire is_one = cur_imm_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg      <= ST_IDLE;
      whole_reg      <= 1'b0;
      nw_reg         <= {{(`ISK_LNW_W - 1) {1'b0}}, 1'b1};
      done_valid     <= 1'b0;
      row_reg        <= 5'd0;
      feed_reg       <= 5'd0;
      phase_reg      <= 1'b0;
      count_reg      <= 7'd0;
      wait_reg       <= 4'd0;
      sel_reg        <= 1'b0;
      ge_reg         <= 1'b0;
      flag_reg       <= 1'b0;
      iter_reg       <= {`ISK_LNW_W{1'b0}};
      pass_reg       <= 1'b0;
      chunk_reg      <= 4'd0;
      ibase_reg      <= {POS_W{1'b0}};
      b_fresh_reg    <= 1'b0;
      b_fetch_reg    <= 1'b0;
      history_reg    <= 5'd0;
      feed_valid_reg <= 1'b0;
    end else begin
      done_valid <= 1'b0;
      feed_valid_reg <= 1'b0;
      // Drop the whole store when the other long context is bound, since a new binding replaces it
      if (other_bind) whole_reg <= 1'b0;
      history_reg <= {history_reg[3:0], step_grant};
      feed_mode_reg  <= (state_reg == ST_OUT) ? MODE_ADD :
          (state_reg == ST_DBL) ? MODE_SHIFT : MODE_PASS;
      feed_direct_reg <= state_reg == ST_CMP;
      b_fetch_reg <= 1'b0;
      if (wait_reg != 4'd0) wait_reg <= wait_reg - 1'b1;

      case (state_reg)
        ST_IDLE: begin
          if (queue_pop) begin
            state_reg <= start_state;
            cur_op_reg <= head_op;
            cur_imm_reg <= head_flag;
            {cur_slot_reg, cur_dst_reg, cur_srca_reg, cur_srcb_reg} <= head_rest;
            row_reg <= 5'd0;
            feed_reg <= 5'd0;
            phase_reg <= 1'b0;
            wait_reg <= 4'd0;
            sel_reg <= 1'b0;
            flag_reg <= 1'b0;
            iter_reg <= {`ISK_LNW_W{1'b0}};
            pass_reg <= 1'b0;
            chunk_reg <= 4'd0;
            ibase_reg <= {POS_W{1'b0}};
            b_fresh_reg <= 1'b0;
            count_reg <= (start_state == ST_SEED) ? RMOD_DOUBLINGS : nw_reg;
          end
        end

        // Read m' and the word count
        ST_BIND: begin
          if (m_rd_rsp_valid) begin
            mprime_reg <= m_rd_rsp_data[WORD_W-1:0];
            nw_reg     <= m_rd_rsp_data[WORD_W+`ISK_LNW_W-1:WORD_W];
            whole_reg  <= cur_imm_reg;
            state_reg  <= ST_WAIT;
          end
        end

        // Read all sixteen beats, keep rows below N
        ST_MVI: begin
          if (m_rd_rsp_valid) begin
            if (mvi_high) flag_reg <= 1'b1;
            if (mvi_back == 5'd15) state_reg <= ST_WAIT;
          end
        end

        // Write the value's rows, one beat each
        ST_MVO: begin
          if (mvo_issue) row_reg <= row_reg + 1'b1;
          if (mvo_done) state_reg <= ST_WAIT;
        end

        // Read a row, then write it
        ST_COPY: begin
          phase_reg <= !phase_reg;
          if (phase_reg) begin
            row_reg <= row_reg + 1'b1;
            if (row_reg[3:0] == last_row) state_reg <= ST_WAIT;
          end
        end

        // Read B then A of each row, compare A - B in the row engine
        ST_CMP: begin
          if (!row_reg[4]) begin
            phase_reg <= !phase_reg;
            if (phase_reg) begin
              feed_valid_reg <= 1'b1;
              feed_first_reg <= row_reg == 5'd0;
              feed_last_reg  <= row_reg[3:0] == last_row;
              row_reg        <= (row_reg[3:0] == last_row) ? 5'd16 : row_reg + 1'b1;
            end else begin
              b_fetch_reg <= 1'b1;
            end
          end
          if (b_fetch_reg) hold_reg <= st_rdata;
          if (out_valid && out_last) begin
            flag_reg  <= out_eq;
            ge_reg    <= out_ge;
            state_reg <= ST_WAIT;
          end
        end

        // Copy A into the accumulator rows
        ST_LOAD: begin
          phase_reg <= !phase_reg;
          if (phase_reg) begin
            row_reg <= row_reg + 1'b1;
            if (row_reg[3:0] == last_row) state_reg <= ST_DBL;
          end
        end

        // Seed 2^(64 (N - 1)), below m whatever its top word
        ST_SEED: begin
          row_reg <= row_reg + 1'b1;
          if (row_reg[3:0] == last_row) state_reg <= ST_DBL;
        end

        // Double row by row, keeping both candidates, and pick one after the last row
        ST_DBL: begin
          if (count_reg == 7'd0) begin
            state_reg <= ST_EMIT;
          end else if (feed_now && !feed_reg[4]) begin
            feed_valid_reg <= 1'b1;
            feed_first_reg <= feed_reg == 5'd0;
            feed_last_reg  <= feed_row == last_row;
            feed_tag_reg   <= {1'b0, feed_row};
            if (feed_row == last_row) begin
              feed_reg <= 5'd16;
              wait_reg <= DBL_GAP[3:0];
            end else begin
              feed_reg <= feed_reg + 1'b1;
            end
          end else if (feed_now) begin
            feed_reg  <= 5'd0;
            count_reg <= count_reg - 1'b1;
          end
          if (out_valid && out_last) sel_reg <= out_ge;
        end

        // Write the chosen candidate to the store
        ST_EMIT: begin
          if (feed_now && !feed_reg[4]) begin
            feed_valid_reg <= 1'b1;
            feed_first_reg <= feed_reg == 5'd0;
            feed_last_reg  <= feed_row == last_row;
            feed_tag_reg   <= {1'b1, feed_row};
            feed_reg       <= (feed_row == last_row) ? 5'd16 : feed_reg + 1'b1;
          end
          if (out_valid && out_last) state_reg <= ST_WAIT;
        end

        // Steps of the product, fetching a row of B every fourth iteration
        ST_PROD: begin
          if (b_fetch_reg) b_row_reg <= st_rdata;
          if (need_fetch) begin
            b_fetch_reg <= !is_one;
            b_fresh_reg <= 1'b1;
            if (is_one) begin
              b_row_reg <= (iter_reg[5:2] == 4'd0) ? {{(ROW_W - 1) {1'b0}}, 1'b1} : {ROW_W{1'b0}};
            end
          end
          if (step_grant) begin
            if (chunk_reg == last_row) begin
              chunk_reg <= 4'd0;
              pass_reg  <= !pass_reg;
              if (pass_reg) begin
                iter_reg    <= iter_reg + 1'b1;
                ibase_reg   <= wrap(ibase_reg, {{(POS_W - 1) {1'b0}}, 1'b1}, t_size);
                b_fresh_reg <= iter_reg[1:0] != 2'b11;
              end
            end else begin
              chunk_reg <= chunk_reg + 1'b1;
            end
            if (prod_last_step) begin
              state_reg <= ST_DRAIN;
              wait_reg  <= DRAIN_CYCLES[3:0];
            end
          end
        end

        // Let the last step leave the array
        ST_DRAIN: begin
          if (wait_reg == 4'd0) begin
            state_reg <= ST_OUT;
            feed_reg  <= 5'd0;
            phase_reg <= 1'b0;
          end
        end

        // Resolve and compare with m, then resolve again and write the reduced rows
        ST_OUT: begin
          if (!(phase_reg && feed_reg[4])) begin
            feed_valid_reg <= 1'b1;
            feed_first_reg <= feed_reg == 5'd0;
            feed_last_reg  <= feed_row == last_row;
            feed_tag_reg   <= {phase_reg, feed_row};
            if (feed_row == last_row) begin
              feed_reg  <= phase_reg ? 5'd16 : 5'd0;
              phase_reg <= 1'b1;
            end else begin
              feed_reg <= feed_reg + 1'b1;
            end
          end
          if (out_valid && out_last && !out_tag[4]) ge_reg <= out_ge;
          if (out_valid && out_last && out_tag[4]) state_reg <= ST_WAIT;
        end

        // Report the micro-op done
        default: begin
          done_valid <= 1'b1;
          done_slot  <= cur_slot_reg;
          state_reg  <= ST_IDLE;
        end
      endcase
    end
  end

  // Flags of the done
  always @(posedge clk) begin
    done_fmask <= {`ISK_FLAGS_W{1'b0}};
    done_fval  <= {`ISK_FLAGS_W{1'b0}};
    if (state_reg == ST_WAIT && cur_op_reg == `ISK_UOP_LCMP) begin
      done_fmask[`ISK_FLAG_EQ] <= 1'b1;
      done_fmask[`ISK_FLAG_LT] <= 1'b1;
      done_fval[`ISK_FLAG_EQ]  <= flag_reg;
      done_fval[`ISK_FLAG_LT]  <= !ge_reg;
    end
    if (state_reg == ST_WAIT && cur_op_reg == `ISK_UOP_LMVI && is_check) begin
      done_fmask[`ISK_FLAG_CARRY] <= 1'b1;
      done_fval[`ISK_FLAG_CARRY]  <= flag_reg;
    end
  end

endmodule
