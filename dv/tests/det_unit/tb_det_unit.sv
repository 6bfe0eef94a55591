// Detector bring-up top: swr_det with Euclidean metric lanes behind flat ports.
module tb_det_unit
  import swr_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic [   $bits(swr_banks_t)-1:0] cfg_banks,
    input  logic [  $bits(swr_y_word_t)-1:0] eq_det_word,
    input  logic [$bits(swr_sync_pos_t)-1:0] itr_det_sync,
    output logic [$bits(swr_dec_word_t)-1:0] det_dec_word,
    output logic [   $bits(swr_close_t)-1:0] det_cfg_close
);

  swr_dec_word_t decisions;
  swr_close_t close;
  swr_bm_req_t [SWR_ENGINES-1:0] requests;
  swr_bm_set_t [SWR_ENGINES-1:0] sets;

  assign det_dec_word  = decisions;
  assign det_cfg_close = close;

  swr_det u_det (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_banks      (cfg_banks),
      .eq_det_word    (eq_det_word),
      .itr_det_sync   (itr_det_sync),
      .det_ddnp_bm_req(requests),
      .ddnp_det_bm    (sets),
      .det_dec_word   (decisions),
      .det_cfg_close  (close)
  );

  for (genvar engine = 0; engine < SWR_ENGINES; engine++) begin : gen_lane
    det_unit_bm u_bm (
        .clk            (clk),
        .det_ddnp_bm_req(requests[engine]),
        .ddnp_det_bm    (sets[engine])
    );
  end

endmodule
