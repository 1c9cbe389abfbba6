// DMA unit test
`include "isk_defs.vh"

module tb_isk_dma #(
    parameter int FULL_BUILD = 1
);

  localparam int SLOTS = `ISK_SLOTS;
  localparam int RD_LAT = `ISK_OPM_RD_LAT;
  localparam longint unsigned SLV_LO = 64'h0000_0000_5000_0000;
  localparam longint unsigned SLV_HI = 64'h0000_0000_5100_0000;
  localparam longint unsigned DEC_LO = 64'h0000_0000_6000_0000;
  localparam longint unsigned DEC_HI = 64'h0000_0000_6100_0000;
  localparam int TIMEOUT = 4_000_000;

  bit clk = 0;
  bit rst_n = 0;
  always #1 clk = !clk;

  int cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Cycle limits; mutant runs ask for a shorter one with +cycle_limit
  int cycle_limit = 40 * TIMEOUT;
  int wait_limit = TIMEOUT;

  int passed = 0;
  int failed = 0;
  int fail_show = 40;

  function automatic void fail(string msg);
    failed++;
    if (failed <= fail_show) $display("FAIL @%0d: %s", cycle, msg);
  endfunction

  // DUT ports
  logic [3:0] awid, arid, bid, rid;
  logic [63:0] awaddr, araddr;
  logic [7:0] awlen, arlen;
  logic [2:0] awsize, arsize;
  logic [1:0] awburst, arburst, bresp, rresp;
  logic awvalid, awready, wlast, wvalid, wready, bvalid, bready;
  logic arvalid, arready, rlast, rvalid, rready;
  logic [127:0] wdata, rdata;
  logic [15:0] wstrb;

  // changes to the AXI inputs in the low half of the clock, on top of the slave's values
  logic [3:0] probe_bid = '0, probe_rid = '0;
  logic [1:0] probe_bresp = '0, probe_rresp = '0;
  logic [127:0] probe_rdata = '0;
  logic probe_awready = 0, probe_wready = 0, probe_arready = 0, probe_rlast = 0;

  logic fetch_valid, fetch_ready;
  logic [3:0] fetch_slot;
  logic [63:0] fetch_addr;
  logic desc_wr_valid;
  logic [3:0] desc_wr_slot;
  logic [1:0] desc_wr_beat;
  logic [127:0] desc_wr_data;
  logic desc_done_valid;
  logic [3:0] desc_done_slot;
  logic desc_done_error;
  logic [3:0] desc_rd_slot;
  logic [511:0] desc_rd_data;

  logic cpl_valid, cpl_ready;
  logic [2:0] cpl_ring;
  logic [63:0] cpl_addr;
  logic [127:0] cpl_data;
  logic cpl_done_valid;
  logic [2:0] cpl_done_ring;
  logic cpl_done_error;
  logic [1:0] cpl_done_resp;
  logic [63:0] cpl_done_addr;
  logic rd_err_valid, wr_err_valid;
  logic [3:0] rd_err_slot, wr_err_slot;
  logic [1:0] rd_err_resp, wr_err_resp;
  logic [63:0] rd_err_addr, wr_err_addr;

  logic [`ISK_CTXS*`ISK_BITLEN_W-1:0] bitlen_p, bitlen_n;

  logic uop_valid, uop_ready;
  logic [3:0] uop_slot, uop_ctx, uop_nw;
  logic [5:0] uop_op;
  logic [4:0] uop_dst, uop_srca, uop_srcb;
  logic uop_msel;
  logic [23:0] uop_imm;

  logic rd_valid, rd_ready, rd_final, rd_rsp_valid;
  logic [  3:0] rd_slot;
  logic [  4:0] rd_reg;
  logic [  1:0] rd_beat;
  logic [255:0] rd_rsp_data;
  logic wr_valid, wr_ready, wr_final;
  logic [3:0] wr_slot;
  logic [4:0] wr_reg;
  logic [1:0] wr_beat;
  logic [255:0] wr_data;
  logic dig_valid;
  logic [3:0] dig_slot;
  logic [15:0] dig_len;
  logic done_valid;
  logic [3:0] done_slot;
  logic [`ISK_STATUS_W-1:0] done_status;
  logic zeroize;

  isk_dma #(
      .FULL_BUILD(FULL_BUILD)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .m_axi_awid       (awid),
      .m_axi_awaddr     (awaddr),
      .m_axi_awlen      (awlen),
      .m_axi_awsize     (awsize),
      .m_axi_awburst    (awburst),
      .m_axi_awvalid    (awvalid),
      .m_axi_awready    (awready ^ probe_awready),
      .m_axi_wdata      (wdata),
      .m_axi_wstrb      (wstrb),
      .m_axi_wlast      (wlast),
      .m_axi_wvalid     (wvalid),
      .m_axi_wready     (wready ^ probe_wready),
      .m_axi_bid        (bid ^ probe_bid),
      .m_axi_bresp      (bresp ^ probe_bresp),
      .m_axi_bvalid     (bvalid),
      .m_axi_bready     (bready),
      .m_axi_arid       (arid),
      .m_axi_araddr     (araddr),
      .m_axi_arlen      (arlen),
      .m_axi_arsize     (arsize),
      .m_axi_arburst    (arburst),
      .m_axi_arvalid    (arvalid),
      .m_axi_arready    (arready ^ probe_arready),
      .m_axi_rid        (rid ^ probe_rid),
      .m_axi_rdata      (rdata ^ probe_rdata),
      .m_axi_rresp      (rresp ^ probe_rresp),
      .m_axi_rlast      (rlast ^ probe_rlast),
      .m_axi_rvalid     (rvalid),
      .m_axi_rready     (rready),
      .s_fetch_valid    (fetch_valid),
      .s_fetch_ready    (fetch_ready),
      .s_fetch_slot     (fetch_slot),
      .s_fetch_addr     (fetch_addr),
      .m_desc_wr_valid  (desc_wr_valid),
      .m_desc_wr_slot   (desc_wr_slot),
      .m_desc_wr_beat   (desc_wr_beat),
      .m_desc_wr_data   (desc_wr_data),
      .m_desc_done_valid(desc_done_valid),
      .m_desc_done_slot (desc_done_slot),
      .m_desc_done_error(desc_done_error),
      .m_desc_rd_slot   (desc_rd_slot),
      .m_desc_rd_data   (desc_rd_data),
      .s_cpl_valid      (cpl_valid),
      .s_cpl_ready      (cpl_ready),
      .s_cpl_ring       (cpl_ring),
      .s_cpl_addr       (cpl_addr),
      .s_cpl_data       (cpl_data),
      .m_cpl_done_valid (cpl_done_valid),
      .m_cpl_done_ring  (cpl_done_ring),
      .m_cpl_done_error (cpl_done_error),
      .m_cpl_done_resp  (cpl_done_resp),
      .m_cpl_done_addr  (cpl_done_addr),
      .m_rd_err_valid   (rd_err_valid),
      .m_rd_err_slot    (rd_err_slot),
      .m_rd_err_resp    (rd_err_resp),
      .m_rd_err_addr    (rd_err_addr),
      .m_wr_err_valid   (wr_err_valid),
      .m_wr_err_slot    (wr_err_slot),
      .m_wr_err_resp    (wr_err_resp),
      .m_wr_err_addr    (wr_err_addr),
      .ctx_bitlen_p     (bitlen_p),
      .ctx_bitlen_n     (bitlen_n),
      .s_uop_valid      (uop_valid),
      .s_uop_ready      (uop_ready),
      .s_uop_slot       (uop_slot),
      .s_uop_ctx        (uop_ctx),
      .s_uop_nw         (uop_nw),
      .s_uop_op         (uop_op),
      .s_uop_dst        (uop_dst),
      .s_uop_srca       (uop_srca),
      .s_uop_srcb       (uop_srcb),
      .s_uop_msel       (uop_msel),
      .s_uop_imm        (uop_imm),
      .m_rd_valid       (rd_valid),
      .m_rd_ready       (rd_ready),
      .m_rd_slot        (rd_slot),
      .m_rd_reg         (rd_reg),
      .m_rd_beat        (rd_beat),
      .m_rd_final       (rd_final),
      .m_rd_rsp_valid   (rd_rsp_valid),
      .m_rd_rsp_data    (rd_rsp_data),
      .m_wr_valid       (wr_valid),
      .m_wr_ready       (wr_ready),
      .m_wr_slot        (wr_slot),
      .m_wr_reg         (wr_reg),
      .m_wr_beat        (wr_beat),
      .m_wr_data        (wr_data),
      .m_wr_final       (wr_final),
      .m_dig_valid      (dig_valid),
      .m_dig_slot       (dig_slot),
      .m_dig_len        (dig_len),
      .m_done_valid     (done_valid),
      .m_done_slot      (done_slot),
      .m_done_status    (done_status),
      .zeroize          (zeroize)
  );

  // backpressure settings, percent ready
  int ready_pct = 70;
  int lat_max = 24;
  int uop_pct = 80;

  // answer reads and write responses oldest first instead of in a random order
  bit in_order = 0;

  // write response delay after the last beat, from b_delay_min to b_delay_max cycles when the
  // latter is set, else up to lat_max
  int b_delay_min = 0;
  int b_delay_max = 0;

  // Pulse the zeroize command at random, per mille of cycles, or once from a test
  int zeroize_permille = 0;
  bit zeroize_now = 0;

  always @(posedge clk) begin
    zeroize <= rst_n && (zeroize_now || ($urandom_range(999) < zeroize_permille));
  end

  function automatic bit coin(int pct);
    return ($urandom_range(99) < pct);
  endfunction

  // ---------------------------------------------------------------------------
  // sparse memory with error ranges
  byte unsigned mem[longint unsigned];
  byte unsigned allowed[longint unsigned];

  function automatic byte unsigned mem_rd(longint unsigned a);
    if (mem.exists(a)) return mem[a];
    return byte'((a * 64'h9E37_79B9_7F4A_7C15) >> 56);
  endfunction

  function automatic bit [1:0] beat_resp(longint unsigned a);
    longint unsigned b = a & ~64'hf;
    if (b >= SLV_LO && b < SLV_HI) return 2'b10;
    if (b >= DEC_LO && b < DEC_HI) return 2'b11;
    return 2'b00;
  endfunction

  // any 16-byte beat of [a, a+len) in an error range
  function automatic bit span_err(longint unsigned a, int len);
    longint unsigned b;
    if (len == 0) return 0;
    for (b = a & ~64'hf; b <= ((a + len - 1) & ~64'hf); b += 16) begin
      if (beat_resp(b) != 0) return 1;
    end
    return 0;
  endfunction

  // ---------------------------------------------------------------------------
  // watched spans: the bursts of one load or store, one per 16 KB base
  localparam longint unsigned REGION_MASK = 64'h3fff;

  longint unsigned span_next[2][longint unsigned];
  longint unsigned span_end[2][longint unsigned];
  string span_name[2][longint unsigned];

  // expect bursts over the beats of [a, a+bytes)
  function automatic void watch_span(bit write, longint unsigned a, int bytes, string name);
    longint unsigned base = a & ~REGION_MASK;
    if (span_next[write].exists(base)) fail($sformatf("%s: base %h watched twice", name, base));
    span_next[write][base] = a & ~64'hf;
    span_end[write][base] = (bytes == 0) ? (a & ~64'hf) : ((a + bytes - 1) & ~64'hf) + 16;
    span_name[write][base] = name;
  endfunction

  // each burst starts at the next beat and runs to the span end, 16 beats or the page end
  function automatic void check_burst(bit write, longint unsigned addr, int len);
    longint unsigned base = addr & ~REGION_MASK;
    longint unsigned left;
    longint unsigned to_page;
    longint unsigned want;
    string what = write ? "AW" : "AR";
    if (!span_next[write].exists(base)) return;
    left = (span_end[write][base] - span_next[write][base]) / 16;
    to_page = (4096 - (span_next[write][base] & 64'hfff)) / 16;
    want = (left < 16) ? left : 16;
    if (to_page < want) want = to_page;
    if (addr != span_next[write][base]) begin
      fail($sformatf("%s: %s at %h, expected %h", span_name[write][base], what, addr,
                     span_next[write][base]));
    end else if (len != int'(want)) begin
      fail($sformatf("%s: %s at %h of %0d beats, expected %0d", span_name[write][base], what,
                     addr, len, want));
    end else if ((addr & 64'hfff) + 16 * len > 4096) begin
      fail($sformatf("%s: %s at %h of %0d beats crosses 4 KB", span_name[write][base], what,
                     addr, len));
    end
    span_next[write][base] = addr + 16 * len;
  endfunction

  // every watched span fully requested
  function automatic void close_spans();
    for (int write = 0; write < 2; write++) begin
      foreach (span_next[write][base]) begin
        if (span_next[write][base] != span_end[write][base]) begin
          fail($sformatf("%s: bursts stopped at %h before %h", span_name[write][base],
                         span_next[write][base], span_end[write][base]));
        end else begin
          passed++;
        end
      end
      span_next[write].delete();
      span_end[write].delete();
      span_name[write].delete();
    end
  endfunction

  // ---------------------------------------------------------------------------
  // AXI read slave: per-id queues, random interleave and latency
  typedef struct {
    longint unsigned addr;
    int len;
    int beat;
    int due;
  } burst_t;

  burst_t rq[16][$];
  int reads_open = 0;

  // failing bursts the engine must report, in response order
  typedef struct {
    longint unsigned addr;
    bit [1:0] resp;
  } xfer_t;
  xfer_t rd_expect[$];
  xfer_t wr_expect[$];
  bit cpl_addr_seen[longint unsigned];
  xfer_t read_spans[SLOTS][$];
  int read_lens[SLOTS][$];
  longint unsigned write_bases[SLOTS][$];

  always @(posedge clk) begin
    if (!rst_n) begin
      arready <= 0;
      rvalid  <= 0;
      for (int i = 0; i < 16; i++) rq[i].delete();
    end else begin
      automatic bit take;
      automatic burst_t bt;
      automatic int cand[$];
      arready <= coin(ready_pct);
      if (arvalid && arready) begin
        bt.addr = araddr;
        bt.len  = arlen + 1;
        bt.beat = 0;
        bt.due  = cycle + $urandom_range(lat_max);
        rq[arid].push_back(bt);
        if ((araddr & 64'hfff) + 16 * bt.len > 4096)
          fail($sformatf("read burst at %h crosses 4 KB", araddr));
        check_burst(0, araddr, bt.len);
      end
      take = !rvalid || rready;
      if (rvalid && rready) begin
        if (rresp != 0) rd_expect.push_back('{addr: rq[rid][0].addr, resp: rresp});
        rq[rid][0].beat++;
        if (rq[rid][0].beat == rq[rid][0].len) void'(rq[rid].pop_front());
      end
      if (take) begin
        rvalid <= 0;
        for (int i = 0; i < 16; i++) begin
          if (rq[i].size() != 0 && rq[i][0].due <= cycle) cand.push_back(i);
        end
        if (cand.size() != 0 && coin(ready_pct)) begin
          automatic int id = cand[$urandom_range(cand.size()-1)];
          automatic longint unsigned a;
          automatic logic [127:0] d;
          if (in_order) foreach (cand[k]) if (rq[cand[k]][0].due < rq[id][0].due) id = cand[k];
          a = rq[id][0].addr + 16 * rq[id][0].beat;
          for (int k = 0; k < 16; k++) d[8*k+:8] = mem_rd(a + k);
          rvalid <= 1;
          rid <= id[3:0];
          rdata <= d;
          rresp <= beat_resp(a);
          rlast <= (rq[id][0].beat == rq[id][0].len - 1);
        end
      end
    end
  end

  // AXI write slave: in-order W, per-id B with random delay
  burst_t awq[$];
  typedef struct {
    int id;
    bit [1:0] resp;
    int due;
    longint unsigned addr;
  } bresp_t;
  bresp_t bq[16][$];
  bit [1:0] w_resp;

  always @(posedge clk) begin
    if (!rst_n) begin
      awready <= 0;
      wready  <= 0;
      bvalid  <= 0;
      awq.delete();
      w_resp = 0;
      for (int i = 0; i < 16; i++) bq[i].delete();
    end else begin
      automatic burst_t bt;
      automatic int cand[$];
      awready <= coin(ready_pct);
      wready  <= coin(ready_pct);
      if (awvalid && awready) begin
        bt.addr = awaddr;
        bt.len  = awlen + 1;
        bt.beat = awid;
        bt.due  = 0;
        awq.push_back(bt);
        if ((awaddr & 64'hfff) + 16 * bt.len > 4096)
          fail($sformatf("write burst at %h crosses 4 KB", awaddr));
        check_burst(1, awaddr, bt.len);
      end
      if (wvalid && wready) begin
        if (awq.size() == 0) begin
          fail("W beat without AW");
        end else begin
          automatic longint unsigned a = awq[0].addr + 16 * awq[0].due;
          automatic bit [1:0] r = beat_resp(a);
          if (r > w_resp) w_resp = r;
          for (int k = 0; k < 16; k++) begin
            if (wstrb[k]) begin
              if (!allowed.exists(a + k)) fail($sformatf("stray write strobe at %h", a + k));
              else if (r == 0) mem[a+k] = wdata[8*k+:8];
            end
          end
          awq[0].due++;
          if (wlast != (awq[0].due == awq[0].len)) fail("WLAST mismatch");
          if (awq[0].due == awq[0].len) begin
            automatic bresp_t b;
            b.id   = awq[0].beat;
            b.resp = w_resp;
            b.due  = cycle + ((b_delay_max != 0) ? $urandom_range(b_delay_max, b_delay_min) :
                $urandom_range(lat_max));
            b.addr = awq[0].addr;
            bq[b.id].push_back(b);
            w_resp = 0;
            void'(awq.pop_front());
          end
        end
      end
      if (bvalid && bready) begin
        if (bresp != 0 && !cpl_addr_seen.exists(bq[bid][0].addr))
          wr_expect.push_back('{addr: bq[bid][0].addr, resp: bresp});
        void'(bq[bid].pop_front());
      end
      if (!bvalid || bready) begin
        bvalid <= 0;
        for (int i = 0; i < 16; i++) begin
          if (bq[i].size() != 0 && bq[i][0].due <= cycle) cand.push_back(i);
        end
        if (cand.size() != 0 && coin(ready_pct)) begin
          automatic int id = cand[$urandom_range(cand.size()-1)];
          if (in_order) foreach (cand[k]) if (bq[cand[k]][0].due < bq[id][0].due) id = cand[k];
          bvalid <= 1;
          bid <= id[3:0];
          bresp <= bq[id][0].resp;
        end
      end
    end
  end

  // Count the writes in flight, from AW to B, and fail an AW taken while 4 are in flight
  int writes_out = 0;
  int writes_peak = 0;
  int aw_to_limit = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      writes_out <= 0;
    end else begin
      if (awvalid && awready) begin
        if (writes_out >= 4) fail($sformatf("AW id %0d taken with %0d writes in flight", awid,
                                            writes_out));
        if (writes_out == 3) aw_to_limit++;
      end
      writes_out <= writes_out + int'(awvalid && awready) - int'(bvalid && bready);
      if (writes_out > writes_peak) writes_peak = writes_out;
    end
  end

  // Change the AXI inputs that carry no transfer (a ready beside a low valid, the payload beside
  // a low valid) in the low half of every clock, and fail on any AXI output that follows them
  // before the next edge. A private generator leaves the test's random sequence unchanged.
  bit [31:0] probe_state = 32'h2545_f491;
  int probes = 0;
  int probe_fails = 0;

  function automatic bit [31:0] probe_next();
    probe_state ^= probe_state << 13;
    probe_state ^= probe_state >> 17;
    probe_state ^= probe_state << 5;
    return probe_state;
  endfunction

  always @(clk) begin
    {probe_bid, probe_bresp, probe_rid, probe_rresp, probe_rlast} <= '0;
    probe_rdata <= '0;
    {probe_awready, probe_wready, probe_arready} <= '0;
    if (!clk && rst_n) begin
      if (!bvalid) {probe_bid, probe_bresp} <= 6'(probe_next());
      if (!rvalid) begin
        {probe_rid, probe_rresp, probe_rlast} <= 7'(probe_next());
        probe_rdata <= {probe_next(), probe_next(), probe_next(), probe_next()};
      end
      if (!awvalid) probe_awready <= probe_next() % 2;
      if (!wvalid) probe_wready <= probe_next() % 2;
      if (!arvalid) probe_arready <= probe_next() % 2;
      probes++;
    end
  end

  always @(bready, rready, awvalid, awid, awaddr, awlen, wvalid, wdata, wstrb, wlast, arvalid, arid,
           araddr, arlen) begin
    if (!clk && rst_n) begin
      probe_fails++;
      fail($sformatf("AXI output moved in the low clock phase: bready %0d rready %0d awvalid %0d",
                     bready, rready, awvalid));
    end
  end

  // ---------------------------------------------------------------------------
  // operand memory and descriptor buffer
  bit [575:0] opm[SLOTS][32];
  logic [RD_LAT-1:0] rsp_pipe;
  logic [255:0] rsp_data_pipe[RD_LAT];
  bit [511:0] desc[SLOTS];

  assign rd_rsp_valid = rsp_pipe[RD_LAT-1];
  assign rd_rsp_data  = rsp_data_pipe[RD_LAT-1];

  // descriptor fetch and completion record expectations
  int fetch_open = 0;
  bit fetch_busy[SLOTS];
  longint unsigned fetch_at[SLOTS];
  int fetch_beats[SLOTS];
  bit fetch_bad[SLOTS];
  int cpl_open = 0;
  bit cpl_busy[8];
  longint unsigned cpl_at[8];
  bit [127:0] cpl_rec[8];
  int fq[$];
  int cq[$];

  // per-slot job expectations
  bit job_busy[SLOTS];
  bit job_store[SLOTS];
  int job_nb[SLOTS];
  int job_reg[SLOTS];
  bit [`ISK_STATUS_W-1:0] job_status[SLOTS];
  bit job_long[SLOTS];
  int job_srcb[SLOTS];
  bit [575:0] job_long_value[SLOTS][8];
  bit [575:0] job_value[SLOTS];
  bit job_dig[SLOTS];
  int job_dig_len[SLOTS];
  bit job_dig_seen[SLOTS];
  int job_beats[SLOTS];
  int job_finals[SLOTS];
  longint unsigned job_addr[SLOTS];
  int job_len[SLOTS];
  string job_name[SLOTS];

  always @(posedge clk) begin
    desc_rd_data <= desc[desc_rd_slot];
    if (!rst_n) begin
      rd_ready <= 0;
      wr_ready <= 0;
      rsp_pipe <= 0;
    end else begin
      rd_ready <= coin(ready_pct);
      wr_ready <= coin(ready_pct);
      rsp_pipe <= {rsp_pipe[RD_LAT-2:0], rd_valid && rd_ready};
      for (int i = RD_LAT - 1; i > 0; i--) rsp_data_pipe[i] <= rsp_data_pipe[i-1];
      rsp_data_pipe[0] <= {
        $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
      };
      if (rd_valid && rd_ready) begin
        automatic logic [767:0] v = {192'b0, opm[rd_slot][rd_reg]};
        rsp_data_pipe[0] <= v[256*rd_beat+:256];
        if (job_busy[rd_slot] && job_store[rd_slot] && job_long[rd_slot]) begin
          automatic int n = job_beats[rd_slot];
          automatic int want_reg = (n == 0) ? job_srcb[rd_slot] : job_reg[rd_slot] + (n - 1) / 2;
          automatic int want_beat = (n == 0) ? 0 : (n - 1) % 2;
          if (rd_reg != want_reg || rd_beat != want_beat || rd_final != (n == 0 || want_beat == 1))
            fail($sformatf("long store read reg %0d beat %0d final %0d, expected reg %0d beat %0d",
                           rd_reg, rd_beat, rd_final, want_reg, want_beat));
          job_beats[rd_slot]++;
          if (rd_final) job_finals[rd_slot]++;
        end else if (!job_busy[rd_slot] || !job_store[rd_slot] || rd_reg != job_reg[rd_slot])
          fail($sformatf("unexpected register read slot %0d reg %0d", rd_slot, rd_reg));
        else begin
          if (rd_beat != job_beats[rd_slot]) fail("store read beat out of order");
          job_beats[rd_slot]++;
          if (rd_final != (job_beats[rd_slot] == job_nb[rd_slot])) fail("store read final flag");
          if (rd_final) job_finals[rd_slot]++;
        end
      end
      if (wr_valid && wr_ready) begin
        automatic logic [767:0] v = {192'b0, opm[wr_slot][wr_reg]};
        v[256*wr_beat+:256]  = wr_data;
        opm[wr_slot][wr_reg] = v[575:0];
        if (job_busy[wr_slot] && job_long[wr_slot]) begin
          automatic int n = job_beats[wr_slot];
          if (wr_reg != job_reg[wr_slot] + n / 3 || wr_beat != n % 3)
            fail($sformatf("long load write reg %0d beat %0d, expected reg %0d beat %0d", wr_reg,
                           wr_beat, job_reg[wr_slot] + n / 3, n % 3));
          if (wr_final != (wr_beat == 2)) fail("long load write final flag");
          job_beats[wr_slot]++;
          if (wr_final) job_finals[wr_slot]++;
        end else if (!job_busy[wr_slot] || job_store[wr_slot] || wr_reg != job_reg[wr_slot])
          fail($sformatf("unexpected register write slot %0d reg %0d", wr_slot, wr_reg));
        else begin
          if (wr_beat != job_beats[wr_slot]) fail("load write beat out of order");
          job_beats[wr_slot]++;
          if (wr_final != (job_beats[wr_slot] == job_nb[wr_slot])) fail("load write final flag");
          if (wr_final) job_finals[wr_slot]++;
          if (wr_beat == 2 && wr_data[255:64] != 0) fail("load beat 2 above word 8 not zero");
        end
      end
      if (dig_valid) begin
        if (!job_busy[dig_slot] || !job_dig[dig_slot] || job_dig_seen[dig_slot])
          fail($sformatf("unexpected digest length on slot %0d", dig_slot));
        else if (dig_len != job_dig_len[dig_slot])
          fail($sformatf("digest length %0d, expected %0d", dig_len, job_dig_len[dig_slot]));
        job_dig_seen[dig_slot] = 1;
      end
    end
  end

  // check each done against the byte-level model
  always @(posedge clk) begin
    if (rst_n && done_valid) begin
      automatic int s = done_slot;
      automatic bit ok = 1;
      if (!job_busy[s]) begin
        fail($sformatf("done for idle slot %0d", s));
      end else begin
        if (done_status != job_status[s]) begin
          fail($sformatf("%s: status %0d, expected %0d", job_name[s], done_status, job_status[s]));
          ok = 0;
        end
        if (job_finals[s] != (job_long[s] ? (job_store[s] ? 9 : 8) : 1) ||
            job_beats[s] != job_nb[s]) begin
          fail($sformatf(
               "%s: %0d beats %0d finals, expected %0d beats",
               job_name[s],
               job_beats[s],
               job_finals[s],
               job_nb[s]
               ));
          ok = 0;
        end
        if (job_store[s]) begin
          for (int k = 0; k < job_len[s]; k++) begin
            automatic longint unsigned a = job_addr[s] + k;
            if (job_status[s] == `ISK_ST_OK && mem_rd(a) != allowed[a]) begin
              if (ok)
                fail($sformatf(
                     "%s: byte %0d is %h, expected %h", job_name[s], k, mem_rd(a), allowed[a]));
              ok = 0;
            end
            allowed.delete(a);
          end
        end else if (job_long[s]) begin
          if (job_dig[s] && !job_dig_seen[s]) begin
            fail($sformatf("%s: no effective length before done", job_name[s]));
            ok = 0;
          end
          for (int r = 0; r < 8 && job_status[s] == `ISK_ST_OK; r++) begin
            if (opm[s][job_reg[s]+r] != job_long_value[s][r]) begin
              if (ok)
                fail($sformatf("%s: register %0d is %h, expected %h", job_name[s], r,
                               opm[s][job_reg[s]+r], job_long_value[s][r]));
              ok = 0;
            end
          end
        end else begin
          automatic int nw = job_nb[s] * 4;
          if (job_dig[s] && !job_dig_seen[s]) begin
            fail($sformatf("%s: no digest length before done", job_name[s]));
            ok = 0;
          end
          if (job_status[s] == `ISK_ST_OK &&
              ((opm[s][job_reg[s]] ^ job_value[s]) & ((576'(1) << (64 * nw)) - 1)) != 0) begin
            fail($sformatf(
                 "%s: value %h, expected %h", job_name[s], opm[s][job_reg[s]], job_value[s]));
            ok = 0;
          end
        end
        if (ok) passed++;
        job_busy[s] = 0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // micro-op issue
  typedef struct {
    int slot;
    int op;
    int nw;
    int reg_idx;
    bit msel;
    int imm;
  } uop_t;
  uop_t uq[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      uop_valid <= 0;
    end else begin
      if (uop_valid && uop_ready) void'(uq.pop_front());
      if (!uop_valid || uop_ready) begin
        uop_valid <= 0;
        if (uq.size() != 0 && coin(uop_pct)) begin
          automatic uop_t u = uq[0];
          uop_valid <= 1;
          uop_slot <= u.slot[3:0];
          uop_ctx <= u.slot[3:0];
          uop_nw <= u.nw[3:0];
          uop_op <= u.op[5:0];
          uop_dst <= u.reg_idx[4:0];
          uop_srca <= u.reg_idx[4:0];
          uop_srcb <= job_srcb[u.slot][4:0];
          uop_msel <= u.msel;
          uop_imm <= 24'(u.imm) | 24'hABC000;
        end
      end
    end
  end

  task automatic get_slot(output int s);
    forever begin
      for (int i = 0; i < SLOTS; i++) begin
        int k = (i + $urandom_range(SLOTS - 1)) % SLOTS;
        if (!job_busy[k]) begin
          s = k;
          job_busy[k] = 1;
          return;
        end
      end
      @(posedge clk);
    end
  endtask

  task automatic wait_idle();
    int t = 0;
    forever begin
      bit busy = 0;
      for (int i = 0; i < SLOTS; i++) busy |= job_busy[i];
      if (!busy && uq.size() == 0 && fetch_open == 0 && cpl_open == 0) return;
      @(posedge clk);
      if (++t > wait_limit) begin
        fail("time-out waiting for outstanding work");
        finish();
      end
    end
  endtask

  // place a big-endian string and return its length
  function automatic void put_bytes(longint unsigned a, byte unsigned b[$]);
    foreach (b[k]) mem[a+k] = b[k];
  endfunction

  // LOAD: expected value and status from the string bytes
  task automatic issue_load(longint unsigned a, int len, int opnd, int part, int kind, int nw,
                            int bits_n, string tag);
    issue_load_x(a, len, opnd, part, kind, nw, bits_n, 0, 0, 0, 1, tag);
  endtask

  // LOAD with the byte order, the exact-length switch and the modulus of that length. For a
  // little-endian string byte k has weight 256^k, so the bytes past the width sit at its end.
  task automatic issue_load_x(longint unsigned a, int len, int opnd, int part, int kind, int nw,
                              int bits_n, int bits_p, bit le, bit exact, bit msel, string tag);
    int s;
    int hl, off, keep, limit, st, want;
    bit [575:0] val = 0;
    bit range = 0;
    bit le_digest = le && kind == 1;
    get_slot(s);
    desc[s] = {
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom
    };
    desc[s][192+64*opnd+:64] = a;
    read_spans[s].push_back('{addr: a, resp: 0});
    read_lens[s].push_back(len);
    desc[s][32+16*opnd+:16] = len[15:0];
    bitlen_n[10*s+:10] = bits_n[9:0];
    bitlen_p[10*s+:10] = (bits_p != 0) ? bits_p[9:0] : 10'($urandom_range(160, 521));
    hl = (part != 0) ? len / 2 : len;
    off = (part == 2) ? len / 2 : 0;
    keep = (kind == 1 && hl > (bits_n + 7) / 8) ? (bits_n + 7) / 8 : hl;
    if (le_digest) keep = (hl > 72) ? 72 : hl;
    limit = (kind == 2 || le_digest) ? 72 : (kind == 1) ? 1 << 20 : nw * 8;
    for (int k = 0; k < keep; k++) begin
      int j = le ? k : keep - 1 - k;
      byte unsigned b = mem_rd(a + off + k);
      if (j < limit && j < 72) val[8*j+:8] = b;
      else if (b != 0) range = 1;
    end
    if (kind != 2 && !le_digest) for (int w = nw; w < 9; w++) val[64*w+:64] = 0;
    want = ((msel ? bits_n : bitlen_p[10*s+:10]) + 7) / 8;
    if (part != 0 || kind == 1) want = 2 * want;
    st = `ISK_ST_OK;
    if (exact && len != want) st = `ISK_ST_RANGE;
    else if (part != 0 && len[0]) st = `ISK_ST_RANGE;
    else if (span_err(a + off, keep)) st = `ISK_ST_BUS_ERROR;
    else if (range) st = (kind == 3) ? `ISK_ST_SIG_INVALID : `ISK_ST_RANGE;
    for (int r = 0; r < 32; r++)
      opm[s][r] = {$urandom, $urandom, $urandom, $urandom, 448'b0} ^ 576'(r);
    job_store[s] = 0;
    job_nb[s] = (kind == 2 || le_digest) ? 3 : (nw + 3) / 4;
    job_reg[s] = $urandom_range(31);
    job_status[s] = st[`ISK_STATUS_W-1:0];
    job_long[s] = 0;
    job_value[s] = val;
    job_dig[s] = (kind == 1 && !le);
    job_dig_len[s] = hl;
    job_dig_seen[s] = 0;
    job_beats[s] = 0;
    job_finals[s] = 0;
    job_name[s] = $sformatf(
        "%s load a=%h len=%0d part=%0d kind=%0d nw=%0d bits=%0d le=%0d exact=%0d msel=%0d",
        tag, a, len, part, kind, nw, bits_n, le, exact, msel);
    uq.push_back('{s, `ISK_UOP_LOAD, nw, job_reg[s], msel,
                   opnd | (part << 2) | (kind << 4) | (le << `ISK_LD_LE) | (exact << `ISK_LD_EXACT)});
  endtask

  // Long LOAD: value of the low min(L, 512) bytes in eight registers, RANGE above them
  task automatic issue_long_load(longint unsigned a, int len, bit elen, string tag);
    int s, le, st, opnd;
    bit range = 0;
    get_slot(s);
    opnd = $urandom_range(3);
    for (int k = 0; k < 16; k++) desc[s][32*k+:32] = $urandom;
    desc[s][192+64*opnd+:64] = a;
    desc[s][32+16*opnd+:16] = len[15:0];
    read_spans[s].push_back('{addr: a, resp: 0});
    read_lens[s].push_back(len);
    le = (len > 512) ? 512 : len;
    for (int r = 0; r < 8; r++) job_long_value[s][r] = '0;
    for (int j = 0; j < len; j++) begin
      byte unsigned b = mem_rd(a + len - 1 - j);
      if (j < le) job_long_value[s][j/64][8*(j%64)+:8] = b;
      else if (b != 0) range = 1;
    end
    st = span_err(a, len) ? `ISK_ST_BUS_ERROR : range ? `ISK_ST_RANGE : `ISK_ST_OK;
    for (int r = 0; r < 32; r++) opm[s][r] = {$urandom, $urandom, $urandom, $urandom} ^ 576'(r);
    job_store[s] = 0;
    job_long[s] = 1;
    job_nb[s] = 24;
    job_reg[s] = 8 * $urandom_range(3);
    job_status[s] = st[`ISK_STATUS_W-1:0];
    job_dig[s] = elen;
    job_dig_len[s] = le;
    job_dig_seen[s] = 0;
    job_beats[s] = 0;
    job_finals[s] = 0;
    job_name[s] = $sformatf("%s long load a=%h len=%0d elen=%0d", tag, a, len, elen);
    uq.push_back('{s, `ISK_UOP_LOAD, $urandom_range(15), job_reg[s], 1'b1,
                   opnd | ($urandom_range(15) << 2) | (1 << `ISK_LD_LONG) | (elen << `ISK_LD_ELEN) |
                   ($urandom_range(3) << `ISK_LD_LE)});
  endtask

  // Long STORE: ceil(bitlen/8) bytes of eight registers at element elem of that length
  task automatic issue_long_store(longint unsigned result, int elem, int bits, string tag);
    int s, len;
    longint unsigned d;
    bit [575:0] info;
    get_slot(s);
    for (int k = 0; k < 16; k++) desc[s][32*k+:32] = $urandom;
    desc[s][448+:64] = result;
    write_bases[s].push_back(result);
    len = (bits + 7) / 8;
    d = result + elem * len;
    for (int r = 0; r < 32; r++) opm[s][r] = {$urandom, $urandom, $urandom, $urandom} ^ 576'(r);
    job_reg[s] = 8 * $urandom_range(3);
    job_srcb[s] = 8 * ((job_reg[s] / 8 + $urandom_range(1, 3)) % 4) + $urandom_range(7);
    info = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    info[64+:64] = 64'(((bits + 63) / 64) | (bits << 16));
    opm[s][job_srcb[s]] = info;
    for (int r = 0; r < 8; r++) begin
      bit [575:0] v = opm[s][job_reg[s]+r];
      for (int b = 0; b < 512; b++) if (512 * r + b >= bits) v[b] = 0;
      if (r == (bits - 1) / 512) v[(bits-1)%512] = 1;
      opm[s][job_reg[s]+r] = v;
    end
    for (int k = 0; k < len; k++) begin
      int j = len - 1 - k;
      allowed[d+k] = opm[s][job_reg[s]+j/64][8*(j%64)+:8];
    end
    job_store[s] = 1;
    job_long[s] = 1;
    job_nb[s] = 17;
    job_status[s] = span_err(d, len) ? `ISK_ST_BUS_ERROR : `ISK_ST_OK;
    job_dig[s] = 0;
    job_beats[s] = 0;
    job_finals[s] = 0;
    job_addr[s] = d;
    job_len[s] = len;
    job_name[s] = $sformatf("%s long store r=%h elem=%0d bits=%0d", tag, result, elem, bits);
    uq.push_back('{s, `ISK_UOP_STORE, $urandom_range(15), job_reg[s], 1'b1,
                   elem | (1 << `ISK_ST_LONG) | ($urandom_range(15) << 8)});
  endtask

  // STORE: expected bytes of the big-endian string
  task automatic issue_store(longint unsigned result, int elem, int bits, bit msel, string tag);
    issue_store_x(result, elem, bits, msel, 0, tag);
  endtask

  // STORE in either byte order; a little-endian string holds byte k of the value at offset k
  task automatic issue_store_x(longint unsigned result, int elem, int bits, bit msel, bit le,
                               string tag);
    int s, len, nw;
    longint unsigned d;
    bit [575:0] v;
    get_slot(s);
    len = (bits + 7) / 8;
    nw = (bits + 63) / 64;
    d = result + elem * len;
    desc[s] = {
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom
    };
    desc[s][`ISK_DESC_RESULT] = result;
    write_bases[s].push_back(result);
    if (msel) begin
      bitlen_n[10*s+:10] = bits[9:0];
      bitlen_p[10*s+:10] = 10'($urandom_range(160, 521));
    end else begin
      bitlen_p[10*s+:10] = bits[9:0];
      bitlen_n[10*s+:10] = 10'($urandom_range(160, 521));
    end
    for (int w = 0; w < 18; w++) v[32*w+:32] = $urandom;
    job_reg[s] = $urandom_range(31);
    opm[s][job_reg[s]] = v;
    for (int k = 0; k < len; k++) begin
      int j = le ? k : len - 1 - k;
      allowed[d+k] = (j < 8 * nw) ? v[8*j+:8] : 8'h00;
    end
    job_store[s] = 1;
    job_nb[s] = (nw + 3) / 4;
    job_status[s] = span_err(d, len) ? `ISK_ST_BUS_ERROR : `ISK_ST_OK;
    job_long[s] = 0;
    job_dig[s] = 0;
    job_beats[s] = 0;
    job_finals[s] = 0;
    job_addr[s] = d;
    job_len[s] = len;
    job_name[s] = $sformatf("%s store d=%h bits=%0d elem=%0d le=%0d", tag, d, bits, elem, le);
    uq.push_back('{s, `ISK_UOP_STORE, nw, job_reg[s], msel,
                   elem | (le << `ISK_ST_LE) | ($urandom_range(7) << (`ISK_ST_LE + 1))});
  endtask

  // ---------------------------------------------------------------------------
  // descriptor fetches

  always @(posedge clk) begin
    if (rst_n && desc_wr_valid) begin
      automatic int s = desc_wr_slot;
      if (!fetch_busy[s]) fail("descriptor beat for an idle fetch");
      else begin
        if (desc_wr_beat != fetch_beats[s]) fail("descriptor beat out of order");
        if (beat_resp(fetch_at[s] + 16 * desc_wr_beat) == 0)
          for (int k = 0; k < 16; k++)
          if (desc_wr_data[8*k+:8] != mem_rd(fetch_at[s] + 16 * desc_wr_beat + k)) fetch_bad[s] = 1;
        fetch_beats[s]++;
      end
    end
    if (rst_n && desc_done_valid) begin
      automatic int s = desc_done_slot;
      if (!fetch_busy[s]) fail("descriptor done for an idle fetch");
      else begin
        automatic bit err = span_err(fetch_at[s], 64);
        if (fetch_beats[s] != 4) fail($sformatf("descriptor done after %0d beats", fetch_beats[s]));
        else if (desc_done_error != err)
          fail($sformatf("descriptor error %0d at %h", desc_done_error, fetch_at[s]));
        else if (fetch_bad[s]) fail($sformatf("descriptor data at %h", fetch_at[s]));
        else passed++;
        fetch_busy[s] = 0;
        fetch_open--;
      end
    end
  end

  task automatic do_fetch(longint unsigned a);
    int s = -1;
    while (s < 0) begin
      for (int i = 0; i < SLOTS; i++) if (!fetch_busy[i] && s < 0) s = i;
      if (s < 0) @(posedge clk);
    end
    fetch_busy[s] = 1;
    fetch_open++;
    fetch_at[s] = a;
    read_spans[s].push_back('{addr: a, resp: 0});
    read_lens[s].push_back(64);
    fetch_beats[s] = 0;
    fetch_bad[s]   = 0;
    fq.push_back(s);
  endtask

  // drive queued fetches and records
  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_valid <= 0;
      cpl_valid   <= 0;
    end else begin
      if (fetch_valid && fetch_ready) void'(fq.pop_front());
      if (!fetch_valid || fetch_ready) begin
        fetch_valid <= 0;
        if (fq.size() != 0 && coin(ready_pct)) begin
          fetch_valid <= 1;
          fetch_slot  <= fq[0][3:0];
          fetch_addr  <= fetch_at[fq[0]];
        end
      end
      if (cpl_valid && cpl_ready) void'(cq.pop_front());
      if (!cpl_valid || cpl_ready) begin
        cpl_valid <= 0;
        if (cq.size() != 0 && coin(ready_pct)) begin
          cpl_valid <= 1;
          cpl_ring  <= cq[0][2:0];
          cpl_addr  <= cpl_at[cq[0]];
          cpl_data  <= cpl_rec[cq[0]];
        end
      end
    end
  end

  // completion records

  always @(posedge clk) begin
    if (rst_n && cpl_done_valid) begin
      automatic int r = cpl_done_ring;
      if (!cpl_busy[r]) fail("completion done for an idle ring");
      else begin
        automatic bit err = span_err(cpl_at[r], 16);
        automatic bit bad = 0;
        if (!err)
          for (int k = 0; k < 16; k++) if (mem_rd(cpl_at[r] + k) != cpl_rec[r][8*k+:8]) bad = 1;
        for (int k = 0; k < 16; k++) allowed.delete(cpl_at[r] + k);
        if (cpl_done_error != err)
          fail($sformatf("completion error %0d at %h", cpl_done_error, cpl_at[r]));
        else if (cpl_done_resp != beat_resp(cpl_at[r]) || cpl_done_addr != cpl_at[r])
          fail($sformatf(
               "completion response %0d at %h for the record at %h",
               cpl_done_resp,
               cpl_done_addr,
               cpl_at[r]
               ));
        else if (bad) fail($sformatf("completion record at %h", cpl_at[r]));
        else passed++;
        cpl_busy[r] = 0;
        cpl_open--;
      end
    end
  end

  // failing transfer reports: the burst and response of each failing beat or write response,
  // and a slot whose descriptor or operands cover the burst
  int rd_reports = 0;
  int wr_reports = 0;

  // every span a slot has read and every result base it has written, kept past its reuse
  function automatic bit read_of_slot(int s, longint unsigned a);
    foreach (read_spans[s][k]) begin
      longint unsigned base = read_spans[s][k].addr;
      if (a >= (base & ~64'hf) && a < base + read_lens[s][k]) return 1;
    end
    return 0;
  endfunction

  function automatic bit write_of_slot(int s, longint unsigned a);
    foreach (write_bases[s][k]) begin
      if (a >= (write_bases[s][k] & ~64'hf) && a < write_bases[s][k] + 2048) return 1;
    end
    return 0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_expect.delete();
      wr_expect.delete();
    end else begin
      if (rd_err_valid) begin
        rd_reports++;
        if (rd_expect.size() == 0)
          fail($sformatf("read error report at %h unexpected", rd_err_addr));
        else begin
          automatic xfer_t x = rd_expect.pop_front();
          if (rd_err_addr != x.addr || rd_err_resp != x.resp || !read_of_slot(rd_err_slot, x.addr))
            fail($sformatf(
                 "read error report slot %0d resp %0d at %h, expected resp %0d at %h",
                 rd_err_slot,
                 rd_err_resp,
                 rd_err_addr,
                 x.resp,
                 x.addr
                 ));
          else passed++;
        end
      end
      if (wr_err_valid) begin
        wr_reports++;
        if (wr_expect.size() == 0)
          fail($sformatf("write error report at %h unexpected", wr_err_addr));
        else begin
          automatic xfer_t x = wr_expect.pop_front();
          if (wr_err_addr != x.addr || wr_err_resp != x.resp || !write_of_slot(wr_err_slot, x.addr))
            fail($sformatf(
                 "write error report slot %0d resp %0d at %h, expected resp %0d at %h",
                 wr_err_slot,
                 wr_err_resp,
                 wr_err_addr,
                 x.resp,
                 x.addr
                 ));
          else passed++;
        end
      end
    end
  end

  task automatic do_cpl(longint unsigned a);
    int r = -1;
    bit [127:0] rec = {$urandom, $urandom, $urandom, $urandom};
    while (r < 0) begin
      for (int i = 0; i < 8; i++) if (!cpl_busy[i] && r < 0) r = i;
      if (r < 0) @(posedge clk);
    end
    cpl_busy[r] = 1;
    cpl_open++;
    cpl_at[r] = a;
    cpl_addr_seen[a] = 1;
    cpl_rec[r] = rec;
    for (int k = 0; k < 16; k++) allowed[a+k] = rec[8*k+:8];
    cq.push_back(r);
  endtask

  // ---------------------------------------------------------------------------
  // address regions, one per operation
  longint unsigned region = 64'h0000_0012_0000_0000;

  function automatic longint unsigned next_region();
    region += 64'h4000;
    return region;
  endfunction

  function automatic void fill(longint unsigned a, int len, int zeros, int nonzero_pct);
    byte unsigned b[$];
    for (int k = 0; k < len; k++) begin
      byte unsigned x = byte'($urandom);
      if (k < zeros && !coin(nonzero_pct)) x = 0;
      b.push_back(x);
    end
    put_bytes(a, b);
  endfunction

  // random backpressure profile
  task automatic set_profile(int p);
    case (p % 4)
      0: begin
        ready_pct = 100;
        lat_max   = 0;
      end
      1: begin
        ready_pct = 70;
        lat_max   = 24;
      end
      2: begin
        ready_pct = 30;
        lat_max   = 60;
      end
      default: begin
        ready_pct = 90;
        lat_max   = 8;
      end
    endcase
  endtask

  // a fresh window inside an error range
  function automatic longint unsigned err_region(bit dec);
    return (dec ? DEC_LO : SLV_LO) + (next_region() & 64'h00ff_c000) + 64'h4000;
  endfunction

  function automatic int nw_of(int bits);
    return (bits + 63) / 64;
  endfunction

  // ---------------------------------------------------------------------------
  // tests
  task automatic test_load_sweep();
    int idx = 0;
    $display("[%0d] load sweep: lengths 0..80, every alignment, each kind and part", cycle);
    for (int len = 0; len <= 80; len++) begin
      for (int al = 0; al < 16; al++) begin
        int kind = idx % 4;
        int part = (idx / 4) % 3;
        int bits = (kind == 1) ? 160 + $urandom_range(
            361
        ) : 64 * $urandom_range(
            1, 9
        ) - $urandom_range(
            63
        );
        int nw = nw_of(bits);
        longint unsigned a = next_region() + ((idx % 2) ? 64'h1000 - 40 + al : 64'h100 + al);
        int hl = (part != 0) ? len / 2 : len;
        int width = (kind == 2) ? 72 : 8 * nw;
        fill(a, len, (part == 0) ? len - width : len - width, 5);
        if (part != 0) begin
          fill(a, hl, hl - width, 5);
          fill(a + hl, hl + 1, hl - width, 5);
        end
        issue_load(a, len, idx % 4, part, kind, nw, bits, "sweep");
        idx++;
      end
    end
    wait_idle();
  endtask

  // loads and stores across a 4 KB boundary, each burst checked
  task automatic test_page_cross();
    int count = 0;
    $display("[%0d] page crossing: loads and stores at every offset before a 4 KB boundary",
             cycle);

    // load each kind and part at 1 to 96 bytes before the page end
    for (int gap = 1; gap <= 96; gap++) begin
      for (int pick = 0; pick < 3; pick++) begin
        int kind = (gap + pick) % 4;
        int part = (pick == 2) ? 1 + gap % 2 : 0;
        int bits = (kind == 1) ? 160 + $urandom_range(361) : 64 * $urandom_range(3, 9) - $urandom_range(63);
        int nw = nw_of(bits);
        int width = (kind == 2) ? 72 : 8 * nw;
        int len;
        int off;
        int hl;
        int keep;
        longint unsigned a;
        string name;
        case (pick)
          0: len = gap + 1;
          1: len = gap + 1 + $urandom_range(79);
          default: len = 2 * (gap + 1 + $urandom_range(40));
        endcase
        if (kind == 1 && part == 0) len = gap + 1 + $urandom_range(bits / 8 - 1);
        if (gap % 16 == 5 && pick == 1) len = gap + 17 + $urandom_range(4000);
        hl = (part != 0) ? len / 2 : len;
        off = (part == 2) ? len / 2 : 0;
        a = next_region() + 64'h2000 - gap - off;
        keep = (kind == 1 && hl > (bits + 7) / 8) ? (bits + 7) / 8 : hl;
        fill(a, len, len - width, 0);
        if (part != 0) begin
          fill(a, hl, hl - width, 0);
          fill(a + hl, hl, hl - width, 0);
        end
        name = $sformatf("page load a=%h len=%0d part=%0d kind=%0d", a, len, part, kind);
        watch_span(0, a + off, keep, name);
        issue_load(a, len, $urandom_range(3), part, kind, nw, bits, "page");
        count++;
      end
    end

    // store each width at 1 to width - 1 bytes before the page end
    for (int bytes = 20; bytes <= 66; bytes++) begin
      for (int pick = 0; pick < 4; pick++) begin
        int bits = 8 * bytes - $urandom_range(7);
        int elem = $urandom_range(15);
        int len;
        int gap;
        longint unsigned page;
        if (bits < 160) bits = 160;
        if (bits > 521) bits = 521;
        len = (bits + 7) / 8;
        gap = (pick == 0) ? 1 : (pick == 1) ? len - 1 : $urandom_range(1, len - 1);
        page = next_region() + 64'h2000;
        watch_span(1, page - gap, len, $sformatf("page store d=%h bits=%0d", page - gap, bits));
        issue_store(page - gap - elem * len, elem, bits, $urandom_range(1), "page");
        count++;
      end
    end
    wait_idle();
    close_spans();
    $display("[%0d] page crossing: %0d operations", cycle, count);
  endtask

  task automatic test_digest();
    int bl  [ 5] = '{160, 161, 256, 384, 521};
    int lens[14] = '{0, 1, 19, 20, 21, 28, 32, 33, 48, 64, 65, 66, 67, 80};
    $display("[%0d] digest truncation for bit lengths 160, 161, 256, 384, 521", cycle);
    foreach (bl[b]) begin
      foreach (lens[l]) begin
        for (int part = 0; part < 3; part++) begin
          int len = (part == 0) ? lens[l] : 2 * lens[l];
          longint unsigned a = next_region() + $urandom_range(4095);
          fill(a, len, 0, 0);
          issue_load(a, len, $urandom_range(3), part, 1, nw_of(bl[b]), bl[b], "digest");
        end
      end
    end
    // one long digest, only the kept bytes are read
    issue_load(next_region() + 7, 4000, 0, 0, 1, 9, 521, "digest-long");
    wait_idle();
  endtask

  task automatic test_long_load();
    int lens[] = '{0, 1, 63, 64, 65, 511, 512, 513, 520, 1000};
    $display("[%0d] long loads: lengths 0 to 1000, odd addresses, 4 KB crossings, ELEN", cycle);
    foreach (lens[i]) begin
      for (int t = 0; t < 6; t++) begin
        int len = lens[i];
        longint unsigned a = next_region() + ((t < 2) ? $urandom_range(15) :
            (t < 4) ? 4096 - $urandom_range(1, 300) : $urandom_range(4095));
        // leading bytes zero, or one nonzero, above the low 512
        fill(a, len, (len > 512) ? len - 512 : 0, 0);
        if (len > 512 && t % 2 == 1) mem[a+$urandom_range(len-513)] = 8'($urandom_range(1, 255));
        issue_long_load(a, len, t % 3 != 2, "long");
      end
    end
    for (int i = 0; i < 6; i++) begin
      int len = 512 + $urandom_range(1, 9000);
      longint unsigned a = next_region() + $urandom_range(4095);
      fill(a, len, len - 512, 0);
      if (i % 3 == 0) mem[a+$urandom_range(len-513)] = 8'($urandom_range(1, 255));
      issue_long_load(a, len, i % 2, "long leading");
    end
    for (int i = 0; i < 4; i++) begin
      int len = $urandom_range(1, 700);
      longint unsigned a = err_region(i % 2) + $urandom_range(4095);
      issue_long_load(a, len, 1, "long bus error");
    end
    for (int i = 0; i < 12; i++) begin
      int len = $urandom_range(0, 600);
      longint unsigned a = next_region() + $urandom_range(4095);
      fill(a, len, (len > 512) ? len - 512 : 0, 0);
      if (coin(50)) issue_load(next_region() + $urandom_range(4095), $urandom_range(80), 0, 0,
                               $urandom_range(3), 9, 521, "beside long");
      issue_long_load(a, len, i % 2, "long mixed");
    end
    wait_idle();
  endtask

  task automatic test_long_store();
    int bits[] = '{2, 8, 9, 63, 64, 65, 1000, 1024, 2047, 2048, 2049, 4095, 4096};
    $display("[%0d] long stores: bit lengths 2 to 4096, odd addresses, 4 KB crossings", cycle);
    foreach (bits[i]) begin
      for (int t = 0; t < 4; t++) begin
        longint unsigned r = next_region() + ((t < 2) ? $urandom_range(15) :
            4096 - $urandom_range(1, 600));
        issue_long_store(r, (t == 3) ? $urandom_range(1, 3) : 0, bits[i], "long");
      end
    end
    for (int i = 0; i < 4; i++) begin
      issue_long_store(err_region(i % 2) + $urandom_range(4095), i % 2, $urandom_range(2, 4096),
                       "long bus error");
    end
    for (int i = 0; i < 12; i++) begin
      if (coin(50)) issue_store(next_region() + $urandom_range(4095), $urandom_range(3),
                                $urandom_range(160, 521), $urandom_range(1), "beside long");
      issue_long_store(next_region() + $urandom_range(4095), $urandom_range(3),
                       $urandom_range(2, 4096), "long mixed");
    end
    wait_idle();
  endtask

  task automatic test_range();
    $display("[%0d] range errors and long strings", cycle);
    for (int i = 0; i < 120; i++) begin
      int kind = (i % 3 == 2) ? 2 : (i % 2) ? 3 : 0;
      int bits = 160 + $urandom_range(361);
      int nw = nw_of(bits);
      int width = (kind == 2) ? 72 : 8 * nw;
      int len = width + 1 + $urandom_range((i % 10 == 0) ? 5000 : 40);
      longint unsigned a = next_region() + $urandom_range(4095);
      fill(a, len, len - width, 0);
      if (i % 4 != 3) mem[a+$urandom_range(len-width-1)] = 8'($urandom_range(1, 255));
      issue_load(a, len, $urandom_range(3), 0, kind, nw, bits, "range");
    end
    for (int i = 0; i < 20; i++) begin
      int len = 2 * $urandom_range(40) + 1;
      longint unsigned a = next_region() + $urandom_range(4095);
      fill(a, len, 0, 0);
      issue_load(a, len, $urandom_range(3), 1 + (i % 2), i % 4, 9, 521, "odd-half");
    end
    wait_idle();
  endtask

  task automatic test_store_sweep();
    $display("[%0d] store sweep: every width 20..66 bytes at every alignment", cycle);
    for (int len = 20; len <= 66; len++) begin
      for (int al = 0; al < 16; al++) begin
        int bits = 8 * len - $urandom_range(7);
        int elem = $urandom_range(15);
        longint unsigned base = next_region();
        longint unsigned result;
        if (bits < 160) bits = 160;
        if (bits > 521) bits = 521;
        // aim the element at a 4 KB boundary on odd alignments
        if (al % 2) result = base + 64'h1000 - elem * ((bits + 7) / 8) - $urandom_range(70) + al;
        else result = base + 64'h200 + al;
        issue_store(result, elem, bits, $urandom_range(1), "sweep");
      end
    end
    wait_idle();
  endtask

  task automatic test_fetch_cpl();
    $display("[%0d] descriptor fetches and completion records", cycle);
    fork
      for (int i = 0; i < 100; i++) begin
        longint unsigned a = (i % 10 == 3) ? err_region(
            0
        ) + 64 * $urandom_range(
            100
        ) : (i % 10 == 7) ? err_region(
            1
        ) + 64 * $urandom_range(
            100
        ) : next_region() + 64 * $urandom_range(
            63
        );
        do_fetch(a);
      end
      for (int i = 0; i < 100; i++) begin
        longint unsigned a = (i % 10 == 4) ? err_region(
            0
        ) + 16 * $urandom_range(
            100
        ) : (i % 10 == 8) ? err_region(
            1
        ) + 16 * $urandom_range(
            100
        ) : next_region() + 16 * $urandom_range(
            255
        );
        do_cpl(a);
      end
    join
    wait_idle();
  endtask

  task automatic test_bus_errors();
    $display("[%0d] bus errors on loads and stores", cycle);
    for (int i = 0; i < 80; i++) begin
      longint unsigned lo = (i % 2) ? SLV_LO : DEC_LO;
      longint unsigned hi = (i % 2) ? SLV_HI : DEC_HI;
      longint unsigned a;
      int len = 1 + $urandom_range(79);
      case (i % 4)
        0: a = err_region(i % 2 == 0) + $urandom_range(4000);
        1: a = lo - len + 1 + $urandom_range(len - 1);
        2: a = hi - $urandom_range(len);
        default: a = err_region(i % 2 == 0) + 64'h1000 - $urandom_range(len);
      endcase
      if ((i / 4) % 2) begin
        fill(a, len, len, 0);
        issue_load(a, len, $urandom_range(3), 0, 2, 9, 521, "error");
      end else begin
        int bits = 160 + $urandom_range(361);
        issue_store(a - 64'h40000, 0, bits, 0, "ok-store");
        issue_store(a, 0, bits, 1, "error");
      end
      // serialize the groups that share a range boundary
      if (i % 4 == 3) wait_idle();
    end
    wait_idle();
  endtask

  task automatic test_random(int n);
    $display("[%0d] random mix of %0d operations", cycle, n);
    fork
      for (int i = 0; i < n; i++) begin
        int what = $urandom_range(9);
        longint unsigned a = next_region() + $urandom_range(8191);
        if ($urandom_range(30) == 0) a = err_region($urandom_range(1)) + $urandom_range(4095);
        if (what < 5) begin
          int kind = $urandom_range(3);
          int part = $urandom_range(2);
          int bits = 160 + $urandom_range(361);
          int nw = nw_of(bits);
          int len = $urandom_range(90);
          int width = (kind == 2) ? 72 : 8 * nw;
          if (what == 4) begin
            fill_le(a, len, width, 3);
            issue_load_x(a, len, $urandom_range(3), part, kind, nw, bits, 0, 1, 0, 1, "random le");
          end else begin
            fill(a, len, len - width, 3);
            issue_load(a, len, $urandom_range(3), part, kind, nw, bits, "random");
          end
        end else begin
          issue_store_x(a, $urandom_range(15), 160 + $urandom_range(361), $urandom_range(1),
                        what == 9, "random");
        end
      end
      for (int i = 0; i < n / 8; i++) do_fetch(next_region() + 64 * $urandom_range(63));
      for (int i = 0; i < n / 8; i++) do_cpl(next_region() + 16 * $urandom_range(255));
    join
    wait_idle();
  endtask

  // Fill a little-endian string: bytes from width on are zero, each nonzero at nonzero_pct
  function automatic void fill_le(longint unsigned a, int len, int width, int nonzero_pct);
    byte unsigned b[$];
    for (int k = 0; k < len; k++) begin
      byte unsigned x = byte'($urandom);
      if (k >= width && !coin(nonzero_pct)) x = 0;
      b.push_back(x);
    end
    put_bytes(a, b);
  endfunction

  // little-endian loads of every kind and part, lengths around the widths, every alignment
  task automatic test_le_sweep();
    int lens[] = '{0, 1, 2, 31, 32, 33, 63, 64, 65, 71, 72, 73, 80, 130, 1000, 65535};
    int idx = 0;
    $display("[%0d] little-endian load sweep: lengths 0 to 65535, every alignment, kind and part",
             cycle);
    foreach (lens[l]) begin
      for (int al = 0; al < 16; al++) begin
        for (int pick = 0; pick < 4; pick++) begin
          int len = lens[l];
          int kind = (idx + pick) % 4;
          int part = ((idx / 4) + pick) % 3;
          int bits = (kind == 1) ? 160 + $urandom_range(361) : 64 * $urandom_range(1, 9) -
              $urandom_range(63);
          int nw = nw_of(bits);
          int hl = (part != 0) ? len / 2 : len;
          int width = (kind == 2 || kind == 1) ? 72 : 8 * nw;
          longint unsigned a = next_region() + ((idx % 2) ? 64'h1000 - 40 + al : 64'h100 + al);
          if (len > 4000 && (al % 4 != 0 || pick != 0)) continue;
          if (part == 0) fill_le(a, len, width, 3);
          else begin
            fill_le(a, hl, width, 3);
            fill_le(a + hl, hl + 1, width, 3);
          end
          issue_load_x(a, len, idx % 4, part, kind, nw, bits, 0, 1, 0, $urandom_range(1), "le");
          idx++;
        end
      end
      if (lens[l] > 4000) wait_idle();
    end
    wait_idle();
  endtask

  // exact lengths: one element, twice that for a half or a digest, both byte orders
  task automatic test_exact();
    int bl[] = '{160, 255, 256, 384, 448, 521};
    int count = 0;
    $display("[%0d] exact lengths for bit lengths 160 to 521 on either modulus", cycle);
    foreach (bl[b]) begin
      for (int kind = 0; kind < 4; kind++) begin
        for (int part = 0; part < 3; part++) begin
          int xl = (bl[b] + 7) / 8;
          int want = (part != 0 || kind == 1) ? 2 * xl : xl;
          int deltas[] = '{-2, -1, 0, 1, 2};
          foreach (deltas[d]) begin
            bit msel = $urandom_range(1);
            bit le = $urandom_range(1);
            int len = want + deltas[d];
            int bits_n = msel ? bl[b] : 160 + $urandom_range(361);
            int bits_p = msel ? 160 + $urandom_range(361) : bl[b];
            int bits = msel ? bl[b] : bits_p;
            int nw = nw_of(bits);
            longint unsigned a = next_region() + $urandom_range(4095);
            if (len < 0) continue;
            if (le) fill_le(a, len, (kind == 2 || kind == 1) ? 72 : 8 * nw, 0);
            else fill(a, len, len - ((kind == 2) ? 72 : 8 * nw), 0);
            issue_load_x(a, len, $urandom_range(3), part, kind, nw, bits_n, bits_p, le, 1, msel,
                         "exact");
            count++;
          end
        end
      end
    end
    // the operands of an Ed25519 verification: A, R and S, and a 64-byte digest of 512 bits
    for (int i = 0; i < 8; i++) begin
      longint unsigned a = next_region() + $urandom_range(4095);
      fill_le(a, 64, 64, 0);
      issue_load_x(a, 32, 0, 0, 0, 4, 253, 255, 1, 1, 0, "ed25519 A");
      issue_load_x(a, 64, 1, 1, 0, 4, 253, 255, 1, 1, 0, "ed25519 R");
      issue_load_x(a, 64, 1, 2, 3, 4, 253, 255, 1, 1, 0, "ed25519 S");
      issue_load_x(a, 64, 2, 0, 1, 4, 253, 255, 1, 1, 0, "ed25519 digest");
      issue_load_x(a, 64 + $urandom_range(1) * 2 - 1, 2, 0, 1, 4, 253, 255, 1, 1, 0,
                   "ed25519 digest length");
      count += 5;
    end
    wait_idle();
    $display("[%0d] exact lengths: %0d loads", cycle, count);
  endtask

  // little-endian stores of every width at every alignment, and on failing addresses
  task automatic test_le_store();
    $display("[%0d] little-endian stores: widths 20 to 66 bytes at every alignment", cycle);
    for (int len = 20; len <= 66; len++) begin
      for (int al = 0; al < 16; al += 3) begin
        int bits = 8 * len - $urandom_range(7);
        int elem = $urandom_range(15);
        longint unsigned base = next_region();
        longint unsigned result;
        if (bits < 160) bits = 160;
        if (bits > 521) bits = 521;
        if (al % 2) result = base + 64'h1000 - elem * ((bits + 7) / 8) - $urandom_range(70) + al;
        else result = base + 64'h200 + al;
        issue_store_x(result, elem, bits, $urandom_range(1), 1, "le");
      end
    end
    wait_idle();
  endtask

  // bus errors on little-endian loads and stores
  task automatic test_le_bus_errors();
    $display("[%0d] bus errors on little-endian loads and stores", cycle);
    for (int i = 0; i < 48; i++) begin
      longint unsigned lo = (i % 2) ? SLV_LO : DEC_LO;
      longint unsigned hi = (i % 2) ? SLV_HI : DEC_HI;
      longint unsigned a;
      int len = 1 + $urandom_range(79);
      case (i % 4)
        0: a = err_region(i % 2 == 0) + $urandom_range(4000);
        1: a = lo - len + 1 + $urandom_range(len - 1);
        2: a = hi - $urandom_range(len);
        default: a = err_region(i % 2 == 0) + 64'h1000 - $urandom_range(len);
      endcase
      if ((i / 4) % 2) begin
        int kind = $urandom_range(3);
        fill_le(a, len, 72, 0);
        issue_load_x(a, len, $urandom_range(3), 0, kind, 9, 521, 0, 1, 0, 1, "le error");
      end else begin
        int bits = 160 + $urandom_range(361);
        issue_store_x(a - 64'h40000, 0, bits, 0, 1, "le ok-store");
        issue_store_x(a, 0, bits, 1, 1, "le error");
      end
      if (i % 4 == 3) wait_idle();
    end
    wait_idle();
  endtask

  // Record the channel handshakes and completions of a run, in cycles from its start
  bit trace_on = 0;
  int trace_start;
  string trace;

  always @(posedge clk) begin
    if (rst_n && trace_on) begin
      if (arvalid && arready) trace = {trace, $sformatf(" AR%0d@%0d", arid, cycle - trace_start)};
      if (awvalid && awready) trace = {trace, $sformatf(" AW%0d@%0d", awid, cycle - trace_start)};
      if (done_valid) trace = {trace, $sformatf(" done%0d@%0d", done_status, cycle - trace_start)};
      if (desc_done_valid) trace = {trace, $sformatf(" desc@%0d", cycle - trace_start)};
      if (cpl_done_valid) trace = {trace, $sformatf(" cpl@%0d", cycle - trace_start)};
    end
  end

  localparam longint unsigned LONE_BASE = 64'h0000_0013_0000_0000;

  // Leave the arbiters as one kind of earlier work would
  task automatic run_history(int history);
    longint unsigned a = LONE_BASE + 64'h10_0000 + 64'h1000 * history;
    case (history)
      0: issue_load(a + 3, 70, 0, 0, 2, 9, 521, "history");
      1: do_fetch(a + 64);
      2: begin
        issue_load(a + 5, 66, 0, 0, 2, 9, 521, "history");
        issue_load(a + 200, 40, 1, 0, 2, 9, 521, "history");
        do_fetch(a + 512);
      end
      3: issue_store(a, 0, 521, 0, "history");
      4: do_cpl(a + 32);
      default: begin
        issue_store(a, 1, 384, 1, "history");
        do_cpl(a + 512);
      end
    endcase
    wait_idle();
  endtask

  // Start the lone work: a first operation, then a second one offset cycles later
  task automatic run_lone(int pattern, int offset);
    @(negedge clk);
    trace = "";
    trace_start = cycle + 1;
    trace_on = 1;
    case (pattern)
      0: issue_load(LONE_BASE + 7, 69, 0, 0, 2, 9, 521, "lone");
      1: issue_store(LONE_BASE + 64'h2000, 0, 521, 0, "lone");
      default: issue_load(LONE_BASE + 64'h4000 + 9, 72, 0, 0, 2, 9, 521, "lone");
    endcase
    repeat (offset) @(negedge clk);
    case (pattern)
      0: do_fetch(LONE_BASE + 64'h1000);
      1: do_cpl(LONE_BASE + 64'h3000);
      default: issue_load(LONE_BASE + 64'h5000 + 2, 24, 1, 0, 2, 4, 256, "lone");
    endcase
    wait_idle();
    trace_on = 0;
  endtask

  // A lone load and descriptor fetch, store and completion record, or pair of loads, started at
  // every offset from each other, take the same channel order and cycles whatever ran before
  task automatic test_idle_restart();
    int saved_ready = ready_pct;
    int saved_lat = lat_max;
    string names[3] = '{"load and fetch", "store and record", "two loads"};
    $display("[%0d] restart after idle: lone work after six kinds of earlier work", cycle);
    ready_pct = 100;
    lat_max = 0;
    uop_pct = 100;
    in_order = 1;
    for (int pattern = 0; pattern < 3; pattern++) begin
      for (int offset = 0; offset <= 10; offset++) begin
        string first;
        bit same = 1;
        for (int history = 0; history < 6; history++) begin
          run_history(history);
          repeat (4) @(posedge clk);
          run_lone(pattern, offset);
          if (history == 0) first = trace;
          else if (trace != first) begin
            same = 0;
            fail($sformatf("%s at offset %0d after work %0d:%s, after work 0:%s", names[pattern],
                           offset, history, trace, first));
          end
        end
        if (same) passed++;
        if (offset == 0 || offset == 10)
          $display("[%0d] %s at offset %0d:%s", cycle, names[pattern], offset, first);
      end
    end
    ready_pct = saved_ready;
    lat_max = saved_lat;
    uop_pct = 80;
    in_order = 0;
  endtask

  // ---------------------------------------------------------------------------
  // long load staging banks: contents read straight from the behavioral RAM model
  function automatic int staged_nonzero();
    int n = 0;
    for (int r = 0; r < 16; r++) begin
      if (u_dut.u_lrd.u_even.mem_reg[r] != '0) n++;
      if (u_dut.u_lrd.u_odd.mem_reg[r] != '0) n++;
    end
    return n;
  endfunction

  function automatic void stage_garbage();
    for (int r = 0; r < 16; r++) begin
      u_dut.u_lrd.u_even.mem_reg[r] = {$urandom, $urandom, $urandom, $urandom};
      u_dut.u_lrd.u_odd.mem_reg[r]  = {$urandom, $urandom, $urandom, $urandom};
    end
  endfunction

  // Expect clear banks in build F and the given residue in build V
  function automatic void expect_staged(string what, int residue);
    int n = staged_nonzero();
    int want = (FULL_BUILD != 0) ? 0 : residue;
    if ((want == 0) ? (n != 0) : (n == 0))
      fail($sformatf("%s: %0d nonzero staging rows, expected %s", what, n,
                     (want == 0) ? "none" : "a residue"));
    else passed++;
    $display("[%0d] %s: %0d nonzero staging rows", cycle, what, n);
  endfunction

  task automatic pulse_zeroize();
    @(negedge clk);
    zeroize_now = 1;
    @(negedge clk);
    zeroize_now = 0;
  endtask

  // The banks clear after each long load, on zeroize and after reset in build F only
  task automatic test_clear();
    int lens[] = '{1, 100, 512, 700};
    $display("[%0d] staging clear: end of long load, zeroize, zeroize during loads (build %s)", cycle,
             (FULL_BUILD != 0) ? "F" : "V");
    foreach (lens[i]) begin
      longint unsigned a = next_region() + $urandom_range(4095);
      fill(a, lens[i], 0, 0);
      mem[a+lens[i]-1] = 8'($urandom_range(1, 255));
      issue_long_load(a, lens[i], 1, "clear");
      wait_idle();
      repeat (4) @(posedge clk);
      expect_staged($sformatf("after a long load of %0d bytes", lens[i]), 1);
    end

    stage_garbage();
    pulse_zeroize();
    repeat (24) @(posedge clk);
    expect_staged("after zeroize on an idle engine", 32);

    // zeroize while loads stream and wait, each load still whole and in order
    for (int i = 0; i < 8; i++) begin
      for (int k = 0; k < 3; k++) begin
        int len = $urandom_range(1, 600);
        longint unsigned a = next_region() + $urandom_range(4095);
        fill(a, len, (len > 512) ? len - 512 : 0, 0);
        issue_long_load(a, len, k == 2, "clear zeroize");
      end
      repeat ($urandom_range(2, 120)) @(posedge clk);
      pulse_zeroize();
      wait_idle();
      repeat (24) @(posedge clk);
      expect_staged("after zeroize during long loads", 1);
    end
  endtask

  // Element stores, completion records and long stores side by side, some across a 4 KB page,
  // with write responses 60 to 260 cycles after the last beat
  task automatic test_write_limit();
    int limit_before = aw_to_limit;
    $display("[%0d] write limit: stores, records and long stores, responses 60 to 260 cycles late",
             cycle);
    b_delay_min = 60;
    b_delay_max = 260;
    writes_peak = 0;
    fork
      for (int i = 0; i < 16; i++) begin
        longint unsigned r = next_region() + ((i % 2) ? 4096 - $urandom_range(1, 600) :
            $urandom_range(4095));
        issue_long_store(r, $urandom_range(3), $urandom_range(1025, 4096), "limit");
      end
      for (int i = 0; i < 40; i++) begin
        longint unsigned r = next_region() + ((i % 3) ? $urandom_range(8191) :
            4096 - $urandom_range(1, 60));
        issue_store(r, $urandom_range(3), 160 + $urandom_range(361), $urandom_range(1), "limit");
      end
      for (int i = 0; i < 40; i++) do_cpl(next_region() + 16 * $urandom_range(255));
    join
    wait_idle();
    b_delay_min = 0;
    b_delay_max = 0;
    $display("[%0d] write limit: at most %0d writes in flight, %0d AWs raised them to 4", cycle,
             writes_peak, aw_to_limit - limit_before);
    if (writes_peak != 4 || aw_to_limit == limit_before)
      fail($sformatf("write limit: peak of %0d writes in flight, expected 4", writes_peak));
    else passed++;
  endtask

  task automatic finish();
    $display("failing transfers reported: %0d reads, %0d writes", rd_reports, wr_reports);
    if (rd_expect.size() != 0 || wr_expect.size() != 0)
      fail($sformatf(
           "%0d failing reads and %0d failing writes not reported",
           rd_expect.size(),
           wr_expect.size()
           ));
    if (rd_reports == 0 || wr_reports == 0) fail("no failing read or write was reported");
    $display("AXI inputs changed in %0d low clock phases, %0d outputs followed", probes,
             probe_fails);
    if (probes == 0) fail("no AXI input changed in a low clock phase");
    else if (probe_fails == 0) passed++;
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed == 0) $fatal(1, "isk_dma unit test failed");
    $finish;
  endtask

  // watchdog
  always @(posedge clk) begin
    if (cycle > cycle_limit) begin
      fail("global time-out");
      finish();
    end
  end

  initial begin
    int seed = 1;
    if ($value$plusargs("seed=%d", seed)) $display("seed %0d", seed);
    void'($value$plusargs("show=%d", fail_show));
    if ($value$plusargs("cycle_limit=%d", cycle_limit)) begin
      if (cycle_limit < wait_limit) wait_limit = cycle_limit;
      $display("cycle limit %0d", cycle_limit);
    end
    void'($urandom(seed));
    bitlen_p = '0;
    bitlen_n = '0;
    repeat (5) @(posedge clk);
    stage_garbage();
    rst_n <= 1;
    @(posedge clk);
    repeat (24) @(posedge clk);
    expect_staged("after reset", 32);
    for (int p = 0; p < 4; p++) begin
      set_profile(p);
      $display("[%0d] profile %0d: ready %0d%%, latency up to %0d", cycle, p, ready_pct, lat_max);
      if (p == 1 || p == 2) begin
        test_load_sweep();
        test_store_sweep();
      end
      test_page_cross();
      test_digest();
      test_range();
      zeroize_permille = (p == 3) ? 5 : 0;
      test_long_load();
      zeroize_permille = 0;
      test_long_store();
      test_fetch_cpl();
      test_bus_errors();
      if (p == 0 || p == 2) test_le_sweep();
      test_exact();
      test_le_store();
      test_le_bus_errors();
      test_random(400);
      test_write_limit();
      $display("[%0d] profile %0d: %0d passed, %0d failed", cycle, p, passed, failed);
    end
    test_idle_restart();
    test_clear();
    finish();
  end

endmodule
