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
    input  logic                            out_tad_done,
    input  logic            [SWR_SEQ_W-1:0] out_tad_seq,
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
  localparam int unsigned Depth = 8;  // records waiting for their done
  localparam int unsigned DepthW = 3;

  typedef logic signed [HalfW-1:0] half_t;
  typedef logic signed [SumW-1:0] sum_t;
  typedef logic signed [PairW-1:0] pair_t;
  typedef logic signed [BaseW-1:0] base_t;
  typedef logic [LevelW-1:0] level_t;

  // Sector markers travel beside the words so that each stage switches sector
  // on the same word as the data.
  typedef struct packed {
    logic                 word;
    logic                 first;
    logic                 start;
    logic                 load;
    logic                 stop;
    logic [SWR_SEQ_W-1:0] seq;
    logic [HoldW-1:0]     ext_after;
    logic [1:0]           ext_before;
  } mark_t;

  // SECTOR WORDS
  logic                         in_sector_q;
  logic                         first_pending_q;
  logic                         start_c;
  logic                         load_c;
  logic                         word_c;
  logic                         stop_c;
  logic         [SWR_SEQ_W-1:0] seq_q;
  logic         [SWR_SEQ_W-1:0] seq_c;
  swr_tad_par_t                 bank_par;
  swr_tad_par_t                 par_q;
  swr_tad_par_t                 par_c;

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
  assign seq_c = start_c ? cfg_tad_sector.seq : seq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_sector_q     <= 1'b0;
      first_pending_q <= 1'b0;
      seq_q           <= '0;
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
      if (start_c) begin
        seq_q <= cfg_tad_sector.seq;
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
  sum_t               sum_c;
  pair_t              pair_c;
  logic  [  MagW-1:0] peak_c;
  logic  [CountW-1:0] near_s1;
  sum_t               sum_s1;
  pair_t              pair_s1;
  logic  [  MagW-1:0] peak_s1;

  always_comb begin
    mark_c            = '0;
    mark_c.word       = word_c;
    mark_c.first      = word_c && (start_c || first_pending_q);
    mark_c.start      = start_c;
    mark_c.load       = load_c;
    mark_c.stop       = stop_c;
    mark_c.seq        = seq_c;
    mark_c.ext_after  = par_c.ext_after;
    mark_c.ext_before = par_c.ext_before;
  end

  // Near-full-scale count
  // The word is counted for each of the eight margins, and the margin then
  // selects a count, so the bank select at a sector start is not in front of
  // the compares.
  function automatic logic [CountW-1:0] near_count(input swr_adc_t [SWR_LANES-1:0] data,
                                                   input logic [2:0] sat_margin);
    logic [SWR_LANES-1:0] near_bits;
    for (int i = 0; i < SWR_LANES; i++) begin
      logic signed [SWR_ADC_W:0] sample;
      logic signed [SWR_ADC_W:0] margin;
      sample       = (SWR_ADC_W + 1)'(data[i]);
      margin       = $signed({4'd0, sat_margin});
      near_bits[i] = (sample >= 7'sd31 - margin) || (sample <= margin - 7'sd32);
    end
    return CountW'($countones(near_bits));
  endfunction

  logic [7:0][CountW-1:0] near_by_margin;

  always_comb begin
    for (int margin = 0; margin < 8; margin++) begin
      near_by_margin[margin] = near_count(top_tad_adc_data, 3'(margin));
    end
  end

  assign near_c = near_by_margin[par_c.sat_margin];

  // The peak is a balanced tree of pairwise maxima, three compares deep.
  // The pair sum of the level stage is formed here, from the word before,
  // so that stage starts from a register.
  logic [  SWR_LANES-1:0][MagW-1:0] magnitude;
  logic [SWR_LANES/2-1:0][MagW-1:0] peak_pair;
  logic [SWR_LANES/4-1:0][MagW-1:0] peak_quad;

  always_comb begin
    half_c = '0;
    for (int i = 0; i < SWR_LANES; i++) begin
      logic signed [SWR_ADC_W:0] sample;
      sample       = (SWR_ADC_W + 1)'(top_tad_adc_data[i]);
      magnitude[i] = sample < 0 ? MagW'(-sample) : MagW'(sample);
      half_c[i/4]  = half_c[i/4] + HalfW'(top_tad_adc_data[i]);
    end
    sum_c  = SumW'(half_c[0]) + SumW'(half_c[1]);
    pair_c = mark_c.first ? PairW'(sum_c) + PairW'(sum_c) : PairW'(sum_s1) + PairW'(sum_c);
    for (int i = 0; i < SWR_LANES / 2; i++) begin
      peak_pair[i] = (magnitude[2*i] > magnitude[2*i+1]) ? magnitude[2*i] : magnitude[2*i+1];
    end
    for (int i = 0; i < SWR_LANES / 4; i++) begin
      peak_quad[i] = (peak_pair[2*i] > peak_pair[2*i+1]) ? peak_pair[2*i] : peak_pair[2*i+1];
    end
    peak_c = (peak_quad[0] > peak_quad[1]) ? peak_quad[0] : peak_quad[1];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_s1 <= '0;
      near_s1 <= '0;
      sum_s1  <= '0;
      pair_s1 <= '0;
      peak_s1 <= '0;
    end else begin
      mark_s1 <= mark_c;
      if (word_c) begin
        near_s1 <= near_c;
        sum_s1  <= sum_c;
        pair_s1 <= pair_c;
        peak_s1 <= peak_c;
      end
    end
  end

  // STAGE 2: HIT TESTS AND RUNNING LEVELS
  logic        [  CountW-1:0] near_prev_q;
  base_t                      base_q;
  level_t                     level_q;
  level_t                     short_q;
  logic        [    RunW-1:0] run_q;
  logic                       ta_prev_q;
  logic                       md_prev_q;

  logic        [    CountW:0] pair_near_c;
  logic signed [     PairW:0] deviation_c;
  logic        [     PairW:0] jump_size_c;
  logic        [CompareW-1:0] defect_level_c;
  logic signed [  CompareW:0] defect_room_c;
  logic        [         3:0] below_c;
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

  assign pair_near_c = (mark_s1.first ? '0 : (CountW + 1)'(near_prev_q)) + (CountW + 1)'(near_s1);
  assign deviation_c = (PairW + 1)'(pair_s1) - (PairW + 1)'(base_q >>> FracW);
  assign jump_size_c = (PairW + 1)'(par_q.jump_thresh) << 4;

  // The fraction of the envelope is a three-term shift and add, so no multiplier is needed.
  assign defect_level_c = (par_q.md_frac[2] ? CompareW'(level_q) << 2 : '0) +
                          (par_q.md_frac[1] ? CompareW'(level_q) << 1 : '0) +
                          (par_q.md_frac[0] ? CompareW'(level_q) : '0);

  // Envelope below the defect level
  // The test 8 (short + move) < level is made as 8 move < level - 8 short, for
  // each of the four short shifts, and the shift then picks a result, so no
  // add follows the shift. It is exact because the updated short envelope
  // lies between the held one and the peak, inside its 13 bits.
  always_comb begin
    logic signed [LevelW+1:0] step;
    step = $signed({2'b00, level_t'(peak_s1) << FracW}) - $signed({2'b00, short_q});
    defect_room_c = $signed({1'b0, defect_level_c}) - $signed({1'b0, CompareW'(short_q) << 3});
    for (int shift = 0; shift < 4; shift++) begin
      below_c[shift] = ((CompareW + 1)'(step >>> shift) <<< 3) < defect_room_c;
    end
  end

  // The magnitude of the deviation is compared as two signed compares.
  logic jump_up_c;
  logic jump_down_c;

  assign jump_up_c   = (PairW + 2)'(deviation_c) >= $signed({1'b0, jump_size_c});
  assign jump_down_c = (PairW + 2)'(deviation_c) <= -$signed({1'b0, jump_size_c});

  always_comb begin
    sat_hit_c = (par_q.sat_count != '0) && (pair_near_c >= (CountW + 1)'(par_q.sat_count));
    jump_hit_c = !mark_s1.first && (par_q.jump_thresh != '0) && (jump_up_c || jump_down_c);
    low_c = !mark_s1.first && (par_q.md_frac != '0) && below_c[par_q.md_shift];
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
    base_step   = ((BaseW + 1)'(pair_s1) <<< FracW) - (BaseW + 1)'(base_q);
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

  mark_t mark_s2;
  logic  event_s2;
  logic  ta_begin_s2;
  logic  md_begin_s2;
  logic  ta_begin_c;
  logic  md_begin_c;

  assign ta_begin_c = mark_s1.word && ta_c && (mark_s1.first || !ta_prev_q);
  assign md_begin_c = mark_s1.word && defect_c && (mark_s1.first || !md_prev_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      near_prev_q <= '0;
      base_q      <= '0;
      level_q     <= '0;
      short_q     <= '0;
      run_q       <= '0;
      ta_prev_q   <= 1'b0;
      md_prev_q   <= 1'b0;
    end else if (mark_s1.word) begin
      near_prev_q <= near_s1;
      run_q       <= mark_s1.first ? '0 : run_c;
      ta_prev_q   <= ta_c;
      md_prev_q   <= defect_c;
      short_q     <= mark_s1.first ? level_t'(peak_s1) << FracW : short_upd_c;
      if (mark_s1.first) begin
        base_q  <= base_t'(pair_s1) <<< FracW;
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

  assign tad_cfg_event = ta_begin_s2 || md_begin_s2;

  // FLAGGED SPAN
  // Word w leaves in cycle t(w)+4, when the hits of the words up to t(w)+2 are
  // known. mark_s2 and event_s2 then hold the word of t(w)+2.
  mark_t             mark_d1;
  mark_t             mark_d2;
  logic              event_d1;
  logic              event_d2;
  logic              ta_begin_d1;
  logic              ta_begin_d2;
  logic              md_begin_d1;
  logic              md_begin_d2;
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
      ta_begin_d1  <= 1'b0;
      ta_begin_d2  <= 1'b0;
      md_begin_d1  <= 1'b0;
      md_begin_d2  <= 1'b0;
      hold_q       <= '0;
      ext_after_q  <= '0;
      ext_before_q <= '0;
    end else begin
      mark_d1 <= mark_s2;
      mark_d2 <= mark_d1;
      event_d1 <= event_s2;
      event_d2 <= event_d1;
      ta_begin_d1 <= ta_begin_s2;
      ta_begin_d2 <= ta_begin_d1;
      md_begin_d1 <= md_begin_s2;
      md_begin_d2 <= md_begin_d1;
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

  // SECTOR COUNTS
  // Every count takes a word in cycle t(w)+4 with its flag, so the counts at any
  // moment cover the same words.
  logic [  EventsW-1:0] ta_count_q;
  logic [  EventsW-1:0] md_count_q;
  logic [   WordsW-1:0] words_q;
  logic [SWR_SEQ_W-1:0] count_seq_q;
  logic                 open_q;
  logic                 reported_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ta_count_q <= '0;
      md_count_q <= '0;
      words_q    <= '0;
    end else if (mark_d2.start) begin
      ta_count_q <= EventsW'(ta_begin_d2);
      md_count_q <= EventsW'(md_begin_d2);
      words_q    <= WordsW'(flagged_c);
    end else begin
      if (ta_begin_d2 && (ta_count_q != '1)) ta_count_q <= ta_count_q + 1'b1;
      if (md_begin_d2 && (md_count_q != '1)) md_count_q <= md_count_q + 1'b1;
      if (flagged_c && (words_q != '1)) words_q <= words_q + 1'b1;
    end
  end

  // RECORD STORE
  // A record waits here for its sector's done, which can come several sectors
  // later. Records with no flagged word are all zero and are not kept.
  typedef struct packed {
    logic [SWR_SEQ_W-1:0] seq;
    logic [EventsW-1:0]   md;
    logic [EventsW-1:0]   ta;
    logic [WordsW-1:0]    words;
  } record_t;

  record_t                         store_q     [Depth];
  logic            [   DepthW-1:0] write_ptr_q;
  logic            [   DepthW-1:0] read_ptr_q;
  logic            [     DepthW:0] count_q;
  logic                            lost_q;
  logic            [SWR_SEQ_W-1:0] lost_seq_q;
  record_t                         head;
  logic                            found;
  logic                            live;
  logic                            keep;
  logic                            full;
  logic                            push;
  logic                            drop;
  swr_tad_report_t                 report_q;

  assign head  = store_q[read_ptr_q];
  assign found = out_tad_done && (count_q != '0) && (head.seq == out_tad_seq);
  assign full  = count_q == (DepthW + 1)'(Depth);

  // A done can come while its sector still runs here, after a no_sync or
  // servo-gate close with read gate high. It then takes the counts so far.
  assign live  = out_tad_done && !found && open_q && !reported_q && (count_seq_q == out_tad_seq);
  assign keep  = mark_d2.stop && open_q && !reported_q && !live && (words_q != '0);
  assign push  = keep && (!full || found);
  assign drop  = keep && full && !found;

  always_ff @(posedge clk) begin
    if (push) begin
      store_q[write_ptr_q] <= '{
          seq: count_seq_q,
          md: md_count_q,
          ta: ta_count_q,
          words: words_q
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_seq_q <= '0;
      open_q      <= 1'b0;
      reported_q  <= 1'b0;
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
      lost_q      <= 1'b0;
      lost_seq_q  <= '0;
    end else begin
      if (mark_d2.start) begin
        count_seq_q <= mark_d2.seq;
        open_q      <= 1'b1;
        reported_q  <= 1'b0;
      end else begin
        if (mark_d2.stop) open_q <= 1'b0;
        if (live) reported_q <= 1'b1;
      end
      if (push) write_ptr_q <= write_ptr_q + 1'b1;
      if (found) read_ptr_q <= read_ptr_q + 1'b1;
      count_q <= count_q + (DepthW + 1)'(push) - (DepthW + 1)'(found);
      if (drop) begin
        lost_q     <= 1'b1;
        lost_seq_q <= count_seq_q;
      end else if (out_tad_done && (out_tad_seq == lost_seq_q)) begin
        lost_q <= 1'b0;
      end
    end
  end

  // REPORT AT THE DONE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_q <= '0;
    end else if (out_tad_done) begin
      report_q.lost  <= lost_q && !found && !live;
      report_q.valid <= 1'b1;
      report_q.seq   <= out_tad_seq;
      if (found) begin
        report_q.md    <= head.md;
        report_q.ta    <= head.ta;
        report_q.words <= head.words;
      end else if (live) begin
        report_q.md    <= md_count_q;
        report_q.ta    <= ta_count_q;
        report_q.words <= words_q;
      end else begin
        report_q.md    <= '0;
        report_q.ta    <= '0;
        report_q.words <= '0;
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
