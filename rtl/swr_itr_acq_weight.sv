// Per-sample weights of acquisition block B: the reference turned back by block A and scaled.
module swr_itr_acq_weight
  import swr_pkg::*;
  import swr_itr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic weight_push,  // a sample word enters
    input swr_itr_trig_t [SWR_LANES-1:0] weight_cos,  // word v + 3 after word v
    input swr_itr_trig_t [SWR_LANES-1:0] weight_sin,
    input swr_itr_comp_t weight_comp,
    input logic [4:0] weight_shift,  // L - 3
    output logic signed [SWR_LANES-1:0][SWR_ITR_WEIGHT_F_W-1:0] weight_f,
    output logic signed [SWR_LANES-1:0][SWR_ITR_WEIGHT_S_W-1:0] weight_s,
    output logic signed [SWR_LANES-1:0][SWR_ITR_WEIGHT_R_W-1:0] weight_r
);

  localparam int unsigned ProdFW = SWR_ITR_TRIG_W + SWR_ITR_COMP_F_W;
  localparam int unsigned ProdSW = SWR_ITR_TRIG_W + SWR_ITR_COMP_S_W;
  localparam int unsigned ProdRW = SWR_ITR_TRIG_W + SWR_ITR_COMP_R_W;

  typedef logic signed [ProdFW-1:0] prod_f_t;
  typedef logic signed [ProdSW-1:0] prod_s_t;
  typedef logic signed [ProdRW-1:0] prod_r_t;

  // PRODUCTS WITH THE SCALED COMPONENTS
  prod_f_t [SWR_LANES-1:0] f_sin_q;
  prod_f_t [SWR_LANES-1:0] f_cos_q;
  prod_s_t [SWR_LANES-1:0] s_sin_q;
  prod_s_t [SWR_LANES-1:0] s_cos_q;
  prod_r_t [SWR_LANES-1:0] r_cos_q;
  prod_r_t [SWR_LANES-1:0] r_sin_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_sin_q <= '0;
      f_cos_q <= '0;
      s_sin_q <= '0;
      s_cos_q <= '0;
      r_cos_q <= '0;
      r_sin_q <= '0;
    end else if (weight_push) begin
      for (int j = 0; j < SWR_LANES; j++) begin
        f_sin_q[j] <= prod_f_t'($signed(weight_sin[j])) * prod_f_t'($signed(weight_comp.f_re));
        f_cos_q[j] <= prod_f_t'($signed(weight_cos[j])) * prod_f_t'($signed(weight_comp.f_im));
        s_sin_q[j] <= prod_s_t'($signed(weight_sin[j])) * prod_s_t'($signed(weight_comp.s_re));
        s_cos_q[j] <= prod_s_t'($signed(weight_cos[j])) * prod_s_t'($signed(weight_comp.s_im));
        r_cos_q[j] <= prod_r_t'($signed(weight_cos[j])) * prod_r_t'($signed(weight_comp.r_re));
        r_sin_q[j] <= prod_r_t'($signed(weight_sin[j])) * prod_r_t'($signed(weight_comp.r_im));
      end
    end
  end

  // SUMS AND SHIFTS
  logic signed [SWR_LANES-1:0][SWR_ITR_WEIGHT_F_W-1:0] f_q;
  logic signed [SWR_LANES-1:0][SWR_ITR_WEIGHT_S_W-1:0] s_q;
  logic signed [SWR_LANES-1:0][SWR_ITR_WEIGHT_R_W-1:0] r_q;
  logic        [          4:0]                         shift_r;

  assign shift_r = weight_shift - 5'd4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_q <= '0;
      s_q <= '0;
      r_q <= '0;
    end else if (weight_push) begin
      for (int j = 0; j < SWR_LANES; j++) begin
        logic signed [ProdFW:0] sum_f;
        logic signed [ProdSW:0] sum_s;
        logic signed [ProdRW:0] sum_r;
        sum_f = -((ProdFW + 1)'($signed(f_sin_q[j])) + (ProdFW + 1)'($signed(f_cos_q[j])));
        sum_s = -((ProdSW + 1)'($signed(s_sin_q[j])) + (ProdSW + 1)'($signed(s_cos_q[j])));
        sum_r = (ProdRW + 1)'($signed(r_cos_q[j])) - (ProdRW + 1)'($signed(r_sin_q[j]));
        f_q[j] <= SWR_ITR_WEIGHT_F_W'(sum_f >>> weight_shift);
        s_q[j] <= SWR_ITR_WEIGHT_S_W'(sum_s >>> weight_shift);
        r_q[j] <= SWR_ITR_WEIGHT_R_W'(sum_r >>> shift_r);
      end
    end
  end

  assign weight_f = f_q;
  assign weight_s = s_q;
  assign weight_r = r_q;

endmodule
