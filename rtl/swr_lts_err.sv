// Transition-shift loop, stages 0 to 2: classes, corrected levels and errors.
module swr_lts_err
  import swr_pkg::*;
  import swr_lts_pkg::*;
(
    input  logic                                                     clk,
    input  logic                                                     rst_n,
    input  logic                                                     lts_err_valid,
    input  swr_lts_marker_t                                          lts_err_mark,
    input  logic            [SWR_LTS_SPAN-1:0]                       lts_err_bits,
    input  logic            [SWR_LTS_ERRS-1:0][         SWR_Y_W-1:0] lts_err_y,
    input  logic            [SWR_LTS_ERRS-1:0]                       lts_err_live,
    input  logic                                                     lts_err_evaluate,
    input  swr_lts_est_t                                             lts_err_est,
    input  swr_lts_tap_t                                             lts_err_g1,
    input  swr_lts_tap_t                                             lts_err_g2,
    input  logic            [SWR_LTS_TAPS-1:0][SWR_LTS_KERNEL_W-1:0] lts_err_kernel,
    // kernel corrections times the estimates of the cycle before
    input  swr_lts_table_t                                           lts_err_table,
    output logic                                                     err_corr_valid_l3,
    output swr_lts_marker_t                                          err_corr_mark_l3,
    // one copy of the errors for each kernel tap
    output swr_lts_errs_t   [SWR_LTS_TAPS-1:0]                       err_corr_err_l3,
    output logic            [SWR_LTS_ERRS-1:0]                       err_corr_live_l3,
    output swr_lts_edges_t                                           err_corr_edges_l3,
    // kernel of each lane with the sign of its transition
    output swr_lts_kernel_t [   SWR_LANES-1:0]                       err_corr_tap_l3
);

  localparam int unsigned FirstE = SWR_LTS_FIRST_E;
  localparam int unsigned FirstErr = SWR_LTS_FIRST_ERR;
  localparam int unsigned LastErr = SWR_LTS_LAST_ERR;
  localparam int unsigned LastE = LastErr + 1;
  localparam int unsigned VW = SWR_LTS_V_W;
  localparam int unsigned TapLowW = SWR_TGT_W / 2;
  localparam int unsigned GvHighW = SWR_TGT_W - TapLowW + VW;
  localparam int unsigned GvLowW = TapLowW + 1 + VW;
  localparam int unsigned KW = SWR_LTS_K_W;
  localparam int unsigned XW = SWR_LTS_X_W;
  localparam int unsigned ErrW = SWR_LTS_ERR_W;
  localparam int unsigned HW = SWR_LTS_H_W;

  // L0: CLASSES AND SHIFTED LEVELS
  // A level subtracts the shifts of the transitions into and out of its bit. The
  // negated shift of a rising transition is formed as the inverted estimate and
  // a one, so the level needs a single carry chain.
  logic [VW-1:0] neg_shift_d[FirstE:LastE];
  logic [LastE:FirstE] neg_one_d;
  logic [LastE:FirstE] edge_d;
  logic [LastE:FirstE] fall_d;
  logic [2:0] span_class[FirstE:LastE];
  logic [SWR_LTS_CLASSES-1:0] class_sel_d[FirstE:LastE];  // one-hot class of a transition
  logic signed [VW-1:0] level_d[FirstE:LastErr];
  swr_lts_edges_t edges_d;
  swr_lts_kernel_t h_d;

  always_comb begin
    logic [1:0] run;
    logic [2:0] cls;
    for (int j = FirstE; j <= LastE; j++) begin
      run = 2'd0;
      if (lts_err_bits[j-2] == lts_err_bits[j-1]) begin
        run = 2'd1;
        if (lts_err_bits[j-3] == lts_err_bits[j-1]) begin
          run = 2'd2;
          if (lts_err_bits[j-4] == lts_err_bits[j-1]) begin
            run = 2'd3;
          end
        end
      end
      cls = {!lts_err_bits[j], run};
      span_class[j] = cls;
      edge_d[j] = lts_err_bits[j] != lts_err_bits[j-1];
      fall_d[j] = !lts_err_bits[j];
      neg_one_d[j] = edge_d[j] && lts_err_bits[j];
      class_sel_d[j] = edge_d[j] ? SWR_LTS_CLASSES'(1) << cls : '0;
      if (!edge_d[j]) begin
        neg_shift_d[j] = '0;
      end else if (lts_err_bits[j]) begin
        neg_shift_d[j] = ~VW'($signed(lts_err_est[cls]));
      end else begin
        neg_shift_d[j] = VW'($signed(lts_err_est[cls]));
      end
    end
    for (int l = 0; l < SWR_LANES; l++) begin
      edges_d.klass[l]  = span_class[SWR_LANES+l];
      edges_d.rising[l] = lts_err_bits[SWR_LANES+l];
      edges_d.used[l]   = lts_err_evaluate && edge_d[SWR_LANES+l];
    end
    for (int j = FirstE; j <= LastErr; j++) begin
      level_d[j] = (lts_err_bits[j] ? VW'(256) : -VW'(256)) + neg_shift_d[j] + neg_shift_d[j+1] +
          VW'(neg_one_d[j]) + VW'(neg_one_d[j+1]);
    end
    h_d[0] = HW'(256) + (HW'($signed(lts_err_kernel[0])) <<< 2);
    h_d[1] = HW'(256) + HW'(lts_err_g1) + (HW'($signed(lts_err_kernel[1])) <<< 2);
    h_d[2] = HW'(lts_err_g1) + HW'(lts_err_g2) + (HW'($signed(lts_err_kernel[2])) <<< 2);
    h_d[3] = HW'(lts_err_g2) + (HW'($signed(lts_err_kernel[3])) <<< 2);
  end

  logic valid_l1;
  swr_lts_marker_t mark_l1;
  // a copy of the target taps for each error entry, kept apart to split the
  // fan-out of the products
  localparam int unsigned TapCopies = SWR_LTS_ERRS;
  (* keep *) swr_lts_tap_t [TapCopies-1:0] g1_l1;
  (* keep *) swr_lts_tap_t [TapCopies-1:0] g2_l1;
  swr_lts_kernel_t h_l1;
  logic signed [VW-1:0] level_l1[FirstE:LastErr];
  logic [LastE:FirstE] edge_l1;
  logic [LastE:FirstE] fall_l1;
  logic [SWR_LTS_CLASSES-1:0] class_sel_l1[FirstE:LastE];
  logic [SWR_LTS_ERRS-1:0][SWR_Y_W-1:0] y_l1;
  logic [SWR_LTS_ERRS-1:0] live_l1;
  swr_lts_edges_t edges_l1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_l1 <= 1'b0;
    end else begin
      valid_l1 <= lts_err_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (lts_err_valid) begin
      mark_l1      <= lts_err_mark;
      g1_l1        <= {TapCopies{lts_err_g1}};
      g2_l1        <= {TapCopies{lts_err_g2}};
      h_l1         <= h_d;
      level_l1     <= level_d;
      edge_l1      <= edge_d;
      fall_l1      <= fall_d;
      class_sel_l1 <= class_sel_d;
      y_l1         <= lts_err_y;
      live_l1      <= lts_err_live;
      edges_l1     <= edges_d;
    end
  end

  // L1: TARGET PRODUCTS AND KERNEL TERMS
  // The table holds the kernel corrections times the estimates that classified this
  // word one cycle earlier, so the kernel terms need no multiply here. The terms
  // are picked by the one-hot classes of L0, so no class is decoded here. A
  // falling term is inverted and its one is added in the pair sum. The two pair
  // sums are added in L2, inside the sum of the expected level.
  logic signed [KW-1:0] kernel_d[FirstErr:LastErr][2];

  always_comb begin
    logic signed [KW-1:0] term[SWR_LTS_TAPS];
    logic [SWR_LTS_TAPS-1:0] fall;
    logic [SWR_LTS_KE_W-1:0] picked;
    for (int j = FirstErr; j <= LastErr; j++) begin
      for (int n = 0; n < SWR_LTS_TAPS; n++) begin
        picked = '0;
        for (int c = 0; c < SWR_LTS_CLASSES; c++) begin
          if (class_sel_l1[j+1-n][c]) picked = picked | lts_err_table[n][c];
        end
        fall[n] = edge_l1[j+1-n] && fall_l1[j+1-n];
        term[n] = fall[n] ? ~KW'($signed(picked)) : KW'($signed(picked));
      end
      kernel_d[j][0] = term[0] + term[1] + KW'(fall[0]) + KW'(fall[1]);
      kernel_d[j][1] = term[2] + term[3] + KW'(fall[2]) + KW'(fall[3]);
    end
  end

  logic valid_l2;
  swr_lts_marker_t mark_l2;
  swr_lts_kernel_t h_l2;
  logic signed [VW-1:0] level_l2[FirstErr:LastErr];
  // target products by tap, the upper half of the tap apart from the lower one
  logic signed [GvHighW-1:0] gv_high_l2[FirstErr:LastErr][2];
  logic signed [GvLowW-1:0] gv_low_l2[FirstErr:LastErr][2];
  logic signed [KW-1:0] kernel_l2[FirstErr:LastErr][2];
  logic [SWR_LTS_ERRS-1:0][SWR_Y_W-1:0] y_l2;
  logic [SWR_LTS_ERRS-1:0] live_l2;
  swr_lts_edges_t edges_l2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_l2 <= 1'b0;
    end else begin
      valid_l2 <= valid_l1;
    end
  end

  always_ff @(posedge clk) begin
    logic [SWR_TGT_W-1:0] tap;
    if (valid_l1) begin
      mark_l2   <= mark_l1;
      h_l2      <= h_l1;
      y_l2      <= y_l1;
      live_l2   <= live_l1;
      edges_l2  <= edges_l1;
      kernel_l2 <= kernel_d;
      for (int j = FirstErr; j <= LastErr; j++) begin
        level_l2[j] <= level_l1[j];
        for (int t = 0; t < 2; t++) begin
          tap = (t == 0) ? g1_l1[j-FirstErr] : g2_l1[j-FirstErr];
          gv_high_l2[j][t] <= GvHighW'($signed(
              tap[SWR_TGT_W-1:TapLowW]
          )) * GvHighW'(level_l1[j-1-t]);
          gv_low_l2[j][t] <= GvLowW'($signed({1'b0, tap[TapLowW-1:0]})) * GvLowW'(level_l1[j-1-t]);
        end
      end
    end
  end

  // L2: CORRECTED ERROR
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_corr_valid_l3 <= 1'b0;
    end else begin
      err_corr_valid_l3 <= valid_l2;
    end
  end

  // The errors are copied for each kernel tap, and the copies are kept apart to
  // split their fan-out over the products of the next stage.
  (* keep *) swr_lts_errs_t [SWR_LTS_TAPS-1:0] err_copy_l3;

  always_ff @(posedge clk) begin
    logic signed [XW-1:0] expected;
    logic [ErrW-1:0] err;
    if (valid_l2) begin
      err_corr_mark_l3 <= mark_l2;
      for (int l = 0; l < SWR_LANES; l++) begin
        for (int n = 0; n < SWR_LTS_TAPS; n++) begin
          err_corr_tap_l3[l][n] <= edges_l2.rising[l] ? -h_l2[n] : h_l2[n];
        end
      end
      err_corr_live_l3  <= live_l2;
      err_corr_edges_l3 <= edges_l2;
      for (int j = FirstErr; j <= LastErr; j++) begin
        expected = (XW'(level_l2[j]) <<< 8) + (XW'(gv_high_l2[j][0]) <<< TapLowW) +
            XW'(gv_low_l2[j][0]) + (XW'(gv_high_l2[j][1]) <<< TapLowW) + XW'(gv_low_l2[j][1]) -
            (XW'(kernel_l2[j][0]) <<< 2) - (XW'(kernel_l2[j][1]) <<< 2);
        err = (ErrW'($signed(y_l2[j-FirstErr])) <<< 2) - ErrW'((expected + XW'(512)) >>> 10);
        for (int n = 0; n < SWR_LTS_TAPS; n++) begin
          err_copy_l3[n][j-FirstErr] <= err;
        end
      end
    end
  end

  assign err_corr_err_l3 = err_copy_l3;

endmodule
