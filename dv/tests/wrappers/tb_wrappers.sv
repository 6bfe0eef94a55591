// Testbench top holding one instance of each wrapper shape under test.
module tb_wrappers (
    input logic clk,
    input logic rst_async_n,
    output logic rst_sync_n,
    input logic rf_small_wr_en,
    input logic [3:0] rf_small_wr_addr,
    input logic [11:0] rf_small_wr_data,
    input logic rf_small_rd_en,
    input logic [3:0] rf_small_rd_addr,
    output logic [11:0] rf_small_rd_data,
    input logic rf_tiled_wr_en,
    input logic [7:0] rf_tiled_wr_addr,
    input logic [69:0] rf_tiled_wr_data,
    input logic rf_tiled_rd_en,
    input logic [7:0] rf_tiled_rd_addr,
    output logic [69:0] rf_tiled_rd_data,
    input logic rf_exact_wr_en,
    input logic [6:0] rf_exact_wr_addr,
    input logic [63:0] rf_exact_wr_data,
    input logic rf_exact_rd_en,
    input logic [6:0] rf_exact_rd_addr,
    output logic [63:0] rf_exact_rd_data,
    input logic rf_wide_wr_en,
    input logic [3:0] rf_wide_wr_addr,
    input logic [399:0] rf_wide_wr_data,
    input logic rf_wide_rd_en,
    input logic [3:0] rf_wide_rd_addr,
    output logic [399:0] rf_wide_rd_data,
    input logic rf_decision_wr_en,
    input logic [7:0] rf_decision_wr_addr,
    input logic [223:0] rf_decision_wr_data,
    input logic rf_decision_rd_en,
    input logic [7:0] rf_decision_rd_addr,
    output logic [223:0] rf_decision_rd_data,
    input logic sp_small_wr_en,
    input logic sp_small_rd_en,
    input logic [4:0] sp_small_addr,
    input logic [15:0] sp_small_wr_data,
    output logic [15:0] sp_small_rd_data,
    input logic sp_tiled_wr_en,
    input logic sp_tiled_rd_en,
    input logic [8:0] sp_tiled_addr,
    input logic [39:0] sp_tiled_wr_data,
    output logic [39:0] sp_tiled_rd_data,
    input logic sp_wide_wr_en,
    input logic sp_wide_rd_en,
    input logic [4:0] sp_wide_addr,
    input logic [199:0] sp_wide_wr_data,
    output logic [199:0] sp_wide_rd_data,
    input logic sp_deep_wr_en,
    input logic sp_deep_rd_en,
    input logic [10:0] sp_deep_addr,
    input logic [38:0] sp_deep_wr_data,
    output logic [38:0] sp_deep_rd_data,
    input logic sp_buffer_wr_en,
    input logic sp_buffer_rd_en,
    input logic [11:0] sp_buffer_addr,
    input logic [225:0] sp_buffer_wr_data,
    output logic [225:0] sp_buffer_rd_data
);

  swr_reset_sync u_reset_sync (
      .clk        (clk),
      .rst_async_n(rst_async_n),
      .rst_sync_n (rst_sync_n)
  );

  swr_ram_1r1w #(
      .DEPTH(16),
      .WIDTH(12)
  ) u_rf_small (
      .clk    (clk),
      .wr_en  (rf_small_wr_en),
      .wr_addr(rf_small_wr_addr),
      .wr_data(rf_small_wr_data),
      .rd_en  (rf_small_rd_en),
      .rd_addr(rf_small_rd_addr),
      .rd_data(rf_small_rd_data)
  );

  swr_ram_1r1w #(
      .DEPTH(160),
      .WIDTH(70)
  ) u_rf_tiled (
      .clk    (clk),
      .wr_en  (rf_tiled_wr_en),
      .wr_addr(rf_tiled_wr_addr),
      .wr_data(rf_tiled_wr_data),
      .rd_en  (rf_tiled_rd_en),
      .rd_addr(rf_tiled_rd_addr),
      .rd_data(rf_tiled_rd_data)
  );

  swr_ram_1r1w #(
      .DEPTH(128),
      .WIDTH(64)
  ) u_rf_exact (
      .clk    (clk),
      .wr_en  (rf_exact_wr_en),
      .wr_addr(rf_exact_wr_addr),
      .wr_data(rf_exact_wr_data),
      .rd_en  (rf_exact_rd_en),
      .rd_addr(rf_exact_rd_addr),
      .rd_data(rf_exact_rd_data)
  );

  swr_ram_1r1w #(
      .DEPTH(12),
      .WIDTH(400)
  ) u_rf_wide (
      .clk    (clk),
      .wr_en  (rf_wide_wr_en),
      .wr_addr(rf_wide_wr_addr),
      .wr_data(rf_wide_wr_data),
      .rd_en  (rf_wide_rd_en),
      .rd_addr(rf_wide_rd_addr),
      .rd_data(rf_wide_rd_data)
  );

  swr_ram_1r1w #(
      .DEPTH(160),
      .WIDTH(224)
  ) u_rf_decision (
      .clk    (clk),
      .wr_en  (rf_decision_wr_en),
      .wr_addr(rf_decision_wr_addr),
      .wr_data(rf_decision_wr_data),
      .rd_en  (rf_decision_rd_en),
      .rd_addr(rf_decision_rd_addr),
      .rd_data(rf_decision_rd_data)
  );

  swr_ram_sp #(
      .DEPTH(32),
      .WIDTH(16)
  ) u_sp_small (
      .clk    (clk),
      .rd_en  (sp_small_rd_en),
      .wr_en  (sp_small_wr_en),
      .addr   (sp_small_addr),
      .wr_data(sp_small_wr_data),
      .rd_data(sp_small_rd_data)
  );

  swr_ram_sp #(
      .DEPTH(300),
      .WIDTH(40)
  ) u_sp_tiled (
      .clk    (clk),
      .rd_en  (sp_tiled_rd_en),
      .wr_en  (sp_tiled_wr_en),
      .addr   (sp_tiled_addr),
      .wr_data(sp_tiled_wr_data),
      .rd_data(sp_tiled_rd_data)
  );

  swr_ram_sp #(
      .DEPTH(32),
      .WIDTH(200)
  ) u_sp_wide (
      .clk    (clk),
      .rd_en  (sp_wide_rd_en),
      .wr_en  (sp_wide_wr_en),
      .addr   (sp_wide_addr),
      .wr_data(sp_wide_wr_data),
      .rd_data(sp_wide_rd_data)
  );

  swr_ram_sp #(
      .DEPTH(2048),
      .WIDTH(39)
  ) u_sp_deep (
      .clk    (clk),
      .rd_en  (sp_deep_rd_en),
      .wr_en  (sp_deep_wr_en),
      .addr   (sp_deep_addr),
      .wr_data(sp_deep_wr_data),
      .rd_data(sp_deep_rd_data)
  );

  swr_ram_sp #(
      .DEPTH(2576),
      .WIDTH(226)
  ) u_sp_buffer (
      .clk    (clk),
      .rd_en  (sp_buffer_rd_en),
      .wr_en  (sp_buffer_wr_en),
      .addr   (sp_buffer_addr),
      .wr_data(sp_buffer_wr_data),
      .rd_data(sp_buffer_rd_data)
  );

endmodule
