// Single-port RAM with a registered read, one access a cycle.
module swr_ram_sp
  import swr_ram_pkg::*;
#(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              rd_en,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wr_data,
    output logic [ WIDTH-1:0] rd_data
);

  // MACRO SELECTION
  // Arrays over 4,096 bits go to the single-port macros, tiled in width and depth.
  localparam bit USE_MACRO = (DEPTH * WIDTH) >= RAM_MACRO_MIN_BITS;

  if (!USE_MACRO) begin : gen_flops

    // FLOP ARRAY
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem[addr] <= wr_data;
      end
    end

    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_data <= mem[addr];
      end
    end

  end else begin : gen_macro

    localparam int unsigned SHAPE = ram_best_shape(RAM_SINGLE_PORT, DEPTH, WIDTH);
    localparam int unsigned MACRO_DEPTH = ram_shape_depth(RAM_SINGLE_PORT, SHAPE);
    localparam int unsigned MACRO_WIDTH = ram_shape_width(RAM_SINGLE_PORT, SHAPE);
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned ROWS = ram_tiles(DEPTH, MACRO_DEPTH);
    localparam int unsigned COLUMNS = ram_tiles(WIDTH, MACRO_WIDTH);
    localparam int unsigned ROW_W = (ADDR_W > MACRO_ADDR_W) ? ADDR_W - MACRO_ADDR_W : 1;
    localparam int unsigned PADDED_W = COLUMNS * MACRO_WIDTH;

    // ADDRESS SPLIT
    logic [MACRO_ADDR_W-1:0] local_addr;
    logic [       ROW_W-1:0] row_select;
    logic [       ROW_W-1:0] rd_row_q;

    if (ADDR_W > MACRO_ADDR_W) begin : gen_rows
      assign local_addr = addr[MACRO_ADDR_W-1:0];
      assign row_select = addr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : gen_one_row
      assign local_addr[ADDR_W-1:0] = addr;
      if (MACRO_ADDR_W > ADDR_W) begin : gen_address_pad
        assign local_addr[MACRO_ADDR_W-1:ADDR_W] = '0;
      end
      assign row_select = '0;
    end

    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_row_q <= row_select;
      end
    end

    // DATA PADDING
    logic [PADDED_W-1:0] wr_data_padded;
    logic [PADDED_W-1:0] rd_data_padded [2**ROW_W];

    assign wr_data_padded[WIDTH-1:0] = wr_data;
    if (PADDED_W > WIDTH) begin : gen_data_pad
      assign wr_data_padded[PADDED_W-1:WIDTH] = '0;
    end

    assign rd_data = rd_data_padded[rd_row_q][WIDTH-1:0];

    // Rows past the last tile read as zero, so every select value is decoded.
    for (genvar row = ROWS; row < 2 ** ROW_W; row++) begin : gen_unused_row
      assign rd_data_padded[row] = '0;
    end

    // MACRO TILES
    for (genvar row = 0; row < ROWS; row++) begin : gen_row
      logic row_ce;
      logic row_we;

      assign row_ce = (rd_en || wr_en) && (row_select == ROW_W'(row));
      assign row_we = wr_en;

      for (genvar column = 0; column < COLUMNS; column++) begin : gen_column
        logic [MACRO_WIDTH-1:0] tile_wr_data;
        logic [MACRO_WIDTH-1:0] tile_rd_data;

        assign tile_wr_data = wr_data_padded[column*MACRO_WIDTH+:MACRO_WIDTH];
        assign rd_data_padded[row][column*MACRO_WIDTH+:MACRO_WIDTH] = tile_rd_data;

        case (SHAPE)
          0: begin : gen_64x21
            fakeram7_64x21 u_macro (
                .clk    (clk),
                .ce_in  (row_ce),
                .we_in  (row_we),
                .addr_in(local_addr),
                .wd_in  (tile_wr_data),
                .rd_out (tile_rd_data)
            );
          end
          1: begin : gen_64x25
            fakeram7_64x25 u_macro (
                .clk    (clk),
                .ce_in  (row_ce),
                .we_in  (row_we),
                .addr_in(local_addr),
                .wd_in  (tile_wr_data),
                .rd_out (tile_rd_data)
            );
          end
          2: begin : gen_64x28
            fakeram7_64x28 u_macro (
                .clk    (clk),
                .ce_in  (row_ce),
                .we_in  (row_we),
                .addr_in(local_addr),
                .wd_in  (tile_wr_data),
                .rd_out (tile_rd_data)
            );
          end
          3: begin : gen_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (row_ce),
                .we_in  (row_we),
                .addr_in(local_addr),
                .wd_in  (tile_wr_data),
                .rd_out (tile_rd_data)
            );
          end
          4: begin : gen_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (row_ce),
                .we_in  (row_we),
                .addr_in(local_addr),
                .wd_in  (tile_wr_data),
                .rd_out (tile_rd_data)
            );
          end
          5: begin : gen_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (row_ce),
                .we_in  (row_we),
                .addr_in(local_addr),
                .wd_in  (tile_wr_data),
                .rd_out (tile_rd_data)
            );
          end
          6: begin : gen_256x34
            fakeram7_256x34 u_macro (
                .clk    (clk),
                .ce_in  (row_ce),
                .we_in  (row_we),
                .addr_in(local_addr),
                .wd_in  (tile_wr_data),
                .rd_out (tile_rd_data)
            );
          end
          7: begin : gen_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (row_ce),
                .we_in  (row_we),
                .addr_in(local_addr),
                .wd_in  (tile_wr_data),
                .rd_out (tile_rd_data)
            );
          end
          default:
          begin : gen_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (row_ce),
                .we_in  (row_we),
                .addr_in(local_addr),
                .wd_in  (tile_wr_data),
                .rd_out (tile_rd_data)
            );
          end
        endcase
      end
    end

  end

endmodule
