bind swr_det swr_det_chk u_det_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .framer_item_valid (framer_item_valid),
    .sched_full        (sched_full),
    .sched_launch      (sched_launch),
    .engine_busy       (engine_busy),
    .merge_full        (merge_full),
    .merge_back_release(merge_back_release),
    .back_job_overrun  (back_job_overrun),
    .sync_now          (u_framer.sync_now),
    .sector_synced     (u_framer.synced_q),
    .window_open       (u_framer.cur_open_q || u_framer.next_open_q),
    .since_start_small (u_framer.since_start_small),
    .closing           (u_framer.closing),
    .replay_closed     (u_framer.replay_closed_q),
    .cfg_banks         (cfg_banks),
    .word_ctl          (u_framer.word_ctl_q),
    .data_words        (u_framer.data_words_q),
    .llr_shift         (u_framer.llr_shift_q),
    .start_state       (u_framer.start_state_q)
);

bind swr_det_engine swr_det_engine_chk u_det_engine_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .select_valid    (add_tag_q.valid),
    .select_pm       (select_pm),
    .mem_wr_en       (row_valid_q),
    .mem_wr_addr     (row_addr_q),
    .mem_rd_en       (mem_rd_en),
    .mem_rd_addr     (mem_rd_addr),
    .issuing         (issuing_q),
    .step            (step_q),
    .phase           ({win_q[1].phase, win_q[0].phase}),
    .framer_slot_mask(framer_slot_mask),
    .framer_fill     (framer_fill)
);
