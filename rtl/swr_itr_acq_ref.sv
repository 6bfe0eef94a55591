// Acquisition reference: each bank's step 1/(4 tau), the epoch's phases and the table values per lane.
module swr_itr_acq_ref
  import swr_pkg::*;
  import swr_itr_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  swr_banks_t                     cfg_banks,
    input  logic                           seq_acq_zps,
    input  logic                           seq_acq_push,
    input  logic                           seq_acq_load,
    input  logic          [SWR_BANK_W-1:0] seq_acq_bank,
    output swr_itr_trig_t [ SWR_LANES-1:0] ref_cos_a,     // word v + 1 after word v
    output swr_itr_trig_t [ SWR_LANES-1:0] ref_sin_a,
    output swr_itr_trig_t [ SWR_LANES-1:0] ref_cos_b,     // word v + 3 after word v
    output swr_itr_trig_t [ SWR_LANES-1:0] ref_sin_b
);


  typedef logic [SWR_ITR_REF_W-1:0] phase_t;

  // An eighth of a cycle less half a table step, so the table index rounds to nearest
  localparam phase_t RefOffset = phase_t'((1 << 21) - (1 << 15));

  // REFERENCE STEP OF EACH BANK
  // Every bank's F is kept ready, because a bank load needs it at the edge of its own sos word.
  // E lies within 1,020 of 2^18, so its low twelve bits are e = E - 2^18, and the Newton step
  // R0 (2^19 - E) >> 17 is 2 R0 - ceil(R0 e / 2^17), with a product of twelve rows. That
  // product is registered as its two parts, R0 times the signed top four bits of e and R0
  // times the low byte, which the Newton step subtracts apart.
  typedef struct packed {
    swr_itr_fref_t f;
    phase_t        f3;        // 3F
    phase_t        f5;        // 5F
    phase_t        f7;        // 7F
    phase_t        a_empty;   // 8F less the offset
    phase_t        a_sample;  // 16F less the offset
    phase_t        b_empty;   // 24F less the offset
    phase_t        b_sample;  // 32F less the offset
  } ref_set_t;

  localparam int unsigned R0W = 16;  // every entry of the reciprocal table is below 2^16
  localparam int unsigned EW = 12;
  localparam int unsigned EHighW = 4;
  localparam int unsigned ELowW = EW - EHighW;
  localparam int unsigned CorrHighW = R0W + EHighW + 1;
  localparam int unsigned CorrLowW = R0W + ELowW;

  logic     [SWR_BANKS-1:0][      R0W-1:0] bank_r0_q;
  logic     [SWR_BANKS-1:0][         16:0] bank_tau_q;
  logic     [SWR_BANKS-1:0][       EW-1:0] bank_e_q;
  logic     [SWR_BANKS-1:0][      R0W-1:0] bank_r0_e_q;
  logic     [SWR_BANKS-1:0][CorrHighW-1:0] bank_corr_high_q;  // R0 e, top bits of e
  logic     [SWR_BANKS-1:0][ CorrLowW-1:0] bank_corr_low_q;  // R0 e, low byte of e
  logic     [SWR_BANKS-1:0][      R0W-1:0] bank_r0_corr_q;
  logic     [SWR_BANKS-1:0][         17:0] bank_r1_q;
  ref_set_t [SWR_BANKS-1:0]                bank_ref_q;
  logic     [SWR_BANKS-1:0][         33:0] bank_product_c;
  logic     [SWR_BANKS-1:0][         34:0] bank_newton_c;
  logic     [SWR_BANKS-1:0][         34:0] bank_corr_c;  // R0 e

  for (genvar b = 0; b < SWR_BANKS; b++) begin : g_bank
    logic [1:0][33:0] rows;  // sum and carry

    swr_itr_acq_prod #(
        .A_W     (R0W),
        .A_SIGNED(1'b0),
        .B_W     (18),
        .OUT_W   (34)
    ) u_tau_r0 (
        .prod_a    (bank_r0_q[b]),
        .prod_b    ($signed({1'b0, bank_tau_q[b]})),
        .prod_sum  (rows[0]),
        .prod_carry(rows[1])
    );

    swr_itr_acq_add #(
        .WIDTH(34)
    ) u_tau_r0_add (
        .add_a  (rows[0]),
        .add_b  (rows[1]),
        .add_sum(bank_product_c[b])
    );

    // 2^18 R0 - R0 e
    assign bank_corr_c[b] = (35'($signed(bank_corr_high_q[b])) <<< ELowW) + 35'(bank_corr_low_q[b]);
    assign bank_newton_c[b] = {1'b0, bank_r0_corr_q[b], 18'd0} - bank_corr_c[b];
  end

  // These registers have no reset, so a sector that starts in the first cycle after reset finds them ready.
  always_ff @(posedge clk) begin
    for (int b = 0; b < SWR_BANKS; b++) begin
      swr_itr_fref_t f;

      bank_r0_q[b]  <= R0W'(swr_itr_recip_tau(cfg_banks[b].itr.tau[29:23]));
      bank_tau_q[b] <= cfg_banks[b].itr.tau[30:14];

      bank_e_q[b]    <= bank_product_c[b][25:14];
      bank_r0_e_q[b] <= bank_r0_q[b];

      bank_corr_high_q[b] <= $signed(bank_e_q[b][EW-1:ELowW]) * $signed({1'b0, bank_r0_e_q[b]});
      bank_corr_low_q[b]  <= bank_e_q[b][ELowW-1:0] * bank_r0_e_q[b];
      bank_r0_corr_q[b] <= bank_r0_e_q[b];

      bank_r1_q[b] <= 18'(bank_newton_c[b] >> 17);

      f = swr_itr_fref_t'(bank_r1_q[b]) << 5;
      bank_ref_q[b] <= '{
          f: f,
          f3: (phase_t'(f) << 1) + phase_t'(f),
          f5: (phase_t'(f) << 2) + phase_t'(f),
          f7: (phase_t'(f) << 3) - phase_t'(f),
          a_empty: (phase_t'(f) << 3) - RefOffset,
          a_sample: (phase_t'(f) << 4) - RefOffset,
          b_empty: (phase_t'(f) << 4) + (phase_t'(f) << 3) - RefOffset,
          b_sample: (phase_t'(f) << 5) - RefOffset
      };
    end
  end

  // tau lies below 2, and bits below 2^-16 do not enter F
  logic unused_tau;
  assign unused_tau = ^{cfg_banks[0].itr.tau[31], cfg_banks[0].itr.tau[13:0],
                        cfg_banks[1].itr.tau[31], cfg_banks[1].itr.tau[13:0],
                        cfg_banks[2].itr.tau[31], cfg_banks[2].itr.tau[13:0]};

  // REFERENCE OF THE EPOCH
  ref_set_t epoch_ref_q;
  ref_set_t bank_ref_c;
  ref_set_t ref_c;

  always_comb begin
    unique case (seq_acq_bank)
      2'd1:    bank_ref_c = bank_ref_q[1];
      2'd2:    bank_ref_c = bank_ref_q[2];
      default: bank_ref_c = bank_ref_q[0];
    endcase
    ref_c = seq_acq_load ? bank_ref_c : epoch_ref_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_ref_q <= '0;
    end else if (seq_acq_load) begin
      epoch_ref_q <= bank_ref_c;
    end
  end

  // LANE PHASES AND TABLES
  // The tables are not ready for words 0 to 3 of an epoch, which no block uses.
  phase_t                        base_a_q;  // lane 0 of word v + 2 after word v
  phase_t                        base_b_q;  // lane 0 of word v + 4 after word v
  phase_t        [SWR_LANES-1:0] lane_q;  // j F
  swr_itr_trig_t [SWR_LANES-1:0] cos_a_q;
  swr_itr_trig_t [SWR_LANES-1:0] sin_a_q;
  swr_itr_trig_t [SWR_LANES-1:0] cos_b_q;
  swr_itr_trig_t [SWR_LANES-1:0] sin_b_q;
  phase_t        [SWR_LANES-1:0] lane_c;

  always_comb begin
    lane_c[0] = '0;
    lane_c[1] = phase_t'(ref_c.f);
    lane_c[2] = phase_t'(ref_c.f) << 1;
    lane_c[3] = ref_c.f3;
    lane_c[4] = phase_t'(ref_c.f) << 2;
    lane_c[5] = ref_c.f5;
    lane_c[6] = ref_c.f3 << 1;
    lane_c[7] = ref_c.f7;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_a_q <= '0;
      base_b_q <= '0;
      lane_q   <= '0;
      cos_a_q  <= '0;
      sin_a_q  <= '0;
      cos_b_q  <= '0;
      sin_b_q  <= '0;
    end else begin
      if (seq_acq_push) begin
        for (int j = 0; j < SWR_LANES; j++) begin
          logic [7:0] index_a;
          logic [7:0] index_b;
          index_a = 8'((base_a_q + lane_q[j]) >> 16);
          index_b = 8'((base_b_q + lane_q[j]) >> 16);
          cos_a_q[j] <= swr_itr_cos(index_a);
          sin_a_q[j] <= swr_itr_sin(index_a);
          cos_b_q[j] <= swr_itr_cos(index_b);
          sin_b_q[j] <= swr_itr_sin(index_b);
        end
      end

      if (seq_acq_zps) begin
        base_a_q <= seq_acq_push ? ref_c.a_sample : ref_c.a_empty;
        base_b_q <= seq_acq_push ? ref_c.b_sample : ref_c.b_empty;
        lane_q   <= lane_c;
      end else if (seq_acq_push) begin
        base_a_q <= base_a_q + (phase_t'(epoch_ref_q.f) << 3);
        base_b_q <= base_b_q + (phase_t'(epoch_ref_q.f) << 3);
      end
    end
  end

  assign ref_cos_a = cos_a_q;
  assign ref_sin_a = sin_a_q;
  assign ref_cos_b = cos_b_q;
  assign ref_sin_b = sin_b_q;

endmodule
