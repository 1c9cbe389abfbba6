// Key message receiver
`include "isk_defs.vh"

module isk_key_rx (
    input wire clk,
    input wire rst_n,

    // key messages from the root of trust
    input  wire [`ISK_KEY_W-1:0] s_key_data,
    input  wire                  s_key_last,
    input  wire                  s_key_valid,
    output wire                  s_key_ready,

    // zeroize walker pending, error clear and zeroize pulses
    input wire hold,
    input wire zeroize,
    input wire err_clear,

    // complete message waiting for the key store
    output wire                                     m_commit_valid,
    output wire [              `ISK_KEY_SLOT_W-1:0] m_commit_slot,
    output wire [`ISK_KEY_WORDS_MAX*`ISK_KEY_W-1:0] m_commit_data,
    input  wire                                     m_commit_done,

    // dropped message record
    output wire       msg_err,
    output wire [2:0] err_reason,
    output wire [7:0] err_count,
    output wire [7:0] err_slot
);

  localparam integer WORDS = `ISK_KEY_WORDS_MAX;
  localparam integer WORD_W = `ISK_KEY_W;
  localparam integer INDEX_W = 4;
  localparam [INDEX_W-1:0] MAX_WORDS = `ISK_KEY_WORDS_MAX;

  // Receiver states
  localparam [1:0] RX_HEADER = 2'd0;
  localparam [1:0] RX_WORDS = 2'd1;
  localparam [1:0] RX_DROP = 2'd2;

  // Drop reasons
  localparam [2:0] WHY_NONE = 3'd0;
  localparam [2:0] WHY_SLOT = 3'd1;
  localparam [2:0] WHY_WORDS = 3'd2;
  localparam [2:0] WHY_RESERVED = 3'd3;
  localparam [2:0] WHY_EARLY_LAST = 3'd4;
  localparam [2:0] WHY_NO_LAST = 3'd5;

  reg [1:0] state_reg;
  reg [INDEX_W-1:0] count_reg;
  reg [INDEX_W-1:0] index_reg;
  reg [7:0] slot_field_reg;
  reg [WORD_W-1:0] word_reg[0:WORDS-1];
  reg commit_reg;
  reg msg_err_reg;
  reg [2:0] reason_reg;
  reg [7:0] count_err_reg;
  reg [7:0] slot_err_reg;

  wire ready = !hold && !commit_reg;
  wire fire = s_key_valid && ready && rst_n;

  // Check the header word
  wire [7:0] header_slot = s_key_data[`ISK_KH_SLOT];
  wire [INDEX_W-1:0] header_words = s_key_data[`ISK_KH_WORDS];
  wire header_rsvd = |s_key_data[`ISK_KH_RSVD];
  reg [2:0] header_why;
  always @* begin
    if (header_slot >= `ISK_KEY_SLOTS) begin
      header_why = WHY_SLOT;
    end else if (header_words == {INDEX_W{1'b0}} || header_words > MAX_WORDS) begin
      header_why = WHY_WORDS;
    end else if (header_rsvd) begin
      header_why = WHY_RESERVED;
    end else if (s_key_last) begin
      header_why = WHY_EARLY_LAST;
    end else begin
      header_why = WHY_NONE;
    end
  end

  // Check a key word against the header
  wire final_word = (index_reg == count_reg - {{(INDEX_W - 1) {1'b0}}, 1'b1});
  reg [2:0] word_why;
  always @* begin
    if (s_key_last && !final_word) begin
      word_why = WHY_EARLY_LAST;
    end else if (final_word && !s_key_last) begin
      word_why = WHY_NO_LAST;
    end else begin
      word_why = WHY_NONE;
    end
  end

  // Decide the outcome of this cycle
  wire header_fire = fire && state_reg == RX_HEADER;
  wire word_fire = fire && state_reg == RX_WORDS;
  wire [2:0] why = header_fire ? header_why : word_fire ? word_why : WHY_NONE;
  wire drop_record = !zeroize && (why != WHY_NONE);
  wire [7:0] drop_slot = header_fire ? header_slot : slot_field_reg;
  wire complete = word_fire && final_word && s_key_last && !zeroize;
  wire clear_words = zeroize || drop_record || m_commit_done || !rst_n;

  // Step the message state
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= RX_HEADER;
      count_reg <= {INDEX_W{1'b0}};
      index_reg <= {INDEX_W{1'b0}};
      slot_field_reg <= 8'd0;
      commit_reg <= 1'b0;
    end else begin
      case (state_reg)
        RX_HEADER: begin
          if (fire) begin
            slot_field_reg <= header_slot;
            count_reg <= header_words;
            index_reg <= {INDEX_W{1'b0}};
            if (header_why == WHY_NONE && !zeroize) begin
              state_reg <= RX_WORDS;
            end else if (!s_key_last) begin
              state_reg <= RX_DROP;
            end
          end
        end
        RX_WORDS: begin
          if (fire) begin
            index_reg <= index_reg + {{(INDEX_W - 1) {1'b0}}, 1'b1};
            if (s_key_last) begin
              state_reg <= RX_HEADER;
            end else if (final_word || zeroize) begin
              state_reg <= RX_DROP;
            end
          end else if (zeroize) begin
            state_reg <= RX_DROP;
          end
        end
        RX_DROP: begin
          if (fire && s_key_last) begin
            state_reg <= RX_HEADER;
          end
        end
        default: state_reg <= RX_HEADER;
      endcase

      if (complete) begin
        commit_reg <= 1'b1;
      end else if (zeroize || m_commit_done) begin
        commit_reg <= 1'b0;
      end
    end
  end

  // Buffer key words, and clear them when the message ends
  integer w;
  always @(posedge clk) begin
    for (w = 0; w < WORDS; w = w + 1) begin
      if (clear_words) begin
        word_reg[w] <= {WORD_W{1'b0}};
      end else if (word_fire && index_reg == w[INDEX_W-1:0]) begin
        word_reg[w] <= s_key_data;
      end
    end
  end

  // Record dropped messages
  always @(posedge clk) begin
    if (!rst_n) begin
      msg_err_reg <= 1'b0;
      reason_reg <= WHY_NONE;
      count_err_reg <= 8'd0;
      slot_err_reg <= 8'd0;
    end else if (drop_record) begin
      msg_err_reg  <= 1'b1;
      reason_reg   <= why;
      slot_err_reg <= drop_slot;
      if (err_clear) begin
        count_err_reg <= 8'd1;
      end else if (count_err_reg != 8'hFF) begin
        count_err_reg <= count_err_reg + 8'd1;
      end
    end else if (err_clear) begin
      msg_err_reg <= 1'b0;
      reason_reg <= WHY_NONE;
      count_err_reg <= 8'd0;
      slot_err_reg <= 8'd0;
    end
  end

  // Outputs
  genvar g;
  generate
    for (g = 0; g < WORDS; g = g + 1) begin : g_word
      assign m_commit_data[g*WORD_W+:WORD_W] = word_reg[g];
    end
  endgenerate

  assign s_key_ready = ready && rst_n;
  assign m_commit_valid = commit_reg;
  assign m_commit_slot = slot_field_reg[`ISK_KEY_SLOT_W-1:0];
  assign msg_err = msg_err_reg;
  assign err_reason = reason_reg;
  assign err_count = count_err_reg;
  assign err_slot = slot_err_reg;

endmodule
