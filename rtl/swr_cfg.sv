// APB4 register block with the parameter banks, save buffers and interrupts.
module swr_cfg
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
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [15:0] paddr,    // byte address, bits 1:0 ignored
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [ 2:0] pprot,    // protection is not checked
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,

    // Formatter
    input logic                  fmt_read_gate,
    input logic                  fmt_servo_gate,
    input logic [SWR_HEAD_W-1:0] fmt_head,
    input logic [SWR_ZONE_W-1:0] fmt_zone,

    // Sector start and banks
    output swr_sector_t cfg_fe_sector,
    output swr_banks_t  cfg_banks,
    input  swr_close_t  det_cfg_close,
    input  swr_close_t  ddnp_cfg_done,
    input  swr_close_t  lts_cfg_done,

    // Save-buffer writes
    input swr_snap_hdr_t  fe_cfg_snap_hdr,
    input swr_fe_snap_t   fe_cfg_snap,
    input swr_snap_hdr_t  itr_cfg_snap_hdr,
    input swr_itr_snap_t  itr_cfg_snap,
    input swr_snap_hdr_t  eq_cfg_snap_hdr,
    input swr_eq_snap_t   eq_cfg_snap,
    input swr_snap_hdr_t  ddnp_cfg_snap_hdr,
    input swr_ddnp_snap_t ddnp_cfg_snap,
    input swr_snap_hdr_t  lts_cfg_snap_hdr,
    input swr_lts_snap_t  lts_cfg_snap,

    // Live estimates and monitor
    input  swr_lts_upd_t    lts_cfg_est,
    input  swr_mon_head_t   mon_cfg_live,
    // MON_SEQ reads the live header, so the read set's own header is not used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  swr_mon_result_t mon_cfg_result,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic            cfg_mon_freeze,

    // Sector done and discards from the output
    input logic                        out_cfg_done,
    input swr_status_t                 out_cfg_status,
    input logic        [SWR_SEQ_W-1:0] out_cfg_seq,
    input logic                        out_cfg_discard,

    // Defect detector
    input swr_tad_report_t tad_cfg_report,
    input logic            tad_cfg_event,

    output logic irq
);

  // ADDRESS MAP
  localparam int unsigned SAVE_WORDS = 74;
  localparam int unsigned IRQ_BITS = 10;
  localparam int unsigned COUNTERS = 7;

  localparam logic [5:0] REG_ID = 6'h00;
  localparam logic [5:0] REG_VERSION = 6'h01;
  localparam logic [5:0] REG_CTRL = 6'h02;
  localparam logic [5:0] REG_CMD = 6'h03;
  localparam logic [5:0] REG_BANK_STATE = 6'h04;
  localparam logic [5:0] REG_BANK_OPEN = 6'h05;
  localparam logic [5:0] REG_SECTOR_CUR = 6'h06;
  localparam logic [5:0] REG_SECTOR_LAST = 6'h07;
  localparam logic [5:0] REG_IRQ_STATUS = 6'h08;
  localparam logic [5:0] REG_IRQ_ENABLE = 6'h09;
  localparam logic [5:0] REG_CNT_FIRST = 6'h0C;  // CNT_OVERFLOW
  localparam logic [5:0] REG_CNT_DISCARD = 6'h0D;
  localparam logic [5:0] REG_CNT_LAST = 6'h13;  // CNT_ABORT_SG
  localparam logic [5:0] REG_LTS_EST_LO = 6'h14;
  localparam logic [5:0] REG_LTS_EST_HI = 6'h15;
  localparam logic [5:0] REG_LTS_BANK = 6'h16;
  localparam logic [5:0] REG_MON_SEQ = 6'h18;
  localparam logic [5:0] REG_MON_SSE = 6'h19;
  localparam logic [5:0] REG_MON_COUNT = 6'h1A;
  localparam logic [5:0] REG_MON_SNR = 6'h1B;
  localparam logic [5:0] REG_MON_MARGIN = 6'h1C;
  localparam logic [5:0] REG_MON_HIST0 = 6'h1D;  // to REG_MON_HIST3 at 6'h20
  localparam logic [5:0] REG_MON_HIST3 = 6'h20;
  localparam logic [5:0] REG_TAD_SECTOR = 6'h21;
  localparam logic [5:0] REG_TAD_WORDS = 6'h22;

  localparam logic [31:0] ID_VALUE = 32'h5357_5243;
  localparam logic [31:0] VERSION_VALUE = {14'd0, MON_EN, TAD_EN, 8'h01, 8'h00};

  typedef struct packed {
    logic       known;
    logic       writable;
    logic       is_reg;
    logic [5:0] reg_index;
    logic       is_save;
    logic       save;
    logic       is_bank;
    logic [1:0] bank;
    logic [7:0] word;
  } decode_t;

  function automatic decode_t decode(input logic [15:2] addr);
    decode_t result;
    result           = '0;
    result.reg_index = addr[7:2];
    result.save      = addr[10];
    result.bank      = addr[11:10];
    result.word      = addr[9:2];
    if (addr[15:8] == 8'h00) begin
      result.is_reg = 1'b1;
      case (addr[7:2])
        REG_CTRL, REG_CMD, REG_IRQ_STATUS, REG_IRQ_ENABLE: begin
          result.known    = 1'b1;
          result.writable = 1'b1;
        end
        REG_ID, REG_VERSION, REG_BANK_STATE, REG_BANK_OPEN, REG_SECTOR_CUR, REG_SECTOR_LAST,
        REG_LTS_EST_LO, REG_LTS_EST_HI, REG_LTS_BANK,
        REG_MON_SEQ, REG_MON_SSE, REG_MON_COUNT, REG_MON_SNR, REG_MON_MARGIN: begin
          result.known = 1'b1;
        end
        REG_TAD_SECTOR, REG_TAD_WORDS: begin
          result.known = 1'b1;
        end
        default: begin
          result.known = ((addr[7:2] >= REG_CNT_FIRST) && (addr[7:2] <= REG_CNT_LAST))
                       || ((addr[7:2] >= REG_MON_HIST0) && (addr[7:2] <= REG_MON_HIST3));
        end
      endcase
    end else if ((addr[15:12] == 4'h0) && ((addr[11:9] == 3'b001) || (addr[11:9] == 3'b010))) begin
      result.is_save = 1'b1;
      result.word    = {1'b0, addr[8:2]};
      result.known   = {1'b0, addr[8:2]} < 8'(SAVE_WORDS);
    end else if ((addr[15:12] == 4'h1) && (addr[11:10] != 2'd3)) begin
      result.is_bank  = 1'b1;
      result.known    = addr[9:2] < 8'(SWR_BANK_WORDS);
      result.writable = result.known;
    end
    return result;
  endfunction

  // WRITABLE BANK BITS
  // The mask is a constant formed at elaboration, so its lines never run.
  /* verilator coverage_off */
  function automatic swr_bank_t bank_mask();
    swr_bank_t mask;
    mask               = '1;
    mask.id.rsvd       = '0;
    mask.fe.rsvd0      = '0;
    mask.fe.rsvd1      = '0;
    mask.itr.rsvd0     = '0;
    mask.itr.rsvd1     = '0;
    mask.eq.rsvd0      = '0;
    mask.eq.rsvd1      = '0;
    mask.det.rsvd      = '0;
    mask.ddnp.ctl.rsvd = '0;
    mask.mon.rsvd0     = '0;
    mask.mon.rsvd1     = '0;
    for (int p = 0; p < SWR_PATTERNS; p++) begin
      mask.ddnp.table_bits[p][63:56] = '0;
    end
    mask.lts.rsvd = '0;
    return mask;
  endfunction
  /* verilator coverage_on */

  localparam logic [SWR_BANK_WORDS-1:0][31:0] BANK_MASK = bank_mask();

  // ACCESS CONTROL
  // pready stays low for one cycle after reset so that no transfer completes
  // before every register has left reset.
  logic alive_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  logic    [15:2] addr_q;
  logic           read_done_q;
  logic           read_error_q;
  logic    [31:0] read_data_q;
  logic           read_capture;
  logic           write_fire;
  logic    [31:0] strobe_mask;
  // Each port uses only part of the decode, and commands only the low byte pair.
  /* verilator lint_off UNUSEDSIGNAL */
  decode_t        write_decode;
  decode_t        read_decode;
  logic    [31:0] write_data;
  /* verilator lint_on UNUSEDSIGNAL */

  assign read_capture = alive_q && psel && penable && !pwrite && !read_done_q;
  assign write_fire   = alive_q && psel && penable && pwrite;
  assign write_decode = decode(paddr[15:2]);
  assign read_decode  = decode(addr_q);
  assign strobe_mask  = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};
  assign write_data   = pwdata & strobe_mask;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addr_q <= '0;
    end else if (psel) begin
      addr_q <= paddr[15:2];
    end
  end

  // COMMIT CONTROLLER
  logic         [SWR_BANKS-1:0]      bank_write;
  logic         [SWR_BANKS-1:0]      bank_write_en;
  logic                              cmd_error;
  logic                              bank_error;
  logic                              ctrl_snap_en_q;
  logic         [          1:0]      save_busy;
  logic         [SWR_BANKS-1:0][1:0] bank_state;
  logic         [SWR_BANKS-1:0][7:0] open_count;
  logic         [         31:0]      sector_cur;
  logic                              event_switch;
  logic                              event_idle;
  logic                              event_miss;
  logic                              event_skip;
  logic                              event_snap_done;
  swr_bank_id_t [SWR_BANKS-1:0]      bank_id;
  logic                              cmd_valid;

  assign cmd_valid = write_fire && write_decode.is_reg && (write_decode.reg_index == REG_CMD);

  always_comb begin
    for (int b = 0; b < SWR_BANKS; b++) begin
      bank_write[b] = write_fire && write_decode.is_bank && write_decode.known
                      && (write_decode.bank == 2'(b));
      bank_id[b] = cfg_banks[b].id.id;
    end
  end

  swr_cfg_commit u_commit (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .fmt_read_gate          (fmt_read_gate),
      .fmt_servo_gate         (fmt_servo_gate),
      .fmt_head               (fmt_head),
      .fmt_zone               (fmt_zone),
      .bank_commit_id         (bank_id),
      .apb_commit_cmd_valid   (cmd_valid),
      .apb_commit_cmd_bank    (write_data[1:0]),
      .apb_commit_cmd_complete(write_data[4]),
      .apb_commit_cmd_cancel  (write_data[5]),
      .apb_commit_bank_write  (bank_write),
      .commit_apb_cmd_error   (cmd_error),
      .commit_apb_bank_error  (bank_error),
      .commit_bank_write_en   (bank_write_en),
      .det_cfg_close          (det_cfg_close),
      .ddnp_cfg_done          (ddnp_cfg_done),
      .lts_cfg_done           (lts_cfg_done),
      .ctrl_commit_snap_en    (ctrl_snap_en_q),
      .save_commit_busy       (save_busy),
      .cfg_fe_sector          (cfg_fe_sector),
      .commit_bank_state      (bank_state),
      .commit_open_count      (open_count),
      .commit_sector_cur      (sector_cur),
      .commit_event_switch    (event_switch),
      .commit_event_idle      (event_idle),
      .commit_event_miss      (event_miss),
      .commit_event_skip      (event_skip)
  );

  // SAVE BUFFERS
  logic [1:0][SAVE_WORDS-1:0][31:0] save_words;

  swr_cfg_save #(
      .WORDS(SAVE_WORDS)
  ) u_save (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_fe_sector    (cfg_fe_sector),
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
      .save_commit_busy (save_busy),
      .save_event_done  (event_snap_done),
      .save_apb_words   (save_words)
  );

  // BANK REGISTERS
  // The LTS step shift sits in byte 0 of the word after the estimates.
  localparam int unsigned LtsStepBit = $bits(
      swr_id_par_t
  ) + $bits(
      swr_fe_par_t
  ) + $bits(
      swr_itr_par_t
  ) + $bits(
      swr_eq_par_t
  ) + $bits(
      swr_det_par_t
  ) + $bits(
      swr_ddnp_par_t
  ) + SWR_LTS_CLASSES * SWR_LTS_W;
  localparam int unsigned LtsStepWord = LtsStepBit / 32;

  logic [SWR_BANK_WORDS-1:0][31:0] bank_q[SWR_BANKS];
  logic [31:0] bank_wdata;

  // A step shift below the stable range is stored as its lower limit.
  always_comb begin
    bank_wdata = pwdata;
    if (write_decode.word == 8'(LtsStepWord) && pwdata[3:0] < 4'(SWR_LTS_SHIFT_MIN)) begin
      bank_wdata[3:0] = 4'(SWR_LTS_SHIFT_MIN);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < SWR_BANKS; b++) begin
        bank_q[b] <= '0;
      end
    end else begin
      for (int b = 0; b < SWR_BANKS; b++) begin
        for (int w = 0; w < SWR_BANK_WORDS; w++) begin
          if (bank_write_en[b] && (write_decode.word == 8'(w))) begin
            bank_q[b][w] <= (bank_q[b][w] & ~(strobe_mask & BANK_MASK[w]))
                            | (bank_wdata & strobe_mask & BANK_MASK[w]);
          end
        end
      end
    end
  end

  always_comb begin
    for (int b = 0; b < SWR_BANKS; b++) begin
      cfg_banks[b] = swr_bank_t'(bank_q[b]);
    end
  end

  // CONTROL, INTERRUPT AND COUNTER REGISTERS
  logic                                             ctrl_write;
  logic                                             irq_status_write;
  logic                                             irq_enable_write;
  logic                                             cnt_clear;
  logic        [       IRQ_BITS-1:0]                irq_status_q;
  logic        [       IRQ_BITS-1:0]                irq_enable_q;
  logic        [       IRQ_BITS-1:0]                irq_event;
  logic        [       COUNTERS-1:0]                cnt_event;
  logic        [               15:0]                cnt_q            [COUNTERS];
  logic        [               31:0]                discard_q;
  swr_status_t                                      last_status_q;
  logic        [      SWR_SEQ_W-1:0]                last_seq_q;
  logic                                             last_valid_q;
  logic        [SWR_LTS_CLASSES-1:0][SWR_LTS_W-1:0] lts_est_q;
  logic        [     SWR_BANK_W-1:0]                lts_bank_q;
  logic                                             lts_valid_q;

  assign ctrl_write = write_fire && write_decode.is_reg && (write_decode.reg_index == REG_CTRL);
  assign irq_status_write = write_fire && write_decode.is_reg
                            && (write_decode.reg_index == REG_IRQ_STATUS);
  assign irq_enable_write = write_fire && write_decode.is_reg
                            && (write_decode.reg_index == REG_IRQ_ENABLE);
  assign cnt_clear = cmd_valid && !cmd_error && write_data[8];

  assign irq_event = {
    TAD_EN && tad_cfg_event,
    event_skip,
    event_snap_done,
    event_miss,
    event_idle,
    event_switch,
    out_cfg_done && out_cfg_status.record_lost,
    out_cfg_done && out_cfg_status.overflow,
    out_cfg_done && ((out_cfg_status & ~8'h40) != '0),
    out_cfg_done
  };

  assign cnt_event = {
    out_cfg_done && out_cfg_status.abort_sg,
    out_cfg_done && out_cfg_status.abort_rg,
    out_cfg_done && out_cfg_status.no_sync,
    out_cfg_done && out_cfg_status.bank_miss,
    event_skip,
    out_cfg_done && out_cfg_status.record_lost,
    out_cfg_done && out_cfg_status.overflow
  };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_snap_en_q <= 1'b1;
      irq_enable_q   <= '0;
      irq_status_q   <= '0;
      irq            <= 1'b0;
    end else begin
      if (ctrl_write && pstrb[0]) begin
        ctrl_snap_en_q <= pwdata[0];
      end
      if (irq_enable_write) begin
        irq_enable_q <= (irq_enable_q & ~strobe_mask[IRQ_BITS-1:0])
                        | (pwdata[IRQ_BITS-1:0] & strobe_mask[IRQ_BITS-1:0]);
      end
      irq_status_q <= (irq_status_q & ~(irq_status_write ? write_data[IRQ_BITS-1:0] : '0))
                      | irq_event;
      irq <= |(irq_status_q & irq_enable_q);
    end
  end

  // Counters saturate, and an event in the cycle of a clear counts after it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < COUNTERS; c++) begin
        cnt_q[c] <= '0;
      end
      discard_q <= '0;
    end else begin
      for (int c = 0; c < COUNTERS; c++) begin
        if (cnt_clear) begin
          cnt_q[c] <= 16'(cnt_event[c]);
        end else if (cnt_event[c] && (cnt_q[c] != '1)) begin
          cnt_q[c] <= cnt_q[c] + 1'b1;
        end
      end
      if (cnt_clear) begin
        discard_q <= 32'(out_cfg_discard);
      end else if (out_cfg_discard && (discard_q != '1)) begin
        discard_q <= discard_q + 1'b1;
      end
    end
  end

  // SECTOR DONE AND LTS CAPTURE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_status_q <= '0;
      last_seq_q    <= '0;
      last_valid_q  <= 1'b0;
      lts_est_q     <= '0;
      lts_bank_q    <= '0;
      lts_valid_q   <= 1'b0;
    end else begin
      if (out_cfg_done) begin
        last_status_q <= out_cfg_status;
        last_seq_q    <= out_cfg_seq;
        last_valid_q  <= 1'b1;
      end
      if (lts_cfg_est.valid) begin
        lts_est_q   <= lts_cfg_est.est;
        lts_bank_q  <= lts_cfg_est.bank;
        lts_valid_q <= 1'b1;
      end
    end
  end

  // READ MUX
  // The regions are padded to powers of two with zero words, so the word
  // select is a balanced tree and never indexes past an array.
  logic [ 1:0][127:0][31:0] save_view;
  logic [ 3:0][127:0][31:0] bank_view;
  logic [31:0]              read_value;
  logic [31:0]              mon_seq_word;
  logic                     mon_register;

  // MONITOR RESULTS
  // A read of MON_SEQ freezes the monitor's read set in its first access cycle,
  // so the other monitor registers describe the sector that MON_SEQ returned.
  assign mon_seq_word = {
    14'd0, mon_cfg_live.mse_lost, mon_cfg_live.valid, 6'd0, mon_cfg_live.bank, mon_cfg_live.seq
  };
  assign mon_register = read_decode.is_reg && (read_decode.reg_index >= REG_MON_SEQ)
                      && (read_decode.reg_index <= REG_MON_HIST3);
  assign cfg_mon_freeze = MON_EN && read_capture && read_decode.is_reg
                        && (read_decode.reg_index == REG_MON_SEQ);

  for (genvar w = 0; w < 128; w++) begin : g_view
    for (genvar s = 0; s < 2; s++) begin : g_save
      if (w < SAVE_WORDS) begin : g_word
        assign save_view[s][w] = save_words[s][w];
      end else begin : g_pad
        assign save_view[s][w] = '0;
      end
    end
    for (genvar b = 0; b < 4; b++) begin : g_bank
      if ((b < SWR_BANKS) && (w < SWR_BANK_WORDS)) begin : g_word
        assign bank_view[b][w] = bank_q[b][w];
      end else begin : g_pad
        assign bank_view[b][w] = '0;
      end
    end
  end

  always_comb begin
    read_value = '0;
    if (read_decode.is_reg) begin
      case (read_decode.reg_index)
        REG_ID:          read_value = ID_VALUE;
        REG_VERSION:     read_value = VERSION_VALUE;
        REG_CTRL:        read_value = {31'd0, ctrl_snap_en_q};
        REG_BANK_STATE: begin
          read_value = {22'd0, 2'd3, 2'd0, bank_state[2], bank_state[1], bank_state[0]};
          for (int b = 0; b < SWR_BANKS; b++) begin
            if (bank_state[b] == 2'd2) begin
              read_value[9:8] = 2'(b);
            end
          end
        end
        REG_BANK_OPEN:   read_value = {8'd0, open_count[2], open_count[1], open_count[0]};
        REG_SECTOR_CUR:  read_value = sector_cur;
        REG_SECTOR_LAST: read_value = {15'd0, last_valid_q, last_seq_q, last_status_q};
        REG_IRQ_STATUS:  read_value = 32'(irq_status_q);
        REG_IRQ_ENABLE:  read_value = 32'(irq_enable_q);
        REG_CNT_DISCARD: read_value = discard_q;
        REG_LTS_EST_LO:  read_value = lts_est_q[3:0];
        REG_LTS_EST_HI:  read_value = lts_est_q[7:4];
        REG_LTS_BANK:    read_value = {23'd0, lts_valid_q, 6'd0, lts_bank_q};
        REG_MON_SEQ:     read_value = mon_seq_word;
        REG_MON_SSE:     read_value = mon_cfg_result.sse;
        REG_MON_COUNT:   read_value = {mon_cfg_result.bits, mon_cfg_result.errors};
        REG_MON_SNR:     read_value = {16'd0, mon_cfg_result.snr};
        REG_MON_MARGIN:  read_value = {11'd0, mon_cfg_result.thresh, mon_cfg_result.low};
        REG_TAD_SECTOR: begin
          read_value = TAD_EN ? {7'd0, tad_cfg_report.valid, tad_cfg_report.seq,
                                 tad_cfg_report.md, tad_cfg_report.ta} : '0;
        end
        REG_TAD_WORDS:   read_value = TAD_EN ? {16'd0, tad_cfg_report.words} : '0;
        default: begin
          for (int c = 0; c < COUNTERS; c++) begin
            if (read_decode.reg_index == REG_CNT_FIRST + 6'(c) + 6'(c >= 1)) begin
              read_value = {16'd0, cnt_q[c]};
            end
          end
          for (int h = 0; h < SWR_MON_BINS / 2; h++) begin
            if (read_decode.reg_index == REG_MON_HIST0 + 6'(h)) begin
              read_value = {mon_cfg_result.hist[2*h+1], mon_cfg_result.hist[2*h]};
            end
          end
        end
      endcase
    end else if (read_decode.is_save) begin
      read_value = save_view[read_decode.save][read_decode.word[6:0]];
    end else if (read_decode.is_bank) begin
      read_value = bank_view[read_decode.bank][read_decode.word[6:0]];
    end
    if (!read_decode.known || (!MON_EN && mon_register)) begin
      read_value = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_done_q  <= 1'b0;
      read_error_q <= 1'b0;
      read_data_q  <= '0;
    end else begin
      read_done_q <= read_capture;
      if (read_capture) begin
        read_error_q <= !read_decode.known;
        read_data_q  <= read_value;
      end
    end
  end

  // APB RESPONSE
  logic write_error;

  assign write_error = !write_decode.known || !write_decode.writable || bank_error || cmd_error;
  assign pready      = alive_q && psel && penable && (pwrite || read_done_q);
  assign prdata      = read_data_q;
  assign pslverr     = pready && (pwrite ? write_error : read_error_q);

endmodule
