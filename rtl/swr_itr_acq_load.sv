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
  localparam int unsigned Digits = (NormW + 1) / 2;  // radix 4

  typedef logic signed [NormW-1:0] norm_t;
  typedef logic signed [ProdFW-1:0] prod_f_t;
  typedef logic signed [ProdSW-1:0] prod_s_t;
  typedef logic [ProdSW-1:0] row_t;

  typedef swr_itr_digit_t [Digits-1:0] digits_t;

  // Radix-4 digits of a normalization value, -2 to 2, as magnitude and sign
  function automatic digits_t recode(input norm_t value);
    logic [NormW+1:0] bits;
    digits_t digits;
    bits = {value[NormW-1], value, 1'b0};
    for (int i = 0; i < Digits; i++) begin
      digits[i] = swr_itr_digit(bits[2*i+:3]);
    end
    return digits;
  endfunction

  // NORMALIZATION
  // v is clipped to the table, so a weak or turned block B gives the table's end.
  localparam int unsigned RatioW = SWR_ITR_SUM_R_W - RatioShift;

  logic signed [RatioW-1:0] ratio_top;
  logic        [       6:0] index_c;
  norm_t                    norm_c;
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
    norm_c = norm_t'({1'b0, swr_itr_ratio_norm(index_c)});
  end

  // NR is held as the radix-4 digits of the four products, recoded in its own cycle,
  // because its first products can come in the next cycle. Every product has a copy
  // for each third of its rows. The copies are kept apart, so that a digit drives
  // about 13 bits of one row instead of 40 bits of two products.
  localparam int unsigned Products = 4;
  localparam int unsigned Copies = 3;
  localparam int unsigned CopyW = (ProdSW + Copies - 1) / Copies;

  (* keep *) digits_t [Products-1:0][Copies-1:0] digits_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      norm_ready_q <= 1'b0;
    end else if (load_clear) begin
      norm_ready_q <= 1'b0;
    end else if (load_ratio_done && !norm_ready_q) begin
      norm_ready_q <= 1'b1;
    end
  end

  // The frequency's products take -NR, the step's NR
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      digits_q <= '0;
    end else if (load_ratio_done && !norm_ready_q && !load_clear) begin
      for (int c = 0; c < Copies; c++) begin
        digits_q[0][c] <= recode(-norm_c);
        digits_q[1][c] <= recode(-norm_c);
        digits_q[2][c] <= recode(norm_c);
        digits_q[3][c] <= recode(norm_c);
      end
    end
  end

  // PRODUCTS WITH THE NORMALIZATION
  // The accumulated words and the last word are multiplied apart, so the last word's
  // sum needs no add before its product, and the load adds the two. Each product takes
  // six rows of selected multiples, which go to two in three levels, then a
  // carry-select sum. The one that completes a negated row goes into a free low bit of
  // the next row. The top digit's one has no such place, so the products with -NR take
  // it as a seventh row in a fourth level. NR is positive, so its top digit is never
  // negative.
  localparam int unsigned Rows = Digits + 1;

  // Bit b of every row takes the copy of its third
  function automatic row_t [Rows-1:0] digit_rows(input row_t value,
                                                 input digits_t [Copies-1:0] copies);
    row_t [Rows-1:0] rows;
    row_t magnitude;
    row_t negate;
    rows[Digits] = '0;
    for (int i = 0; i < Digits; i++) begin
      for (int b = 0; b < ProdSW; b++) begin
        magnitude[b] = (copies[b/CopyW][i].one && value[b]) ||
            (copies[b/CopyW][i].two && (b > 0) && value[(b+ProdSW-1)%ProdSW]);
        negate[b] = copies[b/CopyW][i].neg;
      end
      rows[i] = (magnitude ^ negate) << (2 * i);
    end
    for (int i = 0; i < Digits - 1; i++) begin
      rows[i+1][2*i] = copies[0][i].neg;
    end
    rows[Digits][2*Digits-2] = copies[0][Digits-1].neg;
    return rows;
  endfunction

  function automatic row_t [1:0] reduce(input row_t [Rows-1:0] rows, input logic top);
    row_t [3:0] level1;
    row_t [2:0] level2;
    row_t [1:0] level3;
    row_t [1:0] level4;
    level1[0] = rows[0] ^ rows[1] ^ rows[2];
    level1[1] = ((rows[0] & rows[1]) | (rows[0] & rows[2]) | (rows[1] & rows[2])) << 1;
    level1[2] = rows[3] ^ rows[4] ^ rows[5];
    level1[3] = ((rows[3] & rows[4]) | (rows[3] & rows[5]) | (rows[4] & rows[5])) << 1;
    level2[0] = level1[0] ^ level1[1] ^ level1[2];
    level2[1] = ((level1[0] & level1[1]) | (level1[0] & level1[2]) | (level1[1] & level1[2])) << 1;
    level2[2] = level1[3];
    level3[0] = level2[0] ^ level2[1] ^ level2[2];
    level3[1] = ((level2[0] & level2[1]) | (level2[0] & level2[2]) | (level2[1] & level2[2])) << 1;
    level4[0] = level3[0] ^ level3[1] ^ rows[Digits];
    level4[1] = ((level3[0] & level3[1]) | ((level3[0] | level3[1]) & rows[Digits])) << 1;
    return top ? level4 : level3;
  endfunction

  row_t [Products-1:0][Rows-1:0] rows_c;
  row_t [Products-1:0][     1:0] pair_c;
  row_t [Products-1:0]           product_c;

  assign rows_c[0] = digit_rows(row_t'(load_acc_f), digits_q[0]);
  assign rows_c[1] = digit_rows(row_t'(load_word_f), digits_q[1]);
  assign rows_c[2] = digit_rows(row_t'(load_acc_s), digits_q[2]);
  assign rows_c[3] = digit_rows(row_t'(load_word_s), digits_q[3]);

  for (genvar p = 0; p < Products; p++) begin : g_product
    assign pair_c[p] = reduce(rows_c[p], p < 2);

    swr_itr_acq_add #(
        .WIDTH(ProdSW)
    ) u_add (
        .add_a  (pair_c[p][0]),
        .add_b  (pair_c[p][1]),
        .add_sum(product_c[p])
    );
  end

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
      acc_f_q  <= prod_f_t'(product_c[0]);
      word_f_q <= prod_f_t'(product_c[1]);
      acc_s_q  <= prod_s_t'(product_c[2]);
      word_s_q <= prod_s_t'(product_c[3]);
    end
  end

  // RESULTS
  // Both stay unclipped, because the NCO's own saturation covers their range. The terms
  // of the phase are first reduced to two, and both sums are in carry-select form. The
  // step is -(a + b) - t = ~a + ~b + ((~tht << 5) | 2) + 32, so the phase is never
  // negated through a carry chain. The two sits in the low bits of the shifted phase,
  // which are zero, and the 32 enters in a second level of the reduction.
  localparam int unsigned FreqW = ProdFW + 1;
  localparam int unsigned DeltaW = ProdSW + 2;

  logic [ FreqW-1:0] freq_c;
  logic [DeltaW-1:0] delta_a;
  logic [DeltaW-1:0] delta_b;
  logic [DeltaW-1:0] delta_t;
  logic [DeltaW-1:0] delta_sum;
  logic [DeltaW-1:0] delta_carry;
  logic [DeltaW-1:0] delta_sum_2;
  logic [DeltaW-1:0] delta_carry_2;
  logic [DeltaW-1:0] delta_c;

  swr_itr_acq_add #(
      .WIDTH(FreqW)
  ) u_add_freq (
      .add_a  (FreqW'(acc_f_q)),
      .add_b  (FreqW'(word_f_q)),
      .add_sum(freq_c)
  );

  assign delta_a       = ~DeltaW'(acc_s_q);
  assign delta_b       = ~DeltaW'(word_s_q);
  assign delta_t       = (DeltaW'(~load_tht) << NormShift) | DeltaW'(2);
  assign delta_sum     = delta_a ^ delta_b ^ delta_t;
  assign delta_carry   = ((delta_a & delta_b) | (delta_a & delta_t) | (delta_b & delta_t)) << 1;
  assign delta_sum_2   = delta_sum ^ delta_carry ^ DeltaW'(1 << NormShift);
  assign delta_carry_2 = ((delta_sum & delta_carry) | ((delta_sum | delta_carry) &
                                                       DeltaW'(1 << NormShift))) << 1;

  swr_itr_acq_add #(
      .WIDTH(DeltaW)
  ) u_add_delta (
      .add_a  (delta_sum_2),
      .add_b  (delta_carry_2),
      .add_sum(delta_c)
  );

  assign load_freq       = SWR_ITR_LOAD_W'($signed(freq_c) >>> NormShift);
  assign load_delta      = SWR_ITR_LOAD_W'($signed(delta_c) >>> NormShift);
  assign load_ready      = ready_q;
  assign load_norm_ready = norm_ready_q;

endmodule
