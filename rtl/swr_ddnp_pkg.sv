// Widths, working-table layout and shared arithmetic of the DDNP unit.
package swr_ddnp_pkg;

  import swr_pkg::*;

  // WIDTHS
  localparam int unsigned DDNP_TAP_W = 8;  // predictor tap, 1/128
  localparam int unsigned DDNP_RES_W = 8;  // residual mean, 1/64
  localparam int unsigned DDNP_VAR_W = 8;  // inverse variance, 1/8
  localparam int unsigned DDNP_MEAN_W = 10;  // effective mean, 1/64
  localparam int unsigned DDNP_C_W = 12;  // whitened mean, 1/64
  localparam int unsigned DDNP_MAG_W = 7;  // magnitude of the whitened error
  localparam int unsigned DDNP_SQ_W = 14;
  localparam int unsigned DDNP_PROD_W = 22;
  localparam int unsigned DDNP_PP_W = 16;  // tap times sample
  localparam int unsigned DDNP_MULT_W = 12;  // small multiple of a sample
  localparam int unsigned DDNP_TERMS = 2 * SWR_PATTERNS;
  localparam int unsigned DDNP_GROUPS = 8;  // builder issues four patterns a cycle
  localparam int unsigned DDNP_GROUP_W = 3;

  localparam int unsigned DDNP_BM_MAX = (1 << SWR_BM_W) - 1;

  // WORKING TABLE OF ONE COPY
  typedef struct packed {
    logic signed [DDNP_TAP_W-1:0] w2;
    logic signed [DDNP_TAP_W-1:0] w1;
  } ddnp_taps_t;

  typedef logic signed [DDNP_MEAN_W-1:0] ddnp_mean_t;
  typedef logic signed [DDNP_C_W-1:0] ddnp_c_t;

  typedef struct packed {
    ddnp_taps_t [SWR_PATTERNS-1:0]           taps;
    ddnp_c_t [SWR_PATTERNS-1:0]              c;
    logic [SWR_PATTERNS-1:0][DDNP_VAR_W-1:0] ivar;
    logic [SWR_PATTERNS-1:0][7:0]            lvar;
    ddnp_mean_t [SWR_PATTERNS-1:0][2:0]      mean;  // M0, M1, M2
  } ddnp_work_t;

  typedef ddnp_work_t [SWR_BANKS-1:0] ddnp_works_t;

  // INPUTS OF ONE COPY
  typedef struct packed {
    swr_ddnp_entry_t [SWR_PATTERNS-1:0]        entry;
    logic [SWR_TGT_TAPS-1:0][SWR_TGT_W-1:0]    tgt;    // g2 upper, g1 lower
    logic [SWR_LTS_CLASSES-1:0][SWR_LTS_W-1:0] est;
    swr_ddnp_ctl_par_t                         ctl;
  } ddnp_copy_t;

  typedef ddnp_copy_t [SWR_BANKS-1:0] ddnp_copies_t;

  // Tap times sample through radix-16 recoding of the tap. The multiples 0 to 8
  // of the sample are formed once and shared by every pattern.
  typedef logic signed [DDNP_MULT_W-1:0] ddnp_mult_t;
  typedef ddnp_mult_t [8:0] ddnp_mults_t;

  function automatic ddnp_mults_t ddnp_multiples(input logic signed [SWR_Y_W-1:0] y);
    ddnp_mults_t m;
    ddnp_mult_t  y1;
    ddnp_mult_t  y3;
    ddnp_mult_t  y5;
    ddnp_mult_t  y7;
    y1   = DDNP_MULT_W'(y);
    y3   = y1 + (y1 <<< 1);
    y5   = y1 + (y1 <<< 2);
    y7   = (y1 <<< 3) - y1;
    m[0] = '0;
    m[1] = y1;
    m[2] = y1 <<< 1;
    m[3] = y3;
    m[4] = y1 <<< 2;
    m[5] = y5;
    m[6] = y3 <<< 1;
    m[7] = y7;
    m[8] = y1 <<< 3;
    return m;
  endfunction

  function automatic logic signed [DDNP_PP_W-1:0] ddnp_digit(input logic signed [4:0] d,
                                                             input ddnp_mults_t m);
    logic [3:0] mag;
    logic signed [DDNP_PP_W-1:0] sel;
    mag = d[4] ? 4'(-d) : 4'(d);
    case (mag)
      4'd0: sel = DDNP_PP_W'(m[0]);
      4'd1: sel = DDNP_PP_W'(m[1]);
      4'd2: sel = DDNP_PP_W'(m[2]);
      4'd3: sel = DDNP_PP_W'(m[3]);
      4'd4: sel = DDNP_PP_W'(m[4]);
      4'd5: sel = DDNP_PP_W'(m[5]);
      4'd6: sel = DDNP_PP_W'(m[6]);
      4'd7: sel = DDNP_PP_W'(m[7]);
      4'd8: sel = DDNP_PP_W'(m[8]);
      default: sel = '0;
    endcase
    return d[4] ? -sel : sel;
  endfunction

  function automatic logic signed [DDNP_PP_W-1:0] ddnp_tap_mul(
      input logic signed [DDNP_TAP_W-1:0] w, input ddnp_mults_t m);
    logic signed [4:0] low;
    logic signed [4:0] high;
    low  = signed'({w[3], w[3:0]});
    high = 5'(signed'(w[7:4])) + signed'({4'b0, w[3]});
    return (ddnp_digit(high, m) <<< 4) + ddnp_digit(low, m);
  endfunction

endpackage
