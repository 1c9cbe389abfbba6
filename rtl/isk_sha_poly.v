// Message polynomial hash over GF(2^128)
module isk_sha_poly (
    input wire clk,
    input wire rst_n,
    input wire clear,

    // hash key
    input wire         key_valid,
    input wire [127:0] key_data,

    // stream words, byte 0 in bits 7:0
    input  wire        s_word_valid,
    output wire        s_word_ready,
    input  wire [63:0] s_word_data,
    input  wire [ 3:0] s_word_bytes,
    input  wire        s_word_last,

    output wire         done,
    output wire [127:0] tag
);

  localparam integer WORD_W = 64;
  localparam integer FIELD_W = 128;
  localparam integer DIGIT_W = 16;
  localparam integer LEN_W = 17;
  localparam [2:0] LAST_STEP = 3'd7;
  localparam [3:0] FULL_BYTES = 4'd8;

  // Keep the low bytes of a word
  function [WORD_W-1:0] keep_bytes;
    input [WORD_W-1:0] data;
    input [3:0] bytes;
    integer j;
    begin
      for (j = 0; j < 8; j = j + 1) begin
        keep_bytes[j*8+:8] = (j[3:0] < bytes) ? data[j*8+:8] : 8'h00;
      end
    end
  endfunction

  // Multiply by x^16, add digit times key, and reduce by x^128 + x^7 + x^2 + x + 1
  function [FIELD_W-1:0] step;
    input [FIELD_W-1:0] acc;
    input [DIGIT_W-1:0] digit;
    input [FIELD_W-1:0] key;
    integer j;
    reg [FIELD_W+DIGIT_W-1:0] wide;
    reg [DIGIT_W-1:0] high;
    begin
      wide = {acc, {DIGIT_W{1'b0}}};
      for (j = 0; j < DIGIT_W; j = j + 1) begin
        if (digit[j]) wide = wide ^ ({{DIGIT_W{1'b0}}, key} << j);
      end
      high = wide[FIELD_W+:DIGIT_W];
      step = wide[FIELD_W-1:0] ^ {{(FIELD_W - DIGIT_W) {1'b0}}, high} ^
          {{(FIELD_W - DIGIT_W - 1) {1'b0}}, high, 1'b0} ^
          {{(FIELD_W - DIGIT_W - 2) {1'b0}}, high, 2'b00} ^
          {{(FIELD_W - DIGIT_W - 7) {1'b0}}, high, 7'b0000000};
    end
  endfunction

  reg [FIELD_W-1:0] key_reg;
  reg [FIELD_W-1:0] acc_reg;
  reg [FIELD_W-1:0] operand_reg;
  reg [FIELD_W-1:0] collect_reg;
  reg [LEN_W-1:0] length_reg;
  reg [1:0] count_reg;
  reg ended_reg;
  reg busy_reg;
  reg length_sent_reg;
  reg [2:0] step_reg;

  wire take = s_word_valid && s_word_ready;
  wire short_word = (s_word_bytes < FULL_BYTES);
  wire [3:0] kept_bytes = short_word ? s_word_bytes : FULL_BYTES;
  wire [WORD_W-1:0] kept_data = keep_bytes(s_word_data, kept_bytes);
  wire block_ready = (count_reg == 2'd2) || (ended_reg && (count_reg != 2'd0));
  wire start_block = !busy_reg && block_ready;
  wire start_length = !busy_reg && ended_reg && (count_reg == 2'd0) && !length_sent_reg;
  wire [FIELD_W-1:0] length_block = {{(FIELD_W - LEN_W) {1'b0}}, length_reg};

  assign s_word_ready = !ended_reg && (count_reg != 2'd2);
  assign done = length_sent_reg && !busy_reg;
  assign tag = acc_reg;

  // Sequence the multiplications
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      count_reg       <= 2'd0;
      ended_reg       <= 1'b0;
      busy_reg        <= 1'b0;
      length_sent_reg <= 1'b0;
      step_reg        <= 3'd0;
    end else begin
      if (start_block) count_reg <= 2'd0;
      else if (take && (kept_bytes != 4'd0)) count_reg <= count_reg + 2'd1;
      if (take && s_word_last) ended_reg <= 1'b1;
      if (start_length) length_sent_reg <= 1'b1;
      if (start_block || start_length) begin
        busy_reg <= 1'b1;
        step_reg <= 3'd0;
      end else if (busy_reg) begin
        step_reg <= step_reg + 3'd1;
        if (step_reg == LAST_STEP) busy_reg <= 1'b0;
      end
    end
  end

  // Collect blocks and multiply one digit per cycle, most significant first
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      key_reg     <= {FIELD_W{1'b0}};
      acc_reg     <= {FIELD_W{1'b0}};
      operand_reg <= {FIELD_W{1'b0}};
      collect_reg <= {FIELD_W{1'b0}};
      length_reg  <= {LEN_W{1'b0}};
    end else begin
      if (key_valid) key_reg <= key_data;
      if (take) begin
        length_reg <= length_reg + {{(LEN_W - 4) {1'b0}}, kept_bytes};
        if (count_reg[0]) collect_reg[WORD_W+:WORD_W] <= kept_data;
        else collect_reg[0+:WORD_W] <= kept_data;
      end
      if (start_block || start_length) begin
        operand_reg <= acc_reg ^ (start_block ? collect_reg : length_block);
        acc_reg     <= {FIELD_W{1'b0}};
        if (start_block) collect_reg <= {FIELD_W{1'b0}};
      end else if (busy_reg) begin
        acc_reg     <= step(acc_reg, operand_reg[FIELD_W-1-:DIGIT_W], key_reg);
        operand_reg <= operand_reg << DIGIT_W;
      end
    end
  end

endmodule
