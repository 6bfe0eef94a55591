// Formal harness of the commit controller with free formatter, APB, close and done inputs.
module swr_cfg_commit_fv
  import swr_pkg::*;
(
  input logic                         clk,
  input logic                         rst_n,
  input logic                         fmt_read_gate,
  input logic                         fmt_servo_gate,
  input logic [SWR_HEAD_W-1:0]        fmt_head,
  input logic [SWR_ZONE_W-1:0]        fmt_zone,
  input swr_bank_id_t [SWR_BANKS-1:0] bank_id,
  input logic                         cmd_valid,
  input logic [SWR_BANK_W-1:0]        cmd_bank,
  input logic                         cmd_complete,
  input logic                         cmd_cancel,
  input logic [SWR_BANKS-1:0]         bank_write,
  input swr_close_t                   close,
  input swr_close_t                   ddnp_done,
  input swr_close_t                   lts_done,
  input logic                         snap_en,
  input logic [1:0]                   save_busy
);

  localparam logic [1:0] STATE_IDLE = 2'd0;
  localparam logic [1:0] STATE_COMPLETE = 2'd1;
  localparam logic [1:0] STATE_ACTIVE = 2'd2;
  localparam logic [1:0] STATE_DRAINING = 2'd3;

  logic                      cmd_error;
  logic                      bank_error;
  logic [SWR_BANKS-1:0]      write_en;
  swr_sector_t               sector;
  logic [SWR_BANKS-1:0][1:0] state;
  logic [SWR_BANKS-1:0][7:0] open;
  logic [31:0]               sector_cur;
  logic                      event_switch;
  logic                      event_idle;
  logic                      event_miss;
  logic                      event_skip;

  swr_cfg_commit u_commit (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .fmt_read_gate           (fmt_read_gate),
    .fmt_servo_gate          (fmt_servo_gate),
    .fmt_head                (fmt_head),
    .fmt_zone                (fmt_zone),
    .bank_commit_id          (bank_id),
    .apb_commit_cmd_valid    (cmd_valid),
    .apb_commit_cmd_bank     (cmd_bank),
    .apb_commit_cmd_complete (cmd_complete),
    .apb_commit_cmd_cancel   (cmd_cancel),
    .apb_commit_bank_write   (bank_write),
    .commit_apb_cmd_error    (cmd_error),
    .commit_apb_bank_error   (bank_error),
    .commit_bank_write_en    (write_en),
    .det_cfg_close           (close),
    .ddnp_cfg_done           (ddnp_done),
    .lts_cfg_done            (lts_done),
    .ctrl_commit_snap_en     (snap_en),
    .save_commit_busy        (save_busy),
    .cfg_fe_sector           (sector),
    .commit_bank_state       (state),
    .commit_open_count       (open),
    .commit_sector_cur       (sector_cur),
    .commit_event_switch     (event_switch),
    .commit_event_idle       (event_idle),
    .commit_event_miss       (event_miss),
    .commit_event_skip       (event_skip)
  );

  // RESET AT THE START
  logic init = 1'b1;

  always_ff @(posedge clk) begin
    init <= 1'b0;
  end

  always_comb begin
    if (init) begin
      assume (!rst_n);
    end
  end

  // ENVIRONMENT
  // Each report source names a bank with an open sector, possibly the one that
  // starts now.
  localparam int unsigned SOURCES = 3;

  swr_close_t [SOURCES-1:0] report;

  assign report = {lts_done, ddnp_done, close};

  always_comb begin
    for (int u = 0; u < SOURCES; u++) begin
      if (report[u].valid) begin
        assume (report[u].bank < 2'd3);
        assume ((open[report[u].bank] != '0) || (sector.start && (sector.bank == report[u].bank)));
      end
    end
  end

`ifdef SWR_FV_JOIN
  // In the join check each source reports only sectors it still owes, and no
  // source trails another by more than nine closes of a bank.
  logic [SWR_BANKS-1:0][SOURCES-1:0][7:0] owed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed <= '0;
    end else begin
      for (int b = 0; b < SWR_BANKS; b++) begin
        for (int u = 0; u < SOURCES; u++) begin
          owed[b][u] <= owed[b][u] + 8'(sector.start && (sector.bank == 2'(b)))
                        - 8'(report[u].valid && (report[u].bank == 2'(b)));
        end
      end
    end
  end

  always_comb begin
    for (int u = 0; u < SOURCES; u++) begin
      if (report[u].valid) begin
        assume ((owed[report[u].bank][u] != '0)
                || (sector.start && (sector.bank == report[u].bank)));
      end
    end
    for (int b = 0; b < SWR_BANKS; b++) begin
      for (int u = 0; u < SOURCES; u++) begin
        for (int v = 0; v < SOURCES; v++) begin
          assume (owed[b][u] <= owed[b][v] + 8'd9);
        end
      end
    end
  end
`endif

  // REFERENCE DECISION
  swr_bank_id_t              select_q;
  logic [SWR_BANKS-1:0]      hit_mask;
  logic                      any_hit;
  logic [SWR_BANK_W-1:0]     lowest_match;

  always_ff @(posedge clk) begin
    select_q <= '{zone: fmt_zone, head: fmt_head};
  end

  always_comb begin
    any_hit   = 1'b0;
    lowest_match = '0;
    for (int b = SWR_BANKS - 1; b >= 0; b--) begin
      hit_mask[b] = (state[b] == STATE_COMPLETE) && (bank_id[b] == select_q);
      if (hit_mask[b]) begin
        any_hit   = 1'b1;
        lowest_match = 2'(b);
      end
    end
  end

  // HISTORY
  logic                      past_valid;
  logic                      switch_q;
  logic [SWR_BANK_W-1:0]     switch_bank_q;
  logic [SWR_BANKS-1:0]      drain_open_q;
  logic [SWR_BANKS-1:0]      complete_q;
  logic [SWR_BANKS-1:0]      cancel_ok_q;
  logic [SWR_BANKS-1:0]      activated_q;

  always_ff @(posedge clk) begin
    past_valid    <= rst_n;
    switch_q      <= sector.start && any_hit;
    switch_bank_q <= lowest_match;
    for (int b = 0; b < SWR_BANKS; b++) begin
      drain_open_q[b] <= (state[b] == STATE_DRAINING) && (open[b] != '0);
      complete_q[b]   <= state[b] == STATE_COMPLETE;
      cancel_ok_q[b]  <= cmd_valid && cmd_cancel && !cmd_error && (cmd_bank == 2'(b));
      activated_q[b]  <= sector.start && any_hit && (lowest_match == 2'(b));
    end
  end

  // PROPERTIES
  logic [SWR_BANKS-1:0] active;

  always_comb begin
    for (int b = 0; b < SWR_BANKS; b++) begin
      active[b] = state[b] == STATE_ACTIVE;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && past_valid) begin
      // at most one active bank
      assert ((active & (active - 1'b1)) == '0);

      for (int b = 0; b < SWR_BANKS; b++) begin
        // no write reaches a complete, active or draining bank
        assert (!(write_en[b] && (state[b] != STATE_IDLE)));

        // a draining bank with open sectors never becomes idle
        assert (!(drain_open_q[b] && (state[b] == STATE_IDLE)));

`ifdef SWR_FV_JOIN
        // a close stays counted until every source has reported it
        for (int u = 0; u < SOURCES; u++) begin
          assert (open[b] >= owed[b][u]);
        end
`endif

        // a complete bank leaves only by activation or an accepted cancel
        assert (!(complete_q[b] && (state[b] != STATE_COMPLETE) && !activated_q[b]
                  && !cancel_ok_q[b]));
      end

      // no switch is lost
      assert (!switch_q || (state[switch_bank_q] == STATE_ACTIVE));

      // the decision takes the first matching complete bank
      assert (!(sector.start && any_hit) || (sector.bank == lowest_match));

      // a cancel meeting the start that activates its bank is refused
      assert (!(cmd_valid && cmd_cancel && !cmd_complete && sector.start && any_hit
                && (lowest_match == cmd_bank)) || cmd_error);
    end
  end

endmodule
