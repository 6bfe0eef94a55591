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
  logic [SWR_ITR_KN_W-1:0] kn_c;

  // KN is held as radix-4 digits, -2 to 2 as magnitude and sign, with a kept copy for
  // each third of the scale's row bits, so a digit drives about 15 bits.
  localparam int unsigned KnDigits = SWR_ITR_KN_W / 2 + 1;
  localparam int unsigned ScaleProdW = RatioW + SWR_ITR_KN_W + 1;
  localparam int unsigned ScaleCopies = 3;
  localparam int unsigned ScaleCopyW = (ScaleProdW + ScaleCopies - 1) / ScaleCopies;

  typedef swr_itr_digit_t [KnDigits-1:0] kn_digits_t;

  function automatic kn_digits_t recode(input logic [SWR_ITR_KN_W-1:0] value);
    logic [2*KnDigits:0] bits;
    kn_digits_t digits;
    bits = (2 * KnDigits + 1)'({value, 1'b0});
    for (int i = 0; i < KnDigits; i++) begin
      digits[i] = swr_itr_digit(bits[2*i+:3]);
    end
    return digits;
  endfunction

  (* keep *) kn_digits_t [ScaleCopies-1:0] kn_digits_q;

  swr_itr_kn u_kn (
      .words(last_q - WordW'(1)),
      .kn   (kn_c)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_q <= '0;
      weight_q <= '0;
      kn_digits_q <= '0;
    end else begin
      last_q <= WordW'(((TAU_W + 8)'(fine_tau) * (TAU_W + 8)'(WindowBits)) >> WindowShift) -
          WordW'(1);
      weight_q <= last_q - WordW'(2);
      for (int c = 0; c < ScaleCopies; c++) begin
        kn_digits_q[c] <= recode(kn_c);
      end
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

  // Carry-save rows at the width of Q RM. Narrower sums take the low bits.
  typedef logic [ProdW-1:0] row_t;

  function automatic row_t sum3(input row_t x, input row_t y, input row_t z);
    return x ^ y ^ z;
  endfunction

  function automatic row_t carry3(input row_t x, input row_t y, input row_t z);
    return ((x & y) | (x & z) | (y & z)) << 1;
  endfunction

  function automatic row_t [1:0] compress(input row_t a, input row_t b, input row_t c,
                                          input row_t d);
    row_t [1:0] out;
    out[0] = sum3(sum3(a, b, c), carry3(a, b, c), d);
    out[1] = carry3(sum3(a, b, c), carry3(a, b, c), d);
    return out;
  endfunction

  // M is registered in carry-save form. Only its leading bits are used, in the next cycle.
  logic    [1:0][PowerW-1:0] square_re_c;  // sum and carry
  logic    [1:0][PowerW-1:0] square_im_c;
  row_t    [1:0]             power_c;
  logic                      power_valid_q;
  logic    [1:0][PowerW-1:0] power_q;  // M
  moment_t [1:0]             scaled_q;  // c

  swr_itr_acq_prod #(
      .A_W     (NormW),
      .A_SIGNED(1'b1),
      .B_W     (NormW),
      .OUT_W   (PowerW)
  ) u_square_re (
      .prod_a    (norm_q[0]),
      .prod_b    (norm_q[0]),
      .prod_sum  (square_re_c[0]),
      .prod_carry(square_re_c[1])
  );

  swr_itr_acq_prod #(
      .A_W     (NormW),
      .A_SIGNED(1'b1),
      .B_W     (NormW),
      .OUT_W   (PowerW)
  ) u_square_im (
      .prod_a    (norm_q[1]),
      .prod_b    (norm_q[1]),
      .prod_sum  (square_im_c[0]),
      .prod_carry(square_im_c[1])
  );

  assign power_c = compress(
      row_t'(square_re_c[0]), row_t'(square_re_c[1]), row_t'(square_im_c[0]), row_t'(square_im_c[1])
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      power_valid_q <= 1'b0;
      power_q       <= '0;
      scaled_q      <= '0;
    end else begin
      power_valid_q <= norm_valid_q && !fine_clear;
      if (norm_valid_q) begin
        power_q[0] <= PowerW'(power_c[0]);
        power_q[1] <= PowerW'(power_c[1]);
        for (int i = 0; i < 2; i++) begin
          scaled_q[i] <= sat_moment(moment_q[i] >>> shift_q);
        end
      end
    end
  end

  // RECIPROCAL OF M AND THE CROSS PRODUCT
  // With m of 2^14 or more, M lies in [2^28, 2^33], so its leading one LM is 28 + lead.
  // Q is registered in two parts, by the signed high bits of s and by its low byte, so
  // that each part has a short carry chain. The product with RM puts them together.
  localparam int unsigned CrossPartW = MomentW + 9;

  typedef logic signed [CrossPartW-1:0] cross_part_t;

  logic        [   PowerW-1:0] power_sum_c;
  logic        [          2:0] lead_c;
  logic        [IndexBits-1:0] index_c;
  logic signed [          8:0] high_re_c;  // s[16:8]
  logic signed [          8:0] high_im_c;
  logic signed [          8:0] low_re_c;  // s[7:0]
  logic signed [          8:0] low_im_c;
  logic                        cross_valid_q;
  logic        [          2:0] lead_q;
  logic        [   RecipW-1:0] recip_q;  // RM
  cross_part_t                 cross_high_q;  // Q = 2^8 high + low
  cross_part_t                 cross_low_q;

  swr_itr_acq_add #(
      .WIDTH(PowerW)
  ) u_power_add (
      .add_a  (power_q[0]),
      .add_b  (power_q[1]),
      .add_sum(power_sum_c)
  );

  always_comb begin
    lead_c = '0;
    for (int b = PowerLow + 1; b < PowerW; b++) begin
      if (power_sum_c[b]) begin
        lead_c = 3'(b - PowerLow);
      end
    end
    index_c = IndexBits'(power_sum_c >> (6'(PowerLow - IndexBits) + 6'(lead_c)));
  end

  assign high_re_c = norm_q[0][NormW-1:8];
  assign high_im_c = norm_q[1][NormW-1:8];
  assign low_re_c  = {1'b0, norm_q[0][7:0]};
  assign low_im_c  = {1'b0, norm_q[1][7:0]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cross_valid_q <= 1'b0;
      lead_q        <= '0;
      recip_q       <= '0;
      cross_high_q  <= '0;
      cross_low_q   <= '0;
    end else begin
      cross_valid_q <= power_valid_q && !fine_clear;
      if (power_valid_q) begin
        lead_q <= lead_c;
        recip_q <= swr_itr_recip_power(index_c);
        cross_high_q <= CrossPartW'(scaled_q[1] * high_re_c) - CrossPartW'(scaled_q[0] * high_im_c);
        cross_low_q <= CrossPartW'(scaled_q[1] * low_re_c) - CrossPartW'(scaled_q[0] * low_im_c);
      end
    end
  end

  // RATIO P = Q / M IN 2^-20
  // Q RM is registered in carry-save form and added in the cycle of the shift.
  logic        [       1:0][ProdW-9:0] prod_high_c;  // sum and carry
  logic        [       1:0][ProdW-1:0] prod_low_c;
  row_t        [       1:0]            prod_c;
  logic        [       1:0][ProdW-1:0] prod_q;  // Q RM
  logic                                prod_valid_q;
  logic        [ ProdW-1:0]            prod_sum_c;
  logic signed [ ProdW-1:0]            ratio_shifted_c;
  logic signed [RatioW-1:0]            ratio_q;
  logic                                ratio_valid_q;

  swr_itr_acq_prod #(
      .A_W     (RecipW),
      .A_SIGNED(1'b0),
      .B_W     (CrossPartW),
      .OUT_W   (ProdW - 8)
  ) u_prod_high (
      .prod_a    (recip_q),
      .prod_b    (cross_high_q),
      .prod_sum  (prod_high_c[0]),
      .prod_carry(prod_high_c[1])
  );

  swr_itr_acq_prod #(
      .A_W     (RecipW),
      .A_SIGNED(1'b0),
      .B_W     (CrossPartW),
      .OUT_W   (ProdW)
  ) u_prod_low (
      .prod_a    (recip_q),
      .prod_b    (cross_low_q),
      .prod_sum  (prod_low_c[0]),
      .prod_carry(prod_low_c[1])
  );

  assign prod_c = compress(
      prod_low_c[0], prod_low_c[1], row_t'(prod_high_c[0]) << 8, row_t'(prod_high_c[1]) << 8
  );

  swr_itr_acq_add #(
      .WIDTH(ProdW)
  ) u_prod_add (
      .add_a  (prod_q[0]),
      .add_b  (prod_q[1]),
      .add_sum(prod_sum_c)
  );

  assign ratio_shifted_c = $signed(prod_sum_c) >>> (6'(PowerLow - RatioShift) + 6'(lead_q));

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
        prod_q <= prod_c;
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
  // The scale's product takes KN's digit rows. The one that completes a negated row sits
  // in a free low bit of the next row, and the top digit is never negative, because KN
  // is unsigned. Nine rows go to two in four levels, then a carry-select sum.
  localparam int unsigned RateProdW = ScaleW + SWR_ITR_TT_W + 1;

  function automatic row_t [KnDigits-1:0] scale_rows(input logic [ScaleProdW-1:0] value,
                                                     input kn_digits_t [ScaleCopies-1:0] copies);
    row_t [  KnDigits-1:0] rows;
    logic [ScaleProdW-1:0] magnitude;
    logic [ScaleProdW-1:0] negate;
    logic [ScaleProdW-1:0] row;
    for (int i = 0; i < KnDigits; i++) begin
      for (int b = 0; b < ScaleProdW; b++) begin
        magnitude[b] = (copies[b/ScaleCopyW][i].one && value[b]) ||
            (copies[b/ScaleCopyW][i].two && (b > 0) && value[(b+ScaleProdW-1)%ScaleProdW]);
        negate[b] = copies[b/ScaleCopyW][i].neg;
      end
      row = (magnitude ^ negate) << (2 * i);
      rows[i] = row_t'(row);
    end
    for (int i = 0; i < KnDigits - 1; i++) begin
      rows[i+1][2*i] = copies[0][i].neg;
    end
    return rows;
  endfunction

  row_t        [  KnDigits-1:0] scale_rows_c;
  row_t        [           5:0] scale_level1_c;
  row_t        [           3:0] scale_level2_c;
  row_t        [           2:0] scale_level3_c;
  row_t        [           1:0] scale_level4_c;
  logic        [ScaleProdW-1:0] scale_prod_c;
  logic signed [ RateProdW-1:0] rate_prod_c;
  logic signed [    ScaleW-1:0] scale_q;  // (P KN) >>> 16
  logic signed [     RateW-1:0] rate_q;  // -f2 before the clip
  logic                         scale_valid_q;
  logic                         rate_valid_q;

  assign scale_rows_c = scale_rows(ScaleProdW'(ratio_q), kn_digits_q);

  always_comb begin
    for (int g = 0; g < 3; g++) begin
      scale_level1_c[2*g]   = sum3(scale_rows_c[3*g], scale_rows_c[3*g+1], scale_rows_c[3*g+2]);
      scale_level1_c[2*g+1] = carry3(scale_rows_c[3*g], scale_rows_c[3*g+1], scale_rows_c[3*g+2]);
    end
    scale_level2_c[0] = sum3(scale_level1_c[0], scale_level1_c[1], scale_level1_c[2]);
    scale_level2_c[1] = carry3(scale_level1_c[0], scale_level1_c[1], scale_level1_c[2]);
    scale_level2_c[2] = sum3(scale_level1_c[3], scale_level1_c[4], scale_level1_c[5]);
    scale_level2_c[3] = carry3(scale_level1_c[3], scale_level1_c[4], scale_level1_c[5]);
    scale_level3_c[0] = sum3(scale_level2_c[0], scale_level2_c[1], scale_level2_c[2]);
    scale_level3_c[1] = carry3(scale_level2_c[0], scale_level2_c[1], scale_level2_c[2]);
    scale_level3_c[2] = scale_level2_c[3];
    scale_level4_c[0] = sum3(scale_level3_c[0], scale_level3_c[1], scale_level3_c[2]);
    scale_level4_c[1] = carry3(scale_level3_c[0], scale_level3_c[1], scale_level3_c[2]);
  end

  swr_itr_acq_add #(
      .WIDTH(ScaleProdW)
  ) u_scale_add (
      .add_a  (ScaleProdW'(scale_level4_c[0])),
      .add_b  (ScaleProdW'(scale_level4_c[1])),
      .add_sum(scale_prod_c)
  );

  assign rate_prod_c = RateProdW'(scale_q) * $signed({1'b0, fine_tt});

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
        scale_q <= ScaleW'($signed(scale_prod_c) >>> ProductShift);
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
  // decisions are still to come when the drift's product is formed. That stage also takes
  // the multiple of the first by its count, and the last stage takes the one of the current
  // decision by its count.
  logic      [SWR_ITR_COUNT_W-1:0] count_q;  // instants of the last cycle's decision
  logic                            drift_valid_q;
  factor_t                         factor_q;  // B - 168 less the current decision's count
  drift_t                          drift_q;
  multiple_t                       before_q;  // multiple of the decision before
  multiple_t [         Counts-1:0] multiple_q;  // j dF
  multiple_t [         Counts-1:0] multiple_c;
  multiple_t                       before_c;
  factor_t                         factor_c;

  assign factor_c = first_q + factor_t'(count_q);

  always_comb begin
    before_c = '0;
    for (int j = 0; j < Counts; j++) begin
      multiple_c[j] = multiple_t'(delta_q) * multiple_t'(j);
      if (nco_count == SWR_ITR_COUNT_W'(j)) begin
        before_c = multiple_c[j];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q       <= '0;
      drift_valid_q <= 1'b0;
      factor_q      <= '0;
      drift_q       <= '0;
      before_q      <= '0;
      multiple_q    <= '0;
    end else begin
      count_q       <= nco_count;
      drift_valid_q <= delta_valid_q && !fine_clear;
      if (delta_valid_q) begin
        factor_q   <= factor_c + factor_t'(nco_count);
        drift_q    <= drift_t'(delta_q) * drift_t'(factor_c);
        before_q   <= before_c;
        multiple_q <= multiple_c;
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

  // The steps are kept as nets ahead of the pick, because the count arrives late in the
  // cycle and only the pick should follow it.
  (* keep *) step_t [Counts-1:0] step_c;
  step_t step_pick_c;

  always_comb begin
    for (int j = 0; j < Counts; j++) begin
      factor_t factor;
      drift_t  drift;
      factor = factor_q + factor_t'(j);
      drift = drift_q + drift_t'(before_q) + drift_t'(multiple_q[j]);
      step_c[j] = (factor < 0) ? '0 : sat_step(drift);
    end
  end

  always_comb begin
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
