// SHA-512 unit
`include "isk_defs.vh"

module isk_sha (
    input wire clk,
    input wire rst_n,

    // HASH micro-ops
    input  wire                      s_uop_valid,
    output wire                      s_uop_ready,
    input  wire [   `ISK_SLOT_W-1:0] s_uop_slot,
    input  wire [    `ISK_CTX_W-1:0] s_uop_ctx,
    input  wire [     `ISK_NW_W-1:0] s_uop_nw,
    input  wire [ `ISK_UOP_OP_W-1:0] s_uop_op,
    input  wire [`ISK_REG_IDX_W-1:0] s_uop_dst,
    input  wire [`ISK_REG_IDX_W-1:0] s_uop_srca,
    input  wire [`ISK_UOP_IMM_W-1:0] s_uop_imm,

    // ring abort
    input wire                  kill_valid,
    input wire [`ISK_SLOTS-1:0] kill_mask,

    // unit completions as the sequencer sees them
    input wire [              `ISK_DONE_PORTS-1:0] s_done_valid,
    input wire [  `ISK_DONE_PORTS*`ISK_SLOT_W-1:0] s_done_slot,
    input wire [`ISK_DONE_PORTS*`ISK_STATUS_W-1:0] s_done_status,

    // message stream request to isk_dma
    output wire                   m_msg_valid,
    input  wire                   m_msg_ready,
    output wire [`ISK_SLOT_W-1:0] m_msg_slot,
    output wire [            1:0] m_msg_opnd,

    // message stream from isk_dma, byte 0 in bits 7:0
    input  wire        s_msg_valid,
    output wire        s_msg_ready,
    input  wire [63:0] s_msg_data,
    input  wire [ 3:0] s_msg_bytes,
    input  wire        s_msg_last,
    input  wire        s_msg_error,

    // operand memory
    output wire                       m_rd_valid,
    input  wire                       m_rd_ready,
    output wire [    `ISK_SLOT_W-1:0] m_rd_slot,
    output wire [ `ISK_REG_IDX_W-1:0] m_rd_reg,
    output wire [`ISK_BEAT_IDX_W-1:0] m_rd_beat,
    output wire                       m_rd_final,
    input  wire                       m_rd_rsp_valid,
    input  wire [    `ISK_BEAT_W-1:0] m_rd_rsp_data,
    output wire                       m_wr_valid,
    input  wire                       m_wr_ready,
    output wire [    `ISK_SLOT_W-1:0] m_wr_slot,
    output wire [ `ISK_REG_IDX_W-1:0] m_wr_reg,
    output wire [`ISK_BEAT_IDX_W-1:0] m_wr_beat,
    output wire [    `ISK_BEAT_W-1:0] m_wr_data,
    output wire                       m_wr_final,

    // completion
    output wire                     m_done_valid,
    output wire [  `ISK_SLOT_W-1:0] m_done_slot,
    output wire [`ISK_STATUS_W-1:0] m_done_status
);

  localparam integer WORD_W = `ISK_WORD_W;
  localparam integer BEAT_W = `ISK_BEAT_W;
  localparam integer IMM_W = 19;
  localparam integer QUEUE_DEPTH = `ISK_SLOTS;
  localparam integer PTR_W = `ISK_SLOT_W;
  localparam [PTR_W:0] QUEUE_FULL = 5'd16;
  localparam [3:0] FULL_BYTES = 4'd8;

  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_KEY = 4'd1;
  localparam [3:0] ST_KEY_WAIT = 4'd2;
  localparam [3:0] ST_FIELD = 4'd3;
  localparam [3:0] ST_FIELD_WAIT = 4'd4;
  localparam [3:0] ST_UNPACK = 4'd5;
  localparam [3:0] ST_END = 4'd6;
  localparam [3:0] ST_STREAM = 4'd7;
  localparam [3:0] ST_FINISH = 4'd8;
  localparam [3:0] ST_WRITE = 4'd9;
  localparam [3:0] ST_DRAIN = 4'd10;
  localparam [3:0] ST_DONE = 4'd11;

  // Swap the bytes of each word, so that digest byte 0 lands in bits 7:0
  function [4*WORD_W-1:0] swap_words;
    input [4*WORD_W-1:0] data;
    integer j;
    integer n;
    begin
      for (j = 0; j < 4; j = j + 1) begin
        for (n = 0; n < 8; n = n + 1) begin
          swap_words[j*WORD_W+n*8+:8] = data[j*WORD_W+(7-n)*8+:8];
        end
      end
    end
  endfunction

  // The context, word count and operation play no part in a HASH
  wire unused_uop = ^{s_uop_ctx, s_uop_nw, s_uop_op, s_uop_imm[`ISK_UOP_IMM_W-1:IMM_W]};

  // Kill a slot on its ring's abort or on a failing completion of any unit
  reg [`ISK_SLOTS-1:0] fail_mask;
  integer port;
  always @(*) begin
    fail_mask = {`ISK_SLOTS{1'b0}};
    for (port = 0; port < `ISK_DONE_PORTS; port = port + 1) begin
      if (s_done_valid[port] &&
          s_done_status[port*`ISK_STATUS_W+:`ISK_STATUS_W] != `ISK_ST_OK) begin
        fail_mask[s_done_slot[port*`ISK_SLOT_W+:`ISK_SLOT_W]] = 1'b1;
      end
    end
  end

  wire [`ISK_SLOTS-1:0] job_kill_mask = ({`ISK_SLOTS{kill_valid}} & kill_mask) | fail_mask;

  // Waiting HASHes, oldest first
  reg [`ISK_SLOT_W-1:0] queue_slot_reg[0:QUEUE_DEPTH-1];
  reg [`ISK_REG_IDX_W-1:0] queue_dst_reg[0:QUEUE_DEPTH-1];
  reg [`ISK_REG_IDX_W-1:0] queue_srca_reg[0:QUEUE_DEPTH-1];
  reg [IMM_W-1:0] queue_imm_reg[0:QUEUE_DEPTH-1];
  reg [QUEUE_DEPTH-1:0] queue_live_reg;
  reg [QUEUE_DEPTH-1:0] queue_killed_reg;
  reg [PTR_W-1:0] queue_head_reg;
  reg [PTR_W-1:0] queue_tail_reg;
  reg [PTR_W:0] queue_count_reg;
  reg [3:0] state_reg;

  wire queue_push = s_uop_valid && s_uop_ready;
  wire queue_pop = (state_reg == ST_IDLE) && (queue_count_reg != 0);
  wire push_killed = job_kill_mask[s_uop_slot];

  assign s_uop_ready = (queue_count_reg != QUEUE_FULL);

  reg [QUEUE_DEPTH-1:0] queue_hit;
  integer n;
  always @(*) begin
    for (n = 0; n < QUEUE_DEPTH; n = n + 1) begin
      queue_hit[n] = queue_live_reg[n] && job_kill_mask[queue_slot_reg[n]];
    end
  end

  always @(posedge clk) begin
    if (queue_push) begin
      queue_slot_reg[queue_tail_reg] <= s_uop_slot;
      queue_dst_reg[queue_tail_reg]  <= s_uop_dst;
      queue_srca_reg[queue_tail_reg] <= s_uop_srca;
      queue_imm_reg[queue_tail_reg]  <= s_uop_imm[IMM_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      queue_head_reg   <= {PTR_W{1'b0}};
      queue_tail_reg   <= {PTR_W{1'b0}};
      queue_count_reg  <= {(PTR_W + 1) {1'b0}};
      queue_live_reg   <= {QUEUE_DEPTH{1'b0}};
      queue_killed_reg <= {QUEUE_DEPTH{1'b0}};
    end else begin
      queue_killed_reg <= queue_killed_reg | queue_hit;
      if (queue_pop) begin
        queue_head_reg                   <= queue_head_reg + 1'b1;
        queue_live_reg[queue_head_reg]   <= 1'b0;
        queue_killed_reg[queue_head_reg] <= 1'b0;
      end
      if (queue_push) begin
        queue_tail_reg                   <= queue_tail_reg + 1'b1;
        queue_live_reg[queue_tail_reg]   <= 1'b1;
        queue_killed_reg[queue_tail_reg] <= push_killed;
      end
      if (queue_push && !queue_pop) queue_count_reg <= queue_count_reg + 1'b1;
      if (queue_pop && !queue_push) queue_count_reg <= queue_count_reg - 1'b1;
    end
  end

  // Decode the queue head
  wire [IMM_W-1:0] head_imm = queue_imm_reg[queue_head_reg];
  wire head_killed = queue_killed_reg[queue_head_reg] || queue_hit[queue_head_reg];
  wire head_bad = (head_imm[`ISK_HS_FLEN] == 2'd3) ||
      (head_imm[`ISK_HS_POLY] && !head_imm[`ISK_HS_STREAM]);
  wire head_start = queue_pop && !head_killed && !head_bad;

  // Running HASH
  reg [`ISK_SLOT_W-1:0] slot_reg;
  reg [`ISK_REG_IDX_W-1:0] dst_reg;
  reg [`ISK_REG_IDX_W-1:0] srca_reg;
  reg [2:0] fields_reg;
  reg [1:0] field_length_reg;
  reg stream_reg;
  reg [1:0] operand_reg;
  reg poly_reg;
  reg [`ISK_REG_IDX_W-1:0] key_reg;
  reg [`ISK_REG_IDX_W-1:0] poly_dst_reg;
  reg [`ISK_STATUS_W-1:0] status_reg;
  reg killed_reg;
  reg request_reg;
  reg stream_ended_reg;
  reg [2:0] field_reg;
  reg [1:0] beat_reg;
  reg [2:0] word_reg;
  reg [2:0] write_reg;
  reg [BEAT_W-1:0] data_reg;

  wire clear = (state_reg == ST_DONE);
  wire run_hit = (state_reg != ST_IDLE) && job_kill_mask[slot_reg];
  wire rd_grant = m_rd_valid && m_rd_ready;
  wire wr_grant = m_wr_valid && m_wr_ready;
  wire msg_take = s_msg_valid && s_msg_ready;
  wire msg_end = msg_take && (s_msg_last || s_msg_error);

  // Field geometry: 32, 64 or 72 bytes in one, two or three beats, the third holding one word
  wire [1:0] last_beat = (field_length_reg == `ISK_HS_FLEN_32) ? 2'd0 :
      (field_length_reg == `ISK_HS_FLEN_64) ? 2'd1 : 2'd2;
  wire beat_done = (beat_reg == 2'd2) || (word_reg == 3'd3);
  wire field_done = beat_done && (beat_reg == last_beat);
  wire fields_done = (field_reg == fields_reg);

  // Words toward the block buffer and the polynomial hash
  wire pack_valid;
  wire pack_ready;
  wire [WORD_W-1:0] pack_data;
  wire [3:0] pack_bytes;
  wire pack_last;
  wire poly_valid;
  wire poly_ready;
  wire pack_done;
  wire poly_done;
  wire round_idle;
  wire [1023:0] block_data;
  wire block_valid;
  wire block_ready;
  wire [511:0] digest;
  wire [127:0] tag;

  wire stream_open = (state_reg == ST_STREAM) && !killed_reg;
  wire stream_room = pack_ready && (!poly_reg || poly_ready);
  wire [3:0] stream_bytes = (s_msg_last && (s_msg_bytes < FULL_BYTES)) ? s_msg_bytes : FULL_BYTES;
  wire stream_word = stream_open && s_msg_valid && !s_msg_error;

  // Drain the stream of a killed HASH up to its end, so that no word of it reaches the next HASH
  assign s_msg_ready = (stream_open && stream_room) || (state_reg == ST_DRAIN);
  assign pack_valid = ((state_reg == ST_UNPACK) && !killed_reg) ||
      ((state_reg == ST_END) && !killed_reg) || (stream_word && stream_room);
  assign pack_data = (state_reg == ST_UNPACK) ? data_reg[WORD_W-1:0] :
      (state_reg == ST_STREAM) ? s_msg_data : {WORD_W{1'b0}};
  assign pack_bytes = (state_reg == ST_STREAM) ? stream_bytes :
      (state_reg == ST_END) ? 4'd0 : FULL_BYTES;
  assign pack_last = (state_reg == ST_END) || ((state_reg == ST_STREAM) && s_msg_last);
  assign poly_valid = poly_reg && stream_word && stream_room;

  wire pack_take = pack_valid && pack_ready;
  wire key_load = (state_reg == ST_KEY_WAIT) && m_rd_rsp_valid;
  wire write_last = ((write_reg == 3'd2) && !poly_reg) || (write_reg == 3'd5);
  wire finished = pack_done && round_idle && (!poly_reg || poly_done);

  // Step the HASH
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
    end else begin
      case (state_reg)
        ST_IDLE: begin
          if (queue_pop) begin
            if (!head_start) state_reg <= ST_DONE;
            else if (head_imm[`ISK_HS_POLY]) state_reg <= ST_KEY;
            else state_reg <= ST_FIELD;
          end
        end
        ST_KEY:   if (rd_grant) state_reg <= ST_KEY_WAIT;
        ST_KEY_WAIT: begin
          if (m_rd_rsp_valid) state_reg <= killed_reg ? ST_DRAIN : ST_FIELD;
        end
        ST_FIELD: begin
          if (fields_done) begin
            if (killed_reg) state_reg <= ST_DRAIN;
            else state_reg <= stream_reg ? ST_STREAM : ST_END;
          end else if (rd_grant) begin
            state_reg <= ST_FIELD_WAIT;
          end
        end
        ST_FIELD_WAIT: begin
          if (m_rd_rsp_valid) state_reg <= killed_reg ? ST_DRAIN : ST_UNPACK;
        end
        ST_UNPACK: begin
          if (killed_reg) state_reg <= ST_DRAIN;
          else if (pack_take && beat_done) state_reg <= ST_FIELD;
        end
        ST_END: begin
          if (killed_reg) state_reg <= ST_DRAIN;
          else if (pack_take) state_reg <= ST_FINISH;
        end
        ST_STREAM: begin
          if (killed_reg) state_reg <= ST_DRAIN;
          else if (msg_take && s_msg_error) state_reg <= ST_DRAIN;
          else if (msg_take && s_msg_last) state_reg <= ST_FINISH;
        end
        ST_FINISH: begin
          if (killed_reg) state_reg <= ST_DRAIN;
          else if (finished) state_reg <= ST_WRITE;
        end
        // Finish the writes of a killed HASH, since a write request is held until taken
        ST_WRITE: if (wr_grant && write_last) state_reg <= ST_DONE;
        ST_DRAIN: begin
          if (!request_reg && (stream_ended_reg || msg_end || !stream_reg)) state_reg <= ST_DONE;
        end
        default:  state_reg <= ST_IDLE;
      endcase
    end
  end

  // Take the queue head and track its progress
  always @(posedge clk) begin
    if (!rst_n) begin
      killed_reg       <= 1'b0;
      request_reg      <= 1'b0;
      stream_ended_reg <= 1'b0;
      status_reg       <= `ISK_ST_OK;
      field_reg        <= 3'd0;
      beat_reg         <= 2'd0;
      word_reg         <= 3'd0;
      write_reg        <= 3'd0;
    end else if (queue_pop) begin
      slot_reg <= queue_slot_reg[queue_head_reg];
      dst_reg <= queue_dst_reg[queue_head_reg];
      srca_reg <= queue_srca_reg[queue_head_reg];
      fields_reg <= head_imm[`ISK_HS_FIELDS];
      field_length_reg <= head_imm[`ISK_HS_FLEN];
      stream_reg <= head_imm[`ISK_HS_STREAM] && head_start;
      operand_reg <= head_imm[`ISK_HS_OPND];
      poly_reg <= head_imm[`ISK_HS_POLY];
      key_reg <= head_imm[`ISK_HS_KEY];
      poly_dst_reg <= head_imm[`ISK_HS_PDST];
      killed_reg <= 1'b0;
      request_reg <= head_imm[`ISK_HS_STREAM] && head_start;
      stream_ended_reg <= 1'b0;
      status_reg <= head_killed ? `ISK_ST_ABORTED : head_bad ? `ISK_ST_BAD_OPCODE : `ISK_ST_OK;
      field_reg <= 3'd0;
      beat_reg <= 2'd0;
      word_reg <= 3'd0;
      write_reg <= 3'd0;
    end else begin
      if (run_hit) killed_reg <= 1'b1;
      if (m_msg_valid && m_msg_ready) request_reg <= 1'b0;
      if (msg_end) stream_ended_reg <= 1'b1;
      if (msg_take && s_msg_error && (status_reg == `ISK_ST_OK) && !killed_reg) begin
        status_reg <= `ISK_ST_BUS_ERROR;
      end
      if ((state_reg == ST_DRAIN) && (status_reg == `ISK_ST_OK)) status_reg <= `ISK_ST_ABORTED;

      // Walk the field words
      if ((state_reg == ST_UNPACK) && pack_take) begin
        word_reg <= word_reg + 3'd1;
        if (beat_done) begin
          word_reg <= 3'd0;
          beat_reg <= beat_reg + 2'd1;
          if (field_done) begin
            beat_reg  <= 2'd0;
            field_reg <= field_reg + 3'd1;
          end
        end
      end
      if (wr_grant) write_reg <= write_reg + 3'd1;
      if (clear) begin
        field_reg <= 3'd0;
        beat_reg  <= 2'd0;
        word_reg  <= 3'd0;
        write_reg <= 3'd0;
      end
    end
  end

  // Hold the beat being unpacked
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      data_reg <= {BEAT_W{1'b0}};
    end else if ((state_reg == ST_FIELD_WAIT) && m_rd_rsp_valid) begin
      data_reg <= m_rd_rsp_data;
    end else if ((state_reg == ST_UNPACK) && pack_take) begin
      data_reg <= data_reg >> WORD_W;
    end
  end

  // Read the key, then each field beat in turn
  assign m_rd_valid = (state_reg == ST_KEY) || ((state_reg == ST_FIELD) && !fields_done);
  assign m_rd_slot  = slot_reg;
  assign m_rd_reg   = (state_reg == ST_KEY) ? key_reg : srca_reg + {2'b00, field_reg};
  assign m_rd_beat  = (state_reg == ST_KEY) ? 2'd0 : beat_reg;
  assign m_rd_final = (state_reg == ST_KEY) || (beat_reg == last_beat);

  // Write the digest, then the polynomial hash, three beats each
  wire write_poly = (write_reg > 3'd2);
  wire [1:0] write_beat = write_poly ? write_reg[1:0] - 2'd3 : write_reg[1:0];
  reg [BEAT_W-1:0] write_data;
  always @(*) begin
    write_data = {BEAT_W{1'b0}};
    if (write_poly) begin
      if (write_beat == 2'd0) write_data = {{(BEAT_W - 128) {1'b0}}, tag};
    end else if (write_beat == 2'd0) begin
      write_data = swap_words(digest[0+:BEAT_W]);
    end else if (write_beat == 2'd1) begin
      write_data = swap_words(digest[BEAT_W+:BEAT_W]);
    end
  end

  assign m_wr_valid = (state_reg == ST_WRITE);
  assign m_wr_slot = slot_reg;
  assign m_wr_reg = write_poly ? poly_dst_reg : dst_reg;
  assign m_wr_beat = write_beat;
  assign m_wr_data = m_wr_valid ? write_data : {BEAT_W{1'b0}};
  assign m_wr_final = (write_beat == 2'd2);

  // Ask isk_dma for the stream once the HASH starts
  assign m_msg_valid = request_reg;
  assign m_msg_slot = slot_reg;
  assign m_msg_opnd = operand_reg;

  assign m_done_valid = (state_reg == ST_DONE);
  assign m_done_slot = slot_reg;
  assign m_done_status = killed_reg && (status_reg == `ISK_ST_OK) ? `ISK_ST_ABORTED : status_reg;

  isk_sha_pack u_pack (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .s_word_valid (pack_valid),
      .s_word_ready (pack_ready),
      .s_word_data  (pack_data),
      .s_word_bytes (pack_bytes),
      .s_word_last  (pack_last),
      .m_block_valid(block_valid),
      .m_block_ready(block_ready),
      .m_block_data (block_data),
      .done         (pack_done)
  );

  isk_sha_round u_round (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .init         (head_start),
      .s_block_valid(block_valid),
      .s_block_ready(block_ready),
      .s_block_data (block_data),
      .idle         (round_idle),
      .digest       (digest)
  );

  isk_sha_poly u_poly (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .key_valid   (key_load),
      .key_data    (m_rd_rsp_data[127:0]),
      .s_word_valid(poly_valid),
      .s_word_ready(poly_ready),
      .s_word_data (s_msg_data),
      .s_word_bytes(stream_bytes),
      .s_word_last (s_msg_last),
      .done        (poly_done),
      .tag         (tag)
  );

endmodule
