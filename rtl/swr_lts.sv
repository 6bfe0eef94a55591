// Transition-shift loop over the decision stream, eight classes.
module swr_lts
  import swr_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  swr_banks_t    cfg_banks,
    // Only the load marker and the tag of the equalized stream are used.
    // verilator lint_off UNUSEDSIGNAL
    input  swr_ctl_t      eq_det_ctl,
    input  swr_dec_word_t det_dec_word,
    // verilator lint_on UNUSEDSIGNAL
    input  swr_tgt_upd_t  eq_lts_tgt,
    output swr_lts_upd_t  lts_ddnp_est,
    output swr_lts_upd_t  lts_cfg_est,
    output swr_snap_hdr_t lts_cfg_snap_hdr,
    output swr_lts_snap_t lts_cfg_snap,
    output swr_close_t    lts_cfg_done
);

  localparam int unsigned SPAN = 3 * SWR_LANES;  // previous, evaluated and arriving word
  localparam int unsigned FIRST_E = 5;  // first bit of the span whose shift is needed
  localparam int unsigned FIRST_ERR = 7;
  localparam int unsigned LAST_ERR = 17;
  localparam int unsigned V_W = 11;
  localparam int unsigned GV_W = 21;
  localparam int unsigned X_W = 23;
  localparam int unsigned ERR_W = 12;
  localparam int unsigned H_W = 11;
  localparam int unsigned HE_W = 23;
  localparam int unsigned Z_W = 25;
  localparam int unsigned PSUM_W = 28;
  localparam int unsigned S_W = 32;
  localparam int unsigned ACC_W = 24;
  localparam int unsigned DELTA_W = 44;

  typedef logic signed [SWR_TGT_W-1:0] tap_t;
  typedef logic [SWR_LTS_CLASSES-1:0][SWR_LTS_W-1:0] est_t;
  typedef logic signed [ACC_W-1:0] acc_t;

  // Markers that travel with a word to the integrator, so loads, window ends and
  // snapshots reach it in stream order.
  typedef struct packed {
    logic                  load;
    logic                  window_end;
    logic                  close;
    logic                  snap_en;
    logic [SWR_SEQ_W-1:0]  seq;
    logic [SWR_BANK_W-1:0] bank;
    logic                  en;
    logic [3:0]            shift;
    est_t                  est;
  } marker_t;

  function automatic acc_t sat_acc(input logic signed [DELTA_W-1:0] value);
    if (value > DELTA_W'(2 ** (ACC_W - 1) - 1)) begin
      return acc_t'(2 ** (ACC_W - 1) - 1);
    end
    if (value < -DELTA_W'(2 ** (ACC_W - 1))) begin
      return acc_t'(-(2 ** (ACC_W - 1)));
    end
    return acc_t'(value);
  endfunction

  // STREAM POSITION
  logic                  dec_valid;
  logic                  dec_data;
  logic                  dec_close;
  logic                  dec_load;
  logic [SWR_BANK_W-1:0] dec_bank;
  logic [           3:0] window_count;
  logic [           1:0] words_seen;
  logic                  window_end;
  logic                  evaluate;
  logic                  boundary;

  assign dec_valid = det_dec_word.ctl.valid;
  assign dec_data = dec_valid && !det_dec_word.ctl.empty;
  assign dec_close = dec_valid && det_dec_word.ctl.close;
  assign dec_load   = dec_valid && det_dec_word.ctl.bank_load
                   && det_dec_word.ctl.bank < SWR_BANK_W'(SWR_BANKS);
  assign dec_bank = det_dec_word.ctl.bank;
  assign window_end = dec_close || (dec_data && window_count == 4'd15);
  assign evaluate = dec_data && words_seen == 2'd2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_count <= '0;
      words_seen   <= '0;
      boundary     <= 1'b0;
    end else begin
      boundary <= window_end;
      if (dec_close) begin
        window_count <= '0;
        words_seen   <= '0;
      end else if (dec_data) begin
        window_count <= window_count + 4'd1;
        words_seen   <= (words_seen == 2'd2) ? 2'd2 : words_seen + 2'd1;
      end
    end
  end

  // INTEGRATOR STATE SEEN BY THE FRONT STAGES
  logic                  loop_en;
  logic                  step_u2;
  logic                  load_u2;
  logic                  close_u2;
  logic                  snap_u2;
  logic [ SWR_SEQ_W-1:0] seq_u2;
  logic [SWR_BANK_W-1:0] bank_u2;
  est_t                  next_est;

  // TARGET REGISTERS PER BANK
  logic                  ctl_load;
  logic [SWR_BANK_W-1:0] ctl_bank;
  tap_t                  tgt_g1   [SWR_BANKS];
  tap_t                  tgt_g2   [SWR_BANKS];

  assign ctl_load = eq_det_ctl.valid && eq_det_ctl.bank_load;
  assign ctl_bank = eq_det_ctl.bank;

  for (genvar b = 0; b < SWR_BANKS; b++) begin : g_target
    always_ff @(posedge clk) begin
      if (eq_lts_tgt.valid && eq_lts_tgt.bank == SWR_BANK_W'(b)) begin
        tgt_g1[b] <= tap_t'(eq_lts_tgt.tgt[0]);
        tgt_g2[b] <= tap_t'(eq_lts_tgt.tgt[1]);
      end else if (ctl_load && ctl_bank == SWR_BANK_W'(b)) begin
        tgt_g1[b] <= tap_t'(cfg_banks[b].eq.tgt[0]);
        tgt_g2[b] <= tap_t'(cfg_banks[b].eq.tgt[1]);
      end
    end
  end

  // ESTIMATES AND TARGET IN USE
  logic [SWR_BANK_W-1:0] use_bank;
  est_t                  use_est;
  tap_t                  use_g1;
  tap_t                  use_g2;
  est_t                  load_est;
  logic                  load_en;
  logic [           3:0] load_shift;
  logic                  landed;
  logic [SWR_BANK_W-1:0] landed_bank;

  always_comb begin
    case (dec_bank)
      2'd1: begin
        load_en    = cfg_banks[1].lts.en;
        load_shift = cfg_banks[1].lts.shift;
        load_est   = cfg_banks[1].lts.est;
      end
      2'd2: begin
        load_en    = cfg_banks[2].lts.en;
        load_shift = cfg_banks[2].lts.shift;
        load_est   = cfg_banks[2].lts.est;
      end
      default: begin
        load_en    = cfg_banks[0].lts.en;
        load_shift = cfg_banks[0].lts.shift;
        load_est   = cfg_banks[0].lts.est;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      use_bank <= '0;
    end else if (dec_load) begin
      use_bank <= dec_bank;
    end
  end

  always_ff @(posedge clk) begin
    if (dec_load) begin
      use_est <= load_est;
    end else if ((load_u2 || (step_u2 && loop_en)) && bank_u2 == use_bank) begin
      use_est <= next_est;
    end
    if (dec_load || boundary) begin
      case (dec_load ? dec_bank : use_bank)
        2'd1: begin
          use_g1 <= tgt_g1[1];
          use_g2 <= tgt_g2[1];
        end
        2'd2: begin
          use_g1 <= tgt_g1[2];
          use_g2 <= tgt_g2[2];
        end
        default: begin
          use_g1 <= tgt_g1[0];
          use_g2 <= tgt_g2[0];
        end
      endcase
    end
  end

  // WORD HISTORY
  logic [2*SWR_LANES-1:0]              hist_bits;
  logic [2*SWR_LANES-1:0][SWR_Y_W-1:0] hist_y;
  logic [2*SWR_LANES-1:0]              hist_live;
  logic [  SWR_LANES-1:0]              word_live;

  always_comb begin
    for (int l = 0; l < SWR_LANES; l++) begin
      word_live[l] = det_dec_word.llr[l] != '0;
    end
  end

  // The bits and flags of the history are reset because they choose the class of
  // every later sum, and an unknown class would reach the accumulators in a
  // netlist started from X.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_bits <= '0;
      hist_live <= '0;
    end else if (dec_data) begin
      hist_bits <= {det_dec_word.hard, hist_bits[2*SWR_LANES-1:SWR_LANES]};
      hist_live <= {word_live, hist_live[2*SWR_LANES-1:SWR_LANES]};
    end
  end

  always_ff @(posedge clk) begin
    if (dec_data) begin
      hist_y <= {det_dec_word.y, hist_y[2*SWR_LANES-1:SWR_LANES]};
    end
  end

  // L0: CLASSES AND SHIFTED LEVELS
  logic [SPAN-1:0] span_bits;
  logic signed [SWR_LTS_W:0] shift_d[FIRST_E:LAST_ERR+1];
  logic signed [V_W-1:0] level_d[FIRST_E:LAST_ERR];
  logic [SWR_LANES-1:0] used_d;
  logic [SWR_LANES-1:0] rising_d;
  logic [SWR_LANES-1:0][2:0] class_d;
  logic [2:0] span_class[FIRST_E:LAST_ERR+1];

  always_comb begin
    logic [1:0] run;
    logic [2:0] cls;
    span_bits = {det_dec_word.hard, hist_bits};
    for (int j = FIRST_E; j <= LAST_ERR + 1; j++) begin
      run = 2'd0;
      if (span_bits[j-2] == span_bits[j-1]) begin
        run = 2'd1;
        if (span_bits[j-3] == span_bits[j-1]) begin
          run = 2'd2;
          if (span_bits[j-4] == span_bits[j-1]) begin
            run = 2'd3;
          end
        end
      end
      cls = {!span_bits[j], run};
      span_class[j] = cls;
      if (span_bits[j] == span_bits[j-1]) begin
        shift_d[j] = '0;
      end else if (span_bits[j]) begin
        shift_d[j] = (SWR_LTS_W + 1)'($signed(use_est[cls]));
      end else begin
        shift_d[j] = -(SWR_LTS_W + 1)'($signed(use_est[cls]));
      end
    end
    for (int l = 0; l < SWR_LANES; l++) begin
      class_d[l]  = span_class[SWR_LANES+l];
      rising_d[l] = span_bits[SWR_LANES+l];
      used_d[l]   = span_bits[SWR_LANES+l] != span_bits[SWR_LANES+l-1];
    end
    for (int j = FIRST_E; j <= LAST_ERR; j++) begin
      level_d[j] = (span_bits[j] ? V_W'(256) : -V_W'(256)) - V_W'(shift_d[j]) - V_W'(shift_d[j+1]);
    end
  end

  logic valid_l1;
  marker_t mark_in;
  marker_t mark_l1;
  tap_t g1_l1;
  tap_t g2_l1;
  logic signed [V_W-1:0] level_l1[FIRST_E:LAST_ERR];
  logic signed [SWR_Y_W-1:0] y_l1[FIRST_ERR:LAST_ERR];
  logic [LAST_ERR:FIRST_ERR] live_l1;
  logic [SWR_LANES-1:0] used_l1;
  logic [SWR_LANES-1:0] rising_l1;
  logic [SWR_LANES-1:0][2:0] class_l1;

  always_comb begin
    mark_in.load       = dec_load;
    mark_in.window_end = window_end;
    mark_in.close      = dec_close;
    mark_in.snap_en    = det_dec_word.ctl.snap_en;
    mark_in.seq        = det_dec_word.ctl.seq;
    mark_in.bank       = dec_bank;
    mark_in.en         = load_en;
    mark_in.shift      = load_shift;
    mark_in.est        = load_est;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_l1 <= 1'b0;
    end else begin
      valid_l1 <= dec_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (dec_valid) begin
      mark_l1   <= mark_in;
      g1_l1     <= use_g1;
      g2_l1     <= use_g2;
      level_l1  <= level_d;
      rising_l1 <= rising_d;
      class_l1  <= class_d;
      for (int j = FIRST_ERR; j < 2 * SWR_LANES; j++) begin
        y_l1[j]    <= hist_y[j];
        live_l1[j] <= hist_live[j];
      end
      for (int j = 2 * SWR_LANES; j <= LAST_ERR; j++) begin
        y_l1[j]    <= det_dec_word.y[j-2*SWR_LANES];
        live_l1[j] <= word_live[j-2*SWR_LANES];
      end
      for (int l = 0; l < SWR_LANES; l++) begin
        used_l1[l] <= evaluate && used_d[l];
      end
    end
  end

  // L1: TARGET PRODUCTS
  logic valid_l2;
  marker_t mark_l2;
  tap_t g1_l2;
  tap_t g2_l2;
  logic signed [V_W-1:0] level_l2[FIRST_ERR:LAST_ERR];
  logic signed [GV_W-1:0] gv_l2[FIRST_ERR:LAST_ERR][2];
  logic signed [SWR_Y_W-1:0] y_l2[FIRST_ERR:LAST_ERR];
  logic [LAST_ERR:FIRST_ERR] live_l2;
  logic [SWR_LANES-1:0] used_l2;
  logic [SWR_LANES-1:0] rising_l2;
  logic [SWR_LANES-1:0][2:0] class_l2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_l2 <= 1'b0;
    end else begin
      valid_l2 <= valid_l1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_l1) begin
      mark_l2   <= mark_l1;
      g1_l2     <= g1_l1;
      g2_l2     <= g2_l1;
      y_l2      <= y_l1;
      live_l2   <= live_l1;
      used_l2   <= used_l1;
      rising_l2 <= rising_l1;
      class_l2  <= class_l1;
      for (int j = FIRST_ERR; j <= LAST_ERR; j++) begin
        level_l2[j] <= level_l1[j];
        gv_l2[j][0] <= GV_W'(g1_l1) * GV_W'(level_l1[j-1]);
        gv_l2[j][1] <= GV_W'(g2_l1) * GV_W'(level_l1[j-2]);
      end
    end
  end

  // L2: CORRECTED ERROR
  logic valid_l3;
  marker_t mark_l3;
  tap_t g1_l3;
  tap_t g2_l3;
  logic signed [ERR_W-1:0] err_l3[FIRST_ERR:LAST_ERR];
  logic [LAST_ERR:FIRST_ERR] live_l3;
  logic [SWR_LANES-1:0] used_l3;
  logic [SWR_LANES-1:0] rising_l3;
  logic [SWR_LANES-1:0][2:0] class_l3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_l3 <= 1'b0;
    end else begin
      valid_l3 <= valid_l2;
    end
  end

  always_ff @(posedge clk) begin
    logic signed [X_W-1:0] expected;
    if (valid_l2) begin
      mark_l3   <= mark_l2;
      g1_l3     <= g1_l2;
      g2_l3     <= g2_l2;
      live_l3   <= live_l2;
      used_l3   <= used_l2;
      rising_l3 <= rising_l2;
      class_l3  <= class_l2;
      for (int j = FIRST_ERR; j <= LAST_ERR; j++) begin
        expected = (X_W'(level_l2[j]) <<< 8) + X_W'(gv_l2[j][0]) + X_W'(gv_l2[j][1]);
        err_l3[j] <= (ERR_W'(y_l2[j]) <<< 2) - ERR_W'((expected + X_W'(512)) >>> 10);
      end
    end
  end

  // L3: DERIVATIVE PRODUCTS
  logic signed [H_W-1:0] kernel_d[3];

  assign kernel_d[0] = H_W'(256) + H_W'(g1_l3);
  assign kernel_d[1] = H_W'(g1_l3) + H_W'(g2_l3);
  assign kernel_d[2] = H_W'(g2_l3);

  logic valid_l4;
  marker_t mark_l4;
  logic signed [ERR_W-1:0] before_l4[SWR_LANES];
  logic signed [HE_W-1:0] he_l4[SWR_LANES][3];
  logic [SWR_LANES-1:0] used_l4;
  logic [SWR_LANES-1:0] rising_l4;
  logic [SWR_LANES-1:0][2:0] class_l4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_l4 <= 1'b0;
    end else begin
      valid_l4 <= valid_l3;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_l3) begin
      mark_l4   <= mark_l3;
      rising_l4 <= rising_l3;
      class_l4  <= class_l3;
      for (int l = 0; l < SWR_LANES; l++) begin
        used_l4[l]   <= used_l3[l] && live_l3[SWR_LANES+l-1] && live_l3[SWR_LANES+l]
                     && live_l3[SWR_LANES+l+1] && live_l3[SWR_LANES+l+2];
        before_l4[l] <= err_l3[SWR_LANES+l-1];
        for (int n = 0; n < 3; n++) begin
          he_l4[l][n] <= HE_W'(kernel_d[n]) * HE_W'(err_l3[SWR_LANES+l+n]);
        end
      end
    end
  end

  // L4: GRADIENT OF EACH TRANSITION
  logic valid_l5;
  marker_t mark_l5;
  logic signed [Z_W-1:0] grad_l5[SWR_LANES];
  logic [SWR_LANES-1:0][2:0] class_l5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_l5 <= 1'b0;
    end else begin
      valid_l5 <= valid_l4;
    end
  end

  always_ff @(posedge clk) begin
    logic signed [Z_W-1:0] z;
    if (valid_l4) begin
      mark_l5  <= mark_l4;
      class_l5 <= class_l4;
      for (int l = 0; l < SWR_LANES; l++) begin
        z = (Z_W'(before_l4[l]) <<< 8) + Z_W'(he_l4[l][0]) + Z_W'(he_l4[l][1]) + Z_W'(he_l4[l][2]);
        if (!used_l4[l]) begin
          grad_l5[l] <= '0;
        end else if (rising_l4[l]) begin
          grad_l5[l] <= -z;
        end else begin
          grad_l5[l] <= z;
        end
      end
    end
  end

  // L5: PARTIAL SUMS PER CLASS
  logic valid_l6;
  marker_t mark_l6;
  logic signed [PSUM_W-1:0] psum_l6[SWR_LTS_CLASSES][2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_l6 <= 1'b0;
    end else begin
      valid_l6 <= valid_l5;
    end
  end

  always_ff @(posedge clk) begin
    logic signed [PSUM_W-1:0] sum;
    if (valid_l5) begin
      mark_l6 <= mark_l5;
      for (int c = 0; c < SWR_LTS_CLASSES; c++) begin
        for (int h = 0; h < 2; h++) begin
          sum = '0;
          for (int l = 4 * h; l < 4 * h + 4; l++) begin
            if (class_l5[l] == 3'(c)) begin
              sum += PSUM_W'(grad_l5[l]);
            end
          end
          psum_l6[c][h] <= sum;
        end
      end
    end
  end

  // L6: WINDOW SUMS
  logic signed [S_W-1:0] window_sum[SWR_LTS_CLASSES];
  logic signed [S_W-1:0] total_d[SWR_LTS_CLASSES];
  logic marked_u1;
  logic step_u1;
  logic load_u1;
  marker_t mark_u1;
  logic signed [S_W-1:0] total_u1[SWR_LTS_CLASSES];

  always_comb begin
    for (int c = 0; c < SWR_LTS_CLASSES; c++) begin
      total_d[c] = window_sum[c] + S_W'(psum_l6[c][0]) + S_W'(psum_l6[c][1]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < SWR_LTS_CLASSES; c++) begin
        window_sum[c] <= '0;
      end
      marked_u1 <= 1'b0;
    end else begin
      marked_u1 <= valid_l6 && (mark_l6.window_end || mark_l6.load);
      if (valid_l6) begin
        for (int c = 0; c < SWR_LTS_CLASSES; c++) begin
          window_sum[c] <= (mark_l6.window_end || mark_l6.load) ? '0 : total_d[c];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_l6) begin
      mark_u1  <= mark_l6;
      total_u1 <= total_d;
    end
  end

  // U1: STEP OF EACH CLASS
  // The run-2 mean is taken out of the step rather than the accumulator, so the
  // accumulator update is a single add and back-to-back window ends need no bypass.
  logic [3:0] loop_shift;
  logic en_u1;
  logic [3:0] shift_u1;
  logic signed [DELTA_W-1:0] delta_d[SWR_LTS_CLASSES];
  logic signed [DELTA_W-1:0] run2_d;
  logic signed [DELTA_W-1:0] mean_d;
  logic round_up;  // alternates the rounding of odd run-2 sums
  acc_t loaded_d[SWR_LTS_CLASSES];
  logic signed [ACC_W:0] step_u2_value[SWR_LTS_CLASSES];
  acc_t loaded_u2[SWR_LTS_CLASSES];

  // A load word brings no transitions, so its step is zero whatever the gain, and
  // the gain in force can be used for every word.
  assign step_u1  = marked_u1 && mark_u1.window_end;
  assign load_u1  = marked_u1 && mark_u1.load;
  assign en_u1    = loop_en;
  assign shift_u1 = loop_shift;

  always_comb begin
    logic signed [SWR_LTS_W:0] run2_sum;
    for (int c = 0; c < SWR_LTS_CLASSES; c++) begin
      delta_d[c] = (DELTA_W'(total_u1[c]) <<< 10) >>> shift_u1;
    end
    run2_d = delta_d[1] + delta_d[5];
    mean_d = (run2_d + (round_up ? DELTA_W'(1) : DELTA_W'(0))) >>> 1;
    run2_sum = (SWR_LTS_W + 1)'($signed(mark_u1.est[1])) +
        (SWR_LTS_W + 1)'($signed(mark_u1.est[5]));
    for (int c = 0; c < SWR_LTS_CLASSES; c++) begin
      if (mark_u1.en) begin
        loaded_d[c] =
            sat_acc((DELTA_W'($signed(mark_u1.est[c])) <<< 16) - (DELTA_W'(run2_sum) <<< 15));
      end else begin
        loaded_d[c] = acc_t'($signed(mark_u1.est[c])) <<< 16;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_en    <= 1'b0;
      loop_shift <= '0;
      round_up   <= 1'b0;
      step_u2    <= 1'b0;
      load_u2    <= 1'b0;
    end else begin
      step_u2 <= step_u1;
      load_u2 <= load_u1;
      if (load_u1) begin
        loop_en    <= mark_u1.en;
        loop_shift <= mark_u1.shift;
        round_up   <= 1'b0;
      end else if (step_u1 && en_u1 && run2_d[0]) begin
        round_up <= !round_up;
      end
    end
  end

  always_ff @(posedge clk) begin
    logic signed [DELTA_W-1:0] step;
    if (step_u1 || load_u1) begin
      close_u2  <= mark_u1.close;
      snap_u2   <= mark_u1.snap_en;
      seq_u2    <= mark_u1.seq;
      bank_u2   <= mark_u1.bank;
      loaded_u2 <= loaded_d;
      for (int c = 0; c < SWR_LTS_CLASSES; c++) begin
        step = en_u1 ? delta_d[c] - mean_d : '0;
        if (step > DELTA_W'(2 ** ACC_W - 1)) begin
          step_u2_value[c] <= (ACC_W + 1)'(2 ** ACC_W - 1);
        end else if (step < -DELTA_W'(2 ** ACC_W)) begin
          step_u2_value[c] <= -(ACC_W + 1)'(2 ** ACC_W);
        end else begin
          step_u2_value[c] <= (ACC_W + 1)'(step);
        end
      end
    end
  end

  // U2: ACCUMULATE
  acc_t acc     [SWR_LTS_CLASSES];
  acc_t acc_next[SWR_LTS_CLASSES];

  always_comb begin
    for (int c = 0; c < SWR_LTS_CLASSES; c++) begin
      if (load_u2) begin
        acc_next[c] = loaded_u2[c];
      end else if (step_u2) begin
        acc_next[c] = sat_acc(DELTA_W'(acc[c]) + DELTA_W'(step_u2_value[c]));
      end else begin
        acc_next[c] = acc[c];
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

  // REPORTS
  // The reported estimates are held apart from the accumulators, which a load of
  // the next bank changes before that bank's first report.
  est_t report_est;
  est_t snap_est;
  logic reported;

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

endmodule
