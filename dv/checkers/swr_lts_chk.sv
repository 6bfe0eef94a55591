// Assertions on the LTS loop's reports, run-2 centring and snapshots.
module swr_lts_chk
  import swr_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    // Only the markers and the tags are checked.
    // verilator lint_off UNUSEDSIGNAL
    input swr_dec_word_t det_dec_word,
    input swr_ctl_t      eq_det_ctl,
    // verilator lint_on UNUSEDSIGNAL
    input swr_close_t    lts_cfg_done,
    input swr_lts_upd_t  lts_ddnp_est,
    input swr_lts_upd_t  lts_cfg_est,
    input swr_snap_hdr_t lts_cfg_snap_hdr,
    input swr_lts_snap_t lts_cfg_snap,
    input logic          [SWR_BANK_W-1:0] use_bank
);

  logic signed [SWR_LTS_W:0] run2_sum;
  logic                      at_limit;

  always_comb begin
    run2_sum = (SWR_LTS_W + 1)'($signed(lts_ddnp_est.est[1])) +
        (SWR_LTS_W + 1)'($signed(lts_ddnp_est.est[5]));
    at_limit = 1'b0;
    for (int c = 0; c < SWR_LTS_CLASSES; c++) begin
      if (lts_ddnp_est.est[c] == 8'h80 || lts_ddnp_est.est[c] == 8'h7F) begin
        at_limit = 1'b1;
      end
    end
  end

  // A class that saturates takes the run-2 sum with it until the next load
  logic saturated_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      saturated_q <= 1'b0;
    end else if (det_dec_word.ctl.valid && det_dec_word.ctl.bank_load) begin
      saturated_q <= 1'b0;
    end else if (lts_ddnp_est.valid && at_limit) begin
      saturated_q <= 1'b1;
    end
  end

  load_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    det_dec_word.ctl.valid && det_dec_word.ctl.bank_load |-> det_dec_word.ctl.bank < SWR_BANK_W'(SWR_BANKS));

  report_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(lts_ddnp_est.valid));

  report_known :
  assert property (@(posedge clk) disable iff (!rst_n) lts_ddnp_est.valid |-> !$isunknown(
      lts_ddnp_est
  ));

  cfg_view_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(lts_cfg_est));

  run2_mean_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    lts_ddnp_est.valid && !at_limit && !saturated_q |-> run2_sum == 0 || run2_sum == -1);

  snapshot_known :
  assert property (@(posedge clk) disable iff (!rst_n) lts_cfg_snap_hdr.valid |-> !$isunknown(
      lts_cfg_snap
  ) && !$isunknown(
      lts_cfg_snap_hdr
  ));

  // BANK IN USE
  // The estimates and target in use belong to the bank of every decision word
  // after its sector's load word.
  one_bank_per_word :
  assert property (@(posedge clk) disable iff (!rst_n)
    det_dec_word.ctl.valid && !det_dec_word.ctl.bank_load |-> use_bank == det_dec_word.ctl.bank);

  // DONE REPORT AND RELOADS
  // The done report follows a close on the decision stream by 9 cycles, and no
  // bank is loaded while one of its closes is still between the decision stream
  // and its done report. Sectors with bank_miss are left out, because a sector
  // that starts with no active bank runs on an idle bank 0.
  localparam int unsigned DONE_DELAY = 9;

  typedef struct packed {
    logic                  valid;
    logic                  miss;
    logic [SWR_BANK_W-1:0] bank;
    logic [SWR_SEQ_W-1:0]  seq;
  } close_mark_t;

  close_mark_t close_q[DONE_DELAY];
  logic [SWR_BANKS-1:0] closing;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < DONE_DELAY; s++) begin
        close_q[s] <= '0;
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
    end
  end

  always_comb begin
    closing = '0;
    for (int s = 0; s < DONE_DELAY; s++) begin
      if (close_q[s].valid && !close_q[s].miss && (close_q[s].bank < SWR_BANK_W'(SWR_BANKS))) begin
        closing[close_q[s].bank] = 1'b1;
      end
    end
  end

  done_after_close :
  assert property (@(posedge clk) disable iff (!rst_n)
    lts_cfg_done.valid == close_q[DONE_DELAY-1].valid
    && (!lts_cfg_done.valid || ((lts_cfg_done.bank == close_q[DONE_DELAY-1].bank)
                                && (lts_cfg_done.seq == close_q[DONE_DELAY-1].seq))));

  reload_after_done :
  assert property (@(posedge clk) disable iff (!rst_n)
    eq_det_ctl.valid && eq_det_ctl.bank_load && !eq_det_ctl.status.bank_miss
        && (eq_det_ctl.bank < SWR_BANK_W'(SWR_BANKS))
    |-> !closing[eq_det_ctl.bank]);

endmodule
