// Scalar recoder
`include "isk_defs.vh"

module isk_scal_recode (
    input wire clk,
    input wire rst_n,

    // recode request
    input  wire                     s_valid,
    output wire                     s_ready,
    input  wire [  `ISK_SLOT_W-1:0] s_slot,
    input  wire                     s_stream,
    input  wire                     s_fixed,
    input  wire [              2:0] s_width,
    input  wire [`ISK_BITLEN_W-1:0] s_bitlen,
    input  wire [   `ISK_REG_W-1:0] s_value,

    // digit store write
    output wire        m_wr_valid,
    input  wire        m_wr_ready,
    output wire [ 8:0] m_wr_addr,
    output wire [63:0] m_wr_data,

    // stream start state for the digit reader
    output wire                 m_init_valid,
    output wire [`ISK_SLOT_W:0] m_init_stream,
    output wire                 m_init_fixed,
    output wire [          2:0] m_init_width,
    output wire [          9:0] m_init_ptr,
    output wire [          9:0] m_init_left,
    output wire [          2:0] m_init_skip,

    // completion, held until taken
    output wire                   m_done_valid,
    input  wire                   m_done_ready,
    output wire [`ISK_SLOT_W-1:0] m_done_slot
);

  localparam integer REG_W = `ISK_REG_W;
  localparam integer WORD_W = `ISK_WORD_W;
  localparam integer ACC_W = 70;
  localparam integer STREAM_W = `ISK_SLOT_W + 1;
  localparam [9:0] STREAM_BITS = 10'd640;
  localparam [3:0] TOP_WORD = 4'd9;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_RUN = 2'd1;
  localparam [1:0] ST_FLUSH = 2'd2;
  localparam [1:0] ST_DONE = 2'd3;

  reg  [            1:0] state_reg;
  reg  [`ISK_SLOT_W-1:0] slot_reg;
  reg  [   STREAM_W-1:0] stream_reg;
  reg                    fixed_reg;
  reg  [            2:0] width_reg;
  reg  [            9:0] target_reg;
  reg  [      REG_W-1:0] value_reg;
  reg                    carry_reg;
  reg  [            9:0] pos_reg;
  reg  [            9:0] digits_reg;
  reg  [            9:0] bits_reg;
  reg  [      ACC_W-1:0] acc_reg;
  reg  [            6:0] count_reg;
  reg  [            3:0] word_reg;
  reg                    wbuf_valid_reg;
  reg  [           63:0] wbuf_data_reg;
  reg  [            8:0] wbuf_addr_reg;
  reg                    init_valid_reg;

  wire [            8:0] base = {stream_reg, 3'b000} + {2'b00, stream_reg, 1'b0};

  // Window value plus carry
  wire [            6:0] window = {1'b0, value_reg[5:0]} + {6'd0, carry_reg};
  wire [            6:0] modulus = 7'd1 << width_reg;
  wire [            6:0] low_mask = modulus - 7'd1;
  wire [            6:0] window_low = window & low_mask;
  wire                   odd = value_reg[0] ^ carry_reg;
  wire                   negative = window_low[width_reg-1];
  wire [            6:0] magnitude = negative ? (modulus - window_low) : window_low;
  wire [            6:0] half = (magnitude - 7'd1) >> 1;

  // Next token: a zero digit is one bit, a nonzero digit is flag, sign, index
  reg  [            5:0] token;
  reg  [            2:0] length;
  reg                    carry_next;
  always @(*) begin
    if (fixed_reg) begin
      token      = {2'b00, value_reg[3:0]} & low_mask[5:0];
      length     = width_reg;
      carry_next = 1'b0;
    end else if (!odd) begin
      token      = 6'd0;
      length     = 3'd1;
      carry_next = value_reg[0] & carry_reg;
    end else begin
      token      = {half[3:0], negative, 1'b1};
      length     = width_reg;
      carry_next = negative;
    end
  end

  wire [ACC_W-1:0] acc_next = (acc_reg << length) | {{(ACC_W - 6) {1'b0}}, token};
  wire [      6:0] count_next = count_reg + {4'd0, length};
  wire [      9:0] pos_next = pos_reg + {7'd0, length};
  wire             word_full = count_next[6];
  wire [      2:0] word_offset = count_next[2:0];
  wire             step = (state_reg == ST_RUN) && !wbuf_valid_reg;
  wire             last_step = step && (pos_next >= target_reg);
  wire             wr_take = m_wr_valid && m_wr_ready;
  wire             flush = (state_reg == ST_FLUSH) && !wbuf_valid_reg;
  wire [      6:0] pad = 7'd64 - count_reg;

  assign s_ready = (state_reg == ST_IDLE);

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
    end else begin
      case (state_reg)
        ST_IDLE: begin
          if (s_valid) state_reg <= (s_fixed && (s_bitlen == 0)) ? ST_FLUSH : ST_RUN;
        end
        ST_RUN:   if (last_step) state_reg <= ST_FLUSH;
        ST_FLUSH: if (flush) state_reg <= ST_DONE;
        ST_DONE:  if (m_done_valid && m_done_ready) state_reg <= ST_IDLE;
        default:  state_reg <= ST_IDLE;
      endcase
    end
  end

  // Take the request
  always @(posedge clk) begin
    if (s_valid && s_ready) begin
      slot_reg   <= s_slot;
      stream_reg <= {s_slot, s_stream};
      fixed_reg  <= s_fixed;
      width_reg  <= s_width;
      target_reg <= s_fixed ? s_bitlen : s_bitlen + 1'b1;
      value_reg  <= s_value;
      carry_reg  <= 1'b0;
      pos_reg    <= 10'd0;
      digits_reg <= 10'd0;
      bits_reg   <= 10'd0;
      count_reg  <= 7'd0;
      word_reg   <= TOP_WORD;
    end else if (step) begin
      value_reg  <= value_reg >> length;
      carry_reg  <= carry_next;
      pos_reg    <= pos_next;
      digits_reg <= digits_reg + 1'b1;
      bits_reg   <= bits_reg + {7'd0, length};
      acc_reg    <= acc_next;
      count_reg  <= word_full ? {4'd0, word_offset} : count_next;
      if (word_full) word_reg <= word_reg - 1'b1;
    end
  end

  // Write complete words from the top of the stream down
  always @(posedge clk) begin
    if (!rst_n) begin
      wbuf_valid_reg <= 1'b0;
    end else begin
      if (step && word_full) wbuf_valid_reg <= 1'b1;
      else if (flush && (count_reg != 0)) wbuf_valid_reg <= 1'b1;
      else if (wr_take) wbuf_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (step && word_full) begin
      wbuf_data_reg <= acc_next[{4'd0, word_offset}+:WORD_W];
      wbuf_addr_reg <= base + {5'd0, word_reg};
    end else if (flush) begin
      wbuf_data_reg <= acc_reg[WORD_W-1:0] << pad[5:0];
      wbuf_addr_reg <= base + {5'd0, word_reg};
    end
  end

  assign m_wr_valid = wbuf_valid_reg;
  assign m_wr_addr  = wbuf_addr_reg;
  assign m_wr_data  = wbuf_data_reg;

  // Hand the stream to the reader once its last word is written
  wire done_ready_state = (state_reg == ST_DONE) && !wbuf_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) init_valid_reg <= 1'b0;
    else init_valid_reg <= flush;
  end

  wire [9:0] skip_full = pos_reg - target_reg;

  assign m_init_valid  = init_valid_reg;
  assign m_init_stream = stream_reg;
  assign m_init_fixed  = fixed_reg;
  assign m_init_width  = width_reg;
  assign m_init_ptr    = STREAM_BITS - bits_reg;
  assign m_init_left   = fixed_reg ? digits_reg : target_reg;
  assign m_init_skip   = fixed_reg ? 3'd0 : skip_full[2:0];

  assign m_done_valid  = done_ready_state;
  assign m_done_slot   = slot_reg;

  wire unused_recode = ^{window[6], magnitude[6:5], half[6:4], pad[6], skip_full[9:3]};

endmodule
