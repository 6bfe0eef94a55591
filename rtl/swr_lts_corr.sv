// Transition-shift loop, stages 3 to 6: correlation with the kernel and window sums.
module swr_lts_corr
  import swr_pkg::*;
  import swr_lts_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               err_corr_valid_l3,
    input  swr_lts_marker_t                    err_corr_mark_l3,
    input  swr_lts_errs_t   [SWR_LTS_TAPS-1:0] err_corr_err_l3,
    input  logic            [SWR_LTS_ERRS-1:0] err_corr_live_l3,
    input  swr_lts_edges_t                     err_corr_edges_l3,
    input  swr_lts_kernel_t [   SWR_LANES-1:0] err_corr_tap_l3,
    output logic                               corr_int_marked_u1,
    output swr_lts_marker_t                    corr_int_mark_u1,
    output swr_lts_sums_t                      corr_int_total_u1
);

  localparam int unsigned ZW = SWR_LTS_Z_W;
  localparam int unsigned PsumW = SWR_LTS_PSUM_W;
  localparam int unsigned SW = SWR_LTS_S_W;

  // L3: KERNEL PRODUCTS
  // Lane l's transition is into error entry l+1, so its kernel spans entries l to l+3.
  // Each lane multiplies by its own copy of the kernel, which carries the sign of
  // its transition, so the gradient stage needs no negation. The kernel taps lie
  // within +-1152, so their negations fit the same width. The errors are split in
  // halves, whose products are registered apart and added in L4, so each
  // multiply is short.
  localparam int unsigned ErrLowW = SWR_LTS_ERR_W / 2;
  localparam int unsigned HighProdW = SWR_LTS_H_W + SWR_LTS_ERR_W - ErrLowW;
  localparam int unsigned LowProdW = SWR_LTS_H_W + ErrLowW + 1;

  logic valid_l4;
  swr_lts_marker_t mark_l4;
  logic signed [HighProdW-1:0] he_high_l4[SWR_LANES][SWR_LTS_TAPS];
  logic signed [LowProdW-1:0] he_low_l4[SWR_LANES][SWR_LTS_TAPS];
  logic [SWR_LANES-1:0] used_l4;
  logic [SWR_LANES-1:0][SWR_LTS_CLASSES-1:0] class_l4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_l4 <= 1'b0;
    end else begin
      valid_l4 <= err_corr_valid_l3;
    end
  end

  always_ff @(posedge clk) begin
    logic [SWR_LTS_ERR_W-1:0] err;
    if (err_corr_valid_l3) begin
      mark_l4 <= err_corr_mark_l3;
      for (int l = 0; l < SWR_LANES; l++) begin
        used_l4[l]  <= err_corr_edges_l3.used[l] && (err_corr_live_l3[l+:SWR_LTS_TAPS] == '1);
        class_l4[l] <= SWR_LTS_CLASSES'(1) << err_corr_edges_l3.klass[l];
        for (int n = 0; n < SWR_LTS_TAPS; n++) begin
          err = err_corr_err_l3[n][l+n];
          he_high_l4[l][n] <= HighProdW'($signed(
              err_corr_tap_l3[l][n]
          )) * HighProdW'($signed(
              err[SWR_LTS_ERR_W-1:ErrLowW]
          ));
          he_low_l4[l][n] <= LowProdW'($signed(
              err_corr_tap_l3[l][n]
          )) * LowProdW'($signed(
              {1'b0, err[ErrLowW-1:0]}
          ));
        end
      end
    end
  end

  // L4: GRADIENT OF EACH TRANSITION
  // The eight products of a lane are reduced to two words and added in halves,
  // the upper one formed for both carries in and kept apart as in L5.
  localparam int unsigned GradLowW = ZW / 2;
  localparam int unsigned GradHighW = ZW - GradLowW;

  typedef logic [ZW-1:0] word_t;

  // Carry-save step: the sum and the shifted carry of three words
  function automatic logic [1:0][ZW-1:0] reduce(word_t a, word_t b, word_t c);
    return {((a & b) | (a & c) | (b & c)) << 1, a ^ b ^ c};
  endfunction

  logic valid_l5;
  swr_lts_marker_t mark_l5;
  logic signed [ZW-1:0] grad_l5[SWR_LANES];
  logic [SWR_LANES-1:0][SWR_LTS_CLASSES-1:0] class_l5;
  (* keep *) logic [GradLowW:0] grad_low[SWR_LANES];
  (* keep *) logic [GradHighW-1:0] grad_high[SWR_LANES][2];

  always_comb begin
    word_t term[8];
    logic [1:0][ZW-1:0] first;
    logic [1:0][ZW-1:0] second;
    logic [1:0][ZW-1:0] third;
    logic [1:0][ZW-1:0] fourth;
    logic [1:0][ZW-1:0] fifth;
    logic [1:0][ZW-1:0] last;
    for (int l = 0; l < SWR_LANES; l++) begin
      for (int n = 0; n < SWR_LTS_TAPS; n++) begin
        term[2*n]   = ZW'(he_high_l4[l][n]) <<< ErrLowW;
        term[2*n+1] = ZW'(he_low_l4[l][n]);
      end
      first = reduce(term[0], term[1], term[2]);
      second = reduce(term[3], term[4], term[5]);
      third = reduce(first[0], first[1], second[0]);
      fourth = reduce(second[1], term[6], term[7]);
      fifth = reduce(third[0], third[1], fourth[0]);
      last = reduce(fifth[0], fifth[1], fourth[1]);
      grad_low[l] = (GradLowW + 1)'(last[0][GradLowW-1:0]) + (GradLowW + 1)'(last[1][GradLowW-1:0]);
      grad_high[l][0] = last[0][ZW-1:GradLowW] + last[1][ZW-1:GradLowW];
      grad_high[l][1] = last[0][ZW-1:GradLowW] + last[1][ZW-1:GradLowW] + GradHighW'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_l5 <= 1'b0;
    end else begin
      valid_l5 <= valid_l4;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_l4) begin
      mark_l5  <= mark_l4;
      class_l5 <= class_l4;
      for (int l = 0; l < SWR_LANES; l++) begin
        if (!used_l4[l]) begin
          grad_l5[l] <= '0;
        end else begin
          grad_l5[l] <= {grad_high[l][grad_low[l][GradLowW]], grad_low[l][GradLowW-1:0]};
        end
      end
    end
  end

  // L5: PARTIAL SUMS PER CLASS
  // Each lane's gradient is masked by its one-hot class, and the four masked values
  // of a half are reduced to two words. Their carry chain is cut in halves, the
  // upper one formed for both carries in. The halves are kept apart, because
  // synthesis would otherwise fold the select back into one chain of PsumW bits.
  localparam int unsigned PsumLowW = PsumW / 2;
  localparam int unsigned PsumHighW = PsumW - PsumLowW;

  logic valid_l6;
  swr_lts_marker_t mark_l6;
  logic signed [PsumW-1:0] psum_l6[SWR_LTS_CLASSES][2];
  (* keep *) logic [PsumLowW:0] psum_low[SWR_LTS_CLASSES][2];
  (* keep *) logic [PsumHighW-1:0] psum_high[SWR_LTS_CLASSES][2][2];

  always_comb begin
    logic [PsumW-1:0] masked  [4];
    logic [PsumW-1:0] sum_a;
    logic [PsumW-1:0] carry_a;
    logic [PsumW-1:0] sum_b;
    logic [PsumW-1:0] carry_b;
    for (int c = 0; c < SWR_LTS_CLASSES; c++) begin
      for (int h = 0; h < 2; h++) begin
        for (int l = 0; l < 4; l++) begin
          masked[l] = class_l5[4*h+l][c] ? PsumW'(grad_l5[4*h+l]) : '0;
        end
        sum_a = masked[0] ^ masked[1] ^ masked[2];
        carry_a = ((masked[0] & masked[1]) | (masked[0] & masked[2]) |
                   (masked[1] & masked[2])) << 1;
        sum_b = sum_a ^ carry_a ^ masked[3];
        carry_b = ((sum_a & carry_a) | (sum_a & masked[3]) | (carry_a & masked[3])) << 1;
        psum_low[c][h] = (PsumLowW + 1)'(sum_b[PsumLowW-1:0]) +
            (PsumLowW + 1)'(carry_b[PsumLowW-1:0]);
        psum_high[c][h][0] = sum_b[PsumW-1:PsumLowW] + carry_b[PsumW-1:PsumLowW];
        psum_high[c][h][1] = sum_b[PsumW-1:PsumLowW] + carry_b[PsumW-1:PsumLowW] + PsumHighW'(1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_l6 <= 1'b0;
    end else begin
      valid_l6 <= valid_l5;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_l5) begin
      mark_l6 <= mark_l5;
      for (int c = 0; c < SWR_LTS_CLASSES; c++) begin
        for (int h = 0; h < 2; h++) begin
          psum_l6[c][h] <= {
            psum_high[c][h][psum_low[c][h][PsumLowW]], psum_low[c][h][PsumLowW-1:0]
          };
        end
      end
    end
  end

  // L6: WINDOW SUMS
  // The three terms are reduced to two and added in halves as in L5.
  localparam int unsigned SumLowW = SW / 2;
  localparam int unsigned SumHighW = SW - SumLowW;

  logic signed [SW-1:0] window_sum[SWR_LTS_CLASSES];
  logic signed [SW-1:0] total_d[SWR_LTS_CLASSES];
  (* keep *) logic [SumLowW:0] total_low[SWR_LTS_CLASSES];
  (* keep *) logic [SumHighW-1:0] total_high[SWR_LTS_CLASSES][2];

  always_comb begin
    logic [SW-1:0] first;
    logic [SW-1:0] second;
    logic [SW-1:0] sum;
    logic [SW-1:0] carry;
    for (int c = 0; c < SWR_LTS_CLASSES; c++) begin
      first = SW'(psum_l6[c][0]);
      second = SW'(psum_l6[c][1]);
      sum = window_sum[c] ^ first ^ second;
      carry = ((window_sum[c] & first) | (window_sum[c] & second) | (first & second)) << 1;
      total_low[c] = (SumLowW + 1)'(sum[SumLowW-1:0]) + (SumLowW + 1)'(carry[SumLowW-1:0]);
      total_high[c][0] = sum[SW-1:SumLowW] + carry[SW-1:SumLowW];
      total_high[c][1] = sum[SW-1:SumLowW] + carry[SW-1:SumLowW] + SumHighW'(1);
      total_d[c] = {total_high[c][total_low[c][SumLowW]], total_low[c][SumLowW-1:0]};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < SWR_LTS_CLASSES; c++) begin
        window_sum[c] <= '0;
      end
      corr_int_marked_u1 <= 1'b0;
    end else begin
      corr_int_marked_u1 <= valid_l6 && (mark_l6.window_end || mark_l6.load);
      if (valid_l6) begin
        for (int c = 0; c < SWR_LTS_CLASSES; c++) begin
          window_sum[c] <= (mark_l6.window_end || mark_l6.load) ? '0 : total_d[c];
        end
      end
    end
  end

  // The totals leave scaled by the integrator's gain, 2^(10 - shift), so U1 has
  // no shifter. The shift in force when a word reaches U1 is followed here from
  // the load markers that the integrator takes it from.
  logic [3:0] gain_shift_q;
  logic [3:0] gain_shift;

  assign gain_shift = (corr_int_marked_u1 && corr_int_mark_u1.load) ?
      corr_int_mark_u1.shift : gain_shift_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) gain_shift_q <= '0;
    else gain_shift_q <= gain_shift;
  end

  always_ff @(posedge clk) begin
    if (valid_l6) begin
      corr_int_mark_u1 <= mark_l6;
      for (int c = 0; c < SWR_LTS_CLASSES; c++) begin
        corr_int_total_u1[c] <= (SWR_LTS_D_W'(total_d[c]) <<< 10) >>> gain_shift;
      end
    end
  end

  // The signs of the transitions come with the kernel copies.
  logic unused_rising;
  assign unused_rising = ^err_corr_edges_l3.rising;

endmodule
