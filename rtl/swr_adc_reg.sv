// Input registers of the ADC word and the formatter's gates.
module swr_adc_reg
  import swr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Ports of the top
    input logic                                adc_valid,
    input logic [SWR_LANES-1:0][SWR_ADC_W-1:0] adc_data,
    input logic                                fmt_read_gate,
    input logic                                fmt_servo_gate,

    // Registered copies
    output logic                     top_fe_adc_valid,
    output swr_adc_t [SWR_LANES-1:0] top_fe_adc_data,
    output logic                     top_fe_read_gate,
    output logic                     top_fe_servo_gate
);

  // CONTROL
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      top_fe_adc_valid  <= 1'b0;
      top_fe_read_gate  <= 1'b0;
      top_fe_servo_gate <= 1'b0;
    end else begin
      top_fe_adc_valid  <= adc_valid;
      top_fe_read_gate  <= fmt_read_gate;
      top_fe_servo_gate <= fmt_servo_gate;
    end
  end

  // SAMPLES
  always_ff @(posedge clk) begin
    if (adc_valid) begin
      top_fe_adc_data <= adc_data;
    end
  end

endmodule
