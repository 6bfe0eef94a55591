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

  // FRACTIONS BELOW IVAR
  // Kept beside the copies, because no bank or snapshot holds them.
  localparam int unsigned DDNP_FRAC_W = 3;

  typedef logic [SWR_PATTERNS-1:0][DDNP_FRAC_W-1:0] ddnp_fracs_t;
  typedef ddnp_fracs_t [SWR_BANKS-1:0] ddnp_all_fracs_t;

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

  // A radix-16 digit of a tap as its sign and magnitude 0 to 8. The digits are
  // formed from the table before the bank select, and the negated multiples
  // beside the multiples, so that a digit only picks one value.
  typedef struct packed {
    logic       neg;
    logic [3:0] mag;
  } ddnp_pick_t;

  typedef struct packed {
    ddnp_pick_t high;
    ddnp_pick_t low;
  } ddnp_tap_pick_t;

  function automatic ddnp_pick_t ddnp_pick_of(input logic signed [4:0] d);
    ddnp_pick_t p;
    p.neg = d[4];
    p.mag = d[4] ? 4'(-d) : 4'(d);
    return p;
  endfunction

  function automatic ddnp_tap_pick_t ddnp_tap_pick(input logic signed [DDNP_TAP_W-1:0] w);
    ddnp_tap_pick_t t;
    t.low  = ddnp_pick_of(signed'({w[3], w[3:0]}));
    t.high = ddnp_pick_of(5'(signed'(w[7:4])) + signed'({4'b0, w[3]}));
    return t;
  endfunction

  function automatic ddnp_mults_t ddnp_negated_multiples(input logic signed [SWR_Y_W-1:0] y);
    ddnp_mults_t n;
    ddnp_mult_t  y1;
    y1   = DDNP_MULT_W'(y);
    n[0] = '0;
    n[1] = -y1;
    n[2] = -(y1 <<< 1);
    n[3] = -y1 - (y1 <<< 1);
    n[4] = -(y1 <<< 2);
    n[5] = -y1 - (y1 <<< 2);
    n[6] = -(y1 <<< 1) - (y1 <<< 2);
    n[7] = y1 - (y1 <<< 3);
    n[8] = -(y1 <<< 3);
    return n;
  endfunction

  function automatic ddnp_mult_t ddnp_digit(input ddnp_pick_t p, input ddnp_mults_t m,
                                            input ddnp_mults_t n);
    ddnp_mult_t value;
    value = '0;
    for (int k = 0; k < 9; k++) begin
      if (p.mag == 4'(k)) value = p.neg ? n[k] : m[k];
    end
    return value;
  endfunction

  // Tap times sample as its two digit products, 16 high plus low
  typedef struct packed {
    ddnp_mult_t high;
    ddnp_mult_t low;
  } ddnp_digits_t;

  function automatic ddnp_digits_t ddnp_tap_digits(input ddnp_tap_pick_t t, input ddnp_mults_t m,
                                                   input ddnp_mults_t n);
    ddnp_digits_t digits;
    digits.high = ddnp_digit(t.high, m, n);
    digits.low  = ddnp_digit(t.low, m, n);
    return digits;
  endfunction

endpackage
