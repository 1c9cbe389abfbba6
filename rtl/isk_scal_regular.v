// Regular signed window recoder
`include "isk_defs.vh"

module isk_scal_regular (
    input wire clk,
    input wire rst_n,

    // recode request: an odd value of up to ten words
    input  wire                     s_valid,
    output wire                     s_ready,
    input  wire [  `ISK_SLOT_W-1:0] s_slot,
    input  wire                     s_stream,
    input  wire [              2:0] s_width,
    input  wire [`ISK_BITLEN_W-1:0] s_bitlen,
    input  wire [            639:0] s_value,

    // digit store write
    output wire        m_wr_valid,
    input  wire        m_wr_ready,
    output wire [ 8:0] m_wr_addr,
    output wire [63:0] m_wr_data,

    // stream start state for the digit reader, held until taken
    output wire                 m_init_valid,
    input  wire                 m_init_ready,
    output wire [`ISK_SLOT_W:0] m_init_stream,
    output wire [          2:0] m_init_width,
    output wire [          9:0] m_init_ptr,
    output wire [          9:0] m_init_left,

    // one-cycle pulse once the reader holds the stream
    output wire m_done
);

  localparam integer VALUE_W = 640;
  localparam integer WORD_W = `ISK_WORD_W;
  localparam integer ACC_W = 70;
  localparam integer STREAM_W = `ISK_SLOT_W + 1;
  localparam [9:0] STREAM_BITS = 10'd640;
  localparam [3:0] TOP_WORD = 4'd9;
  localparam [`ISK_BITLEN_W:0] BLIND_BITS = 11'd65;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_RUN = 3'd1;
  localparam [2:0] ST_FLUSH = 3'd2;
  localparam [2:0] ST_INIT = 3'd3;
  localparam [2:0] ST_DONE = 3'd4;

  reg  [            2:0] state_reg;
  reg  [   STREAM_W-1:0] stream_reg;
  reg  [            2:0] width_reg;
  reg  [`ISK_BITLEN_W:0] target_reg;
  reg  [    VALUE_W-1:0] value_reg;
  reg  [`ISK_BITLEN_W:0] pos_reg;
  reg  [            9:0] digits_reg;
  reg  [            9:0] bits_reg;
  reg  [      ACC_W-1:0] acc_reg;
  reg  [            6:0] count_reg;
  reg  [            3:0] word_reg;
  reg                    wbuf_valid_reg;
  reg  [           63:0] wbuf_data_reg;
  reg  [            8:0] wbuf_addr_reg;

  wire [            8:0] base = {stream_reg, 3'b000} + {2'b00, stream_reg, 1'b0};

  // Digit i is 2 t + 1 - 2^w for t = bits w i + w .. w i + 1, so it needs no adder
  reg                    top_bit;
  always @(*) begin
    case (width_reg)
      3'd1: top_bit = value_reg[1];
      3'd2: top_bit = value_reg[2];
      3'd3: top_bit = value_reg[3];
      3'd4: top_bit = value_reg[4];
      default: top_bit = value_reg[5];
    endcase
  end

  // The last digit is what remains above the others, which is always 1
  wire             last = (pos_reg >= target_reg);
  wire             negative = !last && !top_bit;
  wire [      3:0] index_mask = (4'd1 << (width_reg - 3'd1)) - 4'd1;
  wire [      3:0] index = (value_reg[4:1] ^ {4{negative}}) & index_mask;
  wire [      5:0] token = {1'b0, index, negative};

  wire [ACC_W-1:0] acc_next = (acc_reg << width_reg) | {{(ACC_W - 6) {1'b0}}, token};
  wire [      6:0] count_next = count_reg + {4'd0, width_reg};
  wire             word_full = count_next[6];
  wire [      2:0] word_offset = count_next[2:0];
  wire             step = (state_reg == ST_RUN) && !wbuf_valid_reg;
  wire             flush = (state_reg == ST_FLUSH) && !wbuf_valid_reg;
  wire             wr_take = m_wr_valid && m_wr_ready;
  wire [      6:0] pad = 7'd64 - count_reg;

  assign s_ready = (state_reg == ST_IDLE);

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
    end else begin
      case (state_reg)
        ST_IDLE:  if (s_valid) state_reg <= ST_RUN;
        ST_RUN:   if (step && last) state_reg <= ST_FLUSH;
        ST_FLUSH: if (flush) state_reg <= ST_INIT;
        ST_INIT:  if (m_init_valid && m_init_ready) state_reg <= ST_DONE;
        ST_DONE:  state_reg <= ST_IDLE;
        default:  state_reg <= ST_IDLE;
      endcase
    end
  end

  // Take the request, then one digit per step
  always @(posedge clk) begin
    if (s_valid && s_ready) begin
      stream_reg <= {s_slot, s_stream};
      width_reg  <= s_width;
      target_reg <= {1'b0, s_bitlen} + BLIND_BITS;
      value_reg  <= s_value;
      pos_reg    <= {(`ISK_BITLEN_W + 1) {1'b0}};
      digits_reg <= 10'd0;
      bits_reg   <= 10'd0;
      acc_reg    <= {ACC_W{1'b0}};
      count_reg  <= 7'd0;
      word_reg   <= TOP_WORD;
    end else if (step) begin
      value_reg  <= value_reg >> width_reg;
      pos_reg    <= pos_reg + {8'd0, width_reg};
      digits_reg <= digits_reg + 1'b1;
      bits_reg   <= bits_reg + {7'd0, width_reg};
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

  assign m_wr_valid    = wbuf_valid_reg;
  assign m_wr_addr     = wbuf_addr_reg;
  assign m_wr_data     = wbuf_data_reg;

  // Hand the stream over once its last word is written
  assign m_init_valid  = (state_reg == ST_INIT) && !wbuf_valid_reg;
  assign m_init_stream = stream_reg;
  assign m_init_width  = width_reg;
  assign m_init_ptr    = STREAM_BITS - bits_reg;
  assign m_init_left   = digits_reg;

  assign m_done        = (state_reg == ST_DONE);

  wire unused_regular = ^{pad[6], token[5]};

endmodule
