// Flat-port testbench top for the LTS loop.
module tb_lts
  import swr_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic [   $bits(swr_banks_t)-1:0] cfg_banks,
    input  logic [     $bits(swr_ctl_t)-1:0] eq_det_ctl,
    input  logic [$bits(swr_dec_word_t)-1:0] dec_word,
    input  logic [ $bits(swr_tgt_upd_t)-1:0] tgt_upd,
    output logic [ $bits(swr_lts_upd_t)-1:0] est_upd,
    output logic [ $bits(swr_lts_upd_t)-1:0] cfg_est,
    output logic [$bits(swr_snap_hdr_t)-1:0] snap_hdr,
    output logic [$bits(swr_lts_snap_t)-1:0] snap
);

  swr_lts_upd_t  update;
  swr_lts_upd_t  held;
  swr_snap_hdr_t header;
  swr_lts_snap_t estimates;

  assign est_upd  = update;
  assign cfg_est  = held;
  assign snap_hdr = header;
  assign snap     = estimates;

  swr_lts u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_banks       (cfg_banks),
      .eq_det_ctl      (eq_det_ctl),
      .det_dec_word    (dec_word),
      .eq_lts_tgt      (tgt_upd),
      .lts_ddnp_est    (update),
      .lts_cfg_est     (held),
      .lts_cfg_snap_hdr(header),
      .lts_cfg_snap    (estimates)
  );

endmodule
