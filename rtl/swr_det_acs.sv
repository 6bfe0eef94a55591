// Radix-4 add-compare-select over 16 states, with the two losers of every state.
module swr_det_acs
  import swr_pkg::*;
  import swr_det_pkg::*;
(
    input  logic              clk,
    // add stage
    input  logic              add_en,
    input  det_pm_set_t       engine_acs_pm,
    input  swr_bm_set_t       ddnp_det_bm,
    // compare-select stage
    input  logic              select_en,
    output det_pm_set_t       acs_engine_pm,
    output det_pm_set_t       acs_engine_held_pm,
    // difference stage
    input  logic              diff_en,
    input  logic        [3:0] engine_acs_shift,
    output det_row_t          acs_engine_row
);

  // ADD
  logic [SWR_STATES-1:0][3:0][DET_PM_W-1:0] candidate_d;
  logic [SWR_STATES-1:0][3:0][DET_PM_W-1:0] candidate_q;

  always_comb begin
    for (int state = 0; state < SWR_STATES; state++) begin
      for (int index = 0; index < 4; index++) begin
        candidate_d[state][index] = engine_acs_pm[index*4+state/4] +
            DET_PM_W'(ddnp_det_bm[index*16+state]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (add_en) begin
      candidate_q <= candidate_d;
    end
  end

  // COMPARE AND SELECT
  // Each pair keeps its lower index on a tie, and the upper pair wins the final
  // only when strictly smaller, so the lowest index wins every tie.
  logic [SWR_STATES-1:0][1:0] winner;
  logic [SWR_STATES-1:0] older_bit;
  logic [SWR_STATES-1:0] newer_bit;
  logic [SWR_STATES-1:0][DET_PM_W-1:0] winner_pm;
  logic [SWR_STATES-1:0][DET_PM_W-1:0] older_pm;
  logic [SWR_STATES-1:0][DET_PM_W-1:0] newer_pm;

  always_comb begin
    for (int state = 0; state < SWR_STATES; state++) begin
      logic [3:0][DET_PM_W-1:0] c;
      logic low_pick;
      logic high_pick;
      logic even_pick;
      logic odd_pick;
      logic [3:0] high_beats;
      logic [1:0] low_best;
      logic [1:0] high_best;
      logic [1:0] even_best;
      logic [1:0] odd_best;
      logic [1:0] older;
      logic [1:0] newer;

      c = candidate_q[state];
      low_pick = det_pm_less(c[1], c[0]);
      high_pick = det_pm_less(c[3], c[2]);
      even_pick = det_pm_less(c[2], c[0]);
      odd_pick = det_pm_less(c[3], c[1]);
      high_beats[0] = det_pm_less(c[2], c[0]);
      high_beats[1] = det_pm_less(c[2], c[1]);
      high_beats[2] = det_pm_less(c[3], c[0]);
      high_beats[3] = det_pm_less(c[3], c[1]);

      low_best = low_pick ? 2'd1 : 2'd0;
      high_best = high_pick ? 2'd3 : 2'd2;
      even_best = even_pick ? 2'd2 : 2'd0;
      odd_best = odd_pick ? 2'd3 : 2'd1;

      winner[state] = high_beats[{high_pick, low_pick}] ? high_best : low_best;
      older = winner[state][1] ? low_best : high_best;
      newer = winner[state][0] ? even_best : odd_best;
      older_bit[state] = older[0];
      newer_bit[state] = newer[1];
      winner_pm[state] = c[winner[state]];
      older_pm[state] = c[older];
      newer_pm[state] = c[newer];
    end
  end

  assign acs_engine_pm = winner_pm;

  logic [SWR_STATES-1:0][1:0] winner_q;
  logic [SWR_STATES-1:0] older_bit_q;
  logic [SWR_STATES-1:0] newer_bit_q;
  logic [SWR_STATES-1:0][DET_PM_W-1:0] winner_pm_q;
  logic [SWR_STATES-1:0][DET_PM_W-1:0] older_pm_q;
  logic [SWR_STATES-1:0][DET_PM_W-1:0] newer_pm_q;

  assign acs_engine_held_pm = winner_pm_q;

  always_ff @(posedge clk) begin
    if (select_en) begin
      winner_q    <= winner;
      older_bit_q <= older_bit;
      newer_bit_q <= newer_bit;
      winner_pm_q <= winner_pm;
      older_pm_q  <= older_pm;
      newer_pm_q  <= newer_pm;
    end
  end

  // DIFFERENCES
  function automatic det_rel_t scaled_difference(input det_pm_t loser, input det_pm_t best,
                                                 input logic [3:0] shift);
    det_pm_t difference;
    det_pm_t scaled;
    difference = loser - best;
    scaled = difference >> shift;
    return (scaled > det_pm_t'(DET_REL_MAX)) ? det_rel_t'(DET_REL_MAX) : det_rel_t'(scaled);
  endfunction

  det_row_t row_d;

  always_comb begin
    for (int state = 0; state < SWR_STATES; state++) begin
      row_d[state].winner = winner_q[state];
      row_d[state].older_bit = older_bit_q[state];
      row_d[state].older_diff =
          scaled_difference(older_pm_q[state], winner_pm_q[state], engine_acs_shift);
      row_d[state].newer_bit = newer_bit_q[state];
      row_d[state].newer_diff =
          scaled_difference(newer_pm_q[state], winner_pm_q[state], engine_acs_shift);
    end
  end

  always_ff @(posedge clk) begin
    if (diff_en) begin
      acs_engine_row <= row_d;
    end
  end

endmodule
