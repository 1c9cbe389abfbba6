// Ring scheduler and in-order completion
`include "isk_defs.vh"

module isk_ring #(
    parameter integer RINGS  = `ISK_RINGS,
    parameter integer SLOTS  = `ISK_SLOTS,
    parameter integer RING_W = `ISK_RING_W,
    parameter integer SLOT_W = `ISK_SLOT_W
) (
    input wire clk,
    input wire rst_n,

    // ring configuration from isk_regs
    input wire [RINGS*`ISK_AXI_ADDR_W-1:0] cfg_sq_base,
    input wire [RINGS*`ISK_AXI_ADDR_W-1:0] cfg_cq_base,
    input wire [RINGS*`ISK_RING_IDX_W-1:0] cfg_size,
    input wire [RINGS*`ISK_RING_IDX_W-1:0] cfg_prod,
    input wire [                RINGS-1:0] cfg_level,
    input wire [              RINGS*4-1:0] cfg_weight,
    input wire [              RINGS*4-1:0] cfg_limit,
    input wire [                RINGS-1:0] ctl_enable_set,
    input wire [                RINGS-1:0] ctl_enable_clr,
    input wire [                RINGS-1:0] ctl_abort,
    input wire [                RINGS-1:0] ctl_idx_clear,
    input wire [                RINGS-1:0] ring_long,
    input wire [    `ISK_LONG_LIMIT_W-1:0] long_limit,

    // ring status to isk_regs
    output wire [RINGS*`ISK_RING_IDX_W-1:0] sts_fetch,
    output wire [RINGS*`ISK_RING_IDX_W-1:0] sts_comp,
    output wire [              RINGS*2-1:0] sts_state,
    output wire [              RINGS*5-1:0] sts_inflight,
    output wire [                RINGS-1:0] evt_cpl,
    output wire [                RINGS-1:0] evt_cpl_error,
    output wire [                 SLOT_W:0] long_used,

    // error records to isk_regs
    output wire                       evt_err_valid,
    output wire [     `ISK_ERR_W-1:0] evt_err_info,
    output wire [`ISK_AXI_ADDR_W-1:0] evt_err_addr,

    // descriptor fetch through isk_dma
    output wire                       m_fetch_valid,
    input  wire                       m_fetch_ready,
    output wire [         SLOT_W-1:0] m_fetch_slot,
    output wire [`ISK_AXI_ADDR_W-1:0] m_fetch_addr,
    input  wire                       s_desc_wr_valid,
    input  wire [         SLOT_W-1:0] s_desc_wr_slot,
    input  wire [                1:0] s_desc_wr_beat,
    input  wire [`ISK_AXI_DATA_W-1:0] s_desc_wr_data,
    input  wire                       s_desc_done_valid,
    input  wire [         SLOT_W-1:0] s_desc_done_slot,
    input  wire                       s_desc_done_error,

    // descriptor read port for isk_dma
    input  wire [     SLOT_W-1:0] s_desc_rd_slot,
    output wire [`ISK_DESC_W-1:0] s_desc_rd_data,

    // job start to isk_seq
    output wire                       m_start_valid,
    input  wire                       m_start_ready,
    output wire [         SLOT_W-1:0] m_start_slot,
    output wire [         RING_W-1:0] m_start_ring,
    output wire [     `ISK_OPC_W-1:0] m_start_opcode,
    output wire [     `ISK_CTX_W-1:0] m_start_ctx,
    output wire [`ISK_KEY_SLOT_W-1:0] m_start_key,
    output wire [                7:0] m_start_flags,
    output wire [                7:0] m_start_cofactor,

    // job done from isk_seq
    input wire                     s_job_done_valid,
    input wire [       SLOT_W-1:0] s_job_done_slot,
    input wire [`ISK_STATUS_W-1:0] s_job_done_status,

    // abort of running jobs
    output wire             m_kill_valid,
    output wire [SLOTS-1:0] m_kill_mask,

    // completion record writes through isk_dma
    output wire                       m_cpl_valid,
    input  wire                       m_cpl_ready,
    output wire [         RING_W-1:0] m_cpl_ring,
    output wire [`ISK_AXI_ADDR_W-1:0] m_cpl_addr,
    output wire [     `ISK_CPL_W-1:0] m_cpl_data,
    input  wire                       s_cpl_done_valid,
    input  wire [         RING_W-1:0] s_cpl_done_ring,
    input  wire                       s_cpl_done_error,
    input  wire [                1:0] s_cpl_done_resp,
    input  wire [`ISK_AXI_ADDR_W-1:0] s_cpl_done_addr,

    // first failing transfers from isk_dma
    input wire                       s_rd_err_valid,
    input wire [         SLOT_W-1:0] s_rd_err_slot,
    input wire [                1:0] s_rd_err_resp,
    input wire [`ISK_AXI_ADDR_W-1:0] s_rd_err_addr,
    input wire                       s_wr_err_valid,
    input wire [         SLOT_W-1:0] s_wr_err_slot,
    input wire [                1:0] s_wr_err_resp,
    input wire [`ISK_AXI_ADDR_W-1:0] s_wr_err_addr
);

  localparam integer IDX_W = `ISK_RING_IDX_W;
  localparam integer ADDR_W = `ISK_AXI_ADDR_W;
  localparam integer DESC_W = `ISK_DESC_W;
  localparam integer BEAT_W = `ISK_AXI_DATA_W;
  localparam integer PTR_W = SLOT_W + 1;
  localparam integer CNT_W = 5;
  localparam integer CREDIT_W = 5;
  localparam integer LEVELS = 2;
  localparam integer USED_W = SLOT_W + 1;
  localparam integer LIMIT_W = `ISK_LONG_LIMIT_W;

  localparam [1:0] ST_STOPPED = 2'd0;
  localparam [1:0] ST_RUNNING = 2'd1;
  localparam [1:0] ST_ABORTING = 2'd2;

  // Descriptor field offsets
  localparam integer F_OPCODE = 0;
  localparam integer F_CTX = 8;
  localparam integer F_KEY = 16;
  localparam integer F_FLAGS = 24;
  localparam integer F_COFACTOR = 96;
  localparam integer F_TAG = 128;

  integer slot_i1;
  integer ring_i2;
  integer step_i3;
  integer step_i5;
  integer step_i7;
  integer slot_i8;
  integer ring_i9;
  integer slot_i10;
  integer step_i12;
  integer ring_i13;

  // Advance a ring index with its wrap bit
  function [IDX_W-1:0] next_index;
    input [IDX_W-1:0] index;
    input [IDX_W-1:0] size;
    begin
      if ({1'b0, index[IDX_W-2:0]} == size - 1'b1) begin
        next_index = {~index[IDX_W-1], {(IDX_W - 1) {1'b0}}};
      end else begin
        next_index = index + 1'b1;
      end
    end
  endfunction

  // Per-ring state
  reg [1:0] state_reg[0:RINGS-1];
  reg [IDX_W-1:0] issue_reg[0:RINGS-1];
  reg [IDX_W-1:0] comp_reg[0:RINGS-1];
  reg [CNT_W-1:0] count_reg[0:RINGS-1];
  reg [PTR_W-1:0] head_reg[0:RINGS-1];
  reg [PTR_W-1:0] start_reg[0:RINGS-1];
  reg [PTR_W-1:0] tail_reg[0:RINGS-1];
  reg [SLOT_W-1:0] order_reg[0:RINGS*SLOTS-1];
  reg [RINGS-1:0] fence_reg;
  reg [RINGS-1:0] cpl_busy_reg;
  reg [RINGS-1:0] evt_cpl_reg;
  reg [RINGS-1:0] evt_cpl_error_reg;

  // Per-slot state
  reg [SLOTS-1:0] slot_busy_reg;
  reg [SLOTS-1:0] slot_fetched_reg;
  reg [SLOTS-1:0] slot_desc_error_reg;
  reg [SLOTS-1:0] slot_issued_reg;
  reg [SLOTS-1:0] slot_started_reg;
  reg [SLOTS-1:0] slot_done_reg;
  reg [RING_W-1:0] slot_ring_reg[0:SLOTS-1];
  reg [`ISK_STATUS_W-1:0] slot_status_reg[0:SLOTS-1];
  reg [SLOTS-1:0] slot_long_reg;
  reg [USED_W-1:0] long_used_reg;

  // Descriptor buffer
  reg [SLOTS*DESC_W-1:0] desc_buf_reg;
  reg [DESC_W-1:0] desc_rd_reg;

  // Fetch pipeline
  reg [RING_W-1:0] turn_reg[0:LEVELS-1];
  reg [CREDIT_W-1:0] credit_reg[0:LEVELS-1];
  reg fa_valid_reg;
  reg [SLOT_W-1:0] fa_slot_reg;
  reg [ADDR_W-1:0] fa_base_reg;
  reg [IDX_W-2:0] fa_index_reg;
  reg fb_valid_reg;
  reg [SLOT_W-1:0] fb_slot_reg;
  reg [ADDR_W-1:0] fb_addr_reg;

  // Start stage
  reg [RING_W-1:0] start_turn_reg;
  reg sv_valid_reg;
  reg [SLOT_W-1:0] sv_slot_reg;
  reg [RING_W-1:0] sv_ring_reg;
  reg [`ISK_OPC_W-1:0] sv_opcode_reg;
  reg [`ISK_CTX_W-1:0] sv_ctx_reg;
  reg [`ISK_KEY_SLOT_W-1:0] sv_key_reg;
  reg [7:0] sv_flags_reg;
  reg [7:0] sv_cofactor_reg;
  reg [SLOTS-1:0] kill_mask_reg;

  // Completion pipeline
  reg [RING_W-1:0] cpl_turn_reg;
  reg ca_valid_reg;
  reg [RING_W-1:0] ca_ring_reg;
  reg [ADDR_W-1:0] ca_base_reg;
  reg [IDX_W-2:0] ca_index_reg;
  reg [`ISK_CPL_W-1:0] ca_data_reg;
  reg cb_valid_reg;
  reg [RING_W-1:0] cb_ring_reg;
  reg [ADDR_W-1:0] cb_addr_reg;
  reg [`ISK_CPL_W-1:0] cb_data_reg;

  // Unpack configuration
  wire [ADDR_W-1:0] sq_base[0:RINGS-1];
  wire [ADDR_W-1:0] cq_base[0:RINGS-1];
  wire [IDX_W-1:0] size[0:RINGS-1];
  wire [IDX_W-1:0] prod[0:RINGS-1];
  wire [3:0] weight_m1[0:RINGS-1];
  wire [3:0] limit_m1[0:RINGS-1];

  genvar gc;
  generate
    for (gc = 0; gc < RINGS; gc = gc + 1) begin : g_config
      assign sq_base[gc]   = cfg_sq_base[gc*ADDR_W+:ADDR_W];
      assign cq_base[gc]   = cfg_cq_base[gc*ADDR_W+:ADDR_W];
      assign size[gc]      = cfg_size[gc*IDX_W+:IDX_W];
      assign prod[gc]      = cfg_prod[gc*IDX_W+:IDX_W];
      assign weight_m1[gc] = cfg_weight[gc*4+:4];
      assign limit_m1[gc]  = cfg_limit[gc*4+:4];
    end
  endgenerate

  // Handshakes
  wire fetch_fire = fb_valid_reg && m_fetch_ready;
  wire start_fire = sv_valid_reg && m_start_ready;
  wire cpl_fire = cb_valid_reg && m_cpl_ready;
  wire fb_load = fa_valid_reg && (!fb_valid_reg || m_fetch_ready);
  wire fa_open = !fa_valid_reg || fb_load;
  wire sv_open = !sv_valid_reg || m_start_ready;
  wire cb_load = ca_valid_reg && (!cb_valid_reg || m_cpl_ready);
  wire ca_open = !ca_valid_reg || cb_load;

  // Pick the lowest free slot
  reg free_any;
  reg [SLOT_W-1:0] free_slot;

  always @(*) begin
    free_any  = 1'b0;
    free_slot = {SLOT_W{1'b0}};
    for (slot_i1 = SLOTS - 1; slot_i1 >= 0; slot_i1 = slot_i1 - 1) begin
      if (!slot_busy_reg[slot_i1]) begin
        free_any  = 1'b1;
        free_slot = slot_i1[SLOT_W-1:0];
      end
    end
  end

  // Hold long rings at the long-slot limit. One fetch is granted per cycle and counts from the edge
  // of its grant, so the registered count never lets a second grant overshoot the limit.
  wire long_room = {{LIMIT_W{1'b0}}, long_used_reg} < {{USED_W{1'b0}}, long_limit};

  // Find rings eligible to fetch
  reg [RINGS-1:0] fetch_eligible;

  always @(*) begin
    for (ring_i2 = 0; ring_i2 < RINGS; ring_i2 = ring_i2 + 1) begin
      fetch_eligible[ring_i2] = (state_reg[ring_i2] == ST_RUNNING) && (prod[ring_i2] != issue_reg[ring_i2]) &&
          (count_reg[ring_i2] <= {1'b0, limit_m1[ring_i2]}) && free_any && fa_open &&
          (!ring_long[ring_i2] || long_room);
    end
  end

  // Arbitrate fetches by level, then weighted round-robin
  reg fetch_grant;
  reg [RING_W-1:0] fetch_ring;
  reg fetch_level;
  reg [RINGS-1:0] level_eligible;
  reg [RING_W-1:0] level_turn;
  reg [RING_W-1:0] rotated;
  reg keep_turn;

  always @(*) begin
    fetch_level = |(fetch_eligible & cfg_level);
    level_eligible = fetch_level ? (fetch_eligible & cfg_level) : (fetch_eligible & ~cfg_level);
    level_turn = turn_reg[fetch_level];
    keep_turn = level_eligible[level_turn] &&
        (credit_reg[fetch_level] <= {1'b0, weight_m1[level_turn]});
    fetch_grant = |level_eligible;
    fetch_ring = level_turn;
    rotated = level_turn;
    if (!keep_turn) begin
      for (step_i3 = RINGS; step_i3 >= 1; step_i3 = step_i3 - 1) begin
        rotated = level_turn + step_i3[RING_W-1:0];
        if (level_eligible[rotated]) begin
          fetch_ring = rotated;
        end
      end
    end
  end

  // Find the next job of each ring
  wire [SLOT_W-1:0] start_slot[0:RINGS-1];
  wire [`ISK_OPC_W-1:0] start_opcode[0:RINGS-1];
  wire [RINGS-1:0] start_pending;
  wire [RINGS-1:0] start_eligible;
  wire [RINGS-1:0] start_skip;

  genvar gs;
  generate
    for (gs = 0; gs < RINGS; gs = gs + 1) begin : g_start
      assign start_slot[gs] = order_reg[{gs[RING_W-1:0], start_reg[gs][SLOT_W-1:0]}];
      assign start_opcode[gs] = desc_buf_reg[start_slot[gs]*DESC_W+F_OPCODE+:`ISK_OPC_W];
      assign start_pending[gs] = (start_reg[gs] != tail_reg[gs]) &&
          slot_fetched_reg[start_slot[gs]];
      assign start_skip[gs] = start_pending[gs] && slot_desc_error_reg[start_slot[gs]];
      assign start_eligible[gs] = start_pending[gs] && !slot_desc_error_reg[start_slot[gs]] &&
          (state_reg[gs] != ST_ABORTING) && sv_open &&
          ((start_opcode[gs] == `ISK_OPC_CTX_LOAD) ? (start_reg[gs] == head_reg[gs]) :
          !fence_reg[gs]);
    end
  endgenerate

  // Arbitrate starts round-robin
  reg start_grant;
  reg [RING_W-1:0] start_ring;
  reg [RING_W-1:0] start_rotated;
  reg [SLOT_W-1:0] grant_slot;
  reg [`ISK_OPC_W-1:0] start_opcode_grant;

  always @(*) begin
    start_grant = |start_eligible;
    start_ring = start_turn_reg;
    start_rotated = start_turn_reg;
    for (step_i5 = RINGS; step_i5 >= 1; step_i5 = step_i5 - 1) begin
      start_rotated = start_turn_reg + step_i5[RING_W-1:0];
      if (start_eligible[start_rotated]) begin
        start_ring = start_rotated;
      end
    end
    grant_slot = start_slot[start_ring];
    start_opcode_grant = desc_buf_reg[grant_slot*DESC_W+F_OPCODE+:`ISK_OPC_W];
  end

  // Find the oldest record of each ring
  wire [SLOT_W-1:0] head_slot[0:RINGS-1];
  wire [RINGS-1:0] cpl_eligible;

  genvar gh;
  generate
    for (gh = 0; gh < RINGS; gh = gh + 1) begin : g_head
      assign head_slot[gh] = order_reg[{gh[RING_W-1:0], head_reg[gh][SLOT_W-1:0]}];
      assign cpl_eligible[gh] = (head_reg[gh] != tail_reg[gh]) && !cpl_busy_reg[gh] &&
          slot_fetched_reg[head_slot[gh]] && (slot_done_reg[head_slot[gh]] ||
          ((state_reg[gh] == ST_ABORTING) && !slot_issued_reg[head_slot[gh]])) && ca_open;
    end
  endgenerate

  // Arbitrate records round-robin
  reg cpl_grant;
  reg [RING_W-1:0] cpl_ring;
  reg [RING_W-1:0] cpl_rotated;
  reg [SLOT_W-1:0] cpl_slot;
  reg [`ISK_CPL_W-1:0] cpl_record;
  reg [`ISK_STATUS_W-1:0] cpl_record_status;

  always @(*) begin
    cpl_grant = |cpl_eligible;
    cpl_ring = cpl_turn_reg;
    cpl_rotated = cpl_turn_reg;
    for (step_i7 = RINGS; step_i7 >= 1; step_i7 = step_i7 - 1) begin
      cpl_rotated = cpl_turn_reg + step_i7[RING_W-1:0];
      if (cpl_eligible[cpl_rotated]) begin
        cpl_ring = cpl_rotated;
      end
    end
    cpl_slot   = head_slot[cpl_ring];

    cpl_record = {`ISK_CPL_W{1'b0}};
    if (!slot_desc_error_reg[cpl_slot]) begin
      cpl_record[`ISK_CPL_TAG] = desc_buf_reg[cpl_slot*DESC_W+F_TAG+:64];
      cpl_record[`ISK_CPL_OPCODE] = desc_buf_reg[cpl_slot*DESC_W+F_OPCODE+:`ISK_OPC_W];
    end
    if (state_reg[cpl_ring] == ST_ABORTING) begin
      cpl_record_status = `ISK_ST_ABORTED;
    end else begin
      cpl_record_status = slot_status_reg[cpl_slot];
    end
    cpl_record[`ISK_CPL_STATUS] = {{(8 - `ISK_STATUS_W) {1'b0}}, cpl_record_status};
    cpl_record[`ISK_CPL_INDEX]  = {{(16 - IDX_W) {1'b0}}, comp_reg[cpl_ring]};
  end

  // Kill the started jobs of an aborted ring
  reg [SLOTS-1:0] kill_next;

  always @(*) begin
    kill_next = {SLOTS{1'b0}};
    for (slot_i8 = 0; slot_i8 < SLOTS; slot_i8 = slot_i8 + 1) begin
      if (slot_busy_reg[slot_i8] && ctl_abort[slot_ring_reg[slot_i8]] &&
          (state_reg[slot_ring_reg[slot_i8]] != ST_ABORTING) && !slot_done_reg[slot_i8] &&
          (slot_started_reg[slot_i8] || (start_fire && (sv_slot_reg == slot_i8[SLOT_W-1:0])))) begin
        kill_next[slot_i8] = 1'b1;
      end
    end

    // A job handed over while its ring aborts is killed right after the handshake.
    if (start_fire && (state_reg[sv_ring_reg] == ST_ABORTING)) begin
      kill_next[sv_slot_reg] = 1'b1;
    end
  end

  // Ring control and indices
  always @(posedge clk) begin
    if (!rst_n) begin
      for (ring_i9 = 0; ring_i9 < RINGS; ring_i9 = ring_i9 + 1) begin
        state_reg[ring_i9] <= ST_STOPPED;
        issue_reg[ring_i9] <= {IDX_W{1'b0}};
        comp_reg[ring_i9]  <= {IDX_W{1'b0}};
        count_reg[ring_i9] <= {CNT_W{1'b0}};
        head_reg[ring_i9]  <= {PTR_W{1'b0}};
        start_reg[ring_i9] <= {PTR_W{1'b0}};
        tail_reg[ring_i9]  <= {PTR_W{1'b0}};
      end
      fence_reg         <= {RINGS{1'b0}};
      cpl_busy_reg      <= {RINGS{1'b0}};
      evt_cpl_reg       <= {RINGS{1'b0}};
      evt_cpl_error_reg <= {RINGS{1'b0}};
    end else begin
      evt_cpl_reg       <= {RINGS{1'b0}};
      evt_cpl_error_reg <= {RINGS{1'b0}};

      for (ring_i9 = 0; ring_i9 < RINGS; ring_i9 = ring_i9 + 1) begin
        // Update the ring state
        if (ctl_abort[ring_i9] && (state_reg[ring_i9] != ST_ABORTING)) begin
          if ((count_reg[ring_i9] != {CNT_W{1'b0}}) || (fetch_grant && (fetch_ring == ring_i9[RING_W-1:0])))
          begin
            state_reg[ring_i9] <= ST_ABORTING;
          end else begin
            state_reg[ring_i9] <= ST_STOPPED;
          end
        end else if (state_reg[ring_i9] == ST_ABORTING) begin
          if (count_reg[ring_i9] == {CNT_W{1'b0}}) begin
            state_reg[ring_i9] <= ST_STOPPED;
          end
        end else if (ctl_enable_clr[ring_i9]) begin
          state_reg[ring_i9] <= ST_STOPPED;
        end else if (ctl_enable_set[ring_i9]) begin
          state_reg[ring_i9] <= ST_RUNNING;
        end

        // Count accepted descriptors
        if (fetch_grant && (fetch_ring == ring_i9[RING_W-1:0]) &&
            !(s_cpl_done_valid && (s_cpl_done_ring == ring_i9[RING_W-1:0]))) begin
          count_reg[ring_i9] <= count_reg[ring_i9] + 1'b1;
        end else if (!(fetch_grant && (fetch_ring == ring_i9[RING_W-1:0])) &&
                     (s_cpl_done_valid && (s_cpl_done_ring == ring_i9[RING_W-1:0]))) begin
          count_reg[ring_i9] <= count_reg[ring_i9] - 1'b1;
        end

        // Allocate at the tail
        if (fetch_grant && (fetch_ring == ring_i9[RING_W-1:0])) begin
          order_reg[{ring_i9[RING_W-1:0], tail_reg[ring_i9][SLOT_W-1:0]}] <= free_slot;
          tail_reg[ring_i9] <= tail_reg[ring_i9] + 1'b1;
          issue_reg[ring_i9] <= next_index(issue_reg[ring_i9], size[ring_i9]);
        end

        // Advance the start pointer
        if (start_skip[ring_i9] || (start_grant && (start_ring == ring_i9[RING_W-1:0])) ||
            (s_cpl_done_valid && (s_cpl_done_ring == ring_i9[RING_W-1:0]) &&
             (start_reg[ring_i9] == head_reg[ring_i9]))) begin
          start_reg[ring_i9] <= start_reg[ring_i9] + 1'b1;
        end

        if (start_grant && (start_ring == ring_i9[RING_W-1:0]) &&
            (start_opcode_grant == `ISK_OPC_CTX_LOAD)) begin
          fence_reg[ring_i9] <= 1'b1;
        end

        // Retire the head on the record's response
        if (cpl_grant && (cpl_ring == ring_i9[RING_W-1:0])) begin
          cpl_busy_reg[ring_i9] <= 1'b1;
        end

        if (s_cpl_done_valid && (s_cpl_done_ring == ring_i9[RING_W-1:0])) begin
          head_reg[ring_i9] <= head_reg[ring_i9] + 1'b1;
          comp_reg[ring_i9] <= next_index(comp_reg[ring_i9], size[ring_i9]);
          cpl_busy_reg[ring_i9] <= 1'b0;
          fence_reg[ring_i9] <= 1'b0;
          evt_cpl_reg[ring_i9] <= !s_cpl_done_error;
          evt_cpl_error_reg[ring_i9] <= s_cpl_done_error;
        end

        // Clear the indices
        if (ctl_idx_clear[ring_i9]) begin
          issue_reg[ring_i9] <= {IDX_W{1'b0}};
          comp_reg[ring_i9]  <= {IDX_W{1'b0}};
        end
      end
    end
  end

  // Take and free long slots
  wire long_take = fetch_grant && ring_long[fetch_ring];
  wire long_free = s_cpl_done_valid && slot_long_reg[head_slot[s_cpl_done_ring]];

  // Slot state
  always @(posedge clk) begin
    if (!rst_n) begin
      slot_busy_reg       <= {SLOTS{1'b0}};
      slot_fetched_reg    <= {SLOTS{1'b0}};
      slot_desc_error_reg <= {SLOTS{1'b0}};
      slot_issued_reg     <= {SLOTS{1'b0}};
      slot_started_reg    <= {SLOTS{1'b0}};
      slot_done_reg       <= {SLOTS{1'b0}};
      slot_long_reg       <= {SLOTS{1'b0}};
      long_used_reg       <= {USED_W{1'b0}};
      for (slot_i10 = 0; slot_i10 < SLOTS; slot_i10 = slot_i10 + 1) begin
        slot_ring_reg[slot_i10]   <= {RING_W{1'b0}};
        slot_status_reg[slot_i10] <= `ISK_ST_OK;
      end
    end else begin
      // Free the retired slot
      if (s_cpl_done_valid) begin
        slot_busy_reg[head_slot[s_cpl_done_ring]] <= 1'b0;
      end

      // Allocate a slot
      if (fetch_grant) begin
        slot_busy_reg[free_slot]       <= 1'b1;
        slot_fetched_reg[free_slot]    <= 1'b0;
        slot_desc_error_reg[free_slot] <= 1'b0;
        slot_issued_reg[free_slot]     <= 1'b0;
        slot_started_reg[free_slot]    <= 1'b0;
        slot_done_reg[free_slot]       <= 1'b0;
        slot_ring_reg[free_slot]       <= fetch_ring;
        slot_status_reg[free_slot]     <= `ISK_ST_OK;
        slot_long_reg[free_slot]       <= ring_long[fetch_ring];
      end

      // Count the slots of long rings
      if (long_take && !long_free) begin
        long_used_reg <= long_used_reg + 1'b1;
      end else if (!long_take && long_free) begin
        long_used_reg <= long_used_reg - 1'b1;
      end

      // Record the descriptor read
      if (s_desc_done_valid) begin
        slot_fetched_reg[s_desc_done_slot] <= 1'b1;
        if (s_desc_done_error) begin
          slot_desc_error_reg[s_desc_done_slot] <= 1'b1;
          slot_done_reg[s_desc_done_slot]       <= 1'b1;
          slot_status_reg[s_desc_done_slot]     <= `ISK_ST_DESC_ERROR;
        end
      end

      // Mark issue and start
      if (start_grant) begin
        slot_issued_reg[grant_slot] <= 1'b1;
      end

      if (start_fire) begin
        slot_started_reg[sv_slot_reg] <= 1'b1;
      end

      // Record the job status
      if (s_job_done_valid) begin
        slot_done_reg[s_job_done_slot]   <= 1'b1;
        slot_status_reg[s_job_done_slot] <= s_job_done_status;
      end
    end
  end

  // Descriptor buffer and read port
  always @(posedge clk) begin
    if (s_desc_wr_valid) begin
      desc_buf_reg[{s_desc_wr_slot, s_desc_wr_beat}*BEAT_W+:BEAT_W] <= s_desc_wr_data;
    end
    desc_rd_reg <= desc_buf_reg[s_desc_rd_slot*DESC_W+:DESC_W];
  end

  // Fetch pipeline
  always @(posedge clk) begin
    if (!rst_n) begin
      for (step_i12 = 0; step_i12 < LEVELS; step_i12 = step_i12 + 1) begin
        turn_reg[step_i12]   <= {RING_W{1'b0}};
        credit_reg[step_i12] <= {CREDIT_W{1'b0}};
      end
      fa_valid_reg <= 1'b0;
      fa_slot_reg  <= {SLOT_W{1'b0}};
      fa_base_reg  <= {ADDR_W{1'b0}};
      fa_index_reg <= {(IDX_W - 1) {1'b0}};
      fb_valid_reg <= 1'b0;
      fb_slot_reg  <= {SLOT_W{1'b0}};
      fb_addr_reg  <= {ADDR_W{1'b0}};
    end else begin
      // Charge the turn
      if (fetch_grant) begin
        if (keep_turn) begin
          credit_reg[fetch_level] <= credit_reg[fetch_level] + 1'b1;
        end else begin
          turn_reg[fetch_level]   <= fetch_ring;
          credit_reg[fetch_level] <= {{(CREDIT_W - 1) {1'b0}}, 1'b1};
        end
      end

      // Select the base
      if (fetch_grant) begin
        fa_valid_reg <= 1'b1;
        fa_slot_reg  <= free_slot;
        fa_base_reg  <= sq_base[fetch_ring];
        fa_index_reg <= issue_reg[fetch_ring][IDX_W-2:0];
      end else if (fb_load) begin
        fa_valid_reg <= 1'b0;
      end

      // Add the offset
      if (fb_load) begin
        fb_valid_reg <= 1'b1;
        fb_slot_reg  <= fa_slot_reg;
        fb_addr_reg  <= fa_base_reg + {{(ADDR_W - IDX_W - 5) {1'b0}}, fa_index_reg, 6'd0};
      end else if (fetch_fire) begin
        fb_valid_reg <= 1'b0;
      end
    end
  end

  // Start stage
  always @(posedge clk) begin
    if (!rst_n) begin
      start_turn_reg  <= {RING_W{1'b0}};
      sv_valid_reg    <= 1'b0;
      sv_slot_reg     <= {SLOT_W{1'b0}};
      sv_ring_reg     <= {RING_W{1'b0}};
      sv_opcode_reg   <= {`ISK_OPC_W{1'b0}};
      sv_ctx_reg      <= {`ISK_CTX_W{1'b0}};
      sv_key_reg      <= {`ISK_KEY_SLOT_W{1'b0}};
      sv_flags_reg    <= 8'd0;
      sv_cofactor_reg <= 8'd0;
      kill_mask_reg   <= {SLOTS{1'b0}};
    end else begin
      kill_mask_reg <= kill_next;

      if (start_grant) begin
        start_turn_reg  <= start_ring;
        sv_valid_reg    <= 1'b1;
        sv_slot_reg     <= grant_slot;
        sv_ring_reg     <= start_ring;
        sv_opcode_reg   <= start_opcode_grant;
        sv_ctx_reg      <= desc_buf_reg[grant_slot*DESC_W+F_CTX+:`ISK_CTX_W];
        sv_key_reg      <= desc_buf_reg[grant_slot*DESC_W+F_KEY+:`ISK_KEY_SLOT_W];
        sv_flags_reg    <= desc_buf_reg[grant_slot*DESC_W+F_FLAGS+:8];
        sv_cofactor_reg <= desc_buf_reg[grant_slot*DESC_W+F_COFACTOR+:8];
      end else if (start_fire) begin
        sv_valid_reg <= 1'b0;
      end
    end
  end

  // Completion pipeline
  always @(posedge clk) begin
    if (!rst_n) begin
      cpl_turn_reg <= {RING_W{1'b0}};
      ca_valid_reg <= 1'b0;
      ca_ring_reg  <= {RING_W{1'b0}};
      ca_base_reg  <= {ADDR_W{1'b0}};
      ca_index_reg <= {(IDX_W - 1) {1'b0}};
      ca_data_reg  <= {`ISK_CPL_W{1'b0}};
      cb_valid_reg <= 1'b0;
      cb_ring_reg  <= {RING_W{1'b0}};
      cb_addr_reg  <= {ADDR_W{1'b0}};
      cb_data_reg  <= {`ISK_CPL_W{1'b0}};
    end else begin
      // Build the record
      if (cpl_grant) begin
        cpl_turn_reg <= cpl_ring;
        ca_valid_reg <= 1'b1;
        ca_ring_reg  <= cpl_ring;
        ca_base_reg  <= cq_base[cpl_ring];
        ca_index_reg <= comp_reg[cpl_ring][IDX_W-2:0];
        ca_data_reg  <= cpl_record;
      end else if (cb_load) begin
        ca_valid_reg <= 1'b0;
      end

      // Add the offset
      if (cb_load) begin
        cb_valid_reg <= 1'b1;
        cb_ring_reg  <= ca_ring_reg;
        cb_addr_reg  <= ca_base_reg + {{(ADDR_W - IDX_W - 3) {1'b0}}, ca_index_reg, 4'd0};
        cb_data_reg  <= ca_data_reg;
      end else if (cpl_fire) begin
        cb_valid_reg <= 1'b0;
      end
    end
  end

  // Failing transfer of each slot and status of each record in flight
  reg [SLOTS-1:0] slot_xfer_reg;
  reg [SLOTS-1:0] slot_xfer_write_reg;
  reg [1:0] slot_xfer_resp_reg[0:SLOTS-1];
  reg [ADDR_W-1:0] slot_xfer_addr_reg[0:SLOTS-1];
  reg [`ISK_STATUS_W-1:0] cpl_status_reg[0:RINGS-1];
  reg err_valid_reg;
  reg [`ISK_ERR_W-1:0] err_info_reg;
  reg [ADDR_W-1:0] err_addr_reg;

  // Keep the first failing transfer of a job
  wire wr_err_take = s_wr_err_valid && !slot_xfer_reg[s_wr_err_slot] &&
      !(s_rd_err_valid && (s_rd_err_slot == s_wr_err_slot));

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_xfer_reg       <= {SLOTS{1'b0}};
      slot_xfer_write_reg <= {SLOTS{1'b0}};
    end else begin
      if (s_rd_err_valid && !slot_xfer_reg[s_rd_err_slot]) begin
        slot_xfer_reg[s_rd_err_slot]       <= 1'b1;
        slot_xfer_write_reg[s_rd_err_slot] <= 1'b0;
      end
      if (wr_err_take) begin
        slot_xfer_reg[s_wr_err_slot]       <= 1'b1;
        slot_xfer_write_reg[s_wr_err_slot] <= 1'b1;
      end
      if (fetch_grant) begin
        slot_xfer_reg[free_slot] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (s_rd_err_valid && !slot_xfer_reg[s_rd_err_slot]) begin
      slot_xfer_resp_reg[s_rd_err_slot] <= s_rd_err_resp;
      slot_xfer_addr_reg[s_rd_err_slot] <= s_rd_err_addr;
    end
    if (wr_err_take) begin
      slot_xfer_resp_reg[s_wr_err_slot] <= s_wr_err_resp;
      slot_xfer_addr_reg[s_wr_err_slot] <= s_wr_err_addr;
    end
  end

  // Build the error record of a retired completion
  wire [SLOT_W-1:0] done_slot = head_slot[s_cpl_done_ring];
  wire [`ISK_STATUS_W-1:0] done_status = cpl_status_reg[s_cpl_done_ring];
  wire done_job_error = (done_status == `ISK_ST_BUS_ERROR) ||
      (done_status == `ISK_ST_DESC_ERROR) || (done_status == `ISK_ST_RANGE);
  wire done_xfer = slot_xfer_reg[done_slot] && (done_status != `ISK_ST_RANGE);
  reg [`ISK_ERR_W-1:0] done_info;
  reg [ADDR_W-1:0] done_addr;

  // A failed record write is named in place of the job's own failing transfer.
  always @(*) begin
    done_info = {`ISK_ERR_W{1'b0}};
    done_addr = {ADDR_W{1'b0}};
    done_info[`ISK_ERR_INDEX] = comp_reg[s_cpl_done_ring];
    done_info[`ISK_ERR_RING] = s_cpl_done_ring;
    done_info[`ISK_ERR_STATUS] = done_status[3:0];
    done_info[`ISK_ERR_STATUS_HI] = done_status[4];
    if (s_cpl_done_error) begin
      done_info[`ISK_ERR_RESP] = s_cpl_done_resp;
      done_info[`ISK_ERR_WRITE] = 1'b1;
      done_info[`ISK_ERR_CPL] = 1'b1;
      done_info[`ISK_ERR_ADDR] = 1'b1;
      done_addr = s_cpl_done_addr;
    end else if (done_xfer) begin
      done_info[`ISK_ERR_RESP] = slot_xfer_resp_reg[done_slot];
      done_info[`ISK_ERR_WRITE] = slot_xfer_write_reg[done_slot];
      done_info[`ISK_ERR_ADDR] = 1'b1;
      done_addr = slot_xfer_addr_reg[done_slot];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (ring_i13 = 0; ring_i13 < RINGS; ring_i13 = ring_i13 + 1) begin
        cpl_status_reg[ring_i13] <= `ISK_ST_OK;
      end
      err_valid_reg <= 1'b0;
      err_info_reg  <= {`ISK_ERR_W{1'b0}};
      err_addr_reg  <= {ADDR_W{1'b0}};
    end else begin
      // Keep the status of the record being written
      if (cpl_grant) begin
        cpl_status_reg[cpl_ring] <= cpl_record_status;
      end

      // Push on an error status or a failed record write
      err_valid_reg <= s_cpl_done_valid && (done_job_error || s_cpl_done_error);
      if (s_cpl_done_valid) begin
        err_info_reg <= done_info;
        err_addr_reg <= done_addr;
      end
    end
  end

  assign evt_err_valid = err_valid_reg;
  assign evt_err_info  = err_info_reg;
  assign evt_err_addr  = err_addr_reg;

  // Outputs
  genvar gr;
  generate
    for (gr = 0; gr < RINGS; gr = gr + 1) begin : g_status
      assign sts_fetch[gr*IDX_W+:IDX_W] = issue_reg[gr];
      assign sts_comp[gr*IDX_W+:IDX_W]  = comp_reg[gr];
      assign sts_state[gr*2+:2]         = state_reg[gr];
      assign sts_inflight[gr*5+:5]      = count_reg[gr];
    end
  endgenerate

  assign long_used        = long_used_reg;
  assign evt_cpl          = evt_cpl_reg;
  assign evt_cpl_error    = evt_cpl_error_reg;

  assign m_fetch_valid    = fb_valid_reg;
  assign m_fetch_slot     = fb_slot_reg;
  assign m_fetch_addr     = fb_addr_reg;
  assign s_desc_rd_data   = desc_rd_reg;

  assign m_start_valid    = sv_valid_reg;
  assign m_start_slot     = sv_slot_reg;
  assign m_start_ring     = sv_ring_reg;
  assign m_start_opcode   = sv_opcode_reg;
  assign m_start_ctx      = sv_ctx_reg;
  assign m_start_key      = sv_key_reg;
  assign m_start_flags    = sv_flags_reg;
  assign m_start_cofactor = sv_cofactor_reg;

  assign m_kill_valid     = |kill_mask_reg;
  assign m_kill_mask      = kill_mask_reg;

  assign m_cpl_valid      = cb_valid_reg;
  assign m_cpl_ring       = cb_ring_reg;
  assign m_cpl_addr       = cb_addr_reg;
  assign m_cpl_data       = cb_data_reg;

endmodule
