// DDNP unit with three table copies, six branch-metric lanes and adaptation.
module swr_ddnp
  import swr_pkg::*;
  import swr_ddnp_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  swr_banks_t                       cfg_banks,
    // Only the load marker and the tag of the equalized stream are used.
    // verilator lint_off UNUSEDSIGNAL
    input  swr_ctl_t                         eq_det_ctl,
    // verilator lint_on UNUSEDSIGNAL
    input  swr_bm_req_t    [SWR_ENGINES-1:0] det_ddnp_bm_req,
    output swr_bm_set_t    [SWR_ENGINES-1:0] ddnp_det_bm,
    input  swr_dec_word_t                    det_dec_word,
    input  swr_tgt_upd_t                     eq_ddnp_tgt,
    input  swr_lts_upd_t                     lts_ddnp_est,
    output swr_snap_hdr_t                    ddnp_cfg_snap_hdr,
    output swr_ddnp_snap_t                   ddnp_cfg_snap,
    output swr_close_t                       ddnp_cfg_done
);

  localparam int unsigned BOUNDARY_DELAY = 7;

  // LOAD AND WINDOW BOUNDARIES
  logic                  load;
  logic [SWR_BANK_W-1:0] load_bank;
  logic                  dec_valid;
  logic                  dec_close;
  logic                  dec_data;
  logic [           3:0] dec_count;
  logic                  boundary;

  assign load      = eq_det_ctl.valid && eq_det_ctl.bank_load && eq_det_ctl.bank < 2'(SWR_BANKS);
  assign load_bank = eq_det_ctl.bank;
  assign dec_valid = det_dec_word.ctl.valid;
  assign dec_close = det_dec_word.ctl.close;
  assign dec_data  = dec_valid && !det_dec_word.ctl.empty;

  // The boundary is held back until the adaptation of the window's last word has
  // landed, so a build always holds the whole window.
  logic [BOUNDARY_DELAY-1:0] boundary_pipe;

  assign boundary = boundary_pipe[BOUNDARY_DELAY-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_count     <= '0;
      boundary_pipe <= '0;
    end else begin
      boundary_pipe <= {
        boundary_pipe[BOUNDARY_DELAY-2:0],
        (dec_valid && dec_close) || (dec_data && dec_count == 4'd15)
      };
      if (dec_valid && dec_close) begin
        dec_count <= '0;
      end else if (dec_data) begin
        dec_count <= dec_count + 4'd1;
      end
    end
  end

  // COPY INPUTS AND PENDING UPDATES
  ddnp_copies_t                                         copies;
  logic            [      SWR_BANKS-1:0]                tgt_pending;
  logic            [      SWR_BANKS-1:0]                est_pending;
  logic            [      SWR_BANKS-1:0]                changed;
  logic            [      SWR_BANKS-1:0]                queued;
  logic            [      SWR_BANKS-1:0]                load_pending;
  logic            [   SWR_TGT_TAPS-1:0][SWR_TGT_W-1:0] tgt_held        [SWR_BANKS];
  logic            [SWR_LTS_CLASSES-1:0][SWR_LTS_W-1:0] est_held        [SWR_BANKS];

  ddnp_all_fracs_t                                      fracs;
  logic            [   SWR_PATTERNS-1:0]                adapt_write;
  logic            [     SWR_BANK_W-1:0]                adapt_bank;
  swr_ddnp_entry_t [   SWR_PATTERNS-1:0]                adapt_entry;
  ddnp_fracs_t                                          adapt_frac;
  logic                                                 adapt_change;
  swr_close_t                                           adapt_done;
  logic                                                 adapt_done_snap;

  logic                                                 build_start;
  logic            [     SWR_BANK_W-1:0]                build_bank;
  logic                                                 build_ready;
  logic                                                 build_idle;
  logic                                                 build_lost;
  logic                                                 build_taken;
  logic            [     SWR_BANK_W-1:0]                swap_bank;

  for (genvar b = 0; b < SWR_BANKS; b++) begin : g_copy
    logic this_load;
    logic this_tgt;
    logic this_est;
    logic this_start;
    logic this_adapt;

    assign this_load  = load && load_bank == SWR_BANK_W'(b);
    assign this_tgt   = eq_ddnp_tgt.valid && eq_ddnp_tgt.bank == SWR_BANK_W'(b);
    assign this_est   = lts_ddnp_est.valid && lts_ddnp_est.bank == SWR_BANK_W'(b);
    assign this_start = build_taken && build_bank == SWR_BANK_W'(b);
    assign this_adapt = adapt_bank == SWR_BANK_W'(b);

    always_ff @(posedge clk) begin
      if (this_load) begin
        copies[b].entry <= cfg_banks[b].ddnp.table_bits;
        copies[b].tgt   <= cfg_banks[b].eq.tgt;
        copies[b].est   <= cfg_banks[b].lts.est;
        copies[b].ctl   <= cfg_banks[b].ddnp.ctl;
      end else begin
        if (boundary && tgt_pending[b]) begin
          copies[b].tgt <= tgt_held[b];
        end
        if (boundary && est_pending[b]) begin
          copies[b].est <= est_held[b];
        end
        for (int p = 0; p < SWR_PATTERNS; p++) begin
          if (adapt_write[p] && this_adapt) begin
            copies[b].entry[p] <= adapt_entry[p];
          end
        end
      end
      for (int p = 0; p < SWR_PATTERNS; p++) begin
        if (this_load) begin
          fracs[b][p] <= DDNP_FRAC_W'(4);
        end else if (adapt_write[p] && this_adapt) begin
          fracs[b][p] <= adapt_frac[p];
        end
      end
      if (this_tgt) begin
        tgt_held[b] <= eq_ddnp_tgt.tgt;
      end
      if (this_est) begin
        est_held[b] <= lts_ddnp_est.est;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tgt_pending[b]  <= 1'b0;
        est_pending[b]  <= 1'b0;
        changed[b]      <= 1'b0;
        queued[b]       <= 1'b0;
        load_pending[b] <= 1'b0;
      end else begin
        tgt_pending[b] <= this_tgt || (tgt_pending[b] && !boundary && !this_load);
        est_pending[b] <= this_est || (est_pending[b] && !boundary && !this_load);

        if (this_load) begin
          changed[b] <= 1'b0;
        end else if (adapt_change && this_adapt) begin
          changed[b] <= 1'b1;
        end else if (boundary) begin
          changed[b] <= 1'b0;
        end

        if (this_load || this_start) begin
          queued[b] <= 1'b0;
        end else if (build_lost && swap_bank == SWR_BANK_W'(b)) begin
          queued[b] <= 1'b1;
        end else if (boundary && (tgt_pending[b] || est_pending[b] || changed[b])) begin
          queued[b] <= 1'b1;
        end

        if (this_start) begin
          load_pending[b] <= 1'b0;
        end else if (this_load) begin
          load_pending[b] <= 1'b1;
        end
      end
    end
  end

  // BUILD SCHEDULE
  // A load goes first and may abort a build, so the new bank's copy is ready
  // before the sector's first data window.
  always_comb begin
    build_start = 1'b0;
    build_bank  = '0;
    if (load) begin
      build_start = 1'b1;
      build_bank  = load_bank;
    end else if (|load_pending) begin
      build_start = 1'b1;
      build_bank  = load_pending[0] ? 2'd0 : (load_pending[1] ? 2'd1 : 2'd2);
    end else if (|queued && build_idle) begin
      build_start = 1'b1;
      build_bank  = queued[0] ? 2'd0 : (queued[1] ? 2'd1 : 2'd2);
    end
  end

  assign build_taken = build_start && build_ready;

  ddnp_work_t shadow;
  logic       swap_taps;
  logic       swap_c;
  logic       swap_ivar;
  logic       swap_lvar;

  swr_ddnp_build u_build (
      .clk       (clk),
      .rst_n     (rst_n),
      .copies    (copies),
      .start     (build_start),
      .start_bank(build_bank),
      .ready     (build_ready),
      .idle      (build_idle),
      .lost      (build_lost),
      .swap_bank (swap_bank),
      .swap_taps (swap_taps),
      .swap_c    (swap_c),
      .swap_ivar (swap_ivar),
      .swap_lvar (swap_lvar),
      .shadow    (shadow)
  );

  // WORKING COPIES
  ddnp_works_t works;

  for (genvar b = 0; b < SWR_BANKS; b++) begin : g_work
    logic this_swap;

    assign this_swap = swap_bank == SWR_BANK_W'(b);

    always_ff @(posedge clk) begin
      if (swap_taps && this_swap) begin
        works[b].taps <= shadow.taps;
        works[b].mean <= shadow.mean;
      end
      if (swap_c && this_swap) begin
        works[b].c <= shadow.c;
      end
      if (swap_ivar && this_swap) begin
        works[b].ivar <= shadow.ivar;
      end
      if (swap_lvar && this_swap) begin
        works[b].lvar <= shadow.lvar;
      end
    end
  end

  // BRANCH-METRIC LANES
  for (genvar e = 0; e < SWR_ENGINES; e++) begin : g_lane
    swr_ddnp_lane u_lane (
        .clk            (clk),
        .rst_n          (rst_n),
        .work           (works),
        .det_ddnp_bm_req(det_ddnp_bm_req[e]),
        .ddnp_det_bm    (ddnp_det_bm[e])
    );
  end

  // ADAPTATION
  swr_ddnp_adapt u_adapt (
      .clk            (clk),
      .rst_n          (rst_n),
      .det_dec_word   (det_dec_word),
      .load           (load),
      .load_bank      (load_bank),
      .copies         (copies),
      .fracs          (fracs),
      .works          (works),
      .adapt_write    (adapt_write),
      .adapt_bank     (adapt_bank),
      .adapt_entry    (adapt_entry),
      .adapt_frac     (adapt_frac),
      .adapt_change   (adapt_change),
      .adapt_done     (adapt_done),
      .adapt_done_snap(adapt_done_snap)
  );

  // SNAPSHOT AND DONE
  // The table is read in the cycle after the last landing of the sector's steps,
  // before the next sector's first steps land.
  swr_close_t snap_close_q;
  logic       snap_take_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_close_q      <= '0;
      snap_take_q       <= 1'b0;
      ddnp_cfg_snap_hdr <= '0;
      ddnp_cfg_done     <= '0;
    end else begin
      snap_close_q            <= adapt_done;
      snap_take_q             <= adapt_done.valid && adapt_done_snap;
      ddnp_cfg_snap_hdr.valid <= snap_take_q;
      ddnp_cfg_snap_hdr.seq   <= snap_close_q.seq;
      ddnp_cfg_snap_hdr.bank  <= snap_close_q.bank;
      ddnp_cfg_done           <= snap_close_q;
    end
  end

  always_ff @(posedge clk) begin
    if (snap_take_q) begin
      for (int p = 0; p < SWR_PATTERNS; p++) begin
        case (snap_close_q.bank)
          2'd1:    ddnp_cfg_snap.table_bits[p] <= {8'd0, copies[1].entry[p][55:0]};
          2'd2:    ddnp_cfg_snap.table_bits[p] <= {8'd0, copies[2].entry[p][55:0]};
          default: ddnp_cfg_snap.table_bits[p] <= {8'd0, copies[0].entry[p][55:0]};
        endcase
      end
    end
  end

endmodule
