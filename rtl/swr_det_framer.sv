// Window framer: sector tracking, data-start alignment, slot buffer writes and window opening.
module swr_det_framer
  import swr_pkg::*;
  import swr_det_pkg::*;
(
    input  logic                                                               clk,
    input  logic                                                               rst_n,
    input  swr_banks_t                                                         cfg_banks,
    input  swr_y_word_t                                                        eq_det_word,
    input  swr_sync_pos_t                                                      itr_det_sync,
    // slot buffers
    output logic          [       DET_SLOTS-1:0][DET_POS-1:0]                  framer_slot_mask,
    output det_smp_t      [         DET_POS-1:0]                               framer_slot_data,
    // per slot and window phase
    output logic          [       DET_SLOTS-1:0][        1:0][  DET_POS_W-1:0] framer_fill,
    output logic          [       DET_SLOTS-1:0][        1:0]                  framer_closed,
    output logic          [       DET_SLOTS-1:0][        1:0][DET_NBITS_W-1:0] framer_nbits,
    // window and close items
    output logic                                                               framer_item_valid,
    output det_item_t                                                          framer_item,
    // sample delay
    output logic                                                               framer_delay_wr_en,
    output logic          [DET_DELAY_ADDR_W-1:0]                               framer_delay_wr_addr,
    output logic          [     DET_DELAY_W-1:0]                               framer_delay_wr_data
);

  localparam int unsigned HISTORY = 32;  // words kept for a late sync position
  localparam int unsigned WORD_W = SWR_LANES * DET_SMP_W;
  localparam int unsigned VIEW_ROWS = 32;  // funnel rows, window 0 from row 0, window 1 from 16
  localparam int unsigned SHIFT_W = 6;
  localparam int unsigned REL_W = 12;
  localparam int unsigned LEFT_W = 18;
  localparam int unsigned WIN_W = 9;
  localparam int signed WARM_OFFSET = 34;  // slot position of data bit 0 in window 0, plus 2
  localparam int signed NEXT_OFFSET = 94;  // the next window starts 128 bits later
  localparam int signed WINDOW_END = 160;  // window complete when 160 bits past its start
  localparam logic signed [DET_DELAY_ADDR_W+1:0] DELAY_SPAN = (DET_DELAY_ADDR_W + 2)'(DET_DELAY_WORDS);

  typedef logic signed [REL_W-1:0] rel_t;
  typedef logic signed [LEFT_W-1:0] left_t;

  function automatic logic [DET_POS_W-1:0] clamp_fill(input left_t value);
    if (value <= 0) begin
      return '0;
    end else if (value >= left_t'(DET_POS)) begin
      return DET_POS_W'(DET_POS);
    end
    return DET_POS_W'(value);
  endfunction

  function automatic logic [DET_NBITS_W-1:0] clamp_bits(input left_t value);
    if (value <= 0) begin
      return '0;
    end else if (value >= left_t'(SWR_WIN_BITS)) begin
      return DET_NBITS_W'(SWR_WIN_BITS);
    end
    return DET_NBITS_W'(value);
  endfunction

  function automatic logic signed [6:0] clamp_since(input logic [SWR_WCNT_W-1:0] count);
    if ($signed(count) > 31) begin
      return 7'sd31;
    end else if ($signed(count) < -32) begin
      return -7'sd32;
    end
    return 7'(count);
  endfunction

  // INPUT REGISTERS
  // A sync position's distance to the data start is counted as it arrives, from
  // the words before the word that comes with it, so the sync cycle starts from a
  // register.
  swr_ctl_t word_ctl_q;
  logic word_live_q;  // valid, not empty and not sos, a light load for the slot masks
  logic sample_word_q;  // has_samples, formed a cycle ahead
  logic history_shift_q;  // a copy for the history shift and the delay write
  logic [SWR_LANES-1:0][DET_SMP_W-1:0] word_smp_q;
  logic sync_valid_q;
  logic [SWR_SEQ_W-1:0] sync_seq_q;
  logic [SWR_LANE_W-1:0] sync_lane_q;
  logic signed [6:0] sync_since_q;
  logic signed [6:0] sync_since_d;
  logic [SWR_WCNT_W-1:0] raw_after;

  assign sync_since_d = clamp_since(raw_after - itr_det_sync.word);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_ctl_q   <= '0;
      sync_valid_q <= 1'b0;
      sync_seq_q   <= '0;
      sync_lane_q  <= '0;
      sync_since_q <= '0;
    end else begin
      word_ctl_q   <= eq_det_word.ctl.valid ? eq_det_word.ctl : '0;
      sync_valid_q <= itr_det_sync.valid;
      sync_seq_q   <= itr_det_sync.seq;
      sync_lane_q  <= itr_det_sync.lane;
      sync_since_q <= sync_since_d;
    end
  end

  always_ff @(posedge clk) begin
    if (eq_det_word.ctl.valid) begin
      for (int lane = 0; lane < SWR_LANES; lane++) begin
        word_smp_q[lane] <= {eq_det_word.ctl.erase[lane], eq_det_word.smp[lane]};
      end
    end
  end

  // STATE
  logic                                                         in_sector_q;
  logic                                                         synced_q;
  logic     [      SWR_WCNT_W-1:0]                              raw_count_q;
  swr_ctl_t                                                     sector_q;
  logic     [SWR_DATA_WORDS_W-1:0]                              data_words_q;
  logic     [                 3:0]                              llr_shift_q;
  logic     [                 3:0]                              start_state_q;
  logic     [      SWR_LANE_W-1:0]                              lane_q;
  logic     [      SWR_LANE_W-1:0]                              split_q;
  logic     [DET_DELAY_ADDR_W-1:0]                              delay_start_q;
  rel_t                                                         rel_q;
  rel_t                                                         rel_word_q;  // rel_q + 8
  rel_t                                                         cur_row_q;  // current window's row
  rel_t                                                         rel_d;
  left_t                                                        data_left_q;
  logic     [           WIN_W-1:0]                              windows_left_q;
  logic                                                         cur_open_q;
  logic     [      DET_SLOT_W-1:0]                              cur_slot_q;
  logic                                                         cur_phase_q;
  logic                                                         next_open_q;
  logic     [      DET_SLOT_W-1:0]                              next_slot_q;
  logic                                                         next_phase_q;
  logic     [      DET_SLOT_W-1:0]                              alloc_slot_q;
  logic                                                         alloc_phase_q;
  logic     [DET_DELAY_ADDR_W-1:0]                              delay_ptr_q;
  logic     [       DET_SLOTS-1:0][       1:0][  DET_POS_W-1:0] fill_q;
  logic     [       DET_SLOTS-1:0][       1:0]                  closed_q;
  logic     [       DET_SLOTS-1:0][       1:0][DET_NBITS_W-1:0] nbits_q;
  logic     [         HISTORY-1:0][WORD_W-1:0]                  history_q;
  logic                                                         replay_q;
  logic                                                         replay_closed_q;
  swr_ctl_t                                                     replay_close_q;

  // WORD EVENTS
  logic                                                         sos;
  logic                                                         sector_live;
  logic                                                         has_samples;
  logic                                                         synced_before;
  logic                                                         sync_now;
  logic                                                         closing;
  logic     [      SWR_WCNT_W-1:0]                              raw_number;
  swr_ctl_t                                                     sector_now;

  assign sos = word_ctl_q.valid && word_ctl_q.sos;
  assign sector_live = sos || in_sector_q;
  assign has_samples = sample_word_q;
  assign synced_before = synced_q && !sos;
  assign sector_now = sos ? word_ctl_q : sector_q;
  assign sync_now = sync_valid_q && sector_live && !synced_before && (sync_seq_q == sector_now.seq);
  assign closing = word_ctl_q.valid && word_ctl_q.close && sector_live;
  assign raw_number = sos ? '0 : raw_count_q;
  assign raw_after = raw_number + SWR_WCNT_W'(has_samples);

  // CLOSE WITH THE SYNC POSITION
  // A sync position that comes with its sector's close still opens window 1 from the history in
  // the next cycle, so the close waits for that cycle and leaves behind window 1. The word then in
  // the register belongs to no window of the closed sector.
  logic [WIN_W-1:0] sync_windows;
  logic defer_close;
  logic replay_word;

  assign defer_close = sync_now && closing && (sync_windows > WIN_W'(1));
  assign replay_word = has_samples && !replay_closed_q;

  // PARAMETER LOAD
  logic [SWR_DATA_WORDS_W-1:0] data_words_now;
  logic [3:0] llr_shift_now;
  logic [3:0] start_state_now;

  logic [SWR_DATA_WORDS_W-1:0] load_data_words;
  logic [3:0] load_llr_shift;
  logic [3:0] load_start_state;

  // Tag 3 names no bank, and the case keeps the read inside the array.
  always_comb begin
    case (word_ctl_q.bank)
      2'd1: begin
        load_data_words  = cfg_banks[1].det.data_words;
        load_llr_shift   = cfg_banks[1].det.llr_shift;
        load_start_state = cfg_banks[1].itr.sync_pattern[3:0];
      end
      2'd2: begin
        load_data_words  = cfg_banks[2].det.data_words;
        load_llr_shift   = cfg_banks[2].det.llr_shift;
        load_start_state = cfg_banks[2].itr.sync_pattern[3:0];
      end
      default: begin
        load_data_words  = cfg_banks[0].det.data_words;
        load_llr_shift   = cfg_banks[0].det.llr_shift;
        load_start_state = cfg_banks[0].itr.sync_pattern[3:0];
      end
    endcase
  end

  always_comb begin
    data_words_now  = data_words_q;
    llr_shift_now   = llr_shift_q;
    start_state_now = start_state_q;
    if (word_ctl_q.valid && word_ctl_q.bank_load) begin
      data_words_now  = load_data_words;
      llr_shift_now   = load_llr_shift;
      start_state_now = load_start_state;
    end
  end

  // SAMPLE DELAY WRITE
  logic [DET_DELAY_ADDR_W-1:0] delay_ptr_after;

  always_comb begin
    delay_ptr_after = delay_ptr_q;
    if (has_samples) begin
      delay_ptr_after = (32'(delay_ptr_q) == DET_DELAY_WORDS - 1) ? '0 : delay_ptr_q + 1'b1;
    end
  end

  assign framer_delay_wr_en   = history_shift_q;
  assign framer_delay_wr_addr = delay_ptr_q;
  for (genvar lane = 0; lane < SWR_LANES; lane++) begin : gen_delay_lane
    assign framer_delay_wr_data[lane*DET_SMP_W+:DET_SMP_W] = word_smp_q[lane];
  end

  // SYNC ALIGNMENT
  // Words since the data-start word, as a small signed count, first without and then with this
  // cycle's word. The sync must come within 24 words of the data start, so the wrap of the word
  // counter never shows. Everything long is taken from the count without this cycle's word.
  logic signed [6:0] since_start_small;
  logic [SWR_LANE_W-1:0] sync_split;
  rel_t sync_rel;
  logic [DET_DELAY_ADDR_W-1:0] sync_delay_start;
  logic signed [DET_DELAY_ADDR_W+1:0] delay_back;

  always_comb begin
    since_start_small = sync_since_q + 7'(has_samples);
    sync_split = SWR_LANE_W'(3'd2 - sync_lane_q);
    sync_rel = (rel_t'(since_start_small) <<< 3) - rel_t'(sync_lane_q);

    // The word holding data bit 0 sits sync_since words behind the write pointer
    delay_back = $signed({2'b00, delay_ptr_q}) - (DET_DELAY_ADDR_W + 2)'(sync_since_q);
    sync_delay_start = DET_DELAY_ADDR_W'((delay_back < 0) ? delay_back + DELAY_SPAN :
        (delay_back >= DELAY_SPAN) ? delay_back - DELAY_SPAN : delay_back);
    sync_windows = WIN_W'((32'(data_words_q) + 15) >> 4);
  end

  // HISTORY VIEW
  // The history holds the sector's last 32 words, oldest first, and this cycle's word follows as
  // entry 32. Funnel row r pairs the words that hold window 0 positions 8r - 2 to 8r + 5, entries
  // r + s and r + s + 1 with s = 27 - (words since the data start before this word) + (lane > 2).
  // Rows from 16 on are window 1's rows 0 on. The view serves only the sync cycle and the replay
  // cycle after it, which never coincide.
  logic [SWR_WCNT_W-1:0] known_words;
  logic [HISTORY:0][WORD_W-1:0] view_oldest_first;
  logic [HISTORY:0] known_oldest_first;
  logic [VIEW_ROWS:0][WORD_W-1:0] view_shifted;
  logic [VIEW_ROWS:0] known_shifted;
  logic [VIEW_ROWS-1:0][SWR_LANES-1:0][DET_SMP_W-1:0] view_row;
  logic [VIEW_ROWS-1:0][SWR_LANES-1:0] view_mask;

  function automatic logic [SHIFT_W-1:0] view_shift_of(input logic signed [6:0] since,
                                                       input logic late_lane);
    logic signed [SHIFT_W+1:0] wide;
    wide = (SHIFT_W + 2)'(27) - (SHIFT_W + 2)'(since) + (SHIFT_W + 2)'(late_lane);
    if (wide < 0) begin
      return '0;
    end else if (wide > (SHIFT_W + 2)'(2 * HISTORY - 1)) begin
      return SHIFT_W'(2 * HISTORY - 1);
    end
    return SHIFT_W'(wide);
  endfunction

  // The same shift from the word count and the arriving position. The clamp of
  // the words since the data start to -32 and 31 and the clamp of the shift
  // at 0 are made as one clamp of the shift, which saves an add after the
  // subtract on the path from the port.
  function automatic logic [SHIFT_W-1:0] arriving_view_shift(input logic [SWR_WCNT_W-1:0] words,
                                                             input logic [SWR_WCNT_W-1:0] sync_word,
                                                             input logic late_lane);
    logic signed [SWR_WCNT_W:0] wide;
    logic [SHIFT_W-1:0] most;
    wide = (SWR_WCNT_W + 1)'(27) + (SWR_WCNT_W + 1)'(late_lane) -
        (SWR_WCNT_W + 1)'($signed(SWR_WCNT_W'(words - sync_word)));
    most = SHIFT_W'(59) + SHIFT_W'(late_lane);
    if (wide < 0) begin
      return '0;
    end else if (wide > (SWR_WCNT_W + 1)'(most)) begin
      return most;
    end
    return SHIFT_W'(wide);
  endfunction

  // View shift and lane split
  // Both are registered from the values that the sync and replay cycles will
  // hold: the replay cycle follows sync_now, and a sync cycle takes the
  // position that arrives now. The funnel then starts from registers.
  logic [SHIFT_W-1:0] view_shift_q;
  logic [SWR_LANE_W-1:0] view_split_q;
  logic [SWR_LANES-1:0] view_low_lanes_q;
  logic [SHIFT_W-1:0] view_shift_d;
  logic [SWR_LANE_W-1:0] view_split_d;

  always_comb begin
    if (sync_now) begin
      view_shift_d = view_shift_of(since_start_small, sync_lane_q > 3'd2);
      view_split_d = sync_split;
    end else begin
      view_shift_d = arriving_view_shift(raw_after, itr_det_sync.word, itr_det_sync.lane > 3'd2);
      view_split_d = SWR_LANE_W'(3'd2 - itr_det_sync.lane);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      view_shift_q     <= SHIFT_W'(27);
      view_split_q     <= SWR_LANE_W'(2);
      view_low_lanes_q <= SWR_LANES'(3);
    end else begin
      view_shift_q     <= view_shift_d;
      view_split_q     <= view_split_d;
      view_low_lanes_q <= SWR_LANES'((9'd1 << view_split_d) - 1'b1);
    end
  end

  // The funnel selects whole entries. Entries past the newest read as zero,
  // and the padding keeps every index inside the array.
  localparam int unsigned PADDED = VIEW_ROWS + (1 << SHIFT_W);

  logic [PADDED-1:0][WORD_W-1:0] view_padded;
  logic [PADDED-1:0] known_padded;

  always_comb begin
    for (int index = 0; index < HISTORY; index++) begin
      view_oldest_first[index]  = history_q[HISTORY-1-index];
      known_oldest_first[index] = 32'(known_words) > HISTORY - 1 - index;
    end
    view_oldest_first[HISTORY] = word_smp_q;
    known_oldest_first[HISTORY] = replay_word;
    view_padded = (PADDED * WORD_W)'(view_oldest_first);
    known_padded = PADDED'(known_oldest_first);
    for (int row = 0; row <= VIEW_ROWS; row++) begin
      view_shifted[row]  = view_padded[row+32'(view_shift_q)];
      known_shifted[row] = known_padded[row+32'(view_shift_q)];
    end
  end

  assign known_words = replay_closed_q ? raw_count_q : raw_number;

  for (genvar row = 0; row < VIEW_ROWS; row++) begin : gen_view_row
    logic [SWR_LANES-1:0][DET_SMP_W-1:0] older_word;
    logic [SWR_LANES-1:0][DET_SMP_W-1:0] newer_word;

    assign older_word = view_shifted[row];
    assign newer_word = view_shifted[row+1];

    for (genvar lane = 0; lane < SWR_LANES; lane++) begin : gen_view_lane
      logic [SWR_LANE_W-1:0] source;
      assign source = SWR_LANE_W'(lane) - view_split_q;
      assign view_row[row][lane] = view_low_lanes_q[lane] ? older_word[source] : newer_word[source];
      assign view_mask[row][lane] = view_low_lanes_q[lane] ? known_shifted[row] :
          known_shifted[row+1];
    end
  end

  // LIVE WORD
  logic [SWR_LANES-1:0] live_low_lanes;
  logic [SWR_LANES-1:0][DET_SMP_W-1:0] rotated;

  assign live_low_lanes = SWR_LANES'((9'd1 << split_q) - 1'b1);

  for (genvar lane = 0; lane < SWR_LANES; lane++) begin : gen_rotate
    logic [SWR_LANE_W-1:0] source;
    assign source = SWR_LANE_W'(lane) - split_q;
    assign rotated[lane] = word_smp_q[source];
  end

  // A window's rows move by the word's eight samples. live_rel counts the data
  // bits that have arrived, relative to the current window's first data bit.
  // Its value with the word's bits added and the window's row are kept in
  // registers beside rel_q, and the limits are compared before the word picks
  // a value, so the word's valid bit only selects.
  rel_t live_rel;
  rel_t cur_row;
  rel_t next_row;
  logic past_next;
  logic past_end;
  logic synced_open;
  logic live;
  logic next_live;
  logic next_opens;
  logic replay_open;

  assign synced_open = synced_before && cur_open_q;
  assign live = synced_q && cur_open_q && in_sector_q && word_live_q;
  assign live_rel = replay_word ? rel_word_q : rel_q;
  assign cur_row = cur_row_q;
  assign next_row = cur_row - rel_t'(16);
  assign past_next = replay_word ? (rel_q > rel_t'(NEXT_OFFSET - 8)) :
      (rel_q > rel_t'(NEXT_OFFSET));
  assign past_end = replay_word ? (rel_q >= rel_t'(WINDOW_END - 8)) : (rel_q >= rel_t'(WINDOW_END));
  assign next_opens = ((synced_open && (has_samples || replay_q)) || replay_closed_q) &&
      !next_open_q && (windows_left_q != '0) && past_next;
  assign replay_open = next_opens && replay_q;
  assign next_live = next_open_q || ((windows_left_q != '0) && !replay_q &&
                                     (rel_q > rel_t'(NEXT_OFFSET - 8)));

  // Slot and phase of the next window, whether it opened before or opens now
  logic [DET_SLOT_W-1:0] next_slot_now;
  logic next_phase_now;

  assign next_slot_now  = next_open_q ? next_slot_q : alloc_slot_q;
  assign next_phase_now = next_open_q ? next_phase_q : alloc_phase_q;

  // Window masks over the slot positions
  logic [DET_POS-1:0] cur_mask;
  logic [DET_POS-1:0] next_mask;
  logic [DET_POS-1:0] first_view_mask;
  logic [DET_POS-1:0] second_view_mask;

  for (genvar position = 0; position < DET_POS; position++) begin : gen_live_mask
    localparam int signed ROW = position / SWR_LANES;
    localparam int unsigned LANE = position % SWR_LANES;
    logic low_lane;
    assign low_lane = live_low_lanes[LANE];
    assign cur_mask[position] = live && (low_lane ? (cur_row + 1 == rel_t'(ROW)) :
        (cur_row == rel_t'(ROW)));
    assign next_mask[position] = live && next_live &&
        (low_lane ? (next_row + 1 == rel_t'(ROW)) : (next_row == rel_t'(ROW)));
    assign first_view_mask[position] = view_mask[ROW][LANE];
    if (ROW + 16 < VIEW_ROWS) begin : gen_second
      assign second_view_mask[position] = replay_open && view_mask[ROW+16][LANE];
    end else begin : gen_no_second
      assign second_view_mask[position] = 1'b0;
    end
  end

  // SLOT WRITE BUS
  // On the replay cycle, window 1's rows from the history and window 0's live
  // row sit at different positions, so one bus carries both.
  for (genvar position = 0; position < DET_POS; position++) begin : gen_slot_data
    localparam int unsigned ROW = position / SWR_LANES;
    localparam int unsigned LANE = position % SWR_LANES;
    if (ROW + 16 < VIEW_ROWS) begin : gen_both
      assign framer_slot_data[position] = (!synced_before && !replay_closed_q) ?
          view_row[ROW][LANE] : second_view_mask[position] ? view_row[ROW+16][LANE] : rotated[LANE];
    end else begin : gen_first
      assign framer_slot_data[position] = !synced_before ? view_row[ROW][LANE] : rotated[LANE];
    end
  end

  always_comb begin
    for (int slot = 0; slot < DET_SLOTS; slot++) begin
      framer_slot_mask[slot] = '0;
      if (sync_now && (sync_windows != '0) && (alloc_slot_q == DET_SLOT_W'(slot))) begin
        framer_slot_mask[slot] = first_view_mask;
      end
      if (cur_slot_q == DET_SLOT_W'(slot)) begin
        framer_slot_mask[slot] = framer_slot_mask[slot] | cur_mask;
      end
      if (next_slot_now == DET_SLOT_W'(slot)) begin
        framer_slot_mask[slot] = framer_slot_mask[slot] | next_mask | second_view_mask;
      end
    end
  end

  // WINDOW PROGRESS
  // Formed a cycle ahead for both values of live_rel and held in registers,
  // which the word then picks. Formed in the cycle, the two were merged by
  // synthesis into one behind the word's select.
  typedef struct packed {
    logic [DET_POS_W-1:0]   cur_fill;
    logic [DET_POS_W-1:0]   next_fill;
    logic [DET_NBITS_W-1:0] cur_bits;
    logic [DET_NBITS_W-1:0] next_bits;
  } progress_t;

  function automatic progress_t window_progress(input rel_t rel, input left_t data_left);
    left_t data;
    progress_t progress;
    data = (left_t'(rel) < data_left) ? left_t'(rel) : data_left;
    progress.cur_fill = clamp_fill(left_t'(rel) + left_t'(WARM_OFFSET));
    progress.next_fill = clamp_fill(left_t'(rel) - left_t'(NEXT_OFFSET));
    progress.cur_bits = clamp_bits(data);
    progress.next_bits = clamp_bits(data - left_t'(SWR_WIN_BITS));
    return progress;
  endfunction

  progress_t idle_progress_q;
  progress_t word_progress_q;
  progress_t live_progress;
  logic [DET_POS_W-1:0] cur_fill;
  logic [DET_POS_W-1:0] next_fill;
  logic [DET_NBITS_W-1:0] cur_bits;
  logic [DET_NBITS_W-1:0] next_bits;
  logic [DET_POS_W-1:0] sync_fill;
  logic [DET_NBITS_W-1:0] sync_bits;
  logic advance;

  assign live_progress = replay_word ? word_progress_q : idle_progress_q;

  always_comb begin
    cur_fill = live_progress.cur_fill;
    next_fill = live_progress.next_fill;
    cur_bits = live_progress.cur_bits;
    next_bits = live_progress.next_bits;
    sync_fill = clamp_fill(left_t'(sync_rel) + left_t'(WARM_OFFSET));
    sync_bits = clamp_bits((left_t'(sync_rel) < left_t'({data_words_q, 3'b000})) ?
                           left_t'(sync_rel) : left_t'({data_words_q, 3'b000}));
    advance = synced_open && past_end;
  end

  // ITEMS
  det_win_t open_win;
  swr_ctl_t item_sector;

  assign item_sector = replay_closed_q ? sector_q : sector_now;

  always_comb begin
    open_win               = '0;
    open_win.bank          = item_sector.bank;
    open_win.llr_shift     = llr_shift_q;
    open_win.first         = sync_now;
    open_win.start_state   = start_state_q;
    open_win.phase         = alloc_phase_q;

    framer_item            = '0;
    framer_item.has_window = (sync_now && (sync_windows != '0)) || next_opens;
    framer_item.slot       = alloc_slot_q;
    framer_item.win        = open_win;
    framer_item.sector     = item_sector;
    framer_item.delay_addr = sync_now ? sync_delay_start : delay_start_q;
    framer_item.lane       = sync_now ? sync_lane_q : lane_q;
    framer_item.has_close  = (closing && !defer_close) || replay_closed_q;
    framer_item.close      = replay_closed_q ? replay_close_q : word_ctl_q;
  end

  assign framer_item_valid = framer_item.has_window || framer_item.has_close;

  // NEXT WINDOW STATE
  logic cur_open_d;
  logic [DET_SLOT_W-1:0] cur_slot_d;
  logic cur_phase_d;
  logic next_open_d;

  always_comb begin
    cur_open_d  = cur_open_q;
    cur_slot_d  = cur_slot_q;
    cur_phase_d = cur_phase_q;
    next_open_d = next_open_q || next_opens;
    if (sos) begin
      cur_open_d  = 1'b0;
      next_open_d = 1'b0;
    end
    if (sync_now) begin
      cur_open_d  = sync_windows != '0;
      cur_slot_d  = alloc_slot_q;
      cur_phase_d = alloc_phase_q;
      next_open_d = 1'b0;
    end else if (advance) begin
      cur_open_d  = windows_left_q != '0;
      cur_slot_d  = next_slot_now;
      cur_phase_d = next_phase_now;
      next_open_d = 1'b0;
    end
    if (closing || replay_closed_q) begin
      cur_open_d  = 1'b0;
      next_open_d = 1'b0;
    end
  end

  // SECTOR REGISTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_sector_q    <= 1'b0;
      synced_q       <= 1'b0;
      raw_count_q    <= '0;
      sector_q       <= '0;
      data_words_q   <= '0;
      llr_shift_q    <= '0;
      start_state_q  <= '0;
      lane_q         <= '0;
      split_q        <= '0;
      delay_start_q  <= '0;
      windows_left_q <= '0;
      cur_open_q     <= 1'b0;
      cur_slot_q     <= '0;
      cur_phase_q    <= 1'b0;
      next_open_q    <= 1'b0;
      next_slot_q    <= '0;
      next_phase_q   <= 1'b0;
      alloc_slot_q   <= '0;
      alloc_phase_q  <= 1'b0;
      delay_ptr_q    <= '0;
      replay_q       <= 1'b0;
    end else begin
      replay_q      <= sync_now;
      data_words_q  <= data_words_now;
      llr_shift_q   <= llr_shift_now;
      start_state_q <= start_state_now;
      delay_ptr_q   <= delay_ptr_after;
      cur_open_q    <= cur_open_d;
      cur_slot_q    <= cur_slot_d;
      cur_phase_q   <= cur_phase_d;
      next_open_q   <= next_open_d;

      if (sos) begin
        in_sector_q <= 1'b1;
        sector_q    <= word_ctl_q;
      end
      if (closing) begin
        in_sector_q <= 1'b0;
      end

      if (sector_live) begin
        raw_count_q <= raw_after;
        synced_q    <= synced_before || sync_now;
      end

      if (sync_now) begin
        lane_q         <= sync_lane_q;
        split_q        <= sync_split;
        delay_start_q  <= sync_delay_start;
        windows_left_q <= (sync_windows != '0) ? sync_windows - 1'b1 : '0;
      end else if (synced_open) begin
        if (advance) begin
          windows_left_q <= (windows_left_q != '0) ? windows_left_q - 1'b1 : '0;
        end
      end

      if (framer_item.has_window) begin
        alloc_slot_q <= (32'(alloc_slot_q) == DET_SLOTS - 1) ? '0 : alloc_slot_q + 1'b1;
        if (32'(alloc_slot_q) == DET_SLOTS - 1) begin
          alloc_phase_q <= !alloc_phase_q;
        end
      end
      if (next_opens) begin
        next_slot_q  <= alloc_slot_q;
        next_phase_q <= alloc_phase_q;
      end
    end
  end

  // WINDOW POSITION
  left_t data_left_d;

  always_comb begin
    rel_d = rel_q;
    data_left_d = data_left_q;
    if (sync_now) begin
      rel_d = sync_rel;
      data_left_d = left_t'({data_words_q, 3'b000});
    end else if (synced_open) begin
      rel_d = advance ? live_rel - rel_t'(SWR_WIN_BITS) : live_rel;
      if (advance) begin
        data_left_d = data_left_q - left_t'(SWR_WIN_BITS);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_q           <= '0;
      rel_word_q      <= rel_t'(8);
      cur_row_q       <= rel_t'(WARM_OFFSET) >>> 3;
      data_left_q     <= '0;
      idle_progress_q <= window_progress('0, '0);
      word_progress_q <= window_progress(rel_t'(8), '0);
    end else begin
      rel_q           <= rel_d;
      rel_word_q      <= rel_d + rel_t'(8);
      cur_row_q       <= (rel_d + rel_t'(WARM_OFFSET)) >>> 3;
      data_left_q     <= data_left_d;
      idle_progress_q <= window_progress(rel_d, data_left_d);
      word_progress_q <= window_progress(rel_d + rel_t'(8), data_left_d);
    end
  end

  // DEFERRED CLOSE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_closed_q <= 1'b0;
      replay_close_q  <= '0;
    end else begin
      replay_closed_q <= defer_close;
      if (defer_close) begin
        replay_close_q <= word_ctl_q;
      end
    end
  end

  // A word holds samples of a sector when it is valid, not empty, and either
  // starts a sector or comes while one is open. This is formed a cycle ahead
  // from the incoming word, so has_samples comes from a register. The history
  // shift and the delay write take a second copy, to keep their load of some
  // 2,300 enables off the window logic.
  logic in_sector_d;
  logic sample_word_d;

  assign in_sector_d = closing ? 1'b0 : sos ? 1'b1 : in_sector_q;
  assign sample_word_d = eq_det_word.ctl.valid && !eq_det_word.ctl.empty &&
      (eq_det_word.ctl.sos || in_sector_d);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_live_q     <= 1'b0;
      sample_word_q   <= 1'b0;
      history_shift_q <= 1'b0;
    end else begin
      word_live_q     <= eq_det_word.ctl.valid && !eq_det_word.ctl.empty && !eq_det_word.ctl.sos;
      sample_word_q   <= sample_word_d;
      history_shift_q <= sample_word_d;
    end
  end

  always_ff @(posedge clk) begin
    if (history_shift_q) begin
      history_q <= {history_q[HISTORY-2:0], word_smp_q};
    end
  end

  // SLOT PROGRESS REGISTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q   <= '0;
      closed_q <= '0;
      nbits_q  <= '0;
    end else begin
      for (int slot = 0; slot < DET_SLOTS; slot++) begin
        for (int phase = 0; phase < 2; phase++) begin
          if (sync_now && (sync_windows != '0) && (alloc_slot_q == DET_SLOT_W'(slot)) &&
              (alloc_phase_q == 1'(phase))) begin
            fill_q[slot][phase]   <= sync_fill;
            nbits_q[slot][phase]  <= sync_bits;
            closed_q[slot][phase] <= closing;
          end
          if (live && (cur_slot_q == DET_SLOT_W'(slot)) && (cur_phase_q == 1'(phase))) begin
            fill_q[slot][phase]  <= cur_fill;
            nbits_q[slot][phase] <= cur_bits;
            if (closing) begin
              closed_q[slot][phase] <= 1'b1;
            end
          end
          if ((next_opens || (live && next_open_q)) && (next_slot_now == DET_SLOT_W'(slot)) &&
              (next_phase_now == 1'(phase))) begin
            fill_q[slot][phase]   <= next_fill;
            nbits_q[slot][phase]  <= next_bits;
            closed_q[slot][phase] <= closing || replay_closed_q;
          end
          if (closing && !live && !sync_now) begin
            if (cur_open_q && (cur_slot_q == DET_SLOT_W'(slot)) && (cur_phase_q == 1'(phase))) begin
              closed_q[slot][phase] <= 1'b1;
            end
            if (next_open_q && (next_slot_q == DET_SLOT_W'(slot)) &&
                (next_phase_q == 1'(phase))) begin
              closed_q[slot][phase] <= 1'b1;
            end
          end
        end
      end
    end
  end

  assign framer_fill   = fill_q;
  assign framer_closed = closed_q;
  assign framer_nbits  = nbits_q;

endmodule
