// Phase and pattern alignment of acquisition block A, by a fold and a vectoring CORDIC.
module swr_itr_acq_phase
  import swr_pkg::*;
  import swr_itr_pkg::*;
#(
    parameter int unsigned SUM_W = 21,
    parameter int unsigned TAU_W = 17
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            phase_clear,
    input  logic                            phase_start,     // block sums valid in this cycle
    input  logic signed [        SUM_W-1:0] phase_re,
    input  logic signed [        SUM_W-1:0] phase_im,
    input  logic        [        TAU_W-1:0] phase_tau,       // tau in 2^-16
    output logic        [              1:0] phase_align,
    output logic signed [SWR_ITR_THT_W-1:0] phase_tht,
    output logic                            phase_tht_valid
);

  localparam int unsigned Iterations = 10;
  localparam int unsigned CordicW = SUM_W + 1;
  localparam int unsigned AngleW = 18;

  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [CordicW-1:0] cordic_t;
  typedef logic signed [AngleW-1:0] angle_t;

  localparam logic [Iterations-1:0][AngleW-1:0] Angle = {
    AngleW'(81),
    AngleW'(163),
    AngleW'(326),
    AngleW'(652),
    AngleW'(1303),
    AngleW'(2604),
    AngleW'(5188),
    AngleW'(10221),
    AngleW'(19344),
    AngleW'(32768)
  };

  // FOLD
  logic [1:0] fold_q_c;
  sum_t       fold_x_c;
  sum_t       fold_y_c;

  always_comb begin
    sum_t abs_re;
    sum_t abs_im;
    abs_re = phase_re[SUM_W-1] ? -phase_re : phase_re;
    abs_im = phase_im[SUM_W-1] ? -phase_im : phase_im;
    if (phase_re >= abs_im) begin
      fold_q_c = 2'd0;
      fold_x_c = phase_re;
      fold_y_c = phase_im;
    end else if (phase_im >= abs_re) begin
      fold_q_c = 2'd1;
      fold_x_c = phase_im;
      fold_y_c = -phase_re;
    end else if (-phase_re >= abs_im) begin
      fold_q_c = 2'd2;
      fold_x_c = -phase_re;
      fold_y_c = -phase_im;
    end else begin
      fold_q_c = 2'd3;
      fold_x_c = -phase_im;
      fold_y_c = phase_re;
    end
  end

  // CORDIC, ONE ITERATION A CYCLE
  // A one-hot step selects among iterations with constant shifts, so no barrel shifter sits in the loop.
  typedef struct packed {
    cordic_t x;
    cordic_t y;
    angle_t  th;
  } cordic_state_t;

  cordic_state_t                  cordic_q;
  logic          [Iterations-1:0] step_q;  // one-hot, iteration i runs while bit i is set
  logic                           th_ready_q;
  logic          [           1:0] align_q;
  cordic_state_t                  step_c;

  // The shifted operands and the angle are selected first, by an AND-OR of the one-hot step,
  // so one add follows the select.
  always_comb begin
    cordic_t x_shift;
    cordic_t y_shift;
    angle_t  angle;
    x_shift = '0;
    y_shift = '0;
    angle   = '0;
    for (int i = 0; i < Iterations; i++) begin
      cordic_t x_term;
      cordic_t y_term;
      x_term  = cordic_q.x >>> i;
      y_term  = cordic_q.y >>> i;
      x_shift = x_shift | (x_term & {CordicW{step_q[i]}});
      y_shift = y_shift | (y_term & {CordicW{step_q[i]}});
      angle   = angle | (angle_t'(Angle[i]) & {AngleW{step_q[i]}});
    end
    if (cordic_q.y[CordicW-1]) begin
      step_c.x  = cordic_q.x - y_shift;
      step_c.y  = cordic_q.y + x_shift;
      step_c.th = cordic_q.th - angle;
    end else begin
      step_c.x  = cordic_q.x + y_shift;
      step_c.y  = cordic_q.y - x_shift;
      step_c.th = cordic_q.th + angle;
    end
  end

  // A zero-phase start clears the control only, so the start word's clear does not
  // fan out to the data registers.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      align_q    <= '0;
      step_q     <= '0;
      th_ready_q <= 1'b0;
    end else if (phase_clear) begin
      align_q    <= '0;
      step_q     <= '0;
      th_ready_q <= 1'b0;
    end else begin
      step_q     <= {step_q[Iterations-2:0], phase_start};
      th_ready_q <= step_q[Iterations-1];
      if (phase_start) begin
        align_q <= fold_q_c;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cordic_q <= '0;
    end else if (phase_start) begin
      cordic_q <= '{x: cordic_t'(fold_x_c), y: cordic_t'(fold_y_c), th: '0};
    end else if (step_q != '0) begin
      cordic_q <= step_c;
    end
  end

  // PHASE IN NCO UNITS
  // th tau16 is formed from the two bytes of tau16 and added in the next cycle.
  // tau changes only at a bank load, long before block A ends, so the products read a
  // copy of it that keeps the shared parameter register off their rows.
  logic        [        TAU_W-1:0] tau_q;
  logic signed [       AngleW+9:0] tht_high_q;
  logic signed [       AngleW+8:0] tht_low_q;
  logic                            tht_part_q;
  logic signed [SWR_ITR_THT_W-1:0] tht_q;
  logic                            tht_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tht_part_q  <= 1'b0;
      tht_valid_q <= 1'b0;
    end else if (phase_clear) begin
      tht_part_q  <= 1'b0;
      tht_valid_q <= 1'b0;
    end else begin
      tht_part_q <= th_ready_q;
      if (tht_part_q) begin
        tht_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tau_q      <= '0;
      tht_high_q <= '0;
      tht_low_q  <= '0;
      tht_q      <= '0;
    end else begin
      tau_q <= phase_tau;
      if (th_ready_q) begin
        tht_high_q <= (AngleW + 10)'(cordic_q.th) * $signed({10'd0, tau_q[TAU_W-1:8]});
        tht_low_q  <= (AngleW + 9)'(cordic_q.th) * $signed({10'd0, tau_q[7:0]});
      end
      if (tht_part_q) begin
        tht_q <= SWR_ITR_THT_W'(((36'(tht_high_q) <<< 8) + 36'(tht_low_q)) >>> 8);
      end
    end
  end

  assign phase_align     = align_q;
  assign phase_tht       = tht_q;
  assign phase_tht_valid = tht_valid_q;

endmodule
