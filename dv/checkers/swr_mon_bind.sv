bind swr_mon swr_mon_chk u_mon_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .take          (take),
    .take_seq      (word_seq_h1),
    .err_found     (err_found),
    .err_errors    (err_errors),
    .store_drop    (u_err.drop),
    .store_count   (u_err.count_q),
    .store_head_seq(u_err.head.seq),
    .cfg_mon_freeze(cfg_mon_freeze),
    .bins_next     (bins_next),
    .low_next      (low_next),
    .bits_next     (bits_next),
    .live          (live_q),
    .frozen        (frozen_q)
);
