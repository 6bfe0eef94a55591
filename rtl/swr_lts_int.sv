// Transition-shift loop integrator: steps, accumulators, reports and snapshot.
module swr_lts_int
  import swr_pkg::*;
  import swr_lts_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             corr_int_marked_u1,
    input  swr_lts_marker_t                  corr_int_mark_u1,
    input  swr_lts_sums_t                    corr_int_total_u1,
    output logic                             int_lts_landing_u2,  // new estimates at this edge
    output logic            [SWR_BANK_W-1:0] int_lts_bank_u2,
    output swr_lts_est_t                     int_lts_est_u2,
    output swr_lts_upd_t                     lts_ddnp_est,
    output swr_lts_upd_t                     lts_cfg_est,
    output swr_snap_hdr_t                    lts_cfg_snap_hdr,
    output swr_lts_snap_t                    lts_cfg_snap,
    output swr_close_t                       lts_cfg_done
);

  localparam int unsigned AccW = SWR_LTS_ACC_W;
  localparam int unsigned DeltaW = SWR_LTS_D_W;
  localparam int unsigned StepW = DeltaW + 1;
  localparam int unsigned SumW = StepW + 1;

  typedef logic signed [AccW-1:0] acc_t;

  typedef enum logic [1:0] {
    HighZero,
    HighMinusOne,
    HighAbove,
    HighBelow
  } step_high_t;

  function automatic acc_t sat_acc(input logic signed [SumW-1:0] value);
    if (value > SumW'(2 ** (AccW - 1) - 1)) begin
      return acc_t'(2 ** (AccW - 1) - 1);
    end
    if (value < -SumW'(2 ** (AccW - 1))) begin
      return acc_t'(-(2 ** (AccW - 1)));
    end
    return acc_t'(value);
  endfunction

  // U1: STEP OF EACH CLASS
  // The run-2 mean is taken out of the step rather than the accumulator, so the
  // accumulator update is a single add and back-to-back window ends need no bypass.
  // D[c] - floor((D[1] + D[5] + p) / 2) is formed as (2 D[c] - D[1] - D[5] + 1 - p) >>> 1,
  // which is one carry-save sum in place of two adds in series.
  logic loop_en;
  logic step_u1;
  logic load_u1;
  logic signed [DeltaW-1:0] delta_d[SWR_LTS_CLASSES];
  logic round_up;  // alternates the rounding of odd run-2 sums
  logic run2_odd;
  acc_t loaded_d[SWR_LTS_CLASSES];
  logic step_u2;
  logic load_u2;
  logic close_u2;
  logic snap_u2;
  logic [SWR_SEQ_W-1:0] seq_u2;
  logic [SWR_BANK_W-1:0] bank_u2;
  // The step is kept as its low AccW bits and the class of the bits above them
  // (zero, minus one, positive, below minus one). With the accumulator in its
  // range, that class decides whether the sum saturates, so U2 needs no carry
  // above AccW bits.
  logic [AccW-1:0] step_low_u2[SWR_LTS_CLASSES];
  step_high_t step_high_u2[SWR_LTS_CLASSES];
  acc_t loaded_u2[SWR_LTS_CLASSES];

  // A load word brings no transitions, so its step is zero whatever the gain, and
  // the gain in force can be used for every word.
  assign step_u1 = corr_int_marked_u1 && corr_int_mark_u1.window_end;
  assign load_u1 = corr_int_marked_u1 && corr_int_mark_u1.load;

  always_comb begin
    logic signed [SWR_LTS_W:0] run2_sum;
    for (int c = 0; c < SWR_LTS_CLASSES; c++) begin
      delta_d[c] = $signed(corr_int_total_u1[c]);
    end
    run2_odd = delta_d[1][0] ^ delta_d[5][0];
    run2_sum = (SWR_LTS_W + 1)'($signed(corr_int_mark_u1.est[1])) +
        (SWR_LTS_W + 1)'($signed(corr_int_mark_u1.est[5]));
    for (int c = 0; c < SWR_LTS_CLASSES; c++) begin
      if (corr_int_mark_u1.en) begin
        loaded_d[c] =
            sat_acc((SumW'($signed(corr_int_mark_u1.est[c])) <<< 16) - (SumW'(run2_sum) <<< 15));
      end else begin
        loaded_d[c] = acc_t'($signed(corr_int_mark_u1.est[c])) <<< 16;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_en  <= 1'b0;
      round_up <= 1'b0;
      step_u2  <= 1'b0;
      load_u2  <= 1'b0;
    end else begin
      step_u2 <= step_u1;
      load_u2 <= load_u1;
      if (load_u1) begin
        loop_en  <= corr_int_mark_u1.en;
        round_up <= 1'b0;
      end else if (step_u1 && loop_en && run2_odd) begin
        round_up <= !round_up;
      end
    end
  end

  // The sum is reduced to two words, and its carry chain is cut in six segments
  // of six to eight bits, each above the first formed for both carries in. The
  // three low segments hold the low AccW bits of the step, the three upper ones
  // its high class, whose zero and all-ones tests are made on both forms. Bit 0
  // of the sum is dropped by the halving.
  localparam int unsigned Seg1 = 9;
  localparam int unsigned Seg2 = 17;
  localparam int unsigned Seg3 = AccW + 1;
  localparam int unsigned Seg4 = 31;
  localparam int unsigned Seg5 = 38;

  logic [SWR_LTS_CLASSES-1:0][AccW-1:0] step_low_d;
  step_high_t [SWR_LTS_CLASSES-1:0] step_high_d;
  // kept apart, or synthesis folds the selects back into one chain
  (* keep *) logic [Seg1-1:0] part0[SWR_LTS_CLASSES];
  (* keep *) logic [Seg2-Seg1:0] part1[SWR_LTS_CLASSES][2];
  (* keep *) logic [Seg3-Seg2:0] part2[SWR_LTS_CLASSES][2];
  (* keep *) logic [Seg4-Seg3:0] part3[SWR_LTS_CLASSES][2];
  (* keep *) logic [Seg5-Seg4:0] part4[SWR_LTS_CLASSES][2];
  (* keep *) logic [SumW-Seg5:0] part5[SWR_LTS_CLASSES][2];

  always_comb begin
    logic [SumW-1:0] doubled;
    logic [SumW-1:0] first;
    logic [SumW-1:0] second;
    logic [SumW-1:1] sum;
    logic [SumW-1:1] carry;
    logic [4:0] carry_out;  // out of segments 0 to 4
    logic [1:0] zero3;
    logic [1:0] ones3;
    logic [1:0] zero4;
    logic [1:0] ones4;
    logic [1:0] zero5;
    logic [1:0] ones5;
    for (int c = 0; c < SWR_LTS_CLASSES; c++) begin
      // 2 D[c] + ~D[1] + ~D[5] + 2 + (1 - p), with 1 - p in the free low bit, and
      // the 2 entering as one at bit 1
      doubled = (SumW'(delta_d[c]) << 1) | SumW'(!round_up);
      first = ~SumW'(delta_d[1]);
      second = ~SumW'(delta_d[5]);
      sum = doubled[SumW-1:1] ^ first[SumW-1:1] ^ second[SumW-1:1];
      carry = (doubled[SumW-2:0] & first[SumW-2:0]) | (doubled[SumW-2:0] & second[SumW-2:0]) |
          (first[SumW-2:0] & second[SumW-2:0]);
      part0[c] = Seg1'(sum[Seg1-1:1]) + Seg1'(carry[Seg1-1:1]) + Seg1'(1);
      for (int k = 0; k < 2; k++) begin
        part1[c][k] = (Seg2 - Seg1 + 1)'(sum[Seg2-1:Seg1]) +
            (Seg2 - Seg1 + 1)'(carry[Seg2-1:Seg1]) + (Seg2 - Seg1 + 1)'(k);
        part2[c][k] = (Seg3 - Seg2 + 1)'(sum[Seg3-1:Seg2]) +
            (Seg3 - Seg2 + 1)'(carry[Seg3-1:Seg2]) + (Seg3 - Seg2 + 1)'(k);
        part3[c][k] = (Seg4 - Seg3 + 1)'(sum[Seg4-1:Seg3]) +
            (Seg4 - Seg3 + 1)'(carry[Seg4-1:Seg3]) + (Seg4 - Seg3 + 1)'(k);
        part4[c][k] = (Seg5 - Seg4 + 1)'(sum[Seg5-1:Seg4]) +
            (Seg5 - Seg4 + 1)'(carry[Seg5-1:Seg4]) + (Seg5 - Seg4 + 1)'(k);
        part5[c][k] = (SumW - Seg5 + 1)'(sum[SumW-1:Seg5]) +
            (SumW - Seg5 + 1)'(carry[SumW-1:Seg5]) + (SumW - Seg5 + 1)'(k);
        zero3[k] = part3[c][k][Seg4-Seg3-1:0] == '0;
        ones3[k] = part3[c][k][Seg4-Seg3-1:0] == '1;
        zero4[k] = part4[c][k][Seg5-Seg4-1:0] == '0;
        ones4[k] = part4[c][k][Seg5-Seg4-1:0] == '1;
        zero5[k] = part5[c][k][SumW-Seg5-1:0] == '0;
        ones5[k] = part5[c][k][SumW-Seg5-1:0] == '1;
      end
      carry_out[0] = part0[c][Seg1-1];
      carry_out[1] = part1[c][carry_out[0]][Seg2-Seg1];
      carry_out[2] = part2[c][carry_out[1]][Seg3-Seg2];
      carry_out[3] = part3[c][carry_out[2]][Seg4-Seg3];
      carry_out[4] = part4[c][carry_out[3]][Seg5-Seg4];
      step_low_d[c] = {
        part2[c][carry_out[1]][Seg3-Seg2-1:0],
        part1[c][carry_out[0]][Seg2-Seg1-1:0],
        part0[c][Seg1-2:0]
      };
      if (!loop_en || (zero3[carry_out[2]] && zero4[carry_out[3]] && zero5[carry_out[4]])) begin
        step_high_d[c] = HighZero;
      end else if (ones3[carry_out[2]] && ones4[carry_out[3]] && ones5[carry_out[4]]) begin
        step_high_d[c] = HighMinusOne;
      end else if (!part5[c][carry_out[4]][SumW-Seg5-1]) begin
        step_high_d[c] = HighAbove;
      end else begin
        step_high_d[c] = HighBelow;
      end
      if (!loop_en) step_low_d[c] = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (step_u1 || load_u1) begin
      close_u2  <= corr_int_mark_u1.close;
      snap_u2   <= corr_int_mark_u1.snap_en;
      seq_u2    <= corr_int_mark_u1.seq;
      bank_u2   <= corr_int_mark_u1.bank;
      loaded_u2 <= loaded_d;
      for (int c = 0; c < SWR_LTS_CLASSES; c++) begin
        step_low_u2[c]  <= step_low_d[c];
        step_high_u2[c] <= step_high_d[c];
      end
    end
  end

  // U2: ACCUMULATE
  // For a high class of zero or minus one, the sum of the accumulator and the low
  // bits is at least 2^(AccW-1) exactly when their carry out beats the
  // accumulator's sign, or ties it with the top bit of the sum set.
  localparam int unsigned AccLowW = AccW / 2;
  localparam acc_t AccMax = acc_t'(2 ** (AccW - 1) - 1);
  localparam acc_t AccMin = acc_t'(-(2 ** (AccW - 1)));

  acc_t                          acc      [SWR_LTS_CLASSES];
  acc_t                          acc_next [SWR_LTS_CLASSES];
  swr_lts_est_t                  next_est;
  (* keep *)logic         [     AccLowW:0] acc_low  [SWR_LTS_CLASSES];
  (* keep *)logic         [AccW-AccLowW:0] acc_high [SWR_LTS_CLASSES] [2];

  always_comb begin
    logic [AccW:0] total;
    logic above;
    for (int c = 0; c < SWR_LTS_CLASSES; c++) begin
      acc_low[c] = (AccLowW + 1)'(acc[c][AccLowW-1:0]) +
          (AccLowW + 1)'(step_low_u2[c][AccLowW-1:0]);
      acc_high[c][0] = (AccW - AccLowW + 1)'(acc[c][AccW-1:AccLowW]) +
          (AccW - AccLowW + 1)'(step_low_u2[c][AccW-1:AccLowW]);
      acc_high[c][1] = (AccW - AccLowW + 1)'(acc[c][AccW-1:AccLowW]) +
          (AccW - AccLowW + 1)'(step_low_u2[c][AccW-1:AccLowW]) + (AccW - AccLowW + 1)'(1);
      total = {acc_high[c][acc_low[c][AccLowW]], acc_low[c][AccLowW-1:0]};
      above = (total[AccW] && !acc[c][AccW-1]) || (total[AccW] == acc[c][AccW-1] && total[AccW-1]);
      if (load_u2) begin
        acc_next[c] = loaded_u2[c];
      end else if (!step_u2) begin
        acc_next[c] = acc[c];
      end else begin
        case (step_high_u2[c])
          HighZero: acc_next[c] = above ? AccMax : acc_t'(total[AccW-1:0]);
          HighMinusOne: acc_next[c] = above ? acc_t'(total[AccW-1:0]) : AccMin;
          HighAbove: acc_next[c] = AccMax;
          default: acc_next[c] = AccMin;
        endcase
      end
      next_est[c] = SWR_LTS_W'(acc_next[c] >>> 16);
    end
  end

  // The estimates are readable from reset on, so the accumulators are reset too
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < SWR_LTS_CLASSES; c++) begin
        acc[c] <= '0;
      end
    end else if (load_u2 || step_u2) begin
      acc <= acc_next;
    end
  end

  assign int_lts_landing_u2 = load_u2 || (step_u2 && loop_en);
  assign int_lts_bank_u2    = bank_u2;
  assign int_lts_est_u2     = next_est;

  // REPORTS
  // The reported estimates are held apart from the accumulators, which a load of
  // the next bank changes before that bank's first report.
  logic landed;
  logic reported;
  logic [SWR_BANK_W-1:0] landed_bank;
  swr_lts_est_t report_est;
  swr_lts_est_t snap_est;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      landed           <= 1'b0;
      reported         <= 1'b0;
      landed_bank      <= '0;
      report_est       <= '0;
      snap_est         <= '0;
      lts_cfg_snap_hdr <= '0;
      lts_cfg_done     <= '0;
    end else begin
      landed                 <= step_u2 && loop_en;
      reported               <= reported || (step_u2 && loop_en);
      lts_cfg_snap_hdr.valid <= step_u2 && close_u2 && snap_u2;
      lts_cfg_done.valid     <= step_u2 && close_u2;
      if (step_u2 && loop_en) begin
        landed_bank <= bank_u2;
        report_est  <= next_est;
      end
      if (step_u2) begin
        lts_cfg_snap_hdr.seq  <= seq_u2;
        lts_cfg_snap_hdr.bank <= bank_u2;
        lts_cfg_done.seq      <= seq_u2;
        lts_cfg_done.bank     <= bank_u2;
        snap_est              <= next_est;
      end
    end
  end

  assign lts_ddnp_est.valid = landed;
  assign lts_ddnp_est.bank  = landed_bank;
  assign lts_ddnp_est.est   = report_est;
  assign lts_cfg_est.valid  = reported;
  assign lts_cfg_est.bank   = landed_bank;
  assign lts_cfg_est.est    = report_est;
  assign lts_cfg_snap.est   = snap_est;

  // The totals arrive scaled by the gain shift, so its field is not read here.
  logic unused_shift;
  assign unused_shift = ^corr_int_mark_u1.shift;

endmodule
