// Register file checker
`include "isk_defs.vh"

module isk_regs_chk #(
    parameter int FULL_BUILD = 0
) (
    input logic clk,
    input logic rst_n,
    input logic s_axil_awvalid,
    input logic s_axil_awready,
    input logic s_axil_wvalid,
    input logic s_axil_wready,
    input logic [1:0] s_axil_bresp,
    input logic s_axil_bvalid,
    input logic s_axil_bready,
    input logic s_axil_arvalid,
    input logic s_axil_arready,
    input logic [`ISK_AXIL_DATA_W-1:0] s_axil_rdata,
    input logic [1:0] s_axil_rresp,
    input logic s_axil_rvalid,
    input logic s_axil_rready,
    input logic [`ISK_RINGS-1:0] ctl_enable_set,
    input logic [`ISK_RINGS-1:0] ctl_enable_clr,
    input logic [`ISK_RINGS-1:0] ctl_idx_clear,
    input logic m_inval_valid,
    input logic m_zeroize,
    input logic m_key_err_clear,
    input logic [`ISK_RINGS-1:0] ring_long,
    input logic [`ISK_LONG_LIMIT_W-1:0] long_limit
);

  // Count writes and reads in flight
  int unsigned aw_count;
  int unsigned w_count;
  int unsigned b_count;
  int unsigned ar_count;
  int unsigned r_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_count <= 0;
      w_count  <= 0;
      b_count  <= 0;
      ar_count <= 0;
      r_count  <= 0;
    end else begin
      aw_count <= aw_count + 32'(s_axil_awvalid && s_axil_awready);
      w_count  <= w_count + 32'(s_axil_wvalid && s_axil_wready);
      b_count  <= b_count + 32'(s_axil_bvalid && s_axil_bready);
      ar_count <= ar_count + 32'(s_axil_arvalid && s_axil_arready);
      r_count  <= r_count + 32'(s_axil_rvalid && s_axil_rready);
    end
  end

  // Refuse transfers in reset
  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready);

  // Hold responses until taken
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid && !s_axil_bready |=>
      s_axil_bvalid);
  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid && !s_axil_rready |=>
      s_axil_rvalid && $stable(
      s_axil_rdata
  ));
  a_okay :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bresp == 2'b00 &&
      s_axil_rresp == 2'b00);

  // Answer each request once
  a_b_matches :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |->
      b_count < aw_count && b_count < w_count);
  a_r_matches :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> r_count < ar_count);
  // One write may be taken while the response of the one before it waits
  a_two_writes :
  assert property (@(posedge clk) disable iff (!rst_n) aw_count <= b_count + 2 &&
      w_count <= b_count + 2);

  // Keep control pulses exclusive
  a_enable_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) (ctl_enable_set & ctl_enable_clr) == '0);
  a_pulse_short :
  assert property (@(posedge clk) disable iff (!rst_n) m_inval_valid |=> !m_inval_valid);
  a_clear_short :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_idx_clear != '0 |=> ctl_idx_clear == '0);

  // Pulse the key unit for one cycle, and never in build V
  a_zeroize_short :
  assert property (@(posedge clk) disable iff (!rst_n) m_zeroize |=> !m_zeroize);
  a_key_clear_short :
  assert property (@(posedge clk) disable iff (!rst_n) m_key_err_clear |=> !m_key_err_clear);
  a_key_quiet_in_v :
  assert property (@(posedge clk) disable iff (!rst_n) FULL_BUILD == 0 |-> !m_zeroize &&
      !m_key_err_clear);
  a_key_quiet_after_reset :
  assert property (@(posedge clk) !rst_n |=> !m_zeroize && !m_key_err_clear);

  // Keep the long-slot limit at 1 to 15, and reset it to 4 with no long ring
  a_long_limit_legal :
  assert property (@(posedge clk) disable iff (!rst_n) long_limit != '0);
  a_long_reset :
  assert property (@(posedge clk) !rst_n |=> long_limit == `ISK_LONG_LIMIT_RESET &&
      ring_long == '0);

endmodule

// Error log checker
module isk_regs_errlog_chk (
    input logic clk,
    input logic rst_n,
    input logic s_push_valid,
    input logic pop,
    input logic clear,
    input logic [`ISK_ERR_W-1:0] head_info,
    input logic [`ISK_AXI_ADDR_W-1:0] head_addr,
    input logic [4:0] count,
    input logic overflow,
    input logic [15:0] lost
);

  localparam int DEPTH = 16;

  wire empty = count == 0;
  wire full = count == DEPTH;
  wire do_pop = pop && !empty;
  wire lose = s_push_valid && full && !do_pop;

  // Keep the previous cycle's inputs and state
  logic live_q;
  logic push_q;
  logic do_pop_q;
  logic lose_q;
  logic clear_q;
  logic full_q;
  logic [4:0] count_q;
  logic [15:0] lost_q;
  logic overflow_q;

  always_ff @(posedge clk) begin
    live_q     <= rst_n;
    push_q     <= s_push_valid;
    do_pop_q   <= do_pop;
    lose_q     <= lose;
    clear_q    <= clear;
    full_q     <= full;
    count_q    <= count;
    lost_q     <= lost;
    overflow_q <= overflow;
  end

  wire checked = rst_n && live_q;
  wire [4:0] count_expected = count_q + 5'(push_q && (!full_q || do_pop_q)) - 5'(do_pop_q);
  wire [15:0] lost_counted = (lost_q == 16'hFFFF) ? lost_q : lost_q + 16'd1;

  // Bound the count and show the head only when not empty
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count <= DEPTH);
  a_head_valid :
  assert property (@(posedge clk) disable iff (!rst_n) head_info[`ISK_ERR_VALID] == !empty);
  a_head_zero :
  assert property (@(posedge clk) disable iff (!rst_n) empty |-> head_info == 0 && head_addr == 0);

  // Count pushes and pops, a pop acting before the push of its cycle
  a_count_step :
  assert property (@(posedge clk) checked |-> count == count_expected);

  // Lose only into a full log, counting after a clear of the same cycle
  a_lose_counts :
  assert property (@(posedge clk) checked && lose_q && !clear_q |-> overflow &&
      lost == lost_counted);
  a_clear_lose :
  assert property (@(posedge clk) checked && clear_q && lose_q |-> overflow && lost == 1);
  a_clear_only :
  assert property (@(posedge clk) checked && clear_q && !lose_q |-> !overflow && lost == 0);
  a_no_loss :
  assert property (@(posedge clk) checked && !lose_q && !clear_q |-> lost == lost_q &&
      overflow == overflow_q);
  a_overflow_with_lost :
  assert property (@(posedge clk) disable iff (!rst_n) overflow == (lost != 0));

  // Come out of reset empty
  a_reset_empty :
  assert property (@(posedge clk) rst_n && !live_q |-> empty && !overflow && lost == 0);

  // Cover a full log and a lost record
  cov_errlog_full :
  cover property (@(posedge clk) disable iff (!rst_n) count == 5'd16);
  cov_errlog_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) lose);

endmodule

// Coalescing checker
module isk_regs_coal_chk #(
    parameter int RINGS = `ISK_RINGS
) (
    input logic clk,
    input logic rst_n,
    input logic [RINGS-1:0] coal_wr_valid,
    input logic [RINGS-1:0] cpl_event,
    input logic [RINGS-1:0] cpl_ack,
    input logic [15:0] tick_value,
    input logic [RINGS*32-1:0] coal_value,
    input logic [RINGS*13-1:0] pending_value,
    input logic [RINGS-1:0] cpl_set
);

  logic live_q;

  always_ff @(posedge clk) live_q <= rst_n;

  wire checked = rst_n && live_q;

  for (genvar r = 0; r < RINGS; r++) begin : g_ring
    wire [12:0] pending = pending_value[r*13+:13];
    wire [12:0] count = coal_value[r*32+:13];
    logic event_q;
    logic ack_q;
    logic [12:0] pending_q;

    always_ff @(posedge clk) begin
      event_q   <= cpl_event[r];
      ack_q     <= cpl_ack[r];
      pending_q <= pending;
    end

    // PENDING shows the completion of its own cycle, counted after an acknowledgement of the last
    wire [12:0] pending_base = ack_q ? 13'(event_q) : pending_q;
    wire [12:0] pending_expected = (cpl_event[r] && pending_base != 13'd4096) ?
        pending_base + 13'd1 : pending_base;

    a_count :
    assert property (@(posedge clk) checked |-> pending == pending_expected);
    a_bound :
    assert property (@(posedge clk) disable iff (!rst_n) pending <= 13'd4096);

    // Set CPL at the count, and in an acknowledgement cycle only for its own completion
    a_count_sets :
    assert property (@(posedge clk) disable iff (!rst_n) !cpl_ack[r] && pending != 0 &&
        pending >= count |-> cpl_set[r]);
    a_ack_set :
    assert property (@(posedge clk) disable iff (!rst_n) cpl_ack[r] |->
        cpl_set[r] == (cpl_event[r] && count <= 13'd1));
    a_empty_no_set :
    assert property (@(posedge clk) disable iff (!rst_n) pending == 0 |-> !cpl_set[r]);
  end

  // Come out of reset with the reset values
  a_reset_values :
  assert property (@(posedge clk) rst_n && !live_q |-> tick_value == 16'd449 &&
      coal_value == {RINGS{32'h0000_0001}} && pending_value == '0);

  // Cover an acknowledgement in the cycle of its ring's completion
  cov_ack_meets_completion :
  cover property (@(posedge clk) disable iff (!rst_n) |(cpl_ack & cpl_event));

endmodule

bind isk_regs_errlog isk_regs_errlog_chk u_isk_regs_errlog_chk (.*);
bind isk_regs_coal isk_regs_coal_chk #(.RINGS(RINGS)) u_isk_regs_coal_chk (.*);

bind isk_regs isk_regs_chk #(
    .FULL_BUILD(FULL_BUILD)
) u_isk_regs_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_axil_awvalid (s_axil_awvalid),
    .s_axil_awready (s_axil_awready),
    .s_axil_wvalid  (s_axil_wvalid),
    .s_axil_wready  (s_axil_wready),
    .s_axil_bresp   (s_axil_bresp),
    .s_axil_bvalid  (s_axil_bvalid),
    .s_axil_bready  (s_axil_bready),
    .s_axil_arvalid (s_axil_arvalid),
    .s_axil_arready (s_axil_arready),
    .s_axil_rdata   (s_axil_rdata),
    .s_axil_rresp   (s_axil_rresp),
    .s_axil_rvalid  (s_axil_rvalid),
    .s_axil_rready  (s_axil_rready),
    .ctl_enable_set (ctl_enable_set),
    .ctl_enable_clr (ctl_enable_clr),
    .ctl_idx_clear  (ctl_idx_clear),
    .m_inval_valid  (m_inval_valid),
    .m_zeroize      (m_zeroize),
    .m_key_err_clear(m_key_err_clear),
    .ring_long      (ring_long),
    .long_limit     (long_limit)
);
