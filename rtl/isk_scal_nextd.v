// Digit stream reader
`include "isk_defs.vh"

module isk_scal_nextd #(
    parameter integer FULL_BUILD = 0
) (
    input wire clk,
    input wire rst_n,

    // next digit request
    input  wire                   s_valid,
    output wire                   s_ready,
    input  wire [`ISK_SLOT_W-1:0] s_slot,
    input  wire                   s_stream,

    // stream start state from the recoder
    input wire                 s_init_valid,
    input wire [`ISK_SLOT_W:0] s_init_stream,
    input wire                 s_init_fixed,
    input wire [          2:0] s_init_width,
    input wire [          9:0] s_init_ptr,
    input wire [          9:0] s_init_left,
    input wire [          2:0] s_init_skip,
    input wire                 s_init_regular,

    // digit store read, data one cycle after the address
    output wire        m_rd_valid,
    output wire [ 8:0] m_rd_addr,
    input  wire [63:0] m_rd_data,

    // completion, held until taken
    output wire                   m_done_valid,
    input  wire                   m_done_ready,
    output wire [`ISK_SLOT_W-1:0] m_done_slot,
    output wire                   m_done_stream,
    output wire                   m_done_sign,
    output wire                   m_done_zero,
    output wire                   m_done_end,
    output wire [ `ISK_IDX_W-1:0] m_done_idx
);

  localparam integer STREAMS = 2 * `ISK_SLOTS;
  localparam integer STREAM_W = `ISK_SLOT_W + 1;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_LOOK = 3'd1;
  localparam [2:0] ST_READ_LOW = 3'd2;
  localparam [2:0] ST_READ_HIGH = 3'd3;
  localparam [2:0] ST_DECODE = 3'd4;
  localparam [2:0] ST_RESPOND = 3'd5;

  // Per-stream read state
  reg                    fixed_reg                                    [0:STREAMS-1];
  reg  [            2:0] width_reg                                    [0:STREAMS-1];
  reg  [            9:0] ptr_reg                                      [0:STREAMS-1];
  reg  [            9:0] left_reg                                     [0:STREAMS-1];
  reg  [            2:0] skip_reg                                     [0:STREAMS-1];
  reg  [            2:0] zeros_reg                                    [0:STREAMS-1];
  reg                    pend_reg                                     [0:STREAMS-1];
  reg                    pend_sign_reg                                [0:STREAMS-1];
  reg  [ `ISK_IDX_W-1:0] pend_idx_reg                                 [0:STREAMS-1];

  reg  [            2:0] state_reg;
  reg  [`ISK_SLOT_W-1:0] slot_reg;
  reg                    stream_reg;
  reg  [           63:0] low_reg;
  reg                    sign_reg;
  reg                    zero_reg;
  reg                    end_reg;
  reg  [ `ISK_IDX_W-1:0] idx_reg;

  wire [   STREAM_W-1:0] id = {slot_reg, stream_reg};
  wire [            8:0] base = {id, 3'b000} + {2'b00, id, 1'b0};
  wire                   s_fixed = fixed_reg[id];
  wire [            2:0] s_width = width_reg[id];
  wire [            9:0] s_ptr = ptr_reg[id];
  wire [            9:0] s_left = left_reg[id];
  wire [            2:0] s_zeros = zeros_reg[id];
  wire [            5:0] offset = s_ptr[5:0];
  wire                   s_regular;

  // A token that runs past the word needs the next word too
  wire [            6:0] token_end = {1'b0, offset} + {4'd0, s_width};
  wire                   straddle = token_end > 7'd64;

  wire [            6:0] width_mask = (7'd1 << s_width) - 7'd1;

  assign s_ready = (state_reg == ST_IDLE);

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
    end else begin
      case (state_reg)
        ST_IDLE: if (s_valid) state_reg <= ST_LOOK;
        ST_LOOK: begin
          if ((s_left == 0) || (s_zeros != 0) || pend_reg[id]) state_reg <= ST_RESPOND;
          else state_reg <= ST_READ_LOW;
        end
        ST_READ_LOW: state_reg <= straddle ? ST_READ_HIGH : ST_DECODE;
        ST_READ_HIGH: state_reg <= ST_DECODE;
        ST_DECODE: state_reg <= ST_RESPOND;
        ST_RESPOND: if (m_done_ready) state_reg <= ST_IDLE;
        default: state_reg <= ST_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (s_valid && s_ready) begin
      slot_reg   <= s_slot;
      stream_reg <= s_stream;
    end
  end

  // Read the token words
  assign m_rd_valid = (state_reg == ST_READ_LOW) || (state_reg == ST_READ_HIGH);
  assign m_rd_addr  = base + {5'd0, s_ptr[9:6]} + {8'd0, state_reg == ST_READ_HIGH};

  always @(posedge clk) begin
    if (state_reg == ST_READ_HIGH) low_reg <= m_rd_data;
  end

  // Decode from the held token words
  wire [63:0] low_word = straddle ? low_reg : m_rd_data;
  wire [127:0] pair_now = {(straddle ? m_rd_data : 64'd0), low_word} >> offset;
  wire [5:0] bits_now = pair_now[5:0];
  wire [3:0] idx_now = (s_width == 3'd6) ? bits_now[5:2] : {2'b00, bits_now[3:2]};
  wire [3:0] regular_mask = (4'd1 << (s_width - 3'd1)) - 4'd1;
  wire [3:0] regular_idx = bits_now[4:1] & regular_mask;
  wire [2:0] zeros_now = s_width - 3'd1 - skip_reg[id];

  integer s;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (s = 0; s < STREAMS; s = s + 1) begin
        left_reg[s]  <= 10'd0;
        zeros_reg[s] <= 3'd0;
        pend_reg[s]  <= 1'b0;
      end
    end else begin
      if (s_init_valid) begin
        fixed_reg[s_init_stream] <= s_init_fixed;
        width_reg[s_init_stream] <= s_init_width;
        ptr_reg[s_init_stream]   <= s_init_ptr;
        left_reg[s_init_stream]  <= s_init_left;
        skip_reg[s_init_stream]  <= s_init_skip;
        zeros_reg[s_init_stream] <= 3'd0;
        pend_reg[s_init_stream]  <= 1'b0;
      end

      // Zero runs and held digits need no store read
      if ((state_reg == ST_LOOK) && (s_left != 0)) begin
        left_reg[id] <= s_left - 1'b1;
        if (s_zeros != 0) zeros_reg[id] <= s_zeros - 1'b1;
        else if (pend_reg[id]) pend_reg[id] <= 1'b0;
      end

      // Step past the token
      if (state_reg == ST_DECODE) begin
        if (s_fixed || s_regular) begin
          ptr_reg[id] <= s_ptr + {7'd0, s_width};
        end else if (!bits_now[0]) begin
          ptr_reg[id] <= s_ptr + 10'd1;
        end else begin
          ptr_reg[id]  <= s_ptr + {7'd0, s_width};
          skip_reg[id] <= 3'd0;
          if (zeros_now != 0) begin
            zeros_reg[id] <= zeros_now - 1'b1;
            pend_reg[id] <= 1'b1;
            pend_sign_reg[id] <= bits_now[1];
            pend_idx_reg[id] <= idx_now;
          end
        end
      end
    end
  end

  // Form the reply
  always @(posedge clk) begin
    if (state_reg == ST_LOOK) begin
      end_reg  <= (s_left == 0);
      zero_reg <= (s_left == 0) || (s_zeros != 0);
      sign_reg <= (s_left != 0) && (s_zeros == 0) && pend_sign_reg[id];
      idx_reg  <= ((s_left != 0) && (s_zeros == 0)) ? pend_idx_reg[id] : {`ISK_IDX_W{1'b0}};
    end else if (state_reg == ST_DECODE) begin
      end_reg <= 1'b0;
      if (s_fixed) begin
        zero_reg <= ((bits_now & width_mask[5:0]) == 0);
        sign_reg <= 1'b0;
        idx_reg  <= bits_now[3:0] & width_mask[3:0];
      end else if (s_regular) begin
        zero_reg <= 1'b0;
        sign_reg <= bits_now[0];
        idx_reg  <= regular_idx;
      end else if (!bits_now[0] || (zeros_now != 0)) begin
        zero_reg <= 1'b1;
        sign_reg <= 1'b0;
        idx_reg  <= {`ISK_IDX_W{1'b0}};
      end else begin
        zero_reg <= 1'b0;
        sign_reg <= bits_now[1];
        idx_reg  <= idx_now;
      end
    end
  end

  wire unused_nextd = ^{width_mask[6], pair_now[127:6]};

  // Regular signed streams exist in build F only
  generate
    if (FULL_BUILD != 0) begin : g_regular
      reg regular_reg[0:STREAMS-1];

      always @(posedge clk) begin
        if (s_init_valid) regular_reg[s_init_stream] <= s_init_regular;
      end

      assign s_regular = regular_reg[id];
    end else begin : g_no_regular
      wire unused_regular = s_init_regular;

      assign s_regular = 1'b0;
    end
  endgenerate

  assign m_done_valid  = (state_reg == ST_RESPOND);
  assign m_done_slot   = slot_reg;
  assign m_done_stream = stream_reg;
  assign m_done_sign   = sign_reg;
  assign m_done_zero   = zero_reg;
  assign m_done_end    = end_reg;
  assign m_done_idx    = idx_reg;

endmodule
