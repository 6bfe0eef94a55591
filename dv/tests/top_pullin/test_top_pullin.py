"""Timing pull-in from the feed-forward frequency at taus inside the bank's range.

CI runs every sector with 2,048 data bits (DATA_WORDS 256). A sector that loses
lock does so within its first 1,000 data bits, and 48 sectors of 40,000 bits
take about half an hour of simulation a test. Set SWR_PULLIN_LONG=1, or run
``make pullin-long``, for the same cases with 40,000-bit sectors (DATA_WORDS
5000).
"""

import os
import sys
from dataclasses import replace
from functools import lru_cache
from pathlib import Path

import numpy as np
import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "top"))
sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "top_lock"))

import results  # noqa: E402
import test_top  # noqa: E402
import test_top_lock as lock  # noqa: E402
from swr_model import channel  # noqa: E402

LONG = os.environ.get("SWR_PULLIN_LONG", "0") not in ("", "0")
DATA_BITS = 40000 if LONG else 2048
TIME_LIMIT_US = 1500 if LONG else 200
SECTORS = 48

ADC_PEAK = 18.0
NOISE_CODES = 1.65
SNR_DB = lock.snr_for_codes(NOISE_CODES, ADC_PEAK)
MARK = 0xB38F
PREAMBLE_BITS = 208
TAIL_BITS = 80
FIT_CODES = {"low_noise": 0.3, "operating_noise": NOISE_CODES}


# BANK AND SECTORS


@lru_cache(maxsize=None)
def fitted(tau, fit):
    """FIR, target and float settings fitted by least squares on this channel without jitter."""
    return test_top.calibrated(lock.snr_for_codes(FIT_CODES[fit], ADC_PEAK), jitter_rms=0.0, adc_peak=ADC_PEAK,
                               sync_pattern=MARK, tau=tau)


def sector_config(tau, ppm, phase):
    return channel.ChannelConfig(snr_db=SNR_DB, tau=tau, ppm=ppm, phase=phase, adc_peak=ADC_PEAK,
                                 sync_pattern=MARK, preamble_len=PREAMBLE_BITS, postamble_len=0)


def with_random_tail(readback):
    """Hand the written bits past DATA_BITS over to the tail, so the tail is random."""
    end = readback.data.start + DATA_BITS
    return replace(readback, data=slice(readback.data.start, end), postamble=slice(end, len(readback.bits)))


# CASE


async def pull_in(dut, tau, fit, ppm, seed):
    offset = "0_ppm" if ppm == 0 else f"{'plus' if ppm > 0 else 'minus'}_{abs(ppm):.0f}_ppm"
    name = f"pullin_tau_{str(tau).replace('.', '')}_{fit}_fit_{offset}" + ("_long" if LONG else "")
    rng = np.random.default_rng((seed, 1))
    configs = [sector_config(tau, ppm, float(rng.uniform())) for _ in range(SECTORS)]
    plans = lock.sector_plans(configs, DATA_BITS + TAIL_BITS, seed)
    for plan in plans:
        plan.readback = with_random_tail(plan.readback)
    fir, target, settings = fitted(tau, fit)
    bank = lock.lock_bank(fir, target, tau, DATA_BITS, mark=MARK)
    env, port, freqs = await lock.run_sectors(dut, seed, bank, plans)

    rows = lock.sector_table(port, plans, freqs, tau, settings)
    bits = SECTORS * DATA_BITS
    errors, reference = lock.error_totals(rows)
    lost = [index for index, row in enumerate(rows) if row["lost_from"] is not None]   # a 256-bit block over 20 % wrong
    results.record(name, tau=tau, ppm=ppm, fit=fit, fit_noise_codes=FIT_CODES[fit], target=target,
                   snr_db=SNR_DB, noise_codes=NOISE_CODES, adc_peak=ADC_PEAK, preamble_bits=PREAMBLE_BITS,
                   sector_bits=DATA_BITS, bits=bits, errors=errors, reference_errors=reference,
                   ratio=errors / reference if reference else None, limit_ratio=lock.RATIO_LIMIT,
                   lost_sectors=lost, sectors=rows)
    shown = lost or [0, 1]
    lock.log_rows(dut, name, [rows[index] for index in shown], shown)

    misses = lock.misses_against_reference(rows, bits)
    misses += [f"sector {index} lost from data bit {rows[index]['lost_from']} ({rows[index]['errors']} errors, "
               f"freq {rows[index]['freq']} against {rows[index]['freq_expected']})" for index in lost]
    await test_top.finish(env)
    assert not misses, "; ".join(misses)


# TAU 1.2


@cocotb.test(timeout_time=TIME_LIMIT_US, timeout_unit="us")
async def test_pullin_tau_12_low_noise_fit_0_ppm(dut):
    await pull_in(dut, 1.2, "low_noise", 0.0, 501)


@cocotb.test(timeout_time=TIME_LIMIT_US, timeout_unit="us")
async def test_pullin_tau_12_low_noise_fit_plus_1000_ppm(dut):
    await pull_in(dut, 1.2, "low_noise", 1000.0, 502)


@cocotb.test(timeout_time=TIME_LIMIT_US, timeout_unit="us")
async def test_pullin_tau_12_low_noise_fit_minus_1000_ppm(dut):
    await pull_in(dut, 1.2, "low_noise", -1000.0, 503)


@cocotb.test(timeout_time=TIME_LIMIT_US, timeout_unit="us")
async def test_pullin_tau_12_operating_noise_fit_0_ppm(dut):
    await pull_in(dut, 1.2, "operating_noise", 0.0, 504)


@cocotb.test(timeout_time=TIME_LIMIT_US, timeout_unit="us")
async def test_pullin_tau_12_operating_noise_fit_plus_1000_ppm(dut):
    await pull_in(dut, 1.2, "operating_noise", 1000.0, 505)


@cocotb.test(timeout_time=TIME_LIMIT_US, timeout_unit="us")
async def test_pullin_tau_12_operating_noise_fit_minus_1000_ppm(dut):
    await pull_in(dut, 1.2, "operating_noise", -1000.0, 506)


# TAU 1.45


@cocotb.test(timeout_time=TIME_LIMIT_US, timeout_unit="us")
async def test_pullin_tau_145_low_noise_fit_0_ppm(dut):
    await pull_in(dut, 1.45, "low_noise", 0.0, 511)


@cocotb.test(timeout_time=TIME_LIMIT_US, timeout_unit="us")
async def test_pullin_tau_145_low_noise_fit_plus_1000_ppm(dut):
    await pull_in(dut, 1.45, "low_noise", 1000.0, 512)


@cocotb.test(timeout_time=TIME_LIMIT_US, timeout_unit="us")
async def test_pullin_tau_145_low_noise_fit_minus_1000_ppm(dut):
    await pull_in(dut, 1.45, "low_noise", -1000.0, 513)


@cocotb.test(timeout_time=TIME_LIMIT_US, timeout_unit="us")
async def test_pullin_tau_145_operating_noise_fit_0_ppm(dut):
    await pull_in(dut, 1.45, "operating_noise", 0.0, 514)


@cocotb.test(timeout_time=TIME_LIMIT_US, timeout_unit="us")
async def test_pullin_tau_145_operating_noise_fit_plus_1000_ppm(dut):
    await pull_in(dut, 1.45, "operating_noise", 1000.0, 515)


@cocotb.test(timeout_time=TIME_LIMIT_US, timeout_unit="us")
async def test_pullin_tau_145_operating_noise_fit_minus_1000_ppm(dut):
    await pull_in(dut, 1.45, "operating_noise", -1000.0, 516)
