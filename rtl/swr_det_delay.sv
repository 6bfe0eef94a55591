// Sample delay: the sector's words in two RAM banks, two consecutive words per read.
module swr_det_delay
  import swr_pkg::*;
  import swr_det_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        framer_delay_wr_en,
    input  logic [DET_DELAY_ADDR_W-1:0] framer_delay_wr_addr,
    input  logic [     DET_DELAY_W-1:0] framer_delay_wr_data,
    input  logic                        merge_delay_rd_en,
    input  logic                        merge_delay_rd_second,
    input  logic [DET_DELAY_ADDR_W-1:0] merge_delay_rd_addr,
    output logic [     DET_DELAY_W-1:0] delay_merge_first,
    output logic [     DET_DELAY_W-1:0] delay_merge_second
);

  localparam int unsigned BANK_ROWS = DET_DELAY_WORDS / 2;
  localparam int unsigned ROW_W = DET_DELAY_ADDR_W - 1;

  // READ ADDRESSES
  // The odd word of the pair always sits in the read address's own row, and the
  // even word one row on when the address is odd.
  logic [ROW_W-1:0] row;
  logic [1:0][ROW_W-1:0] read_row;
  logic odd_first_q;

  assign row = merge_delay_rd_addr[DET_DELAY_ADDR_W-1:1];
  assign read_row[1] = row;
  assign read_row[0] = !merge_delay_rd_addr[0] ? row :
      (32'(row) == BANK_ROWS - 1) ? '0 : row + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      odd_first_q <= 1'b0;
    end else if (merge_delay_rd_en) begin
      odd_first_q <= merge_delay_rd_addr[0];
    end
  end

  // BANKS
  // The second word is read only when the data word has bits in it, because
  // past a sector's end it may be the word that the framer writes.
  logic [1:0][DET_DELAY_W-1:0] bank_data;
  logic [1:0] bank_rd_en;

  always_comb begin
    bank_rd_en[0] = merge_delay_rd_addr[0] ? merge_delay_rd_second : merge_delay_rd_en;
    bank_rd_en[1] = merge_delay_rd_addr[0] ? merge_delay_rd_en : merge_delay_rd_second;
  end

  for (genvar bank = 0; bank < 2; bank++) begin : gen_bank
    swr_ram_1r1w #(
        .DEPTH(BANK_ROWS),
        .WIDTH(DET_DELAY_W)
    ) u_bank (
        .clk    (clk),
        .wr_en  (framer_delay_wr_en && (framer_delay_wr_addr[0] == 1'(bank))),
        .wr_addr(framer_delay_wr_addr[DET_DELAY_ADDR_W-1:1]),
        .wr_data(framer_delay_wr_data),
        .rd_en  (bank_rd_en[bank]),
        .rd_addr(read_row[bank]),
        .rd_data(bank_data[bank])
    );
  end

  assign delay_merge_first  = odd_first_q ? bank_data[1] : bank_data[0];
  assign delay_merge_second = odd_first_q ? bank_data[0] : bank_data[1];

endmodule
