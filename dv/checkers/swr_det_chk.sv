// Window order, scheduler and queue rules of the detector, bound into swr_det.
module swr_det_chk
  import swr_pkg::*;
  import swr_det_pkg::*;
#(
    parameter int unsigned WINDOW_LIMIT = 2000  // cycles from launch to merge, far above 300
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          framer_item_valid,
    input logic                          sched_full,
    input logic        [  DET_SLOTS-1:0] sched_launch,
    input logic        [  DET_SLOTS-1:0] engine_busy,
    input logic                          merge_full,
    input logic        [  DET_SLOTS-1:0] merge_back_release,
    input logic        [SWR_ENGINES-1:0] back_job_overrun,
    input logic                          sync_now,
    input logic                          sector_synced,
    input logic                          window_open,
    input logic signed [            6:0] since_start_small,
    input logic                          closing,
    input logic                          replay_closed,
    input swr_banks_t                    cfg_banks,
    input swr_ctl_t                      word_ctl,
    input logic [SWR_DATA_WORDS_W-1:0]   data_words,
    input logic        [            3:0] llr_shift,
    input logic        [            3:0] start_state
);

  // WINDOW ORDER
  // Windows take slots 0 to 11 in turn, so launch and merge order are both the
  // slot sequence, and the merge may never pass the launches.
  logic [DET_SLOT_W-1:0] next_launch_q;
  logic [DET_SLOT_W-1:0] next_release_q;
  logic [7:0] outstanding_q;
  logic launched;
  logic released;

  assign launched = sched_launch != '0;
  assign released = merge_back_release != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_launch_q  <= '0;
      next_release_q <= '0;
      outstanding_q  <= '0;
    end else begin
      if (launched) begin
        next_launch_q <= (32'(next_launch_q) == DET_SLOTS - 1) ? '0 : next_launch_q + 1'b1;
      end
      if (released) begin
        next_release_q <= (32'(next_release_q) == DET_SLOTS - 1) ? '0 : next_release_q + 1'b1;
      end
      outstanding_q <= outstanding_q + 8'(launched) - 8'(released);
    end
  end

  launch_in_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    launched |-> (sched_launch == (DET_SLOTS'(1) << next_launch_q)))
  else $error("launch %b, expected slot %0d", sched_launch, next_launch_q);

  emit_in_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    released |-> (merge_back_release == (DET_SLOTS'(1) << next_release_q)))
  else $error("merge finished slot mask %b, expected slot %0d", merge_back_release, next_release_q);

  emit_once_a :
  assert property (@(posedge clk) disable iff (!rst_n) released |-> (outstanding_q != '0))
  else $error("merge finished a window that was never launched");

  // SCHEDULER
  launch_onto_free_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n) (sched_launch & engine_busy) == '0)
  else $error("launch onto a busy slot: launch %b busy %b", sched_launch, engine_busy);

  item_queue_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) framer_item_valid |-> !sched_full)
  else $error("window item lost, scheduler queue full");

  merge_queue_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) launched |-> !merge_full)
  else $error("merge queue full at a launch");

  backward_queue_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) back_job_overrun == '0)
  else $error("backward job queue overrun on engine mask %b", back_job_overrun);

  // Every launched window completes its forward pass and leaves the merge
  logic [DET_SLOTS-1:0][11:0] age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_q <= '0;
    end else begin
      for (int slot = 0; slot < DET_SLOTS; slot++) begin
        if (sched_launch[slot]) begin
          age_q[slot] <= 12'd1;
        end else if (merge_back_release[slot]) begin
          age_q[slot] <= '0;
        end else if (age_q[slot] != '0) begin
          age_q[slot] <= age_q[slot] + 1'b1;
        end
      end
    end
  end

  for (genvar slot = 0; slot < DET_SLOTS; slot++) begin : gen_slot
    window_completes_a :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(age_q[slot]) < WINDOW_LIMIT)
    else $error("window on slot %0d not out after %0d cycles", slot, WINDOW_LIMIT);
  end

  // SYNC POSITION
  sync_within_history_a :
  assert property (@(posedge clk) disable iff (!rst_n) sync_now |-> (since_start_small <= 7'sd24))
  else $error("sync position %0d words after the data start, history holds 24", since_start_small);

  // A close that came with the sync position is held for one cycle, and the item
  // of that cycle has room for one close and one window only.
  deferred_close_alone_a :
  assert property (@(posedge clk) disable iff (!rst_n) replay_closed |-> !closing && !sync_now)
  else $error("close or sync position in the cycle after a held close");

  // A sector opens no window before its sync position, so a no-sync sector opens none.
  window_only_after_sync_a :
  assert property (@(posedge clk) disable iff (!rst_n) window_open |-> sector_synced)
  else $error("framer holds an open window in a sector without a sync position");

  // BANK IN USE
  // Active and draining banks are write-protected, so the framer's loaded fields
  // must still be the bank's of every later word. A bank-miss sector may run on a
  // writable bank 0 and is left out.
  one_bank_per_word :
  assert property (@(posedge clk) disable iff (!rst_n)
    word_ctl.valid && !word_ctl.bank_load && !word_ctl.status.bank_miss
        && (word_ctl.bank < SWR_BANK_W'(SWR_BANKS))
    |-> data_words == cfg_banks[word_ctl.bank].det.data_words
        && llr_shift == cfg_banks[word_ctl.bank].det.llr_shift
        && start_state == cfg_banks[word_ctl.bank].itr.sync_pattern[3:0]);

endmodule
