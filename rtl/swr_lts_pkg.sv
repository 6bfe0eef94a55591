// Widths and stage types shared by the transition-shift modules.
package swr_lts_pkg;

  import swr_pkg::*;

  // SPAN OF THE HISTORY
  localparam int unsigned SWR_LTS_SPAN = 3 * SWR_LANES;  // previous, evaluated and arriving word
  localparam int unsigned SWR_LTS_FIRST_E = 5;  // first bit of the span whose shift is needed
  localparam int unsigned SWR_LTS_FIRST_ERR = 7;
  localparam int unsigned SWR_LTS_LAST_ERR = 17;

  // WIDTHS
  localparam int unsigned SWR_LTS_V_W = 11;
  localparam int unsigned SWR_LTS_KE_W = 14;  // kernel correction times an estimate
  localparam int unsigned SWR_LTS_K_W = 16;
  localparam int unsigned SWR_LTS_X_W = 23;
  localparam int unsigned SWR_LTS_ERR_W = 12;
  localparam int unsigned SWR_LTS_H_W = 12;
  localparam int unsigned SWR_LTS_Z_W = 25;
  localparam int unsigned SWR_LTS_PSUM_W = 28;
  localparam int unsigned SWR_LTS_S_W = 32;
  localparam int unsigned SWR_LTS_D_W = SWR_LTS_S_W + 10;  // a window sum scaled by 1024
  localparam int unsigned SWR_LTS_ACC_W = 24;
  localparam int unsigned SWR_LTS_ERRS = SWR_LTS_LAST_ERR - SWR_LTS_FIRST_ERR + 1;

  typedef logic signed [SWR_TGT_W-1:0] swr_lts_tap_t;
  typedef logic [SWR_LTS_CLASSES-1:0][SWR_LTS_W-1:0] swr_lts_est_t;
  typedef logic [SWR_LTS_TAPS-1:0][SWR_LTS_H_W-1:0] swr_lts_kernel_t;  // tap 0 at bit i-1
  typedef logic [SWR_LTS_TAPS-1:0][SWR_LTS_CLASSES-1:0][SWR_LTS_KE_W-1:0] swr_lts_table_t;
  typedef logic [SWR_LTS_ERRS-1:0][SWR_LTS_ERR_W-1:0] swr_lts_errs_t;  // entry 0 is bit 7 of the span
  // window sums times 2^(10 - shift), shift being the loop's gain shift
  typedef logic [SWR_LTS_CLASSES-1:0][SWR_LTS_D_W-1:0] swr_lts_sums_t;

  // Markers that travel with a word to the integrator, so loads, window ends and
  // snapshots reach it in stream order.
  typedef struct packed {
    logic                  load;
    logic                  window_end;
    logic                  close;
    logic                  snap_en;
    logic [SWR_SEQ_W-1:0]  seq;
    logic [SWR_BANK_W-1:0] bank;
    logic                  en;
    logic [3:0]            shift;
    swr_lts_est_t          est;
  } swr_lts_marker_t;

  // Transitions of the evaluated word after the error stages
  typedef struct packed {
    logic [SWR_LANES-1:0]      used;
    logic [SWR_LANES-1:0]      rising;
    logic [SWR_LANES-1:0][2:0] klass;
  } swr_lts_edges_t;

endpackage
