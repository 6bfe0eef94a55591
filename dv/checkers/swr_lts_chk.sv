// Assertions on the LTS loop's reports, run-2 centring and snapshots.
module swr_lts_chk
  import swr_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    // Only the load marker and the tag are checked.
    // verilator lint_off UNUSEDSIGNAL
    input swr_dec_word_t det_dec_word,
    // verilator lint_on UNUSEDSIGNAL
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

endmodule
