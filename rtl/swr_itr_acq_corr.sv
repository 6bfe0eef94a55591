// Correlator of one acquisition block: samples times per-lane coefficients, summed by word and accumulated.
module swr_itr_acq_corr
  import swr_pkg::*;
  import swr_itr_pkg::*;
#(
    parameter int unsigned STREAMS = 2,
    parameter int unsigned COEF_W  = 8,
    parameter int unsigned WORD_W  = 19,  // sum of one word
    parameter int unsigned ACC_W   = 21   // sum of the block
) (
    input logic clk,
    input logic rst_n,
    input logic corr_clear,
    input logic corr_in,  // word of the block
    input logic corr_last,  // its last word
    input logic [SWR_LANES-1:0][SWR_X_W-1:0] corr_samples,
    input logic signed [STREAMS-1:0][SWR_LANES-1:0][COEF_W-1:0] corr_coef,
    output logic signed [STREAMS-1:0][WORD_W-1:0] corr_word,  // newest word
    output logic corr_word_last,
    output logic signed [STREAMS-1:0][ACC_W-1:0] corr_acc,  // words before it
    output logic corr_done  // acc holds the block
);

  localparam int unsigned NibbleW = 4;
  localparam int unsigned HighW = SWR_X_W - NibbleW;
  localparam int unsigned LowProdW = COEF_W + NibbleW + 1;
  localparam int unsigned HighProdW = COEF_W + HighW;

  typedef logic signed [LowProdW-1:0] low_prod_t;
  typedef logic signed [HighProdW-1:0] high_prod_t;
  typedef logic signed [WORD_W-1:0] word_t;
  typedef logic signed [ACC_W-1:0] acc_t;

  // PRODUCTS
  // Each sample is split into its low nibble, unsigned, and its high part, so the sample,
  // which arrives late in its cycle, drives two short products instead of one long one.
  low_prod_t  [STREAMS-1:0][SWR_LANES-1:0] low_q;
  high_prod_t [STREAMS-1:0][SWR_LANES-1:0] high_q;
  logic                                    prod_valid_q;
  logic                                    prod_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_q        <= '0;
      high_q       <= '0;
      prod_valid_q <= 1'b0;
      prod_last_q  <= 1'b0;
    end else begin
      prod_valid_q <= corr_in && !corr_clear;
      prod_last_q  <= corr_in && corr_last && !corr_clear;
      if (corr_in) begin
        for (int s = 0; s < STREAMS; s++) begin
          for (int j = 0; j < SWR_LANES; j++) begin
            low_q[s][j] <= low_prod_t'($signed(
                {1'b0, corr_samples[j][NibbleW-1:0]}
            )) * low_prod_t'($signed(
                corr_coef[s][j]
            ));
            high_q[s][j] <= high_prod_t'($signed(
                corr_samples[j][SWR_X_W-1:NibbleW]
            )) * high_prod_t'($signed(
                corr_coef[s][j]
            ));
          end
        end
      end
    end
  end

  // WORD SUMS
  word_t [STREAMS-1:0] word_q;
  logic                word_valid_q;
  logic                word_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_q       <= '0;
      word_valid_q <= 1'b0;
      word_last_q  <= 1'b0;
    end else if (corr_clear) begin
      word_valid_q <= 1'b0;
      word_last_q  <= 1'b0;
    end else begin
      word_valid_q <= prod_valid_q;
      word_last_q  <= prod_last_q;
      if (prod_valid_q) begin
        for (int s = 0; s < STREAMS; s++) begin
          word_t sum;
          sum = '0;
          for (int j = 0; j < SWR_LANES; j++) begin
            sum = sum + (word_t'($signed(high_q[s][j])) <<< NibbleW) +
                word_t'($signed(low_q[s][j]));
          end
          word_q[s] <= sum;
        end
      end
    end
  end

  // BLOCK SUMS
  acc_t [STREAMS-1:0] acc_q;
  logic               done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_q  <= '0;
      done_q <= 1'b0;
    end else if (corr_clear) begin
      acc_q  <= '0;
      done_q <= 1'b0;
    end else begin
      if (word_valid_q) begin
        for (int s = 0; s < STREAMS; s++) begin
          acc_q[s] <= acc_q[s] + acc_t'($signed(word_q[s]));
        end
      end
      if (word_valid_q && word_last_q) begin
        done_q <= 1'b1;
      end
    end
  end

  assign corr_word      = word_q;
  assign corr_word_last = word_valid_q && word_last_q;
  assign corr_acc       = acc_q;
  assign corr_done      = done_q;

endmodule
