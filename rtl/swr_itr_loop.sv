// Timing-loop filter: tracking error from the returned words and the phase and frequency updates.
module swr_itr_loop
  import swr_pkg::*;
  import swr_itr_pkg::*;
(
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          seq_loop_zps,
    input  swr_itr_bit_t                                  nco_preamble_end,
    input  swr_y_t       [    SWR_LANES-1:0]              eq_loop_y,
    input  swr_e_t       [    SWR_LANES-1:0]              eq_loop_err,
    input  logic                                          sync_fb_take,
    input  logic                                          sync_fb_use,
    input  swr_itr_bit_t                                  sync_fb_bit,
    input  logic                                          acq_loop_valid,
    input  logic signed  [              1:0][SWR_Z_W+2:0] acq_loop_group,
    input  logic         [              3:0]              par_acq_kp,
    input  logic         [              3:0]              par_acq_ki,
    input  logic         [              3:0]              par_trk_kp,
    input  logic         [              3:0]              par_trk_ki,
    output logic signed  [SWR_ITR_UPD_W-1:0]              loop_nco_phase_pre,
    output logic signed  [SWR_ITR_UPD_W-1:0]              loop_nco_phase_trk,
    output logic signed  [SWR_ITR_UPD_W-1:0]              loop_nco_freq_pre,
    output logic signed  [SWR_ITR_UPD_W-1:0]              loop_nco_freq_trk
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
  // The timing error of a lane is err_prev * level - err * level_prev with
  // level = y - err. The err * err_prev terms cancel, which leaves
  // err_prev * y - err * y_prev. The returned word is held as it comes in, with the
  // previous word's last lane in place 0, and both products and their difference are
  // formed in the term stage. The samples then leave the input port through a register
  // alone, which keeps a multiply off the port's share of the cycle.
  swr_e_t [SWR_LANES:0] fb_err_q;
  swr_y_t [SWR_LANES:0] fb_y_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fb_err_q <= '0;
      fb_y_q   <= '0;
    end else if (sync_fb_take) begin
      fb_err_q[0] <= fb_err_q[SWR_LANES];
      fb_y_q[0]   <= fb_y_q[SWR_LANES];
      for (int l = 0; l < SWR_LANES; l++) begin
        fb_err_q[l+1] <= eq_loop_err[l];
        fb_y_q[l+1]   <= eq_loop_y[l];
      end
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
          swr_itr_bit_t k;
          prod_t        prod_new;  // err_prev * y
          prod_t        prod_old;  // err * y_prev
          k        = sync_fb_bit + swr_itr_bit_t'(l);
          prod_new = fb_err_q[l] * fb_y_q[l+1];
          prod_old = fb_err_q[l+1] * fb_y_q[l];
          if (k > nco_preamble_end) begin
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
      loop_nco_phase_pre <= gain(pre_error, PreGp, par_acq_kp);
      loop_nco_phase_trk <= gain(trk_error, TrkGp, par_trk_kp);
      loop_nco_freq_pre  <= gain(pre_error, PreGi, par_acq_ki);
      loop_nco_freq_trk  <= gain(trk_error, TrkGi, par_trk_ki);
    end
  end

endmodule
