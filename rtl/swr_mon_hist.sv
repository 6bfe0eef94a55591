// Per-word reliability bin counts and the monitor's bank parameters on the decision stream.
module swr_mon_hist
  import swr_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    // Only the monitor block of each bank is read.
    // verilator lint_off UNUSEDSIGNAL
    input  swr_banks_t                            cfg_banks,
    // Decisions, LLRs and samples are not needed.
    input  swr_dec_word_t                         det_dec_word,
    // verilator lint_on UNUSEDSIGNAL
    input  swr_det_rel_t                          det_mon_rel,
    // counts of one word, one cycle later
    output logic                                  hist_word_valid_h1,
    output logic                                  hist_word_sos_h1,
    output logic                                  hist_word_close_h1,
    output logic          [   SWR_SEQ_W-1:0]      hist_word_seq_h1,
    output logic          [  SWR_BANK_W-1:0]      hist_word_bank_h1,
    output logic          [SWR_MON_BINS-1:0][3:0] hist_word_bins_h1,
    output logic          [   SWR_LANES-1:0]      hist_word_low_h1,
    output logic          [             3:0]      hist_word_bits_h1,
    output logic          [   SWR_REL_W-1:0]      hist_thresh_h1,
    output logic          [            11:0]      hist_signal_db_h1
);

  // BIN OF A RELIABILITY
  function automatic logic [SWR_MON_BINS-1:0] bin_of(input logic [SWR_REL_W-1:0] rel);
    logic [SWR_MON_BINS-1:0] bin;
    bin = '0;
    if (rel == 5'd31) begin
      bin[7] = 1'b1;
    end else if (rel >= 5'd16) begin
      bin[6] = 1'b1;
    end else if (rel >= 5'd12) begin
      bin[5] = 1'b1;
    end else if (rel >= 5'd8) begin
      bin[4] = 1'b1;
    end else if (rel >= 5'd4) begin
      bin[3] = 1'b1;
    end else if (rel >= 5'd2) begin
      bin[2] = 1'b1;
    end else if (rel == 5'd1) begin
      bin[1] = 1'b1;
    end else begin
      bin[0] = 1'b1;
    end
    return bin;
  endfunction

  // PARAMETERS
  // The load word itself already uses the new values.
  // verilator lint_off UNUSEDSIGNAL
  swr_ctl_t                     dec_ctl;
  swr_mon_par_t                 load_par;
  // verilator lint_on UNUSEDSIGNAL
  logic                         dec_load;
  logic         [SWR_REL_W-1:0] thresh_q;
  logic         [         11:0] signal_db_q;
  logic         [SWR_REL_W-1:0] thresh;
  logic         [         11:0] signal_db;

  assign dec_ctl  = det_dec_word.ctl;
  assign dec_load = dec_ctl.valid && dec_ctl.bank_load && (dec_ctl.bank < SWR_BANK_W'(SWR_BANKS));

  always_comb begin
    load_par = cfg_banks[0].mon;
    for (int b = 1; b < SWR_BANKS; b++) begin
      if (dec_ctl.bank == SWR_BANK_W'(b)) begin
        load_par = cfg_banks[b].mon;
      end
    end
  end

  assign thresh    = dec_load ? load_par.margin_thresh : thresh_q;
  assign signal_db = dec_load ? load_par.signal_db : signal_db_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      thresh_q    <= '0;
      signal_db_q <= '0;
    end else if (dec_load) begin
      thresh_q    <= load_par.margin_thresh;
      signal_db_q <= load_par.signal_db;
    end
  end

  // LANE COUNTS
  logic [   SWR_LANES-1:0]                lane_counted;
  logic [   SWR_LANES-1:0]                lane_low;
  logic [SWR_MON_BINS-1:0][SWR_LANES-1:0] lane_bin;

  always_comb begin
    for (int lane = 0; lane < SWR_LANES; lane++) begin
      logic [SWR_MON_BINS-1:0] bin;
      lane_counted[lane] = dec_ctl.valid && det_mon_rel.bits[lane] && !dec_ctl.erase[lane];
      lane_low[lane]     = lane_counted[lane] && (det_mon_rel.rel[lane] < thresh);
      bin                = bin_of(det_mon_rel.rel[lane]);
      for (int b = 0; b < SWR_MON_BINS; b++) begin
        lane_bin[b][lane] = lane_counted[lane] && bin[b];
      end
    end
  end

  // STAGE 1 REGISTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_word_valid_h1 <= 1'b0;
      hist_word_sos_h1   <= 1'b0;
      hist_word_close_h1 <= 1'b0;
      hist_word_seq_h1   <= '0;
      hist_word_bank_h1  <= '0;
      hist_word_bins_h1  <= '0;
      hist_word_low_h1   <= '0;
      hist_word_bits_h1  <= '0;
      hist_thresh_h1     <= '0;
      hist_signal_db_h1  <= '0;
    end else begin
      hist_word_valid_h1 <= dec_ctl.valid;
      if (dec_ctl.valid) begin
        hist_word_sos_h1   <= dec_ctl.sos;
        hist_word_close_h1 <= dec_ctl.close;
        hist_word_seq_h1   <= dec_ctl.seq;
        hist_word_bank_h1  <= dec_ctl.bank;
        for (int b = 0; b < SWR_MON_BINS; b++) begin
          hist_word_bins_h1[b] <= 4'($countones(lane_bin[b]));
        end
        hist_word_low_h1  <= lane_low;
        hist_word_bits_h1 <= 4'($countones(lane_counted));
        hist_thresh_h1    <= thresh;
        hist_signal_db_h1 <= signal_db;
      end
    end
  end

endmodule
