// Key store testbench
`include "isk_defs.vh"

module tb_key;

  localparam int RD_LAT = `ISK_OPM_RD_LAT;
  localparam int SLOTS = 16;
  localparam int KEY_SLOTS = 32;
  localparam int WALK_LIMIT = 200;

  localparam bit [5:0] KLD = `ISK_UOP_KLD;
  localparam bit [5:0] KST = `ISK_UOP_KST;
  localparam bit [5:0] SCRUB = `ISK_UOP_SCRUB;

  localparam int ST_OK = `ISK_ST_OK;
  localparam int ST_KEY_EMPTY = `ISK_ST_KEY_EMPTY;
  localparam int ST_KEY_INVALID = `ISK_ST_KEY_INVALID;

  bit clk = 0;
  logic rst_n = 0;
  always #5 clk = !clk;

  int passed = 0;
  int failed = 0;
  int cyc = 0;
  always @(posedge clk) cyc <= cyc + 1;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 40) $display("FAIL [%0d] %s", cyc, what);
    end
  endfunction

  // Device ports
  logic [63:0] s_key_data = 0;
  logic s_key_last = 0;
  logic s_key_valid = 0;
  wire s_key_ready;
  logic zeroize = 0;
  logic key_err_clear = 0;
  wire [31:0] key_valid;
  wire key_busy;
  wire key_msg_err;
  wire [2:0] key_err_reason;
  wire [7:0] key_err_count;
  wire [7:0] key_err_slot;
  logic s_uop_valid = 0;
  wire s_uop_ready;
  logic [3:0] s_uop_slot = 0;
  logic [3:0] s_uop_nw = 0;
  logic [5:0] s_uop_op = 0;
  logic [4:0] s_uop_dst = 0;
  logic [4:0] s_uop_srca = 0;
  logic [23:0] s_uop_imm = 0;
  wire m_rd_valid;
  logic m_rd_ready = 0;
  wire [3:0] m_rd_slot;
  wire [4:0] m_rd_reg;
  wire [1:0] m_rd_beat;
  wire m_rd_final;
  wire m_rd_rsp_valid;
  wire [255:0] m_rd_rsp_data;
  wire m_wr_valid;
  logic m_wr_ready = 0;
  wire [3:0] m_wr_slot;
  wire [4:0] m_wr_reg;
  wire [1:0] m_wr_beat;
  wire [255:0] m_wr_data;
  wire m_wr_final;
  wire m_done_valid;
  wire [3:0] m_done_slot;
  wire [3:0] m_done_status;

  isk_key dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_key_data    (s_key_data),
      .s_key_last    (s_key_last),
      .s_key_valid   (s_key_valid),
      .s_key_ready   (s_key_ready),
      .zeroize       (zeroize),
      .key_err_clear (key_err_clear),
      .key_valid     (key_valid),
      .key_busy      (key_busy),
      .key_msg_err   (key_msg_err),
      .key_err_reason(key_err_reason),
      .key_err_count (key_err_count),
      .key_err_slot  (key_err_slot),
      .s_uop_valid   (s_uop_valid),
      .s_uop_ready   (s_uop_ready),
      .s_uop_slot    (s_uop_slot),
      .s_uop_nw      (s_uop_nw),
      .s_uop_op      (s_uop_op),
      .s_uop_dst     (s_uop_dst),
      .s_uop_srca    (s_uop_srca),
      .s_uop_imm     (s_uop_imm),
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

  // Operand memory model: three beats per register, fixed read latency
  typedef bit [255:0] beat_t;
  typedef bit [575:0] key_t;
  beat_t mem[SLOTS][32][3];
  typedef struct {
    int slot, r, beat;
    bit final_flag;
    beat_t data;
  } wr_rec_t;
  wr_rec_t wr_log[$];
  int rd_finals = 0;
  int rd_grants = 0;
  int ready_pct = 100;
  bit [RD_LAT-1:0] rsp_pipe = 0;
  beat_t rsp_data_pipe[RD_LAT];

  always @(negedge clk) begin
    m_rd_ready <= ($urandom % 100) < ready_pct;
    m_wr_ready <= ($urandom % 100) < ready_pct;
  end

  always @(posedge clk) begin
    if (m_wr_valid && m_wr_ready) begin
      wr_rec_t w;
      w.slot = m_wr_slot;
      w.r = m_wr_reg;
      w.beat = m_wr_beat;
      w.final_flag = m_wr_final;
      w.data = m_wr_data;
      wr_log.push_back(w);
      mem[m_wr_slot][m_wr_reg][m_wr_beat] <= m_wr_data;
    end
    rsp_pipe <= {rsp_pipe[RD_LAT-2:0], m_rd_valid && m_rd_ready};
    rsp_data_pipe[0] <= mem[m_rd_slot][m_rd_reg][m_rd_beat];
    for (int i = 1; i < RD_LAT; i++) rsp_data_pipe[i] <= rsp_data_pipe[i-1];
    if (m_rd_valid && m_rd_ready) begin
      rd_grants++;
      if (m_rd_final) rd_finals++;
    end
  end

  assign m_rd_rsp_valid = rsp_pipe[RD_LAT-1];
  assign m_rd_rsp_data  = rsp_data_pipe[RD_LAT-1];

  // Completions
  typedef struct {
    int slot;
    int status;
    int at;
  } done_rec_t;
  int last_done_at = 0;
  int last_accept_at = 0;
  done_rec_t done_q[$];
  always @(posedge clk) begin
    if (m_done_valid) begin
      done_rec_t d;
      d.slot = m_done_slot;
      d.status = m_done_status;
      d.at = cyc;
      done_q.push_back(d);
    end
  end

  // Key bit guard: the unit drives a key bit only as operand memory write data
  key_t secret_keys[$];

  // Helpers
  function automatic key_t random_key(int words);
    key_t k;
    k = '0;
    for (int w = 0; w < words; w++) k[w*64+:64] = {$urandom, $urandom};
    if (words > 0 && k[(words-1)*64+:64] == 0) k[(words-1)*64] = 1'b1;
    return k;
  endfunction

  function automatic bit [63:0] header(int slot, int words, bit [51:0] rsvd = 0);
    return {rsvd, 4'(words), 8'(slot)};
  endfunction

  function automatic key_t masked(key_t k, int nw);
    key_t m;
    m = '0;
    for (int w = 0; w < 9; w++) if (w < nw) m[w*64+:64] = k[w*64+:64];
    return m;
  endfunction

  task automatic pulse_zeroize();
    @(negedge clk);
    zeroize = 1;
    @(negedge clk);
    zeroize = 0;
  endtask

  task automatic pulse_clear();
    @(negedge clk);
    key_err_clear = 1;
    @(negedge clk);
    key_err_clear = 0;
  endtask

  // Send one word, holding it until taken; gaps add idle cycles first
  task automatic send_word(bit [63:0] data, bit last, int gap = 0);
    repeat (gap) @(negedge clk);
    s_key_valid = 1;
    s_key_data = data;
    s_key_last = last;
    while (!s_key_ready) @(negedge clk);
    @(negedge clk);
    s_key_valid = 0;
    s_key_data  = 0;
    s_key_last  = 0;
  endtask

  // Send a well-formed message
  task automatic send_key(int slot, int words, key_t k, bit gaps = 0);
    send_word(header(slot, words), 0, gaps ? int'($urandom % 3) : 0);
    for (int w = 0; w < words; w++) begin
      send_word(k[w*64+:64], w == words - 1, gaps ? int'($urandom % 3) : 0);
    end
  endtask

  // Wait for the message buffer to reach the key store
  task automatic settle(int cycles = 8);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic wait_idle(int limit = 2000);
    int n;
    n = 0;
    while ((key_busy || !s_key_ready) && n < limit) begin
      @(negedge clk);
      n++;
    end
    check(n < limit, "key store returns to idle");
  endtask

  // Issue one micro-op and wait for its completion
  task automatic run_uop(bit [5:0] op, int slot, int nw, int dst, int srca, int key_slot,
                         output int status);
    int n;
    int done_before;
    done_before = done_q.size();
    @(negedge clk);
    s_uop_valid = 1;
    s_uop_op = op;
    s_uop_slot = 4'(slot);
    s_uop_nw = 4'(nw);
    s_uop_dst = 5'(dst);
    s_uop_srca = 5'(srca);
    s_uop_imm = {19'($urandom), 5'(key_slot)};
    while (!s_uop_ready) @(negedge clk);
    last_accept_at = cyc;
    @(negedge clk);
    s_uop_valid = 0;
    n = 0;
    while (done_q.size() == done_before && n < 5000) begin
      @(negedge clk);
      n++;
    end
    check(n < 5000, $sformatf("op %0h completes", op));
    if (done_q.size() > done_before) begin
      done_rec_t d;
      d = done_q.pop_back();
      check(d.slot == slot, $sformatf("done slot %0d expected %0d", d.slot, slot));
      status = d.status;
      last_done_at = d.at;
    end else begin
      status = -1;
    end
  endtask

  // Check the beats a load wrote into a register
  task automatic check_load(int slot, int r, int nw, key_t expect_key, bit expect_key_bits,
                            string what);
    int beats;
    int finals;
    bit [2:0] seen;
    beats  = (nw + 3) / 4;
    finals = 0;
    seen   = 0;
    foreach (wr_log[i]) begin
      check(wr_log[i].slot == slot && wr_log[i].r == r, $sformatf(
            "%s writes slot %0d r%0d", what, wr_log[i].slot, wr_log[i].r));
      check(wr_log[i].beat < beats, $sformatf("%s writes beat %0d of %0d", what, wr_log[i].beat,
                                              beats));
      seen[wr_log[i].beat] = 1;
      if (wr_log[i].final_flag) begin
        finals++;
        check(i == wr_log.size() - 1 && wr_log[i].beat == beats - 1, $sformatf(
              "%s final on the last beat", what));
      end
    end
    check(finals == 1, $sformatf("%s one final flag, got %0d", what, finals));
    check(wr_log.size() == beats && seen == 3'((1 << beats) - 1), $sformatf(
          "%s writes %0d beats once each, got %0d", what, beats, wr_log.size()));
    for (int w = 0; w < 4 * beats; w++) begin
      bit [63:0] got;
      bit [63:0] want;
      got  = mem[slot][r][w/4][(w%4)*64+:64];
      want = (expect_key_bits && w < nw) ? expect_key[w*64+:64] : 64'd0;
      check(got == want, $sformatf("%s word %0d = %h expected %h", what, w, got, want));
    end
    wr_log.delete();
  endtask

  // Key a register of the operand memory
  task automatic put_register(int slot, int r, key_t k);
    for (int b = 0; b < 3; b++) mem[slot][r][b] = {$urandom, $urandom, $urandom, $urandom};
    for (int w = 0; w < 9; w++) mem[slot][r][w/4][(w%4)*64+:64] = k[w*64+:64];
  endtask

  // Reference key store
  key_t ref_key[KEY_SLOTS];
  int ref_words[KEY_SLOTS];
  bit ref_valid[KEY_SLOTS];

  task automatic check_valid_bits(string what);
    bit [31:0] want;
    for (int s = 0; s < KEY_SLOTS; s++) want[s] = ref_valid[s];
    check(key_valid == want, $sformatf("%s: KEY_VALID %h expected %h", what, key_valid, want));
  endtask

  // Load a slot into a register and compare with the reference
  task automatic expect_load(int key_slot, int nw, string what);
    int st;
    int slot;
    int r;
    int want;
    slot = $urandom % SLOTS;
    r = $urandom % 32;
    wr_log.delete();
    run_uop(KLD, slot, nw, r, 0, key_slot, st);
    if (!ref_valid[key_slot]) want = ST_KEY_EMPTY;
    else if (ref_words[key_slot] > nw && masked(ref_key[key_slot], nw) != ref_key[key_slot])
      want = ST_KEY_INVALID;
    else want = ST_OK;
    check(st == want, $sformatf("%s: KLD slot %0d nw %0d status %0d expected %0d", what, key_slot,
                                nw, st, want));
    check_load(slot, r, nw, ref_key[key_slot], want == ST_OK, what);
  endtask

  task automatic expect_status(bit err, int reason, int count, int slot, string what);
    check(key_msg_err == err && key_err_reason == 3'(reason) && key_err_count == 8'(count) &&
              key_err_slot == 8'(slot), $sformatf(
          "%s: KEY_STATUS err %0d reason %0d count %0d slot %0d expected %0d %0d %0d %0d",
          what,
          key_msg_err,
          key_err_reason,
          key_err_count,
          key_err_slot,
          err,
          reason,
          count,
          slot
          ));
  endtask

  // Read a key RAM row from the wrapper's model or from the macro models
  function automatic logic [255:0] ram_row(int row);
`ifdef ISK_ASAP7_MACROS
    if (row < 64) return dut.u_ram.g_128x256.u_macro_lo.u_ram.mem_reg[row];
    return dut.u_ram.g_128x256.u_macro_hi.u_ram.mem_reg[row-64];
`else
    return dut.u_ram.mem_reg[row];
`endif
  endfunction

  // Count walker cycles from a start to BUSY low
  task automatic measure_walk(string what);
    int n;
    n = 0;
    while (key_busy && n < 1000) begin
      check(!s_key_ready, $sformatf("%s: s_key not ready while the walker runs", what));
      check(!s_uop_ready, $sformatf("%s: no micro-op while the walker runs", what));
      @(negedge clk);
      n++;
    end
    $display("  %s: walker ran %0d cycles", what, n);
    check(n > 0 && n <= WALK_LIMIT, $sformatf("%s: walker within %0d cycles", what, WALK_LIMIT));
    for (int row = 0; row < 128; row++) begin
      if (row % 4 != 3) begin
        check(ram_row(row) == '0, $sformatf("%s: key RAM row %0d erased", what, row));
      end
    end
  endtask

  function automatic void forget_all();
    for (int s = 0; s < KEY_SLOTS; s++) ref_valid[s] = 0;
  endfunction

  // Offer one key word, hold it until taken and report the cycle of the transfer
  task automatic offer_word(bit [63:0] data, bit last, output int at);
    s_key_valid = 1;
    s_key_data = data;
    s_key_last = last;
    while (!s_key_ready) @(negedge clk);
    at = cyc;
    @(negedge clk);
    s_key_valid = 0;
    s_key_data  = 0;
    s_key_last  = 0;
  endtask

  function automatic string from_pulse(int offset);
    return offset < 0 ? $sformatf("z-%0d", -offset) : $sformatf("z+%0d", offset);
  endfunction

  task automatic wait_cycle(int target);
    while (cyc < target) @(negedge clk);
  endtask

  // Race one message against a zeroize pulse. The header, or with late_last the last of three key
  // words, is offered the given number of cycles after the pulse (before it when negative).
  task automatic zeroize_race(int offset, bit late_last);
    localparam int LEAD = 12;
    localparam int SLOT = 16;
    localparam int NEXT_SLOT = 17;
    int start;
    int zeroize_at;
    int header_at;
    int last_at;
    int at;
    int words;
    bit ready_low;
    bit kept;
    string what;
    key_t old_key;
    key_t new_key;
    key_t next_key;

    // Load the slot with an old key and clear KEY_STATUS
    wait_idle();
    old_key = random_key(2);
    send_key(SLOT, 2, old_key);
    settle();
    ref_key[SLOT] = old_key;
    ref_words[SLOT] = 2;
    ref_valid[SLOT] = 1;
    check_valid_bits("old key loaded");
    pulse_clear();

    words = late_last ? 3 : 2;
    new_key = random_key(words);
    what = $sformatf("%s offered at %s", late_last ? string'("last word") : string'("header"),
                     from_pulse(offset));
    @(negedge clk);
    start = cyc;
    fork
      // Pulse zeroize, then watch s_key_ready until the walker ends
      begin
        wait_cycle(start + LEAD);
        zeroize = 1;
        zeroize_at = cyc;
        @(negedge clk);
        zeroize = 0;
        check(key_busy, $sformatf("%s: walker pending in the cycle after the pulse", what));
        ready_low = 1;
        while (key_busy) begin
          if (s_key_ready) ready_low = 0;
          @(negedge clk);
        end
      end

      // Send the message on its schedule
      begin
        if (late_last) begin
          offer_word(header(SLOT, words), 0, header_at);
          offer_word(new_key[63:0], 0, at);
          offer_word(new_key[127:64], 0, at);
          wait_cycle(start + LEAD + offset);
          offer_word(new_key[191:128], 1, last_at);
        end else begin
          wait_cycle(start + LEAD + offset);
          offer_word(header(SLOT, words), 0, header_at);
          offer_word(new_key[63:0], 0, at);
          offer_word(new_key[127:64], 1, last_at);
        end
      end
    join
    wait_idle();
    settle();
    forget_all();

    // Keep a message written wholly after the pulse, erase or discard every other
    kept = header_at > zeroize_at;
    if (kept) begin
      ref_key[SLOT] = new_key;
      ref_words[SLOT] = words;
      ref_valid[SLOT] = 1;
    end
    $display("  %s: header taken at %s, last at %s, valid %0d (expect %0d), MSG_ERR %0d", what,
             from_pulse(header_at - zeroize_at), from_pulse(last_at - zeroize_at), key_valid[SLOT],
             kept, key_msg_err);
    check(ready_low, $sformatf("%s: s_key ready before the walker ended", what));
    check_valid_bits(what);
    expect_status(0, 0, 0, 0, what);
    expect_load(SLOT, 9, what);

    // Check that the receiver takes the next message whole
    next_key = random_key(1);
    send_key(NEXT_SLOT, 1, next_key);
    settle();
    ref_key[NEXT_SLOT] = next_key;
    ref_words[NEXT_SLOT] = 1;
    ref_valid[NEXT_SLOT] = 1;
    check_valid_bits($sformatf("%s: next message", what));
    expect_status(0, 0, 0, 0, $sformatf("%s: next message", what));
    expect_load(NEXT_SLOT, 1, $sformatf("%s: next message", what));
  endtask

  // Race a zeroize against a commit that waits for a SCRUB to end. The offset counts from the cycle
  // in which the SCRUB is taken.
  task automatic zeroize_waiting_commit(int offset);
    localparam int SLOT = 18;
    int status;
    string what;
    key_t new_key;

    wait_idle();
    new_key = random_key(2);
    what = $sformatf("zeroize %0d cycles after a SCRUB with a waiting commit", offset);
    last_accept_at = -1;
    fork
      run_uop(SCRUB, 1, 3, 0, 0, 0, status);
      begin
        wait (last_accept_at >= 0);
        send_key(SLOT, 2, new_key);
        check(!s_key_ready && key_valid[SLOT] == 0, $sformatf("%s: commit waits", what));
        wait_cycle(last_accept_at + offset);
        zeroize = 1;
        @(negedge clk);
        zeroize = 0;
      end
    join
    wait_idle();
    settle();
    forget_all();
    $display("  %s: SCRUB done at +%0d, valid %0d (expect 0)", what, last_done_at - last_accept_at,
             key_valid[SLOT]);
    check(status == ST_OK, $sformatf("%s: SCRUB status %0d", what, status));
    check_valid_bits(what);
    expect_status(0, 0, 0, 0, what);
    expect_load(SLOT, 9, what);
  endtask

  int st;
  int errors_seen;
  key_t k;
  key_t k2;

  initial begin
    for (int s = 0; s < KEY_SLOTS; s++) begin
      ref_valid[s] = 0;
      ref_key[s]   = '0;
      ref_words[s] = 0;
    end

    $display("key: reset and walker");
    repeat (3) begin
      @(negedge clk);
      check(!s_key_ready, "s_key not ready in reset");
    end
    rst_n = 1;
    @(negedge clk);
    check(key_busy, "walker runs from the first cycle after reset");
    measure_walk("reset");
    check(s_key_ready, "s_key ready after the walker");
    check_valid_bits("after reset");

    $display("key: load every slot");
    for (int s = 0; s < KEY_SLOTS; s++) begin
      int words;
      words = 1 + ($urandom % 9);
      k = random_key(words);
      send_key(s, words, k, s % 2);
      ref_key[s]   = k;
      ref_words[s] = words;
      ref_valid[s] = 1;
    end
    settle();
    check_valid_bits("all slots loaded");
    for (int s = 0; s < KEY_SLOTS; s++) expect_load(s, 9, $sformatf("slot %0d", s));
    expect_status(0, 0, 0, 0, "no dropped message");

    $display("key: load widths against nw");
    for (int s = 0; s < KEY_SLOTS; s += 3) begin
      for (int nw = 1; nw <= 9; nw += 2) expect_load(s, nw, $sformatf("slot %0d nw %0d", s, nw));
    end

    $display("key: malformed messages");
    errors_seen = 0;
    // SLOT above 31, then the words up to s_key_last are consumed
    send_word(header(40, 2), 0);
    send_word(64'h1111, 0);
    send_word(64'h2222, 1);
    errors_seen++;
    expect_status(1, 1, errors_seen, 40, "slot above 31");
    // WORDS 0 and WORDS above 9
    send_word(header(3, 0), 0);
    send_word(64'h3333, 1);
    errors_seen++;
    expect_status(1, 2, errors_seen, 3, "WORDS 0");
    send_word(header(4, 10), 0);
    for (int w = 0; w < 10; w++) send_word(64'h4444 + w, w == 9);
    errors_seen++;
    expect_status(1, 2, errors_seen, 4, "WORDS 10");
    // A reserved header bit
    send_word(header(5, 2, 52'h1 << 40), 0);
    send_word(64'h5555, 0);
    send_word(64'h5556, 1);
    errors_seen++;
    expect_status(1, 3, errors_seen, 5, "reserved bit");
    // s_key_last with the header, and before the last key word
    send_word(header(6, 3), 1);
    errors_seen++;
    expect_status(1, 4, errors_seen, 6, "last with the header");
    send_word(header(7, 4), 0);
    send_word(64'h7777, 0);
    send_word(64'h7778, 1);
    errors_seen++;
    expect_status(1, 4, errors_seen, 7, "last before the last word");
    // s_key_last missing on the last key word, then consumed up to the next s_key_last
    send_word(header(8, 2), 0);
    send_word(64'h8888, 0);
    send_word(64'h8889, 0);
    send_word(header(8, 1), 0);
    send_word(64'h888A, 1);
    errors_seen++;
    expect_status(1, 5, errors_seen, 8, "missing last");
    settle();
    check_valid_bits("dropped messages keep the slots");
    for (int s = 3; s <= 8; s++) expect_load(s, 9, $sformatf("slot %0d kept", s));
    // A good message right after a dropped one is taken
    k = random_key(4);
    send_key(9, 4, k);
    ref_key[9] = k;
    ref_words[9] = 4;
    settle();
    expect_load(9, 4, "message after a dropped one");
    expect_status(1, 5, errors_seen, 8, "good message leaves the record");
    // Clear the record, then saturate the count
    pulse_clear();
    expect_status(0, 0, 0, 0, "cleared");
    for (int i = 0; i < 260; i++) send_word(header(i % 32, 1), 1);
    expect_status(1, 4, 255, 259 % 32, "count saturates");
    pulse_clear();
    expect_status(0, 0, 0, 0, "cleared again");

    $display("key: zeroize in mid-message");
    send_word(header(10, 5), 0);
    send_word(64'hAAAA, 0);
    send_word(64'hAAAB, 0);
    pulse_zeroize();
    forget_all();
    check_valid_bits("zeroize clears every valid bit");
    measure_walk("zeroize");
    send_word(64'hAAAC, 0);
    send_word(64'hAAAD, 1);
    expect_status(0, 0, 0, 0, "discarded without a record");
    settle();
    check_valid_bits("discarded message stores nothing");
    expect_load(10, 9, "zeroized slot is empty");
    k = random_key(5);
    send_key(10, 5, k);
    ref_key[10] = k;
    ref_words[10] = 5;
    ref_valid[10] = 1;
    settle();
    expect_load(10, 9, "message after the walker");
    // Zeroize in the same cycle as the last word
    send_word(header(11, 1), 0);
    @(negedge clk);
    s_key_valid = 1;
    s_key_data = 64'hBBBB;
    s_key_last = 1;
    zeroize = 1;
    check(s_key_ready, "last word offered with the zeroize");
    @(negedge clk);
    s_key_valid = 0;
    s_key_last = 0;
    zeroize = 0;
    forget_all();
    measure_walk("zeroize with the last word");
    settle();
    check_valid_bits("last word with a zeroize is discarded");
    expect_status(0, 0, 0, 0, "no record for a zeroized message");

    $display("key: KST during the walker");
    k = random_key(6);
    put_register(2, 7, k);
    pulse_zeroize();
    forget_all();
    fork
      run_uop(KST, 2, 6, 0, 7, 12, st);
      begin
        repeat (5) @(negedge clk);
        check(key_busy && !s_uop_ready, "KST waits for the walker");
      end
    join
    check(st == ST_OK, $sformatf("KST after the walker status %0d", st));
    check(!key_busy, "walker done before KST completes");
    ref_key[12] = masked(k, 6);
    ref_words[12] = 6;
    ref_valid[12] = 1;
    check_valid_bits("KST sets the valid bit");
    expect_load(12, 6, "key stored by KST");
    // A KST with garbage above nw stores nw words only
    k = random_key(9);
    put_register(3, 9, k);
    run_uop(KST, 3, 5, 0, 9, 13, st);
    check(st == ST_OK, "KST nw 5");
    ref_key[13] = masked(k, 5);
    ref_words[13] = 5;
    ref_valid[13] = 1;
    expect_load(13, 9, "KST stores nw words");
    // A zeroize while a KST reads its source gives KEY_EMPTY
    k = random_key(9);
    put_register(4, 11, k);
    ready_pct = 0;
    fork
      run_uop(KST, 4, 9, 0, 11, 14, st);
      begin
        repeat (4) @(negedge clk);
        zeroize = 1;
        @(negedge clk);
        zeroize = 0;
        ready_pct = 50;
      end
    join
    ready_pct = 100;
    check(st == ST_KEY_EMPTY, $sformatf("KST cut by a zeroize status %0d", st));
    forget_all();
    wait_idle();
    check_valid_bits("a cut KST leaves the slot empty");
    check(rd_finals > 0, "KST reads with a final flag");

    // Sweep the zeroize over every step of a KST
    for (int delay = 0; delay < 16; delay++) begin
      int zeroize_at;
      k = random_key(7);
      put_register(6, 12, k);
      fork
        run_uop(KST, 6, 7, 0, 12, 15, st);
        begin
          repeat (delay) @(negedge clk);
          zeroize = 1;
          zeroize_at = cyc;
          @(negedge clk);
          zeroize = 0;
        end
      join
      wait_idle();
      forget_all();

      // A KST taken after the command stores its key; one taken before it stores nothing
      if (zeroize_at < last_accept_at) begin
        check(st == ST_OK, $sformatf("KST taken after a zeroize: status %0d", st));
        ref_key[15] = masked(k, 7);
        ref_words[15] = 7;
        ref_valid[15] = 1;
      end else begin
        check(st == ST_KEY_EMPTY || (st == ST_OK && last_done_at <= zeroize_at), $sformatf(
              "KST with a zeroize %0d cycles in: status %0d, done at %0d, zeroize at %0d",
              delay, st, last_done_at, zeroize_at));
      end
      check_valid_bits($sformatf("zeroize %0d cycles into a KST", delay));
      if (ref_valid[15]) expect_load(15, 7, "KST taken after a zeroize");
      pulse_zeroize();
      forget_all();
      wait_idle();
    end

    $display("key: message header against a zeroize");
    for (int offset = -8; offset <= 4; offset++) zeroize_race(offset, 0);

    $display("key: last message word against a zeroize");
    for (int offset = -6; offset <= 4; offset++) zeroize_race(offset, 1);

    $display("key: waiting commit against a zeroize");
    for (int offset = 92; offset <= 100; offset++) zeroize_waiting_commit(offset);

    $display("key: KLD of an empty slot and of a wide key");
    expect_load(20, 9, "empty slot");
    k = random_key(9);
    send_key(21, 9, k);
    ref_key[21] = k;
    ref_words[21] = 9;
    ref_valid[21] = 1;
    settle();
    for (int nw = 1; nw < 9; nw++) expect_load(21, nw, $sformatf("wide key nw %0d", nw));
    expect_load(21, 9, "wide key nw 9");
    k = random_key(3);
    k[5*64+:64] = 64'h1;
    send_key(22, 9, k);
    ref_key[22] = k;
    ref_words[22] = 9;
    ref_valid[22] = 1;
    settle();
    expect_load(22, 4, "word 5 set, nw 4");
    expect_load(22, 6, "word 5 set, nw 6");

    $display("key: SCRUB");
    for (int s = 0; s < SLOTS; s++)
    for (int r = 0; r < 32; r++) put_register(s, r, random_key(9));
    ready_pct = 60;
    wr_log.delete();
    run_uop(SCRUB, 5, 3, 0, 0, 0, st);
    check(st == ST_OK, "SCRUB status");
    check(wr_log.size() == 96, $sformatf("SCRUB writes 96 beats, got %0d", wr_log.size()));
    foreach (wr_log[i]) begin
      check(wr_log[i].slot == 5, "SCRUB writes its slot");
      check(wr_log[i].final_flag == (wr_log[i].beat == 2), "SCRUB final on beat 2");
    end
    for (int r = 0; r < 32; r++)
    for (int b = 0; b < 3; b++) check(mem[5][r][b] == 0, $sformatf("SCRUB zeroes r%0d beat %0d", r, b));
    check(mem[4][0][0] != 0 && mem[6][31][2] != 0, "SCRUB leaves other slots");
    wr_log.delete();
    ready_pct = 100;

    $display("key: backpressure on the operand memory");
    ready_pct = 25;
    for (int i = 0; i < 40; i++) begin
      int s;
      int nw;
      s = $urandom % KEY_SLOTS;
      nw = 1 + $urandom % 9;
      if ($urandom % 2) begin
        k = random_key(nw);
        put_register(i % SLOTS, 3, k);
        run_uop(KST, i % SLOTS, nw, 0, 3, s, st);
        check(st == ST_OK, "KST under backpressure");
        ref_key[s] = masked(k, nw);
        ref_words[s] = nw;
        ref_valid[s] = 1;
      end else begin
        expect_load(s, nw, "KLD under backpressure");
      end
    end
    ready_pct = 100;
    check_valid_bits("after backpressure");

    $display("key: reset in mid-message");
    send_word(header(25, 4), 0);
    send_word(64'hCCCC, 0);
    @(negedge clk);
    rst_n = 0;
    repeat (3) @(negedge clk);
    check(!s_key_ready, "s_key not ready in reset");
    s_key_valid = 1;
    s_key_data = header(26, 2);
    s_key_last = 0;
    rst_n = 1;
    forget_all();
    begin
      int n;
      n = 0;
      @(negedge clk);
      check(key_busy && !s_key_ready, "first cycle after reset refuses the word");
      while (!s_key_ready && n < 1000) begin
        @(negedge clk);
        n++;
      end
      $display("  reset: word taken %0d cycles after reset", n + 1);
      check(!key_busy, "word taken only after the walker");
      check(n + 1 <= WALK_LIMIT, "walker after reset within its limit");
    end
    @(negedge clk);
    s_key_valid = 0;
    k = random_key(2);
    send_word(k[63:0], 0);
    send_word(k[127:64], 1);
    ref_key[26] = k;
    ref_words[26] = 2;
    ref_valid[26] = 1;
    settle();
    check_valid_bits("only the message after reset is stored");
    expect_status(0, 0, 0, 0, "reset clears KEY_STATUS");
    expect_load(26, 3, "message after reset");
    expect_load(25, 9, "message cut by reset");

    $display("key: %0d passed, %0d failed", passed, failed);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_key failed");
    $finish;
  end

  initial begin
    #5000000;
    $display("key: watchdog expired");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "timeout");
  end

endmodule
