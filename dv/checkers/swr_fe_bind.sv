bind swr_fe swr_fe_chk u_fe_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .top_fe_read_gate (top_fe_read_gate),
    .top_fe_servo_gate(top_fe_servo_gate),
    .cfg_fe_sector    (cfg_fe_sector),
    .in_sector_q      (in_sector_q),
    .fe_itr_word      (fe_itr_word),
    .fe_cfg_snap_hdr  (fe_cfg_snap_hdr),
    .held_fill        (held_fill),
    .seq_q            (seq_q),
    .fb_snap_f2       (fb_snap_f2),
    .fb_current       (fb_current),
    .fb_seq_f2        (fb_seq_f2)
);
