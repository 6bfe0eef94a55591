// Flat-port testbench top for the DDNP unit.
module tb_ddnp
  import swr_pkg::*;
(
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic [             $bits(swr_banks_t)-1:0] cfg_banks,
    input  logic [               $bits(swr_ctl_t)-1:0] eq_det_ctl,
    input  logic [SWR_ENGINES*$bits(swr_bm_req_t)-1:0] bm_req,
    output logic [SWR_ENGINES*$bits(swr_bm_set_t)-1:0] bm_set,
    input  logic [          $bits(swr_dec_word_t)-1:0] dec_word,
    input  logic [           $bits(swr_tgt_upd_t)-1:0] tgt_upd,
    input  logic [           $bits(swr_lts_upd_t)-1:0] est_upd,
    output logic [          $bits(swr_snap_hdr_t)-1:0] snap_hdr,
    output logic [         $bits(swr_ddnp_snap_t)-1:0] snap
);

  swr_bm_req_t    [SWR_ENGINES-1:0] requests;
  swr_bm_set_t    [SWR_ENGINES-1:0] sets;
  swr_snap_hdr_t                    header;
  swr_ddnp_snap_t                   table_snap;

  assign requests = bm_req;
  assign bm_set   = sets;
  assign snap_hdr = header;
  assign snap     = table_snap;

  swr_ddnp u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_banks        (cfg_banks),
      .eq_det_ctl       (eq_det_ctl),
      .det_ddnp_bm_req  (requests),
      .ddnp_det_bm      (sets),
      .det_dec_word     (dec_word),
      .eq_ddnp_tgt      (tgt_upd),
      .lts_ddnp_est     (est_upd),
      .ddnp_cfg_snap_hdr(header),
      .ddnp_cfg_snap    (table_snap)
  );

endmodule
