// Adaptation of the DDNP entries from the decision stream, with variance votes on every bit.
module swr_ddnp_adapt
  import swr_pkg::*;
  import swr_ddnp_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    // Only the markers, the decisions and the samples are used, and an LLR only
    // for being nonzero.
    // verilator lint_off UNUSEDSIGNAL
    input  swr_dec_word_t                      det_dec_word,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                               load,
    input  logic            [  SWR_BANK_W-1:0] load_bank,
    input  ddnp_copies_t                       copies,
    input  ddnp_all_fracs_t                    fracs,
    input  ddnp_works_t                        works,
    output logic            [SWR_PATTERNS-1:0] adapt_write,
    output logic            [  SWR_BANK_W-1:0] adapt_bank,
    output swr_ddnp_entry_t [SWR_PATTERNS-1:0] adapt_entry,
    output ddnp_fracs_t                        adapt_frac,
    output logic                               adapt_change,
    output swr_close_t                         adapt_done,
    output logic                               adapt_done_snap
);

  localparam int unsigned N_W = 11;
  localparam int unsigned WN_W = 19;
  localparam int unsigned E13_W = 21;
  localparam int unsigned E6_W = E13_W - 7;
  localparam int unsigned MAG_W = 8;
  localparam int unsigned SUM_W = 5;  // -8 to +8
  localparam int unsigned MEDIAN = 14906;  // 0.4549 in units of 2^-15

  localparam logic [31:0] LFSR_SEED = 32'h0000_0001;

  typedef logic signed [N_W-1:0] n_t;
  typedef logic [MAG_W-1:0] mag_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic [SWR_LANES-1:0][4:0] lane_patterns_t;

  // VOTE LIMITS
  // A bit votes up when e6^2 ivar is below the median. Since e6^2 ivar never
  // equals it for an 8-bit ivar, the vote is up exactly when the clamped
  // magnitude of e6 is at most the largest root below median / ivar, so no
  // product is needed. Computed at elaboration.
  typedef mag_t vote_limits_t[1<<DDNP_VAR_W];

  function automatic vote_limits_t largest_roots();
    vote_limits_t limits;
    for (int unsigned v = 0; v < (1 << DDNP_VAR_W); v++) begin
      limits[v] = '0;
      for (int unsigned r = 1; r < (1 << MAG_W); r++) begin
        if (r * r * v < MEDIAN) begin
          limits[v] = MAG_W'(r);
        end
      end
    end
    return limits;
  endfunction

  localparam vote_limits_t VOTE_LIMIT = largest_roots();

  function automatic logic [7:0] log_variance(input logic [7:0] ivar);
    logic [ 2:0] lead;
    logic [ 2:0] fraction;
    logic [ 8:0] table_value;
    logic [11:0] scaled;
    lead = '0;
    for (int b = 0; b < 8; b++) begin
      if (ivar[b]) begin
        lead = 3'(b);
      end
    end
    fraction = 3'((ivar << (3'd7 - lead)) >> 4);
    case (fraction)
      3'd0:    table_value = 9'd0;
      3'd1:    table_value = 9'd60;
      3'd2:    table_value = 9'd114;
      3'd3:    table_value = 9'd163;
      3'd4:    table_value = 9'd208;
      3'd5:    table_value = 9'd249;
      3'd6:    table_value = 9'd287;
      default: table_value = 9'd322;
    endcase
    scaled = 12'(4'd8 - 4'(lead)) * 12'd355 - 12'(table_value) + 12'd16;
    return 8'(scaled >> 5);
  endfunction

  // LOG-VARIANCE ONE STEP AWAY
  // A step moves ivar by at most one, so lvar is looked up for ivar + 1 and
  // ivar - 1 from the entry as it stands, beside the fraction sum instead of
  // after it. Computed at elaboration.
  typedef logic [7:0] lvar_table_t[1<<DDNP_VAR_W];

  function automatic lvar_table_t log_variance_beside(input int step);
    lvar_table_t values;
    for (int v = 0; v < (1 << DDNP_VAR_W); v++) begin
      int next;
      next = v + step;
      if (next < 1) begin
        next = 1;
      end else if (next > 255) begin
        next = 255;
      end
      values[v] = log_variance(8'(next));
    end
    return values;
  endfunction

  localparam lvar_table_t LVAR_UP = log_variance_beside(1);
  localparam lvar_table_t LVAR_DOWN = log_variance_beside(-1);

  function automatic logic signed [1:0] sign_of(input logic signed [E13_W-1:0] value);
    if (value > 0) begin
      return 2'sd1;
    end else if (value < 0) begin
      return -2'sd1;
    end
    return 2'sd0;
  endfunction

  function automatic logic signed [7:0] step8(input logic signed [7:0] value,
                                              input logic signed [1:0] delta);
    if (delta == 2'sd1 && value == 8'sd127) begin
      return value;
    end
    if (delta == -2'sd1 && value == -8'sd128) begin
      return value;
    end
    return value + 8'(delta);
  endfunction

  function automatic logic dropped(input logic [SWR_BANK_W-1:0] bank, input logic load_now,
                                   input logic [SWR_BANK_W-1:0] load_to);
    return load_now && bank == load_to;
  endfunction

  // A0: WORD COUNT, HISTORY AND GATES
  logic                                             dec_valid;
  logic                                             dec_close;
  logic              [ SWR_BANK_W-1:0]              dec_bank;
  logic                                             data_word;
  logic              [            2:0]              lane;
  logic                                             history_valid;
  logic              [  SWR_LANES-1:0]              hard_last;
  logic              [  SWR_LANES-1:0][SWR_Y_W-1:0] y_last;
  logic              [  SWR_LANES-1:0]              live_last;
  logic              [           31:0]              lfsr;

  logic              [2*SWR_LANES-1:0]              bits_d;
  logic              [2*SWR_LANES-1:0][SWR_Y_W-1:0] y_d;
  logic              [2*SWR_LANES-1:0]              live_d;
  logic              [  SWR_LANES-1:0]              take_d;
  lane_patterns_t                                   pattern_d;
  // Only the shifts and enables of the bank's control word are used.
  // verilator lint_off UNUSEDSIGNAL
  swr_ddnp_ctl_par_t                                ctl_d;
  // verilator lint_on UNUSEDSIGNAL
  logic                                             gate_mean_d;
  logic                                             gate_var_d;

  assign dec_valid = det_dec_word.ctl.valid;
  assign dec_close = det_dec_word.ctl.close;
  assign dec_bank  = det_dec_word.ctl.bank;
  assign data_word = dec_valid && !det_dec_word.ctl.empty;

  always_comb begin
    bits_d = {det_dec_word.hard, hard_last};
    y_d    = {det_dec_word.y, y_last};
    for (int l = 0; l < SWR_LANES; l++) begin
      live_d[l]           = live_last[l];
      live_d[l+SWR_LANES] = det_dec_word.llr[l] != '0;
    end
    for (int l = 0; l < SWR_LANES; l++) begin
      for (int b = 0; b < 5; b++) begin
        pattern_d[l][4-b] = bits_d[SWR_LANES+l-4+b];
      end
      take_d[l] = (history_valid || l >= 4) && live_d[SWR_LANES+l] && live_d[SWR_LANES+l-1]
          && live_d[SWR_LANES+l-2];
    end
    case (dec_bank)
      2'd1: ctl_d = copies[1].ctl;
      2'd2: ctl_d = copies[2].ctl;
      default: ctl_d = copies[0].ctl;
    endcase
    gate_mean_d = (lfsr[15:0] & ((16'd1 << ctl_d.mean_shift) - 16'd1)) == '0;
    gate_var_d  = (lfsr[31:16] & ((16'd1 << ctl_d.var_shift) - 16'd1)) == '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane          <= '0;
      history_valid <= 1'b0;
      lfsr          <= LFSR_SEED;
    end else if (dec_valid && dec_close) begin
      lane          <= '0;
      history_valid <= 1'b0;
      if (data_word) begin
        lfsr <= {lfsr[30:0], lfsr[31] ^ lfsr[21] ^ lfsr[1] ^ lfsr[0]};
      end
    end else if (data_word) begin
      lane          <= lane + 3'd1;
      history_valid <= 1'b1;
      lfsr          <= {lfsr[30:0], lfsr[31] ^ lfsr[21] ^ lfsr[1] ^ lfsr[0]};
    end
  end

  always_ff @(posedge clk) begin
    if (data_word) begin
      hard_last <= det_dec_word.hard;
      y_last    <= det_dec_word.y;
      for (int l = 0; l < SWR_LANES; l++) begin
        live_last[l] <= det_dec_word.llr[l] != '0;
      end
    end
  end

  // A1: TABLE READ AND NOISE SAMPLES
  // The word's flags travel with it. A load of the word's bank drops it from
  // every stage, and the landing stage is overridden by the load in the copy.
  logic                            valid_a1;
  logic           [SWR_BANK_W-1:0] bank_a1;
  logic           [ SWR_LANES-1:0] take_a1;
  lane_patterns_t                  pattern_a1;
  logic signed    [   SWR_Y_W-1:0] y_a1       [SWR_LANES][3];
  logic           [           2:0] lane_a1;
  logic                            var_a1;
  logic                            mean_a1;
  logic                            pred_a1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_a1 <= 1'b0;
    end else begin
      valid_a1 <= data_word && !dropped(dec_bank, load, load_bank);
    end
  end

  always_ff @(posedge clk) begin
    if (data_word) begin
      bank_a1    <= dec_bank;
      take_a1    <= take_d;
      pattern_a1 <= pattern_d;
      lane_a1    <= lane;
      var_a1     <= ctl_d.var_en && gate_var_d;
      mean_a1    <= ctl_d.mean_en && gate_mean_d && take_d[lane];
      pred_a1    <= ctl_d.pred_en && gate_mean_d && take_d[lane];
      for (int l = 0; l < SWR_LANES; l++) begin
        for (int j = 0; j < 3; j++) begin
          y_a1[l][j] <= y_d[SWR_LANES+l-j];
        end
      end
    end
  end

  // The bank is selected once for the whole table, then each lane picks its
  // pattern.
  ddnp_mean_t      [SWR_PATTERNS-1:0][2:0] bank_means_a1;
  // Only the taps and the inverse variance of an entry are read here.
  // verilator lint_off UNUSEDSIGNAL
  swr_ddnp_entry_t [SWR_PATTERNS-1:0]      bank_entries_a1;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    case (bank_a1)
      2'd1: begin
        bank_means_a1   = works[1].mean;
        bank_entries_a1 = copies[1].entry;
      end
      2'd2: begin
        bank_means_a1   = works[2].mean;
        bank_entries_a1 = copies[2].entry;
      end
      default: begin
        bank_means_a1   = works[0].mean;
        bank_entries_a1 = copies[0].entry;
      end
    endcase
  end

  logic                            valid_a2;
  logic           [SWR_BANK_W-1:0] bank_a2;
  logic           [ SWR_LANES-1:0] take_a2;
  lane_patterns_t                  pattern_a2;
  logic           [           2:0] lane_a2;
  logic                            var_a2;
  logic                            mean_a2;
  logic                            pred_a2;
  n_t                              noise_a2   [SWR_LANES] [3];
  logic signed    [DDNP_TAP_W-1:0] w1_a2      [SWR_LANES];
  logic signed    [DDNP_TAP_W-1:0] w2_a2      [SWR_LANES];
  logic           [DDNP_VAR_W-1:0] ivar_a2    [SWR_LANES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_a2 <= 1'b0;
    end else begin
      valid_a2 <= valid_a1 && !dropped(bank_a1, load, load_bank);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_a1) begin
      bank_a2    <= bank_a1;
      take_a2    <= take_a1;
      pattern_a2 <= pattern_a1;
      lane_a2    <= lane_a1;
      var_a2     <= var_a1;
      mean_a2    <= mean_a1;
      pred_a2    <= pred_a1;
      for (int l = 0; l < SWR_LANES; l++) begin
        w1_a2[l]   <= bank_entries_a1[pattern_a1[l]].w1;
        w2_a2[l]   <= bank_entries_a1[pattern_a1[l]].w2;
        ivar_a2[l] <= bank_entries_a1[pattern_a1[l]].ivar;
        for (int j = 0; j < 3; j++) begin
          noise_a2[l][j] <= (N_W'(y_a1[l][j]) <<< 2) -
              N_W'($signed(bank_means_a1[pattern_a1[l]][j]));
        end
      end
    end
  end

  // A2: PREDICTOR PRODUCTS AND VOTE LIMITS
  logic                            valid_a3;
  logic           [SWR_BANK_W-1:0] bank_a3;
  logic           [ SWR_LANES-1:0] take_a3;
  lane_patterns_t                  pattern_a3;
  logic           [           2:0] lane_a3;
  logic                            var_a3;
  logic                            mean_a3;
  logic                            pred_a3;
  n_t                              noise0_a3  [SWR_LANES];
  logic signed    [      WN_W-1:0] wn_a3      [SWR_LANES] [2];
  mag_t                            limit_a3   [SWR_LANES];
  logic signed    [           1:0] sign_n_a3  [        3];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_a3 <= 1'b0;
    end else begin
      valid_a3 <= valid_a2 && !dropped(bank_a2, load, load_bank);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_a2) begin
      bank_a3    <= bank_a2;
      take_a3    <= take_a2;
      pattern_a3 <= pattern_a2;
      lane_a3    <= lane_a2;
      var_a3     <= var_a2;
      mean_a3    <= mean_a2;
      pred_a3    <= pred_a2;
      for (int l = 0; l < SWR_LANES; l++) begin
        noise0_a3[l] <= noise_a2[l][0];
        wn_a3[l][0]  <= WN_W'(w1_a2[l]) * WN_W'(noise_a2[l][1]);
        wn_a3[l][1]  <= WN_W'(w2_a2[l]) * WN_W'(noise_a2[l][2]);
        limit_a3[l]  <= VOTE_LIMIT[ivar_a2[l]];
      end
      for (int j = 0; j < 3; j++) begin
        sign_n_a3[j] <= sign_of(E13_W'(noise_a2[lane_a2][j]));
      end
    end
  end

  // A3: WHITENED ERROR AND PATTERN SELECTS
  logic signed [E13_W-1:0] e13_d[SWR_LANES];
  mag_t                    mag_d[SWR_LANES];

  always_comb begin
    for (int l = 0; l < SWR_LANES; l++) begin
      logic signed [E6_W-1:0] e6;
      e13_d[l] = (E13_W'(noise0_a3[l]) <<< 7) - E13_W'(wn_a3[l][0]) - E13_W'(wn_a3[l][1]);
      e6       = E6_W'((e13_d[l] + E13_W'(64)) >>> 7);
      if (e6 >= E6_W'(1 << MAG_W) || e6 <= -E6_W'(1 << MAG_W)) begin
        mag_d[l] = '1;
      end else if (e6 < 0) begin
        mag_d[l] = MAG_W'(-e6);
      end else begin
        mag_d[l] = MAG_W'(e6);
      end
    end
  end

  logic                                             valid_a4;
  logic        [  SWR_BANK_W-1:0]                   bank_a4;
  logic        [   SWR_LANES-1:0]                   take_a4;
  logic                                             var_a4;
  logic                                             mean_a4;
  logic                                             pred_a4;
  mag_t                                             mag_a4         [SWR_LANES];
  mag_t                                             limit_a4       [SWR_LANES];
  logic        [   SWR_LANES-1:0][SWR_PATTERNS-1:0] select_a4;
  logic        [SWR_PATTERNS-1:0]                   mean_select_a4;
  logic signed [             1:0]                   sign_n_a4      [        3];
  logic signed [             1:0]                   sign_e_a4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_a4 <= 1'b0;
    end else begin
      valid_a4 <= valid_a3 && !dropped(bank_a3, load, load_bank);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_a3) begin
      bank_a4   <= bank_a3;
      take_a4   <= take_a3;
      var_a4    <= var_a3;
      mean_a4   <= mean_a3;
      pred_a4   <= pred_a3;
      mag_a4    <= mag_d;
      limit_a4  <= limit_a3;
      sign_n_a4 <= sign_n_a3;
      sign_e_a4 <= sign_of(e13_d[lane_a3]);
      for (int l = 0; l < SWR_LANES; l++) begin
        for (int p = 0; p < SWR_PATTERNS; p++) begin
          select_a4[l][p] <= pattern_a3[l] == 5'(p);
        end
      end
      for (int p = 0; p < SWR_PATTERNS; p++) begin
        mean_select_a4[p] <= (mean_a3 || pred_a3) && pattern_a3[lane_a3] == 5'(p);
      end
    end
  end

  // A4: VOTES
  logic                                             valid_a5;
  logic        [  SWR_BANK_W-1:0]                   bank_a5;
  logic                                             var_a5;
  logic                                             mean_a5;
  logic                                             pred_a5;
  logic        [   SWR_LANES-1:0]                   up_a5;
  logic        [   SWR_LANES-1:0]                   down_a5;
  logic        [   SWR_LANES-1:0][SWR_PATTERNS-1:0] select_a5;
  logic        [SWR_PATTERNS-1:0]                   mean_select_a5;
  logic signed [             1:0]                   sign_n_a5      [3];
  logic signed [             1:0]                   sign_e_a5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_a5 <= 1'b0;
    end else begin
      valid_a5 <= valid_a4 && !dropped(bank_a4, load, load_bank);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_a4) begin
      bank_a5        <= bank_a4;
      var_a5         <= var_a4;
      mean_a5        <= mean_a4;
      pred_a5        <= pred_a4;
      select_a5      <= select_a4;
      mean_select_a5 <= mean_select_a4;
      sign_n_a5      <= sign_n_a4;
      sign_e_a5      <= sign_e_a4;
      for (int l = 0; l < SWR_LANES; l++) begin
        up_a5[l]   <= take_a4[l] && mag_a4[l] <= limit_a4[l];
        down_a5[l] <= take_a4[l] && mag_a4[l] > limit_a4[l];
      end
    end
  end

  // A5: SUM OF VOTES PER PATTERN
  sum_t                    sum_d      [SWR_PATTERNS];
  logic [SWR_PATTERNS-1:0] var_step_d;

  always_comb begin
    for (int p = 0; p < SWR_PATTERNS; p++) begin
      logic signed [1:0] vote[SWR_LANES];
      logic signed [2:0] pair[SWR_LANES/2];
      logic signed [3:0] quad[2];
      for (int l = 0; l < SWR_LANES; l++) begin
        if (select_a5[l][p] && up_a5[l]) begin
          vote[l] = 2'sd1;
        end else if (select_a5[l][p] && down_a5[l]) begin
          vote[l] = -2'sd1;
        end else begin
          vote[l] = 2'sd0;
        end
      end
      for (int i = 0; i < SWR_LANES / 2; i++) begin
        pair[i] = 3'(vote[2*i]) + 3'(vote[2*i+1]);
      end
      for (int i = 0; i < 2; i++) begin
        quad[i] = 4'(pair[2*i]) + 4'(pair[2*i+1]);
      end
      sum_d[p]      = SUM_W'(quad[0]) + SUM_W'(quad[1]);
      var_step_d[p] = var_a5 && sum_d[p] != '0;
    end
  end

  logic valid_a6;
  logic [SWR_BANK_W-1:0] bank_a6;
  logic [SWR_PATTERNS-1:0][SWR_BANKS-1:0] bank_select_a6;  // a copy per pattern to cut the fan-out
  logic mean_a6;
  logic pred_a6;
  sum_t sum_a6[SWR_PATTERNS];
  logic [SWR_PATTERNS-1:0] var_step_a6;
  logic [SWR_PATTERNS-1:0] mean_select_a6;
  logic signed [1:0] sign_n_a6[3];
  logic signed [1:0] sign_e_a6;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_a6 <= 1'b0;
    end else begin
      valid_a6 <= valid_a5 && !dropped(bank_a5, load, load_bank);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_a5) begin
      bank_a6        <= bank_a5;
      mean_a6        <= mean_a5;
      pred_a6        <= pred_a5;
      sum_a6         <= sum_d;
      var_step_a6    <= var_step_d;
      mean_select_a6 <= mean_select_a5;
      sign_n_a6      <= sign_n_a5;
      sign_e_a6      <= sign_e_a5;
      for (int p = 0; p < SWR_PATTERNS; p++) begin
        for (int b = 0; b < SWR_BANKS; b++) begin
          bank_select_a6[p][b] <= bank_a5 == SWR_BANK_W'(b);
        end
      end
    end
  end

  // A6: STEP THE CURRENT ENTRIES
  // The steps go onto the entries as they are now, so close steps of one
  // pattern all count even though the later ones read their inputs first.
  swr_ddnp_entry_t [SWR_PATTERNS-1:0] entry_now;
  ddnp_fracs_t                        frac_now;
  swr_ddnp_entry_t                    mean_now;
  swr_ddnp_entry_t                    mean_new;
  logic                               mean_step;
  logic                               mean_change;
  logic            [SWR_PATTERNS-1:0] ivar_change;

  always_comb begin
    for (int p = 0; p < SWR_PATTERNS; p++) begin
      entry_now[p] = '0;
      frac_now[p]  = '0;
      for (int b = 0; b < SWR_BANKS; b++) begin
        entry_now[p] |= bank_select_a6[p][b] ? copies[b].entry[p] : '0;
        frac_now[p] |= bank_select_a6[p][b] ? fracs[b][p] : '0;
      end
    end

    mean_now = '0;
    for (int p = 0; p < SWR_PATTERNS; p++) begin
      mean_now |= mean_select_a6[p] ? entry_now[p] : '0;
    end
    mean_new = mean_now;
    if (mean_a6) begin
      mean_new.m0 = step8(mean_now.m0, sign_n_a6[0]);
      mean_new.m1 = step8(mean_now.m1, sign_n_a6[1]);
      mean_new.m2 = step8(mean_now.m2, sign_n_a6[2]);
    end
    if (pred_a6) begin
      mean_new.w1 = step8(mean_now.w1, sign_e_a6 * sign_n_a6[1]);
      mean_new.w2 = step8(mean_now.w2, sign_e_a6 * sign_n_a6[2]);
    end
    mean_step = mean_a6 || pred_a6;
    mean_change = mean_new.w1 != mean_now.w1 || mean_new.w2 != mean_now.w2
        || mean_new.m0 != mean_now.m0 || mean_new.m1 != mean_now.m1
        || mean_new.m2 != mean_now.m2;

    // ivar_fine = min(2047, max(8, ivar_fine + sum)), taken apart: the fraction
    // plus the sum carries at most one into or out of ivar.
    for (int p = 0; p < SWR_PATTERNS; p++) begin
      logic signed [       SUM_W:0] low;
      logic                         rise;
      logic                         fall;
      logic        [DDNP_VAR_W-1:0] ivar;
      ivar = entry_now[p].ivar;
      low = (SUM_W + 1)'(frac_now[p]) + (SUM_W + 1)'(sum_a6[p]);
      rise = low >= (SUM_W + 1)'(8);
      fall = low < 0;

      adapt_entry[p] = mean_select_a6[p] ? mean_new : entry_now[p];
      adapt_entry[p].rsvd = '0;
      adapt_frac[p] = frac_now[p];
      ivar_change[p] = 1'b0;
      if (var_step_a6[p]) begin
        adapt_frac[p] = DDNP_FRAC_W'(low);
        if (ivar == '0) begin
          ivar_change[p] = 1'b1;
          adapt_entry[p].ivar = DDNP_VAR_W'(1);
          adapt_entry[p].lvar = LVAR_UP[ivar];
          if (!rise) begin
            adapt_frac[p] = '0;
          end
        end else if (rise && ivar == '1) begin
          adapt_frac[p] = '1;
        end else if (fall && ivar == DDNP_VAR_W'(1)) begin
          adapt_frac[p] = '0;
        end else if (rise) begin
          ivar_change[p] = 1'b1;
          adapt_entry[p].ivar = ivar + DDNP_VAR_W'(1);
          adapt_entry[p].lvar = LVAR_UP[ivar];
        end else if (fall) begin
          ivar_change[p] = 1'b1;
          adapt_entry[p].ivar = ivar - DDNP_VAR_W'(1);
          adapt_entry[p].lvar = LVAR_DOWN[ivar];
        end
      end
      adapt_write[p] = valid_a6 && (var_step_a6[p] || (mean_step && mean_select_a6[p]));
    end
  end

  assign adapt_bank   = bank_a6;
  assign adapt_change = valid_a6 && (|ivar_change || (mean_step && mean_change));

  // CLOSE MARKER
  // The close moves beside the stages and leaves in the landing cycle of a word
  // in its cycle. A close word carries no bits, so every step of its sector has
  // landed by then.
  localparam int unsigned DONE_STAGES = 6;

  swr_close_t                   done_q      [DONE_STAGES];
  logic       [DONE_STAGES-1:0] done_snap_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < DONE_STAGES; s++) begin
        done_q[s] <= '0;
      end
      done_snap_q <= '0;
    end else begin
      done_q[0].valid <= dec_valid && dec_close;
      done_q[0].bank  <= dec_bank;
      done_q[0].seq   <= det_dec_word.ctl.seq;
      done_snap_q[0]  <= det_dec_word.ctl.snap_en;
      for (int s = 1; s < DONE_STAGES; s++) begin
        done_q[s]      <= done_q[s-1];
        done_snap_q[s] <= done_snap_q[s-1];
      end
    end
  end

  assign adapt_done      = done_q[DONE_STAGES-1];
  assign adapt_done_snap = done_snap_q[DONE_STAGES-1];

endmodule
