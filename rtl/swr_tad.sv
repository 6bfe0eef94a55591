// Thermal-asperity and media-defect detector: erasure flags for the front end.
module swr_tad
  import swr_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            top_tad_adc_valid,
    input  swr_adc_t        [SWR_LANES-1:0] top_tad_adc_data,
    input  logic                            top_tad_read_gate,
    input  logic                            top_tad_servo_gate,
    input  swr_sector_t                     cfg_tad_sector,
    input  swr_banks_t                      cfg_banks,
    output logic            [SWR_LANES-1:0] tad_fe_erase,
    output swr_tad_report_t                 tad_cfg_report,
    output logic                            tad_cfg_event
);

  localparam int unsigned MagW = SWR_ADC_W;  // 0 to 32
  localparam int unsigned CountW = 5;  // near-full-scale samples in two words
  localparam int unsigned HalfW = SWR_ADC_W + 2;
  localparam int unsigned SumW = SWR_ADC_W + 3;
  localparam int unsigned PairW = SWR_ADC_W + 4;
  localparam int unsigned FracW = 7;
  localparam int unsigned BaseW = PairW + FracW;
  localparam int unsigned LevelW = MagW + FracW;
  localparam int unsigned CompareW = 17;
  localparam int unsigned RunW = 4;
  localparam int unsigned HoldW = 6;
  localparam int unsigned WordsW = 16;
  localparam int unsigned EventsW = 8;

  typedef logic signed [HalfW-1:0] half_t;
  typedef logic signed [SumW-1:0] sum_t;
  typedef logic signed [PairW-1:0] pair_t;
  typedef logic signed [BaseW-1:0] base_t;
  typedef logic [LevelW-1:0] level_t;

  // Sector markers travel beside the words so that each stage switches sector
  // on the same word as the data.
  typedef struct packed {
    logic             word;
    logic             first;
    logic             start;
    logic             load;
    logic             stop;
    logic [HoldW-1:0] ext_after;
    logic [1:0]       ext_before;
  } mark_t;

  // SECTOR WORDS
  logic         in_sector_q;
  logic         first_pending_q;
  logic         start_c;
  logic         load_c;
  logic         word_c;
  logic         stop_c;
  swr_tad_par_t bank_par;
  swr_tad_par_t par_q;
  swr_tad_par_t par_c;

  assign start_c = cfg_tad_sector.start;
  assign load_c = start_c && cfg_tad_sector.bank_load;
  assign word_c  = top_tad_adc_valid && !top_tad_servo_gate &&
                   (start_c || (in_sector_q && top_tad_read_gate));
  assign stop_c = in_sector_q && !top_tad_read_gate && !start_c;

  // Tag 3 names no bank and reads bank 0, as in the front end.
  always_comb begin
    case (cfg_tad_sector.bank)
      2'd1: bank_par = cfg_banks[1].tad;
      2'd2: bank_par = cfg_banks[2].tad;
      default: bank_par = cfg_banks[0].tad;
    endcase
  end

  assign par_c = load_c ? bank_par : par_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_sector_q     <= 1'b0;
      first_pending_q <= 1'b0;
      par_q           <= '0;
    end else begin
      if (start_c) begin
        in_sector_q <= 1'b1;
      end else if (stop_c) begin
        in_sector_q <= 1'b0;
      end
      if (start_c || word_c) begin
        first_pending_q <= !word_c;
      end
      if (load_c) begin
        par_q <= bank_par;
      end
    end
  end

  // STAGE 1: SAMPLE MEASURES
  mark_t              mark_c;
  mark_t              mark_s1;
  logic  [CountW-1:0] near_c;
  half_t [       1:0] half_c;
  logic  [  MagW-1:0] peak_c;
  logic  [CountW-1:0] near_s1;
  half_t [       1:0] half_s1;
  logic  [  MagW-1:0] peak_s1;

  always_comb begin
    mark_c            = '0;
    mark_c.word       = word_c;
    mark_c.first      = word_c && (start_c || first_pending_q);
    mark_c.start      = start_c;
    mark_c.load       = load_c;
    mark_c.stop       = stop_c;
    mark_c.ext_after  = par_c.ext_after;
    mark_c.ext_before = par_c.ext_before;
  end

  // The peak is a balanced tree of pairwise maxima, three compares deep.
  logic [  SWR_LANES-1:0]           near_bits;
  logic [  SWR_LANES-1:0][MagW-1:0] magnitude;
  logic [SWR_LANES/2-1:0][MagW-1:0] peak_pair;
  logic [SWR_LANES/4-1:0][MagW-1:0] peak_quad;

  always_comb begin
    half_c = '0;
    for (int i = 0; i < SWR_LANES; i++) begin
      logic signed [SWR_ADC_W:0] sample;
      logic signed [SWR_ADC_W:0] margin;
      sample       = (SWR_ADC_W + 1)'(top_tad_adc_data[i]);
      margin       = $signed({4'd0, par_c.sat_margin});
      magnitude[i] = sample < 0 ? MagW'(-sample) : MagW'(sample);
      near_bits[i] = (sample >= 7'sd31 - margin) || (sample <= margin - 7'sd32);
      half_c[i/4]  = half_c[i/4] + HalfW'(top_tad_adc_data[i]);
    end
    for (int i = 0; i < SWR_LANES / 2; i++) begin
      peak_pair[i] = (magnitude[2*i] > magnitude[2*i+1]) ? magnitude[2*i] : magnitude[2*i+1];
    end
    for (int i = 0; i < SWR_LANES / 4; i++) begin
      peak_quad[i] = (peak_pair[2*i] > peak_pair[2*i+1]) ? peak_pair[2*i] : peak_pair[2*i+1];
    end
    peak_c = (peak_quad[0] > peak_quad[1]) ? peak_quad[0] : peak_quad[1];
    near_c = CountW'($countones(near_bits));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_s1 <= '0;
      near_s1 <= '0;
      half_s1 <= '0;
      peak_s1 <= '0;
    end else begin
      mark_s1 <= mark_c;
      if (word_c) begin
        near_s1 <= near_c;
        half_s1 <= half_c;
        peak_s1 <= peak_c;
      end
    end
  end

  // STAGE 2: HIT TESTS AND RUNNING LEVELS
  logic        [  CountW-1:0] near_prev_q;
  sum_t                       sum_prev_q;
  base_t                      base_q;
  level_t                     level_q;
  level_t                     short_q;
  logic        [    RunW-1:0] run_q;
  logic                       ta_prev_q;
  logic                       md_prev_q;

  sum_t                       sum_c;
  pair_t                      pair_c;
  logic        [    CountW:0] pair_near_c;
  logic signed [     PairW:0] deviation_c;
  logic        [     PairW:0] distance_c;
  logic        [CompareW-1:0] envelope_c;
  logic        [CompareW-1:0] defect_level_c;
  logic                       sat_hit_c;
  logic                       jump_hit_c;
  logic                       low_c;
  logic        [    RunW-1:0] run_c;
  logic                       defect_c;
  logic                       ta_c;
  logic                       clean_c;
  base_t                      base_upd_c;
  level_t                     level_upd_c;
  level_t                     short_upd_c;

  assign sum_c = SumW'(half_s1[0]) + SumW'(half_s1[1]);
  assign pair_c      = mark_s1.first ? PairW'(sum_c) + PairW'(sum_c) :
                                       PairW'(sum_prev_q) + PairW'(sum_c);
  assign pair_near_c = (mark_s1.first ? '0 : (CountW + 1)'(near_prev_q)) + (CountW + 1)'(near_s1);
  assign deviation_c = (PairW + 1)'(pair_c) - (PairW + 1)'(base_q >>> FracW);
  assign distance_c = deviation_c < 0 ? (PairW + 1)'(-deviation_c) : (PairW + 1)'(deviation_c);

  // The fraction of the envelope is a three-term shift and add, so no multiplier is needed.
  assign envelope_c = CompareW'(short_upd_c) << 3;
  assign defect_level_c = (par_q.md_frac[2] ? CompareW'(level_q) << 2 : '0) +
                          (par_q.md_frac[1] ? CompareW'(level_q) << 1 : '0) +
                          (par_q.md_frac[0] ? CompareW'(level_q) : '0);

  always_comb begin
    sat_hit_c = (par_q.sat_count != '0) && (pair_near_c >= (CountW + 1)'(par_q.sat_count));
    jump_hit_c = !mark_s1.first && (par_q.jump_thresh != '0) &&
                 (distance_c >= ((PairW + 1)'(par_q.jump_thresh) << 4));
    low_c = !mark_s1.first && (par_q.md_frac != '0) && (envelope_c < defect_level_c);
    if (!low_c) run_c = '0;
    else if (run_q == '1) run_c = run_q;
    else run_c = run_q + 1'b1;
    defect_c = low_c && ((run_c >= par_q.md_len) && (run_c != '0));
    ta_c     = sat_hit_c || jump_hit_c;
    clean_c  = !sat_hit_c && !jump_hit_c && !low_c;
  end

  // The envelope rises with the short time constant and falls with the long one.
  always_comb begin
    logic signed [BaseW:0] base_step;
    logic signed [BaseW:0] base_move;
    logic signed [LevelW+1:0] peak;
    logic signed [LevelW+1:0] level_step;
    logic signed [LevelW+1:0] level_move;
    logic signed [LevelW+1:0] short_step;
    logic signed [LevelW+1:0] short_move;
    base_step   = ((BaseW + 1)'(pair_c) <<< FracW) - (BaseW + 1)'(base_q);
    base_move   = base_step >>> par_q.level_shift;
    peak        = $signed({2'b00, level_t'(peak_s1) << FracW});
    level_step  = peak - $signed({2'b00, level_q});
    level_move  = level_step >>> ((level_step > 0) ? 3'(par_q.md_shift) : par_q.level_shift);
    short_step  = peak - $signed({2'b00, short_q});
    short_move  = short_step >>> par_q.md_shift;
    base_upd_c  = BaseW'((BaseW + 1)'(base_q) + base_move);
    level_upd_c = LevelW'($signed({2'b00, level_q}) + level_move);
    short_upd_c = LevelW'($signed({2'b00, short_q}) + short_move);
  end

  mark_t               mark_s2;
  logic                event_s2;
  logic                ta_begin_s2;
  logic                md_begin_s2;
  logic  [EventsW-1:0] ta_count_q;
  logic  [EventsW-1:0] md_count_q;
  logic                ta_begin_c;
  logic                md_begin_c;

  assign ta_begin_c = mark_s1.word && ta_c && (mark_s1.first || !ta_prev_q);
  assign md_begin_c = mark_s1.word && defect_c && (mark_s1.first || !md_prev_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      near_prev_q <= '0;
      sum_prev_q  <= '0;
      base_q      <= '0;
      level_q     <= '0;
      short_q     <= '0;
      run_q       <= '0;
      ta_prev_q   <= 1'b0;
      md_prev_q   <= 1'b0;
    end else if (mark_s1.word) begin
      near_prev_q <= near_s1;
      sum_prev_q  <= sum_c;
      run_q       <= mark_s1.first ? '0 : run_c;
      ta_prev_q   <= ta_c;
      md_prev_q   <= defect_c;
      short_q     <= mark_s1.first ? level_t'(peak_s1) << FracW : short_upd_c;
      if (mark_s1.first) begin
        base_q  <= base_t'(pair_c) <<< FracW;
        level_q <= level_t'(peak_s1) << FracW;
      end else if (clean_c) begin
        base_q  <= base_upd_c;
        level_q <= level_upd_c;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_s2     <= '0;
      event_s2    <= 1'b0;
      ta_begin_s2 <= 1'b0;
      md_begin_s2 <= 1'b0;
    end else begin
      mark_s2     <= mark_s1;
      event_s2    <= mark_s1.word && (ta_c || defect_c);
      ta_begin_s2 <= ta_begin_c;
      md_begin_s2 <= md_begin_c;
    end
  end

  // EVENT COUNTS
  // The counts trail the hit tests by a cycle to keep the increment off the
  // defect test's path, and the report takes them when the stop marker is one
  // stage further on.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ta_count_q <= '0;
      md_count_q <= '0;
    end else if (mark_s2.start) begin
      ta_count_q <= EventsW'(ta_begin_s2);
      md_count_q <= EventsW'(md_begin_s2);
    end else begin
      if (ta_begin_s2 && (ta_count_q != '1)) ta_count_q <= ta_count_q + 1'b1;
      if (md_begin_s2 && (md_count_q != '1)) md_count_q <= md_count_q + 1'b1;
    end
  end

  assign tad_cfg_event = ta_begin_s2 || md_begin_s2;

  // FLAGGED SPAN
  // Word w leaves in cycle t(w)+4, when the hits of the words up to t(w)+2 are
  // known. mark_s2 and event_s2 then hold the word of t(w)+2.
  mark_t             mark_d1;
  mark_t             mark_d2;
  logic              event_d1;
  logic              event_d2;
  logic  [HoldW-1:0] hold_q;
  logic  [HoldW-1:0] ext_after_q;
  logic  [      1:0] ext_before_q;
  logic  [HoldW-1:0] hold_c;
  logic  [HoldW-1:0] ext_after_c;
  logic  [      1:0] ext_before_c;
  logic              ahead_one_c;
  logic              ahead_two_c;
  logic              flagged_c;

  assign ext_after_c  = (mark_d2.start && mark_d2.load) ? mark_d2.ext_after : ext_after_q;
  assign ext_before_c = (mark_d2.start && mark_d2.load) ? mark_d2.ext_before : ext_before_q;
  assign hold_c       = mark_d2.start ? '0 : hold_q;
  assign ahead_one_c  = (ext_before_c != 2'd0) && event_d1 && !mark_d1.start;
  assign ahead_two_c  = ext_before_c[1] && event_s2 && !mark_s2.start && !mark_d1.start;
  assign flagged_c    = mark_d2.word && (event_d2 || (hold_c != '0) || ahead_one_c || ahead_two_c);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_d1      <= '0;
      mark_d2      <= '0;
      event_d1     <= 1'b0;
      event_d2     <= 1'b0;
      hold_q       <= '0;
      ext_after_q  <= '0;
      ext_before_q <= '0;
    end else begin
      mark_d1  <= mark_s2;
      mark_d2  <= mark_d1;
      event_d1 <= event_s2;
      event_d2 <= event_d1;
      if (mark_d2.start && mark_d2.load) begin
        ext_after_q  <= mark_d2.ext_after;
        ext_before_q <= mark_d2.ext_before;
      end
      if (mark_d2.word) begin
        if (event_d2) hold_q <= ext_after_c;
        else if (hold_c != '0) hold_q <= hold_c - 1'b1;
        else hold_q <= '0;
      end else if (mark_d2.start) begin
        hold_q <= '0;
      end
    end
  end

  assign tad_fe_erase = {SWR_LANES{flagged_c}};

  // SECTOR REPORT
  logic            [   WordsW-1:0] words_q;
  logic            [SWR_SEQ_W-1:0] seq_q;
  logic            [SWR_SEQ_W-1:0] pend_seq_q;
  logic            [  EventsW-1:0] pend_ta_q;
  logic            [  EventsW-1:0] pend_md_q;
  swr_tad_report_t                 report_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      words_q    <= '0;
      seq_q      <= '0;
      pend_seq_q <= '0;
      pend_ta_q  <= '0;
      pend_md_q  <= '0;
      report_q   <= '0;
    end else begin
      if (start_c) begin
        seq_q <= cfg_tad_sector.seq;
      end
      if (mark_d2.start) begin
        words_q <= WordsW'(flagged_c);
      end else if (flagged_c && (words_q != '1)) begin
        words_q <= words_q + 1'b1;
      end
      if (mark_s1.stop) begin
        pend_seq_q <= seq_q;
      end
      if (mark_s2.stop) begin
        pend_ta_q <= ta_count_q;
        pend_md_q <= md_count_q;
      end
      if (mark_d2.stop) begin
        report_q <= '{
            valid: 1'b1,
            seq: pend_seq_q,
            md: pend_md_q,
            ta: pend_ta_q,
            words: words_q
        };
      end
    end
  end

  assign tad_cfg_report = report_q;

  // The first-word flag has no use past the level stage, and the start fields
  // other than the bank and sequence belong to other units.
  logic unused_inputs;
  assign unused_inputs = ^{mark_d2.first, cfg_tad_sector.bank_miss, cfg_tad_sector.snap_en,
                           par_c.sat_count, par_c.jump_thresh, par_c.level_shift, par_c.md_shift,
                           par_c.md_frac, par_c.md_len};

endmodule
