// Log table and helpers of the signal-quality monitor.
package swr_mon_pkg;

  import swr_pkg::*;

  localparam int unsigned LOG_W = 12;  // signed difference of two logs
  localparam int unsigned LOG_VALUE_W = 11;  // 160 log10 of a 32-bit value, at most 1,541

  typedef struct packed {
    logic [4:0] position;  // leading one
    logic [4:0] fraction;  // the five bits below it
  } log_point_t;

  // P[p] = round(160 p log10 2), entry 31 upper
  localparam logic [31:0][LOG_VALUE_W-1:0] LOG_POSITION = {
    11'd1493,
    11'd1445,
    11'd1397,
    11'd1349,
    11'd1300,
    11'd1252,
    11'd1204,
    11'd1156,
    11'd1108,
    11'd1060,
    11'd1011,
    11'd963,
    11'd915,
    11'd867,
    11'd819,
    11'd771,
    11'd722,
    11'd674,
    11'd626,
    11'd578,
    11'd530,
    11'd482,
    11'd433,
    11'd385,
    11'd337,
    11'd289,
    11'd241,
    11'd193,
    11'd144,
    11'd96,
    11'd48,
    11'd0
  };

  // T[f] = round(160 log10(1 + (2f + 1) / 64)), entry 31 upper
  localparam logic [31:0][LOG_VALUE_W-1:0] LOG_FRACTION = {
    11'd48,
    11'd47,
    11'd45,
    11'd44,
    11'd43,
    11'd42,
    11'd41,
    11'd40,
    11'd38,
    11'd37,
    11'd36,
    11'd34,
    11'd33,
    11'd32,
    11'd30,
    11'd29,
    11'd27,
    11'd26,
    11'd24,
    11'd23,
    11'd21,
    11'd20,
    11'd18,
    11'd16,
    11'd15,
    11'd13,
    11'd11,
    11'd9,
    11'd7,
    11'd5,
    11'd3,
    11'd1
  };

  // A value of zero gives the point of one, so its log is that of one.
  function automatic log_point_t log_point(input logic [SWR_MON_SSE_W-1:0] value);
    log_point_t                     point;
    // Only the five bits below the leading one are kept.
    // verilator lint_off UNUSEDSIGNAL
    logic       [SWR_MON_SSE_W-1:0] aligned;
    // verilator lint_on UNUSEDSIGNAL
    point.position = '0;
    for (int bit_index = 1; bit_index < SWR_MON_SSE_W; bit_index++) begin
      if (value[bit_index]) begin
        point.position = 5'(bit_index);
      end
    end
    aligned        = value << (5'd31 - point.position);
    point.fraction = aligned[30:26];
    return point;
  endfunction

  function automatic logic signed [LOG_W-1:0] log_value(input log_point_t point);
    return LOG_W'(LOG_POSITION[point.position]) + LOG_W'(LOG_FRACTION[point.fraction]);
  endfunction

endpackage
