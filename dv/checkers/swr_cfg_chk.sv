// Bank commit, APB and save-buffer properties of the register block.
module swr_cfg_chk
  import swr_pkg::*;
#(
    parameter bit STRICT_SNAP = 1'b1  // every unit snapshot write must hit its granted buffer
) (
    input logic clk,
    input logic rst_n,

    // APB
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic pready,
    input logic alive_q,
    input logic read_done_q,

    // Commit controller
    input logic                                   start,
    input logic                                   hit,
    input logic        [ SWR_BANKS-1:0]           match,
    input logic        [SWR_BANK_W-1:0]           hit_bank,
    input logic        [ SWR_BANKS-1:0][1:0]      bank_state,
    input logic        [ SWR_BANKS-1:0][7:0]      open_count,
    input logic        [SWR_BANK_W-1:0]           tag,
    input swr_close_t                             det_cfg_close,
    input logic        [ SWR_BANKS-1:0]           retire,
    input logic        [ SWR_BANKS-1:0][2:0]      report_now,
    input logic        [ SWR_BANKS-1:0][2:0][3:0] pending,
    input logic                                   cmd_touch,
    input logic                                   cmd_cancel,
    input logic        [SWR_BANK_W-1:0]           cmd_bank,
    input logic                                   cmd_error,
    input swr_banks_t                             cfg_banks,
    input swr_sector_t                            cfg_fe_sector,

    // Save buffers
    input logic [1:0]       save_busy,
    input logic [1:0][15:0] save_count,
    input logic [1:0][ 4:0] save_written,
    input logic [4:0]       snap_valid,
    input logic [4:0][ 1:0] snap_accept
);

  localparam logic [1:0] STATE_IDLE = 2'd0;
  localparam logic [1:0] STATE_COMPLETE = 2'd1;
  localparam logic [1:0] STATE_ACTIVE = 2'd2;
  localparam logic [1:0] STATE_DRAINING = 2'd3;

  logic [SWR_BANKS-1:0] active;

  always_comb begin
    for (int b = 0; b < SWR_BANKS; b++) begin
      active[b] = bank_state[b] == STATE_ACTIVE;
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // BANK STATES
  one_active :
  assert property ($onehot0(active));

  switch_taken :
  assert property (start && hit |=> bank_state[$past(hit_bank)] == STATE_ACTIVE);

  cancel_loses :
  assert property (cmd_touch && cmd_cancel && start && hit && (hit_bank == cmd_bank) |-> cmd_error);

  lowest_match :
  assert property (start && hit |-> match[hit_bank]
                   && ((match & ((SWR_BANKS'(1) << hit_bank) - 1'b1)) == '0));

  for (genvar b = 0; b < SWR_BANKS; b++) begin : g_bank
    complete_kept :
    assert property ((bank_state[b] == STATE_COMPLETE)
                     && !(start && hit && (hit_bank == SWR_BANK_W'(b)))
                     && !(cmd_touch && cmd_cancel && !cmd_error && (cmd_bank == SWR_BANK_W'(b)))
                     |=> bank_state[b] == STATE_COMPLETE);

    protected_bank :
    assert property (bank_state[b] != STATE_IDLE |=> $stable(cfg_banks[b]));

    drain_holds :
    assert property (
      (bank_state[b] == STATE_DRAINING) && (open_count[b] != 0) |=> bank_state[b] != STATE_IDLE);

    drain_ends :
    assert property (
      (bank_state[b] == STATE_DRAINING) && (open_count[b] == 0) |=> bank_state[b] == STATE_IDLE);

    count_no_wrap :
    assert property (!((open_count[b] == 8'hFF) && start && (tag == SWR_BANK_W'(b)) && !retire[b]));

    // A close that one unit has reported and another has not still holds its bank.
    partial_close_counted :
    assert property ((pending[b] != '0) |-> open_count[b] != 0);

    for (genvar u = 0; u < 3; u++) begin : g_report
      pending_no_wrap :
      assert property (!((pending[b][u] == 4'hF) && report_now[b][u] && !retire[b]));
    end

    close_of_open :
    assert property (
      det_cfg_close.valid && (det_cfg_close.bank == SWR_BANK_W'(b))
      |-> (open_count[b] != 0) || (start && (tag == SWR_BANK_W'(b))));
  end

  sector_fields_quiet :
  assert property (!cfg_fe_sector.start |-> cfg_fe_sector == '0);

  // APB
  no_ready_before_alive :
  assert property (!alive_q |-> !pready);

  read_wait :
  assert property (
    psel && penable && !pwrite && alive_q && !read_done_q |-> !pready ##1 (pready || !psel));

  write_no_wait :
  assert property (psel && penable && pwrite && alive_q |-> pready);

  // SAVE BUFFERS
  for (genvar s = 0; s < 2; s++) begin : g_save
    odd_while_written :
    assert property (save_count[s][0] == (save_written[s] != '0));

    written_only_busy :
    assert property ((save_written[s] != '0) |-> save_busy[s]);
  end

  for (genvar u = 0; u < 5; u++) begin : g_unit
    if (STRICT_SNAP) begin : g_strict
      snap_accepted :
      assert property (snap_valid[u] |-> |snap_accept[u]);
    end
  end

  // COVER
  cover_switch :
  cover property (start && hit);
  cover_cancel_race :
  cover property (cmd_touch && cmd_cancel && start && hit && (hit_bank == cmd_bank));
  cover_drain_idle :
  cover property ((bank_state[0] == STATE_DRAINING) ##1 (bank_state[0] == STATE_IDLE));

endmodule

// A testbench that feeds stray snapshot writes on purpose defines SWR_CFG_LOOSE_SNAP.
`ifdef SWR_CFG_LOOSE_SNAP
`define SWR_CFG_STRICT_SNAP 1'b0
`else
`define SWR_CFG_STRICT_SNAP 1'b1
`endif

bind swr_cfg swr_cfg_chk #(
    .STRICT_SNAP(`SWR_CFG_STRICT_SNAP)
) u_swr_cfg_chk (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .pready(pready),
    .alive_q(alive_q),
    .read_done_q(read_done_q),
    .start(u_commit.start),
    .hit(u_commit.hit),
    .match(u_commit.match),
    .hit_bank(u_commit.hit_bank),
    .bank_state(bank_state),
    .open_count(open_count),
    .tag(u_commit.tag),
    .det_cfg_close(det_cfg_close),
    .retire(u_commit.retire),
    .report_now(u_commit.report_now),
    .pending(u_commit.pending_q),
    .cmd_touch(u_commit.cmd_touch),
    .cmd_cancel(u_commit.apb_commit_cmd_cancel),
    .cmd_bank(u_commit.apb_commit_cmd_bank),
    .cmd_error(cmd_error),
    .cfg_banks(cfg_banks),
    .cfg_fe_sector(cfg_fe_sector),
    .save_busy(save_busy),
    .save_count({u_save.count_q[1], u_save.count_q[0]}),
    .save_written({u_save.written_q[1], u_save.written_q[0]}),
    .snap_valid({
      lts_cfg_snap_hdr.valid,
      ddnp_cfg_snap_hdr.valid,
      eq_cfg_snap_hdr.valid,
      itr_cfg_snap_hdr.valid,
      fe_cfg_snap_hdr.valid
    }),
    .snap_accept({
      {u_save.accept[1][4], u_save.accept[0][4]},
      {u_save.accept[1][3], u_save.accept[0][3]},
      {u_save.accept[1][2], u_save.accept[0][2]},
      {u_save.accept[1][1], u_save.accept[0][1]},
      {u_save.accept[1][0], u_save.accept[0][0]}
    })
);
