// Bit packer, sector markers, close placement and the output queue of timing recovery.
module swr_itr_pack
  import swr_pkg::*;
  import swr_itr_pkg::*;
(
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  swr_itr_slot_t                                     interp_slot,
    input  logic          [       SWR_LANES-1:0][SWR_Z_W-1:0] interp_z,
    input  logic          [       SWR_LANES-1:0]              interp_erase,
    input  logic                                              sync_found,
    input  swr_itr_bit_t                                      sync_data_start,
    input  logic                                              sync_none,
    input  logic          [SWR_DATA_WORDS_W-1:0]              par_data_words,
    input  logic signed   [  SWR_ITR_FREQ_W-1:0]              nco_freq,
    input  logic                                              seq_pack_sos,
    input  logic          [       SWR_SEQ_W-1:0]              seq_pack_seq,
    input  logic                                              seq_pack_snap_en,
    output logic                                              pack_close,
    output logic          [       SWR_SEQ_W-1:0]              pack_close_seq,
    output swr_z_word_t                                       itr_eq_word,
    output swr_snap_hdr_t                                     itr_cfg_snap_hdr,
    output swr_itr_snap_t                                     itr_cfg_snap
);

  localparam int unsigned Hold = 2 * SWR_LANES;
  localparam int unsigned HeldW = 5;
  localparam int unsigned Depth = 3;
  localparam int unsigned TailBits = 32;

  typedef logic [SWR_ITR_BIT_W-4:0] word_idx_t;

  // SECTOR STATE
  swr_itr_sector_t       sector_q;
  logic                  closed_q;
  swr_status_t           status_q;
  word_idx_t             words_q;
  logic                  marks_q;  // data-end and close positions known
  word_idx_t             dend_word_q;
  logic            [2:0] dend_lane_q;
  word_idx_t             close_word_q;
  logic            [2:0] close_lane_q;

  // DATA-END AND CLOSE POSITIONS
  logic                  synced_q;
  logic                  marks;
  word_idx_t             dend_word;
  logic            [2:0] dend_lane;
  word_idx_t             close_word;
  logic            [2:0] close_lane;
  swr_itr_bit_t          last_data;
  swr_itr_bit_t          last_tail;

  assign last_data = sync_data_start + swr_itr_bit_t'({par_data_words, 3'b000}) - swr_itr_bit_t'(1);
  assign last_tail = last_data + swr_itr_bit_t'(TailBits);
  assign marks = marks_q || (sync_found && !closed_q);
  assign dend_word = marks_q ? dend_word_q : word_idx_t'(last_data >> 3);
  assign dend_lane = marks_q ? dend_lane_q : last_data[2:0];
  assign close_word = marks_q ? close_word_q : word_idx_t'(last_tail >> 3);
  assign close_lane = marks_q ? close_lane_q : last_tail[2:0];

  // The packer follows slots in order and needs no epoch or preamble bit index
  logic unused_slot;
  assign unused_slot = ^{interp_slot.epoch, interp_slot.acq_bit};

  // HELD BITS
  logic [ Hold-1:0][SWR_Z_W-1:0] held_z_q;
  logic [ Hold-1:0]              held_erase_q;
  logic [HeldW-1:0]              held_q;

  // APPEND
  logic [ Hold-1:0][SWR_Z_W-1:0] buf_z;
  logic [ Hold-1:0]              buf_erase;
  logic [HeldW-1:0]              total;
  logic                          live;

  assign live = interp_slot.valid && !interp_slot.sos && !closed_q;

  // The buffer and the total are read only in a live slot, so neither waits for
  // live, whose fan-out would otherwise sit in front of the word count.
  always_comb begin
    buf_z     = held_z_q;
    buf_erase = held_erase_q;
    for (int j = 0; j < SWR_LANES; j++) begin
      if (j < 32'(interp_slot.count)) begin
        buf_z[32'(held_q)+j]     = interp_z[j];
        buf_erase[32'(held_q)+j] = interp_erase[j];
      end
    end
    total = held_q + HeldW'(interp_slot.count);
  end

  // Word index after this cycle's full word, formed ahead from the register
  word_idx_t words_inc;
  logic      dend_inc;
  logic      close_inc;

  assign words_inc = words_q + word_idx_t'(1);
  assign dend_inc  = words_inc == dend_word;
  assign close_inc = words_inc == close_word;

  // WORDS OF THIS CYCLE
  swr_z_word_t [      1:0]              out_c;
  logic        [      1:0]              push_c;
  logic                                 close_c;
  logic                                 tail_rest;
  logic        [HeldW-1:0]              held_next;
  logic                                 flush_c;
  swr_status_t                          status_c;
  logic        [ Hold-1:0][SWR_Z_W-1:0] rest_z;
  logic        [ Hold-1:0]              rest_erase;

  function automatic swr_ctl_t base_ctl(input swr_itr_sector_t sector, input swr_status_t status,
                                        input logic empty, input logic sos);
    swr_ctl_t ctl;
    ctl                  = '0;
    ctl.valid            = 1'b1;
    ctl.empty            = empty;
    ctl.sos              = sos;
    ctl.bank_load        = sos && sector.bank_load;
    ctl.bank             = sector.bank;
    ctl.seq              = sector.seq;
    ctl.snap_en          = sector.snap_en;
    ctl.status           = status;
    ctl.status.bank_miss = sector.bank_miss;
    return ctl;
  endfunction

  always_comb begin
    out_c      = '0;
    push_c     = '0;
    close_c    = 1'b0;
    tail_rest  = 1'b0;
    held_next  = held_q;
    flush_c    = live && (interp_slot.flush != SWR_ITR_FLUSH_NONE);
    status_c   = status_q;
    rest_z     = buf_z;
    rest_erase = buf_erase;

    unique case (interp_slot.flush)
      SWR_ITR_FLUSH_ABORT: status_c.abort_rg = status_q.abort_rg || flush_c;
      SWR_ITR_FLUSH_SERVO: status_c.abort_sg = status_q.abort_sg || flush_c;
      SWR_ITR_FLUSH_OVERRUN: status_c.itr_overrun = status_q.itr_overrun || flush_c;
      SWR_ITR_FLUSH_NONE: ;
    endcase

    if (interp_slot.valid && interp_slot.sos) begin
      out_c[0]     = '0;
      out_c[0].ctl = base_ctl(interp_slot.sector, '0, 1'b1, 1'b1);
      push_c[0]    = 1'b1;
      held_next    = '0;
    end else if (live) begin
      held_next = total;

      // full word
      if (total >= HeldW'(SWR_LANES)) begin
        out_c[0].ctl          = base_ctl(sector_q, status_q, 1'b0, 1'b0);
        out_c[0].ctl.preamble = !(synced_q || sync_found);
        for (int j = 0; j < SWR_LANES; j++) begin
          out_c[0].smp[j]       = buf_z[j];
          out_c[0].ctl.erase[j] = buf_erase[j];
        end
        if (marks && (words_q == dend_word)) begin
          out_c[0].ctl.dend = 1'b1;
          out_c[0].ctl.lane = dend_lane;
        end
        if (marks && (words_q == close_word)) begin
          out_c[0].ctl.close = 1'b1;
          close_c            = 1'b1;
        end
        push_c[0] = 1'b1;
        held_next = total - HeldW'(SWR_LANES);
        for (int j = 0; j < Hold; j++) begin
          rest_z[j]     = (j + SWR_LANES < Hold) ? buf_z[(j+SWR_LANES)%Hold] : '0;
          rest_erase[j] = (j + SWR_LANES < Hold) && buf_erase[(j+SWR_LANES)%Hold];
        end
      end

      // flush of the remaining bits
      if (flush_c && !close_c) begin
        tail_rest = marks && (push_c[0] ? close_inc : (words_q == close_word)) &&
            (held_next > HeldW'(close_lane));
        if (tail_rest) begin
          // The padded word holds the last tail bit, so the normal close takes it
          status_c = status_q;
        end
        if (held_next != '0) begin
          out_c[1].ctl          = base_ctl(sector_q, status_c, 1'b0, 1'b0);
          out_c[1].ctl.preamble = !(synced_q || sync_found);
          for (int j = 0; j < SWR_LANES; j++) begin
            out_c[1].smp[j]       = (j < 32'(held_next)) ? rest_z[j] : '0;
            out_c[1].ctl.erase[j] = (j < 32'(held_next)) && rest_erase[j];
          end
          if (marks && (push_c[0] ? dend_inc : (words_q == dend_word))) begin
            out_c[1].ctl.dend = 1'b1;
            out_c[1].ctl.lane = dend_lane;
          end
          out_c[1].ctl.close = 1'b1;
          push_c[1]          = 1'b1;
        end else if (push_c[0]) begin
          out_c[0].ctl.close = 1'b1;
          out_c[0].ctl.status = status_c;
          out_c[0].ctl.status.bank_miss = sector_q.bank_miss;
        end else begin
          out_c[1].ctl       = base_ctl(sector_q, status_c, 1'b1, 1'b0);
          out_c[1].ctl.close = 1'b1;
          push_c[1]          = 1'b1;
        end
        close_c = 1'b1;
      end
    end

    // no-sync close behind this cycle's word
    if (sync_none && !closed_q && !close_c && !(interp_slot.valid && interp_slot.sos)) begin
      status_c.no_sync   = 1'b1;
      out_c[1]           = '0;
      out_c[1].ctl       = base_ctl(sector_q, status_c, 1'b1, 1'b0);
      out_c[1].ctl.close = 1'b1;
      push_c[1]          = 1'b1;
      close_c            = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sector_q     <= '0;
      closed_q     <= 1'b1;
      status_q     <= '0;
      words_q      <= '0;
      marks_q      <= 1'b0;
      synced_q     <= 1'b0;
      dend_word_q  <= '0;
      dend_lane_q  <= '0;
      close_word_q <= '0;
      close_lane_q <= '0;
      held_z_q     <= '0;
      held_erase_q <= '0;
      held_q       <= '0;
    end else if (interp_slot.valid && interp_slot.sos) begin
      sector_q     <= interp_slot.sector;
      closed_q     <= 1'b0;
      status_q     <= '0;
      words_q      <= '0;
      marks_q      <= 1'b0;
      synced_q     <= 1'b0;
      held_q       <= '0;
      held_erase_q <= '0;
    end else begin
      status_q <= status_c;
      if (close_c) begin
        closed_q <= 1'b1;
      end
      if (live) begin
        words_q      <= push_c[0] ? words_inc : words_q;
        held_q       <= close_c ? '0 : held_next;
        held_z_q     <= push_c[0] ? rest_z : buf_z;
        held_erase_q <= push_c[0] ? rest_erase : buf_erase;
      end
      if (sync_found && !closed_q) begin
        synced_q <= 1'b1;
      end
      if (sync_found && !marks_q && !closed_q) begin
        marks_q      <= 1'b1;
        dend_word_q  <= dend_word;
        dend_lane_q  <= dend_lane;
        close_word_q <= close_word;
        close_lane_q <= close_lane;
      end
    end
  end

  // Registered for the sequencer, which only stops deciding words that the packer drops anyway
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pack_close     <= 1'b0;
      pack_close_seq <= '0;
    end else begin
      pack_close     <= close_c;
      pack_close_seq <= sector_q.seq;
    end
  end

  // OUTPUT QUEUE, HEAD ON THE PORT
  swr_z_word_t [Depth-1:0] queue_q;
  logic        [      1:0] fill_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_q <= '0;
      fill_q  <= '0;
    end else begin
      swr_z_word_t [Depth+1:0] next;
      int                      n;
      next = '0;
      n    = 0;
      for (int e = 1; e < Depth; e++) begin
        if (e < 32'(fill_q)) begin
          next[n] = queue_q[e];
          n++;
        end
      end
      for (int p = 0; p < 2; p++) begin
        if (push_c[p]) begin
          next[n] = out_c[p];
          n++;
        end
      end
      for (int e = 0; e < Depth; e++) begin
        queue_q[e] <= next[e];
      end
      fill_q <= 2'((n > Depth) ? Depth : n);
    end
  end

  always_comb begin
    itr_eq_word = queue_q[0];
    if (fill_q == '0) begin
      itr_eq_word = '0;
    end
  end

  // SNAPSHOT
  // The next sector's sos clears freq, possibly before the older close has left
  // the queue, so each save buffer keeps its sector's freq from that sos. No later
  // sector is given a busy buffer, so the entry holds until its close leaves.
  logic signed [SWR_ITR_FREQ_W-1:0] held_freq_q  [2];
  logic                             held_fill;
  logic                             snap_take;
  logic                             snap_current;

  assign held_fill    = seq_pack_sos && seq_pack_snap_en;
  assign snap_take    = (fill_q != '0) && queue_q[0].ctl.close && queue_q[0].ctl.snap_en;
  assign snap_current = queue_q[0].ctl.seq == seq_pack_seq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < 2; b++) begin
        held_freq_q[b] <= '0;
      end
      itr_cfg_snap_hdr <= '0;
      itr_cfg_snap     <= '0;
    end else begin
      if (held_fill) begin
        held_freq_q[seq_pack_seq[0]] <= nco_freq;
      end
      itr_cfg_snap_hdr.valid <= snap_take;
      if (snap_take) begin
        itr_cfg_snap_hdr.seq  <= queue_q[0].ctl.seq;
        itr_cfg_snap_hdr.bank <= queue_q[0].ctl.bank;
        itr_cfg_snap.freq     <= 32'(snap_current ? nco_freq : held_freq_q[queue_q[0].ctl.seq[0]]);
      end
    end
  end

endmodule
