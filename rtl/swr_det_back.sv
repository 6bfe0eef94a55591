// Backward unit of one engine: traceback, reliability sweep and the reorder buffer.
module swr_det_back
  import swr_pkg::*;
  import swr_det_pkg::*;
(
    input  logic                                             clk,
    input  logic                                             rst_n,
    // jobs from the forward passes
    input  det_job_t                                         engine_back_job,
    // job register's next valid, slot and direction
    input  logic                                             engine_back_next_valid,
    input  logic                                             engine_back_next_slot,
    input  logic                                             engine_back_next_descending,
    // decision memory read port
    output logic                                             back_mem_rd_en,
    output logic     [DET_MEM_ADDR_W-1:0]                    back_mem_rd_addr,
    input  det_row_t                                         mem_back_rd_data,
    // merge side
    output logic     [               1:0]                    back_merge_ready,
    output logic     [               1:0][  DET_NBITS_W-1:0] back_merge_nbits,
    input  logic     [               1:0]                    merge_back_release,
    input  logic                                             merge_back_rd_half,
    input  logic     [               3:0]                    merge_back_rd_word,
    output logic     [     SWR_LANES-1:0][DET_REORDER_W-1:0] back_merge_rd_data,
    output logic                                             back_job_overrun
);

  localparam int unsigned LAST_STEP = DET_STEPS - 1;

  // JOB QUEUE
  // The two slots' passes end at least 96 cycles apart in normal operation, so
  // a second entry only covers a first window ending close behind another. A job
  // that finds the unit idle starts at once.
  det_job_t queue_q[2];
  logic [1:0] queue_valid_q;
  logic head_q;
  logic start;
  logic from_queue;
  det_job_t head_job;
  logic reading_q;
  det_job_t queue_d[2];
  logic [1:0] queue_valid_d;
  logic head_d;

  assign from_queue = queue_valid_q[head_q];
  assign head_job = from_queue ? queue_q[head_q] : engine_back_job;
  assign start = (from_queue || engine_back_job.valid) && !reading_q;

  always_comb begin
    queue_d       = queue_q;
    queue_valid_d = queue_valid_q;
    head_d        = head_q;
    if (engine_back_job.valid && !(start && !from_queue)) begin
      queue_d[head_q^from_queue]       = engine_back_job;
      queue_valid_d[head_q^from_queue] = 1'b1;
    end
    if (start && from_queue) begin
      queue_valid_d[head_q] = 1'b0;
      head_d = !head_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_valid_q <= '0;
      head_q        <= 1'b0;
      queue_q[0]    <= '0;
      queue_q[1]    <= '0;
    end else begin
      queue_valid_q <= queue_valid_d;
      head_q        <= head_d;
      queue_q[0]    <= queue_d[0];
      queue_q[1]    <= queue_d[1];
    end
  end

  assign back_job_overrun = engine_back_job.valid && (queue_valid_q == 2'b11);

  // ROW READS
  logic [DET_STEP_W-1:0] read_step_q;
  det_job_t read_job_q;
  logic reading_d;
  logic [DET_STEP_W-1:0] read_step_d;
  det_job_t read_job_d;

  always_comb begin
    reading_d   = reading_q;
    read_step_d = read_step_q;
    read_job_d  = read_job_q;
    if (start) begin
      reading_d   = 1'b1;
      read_step_d = DET_STEP_W'(LAST_STEP - 1);
      read_job_d  = head_job;
    end else if (reading_q) begin
      if (read_step_q == DET_STEP_W'(DET_ROW_STEP)) begin
        reading_d = 1'b0;
      end else begin
        read_step_d = read_step_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reading_q   <= 1'b0;
      read_step_q <= '0;
      read_job_q  <= '0;
    end else begin
      reading_q   <= reading_d;
      read_step_q <= read_step_d;
      read_job_q  <= read_job_d;
    end
  end

  logic [DET_STEP_W-1:0] issue_step;
  det_job_t issue_job;

  // The queue tracks validity on its own, and the read address is issued a cycle ahead
  logic unused_job_fields;
  assign unused_job_fields = ^{issue_job.valid, issue_job.descending};

  assign issue_step = start ? DET_STEP_W'(LAST_STEP) : read_step_q;
  assign issue_job = start ? head_job : read_job_q;

  // The read enable and address drive 25 macros, so they come straight from
  // registers loaded with the next cycle's issue. The job that enters next
  // cycle is taken from the engine's stage before its job register.
  logic start_next;
  logic from_queue_next;
  logic head_slot_next;
  logic head_descending_next;
  logic rd_en_q;
  logic [DET_MEM_ADDR_W-1:0] rd_addr_q;

  always_comb begin
    from_queue_next = queue_valid_d[head_d];
    head_slot_next = from_queue_next ? queue_d[head_d].slot : engine_back_next_slot;
    head_descending_next = from_queue_next ? queue_d[head_d].descending :
        engine_back_next_descending;
    start_next = (from_queue_next || engine_back_next_valid) && !reading_d;
  end

  // The row address is formed for each way the next issue can go, and the
  // start decisions only select, so the row arithmetic runs from registers.
  logic [DET_MEM_ADDR_W-1:0] rd_addr_d;

  always_comb begin
    rd_addr_d = det_row_addr(read_job_q.slot, read_job_q.descending, read_step_q);
    if (start_next) begin
      rd_addr_d = det_row_addr(head_slot_next, head_descending_next, DET_STEP_W'(LAST_STEP));
    end else if (start) begin
      rd_addr_d = det_row_addr(head_job.slot, head_job.descending, DET_STEP_W'(LAST_STEP - 1));
    end else if (reading_q && (read_step_q != DET_STEP_W'(DET_ROW_STEP))) begin
      rd_addr_d = det_row_addr(read_job_q.slot, read_job_q.descending, read_step_q - 1'b1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_en_q   <= 1'b0;
      rd_addr_q <= det_row_addr(1'b0, 1'b0, '0);
    end else begin
      rd_en_q   <= start_next || reading_d;
      rd_addr_q <= rd_addr_d;
    end
  end

  assign back_mem_rd_en   = rd_en_q;
  assign back_mem_rd_addr = rd_addr_q;

  // SWEEP
  logic proc_valid_q;
  logic proc_first_q;
  logic [DET_STEP_W-1:0] proc_step_q;
  logic proc_slot_q;
  logic [DET_NBITS_W-1:0] proc_nbits_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      proc_valid_q <= 1'b0;
      proc_first_q <= 1'b0;
      proc_step_q  <= '0;
      proc_slot_q  <= 1'b0;
      proc_nbits_q <= '0;
    end else begin
      proc_valid_q <= back_mem_rd_en;
      if (back_mem_rd_en) begin
        proc_first_q <= start;
        proc_step_q  <= issue_step;
        proc_slot_q  <= issue_job.slot;
        proc_nbits_q <= issue_job.nbits;
      end
    end
  end

  logic [SWR_STATES-1:0][DET_REL_W-1:0] rel_q;
  logic [3:0] ml_q;
  logic [3:0] trace_ml_q;  // ML state that the next row starts from
  logic [SWR_STATES-1:0][DET_REL_W-1:0] rel_in;
  logic [3:0] ml_in;
  logic [SWR_STATES-1:0][DET_REL_W-1:0] rel_d;
  logic [3:0] ml_d;

  function automatic det_rel_t rel_min(input det_rel_t a, input det_rel_t b);
    return (b < a) ? b : a;
  endfunction

  // The recursion is one cycle, so every state's new register is a shallow tree:
  // the moved values, the injected differences and the clear side by side.
  always_comb begin
    det_field_t ml_field;
    logic [3:0] older_state;
    logic [3:0] newer_state;

    rel_in = proc_first_q ? {SWR_STATES{det_rel_t'(DET_REL_MAX)}} : rel_q;
    ml_in = trace_ml_q;
    ml_field = mem_back_rd_data[ml_in];
    older_state = {~ml_field.winner[1], ml_field.older_bit, ml_in[3:2]};
    newer_state = {ml_field.newer_bit, ~ml_field.winner[0], ml_in[3:2]};
    ml_d = {ml_field.winner, ml_in[3:2]};

    for (int state = 0; state < SWR_STATES; state++) begin
      det_rel_t [3:0] arriving;
      det_rel_t moved;
      det_rel_t injected;

      // Move along the stored winners
      for (int low = 0; low < 4; low++) begin
        logic [3:0] from;
        from = 4'((state % 4) * 4 + low);
        arriving[low] = (mem_back_rd_data[from].winner == 2'(state / 4)) ? rel_in[from] :
            det_rel_t'(DET_REL_MAX);
      end
      moved = rel_min(rel_min(arriving[0], arriving[1]), rel_min(arriving[2], arriving[3]));

      // Inject both losers of the ML state
      injected = rel_min(
        (older_state == 4'(state)) ? ml_field.older_diff : det_rel_t'(DET_REL_MAX),
        (newer_state == 4'(state)) ? ml_field.newer_diff : det_rel_t'(DET_REL_MAX)
      );

      // Trace and clear
      rel_d[state] = (ml_d == 4'(state)) ? det_rel_t'(DET_REL_MAX) : rel_min(moved, injected);
    end
  end

  always_ff @(posedge clk) begin
    if (proc_valid_q) begin
      rel_q <= rel_d;
      ml_q  <= ml_d;
    end
  end

  // The trace takes the job's end state when its first row is read, so the
  // row's field select starts from a register. The state that the previous
  // row leaves behind then is not read again, and the output keeps it in ml_q.
  always_ff @(posedge clk) begin
    if (back_mem_rd_en && start) begin
      trace_ml_q <= issue_job.end_state;
    end else if (proc_valid_q) begin
      trace_ml_q <= ml_d;
    end
  end

  // OUTPUT STAGE
  logic out_valid_q;
  logic [DET_STEP_W-1:0] out_step_q;
  logic out_slot_q;
  logic [DET_NBITS_W-1:0] out_nbits_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_step_q  <= '0;
      out_slot_q  <= 1'b0;
      out_nbits_q <= '0;
    end else begin
      out_valid_q <= proc_valid_q;
      if (proc_valid_q) begin
        out_step_q  <= proc_step_q;
        out_slot_q  <= proc_slot_q;
        out_nbits_q <= proc_nbits_q;
      end
    end
  end

  logic [1:0][DET_REL_W-1:0] bit_rel;

  // Minimum over the states whose bit differs from the ML state's. Both halves
  // are reduced as trees from the registers, and the ML state only picks one.
  always_comb begin
    for (int age = 0; age < 2; age++) begin
      det_rel_t [1:0] half_min;
      for (int value = 0; value < 2; value++) begin
        det_rel_t [SWR_STATES/2-1:0] level;
        // index k of the half is the state with the bit inserted at 3 - age
        for (int k = 0; k < SWR_STATES / 2; k++) begin
          level[k] = rel_q[((k>>(3-age))<<(4-age))|(value<<(3-age))|(k%(1<<(3-age)))];
        end
        for (int width = SWR_STATES / 4; width >= 1; width = width / 2) begin
          for (int index = 0; index < width; index++) begin
            level[index] = rel_min(level[2*index], level[2*index+1]);
          end
        end
        half_min[value] = level[0];
      end
      bit_rel[age] = ml_q[3-age] ? half_min[0] : half_min[1];
    end
  end

  // REORDER BUFFER
  // Row n gives window bits 2n - 36 and 2n - 35 from bits 3 and 2 of the ML state.
  logic out_data;
  logic out_done;
  logic [6:0] out_bit;

  assign out_data = out_valid_q && (out_step_q <= DET_STEP_W'(DET_LAST_DATA_ROW));
  assign out_done = out_valid_q && (out_step_q == DET_STEP_W'(DET_ROW_STEP));
  assign out_bit  = 7'({out_step_q, 1'b0} - 8'd36);

  logic [1:0][SWR_WIN_BITS-1:0][DET_REORDER_W-1:0] reorder_q;

  always_ff @(posedge clk) begin
    if (out_data) begin
      reorder_q[out_slot_q][out_bit]      <= {ml_q[3], bit_rel[0]};
      reorder_q[out_slot_q][out_bit+7'd1] <= {ml_q[2], bit_rel[1]};
    end
  end

  logic [1:0] ready_q;
  logic [1:0][DET_NBITS_W-1:0] nbits_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= '0;
      nbits_q <= '0;
    end else begin
      for (int half = 0; half < 2; half++) begin
        if (merge_back_release[half]) begin
          ready_q[half] <= 1'b0;
        end
        if (out_done && (out_slot_q == 1'(half))) begin
          ready_q[half] <= 1'b1;
          nbits_q[half] <= out_nbits_q;
        end
      end
    end
  end

  assign back_merge_ready = ready_q;
  assign back_merge_nbits = nbits_q;

  for (genvar lane = 0; lane < SWR_LANES; lane++) begin : gen_read
    assign back_merge_rd_data[lane] = reorder_q[merge_back_rd_half][{merge_back_rd_word, 3'(lane)}];
  end

endmodule
