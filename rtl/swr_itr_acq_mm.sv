// Mueller-Muller timing error of the preamble loop, on the unit's own samples and the known pattern.
module swr_itr_acq_mm
  import swr_pkg::*;
  import swr_itr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic mm_clear,
    input logic nco_epoch,
    input swr_itr_slot_t interp_slot,
    input logic [SWR_LANES-1:0][SWR_Z_W-1:0] interp_z,
    input logic [SWR_LANES-1:0] interp_erase,
    input logic [1:0] mm_align,  // pattern alignment q of block A
    output logic acq_loop_valid,
    output logic signed [1:0][SWR_Z_W+2:0] acq_loop_group
);

  localparam int unsigned LoopFirst = 153;
  localparam int unsigned PreambleBits = 192;
  localparam int unsigned GroupW = SWR_Z_W + 3;
  localparam int unsigned TermW = SWR_Z_W + 2;

  typedef logic signed [GroupW-1:0] group_t;

  // Only decisions of this epoch count here
  logic unused_slot;
  assign unused_slot = ^{interp_slot.sos, interp_slot.flush, interp_slot.sector};

  logic         slot_live;
  swr_itr_bit_t slot_first;

  assign slot_live = interp_slot.valid && (interp_slot.count != '0) &&
      (interp_slot.epoch == nco_epoch);
  assign slot_first = interp_slot.acq_bit;

  // TERMS
  logic signed [SWR_Z_W-1:0] last_z_q;
  group_t      [        1:0] sum_c;
  logic                      in_loop_c;
  logic                      slot_erased_c;

  always_comb begin
    sum_c = '0;
    for (int j = 0; j < SWR_LANES; j++) begin
      swr_itr_bit_t               k;
      logic signed  [SWR_Z_W-1:0] z;
      logic signed  [SWR_Z_W-1:0] z_prev;
      logic                       use_mm;
      logic         [        1:0] level_phase;
      logic                       level_low;
      logic                       prev_low;
      logic signed  [  TermW-1:0] term;

      k = slot_first + swr_itr_bit_t'(j);
      z = signed'(interp_z[j]);
      z_prev = (j == 0) ? last_z_q : signed'(interp_z[(j+SWR_LANES-1)%SWR_LANES]);
      use_mm = slot_live && (j < int'(interp_slot.count)) &&
               (slot_first >= swr_itr_bit_t'(LoopFirst)) && (k < swr_itr_bit_t'(PreambleBits));

      // a_k = r[(k + q) mod 4] is -1 where (k + q) mod 4 is 2 or 3
      level_phase = k[1:0] + mm_align;
      level_low = level_phase[1];
      prev_low = level_phase[1] ^ !level_phase[0];
      term = level_low ? -TermW'(z_prev) : TermW'(z_prev);
      term = term - (prev_low ? -TermW'(z) : TermW'(z));
      if (use_mm) begin
        sum_c[j/4] = sum_c[j/4] + group_t'(term);
      end
    end
    slot_erased_c = 1'b0;
    for (int j = 0; j < SWR_LANES; j++) begin
      if ((j < int'(interp_slot.count)) && interp_erase[j]) begin
        slot_erased_c = 1'b1;
      end
    end
    in_loop_c = slot_live && !slot_erased_c && (slot_first >= swr_itr_bit_t'(LoopFirst)) &&
                (slot_first < swr_itr_bit_t'(PreambleBits));
  end

  // GROUPS
  group_t [1:0] group_q;
  logic         valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_q  <= '0;
      valid_q  <= 1'b0;
      last_z_q <= '0;
    end else if (mm_clear) begin
      valid_q  <= 1'b0;
      last_z_q <= '0;
    end else begin
      group_q <= sum_c;
      valid_q <= in_loop_c;
      if (slot_live) begin
        last_z_q <= signed'(interp_z[3'(interp_slot.count-SWR_ITR_COUNT_W'(1))]);
      end
    end
  end

  assign acq_loop_valid = valid_q;
  assign acq_loop_group = group_q;

endmodule
