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
  localparam int unsigned SWR_ITR_REF_W = 24;  // reference phase, 2^-24 cycle
  localparam int unsigned SWR_ITR_FREF_W = 23;  // reference step F
  localparam int unsigned SWR_ITR_TRIG_W = 8;  // reference table values
  localparam int unsigned SWR_ITR_UPD_W = 40;  // loop updates before saturation
  localparam int unsigned SWR_ITR_LOAD_W = 39;  // negated acquisition results

  localparam int unsigned SWR_ITR_COMP_F_W = 28;  // scaled components of block A
  localparam int unsigned SWR_ITR_COMP_S_W = 30;
  localparam int unsigned SWR_ITR_COMP_R_W = 26;
  localparam int unsigned SWR_ITR_WEIGHT_F_W = 19;  // block-B weights
  localparam int unsigned SWR_ITR_WEIGHT_S_W = 20;
  localparam int unsigned SWR_ITR_WEIGHT_R_W = 21;
  localparam int unsigned SWR_ITR_SUM_F_W = 27;  // block-B sums, each word's share floored by 2^4
  localparam int unsigned SWR_ITR_SUM_S_W = 28;
  localparam int unsigned SWR_ITR_SUM_R_W = 33;
  localparam int unsigned SWR_ITR_THT_W = 30;  // phase of block A in NCO units
  localparam int unsigned SWR_ITR_NORM_W = 10;  // amplitude normalization NR
  localparam int unsigned SWR_ITR_WORD_W = 6;  // sample words of an epoch, held at 63
  localparam int unsigned SWR_ITR_WINDOW_W = 24;  // refinement window sum S
  localparam int unsigned SWR_ITR_KN_W = 17;  // refinement scale KN
  localparam int unsigned SWR_ITR_TT_W = 18;  // tau^2 in 2^-16
  localparam int unsigned SWR_ITR_FINE_F_W = 25;  // refinement frequency step dF
  localparam int unsigned SWR_ITR_FINE_D_W = 27;  // refinement phase step

  typedef logic [SWR_ITR_FREF_W-1:0] swr_itr_fref_t;
  typedef logic signed [SWR_ITR_WINDOW_W-1:0] swr_itr_window_t;
  typedef logic signed [SWR_ITR_TRIG_W-1:0] swr_itr_trig_t;

  // Block A scaled for the weights of block B
  typedef struct packed {
    logic signed [SWR_ITR_COMP_F_W-1:0] f_re;
    logic signed [SWR_ITR_COMP_F_W-1:0] f_im;
    logic signed [SWR_ITR_COMP_S_W-1:0] s_re;
    logic signed [SWR_ITR_COMP_S_W-1:0] s_im;
    logic signed [SWR_ITR_COMP_R_W-1:0] r_re;
    logic signed [SWR_ITR_COMP_R_W-1:0] r_im;
  } swr_itr_comp_t;

  // rha(2^16 * 128 / (128 + i + 0.5))
  function automatic logic [16:0] swr_itr_recip_tau(input logic [6:0] index);
    unique case (index)
      7'd0:   return 17'd65281;
      7'd1:   return 17'd64777;
      7'd2:   return 17'd64281;
      7'd3:   return 17'd63792;
      7'd4:   return 17'd63310;
      7'd5:   return 17'd62836;
      7'd6:   return 17'd62369;
      7'd7:   return 17'd61909;
      7'd8:   return 17'd61455;
      7'd9:   return 17'd61008;
      7'd10:  return 17'd60568;
      7'd11:  return 17'd60133;
      7'd12:  return 17'd59705;
      7'd13:  return 17'd59283;
      7'd14:  return 17'd58867;
      7'd15:  return 17'd58457;
      7'd16:  return 17'd58053;
      7'd17:  return 17'd57654;
      7'd18:  return 17'd57260;
      7'd19:  return 17'd56872;
      7'd20:  return 17'd56489;
      7'd21:  return 17'd56111;
      7'd22:  return 17'd55738;
      7'd23:  return 17'd55370;
      7'd24:  return 17'd55007;
      7'd25:  return 17'd54649;
      7'd26:  return 17'd54295;
      7'd27:  return 17'd53946;
      7'd28:  return 17'd53601;
      7'd29:  return 17'd53261;
      7'd30:  return 17'd52925;
      7'd31:  return 17'd52593;
      7'd32:  return 17'd52265;
      7'd33:  return 17'd51942;
      7'd34:  return 17'd51622;
      7'd35:  return 17'd51306;
      7'd36:  return 17'd50995;
      7'd37:  return 17'd50686;
      7'd38:  return 17'd50382;
      7'd39:  return 17'd50081;
      7'd40:  return 17'd49784;
      7'd41:  return 17'd49490;
      7'd42:  return 17'd49200;
      7'd43:  return 17'd48913;
      7'd44:  return 17'd48630;
      7'd45:  return 17'd48349;
      7'd46:  return 17'd48072;
      7'd47:  return 17'd47798;
      7'd48:  return 17'd47528;
      7'd49:  return 17'd47260;
      7'd50:  return 17'd46995;
      7'd51:  return 17'd46733;
      7'd52:  return 17'd46474;
      7'd53:  return 17'd46218;
      7'd54:  return 17'd45965;
      7'd55:  return 17'd45714;
      7'd56:  return 17'd45467;
      7'd57:  return 17'd45222;
      7'd58:  return 17'd44979;
      7'd59:  return 17'd44739;
      7'd60:  return 17'd44502;
      7'd61:  return 17'd44267;
      7'd62:  return 17'd44035;
      7'd63:  return 17'd43805;
      7'd64:  return 17'd43577;
      7'd65:  return 17'd43352;
      7'd66:  return 17'd43129;
      7'd67:  return 17'd42908;
      7'd68:  return 17'd42690;
      7'd69:  return 17'd42474;
      7'd70:  return 17'd42260;
      7'd71:  return 17'd42048;
      7'd72:  return 17'd41838;
      7'd73:  return 17'd41631;
      7'd74:  return 17'd41425;
      7'd75:  return 17'd41222;
      7'd76:  return 17'd41020;
      7'd77:  return 17'd40820;
      7'd78:  return 17'd40623;
      7'd79:  return 17'd40427;
      7'd80:  return 17'd40233;
      7'd81:  return 17'd40041;
      7'd82:  return 17'd39851;
      7'd83:  return 17'd39662;
      7'd84:  return 17'd39476;
      7'd85:  return 17'd39291;
      7'd86:  return 17'd39108;
      7'd87:  return 17'd38926;
      7'd88:  return 17'd38746;
      7'd89:  return 17'd38568;
      7'd90:  return 17'd38392;
      7'd91:  return 17'd38217;
      7'd92:  return 17'd38044;
      7'd93:  return 17'd37872;
      7'd94:  return 17'd37702;
      7'd95:  return 17'd37533;
      7'd96:  return 17'd37366;
      7'd97:  return 17'd37200;
      7'd98:  return 17'd37036;
      7'd99:  return 17'd36873;
      7'd100: return 17'd36712;
      7'd101: return 17'd36552;
      7'd102: return 17'd36393;
      7'd103: return 17'd36236;
      7'd104: return 17'd36080;
      7'd105: return 17'd35926;
      7'd106: return 17'd35772;
      7'd107: return 17'd35620;
      7'd108: return 17'd35470;
      7'd109: return 17'd35320;
      7'd110: return 17'd35172;
      7'd111: return 17'd35026;
      7'd112: return 17'd34880;
      7'd113: return 17'd34735;
      7'd114: return 17'd34592;
      7'd115: return 17'd34450;
      7'd116: return 17'd34309;
      7'd117: return 17'd34169;
      7'd118: return 17'd34031;
      7'd119: return 17'd33893;
      7'd120: return 17'd33757;
      7'd121: return 17'd33622;
      7'd122: return 17'd33487;
      7'd123: return 17'd33354;
      7'd124: return 17'd33222;
      7'd125: return 17'd33091;
      7'd126: return 17'd32961;
      7'd127: return 17'd32832;
    endcase
  endfunction

  // rha(2^21 / (32 + i + 0.5)), the reciprocal of a power from its five bits below the leading one
  function automatic logic [15:0] swr_itr_recip_power(input logic [4:0] index);
    unique case (index)
      5'd0:  return 16'd64528;
      5'd1:  return 16'd62602;
      5'd2:  return 16'd60787;
      5'd3:  return 16'd59075;
      5'd4:  return 16'd57456;
      5'd5:  return 16'd55924;
      5'd6:  return 16'd54471;
      5'd7:  return 16'd53092;
      5'd8:  return 16'd51782;
      5'd9:  return 16'd50534;
      5'd10: return 16'd49345;
      5'd11: return 16'd48210;
      5'd12: return 16'd47127;
      5'd13: return 16'd46091;
      5'd14: return 16'd45100;
      5'd15: return 16'd44151;
      5'd16: return 16'd43240;
      5'd17: return 16'd42367;
      5'd18: return 16'd41528;
      5'd19: return 16'd40721;
      5'd20: return 16'd39946;
      5'd21: return 16'd39199;
      5'd22: return 16'd38480;
      5'd23: return 16'd37787;
      5'd24: return 16'd37118;
      5'd25: return 16'd36472;
      5'd26: return 16'd35849;
      5'd27: return 16'd35246;
      5'd28: return 16'd34664;
      5'd29: return 16'd34100;
      5'd30: return 16'd33554;
      5'd31: return 16'd33026;
    endcase
  endfunction

  // rha(2^24 (2/pi) (24 / (8 len)) / span) for block B ending at word BL = i + 18, with
  // BF = max(13, BL - 9), len = BL - BF + 1 and span = 4 (BF + BL) - 24
  function automatic logic [15:0] swr_itr_gain_b(input logic [4:0] index);
    unique case (index)
      5'd0:    return 16'd53404;
      5'd1:    return 16'd44014;
      5'd2:    return 16'd37086;
      5'd3:    return 16'd31788;
      5'd4:    return 16'd27623;
      5'd5:    return 16'd25840;
      5'd6:    return 16'd24274;
      5'd7:    return 16'd22887;
      5'd8:    return 16'd21650;
      5'd9:    return 16'd20540;
      5'd10:   return 16'd19538;
      5'd11:   return 16'd18629;
      5'd12:   return 16'd17801;
      5'd13:   return 16'd17044;
      5'd14:   return 16'd16348;
      5'd15:   return 16'd15707;
      5'd16:   return 16'd15114;
      5'd17:   return 16'd14565;
      5'd18:   return 16'd14054;
      default: return 16'd14054;
    endcase
  endfunction

  // rha(2^17 / (6 (k + 21) + 3)), 2^9 over the amplitude ratio of block B to block A
  function automatic logic [9:0] swr_itr_ratio_norm(input logic [6:0] index);
    unique case (index)
      7'd0: return 10'd1016;
      7'd1: return 10'd971;
      7'd2: return 10'd930;
      7'd3: return 10'd892;
      7'd4: return 10'd857;
      7'd5: return 10'd824;
      7'd6: return 10'd794;
      7'd7: return 10'd767;
      7'd8: return 10'd741;
      7'd9: return 10'd716;
      7'd10: return 10'd694;
      7'd11: return 10'd672;
      7'd12: return 10'd652;
      7'd13: return 10'd633;
      7'd14: return 10'd615;
      7'd15: return 10'd599;
      7'd16: return 10'd583;
      7'd17: return 10'd567;
      7'd18: return 10'd553;
      7'd19: return 10'd539;
      7'd20: return 10'd526;
      7'd21: return 10'd514;
      7'd22: return 10'd502;
      7'd23: return 10'd491;
      7'd24: return 10'd480;
      7'd25: return 10'd470;
      7'd26: return 10'd460;
      7'd27: return 10'd450;
      7'd28: return 10'd441;
      7'd29: return 10'd433;
      7'd30: return 10'd424;
      7'd31: return 10'd416;
      7'd32: return 10'd408;
      7'd33: return 10'd401;
      7'd34: return 10'd394;
      7'd35: return 10'd387;
      7'd36: return 10'd380;
      7'd37: return 10'd373;
      7'd38: return 10'd367;
      7'd39: return 10'd361;
      7'd40: return 10'd355;
      7'd41: return 10'd350;
      7'd42: return 10'd344;
      7'd43: return 10'd339;
      7'd44: return 10'd334;
      7'd45: return 10'd329;
      7'd46: return 10'd324;
      7'd47: return 10'd319;
      7'd48: return 10'd314;
      7'd49: return 10'd310;
      7'd50: return 10'd306;
      7'd51: return 10'd301;
      7'd52: return 10'd297;
      7'd53: return 10'd293;
      7'd54: return 10'd289;
      7'd55: return 10'd286;
      7'd56: return 10'd282;
      7'd57: return 10'd278;
      7'd58: return 10'd275;
      7'd59: return 10'd271;
      7'd60: return 10'd268;
      7'd61: return 10'd265;
      7'd62: return 10'd262;
      7'd63: return 10'd259;
      7'd64: return 10'd256;
      default: return 10'd256;
    endcase
  endfunction

  // rha(127 * cos(2 pi k / 256)) for k = 0 to 64
  function automatic logic [6:0] swr_itr_quarter_cos(input logic [6:0] index);
    unique case (index)
      7'd0: return 7'd127;
      7'd1: return 7'd127;
      7'd2: return 7'd127;
      7'd3: return 7'd127;
      7'd4: return 7'd126;
      7'd5: return 7'd126;
      7'd6: return 7'd126;
      7'd7: return 7'd125;
      7'd8: return 7'd125;
      7'd9: return 7'd124;
      7'd10: return 7'd123;
      7'd11: return 7'd122;
      7'd12: return 7'd122;
      7'd13: return 7'd121;
      7'd14: return 7'd120;
      7'd15: return 7'd118;
      7'd16: return 7'd117;
      7'd17: return 7'd116;
      7'd18: return 7'd115;
      7'd19: return 7'd113;
      7'd20: return 7'd112;
      7'd21: return 7'd111;
      7'd22: return 7'd109;
      7'd23: return 7'd107;
      7'd24: return 7'd106;
      7'd25: return 7'd104;
      7'd26: return 7'd102;
      7'd27: return 7'd100;
      7'd28: return 7'd98;
      7'd29: return 7'd96;
      7'd30: return 7'd94;
      7'd31: return 7'd92;
      7'd32: return 7'd90;
      7'd33: return 7'd88;
      7'd34: return 7'd85;
      7'd35: return 7'd83;
      7'd36: return 7'd81;
      7'd37: return 7'd78;
      7'd38: return 7'd76;
      7'd39: return 7'd73;
      7'd40: return 7'd71;
      7'd41: return 7'd68;
      7'd42: return 7'd65;
      7'd43: return 7'd63;
      7'd44: return 7'd60;
      7'd45: return 7'd57;
      7'd46: return 7'd54;
      7'd47: return 7'd51;
      7'd48: return 7'd49;
      7'd49: return 7'd46;
      7'd50: return 7'd43;
      7'd51: return 7'd40;
      7'd52: return 7'd37;
      7'd53: return 7'd34;
      7'd54: return 7'd31;
      7'd55: return 7'd28;
      7'd56: return 7'd25;
      7'd57: return 7'd22;
      7'd58: return 7'd19;
      7'd59: return 7'd16;
      7'd60: return 7'd12;
      7'd61: return 7'd9;
      7'd62: return 7'd6;
      7'd63: return 7'd3;
      7'd64: return 7'd0;
      default: return 7'd0;
    endcase
  endfunction

  function automatic swr_itr_trig_t swr_itr_cos(input logic [7:0] phase);
    logic [6:0] up;
    logic [6:0] down;
    up   = swr_itr_quarter_cos({1'b0, phase[5:0]});
    down = swr_itr_quarter_cos(7'd64 - {1'b0, phase[5:0]});
    unique case (phase[7:6])
      2'd0: return swr_itr_trig_t'({1'b0, up});
      2'd1: return -swr_itr_trig_t'({1'b0, down});
      2'd2: return -swr_itr_trig_t'({1'b0, up});
      default: return swr_itr_trig_t'({1'b0, down});
    endcase
  endfunction

  function automatic swr_itr_trig_t swr_itr_sin(input logic [7:0] phase);
    return swr_itr_cos(phase - 8'd64);
  endfunction

  // RADIX-4 DIGITS
  // A digit of -2 to 2 as magnitude and sign, from three overlapping bits of its value
  typedef struct packed {
    logic neg;
    logic two;
    logic one;
  } swr_itr_digit_t;

  function automatic swr_itr_digit_t swr_itr_digit(input logic [2:0] bits);
    unique case (bits)
      3'b001, 3'b010: return '{neg: 1'b0, two: 1'b0, one: 1'b1};
      3'b011:         return '{neg: 1'b0, two: 1'b1, one: 1'b0};
      3'b100:         return '{neg: 1'b1, two: 1'b1, one: 1'b0};
      3'b101, 3'b110: return '{neg: 1'b1, two: 1'b0, one: 1'b1};
      default:        return '0;
    endcase
  endfunction

endpackage
