// Bank states, sector-start decision and open-sector counts.
module swr_cfg_commit
  import swr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Formatter gates and selects
    input logic                  fmt_read_gate,
    input logic                  fmt_servo_gate,
    input logic [SWR_HEAD_W-1:0] fmt_head,
    input logic [SWR_ZONE_W-1:0] fmt_zone,

    // Bank IDs from the bank registers
    input swr_bank_id_t [SWR_BANKS-1:0] bank_commit_id,

    // APB requests in their access cycle
    input  logic                  apb_commit_cmd_valid,
    input  logic [SWR_BANK_W-1:0] apb_commit_cmd_bank,
    input  logic                  apb_commit_cmd_complete,
    input  logic                  apb_commit_cmd_cancel,
    input  logic [ SWR_BANKS-1:0] apb_commit_bank_write,
    output logic                  commit_apb_cmd_error,
    output logic                  commit_apb_bank_error,
    output logic [ SWR_BANKS-1:0] commit_bank_write_en,

    // Close reports of the detector merge, the DDNP unit and the LTS loop, used by bank only
    /* verilator lint_off UNUSEDSIGNAL */
    input swr_close_t det_cfg_close,
    input swr_close_t ddnp_cfg_done,
    input swr_close_t lts_cfg_done,
    /* verilator lint_on UNUSEDSIGNAL */

    // Save-buffer state
    input logic       ctrl_commit_snap_en,
    input logic [1:0] save_commit_busy,

    // Sector start
    output swr_sector_t cfg_fe_sector,

    // Status for registers and interrupts
    output logic [SWR_BANKS-1:0][1:0] commit_bank_state,
    output logic [SWR_BANKS-1:0][7:0] commit_open_count,
    output logic [         31:0]      commit_sector_cur,
    output logic                      commit_event_switch,
    output logic                      commit_event_idle,
    output logic                      commit_event_miss,
    output logic                      commit_event_skip
);

  localparam logic [1:0] STATE_IDLE = 2'd0;
  localparam logic [1:0] STATE_COMPLETE = 2'd1;
  localparam logic [1:0] STATE_ACTIVE = 2'd2;
  localparam logic [1:0] STATE_DRAINING = 2'd3;

  // GATE REGISTERS
  logic         read_gate_q;
  logic         servo_gate_q;
  swr_bank_id_t select_q;
  logic         in_sector_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_gate_q  <= 1'b0;
      servo_gate_q <= 1'b0;
      select_q     <= '0;
    end else begin
      read_gate_q  <= fmt_read_gate;
      servo_gate_q <= fmt_servo_gate;
      select_q     <= '{zone: fmt_zone, head: fmt_head};
    end
  end

  logic start;
  assign start = read_gate_q && !servo_gate_q && !in_sector_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_sector_q <= 1'b0;
    end else if (start || !read_gate_q) begin
      in_sector_q <= read_gate_q;
    end
  end

  // BANK CHOICE
  logic [           1:0] state_q         [SWR_BANKS];
  logic [           7:0] open_q          [SWR_BANKS];
  logic [ SWR_BANKS-1:0] match;
  logic [ SWR_BANKS-1:0] is_active;
  logic                  hit;
  logic [SWR_BANK_W-1:0] hit_bank;
  logic                  have_active;
  logic [SWR_BANK_W-1:0] active_bank;
  logic                  active_id_match;

  always_comb begin
    hit             = 1'b0;
    hit_bank        = '0;
    have_active     = 1'b0;
    active_bank     = '0;
    active_id_match = 1'b0;
    for (int b = SWR_BANKS - 1; b >= 0; b--) begin
      match[b]     = (state_q[b] == STATE_COMPLETE) && (bank_commit_id[b] == select_q);
      is_active[b] = (state_q[b] == STATE_ACTIVE);
      if (match[b]) begin
        hit      = 1'b1;
        hit_bank = SWR_BANK_W'(b);
      end
      if (is_active[b]) begin
        have_active     = 1'b1;
        active_bank     = SWR_BANK_W'(b);
        active_id_match = bank_commit_id[b] == select_q;
      end
    end
  end

  logic                  tag_valid;
  logic [SWR_BANK_W-1:0] tag;
  logic                  miss;

  always_comb begin
    if (hit) begin
      tag_valid = 1'b1;
      tag       = hit_bank;
      miss      = 1'b0;
    end else if (have_active) begin
      tag_valid = 1'b1;
      tag       = active_bank;
      miss      = !active_id_match;
    end else begin
      tag_valid = 1'b0;
      tag       = '0;
      miss      = 1'b1;
    end
  end

  // SECTOR FIELDS
  logic                  prev_valid_q;
  logic [SWR_BANK_W-1:0] prev_bank_q;
  logic [ SWR_SEQ_W-1:0] seq_q;
  logic                  load;
  logic                  snap_busy;
  logic                  snap_grant;

  assign load       = !prev_valid_q || (prev_bank_q != tag);
  assign snap_busy  = save_commit_busy[seq_q[0]];
  assign snap_grant = ctrl_commit_snap_en && !snap_busy;

  always_comb begin
    cfg_fe_sector = '0;
    if (start) begin
      cfg_fe_sector.start     = 1'b1;
      cfg_fe_sector.bank      = tag;
      cfg_fe_sector.bank_load = load;
      cfg_fe_sector.bank_miss = miss;
      cfg_fe_sector.seq       = seq_q;
      cfg_fe_sector.snap_en   = snap_grant;
    end
  end

  logic [ SWR_SEQ_W-1:0] cur_seq_q;
  logic [SWR_BANK_W-1:0] cur_bank_q;
  logic                  cur_load_q;
  logic                  cur_miss_q;
  logic                  cur_snap_q;
  logic                  started_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_valid_q <= 1'b0;
      prev_bank_q  <= '0;
      seq_q        <= '0;
      cur_seq_q    <= '0;
      cur_bank_q   <= '0;
      cur_load_q   <= 1'b0;
      cur_miss_q   <= 1'b0;
      cur_snap_q   <= 1'b0;
      started_q    <= 1'b0;
    end else if (start) begin
      prev_valid_q <= tag_valid;
      prev_bank_q  <= tag;
      seq_q        <= seq_q + 1'b1;
      cur_seq_q    <= seq_q;
      cur_bank_q   <= tag;
      cur_load_q   <= load;
      cur_miss_q   <= miss;
      cur_snap_q   <= snap_grant;
      started_q    <= 1'b1;
    end
  end

  assign commit_sector_cur = {
    14'd0,
    started_q,
    in_sector_q,
    1'b0,
    cur_snap_q,
    cur_miss_q,
    cur_load_q,
    2'd0,
    cur_bank_q,
    cur_seq_q
  };

  // COMMANDS
  logic cmd_touch;
  logic cmd_bad;
  logic cmd_done_complete;
  logic cmd_done_cancel;

  assign cmd_touch = apb_commit_cmd_valid && (apb_commit_cmd_complete || apb_commit_cmd_cancel);

  always_comb begin
    cmd_bad = 1'b0;
    if (cmd_touch) begin
      if (apb_commit_cmd_complete && apb_commit_cmd_cancel) begin
        cmd_bad = 1'b1;
      end else if (apb_commit_cmd_bank >= SWR_BANK_W'(SWR_BANKS)) begin
        cmd_bad = 1'b1;
      end else if (apb_commit_cmd_complete) begin
        cmd_bad = state_q[apb_commit_cmd_bank] != STATE_IDLE;
      end else begin
        // A cancel loses against the sector start that activates its bank.
        cmd_bad = (state_q[apb_commit_cmd_bank] != STATE_COMPLETE)
                  || (start && hit && (hit_bank == apb_commit_cmd_bank));
      end
    end
  end

  assign commit_apb_cmd_error = cmd_bad;
  assign cmd_done_complete    = cmd_touch && !cmd_bad && apb_commit_cmd_complete;
  assign cmd_done_cancel      = cmd_touch && !cmd_bad && apb_commit_cmd_cancel;

  // BANK WRITE PROTECTION
  always_comb begin
    commit_apb_bank_error = 1'b0;
    for (int b = 0; b < SWR_BANKS; b++) begin
      commit_bank_write_en[b] = apb_commit_bank_write[b] && (state_q[b] == STATE_IDLE);
      if (apb_commit_bank_write[b] && (state_q[b] != STATE_IDLE)) begin
        commit_apb_bank_error = 1'b1;
      end
    end
  end

  // CLOSE RETIREMENT
  // A close keeps its bank's count until the detector, the DDNP unit and the LTS
  // loop have all reported it, because the last two still adapt and snapshot the
  // bank's state after the close has left the detector.
  localparam int unsigned REPORTS = 3;
  localparam int unsigned PENDING_W = 4;  // reports trail the first by up to 9 cycles

  logic [  REPORTS-1:0]                                report_valid;
  logic [  REPORTS-1:0][SWR_BANK_W-1:0]                report_bank;
  logic [SWR_BANKS-1:0][   REPORTS-1:0]                report_now;
  logic [SWR_BANKS-1:0][   REPORTS-1:0][PENDING_W-1:0] pending_q;
  logic [SWR_BANKS-1:0]                                retire;

  assign report_valid = {lts_cfg_done.valid, ddnp_cfg_done.valid, det_cfg_close.valid};
  assign report_bank  = {lts_cfg_done.bank, ddnp_cfg_done.bank, det_cfg_close.bank};

  always_comb begin
    for (int b = 0; b < SWR_BANKS; b++) begin
      retire[b] = 1'b1;
      for (int u = 0; u < REPORTS; u++) begin
        report_now[b][u] = report_valid[u] && (report_bank[u] == SWR_BANK_W'(b));
        retire[b] = retire[b] && (report_now[b][u] || (pending_q[b][u] != '0));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      for (int b = 0; b < SWR_BANKS; b++) begin
        for (int u = 0; u < REPORTS; u++) begin
          if (report_now[b][u] || retire[b]) begin
            pending_q[b][u] <= pending_q[b][u] + PENDING_W'(report_now[b][u]) - PENDING_W'(retire[b]);
          end
        end
      end
    end
  end

  // STATES AND OPEN COUNTS
  logic [SWR_BANKS-1:0] drained;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < SWR_BANKS; b++) begin
        state_q[b] <= STATE_IDLE;
        open_q[b]  <= '0;
      end
    end else begin
      for (int b = 0; b < SWR_BANKS; b++) begin
        if (start && hit && (hit_bank == SWR_BANK_W'(b))) begin
          state_q[b] <= STATE_ACTIVE;
        end else if (start && hit && is_active[b]) begin
          state_q[b] <= STATE_DRAINING;
        end else if (drained[b]) begin
          state_q[b] <= STATE_IDLE;
        end else if (cmd_done_complete && (apb_commit_cmd_bank == SWR_BANK_W'(b))) begin
          state_q[b] <= STATE_COMPLETE;
        end else if (cmd_done_cancel && (apb_commit_cmd_bank == SWR_BANK_W'(b))) begin
          state_q[b] <= STATE_IDLE;
        end
        open_q[b] <= open_q[b] + 8'(start && (tag == SWR_BANK_W'(b))) - 8'(retire[b]);
      end
    end
  end

  always_comb begin
    for (int b = 0; b < SWR_BANKS; b++) begin
      drained[b]           = (state_q[b] == STATE_DRAINING) && (open_q[b] == '0);
      commit_bank_state[b] = state_q[b];
      commit_open_count[b] = open_q[b];
    end
  end

  // EVENTS
  assign commit_event_switch = start && hit;
  assign commit_event_idle   = |drained;
  assign commit_event_miss   = start && miss;
  assign commit_event_skip   = start && ctrl_commit_snap_en && snap_busy;

endmodule
