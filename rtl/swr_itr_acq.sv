// Preamble acquisition: block phases, frequency estimate and the preamble timing error.
module swr_itr_acq
  import swr_pkg::*;
  import swr_itr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic seq_acq_zps,
    input logic nco_epoch,
    input logic [SWR_ITR_TAU_W-2:14] par_tau,  // tau in 2^-16, below 2
    input logic par_ff_en,
    input swr_itr_slot_t interp_slot,
    input logic [SWR_LANES-1:0][SWR_Z_W-1:0] interp_z,
    output logic acq_nco_enable,
    output logic acq_nco_ready,
    output logic signed [SWR_ITR_POS_W-1:0] acq_nco_step,
    output logic signed [SWR_ITR_TAU_W-1:0] acq_nco_fest,
    output logic acq_loop_valid,
    output logic signed [1:0][SWR_Z_W+2:0] acq_loop_group
);

  localparam int unsigned AFirst = 4;
  localparam int unsigned ALast = 35;
  localparam int unsigned BFirst = 64;
  localparam int unsigned BLast = 95;
  localparam int unsigned LoopFirst = 153;
  localparam int unsigned PreambleBits = 192;
  localparam int unsigned CordicW = 19;
  localparam int unsigned AngleW = 18;
  localparam int unsigned UnitW = 16;
  localparam int unsigned Iterations = 10;
  localparam int unsigned KF = 18274;  // rha(2^20 * K4 * (2/pi) / 60)
  localparam int unsigned UnitStart = 9949;
  localparam int unsigned AmplitudeMin = 1 << 13;
  localparam int unsigned GroupW = SWR_Z_W + 3;
  localparam int unsigned TermW = SWR_Z_W + 2;

  typedef logic signed [SWR_ITR_BLOCK_W-1:0] block_t;
  typedef logic signed [GroupW-1:0] group_t;
  typedef logic signed [CordicW-1:0] cordic_t;
  typedef logic signed [AngleW-1:0] angle_t;
  typedef logic signed [UnitW-1:0] unit_t;

  localparam logic [Iterations-1:0][AngleW-1:0] Angle = {
    AngleW'(81),
    AngleW'(163),
    AngleW'(326),
    AngleW'(652),
    AngleW'(1303),
    AngleW'(2604),
    AngleW'(5188),
    AngleW'(10221),
    AngleW'(19344),
    AngleW'(32768)
  };

  function automatic logic [15:0] recip(input logic [4:0] idx);
    unique case (idx)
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

  // Only decisions of this epoch count here
  logic unused_slot;
  assign unused_slot = ^{interp_slot.sos, interp_slot.flush, interp_slot.sector};

  // SLOT OF THIS EPOCH
  logic         slot_live;
  swr_itr_bit_t slot_first;

  assign slot_live  = interp_slot.valid && (interp_slot.count != '0) && (interp_slot.epoch == nco_epoch);
  assign slot_first = interp_slot.acq_bit;

  // BLOCK TERMS
  logic        [        1:0] align_q;  // pattern alignment q of block A
  logic signed [SWR_Z_W-1:0] last_z_q;
  group_t      [        1:0] sum_r_c;
  group_t      [        1:0] sum_i_c;
  group_t      [        1:0] sum_mm_c;
  logic                      in_a_c;
  logic                      in_b_c;
  logic                      done_a_c;
  logic                      done_b_c;
  logic                      in_loop_c;

  always_comb begin
    sum_r_c  = '0;
    sum_i_c  = '0;
    sum_mm_c = '0;
    in_a_c   = 1'b0;
    in_b_c   = 1'b0;
    for (int j = 0; j < SWR_LANES; j++) begin
      swr_itr_bit_t               k;
      logic signed  [SWR_Z_W-1:0] z;
      logic signed  [SWR_Z_W-1:0] z_prev;
      logic                       use_a;
      logic                       use_b;
      logic                       use_mm;
      logic         [        1:0] phase;
      logic         [        1:0] level_phase;
      logic                       level_low;
      logic                       prev_low;
      logic signed  [  TermW-1:0] term;

      k = slot_first + swr_itr_bit_t'(j);
      z = signed'(interp_z[j]);
      z_prev = (j == 0) ? last_z_q : signed'(interp_z[(j+SWR_LANES-1)%SWR_LANES]);
      use_a  = slot_live && (j < int'(interp_slot.count)) && (k >= swr_itr_bit_t'(AFirst)) &&
               (k <= swr_itr_bit_t'(ALast));
      use_b  = slot_live && (j < int'(interp_slot.count)) && (k >= swr_itr_bit_t'(BFirst)) &&
               (k <= swr_itr_bit_t'(BLast));
      use_mm = slot_live && (j < int'(interp_slot.count)) &&
               (slot_first >= swr_itr_bit_t'(LoopFirst)) && (k < swr_itr_bit_t'(PreambleBits));
      phase = k[1:0];

      // reference r = (+1, +1, -1, -1) and i = (+1, -1, -1, +1)
      if (use_a || use_b) begin
        sum_r_c[j/4] = sum_r_c[j/4] + (phase[1] ? -group_t'(z) : group_t'(z));
        sum_i_c[j/4] = sum_i_c[j/4] + ((phase == 2'd1 || phase == 2'd2) ? -group_t'(z) : group_t'(z));
      end
      in_a_c = in_a_c || use_a;
      in_b_c = in_b_c || use_b;

      // Mueller-Muller on the known pattern, a_k = r[(k + q) mod 4]
      // a is -1 where (k + q) mod 4 is 2 or 3
      level_phase = phase + align_q;
      level_low   = level_phase[1];
      prev_low    = level_phase[1] ^ !level_phase[0];
      term = level_low ? -TermW'(z_prev) : TermW'(z_prev);
      term = term - (prev_low ? -TermW'(z) : TermW'(z));
      if (use_mm) begin
        sum_mm_c[j/4] = sum_mm_c[j/4] + group_t'(term);
      end
    end
    done_a_c = slot_live && (slot_first <= swr_itr_bit_t'(ALast)) &&
               (slot_first + swr_itr_bit_t'(interp_slot.count) > swr_itr_bit_t'(ALast));
    done_b_c = slot_live && (slot_first <= swr_itr_bit_t'(BLast)) &&
               (slot_first + swr_itr_bit_t'(interp_slot.count) > swr_itr_bit_t'(BLast));
    in_loop_c = slot_live && (slot_first >= swr_itr_bit_t'(LoopFirst)) &&
                (slot_first < swr_itr_bit_t'(PreambleBits));
  end

  // STAGE 1: GROUP SUMS
  group_t [1:0] grp_r_q;
  group_t [1:0] grp_i_q;
  group_t [1:0] grp_mm_q;
  logic         grp_a_q;
  logic         grp_b_q;
  logic         grp_done_a_q;
  logic         grp_done_b_q;
  logic         grp_loop_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grp_r_q      <= '0;
      grp_i_q      <= '0;
      grp_mm_q     <= '0;
      grp_a_q      <= 1'b0;
      grp_b_q      <= 1'b0;
      grp_done_a_q <= 1'b0;
      grp_done_b_q <= 1'b0;
      grp_loop_q   <= 1'b0;
      last_z_q     <= '0;
    end else if (seq_acq_zps) begin
      grp_a_q      <= 1'b0;
      grp_b_q      <= 1'b0;
      grp_done_a_q <= 1'b0;
      grp_done_b_q <= 1'b0;
      grp_loop_q   <= 1'b0;
      last_z_q     <= '0;
    end else begin
      grp_r_q      <= sum_r_c;
      grp_i_q      <= sum_i_c;
      grp_mm_q     <= sum_mm_c;
      grp_a_q      <= in_a_c;
      grp_b_q      <= in_b_c;
      grp_done_a_q <= done_a_c;
      grp_done_b_q <= done_b_c;
      grp_loop_q   <= in_loop_c;
      if (slot_live) begin
        last_z_q <= signed'(interp_z[3'(interp_slot.count-SWR_ITR_COUNT_W'(1))]);
      end
    end
  end

  assign acq_loop_valid = grp_loop_q;
  assign acq_loop_group = grp_mm_q;

  // STAGE 2: BLOCK ACCUMULATORS AND THE FOLD OF BLOCK A
  block_t       r_a_q;
  block_t       i_a_q;
  block_t       r_b_q;
  block_t       i_b_q;
  logic         done_b_q;
  block_t       r_a_c;
  block_t       i_a_c;
  logic   [1:0] fold_q_c;
  block_t       fold_x_c;
  block_t       fold_y_c;

  function automatic void fold(input block_t r, input block_t i, output logic [1:0] q,
                               output block_t x, output block_t y);
    block_t abs_r;
    block_t abs_i;
    abs_r = r[SWR_ITR_BLOCK_W-1] ? -r : r;
    abs_i = i[SWR_ITR_BLOCK_W-1] ? -i : i;
    if (r >= abs_i) begin
      q = 2'd0;
      x = r;
      y = i;
    end else if (i >= abs_r) begin
      q = 2'd1;
      x = i;
      y = -r;
    end else if (-r >= abs_i) begin
      q = 2'd2;
      x = -r;
      y = -i;
    end else begin
      q = 2'd3;
      x = -i;
      y = r;
    end
  endfunction

  function automatic void rotate(input logic [1:0] q, input block_t r, input block_t i,
                                 output block_t x, output block_t y);
    unique case (q)
      2'd0: begin
        x = r;
        y = i;
      end
      2'd1: begin
        x = i;
        y = -r;
      end
      2'd2: begin
        x = -r;
        y = -i;
      end
      2'd3: begin
        x = -i;
        y = r;
      end
    endcase
  endfunction

  // Block B accumulates already rotated by block A's alignment, which is known by then
  block_t grp_x_c;
  block_t grp_y_c;

  always_comb begin
    rotate(align_q, block_t'(grp_r_q[0]) + block_t'(grp_r_q[1]),
           block_t'(grp_i_q[0]) + block_t'(grp_i_q[1]), grp_x_c, grp_y_c);
  end

  always_comb begin
    r_a_c = r_a_q + (grp_a_q ? block_t'(grp_r_q[0]) + block_t'(grp_r_q[1]) : '0);
    i_a_c = i_a_q + (grp_a_q ? block_t'(grp_i_q[0]) + block_t'(grp_i_q[1]) : '0);
    fold(r_a_c, i_a_c, fold_q_c, fold_x_c, fold_y_c);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_a_q    <= '0;
      i_a_q    <= '0;
      r_b_q    <= '0;
      i_b_q    <= '0;
      done_b_q <= 1'b0;
    end else if (seq_acq_zps) begin
      r_a_q    <= '0;
      i_a_q    <= '0;
      r_b_q    <= '0;
      i_b_q    <= '0;
      done_b_q <= 1'b0;
    end else begin
      r_a_q <= r_a_c;
      i_a_q <= i_a_c;
      if (grp_b_q) begin
        r_b_q <= r_b_q + grp_x_c;
        i_b_q <= i_b_q + grp_y_c;
      end
      done_b_q <= grp_done_b_q;
    end
  end

  // STATIC PRODUCTS OF TAU
  // tau changes only at a bank load, long before block A ends, so these settle in time.
  logic [16:0] tau16_q;
  logic [23:0] cf_hi_q;
  logic [23:0] cf_lo_q;
  logic [31:0] cf_tau_q;
  logic [36:0] cf25_q;
  logic [40:0] cfp_tau_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tau16_q   <= '0;
      cf_hi_q   <= '0;
      cf_lo_q   <= '0;
      cf_tau_q  <= '0;
      cf25_q    <= '0;
      cfp_tau_q <= '0;
    end else begin
      tau16_q   <= par_tau;
      cf_hi_q   <= 24'(tau16_q[16:8]) * 24'(KF);
      cf_lo_q   <= 24'(tau16_q[7:0]) * 24'(KF);
      cf_tau_q  <= (32'(cf_hi_q) << 8) + 32'(cf_lo_q);
      cf25_q    <= (37'(cf_tau_q) << 4) + (37'(cf_tau_q) << 3) + 37'(cf_tau_q);  // 25 = 281 - 256
      cfp_tau_q <= (41'(cf_tau_q) << 8) + 41'(cf25_q);
    end
  end

  // CORDIC, TWO ITERATIONS A CYCLE
  typedef enum logic [2:0] {
    CoefIdle,
    CoefIter01,
    CoefIter23,
    CoefIter45,
    CoefIter67,
    CoefIter89,
    CoefWeights,
    CoefReady
  } coef_state_e;

  coef_state_e        coef_state_q;
  cordic_t            cx_q;
  cordic_t            cy_q;
  angle_t             th_q;
  unit_t              ux_q;
  unit_t              uy_q;
  logic        [17:0] m4_q;
  logic        [ 4:0] lead_q;
  logic        [15:0] rt_q;
  logic               amp_ok_q;
  logic               weights_ok_q;

  cordic_t            cx_c;
  cordic_t            cy_c;
  angle_t             th_c;
  unit_t              ux_c;
  unit_t              uy_c;

  // Each state's pair of iterations has constant shifts, so no barrel shifter sits in the chain.
  typedef struct packed {
    cordic_t x;
    cordic_t y;
    angle_t  th;
    unit_t   ux;
    unit_t   uy;
  } cordic_state_t;

  function automatic cordic_state_t iterate(input cordic_state_t v, input int unsigned i);
    cordic_state_t r;
    if (v.y[CordicW-1]) begin
      r.x  = v.x - (v.y >>> i);
      r.y  = v.y + (v.x >>> i);
      r.ux = v.ux - (v.uy >>> i);
      r.uy = v.uy + (v.ux >>> i);
      r.th = v.th - angle_t'(Angle[i]);
    end else begin
      r.x  = v.x + (v.y >>> i);
      r.y  = v.y - (v.x >>> i);
      r.ux = v.ux + (v.uy >>> i);
      r.uy = v.uy - (v.ux >>> i);
      r.th = v.th + angle_t'(Angle[i]);
    end
    return r;
  endfunction

  cordic_state_t       now_c;
  cordic_state_t       next_c;
  cordic_state_t [4:0] pair_c;

  assign now_c = '{x: cx_q, y: cy_q, th: th_q, ux: ux_q, uy: uy_q};

  always_comb begin
    for (int p = 0; p < 5; p++) begin
      pair_c[p] = iterate(iterate(now_c, 2 * p), 2 * p + 1);
    end
    case (coef_state_q)
      CoefIter23: next_c = pair_c[1];
      CoefIter45: next_c = pair_c[2];
      CoefIter67: next_c = pair_c[3];
      CoefIter89: next_c = pair_c[4];
      default:    next_c = pair_c[0];
    endcase
  end

  assign cx_c = next_c.x;
  assign cy_c = next_c.y;
  assign th_c = next_c.th;
  assign ux_c = next_c.ux;
  assign uy_c = next_c.uy;

  // Leading one of the amplitude
  logic [4:0] lead_c;
  logic [4:0] idx_c;

  always_comb begin
    lead_c = '0;
    for (int b = 0; b < 18; b++) begin
      if (m4_q[b]) begin
        lead_c = 5'(b);
      end
    end
    idx_c = 5'((m4_q >> (lead_c - 5'd5)) & 18'd31);
  end

  // COEFFICIENTS
  logic [31:0] pr_a_q;  // CF[31:16] * RT
  logic [31:0] pr_b_q;  // CF[15:0] * RT
  logic [24:0] pr_c_q;  // CFP[40:32] * RT
  logic [31:0] pr_d_q;  // CFP[31:16] * RT
  logic [31:0] pr_e_q;  // CFP[15:0] * RT
  logic [18:0] cf_q;
  logic [20:0] cfp_q;

  logic [47:0] pr_c;
  logic [56:0] prp_c;
  assign pr_c  = (48'(pr_a_q) << 16) + 48'(pr_b_q);
  assign prp_c = (57'(pr_c_q) << 32) + (57'(pr_d_q) << 16) + 57'(pr_e_q);

  // Weights in two steps: products with the upper and lower parts of cf, then their sum
  logic signed [26:0] wxa_q;
  logic signed [25:0] wxb_q;
  logic signed [26:0] wya_q;
  logic signed [25:0] wyb_q;
  logic signed [26:0] wxpa_q;
  logic signed [25:0] wxpb_q;
  logic signed [26:0] wypa_q;
  logic signed [25:0] wypb_q;
  logic signed [26:0] tha_q;
  logic signed [26:0] thb_q;

  logic signed [SWR_ITR_W_W-1:0] wx_q;
  logic signed [SWR_ITR_W_W-1:0] wy_q;
  logic signed [SWR_ITR_WP_W-1:0] wxp_q;
  logic signed [SWR_ITR_WP_W-1:0] wyp_q;
  logic signed [SWR_ITR_POS_W-1:0] tht_q;

  function automatic logic signed [26:0] part(input unit_t u, input logic [10:0] c);
    return 27'(u) * $signed({16'd0, c});
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coef_state_q <= CoefIdle;
      cx_q         <= '0;
      cy_q         <= '0;
      th_q         <= '0;
      ux_q         <= '0;
      uy_q         <= '0;
      m4_q         <= '0;
      lead_q       <= '0;
      rt_q         <= '0;
      amp_ok_q     <= 1'b0;
      weights_ok_q <= 1'b0;
      align_q      <= '0;
      pr_a_q       <= '0;
      pr_b_q       <= '0;
      pr_c_q       <= '0;
      pr_d_q       <= '0;
      pr_e_q       <= '0;
      cf_q         <= '0;
      cfp_q        <= '0;
      wxa_q        <= '0;
      wxb_q        <= '0;
      wya_q        <= '0;
      wyb_q        <= '0;
      wxpa_q       <= '0;
      wxpb_q       <= '0;
      wypa_q       <= '0;
      wypb_q       <= '0;
      tha_q        <= '0;
      thb_q        <= '0;
      wx_q         <= '0;
      wy_q         <= '0;
      wxp_q        <= '0;
      wyp_q        <= '0;
      tht_q        <= '0;
    end else if (seq_acq_zps) begin
      coef_state_q <= CoefIdle;
      amp_ok_q     <= 1'b0;
      weights_ok_q <= 1'b0;
      align_q      <= '0;
    end else begin
      unique case (coef_state_q)
        CoefIdle: begin
          if (grp_done_a_q) begin
            align_q      <= fold_q_c;
            cx_q         <= cordic_t'(fold_x_c) <<< 4;
            cy_q         <= cordic_t'(fold_y_c) <<< 4;
            th_q         <= '0;
            ux_q         <= unit_t'(UnitStart);
            uy_q         <= '0;
            coef_state_q <= CoefIter01;
          end
        end
        CoefIter01, CoefIter23, CoefIter45, CoefIter67, CoefIter89: begin
          cx_q         <= cx_c;
          cy_q         <= cy_c;
          th_q         <= th_c;
          ux_q         <= ux_c;
          uy_q         <= uy_c;
          coef_state_q <= coef_state_e'(coef_state_q + 3'd1);
          if (coef_state_q == CoefIter23) begin
            m4_q <= 18'(cx_c);
          end
          if (coef_state_q == CoefIter45) begin
            lead_q   <= lead_c;
            rt_q     <= recip(idx_c);
            amp_ok_q <= m4_q >= 18'(AmplitudeMin);
          end
          if (coef_state_q == CoefIter67) begin
            pr_a_q <= 32'(cf_tau_q[31:16]) * 32'(rt_q);
            pr_b_q <= 32'(cf_tau_q[15:0]) * 32'(rt_q);
            pr_c_q <= 25'(cfp_tau_q[40:32]) * 25'(rt_q);
            pr_d_q <= 32'(cfp_tau_q[31:16]) * 32'(rt_q);
            pr_e_q <= 32'(cfp_tau_q[15:0]) * 32'(rt_q);
          end
          if (coef_state_q == CoefIter89) begin
            cf_q  <= 19'(pr_c >> (6'(lead_q) + 6'd16));
            cfp_q <= 21'(prp_c >> (6'(lead_q) + 6'd23));
          end
        end
        CoefWeights: begin
          wxa_q        <= part(uy_q, 11'(cf_q[18:10]));
          wxb_q        <= 26'(part(uy_q, {1'b0, cf_q[9:0]}));
          wya_q        <= part(ux_q, 11'(cf_q[18:10]));
          wyb_q        <= 26'(part(ux_q, {1'b0, cf_q[9:0]}));
          wxpa_q       <= part(uy_q, cfp_q[20:10]);
          wxpb_q       <= 26'(part(uy_q, {1'b0, cfp_q[9:0]}));
          wypa_q       <= part(ux_q, cfp_q[20:10]);
          wypb_q       <= 26'(part(ux_q, {1'b0, cfp_q[9:0]}));
          tha_q        <= 27'(th_q) * $signed({18'd0, tau16_q[16:8]});
          thb_q        <= 27'(th_q) * $signed({19'd0, tau16_q[7:0]});
          coef_state_q <= CoefReady;
        end
        CoefReady: begin
          wx_q <= SWR_ITR_W_W'(((37'(wxa_q) <<< 10) + 37'(wxb_q)) >>> 16);
          wy_q <= SWR_ITR_W_W'(((37'(wya_q) <<< 10) + 37'(wyb_q)) >>> 16);
          wxp_q <= SWR_ITR_WP_W'(((37'(wxpa_q) <<< 10) + 37'(wxpb_q)) >>> 16);
          wyp_q <= SWR_ITR_WP_W'(((37'(wypa_q) <<< 10) + 37'(wypb_q)) >>> 16);
          tht_q <= SWR_ITR_POS_W'(((36'(tha_q) <<< 8) + 36'(thb_q)) >>> 8);
          weights_ok_q <= 1'b1;
        end
      endcase
    end
  end

  // BLOCK B PRODUCTS
  block_t                          xb_c;
  block_t                          yb_c;
  logic                            prod_valid_q;
  logic signed [SWR_ITR_TAU_W-1:0] p_fx_q;
  logic signed [SWR_ITR_TAU_W-1:0] p_fy_q;
  logic signed [             33:0] p_px_q;
  logic signed [             33:0] p_py_q;

  assign xb_c = r_b_q;
  assign yb_c = i_b_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prod_valid_q <= 1'b0;
      p_fx_q       <= '0;
      p_fy_q       <= '0;
      p_px_q       <= '0;
      p_py_q       <= '0;
    end else if (seq_acq_zps) begin
      prod_valid_q <= 1'b0;
    end else if (done_b_q && weights_ok_q) begin
      prod_valid_q <= 1'b1;
      p_fx_q       <= SWR_ITR_TAU_W'(xb_c) * SWR_ITR_TAU_W'(wx_q);
      p_fy_q       <= SWR_ITR_TAU_W'(yb_c) * SWR_ITR_TAU_W'(wy_q);
      p_px_q       <= 34'(xb_c) * 34'(wxp_q);
      p_py_q       <= 34'(yb_c) * 34'(wyp_q);
    end
  end

  assign acq_nco_fest   = p_fx_q + p_fy_q;
  assign acq_nco_step   = SWR_ITR_POS_W'(p_px_q + p_py_q + 34'(tht_q));
  assign acq_nco_ready  = prod_valid_q;
  assign acq_nco_enable = par_ff_en && amp_ok_q;

endmodule
