// Lane result resolve and write
module isk_mmul_out #(
    parameter integer WORD_W      = 64,
    parameter integer CHUNK_WORDS = 4,
    parameter integer MAX_WORDS   = 9,
    parameter integer BEAT_IDX_W  = 2,
    parameter integer SLOT_W      = 4,
    parameter integer REG_IDX_W   = 5,
    parameter integer DEPTH       = 2
) (
    input wire clk,
    input wire rst_n,

    // accumulator of a finished multiplication, before its last shift
    // The top accumulator bit is zero at the end, below twice the modulus
    /* verilator lint_off UNUSEDSIGNAL */
    input wire                              in_valid,
    input wire [WORD_W*(MAX_WORDS+1)+2-1:0] in_sum,
    input wire [WORD_W*(MAX_WORDS+1)+2-1:0] in_carry,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [      WORD_W*MAX_WORDS-1:0] in_modulus,
    input wire [                SLOT_W-1:0] in_slot,
    input wire [             REG_IDX_W-1:0] in_dst,
    input wire [            BEAT_IDX_W-1:0] in_last_beat,

    // result buffer credit, taken when a last step issues
    input  wire credit_take,
    output wire credit_ok,

    // operand memory write
    output wire                          m_wr_valid,
    input  wire                          m_wr_ready,
    output wire [            SLOT_W-1:0] m_wr_slot,
    output wire [         REG_IDX_W-1:0] m_wr_reg,
    output wire [        BEAT_IDX_W-1:0] m_wr_beat,
    output wire [WORD_W*CHUNK_WORDS-1:0] m_wr_data,
    output wire                          m_wr_final,

    // completion
    output reg              m_done_valid,
    output reg [SLOT_W-1:0] m_done_slot
);

  localparam integer CHUNK_W = WORD_W * CHUNK_WORDS;
  localparam integer MAX_CHUNKS = (MAX_WORDS + CHUNK_WORDS - 1) / CHUNK_WORDS;
  localparam integer MOD_W = WORD_W * MAX_WORDS;
  localparam integer VAL_W = MOD_W + 1;
  localparam integer SEGS = MAX_WORDS + 1;
  localparam integer PAD_W = SEGS * WORD_W;
  localparam integer SEG_W = WORD_W + 1;
  localparam integer PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer COUNT_W = $clog2(DEPTH + 1);
  localparam integer LAST_ENTRY = DEPTH - 1;

  // Drop the low word and form sum - modulus in carry-save form
  wire [VAL_W-1:0] high_sum = in_sum[WORD_W+:VAL_W];
  wire [VAL_W-1:0] high_carry = in_carry[WORD_W+:VAL_W];
  wire low_carry_out = |(in_sum[WORD_W-1:0] | in_carry[WORD_W-1:0]);
  wire [VAL_W-1:0] modulus_inv = ~{1'b0, in_modulus};
  wire [VAL_W-1:0] diff_sum = high_sum ^ high_carry ^ modulus_inv;
  wire [VAL_W-1:0] diff_majority = (high_sum & high_carry) | (high_sum & modulus_inv) |
      (high_carry & modulus_inv);
  wire [VAL_W-1:0] diff_carry = {diff_majority[VAL_W-2:0], 1'b1};

  wire [PAD_W-1:0] value_x = {{(PAD_W - VAL_W) {1'b0}}, high_sum};
  wire [PAD_W-1:0] value_y = {{(PAD_W - VAL_W) {1'b0}}, high_carry};
  wire [PAD_W-1:0] diff_x = {{(PAD_W - VAL_W) {1'b0}}, diff_sum};
  wire [PAD_W-1:0] diff_y = {{(PAD_W - VAL_W) {1'b0}}, diff_carry};

  // Add each segment for both carry-ins
  wire [SEGS*SEG_W-1:0] value_zero;
  wire [SEGS*SEG_W-1:0] value_one;
  wire [SEGS*SEG_W-1:0] diff_zero;
  wire [SEGS*SEG_W-1:0] diff_one;
  genvar seg;
  generate
    for (seg = 0; seg < SEGS; seg = seg + 1) begin : g_seg
      wire [WORD_W-1:0] vx = value_x[seg*WORD_W+:WORD_W];
      wire [WORD_W-1:0] vy = value_y[seg*WORD_W+:WORD_W];
      wire [WORD_W-1:0] dx = diff_x[seg*WORD_W+:WORD_W];
      wire [WORD_W-1:0] dy = diff_y[seg*WORD_W+:WORD_W];
      // Add one through the low bit, so each sum stays one adder
      /* verilator lint_off UNUSEDSIGNAL */
      wire [WORD_W+1:0] v_inc = {1'b0, vx, 1'b1} + {1'b0, vy, 1'b1};
      wire [WORD_W+1:0] d_inc = {1'b0, dx, 1'b1} + {1'b0, dy, 1'b1};
      /* verilator lint_on UNUSEDSIGNAL */
      assign value_zero[seg*SEG_W+:SEG_W] = {1'b0, vx} + {1'b0, vy};
      assign value_one[seg*SEG_W+:SEG_W]  = v_inc[WORD_W+1:1];
      assign diff_zero[seg*SEG_W+:SEG_W]  = {1'b0, dx} + {1'b0, dy};
      assign diff_one[seg*SEG_W+:SEG_W]   = d_inc[WORD_W+1:1];
    end
  endgenerate

  reg                  o1_valid_reg;
  reg [SEGS*SEG_W-1:0] o1_value_zero_reg;
  reg [SEGS*SEG_W-1:0] o1_value_one_reg;
  reg [SEGS*SEG_W-1:0] o1_diff_zero_reg;
  reg [SEGS*SEG_W-1:0] o1_diff_one_reg;
  reg                  o1_cin_reg;
  reg                  o1_diff_top_reg;
  reg [    SLOT_W-1:0] o1_slot_reg;
  reg [ REG_IDX_W-1:0] o1_dst_reg;
  reg [BEAT_IDX_W-1:0] o1_last_beat_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      o1_valid_reg <= 1'b0;
    end else begin
      o1_valid_reg <= in_valid;
    end
    o1_value_zero_reg <= value_zero;
    o1_value_one_reg  <= value_one;
    o1_diff_zero_reg  <= diff_zero;
    o1_diff_one_reg   <= diff_one;
    o1_cin_reg        <= low_carry_out;
    o1_diff_top_reg   <= diff_majority[VAL_W-1];
    o1_slot_reg       <= in_slot;
    o1_dst_reg        <= in_dst;
    o1_last_beat_reg  <= in_last_beat;
  end

  // Select segments along the carry chains
  // The plain sum is below the modulus when chosen, so its top segment is unused
  /* verilator lint_off UNUSEDSIGNAL */
  reg     [PAD_W-1:0] value_full;
  /* verilator lint_on UNUSEDSIGNAL */
  reg     [PAD_W-1:0] diff_full;
  reg                 value_chain;
  reg                 diff_chain;
  integer             s;
  always @* begin
    value_chain = o1_cin_reg;
    diff_chain  = o1_cin_reg;
    value_full  = {PAD_W{1'b0}};
    diff_full   = {PAD_W{1'b0}};
    for (s = 0; s < SEGS; s = s + 1) begin
      value_full[s*WORD_W+:WORD_W] = value_chain ? o1_value_one_reg[s*SEG_W+:WORD_W] :
          o1_value_zero_reg[s*SEG_W+:WORD_W];
      diff_full[s*WORD_W+:WORD_W] = diff_chain ? o1_diff_one_reg[s*SEG_W+:WORD_W] :
          o1_diff_zero_reg[s*SEG_W+:WORD_W];
      value_chain = value_chain ? o1_value_one_reg[s*SEG_W+WORD_W] :
          o1_value_zero_reg[s*SEG_W+WORD_W];
      diff_chain = diff_chain ? o1_diff_one_reg[s*SEG_W+WORD_W] : o1_diff_zero_reg[s*SEG_W+WORD_W];
    end
  end

  // Subtract the modulus when the value is not below it
  wire not_below = diff_full[VAL_W] ^ o1_diff_top_reg;
  wire [MOD_W-1:0] result = not_below ? diff_full[MOD_W-1:0] : value_full[MOD_W-1:0];

  // Result buffer
  reg [MOD_W-1:0] buf_data_reg[0:DEPTH-1];
  reg [SLOT_W-1:0] buf_slot_reg[0:DEPTH-1];
  reg [REG_IDX_W-1:0] buf_dst_reg[0:DEPTH-1];
  reg [BEAT_IDX_W-1:0] buf_last_beat_reg[0:DEPTH-1];
  reg [PTR_W-1:0] wr_ptr_reg;
  reg [PTR_W-1:0] rd_ptr_reg;
  reg [COUNT_W-1:0] fill_reg;
  reg [BEAT_IDX_W-1:0] beat_reg;
  reg [COUNT_W-1:0] credit_reg;

  // Offer a result straight from the resolve stage while the buffer is empty
  wire held = fill_reg != {COUNT_W{1'b0}};
  wire pass = !held && o1_valid_reg;
  wire [SLOT_W-1:0] head_slot = pass ? o1_slot_reg : buf_slot_reg[rd_ptr_reg];
  wire [REG_IDX_W-1:0] head_dst = pass ? o1_dst_reg : buf_dst_reg[rd_ptr_reg];
  wire [BEAT_IDX_W-1:0] head_last_beat = pass ? o1_last_beat_reg : buf_last_beat_reg[rd_ptr_reg];
  wire head_last = beat_reg == head_last_beat;
  wire beat_done = m_wr_valid && m_wr_ready;
  wire pop = beat_done && head_last;

  always @(posedge clk) begin
    if (o1_valid_reg) begin
      buf_data_reg[wr_ptr_reg]      <= result;
      buf_slot_reg[wr_ptr_reg]      <= o1_slot_reg;
      buf_dst_reg[wr_ptr_reg]       <= o1_dst_reg;
      buf_last_beat_reg[wr_ptr_reg] <= o1_last_beat_reg;
    end
  end

  // Advance the pointers and the beat
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg   <= {PTR_W{1'b0}};
      rd_ptr_reg   <= {PTR_W{1'b0}};
      fill_reg     <= {COUNT_W{1'b0}};
      beat_reg     <= {BEAT_IDX_W{1'b0}};
      credit_reg   <= DEPTH[COUNT_W-1:0];
      m_done_valid <= 1'b0;
    end else begin
      if (o1_valid_reg) begin
        wr_ptr_reg <= (wr_ptr_reg == LAST_ENTRY[PTR_W-1:0]) ? {PTR_W{1'b0}} : wr_ptr_reg + 1'b1;
      end
      if (pop) begin
        rd_ptr_reg <= (rd_ptr_reg == LAST_ENTRY[PTR_W-1:0]) ? {PTR_W{1'b0}} : rd_ptr_reg + 1'b1;
        beat_reg   <= {BEAT_IDX_W{1'b0}};
      end else if (beat_done) begin
        beat_reg <= beat_reg + 1'b1;
      end
      fill_reg <= fill_reg + {{(COUNT_W - 1) {1'b0}}, o1_valid_reg} - {{(COUNT_W - 1) {1'b0}}, pop};
      credit_reg <= credit_reg - {{(COUNT_W - 1) {1'b0}}, credit_take} +
          {{(COUNT_W - 1) {1'b0}}, pop};
      m_done_valid <= pop;
    end
    m_done_slot <= head_slot;
  end

  assign credit_ok = credit_reg != {COUNT_W{1'b0}};

  // Present the head beat
  reg [MAX_CHUNKS*CHUNK_W-1:0] head_wide;
  reg [CHUNK_W-1:0] head_beat;
  integer b;
  always @* begin
    head_wide = {MAX_CHUNKS * CHUNK_W{1'b0}};
    head_wide[MOD_W-1:0] = pass ? result : buf_data_reg[rd_ptr_reg];
    head_beat = {CHUNK_W{1'b0}};
    for (b = 0; b < MAX_CHUNKS; b = b + 1) begin
      if (beat_reg == b[BEAT_IDX_W-1:0]) head_beat = head_wide[b*CHUNK_W+:CHUNK_W];
    end
  end

  assign m_wr_valid = held || o1_valid_reg;
  assign m_wr_slot  = head_slot;
  assign m_wr_reg   = head_dst;
  assign m_wr_beat  = beat_reg;
  assign m_wr_data  = head_beat;
  assign m_wr_final = head_last;

endmodule
