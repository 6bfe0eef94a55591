// Holding register that keeps a word with samples until the next word arrives.
module swr_eq_hold
  import swr_pkg::*;
#(
    parameter int unsigned DataW = 1
) (
    input logic clk,
    input logic rst_n,
    input swr_ctl_t in_ctl,
    input logic [DataW-1:0] in_data,
    output swr_ctl_t out_ctl,  // valid in the cycle the held word leaves
    output logic [DataW-1:0] out_data,
    output logic out_ahead  // the arriving word lends the leaving one its look-ahead
);

  swr_ctl_t ctl_q;
  logic valid_q;
  logic flush_q;
  logic leave;

  // Control-only and close words never wait, so nothing holds them past the next cycle.
  assign leave = valid_q && (flush_q || in_ctl.valid);
  assign out_ahead = !flush_q && in_ctl.valid && !in_ctl.empty && !in_ctl.sos;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_q   <= '0;
      valid_q <= 1'b0;
      flush_q <= 1'b0;
    end else if (in_ctl.valid) begin
      ctl_q   <= in_ctl;
      valid_q <= 1'b1;
      flush_q <= in_ctl.empty || in_ctl.close;
    end else if (leave) begin
      valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (in_ctl.valid) out_data <= in_data;
  end

  always_comb begin
    out_ctl       = ctl_q;
    out_ctl.valid = leave;
  end

endmodule
