// Assertions on the defect detector's flags, report and running levels.
module swr_tad_chk
  import swr_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            top_tad_adc_valid,
    input logic                            top_tad_read_gate,
    input logic                            top_tad_servo_gate,
    input swr_sector_t                     cfg_tad_sector,
    input logic            [SWR_LANES-1:0] tad_fe_erase,
    input swr_tad_report_t                 tad_cfg_report,
    input logic                            tad_cfg_event,
    input logic                            in_sector_q,
    input swr_tad_par_t                    par_q,
    input logic            [         12:0] level_q,
    input logic                            event_s2
);

  localparam int unsigned LevelMax = 32 << 7;

  logic sector_word;
  assign sector_word = top_tad_adc_valid && !top_tad_servo_gate &&
                       (cfg_tad_sector.start || (in_sector_q && top_tad_read_gate));

  // FLAGS
  erase_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(tad_fe_erase));

  erase_whole_word :
  assert property (@(posedge clk) disable iff (!rst_n)
    tad_fe_erase == '0 || tad_fe_erase == '1);

  erase_only_on_sector_words :
  assert property (@(posedge clk) disable iff (!rst_n)
    tad_fe_erase != '0 |-> $past(sector_word, 4));

  // EVENTS
  no_event_when_off :
  assert property (@(posedge clk) disable iff (!rst_n)
    par_q.sat_count == '0 && par_q.jump_thresh == '0 && par_q.md_frac == '0 |=> !event_s2);

  event_pulse_on_event :
  assert property (@(posedge clk) disable iff (!rst_n) tad_cfg_event |-> event_s2);

  level_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) level_q <= 13'(LevelMax));

  // REPORT
  report_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(tad_cfg_report));

  report_stays_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    tad_cfg_report.valid |=> tad_cfg_report.valid);

endmodule
