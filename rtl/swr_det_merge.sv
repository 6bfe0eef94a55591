// In-order merge of the windows' decisions with their samples, and the sectors' close words.
module swr_det_merge
  import swr_pkg::*;
  import swr_det_pkg::*;
#(
    parameter int unsigned DEPTH   = 32,
    parameter int unsigned DEPTH_W = 5
) (
    input logic clk,
    input logic rst_n,
    // launched windows and closes, in index order
    input logic sched_merge_valid,
    input det_item_t sched_merge_item,
    output logic merge_full,
    // reorder buffers, slot s is engine s mod 6, half s div 6
    input logic [DET_SLOTS-1:0] back_merge_ready,
    input logic [DET_SLOTS-1:0][DET_NBITS_W-1:0] back_merge_nbits,
    output logic [DET_SLOTS-1:0] merge_back_release,
    output logic merge_back_rd_half,
    output logic [3:0] merge_back_rd_word,
    input logic [SWR_ENGINES-1:0][SWR_LANES-1:0][DET_REORDER_W-1:0] back_merge_rd_data,
    // sample delay
    output logic merge_delay_rd_en,
    output logic merge_delay_rd_second,
    output logic [DET_DELAY_ADDR_W-1:0] merge_delay_rd_addr,
    input logic [DET_DELAY_W-1:0] delay_merge_first,
    input logic [DET_DELAY_W-1:0] delay_merge_second,
    // outputs
    output swr_dec_word_t det_dec_word,
    output swr_det_rel_t det_mon_rel,
    output swr_close_t det_cfg_close
);

  // QUEUE
  det_item_t queue_q[DEPTH];
  logic [DEPTH_W-1:0] write_ptr_q;
  logic [DEPTH_W-1:0] read_ptr_q;
  logic [DEPTH_W:0] count_q;
  logic push;
  logic pop;

  assign merge_full = count_q == (DEPTH_W + 1)'(DEPTH);
  assign push = sched_merge_valid && !merge_full;

  // The count's steps are formed from the register, and push and pop only select.
  logic [DEPTH_W:0] count_next;

  always_comb begin
    count_next = count_q;
    if (push && !pop) begin
      count_next = count_q + 1'b1;
    end else if (pop && !push) begin
      count_next = count_q - 1'b1;
    end
  end

  // The entry at the write pointer is free, or is the head that the head
  // register holds, so it is written in every cycle and a push only moves the
  // pointer. This keeps the scheduler's launch decision off some 3,500 queue
  // enables.
  always_ff @(posedge clk) begin
    queue_q[write_ptr_q] <= sched_merge_item;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      count_q <= count_next;
    end
  end

  // WORD SELECTION
  // The per-slot and per-engine inputs are padded to every number their index can take, so a
  // read never passes their end.
  localparam int unsigned SLOT_NUMBERS = 1 << DET_SLOT_W;
  localparam int unsigned ENGINE_NUMBERS = 1 << DET_ENGINE_W;

  logic [SLOT_NUMBERS-1:0] ready_padded;
  logic [SLOT_NUMBERS-1:0][DET_NBITS_W-1:0] nbits_padded;
  logic [ENGINE_NUMBERS-1:0][SWR_LANES-1:0][DET_REORDER_W-1:0] rd_data_padded;

  assign ready_padded   = SLOT_NUMBERS'(back_merge_ready);
  assign nbits_padded   = (SLOT_NUMBERS * DET_NBITS_W)'(back_merge_nbits);
  assign rd_data_padded = (ENGINE_NUMBERS * SWR_LANES * DET_REORDER_W)'(back_merge_rd_data);

  // HEAD REGISTER
  // The head entry is held in a register, so the word selection starts from
  // it and not from the queue's read select. A pop loads the entry behind the
  // head, which is never the one written in the same cycle, and a queue that
  // runs empty loads the item at its input whether it is pushed or not. An
  // empty queue's head is never read.
  det_item_t head_q;
  logic head_valid;
  logic empty_next;

  assign head_valid = count_q != '0;
  assign empty_next = !head_valid || ((count_q == (DEPTH_W + 1)'(1)) && pop);

  always_ff @(posedge clk) begin
    if (empty_next) begin
      head_q <= sched_merge_item;
    end else if (pop) begin
      head_q <= queue_q[read_ptr_q+1'b1];
    end
  end

  logic window_done_q;
  logic [DET_WORDS_W-1:0] word_q;
  logic [DET_WORDS_W-1:0] word_compare_q;  // copy of word_q for the slot compares
  logic [DET_DELAY_ADDR_W-1:0] ptr_q;
  logic sector_open_q;

  logic window_phase;
  logic [SLOT_NUMBERS-1:0] more_padded;
  logic [SLOT_NUMBERS-1:0] last_padded;
  logic [DET_NBITS_W-1:0] bits_left;
  logic [3:0] lanes;
  logic emit_data;
  logic emit_close;
  logic window_end;
  logic [DET_DELAY_ADDR_W-1:0] word_ptr;
  logic [DET_DELAY_ADDR_W-1:0] ptr_after;
  logic [DET_DELAY_ADDR_W-1:0] start_after;
  logic [DET_DELAY_ADDR_W-1:0] word_ptr_after;

  function automatic logic [DET_DELAY_ADDR_W-1:0] delay_next(
      input logic [DET_DELAY_ADDR_W-1:0] addr);
    return (32'(addr) == DET_DELAY_WORDS - 1) ? '0 : addr + 1'b1;
  endfunction

  // A window has ceil(bits / 8) words, so word w is sent while 8w < bits and is
  // the last when bits <= 8w + 8. Comparing the bits against the shifted count
  // keeps the rounding add off the path from the queue head. Every slot's bits
  // are compared and its ready flag taken in before the head's slot picks the
  // results, so the flags and counts from the reorder buffers meet only that
  // select. The next delay address is formed
  // for both sources of the word's address before the choice.
  always_comb begin
    more_padded = '0;
    last_padded = '0;
    for (int slot = 0; slot < DET_SLOTS; slot++) begin
      more_padded[slot] = ready_padded[slot] && (32'(word_compare_q) * 8 < 32'(nbits_padded[slot]));
      last_padded[slot] = ready_padded[slot] &&
          (32'(nbits_padded[slot]) <= 32'(word_compare_q) * 8 + 8);
    end
  end

  always_comb begin
    window_phase   = head_valid && head_q.has_window && !window_done_q;
    bits_left      = nbits_padded[head_q.slot] - {word_q[DET_WORDS_W-2:0], 3'b000};
    lanes          = (bits_left >= DET_NBITS_W'(SWR_LANES)) ? 4'(SWR_LANES) : 4'(bits_left);
    emit_data      = window_phase && more_padded[head_q.slot];
    window_end     = window_phase && last_padded[head_q.slot];
    emit_close     = head_valid && head_q.has_close && !window_phase;
    pop            = (window_end && !head_q.has_close) || emit_close;
    word_ptr       = (head_q.win.first && (word_q == '0)) ? head_q.delay_addr : ptr_q;
    ptr_after      = delay_next(ptr_q);
    start_after    = delay_next(head_q.delay_addr);
    word_ptr_after = (head_q.win.first && (word_q == '0)) ? start_after : ptr_after;
  end

  always_comb begin
    merge_back_release = '0;
    if (window_end) begin
      merge_back_release[head_q.slot] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_done_q  <= 1'b0;
      word_q         <= '0;
      word_compare_q <= '0;
      ptr_q          <= '0;
      sector_open_q  <= 1'b0;
    end else begin
      if (emit_data) begin
        word_q         <= word_q + 1'b1;
        word_compare_q <= word_q + 1'b1;
        ptr_q          <= word_ptr_after;
        sector_open_q  <= 1'b1;
      end
      if (window_end) begin
        word_q         <= '0;
        word_compare_q <= '0;
        window_done_q  <= head_q.has_close;
      end
      if (emit_close) begin
        window_done_q <= 1'b0;
        sector_open_q <= 1'b0;
      end
    end
  end

  // Delay read for the data word, the second word only where its lanes hold bits
  logic [3:0] second_from;

  assign second_from           = 4'(SWR_LANES) - 4'(head_q.lane);
  assign merge_delay_rd_en     = emit_data;
  assign merge_delay_rd_second = emit_data && (head_q.lane != '0) && (lanes > second_from);
  assign merge_delay_rd_addr   = word_ptr;

  // Control of the word
  swr_ctl_t word_ctl;

  always_comb begin
    word_ctl = '0;
    if (emit_close) begin
      word_ctl.status  = head_q.close.status;
      word_ctl.seq     = head_q.close.seq;
      word_ctl.snap_en = head_q.close.snap_en;
      word_ctl.bank    = head_q.close.bank;
      word_ctl.close   = 1'b1;
      word_ctl.empty   = 1'b1;
    end else begin
      word_ctl.status  = head_q.sector.status;
      word_ctl.seq     = head_q.sector.seq;
      word_ctl.snap_en = head_q.sector.snap_en;
      word_ctl.bank    = head_q.sector.bank;
    end
    word_ctl.valid     = emit_data || emit_close;
    word_ctl.sos       = !sector_open_q;
    word_ctl.bank_load = !sector_open_q && head_q.sector.bank_load;
  end

  // OUTPUT STAGE
  logic out_valid_q;
  swr_ctl_t out_ctl_q;
  logic [DET_SLOT_W-1:0] out_slot_q;
  logic [3:0] out_word_q;
  logic [3:0] out_lanes_q;
  logic [SWR_LANE_W-1:0] out_lane_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_ctl_q   <= '0;
      out_slot_q  <= '0;
      out_word_q  <= '0;
      out_lanes_q <= '0;
      out_lane_q  <= '0;
    end else begin
      out_valid_q <= emit_data || emit_close;
      if (emit_data || emit_close) begin
        out_ctl_q   <= word_ctl;
        out_slot_q  <= head_q.slot;
        out_word_q  <= word_q[3:0];
        out_lanes_q <= emit_data ? lanes : '0;
        out_lane_q  <= head_q.lane;
      end
    end
  end

  assign merge_back_rd_half = det_half_of(out_slot_q);
  assign merge_back_rd_word = out_word_q;

  swr_dec_word_t word_d;
  swr_det_rel_t  rel_d;

  always_comb begin
    logic [2*SWR_LANES-1:0][SWR_Y_W:0] source;
    logic [SWR_LANES-1:0][DET_REORDER_W-1:0] decided;
    source = {delay_merge_second, delay_merge_first};
    decided = rd_data_padded[det_engine_of(out_slot_q)];
    word_d = '0;
    rel_d = '0;
    word_d.ctl = out_valid_q ? out_ctl_q : '0;
    for (int lane = 0; lane < SWR_LANES; lane++) begin
      logic [SWR_Y_W:0] sample;
      logic hard;
      logic [DET_REL_W-1:0] rel;
      sample = source[lane+32'(out_lane_q)];
      hard = decided[lane][DET_REL_W];
      rel = decided[lane][DET_REL_W-1:0];
      if (out_valid_q && (4'(lane) < out_lanes_q)) begin
        word_d.hard[lane]      = hard;
        word_d.y[lane]         = sample[SWR_Y_W-1:0];
        word_d.ctl.erase[lane] = sample[SWR_Y_W];
        rel_d.bits[lane]       = 1'b1;
        rel_d.rel[lane]        = SWR_REL_W'(rel);
        if (!sample[SWR_Y_W]) begin
          word_d.llr[lane] = hard ? SWR_LLR_W'(rel) : -SWR_LLR_W'(rel);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_dec_word  <= '0;
      det_mon_rel   <= '0;
      det_cfg_close <= '0;
    end else begin
      det_dec_word        <= word_d;
      det_mon_rel         <= rel_d;
      det_cfg_close.valid <= out_valid_q && out_ctl_q.close;
      det_cfg_close.bank  <= out_ctl_q.bank;
      det_cfg_close.seq   <= out_ctl_q.seq;
    end
  end

endmodule
