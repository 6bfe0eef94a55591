// Euclidean branch metrics for detector bring-up, with the DDNP lane's latency.
module det_unit_bm
  import swr_pkg::*;
#(
    parameter int TAP1 = 8,  // target taps in y codes, main tap 16
    parameter int TAP2 = 4
) (
    input  logic        clk,
    input  swr_bm_req_t det_ddnp_bm_req,
    output swr_bm_set_t ddnp_det_bm
);

  function automatic int radix2(input int pattern, input logic [SWR_Y_W-1:0] y);
    int mean;
    int error;
    int metric;
    mean   = (pattern[0] ? 16 : -16) + (pattern[1] ? TAP1 : -TAP1) + (pattern[2] ? TAP2 : -TAP2);
    error  = int'($signed(y)) - mean;
    metric = (error * error) >>> 2;
    return (metric > 1023) ? 1023 : metric;
  endfunction

  swr_bm_set_t set_d;
  swr_bm_set_t pipe_q[SWR_BM_LAT];

  always_comb begin
    for (int index = 0; index < 64; index++) begin
      int first;
      int second;
      first = det_ddnp_bm_req.zero_info[0] ? 0 : radix2(index >> 1, det_ddnp_bm_req.y[2]);
      second = det_ddnp_bm_req.zero_info[1] ? 0 : radix2(index & 31, det_ddnp_bm_req.y[3]);
      set_d[index] = SWR_BM4_W'(first + second);
    end
  end

  always_ff @(posedge clk) begin
    pipe_q[0] <= set_d;
    for (int stage = 1; stage < SWR_BM_LAT; stage++) begin
      pipe_q[stage] <= pipe_q[stage-1];
    end
  end

  assign ddnp_det_bm = pipe_q[SWR_BM_LAT-1];

endmodule
