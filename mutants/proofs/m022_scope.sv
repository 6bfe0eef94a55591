// Timing recovery without its sequencer, acquisition, sync search and loop, whose outputs are free inputs.
module m022_scope
  import swr_pkg::*;
  import swr_itr_pkg::*;
(
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    input  logic                                                  seq_nco_push,
    input  logic                                                  seq_nco_clear,
    input  logic                                                  seq_nco_zero,
    input  logic                [     SWR_LANES-1:0][SWR_X_W-1:0] seq_nco_samples,
    input  logic                [     SWR_LANES-1:0]              seq_nco_erase,
    input  logic                                                  seq_nco_zps,
    input  logic                                                  seq_nco_sector_start,
    input  logic                [ SWR_ITR_TAU_W-1:0]              seq_nco_tau,
    input  logic                [ SWR_ITR_TAU_W-1:0]              par_tau,
    input  logic                                                  seq_nco_decide,
    input  logic                                                  seq_nco_sos,
    input  swr_itr_flush_t                                        seq_nco_flush,
    input  swr_itr_sector_t                                       seq_nco_sector,
    input  logic                                                  acq_nco_enable,
    input  logic signed         [SWR_ITR_LOAD_W-1:0]              acq_nco_step,
    input  logic signed         [SWR_ITR_LOAD_W-1:0]              acq_nco_fest,
    input  logic signed         [ SWR_ITR_UPD_W-1:0]              loop_nco_phase_pre,
    input  logic signed         [ SWR_ITR_UPD_W-1:0]              loop_nco_phase_trk,
    input  logic signed         [ SWR_ITR_UPD_W-1:0]              loop_nco_freq_pre,
    input  logic signed         [ SWR_ITR_UPD_W-1:0]              loop_nco_freq_trk,
    input  logic                                                  sync_found,
    input  swr_itr_bit_t                                          sync_data_start,
    input  logic                                                  sync_none,
    input  logic                [SWR_DATA_WORDS_W-1:0]            par_data_words,
    output logic                                                  nco_overrun,
    output logic signed         [SWR_ITR_FREQ_W-1:0]              nco_freq,
    output swr_itr_bit_t                                          nco_preamble_end,
    output logic                                                  nco_epoch,
    output logic                [     SWR_LANES-1:0][SWR_Z_W-1:0] interp_z,
    output logic                [     SWR_LANES-1:0]              interp_erase,
    output logic                                                  pack_close,
    output logic                [     SWR_SEQ_W-1:0]              pack_close_seq,
    output swr_z_word_t                                           itr_eq_word,
    output swr_snap_hdr_t                                         itr_cfg_snap_hdr,
    output swr_itr_snap_t                                         itr_cfg_snap
);

  swr_itr_slot_t                                           nco_slot;
  swr_itr_slot_t                                           interp_slot;
  logic          [     SWR_LANES-1:0][ SWR_ITR_BASE_W-1:0] nco_base;
  logic          [     SWR_LANES-1:0][SWR_ITR_PHASE_W-1:0] nco_phase;
  logic          [  SWR_ITR_HIST-1:0][        SWR_X_W-1:0] nco_window;
  logic          [  SWR_ITR_HIST-1:0]                      nco_window_erase;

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
      .par_tau             (par_tau),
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
      .nco_preamble_end    (nco_preamble_end),
      .nco_epoch           (nco_epoch)
  );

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
      .pack_close      (pack_close),
      .pack_close_seq  (pack_close_seq),
      .itr_eq_word     (itr_eq_word),
      .itr_cfg_snap_hdr(itr_cfg_snap_hdr),
      .itr_cfg_snap    (itr_cfg_snap)
  );

endmodule
