// Frequency refinement: a first-moment fit of the word phases over preamble sample words 2 to U.
module swr_itr_acq_fine
  import swr_pkg::*;
  import swr_itr_pkg::*;
#(
    parameter int unsigned TAU_W = 17
) (
    input logic clk,
    input logic rst_n,
    input logic fine_clear,  // zero-phase start
    input logic [TAU_W-1:0] fine_tau,  // tau in 2^-16
    input logic [SWR_ITR_TT_W-1:0] fine_tt,  // TT of block A
    input logic fine_word,  // window word enters
    input logic fine_word_first,  // word 2
    input logic fine_word_last,  // word U
    input logic fine_word_erase,
    input swr_itr_window_t [1:0] fine_sum,  // S, three cycles after its word
    input logic signed [SWR_ITR_FREQ_W-1:0] nco_freq,
    input logic signed [SWR_ITR_FREQ_W-1:0] nco_freq_low,
    input logic nco_ff_load,  // the load wrote freq at the last edge
    input swr_itr_bit_t nco_acq_bits,  // first bit of this cycle's decision
    input logic [SWR_ITR_COUNT_W-1:0] nco_count,  // its instants, zero without one
    output logic [SWR_ITR_WORD_W-1:0] fine_last,  // U
    output logic fine_valid,  // both steps go to the loop registers
    output logic signed [SWR_ITR_FINE_D_W-1:0] fine_phase,
    output logic signed [SWR_ITR_FINE_F_W-1:0] fine_freq
);

  localparam int unsigned WordW = SWR_ITR_WORD_W;
  localparam int unsigned SumW = SWR_ITR_WINDOW_W;
  localparam int unsigned RunW = 28;  // T and C
  localparam int unsigned NormW = 17;  // s
  localparam int unsigned MomentW = 20;  // c
  localparam int unsigned ShiftW = 4;  // r, 0 to 8
  localparam int unsigned PowerW = 34;  // M
  localparam int unsigned CrossW = 38;  // Q
  localparam int unsigned RecipW = 16;
  localparam int unsigned ProdW = CrossW + RecipW + 1;  // Q RM
  localparam int unsigned RatioW = 26;  // P
  localparam int unsigned ScaleW = 27;  // (P KN) >>> 16
  localparam int unsigned RateW = 29;  // (X TT) >>> 16
  localparam int unsigned FreqW = SWR_ITR_FREQ_W;
  localparam int unsigned DeltaW = SWR_ITR_FINE_F_W;
  localparam int unsigned StepW = SWR_ITR_FINE_D_W;
  localparam int unsigned FactorW = 10;  // B - 168
  localparam int unsigned MultipleW = DeltaW + 4;  // j dF for j = 0 to 8
  localparam int unsigned DriftW = DeltaW + FactorW + 2;  // dF (B - 168)
  localparam int unsigned Counts = SWR_LANES + 1;
  localparam int unsigned PowerMinBit = 14;  // m of 2^14 or more
  localparam int unsigned NormTopBit = 15;
  localparam int unsigned FirstBit = 168;
  localparam int unsigned WindowBits = 184;
  localparam int unsigned WindowShift = 19;  // 2^16 of tau16 and 2^3 samples a word
  localparam int unsigned PowerLow = 28;  // LM at m = 2^14
  localparam int unsigned IndexBits = 5;
  localparam int unsigned RatioShift = 4;  // P = Q RM >>> (LM - 4)
  localparam int unsigned ProductShift = 16;
  localparam int unsigned StepShift = 6;

  typedef logic signed [RunW-1:0] run_t;
  typedef logic signed [NormW-1:0] norm_t;
  typedef logic signed [MomentW-1:0] moment_t;
  typedef logic signed [MultipleW-1:0] multiple_t;
  typedef logic signed [DriftW-1:0] drift_t;
  typedef logic signed [FactorW-1:0] factor_t;
  typedef logic signed [StepW-1:0] step_t;

  // WINDOW
  // U and KN follow the sector's tau, which loads with its sos word, at least two cycles
  // before word 2.
  logic [       WordW-1:0] last_q;
  logic [       WordW-1:0] weight_q;  // U - 2
  logic [SWR_ITR_KN_W-1:0] kn_q;
  logic [SWR_ITR_KN_W-1:0] kn_c;

  swr_itr_kn u_kn (
      .words(last_q - WordW'(1)),
      .kn   (kn_c)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_q   <= '0;
      weight_q <= '0;
      kn_q     <= '0;
    end else begin
      last_q <= WordW'(((TAU_W + 8)'(fine_tau) * (TAU_W + 8)'(WindowBits)) >> WindowShift) -
          WordW'(1);
      weight_q <= last_q - WordW'(2);
      kn_q <= kn_c;
    end
  end

  assign fine_last = last_q;

  // RUNNING SUMS
  // Word v's S is in the correlator's accumulator in the third cycle after the word enters.
  logic [2:0] word_d_q;
  logic [2:0] first_d_q;
  logic [2:0] last_d_q;
  logic       erased_q;
  run_t [1:0] run_q;  // T up to the word before

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_d_q  <= '0;
      first_d_q <= '0;
      last_d_q  <= '0;
      erased_q  <= 1'b0;
    end else if (fine_clear) begin
      word_d_q  <= '0;
      first_d_q <= '0;
      last_d_q  <= '0;
      erased_q  <= 1'b0;
    end else begin
      word_d_q  <= {word_d_q[1:0], fine_word};
      first_d_q <= {first_d_q[1:0], fine_word_first};
      last_d_q  <= {last_d_q[1:0], fine_word_last};
      if (fine_word_erase) begin
        erased_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= '0;
    end else if (word_d_q[2]) begin
      for (int i = 0; i < 2; i++) begin
        run_q[i] <= first_d_q[2] ? run_t'(fine_sum[i]) : run_q[i] + run_t'(fine_sum[i]);
      end
    end
  end

  // LOAD OF THE FEED-FORWARD FREQUENCY
  logic                    loaded_q;
  logic signed [FreqW-1:0] first_freq_q;  // f1

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded_q     <= 1'b0;
      first_freq_q <= '0;
    end else begin
      if (fine_clear) begin
        loaded_q <= 1'b0;
      end else if (nco_ff_load) begin
        loaded_q <= 1'b1;
      end
      if (nco_ff_load) begin
        first_freq_q <= nco_freq;
      end
    end
  end

  // NORMALIZATION
  // r of one part, from the leading one of its magnitude. The magnitude of -2^23 is read
  // as unsigned, so it keeps its leading one.
  function automatic logic [ShiftW-1:0] part_shift(input swr_itr_window_t value);
    logic [SumW-1:0] magnitude;
    magnitude = value[SumW-1] ? SumW'(-value) : SumW'(value);
    for (int b = SumW - 1; b > NormTopBit; b--) begin
      if (magnitude[b]) begin
        return ShiftW'(b - NormTopBit);
      end
    end
    return '0;
  endfunction

  function automatic logic part_large(input swr_itr_window_t value);
    logic [SumW-1:0] magnitude;
    magnitude = value[SumW-1] ? SumW'(-value) : SumW'(value);
    return magnitude >= SumW'(1 << PowerMinBit);
  endfunction

  logic [ShiftW-1:0] shift_re_c;
  logic [ShiftW-1:0] shift_im_c;
  logic [ShiftW-1:0] shift_c;
  logic              large_c;

  assign shift_re_c = part_shift(fine_sum[0]);
  assign shift_im_c = part_shift(fine_sum[1]);
  assign shift_c    = (shift_re_c > shift_im_c) ? shift_re_c : shift_im_c;
  assign large_c    = part_large(fine_sum[0]) || part_large(fine_sum[1]);

  // C = (N + 1) S - 2 T, where T still lacks the last word's S, is (U - 2) S - 2 T here.
  // Both wrap at 28 bits, inside which C lies.
  logic               norm_valid_q;
  logic  [ShiftW-1:0] shift_q;
  norm_t [       1:0] norm_q;  // s
  run_t  [       1:0] moment_q;  // C

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      norm_valid_q <= 1'b0;
    end else if (fine_clear) begin
      norm_valid_q <= 1'b0;
    end else begin
      norm_valid_q <= last_d_q[2] && large_c && !erased_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_q  <= '0;
      norm_q   <= '0;
      moment_q <= '0;
    end else if (last_d_q[2]) begin
      shift_q <= shift_c;
      for (int i = 0; i < 2; i++) begin
        norm_q[i]   <= norm_t'(fine_sum[i] >>> shift_c);
        moment_q[i] <= run_t'($signed({1'b0, weight_q}) * fine_sum[i]) - (run_q[i] <<< 1);
      end
    end
  end

  // POWER AND SCALED MOMENT
  function automatic moment_t sat_moment(input run_t value);
    if (value > run_t'((1 << (MomentW - 1)) - 1)) begin
      return moment_t'((1 << (MomentW - 1)) - 1);
    end else if (value < -run_t'(1 << (MomentW - 1))) begin
      return -moment_t'(1 << (MomentW - 1));
    end
    return moment_t'(value);
  endfunction

  logic                 power_valid_q;
  logic    [PowerW-1:0] power_q;  // M
  moment_t [       1:0] scaled_q;  // c

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      power_valid_q <= 1'b0;
      power_q       <= '0;
      scaled_q      <= '0;
    end else begin
      power_valid_q <= norm_valid_q && !fine_clear;
      if (norm_valid_q) begin
        power_q <= PowerW'(norm_q[0] * norm_q[0]) + PowerW'(norm_q[1] * norm_q[1]);
        for (int i = 0; i < 2; i++) begin
          scaled_q[i] <= sat_moment(moment_q[i] >>> shift_q);
        end
      end
    end
  end

  // RECIPROCAL OF M AND THE CROSS PRODUCT
  // With m of 2^14 or more, M lies in [2^28, 2^33], so its leading one LM is 28 + lead.
  logic        [          2:0] lead_c;
  logic        [IndexBits-1:0] index_c;
  logic                        cross_valid_q;
  logic        [          2:0] lead_q;
  logic        [   RecipW-1:0] recip_q;  // RM
  logic signed [   CrossW-1:0] cross_q;  // Q

  always_comb begin
    lead_c = '0;
    for (int b = PowerLow + 1; b < PowerW; b++) begin
      if (power_q[b]) begin
        lead_c = 3'(b - PowerLow);
      end
    end
    index_c = IndexBits'(power_q >> (6'(PowerLow - IndexBits) + 6'(lead_c)));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cross_valid_q <= 1'b0;
      lead_q        <= '0;
      recip_q       <= '0;
      cross_q       <= '0;
    end else begin
      cross_valid_q <= power_valid_q && !fine_clear;
      if (power_valid_q) begin
        lead_q  <= lead_c;
        recip_q <= swr_itr_recip_power(index_c);
        cross_q <= CrossW'(scaled_q[1] * norm_q[0]) - CrossW'(scaled_q[0] * norm_q[1]);
      end
    end
  end

  // RATIO P = Q / M IN 2^-20
  logic signed [ ProdW-1:0] prod_q;  // Q RM
  logic                     prod_valid_q;
  logic signed [ ProdW-1:0] ratio_shifted_c;
  logic signed [RatioW-1:0] ratio_q;
  logic                     ratio_valid_q;

  assign ratio_shifted_c = prod_q >>> (6'(PowerLow - RatioShift) + 6'(lead_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prod_valid_q  <= 1'b0;
      ratio_valid_q <= 1'b0;
      prod_q        <= '0;
      ratio_q       <= '0;
    end else begin
      prod_valid_q  <= cross_valid_q && !fine_clear;
      ratio_valid_q <= prod_valid_q && !fine_clear;
      if (cross_valid_q) begin
        prod_q <= ProdW'(cross_q) * $signed({1'b0, recip_q});
      end
      if (prod_valid_q) begin
        if (ratio_shifted_c > ProdW'((1 << (RatioW - 1)) - 1)) begin
          ratio_q <= RatioW'((1 << (RatioW - 1)) - 1);
        end else if (ratio_shifted_c < -ProdW'(1 << (RatioW - 1))) begin
          ratio_q <= -RatioW'(1 << (RatioW - 1));
        end else begin
          ratio_q <= RatioW'(ratio_shifted_c);
        end
      end
    end
  end

  // FREQUENCY f2 AND THE STEP dF
  localparam int unsigned ScaleProdW = RatioW + SWR_ITR_KN_W + 1;
  localparam int unsigned RateProdW = ScaleW + SWR_ITR_TT_W + 1;

  logic signed [ScaleProdW-1:0] scale_prod_c;
  logic signed [ RateProdW-1:0] rate_prod_c;
  logic signed [    ScaleW-1:0] scale_q;  // (P KN) >>> 16
  logic signed [     RateW-1:0] rate_q;  // -f2 before the clip
  logic                         scale_valid_q;
  logic                         rate_valid_q;

  assign scale_prod_c = ScaleProdW'(ratio_q) * $signed({1'b0, kn_q});
  assign rate_prod_c  = RateProdW'(scale_q) * $signed({1'b0, fine_tt});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scale_valid_q <= 1'b0;
      rate_valid_q  <= 1'b0;
      scale_q       <= '0;
      rate_q        <= '0;
    end else begin
      scale_valid_q <= ratio_valid_q && !fine_clear;
      rate_valid_q  <= scale_valid_q && !fine_clear;
      if (ratio_valid_q) begin
        scale_q <= ScaleW'(scale_prod_c >>> ProductShift);
      end
      if (scale_valid_q) begin
        rate_q <= RateW'(rate_prod_c >>> ProductShift);
      end
    end
  end

  logic signed [   RateW:0] rate_neg_c;
  logic signed [ FreqW-1:0] refined_c;  // f2
  logic                     delta_valid_q;
  logic signed [DeltaW-1:0] delta_q;  // dF
  factor_t                  first_q;  // bits of this decision less 168

  assign rate_neg_c = -(RateW + 1)'(rate_q);

  always_comb begin
    if (rate_neg_c > (RateW + 1)'((1 << (FreqW - 1)) - 1)) begin
      refined_c = FreqW'((1 << (FreqW - 1)) - 1);
    end else if (rate_neg_c < (RateW + 1)'(nco_freq_low)) begin
      refined_c = nco_freq_low;
    end else begin
      refined_c = FreqW'(rate_neg_c);
    end
  end

  // B - 168 stays far inside ten bits, since it counts at most eight bits a cycle
  // from word U on.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delta_valid_q <= 1'b0;
      delta_q       <= '0;
      first_q       <= '0;
    end else begin
      delta_valid_q <= rate_valid_q && !fine_clear;
      if (rate_valid_q) begin
        delta_q <= DeltaW'(refined_c) - DeltaW'(first_freq_q);
        first_q <= factor_t'(nco_acq_bits - swr_itr_bit_t'(FirstBit));
      end
    end
  end

  // DRIFT OF dF
  // B is the first bit of the decision after the loop registers take the steps. Two
  // decisions are still to come when the drift's product is formed, so the last stage adds
  // the multiple of the one before and takes the one of the current decision by its count.
  logic      [SWR_ITR_COUNT_W-1:0] count_q;  // instants of the last cycle's decision
  logic                            drift_valid_q;
  factor_t                         factor_q;
  drift_t                          drift_q;
  multiple_t [         Counts-1:0] multiple_q;  // j dF
  factor_t                         factor_c;

  assign factor_c = first_q + factor_t'(count_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q       <= '0;
      drift_valid_q <= 1'b0;
      factor_q      <= '0;
      drift_q       <= '0;
      multiple_q    <= '0;
    end else begin
      count_q       <= nco_count;
      drift_valid_q <= delta_valid_q && !fine_clear;
      if (delta_valid_q) begin
        factor_q <= factor_c;
        drift_q  <= drift_t'(delta_q) * drift_t'(factor_c);
        for (int j = 0; j < Counts; j++) begin
          multiple_q[j] <= multiple_t'(delta_q) * multiple_t'(j);
        end
      end
    end
  end

  // STEPS FOR EVERY COUNT OF THE DECISION
  function automatic step_t sat_step(input drift_t value);
    drift_t shifted;
    shifted = value >>> StepShift;
    if (shifted > drift_t'((1 << (StepW - 1)) - 1)) begin
      return StepW'((1 << (StepW - 1)) - 1);
    end else if (shifted < -drift_t'(1 << (StepW - 1))) begin
      return -StepW'(1 << (StepW - 1));
    end
    return StepW'(shifted);
  endfunction

  multiple_t              before_c;  // multiple of the last cycle's count
  step_t     [Counts-1:0] step_c;
  step_t                  step_pick_c;

  always_comb begin
    before_c = '0;
    for (int j = 0; j < Counts; j++) begin
      if (count_q == SWR_ITR_COUNT_W'(j)) begin
        before_c = multiple_q[j];
      end
    end
    for (int j = 0; j < Counts; j++) begin
      factor_t factor;
      drift_t  drift;
      factor = factor_q + factor_t'(count_q) + factor_t'(j);
      drift = drift_q + drift_t'(before_c) + drift_t'(multiple_q[j]);
      step_c[j] = (factor < 0) ? '0 : sat_step(drift);
    end
    step_pick_c = '0;
    for (int j = 0; j < Counts; j++) begin
      if (nco_count == SWR_ITR_COUNT_W'(j)) begin
        step_pick_c = step_c[j];
      end
    end
  end

  assign fine_valid = drift_valid_q && loaded_q;
  assign fine_phase = step_pick_c;
  assign fine_freq  = delta_q;

endmodule
