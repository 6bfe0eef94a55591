// Sample buffer of one window slot, positions -2 to 191 of the window.
module swr_det_slotbuf
  import swr_pkg::*;
  import swr_det_pkg::*;
(
    input  logic                                 clk,
    input  logic [   DET_POS-1:0]                framer_slot_mask,
    input  logic [   DET_POS-1:0][DET_SMP_W-1:0] framer_slot_data,
    input  logic [DET_STEP_W-1:0]                engine_slot_step,
    output logic [           3:0][DET_SMP_W-1:0] slot_engine_y
);

  localparam int unsigned PAIRS = DET_POS / 2;

  // STORAGE
  // Sample data needs no reset, because a step only reads positions that the
  // framer has written for the slot's current window.
  logic [DET_POS-1:0][DET_SMP_W-1:0] sample_q;

  for (genvar position = 0; position < DET_POS; position++) begin : gen_position
    always_ff @(posedge clk) begin
      if (framer_slot_mask[position]) begin
        sample_q[position] <= framer_slot_data[position];
      end
    end
  end

  // STEP READ
  // The pair table is padded to the step counter's range so that no read can
  // leave it.
  localparam int unsigned TABLE = 1 << DET_STEP_W;

  logic [TABLE-1:0][2*DET_SMP_W-1:0] pair;
  logic [2*DET_SMP_W-1:0] older_pair;
  logic [2*DET_SMP_W-1:0] newer_pair;

  for (genvar index = 0; index < TABLE; index++) begin : gen_pair
    if (index < PAIRS) begin : gen_held
      assign pair[index] = {sample_q[2*index+1], sample_q[2*index]};
    end else begin : gen_pad
      assign pair[index] = '0;
    end
  end

  assign older_pair = pair[engine_slot_step];
  assign newer_pair = pair[DET_STEP_W'(engine_slot_step+1'b1)];

  assign slot_engine_y = {newer_pair, older_pair};

endmodule
