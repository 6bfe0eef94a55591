// Flat-port wrapper around the output unit for the cocotb testbench.
module tb_out
  import swr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Decision word
    input logic                 word_valid,
    input logic                 word_empty,
    input logic                 word_sos,
    input logic                 word_close,
    input logic [SWR_SEQ_W-1:0] word_seq,
    input logic [          7:0] word_status,
    input logic [          7:0] word_hard,
    input logic [         47:0] word_llr,

    // AXI4-Stream
    output logic        m_axis_tvalid,
    input  logic        m_axis_tready,
    output logic [63:0] m_axis_tdata,
    output logic        m_axis_tlast,
    output logic [16:0] m_axis_tuser,

    // Sector done
    output logic                 sector_done,
    output logic [          7:0] sector_status,
    output logic [SWR_SEQ_W-1:0] sector_seq,
    output logic                 discard
);

  swr_dec_word_t word;

  always_comb begin
    word            = '0;
    word.ctl.valid  = word_valid;
    word.ctl.empty  = word_empty;
    word.ctl.sos    = word_sos;
    word.ctl.close  = word_close;
    word.ctl.seq    = word_seq;
    word.ctl.status = word_status;
    word.hard       = word_hard;
    word.llr        = word_llr;
  end

  swr_out u_out (
      .clk                  (clk),
      .rst_n                (rst_n),
      .det_dec_word         (word),
      .m_axis_tvalid        (m_axis_tvalid),
      .m_axis_tready        (m_axis_tready),
      .m_axis_tdata         (m_axis_tdata),
      .m_axis_tlast         (m_axis_tlast),
      .m_axis_tuser         (m_axis_tuser),
      .out_fmt_sector_done  (sector_done),
      .out_fmt_sector_status(sector_status),
      .out_fmt_sector_seq   (sector_seq),
      .out_cfg_discard      (discard)
  );

endmodule
