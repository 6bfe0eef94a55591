// Timing-recovery sector sequencer: input words, zero-phase starts, flushes and parameters.
module swr_itr_seq
  import swr_pkg::*;
  import swr_itr_pkg::*;
(
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    input  swr_x_word_t                                           fe_itr_word,
    input  swr_banks_t                                            cfg_banks,
    input  logic                                                  nco_overrun,
    input  logic                                                  pack_close,
    input  logic            [       SWR_SEQ_W-1:0]                pack_close_seq,
    input  logic                                                  sync_found,
    input  logic                                                  sync_none,
    input  logic            [       SWR_SEQ_W-1:0]                sync_seq,
    // history and zero-phase start, at the end of this cycle
    output logic                                                  seq_nco_push,
    output logic                                                  seq_nco_clear,
    output logic                                                  seq_nco_zero,
    output logic            [       SWR_LANES-1:0][  SWR_X_W-1:0] seq_nco_samples,
    output logic            [       SWR_LANES-1:0]                seq_nco_erase,
    output logic                                                  seq_nco_zps,
    output logic                                                  seq_nco_sector_start,
    output logic            [   SWR_ITR_TAU_W-1:0]                seq_nco_tau,
    output logic                                                  seq_acq_load,
    output logic            [      SWR_BANK_W-1:0]                seq_acq_bank,
    // slot of this cycle
    output logic                                                  seq_nco_decide,
    output logic                                                  seq_nco_sos,
    output swr_itr_flush_t                                        seq_nco_flush,
    output swr_itr_sector_t                                       seq_nco_sector,
    // sector state and parameters
    output logic                                                  seq_open,
    output logic            [       SWR_SEQ_W-1:0]                seq_seq,
    output swr_itr_par_t                                          par_itr,
    output logic            [    SWR_TGT_TAPS-1:0][SWR_TGT_W-1:0] par_tgt,
    output logic            [SWR_DATA_WORDS_W-1:0]                par_data_words
);

  swr_ctl_t ctl;
  logic     sos;
  logic     sample;
  logic     load;

  assign ctl = fe_itr_word.ctl;

  // Markers that only later units place
  logic unused_ctl;
  assign unused_ctl = ^{ctl.lane, ctl.close, ctl.dend, ctl.preamble, ctl.status[7:6], ctl.status[4:0]};
  assign sos = ctl.valid && ctl.sos;
  assign sample = ctl.valid && !ctl.empty && !ctl.servo && !ctl.abort;
  assign load = sos && ctl.bank_load;

  // STATE
  logic            open_q;
  logic            suspended_q;
  logic            pending_q;  // newest history word still waits for its decision
  swr_itr_sector_t sector_q;
  logic            decide_q;
  logic            sos_q;
  swr_itr_flush_t  flush_q;

  logic            open_next;
  logic            suspended_next;
  logic            pending_next;
  logic            decide_next;
  swr_itr_flush_t  flush_next;
  logic            closed_elsewhere;
  logic            synced;

  // A sync decision can belong to the sector before, which has closed at the input
  assign synced = sync_found && (sync_seq == sector_q.seq);
  assign closed_elsewhere = nco_overrun || (sync_none && (sync_seq == sector_q.seq)) ||
                            (pack_close && (pack_close_seq == sector_q.seq));

  always_comb begin
    seq_nco_push         = 1'b0;
    seq_nco_clear        = 1'b0;
    seq_nco_zero         = 1'b0;
    seq_nco_zps          = 1'b0;
    seq_nco_sector_start = 1'b0;
    open_next            = open_q && !closed_elsewhere;
    suspended_next       = suspended_q;
    pending_next         = pending_q && open_next;
    decide_next          = 1'b0;
    flush_next           = SWR_ITR_FLUSH_NONE;

    if (sos) begin
      // new sector
      seq_nco_zps          = 1'b1;
      seq_nco_sector_start = 1'b1;
      seq_nco_clear        = 1'b1;
      seq_nco_push         = !ctl.empty && !ctl.servo;
      open_next            = 1'b1;
      suspended_next       = 1'b0;
      pending_next         = !ctl.empty && !ctl.servo;
    end else if (open_next && ctl.valid) begin
      if (ctl.abort || (ctl.servo && synced)) begin
        // flush with a zero look-ahead word
        seq_nco_push = pending_q;
        seq_nco_zero = 1'b1;
        decide_next  = pending_q;
        flush_next   = ctl.abort ? SWR_ITR_FLUSH_ABORT : SWR_ITR_FLUSH_SERVO;
        open_next    = 1'b0;
        pending_next = 1'b0;
      end else if (ctl.servo) begin
        // servo gate in the preamble or sync search
        suspended_next = 1'b1;
        pending_next   = 1'b0;
      end else if (sample && suspended_q) begin
        seq_nco_zps    = 1'b1;
        seq_nco_clear  = 1'b1;
        seq_nco_push   = 1'b1;
        suspended_next = 1'b0;
        pending_next   = 1'b1;
      end else if (sample) begin
        seq_nco_push = 1'b1;
        decide_next  = pending_q;
        pending_next = 1'b1;
      end
    end
  end

  assign seq_nco_samples = fe_itr_word.smp;
  assign seq_nco_erase   = ctl.erase;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q      <= 1'b0;
      suspended_q <= 1'b0;
      pending_q   <= 1'b0;
      sector_q    <= '0;
      decide_q    <= 1'b0;
      sos_q       <= 1'b0;
      flush_q     <= SWR_ITR_FLUSH_NONE;
    end else begin
      open_q      <= open_next;
      suspended_q <= suspended_next;
      pending_q   <= pending_next;
      decide_q    <= decide_next;
      sos_q       <= sos;
      flush_q     <= flush_next;
      if (sos) begin
        sector_q.bank_load <= ctl.bank_load;
        sector_q.bank      <= ctl.bank;
        sector_q.seq       <= ctl.seq;
        sector_q.snap_en   <= ctl.snap_en;
        sector_q.bank_miss <= ctl.status.bank_miss;
      end
    end
  end

  assign seq_nco_decide = decide_q;
  assign seq_nco_sos    = sos_q;
  assign seq_nco_flush  = flush_q;
  assign seq_nco_sector = sector_q;
  assign seq_open       = open_q;
  assign seq_seq        = sector_q.seq;

  // PARAMETERS
  swr_itr_par_t                        par_q;
  logic         [SWR_DATA_WORDS_W-1:0] data_words_q;
  swr_itr_par_t                        load_par;
  logic         [SWR_DATA_WORDS_W-1:0] load_data_words;
  logic         [    SWR_TGT_TAPS-1:0][SWR_TGT_W-1:0] tgt_q;
  logic         [    SWR_TGT_TAPS-1:0][SWR_TGT_W-1:0] load_tgt;

  // Tag 3 names no bank, and the case keeps the read inside the array.
  always_comb begin
    case (ctl.bank)
      2'd1: begin
        load_par        = cfg_banks[1].itr;
        load_data_words = cfg_banks[1].det.data_words;
        load_tgt        = cfg_banks[1].eq.tgt;
      end
      2'd2: begin
        load_par        = cfg_banks[2].itr;
        load_data_words = cfg_banks[2].det.data_words;
        load_tgt        = cfg_banks[2].eq.tgt;
      end
      default: begin
        load_par        = cfg_banks[0].itr;
        load_data_words = cfg_banks[0].det.data_words;
        load_tgt        = cfg_banks[0].eq.tgt;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      par_q        <= '0;
      data_words_q <= '0;
      tgt_q        <= '0;
    end else if (load) begin
      par_q        <= load_par;
      data_words_q <= load_data_words;
      tgt_q        <= load_tgt;
    end
  end

  assign seq_nco_tau    = load ? load_par.tau : par_q.tau;
  assign seq_acq_load   = load;
  assign seq_acq_bank   = ctl.bank;
  assign par_itr        = par_q;
  assign par_data_words = data_words_q;
  assign par_tgt        = tgt_q;

endmodule
