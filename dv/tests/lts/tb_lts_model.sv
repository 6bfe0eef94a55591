// Flat-port wrapper of the LTS loop for the model comparison.
module tb_lts_model
  import swr_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic [   $bits(swr_banks_t)-1:0] cfg_banks,
    input  logic [     $bits(swr_ctl_t)-1:0] eq_det_ctl,
    input  logic [$bits(swr_dec_word_t)-1:0] det_dec_word,
    input  logic [ $bits(swr_tgt_upd_t)-1:0] eq_lts_tgt,
    output logic [ $bits(swr_lts_upd_t)-1:0] lts_ddnp_est,
    output logic [ $bits(swr_lts_upd_t)-1:0] lts_cfg_est,
    output logic [$bits(swr_snap_hdr_t)-1:0] lts_cfg_snap_hdr,
    output logic [$bits(swr_lts_snap_t)-1:0] lts_cfg_snap
);

  swr_lts_upd_t  ddnp_est;
  swr_lts_upd_t  cfg_est;
  swr_snap_hdr_t snap_hdr;
  swr_lts_snap_t snap;

  assign lts_ddnp_est     = ddnp_est;
  assign lts_cfg_est      = cfg_est;
  assign lts_cfg_snap_hdr = snap_hdr;
  assign lts_cfg_snap     = snap;

  swr_lts u_lts (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_banks       (cfg_banks),
      .eq_det_ctl      (eq_det_ctl),
      .det_dec_word    (det_dec_word),
      .eq_lts_tgt      (eq_lts_tgt),
      .lts_ddnp_est    (ddnp_est),
      .lts_cfg_est     (cfg_est),
      .lts_cfg_snap_hdr(snap_hdr),
      .lts_cfg_snap    (snap)
  );

endmodule
