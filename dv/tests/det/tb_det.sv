// Detector testbench top: swr_det with swr_ddnp behind flat ports.
module tb_det
  import swr_pkg::*;
(
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic [              $bits(swr_banks_t)-1:0] cfg_banks,
    input  logic [             $bits(swr_y_word_t)-1:0] eq_det_word,
    input  logic [          $bits(swr_sync_pos_t)-1:0] itr_det_sync,
    input  logic [            $bits(swr_tgt_upd_t)-1:0] eq_ddnp_tgt,
    input  logic [            $bits(swr_lts_upd_t)-1:0] lts_ddnp_est,
    output logic [           $bits(swr_dec_word_t)-1:0] det_dec_word,
    output logic [              $bits(swr_close_t)-1:0] det_cfg_close,
    output logic [SWR_ENGINES*$bits(swr_bm_req_t)-1:0] bm_req,
    output logic [SWR_ENGINES*$bits(swr_bm_set_t)-1:0] bm_set,
    output logic [           $bits(swr_snap_hdr_t)-1:0] ddnp_cfg_snap_hdr,
    output logic [          $bits(swr_ddnp_snap_t)-1:0] ddnp_cfg_snap
);

  swr_banks_t                    banks;
  swr_y_word_t                   word;
  swr_sync_pos_t                 sync;
  swr_dec_word_t                 decisions;
  swr_close_t                    close;
  swr_bm_req_t [SWR_ENGINES-1:0] requests;
  swr_bm_set_t [SWR_ENGINES-1:0] sets;
  swr_snap_hdr_t                 header;
  swr_ddnp_snap_t                table_snap;

  assign banks             = cfg_banks;
  assign word              = eq_det_word;
  assign sync              = itr_det_sync;
  assign det_dec_word      = decisions;
  assign det_cfg_close     = close;
  assign bm_req            = requests;
  assign bm_set            = sets;
  assign ddnp_cfg_snap_hdr = header;
  assign ddnp_cfg_snap     = table_snap;

  swr_det u_det (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_banks      (banks),
      .eq_det_word    (word),
      .itr_det_sync   (sync),
      .det_ddnp_bm_req(requests),
      .ddnp_det_bm    (sets),
      .det_dec_word   (decisions),
      .det_cfg_close  (close)
  );

  swr_ddnp u_ddnp (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_banks        (banks),
      .eq_det_ctl       (word.ctl),
      .det_ddnp_bm_req  (requests),
      .ddnp_det_bm      (sets),
      .det_dec_word     (decisions),
      .eq_ddnp_tgt      (eq_ddnp_tgt),
      .lts_ddnp_est     (lts_ddnp_est),
      .ddnp_cfg_snap_hdr(header),
      .ddnp_cfg_snap    (table_snap)
  );

endmodule
