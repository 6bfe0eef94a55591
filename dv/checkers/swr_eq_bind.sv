bind swr_eq swr_eq_chk u_eq_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .itr_eq_word    (itr_eq_word),
    .emit           (emit),
    .emit_ctl       (emit_ctl),
    .hold_valid     (u_first_hold.valid_q),
    .hold_flush     (u_first_hold.flush_q),
    .release_now    (release_now),
    .rel_valid      (u_second_hold.valid_q),
    .rel_flush      (u_second_hold.flush_q),
    .eq_det_word    (eq_det_word),
    .eq_loop_fb     (eq_loop_fb),
    .eq_ddnp_tgt    (eq_ddnp_tgt),
    .eq_cfg_snap_hdr(eq_cfg_snap_hdr)
);
