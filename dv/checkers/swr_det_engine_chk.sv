// Path-metric spread, decision-row and slot-buffer reuse rules of one detector engine.
module swr_det_engine_chk
  import swr_pkg::*;
  import swr_det_pkg::*;
#(
    parameter int unsigned PM_SPREAD_MAX = 6143  // window 0's first step, others stay below 4,095
) (
    input logic                                                            clk,
    input logic                                                            rst_n,
    input logic                                                            select_valid,
    input det_pm_set_t                                                     select_pm,
    input logic                                                            mem_wr_en,
    input logic        [DET_MEM_ADDR_W-1:0]                                mem_wr_addr,
    input logic                                                            mem_rd_en,
    input logic        [DET_MEM_ADDR_W-1:0]                                mem_rd_addr,
    input logic        [               1:0]                                issuing,
    input logic        [               1:0][DET_STEP_W-1:0]                step,
    input logic        [               1:0]                                phase,
    input logic        [               1:0][   DET_POS-1:0]                framer_slot_mask,
    input logic        [               1:0][           1:0][DET_POS_W-1:0] framer_fill
);

  // PATH-METRIC SPREAD
  // Differences to state 0 cannot wrap while the spread stays below half the
  // modulo range, so their range is the spread.
  function automatic int spread_of(input det_pm_set_t pm);
    int low;
    int high;
    low  = 0;
    high = 0;
    for (int state = 1; state < SWR_STATES; state++) begin
      int difference;
      difference = int'($signed(DET_PM_W'(pm[state] - pm[0])));
      if (difference < low) low = difference;
      if (difference > high) high = difference;
    end
    return high - low;
  endfunction

  pm_spread_a :
  assert property (@(posedge clk) disable iff (!rst_n) select_valid |-> (spread_of(
      select_pm
  ) <= PM_SPREAD_MAX))
  else $error("path-metric spread %0d above %0d", spread_of(select_pm), PM_SPREAD_MAX);

  // DECISION ROWS
  // A row written by a forward pass must be read by its backward sweep before
  // the slot's next window writes it again.
  logic [DET_MEM_ROWS-1:0] pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      if (mem_rd_en) begin
        pending_q[mem_rd_addr] <= 1'b0;
      end
      if (mem_wr_en) begin
        pending_q[mem_wr_addr] <= 1'b1;
      end
    end
  end

  row_read_before_rewrite_a :
  assert property (@(posedge clk) disable iff (!rst_n) mem_wr_en |-> !pending_q[mem_wr_addr])
  else $error("decision row %0d written again before its sweep read it", mem_wr_addr);

  row_read_after_write_a :
  assert property (@(posedge clk) disable iff (!rst_n) mem_rd_en |-> pending_q[mem_rd_addr])
  else $error("decision row %0d read with no write since its last read", mem_rd_addr);

  // SLOT BUFFERS
  // Positions that the running window holds and has not read yet, from its next
  // step's first sample up to its fill level, are never written.
  for (genvar slot = 0; slot < 2; slot++) begin : gen_slot
    logic [  DET_POS-1:0] held;
    logic [DET_POS_W-1:0] fill;

    assign fill = framer_fill[slot][phase[slot]];

    always_comb begin
      for (int position = 0; position < DET_POS; position++) begin
        held[position] = issuing[slot] && (position >= 2 * int'(step[slot])) &&
            (position < int'(fill));
      end
    end

    slot_read_before_rewrite_a :
    assert property (@(posedge clk) disable iff (!rst_n) (framer_slot_mask[slot] & held) == '0)
    else $error("slot %0d: unread samples overwritten at step %0d", slot, step[slot]);
  end

endmodule
