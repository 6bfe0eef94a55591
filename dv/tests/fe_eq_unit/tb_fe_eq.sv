// Flat-port testbench top for the front end and the equalizer.
module tb_fe_eq
  import swr_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             adc_valid,
    input  logic [  SWR_LANES*SWR_ADC_W-1:0] adc_data,
    input  logic                             read_gate,
    input  logic                             servo_gate,
    input  logic [  $bits(swr_sector_t)-1:0] sector,
    input  logic [  $bits(swr_fe_par_t)-1:0] fe_par0,
    input  logic [  $bits(swr_fe_par_t)-1:0] fe_par1,
    input  logic [  $bits(swr_fe_par_t)-1:0] fe_par2,
    input  logic [            SWR_LANES-1:0] tad_erase,
    input  logic [ $bits(swr_fb_word_t)-1:0] fb_word,
    output logic [     $bits(swr_ctl_t)-1:0] out_ctl,
    output logic [    SWR_LANES*SWR_X_W-1:0] out_smp,
    output logic [$bits(swr_snap_hdr_t)-1:0] snap_hdr,
    output logic [ $bits(swr_fe_snap_t)-1:0] snap,
    input  logic [  $bits(swr_eq_par_t)-1:0] eq_par0,
    input  logic [  $bits(swr_eq_par_t)-1:0] eq_par1,
    input  logic [  $bits(swr_eq_par_t)-1:0] eq_par2,
    input  logic [ $bits(swr_lts_par_t)-1:0] lts_par0,
    input  logic [ $bits(swr_lts_par_t)-1:0] lts_par1,
    input  logic [ $bits(swr_lts_par_t)-1:0] lts_par2,
    input  logic [  $bits(swr_z_word_t)-1:0] eq_in,
    input  logic [ $bits(swr_lts_upd_t)-1:0] eq_lts,
    output logic [  $bits(swr_y_word_t)-1:0] eq_det,
    output logic [ $bits(swr_fb_word_t)-1:0] eq_fb,
    output logic [ $bits(swr_tgt_upd_t)-1:0] eq_tgt,
    output logic [$bits(swr_snap_hdr_t)-1:0] eq_snap_hdr,
    output logic [ $bits(swr_eq_snap_t)-1:0] eq_snap
);

  swr_banks_t  banks;
  swr_x_word_t word;

  always_comb begin
    banks = '0;
    banks[0].fe = fe_par0;
    banks[1].fe = fe_par1;
    banks[2].fe = fe_par2;
    banks[0].eq = eq_par0;
    banks[1].eq = eq_par1;
    banks[2].eq = eq_par2;
    banks[0].lts = lts_par0;
    banks[1].lts = lts_par1;
    banks[2].lts = lts_par2;
  end

  swr_fe u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .top_fe_adc_valid (adc_valid),
      .top_fe_adc_data  (adc_data),
      .top_fe_read_gate (read_gate),
      .top_fe_servo_gate(servo_gate),
      .cfg_fe_sector    (sector),
      .cfg_banks        (banks),
      .tad_fe_erase     (tad_erase),
      .eq_loop_fb       (fb_word),
      .fe_itr_word      (word),
      .fe_cfg_snap_hdr  (snap_hdr),
      .fe_cfg_snap      (snap)
  );

  assign out_ctl = word.ctl;
  assign out_smp = word.smp;

  swr_eq u_eq (
      .clk            (clk),
      .rst_n          (rst_n),
      .itr_eq_word    (eq_in),
      .cfg_banks      (banks),
      .lts_eq_est     (eq_lts),
      .eq_det_word    (eq_det),
      .eq_loop_fb     (eq_fb),
      .eq_ddnp_tgt    (eq_tgt),
      .eq_cfg_snap_hdr(eq_snap_hdr),
      .eq_cfg_snap    (eq_snap)
  );

endmodule
