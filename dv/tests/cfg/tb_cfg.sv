// Flat-port wrapper around the register block for the cocotb testbench.
module tb_cfg
  import swr_pkg::*;
#(
    parameter bit TAD_EN = 1'b1,
    parameter bit MON_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // APB4
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [15:0] paddr,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    input  logic [ 2:0] pprot,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,

    // Formatter
    input logic                  fmt_read_gate,
    input logic                  fmt_servo_gate,
    input logic [SWR_HEAD_W-1:0] fmt_head,
    input logic [SWR_ZONE_W-1:0] fmt_zone,

    // Sector start
    output logic                                   sector_start,
    output logic [                 SWR_BANK_W-1:0] sector_bank,
    output logic                                   sector_bank_load,
    output logic                                   sector_bank_miss,
    output logic [                  SWR_SEQ_W-1:0] sector_seq,
    output logic                                   sector_snap_en,
    output logic [SWR_BANKS*$bits(swr_bank_t)-1:0] banks,

    // Close and its done reports
    input logic                  close_valid,
    input logic [SWR_BANK_W-1:0] close_bank,
    input logic [ SWR_SEQ_W-1:0] close_seq,
    input logic                  ddnp_done_valid,
    input logic [SWR_BANK_W-1:0] ddnp_done_bank,
    input logic                  lts_done_valid,
    input logic [SWR_BANK_W-1:0] lts_done_bank,

    // Snapshot writes, unit order fe, itr, eq, ddnp, lts
    input logic [                       4:0]                 snap_valid,
    input logic [                       4:0][ SWR_SEQ_W-1:0] snap_seq,
    input logic [                       4:0][SWR_BANK_W-1:0] snap_bank,
    input logic [  $bits(swr_fe_snap_t)-1:0]                 fe_snap,
    input logic [ $bits(swr_itr_snap_t)-1:0]                 itr_snap,
    input logic [  $bits(swr_eq_snap_t)-1:0]                 eq_snap,
    input logic [$bits(swr_ddnp_snap_t)-1:0]                 ddnp_snap,
    input logic [ $bits(swr_lts_snap_t)-1:0]                 lts_snap,

    // Live estimates and monitor
    input logic                  lts_est_valid,
    input logic [SWR_BANK_W-1:0] lts_est_bank,
    input logic [          63:0] lts_est,
    input  logic [  $bits(swr_mon_head_t)-1:0] mon_live,
    input  logic [$bits(swr_mon_result_t)-1:0] mon_result,
    output logic                               mon_freeze,
    output logic                               reduced_mon_freeze,

    // Output events
    input logic                 done,
    input logic [          7:0] done_status,
    input logic [SWR_SEQ_W-1:0] done_seq,
    input logic                 discard,

    output logic irq,

    // Reduced build on the same inputs
    output logic [31:0] reduced_prdata,
    output logic        reduced_pready,
    output logic        reduced_pslverr
);

  swr_sector_t   cfg_fe_sector;
  swr_banks_t    cfg_banks;
  swr_snap_hdr_t [4:0] hdr;

  always_comb begin
    for (int u = 0; u < 5; u++) begin
      hdr[u] = '{valid: snap_valid[u], seq: snap_seq[u], bank: snap_bank[u]};
    end
  end

  assign sector_start     = cfg_fe_sector.start;
  assign sector_bank      = cfg_fe_sector.bank;
  assign sector_bank_load = cfg_fe_sector.bank_load;
  assign sector_bank_miss = cfg_fe_sector.bank_miss;
  assign sector_seq       = cfg_fe_sector.seq;
  assign sector_snap_en   = cfg_fe_sector.snap_en;
  assign banks            = cfg_banks;

  swr_cfg #(
      .TAD_EN(TAD_EN),
      .MON_EN(MON_EN)
  ) u_cfg (
      .clk              (clk),
      .rst_n            (rst_n),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (pwrite),
      .paddr            (paddr),
      .pwdata           (pwdata),
      .pstrb            (pstrb),
      .pprot            (pprot),
      .prdata           (prdata),
      .pready           (pready),
      .pslverr          (pslverr),
      .fmt_read_gate    (fmt_read_gate),
      .fmt_servo_gate   (fmt_servo_gate),
      .fmt_head         (fmt_head),
      .fmt_zone         (fmt_zone),
      .cfg_fe_sector    (cfg_fe_sector),
      .cfg_banks        (cfg_banks),
      .det_cfg_close    ('{valid: close_valid, bank: close_bank, seq: close_seq}),
      .ddnp_cfg_done    ('{valid: ddnp_done_valid, bank: ddnp_done_bank, seq: '0}),
      .lts_cfg_done     ('{valid: lts_done_valid, bank: lts_done_bank, seq: '0}),
      .fe_cfg_snap_hdr  (hdr[0]),
      .fe_cfg_snap      (fe_snap),
      .itr_cfg_snap_hdr (hdr[1]),
      .itr_cfg_snap     (itr_snap),
      .eq_cfg_snap_hdr  (hdr[2]),
      .eq_cfg_snap      (eq_snap),
      .ddnp_cfg_snap_hdr(hdr[3]),
      .ddnp_cfg_snap    (ddnp_snap),
      .lts_cfg_snap_hdr (hdr[4]),
      .lts_cfg_snap     (lts_snap),
      .lts_cfg_est      ('{valid: lts_est_valid, bank: lts_est_bank, est: lts_est}),
      .mon_cfg_live     (mon_live),
      .mon_cfg_result   (mon_result),
      .cfg_mon_freeze   (mon_freeze),
      .out_cfg_done     (done),
      .out_cfg_status   (done_status),
      .out_cfg_seq      (done_seq),
      .out_cfg_discard  (discard),
      .tad_cfg_report   ('0),
      .tad_cfg_event    (1'b0),
      .irq              (irq)
  );

  // REDUCED BUILD
  /* verilator lint_off PINCONNECTEMPTY */
  swr_cfg #(
      .TAD_EN(1'b0),
      .MON_EN(1'b0)
  ) u_cfg_reduced (
      .clk              (clk),
      .rst_n            (rst_n),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (pwrite),
      .paddr            (paddr),
      .pwdata           (pwdata),
      .pstrb            (pstrb),
      .pprot            (pprot),
      .prdata           (reduced_prdata),
      .pready           (reduced_pready),
      .pslverr          (reduced_pslverr),
      .fmt_read_gate    (fmt_read_gate),
      .fmt_servo_gate   (fmt_servo_gate),
      .fmt_head         (fmt_head),
      .fmt_zone         (fmt_zone),
      .cfg_fe_sector    (),
      .cfg_banks        (),
      .det_cfg_close    ('{valid: close_valid, bank: close_bank, seq: close_seq}),
      .ddnp_cfg_done    ('{valid: ddnp_done_valid, bank: ddnp_done_bank, seq: '0}),
      .lts_cfg_done     ('{valid: lts_done_valid, bank: lts_done_bank, seq: '0}),
      .fe_cfg_snap_hdr  (hdr[0]),
      .fe_cfg_snap      (fe_snap),
      .itr_cfg_snap_hdr (hdr[1]),
      .itr_cfg_snap     (itr_snap),
      .eq_cfg_snap_hdr  (hdr[2]),
      .eq_cfg_snap      (eq_snap),
      .ddnp_cfg_snap_hdr(hdr[3]),
      .ddnp_cfg_snap    (ddnp_snap),
      .lts_cfg_snap_hdr (hdr[4]),
      .lts_cfg_snap     (lts_snap),
      .lts_cfg_est      ('{valid: lts_est_valid, bank: lts_est_bank, est: lts_est}),
      .mon_cfg_live     (mon_live),
      .mon_cfg_result   (mon_result),
      .cfg_mon_freeze   (reduced_mon_freeze),
      .out_cfg_done     (done),
      .out_cfg_status   (done_status),
      .out_cfg_seq      (done_seq),
      .out_cfg_discard  (discard),
      .tad_cfg_report   ('0),
      .tad_cfg_event    (1'b0),
      .irq              ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
