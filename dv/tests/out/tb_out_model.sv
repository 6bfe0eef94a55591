// Flat-port wrapper of the output unit for the model comparison.
module tb_out_model
  import swr_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic [$bits(swr_dec_word_t)-1:0] det_dec_word,
    output logic                             m_axis_tvalid,
    input  logic                             m_axis_tready,
    output logic [                     63:0] m_axis_tdata,
    output logic                             m_axis_tlast,
    output logic [                     16:0] m_axis_tuser,
    output logic                             sector_done,
    output logic [                      7:0] sector_status,
    output logic [            SWR_SEQ_W-1:0] sector_seq,
    output logic                             discard
);

  swr_status_t status;

  assign sector_status = status;

  swr_out u_out (
      .clk                  (clk),
      .rst_n                (rst_n),
      .det_dec_word         (det_dec_word),
      .m_axis_tvalid        (m_axis_tvalid),
      .m_axis_tready        (m_axis_tready),
      .m_axis_tdata         (m_axis_tdata),
      .m_axis_tlast         (m_axis_tlast),
      .m_axis_tuser         (m_axis_tuser),
      .out_fmt_sector_done  (sector_done),
      .out_fmt_sector_status(status),
      .out_fmt_sector_seq   (sector_seq),
      .out_cfg_discard      (discard)
  );

endmodule
