// Interrupt coalescing and error log model
package isk_regs_model_pkg;
  import isk_tb_pkg::*;

  // Registers of the error log and coalescing
  localparam bit [11:0] RegErrInfo = 12'h034;
  localparam bit [11:0] RegErrAddrLo = 12'h038;
  localparam bit [11:0] RegErrAddrHi = 12'h03C;
  localparam bit [11:0] RegErrCtrl = 12'h040;

  localparam bit [31:0] IrqCpl = 32'h1;
  localparam bit [31:0] IrqCplErr = 32'h2;
  localparam bit [31:0] IrqErr = 32'h4;
  localparam bit [31:0] ErrPop = 32'h1;
  localparam bit [31:0] ErrClear = 32'h2;
  localparam int CoalTickReset = 449;
  localparam bit [31:0] CoalReset = 32'h0000_0001;
  localparam int PendingMax = 4096;
  localparam int LogDepth = 16;
  localparam int LostMax = 65535;
  localparam int StRangeCode = 2;

  // irq and the IRQ bits may follow their cause by up to two cycles
  localparam int Lag = 2;

  typedef enum bit [1:0] {
    Low,
    High,
    Either
  } level_t;

  function automatic level_t level_or(level_t a, level_t b);
    if (a == High || b == High) return High;
    if (a == Either || b == Either) return Either;
    return Low;
  endfunction

  function automatic level_t level_merge(level_t a, level_t b);
    return a == b ? a : Either;
  endfunction

  // Model view of one ring's interrupt state in one cycle
  typedef struct {
    int pending;
    level_t cpl;
    level_t cpl_err;
    level_t err;
    bit [2:0] enable;
    bit enable_unsure;
  } ring_state_t;

  function automatic level_t irq_level(ring_state_t s);
    level_t l = Low;
    if (s.enable_unsure) return Either;
    if (s.enable[0]) l = level_or(l, s.cpl);
    if (s.enable[1]) l = level_or(l, s.cpl_err);
    if (s.enable[2]) l = level_or(l, s.err);
    return l;
  endfunction

  // One error-log record
  typedef struct {
    bit [12:0] index;
    bit [2:0] ring;
    bit [4:0] status;
    bit [1:0] resp;
    bit write;
    bit cpl;
    bit has_addr;
    bit [63:0] addr;
    bit known;
  } err_record_t;

  function automatic bit [31:0] record_info(err_record_t rec);
    return {
      1'b1,
      1'b0,
      rec.status[4],
      rec.has_addr,
      rec.cpl,
      rec.write,
      rec.resp,
      rec.status[3:0],
      1'b0,
      rec.ring,
      3'b0,
      rec.index
    };
  endfunction

  function automatic string record_text(err_record_t rec);
    return $sformatf(
        "ring %0d index %0d wrap %0d status %0d resp %0d write %0d cpl %0d addr %0d:%h",
        rec.ring,
        rec.index[11:0],
        rec.index[12],
        rec.status,
        rec.resp,
        rec.write,
        rec.cpl,
        rec.has_addr,
        rec.addr
    );
  endfunction

  // A burst that got SLVERR or DECERR, with the bytes of its failed beats
  typedef struct {
    bit [63:0] addr;
    bit [63:0] lo;
    bit [63:0] hi;
    bit [1:0]  resp;
    bit        write;
  } fault_t;

  // An AXI burst seen on m_axi
  class isk_seen_burst;
    bit [3:0] id;
    bit [63:0] addr;
    int len;
    int beat;
    bit failed;
    bit [127:0] data[$];
    bit [15:0] strb[$];
  endclass

  // A record write response waiting for its COMP advance
  typedef struct {
    longint due;
    int ring;
    bit [127:0] data;
    bit [1:0] resp;
    bit [63:0] addr;
  } record_event_t;

  // An s_axil write taken while the response to the previous write waits for bready
  typedef struct {
    bit [11:0] addr;
    bit [31:0] data;
    bit [3:0]  strb;
    int        number;
  } held_write_t;

  // An s_axil read waiting for its data, with the value the model allows
  typedef struct {
    bit [11:0] addr;
    bit [31:0] value;
    bit [31:0] mask;
  } read_check_t;

  class isk_regs_model;
    isk_env env;
    virtual isk_axi_if axi_vif;
    virtual isk_axil_if axil_vif;
    longint now = 0;

    // Current state and the states of the last Lag + 1 cycles, newest first
    ring_state_t state[Rings];
    ring_state_t history[Lag+1][Rings];

    // Settings
    bit [12:0] count[Rings];
    bit [15:0] timeout[Rings];
    bit [15:0] coal_tick;
    bit [3:0] long_limit;
    int window_long = 0;

    // Timer of each ring: start, tick bounds since then, and the window in which CPL may rise
    bit timer_on[Rings];
    bit timer_armed[Rings];
    longint timer_start[Rings];
    int tick_min[Rings];
    int tick_max[Rings];
    longint fire_early[Rings];
    longint fire_late[Rings];

    // Error log expectations and the cycle by which a pushed record has set ERR
    bit err_armed[Rings];
    longint err_due[Rings];
    bit [12:0] comp_index[Rings];
    err_record_t expected[Rings][$];
    fault_t faults[$];

    // Bus tracking
    isk_seen_burst reads[16][$];
    isk_seen_burst writes[$];
    isk_seen_burst responses[16][$];
    bit [127:0] beat_data[$];
    bit [15:0] beat_strb[$];
    bit [11:0] axil_addr[$];
    bit [31:0] axil_data[$];
    bit [3:0] axil_strb[$];
    read_check_t read_checks[$];
    record_event_t record_events[$];

    // s_axil writes and responses taken so far, and the writes held behind a waiting response
    int writes_taken = 0;
    int responses_taken = 0;
    held_write_t held[$];

    // A held write acts in some cycle from the edge that took it to the edge that takes the
    // previous response, so the registers it writes are uncertain over that window
    int window_ack[Rings];
    int window_cpl_err[Rings];
    int window_err[Rings];
    int window_enable[Rings];
    int window_coal[Rings];
    int window_tick = 0;
    bit [15:0] tick_held;
    bit window_done[Rings];
    bit window_failed[Rings];
    bit window_pushed[Rings];
    bit late_ack[Rings];
    bit late_cpl_err[Rings];
    bit late_err[Rings];

    // Completions met a held acknowledgement, so PENDING is known only as a lower bound until the
    // next acknowledgement that acts in a known cycle
    bit pending_unsure[Rings];

    // Cycle in which the last acknowledgement of CPL acted
    longint ack_cycle[Rings];

    // Effects of the s_axil writes that act in the current cycle
    bit [2:0] clear_bits[Rings];
    bit coal_written[Rings];
    bit [31:0] coal_value[Rings];
    bit tick_written;
    bit [15:0] tick_value;
    bit [11:0] last_write_addr;
    longint last_write_cycle = -10;

    // A read taken at the edge after a write sees the registers before the write, with the
    // completions of the write's cycle. A held write leaves that read unchecked instead.
    ring_state_t view[Rings];
    bit view_unsure[Rings];
    bit view_acked[Rings];
    bit view_done[Rings];
    bit [12:0] view_count[Rings];
    bit [15:0] view_timeout[Rings];
    bit [15:0] view_tick;
    bit [3:0] view_long_limit;
    longint view_cycle = -10;
    longint held_cycle = -10;
    bit [11:0] held_addr;

    // The state at the start of the current edge, before its writes act
    ring_state_t snap_state[Rings];
    bit snap_unsure[Rings];
    bit [12:0] snap_count[Rings];
    bit [15:0] snap_timeout[Rings];
    bit [15:0] snap_tick;
    bit [3:0] snap_long_limit;
    bit direct_write;
    bit held_write;

    // Cycles from a record's write response on m_axi to its COMP advance, 1 in every regular run
    int comp_latency = 1;

    // Coverage counts
    int completions[Rings];
    int count_sets[Rings];
    int timer_windows[Rings];
    int timer_sets[Rings];
    int acks[Rings];
    int races[Rings];
    int irq_rises[Rings];
    int checked_reads = 0;
    int held_writes = 0;
    int window_reads = 0;
    int reads_after_write = 0;
    int reads_before_write = 0;
    int acks_read_after = 0;
    int races_read_after = 0;
    int report_limit = 20;
    bit trace = 0;
    int reported = 0;
    bit [Rings-1:0] irq_seen = 0;

    // Events of the current edge
    int done[Rings];
    bit failed[Rings];
    bit pushed[Rings];

    function new(isk_env env);
      this.env = env;
      axi_vif = env.axi_vif;
      axil_vif = env.axil_vif;
      trace = $test$plusargs("REGS_TRACE");
      void'($value$plusargs("COMP_LATENCY=%d", comp_latency));
      if (comp_latency != 0)
        $display("model: COMP advances %0d cycles after the record's write response", comp_latency);
      reset_state();
      for (int c = 0; c <= Lag; c++)
        foreach (state[r]) history[c][r] = '{0, Either, Either, Either, 3'b111, 1'b0};
    endfunction

    function void complain(string msg);
      if (reported < report_limit) fail(msg);
      else errors++;
      reported++;
    endfunction

    function void reset_state();
      coal_tick = 16'(CoalTickReset);
      long_limit = 4'(LongLimitReset);
      window_long = 0;
      foreach (state[r]) begin
        state[r] = '{0, Low, Low, Low, 3'b0, 1'b0};
        count[r] = 13'(CoalReset);
        timeout[r] = 0;
        timer_on[r] = 0;
        timer_armed[r] = 0;
        err_due[r] = -1;
        comp_index[r] = 0;
        expected[r].delete();
        window_ack[r] = 0;
        window_cpl_err[r] = 0;
        window_err[r] = 0;
        window_enable[r] = 0;
        window_coal[r] = 0;
        pending_unsure[r] = 0;
        ack_cycle[r] = -10;
      end
      window_tick = 0;
      view_cycle = -10;
      held_cycle = -10;
      writes_taken = 0;
      responses_taken = 0;
      held.delete();
      faults.delete();
      foreach (reads[i]) reads[i].delete();
      foreach (responses[i]) responses[i].delete();
      writes.delete();
      beat_data.delete();
      beat_strb.delete();
      axil_addr.delete();
      axil_data.delete();
      axil_strb.delete();
      read_checks.delete();
      record_events.delete();
    endfunction

    task run();
      forever begin
        @(posedge axi_vif.clk);
        step();
      end
    endtask

    // Arm a ring whose jobs may log errors, so that its ERR bit may rise at any time
    function void arm_errors(int r, bit on);
      err_armed[r] = on;
      if (on && state[r].err == Low) state[r].err = Either;
    endfunction

    // Start a ring's timer at a completion that lifts PENDING from zero
    function void start_timer(int r);
      timer_on[r] = 1;
      timer_start[r] = now;
      tick_min[r] = int'(coal_tick);
      tick_max[r] = int'(coal_tick);
      if (window_tick > 0) begin
        if (tick_held < tick_min[r]) tick_min[r] = int'(tick_held);
        if (tick_held > tick_max[r]) tick_max[r] = int'(tick_held);
      end
      timer_armed[r] = timeout[r] != 0;
      fire_early[r] = now + longint'(timeout[r]) * (tick_min[r] + 1);
      fire_late[r] = now + (longint'(timeout[r]) + 1) * (tick_max[r] + 1);
    endfunction

    // Widen every running timer's window for a tick length that may apply
    function void widen_timers(bit [15:0] value);
      for (int r = 0; r < Rings; r++) begin
        if (!timer_on[r] || !timer_armed[r]) continue;
        if (value < tick_min[r]) tick_min[r] = value;
        if (value > tick_max[r]) tick_max[r] = value;
        if (timer_start[r] + longint'(timeout[r]) * (tick_min[r] + 1) < fire_early[r])
          fire_early[r] = timer_start[r] + longint'(timeout[r]) * (tick_min[r] + 1);
        if (fire_late[r] >= 0 &&
            timer_start[r] + (longint'(timeout[r]) + 1) * (tick_max[r] + 1) > fire_late[r])
          fire_late[r] = timer_start[r] + (longint'(timeout[r]) + 1) * (tick_max[r] + 1);
      end
    endfunction

    // Decode one s_axil write into the effects of the current cycle
    function void apply_write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb);
      bit [31:0] mask = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
      if (trace) $display("[%0d] s_axil write %h data %h strobes %b acts", now, addr, data, strb);
      last_write_addr  = addr;
      last_write_cycle = now;
      if (addr == RegCoalTick) begin
        tick_written = 1;
        tick_value   = 16'((coal_tick & ~mask) | (data & mask));
      end else if (addr == RegLongLimit) begin
        if (strb[0]) long_limit = data[3:0] == 0 ? 4'd1 : data[3:0];
      end else if (addr >= RingBase && addr < RingBase + Rings * RingStride) begin
        int r = (int'(addr) - int'(RingBase)) / int'(RingStride);
        bit [11:0] offset = addr & 12'h3F;
        case (offset)
          RingIrq:   clear_bits[r] = data[2:0] & {3{strb[0]}};
          RingIrqEn: if (strb[0]) state[r].enable = data[2:0];
          RingCoal: begin
            coal_written[r] = 1;
            coal_value[r]   = ({timeout[r], 3'd0, count[r]} & ~mask) | (data & mask);
          end
          RingSize:  comp_index[r] = 0;
          default:   ;
        endcase
      end
    endfunction

    // Open (step 1) or close (step -1) the window of a held write on the registers it writes
    function void window(held_write_t w, int step);
      if (w.addr == RegLongLimit) window_long += step;
      if (w.addr == RegCoalTick) begin
        bit [31:0] mask = {{8{w.strb[3]}}, {8{w.strb[2]}}, {8{w.strb[1]}}, {8{w.strb[0]}}};
        window_tick += step;
        if (step > 0) begin
          tick_held = 16'((coal_tick & ~mask) | (w.data & mask));
          widen_timers(tick_held);
        end
      end else if (w.addr >= RingBase && w.addr < RingBase + Rings * RingStride) begin
        int r = (int'(w.addr) - int'(RingBase)) / int'(RingStride);
        bit [11:0] offset = w.addr & 12'h3F;
        if (step > 0 && window_ack[r] + window_cpl_err[r] + window_err[r] == 0) begin
          window_done[r]   = 0;
          window_failed[r] = 0;
          window_pushed[r] = 0;
        end
        case (offset)
          RingIrq:
          if (w.strb[0]) begin
            if (w.data[0]) window_ack[r] += step;
            if (w.data[1]) window_cpl_err[r] += step;
            if (w.data[2]) window_err[r] += step;
            if (step < 0) begin
              late_ack[r]     = w.data[0];
              late_cpl_err[r] = w.data[1];
              late_err[r]     = w.data[2];
            end
          end
          RingIrqEn: if (w.strb[0]) window_enable[r] += step;
          RingCoal:  window_coal[r] += step;
          default:   ;
        endcase
      end
    endfunction

    function level_t timer_level(int r);
      if (!timer_on[r] || !timer_armed[r] || now < fire_early[r]) return Low;
      if (fire_late[r] >= 0 && now >= fire_late[r]) return High;
      return Either;
    endfunction

    function level_t count_level(int r, bit [12:0] threshold);
      int limit = threshold == 0 ? 1 : int'(threshold);
      return state[r].pending >= limit ? High : Low;
    endfunction

    // Apply a COAL write to the timer window of a running timer
    function void retime(int r, bit [15:0] new_timeout);
      bit was_armed = timer_armed[r];
      if (!timer_on[r]) return;
      if (new_timeout == 0) begin
        timer_armed[r] = 0;
        return;
      end
      timer_armed[r] = 1;
      fire_early[r]  = timer_start[r] + longint'(new_timeout) * (tick_min[r] + 1);
      if (fire_early[r] < now) fire_early[r] = now;

      // A timer that ran with TIMEOUT 0 may or may not have counted, so no upper bound holds
      if (!was_armed) fire_late[r] = -1;
      else begin
        fire_late[r] = timer_start[r] + (longint'(new_timeout) + 1) * (tick_max[r] + 1);
        if (fire_late[r] < now + 1) fire_late[r] = now + 1;
      end
    endfunction

    // Value an s_axil read accepted now may return, and the bits that are certain
    function read_check_t expect_read(bit [11:0] addr);
      read_check_t check = '{addr, 32'd0, 32'd0};
      bit before_write = now == view_cycle + 1;
      ring_state_t newest[Rings] = before_write ? view : history[0];
      if (addr == RegCoalTick) begin
        check.value = {16'd0, before_write ? view_tick : coal_tick};
        check.mask  = window_tick > 0 ? 32'h0 : 32'hFFFF_FFFF;
        if (window_tick > 0) window_reads++;
      end else if (addr == RegLongLimit) begin
        check.value = 32'(before_write ? view_long_limit : long_limit);
        check.mask  = window_long > 0 ? 32'h0 : 32'hFFFF_FFFF;
        if (window_long > 0) window_reads++;
      end else if (addr == RegLongUsed) begin
        check.mask = 32'hFFFF_FFE0;
      end else if (addr == RegIrqStatus) begin
        for (int r = 0; r < Rings; r++) begin
          level_t l = irq_level(newest[r]);
          for (int c = 1; c <= Lag; c++) l = level_merge(l, irq_level(history[c][r]));
          if (l != Either) begin
            check.value[r] = l == High;
            check.mask[r]  = 1;
          end
        end
      end else if (addr >= RingBase && addr < RingBase + Rings * RingStride) begin
        int r = (int'(addr) - int'(RingBase)) / int'(RingStride);
        bit [11:0] offset = addr & 12'h3F;
        case (offset)
          RingPending: begin
            check.value = 32'(before_write ? view[r].pending : state[r].pending);
            if (before_write && view_acked[r]) acks_read_after++;
            if (before_write && view_acked[r] && view_done[r]) races_read_after++;
            check.mask  = 32'hFFFF_FFFF;
            if (window_ack[r] > 0) window_reads++;
            if (window_ack[r] > 0 || (before_write ? view_unsure[r] : pending_unsure[r]))
              check.mask = 32'h0;
          end
          RingCoal: begin
            check.value = before_write ? {view_timeout[r], 3'd0, view_count[r]} :
                {timeout[r], 3'd0, count[r]};
            check.mask  = window_coal[r] > 0 ? 32'h0 : 32'hFFFF_FFFF;
            if (window_coal[r] > 0) window_reads++;
          end
          RingIrqEn: begin
            check.value = 32'(before_write ? view[r].enable : state[r].enable);
            check.mask  = window_enable[r] > 0 ? 32'h0 : 32'h7;
            if (window_enable[r] > 0) window_reads++;
          end
          RingIrq: begin
            level_t bits[3];
            bits[0] = newest[r].cpl;
            bits[1] = newest[r].cpl_err;
            bits[2] = newest[r].err;
            for (int c = 1; c <= Lag; c++) begin
              // Leave out the cycles before an acknowledgement that shows by now, since CPL is set in
              // the cycle after its completion counts and cleared in the acknowledgement's own cycle
              if (before_write || now - 1 - c >= ack_cycle[r]) bits[0] = level_merge(bits[0], history[c][r].cpl);
              bits[1] = level_merge(bits[1], history[c][r].cpl_err);
              bits[2] = level_merge(bits[2], history[c][r].err);
            end
            check.mask = 32'hFFFF_FFF8;
            for (int b = 0; b < 3; b++)
            if (bits[b] != Either) begin
              check.value[b] = bits[b] == High;
              check.mask[b]  = 1;
            end
          end
          default: ;
        endcase
      end

      // Leave unchecked a read taken at the edge after a held write acted, since that write may
      // have acted in any cycle of its window
      if (now == held_cycle + 1 && ((addr & 12'hFC0) == (held_addr & 12'hFC0) ||
                                    addr == RegIrqStatus || addr == RegCoalTick)) begin
        check.mask = 32'h0;
      end
      if (before_write && check.mask != 0 && ((addr & 12'hFC0) == (last_write_addr & 12'hFC0) ||
                                              addr == RegIrqStatus)) begin
        reads_before_write++;
      end
      return check;
    endfunction

    // Find the job of a record and the first failed transfer that names it
    function err_record_t job_record(int r, bit [12:0] index, int status);
      err_record_t rec = '{index, 3'(r), 5'(status), 2'd0, 1'b0, 1'b0, 1'b0, 64'd0, 1'b1};
      isk_job job = null;
      isk_ring ring = env.rings[r];
      if (status == StRangeCode) return rec;
      foreach (ring.pending[i]) if (ring.pending[i].index == index) job = ring.pending[i];
      foreach (faults[f]) begin
        bit hit = 0;
        if (status == StDescError) begin
          bit [63:0] slot = ring.sq_base + 64 * index[11:0];
          hit = !faults[f].write && faults[f].lo < slot + 64 && slot < faults[f].hi;
        end else if (job != null) begin
          if (faults[f].write)
            hit = faults[f].lo < job.result_addr + job.result_len && job.result_addr < faults[f].hi;
          else
            for (int k = 0; k < 4; k++) begin
              int len = job.operand[k].len() / 2;
              if (len > 0 && faults[f].lo < job.operand_addr[k] + len &&
                  job.operand_addr[k] < faults[f].hi)
                hit = 1;
            end
        end
        if (hit) begin
          rec.resp = faults[f].resp;
          rec.write = faults[f].write;
          rec.has_addr = 1;
          rec.addr = faults[f].addr;
          faults.delete(f);
          return rec;
        end
      end
      complain($sformatf(
               "model: ring %0d index %0d completed with status %0d, but no failed transfer of it was seen",
               r,
               index[11:0],
               status
               ));
      rec.known = 0;
      return rec;
    endfunction

    // A completion record whose write response arrived now
    function void record_done(int r, bit [127:0] data, bit [1:0] resp, bit [63:0] burst_addr);
      bit [12:0] index = {data[92:88], data[87:80]};
      int status = int'(data[71:64]);
      isk_ring ring = env.rings[r];
      done[r]++;
      completions[r]++;
      if (trace)
        $display("[%0d] ring %0d record %h status %0d response %0d", now, r, index, status, resp);
      if (index != comp_index[r])
        complain($sformatf(
                 "ring %0d record written for index %h while COMP is at %h", r, index, comp_index[r]
                 ));
      comp_index[r] = ring.next(index);

      // One record per completion, and a failed record write takes precedence over the job's fault
      if (status == StBusError || status == StDescError || status == StRangeCode) begin
        err_record_t rec = job_record(r, index, status);
        if (resp == RespOkay) expected[r].push_back(rec);
        pushed[r] = 1;
      end
      if (resp != RespOkay) begin
        expected[r].push_back('{index, 3'(r), 5'(status), resp, 1'b1, 1'b1, 1'b1, burst_addr, 1'b1
                              });
        failed[r] = 1;
        pushed[r] = 1;
      end
    endfunction

    // Follow one clock edge
    function void step();
      now++;

      // Compare irq with the states of the last cycles
      for (int r = 0; r < Rings; r++) begin
        level_t allowed = irq_level(history[0][r]);
        for (int c = 1; c <= Lag; c++) allowed = level_merge(allowed, irq_level(history[c][r]));
        if (axi_vif.irq[r] && !irq_seen[r]) irq_rises[r]++;
        if (trace && axi_vif.irq[r] != irq_seen[r])
          $display("[%0d] irq[%0d] %0d", now, r, axi_vif.irq[r]);
        if (allowed != Either && axi_vif.irq[r] != (allowed == High))
          complain($sformatf(
                   "irq[%0d] is %0d at cycle %0d, model expects %0d (PENDING %0d, CPL %s, CPL_ERR %s, ERR %s, IRQ_EN %b)",
                   r,
                   axi_vif.irq[r],
                   now,
                   allowed == High,
                   state[r].pending,
                   state[r].cpl.name(),
                   state[r].cpl_err.name(),
                   state[r].err.name(),
                   state[r].enable
                   ));
        irq_seen[r] = axi_vif.irq[r];
      end

      if (!axi_vif.rst_n) begin
        reset_state();
        for (int c = Lag; c > 0; c--) history[c] = history[c-1];
        foreach (state[r]) history[0][r] = state[r];
        return;
      end

      // Check read data, then take new read addresses against the state before this edge
      if (axil_vif.rvalid && axil_vif.rready) begin
        if (read_checks.size() == 0) complain("s_axil read data with no read outstanding");
        else begin
          read_check_t check = read_checks.pop_front();
          if (check.mask != 0) checked_reads++;
          if ((axil_vif.rdata & check.mask) != (check.value & check.mask))
            complain($sformatf(
                     "s_axil read of %h returned %h, model expects %h under mask %h at cycle %0d",
                     check.addr,
                     axil_vif.rdata,
                     check.value,
                     check.mask,
                     now
                     ));
        end
      end
      if (axil_vif.arvalid && axil_vif.arready) begin
        bit [11:0] addr = axil_vif.araddr;
        if (now == last_write_cycle + 1 && (addr & 12'hFC0) == (last_write_addr & 12'hFC0))
          reads_after_write++;
        read_checks.push_back(expect_read(addr));
      end

      // Keep the state before this edge's writes act, for the reads at the next edge
      snap_state = state;
      snap_unsure = pending_unsure;
      snap_count = count;
      snap_timeout = timeout;
      snap_tick = coal_tick;
      snap_long_limit = long_limit;
      direct_write = 0;
      held_write = 0;

      // Clear the effects of the last cycle
      tick_written = 0;
      foreach (clear_bits[r]) begin
        clear_bits[r] = 0;
        coal_written[r] = 0;
        late_ack[r] = 0;
        late_cpl_err[r] = 0;
        late_err[r] = 0;
        done[r] = 0;
        failed[r] = 0;
        pushed[r] = 0;
      end

      // Count responses first, since a response taken at this edge no longer holds a write
      if (axil_vif.bvalid && axil_vif.bready) begin
        responses_taken++;
        if (responses_taken > writes_taken) complain("s_axil write response with no write taken");
      end

      // Take the writes whose address and data are both in by this edge
      if (axil_vif.awvalid && axil_vif.awready) axil_addr.push_back(axil_vif.awaddr);
      if (axil_vif.wvalid && axil_vif.wready) begin
        axil_data.push_back(axil_vif.wdata);
        axil_strb.push_back(axil_vif.wstrb);
      end
      while (axil_addr.size() > 0 && axil_data.size() > 0) begin
        held_write_t w;
        w.addr = axil_addr.pop_front();
        w.data = axil_data.pop_front();
        w.strb = axil_strb.pop_front();
        w.number = ++writes_taken;
        if (trace)
          $display("[%0d] s_axil write %h data %h strobes %b taken", now, w.addr, w.data, w.strb);
        if (responses_taken < w.number - 1 || held.size() > 0) begin
          held_writes++;
          held.push_back(w);
          window(w, 1);
        end else begin
          apply_write(w.addr, w.data, w.strb);
          direct_write = 1;
        end
      end

      // A held write acts at the latest in the cycle that begins where its previous response is
      // taken
      while (held.size() > 0 && responses_taken >= held[0].number - 1) begin
        held_write_t w = held.pop_front();
        window(w, -1);
        apply_write(w.addr, w.data, w.strb);
        held_write = 1;
        held_cycle = now;
        held_addr  = w.addr;
      end

      // Track read bursts and record their failed beats
      if (axi_vif.arvalid && axi_vif.arready) begin
        isk_seen_burst b = new();
        b.id   = axi_vif.arid;
        b.addr = axi_vif.araddr;
        b.len  = axi_vif.arlen;
        reads[axi_vif.arid].push_back(b);
      end
      if (axi_vif.rvalid && axi_vif.rready) begin
        if (reads[axi_vif.rid].size() == 0)
          complain($sformatf("read data for idle ID %0d", axi_vif.rid));
        else begin
          isk_seen_burst b = reads[axi_vif.rid][0];
          bit [63:0] base = (b.addr & ~64'hF) + 16 * b.beat;
          if (axi_vif.rresp != RespOkay && !b.failed) begin
            b.failed = 1;
            faults.push_back('{b.addr, base, base + 16, axi_vif.rresp, 1'b0});
          end
          b.beat++;
          if (axi_vif.rlast) void'(reads[axi_vif.rid].pop_front());
        end
      end

      // Pair write beats with their bursts in address order
      if (axi_vif.awvalid && axi_vif.awready) begin
        isk_seen_burst b = new();
        b.id   = axi_vif.awid;
        b.addr = axi_vif.awaddr;
        b.len  = axi_vif.awlen;
        writes.push_back(b);
      end
      if (axi_vif.wvalid && axi_vif.wready) begin
        beat_data.push_back(axi_vif.wdata);
        beat_strb.push_back(axi_vif.wstrb);
      end
      while (writes.size() > 0 && beat_data.size() > 0) begin
        writes[0].data.push_back(beat_data.pop_front());
        writes[0].strb.push_back(beat_strb.pop_front());
        if (writes[0].data.size() > writes[0].len) begin
          isk_seen_burst b = writes.pop_front();
          responses[b.id].push_back(b);
        end
      end

      // A write response ends a record write or reports a failed result write
      if (axi_vif.bvalid && axi_vif.bready) begin
        if (responses[axi_vif.bid].size() == 0)
          complain($sformatf("write response for idle ID %0d", axi_vif.bid));
        else begin
          isk_seen_burst b = responses[axi_vif.bid].pop_front();
          bit record = 0;
          for (int r = 0; r < Rings; r++) begin
            isk_ring ring = env.rings[r];
            bit [63:0] lo = ring.cq_base;
            bit [63:0] hi = ring.cq_base + 16 * ring.size;
            if (ring.size == 0 || b.addr < lo || b.addr >= hi) continue;
            record = 1;
            foreach (b.data[i]) begin
              bit [63:0] base = (b.addr & ~64'hF) + 16 * i;
              if (base >= lo && base < hi && b.strb[i] != 0)
                record_events.push_back('{now + comp_latency, r, b.data[i], axi_vif.bresp, b.addr});
            end
          end
          if (!record && axi_vif.bresp != RespOkay)
            faults.push_back('{b.addr, b.addr & ~64'hF, (b.addr & ~64'hF) + 16 * (b.len + 1),
                             axi_vif.bresp, 1'b1});
        end
      end

      while (record_events.size() > 0 && record_events[0].due <= now) begin
        record_event_t e = record_events.pop_front();
        record_done(e.ring, e.data, e.resp, e.addr);
      end

      // Move every ring one cycle on
      for (int r = 0; r < Rings; r++) begin
        level_t by_count;
        level_t by_timer;
        level_t cpl_before;
        if (clear_bits[r][0]) begin
          acks[r]++;
          ack_cycle[r] = now;
          state[r].cpl = Low;
          state[r].pending = 0;
          timer_on[r] = 0;
          if (done[r] > 0) races[r]++;

          // Completions inside a held acknowledgement's window may have counted after it
          pending_unsure[r] = late_ack[r] && window_done[r];
        end
        cpl_before = state[r].cpl;
        if (clear_bits[r][1]) state[r].cpl_err = late_cpl_err[r] && window_failed[r] ? Either : Low;
        if (clear_bits[r][2]) begin
          state[r].err = err_armed[r] || err_due[r] >= 0 || (late_err[r] && window_pushed[r]) ?
              Either : Low;
          err_due[r] = -1;
        end
        if (err_due[r] >= 0 && now >= err_due[r]) begin
          state[r].err = High;
          err_due[r]   = -1;
        end
        if (done[r] > 0) begin
          if (state[r].pending == 0) start_timer(r);
          state[r].pending += done[r];
          if (state[r].pending > PendingMax) state[r].pending = PendingMax;
        end
        if (failed[r]) state[r].cpl_err = High;
        if (pushed[r] && state[r].err != High) begin
          state[r].err = Either;
          err_due[r]   = now + Lag;
        end

        // Either setting may govern the cycle of a COAL write
        by_count = count_level(r, count[r]);
        by_timer = timer_level(r);
        if (coal_written[r]) begin
          level_t new_count = count_level(r, coal_value[r][12:0]);
          level_t new_timer;
          count[r] = coal_value[r][12:0];
          retime(r, coal_value[r][31:16]);
          timeout[r] = coal_value[r][31:16];
          new_timer  = timer_level(r);
          by_count   = level_merge(by_count, new_count);
          by_timer   = level_merge(by_timer, new_timer);
        end
        state[r].cpl = level_or(state[r].cpl, level_or(by_count, by_timer));

        // Leave to the design what a held write may have changed in its window
        if (window_ack[r] > 0 && done[r] > 0) window_done[r] = 1;
        if (window_cpl_err[r] > 0 && failed[r]) window_failed[r] = 1;
        if (window_err[r] > 0 && pushed[r]) window_pushed[r] = 1;
        if (window_ack[r] > 0 && state[r].cpl == High) state[r].cpl = Either;
        if (window_coal[r] > 0 && cpl_before != High) state[r].cpl = Either;
        if (window_cpl_err[r] > 0 && state[r].cpl_err == High) state[r].cpl_err = Either;
        if (window_err[r] > 0 && state[r].err == High) state[r].err = Either;
        if (pending_unsure[r] && state[r].cpl == Low) state[r].cpl = Either;
        state[r].enable_unsure = window_enable[r] > 0;
        if (cpl_before != High && by_count == High) count_sets[r]++;
        if (cpl_before == Low && by_count != High && by_timer == Either) timer_windows[r]++;
        if (cpl_before != High && by_count != High && by_timer == High) timer_sets[r]++;
      end

      // A new tick length widens every running timer's window
      if (tick_written) begin
        widen_timers(tick_value);
        coal_tick = tick_value;
      end

      // A write that acted in this cycle shows from the second edge on, and a completion that
      // counted in it from the next edge, also when an acknowledgement meets it
      if (direct_write && !held_write) begin
        view_cycle = now;
        view_tick = snap_tick;
        view_long_limit = snap_long_limit;
        foreach (view[r]) begin
          view[r] = state[r];
          view[r].cpl = level_or(snap_state[r].cpl, state[r].cpl);
          view[r].cpl_err = level_or(snap_state[r].cpl_err, state[r].cpl_err);
          view[r].err = level_or(snap_state[r].err, state[r].err);
          view[r].enable = snap_state[r].enable;
          view_count[r] = snap_count[r];
          view_timeout[r] = snap_timeout[r];
          view_acked[r] = clear_bits[r][0];
          view_done[r] = done[r] > 0;
          view_unsure[r] = clear_bits[r][0] ? snap_unsure[r] : pending_unsure[r];
          if (clear_bits[r][0]) begin
            view[r].pending = snap_state[r].pending + done[r];
            if (view[r].pending > PendingMax) view[r].pending = PendingMax;
          end
        end
      end else begin
        view_cycle = -10;
      end

      for (int c = Lag; c > 0; c--) history[c] = history[c-1];
      foreach (state[r]) begin
        history[0][r] = state[r];

        // A bit cleared and set again in one cycle may show low until the set arrives
        if (clear_bits[r][0] && state[r].cpl == High) history[0][r].cpl = Either;
        if (clear_bits[r][1] && state[r].cpl_err == High) history[0][r].cpl_err = Either;
        if (clear_bits[r][2] && state[r].err == High) history[0][r].err = Either;
      end
    endfunction

    // Every expected record of every ring
    function int expected_total();
      int total = 0;
      foreach (expected[r]) total += expected[r].size();
      return total;
    endfunction

    function void summary(string what);
      int total_completions = 0;
      int total_count = 0;
      int total_timer = 0;
      int total_windows = 0;
      int total_acks = 0;
      int total_races = 0;
      int total_rises = 0;
      foreach (completions[r]) begin
        total_completions += completions[r];
        total_count += count_sets[r];
        total_timer += timer_sets[r];
        total_windows += timer_windows[r];
        total_acks += acks[r];
        total_races += races[r];
        total_rises += irq_rises[r];
      end
      $display(
          "%s: %0d completions, %0d CPL by count, %0d timer windows, %0d CPL by timer, %0d acks, %0d acks in a completion cycle, %0d irq rises, %0d register reads checked",
          what, total_completions, total_count, total_windows, total_timer, total_acks,
          total_races, total_rises, checked_reads);
      $display(
          "%s: %0d s_axil writes held behind a response, %0d reads inside a held write's window, %0d reads of a ring's registers at the edge after a write to the ring acted",
          what, held_writes, window_reads, reads_after_write);
      $display(
          "%s: %0d reads at the edge after a write checked against the value before it, %0d of PENDING after an acknowledgement, %0d of them with a completion in the acknowledgement's cycle",
          what, reads_before_write, acks_read_after, races_read_after);
    endfunction
  endclass
endpackage
