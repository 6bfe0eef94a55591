// Top-level testbench wrapper: swr_top with its sample word as one flat vector.
module tb_top
  import swr_pkg::*;
#(
    parameter bit SWR_TAD_EN = 1'b1,
    parameter bit SWR_MON_EN = 1'b1
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        adc_valid,
    input  logic [47:0] adc_data,
    input  logic        fmt_read_gate,
    input  logic        fmt_servo_gate,
    input  logic [ 3:0] fmt_head,
    input  logic [ 5:0] fmt_zone,
    output logic        fmt_sync_found,
    output logic        fmt_sector_done,
    output logic [ 7:0] fmt_sector_status,
    output logic [ 7:0] fmt_sector_seq,
    output logic        m_axis_tvalid,
    input  logic        m_axis_tready,
    output logic [63:0] m_axis_tdata,
    output logic        m_axis_tlast,
    output logic [16:0] m_axis_tuser,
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
    output logic        irq
);

  swr_top #(
      .SWR_TAD_EN(SWR_TAD_EN),
      .SWR_MON_EN(SWR_MON_EN)
  ) u_top (
      .clk              (clk),
      .rst_n            (rst_n),
      .adc_valid        (adc_valid),
      .adc_data         (adc_data),
      .fmt_read_gate    (fmt_read_gate),
      .fmt_servo_gate   (fmt_servo_gate),
      .fmt_head         (fmt_head),
      .fmt_zone         (fmt_zone),
      .fmt_sync_found   (fmt_sync_found),
      .fmt_sector_done  (fmt_sector_done),
      .fmt_sector_status(fmt_sector_status),
      .fmt_sector_seq   (fmt_sector_seq),
      .m_axis_tvalid    (m_axis_tvalid),
      .m_axis_tready    (m_axis_tready),
      .m_axis_tdata     (m_axis_tdata),
      .m_axis_tlast     (m_axis_tlast),
      .m_axis_tuser     (m_axis_tuser),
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
      .irq              (irq)
  );

endmodule
