// Assertions on the equalizer's streams, holding registers and bank use.
module swr_eq_chk
  import swr_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input swr_z_word_t   itr_eq_word,
    input logic          emit,
    input swr_ctl_t      emit_ctl,
    input logic          hold_valid,
    input logic          hold_flush,
    input logic          release_now,
    input logic          rel_valid,
    input logic          rel_flush,
    input swr_y_word_t   eq_det_word,
    input swr_fb_word_t  eq_loop_fb,
    input swr_tgt_upd_t  eq_ddnp_tgt,
    input swr_snap_hdr_t eq_cfg_snap_hdr
);

  swr_ctl_t det_ctl;
  swr_ctl_t fb_ctl;
  assign det_ctl = eq_det_word.ctl;
  assign fb_ctl  = eq_loop_fb.ctl;

  // BANK OF THE TAPS IN USE
  logic                  loaded_q;
  logic [SWR_BANK_W-1:0] loaded_bank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded_q      <= 1'b0;
      loaded_bank_q <= '0;
    end else if (emit && emit_ctl.bank_load) begin
      loaded_q      <= 1'b1;
      loaded_bank_q <= emit_ctl.bank;
    end
  end

  // Products are formed in the emit cycle, three cycles before the slicer output register loads.
  one_bank_per_word :
  assert property (@(posedge clk) disable iff (!rst_n) det_ctl.valid && !det_ctl.empty |-> $past(
      loaded_q, 3
  ) && $past(
      loaded_bank_q, 3
  ) == det_ctl.bank);

  // HOLDING REGISTERS
  emit_only_when_held :
  assert property (@(posedge clk) disable iff (!rst_n) emit |-> hold_valid);

  flush_word_leaves_next_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) hold_valid && hold_flush |-> emit);

  release_only_when_held :
  assert property (@(posedge clk) disable iff (!rst_n) release_now |-> rel_valid);

  flush_word_released_next_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) rel_valid && rel_flush |-> release_now);

  det_follows_emit :
  assert property (@(posedge clk) disable iff (!rst_n) emit |-> ##4 det_ctl.valid);

  fb_follows_release :
  assert property (@(posedge clk) disable iff (!rst_n) release_now |-> ##3 fb_ctl.valid);

  // OUTPUT STREAMS
  outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {det_ctl.valid, fb_ctl.valid, eq_ddnp_tgt.valid, eq_cfg_snap_hdr.valid}
  ));

  det_known :
  assert property (@(posedge clk) disable iff (!rst_n) det_ctl.valid |-> !$isunknown(eq_det_word));

  fb_known :
  assert property (@(posedge clk) disable iff (!rst_n) fb_ctl.valid |-> !$isunknown(eq_loop_fb));

  det_empty_is_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    det_ctl.valid && det_ctl.empty |-> eq_det_word.smp == '0);

  fb_empty_is_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    fb_ctl.valid && fb_ctl.empty |-> eq_loop_fb.err == '0 && eq_loop_fb.ahat == '0
                                     && eq_loop_fb.y == '0);

  target_update_known :
  assert property (@(posedge clk) disable iff (!rst_n) eq_ddnp_tgt.valid |-> !$isunknown(
      eq_ddnp_tgt
  ) && eq_ddnp_tgt.bank < SWR_BANK_W'(SWR_BANKS));

  input_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(itr_eq_word.ctl.valid));

endmodule
