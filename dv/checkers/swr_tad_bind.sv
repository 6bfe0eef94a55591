bind swr_tad swr_tad_chk u_tad_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .top_tad_adc_valid (top_tad_adc_valid),
    .top_tad_read_gate (top_tad_read_gate),
    .top_tad_servo_gate(top_tad_servo_gate),
    .cfg_tad_sector    (cfg_tad_sector),
    .tad_fe_erase      (tad_fe_erase),
    .tad_cfg_report    (tad_cfg_report),
    .tad_cfg_event     (tad_cfg_event),
    .in_sector_q       (in_sector_q),
    .par_q             (par_q),
    .level_q           (level_q),
    .event_s2          (event_s2)
);
