// Window scheduler: launches windows in index order on their slot's parity once the slot is free.
module swr_det_sched
  import swr_pkg::*;
  import swr_det_pkg::*;
#(
    parameter int unsigned SLOTS   = DET_SLOTS,
    parameter int unsigned DEPTH   = 4,
    parameter int unsigned DEPTH_W = 2
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  parity,
    input  logic                  framer_item_valid,
    input  det_item_t             framer_item,
    input  logic      [SLOTS-1:0] engine_busy,
    output logic      [SLOTS-1:0] sched_launch,
    output logic      [SLOTS-1:0] sched_head_window,
    output det_win_t              sched_win,
    output logic                  sched_merge_valid,
    output det_item_t             sched_merge_item,
    output logic                  sched_full
);

  // ITEM QUEUE
  det_item_t queue_q[DEPTH];
  logic [DEPTH_W-1:0] write_ptr_q;
  logic [DEPTH_W-1:0] read_ptr_q;
  logic [DEPTH_W:0] count_q;
  logic push;
  logic pop;
  logic [DEPTH_W-1:0] read_ptr_next;

  assign sched_full = count_q == (DEPTH_W + 1)'(DEPTH);
  assign push = framer_item_valid && !sched_full;

  always_ff @(posedge clk) begin
    if (push) begin
      queue_q[write_ptr_q] <= framer_item;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= (32'(write_ptr_q) == DEPTH - 1) ? '0 : write_ptr_q + 1'b1;
      end
      read_ptr_q <= read_ptr_next;
      count_q <= count_q + (DEPTH_W + 1)'(push) - (DEPTH_W + 1)'(pop);
    end
  end

  // HEAD REGISTER
  // The head entry is kept in a register of its own, written with the entry
  // that the read pointer will point at, so the launch starts from a register
  // and not from the queue's read select. When the queue runs empty, the
  // register takes the framer's item whether it is pushed or not, which keeps
  // the late push off the select. An empty queue's head is never read.
  det_item_t head_q;
  logic empty_next;

  always_comb begin
    read_ptr_next = read_ptr_q;
    if (pop) begin
      read_ptr_next = (32'(read_ptr_q) == DEPTH - 1) ? '0 : read_ptr_q + 1'b1;
    end
  end

  assign empty_next = (count_q == '0) || ((count_q == (DEPTH_W + 1)'(1)) && pop);

  always_ff @(posedge clk) begin
    if (empty_next) begin
      head_q <= framer_item;
    end else begin
      head_q <= queue_q[read_ptr_next];
    end
  end

  // LAUNCH
  // The busy flags are padded to every slot number, so a read never passes their end.
  localparam int unsigned SLOT_NUMBERS = 1 << DET_SLOT_W;

  logic head_valid;
  logic head_parity;
  logic slot_free;
  logic [SLOT_NUMBERS-1:0] busy_padded;

  assign head_valid  = count_q != '0;
  assign head_parity = 32'(head_q.slot) >= SLOTS / 2;
  assign busy_padded = SLOT_NUMBERS'(engine_busy);
  assign slot_free   = !busy_padded[head_q.slot];
  assign pop         = head_valid && (!head_q.has_window || ((head_parity == parity) && slot_free));

  always_comb begin
    sched_launch = '0;
    if (pop && head_q.has_window) begin
      sched_launch[head_q.slot] = 1'b1;
    end
  end

  // The head holds a window for the slot. An engine launches it on the slot's
  // parity when the slot is free, exactly as sched_launch says, without the
  // path through the other slots' busy flags.
  always_comb begin
    sched_head_window = '0;
    if (head_valid && head_q.has_window) begin
      sched_head_window[head_q.slot] = 1'b1;
    end
  end

  assign sched_win         = head_q.win;
  assign sched_merge_valid = pop;
  assign sched_merge_item  = head_q;

endmodule
