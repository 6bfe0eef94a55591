bind swr_itr swr_itr_chk u_itr_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .fe_itr_word       (fe_itr_word),
    .itr_eq_word       (itr_eq_word),
    .itr_det_sync      (itr_det_sync),
    .itr_fmt_sync_found(itr_fmt_sync_found),
    .seq_open          (seq_open),
    .nco_slot          (nco_slot),
    .nco_load          (u_nco.load),
    .acq_nco_enable    (acq_nco_enable),
    .acq_nco_ready     (acq_nco_ready),
    .pack_held         (u_pack.held_q),
    .pack_fill         (u_pack.fill_q),
    .pack_push         (u_pack.push_c),
    .pack_marks_new    (u_pack.marks && !u_pack.marks_q),
    .pack_words        (u_pack.words_q),
    .pack_dend_word    (u_pack.dend_word)
);
