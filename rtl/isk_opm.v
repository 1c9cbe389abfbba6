// Operand memory
`include "isk_defs.vh"

module isk_opm #(
    parameter integer PORTS  = `ISK_OPM_PORTS,
    parameter integer WPORTS = `ISK_OPM_WPORTS
) (
    input wire clk,
    input wire rst_n,

    // requester ports, 0..WPORTS-1 write, the rest read
    input  wire [                PORTS-1:0] s_req_valid,
    output wire [                PORTS-1:0] s_req_ready,
    input  wire [    PORTS*`ISK_SLOT_W-1:0] s_req_slot,
    input  wire [ PORTS*`ISK_REG_IDX_W-1:0] s_req_reg,
    input  wire [PORTS*`ISK_BEAT_IDX_W-1:0] s_req_beat,
    input  wire [    PORTS*`ISK_BEAT_W-1:0] s_req_wdata,
    input  wire [                PORTS-1:0] s_req_final,
    output wire [                PORTS-1:0] s_rsp_valid,
    output wire [    PORTS*`ISK_BEAT_W-1:0] s_rsp_data,

    // scoreboard events, one per bank, for granted final beats
    output wire [               `ISK_BANKS-1:0] m_ev_valid,
    output wire [               `ISK_BANKS-1:0] m_ev_we,
    output wire [   `ISK_BANKS*`ISK_SLOT_W-1:0] m_ev_slot,
    output wire [`ISK_BANKS*`ISK_REG_IDX_W-1:0] m_ev_reg,

    // bank activity
    output wire [`ISK_BANKS-1:0] bank_busy,
    output wire [`ISK_BANKS-1:0] bank_conflict
);

  localparam integer RPORTS = PORTS - WPORTS;
  localparam integer BANKS = `ISK_BANKS;
  localparam integer SLOT_W = `ISK_SLOT_W;
  localparam integer REG_W = `ISK_REG_IDX_W;
  localparam integer BEAT_IDX_W = `ISK_BEAT_IDX_W;
  localparam integer BEAT_W = `ISK_BEAT_W;
  localparam integer WORD_W = `ISK_WORD_W;
  localparam integer PORT_IDX_W = 5;
  localparam integer MAIN_DEPTH = 256;
  localparam integer MAIN_ADDR_W = 8;
  localparam integer TOP_DEPTH = 128;
  localparam integer TOP_ADDR_W = 7;
  localparam [RPORTS-1:0] ALU_READS = ({{(RPORTS - 1) {1'b0}}, 1'b1} << (`ISK_OPM_P_ALU_RA - WPORTS)) |
      ({{(RPORTS - 1) {1'b0}}, 1'b1} << (`ISK_OPM_P_ALU_RB - WPORTS));

  wire [PORTS*BANKS-1:0] grant_flat;
  wire [BANKS*PORTS-1:0] req_flat;

  genvar b;
  genvar p;

  // Restart every round-robin order while no port requests, so that the grants of a job that runs
  // alone do not depend on the traffic of the jobs before it
  wire idle = ~|s_req_valid;

  // Read response registers
  reg [RPORTS-1:0] rsp_valid_reg;
  reg [RPORTS*BEAT_W-1:0] rsp_data_reg;

  // Per-bank pipeline state
  wire [BANKS-1:0] s2_read;
  wire [BANKS*PORT_IDX_W-1:0] s2_port;
  wire [BANKS*BEAT_W-1:0] s2_data;

  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      wire    [     WPORTS-1:0] wr_req;
      wire    [     RPORTS-1:0] rd_req;
      wire    [     WPORTS-1:0] wr_grant_raw;
      wire    [     WPORTS-1:0] wr_grant;
      wire    [     RPORTS-1:0] rd_pick;
      wire    [     RPORTS-1:0] rd_grant_raw;
      wire    [     RPORTS-1:0] rd_grant;
      wire    [      PORTS-1:0] grant;
      wire                      any_write;
      wire                      any_read;
      wire                      alu_read;
      wire                      alu_only;
      wire                      write_go;
      reg                       write_held_reg;
      reg                       read_held_reg;

      reg                       sel_we;
      reg     [     SLOT_W-1:0] sel_slot;
      reg     [      REG_W-1:0] sel_reg;
      reg     [ BEAT_IDX_W-1:0] sel_beat;
      reg     [     BEAT_W-1:0] sel_wdata;
      reg                       sel_final;
      reg     [ PORT_IDX_W-1:0] sel_port;
      integer                   i;

      reg                       s1_valid_reg;
      reg                       s1_we_reg;
      reg                       s1_top_reg;
      reg     [MAIN_ADDR_W-1:0] s1_addr_reg;
      reg     [     BEAT_W-1:0] s1_wdata_reg;
      reg     [ PORT_IDX_W-1:0] s1_port_reg;
      reg                       s2_read_reg;
      reg                       s2_top_reg;
      reg     [ PORT_IDX_W-1:0] s2_port_reg;

      wire    [     BEAT_W-1:0] main_rdata;
      wire    [     WORD_W-1:0] top_rdata;

      // Split the requests of this bank, register plus slot mod 4
      for (p = 0; p < PORTS; p = p + 1) begin : g_req
        wire [1:0] home_bank = s_req_reg[p*REG_W+:2] + s_req_slot[p*SLOT_W+:2];
        assign req_flat[b*PORTS+p] = s_req_valid[p] && (home_bank == b);
      end

      assign wr_req = req_flat[b*PORTS+:WPORTS];
      assign rd_req = req_flat[b*PORTS+WPORTS+:RPORTS];
      assign any_write = |wr_req;
      assign any_read = |rd_req;

      // Put ALU reads first, except after one has kept a write or another read waiting
      // A refused ALU read holds every ALU micro-op queued behind it. A write passed over for an
      // ALU read wins the next cycle, and another read passed over takes its round-robin turn.
      assign alu_read = |(rd_req & ALU_READS);
      assign alu_only = alu_read && !read_held_reg;
      assign write_go = any_write && (write_held_reg || !alu_read);
      assign rd_pick = alu_only ? (rd_req & ALU_READS) : rd_req;

      // Arbitrate writes before the other reads, round-robin within each group
      isk_opm_arb #(
          .N(WPORTS)
      ) u_wr_arb (
          .clk    (clk),
          .rst_n  (rst_n),
          .req    (wr_req),
          .advance(write_go),
          .restart(idle),
          .grant  (wr_grant_raw)
      );

      isk_opm_arb #(
          .N(RPORTS)
      ) u_rd_arb (
          .clk    (clk),
          .rst_n  (rst_n),
          .req    (rd_pick),
          .advance(any_read && !write_go),
          .restart(idle),
          .grant  (rd_grant_raw)
      );

      assign wr_grant = write_go ? wr_grant_raw : {WPORTS{1'b0}};
      assign rd_grant = write_go ? {RPORTS{1'b0}} : rd_grant_raw;
      assign grant = {rd_grant, wr_grant};
      assign grant_flat[b*PORTS+:PORTS] = grant;

      // Select the granted request
      always @(*) begin
        sel_we    = write_go;
        sel_slot  = {SLOT_W{1'b0}};
        sel_reg   = {REG_W{1'b0}};
        sel_beat  = {BEAT_IDX_W{1'b0}};
        sel_wdata = {BEAT_W{1'b0}};
        sel_final = 1'b0;
        sel_port  = {PORT_IDX_W{1'b0}};
        for (i = 0; i < PORTS; i = i + 1) begin
          if (grant[i]) begin
            sel_slot  = sel_slot | s_req_slot[i*SLOT_W+:SLOT_W];
            sel_reg   = sel_reg | s_req_reg[i*REG_W+:REG_W];
            sel_beat  = sel_beat | s_req_beat[i*BEAT_IDX_W+:BEAT_IDX_W];
            sel_final = sel_final | s_req_final[i];
          end
        end
        for (i = 0; i < WPORTS; i = i + 1) begin
          if (wr_grant[i]) begin
            sel_wdata = sel_wdata | s_req_wdata[i*BEAT_W+:BEAT_W];
          end
        end
        for (i = 0; i < RPORTS; i = i + 1) begin
          if (rd_grant[i]) begin
            sel_port = sel_port | i[PORT_IDX_W-1:0];
          end
        end
      end

      // Register the request
      always @(posedge clk) begin
        if (!rst_n) begin
          s1_valid_reg <= 1'b0;
          s2_read_reg <= 1'b0;
          write_held_reg <= 1'b0;
          read_held_reg <= 1'b0;
        end else begin
          s1_valid_reg <= any_write || any_read;
          s2_read_reg <= s1_valid_reg && !s1_we_reg;
          write_held_reg <= any_write && !write_go;
          read_held_reg <= alu_only && !write_go && |(rd_req & ~ALU_READS);
        end
      end

      always @(posedge clk) begin
        s1_we_reg    <= sel_we;
        s1_top_reg   <= sel_beat[1];
        s1_addr_reg  <= {sel_slot, sel_reg[REG_W-1:2], sel_beat[0]};
        s1_wdata_reg <= sel_wdata;
        s1_port_reg  <= sel_port;
        s2_top_reg   <= s1_top_reg;
        s2_port_reg  <= s1_port_reg;
      end

      // Words 0..7 and word 8
      isk_ram_sp #(
          .DEPTH (MAIN_DEPTH),
          .WIDTH (BEAT_W),
          .ADDR_W(MAIN_ADDR_W)
      ) u_main (
          .clk  (clk),
          .en   (s1_valid_reg && !s1_top_reg),
          .we   (s1_we_reg),
          .addr (s1_addr_reg),
          .wdata(s1_wdata_reg),
          .rdata(main_rdata)
      );

      isk_ram_sp #(
          .DEPTH (TOP_DEPTH),
          .WIDTH (WORD_W),
          .ADDR_W(TOP_ADDR_W)
      ) u_top (
          .clk  (clk),
          .en   (s1_valid_reg && s1_top_reg),
          .we   (s1_we_reg),
          .addr (s1_addr_reg[MAIN_ADDR_W-1:1]),
          .wdata(s1_wdata_reg[WORD_W-1:0]),
          .rdata(top_rdata)
      );

      assign s2_read[b] = s2_read_reg;
      assign s2_port[b*PORT_IDX_W+:PORT_IDX_W] = s2_port_reg;
      assign s2_data[b*BEAT_W+:BEAT_W] = s2_top_reg ? {{(BEAT_W - WORD_W) {1'b0}}, top_rdata} :
          main_rdata;

      // Report the grant
      assign m_ev_valid[b] = (any_write || any_read) && sel_final;
      assign m_ev_we[b] = sel_we;
      assign m_ev_slot[b*SLOT_W+:SLOT_W] = sel_slot;
      assign m_ev_reg[b*REG_W+:REG_W] = sel_reg;
      assign bank_busy[b] = any_write || any_read;
      assign bank_conflict[b] = |(req_flat[b*PORTS+:PORTS] & ~grant);
    end
  endgenerate

  // Combine the bank grants per port
  generate
    for (p = 0; p < PORTS; p = p + 1) begin : g_ready
      wire [BANKS-1:0] port_grant;
      for (b = 0; b < BANKS; b = b + 1) begin : g_bank_bit
        assign port_grant[b] = grant_flat[b*PORTS+p];
      end
      assign s_req_ready[p] = |port_grant;
    end
  endgenerate

  // Return read data
  generate
    for (p = 0; p < RPORTS; p = p + 1) begin : g_rsp
      reg                  hit;
      reg     [BEAT_W-1:0] data;
      integer              k;

      always @(*) begin
        hit  = 1'b0;
        data = {BEAT_W{1'b0}};
        for (k = 0; k < BANKS; k = k + 1) begin
          if (s2_read[k] && (s2_port[k*PORT_IDX_W+:PORT_IDX_W] == p)) begin
            hit  = 1'b1;
            data = data | s2_data[k*BEAT_W+:BEAT_W];
          end
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          rsp_valid_reg[p] <= 1'b0;
        end else begin
          rsp_valid_reg[p] <= hit;
        end
      end

      always @(posedge clk) begin
        if (hit) begin
          rsp_data_reg[p*BEAT_W+:BEAT_W] <= data;
        end
      end
    end
  endgenerate

  assign s_rsp_valid = {rsp_valid_reg, {WPORTS{1'b0}}};
  assign s_rsp_data  = {rsp_data_reg, {(WPORTS * BEAT_W) {1'b0}}};

endmodule
