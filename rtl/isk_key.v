// Key store unit
`include "isk_defs.vh"

module isk_key (
    input wire clk,
    input wire rst_n,

    // key messages from the root of trust
    input  wire [`ISK_KEY_W-1:0] s_key_data,
    input  wire                  s_key_last,
    input  wire                  s_key_valid,
    output wire                  s_key_ready,

    // register file controls and status
    input  wire                      zeroize,
    input  wire                      key_err_clear,
    output wire [`ISK_KEY_SLOTS-1:0] key_valid,
    output wire                      key_busy,
    output wire                      key_msg_err,
    output wire [               2:0] key_err_reason,
    output wire [               7:0] key_err_count,
    output wire [               7:0] key_err_slot,

    // micro-op issue
    input  wire                      s_uop_valid,
    output wire                      s_uop_ready,
    input  wire [   `ISK_SLOT_W-1:0] s_uop_slot,
    input  wire [     `ISK_NW_W-1:0] s_uop_nw,
    input  wire [ `ISK_UOP_OP_W-1:0] s_uop_op,
    input  wire [`ISK_REG_IDX_W-1:0] s_uop_dst,
    input  wire [`ISK_REG_IDX_W-1:0] s_uop_srca,
    input  wire [`ISK_UOP_IMM_W-1:0] s_uop_imm,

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

  localparam integer WORDS = `ISK_KEY_WORDS_MAX;
  localparam integer WORD_W = `ISK_WORD_W;
  localparam integer BEAT_W = `ISK_BEAT_W;
  localparam integer KEY_BITS = WORDS * WORD_W;
  localparam integer PAD_BITS = `ISK_BEATS * BEAT_W - KEY_BITS;
  localparam integer SLOT_W = `ISK_KEY_SLOT_W;
  localparam integer RAM_ADDR_W = SLOT_W + `ISK_BEAT_IDX_W;
  localparam integer RAM_DEPTH = 1 << RAM_ADDR_W;
  localparam [1:0] LAST_BEAT = `ISK_BEATS - 1;
  localparam [`ISK_REG_IDX_W-1:0] LAST_REG = {`ISK_REG_IDX_W{1'b1}};
  localparam [SLOT_W-1:0] LAST_SLOT = {SLOT_W{1'b1}};

  // Service states
  localparam [3:0] S_IDLE = 4'd0;
  localparam [3:0] S_WALK = 4'd1;
  localparam [3:0] S_COMMIT = 4'd2;
  localparam [3:0] S_KLD_READ = 4'd3;
  localparam [3:0] S_KLD_WAIT = 4'd4;
  localparam [3:0] S_KLD_CHECK = 4'd5;
  localparam [3:0] S_KLD_WRITE = 4'd6;
  localparam [3:0] S_KST_READ = 4'd7;
  localparam [3:0] S_KST_WRITE = 4'd8;
  localparam [3:0] S_SCRUB = 4'd9;

  reg [3:0] state_reg;
  reg walk_pending_reg;
  reg [`ISK_KEY_SLOTS-1:0] valid_reg;
  reg [4:0] row_reg;
  reg [1:0] beat_reg;
  reg [1:0] read_beat_reg;
  reg reading_reg;
  reg [1:0] capture_beat_reg;
  reg capture_reg;
  reg [`ISK_SLOT_W-1:0] job_reg;
  reg [`ISK_REG_IDX_W-1:0] dst_reg;
  reg [`ISK_REG_IDX_W-1:0] srca_reg;
  reg [SLOT_W-1:0] key_slot_reg;
  reg [1:0] last_beat_reg;
  reg [WORDS-1:0] keep_reg;
  reg slot_valid_reg;
  reg zeroized_reg;
  reg [`ISK_STATUS_W-1:0] status_reg;
  reg [KEY_BITS-1:0] data_reg;
  reg done_valid_reg;
  reg [`ISK_SLOT_W-1:0] done_slot_reg;
  reg [`ISK_STATUS_W-1:0] done_status_reg;

  // Message receiver
  wire commit_valid;
  wire [SLOT_W-1:0] commit_slot;
  wire [KEY_BITS-1:0] commit_data;
  wire commit_done;

  isk_key_rx u_rx (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_key_data    (s_key_data),
      .s_key_last    (s_key_last),
      .s_key_valid   (s_key_valid),
      .s_key_ready   (s_key_ready),
      .hold          (walk_pending_reg),
      .zeroize       (zeroize),
      .err_clear     (key_err_clear),
      .m_commit_valid(commit_valid),
      .m_commit_slot (commit_slot),
      .m_commit_data (commit_data),
      .m_commit_done (commit_done),
      .msg_err       (key_msg_err),
      .err_reason    (key_err_reason),
      .err_count     (key_err_count),
      .err_slot      (key_err_slot)
  );

  // Accept a micro-op when nothing of higher priority waits
  wire idle = (state_reg == S_IDLE);
  wire uop_ready = idle && !walk_pending_reg && !commit_valid;
  wire uop_fire = s_uop_valid && uop_ready;
  wire [SLOT_W-1:0] uop_key_slot = s_uop_imm[`ISK_KY_SLOT];
  wire [`ISK_NW_W-1:0] uop_nw_less = s_uop_nw - {{(`ISK_NW_W - 1) {1'b0}}, 1'b1};
  wire [1:0] uop_last_beat = (s_uop_nw == {`ISK_NW_W{1'b0}}) ? 2'd0 : uop_nw_less[3:2];
  wire unused_uop = ^{uop_nw_less[1:0], s_uop_imm[`ISK_UOP_IMM_W-1:SLOT_W]};
  reg [WORDS-1:0] uop_keep;
  integer k;
  always @* begin
    for (k = 0; k < WORDS; k = k + 1) begin
      uop_keep[k] = (k < s_uop_nw);
    end
  end

  // Split the key buffer into beats and words
  wire [`ISK_BEATS*BEAT_W-1:0] commit_padded = {{PAD_BITS{1'b0}}, commit_data};
  reg [KEY_BITS-1:0] keep_bits;
  reg [WORDS-1:0] word_nonzero;
  integer m;
  always @* begin
    for (m = 0; m < WORDS; m = m + 1) begin
      keep_bits[m*WORD_W+:WORD_W] = {WORD_W{keep_reg[m]}};
      word_nonzero[m] = |data_reg[m*WORD_W+:WORD_W];
    end
  end
  wire [`ISK_BEATS*BEAT_W-1:0] kept_padded = {{PAD_BITS{1'b0}}, data_reg & keep_bits};
  wire [BEAT_W-1:0] kept_beat = kept_padded[beat_reg*BEAT_W+:BEAT_W];
  wire wide_key = |(word_nonzero & ~keep_reg);

  // Drive the key RAM
  reg ram_en;
  reg ram_we;
  reg [RAM_ADDR_W-1:0] ram_addr;
  reg [BEAT_W-1:0] ram_wdata;
  wire [BEAT_W-1:0] ram_rdata;
  always @* begin
    ram_en = 1'b0;
    ram_we = 1'b0;
    ram_addr = {key_slot_reg, beat_reg};
    ram_wdata = {BEAT_W{1'b0}};
    case (state_reg)
      S_WALK: begin
        ram_en   = 1'b1;
        ram_we   = 1'b1;
        ram_addr = {row_reg, beat_reg};
      end
      S_COMMIT: begin
        ram_en = 1'b1;
        ram_we = 1'b1;
        ram_addr = {commit_slot, beat_reg};
        ram_wdata = commit_padded[beat_reg*BEAT_W+:BEAT_W];
      end
      S_KLD_READ: begin
        ram_en = 1'b1;
      end
      S_KST_WRITE: begin
        ram_en = 1'b1;
        ram_we = 1'b1;
        ram_wdata = kept_beat;
      end
      default: ;
    endcase
  end

  isk_ram_sp #(
      .DEPTH (RAM_DEPTH),
      .WIDTH (BEAT_W),
      .ADDR_W(RAM_ADDR_W)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en && rst_n),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // Step the operand memory ports
  wire wr_valid = (state_reg == S_KLD_WRITE) || (state_reg == S_SCRUB);
  wire wr_last = (state_reg == S_SCRUB) ? (beat_reg == LAST_BEAT) : (beat_reg == last_beat_reg);
  wire wr_fire = wr_valid && m_wr_ready;
  wire rd_valid = (state_reg == S_KST_READ) && reading_reg;
  wire rd_fire = rd_valid && m_rd_ready;
  wire rsp_last = m_rd_rsp_valid && (capture_beat_reg == last_beat_reg);

  // Pick the status of a key load
  wire [`ISK_STATUS_W-1:0] load_status = (!slot_valid_reg || zeroized_reg) ? `ISK_ST_KEY_EMPTY :
      wide_key ? `ISK_ST_KEY_INVALID : `ISK_ST_OK;

  // Finish operations
  wire walk_end = (state_reg == S_WALK) && row_reg == LAST_SLOT && beat_reg == LAST_BEAT;
  wire commit_end = (state_reg == S_COMMIT) && beat_reg == LAST_BEAT && !zeroize;
  wire kst_end = (state_reg == S_KST_WRITE) && beat_reg == LAST_BEAT;
  wire kst_skip = (state_reg == S_KST_READ) && rsp_last && (zeroized_reg || zeroize);
  wire kld_end = (state_reg == S_KLD_WRITE) && wr_fire && wr_last;
  wire scrub_end = (state_reg == S_SCRUB) && wr_fire && row_reg == LAST_REG &&
      beat_reg == LAST_BEAT;
  wire op_end = kst_end || kst_skip || kld_end || scrub_end;
  wire store_ok = kst_end && !zeroized_reg && !zeroize;
  assign commit_done = commit_end;

  // Run the service sequence
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= S_WALK;
      walk_pending_reg <= 1'b1;
      row_reg <= 5'd0;
      beat_reg <= 2'd0;
      read_beat_reg <= 2'd0;
      reading_reg <= 1'b0;
      zeroized_reg <= 1'b0;
    end else begin
      case (state_reg)
        S_IDLE: begin
          beat_reg <= 2'd0;
          row_reg  <= 5'd0;
          if (walk_pending_reg) begin
            state_reg <= S_WALK;
          end else if (commit_valid && !zeroize) begin
            state_reg <= S_COMMIT;
          end else if (uop_fire) begin
            case (s_uop_op)
              `ISK_UOP_KLD: state_reg <= S_KLD_READ;
              `ISK_UOP_KST: begin
                state_reg <= S_KST_READ;
                reading_reg <= 1'b1;
                read_beat_reg <= 2'd0;
              end
              default: state_reg <= S_SCRUB;
            endcase
          end
        end
        S_WALK: begin
          if (beat_reg == LAST_BEAT) begin
            beat_reg <= 2'd0;
            row_reg  <= row_reg + 5'd1;
          end else begin
            beat_reg <= beat_reg + 2'd1;
          end
          if (walk_end) begin
            state_reg <= S_IDLE;
          end
        end
        S_COMMIT: begin
          beat_reg <= beat_reg + 2'd1;
          if (zeroize || beat_reg == LAST_BEAT) begin
            state_reg <= S_IDLE;
          end
        end
        S_KLD_READ: begin
          beat_reg <= beat_reg + 2'd1;
          if (beat_reg == LAST_BEAT) begin
            state_reg <= S_KLD_WAIT;
          end
        end
        S_KLD_WAIT: state_reg <= S_KLD_CHECK;
        S_KLD_CHECK: begin
          beat_reg  <= 2'd0;
          state_reg <= S_KLD_WRITE;
        end
        S_KLD_WRITE: begin
          if (wr_fire) begin
            beat_reg <= beat_reg + 2'd1;
            if (wr_last) begin
              state_reg <= S_IDLE;
            end
          end
        end
        S_KST_READ: begin
          if (rd_fire) begin
            read_beat_reg <= read_beat_reg + 2'd1;
            if (read_beat_reg == last_beat_reg) begin
              reading_reg <= 1'b0;
            end
          end
          if (rsp_last) begin
            beat_reg  <= 2'd0;
            state_reg <= kst_skip ? S_IDLE : S_KST_WRITE;
          end
        end
        S_KST_WRITE: begin
          beat_reg <= beat_reg + 2'd1;
          if (kst_end) begin
            state_reg <= S_IDLE;
          end
        end
        S_SCRUB: begin
          if (wr_fire) begin
            if (beat_reg == LAST_BEAT) begin
              beat_reg <= 2'd0;
              row_reg  <= row_reg + 5'd1;
            end else begin
              beat_reg <= beat_reg + 2'd1;
            end
            if (scrub_end) begin
              state_reg <= S_IDLE;
            end
          end
        end
        default: state_reg <= S_IDLE;
      endcase

      // Mark the running operation when a zeroize command arrives
      if (uop_fire) begin
        zeroized_reg <= zeroize;
      end else if (zeroize) begin
        zeroized_reg <= 1'b1;
      end

      // Start the walker on a command and end it after the last row
      if (zeroize) begin
        walk_pending_reg <= 1'b1;
      end else if (walk_end) begin
        walk_pending_reg <= 1'b0;
      end
    end
  end

  // Latch the micro-op
  always @(posedge clk) begin
    if (uop_fire) begin
      job_reg <= s_uop_slot;
      dst_reg <= s_uop_dst;
      srca_reg <= s_uop_srca;
      key_slot_reg <= uop_key_slot;
      last_beat_reg <= uop_last_beat;
      keep_reg <= uop_keep;
      slot_valid_reg <= valid_reg[uop_key_slot];
    end
  end

  // Track key RAM reads and operand memory responses
  always @(posedge clk) begin
    if (!rst_n) begin
      capture_reg <= 1'b0;
      capture_beat_reg <= 2'd0;
    end else if (state_reg == S_KLD_READ) begin
      capture_reg <= 1'b1;
      capture_beat_reg <= beat_reg;
    end else if (state_reg == S_KST_READ) begin
      capture_reg <= 1'b0;
      if (m_rd_rsp_valid) begin
        capture_beat_reg <= capture_beat_reg + 2'd1;
      end
    end else begin
      capture_reg <= 1'b0;
      capture_beat_reg <= 2'd0;
    end
  end

  // Fill the key buffer, and clear it when the operation ends
  wire ram_capture = capture_reg;
  wire rsp_capture = (state_reg == S_KST_READ) && m_rd_rsp_valid;
  wire [BEAT_W-1:0] fill_beat = ram_capture ? ram_rdata : m_rd_rsp_data;
  wire [2:0] fill_hit = {3{ram_capture || rsp_capture}} & (3'b001 << capture_beat_reg);
  always @(posedge clk) begin
    if (!rst_n || op_end) begin
      data_reg <= {KEY_BITS{1'b0}};
    end else begin
      if (fill_hit[0]) begin
        data_reg[0+:BEAT_W] <= fill_beat;
      end
      if (fill_hit[1]) begin
        data_reg[BEAT_W+:BEAT_W] <= fill_beat;
      end
      if (fill_hit[2]) begin
        data_reg[2*BEAT_W+:WORD_W] <= fill_beat[WORD_W-1:0];
      end
    end
  end

  // Keep the load status for the write beats
  always @(posedge clk) begin
    if (state_reg == S_KLD_CHECK) begin
      status_reg <= load_status;
    end
  end

  // Update the valid bits; a zeroize clears them all
  always @(posedge clk) begin
    if (!rst_n || zeroize) begin
      valid_reg <= {`ISK_KEY_SLOTS{1'b0}};
    end else begin
      if (commit_end) begin
        valid_reg[commit_slot] <= 1'b1;
      end
      if (store_ok) begin
        valid_reg[key_slot_reg] <= 1'b1;
      end
    end
  end

  // Report each micro-op once
  always @(posedge clk) begin
    if (!rst_n) begin
      done_valid_reg <= 1'b0;
    end else begin
      done_valid_reg <= op_end;
    end
    if (op_end) begin
      done_slot_reg <= job_reg;
      if (kld_end) begin
        done_status_reg <= status_reg;
      end else if (kst_end || kst_skip) begin
        done_status_reg <= store_ok ? `ISK_ST_OK : `ISK_ST_KEY_EMPTY;
      end else begin
        done_status_reg <= `ISK_ST_OK;
      end
    end
  end

  // Outputs
  assign s_uop_ready = uop_ready;
  assign key_valid = valid_reg;
  assign key_busy = walk_pending_reg;

  assign m_rd_valid = rd_valid;
  assign m_rd_slot = job_reg;
  assign m_rd_reg = srca_reg;
  assign m_rd_beat = read_beat_reg;
  assign m_rd_final = (read_beat_reg == last_beat_reg);

  // Put key bits on the write data only while a good load writes them.
  assign m_wr_valid = wr_valid;
  assign m_wr_slot = job_reg;
  assign m_wr_reg = (state_reg == S_SCRUB) ? row_reg : dst_reg;
  assign m_wr_beat = beat_reg;
  assign m_wr_data = (state_reg == S_KLD_WRITE && status_reg == `ISK_ST_OK) ? kept_beat :
      {BEAT_W{1'b0}};
  assign m_wr_final = wr_last;

  assign m_done_valid = done_valid_reg;
  assign m_done_slot = done_slot_reg;
  assign m_done_status = done_status_reg;

endmodule
