// Assertions on the DDNP unit's requests, builds, adaptation writes and snapshots.
module swr_ddnp_chk
  import swr_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    // Only the load marker and the tag are checked.
    // verilator lint_off UNUSEDSIGNAL
    input swr_ctl_t                         eq_det_ctl,
    // verilator lint_on UNUSEDSIGNAL
    input swr_bm_req_t    [SWR_ENGINES-1:0] det_ddnp_bm_req,
    input swr_bm_set_t    [SWR_ENGINES-1:0] ddnp_det_bm,
    input logic                             swap_taps,
    input logic                             swap_c,
    input logic                             swap_ivar,
    input logic                             swap_lvar,
    input logic           [ SWR_BANK_W-1:0] swap_bank,
    input logic                             build_idle,
    input logic           [            3:0] build_stages,   // group valid in stages B1 to B4
    input logic                             adapt_write,
    input logic           [ SWR_BANK_W-1:0] adapt_bank,
    input swr_snap_hdr_t                    ddnp_cfg_snap_hdr,
    input swr_ddnp_snap_t                   ddnp_cfg_snap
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
      |-> ##5 !$isunknown(
        ddnp_det_bm[e]
    ));
  end

  // STAGGERED SWAP
  swap_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    swap_taps |-> ##1 swap_c ##1 swap_ivar ##1 swap_lvar);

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
    adapt_write |-> adapt_bank < SWR_BANK_W'(SWR_BANKS));

  snapshot_known :
  assert property (@(posedge clk) disable iff (!rst_n) ddnp_cfg_snap_hdr.valid |-> !$isunknown(
      ddnp_cfg_snap
  ) && !$isunknown(
      ddnp_cfg_snap_hdr
  ));

endmodule
