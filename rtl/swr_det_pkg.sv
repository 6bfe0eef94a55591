// Detector geometry, internal widths and the window items between its units.
package swr_det_pkg;

  import swr_pkg::*;

  // SLOTS AND STEPS
  localparam int unsigned DET_SLOTS = 2 * SWR_ENGINES;  // window slots
  localparam int unsigned DET_SLOT_W = 4;
  localparam int unsigned DET_ENGINE_W = 3;
  localparam int unsigned DET_STEPS = (SWR_WARM_BITS + SWR_WIN_BITS + SWR_TAIL_BITS) / 2;
  localparam int unsigned DET_STEP_W = 7;
  localparam int unsigned DET_FIRST_STEP = SWR_WARM_BITS / 2;  // window 0 starts here
  localparam int unsigned DET_ROW_STEP = DET_FIRST_STEP + 2;  // first step with a row
  localparam int unsigned DET_LAST_DATA_ROW = (SWR_WARM_BITS + SWR_WIN_BITS) / 2 + 1;

  // SLOT BUFFER
  localparam int unsigned DET_POS = 2 * DET_STEPS + 2;  // positions -2 to 191
  localparam int unsigned DET_POS_W = 8;
  localparam int unsigned DET_SMP_W = SWR_Y_W + 1;  // slot sample, erasure flag on top
  localparam int unsigned DET_NBITS_W = 8;  // data bits of a window, 0 to 128

  // METRICS AND ROWS
  localparam int unsigned DET_PM_W = 14;
  localparam int unsigned DET_PENALTY = 4096;  // start penalty of window 0
  localparam int unsigned DET_REL_W = 5;
  localparam int unsigned DET_REL_MAX = (1 << DET_REL_W) - 1;
  localparam int unsigned DET_FIELD_W = 4 + 2 * DET_REL_W;
  localparam int unsigned DET_ROW_W = SWR_STATES * DET_FIELD_W;
  localparam int unsigned DET_MEM_ROWS = 160;
  localparam int unsigned DET_MEM_ADDR_W = 8;
  localparam int unsigned DET_HALF_BASE = 80;  // first row of slot B

  // SAMPLE DELAY
  localparam int unsigned DET_DELAY_WORDS = 320;
  localparam int unsigned DET_DELAY_ADDR_W = 9;
  localparam int unsigned DET_DELAY_W = SWR_LANES * (SWR_Y_W + 1);

  // MERGE
  localparam int unsigned DET_WORDS_W = 5;  // data words of a window, 0 to 16
  localparam int unsigned DET_REORDER_W = 1 + DET_REL_W;  // hard bit and reliability

  typedef logic [DET_SMP_W-1:0] det_smp_t;
  typedef logic [DET_PM_W-1:0] det_pm_t;
  typedef logic [DET_REL_W-1:0] det_rel_t;
  typedef logic [SWR_STATES-1:0][DET_PM_W-1:0] det_pm_set_t;

  // One state's field of a decision row
  typedef struct packed {
    logic [1:0]           winner;
    logic                 older_bit;   // bit 0 of the older loser
    logic [DET_REL_W-1:0] older_diff;
    logic                 newer_bit;   // bit 1 of the newer loser
    logic [DET_REL_W-1:0] newer_diff;
  } det_field_t;

  typedef det_field_t [SWR_STATES-1:0] det_row_t;

  // Window launch parameters
  typedef struct packed {
    logic [SWR_BANK_W-1:0] bank;
    logic [3:0]            llr_shift;
    logic                  first;        // window 0 of its sector
    logic [3:0]            start_state;
    logic                  phase;        // (k div 12) mod 2
  } det_win_t;

  // Framer to scheduler to merge
  typedef struct packed {
    logic                        has_window;
    logic [DET_SLOT_W-1:0]       slot;
    det_win_t                    win;
    swr_ctl_t                    sector;      // control of the sector's sos word
    logic [DET_DELAY_ADDR_W-1:0] delay_addr;  // word holding data bit 0
    logic [SWR_LANE_W-1:0]       lane;        // lane of data bit 0
    logic                        has_close;   // close after the window
    swr_ctl_t                    close;
  } det_item_t;

  // Forward pass end to the backward unit
  typedef struct packed {
    logic                   valid;
    logic                   slot;        // 0 for slot A, 1 for slot B
    logic                   descending;
    logic [3:0]             end_state;
    logic [DET_NBITS_W-1:0] nbits;
  } det_job_t;

  // SLOT MAPPING
  function automatic logic [DET_ENGINE_W-1:0] det_engine_of(input logic [DET_SLOT_W-1:0] slot);
    return (slot >= DET_SLOT_W'(SWR_ENGINES)) ? DET_ENGINE_W'(slot - DET_SLOT_W'(SWR_ENGINES)) :
        DET_ENGINE_W'(slot);
  endfunction

  function automatic logic det_half_of(input logic [DET_SLOT_W-1:0] slot);
    return slot >= DET_SLOT_W'(SWR_ENGINES);
  endfunction

  // MODULO COMPARE
  function automatic logic det_pm_less(input det_pm_t a, input det_pm_t b);
    det_pm_t difference;
    difference = a - b;
    return difference[DET_PM_W-1];
  endfunction

  // Decision row address of a step within its slot's half
  function automatic logic [DET_MEM_ADDR_W-1:0] det_row_addr(
      input logic slot, input logic descending, input logic [DET_STEP_W-1:0] step);
    logic [DET_MEM_ADDR_W-1:0] offset;
    offset = descending ? DET_MEM_ADDR_W'(DET_STEPS - 1 - 32'(step)) :
        DET_MEM_ADDR_W'(32'(step) - DET_ROW_STEP);
    return slot ? offset + DET_MEM_ADDR_W'(DET_HALF_BASE) : offset;
  endfunction

endpackage
