// Output beat buffer: single-port RAM four beats wide behind a small bypass FIFO.
module swr_out_buf #(
    parameter  int unsigned BEAT_W     = 56,
    parameter  int unsigned ROWS       = 2576,
    parameter  int unsigned FIFO_DEPTH = 8,
    localparam int unsigned ROW_BEATS  = 4,
    localparam int unsigned ROW_W      = ROW_BEATS * BEAT_W + 2,
    localparam int unsigned ROW_A_W    = $clog2(ROWS),
    localparam int unsigned FIFO_A_W   = $clog2(FIFO_DEPTH)
) (
    input logic clk,
    input logic rst_n,

    // Stored beats in order, flush at a sector's close
    input logic              in_buf_valid,
    input logic [BEAT_W-1:0] in_buf_beat,
    input logic              in_buf_flush,

    // Head of the bypass FIFO
    output logic              buf_out_valid,
    output logic [BEAT_W-1:0] buf_out_beat,
    input  logic              out_buf_pop
);

  if (FIFO_DEPTH != 2 ** FIFO_A_W) begin : g_fifo_check
    $error("FIFO_DEPTH must be a power of two");
  end

  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_A_W = 2;

  // RAM PATH STATE
  logic [ FIFO_A_W:0] fifo_count_q;
  logic [        2:0] asm_count_q;
  logic [QUEUE_A_W:0] queue_count_q;
  logic [  ROW_A_W:0] rows_q;
  logic               read_pending_q;
  logic               ram_empty;
  logic               bypass;

  assign ram_empty = (rows_q == '0) && (queue_count_q == '0) && (asm_count_q == '0)
                     && !read_pending_q;
  assign bypass = in_buf_valid && ram_empty && (fifo_count_q < (FIFO_A_W + 1)'(FIFO_DEPTH));

  // ROW ASSEMBLY
  logic [ROW_BEATS-1:0][BEAT_W-1:0] asm_q;
  logic [          2:0]             asm_next;
  logic                             row_done;
  logic [ROW_BEATS-1:0][BEAT_W-1:0] row_beats;

  assign asm_next = asm_count_q + 3'(in_buf_valid && !bypass);
  assign row_done = (asm_next == 3'(ROW_BEATS)) || (in_buf_flush && (asm_next != '0));

  always_comb begin
    row_beats = asm_q;
    if (in_buf_valid && !bypass) begin
      row_beats[asm_count_q[1:0]] = in_buf_beat;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asm_count_q <= '0;
      asm_q       <= '0;
    end else begin
      if (in_buf_valid && !bypass) begin
        asm_q[asm_count_q[1:0]] <= in_buf_beat;
      end
      asm_count_q <= row_done ? '0 : asm_next;
    end
  end

  // ROW QUEUE
  // Rows come at most one per beat, and a sector close can add a second one
  // right behind a full row, so a short queue bridges the write slots.
  logic [QUEUE_DEPTH-1:0][ROW_W-1:0] queue_q;
  logic [  QUEUE_A_W-1:0]            queue_wr_q;
  logic [  QUEUE_A_W-1:0]            queue_rd_q;
  logic                              phase_q;
  logic                              ram_write;
  logic                              ram_read;
  logic [    ROW_A_W-1:0]            ram_wr_addr_q;
  logic [    ROW_A_W-1:0]            ram_rd_addr_q;

  assign ram_write = !phase_q && (queue_count_q != '0);
  assign ram_read  = phase_q && (rows_q != '0)
                     && (fifo_count_q <= (FIFO_A_W + 1)'(FIFO_DEPTH - ROW_BEATS));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_q       <= '0;
      queue_wr_q    <= '0;
      queue_rd_q    <= '0;
      queue_count_q <= '0;
    end else begin
      if (row_done) begin
        queue_q[queue_wr_q] <= {2'(asm_next - 3'd1), row_beats};
        queue_wr_q          <= queue_wr_q + 1'b1;
      end
      if (ram_write) begin
        queue_rd_q <= queue_rd_q + 1'b1;
      end
      queue_count_q <= queue_count_q + (QUEUE_A_W + 1)'(row_done) - (QUEUE_A_W + 1)'(ram_write);
    end
  end

  // RAM ACCESS
  // Even cycles write and odd cycles read, so neither side waits more than one cycle.
  logic [ROW_W-1:0] ram_rd_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q        <= 1'b0;
      ram_wr_addr_q  <= '0;
      ram_rd_addr_q  <= '0;
      rows_q         <= '0;
      read_pending_q <= 1'b0;
    end else begin
      phase_q        <= !phase_q;
      read_pending_q <= ram_read;
      if (ram_write) begin
        ram_wr_addr_q <= (ram_wr_addr_q == ROW_A_W'(ROWS - 1)) ? '0 : ram_wr_addr_q + 1'b1;
      end
      if (ram_read) begin
        ram_rd_addr_q <= (ram_rd_addr_q == ROW_A_W'(ROWS - 1)) ? '0 : ram_rd_addr_q + 1'b1;
      end
      rows_q <= rows_q + (ROW_A_W + 1)'(ram_write) - (ROW_A_W + 1)'(ram_read);
    end
  end

  swr_ram_sp #(
      .DEPTH(ROWS),
      .WIDTH(ROW_W)
  ) u_ram (
      .clk    (clk),
      .rd_en  (ram_read),
      .wr_en  (ram_write),
      .addr   (ram_write ? ram_wr_addr_q : ram_rd_addr_q),
      .wr_data(queue_q[queue_rd_q]),
      .rd_data(ram_rd_data)
  );

  // BYPASS FIFO
  logic [FIFO_DEPTH-1:0][BEAT_W-1:0] fifo_q;
  logic [  FIFO_A_W-1:0]             fifo_wr_q;
  logic [  FIFO_A_W-1:0]             fifo_rd_q;
  logic [    FIFO_A_W:0]             push_count;
  logic [ ROW_BEATS-1:0][BEAT_W-1:0] push_beats;

  always_comb begin
    push_beats = ram_rd_data[ROW_BEATS*BEAT_W-1:0];
    push_count = '0;
    if (read_pending_q) begin
      push_count = (FIFO_A_W + 1)'(ram_rd_data[ROW_W-1-:2]) + 1'b1;
    end else if (bypass) begin
      push_beats[0] = in_buf_beat;
      push_count    = (FIFO_A_W + 1)'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_q       <= '0;
      fifo_wr_q    <= '0;
      fifo_rd_q    <= '0;
      fifo_count_q <= '0;
    end else begin
      for (int i = 0; i < ROW_BEATS; i++) begin
        if ((FIFO_A_W + 1)'(i) < push_count) begin
          fifo_q[fifo_wr_q+FIFO_A_W'(i)] <= push_beats[i];
        end
      end
      fifo_wr_q    <= fifo_wr_q + FIFO_A_W'(push_count);
      fifo_rd_q    <= fifo_rd_q + FIFO_A_W'(out_buf_pop);
      fifo_count_q <= fifo_count_q + push_count - (FIFO_A_W + 1)'(out_buf_pop);
    end
  end

  assign buf_out_valid = fifo_count_q != '0;
  assign buf_out_beat  = fifo_q[fifo_rd_q];

endmodule
