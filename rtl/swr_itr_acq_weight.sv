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

  localparam int unsigned SumFW = SWR_ITR_TRIG_W + SWR_ITR_COMP_F_W + 1;
  localparam int unsigned SumSW = SWR_ITR_TRIG_W + SWR_ITR_COMP_S_W + 1;
  localparam int unsigned SumRW = SWR_ITR_TRIG_W + SWR_ITR_COMP_R_W + 1;

  // PRODUCTS WITH THE SCALED COMPONENTS
  // Each product is registered in carry-save form at the width of its sum.
  logic [SWR_LANES-1:0][1:0][SumFW-1:0] f_sin_c;
  logic [SWR_LANES-1:0][1:0][SumFW-1:0] f_cos_c;
  logic [SWR_LANES-1:0][1:0][SumSW-1:0] s_sin_c;
  logic [SWR_LANES-1:0][1:0][SumSW-1:0] s_cos_c;
  logic [SWR_LANES-1:0][1:0][SumRW-1:0] r_cos_c;
  logic [SWR_LANES-1:0][1:0][SumRW-1:0] r_sin_c;

  for (genvar j = 0; j < SWR_LANES; j++) begin : g_lane
    swr_itr_acq_mult #(
        .B_W  (SWR_ITR_COMP_F_W),
        .OUT_W(SumFW)
    ) u_f_sin (
        .mult_a    (weight_sin[j]),
        .mult_b    (weight_comp.f_re),
        .mult_sum  (f_sin_c[j][0]),
        .mult_carry(f_sin_c[j][1])
    );

    swr_itr_acq_mult #(
        .B_W  (SWR_ITR_COMP_F_W),
        .OUT_W(SumFW)
    ) u_f_cos (
        .mult_a    (weight_cos[j]),
        .mult_b    (weight_comp.f_im),
        .mult_sum  (f_cos_c[j][0]),
        .mult_carry(f_cos_c[j][1])
    );

    swr_itr_acq_mult #(
        .B_W  (SWR_ITR_COMP_S_W),
        .OUT_W(SumSW)
    ) u_s_sin (
        .mult_a    (weight_sin[j]),
        .mult_b    (weight_comp.s_re),
        .mult_sum  (s_sin_c[j][0]),
        .mult_carry(s_sin_c[j][1])
    );

    swr_itr_acq_mult #(
        .B_W  (SWR_ITR_COMP_S_W),
        .OUT_W(SumSW)
    ) u_s_cos (
        .mult_a    (weight_cos[j]),
        .mult_b    (weight_comp.s_im),
        .mult_sum  (s_cos_c[j][0]),
        .mult_carry(s_cos_c[j][1])
    );

    swr_itr_acq_mult #(
        .B_W  (SWR_ITR_COMP_R_W),
        .OUT_W(SumRW)
    ) u_r_cos (
        .mult_a    (weight_cos[j]),
        .mult_b    (weight_comp.r_re),
        .mult_sum  (r_cos_c[j][0]),
        .mult_carry(r_cos_c[j][1])
    );

    swr_itr_acq_mult #(
        .B_W  (SWR_ITR_COMP_R_W),
        .OUT_W(SumRW)
    ) u_r_sin (
        .mult_a    (weight_sin[j]),
        .mult_b    (weight_comp.r_im),
        .mult_sum  (r_sin_c[j][0]),
        .mult_carry(r_sin_c[j][1])
    );
  end

  logic [SWR_LANES-1:0][1:0][SumFW-1:0] f_sin_q;
  logic [SWR_LANES-1:0][1:0][SumFW-1:0] f_cos_q;
  logic [SWR_LANES-1:0][1:0][SumSW-1:0] s_sin_q;
  logic [SWR_LANES-1:0][1:0][SumSW-1:0] s_cos_q;
  logic [SWR_LANES-1:0][1:0][SumRW-1:0] r_cos_q;
  logic [SWR_LANES-1:0][1:0][SumRW-1:0] r_sin_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_sin_q <= '0;
      f_cos_q <= '0;
      s_sin_q <= '0;
      s_cos_q <= '0;
      r_cos_q <= '0;
      r_sin_q <= '0;
    end else if (weight_push) begin
      f_sin_q <= f_sin_c;
      f_cos_q <= f_cos_c;
      s_sin_q <= s_sin_c;
      s_cos_q <= s_cos_c;
      r_cos_q <= r_cos_c;
      r_sin_q <= r_sin_c;
    end
  end

  // SUMS AND SHIFTS
  // -(a + b) is the sum of the four inverted vectors plus four, and a - b that of a's two,
  // b's two inverted and two. Five rows go to two in three levels, then a carry-select sum.
  localparam int unsigned Inverted = 4;
  localparam int unsigned LowRW = SumRW / 2;
  localparam int unsigned HighRW = SumRW - LowRW;

  function automatic logic [SumSW-1:0] reduce(input logic [SumSW-1:0] a, input logic [SumSW-1:0] b,
                                              input logic [SumSW-1:0] c, input logic [SumSW-1:0] d,
                                              input logic [SumSW-1:0] e, input logic high);
    logic [SumSW-1:0] s1;
    logic [SumSW-1:0] c1;
    logic [SumSW-1:0] s2;
    logic [SumSW-1:0] c2;
    logic [SumSW-1:0] s3;
    logic [SumSW-1:0] c3;
    s1 = a ^ b ^ c;
    c1 = ((a & b) | (a & c) | (b & c)) << 1;
    s2 = s1 ^ c1 ^ d;
    c2 = ((s1 & c1) | (s1 & d) | (c1 & d)) << 1;
    s3 = s2 ^ c2 ^ e;
    c3 = ((s2 & c2) | (s2 & e) | (c2 & e)) << 1;
    return high ? c3 : s3;
  endfunction

  logic [SWR_LANES-1:0][SumFW-1:0] sum_f_c;
  logic [SWR_LANES-1:0][SumSW-1:0] sum_s_c;
  logic [SWR_LANES-1:0][SumRW-1:0] sum_r_0_c;  // upper half without the carry
  logic [SWR_LANES-1:0][SumRW-1:0] sum_r_1_c;  // and with it
  logic [SWR_LANES-1:0]            carry_r_c;

  for (genvar j = 0; j < SWR_LANES; j++) begin : g_sum
    logic [SumSW-1:0] f_row[5];
    logic [SumSW-1:0] s_row[5];
    logic [SumSW-1:0] r_row[5];

    assign f_row[0] = SumSW'(~f_sin_q[j][0]);
    assign f_row[1] = SumSW'(~f_sin_q[j][1]);
    assign f_row[2] = SumSW'(~f_cos_q[j][0]);
    assign f_row[3] = SumSW'(~f_cos_q[j][1]);
    assign f_row[4] = SumSW'(Inverted);
    assign s_row[0] = ~s_sin_q[j][0];
    assign s_row[1] = ~s_sin_q[j][1];
    assign s_row[2] = ~s_cos_q[j][0];
    assign s_row[3] = ~s_cos_q[j][1];
    assign s_row[4] = SumSW'(Inverted);
    assign r_row[0] = SumSW'(r_cos_q[j][0]);
    assign r_row[1] = SumSW'(r_cos_q[j][1]);
    assign r_row[2] = SumSW'(~r_sin_q[j][0]);
    assign r_row[3] = SumSW'(~r_sin_q[j][1]);
    assign r_row[4] = SumSW'(2);

    swr_itr_acq_add #(
        .WIDTH(SumFW)
    ) u_add_f (
        .add_a  (SumFW'(reduce(f_row[0], f_row[1], f_row[2], f_row[3], f_row[4], 1'b0))),
        .add_b  (SumFW'(reduce(f_row[0], f_row[1], f_row[2], f_row[3], f_row[4], 1'b1))),
        .add_sum(sum_f_c[j])
    );

    swr_itr_acq_add #(
        .WIDTH(SumSW)
    ) u_add_s (
        .add_a  (reduce(s_row[0], s_row[1], s_row[2], s_row[3], s_row[4], 1'b0)),
        .add_b  (reduce(s_row[0], s_row[1], s_row[2], s_row[3], s_row[4], 1'b1)),
        .add_sum(sum_s_c[j])
    );

    // The r sum is kept as its two carry-select candidates, each is shifted, and the
    // low half's carry picks one after the shifter, so the sign fill of the shift
    // does not wait for the carry.
    logic [ SumRW-1:0] r_a;
    logic [ SumRW-1:0] r_b;
    logic [   LowRW:0] r_low;
    logic [HighRW-1:0] r_high_0;
    logic [HighRW-1:0] r_high_1;

    assign r_a          = SumRW'(reduce(r_row[0], r_row[1], r_row[2], r_row[3], r_row[4], 1'b0));
    assign r_b          = SumRW'(reduce(r_row[0], r_row[1], r_row[2], r_row[3], r_row[4], 1'b1));
    assign r_low        = {1'b0, r_a[LowRW-1:0]} + {1'b0, r_b[LowRW-1:0]};
    assign r_high_0     = r_a[SumRW-1:LowRW] + r_b[SumRW-1:LowRW];
    assign r_high_1     = r_a[SumRW-1:LowRW] + r_b[SumRW-1:LowRW] + HighRW'(1);
    assign sum_r_0_c[j] = {r_high_0, r_low[LowRW-1:0]};
    assign sum_r_1_c[j] = {r_high_1, r_low[LowRW-1:0]};
    assign carry_r_c[j] = r_low[LowRW];
  end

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
        f_q[j] <= SWR_ITR_WEIGHT_F_W'($signed(sum_f_c[j]) >>> weight_shift);
        s_q[j] <= SWR_ITR_WEIGHT_S_W'($signed(sum_s_c[j]) >>> weight_shift);
        r_q[j] <= carry_r_c[j] ? SWR_ITR_WEIGHT_R_W'($signed(sum_r_1_c[j]) >>> shift_r) :
            SWR_ITR_WEIGHT_R_W'($signed(sum_r_0_c[j]) >>> shift_r);
      end
    end
  end

  assign weight_f = f_q;
  assign weight_s = s_q;
  assign weight_r = r_q;

endmodule
