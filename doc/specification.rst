Seaward-RC specification
========================

Seaward-RC turns 6-bit ADC samples from a HAMR read head into 6-bit LLRs for an
LDPC decoder. It runs on one 480 MHz clock and moves eight samples per cycle,
which is 3.84 Gb/s. The samples are corrected and gain-controlled, resampled onto
the bit grid, equalized to an adaptive 3-tap monic target, and detected by six
windowed radix-4 SOVA engines whose branch metrics come from a data-dependent
noise-predictive table. An LTS loop and the DDNP adaptation keep that table
tuned. Per-head, per-zone parameter banks switch at sector starts without losing
a sample.

The chapters below fix the arithmetic of every datapath, fully enough for the
reference model in ``dv/model`` to be written from them without the RTL. What is
seen at the ports and registers is in the interface document.

.. toctree::
   :maxdepth: 1

   interface
   spec/stream
   spec/fe
   spec/itr
   spec/eq
   spec/det
   spec/ddnp
   spec/lts
   spec/cfg
   spec/out
   spec/tad
   spec/mon
   design_review
   synthesis
   layout
   test_plan

Units
-----

.. list-table::
   :header-rows: 1

   * - unit
     - job
     - latency line (cycles)
   * - ``swr_adc_reg``
     - input port registers of the ADC word and the formatter's gates
     - 1
   * - ``swr_fe``
     - baseline restore, quadratic MR-asymmetry correction, digital gain loop
     - 5
   * - ``swr_itr``
     - interpolated timing recovery, acquisition, sync-mark detection, packer
     - 8
   * - ``swr_eq``
     - 10-tap FIR, LMS, monic target, tentative decisions, loop errors
     - 5
   * - ``swr_det``
     - framer, scheduler, six SOVA engines, in-order merge, sample delay
     - 2 + 8 + 192 + 85 + 4, with a warm-up lead of -4
   * - ``swr_ddnp``
     - DDNP table copies, six branch-metric lanes, adaptation
     - inside the detector's line
   * - ``swr_lts``
     - per-class transition-shift estimation and mean-table corrections
     - off the latency path
   * - ``swr_cfg``
     - APB4 registers, three banks, two save buffers, commit controller, irq
     -
   * - ``swr_out``
     - beat packing, two-sector buffer, sector records, AXI4-Stream master
     - inside the merge's line
   * - ``swr_tad``
     - thermal-asperity and media-defect detector, optional
     - beside ``swr_fe``
   * - ``swr_mon``
     - per-sector equalizer error sums, SNR estimate, reliability histogram and
       margin count, optional
     - off the main path

The input port registers (``swr_adc_reg``) and the output port registers add
one cycle each. The budget from the ADC
word that holds a bit's sample to the first beat that carries its LLR totals 307
cycles against the requirement of at most 320.
