// Eight 6-tap fractional interpolators behind the NCO.
module swr_itr_interp
  import swr_pkg::*;
  import swr_itr_pkg::*;
(
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    input  swr_itr_slot_t                                         nco_slot,
    input  logic          [   SWR_LANES-1:0][ SWR_ITR_BASE_W-1:0] nco_base,
    input  logic          [   SWR_LANES-1:0][SWR_ITR_PHASE_W-1:0] nco_phase,
    input  logic          [SWR_ITR_HIST-1:0][        SWR_X_W-1:0] nco_window,
    input  logic          [SWR_ITR_HIST-1:0]                      nco_window_erase,
    output swr_itr_slot_t                                         interp_slot,
    output logic          [   SWR_LANES-1:0][        SWR_Z_W-1:0] interp_z,
    output logic          [   SWR_LANES-1:0]                      interp_erase
);

  localparam int unsigned Depth = 4;
  localparam int unsigned HalfW = SWR_ITR_PROD_W + 2;
  localparam int unsigned Offset = SWR_LANES - 2;  // window index of the base sample's tap 0, less the base

  typedef logic signed [SWR_ITR_PROD_W-1:0] prod_t;
  typedef logic signed [HalfW-1:0] half_t;
  typedef logic signed [SWR_ITR_ACC_W-1:0] acc_t;

  // SLOT DELAY
  swr_itr_slot_t [Depth-1:0] slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q <= '0;
    end else begin
      slot_q[0] <= nco_slot;
      for (int s = 1; s < Depth; s++) begin
        slot_q[s] <= slot_q[s-1];
      end
    end
  end

  // SELECT
  swr_itr_coef_row_t [SWR_LANES-1:0]                                coef;
  logic              [SWR_LANES-1:0][SWR_ITR_TAPS-1:0][SWR_X_W-1:0] taps_c;
  logic              [SWR_LANES-1:0]                                erase_c;

  for (genvar j = 0; j < SWR_LANES; j++) begin : g_table
    swr_itr_taps u_taps (
        .phase(nco_phase[j]),
        .coef (coef[j])
    );
  end

  // Padded to 32 entries so that every 5-bit index reads a defined sample
  logic [31:0][SWR_X_W-1:0] window_pad;
  logic [31:0]              erase_pad;

  assign window_pad = {((32 - SWR_ITR_HIST) * SWR_X_W)'(0), nco_window};
  assign erase_pad  = {(32 - SWR_ITR_HIST)'(0), nco_window_erase};

  always_comb begin
    for (int j = 0; j < SWR_LANES; j++) begin
      logic [4:0] first;
      first = 5'(signed'(nco_base[j])) + 5'(Offset);
      for (int i = 0; i < SWR_ITR_TAPS; i++) begin
        taps_c[j][i] = window_pad[first+5'(i)];
      end
      erase_c[j] = erase_pad[first+5'd2] || erase_pad[first+5'd3];
    end
  end

  swr_itr_coef_row_t [SWR_LANES-1:0]                                coef_q;
  logic              [SWR_LANES-1:0][SWR_ITR_TAPS-1:0][SWR_X_W-1:0] taps_q;
  logic              [SWR_LANES-1:0]                                erase_q1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coef_q   <= '0;
      taps_q   <= '0;
      erase_q1 <= '0;
    end else if (nco_slot.valid) begin
      coef_q   <= coef;
      taps_q   <= taps_c;
      erase_q1 <= erase_c;
    end
  end

  // MULTIPLY
  prod_t [SWR_LANES-1:0][SWR_ITR_TAPS-1:0] prod_q;
  logic  [SWR_LANES-1:0]                   erase_q2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prod_q   <= '0;
      erase_q2 <= '0;
    end else if (slot_q[0].valid) begin
      for (int j = 0; j < SWR_LANES; j++) begin
        for (int i = 0; i < SWR_ITR_TAPS; i++) begin
          prod_q[j][i] <= prod_t'($signed(taps_q[j][i]) * $signed(coef_q[j][i]));
        end
      end
      erase_q2 <= erase_q1;
    end
  end

  // PARTIAL SUMS
  half_t [SWR_LANES-1:0][1:0] half_q;
  logic  [SWR_LANES-1:0]      erase_q3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_q   <= '0;
      erase_q3 <= '0;
    end else if (slot_q[1].valid) begin
      for (int j = 0; j < SWR_LANES; j++) begin
        half_q[j][0] <= half_t'(prod_q[j][0]) + half_t'(prod_q[j][1]) + half_t'(prod_q[j][2]);
        half_q[j][1] <= half_t'(prod_q[j][3]) + half_t'(prod_q[j][4]) + half_t'(prod_q[j][5]);
      end
      erase_q3 <= erase_q2;
    end
  end

  // ROUND AND SATURATE
  function automatic logic [SWR_Z_W-1:0] round_sat(input acc_t acc);
    acc_t rounded;
    rounded = (acc + acc_t'(512)) >>> 10;
    if (rounded > acc_t'(127)) begin
      return SWR_Z_W'(127);
    end else if (rounded < -acc_t'(128)) begin
      return SWR_Z_W'(-128);
    end
    return SWR_Z_W'(rounded);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      interp_z     <= '0;
      interp_erase <= '0;
    end else if (slot_q[2].valid) begin
      for (int j = 0; j < SWR_LANES; j++) begin
        interp_z[j] <= round_sat(acc_t'(half_q[j][0]) + acc_t'(half_q[j][1]));
      end
      interp_erase <= erase_q3;
    end
  end

  assign interp_slot = slot_q[Depth-1];

endmodule
