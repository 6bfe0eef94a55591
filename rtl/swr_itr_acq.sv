// Preamble acquisition on the incoming sample words, and the preamble timing error.
module swr_itr_acq
  import swr_pkg::*;
  import swr_itr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input swr_banks_t cfg_banks,
    input logic seq_acq_zps,
    input logic seq_acq_push,  // sample word of the epoch in this cycle
    input logic seq_acq_load,
    input logic [SWR_BANK_W-1:0] seq_acq_bank,
    input logic [SWR_LANES-1:0][SWR_X_W-1:0] seq_acq_samples,
    input logic [SWR_LANES-1:0] seq_acq_erase,
    input logic nco_epoch,
    input logic [SWR_ITR_TAU_W-2:14] par_tau,  // tau in 2^-16, below 2
    input logic par_ff_en,
    input swr_itr_slot_t interp_slot,
    input logic [SWR_LANES-1:0][SWR_Z_W-1:0] interp_z,
    input logic [SWR_LANES-1:0] interp_erase,
    output logic acq_nco_enable,
    output logic acq_nco_ready,
    output logic signed [SWR_ITR_LOAD_W-1:0] acq_nco_step,  // negated
    output logic signed [SWR_ITR_LOAD_W-1:0] acq_nco_fest,  // negated
    output logic acq_loop_valid,
    output logic signed [1:0][SWR_Z_W+2:0] acq_loop_group
);

  localparam int unsigned WordW = 5;
  localparam int unsigned AFirst = 2;
  localparam int unsigned ALast = 5;
  localparam int unsigned BFirst = 14;
  localparam int unsigned BLast = 19;
  localparam int unsigned LoopFirst = 153;
  localparam int unsigned PreambleBits = 192;
  localparam int unsigned TauW = SWR_ITR_TAU_W - 15;  // 17
  localparam int unsigned ProdW = SWR_X_W + SWR_ITR_TRIG_W;
  localparam int unsigned GroupW = ProdW + 2;
  localparam int unsigned BlockW = 21;
  localparam int unsigned AmpW = 14;
  localparam int unsigned PowerW = 28;
  localparam int unsigned CordicW = 22;
  localparam int unsigned AngleW = 18;
  localparam int unsigned WeightW = 16;
  localparam int unsigned KfW = 15;
  localparam int unsigned KsW = 16;
  localparam int unsigned GainW = 23;
  localparam int unsigned BProdW = SWR_X_W + GainW;
  localparam int unsigned BGroupW = BProdW + 2;
  localparam int unsigned AccW = 38;
  localparam int unsigned Iterations = 10;
  localparam int unsigned CfConst = 68466;  // rha(2^24 * (2/pi) * (32/48) / 104)
  localparam int unsigned PowerMin = 1 << 14;
  localparam int unsigned MmGroupW = SWR_Z_W + 3;
  localparam int unsigned MmTermW = SWR_Z_W + 2;

  typedef logic [SWR_ITR_REF_W-1:0] phase_t;
  typedef logic signed [ProdW-1:0] prod_t;
  typedef logic signed [GroupW-1:0] group_t;
  typedef logic signed [BlockW-1:0] block_t;
  typedef logic signed [AmpW-1:0] amp_t;
  typedef logic signed [CordicW-1:0] cordic_t;
  typedef logic signed [AngleW-1:0] angle_t;
  typedef logic signed [WeightW-1:0] weight_t;
  typedef logic signed [GainW-1:0] gain_t;
  typedef logic signed [BProdW-1:0] bprod_t;
  typedef logic signed [BGroupW-1:0] bgroup_t;
  typedef logic signed [AccW-1:0] acc_t;
  typedef logic signed [MmGroupW-1:0] mm_group_t;
  typedef logic signed [AmpW+SWR_ITR_TRIG_W-1:0] trig_prod_t;
  typedef logic signed [WeightW+KfW:0] wf_t;
  typedef logic signed [WeightW+KsW:0] ws_t;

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

  // REFERENCE STEP OF EACH BANK
  // Every bank's F is kept ready, because a bank load needs it at the edge of its own sos word.
  typedef struct packed {
    swr_itr_fref_t f;
    phase_t        a_empty;   // 8F - 1/8
    phase_t        a_sample;  // 16F - 1/8
    phase_t        b_empty;   // 40F - 1/8
    phase_t        b_sample;  // 48F - 1/8
  } ref_set_t;

  localparam phase_t EighthCycle = phase_t'(1 << 21);

  logic     [SWR_BANKS-1:0][    16:0] bank_r0_q;
  logic     [SWR_BANKS-1:0][TauW-1:0] bank_tau_q;
  logic     [SWR_BANKS-1:0][    19:0] bank_e_q;
  logic     [SWR_BANKS-1:0][    16:0] bank_r0_late_q;
  logic     [SWR_BANKS-1:0][    17:0] bank_r1_q;
  ref_set_t [SWR_BANKS-1:0]           bank_ref_q;

  // These registers have no reset, so a sector that starts in the first cycle after reset finds them ready.
  always_ff @(posedge clk) begin
    for (int b = 0; b < SWR_BANKS; b++) begin
      swr_itr_fref_t f;
      bank_r0_q[b]      <= SWR_ITR_RECIP_TAU[cfg_banks[b].itr.tau[29:23]];
      bank_tau_q[b]     <= cfg_banks[b].itr.tau[30:14];
      bank_e_q[b]       <= 20'((34'(bank_tau_q[b]) * 34'(bank_r0_q[b])) >> 14);
      bank_r0_late_q[b] <= bank_r0_q[b];
      bank_r1_q[b]      <= 18'((37'(bank_r0_late_q[b]) * (37'(1 << 19) - 37'(bank_e_q[b]))) >> 17);
      f = swr_itr_fref_t'(bank_r1_q[b]) << 5;
      bank_ref_q[b] <= '{
          f: f,
          a_empty: (phase_t'(f) << 3) - EighthCycle,
          a_sample: (phase_t'(f) << 4) - EighthCycle,
          b_empty: (phase_t'(f) << 5) + (phase_t'(f) << 3) - EighthCycle,
          b_sample: (phase_t'(f) << 5) + (phase_t'(f) << 4) - EighthCycle
      };
    end
  end

  // REFERENCE OF THE EPOCH
  ref_set_t epoch_ref_q;
  ref_set_t ref_c;
  ref_set_t bank_ref_c;

  always_comb begin
    unique case (seq_acq_bank)
      2'd1:    bank_ref_c = bank_ref_q[1];
      2'd2:    bank_ref_c = bank_ref_q[2];
      default: bank_ref_c = bank_ref_q[0];
    endcase
    ref_c = seq_acq_load ? bank_ref_c : epoch_ref_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_ref_q <= '0;
    end else if (seq_acq_load) begin
      epoch_ref_q <= bank_ref_c;
    end
  end

  // SAMPLE WORD INDEX
  logic [WordW-1:0] word_q;  // index the next sample word gets
  logic [WordW-1:0] word_c;
  logic             in_a_c;
  logic             in_b_c;

  assign word_c = seq_acq_zps ? '0 : word_q;
  assign in_a_c = seq_acq_push && (word_c >= WordW'(AFirst)) && (word_c <= WordW'(ALast));
  assign in_b_c = seq_acq_push && (word_c >= WordW'(BFirst)) && (word_c <= WordW'(BLast));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_q <= '0;
    end else if (seq_acq_zps) begin
      word_q <= seq_acq_push ? WordW'(1) : '0;
    end else if (seq_acq_push && (word_q != '1)) begin
      word_q <= word_q + WordW'(1);
    end
  end

  // REFERENCE PHASES
  // After the sample word v, the A table holds word v + 1 and the B table word v + 5.
  // The tables are not ready for words 0 and 1 of an epoch, which no block uses.
  phase_t                        base_a_q;  // lane 0 of word v + 2
  phase_t                        base_b_q;  // lane 0 of word v + 6
  phase_t        [SWR_LANES-1:0] lane_q;  // j * F
  swr_itr_trig_t [SWR_LANES-1:0] cos_a_q;
  swr_itr_trig_t [SWR_LANES-1:0] sin_a_q;
  swr_itr_trig_t [SWR_LANES-1:0] cos_b_q;
  swr_itr_trig_t [SWR_LANES-1:0] sin_b_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_a_q <= '0;
      base_b_q <= '0;
      lane_q   <= '0;
      cos_a_q  <= '0;
      sin_a_q  <= '0;
      cos_b_q  <= '0;
      sin_b_q  <= '0;
    end else begin
      if (seq_acq_push) begin
        for (int j = 0; j < SWR_LANES; j++) begin
          logic [7:0] index_a;
          logic [7:0] index_b;
          index_a = 8'((base_a_q + lane_q[j]) >> 16);
          index_b = 8'((base_b_q + lane_q[j]) >> 16);
          cos_a_q[j] <= swr_itr_cos(index_a);
          sin_a_q[j] <= swr_itr_sin(index_a);
          cos_b_q[j] <= swr_itr_cos(index_b);
          sin_b_q[j] <= swr_itr_sin(index_b);
        end
      end
      if (seq_acq_zps) begin
        base_a_q <= seq_acq_push ? ref_c.a_sample : ref_c.a_empty;
        base_b_q <= seq_acq_push ? ref_c.b_sample : ref_c.b_empty;
        for (int j = 0; j < SWR_LANES; j++) begin
          lane_q[j] <= phase_t'(ref_c.f * swr_itr_fref_t'(j));
        end
      end else if (seq_acq_push) begin
        base_a_q <= base_a_q + (phase_t'(epoch_ref_q.f) << 3);
        base_b_q <= base_b_q + (phase_t'(epoch_ref_q.f) << 3);
      end
    end
  end

  // BLOCK A PRODUCTS, GROUPS AND SUMS
  prod_t  [SWR_LANES-1:0] prod_ac_q;
  prod_t  [SWR_LANES-1:0] prod_as_q;
  logic                   prod_a_q;
  logic                   prod_a_last_q;
  group_t [          1:0] grp_ac_q;
  group_t [          1:0] grp_as_q;
  logic                   grp_a_q;
  logic                   grp_a_last_q;
  block_t                 sum_ra_q;
  block_t                 sum_ia_q;
  logic                   done_a_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prod_ac_q     <= '0;
      prod_as_q     <= '0;
      prod_a_q      <= 1'b0;
      prod_a_last_q <= 1'b0;
      grp_ac_q      <= '0;
      grp_as_q      <= '0;
      grp_a_q       <= 1'b0;
      grp_a_last_q  <= 1'b0;
      sum_ra_q      <= '0;
      sum_ia_q      <= '0;
      done_a_q      <= 1'b0;
    end else if (seq_acq_zps) begin
      prod_a_q      <= 1'b0;
      prod_a_last_q <= 1'b0;
      grp_a_q       <= 1'b0;
      grp_a_last_q  <= 1'b0;
      sum_ra_q      <= '0;
      sum_ia_q      <= '0;
      done_a_q      <= 1'b0;
    end else begin
      prod_a_q      <= in_a_c;
      prod_a_last_q <= in_a_c && (word_c == WordW'(ALast));
      if (in_a_c) begin
        for (int j = 0; j < SWR_LANES; j++) begin
          prod_ac_q[j] <= prod_t'(signed'(seq_acq_samples[j])) * prod_t'(cos_a_q[j]);
          prod_as_q[j] <= prod_t'(signed'(seq_acq_samples[j])) * prod_t'(sin_a_q[j]);
        end
      end

      grp_a_q      <= prod_a_q;
      grp_a_last_q <= prod_a_last_q;
      if (prod_a_q) begin
        for (int g = 0; g < 2; g++) begin
          grp_ac_q[g] <= group_t'(prod_ac_q[4*g]) + group_t'(prod_ac_q[4*g+1]) +
                         group_t'(prod_ac_q[4*g+2]) + group_t'(prod_ac_q[4*g+3]);
          grp_as_q[g] <= group_t'(prod_as_q[4*g]) + group_t'(prod_as_q[4*g+1]) +
                         group_t'(prod_as_q[4*g+2]) + group_t'(prod_as_q[4*g+3]);
        end
      end

      if (grp_a_q) begin
        sum_ra_q <= sum_ra_q + block_t'(grp_ac_q[0]) + block_t'(grp_ac_q[1]);
        sum_ia_q <= sum_ia_q - block_t'(grp_as_q[0]) - block_t'(grp_as_q[1]);
      end
      done_a_q <= grp_a_last_q;
    end
  end

  // STATIC PRODUCTS OF TAU
  // tau changes only at a bank load, long before block A ends, so these settle in time.
  logic [TauW-1:0] tau16;
  logic [17:0] tt_q;  // tau^2, 2^-16
  logic [22:0] tau63_q;  // (63 * tau16) >> 1
  logic [25:0] te_q;  // tau * (160 tau - 31.5), 2^-16
  logic [18:0] gf_q;
  logic [19:0] gs_q;

  assign tau16 = par_tau;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tt_q    <= '0;
      tau63_q <= '0;
      te_q    <= '0;
      gf_q    <= '0;
      gs_q    <= '0;
    end else begin
      tt_q    <= 18'((34'(tau16) * 34'(tau16)) >> 16);
      tau63_q <= 23'(((24'(tau16) << 6) - 24'(tau16)) >> 1);
      te_q    <= (26'(tt_q) << 7) + (26'(tt_q) << 5) - 26'(tau63_q);
      gf_q    <= 19'((35'(tt_q) * 35'(CfConst)) >> 16);
      gs_q    <= 20'((43'(te_q) * 43'(CfConst)) >> 22);
    end
  end

  // BLOCK A PHASE AND ALIGNMENT
  logic   [1:0] align_q;  // pattern alignment q of block A
  logic   [1:0] fold_q_c;
  block_t       fold_x_c;
  block_t       fold_y_c;

  always_comb begin
    block_t abs_r;
    block_t abs_i;
    abs_r = sum_ra_q[BlockW-1] ? -sum_ra_q : sum_ra_q;
    abs_i = sum_ia_q[BlockW-1] ? -sum_ia_q : sum_ia_q;
    if (sum_ra_q >= abs_i) begin
      fold_q_c = 2'd0;
      fold_x_c = sum_ra_q;
      fold_y_c = sum_ia_q;
    end else if (sum_ia_q >= abs_r) begin
      fold_q_c = 2'd1;
      fold_x_c = sum_ia_q;
      fold_y_c = -sum_ra_q;
    end else if (-sum_ra_q >= abs_i) begin
      fold_q_c = 2'd2;
      fold_x_c = -sum_ra_q;
      fold_y_c = -sum_ia_q;
    end else begin
      fold_q_c = 2'd3;
      fold_x_c = -sum_ia_q;
      fold_y_c = sum_ra_q;
    end
  end

  // CORDIC, TWO ITERATIONS A CYCLE
  // Each pass has constant shifts, so no barrel shifter sits in the chain.
  typedef struct packed {
    cordic_t x;
    cordic_t y;
    angle_t  th;
  } cordic_state_t;

  function automatic cordic_state_t iterate(input cordic_state_t v, input int unsigned i);
    cordic_state_t r;
    if (v.y[CordicW-1]) begin
      r.x  = v.x - (v.y >>> i);
      r.y  = v.y + (v.x >>> i);
      r.th = v.th - angle_t'(Angle[i]);
    end else begin
      r.x  = v.x + (v.y >>> i);
      r.y  = v.y - (v.x >>> i);
      r.th = v.th + angle_t'(Angle[i]);
    end
    return r;
  endfunction

  cordic_state_t       cordic_q;
  logic          [4:0] pass_q;  // one-hot, pass p runs iterations 2p and 2p + 1
  logic                th_ready_q;
  cordic_state_t       pass_c;

  always_comb begin
    pass_c = cordic_q;
    for (int p = 0; p < 5; p++) begin
      if (pass_q[p]) begin
        pass_c = iterate(iterate(cordic_q, 2 * p), 2 * p + 1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      align_q    <= '0;
      cordic_q   <= '0;
      pass_q     <= '0;
      th_ready_q <= 1'b0;
    end else if (seq_acq_zps) begin
      align_q    <= '0;
      pass_q     <= '0;
      th_ready_q <= 1'b0;
    end else begin
      pass_q     <= {pass_q[3:0], done_a_q};
      th_ready_q <= pass_q[4];
      if (done_a_q) begin
        align_q  <= fold_q_c;
        cordic_q <= '{x: cordic_t'(fold_x_c), y: cordic_t'(fold_y_c), th: '0};
      end else if (pass_q != '0) begin
        cordic_q <= pass_c;
      end
    end
  end

  // phase of block A in NCO units, from two products with the halves of tau16
  logic signed [             26:0] tht_hi_q;
  logic signed [             25:0] tht_lo_q;
  logic                            tht_ready_q;
  logic signed [SWR_ITR_POS_W-1:0] tht_c;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tht_hi_q    <= '0;
      tht_lo_q    <= '0;
      tht_ready_q <= 1'b0;
    end else if (seq_acq_zps) begin
      tht_ready_q <= 1'b0;
    end else begin
      tht_ready_q <= th_ready_q;
      if (th_ready_q) begin
        tht_hi_q <= 27'(cordic_q.th) * $signed({18'd0, tau16[16:8]});
        tht_lo_q <= 26'(cordic_q.th) * $signed({18'd0, tau16[7:0]});
      end
    end
  end

  assign tht_c = SWR_ITR_POS_W'(((36'(tht_hi_q) <<< 8) + 36'(tht_lo_q)) >>> 8);

  // AMPLITUDE AND GAINS
  amp_t              ra_c;
  amp_t              ia_c;
  logic [2*AmpW-2:0] sq_r_q;
  logic [2*AmpW-2:0] sq_i_q;
  logic              sq_ready_q;
  logic [PowerW-1:0] power_q;
  logic              power_ready_q;
  logic [       4:0] lead_q;
  logic [      15:0] rt_q;
  logic              rt_ready_q;
  logic              amp_ok_q;
  logic [   KfW-1:0] kf_q;
  logic [   KsW-1:0] ks_q;
  logic [       4:0] lead_c;
  logic [       4:0] idx_c;

  assign ra_c = amp_t'(sum_ra_q >>> 7);
  assign ia_c = amp_t'(sum_ia_q >>> 7);

  always_comb begin
    lead_c = '0;
    for (int b = 0; b < PowerW; b++) begin
      if (power_q[b]) begin
        lead_c = 5'(b);
      end
    end
    idx_c = 5'((power_q >> (lead_c - 5'd5)) & PowerW'(31));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_r_q        <= '0;
      sq_i_q        <= '0;
      sq_ready_q    <= 1'b0;
      power_q       <= '0;
      power_ready_q <= 1'b0;
      lead_q        <= '0;
      rt_q          <= '0;
      rt_ready_q    <= 1'b0;
      amp_ok_q      <= 1'b0;
      kf_q          <= '0;
      ks_q          <= '0;
    end else if (seq_acq_zps) begin
      sq_ready_q    <= 1'b0;
      power_ready_q <= 1'b0;
      rt_ready_q    <= 1'b0;
      amp_ok_q      <= 1'b0;
    end else begin
      sq_ready_q    <= done_a_q;
      power_ready_q <= sq_ready_q;
      rt_ready_q    <= power_ready_q;
      if (done_a_q) begin
        sq_r_q <= (2 * AmpW - 1)'(ra_c * ra_c);
        sq_i_q <= (2 * AmpW - 1)'(ia_c * ia_c);
      end
      if (sq_ready_q) begin
        power_q <= PowerW'(sq_r_q) + PowerW'(sq_i_q);
      end
      if (power_ready_q) begin
        lead_q   <= lead_c;
        rt_q     <= recip(idx_c);
        amp_ok_q <= power_q >= PowerW'(PowerMin);
      end
      if (rt_ready_q) begin
        kf_q <= KfW'((35'(gf_q) * 35'(rt_q)) >> 20);
        ks_q <= KsW'((36'(gs_q) * 36'(rt_q)) >> 20);
      end
    end
  end

  // BLOCK B WEIGHTS
  // The weights of a sample word are built while the five words before it enter:
  // table, products with block A, sum, products with the gains, shift.
  trig_prod_t [SWR_LANES-1:0] prod_sr_q;
  trig_prod_t [SWR_LANES-1:0] prod_ci_q;
  weight_t    [SWR_LANES-1:0] weight_q;
  wf_t        [SWR_LANES-1:0] prod_wf_q;
  ws_t        [SWR_LANES-1:0] prod_ws_q;
  gain_t      [SWR_LANES-1:0] gain_f_q;
  gain_t      [SWR_LANES-1:0] gain_s_q;
  logic       [          4:0] shift_c;

  assign shift_c = lead_q - 5'd9;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prod_sr_q <= '0;
      prod_ci_q <= '0;
      weight_q  <= '0;
      prod_wf_q <= '0;
      prod_ws_q <= '0;
      gain_f_q  <= '0;
      gain_s_q  <= '0;
    end else if (seq_acq_push) begin
      for (int j = 0; j < SWR_LANES; j++) begin
        logic signed [23:0] sum;
        prod_sr_q[j] <= trig_prod_t'(signed'(sin_b_q[j])) * trig_prod_t'(ra_c);
        prod_ci_q[j] <= trig_prod_t'(signed'(cos_b_q[j])) * trig_prod_t'(ia_c);
        sum = -(24'(signed'(prod_sr_q[j])) + 24'(signed'(prod_ci_q[j])));
        weight_q[j]  <= weight_t'(sum >>> 6);
        prod_wf_q[j] <= wf_t'(signed'(weight_q[j])) * wf_t'(signed'({1'b0, kf_q}));
        prod_ws_q[j] <= ws_t'(signed'(weight_q[j])) * ws_t'(signed'({1'b0, ks_q}));
        gain_f_q[j]  <= gain_t'(signed'(prod_wf_q[j]) >>> shift_c);
        gain_s_q[j]  <= gain_t'(signed'(prod_ws_q[j]) >>> shift_c);
      end
    end
  end

  // BLOCK B PRODUCTS, GROUPS AND SUMS
  bprod_t  [SWR_LANES-1:0] prod_bf_q;
  bprod_t  [SWR_LANES-1:0] prod_bs_q;
  logic                    prod_b_q;
  logic                    prod_b_last_q;
  bgroup_t [          1:0] grp_bf_q;
  bgroup_t [          1:0] grp_bs_q;
  logic                    grp_b_q;
  logic                    grp_b_last_q;
  acc_t                    sum_f_q;
  acc_t                    sum_s_q;
  logic                    done_b_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prod_bf_q     <= '0;
      prod_bs_q     <= '0;
      prod_b_q      <= 1'b0;
      prod_b_last_q <= 1'b0;
      grp_bf_q      <= '0;
      grp_bs_q      <= '0;
      grp_b_q       <= 1'b0;
      grp_b_last_q  <= 1'b0;
      sum_f_q       <= '0;
      sum_s_q       <= '0;
      done_b_q      <= 1'b0;
    end else if (seq_acq_zps) begin
      prod_b_q      <= 1'b0;
      prod_b_last_q <= 1'b0;
      grp_b_q       <= 1'b0;
      grp_b_last_q  <= 1'b0;
      sum_f_q       <= '0;
      sum_s_q       <= '0;
      done_b_q      <= 1'b0;
    end else begin
      prod_b_q      <= in_b_c;
      prod_b_last_q <= in_b_c && (word_c == WordW'(BLast));
      if (in_b_c) begin
        for (int j = 0; j < SWR_LANES; j++) begin
          prod_bf_q[j] <= bprod_t'(signed'(seq_acq_samples[j])) * bprod_t'(gain_f_q[j]);
          prod_bs_q[j] <= bprod_t'(signed'(seq_acq_samples[j])) * bprod_t'(gain_s_q[j]);
        end
      end

      grp_b_q      <= prod_b_q;
      grp_b_last_q <= prod_b_last_q;
      if (prod_b_q) begin
        for (int g = 0; g < 2; g++) begin
          grp_bf_q[g] <= bgroup_t'(prod_bf_q[4*g]) + bgroup_t'(prod_bf_q[4*g+1]) +
                         bgroup_t'(prod_bf_q[4*g+2]) + bgroup_t'(prod_bf_q[4*g+3]);
          grp_bs_q[g] <= bgroup_t'(prod_bs_q[4*g]) + bgroup_t'(prod_bs_q[4*g+1]) +
                         bgroup_t'(prod_bs_q[4*g+2]) + bgroup_t'(prod_bs_q[4*g+3]);
        end
      end

      // The phase of block A is preset before the first group of block B arrives.
      if (grp_b_q) begin
        sum_f_q <= sum_f_q + acc_t'(grp_bf_q[0]) + acc_t'(grp_bf_q[1]);
        sum_s_q <= sum_s_q + acc_t'(grp_bs_q[0]) + acc_t'(grp_bs_q[1]);
      end else if (tht_ready_q) begin
        sum_s_q <= acc_t'(tht_c);
      end
      done_b_q <= done_b_q || grp_b_last_q;
    end
  end

  // RESULT
  // The load can come two cycles after word 19 enters, so it takes the last groups directly.
  // Both results leave negated and unclipped, to keep the clip and the negation out of the
  // NCO's load cycle. The NCO's own saturation gives the same value, because its range and
  // its lower frequency bound lie inside the negated clip range.
  typedef logic signed [SWR_ITR_LOAD_W-1:0] load_t;

  load_t fest_c;
  load_t step_c;

  assign fest_c = -load_t'(sum_f_q) - (grp_b_q ? load_t'(grp_bf_q[0]) : '0) -
                  (grp_b_q ? load_t'(grp_bf_q[1]) : '0);
  assign step_c = -load_t'(sum_s_q) - (grp_b_q ? load_t'(grp_bs_q[0]) : '0) -
                  (grp_b_q ? load_t'(grp_bs_q[1]) : '0);

  // An erased sample in either block spoils both phases, so the load is skipped.
  logic blocks_erased_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blocks_erased_q <= 1'b0;
    end else if (seq_acq_zps) begin
      blocks_erased_q <= 1'b0;
    end else if ((in_a_c || in_b_c) && (seq_acq_erase != '0)) begin
      blocks_erased_q <= 1'b1;
    end
  end

  assign acq_nco_fest   = fest_c;
  assign acq_nco_step   = step_c;
  assign acq_nco_ready  = done_b_q || grp_b_last_q;
  assign acq_nco_enable = par_ff_en && amp_ok_q && !blocks_erased_q;

  // PREAMBLE TIMING ERROR
  // Only decisions of this epoch count here
  logic unused_slot;
  assign unused_slot = ^{interp_slot.sos, interp_slot.flush, interp_slot.sector};

  logic         slot_live;
  swr_itr_bit_t slot_first;

  assign slot_live  = interp_slot.valid && (interp_slot.count != '0) && (interp_slot.epoch == nco_epoch);
  assign slot_first = interp_slot.acq_bit;

  logic signed [SWR_Z_W-1:0] last_z_q;
  mm_group_t   [        1:0] sum_mm_c;
  logic                      in_loop_c;
  logic                      slot_erased_c;

  always_comb begin
    sum_mm_c = '0;
    for (int j = 0; j < SWR_LANES; j++) begin
      swr_itr_bit_t               k;
      logic signed  [SWR_Z_W-1:0] z;
      logic signed  [SWR_Z_W-1:0] z_prev;
      logic                       use_mm;
      logic         [        1:0] level_phase;
      logic                       level_low;
      logic                       prev_low;
      logic signed  [MmTermW-1:0] term;

      k = slot_first + swr_itr_bit_t'(j);
      z = signed'(interp_z[j]);
      z_prev = (j == 0) ? last_z_q : signed'(interp_z[(j+SWR_LANES-1)%SWR_LANES]);
      use_mm = slot_live && (j < 32'(interp_slot.count)) &&
               (slot_first >= swr_itr_bit_t'(LoopFirst)) && (k < swr_itr_bit_t'(PreambleBits));

      // Mueller-Muller on the known pattern, a_k = r[(k + q) mod 4]
      // a is -1 where (k + q) mod 4 is 2 or 3
      level_phase = k[1:0] + align_q;
      level_low = level_phase[1];
      prev_low = level_phase[1] ^ !level_phase[0];
      term = level_low ? -MmTermW'(z_prev) : MmTermW'(z_prev);
      term = term - (prev_low ? -MmTermW'(z) : MmTermW'(z));
      if (use_mm) begin
        sum_mm_c[j/4] = sum_mm_c[j/4] + mm_group_t'(term);
      end
    end
    slot_erased_c = 1'b0;
    for (int j = 0; j < SWR_LANES; j++) begin
      if ((j < 32'(interp_slot.count)) && interp_erase[j]) begin
        slot_erased_c = 1'b1;
      end
    end
    in_loop_c = slot_live && !slot_erased_c && (slot_first >= swr_itr_bit_t'(LoopFirst)) &&
                (slot_first < swr_itr_bit_t'(PreambleBits));
  end

  mm_group_t [1:0] grp_mm_q;
  logic            grp_loop_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grp_mm_q   <= '0;
      grp_loop_q <= 1'b0;
      last_z_q   <= '0;
    end else if (seq_acq_zps) begin
      grp_loop_q <= 1'b0;
      last_z_q   <= '0;
    end else begin
      grp_mm_q   <= sum_mm_c;
      grp_loop_q <= in_loop_c;
      if (slot_live) begin
        last_z_q <= signed'(interp_z[3'(interp_slot.count-SWR_ITR_COUNT_W'(1))]);
      end
    end
  end

  assign acq_loop_valid = grp_loop_q;
  assign acq_loop_group = grp_mm_q;

endmodule
