// 8-bit by B_W-bit product in carry-save form: two vectors whose sum modulo 2^OUT_W is the product.
module swr_itr_acq_mult #(
    parameter int unsigned B_W      = 16,
    parameter int unsigned OUT_W    = 24,
    parameter bit          A_SIGNED = 1'b1
) (
    input  logic signed [      7:0] mult_a,
    input  logic signed [  B_W-1:0] mult_b,
    output logic        [OUT_W-1:0] mult_sum,
    output logic        [OUT_W-1:0] mult_carry
);

  // No carry chain follows the partial products. With A_SIGNED, bit 7 of mult_a weighs
  // -128: its row is inverted and the one that completes the negation enters as a row of
  // its own.
  typedef logic [OUT_W-1:0] row_t;

  function automatic row_t sum3(input row_t x, input row_t y, input row_t z);
    return x ^ y ^ z;
  endfunction

  function automatic row_t carry3(input row_t x, input row_t y, input row_t z);
    return ((x & y) | (x & z) | (y & z)) << 1;
  endfunction

  row_t [8:0] row;
  row_t [5:0] level1;
  row_t [3:0] level2;
  row_t [2:0] level3;
  row_t       extended;

  assign extended = row_t'(mult_b);

  always_comb begin
    for (int i = 0; i < 7; i++) begin
      row[i] = mult_a[i] ? (extended << i) : '0;
    end
    if (A_SIGNED) begin
      row[7] = mult_a[7] ? ~(extended << 7) : '0;
      row[8] = row_t'(mult_a[7]);
    end else begin
      row[7] = mult_a[7] ? (extended << 7) : '0;
      row[8] = '0;
    end
  end

  // PARTIAL PRODUCT TREE
  assign level1[0]  = sum3(row[0], row[1], row[2]);
  assign level1[1]  = carry3(row[0], row[1], row[2]);
  assign level1[2]  = sum3(row[3], row[4], row[5]);
  assign level1[3]  = carry3(row[3], row[4], row[5]);
  assign level1[4]  = sum3(row[6], row[7], row[8]);
  assign level1[5]  = carry3(row[6], row[7], row[8]);

  assign level2[0]  = sum3(level1[0], level1[1], level1[2]);
  assign level2[1]  = carry3(level1[0], level1[1], level1[2]);
  assign level2[2]  = sum3(level1[3], level1[4], level1[5]);
  assign level2[3]  = carry3(level1[3], level1[4], level1[5]);

  assign level3[0]  = sum3(level2[0], level2[1], level2[2]);
  assign level3[1]  = carry3(level2[0], level2[1], level2[2]);
  assign level3[2]  = level2[3];

  assign mult_sum   = sum3(level3[0], level3[1], level3[2]);
  assign mult_carry = carry3(level3[0], level3[1], level3[2]);

endmodule
