// Ring scheduler unit testbench
`timescale 1ns / 1ps
`include "isk_defs.vh"

module isk_ring_tb;

  localparam int RINGS = `ISK_RINGS;
  localparam int SLOTS = `ISK_SLOTS;
  localparam int RING_W = `ISK_RING_W;
  localparam int SLOT_W = `ISK_SLOT_W;
  localparam int IDX_W = `ISK_RING_IDX_W;
  localparam int MAX_READS = 8;

  localparam logic [1:0] ST_STOPPED = 2'd0;
  localparam logic [1:0] ST_RUNNING = 2'd1;
  localparam logic [1:0] ST_ABORTING = 2'd2;

  // One accepted descriptor as the model sees it
  class entry_t;
    int ring;
    int pos;
    int slot;
    logic [63:0] tag;
    logic [7:0] opcode;
    logic [3:0] ctx;
    logic [4:0] key;
    logic [7:0] flags;
    logic [7:0] cofactor;
    bit desc_error;
    bit desc_done;
    bit started;
    bit job_done;
    bit killed;
    logic [`ISK_STATUS_W-1:0] job_status;
    bit record_sent;
    bit retired;
    bit long_ring;
    bit xfer;
    bit xfer_write;
    logic [1:0] xfer_resp;
    logic [63:0] xfer_addr;
  endclass

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // Configuration driven by the testbench
  logic [63:0] sq_base[RINGS];
  logic [63:0] cq_base[RINGS];
  logic [IDX_W-1:0] size[RINGS];
  logic [IDX_W-1:0] prod[RINGS];
  logic [RINGS-1:0] level;
  logic [3:0] weight_m1[RINGS];
  logic [3:0] limit_m1[RINGS];
  logic [RINGS-1:0] enable_set;
  logic [RINGS-1:0] enable_clr;
  logic [RINGS-1:0] abort;
  logic [RINGS-1:0] idx_clear;
  logic [RINGS-1:0] ring_long;
  logic [3:0] long_limit;

  wire [RINGS*64-1:0] cfg_sq_base;
  wire [RINGS*64-1:0] cfg_cq_base;
  wire [RINGS*IDX_W-1:0] cfg_size;
  wire [RINGS*IDX_W-1:0] cfg_prod;
  wire [RINGS*4-1:0] cfg_weight;
  wire [RINGS*4-1:0] cfg_limit;

  for (genvar g = 0; g < RINGS; g++) begin : g_cfg
    assign cfg_sq_base[g*64+:64] = sq_base[g];
    assign cfg_cq_base[g*64+:64] = cq_base[g];
    assign cfg_size[g*IDX_W+:IDX_W] = size[g];
    assign cfg_prod[g*IDX_W+:IDX_W] = prod[g];
    assign cfg_weight[g*4+:4] = weight_m1[g];
    assign cfg_limit[g*4+:4] = limit_m1[g];
  end

  wire [RINGS*IDX_W-1:0] sts_fetch;
  wire [RINGS*IDX_W-1:0] sts_comp;
  wire [RINGS*2-1:0] sts_state;
  wire [RINGS*5-1:0] sts_inflight;
  wire [RINGS-1:0] evt_cpl;
  wire [RINGS-1:0] evt_cpl_error;
  wire [SLOT_W:0] long_used;

  wire m_fetch_valid;
  logic m_fetch_ready;
  wire [SLOT_W-1:0] m_fetch_slot;
  wire [63:0] m_fetch_addr;
  logic s_desc_wr_valid;
  logic [SLOT_W-1:0] s_desc_wr_slot;
  logic [1:0] s_desc_wr_beat;
  logic [127:0] s_desc_wr_data;
  logic s_desc_done_valid;
  logic [SLOT_W-1:0] s_desc_done_slot;
  logic s_desc_done_error;
  logic [SLOT_W-1:0] s_desc_rd_slot;
  wire [511:0] s_desc_rd_data;

  wire m_start_valid;
  logic m_start_ready;
  wire [SLOT_W-1:0] m_start_slot;
  wire [RING_W-1:0] m_start_ring;
  wire [7:0] m_start_opcode;
  wire [3:0] m_start_ctx;
  wire [4:0] m_start_key;
  wire [7:0] m_start_flags;
  wire [7:0] m_start_cofactor;
  logic s_job_done_valid;
  logic [SLOT_W-1:0] s_job_done_slot;
  logic [`ISK_STATUS_W-1:0] s_job_done_status;
  wire m_kill_valid;
  wire [SLOTS-1:0] m_kill_mask;

  wire m_cpl_valid;
  logic m_cpl_ready;
  wire [RING_W-1:0] m_cpl_ring;
  wire [63:0] m_cpl_addr;
  wire [127:0] m_cpl_data;
  logic s_cpl_done_valid;
  logic [RING_W-1:0] s_cpl_done_ring;
  logic s_cpl_done_error;
  logic [1:0] s_cpl_done_resp;
  logic [63:0] s_cpl_done_addr;
  logic s_rd_err_valid;
  logic [SLOT_W-1:0] s_rd_err_slot;
  logic [1:0] s_rd_err_resp;
  logic [63:0] s_rd_err_addr;
  logic s_wr_err_valid;
  logic [SLOT_W-1:0] s_wr_err_slot;
  logic [1:0] s_wr_err_resp;
  logic [63:0] s_wr_err_addr;
  wire evt_err_valid;
  wire [31:0] evt_err_info;
  wire [63:0] evt_err_addr;

  isk_ring dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_sq_base      (cfg_sq_base),
      .cfg_cq_base      (cfg_cq_base),
      .cfg_size         (cfg_size),
      .cfg_prod         (cfg_prod),
      .cfg_level        (level),
      .cfg_weight       (cfg_weight),
      .cfg_limit        (cfg_limit),
      .ctl_enable_set   (enable_set),
      .ctl_enable_clr   (enable_clr),
      .ctl_abort        (abort),
      .ctl_idx_clear    (idx_clear),
      .ring_long        (ring_long),
      .long_limit       (long_limit),
      .sts_fetch        (sts_fetch),
      .sts_comp         (sts_comp),
      .sts_state        (sts_state),
      .sts_inflight     (sts_inflight),
      .evt_cpl          (evt_cpl),
      .evt_cpl_error    (evt_cpl_error),
      .long_used        (long_used),
      .evt_err_valid    (evt_err_valid),
      .evt_err_info     (evt_err_info),
      .evt_err_addr     (evt_err_addr),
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
      .s_cpl_done_resp  (s_cpl_done_resp),
      .s_cpl_done_addr  (s_cpl_done_addr),
      .s_rd_err_valid   (s_rd_err_valid),
      .s_rd_err_slot    (s_rd_err_slot),
      .s_rd_err_resp    (s_rd_err_resp),
      .s_rd_err_addr    (s_rd_err_addr),
      .s_wr_err_valid   (s_wr_err_valid),
      .s_wr_err_slot    (s_wr_err_slot),
      .s_wr_err_resp    (s_wr_err_resp),
      .s_wr_err_addr    (s_wr_err_addr)
  );

  // Results
  int passed = 0;
  int failed = 0;
  int errors = 0;

  function automatic void fail(string text);
    errors++;
    if (errors <= 20) $display("%0t ERROR: %s", $time, text);
  endfunction

  task automatic check(string name, bit ok);
    if (ok) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s", name);
    end
  endtask

  // Model state
  entry_t entries[RINGS][$];
  entry_t slot_entry[SLOTS];
  logic [63:0] host_tag[RINGS][4096];
  logic [7:0] host_opcode[RINGS][4096];
  logic [3:0] host_ctx[RINGS][4096];
  logic [4:0] host_key[RINGS][4096];
  logic [7:0] host_flags[RINGS][4096];
  logic [7:0] host_cofactor[RINGS][4096];
  int submitted[RINGS];
  int budget[RINGS];
  int fetch_pos[RINGS];
  int record_pos[RINGS];
  int retire_pos[RINGS];
  int start_pos[RINGS];
  int load_pos[RINGS];
  bit aborting[RINGS];
  int fetch_count[RINGS];
  int max_outstanding[RINGS];
  int record_errors;
  int desc_errors;
  int aborted_records;
  int modulus_records;
  int kills;

  // Knobs
  int desc_error_pct = 5;
  int cpl_error_pct = 5;
  int load_pct = 10;
  int job_min = 1;
  int job_max = 40;
  int slow_read_pct = 0;
  int fetch_ready_pct = 70;
  int start_ready_pct = 70;
  int cpl_ready_pct = 70;
  int cpl_latency_max = 12;
  bit submit_on = 1'b1;
  bit long_slow = 1'b0;
  int long_job_min = 300;
  int long_job_max = 600;
  logic [`ISK_STATUS_W-1:0] job_statuses[14] = '{
      `ISK_ST_SIG_INVALID,
      `ISK_ST_RANGE,
      `ISK_ST_NOT_ON_CURVE,
      `ISK_ST_NOT_SQUARE,
      `ISK_ST_INFINITY,
      `ISK_ST_CTX_INVALID,
      `ISK_ST_CTX_BUSY,
      `ISK_ST_CTX_PARAM,
      `ISK_ST_KEY_EMPTY,
      `ISK_ST_BAD_OPCODE,
      `ISK_ST_BUS_ERROR,
      `ISK_ST_KEY_INVALID,
      `ISK_ST_SUBGROUP,
      `ISK_ST_MODULUS
  };

  function automatic int pct(int p);
    return (($urandom % 100) < p) ? 1 : 0;
  endfunction

  function automatic int range(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic logic [IDX_W-1:0] pos_index(int ring, int pos);
    int sz = int'(size[ring]);
    logic [IDX_W-1:0] value;
    value[IDX_W-2:0] = (IDX_W - 1)'(pos % sz);
    value[IDX_W-1]   = ((pos / sz) % 2) == 1;
    return value;
  endfunction

  function automatic logic [511:0] host_desc(int ring, int index);
    logic [511:0] d = '0;
    d[`ISK_DESC_OPCODE] = host_opcode[ring][index];
    d[`ISK_DESC_CTX] = host_ctx[ring][index];
    d[`ISK_DESC_KEY] = host_key[ring][index];
    d[`ISK_DESC_FLAGS] = host_flags[ring][index];
    d[`ISK_DESC_COFACTOR] = host_cofactor[ring][index];
    d[`ISK_DESC_TAG] = host_tag[ring][index];
    d[`ISK_DESC_RESULT] = {host_tag[ring][index][31:0], 32'h5a5a_0000 | index};
    return d;
  endfunction

  function automatic int state_of(int ring);
    return int'(sts_state[ring*2+:2]);
  endfunction

  // Submit descriptors as software would
  task automatic submit_step();
    for (int r = 0; r < RINGS; r++) begin
      int limit_space = int'(size[r]) - (submitted[r] - retire_pos[r]);
      if (submit_on && budget[r] > 0 && limit_space > 0 && !aborting[r] && pct(30)) begin
        int count = range(1, limit_space < 4 ? limit_space : 4);
        if (count > budget[r]) count = budget[r];
        for (int n = 0; n < count; n++) begin
          int index = submitted[r] % int'(size[r]);
          host_tag[r][index] = {8'(r), 24'(submitted[r]), $urandom};
          host_opcode[r][index] = pct(load_pct) ? `ISK_OPC_CTX_LOAD : 8'(range(2, 4));
          host_ctx[r][index] = 4'($urandom);
          host_key[r][index] = 5'($urandom);
          host_flags[r][index] = 8'($urandom);
          host_cofactor[r][index] = 8'($urandom);
          submitted[r]++;
          budget[r]--;
        end
        prod[r] <= pos_index(r, submitted[r]);
      end
    end
  endtask

  // DMA fetch model
  typedef struct {
    int slot;
    int wait_cycles;
    int beat;
    bit error;
  } read_t;
  read_t reads[$];
  logic [511:0] read_data[SLOTS];

  task automatic fetch_step();
    // Accept a fetch
    if (m_fetch_valid && m_fetch_ready) begin
      entry_t e = new();
      int ring = int'(m_fetch_addr[35:32]) - 1;
      int index = int'(m_fetch_addr[31:6]);
      int outstanding;
      read_t rd;
      if (ring < 0 || ring >= RINGS) begin
        fail($sformatf("fetch address %h names no ring", m_fetch_addr));
      end else begin
        if (m_fetch_addr[5:0] != 0 || m_fetch_addr[63:36] != 0) fail("fetch address misaligned");
        if (fetch_pos[ring] >= submitted[ring]) begin
          fail($sformatf("ring %0d fetched beyond PROD", ring));
        end
        if (int'(pos_index(ring, fetch_pos[ring]) & 13'hFFF) != index) begin
          fail($sformatf(
               "ring %0d fetched index %0d, expected position %0d", ring, index, fetch_pos[ring]));
        end
        if (slot_entry[m_fetch_slot] != null) begin
          fail($sformatf("slot %0d fetched while in use", m_fetch_slot));
        end
        e.ring = ring;
        e.pos = fetch_pos[ring];
        e.slot = int'(m_fetch_slot);
        e.tag = host_tag[ring][index];
        e.opcode = host_opcode[ring][index];
        e.ctx = host_ctx[ring][index];
        e.key = host_key[ring][index];
        e.flags = host_flags[ring][index];
        e.cofactor = host_cofactor[ring][index];
        e.desc_error = pct(desc_error_pct);
        if (grant_long[ring].size() == 0) begin
          fail($sformatf("ring %0d fetched with no grant seen", ring));
        end else begin
          e.long_ring = grant_long[ring].pop_front();
        end
        entries[ring].push_back(e);
        slot_entry[m_fetch_slot] = e;
        fetch_pos[ring]++;
        fetch_count[ring]++;
        outstanding = fetch_pos[ring] - retire_pos[ring];
        if (outstanding > max_outstanding[ring]) max_outstanding[ring] = outstanding;
        if (outstanding > int'(limit_m1[ring]) + 1) begin
          fail($sformatf("ring %0d has %0d accepted over its limit", ring, outstanding));
        end
        rd.slot = e.slot;
        rd.wait_cycles = pct(slow_read_pct) ? range(150, 300) : range(2, 20);
        rd.beat = 0;
        rd.error = e.desc_error;
        read_data[e.slot] = e.desc_error ? {16{$urandom}} : host_desc(ring, index);
        reads.push_back(rd);
      end
    end

    // Age the reads and return one beat
    s_desc_wr_valid   <= 1'b0;
    s_desc_done_valid <= 1'b0;
    foreach (reads[i]) if (reads[i].wait_cycles > 0) reads[i].wait_cycles--;
    for (int i = 0; i < reads.size(); i++) begin
      if (reads[i].wait_cycles == 0 && pct(80)) begin
        if (reads[i].beat < 4) begin
          s_desc_wr_valid <= 1'b1;
          s_desc_wr_slot  <= SLOT_W'(reads[i].slot);
          s_desc_wr_beat  <= 2'(reads[i].beat);
          s_desc_wr_data  <= read_data[reads[i].slot][reads[i].beat*128+:128];
          reads[i].beat++;
        end else begin
          s_desc_done_valid <= 1'b1;
          s_desc_done_slot  <= SLOT_W'(reads[i].slot);
          s_desc_done_error <= reads[i].error;
          slot_entry[reads[i].slot].desc_done = 1'b1;
          if (reads[i].error) desc_errors++;
          reads.delete(i);
        end
        break;
      end
    end
    m_fetch_ready <= (reads.size() < MAX_READS - 1) && pct(fetch_ready_pct);
  endtask

  // Sequencer model
  int job_left[SLOTS];
  bit job_running[SLOTS];
  bit rd_check;
  int rd_slot;
  bit rd_check_late;
  int rd_slot_late;

  task automatic seq_step();
    // Check the descriptor read port two cycles after the slot was driven
    if (rd_check_late) begin
      if (slot_entry[rd_slot_late] == null || s_desc_rd_data != read_data[rd_slot_late]) begin
        fail($sformatf("descriptor read of slot %0d returned wrong data", rd_slot_late));
      end
    end
    rd_check_late = rd_check;
    rd_slot_late = rd_slot;
    rd_check = 1'b0;

    // Accept a start
    if (m_start_valid && m_start_ready) begin
      entry_t e = slot_entry[m_start_slot];
      if (e == null || !e.desc_done || e.desc_error || e.started) begin
        fail($sformatf("slot %0d started without a good descriptor", m_start_slot));
      end else begin
        int r = e.ring;
        if (int'(m_start_ring) != r) fail("start names the wrong ring");
        if (m_start_opcode != e.opcode || m_start_ctx != e.ctx || m_start_key != e.key ||
            m_start_flags != e.flags || m_start_cofactor != e.cofactor) begin
          fail($sformatf("start fields of slot %0d differ from the descriptor", m_start_slot));
        end
        for (int p = start_pos[r]; p < e.pos; p++) begin
          if (!entries[r][p].desc_error && !entries[r][p].retired) begin
            fail($sformatf("ring %0d started position %0d ahead of %0d", r, e.pos, p));
          end
        end
        if (e.pos < start_pos[r]) fail($sformatf("ring %0d started out of order", r));
        if (load_pos[r] >= 0) begin
          fail($sformatf("ring %0d started %0d while a CTX_LOAD runs", r, e.pos));
        end
        if (e.opcode == `ISK_OPC_CTX_LOAD) begin
          if (retire_pos[r] != e.pos) begin
            fail($sformatf("ring %0d CTX_LOAD %0d started before older records", r, e.pos));
          end
          load_pos[r] = e.pos;
        end
        start_pos[r] = e.pos + 1;
        e.started = 1'b1;
        job_running[e.slot] = 1'b1;
        job_left[e.slot] = (long_slow && e.long_ring) ? range(long_job_min, long_job_max) :
            range(job_min, job_max);
        rd_check = 1'b1;
        rd_slot = e.slot;
      end
    end
    s_desc_rd_slot <= SLOT_W'(rd_slot);

    // Honor kills
    if (m_kill_valid) begin
      for (int s = 0; s < SLOTS; s++) begin
        if (m_kill_mask[s]) begin
          if (slot_entry[s] == null || !slot_entry[s].started) begin
            fail($sformatf("kill names slot %0d with no started job", s));
          end else if (job_running[s]) begin
            slot_entry[s].killed = 1'b1;
            if (job_left[s] > 3) job_left[s] = range(0, 3);
            kills++;
          end
        end
      end
    end

    // Finish one job
    s_job_done_valid <= 1'b0;
    for (int s = 0; s < SLOTS; s++) if (job_running[s] && job_left[s] > 0) job_left[s]--;
    for (int s = 0; s < SLOTS; s++) begin
      if (job_running[s] && job_left[s] == 0) begin
        entry_t e = slot_entry[s];
        logic [`ISK_STATUS_W-1:0] status;
        if (e.killed) status = `ISK_ST_ABORTED;
        else if (pct(80)) status = `ISK_ST_OK;
        else status = job_statuses[$urandom%$size(job_statuses)];
        e.job_done = 1'b1;
        e.job_status = status;
        job_running[s] = 1'b0;
        s_job_done_valid  <= 1'b1;
        s_job_done_slot   <= SLOT_W'(s);
        s_job_done_status <= status;
        break;
      end
    end
    m_start_ready <= pct(start_ready_pct);
  endtask

  // Completion write model
  typedef struct {
    int ring;
    int wait_cycles;
    bit error;
  } write_t;
  write_t writes[$];
  bit record_outstanding[RINGS];
  logic [`ISK_STATUS_W-1:0] record_status[RINGS];
  logic [63:0] record_addr[RINGS];
  bit err_check;
  bit err_expect;
  logic [31:0] err_expect_info;
  logic [63:0] err_expect_addr;
  int err_records;
  int xfer_reports;
  int xfer_error_pct = 3;

  // Report failing transfers of jobs whose record is not yet written; the first one counts
  task automatic xfer_step();
    int picked[2] = '{-1, -1};
    s_rd_err_valid <= 1'b0;
    s_wr_err_valid <= 1'b0;
    for (int port = 0; port < 2; port++) begin
      int s = $urandom % SLOTS;
      entry_t e = slot_entry[s];
      logic [1:0] resp = pct(50) ? 2'b10 : 2'b11;
      logic [63:0] addr = {$urandom, $urandom};
      if (e == null || e.record_sent || !pct(xfer_error_pct)) continue;
      picked[port] = s;
      if (port == 0) begin
        s_rd_err_valid <= 1'b1;
        s_rd_err_slot  <= SLOT_W'(s);
        s_rd_err_resp  <= resp;
        s_rd_err_addr  <= addr;
      end else begin
        s_wr_err_valid <= 1'b1;
        s_wr_err_slot  <= SLOT_W'(s);
        s_wr_err_resp  <= resp;
        s_wr_err_addr  <= addr;
      end
      xfer_reports++;
      if (!e.xfer && !(port == 1 && picked[0] == s)) begin
        e.xfer = 1'b1;
        e.xfer_write = port == 1;
        e.xfer_resp = resp;
        e.xfer_addr = addr;
      end
    end
  endtask
  int evt_ring;
  bit evt_error;
  bit evt_check;
  bit driven_done;
  int driven_ring;
  bit driven_error;
  logic [1:0] driven_resp;

  task automatic cpl_step();
    // Check the completion events
    if (evt_check) begin
      if (evt_cpl != (evt_error ? '0 : RINGS'(1) << evt_ring) ||
          evt_cpl_error != (evt_error ? RINGS'(1) << evt_ring : '0)) begin
        fail($sformatf("ring %0d completion event wrong", evt_ring));
      end
    end else if (evt_cpl != 0 || evt_cpl_error != 0) begin
      fail("completion event without a response");
    end
    evt_check = 1'b0;

    // Check the error record of the last retired completion
    if (err_check) begin
      if (evt_err_valid != err_expect) begin
        fail($sformatf("error record push %0b, expected %0b", evt_err_valid, err_expect));
      end else if (err_expect && (evt_err_info != err_expect_info ||
                                  evt_err_addr != err_expect_addr)) begin
        fail($sformatf(
             "error record %h at %h, expected %h at %h",
             evt_err_info,
             evt_err_addr,
             err_expect_info,
             err_expect_addr
             ));
      end
      if (err_expect) err_records++;
    end else if (evt_err_valid) begin
      fail("error record without a response");
    end
    err_check = 1'b0;

    // Check a record
    if (m_cpl_valid && m_cpl_ready) begin
      int r = int'(m_cpl_ring);
      if (record_pos[r] >= entries[r].size()) begin
        fail($sformatf("ring %0d wrote a record for no accepted descriptor", r));
      end else begin
        entry_t e = entries[r][record_pos[r]];
        logic [IDX_W-1:0] index = pos_index(r, e.pos);
        logic [`ISK_STATUS_W-1:0] status = m_cpl_data[`ISK_CPL_STATUS];
        if (record_outstanding[r]) fail($sformatf("ring %0d has two records in flight", r));
        if (m_cpl_addr != cq_base[r] + 64'(index[IDX_W-2:0]) * 16) begin
          fail($sformatf("ring %0d record address %h", r, m_cpl_addr));
        end
        if (m_cpl_data[`ISK_CPL_INDEX] != 16'(index)) begin
          fail($sformatf(
               "ring %0d record index %h, expected %h", r, m_cpl_data[`ISK_CPL_INDEX], index));
        end
        if (m_cpl_data[127:96] != 0 || m_cpl_data[71:64+`ISK_STATUS_W] != 0) begin
          fail("record reserved bits set");
        end
        if (!e.desc_done) fail($sformatf("ring %0d record before the descriptor read ended", r));
        if (e.started && !e.job_done) fail($sformatf("ring %0d record before its job ended", r));
        if (e.desc_error) begin
          if (m_cpl_data[`ISK_CPL_TAG] != 0 || m_cpl_data[`ISK_CPL_OPCODE] != 0) begin
            fail("descriptor error record carries a tag or opcode");
          end
          if (status != `ISK_ST_DESC_ERROR && !(aborting[r] && status == `ISK_ST_ABORTED)) begin
            fail($sformatf("ring %0d descriptor error record has status %0d", r, status));
          end
        end else begin
          if (m_cpl_data[`ISK_CPL_TAG] != e.tag || m_cpl_data[`ISK_CPL_OPCODE] != e.opcode) begin
            fail($sformatf("ring %0d record tag or opcode wrong at position %0d", r, e.pos));
          end
          if (!e.started && !(aborting[r] && status == `ISK_ST_ABORTED)) begin
            fail($sformatf("ring %0d completed position %0d without starting", r, e.pos));
          end
          if (e.started && status != e.job_status && !(aborting[r] && status == `ISK_ST_ABORTED))
          begin
            fail($sformatf("ring %0d record status %0d, job gave %0d", r, status, e.job_status));
          end
        end
        if (status == `ISK_ST_ABORTED) aborted_records++;
        if (status == `ISK_ST_MODULUS) modulus_records++;
        e.record_sent = 1'b1;
        record_pos[r]++;
        record_outstanding[r] = 1'b1;
        record_status[r] = status;
        record_addr[r] = m_cpl_addr;
        writes.push_back('{ring: r, wait_cycles: range(1, cpl_latency_max),
                         error: pct(cpl_error_pct)});
      end
    end

    // Retire the response the design samples now
    if (driven_done) begin
      int r = driven_ring;
      entry_t e = entries[r][retire_pos[r]];
      if (driven_error) record_errors++;
      e.retired = 1'b1;
      slot_entry[e.slot] = null;
      retire_pos[r]++;
      if (load_pos[r] == e.pos) load_pos[r] = -1;
      record_outstanding[r] = 1'b0;
      evt_check = 1'b1;
      evt_ring = r;
      evt_error = driven_error;

      // Expect a record for an error status or a failed write, naming the failed write first
      err_check = 1'b1;
      err_expect = driven_error || record_status[r] == `ISK_ST_RANGE ||
          record_status[r] == `ISK_ST_DESC_ERROR || record_status[r] == `ISK_ST_BUS_ERROR;
      err_expect_info = 32'(pos_index(r, e.pos)) | (32'(r) << 16) |
          (32'(record_status[r][3:0]) << 20) | (32'(record_status[r][4]) << 29);
      err_expect_addr = '0;
      if (driven_error) begin
        err_expect_info |= (32'(driven_resp) << 24) | (32'h7 << 26);
        err_expect_addr = record_addr[r];
      end else if (e.xfer && record_status[r] != `ISK_ST_RANGE) begin
        err_expect_info |= (32'(e.xfer_resp) << 24) | (32'(e.xfer_write) << 26) | (32'h1 << 28);
        err_expect_addr = e.xfer_addr;
      end
    end
    driven_done = 1'b0;

    // Return one response
    s_cpl_done_valid <= 1'b0;
    foreach (writes[i]) if (writes[i].wait_cycles > 0) writes[i].wait_cycles--;
    for (int i = 0; i < writes.size(); i++) begin
      if (writes[i].wait_cycles == 0) begin
        s_cpl_done_valid <= 1'b1;
        s_cpl_done_ring  <= RING_W'(writes[i].ring);
        s_cpl_done_error <= writes[i].error;
        driven_resp = writes[i].error ? (pct(50) ? 2'b10 : 2'b11) : 2'b00;
        s_cpl_done_resp <= driven_resp;
        s_cpl_done_addr <= record_addr[writes[i].ring];
        driven_done  = 1'b1;
        driven_ring  = writes[i].ring;
        driven_error = writes[i].error;
        writes.delete(i);
        break;
      end
    end
    m_cpl_ready <= pct(cpl_ready_pct);
  endtask

  // Check the status outputs against the model
  task automatic status_step();
    for (int r = 0; r < RINGS; r++) begin
      if (sts_comp[r*IDX_W+:IDX_W] != pos_index(r, retire_pos[r]) && !idx_clear[r]) begin
        fail($sformatf(
             "ring %0d COMP %h, model %h", r, sts_comp[r*IDX_W+:IDX_W], pos_index(r, retire_pos[r])
             ));
      end
      if (sts_fetch[r*IDX_W+:IDX_W] != pos_index(r, accept_pos[r]) && !idx_clear[r]) begin
        fail($sformatf(
             "ring %0d FETCH %h, %0d descriptors granted",
             r,
             sts_fetch[r*IDX_W+:IDX_W],
             accept_pos[r]
             ));
      end
      if (fetch_pos[r] > accept_pos[r]) begin
        fail($sformatf("ring %0d fetched position %0d before its grant", r, fetch_pos[r] - 1));
      end
      if (int'(sts_inflight[r*5+:5]) < fetch_pos[r] - retire_pos[r]) begin
        fail($sformatf("ring %0d in-flight count below the model", r));
      end
      if (aborting[r] && state_of(r) == ST_STOPPED) begin
        if (retire_pos[r] != fetch_pos[r]) fail($sformatf("ring %0d stopped with work left", r));
        aborting[r] = 1'b0;
      end
    end
  endtask

  // Long-slot model: a ring's in-flight count rises in the cycle after its grant
  bit grant_long[RINGS][$];
  bit held_long[RINGS][$];
  int model_long_used;
  bit long_snap_valid;
  logic [RINGS-1:0] snap_long;
  logic [3:0] snap_limit;
  logic [SLOT_W:0] snap_used;
  logic [RINGS*5-1:0] snap_inflight;
  bit snap_done_valid;
  int snap_done_ring;
  int max_long_used;
  int long_grants;
  int short_grants_at_limit;
  int long_wait_cycles;
  int over_limit_cycles;

  function automatic bit long_waiting();
    for (int r = 0; r < RINGS; r++) begin
      if (ring_long[r] && state_of(r) == ST_RUNNING && fetch_pos[r] < submitted[r]) return 1;
    end
    return 0;
  endfunction

  task automatic long_step();
    if (long_snap_valid) begin
      int grants = 0;

      // Take the grant of the last cycle with the LONG bit of that cycle
      for (int r = 0; r < RINGS; r++) begin
        int delta = int'(sts_inflight[r*5+:5]) - int'(snap_inflight[r*5+:5]) +
            int'(snap_done_valid && snap_done_ring == r);
        if (delta == 1) begin
          grants++;
          accept_pos[r]++;
          if (!grant_allowed[r][(cycle_now-2)%4]) begin
            fail($sformatf("ring %0d granted in the cycle after a stop acted", r));
          end
          grant_long[r].push_back(snap_long[r]);
          held_long[r].push_back(snap_long[r]);
          if (snap_long[r]) begin
            long_grants++;
            model_long_used++;
            if (int'(snap_used) >= int'(snap_limit)) begin
              fail($sformatf(
                   "long ring %0d granted with LONG_USED %0d at LONG_LIMIT %0d",
                   r,
                   snap_used,
                   snap_limit
                   ));
            end
          end else if (int'(snap_used) >= int'(snap_limit)) begin
            short_grants_at_limit++;
          end
        end else if (delta != 0) begin
          fail($sformatf("ring %0d in-flight count moved by %0d", r, delta));
        end
      end
      if (grants > 1) fail($sformatf("%0d grants in one cycle", grants));

      // Free the slot whose record response the last edge took
      if (snap_done_valid) begin
        if (held_long[snap_done_ring].size() == 0) begin
          fail($sformatf("ring %0d freed a slot it does not hold", snap_done_ring));
        end else if (held_long[snap_done_ring].pop_front()) begin
          model_long_used--;
        end
      end

      if (int'(long_used) != model_long_used) begin
        fail($sformatf("LONG_USED %0d, model %0d", long_used, model_long_used));
      end
      if (model_long_used > max_long_used) max_long_used = model_long_used;
      if (int'(long_used) > int'(long_limit)) over_limit_cycles++;
      if (int'(long_used) >= int'(long_limit) && long_waiting()) long_wait_cycles++;
    end

    // Keep this cycle's inputs for the next step
    snap_long = ring_long;
    snap_limit = long_limit;
    snap_used = long_used;
    snap_inflight = sts_inflight;
    snap_done_valid = s_cpl_done_valid;
    snap_done_ring = int'(s_cpl_done_ring);
    long_snap_valid = 1'b1;
  endtask

  // Stop model: a command acts at the edge that ends its cycle, and a FETCH read taken at the
  // edge of a stop write sees at most two more descriptors accepted
  int accept_pos[RINGS];
  int accept_prev[RINGS];
  int cycle_now;
  bit ring_on[RINGS];
  bit grant_allowed[RINGS][4];
  bit stop_pending[RINGS];
  int stop_accept[RINGS];
  int stops;
  int max_after_stop;

  task automatic stop_step();
    for (int r = 0; r < RINGS; r++) begin
      if (abort[r] || enable_clr[r]) begin
        if (ring_on[r]) begin
          stop_pending[r] = 1'b1;
          stop_accept[r]  = accept_prev[r];
          stops++;
        end
        ring_on[r] = 1'b0;
      end else if (enable_set[r]) begin
        ring_on[r] = 1'b1;
        stop_pending[r] = 1'b0;
      end
      grant_allowed[r][cycle_now%4] = ring_on[r];
      if (stop_pending[r]) begin
        int after = accept_pos[r] - stop_accept[r];
        if (after > 2) fail($sformatf("ring %0d accepted %0d descriptors after a stop", r, after));
        if (after > max_after_stop) max_after_stop = after;
      end
      accept_prev[r] = accept_pos[r];
    end
  endtask

  // Run the models every cycle
  bit models_on = 1'b0;
  always @(posedge clk) begin
    if (models_on) begin
      cycle_now++;
      long_step();
      stop_step();
      submit_step();
      status_step();
      cpl_step();
      xfer_step();
      seq_step();
      fetch_step();
    end
  end

  // Reset everything
  task automatic reset_all();
    models_on = 1'b0;
    rst_n <= 1'b0;
    enable_set <= '0;
    enable_clr <= '0;
    abort <= '0;
    idx_clear <= '0;
    m_fetch_ready <= 1'b0;
    m_start_ready <= 1'b0;
    m_cpl_ready <= 1'b0;
    s_desc_wr_valid <= 1'b0;
    s_desc_done_valid <= 1'b0;
    s_job_done_valid <= 1'b0;
    s_cpl_done_valid <= 1'b0;
    s_desc_rd_slot <= '0;
    s_desc_wr_slot <= '0;
    s_desc_wr_beat <= '0;
    s_desc_wr_data <= '0;
    s_desc_done_slot <= '0;
    s_desc_done_error <= 1'b0;
    s_job_done_slot <= '0;
    s_job_done_status <= '0;
    s_cpl_done_ring <= '0;
    s_cpl_done_error <= 1'b0;
    s_cpl_done_resp <= 2'b00;
    s_cpl_done_addr <= '0;
    s_rd_err_valid <= 1'b0;
    s_rd_err_slot <= '0;
    s_rd_err_resp <= 2'b00;
    s_rd_err_addr <= '0;
    s_wr_err_valid <= 1'b0;
    s_wr_err_slot <= '0;
    s_wr_err_resp <= 2'b00;
    s_wr_err_addr <= '0;
    level <= '0;
    ring_long <= '0;
    long_limit <= 4'd4;
    long_snap_valid = 1'b0;
    model_long_used = 0;
    for (int r = 0; r < RINGS; r++) begin
      grant_long[r].delete();
      held_long[r].delete();
      sq_base[r] <= 64'(r + 1) << 32;
      cq_base[r] <= (64'(r + 1) << 32) | 64'h8000_0000;
      size[r] <= 13'd16;
      prod[r] <= '0;
      weight_m1[r] <= '0;
      limit_m1[r] <= 4'd15;
      entries[r].delete();
      submitted[r] = 0;
      budget[r] = 0;
      fetch_pos[r] = 0;
      accept_pos[r] = 0;
      accept_prev[r] = 0;
      ring_on[r] = 1'b0;
      stop_pending[r] = 1'b0;
      grant_allowed[r] = '{default: 1'b0};
      record_pos[r] = 0;
      retire_pos[r] = 0;
      start_pos[r] = 0;
      load_pos[r] = -1;
      aborting[r] = 1'b0;
      fetch_count[r] = 0;
      max_outstanding[r] = 0;
      record_outstanding[r] = 1'b0;
    end
    for (int s = 0; s < SLOTS; s++) begin
      slot_entry[s]  = null;
      job_running[s] = 1'b0;
    end
    reads.delete();
    writes.delete();
    rd_check = 1'b0;
    rd_slot = 0;
    rd_check_late = 1'b0;
    rd_slot_late = 0;
    driven_done = 1'b0;
    evt_check = 1'b0;
    err_check = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    models_on = 1'b1;
  endtask

  // Pulse control bits for one cycle
  task automatic pulse_enable(logic [RINGS-1:0] mask);
    enable_set <= mask;
    @(posedge clk);
    enable_set <= '0;
  endtask

  task automatic pulse_abort(logic [RINGS-1:0] mask);
    for (int r = 0; r < RINGS; r++) begin
      if (mask[r]) aborting[r] = 1'b1;
    end
    abort <= mask;
    @(posedge clk);
    abort <= '0;
  endtask

  task automatic pulse_clear(logic [RINGS-1:0] mask);
    enable_clr <= mask;
    @(posedge clk);
    enable_clr <= '0;
  endtask

  // Resize an idle, stopped ring and clear its indices
  task automatic resize(int r, int entries_count);
    size[r] <= 13'(entries_count);
    prod[r] <= '0;
    idx_clear[r] <= 1'b1;
    @(posedge clk);
    idx_clear[r] <= 1'b0;
    entries[r].delete();
    submitted[r] = 0;
    fetch_pos[r] = 0;
    accept_pos[r] = 0;
    accept_prev[r] = 0;
    record_pos[r] = 0;
    retire_pos[r] = 0;
    start_pos[r] = 0;
    load_pos[r] = -1;
    @(posedge clk);
  endtask

  // Wait for every accepted descriptor to retire
  task automatic drain(int max_cycles, output bit ok);
    int cycles = 0;
    ok = 1'b0;
    while (cycles < max_cycles) begin
      bit idle = 1'b1;
      @(posedge clk);
      cycles++;
      for (int r = 0; r < RINGS; r++) begin
        if (state_of(r) == ST_RUNNING && (budget[r] > 0 || fetch_pos[r] != submitted[r])) begin
          idle = 1'b0;
        end
        if (retire_pos[r] != fetch_pos[r] || state_of(r) == ST_ABORTING) idle = 1'b0;
      end
      if (idle) begin
        ok = 1'b1;
        repeat (5) @(posedge clk);
        return;
      end
    end
  endtask

  function automatic bit all_retired();
    for (int r = 0; r < RINGS; r++) begin
      if (record_pos[r] != entries[r].size() || retire_pos[r] != entries[r].size()) return 0;
    end
    return 1;
  endfunction

  // Enable every ring, restarting those an abort stopped
  task automatic run_all();
    logic [RINGS-1:0] stopped = '0;
    for (int r = 0; r < RINGS; r++) stopped[r] = state_of(r) == ST_STOPPED;
    if (stopped != 0) pulse_enable(stopped);
  endtask

  // Test phases
  task automatic phase_random();
    bit ok;
    int total = 0;
    $display("phase random: 8 rings, mixed sizes, levels, weights and limits");
    for (int r = 0; r < RINGS; r++) begin
      size[r] <= 13'(r == 0 ? 2 : (r == 1 ? 4096 : range(3, 40)));
      level[r] <= 1'(r % 2);
      weight_m1[r] <= 4'(range(0, 15));
      limit_m1[r] <= 4'(r == 4 ? 1 : range(0, 15));
      budget[r] = 120;
    end
    @(posedge clk);
    pulse_enable('1);
    drain(200000, ok);
    for (int r = 0; r < RINGS; r++) total += entries[r].size();
    $display("  %0d descriptors, %0d descriptor errors, %0d record errors", total, desc_errors,
             record_errors);
    check("random traffic drains", ok);
    check("random records exactly once in ring order", ok && all_retired() && errors == 0);
    check("descriptor read errors seen", desc_errors > 0);
    check("record write errors seen", record_errors > 0);
    check("in-flight limit 2 reached and held", max_outstanding[4] == 2);
  endtask

  task automatic phase_fence();
    bit ok;
    int errors_before = errors;
    $display("phase fence: loads between long jobs on one ring");
    desc_error_pct = 0;
    load_pct = 30;
    job_min = 20;
    job_max = 80;
    for (int r = 0; r < 2; r++) budget[r] = 60;
    drain(200000, ok);
    check("fence records exactly once in ring order", ok && all_retired());
    check("fence start rules held", errors == errors_before);
    load_pct = 10;
    desc_error_pct = 5;
  endtask

  task automatic phase_abort();
    bit ok;
    int errors_before = errors;
    int kills_before = kills;
    int aborted_before = aborted_records;
    $display("phase abort: abort with jobs running and descriptor reads outstanding");
    job_min = 50;
    job_max = 300;
    slow_read_pct = 30;
    for (int round = 0; round < 6; round++) begin
      for (int r = 0; r < RINGS; r++) budget[r] = 20;
      repeat (range(100, 300)) @(posedge clk);
      $display("  round %0d: abort rings %0d and 4", round, round % 4);
      pulse_abort(8'(1 << (round % 4)) | 8'h10);
      repeat (range(5, 50)) @(posedge clk);
      drain(100000, ok);
      run_all();
      drain(100000, ok);
      if (!ok) break;
    end
    $display("  %0d kills, %0d aborted records", kills - kills_before,
             aborted_records - aborted_before);
    check("abort drains and restarts", ok && all_retired());
    check("abort kills running jobs", kills > kills_before);
    check("abort completes records as ABORTED", aborted_records > aborted_before);
    check("abort keeps order and slot ownership", errors == errors_before);
    job_min = 1;
    job_max = 40;
    slow_read_pct = 0;
  endtask

  task automatic phase_idle_abort();
    $display("phase idle abort: an abort of an empty ring only stops it");
    pulse_enable(8'h80);
    repeat (2) @(posedge clk);
    check("enable runs an empty ring", state_of(7) == ST_RUNNING);
    pulse_abort(8'h80);
    @(posedge clk);
    check("idle abort stops at once", state_of(7) == ST_STOPPED);
  endtask

  // Stop a ring that is granting back to back, 2 to 9 cycles after it was enabled with six
  // descriptors waiting
  task automatic phase_stop();
    bit ok = 1'b1;
    bit drained;
    int errors_before = errors;
    int stops_before = stops;
    int aborted_before = aborted_records;
    $display("phase stop: ENABLE cleared or ABORT written while a ring fetches");
    fetch_ready_pct = 100;
    limit_m1[2] <= 4'd15;
    max_after_stop = 0;
    pulse_clear(8'h04);
    drain(100000, drained);
    resize(2, 64);
    for (int n = 0; n < 16; n++) begin
      int offset = 2 + n % 8;
      bit use_abort = n >= 8;
      pulse_clear(8'h04);
      drain(100000, drained);
      budget[2] = 6;
      while (budget[2] > 0) @(posedge clk);
      pulse_enable(8'h04);
      repeat (offset - 1) @(posedge clk);
      if (use_abort) pulse_abort(8'h04);
      else pulse_clear(8'h04);
      drain(100000, drained);
      run_all();
      drain(100000, drained);
      ok &= drained;
    end
    $display("  %0d stops, at most %0d descriptors accepted after the FETCH of a stop's edge",
             stops - stops_before, max_after_stop);
    check("stops drain and restart", ok && all_retired());
    check("no grant after the cycle in which a stop acts, at most two after its FETCH",
          errors == errors_before && stops - stops_before >= 16);
    check("two grants raced a stop", max_after_stop == 2);
    check("descriptors granted before an abort complete as ABORTED",
          aborted_records > aborted_before);
    fetch_ready_pct = 70;
  endtask

  task automatic phase_weights();
    bit ok;
    int window_total = 0;
    int counts[RINGS];
    $display("phase weights: two high rings of weights 3 and 1 against two low rings");
    desc_error_pct = 0;
    cpl_error_pct = 0;
    load_pct = 0;
    job_min = 1;
    job_max = 2;
    fetch_ready_pct = 100;
    start_ready_pct = 100;
    cpl_ready_pct = 100;
    cpl_latency_max = 2;
    for (int r = 0; r < RINGS; r++) enable_clr[r] <= 1'b1;
    @(posedge clk);
    enable_clr <= '0;
    drain(100000, ok);
    for (int r = 0; r < 4; r++) begin
      resize(r, 4096);
      limit_m1[r] <= 4'd15;
      budget[r] = 400;
    end
    level <= 8'b0000_0011;
    weight_m1[0] <= 4'd2;
    weight_m1[1] <= 4'd0;
    weight_m1[2] <= 4'd0;
    weight_m1[3] <= 4'd0;
    repeat (400) @(posedge clk);
    for (int r = 0; r < RINGS; r++) counts[r] = fetch_count[r];
    pulse_enable(8'h0F);
    while (fetch_count[0] - counts[0] < 300 && fetch_count[1] - counts[1] < 300) begin
      @(posedge clk);
    end
    for (int r = 0; r < 4; r++) counts[r] = fetch_count[r] - counts[r];
    window_total = counts[0] + counts[1] + counts[2] + counts[3];
    $display("  fetch counts in the window: %0d %0d %0d %0d", counts[0], counts[1], counts[2],
             counts[3]);
    check("low level starves while the high level is eligible", counts[2] + counts[3] == 0);
    check("weight 3 ring gets three quarters",
          counts[0] * 100 >= 72 * window_total && counts[0] * 100 <= 78 * window_total);
    drain(200000, ok);
    check("weights phase drains", ok && all_retired());
  endtask

  // Give long rings slow jobs and set their budgets
  task automatic long_traffic(logic [RINGS-1:0] long_mask, int long_budget, int short_budget);
    long_slow = 1'b1;
    ring_long <= long_mask;
    for (int r = 0; r < RINGS; r++) begin
      limit_m1[r] <= 4'd15;
      budget[r] = long_mask[r] ? long_budget : short_budget;
    end
    @(posedge clk);
    run_all();
  endtask

  task automatic long_done();
    long_slow = 1'b0;
    long_job_min = 300;
    long_job_max = 600;
    ring_long  <= '0;
    long_limit <= 4'd4;
    @(posedge clk);
  endtask

  task automatic phase_long_limit();
    bit ok;
    int errors_before = errors;
    int short_before = short_grants_at_limit;
    int wait_before = long_wait_cycles;
    $display(
        "phase long limit: four long rings of slow jobs at LONG_LIMIT 3 beside four short rings");
    long_limit <= 4'd3;
    max_long_used = 0;
    long_traffic(8'h0F, 10, 80);
    drain(400000, ok);
    $display("  most long slots %0d, short grants at the limit %0d, long rings held %0d cycles",
             max_long_used, short_grants_at_limit - short_before, long_wait_cycles - wait_before);
    check("long-slot limit 3 reached and never passed",
          ok && max_long_used == 3 && errors == errors_before);
    check("long rings wait at the limit", long_wait_cycles - wait_before > 100);
    check("short rings fetch while long rings are held", short_grants_at_limit - short_before > 20);
    check("LONG_USED back to zero after the drain", long_used == 0 && model_long_used == 0);
    long_done();
  endtask

  task automatic phase_long_lower();
    bit ok;
    int errors_before = errors;
    int over_before = over_limit_cycles;
    int grants_lowered;
    int cycles = 0;
    $display("phase long lower: LONG_LIMIT lowered from 8 to 2 under LONG_USED");
    long_limit <= 4'd8;
    long_traffic(8'hF0, 12, 30);
    while (long_used < 6 && cycles < 20000) begin
      @(posedge clk);
      cycles++;
    end
    check("LONG_USED reaches 6 under LONG_LIMIT 8", long_used >= 6);
    long_limit <= 4'd2;
    @(posedge clk);
    grants_lowered = long_grants;
    drain(400000, ok);
    $display("  %0d cycles over the limit, %0d long grants after lowering",
             over_limit_cycles - over_before, long_grants - grants_lowered);
    check("lowered limit holds long rings until LONG_USED falls under it",
          ok && errors == errors_before && over_limit_cycles - over_before > 100);
    check("long rings fetch again under the lowered limit", long_grants - grants_lowered > 10);
    check("LONG_USED back to zero after the lowered drain", long_used == 0);
    long_done();
  endtask

  task automatic phase_long_toggle();
    bit ok;
    int errors_before = errors;
    int toggles_held = 0;
    $display("phase long toggle: LONG and LONG_LIMIT changed with descriptors outstanding");
    long_job_min = 20;
    long_job_max = 200;
    long_traffic(8'h55, 60, 60);
    for (int n = 0; n < 300; n++) begin
      int r = range(0, RINGS - 1);
      repeat (range(3, 40)) @(posedge clk);
      foreach (held_long[r][i]) begin
        if (held_long[r][i]) begin
          toggles_held++;
          break;
        end
      end
      ring_long[r] <= !ring_long[r];
      if (n % 5 == 0) long_limit <= 4'(range(1, 15));
    end
    drain(400000, ok);
    $display("  %0d toggles of rings holding long slots, %0d long grants", toggles_held,
             long_grants);
    check("LONG toggles keep LONG_USED equal to the long slots held",
          ok && all_retired() && errors == errors_before);
    check("LONG toggled on rings holding long slots", toggles_held > 20);
    check("LONG_USED back to zero after the toggles", long_used == 0 && model_long_used == 0);
    long_done();
  endtask

  task automatic phase_long_abort();
    bit ok;
    int errors_before = errors;
    int aborted_before = aborted_records;
    int used_at_abort;
    $display("phase long abort: abort two long rings with long slots held");
    long_limit <= 4'd6;
    long_job_min = 200;
    long_job_max = 400;
    long_traffic(8'h0F, 8, 20);
    repeat (range(400, 700)) @(posedge clk);
    used_at_abort = int'(long_used);
    $display("  abort rings 0 and 1 at LONG_USED %0d", used_at_abort);
    pulse_abort(8'h03);
    drain(200000, ok);
    check("abort of long rings frees their long slots",
          ok && used_at_abort > 0 && long_used == 0 && errors == errors_before);
    check("aborted long ring records complete as ABORTED", aborted_records > aborted_before);
    run_all();
    drain(200000, ok);
    check("long rings restart after the abort", ok && all_retired() && errors == errors_before);
    long_done();
  endtask

  task automatic phase_long_reset();
    bit ok;
    int errors_before = errors;
    int cycles = 0;
    $display("phase long reset: reset with long slots held");
    long_limit <= 4'd5;
    long_traffic(8'h3C, 10, 30);
    while (long_used < 3 && cycles < 20000) begin
      @(posedge clk);
      cycles++;
    end
    check("long slots held before the reset", long_used >= 3);
    reset_all();
    check("reset clears LONG_USED", long_used == 0);
    long_limit <= 4'd2;
    max_long_used = 0;
    long_traffic(8'h3C, 6, 10);
    drain(400000, ok);
    $display("  after the reset: most long slots %0d, drained %0b, all retired %0b", max_long_used,
             ok, all_retired());
    check("long rings run to the limit after the reset",
          ok && all_retired() && max_long_used == 2 && long_used == 0 && errors == errors_before);
    long_done();
  endtask

  initial begin
    int seed = 1;
    bit ok;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("isk_ring unit test, seed %0d", seed);
    reset_all();
    phase_random();
    phase_fence();
    phase_abort();
    phase_idle_abort();
    phase_stop();
    phase_weights();
    phase_long_limit();
    phase_long_lower();
    phase_long_toggle();
    phase_long_abort();
    phase_long_reset();
    $display("error records checked: %0d, transfer reports driven: %0d", err_records, xfer_reports);
    check("error records pushed and checked", err_records > 0 && xfer_reports > 0);
    check("MODULUS records written", modulus_records > 0);
    check("model checks clean", errors == 0);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "isk_ring unit test failed");
    $finish;
  end

  initial begin
    #20000000;
    $display("timeout");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "isk_ring unit test timed out");
  end

endmodule
