// DMA descriptor fetch
`include "isk_defs.vh"

module isk_dma_fetch (
    input wire clk,
    input wire rst_n,

    // fetch requests from isk_ring
    input  wire                       s_fetch_valid,
    output wire                       s_fetch_ready,
    input  wire [    `ISK_SLOT_W-1:0] s_fetch_slot,
    input  wire [`ISK_AXI_ADDR_W-1:0] s_fetch_addr,

    // read side running
    input wire s_open,

    // burst request into the read arbiter
    output wire                       m_req_valid,
    input  wire                       s_req_grant,
    output wire [                1:0] m_req_id,
    output wire [`ISK_AXI_ADDR_W-5:0] m_req_addr,

    // read beats of the fetch ids
    input  wire                       s_beat_valid,
    input  wire [                1:0] s_beat_id,
    input  wire [`ISK_AXI_DATA_W-1:0] s_beat_data,
    input  wire                       s_beat_err,
    output wire [    `ISK_SLOT_W-1:0] m_beat_slot,
    output wire [`ISK_AXI_ADDR_W-5:0] m_beat_addr,

    // descriptor beats and fetch completion
    output wire                       m_desc_wr_valid,
    output wire [    `ISK_SLOT_W-1:0] m_desc_wr_slot,
    output wire [                1:0] m_desc_wr_beat,
    output wire [`ISK_AXI_DATA_W-1:0] m_desc_wr_data,
    output wire                       m_desc_done_valid,
    output wire [    `ISK_SLOT_W-1:0] m_desc_done_slot,
    output wire                       m_desc_done_error
);

  localparam integer FETCHES = 4;
  localparam integer ADDR_HI_W = `ISK_AXI_ADDR_W - 4;

  integer i;

  // descriptor fetches
  reg [FETCHES-1:0] fetch_busy_reg;
  reg [`ISK_SLOT_W-1:0] fetch_slot_reg[0:FETCHES-1];
  reg [1:0] fetch_beat_reg[0:FETCHES-1];
  reg fetch_err_reg[0:FETCHES-1];
  reg [ADDR_HI_W-1:0] fetch_addr_reg[0:FETCHES-1];
  reg fetch_pend_reg;
  reg [1:0] fetch_pend_id_reg;
  reg [ADDR_HI_W-1:0] fetch_pend_addr_reg;

  // descriptor outputs
  reg desc_wr_valid_reg;
  reg [`ISK_SLOT_W-1:0] desc_wr_slot_reg;
  reg [1:0] desc_wr_beat_reg;
  reg [`ISK_AXI_DATA_W-1:0] desc_wr_data_reg;
  reg desc_done_valid_reg;
  reg [`ISK_SLOT_W-1:0] desc_done_slot_reg;
  reg desc_done_error_reg;

  // pick a fetch id
  reg [1:0] free_fetch;
  always @(*) begin
    free_fetch = 2'd0;
    for (i = FETCHES - 1; i >= 0; i = i - 1) begin
      if (!fetch_busy_reg[i]) free_fetch = i[1:0];
    end
  end

  wire fetch_accept = s_fetch_valid && s_fetch_ready;
  assign s_fetch_ready = s_open && !fetch_pend_reg && !(&fetch_busy_reg);

  assign m_req_valid = fetch_pend_reg;
  assign m_req_id = fetch_pend_id_reg;
  assign m_req_addr = fetch_pend_addr_reg;
  assign m_beat_slot = fetch_slot_reg[s_beat_id];
  assign m_beat_addr = fetch_addr_reg[s_beat_id];

  // forward descriptor beats
  always @(posedge clk) begin
    if (!rst_n) begin
      desc_wr_valid_reg <= 1'b0;
      desc_wr_slot_reg <= 0;
      desc_wr_beat_reg <= 0;
      desc_done_valid_reg <= 1'b0;
      desc_done_slot_reg <= 0;
      desc_done_error_reg <= 1'b0;
    end else begin
      desc_wr_valid_reg <= s_beat_valid;
      desc_wr_slot_reg <= fetch_slot_reg[s_beat_id];
      desc_wr_beat_reg <= fetch_beat_reg[s_beat_id];
      desc_done_valid_reg <= s_beat_valid && (fetch_beat_reg[s_beat_id] == 2'd3);
      desc_done_slot_reg <= fetch_slot_reg[s_beat_id];
      desc_done_error_reg <= fetch_err_reg[s_beat_id] || s_beat_err;
    end
  end

  always @(posedge clk) begin
    desc_wr_data_reg <= s_beat_data;
  end

  assign m_desc_wr_valid = desc_wr_valid_reg;
  assign m_desc_wr_slot  = desc_wr_slot_reg;
  assign m_desc_wr_beat  = desc_wr_beat_reg;
  assign m_desc_wr_data  = desc_wr_data_reg;

  // delay the fetch completion one cycle behind its last beat
  reg desc_done_out_reg;
  reg [`ISK_SLOT_W-1:0] desc_done_out_slot_reg;
  reg desc_done_out_error_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      desc_done_out_reg <= 1'b0;
      desc_done_out_slot_reg <= 0;
      desc_done_out_error_reg <= 1'b0;
    end else begin
      desc_done_out_reg <= desc_done_valid_reg;
      desc_done_out_slot_reg <= desc_done_slot_reg;
      desc_done_out_error_reg <= desc_done_error_reg;
    end
  end

  assign m_desc_done_valid = desc_done_out_reg;
  assign m_desc_done_slot  = desc_done_out_slot_reg;
  assign m_desc_done_error = desc_done_out_error_reg;

  // track descriptor fetches
  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_busy_reg <= 0;
      fetch_pend_reg <= 1'b0;
      fetch_pend_id_reg <= 0;
      fetch_pend_addr_reg <= 0;
      for (i = 0; i < FETCHES; i = i + 1) begin
        fetch_slot_reg[i] <= 0;
        fetch_beat_reg[i] <= 0;
        fetch_err_reg[i]  <= 1'b0;
      end
    end else begin
      if (s_req_grant) fetch_pend_reg <= 1'b0;
      if (s_beat_valid) begin
        fetch_beat_reg[s_beat_id] <= fetch_beat_reg[s_beat_id] + 1'b1;
        fetch_err_reg[s_beat_id]  <= fetch_err_reg[s_beat_id] || s_beat_err;
        if (fetch_beat_reg[s_beat_id] == 2'd3) fetch_busy_reg[s_beat_id] <= 1'b0;
      end
      if (fetch_accept) begin
        fetch_pend_reg <= 1'b1;
        fetch_pend_id_reg <= free_fetch;
        fetch_pend_addr_reg <= s_fetch_addr[`ISK_AXI_ADDR_W-1:4];
        fetch_busy_reg[free_fetch] <= 1'b1;
        fetch_slot_reg[free_fetch] <= s_fetch_slot;
        fetch_beat_reg[free_fetch] <= 2'd0;
        fetch_err_reg[free_fetch] <= 1'b0;
        fetch_addr_reg[free_fetch] <= s_fetch_addr[`ISK_AXI_ADDR_W-1:4];
      end
    end
  end

  // tie off bits that carry no information here
  wire unused_bits = &{1'b0, s_fetch_addr[3:0]};

endmodule
