// Assertions on timing recovery: sector framing, single close, sync pulses, queue and load timing.
module swr_itr_chk
  import swr_pkg::*;
  import swr_itr_pkg::*;
(
    input logic                                                 clk,
    input logic                                                 rst_n,
    input swr_x_word_t                                          fe_itr_word,
    input swr_z_word_t                                          itr_eq_word,
    input swr_sync_pos_t                                        itr_det_sync,
    input logic                                                 itr_fmt_sync_found,
    input logic                                                 seq_open,
    input swr_itr_slot_t                                        nco_slot,
    input logic                                                 nco_load,
    input logic                                                 nco_restart,
    input logic                                                 nco_decide,
    input logic                                                 acq_nco_enable,
    input logic                                                 acq_nco_ready,
    input swr_banks_t                                           cfg_banks,
    input logic                                                 acq_load,
    input logic          [              1:0]                    acq_bank,
    input logic                                                 acq_norm_ready,
    input logic                                                 acq_phase_ready,
    input logic                                                 acq_b_last,
    input logic                                                 acq_push,
    input logic          [              5:0]                    acq_word,
    input logic                                                 acq_comp_valid,
    input logic          [             16:0]                    acq_tau,
    input logic          [              5:0]                    acq_b_first,
    input logic          [              5:0]                    acq_b_end,
    input logic          [              4:0]                    pack_held,
    input logic          [              1:0]                    pack_fill,
    input logic          [              1:0]                    pack_push,
    input logic                                                 pack_marks_new,
    input logic          [             16:0]                    pack_words,
    input logic          [             16:0]                    pack_dend_word,
    input logic          [             12:0]                    par_data_words,
    input swr_itr_par_t                                         par_in_use,
    input logic                                                 pack_held_fill,
    input logic          [              7:0]                    pack_sector_seq,
    input logic                                                 pack_snap_take,
    input logic                                                 pack_snap_current,
    input logic                                                 loop_use,
    input swr_e_t        [             10:0]                    loop_err,
    input logic          [              7:0][SWR_E_W+SWR_Y_W:0] loop_term,
    input logic                                                 acq_zps,
    input logic                                                 fine_word,
    input logic                                                 fine_word_last,
    input logic          [              5:0]                    fine_last,
    input logic                                                 fine_rate_valid,
    input logic                                                 fine_valid,
    input swr_itr_bit_t                                         nco_acq_bits,
    input logic signed   [SWR_ITR_UPD_W-1:0]                    loop_trk_error
);

  swr_ctl_t in_ctl;
  swr_ctl_t out_ctl;
  assign in_ctl  = fe_itr_word.ctl;
  assign out_ctl = itr_eq_word.ctl;

  // TAU IN RANGE
  // A sector with no active bank runs on bank 0, which firmware may still write, so its tau
  // can hold any value. The acquisition reads tau modulo 2 and the NCO reads all of it.
  logic acq_tau_in_range;  // bits 30:14 in [1.0, 2.0)
  logic tau_in_range;  // whole loaded tau in [1.0, 2.0)

  assign acq_tau_in_range = acq_tau[16];
  assign tau_in_range     = par_in_use.tau[31:30] == 2'b01;

  // DATA LENGTH IN RANGE
  // Bank 0 can also hold a data length below 16 words in a sector with no active bank, and the
  // last data bit can then pass before the sync decision places it.
  logic data_words_in_range;  // loaded data length in [16, 5120] words

  assign data_words_in_range = (par_data_words >= 13'd16) && (par_data_words <= 13'd5120);

  // OUTPUT FRAMING
  logic       out_closed_q;
  logic       synced_q;
  logic [7:0] in_seq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_closed_q <= 1'b1;
      synced_q     <= 1'b0;
      in_seq_q     <= '0;
    end else begin
      if (out_ctl.valid && out_ctl.sos) begin
        out_closed_q <= 1'b0;
      end else if (out_ctl.valid && out_ctl.close) begin
        out_closed_q <= 1'b1;
      end
      if (in_ctl.valid && in_ctl.sos) begin
        synced_q <= 1'b0;
        in_seq_q <= in_ctl.seq;
      end else if (itr_det_sync.valid && (itr_det_sync.seq == in_seq_q)) begin
        synced_q <= 1'b1;
      end
    end
  end

  output_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(out_ctl.valid));

  output_ctl_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_ctl.valid |-> !$isunknown(itr_eq_word));

  sos_is_control_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_ctl.valid && out_ctl.sos |-> out_ctl.empty && !out_ctl.close);

  nothing_after_close :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_ctl.valid && !out_ctl.sos |-> !out_closed_q);

  no_gate_markers_out :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_ctl.valid |-> !out_ctl.servo && !out_ctl.abort);

  preamble_only_on_samples :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_ctl.valid && out_ctl.empty |-> !out_ctl.preamble && !out_ctl.dend);

  empty_is_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_ctl.valid && out_ctl.empty |-> itr_eq_word.smp == '0 && out_ctl.erase == '0);

  // SECTOR STARTS AND SYNC
  start_on_closed_sector :
  assert property (@(posedge clk) disable iff (!rst_n) in_ctl.valid && in_ctl.sos |-> !seq_open);

  sync_pulses_agree :
  assert property (@(posedge clk) disable iff (!rst_n) itr_det_sync.valid == itr_fmt_sync_found);

  // A decision can land just after the next sector's start, so it is matched by seq
  one_sync_per_sector :
  assert property (@(posedge clk) disable iff (!rst_n)
    itr_det_sync.valid && (itr_det_sync.seq == in_seq_q) |-> !synced_q);

  markers_before_their_words :
  assert property (@(posedge clk) disable iff (!rst_n)
    data_words_in_range && pack_marks_new |-> pack_words <= pack_dend_word);

  // DECISIONS, PACKER AND QUEUE
  decision_at_most_eight :
  assert property (@(posedge clk) disable iff (!rst_n)
    nco_slot.valid |-> nco_slot.count <= SWR_ITR_COUNT_W'(SWR_LANES));

  packer_holds_fifteen :
  assert property (@(posedge clk) disable iff (!rst_n) pack_held < 5'd16);

  queue_never_overflows :
  assert property (@(posedge clk) disable iff (!rst_n)
    3'(pack_fill) - 3'(pack_fill != '0) + 3'(pack_push[0]) + 3'(pack_push[1]) <= 3'd3);

  // The NCO loads the multiples of a start's step in the cycle after the start.
  no_decision_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) nco_restart |-> !nco_decide);

  // Both load checks hold only for tau in range, because the load's bit count and block B's
  // last word follow it.
  load_after_block_b :
  assert property (@(posedge clk) disable iff (!rst_n)
    tau_in_range && nco_load && acq_nco_enable |-> acq_nco_ready);

  // ACQUISITION REFERENCE AND SUMS
  // The reference step of a bank trails its tau by five cycles.
  logic [SWR_BANKS-1:0][2:0] tau_age_q;
  logic [SWR_BANKS-1:0][SWR_ITR_TAU_W-1:0] tau_last_q;
  logic [2:0] load_age;

  // The step is computed in reset as well, so the age is not reset either.
  always_ff @(posedge clk) begin
    for (int b = 0; b < SWR_BANKS; b++) begin
      tau_last_q[b] <= cfg_banks[b].itr.tau;
      if (cfg_banks[b].itr.tau !== tau_last_q[b]) begin
        tau_age_q[b] <= '0;
      end else if (tau_age_q[b] != 3'd7) begin
        tau_age_q[b] <= tau_age_q[b] + 3'd1;
      end
    end
  end

  // age 4 here and no change now means five cycles with the same tau up to the load
  assign load_age = (acq_bank < 2'd3) && (cfg_banks[acq_bank].itr.tau == tau_last_q[acq_bank]) ?
      tau_age_q[acq_bank] : 3'd0;

  // With no active bank a sector runs on bank 0 with bank_miss, and bank 0 stays
  // writable, so that load alone may meet a change of tau. Its data is not used.
  bank_tau_settled_at_load :
  assert property (@(posedge clk) disable iff (!rst_n)
    acq_load && !(in_ctl.status.bank_miss && (acq_bank == '0)) |-> load_age >= 3'd4);

  // Block B's last word is multiplied by the normalization, and the load adds block A's phase.
  // Word 11's push forms the products of word 13's weights, the first of block B. Block A
  // ends only for U of 4 or more, and its phase is ready in time only for BL of 18 or more.
  scaled_components_before_block_b :
  assert property (@(posedge clk) disable iff (!rst_n)
    acq_tau_in_range && acq_push && acq_word == 6'd11 |-> acq_comp_valid);

  normalization_before_last_word :
  assert property (@(posedge clk) disable iff (!rst_n)
    acq_tau_in_range && acq_b_last |-> acq_norm_ready && acq_phase_ready);

  // BLOCK B PLACED BY BITS
  // The words follow the loaded tau within three cycles, so they are checked from word 13
  // on, for every tau in [1.0, 2.0).
  block_b_words_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    acq_push && (acq_word >= 6'd13) && acq_tau_in_range
    |-> (acq_b_end >= 6'd18) && (acq_b_end <= 6'd36)
        && (acq_b_first >= 6'd13) && (acq_b_first <= acq_b_end));

  // Cycles since the cycle in which block B's last word entered, held at 3
  logic       b_end_seen_q;
  logic [1:0] b_end_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_end_seen_q <= 1'b0;
      b_end_age_q  <= '0;
    end else if (acq_zps) begin
      b_end_seen_q <= 1'b0;
      b_end_age_q  <= '0;
    end else if (acq_push && (acq_word == acq_b_end)) begin
      b_end_seen_q <= 1'b1;
      b_end_age_q  <= 2'd1;
    end else if (b_end_age_q != 2'd3) begin
      b_end_age_q <= b_end_age_q + 2'd1;
    end
  end

  load_three_cycles_after_block_b :
  assert property (@(posedge clk) disable iff (!rst_n)
    tau_in_range && nco_load && acq_nco_enable |-> b_end_seen_q && (b_end_age_q == 2'd3));

  // FREQUENCY REFINEMENT
  // The refinement takes the loop registers 12 cycles after word U enters and lands at the
  // next edge, once an epoch at most, and a zero-phase start in between drops it. U lies in
  // 22 to 44 only for the acquisition's tau in range. Outside it U can be 63, where the word
  // index stops, so word U repeats.
  localparam int unsigned FineLand = 12;

  logic                fine_landed_q;
  logic [FineLand-1:0] fine_last_d_q;
  logic [FineLand-1:0] fine_zps_d_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fine_landed_q <= 1'b0;
      fine_last_d_q <= '0;
      fine_zps_d_q  <= '0;
    end else begin
      fine_last_d_q <= {fine_last_d_q[FineLand-2:0], fine_word_last};
      fine_zps_d_q  <= {fine_zps_d_q[FineLand-2:0], acq_zps};
      if (acq_zps) begin
        fine_landed_q <= 1'b0;
      end else if (fine_valid) begin
        fine_landed_q <= 1'b1;
      end
    end
  end

  fine_window_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    acq_tau_in_range && fine_word |-> fine_last >= 6'd22 && fine_last <= 6'd44);

  fine_once_per_epoch :
  assert property (@(posedge clk) disable iff (!rst_n)
    acq_tau_in_range && fine_valid |-> !fine_landed_q);

  // Bits 0 to FineLand-2 of the zero-phase history cover the cycles after word U. A start
  // in the refinement's own cycle clears the loop registers instead.
  fine_lands_in_its_epoch :
  assert property (@(posedge clk) disable iff (!rst_n)
    fine_valid |-> fine_last_d_q[FineLand-1] && (fine_zps_d_q[FineLand-2:0] == '0));

  // The tracking registers carry the refinement, so no returned update may meet it. Words
  // read in the preamble give zero terms. Word U lies before bit 184 only for tau in range.
  fine_alone_in_tracking_registers :
  assert property (@(posedge clk) disable iff (!rst_n)
    tau_in_range && fine_valid |-> loop_trk_error == '0);

  // The drift's factor B - 168 is held in ten bits, and at most 16 bits follow this count.
  fine_factor_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    acq_tau_in_range && fine_rate_valid |-> nco_acq_bits <= swr_itr_bit_t'(168 + 495));

  // HELD SNAPSHOT ENTRIES
  // A close that leaves after the next sos must find its own sector's freq.
  logic [7:0] held_seq_q [2];
  logic [1:0] held_set_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_set_q <= '0;
    end else if (pack_held_fill) begin
      held_seq_q[pack_sector_seq[0]] <= pack_sector_seq;
      held_set_q[pack_sector_seq[0]] <= 1'b1;
    end
  end

  held_entry_own :
  assert property (@(posedge clk) disable iff (!rst_n)
    pack_snap_take && !pack_snap_current
    |-> held_set_q[out_ctl.seq[0]] && (held_seq_q[out_ctl.seq[0]] == out_ctl.seq));

  // BANK IN USE
  // Active and draining banks are write-protected, so the parameters loaded on a
  // sector's load word must still be its bank's for every later sample word. A
  // bank-miss sector may run on a writable bank 0 and is left out.
  one_bank_per_word :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_ctl.valid && !in_ctl.empty && !in_ctl.sos && seq_open && !in_ctl.status.bank_miss
        && (in_ctl.bank < SWR_BANK_W'(SWR_BANKS))
    |-> par_in_use == cfg_banks[in_ctl.bank].itr);

  // TRACKING SCREEN
  // Held lanes 0 to 2 and new lanes 3 to 10 of the errors, bits 8w-3 to 8w+7. The term
  // of lane l, bit 8w-1+l, reads the errors of entries l to l+3.
  logic [10:0] err_large;

  always_comb begin
    for (int i = 0; i < 11; i++) begin
      err_large[i] = (loop_err[i] > 9'sd15) || (loop_err[i] < -9'sd16);
    end
  end

  for (genvar l = 0; l < SWR_LANES; l++) begin : g_screen
    large_error_drops_term :
    assert property (@(posedge clk) disable iff (!rst_n)
      loop_use && (|err_large[l+:4]) |=> loop_term[l] == '0);
  end

endmodule
