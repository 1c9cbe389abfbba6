// SHA-512 unit testbench
`include "isk_defs.vh"

module tb_sha;
  import isk_unit_pkg::*;

  import "DPI-C" function void isk_sha_ref_clear();
  import "DPI-C" function void isk_sha_ref_push(input int value);
  import "DPI-C" function void isk_sha_ref_mark_stream();
  import "DPI-C" function int isk_sha_ref_digest(output bit [511:0] digest);
  import "DPI-C" function void isk_sha_ref_poly(
    input  bit [127:0] key,
    output bit [127:0] tag
  );

  localparam int SLOTS = `ISK_SLOTS;
  localparam int MIN_RATE_MILLI = 600;

  bit clk = 0;
  bit rst_n = 0;
  always #5 clk = !clk;

  logic s_uop_valid = 0;
  wire s_uop_ready;
  logic [3:0] s_uop_slot = 0;
  logic [4:0] s_uop_dst = 0;
  logic [4:0] s_uop_srca = 0;
  logic [23:0] s_uop_imm = 0;
  logic kill_valid = 0;
  logic [15:0] kill_mask = 0;
  logic other_done_valid = 0;
  logic [3:0] other_done_slot = 0;
  logic [4:0] other_done_status = 0;
  wire m_msg_valid;
  logic m_msg_ready = 0;
  wire [3:0] m_msg_slot;
  wire [1:0] m_msg_opnd;
  logic s_msg_valid = 0;
  wire s_msg_ready;
  logic [63:0] s_msg_data = 0;
  logic [3:0] s_msg_bytes = 0;
  logic s_msg_last = 0;
  logic s_msg_error = 0;
  `include "isk_opm_wires.svh"
  wire m_done_valid;
  wire [3:0] m_done_slot;
  wire [4:0] m_done_status;

  // The unit sees its own completions and one other unit's on the sequencer's completion bus
  wire [`ISK_DONE_PORTS-1:0] s_done_valid = {
    {(`ISK_DONE_PORTS - 2) {1'b0}}, other_done_valid, m_done_valid
  };
  wire [`ISK_DONE_PORTS*4-1:0] s_done_slot = {
    {(`ISK_DONE_PORTS - 2) {4'd0}}, other_done_slot, m_done_slot
  };
  wire [`ISK_DONE_PORTS*5-1:0] s_done_status = {
    {(`ISK_DONE_PORTS - 2) {5'd0}}, other_done_status, m_done_status
  };

  isk_sha dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_uop_valid   (s_uop_valid),
      .s_uop_ready   (s_uop_ready),
      .s_uop_slot    (s_uop_slot),
      .s_uop_ctx     (4'd0),
      .s_uop_nw      (4'd0),
      .s_uop_op      (`ISK_UOP_HASH),
      .s_uop_dst     (s_uop_dst),
      .s_uop_srca    (s_uop_srca),
      .s_uop_imm     (s_uop_imm),
      .kill_valid    (kill_valid),
      .kill_mask     (kill_mask),
      .s_done_valid  (s_done_valid),
      .s_done_slot   (s_done_slot),
      .s_done_status (s_done_status),
      .m_msg_valid   (m_msg_valid),
      .m_msg_ready   (m_msg_ready),
      .m_msg_slot    (m_msg_slot),
      .m_msg_opnd    (m_msg_opnd),
      .s_msg_valid   (s_msg_valid),
      .s_msg_ready   (s_msg_ready),
      .s_msg_data    (s_msg_data),
      .s_msg_bytes   (s_msg_bytes),
      .s_msg_last    (s_msg_last),
      .s_msg_error   (s_msg_error),
      .m_rd_valid    (m_rd_valid),
      .m_rd_ready    (m_rd_ready),
      .m_rd_slot     (m_rd_slot),
      .m_rd_reg      (m_rd_reg),
      .m_rd_beat     (m_rd_beat),
      .m_rd_final    (m_rd_final),
      .m_rd_rsp_valid(m_rd_rsp_valid),
      .m_rd_rsp_data (m_rd_rsp_data),
      .m_wr_valid    (m_wr_valid),
      .m_wr_ready    (m_wr_ready),
      .m_wr_slot     (m_wr_slot),
      .m_wr_reg      (m_wr_reg),
      .m_wr_beat     (m_wr_beat),
      .m_wr_data     (m_wr_data),
      .m_wr_final    (m_wr_final),
      .m_done_valid  (m_done_valid),
      .m_done_slot   (m_done_slot),
      .m_done_status (m_done_status)
  );

  isk_opm_model u_opm (
      .clk           (clk),
      .rst_n         (rst_n),
      .m_rd_valid    (m_rd_valid),
      .m_rd_ready    (m_rd_ready),
      .m_rd_slot     (m_rd_slot),
      .m_rd_reg      (m_rd_reg),
      .m_rd_beat     (m_rd_beat),
      .m_rd_final    (m_rd_final),
      .m_rd_rsp_valid(m_rd_rsp_valid),
      .m_rd_rsp_data (m_rd_rsp_data),
      .m_wr_valid    (m_wr_valid),
      .m_wr_ready    (m_wr_ready),
      .m_wr_slot     (m_wr_slot),
      .m_wr_reg      (m_wr_reg),
      .m_wr_beat     (m_wr_beat),
      .m_wr_data     (m_wr_data),
      .m_wr_final    (m_wr_final)
  );

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Completions in arrival order
  typedef struct {
    int slot;
    bit [4:0] status;
    longint cycle;
  } done_t;
  done_t dones[$];

  always @(posedge clk) begin
    if (m_done_valid) begin
      done_t d;
      d.slot   = m_done_slot;
      d.status = m_done_status;
      d.cycle  = cycle;
      dones.push_back(d);
    end
  end

  // Message streams per slot, served as isk_dma would on each stream request
  byte unsigned stream_data[SLOTS][$];
  int stream_error[SLOTS];
  int gap_pct = 0;
  int request_ready_pct = 100;
  int stream_slot = -1;
  int stream_word = 0;
  int stream_requests = 0;
  bit [1:0] stream_opnd[SLOTS];
  bit msg_fire;
  bit request_fire;
  bit [3:0] request_slot;

  always @(posedge clk) begin
    msg_fire <= s_msg_valid && s_msg_ready;
    request_fire <= m_msg_valid && m_msg_ready;
    request_slot <= m_msg_slot;
    if (m_msg_valid && m_msg_ready) stream_opnd[m_msg_slot] <= m_msg_opnd;
    m_msg_ready <= ($urandom_range(99) < request_ready_pct);
  end

  function automatic int stream_words(int slot);
    int bytes = stream_data[slot].size();
    return (bytes == 0) ? 1 : (bytes + 7) / 8;
  endfunction

  initial begin
    forever begin
      @(negedge clk);
      if (request_fire) begin
        check(stream_slot < 0, "stream request while a stream runs");
        stream_slot = request_slot;
        stream_word = 0;
        stream_requests++;
      end
      if (msg_fire) begin
        if (s_msg_last || s_msg_error) stream_slot = -1;
        else stream_word++;
        s_msg_valid = 0;
      end
      if (!s_msg_valid && stream_slot >= 0 && $urandom_range(99) >= gap_pct) begin
        int words;
        int bytes;
        words = stream_words(stream_slot);
        bytes = stream_data[stream_slot].size();
        s_msg_valid = 1;
        s_msg_data = {$urandom, $urandom};
        s_msg_last = (stream_word == words - 1);
        s_msg_error = (stream_word == stream_error[stream_slot]);
        s_msg_bytes = s_msg_last ? 4'(bytes - 8 * stream_word) : 4'($urandom_range(15));
        for (int b = 0; b < 8; b++) begin
          if (8 * stream_word + b < bytes) begin
            s_msg_data[b*8+:8] = stream_data[stream_slot][8*stream_word+b];
          end
        end
        if (s_msg_error) s_msg_last = $urandom_range(1);
      end
    end
  end

  // One HASH as the test sets it up
  typedef struct {
    int slot;
    int srca;
    int fields;
    int flen;
    bit stream;
    bit poly;
    int length;
    int error_word;
  } hash_t;

  bit [511:0] expect_digest[SLOTS];
  bit [127:0] expect_tag[SLOTS];
  bit [575:0] old_dst[SLOTS];
  bit [575:0] old_pdst[SLOTS];
  hash_t pending[SLOTS];

  function automatic int field_bytes(int flen);
    return (flen == 0) ? 32 : (flen == 1) ? 64 : 72;
  endfunction

  function automatic int reg_at(int base, int offset);
    return (base + offset) % 32;
  endfunction

  function automatic bit [23:0] hash_imm(hash_t h);
    bit [23:0] imm = '0;
    imm[`ISK_HS_FIELDS] = 3'(h.fields);
    imm[`ISK_HS_FLEN]   = 2'(h.flen);
    imm[`ISK_HS_STREAM] = h.stream;
    imm[`ISK_HS_OPND]   = 2'(h.slot);
    imm[`ISK_HS_POLY]   = h.poly;
    imm[`ISK_HS_KEY]    = 5'(reg_at(h.srca, 7));
    imm[`ISK_HS_PDST]   = 5'(reg_at(h.srca, 9));
    return imm;
  endfunction

  function automatic bit [575:0] random_reg();
    bit [575:0] value;
    for (int w = 0; w < 18; w++) value[w*32+:32] = $urandom;
    return value;
  endfunction

  // Fill the job's registers and stream, and form the expected results
  function automatic void prepare(hash_t h);
    bit [575:0] value;
    bit [127:0] key;
    int ok;
    pending[h.slot] = h;
    isk_sha_ref_clear();
    for (int f = 0; f < h.fields; f++) begin
      value = random_reg();
      u_opm.preload(4'(h.slot), 5'(reg_at(h.srca, f)), value);
      for (int b = 0; b < field_bytes(h.flen); b++) isk_sha_ref_push(int'(value[b*8+:8]));
    end
    isk_sha_ref_mark_stream();
    stream_data[h.slot].delete();
    stream_error[h.slot] = h.error_word;
    if (h.stream) begin
      for (int b = 0; b < h.length; b++) begin
        byte unsigned x = 8'($urandom);
        stream_data[h.slot].push_back(x);
        isk_sha_ref_push(int'(x));
      end
    end
    value = random_reg();
    key   = value[127:0];
    u_opm.preload(4'(h.slot), 5'(reg_at(h.srca, 7)), value);
    old_dst[h.slot]  = random_reg();
    old_pdst[h.slot] = random_reg();
    u_opm.preload(4'(h.slot), 5'(reg_at(h.srca, 8)), old_dst[h.slot]);
    u_opm.preload(4'(h.slot), 5'(reg_at(h.srca, 9)), old_pdst[h.slot]);
    ok = isk_sha_ref_digest(expect_digest[h.slot]);
    check(ok != 0, "reference digest");
    isk_sha_ref_poly(key, expect_tag[h.slot]);
  endfunction

  // Issue one HASH, optionally with a kill of its slot in the cycle it is offered
  task automatic issue(hash_t h, bit kill_at_push = 0);
    @(negedge clk);
    s_uop_valid = 1;
    s_uop_slot  = 4'(h.slot);
    s_uop_srca  = 5'(h.srca);
    s_uop_dst   = 5'(reg_at(h.srca, 8));
    s_uop_imm   = hash_imm(h);
    if (kill_at_push) begin
      kill_valid = 1;
      kill_mask  = 16'(1 << h.slot);
    end
    @(posedge clk);
    while (!s_uop_ready) @(posedge clk);
    @(negedge clk);
    s_uop_valid = 0;
    kill_valid  = 0;
    kill_mask   = 0;
  endtask

  task automatic wait_done(int slot, output done_t d, input longint limit = 400000);
    longint start = cycle;
    forever begin
      foreach (dones[i]) begin
        if (dones[i].slot == slot) begin
          d = dones[i];
          dones.delete(i);
          return;
        end
      end
      if (cycle - start > limit) begin
        check(0, $sformatf("slot %0d: no completion", slot));
        d.slot   = slot;
        d.status = 5'h1f;
        return;
      end
      @(posedge clk);
    end
  endtask

  // Compare the registers with the expected results
  function automatic void check_result(int slot, done_t d, bit [4:0] want, string what);
    hash_t h = pending[slot];
    bit [575:0] dst = u_opm.read_back(4'(slot), 5'(reg_at(h.srca, 8)));
    bit [575:0] pdst = u_opm.read_back(4'(slot), 5'(reg_at(h.srca, 9)));
    check(d.status == want, $sformatf("%s: status %0d, expected %0d", what, d.status, want));
    if (want == `ISK_ST_OK) begin
      check(dst == {64'd0, expect_digest[slot]}, $sformatf("%s: digest", what));
      if (h.poly) check(pdst == {448'd0, expect_tag[slot]}, $sformatf("%s: message hash", what));
      else check(pdst == old_pdst[slot], $sformatf("%s: message hash register kept", what));
    end else if (want != `ISK_ST_ABORTED) begin
      check(dst == old_dst[slot], $sformatf("%s: digest register kept", what));
      check(pdst == old_pdst[slot], $sformatf("%s: message hash register kept", what));
    end
  endfunction

  function automatic hash_t make_hash(int slot, int fields, int flen, bit stream, bit poly,
                                      int length);
    hash_t h;
    h.slot = slot;
    h.srca = $urandom_range(31);
    h.fields = fields;
    h.flen = flen;
    h.stream = stream;
    h.poly = poly;
    h.length = length;
    h.error_word = -1;
    return h;
  endfunction

  // Run one HASH alone and check it
  task automatic run_one(hash_t h, string what, bit [4:0] want = `ISK_ST_OK);
    done_t d;
    prepare(h);
    issue(h);
    wait_done(h.slot, d);
    check_result(h.slot, d, want, what);
  endtask

  task automatic set_traffic(int opm_pct, int gaps, int request_pct);
    u_opm.set_ready(opm_pct);
    gap_pct = gaps;
    request_ready_pct = request_pct;
  endtask

  // Every stream length from 0 to 300 bytes, alone and after fields
  task automatic test_lengths();
    $display("test-sha: stream lengths 0 to 300");
    set_traffic(70, 20, 70);
    for (int length = 0; length <= 300; length++) begin
      run_one(make_hash($urandom_range(15), 0, 0, 1, length % 3 != 0, length), $sformatf(
              "stream of %0d bytes", length));
    end
    $display("test-sha: totals 0 to 300 with fields");
    for (int length = 0; length <= 300; length++) begin
      int flen = $urandom_range(2);
      int most = length / field_bytes(flen);
      int fields = $urandom_range((most > 7) ? 7 : most);
      run_one(make_hash($urandom_range(15), fields, flen, 1, 1, length - fields * field_bytes(flen)
              ), $sformatf("total of %0d bytes over %0d fields", length, fields));
    end
  endtask

  // Padding edges, and the prefix and R || A forms of ED_SIGN
  task automatic test_edges();
    int edges[] = '{111, 112, 127, 128, 239, 240};
    int messages[] = '{0, 15, 16, 31, 32, 47, 48, 63, 64, 79, 80, 95, 96};
    $display("test-sha: padding edges");
    set_traffic(80, 10, 100);
    foreach (edges[i]) begin
      run_one(make_hash(3, 0, 0, 1, 1, edges[i]), $sformatf("edge %0d", edges[i]));
      run_one(make_hash(4, 0, 0, 1, 0, edges[i]), $sformatf("edge %0d, no message hash", edges[i]));
    end
    foreach (messages[i]) begin
      for (int extra = 0; extra <= 128; extra += 128) begin
        int length = messages[i] + extra;
        run_one(make_hash(5, 1, 0, 1, 1, length), $sformatf("32 + %0d", length));
        run_one(make_hash(6, 2, 0, 1, 1, length), $sformatf("64 + %0d", length));
      end
    end
  endtask

  // Fields alone: every count and length, the curve tag among them
  task automatic test_fields();
    $display("test-sha: fields alone");
    set_traffic(60, 0, 100);
    for (int flen = 0; flen < 3; flen++) begin
      for (int fields = 0; fields < 8; fields++) begin
        run_one(make_hash(fields + 8, fields, flen, 0, 0, 0), $sformatf(
                "%0d fields of %0d bytes", fields, field_bytes(flen)));
      end
    end
    run_one(make_hash(2, 1, 0, 0, 0, 0), "seed hash h = SHA-512(seed)");
    run_one(make_hash(9, 7, 2, 0, 0, 0), "curve tag over seven 72-byte fields");
  endtask

  // Random lengths and field sets under random stalls
  task automatic test_random(int count);
    $display("test-sha: %0d random HASHes", count);
    for (int i = 0; i < count; i++) begin
      int flen = $urandom_range(2);
      bit stream = $urandom_range(3) != 0;
      set_traffic($urandom_range(30, 100), $urandom_range(80), $urandom_range(20, 100));
      run_one(make_hash(
              $urandom_range(
                  15
              ),
              $urandom_range(
                  7
              ),
              flen,
              stream,
              stream && $urandom_range(
                  1
              ),
              stream ? $urandom_range(
                  3000) : 0
              ), $sformatf("random %0d", i));
    end
  endtask

  // Reserved field length
  task automatic test_bad();
    hash_t h = make_hash(1, 2, 3, 1, 1, 20);
    $display("test-sha: reserved field length and message hash without stream");
    set_traffic(100, 0, 100);
    run_one(h, "field length 3", `ISK_ST_BAD_OPCODE);
    run_one(make_hash(1, 2, 0, 0, 1, 0), "message hash without stream", `ISK_ST_BAD_OPCODE);
  endtask

  // A long message at full rate
  task automatic test_rate();
    hash_t h = make_hash(7, 0, 0, 1, 1, 65535);
    done_t d;
    longint start;
    longint cycles;
    int blocks = (65535 + 17 + 127) / 128;
    set_traffic(100, 0, 100);
    $display("test-sha: 65,535-byte message, stream always valid");
    prepare(h);
    start = cycle;
    issue(h);
    wait_done(h.slot, d);
    cycles = d.cycle - start;
    check_result(h.slot, d, `ISK_ST_OK, "65,535-byte message");
    $display("test-sha: 65535 bytes in %0d cycles, %0d.%03d bytes per cycle, %0d cycles per block",
             cycles, 65535 / cycles, (65535 * 1000 / cycles) % 1000, cycles / blocks);
    check(65535 * 1000 / cycles >= MIN_RATE_MILLI, "rate at least 0.6 bytes per cycle");
    check(cycles / blocks <= 170, "at most 170 cycles per block");
  endtask

  // Bus error in the middle of a block, then a clean HASH on the same and another slot
  task automatic test_bus_error();
    $display("test-sha: bus error in mid-block");
    for (int i = 0; i < 4; i++) begin
      hash_t h = make_hash(10 + i, i, 0, 1, i[0], 300);
      set_traffic(80, 30 * i[1], 100);
      h.error_word = 20 + i;
      run_one(h, $sformatf("bus error at word %0d", h.error_word), `ISK_ST_BUS_ERROR);
      run_one(make_hash(10 + i, 1, 0, 1, 1, 200), "HASH after a bus error");
      run_one(make_hash(14, 0, 0, 1, 1, 129), "other slot after a bus error");
    end
  endtask

  // Kills while hashing, at several points, by an abort or another unit's failure
  task automatic test_kill_running();
    $display("test-sha: kill while hashing");
    for (int i = 0; i < 12; i++) begin
      hash_t h = make_hash(i, 7, 2, i % 3 != 2, i[0] && (i % 3 != 2), 1000);
      done_t d;
      int delay = (i < 4) ? 5 + 10 * i : (i < 8) ? 200 + 150 * i : 900 + 80 * i;
      set_traffic(70, 30, 80);
      prepare(h);
      issue(h);
      repeat (delay) @(posedge clk);
      @(negedge clk);
      if (i % 4 == 3) begin
        other_done_valid  = 1;
        other_done_slot   = 4'(h.slot);
        other_done_status = `ISK_ST_RANGE;
      end else begin
        kill_valid = 1;
        kill_mask  = 16'(1 << h.slot);
      end
      @(negedge clk);
      kill_valid = 0;
      kill_mask = 0;
      other_done_valid = 0;
      wait_done(h.slot, d);
      check(d.status == `ISK_ST_ABORTED || d.status == `ISK_ST_OK, $sformatf(
            "kill %0d after %0d cycles: status %0d", i, delay, d.status));
      if (d.status == `ISK_ST_OK) check_result(h.slot, d, `ISK_ST_OK, "HASH done before its kill");
      if (delay < 600) check(d.status == `ISK_ST_ABORTED, $sformatf("kill %0d aborted", i));
      run_one(make_hash(i, 2, 0, 1, 1, 150), $sformatf("HASH after kill %0d", i));
    end
  endtask

  // Several slots waiting: served oldest first, killed ones answered in turn
  task automatic test_queue();
    int order[$];
    done_t d;
    longint issued[SLOTS];
    longint longest = 0;
    $display("test-sha: sixteen slots waiting");
    set_traffic(90, 10, 100);
    for (int s = 0; s < SLOTS; s++) order.push_back(s);
    order.shuffle();
    foreach (order[i]) begin
      hash_t h = make_hash(
          order[i], $urandom_range(2), 0, 1, $urandom_range(1), $urandom_range(400)
      );
      prepare(h);
      issue(h, i == 9);
      issued[order[i]] = cycle;
      if (i == 4) begin
        @(negedge clk);
        kill_valid = 1;
        kill_mask  = 16'(1 << order[2]) | 16'(1 << order[3]);
        @(negedge clk);
        kill_valid = 0;
        kill_mask  = 0;
      end
    end
    foreach (order[i]) begin
      bit [4:0] want = (i == 2 || i == 3 || i == 9) ? `ISK_ST_ABORTED : `ISK_ST_OK;
      wait_done(order[i], d);
      check(dones.size() == 0 || dones[0].cycle > d.cycle, $sformatf(
            "slot %0d completed in order", order[i]));
      check_result(order[i], d, want, $sformatf("queued %0d", i));
      if (d.cycle - issued[order[i]] > longest) longest = d.cycle - issued[order[i]];
    end
    $display("test-sha: longest wait from issue to completion %0d cycles", longest);
  endtask

  // Watchdog
  initial begin
    #(200_000_000);
    report_timeout("test-sha");
  end

  initial begin
    for (int s = 0; s < SLOTS; s++) stream_error[s] = -1;
    repeat (5) @(posedge clk);
    rst_n = 1;
    repeat (5) @(posedge clk);
    test_bad();
    test_fields();
    test_edges();
    test_lengths();
    test_random(60);
    test_bus_error();
    test_kill_running();
    test_queue();
    test_rate();
    check(stream_slot < 0, "every stream ended");
    $display("test-sha: %0d stream requests served", stream_requests);
    repeat (10) @(posedge clk);
    report_result("test-sha");
  end

endmodule
