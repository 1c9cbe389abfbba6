// Ring gate-level reset test
`timescale 1ns / 10ps
`include "isk_defs.vh"

module tb_gate_isk_ring;

  localparam integer CYCLES = 500;
  localparam integer RESET_CYCLES = 8;
  localparam integer RINGS = `ISK_RINGS;
  localparam integer SLOTS = `ISK_SLOTS;
  localparam integer SLOT_W = `ISK_SLOT_W;
  localparam integer RING_W = `ISK_RING_W;
  localparam integer IDX_W = `ISK_RING_IDX_W;
  localparam integer ADDR_W = `ISK_AXI_ADDR_W;
  localparam integer JOB_TIME = 6;
  localparam integer LIMIT_W = `ISK_LONG_LIMIT_W;

  `include "isk_gate_tb.svh"

  // DUT ports
  reg  [   RINGS*ADDR_W-1:0] cfg_sq_base;
  reg  [   RINGS*ADDR_W-1:0] cfg_cq_base;
  reg  [    RINGS*IDX_W-1:0] cfg_size;
  reg  [    RINGS*IDX_W-1:0] cfg_prod;
  reg  [          RINGS-1:0] cfg_level;
  reg  [        RINGS*4-1:0] cfg_weight;
  reg  [        RINGS*4-1:0] cfg_limit;
  reg  [          RINGS-1:0] ctl_enable_set;
  reg  [          RINGS-1:0] ctl_enable_clr;
  reg  [          RINGS-1:0] ctl_abort;
  reg  [          RINGS-1:0] ctl_idx_clear;
  reg  [          RINGS-1:0] ring_long;
  reg  [        LIMIT_W-1:0] long_limit;
  wire [    RINGS*IDX_W-1:0] sts_fetch;
  wire [    RINGS*IDX_W-1:0] sts_comp;
  wire [        RINGS*2-1:0] sts_state;
  wire [        RINGS*5-1:0] sts_inflight;
  wire [          RINGS-1:0] evt_cpl;
  wire [          RINGS-1:0] evt_cpl_error;
  wire [           SLOT_W:0] long_used;
  wire                       evt_err_valid;
  wire [     `ISK_ERR_W-1:0] evt_err_info;
  wire [         ADDR_W-1:0] evt_err_addr;

  wire                       m_fetch_valid;
  reg                        m_fetch_ready;
  wire [         SLOT_W-1:0] m_fetch_slot;
  wire [         ADDR_W-1:0] m_fetch_addr;
  reg                        s_desc_wr_valid;
  reg  [         SLOT_W-1:0] s_desc_wr_slot;
  reg  [                1:0] s_desc_wr_beat;
  reg  [`ISK_AXI_DATA_W-1:0] s_desc_wr_data;
  reg                        s_desc_done_valid;
  reg  [         SLOT_W-1:0] s_desc_done_slot;
  reg                        s_desc_done_error;
  reg  [         SLOT_W-1:0] s_desc_rd_slot;
  wire [    `ISK_DESC_W-1:0] s_desc_rd_data;

  wire                       m_start_valid;
  reg                        m_start_ready;
  wire [         SLOT_W-1:0] m_start_slot;
  wire [         RING_W-1:0] m_start_ring;
  wire [     `ISK_OPC_W-1:0] m_start_opcode;
  wire [     `ISK_CTX_W-1:0] m_start_ctx;
  wire [`ISK_KEY_SLOT_W-1:0] m_start_key;
  wire [                7:0] m_start_flags;
  wire [                7:0] m_start_cofactor;
  reg                        s_job_done_valid;
  reg  [         SLOT_W-1:0] s_job_done_slot;
  reg  [  `ISK_STATUS_W-1:0] s_job_done_status;
  wire                       m_kill_valid;
  wire [          SLOTS-1:0] m_kill_mask;

  wire                       m_cpl_valid;
  reg                        m_cpl_ready;
  wire [         RING_W-1:0] m_cpl_ring;
  wire [         ADDR_W-1:0] m_cpl_addr;
  wire [     `ISK_CPL_W-1:0] m_cpl_data;
  reg                        s_cpl_done_valid;
  reg  [         RING_W-1:0] s_cpl_done_ring;
  reg                        s_cpl_done_error;
  reg  [                1:0] s_cpl_done_resp;
  reg  [         ADDR_W-1:0] s_cpl_done_addr;

  reg                        s_rd_err_valid;
  reg  [         SLOT_W-1:0] s_rd_err_slot;
  reg  [                1:0] s_rd_err_resp;
  reg  [         ADDR_W-1:0] s_rd_err_addr;
  reg                        s_wr_err_valid;
  reg  [         SLOT_W-1:0] s_wr_err_slot;
  reg  [                1:0] s_wr_err_resp;
  reg  [         ADDR_W-1:0] s_wr_err_addr;

  isk_ring dut (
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

`ifdef ISK_GATE_NETLIST
  `include "isk_gate_flops.svh"
`else
  task check_flops;
    begin
    end
  endtask
`endif

  // Responder state
  reg [SLOT_W-1:0] fetch_slot[0:SLOTS-1];
  reg [ADDR_W-1:0] fetch_addr[0:SLOTS-1];
  integer fetch_head;
  integer fetch_tail;
  integer desc_beat;
  reg [SLOT_W-1:0] job_slot[0:SLOTS-1];
  integer job_due[0:SLOTS-1];
  integer job_head;
  integer job_tail;
  integer jobs_done;
  reg [RING_W-1:0] cpl_ring[0:SLOTS-1];
  reg [ADDR_W-1:0] cpl_addr[0:SLOTS-1];
  integer cpl_head;
  integer cpl_tail;
  integer long_peak;
  integer long_full;

  // Give descriptor beat data from the fetch address
  function [`ISK_AXI_DATA_W-1:0] descriptor_beat;
    input [ADDR_W-1:0] addr;
    input [1:0] beat;
    begin
      descriptor_beat = {4{addr[31:0] ^ {beat, 30'h1e37_79b9}}};
      if (beat == 2'd0) begin
        descriptor_beat[`ISK_DESC_OPCODE] = 8'h02 + addr[7:6];
        descriptor_beat[`ISK_DESC_CTX] = addr[9:6];
      end
    end
  endfunction

  // Dump every output of one cycle
  task dump_outputs;
    begin
      $fdisplay(
          dump_fd, {
          "%0d sts_fetch=%b sts_comp=%b sts_state=%b sts_inflight=%b evt_cpl=%b",
          " evt_cpl_error=%b long_used=%b evt_err_valid=%b evt_err_info=%b evt_err_addr=%b",
          " m_fetch_valid=%b m_fetch_slot=%b m_fetch_addr=%b s_desc_rd_data=%b",
          " m_start_valid=%b m_start_slot=%b m_start_ring=%b m_start_opcode=%b",
          " m_start_ctx=%b m_start_key=%b m_start_flags=%b m_start_cofactor=%b m_kill_valid=%b",
          " m_kill_mask=%b m_cpl_valid=%b m_cpl_ring=%b m_cpl_addr=%b m_cpl_data=%b"}, cycle,
          sts_fetch, sts_comp, sts_state, sts_inflight, evt_cpl, evt_cpl_error, long_used,
          evt_err_valid, evt_err_info, evt_err_addr, m_fetch_valid, m_fetch_slot, m_fetch_addr,
          s_desc_rd_data, m_start_valid, m_start_slot, m_start_ring, m_start_opcode, m_start_ctx,
          m_start_key, m_start_flags, m_start_cofactor, m_kill_valid, m_kill_mask, m_cpl_valid,
          m_cpl_ring, m_cpl_addr, m_cpl_data);
    end
  endtask

  // Check the outputs defined after reset
  task check_reset_outputs;
    begin
      check_low("m_fetch_valid", m_fetch_valid);
      check_low("m_start_valid", m_start_valid);
      check_low("m_kill_valid", m_kill_valid);
      check_low("m_cpl_valid", m_cpl_valid);
      check_low("evt_err_valid", evt_err_valid);
      check_low("evt_cpl", |evt_cpl);
      check_low("evt_cpl_error", |evt_cpl_error);
      check_low("sts_fetch", |sts_fetch);
      check_low("sts_comp", |sts_comp);
      check_low("sts_state", |sts_state);
      check_low("sts_inflight", |sts_inflight);
      check_low("long_used", |long_used);
    end
  endtask

  // Configure two rings and enable them. Ring 5 is long and starts at a limit of one long slot.
  // Ring 0 turns long with slots still outstanding, its next descriptors follow under a limit of
  // two, and the limit then drops below the count.
  task configure;
    begin
      if (cycle == RESET_CYCLES + 2) begin
        cfg_sq_base[0+:ADDR_W] <= #DRIVE_LAG 64'h0000_0001_0000_0000;
        cfg_cq_base[0+:ADDR_W] <= #DRIVE_LAG 64'h0000_0001_0001_0000;
        cfg_size[0+:IDX_W] <= #DRIVE_LAG 13'd8;
        cfg_sq_base[5*ADDR_W+:ADDR_W] <= #DRIVE_LAG 64'h0000_0002_0000_0000;
        cfg_cq_base[5*ADDR_W+:ADDR_W] <= #DRIVE_LAG 64'h0000_0002_0001_0000;
        cfg_size[5*IDX_W+:IDX_W] <= #DRIVE_LAG 13'd4;
        cfg_level[5] <= #DRIVE_LAG 1'b1;
        cfg_weight[5*4+:4] <= #DRIVE_LAG 4'd1;
        cfg_limit <= #DRIVE_LAG{RINGS{4'd3}};
        ring_long[5] <= #DRIVE_LAG 1'b1;
        long_limit <= #DRIVE_LAG 4'd1;
      end
      ctl_enable_set <= #DRIVE_LAG(cycle == RESET_CYCLES + 4) ? 8'b0010_0001 : 8'h00;
      if (cycle == RESET_CYCLES + 6) begin
        cfg_prod[0+:IDX_W] <= #DRIVE_LAG 13'd5;
        cfg_prod[5*IDX_W+:IDX_W] <= #DRIVE_LAG 13'd2;
      end
      if (cycle == RESET_CYCLES + 150) begin
        ring_long[0] <= #DRIVE_LAG 1'b1;
        long_limit <= #DRIVE_LAG 4'd2;
        cfg_prod[0+:IDX_W] <= #DRIVE_LAG 13'd7;
        cfg_prod[5*IDX_W+:IDX_W] <= #DRIVE_LAG 13'd3;
      end
      if (cycle == RESET_CYCLES + 170) begin
        long_limit <= #DRIVE_LAG 4'd1;
      end
      if (cycle == RESET_CYCLES + 300) begin
        ring_long[0] <= #DRIVE_LAG 1'b0;
        cfg_prod[0+:IDX_W] <= #DRIVE_LAG 13'h1001;
      end
    end
  endtask

  // Follow the long-slot count
  task watch_long;
    begin
      if (long_used > long_peak) long_peak = long_used;
      if (long_used >= long_limit && long_used != 0) long_full = long_full + 1;
    end
  endtask

  // Act as the DMA and the sequencer from the sampled outputs
  task respond;
    begin
      // Take fetches, starts and completion records
      if (m_fetch_valid && m_fetch_ready) begin
        fetch_slot[fetch_tail%SLOTS] = m_fetch_slot;
        fetch_addr[fetch_tail%SLOTS] = m_fetch_addr;
        fetch_tail = fetch_tail + 1;
      end
      if (m_start_valid && m_start_ready) begin
        job_slot[job_tail%SLOTS] = m_start_slot;
        job_due[job_tail%SLOTS]  = cycle + JOB_TIME + 2 * job_tail;
        job_tail                 = job_tail + 1;
      end
      if (m_cpl_valid && m_cpl_ready) begin
        cpl_ring[cpl_tail%SLOTS] = m_cpl_ring;
        cpl_addr[cpl_tail%SLOTS] = m_cpl_addr;
        cpl_tail                 = cpl_tail + 1;
      end

      // Send the four descriptor beats of the oldest fetch, then its done
      s_desc_wr_valid   <= #DRIVE_LAG 1'b0;
      s_desc_done_valid <= #DRIVE_LAG 1'b0;
      if (fetch_head != fetch_tail && random_reg[2:1] != 2'd0) begin
        if (desc_beat < 4) begin
          s_desc_wr_valid <= #DRIVE_LAG 1'b1;
          s_desc_wr_slot  <= #DRIVE_LAG fetch_slot[fetch_head%SLOTS];
          s_desc_wr_beat  <= #DRIVE_LAG desc_beat;
          s_desc_wr_data  <= #DRIVE_LAG descriptor_beat(fetch_addr[fetch_head%SLOTS], desc_beat);
          desc_beat = desc_beat + 1;
        end else begin
          s_desc_done_valid <= #DRIVE_LAG 1'b1;
          s_desc_done_slot  <= #DRIVE_LAG fetch_slot[fetch_head%SLOTS];
          s_desc_done_error <= #DRIVE_LAG(fetch_head == 3);
          desc_beat  = 0;
          fetch_head = fetch_head + 1;
        end
      end

      // End each job after its run time
      s_job_done_valid <= #DRIVE_LAG 1'b0;
      if (job_head != job_tail && cycle >= job_due[job_head%SLOTS]) begin
        s_job_done_valid  <= #DRIVE_LAG 1'b1;
        s_job_done_slot   <= #DRIVE_LAG job_slot[job_head%SLOTS];
        s_job_done_status <= #DRIVE_LAG(job_head == 1) ? 4'd3 : 4'd0;
        job_head = job_head + 1;
      end

      // Report every completion record written
      s_cpl_done_valid <= #DRIVE_LAG 1'b0;
      if (cpl_head != cpl_tail && random_reg[4]) begin
        s_cpl_done_valid <= #DRIVE_LAG 1'b1;
        s_cpl_done_ring  <= #DRIVE_LAG cpl_ring[cpl_head%SLOTS];
        s_cpl_done_addr  <= #DRIVE_LAG cpl_addr[cpl_head%SLOTS];
        s_cpl_done_error <= #DRIVE_LAG(cpl_head == 2);
        s_cpl_done_resp  <= #DRIVE_LAG(cpl_head == 2) ? 2'b10 : 2'b00;
        cpl_head = cpl_head + 1;
      end

      // Report one failing read
      s_rd_err_valid <= #DRIVE_LAG(cycle == RESET_CYCLES + 60);
      s_rd_err_slot  <= #DRIVE_LAG 4'd2;
      s_rd_err_resp  <= #DRIVE_LAG 2'b11;
      s_rd_err_addr  <= #DRIVE_LAG 64'h0000_0001_0000_0080;

      m_fetch_ready  <= #DRIVE_LAG random_reg[6] | random_reg[7];
      m_start_ready  <= #DRIVE_LAG random_reg[8] | random_reg[9];
      m_cpl_ready    <= #DRIVE_LAG random_reg[10] | random_reg[11];
      s_desc_rd_slot <= #DRIVE_LAG random_reg[15:12];
    end
  endtask

  // Drive reset and the transactions
  initial begin
    open_dump;
    fetch_head = 0;
    fetch_tail = 0;
    desc_beat = 0;
    job_head = 0;
    job_tail = 0;
    jobs_done = 0;
    cpl_head = 0;
    cpl_tail = 0;
    long_peak = 0;
    long_full = 0;
    rst_n = 1'b0;
    cfg_sq_base = 0;
    cfg_cq_base = 0;
    cfg_size = {RINGS{13'd2}};
    cfg_prod = 0;
    cfg_level = 0;
    cfg_weight = 0;
    cfg_limit = 0;
    ctl_enable_set = 0;
    ctl_enable_clr = 0;
    ctl_abort = 0;
    ctl_idx_clear = 0;
    ring_long = 0;
    long_limit = `ISK_LONG_LIMIT_RESET;
    m_fetch_ready = 0;
    s_desc_wr_valid = 0;
    s_desc_wr_slot = 0;
    s_desc_wr_beat = 0;
    s_desc_wr_data = 0;
    s_desc_done_valid = 0;
    s_desc_done_slot = 0;
    s_desc_done_error = 0;
    s_desc_rd_slot = 0;
    m_start_ready = 0;
    s_job_done_valid = 0;
    s_job_done_slot = 0;
    s_job_done_status = 0;
    m_cpl_ready = 0;
    s_cpl_done_valid = 0;
    s_cpl_done_ring = 0;
    s_cpl_done_error = 0;
    s_cpl_done_resp = 0;
    s_cpl_done_addr = 0;
    s_rd_err_valid = 0;
    s_rd_err_slot = 0;
    s_rd_err_resp = 0;
    s_rd_err_addr = 0;
    s_wr_err_valid = 0;
    s_wr_err_slot = 0;
    s_wr_err_resp = 0;
    s_wr_err_addr = 0;
    $display("gate: isk_ring from X through %0d reset cycles", RESET_CYCLES);

    for (cycle = 0; cycle < CYCLES; cycle = cycle + 1) begin
      @(posedge clk);
      #SAMPLE_DELAY;
      dump_outputs;
      if (cycle == RESET_CYCLES) begin
        $display("gate: checking outputs and reset registers after reset");
        check_reset_outputs;
        check_flops;
      end
      rst_n <= #DRIVE_LAG(cycle + 1 >= RESET_CYCLES);
      if (cycle >= RESET_CYCLES) begin
        configure;
        respond;
        watch_long;
      end
      random_reg = random_next(random_reg);
      if (cycle % 100 == 0) begin
        $display("gate: cycle %0d", cycle);
      end
    end
    $display("gate: %0d fetches, %0d completion records, long slots at most %0d, %0d cycles at the limit",
             fetch_tail, cpl_tail, long_peak, long_full);
    finish_test;
  end

endmodule
