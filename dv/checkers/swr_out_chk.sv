// AXI handshake, buffer and record properties of the output unit.
module swr_out_chk #(
    parameter int unsigned CAP_BEATS = 10240,
    parameter int unsigned RECORDS = 16,
    parameter int unsigned ROWS = 2576
) (
    input logic        clk,
    input logic        rst_n,
    input logic        m_axis_tvalid,
    input logic        m_axis_tready,
    input logic [63:0] m_axis_tdata,
    input logic        m_axis_tlast,
    input logic [16:0] m_axis_tuser,
    input logic        word_close,
    input logic        sector_done,
    input logic [31:0] held,
    input logic [31:0] rec_used,
    input logic [31:0] fifo_count,
    input logic [31:0] push_count,
    input logic        fifo_pop,
    input logic [31:0] queue_count,
    input logic        row_done,
    input logic [31:0] rows,
    input logic        ram_read,
    input logic        ram_write
);

  localparam int unsigned FIFO_DEPTH = 8;
  localparam int unsigned QUEUE_DEPTH = 4;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // AXI4-STREAM
  hold_while_stalled :
  assert property (m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  ) && $stable(
      m_axis_tuser
  ));

  status_only_on_last :
  assert property (m_axis_tvalid && !m_axis_tlast |-> m_axis_tuser[8:1] == '0);

  reserved_zero :
  assert property (m_axis_tvalid |-> m_axis_tdata[63:56] == '0);

  // SECTOR DONE
  done_per_close :
  assert property (word_close |=> sector_done);

  done_only_after_close :
  assert property (sector_done |-> $past(word_close));

  // LIMITS
  held_in_range :
  assert property (held <= CAP_BEATS);

  records_in_range :
  assert property (rec_used <= RECORDS);

  // BYPASS FIFO
  fifo_no_overflow :
  assert property (fifo_count + push_count <= FIFO_DEPTH + 32'(fifo_pop));

  fifo_no_underflow :
  assert property (fifo_pop |-> fifo_count != 0);

  // ROW QUEUE AND RAM
  queue_no_overflow :
  assert property (row_done |-> queue_count < QUEUE_DEPTH || ram_write);

  rows_in_range :
  assert property (rows <= ROWS);

  one_access :
  assert property (!(ram_read && ram_write));

  // COVER
  cover_stall_full :
  cover property (held == CAP_BEATS);
  cover_records_full :
  cover property (rec_used == RECORDS);
  cover_status_only :
  cover property (m_axis_tvalid && m_axis_tready && m_axis_tlast && m_axis_tuser[0]);

endmodule

bind swr_out swr_out_chk #(
    .CAP_BEATS(CAP_BEATS),
    .RECORDS  (RECORDS),
    .ROWS     (ROWS)
) u_swr_out_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tlast (m_axis_tlast),
    .m_axis_tuser (m_axis_tuser),
    .word_close   (word_close),
    .sector_done  (out_fmt_sector_done),
    .held         (32'(held_q)),
    .rec_used     (32'(rec_used_q)),
    .fifo_count   (32'(u_buf.fifo_count_q)),
    .push_count   (32'(u_buf.push_count)),
    .fifo_pop     (head_pop),
    .queue_count  (32'(u_buf.queue_count_q)),
    .row_done     (u_buf.row_done),
    .rows         (32'(u_buf.rows_q)),
    .ram_read     (u_buf.ram_read),
    .ram_write    (u_buf.ram_write)
);
