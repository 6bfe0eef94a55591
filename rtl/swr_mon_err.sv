// Per-sector sums of the equalizer's squared errors, held in close order for the monitor.
module swr_mon_err
  import swr_pkg::*;
  import swr_mon_pkg::*;
#(
    parameter int unsigned DEPTH   = 16,
    parameter int unsigned DEPTH_W = 4
) (
    input  logic                             clk,
    input  logic                             rst_n,
    // Samples and y are not needed, only the errors and the markers.
    // verilator lint_off UNUSEDSIGNAL
    input  swr_fb_word_t                     eq_loop_fb,
    // verilator lint_on UNUSEDSIGNAL
    // lookup by the capture at the detector's close
    input  logic                             hist_err_take,
    input  logic         [    SWR_SEQ_W-1:0] hist_err_seq,
    output logic                             err_hist_found,
    output logic                             err_hist_lost,
    output logic         [SWR_MON_SSE_W-1:0] err_hist_sse,
    output logic         [SWR_MON_CNT_W-1:0] err_hist_errors,
    output logic signed  [        LOG_W-1:0] err_hist_log_ratio
);

  localparam int unsigned SQ_W = 2 * SWR_E_W - 1;  // e^2 of an s9, at most 2^16
  localparam int unsigned PART_W = SQ_W + 2;  // four squares
  localparam int unsigned LOW_W = PART_W + 1;  // one word's sum
  localparam int unsigned HIGH_W = SWR_MON_SSE_W - LOW_W;

  typedef struct packed {
    logic                 valid;
    logic                 sos;
    logic                 close;
    logic [SWR_SEQ_W-1:0] seq;
  } mark_t;

  typedef struct packed {
    logic [SWR_SEQ_W-1:0]     seq;
    logic [SWR_MON_SSE_W-1:0] sse;
    logic [SWR_MON_CNT_W-1:0] errors;
    logic signed [LOG_W-1:0]  log_ratio;
  } entry_t;

  // DATA LANES
  // verilator lint_off UNUSEDSIGNAL
  swr_ctl_t                 fb_ctl;
  // verilator lint_on UNUSEDSIGNAL
  logic                     fb_data;
  logic                     past_dend;
  logic                     past_dend_q;
  logic     [SWR_LANES-1:0] fb_lane_en;

  assign fb_ctl = eq_loop_fb.ctl;
  assign past_dend = !fb_ctl.sos && past_dend_q;
  assign fb_data = fb_ctl.valid && !fb_ctl.empty && !fb_ctl.servo && !fb_ctl.preamble && !past_dend;

  always_comb begin
    for (int lane = 0; lane < SWR_LANES; lane++) begin
      fb_lane_en[lane] = fb_data && !fb_ctl.erase[lane]
                       && (!fb_ctl.dend || (SWR_LANE_W'(lane) <= fb_ctl.lane));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_dend_q <= 1'b0;
    end else if (fb_ctl.valid) begin
      past_dend_q <= past_dend || fb_ctl.dend;
    end
  end

  // STAGE 1, INPUT REGISTER
  mark_t                              mark_e1;
  logic  [SWR_LANES-1:0]              lane_en_e1;
  logic  [SWR_LANES-1:0][SWR_E_W-1:0] err_e1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_e1 <= '0;
    end else begin
      mark_e1.valid <= fb_ctl.valid;
      if (fb_ctl.valid) begin
        mark_e1.sos   <= fb_ctl.sos;
        mark_e1.close <= fb_ctl.close;
        mark_e1.seq   <= fb_ctl.seq;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fb_ctl.valid) begin
      lane_en_e1 <= fb_lane_en;
      err_e1     <= eq_loop_fb.err;
    end
  end

  // STAGE 2, SQUARES
  mark_t                           mark_e2;
  logic  [SWR_LANES-1:0][SQ_W-1:0] square_e2;
  logic  [          3:0]           count_e2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_e2 <= '0;
    end else begin
      if (mark_e1.valid) mark_e2 <= mark_e1;
      else mark_e2.valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (mark_e1.valid) begin
      for (int lane = 0; lane < SWR_LANES; lane++) begin
        square_e2[lane] <= lane_en_e1[lane] ? SQ_W'($signed(err_e1[lane]) * $signed(err_e1[lane])) :
            '0;
      end
      count_e2 <= lanes_set(lane_en_e1);
    end
  end

  // STAGE 3, TWO PARTIAL SUMS
  mark_t                   mark_e3;
  logic  [1:0][PART_W-1:0] part_e3;
  logic  [3:0]             count_e3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_e3 <= '0;
    end else begin
      if (mark_e2.valid) mark_e3 <= mark_e2;
      else mark_e3.valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (mark_e2.valid) begin
      for (int half = 0; half < 2; half++) begin
        part_e3[half] <= PART_W'(square_e2[4*half]) + PART_W'(square_e2[4*half+1])
                       + PART_W'(square_e2[4*half+2]) + PART_W'(square_e2[4*half+3]);
      end
      count_e3 <= count_e2;
    end
  end

  // STAGE 4, WORD SUM
  mark_t            mark_e4;
  logic  [PART_W:0] word_e4;
  logic  [     3:0] count_e4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_e4 <= '0;
    end else begin
      if (mark_e3.valid) mark_e4 <= mark_e3;
      else mark_e4.valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (mark_e3.valid) begin
      word_e4  <= (PART_W + 1)'(part_e3[0]) + (PART_W + 1)'(part_e3[1]);
      count_e4 <= count_e3;
    end
  end

  // STAGE 5, SECTOR SUMS
  // The squares are summed in a low part whose carry reaches the high part one
  // word later, which keeps the add short enough for the clock. A sector holds at
  // most 40,960 data lanes of at most 2^16 each, so neither sum can wrap.
  logic [        LOW_W-1:0] sse_low_q;
  logic                     sse_carry_q;
  logic [       HIGH_W-1:0] sse_high_q;
  logic [          LOW_W:0] sse_low_next;
  logic [SWR_MON_CNT_W-1:0] errors_q;
  logic [SWR_MON_CNT_W-1:0] errors_next;
  logic                     close_e6;
  logic [    SWR_SEQ_W-1:0] seq_e6;
  logic [SWR_MON_CNT_W-1:0] errors_e6;

  assign sse_low_next = (LOW_W + 1)'(mark_e4.sos ? '0 : sse_low_q) + (LOW_W + 1)'(word_e4);
  assign errors_next  = (mark_e4.sos ? '0 : errors_q) + SWR_MON_CNT_W'(count_e4);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sse_low_q   <= '0;
      sse_carry_q <= 1'b0;
      sse_high_q  <= '0;
      errors_q    <= '0;
      close_e6    <= 1'b0;
    end else begin
      if (mark_e4.valid) begin
        sse_low_q   <= sse_low_next[LOW_W-1:0];
        sse_carry_q <= sse_low_next[LOW_W];
        sse_high_q  <= mark_e4.sos ? '0 : sse_high_q + HIGH_W'(sse_carry_q);
        errors_q    <= errors_next;
      end
      close_e6 <= mark_e4.valid && mark_e4.close && (errors_next != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (mark_e4.valid && mark_e4.close) begin
      seq_e6    <= mark_e4.seq;
      errors_e6 <= errors_next;
    end
  end

  // STAGE 6, LAST CARRY
  // The sums stay in place for this cycle, because the next sector's first word
  // reaches stage 5 one cycle after the close at the earliest.
  logic                     close_e7;
  logic [    SWR_SEQ_W-1:0] seq_e7;
  logic [SWR_MON_SSE_W-1:0] sse_e7;
  logic [SWR_MON_CNT_W-1:0] errors_e7;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_e7 <= 1'b0;
    end else begin
      close_e7 <= close_e6;
    end
  end

  always_ff @(posedge clk) begin
    if (close_e6) begin
      seq_e7    <= seq_e6;
      sse_e7    <= {sse_high_q + HIGH_W'(sse_carry_q), sse_low_q};
      errors_e7 <= errors_e6;
    end
  end

  // STAGE 7, LEADING ONES
  logic                           close_e8;
  logic       [    SWR_SEQ_W-1:0] seq_e8;
  logic       [SWR_MON_SSE_W-1:0] sse_e8;
  logic       [SWR_MON_CNT_W-1:0] errors_e8;
  log_point_t                     sse_point_e8;
  log_point_t                     errors_point_e8;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_e8 <= 1'b0;
    end else begin
      close_e8 <= close_e7;
    end
  end

  always_ff @(posedge clk) begin
    if (close_e7) begin
      seq_e8          <= seq_e7;
      sse_e8          <= sse_e7;
      errors_e8       <= errors_e7;
      sse_point_e8    <= log_point(sse_e7);
      errors_point_e8 <= log_point(SWR_MON_SSE_W'(errors_e7));
    end
  end

  // STAGE 8, LOG RATIO AND STORE
  entry_t                 store_q     [DEPTH];
  logic   [  DEPTH_W-1:0] write_ptr_q;
  logic   [  DEPTH_W-1:0] read_ptr_q;
  logic   [    DEPTH_W:0] count_q;
  logic                   full;
  logic                   push;
  logic                   pop;
  logic                   drop;
  logic                   lost_q;
  logic   [SWR_SEQ_W-1:0] lost_seq_q;
  entry_t                 head;

  // SUMS OF CAPTURED SECTORS
  logic                   taken_q;
  logic   [SWR_SEQ_W-1:0] taken_seq_q;
  logic   [SWR_SEQ_W-1:0] taken_seq;
  logic   [SWR_SEQ_W-1:0] taken_lead;
  logic                   stale;

  // With a data length of 0 the detector opens no window, so the sector's capture can
  // come before its sums reach the store. Sums whose sector is already captured are
  // discarded, because an entry behind every later capture would block the head.
  assign taken_seq = hist_err_take ? hist_err_seq : taken_seq_q;
  assign taken_lead = taken_seq - seq_e8;
  assign stale = (hist_err_take || taken_q) && !taken_lead[SWR_SEQ_W-1];

  assign full = count_q == (DEPTH_W + 1)'(DEPTH);
  assign push = close_e8 && !stale && !full;
  assign drop = close_e8 && !stale && full;
  assign head = store_q[read_ptr_q];
  assign err_hist_found = (count_q != '0) && (head.seq == hist_err_seq);
  assign pop = hist_err_take && err_hist_found;

  always_ff @(posedge clk) begin
    if (push) begin
      store_q[write_ptr_q] <= '{
          seq: seq_e8,
          sse: sse_e8,
          errors: errors_e8,
          log_ratio: log_value(errors_point_e8) - log_value(sse_point_e8)
      };
    end
  end

  // A dropped sector and every sector before it that finds no sums report them
  // lost, because a sector with no data lanes holds no entry either.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
      lost_q      <= 1'b0;
      lost_seq_q  <= '0;
      taken_q     <= 1'b0;
      taken_seq_q <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      count_q <= count_q + (DEPTH_W + 1)'(push) - (DEPTH_W + 1)'(pop);
      if (drop) begin
        lost_q     <= 1'b1;
        lost_seq_q <= seq_e8;
      end else if (hist_err_take && (hist_err_seq == lost_seq_q)) begin
        lost_q <= 1'b0;
      end
      if (hist_err_take) begin
        taken_q     <= 1'b1;
        taken_seq_q <= hist_err_seq;
      end
    end
  end

  assign err_hist_lost      = !err_hist_found && lost_q;
  assign err_hist_sse       = err_hist_found ? head.sse : '0;
  assign err_hist_errors    = err_hist_found ? head.errors : '0;
  assign err_hist_log_ratio = err_hist_found ? head.log_ratio : '0;

endmodule
