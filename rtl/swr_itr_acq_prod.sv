// Product of up to 24 by B_W bits in carry-save form: byte rows reduced to two vectors.
module swr_itr_acq_prod #(
    parameter int unsigned A_W      = 16,    // 9 to 24
    parameter bit          A_SIGNED = 1'b1,
    parameter int unsigned B_W      = 16,
    parameter int unsigned OUT_W    = 32
) (
    input  logic signed [  A_W-1:0] prod_a,
    input  logic signed [  B_W-1:0] prod_b,
    output logic        [OUT_W-1:0] prod_sum,   // sum and carry add to the product
    output logic        [OUT_W-1:0] prod_carry  // modulo 2^OUT_W
);

  localparam int unsigned Bytes = (A_W > 16) ? 3 : 2;
  localparam int unsigned WideW = 8 * Bytes;

  typedef logic [OUT_W-1:0] row_t;

  function automatic row_t sum3(input row_t x, input row_t y, input row_t z);
    return x ^ y ^ z;
  endfunction

  function automatic row_t carry3(input row_t x, input row_t y, input row_t z);
    return ((x & y) | (x & z) | (y & z)) << 1;
  endfunction

  logic [WideW-1:0] a_wide;

  assign a_wide = A_SIGNED ? WideW'($signed(prod_a)) : WideW'($unsigned(prod_a));

  // BYTE PRODUCTS
  // Only the top byte carries the sign of prod_a.
  row_t [Bytes-1:0] byte_sum;
  row_t [Bytes-1:0] byte_carry;

  for (genvar k = 0; k < Bytes; k++) begin : g_byte
    localparam int unsigned ByteW = OUT_W - 8 * k;

    logic [ByteW-1:0] sum;
    logic [ByteW-1:0] carry;

    swr_itr_acq_mult #(
        .B_W     (B_W),
        .OUT_W   (ByteW),
        .A_SIGNED((k == Bytes - 1) ? A_SIGNED : 1'b0)
    ) u_mult (
        .mult_a    (a_wide[8*k+:8]),
        .mult_b    (prod_b),
        .mult_sum  (sum),
        .mult_carry(carry)
    );

    assign byte_sum[k]   = row_t'(sum) << (8 * k);
    assign byte_carry[k] = row_t'(carry) << (8 * k);
  end

  // BYTE ROWS TO TWO
  if (Bytes == 2) begin : g_two
    row_t first_sum;
    row_t first_carry;

    assign first_sum   = sum3(byte_sum[0], byte_carry[0], byte_sum[1]);
    assign first_carry = carry3(byte_sum[0], byte_carry[0], byte_sum[1]);
    assign prod_sum    = sum3(first_sum, first_carry, byte_carry[1]);
    assign prod_carry  = carry3(first_sum, first_carry, byte_carry[1]);
  end else begin : g_three
    row_t [3:0] level1;
    row_t [1:0] level2;

    assign level1[0]  = sum3(byte_sum[0], byte_carry[0], byte_sum[1]);
    assign level1[1]  = carry3(byte_sum[0], byte_carry[0], byte_sum[1]);
    assign level1[2]  = sum3(byte_carry[1], byte_sum[2], byte_carry[2]);
    assign level1[3]  = carry3(byte_carry[1], byte_sum[2], byte_carry[2]);
    assign level2[0]  = sum3(level1[0], level1[1], level1[2]);
    assign level2[1]  = carry3(level1[0], level1[1], level1[2]);
    assign prod_sum   = sum3(level2[0], level2[1], level1[3]);
    assign prod_carry = carry3(level2[0], level2[1], level1[3]);
  end

endmodule
