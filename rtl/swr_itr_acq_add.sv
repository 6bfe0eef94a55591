// Two-operand adder in carry-select form, for sums too wide for one ripple chain in a cycle.
module swr_itr_acq_add #(
    parameter int unsigned WIDTH = 36,
    parameter int unsigned LOW_W = WIDTH / 2
) (
    input  logic [WIDTH-1:0] add_a,
    input  logic [WIDTH-1:0] add_b,
    output logic [WIDTH-1:0] add_sum
);

  localparam int unsigned HighW = WIDTH - LOW_W;

  logic [  LOW_W:0] low;
  logic [HighW-1:0] high_0;
  logic [HighW-1:0] high_1;

  // Both upper sums are formed while the lower half resolves its carry.
  assign low = {1'b0, add_a[LOW_W-1:0]} + {1'b0, add_b[LOW_W-1:0]};
  assign high_0 = add_a[WIDTH-1:LOW_W] + add_b[WIDTH-1:LOW_W];
  assign high_1 = add_a[WIDTH-1:LOW_W] + add_b[WIDTH-1:LOW_W] + HighW'(1);
  assign add_sum = {low[LOW_W] ? high_1 : high_0, low[LOW_W-1:0]};

endmodule
