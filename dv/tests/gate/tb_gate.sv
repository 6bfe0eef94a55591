// Gate-level testbench: replays a prepared program on swr_top's ports and logs what the ports show.
module tb_gate;

  localparam int PROGRAM_DEPTH = 1024;
  localparam int ROW_DEPTH = 4096;
  localparam int READY_DEPTH = 4096;
  localparam int CONTROLS = 8;
  localparam int UNKNOWN_LIMIT = 40;

  // PROGRAM OPERATIONS
  localparam logic [31:0] OP_END = 32'd0;
  localparam logic [31:0] OP_START = 32'd1;
  localparam logic [31:0] OP_RESET = 32'd2;
  localparam logic [31:0] OP_WRITE = 32'd3;
  localparam logic [31:0] OP_READ = 32'd4;
  localparam logic [31:0] OP_ROWS = 32'd5;
  localparam logic [31:0] OP_IDLE = 32'd6;
  localparam logic [31:0] OP_WAIT_LAST = 32'd7;
  localparam logic [31:0] OP_WAIT_DONE = 32'd8;

  // PORTS
  logic        clk;
  logic        rst_n;
  logic        adc_valid;
  logic [47:0] adc_data;
  logic        fmt_read_gate;
  logic        fmt_servo_gate;
  logic [ 3:0] fmt_head;
  logic [ 5:0] fmt_zone;
  logic        fmt_sync_found;
  logic        fmt_sector_done;
  logic [ 7:0] fmt_sector_status;
  logic [ 7:0] fmt_sector_seq;
  logic        m_axis_tvalid;
  logic        m_axis_tready;
  logic [63:0] m_axis_tdata;
  logic        m_axis_tlast;
  logic [16:0] m_axis_tuser;
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic        irq;

  swr_top u_top (
      .clk              (clk),
      .rst_n            (rst_n),
      .adc_valid        (adc_valid),
      .adc_data         (adc_data),
      .fmt_read_gate    (fmt_read_gate),
      .fmt_servo_gate   (fmt_servo_gate),
      .fmt_head         (fmt_head),
      .fmt_zone         (fmt_zone),
      .fmt_sync_found   (fmt_sync_found),
      .fmt_sector_done  (fmt_sector_done),
      .fmt_sector_status(fmt_sector_status),
      .fmt_sector_seq   (fmt_sector_seq),
      .m_axis_tvalid    (m_axis_tvalid),
      .m_axis_tready    (m_axis_tready),
      .m_axis_tdata     (m_axis_tdata),
      .m_axis_tlast     (m_axis_tlast),
      .m_axis_tuser     (m_axis_tuser),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (pwrite),
      .paddr            (paddr),
      .pwdata           (pwdata),
      .pstrb            (pstrb),
      .pprot            (pprot),
      .prdata           (prdata),
      .pready           (pready),
      .pslverr          (pslverr),
      .irq              (irq)
  );

  // PROGRAM, ROWS AND READY PATTERN
  // Program word: {op, a, b}. Row: {valid, read gate, servo gate, head, zone, 3'b0, samples}.
  logic  [95:0] program_mem  [PROGRAM_DEPTH];
  logic  [63:0] row_mem      [    ROW_DEPTH];
  logic         ready_mem    [  READY_DEPTH];
  string        program_file;
  string        row_file;
  string        ready_file;
  string        log_file;
  int           log_fd;

  // CLOCK
  logic         running;
  int           cycle;

  initial begin
    clk = 1'b0;
    wait (running);
    forever #1 clk = ~clk;
  end

  // PORT MONITOR
  // Outputs are sampled and inputs driven at the falling edge, with nonblocking
  // assignments, so a sample never sees this edge's new inputs.
  logic [CONTROLS-1:0] control;
  string control_names[CONTROLS] = '{
      "m_axis_tvalid",
      "m_axis_tlast",
      "m_axis_tuser[0]",
      "pready",
      "pslverr",
      "irq",
      "fmt_sync_found",
      "fmt_sector_done"
  };
  logic [CONTROLS-1:0] low_in_reset = 8'b1110_1001;  // done, sync, irq, pready, tvalid
  int unknown_count;
  int beats;
  int dones;
  bit ready_next;
  logic stream_unknown;
  logic read_done;
  bit idle_unknown_data;
  bit idle_unknown_status;
  bit idle_unknown_prdata;

  assign stream_unknown = $isunknown({m_axis_tdata, m_axis_tuser});
  assign read_done = psel && penable && !pwrite && pready === 1'b1;
  assign control = {
    fmt_sector_done,
    fmt_sync_found,
    irq,
    pslverr,
    pready,
    m_axis_tuser[0],
    m_axis_tlast,
    m_axis_tvalid
  };

  always @(negedge clk) begin
    if (running) monitor();
  end

  task automatic monitor();
    cycle <= cycle + 1;
    ready_next = ready_mem[(cycle+1)%READY_DEPTH];

    // control outputs, from the first edge of the reset on
    for (int i = 0; i < CONTROLS; i++) begin
      if ($isunknown(control[i]) && unknown_count < UNKNOWN_LIMIT) begin
        $fdisplay(log_fd, "unknown %0d %s %b %0d", cycle + 1, control_names[i], control[i], !rst_n);
        unknown_count++;
      end else if (!rst_n && low_in_reset[i] && control[i] === 1'b1) begin
        $fdisplay(log_fd, "high_in_reset %0d %s", cycle + 1, control_names[i]);
      end
    end

    // qualified data and events
    if (m_axis_tvalid === 1'b1 && ready_next) begin
      $fdisplay(log_fd, "beat %0d %h %h %b", cycle + 1, m_axis_tdata, m_axis_tuser, m_axis_tlast);
      if (m_axis_tlast === 1'b1) beats++;
    end else if (m_axis_tvalid !== 1'b1 && stream_unknown && !idle_unknown_data) begin
      $fdisplay(log_fd, "idle_unknown %0d m_axis_tdata/m_axis_tuser", cycle + 1);
      idle_unknown_data = 1'b1;
    end
    if (fmt_sector_done === 1'b1) begin
      $fdisplay(log_fd, "done %0d %h %h", cycle + 1, fmt_sector_status, fmt_sector_seq);
      dones++;
    end else if ($isunknown({fmt_sector_status, fmt_sector_seq}) && !idle_unknown_status) begin
      $fdisplay(log_fd, "idle_unknown %0d fmt_sector_status/fmt_sector_seq", cycle + 1);
      idle_unknown_status = 1'b1;
    end
    if (fmt_sync_found === 1'b1) $fdisplay(log_fd, "sync %0d", cycle + 1);
    if (!read_done && $isunknown(prdata) && !idle_unknown_prdata) begin
      $fdisplay(log_fd, "idle_unknown %0d prdata", cycle + 1);
      idle_unknown_prdata = 1'b1;
    end

    m_axis_tready <= ready_next;
  endtask

  // INPUT DRIVERS
  task automatic drive_row(input logic [63:0] row);
    adc_valid      <= row[63];
    fmt_read_gate  <= row[62];
    fmt_servo_gate <= row[61];
    fmt_head       <= row[60:57];
    fmt_zone       <= row[56:51];
    adc_data       <= row[47:0];
  endtask

  // The completion is judged half a phase before the rising edge, where pready,
  // prdata and pslverr have settled on this cycle's inputs.
  task automatic apb(input logic write, input logic [15:0] address, input logic [31:0] data);
    int waits = 0;
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= address;
    pwdata  <= data;
    pstrb   <= 4'hF;
    @(negedge clk);
    penable <= 1'b1;
    #0.5;
    while (pready !== 1'b1 && waits < 8) begin
      waits++;
      @(negedge clk);
      #0.5;
    end
    if (write) begin
      $fdisplay(log_fd, "write %0d %h %b %0d", cycle, address, pslverr, waits);
    end else begin
      $fdisplay(log_fd, "read %0d %h %b %b %0d", cycle, address, prdata, pslverr, waits);
    end
    @(negedge clk);
    psel    <= 1'b0;
    penable <= 1'b0;
  endtask

  task automatic wait_until(input string what, input int target, input int limit);
    int waited = 0;
    while ((what == "last" ? beats : dones) < target && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    if ((what == "last" ? beats : dones) < target) begin
      $fdisplay(log_fd, "watchdog %0d %s %0d", cycle + 1, what, target);
    end
  endtask

  // PROGRAM
  initial begin
    logic [95:0] word;
    logic [31:0] op;
    logic [31:0] a;
    logic [31:0] b;
    int          missing;

    missing = 0;
    if (!$value$plusargs("program=%s", program_file)) missing++;
    if (!$value$plusargs("rows=%s", row_file)) missing++;
    if (!$value$plusargs("ready=%s", ready_file)) missing++;
    if (!$value$plusargs("log=%s", log_file)) missing++;
    if (missing != 0) begin
      $display("tb_gate: +program, +rows, +ready and +log are needed");
      $finish;
    end
    $readmemh(program_file, program_mem);
    $readmemh(row_file, row_mem);
    $readmemh(ready_file, ready_mem);
    log_fd  = $fopen(log_file, "w");

    running = 1'b0;
    cycle   = 0;
    rst_n   = 1'b1;
    drive_row('0);
    m_axis_tready = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;

    for (int pc = 0; pc < PROGRAM_DEPTH; pc++) begin
      word = program_mem[pc];
      {op, a, b} = word;
      if ($isunknown(word)) begin
        $fdisplay(log_fd, "bad_program %0d", pc);
        break;
      end
      if (op == OP_END) break;
      case (op)
        // The start state is logged with the clock stopped, before rst_n falls, so
        // that the reset is a real edge and not a value present from time zero.
        OP_START: begin
          #1;
          for (int i = 0; i < CONTROLS; i++) begin
            $fdisplay(log_fd, "start %s %b", control_names[i], control[i]);
          end
          rst_n = 1'b0;
          #1 running = 1'b1;
        end
        OP_RESET: begin
          rst_n <= 1'b0;
          repeat (a) @(negedge clk);
          rst_n <= 1'b1;
          $fdisplay(log_fd, "release %0d", cycle + 1);
        end
        OP_WRITE: apb(1'b1, a[15:0], b);
        OP_READ: apb(1'b0, a[15:0], '0);
        OP_ROWS: begin
          $fdisplay(log_fd, "rows %0d %0d %0d", cycle + 1, a, b);
          for (int i = 0; i < b; i++) begin
            drive_row(row_mem[a+i]);
            @(negedge clk);
          end
          drive_row('0);
        end
        OP_IDLE: repeat (a) @(negedge clk);
        OP_WAIT_LAST: wait_until("last", a, b);
        OP_WAIT_DONE: wait_until("done", a, b);
        default: begin
          $fdisplay(log_fd, "bad_program %0d", pc);
          break;
        end
      endcase
    end
    $fdisplay(log_fd, "end %0d", cycle + 1);
    $fclose(log_fd);
    $finish;
  end

endmodule
