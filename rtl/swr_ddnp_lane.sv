// One branch-metric lane, 64 radix-2 terms of a radix-4 step in six stages.
module swr_ddnp_lane
  import swr_pkg::*;
  import swr_ddnp_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  ddnp_works_t work,
    input  swr_bm_req_t det_ddnp_bm_req,
    output swr_bm_set_t ddnp_det_bm
);

  localparam int unsigned E_W = 19;
  localparam int unsigned PROD_LOW_W = 7;  // product bits below the metric's LSB

  typedef logic [DDNP_MAG_W-1:0] mag_t;
  typedef logic [DDNP_SQ_W-1:0] sq_t;
  typedef logic [DDNP_PROD_W-1:0] prod_t;
  typedef logic [DDNP_PROD_W-PROD_LOW_W-1:0] high_t;

  typedef ddnp_c_t [SWR_PATTERNS-1:0] cs_t;
  typedef logic [SWR_PATTERNS-1:0][7:0] bytes_t;

  // STAGE 1: REQUEST
  // The bank is also kept one-hot, for the table selects of stage 2.
  logic                               valid_s1;
  logic [SWR_BANK_W-1:0]              bank_s1;
  logic [ SWR_BANKS-1:0]              bank_hot_s1;
  logic [           1:0]              zero_s1;
  logic [           3:0][SWR_Y_W-1:0] y_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= det_ddnp_bm_req.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (det_ddnp_bm_req.valid) begin
      bank_s1        <= det_ddnp_bm_req.bank;
      bank_hot_s1[0] <= det_ddnp_bm_req.bank != 2'd1 && det_ddnp_bm_req.bank != 2'd2;
      bank_hot_s1[1] <= det_ddnp_bm_req.bank == 2'd1;
      bank_hot_s1[2] <= det_ddnp_bm_req.bank == 2'd2;
      zero_s1        <= det_ddnp_bm_req.zero_info;
      y_s1           <= det_ddnp_bm_req.y;
    end
  end

  // STAGE 2: TAP PRODUCTS
  // The tap digits of every bank are decoded from the table, so the bank only
  // selects decoded digits. Both digit products of a tap are registered apart
  // and added in the error sum of stage 3. The whitened means are picked here
  // too, because each table bit drives the selects of six lanes.
  ddnp_tap_pick_t [   SWR_BANKS-1:0][SWR_PATTERNS-1:0][1:0] bank_picks;
  ddnp_tap_pick_t [SWR_PATTERNS-1:0][             1:0]      picks_s1;
  ddnp_mults_t                                              mults      [         3];
  ddnp_mults_t                                              negs       [         3];
  ddnp_digits_t                                             pp1_d      [DDNP_TERMS];
  ddnp_digits_t                                             pp2_d      [DDNP_TERMS];
  cs_t                                                      c_d;

  logic                                                     valid_s2;
  logic           [  SWR_BANK_W-1:0]                        bank_s2;
  logic           [             1:0]                        zero_s2;
  logic signed    [     SWR_Y_W-1:0]                        y0_s2      [         2];
  ddnp_digits_t                                             pp1_s2     [DDNP_TERMS];
  ddnp_digits_t                                             pp2_s2     [DDNP_TERMS];
  cs_t                                                      c_s2;

  always_comb begin
    for (int b = 0; b < SWR_BANKS; b++) begin
      for (int p = 0; p < SWR_PATTERNS; p++) begin
        bank_picks[b][p][0] = ddnp_tap_pick(work[b].taps[p].w1);
        bank_picks[b][p][1] = ddnp_tap_pick(work[b].taps[p].w2);
      end
    end
    picks_s1 = '0;
    c_d      = '0;
    for (int b = 0; b < SWR_BANKS; b++) begin
      if (bank_hot_s1[b]) begin
        picks_s1 = picks_s1 | bank_picks[b];
        c_d      = c_d | work[b].c;
      end
    end
    for (int s = 0; s < 3; s++) begin
      mults[s] = ddnp_multiples(y_s1[s]);
      negs[s]  = ddnp_negated_multiples(y_s1[s]);
    end
    for (int p = 0; p < SWR_PATTERNS; p++) begin
      pp1_d[p]              = ddnp_tap_digits(picks_s1[p][0], mults[1], negs[1]);
      pp2_d[p]              = ddnp_tap_digits(picks_s1[p][1], mults[0], negs[0]);
      pp1_d[p+SWR_PATTERNS] = ddnp_tap_digits(picks_s1[p][0], mults[2], negs[2]);
      pp2_d[p+SWR_PATTERNS] = ddnp_tap_digits(picks_s1[p][1], mults[1], negs[1]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      bank_s2  <= bank_s1;
      zero_s2  <= zero_s1;
      y0_s2[0] <= y_s1[2];
      y0_s2[1] <= y_s1[3];
      pp1_s2   <= pp1_d;
      pp2_s2   <= pp2_d;
      c_s2     <= c_d;
    end
  end

  // STAGE 3: WHITENED ERROR
  mag_t                  mag_d    [DDNP_TERMS];

  logic                  valid_s3;
  logic [SWR_BANK_W-1:0] bank_s3;
  logic [           1:0] zero_s3;
  mag_t                  mag_s3   [DDNP_TERMS];

  always_comb begin
    logic signed [E_W-1:0] err_sum;
    logic signed [E_W-8:0] err_round;
    for (int t = 0; t < DDNP_TERMS; t++) begin
      err_sum = (E_W'(y0_s2[t/SWR_PATTERNS]) <<< 7)
              - (E_W'(pp1_s2[t].high) <<< 4) - E_W'(pp1_s2[t].low)
              - (E_W'(pp2_s2[t].high) <<< 4) - E_W'(pp2_s2[t].low)
              - (E_W'($signed(c_s2[t%SWR_PATTERNS])) <<< 5);
      err_round = (E_W - 7)'((err_sum + E_W'(64)) >>> 7);
      if (err_round > 127) begin
        mag_d[t] = 7'd127;
      end else if (err_round < -127) begin
        mag_d[t] = 7'd127;
      end else if (err_round < 0) begin
        mag_d[t] = DDNP_MAG_W'(-err_round);
      end else begin
        mag_d[t] = DDNP_MAG_W'(err_round);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      bank_s3 <= bank_s2;
      zero_s3 <= zero_s2;
      mag_s3  <= mag_d;
    end
  end

  // STAGE 4: SQUARE
  // ivar and lvar are picked and registered here for stage 5, so the multiply
  // starts from flops and not from the copy mux.
  bytes_t       ivar_d;
  bytes_t       lvar_d;
  logic         valid_s4;
  logic   [1:0] zero_s4;
  sq_t          sq_s4    [DDNP_TERMS];
  bytes_t       ivar_s4;
  bytes_t       lvar_s4;

  always_comb begin
    case (bank_s3)
      2'd1: begin
        ivar_d = work[1].ivar;
        lvar_d = work[1].lvar;
      end
      2'd2: begin
        ivar_d = work[2].ivar;
        lvar_d = work[2].lvar;
      end
      default: begin
        ivar_d = work[0].ivar;
        lvar_d = work[0].lvar;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
    end else begin
      valid_s4 <= valid_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      zero_s4 <= zero_s3;
      ivar_s4 <= ivar_d;
      lvar_s4 <= lvar_d;
      for (int t = 0; t < DDNP_TERMS; t++) begin
        sq_s4[t] <= DDNP_SQ_W'(mag_s3[t]) * DDNP_SQ_W'(mag_s3[t]);
      end
    end
  end

  // STAGE 5: INVERSE VARIANCE AND LOG-VARIANCE
  // The product leaves the stage in carry-save form with lvar and the rounding
  // constant added in, so the stage ends after the row compression and the
  // carry chain moves into stage 6. Of the seven bits that the rounding drops,
  // only their carry out is kept.
  typedef struct packed {
    prod_t sum_bits;
    prod_t carry_bits;
  } prod_cs_t;

  function automatic prod_cs_t compress(input prod_t a, input prod_t b, input prod_t c);
    prod_cs_t out;
    out.sum_bits   = a ^ b ^ c;
    out.carry_bits = ((a & b) | (a & c) | (b & c)) << 1;
    return out;
  endfunction

  logic           low_d    [DDNP_TERMS];
  prod_cs_t       prod_d   [DDNP_TERMS];

  logic           valid_s5;
  logic     [1:0] zero_s5;
  high_t          sum_s5   [DDNP_TERMS];
  high_t          carry_s5 [DDNP_TERMS];
  logic           low_s5   [DDNP_TERMS];

  always_comb begin
    prod_t rows[9];
    prod_cs_t first[3];
    prod_cs_t second[2];
    prod_cs_t third;
    logic [PROD_LOW_W:0] low;
    for (int t = 0; t < DDNP_TERMS; t++) begin
      for (int i = 0; i < 8; i++) begin
        rows[i] = ivar_s4[t%SWR_PATTERNS][i] ? (DDNP_PROD_W'(sq_s4[t]) << i) : '0;
      end
      rows[8] = (DDNP_PROD_W'(lvar_s4[t%SWR_PATTERNS]) << PROD_LOW_W) | DDNP_PROD_W'(64);
      first[0] = compress(rows[0], rows[1], rows[2]);
      first[1] = compress(rows[3], rows[4], rows[5]);
      first[2] = compress(rows[6], rows[7], rows[8]);
      second[0] = compress(first[0].sum_bits, first[0].carry_bits, first[1].sum_bits);
      second[1] = compress(first[1].carry_bits, first[2].sum_bits, first[2].carry_bits);
      third = compress(second[0].sum_bits, second[0].carry_bits, second[1].sum_bits);
      prod_d[t] = compress(third.sum_bits, third.carry_bits, second[1].carry_bits);
      low       = (PROD_LOW_W + 1)'(prod_d[t].sum_bits[PROD_LOW_W-1:0])
                + (PROD_LOW_W + 1)'(prod_d[t].carry_bits[PROD_LOW_W-1:0]);
      low_d[t] = low[PROD_LOW_W];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s5 <= 1'b0;
    end else begin
      valid_s5 <= valid_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s4) begin
      zero_s5 <= zero_s4;
      for (int t = 0; t < DDNP_TERMS; t++) begin
        sum_s5[t]   <= prod_d[t].sum_bits[DDNP_PROD_W-1:PROD_LOW_W];
        carry_s5[t] <= prod_d[t].carry_bits[DDNP_PROD_W-1:PROD_LOW_W];
        low_s5[t]   <= low_d[t];
      end
    end
  end

  // STAGE 6: RADIX-4 SUM
  // The sums are taken modulo the high part's width, which holds every metric
  // before saturation.
  logic        [SWR_BM_W-1:0] bm2_d [DDNP_TERMS];
  swr_bm_set_t                bm4_d;

  always_comb begin
    high_t                 total;
    logic  [SWR_BM4_W-1:0] older;
    logic  [SWR_BM4_W-1:0] newer;
    for (int t = 0; t < DDNP_TERMS; t++) begin
      total    = sum_s5[t] + carry_s5[t] + high_t'(low_s5[t]);
      bm2_d[t] = (32'(total) > DDNP_BM_MAX) ? SWR_BM_W'(DDNP_BM_MAX) : SWR_BM_W'(total);
    end
    for (int i = 0; i < 64; i++) begin
      older    = zero_s5[0] ? '0 : SWR_BM4_W'(bm2_d[i>>1]);
      newer    = zero_s5[1] ? '0 : SWR_BM4_W'(bm2_d[SWR_PATTERNS+(i&31)]);
      bm4_d[i] = older + newer;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s5) begin
      ddnp_det_bm <= bm4_d;
    end
  end

endmodule
