// Operand memory
`include "isk_defs.vh"

module isk_opm #(
    parameter integer PORTS  = `ISK_OPM_PORTS,
    parameter integer WPORTS = `ISK_OPM_WPORTS
) (
    input wire clk,
    input wire rst_n,

    // requester ports, 0..WPORTS-1 write, the rest read
    input  wire [PORTS-1:0]                  s_req_valid,
    output wire [PORTS-1:0]                  s_req_ready,
    input  wire [PORTS*`ISK_SLOT_W-1:0]      s_req_slot,
    input  wire [PORTS*`ISK_REG_IDX_W-1:0]   s_req_reg,
    input  wire [PORTS*`ISK_BEAT_IDX_W-1:0]  s_req_beat,
    input  wire [PORTS*`ISK_BEAT_W-1:0]      s_req_wdata,
    input  wire [PORTS-1:0]                  s_req_final,
    output wire [PORTS-1:0]                  s_rsp_valid,
    output wire [PORTS*`ISK_BEAT_W-1:0]      s_rsp_data,

    // scoreboard events, one per bank, for granted final beats
    output wire [`ISK_BANKS-1:0]                 m_ev_valid,
    output wire [`ISK_BANKS-1:0]                 m_ev_we,
    output wire [`ISK_BANKS*`ISK_SLOT_W-1:0]     m_ev_slot,
    output wire [`ISK_BANKS*`ISK_REG_IDX_W-1:0]  m_ev_reg,

    // bank activity
    output wire [`ISK_BANKS-1:0] bank_busy,
    output wire [`ISK_BANKS-1:0] bank_conflict
);

endmodule
