import sys
from pathlib import Path
from types import SimpleNamespace

import numpy as np
import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "top"))

import results  # noqa: E402
import test_top  # noqa: E402
import topenv  # noqa: E402
from topenv import SectorPlan, make_bank, port_sectors, sector_bits  # noqa: E402
from swr_model import channel, ddnp_float, flt  # noqa: E402
from swr_model.fixed import PKG, wrap  # noqa: E402

HEAD, ZONE = 9, 33
ADC_PEAK = channel.ChannelConfig().adc_peak
SYNC_WINDOW = 96
RATIO_LIMIT = 1.3
LATE_PREAMBLE_BITS = 208
GAP_CYCLES = (2, 20)
FREQ_FLOOR = -(2**23)


def snr_for_codes(codes, adc_peak=ADC_PEAK):
    """SNR in dB for white noise of a given RMS in ADC codes."""
    return float(20.0 * np.log10(adc_peak / codes))


# OPERATING-POINT CASE
# The bank's FIR and target are fitted on 0.3 code of white noise with no jitter,
# which gives a target near (1, 1.58, 0.69). The sectors themselves carry the
# default channel's 0.08 T jitter at the operating SNR.

FIT_SNR_DB = snr_for_codes(0.3)
LOW_NOISE_FIR, LOW_NOISE_TARGET, LOW_NOISE_FIT = test_top.calibrated(FIT_SNR_DB, jitter_rms=0.0)
LONG_SECTOR_BITS = 40000
LONG_SECTORS = 3

# LATE-MARK CASE
# These sectors carry an NRZ level of 18 codes and the mark 0xB38F, in the
# channel and in the bank alike.

MARK_ADC_PEAK = 18.0
MARK_PATTERN = 0xB38F
# Timing recovery counts bits from the first sample of the sector, so the first
# written bit can be its bit 1. The written mark therefore ends by PB + 94 to
# stay inside the 96-bit window at every channel phase.
MARK_PREAMBLE_BITS = (194, 271)
SHORT_JITTER_T = 0.02
SHORT_SNR_DB = snr_for_codes(0.5, MARK_ADC_PEAK)
SHORT_FIR, SHORT_TARGET, SHORT_FIT = test_top.calibrated(SHORT_SNR_DB, jitter_rms=SHORT_JITTER_T,
                                                         adc_peak=MARK_ADC_PEAK, sync_pattern=MARK_PATTERN)
SHORT_SECTOR_BITS = 2048
NOISELESS_SECTOR_BITS = 3200
LTS_SHIFT = 12
TARGET_SHIFT = 2
SHORT_KERNEL = [int(np.clip(round(64 * d), -32, 31)) for d in SHORT_FIT.lts_kernel_delta]


# BANKS


def lock_bank(fir, target, tau, data_bits, mark=channel.DEFAULT_SYNC):
    """Gain, baseline and timing loops on; LMS, target, DDNP and LTS held."""
    bank = make_bank(fir, target, head=HEAD, zone=ZONE, data_words=data_bits // 8, tau=tau,
                     sync_window=SYNC_WINDOW)
    bank["fe"].update(gain_en=1, base_en=1, gain_shift=6, base_shift=4, gain_shift_data=3, base_shift_data=3)
    bank["itr"].update(sync_max_err=2, sync_pattern=mark, sync_len=channel.DEFAULT_SYNC_LEN)
    return bank


def every_loop_bank(tau):
    bank = lock_bank(SHORT_FIR, SHORT_TARGET, tau, NOISELESS_SECTOR_BITS, mark=MARK_PATTERN)
    bank["eq"].update(lms_en=1, tgt_en=1, tgt_shift=TARGET_SHIFT)
    shipped = ddnp_float.SHIPPED
    bank["ddnp"]["ctl"].update(pred_en=int(shipped.pred_en), mean_en=int(shipped.mean_en),
                               var_en=int(shipped.var_en), mean_shift=shipped.mean_shift,
                               var_shift=shipped.var_shift)
    bank["lts"].update(en=1, shift=LTS_SHIFT, kernel=[k & 0x3F for k in SHORT_KERNEL])
    return bank


# REFERENCE


def reference_errors(readback, settings):
    """Errors of a floating-point Euclidean detector on ideally timed samples of the same ADC codes.

    The front end's output is interpolated at the channel's true bit centres and
    equalized with the floating-point FIR and target that the bank's codes were
    rounded from.
    """
    z = flt.ideal_samples(readback, settings)
    y = np.convolve(z, settings.fir)[settings.fir_cursor:settings.fir_cursor + len(z)]
    timed = SimpleNamespace(y=y, label=np.arange(len(y)), target=np.array(settings.target))
    return flt.detect(timed, readback)[2]


# FIGURES


def error_figures(beats, written):
    """Status, counted errors and where the errors lie in one port sector.

    A sector that did not close normally counts every bit as wrong. The other
    figures come from the bits that did reach the port.
    """
    hard, _ = sector_bits(beats)
    status = beats[-1].status
    seen = min(len(hard), len(written))
    wrong = hard[:seen] != written[:seen]
    errors = int(np.count_nonzero(wrong)) if status == 0 and len(hard) == len(written) else len(written)
    longest = run = 0
    for bit in wrong:
        run = run + 1 if bit else 0
        longest = max(longest, run)
    blocks = [start for start in range(0, seen, 256) if np.mean(wrong[start:start + 256]) > 0.2]
    first = int(np.argmax(wrong)) if wrong.any() else None
    return dict(status=status, bits_on_port=len(hard), errors=errors, errors_seen=int(np.count_nonzero(wrong)),
                first_error=first, longest_run=longest, lost_from=blocks[0] if blocks else None)


def expected_freq(tau, ppm):
    """Loop integrator that matches the channel's true bit period, in the NCO's 2^-30 units."""
    return int(round((tau / (1.0 + ppm * 1e-6) - tau) * 2**30))


async def read_itr_freq(env, sector):
    """Timing recovery's integrator at the close of a sector, or None once its buffer has moved on."""
    base = topenv.SAVE_BASE[sector % 2]
    for _ in range(400):
        count = await env.read(base)
        owner = (await env.read(base + 4)) & 0xFF
        if owner == (sector + 2) & 0xFF:
            return None
        if count and count % 2 == 0 and owner == sector & 0xFF:
            word = await env.read(base + 0xC)
            if await env.read(base) == count:
                return wrap(PKG["swr_itr_snap_t"].unpack(word)["freq"], 32)
        await env.cycles(4)
    return None


async def watch_freq(env, count, freqs):
    """Read each sector's saved integrator as its sector done appears."""
    for sector in range(count):
        await env.wait_for(lambda: len(env.dones) > sector, 2**30, f"sector done {sector}")
        freqs[sector] = await read_itr_freq(env, env.dones[sector][2])


# SECTOR RUNS


def sector_plans(configs, bits, seed):
    rng = np.random.default_rng(seed)
    plans = []
    for index, config in enumerate(configs):
        readback = channel.readback(None, config, rng, data_len=bits)
        gap = int(rng.integers(GAP_CYCLES[0], GAP_CYCLES[1] + 1))
        plans.append(SectorPlan(readback, head=HEAD, zone=ZONE, lead=4 if index == 0 else 0, gap=gap))
    return plans


async def run_sectors(dut, seed, bank, plans):
    """Sectors back to back on one bank; port sectors and each sector's saved integrator."""
    env = await test_top.started(dut, seed, ready_rate=1.0)
    env.record_rows = False
    await env.write(topenv.CTRL, 1)
    await env.commit(0, bank)
    freqs = [None] * len(plans)
    watcher = cocotb.start_soon(watch_freq(env, len(plans), freqs))
    await env.send(test_top.rows_of(plans))
    await env.wait_beats_for(len(plans), limit=8000)
    await env.wait_for(lambda: watcher.done(), 4000, "integrator reads")
    port, _ = port_sectors(env.beats)
    assert len(port) == len(plans), f"{len(port)} sectors on the port for {len(plans)} sent"
    return env, port, freqs


def sector_table(port, plans, freqs, tau, settings):
    rows = []
    for index, (beats, plan) in enumerate(zip(port, plans)):
        row = error_figures(beats, plan.readback.data_bits)
        config = plan.readback.config
        row.update(ppm=config.ppm, phase=round(float(config.phase), 4), freq=freqs[index],
                   freq_expected=expected_freq(tau, config.ppm))
        if settings is not None:
            row["reference_errors"] = reference_errors(plan.readback, settings)
        rows.append(row)
    return rows


def log_rows(dut, name, rows, indices=None):
    for index, row in zip(indices or range(len(rows)), rows):
        dut._log.info(f"{name}: sector {index} status {row['status']:#x} errors {row['errors']} "
                      f"(first {row['first_error']}, longest run {row['longest_run']}, lost from "
                      f"{row['lost_from']}) reference {row.get('reference_errors')} freq {row['freq']} "
                      f"against {row['freq_expected']} at {row['ppm']:+.0f} ppm")


def error_totals(rows):
    """Errors of the design and of the ideally timed reference over all sectors."""
    return sum(row["errors"] for row in rows), sum(row["reference_errors"] for row in rows)


def misses_against_reference(rows, bits):
    """Sectors that did not close normally, and the BER over all sectors against 1.3 times the reference's."""
    misses = [f"sector {index} status {row['status']:#x}" for index, row in enumerate(rows) if row["status"]]
    errors, reference = error_totals(rows)
    # with no reference error the allowance is zero, so every RTL error counts
    if errors > RATIO_LIMIT * reference:
        misses.append(f"{errors} errors in {bits} bits against {reference} for the ideally timed reference, "
                      f"limit {RATIO_LIMIT} x")
    return misses


# CASE 1: THE ACCURACY OPERATING POINT


async def operating_point(dut, name, tau, ppm, seed):
    rng = np.random.default_rng(seed)
    configs = [channel.ChannelConfig(snr_db=channel.OPERATING_SNR_DB, tau=tau, ppm=ppm,
                                     phase=float(rng.uniform())) for _ in range(LONG_SECTORS)]
    plans = sector_plans(configs, LONG_SECTOR_BITS, seed)
    bank = lock_bank(LOW_NOISE_FIR, LOW_NOISE_TARGET, tau, LONG_SECTOR_BITS)
    env, port, freqs = await run_sectors(dut, seed, bank, plans)

    rows = sector_table(port, plans, freqs, tau, LOW_NOISE_FIT)
    bits = LONG_SECTORS * LONG_SECTOR_BITS
    errors, reference = error_totals(rows)
    results.record(f"lock_{name}", tau=tau, ppm=ppm, snr_db=channel.OPERATING_SNR_DB, fit_snr_db=FIT_SNR_DB,
                   target=LOW_NOISE_TARGET, bits=bits, errors=errors, reference_errors=reference,
                   ber=errors / bits, reference_ber=reference / bits, limit_ratio=RATIO_LIMIT, sectors=rows)
    log_rows(dut, name, rows)
    misses = misses_against_reference(rows, bits)
    await test_top.finish(env)
    assert not misses, "; ".join(misses)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_lock_operating_point_tau_1001_plus_1000_ppm(dut):
    """Three 40,000-bit sectors at the operating SNR, low-noise fit, tau 1.001, +1,000 ppm."""
    await operating_point(dut, "operating_point_tau_1001_plus_1000_ppm", 1.001, 1000.0, 411)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_lock_operating_point_tau_1001_minus_1000_ppm(dut):
    """Three 40,000-bit sectors at the operating SNR, low-noise fit, tau 1.001, -1,000 ppm."""
    await operating_point(dut, "operating_point_tau_1001_minus_1000_ppm", 1.001, -1000.0, 412)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_lock_operating_point_tau_1002_plus_1000_ppm(dut):
    """Three 40,000-bit sectors at the operating SNR, low-noise fit, tau 1.002, +1,000 ppm.

    The lowest tau that the timing chapter allows for a zone taking +1,000 ppm.
    """
    await operating_point(dut, "operating_point_tau_1002_plus_1000_ppm", 1.002, 1000.0, 415)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_lock_operating_point_tau_13_plus_1000_ppm(dut):
    """Three 40,000-bit sectors at the operating SNR, low-noise fit, tau 1.3, +1,000 ppm."""
    await operating_point(dut, "operating_point_tau_13_plus_1000_ppm", 1.3, 1000.0, 413)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_lock_operating_point_tau_13_minus_1000_ppm(dut):
    """Three 40,000-bit sectors at the operating SNR, low-noise fit, tau 1.3, -1,000 ppm."""
    await operating_point(dut, "operating_point_tau_13_minus_1000_ppm", 1.3, -1000.0, 414)


# CASE 2: THE MARK PAST PB

LATE_MARK_SECTORS = 128


async def late_mark(dut, name, tau, ppm, seed, sectors=LATE_MARK_SECTORS):
    rng = np.random.default_rng(seed)
    configs = []
    for _ in range(sectors):
        preamble = int(rng.integers(MARK_PREAMBLE_BITS[0], MARK_PREAMBLE_BITS[1] + 1))
        configs.append(channel.ChannelConfig(snr_db=SHORT_SNR_DB, jitter_rms=SHORT_JITTER_T, tau=tau, ppm=ppm,
                                             phase=float(rng.uniform()), adc_peak=MARK_ADC_PEAK,
                                             sync_pattern=MARK_PATTERN, preamble_len=preamble))
    plans = sector_plans(configs, SHORT_SECTOR_BITS, seed)
    bank = lock_bank(SHORT_FIR, SHORT_TARGET, tau, SHORT_SECTOR_BITS, mark=MARK_PATTERN)
    bank["eq"].update(lms_en=1, lms_shift=8)
    env, port, freqs = await run_sectors(dut, seed, bank, plans)

    rows = sector_table(port, plans, freqs, tau, SHORT_FIT)
    for row, config in zip(rows, configs):
        row["preamble_bits"] = config.preamble_len
    bits = sectors * SHORT_SECTOR_BITS
    errors, reference = error_totals(rows)
    lost = [index for index, row in enumerate(rows) if row["status"] or row["errors"] > row["reference_errors"]]
    results.record(f"lock_{name}", tau=tau, ppm=ppm, snr_db=SHORT_SNR_DB, jitter_t=SHORT_JITTER_T,
                   adc_peak=MARK_ADC_PEAK, mark=MARK_PATTERN, sectors=len(rows), bits=bits, errors=errors,
                   reference_errors=reference, limit_ratio=RATIO_LIMIT, lost_sectors=lost,
                   lost=[dict(sector=index, **rows[index]) for index in lost],
                   statuses=[row["status"] for row in rows], freq=[row["freq"] for row in rows],
                   preamble_bits=[row["preamble_bits"] for row in rows])
    shown = lost or [0, 1]
    log_rows(dut, name, [rows[index] for index in shown], shown)
    misses = misses_against_reference(rows, bits)
    await test_top.finish(env)
    assert not misses, "; ".join(misses)


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_lock_late_mark_tau_1001_plus_1000_ppm(dut):
    """Short sectors with a 194- to 271-bit preamble at 0.5 code noise, tau 1.001, +1,000 ppm."""
    await late_mark(dut, "late_mark_tau_1001_plus_1000_ppm", 1.001, 1000.0, 421)


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_lock_late_mark_tau_1001_minus_1000_ppm(dut):
    """Short sectors with a 194- to 271-bit preamble at 0.5 code noise, tau 1.001, -1,000 ppm."""
    await late_mark(dut, "late_mark_tau_1001_minus_1000_ppm", 1.001, -1000.0, 422)


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_lock_late_mark_tau_1421_plus_1000_ppm(dut):
    """Short sectors with a 194- to 271-bit preamble at 0.5 code noise, tau 1.421, +1,000 ppm."""
    await late_mark(dut, "late_mark_tau_1421_plus_1000_ppm", 1.421, 1000.0, 423)


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_lock_late_mark_tau_1421_minus_1000_ppm(dut):
    """Short sectors with a 194- to 271-bit preamble at 0.5 code noise, tau 1.421, -1,000 ppm."""
    await late_mark(dut, "late_mark_tau_1421_minus_1000_ppm", 1.421, -1000.0, 424)


# NOISELESS SECTORS WITH EVERY LOOP ON

NOISELESS_TAU = 1.442
NOISELESS_PPM = (-867.0, -287.0)
NOISELESS_MORE = 6


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_lock_noiseless_late_mark_every_loop(dut):
    """Noiseless sectors with a 208-bit preamble, every loop on, tau 1.442: every sector error-free."""
    seed = 431
    rng = np.random.default_rng(seed)
    offsets = list(NOISELESS_PPM) + [float(rng.uniform(-1000.0, 1000.0)) for _ in range(NOISELESS_MORE)]
    configs = []
    for ppm in offsets:
        gain = float(rng.uniform(0.9, 1.1))
        offset_codes = float(rng.uniform(-0.5, 0.5))
        configs.append(test_top.noiseless(phase=float(rng.uniform()), tau=NOISELESS_TAU, ppm=ppm,
                                          adc_peak=MARK_ADC_PEAK * gain,
                                          offset=offset_codes / (MARK_ADC_PEAK * gain),
                                          sync_pattern=MARK_PATTERN, preamble_len=LATE_PREAMBLE_BITS))
    plans = sector_plans(configs, NOISELESS_SECTOR_BITS, seed)
    env, port, freqs = await run_sectors(dut, seed, every_loop_bank(NOISELESS_TAU), plans)

    rows = sector_table(port, plans, freqs, NOISELESS_TAU, None)
    for row, config in zip(rows, configs):
        row.update(gain=round(config.adc_peak / MARK_ADC_PEAK, 4),
                   offset_codes=round(config.offset * config.adc_peak, 3))
    results.record("lock_noiseless_late_mark_every_loop", tau=NOISELESS_TAU, preamble_bits=LATE_PREAMBLE_BITS,
                   sector_bits=NOISELESS_SECTOR_BITS, sectors=rows)
    log_rows(dut, "noiseless_late_mark_every_loop", rows)
    misses = [f"sector {index} at {row['ppm']:+.0f} ppm: status {row['status']:#x}, {row['errors']} errors"
              for index, row in enumerate(rows) if row["status"] or row["errors"]]
    await test_top.finish(env)
    assert not misses, "; ".join(misses)
