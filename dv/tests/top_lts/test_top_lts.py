import functools
import sys
from dataclasses import dataclass
from pathlib import Path

import numpy as np
import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "top"))

import results  # noqa: E402
import test_top  # noqa: E402
from topenv import SectorPlan, make_bank, port_sectors, sector_rows  # noqa: E402
from swr_model import channel, ddnp_float  # noqa: E402
from swr_model.fixed import PKG, wrap  # noqa: E402
from swr_model.lts_measure import TRACKING_CASES, relative_to_run2, tracking_error  # noqa: E402

LTS_EST_LO = 0x0050
LTS_EST_HI = 0x0054
LTS_BANK = 0x0058

SECTOR_BITS = 40000
SECTORS = 3
LTS_SHIFT = 12
DATA_SHIFT = 3
LIMIT_T = 0.02
MAX_SHIFT_T = 0.15
HEAD, ZONE = 6, 21
SAVE_BASE = (0x0200, 0x0400)

# front-end drift that the loops must follow, per sector, and their bounds
AMPLITUDE_DRIFT = 0.05
OFFSET_DRIFT_A = 0.05
GAIN_LIMIT = 0.02
BASE_LIMIT_A = 0.02


@dataclass(frozen=True)
class LtsChannel:
    snr_db: float
    fields: tuple = ()     # (name, value) pairs of ChannelConfig that differ from the default channel
    max_ppm: float = 0.0   # every sector draws its bit-rate offset within +-max_ppm

    def config(self, **more):
        return channel.ChannelConfig(**{"snr_db": self.snr_db, **dict(self.fields), **more})


DEFAULT_CHANNEL = LtsChannel(test_top.ACCURACY_SNR_DB)

# 0.5 code RMS noise on an NRZ level of 18 codes, in a zone at tau 1.3
LOW_JITTER_CHANNEL = LtsChannel(float(20 * np.log10(18.0 / 0.5)),
                                (("adc_peak", 18.0), ("jitter_rms", 0.02), ("tau", 1.3)), max_ppm=200.0)


@functools.lru_cache
def calibration(lts_channel):
    """FIR and target codes and the kernel correction (1/64) from the floating-point calibration of a channel."""
    fir, target, settings = test_top.calibrated(lts_channel.snr_db, **dict(lts_channel.fields))
    kernel = [int(np.clip(round(64 * d), -32, 31)) for d in settings.lts_kernel_delta]
    return fir, target, kernel


# shipped DDNP configuration, as the accuracy suite programs it
SHIPPED_DDNP = ddnp_float.SHIPPED


def lts_bank(lts_channel=DEFAULT_CHANNEL, ddnp_control=None):
    """Every loop on: gain and baseline in the preamble and the data, timing, LMS, target, DDNP and LTS.

    Every DDNP adaptation is on unless ``ddnp_control`` (a ``ddnp_float.Control``,
    such as ``SHIPPED_DDNP``) gives the enables and shifts. The LTS step and
    kernel correction stay this suite's in either case.
    """
    fir, target, kernel = calibration(lts_channel)
    bank = make_bank(fir, target, head=HEAD, zone=ZONE, data_words=SECTOR_BITS // 8, tau=lts_channel.config().tau)
    bank["fe"].update(gain_en=1, base_en=1, gain_shift_data=DATA_SHIFT, base_shift_data=DATA_SHIFT)
    bank["eq"].update(lms_en=1, tgt_en=1, tgt_shift=2)
    if ddnp_control is None:
        bank["ddnp"]["ctl"].update(pred_en=1, mean_en=1, var_en=1, mean_shift=0, var_shift=0)
    else:
        bank["ddnp"]["ctl"].update(pred_en=int(ddnp_control.pred_en), mean_en=int(ddnp_control.mean_en),
                                   var_en=int(ddnp_control.var_en), mean_shift=ddnp_control.mean_shift,
                                   var_shift=ddnp_control.var_shift)
    bank["itr"]["sync_max_err"] = 2
    bank["lts"].update(en=1, shift=LTS_SHIFT, kernel=[k & 0x3F for k in kernel])
    return bank


async def read_estimates(env):
    low, high, bank = (await env.read(LTS_EST_LO), await env.read(LTS_EST_HI), await env.read(LTS_BANK))
    codes = [wrap((word >> (8 * k)) & 0xFF, 8) for word in (low, high) for k in range(4)]
    return np.array(codes) / 256.0, bank & 3, (bank >> 8) & 1


async def read_front_end(env, sector):
    """Gain (1/1024) and baseline (1/64 ADC LSB) of the front end's snapshot of a sector."""
    base = SAVE_BASE[sector % 2]
    for _ in range(200):
        seqcnt = await env.read(base)
        if seqcnt and seqcnt % 2 == 0 and (await env.read(base + 4)) & 0xFF == sector:
            snap = PKG["swr_fe_snap_t"].unpack(await env.read(base + 8))
            return snap["gain"], wrap(snap["base"], 12)
        await env.cycles(8)
    raise AssertionError(f"save buffer {sector % 2} never held sector {sector}")


async def track(dut, name, shifts, seed, drift_from=None, lts_channel=DEFAULT_CHANNEL, ddnp_control=None):
    """Three 40,000-bit sectors on one bank with per-class shifts; estimates read after each sector done.

    From sector ``drift_from`` on, the amplitude and baseline drift inside every
    sector, and the front end's snapshot at the sector's end is checked against
    the one of the sector before the drift starts.
    """
    assert max(abs(s) for s in shifts) <= MAX_SHIFT_T + 1e-12
    env = await test_top.started(dut, seed)
    settings = lts_bank(lts_channel, ddnp_control)
    ddnp_ctl = {field: int(settings["ddnp"]["ctl"][field])
                for field in ("mean_en", "pred_en", "var_en", "mean_shift", "var_shift")}
    await env.commit(0, settings)

    peak = lts_channel.config().adc_peak
    rng = np.random.default_rng(seed)
    history, front, misses, offsets = [], [], [], []
    for sector in range(SECTORS):
        drifting = drift_from is not None and sector >= drift_from
        # the drift runs on from sector to sector, so sector k of it starts where k-1 ended
        runs = sector - drift_from if drifting else 0
        drift = dict(amplitude_drift=AMPLITUDE_DRIFT / SECTOR_BITS, offset_drift=OFFSET_DRIFT_A / SECTOR_BITS,
                     adc_peak=peak * (1 + AMPLITUDE_DRIFT * runs), offset=OFFSET_DRIFT_A * runs)
        # drawn only where the channel has an offset, so the default channel's sectors take phases and data alone
        ppm = float(rng.uniform(-lts_channel.max_ppm, lts_channel.max_ppm)) if lts_channel.max_ppm else 0.0
        offsets.append(ppm)
        config = lts_channel.config(class_shift=tuple(shifts), phase=float(rng.uniform()), ppm=ppm,
                                    **(drift if drifting else {}))
        plan = SectorPlan(channel.readback(None, config, rng, data_len=SECTOR_BITS), head=HEAD, zone=ZONE, gap=8)
        await env.send(sector_rows(plan, sector))
        await env.wait_dones(sector + 1, limit=8000)
        await env.cycles(20)
        estimates, bank, valid = await read_estimates(env)
        assert valid and bank == 0, f"LTS_BANK reads bank {bank}, valid {valid} after sector {sector}"
        history.append(estimates)
        dut._log.info(f"{name}: after sector {sector} estimates (T) {np.round(estimates, 4).tolist()}")
        if drift_from is not None:
            front.append(await read_front_end(env, sector))
            dut._log.info(f"{name}: front end after sector {sector} gain {front[-1][0]} baseline {front[-1][1]}")
            if drifting:
                # the loops hold gain times amplitude, and baseline less offset, at the undrifted values
                gain, base = front[-1]
                gain0, base0 = front[drift_from - 1]
                amplitude = (1 + AMPLITUDE_DRIFT * runs) * (1 + AMPLITUDE_DRIFT)
                offset_codes = OFFSET_DRIFT_A * (runs + 1) * config.adc_peak
                gain_error = gain * amplitude / gain0 - 1
                base_error = (base / 64 - offset_codes - base0 / 64) / peak
                if abs(gain_error) > GAIN_LIMIT:
                    misses.append(f"sector {sector} gain {gain_error:+.4f} off, limit {GAIN_LIMIT}")
                if abs(base_error) > BASE_LIMIT_A:
                    misses.append(f"sector {sector} baseline {base_error:+.4f} A off, limit {BASE_LIMIT_A} A")

    await env.wait_beats_for(SECTORS, limit=12000)
    port, _ = port_sectors(env.beats)
    statuses = [beats[-1].status for beats in port]

    # figure against the injected shifts, both relative to the run-2 mean
    want = relative_to_run2(shifts)
    error = tracking_error(history[-1], shifts)
    worst = int(np.argmax(np.abs(error)))
    results.record(f"lts_{name}", injected_t=list(map(float, shifts)), expected_relative_t=want.round(4).tolist(),
                   estimates_t=[h.round(4).tolist() for h in history], error_t=error.round(4).tolist(),
                   max_error_t=float(abs(error[worst])), worst_class=worst, limit_t=LIMIT_T,
                   sector_bits=SECTOR_BITS, sectors=SECTORS, snr_db=lts_channel.snr_db,
                   channel=dict(lts_channel.fields), ppm=offsets, sector_status=statuses, ddnp_ctl=ddnp_ctl)
    dut._log.info(f"{name}: error per class (T) {error.round(4).tolist()}, worst {error[worst]:+.4f} "
                  f"on class {worst}, limit {LIMIT_T}")
    # a sector that lost its data also leaves the loop a sector short, so both are reported together
    if abs(error[worst]) > LIMIT_T:
        misses.append(f"class {worst} estimate {history[-1][worst]:+.4f} T, injected {want[worst]:+.4f} T "
                      f"relative to run 2, {abs(error[worst]):.4f} T off, limit {LIMIT_T} T")
    if statuses != [0] * SECTORS:
        misses.append(f"sector statuses {[hex(s) for s in statuses]}")
    try:
        await test_top.finish(env)
    except AssertionError as error:
        misses.append(str(error))
    assert not misses, "; ".join(misses)


@cocotb.test(timeout_time=120, timeout_unit="us")
async def test_lts_single_class_rise_run1(dut):
    """+0.15 T on class 0 (rising after a run of 1) alone."""
    await track(dut, "single_rise_run1", TRACKING_CASES["single_rise_run1"], 301)


@cocotb.test(timeout_time=120, timeout_unit="us")
async def test_lts_single_class_fall_run4(dut):
    """-0.15 T on class 7 (falling after a run of 4 or more), the rarest class."""
    await track(dut, "single_fall_run4", TRACKING_CASES["single_fall_run4"], 302)


@cocotb.test(timeout_time=120, timeout_unit="us")
async def test_lts_several_classes(dut):
    """A different shift on every class, run-2 classes included, up to 0.15 T."""
    await track(dut, "several_classes", TRACKING_CASES["several_classes"], 303)


@cocotb.test(timeout_time=120, timeout_unit="us")
async def test_lts_common_offset(dut):
    """Several classes with +0.05 T added to every class, which the loop must not see."""
    await track(dut, "common_offset", TRACKING_CASES["common_offset"], 304)


# LOW-JITTER CHANNEL


@cocotb.test(timeout_time=120, timeout_unit="us")
async def test_lts_single_class_rise_run1_low_jitter(dut):
    """+0.15 T on class 0 alone, on the low-jitter channel at tau 1.3 with its own calibration."""
    await track(dut, "single_rise_run1_low_jitter", TRACKING_CASES["single_rise_run1"], 311,
                lts_channel=LOW_JITTER_CHANNEL)


@cocotb.test(timeout_time=120, timeout_unit="us")
async def test_lts_single_class_fall_run4_low_jitter(dut):
    """-0.15 T on class 7 alone, on the low-jitter channel."""
    await track(dut, "single_fall_run4_low_jitter", TRACKING_CASES["single_fall_run4"], 312,
                lts_channel=LOW_JITTER_CHANNEL)


@cocotb.test(timeout_time=120, timeout_unit="us")
async def test_lts_several_classes_low_jitter(dut):
    """The several-class shifts on the low-jitter channel."""
    await track(dut, "several_classes_low_jitter", TRACKING_CASES["several_classes"], 313,
                lts_channel=LOW_JITTER_CHANNEL)


@cocotb.test(timeout_time=120, timeout_unit="us")
async def test_lts_common_offset_low_jitter(dut):
    """The common-offset shifts on the low-jitter channel."""
    await track(dut, "common_offset_low_jitter", TRACKING_CASES["common_offset"], 314,
                lts_channel=LOW_JITTER_CHANNEL)


# FRONT-END DRIFT AND SYNC


@cocotb.test(timeout_time=120, timeout_unit="us")
async def test_lts_with_front_end_drift(dut):
    """The several-class shifts with amplitude and baseline drifting inside sectors 1 and 2."""
    await track(dut, "front_end_drift", TRACKING_CASES["several_classes"], 305, drift_from=1)


@cocotb.test(timeout_time=120, timeout_unit="us")
async def test_sync_mark_at_full_shift_on_every_class(dut):
    """Sixteen short sectors, each with +0.15 T or -0.15 T on one class: every sector finds its sync mark."""
    env = await test_top.started(dut, 306)
    bank = lts_bank()
    bank["det"]["data_words"] = 128
    await env.commit(0, bank)
    rng = np.random.default_rng(306)
    cases = [(klass, sign) for klass in range(8) for sign in (1, -1)]
    for index, (klass, sign) in enumerate(cases):
        shifts = [0.0] * 8
        shifts[klass] = sign * MAX_SHIFT_T
        config = channel.ChannelConfig(snr_db=test_top.ACCURACY_SNR_DB, class_shift=tuple(shifts),
                                       phase=float(rng.uniform()))
        plan = SectorPlan(channel.readback(None, config, rng, data_len=1024), head=HEAD, zone=ZONE, gap=8)
        await env.send(sector_rows(plan, index))
    await env.wait_dones(len(cases), limit=20000)
    await env.wait_beats_for(len(cases), limit=20000)
    port, _ = port_sectors(env.beats)
    statuses = [beats[-1].status for beats in port]
    missed = [f"class {klass} {sign * MAX_SHIFT_T:+.2f} T" for (klass, sign), status in zip(cases, statuses)
              if status & 1]
    await test_top.finish(env)
    assert not missed, f"no_sync in {len(missed)} of {len(cases)} sectors: {', '.join(missed)}"
    assert statuses == [0] * len(cases), f"sector statuses {[hex(s) for s in statuses]}"
