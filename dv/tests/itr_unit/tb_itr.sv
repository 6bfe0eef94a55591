// Flat-port testbench top for timing recovery.
module tb_itr
  import swr_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic [  $bits(swr_x_word_t)-1:0] in_word,
    input  logic [ $bits(swr_fb_word_t)-1:0] fb_word,
    input  logic [ $bits(swr_itr_par_t)-1:0] itr_par0,
    input  logic [ $bits(swr_itr_par_t)-1:0] itr_par1,
    input  logic [ $bits(swr_itr_par_t)-1:0] itr_par2,
    input  logic [ $bits(swr_det_par_t)-1:0] det_par0,
    input  logic [ $bits(swr_det_par_t)-1:0] det_par1,
    input  logic [ $bits(swr_det_par_t)-1:0] det_par2,
    input  logic [  $bits(swr_eq_par_t)-1:0] eq_par,
    output logic [  $bits(swr_z_word_t)-1:0] out_word,
    output logic [$bits(swr_sync_pos_t)-1:0] sync_pos,
    output logic                             sync_found,
    output logic [$bits(swr_snap_hdr_t)-1:0] snap_hdr,
    output logic [$bits(swr_itr_snap_t)-1:0] snap
);

  swr_banks_t    banks;
  swr_z_word_t   word;
  swr_sync_pos_t pos;
  swr_snap_hdr_t hdr;
  swr_itr_snap_t state;

  always_comb begin
    banks = '0;
    banks[0].itr = itr_par0;
    banks[1].itr = itr_par1;
    banks[2].itr = itr_par2;
    banks[0].det = det_par0;
    banks[1].det = det_par1;
    banks[2].det = det_par2;
    banks[0].eq = eq_par;
    banks[1].eq = eq_par;
    banks[2].eq = eq_par;
  end

  swr_itr u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .fe_itr_word       (in_word),
      .eq_loop_fb        (fb_word),
      .cfg_banks         (banks),
      .itr_eq_word       (word),
      .itr_det_sync      (pos),
      .itr_fmt_sync_found(sync_found),
      .itr_cfg_snap_hdr  (hdr),
      .itr_cfg_snap      (state)
  );

  assign out_word = word;
  assign sync_pos = pos;
  assign snap_hdr = hdr;
  assign snap     = state;

endmodule
