// Widths and slot types shared by the timing-recovery modules.
package swr_itr_pkg;

  import swr_pkg::*;

  // INTERPOLATOR
  localparam int unsigned SWR_ITR_TAPS = 6;
  localparam int unsigned SWR_ITR_PHASE_W = 6;
  localparam int unsigned SWR_ITR_COEF_W = 12;
  localparam int unsigned SWR_ITR_PROD_W = SWR_X_W + SWR_ITR_COEF_W;  // 20
  localparam int unsigned SWR_ITR_ACC_W = 21;
  localparam int unsigned SWR_ITR_HIST = 3 * SWR_LANES;  // words W-2, W-1, W
  localparam int unsigned SWR_ITR_BASE_W = 4;  // base sample -1 to 7

  typedef logic signed [SWR_ITR_TAPS-1:0][SWR_ITR_COEF_W-1:0] swr_itr_coef_row_t;
  typedef logic signed [SWR_X_W-1:0] swr_itr_sample_t;

  // NCO
  localparam int unsigned SWR_ITR_FRAC_W = 24;
  localparam int unsigned SWR_ITR_POS_W = 30;
  localparam int unsigned SWR_ITR_FREQ_W = 24;  // saturated range of freq
  localparam int unsigned SWR_ITR_TAU_W = 32;
  localparam int unsigned SWR_ITR_STEP_W = 27;  // tau_n, below 2^25 for tau < 2
  localparam int unsigned SWR_ITR_COUNT_W = 4;  // 0 to 8 instants
  localparam int unsigned SWR_ITR_BIT_W = 20;  // bit counters of a sector

  typedef logic signed [SWR_ITR_POS_W-1:0] swr_itr_pos_t;
  typedef logic [SWR_ITR_BIT_W-1:0] swr_itr_bit_t;

  // SECTOR CONTROL CARRIED WITH A SLOT
  typedef struct packed {
    logic                  bank_load;
    logic [SWR_BANK_W-1:0] bank;
    logic [SWR_SEQ_W-1:0]  seq;
    logic                  snap_en;
    logic                  bank_miss;
  } swr_itr_sector_t;

  typedef enum logic [1:0] {
    SWR_ITR_FLUSH_NONE    = 2'd0,
    SWR_ITR_FLUSH_ABORT   = 2'd1,
    SWR_ITR_FLUSH_SERVO   = 2'd2,
    SWR_ITR_FLUSH_OVERRUN = 2'd3
  } swr_itr_flush_t;

  // One decision-pipeline slot: a decision, an sos token or a flush
  typedef struct packed {
    logic                       valid;
    logic                       sos;
    swr_itr_flush_t             flush;
    logic                       epoch;    // toggles at every zero-phase start
    logic [SWR_ITR_COUNT_W-1:0] count;
    swr_itr_bit_t               acq_bit;  // first bit since the zero-phase start
    swr_itr_sector_t            sector;
  } swr_itr_slot_t;

  // ACQUISITION
  localparam int unsigned SWR_ITR_BLOCK_W = 14;  // block sums
  localparam int unsigned SWR_ITR_W_W = 18;  // frequency weights
  localparam int unsigned SWR_ITR_WP_W = 20;  // phase weights
  localparam int unsigned SWR_ITR_UPD_W = 40;  // loop updates before saturation

endpackage
