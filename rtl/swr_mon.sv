// Signal-quality monitor: per-sector error energy, SNR estimate, reliability histogram and margin.
module swr_mon
  import swr_pkg::*;
  import swr_mon_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
    input  swr_banks_t      cfg_banks,
    input  swr_fb_word_t    eq_loop_fb,
    input  swr_dec_word_t   det_dec_word,
    input  swr_det_rel_t    det_mon_rel,
    input  logic            cfg_mon_freeze,
    output swr_mon_head_t   mon_cfg_live,
    output swr_mon_result_t mon_cfg_result
);

  // ERROR SUMS
  logic                                 take;
  logic                                 err_found;
  logic                                 err_lost;
  logic        [SWR_MON_SSE_W-1:0]      err_sse;
  logic        [SWR_MON_CNT_W-1:0]      err_errors;
  logic signed [        LOG_W-1:0]      err_log_ratio;

  logic                                 word_valid_h1;
  logic                                 word_sos_h1;
  logic                                 word_close_h1;
  logic        [    SWR_SEQ_W-1:0]      word_seq_h1;
  logic        [   SWR_BANK_W-1:0]      word_bank_h1;
  logic        [ SWR_MON_BINS-1:0][3:0] word_bins_h1;
  logic        [    SWR_LANES-1:0]      word_low_h1;
  logic        [              3:0]      word_bits_h1;
  logic        [    SWR_REL_W-1:0]      thresh_h1;
  logic        [             11:0]      signal_db_h1;

  assign take = word_valid_h1 && word_close_h1;

  swr_mon_err u_err (
      .clk               (clk),
      .rst_n             (rst_n),
      .eq_loop_fb        (eq_loop_fb),
      .hist_err_take     (take),
      .hist_err_seq      (word_seq_h1),
      .err_hist_found    (err_found),
      .err_hist_lost     (err_lost),
      .err_hist_sse      (err_sse),
      .err_hist_errors   (err_errors),
      .err_hist_log_ratio(err_log_ratio)
  );

  // RELIABILITY COUNTS OF A WORD
  swr_mon_hist u_hist (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_banks         (cfg_banks),
      .det_dec_word      (det_dec_word),
      .det_mon_rel       (det_mon_rel),
      .hist_word_valid_h1(word_valid_h1),
      .hist_word_sos_h1  (word_sos_h1),
      .hist_word_close_h1(word_close_h1),
      .hist_word_seq_h1  (word_seq_h1),
      .hist_word_bank_h1 (word_bank_h1),
      .hist_word_bins_h1 (word_bins_h1),
      .hist_word_low_h1  (word_low_h1),
      .hist_word_bits_h1 (word_bits_h1),
      .hist_thresh_h1    (thresh_h1),
      .hist_signal_db_h1 (signal_db_h1)
  );

  // SECTOR COUNTS
  // A sector has at most 40,960 data bits, so no count can wrap.
  logic [ SWR_MON_BINS-1:0][SWR_MON_CNT_W-1:0] bins_q;
  logic [SWR_MON_CNT_W-1:0]                    low_q;
  logic [SWR_MON_CNT_W-1:0]                    bits_q;
  logic [ SWR_MON_BINS-1:0][SWR_MON_CNT_W-1:0] bins_next;
  logic [SWR_MON_CNT_W-1:0]                    low_next;
  logic [SWR_MON_CNT_W-1:0]                    bits_next;

  always_comb begin
    for (int b = 0; b < SWR_MON_BINS; b++) begin
      bins_next[b] = (word_sos_h1 ? '0 : bins_q[b]) + SWR_MON_CNT_W'(word_bins_h1[b]);
    end
    low_next  = (word_sos_h1 ? '0 : low_q) + SWR_MON_CNT_W'($countones(word_low_h1));
    bits_next = (word_sos_h1 ? '0 : bits_q) + SWR_MON_CNT_W'(word_bits_h1);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bins_q <= '0;
      low_q  <= '0;
      bits_q <= '0;
    end else if (word_valid_h1) begin
      bins_q <= bins_next;
      low_q  <= low_next;
      bits_q <= bits_next;
    end
  end

  // CAPTURE AT THE CLOSE
  logic signed     [SWR_MON_SNR_W-1:0] snr;
  swr_mon_result_t                     live_q;
  swr_mon_result_t                     frozen_q;

  assign snr = err_found ? SWR_MON_SNR_W'($signed(
      {1'b0, signal_db_h1}
  )) + SWR_MON_SNR_W'(err_log_ratio) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= '0;
    end else if (take) begin
      live_q <= '{
          head: '{mse_lost: err_lost, valid: 1'b1, bank: word_bank_h1, seq: word_seq_h1},
          sse: err_sse,
          errors: err_errors,
          bits: bits_next,
          snr: snr,
          thresh: thresh_h1,
          low: low_next,
          hist: bins_next
      };
    end
  end

  // READ SET
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frozen_q <= '0;
    end else if (cfg_mon_freeze) begin
      frozen_q <= live_q;
    end
  end

  assign mon_cfg_live   = live_q.head;
  assign mon_cfg_result = frozen_q;

endmodule
