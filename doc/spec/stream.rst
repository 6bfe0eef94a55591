Stream, sectors and unit interfaces
===================================

The read channel is one valid-qualified pipeline on one clock. A word holds eight
samples (or eight bits on the bit grid) and a control struct, ``swr_ctl_t``, which
is defined once in ``swr_pkg``. Every stage moves the struct with its data, so a
marker always sits on the word that it describes.

Words and stages
----------------

* ``ctl.valid`` moves a word. Each pipeline register loads when the valid bit
  entering it is set, and the valid bit itself moves every cycle, so a word never
  waits in a stage for a later word to push it out.
* ``ctl.empty`` marks a control-only word. Its samples are zero and carry no
  information. A stage passes it on in order and counts it nowhere.
* The disk side has no backpressure. The only stall in the block is the AXI4-Stream
  output, behind the output buffer.

Sector markers
--------------

The front end stamps a sector's fields on every word of the sector: the bank tag,
the sequence number, ``snap_en`` and the sticky ``status.bank_miss``. The markers
below sit on one word each.

.. list-table::
   :header-rows: 1

   * - marker
     - placed by
     - word
   * - ``sos``
     - front end
     - first word of the sector, together with ``bank_load`` where it applies
   * - ``servo``
     - front end
     - every word while the servo gate is high, including a control-only word on
       each servo gate edge
   * - ``abort``
     - front end
     - a control-only word on the cycle after read gate falls, even when
       ``adc_valid`` is low
   * - ``preamble``
     - timing recovery
     - every bit-grid word before the word that holds data bit 0
   * - ``dend``
     - timing recovery
     - the word that holds the last data bit, with its lane in ``ctl.lane``
   * - ``close``
     - timing recovery
     - exactly one word per sector, with the closing status

The front end writes a control-only word for every gate edge, because the AFE may
stop ``adc_valid`` on the same cycle as read gate falls. A marker that waited for a
sample word would then never enter the pipeline.

Close
-----

Every sector ends with exactly one close, placed by timing recovery, which is the
first unit that knows both the gate events and the data start.

* Normal close: on the word that holds the last tail bit, which is data bit
  ``L + 31`` for a data length of ``L`` bits. ``dend`` is a position marker only.
  It closes nothing, and the postamble samples of the tail are real samples.
* Abort by read gate: an ``abort`` word that reaches timing recovery before the
  normal close has been emitted. Timing recovery flushes its look-ahead word and
  packer, pads the pending bits of the last word with zero samples, and emits the
  close with ``status.abort_rg`` on the next word. An ``abort`` word after the close
  is dropped.
* Abort by servo gate: a ``servo`` word after the data start and before the close.
  The close carries ``status.abort_sg``. A servo gate inside the preamble or the sync
  search suspends acquisition instead and closes nothing.
* No sync: when the programmed search window ends without a sync mark. The close
  is a control-only word with ``status.no_sync``, and the sector has no data.
* ITR overrun: when the interpolator's carry exceeds one instant. The close carries
  ``status.itr_overrun``.

After its close a sector passes no more words. Words that arrive between the close
and the next ``sos`` are dropped by timing recovery. Read gate must rise inside
the preamble at least 194 bits before the first bit of the sync mark, and the
mark must end at least one bit before the last bit of the search window (timing
recovery, Sync mark). Read gate
must stay high until the ADC word that holds the last tail bit's sample and two
more words have entered the block, so that the interpolator has its look-ahead.
If it falls earlier, the sector is aborted, unless the abort's flush forms the
word that holds the last tail bit, which then takes the normal close (timing
recovery, Close).

The detector zero-fills branch metrics only after the close. Windows that are open
when the close arrives run their full schedule, with zero-information metrics for
the bits whose samples never arrived. A window with no data bits before the close
is never launched. The close leaves the merge behind the sector's last window, and
the merge reports the sector's bank to the configuration unit's open-sector count.

Data length
-----------

The data length is programmed in 8-bit words, from 16 to 5,120 words (128 to
40,960 bits). The lower limit lets timing recovery place ``dend`` and the normal
close after its sync decision, which trails the data start by the equalizer's
loop delay.

Bank loading
------------

Each unit loads every parameter it uses when a word with ``bank_load`` reaches it.
It loads from the bank named by the word's own tag, not from the active bank. Each
unit receives all three banks (``swr_banks_t``) and selects one with the tag. A
bank that is active or draining is write-protected until its sectors have closed,
so the bank that a sector started on cannot change while any unit still has to
load from it, however far the load flag has to travel.

The bank-load flag is set on the first sector after reset and on every sector
whose bank differs from the previous sector's.

Snapshots
---------

Each adapting unit writes its adapted state into save buffer ``seq[0]`` as the
close of a sector with ``snap_en`` set passes it. The configuration unit decides
``snap_en`` at the sector start and the front end stamps it on every word of the
sector, so whichever word closes the sector carries it.

Unit interfaces
---------------

Signals between units are named source_destination_meaning. The bank view
``cfg_banks`` goes to every unit that has parameters.

.. list-table::
   :header-rows: 1

   * - signal
     - type
     - meaning
   * - ``cfg_fe_sector``
     - ``swr_sector_t``
     - sector start decision, on the cycle of the registered gates' sector start
   * - ``fe_itr_word``
     - ``swr_x_word_t``
     - corrected and gain-controlled samples
   * - ``itr_eq_word``
     - ``swr_z_word_t``
     - bit-grid samples, 8 bits a word
   * - ``itr_det_sync``
     - ``swr_sync_pos_t``
     - data-start position of the sector
   * - ``itr_fmt_sync_found``
     - ``logic``
     - one-cycle pulse to the formatter port
   * - ``eq_det_word``
     - ``swr_y_word_t``
     - equalized samples
   * - ``eq_loop_fb``
     - ``swr_fb_word_t``
     - y, tentative decisions and error for the front-end, timing and LMS loops
   * - ``det_ddnp_bm_req[e]``
     - ``swr_bm_req_t``
     - one radix-4 step of engine e
   * - ``ddnp_det_bm[e]``
     - ``swr_bm_set_t``
     - its 64 metrics, a fixed number of cycles later
   * - ``det_dec_word``
     - ``swr_dec_word_t``
     - decisions, LLRs and the bits' equalized samples, in order
   * - ``det_cfg_close``
     - ``swr_close_t``
     - a sector's close has left the merge
   * - ``eq_ddnp_tgt``, ``lts_ddnp_est``
     - ``swr_tgt_upd_t``, ``swr_lts_upd_t``
     - tagged target and class-estimate updates
   * - ``<unit>_cfg_snap``
     - ``swr_snap_hdr_t`` and the unit's snapshot struct
     - a save-buffer write
