// Long exponent windows
`include "isk_defs.vh"

module isk_scal_lwin (
    input wire clk,
    input wire rst_n,

    // effective exponent length from isk_dma
    input wire                       s_dig_valid,
    input wire [    `ISK_SLOT_W-1:0] s_dig_slot,
    input wire [`ISK_DESC_LEN_W-1:0] s_dig_len,

    // LWIN request
    input  wire                      s_valid,
    output wire                      s_ready,
    input  wire [   `ISK_SLOT_W-1:0] s_slot,
    input  wire [`ISK_REG_IDX_W-1:0] s_srca,
    input  wire                      s_three,
    input  wire                      s_first,

    // operand memory read of the piece's registers
    output wire                       m_rd_valid,
    input  wire                       m_rd_ready,
    output wire [ `ISK_REG_IDX_W-1:0] m_rd_reg,
    output wire [`ISK_BEAT_IDX_W-1:0] m_rd_beat,
    output wire                       m_rd_final,
    input  wire                       s_rsp_valid,
    input  wire [    `ISK_BEAT_W-1:0] s_rsp_data,

    // piece for the recoder, held until taken
    output wire                     m_valid,
    input  wire                     m_ready,
    output wire [   `ISK_REG_W-1:0] m_value,
    output wire [`ISK_BITLEN_W-1:0] m_bits,
    output wire                     m_zero
);

  localparam integer WORD_W = `ISK_WORD_W;
  localparam integer BEAT_W = `ISK_BEAT_W;
  localparam integer LEN_W = 10;
  localparam integer BITS_W = `ISK_LBITLEN_W;
  localparam integer DIGITS_W = 11;
  localparam integer PIECE_W = 4;
  localparam integer COUNT_W = 8;
  localparam integer SPAN_W = 4 * BEAT_W;
  localparam integer PIECE_BITS = 8 * WORD_W;
  localparam [LEN_W-1:0] LEN_MAX = `ISK_LONG_BYTES;
  localparam [COUNT_W-1:0] PIECE_DIGITS = 8'd128;

  // Reciprocal of 3: floor(x * 2731 / 2^13) = floor(x / 3) for x up to 4,098
  localparam [11:0] THIRD = 12'd2731;
  localparam integer THIRD_SHIFT = 13;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_DIGITS = 3'd1;
  localparam [2:0] ST_PIECES = 3'd2;
  localparam [2:0] ST_CURSOR = 3'd3;
  localparam [2:0] ST_PLACE = 3'd4;
  localparam [2:0] ST_READ = 3'd5;
  localparam [2:0] ST_SHIFT = 3'd6;
  localparam [2:0] ST_HOLD = 3'd7;

  integer i;

  // Effective length and piece cursor per slot
  reg [LEN_W-1:0] len_reg[0:`ISK_SLOTS-1];
  reg [PIECE_W-1:0] cursor_reg[0:`ISK_SLOTS-1];

  reg [2:0] state_reg;
  reg [`ISK_SLOT_W-1:0] slot_reg;
  reg [`ISK_REG_IDX_W-1:0] srca_reg;
  reg three_reg;
  reg first_reg;
  reg [LEN_W-1:0] le_reg;
  reg [DIGITS_W-1:0] digits_reg;
  reg [PIECE_W-1:0] pieces_reg;
  reg [COUNT_W-1:0] top_digits_reg;
  reg [PIECE_W-1:0] piece_reg;
  reg zero_reg;
  reg [COUNT_W-1:0] count_reg;
  reg [`ISK_REG_IDX_W-1:0] reg_lo_reg;
  reg [`ISK_REG_IDX_W-1:0] reg_hi_reg;
  reg [1:0] offset_reg;
  reg [BITS_W-1:0] limit_reg;
  reg [1:0] rd_beat_reg;
  reg [1:0] rsp_beat_reg;
  reg rd_busy_reg;
  reg [SPAN_W-1:0] span_reg;
  reg [`ISK_REG_W-1:0] value_reg;
  reg [`ISK_BITLEN_W-1:0] bits_reg;

  wire accept = s_valid && s_ready;
  wire rd_grant = m_rd_valid && m_rd_ready;
  wire rsp_last = s_rsp_valid && (rsp_beat_reg == 2'd3);

  assign s_ready = (state_reg == ST_IDLE);

  // Record the effective length of each slot
  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < `ISK_SLOTS; i = i + 1) len_reg[i] <= {LEN_W{1'b0}};
    end else if (s_dig_valid) begin
      len_reg[s_dig_slot] <= (s_dig_len > {6'd0, LEN_MAX}) ? LEN_MAX : s_dig_len[LEN_W-1:0];
    end
  end

  // Digit count D = ceil(8 Le / w)
  wire [BITS_W-1:0] len_bits = {le_reg, 3'b000};
  wire [BITS_W-1:0] third_in = len_bits + 13'd2;
  wire [BITS_W+11:0] third_product = third_in * THIRD;
  wire [DIGITS_W-1:0] digits_three = third_product[THIRD_SHIFT+:DIGITS_W];
  wire [DIGITS_W-1:0] digits_four = {le_reg, 1'b0};

  // Piece count and the top piece's digits
  wire [DIGITS_W-1:0] digits_round = digits_reg + 11'd127;
  wire [PIECE_W-1:0] pieces = digits_round[DIGITS_W-1:7];
  wire [PIECE_W-1:0] pieces_below = pieces - 1'b1;
  wire [DIGITS_W-1:0] top_digits = digits_reg - {pieces_below, 7'd0};

  // Piece to take now
  wire [PIECE_W-1:0] cursor = cursor_reg[slot_reg];
  wire [PIECE_W-1:0] remaining = first_reg ? pieces_reg : cursor;
  wire [PIECE_W-1:0] piece = remaining - 1'b1;

  // First word and bit of the piece: 8p words for w = 4, 6p words for w = 3
  wire [6:0] start_word = three_reg ? ({1'b0, piece_reg, 2'b00} + {2'b00, piece_reg, 1'b0}) :
      {piece_reg, 3'b000};
  wire [BITS_W-1:0] start_bit = {start_word, 6'd0};
  wire [`ISK_REG_IDX_W-1:0] reg_lo = srca_reg + {2'b00, start_word[5:3]};
  wire [`ISK_REG_IDX_W-1:0] reg_hi = (start_word[5:3] == 3'd7) ? reg_lo : reg_lo + 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
    end else begin
      case (state_reg)
        ST_IDLE:   if (accept) state_reg <= ST_DIGITS;
        ST_DIGITS: state_reg <= ST_PIECES;
        ST_PIECES: state_reg <= ST_CURSOR;
        ST_CURSOR: state_reg <= ST_PLACE;
        ST_PLACE:  state_reg <= zero_reg ? ST_HOLD : ST_READ;
        ST_READ:   if (rsp_last) state_reg <= ST_SHIFT;
        ST_SHIFT:  state_reg <= ST_HOLD;
        ST_HOLD:   if (m_ready) state_reg <= ST_IDLE;
        default:   state_reg <= ST_IDLE;
      endcase
    end
  end

  // Take the request and size the exponent
  always @(posedge clk) begin
    if (accept) begin
      slot_reg  <= s_slot;
      srca_reg  <= s_srca;
      three_reg <= s_three;
      first_reg <= s_first;
      le_reg    <= len_reg[s_slot];
    end
    if (state_reg == ST_DIGITS) begin
      digits_reg <= three_reg ? digits_three : digits_four;
    end
    if (state_reg == ST_PIECES) begin
      pieces_reg     <= pieces;
      top_digits_reg <= top_digits[COUNT_W-1:0];
    end
    if (state_reg == ST_CURSOR) begin
      piece_reg <= piece;
      zero_reg  <= (remaining == 0);
      count_reg <= (piece == pieces_below) ? top_digits_reg : PIECE_DIGITS;
    end
    if (state_reg == ST_PLACE) begin
      reg_lo_reg <= reg_lo;
      reg_hi_reg <= reg_hi;
      offset_reg <= start_word[2:1];
      limit_reg <= len_bits - start_bit;
      bits_reg   <= zero_reg ? {`ISK_BITLEN_W{1'b0}} :
          three_reg ? ({2'b00, count_reg} + {1'b0, count_reg, 1'b0}) : {count_reg, 2'b00};
    end
  end

  // Step the cursor down one piece
  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < `ISK_SLOTS; i = i + 1) cursor_reg[i] <= {PIECE_W{1'b0}};
    end else if (state_reg == ST_CURSOR) begin
      cursor_reg[slot_reg] <= (remaining == 0) ? {PIECE_W{1'b0}} : piece;
    end
  end

  // Read beats 0 and 1 of the two registers the piece can span
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_busy_reg <= 1'b0;
    end else begin
      if ((state_reg == ST_PLACE) && !zero_reg) rd_busy_reg <= 1'b1;
      else if (rd_grant && (rd_beat_reg == 2'd3)) rd_busy_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (state_reg == ST_PLACE) begin
      rd_beat_reg  <= 2'd0;
      rsp_beat_reg <= 2'd0;
    end else begin
      if (rd_grant) rd_beat_reg <= rd_beat_reg + 2'd1;
      if (s_rsp_valid) rsp_beat_reg <= rsp_beat_reg + 2'd1;
    end
  end

  assign m_rd_valid = rd_busy_reg;
  assign m_rd_reg   = rd_beat_reg[1] ? reg_hi_reg : reg_lo_reg;
  assign m_rd_beat  = {1'b0, rd_beat_reg[0]};
  assign m_rd_final = rd_beat_reg[0];

  // Collect the four beats
  always @(posedge clk) begin
    if (s_rsp_valid && (state_reg == ST_READ)) span_reg[rsp_beat_reg*BEAT_W+:BEAT_W] <= s_rsp_data;
  end

  // Select the piece's words and clear the bits from 8 Le up
  wire [SPAN_W-1:0] span_shifted = span_reg >> {offset_reg, 7'd0};
  wire [3:0] limit_words = (limit_reg[BITS_W-1:9] != 0) ? 4'd8 : {1'b0, limit_reg[8:6]};
  reg [PIECE_BITS-1:0] piece_mask;
  always @(*) begin
    for (i = 0; i < 8; i = i + 1) begin
      if (limit_words > i[3:0]) begin
        piece_mask[i*WORD_W+:WORD_W] = {WORD_W{1'b1}};
      end else if (limit_words == i[3:0]) begin
        piece_mask[i*WORD_W+:WORD_W] = ({{(WORD_W - 1) {1'b0}}, 1'b1} << limit_reg[5:0]) - 1'b1;
      end else begin
        piece_mask[i*WORD_W+:WORD_W] = {WORD_W{1'b0}};
      end
    end
  end

  always @(posedge clk) begin
    if (state_reg == ST_PLACE) begin
      value_reg <= {`ISK_REG_W{1'b0}};
    end else if (state_reg == ST_SHIFT) begin
      value_reg <= {{(`ISK_REG_W - PIECE_BITS) {1'b0}}, span_shifted[PIECE_BITS-1:0] & piece_mask};
    end
  end

  assign m_valid = (state_reg == ST_HOLD);
  assign m_value = value_reg;
  assign m_bits  = bits_reg;
  assign m_zero  = zero_reg;

  wire unused_lwin = ^{third_product[BITS_W+11:THIRD_SHIFT+DIGITS_W],
      third_product[THIRD_SHIFT-1:0], digits_round[6:0], top_digits[DIGITS_W-1:COUNT_W],
      span_shifted[SPAN_W-1:PIECE_BITS], start_word[0]};

endmodule
