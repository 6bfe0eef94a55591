// Testbench top for the reset synchronizer.
module tb_reset_sync (
    input  logic clk,
    input  logic rst_async_n,
    output logic rst_sync_n
);

  swr_reset_sync u_dut (
      .clk        (clk),
      .rst_async_n(rst_async_n),
      .rst_sync_n (rst_sync_n)
  );

endmodule
