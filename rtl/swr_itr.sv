// Interpolated timing recovery onto the bit grid.
module swr_itr
  import swr_pkg::*;
  import swr_itr_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  swr_x_word_t   fe_itr_word,
    input  swr_fb_word_t  eq_loop_fb,
    input  swr_banks_t    cfg_banks,
    output swr_z_word_t   itr_eq_word,
    output swr_sync_pos_t itr_det_sync,
    output logic          itr_fmt_sync_found,
    output swr_snap_hdr_t itr_cfg_snap_hdr,
    output swr_itr_snap_t itr_cfg_snap
);

  // SEQUENCER
  logic                                                  seq_nco_push;
  logic                                                  seq_nco_clear;
  logic                                                  seq_nco_zero;
  logic            [       SWR_LANES-1:0][  SWR_X_W-1:0] seq_nco_samples;
  logic            [       SWR_LANES-1:0]                seq_nco_erase;
  logic                                                  seq_nco_zps;
  logic                                                  seq_nco_sector_start;
  logic            [   SWR_ITR_TAU_W-1:0]                seq_nco_tau;
  logic                                                  seq_acq_load;
  logic            [      SWR_BANK_W-1:0]                seq_acq_bank;
  logic                                                  seq_nco_decide;
  logic                                                  seq_nco_sos;
  swr_itr_flush_t                                        seq_nco_flush;
  swr_itr_sector_t                                       seq_nco_sector;
  logic                                                  seq_open;
  logic            [       SWR_SEQ_W-1:0]                seq_seq;
  swr_itr_par_t                                          par_itr;
  logic            [    SWR_TGT_TAPS-1:0][SWR_TGT_W-1:0] par_tgt;
  logic            [SWR_DATA_WORDS_W-1:0]                par_data_words;

  logic                                                  nco_overrun;
  logic                                                  pack_close;
  logic            [       SWR_SEQ_W-1:0]                pack_close_seq;
  logic                                                  sync_found;
  logic                                                  sync_none;
  logic            [       SWR_SEQ_W-1:0]                sync_seq;
  swr_itr_bit_t                                          sync_data_start;

  swr_itr_seq u_seq (
      .clk                 (clk),
      .rst_n               (rst_n),
      .fe_itr_word         (fe_itr_word),
      .cfg_banks           (cfg_banks),
      .nco_overrun         (nco_overrun),
      .pack_close          (pack_close),
      .pack_close_seq      (pack_close_seq),
      .sync_found          (sync_found),
      .sync_none           (sync_none),
      .sync_seq            (sync_seq),
      .seq_nco_push        (seq_nco_push),
      .seq_nco_clear       (seq_nco_clear),
      .seq_nco_zero        (seq_nco_zero),
      .seq_nco_samples     (seq_nco_samples),
      .seq_nco_erase       (seq_nco_erase),
      .seq_nco_zps         (seq_nco_zps),
      .seq_nco_sector_start(seq_nco_sector_start),
      .seq_nco_tau         (seq_nco_tau),
      .seq_acq_load        (seq_acq_load),
      .seq_acq_bank        (seq_acq_bank),
      .seq_nco_decide      (seq_nco_decide),
      .seq_nco_sos         (seq_nco_sos),
      .seq_nco_flush       (seq_nco_flush),
      .seq_nco_sector      (seq_nco_sector),
      .seq_open            (seq_open),
      .seq_seq             (seq_seq),
      .par_itr             (par_itr),
      .par_tgt             (par_tgt),
      .par_data_words      (par_data_words)
  );

  // NCO
  logic                                                     acq_nco_enable;
  logic                                                     acq_nco_ready;
  logic signed   [ SWR_ITR_LOAD_W-1:0]                      acq_nco_step;
  logic signed   [ SWR_ITR_LOAD_W-1:0]                      acq_nco_fest;
  logic signed   [  SWR_ITR_UPD_W-1:0]                      loop_nco_phase_pre;
  logic signed   [  SWR_ITR_UPD_W-1:0]                      loop_nco_phase_trk;
  logic signed   [  SWR_ITR_UPD_W-1:0]                      loop_nco_freq_pre;
  logic signed   [  SWR_ITR_UPD_W-1:0]                      loop_nco_freq_trk;
  swr_itr_slot_t                                            nco_slot;
  logic          [      SWR_LANES-1:0][ SWR_ITR_BASE_W-1:0] nco_base;
  logic          [      SWR_LANES-1:0][SWR_ITR_PHASE_W-1:0] nco_phase;
  logic          [   SWR_ITR_HIST-1:0][        SWR_X_W-1:0] nco_window;
  logic          [   SWR_ITR_HIST-1:0]                      nco_window_erase;
  logic signed   [ SWR_ITR_FREQ_W-1:0]                      nco_freq;
  swr_itr_bit_t                                             nco_preamble_end;
  logic                                                     nco_epoch;
  logic signed   [ SWR_ITR_FREQ_W-1:0]                      nco_freq_low;
  logic                                                     nco_ff_load;
  swr_itr_bit_t                                             nco_acq_bits;
  logic          [SWR_ITR_COUNT_W-1:0]                      nco_count;

  swr_itr_nco u_nco (
      .clk                 (clk),
      .rst_n               (rst_n),
      .seq_nco_push        (seq_nco_push),
      .seq_nco_clear       (seq_nco_clear),
      .seq_nco_zero        (seq_nco_zero),
      .seq_nco_samples     (seq_nco_samples),
      .seq_nco_erase       (seq_nco_erase),
      .seq_nco_zps         (seq_nco_zps),
      .seq_nco_sector_start(seq_nco_sector_start),
      .seq_nco_tau         (seq_nco_tau),
      .par_tau             (par_itr.tau),
      .seq_nco_decide      (seq_nco_decide),
      .seq_nco_sos         (seq_nco_sos),
      .seq_nco_flush       (seq_nco_flush),
      .seq_nco_sector      (seq_nco_sector),
      .acq_nco_enable      (acq_nco_enable),
      .acq_nco_step        (acq_nco_step),
      .acq_nco_fest        (acq_nco_fest),
      .loop_nco_phase_pre  (loop_nco_phase_pre),
      .loop_nco_phase_trk  (loop_nco_phase_trk),
      .loop_nco_freq_pre   (loop_nco_freq_pre),
      .loop_nco_freq_trk   (loop_nco_freq_trk),
      .nco_slot            (nco_slot),
      .nco_base            (nco_base),
      .nco_phase           (nco_phase),
      .nco_window          (nco_window),
      .nco_window_erase    (nco_window_erase),
      .nco_overrun         (nco_overrun),
      .nco_freq            (nco_freq),
      .nco_freq_low        (nco_freq_low),
      .nco_ff_load         (nco_ff_load),
      .nco_acq_bits        (nco_acq_bits),
      .nco_count           (nco_count),
      .nco_preamble_end    (nco_preamble_end),
      .nco_epoch           (nco_epoch)
  );

  // INTERPOLATORS
  swr_itr_slot_t                              interp_slot;
  logic          [SWR_LANES-1:0][SWR_Z_W-1:0] interp_z;
  logic          [SWR_LANES-1:0]              interp_erase;

  swr_itr_interp u_interp (
      .clk             (clk),
      .rst_n           (rst_n),
      .nco_slot        (nco_slot),
      .nco_base        (nco_base),
      .nco_phase       (nco_phase),
      .nco_window      (nco_window),
      .nco_window_erase(nco_window_erase),
      .interp_slot     (interp_slot),
      .interp_z        (interp_z),
      .interp_erase    (interp_erase)
  );

  // ACQUISITION
  logic                                            acq_loop_valid;
  logic signed [                 1:0][SWR_Z_W+2:0] acq_loop_group;
  logic                                            acq_loop_fine_valid;
  logic signed [SWR_ITR_FINE_D_W-1:0]              acq_loop_fine_phase;
  logic signed [SWR_ITR_FINE_F_W-1:0]              acq_loop_fine_freq;

  swr_itr_acq u_acq (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_banks          (cfg_banks),
      .seq_acq_zps        (seq_nco_zps),
      .seq_acq_push       (seq_nco_push && !seq_nco_zero),
      .seq_acq_load       (seq_acq_load),
      .seq_acq_bank       (seq_acq_bank),
      .seq_acq_samples    (seq_nco_samples),
      .seq_acq_erase      (seq_nco_erase),
      .nco_epoch          (nco_epoch),
      .par_tau            (par_itr.tau[30:14]),
      .par_ff_en          (par_itr.acq_kp_shift != '0),
      .interp_slot        (interp_slot),
      .interp_z           (interp_z),
      .interp_erase       (interp_erase),
      .nco_freq           (nco_freq),
      .nco_freq_low       (nco_freq_low),
      .nco_ff_load        (nco_ff_load),
      .nco_acq_bits       (nco_acq_bits),
      .nco_count          (nco_count),
      .acq_nco_enable     (acq_nco_enable),
      .acq_nco_ready      (acq_nco_ready),
      .acq_nco_step       (acq_nco_step),
      .acq_nco_fest       (acq_nco_fest),
      .acq_loop_valid     (acq_loop_valid),
      .acq_loop_group     (acq_loop_group),
      .acq_loop_fine_valid(acq_loop_fine_valid),
      .acq_loop_fine_phase(acq_loop_fine_phase),
      .acq_loop_fine_freq (acq_loop_fine_freq)
  );

  // SYNC SEARCH
  logic         sync_fb_take;
  logic         sync_fb_use;
  swr_itr_bit_t sync_fb_bit;

  swr_itr_sync u_sync (
      .clk               (clk),
      .rst_n             (rst_n),
      .eq_loop_fb        (eq_loop_fb),
      .seq_sync_open     (seq_open),
      .seq_sync_seq      (seq_seq),
      .nco_preamble_end  (nco_preamble_end),
      .par_pattern       (par_itr.sync_pattern),
      .par_len           (par_itr.sync_len),
      .par_max_err       (par_itr.sync_max_err),
      .par_window        (par_itr.sync_window),
      .sync_fb_take      (sync_fb_take),
      .par_tgt           (par_tgt),
      .sync_fb_use       (sync_fb_use),
      .sync_fb_bit       (sync_fb_bit),
      .itr_det_sync      (itr_det_sync),
      .itr_fmt_sync_found(itr_fmt_sync_found),
      .sync_found        (sync_found),
      .sync_data_start   (sync_data_start),
      .sync_none         (sync_none),
      .sync_seq          (sync_seq)
  );

  // LOOP
  swr_itr_loop u_loop (
      .clk                (clk),
      .rst_n              (rst_n),
      .seq_loop_zps       (seq_nco_zps),
      .nco_preamble_end   (nco_preamble_end),
      .eq_loop_y          (eq_loop_fb.y),
      .eq_loop_err        (eq_loop_fb.err),
      .sync_fb_take       (sync_fb_take),
      .sync_fb_use        (sync_fb_use),
      .sync_fb_bit        (sync_fb_bit),
      .acq_loop_valid     (acq_loop_valid),
      .acq_loop_group     (acq_loop_group),
      .acq_loop_fine_valid(acq_loop_fine_valid),
      .acq_loop_fine_phase(acq_loop_fine_phase),
      .acq_loop_fine_freq (acq_loop_fine_freq),
      .par_acq_kp         (par_itr.acq_kp_shift),
      .par_acq_ki         (par_itr.acq_ki_shift),
      .par_trk_kp         (par_itr.trk_kp_shift),
      .par_trk_ki         (par_itr.trk_ki_shift),
      .loop_nco_phase_pre (loop_nco_phase_pre),
      .loop_nco_phase_trk (loop_nco_phase_trk),
      .loop_nco_freq_pre  (loop_nco_freq_pre),
      .loop_nco_freq_trk  (loop_nco_freq_trk)
  );

  // Reserved bank fields and the acquisition's ready flag, which only the checker reads
  logic unused_itr;
  assign unused_itr = ^{par_itr.rsvd0, par_itr.rsvd1, acq_nco_ready};

  // PACKER
  swr_itr_pack u_pack (
      .clk             (clk),
      .rst_n           (rst_n),
      .interp_slot     (interp_slot),
      .interp_z        (interp_z),
      .interp_erase    (interp_erase),
      .sync_found      (sync_found),
      .sync_data_start (sync_data_start),
      .sync_none       (sync_none),
      .par_data_words  (par_data_words),
      .nco_freq        (nco_freq),
      .seq_pack_sos    (seq_nco_sector_start),
      .seq_pack_seq    (seq_seq),
      .seq_pack_snap_en(seq_nco_sector.snap_en),
      .pack_close      (pack_close),
      .pack_close_seq  (pack_close_seq),
      .itr_eq_word     (itr_eq_word),
      .itr_cfg_snap_hdr(itr_cfg_snap_hdr),
      .itr_cfg_snap    (itr_cfg_snap)
  );

endmodule
