// SHA-256 engine with two slots sharing one two-stage round pipeline. Each cycle
// stage 1 reduces one round of the slot it holds to carry-save pairs, while stage 2
// resolves the pairs of the other slot and writes its state back, so every slot
// completes a round every second cycle. A block takes 64 round turns and one turn
// for the feed-forward add, which also loads the next buffered block, so the
// blocks of a busy slot start 130 cycles apart.
module sd_sha_engine (
    clk,
    rst_n,
    sha_buf_we,
    dsp_blk_data,
    dsp_blk_first,
    dsp_blk_last,
    dsp_blk_tag,
    dsp_slot_kill,
    sha_buf_empty,
    sha_blk_start,
    sha_engine_dig_valid,
    sha_engine_dig_slot,
    sha_engine_dig_tag,
    sha_engine_dig_data,
    sha_engine_dig_take,
    sha_engine_dig_release,
    sha_engine_idle
);
  `include "sd_params.vh"

  localparam integer SLOTS = 2;
  localparam integer WORD_W = 32;
  localparam integer ROUND_W = 6;
  localparam integer PAIR_W = 2 * WORD_W;

  input wire clk;
  input wire rst_n;

  input wire [SLOTS-1:0] sha_buf_we;
  input wire [SD_BLOCK_W-1:0] dsp_blk_data;
  input wire dsp_blk_first;
  input wire dsp_blk_last;
  input wire [SD_TAG_W-1:0] dsp_blk_tag;
  input wire [SLOTS-1:0] dsp_slot_kill;

  output wire [SLOTS-1:0] sha_buf_empty;
  output wire [SLOTS-1:0] sha_blk_start;

  output wire sha_engine_dig_valid;
  output wire sha_engine_dig_slot;
  output wire [SD_TAG_W-1:0] sha_engine_dig_tag;
  output wire [SD_DIGEST_W-1:0] sha_engine_dig_data;
  input wire sha_engine_dig_take;
  input wire [SLOTS-1:0] sha_engine_dig_release;
  output wire sha_engine_idle;

  // round functions
  function [WORD_W-1:0] big_sigma0;
    input [WORD_W-1:0] x;
    begin
      big_sigma0 = {x[1:0], x[31:2]} ^ {x[12:0], x[31:13]} ^ {x[21:0], x[31:22]};
    end
  endfunction

  function [WORD_W-1:0] big_sigma1;
    input [WORD_W-1:0] x;
    begin
      big_sigma1 = {x[5:0], x[31:6]} ^ {x[10:0], x[31:11]} ^ {x[24:0], x[31:25]};
    end
  endfunction

  function [WORD_W-1:0] small_sigma0;
    input [WORD_W-1:0] x;
    begin
      small_sigma0 = {x[6:0], x[31:7]} ^ {x[17:0], x[31:18]} ^ {3'b000, x[31:3]};
    end
  endfunction

  function [WORD_W-1:0] small_sigma1;
    input [WORD_W-1:0] x;
    begin
      small_sigma1 = {x[16:0], x[31:17]} ^ {x[18:0], x[31:19]} ^ {10'b0, x[31:10]};
    end
  endfunction

  function [WORD_W-1:0] choose;
    input [WORD_W-1:0] x;
    input [WORD_W-1:0] y;
    input [WORD_W-1:0] z;
    begin
      choose = (x & y) | (~x & z);
    end
  endfunction

  function [WORD_W-1:0] majority;
    input [WORD_W-1:0] x;
    input [WORD_W-1:0] y;
    input [WORD_W-1:0] z;
    begin
      majority = (x & y) | (x & z) | (y & z);
    end
  endfunction

  // 3:2 compressor, carry in the upper word
  function [PAIR_W-1:0] carry_save;
    input [WORD_W-1:0] x;
    input [WORD_W-1:0] y;
    input [WORD_W-1:0] z;
    reg [WORD_W-2:0] carry;
    begin
      carry = (x[WORD_W-2:0] & y[WORD_W-2:0]) | (x[WORD_W-2:0] & z[WORD_W-2:0]) |
          (y[WORD_W-2:0] & z[WORD_W-2:0]);
      carry_save = {carry, 1'b0, x ^ y ^ z};
    end
  endfunction

  function [WORD_W-1:0] round_constant;
    input [ROUND_W-1:0] index;
    begin
      case (index)
        6'd0: round_constant = 32'h428a2f98;
        6'd1: round_constant = 32'h71374491;
        6'd2: round_constant = 32'hb5c0fbcf;
        6'd3: round_constant = 32'he9b5dba5;
        6'd4: round_constant = 32'h3956c25b;
        6'd5: round_constant = 32'h59f111f1;
        6'd6: round_constant = 32'h923f82a4;
        6'd7: round_constant = 32'hab1c5ed5;
        6'd8: round_constant = 32'hd807aa98;
        6'd9: round_constant = 32'h12835b01;
        6'd10: round_constant = 32'h243185be;
        6'd11: round_constant = 32'h550c7dc3;
        6'd12: round_constant = 32'h72be5d74;
        6'd13: round_constant = 32'h80deb1fe;
        6'd14: round_constant = 32'h9bdc06a7;
        6'd15: round_constant = 32'hc19bf174;
        6'd16: round_constant = 32'he49b69c1;
        6'd17: round_constant = 32'hefbe4786;
        6'd18: round_constant = 32'h0fc19dc6;
        6'd19: round_constant = 32'h240ca1cc;
        6'd20: round_constant = 32'h2de92c6f;
        6'd21: round_constant = 32'h4a7484aa;
        6'd22: round_constant = 32'h5cb0a9dc;
        6'd23: round_constant = 32'h76f988da;
        6'd24: round_constant = 32'h983e5152;
        6'd25: round_constant = 32'ha831c66d;
        6'd26: round_constant = 32'hb00327c8;
        6'd27: round_constant = 32'hbf597fc7;
        6'd28: round_constant = 32'hc6e00bf3;
        6'd29: round_constant = 32'hd5a79147;
        6'd30: round_constant = 32'h06ca6351;
        6'd31: round_constant = 32'h14292967;
        6'd32: round_constant = 32'h27b70a85;
        6'd33: round_constant = 32'h2e1b2138;
        6'd34: round_constant = 32'h4d2c6dfc;
        6'd35: round_constant = 32'h53380d13;
        6'd36: round_constant = 32'h650a7354;
        6'd37: round_constant = 32'h766a0abb;
        6'd38: round_constant = 32'h81c2c92e;
        6'd39: round_constant = 32'h92722c85;
        6'd40: round_constant = 32'ha2bfe8a1;
        6'd41: round_constant = 32'ha81a664b;
        6'd42: round_constant = 32'hc24b8b70;
        6'd43: round_constant = 32'hc76c51a3;
        6'd44: round_constant = 32'hd192e819;
        6'd45: round_constant = 32'hd6990624;
        6'd46: round_constant = 32'hf40e3585;
        6'd47: round_constant = 32'h106aa070;
        6'd48: round_constant = 32'h19a4c116;
        6'd49: round_constant = 32'h1e376c08;
        6'd50: round_constant = 32'h2748774c;
        6'd51: round_constant = 32'h34b0bcb5;
        6'd52: round_constant = 32'h391c0cb3;
        6'd53: round_constant = 32'h4ed8aa4a;
        6'd54: round_constant = 32'h5b9cca4f;
        6'd55: round_constant = 32'h682e6ff3;
        6'd56: round_constant = 32'h748f82ee;
        6'd57: round_constant = 32'h78a5636f;
        6'd58: round_constant = 32'h84c87814;
        6'd59: round_constant = 32'h8cc70208;
        6'd60: round_constant = 32'h90befffa;
        6'd61: round_constant = 32'ha4506ceb;
        6'd62: round_constant = 32'hbef9a3f7;
        default: round_constant = 32'hc67178f2;
      endcase
    end
  endfunction

  // slot state, both slots side by side
  wire [SLOTS-1:0] sha_slot_buf_full;
  wire [SLOTS-1:0] sha_slot_is_free;
  wire [SLOTS-1:0] sha_slot_is_wait;
  wire [SLOTS-1:0] sha_slot_is_rounds;
  wire [SLOTS-1:0] sha_slot_is_finish;
  wire [SLOTS-1:0] sha_slot_is_digest;
  wire [SLOTS-1:0] sha_slot_last_block;
  wire [SD_TAG_W-1:0] sha_slot_tag[0:SLOTS-1];
  wire [ROUND_W-1:0] sha_slot_round[0:SLOTS-1];
  wire [SD_BLOCK_W-1:0] sha_slot_block[0:SLOTS-1];
  wire [SD_DIGEST_W-1:0] sha_slot_hash[0:SLOTS-1];
  wire [SD_DIGEST_W-1:0] sha_slot_work[0:SLOTS-1];
  wire [SD_BLOCK_W-1:0] sha_slot_window[0:SLOTS-1];
  wire [WORD_W-1:0] sha_slot_hkw[0:SLOTS-1];
  wire [SLOTS-1:0] sha_slot_dig_take;

  reg sha_phase_q;

  // stage 2 registers
  reg sha_valid_s2;
  reg sha_slot_s2;
  reg sha_round_s2;
  reg sha_finish_s2;
  reg sha_load_s2;
  reg [PAIR_W-1:0] sha_a_pair_s2;
  reg [PAIR_W-1:0] sha_e_pair_s2;
  reg [PAIR_W-1:0] sha_hkw_pair_s2;
  reg [PAIR_W-1:0] sha_w_pair_s2;

  reg sha_dig_turn_q;

  // stage 1, slot selected by phase
  wire sha_slot_s1 = sha_phase_q;
  wire [SD_DIGEST_W-1:0] sha_work_s1 = sha_slot_work[sha_slot_s1];
  wire [WORD_W-1:0] sha_w0_s1 = sha_slot_window[sha_slot_s1][0*WORD_W+:WORD_W];
  wire [WORD_W-1:0] sha_w1_s1 = sha_slot_window[sha_slot_s1][1*WORD_W+:WORD_W];
  wire [WORD_W-1:0] sha_w9_s1 = sha_slot_window[sha_slot_s1][9*WORD_W+:WORD_W];
  wire [WORD_W-1:0] sha_w14_s1 = sha_slot_window[sha_slot_s1][14*WORD_W+:WORD_W];
  wire [WORD_W-1:0] sha_hash7_s1 = sha_slot_hash[sha_slot_s1][7*WORD_W+:WORD_W];
  wire [WORD_W-1:0] sha_block0_s1 = sha_slot_block[sha_slot_s1][0*WORD_W+:WORD_W];
  wire [WORD_W-1:0] sha_hkw_s1 = sha_slot_hkw[sha_slot_s1];
  wire [ROUND_W-1:0] sha_round_index_s1 = sha_slot_round[sha_slot_s1];

  wire [WORD_W-1:0] sha_a_s1 = sha_work_s1[0*WORD_W+:WORD_W];
  wire [WORD_W-1:0] sha_b_s1 = sha_work_s1[1*WORD_W+:WORD_W];
  wire [WORD_W-1:0] sha_c_s1 = sha_work_s1[2*WORD_W+:WORD_W];
  wire [WORD_W-1:0] sha_d_s1 = sha_work_s1[3*WORD_W+:WORD_W];
  wire [WORD_W-1:0] sha_e_s1 = sha_work_s1[4*WORD_W+:WORD_W];
  wire [WORD_W-1:0] sha_f_s1 = sha_work_s1[5*WORD_W+:WORD_W];
  wire [WORD_W-1:0] sha_g_s1 = sha_work_s1[6*WORD_W+:WORD_W];
  wire [WORD_W-1:0] sha_h_s1 = sha_work_s1[7*WORD_W+:WORD_W];

  // turn kind
  wire sha_round_s1 = sha_slot_is_rounds[sha_slot_s1];
  wire sha_finish_s1 = sha_slot_is_finish[sha_slot_s1];
  wire sha_wait_s1 = sha_slot_is_wait[sha_slot_s1];
  wire sha_more_s1 = sha_finish_s1 && !sha_slot_last_block[sha_slot_s1];
  wire sha_load_s1 = sha_slot_buf_full[sha_slot_s1] && (sha_wait_s1 || sha_more_s1);
  wire sha_valid_s1 = (sha_round_s1 || sha_finish_s1 || sha_load_s1) && !dsp_slot_kill[sha_slot_s1];

  // T1 and T2 without h + K + W, which was summed a round ahead
  wire [WORD_W-1:0] sha_sigma1_s1 = big_sigma1(sha_e_s1);
  wire [WORD_W-1:0] sha_choose_s1 = choose(sha_e_s1, sha_f_s1, sha_g_s1);
  wire [WORD_W-1:0] sha_sigma0_s1 = big_sigma0(sha_a_s1);
  wire [WORD_W-1:0] sha_majority_s1 = majority(sha_a_s1, sha_b_s1, sha_c_s1);
  wire [PAIR_W-1:0] sha_t1_pair_s1 = carry_save(sha_hkw_s1, sha_sigma1_s1, sha_choose_s1);
  wire [WORD_W-1:0] sha_t1_sum_s1 = sha_t1_pair_s1[WORD_W-1:0];
  wire [WORD_W-1:0] sha_t1_carry_s1 = sha_t1_pair_s1[PAIR_W-1:WORD_W];
  wire [PAIR_W-1:0] sha_e_pair_s1 = carry_save(sha_t1_sum_s1, sha_t1_carry_s1, sha_d_s1);
  wire [PAIR_W-1:0] sha_t2_pair_s1 = carry_save(sha_t1_sum_s1, sha_t1_carry_s1, sha_sigma0_s1);
  wire [PAIR_W-1:0] sha_a_pair_s1 = carry_save(
      sha_t2_pair_s1[WORD_W-1:0], sha_t2_pair_s1[PAIR_W-1:WORD_W], sha_majority_s1
  );

  // On a load turn the sum is H7 + h + K[0] + M[0] for round 0 of the new
  // block, with h zero unless the turn also finishes the previous block.
  wire [WORD_W-1:0] sha_hkw_base_s1 = sha_load_s1 ? sha_hash7_s1 : sha_g_s1;
  wire [WORD_W-1:0] sha_hkw_feed_s1 = (sha_load_s1 && sha_finish_s1) ? sha_h_s1 : {WORD_W{1'b0}};
  wire [ROUND_W-1:0] sha_k_index_s1 = sha_load_s1 ? {ROUND_W{1'b0}} : sha_round_index_s1 + 1'b1;
  wire [WORD_W-1:0] sha_hkw_word_s1 = sha_load_s1 ? sha_block0_s1 : sha_w1_s1;
  wire [PAIR_W-1:0] sha_hkw_part_s1 = carry_save(
      sha_hkw_base_s1, sha_hkw_feed_s1, round_constant(sha_k_index_s1)
  );
  wire [PAIR_W-1:0] sha_hkw_pair_s1 = carry_save(
      sha_hkw_part_s1[WORD_W-1:0], sha_hkw_part_s1[PAIR_W-1:WORD_W], sha_hkw_word_s1
  );

  // schedule word t+16
  wire [PAIR_W-1:0] sha_w_part_s1 = carry_save(
      small_sigma1(sha_w14_s1), sha_w9_s1, small_sigma0(sha_w1_s1)
  );
  wire [PAIR_W-1:0] sha_w_pair_s1 = carry_save(
      sha_w_part_s1[WORD_W-1:0], sha_w_part_s1[PAIR_W-1:WORD_W], sha_w0_s1
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sha_phase_q   <= 1'b0;
      sha_valid_s2  <= 1'b0;
      sha_slot_s2   <= 1'b0;
      sha_round_s2  <= 1'b0;
      sha_finish_s2 <= 1'b0;
      sha_load_s2   <= 1'b0;
    end else begin
      sha_phase_q   <= !sha_phase_q;
      sha_valid_s2  <= sha_valid_s1;
      sha_slot_s2   <= sha_slot_s1;
      sha_round_s2  <= sha_round_s1;
      sha_finish_s2 <= sha_finish_s1;
      sha_load_s2   <= sha_load_s1;
    end
  end

  always @(posedge clk) begin
    sha_a_pair_s2   <= sha_a_pair_s1;
    sha_e_pair_s2   <= sha_e_pair_s1;
    sha_hkw_pair_s2 <= sha_hkw_pair_s1;
    sha_w_pair_s2   <= sha_w_pair_s1;
  end

  // stage 2, carry-propagate adds
  wire [WORD_W-1:0] sha_new_a_s2 = sha_a_pair_s2[WORD_W-1:0] + sha_a_pair_s2[PAIR_W-1:WORD_W];
  wire [WORD_W-1:0] sha_new_e_s2 = sha_e_pair_s2[WORD_W-1:0] + sha_e_pair_s2[PAIR_W-1:WORD_W];
  wire [WORD_W-1:0] sha_new_hkw_s2 = sha_hkw_pair_s2[WORD_W-1:0] + sha_hkw_pair_s2[PAIR_W-1:WORD_W];
  wire [WORD_W-1:0] sha_new_w_s2 = sha_w_pair_s2[WORD_W-1:0] + sha_w_pair_s2[PAIR_W-1:WORD_W];

  // digest offer, alternating when both slots hold one
  wire sha_dig_both = (sha_slot_is_digest == {SLOTS{1'b1}});
  wire sha_dig_slot = sha_dig_both ? sha_dig_turn_q : sha_slot_is_digest[1];
  wire [SD_DIGEST_W-1:0] sha_dig_hash = sha_slot_hash[sha_dig_slot];

  assign sha_slot_dig_take = sha_engine_dig_take ? ({{(SLOTS - 1) {1'b0}}, 1'b1} << sha_dig_slot) :
      {SLOTS{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sha_dig_turn_q <= 1'b0;
    end else if (sha_engine_dig_take) begin
      sha_dig_turn_q <= !sha_dig_slot;
    end
  end

  // digest bytes in output order
  genvar word;
  generate
    for (word = 0; word < SD_DIGEST_W / WORD_W; word = word + 1) begin : g_digest
      assign sha_engine_dig_data[word*WORD_W+:WORD_W] = {
        sha_dig_hash[word*WORD_W+:8],
        sha_dig_hash[word*WORD_W+8+:8],
        sha_dig_hash[word*WORD_W+16+:8],
        sha_dig_hash[word*WORD_W+24+:8]
      };
    end
  endgenerate

  assign sha_engine_dig_valid = |sha_slot_is_digest;
  assign sha_engine_dig_slot = sha_dig_slot;
  assign sha_engine_dig_tag = sha_slot_tag[sha_dig_slot];
  assign sha_engine_idle = &sha_slot_is_free;

  // slots
  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      sd_sha_slot u_slot (
          .clk              (clk),
          .rst_n            (rst_n),
          .sha_buf_we       (sha_buf_we[slot]),
          .dsp_blk_data     (dsp_blk_data),
          .dsp_blk_first    (dsp_blk_first),
          .dsp_blk_last     (dsp_blk_last),
          .dsp_blk_tag      (dsp_blk_tag),
          .dsp_slot_kill    (dsp_slot_kill[slot]),
          .sha_update_valid (sha_valid_s2 && (sha_slot_s2 == slot)),
          .sha_update_round (sha_round_s2),
          .sha_update_finish(sha_finish_s2),
          .sha_update_load  (sha_load_s2),
          .sha_new_a        (sha_new_a_s2),
          .sha_new_e        (sha_new_e_s2),
          .sha_new_hkw      (sha_new_hkw_s2),
          .sha_new_w        (sha_new_w_s2),
          .sha_dig_take     (sha_slot_dig_take[slot]),
          .sha_dig_release  (sha_engine_dig_release[slot]),
          .sha_buf_empty    (sha_buf_empty[slot]),
          .sha_blk_start    (sha_blk_start[slot]),
          .sha_buf_full     (sha_slot_buf_full[slot]),
          .sha_is_free      (sha_slot_is_free[slot]),
          .sha_is_wait      (sha_slot_is_wait[slot]),
          .sha_is_rounds    (sha_slot_is_rounds[slot]),
          .sha_is_finish    (sha_slot_is_finish[slot]),
          .sha_is_digest    (sha_slot_is_digest[slot]),
          .sha_last_block   (sha_slot_last_block[slot]),
          .sha_tag          (sha_slot_tag[slot]),
          .sha_round        (sha_slot_round[slot]),
          .sha_block        (sha_slot_block[slot]),
          .sha_hash         (sha_slot_hash[slot]),
          .sha_work         (sha_slot_work[slot]),
          .sha_window       (sha_slot_window[slot]),
          .sha_hkw          (sha_slot_hkw[slot])
      );
    end
  endgenerate

endmodule
