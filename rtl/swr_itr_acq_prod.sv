// Product of up to 16 by B_W bits in one cycle: byte rows in carry-save form and a carry-select sum.
module swr_itr_acq_prod #(
    parameter int unsigned A_W      = 16,
    parameter bit          A_SIGNED = 1'b1,
    parameter int unsigned B_W      = 16,
    parameter int unsigned OUT_W    = 32
) (
    input  logic signed [  A_W-1:0] prod_a,
    input  logic signed [  B_W-1:0] prod_b,
    output logic signed [OUT_W-1:0] prod_out
);

  localparam int unsigned HighW = OUT_W - 8;

  logic [15:0] a_wide;
  logic [OUT_W-1:0] low_sum;
  logic [OUT_W-1:0] low_carry;
  logic [HighW-1:0] high_sum;
  logic [HighW-1:0] high_carry;

  assign a_wide = A_SIGNED ? 16'($signed(prod_a)) : 16'($unsigned(prod_a));

  // LOW BYTE, UNSIGNED
  swr_itr_acq_mult #(
      .B_W     (B_W),
      .OUT_W   (OUT_W),
      .A_SIGNED(1'b0)
  ) u_low (
      .mult_a    (a_wide[7:0]),
      .mult_b    (prod_b),
      .mult_sum  (low_sum),
      .mult_carry(low_carry)
  );

  // HIGH BYTE, WITH THE SIGN
  swr_itr_acq_mult #(
      .B_W     (B_W),
      .OUT_W   (HighW),
      .A_SIGNED(A_SIGNED)
  ) u_high (
      .mult_a    (a_wide[15:8]),
      .mult_b    (prod_b),
      .mult_sum  (high_sum),
      .mult_carry(high_carry)
  );

  // FOUR ROWS TO TWO, THEN THE SUM
  logic [OUT_W-1:0] row_c;
  logic [OUT_W-1:0] row_d;
  logic [OUT_W-1:0] first_sum;
  logic [OUT_W-1:0] first_carry;
  logic [OUT_W-1:0] second_sum;
  logic [OUT_W-1:0] second_carry;
  logic [OUT_W-1:0] total;

  assign row_c = {high_sum, 8'd0};
  assign row_d = {high_carry, 8'd0};
  assign first_sum = low_sum ^ low_carry ^ row_c;
  assign first_carry = ((low_sum & low_carry) | (low_sum & row_c) | (low_carry & row_c)) << 1;
  assign second_sum = first_sum ^ first_carry ^ row_d;
  assign second_carry = ((first_sum & first_carry) | (first_sum & row_d) |
                         (first_carry & row_d)) << 1;

  swr_itr_acq_add #(
      .WIDTH(OUT_W)
  ) u_add (
      .add_a  (second_sum),
      .add_b  (second_carry),
      .add_sum(total)
  );

  assign prod_out = $signed(total);

endmodule
