// Two-port RAM with one write port and one registered read port.
module swr_ram_1r1w
  import swr_ram_pkg::*;
#(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data
);

  // MACRO SELECTION
  // Arrays over 4,096 bits go to the register file macros, tiled in width and depth.
  localparam bit USE_MACRO = (DEPTH * WIDTH) >= RAM_MACRO_MIN_BITS;

  if (!USE_MACRO) begin : gen_flops

    // FLOP ARRAY
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem[wr_addr] <= wr_data;
      end
    end

    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_data <= mem[rd_addr];
      end
    end

  end else begin : gen_macro

    localparam int unsigned SHAPE = ram_best_shape(RAM_REGFILE, DEPTH, WIDTH);
    localparam int unsigned MACRO_DEPTH = ram_shape_depth(RAM_REGFILE, SHAPE);
    localparam int unsigned MACRO_WIDTH = ram_shape_width(RAM_REGFILE, SHAPE);
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned ROWS = ram_tiles(DEPTH, MACRO_DEPTH);
    localparam int unsigned COLUMNS = ram_tiles(WIDTH, MACRO_WIDTH);
    localparam int unsigned ROW_W = (ADDR_W > MACRO_ADDR_W) ? ADDR_W - MACRO_ADDR_W : 1;
    localparam int unsigned PADDED_W = COLUMNS * MACRO_WIDTH;

    // ADDRESS SPLIT
    logic [MACRO_ADDR_W-1:0] wr_local_addr;
    logic [MACRO_ADDR_W-1:0] rd_local_addr;
    logic [       ROW_W-1:0] wr_row;
    logic [       ROW_W-1:0] rd_row;
    logic [       ROW_W-1:0] rd_row_q;

    if (ADDR_W > MACRO_ADDR_W) begin : gen_rows
      assign wr_local_addr = wr_addr[MACRO_ADDR_W-1:0];
      assign rd_local_addr = rd_addr[MACRO_ADDR_W-1:0];
      assign wr_row = wr_addr[ADDR_W-1:MACRO_ADDR_W];
      assign rd_row = rd_addr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : gen_one_row
      assign wr_local_addr[ADDR_W-1:0] = wr_addr;
      assign rd_local_addr[ADDR_W-1:0] = rd_addr;
      if (MACRO_ADDR_W > ADDR_W) begin : gen_address_pad
        assign wr_local_addr[MACRO_ADDR_W-1:ADDR_W] = '0;
        assign rd_local_addr[MACRO_ADDR_W-1:ADDR_W] = '0;
      end
      assign wr_row = '0;
      assign rd_row = '0;
    end

    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_row_q <= rd_row;
      end
    end

    // DATA PADDING
    // Pad bits of the last column are written as zero with a zero mask.
    logic [PADDED_W-1:0] wr_data_padded;
    logic [PADDED_W-1:0] wr_mask_padded;
    logic [PADDED_W-1:0] rd_data_padded [2**ROW_W];

    assign wr_data_padded[WIDTH-1:0] = wr_data;
    assign wr_mask_padded[WIDTH-1:0] = '1;
    if (PADDED_W > WIDTH) begin : gen_data_pad
      assign wr_data_padded[PADDED_W-1:WIDTH] = '0;
      assign wr_mask_padded[PADDED_W-1:WIDTH] = '0;
    end

    assign rd_data = rd_data_padded[rd_row_q][WIDTH-1:0];

    // Rows past the last tile read as zero, so every select value is decoded.
    for (genvar row = ROWS; row < 2 ** ROW_W; row++) begin : gen_unused_row
      assign rd_data_padded[row] = '0;
    end

    // MACRO TILES
    for (genvar row = 0; row < ROWS; row++) begin : gen_row
      logic row_wr_en;
      logic row_rd_en;

      assign row_wr_en = wr_en && (wr_row == ROW_W'(row));
      assign row_rd_en = rd_en && (rd_row == ROW_W'(row));

      for (genvar column = 0; column < COLUMNS; column++) begin : gen_column
        logic [MACRO_WIDTH-1:0] tile_wr_data;
        logic [MACRO_WIDTH-1:0] tile_wr_mask;
        logic [MACRO_WIDTH-1:0] tile_rd_data;

        assign tile_wr_data = wr_data_padded[column*MACRO_WIDTH+:MACRO_WIDTH];
        assign tile_wr_mask = wr_mask_padded[column*MACRO_WIDTH+:MACRO_WIDTH];
        assign rd_data_padded[row][column*MACRO_WIDTH+:MACRO_WIDTH] = tile_rd_data;

        case (SHAPE)
          0: begin : gen_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (row_rd_en),
                .wen_in   (row_wr_en),
                .raddr_in (rd_local_addr),
                .waddr_in (wr_local_addr),
                .wdata_in (tile_wr_data),
                .wmask_in (tile_wr_mask),
                .rdata_out(tile_rd_data)
            );
          end
          1: begin : gen_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (row_rd_en),
                .wen_in   (row_wr_en),
                .raddr_in (rd_local_addr),
                .waddr_in (wr_local_addr),
                .wdata_in (tile_wr_data),
                .wmask_in (tile_wr_mask),
                .rdata_out(tile_rd_data)
            );
          end
          default:
          begin : gen_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (row_rd_en),
                .wen_in   (row_wr_en),
                .raddr_in (rd_local_addr),
                .waddr_in (wr_local_addr),
                .wdata_in (tile_wr_data),
                .wmask_in (tile_wr_mask),
                .rdata_out(tile_rd_data)
            );
          end
        endcase
      end
    end

  end

endmodule
