// Assertions on the DDNP unit's requests, builds, adaptation writes and snapshots.
module swr_ddnp_chk
  import swr_pkg::*;
  import swr_ddnp_pkg::*;
(
    input logic                                      clk,
    input logic                                      rst_n,
    // Only the markers and the tags are checked.
    // verilator lint_off UNUSEDSIGNAL
    input swr_ctl_t                                  eq_det_ctl,
    input swr_dec_word_t                             det_dec_word,
    // verilator lint_on UNUSEDSIGNAL
    input swr_close_t                                ddnp_cfg_done,
    input swr_bm_req_t     [ SWR_ENGINES-1:0]        det_ddnp_bm_req,
    input swr_bm_set_t     [ SWR_ENGINES-1:0]        ddnp_det_bm,
    input logic                                      swap_taps,
    input logic                                      swap_c,
    input logic                                      swap_ivar,
    input logic                                      swap_lvar,
    input logic            [  SWR_BANK_W-1:0]        swap_bank,
    input logic                                      build_idle,
    input logic            [             3:0]        build_stages,      // group valid in B1 to B4
    input logic            [SWR_PATTERNS-1:0]        adapt_write,
    input logic            [  SWR_BANK_W-1:0]        adapt_bank,
    input swr_ddnp_entry_t [SWR_PATTERNS-1:0]        adapt_entry,
    input ddnp_fracs_t                               adapt_frac,
    input logic                                      adapt_valid,       // a word in the landing stage
    input logic            [SWR_PATTERNS-1:0]        adapt_var_step,
    input logic signed     [             4:0]        adapt_sum          [SWR_PATTERNS],
    input ddnp_copies_t                              copies,
    input ddnp_all_fracs_t                           fracs,
    input swr_snap_hdr_t                             ddnp_cfg_snap_hdr,
    input swr_ddnp_snap_t                            ddnp_cfg_snap
);

  // COPIES BUILT SINCE RESET
  logic [SWR_BANKS-1:0] built_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      built_q <= '0;
    end else if (swap_taps && swap_bank < SWR_BANK_W'(SWR_BANKS)) begin
      built_q[swap_bank] <= 1'b1;
    end
  end

  // LOADS
  load_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    eq_det_ctl.valid && eq_det_ctl.bank_load |-> eq_det_ctl.bank < SWR_BANK_W'(SWR_BANKS));

  // REQUESTS AND METRICS
  for (genvar e = 0; e < SWR_ENGINES; e++) begin : g_engine
    request_known :
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(det_ddnp_bm_req[e].valid));

    request_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      det_ddnp_bm_req[e].valid |-> det_ddnp_bm_req[e].bank < SWR_BANK_W'(SWR_BANKS)
          && !$isunknown(
        det_ddnp_bm_req[e]
    ));

    request_on_built_copy :
    assert property (@(posedge clk) disable iff (!rst_n)
      det_ddnp_bm_req[e].valid |-> built_q[det_ddnp_bm_req[e].bank]);

    metrics_known :
    assert property (@(posedge clk) disable iff (!rst_n)
      det_ddnp_bm_req[e].valid && built_q[det_ddnp_bm_req[e].bank]
      |-> ##SWR_BM_LAT !$isunknown(
        ddnp_det_bm[e]
    ));
  end

  // STAGGERED SWAP
  // The lane reads taps and c in one stage and ivar and lvar two stages later.
  swap_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    swap_taps |-> swap_c ##2 (swap_ivar && swap_lvar));

  swap_pairs :
  assert property (@(posedge clk) disable iff (!rst_n)
    (swap_taps == swap_c) && (swap_ivar == swap_lvar));

  swap_bank_steady :
  assert property (@(posedge clk) disable iff (!rst_n) swap_taps |-> ##1 $stable(swap_bank) [* 3]);

  swap_only_when_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
    (swap_taps || swap_c || swap_ivar || swap_lvar) |-> !build_idle);

  // BUILDER
  // Reset clears the builder, so none of its stages holds a group in the first
  // cycle after reset, before anything could have been issued.
  logic reset_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen_q <= 1'b1;
    end else begin
      reset_seen_q <= 1'b0;
    end
  end

  builder_clear_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) reset_seen_q |-> build_stages == '0);

  // ADAPTATION AND SNAPSHOT
  adapt_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    |adapt_write |-> adapt_bank < SWR_BANK_W'(SWR_BANKS));

  // A word has eight bits, so the sums of its votes over the patterns hold at
  // most eight votes in all.
  logic [8:0] votes_in_word;

  always_comb begin
    votes_in_word = '0;
    for (int p = 0; p < SWR_PATTERNS; p++) begin
      votes_in_word += adapt_sum[p] < 0 ? 9'(-adapt_sum[p]) : 9'(adapt_sum[p]);
    end
  end

  for (genvar p = 0; p < SWR_PATTERNS; p++) begin : g_pattern
    vote_sum_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      adapt_valid |-> adapt_sum[p] >= -5'sd8 && adapt_sum[p] <= 5'sd8);

    fine_step_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      adapt_write[p] && adapt_var_step[p]
      |-> {adapt_entry[p].ivar, adapt_frac[p]} >= (DDNP_VAR_W + DDNP_FRAC_W)'(8));

    // A load gives 4 to 2044 and a step 8 to 2047, so a stored value below 4 is
    // a fault.
    for (genvar b = 0; b < SWR_BANKS; b++) begin : g_bank
      fine_stored_in_range :
      assert property (@(posedge clk) disable iff (!rst_n)
        built_q[b] |-> {copies[b].entry[p].ivar, fracs[b][p]} >= (DDNP_VAR_W + DDNP_FRAC_W)'(4));
    end
  end

  votes_per_word :
  assert property (@(posedge clk) disable iff (!rst_n) adapt_valid |-> votes_in_word <= 9'd8);

  snapshot_known :
  assert property (@(posedge clk) disable iff (!rst_n) ddnp_cfg_snap_hdr.valid |-> !$isunknown(
      ddnp_cfg_snap
  ) && !$isunknown(
      ddnp_cfg_snap_hdr
  ));


  // DONE REPORT AND RELOADS
  // The done report follows a close on the decision stream by 8 cycles, and a
  // bank is loaded again only after every earlier close of it has been reported.
  // Sectors with bank_miss are left out, because a sector that starts with no
  // active bank runs on an idle bank 0.
  localparam int unsigned DONE_DELAY = 8;

  typedef struct packed {
    logic                  valid;
    logic                  miss;
    logic [SWR_BANK_W-1:0] bank;
    logic [SWR_SEQ_W-1:0]  seq;
  } close_mark_t;

  close_mark_t       close_q  [DONE_DELAY];
  logic        [7:0] inside_q [ SWR_BANKS];
  logic              close_in;

  assign close_in = eq_det_ctl.valid && eq_det_ctl.close && !eq_det_ctl.status.bank_miss;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < DONE_DELAY; s++) begin
        close_q[s] <= '0;
      end
      for (int b = 0; b < SWR_BANKS; b++) begin
        inside_q[b] <= '0;
      end
    end else begin
      close_q[0] <= '{
          valid: det_dec_word.ctl.valid && det_dec_word.ctl.close,
          miss: det_dec_word.ctl.status.bank_miss,
          bank: det_dec_word.ctl.bank,
          seq: det_dec_word.ctl.seq
      };
      for (int s = 1; s < DONE_DELAY; s++) begin
        close_q[s] <= close_q[s-1];
      end
      for (int b = 0; b < SWR_BANKS; b++) begin
        inside_q[b] <= inside_q[b] + 8'(close_in && (eq_det_ctl.bank == SWR_BANK_W'(b)))
            - 8'(close_q[DONE_DELAY-1].valid && !close_q[DONE_DELAY-1].miss
                 && (close_q[DONE_DELAY-1].bank == SWR_BANK_W'(b)));
      end
    end
  end

  done_after_close :
  assert property (@(posedge clk) disable iff (!rst_n)
    ddnp_cfg_done.valid == close_q[DONE_DELAY-1].valid
    && (!ddnp_cfg_done.valid || ((ddnp_cfg_done.bank == close_q[DONE_DELAY-1].bank)
                          && (ddnp_cfg_done.seq == close_q[DONE_DELAY-1].seq))));

  reload_after_done :
  assert property (@(posedge clk) disable iff (!rst_n)
    eq_det_ctl.valid && eq_det_ctl.bank_load && !eq_det_ctl.status.bank_miss
        && (eq_det_ctl.bank < SWR_BANK_W'(SWR_BANKS))
    |-> inside_q[eq_det_ctl.bank] == '0);

endmodule
