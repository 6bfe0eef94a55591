// Sign-sign adaptation of the DDNP entries from the decision stream.
module swr_ddnp_adapt
  import swr_pkg::*;
  import swr_ddnp_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    // Only the markers, the decisions and the samples are used, and an LLR only
    // for being nonzero.
    // verilator lint_off UNUSEDSIGNAL
    input  swr_dec_word_t                    det_dec_word,
    // verilator lint_on UNUSEDSIGNAL
    input  ddnp_copies_t                     copies,
    input  ddnp_works_t                      works,
    output logic                             adapt_write,
    output logic            [SWR_BANK_W-1:0] adapt_bank,
    output logic            [           4:0] adapt_pattern,
    output swr_ddnp_entry_t                  adapt_entry,
    output swr_close_t                       adapt_done,
    output logic                             adapt_done_snap
);

  localparam int unsigned N_W = 11;
  localparam int unsigned WN_W = 19;
  localparam int unsigned E13_W = 21;
  localparam int unsigned E6_W = 12;
  localparam int unsigned SQ_W = 23;
  localparam int unsigned Q_W = 31;
  localparam logic [Q_W-1:0] MEDIAN = Q_W'(14906);  // 0.4549 in units of 2^-15

  localparam logic [31:0] LFSR_SEED = 32'h0000_0001;

  typedef logic signed [N_W-1:0] n_t;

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
  logic                                             take_d;
  logic              [            4:0]              pattern_d;
  // Only the shifts and enables of the bank's control word are used.
  // verilator lint_off UNUSEDSIGNAL
  swr_ddnp_ctl_par_t                                ctl_d;
  // verilator lint_on UNUSEDSIGNAL
  logic              [            3:0]              mean_shift_d;
  logic              [            3:0]              var_shift_d;
  logic                                             mean_en_d;
  logic                                             pred_en_d;
  logic                                             var_en_d;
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
    pattern_d = '0;
    for (int b = 0; b < 5; b++) begin
      pattern_d[4-b] = bits_d[SWR_LANES+32'(lane)-4+b];
    end
    take_d = data_word && history_valid && live_d[SWR_LANES+32'(lane)]
           && live_d[SWR_LANES+32'(lane)-1] && live_d[SWR_LANES+32'(lane)-2];
    case (dec_bank)
      2'd1: ctl_d = copies[1].ctl;
      2'd2: ctl_d = copies[2].ctl;
      default: ctl_d = copies[0].ctl;
    endcase
    mean_shift_d = ctl_d.mean_shift;
    var_shift_d  = ctl_d.var_shift;
    mean_en_d    = ctl_d.mean_en;
    pred_en_d    = ctl_d.pred_en;
    var_en_d     = ctl_d.var_en;
    gate_mean_d  = (lfsr[15:0] & ((16'd1 << mean_shift_d) - 16'd1)) == '0;
    gate_var_d   = (lfsr[31:16] & ((16'd1 << var_shift_d) - 16'd1)) == '0;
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

  // A1: NOISE SAMPLES
  logic                         valid_a1;
  logic        [SWR_BANK_W-1:0] bank_a1;
  logic        [           4:0] pattern_a1;
  logic                         mean_a1;
  logic                         pred_a1;
  logic                         var_a1;
  logic signed [   SWR_Y_W-1:0] y_a1       [3];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_a1 <= 1'b0;
    end else begin
      valid_a1 <= take_d;
    end
  end

  always_ff @(posedge clk) begin
    if (take_d) begin
      bank_a1    <= dec_bank;
      pattern_a1 <= pattern_d;
      mean_a1    <= mean_en_d && gate_mean_d;
      pred_a1    <= pred_en_d && gate_mean_d;
      var_a1     <= var_en_d && gate_var_d;
      for (int j = 0; j < 3; j++) begin
        y_a1[j] <= y_d[SWR_LANES+32'(lane)-j];
      end
    end
  end

  ddnp_mean_t [2:0] means_a1;
  logic signed [7:0] w1_a1;
  logic signed [7:0] w2_a1;
  logic [7:0] ivar_a1;

  // The adaptation reads the predictor taps and inverse variance of the entry.
  // verilator lint_off UNUSEDSIGNAL
  swr_ddnp_entry_t entry_a1;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    case (bank_a1)
      2'd1: begin
        means_a1 = works[1].mean[pattern_a1];
        entry_a1 = copies[1].entry[pattern_a1];
      end
      2'd2: begin
        means_a1 = works[2].mean[pattern_a1];
        entry_a1 = copies[2].entry[pattern_a1];
      end
      default: begin
        means_a1 = works[0].mean[pattern_a1];
        entry_a1 = copies[0].entry[pattern_a1];
      end
    endcase
  end

  assign w1_a1   = entry_a1.w1;
  assign w2_a1   = entry_a1.w2;
  assign ivar_a1 = entry_a1.ivar;

  logic                         valid_a2;
  logic        [SWR_BANK_W-1:0] bank_a2;
  logic        [           4:0] pattern_a2;
  logic                         mean_a2;
  logic                         pred_a2;
  logic                         var_a2;
  n_t                           noise_a2   [3];
  logic signed [           7:0] w1_a2;
  logic signed [           7:0] w2_a2;
  logic        [           7:0] ivar_a2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_a2 <= 1'b0;
    end else begin
      valid_a2 <= valid_a1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_a1) begin
      bank_a2    <= bank_a1;
      pattern_a2 <= pattern_a1;
      mean_a2    <= mean_a1;
      pred_a2    <= pred_a1;
      var_a2     <= var_a1;
      w1_a2      <= w1_a1;
      w2_a2      <= w2_a1;
      ivar_a2    <= ivar_a1;
      for (int j = 0; j < 3; j++) begin
        noise_a2[j] <= (N_W'(y_a1[j]) <<< 2) - N_W'($signed(means_a1[j]));
      end
    end
  end

  // A2: PREDICTOR PRODUCTS
  logic                         valid_a3;
  logic        [SWR_BANK_W-1:0] bank_a3;
  logic        [           4:0] pattern_a3;
  logic                         mean_a3;
  logic                         pred_a3;
  logic                         var_a3;
  n_t                           noise_a3   [3];
  logic        [           7:0] ivar_a3;
  logic signed [      WN_W-1:0] wn_a3      [2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_a3 <= 1'b0;
    end else begin
      valid_a3 <= valid_a2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_a2) begin
      bank_a3    <= bank_a2;
      pattern_a3 <= pattern_a2;
      mean_a3    <= mean_a2;
      pred_a3    <= pred_a2;
      var_a3     <= var_a2;
      noise_a3   <= noise_a2;
      ivar_a3    <= ivar_a2;
      wn_a3[0]   <= WN_W'(w1_a2) * WN_W'(noise_a2[1]);
      wn_a3[1]   <= WN_W'(w2_a2) * WN_W'(noise_a2[2]);
    end
  end

  // A3: WHITENED ERROR
  logic signed [E13_W-1:0] e13_d;
  logic signed [E13_W-8:0] e6_wide_d;

  assign e13_d = (E13_W'(noise_a3[0]) <<< 7) - E13_W'(wn_a3[0]) - E13_W'(wn_a3[1]);
  assign e6_wide_d = (E13_W - 7)'((e13_d + E13_W'(64)) >>> 7);

  logic                         valid_a4;
  logic        [SWR_BANK_W-1:0] bank_a4;
  logic        [           4:0] pattern_a4;
  logic                         mean_a4;
  logic                         pred_a4;
  logic                         var_a4;
  logic signed [           1:0] sign_n_a4  [3];
  logic signed [           1:0] sign_e_a4;
  logic signed [      E6_W-1:0] e6_a4;
  logic        [           7:0] ivar_a4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_a4 <= 1'b0;
    end else begin
      valid_a4 <= valid_a3;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_a3) begin
      bank_a4    <= bank_a3;
      pattern_a4 <= pattern_a3;
      mean_a4    <= mean_a3;
      pred_a4    <= pred_a3;
      var_a4     <= var_a3;
      ivar_a4    <= ivar_a3;
      sign_e_a4  <= sign_of(e13_d);
      for (int j = 0; j < 3; j++) begin
        sign_n_a4[j] <= sign_of(E13_W'(noise_a3[j]));
      end
      if (e6_wide_d > 2047) begin
        e6_a4 <= 12'sd2047;
      end else if (e6_wide_d < -2048) begin
        e6_a4 <= -12'sd2048;
      end else begin
        e6_a4 <= E6_W'(e6_wide_d);
      end
    end
  end

  // A4: SQUARE
  logic                         valid_a5;
  logic        [SWR_BANK_W-1:0] bank_a5;
  logic        [           4:0] pattern_a5;
  logic                         mean_a5;
  logic                         pred_a5;
  logic                         var_a5;
  logic signed [           1:0] sign_n_a5  [3];
  logic signed [           1:0] sign_e_a5;
  logic        [           7:0] ivar_a5;
  logic        [      SQ_W-1:0] sq_a5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_a5 <= 1'b0;
    end else begin
      valid_a5 <= valid_a4;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_a4) begin
      bank_a5    <= bank_a4;
      pattern_a5 <= pattern_a4;
      mean_a5    <= mean_a4;
      pred_a5    <= pred_a4;
      var_a5     <= var_a4;
      sign_n_a5  <= sign_n_a4;
      sign_e_a5  <= sign_e_a4;
      ivar_a5    <= ivar_a4;
      sq_a5      <= SQ_W'(e6_a4) * SQ_W'(e6_a4);
    end
  end

  // A5: SCALED SQUARE
  logic                         valid_a6;
  logic        [SWR_BANK_W-1:0] bank_a6;
  logic        [           4:0] pattern_a6;
  logic                         mean_a6;
  logic                         pred_a6;
  logic                         var_a6;
  logic signed [           1:0] sign_n_a6  [3];
  logic signed [           1:0] sign_e_a6;
  logic        [       Q_W-1:0] q_a6;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_a6 <= 1'b0;
    end else begin
      valid_a6 <= valid_a5;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_a5) begin
      bank_a6    <= bank_a5;
      pattern_a6 <= pattern_a5;
      mean_a6    <= mean_a5;
      pred_a6    <= pred_a5;
      var_a6     <= var_a5;
      sign_n_a6  <= sign_n_a5;
      sign_e_a6  <= sign_e_a5;
      q_a6       <= Q_W'(sq_a5) * Q_W'(ivar_a5);
    end
  end

  // A6: STEP THE CURRENT ENTRY
  // The steps go onto the entry as it is now, so two close updates of one pattern
  // both count even though the second read its inputs before the first wrote.
  swr_ddnp_entry_t entry_now;
  swr_ddnp_entry_t entry_new;

  always_comb begin
    logic [7:0] ivar_next;
    case (bank_a6)
      2'd1: entry_now = copies[1].entry[pattern_a6];
      2'd2: entry_now = copies[2].entry[pattern_a6];
      default: entry_now = copies[0].entry[pattern_a6];
    endcase
    entry_new      = entry_now;
    entry_new.rsvd = '0;
    if (mean_a6) begin
      entry_new.m0 = step8(entry_now.m0, sign_n_a6[0]);
      entry_new.m1 = step8(entry_now.m1, sign_n_a6[1]);
      entry_new.m2 = step8(entry_now.m2, sign_n_a6[2]);
    end
    if (pred_a6) begin
      entry_new.w1 = step8(entry_now.w1, sign_e_a6 * sign_n_a6[1]);
      entry_new.w2 = step8(entry_now.w2, sign_e_a6 * sign_n_a6[2]);
    end
    ivar_next = entry_now.ivar;
    if (q_a6 < MEDIAN && entry_now.ivar != 8'd255) begin
      ivar_next = entry_now.ivar + 8'd1;
    end else if (q_a6 > MEDIAN && entry_now.ivar > 8'd1) begin
      ivar_next = entry_now.ivar - 8'd1;
    end else if (entry_now.ivar == 8'd0) begin
      ivar_next = 8'd1;
    end
    if (var_a6) begin
      entry_new.ivar = ivar_next;
      entry_new.lvar = log_variance(ivar_next);
    end
  end

  assign adapt_write   = valid_a6 && (mean_a6 || pred_a6 || var_a6);
  assign adapt_bank    = bank_a6;
  assign adapt_pattern = pattern_a6;
  assign adapt_entry   = entry_new;

  // CLOSE MARKER
  // The close moves beside the stages and leaves in the cycle of the last write that
  // a word of its sector can make, which is A6 of a close word that carries data.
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
