// Returned-word tracking and sync-mark search on the tentative decisions.
module swr_itr_sync
  import swr_pkg::*;
  import swr_itr_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    // returned word, whose errors only the loop reads
    /* verilator lint_off UNUSEDSIGNAL */
    input  swr_fb_word_t                  eq_loop_fb,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                          seq_sync_open,
    input  logic          [SWR_SEQ_W-1:0] seq_sync_seq,
    input  swr_itr_bit_t                  nco_preamble_end,
    input  logic          [         31:0] par_pattern,
    input  logic          [          5:0] par_len,
    input  logic          [          3:0] par_max_err,
    input  logic          [         15:0] par_window,
    input  logic          [SWR_TGT_TAPS-1:0][SWR_TGT_W-1:0] par_tgt,  // g2 upper, g1 lower
    // returned word taken by the loop, and the same word captured a cycle later
    output logic                          sync_fb_take,
    output logic                          sync_fb_use,
    output swr_itr_bit_t                  sync_fb_bit,
    // search result, registered
    output swr_sync_pos_t                 itr_det_sync,
    output logic                          itr_fmt_sync_found,
    output logic                          sync_found,
    output swr_itr_bit_t                  sync_data_start,
    output logic                          sync_none,
    output logic          [SWR_SEQ_W-1:0] sync_seq
);

  localparam int unsigned HistW = 32 + SWR_LANES - 1;
  localparam int unsigned CountW = 6;

  // CAPTURE AND WORD COUNT
  logic fb_sector_q;  // the returned sos of the open sector has passed
  swr_itr_bit_t fb_next_bit_q;
  logic cap_use_q;
  logic cap_search_q;
  swr_itr_bit_t cap_bit_q;
  logic [SWR_SEQ_W-1:0] cap_seq_q;
  logic [SWR_LANES-1:0][3:0] cap_slice_q;  // the sample against each pair of earlier bits
  logic [SWR_LANES-1:0] cap_erase_q;
  logic searched_q;  // a sync decision was made, or the window ended

  logic fb_ours;
  logic fb_data;

  // SLICES ON THE MARK'S OWN BITS
  // Entry {a, b} of a sample is its decision when the two bits sent before it were
  // a and b, so a candidate reads each sample with the mark's bits as feedback and
  // an earlier slicer error cannot carry into the next bit.
  logic signed [SWR_TGT_W+2:0] slice_thresh[4];
  logic [SWR_LANES-1:0][3:0] slice_c;

  always_comb begin
    for (int sel = 0; sel < 4; sel++) begin
      slice_thresh[sel] = (sel[1] ? (SWR_TGT_W + 3)'($signed(par_tgt[0])) :
                           -(SWR_TGT_W + 3)'($signed(par_tgt[0]))) +
          (sel[0] ? (SWR_TGT_W + 3)'($signed(par_tgt[1])) : -(SWR_TGT_W + 3)'($signed(par_tgt[1])));
    end
    for (int l = 0; l < SWR_LANES; l++) begin
      for (int sel = 0; sel < 4; sel++) begin
        slice_c[l][sel] = ((SWR_TGT_W + 3)'($signed(eq_loop_fb.y[l])) <<< 4) >= slice_thresh[sel];
      end
    end
  end

  assign fb_ours = eq_loop_fb.ctl.valid && seq_sync_open && (eq_loop_fb.ctl.seq == seq_sync_seq);
  assign fb_data = fb_ours && fb_sector_q && !eq_loop_fb.ctl.sos && !eq_loop_fb.ctl.empty;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fb_sector_q   <= 1'b0;
      fb_next_bit_q <= '0;
      cap_use_q     <= 1'b0;
      cap_search_q  <= 1'b0;
      cap_bit_q     <= '0;
      cap_seq_q     <= '0;
      cap_slice_q   <= '0;
      cap_erase_q   <= '0;
    end else begin
      if (!seq_sync_open) begin
        fb_sector_q <= 1'b0;
      end else if (fb_ours && eq_loop_fb.ctl.sos) begin
        fb_sector_q   <= 1'b1;
        fb_next_bit_q <= '0;
      end else if (fb_data) begin
        fb_next_bit_q <= fb_next_bit_q + swr_itr_bit_t'(SWR_LANES);
      end
      cap_use_q    <= sync_fb_take;
      cap_search_q <= fb_data;
      if (fb_data) begin
        cap_bit_q   <= fb_next_bit_q;
        cap_seq_q   <= seq_sync_seq;
        cap_slice_q <= slice_c;
        cap_erase_q <= eq_loop_fb.ctl.erase;
      end
    end
  end

  assign sync_fb_take = fb_data && (eq_loop_fb.ctl.erase == '0);
  assign sync_fb_use  = cap_use_q;
  assign sync_fb_bit  = cap_bit_q;

  // SLICE HISTORY, NEWEST IN BIT 0
  // An erased sample is kept as a mismatch whatever its value.
  logic [3:0][HistW-1:0] hist_q;
  logic [3:0][HistW-1:0] hist_c;
  logic [HistW-1:0] erase_hist_q;
  logic [HistW-1:0] erase_hist_c;

  always_comb begin
    erase_hist_c = erase_hist_q << SWR_LANES;
    for (int sel = 0; sel < 4; sel++) begin
      hist_c[sel] = hist_q[sel] << SWR_LANES;
      for (int l = 0; l < SWR_LANES; l++) begin
        hist_c[sel][SWR_LANES-1-l] = cap_slice_q[l][sel];
      end
    end
    for (int l = 0; l < SWR_LANES; l++) begin
      erase_hist_c[SWR_LANES-1-l] = cap_erase_q[l];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_q       <= '0;
      erase_hist_q <= '0;
    end else if (cap_search_q) begin
      hist_q       <= hist_c;
      erase_hist_q <= erase_hist_c;
    end
  end

  // MISMATCH COUNTS
  // Pattern bit b reads the slice that its two earlier pattern bits select, and the
  // bits before the first pattern bit are the preamble's last two, both 0.
  logic [31:0] len_mask;
  logic [31:0][1:0] pick;

  always_comb begin
    len_mask = '0;
    for (int b = 0; b < 32; b++) begin
      len_mask[b] = b < 32'(par_len);
    end
    for (int b = 0; b < 32; b++) begin
      pick[b][1] = (b + 1 < 32) ? (par_pattern[(b+1)%32] && (b + 1 < 32'(par_len))) : 1'b0;
      pick[b][0] = (b + 2 < 32) ? (par_pattern[(b+2)%32] && (b + 2 < 32'(par_len))) : 1'b0;
    end
  end

  logic         [SWR_LANES-1:0][CountW-1:0] miss_q;
  logic         [SWR_LANES-1:0]             eligible_q;
  logic                                     ends_q;
  logic                                     stage_q;
  swr_itr_bit_t                             stage_bit_q;
  logic         [SWR_SEQ_W-1:0]             stage_seq_q;
  logic         [          3:0]             stage_max_err_q;

  swr_itr_bit_t                             first_end;
  swr_itr_bit_t                             last_end;

  assign first_end = nco_preamble_end + swr_itr_bit_t'(par_len) - swr_itr_bit_t'(1);
  assign last_end  = nco_preamble_end + swr_itr_bit_t'(par_window) - swr_itr_bit_t'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      miss_q          <= '0;
      eligible_q      <= '0;
      ends_q          <= 1'b0;
      stage_q         <= 1'b0;
      stage_bit_q     <= '0;
      stage_seq_q     <= '0;
      stage_max_err_q <= '0;
    end else begin
      stage_q <= cap_search_q && !searched_q;
      stage_bit_q <= cap_bit_q;
      stage_seq_q <= cap_seq_q;
      stage_max_err_q <= par_max_err;
      ends_q <= (last_end >= cap_bit_q) && (last_end < cap_bit_q + swr_itr_bit_t'(SWR_LANES));
      for (int l = 0; l < SWR_LANES; l++) begin
        logic [3:0][31:0] window;
        logic [31:0] erased;
        swr_itr_bit_t k;
        logic [CountW-1:0] miss;
        for (int sel = 0; sel < 4; sel++) begin
          window[sel] = 32'(hist_c[sel] >> (SWR_LANES - 1 - l));
        end
        erased = 32'(erase_hist_c >> (SWR_LANES - 1 - l));
        miss   = '0;
        for (int b = 0; b < 32; b++) begin
          miss = miss + CountW'(len_mask[b] && ((window[pick[b]][b] != par_pattern[b]) || erased[b]));
        end
        k = cap_bit_q + swr_itr_bit_t'(l);
        miss_q[l]     <= miss;
        eligible_q[l] <= (k >= first_end) && (k <= last_end);
      end
    end
  end

  // MATCH AND FIRST LANE
  logic [SWR_LANES-1:0] match_c;
  logic                 any_c;
  logic [          2:0] first_c;

  always_comb begin
    any_c   = 1'b0;
    first_c = '0;
    for (int l = 0; l < SWR_LANES; l++) begin
      match_c[l] = eligible_q[l] && (miss_q[l] <= CountW'(stage_max_err_q));
    end
    for (int l = SWR_LANES - 1; l >= 0; l--) begin
      if (match_c[l]) begin
        any_c   = 1'b1;
        first_c = 3'(l);
      end
    end
  end

  swr_itr_bit_t data_start_c;
  assign data_start_c = stage_bit_q + swr_itr_bit_t'(first_c) + swr_itr_bit_t'(1);

  // A word that counted keeps its decision even when the sector has closed at the
  // input since. The decision carries the word's own sequence number and search
  // limit, because the next sector can start and load its bank before it is made,
  // and its state is cleared once the open sector is another one.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      searched_q         <= 1'b0;
      itr_det_sync       <= '0;
      itr_fmt_sync_found <= 1'b0;
      sync_found         <= 1'b0;
      sync_data_start    <= '0;
      sync_none          <= 1'b0;
      sync_seq           <= '0;
    end else begin
      itr_det_sync.valid <= 1'b0;
      itr_fmt_sync_found <= 1'b0;
      sync_none          <= 1'b0;
      if (stage_q && !searched_q && any_c) begin
        searched_q         <= 1'b1;
        sync_found         <= 1'b1;
        sync_data_start    <= data_start_c;
        sync_seq           <= stage_seq_q;
        itr_det_sync.valid <= 1'b1;
        itr_det_sync.seq   <= stage_seq_q;
        itr_det_sync.word  <= SWR_WCNT_W'(data_start_c >> 3);
        itr_det_sync.lane  <= data_start_c[2:0];
        itr_fmt_sync_found <= 1'b1;
      end else if (stage_q && !searched_q && ends_q) begin
        searched_q <= 1'b1;
        sync_none  <= 1'b1;
        sync_seq   <= stage_seq_q;
      end else if (!seq_sync_open || !fb_sector_q || (sync_seq != seq_sync_seq)) begin
        searched_q <= 1'b0;
        sync_found <= 1'b0;
      end
    end
  end

endmodule
