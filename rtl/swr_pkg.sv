// Shared widths, stream words and bank parameter layouts of the read channel.
package swr_pkg;

  // GEOMETRY
  localparam int unsigned SWR_LANES  = 8;      // samples or bits per word
  localparam int unsigned SWR_LANE_W = 3;
  localparam int unsigned SWR_BANKS  = 3;
  localparam int unsigned SWR_BANK_W = 2;
  localparam int unsigned SWR_SEQ_W  = 8;      // sector sequence number
  localparam int unsigned SWR_HEAD_W = 4;
  localparam int unsigned SWR_ZONE_W = 6;
  localparam int unsigned SWR_WCNT_W = 14;     // bit-grid words since sector start

  // SAMPLE AND SOFT WIDTHS
  localparam int unsigned SWR_ADC_W  = 6;      // two's complement ADC code
  localparam int unsigned SWR_X_W    = 8;      // front-end output, 2 fraction bits over the ADC LSB
  localparam int unsigned SWR_Z_W    = 8;      // interpolated sample, same scale as x
  localparam int unsigned SWR_Y_W    = 8;      // equalized sample, 4 fraction bits of target units
  localparam int unsigned SWR_E_W    = 9;      // loop error, same scale as y
  localparam int unsigned SWR_LLR_W  = 6;
  localparam int unsigned SWR_BM_W   = 10;     // radix-2 branch metric, saturated
  localparam int unsigned SWR_BM4_W  = 11;     // radix-4 branch metric
  localparam int unsigned SWR_LTS_W  = 8;      // class shift estimate, 1/256 T per LSB
  localparam int unsigned SWR_LTS_CLASSES = 8;
  localparam int unsigned SWR_LTS_TAPS = 4;     // shift kernel over bits i-1 to i+2
  localparam int unsigned SWR_LTS_KERNEL_W = 6; // kernel correction, 1/64 per LSB
  localparam int unsigned SWR_LTS_SHIFT_MIN = 11; // smallest stable step shift
  localparam int unsigned SWR_EQ_KE_W = 14;     // kernel correction times an estimate

  // EQUALIZER AND TARGET
  localparam int unsigned SWR_FIR_TAPS  = 10;
  localparam int unsigned SWR_FIR_W     = 10;
  localparam int unsigned SWR_TGT_TAPS  = 2;   // g1 and g2, g0 is fixed at one
  localparam int unsigned SWR_TGT_W     = 10;

  // DETECTOR
  localparam int unsigned SWR_ENGINES     = 6;
  localparam int unsigned SWR_STATES      = 16;
  localparam int unsigned SWR_WIN_BITS    = 128;
  localparam int unsigned SWR_WARM_BITS   = 32;
  localparam int unsigned SWR_TAIL_BITS   = 32;
  localparam int unsigned SWR_PATTERNS    = 32;
  localparam int unsigned SWR_DATA_WORDS_W = 13; // data length in 8-bit words, at most 5,120
  localparam int unsigned SWR_BM_LAT      = 6;  // branch-metric lane, request to metric set

  // SECTOR STATUS
  typedef struct packed {
    logic record_lost;   // the sector's record did not fit
    logic erasures;      // at least one erased bit
    logic bank_miss;
    logic itr_overrun;
    logic overflow;      // output buffer truncated the sector
    logic abort_sg;
    logic abort_rg;
    logic no_sync;
  } swr_status_t;

  // STREAM CONTROL
  // valid moves a word; empty marks a control-only word whose samples are zero.
  typedef struct packed {
    logic [SWR_LANES-1:0]  erase;       // per-sample erasure, zero in the reduced build
    swr_status_t           status;      // sticky per sector, complete on the close word
    logic [SWR_SEQ_W-1:0]  seq;
    logic                  snap_en;     // this sector writes its save buffer
    logic [SWR_LANE_W-1:0] lane;        // lane of the last data bit, with dend
    logic                  close;       // the sector's single close
    logic                  dend;        // last data bit is in this word
    logic                  preamble;    // bit grid, before the data start
    logic                  abort;       // read gate fell, front end to timing recovery only
    logic                  servo;       // servo gate high
    logic                  sos;         // first word of the sector
    logic                  bank_load;
    logic [SWR_BANK_W-1:0] bank;
    logic                  empty;
    logic                  valid;
  } swr_ctl_t;

  typedef logic signed [SWR_ADC_W-1:0] swr_adc_t;
  typedef logic signed [SWR_X_W-1:0]   swr_x_t;
  typedef logic signed [SWR_Z_W-1:0]   swr_z_t;
  typedef logic signed [SWR_Y_W-1:0]   swr_y_t;
  typedef logic signed [SWR_E_W-1:0]   swr_e_t;
  typedef logic signed [SWR_LLR_W-1:0] swr_llr_t;

  // STREAM WORDS
  typedef struct packed {
    swr_ctl_t                  ctl;
    logic [SWR_LANES-1:0][SWR_X_W-1:0] smp;
  } swr_x_word_t;

  typedef struct packed {
    swr_ctl_t                  ctl;
    logic [SWR_LANES-1:0][SWR_Z_W-1:0] smp;
  } swr_z_word_t;

  typedef struct packed {
    swr_ctl_t                  ctl;
    logic [SWR_LANES-1:0][SWR_Y_W-1:0] smp;
  } swr_y_word_t;

  // Loop feedback from the equalizer
  typedef struct packed {
    swr_ctl_t                          ctl;
    logic [SWR_LANES-1:0]              ahat;
    logic [SWR_LANES-1:0][SWR_Y_W-1:0] y;
    logic [SWR_LANES-1:0][SWR_E_W-1:0] err;
  } swr_fb_word_t;

  // Decision stream from the detector merge
  typedef struct packed {
    swr_ctl_t                            ctl;
    logic [SWR_LANES-1:0]                hard;
    logic [SWR_LANES-1:0][SWR_LLR_W-1:0] llr;
    logic [SWR_LANES-1:0][SWR_Y_W-1:0]   y;
  } swr_dec_word_t;

  // Data-start position from timing recovery to the framer
  typedef struct packed {
    logic                  valid;
    logic [SWR_SEQ_W-1:0]  seq;
    logic [SWR_WCNT_W-1:0] word;      // non-empty bit-grid words after the sos word
    logic [SWR_LANE_W-1:0] lane;      // lane of data bit 0
  } swr_sync_pos_t;

  // Branch-metric lane request, one radix-4 step
  typedef struct packed {
    logic                  valid;
    logic [SWR_BANK_W-1:0] bank;
    logic [3:0][SWR_Y_W-1:0] y;       // index 0 is y[k-2], index 3 is y[k+1]
    logic [1:0]            zero_info; // bit 0 for bit k, bit 1 for bit k+1
  } swr_bm_req_t;

  // 64 radix-4 metrics indexed by {state before the step, bit k, bit k+1}
  typedef logic [63:0][SWR_BM4_W-1:0] swr_bm_set_t;

  // SECTOR START FROM THE COMMIT CONTROLLER
  typedef struct packed {
    logic                  start;
    logic [SWR_BANK_W-1:0] bank;
    logic                  bank_load;
    logic                  bank_miss;
    logic [SWR_SEQ_W-1:0]  seq;
    logic                  snap_en;
  } swr_sector_t;

  typedef struct packed {
    logic                  valid;
    logic [SWR_BANK_W-1:0] bank;
    logic [SWR_SEQ_W-1:0]  seq;
  } swr_close_t;

  // BANK PARAMETERS
  // Every unit block is a whole number of 32-bit words. Word 0 of a block holds its
  // least significant 32 bits, so the last field declared sits at the lowest address.

  typedef struct packed {
    logic [SWR_ZONE_W-1:0] zone;
    logic [SWR_HEAD_W-1:0] head;
  } swr_bank_id_t;

  typedef struct packed {
    logic [21:0]               rsvd;
    swr_bank_id_t              id;
  } swr_id_par_t;                                  // 1 word

  typedef struct packed {
    logic [1:0]                rsvd1;
    logic                      base_en;
    logic                      gain_en;
    logic [3:0]                base_shift;
    logic [3:0]                gain_shift;
    logic signed [7:0]         asym_alpha;
    logic signed [11:0]        base_init;
    logic [11:0]               gain_init;
    logic [11:0]               rsvd0;
    logic [3:0]                base_shift_data;    // zero holds the loop in the data
    logic [3:0]                gain_shift_data;
  } swr_fe_par_t;                                  // 2 words

  typedef struct packed {
    logic [15:0]               sync_window;        // bits searched after the preamble
    logic [3:0]                sync_max_err;
    logic [5:0]                sync_len;
    logic [5:0]                rsvd1;
    logic [31:0]               sync_pattern;       // last bit sent in bit 0
    logic [3:0]                trk_ki_shift;
    logic [3:0]                trk_kp_shift;
    logic [3:0]                acq_ki_shift;
    logic [3:0]                acq_kp_shift;
    logic [15:0]               rsvd0;
    logic [31:0]               tau;                // T over Ts, 2 integer and 30 fraction bits
  } swr_itr_par_t;                                 // 4 words

  typedef struct packed {
    logic [1:0]                rsvd1;
    logic                      tgt_en;
    logic                      lms_en;
    logic [3:0]                tgt_shift;
    logic [3:0]                lms_shift;
    logic [SWR_TGT_TAPS-1:0][SWR_TGT_W-1:0] tgt; // g2 in the upper field, g1 in the lower
    logic [27:0]               rsvd0;
    logic [SWR_FIR_TAPS-1:0][SWR_FIR_W-1:0] fir; // tap 9 upper, tap 0 lower
  } swr_eq_par_t;                                  // 5 words

  typedef struct packed {
    logic [14:0]               rsvd;
    logic [3:0]                llr_shift;
    logic [SWR_DATA_WORDS_W-1:0] data_words;
  } swr_det_par_t;                                 // 1 word

  typedef struct packed {
    logic [7:0]                rsvd;
    logic [7:0]                lvar;               // log-variance term
    logic [7:0]                ivar;               // inverse variance
    logic signed [7:0]         m2;                 // residual means
    logic signed [7:0]         m1;
    logic signed [7:0]         m0;
    logic signed [7:0]         w2;                 // predictor taps
    logic signed [7:0]         w1;
  } swr_ddnp_entry_t;                              // 2 words

  typedef struct packed {
    logic [20:0]               rsvd;
    logic                      var_en;
    logic                      mean_en;
    logic                      pred_en;
    logic [3:0]                var_shift;
    logic [3:0]                mean_shift;
  } swr_ddnp_ctl_par_t;                            // 1 word

  typedef struct packed {
    logic [SWR_PATTERNS-1:0] [$bits(swr_ddnp_entry_t)-1:0] table_bits; // pattern 31 upper
    swr_ddnp_ctl_par_t         ctl;
  } swr_ddnp_par_t;                                // 65 words

  typedef struct packed {
    logic [2:0]                rsvd;
    logic [SWR_LTS_TAPS-1:0][SWR_LTS_KERNEL_W-1:0] kernel; // correction of tap n, bit i-1+n
    logic                      en;
    logic [3:0]                shift;
    logic [SWR_LTS_CLASSES-1:0][SWR_LTS_W-1:0] est; // class 7 upper
  } swr_lts_par_t;                                 // 3 words

  typedef struct packed {
    logic [5:0]                ext_after;          // sector words flagged after an event
    logic [1:0]                ext_before;         // cycles flagged ahead of an event
    logic [3:0]                md_len;             // low words in a row for a defect
    logic [2:0]                md_frac;            // defect level in eighths of the envelope
    logic [1:0]                md_shift;           // short-term envelope and envelope rise
    logic [2:0]                level_shift;        // running baseline and envelope fall
    logic [4:0]                jump_thresh;        // baseline shift in ADC LSB
    logic [2:0]                sat_margin;         // codes below full scale
    logic [3:0]                sat_count;          // near-full-scale samples in two words
  } swr_tad_par_t;                                 // 1 word

  // Defect-detector record of the sector of the latest done
  typedef struct packed {
    logic                  lost;
    logic                  valid;
    logic [SWR_SEQ_W-1:0]  seq;
    logic [7:0]            md;
    logic [7:0]            ta;
    logic [15:0]           words;
  } swr_tad_report_t;

  typedef struct packed {
    logic [3:0]                rsvd1;
    logic [11:0]               signal_db;          // 160 log10 of the signal power in e units
    logic [10:0]               rsvd0;
    logic [4:0]                margin_thresh;      // reliability below which a bit is low margin
  } swr_mon_par_t;                                 // 1 word

  typedef struct packed {
    swr_mon_par_t              mon;
    swr_tad_par_t              tad;
    swr_lts_par_t              lts;
    swr_ddnp_par_t             ddnp;
    swr_det_par_t              det;
    swr_eq_par_t               eq;
    swr_itr_par_t              itr;
    swr_fe_par_t               fe;
    swr_id_par_t               id;
  } swr_bank_t;

  localparam int unsigned SWR_BANK_WORDS = $bits(swr_bank_t) / 32;

  typedef swr_bank_t [SWR_BANKS-1:0] swr_banks_t;

  // ADAPTED STATE FOR THE SAVE BUFFERS
  typedef struct packed {
    logic signed [11:0]        base;
    logic [11:0]               gain;
  } swr_fe_snap_t;

  typedef struct packed {
    logic signed [31:0]        freq;               // loop integrator, tau fraction units
  } swr_itr_snap_t;

  typedef struct packed {
    logic [SWR_TGT_TAPS-1:0][SWR_TGT_W-1:0] tgt;
    logic [SWR_FIR_TAPS-1:0][SWR_FIR_W-1:0] fir;
  } swr_eq_snap_t;

  typedef struct packed {
    logic [SWR_PATTERNS-1:0] [$bits(swr_ddnp_entry_t)-1:0] table_bits;
  } swr_ddnp_snap_t;

  typedef struct packed {
    logic [SWR_LTS_CLASSES-1:0][SWR_LTS_W-1:0] est;
  } swr_lts_snap_t;

  typedef struct packed {
    logic                  valid;
    logic [SWR_SEQ_W-1:0]  seq;        // buffer is seq[0]
    logic [SWR_BANK_W-1:0] bank;
  } swr_snap_hdr_t;

  // LOOP UPDATES TO THE WORKING TABLES
  typedef struct packed {
    logic                  valid;
    logic [SWR_BANK_W-1:0] bank;
    logic [SWR_TGT_TAPS-1:0][SWR_TGT_W-1:0] tgt;
  } swr_tgt_upd_t;

  typedef struct packed {
    logic                  valid;
    logic [SWR_BANK_W-1:0] bank;
    logic [SWR_LTS_CLASSES-1:0][SWR_LTS_W-1:0] est;
  } swr_lts_upd_t;

  // SIGNAL-QUALITY MONITOR
  localparam int unsigned SWR_REL_W      = 5;      // detector reliability, 0 to 31
  localparam int unsigned SWR_MON_BINS   = 8;
  localparam int unsigned SWR_MON_CNT_W  = 16;     // per-sector bit and lane counts
  localparam int unsigned SWR_MON_SSE_W  = 32;
  localparam int unsigned SWR_MON_SNR_W  = 16;     // 1/16 dB

  // Reliabilities beside the decision stream
  typedef struct packed {
    logic [SWR_LANES-1:0]                bits;     // lane holds a data bit
    logic [SWR_LANES-1:0][SWR_REL_W-1:0] rel;
  } swr_det_rel_t;

  typedef struct packed {
    logic                  mse_lost;
    logic                  valid;
    logic [SWR_BANK_W-1:0] bank;
    logic [SWR_SEQ_W-1:0]  seq;
  } swr_mon_head_t;

  typedef struct packed {
    swr_mon_head_t                                 head;
    logic [SWR_MON_SSE_W-1:0]                      sse;
    logic [SWR_MON_CNT_W-1:0]                      errors;
    logic [SWR_MON_CNT_W-1:0]                      bits;
    logic signed [SWR_MON_SNR_W-1:0]               snr;
    logic [SWR_REL_W-1:0]                          thresh;
    logic [SWR_MON_CNT_W-1:0]                      low;
    logic [SWR_MON_BINS-1:0][SWR_MON_CNT_W-1:0]    hist;     // bin 7 upper
  } swr_mon_result_t;

endpackage
