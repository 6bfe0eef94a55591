// Preamble acquisition on the incoming sample words, and the preamble timing error.
module swr_itr_acq
  import swr_pkg::*;
  import swr_itr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input swr_banks_t cfg_banks,
    input logic seq_acq_zps,
    input logic seq_acq_push,  // sample word of the epoch in this cycle
    input logic seq_acq_load,
    input logic [SWR_BANK_W-1:0] seq_acq_bank,
    input logic [SWR_LANES-1:0][SWR_X_W-1:0] seq_acq_samples,
    input logic [SWR_LANES-1:0] seq_acq_erase,
    input logic nco_epoch,
    input logic [SWR_ITR_TAU_W-2:14] par_tau,  // tau in 2^-16, below 2
    input logic par_ff_en,
    input swr_itr_slot_t interp_slot,
    input logic [SWR_LANES-1:0][SWR_Z_W-1:0] interp_z,
    input logic [SWR_LANES-1:0] interp_erase,
    input logic signed [SWR_ITR_FREQ_W-1:0] nco_freq,
    input logic signed [SWR_ITR_FREQ_W-1:0] nco_freq_low,
    input logic nco_ff_load,
    input swr_itr_bit_t nco_acq_bits,
    input logic [SWR_ITR_COUNT_W-1:0] nco_count,
    output logic acq_nco_enable,
    output logic acq_nco_ready,
    output logic signed [SWR_ITR_LOAD_W-1:0] acq_nco_step,
    output logic signed [SWR_ITR_LOAD_W-1:0] acq_nco_fest,
    output logic acq_loop_valid,
    output logic signed [1:0][SWR_Z_W+2:0] acq_loop_group,
    output logic acq_loop_fine_valid,
    output logic signed [SWR_ITR_FINE_D_W-1:0] acq_loop_fine_phase,
    output logic signed [SWR_ITR_FINE_F_W-1:0] acq_loop_fine_freq
);

  localparam int unsigned WordW = SWR_ITR_WORD_W;
  localparam int unsigned AFirst = 2;
  localparam int unsigned ALast = 4;
  localparam int unsigned TauW = SWR_ITR_TAU_W - 15;  // 17
  localparam int unsigned SumAW = 21;
  localparam int unsigned WordAW = 19;
  localparam int unsigned WordBW = 30;
  localparam int unsigned WordRW = 31;

  // SAMPLE WORD INDEX
  logic [WordW-1:0] word_q;  // index the next sample word gets
  logic [WordW-1:0] word_c;
  logic             in_a_c;
  logic             in_b_c;
  logic             in_r_c;
  logic             in_w_c;
  logic [WordW-1:0] fine_last;
  logic [WordW-1:0] b_first;
  logic [WordW-1:0] b_last;
  logic [WordW-1:0] ratio_first;
  logic [WordW-1:0] ratio_last;

  assign word_c = seq_acq_zps ? '0 : word_q;
  assign in_a_c = seq_acq_push && (word_c >= WordW'(AFirst)) && (word_c <= WordW'(ALast));
  assign in_b_c = seq_acq_push && (word_c >= b_first) && (word_c <= b_last);
  // The ratio words are kept inside block B. Their bounds follow a new tau three cycles
  // late, and a tau outside the legal range can put them below word 13.
  assign in_r_c = in_b_c && (word_c >= ratio_first) && (word_c <= ratio_last);
  assign in_w_c = seq_acq_push && (word_c >= WordW'(AFirst)) && (word_c <= fine_last);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_q <= '0;
    end else if (seq_acq_zps) begin
      word_q <= seq_acq_push ? WordW'(1) : '0;
    end else if (seq_acq_push && (word_q != '1)) begin
      word_q <= word_q + WordW'(1);
    end
  end

  // REFERENCE
  swr_itr_trig_t [SWR_LANES-1:0] ref_cos_a;
  swr_itr_trig_t [SWR_LANES-1:0] ref_sin_a;
  swr_itr_trig_t [SWR_LANES-1:0] ref_cos_b;
  swr_itr_trig_t [SWR_LANES-1:0] ref_sin_b;

  swr_itr_acq_ref u_ref (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_banks   (cfg_banks),
      .seq_acq_zps (seq_acq_zps),
      .seq_acq_push(seq_acq_push),
      .seq_acq_load(seq_acq_load),
      .seq_acq_bank(seq_acq_bank),
      .ref_cos_a   (ref_cos_a),
      .ref_sin_a   (ref_sin_a),
      .ref_cos_b   (ref_cos_b),
      .ref_sin_b   (ref_sin_b)
  );

  // BLOCK A AND THE REFINEMENT WINDOW
  // Block A's correlator runs on through the window of the frequency refinement, words 2
  // to U. Its sums after word 4 are block A's, which the phase and the coefficients take
  // when the block is done, and after word U they are the window's S.
  logic signed [1:0][SWR_LANES-1:0][SWR_ITR_TRIG_W-1:0] coef_a;
  logic signed [1:0][WordAW-1:0] corr_a_word;
  logic signed [1:0][SWR_ITR_WINDOW_W-1:0] corr_a_acc;
  logic signed [1:0][SumAW-1:0] sum_a;
  logic corr_a_word_last;
  logic corr_a_done;

  always_comb begin
    for (int j = 0; j < SWR_LANES; j++) begin
      coef_a[0][j] = ref_cos_a[j];
      coef_a[1][j] = -ref_sin_a[j];
    end
  end

  swr_itr_acq_corr #(
      .STREAMS(2),
      .COEF_W (SWR_ITR_TRIG_W),
      .WORD_W (WordAW),
      .ACC_W  (SWR_ITR_WINDOW_W)
  ) u_corr_a (
      .clk           (clk),
      .rst_n         (rst_n),
      .corr_clear    (seq_acq_zps),
      .corr_in       (in_w_c),
      .corr_last     (word_c == WordW'(ALast)),
      .corr_samples  (seq_acq_samples),
      .corr_coef     (coef_a),
      .corr_word     (corr_a_word),
      .corr_word_last(corr_a_word_last),
      .corr_acc      (corr_a_acc),
      .corr_done     (corr_a_done)
  );

  // The correlator holds the sums once done, so block A starts its chains on the rising edge.
  logic corr_a_done_q;
  logic start_a;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_a_done_q <= 1'b0;
    end else if (seq_acq_zps) begin
      corr_a_done_q <= 1'b0;
    end else begin
      corr_a_done_q <= corr_a_done;
    end
  end

  assign start_a  = corr_a_done && !corr_a_done_q;

  // Block A's sums fit its own width
  assign sum_a[0] = SumAW'(corr_a_acc[0]);
  assign sum_a[1] = SumAW'(corr_a_acc[1]);

  // Block A's own word sums are not needed
  logic unused_corr_a;
  assign unused_corr_a = ^{corr_a_word, corr_a_word_last};

  // PHASE AND COEFFICIENTS OF BLOCK A
  logic        [              1:0] phase_align;
  logic signed [SWR_ITR_THT_W-1:0] phase_tht;
  logic                            phase_tht_valid;

  swr_itr_acq_phase #(
      .SUM_W(SumAW),
      .TAU_W(TauW)
  ) u_phase (
      .clk            (clk),
      .rst_n          (rst_n),
      .phase_clear    (seq_acq_zps),
      .phase_start    (start_a),
      .phase_re       (sum_a[0]),
      .phase_im       (sum_a[1]),
      .phase_tau      (par_tau),
      .phase_align    (phase_align),
      .phase_tht      (phase_tht),
      .phase_tht_valid(phase_tht_valid)
  );

  logic                             coef_ok;
  logic          [             4:0] coef_shift;
  logic          [SWR_ITR_TT_W-1:0] coef_tt;
  swr_itr_comp_t                    coef_comp;
  logic                             coef_valid;

  swr_itr_acq_coef #(
      .SUM_W(SumAW),
      .TAU_W(TauW)
  ) u_coef (
      .clk             (clk),
      .rst_n           (rst_n),
      .coef_clear      (seq_acq_zps),
      .coef_start      (start_a),
      .coef_re         (sum_a[0]),
      .coef_im         (sum_a[1]),
      .coef_tau        (par_tau),
      .coef_ok         (coef_ok),
      .coef_shift      (coef_shift),
      .coef_tt         (coef_tt),
      .coef_b_first    (b_first),
      .coef_b_last     (b_last),
      .coef_ratio_first(ratio_first),
      .coef_ratio_last (ratio_last),
      .coef_comp       (coef_comp),
      .coef_valid      (coef_valid)
  );

  // BLOCK B WEIGHTS
  logic signed [SWR_LANES-1:0][SWR_ITR_WEIGHT_F_W-1:0] weight_f;
  logic signed [SWR_LANES-1:0][SWR_ITR_WEIGHT_S_W-1:0] weight_s;
  logic signed [SWR_LANES-1:0][SWR_ITR_WEIGHT_R_W-1:0] weight_r;

  swr_itr_acq_weight u_weight (
      .clk         (clk),
      .rst_n       (rst_n),
      .weight_push (seq_acq_push),
      .weight_cos  (ref_cos_b),
      .weight_sin  (ref_sin_b),
      .weight_comp (coef_comp),
      .weight_shift(coef_shift),
      .weight_f    (weight_f),
      .weight_s    (weight_s),
      .weight_r    (weight_r)
  );

  // BLOCK B SUMS
  logic signed [1:0][SWR_LANES-1:0][SWR_ITR_WEIGHT_S_W-1:0] coef_b;
  logic signed [1:0][WordBW-1:0] corr_b_word;
  logic signed [1:0][SWR_ITR_SUM_S_W-1:0] corr_b_acc;
  logic corr_b_word_last;
  logic corr_b_done;

  always_comb begin
    for (int j = 0; j < SWR_LANES; j++) begin
      coef_b[0][j] = SWR_ITR_WEIGHT_S_W'($signed(weight_f[j]));
      coef_b[1][j] = weight_s[j];
    end
  end

  swr_itr_acq_corr #(
      .STREAMS(2),
      .COEF_W (SWR_ITR_WEIGHT_S_W),
      .WORD_W (WordBW),
      .ACC_W  (SWR_ITR_SUM_S_W),
      .SHIFT  (4)
  ) u_corr_b (
      .clk           (clk),
      .rst_n         (rst_n),
      .corr_clear    (seq_acq_zps),
      .corr_in       (in_b_c),
      .corr_last     (word_c == b_last),
      .corr_samples  (seq_acq_samples),
      .corr_coef     (coef_b),
      .corr_word     (corr_b_word),
      .corr_word_last(corr_b_word_last),
      .corr_acc      (corr_b_acc),
      .corr_done     (corr_b_done)
  );

  logic signed [0:0][WordRW-1:0] corr_r_word;
  logic signed [0:0][SWR_ITR_SUM_R_W-1:0] corr_r_acc;
  logic corr_r_word_last;
  logic corr_r_done;

  swr_itr_acq_corr #(
      .STREAMS(1),
      .COEF_W (SWR_ITR_WEIGHT_R_W),
      .WORD_W (WordRW),
      .ACC_W  (SWR_ITR_SUM_R_W)
  ) u_corr_r (
      .clk           (clk),
      .rst_n         (rst_n),
      .corr_clear    (seq_acq_zps),
      .corr_in       (in_r_c),
      .corr_last     (word_c == ratio_last),
      .corr_samples  (seq_acq_samples),
      .corr_coef     (weight_r),
      .corr_word     (corr_r_word),
      .corr_word_last(corr_r_word_last),
      .corr_acc      (corr_r_acc),
      .corr_done     (corr_r_done)
  );

  // The load takes block B's last word apart from the accumulator, and the ratio only its sum
  logic unused_corr_b;
  assign unused_corr_b = ^{corr_b_done, corr_r_word, corr_r_word_last, coef_valid};

  // LOAD
  logic load_ready;
  logic load_norm_ready;

  swr_itr_acq_load u_load (
      .clk            (clk),
      .rst_n          (rst_n),
      .load_clear     (seq_acq_zps),
      .load_ratio     (corr_r_acc[0]),
      .load_ratio_done(corr_r_done),
      .load_acc_f     (SWR_ITR_SUM_F_W'($signed(corr_b_acc[0]))),
      .load_acc_s     (corr_b_acc[1]),
      .load_word_f    (SWR_ITR_SUM_F_W'($signed(corr_b_word[0]) >>> 4)),
      .load_word_s    (SWR_ITR_SUM_S_W'($signed(corr_b_word[1]) >>> 4)),
      .load_word_last (corr_b_word_last),
      .load_tht       (phase_tht),
      .load_freq      (acq_nco_fest),
      .load_delta     (acq_nco_step),
      .load_ready     (load_ready),
      .load_norm_ready(load_norm_ready)
  );

  assign acq_nco_ready = load_ready;

  // Ready flags that only the checker reads
  logic unused_ready;
  assign unused_ready = ^{phase_tht_valid, load_norm_ready};

  // An erased sample in either block spoils both phases, so the load is skipped.
  logic blocks_erased_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blocks_erased_q <= 1'b0;
    end else if (seq_acq_zps) begin
      blocks_erased_q <= 1'b0;
    end else if ((in_a_c || in_b_c) && (seq_acq_erase != '0)) begin
      blocks_erased_q <= 1'b1;
    end
  end

  assign acq_nco_enable = par_ff_en && coef_ok && !blocks_erased_q;

  // FREQUENCY REFINEMENT
  swr_itr_acq_fine #(
      .TAU_W(TauW)
  ) u_fine (
      .clk            (clk),
      .rst_n          (rst_n),
      .fine_clear     (seq_acq_zps),
      .fine_tau       (par_tau),
      .fine_tt        (coef_tt),
      .fine_word      (in_w_c),
      .fine_word_first(seq_acq_push && (word_c == WordW'(AFirst))),
      .fine_word_last (seq_acq_push && (word_c == fine_last)),
      .fine_word_erase(in_w_c && (seq_acq_erase != '0)),
      .fine_sum       (corr_a_acc),
      .nco_freq       (nco_freq),
      .nco_freq_low   (nco_freq_low),
      .nco_ff_load    (nco_ff_load),
      .nco_acq_bits   (nco_acq_bits),
      .nco_count      (nco_count),
      .fine_last      (fine_last),
      .fine_valid     (acq_loop_fine_valid),
      .fine_phase     (acq_loop_fine_phase),
      .fine_freq      (acq_loop_fine_freq)
  );

  // PREAMBLE TIMING ERROR
  swr_itr_acq_mm u_mm (
      .clk           (clk),
      .rst_n         (rst_n),
      .mm_clear      (seq_acq_zps),
      .nco_epoch     (nco_epoch),
      .interp_slot   (interp_slot),
      .interp_z      (interp_z),
      .interp_erase  (interp_erase),
      .mm_align      (phase_align),
      .acq_loop_valid(acq_loop_valid),
      .acq_loop_group(acq_loop_group)
  );

endmodule
