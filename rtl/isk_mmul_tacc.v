// Long product accumulator banks
module isk_mmul_tacc #(
    parameter integer WORD_W = 64,
    parameter integer POS_W  = 6,
    parameter integer SIZE_W = 7,
    parameter integer HIGH_W = 66
) (
    input wire clk,
    input wire rst_n,

    // step window, read four cycles after the grant
    input wire              step_rd_valid,
    input wire              step_rd_ctx,
    input wire [ POS_W-1:0] step_rd_base,
    input wire [SIZE_W-1:0] step_rd_size,
    input wire [ POS_W-1:0] step_rd_start,
    input wire              step_rd_first,
    input wire              step_rd_kind,
    input wire              step_rd_chunk0,
    input wire              step_rd_last,

    // product of the step, at the merge a cycle after the read
    input wire [5*WORD_W-1:0] prod_sum,
    input wire [5*WORD_W-1:0] prod_carry,

    // per long context: top words, dropped-word carry and the low word for the side path
    output wire [2*HIGH_W-1:0] top_sum,
    output wire [2*HIGH_W-1:0] top_carry,
    output wire [         1:0] low_cin,
    output wire [2*WORD_W-1:0] low_sum,
    output wire [2*WORD_W-1:0] low_carry,

    // per long context: row port, read data registered, writes aligned to rows of the region
    input  wire [   2*POS_W-1:0] row_rd_base,
    input  wire [  2*SIZE_W-1:0] row_rd_size,
    input  wire [   2*POS_W-1:0] row_rd_start,
    output wire [2*4*WORD_W-1:0] row_rd_sum,
    output wire [2*4*WORD_W-1:0] row_rd_carry,
    input  wire [           1:0] row_wr_valid,
    input  wire [   2*POS_W-1:0] row_wr_start,
    input  wire [2*4*WORD_W-1:0] row_wr_sum,
    input  wire [2*4*WORD_W-1:0] row_wr_carry
);

  localparam integer ROW_W = 4 * WORD_W;
  localparam integer PROD_W = 5 * WORD_W;
  localparam integer MERGE_W = 4 * WORD_W + HIGH_W;
  localparam integer BANK_ROWS = (1 << POS_W) / 4;
  localparam integer ROW_IDX_W = POS_W - 2;

  // Place word j of a window starting at start, wrapping inside the region
  function automatic [POS_W-1:0] word_pos(input [POS_W-1:0] base, input [SIZE_W-1:0] size,
                                          input [POS_W-1:0] start, input [1:0] j);
    reg [SIZE_W-1:0] offset;
    begin
      offset = {1'b0, start} + {{(SIZE_W - 2) {1'b0}}, j};
      if (offset >= size) offset = offset - size;
      word_pos = base + offset[POS_W-1:0];
    end
  endfunction

  // Row of bank b for a window, since word positions keep their bank across the wrap
  function automatic [ROW_IDX_W-1:0] bank_row(input [POS_W-1:0] base, input [SIZE_W-1:0] size,
                                              input [POS_W-1:0] start, input [1:0] bank);
    // The low bits of the position are the bank itself
    /* verilator lint_off UNUSEDSIGNAL */
    reg [POS_W-1:0] pos;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      pos = word_pos(base, size, start, bank - start[1:0]);
      bank_row = pos[POS_W-1:2];
    end
  endfunction

  // Step window read and row port addresses
  reg     [ROW_IDX_W-1:0] step_row     [0:3];
  reg     [ROW_IDX_W-1:0] rd_row0      [0:3];
  reg     [ROW_IDX_W-1:0] rd_row1      [0:3];
  reg     [ROW_IDX_W-1:0] wr_row0;
  reg     [ROW_IDX_W-1:0] wr_row1;
  // Row writes start on a row, so the low position bits stay zero
  reg                     unused_align;
  integer                 b;
  always @* begin
    for (b = 0; b < 4; b = b + 1) begin
      step_row[b] = bank_row(step_rd_base, step_rd_size, step_rd_start, b[1:0]);
      rd_row0[b] =
          bank_row(row_rd_base[0+:POS_W], row_rd_size[0+:SIZE_W], row_rd_start[0+:POS_W], b[1:0]);
      rd_row1[b] = bank_row(row_rd_base[POS_W+:POS_W], row_rd_size[SIZE_W+:SIZE_W],
                            row_rd_start[POS_W+:POS_W], b[1:0]);
    end
    wr_row0 = row_wr_start[2+:ROW_IDX_W];
    wr_row1 = row_wr_start[POS_W+2+:ROW_IDX_W];
    unused_align = |{row_wr_start[POS_W+:2], row_wr_start[0+:2]};
  end

  // Banks
  wire [4*2*WORD_W-1:0] step_bank_data;
  wire [4*2*WORD_W-1:0] row0_bank_data;
  wire [4*2*WORD_W-1:0] row1_bank_data;
  reg                   wb_valid_reg;
  reg  [4*2*WORD_W-1:0] wb_data_reg;
  reg  [ ROW_IDX_W-1:0] wb_row_reg     [0:3];

  genvar bank;
  generate
    for (bank = 0; bank < 4; bank = bank + 1) begin : g_bank
      reg [2*WORD_W-1:0] word_reg[0:BANK_ROWS-1];

      assign step_bank_data[bank*2*WORD_W+:2*WORD_W] = word_reg[step_row[bank]];
      assign row0_bank_data[bank*2*WORD_W+:2*WORD_W] = word_reg[rd_row0[bank]];
      assign row1_bank_data[bank*2*WORD_W+:2*WORD_W] = word_reg[rd_row1[bank]];

      // Write the merged window and the row ports, which never meet in one word
      always @(posedge clk) begin
        if (wb_valid_reg) word_reg[wb_row_reg[bank]] <= wb_data_reg[bank*2*WORD_W+:2*WORD_W];
        if (row_wr_valid[0]) begin
          word_reg[wr_row0] <= {row_wr_carry[bank*WORD_W+:WORD_W], row_wr_sum[bank*WORD_W+:WORD_W]};
        end
        if (row_wr_valid[1]) begin
          word_reg[wr_row1] <= {
            row_wr_carry[ROW_W+bank*WORD_W+:WORD_W], row_wr_sum[ROW_W+bank*WORD_W+:WORD_W]
          };
        end
      end
    end
  endgenerate

  // Rotate bank order into word order
  function automatic [2*ROW_W-1:0] rotate(input [4*2*WORD_W-1:0] banks, input [1:0] start);
    reg [1:0] from;
    integer k;
    begin
      rotate = {2 * ROW_W{1'b0}};
      for (k = 0; k < 4; k = k + 1) begin
        from = start + k[1:0];
        rotate[k*WORD_W+:WORD_W] = banks[from*2*WORD_W+:WORD_W];
        rotate[ROW_W+k*WORD_W+:WORD_W] = banks[from*2*WORD_W+WORD_W+:WORD_W];
      end
    end
  endfunction

  wire [  2*ROW_W-1:0] step_words = rotate(step_bank_data, step_rd_start[1:0]);
  wire [  2*ROW_W-1:0] row0_words = rotate(row0_bank_data, row_rd_start[1:0]);
  wire [  2*ROW_W-1:0] row1_words = rotate(row1_bank_data, row_rd_start[POS_W+:2]);

  // Register the window and the row ports
  reg                  m_valid_reg;
  reg                  m_ctx_reg;
  reg                  m_first_reg;
  reg                  m_kind_reg;
  reg                  m_chunk0_reg;
  reg                  m_last_reg;
  reg  [          1:0] m_align_reg;
  reg  [    ROW_W-1:0] m_sum_reg;
  reg  [    ROW_W-1:0] m_carry_reg;
  reg  [ROW_IDX_W-1:0] m_row_reg                                                   [0:3];
  reg  [  2*ROW_W-1:0] row0_reg;
  reg  [  2*ROW_W-1:0] row1_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      m_valid_reg <= 1'b0;
    end else begin
      m_valid_reg <= step_rd_valid;
    end
    m_ctx_reg    <= step_rd_ctx;
    m_first_reg  <= step_rd_first;
    m_kind_reg   <= step_rd_kind;
    m_chunk0_reg <= step_rd_chunk0;
    m_last_reg   <= step_rd_last;
    m_align_reg  <= step_rd_start[1:0];
    m_sum_reg    <= step_words[ROW_W-1:0];
    m_carry_reg  <= step_words[2*ROW_W-1:ROW_W];
    for (b = 0; b < 4; b = b + 1) m_row_reg[b] <= step_row[b];
    row0_reg <= row0_words;
    row1_reg <= row1_words;
  end

  assign row_rd_sum   = {row1_reg[ROW_W-1:0], row0_reg[ROW_W-1:0]};
  assign row_rd_carry = {row1_reg[2*ROW_W-1:ROW_W], row0_reg[2*ROW_W-1:ROW_W]};

  // Per-context words kept beside the banks
  reg [HIGH_W-1:0] pend_sum_reg[0:1];
  reg [HIGH_W-1:0] pend_carry_reg[0:1];
  reg [HIGH_W-1:0] top_sum_reg[0:1];
  reg [HIGH_W-1:0] top_carry_reg[0:1];
  reg cin_reg[0:1];
  reg [WORD_W-1:0] low_sum_reg[0:1];
  reg [WORD_W-1:0] low_carry_reg[0:1];

  // Clear the window for the A-steps of the first iteration and take the top in place of a stale
  // word 3
  wire win_clear = m_first_reg && !m_kind_reg;
  wire top_at3 = !m_first_reg && !m_kind_reg && m_last_reg;
  wire top_at4 = m_kind_reg && m_last_reg;
  wire [ROW_W-1:0] win_sum = win_clear ? {ROW_W{1'b0}} :
      top_at3 ? {{WORD_W{1'b0}}, m_sum_reg[3*WORD_W-1:0]} : m_sum_reg;
  wire [ROW_W-1:0] win_carry = win_clear ? {ROW_W{1'b0}} :
      top_at3 ? {{WORD_W{1'b0}}, m_carry_reg[3*WORD_W-1:0]} : m_carry_reg;

  // Add the pending high words on later chunks, the dropped-word carry on chunk 0
  wire [HIGH_W-1:0] pend_sum = m_chunk0_reg ? {{(HIGH_W - 1) {1'b0}},
                                               cin_reg[m_ctx_reg] && !m_first_reg && !m_kind_reg} :
      pend_sum_reg[m_ctx_reg];
  wire [HIGH_W-1:0] pend_carry = m_chunk0_reg ? {HIGH_W{1'b0}} : pend_carry_reg[m_ctx_reg];
  wire [MERGE_W-1:0] top_sum_placed = top_at4 ? {top_sum_reg[m_ctx_reg], {ROW_W{1'b0}}} :
      {{(MERGE_W - HIGH_W - 3 * WORD_W) {1'b0}}, top_sum_reg[m_ctx_reg], {(3 * WORD_W) {1'b0}}};
  wire [MERGE_W-1:0] top_carry_placed = top_at4 ? {top_carry_reg[m_ctx_reg], {ROW_W{1'b0}}} :
      {{(MERGE_W - HIGH_W - 3 * WORD_W) {1'b0}}, top_carry_reg[m_ctx_reg], {(3 * WORD_W) {1'b0}}};
  wire top_use = top_at3 || top_at4;

  wire [8*MERGE_W-1:0] merge_rows = {
    top_use ? top_carry_placed : {MERGE_W{1'b0}},
    top_use ? top_sum_placed : {MERGE_W{1'b0}},
    {{(MERGE_W - HIGH_W) {1'b0}}, pend_carry},
    {{(MERGE_W - HIGH_W) {1'b0}}, pend_sum},
    {{(MERGE_W - PROD_W) {1'b0}}, prod_carry},
    {{(MERGE_W - PROD_W) {1'b0}}, prod_sum},
    {{(MERGE_W - ROW_W) {1'b0}}, win_carry},
    {{(MERGE_W - ROW_W) {1'b0}}, win_sum}
  };
  wire [2*MERGE_W-1:0] merged;

  isk_mmul_tree #(
      .WIDTH   (MERGE_W),
      .ROWS_IN (8),
      .ROWS_OUT(2)
  ) u_merge (
      .rows_in (merge_rows),
      .rows_out(merged)
  );

  wire [MERGE_W-1:0] merged_sum = merged[MERGE_W-1:0];
  wire [MERGE_W-1:0] merged_carry = merged[2*MERGE_W-1:MERGE_W];

  // Return the merged words to their banks
  reg [4*2*WORD_W-1:0] merged_bank;
  reg [1:0] word_of;
  always @* begin
    for (b = 0; b < 4; b = b + 1) begin
      word_of = b[1:0] - m_align_reg;
      merged_bank[b*2*WORD_W+:2*WORD_W] = {
        merged_carry[word_of*WORD_W+:WORD_W], merged_sum[word_of*WORD_W+:WORD_W]
      };
    end
  end

  // Keep the high words, the top after a last chunk, and the dropped word after M-chunk 0
  always @(posedge clk) begin
    if (!rst_n) begin
      wb_valid_reg <= 1'b0;
    end else begin
      wb_valid_reg <= m_valid_reg;
    end
    if (m_valid_reg) begin
      if (m_last_reg) begin
        top_sum_reg[m_ctx_reg]   <= merged_sum[MERGE_W-1:ROW_W];
        top_carry_reg[m_ctx_reg] <= merged_carry[MERGE_W-1:ROW_W];
      end else begin
        pend_sum_reg[m_ctx_reg]   <= merged_sum[MERGE_W-1:ROW_W];
        pend_carry_reg[m_ctx_reg] <= merged_carry[MERGE_W-1:ROW_W];
      end
      if (m_kind_reg && m_chunk0_reg) begin
        cin_reg[m_ctx_reg]       <= |(merged_sum[WORD_W-1:0] | merged_carry[WORD_W-1:0]);
        low_sum_reg[m_ctx_reg]   <= merged_sum[2*WORD_W-1:WORD_W];
        low_carry_reg[m_ctx_reg] <= merged_carry[2*WORD_W-1:WORD_W];
      end
    end
    for (b = 0; b < 4; b = b + 1) begin
      wb_data_reg[b*2*WORD_W+:2*WORD_W] <= merged_bank[b*2*WORD_W+:2*WORD_W];
      wb_row_reg[b] <= m_row_reg[b];
    end
  end

  assign top_sum   = {top_sum_reg[1], top_sum_reg[0]};
  assign top_carry = {top_carry_reg[1], top_carry_reg[0]};
  assign low_cin   = {cin_reg[1], cin_reg[0]};
  assign low_sum   = {low_sum_reg[1], low_sum_reg[0]};
  assign low_carry = {low_carry_reg[1], low_carry_reg[0]};

endmodule
