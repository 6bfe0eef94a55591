// Assertions on the front end's word stream, sector starts and bank use.
module swr_fe_chk
  import swr_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input logic          top_fe_read_gate,
    input logic          top_fe_servo_gate,
    input swr_sector_t   cfg_fe_sector,
    input logic          in_sector_q,
    input swr_x_word_t   fe_itr_word,
    input swr_snap_hdr_t fe_cfg_snap_hdr,

    // Held snapshot entries
    input logic                 held_fill,
    input logic [SWR_SEQ_W-1:0] seq_q,
    input logic                 fb_snap_f2,
    input logic                 fb_current,
    input logic [SWR_SEQ_W-1:0] fb_seq_f2
);

  swr_ctl_t ctl;
  assign ctl = fe_itr_word.ctl;

  logic unused_sector;
  assign unused_sector = ^{cfg_fe_sector.seq, cfg_fe_sector.snap_en, cfg_fe_sector.bank_miss};

  // BANK LOADED FOR THE ARITHMETIC
  logic                  loaded_q;
  logic [SWR_BANK_W-1:0] loaded_bank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded_q      <= 1'b0;
      loaded_bank_q <= '0;
    end else if (cfg_fe_sector.start && cfg_fe_sector.bank_load) begin
      loaded_q      <= 1'b1;
      loaded_bank_q <= cfg_fe_sector.bank;
    end
  end

  // SECTOR STARTS
  start_on_open_gate :
  assert property (@(posedge clk) disable iff (!rst_n)
    cfg_fe_sector.start |-> top_fe_read_gate && !top_fe_servo_gate && !in_sector_q);

  start_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    cfg_fe_sector.start |-> cfg_fe_sector.bank < SWR_BANK_W'(SWR_BANKS));

  // OUTPUT STREAM
  output_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(ctl.valid));

  output_ctl_known :
  assert property (@(posedge clk) disable iff (!rst_n) ctl.valid |-> !$isunknown(ctl));

  samples_known :
  assert property (@(posedge clk) disable iff (!rst_n) ctl.valid |-> !$isunknown(fe_itr_word.smp));

  empty_is_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctl.valid && ctl.empty |-> fe_itr_word.smp == '0 && ctl.erase == '0);

  load_only_on_sos :
  assert property (@(posedge clk) disable iff (!rst_n) ctl.valid && ctl.bank_load |-> ctl.sos);

  abort_is_empty :
  assert property (@(posedge clk) disable iff (!rst_n) ctl.valid && ctl.abort |-> ctl.empty);

  no_late_markers :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctl.valid |-> !ctl.preamble && !ctl.dend && !ctl.close);

  // A word reads every parameter one cycle after it entered, four cycles before it leaves.
  one_bank_per_word :
  assert property (@(posedge clk) disable iff (!rst_n) ctl.valid && !ctl.empty |-> $past(
      loaded_q, 4
  ) && $past(
      loaded_bank_q, 4
  ) == ctl.bank);

  // HELD SNAPSHOT ENTRIES
  // A close that returns after the next start must find its own sector's entry.
  logic [SWR_SEQ_W-1:0] held_seq_q [2];
  logic [          1:0] held_set_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_set_q <= '0;
    end else if (held_fill) begin
      held_seq_q[seq_q[0]] <= seq_q;
      held_set_q[seq_q[0]] <= 1'b1;
    end
  end

  held_entry_own :
  assert property (@(posedge clk) disable iff (!rst_n)
    fb_snap_f2 && !fb_current
    |-> held_set_q[fb_seq_f2[0]] && (held_seq_q[fb_seq_f2[0]] == fb_seq_f2));

  snapshot_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(fe_cfg_snap_hdr.valid));

  snapshot_known :
  assert property (@(posedge clk) disable iff (!rst_n) fe_cfg_snap_hdr.valid |-> !$isunknown(
      fe_cfg_snap_hdr
  ));

endmodule
