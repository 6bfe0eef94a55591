// Transition-shift loop over the decision stream, eight classes.
module swr_lts
  import swr_pkg::*;
  import swr_lts_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  swr_banks_t    cfg_banks,
    // Only the load marker and the tag of the equalized stream are used.
    // verilator lint_off UNUSEDSIGNAL
    input  swr_ctl_t      eq_det_ctl,
    input  swr_dec_word_t det_dec_word,
    // verilator lint_on UNUSEDSIGNAL
    input  swr_tgt_upd_t  eq_lts_tgt,
    output swr_lts_upd_t  lts_ddnp_est,
    output swr_lts_upd_t  lts_cfg_est,
    output swr_snap_hdr_t lts_cfg_snap_hdr,
    output swr_lts_snap_t lts_cfg_snap,
    output swr_close_t    lts_cfg_done
);

  typedef swr_lts_tap_t tap_t;
  typedef swr_lts_est_t est_t;
  typedef logic [SWR_LTS_TAPS-1:0][SWR_LTS_KERNEL_W-1:0] kernel_code_t;

  // STREAM POSITION
  logic                  dec_valid;
  logic                  dec_data;
  logic                  dec_close;
  logic                  dec_load;
  logic [SWR_BANK_W-1:0] dec_bank;
  logic [           3:0] window_count;
  logic [           1:0] words_seen;
  logic                  window_end;
  logic                  evaluate;
  logic                  boundary;

  assign dec_valid = det_dec_word.ctl.valid;
  assign dec_data = dec_valid && !det_dec_word.ctl.empty;
  assign dec_close = dec_valid && det_dec_word.ctl.close;
  assign dec_load   = dec_valid && det_dec_word.ctl.bank_load
                   && det_dec_word.ctl.bank < SWR_BANK_W'(SWR_BANKS);
  assign dec_bank = det_dec_word.ctl.bank;
  assign window_end = dec_close || (dec_data && window_count == 4'd15);
  assign evaluate = dec_data && words_seen == 2'd2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_count <= '0;
      words_seen   <= '0;
      boundary     <= 1'b0;
    end else begin
      boundary <= window_end;
      if (dec_close) begin
        window_count <= '0;
        words_seen   <= '0;
      end else if (dec_data) begin
        window_count <= window_count + 4'd1;
        words_seen   <= (words_seen == 2'd2) ? 2'd2 : words_seen + 2'd1;
      end
    end
  end

  // INTEGRATOR STATE SEEN BY THE FRONT STAGES
  logic                  landing_u2;
  logic [SWR_BANK_W-1:0] bank_u2;
  est_t                  next_est;

  // TARGET REGISTERS PER BANK
  logic                  ctl_load;
  logic [SWR_BANK_W-1:0] ctl_bank;
  tap_t                  tgt_g1     [SWR_BANKS];
  tap_t                  tgt_g2     [SWR_BANKS];

  assign ctl_load = eq_det_ctl.valid && eq_det_ctl.bank_load;
  assign ctl_bank = eq_det_ctl.bank;

  for (genvar b = 0; b < SWR_BANKS; b++) begin : g_target
    always_ff @(posedge clk) begin
      if (eq_lts_tgt.valid && eq_lts_tgt.bank == SWR_BANK_W'(b)) begin
        tgt_g1[b] <= tap_t'(eq_lts_tgt.tgt[0]);
        tgt_g2[b] <= tap_t'(eq_lts_tgt.tgt[1]);
      end else if (ctl_load && ctl_bank == SWR_BANK_W'(b)) begin
        tgt_g1[b] <= tap_t'(cfg_banks[b].eq.tgt[0]);
        tgt_g2[b] <= tap_t'(cfg_banks[b].eq.tgt[1]);
      end
    end
  end

  // ESTIMATES AND TARGET IN USE
  logic         [     SWR_BANK_W-1:0] use_bank;
  est_t                               use_est;
  tap_t                               use_g1;
  tap_t                               use_g2;
  est_t                               load_est;
  logic                               load_en;
  logic         [                3:0] load_shift;
  kernel_code_t                       load_kernel;
  kernel_code_t                       use_kernel;
  // a copy of the kernel for each class of the table, kept apart to split its fan-out
  (* keep *)kernel_code_t [SWR_LTS_CLASSES-1:0] table_kernel;

  always_comb begin
    case (dec_bank)
      2'd1: begin
        load_en    = cfg_banks[1].lts.en;
        load_shift = cfg_banks[1].lts.shift;
        load_est   = cfg_banks[1].lts.est;
        load_kernel = cfg_banks[1].lts.kernel;
      end
      2'd2: begin
        load_en    = cfg_banks[2].lts.en;
        load_shift = cfg_banks[2].lts.shift;
        load_est   = cfg_banks[2].lts.est;
        load_kernel = cfg_banks[2].lts.kernel;
      end
      default: begin
        load_en    = cfg_banks[0].lts.en;
        load_shift = cfg_banks[0].lts.shift;
        load_est   = cfg_banks[0].lts.est;
        load_kernel = cfg_banks[0].lts.kernel;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      use_bank <= '0;
    end else if (dec_load) begin
      use_bank <= dec_bank;
    end
  end

  always_ff @(posedge clk) begin
    if (dec_load) begin
      use_est      <= load_est;
      use_kernel   <= load_kernel;
      table_kernel <= {SWR_LTS_CLASSES{load_kernel}};
    end else if (landing_u2 && bank_u2 == use_bank) begin
      use_est <= next_est;
    end
    if (dec_load || boundary) begin
      case (dec_load ? dec_bank : use_bank)
        2'd1: begin
          use_g1 <= tgt_g1[1];
          use_g2 <= tgt_g2[1];
        end
        2'd2: begin
          use_g1 <= tgt_g1[2];
          use_g2 <= tgt_g2[2];
        end
        default: begin
          use_g1 <= tgt_g1[0];
          use_g2 <= tgt_g2[0];
        end
      endcase
    end
  end

  // WORD HISTORY
  logic [2*SWR_LANES-1:0]              hist_bits;
  logic [2*SWR_LANES-1:0][SWR_Y_W-1:0] hist_y;
  logic [2*SWR_LANES-1:0]              hist_live;
  logic [  SWR_LANES-1:0]              word_live;

  always_comb begin
    for (int l = 0; l < SWR_LANES; l++) begin
      word_live[l] = det_dec_word.llr[l] != '0;
    end
  end

  // The bits and flags of the history are reset because they choose the class of
  // every later sum, and an unknown class would reach the accumulators in a
  // netlist started from X.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_bits <= '0;
      hist_live <= '0;
    end else if (dec_data) begin
      hist_bits <= {det_dec_word.hard, hist_bits[2*SWR_LANES-1:SWR_LANES]};
      hist_live <= {word_live, hist_live[2*SWR_LANES-1:SWR_LANES]};
    end
  end

  always_ff @(posedge clk) begin
    if (dec_data) begin
      hist_y <= {det_dec_word.y, hist_y[2*SWR_LANES-1:SWR_LANES]};
    end
  end

  // KERNEL TABLE
  // Registered from the estimates in use, so stage 1 of a word reads the products of
  // the estimates that classified it in stage 0.
  swr_lts_table_t table_q;

  always_ff @(posedge clk) begin
    for (int n = 0; n < SWR_LTS_TAPS; n++) begin
      for (int c = 0; c < SWR_LTS_CLASSES; c++) begin
        table_q[n][c] <= SWR_LTS_KE_W'($signed(table_kernel[c][n])) *
            SWR_LTS_KE_W'($signed(use_est[c]));
      end
    end
  end

  // SPAN OF THE EVALUATED WORD
  logic            [SWR_LTS_SPAN-1:0]              span_bits;
  logic            [SWR_LTS_ERRS-1:0][SWR_Y_W-1:0] span_y;
  logic            [SWR_LTS_ERRS-1:0]              span_live;
  swr_lts_marker_t                                 mark_in;

  always_comb begin
    span_bits = {det_dec_word.hard, hist_bits};
    for (int j = SWR_LTS_FIRST_ERR; j <= SWR_LTS_LAST_ERR; j++) begin
      if (j < 2 * SWR_LANES) begin
        span_y[j-SWR_LTS_FIRST_ERR]    = hist_y[j];
        span_live[j-SWR_LTS_FIRST_ERR] = hist_live[j];
      end else begin
        span_y[j-SWR_LTS_FIRST_ERR]    = det_dec_word.y[j-2*SWR_LANES];
        span_live[j-SWR_LTS_FIRST_ERR] = word_live[j-2*SWR_LANES];
      end
    end
    mark_in.load       = dec_load;
    mark_in.window_end = window_end;
    mark_in.close      = dec_close;
    mark_in.snap_en    = det_dec_word.ctl.snap_en;
    mark_in.seq        = det_dec_word.ctl.seq;
    mark_in.bank       = dec_bank;
    mark_in.en         = load_en;
    mark_in.shift      = load_shift;
    mark_in.est        = load_est;
  end

  // STAGES
  logic                               err_corr_valid_l3;
  swr_lts_marker_t                    err_corr_mark_l3;
  swr_lts_errs_t   [SWR_LTS_TAPS-1:0] err_corr_err_l3;
  logic            [SWR_LTS_ERRS-1:0] err_corr_live_l3;
  swr_lts_edges_t                     err_corr_edges_l3;
  swr_lts_kernel_t [   SWR_LANES-1:0] err_corr_tap_l3;
  logic                               corr_int_marked_u1;
  swr_lts_marker_t                    corr_int_mark_u1;
  swr_lts_sums_t                      corr_int_total_u1;

  swr_lts_err u_err (
      .clk              (clk),
      .rst_n            (rst_n),
      .lts_err_valid    (dec_valid),
      .lts_err_mark     (mark_in),
      .lts_err_bits     (span_bits),
      .lts_err_y        (span_y),
      .lts_err_live     (span_live),
      .lts_err_evaluate (evaluate),
      .lts_err_est      (use_est),
      .lts_err_g1       (use_g1),
      .lts_err_g2       (use_g2),
      .lts_err_kernel   (use_kernel),
      .lts_err_table    (table_q),
      .err_corr_valid_l3(err_corr_valid_l3),
      .err_corr_mark_l3 (err_corr_mark_l3),
      .err_corr_err_l3  (err_corr_err_l3),
      .err_corr_live_l3 (err_corr_live_l3),
      .err_corr_edges_l3(err_corr_edges_l3),
      .err_corr_tap_l3  (err_corr_tap_l3)
  );

  swr_lts_corr u_corr (
      .clk               (clk),
      .rst_n             (rst_n),
      .err_corr_valid_l3 (err_corr_valid_l3),
      .err_corr_mark_l3  (err_corr_mark_l3),
      .err_corr_err_l3   (err_corr_err_l3),
      .err_corr_live_l3  (err_corr_live_l3),
      .err_corr_edges_l3 (err_corr_edges_l3),
      .err_corr_tap_l3   (err_corr_tap_l3),
      .corr_int_marked_u1(corr_int_marked_u1),
      .corr_int_mark_u1  (corr_int_mark_u1),
      .corr_int_total_u1 (corr_int_total_u1)
  );

  swr_lts_int u_int (
      .clk               (clk),
      .rst_n             (rst_n),
      .corr_int_marked_u1(corr_int_marked_u1),
      .corr_int_mark_u1  (corr_int_mark_u1),
      .corr_int_total_u1 (corr_int_total_u1),
      .int_lts_landing_u2(landing_u2),
      .int_lts_bank_u2   (bank_u2),
      .int_lts_est_u2    (next_est),
      .lts_ddnp_est      (lts_ddnp_est),
      .lts_cfg_est       (lts_cfg_est),
      .lts_cfg_snap_hdr  (lts_cfg_snap_hdr),
      .lts_cfg_snap      (lts_cfg_snap),
      .lts_cfg_done      (lts_cfg_done)
  );

endmodule
