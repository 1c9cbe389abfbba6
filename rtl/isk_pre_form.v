// Cofactor product and Hasse check
`include "isk_defs.vh"

module isk_pre_form (
    input wire clk,
    input wire rst_n,

    // request from isk_pre
    input wire                  start,
    input wire                  hasse,
    input wire [           7:0] cofactor,
    input wire [`ISK_REG_W-1:0] hn,

    // modulus table read, data one cycle after msel
    output wire                  mod_msel,
    input  wire [`ISK_REG_W-1:0] mod_m,

    // result
    output wire                  done,
    output wire                  pass,
    output wire [`ISK_REG_W-1:0] product
);

  localparam integer WORD_W = `ISK_WORD_W;
  localparam integer WORDS = `ISK_WORDS;
  localparam integer ACC_WORDS = WORDS + 1;
  localparam integer ACC_W = ACC_WORDS * WORD_W;
  localparam integer WIDX_W = 4;
  localparam integer BIT_W = 10;
  localparam integer SHORT_WORDS = 5;
  localparam [WIDX_W-1:0] LAST_WORD = 4'd8;
  localparam [WIDX_W-1:0] LAST_ACC_WORD = 4'd9;
  localparam [BIT_W-1:0] SHORT_TOP = 10'd319;
  localparam [BIT_W-1:0] COFACTOR_TOP = 7;

  localparam integer STATE_W = 4;
  localparam [STATE_W-1:0] ST_IDLE = 4'd0;
  localparam [STATE_W-1:0] ST_NWAIT = 4'd1;
  localparam [STATE_W-1:0] ST_NCOPY = 4'd2;
  localparam [STATE_W-1:0] ST_PWAIT = 4'd3;
  localparam [STATE_W-1:0] ST_DIFF = 4'd4;
  localparam [STATE_W-1:0] ST_SHORT = 4'd5;
  localparam [STATE_W-1:0] ST_MAC = 4'd6;
  localparam [STATE_W-1:0] ST_CWAIT = 4'd7;
  localparam [STATE_W-1:0] ST_CMP = 4'd8;
  localparam [STATE_W-1:0] ST_DONE = 4'd9;

  // Phases of a HASSE: |p + 1 - hn|^2 against 4 p, then n^2 against 16 p
  localparam integer PHASE_W = 2;
  localparam [PHASE_W-1:0] PH_HN = 2'd0;
  localparam [PHASE_W-1:0] PH_TRACE = 2'd1;
  localparam [PHASE_W-1:0] PH_ORDER = 2'd2;

  reg [STATE_W-1:0] state_reg;
  reg [PHASE_W-1:0] phase_reg;
  reg [7:0] cofactor_reg;
  reg [`ISK_REG_W-1:0] operand_reg;
  reg [ACC_W-1:0] acc_reg;
  reg [WIDX_W-1:0] word_reg;
  reg [BIT_W-1:0] bit_reg;
  reg carry_reg;
  reg shift_reg;
  reg swap_reg;
  reg pass_reg;

  wire [WIDX_W-1:0] last_word = (state_reg == ST_DIFF) ? LAST_WORD : LAST_ACC_WORD;
  wire word_last = (word_reg == last_word);

  // Select word word_reg of each source
  wire [WORD_W-1:0] acc_word = acc_reg[word_reg*WORD_W+:WORD_W];
  wire in_reg = (word_reg <= LAST_WORD);
  wire [WORD_W-1:0] operand_word = in_reg ? operand_reg[word_reg*WORD_W+:WORD_W] : {WORD_W{1'b0}};
  wire [WORD_W-1:0] hn_word = in_reg ? hn[word_reg*WORD_W+:WORD_W] : {WORD_W{1'b0}};
  wire [WORD_W-1:0] m_word = in_reg ? mod_m[word_reg*WORD_W+:WORD_W] : {WORD_W{1'b0}};
  wire [WIDX_W-1:0] word_below = word_reg - 1'b1;
  wire [WORD_W-1:0] below_word = mod_m[word_below*WORD_W+:WORD_W];
  wire [3:0] m_below = (word_reg != 0) && (word_reg <= LAST_ACC_WORD) ?
      below_word[WORD_W-1-:4] : 4'd0;

  // Word k of 4 p in the trace phase, of 16 p in the order phase
  wire [WORD_W-1:0] p_shifted = (phase_reg == PH_TRACE) ? {m_word[WORD_W-3:0], m_below[3:2]} :
      {m_word[WORD_W-5:0], m_below};

  // Multiplier bits, most significant first, each picked one bit ahead of its use
  reg mac_bit_reg;
  wire [BIT_W-1:0] bit_next = bit_reg - 1'b1;
  wire mac_bit_next = (phase_reg == PH_HN) ? cofactor_reg[bit_next[2:0]] : operand_reg[bit_next];

  // One word of the shared adder
  reg [WORD_W-1:0] add_x;
  reg [WORD_W-1:0] add_y;
  reg add_in;
  always @(*) begin
    add_x  = {acc_word[WORD_W-2:0], shift_reg};
    add_y  = mac_bit_reg ? operand_word : {WORD_W{1'b0}};
    add_in = carry_reg;
    if (state_reg == ST_DIFF) begin
      // Form hn - p - 1, then negate it when it was negative
      add_x  = swap_reg ? ~operand_word : hn_word;
      add_y  = swap_reg ? {WORD_W{1'b0}} : ~m_word;
      add_in = (swap_reg && (word_reg == 0)) ? 1'b1 : carry_reg;
    end else if (state_reg == ST_CMP) begin
      add_x = p_shifted;
      add_y = ~acc_word;
    end
  end

  wire [WORD_W:0] sum = {1'b0, add_x} + {1'b0, add_y} + {{WORD_W{1'b0}}, add_in};

  // Words of the operand above the short squares
  wire operand_long = (operand_reg[`ISK_REG_W-1:SHORT_WORDS*WORD_W] != 0);
  wire n_long = (mod_m[`ISK_REG_W-1:SHORT_WORDS*WORD_W] != 0);

  // Step the state
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
    end else begin
      case (state_reg)
        ST_IDLE:  if (start) state_reg <= hasse ? ST_PWAIT : ST_NWAIT;
        ST_NWAIT: state_reg <= ST_NCOPY;
        ST_NCOPY: state_reg <= (phase_reg == PH_ORDER) && n_long ? ST_DONE : ST_MAC;
        ST_PWAIT: state_reg <= ST_DIFF;
        ST_DIFF:  if (word_last && (swap_reg || sum[WORD_W])) state_reg <= ST_SHORT;
        ST_SHORT: state_reg <= operand_long ? ST_DONE : ST_MAC;
        ST_MAC: begin
          if (word_last && (bit_reg == 0)) state_reg <= (phase_reg == PH_HN) ? ST_DONE : ST_CWAIT;
        end
        ST_CWAIT: state_reg <= ST_CMP;
        ST_CMP: begin
          if (word_last) begin
            if ((phase_reg == PH_TRACE) && sum[WORD_W]) state_reg <= ST_NWAIT;
            else state_reg <= ST_DONE;
          end
        end
        ST_DONE:  state_reg <= ST_IDLE;
        default:  state_reg <= ST_IDLE;
      endcase
    end
  end

  // Run the datapath
  always @(posedge clk) begin
    case (state_reg)
      ST_IDLE: begin
        phase_reg    <= hasse ? PH_TRACE : PH_HN;
        cofactor_reg <= cofactor;
        word_reg     <= {WIDX_W{1'b0}};
        carry_reg    <= 1'b0;
        swap_reg     <= 1'b0;
        pass_reg     <= 1'b0;
      end
      ST_NCOPY: begin
        operand_reg <= mod_m;
        acc_reg     <= {ACC_W{1'b0}};
        bit_reg     <= (phase_reg == PH_HN) ? COFACTOR_TOP : SHORT_TOP;
        mac_bit_reg <= (phase_reg == PH_HN) ? cofactor_reg[COFACTOR_TOP[2:0]] : mod_m[SHORT_TOP];
        word_reg    <= {WIDX_W{1'b0}};
        carry_reg   <= 1'b0;
        shift_reg   <= 1'b0;
        pass_reg    <= (phase_reg == PH_ORDER) && n_long;
      end
      ST_DIFF: begin
        operand_reg[word_reg*WORD_W+:WORD_W] <= sum[WORD_W-1:0];
        carry_reg <= sum[WORD_W];
        word_reg <= word_last ? {WIDX_W{1'b0}} : word_reg + 1'b1;
        if (word_last) swap_reg <= 1'b1;
      end
      ST_SHORT: begin
        acc_reg     <= {ACC_W{1'b0}};
        bit_reg     <= SHORT_TOP;
        mac_bit_reg <= operand_reg[SHORT_TOP];
        word_reg    <= {WIDX_W{1'b0}};
        carry_reg   <= 1'b0;
        shift_reg   <= 1'b0;
      end
      ST_MAC: begin
        // Double and add one word; the old top bit of this word shifts into the next
        acc_reg[word_reg*WORD_W+:WORD_W] <= sum[WORD_W-1:0];
        shift_reg <= word_last ? 1'b0 : acc_word[WORD_W-1];
        carry_reg <= word_last ? 1'b0 : sum[WORD_W];
        word_reg <= word_last ? {WIDX_W{1'b0}} : word_reg + 1'b1;
        if (word_last) begin
          bit_reg     <= bit_next;
          mac_bit_reg <= mac_bit_next;
        end
      end
      ST_CWAIT: begin
        word_reg  <= {WIDX_W{1'b0}};
        carry_reg <= 1'b1;
      end
      ST_CMP: begin
        carry_reg <= sum[WORD_W];
        word_reg  <= word_last ? {WIDX_W{1'b0}} : word_reg + 1'b1;
        if (word_last) begin
          // 4 p >= d^2 passes the trace phase; 16 p < n^2 passes the order phase
          if (phase_reg == PH_TRACE) phase_reg <= PH_ORDER;
          else pass_reg <= !sum[WORD_W];
        end
      end
      default: ;
    endcase
  end

  assign mod_msel = (state_reg == ST_NWAIT) || (state_reg == ST_NCOPY) ? `ISK_MSEL_N : `ISK_MSEL_P;
  assign done = (state_reg == ST_DONE);
  assign pass = pass_reg;
  assign product = acc_reg[`ISK_REG_W-1:0];

  wire unused_form = ^{acc_reg[ACC_W-1:`ISK_REG_W], below_word[WORD_W-5:0]};

endmodule
