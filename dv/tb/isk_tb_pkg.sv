// Top-level testbench classes
package isk_tb_pkg;
  import isk_model_pkg::*;

  // Register map
  localparam bit [11:0] RegId = 12'h000;
  localparam bit [11:0] RegVersion = 12'h004;
  localparam bit [11:0] RegBuild = 12'h008;
  localparam bit [11:0] RegCtxState = 12'h010;
  localparam bit [11:0] RegCtxBusy = 12'h014;
  localparam bit [11:0] RegCtxInval = 12'h018;
  localparam bit [11:0] RegCtxRefused = 12'h01C;
  localparam bit [11:0] RegIrqStatus = 12'h020;
  localparam bit [11:0] RegErrStatus = 12'h030;
  localparam bit [11:0] RegCoalTick = 12'h044;
  localparam bit [11:0] RegLongLimit = 12'h048;
  localparam bit [11:0] RegLongUsed = 12'h04C;
  localparam bit [11:0] RegKeyValid = 12'h050;
  localparam bit [11:0] RegKeyCtrl = 12'h054;
  localparam bit [11:0] RegKeyStatus = 12'h058;
  localparam bit [11:0] RingBase = 12'h100;
  localparam bit [11:0] RingStride = 12'h040;
  localparam bit [11:0] RingSqBaseLo = 12'h00;
  localparam bit [11:0] RingSqBaseHi = 12'h04;
  localparam bit [11:0] RingCqBaseLo = 12'h08;
  localparam bit [11:0] RingCqBaseHi = 12'h0C;
  localparam bit [11:0] RingSize = 12'h10;
  localparam bit [11:0] RingCtrl = 12'h14;
  localparam bit [11:0] RingProd = 12'h18;
  localparam bit [11:0] RingFetch = 12'h1C;
  localparam bit [11:0] RingComp = 12'h20;
  localparam bit [11:0] RingStatus = 12'h24;
  localparam bit [11:0] RingIrq = 12'h28;
  localparam bit [11:0] RingIrqEn = 12'h2C;
  localparam bit [11:0] RingCoal = 12'h30;
  localparam bit [11:0] RingPending = 12'h34;

  localparam bit [31:0] IdValue = 32'h49534B50;
  localparam bit [31:0] VersionValue = 32'h00010001;
  localparam bit [31:0] BuildValue = 32'h10100800;
  localparam int Rings = 8;
  localparam int Contexts = 16;

  // Opcodes
  localparam int OpCtxLoad = 8'h01;
  localparam int OpVerify = 8'h02;
  localparam int OpKeyCheck = 8'h03;
  localparam int OpDecompress = 8'h04;
  localparam int OpEdVerify = 8'h05;
  localparam int OpFadd = 8'h10;
  localparam int OpFsub = 8'h11;
  localparam int OpFmul = 8'h12;
  localparam int OpFsqr = 8'h13;
  localparam int OpFinv = 8'h14;
  localparam int OpFexp = 8'h15;
  localparam int OpPadd = 8'h20;
  localparam int OpPdbl = 8'h21;
  localparam int OpPcheck = 8'h22;
  localparam int OpPmul = 8'h23;
  localparam int OpPmul2 = 8'h24;
  localparam int OpSign = 8'h30;
  localparam int OpEcdh = 8'h31;
  localparam int OpKeygen = 8'h32;
  localparam int OpEdSign = 8'h33;
  localparam int OpEdKeygen = 8'h34;
  localparam int OpXdh = 8'h35;
  localparam int OpXdhKeygen = 8'h36;
  localparam int OpModexp = 8'h40;

  // Status codes
  localparam int StOk = 0;
  localparam int StSigInvalid = 1;
  localparam int StRange = 2;
  localparam int StNotOnCurve = 3;
  localparam int StNotSquare = 4;
  localparam int StInfinity = 5;
  localparam int StCtxInvalid = 6;
  localparam int StCtxBusy = 7;
  localparam int StCtxParam = 8;
  localparam int StKeyEmpty = 9;
  localparam int StBadOpcode = 10;
  localparam int StDescError = 11;
  localparam int StBusError = 12;
  localparam int StAborted = 13;
  localparam int StKeyInvalid = 14;
  localparam int StSubgroup = 15;
  localparam int StModulus = 16;
  localparam int StForm = 17;
  localparam int StMsgChanged = 18;

  // MODEXP operand bytes the engine keeps, and the long-slot limit after reset
  localparam int ModexpBytes = 512;
  localparam int LongLimitReset = 4;
  localparam bit [31:0] CtrlLong = 32'h20;

  localparam int KeySlots = 32;

  localparam int FlagModN = 1;
  localparam int FlagYOdd = 2;
  localparam int FlagFormShift = 2;

  localparam bit [1:0] RespOkay = 2'b00;
  localparam bit [1:0] RespSlverr = 2'b10;
  localparam bit [1:0] RespDecerr = 2'b11;

  localparam int ReadLimit = 8;
  localparam int WriteLimit = 4;

  typedef byte unsigned bytes_t[$];

  // Test failure count, shared by every component
  int errors = 0;

  // Set by the top module when it instantiates isk_top_f
  bit full_build = 0;

  // Micro-ops issued by the sequencer, as (cycle from the first issue, port, fields), when probed
  typedef bit [95:0] uop_trace_t;
  bit probe_on = 0;
  bit probe_built = 0;
  uop_trace_t probe_trace[$];
  longint probe_first = -1;
  longint probe_last = -1;

  // Start handshake and job-done report of the probed job at the sequencer's ports
  longint probe_start = -1;
  longint probe_done = -1;
  int probe_slot = -1;

  // Descriptor fetch and record write cycles of the watched ring
  bit [63:0] watch_sq_lo;
  bit [63:0] watch_sq_hi;
  bit [63:0] watch_cq_lo;
  bit [63:0] watch_cq_hi;
  longint watch_fetch = -1;
  longint watch_record = -1;

  // Last read beat and first write burst of the watched result, for a job alone on the bus
  bit [63:0] watch_result_lo;
  bit [63:0] watch_result_hi;
  longint watch_read_last = -1;
  longint watch_result = -1;

  // The sequencer resolves a SEL's condition into imm[8] before issue, so that bit carries secret data
  // by design and is left out; the issue cycle and every other field must not depend on a secret
  function automatic void probe_issue(longint cycle, int port, int op, int dst, int srca, int srcb, int imm);
    if (!probe_on) return;
    if (port == 1 && op == 'h19) imm[8] = 1'b0;
    if (probe_first < 0) probe_first = cycle;
    probe_last = cycle;
    probe_trace.push_back({32'(cycle - probe_first), 8'(port), 8'(op), 8'(dst), 8'(srca), 8'(srcb), 24'(imm)});
  endfunction

  function automatic void probe_job(longint cycle, bit start, int slot);
    if (!probe_on) return;
    if (start && probe_start < 0) begin
      probe_start = cycle;
      probe_slot  = slot;
    end
    if (!start && slot == probe_slot && probe_done < 0) probe_done = cycle;
  endfunction

  function automatic void watch_bus(longint cycle, bit [63:0] addr, bit write);
    if (!probe_on) return;
    if (!write && addr >= watch_sq_lo && addr < watch_sq_hi && watch_fetch < 0) watch_fetch = cycle;
    if (write && addr >= watch_cq_lo && addr < watch_cq_hi) watch_record = cycle;
    if (write && addr >= watch_result_lo && addr < watch_result_hi && watch_result < 0) watch_result = cycle;
  endfunction

  function automatic void watch_read_beat(longint cycle);
    if (probe_on && watch_result < 0) watch_read_last = cycle;
  endfunction

  // Engine state printed by the top module at a hang report, when the hang probe is built in
  bit hang_probe = 0;
  bit hang_probe_ask = 0;

  // Multiplier lane use, summed by the top module when the probe is built in
  longint lane_busy_total = 0;
  bit lane_probe = 0;

  // Long products seen by the lane probe, summed over every long context. A product's span counts the
  // cycles from its first step's grant to its last step's, both included, and its tail the cycles after
  // its last step until the next product of the same context takes its first, when no other long
  // micro-op ran between them.
  longint long_products = 0;
  longint long_steps = 0;
  longint long_span = 0;
  longint long_span_peak = 0;
  longint long_to_write = 0;
  longint long_writes = 0;
  longint long_tail = 0;
  longint long_tail_peak = 0;
  longint long_chained = 0;

  // Per long context since its last LBIND: its lane, and the cycle and the lane busy sum at its first
  // product step and at its latest product's last step
  int long_lane[int];
  longint long_first_at[int];
  longint long_first_busy[int];
  longint long_last_at[int];
  longint long_last_busy[int];

  function automatic void clear_long_probe();
    long_products = 0;
    long_steps = 0;
    long_span = 0;
    long_span_peak = 0;
    long_to_write = 0;
    long_writes = 0;
    long_tail = 0;
    long_tail_peak = 0;
    long_chained = 0;
    long_lane.delete();
    long_first_at.delete();
    long_first_busy.delete();
    long_last_at.delete();
    long_last_busy.delete();
  endfunction

  function automatic void fail(string msg);
    errors++;
    $display("[%0t] ERROR %s", $time, msg);
  endfunction

  function automatic bytes_t hex_to_bytes(string hex);
    bytes_t q;
    for (int i = 0; i + 1 < hex.len(); i += 2) q.push_back(8'(hex.substr(i, i + 1).atohex()));
    return q;
  endfunction

  function automatic bit keyed(int opcode);
    return opcode == OpSign || opcode == OpEcdh || opcode == OpKeygen;
  endfunction

  function automatic string bytes_to_hex(bytes_t q);
    string s = "";
    foreach (q[i]) s = {s, $sformatf("%02x", q[i])};
    return s;
  endfunction

  // Sparse host memory with error and hold windows
  class isk_mem;
    bit [7:0] bytes[bit [63:0]];
    int unsigned beat_writes[bit [63:0]];

    typedef struct {
      bit [63:0] lo;
      bit [63:0] hi;
      bit [1:0]  resp;
      bit        on_read;
      bit        on_write;
    } window_t;
    window_t errors_at[$];
    window_t holds[$];

    function void write(bit [63:0] addr, bytes_t data);
      foreach (data[i]) bytes[addr+i] = data[i];
    endfunction

    function bytes_t read(bit [63:0] addr, int len);
      bytes_t q;
      for (int i = 0; i < len; i++) q.push_back(bytes.exists(addr + i) ? bytes[addr+i] : 8'h00);
      return q;
    endfunction

    function void fill(bit [63:0] addr, int len, byte unsigned value);
      for (int i = 0; i < len; i++) bytes[addr+i] = value;
    endfunction

    function void add_error(bit [63:0] lo, int len, bit [1:0] resp, bit on_read, bit on_write);
      errors_at.push_back('{lo, lo + len, resp, on_read, on_write});
    endfunction

    function void clear_errors();
      errors_at.delete();
    endfunction

    function void add_hold(bit [63:0] lo, int len);
      holds.push_back('{lo, lo + len, RespOkay, 1'b1, 1'b0});
    endfunction

    function void release_holds();
      holds.delete();
    endfunction

    function bit [1:0] response(bit [63:0] lo, bit [63:0] hi, bit is_read);
      foreach (errors_at[i])
      if ((is_read ? errors_at[i].on_read : errors_at[i].on_write) && lo < errors_at[i].hi && errors_at[i].lo < hi)
        return errors_at[i].resp;
      return RespOkay;
    endfunction

    function bit held(bit [63:0] lo, bit [63:0] hi);
      foreach (holds[i]) if (lo < holds[i].hi && holds[i].lo < hi) return 1;
      return 0;
    endfunction
  endclass

  // AXI4 slave over the host memory
  class isk_axi_slave;
    virtual isk_axi_if vif;
    isk_mem mem;
    int ready_percent = 70;
    int valid_percent = 80;
    int max_latency = 30;
    // Write response delay after a burst's last beat; a negative bound keeps up to max_latency / 2
    int b_delay_min = -1;
    int b_delay_max = -1;
    // Return reads and write responses oldest first across IDs rather than in a random order
    bit in_order = 0;
    longint cycle = 0;
    int reads_out = 0;
    int writes_out = 0;
    int peak_reads = 0;
    int peak_writes = 0;
    bit trace = 0;

    // Read bursts seen while logging is on
    bit log_reads = 0;
    string last_read = "none";
    string last_write = "none";
    bit [63:0] read_log_addr[$];
    int read_log_len[$];
    longint read_log_cycle[$];

    typedef struct {
      bit [3:0]  id;
      bit [63:0] addr;
      int        len;
      int        beat;
      bit [1:0]  resp;
      longint    ready_at;
    } burst_t;
    burst_t reads[$];
    burst_t writes[$];
    burst_t responses[$];
    bit [127:0] wbeats_data[$];
    bit [15:0] wbeats_strb[$];
    bit wbeats_last[$];
    longint wbeats_cycle[$];

    function new(virtual isk_axi_if vif, isk_mem mem);
      this.vif = vif;
      this.mem = mem;
    endfunction

    function void set_speed(int ready_percent, int valid_percent, int max_latency);
      this.ready_percent = ready_percent;
      this.valid_percent = valid_percent;
      this.max_latency   = max_latency;
    endfunction

    function void set_b_delay(int low, int high);
      b_delay_min = low;
      b_delay_max = high;
    endfunction

    function bit chance(int percent);
      return $urandom_range(99) < percent;
    endfunction

    function void check_burst(string kind, bit [63:0] addr, int len, bit [2:0] size,
                              bit [1:0] burst);
      bit [63:0] first = addr & ~64'hF;
      bit [63:0] last = first + 16 * (len + 1) - 1;
      if (size != 3'd4) fail($sformatf("%s size %0d at %h", kind, size, addr));
      if (burst != 2'b01) fail($sformatf("%s burst type %0d at %h", kind, burst, addr));
      if (first[63:12] != last[63:12])
        fail($sformatf("%s burst at %h, %0d beats, crosses 4 KB", kind, addr, len + 1));
    endfunction

    function void reset_state();
      reads.delete();
      writes.delete();
      responses.delete();
      wbeats_data.delete();
      wbeats_strb.delete();
      wbeats_last.delete();
      wbeats_cycle.delete();
      reads_out  = 0;
      writes_out = 0;
    endfunction

    task run();
      vif.arready <= 0;
      vif.awready <= 0;
      vif.wready  <= 0;
      vif.rvalid  <= 0;
      vif.bvalid  <= 0;
      fork
        clock_loop();
        ar_loop();
        r_loop();
        aw_loop();
        w_loop();
        b_loop();
      join_none
    endtask

    task clock_loop();
      forever begin
        @(posedge vif.clk);
        cycle++;
        if (!vif.rst_n) reset_state();
      end
    endtask

    task ar_loop();
      forever begin
        @(posedge vif.clk);
        if (vif.rst_n && vif.arvalid && vif.arready) begin
          burst_t b;
          check_burst("read", vif.araddr, vif.arlen, vif.arsize, vif.arburst);
          b.id = vif.arid;
          b.addr = vif.araddr;
          b.len = vif.arlen;
          b.beat = 0;
          b.resp = RespOkay;
          b.ready_at = cycle + $urandom_range(max_latency);
          if (trace) $display("[%0d] AR id %0d addr %h len %0d", cycle, b.id, b.addr, b.len);
          if (log_reads) begin
            read_log_addr.push_back(b.addr);
            read_log_len.push_back(16 * (b.len + 1) - int'(b.addr[3:0]));
            read_log_cycle.push_back(cycle);
          end
          last_read = $sformatf("AR addr %h len %0d at cycle %0d", b.addr, b.len, cycle);
          reads.push_back(b);
          reads_out++;
          if (reads_out > peak_reads) peak_reads = reads_out;
          if (reads_out > ReadLimit) fail($sformatf("%0d reads outstanding", reads_out));
        end
        vif.arready <= vif.rst_n && chance(ready_percent);
      end
    endtask

    // Pick a read whose latency has passed and which is the oldest of its ID
    function int pick_read();
      int candidates[$];
      bit [15:0] seen = 0;
      foreach (reads[i]) begin
        if (!seen[reads[i].id] && reads[i].ready_at <= cycle && !mem.held(
                reads[i].addr & ~64'hF, (reads[i].addr & ~64'hF) + 16 * (reads[i].len + 1)
            ))
          candidates.push_back(i);
        seen[reads[i].id] = 1;
      end
      if (candidates.size() == 0) return -1;
      if (in_order) return candidates[0];
      return candidates[$urandom_range(candidates.size()-1)];
    endfunction

    task r_loop();
      int current = -1;
      forever begin
        @(posedge vif.clk);
        if (!vif.rst_n) begin
          current = -1;
          vif.rvalid <= 0;
          continue;
        end
        if (vif.rvalid && vif.rready) begin
          reads[current].beat++;
          if (reads[current].beat > reads[current].len) begin
            reads.delete(current);
            reads_out--;
          end
          current = -1;
        end
        if (!(vif.rvalid && !vif.rready)) begin
          vif.rvalid <= 0;
          if (chance(valid_percent)) current = pick_read();
          if (current >= 0) begin
            bit [63:0] base = (reads[current].addr & ~64'hF) + 16 * reads[current].beat;
            bytes_t data = mem.read(base, 16);
            bit [127:0] word = 0;
            foreach (data[i]) word[8*i+:8] = data[i];
            vif.rid <= reads[current].id;
            vif.rdata <= word;
            vif.rresp <= reads[current].resp | mem.response(base, base + 16, 1);
            vif.rlast <= reads[current].beat == reads[current].len;
            vif.rvalid <= 1;
          end
        end
      end
    endtask

    task aw_loop();
      forever begin
        @(posedge vif.clk);
        if (vif.rst_n && vif.awvalid && vif.awready) begin
          burst_t b;
          check_burst("write", vif.awaddr, vif.awlen, vif.awsize, vif.awburst);
          b.id = vif.awid;
          b.addr = vif.awaddr;
          b.len = vif.awlen;
          b.beat = 0;
          b.resp =
              mem.response(vif.awaddr & ~64'hF, (vif.awaddr & ~64'hF) + 16 * (vif.awlen + 1), 0);
          if (trace) $display("[%0d] AW id %0d addr %h len %0d", cycle, b.id, b.addr, b.len);
          last_write = $sformatf("AW addr %h len %0d at cycle %0d", b.addr, b.len, cycle);
          writes.push_back(b);
          writes_out++;
          if (writes_out > peak_writes) peak_writes = writes_out;
          if (writes_out > WriteLimit)
            fail($sformatf(
                 "%0d writes outstanding at cycle %0d: AW id %0d len %0d addr %h, waiting for B%s",
                 writes_out,
                 cycle,
                 b.id,
                 b.len,
                 b.addr,
                 outstanding_writes()
                 ));
        end
        vif.awready <= vif.rst_n && chance(ready_percent);
      end
    endtask

    // List the write bursts taken and not yet answered, as id/beats
    function string outstanding_writes();
      string text = "";
      foreach (responses[i])
      text = {text, $sformatf(" %0d/%0d", responses[i].id, responses[i].len + 1)};
      text = {text, ", waiting for W"};
      foreach (writes[i]) text = {text, $sformatf(" %0d/%0d", writes[i].id, writes[i].len + 1)};
      return text;
    endfunction

    // Apply W beats to the oldest address burst
    function void apply_beats();
      while (writes.size() > 0 && wbeats_data.size() > 0) begin
        burst_t b = writes[0];
        bit [63:0] base = (b.addr & ~64'hF) + 16 * b.beat;
        bit last = wbeats_last.pop_front();
        bit [127:0] data = wbeats_data.pop_front();
        bit [15:0] strb = wbeats_strb.pop_front();
        longint taken_at = wbeats_cycle.pop_front();
        if (b.resp == RespOkay) begin
          if (trace) $display("[%0d] W addr %h strb %h data %h", cycle, base, strb, data);
          for (int i = 0; i < 16; i++) if (strb[i]) mem.bytes[base+i] = data[8*i+:8];
          if (strb != 0)
            mem.beat_writes[base] = mem.beat_writes.exists(base) ? mem.beat_writes[base] + 1 : 1;
        end
        if (last != (b.beat == b.len))
          fail($sformatf(
               "wlast %0d on beat %0d of a %0d-beat burst at %h", last, b.beat, b.len + 1, b.addr));
        writes[0].beat++;
        if (last) begin
          if (b_delay_min >= 0 && b_delay_max >= b_delay_min)
            b.ready_at = taken_at + $urandom_range(b_delay_max, b_delay_min);
          else b.ready_at = cycle + $urandom_range(max_latency / 2);
          responses.push_back(b);
          void'(writes.pop_front());
        end
      end
    endfunction

    task w_loop();
      forever begin
        @(posedge vif.clk);
        if (vif.rst_n && vif.wvalid && vif.wready) begin
          wbeats_data.push_back(vif.wdata);
          wbeats_strb.push_back(vif.wstrb);
          wbeats_last.push_back(vif.wlast);
          wbeats_cycle.push_back(cycle);
        end
        apply_beats();
        vif.wready <= vif.rst_n && chance(ready_percent);
      end
    endtask

    task b_loop();
      int current = -1;
      forever begin
        @(posedge vif.clk);
        if (!vif.rst_n) begin
          current = -1;
          vif.bvalid <= 0;
          continue;
        end
        if (vif.bvalid && vif.bready) begin
          responses.delete(current);
          writes_out--;
          current = -1;
        end
        if (!(vif.bvalid && !vif.bready)) begin
          int candidates[$];
          bit [15:0] seen = 0;
          vif.bvalid <= 0;
          foreach (responses[i]) begin
            if (!seen[responses[i].id] && responses[i].ready_at <= cycle) candidates.push_back(i);
            seen[responses[i].id] = 1;
          end
          if (candidates.size() > 0 && chance(valid_percent)) begin
            current = in_order ? candidates[0] : candidates[$urandom_range(candidates.size()-1)];
            vif.bid <= responses[current].id;
            vif.bresp <= responses[current].resp;
            vif.bvalid <= 1;
          end
        end
      end
    endtask
  endclass

  // AXI4-Lite master
  class isk_axil_driver;
    virtual isk_axil_if vif;
    semaphore lock;
    int max_gap = 3;

    function new(virtual isk_axil_if vif);
      this.vif = vif;
      lock = new(1);
    endfunction

    task idle();
      vif.awvalid <= 0;
      vif.wvalid  <= 0;
      vif.arvalid <= 0;
      vif.bready  <= 0;
      vif.rready  <= 0;
    endtask

    task write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
      lock.get();
      fork
        begin
          repeat ($urandom_range(max_gap)) @(posedge vif.clk);
          vif.awaddr  <= addr;
          vif.awvalid <= 1;
          do @(posedge vif.clk); while (!vif.awready);
          vif.awvalid <= 0;
        end
        begin
          repeat ($urandom_range(max_gap)) @(posedge vif.clk);
          vif.wdata  <= data;
          vif.wstrb  <= strb;
          vif.wvalid <= 1;
          do @(posedge vif.clk); while (!vif.wready);
          vif.wvalid <= 0;
        end
      join
      vif.bready <= 1;
      do @(posedge vif.clk); while (!vif.bvalid);
      if (vif.bresp != RespOkay) fail($sformatf("s_axil write %h response %0d", addr, vif.bresp));
      vif.bready <= 0;
      lock.put();
    endtask

    task read(bit [11:0] addr, output bit [31:0] data);
      lock.get();
      read_held(addr, data);
      lock.put();
    endtask

    // Read while the caller holds the lock
    task read_held(bit [11:0] addr, output bit [31:0] data);
      repeat ($urandom_range(max_gap)) @(posedge vif.clk);
      vif.araddr  <= addr;
      vif.arvalid <= 1;
      do @(posedge vif.clk); while (!vif.arready);
      vif.arvalid <= 0;
      vif.rready  <= 1;
      do @(posedge vif.clk); while (!vif.rvalid);
      data = vif.rdata;
      if (vif.rresp != RespOkay) fail($sformatf("s_axil read %h response %0d", addr, vif.rresp));
      vif.rready <= 0;
    endtask

    // Take the lock within a number of cycles, so that a report never waits on a hung access
    task try_lock(int cycles, output bit got);
      got = lock.try_get();
      for (int i = 0; i < cycles && !got; i++) begin
        @(posedge vif.clk);
        got = lock.try_get();
      end
    endtask

    function string levels();
      return $sformatf(
          "valid/ready aw %0b/%0b w %0b/%0b b %0b/%0b ar %0b/%0b r %0b/%0b",
          vif.awvalid,
          vif.awready,
          vif.wvalid,
          vif.wready,
          vif.bvalid,
          vif.bready,
          vif.arvalid,
          vif.arready,
          vif.rvalid,
          vif.rready
      );
    endfunction

    task expect_reg(bit [11:0] addr, bit [31:0] value, string what, bit [31:0] mask = '1);
      bit [31:0] data;
      read(addr, data);
      if ((data & mask) !== (value & mask))
        fail($sformatf("%s at %h: read %h, expected %h (mask %h)", what, addr, data, value, mask));
    endtask
  endclass

  // One descriptor with its prediction
  class isk_job;
    rand bit [7:0] opcode;
    rand bit [3:0] ctx;
    rand bit [7:0] flags;
    rand int kind;
    rand int digest_len;
    bit [63:0] tag;
    string operand[4];
    bit [63:0] operand_addr[4];
    bit [63:0] result_addr;
    int result_len;
    int ring;
    bit [12:0] index;

    // Outcomes the scoreboard accepts, one bit per status, and the result bytes for OK
    bit [31:0] allowed;
    string ok_results[$];
    int load_handle = -1;
    int phase_status[$];
    string phase_result[$];
    bit skip_record;
    bit check_untouched = 1;

    // Operands and result placed across a 4 KB page boundary, operand k in bit k and the result in bit 4
    bit [4:0] cross_page = 0;

    // Cofactor byte of a CTX_LOAD of form E or M; a negative value leaves byte 12 random
    int cofactor = -1;

    // Build F: key slot, the model's key record and the entropy offsets the job may draw from
    int key_slot = 0;
    int key_id = -1;
    int handle = -1;
    longint rng_lo = -1;
    longint rng_match = -1;
    bit rng_redraw;
    int status = -1;

    constraint legal_c {
      kind inside {[0 : GenKinds - 1]};
      digest_len inside {[0 : 80]};
      flags inside {[0 : 3]};
    }

    function string describe();
      return $sformatf(
          "ring %0d index %0d wrap %0d opcode %02h ctx %0d flags %0d tag %h",
          ring,
          index[11:0],
          index[12],
          opcode,
          ctx,
          flags,
          tag
      );
    endfunction

    // Descriptor image, little-endian fields
    function bytes_t image();
      bytes_t q;
      bit [511:0] d = 0;
      d[7:0] = opcode;
      d[11:8] = ctx;
      d[31:24] = flags;

      // Fill the key byte and reserved bytes, which build V ignores
      d[23:16] = 8'($urandom);
      if (keyed(opcode)) d[20:16] = 5'(key_slot);
      d[127:96] = $urandom;
      if (cofactor >= 0) d[103:96] = 8'(cofactor);
      for (int k = 0; k < 4; k++) begin
        d[32+16*k+:16]  = 16'(operand[k].len() / 2);
        d[192+64*k+:64] = operand_addr[k];
      end
      d[191:128] = tag;
      d[511:448] = result_addr;
      for (int i = 0; i < 64; i++) q.push_back(d[8*i+:8]);
      return q;
    endfunction
  endclass

  // Host-side ring state, scoreboard and completion checking
  class isk_ring;
    int number;
    bit [63:0] sq_base;
    bit [63:0] cq_base;
    int size;
    bit [12:0] prod;
    bit [12:0] comp;
    isk_job pending[$];
    int completed = 0;
    int phase = 0;
    bit abort_tail = 0;
    bit aborted_seen = 0;

    function new(int number);
      this.number = number;
    endfunction

    function bit [12:0] next(bit [12:0] index);
      if (index[11:0] == 12'(size - 1)) return {~index[12], 12'd0};
      return index + 1;
    endfunction

    function bit [11:0] reg_addr(bit [11:0] offset);
      return RingBase + RingStride * number + offset;
    endfunction

    function int outstanding();
      return pending.size();
    endfunction
  endclass

  // s_key message kinds: well-formed, then the malformed kinds by their KEY_STATUS reason
  localparam int MsgGood = 0;
  localparam int MsgSlot = 1;
  localparam int MsgWords = 2;
  localparam int MsgReserved = 3;
  localparam int MsgLastEarly = 4;
  localparam int MsgLastMissing = 5;

  function automatic bit [63:0] hex_word(string hex);
    return {hex.substr(0, 7).atohex(), hex.substr(8, 15).atohex()};
  endfunction

  // Root-of-trust model on s_key
  class isk_key_driver;
    virtual isk_stream_if vif;
    int stall_percent = 30;
    int max_stall = 6;
    bit hold = 0;
    bit abandon = 0;
    int words_sent = 0;
    bit busy = 0;
    longint first_accept = -1;
    longint cycle = 0;

    function new(virtual isk_stream_if vif);
      this.vif = vif;
      vif.valid = 0;
      vif.last = 0;
      vif.data = 0;
    endfunction

    // Words and last flags of one message; slot_field returns the SLOT field sent
    function void build(int slot, string key_hex, int kind, ref bit [63:0] words[$], ref bit lasts[$],
                        output int slot_field);
      bit [63:0] key_words[$];
      bit [63:0] header;
      int count;
      words.delete();
      lasts.delete();
      for (int i = key_hex.len() - 16; i >= 0; i -= 16) key_words.push_back(hex_word(key_hex.substr(i, i + 15)));
      count = key_words.size();
      header = {52'd0, 4'(count), 8'(slot)};
      case (kind)
        MsgSlot: header[7:0] = 8'($urandom_range(32, 255));
        MsgWords: header[11:8] = $urandom_range(1) ? 4'd0 : 4'($urandom_range(10, 15));
        MsgReserved: header[$urandom_range(12, 63)] = 1'b1;
        default: ;
      endcase
      slot_field = header[7:0];
      words.push_back(header);
      lasts.push_back(kind == MsgLastEarly && count == 1);
      foreach (key_words[i]) begin
        words.push_back(key_words[i]);
        lasts.push_back(kind != MsgLastMissing && i == count - 1);
      end

      // Cut the message at an early last, or run on past the missing one
      if (kind == MsgLastEarly && count > 1) begin
        int cut = $urandom_range(0, count - 1);
        while (words.size() > cut + 1) begin
          void'(words.pop_back());
          void'(lasts.pop_back());
        end
        lasts[cut] = 1;
      end
      if (kind == MsgLastMissing) begin
        int extra = $urandom_range(1, 3);
        for (int i = 0; i < extra; i++) begin
          words.push_back({$urandom, $urandom});
          lasts.push_back(i == extra - 1);
        end
      end
    endfunction

    // Send one message with random stalls; completed is clear when a reset abandoned it
    task send(bit [63:0] words[$], bit lasts[$], output bit completed);
      completed = 0;
      busy = 1;
      words_sent = 0;
      abandon = 0;
      foreach (words[i]) begin
        vif.valid <= 0;
        if ($urandom_range(99) < stall_percent) repeat ($urandom_range(1, max_stall)) @(posedge vif.clk);
        while (hold && !abandon) @(posedge vif.clk);
        if (abandon) break;
        vif.data  <= words[i];
        vif.last  <= lasts[i];
        vif.valid <= 1;
        do @(posedge vif.clk); while (!(vif.ready && vif.rst_n) && !abandon);
        if (abandon) break;
        if (first_accept < 0) first_accept = cycle;
        words_sent++;
      end
      vif.valid <= 0;
      vif.last <= 0;
      completed = !abandon;
      busy = 0;
    endtask

    task count_cycles();
      forever begin
        @(posedge vif.clk);
        cycle++;
      end
    endtask
  endclass

  // Entropy source: a DRBG from the test seed with random stalls and long pauses
  class isk_rng_driver;
    virtual isk_stream_if vif;
    int stall_percent = 20;
    int max_stall = 4;
    int pause_percent = 0;
    int pause_min = 5000;
    int pause_max = 20000;
    bit paused = 0;
    int grant = 0;
    bit offered = 0;
    longint forced[longint];
    longint pauses = 0;

    function new(virtual isk_stream_if vif);
      this.vif = vif;
      vif.valid = 0;
      vif.last = 0;
      vif.data = 0;
    endfunction

    // Put the words of a big-endian string at arrival offsets from offset on, least significant first
    function void force_words(longint offset, string hex);
      for (int i = hex.len() - 16, k = 0; i >= 0; i -= 16, k++) forced[offset+k] = hex_word(hex.substr(i, i + 15));
    endfunction

    task run();
      forever begin
        longint word;
        longint offset;
        vif.valid <= 0;

        // While paused, offer only the words granted
        if ((paused && grant == 0) || !vif.rst_n) begin
          @(posedge vif.clk);
          continue;
        end
        if ($urandom_range(99) < stall_percent) repeat ($urandom_range(1, max_stall)) @(posedge vif.clk);
        if ($urandom_range(999) < 10 * pause_percent) begin
          pauses++;
          repeat ($urandom_range(pause_min, pause_max)) @(posedge vif.clk);
        end
        if (paused && grant == 0) continue;
        if (paused) grant--;
        offered = 1;
        word   = isk_model_rng_draw();
        offset = isk_model_rng_count();
        if (forced.exists(offset)) word = forced[offset];
        vif.data  <= word;
        vif.valid <= 1;
        do @(posedge vif.clk); while (!(vif.ready && vif.rst_n));
        isk_model_rng_arrive(word);
        offered = 0;
      end
    endtask
  endclass

  // Search of every m_axi write beat and s_axil read word for the words of any key ever stored
  class isk_leak_monitor;
    virtual isk_axi_if axi_vif;
    virtual isk_axil_if axil_vif;
    bit secret64[bit [63:0]];
    bit secret32[bit [31:0]];
    bit [7:0] tail[$];
    longint beats = 0;
    longint reads = 0;
    int keys = 0;
    int secrets = 0;

    function new(virtual isk_axi_if axi_vif, virtual isk_axil_if axil_vif);
      this.axi_vif  = axi_vif;
      this.axil_vif = axil_vif;
    endfunction

    // Register a key; words of low or high weight also occur in tags and record fields, so they are left out
    function void add_key(string hex);
      for (int i = 0; i + 16 <= hex.len(); i += 16) begin
        bit [63:0] word = hex_word(hex.substr(i, i + 15));
        bit [63:0] swapped;
        if ($countones(word) < 12 || $countones(word) > 52) continue;
        swapped = {<<8{word}};
        secret64[word] = 1;
        secret64[swapped] = 1;
        for (int h = 0; h < 2; h++) begin
          bit [31:0] half = word[32*h+:32];
          bit [31:0] half_swapped;
          if ($countones(half) < 8 || $countones(half) > 24) continue;
          half_swapped = {<<8{half}};
          secret32[half] = 1;
          secret32[half_swapped] = 1;
        end
      end
      keys++;
    endfunction

    // Register every 8-byte window of a secret that is not a key, such as a MODEXP exponent
    function void add_secret(string hex);
      for (int offset = 0; offset < 8 && 2 * offset + 16 <= hex.len(); offset++) begin
        string rest = hex.substr(2 * offset, hex.len() - 1);
        for (int i = 0; i + 16 <= rest.len(); i += 16) begin
          bit [63:0] word = hex_word(rest.substr(i, i + 15));
          bit [63:0] swapped;
          if ($countones(word) < 12 || $countones(word) > 52) continue;
          swapped = {<<8{word}};
          secret64[word] = 1;
          secret64[swapped] = 1;
        end
      end
      secrets++;
    endfunction

    task run();
      forever begin
        @(posedge axi_vif.clk);
        if (axi_vif.rst_n && axi_vif.wvalid && axi_vif.wready) begin
          beats++;
          for (int i = 0; i < 16; i++) begin
            if (!axi_vif.wstrb[i]) begin
              tail.delete();
              continue;
            end
            tail.push_back(axi_vif.wdata[8*i+:8]);
            if (tail.size() > 8) void'(tail.pop_front());
            if (tail.size() == 8) begin
              bit [63:0] word = {tail[0], tail[1], tail[2], tail[3], tail[4], tail[5], tail[6], tail[7]};
              if (secret64.exists(word))
                fail($sformatf("secret word %h written on m_axi at %h", word, axi_vif.awaddr));
            end
          end
        end
        if (axil_vif.rvalid && axil_vif.rready) begin
          reads++;
          if (secret32.exists(axil_vif.rdata))
            fail($sformatf("key bits %h read on s_axil", axil_vif.rdata));
        end
      end
    endtask
  endclass

  // Engine environment: memory, buses, rings and the model's view of the contexts
  class isk_env;
    virtual isk_axi_if axi_vif;
    virtual isk_axil_if axil_vif;
    isk_mem mem;
    isk_axi_slave slave;
    isk_axil_driver axil;
    isk_ring rings[Rings];
    int ctx_handle[Contexts];
    bit [63:0] heap_next;
    bit [63:0] heap_end;
    longint last_progress;
    longint hang_cycles = 300000;

    // Cycle of the last checked record, or of the last time no job was pending
    longint progress_at = 0;
    int jobs_checked = 0;
    bit use_irq = 0;
    int tag_next = 1;

    // Build F streams, the key search and the first entropy offset the next single job may draw
    isk_key_driver keys;
    isk_rng_driver rng;
    isk_leak_monitor leaks;
    longint rng_floor = 0;

    // Place operands on 64-byte lines with no random offset, so that one job's bus traffic repeats
    bit fixed_layout = 0;

    function new(virtual isk_axi_if axi_vif, virtual isk_axil_if axil_vif);
      this.axi_vif = axi_vif;
      this.axil_vif = axil_vif;
      mem = new();
      slave = new(axi_vif, mem);
      axil = new(axil_vif);
      leaks = new(axi_vif, axil_vif);
      foreach (rings[r]) rings[r] = new(r);
      foreach (ctx_handle[k]) ctx_handle[k] = -1;
      heap_next = 64'h0000_0001_0000_0000;
      heap_end  = 64'h0000_0001_4000_0000;
    endfunction

    function longint cycle();
      return slave.cycle;
    endfunction

    // Allocate host memory at a random byte offset
    function bit [63:0] alloc(int len, int align = 1);
      bit [63:0] addr = heap_next + $urandom_range(31);
      if (fixed_layout) begin
        addr  = heap_next;
        align = 64;
      end
      addr = (addr + align - 1) & ~64'(align - 1);

      // Keep each buffer inside one 4 KB page, so that no job's bursts split where another's do not
      if (fixed_layout && addr[11:0] + len + 32 > 4096) addr = {addr[63:12] + 52'd1, 12'd0};
      heap_next = addr + len + 32;
      if (heap_next > heap_end) heap_next = 64'h0000_0001_0000_0000;
      return addr;
    endfunction

    // Allocate a buffer that starts below a 4 KB boundary and ends above it, with pad bytes free on
    // either side
    function bit [63:0] alloc_across(int len, int pad = 0);
      bit [63:0] block = alloc(2 * (len + pad) + 4096 + 64);

      // Take the boundary at least len + pad bytes into the block, so that the buffer never reaches
      // below it into the buffer allocated before
      bit [63:0] page = (block + len + pad + 4095) & ~64'hFFF;
      return page - $urandom_range(1, len - 1);
    endfunction

    // Set up ring r stopped, with random bases, and enable it
    task setup_ring(int r, int size, bit level = 0, int weight = 1, int inflight = 16,
                    bit enable = 1, bit long_ring = 0);
      isk_ring ring = rings[r];
      bit [31:0] ctrl;
      ring.size = size;
      ring.sq_base = alloc(64 * size, 64);
      ring.cq_base = alloc(16 * size, 16);
      if ($urandom_range(3) == 0) begin
        // Place the queues just below a 4 KB line to draw split bursts
        ring.sq_base = alloc(64 * size + 4096, 4096) + 4096 -
            64 * $urandom_range(1, size > 4 ? 4 : size);
        ring.cq_base = alloc(16 * size + 4096, 4096) + 4096 -
            16 * $urandom_range(1, size > 8 ? 8 : size);
        heap_next = ring.cq_base + 16 * size + 64;
      end
      ring.prod = 0;
      ring.comp = 0;
      ring.pending.delete();

      // Stop the ring first, since a running ring ignores base and size writes
      axil.write(ring.reg_addr(RingCtrl), 0);
      axil.write(ring.reg_addr(RingSqBaseLo), ring.sq_base[31:0]);
      axil.write(ring.reg_addr(RingSqBaseHi), ring.sq_base[63:32]);
      axil.write(ring.reg_addr(RingCqBaseLo), ring.cq_base[31:0]);
      axil.write(ring.reg_addr(RingCqBaseHi), ring.cq_base[63:32]);
      axil.write(ring.reg_addr(RingSize), size);
      axil.write(ring.reg_addr(RingIrqEn), 32'h3);
      ctrl = {16'd0, 4'(inflight - 1), 4'(weight - 1), 2'd0, long_ring, level, 3'd0, enable};
      axil.write(ring.reg_addr(RingCtrl), ctrl);
    endtask

    task set_ctrl(int r, bit enable, bit level = 0, int weight = 1, int inflight = 16, bit long_ring = 0);
      axil.write(rings[r].reg_addr(RingCtrl), {
                 16'd0, 4'(inflight - 1), 4'(weight - 1), 2'd0, long_ring, level, 3'd0, enable});
    endtask

    // Build a job from model-generated operands
    function isk_job make_job(int handle, int opcode, int ctx, int flags = 0, int kind = GenValid,
                              int digest_len = 32);
      isk_job job = new();
      job.opcode = opcode;
      job.ctx = ctx;
      job.flags = flags;
      job.kind = kind;
      job.digest_len = digest_len;
      if (handle >= 0) begin
        isk_model_gen(handle, opcode, flags, kind, digest_len);
        for (int k = 0; k < 4; k++) job.operand[k] = isk_model_operand(k);

        // Load an E or M curve with its form and cofactor
        if (opcode == OpCtxLoad && isk_model_curve_form(handle) > 0) begin
          job.flags = 8'(isk_model_curve_form(handle) << FlagFormShift);
          job.cofactor = isk_model_curve_cofactor(handle);
        end
      end else begin
        for (int k = 0; k < 4; k++) job.operand[k] = "";
      end
      return job;
    endfunction

    // Build a MODEXP from model-generated operands; its ctx, key and flags fields are random since the
    // engine ignores them
    function isk_job make_modexp(int m_bits, int e_bits, int m_kind = ModOdd, int b_kind = BaseRandom,
                                 int e_kind = ExpRandom);
      isk_job job = new();
      job.opcode = OpModexp;
      job.ctx = 4'($urandom);
      job.flags = 8'($urandom);
      isk_model_gen_modexp(m_bits, m_kind, b_kind, e_bits, e_kind);
      for (int k = 0; k < 4; k++) job.operand[k] = isk_model_operand(k);
      return job;
    endfunction

    // MODEXP for the random mixes: mostly valid, with each operand fault now and then
    function isk_job random_modexp(int max_m_bits, int max_e_bits);
      int m_kind = ModOdd;
      int b_kind = BaseRandom;
      int e_kind = ExpRandom;
      int pick = $urandom_range(19);
      isk_job job;
      case (pick)
        0: m_kind = ModEven;
        1: m_kind = $urandom_range(1) ? ModOne : ModZero;
        2: b_kind = $urandom_range(1) ? BaseM : BaseAboveM;
        3: b_kind = $urandom_range(BaseZero, BaseMMinus1);
        4: e_kind = $urandom_range(ExpZero, ExpOnes);
        default: ;
      endcase
      job = make_modexp($urandom_range(2, max_m_bits), $urandom_range(1, max_e_bits), m_kind, b_kind, e_kind);
      if ($urandom_range(3) == 0) job.operand[2] = {"00", job.operand[2]};
      return job;
    endfunction

    function void attach_streams(virtual isk_stream_if key_vif, virtual isk_stream_if rng_vif);
      keys = new(key_vif);
      rng  = new(rng_vif);
    endfunction

    // Load a key through s_key and tell the model once its last word is taken
    task load_key(int slot, string key_hex, int kind = MsgGood, output int slot_field);
      bit [63:0] words[$];
      bit lasts[$];
      bit completed;
      keys.build(slot, key_hex, kind, words, lasts, slot_field);
      keys.send(words, lasts, completed);
      if (completed && kind == MsgGood) begin
        void'(isk_model_key_set(slot, key_hex));
        leaks.add_key(key_hex);
      end
    endtask

    // Predict against the context state as seen in ring order
    function void predict(isk_job job);
      int st;
      isk_model_set_slot(job.key_slot);
      isk_model_set_cofactor(job.cofactor);
      job.handle = ctx_handle[job.ctx];
      st = isk_model_predict(
          ctx_handle[job.ctx],
          job.opcode,
          job.flags,
          job.operand[0],
          job.operand[1],
          job.operand[2],
          job.operand[3]
      );
      job.key_id = isk_model_predicted_key();
      job.allowed = 32'(isk_model_allowed(st));
      job.ok_results.delete();
      job.phase_status = '{st};
      job.phase_result = '{isk_model_result()};
      if (st == StOk) job.ok_results.push_back(isk_model_result());

      // Build F treats a MODEXP exponent as secret, so its bytes must never be written on m_axi
      if (full_build && job.opcode == OpModexp && st == StOk) leaks.add_secret(job.operand[2]);
      if (job.opcode == OpCtxLoad) begin
        job.load_handle = isk_model_load_handle();
        ctx_handle[job.ctx] = job.load_handle;
      end
    endfunction

    // Add an alternative outcome predicted on another context state
    function void predict_also(isk_job job, int handle);
      int st;
      isk_model_set_slot(job.key_slot);
      isk_model_set_cofactor(job.cofactor);
      st = isk_model_predict(
          handle,
          job.opcode,
          job.flags,
          job.operand[0],
          job.operand[1],
          job.operand[2],
          job.operand[3]
      );
      job.allowed |= 32'(isk_model_allowed(st));
      job.phase_status.push_back(st);
      job.phase_result.push_back(isk_model_result());
      if (st == StOk) job.ok_results.push_back(isk_model_result());
    endfunction

    function int result_bytes(isk_job job);
      int handle = ctx_handle[job.ctx];
      int pbytes, nbytes;
      if (handle < 0) return 0;
      pbytes = (isk_model_curve_bits(handle, 0) + 7) / 8;
      nbytes = (isk_model_curve_bits(handle, 1) + 7) / 8;
      case (job.opcode)
        OpFadd, OpFsub, OpFmul, OpFsqr, OpFinv, OpFexp:
        return (job.flags & FlagModN) ? nbytes : pbytes;
        OpPadd, OpPdbl, OpPmul, OpPmul2, OpDecompress, OpKeygen: return 2 * pbytes;
        OpSign: return 2 * nbytes;
        OpEcdh: return pbytes;
        default: return 0;
      endcase
    endfunction

    // Place operands and result buffer in host memory
    function void place(isk_job job);
      for (int k = 0; k < 4; k++) begin
        bytes_t data = hex_to_bytes(job.operand[k]);
        if (data.size() == 0) job.operand_addr[k] = 64'(64'h0BAD_0000 + k);
        else if (job.cross_page[k] && data.size() > 1) job.operand_addr[k] = alloc_across(data.size());
        else job.operand_addr[k] = alloc(data.size());
        mem.write(job.operand_addr[k], data);
      end
      job.result_len = 0;
      foreach (job.ok_results[i])
      if (job.ok_results[i].len() / 2 > job.result_len)
        job.result_len = job.ok_results[i].len() / 2;
      if (job.result_len == 0) job.result_len = 132;
      if (job.cross_page[4] && job.result_len > 1) job.result_addr = alloc_across(job.result_len, 16);
      else job.result_addr = alloc(job.result_len + 32) + 16;
      mem.fill(job.result_addr - 16, job.result_len + 32, 8'hA5);
    endfunction

    // Write descriptors at PROD and bump PROD
    task submit(int r, isk_job jobs[$], bit bump = 1);
      isk_ring ring = rings[r];
      foreach (jobs[i]) begin
        isk_job job = jobs[i];
        bit [63:0] slot;

        // Collect records while the ring is full, or a backlog longer than the ring never drains
        if (ring.pending.size() >= ring.size) begin
          last_progress = cycle();
          if (bump) axil.write(ring.reg_addr(RingProd), 32'(ring.prod));
        end
        while (ring.pending.size() >= ring.size) begin
          repeat ($urandom_range(20, 200)) @(posedge axi_vif.clk);
          collect(r);
          if (ring.pending.size() >= ring.size && cycle() - last_progress > hang_cycles) begin
            report_rings();
            fail($sformatf(
                 "hang: ring %0d full with %0d jobs pending, oldest %s",
                 r,
                 ring.pending.size(),
                 ring.pending[0].describe()
                 ));
            stop_after_hang();
          end
        end
        if (jobs_pending() == 0) progress_at = cycle();
        job.ring  = r;
        job.index = ring.prod;
        if (job.tag == 0) job.tag = {32'(r), 32'(tag_next++)};
        if (job.allowed == 0) predict(job);
        place(job);
        slot = ring.sq_base + 64 * ring.prod[11:0];
        mem.write(slot, job.image());
        mem.fill(ring.cq_base + 16 * ring.prod[11:0], 16, 8'hEE);
        mem.beat_writes[ring.cq_base+16*ring.prod[11:0]] = 0;
        ring.pending.push_back(job);
        ring.prod = ring.next(ring.prod);
        if (bump && (i == jobs.size() - 1 || $urandom_range(3) == 0))
          axil.write(ring.reg_addr(RingProd), 32'(ring.prod));
      end
      if (!bump) return;
      axil.write(ring.reg_addr(RingProd), 32'(ring.prod));
    endtask

    // Check one completion record against the oldest pending job
    function void check_record(int r);
      isk_ring ring = rings[r];
      isk_job job = ring.pending.pop_front();
      bit [63:0] slot = ring.cq_base + 16 * ring.comp[11:0];
      bytes_t rec = mem.read(slot, 16);
      bit [63:0] tag = 0;
      int st = rec[8];
      int writes = mem.beat_writes.exists(slot) ? mem.beat_writes[slot] : 0;
      for (int i = 0; i < 8; i++) tag[8*i+:8] = rec[i];
      job.status = st;
      jobs_checked++;
      last_progress = cycle();
      progress_at = cycle();
      ring.completed++;
      if (job.skip_record) begin
        ring.comp = ring.next(ring.comp);
        return;
      end
      if (writes != 1) fail($sformatf("record of %s written %0d times", job.describe(), writes));
      if (!job.allowed[st])
        fail($sformatf("%s: status %0d, expected mask %h", job.describe(), st, job.allowed));
      if (st == StDescError) begin
        if (tag != 0 || rec[9] != 0)
          fail($sformatf("%s: DESC_ERROR record tag %h opcode %02h", job.describe(), tag, rec[9]));
      end else begin
        if (tag != job.tag) fail($sformatf("%s: record tag %h", job.describe(), tag));
        if (rec[9] != job.opcode) fail($sformatf("%s: record opcode %02h", job.describe(), rec[9]));
      end
      if ({rec[11], rec[10]} != 16'(job.index))
        fail($sformatf("%s: record index %h", job.describe(), {rec[11], rec[10]}));
      if ({rec[15], rec[14], rec[13], rec[12]} != 0)
        fail($sformatf("%s: record bytes 12..15 nonzero", job.describe()));

      // Outcomes under a context reload go old curve, then CTX_INVALID, then new curve
      if (job.phase_status.size() > 1) begin
        int found = -1;
        for (int p = ring.phase; p < job.phase_status.size() && found < 0; p++)
        if (job.phase_status[p] == st && (st != StOk || bytes_to_hex(
                mem.read(job.result_addr, job.phase_result[p].len() / 2)
            ) == job.phase_result[p]))
          found = p;
        if (found < 0)
          fail($sformatf(
               "%s: status %0d fits no context state from phase %0d on",
               job.describe(),
               st,
               ring.phase
               ));
        else ring.phase = found;
      end

      // Once one record of an aborted ring says ABORTED, every later accepted one does
      if (ring.abort_tail) begin
        if (ring.aborted_seen && st != StAborted)
          fail($sformatf("%s: status %0d after an ABORTED record", job.describe(), st));
        if (st == StAborted) ring.aborted_seen = 1;
      end else ring.aborted_seen = 0;

      // Compare result bytes and the guard bytes around them
      begin
        bytes_t below = mem.read(job.result_addr - 16, 16);
        bytes_t after;
        string seen;
        bit match = 0;
        foreach (below[i])
        if (below[i] != 8'hA5) begin
          fail($sformatf("%s: write below the result at %h", job.describe(), job.result_addr));
          break;
        end
        if (st == StOk && job.ok_results.size() > 0 && job.ok_results[0].len() > 0) begin
          seen = bytes_to_hex(mem.read(job.result_addr, job.ok_results[0].len() / 2));
          foreach (job.ok_results[i]) if (seen == job.ok_results[i]) match = 1;
          if (!match)
            fail($sformatf("%s: result %s, expected %s", job.describe(), seen, job.ok_results[0]));
          after = mem.read(job.result_addr + job.ok_results[0].len() / 2, 16);
          foreach (after[i])
          if (after[i] != 8'hA5) fail($sformatf("%s: write past the result", job.describe()));
        end else if (st == StOk && keyed(job.opcode)) begin
          check_keyed(job);
        end else if (st != StOk && st != StBusError && st != StAborted && job.check_untouched) begin
          after = mem.read(job.result_addr, job.result_len);
          foreach (after[i])
          if (after[i] != 8'hA5) begin
            fail($sformatf("%s: status %0d but result bytes written at %h", job.describe(), st,
                           job.result_addr));
            break;
          end
        end
      end
      ring.comp = ring.next(ring.comp);
    endfunction

    // Results of SIGN, ECDH and KEYGEN, which the model checks rather than predicts
    function void check_keyed(isk_job job);
      int pbytes;
      int nbytes;
      int len;
      int bad;
      string seen;
      bytes_t after;
      if (job.handle < 0 || job.key_id < 0) begin
        fail($sformatf("%s: OK with no key the model knows", job.describe()));
        return;
      end
      pbytes = (isk_model_curve_bits(job.handle, 0) + 7) / 8;
      nbytes = (isk_model_curve_bits(job.handle, 1) + 7) / 8;
      len = job.opcode == OpSign ? 2 * nbytes : job.opcode == OpEcdh ? pbytes : 2 * pbytes;
      seen = bytes_to_hex(mem.read(job.result_addr, len));
      after = mem.read(job.result_addr + len, 16);
      foreach (after[i])
      if (after[i] != 8'hA5) begin
        fail($sformatf("%s: write past the result", job.describe()));
        break;
      end
      case (job.opcode)
        OpSign:
        bad = isk_model_check_sign(job.handle, job.key_id, job.operand[0], seen, job.rng_lo,
                                   isk_model_rng_count());
        OpEcdh: bad = isk_model_check_ecdh(job.handle, job.key_id, job.operand[0], seen);
        default:
        bad = isk_model_check_keygen(job.handle, job.key_id, seen, job.rng_lo, isk_model_rng_count());
      endcase
      if (bad) fail($sformatf("%s: %s", job.describe(), isk_model_message()));
      job.rng_match  = isk_model_match_offset();
      job.rng_redraw = isk_model_redraw();
      if (!bad && job.rng_match >= 0) rng_floor = job.rng_match + 1;
      if (!bad && job.opcode == OpKeygen && isk_model_key_hex(job.key_id) != "")
        leaks.add_key(isk_model_key_hex(job.key_id));
    endfunction

    // Read COMP and check every record it passed
    task collect(int r);
      isk_ring ring = rings[r];
      bit [31:0] comp;
      axil.read(ring.reg_addr(RingComp), comp);
      while (ring.comp != comp[12:0]) begin
        if (ring.pending.size() == 0) begin
          fail($sformatf("ring %0d COMP %h passed %h with nothing pending", r, comp[12:0], ring.comp
               ));
          ring.comp = comp[12:0];
          break;
        end
        check_record(r);
      end
    endtask

    // Wait until every pending job of the given rings has completed
    task drain(bit [Rings-1:0] mask = '1, longint limit = 0);
      bit busy = 1;
      last_progress = cycle();
      if (limit == 0) limit = hang_cycles;
      while (busy) begin
        busy = 0;
        if (use_irq) begin
          // Guard the wait so that disable fork stops only its own two branches
          fork
            begin
              fork
                @(posedge axi_vif.clk iff (axi_vif.irq & mask) != 0);
                repeat (2000) @(posedge axi_vif.clk);
              join_any
              disable fork;
            end
          join
        end else begin
          repeat ($urandom_range(20, 200)) @(posedge axi_vif.clk);
        end
        for (int r = 0; r < Rings; r++) begin
          if (!mask[r] || rings[r].pending.size() == 0) continue;
          if (use_irq) axil.write(rings[r].reg_addr(RingIrq), 32'h1);
          collect(r);
          if (rings[r].pending.size() > 0) busy = 1;
        end
        if (busy && cycle() - last_progress > limit) begin
          report_rings();
          foreach (rings[r])
          if (rings[r].pending.size() > 0)
            fail($sformatf(
                 "hang: ring %0d has %0d jobs pending, oldest %s",
                 r,
                 rings[r].pending.size(),
                 rings[r].pending[0].describe()
                 ));
          stop_after_hang();
        end
      end
    endtask

    // End the test at the first hang, since every later step would wait out its own limit
    function void stop_after_hang();
      $display("  last read %s, last write %s", slave.last_read, slave.last_write);
      $display("test stopped at cycle %0d after a hang: %0d jobs checked", cycle(), jobs_checked);
      $display("0 passed, 1 failed");
      $fatal(1, "hang");
    endfunction

    function int jobs_pending();
      int total = 0;
      foreach (rings[r]) total += rings[r].pending.size();
      return total;
    endfunction

    // Fail the run when jobs are pending and no record has been checked for hang_cycles, whatever
    // the test waits on
    task watch();
      forever begin
        repeat (1000) @(posedge axi_vif.clk);
        if (!axi_vif.rst_n || jobs_pending() == 0) begin
          progress_at = cycle();
          continue;
        end
        if (cycle() - progress_at <= hang_cycles) continue;
        fail($sformatf(
             "hang: %0d jobs pending and no record checked for %0d cycles, since cycle %0d",
             jobs_pending(),
             cycle() - progress_at,
             progress_at
             ));
        report_rings();
        stop_after_hang();
      end
    endtask

    // Print the pending jobs, the ring and context registers and, when probed, the engine state
    task report_rings();
      int shown = 32;
      bit got;
      bit [31:0] value;
      $display("  stall report at cycle %0d: %0d jobs checked, watchdog counting since cycle %0d",
               cycle(), jobs_checked, progress_at);

      // List pending jobs by ring
      foreach (rings[r]) begin
        string line = "";
        if (rings[r].pending.size() == 0) continue;
        foreach (rings[r].pending[i]) begin
          if (i == shown) break;
          line = {line, $sformatf(" %0d:%0d/%02h", rings[r].pending[i].index[12],
                                  rings[r].pending[i].index[11:0], rings[r].pending[i].opcode)};
        end
        if (rings[r].pending.size() > shown)
          line = {line, $sformatf(" and %0d more", rings[r].pending.size() - shown)};
        $display("  ring %0d: size %0d, %0d pending (wrap:index/opcode, oldest first):%s", r,
                 rings[r].size, rings[r].pending.size(), line);
      end

      // Read the registers unless an access holds the bus
      axil.try_lock(2000, got);
      if (!got) begin
        $display("  s_axil held by an access for 2000 cycles, registers not read: %s", axil.levels());
      end else begin
        axil.read_held(RegCtxState, value);
        $display("  CTX_STATE %h", value);
        axil.read_held(RegCtxBusy, value);
        $display("  CTX_BUSY %h", value);
        axil.read_held(RegIrqStatus, value);
        $display("  IRQ_STATUS %h, irq %b", value, axi_vif.irq);
        axil.read_held(RegErrStatus, value);
        $display("  ERR_STATUS %h", value);
        foreach (rings[r]) begin
          bit [31:0] fetch, comp, status, ctrl, irq, pending;
          if (rings[r].pending.size() == 0) continue;
          axil.read_held(rings[r].reg_addr(RingFetch), fetch);
          axil.read_held(rings[r].reg_addr(RingComp), comp);
          axil.read_held(rings[r].reg_addr(RingStatus), status);
          axil.read_held(rings[r].reg_addr(RingCtrl), ctrl);
          axil.read_held(rings[r].reg_addr(RingIrq), irq);
          axil.read_held(rings[r].reg_addr(RingPending), pending);
          $display("  ring %0d PROD %h FETCH %h COMP %h STATUS %h CTRL %h IRQ %h PENDING %h, checked to %h", r,
                   rings[r].prod, fetch, comp, status, ctrl, irq, pending, rings[r].comp);
        end
        axil.lock.put();
      end
      $display("  m_axi reads outstanding %0d, writes outstanding %0d", slave.reads_out,
               slave.writes_out);

      // Let the top module print the engine state
      if (hang_probe) begin
        hang_probe_ask = 1;
        while (hang_probe_ask) @(posedge axi_vif.clk);
      end else begin
        $display("  engine state not probed in this build");
      end
    endtask

    // Flush expectations without checking, after a reset
    function void forget();
      foreach (rings[r]) begin
        rings[r].pending.delete();
        rings[r].prod = 0;
        rings[r].comp = 0;
      end
      foreach (ctx_handle[k]) ctx_handle[k] = -1;
      progress_at = cycle();
      isk_model_key_clear();
      rng_floor = isk_model_rng_count();
    endfunction

    // Load a named curve into a context through ring r and check it
    task load_curve(int r, int ctx, int handle);
      isk_job q[$];
      q.push_back(make_job(handle, OpCtxLoad, ctx));
      submit(r, q);
      drain(1 << r);
    endtask
  endclass
endpackage
