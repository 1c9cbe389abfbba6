// Secret register checker
`include "isk_defs.vh"

module isk_secret_chk #(
    parameter integer FULL_BUILD = 0
) (
    input logic clk,
    input logic rst_n,
    input logic [`ISK_AUX_UNITS-1:0] aux_valid,
    input logic [`ISK_AUX_UNITS-1:0] aux_ready,
    input logic [`ISK_UOP_OP_W-1:0] aux_op,
    input logic [`ISK_OPM_PORTS-1:0] opm_valid,
    input logic [`ISK_OPM_PORTS-1:0] opm_ready,
    input logic [`ISK_OPM_PORTS*`ISK_SLOT_W-1:0] opm_slot,
    input logic [`ISK_OPM_PORTS*`ISK_REG_IDX_W-1:0] opm_reg,
    input logic job_done_valid,
    input logic [`ISK_SLOT_W-1:0] job_done_slot
);

  localparam int Regs = `ISK_NREGS;
  localparam int Slots = `ISK_SLOTS;

  generate
    if (FULL_BUILD != 0) begin : g_full
      // Mark registers written by a KLD; any other write clears the mark
      logic [Slots*Regs-1:0] secret;
      logic [`ISK_UOP_OP_W-1:0] key_op;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          secret <= '0;
          key_op <= `ISK_UOP_SCRUB;
        end else begin
          if (aux_valid[`ISK_AUX_KEY] && aux_ready[`ISK_AUX_KEY]) key_op <= aux_op;
          for (int p = 0; p < `ISK_OPM_WPORTS; p++) begin
            if (opm_valid[p] && opm_ready[p]) begin
              secret[opm_slot[p*`ISK_SLOT_W+:`ISK_SLOT_W]*Regs+opm_reg[p*`ISK_REG_IDX_W+:`ISK_REG_IDX_W]]
                  <= (p == `ISK_OPM_P_KEY_W) && (key_op == `ISK_UOP_KLD);
            end
          end
        end
      end

      // Read nothing secret for a STORE
      wire [`ISK_SLOT_W-1:0] store_slot = opm_slot[`ISK_OPM_P_DMA_R*`ISK_SLOT_W+:`ISK_SLOT_W];
      wire [`ISK_REG_IDX_W-1:0] store_reg =
          opm_reg[`ISK_OPM_P_DMA_R*`ISK_REG_IDX_W+:`ISK_REG_IDX_W];
      wire store_read = opm_valid[`ISK_OPM_P_DMA_R] && opm_ready[`ISK_OPM_P_DMA_R];

      a_store_reads_no_key :
      assert property (@(posedge clk) disable iff (!rst_n)
          store_read |-> !secret[store_slot*Regs+store_reg]);

      // Complete no job while a register of its slot still holds a key
      a_done_after_scrub :
      assert property (@(posedge clk) disable iff (!rst_n)
          job_done_valid |-> secret[job_done_slot*Regs+:Regs] == '0);
    end
  endgenerate

endmodule

bind isk_core isk_secret_chk #(
    .FULL_BUILD(FULL_BUILD)
) u_secret_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .aux_valid     (aux_valid),
    .aux_ready     (aux_ready),
    .aux_op        (aux_op),
    .opm_valid     (opm_valid),
    .opm_ready     (opm_ready),
    .opm_slot      (opm_slot),
    .opm_reg       (opm_reg),
    .job_done_valid(job_done_valid),
    .job_done_slot (job_done_slot)
);
