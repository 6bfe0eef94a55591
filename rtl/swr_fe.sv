// Front end: sector words, baseline restore, asymmetry correction and gain.
module swr_fe
  import swr_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          top_fe_adc_valid,
    input  swr_adc_t      [SWR_LANES-1:0] top_fe_adc_data,
    input  logic                          top_fe_read_gate,
    input  logic                          top_fe_servo_gate,
    input  swr_sector_t                   cfg_fe_sector,
    input  swr_banks_t                    cfg_banks,
    input  logic          [SWR_LANES-1:0] tad_fe_erase,
    input  swr_fb_word_t                  eq_loop_fb,
    output swr_x_word_t                   fe_itr_word,
    output swr_snap_hdr_t                 fe_cfg_snap_hdr,
    output swr_fe_snap_t                  fe_cfg_snap
);

  localparam int unsigned BaseW = 12;
  localparam int unsigned GainW = 12;
  localparam int unsigned BaseAccW = 20;
  localparam int unsigned GainAccW = 24;
  localparam int unsigned AlphaW = 8;
  localparam int unsigned SquareW = 15;
  localparam int unsigned GainProdW = 21;
  localparam int unsigned WeightW = 13;
  localparam int unsigned AsymProdW = 27;
  localparam int unsigned HalfSumW = SWR_E_W + 3;
  localparam int unsigned SumW = SWR_E_W + 4;
  localparam int unsigned StepW = SumW + 12;
  localparam int unsigned QuietLanes = SWR_LANES - 2;  // lanes whose two later bits are in the word
  localparam int unsigned UnityGain = 1024;

  typedef logic signed [SWR_X_W-1:0] sample_t;
  typedef logic signed [BaseAccW-1:0] base_acc_t;
  typedef logic [GainAccW-1:0] gain_acc_t;
  typedef logic signed [HalfSumW-1:0] half_sum_t;
  typedef logic signed [SumW-1:0] sum_t;
  typedef logic [SquareW-1:0] square_t;
  typedef logic signed [GainProdW-1:0] gain_prod_t;
  typedef logic signed [AsymProdW-1:0] asym_prod_t;

  // SECTOR STATE
  logic                      in_sector_q;
  logic                      sector_seen_q;
  logic                      servo_prev_q;
  logic     [SWR_BANK_W-1:0] bank_q;
  logic     [ SWR_SEQ_W-1:0] seq_q;
  logic                      snap_en_q;
  logic                      bank_miss_q;

  logic                      start_c;
  logic                      abort_c;
  logic                      word_c;
  logic                      load_c;
  swr_ctl_t                  ctl_c;

  assign start_c = cfg_fe_sector.start;
  assign abort_c = !start_c && in_sector_q && !top_fe_read_gate;
  assign word_c = start_c || abort_c || (in_sector_q && top_fe_read_gate &&
                  (top_fe_adc_valid || (top_fe_servo_gate != servo_prev_q)));
  assign load_c = start_c && cfg_fe_sector.bank_load;

  always_comb begin
    ctl_c                  = '0;
    ctl_c.valid            = word_c;
    ctl_c.empty            = !top_fe_adc_valid || abort_c;
    ctl_c.bank             = start_c ? cfg_fe_sector.bank : bank_q;
    ctl_c.bank_load        = load_c;
    ctl_c.sos              = start_c;
    ctl_c.servo            = top_fe_servo_gate;
    ctl_c.abort            = abort_c;
    ctl_c.seq              = start_c ? cfg_fe_sector.seq : seq_q;
    ctl_c.snap_en          = start_c ? cfg_fe_sector.snap_en : snap_en_q;
    ctl_c.status.bank_miss = start_c ? cfg_fe_sector.bank_miss : bank_miss_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_sector_q   <= 1'b0;
      sector_seen_q <= 1'b0;
      servo_prev_q  <= 1'b0;
      bank_q        <= '0;
      seq_q         <= '0;
      snap_en_q     <= 1'b0;
      bank_miss_q   <= 1'b0;
    end else begin
      servo_prev_q <= top_fe_servo_gate;
      if (start_c) begin
        in_sector_q   <= 1'b1;
        sector_seen_q <= 1'b1;
        bank_q        <= cfg_fe_sector.bank;
        seq_q         <= cfg_fe_sector.seq;
        snap_en_q     <= cfg_fe_sector.snap_en;
        bank_miss_q   <= cfg_fe_sector.bank_miss;
      end else if (abort_c) begin
        in_sector_q <= 1'b0;
      end
    end
  end

  // PARAMETERS
  swr_fe_par_t bank_par;
  logic signed [AlphaW-1:0] alpha_q;
  logic base_en_q;
  logic gain_en_q;
  logic [3:0] base_shift_q;
  logic [3:0] gain_shift_q;
  logic [3:0] base_shift_data_q;
  logic [3:0] gain_shift_data_q;

  // Tag 3 names no bank, and the case keeps the read inside the array.
  always_comb begin
    case (cfg_fe_sector.bank)
      2'd1: bank_par = cfg_banks[1].fe;
      2'd2: bank_par = cfg_banks[2].fe;
      default: bank_par = cfg_banks[0].fe;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alpha_q           <= '0;
      base_en_q         <= 1'b0;
      gain_en_q         <= 1'b0;
      base_shift_q      <= '0;
      gain_shift_q      <= '0;
      base_shift_data_q <= '0;
      gain_shift_data_q <= '0;
    end else if (load_c) begin
      alpha_q           <= bank_par.asym_alpha;
      base_en_q         <= bank_par.base_en;
      gain_en_q         <= bank_par.gain_en;
      base_shift_q      <= bank_par.base_shift;
      gain_shift_q      <= bank_par.gain_shift;
      base_shift_data_q <= bank_par.base_shift_data;
      gain_shift_data_q <= bank_par.gain_shift_data;
    end
  end

  // LOOP STATE
  base_acc_t base_acc_q;
  gain_acc_t gain_acc_q;
  logic signed [BaseW-1:0] base;
  logic [GainW-1:0] gain;
  logic [SWR_LANES-1:0][GainW-1:0] gain_d1_q;
  logic signed [GainW+AlphaW:0] weight_prod_q;
  logic [SWR_LANES-1:0][WeightW-1:0] weight_q;

  assign base = base_acc_q[BaseAccW-1-:BaseW];
  assign gain = gain_acc_q[GainAccW-1-:GainW];

  // The weight and the delayed gain line up so that M and P of one word use one gain.
  // Each lane has its own copy of both to keep the multiplier inputs off a wide fanout.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain_d1_q     <= '0;
      weight_prod_q <= '0;
      weight_q      <= '0;
    end else begin
      weight_prod_q <= $signed({1'b0, gain}) * alpha_q;
      for (int i = 0; i < SWR_LANES; i++) begin
        gain_d1_q[i] <= gain;
        weight_q[i]  <= WeightW'((weight_prod_q + (GainW + AlphaW + 1)'(128)) >>> 8);
      end
    end
  end

  // STAGE 1: INPUT
  swr_ctl_t ctl_s1;
  swr_adc_t [SWR_LANES-1:0] adc_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ctl_s1 <= '0;
    else ctl_s1 <= ctl_c;
  end

  always_ff @(posedge clk) begin
    if (word_c) adc_s1 <= top_fe_adc_data;
  end

  // STAGE 2: BASELINE
  swr_ctl_t ctl_s2;
  sample_t [SWR_LANES-1:0] restored_s2;
  sample_t [SWR_LANES-1:0] restored_c;

  always_comb begin
    for (int i = 0; i < SWR_LANES; i++) begin
      logic signed [  BaseW:0] level;
      logic signed [BaseW-3:0] rounded;
      level   = (BaseW + 1)'(signed'(adc_s1[i]) * 64) - base;
      rounded = (BaseW - 2)'((level + (BaseW + 1)'(8)) >>> 4);
      if (rounded > 127) restored_c[i] = 8'sd127;
      else if (rounded < -128) restored_c[i] = -8'sd128;
      else restored_c[i] = SWR_X_W'(rounded);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ctl_s2 <= '0;
    else if (ctl_s1.valid) ctl_s2 <= ctl_s1;
    else ctl_s2.valid <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (ctl_s1.valid) restored_s2 <= restored_c;
  end

  // STAGE 3: SQUARE AND GAIN PRODUCTS
  swr_ctl_t ctl_s3;
  square_t [SWR_LANES-1:0] square_s3;
  gain_prod_t [SWR_LANES-1:0] gained_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ctl_s3 <= '0;
    else if (ctl_s2.valid) ctl_s3 <= ctl_s2;
    else ctl_s3.valid <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (ctl_s2.valid) begin
      for (int i = 0; i < SWR_LANES; i++) begin
        square_s3[i] <= SquareW'(16'(restored_s2[i]) * 16'(restored_s2[i]));
        gained_s3[i] <= $signed({1'b0, gain_d1_q[i]}) * restored_s2[i];
      end
    end
  end

  // STAGE 4: ASYMMETRY PRODUCT
  // The square is cut into three 5-bit parts and each part's product is registered,
  // so no wide multiply and its long carry chain fall in one cycle. Stage 5 adds them.
  localparam int unsigned SquarePartW = 5;
  localparam int unsigned SquareParts = 3;
  localparam int unsigned PartProdW = WeightW + SquarePartW + 1;
  swr_ctl_t ctl_s4;
  logic signed [SWR_LANES-1:0][SquareParts-1:0][PartProdW-1:0] asym_s4;
  gain_prod_t [SWR_LANES-1:0] gained_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ctl_s4 <= '0;
    else if (ctl_s3.valid) ctl_s4 <= ctl_s3;
    else ctl_s4.valid <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (ctl_s3.valid) begin
      for (int i = 0; i < SWR_LANES; i++) begin
        for (int k = 0; k < SquareParts; k++) begin
          asym_s4[i][k] <= $signed(weight_q[i]) *
              $signed({1'b0, square_s3[i][SquarePartW*k+:SquarePartW]});
        end
        gained_s4[i] <= gained_s3[i];
      end
    end
  end

  // STAGE 5: SUM, ROUND AND SATURATE
  swr_ctl_t ctl_s5;
  sample_t [SWR_LANES-1:0] out_s5;
  sample_t [SWR_LANES-1:0] out_c;

  always_comb begin
    for (int i = 0; i < SWR_LANES; i++) begin
      logic signed [AsymProdW:0] total;
      logic signed [AsymProdW-16:0] rounded;
      total = (AsymProdW + 1)'(gained_s4[i] * 64) + (AsymProdW + 1)'($signed(asym_s4[i][0])) +
          ((AsymProdW + 1)'($signed(asym_s4[i][1])) <<< SquarePartW) +
          ((AsymProdW + 1)'($signed(asym_s4[i][2])) <<< (2 * SquarePartW));
      rounded = (AsymProdW - 15)'((total + (AsymProdW + 1)'(1 << 15)) >>> 16);
      if (ctl_s4.empty) out_c[i] = '0;
      else if (rounded > 127) out_c[i] = 8'sd127;
      else if (rounded < -128) out_c[i] = -8'sd128;
      else out_c[i] = SWR_X_W'(rounded);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_s5 <= '0;
    end else if (ctl_s4.valid) begin
      ctl_s5       <= ctl_s4;
      ctl_s5.erase <= ctl_s4.empty ? '0 : tad_fe_erase;
    end else begin
      ctl_s5.valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (ctl_s4.valid) out_s5 <= out_c;
  end

  assign fe_itr_word.ctl = ctl_s5;
  assign fe_itr_word.smp = out_s5;

  // FEEDBACK SUMS
  logic fb_use_c;
  logic fb_snap_c;
  logic fb_data_c;
  logic [2:0] fb_hist_q;  // last three decisions of the previous returned word with samples
  logic [SWR_LANES+2:0] fb_bits;
  logic [SWR_LANES-1:0] counted_c;
  half_sum_t [3:0] err_half_c;  // sums of lane pairs
  half_sum_t [3:0] corr_half_c;

  assign fb_use_c = eq_loop_fb.ctl.valid && !eq_loop_fb.ctl.empty && !eq_loop_fb.ctl.servo &&
                    (eq_loop_fb.ctl.erase == '0);
  assign fb_data_c = !eq_loop_fb.ctl.preamble;
  assign fb_snap_c = eq_loop_fb.ctl.valid && eq_loop_fb.ctl.close && eq_loop_fb.ctl.snap_en;
  assign fb_bits = {eq_loop_fb.ahat, fb_hist_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fb_hist_q <= '0;
    else if (eq_loop_fb.ctl.valid && !eq_loop_fb.ctl.empty)
      fb_hist_q <= eq_loop_fb.ahat[SWR_LANES-1-:3];
  end

  // In the data a lane counts only where no transition reaches it: bits i-3 to i+2 equal.
  always_comb begin
    for (int i = 0; i < SWR_LANES; i++) begin
      if (!fb_data_c) counted_c[i] = 1'b1;
      else if (i >= QuietLanes) counted_c[i] = 1'b0;
      else counted_c[i] = (fb_bits[i+:6] == '0) || (fb_bits[i+:6] == '1);
    end
  end

  always_comb begin
    for (int h = 0; h < 4; h++) begin
      err_half_c[h]  = '0;
      corr_half_c[h] = '0;
      for (int i = 2 * h; i < 2 * h + 2; i++) begin
        if (counted_c[i]) begin
          err_half_c[h] += HalfSumW'(signed'(eq_loop_fb.err[i]));
          if (eq_loop_fb.ahat[i]) corr_half_c[h] += HalfSumW'(signed'(eq_loop_fb.err[i]));
          else corr_half_c[h] -= HalfSumW'(signed'(eq_loop_fb.err[i]));
        end
      end
    end
  end

  logic fb_use_f1;
  logic fb_data_f1;
  logic fb_snap_f1;
  logic [SWR_SEQ_W-1:0] fb_seq_f1;
  logic [SWR_BANK_W-1:0] fb_bank_f1;
  half_sum_t [3:0] err_half_f1;
  half_sum_t [3:0] corr_half_f1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fb_use_f1  <= 1'b0;
      fb_data_f1 <= 1'b0;
      fb_snap_f1 <= 1'b0;
      fb_seq_f1  <= '0;
      fb_bank_f1 <= '0;
    end else begin
      fb_use_f1  <= fb_use_c;
      fb_data_f1 <= fb_data_c;
      fb_snap_f1 <= fb_snap_c;
      if (eq_loop_fb.ctl.valid) begin
        fb_seq_f1  <= eq_loop_fb.ctl.seq;
        fb_bank_f1 <= eq_loop_fb.ctl.bank;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fb_use_c) begin
      err_half_f1  <= err_half_c;
      corr_half_f1 <= corr_half_c;
    end
  end

  // The totals are shifted into steps here, so the accumulators see a single add. The
  // shifts change only at a bank load, which starts a sector whose words are not yet back.
  logic fb_snap_f2;
  logic [SWR_SEQ_W-1:0] fb_seq_f2;
  logic [SWR_BANK_W-1:0] fb_bank_f2;
  logic base_move_f2;
  logic gain_move_f2;
  logic signed [StepW-1:0] base_step_f2;
  logic signed [StepW-1:0] gain_step_f2;
  logic [3:0] base_shift_c;
  logic [3:0] gain_shift_c;
  logic [3:0] gain_lift_c;

  assign base_shift_c = fb_data_f1 ? base_shift_data_q : base_shift_q;
  assign gain_shift_c = fb_data_f1 ? gain_shift_data_q : gain_shift_q;
  assign gain_lift_c  = fb_data_f1 ? 4'd12 : 4'd8;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fb_snap_f2   <= 1'b0;
      fb_seq_f2    <= '0;
      fb_bank_f2   <= '0;
      base_move_f2 <= 1'b0;
      gain_move_f2 <= 1'b0;
    end else begin
      fb_snap_f2   <= fb_snap_f1;
      fb_seq_f2    <= fb_seq_f1;
      fb_bank_f2   <= fb_bank_f1;
      base_move_f2 <= fb_use_f1 && !(fb_data_f1 && base_shift_data_q == '0);
      gain_move_f2 <= fb_use_f1 && !(fb_data_f1 && gain_shift_data_q == '0);
    end
  end

  always_ff @(posedge clk) begin
    sum_t err_sum;
    sum_t corr_sum;
    if (fb_use_f1) begin
      err_sum  = (SumW'(err_half_f1[0]) + SumW'(err_half_f1[1])) +
          (SumW'(err_half_f1[2]) + SumW'(err_half_f1[3]));
      corr_sum = (SumW'(corr_half_f1[0]) + SumW'(corr_half_f1[1])) +
          (SumW'(corr_half_f1[2]) + SumW'(corr_half_f1[3]));
      base_step_f2 <= (StepW'(err_sum) <<< 8) >>> base_shift_c;
      gain_step_f2 <= (StepW'(corr_sum) <<< gain_lift_c) >>> gain_shift_c;
    end
  end

  // LOOP UPDATE
  logic fb_current;
  logic base_upd;
  logic gain_upd;
  base_acc_t base_acc_upd;
  gain_acc_t gain_acc_upd;

  assign fb_current = sector_seen_q && (fb_seq_f2 == seq_q);
  assign base_upd   = base_move_f2 && fb_current && base_en_q;
  assign gain_upd   = gain_move_f2 && fb_current && gain_en_q;

  always_comb begin
    logic signed [StepW:0] base_next;
    logic signed [StepW:0] gain_next;
    base_next = (StepW + 1)'(base_acc_q) + (StepW + 1)'(base_step_f2);
    gain_next = (StepW + 1)'({1'b0, gain_acc_q}) - (StepW + 1)'(gain_step_f2);
    if (!base_upd) base_acc_upd = base_acc_q;
    else if (base_next > (2 ** (BaseAccW - 1)) - 1) base_acc_upd = {1'b0, {(BaseAccW - 1) {1'b1}}};
    else if (base_next < -(2 ** (BaseAccW - 1))) base_acc_upd = {1'b1, {(BaseAccW - 1) {1'b0}}};
    else base_acc_upd = BaseAccW'(base_next);
    if (!gain_upd) gain_acc_upd = gain_acc_q;
    else if (gain_next < 0) gain_acc_upd = '0;
    else if (gain_next > (2 ** GainAccW) - 1) gain_acc_upd = '1;
    else gain_acc_upd = GainAccW'(gain_next);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_acc_q <= '0;
      gain_acc_q <= GainAccW'(UnityGain) << 12;
    end else if (load_c) begin
      base_acc_q <= BaseAccW'(signed'(bank_par.base_init)) <<< 8;
      gain_acc_q <= GainAccW'(bank_par.gain_init) << 12;
    end else begin
      base_acc_q <= base_acc_upd;
      gain_acc_q <= gain_acc_upd;
    end
  end

  // SNAPSHOT
  // Each save buffer keeps its sector's state from the next start, because the
  // close may return after that start and after further short sectors. No later
  // sector is given a busy buffer, so the entry holds until its close returns.
  swr_fe_snap_t  held_q     [2];
  swr_fe_snap_t  snap_q;
  swr_snap_hdr_t snap_hdr_q;
  swr_fe_snap_t  state_upd;
  logic          held_fill;

  assign state_upd.base = base_acc_upd[BaseAccW-1-:BaseW];
  assign state_upd.gain = gain_acc_upd[GainAccW-1-:GainW];
  assign held_fill      = start_c && sector_seen_q && snap_en_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < 2; b++) begin
        held_q[b] <= '{base: '0, gain: GainW'(UnityGain)};
      end
      snap_q     <= '0;
      snap_hdr_q <= '0;
    end else begin
      if (held_fill) begin
        held_q[seq_q[0]] <= state_upd;
      end
      snap_hdr_q.valid <= fb_snap_f2;
      if (fb_snap_f2) begin
        snap_hdr_q.seq  <= fb_seq_f2;
        snap_hdr_q.bank <= fb_bank_f2;
        snap_q          <= fb_current ? state_upd : held_q[fb_seq_f2[0]];
      end
    end
  end

  // The returned y serves the timing loop only, and reserved bank bits carry nothing.
  logic unused_inputs;
  assign unused_inputs = ^{eq_loop_fb.y, bank_par.rsvd0, bank_par.rsvd1};

  assign fe_cfg_snap_hdr = snap_hdr_q;
  assign fe_cfg_snap = snap_q;

endmodule
