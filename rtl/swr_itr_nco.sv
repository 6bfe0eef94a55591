// Timing-recovery NCO: sample history, instant decisions, phase and frequency state.
module swr_itr_nco
  import swr_pkg::*;
  import swr_itr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // history update at the end of this cycle
    input logic seq_nco_push,
    input logic seq_nco_clear,
    input logic seq_nco_zero,
    input logic [SWR_LANES-1:0][SWR_X_W-1:0] seq_nco_samples,
    input logic [SWR_LANES-1:0] seq_nco_erase,
    // zero-phase start at the end of this cycle
    input logic seq_nco_zps,
    input logic seq_nco_sector_start,
    input logic [SWR_ITR_TAU_W-1:0] seq_nco_tau,
    input logic [SWR_ITR_TAU_W-1:0] par_tau,
    // slot of this cycle
    input logic seq_nco_decide,
    input logic seq_nco_sos,
    input swr_itr_flush_t seq_nco_flush,
    input swr_itr_sector_t seq_nco_sector,
    // feed-forward load and loop updates at the end of this cycle
    input logic acq_nco_enable,
    input logic signed [SWR_ITR_LOAD_W-1:0] acq_nco_step,
    input logic signed [SWR_ITR_LOAD_W-1:0] acq_nco_fest,
    input logic signed [SWR_ITR_UPD_W-1:0] loop_nco_phase_pre,
    input logic signed [SWR_ITR_UPD_W-1:0] loop_nco_phase_trk,
    input logic signed [SWR_ITR_UPD_W-1:0] loop_nco_freq_pre,
    input logic signed [SWR_ITR_UPD_W-1:0] loop_nco_freq_trk,
    // decision registered at the end of the decision cycle
    output swr_itr_slot_t nco_slot,
    output logic [SWR_LANES-1:0][SWR_ITR_BASE_W-1:0] nco_base,
    output logic [SWR_LANES-1:0][SWR_ITR_PHASE_W-1:0] nco_phase,
    output logic [SWR_ITR_HIST-1:0][SWR_X_W-1:0] nco_window,
    output logic [SWR_ITR_HIST-1:0] nco_window_erase,
    output logic nco_overrun,
    output logic signed [SWR_ITR_FREQ_W-1:0] nco_freq,
    output logic signed [SWR_ITR_FREQ_W-1:0] nco_freq_low,
    output logic nco_ff_load,  // the load wrote freq at the last edge
    output swr_itr_bit_t nco_acq_bits,  // first bit of this cycle's decision
    output logic [SWR_ITR_COUNT_W-1:0] nco_count,  // its instants, zero without one
    output swr_itr_bit_t nco_preamble_end,
    output logic nco_epoch
);

  localparam int unsigned Due = SWR_LANES + 1;
  localparam int unsigned DeltaW = 27;  // saturated range of D
  localparam int unsigned LoadBit = 153;
  localparam longint unsigned TauOne = 1 << 30;
  localparam int unsigned PreambleBits = 192;
  localparam logic signed [SWR_ITR_POS_W-1:0] WordLen = SWR_ITR_POS_W'(8 << SWR_ITR_FRAC_W);
  localparam logic signed [SWR_ITR_POS_W-1:0] CarryLimit = -SWR_ITR_POS_W'(1 << SWR_ITR_FRAC_W);

  // HISTORY
  logic [SWR_ITR_HIST-1:0][SWR_X_W-1:0] hist_q;
  logic [SWR_ITR_HIST-1:0]              hist_erase_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_q       <= '0;
      hist_erase_q <= '0;
    end else if (seq_nco_push || seq_nco_clear) begin
      for (int i = 0; i < SWR_ITR_HIST - SWR_LANES; i++) begin
        hist_q[i]       <= seq_nco_clear ? '0 : hist_q[i+SWR_LANES];
        hist_erase_q[i] <= seq_nco_clear ? 1'b0 : hist_erase_q[i+SWR_LANES];
      end
      for (int i = 0; i < SWR_LANES; i++) begin
        hist_q[SWR_ITR_HIST-SWR_LANES+i] <=
            (seq_nco_push && !seq_nco_zero) ? seq_nco_samples[i] : '0;
        hist_erase_q[SWR_ITR_HIST-SWR_LANES+i] <= seq_nco_push && !seq_nco_zero && seq_nco_erase[i];
      end
    end
  end

  // STATE
  swr_itr_pos_t                                          pos_q;
  logic signed  [         DeltaW-1:0]                    delta_q;
  logic signed  [ SWR_ITR_FREQ_W-1:0]                    freq_q;
  logic         [ SWR_ITR_STEP_W-1:0]                    tau_n_q;
  logic         [            Due-1:0][SWR_ITR_POS_W-1:0] jt_q;
  swr_itr_bit_t                                          acq_bits_q;
  swr_itr_bit_t                                          sector_bits_q;
  logic         [SWR_ITR_COUNT_W-1:0]                    count_q;  // not yet in the bit counts
  swr_itr_bit_t                                          preamble_end_q;
  logic                                                  loaded_q;
  logic                                                  ff_load_q;
  logic                                                  epoch_q;

  // DECISION
  swr_itr_pos_t [            Due-1:0]                    instant;
  logic         [            Due-1:0]                    due;
  logic         [SWR_ITR_COUNT_W-1:0]                    count;
  swr_itr_pos_t [            Due-1:0]                    instant_left;
  logic         [            Due-1:0]                    instant_behind;
  swr_itr_pos_t                                          pos_next;
  logic                                                  pos_behind;

  always_comb begin
    for (int j = 0; j < Due; j++) begin
      instant[j] = pos_q + SWR_ITR_POS_W'(delta_q) + swr_itr_pos_t'(jt_q[j]);
      due[j]     = instant[j] < WordLen;
    end
    count = '0;
    for (int j = 0; j < SWR_LANES; j++) begin
      count = count + SWR_ITR_COUNT_W'(due[j]);
    end
    // Each instant is also formed less one word, with its carry-limit test, so
    // the count only selects the next position and the overrun.
    for (int j = 0; j < Due; j++) begin
      instant_left[j]   = pos_q + SWR_ITR_POS_W'(delta_q) + swr_itr_pos_t'(jt_q[j]) - WordLen;
      instant_behind[j] = instant_left[j] < CarryLimit;
    end
    pos_next   = instant_left[count];
    pos_behind = instant_behind[count];
  end

  // TAU AND ITS MULTIPLES
  logic signed [   SWR_ITR_TAU_W:0]                    tau_sum;
  logic        [SWR_ITR_STEP_W-1:0]                    tau_n_next;
  logic        [SWR_ITR_STEP_W-1:0]                    tau_n_start;
  logic        [           Due-1:0][SWR_ITR_POS_W-1:0] jt_next;
  logic                                                restart_q;  // cycle after a zero-phase start

  function automatic logic [SWR_ITR_POS_W-1:0] multiple(input logic [SWR_ITR_STEP_W-1:0] step,
                                                        input logic [3:0] j);
    return SWR_ITR_POS_W'(j) * SWR_ITR_POS_W'(step);
  endfunction

  always_comb begin
    tau_n_start = SWR_ITR_STEP_W'(seq_nco_tau >> 6);
    for (int j = 0; j < Due; j++) begin
      jt_next[j] = multiple(tau_n_q, 4'(j));
    end
    tau_sum    = $signed({1'b0, par_tau}) + SWR_ITR_TAU_W'(freq_q);
    tau_n_next = SWR_ITR_STEP_W'(tau_sum >>> 6);
  end

  // BIT COUNTS
  // Both counters take a decision's count one cycle late, so the count never meets
  // their carry chains. Every reader adds the waiting count from registers.
  swr_itr_bit_t acq_bits;
  swr_itr_bit_t sector_bits;

  assign acq_bits    = acq_bits_q + swr_itr_bit_t'(count_q);
  assign sector_bits = sector_bits_q + swr_itr_bit_t'(count_q);

  // LOOP AND LOAD
  logic                             load;
  logic signed [ SWR_ITR_UPD_W+1:0] delta_sum;
  logic signed [ SWR_ITR_UPD_W+1:0] delta_restart;
  logic signed [        DeltaW-1:0] delta_next;
  logic signed [SWR_ITR_FREQ_W-1:0] freq_sum;  // low bits, used inside the bounds
  logic signed [SWR_ITR_FREQ_W-1:0] freq_next;
  logic signed [ SWR_ITR_UPD_W+2:0] freq_over;
  logic signed [ SWR_ITR_UPD_W+2:0] freq_under;

  // LOAD TEST
  // The load test is made ahead for every value of the count, so the decision's count
  // only selects it. The count never exceeds eight, but every code has an entry.
  localparam int unsigned Steps = 1 << SWR_ITR_COUNT_W;

  logic [Steps-1:0] load_step;

  always_comb begin
    for (int k = 0; k < Steps; k++) begin
      load_step[k] = swr_itr_bit_t'(acq_bits + swr_itr_bit_t'(k)) >= swr_itr_bit_t'(LoadBit);
    end
  end

  assign load = !loaded_q && (seq_nco_decide ? load_step[count] : load_step[0]);

  // Lower bound of freq, so that tau + freq never falls below one sample per bit.
  // It is formed from the tau being loaded rather than par_tau, because par_tau takes
  // a new bank's value one cycle after the start, and freq is bounded in that cycle.
  logic signed [SWR_ITR_UPD_W+1:0] freq_low_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freq_low_q <= '0;
    end else if ((SWR_ITR_UPD_W + 2)'($signed(
            {1'b0, seq_nco_tau}
        )) < (SWR_ITR_UPD_W + 2)'(TauOne + (1 << (SWR_ITR_FREQ_W - 1)))) begin
      freq_low_q <= (SWR_ITR_UPD_W + 2)'(TauOne) -
          (SWR_ITR_UPD_W + 2)'($signed({1'b0, seq_nco_tau}));
    end else begin
      freq_low_q <= -(SWR_ITR_UPD_W + 2)'(1 << (SWR_ITR_FREQ_W - 1));
    end
  end

  function automatic logic signed [DeltaW-1:0] sat_delta(input logic signed [SWR_ITR_UPD_W+1:0] v);
    if (v > (SWR_ITR_UPD_W + 2)'((1 << (DeltaW - 1)) - 1)) begin
      return DeltaW'((1 << (DeltaW - 1)) - 1);
    end else if (v < -(SWR_ITR_UPD_W + 2)'(1 << (DeltaW - 1))) begin
      return -DeltaW'(1 << (DeltaW - 1));
    end
    return DeltaW'(v);
  endfunction

  function automatic logic signed [SWR_ITR_FREQ_W-1:0] sat_freq(
      input logic signed [SWR_ITR_UPD_W+1:0] v, input logic signed [SWR_ITR_UPD_W+1:0] low);
    if (v > (SWR_ITR_UPD_W + 2)'((1 << (SWR_ITR_FREQ_W - 1)) - 1)) begin
      return SWR_ITR_FREQ_W'((1 << (SWR_ITR_FREQ_W - 1)) - 1);
    end else if (v < low) begin
      return SWR_ITR_FREQ_W'(low);
    end
    return SWR_ITR_FREQ_W'(v);
  endfunction

  // The load replaces the loop at its edge, where no loop update lands in practice.
  // A decision restarts D from the loop's updates. Both sums are saturated before the
  // decision selects, because the decision drives every register of the NCO.
  always_comb begin
    delta_sum = (SWR_ITR_UPD_W + 2)'(delta_q) + (SWR_ITR_UPD_W + 2)'(loop_nco_phase_pre) +
        (SWR_ITR_UPD_W + 2)'(loop_nco_phase_trk);
    delta_restart = (SWR_ITR_UPD_W + 2)'(loop_nco_phase_pre) +
        (SWR_ITR_UPD_W + 2)'(loop_nco_phase_trk);
    freq_sum = freq_q + SWR_ITR_FREQ_W'(loop_nco_freq_pre) + SWR_ITR_FREQ_W'(loop_nco_freq_trk);
    // Both bounds of the loop's sum are tested as sums of their own, beside
    // freq_sum and not behind it.
    freq_over = (SWR_ITR_UPD_W + 3)'(freq_q) + (SWR_ITR_UPD_W + 3)'(loop_nco_freq_pre) +
        (SWR_ITR_UPD_W + 3)'(loop_nco_freq_trk) - (SWR_ITR_UPD_W + 3)'(1 << (SWR_ITR_FREQ_W - 1));
    freq_under = (SWR_ITR_UPD_W + 3)'(freq_q) + (SWR_ITR_UPD_W + 3)'(loop_nco_freq_pre) +
        (SWR_ITR_UPD_W + 3)'(loop_nco_freq_trk) - (SWR_ITR_UPD_W + 3)'(freq_low_q);
    if (load && acq_nco_enable) begin
      delta_next = sat_delta((SWR_ITR_UPD_W + 2)'(acq_nco_step));
      freq_next  = sat_freq((SWR_ITR_UPD_W + 2)'(acq_nco_fest), freq_low_q);
    end else begin
      delta_next = seq_nco_decide ? sat_delta(delta_restart) : sat_delta(delta_sum);
      if (freq_over >= 0) freq_next = SWR_ITR_FREQ_W'((1 << (SWR_ITR_FREQ_W - 1)) - 1);
      else if (freq_under < 0) freq_next = SWR_ITR_FREQ_W'(freq_low_q);
      else freq_next = freq_sum;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pos_q          <= '0;
      delta_q        <= '0;
      freq_q         <= '0;
      tau_n_q        <= '0;
      acq_bits_q     <= '0;
      sector_bits_q  <= '0;
      count_q        <= '0;
      preamble_end_q <= swr_itr_bit_t'(PreambleBits);
      loaded_q       <= 1'b0;
      ff_load_q      <= 1'b0;
      epoch_q        <= 1'b0;
    end else if (seq_nco_zps) begin
      pos_q          <= '0;
      delta_q        <= '0;
      freq_q         <= '0;
      tau_n_q        <= tau_n_start;
      acq_bits_q     <= '0;
      sector_bits_q  <= seq_nco_sector_start ? '0 : sector_bits;
      count_q        <= '0;
      preamble_end_q <= (seq_nco_sector_start ? '0 : sector_bits) + swr_itr_bit_t'(PreambleBits);
      loaded_q       <= 1'b0;
      ff_load_q      <= 1'b0;
      epoch_q        <= !epoch_q;
    end else begin
      delta_q       <= delta_next;
      freq_q        <= freq_next;
      acq_bits_q    <= acq_bits;
      sector_bits_q <= sector_bits;
      count_q       <= seq_nco_decide ? count : '0;
      ff_load_q     <= load && acq_nco_enable;
      if (load) begin
        loaded_q <= 1'b1;
      end
      if (seq_nco_decide) begin
        pos_q   <= pos_next;
        tau_n_q <= tau_n_next;
      end
    end
  end

  // The multiples of a start's step are loaded in the next cycle, from the step
  // register, so the sector's bank select at the input does not reach them. No decision
  // comes in that cycle, because the sequencer decides only on a word after the start.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_q <= 1'b0;
      jt_q      <= '0;
    end else begin
      restart_q <= seq_nco_zps;
      if (!seq_nco_zps && (seq_nco_decide || restart_q)) begin
        jt_q <= jt_next;
      end
    end
  end

  // SLOT REGISTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nco_slot         <= '0;
      nco_base         <= '0;
      nco_phase        <= '0;
      nco_window       <= '0;
      nco_window_erase <= '0;
      nco_overrun      <= 1'b0;
    end else begin
      nco_slot.valid   <= seq_nco_decide || seq_nco_sos || (seq_nco_flush != SWR_ITR_FLUSH_NONE);
      nco_slot.sos     <= seq_nco_sos;
      nco_slot.epoch   <= epoch_q;
      nco_slot.count   <= seq_nco_decide ? count : '0;
      nco_slot.acq_bit <= acq_bits;
      nco_slot.sector  <= seq_nco_sector;
      nco_overrun      <= seq_nco_decide && (seq_nco_flush == SWR_ITR_FLUSH_NONE) && pos_behind;
      if (seq_nco_decide && (seq_nco_flush == SWR_ITR_FLUSH_NONE) && pos_behind) begin
        nco_slot.flush <= SWR_ITR_FLUSH_OVERRUN;
      end else begin
        nco_slot.flush <= seq_nco_flush;
      end
      if (seq_nco_decide) begin
        for (int j = 0; j < SWR_LANES; j++) begin
          nco_base[j]  <= instant[j][SWR_ITR_FRAC_W+:SWR_ITR_BASE_W];
          nco_phase[j] <= instant[j][SWR_ITR_FRAC_W-1-:SWR_ITR_PHASE_W];
        end
        nco_window       <= hist_q;
        nco_window_erase <= hist_erase_q;
      end
    end
  end

  assign nco_freq         = freq_q;
  assign nco_freq_low     = SWR_ITR_FREQ_W'(freq_low_q);
  assign nco_ff_load      = ff_load_q;
  assign nco_acq_bits     = acq_bits;
  assign nco_count        = seq_nco_decide ? count : '0;
  assign nco_preamble_end = preamble_end_q;
  assign nco_epoch        = epoch_q;

endmodule
