// Equalizer state: taps, per-bank target and estimates, LMS and target updates.
module swr_eq_state
  import swr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input swr_banks_t cfg_banks,
    input swr_lts_upd_t lts_eq_est,
    input swr_ctl_t emit_ctl,
    input logic [SWR_FIR_TAPS-1:0][SWR_FIR_W-1:0] emit_coef,
    input swr_ctl_t fb_ctl,
    input logic [SWR_LANES-1:0] fb_ahat,
    input swr_e_t [SWR_LANES-1:0] fb_err,
    // copies of the error and window for the gradient products, one per tap pair
    input swr_e_t [3:0][SWR_LANES-1:0] lms_err,
    input logic [3:0][SWR_LANES+8:0][SWR_Z_W-1:0] lms_window,
    input logic [1:0] fb_history,
    output logic [SWR_FIR_TAPS-1:0][SWR_FIR_W-1:0] state_coef_next,
    output logic [SWR_BANKS-1:0][SWR_TGT_TAPS-1:0][SWR_TGT_W-1:0] state_target,
    output logic [SWR_BANKS-1:0][SWR_LTS_CLASSES-1:0][SWR_LTS_W-1:0] state_estimate_next,
    // kernel corrections times the estimates, one cycle after either changes
    output logic [SWR_BANKS-1:0][SWR_LTS_TAPS-1:0][SWR_LTS_CLASSES-1:0][SWR_EQ_KE_W-1:0] state_table,
    output swr_tgt_upd_t eq_ddnp_tgt,
    output swr_snap_hdr_t eq_cfg_snap_hdr,
    output swr_eq_snap_t eq_cfg_snap
);

  localparam int unsigned MainTap = 3;
  localparam int unsigned FixedTap = 4;
  localparam int unsigned FirAccW = 22;
  localparam int unsigned TgtAccW = 20;
  localparam int unsigned LmsProdW = SWR_E_W + SWR_Z_W;
  localparam int unsigned LmsHalfW = LmsProdW + 2;
  localparam int unsigned LmsSumW = LmsProdW + 3;
  localparam int unsigned SignedErrW = SWR_E_W + 1;
  localparam int unsigned TgtHalfW = SignedErrW + 2;
  localparam int unsigned TgtSumW = SignedErrW + 3;

  typedef logic signed [FirAccW-1:0] fir_acc_t;
  typedef logic signed [TgtAccW-1:0] tgt_acc_t;
  typedef logic signed [LmsProdW-1:0] lms_prod_t;
  typedef logic signed [LmsHalfW-1:0] lms_half_t;
  typedef logic signed [LmsSumW-1:0] lms_sum_t;
  typedef logic signed [SignedErrW-1:0] signed_err_t;
  typedef logic signed [TgtHalfW-1:0] tgt_half_t;
  typedef logic signed [TgtSumW-1:0] tgt_sum_t;
  typedef logic [SWR_TGT_TAPS-1:0][SWR_TGT_W-1:0] target_t;

  function automatic logic adapted(int tap);
    return tap != MainTap && tap != FixedTap;
  endfunction

  // copy of the error and window read by each tap: 0 and 1, 2 and 5, 6 and 7, 8 and 9
  function automatic int copy_of(int tap);
    return tap < 2 ? 0 : tap < 6 ? 1 : tap < 8 ? 2 : 3;
  endfunction

  // LOADS FROM THE BANK
  logic load;
  swr_bank_t load_bank;
  logic lms_en_q;
  logic tgt_en_q;
  logic [3:0] lms_shift_q;
  logic [3:0] tgt_shift_q;
  logic [SWR_SEQ_W-1:0] sos_seq_q;

  assign load = emit_ctl.valid && emit_ctl.bank_load;
  always_comb begin
    case (emit_ctl.bank)
      2'd1: load_bank = cfg_banks[1];
      2'd2: load_bank = cfg_banks[2];
      default: load_bank = cfg_banks[0];
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lms_en_q    <= 1'b0;
      tgt_en_q    <= 1'b0;
      lms_shift_q <= '0;
      tgt_shift_q <= '0;
    end else if (load) begin
      lms_en_q    <= load_bank.eq.lms_en;
      tgt_en_q    <= load_bank.eq.tgt_en;
      lms_shift_q <= load_bank.eq.lms_shift;
      tgt_shift_q <= load_bank.eq.tgt_shift;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sos_seq_q <= '0;
    else if (emit_ctl.valid && emit_ctl.sos) sos_seq_q <= emit_ctl.seq;
  end

  // GRADIENT PRODUCTS
  logic use_g1;
  logic [SWR_SEQ_W-1:0] seq_g1;
  logic [SWR_BANK_W-1:0] bank_g1;
  lms_prod_t [SWR_FIR_TAPS-1:0][SWR_LANES-1:0] lms_g1;
  signed_err_t [SWR_TGT_TAPS-1:0][SWR_LANES-1:0] tgt_g1;
  logic fb_use;
  logic [SWR_LANES+1:0] levels;

  assign fb_use = fb_ctl.valid && !fb_ctl.empty && !fb_ctl.servo && !fb_ctl.preamble &&
                  (fb_ctl.erase == '0);
  assign levels = {fb_ahat, fb_history};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      use_g1  <= 1'b0;
      seq_g1  <= '0;
      bank_g1 <= '0;
    end else begin
      use_g1 <= fb_use;
      if (fb_use) begin
        seq_g1  <= fb_ctl.seq;
        bank_g1 <= fb_ctl.bank;
      end
    end
  end

  // The gradient products load in every cycle, because the half sums read them
  // only after a used word, and an enable would reach every product register.
  always_ff @(posedge clk) begin
    for (int j = 0; j < SWR_FIR_TAPS; j++) begin
      for (int n = 0; n < SWR_LANES; n++) begin
        if (adapted(j)) begin
          lms_g1[j][n] <= lms_err[copy_of(j)][n] * $signed(lms_window[copy_of(j)][n+9-j]);
        end else begin
          lms_g1[j][n] <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fb_use) begin
      for (int i = 0; i < SWR_TGT_TAPS; i++) begin
        for (int n = 0; n < SWR_LANES; n++) begin
          tgt_g1[i][n] <= levels[n+1-i] ? SignedErrW'(fb_err[n]) : -SignedErrW'(fb_err[n]);
        end
      end
    end
  end

  // HALF SUMS
  logic use_g2;
  logic [SWR_SEQ_W-1:0] seq_g2;
  logic [SWR_BANK_W-1:0] bank_g2;
  lms_half_t [SWR_FIR_TAPS-1:0][1:0] lms_g2;
  tgt_half_t [SWR_TGT_TAPS-1:0][1:0] tgt_g2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      use_g2  <= 1'b0;
      seq_g2  <= '0;
      bank_g2 <= '0;
    end else begin
      use_g2  <= use_g1;
      seq_g2  <= seq_g1;
      bank_g2 <= bank_g1;
    end
  end

  always_ff @(posedge clk) begin
    if (use_g1) begin
      for (int h = 0; h < 2; h++) begin
        for (int j = 0; j < SWR_FIR_TAPS; j++) begin
          lms_g2[j][h] <= LmsHalfW'(lms_g1[j][4*h]) + LmsHalfW'(lms_g1[j][4*h+1]) +
                          LmsHalfW'(lms_g1[j][4*h+2]) + LmsHalfW'(lms_g1[j][4*h+3]);
        end
        for (int i = 0; i < SWR_TGT_TAPS; i++) begin
          tgt_g2[i][h] <= TgtHalfW'(tgt_g1[i][4*h]) + TgtHalfW'(tgt_g1[i][4*h+1]) +
                          TgtHalfW'(tgt_g1[i][4*h+2]) + TgtHalfW'(tgt_g1[i][4*h+3]);
        end
      end
    end
  end

  // TOTALS
  // The step shifts are applied here, a cycle ahead of the accumulators. They
  // change only at a bank load, and an update that straddles one is dropped
  // by its sequence number anyway.
  logic use_g3;
  logic [SWR_SEQ_W-1:0] seq_g3;
  logic [SWR_BANK_W-1:0] bank_g3;
  lms_sum_t [SWR_FIR_TAPS-1:0] lms_g3;
  tgt_sum_t [SWR_TGT_TAPS-1:0] tgt_g3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      use_g3  <= 1'b0;
      seq_g3  <= '0;
      bank_g3 <= '0;
    end else begin
      use_g3  <= use_g2;
      seq_g3  <= seq_g2;
      bank_g3 <= bank_g2;
    end
  end

  always_ff @(posedge clk) begin
    if (use_g2) begin
      for (int j = 0; j < SWR_FIR_TAPS; j++) begin
        lms_g3[j] <= (LmsSumW'(lms_g2[j][0]) + LmsSumW'(lms_g2[j][1])) >>> lms_shift_q;
      end
      for (int i = 0; i < SWR_TGT_TAPS; i++) begin
        tgt_g3[i] <= (TgtSumW'(tgt_g2[i][0]) + TgtSumW'(tgt_g2[i][1])) >>> tgt_shift_q;
      end
    end
  end

  // TAP ACCUMULATORS
  logic current;
  logic lms_upd;
  logic tgt_upd;
  fir_acc_t [SWR_FIR_TAPS-1:0] fir_acc_q;
  fir_acc_t [SWR_FIR_TAPS-1:0] fir_acc_upd;
  fir_acc_t [SWR_FIR_TAPS-1:0] fir_acc_d;

  // No update is made at the edge of a bank load, whatever bank the update belongs to.
  assign current = use_g3 && (seq_g3 == sos_seq_q) && !load;
  assign lms_upd = current && lms_en_q;
  assign tgt_upd = current && tgt_en_q;

  always_comb begin
    for (int j = 0; j < SWR_FIR_TAPS; j++) begin
      logic signed [FirAccW:0] next;
      next = (FirAccW + 1)'(fir_acc_q[j]) - (FirAccW + 1)'(lms_g3[j]);
      if (!lms_upd || !adapted(j)) fir_acc_upd[j] = fir_acc_q[j];
      else if (next > (2 ** (FirAccW - 1)) - 1) fir_acc_upd[j] = {1'b0, {(FirAccW - 1) {1'b1}}};
      else if (next < -(2 ** (FirAccW - 1))) fir_acc_upd[j] = {1'b1, {(FirAccW - 1) {1'b0}}};
      else fir_acc_upd[j] = FirAccW'(next);
    end
  end

  always_comb begin
    for (int j = 0; j < SWR_FIR_TAPS; j++) begin
      if (load) fir_acc_d[j] = FirAccW'(signed'(load_bank.eq.fir[j])) <<< 12;
      else fir_acc_d[j] = fir_acc_upd[j];
      state_coef_next[j] = fir_acc_d[j][FirAccW-1-:SWR_FIR_W];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fir_acc_q <= '0;
    else fir_acc_q <= fir_acc_d;
  end

  // TARGET ACCUMULATORS, ONE SET PER BANK
  tgt_acc_t [SWR_BANKS-1:0][SWR_TGT_TAPS-1:0] tgt_acc_q;
  tgt_acc_t [SWR_TGT_TAPS-1:0] tgt_acc_upd;
  target_t tgt_before;
  target_t tgt_after;

  // The accumulators of the update's bank are selected a cycle ahead from their
  // next values, so the update starts from a register. bank_g3 follows bank_g2
  // in every cycle, which keeps the copy equal to the selected bank.
  tgt_acc_t [SWR_BANKS-1:0][SWR_TGT_TAPS-1:0] tgt_acc_d;
  tgt_acc_t [SWR_TGT_TAPS-1:0] tgt_acc_g3;

  always_comb begin
    for (int i = 0; i < SWR_TGT_TAPS; i++) begin
      logic signed [TgtAccW:0] next;
      next = (TgtAccW + 1)'(tgt_acc_g3[i]) + (TgtAccW + 1)'(tgt_g3[i]);
      if (next > (2 ** (TgtAccW - 1)) - 1) tgt_acc_upd[i] = {1'b0, {(TgtAccW - 1) {1'b1}}};
      else if (next < -(2 ** (TgtAccW - 1))) tgt_acc_upd[i] = {1'b1, {(TgtAccW - 1) {1'b0}}};
      else tgt_acc_upd[i] = TgtAccW'(next);
      tgt_before[i] = tgt_acc_g3[i][TgtAccW-1-:SWR_TGT_W];
      tgt_after[i]  = tgt_acc_upd[i][TgtAccW-1-:SWR_TGT_W];
    end
  end

  always_comb begin
    tgt_acc_d = tgt_acc_q;
    for (int b = 0; b < SWR_BANKS; b++) begin
      if (load && emit_ctl.bank == SWR_BANK_W'(b)) begin
        for (int i = 0; i < SWR_TGT_TAPS; i++) begin
          tgt_acc_d[b][i] = TgtAccW'(signed'(load_bank.eq.tgt[i])) <<< 10;
        end
      end else if (tgt_upd && bank_g3 == SWR_BANK_W'(b)) begin
        tgt_acc_d[b] = tgt_acc_upd;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tgt_acc_q  <= '0;
      tgt_acc_g3 <= '0;
    end else begin
      tgt_acc_q <= tgt_acc_d;
      case (bank_g2)
        2'd1: tgt_acc_g3 <= tgt_acc_d[1];
        2'd2: tgt_acc_g3 <= tgt_acc_d[2];
        default: tgt_acc_g3 <= tgt_acc_d[0];
      endcase
    end
  end

  always_comb begin
    for (int b = 0; b < SWR_BANKS; b++) begin
      for (int i = 0; i < SWR_TGT_TAPS; i++) begin
        state_target[b][i] = tgt_acc_q[b][i][TgtAccW-1-:SWR_TGT_W];
      end
    end
  end

  // The update changes a bank's target only through the cut-down value, so compare that.
  swr_tgt_upd_t tgt_out_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tgt_out_q <= '0;
    end else begin
      tgt_out_q.valid <= tgt_upd && (tgt_after != tgt_before);
      if (tgt_upd) begin
        tgt_out_q.bank <= bank_g3;
        tgt_out_q.tgt  <= tgt_after;
      end
    end
  end

  assign eq_ddnp_tgt = tgt_out_q;

  // CLASS ESTIMATES, ONE SET PER BANK
  logic [SWR_BANKS-1:0][SWR_LTS_CLASSES-1:0][SWR_LTS_W-1:0] est_q;
  logic [SWR_BANKS-1:0][SWR_LTS_CLASSES-1:0][SWR_LTS_W-1:0] est_d;

  always_comb begin
    est_d = est_q;
    for (int b = 0; b < SWR_BANKS; b++) begin
      if (load && emit_ctl.bank == SWR_BANK_W'(b)) est_d[b] = load_bank.lts.est;
      else if (lts_eq_est.valid && lts_eq_est.bank == SWR_BANK_W'(b)) est_d[b] = lts_eq_est.est;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) est_q <= '0;
    else est_q <= est_d;
  end

  assign state_estimate_next = est_d;

  // KERNEL CORRECTION AND ITS TABLE, ONE PER BANK
  logic [SWR_BANKS-1:0][SWR_LTS_TAPS-1:0][SWR_LTS_KERNEL_W-1:0] kernel_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kernel_q <= '0;
    end else begin
      for (int b = 0; b < SWR_BANKS; b++) begin
        if (load && emit_ctl.bank == SWR_BANK_W'(b)) kernel_q[b] <= load_bank.lts.kernel;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < SWR_BANKS; b++) begin
      for (int n = 0; n < SWR_LTS_TAPS; n++) begin
        for (int c = 0; c < SWR_LTS_CLASSES; c++) begin
          state_table[b][n][c] <= SWR_EQ_KE_W'($signed(kernel_q[b][n])) *
              SWR_EQ_KE_W'($signed(est_q[b][c]));
        end
      end
    end
  end

  // SNAPSHOT ON THE CLOSE
  swr_snap_hdr_t snap_hdr_q;
  swr_eq_snap_t  snap_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_hdr_q <= '0;
      snap_q     <= '0;
    end else begin
      snap_hdr_q.valid <= emit_ctl.valid && emit_ctl.close && emit_ctl.snap_en;
      if (emit_ctl.valid && emit_ctl.close && emit_ctl.snap_en) begin
        snap_hdr_q.seq  <= emit_ctl.seq;
        snap_hdr_q.bank <= emit_ctl.bank;
        snap_q.fir      <= emit_coef;
        case (emit_ctl.bank)
          2'd1: snap_q.tgt <= state_target[1];
          2'd2: snap_q.tgt <= state_target[2];
          default: snap_q.tgt <= state_target[0];
        endcase
      end
    end
  end

  assign eq_cfg_snap_hdr = snap_hdr_q;
  assign eq_cfg_snap = snap_q;

  // Reserved bank fields, the other units' blocks and most stream markers are not read here.
  logic unused_ctl;
  assign unused_ctl = ^{emit_ctl, fb_ctl};

  logic unused_bank;
  assign unused_bank = ^{load_bank.id, load_bank.fe, load_bank.itr, load_bank.eq.rsvd0,
                         load_bank.eq.rsvd1, load_bank.det, load_bank.ddnp, load_bank.lts.rsvd,
                         load_bank.lts.en, load_bank.lts.shift, load_bank.tad, load_bank.mon};

endmodule
