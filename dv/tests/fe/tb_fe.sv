// Flat-port testbench top for the front-end chain of front end, timing recovery and equalizer.
module tb_fe
  import swr_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              adc_valid,
    input  logic [   SWR_LANES*SWR_ADC_W-1:0] adc_data,
    input  logic                              read_gate,
    input  logic                              servo_gate,
    input  logic [   $bits(swr_sector_t)-1:0] sector,
    input  logic [           SWR_LANES-1:0]   tad_erase,
    input  logic [   $bits(swr_fe_par_t)-1:0] fe_par0,
    input  logic [   $bits(swr_fe_par_t)-1:0] fe_par1,
    input  logic [   $bits(swr_fe_par_t)-1:0] fe_par2,
    input  logic [  $bits(swr_itr_par_t)-1:0] itr_par0,
    input  logic [  $bits(swr_itr_par_t)-1:0] itr_par1,
    input  logic [  $bits(swr_itr_par_t)-1:0] itr_par2,
    input  logic [   $bits(swr_eq_par_t)-1:0] eq_par0,
    input  logic [   $bits(swr_eq_par_t)-1:0] eq_par1,
    input  logic [   $bits(swr_eq_par_t)-1:0] eq_par2,
    input  logic [  $bits(swr_det_par_t)-1:0] det_par0,
    input  logic [  $bits(swr_det_par_t)-1:0] det_par1,
    input  logic [  $bits(swr_det_par_t)-1:0] det_par2,
    input  logic [  $bits(swr_lts_par_t)-1:0] lts_par0,
    input  logic [  $bits(swr_lts_par_t)-1:0] lts_par1,
    input  logic [  $bits(swr_lts_par_t)-1:0] lts_par2,
    input  logic [  $bits(swr_lts_upd_t)-1:0] lts_est,
    output logic [  $bits(swr_x_word_t)-1:0]  fe_word,
    output logic [  $bits(swr_z_word_t)-1:0]  itr_word,
    output logic [  $bits(swr_y_word_t)-1:0]  eq_word,
    output logic [ $bits(swr_fb_word_t)-1:0]  fb_word,
    output logic [$bits(swr_sync_pos_t)-1:0]  sync_pos,
    output logic                              sync_found,
    output logic [$bits(swr_snap_hdr_t)-1:0]  fe_snap_hdr,
    output logic [ $bits(swr_fe_snap_t)-1:0]  fe_snap,
    output logic [$bits(swr_snap_hdr_t)-1:0]  itr_snap_hdr,
    output logic [$bits(swr_itr_snap_t)-1:0]  itr_snap,
    output logic [$bits(swr_snap_hdr_t)-1:0]  eq_snap_hdr,
    output logic [ $bits(swr_eq_snap_t)-1:0]  eq_snap,
    output logic [ $bits(swr_tgt_upd_t)-1:0]  tgt_upd
);

  swr_banks_t    banks;
  swr_x_word_t   fe_itr_word;
  swr_z_word_t   itr_eq_word;
  swr_y_word_t   eq_det_word;
  swr_fb_word_t  eq_loop_fb;
  swr_sync_pos_t itr_det_sync;

  // BANKS
  always_comb begin
    banks = '0;
    banks[0].fe  = fe_par0;
    banks[1].fe  = fe_par1;
    banks[2].fe  = fe_par2;
    banks[0].itr = itr_par0;
    banks[1].itr = itr_par1;
    banks[2].itr = itr_par2;
    banks[0].eq  = eq_par0;
    banks[1].eq  = eq_par1;
    banks[2].eq  = eq_par2;
    banks[0].det = det_par0;
    banks[1].det = det_par1;
    banks[2].det = det_par2;
    banks[0].lts = lts_par0;
    banks[1].lts = lts_par1;
    banks[2].lts = lts_par2;
  end

  // CHAIN
  swr_fe u_fe (
      .clk              (clk),
      .rst_n            (rst_n),
      .top_fe_adc_valid (adc_valid),
      .top_fe_adc_data  (adc_data),
      .top_fe_read_gate (read_gate),
      .top_fe_servo_gate(servo_gate),
      .cfg_fe_sector    (sector),
      .cfg_banks        (banks),
      .tad_fe_erase     (tad_erase),
      .eq_loop_fb       (eq_loop_fb),
      .fe_itr_word      (fe_itr_word),
      .fe_cfg_snap_hdr  (fe_snap_hdr),
      .fe_cfg_snap      (fe_snap)
  );

  swr_itr u_itr (
      .clk               (clk),
      .rst_n             (rst_n),
      .fe_itr_word       (fe_itr_word),
      .eq_loop_fb        (eq_loop_fb),
      .cfg_banks         (banks),
      .itr_eq_word       (itr_eq_word),
      .itr_det_sync      (itr_det_sync),
      .itr_fmt_sync_found(sync_found),
      .itr_cfg_snap_hdr  (itr_snap_hdr),
      .itr_cfg_snap      (itr_snap)
  );

  swr_eq u_eq (
      .clk            (clk),
      .rst_n          (rst_n),
      .itr_eq_word    (itr_eq_word),
      .cfg_banks      (banks),
      .lts_eq_est     (lts_est),
      .eq_det_word    (eq_det_word),
      .eq_loop_fb     (eq_loop_fb),
      .eq_ddnp_tgt    (tgt_upd),
      .eq_cfg_snap_hdr(eq_snap_hdr),
      .eq_cfg_snap    (eq_snap)
  );

  // OBSERVED WORDS
  assign fe_word  = fe_itr_word;
  assign itr_word = itr_eq_word;
  assign eq_word  = eq_det_word;
  assign fb_word  = eq_loop_fb;
  assign sync_pos = itr_det_sync;

endmodule
