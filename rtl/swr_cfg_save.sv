// Two save buffers of adapted state with odd-while-written sequence counts.
module swr_cfg_save
  import swr_pkg::*;
#(
    parameter int unsigned WORDS = 74
) (
    input logic clk,
    input logic rst_n,

    // Grant at the sector start, whose bank-load and miss flags are not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input swr_sector_t cfg_fe_sector,
    /* verilator lint_on UNUSEDSIGNAL */

    // Unit writes
    input swr_snap_hdr_t  fe_cfg_snap_hdr,
    input swr_fe_snap_t   fe_cfg_snap,
    input swr_snap_hdr_t  itr_cfg_snap_hdr,
    input swr_itr_snap_t  itr_cfg_snap,
    input swr_snap_hdr_t  eq_cfg_snap_hdr,
    input swr_eq_snap_t   eq_cfg_snap,
    input swr_snap_hdr_t  ddnp_cfg_snap_hdr,
    input swr_ddnp_snap_t ddnp_cfg_snap,
    input swr_snap_hdr_t  lts_cfg_snap_hdr,
    input swr_lts_snap_t  lts_cfg_snap,

    // Register view
    output logic [1:0]                  save_commit_busy,
    output logic                        save_event_done,
    output logic [1:0][WORDS-1:0][31:0] save_apb_words
);

  localparam int unsigned UNITS = 5;
  localparam int unsigned UNIT_FE = 0;
  localparam int unsigned UNIT_ITR = 1;
  localparam int unsigned UNIT_EQ = 2;
  localparam int unsigned UNIT_DDNP = 3;
  localparam int unsigned UNIT_LTS = 4;

  swr_snap_hdr_t [UNITS-1:0] hdr;

  assign hdr[UNIT_FE]   = fe_cfg_snap_hdr;
  assign hdr[UNIT_ITR]  = itr_cfg_snap_hdr;
  assign hdr[UNIT_EQ]   = eq_cfg_snap_hdr;
  assign hdr[UNIT_DDNP] = ddnp_cfg_snap_hdr;
  assign hdr[UNIT_LTS]  = lts_cfg_snap_hdr;

  logic                            busy_q       [2];
  logic           [ SWR_SEQ_W-1:0] grant_seq_q  [2];
  logic           [SWR_BANK_W-1:0] grant_bank_q [2];
  logic           [     UNITS-1:0] written_q    [2];
  logic           [          15:0] count_q      [2];
  logic           [ SWR_SEQ_W-1:0] sector_seq_q [2];
  logic           [SWR_BANK_W-1:0] sector_bank_q[2];
  swr_fe_snap_t                    fe_q         [2];
  swr_itr_snap_t                   itr_q        [2];
  swr_eq_snap_t                    eq_q         [2];
  swr_ddnp_snap_t                  ddnp_q       [2];
  swr_lts_snap_t                   lts_q        [2];

  // WRITE ACCEPTANCE
  logic           [     UNITS-1:0] accept       [2];
  logic           [           1:0] first;
  logic           [           1:0] last;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      for (int u = 0; u < UNITS; u++) begin
        accept[s][u] = hdr[u].valid && (hdr[u].seq[0] == s[0]) && busy_q[s]
                       && (hdr[u].seq == grant_seq_q[s]);
      end
      first[s] = (written_q[s] == '0) && (|accept[s]);
      last[s]  = (|accept[s]) && ((written_q[s] | accept[s]) == '1);
    end
  end

  // BUFFER STATE
  // Bit 0 of the count is set exactly while a buffer is written, so the first
  // write only sets it and the last write clears it and carries into the bits
  // above. That carry is formed as toggles on the ones below each bit, because
  // an adder with the late last-write decision as carry-in ripples behind it.
  logic [15:1] count_carry[2];
  logic [15:0] count_next [2];

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      count_carry[s][1] = 1'b1;
      for (int i = 2; i < 16; i++) begin
        count_carry[s][i] = count_carry[s][i-1] && count_q[s][i-1];
      end
      count_next[s][0] = first[s] && !last[s];
      for (int i = 1; i < 16; i++) begin
        count_next[s][i] = count_q[s][i] ^ (last[s] && count_carry[s][i]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < 2; s++) begin
        busy_q[s]        <= 1'b0;
        grant_seq_q[s]   <= '0;
        grant_bank_q[s]  <= '0;
        written_q[s]     <= '0;
        count_q[s]       <= '0;
        sector_seq_q[s]  <= '0;
        sector_bank_q[s] <= '0;
      end
    end else begin
      for (int s = 0; s < 2; s++) begin
        if (cfg_fe_sector.start && cfg_fe_sector.snap_en && (cfg_fe_sector.seq[0] == s[0])) begin
          busy_q[s]       <= 1'b1;
          grant_seq_q[s]  <= cfg_fe_sector.seq;
          grant_bank_q[s] <= cfg_fe_sector.bank;
        end else if (last[s]) begin
          busy_q[s] <= 1'b0;
        end
        if (|accept[s]) begin
          written_q[s] <= last[s] ? '0 : (written_q[s] | accept[s]);
        end
        if (first[s] || last[s]) begin
          count_q[s] <= count_next[s];
        end
        if (first[s]) begin
          sector_seq_q[s]  <= grant_seq_q[s];
          sector_bank_q[s] <= grant_bank_q[s];
        end
      end
    end
  end

  // CONTENTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < 2; s++) begin
        fe_q[s]   <= '0;
        itr_q[s]  <= '0;
        eq_q[s]   <= '0;
        ddnp_q[s] <= '0;
        lts_q[s]  <= '0;
      end
    end else begin
      for (int s = 0; s < 2; s++) begin
        if (accept[s][UNIT_FE]) begin
          fe_q[s] <= fe_cfg_snap;
        end
        if (accept[s][UNIT_ITR]) begin
          itr_q[s] <= itr_cfg_snap;
        end
        if (accept[s][UNIT_EQ]) begin
          eq_q[s] <= eq_cfg_snap;
        end
        if (accept[s][UNIT_DDNP]) begin
          ddnp_q[s] <= ddnp_cfg_snap;
        end
        if (accept[s][UNIT_LTS]) begin
          lts_q[s] <= lts_cfg_snap;
        end
      end
    end
  end

  // WORD VIEW
  localparam int unsigned FE_WORDS = ($bits(swr_fe_snap_t) + 31) / 32;
  localparam int unsigned ITR_WORDS = ($bits(swr_itr_snap_t) + 31) / 32;
  localparam int unsigned EQ_WORDS = ($bits(swr_eq_snap_t) + 31) / 32;
  localparam int unsigned DDNP_WORDS = ($bits(swr_ddnp_snap_t) + 31) / 32;
  localparam int unsigned LTS_WORDS = ($bits(swr_lts_snap_t) + 31) / 32;
  localparam int unsigned USED_WORDS = 2 + FE_WORDS + ITR_WORDS + EQ_WORDS + DDNP_WORDS + LTS_WORDS;

  if (USED_WORDS != WORDS) begin : g_words_check
    $error("save buffer layout does not fill WORDS");
  end

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      save_apb_words[s] = {
        (32 * LTS_WORDS)'(lts_q[s]),
        (32 * DDNP_WORDS)'(ddnp_q[s]),
        (32 * EQ_WORDS)'(eq_q[s]),
        (32 * ITR_WORDS)'(itr_q[s]),
        (32 * FE_WORDS)'(fe_q[s]),
        22'd0,
        sector_bank_q[s],
        sector_seq_q[s],
        16'd0,
        count_q[s]
      };
    end
  end

  assign save_commit_busy = {busy_q[1], busy_q[0]};
  assign save_event_done  = |last;

endmodule
