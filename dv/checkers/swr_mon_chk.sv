// Assertions on the monitor's error-sum store, result capture and read set.
module swr_mon_chk
  import swr_pkg::*;
(
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       take,
    input logic            [           SWR_SEQ_W-1:0] take_seq,
    input logic                                       err_found,
    input logic            [       SWR_MON_CNT_W-1:0] err_errors,
    input logic                                       store_drop,
    input logic            [                     4:0] store_count,
    input logic            [           SWR_SEQ_W-1:0] store_head_seq,
    input logic                                       cfg_mon_freeze,
    input logic            [SWR_MON_BINS-1:0][SWR_MON_CNT_W-1:0] bins_next,
    input logic            [       SWR_MON_CNT_W-1:0] low_next,
    input logic            [       SWR_MON_CNT_W-1:0] bits_next,
    input swr_mon_result_t                            live,
    input swr_mon_result_t                            frozen
);

  logic [SWR_SEQ_W-1:0]     head_lead;
  logic [SWR_MON_CNT_W+2:0] bin_total;

  assign head_lead = store_head_seq - take_seq;

  always_comb begin
    bin_total = '0;
    for (int b = 0; b < SWR_MON_BINS; b++) begin
      bin_total = bin_total + (SWR_MON_CNT_W + 3)'(bins_next[b]);
    end
  end

  // STORE
  store_never_drops :
  assert property (@(posedge clk) disable iff (!rst_n) !store_drop);

  store_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) store_count <= 5'd16);

  // Sums stored after their sector's detector close would stay at the head for good.
  head_never_behind_take :
  assert property (@(posedge clk) disable iff (!rst_n)
    take && (store_count != '0) && !err_found |-> head_lead < SWR_SEQ_W'(128));

  found_has_lanes :
  assert property (@(posedge clk) disable iff (!rst_n) take && err_found |-> err_errors != '0);

  // CAPTURE
  bins_add_up :
  assert property (@(posedge clk) disable iff (!rst_n)
    take |-> (bin_total == (SWR_MON_CNT_W + 3)'(bits_next)) && (low_next <= bits_next));

  live_follows_take :
  assert property (@(posedge clk) disable iff (!rst_n)
    take |=> live.head.valid && (live.head.seq == $past(take_seq)));

  live_held :
  assert property (@(posedge clk) disable iff (!rst_n) !take |=> $stable(live));

  // READ SET
  frozen_copies_live :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_mon_freeze |=> frozen == $past(live));

  frozen_held :
  assert property (@(posedge clk) disable iff (!rst_n) !cfg_mon_freeze |=> $stable(frozen));

  sets_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({live, frozen}));

endmodule
