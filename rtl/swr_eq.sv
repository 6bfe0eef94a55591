// Equalizer: FIR, decision-feedback slicer and loop errors on the bit grid.
module swr_eq
  import swr_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  swr_z_word_t   itr_eq_word,
    input  swr_banks_t    cfg_banks,
    input  swr_lts_upd_t  lts_eq_est,
    output swr_y_word_t   eq_det_word,
    output swr_fb_word_t  eq_loop_fb,
    output swr_tgt_upd_t  eq_ddnp_tgt,
    output swr_snap_hdr_t eq_cfg_snap_hdr,
    output swr_eq_snap_t  eq_cfg_snap
);

  localparam int unsigned Ahead = 3;
  localparam int unsigned History = 6;
  localparam int unsigned WindowLen = History + SWR_LANES + Ahead;
  localparam int unsigned FirProdW = SWR_FIR_W + SWR_Z_W;
  localparam int unsigned FirPartW = FirProdW + 2;
  localparam int unsigned FirSumW = FirProdW + 4;
  localparam int unsigned ThreshW = SWR_TGT_W + 2;
  localparam int unsigned ShiftW = SWR_LTS_W + 1;
  localparam int unsigned LevelW = 11;
  localparam int unsigned TgtProdW = SWR_TGT_W + LevelW;
  localparam int unsigned ExpectW = TgtProdW + 2;
  localparam int unsigned TgtLowW = SWR_TGT_W / 2;
  localparam int unsigned PartW = SWR_TGT_W - TgtLowW + LevelW + 1;
  localparam int unsigned KernelW = SWR_EQ_KE_W + 2;
  localparam int unsigned Edges = SWR_LANES + 3;  // transitions into bits -2 to 8 of a word
  localparam int unsigned LmsCopies = 4;  // one per pair of adapted taps

  typedef logic signed [SWR_FIR_W-1:0] coef_t;
  typedef logic signed [SWR_TGT_W-1:0] tgt_t;
  typedef logic signed [SWR_LTS_W-1:0] est_t;
  typedef logic signed [FirProdW-1:0] fir_prod_t;
  typedef logic signed [FirPartW-1:0] fir_part_t;
  typedef logic signed [ThreshW-1:0] thresh_t;
  typedef logic signed [ShiftW-1:0] shift_t;
  typedef logic signed [LevelW-1:0] level_t;
  typedef logic signed [PartW-1:0] part_t;
  typedef swr_z_t [WindowLen-1:0] window_t;
  typedef swr_y_t [SWR_LANES-1:0] y_lanes_t;
  typedef tgt_t [SWR_TGT_TAPS-1:0] target_t;
  typedef est_t [SWR_LTS_CLASSES-1:0] estimates_t;
  typedef logic [SWR_LTS_TAPS-1:0][SWR_LTS_CLASSES-1:0][SWR_EQ_KE_W-1:0] table_t;
  typedef logic signed [KernelW-1:0] kernel_t;

  // A transition's sign and class, for the kernel terms
  typedef struct packed {
    logic       present;
    logic       fall;
    logic [2:0] klass;
  } edge_t;

  // Lane n's tap j reads window entry n + 9 - j, a look-ahead sample from entry 14 on.
  function automatic logic ahead_pair(int n, int j);
    return n + 9 - j >= History + SWR_LANES;
  endfunction

  function automatic fir_prod_t product(fir_prod_t [SWR_LANES-1:0][SWR_FIR_TAPS-1:0] all, int n,
                                        int j);
    return ahead_pair(n, j) ? '0 : all[n][j];
  endfunction

  // Tag 3 names no bank, and the case keeps every read inside the arrays.
  function automatic target_t target_of(target_t [SWR_BANKS-1:0] all, logic [SWR_BANK_W-1:0] tag);
    case (tag)
      2'd1: return all[1];
      2'd2: return all[2];
      default: return all[0];
    endcase
  endfunction

  function automatic table_t table_of(table_t [SWR_BANKS-1:0] all, logic [SWR_BANK_W-1:0] tag);
    case (tag)
      2'd1: return all[1];
      2'd2: return all[2];
      default: return all[0];
    endcase
  endfunction

  function automatic estimates_t estimates_of(estimates_t [SWR_BANKS-1:0] all,
                                              logic [SWR_BANK_W-1:0] tag);
    case (tag)
      2'd1: return all[1];
      2'd2: return all[2];
      default: return all[0];
    endcase
  endfunction

  // ADAPTED STATE
  coef_t [SWR_FIR_TAPS-1:0] coef_next;
  coef_t [SWR_FIR_TAPS-1:0] coef_use_q;
  target_t [SWR_BANKS-1:0] target;
  estimates_t [SWR_BANKS-1:0] estimate_next;
  table_t [SWR_BANKS-1:0] kernel_table;

  swr_ctl_t fb_ctl;
  logic [SWR_LANES-1:0] fb_ahat;
  swr_e_t [SWR_LANES-1:0] fb_err;
  swr_e_t [LmsCopies-1:0][SWR_LANES-1:0] lms_err;
  window_t [LmsCopies-1:0] lms_window;
  logic [1:0] fb_history;

  // FIRST HOLDING REGISTER
  // A word with samples waits for the next word, which lends it the look-ahead samples.
  swr_ctl_t emit_ctl;
  swr_z_t [SWR_LANES-1:0] hold_smp;
  logic emit;
  logic ahead_ok;

  swr_eq_hold #(
      .DataW($bits(hold_smp))
  ) u_first_hold (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_ctl   (itr_eq_word.ctl),
      .in_data  (itr_eq_word.smp),
      .out_ctl  (emit_ctl),
      .out_data (hold_smp),
      .out_ahead(ahead_ok)
  );

  assign emit = emit_ctl.valid;

  // EMIT: WINDOW AND PRODUCTS
  swr_z_t [History-1:0] fir_hist_q;
  swr_z_t [History-1:0] fir_hist_next;
  swr_z_t [History-1:0] fir_hist_use_q;
  logic sos_next;
  window_t window_c;

  always_comb begin
    for (int k = 0; k < History; k++) window_c[k] = fir_hist_use_q[k];
    for (int k = 0; k < SWR_LANES; k++) window_c[History+k] = hold_smp[k];
    for (int k = 0; k < Ahead; k++) begin
      window_c[History+SWR_LANES+k] = ahead_ok ? itr_eq_word.smp[k] : '0;
    end
  end

  // The new bank's taps are fetched when its first word arrives, to keep the bank
  // select out of the multiplier path. The bank is write-protected while active.
  // The taps of the next emit are then selected a cycle ahead from the adapted
  // taps' next value, so every product starts from a register.
  logic [SWR_FIR_TAPS-1:0][SWR_FIR_W-1:0] load_fir_q;
  logic [SWR_FIR_TAPS-1:0][SWR_FIR_W-1:0] load_fir_next;
  logic bank_load_next;

  assign bank_load_next = itr_eq_word.ctl.valid ? itr_eq_word.ctl.bank_load : emit_ctl.bank_load;

  always_comb begin
    load_fir_next = load_fir_q;
    if (itr_eq_word.ctl.valid && itr_eq_word.ctl.bank_load) begin
      case (itr_eq_word.ctl.bank)
        2'd1: load_fir_next = cfg_banks[1].eq.fir;
        2'd2: load_fir_next = cfg_banks[2].eq.fir;
        default: load_fir_next = cfg_banks[0].eq.fir;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_fir_q <= '0;
      coef_use_q <= '0;
    end else begin
      load_fir_q <= load_fir_next;
      for (int j = 0; j < SWR_FIR_TAPS; j++) begin
        coef_use_q[j] <= bank_load_next ? coef_t'(load_fir_next[j]) : coef_next[j];
      end
    end
  end

  // The history that the next emit reads is also cleared a cycle ahead, from the
  // start flag of the word that will be held then, so the flag gates no product.
  assign sos_next = itr_eq_word.ctl.valid ? itr_eq_word.ctl.sos : emit_ctl.sos;

  always_comb begin
    fir_hist_next = fir_hist_q;
    if (emit && !emit_ctl.empty) fir_hist_next = hold_smp[SWR_LANES-1-:History];
    else if (emit && emit_ctl.sos) fir_hist_next = '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fir_hist_q     <= '0;
      fir_hist_use_q <= '0;
    end else begin
      fir_hist_q     <= fir_hist_next;
      fir_hist_use_q <= sos_next ? '0 : fir_hist_next;
    end
  end

  swr_ctl_t ctl_p;
  fir_prod_t [SWR_LANES-1:0][SWR_FIR_TAPS-1:0] prod_p;  // look-ahead pairs unused
  window_t window_p;
  coef_t [Ahead-1:0] coef_ahead_p;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ctl_p <= '0;
    else if (emit) ctl_p <= emit_ctl;
    else ctl_p.valid <= 1'b0;
  end

  // The look-ahead samples come with the arriving word, so their products are
  // formed a stage later from the registered window and taps, and join the sum
  // in the output stage. The products, window and taps load in every cycle, so
  // the emit, which also comes from the arriving word, drives no enable. The
  // next stage reads them only after an emit.
  always_ff @(posedge clk) begin
    window_p     <= window_c;
    coef_ahead_p <= coef_use_q[Ahead-1:0];
    for (int n = 0; n < SWR_LANES; n++) begin
      for (int j = 0; j < SWR_FIR_TAPS; j++) begin
        if (!ahead_pair(n, j)) prod_p[n][j] <= coef_use_q[j] * window_c[n+9-j];
      end
    end
  end

  // PARTIAL SUMS
  swr_ctl_t ctl_a;
  fir_part_t [SWR_LANES-1:0][2:0] part_a;
  fir_prod_t [SWR_LANES-1:0][Ahead-1:0] ahead_a;  // look-ahead products by tap
  window_t window_a;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ctl_a <= '0;
    else if (ctl_p.valid) ctl_a <= ctl_p;
    else ctl_a.valid <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (ctl_p.valid) begin
      window_a <= window_p;
      for (int n = 0; n < SWR_LANES; n++) begin
        part_a[n][0] <= FirPartW'(product(
            prod_p, n, 0
        )) + FirPartW'(product(
            prod_p, n, 1
        )) + FirPartW'(product(
            prod_p, n, 2
        )) + FirPartW'(prod_p[n][3]);
        part_a[n][1] <= FirPartW'(prod_p[n][4]) + FirPartW'(prod_p[n][5]) +
                        FirPartW'(prod_p[n][6]) + FirPartW'(prod_p[n][7]);
        part_a[n][2] <= FirPartW'(prod_p[n][8]) + FirPartW'(prod_p[n][9]);
        for (int j = 0; j < Ahead; j++) begin
          if (ahead_pair(n, j)) ahead_a[n][j] <= coef_ahead_p[j] * window_p[n+9-j];
          else ahead_a[n][j] <= '0;
        end
      end
    end
  end

  // OUTPUT SAMPLE AND SLICER THRESHOLDS
  swr_ctl_t ctl_y;
  y_lanes_t y_y;
  y_lanes_t y_c;
  thresh_t [3:0] thresh_y;
  thresh_t [3:0] thresh_c;
  window_t window_y;
  target_t target_a;

  assign target_a = target_of(target, ctl_a.bank);

  always_comb begin
    for (int n = 0; n < SWR_LANES; n++) begin
      logic signed [FirSumW-1:0] sum;
      logic signed [FirSumW-9:0] rounded;
      sum = FirSumW'(part_a[n][0]) + FirSumW'(part_a[n][1]) + FirSumW'(part_a[n][2]) +
          FirSumW'(ahead_a[n][0]) + FirSumW'(ahead_a[n][1]) + FirSumW'(ahead_a[n][2]);
      rounded = (FirSumW - 8)'((sum + FirSumW'(128)) >>> 8);
      if (ctl_a.empty) y_c[n] = '0;
      else if (rounded > 127) y_c[n] = 8'sd127;
      else if (rounded < -128) y_c[n] = -8'sd128;
      else y_c[n] = SWR_Y_W'(rounded);
    end
    // index bit 1 is the previous decision, bit 0 the one before it
    for (int k = 0; k < 4; k++) begin
      thresh_c[k] = (k[1] ? ThreshW'(target_a[0]) : -ThreshW'(target_a[0])) +
                    (k[0] ? ThreshW'(target_a[1]) : -ThreshW'(target_a[1]));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ctl_y <= '0;
    else if (ctl_a.valid) ctl_y <= ctl_a;
    else ctl_y.valid <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (ctl_a.valid) begin
      y_y      <= y_c;
      thresh_y <= thresh_c;
      window_y <= window_a;
    end
  end

  // DECISION-FEEDBACK SLICER
  // The compares are made for all four histories first, so the lane chain is muxes only.
  logic [SWR_LANES-1:0][3:0] candidate;
  logic [SWR_LANES-1:0] ahat_c;
  logic [1:0] slice_hist_q;
  logic [1:0] slice_prev;

  assign slice_prev = ctl_y.sos ? 2'b00 : slice_hist_q;

  always_comb begin
    logic [1:0] recent;
    for (int n = 0; n < SWR_LANES; n++) begin
      for (int k = 0; k < 4; k++) begin
        candidate[n][k] = (ThreshW'(y_y[n]) <<< 4) >= thresh_y[k];
      end
    end
    recent = slice_prev;
    for (int n = 0; n < SWR_LANES; n++) begin
      ahat_c[n] = !ctl_y.empty && candidate[n][recent];
      recent    = {ahat_c[n], recent[1]};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) slice_hist_q <= '0;
    else if (ctl_y.valid && !ctl_y.empty) slice_hist_q <= {ahat_c[7], ahat_c[6]};
    else if (ctl_y.valid && ctl_y.sos) slice_hist_q <= '0;
  end

  swr_ctl_t ctl_d;
  y_lanes_t y_d;
  logic [SWR_LANES-1:0] ahat_d;
  window_t window_d;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ctl_d <= '0;
    else if (ctl_y.valid) ctl_d <= ctl_y;
    else ctl_d.valid <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (ctl_y.valid) begin
      y_d      <= y_y;
      ahat_d   <= ahat_c;
      window_d <= window_y;
    end
  end

  assign eq_det_word.ctl = ctl_d;
  assign eq_det_word.smp = y_d;

  // SECOND HOLDING REGISTER
  // The error of lane 7 needs the next word's first decision, so words wait once more here.
  typedef struct packed {
    y_lanes_t             y;
    logic [SWR_LANES-1:0] ahat;
    window_t              window;
  } decided_t;

  swr_ctl_t release_ctl;
  decided_t decided_d;
  decided_t decided_rel;
  logic release_now;
  logic next_bit_ok;

  assign decided_d = '{y: y_d, ahat: ahat_d, window: window_d};

  swr_eq_hold #(
      .DataW($bits(decided_t))
  ) u_second_hold (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_ctl   (ctl_d),
      .in_data  (decided_d),
      .out_ctl  (release_ctl),
      .out_data (decided_rel),
      .out_ahead(next_bit_ok)
  );

  assign release_now = release_ctl.valid;

  // RELEASE: CLASSES AND SHIFTED LEVELS
  logic [3:0] bit_hist_q;
  level_t [1:0] level_hist_q;
  logic [SWR_LANES+4:0] bits;
  shift_t [SWR_LANES:0] shift;
  level_t [SWR_LANES-1:0] level_c;
  estimates_t est_rel_q;
  edge_t [SWR_LANES:0] edge_c;
  edge_t [1:0] edge_hist_q;

  // The estimates of the held word's bank are selected a cycle ahead from their
  // next values, which keeps the bank select off the class and shift logic.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) est_rel_q <= '0;
    else est_rel_q <= estimates_of(estimate_next, ctl_d.valid ? ctl_d.bank : release_ctl.bank);
  end

  // bits[4+i] is decision i of the word, bits[3:0] the four before it
  always_comb begin
    bits = {next_bit_ok && ahat_d[0], decided_rel.ahat, release_ctl.sos ? 4'b0000 : bit_hist_q};
    for (int i = 0; i <= SWR_LANES; i++) begin
      logic [1:0] run_less_one;
      logic [2:0] klass;
      run_less_one = 2'd0;
      if (bits[i+2] == bits[i+3]) begin
        run_less_one = 2'd1;
        if (bits[i+1] == bits[i+3]) begin
          run_less_one = 2'd2;
          if (bits[i] == bits[i+3]) run_less_one = 2'd3;
        end
      end
      klass = {!bits[i+4], run_less_one};
      edge_c[i].present = !(bits[i+4] == bits[i+3] || (i == SWR_LANES && !next_bit_ok));
      edge_c[i].fall = !bits[i+4];
      edge_c[i].klass = klass;
      if (!edge_c[i].present) shift[i] = '0;
      else if (bits[i+4]) shift[i] = ShiftW'(est_rel_q[klass]);
      else shift[i] = -ShiftW'(est_rel_q[klass]);
    end
    for (int n = 0; n < SWR_LANES; n++) begin
      level_c[n] = (bits[n+4] ? level_t'(256) : -level_t'(256)) - LevelW'(shift[n]) -
                   LevelW'(shift[n+1]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bit_hist_q   <= '0;
      level_hist_q <= {-level_t'(256), -level_t'(256)};
      edge_hist_q  <= '0;
    end else if (release_now && !release_ctl.empty) begin
      bit_hist_q   <= decided_rel.ahat[SWR_LANES-1-:4];
      level_hist_q <= level_c[SWR_LANES-1-:2];
      edge_hist_q  <= edge_c[SWR_LANES-1-:2];
    end else if (release_now && release_ctl.sos) begin
      bit_hist_q   <= '0;
      level_hist_q <= {-level_t'(256), -level_t'(256)};
      edge_hist_q  <= '0;
    end
  end

  // levels_x[k] is v of bit k-2, so the two oldest are the previous word's last two
  swr_ctl_t ctl_x;
  y_lanes_t y_x;
  logic [SWR_LANES-1:0] ahat_x;
  window_t window_x;
  level_t [SWR_LANES+1:0] levels_x;
  target_t target_x;
  logic [1:0] history_x;
  edge_t [Edges-1:0] edges_x;  // entry e is the transition into bit e-2
  edge_t [Edges-1:0] edges_rel;
  logic [Edges-1:0][SWR_LTS_CLASSES-1:0] class_sel_x;  // one-hot class of a present transition

  assign edges_rel = {edge_c, release_ctl.sos ? (2 * $bits(edge_t))'(0) : edge_hist_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ctl_x <= '0;
    else if (release_now) ctl_x <= release_ctl;
    else ctl_x.valid <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (release_now) begin
      y_x       <= decided_rel.y;
      ahat_x    <= decided_rel.ahat;
      window_x  <= decided_rel.window;
      levels_x  <= {level_c, release_ctl.sos ? {-level_t'(256), -level_t'(256)} : level_hist_q};
      target_x  <= target_of(target, release_ctl.bank);
      history_x <= bits[3:2];
      edges_x   <= edges_rel;
      for (int e = 0; e < Edges; e++) begin
        class_sel_x[e] <= edges_rel[e].present ? SWR_LTS_CLASSES'(1) << edges_rel[e].klass : '0;
      end
    end
  end

  // TARGET PRODUCTS
  swr_ctl_t ctl_t;
  y_lanes_t y_t;
  logic [SWR_LANES-1:0] ahat_t;
  window_t window_t_q;
  level_t [SWR_LANES-1:0] level_t_q;
  // The target taps are split in halves, whose products with the levels are
  // registered apart and added in the error sum, so each multiply is short
  // behind the fan-out of the target registers. Index 1 is the upper half.
  part_t [SWR_LANES-1:0][1:0] first_t;
  part_t [SWR_LANES-1:0][1:0] second_t;
  kernel_t [SWR_LANES-1:0][1:0] kernel_t_q;
  logic [1:0] history_t;
  table_t table_x;
  kernel_t [SWR_LANES-1:0][1:0] kernel_c;

  // The bank's table holds the products of the estimates that formed this word's levels.
  assign table_x = table_of(kernel_table, ctl_x.bank);

  // The terms are picked by one-hot classes, registered with the transitions, so
  // no class is decoded here. A falling term is inverted and its one is added in
  // the pair sum. The two pair sums are added in the error stage, inside the sum
  // of the expected sample.
  always_comb begin
    for (int n = 0; n < SWR_LANES; n++) begin
      for (int h = 0; h < 2; h++) begin
        logic [1:0] falls;
        kernel_c[n][h] = '0;
        falls = '0;
        for (int j = 2 * h; j < 2 * h + 2; j++) begin
          logic [SWR_EQ_KE_W-1:0] term;
          term = '0;
          for (int c = 0; c < SWR_LTS_CLASSES; c++) begin
            if (class_sel_x[n+3-j][c]) term = term | table_x[j][c];
          end
          if (edges_x[n+3-j].present && edges_x[n+3-j].fall) begin
            kernel_c[n][h] += ~KernelW'($signed(term));
            falls = falls + 2'd1;
          end else begin
            kernel_c[n][h] += KernelW'($signed(term));
          end
        end
        kernel_c[n][h] += KernelW'(falls);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ctl_t <= '0;
    else if (ctl_x.valid) ctl_t <= ctl_x;
    else ctl_t.valid <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (ctl_x.valid) begin
      y_t        <= y_x;
      ahat_t     <= ahat_x;
      window_t_q <= window_x;
      history_t  <= history_x;
      for (int n = 0; n < SWR_LANES; n++) begin
        level_t_q[n]   <= levels_x[n+2];
        first_t[n][1]  <= signed'(target_x[0][SWR_TGT_W-1:TgtLowW]) * levels_x[n+1];
        first_t[n][0]  <= signed'({1'b0, target_x[0][TgtLowW-1:0]}) * levels_x[n+1];
        second_t[n][1] <= signed'(target_x[1][SWR_TGT_W-1:TgtLowW]) * levels_x[n];
        second_t[n][0] <= signed'({1'b0, target_x[1][TgtLowW-1:0]}) * levels_x[n];
        kernel_t_q[n]  <= kernel_c[n];
      end
    end
  end

  // ERROR
  swr_e_t [SWR_LANES-1:0] err_c;

  always_comb begin
    for (int n = 0; n < SWR_LANES; n++) begin
      logic signed [ ExpectW-1:0] expect_sum;
      logic signed [ExpectW-13:0] expected;
      logic signed [ExpectW-12:0] diff;
      expect_sum = (ExpectW'(level_t_q[n]) <<< 8) + (ExpectW'(first_t[n][1]) <<< TgtLowW) +
          ExpectW'(first_t[n][0]) + (ExpectW'(second_t[n][1]) <<< TgtLowW) +
          ExpectW'(second_t[n][0]) - (ExpectW'(kernel_t_q[n][0]) <<< 2) -
          (ExpectW'(kernel_t_q[n][1]) <<< 2);
      expected = (ExpectW - 12)'((expect_sum + ExpectW'(2048)) >>> 12);
      diff = (ExpectW - 11)'(y_t[n]) - (ExpectW - 11)'(expected);
      if (ctl_t.empty) err_c[n] = '0;
      else if (diff > 255) err_c[n] = 9'sd255;
      else if (diff < -256) err_c[n] = -9'sd256;
      else err_c[n] = SWR_E_W'(diff);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fb_ctl <= '0;
    else if (ctl_t.valid) fb_ctl <= ctl_t;
    else fb_ctl.valid <= 1'b0;
  end

  y_lanes_t fb_y;

  // The gradient products read copies of the error and window, one for each
  // pair of adapted taps. They are kept apart from the output registers to
  // split the fan-out of every bit over the tap multipliers.
  (* keep *) swr_e_t [LmsCopies-1:0][SWR_LANES-1:0] lms_err_q;
  (* keep *) window_t [LmsCopies-1:0] lms_window_q;

  assign lms_err    = lms_err_q;
  assign lms_window = lms_window_q;

  always_ff @(posedge clk) begin
    if (ctl_t.valid) begin
      fb_y         <= y_t;
      fb_ahat      <= ahat_t;
      fb_err       <= err_c;
      lms_err_q    <= {LmsCopies{err_c}};
      lms_window_q <= {LmsCopies{window_t_q}};
      fb_history   <= history_t;
    end
  end

  assign eq_loop_fb.ctl  = fb_ctl;
  assign eq_loop_fb.ahat = fb_ahat;
  assign eq_loop_fb.y    = fb_y;
  assign eq_loop_fb.err  = fb_err;

  // ADAPTATION
  swr_eq_state u_state (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_banks          (cfg_banks),
      .lts_eq_est         (lts_eq_est),
      .emit_ctl           (emit_ctl),
      .emit_coef          (coef_use_q),
      .fb_ctl             (fb_ctl),
      .fb_ahat            (fb_ahat),
      .fb_err             (fb_err),
      .lms_err            (lms_err),
      .lms_window         (lms_window),
      .fb_history         (fb_history),
      .state_coef_next    (coef_next),
      .state_target       (target),
      .state_estimate_next(estimate_next),
      .state_table        (kernel_table),
      .eq_ddnp_tgt        (eq_ddnp_tgt),
      .eq_cfg_snap_hdr    (eq_cfg_snap_hdr),
      .eq_cfg_snap        (eq_cfg_snap)
  );

endmodule
