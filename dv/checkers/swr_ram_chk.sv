// Access rules of the RAM wrappers, bound into every instance.
module swr_ram_chk #(
    parameter int unsigned DEPTH       = 64,
    parameter bit          SINGLE_PORT = 1'b0,
    parameter int unsigned ADDR_W      = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic              clk,
    input logic              wr_en,
    input logic [ADDR_W-1:0] wr_addr,
    input logic              rd_en,
    input logic [ADDR_W-1:0] rd_addr
);

  // ADDRESS RANGE
  wr_addr_in_range_a :
  assert property (@(posedge clk) wr_en |-> (32'(wr_addr) < DEPTH))
  else $error("write address %0d beyond depth %0d", wr_addr, DEPTH);

  rd_addr_in_range_a :
  assert property (@(posedge clk) rd_en |-> (32'(rd_addr) < DEPTH))
  else $error("read address %0d beyond depth %0d", rd_addr, DEPTH);

  // PORT CONFLICTS
  // The macros leave read data undefined on these cycles, so the rules hold
  // for the flop arrays too.
  if (SINGLE_PORT) begin : gen_single_port
    one_access_a :
    assert property (@(posedge clk) !(rd_en && wr_en))
    else $error("read and write in one cycle on a single-port RAM");
  end else begin : gen_two_port
    no_read_of_written_address_a :
    assert property (@(posedge clk) (rd_en && wr_en) |-> (rd_addr != wr_addr))
    else $error("read and write of address %0d in one cycle", rd_addr);
  end

  // KNOWN CONTROLS
  known_wr_addr_a :
  assert property (@(posedge clk) wr_en |-> !$isunknown(wr_addr))
  else $error("unknown write address with the write enable set");

  known_rd_addr_a :
  assert property (@(posedge clk) rd_en |-> !$isunknown(rd_addr))
  else $error("unknown read address with the read enable set");

endmodule

bind swr_ram_1r1w swr_ram_chk #(
    .DEPTH      (DEPTH),
    .SINGLE_PORT(1'b0)
) u_swr_ram_chk (
    .clk    (clk),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .rd_en  (rd_en),
    .rd_addr(rd_addr)
);

bind swr_ram_sp swr_ram_chk #(
    .DEPTH      (DEPTH),
    .SINGLE_PORT(1'b1)
) u_swr_ram_chk (
    .clk    (clk),
    .wr_en  (wr_en),
    .wr_addr(addr),
    .rd_en  (rd_en),
    .rd_addr(addr)
);
