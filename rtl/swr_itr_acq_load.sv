// Amplitude normalization of the block-B sums and the frequency and phase handed to the NCO.
module swr_itr_acq_load
  import swr_pkg::*;
  import swr_itr_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              load_clear,
    input  logic signed [SWR_ITR_SUM_R_W-1:0] load_ratio,       // in-phase sum SR
    input  logic                              load_ratio_done,
    input  logic signed [SWR_ITR_SUM_F_W-1:0] load_acc_f,       // words before the last
    input  logic signed [SWR_ITR_SUM_S_W-1:0] load_acc_s,
    input  logic signed [SWR_ITR_SUM_F_W-1:0] load_word_f,      // last word
    input  logic signed [SWR_ITR_SUM_S_W-1:0] load_word_s,
    input  logic                              load_word_last,
    input  logic signed [  SWR_ITR_THT_W-1:0] load_tht,
    output logic signed [ SWR_ITR_LOAD_W-1:0] load_freq,        // before the NCO's saturation
    output logic signed [ SWR_ITR_LOAD_W-1:0] load_delta,
    output logic                              load_ready,
    output logic                              load_norm_ready
);

  localparam int unsigned RatioShift = 21;
  localparam int unsigned RatioLow = 21;
  localparam int unsigned RatioHigh = 85;
  localparam int unsigned NormShift = 5;
  localparam int unsigned NormW = SWR_ITR_NORM_W + 1;  // negated, signed
  localparam int unsigned ProdFW = SWR_ITR_SUM_F_W + NormW;
  localparam int unsigned ProdSW = SWR_ITR_SUM_S_W + NormW;

  typedef logic signed [NormW-1:0] norm_t;
  typedef logic signed [ProdFW-1:0] prod_f_t;
  typedef logic signed [ProdSW-1:0] prod_s_t;

  // NORMALIZATION
  // v is clipped to the table, so a weak or turned block B gives the table's end.
  localparam int unsigned RatioW = SWR_ITR_SUM_R_W - RatioShift;

  logic signed [RatioW-1:0] ratio_top;
  logic        [       6:0] index_c;
  norm_t                    norm_neg_q;  // -NR, for the frequency
  norm_t                    norm_pos_q;  // NR, for the step
  logic                     norm_ready_q;

  assign ratio_top = RatioW'(load_ratio >>> RatioShift);

  always_comb begin
    if (ratio_top < $signed(RatioW'(RatioLow))) begin
      index_c = '0;
    end else if (ratio_top > $signed(RatioW'(RatioHigh))) begin
      index_c = 7'(RatioHigh - RatioLow);
    end else begin
      index_c = 7'(ratio_top - RatioW'(RatioLow));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      norm_neg_q   <= '0;
      norm_pos_q   <= '0;
      norm_ready_q <= 1'b0;
    end else if (load_clear) begin
      norm_ready_q <= 1'b0;
    end else if (load_ratio_done && !norm_ready_q) begin
      norm_neg_q   <= -norm_t'({1'b0, swr_itr_ratio_norm(index_c)});
      norm_pos_q   <= norm_t'({1'b0, swr_itr_ratio_norm(index_c)});
      norm_ready_q <= 1'b1;
    end
  end

  // PRODUCTS WITH THE NORMALIZATION
  // The accumulated words and the last word are multiplied apart, so the last word's
  // sum needs no add before its product, and the load adds the two. The step's products
  // take NR and are negated in the load's sum, so that the two registers of the
  // normalization differ and each drives two products only.
  prod_f_t acc_f_q;  // -NR SF before the last word
  prod_f_t word_f_q;
  prod_s_t acc_s_q;  // NR SS before the last word
  prod_s_t word_s_q;
  logic    ready_q;

  // A zero-phase start clears the ready flag only, so its clear does not fan out to the products.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else if (load_clear) begin
      ready_q <= 1'b0;
    end else if (load_word_last) begin
      ready_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_f_q  <= '0;
      word_f_q <= '0;
      acc_s_q  <= '0;
      word_s_q <= '0;
    end else if (load_word_last) begin
      acc_f_q  <= prod_f_t'(load_acc_f) * prod_f_t'(norm_neg_q);
      word_f_q <= prod_f_t'(load_word_f) * prod_f_t'(norm_neg_q);
      acc_s_q  <= prod_s_t'(load_acc_s) * prod_s_t'(norm_pos_q);
      word_s_q <= prod_s_t'(load_word_s) * prod_s_t'(norm_pos_q);
    end
  end

  // RESULTS
  // Both stay unclipped, because the NCO's own saturation covers their range. The three
  // terms of the phase are first reduced to two, and both sums are in carry-select form.
  // The step is -(a + b) - t = ~a + ~b + (2 - t), with the two in the low bits of the
  // shifted phase, which are zero.
  localparam int unsigned FreqW = ProdFW + 1;
  localparam int unsigned DeltaW = ProdSW + 2;

  logic [ FreqW-1:0] freq_c;
  logic [DeltaW-1:0] delta_a;
  logic [DeltaW-1:0] delta_b;
  logic [DeltaW-1:0] delta_t;
  logic [DeltaW-1:0] delta_sum;
  logic [DeltaW-1:0] delta_carry;
  logic [DeltaW-1:0] delta_c;

  swr_itr_acq_add #(
      .WIDTH(FreqW)
  ) u_add_freq (
      .add_a  (FreqW'(acc_f_q)),
      .add_b  (FreqW'(word_f_q)),
      .add_sum(freq_c)
  );

  assign delta_a     = ~DeltaW'(acc_s_q);
  assign delta_b     = ~DeltaW'(word_s_q);
  assign delta_t     = -(DeltaW'(load_tht) <<< NormShift) | DeltaW'(2);
  assign delta_sum   = delta_a ^ delta_b ^ delta_t;
  assign delta_carry = ((delta_a & delta_b) | (delta_a & delta_t) | (delta_b & delta_t)) << 1;

  swr_itr_acq_add #(
      .WIDTH(DeltaW)
  ) u_add_delta (
      .add_a  (delta_sum),
      .add_b  (delta_carry),
      .add_sum(delta_c)
  );

  assign load_freq       = SWR_ITR_LOAD_W'($signed(freq_c) >>> NormShift);
  assign load_delta      = SWR_ITR_LOAD_W'($signed(delta_c) >>> NormShift);
  assign load_ready      = ready_q;
  assign load_norm_ready = norm_ready_q;

endmodule
