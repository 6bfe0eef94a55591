// Acquisition coefficients from tau and block A: block B's words and gains, |A|^2 and scaled components.
module swr_itr_acq_coef
  import swr_pkg::*;
  import swr_itr_pkg::*;
#(
    parameter int unsigned SUM_W = 21,
    parameter int unsigned TAU_W = 17
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               coef_clear,
    input  logic                               coef_start,        // block sums valid in this cycle
    input  logic signed   [         SUM_W-1:0] coef_re,
    input  logic signed   [         SUM_W-1:0] coef_im,
    input  logic          [         TAU_W-1:0] coef_tau,          // tau in 2^-16
    output logic                               coef_ok,           // M2 allows feed-forward
    output logic          [               4:0] coef_shift,        // L - 3
    output logic          [  SWR_ITR_TT_W-1:0] coef_tt,           // tau^2 in 2^-16
    output logic          [SWR_ITR_WORD_W-1:0] coef_b_first,      // BF
    output logic          [SWR_ITR_WORD_W-1:0] coef_b_last,       // BL
    output logic          [SWR_ITR_WORD_W-1:0] coef_ratio_first,  // BL - 5
    output logic          [SWR_ITR_WORD_W-1:0] coef_ratio_last,   // BL - 2
    output swr_itr_comp_t                      coef_comp,
    output logic                               coef_valid
);

  localparam int unsigned AmpW = 14;
  localparam int unsigned PowerW = 28;
  localparam int unsigned GainFW = 14;
  localparam int unsigned GainSW = 15;
  localparam int unsigned CoarseFW = 24;
  localparam int unsigned CoarseSW = 26;
  localparam int unsigned RecipW = 16;
  localparam int unsigned PowerMin = 1 << 13;
  localparam int unsigned WordW = SWR_ITR_WORD_W;
  localparam int unsigned GainBW = 16;  // K
  localparam int unsigned BitsB = 152;  // last preamble bit ahead of the load
  localparam int unsigned FirstB = 13;  // earliest start of block B
  localparam int unsigned LastBLow = 18;  // BL at tau 1.0, index 0 of the gain table

  typedef logic signed [AmpW-1:0] amp_t;
  typedef logic signed [CoarseFW-1:0] coarse_f_t;
  typedef logic signed [CoarseSW-1:0] coarse_s_t;


  // STATIC PRODUCTS OF TAU
  // tau changes only at a bank load, seven cycles or more before block A's sums are
  // complete, so this six-cycle chain has settled when they arrive. tau is copied first
  // to keep the shared parameter register off the square, and the square is registered
  // in carry-save form.
  localparam int unsigned SquareW = 2 * TAU_W;

  logic [  TAU_W-1:0]              tau_q;
  logic [  TAU_W-1:0]              tau_d1_q;
  logic [        1:0][SquareW-1:0] square_c;  // sum and carry
  logic [        1:0][SquareW-1:0] square_q;
  logic [SquareW-1:0]              square_sum_c;
  logic [       17:0]              tt_q;  // tau^2, 2^-16
  logic [       22:0]              tau55_q;  // (55 tau16) >> 1
  logic [       25:0]              te_q;  // tau (160 tau - 27.5), 2^-16
  logic [ GainFW-1:0]              gf_q;
  logic [ GainSW-1:0]              gs_q;

  swr_itr_acq_prod #(
      .A_W     (TAU_W),
      .A_SIGNED(1'b0),
      .B_W     (TAU_W + 1),
      .OUT_W   (SquareW)
  ) u_square (
      .prod_a    (tau_q),
      .prod_b    ($signed({1'b0, tau_q})),
      .prod_sum  (square_c[0]),
      .prod_carry(square_c[1])
  );

  swr_itr_acq_add #(
      .WIDTH(SquareW)
  ) u_square_add (
      .add_a  (square_q[0]),
      .add_b  (square_q[1]),
      .add_sum(square_sum_c)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tau_q    <= '0;
      tau_d1_q <= '0;
      square_q <= '0;
      tt_q     <= '0;
      tau55_q  <= '0;
      te_q     <= '0;
    end else begin
      tau_q    <= coef_tau;
      tau_d1_q <= tau_q;
      square_q <= square_c;
      tt_q     <= 18'(square_sum_c >> 16);
      tau55_q  <= 23'(((24'(tau_d1_q) << 6) - (24'(tau_d1_q) << 3) - 24'(tau_d1_q)) >> 1);
      te_q     <= (26'(tt_q) << 7) + (26'(tt_q) << 5) - 26'(tau55_q);
    end
  end

  // BLOCK B'S WORDS AND GAIN
  // They follow the loaded tau like the products above and settle three cycles after a
  // bank load, well before word 13. Reset gives the values of tau 1.0, so block B never
  // starts before word 13, not even ahead of the first bank load.
  logic [ WordW-1:0] b_last_q;
  logic [ WordW-1:0] b_first_q;
  logic [ WordW-1:0] ratio_first_q;
  logic [ WordW-1:0] ratio_last_q;
  logic [GainBW-1:0] gain_b_q;
  logic [ WordW-1:0] b_first_c;

  assign b_first_c = (b_last_q > WordW'(FirstB + 9)) ? b_last_q - WordW'(9) : WordW'(FirstB);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_last_q      <= WordW'(LastBLow);
      b_first_q     <= WordW'(FirstB);
      ratio_first_q <= WordW'(LastBLow - 5);
      ratio_last_q  <= WordW'(LastBLow - 2);
      gain_b_q      <= swr_itr_gain_b('0);
    end else begin
      b_last_q      <= WordW'(((TAU_W + 8)'(tau_q) * (TAU_W + 8)'(BitsB)) >> 19) - WordW'(1);
      b_first_q     <= b_first_c;
      ratio_first_q <= b_last_q - WordW'(5);
      ratio_last_q  <= b_last_q - WordW'(2);
      gain_b_q      <= swr_itr_gain_b(5'(b_last_q - WordW'(LastBLow)));
    end
  end

  assign coef_b_first     = b_first_q;
  assign coef_b_last      = b_last_q;
  assign coef_ratio_first = ratio_first_q;
  assign coef_ratio_last  = ratio_last_q;

  // GAINS OF FREQUENCY AND STEP
  // GF = (TT K) >> 20 and GS = (TE K) >> 26 are registered as carry-save products and
  // added in the next cycle. The products are positive and fit their widths.
  localparam int unsigned GainProdFW = SWR_ITR_TT_W + GainBW + 1;
  localparam int unsigned GainProdSW = $bits(te_q) + GainBW + 1;

  logic [1:0][GainProdFW-1:0] tt_k_c;  // sum and carry
  logic [1:0][GainProdSW-1:0] te_k_c;
  logic [1:0][GainProdFW-1:0] tt_k_q;
  logic [1:0][GainProdSW-1:0] te_k_q;

  swr_itr_acq_prod #(
      .A_W     (GainBW),
      .A_SIGNED(1'b0),
      .B_W     (SWR_ITR_TT_W + 1),
      .OUT_W   (GainProdFW)
  ) u_tt_k (
      .prod_a    (gain_b_q),
      .prod_b    ($signed({1'b0, tt_q})),
      .prod_sum  (tt_k_c[0]),
      .prod_carry(tt_k_c[1])
  );

  swr_itr_acq_prod #(
      .A_W     (GainBW),
      .A_SIGNED(1'b0),
      .B_W     ($bits(te_q) + 1),
      .OUT_W   (GainProdSW)
  ) u_te_k (
      .prod_a    (gain_b_q),
      .prod_b    ($signed({1'b0, te_q})),
      .prod_sum  (te_k_c[0]),
      .prod_carry(te_k_c[1])
  );

  logic [GainProdFW-1:0] tt_k_sum_c;
  logic [GainProdSW-1:0] te_k_sum_c;

  swr_itr_acq_add #(
      .WIDTH(GainProdFW)
  ) u_tt_k_add (
      .add_a  (tt_k_q[0]),
      .add_b  (tt_k_q[1]),
      .add_sum(tt_k_sum_c)
  );

  swr_itr_acq_add #(
      .WIDTH(GainProdSW)
  ) u_te_k_add (
      .add_a  (te_k_q[0]),
      .add_b  (te_k_q[1]),
      .add_sum(te_k_sum_c)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tt_k_q <= '0;
      te_k_q <= '0;
      gf_q   <= '0;
      gs_q   <= '0;
    end else begin
      tt_k_q <= tt_k_c;
      te_k_q <= te_k_c;
      gf_q   <= GainFW'(tt_k_sum_c >> 20);
      gs_q   <= GainSW'(te_k_sum_c >> 26);
    end
  end

  // POWER AND COARSE SCALED COMPONENTS
  // |A|^2 is summed with the squares, so the reciprocal's cycle holds only the search and
  // the table. The coarse components take both cycles: block A's first cycle registers
  // the products with the high and the low bits of each gain, and the reciprocal's cycle
  // adds them, which the products with RT follow.
  localparam int unsigned GainLowW = 7;
  localparam int unsigned HalfW = AmpW + GainSW - GainLowW + 1;

  typedef logic signed [HalfW-1:0] half_t;

  amp_t                   ra_c;
  amp_t                   ia_c;
  amp_t                   ra_q;
  amp_t                   ia_q;
  logic      [2*AmpW-2:0] sq_re_c;
  logic      [2*AmpW-2:0] sq_im_c;
  logic      [PowerW-1:0] power_q;
  half_t                  half_f_re_high_q;  // ra times the high bits of GF
  half_t                  half_f_re_low_q;
  half_t                  half_f_im_high_q;
  half_t                  half_f_im_low_q;
  half_t                  half_s_re_high_q;
  half_t                  half_s_re_low_q;
  half_t                  half_s_im_high_q;
  half_t                  half_s_im_low_q;
  coarse_f_t              coarse_f_re_q;  // (ra GF) >>> 4
  coarse_f_t              coarse_f_im_q;
  coarse_s_t              coarse_s_re_q;  // (ra GS) >>> 4
  coarse_s_t              coarse_s_im_q;
  logic                   sq_ready_q;

  assign ra_c    = amp_t'(coef_re >>> 7);
  assign ia_c    = amp_t'(coef_im >>> 7);
  assign sq_re_c = ra_c * ra_c;
  assign sq_im_c = ia_c * ia_c;

  // A zero-phase start clears the ready flags only, so its clear does not fan out to
  // the data registers.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_ready_q <= 1'b0;
    end else if (coef_clear) begin
      sq_ready_q <= 1'b0;
    end else begin
      sq_ready_q <= coef_start;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ra_q             <= '0;
      ia_q             <= '0;
      power_q          <= '0;
      half_f_re_high_q <= '0;
      half_f_re_low_q  <= '0;
      half_f_im_high_q <= '0;
      half_f_im_low_q  <= '0;
      half_s_re_high_q <= '0;
      half_s_re_low_q  <= '0;
      half_s_im_high_q <= '0;
      half_s_im_low_q  <= '0;
    end else if (coef_start) begin
      ra_q             <= ra_c;
      ia_q             <= ia_c;
      power_q          <= PowerW'(sq_re_c) + PowerW'(sq_im_c);
      half_f_re_high_q <= ra_c * $signed({1'b0, gf_q[GainFW-1:GainLowW]});
      half_f_re_low_q  <= ra_c * $signed({1'b0, gf_q[GainLowW-1:0]});
      half_f_im_high_q <= ia_c * $signed({1'b0, gf_q[GainFW-1:GainLowW]});
      half_f_im_low_q  <= ia_c * $signed({1'b0, gf_q[GainLowW-1:0]});
      half_s_re_high_q <= ra_c * $signed({1'b0, gs_q[GainSW-1:GainLowW]});
      half_s_re_low_q  <= ra_c * $signed({1'b0, gs_q[GainLowW-1:0]});
      half_s_im_high_q <= ia_c * $signed({1'b0, gs_q[GainSW-1:GainLowW]});
      half_s_im_low_q  <= ia_c * $signed({1'b0, gs_q[GainLowW-1:0]});
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coarse_f_re_q <= '0;
      coarse_f_im_q <= '0;
      coarse_s_re_q <= '0;
      coarse_s_im_q <= '0;
    end else if (sq_ready_q) begin
      coarse_f_re_q <= CoarseFW'(((30'(half_f_re_high_q) <<< GainLowW) + 30'(half_f_re_low_q)) >>> 4);
      coarse_f_im_q <= CoarseFW'(((30'(half_f_im_high_q) <<< GainLowW) + 30'(half_f_im_low_q)) >>> 4);
      coarse_s_re_q <= CoarseSW'(((30'(half_s_re_high_q) <<< GainLowW) + 30'(half_s_re_low_q)) >>> 4);
      coarse_s_im_q <= CoarseSW'(((30'(half_s_im_high_q) <<< GainLowW) + 30'(half_s_im_low_q)) >>> 4);
    end
  end

  // RECIPROCAL OF |A|^2
  logic [       4:0] lead_c;
  logic [       4:0] idx_c;
  logic [RecipW-1:0] rt_q;
  logic [       4:0] shift_q;
  logic              ok_q;
  logic              rt_ready_q;

  // Leading one by halving, with the five bits below each candidate half carried along,
  // so the table index falls out of the last step and no shifter follows the search.
  logic [      36:0] window5_c;
  logic [      20:0] window4_c;
  logic [      12:0] window3_c;
  logic [       8:0] window2_c;
  logic [       6:0] window1_c;
  logic [       5:0] window0_c;

  always_comb begin
    window5_c = {32'(power_q), 5'd0};
    lead_c[4] = |window5_c[36:21];
    window4_c = lead_c[4] ? window5_c[36:16] : window5_c[20:0];
    lead_c[3] = |window4_c[20:13];
    window3_c = lead_c[3] ? window4_c[20:8] : window4_c[12:0];
    lead_c[2] = |window3_c[12:9];
    window2_c = lead_c[2] ? window3_c[12:4] : window3_c[8:0];
    lead_c[1] = |window2_c[8:7];
    window1_c = lead_c[1] ? window2_c[8:2] : window2_c[6:0];
    lead_c[0] = window1_c[6];
    window0_c = lead_c[0] ? window1_c[6:1] : window1_c[5:0];
    idx_c     = window0_c[4:0];
  end

  // The last bit of the search is the leading one itself
  logic unused_window;
  assign unused_window = window0_c[5];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ok_q       <= 1'b0;
      rt_ready_q <= 1'b0;
    end else if (coef_clear) begin
      ok_q       <= 1'b0;
      rt_ready_q <= 1'b0;
    end else begin
      rt_ready_q <= sq_ready_q;
      if (sq_ready_q) begin
        ok_q <= power_q >= PowerW'(PowerMin);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rt_q    <= '0;
      shift_q <= '0;
    end else if (sq_ready_q) begin
      rt_q    <= swr_itr_recip_power(idx_c);
      shift_q <= lead_c - 5'd3;
    end
  end

  // SCALED COMPONENTS
  // The products with RT are registered in carry-save form and added in the next cycle.
  localparam int unsigned CompFW = CoarseFW + RecipW;
  localparam int unsigned CompSW = CoarseSW + RecipW;
  localparam int unsigned CompRW = AmpW + RecipW;

  logic          [1:0][CompFW-1:0] part_f_re_c;  // sum and carry
  logic          [1:0][CompFW-1:0] part_f_im_c;
  logic          [1:0][CompSW-1:0] part_s_re_c;
  logic          [1:0][CompSW-1:0] part_s_im_c;
  logic          [1:0][CompRW-1:0] part_r_re_c;
  logic          [1:0][CompRW-1:0] part_r_im_c;
  logic          [1:0][CompFW-1:0] part_f_re_q;
  logic          [1:0][CompFW-1:0] part_f_im_q;
  logic          [1:0][CompSW-1:0] part_s_re_q;
  logic          [1:0][CompSW-1:0] part_s_im_q;
  logic          [1:0][CompRW-1:0] part_r_re_q;
  logic          [1:0][CompRW-1:0] part_r_im_q;
  logic                            part_ready_q;
  swr_itr_comp_t                   comp_q;
  logic                            comp_valid_q;

  swr_itr_acq_prod #(
      .A_W     (RecipW),
      .A_SIGNED(1'b0),
      .B_W     (CoarseFW),
      .OUT_W   (CompFW)
  ) u_part_f_re (
      .prod_a    (rt_q),
      .prod_b    (coarse_f_re_q),
      .prod_sum  (part_f_re_c[0]),
      .prod_carry(part_f_re_c[1])
  );

  swr_itr_acq_prod #(
      .A_W     (RecipW),
      .A_SIGNED(1'b0),
      .B_W     (CoarseFW),
      .OUT_W   (CompFW)
  ) u_part_f_im (
      .prod_a    (rt_q),
      .prod_b    (coarse_f_im_q),
      .prod_sum  (part_f_im_c[0]),
      .prod_carry(part_f_im_c[1])
  );

  swr_itr_acq_prod #(
      .A_W     (RecipW),
      .A_SIGNED(1'b0),
      .B_W     (CoarseSW),
      .OUT_W   (CompSW)
  ) u_part_s_re (
      .prod_a    (rt_q),
      .prod_b    (coarse_s_re_q),
      .prod_sum  (part_s_re_c[0]),
      .prod_carry(part_s_re_c[1])
  );

  swr_itr_acq_prod #(
      .A_W     (RecipW),
      .A_SIGNED(1'b0),
      .B_W     (CoarseSW),
      .OUT_W   (CompSW)
  ) u_part_s_im (
      .prod_a    (rt_q),
      .prod_b    (coarse_s_im_q),
      .prod_sum  (part_s_im_c[0]),
      .prod_carry(part_s_im_c[1])
  );

  swr_itr_acq_prod #(
      .A_W     (RecipW),
      .A_SIGNED(1'b0),
      .B_W     (AmpW),
      .OUT_W   (CompRW)
  ) u_part_r_re (
      .prod_a    (rt_q),
      .prod_b    (ra_q),
      .prod_sum  (part_r_re_c[0]),
      .prod_carry(part_r_re_c[1])
  );

  swr_itr_acq_prod #(
      .A_W     (RecipW),
      .A_SIGNED(1'b0),
      .B_W     (AmpW),
      .OUT_W   (CompRW)
  ) u_part_r_im (
      .prod_a    (rt_q),
      .prod_b    (ia_q),
      .prod_sum  (part_r_im_c[0]),
      .prod_carry(part_r_im_c[1])
  );

  logic [CompFW-1:0] comp_f_re_c;
  logic [CompFW-1:0] comp_f_im_c;
  logic [CompSW-1:0] comp_s_re_c;
  logic [CompSW-1:0] comp_s_im_c;
  logic [CompRW-1:0] comp_r_re_c;
  logic [CompRW-1:0] comp_r_im_c;

  swr_itr_acq_add #(
      .WIDTH(CompFW)
  ) u_add_f_re (
      .add_a  (part_f_re_q[0]),
      .add_b  (part_f_re_q[1]),
      .add_sum(comp_f_re_c)
  );

  swr_itr_acq_add #(
      .WIDTH(CompFW)
  ) u_add_f_im (
      .add_a  (part_f_im_q[0]),
      .add_b  (part_f_im_q[1]),
      .add_sum(comp_f_im_c)
  );

  swr_itr_acq_add #(
      .WIDTH(CompSW)
  ) u_add_s_re (
      .add_a  (part_s_re_q[0]),
      .add_b  (part_s_re_q[1]),
      .add_sum(comp_s_re_c)
  );

  swr_itr_acq_add #(
      .WIDTH(CompSW)
  ) u_add_s_im (
      .add_a  (part_s_im_q[0]),
      .add_b  (part_s_im_q[1]),
      .add_sum(comp_s_im_c)
  );

  swr_itr_acq_add #(
      .WIDTH(CompRW)
  ) u_add_r_re (
      .add_a  (part_r_re_q[0]),
      .add_b  (part_r_re_q[1]),
      .add_sum(comp_r_re_c)
  );

  swr_itr_acq_add #(
      .WIDTH(CompRW)
  ) u_add_r_im (
      .add_a  (part_r_im_q[0]),
      .add_b  (part_r_im_q[1]),
      .add_sum(comp_r_im_c)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_ready_q <= 1'b0;
      comp_valid_q <= 1'b0;
    end else if (coef_clear) begin
      part_ready_q <= 1'b0;
      comp_valid_q <= 1'b0;
    end else begin
      part_ready_q <= rt_ready_q;
      if (part_ready_q) begin
        comp_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_f_re_q <= '0;
      part_f_im_q <= '0;
      part_s_re_q <= '0;
      part_s_im_q <= '0;
      part_r_re_q <= '0;
      part_r_im_q <= '0;
      comp_q    <= '0;
    end else begin
      if (rt_ready_q) begin
        part_f_re_q <= part_f_re_c;
        part_f_im_q <= part_f_im_c;
        part_s_re_q <= part_s_re_c;
        part_s_im_q <= part_s_im_c;
        part_r_re_q <= part_r_re_c;
        part_r_im_q <= part_r_im_c;
      end
      if (part_ready_q) begin
        comp_q <= '{
            f_re: SWR_ITR_COMP_F_W'($signed(comp_f_re_c) >>> 12),
            f_im: SWR_ITR_COMP_F_W'($signed(comp_f_im_c) >>> 12),
            s_re: SWR_ITR_COMP_S_W'($signed(comp_s_re_c) >>> 12),
            s_im: SWR_ITR_COMP_S_W'($signed(comp_s_im_c) >>> 12),
            r_re: SWR_ITR_COMP_R_W'($signed(comp_r_re_c) >>> 4),
            r_im: SWR_ITR_COMP_R_W'($signed(comp_r_im_c) >>> 4)
        };
      end
    end
  end

  assign coef_ok    = ok_q;
  assign coef_shift = shift_q;
  assign coef_tt    = tt_q;
  assign coef_comp  = comp_q;
  assign coef_valid = comp_valid_q;

endmodule
