// LLR output: beat packing, two-sector buffer, sector records and AXI4-Stream master.
module swr_out
  import swr_pkg::*;
#(
    parameter int unsigned CAP_BEATS = 10240,
    parameter int unsigned RECORDS   = 16,
    parameter int unsigned ROWS      = 2576
) (
    input logic clk,
    input logic rst_n,

    // Decisions from the detector merge, equalized samples not used
    /* verilator lint_off UNUSEDSIGNAL */
    input swr_dec_word_t det_dec_word,
    /* verilator lint_on UNUSEDSIGNAL */

    // AXI4-Stream master
    output logic        m_axis_tvalid,
    input  logic        m_axis_tready,
    output logic [63:0] m_axis_tdata,
    output logic        m_axis_tlast,
    output logic [16:0] m_axis_tuser,

    // Sector done to the formatter and the register block
    output logic                        out_fmt_sector_done,
    output swr_status_t                 out_fmt_sector_status,
    output logic        [SWR_SEQ_W-1:0] out_fmt_sector_seq,
    output logic                        out_cfg_discard
);

  localparam int unsigned BEAT_W = SWR_LANES + SWR_LANES * SWR_LLR_W;
  localparam int unsigned HELD_W = $clog2(CAP_BEATS + 1);
  localparam int unsigned COUNT_W = SWR_DATA_WORDS_W + 1;
  localparam int unsigned REC_A_W = $clog2(RECORDS);

  if (RECORDS != 2 ** REC_A_W) begin : g_records_check
    $error("RECORDS must be a power of two");
  end

  typedef struct packed {
    logic [COUNT_W-1:0]   count;   // beats stored so far
    logic                 closed;
    swr_status_t          status;  // final, valid once closed
    logic [SWR_SEQ_W-1:0] seq;
  } record_t;

  // INPUT CLASSIFICATION
  /* verilator lint_off UNUSEDSIGNAL */
  swr_ctl_t               ctl;  // markers other than close are not needed here
  /* verilator lint_on UNUSEDSIGNAL */
  logic                   word_data;
  logic                   word_close;
  logic                   word_first;

  logic                   open_q;  // the current sector has a record
  logic                   lost_q;  // the current sector has none
  logic                   truncated_q;  // a beat of the current sector was discarded
  logic                   erased_q;  // a beat of the current sector had an erased bit
  logic     [REC_A_W-1:0] rec_tail_q;
  logic     [REC_A_W-1:0] rec_head_q;
  logic     [  REC_A_W:0] rec_used_q;  // reserved and not yet sent with tlast
  logic     [  REC_A_W:0] rec_avail_q;  // reserved and not yet read out
  logic     [ HELD_W-1:0] held_q;

  assign ctl        = det_dec_word.ctl;
  assign word_data  = ctl.valid && !ctl.empty;
  assign word_close = ctl.valid && ctl.close;
  assign word_first = (word_data || word_close) && !open_q && !lost_q;

  // RECORD RESERVATION AND STORE DECISION
  // A record or beat whose tlast or transfer completes in this cycle still
  // counts as taken, which keeps both decisions on registered counts.
  logic        reserve;
  logic        has_record;
  logic        full;
  logic        store;
  logic        discard;
  logic        overflow;
  swr_status_t final_status;

  assign reserve    = word_first && (rec_used_q < (REC_A_W + 1)'(RECORDS));
  assign has_record = word_first ? reserve : open_q;
  assign full       = held_q >= HELD_W'(CAP_BEATS);
  assign store      = word_data && has_record && !full && (word_first || !truncated_q);
  assign discard    = word_data && !store;
  assign overflow   = discard || (truncated_q && !word_first);

  always_comb begin
    final_status             = ctl.status;
    final_status.overflow    = ctl.status.overflow || overflow || !has_record;
    final_status.record_lost = ctl.status.record_lost || !has_record;
    final_status.erasures    = ctl.status.erasures || erased_q || (word_data && (ctl.erase != '0));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      erased_q <= 1'b0;
    end else if (word_close) begin
      erased_q <= 1'b0;
    end else if (word_data && (ctl.erase != '0)) begin
      erased_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q      <= 1'b0;
      lost_q      <= 1'b0;
      truncated_q <= 1'b0;
    end else if (word_close) begin
      open_q      <= 1'b0;
      lost_q      <= 1'b0;
      truncated_q <= 1'b0;
    end else if (word_data) begin
      open_q      <= has_record;
      lost_q      <= !has_record;
      truncated_q <= overflow;
    end
  end

  // RECORD FIFO
  record_t [RECORDS-1:0] rec_q;
  logic    [REC_A_W-1:0] rec_index;
  logic                  rec_pop;
  logic                  rec_sent;

  assign rec_sent  = m_axis_tvalid && m_axis_tready && m_axis_tlast;

  assign rec_index = rec_tail_q - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_q       <= '0;
      rec_tail_q  <= '0;
      rec_head_q  <= '0;
      rec_used_q  <= '0;
      rec_avail_q <= '0;
    end else begin
      if (reserve) begin
        rec_q[rec_tail_q] <= '{
            count: COUNT_W'(store),
            closed: word_close,
            status: word_close ? final_status : '0,
            seq: ctl.seq
        };
        rec_tail_q <= rec_tail_q + 1'b1;
      end else if (has_record) begin
        if (store) begin
          rec_q[rec_index].count <= rec_q[rec_index].count + 1'b1;
        end
        if (word_close) begin
          rec_q[rec_index].closed <= 1'b1;
          rec_q[rec_index].status <= final_status;
        end
      end
      if (rec_pop) begin
        rec_head_q <= rec_head_q + 1'b1;
      end
      rec_used_q  <= rec_used_q + (REC_A_W + 1)'(reserve) - (REC_A_W + 1)'(rec_sent);
      rec_avail_q <= rec_avail_q + (REC_A_W + 1)'(reserve) - (REC_A_W + 1)'(rec_pop);
    end
  end

  // SECTOR DONE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_fmt_sector_done   <= 1'b0;
      out_fmt_sector_status <= '0;
      out_fmt_sector_seq    <= '0;
      out_cfg_discard       <= 1'b0;
    end else begin
      out_fmt_sector_done <= word_close;
      out_cfg_discard     <= discard;
      if (word_close) begin
        out_fmt_sector_status <= final_status;
        out_fmt_sector_seq    <= ctl.seq;
      end
    end
  end

  // BEAT REGISTER
  logic              beat_valid_q;
  logic              beat_flush_q;
  logic [BEAT_W-1:0] beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
      beat_flush_q <= 1'b0;
      beat_q       <= '0;
    end else begin
      beat_valid_q <= store;
      beat_flush_q <= word_close;
      if (store) begin
        beat_q <= {det_dec_word.hard, det_dec_word.llr};
      end
    end
  end

  // DATA BUFFER
  logic              head_valid;
  logic [BEAT_W-1:0] head_beat;
  logic              head_pop;

  swr_out_buf #(
      .BEAT_W(BEAT_W),
      .ROWS  (ROWS)
  ) u_buf (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_buf_valid (beat_valid_q),
      .in_buf_beat  (beat_q),
      .in_buf_flush (beat_flush_q),
      .buf_out_valid(head_valid),
      .buf_out_beat (head_beat),
      .out_buf_pop  (head_pop)
  );

  // READER
  // A beat waits until a later beat of its sector is stored or the sector has
  // closed, because the last stored beat has to carry tlast.
  record_t               head_rec;
  logic    [COUNT_W-1:0] sent_q;
  logic                  rec_ready;
  logic                  send_status;
  logic                  send_data;
  logic                  data_last;
  logic                  load;

  assign head_rec = rec_q[rec_head_q];
  assign rec_ready = rec_avail_q != '0;
  assign send_status = rec_ready && head_rec.closed && (head_rec.count == '0);
  assign data_last = head_rec.closed && ((sent_q + 1'b1) == head_rec.count);
  assign send_data   = rec_ready && !send_status && head_valid
                       && (((sent_q + 1'b1) < head_rec.count) || head_rec.closed);
  assign load = !m_axis_tvalid || m_axis_tready;
  assign head_pop = load && send_data;
  assign rec_pop = load && (send_status || (send_data && data_last));

  logic tdata_beat_q;  // the beat on the port is a stored beat

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axis_tvalid <= 1'b0;
      m_axis_tdata  <= '0;
      m_axis_tlast  <= 1'b0;
      m_axis_tuser  <= '0;
      tdata_beat_q  <= 1'b0;
      sent_q        <= '0;
    end else if (load) begin
      m_axis_tvalid <= send_status || send_data;
      tdata_beat_q  <= send_data;
      if (send_status) begin
        m_axis_tdata <= '0;
        m_axis_tlast <= 1'b1;
        m_axis_tuser <= {head_rec.seq, head_rec.status, 1'b1};
      end else if (send_data) begin
        m_axis_tdata <= {8'd0, head_beat};
        m_axis_tlast <= data_last;
        m_axis_tuser <= {head_rec.seq, data_last ? head_rec.status : '0, sent_q == '0};
        sent_q       <= data_last ? '0 : sent_q + 1'b1;
      end
    end
  end

  // HELD BEATS
  logic sent_beat;

  assign sent_beat = m_axis_tvalid && m_axis_tready && tdata_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + HELD_W'(store) - HELD_W'(sent_beat);
    end
  end

endmodule
