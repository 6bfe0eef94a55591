// Table builder that turns the inputs of one copy into its working table.
module swr_ddnp_build
  import swr_pkg::*;
  import swr_ddnp_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    // The control words of the copies are for the adaptation only.
    // verilator lint_off UNUSEDSIGNAL
    input  ddnp_copies_t                  copies,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                          start,
    input  logic         [SWR_BANK_W-1:0] start_bank,
    output logic                          ready,       // a start is taken in this cycle
    output logic                          idle,
    output logic                          lost,        // the start aborts a build before its swap
    output logic         [SWR_BANK_W-1:0] swap_bank,
    output logic                          swap_taps,   // taps and means
    output logic                          swap_c,
    output logic                          swap_ivar,
    output logic                          swap_lvar,
    output ddnp_work_t                    shadow
);

  localparam int unsigned PER_GROUP = SWR_PATTERNS / DDNP_GROUPS;
  localparam int unsigned SHIFT_W = 13;  // signed shift of one transition, 1/2048 T
  localparam int unsigned V_W = 14;  // shifted NRZ level, 1/2048
  localparam int unsigned X_W = 26;
  localparam int unsigned TAP_DIGITS = 5;  // radix-4 digits of a target tap
  localparam int unsigned WM_W = 18;
  localparam int unsigned C_SUM_W = 20;

  // The swaps follow the lane's reads: taps and c in its stage 2, ivar and
  // lvar in its stage 4. The build still ends a cycle after the last swap.
  localparam logic [4:0] CNT_TAPS = 5'd12;
  localparam logic [4:0] CNT_C = 5'd12;
  localparam logic [4:0] CNT_IVAR = 5'd14;
  localparam logic [4:0] CNT_LVAR = 5'd14;
  localparam logic [4:0] CNT_LAST = 5'd15;

  typedef logic signed [V_W-1:0] level_t;
  typedef logic signed [SHIFT_W-1:0] shift_t;
  typedef shift_t [6:0] sums_t;
  typedef logic signed [SWR_TGT_W-1:0] tap_t;
  typedef logic signed [X_W-1:0] x_t;
  typedef logic [SWR_LTS_CLASSES-1:0][SWR_LTS_W-1:0] est_t;

  typedef struct packed {
    logic neg;
    logic one;
    logic two;
  } digit_t;

  typedef digit_t [TAP_DIGITS-1:0] digits_t;

  typedef struct packed {
    x_t sum_bits;
    x_t carry_bits;
  } x_cs_t;

  // Weighted sums of one polarity's class estimates that a transition can take:
  // one class alone (0 to 3), or the classes that a run reaching the pattern's
  // oldest bit cannot tell apart, for a run of 1, 2 and 3 (4 to 6).
  function automatic sums_t shift_sums(input est_t est, input logic [2:0] base);
    sums_t sums;
    shift_t e[4];
    for (int r = 0; r < 4; r++) begin
      e[r] = shift_t'($signed(est[base+3'(r)]));
      sums[r] = e[r] <<< 3;
    end
    sums[4] = (e[0] <<< 2) + (e[1] <<< 1) + e[2] + e[3];
    sums[5] = (e[1] <<< 2) + (e[2] <<< 1) + (e[3] <<< 1);
    sums[6] = (e[2] <<< 2) + (e[3] <<< 2);
    return sums;
  endfunction

  // The sum that the transition into bit k-q of a pattern takes, 7 for none
  function automatic logic [2:0] shift_case(input logic [4:0] pat, input int q);
    int   run;
    logic ended;
    if (pat[q+1] == pat[q]) begin
      return 3'd7;
    end
    run   = 1;
    ended = 1'b0;
    for (int b = q + 2; b <= 4; b++) begin
      if (!ended && pat[b] == pat[q+1]) begin
        run++;
      end else begin
        ended = 1'b1;
      end
    end
    if (ended || run >= 4) begin
      return (run >= 4) ? 3'd3 : 3'(run - 1);
    end
    return 3'(run + 3);
  endfunction

  // Signed shift of the transition into bit k-q: the rising sums as they are,
  // the falling sums negated
  function automatic shift_t edge_shift(input logic [4:0] pat, input int q, input sums_t rise,
                                        input sums_t fall_neg);
    logic [2:0] which;
    which = shift_case(pat, q);
    if (which == 3'd7) begin
      return '0;
    end
    return pat[q] ? rise[which] : fall_neg[which];
  endfunction

  // Radix-4 digits of a signed tap, each -2 to 2 as sign and one or two times
  function automatic digits_t tap_digits(input tap_t tap);
    digits_t digits;
    logic [SWR_TGT_W:0] bits;
    bits = {tap, 1'b0};
    for (int k = 0; k < TAP_DIGITS; k++) begin
      digits[k].neg = bits[2*k+2];
      digits[k].one = bits[2*k+1] ^ bits[2*k];
      digits[k].two = (bits[2*k+2] && !bits[2*k+1] && !bits[2*k])
                   || (!bits[2*k+2] && bits[2*k+1] && bits[2*k]);
    end
    return digits;
  endfunction

  // A negative digit gives the complement, and its +1 goes into a row of its own.
  function automatic x_t digit_row(input digit_t digit, input level_t level, input int k);
    x_t magnitude;
    magnitude = digit.one ? x_t'(level) : (digit.two ? x_t'(level) <<< 1 : '0);
    return (digit.neg ? ~magnitude : magnitude) << (2 * k);
  endfunction

  function automatic x_t digit_ones(input digits_t digits);
    x_t ones;
    ones = '0;
    for (int k = 0; k < TAP_DIGITS; k++) begin
      ones[2*k] = digits[k].neg;
    end
    return ones;
  endfunction

  function automatic x_cs_t compress(input x_t a, input x_t b, input x_t c);
    x_cs_t out;
    out.sum_bits   = a ^ b ^ c;
    out.carry_bits = ((a & b) | (a & c) | (b & c)) << 1;
    return out;
  endfunction

  // SEQUENCE
  logic                    running;
  logic [             4:0] count;
  logic [  SWR_BANK_W-1:0] bank;
  logic [   SWR_BANKS-1:0] bank_hot;  // the same bank, one-hot for the copy selects
  logic [ DDNP_GROUPS-1:0] group_hot;  // count[2:0], one-hot for the pattern selects
  logic                    count_zero;  // count is 0, for the target and estimate selects
  logic                    issue;
  logic [DDNP_GROUP_W-1:0] group_b0;

  assign ready     = !running || count < CNT_TAPS || count == CNT_LAST;
  assign idle      = !running;
  assign lost      = start && running && count < CNT_TAPS;
  assign issue     = running && count < 5'(DDNP_GROUPS);
  assign group_b0  = DDNP_GROUP_W'(count);
  assign swap_bank = bank;
  assign swap_taps = running && count == CNT_TAPS;
  assign swap_c    = running && count == CNT_C;
  assign swap_ivar = running && count == CNT_IVAR;
  assign swap_lvar = running && count == CNT_LVAR;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running    <= 1'b0;
      count      <= '0;
      bank       <= '0;
      bank_hot   <= SWR_BANKS'(1);
      group_hot  <= DDNP_GROUPS'(1);
      count_zero <= 1'b1;
    end else if (start && ready) begin
      running     <= 1'b1;
      count       <= '0;
      group_hot   <= DDNP_GROUPS'(1);
      count_zero  <= 1'b1;
      bank        <= start_bank;
      bank_hot[0] <= start_bank != 2'd1 && start_bank != 2'd2;
      bank_hot[1] <= start_bank == 2'd1;
      bank_hot[2] <= start_bank == 2'd2;
    end else if (running) begin
      running    <= count != CNT_LAST;
      count      <= count + 5'd1;
      group_hot  <= {group_hot[DDNP_GROUPS-2:0], group_hot[DDNP_GROUPS-1]};
      count_zero <= 1'b0;
    end
  end

  // B0: SHIFTED LEVELS
  swr_ddnp_entry_t [SWR_PATTERNS-1:0]                entry_b0;
  logic            [SWR_TGT_TAPS-1:0][SWR_TGT_W-1:0] tgt_first;
  logic            [SWR_TGT_TAPS-1:0][SWR_TGT_W-1:0] tgt_kept;
  logic            [SWR_TGT_TAPS-1:0][SWR_TGT_W-1:0] tgt_b0;
  est_t                                              est_first;
  est_t                                              est_kept;
  est_t                                              est_b0;
  level_t                                            level_d   [PER_GROUP] [5];

  logic                                              valid_b1;
  logic            [DDNP_GROUP_W-1:0]                group_b1;
  digits_t                                           g1_b1;
  digits_t                                           g2_b1;
  level_t                                            level_b1  [PER_GROUP] [5];
  logic signed     [  DDNP_RES_W-1:0]                res_b1    [PER_GROUP] [3];
  ddnp_taps_t                                        taps_b1   [PER_GROUP];

  // The sums come from the estimates alone, and the group only picks among
  // them. shift[q+1] is the shift of the transition into bit k-q, zero outside
  // the pattern.
  always_comb begin
    logic [4:0] pat;
    logic [4:0] bits;
    sums_t rise;
    sums_t fall;
    sums_t fall_neg;
    shift_t shift[6];
    entry_b0  = '0;
    tgt_first = '0;
    est_first = '0;
    for (int b = 0; b < SWR_BANKS; b++) begin
      if (bank_hot[b]) begin
        entry_b0  = entry_b0 | copies[b].entry;
        tgt_first = tgt_first | copies[b].tgt;
        est_first = est_first | copies[b].est;
      end
    end
    tgt_b0 = count_zero ? tgt_first : tgt_kept;
    est_b0 = count_zero ? est_first : est_kept;
    rise   = shift_sums(est_b0, 3'd0);
    fall   = shift_sums(est_b0, 3'd4);
    for (int k = 0; k < 7; k++) begin
      fall_neg[k] = -fall[k];
    end
    for (int j = 0; j < PER_GROUP; j++) begin
      bits = '0;
      for (int q = 0; q < 6; q++) begin
        shift[q] = '0;
      end
      for (int g = 0; g < DDNP_GROUPS; g++) begin
        pat = 5'(PER_GROUP * g + j);
        if (group_hot[g]) begin
          bits = bits | pat;
          for (int q = 0; q < 4; q++) begin
            shift[q+1] = shift[q+1] | edge_shift(pat, q, rise, fall_neg);
          end
        end
      end
      for (int q = 0; q < 5; q++) begin
        level_d[j][q] = (bits[q] ? V_W'(2048) : -V_W'(2048)) - V_W'(shift[q+1]) - V_W'(shift[q]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_b1 <= 1'b0;
    end else begin
      valid_b1 <= issue;
    end
  end

  // The target and estimates are taken with the first group and kept for the
  // others. A boundary during the issue would otherwise leave a table built from
  // two sets of estimates.
  always_ff @(posedge clk) begin
    if (issue && count_zero) begin
      tgt_kept <= tgt_first;
      est_kept <= est_first;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      group_b1 <= group_b0;
      g1_b1    <= tap_digits(tap_t'(tgt_b0[0]));
      g2_b1    <= tap_digits(tap_t'(tgt_b0[1]));
      level_b1 <= level_d;
      for (int j = 0; j < PER_GROUP; j++) begin
        res_b1[j][0]  <= entry_b0[PER_GROUP*group_b0+j].m0;
        res_b1[j][1]  <= entry_b0[PER_GROUP*group_b0+j].m1;
        res_b1[j][2]  <= entry_b0[PER_GROUP*group_b0+j].m2;
        taps_b1[j].w1 <= entry_b0[PER_GROUP*group_b0+j].w1;
        taps_b1[j].w2 <= entry_b0[PER_GROUP*group_b0+j].w2;
      end
    end
  end

  // SHADOW FIELDS COPIED STRAIGHT FROM THE ENTRIES
  always_ff @(posedge clk) begin
    if (issue) begin
      for (int j = 0; j < PER_GROUP; j++) begin
        shadow.taps[PER_GROUP*group_b0+j].w1 <= entry_b0[PER_GROUP*group_b0+j].w1;
        shadow.taps[PER_GROUP*group_b0+j].w2 <= entry_b0[PER_GROUP*group_b0+j].w2;
        shadow.ivar[PER_GROUP*group_b0+j]    <= entry_b0[PER_GROUP*group_b0+j].ivar;
        shadow.lvar[PER_GROUP*group_b0+j]    <= entry_b0[PER_GROUP*group_b0+j].lvar;
      end
    end
  end

  // B1: TARGET PRODUCTS
  // The level's own term and both target products of a mean leave the stage as
  // one carry-save pair with the rounding constant added in, so the carry chain
  // is taken in B2 together with the residual.
  x_cs_t                          x_d      [PER_GROUP] [3];

  logic                           valid_b2;
  logic        [DDNP_GROUP_W-1:0] group_b2;
  x_cs_t                          x_b2     [PER_GROUP] [3];
  logic signed [  DDNP_RES_W-1:0] res_b2   [PER_GROUP] [3];
  ddnp_taps_t                     taps_b2  [PER_GROUP];

  always_comb begin
    x_t rows[13];
    x_cs_t first[4];
    x_cs_t second[3];
    x_cs_t third[2];
    x_cs_t fourth;
    for (int j = 0; j < PER_GROUP; j++) begin
      for (int m = 0; m < 3; m++) begin
        rows[0] = x_t'(level_b1[j][m]) <<< 8;
        for (int k = 0; k < TAP_DIGITS; k++) begin
          rows[1+k] = digit_row(g1_b1[k], level_b1[j][m+1], k);
          rows[1+TAP_DIGITS+k] = digit_row(g2_b1[k], level_b1[j][m+2], k);
        end
        rows[11]  = digit_ones(g1_b1) | x_t'(4096);
        rows[12]  = digit_ones(g2_b1);
        first[0]  = compress(rows[0], rows[1], rows[2]);
        first[1]  = compress(rows[3], rows[4], rows[5]);
        first[2]  = compress(rows[6], rows[7], rows[8]);
        first[3]  = compress(rows[9], rows[10], rows[11]);
        second[0] = compress(first[0].sum_bits, first[0].carry_bits, first[1].sum_bits);
        second[1] = compress(first[1].carry_bits, first[2].sum_bits, first[2].carry_bits);
        second[2] = compress(first[3].sum_bits, first[3].carry_bits, rows[12]);
        third[0]  = compress(second[0].sum_bits, second[0].carry_bits, second[1].sum_bits);
        third[1]  = compress(second[1].carry_bits, second[2].sum_bits, second[2].carry_bits);
        fourth    = compress(third[0].sum_bits, third[0].carry_bits, third[1].sum_bits);
        x_d[j][m] = compress(fourth.sum_bits, fourth.carry_bits, third[1].carry_bits);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_b2 <= 1'b0;
    end else begin
      valid_b2 <= valid_b1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_b1) begin
      group_b2 <= group_b1;
      res_b2   <= res_b1;
      taps_b2  <= taps_b1;
      x_b2     <= x_d;
    end
  end

  // B2: EFFECTIVE MEANS
  // The sum is exact modulo 2^26, because every mean before the shift lies
  // well inside that range.
  ddnp_mean_t                    mean_d   [PER_GROUP] [3];

  logic                          valid_b3;
  logic       [DDNP_GROUP_W-1:0] group_b3;
  ddnp_mean_t                    mean_b3  [PER_GROUP] [3];
  ddnp_taps_t                    taps_b3  [PER_GROUP];

  always_comb begin
    x_t                     sum;
    logic signed [X_W-14:0] rounded;
    for (int j = 0; j < PER_GROUP; j++) begin
      for (int m = 0; m < 3; m++) begin
        sum     = x_b2[j][m].sum_bits + x_b2[j][m].carry_bits + (x_t'(res_b2[j][m]) <<< 13);
        rounded = (X_W - 13)'(sum >>> 13);
        if (rounded > 511) begin
          mean_d[j][m] = 10'sd511;
        end else if (rounded < -512) begin
          mean_d[j][m] = -10'sd512;
        end else begin
          mean_d[j][m] = DDNP_MEAN_W'(rounded);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_b3 <= 1'b0;
    end else begin
      valid_b3 <= valid_b2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_b2) begin
      group_b3 <= group_b2;
      mean_b3  <= mean_d;
      taps_b3  <= taps_b2;
      for (int j = 0; j < PER_GROUP; j++) begin
        for (int m = 0; m < 3; m++) begin
          shadow.mean[PER_GROUP*group_b2+j][m] <= mean_d[j][m];
        end
      end
    end
  end

  // B3: PREDICTOR PRODUCTS
  // The taps come down the pipeline with their group, so the products do not
  // wait for a select of the shadow table by group.
  logic                           valid_b4;
  logic        [DDNP_GROUP_W-1:0] group_b4;
  ddnp_mean_t                     mean0_b4 [PER_GROUP];
  logic signed [        WM_W-1:0] wm_b4    [PER_GROUP] [2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_b4 <= 1'b0;
    end else begin
      valid_b4 <= valid_b3;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_b3) begin
      group_b4 <= group_b3;
      for (int j = 0; j < PER_GROUP; j++) begin
        mean0_b4[j] <= mean_b3[j][0];
        wm_b4[j][0] <= WM_W'(taps_b3[j].w1) * WM_W'(mean_b3[j][1]);
        wm_b4[j][1] <= WM_W'(taps_b3[j].w2) * WM_W'(mean_b3[j][2]);
      end
    end
  end

  // B4: WHITENED MEAN
  always_ff @(posedge clk) begin
    if (valid_b4) begin
      for (int j = 0; j < PER_GROUP; j++) begin
        shadow.c[PER_GROUP*group_b4+j] <= DDNP_C_W'(((C_SUM_W'(mean0_b4[j]) <<< 7)
            - C_SUM_W'(wm_b4[j][0]) - C_SUM_W'(wm_b4[j][1]) + C_SUM_W'(64)) >>> 7);
      end
    end
  end

endmodule
