// Ring ordering proof harness
`include "isk_defs.vh"

// Free inputs are ports of this top module because read_slang keeps the
// anyseq and anyconst attributes as plain wire attributes, which leaves the
// wires undriven and lets optimization fold them to constants.
module isk_ring_formal #(
    parameter int RINGS = 2,
    parameter int SLOTS = 4,
    parameter int RING_W = 1,
    parameter int SLOT_W = 2,
    parameter int IDX_W = `ISK_RING_IDX_W
) (
    input logic clk,

    // register writes
    input logic [RINGS*IDX_W-1:0] cfg_prod,
    input logic [      RINGS-1:0] cfg_level,
    input logic [    RINGS*4-1:0] cfg_weight,
    input logic [    RINGS*4-1:0] cfg_limit,
    input logic [      RINGS-1:0] ctl_enable_set,
    input logic [      RINGS-1:0] ctl_enable_clr,
    input logic [      RINGS-1:0] ctl_abort,
    input logic [      RINGS-1:0] ctl_idx_clear,
    input logic [      RINGS-1:0] ring_long,
    input logic [              3:0] long_limit,

    // descriptor reads
    input logic                        m_fetch_ready,
    input logic                        s_desc_wr_valid,
    input logic [          SLOT_W-1:0] s_desc_wr_slot,
    input logic [                 1:0] s_desc_wr_beat,
    input logic [`ISK_AXI_DATA_W-1:0] s_desc_wr_data,
    input logic                        s_desc_done_valid,
    input logic [          SLOT_W-1:0] s_desc_done_slot,
    input logic                        s_desc_done_error,
    input logic [          SLOT_W-1:0] s_desc_rd_slot,

    // jobs
    input logic                      m_start_ready,
    input logic                      s_job_done_valid,
    input logic [        SLOT_W-1:0] s_job_done_slot,
    input logic [`ISK_STATUS_W-1:0] s_job_done_status,

    // record writes
    input logic              m_cpl_ready,
    input logic              s_cpl_done_valid,
    input logic [RING_W-1:0] s_cpl_done_ring,
    input logic              s_cpl_done_error
);

  localparam int PENDING_W = 4;
  localparam int SIZE_MAX = 4;

  // Hold reset for the first cycle
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  wire rst_n = started;

  // Pick each ring size once
  logic [RINGS*IDX_W-1:0] cfg_size;
  always_ff @(posedge clk) cfg_size <= cfg_size;

  // Place the rings far apart so that a fetch address names its ring
  wire [RINGS*64-1:0] cfg_sq_base = {64'h0000_0100_0000_0000, 64'h0};
  wire [RINGS*64-1:0] cfg_cq_base = {64'h0000_0200_0000_0000, 64'h0000_0300_0000_0000};

  wire [RINGS*IDX_W-1:0] sts_fetch;
  wire [RINGS*IDX_W-1:0] sts_comp;
  wire [RINGS*2-1:0] sts_state;
  wire [RINGS*5-1:0] sts_inflight;
  wire [RINGS-1:0] evt_cpl;
  wire [RINGS-1:0] evt_cpl_error;
  wire [SLOT_W:0] long_used;
  wire m_fetch_valid;
  wire [SLOT_W-1:0] m_fetch_slot;
  wire [63:0] m_fetch_addr;
  wire [`ISK_DESC_W-1:0] s_desc_rd_data;
  wire m_start_valid;
  wire [SLOT_W-1:0] m_start_slot;
  wire [RING_W-1:0] m_start_ring;
  wire [`ISK_OPC_W-1:0] m_start_opcode;
  wire [`ISK_CTX_W-1:0] m_start_ctx;
  wire [`ISK_KEY_SLOT_W-1:0] m_start_key;
  wire [7:0] m_start_flags;
  wire [7:0] m_start_cofactor;
  wire m_kill_valid;
  wire [SLOTS-1:0] m_kill_mask;
  wire m_cpl_valid;
  wire [RING_W-1:0] m_cpl_ring;
  wire [63:0] m_cpl_addr;
  wire [`ISK_CPL_W-1:0] m_cpl_data;

  isk_ring #(
      .RINGS (RINGS),
      .SLOTS (SLOTS),
      .RING_W(RING_W),
      .SLOT_W(SLOT_W)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_sq_base      (cfg_sq_base),
      .cfg_cq_base      (cfg_cq_base),
      .cfg_size         (cfg_size),
      .cfg_prod         (cfg_prod),
      .cfg_level        (cfg_level),
      .cfg_weight       (cfg_weight),
      .cfg_limit        (cfg_limit),
      .ctl_enable_set   (ctl_enable_set),
      .ctl_enable_clr   (ctl_enable_clr),
      .ctl_abort        (ctl_abort),
      .ctl_idx_clear    (ctl_idx_clear),
      .ring_long        (ring_long),
      .long_limit       (long_limit),
      .sts_fetch        (sts_fetch),
      .sts_comp         (sts_comp),
      .sts_state        (sts_state),
      .sts_inflight     (sts_inflight),
      .evt_cpl          (evt_cpl),
      .evt_cpl_error    (evt_cpl_error),
      .long_used        (long_used),
      .m_fetch_valid    (m_fetch_valid),
      .m_fetch_ready    (m_fetch_ready),
      .m_fetch_slot     (m_fetch_slot),
      .m_fetch_addr     (m_fetch_addr),
      .s_desc_wr_valid  (s_desc_wr_valid),
      .s_desc_wr_slot   (s_desc_wr_slot),
      .s_desc_wr_beat   (s_desc_wr_beat),
      .s_desc_wr_data   (s_desc_wr_data),
      .s_desc_done_valid(s_desc_done_valid),
      .s_desc_done_slot (s_desc_done_slot),
      .s_desc_done_error(s_desc_done_error),
      .s_desc_rd_slot   (s_desc_rd_slot),
      .s_desc_rd_data   (s_desc_rd_data),
      .m_start_valid    (m_start_valid),
      .m_start_ready    (m_start_ready),
      .m_start_slot     (m_start_slot),
      .m_start_ring     (m_start_ring),
      .m_start_opcode   (m_start_opcode),
      .m_start_ctx      (m_start_ctx),
      .m_start_key      (m_start_key),
      .m_start_flags    (m_start_flags),
      .m_start_cofactor (m_start_cofactor),
      .s_job_done_valid (s_job_done_valid),
      .s_job_done_slot  (s_job_done_slot),
      .s_job_done_status(s_job_done_status),
      .m_kill_valid     (m_kill_valid),
      .m_kill_mask      (m_kill_mask),
      .m_cpl_valid      (m_cpl_valid),
      .m_cpl_ready      (m_cpl_ready),
      .m_cpl_ring       (m_cpl_ring),
      .m_cpl_addr       (m_cpl_addr),
      .m_cpl_data       (m_cpl_data),
      .s_cpl_done_valid (s_cpl_done_valid),
      .s_cpl_done_ring  (s_cpl_done_ring),
      .s_cpl_done_error (s_cpl_done_error),
      .s_cpl_done_resp  ({s_cpl_done_error, 1'b0}),
      .s_cpl_done_addr  (64'd0),
      .s_rd_err_valid   (1'b0),
      .s_rd_err_slot    ({SLOT_W{1'b0}}),
      .s_rd_err_resp    (2'b00),
      .s_rd_err_addr    (64'd0),
      .s_wr_err_valid   (1'b0),
      .s_wr_err_slot    ({SLOT_W{1'b0}}),
      .s_wr_err_resp    (2'b00),
      .s_wr_err_addr    (64'd0),
      .evt_err_valid    (),
      .evt_err_info     (),
      .evt_err_addr     ()
  );

  wire fetch_fire = m_fetch_valid && m_fetch_ready;
  wire start_fire = m_start_valid && m_start_ready;
  wire cpl_fire = m_cpl_valid && m_cpl_ready;
  wire [RING_W-1:0] fetch_ring = m_fetch_addr[40];

  function automatic logic [IDX_W-1:0] advance(logic [IDX_W-1:0] index, logic [IDX_W-1:0] size);
    if ({1'b0, index[IDX_W-2:0]} == size - 1'b1) return {~index[IDX_W-1], {(IDX_W - 1) {1'b0}}};
    return index + 1'b1;
  endfunction

  // Track slots
  logic [SLOTS-1:0] reading;
  logic [SLOTS-1:0] running;
  logic [SLOTS-1:0] slot_ring;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reading   <= '0;
      running   <= '0;
      slot_ring <= '0;
    end else begin
      if (s_desc_done_valid) reading[s_desc_done_slot] <= 1'b0;
      if (fetch_fire) reading[m_fetch_slot] <= 1'b1;
      if (s_job_done_valid) running[s_job_done_slot] <= 1'b0;
      if (start_fire) begin
        running[m_start_slot]   <= 1'b1;
        slot_ring[m_start_slot] <= m_start_ring;
      end
    end
  end

  // Answer only what was asked
  always_comb begin
    assume (!rst_n || !s_desc_wr_valid || reading[s_desc_wr_slot]);
    assume (!rst_n || !s_desc_done_valid || reading[s_desc_done_slot]);
    assume (!rst_n || !s_job_done_valid || running[s_job_done_slot]);
  end

  // Keep slots exclusive
  always_comb begin
    assert (!rst_n || !fetch_fire || (!reading[m_fetch_slot] && !running[m_fetch_slot]));
    assert (!rst_n || !start_fire || (!reading[m_start_slot] && !running[m_start_slot]));
    assert (!rst_n || (reading & ~dut.slot_busy_reg) == '0);
    assert (!rst_n || (running & ~dut.slot_busy_reg) == '0);
  end

  // Hold the slot invariants that make the proof inductive
  wire [SLOTS-1:0] fa_slot_mask = dut.fa_valid_reg ? SLOTS'(1) << dut.fa_slot_reg : '0;
  wire [SLOTS-1:0] fb_slot_mask = dut.fb_valid_reg ? SLOTS'(1) << dut.fb_slot_reg : '0;
  wire [SLOTS-1:0] queued = fa_slot_mask | fb_slot_mask;
  wire [SLOTS-1:0] starting = dut.sv_valid_reg ? SLOTS'(1) << dut.sv_slot_reg : '0;

  always_comb begin
    assert (!rst_n || reading == (dut.slot_busy_reg & ~dut.slot_fetched_reg & ~queued));
    assert (!rst_n || running == (dut.slot_busy_reg & dut.slot_started_reg & ~dut.slot_done_reg));
    assert (!rst_n || (queued & ~dut.slot_busy_reg) == '0);
    assert (!rst_n || (queued & (dut.slot_fetched_reg | dut.slot_issued_reg | dut.slot_started_reg | dut.slot_done_reg)) == '0);
    assert (!rst_n || !(dut.fa_valid_reg && dut.fb_valid_reg && dut.fa_slot_reg == dut.fb_slot_reg));
    assert (!rst_n || (dut.slot_started_reg & ~dut.slot_issued_reg) == '0);
    assert (!rst_n || (dut.slot_issued_reg & ~dut.slot_fetched_reg) == '0);
    assert (!rst_n || (dut.slot_busy_reg & dut.slot_issued_reg & ~dut.slot_started_reg) == starting);
    assert (!rst_n || (starting & ~dut.slot_busy_reg) == '0);
    assert (!rst_n || (starting & (dut.slot_done_reg | dut.slot_desc_error_reg)) == '0);
    assert (!rst_n || !dut.sv_valid_reg || dut.slot_ring_reg[dut.sv_slot_reg] == dut.sv_ring_reg);
    assert (!rst_n || (dut.slot_busy_reg & dut.slot_desc_error_reg & (dut.slot_issued_reg | ~dut.slot_done_reg | ~dut.slot_fetched_reg)) == '0);
    assert (!rst_n || (dut.slot_busy_reg & dut.slot_done_reg & ~dut.slot_started_reg & ~dut.slot_desc_error_reg) == '0);
    assert (!rst_n || 4'(sts_inflight[4:0]) + 4'(sts_inflight[9:5]) == 4'($countones(dut.slot_busy_reg)));
  end

  // Check each ring
  for (genvar r = 0; r < RINGS; r++) begin : g_ring
    wire [IDX_W-1:0] size = cfg_size[r*IDX_W+:IDX_W];
    wire [IDX_W-1:0] comp = sts_comp[r*IDX_W+:IDX_W];
    wire [1:0] state = sts_state[r*2+:2];
    wire [4:0] inflight = sts_inflight[r*5+:5];
    wire fetch_hit = fetch_fire && fetch_ring == RING_W'(r);
    wire start_hit = start_fire && m_start_ring == RING_W'(r);
    wire done_hit = s_job_done_valid && slot_ring[s_job_done_slot] == RING_W'(r);
    wire record_hit = cpl_fire && m_cpl_ring == RING_W'(r);
    wire response_hit = s_cpl_done_valid && s_cpl_done_ring == RING_W'(r);

    logic [IDX_W-1:0] fetch_index;
    logic [IDX_W-1:0] record_index;
    logic [PENDING_W-1:0] pending;
    logic writing;
    logic [2:0] records;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        fetch_index  <= '0;
        record_index <= '0;
        pending      <= '0;
        writing      <= 1'b0;
        records      <= '0;
      end else begin
        if (fetch_hit && !record_hit) pending <= pending + 1'b1;
        if (!fetch_hit && record_hit) pending <= pending - 1'b1;
        if (record_hit) writing <= 1'b1;
        if (response_hit) writing <= 1'b0;
        if (record_hit && records != 3'd7) records <= records + 1'b1;
        if (ctl_idx_clear[r]) begin
          fetch_index  <= '0;
          record_index <= '0;
        end else begin
          if (fetch_hit) fetch_index <= advance(fetch_index, size);
          if (record_hit) record_index <= advance(record_index, size);
        end
      end
    end

    // Keep the ring configuration legal
    always_comb begin
      assume (size >= IDX_W'(2) && size <= IDX_W'(SIZE_MAX));
      assume (!rst_n || !response_hit || writing);
      assume (!rst_n || !ctl_idx_clear[r] || (state == 2'd0 && inflight == 5'd0));
    end

    always_comb begin
      // Fetch in ring order
      assert (!rst_n || !fetch_hit || m_fetch_addr[IDX_W+4:6] == fetch_index[IDX_W-2:0]);

      // Write records in ring order
      assert (!rst_n || !record_hit || m_cpl_data[`ISK_CPL_INDEX] == 16'(record_index));

      // Write one record per accepted descriptor
      assert (!rst_n || !record_hit || pending != '0);
      assert (!rst_n || !record_hit || !writing);
      assert (!rst_n || inflight != 5'd0 || (pending == '0 && !writing));

      // Advance COMP with each response
      assert (!rst_n || writing || comp == record_index);
    end

    // Hold the ring invariants that make the proof inductive
    wire in_fa = dut.fa_valid_reg && dut.slot_ring_reg[dut.fa_slot_reg] == RING_W'(r);
    wire in_fb = dut.fb_valid_reg && dut.slot_ring_reg[dut.fb_slot_reg] == RING_W'(r);
    wire in_ca = dut.ca_valid_reg && dut.ca_ring_reg == RING_W'(r);
    wire in_cb = dut.cb_valid_reg && dut.cb_ring_reg == RING_W'(r);
    wire [IDX_W-1:0] fetch_next = advance(fetch_index, size);
    wire [IDX_W-1:0] fetch_after = advance(fetch_next, size);
    wire [IDX_W-1:0] issue_expect = in_fa && in_fb ? fetch_after : in_fa || in_fb ? fetch_next : fetch_index;
    wire [IDX_W-1:0] fa_expect = in_fb ? fetch_next : fetch_index;
    wire [63:0] sq_base = cfg_sq_base[r*64+:64];
    wire [SLOT_W-1:0] head_slot = dut.head_slot[r];

    always_comb begin
      assert (!rst_n || state != 2'd3);
      assert (!rst_n || sts_fetch[r*IDX_W+:IDX_W] == issue_expect);
      assert (!rst_n || dut.issue_reg[r] == issue_expect);
      assert (!rst_n || fetch_index[IDX_W-2:0] < 12'(size));
      assert (!rst_n || record_index[IDX_W-2:0] < 12'(size));
      assert (!rst_n || !in_fb || dut.fb_addr_reg == sq_base + {fetch_index[IDX_W-2:0], 6'd0});
      assert (!rst_n || !in_fa || (dut.fa_base_reg == sq_base && dut.fa_index_reg == fa_expect[IDX_W-2:0]));
      assert (!rst_n || dut.cpl_busy_reg[r] == (writing || in_ca || in_cb));
      assert (!rst_n || 2'(writing) + 2'(in_ca) + 2'(in_cb) <= 2'd1);
      assert (!rst_n || !in_ca || (dut.ca_data_reg[`ISK_CPL_INDEX] == 16'(comp) && dut.ca_index_reg == comp[IDX_W-2:0]));
      assert (!rst_n || !in_cb || dut.cb_data_reg[`ISK_CPL_INDEX] == 16'(comp));
      assert (!rst_n || !writing || record_index == advance(comp, size));
      assert (!rst_n || inflight == 5'(pending) + 5'(in_fa) + 5'(in_fb) + 5'(writing));
      assert (!rst_n || !(in_ca || in_cb) || pending != '0);
      assert (!rst_n || !(writing || in_ca || in_cb) || (dut.slot_busy_reg[head_slot] &&
          dut.slot_fetched_reg[head_slot] && (dut.slot_done_reg[head_slot] ||
          (state == 2'd2 && !dut.slot_issued_reg[head_slot]))));
    end

    // Advance FETCH at a grant, and grant nothing in the cycle after a stop
    logic live_q;
    logic granted_q;
    logic stopped_q;
    logic cleared_q;
    logic [IDX_W-1:0] fetch_q;
    wire granted = dut.fetch_grant && dut.fetch_ring == RING_W'(r);
    wire [IDX_W-1:0] fetch_step = cleared_q ? '0 : granted_q ? advance(fetch_q, size) : fetch_q;

    always_ff @(posedge clk) begin
      live_q    <= rst_n;
      granted_q <= granted;
      stopped_q <= ctl_enable_clr[r] || ctl_abort[r];
      cleared_q <= ctl_idx_clear[r];
      fetch_q   <= sts_fetch[r*IDX_W+:IDX_W];
    end

    always_comb begin
      assert (!rst_n || !live_q || sts_fetch[r*IDX_W+:IDX_W] == fetch_step);
      assert (!rst_n || !live_q || !stopped_q || !granted);
      cover (rst_n && live_q && stopped_q && granted_q);
    end

    // Hold the order queue consistent with the slot flags
    wire [SLOT_W:0] head = dut.head_reg[r];
    wire [SLOT_W:0] queue_started = dut.start_reg[r] - head;
    wire [SLOT_W:0] queue_count = dut.tail_reg[r] - head;
    wire [SLOT_W-1:0] newest = SLOT_W'(dut.tail_reg[r]) - 1'b1;
    wire [SLOT_W-1:0] older = SLOT_W'(dut.tail_reg[r]) - 2'd2;

    always_comb begin
      assert (!rst_n || queue_started <= queue_count);
      assert (!rst_n || queue_count <= (SLOT_W + 1)'(SLOTS));
      assert (!rst_n || 5'(queue_count) == inflight);
      assert (!rst_n || !in_fa || dut.order_reg[{RING_W'(r), newest}] == dut.fa_slot_reg);
      assert (!rst_n || !in_fb || dut.order_reg[{RING_W'(r), in_fa ? older : newest}] == dut.fb_slot_reg);
    end

    for (genvar q = 0; q < SLOTS; q++) begin : g_entry
      wire [SLOT_W-1:0] position = SLOT_W'(q);
      wire [SLOT_W:0] offset = {1'b0, position - head[SLOT_W-1:0]};
      wire live = offset < queue_count;
      wire waiting_start = live && offset >= queue_started;
      wire [SLOT_W-1:0] slot = dut.order_reg[{RING_W'(r), position}];

      always_comb begin
        assert (!rst_n || !live || dut.slot_busy_reg[slot]);
        assert (!rst_n || !live || dut.slot_ring_reg[slot] == RING_W'(r));
        assert (!rst_n || !waiting_start || !dut.slot_issued_reg[slot]);
        assert (!rst_n || !live || waiting_start || dut.slot_issued_reg[slot] || dut.slot_desc_error_reg[slot]);
      end
    end

    // Reach every step of a job
    always_comb begin
      cover (rst_n && fetch_hit);
      cover (rst_n && start_hit);
      cover (rst_n && done_hit);
      cover (rst_n && record_hit);
      cover (rst_n && record_hit && records == 3'd2 && size == IDX_W'(2));
    end
  end

  // Mark the slots granted to long rings
  logic [SLOTS-1:0] slot_long;

  always_ff @(posedge clk) begin
    if (!rst_n) slot_long <= '0;
    else if (dut.fetch_grant) slot_long[dut.free_slot] <= ring_long[dut.fetch_ring];
  end

  wire [SLOTS-1:0] held_long = slot_long & dut.slot_busy_reg;

  always_comb begin
    // Count each held long slot once
    assert (!rst_n || 32'(long_used) == $countones(held_long));

    // Grant a long ring only below the limit
    assert (!rst_n || !dut.fetch_grant || !ring_long[dut.fetch_ring] || 32'(long_used) < 32'(long_limit));

    // Hold the long flags that make the proof inductive
    assert (!rst_n || held_long == (dut.slot_long_reg & dut.slot_busy_reg));
  end

  // Reach the limit with a short ring fetching past it
  always_comb begin
    cover (rst_n && long_limit == 4'd2 && 32'(long_used) == 32'd2 && dut.fetch_grant && !ring_long[dut.fetch_ring]);
  end

  // Give every busy slot exactly one queue entry
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_owner
    wire [RINGS*SLOTS-1:0] owner;

    for (genvar r = 0; r < RINGS; r++) begin : g_ring_owner
      for (genvar q = 0; q < SLOTS; q++) begin : g_entry_owner
        assign owner[r*SLOTS+q] = g_ring[r].g_entry[q].live && g_ring[r].g_entry[q].slot == SLOT_W'(slot);
      end
    end

    always_comb begin
      assert (!rst_n || $countones(owner) == 32'(dut.slot_busy_reg[slot]));
    end
  end

endmodule
