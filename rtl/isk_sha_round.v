// SHA-512 compression rounds
module isk_sha_round (
    input wire clk,
    input wire rst_n,
    input wire clear,
    input wire init,

    // message block, schedule word 0 in bits 63:0
    input  wire          s_block_valid,
    output wire          s_block_ready,
    input  wire [1023:0] s_block_data,

    output wire         idle,
    output wire [511:0] digest
);

  localparam integer WORD_W = 64;
  localparam integer WORDS = 16;
  localparam [6:0] LAST_ROUND = 7'd79;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_ROUND = 2'd1;
  localparam [1:0] ST_ADD = 2'd2;

  localparam [WORD_W-1:0] IV0 = 64'h6a09e667_f3bcc908;
  localparam [WORD_W-1:0] IV1 = 64'hbb67ae85_84caa73b;
  localparam [WORD_W-1:0] IV2 = 64'h3c6ef372_fe94f82b;
  localparam [WORD_W-1:0] IV3 = 64'ha54ff53a_5f1d36f1;
  localparam [WORD_W-1:0] IV4 = 64'h510e527f_ade682d1;
  localparam [WORD_W-1:0] IV5 = 64'h9b05688c_2b3e6c1f;
  localparam [WORD_W-1:0] IV6 = 64'h1f83d9ab_fb41bd6b;
  localparam [WORD_W-1:0] IV7 = 64'h5be0cd19_137e2179;

  // Round constant of round t
  function [WORD_W-1:0] round_constant;
    input [6:0] t;
    begin
      case (t)
        7'd0: round_constant = 64'h428a2f98_d728ae22;
        7'd1: round_constant = 64'h71374491_23ef65cd;
        7'd2: round_constant = 64'hb5c0fbcf_ec4d3b2f;
        7'd3: round_constant = 64'he9b5dba5_8189dbbc;
        7'd4: round_constant = 64'h3956c25b_f348b538;
        7'd5: round_constant = 64'h59f111f1_b605d019;
        7'd6: round_constant = 64'h923f82a4_af194f9b;
        7'd7: round_constant = 64'hab1c5ed5_da6d8118;
        7'd8: round_constant = 64'hd807aa98_a3030242;
        7'd9: round_constant = 64'h12835b01_45706fbe;
        7'd10: round_constant = 64'h243185be_4ee4b28c;
        7'd11: round_constant = 64'h550c7dc3_d5ffb4e2;
        7'd12: round_constant = 64'h72be5d74_f27b896f;
        7'd13: round_constant = 64'h80deb1fe_3b1696b1;
        7'd14: round_constant = 64'h9bdc06a7_25c71235;
        7'd15: round_constant = 64'hc19bf174_cf692694;
        7'd16: round_constant = 64'he49b69c1_9ef14ad2;
        7'd17: round_constant = 64'hefbe4786_384f25e3;
        7'd18: round_constant = 64'h0fc19dc6_8b8cd5b5;
        7'd19: round_constant = 64'h240ca1cc_77ac9c65;
        7'd20: round_constant = 64'h2de92c6f_592b0275;
        7'd21: round_constant = 64'h4a7484aa_6ea6e483;
        7'd22: round_constant = 64'h5cb0a9dc_bd41fbd4;
        7'd23: round_constant = 64'h76f988da_831153b5;
        7'd24: round_constant = 64'h983e5152_ee66dfab;
        7'd25: round_constant = 64'ha831c66d_2db43210;
        7'd26: round_constant = 64'hb00327c8_98fb213f;
        7'd27: round_constant = 64'hbf597fc7_beef0ee4;
        7'd28: round_constant = 64'hc6e00bf3_3da88fc2;
        7'd29: round_constant = 64'hd5a79147_930aa725;
        7'd30: round_constant = 64'h06ca6351_e003826f;
        7'd31: round_constant = 64'h14292967_0a0e6e70;
        7'd32: round_constant = 64'h27b70a85_46d22ffc;
        7'd33: round_constant = 64'h2e1b2138_5c26c926;
        7'd34: round_constant = 64'h4d2c6dfc_5ac42aed;
        7'd35: round_constant = 64'h53380d13_9d95b3df;
        7'd36: round_constant = 64'h650a7354_8baf63de;
        7'd37: round_constant = 64'h766a0abb_3c77b2a8;
        7'd38: round_constant = 64'h81c2c92e_47edaee6;
        7'd39: round_constant = 64'h92722c85_1482353b;
        7'd40: round_constant = 64'ha2bfe8a1_4cf10364;
        7'd41: round_constant = 64'ha81a664b_bc423001;
        7'd42: round_constant = 64'hc24b8b70_d0f89791;
        7'd43: round_constant = 64'hc76c51a3_0654be30;
        7'd44: round_constant = 64'hd192e819_d6ef5218;
        7'd45: round_constant = 64'hd6990624_5565a910;
        7'd46: round_constant = 64'hf40e3585_5771202a;
        7'd47: round_constant = 64'h106aa070_32bbd1b8;
        7'd48: round_constant = 64'h19a4c116_b8d2d0c8;
        7'd49: round_constant = 64'h1e376c08_5141ab53;
        7'd50: round_constant = 64'h2748774c_df8eeb99;
        7'd51: round_constant = 64'h34b0bcb5_e19b48a8;
        7'd52: round_constant = 64'h391c0cb3_c5c95a63;
        7'd53: round_constant = 64'h4ed8aa4a_e3418acb;
        7'd54: round_constant = 64'h5b9cca4f_7763e373;
        7'd55: round_constant = 64'h682e6ff3_d6b2b8a3;
        7'd56: round_constant = 64'h748f82ee_5defb2fc;
        7'd57: round_constant = 64'h78a5636f_43172f60;
        7'd58: round_constant = 64'h84c87814_a1f0ab72;
        7'd59: round_constant = 64'h8cc70208_1a6439ec;
        7'd60: round_constant = 64'h90befffa_23631e28;
        7'd61: round_constant = 64'ha4506ceb_de82bde9;
        7'd62: round_constant = 64'hbef9a3f7_b2c67915;
        7'd63: round_constant = 64'hc67178f2_e372532b;
        7'd64: round_constant = 64'hca273ece_ea26619c;
        7'd65: round_constant = 64'hd186b8c7_21c0c207;
        7'd66: round_constant = 64'heada7dd6_cde0eb1e;
        7'd67: round_constant = 64'hf57d4f7f_ee6ed178;
        7'd68: round_constant = 64'h06f067aa_72176fba;
        7'd69: round_constant = 64'h0a637dc5_a2c898a6;
        7'd70: round_constant = 64'h113f9804_bef90dae;
        7'd71: round_constant = 64'h1b710b35_131c471b;
        7'd72: round_constant = 64'h28db77f5_23047d84;
        7'd73: round_constant = 64'h32caab7b_40c72493;
        7'd74: round_constant = 64'h3c9ebe0a_15c9bebc;
        7'd75: round_constant = 64'h431d67c4_9c100d4c;
        7'd76: round_constant = 64'h4cc5d4be_cb3e42b6;
        7'd77: round_constant = 64'h597f299c_fc657e2a;
        7'd78: round_constant = 64'h5fcb6fab_3ad6faec;
        7'd79: round_constant = 64'h6c44198c_4a475817;
        default: round_constant = {WORD_W{1'b0}};
      endcase
    end
  endfunction

  function [WORD_W-1:0] rotr;
    input [WORD_W-1:0] x;
    input integer n;
    begin
      rotr = (x >> n) | (x << (WORD_W - n));
    end
  endfunction

  // Sum bits of a carry-save row
  function [WORD_W-1:0] csa_sum;
    input [WORD_W-1:0] x;
    input [WORD_W-1:0] y;
    input [WORD_W-1:0] z;
    begin
      csa_sum = x ^ y ^ z;
    end
  endfunction

  // Carry bits of a carry-save row, shifted into place
  function [WORD_W-1:0] csa_carry;
    input [WORD_W-1:0] x;
    input [WORD_W-1:0] y;
    input [WORD_W-1:0] z;
    begin
      csa_carry = ((x & y) | (x & z) | (y & z)) << 1;
    end
  endfunction

  reg [1:0] state_reg;
  reg [6:0] round_reg;
  reg phase_reg;

  reg [WORD_W-1:0] hash_reg[0:7];
  reg [WORD_W-1:0] work_reg[0:7];
  reg [WORD_W-1:0] window_reg[0:WORDS-1];
  reg [WORD_W-1:0] partial_reg;
  reg [WORD_W-1:0] constant_reg;
  reg [WORD_W-1:0] schedule_reg;
  reg [WORD_W-1:0] a_sum_reg;
  reg [WORD_W-1:0] a_carry_reg;
  reg [WORD_W-1:0] e_sum_reg;
  reg [WORD_W-1:0] e_carry_reg;

  wire take = s_block_valid && s_block_ready;
  wire last_round = (round_reg == LAST_ROUND);
  integer i;

  assign s_block_ready = (state_reg == ST_IDLE) && !init;
  assign idle = (state_reg == ST_IDLE);

  // Working variables
  wire [WORD_W-1:0] a = work_reg[0];
  wire [WORD_W-1:0] b = work_reg[1];
  wire [WORD_W-1:0] c = work_reg[2];
  wire [WORD_W-1:0] d = work_reg[3];
  wire [WORD_W-1:0] e = work_reg[4];
  wire [WORD_W-1:0] f = work_reg[5];
  wire [WORD_W-1:0] g = work_reg[6];

  wire [WORD_W-1:0] big_sigma0 = rotr(a, 28) ^ rotr(a, 34) ^ rotr(a, 39);
  wire [WORD_W-1:0] big_sigma1 = rotr(e, 14) ^ rotr(e, 18) ^ rotr(e, 41);
  wire [WORD_W-1:0] choose = (e & f) ^ (~e & g);
  wire [WORD_W-1:0] majority = (a & b) ^ (a & c) ^ (b & c);

  // Form T1 + d and T1 + T2 in carry-save form, with h + K + W already summed in partial_reg
  wire [WORD_W-1:0] t1_sum = csa_sum(partial_reg, big_sigma1, choose);
  wire [WORD_W-1:0] t1_carry = csa_carry(partial_reg, big_sigma1, choose);
  wire [WORD_W-1:0] e_sum = csa_sum(t1_sum, t1_carry, d);
  wire [WORD_W-1:0] e_carry = csa_carry(t1_sum, t1_carry, d);
  wire [WORD_W-1:0] t2_sum = csa_sum(t1_sum, t1_carry, big_sigma0);
  wire [WORD_W-1:0] t2_carry = csa_carry(t1_sum, t1_carry, big_sigma0);
  wire [WORD_W-1:0] a_sum = csa_sum(t2_sum, t2_carry, majority);
  wire [WORD_W-1:0] a_carry = csa_carry(t2_sum, t2_carry, majority);

  // Extend the schedule: W[t+16] from W[t], W[t+1], W[t+9] and W[t+14]
  wire [WORD_W-1:0] w0 = window_reg[0];
  wire [WORD_W-1:0] w1 = window_reg[1];
  wire [WORD_W-1:0] w9 = window_reg[9];
  wire [WORD_W-1:0] w14 = window_reg[14];
  wire [WORD_W-1:0] small_sigma0 = rotr(w1, 1) ^ rotr(w1, 8) ^ (w1 >> 7);
  wire [WORD_W-1:0] small_sigma1 = rotr(w14, 19) ^ rotr(w14, 61) ^ (w14 >> 6);
  wire [WORD_W-1:0] w_sum = csa_sum(w0, w9, small_sigma0);
  wire [WORD_W-1:0] w_carry = csa_carry(w0, w9, small_sigma0);
  wire [WORD_W-1:0] w_sum2 = csa_sum(w_sum, w_carry, small_sigma1);
  wire [WORD_W-1:0] w_carry2 = csa_carry(w_sum, w_carry, small_sigma1);

  // Sum h + K + W of the next round, h being g of this one
  wire [WORD_W-1:0] next_sum = csa_sum(g, constant_reg, w1);
  wire [WORD_W-1:0] next_carry = csa_carry(g, constant_reg, w1);

  // Sum h + K + W of round 0 from the new block
  wire [WORD_W-1:0] block_word0 = s_block_data[WORD_W-1:0];
  wire [WORD_W-1:0] first_sum = csa_sum(hash_reg[7], round_constant(7'd0), block_word0);
  wire [WORD_W-1:0] first_carry = csa_carry(hash_reg[7], round_constant(7'd0), block_word0);

  // Step the rounds
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      state_reg <= ST_IDLE;
      round_reg <= 7'd0;
      phase_reg <= 1'b0;
    end else begin
      case (state_reg)
        ST_IDLE: begin
          if (take) begin
            state_reg <= ST_ROUND;
            round_reg <= 7'd0;
            phase_reg <= 1'b0;
          end
        end
        ST_ROUND: begin
          phase_reg <= !phase_reg;
          if (phase_reg) begin
            round_reg <= round_reg + 7'd1;
            if (last_round) state_reg <= ST_ADD;
          end
        end
        default: state_reg <= ST_IDLE;
      endcase
    end
  end

  // Update the datapath
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      for (i = 0; i < 8; i = i + 1) begin
        hash_reg[i] <= {WORD_W{1'b0}};
        work_reg[i] <= {WORD_W{1'b0}};
      end
      for (i = 0; i < WORDS; i = i + 1) window_reg[i] <= {WORD_W{1'b0}};
      partial_reg  <= {WORD_W{1'b0}};
      constant_reg <= {WORD_W{1'b0}};
      schedule_reg <= {WORD_W{1'b0}};
      a_sum_reg    <= {WORD_W{1'b0}};
      a_carry_reg  <= {WORD_W{1'b0}};
      e_sum_reg    <= {WORD_W{1'b0}};
      e_carry_reg  <= {WORD_W{1'b0}};
    end else if (init) begin
      hash_reg[0] <= IV0;
      hash_reg[1] <= IV1;
      hash_reg[2] <= IV2;
      hash_reg[3] <= IV3;
      hash_reg[4] <= IV4;
      hash_reg[5] <= IV5;
      hash_reg[6] <= IV6;
      hash_reg[7] <= IV7;
    end else begin
      case (state_reg)
        ST_IDLE: begin
          if (take) begin
            for (i = 0; i < 8; i = i + 1) work_reg[i] <= hash_reg[i];
            for (i = 0; i < WORDS; i = i + 1) begin
              window_reg[i] <= s_block_data[i*WORD_W+:WORD_W];
            end
            partial_reg <= first_sum + first_carry;
          end
        end
        ST_ROUND: begin
          if (!phase_reg) begin
            a_sum_reg    <= a_sum;
            a_carry_reg  <= a_carry;
            e_sum_reg    <= e_sum;
            e_carry_reg  <= e_carry;
            schedule_reg <= w_sum2 + w_carry2;
            constant_reg <= round_constant(round_reg + 7'd1);
          end else begin
            work_reg[0] <= a_sum_reg + a_carry_reg;
            work_reg[1] <= work_reg[0];
            work_reg[2] <= work_reg[1];
            work_reg[3] <= work_reg[2];
            work_reg[4] <= e_sum_reg + e_carry_reg;
            work_reg[5] <= work_reg[4];
            work_reg[6] <= work_reg[5];
            work_reg[7] <= work_reg[6];
            for (i = 0; i < WORDS - 1; i = i + 1) window_reg[i] <= window_reg[i+1];
            window_reg[WORDS-1] <= schedule_reg;
            partial_reg <= next_sum + next_carry;
          end
        end
        ST_ADD: begin
          for (i = 0; i < 8; i = i + 1) hash_reg[i] <= hash_reg[i] + work_reg[i];
        end
        default: ;
      endcase
    end
  end

  genvar k;
  generate
    for (k = 0; k < 8; k = k + 1) begin : g_digest
      assign digest[k*WORD_W+:WORD_W] = hash_reg[k];
    end
  endgenerate

endmodule
