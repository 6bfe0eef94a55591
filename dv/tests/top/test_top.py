import numpy as np
import cocotb

import topenv
from topenv import STATUS, SectorPlan, TopEnv, frozen_bank, make_bank, model_rows, port_sectors, sector_bits
from swr_model import chain, channel, flt

ACCURACY_SNR_DB = 18.5


def calibrated_taps():
    """FIR and target codes from the floating-point calibration of the default channel.

    The float model works in units of A, which the front end delivers at 4 * adc_peak
    codes, and y is coded at 16 per target unit, so a tap scales by 256 * 16 / (4 * adc_peak).
    """
    config = channel.ChannelConfig(snr_db=ACCURACY_SNR_DB)
    settings = flt.calibrate(config)
    scale = 256.0 * 16.0 / (4.0 * config.adc_peak)
    fir = np.clip(np.round(np.array(settings.fir) * scale), -512, 511).astype(int)
    target = [256] + [int(round(256 * g)) for g in settings.target[1:]]
    return [int(t) for t in fir], target


FIR, TARGET = calibrated_taps()


def noiseless(phase=0.05, **options):
    return channel.ChannelConfig(noise=False, jitter_rms=0.0, phase=phase, **options)


def readback(config, bits, seed):
    rng = np.random.default_rng(seed)
    return channel.readback(None, config, rng, data_len=bits)


def check_port_sector(beats, expected, what):
    """Port beats of one sector against the chain model's sector."""
    want = expected.beats()
    problems = []
    if len(beats) != len(want):
        problems.append(f"{what}: {len(beats)} beats, expected {len(want)}")
    for index, (beat, (data, user, last)) in enumerate(zip(beats, want)):
        if (beat.data, beat.user, beat.last) != (data, user, last):
            problems.append(f"{what}: beat {index} data {beat.data:#018x} user {beat.user:#07x} last {beat.last}, "
                            f"expected {data:#018x} {user:#07x} {last}")
            break
    return problems


def assert_decodes(beats, data_bits, what):
    hard, llr = sector_bits([b for b in beats if b.data or not b.last or len(beats) > 1])
    hard = hard[: len(data_bits)]
    llr = llr[: len(data_bits)]
    assert len(hard) == len(data_bits), f"{what}: {len(hard)} bits on the port, {len(data_bits)} written"
    errors = int(np.count_nonzero(hard != data_bits))
    assert errors == 0, f"{what}: {errors} hard-bit errors"
    wrong_sign = int(np.count_nonzero(np.where(data_bits == 1, llr <= 0, llr >= 0)))
    assert wrong_sign == 0, f"{what}: {wrong_sign} LLRs whose sign disagrees with the bit"


# 1. NOISELESS SECTOR


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_noiseless_sector_bit_exact(dut):
    """A noiseless 4,096-bit sector on bank 0, loops frozen: error-free and bit-exact against the chain model."""
    env = TopEnv(dut, seed=11)
    await env.start()
    bits = 4096
    bank = frozen_bank(FIR, TARGET, head=3, zone=5, data_words=bits // 8)
    banks = [bank, frozen_bank(FIR, TARGET), frozen_bank(FIR, TARGET)]
    await env.commit(0, bank)

    sector = readback(noiseless(), bits, 1)
    plan = SectorPlan(sector, head=3, zone=5)
    rows = topenv.sector_rows(plan)
    env.record_rows = True
    await env.send(rows)
    await env.wait_beats_for(1, limit=2000)
    env.check_clean()

    port, _ = port_sectors(env.beats)
    assert len(port) == 1, f"{len(port)} sectors on the port"
    assert port[0][-1].status == 0, f"status {port[0][-1].status:#x}"
    assert_decodes(port[0], sector.data_bits, "noiseless sector")

    expected = chain.run(banks, model_rows(env.driven, [chain.sector_start(0, 0, 1, snap_en=1)]))
    assert len(expected.sectors) == 1
    problems = check_port_sector(port[0], expected.sectors[0], "sector 0")
    assert not problems, "\n".join(problems)
