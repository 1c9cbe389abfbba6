// Register file unit testbench
`timescale 1ns / 1ps
`include "isk_defs.vh"

module isk_regs_tb;

  localparam int RINGS = `ISK_RINGS;
  localparam int IDX_W = `ISK_RING_IDX_W;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic [11:0] awaddr;
  logic awvalid;
  wire awready;
  logic [31:0] wdata;
  logic [3:0] wstrb;
  logic wvalid;
  wire wready;
  wire [1:0] bresp;
  wire bvalid;
  logic bready;
  logic [11:0] araddr;
  logic arvalid;
  wire arready;
  wire [31:0] rdata;
  wire [1:0] rresp;
  wire rvalid;
  logic rready;

  // The bus reaches the build V register file, or the build F one while full_build is set
  bit full_build = 0;
  wire awready_v;
  wire wready_v;
  wire [1:0] bresp_v;
  wire bvalid_v;
  wire arready_v;
  wire [31:0] rdata_v;
  wire [1:0] rresp_v;
  wire rvalid_v;
  wire awready_f;
  wire wready_f;
  wire [1:0] bresp_f;
  wire bvalid_f;
  wire arready_f;
  wire [31:0] rdata_f;
  wire [1:0] rresp_f;
  wire rvalid_f;

  assign awready = full_build ? awready_f : awready_v;
  assign wready  = full_build ? wready_f : wready_v;
  assign bresp   = full_build ? bresp_f : bresp_v;
  assign bvalid  = full_build ? bvalid_f : bvalid_v;
  assign arready = full_build ? arready_f : arready_v;
  assign rdata   = full_build ? rdata_f : rdata_v;
  assign rresp   = full_build ? rresp_f : rresp_v;
  assign rvalid  = full_build ? rvalid_f : rvalid_v;

  wire [RINGS*64-1:0] cfg_sq_base;
  wire [RINGS*64-1:0] cfg_cq_base;
  wire [RINGS*IDX_W-1:0] cfg_size;
  wire [RINGS*IDX_W-1:0] cfg_prod;
  wire [RINGS-1:0] cfg_level;
  wire [RINGS*4-1:0] cfg_weight;
  wire [RINGS*4-1:0] cfg_limit;
  wire [RINGS-1:0] ctl_enable_set;
  wire [RINGS-1:0] ctl_enable_clr;
  wire [RINGS-1:0] ctl_abort;
  wire [RINGS-1:0] ctl_idx_clear;
  wire [RINGS-1:0] ring_long;
  wire [3:0] long_limit;
  logic [4:0] long_used = '0;
  wire [RINGS-1:0] unused_long_f;
  wire [3:0] unused_long_limit_f;
  logic [RINGS*IDX_W-1:0] sts_fetch = '0;
  logic [RINGS*IDX_W-1:0] sts_comp = '0;
  logic [RINGS*2-1:0] sts_state = '0;
  logic [RINGS*5-1:0] sts_inflight = '0;
  logic [RINGS-1:0] evt_cpl = '0;
  logic [RINGS-1:0] evt_cpl_error = '0;
  logic [31:0] ctx_state = '0;
  logic [15:0] ctx_busy = '0;
  wire inval_valid;
  wire [15:0] inval_mask;
  logic [15:0] inval_refused = '0;
  wire [RINGS-1:0] irq;
  wire [RINGS-1:0] irq_v;
  wire [RINGS-1:0] irq_f;
  assign irq = full_build ? irq_f : irq_v;

  // Error records and key unit inputs
  logic err_valid = 1'b0;
  logic [31:0] err_info = '0;
  logic [63:0] err_addr = '0;
  wire zeroize_v;
  wire key_err_clear_v;
  wire zeroize_f;
  wire key_err_clear_f;
  logic [31:0] key_valid = '0;
  logic key_busy = 1'b0;
  logic key_msg_err = 1'b0;
  logic [2:0] key_err_reason = '0;
  logic [7:0] key_err_count = '0;
  logic [7:0] key_err_slot = '0;
  wire [RINGS*64-1:0] unused_sq_f;
  wire [RINGS*64-1:0] unused_cq_f;
  wire [RINGS*IDX_W-1:0] unused_size_f;
  wire [RINGS*IDX_W-1:0] unused_prod_f;
  wire [RINGS-1:0] unused_level_f;
  wire [RINGS*4-1:0] unused_weight_f;
  wire [RINGS*4-1:0] unused_limit_f;
  wire [RINGS-1:0] unused_set_f;
  wire [RINGS-1:0] unused_clr_f;
  wire [RINGS-1:0] unused_abort_f;
  wire [RINGS-1:0] unused_clear_f;
  wire unused_inval_f;
  wire [15:0] unused_mask_f;

  isk_regs #(
      .FULL_BUILD(0)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_axil_awaddr  (awaddr),
      .s_axil_awvalid (awvalid && !full_build),
      .s_axil_awready (awready_v),
      .s_axil_wdata   (wdata),
      .s_axil_wstrb   (wstrb),
      .s_axil_wvalid  (wvalid && !full_build),
      .s_axil_wready  (wready_v),
      .s_axil_bresp   (bresp_v),
      .s_axil_bvalid  (bvalid_v),
      .s_axil_bready  (bready && !full_build),
      .s_axil_araddr  (araddr),
      .s_axil_arvalid (arvalid && !full_build),
      .s_axil_arready (arready_v),
      .s_axil_rdata   (rdata_v),
      .s_axil_rresp   (rresp_v),
      .s_axil_rvalid  (rvalid_v),
      .s_axil_rready  (rready && !full_build),
      .cfg_sq_base    (cfg_sq_base),
      .cfg_cq_base    (cfg_cq_base),
      .cfg_size       (cfg_size),
      .cfg_prod       (cfg_prod),
      .cfg_level      (cfg_level),
      .cfg_weight     (cfg_weight),
      .cfg_limit      (cfg_limit),
      .ctl_enable_set (ctl_enable_set),
      .ctl_enable_clr (ctl_enable_clr),
      .ctl_abort      (ctl_abort),
      .ctl_idx_clear  (ctl_idx_clear),
      .ring_long      (ring_long),
      .long_limit     (long_limit),
      .sts_fetch      (sts_fetch),
      .sts_comp       (sts_comp),
      .sts_state      (sts_state),
      .sts_inflight   (sts_inflight),
      .evt_cpl        (evt_cpl),
      .evt_cpl_error  (evt_cpl_error),
      .long_used      (long_used),
      .evt_err_valid  (err_valid),
      .evt_err_info   (err_info),
      .evt_err_addr   (err_addr),
      .ctx_state      (ctx_state),
      .ctx_busy       (ctx_busy),
      .m_inval_valid  (inval_valid),
      .m_inval_mask   (inval_mask),
      .inval_refused  (inval_refused),
      .m_zeroize      (zeroize_v),
      .m_key_err_clear(key_err_clear_v),
      .key_valid      (key_valid),
      .key_busy       (key_busy),
      .key_msg_err    (key_msg_err),
      .key_err_reason (key_err_reason),
      .key_err_count  (key_err_count),
      .key_err_slot   (key_err_slot),
      .irq            (irq_v)
  );

  isk_regs #(
      .FULL_BUILD(1)
  ) dut_f (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_axil_awaddr  (awaddr),
      .s_axil_awvalid (awvalid && full_build),
      .s_axil_awready (awready_f),
      .s_axil_wdata   (wdata),
      .s_axil_wstrb   (wstrb),
      .s_axil_wvalid  (wvalid && full_build),
      .s_axil_wready  (wready_f),
      .s_axil_bresp   (bresp_f),
      .s_axil_bvalid  (bvalid_f),
      .s_axil_bready  (bready && full_build),
      .s_axil_araddr  (araddr),
      .s_axil_arvalid (arvalid && full_build),
      .s_axil_arready (arready_f),
      .s_axil_rdata   (rdata_f),
      .s_axil_rresp   (rresp_f),
      .s_axil_rvalid  (rvalid_f),
      .s_axil_rready  (rready && full_build),
      .cfg_sq_base    (unused_sq_f),
      .cfg_cq_base    (unused_cq_f),
      .cfg_size       (unused_size_f),
      .cfg_prod       (unused_prod_f),
      .cfg_level      (unused_level_f),
      .cfg_weight     (unused_weight_f),
      .cfg_limit      (unused_limit_f),
      .ctl_enable_set (unused_set_f),
      .ctl_enable_clr (unused_clr_f),
      .ctl_abort      (unused_abort_f),
      .ctl_idx_clear  (unused_clear_f),
      .ring_long      (unused_long_f),
      .long_limit     (unused_long_limit_f),
      .sts_fetch      (sts_fetch),
      .sts_comp       (sts_comp),
      .sts_state      (sts_state),
      .sts_inflight   (sts_inflight),
      .evt_cpl        (evt_cpl),
      .evt_cpl_error  (evt_cpl_error),
      .long_used      (long_used),
      .evt_err_valid  (err_valid),
      .evt_err_info   (err_info),
      .evt_err_addr   (err_addr),
      .ctx_state      (ctx_state),
      .ctx_busy       (ctx_busy),
      .m_inval_valid  (unused_inval_f),
      .m_inval_mask   (unused_mask_f),
      .inval_refused  (inval_refused),
      .m_zeroize      (zeroize_f),
      .m_key_err_clear(key_err_clear_f),
      .key_valid      (key_valid),
      .key_busy       (key_busy),
      .key_msg_err    (key_msg_err),
      .key_err_reason (key_err_reason),
      .key_err_count  (key_err_count),
      .key_err_slot   (key_err_slot),
      .irq            (irq_f)
  );

  int passed = 0;
  int failed = 0;

  task automatic check(string name, bit ok);
    if (ok) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s", name);
    end
  endtask

  // Pulse monitors
  logic [RINGS-1:0] seen_set;
  logic [RINGS-1:0] seen_clr;
  logic [RINGS-1:0] seen_abort;
  logic [RINGS-1:0] seen_clear;
  int inval_pulses;
  logic [15:0] last_inval_mask;
  bit response_error;
  int zeroize_pulses[2];
  int key_clear_pulses[2];
  int ack_races;
  int pop_races;

  always @(posedge clk) begin
    seen_set   <= seen_set | ctl_enable_set;
    seen_clr   <= seen_clr | ctl_enable_clr;
    seen_abort <= seen_abort | ctl_abort;
    seen_clear <= seen_clear | ctl_idx_clear;
    if (inval_valid) begin
      inval_pulses <= inval_pulses + 1;
      last_inval_mask <= inval_mask;
    end
    if ((bvalid && bresp != 2'b00) || (rvalid && rresp != 2'b00)) response_error <= 1'b1;
    if (zeroize_v) zeroize_pulses[0]++;
    if (zeroize_f) zeroize_pulses[1]++;
    if (key_err_clear_v) key_clear_pulses[0]++;
    if (key_err_clear_f) key_clear_pulses[1]++;
  end

  // Count the cycles in which an acknowledgement or a pop meets an event, the cases the sweeps aim at
  always @(posedge clk) begin
    if (rst_n && (dut.cpl_ack & (evt_cpl | evt_cpl_error)) != 0) ack_races++;
    if (rst_n && dut.err_pop && err_valid) pop_races++;
  end

  // Edges of the last write handshakes and of the last pulse of each command
  typedef enum int {
    CMD_SET,
    CMD_CLR,
    CMD_ABORT,
    CMD_CLEAR,
    CMD_INVAL,
    CMD_ZEROIZE,
    CMD_KEY_CLEAR,
    CMDS
  } command_t;
  int edge_now = 0;
  int aw_edge;
  int w_edge;
  int cmd_edge[CMDS];
  int cmd_count[CMDS];
  logic [RINGS-1:0] cmd_rings[CMDS];

  function automatic void note_command(command_t cmd, logic [RINGS-1:0] rings);
    cmd_edge[cmd] = edge_now;
    cmd_count[cmd]++;
    cmd_rings[cmd] = rings;
  endfunction

  always @(posedge clk) begin
    edge_now++;
    if (awvalid && awready) aw_edge = edge_now;
    if (wvalid && wready) w_edge = edge_now;
    if (ctl_enable_set != 0) note_command(CMD_SET, ctl_enable_set);
    if (ctl_enable_clr != 0) note_command(CMD_CLR, ctl_enable_clr);
    if (ctl_abort != 0) note_command(CMD_ABORT, ctl_abort);
    if (ctl_idx_clear != 0) note_command(CMD_CLEAR, ctl_idx_clear);
    if (inval_valid) note_command(CMD_INVAL, '0);
    if (zeroize_f) note_command(CMD_ZEROIZE, '0);
    if (key_err_clear_f) note_command(CMD_KEY_CLEAR, '0);
  end

  // Pulses straight out of reset
  logic reset_seen = 1'b0;
  bit   reset_pulse = 0;

  always @(posedge clk) begin
    if (reset_seen && (ctl_enable_set != 0 || ctl_enable_clr != 0 || ctl_abort != 0 ||
                       ctl_idx_clear != 0 || inval_valid || zeroize_f || key_err_clear_f)) begin
      reset_pulse <= 1'b1;
    end
    reset_seen <= !rst_n;
  end

  task automatic clear_seen();
    seen_set   = '0;
    seen_clr   = '0;
    seen_abort = '0;
    seen_clear = '0;
  endtask

  // AXI4-Lite master: order 0 address first, 1 data first, 2 together
  task automatic axil_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF,
                            int order = -1);
    bit aw_done = 0;
    bit w_done = 0;
    int gap;
    if (order < 0) order = $urandom % 3;
    gap = $urandom % 3;
    awaddr <= addr;
    wdata  <= data;
    wstrb  <= strb;
    if (order != 1) awvalid <= 1'b1;
    if (order != 0) wvalid <= 1'b1;
    while (!(aw_done && w_done)) begin
      @(posedge clk);
      if (awvalid && awready) begin
        aw_done = 1;
        awvalid <= 1'b0;
      end
      if (wvalid && wready) begin
        w_done = 1;
        wvalid <= 1'b0;
      end
      if (order == 0 && aw_done && !w_done && !wvalid) begin
        repeat (gap) @(posedge clk);
        wvalid <= 1'b1;
      end
      if (order == 1 && w_done && !aw_done && !awvalid) begin
        repeat (gap) @(posedge clk);
        awvalid <= 1'b1;
      end
    end
    bready <= 1'b1;
    do @(posedge clk); while (!bvalid);
    bready <= 1'b0;
    @(posedge clk);
  endtask

  task automatic axil_read(logic [11:0] addr, output logic [31:0] data);
    araddr  <= addr;
    arvalid <= 1'b1;
    do @(posedge clk); while (!arready);
    arvalid <= 1'b0;
    rready  <= 1'b1;
    do @(posedge clk); while (!rvalid);
    data = rdata;
    rready <= 1'b0;
    @(posedge clk);
  endtask

  function automatic logic [11:0] ring_reg(int r, int offset);
    return 12'(32'h100 + 32'h40 * r + offset);
  endfunction

  // Reference register model
  logic [63:0] m_sq[RINGS];
  logic [63:0] m_cq[RINGS];
  logic [12:0] m_size[RINGS];
  logic [12:0] m_prod[RINGS];
  logic [15:0] m_ctrl[RINGS];
  logic [2:0] m_irq_en[RINGS];
  logic [31:0] m_coal[RINGS];
  logic [15:0] m_tick;
  logic [3:0] m_long_limit;
  logic [4:0] long_used_values[4] = '{5'd0, 5'd16, 5'd5, 5'd15};

  // Error log model
  typedef struct {
    logic [31:0] info;
    logic [63:0] addr;
  } record_t;
  record_t m_log[$];
  bit m_overflow;
  int m_lost;

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strb);
    logic [31:0] result = old;
    for (int b = 0; b < 4; b++) if (strb[b]) result[b*8+:8] = data[b*8+:8];
    return result;
  endfunction

  task automatic reset_model();
    for (int r = 0; r < RINGS; r++) begin
      m_sq[r] = '0;
      m_cq[r] = '0;
      m_size[r] = 13'd2;
      m_prod[r] = '0;
      m_ctrl[r] = '0;
      m_irq_en[r] = '0;
      m_coal[r] = 32'h0000_0001;
    end
    m_tick = 16'd449;
    m_long_limit = 4'd4;
    m_log.delete();
    m_overflow = 0;
    m_lost = 0;
  endtask

  task automatic do_reset(int cycles);
    rst_n   <= 1'b0;
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    arvalid <= 1'b0;
    bready  <= 1'b0;
    rready  <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    reset_model();
  endtask

  // Expected ERR_* values from the model
  function automatic logic [31:0] expect_err(int offset);
    case (offset)
      'h30: return (32'(m_lost) << 16) | (32'(m_overflow) << 8) | 32'(m_log.size());
      'h34: return m_log.size() == 0 ? 0 : m_log[0].info | 32'h8000_0000;
      'h38: return m_log.size() == 0 ? 0 : m_log[0].addr[31:0];
      'h3C: return m_log.size() == 0 ? 0 : m_log[0].addr[63:32];
      default: return 0;
    endcase
  endfunction

  // Expected value of one offset; PENDING reads zero while no completion has arrived
  function automatic logic [31:0] expect_value(logic [11:0] addr);
    int r;
    int offset;
    if (addr == 12'h000) return 32'h4953_4B50;
    if (addr == 12'h004) return 32'h0001_0001;
    if (addr == 12'h008) return full_build ? 32'h1010_0801 : 32'h1010_0800;
    if (addr == 12'h010) return ctx_state;
    if (addr == 12'h014) return {16'd0, ctx_busy};
    if (addr == 12'h01C) return {16'd0, inval_refused};
    if (addr == 12'h020) return {24'd0, irq};
    if (addr >= 12'h030 && addr <= 12'h03C) return expect_err(int'(addr));
    if (addr == 12'h044) return {16'd0, m_tick};
    if (addr == 12'h048) return {28'd0, m_long_limit};
    if (addr == 12'h04C) return {27'd0, long_used};
    if (addr == 12'h050) return full_build ? key_valid : 0;
    if (addr == 12'h058) begin
      return full_build ? {8'd0, key_err_slot, key_err_count, 1'b0, key_err_reason, 2'd0,
                           key_msg_err, key_busy} : 0;
    end
    if (addr < 12'h100 || addr >= 12'h300) return 0;
    r = (int'(addr) - 'h100) / 'h40;
    offset = (int'(addr) - 'h100) % 'h40;
    case (offset)
      'h00: return {m_sq[r][31:6], 6'd0};
      'h04: return m_sq[r][63:32];
      'h08: return {m_cq[r][31:4], 4'd0};
      'h0C: return m_cq[r][63:32];
      'h10: return {19'd0, m_size[r]};
      'h14: begin
        return {16'd0, m_ctrl[r][15:8], 2'd0, m_ctrl[r][5:4], 3'd0, sts_state[r*2+:2] == 2'd1};
      end
      'h18: return {19'd0, m_prod[r]};
      'h1C: return {19'd0, sts_fetch[r*IDX_W+:IDX_W]};
      'h20: return {19'd0, sts_comp[r*IDX_W+:IDX_W]};
      'h24: return {19'd0, sts_inflight[r*5+:5], 6'd0, sts_state[r*2+:2]};
      'h2C: return {29'd0, m_irq_en[r]};
      'h30: return m_coal[r];
      default: return 0;
    endcase
  endfunction

  // Write through the model
  task automatic model_write(int r, int offset, logic [31:0] data, logic [3:0] strb);
    model_update(r, offset, data, strb);
    axil_write(ring_reg(r, offset), data, strb);
  endtask

  // Apply a ring register write to the model
  function automatic void model_update(int r, int offset, logic [31:0] data, logic [3:0] strb);
    bit idle = sts_state[r*2+:2] == 2'd0 && sts_inflight[r*5+:5] == 0;
    logic [31:0] value;
    case (offset)
      'h00: if (idle) m_sq[r][31:0] = merge(m_sq[r][31:0], data, strb) & 32'hFFFF_FFC0;
      'h04: if (idle) m_sq[r][63:32] = merge(m_sq[r][63:32], data, strb);
      'h08: if (idle) m_cq[r][31:0] = merge(m_cq[r][31:0], data, strb) & 32'hFFFF_FFF0;
      'h0C: if (idle) m_cq[r][63:32] = merge(m_cq[r][63:32], data, strb);
      'h10: begin
        if (idle) begin
          value = merge({19'd0, m_size[r]}, data, strb) & 32'h1FFF;
          m_size[r] = value < 2 ? 13'd2 : (value > 4096 ? 13'd4096 : 13'(value));
          m_prod[r] = 0;
        end
      end
      'h14: begin
        if (strb[0]) m_ctrl[r][7:0] = data[7:0] & 8'h30;
        if (strb[1]) m_ctrl[r][15:8] = data[15:8];
      end
      'h18: m_prod[r] = 13'(merge({19'd0, m_prod[r]}, data, strb));
      'h2C: if (strb[0]) m_irq_en[r] = data[2:0];
      'h30: m_coal[r] = merge(m_coal[r], data, strb) & 32'hFFFF_1FFF;
      default: ;
    endcase
  endfunction

  // Write LONG_LIMIT through the model: a stored 0 becomes 1
  task automatic limit_write(logic [31:0] data, logic [3:0] strb = 4'hF, int order = -1);
    logic [31:0] value = merge({28'd0, m_long_limit}, data, strb);
    m_long_limit = value[3:0] == 0 ? 4'd1 : value[3:0];
    axil_write(12'h048, data, strb, order);
  endtask

  task automatic check_all(string name);
    logic [31:0] value;
    int bad = 0;
    for (int a = 0; a < 'h340; a += 4) begin
      if (a == 'h128 || (a >= 'h100 && a < 'h300 && (a - 'h100) % 'h40 == 'h28)) continue;
      axil_read(12'(a), value);
      if (value != expect_value(12'(a))) begin
        if (bad < 5) $display("  offset %h read %h, expected %h", a, value, expect_value(12'(a)));
        bad++;
      end
    end
    check(name, bad == 0);
  endtask

  function automatic bit cfg_matches();
    for (int r = 0; r < RINGS; r++) begin
      if (cfg_sq_base[r*64+:64] != m_sq[r] || cfg_cq_base[r*64+:64] != m_cq[r]) return 0;
      if (cfg_size[r*IDX_W+:IDX_W] != m_size[r] || cfg_prod[r*IDX_W+:IDX_W] != m_prod[r]) return 0;
      if (cfg_level[r] != m_ctrl[r][4] || cfg_weight[r*4+:4] != m_ctrl[r][11:8]) return 0;
      if (cfg_limit[r*4+:4] != m_ctrl[r][15:12]) return 0;
      if (ring_long[r] != m_ctrl[r][5]) return 0;
    end
    return long_limit == m_long_limit;
  endfunction

  // Completions, one per cycle; evt_cpl high in a cycle stands for COMP advancing at its start
  task automatic completions(int r, int count, bit error = 0);
    repeat (count) begin
      if (error) evt_cpl_error[r] <= 1'b1;
      else evt_cpl[r] <= 1'b1;
      @(posedge clk);
    end
    evt_cpl[r] <= 1'b0;
    evt_cpl_error[r] <= 1'b0;
  endtask

  // Cycles from a completion until irq[r] is seen high: the value sampled at edge n after
  // the completion's cycle began shows what the edge before it set
  task automatic completion_to_irq(int r, int limit, output int cycles);
    evt_cpl[r] <= 1'b1;
    @(posedge clk);
    evt_cpl[r] <= 1'b0;
    cycles = 1;
    while (!irq[r] && cycles <= limit) begin
      @(posedge clk);
      cycles++;
    end
  endtask

  task automatic read_pending(int r, output int value);
    logic [31:0] data;
    axil_read(ring_reg(r, 'h34), data);
    value = int'(data);
  endtask

  task automatic ack(int r);
    axil_write(ring_reg(r, 'h28), 32'h1);
  endtask

  // Coalescing by count, including COUNT 0 and completions while CPL is set
  task automatic phase_count();
    int cycles;
    int pending;
    logic [31:0] value;
    bit ok = 1;
    $display("coalescing by count");
    model_write(4, 'h30, 32'h0000_0003, 4'hF);
    model_write(4, 'h2C, 32'h1, 4'hF);
    completions(4, 2);
    repeat (10) @(posedge clk);
    read_pending(4, pending);
    check("two completions below COUNT 3 leave irq low", !irq[4] && pending == 2);
    completion_to_irq(4, 50, cycles);
    check($sformatf("third completion raises irq within 2 cycles (%0d)", cycles - 1),
          cycles - 1 <= 2);
    completions(4, 2, 1);
    read_pending(4, pending);
    axil_read(ring_reg(4, 'h28), value);
    check("completions and failed record writes count while CPL is set",
          pending == 5 && value[0] && value[1]);
    axil_write(ring_reg(4, 'h28), 32'h3);
    read_pending(4, pending);
    axil_read(ring_reg(4, 'h28), value);
    check("acknowledging CPL clears PENDING", pending == 0 && value[2:0] == 0 && !irq[4]);
    model_write(4, 'h30, 32'h0000_0000, 4'hF);
    completion_to_irq(4, 50, cycles);
    check("COUNT 0 acts as 1", cycles - 1 <= 2);
    ack(4);
    model_write(4, 'h30, 32'h0000_0001, 4'hF);
    for (int n = 0; n < 4; n++) begin
      completion_to_irq(4, 50, cycles);
      if (cycles - 1 > 2) ok = 0;
      ack(4);
      repeat (4) @(posedge clk);
      if (irq[4]) ok = 0;
    end
    check("reset COUNT of 1 raises CPL on every completion", ok);
  endtask

  // Coalescing by timeout at several prescaler phases and tick lengths
  task automatic phase_timeout();
    int cycles;
    int pending;
    bit ok;
    int ticks[3] = '{9, 0, 24};
    int timeouts[3] = '{3, 4, 2};
    $display("coalescing by timeout");
    model_write(5, 'h2C, 32'h1, 4'hF);
    for (int k = 0; k < 3; k++) begin
      int period = ticks[k] + 1;
      int low = timeouts[k] * period;
      int high = (timeouts[k] + 1) * period + 2;
      ok = 1;
      axil_write(12'h044, ticks[k]);
      m_tick = 16'(ticks[k]);
      model_write(5, 'h30, {16'(timeouts[k]), 16'h1000}, 4'hF);
      for (int n = 0; n < 6; n++) begin
        repeat ($urandom % (2 * period)) @(posedge clk);
        completion_to_irq(5, 5 * high, cycles);
        if (cycles - 1 < low || cycles - 1 > high) begin
          $display("  tick %0d timeout %0d: irq after %0d cycles, allowed %0d to %0d", ticks[k],
                   timeouts[k], cycles - 1, low, high);
          ok = 0;
        end
        read_pending(5, pending);
        if (pending != 1) ok = 0;
        ack(5);
      end
      check($sformatf("TIMEOUT %0d at COAL_TICK %0d fires within bounds", timeouts[k], ticks[k]),
            ok);
    end

    // The reset prescaler: 450 cycles a tick
    axil_write(12'h044, 32'd449, 4'b0011);
    m_tick = 16'd449;
    model_write(5, 'h30, 32'h0001_1000, 4'hF);
    completion_to_irq(5, 5000, cycles);
    check($sformatf("TIMEOUT 1 at COAL_TICK 449 fires after %0d cycles", cycles - 1),
          cycles - 1 >= 450 && cycles - 1 <= 902);
    ack(5);

    // TIMEOUT 0 never fires
    model_write(5, 'h30, 32'h0000_1000, 4'hF);
    axil_write(12'h044, 32'd0);
    m_tick = 16'd0;
    completions(5, 1);
    repeat (300) @(posedge clk);
    read_pending(5, pending);
    check("TIMEOUT 0 leaves CPL clear", !irq[5] && pending == 1);
    ack(5);
  endtask

  // Count and timeout together
  task automatic phase_both();
    int cycles;
    int start;
    int now;
    $display("coalescing by count and timeout together");
    axil_write(12'h044, 32'd9);
    m_tick = 16'd9;
    model_write(6, 'h2C, 32'h1, 4'hF);
    model_write(6, 'h30, 32'h0005_0004, 4'hF);
    completions(6, 3);
    completion_to_irq(6, 100, cycles);
    check("count reached before the timeout raises irq at once", cycles - 1 <= 2);
    ack(6);

    // The second completion does not restart the timer
    start = 0;
    evt_cpl[6] <= 1'b1;
    @(posedge clk);
    evt_cpl[6] <= 1'b0;
    now = 1;
    repeat (20) begin
      @(posedge clk);
      now++;
    end
    evt_cpl[6] <= 1'b1;
    @(posedge clk);
    evt_cpl[6] <= 1'b0;
    now++;
    while (!irq[6] && now < 500) begin
      @(posedge clk);
      now++;
    end
    check($sformatf("timeout counts from the first of two completions (%0d cycles)", now - 1),
          now - 1 >= 50 && now - 1 <= 62);
    ack(6);
  endtask

  // An acknowledgement meeting a completion, swept over the completion's cycle
  task automatic phase_ack_race();
    int pending;
    logic [31:0] value;
    bit ok = 1;
    bit seen_after = 0;
    bit monotonic = 1;
    int races_before = ack_races;
    $display("acknowledgement racing a completion");
    model_write(6, 'h30, 32'h0000_0001, 4'hF);
    for (int k = 0; k < 10; k++) begin
      bit after;
      completions(6, 2);
      repeat (4) @(posedge clk);
      fork
        axil_write(ring_reg(6, 'h28), 32'h1, 4'hF, 2);
        begin
          repeat (k) @(posedge clk);
          evt_cpl[6] <= 1'b1;
          @(posedge clk);
          evt_cpl[6] <= 1'b0;
        end
      join
      repeat (4) @(posedge clk);
      read_pending(6, pending);
      axil_read(ring_reg(6, 'h28), value);

      // Before the acknowledgement it is cleared with the rest, after it it counts anew
      after = pending == 1;
      if (!((pending == 0 && !value[0]) || (pending == 1 && value[0]))) begin
        $display("  offset %0d: PENDING %0d with CPL %0d", k, pending, value[0]);
        ok = 0;
      end
      if (seen_after && !after) monotonic = 0;
      seen_after |= after;
      ack(6);
    end
    check("each race leaves the completion counted once", ok && monotonic && seen_after);
    check("the sweep met an acknowledgement and a completion in one cycle",
          ack_races > races_before);
  endtask

  // Settings written while completions are pending
  task automatic phase_settings();
    int pending;
    int cycles;
    logic [31:0] value;
    $display("settings changed while pending");
    axil_write(12'h044, 32'd9);
    m_tick = 16'd9;
    model_write(7, 'h2C, 32'h1, 4'hF);
    model_write(7, 'h30, 32'h0000_0008, 4'hF);
    completions(7, 3);
    repeat (10) @(posedge clk);
    check("three of eight leave irq low", !irq[7]);
    model_write(7, 'h30, 32'h0000_0002, 4'b0001);
    repeat (3) @(posedge clk);
    check("lowering COUNT below PENDING sets CPL at once", irq[7]);
    ack(7);

    model_write(7, 'h30, 32'h0032_0100, 4'hF);
    completions(7, 1);
    repeat (200) @(posedge clk);
    check("timer runs below TIMEOUT 50", !irq[7]);
    model_write(7, 'h30, 32'h0005_0100, 4'b1100);
    cycles = 0;
    while (!irq[7] && cycles < 40) begin
      @(posedge clk);
      cycles++;
    end
    check($sformatf("lowering TIMEOUT under the running timer fires without a tick (%0d)", cycles),
          irq[7] && cycles <= 2);
    ack(7);

    model_write(7, 'h30, 32'h0005_0100, 4'hF);
    completions(7, 1);
    repeat (20) @(posedge clk);
    model_write(7, 'h30, 32'h0000_0100, 4'b1100);
    repeat (200) @(posedge clk);
    read_pending(7, pending);
    check("TIMEOUT 0 written while the timer runs stops it", !irq[7] && pending == 1);
    ack(7);

    axil_write(ring_reg(7, 'h30), 32'hFFFF_FFFF);
    m_coal[7] = 32'hFFFF_1FFF;
    axil_read(ring_reg(7, 'h30), value);
    check("COAL reads COUNT and TIMEOUT with bits 15:13 zero", value == 32'hFFFF_1FFF);
    model_write(7, 'h30, 32'h0000_0001, 4'hF);
  endtask

  // Prescaler register and PENDING saturation
  task automatic phase_prescaler();
    logic [31:0] value;
    int pending;
    $display("prescaler and PENDING saturation");
    axil_write(12'h044, 32'hABCD_1234);
    axil_read(12'h044, value);
    check("COAL_TICK keeps bits 15:0", value == 32'h0000_1234);
    axil_write(12'h044, 32'h0000_5600, 4'b0010);
    axil_read(12'h044, value);
    check("COAL_TICK honors byte strobes", value == 32'h0000_5634);
    axil_write(12'h044, 32'd449);
    m_tick = 16'd449;

    model_write(3, 'h30, 32'h0000_0000, 4'hF);
    completions(3, 4100);
    read_pending(3, pending);
    axil_read(ring_reg(3, 'h28), value);
    check("PENDING saturates at 4096 and CPL is set", pending == 4096 && value[0]);
    ack(3);
    read_pending(3, pending);
    check("acknowledgement clears a saturated PENDING", pending == 0);
    model_write(3, 'h30, 32'h0000_0001, 4'hF);
  endtask

  // Push one record per cycle, as isk_ring does at a completion; push_idle ends a run of pushes
  // so that no cycle both drops and raises the valid
  task automatic push_record(int r, logic [31:0] info, logic [63:0] addr);
    record_t rec;
    rec.info = (info & 32'h3FF8_FFFF) | (32'(r) << 16);
    rec.addr = rec.info[28] ? addr : 64'd0;
    err_valid <= 1'b1;
    err_info  <= rec.info;
    err_addr  <= rec.addr;
    @(posedge clk);
    if (m_log.size() < 16) begin
      m_log.push_back(rec);
    end else begin
      m_overflow = 1;
      if (m_lost < 65535) m_lost++;
    end
  endtask

  task automatic push_idle();
    err_valid <= 1'b0;
    @(posedge clk);
  endtask

  function automatic logic [31:0] random_info();
    logic [31:0] info = $urandom;
    int statuses[4] = '{2, 11, 12, 16};
    logic [4:0] status = 5'(statuses[$urandom%4]);
    info[23:20] = status[3:0];
    info[29] = status[4];
    return info;
  endfunction

  task automatic check_log(string name);
    logic [31:0] value;
    bit ok = 1;
    for (int a = 'h30; a <= 'h3C; a += 4) begin
      axil_read(12'(a), value);
      if (value != expect_err(a)) begin
        $display("  offset %h read %h, expected %h", a, value, expect_err(a));
        ok = 0;
      end
    end
    check(name, ok);
  endtask

  task automatic pop();
    axil_write(12'h040, 32'h1);
    if (m_log.size() > 0) void'(m_log.pop_front());
  endtask

  task automatic clear_lost();
    axil_write(12'h040, 32'h2);
    m_overflow = 0;
    m_lost = 0;
  endtask

  // Error log: one record, empty pops, full log, overflow, clear and order
  task automatic phase_errlog();
    logic [31:0] value;
    bit ok;
    $display("error log");
    check_log("error log empty after reset");
    model_write(2, 'h2C, 32'h4, 4'hF);
    push_record(2, 32'h1C0C_0123, 64'h0123_4567_89AB_CDE0);
    push_idle();
    axil_read(ring_reg(2, 'h28), value);
    check("a push sets ERR of its ring", value == 32'h4 && irq == 8'h04);
    check_log("one record shows in ERR_INFO and ERR_ADDR");
    pop();
    check_log("POP empties the log");
    pop();
    check_log("POP of an empty log does nothing");
    axil_write(12'h040, 32'h1, 4'b0000);
    axil_write(ring_reg(2, 'h28), 32'h4);
    check("writing one clears ERR", irq == 0);

    for (int n = 0; n < 16; n++) push_record($urandom % RINGS, random_info(), {$urandom, $urandom});
    push_idle();
    check_log("sixteen records fill the log without loss");
    for (int n = 0; n < 3; n++) push_record($urandom % RINGS, random_info(), {$urandom, $urandom});
    push_idle();
    check_log("pushes into a full log are lost and counted");
    push_record(5, random_info(), 64'd0);
    push_idle();
    axil_read(ring_reg(5, 'h28), value);
    check("a lost record still sets ERR of its ring", value[2]);
    axil_write(ring_reg(5, 'h28), 32'h4);
    clear_lost();
    check_log("CLEAR resets OVERFLOW and the lost count and keeps the records");
    ok = 1;
    for (int n = 0; n < 16; n++) begin
      for (int a = 'h30; a <= 'h3C; a += 4) begin
        axil_read(12'(a), value);
        if (value != expect_err(a)) ok = 0;
      end
      axil_write(12'h040, n == 7 ? 32'h3 : 32'h1);
      void'(m_log.pop_front());
    end
    check_log("records leave in push order");
    check("every record read back in order", ok);
    for (int r = 0; r < RINGS; r++) axil_write(ring_reg(r, 'h28), 32'h4);
    model_write(2, 'h2C, 32'h0, 4'hF);
  endtask

  // A push meeting a POP of a full log, swept over the push's cycle
  task automatic phase_push_pop();
    logic [31:0] value;
    bit ok = 1;
    bit seen_kept = 0;
    bit monotonic = 1;
    int races_before = pop_races;
    $display("push and POP in one cycle");
    for (int k = 0; k < 10; k++) begin
      record_t rec;
      bit kept;
      for (int n = m_log.size(); n < 16; n++) push_record(1, random_info(), {$urandom, $urandom});
      push_idle();
      rec.info = random_info() & 32'h3FF8_FFFF | 32'h0001_0000;
      rec.addr = rec.info[28] ? {$urandom, $urandom} : 64'd0;
      fork
        axil_write(12'h040, 32'h1, 4'hF, 2);
        begin
          repeat (k) @(posedge clk);
          err_valid <= 1'b1;
          err_info  <= rec.info;
          err_addr  <= rec.addr;
          @(posedge clk);
          err_valid <= 1'b0;
        end
      join
      repeat (2) @(posedge clk);
      axil_read(12'h030, value);

      // Pushed first it is lost into the full log; with or after the pop it is kept
      void'(m_log.pop_front());
      kept = value == 32'h0000_0010;
      if (kept) begin
        m_log.push_back(rec);
      end else if (value == 32'h0001_010F) begin
        m_overflow = 1;
        m_lost = 1;
      end else begin
        $display("  offset %0d: ERR_STATUS %h", k, value);
        ok = 0;
      end
      if (seen_kept && !kept) monotonic = 0;
      seen_kept |= kept;
      check_log($sformatf("log contents after the race at offset %0d", k));
      clear_lost();
    end
    check("a push with a POP of a full log loses nothing", ok && monotonic && seen_kept);
    check("the sweep met a push and a POP in one cycle", pop_races > races_before);
    while (m_log.size() > 0) pop();
  endtask

  // Edges where s_axil took the last ERR_CTRL address and data, and the cycle of the last push
  longint edge_index = 0;
  longint ctrl_aw_edge = -1;
  longint ctrl_w_edge = -1;
  longint push_cycle = -1;

  always @(posedge clk) begin
    edge_index <= edge_index + 1;
    if (awvalid && awready && awaddr == 12'h040) ctrl_aw_edge <= edge_index;
    if (wvalid && wready) ctrl_w_edge <= edge_index;
    if (err_valid) push_cycle <= edge_index - 1;
  end

  // Push the same record of ring r in each of count cycles into a full log
  task automatic lose(int r, int count, logic [31:0] info);
    err_valid <= 1'b1;
    err_info  <= (info & 32'h3FF8_FFFF) | (32'(r) << 16);
    err_addr  <= 64'd0;
    repeat (count) @(posedge clk);
    err_valid <= 1'b0;
    @(posedge clk);
    m_overflow = 1;
    m_lost = m_lost + count > 65535 ? 65535 : m_lost + count;
  endtask

  task automatic fill_log();
    for (int n = m_log.size(); n < 16; n++) begin
      push_record($urandom % RINGS, random_info(), {$urandom, $urandom});
    end
    push_idle();
  endtask

  // The lost count saturates at 65535 and only CLEAR restarts it
  task automatic phase_lost_saturation();
    logic [31:0] value;
    logic [31:0] info = 32'h00B0_0000;
    bit ok = 1;
    bit seen_before = 0;
    bit seen_with = 0;
    $display("lost count saturation");
    for (int r = 0; r < RINGS; r++) axil_write(ring_reg(r, 'h28), 32'h4);
    fill_log();
    check_log("the log is full before the losses");

    // Up to the limit one record at a time, then far past it
    lose(3, 65534, info);
    check_log("65534 lost records count 65534");
    lose(3, 1, info);
    check_log("the 65535th lost record reaches the limit");
    lose(3, 1, info);
    check_log("the 65536th lost record leaves the count at 65535");
    lose(5, 131072 + 7, info);
    check_log("131079 more lost records leave the count at 65535");
    axil_read(ring_reg(3, 'h28), value);
    ok &= value[2];
    axil_read(ring_reg(5, 'h28), value);
    ok &= value[2];
    check("records lost past the limit set ERR of their rings", ok);

    // Room made by a POP keeps the next record and loses the one after
    pop();
    check_log("a POP of a saturated log leaves the lost count at 65535");
    push_record(6, random_info(), {$urandom, $urandom});
    push_idle();
    check_log("a record pushed after the POP is kept with the count at 65535");
    push_record(6, random_info(), {$urandom, $urandom});
    push_idle();
    check_log("a record lost into the full log again leaves the count at 65535");

    // CLEAR of the saturated count, with the records kept
    clear_lost();
    check_log("CLEAR of a saturated count zeroes it and OVERFLOW and keeps the records");
    ok = 1;
    for (int n = 0; n < 16; n++) begin
      for (int a = 'h30; a <= 'h3C; a += 4) begin
        axil_read(12'(a), value);
        if (value != expect_err(a)) ok = 0;
      end
      pop();
    end
    check("the records pushed before the losses leave in push order", ok);
    fill_log();

    // A loss in the cycle before, of and after a CLEAR of the saturated count
    for (int k = -1; k <= 1; k++) begin
      longint clear_cycle;
      longint loss_cycle;
      lose(2, 65536, info);
      check_log($sformatf("saturated again before CLEAR race %0d", k));
      awaddr  <= 12'h040;
      wdata   <= 32'h2;
      wstrb   <= 4'hF;
      awvalid <= 1'b1;
      wvalid  <= 1'b1;
      fork
        begin
          repeat (k + 1) @(posedge clk);
          err_valid <= 1'b1;
          err_info  <= info | 32'h0007_0000;
          @(posedge clk);
          err_valid <= 1'b0;
        end
        begin
          bit aw_done = 0;
          bit w_done = 0;
          while (!(aw_done && w_done)) begin
            @(posedge clk);
            if (awvalid && awready) begin
              aw_done = 1;
              awvalid <= 1'b0;
            end
            if (wvalid && wready) begin
              w_done = 1;
              wvalid <= 1'b0;
            end
          end
          bready <= 1'b1;
          do @(posedge clk); while (!bvalid);
          bready <= 1'b0;
        end
      join
      repeat (2) @(posedge clk);

      // The CLEAR acts in the cycle that begins at the edge taking its address and data
      clear_cycle = ctrl_aw_edge > ctrl_w_edge ? ctrl_aw_edge : ctrl_w_edge;
      loss_cycle = push_cycle;
      $display("  loss in cycle %0d of the CLEAR", loss_cycle - clear_cycle);
      if (loss_cycle < clear_cycle) begin
        seen_before = 1;
        m_overflow = 0;
        m_lost = 0;
      end else begin
        seen_with |= loss_cycle == clear_cycle;
        m_overflow = 1;
        m_lost = 1;
      end
      check_log($sformatf("loss %0d cycles from a CLEAR of the saturated count",
                          loss_cycle - clear_cycle));
      clear_lost();
    end
    check("the CLEAR race met a loss before and in the CLEAR cycle", seen_before && seen_with);
    while (m_log.size() > 0) pop();
    for (int r = 0; r < RINGS; r++) axil_write(ring_reg(r, 'h28), 32'h4);
  endtask

  // Offer a write with its address and data together, and a read that s_axil takes edge_after
  // edges after the edge that takes the write (0: the same edge)
  task automatic write_read_at(logic [11:0] waddr, logic [31:0] data, logic [3:0] strb,
                               logic [11:0] raddr, int edge_after, output logic [31:0] value,
                               output bit on_time);
    bit aw_done = 0;
    bit w_done = 0;
    bit ar_done = 0;
    int t = 0;
    int taken = -1;
    int accepted = -1;
    awaddr  <= waddr;
    wdata   <= data;
    wstrb   <= strb;
    awvalid <= 1'b1;
    wvalid  <= 1'b1;
    araddr  <= raddr;
    if (edge_after == 0) arvalid <= 1'b1;
    while (!(aw_done && w_done && ar_done)) begin
      @(posedge clk);
      t++;
      if (awvalid && awready) begin
        aw_done = 1;
        awvalid <= 1'b0;
      end
      if (wvalid && wready) begin
        w_done = 1;
        wvalid <= 1'b0;
      end
      if (arvalid && arready) begin
        ar_done  = 1;
        accepted = t;
        arvalid <= 1'b0;
      end
      if (aw_done && w_done && taken < 0) taken = t;
      if (taken >= 0 && !ar_done && t == taken + edge_after - 1) arvalid <= 1'b1;
    end
    rready <= 1'b1;
    do @(posedge clk); while (!rvalid);
    value = rdata;
    rready <= 1'b0;
    bready <= 1'b1;
    do @(posedge clk); while (!bvalid);
    bready <= 1'b0;
    @(posedge clk);
    on_time = taken >= 0 && accepted == taken + edge_after;
  endtask

  // Check a read placed against a write, which returns the value before the write at edges 0 and 1
  // and the value after it from edge 2
  function automatic bit edge_ok(string what, int edge_after, logic [31:0] value, bit on_time,
                                 logic [31:0] old_value, logic [31:0] new_value);
    logic [31:0] want = edge_after <= 1 ? old_value : new_value;
    string late = "";
    if (on_time && value == want) return 1;
    if (!on_time) late = " (read not taken at that edge)";
    $display("  %s, read at edge %0d: %h, expected %h%s", what, edge_after, value, want, late);
    return 0;
  endfunction

  // Read registers at the edge of a write and at the two edges after it
  task automatic phase_read_edges();
    logic [31:0] value;
    logic [31:0] old_value;
    logic [31:0] new_value;
    bit on_time;
    bit ok;
    int reads;
    int offsets[6] = '{'h00, 'h0C, 'h14, 'h18, 'h2C, 'h30};
    logic [31:0] info = 32'h00B0_0000;
    $display("reads at the edges around a register write");

    // Read back ring registers, COAL_TICK and LONG_LIMIT at each edge
    ok = 1;
    reads = 0;
    for (int n = 0; n < 24; n++) begin
      int r = $urandom % RINGS;
      int offset = offsets[n%6];
      int edge_after = (n / 6) % 3;
      logic [31:0] data = $urandom & 32'hFFFF_FFF0;
      logic [11:0] addr = ring_reg(r, offset);
      old_value = expect_value(addr);
      model_update(r, offset, data, 4'hF);
      new_value = expect_value(addr);
      write_read_at(addr, data, 4'hF, addr, edge_after, value, on_time);
      ok &= edge_ok($sformatf("ring %0d offset %h", r, offset), edge_after, value, on_time, old_value,
                    new_value);
      reads++;
    end
    for (int edge_after = 0; edge_after < 3; edge_after++) begin
      logic [31:0] data = 32'(100 + 17 * edge_after);
      old_value = expect_value(12'h044);
      m_tick = 16'(data);
      write_read_at(12'h044, data, 4'hF, 12'h044, edge_after, value, on_time);
      ok &= edge_ok("COAL_TICK", edge_after, value, on_time, old_value, {16'd0, m_tick});
      data = 32'(5 + 3 * edge_after);
      old_value = expect_value(12'h048);
      m_long_limit = 4'(data);
      write_read_at(12'h048, data, 4'hF, 12'h048, edge_after, value, on_time);
      ok &= edge_ok("LONG_LIMIT", edge_after, value, on_time, old_value, {28'd0, m_long_limit});
      reads += 2;
    end
    axil_write(12'h044, 32'd449);
    m_tick = 16'd449;
    limit_write(32'h4);
    for (int r = 0; r < RINGS; r++) begin
      model_write(r, 'h14, 32'h0, 4'hF);
      model_write(r, 'h2C, 32'h0, 4'hF);
      model_write(r, 'h30, 32'h0000_0001, 4'hF);
    end
    check($sformatf("%0d register reads at the write's edge and the two after it", reads), ok);

    // Acknowledge, reading IRQ, PENDING and IRQ_STATUS at each edge
    ok = 1;
    model_write(3, 'h30, 32'h0000_0001, 4'hF);
    model_write(3, 'h2C, 32'h1, 4'hF);
    for (int n = 0; n < 9; n++) begin
      int edge_after = n % 3;
      logic [11:0] targets[3] = '{ring_reg(3, 'h28), ring_reg(3, 'h34), 12'h020};
      logic [11:0] addr = targets[n/3];
      int pending = 1 + n % 2;
      completions(3, pending);
      repeat (4) @(posedge clk);
      old_value = addr == 12'h020 ? {24'd0, irq} : addr == ring_reg(3, 'h28) ? 32'h1 : 32'(pending);
      new_value = addr == 12'h020 ? old_value & ~32'h08 : 0;
      ok &= irq[3];
      write_read_at(ring_reg(3, 'h28), 32'h1, 4'hF, addr, edge_after, value, on_time);
      ok &= edge_ok($sformatf("acknowledgement, offset %h", addr), edge_after, value, on_time,
                    old_value, new_value);
    end
    check("IRQ, PENDING and IRQ_STATUS at the edges of an acknowledgement", ok);
    model_write(3, 'h2C, 32'h0, 4'hF);

    // Pop a full log with records lost, reading each ERR register at each edge
    ok = 1;
    reads = 0;
    for (int r = 0; r < RINGS; r++) axil_write(ring_reg(r, 'h28), 32'h4);
    fill_log();
    lose(4, 2, info);
    for (int n = 0; n < 12; n++) begin
      logic [11:0] addr = 12'(32'h30 + 4 * (n % 4));
      int edge_after = n / 4;
      old_value = expect_err(int'(addr));
      void'(m_log.pop_front());
      new_value = expect_err(int'(addr));
      write_read_at(12'h040, 32'h1, 4'hF, addr, edge_after, value, on_time);
      ok &= edge_ok($sformatf("POP, offset %h", addr), edge_after, value, on_time, old_value, new_value);
      reads++;
    end

    // Pop the last record, which leaves ERR_INFO zero from the second edge
    while (m_log.size() > 1) pop();
    for (int edge_after = 1; edge_after < 3; edge_after++) begin
      push_record(2, random_info(), {$urandom, $urandom});
      push_idle();
      while (m_log.size() > 1) pop();
      old_value = expect_err('h34);
      void'(m_log.pop_front());
      write_read_at(12'h040, 32'h1, 4'hF, 12'h034, edge_after, value, on_time);
      ok &= edge_ok("POP of the last record, ERR_INFO", edge_after, value, on_time, old_value, 0);
      reads++;
    end
    check($sformatf("%0d ERR reads at the edges of a POP", reads), ok);

    // Clear, and pop with a clear, a log with records lost
    ok = 1;
    for (int n = 0; n < 6; n++) begin
      int edge_after = n % 3;
      logic [31:0] ctrl = n < 3 ? 32'h2 : 32'h3;
      fill_log();
      lose(4, 1 + n, info);
      old_value = expect_err('h30);
      m_overflow = 0;
      m_lost = 0;
      if (ctrl[0]) void'(m_log.pop_front());
      new_value = expect_err('h30);
      write_read_at(12'h040, ctrl, 4'hF, 12'h030, edge_after, value, on_time);
      ok &= edge_ok($sformatf("ERR_CTRL %0h, ERR_STATUS", ctrl), edge_after, value, on_time, old_value,
                    new_value);
    end
    check("ERR_STATUS at the edges of a CLEAR and of a POP with CLEAR", ok);
    while (m_log.size() > 0) pop();
    clear_lost();
    check_log("the log is empty after the edge reads");
    for (int r = 0; r < RINGS; r++) axil_write(ring_reg(r, 'h28), 32'h4);
  endtask

  // Write with address and data together, and return the edges from the one that took the write
  // to the one that sampled the command, which is 1 for a command in the write's own cycle
  task automatic command_lag(logic [11:0] addr, logic [31:0] data, command_t cmd,
                             logic [RINGS-1:0] rings, output bit ok);
    int count_before = cmd_count[cmd];
    int taken;
    int lag;
    axil_write(addr, data, 4'hF, 2);
    repeat (3) @(posedge clk);
    taken = aw_edge > w_edge ? aw_edge : w_edge;
    lag = cmd_edge[cmd] - taken;
    ok = cmd_count[cmd] == count_before + 1 && lag == 1 && cmd_rings[cmd] == rings;
    if (!ok) begin
      $display("  %s: %0d pulses, edge %0d after the write's edge, rings %b", cmd.name(),
               cmd_count[cmd] - count_before, lag, cmd_rings[cmd]);
    end
  endtask

  // Act on each command at the next edge, as the ring, context and key units do
  bit units_on = 0;

  task automatic unit_models();
    while (units_on) begin
      @(posedge clk);
      for (int r = 0; r < RINGS; r++) begin
        if (ctl_enable_set[r]) sts_state[r*2+:2] <= 2'd1;
        if (ctl_enable_clr[r] || ctl_abort[r]) sts_state[r*2+:2] <= 2'd0;
        if (ctl_idx_clear[r]) begin
          sts_fetch[r*IDX_W+:IDX_W] <= '0;
          sts_comp[r*IDX_W+:IDX_W]  <= '0;
        end
      end
      for (int k = 0; k < 16; k++) if (inval_valid && inval_mask[k]) ctx_state[k*2+:2] <= 2'd0;
      if (zeroize_f) begin
        key_valid <= '0;
        key_busy  <= 1'b1;
      end
      if (key_err_clear_f) begin
        key_msg_err    <= 1'b0;
        key_err_reason <= '0;
        key_err_count  <= '0;
        key_err_slot   <= '0;
      end
    end
  endtask

  // Commands act in the cycle of their write, and their results show at the second edge after it
  task automatic phase_command_timing();
    logic [31:0] value;
    logic [31:0] old_value;
    logic [31:0] new_value;
    bit on_time;
    bit ok;
    bit all_ok;
    $display("command timing");
    sts_state = '0;
    sts_inflight = '0;

    // Each command in its write's cycle
    all_ok = 1;
    model_update(5, 'h14, 32'h0000_0001, 4'hF);
    command_lag(ring_reg(5, 'h14), 32'h0000_0001, CMD_SET, 8'h20, ok);
    all_ok &= ok;
    model_update(5, 'h14, 32'h0000_0000, 4'hF);
    command_lag(ring_reg(5, 'h14), 32'h0000_0000, CMD_CLR, 8'h20, ok);
    all_ok &= ok;
    command_lag(ring_reg(6, 'h14), 32'h0000_0002, CMD_ABORT, 8'h40, ok);
    all_ok &= ok;
    model_update(6, 'h14, 32'h0000_0002, 4'hF);
    model_update(2, 'h10, 32'd64, 4'hF);
    command_lag(ring_reg(2, 'h10), 32'd64, CMD_CLEAR, 8'h04, ok);
    all_ok &= ok;
    command_lag(12'h018, 32'h0000_0300, CMD_INVAL, '0, ok);
    all_ok &= ok;
    full_build = 1;
    @(posedge clk);
    command_lag(12'h054, 32'h1, CMD_ZEROIZE, '0, ok);
    all_ok &= ok;
    command_lag(12'h054, 32'h2, CMD_KEY_CLEAR, '0, ok);
    all_ok &= ok;
    full_build = 0;
    @(posedge clk);
    check("every command pulses in the cycle of its write", all_ok);

    // Results read at the write's edge and the two after it
    units_on = 1;
    fork
      unit_models();
    join_none
    all_ok = 1;
    for (int edge_after = 0; edge_after < 3; edge_after++) begin
      int r = 3 + edge_after;
      logic [31:0] ctrl = edge_after == 1 ? 32'h0000_0002 : 32'h0000_0000;
      model_update(r, 'h14, 32'h0000_0001, 4'hF);
      write_read_at(ring_reg(r, 'h14), 32'h0000_0001, 4'hF, ring_reg(r, 'h14), edge_after, value,
                    on_time);
      all_ok &= edge_ok(
          $sformatf("ENABLE set, CTRL of ring %0d", r), edge_after, value, on_time, 0, 32'h1
      );
      old_value = expect_value(ring_reg(r, 'h24));
      model_update(r, 'h14, ctrl, 4'hF);
      write_read_at(ring_reg(r, 'h14), ctrl, 4'hF, ring_reg(r, 'h24), edge_after, value, on_time);
      new_value = old_value & ~32'h3;
      all_ok &= edge_ok(
          $sformatf("stop, STATUS of ring %0d", r), edge_after, value, on_time, old_value, new_value
      );
    end
    check("ENABLE and STATUS at the edges of CTRL writes", all_ok);

    all_ok = 1;
    for (int edge_after = 0; edge_after < 3; edge_after++) begin
      int r = edge_after;
      sts_fetch[r*IDX_W+:IDX_W] = 13'h1005 + 13'(edge_after);
      sts_comp[r*IDX_W+:IDX_W]  = 13'h1003;
      @(posedge clk);
      old_value = expect_value(ring_reg(r, 'h1C));
      model_update(r, 'h10, 32'd32, 4'hF);
      write_read_at(ring_reg(r, 'h10), 32'd32, 4'hF, ring_reg(r, 'h1C), edge_after, value, on_time);
      all_ok &= edge_ok(
          $sformatf("SIZE, FETCH of ring %0d", r), edge_after, value, on_time, old_value, 0
      );
      sts_comp[r*IDX_W+:IDX_W] = 13'h1003;
      @(posedge clk);
      old_value = expect_value(ring_reg(r, 'h20));
      write_read_at(ring_reg(r, 'h10), 32'd32, 4'hF, ring_reg(r, 'h20), edge_after, value, on_time);
      all_ok &= edge_ok(
          $sformatf("SIZE, COMP of ring %0d", r), edge_after, value, on_time, old_value, 0
      );
    end
    check("FETCH and COMP at the edges of an accepted SIZE write", all_ok);

    all_ok = 1;
    for (int edge_after = 0; edge_after < 3; edge_after++) begin
      ctx_state = 32'hAAAA_AAAA;
      @(posedge clk);
      old_value = ctx_state;
      new_value = old_value & ~(32'h3 << (4 * edge_after));
      write_read_at(12'h018, 32'h1 << (2 * edge_after), 4'hF, 12'h010, edge_after, value, on_time);
      all_ok &= edge_ok("CTX_INVAL, CTX_STATE", edge_after, value, on_time, old_value, new_value);
    end
    check("CTX_STATE at the edges of a CTX_INVAL write", all_ok);

    all_ok = 1;
    full_build = 1;
    for (int edge_after = 0; edge_after < 3; edge_after++) begin
      key_valid = 32'h0000_1000;
      key_busy  = 1'b0;
      @(posedge clk);
      write_read_at(12'h054, 32'h1, 4'hF, 12'h050, edge_after, value, on_time);
      all_ok &= edge_ok("ZEROIZE, KEY_VALID", edge_after, value, on_time, 32'h0000_1000, 0);
      key_busy = 1'b0;
      @(posedge clk);
      write_read_at(12'h054, 32'h1, 4'hF, 12'h058, edge_after, value, on_time);
      all_ok &= edge_ok("ZEROIZE, KEY_STATUS", edge_after, value, on_time, 0, 32'h1);
      key_busy = 1'b0;
      key_msg_err = 1'b1;
      key_err_reason = 3'd2;
      key_err_count = 8'd3;
      key_err_slot = 8'h21;
      @(posedge clk);
      write_read_at(12'h054, 32'h2, 4'hF, 12'h058, edge_after, value, on_time);
      all_ok &= edge_ok("CLEAR, KEY_STATUS", edge_after, value, on_time, 32'h0021_0322, 0);
    end
    full_build = 0;
    units_on   = 0;
    repeat (2) @(posedge clk);
    check("KEY_VALID and KEY_STATUS at the edges of ZEROIZE and CLEAR", all_ok);
    key_valid = '0;
    key_busy  = 1'b0;
    ctx_state = '0;
    sts_fetch = '0;
    sts_comp  = '0;
  endtask

  // Key registers in build F and their absence in build V
  task automatic phase_key();
    logic [31:0] value;
    int zeroize_before;
    int clear_before;
    $display("key registers");
    key_valid = $urandom;
    key_busy = 1'b1;
    key_msg_err = 1'b1;
    key_err_reason = 3'd5;
    key_err_count = 8'hA7;
    key_err_slot = 8'h3C;
    full_build = 1;
    @(posedge clk);
    axil_read(12'h050, value);
    check("KEY_VALID reads the valid bits in build F", value == key_valid);
    axil_read(12'h058, value);
    check("KEY_STATUS packs BUSY, MSG_ERR, reason, count and slot", value == 32'h003C_A753);
    key_busy = 1'b0;
    key_msg_err = 1'b0;
    axil_read(12'h058, value);
    check("KEY_STATUS follows the key unit", value == 32'h003C_A750);
    axil_read(12'h008, value);
    check("BUILD reads the full build", value == 32'h1010_0801);

    zeroize_before = zeroize_pulses[1];
    clear_before   = key_clear_pulses[1];
    axil_write(12'h054, 32'h1);
    repeat (2) @(posedge clk);
    check("ZEROIZE pulses zeroize once",
          zeroize_pulses[1] == zeroize_before + 1 && key_clear_pulses[1] == clear_before);
    axil_write(12'h054, 32'h2);
    repeat (2) @(posedge clk);
    check("CLEAR pulses key_err_clear once",
          zeroize_pulses[1] == zeroize_before + 1 && key_clear_pulses[1] == clear_before + 1);
    axil_write(12'h054, 32'h3);
    axil_write(12'h054, 32'h3, 4'b1110);
    axil_write(12'h054, 32'h0);
    repeat (2) @(posedge clk);
    check("both bits pulse both, and a write without byte 0 pulses none",
          zeroize_pulses[1] == zeroize_before + 2 && key_clear_pulses[1] == clear_before + 2);
    axil_read(12'h054, value);
    check("KEY_CTRL reads zero", value == 0);
    full_build = 0;
    @(posedge clk);

    axil_read(12'h050, value);
    check("KEY_VALID reads zero in build V", value == 0);
    axil_read(12'h058, value);
    check("KEY_STATUS reads zero in build V", value == 0);
    axil_write(12'h054, 32'h3);
    repeat (2) @(posedge clk);
    check("KEY_CTRL pulses nothing in build V", zeroize_pulses[0] == 0 && key_clear_pulses[0] == 0);
  endtask

  // Long-slot registers: LONG_LIMIT clamp and strobes, LONG_USED, CTRL LONG
  task automatic phase_long();
    logic [31:0] value;
    bit ok = 1;
    $display("long-slot registers");
    limit_write(32'h0);
    axil_read(12'h048, value);
    check("LONG_LIMIT write of 0 reads 1", value == 32'd1 && long_limit == 4'd1);
    limit_write(32'hF);
    axil_read(12'h048, value);
    check("LONG_LIMIT write of 15 reads 15", value == 32'd15 && long_limit == 4'd15);
    limit_write(32'hFFFF_FFF7);
    axil_read(12'h048, value);
    check("LONG_LIMIT keeps bits 3:0 only", value == 32'd7 && long_limit == 4'd7);
    limit_write(32'h0000_0002, 4'b1110);
    axil_read(12'h048, value);
    check("LONG_LIMIT write without byte 0 changes nothing", value == 32'd7);
    limit_write(32'hFFFF_FF10, 4'b0001);
    axil_read(12'h048, value);
    check("LONG_LIMIT byte 0 of 0x10 stores 1", value == 32'd1 && long_limit == 4'd1);
    for (int n = 1; n <= 15; n++) begin
      limit_write(32'(n), 4'hF);
      axil_read(12'h048, value);
      if (value != 32'(n) || long_limit != 4'(n)) ok = 0;
    end
    check("LONG_LIMIT holds every value from 1 to 15", ok);

    ok = 1;
    foreach (long_used_values[k]) begin
      long_used = long_used_values[k];
      axil_read(12'h04C, value);
      if (value != {27'd0, long_used_values[k]}) ok = 0;
    end
    axil_write(12'h04C, 32'hFFFF_FFFF);
    axil_read(12'h04C, value);
    check("LONG_USED reads the ring count and ignores writes",
          ok && value == {27'd0, long_used} && long_limit == m_long_limit);

    clear_seen();
    model_write(6, 'h14, 32'h0000_0020, 4'hF);
    axil_read(ring_reg(6, 'h14), value);
    check("CTRL LONG reads back and drives ring_long",
          value == 32'h0000_0020 && ring_long == 8'h40 && seen_clr == 8'h40);
    model_write(6, 'h14, 32'h0000_0010, 4'b0010);
    check("CTRL LONG needs byte 0", ring_long == 8'h40 && cfg_matches());
    model_write(6, 'h14, 32'h0000_0010, 4'hF);
    check("CTRL LONG clears with LEVEL set", ring_long == 8'h00 && cfg_level[6] && cfg_matches());
    model_write(6, 'h14, 32'h0000_0000, 4'hF);
    limit_write(32'h4);
  endtask

  initial begin
    logic [31:0] value;
    int seed = 1;
    bit ok;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("isk_regs unit test, seed %0d", seed);
    clear_seen();
    inval_pulses = 0;
    response_error = 0;
    awvalid = 0;
    wvalid = 0;
    arvalid = 0;
    bready = 0;
    rready = 0;
    awaddr = 0;
    araddr = 0;
    wdata = 0;
    wstrb = 0;

    // Reset values
    $display("reset values");
    do_reset(5);
    ok = 1;
    for (int n = 0; n < 3; n++) begin
      @(posedge clk);
      if (!rst_n && (awready || wready || arready)) ok = 0;
    end
    check_all("reset values of every offset");
    check("configuration outputs at reset", cfg_matches() && irq == 0);
    check("no control pulse out of reset", !reset_pulse);

    // Random writes with strobes
    $display("random writes with byte strobes");
    for (int n = 0; n < 400; n++) begin
      int r = $urandom % RINGS;
      int offsets[9] = '{'h00, 'h04, 'h08, 'h0C, 'h10, 'h14, 'h18, 'h2C, 'h30};
      int offset = offsets[$urandom%9];
      logic [3:0] strb = 4'($urandom);
      if (offset == 'h14) begin
        // keep the pulses quiet here; CTRL pulses are tested below
        model_write(r, offset, $urandom & 32'hFFFF_FFF0, strb);
      end else begin
        model_write(r, offset, $urandom, strb);
      end
      if (n % 20 == 0) limit_write($urandom, 4'($urandom));
      if (n % 40 == 0) begin
        logic [31:0] tick = $urandom;
        axil_write(12'h044, tick, strb);
        m_tick = 16'(merge({16'd0, m_tick}, tick, strb));
      end
      if (n % 50 == 0) begin
        for (int k = 0; k < RINGS; k++) begin
          sts_state[k*2+:2] = 2'($urandom % 3);
          sts_inflight[k*5+:5] = ($urandom % 2) ? 5'd0 : 5'($urandom);
        end
        long_used = 5'($urandom % 17);
        sts_fetch = {RINGS{13'($urandom)}};
        sts_comp = {RINGS{13'($urandom)}};
        ctx_state = $urandom;
        ctx_busy = 16'($urandom);
        inval_refused = 16'($urandom);
      end
    end
    @(posedge clk);
    check_all("read back after random writes");
    check("configuration outputs follow the registers", cfg_matches());
    for (int r = 0; r < RINGS; r++) model_write(r, 'h30, 32'h0000_0001, 4'hF);
    axil_write(12'h044, 32'd449);
    m_tick = 16'd449;

    // SIZE clamp and protection
    $display("SIZE clamp and write protection");
    sts_state = '0;
    sts_inflight = '0;
    clear_seen();
    begin
      int values[6] = '{0, 1, 3, 4096, 5000, 8191};
      int expect_size[6] = '{2, 2, 3, 4096, 4096, 4096};
      ok = 1;
      for (int n = 0; n < 6; n++) begin
        axil_write(ring_reg(3, 'h18), 32'h5);
        axil_write(ring_reg(3, 'h10), values[n]);
        axil_read(ring_reg(3, 'h10), value);
        if (value != expect_size[n]) ok = 0;
        axil_read(ring_reg(3, 'h18), value);
        if (value != 0) ok = 0;
      end
      m_size[3] = 13'd4096;
      m_prod[3] = 0;
      check("SIZE clamps to 2..4096 and clears PROD", ok);
      check("accepted SIZE write pulses idx_clear", seen_clear == 8'h08);
    end
    clear_seen();
    sts_state[3*2+:2] = 2'd1;
    axil_write(ring_reg(3, 'h10), 32'd7);
    axil_write(ring_reg(3, 'h00), 32'hABCD_EF00);
    sts_state[3*2+:2] = 2'd0;
    sts_inflight[3*5+:5] = 5'd1;
    axil_write(ring_reg(3, 'h10), 32'd9);
    axil_write(ring_reg(3, 'h0C), 32'h1234_5678);
    sts_inflight[3*5+:5] = 5'd0;
    axil_read(ring_reg(3, 'h10), value);
    check("SIZE and bases ignored while running or outstanding",
          value == 4096 && seen_clear == 0 && cfg_matches());

    // CTRL pulses and ENABLE from the ring state
    $display("CTRL pulses");
    clear_seen();
    axil_write(ring_reg(5, 'h14), 32'h0000_7311);
    m_ctrl[5] = 16'h7310;
    check("ENABLE write pulses enable_set", seen_set == 8'h20 && seen_clr == 0);
    sts_state[5*2+:2] = 2'd1;
    axil_read(ring_reg(5, 'h14), value);
    check("CTRL reads ENABLE from the running state", value == 32'h0000_7311);
    check("CTRL fields drive level, weight and limit", cfg_matches());
    clear_seen();
    axil_write(ring_reg(5, 'h14), 32'h0000_7312);
    axil_read(ring_reg(5, 'h14), value);
    check("ABORT pulses abort and reads as zero",
          seen_abort == 8'h20 && seen_clr == 8'h20 && value[1] == 0);
    sts_state[5*2+:2] = 2'd0;

    // Interrupts
    $display("interrupts");
    axil_write(ring_reg(2, 'h2C), 32'h3);
    m_irq_en[2] = 3'b011;
    @(posedge clk);
    evt_cpl[2] <= 1'b1;
    @(posedge clk);
    evt_cpl[2] <= 1'b0;
    repeat (2) @(posedge clk);
    check("CPL event raises irq", irq == 8'h04);
    axil_read(ring_reg(2, 'h28), value);
    check("IRQ reads CPL", value == 32'h1);
    axil_read(12'h020, value);
    check("IRQ_STATUS reads the level", value == 32'h04);
    evt_cpl_error[2] <= 1'b1;
    @(posedge clk);
    evt_cpl_error[2] <= 1'b0;
    axil_write(ring_reg(2, 'h28), 32'h1);
    axil_read(ring_reg(2, 'h28), value);
    check("write one clears CPL and keeps CPL_ERR", value == 32'h2 && irq == 8'h04);
    axil_write(ring_reg(2, 'h2C), 32'h1);
    m_irq_en[2] = 3'b001;
    @(posedge clk);
    check("IRQ_EN masks the level", irq == 8'h00);
    axil_write(ring_reg(2, 'h28), 32'h2);
    axil_read(ring_reg(2, 'h28), value);
    check("write one clears CPL_ERR", value == 0);

    // Context registers
    $display("context registers");
    ctx_state = 32'h9876_5432;
    ctx_busy = 16'h00F0;
    inval_refused = 16'h0030;
    axil_write(12'h018, 32'hFFFF_00FF, 4'b0011);
    @(posedge clk);
    check("CTX_INVAL pulses the mask", inval_pulses == 1 && last_inval_mask == 16'h00FF);
    axil_read(12'h01C, value);
    check("CTX_REFUSED reads the refused mask", value == 32'h0030);
    axil_read(12'h010, value);
    check("CTX_STATE reads the context states", value == 32'h9876_5432);

    // Coalescing, error log and key registers
    phase_count();
    phase_timeout();
    phase_both();
    phase_ack_race();
    phase_settings();
    phase_prescaler();
    phase_errlog();
    phase_push_pop();
    phase_lost_saturation();
    phase_read_edges();
    phase_command_timing();
    phase_key();
    phase_long();
    check_all("registers after the coalescing, error log, key and long-slot phases");

    // Reset in mid-activity, then an access in the first cycle after reset
    $display("reset in mid-activity");
    axil_write(12'h044, 32'd3);
    model_write(1, 'h30, 32'h0002_0005, 4'hF);
    model_write(1, 'h2C, 32'h7, 4'hF);
    for (int n = 0; n < 18; n++) push_record(1, random_info(), {$urandom, $urandom});
    push_idle();
    completions(1, 6);
    completions(1, 1, 1);
    fork
      completions(1, 40);
      begin
        repeat (3) @(posedge clk);
        err_valid <= 1'b1;
        err_info  <= 32'h00C1_0000;
        awaddr    <= ring_reg(1, 'h18);
        awvalid   <= 1'b1;
        wdata     <= 32'h0000_0ABC;
        wstrb     <= 4'hF;
        @(posedge clk);
        awvalid <= 1'b0;
        rst_n   <= 1'b0;
      end
    join
    err_valid <= 1'b0;
    ok = 1;
    repeat (3) begin
      @(posedge clk);
      if (awready || wready || arready || irq != 0) ok = 0;
    end
    awaddr  <= ring_reg(1, 'h2C);
    awvalid <= 1'b1;
    wvalid  <= 1'b1;
    wdata   <= 32'h2;
    araddr  <= 12'h000;
    arvalid <= 1'b1;
    rst_n   <= 1'b1;
    reset_model();
    @(posedge clk);
    if (awready || wready || arready) ok = 0;
    check("no ready and no irq while in reset", ok);
    @(posedge clk);
    check("first access after reset accepted", awready && wready && arready);
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    arvalid <= 1'b0;
    rready  <= 1'b1;
    bready  <= 1'b1;
    repeat (3) @(posedge clk);
    rready <= 1'b0;
    bready <= 1'b0;
    m_irq_en[1] = 3'b010;
    check_all("registers after reset hold only the new write");
    axil_read(ring_reg(1, 'h28), value);
    check("reset clears CPL, CPL_ERR and ERR", value == 0 && irq == 0);
    axil_read(ring_reg(1, 'h34), value);
    check("reset clears PENDING", value == 0);
    check("no control pulse out of the second reset", !reset_pulse);

    // LONG_LIMIT written and read in the first cycle after a reset
    $display("LONG_LIMIT access in the first cycle after reset");
    limit_write(32'd11);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    awaddr  <= 12'h048;
    awvalid <= 1'b1;
    wvalid  <= 1'b1;
    wdata   <= 32'd9;
    wstrb   <= 4'hF;
    araddr  <= 12'h048;
    arvalid <= 1'b1;
    rst_n   <= 1'b1;
    reset_model();
    @(posedge clk);
    ok = long_limit == 4'd4;
    @(posedge clk);
    check("first LONG_LIMIT write and read after reset accepted", awready && wready && arready);
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    arvalid <= 1'b0;
    rready  <= 1'b1;
    bready  <= 1'b1;
    do @(posedge clk); while (!rvalid);
    value = rdata;
    @(posedge clk);
    rready <= 1'b0;
    bready <= 1'b0;
    m_long_limit = 4'd9;
    check("LONG_LIMIT resets to 4 and the read with the write returns 4", ok && value == 32'd4);
    axil_read(12'h048, value);
    check("the first write after reset sets LONG_LIMIT", value == 32'd9 && long_limit == 4'd9);
    check("configuration outputs after the LONG_LIMIT reset", cfg_matches() && ring_long == 0);

    check("every response OKAY", !response_error);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "isk_regs unit test failed");
    $finish;
  end

  initial begin
    #5000000;
    $display("timeout");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "isk_regs unit test timed out");
  end

endmodule
