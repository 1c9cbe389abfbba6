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
    input logic [`ISK_SLOT_W-1:0] aux_slot,
    input logic [`ISK_UOP_IMM_W-1:0] aux_imm,
    input logic [`ISK_REG_IDX_W-1:0] aux_dst,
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
      // Note the destinations of LOADs with ELEN, which bring a MODEXP exponent. The
      // scoreboard lets no other write reach such a register before the LOAD's own writes.
      wire dma_take = aux_valid[`ISK_AUX_DMA] && aux_ready[`ISK_AUX_DMA];
      wire elen_load = dma_take && aux_op == `ISK_UOP_LOAD && aux_imm[`ISK_LD_ELEN];
      wire other_load = dma_take && aux_op == `ISK_UOP_LOAD && !aux_imm[`ISK_LD_ELEN];
      wire [Regs-1:0] load_regs = aux_imm[`ISK_LD_LONG] ?
          (Regs'({`ISK_LONG_REGS{1'b1}}) << {aux_dst[`ISK_REG_IDX_W-1:3], 3'b000}) :
          (Regs'(1) << aux_dst);
      logic [Slots*Regs-1:0] exponent;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          exponent <= '0;
        end else begin
          for (int s = 0; s < Slots; s++) begin
            if (job_done_valid && job_done_slot == s) begin
              exponent[s*Regs+:Regs] <= '0;
            end else if (aux_slot == s && elen_load) begin
              exponent[s*Regs+:Regs] <= exponent[s*Regs+:Regs] | load_regs;
            end else if (aux_slot == s && other_load) begin
              exponent[s*Regs+:Regs] <= exponent[s*Regs+:Regs] & ~load_regs;
            end
          end
        end
      end

      // Mark registers written by a KLD or by a LOAD with ELEN; any other write clears the mark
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
                  <= ((p == `ISK_OPM_P_KEY_W) && (key_op == `ISK_UOP_KLD)) ||
                  ((p == `ISK_OPM_P_DMA_W) &&
                   exponent[opm_slot[p*`ISK_SLOT_W+:`ISK_SLOT_W]*Regs+opm_reg[p*`ISK_REG_IDX_W+:`ISK_REG_IDX_W]]);
            end
          end
        end
      end

      // Count the SCRUB beats of each slot whose job read a key or drew entropy
      logic [Slots-1:0] touched;
      logic [7:0] scrub_beats[Slots];
      wire aux_take = |(aux_valid & aux_ready);
      wire aux_secret = aux_op == `ISK_UOP_KLD || aux_op == `ISK_UOP_KST || aux_op == `ISK_UOP_RND ||
          (aux_op == `ISK_UOP_SCAL && aux_imm[3:0] == `ISK_SC_BLIND) ||
          (aux_op == `ISK_UOP_LOAD && aux_imm[`ISK_LD_ELEN]);
      wire [`ISK_SLOT_W-1:0] scrub_slot = opm_slot[`ISK_OPM_P_KEY_W*`ISK_SLOT_W+:`ISK_SLOT_W];
      wire scrub_write = opm_valid[`ISK_OPM_P_KEY_W] && opm_ready[`ISK_OPM_P_KEY_W] &&
          key_op == `ISK_UOP_SCRUB;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          touched <= '0;
          for (int s = 0; s < Slots; s++) scrub_beats[s] <= '0;
        end else begin
          for (int s = 0; s < Slots; s++) begin
            if (job_done_valid && job_done_slot == s) begin
              touched[s] <= 1'b0;
              scrub_beats[s] <= '0;
            end else begin
              if (aux_take && aux_secret && aux_slot == s) touched[s] <= 1'b1;
              if (scrub_write && scrub_slot == s) scrub_beats[s] <= scrub_beats[s] + 8'd1;
            end
          end
        end
      end

      // Complete a job that touched secrets only after a whole SCRUB of its slot
      a_done_after_full_scrub :
      assert property (@(posedge clk) disable iff (!rst_n)
          job_done_valid && touched[job_done_slot] |-> scrub_beats[job_done_slot] == 8'd96);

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
    .aux_slot      (aux_slot),
    .aux_imm       (aux_imm),
    .aux_dst       (aux_dst),
    .opm_valid     (opm_valid),
    .opm_ready     (opm_ready),
    .opm_slot      (opm_slot),
    .opm_reg       (opm_reg),
    .job_done_valid(job_done_valid),
    .job_done_slot (job_done_slot)
);
