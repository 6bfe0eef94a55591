// Read channel top level: ADC words in, LLR beats out on AXI4-Stream.
module swr_top
  import swr_pkg::*;
#(
    parameter bit SWR_TAD_EN = 1'b1,
    parameter bit SWR_MON_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // ADC
    input logic                                 adc_valid,
    input logic [SWR_LANES-1:0][SWR_ADC_W-1:0] adc_data,

    // Formatter sideband
    input  logic                  fmt_read_gate,
    input  logic                  fmt_servo_gate,
    input  logic [SWR_HEAD_W-1:0] fmt_head,
    input  logic [SWR_ZONE_W-1:0] fmt_zone,
    output logic                  fmt_sync_found,
    output logic                  fmt_sector_done,
    output logic [           7:0] fmt_sector_status,
    output logic [ SWR_SEQ_W-1:0] fmt_sector_seq,

    // LLR stream
    output logic        m_axis_tvalid,
    input  logic        m_axis_tready,
    output logic [63:0] m_axis_tdata,
    output logic        m_axis_tlast,
    output logic [16:0] m_axis_tuser,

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

    output logic irq
);

  // RESET
  logic rst_sync_n;

  swr_reset_sync u_reset_sync (
      .clk        (clk),
      .rst_async_n(rst_n),
      .rst_sync_n (rst_sync_n)
  );

  // INPUT PORT REGISTERS
  logic                           top_fe_adc_valid;
  swr_adc_t       [SWR_LANES-1:0] top_fe_adc_data;
  logic                           top_fe_read_gate;
  logic                           top_fe_servo_gate;

  swr_adc_reg u_adc_reg (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .adc_valid        (adc_valid),
      .adc_data         (adc_data),
      .fmt_read_gate    (fmt_read_gate),
      .fmt_servo_gate   (fmt_servo_gate),
      .top_fe_adc_valid (top_fe_adc_valid),
      .top_fe_adc_data  (top_fe_adc_data),
      .top_fe_read_gate (top_fe_read_gate),
      .top_fe_servo_gate(top_fe_servo_gate)
  );

  // UNIT NETS
  swr_banks_t                       cfg_banks;
  swr_sector_t                      cfg_fe_sector;
  swr_x_word_t                      fe_itr_word;
  swr_z_word_t                      itr_eq_word;
  swr_sync_pos_t                    itr_det_sync;
  swr_y_word_t                      eq_det_word;
  swr_fb_word_t                     eq_loop_fb;
  swr_tgt_upd_t                     eq_ddnp_tgt;
  swr_bm_req_t    [SWR_ENGINES-1:0] det_ddnp_bm_req;
  swr_bm_set_t    [SWR_ENGINES-1:0] ddnp_det_bm;
  swr_dec_word_t                    det_dec_word;
  swr_close_t                       det_cfg_close;
  swr_close_t                       ddnp_cfg_done;
  swr_close_t                       lts_cfg_done;
  swr_lts_upd_t                     lts_ddnp_est;
  swr_lts_upd_t                     lts_cfg_est;
  logic           [  SWR_LANES-1:0] tad_fe_erase;
  swr_tad_report_t                  tad_cfg_report;
  logic                             tad_cfg_event;

  swr_snap_hdr_t                    fe_cfg_snap_hdr;
  swr_fe_snap_t                     fe_cfg_snap;
  swr_snap_hdr_t                    itr_cfg_snap_hdr;
  swr_itr_snap_t                    itr_cfg_snap;
  swr_snap_hdr_t                    eq_cfg_snap_hdr;
  swr_eq_snap_t                     eq_cfg_snap;
  swr_snap_hdr_t                    ddnp_cfg_snap_hdr;
  swr_ddnp_snap_t                   ddnp_cfg_snap;
  swr_snap_hdr_t                    lts_cfg_snap_hdr;
  swr_lts_snap_t                    lts_cfg_snap;

  logic                             out_fmt_sector_done;
  swr_status_t                      out_fmt_sector_status;
  logic           [  SWR_SEQ_W-1:0] out_fmt_sector_seq;
  logic                             out_cfg_discard;

  // SIGNAL-QUALITY MONITOR
  swr_det_rel_t    det_mon_rel;
  logic            cfg_mon_freeze;
  swr_mon_head_t   mon_cfg_live;
  swr_mon_result_t mon_cfg_result;

  if (SWR_MON_EN) begin : g_mon
    swr_mon u_mon (
        .clk           (clk),
        .rst_n         (rst_sync_n),
        .cfg_banks     (cfg_banks),
        .eq_loop_fb    (eq_loop_fb),
        .det_dec_word  (det_dec_word),
        .det_mon_rel   (det_mon_rel),
        .cfg_mon_freeze(cfg_mon_freeze),
        .mon_cfg_live  (mon_cfg_live),
        .mon_cfg_result(mon_cfg_result)
    );
  end else begin : g_no_mon
    logic unused_mon_inputs;

    assign unused_mon_inputs = ^{det_mon_rel, cfg_mon_freeze};
    assign mon_cfg_live      = '0;
    assign mon_cfg_result    = '0;
  end

  // DEFECT DETECTOR
  if (SWR_TAD_EN) begin : g_tad
    swr_tad u_tad (
        .clk               (clk),
        .rst_n             (rst_sync_n),
        .top_tad_adc_valid (top_fe_adc_valid),
        .top_tad_adc_data  (top_fe_adc_data),
        .top_tad_read_gate (top_fe_read_gate),
        .top_tad_servo_gate(top_fe_servo_gate),
        .cfg_tad_sector    (cfg_fe_sector),
        .cfg_banks         (cfg_banks),
        .out_tad_done      (out_fmt_sector_done),
        .out_tad_seq       (out_fmt_sector_seq),
        .tad_fe_erase      (tad_fe_erase),
        .tad_cfg_report    (tad_cfg_report),
        .tad_cfg_event     (tad_cfg_event)
    );
  end else begin : g_no_tad
    assign tad_fe_erase   = '0;
    assign tad_cfg_report = '0;
    assign tad_cfg_event  = 1'b0;
  end

  // REGISTERS AND COMMIT
  swr_cfg #(
      .TAD_EN(SWR_TAD_EN),
      .MON_EN(SWR_MON_EN)
  ) u_cfg (
      .clk              (clk),
      .rst_n            (rst_sync_n),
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
      .det_cfg_close    (det_cfg_close),
      .ddnp_cfg_done    (ddnp_cfg_done),
      .lts_cfg_done     (lts_cfg_done),
      .fe_cfg_snap_hdr  (fe_cfg_snap_hdr),
      .fe_cfg_snap      (fe_cfg_snap),
      .itr_cfg_snap_hdr (itr_cfg_snap_hdr),
      .itr_cfg_snap     (itr_cfg_snap),
      .eq_cfg_snap_hdr  (eq_cfg_snap_hdr),
      .eq_cfg_snap      (eq_cfg_snap),
      .ddnp_cfg_snap_hdr(ddnp_cfg_snap_hdr),
      .ddnp_cfg_snap    (ddnp_cfg_snap),
      .lts_cfg_snap_hdr (lts_cfg_snap_hdr),
      .lts_cfg_snap     (lts_cfg_snap),
      .lts_cfg_est      (lts_cfg_est),
      .mon_cfg_live     (mon_cfg_live),
      .mon_cfg_result   (mon_cfg_result),
      .cfg_mon_freeze   (cfg_mon_freeze),
      .out_cfg_done     (out_fmt_sector_done),
      .out_cfg_status   (out_fmt_sector_status),
      .out_cfg_seq      (out_fmt_sector_seq),
      .out_cfg_discard  (out_cfg_discard),
      .tad_cfg_report   (tad_cfg_report),
      .tad_cfg_event    (tad_cfg_event),
      .irq              (irq)
  );

  // FRONT END
  swr_fe u_fe (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .top_fe_adc_valid (top_fe_adc_valid),
      .top_fe_adc_data  (top_fe_adc_data),
      .top_fe_read_gate (top_fe_read_gate),
      .top_fe_servo_gate(top_fe_servo_gate),
      .cfg_fe_sector    (cfg_fe_sector),
      .cfg_banks        (cfg_banks),
      .tad_fe_erase     (tad_fe_erase),
      .eq_loop_fb       (eq_loop_fb),
      .fe_itr_word      (fe_itr_word),
      .fe_cfg_snap_hdr  (fe_cfg_snap_hdr),
      .fe_cfg_snap      (fe_cfg_snap)
  );

  // TIMING RECOVERY
  swr_itr u_itr (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .fe_itr_word       (fe_itr_word),
      .eq_loop_fb        (eq_loop_fb),
      .cfg_banks         (cfg_banks),
      .itr_eq_word       (itr_eq_word),
      .itr_det_sync      (itr_det_sync),
      .itr_fmt_sync_found(fmt_sync_found),
      .itr_cfg_snap_hdr  (itr_cfg_snap_hdr),
      .itr_cfg_snap      (itr_cfg_snap)
  );

  // EQUALIZER
  swr_eq u_eq (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .itr_eq_word    (itr_eq_word),
      .cfg_banks      (cfg_banks),
      .lts_eq_est     (lts_ddnp_est),
      .eq_det_word    (eq_det_word),
      .eq_loop_fb     (eq_loop_fb),
      .eq_ddnp_tgt    (eq_ddnp_tgt),
      .eq_cfg_snap_hdr(eq_cfg_snap_hdr),
      .eq_cfg_snap    (eq_cfg_snap)
  );

  // DETECTOR
  swr_det u_det (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .cfg_banks      (cfg_banks),
      .eq_det_word    (eq_det_word),
      .itr_det_sync   (itr_det_sync),
      .det_ddnp_bm_req(det_ddnp_bm_req),
      .ddnp_det_bm    (ddnp_det_bm),
      .det_dec_word   (det_dec_word),
      .det_mon_rel    (det_mon_rel),
      .det_cfg_close  (det_cfg_close)
  );

  swr_ddnp u_ddnp (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .cfg_banks        (cfg_banks),
      .eq_det_ctl       (eq_det_word.ctl),
      .det_ddnp_bm_req  (det_ddnp_bm_req),
      .ddnp_det_bm      (ddnp_det_bm),
      .det_dec_word     (det_dec_word),
      .eq_ddnp_tgt      (eq_ddnp_tgt),
      .lts_ddnp_est     (lts_ddnp_est),
      .ddnp_cfg_snap_hdr(ddnp_cfg_snap_hdr),
      .ddnp_cfg_snap    (ddnp_cfg_snap),
      .ddnp_cfg_done    (ddnp_cfg_done)
  );

  // TRANSITION SHIFT LOOP
  swr_lts u_lts (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .cfg_banks       (cfg_banks),
      .eq_det_ctl      (eq_det_word.ctl),
      .eq_lts_tgt      (eq_ddnp_tgt),
      .det_dec_word    (det_dec_word),
      .lts_ddnp_est    (lts_ddnp_est),
      .lts_cfg_est     (lts_cfg_est),
      .lts_cfg_snap_hdr(lts_cfg_snap_hdr),
      .lts_cfg_snap    (lts_cfg_snap),
      .lts_cfg_done    (lts_cfg_done)
  );

  // OUTPUT
  swr_out u_out (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .det_dec_word         (det_dec_word),
      .m_axis_tvalid        (m_axis_tvalid),
      .m_axis_tready        (m_axis_tready),
      .m_axis_tdata         (m_axis_tdata),
      .m_axis_tlast         (m_axis_tlast),
      .m_axis_tuser         (m_axis_tuser),
      .out_fmt_sector_done  (out_fmt_sector_done),
      .out_fmt_sector_status(out_fmt_sector_status),
      .out_fmt_sector_seq   (out_fmt_sector_seq),
      .out_cfg_discard      (out_cfg_discard)
  );

  assign fmt_sector_done   = out_fmt_sector_done;
  assign fmt_sector_status = out_fmt_sector_status;
  assign fmt_sector_seq    = out_fmt_sector_seq;

endmodule
