// Correlator of one acquisition block: samples times per-lane coefficients, summed by word and accumulated.
module swr_itr_acq_corr
  import swr_pkg::*;
  import swr_itr_pkg::*;
#(
    parameter int unsigned STREAMS = 2,
    parameter int unsigned COEF_W  = 8,
    parameter int unsigned WORD_W  = 19,  // sum of one word
    parameter int unsigned ACC_W   = 21,  // sum of the block
    parameter int unsigned SHIFT   = 0    // floor of each word's share
) (
    input logic clk,
    input logic rst_n,
    input logic corr_clear,
    input logic corr_in,  // word of the block
    input logic corr_last,  // its last word
    input logic [SWR_LANES-1:0][SWR_X_W-1:0] corr_samples,
    input logic signed [STREAMS-1:0][SWR_LANES-1:0][COEF_W-1:0] corr_coef,
    output logic signed [STREAMS-1:0][WORD_W-1:0] corr_word,  // newest word
    output logic corr_word_last,
    output logic signed [STREAMS-1:0][ACC_W-1:0] corr_acc,  // words before it
    output logic corr_done  // acc holds the block
);

  typedef logic signed [WORD_W-1:0] word_t;
  typedef logic signed [ACC_W-1:0] acc_t;

  // PRODUCTS
  // Each product is registered in carry-save form at the width of the word sum, so the
  // sample, which arrives late in its cycle, meets no carry chain before the register.
  logic [STREAMS-1:0][SWR_LANES-1:0][WORD_W-1:0] part_sum_c;
  logic [STREAMS-1:0][SWR_LANES-1:0][WORD_W-1:0] part_carry_c;

  for (genvar s = 0; s < STREAMS; s++) begin : g_stream
    for (genvar j = 0; j < SWR_LANES; j++) begin : g_lane
      swr_itr_acq_mult #(
          .B_W  (COEF_W),
          .OUT_W(WORD_W)
      ) u_mult (
          .mult_a    (corr_samples[j]),
          .mult_b    (corr_coef[s][j]),
          .mult_sum  (part_sum_c[s][j]),
          .mult_carry(part_carry_c[s][j])
      );
    end
  end

  logic [STREAMS-1:0][SWR_LANES-1:0][WORD_W-1:0] part_sum_q;
  logic [STREAMS-1:0][SWR_LANES-1:0][WORD_W-1:0] part_carry_q;
  logic                                          prod_valid_q;
  logic                                          prod_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_sum_q   <= '0;
      part_carry_q <= '0;
      prod_valid_q <= 1'b0;
      prod_last_q  <= 1'b0;
    end else begin
      prod_valid_q <= corr_in && !corr_clear;
      prod_last_q  <= corr_in && corr_last && !corr_clear;
      if (corr_in) begin
        part_sum_q   <= part_sum_c;
        part_carry_q <= part_carry_c;
      end
    end
  end

  // WORD SUMS
  // The sixteen vectors of a word are reduced four to two, three times, and added in
  // carry-select form. The vectors wrap at the word width, which holds every word sum.
  typedef logic [WORD_W-1:0] vec_t;

  function automatic vec_t [1:0] compress(input vec_t a, input vec_t b, input vec_t c,
                                          input vec_t d);
    vec_t s1;
    vec_t c1;
    vec_t [1:0] out;
    s1 = a ^ b ^ c;
    c1 = ((a & b) | (a & c) | (b & c)) << 1;
    out[0] = s1 ^ c1 ^ d;
    out[1] = ((s1 & c1) | (s1 & d) | (c1 & d)) << 1;
    return out;
  endfunction

  vec_t [STREAMS-1:0][1:0] word_vec_c;
  vec_t [STREAMS-1:0]      word_c;

  always_comb begin
    for (int s = 0; s < STREAMS; s++) begin
      vec_t [15:0] level0;
      vec_t [ 7:0] level1;
      vec_t [ 3:0] level2;
      for (int j = 0; j < SWR_LANES; j++) begin
        level0[2*j]   = part_sum_q[s][j];
        level0[2*j+1] = part_carry_q[s][j];
      end
      for (int g = 0; g < 4; g++) begin
        {level1[2*g+1], level1[2*g]} =
            compress(level0[4*g], level0[4*g+1], level0[4*g+2], level0[4*g+3]);
      end
      for (int g = 0; g < 2; g++) begin
        {level2[2*g+1], level2[2*g]} =
            compress(level1[4*g], level1[4*g+1], level1[4*g+2], level1[4*g+3]);
      end
      word_vec_c[s] = compress(level2[0], level2[1], level2[2], level2[3]);
    end
  end

  for (genvar s = 0; s < STREAMS; s++) begin : g_word
    swr_itr_acq_add #(
        .WIDTH(WORD_W)
    ) u_add (
        .add_a  (word_vec_c[s][0]),
        .add_b  (word_vec_c[s][1]),
        .add_sum(word_c[s])
    );
  end

  word_t [STREAMS-1:0] word_q;
  logic                word_valid_q;
  logic                word_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_valid_q <= 1'b0;
      word_last_q  <= 1'b0;
    end else if (corr_clear) begin
      word_valid_q <= 1'b0;
      word_last_q  <= 1'b0;
    end else begin
      word_valid_q <= prod_valid_q;
      word_last_q  <= prod_last_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_q <= '0;
    end else if (prod_valid_q) begin
      word_q <= word_c;
    end
  end

  // BLOCK SUMS
  acc_t [STREAMS-1:0] acc_q;
  acc_t [STREAMS-1:0] acc_c;
  logic               done_q;

  for (genvar s = 0; s < STREAMS; s++) begin : g_acc
    swr_itr_acq_add #(
        .WIDTH(ACC_W)
    ) u_add (
        .add_a  (acc_q[s]),
        .add_b  (ACC_W'($signed(word_q[s]) >>> SHIFT)),
        .add_sum(acc_c[s])
    );
  end

  // The block sums clear one cycle after a zero-phase start, from a register, so the
  // start word's clear does not fan out to them. No word sum arrives that early.
  logic clear_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_q <= 1'b0;
      done_q  <= 1'b0;
    end else if (corr_clear) begin
      clear_q <= 1'b1;
      done_q  <= 1'b0;
    end else begin
      clear_q <= 1'b0;
      if (word_valid_q && word_last_q) begin
        done_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_q <= '0;
    end else if (clear_q) begin
      acc_q <= '0;
    end else if (word_valid_q) begin
      acc_q <= acc_c;
    end
  end

  assign corr_word      = word_q;
  assign corr_word_last = word_valid_q && word_last_q;
  assign corr_acc       = acc_q;
  assign corr_done      = done_q;

endmodule
