// Detector engine: two window slots on one radix-4 ACS, decision memory and backward unit.
module swr_det_engine
  import swr_pkg::*;
  import swr_det_pkg::*;
(
    input  logic                                                            clk,
    input  logic                                                            rst_n,
    input  logic                                                            parity,
    // queue head of the scheduler, index 0 for slot A
    input  logic        [          1:0]                                     sched_head_window,
    input  det_win_t                                                        sched_win,
    output logic        [          1:0]                                     engine_busy,
    // slot buffers and progress from the framer
    input  logic        [          1:0][      DET_POS-1:0]                  framer_slot_mask,
    input  logic        [  DET_POS-1:0][    DET_SMP_W-1:0]                  framer_slot_data,
    input  logic        [          1:0][              1:0][  DET_POS_W-1:0] framer_fill,
    input  logic        [          1:0][              1:0]                  framer_closed,
    input  logic        [          1:0][              1:0][DET_NBITS_W-1:0] framer_nbits,
    // branch-metric lane
    output swr_bm_req_t                                                     det_ddnp_bm_req,
    input  swr_bm_set_t                                                     ddnp_det_bm,
    // merge side
    output logic        [          1:0]                                     back_merge_ready,
    output logic        [          1:0][  DET_NBITS_W-1:0]                  back_merge_nbits,
    input  logic        [          1:0]                                     merge_back_release,
    input  logic                                                            merge_back_rd_half,
    input  logic        [          3:0]                                     merge_back_rd_word,
    output logic        [SWR_LANES-1:0][DET_REORDER_W-1:0]                  back_merge_rd_data,
    output logic                                                            back_job_overrun
);

  localparam int unsigned LAST_STEP = DET_STEPS - 1;
  localparam int unsigned TAG_STAGES = SWR_BM_LAT + 1;

  typedef struct packed {
    logic                      valid;
    logic                      slot;
    logic                      start;        // first step, metrics from the start values
    logic                      known_state;  // window 0 starts from a known state
    logic [3:0]                start_state;
    logic                      last;
    logic                      descending;
    logic                      phase;
    logic                      row_en;
    logic [3:0]                shift;
    logic [DET_MEM_ADDR_W-1:0] addr;
  } tag_t;

  // SLOT STATE
  logic [1:0] issuing_q;
  logic [1:0][DET_STEP_W-1:0] step_q;
  det_win_t win_q[2];
  logic [1:0] descending_q;
  det_pm_set_t pm_q[2];
  logic [1:0] started_q;  // first step of the slot's window issued

  // SLOT BUFFERS
  logic [1:0][3:0][DET_SMP_W-1:0] slot_y;
  logic [1:0][1:0][3:0][DET_SMP_W-1:0] slot_start_y;

  for (genvar slot = 0; slot < 2; slot++) begin : gen_slot
    swr_det_slotbuf u_slotbuf (
        .clk                (clk),
        .framer_slot_mask   (framer_slot_mask[slot]),
        .framer_slot_data   (framer_slot_data),
        .engine_slot_step   (step_q[slot]),
        .slot_engine_y      (slot_y[slot]),
        .slot_engine_start_y(slot_start_y[slot])
    );
  end

  // ISSUE
  // A launch comes late from the scheduler, so the request is formed both for
  // the slot's running window and for a window launched now, and the launch
  // only selects. A launched window starts at one of two fixed steps, which
  // the slot buffer reads at fixed places.
  // A step's samples are at positions 2 step to 2 step + 3, and need holds
  // those positions plus one, the fill at which each has arrived.
  typedef logic [3:0][DET_POS_W:0] need_t;

  function automatic need_t step_need(input logic [DET_STEP_W-1:0] step);
    need_t need;
    for (int index = 0; index < 4; index++) begin
      need[index] = 9'({step, 1'b0}) + 9'(index) + 9'd1;
    end
    return need;
  endfunction

  function automatic swr_bm_req_t bm_request(
      input logic valid, input logic [SWR_BANK_W-1:0] bank, input need_t need,
      input logic [DET_POS_W-1:0] fill, input logic closed, input logic [3:0][DET_SMP_W-1:0] y);
    // Request with the samples that have arrived, zero-information for the
    // rest and for erased samples
    swr_bm_req_t request;
    logic [3:0] arrived;
    logic [3:0] erased;
    request       = '0;
    request.valid = valid;
    request.bank  = bank;
    for (int index = 0; index < 4; index++) begin
      arrived[index] = need[index] <= {1'b0, fill};
      erased[index]  = arrived[index] && y[index][SWR_Y_W];
      if (arrived[index] && !erased[index]) begin
        request.y[index] = y[index][SWR_Y_W-1:0];
      end
    end
    for (int index = 0; index < 2; index++) begin
      request.zero_info[index] = (closed && !arrived[index+2]) || erased[index+2];
    end
    return request;
  endfunction

  function automatic logic step_ready(input logic [DET_POS_W:0] last_need,
                                      input logic [DET_POS_W-1:0] fill, input logic closed);
    return closed || ({1'b0, fill} >= last_need);
  endfunction

  // NEXT ISSUE
  // Only the issuing slot's registers change in a cycle, so the step of the
  // slot whose turn comes next is copied a cycle ahead with the fills its
  // samples need, and its fill is picked by a registered one-hot select.
  logic [DET_STEP_W-1:0] run_step_q;
  logic run_issuing_q;
  need_t run_need_q;
  logic [1:0][1:0] run_pick_q;  // slot and phase of the fill

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_step_q    <= '0;
      run_issuing_q <= 1'b0;
      run_need_q    <= step_need('0);
      run_pick_q    <= 4'b0001;
    end else begin
      run_step_q    <= step_q[!parity];
      run_issuing_q <= issuing_q[!parity];
      run_need_q    <= step_need(step_q[!parity]);
      run_pick_q    <= '0;
      run_pick_q[!parity][win_q[!parity].phase] <= 1'b1;
    end
  end

  logic issue_slot;
  logic launch_now;
  logic [DET_STEP_W-1:0] run_step;
  logic run_phase;
  need_t launch_need;
  logic [DET_POS_W-1:0] run_fill;
  logic run_closed;
  logic run_issue;
  logic [DET_STEP_W-1:0] launch_step;
  logic [DET_POS_W-1:0] launch_fill;
  logic launch_closed;
  logic launch_issue;
  logic [3:0] issue_shift;
  logic issue_phase;
  logic [DET_STEP_W-1:0] issue_step;
  logic [DET_STEP_W-1:0] issue_step_next;
  logic issue_descending;
  logic issue;
  swr_bm_req_t request_d;

  assign issue_slot = parity;
  // The scheduler launches the head's window when the slot is free on its
  // parity, and the issuing slot is always the one on the parity.
  assign launch_now = sched_head_window[issue_slot] && !issuing_q[issue_slot];

  assign run_step   = run_step_q;
  assign run_phase  = win_q[issue_slot].phase;
  assign run_issue  = run_issuing_q && step_ready(run_need_q[3], run_fill, run_closed);

  always_comb begin
    run_fill   = '0;
    run_closed = 1'b0;
    for (int slot = 0; slot < 2; slot++) begin
      for (int phase = 0; phase < 2; phase++) begin
        if (run_pick_q[slot][phase]) begin
          run_fill   = run_fill | framer_fill[slot][phase];
          run_closed = run_closed | framer_closed[slot][phase];
        end
      end
    end
  end

  assign launch_step = sched_win.first ? DET_STEP_W'(DET_FIRST_STEP) : '0;
  assign launch_need = step_need(launch_step);
  assign launch_fill = framer_fill[issue_slot][sched_win.phase];
  assign launch_closed = framer_closed[issue_slot][sched_win.phase];
  assign launch_issue = step_ready(launch_need[3], launch_fill, launch_closed);

  assign issue = launch_now ? launch_issue : run_issue;
  assign issue_shift = launch_now ? sched_win.llr_shift : win_q[issue_slot].llr_shift;
  assign issue_phase = launch_now ? sched_win.phase : run_phase;
  assign issue_step = launch_now ? launch_step : run_step;
  assign issue_step_next = launch_now ? launch_step + 1'b1 : run_step + 1'b1;
  assign issue_descending = launch_now ? !descending_q[issue_slot] : descending_q[issue_slot];

  always_comb begin
    if (launch_now) begin
      request_d = bm_request(
        launch_issue,
        sched_win.bank,
        launch_need,
        launch_fill,
        launch_closed,
        slot_start_y[issue_slot][sched_win.first]
      );
    end else begin
      request_d = bm_request(run_issue, win_q[issue_slot].bank, run_need_q, run_fill, run_closed,
                             slot_y[issue_slot]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_ddnp_bm_req <= '0;
    end else begin
      det_ddnp_bm_req <= request_d;
    end
  end

  // TAG PIPELINE
  tag_t tag_d;
  tag_t tag_q[TAG_STAGES];
  // Each stage reads only the tag fields it needs
  /* verilator lint_off UNUSEDSIGNAL */
  tag_t add_tag_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic select_row_q;
  logic [3:0] select_shift_q;
  logic [DET_MEM_ADDR_W-1:0] select_addr_q;
  logic row_valid_q;
  logic [DET_MEM_ADDR_W-1:0] row_addr_q;

  always_comb begin
    tag_d = '0;
    tag_d.valid = issue;
    tag_d.slot = issue_slot;
    tag_d.start = launch_now || !started_q[issue_slot];
    tag_d.known_state = launch_now ? sched_win.first : win_q[issue_slot].first;
    tag_d.start_state = launch_now ? sched_win.start_state : win_q[issue_slot].start_state;
    tag_d.last = !launch_now && (run_step == DET_STEP_W'(LAST_STEP));
    tag_d.descending = issue_descending;
    tag_d.phase = issue_phase;
    tag_d.row_en = !launch_now && (run_step >= DET_STEP_W'(DET_ROW_STEP));
    tag_d.shift = issue_shift;
    tag_d.addr = launch_now ? det_row_addr(issue_slot, issue_descending, launch_step) :
        det_row_addr(issue_slot, issue_descending, run_step);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < TAG_STAGES; stage++) begin
        tag_q[stage] <= '0;
      end
      add_tag_q    <= '0;
      select_row_q   <= 1'b0;
      select_shift_q <= '0;
      select_addr_q  <= '0;
      row_valid_q  <= 1'b0;
      row_addr_q   <= '0;
    end else begin
      tag_q[0] <= tag_d;
      for (int stage = 1; stage < TAG_STAGES; stage++) begin
        tag_q[stage] <= tag_q[stage-1];
      end
      add_tag_q      <= tag_q[TAG_STAGES-1];
      select_row_q   <= add_tag_q.valid && add_tag_q.row_en;
      select_shift_q <= add_tag_q.shift;
      select_addr_q  <= add_tag_q.addr;
      row_valid_q    <= select_row_q;
      row_addr_q     <= select_addr_q;
    end
  end

  // Start metrics of a window enter at its first add, so a window can launch
  // while the slot's previous window still has steps in the pipeline.
  /* verilator lint_off UNUSEDSIGNAL */
  tag_t add_stage;
  /* verilator lint_on UNUSEDSIGNAL */
  det_pm_set_t add_pm;

  assign add_stage = tag_q[TAG_STAGES-1];

  always_comb begin
    add_pm = pm_q[add_stage.slot];
    if (add_stage.start) begin
      for (int state = 0; state < SWR_STATES; state++) begin
        add_pm[state] = (add_stage.known_state && (4'(state) != add_stage.start_state)) ?
            det_pm_t'(DET_PENALTY) : '0;
      end
    end
  end

  // ACS
  det_pm_set_t select_pm;
  det_pm_set_t held_pm;
  det_row_t row;

  swr_det_acs u_acs (
      .clk               (clk),
      .add_en            (tag_q[TAG_STAGES-1].valid),
      .engine_acs_pm     (add_pm),
      .ddnp_det_bm       (ddnp_det_bm),
      .select_en         (add_tag_q.valid),
      .acs_engine_pm     (select_pm),
      .acs_engine_held_pm(held_pm),
      .diff_en           (select_row_q),
      .engine_acs_shift  (select_shift_q),
      .acs_engine_row    (row)
  );

  // SLOT REGISTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issuing_q    <= '0;
      started_q    <= '0;
      step_q       <= '0;
      win_q[0]     <= '0;
      win_q[1]     <= '0;
      descending_q <= '0;
      pm_q[0]      <= '0;
      pm_q[1]      <= '0;
    end else begin
      if (launch_now) begin
        issuing_q[issue_slot]    <= 1'b1;
        started_q[issue_slot]    <= 1'b0;
        win_q[issue_slot]        <= sched_win;
        descending_q[issue_slot] <= issue_descending;
        step_q[issue_slot]       <= issue_step;
      end
      if (issue) begin
        started_q[issue_slot] <= 1'b1;
        step_q[issue_slot] <= issue_step_next;
        if (tag_d.last) begin
          issuing_q[issue_slot] <= 1'b0;
        end
      end
      if (add_tag_q.valid) begin
        pm_q[add_tag_q.slot] <= select_pm;
      end
    end
  end

  // A slot takes its next window once its last step has read the slot buffer
  assign engine_busy = issuing_q;

  // BEST END STATE
  // Two stages of four-way modulo minimum, the lowest state winning ties.
  logic end_valid_q;
  logic end_slot_q;
  logic end_descending_q;
  logic end_phase_q;
  logic best_valid_q;
  logic [3:0][DET_PM_W-1:0] best_pm_q;
  logic [3:0][3:0] best_state_q;
  det_job_t best_job_q;
  det_job_t job_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_valid_q      <= 1'b0;
      end_slot_q       <= 1'b0;
      end_descending_q <= 1'b0;
      end_phase_q      <= 1'b0;
    end else begin
      end_valid_q <= add_tag_q.valid && add_tag_q.last;
      if (add_tag_q.valid && add_tag_q.last) begin
        end_slot_q       <= add_tag_q.slot;
        end_descending_q <= add_tag_q.descending;
        end_phase_q      <= add_tag_q.phase;
      end
    end
  end

  function automatic logic [3:0] best_of_four(input logic [3:0][DET_PM_W-1:0] value);
    logic [1:0] low;
    logic [1:0] high;
    low  = det_pm_less(value[1], value[0]) ? 2'd1 : 2'd0;
    high = det_pm_less(value[3], value[2]) ? 2'd3 : 2'd2;
    return {2'b00, det_pm_less(value[high], value[low]) ? high : low};
  endfunction

  logic [3:0][DET_PM_W-1:0] group_pm;
  logic [3:0][3:0] group_state;

  // The ACS still holds the metrics of the last compare-select in the cycle
  // after it, which are those of the ending slot, so no slot select is needed.
  always_comb begin
    for (int group = 0; group < 4; group++) begin
      logic [1:0] pick;
      pick = best_of_four(held_pm[group*4+:4]) [1:0];
      group_pm[group] = held_pm[group*4+32'(pick)];
      group_state[group] = {2'(group), pick};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      best_valid_q <= 1'b0;
      best_pm_q    <= '0;
      best_state_q <= '0;
      best_job_q   <= '0;
      job_q        <= '0;
    end else begin
      best_valid_q <= end_valid_q;
      if (end_valid_q) begin
        best_pm_q             <= group_pm;
        best_state_q          <= group_state;
        best_job_q.slot       <= end_slot_q;
        best_job_q.descending <= end_descending_q;
        best_job_q.nbits      <= framer_nbits[end_slot_q][end_phase_q];
      end
      job_q       <= best_job_q;
      job_q.valid <= best_valid_q;
      if (best_valid_q) begin
        job_q.end_state <= best_state_q[best_of_four(best_pm_q) [1:0]];
      end
    end
  end

  // DECISION MEMORY
  logic mem_rd_en;
  logic [DET_MEM_ADDR_W-1:0] mem_rd_addr;
  logic [DET_ROW_W-1:0] mem_rd_data;

  swr_ram_1r1w #(
      .DEPTH(DET_MEM_ROWS),
      .WIDTH(DET_ROW_W)
  ) u_decisions (
      .clk    (clk),
      .wr_en  (row_valid_q),
      .wr_addr(row_addr_q),
      .wr_data(row),
      .rd_en  (mem_rd_en),
      .rd_addr(mem_rd_addr),
      .rd_data(mem_rd_data)
  );

  // BACKWARD UNIT
  swr_det_back u_back (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .engine_back_job            (job_q),
      .engine_back_next_valid     (best_valid_q),
      .engine_back_next_slot      (best_job_q.slot),
      .engine_back_next_descending(best_job_q.descending),
      .back_mem_rd_en             (mem_rd_en),
      .back_mem_rd_addr           (mem_rd_addr),
      .mem_back_rd_data           (mem_rd_data),
      .back_merge_ready           (back_merge_ready),
      .back_merge_nbits           (back_merge_nbits),
      .merge_back_release         (merge_back_release),
      .merge_back_rd_half         (merge_back_rd_half),
      .merge_back_rd_word         (merge_back_rd_word),
      .back_merge_rd_data         (back_merge_rd_data),
      .back_job_overrun           (back_job_overrun)
  );

endmodule
