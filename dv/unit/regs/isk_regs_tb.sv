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

  isk_regs #(
      .FULL_BUILD(0)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awaddr (awaddr),
      .s_axil_awvalid(awvalid),
      .s_axil_awready(awready),
      .s_axil_wdata  (wdata),
      .s_axil_wstrb  (wstrb),
      .s_axil_wvalid (wvalid),
      .s_axil_wready (wready),
      .s_axil_bresp  (bresp),
      .s_axil_bvalid (bvalid),
      .s_axil_bready (bready),
      .s_axil_araddr (araddr),
      .s_axil_arvalid(arvalid),
      .s_axil_arready(arready),
      .s_axil_rdata  (rdata),
      .s_axil_rresp  (rresp),
      .s_axil_rvalid (rvalid),
      .s_axil_rready (rready),
      .cfg_sq_base   (cfg_sq_base),
      .cfg_cq_base   (cfg_cq_base),
      .cfg_size      (cfg_size),
      .cfg_prod      (cfg_prod),
      .cfg_level     (cfg_level),
      .cfg_weight    (cfg_weight),
      .cfg_limit     (cfg_limit),
      .ctl_enable_set(ctl_enable_set),
      .ctl_enable_clr(ctl_enable_clr),
      .ctl_abort     (ctl_abort),
      .ctl_idx_clear (ctl_idx_clear),
      .sts_fetch     (sts_fetch),
      .sts_comp      (sts_comp),
      .sts_state     (sts_state),
      .sts_inflight  (sts_inflight),
      .evt_cpl       (evt_cpl),
      .evt_cpl_error (evt_cpl_error),
      .ctx_state     (ctx_state),
      .ctx_busy      (ctx_busy),
      .m_inval_valid (inval_valid),
      .m_inval_mask  (inval_mask),
      .inval_refused (inval_refused),
      .irq           (irq)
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
  end

  // Pulses straight out of reset
  logic reset_seen = 1'b0;
  bit reset_pulse = 0;

  always @(posedge clk) begin
    if (reset_seen && (ctl_enable_set != 0 || ctl_enable_clr != 0 || ctl_abort != 0 ||
                       ctl_idx_clear != 0 || inval_valid)) begin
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
  logic [1:0] m_irq_en[RINGS];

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
    end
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

  // Expected value of one offset
  function automatic logic [31:0] expect_value(logic [11:0] addr);
    int r;
    int offset;
    if (addr == 12'h000) return 32'h4953_4B50;
    if (addr == 12'h004) return 32'h0001_0000;
    if (addr == 12'h008) return 32'h1010_0800;
    if (addr == 12'h010) return ctx_state;
    if (addr == 12'h014) return {16'd0, ctx_busy};
    if (addr == 12'h01C) return {16'd0, inval_refused};
    if (addr == 12'h020) return {24'd0, irq};
    if (addr < 12'h100 || addr >= 12'h300) return 0;
    r = (int'(addr) - 'h100) / 'h40;
    offset = (int'(addr) - 'h100) % 'h40;
    case (offset)
      'h00: return {m_sq[r][31:6], 6'd0};
      'h04: return m_sq[r][63:32];
      'h08: return {m_cq[r][31:4], 4'd0};
      'h0C: return m_cq[r][63:32];
      'h10: return {19'd0, m_size[r]};
      'h14: return {16'd0, m_ctrl[r][15:8], 3'd0, m_ctrl[r][4], 3'd0, sts_state[r*2+:2] == 2'd1};
      'h18: return {19'd0, m_prod[r]};
      'h1C: return {19'd0, sts_fetch[r*IDX_W+:IDX_W]};
      'h20: return {19'd0, sts_comp[r*IDX_W+:IDX_W]};
      'h24: return {19'd0, sts_inflight[r*5+:5], 6'd0, sts_state[r*2+:2]};
      'h2C: return {30'd0, m_irq_en[r]};
      default: return 0;
    endcase
  endfunction

  // Write through the model
  task automatic model_write(int r, int offset, logic [31:0] data, logic [3:0] strb);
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
        if (strb[0]) m_ctrl[r][7:0] = data[7:0] & 8'h10;
        if (strb[1]) m_ctrl[r][15:8] = data[15:8];
      end
      'h18: m_prod[r] = 13'(merge({19'd0, m_prod[r]}, data, strb));
      'h2C: if (strb[0]) m_irq_en[r] = data[1:0];
      default: ;
    endcase
    axil_write(ring_reg(r, offset), data, strb);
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
    end
    return 1;
  endfunction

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
      int offsets[8] = '{'h00, 'h04, 'h08, 'h0C, 'h10, 'h14, 'h18, 'h2C};
      int offset = offsets[$urandom%8];
      logic [3:0] strb = 4'($urandom);
      if (offset == 'h14) begin
        // keep the pulses quiet here; CTRL pulses are tested below
        model_write(r, offset, $urandom & 32'hFFFF_FFF0, strb);
      end else begin
        model_write(r, offset, $urandom, strb);
      end
      if (n % 50 == 0) begin
        for (int k = 0; k < RINGS; k++) begin
          sts_state[k*2+:2] = 2'($urandom % 3);
          sts_inflight[k*5+:5] = ($urandom % 2) ? 5'd0 : 5'($urandom);
        end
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
    m_irq_en[2] = 2'b11;
    @(posedge clk);
    evt_cpl[2] <= 1'b1;
    @(posedge clk);
    evt_cpl[2] <= 1'b0;
    @(posedge clk);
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
    m_irq_en[2] = 2'b01;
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

    // Reset in mid-transfer, then an access in the first cycle after reset
    $display("reset in mid-transfer");
    awaddr  <= ring_reg(1, 'h18);
    awvalid <= 1'b1;
    wdata   <= 32'h0000_0ABC;
    wstrb   <= 4'hF;
    @(posedge clk);
    awvalid <= 1'b0;
    rst_n   <= 1'b0;
    ok = 1;
    repeat (3) begin
      @(posedge clk);
      if (awready || wready || arready) ok = 0;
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
    check("no ready while in reset", ok);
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
    m_irq_en[1] = 2'b10;
    check_all("registers after reset hold only the new write");
    check("no control pulse out of the second reset", !reset_pulse);

    check("every response OKAY", !response_error);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "isk_regs unit test failed");
    $finish;
  end

  initial begin
    #2000000;
    $display("timeout");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "isk_regs unit test timed out");
  end

endmodule
