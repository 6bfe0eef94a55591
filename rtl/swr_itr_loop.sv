// Timing-loop filter: tracking error from the returned words and the phase and frequency updates.
module swr_itr_loop
  import swr_pkg::*;
  import swr_itr_pkg::*;
(
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic                                             seq_loop_zps,
    input  swr_itr_bit_t                                     nco_preamble_end,
    input  swr_y_t       [       SWR_LANES-1:0]              eq_loop_y,
    input  swr_e_t       [       SWR_LANES-1:0]              eq_loop_err,
    input  logic                                             sync_fb_take,
    input  logic                                             sync_fb_use,
    input  swr_itr_bit_t                                     sync_fb_bit,
    input  logic                                             acq_loop_valid,
    input  logic signed  [                 1:0][SWR_Z_W+2:0] acq_loop_group,
    input  logic                                             acq_loop_fine_valid,
    input  logic signed  [SWR_ITR_FINE_D_W-1:0]              acq_loop_fine_phase,
    input  logic signed  [SWR_ITR_FINE_F_W-1:0]              acq_loop_fine_freq,
    input  logic         [                 3:0]              par_acq_kp,
    input  logic         [                 3:0]              par_acq_ki,
    input  logic         [                 3:0]              par_trk_kp,
    input  logic         [                 3:0]              par_trk_ki,
    output logic signed  [   SWR_ITR_UPD_W-1:0]              loop_nco_phase_pre,
    output logic signed  [   SWR_ITR_UPD_W-1:0]              loop_nco_phase_trk,
    output logic signed  [   SWR_ITR_UPD_W-1:0]              loop_nco_freq_pre,
    output logic signed  [   SWR_ITR_UPD_W-1:0]              loop_nco_freq_trk
);

  localparam int unsigned ProdW = SWR_E_W + SWR_Y_W;
  localparam int unsigned TermW = ProdW + 1;
  localparam int unsigned SumW = TermW + 3;
  localparam int unsigned PreGp = 14;
  localparam int unsigned PreGi = 16;
  localparam int unsigned TrkGp = 14;
  localparam int unsigned TrkGi = 16;

  typedef logic signed [ProdW-1:0] prod_t;
  typedef logic signed [TermW-1:0] term_t;
  typedef logic signed [SumW-1:0] sum_t;
  typedef logic signed [SWR_ITR_UPD_W-1:0] upd_t;

  // PRODUCTS AND TERMS
  // The err * err products of err(k-1) * level(k) - err(k) * level(k-1) cancel, which
  // leaves err(k-1) * y(k) - err(k) * y(k-1). A term is dropped when an error of bits
  // k-2 to k+1 is large, because such an error follows a wrong tentative decision and
  // the terms around one have a mean of one sign. The screen reads err(k+1), so a word
  // carries the terms of its bits -1 to 6. The word leaves the input port through a
  // register alone, which keeps a multiply off the port's share of the cycle.
  localparam int unsigned Held = 3;
  localparam int unsigned ErrSpan = SWR_LANES + Held;  // bits 8w-3 to 8w+7
  localparam int unsigned YSpan = SWR_LANES + Held - 1;  // bits 8w-2 to 8w+7
  localparam int unsigned LargeShift = 4;  // one target unit

  swr_e_t [ErrSpan-1:0] fb_err_q;
  swr_y_t [  YSpan-1:0] fb_y_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fb_err_q <= '0;
      fb_y_q   <= '0;
    end else if (sync_fb_take) begin
      for (int i = 0; i < Held; i++) begin
        fb_err_q[i] <= fb_err_q[SWR_LANES+i];
      end
      for (int i = 0; i < Held - 1; i++) begin
        fb_y_q[i] <= fb_y_q[SWR_LANES+i];
      end
      for (int l = 0; l < SWR_LANES; l++) begin
        fb_err_q[Held+l] <= eq_loop_err[l];
        fb_y_q[Held-1+l] <= eq_loop_y[l];
      end
    end
  end

  // An error is small when err >>> 4 is 0 or -1.
  logic [ErrSpan-1:0] err_small;

  always_comb begin
    for (int i = 0; i < ErrSpan; i++) begin
      err_small[i] = (fb_err_q[i][SWR_E_W-1:LargeShift] == '0) ||
          (fb_err_q[i][SWR_E_W-1:LargeShift] == '1);
    end
  end

  term_t [SWR_LANES-1:0] term_q;
  logic                  term_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      term_q       <= '0;
      term_valid_q <= 1'b0;
    end else begin
      term_valid_q <= sync_fb_use && !seq_loop_zps;
      if (sync_fb_use) begin
        for (int l = 0; l < SWR_LANES; l++) begin
          swr_itr_bit_t next_bit;  // k + 1 for the term of bit k
          prod_t        prod_new;  // err(k-1) * y(k)
          prod_t        prod_old;  // err(k) * y(k-1)
          next_bit = sync_fb_bit + swr_itr_bit_t'(l);
          prod_new = fb_err_q[l+1] * fb_y_q[l+1];
          prod_old = fb_err_q[l+2] * fb_y_q[l];
          if (next_bit > nco_preamble_end + swr_itr_bit_t'(1) && (&err_small[l+:4])) begin
            term_q[l] <= term_t'(prod_new) - term_t'(prod_old);
          end else begin
            term_q[l] <= '0;
          end
        end
      end
    end
  end

  // SUM
  // The word's eight terms are added in one tree here, so the filter stage holds only
  // the gain's shift and negation.
  sum_t sum_q;
  logic sum_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_q       <= '0;
      sum_valid_q <= 1'b0;
    end else begin
      sum_valid_q <= term_valid_q && !seq_loop_zps;
      if (term_valid_q) begin
        sum_q <= sum_t'(term_q[0]) + sum_t'(term_q[1]) + sum_t'(term_q[2]) + sum_t'(term_q[3]) +
            sum_t'(term_q[4]) + sum_t'(term_q[5]) + sum_t'(term_q[6]) + sum_t'(term_q[7]);
      end
    end
  end

  // LOOP FILTER
  // The shifters take a copy of the bank's shifts made a cycle late, which keeps the
  // bank register's fan-out off the filter's path. A bank loads only with a zero-phase
  // start, and no update can be formed in the cycle after one.
  logic [3:0] acq_kp_q;
  logic [3:0] acq_ki_q;
  logic [3:0] trk_kp_q;
  logic [3:0] trk_ki_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_kp_q <= '0;
      acq_ki_q <= '0;
      trk_kp_q <= '0;
      trk_ki_q <= '0;
    end else begin
      acq_kp_q <= par_acq_kp;
      acq_ki_q <= par_acq_ki;
      trk_kp_q <= par_trk_kp;
      trk_ki_q <= par_trk_ki;
    end
  end

  function automatic upd_t gain(input upd_t error, input int unsigned headroom,
                                input logic [3:0] shift);
    if (shift == 4'd0) begin
      return '0;
    end
    return -((error <<< headroom) >>> shift);
  endfunction

  upd_t pre_error;
  upd_t trk_error;

  assign pre_error = acq_loop_valid ? upd_t'(signed'(acq_loop_group[0])) + upd_t'(signed'(acq_loop_group[1])) : '0;
  assign trk_error = sum_valid_q ? upd_t'(sum_q) : '0;

  // The frequency refinement's two steps take the tracking registers. No returned update
  // lands before c_U + 24, while a preamble update can meet the refinement at its edge.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_nco_phase_pre <= '0;
      loop_nco_phase_trk <= '0;
      loop_nco_freq_pre  <= '0;
      loop_nco_freq_trk  <= '0;
    end else if (seq_loop_zps) begin
      // A zero-phase start drops every update still in flight.
      loop_nco_phase_pre <= '0;
      loop_nco_phase_trk <= '0;
      loop_nco_freq_pre  <= '0;
      loop_nco_freq_trk  <= '0;
    end else begin
      loop_nco_phase_pre <= gain(pre_error, PreGp, acq_kp_q);
      loop_nco_freq_pre  <= gain(pre_error, PreGi, acq_ki_q);
      if (acq_loop_fine_valid) begin
        loop_nco_phase_trk <= upd_t'(acq_loop_fine_phase);
        loop_nco_freq_trk  <= upd_t'(acq_loop_fine_freq);
      end else begin
        loop_nco_phase_trk <= gain(trk_error, TrkGp, trk_kp_q);
        loop_nco_freq_trk  <= gain(trk_error, TrkGi, trk_ki_q);
      end
    end
  end

endmodule
