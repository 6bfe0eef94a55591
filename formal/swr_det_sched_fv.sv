// Formal harness of the window scheduler with four slots and six-step engine models.
module swr_det_sched_fv
  import swr_pkg::*;
  import swr_det_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       item_valid,
    input logic       item_window,
    input logic       item_close,
    input logic [3:0] stall
);

  localparam int unsigned SLOTS = 4;
  localparam int unsigned STEPS = 6;
  localparam int unsigned MAX_STALL = 3;  // parity cycles a window may wait for samples
  localparam int unsigned GAP = 4;  // cycles between items, as 16 between windows at full size
  localparam int unsigned LIFE = 2 * (STEPS + MAX_STALL);  // launch to last issue, at most
  localparam int unsigned WAIT_LIMIT = 2 * LIFE;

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

  // PARITY
  logic parity_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity_q <= 1'b0;
    end else begin
      parity_q <= !parity_q;
    end
  end

  // ITEMS
  // The framer gives windows consecutive slots and sends at most one item every
  // GAP cycles.
  logic [1:0] alloc_q;
  logic [3:0] since_item_q;
  det_item_t item;
  logic push;

  assign push = item_valid && rst_n;

  always_comb begin
    item            = '0;
    item.has_window = item_window;
    item.slot       = DET_SLOT_W'(alloc_q);
    item.has_close  = item_close;
  end

  always_comb begin
    if (item_valid) begin
      assume (item_window || item_close);
      assume (32'(since_item_q) >= GAP);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_q      <= '0;
      since_item_q <= 4'd15;
    end else begin
      if (push && item_window) begin
        alloc_q <= alloc_q + 1'b1;
      end
      if (push) begin
        since_item_q <= 4'd1;
      end else if (since_item_q != 4'd15) begin
        since_item_q <= since_item_q + 1'b1;
      end
    end
  end

  // SCHEDULER
  logic [SLOTS-1:0] busy;
  logic [SLOTS-1:0] launch;
  logic [SLOTS-1:0] head_window;
  det_win_t win;
  logic merge_valid;
  det_item_t merge_item;
  logic full;

  swr_det_sched #(
      .SLOTS  (SLOTS),
      .DEPTH  (4),
      .DEPTH_W(2)
  ) u_sched (
      .clk              (clk),
      .rst_n            (rst_n),
      .parity           (parity_q),
      .framer_item_valid(push),
      .framer_item      (item),
      .engine_busy      (busy),
      .sched_launch     (launch),
      .sched_head_window(head_window),
      .sched_win        (win),
      .sched_merge_valid(merge_valid),
      .sched_merge_item (merge_item),
      .sched_full       (full)
  );

  // ENGINE MODELS
  // A slot issues one step on each cycle of its parity, the launch cycle
  // included, unless it waits for samples, which it may do MAX_STALL times.
  logic [SLOTS-1:0][2:0] left_q;
  logic [SLOTS-1:0][1:0] stalls_q;
  logic [SLOTS-1:0][4:0] age_q;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_engine
    localparam logic SLOT_PARITY = slot >= SLOTS / 2;
    logic active;
    logic waits;
    logic issues;

    assign busy[slot] = left_q[slot] != '0;
    assign active = busy[slot] || launch[slot];
    assign waits = stall[slot] && (launch[slot] || (stalls_q[slot] != '0));
    assign issues = active && (parity_q == SLOT_PARITY) && !waits;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        left_q[slot]   <= '0;
        stalls_q[slot] <= '0;
        age_q[slot]    <= '0;
      end else begin
        if (launch[slot]) begin
          left_q[slot]   <= 3'(STEPS) - 3'(issues);
          stalls_q[slot] <= 2'(MAX_STALL) - 2'(waits);
          age_q[slot]    <= 5'd1;
        end else begin
          if (issues) begin
            left_q[slot] <= left_q[slot] - 1'b1;
          end
          if (active && (parity_q == SLOT_PARITY) && waits) begin
            stalls_q[slot] <= stalls_q[slot] - 1'b1;
          end
          age_q[slot] <= busy[slot] ? age_q[slot] + 1'b1 : '0;
        end
      end
    end
  end

  // ORDER AND COUNTS
  logic [1:0] next_launch_q;
  logic [3:0] outstanding_q;  // windows pushed and not yet launched
  logic [5:0] waiting_q;
  logic any_launch;

  assign any_launch = launch != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_launch_q <= '0;
      outstanding_q <= '0;
      waiting_q     <= '0;
    end else begin
      if (any_launch) begin
        next_launch_q <= next_launch_q + 1'b1;
      end
      outstanding_q <= outstanding_q + 4'(push && item_window) - 4'(any_launch);
      if ((outstanding_q != '0) && !any_launch) begin
        waiting_q <= (waiting_q != '1) ? waiting_q + 1'b1 : waiting_q;
      end else begin
        waiting_q <= '0;
      end
    end
  end

  // PROPERTIES
  always_ff @(posedge clk) begin
    if (rst_n && !init) begin
      never_onto_busy_slot_a : assert ((launch & busy) == '0);
      launch_in_order_a : assert (!any_launch || (launch == (SLOTS'(1) << next_launch_q)));
      launch_once_a : assert (!any_launch || (outstanding_q != '0));
      outstanding_bounded_a : assert (32'(outstanding_q) <= 4);
      launched_in_time_a : assert (32'(waiting_q) < WAIT_LIMIT);
      no_queue_overflow_a : assert (!(push && full));
      merge_follows_launch_a : assert (!any_launch || (merge_valid && merge_item.has_window));
    end
  end

  // An engine launches the head's window on its own when the slot is free on
  // its parity, which must be exactly the scheduler's launch.
  for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_complete
    localparam logic SLOT_PARITY = slot >= SLOTS / 2;

    always_ff @(posedge clk) begin
      if (rst_n && !init) begin
        window_completes_a : assert (32'(age_q[slot]) <= LIFE);
        engine_launch_matches_a :
        assert (launch[slot] == (head_window[slot] && (parity_q == SLOT_PARITY) && !busy[slot]));
      end
    end
  end

  // The wide item fields are constant in this harness
  logic unused_win;
  assign unused_win = ^win;

endmodule
