// Windowed radix-4 soft-output Viterbi detector with six two-slot engines.
module swr_det
  import swr_pkg::*;
  import swr_det_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  swr_banks_t                      cfg_banks,
    input  swr_y_word_t                     eq_det_word,
    input  swr_sync_pos_t                   itr_det_sync,
    output swr_bm_req_t   [SWR_ENGINES-1:0] det_ddnp_bm_req,
    input  swr_bm_set_t   [SWR_ENGINES-1:0] ddnp_det_bm,
    output swr_dec_word_t                   det_dec_word,
    output swr_det_rel_t                    det_mon_rel,
    output swr_close_t                      det_cfg_close
);

  // SLOT PARITY
  logic parity_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity_q <= 1'b0;
    end else begin
      parity_q <= !parity_q;
    end
  end

  // FRAMER
  logic [DET_SLOTS-1:0][DET_POS-1:0] framer_slot_mask;
  logic [DET_POS-1:0][DET_SMP_W-1:0] framer_slot_data;
  logic [DET_SLOTS-1:0][1:0][DET_POS_W-1:0] framer_fill;
  logic [DET_SLOTS-1:0][1:0] framer_closed;
  logic [DET_SLOTS-1:0][1:0][DET_NBITS_W-1:0] framer_nbits;
  logic framer_item_valid;
  det_item_t framer_item;
  logic framer_delay_wr_en;
  logic [DET_DELAY_ADDR_W-1:0] framer_delay_wr_addr;
  logic [DET_DELAY_W-1:0] framer_delay_wr_data;

  swr_det_framer u_framer (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg_banks           (cfg_banks),
      .eq_det_word         (eq_det_word),
      .itr_det_sync        (itr_det_sync),
      .framer_slot_mask    (framer_slot_mask),
      .framer_slot_data    (framer_slot_data),
      .framer_fill         (framer_fill),
      .framer_closed       (framer_closed),
      .framer_nbits        (framer_nbits),
      .framer_item_valid   (framer_item_valid),
      .framer_item         (framer_item),
      .framer_delay_wr_en  (framer_delay_wr_en),
      .framer_delay_wr_addr(framer_delay_wr_addr),
      .framer_delay_wr_data(framer_delay_wr_data)
  );

  // SCHEDULER
  logic [DET_SLOTS-1:0] engine_busy;
  // The engines launch from the queue head, and the launches are read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [DET_SLOTS-1:0] sched_launch;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [DET_SLOTS-1:0] sched_head_window;
  det_win_t sched_win;
  logic sched_merge_valid;
  det_item_t sched_merge_item;
  // Queue overruns are read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic sched_full;
  /* verilator lint_on UNUSEDSIGNAL */

  swr_det_sched u_sched (
      .clk              (clk),
      .rst_n            (rst_n),
      .parity           (parity_q),
      .framer_item_valid(framer_item_valid),
      .framer_item      (framer_item),
      .engine_busy      (engine_busy),
      .sched_launch     (sched_launch),
      .sched_head_window(sched_head_window),
      .sched_win        (sched_win),
      .sched_merge_valid(sched_merge_valid),
      .sched_merge_item (sched_merge_item),
      .sched_full       (sched_full)
  );

  // ENGINES
  logic [DET_SLOTS-1:0] back_merge_ready;
  logic [DET_SLOTS-1:0][DET_NBITS_W-1:0] back_merge_nbits;
  logic [DET_SLOTS-1:0] merge_back_release;
  logic merge_back_rd_half;
  logic [3:0] merge_back_rd_word;
  logic [SWR_ENGINES-1:0][SWR_LANES-1:0][DET_REORDER_W-1:0] back_merge_rd_data;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SWR_ENGINES-1:0] back_job_overrun;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar engine = 0; engine < SWR_ENGINES; engine++) begin : gen_engine
    localparam int unsigned SLOT_A = engine;
    localparam int unsigned SLOT_B = engine + SWR_ENGINES;

    logic [1:0] busy;
    logic [1:0] ready;
    logic [1:0][DET_NBITS_W-1:0] nbits;

    swr_det_engine u_engine (
        .clk               (clk),
        .rst_n             (rst_n),
        .parity            (parity_q),
        .sched_head_window ({sched_head_window[SLOT_B], sched_head_window[SLOT_A]}),
        .sched_win         (sched_win),
        .engine_busy       (busy),
        .framer_slot_mask  ({framer_slot_mask[SLOT_B], framer_slot_mask[SLOT_A]}),
        .framer_slot_data  (framer_slot_data),
        .framer_fill       ({framer_fill[SLOT_B], framer_fill[SLOT_A]}),
        .framer_closed     ({framer_closed[SLOT_B], framer_closed[SLOT_A]}),
        .framer_nbits      ({framer_nbits[SLOT_B], framer_nbits[SLOT_A]}),
        .det_ddnp_bm_req   (det_ddnp_bm_req[engine]),
        .ddnp_det_bm       (ddnp_det_bm[engine]),
        .back_merge_ready  (ready),
        .back_merge_nbits  (nbits),
        .merge_back_release({merge_back_release[SLOT_B], merge_back_release[SLOT_A]}),
        .merge_back_rd_half(merge_back_rd_half),
        .merge_back_rd_word(merge_back_rd_word),
        .back_merge_rd_data(back_merge_rd_data[engine]),
        .back_job_overrun  (back_job_overrun[engine])
    );

    assign engine_busy[SLOT_A]      = busy[0];
    assign engine_busy[SLOT_B]      = busy[1];
    assign back_merge_ready[SLOT_A] = ready[0];
    assign back_merge_ready[SLOT_B] = ready[1];
    assign back_merge_nbits[SLOT_A] = nbits[0];
    assign back_merge_nbits[SLOT_B] = nbits[1];
  end

  // SAMPLE DELAY
  logic merge_delay_rd_en;
  logic merge_delay_rd_second;
  logic [DET_DELAY_ADDR_W-1:0] merge_delay_rd_addr;
  logic [DET_DELAY_W-1:0] delay_merge_first;
  logic [DET_DELAY_W-1:0] delay_merge_second;

  swr_det_delay u_delay (
      .clk                  (clk),
      .rst_n                (rst_n),
      .framer_delay_wr_en   (framer_delay_wr_en),
      .framer_delay_wr_addr (framer_delay_wr_addr),
      .framer_delay_wr_data (framer_delay_wr_data),
      .merge_delay_rd_en    (merge_delay_rd_en),
      .merge_delay_rd_second(merge_delay_rd_second),
      .merge_delay_rd_addr  (merge_delay_rd_addr),
      .delay_merge_first    (delay_merge_first),
      .delay_merge_second   (delay_merge_second)
  );

  // MERGE
  /* verilator lint_off UNUSEDSIGNAL */
  logic merge_full;
  /* verilator lint_on UNUSEDSIGNAL */

  swr_det_merge u_merge (
      .clk                  (clk),
      .rst_n                (rst_n),
      .sched_merge_valid    (sched_merge_valid),
      .sched_merge_item     (sched_merge_item),
      .merge_full           (merge_full),
      .back_merge_ready     (back_merge_ready),
      .back_merge_nbits     (back_merge_nbits),
      .merge_back_release   (merge_back_release),
      .merge_back_rd_half   (merge_back_rd_half),
      .merge_back_rd_word   (merge_back_rd_word),
      .back_merge_rd_data   (back_merge_rd_data),
      .merge_delay_rd_en    (merge_delay_rd_en),
      .merge_delay_rd_second(merge_delay_rd_second),
      .merge_delay_rd_addr  (merge_delay_rd_addr),
      .delay_merge_first    (delay_merge_first),
      .delay_merge_second   (delay_merge_second),
      .det_dec_word         (det_dec_word),
      .det_mon_rel          (det_mon_rel),
      .det_cfg_close        (det_cfg_close)
  );

endmodule
