Front end
=========

The front end takes the registered ADC word and the registered formatter gates,
builds the sector's words, and corrects every sample in a five-stage pipeline:
baseline subtraction, quadratic asymmetry correction and gain. Two loops run on
the error that the equalizer returns, over the whole preamble and on the quiet
bits of the data. The baseline loop removes the DC offset and the gain loop owns
the signal amplitude, which is why the FIR main tap is fixed.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - type
     - meaning
   * - ``clk``, ``rst_n``
     - in
     - ``logic``
     - clock and asynchronous reset, active low
   * - ``top_fe_adc_valid``
     - in
     - ``logic``
     - registered ``adc_valid``
   * - ``top_fe_adc_data``
     - in
     - ``swr_adc_t [7:0]``
     - registered ADC samples, index 0 oldest
   * - ``top_fe_read_gate``
     - in
     - ``logic``
     - registered read gate
   * - ``top_fe_servo_gate``
     - in
     - ``logic``
     - registered servo gate
   * - ``cfg_fe_sector``
     - in
     - ``swr_sector_t``
     - sector start decision, ``start`` set on the sector's first cycle
   * - ``cfg_banks``
     - in
     - ``swr_banks_t``
     - the three parameter banks
   * - ``tad_fe_erase``
     - in
     - ``logic [7:0]``
     - erasure flags of the ADC word that was at the port four cycles earlier,
       zero in the reduced build
   * - ``eq_loop_fb``
     - in
     - ``swr_fb_word_t``
     - returned y, tentative decisions and error
   * - ``fe_itr_word``
     - out
     - ``swr_x_word_t``
     - corrected samples with the sector's control
   * - ``fe_cfg_snap_hdr``
     - out
     - ``swr_snap_hdr_t``
     - save-buffer write, one cycle
   * - ``fe_cfg_snap``
     - out
     - ``swr_fe_snap_t``
     - baseline and gain for that write

Cycle numbers below count from the cycle in which an ADC word is at the input
ports (cycle c). Its output word is on ``fe_itr_word`` in cycle c+5.

Words and sectors
-----------------

The front end keeps the previous cycle's servo gate and an in-sector flag, both
reset to zero. In each cycle exactly one of these cases applies, in this order:

.. list-table::
   :header-rows: 1

   * - case
     - word written
   * - ``cfg_fe_sector.start``
     - the sector's first word, with ``sos`` set, ``bank_load``, ``bank``, ``seq``,
       ``snap_en`` and ``status.bank_miss`` taken from ``cfg_fe_sector``. The
       in-sector flag is set.
   * - in sector, read gate high
     - a word if ``adc_valid`` is high or the servo gate differs from the previous
       cycle's. ``servo`` is the servo gate.
   * - in sector, read gate low
     - a control-only word with ``abort`` set and ``servo`` equal to the servo
       gate. The in-sector flag is cleared.
   * - otherwise
     - none, the ADC word is dropped

Every word carries the sector's ``bank``, ``seq``, ``snap_en`` and
``status.bank_miss``. ``bank_load`` is set on the first word only. A word written
with ``adc_valid`` low is control-only (``empty`` set) and its samples are zero.
``preamble``, ``dend``, ``close``, ``lane`` and every other status bit are zero.
``erase`` is ``tad_fe_erase`` in cycle c+4 for a word with samples, and zero for a
control-only word.

We expect the commit controller to raise ``start`` only on the first cycle with
read gate high and servo gate low after read gate rose, so a sector start never
meets an open sector. The checker asserts this.

Parameters
----------

On a sector's first word with ``bank_load`` set, at the end of cycle c, the front
end loads from ``cfg_banks[bank].fe``:

* ``asym_alpha``, ``base_en``, ``gain_en``, ``base_shift``, ``gain_shift``,
  ``base_shift_data`` and ``gain_shift_data`` into its parameter registers,
* the loop accumulators from ``base_init`` and ``gain_init`` (see below).

The loop state is not reloaded on a sector of the same bank, so the adapted
values carry over from one sector to the next. Between the last sample word of a
sector and the next sector's first word there are at least two cycles (the abort
word and a cycle with read gate low), so no sample is corrected with a mix of two
banks' values.

Datapath
--------

Every value is a two's complement integer. ``round(v, n)`` is ``(v + 2^(n-1)) >>> n``
(round half up), and ``sat(v, w)`` clips to the signed range of ``w`` bits. The
names below are the integer codes.

.. list-table::
   :header-rows: 1

   * - name
     - width
     - scale
   * - ADC sample ``a``
     - s6
     - 1 ADC LSB
   * - baseline ``B``
     - s12
     - 1/64 ADC LSB
   * - gain ``G``
     - u12
     - 1/1024
   * - asymmetry ``A`` (``asym_alpha``)
     - s8
     - 1/4096 per ADC LSB
   * - restored sample ``d``, output ``x``
     - s8
     - 1/4 ADC LSB

Each of the eight samples goes through the same steps. ``B``, ``G`` and ``H``
are the register values in the cycle named.

.. list-table::
   :header-rows: 1

   * - registered at the end of
     - value
   * - c+1
     - ``d = sat(round(64*a - B, 4), 8)``, with ``B`` of cycle c+1
   * - c+2
     - ``Q = d*d`` (u15) and ``M = G*d`` (s21), with ``G`` of cycle c+1
   * - c+3
     - ``P = H*Q`` (s27), with ``H`` of cycle c+3, registered as the two
       products of ``H`` with the low 8 and the high 7 bits of ``Q``
   * - c+4
     - ``x = sat(round(64*M + P, 16), 8)``, forced to zero on a control-only word

``H`` is the gain-weighted asymmetry ``round(G*A, 8)`` (s13). The product and the
rounding are registered one after the other, so ``H`` in cycle t comes from the
``G`` and ``A`` of cycle t-2. ``M`` takes ``G`` from a copy delayed by one cycle,
so a word sees the same ``G`` in ``M`` and in ``P``. In real terms the output is
``g * (d + alpha * d^2)`` with ``d`` in ADC LSB, ``g = G/1024`` and
``alpha = A/4096``.

Loops
-----

The loops update from words of ``eq_loop_fb``. A returned word in cycle f is
used when all of these hold:

* ``ctl.valid`` is set and ``ctl.empty``, ``ctl.servo`` and every ``ctl.erase``
  bit are clear,
* its ``ctl.seq`` equals the sequence number of the last sector started, checked
  in cycle f+2, and a sector has started since reset,
* the loop's enable (``base_en`` or ``gain_en``) is set in cycle f+2.

A used word with ``ctl.preamble`` set is a preamble word, and any other used word
is a data word. A loop is frozen during the servo gate, over erased samples and
outside sectors, and a late word of an older sector never moves the state of a
newer one. The adapted state carries over from sector to sector of the same
bank.

In the data the loops must not take the directions that belong to the
transition-shift estimates. A common shift of the two run-1 classes changes the
amplitude of dense patterns, and a difference between rising and falling
classes moves the mean of the samples. A data word therefore counts only its
quiet lanes, whose samples no transition's shift reaches. A transition into bit
t moves the equalized samples of bits t-2 to t+2 (see the accuracy study in the
LTS chapter), so lane i is quiet when the decisions of bits i-3 to i+2 are all
equal. Bits i+1 and i+2 must lie in the word, so only lanes 0 to 5 can be quiet.
Bits before lane 0 are the last three decisions of the previous returned word
with ``ctl.valid`` set and ``ctl.empty`` clear, whatever its sector. Every lane
of a preamble word counts, because the preamble holds only run-2 transitions,
whose mean the LTS loop holds at zero.

With ``q_i`` set for a counted lane, lane i's error ``e_i`` (s9), and
``s_i = +1`` where ``ahat[i]`` is set and ``-1`` where it is clear, the sums are

* ``SE = q_0*e_0 + ... + q_7*e_7`` (s12), for the baseline,
* ``SA = q_0*s_0*e_0 + ... + q_7*s_7*e_7`` (s13), for the gain.

Each sum is formed as four sums of two lanes, registered at the end of cycle f,
and their total, shifted into the step below and registered at the end of f+1.
At the end of f+2 the accumulators take

* ``acc_b = sat(acc_b + ((SE << 8) >>> base_shift), 20)``,
* ``acc_g = min(max(acc_g - ((SA << 8) >>> gain_shift), 0), 2^24 - 1)``,

for a preamble word, and for a data word

* ``acc_b = sat(acc_b + ((SE << 8) >>> base_shift_data), 20)``,
* ``acc_g = min(max(acc_g - ((SA << 12) >>> gain_shift_data), 0), 2^24 - 1)``,

where ``>>>`` is an arithmetic shift (floor). A data shift of zero holds its
loop in the data. The data gain step is 16 times the preamble's at the same
shift, because only about one bit in 43 counts in the data. ``B = acc_b >>> 8``
and ``G = acc_g >> 12``, so a returned word in cycle f first moves ``B`` and ``G`` in
cycle f+3. The first ADC word that sees the change is the one at the input in
cycle f+2, for both loops.

The loops must follow an amplitude that drifts by up to 5 % and a baseline that
drifts by up to 0.05 A per 40,000-bit sector, running on from sector to
sector, where A is the peak of an isolated transition. Over the second half of
the third such sector the gain must stay within 2 % and the baseline within
0.02 A of the values that held the samples at their level at the start of the
data. The data are taken as random (scrambled), so that about one bit in 43
counts. A sector of dense data has no quiet lane, and its loops hold.

At the accuracy SNR of the default channel, ``gain_shift_data`` and
``base_shift_data`` of 3 give time constants of about 9,000 and 11,000 bits.
In the floating-point chain (the accuracy study in the LTS chapter) the
lagging loops leave a DC and gain error that the run-1 and run-4+ classes take
up. On one seed per case the worst class error is 0.025 T to 0.034 T under the
drift (``make lts-study PART=drift``) against 0.011 T to 0.017 T without it
(``PART=design``), so the estimates are not inside their target under this
drift. In the same drift runs the gain ends 1.4 % to 2.3 % off after the third
sector and the baseline 0.004 A to 0.013 A, so the 2 % gain bound of the
top-level drift test is missed in two of the four cases. Loops held on the
preamble alone do not follow it at all, and those runs slipped bits.

Both data shifts must be 3 or more. On long-run data a word can have six
quiet lanes, and with the loop delay of about 20 cycles a shift of 1 diverges
and 2 rings. The register does not clamp them.

The words between the end of the preamble and the sync decision still carry
``ctl.preamble`` and count on every lane at the preamble steps. These are the
sync mark and about 100 data bits of each sector, or the whole sync window of
a sector that closes with ``no_sync``. At the preamble shifts of the LTS tests
(6 and 4) their pull on the loops is small, but it is not zero.

A bank load sets ``acc_b = base_init << 8`` and ``acc_g = gain_init << 12``. It
takes priority over a loop update at the same clock edge. Reset leaves
``acc_b = 0`` and ``acc_g = 1024 << 12`` (unity gain), and the snapshot's held
values at 0 and 1024.

Snapshot
--------

The front end learns of a sector's close when the close comes back on the
feedback bus. For a returned word in cycle f with ``ctl.valid``, ``ctl.close``
and ``ctl.snap_en`` set, ``fe_cfg_snap_hdr`` is valid in cycle f+3 with the
word's ``seq`` and ``bank``, and ``fe_cfg_snap`` holds ``B`` and ``G`` of that
sector at its close:

* if no later sector has started (``cfg_fe_sector.start``) before cycle f+2, the
  values after the updates at the end of cycle f+2, not counting a bank load at
  that edge. The close word's own update is then included.
* otherwise, the values at the start of the sector that followed it, which are
  the state after the updates at the end of that start cycle and before its bank
  load.

The second rule covers a next sector that starts before the close returns, which
happens when read gate is low for less than the loop delay of about 20 cycles.
Feedback of the older sector is dropped from that start on, so the values at the
start are its final state. The front end keeps one such value per save buffer,
taken at the start that follows a sector with ``snap_en`` and tagged with that
sector's number. Further sectors that start before the close returns do not
touch it, because none of them can be given the same buffer while it is busy.
The rule therefore holds for any read-gate gap and any number of short sectors
in between.
