// SHA-512 block buffer and padding
module isk_sha_pack (
    input wire clk,
    input wire rst_n,
    input wire clear,

    // message words, byte 0 in bits 7:0
    input  wire        s_word_valid,
    output wire        s_word_ready,
    input  wire [63:0] s_word_data,
    input  wire [ 3:0] s_word_bytes,
    input  wire        s_word_last,

    // blocks to the rounds
    output wire          m_block_valid,
    input  wire          m_block_ready,
    output wire [1023:0] m_block_data,

    output wire done
);

  localparam integer WORD_W = 64;
  localparam integer WORDS = 16;
  localparam integer LEN_W = 17;
  localparam [3:0] LAST_WORD = 4'd15;
  localparam [3:0] LENGTH_WORD = 4'd14;
  localparam [3:0] FULL_BYTES = 4'd8;
  localparam [WORD_W-1:0] MARK_WORD = {1'b1, {(WORD_W - 1) {1'b0}}};

  localparam [1:0] ST_DATA = 2'd0;
  localparam [1:0] ST_MARK = 2'd1;
  localparam [1:0] ST_ZERO = 2'd2;
  localparam [1:0] ST_DONE = 2'd3;

  // Keep the low bytes of a word and set the byte after them to 0x80
  function [WORD_W-1:0] close_word;
    input [WORD_W-1:0] data;
    input [3:0] bytes;
    integer j;
    begin
      for (j = 0; j < 8; j = j + 1) begin
        if (j[3:0] < bytes) close_word[j*8+:8] = data[j*8+:8];
        else if (j[3:0] == bytes) close_word[j*8+:8] = 8'h80;
        else close_word[j*8+:8] = 8'h00;
      end
    end
  endfunction

  // Turn message byte order into a big-endian schedule word
  function [WORD_W-1:0] swap_bytes;
    input [WORD_W-1:0] data;
    integer j;
    begin
      for (j = 0; j < 8; j = j + 1) swap_bytes[j*8+:8] = data[(7-j)*8+:8];
    end
  endfunction

  reg [1:0] state_reg;
  reg [3:0] pointer_reg;
  reg full_reg;
  reg length_here_reg;
  reg [LEN_W-1:0] length_reg;
  reg [WORD_W-1:0] buffer_reg[0:WORDS-1];

  wire data_take = s_word_valid && s_word_ready;
  wire block_take = m_block_valid && m_block_ready;
  wire pad_write = !full_reg && ((state_reg == ST_MARK) || (state_reg == ST_ZERO));
  wire write = data_take || pad_write;
  wire short_word = (s_word_bytes < FULL_BYTES);
  wire [3:0] kept_bytes = short_word ? s_word_bytes : FULL_BYTES;
  wire [WORD_W-1:0] bit_length = {{(WORD_W - LEN_W - 3) {1'b0}}, length_reg, 3'b000};
  integer i;

  assign s_word_ready = (state_reg == ST_DATA) && !full_reg;
  assign m_block_valid = full_reg;
  assign done = (state_reg == ST_DONE) && !full_reg;

  // Pick the word to write
  reg [WORD_W-1:0] word;
  always @(*) begin
    word = {WORD_W{1'b0}};
    if (state_reg == ST_DATA) begin
      word = swap_bytes(s_word_last ? close_word(s_word_data, kept_bytes) : s_word_data);
    end else if (state_reg == ST_MARK) begin
      word = MARK_WORD;
    end else if ((pointer_reg == LAST_WORD) && length_here_reg) begin
      word = bit_length;
    end
  end

  // Step the padding
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      state_reg       <= ST_DATA;
      pointer_reg     <= 4'd0;
      full_reg        <= 1'b0;
      length_here_reg <= 1'b0;
    end else begin
      if (write) begin
        pointer_reg <= pointer_reg + 4'd1;
        if (pointer_reg == LAST_WORD) full_reg <= 1'b1;
      end else if (block_take) begin
        full_reg <= 1'b0;
      end

      // A closing mark at word 14 leaves no room for the length, and one at word 15 fills the block
      case (state_reg)
        ST_DATA: begin
          if (data_take && s_word_last) begin
            if (short_word) begin
              state_reg       <= ST_ZERO;
              length_here_reg <= (pointer_reg != LENGTH_WORD);
            end else begin
              state_reg <= ST_MARK;
            end
          end
        end
        ST_MARK: begin
          if (pad_write) begin
            state_reg       <= ST_ZERO;
            length_here_reg <= (pointer_reg != LENGTH_WORD);
          end
        end
        ST_ZERO: begin
          if (pad_write && (pointer_reg == LAST_WORD)) begin
            if (length_here_reg) state_reg <= ST_DONE;
            length_here_reg <= 1'b1;
          end
        end
        default: ;
      endcase
    end
  end

  // Fill the buffer and count the message bytes
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      for (i = 0; i < WORDS; i = i + 1) buffer_reg[i] <= {WORD_W{1'b0}};
      length_reg <= {LEN_W{1'b0}};
    end else begin
      if (write) buffer_reg[pointer_reg] <= word;
      if (data_take) length_reg <= length_reg + {{(LEN_W - 4) {1'b0}}, kept_bytes};
    end
  end

  genvar k;
  generate
    for (k = 0; k < WORDS; k = k + 1) begin : g_block
      assign m_block_data[k*WORD_W+:WORD_W] = buffer_reg[k];
    end
  endgenerate

endmodule
