import argparse
import dataclasses
from concurrent.futures import ProcessPoolExecutor
from types import SimpleNamespace

import numpy as np

from swr_model import channel, flt

SNR_DB = channel.OPERATING_SNR_DB
LOW_NOISE_SNR_DB = float(20.0 * np.log10(channel.ChannelConfig().adc_peak / 0.3))
SCREEN = 1.0
OFFSETS_T = (-0.4, -0.3, -0.2, -0.1, 0.0, 0.1, 0.2, 0.3, 0.4)
CASES = ((1.001, 1000.0), (1.001, -1000.0), (1.3, 1000.0), (1.3, -1000.0))
FREQUENCY_CASES = tuple((tau, ppm) for tau in (1.001, 1.2, 1.3, 1.45) for ppm in (1000.0, -1000.0))
FREQUENCY_SECTORS = 40
SECTOR_BITS = 40000
SECTORS = 3


# SETTINGS


def fitted(snr_db, tau=1.001, screen=SCREEN):
    """FIR and target fitted with no jitter at snr_db, every loop but timing, gain and baseline held."""
    settings = flt.calibrate(channel.ChannelConfig(snr_db=snr_db, jitter_rms=0.0, tau=tau))
    return dataclasses.replace(settings, lms_en=False, tgt_en=False, trk_screen=screen)


# S-CURVE


def terms(y, error, screen):
    """Tracking term of every bit from 2 on, and whether the screen keeps it."""
    k = np.arange(2, len(y) - 1)
    value = error[k - 1] * y[k] - error[k] * y[k - 1]
    kept = np.ones(len(k), dtype=bool)
    if screen is not None:
        kept = np.all(np.abs(error[k[:, None] + np.arange(-2, 2)[None, :]]) < screen, axis=1)
    return np.where(kept, value, 0.0), kept


def s_curve(settings, offset_t, bits=6000, seed=7):
    """Mean term per bit, with and without the screen, at a fixed sampling offset in T (positive is late)."""
    tau = settings.tau
    phase = (-offset_t * tau) % 1.0
    config = channel.ChannelConfig(snr_db=SNR_DB, tau=tau, phase=phase)
    sector = channel.readback(None, config, np.random.default_rng(seed), data_len=bits)
    result = flt.FloatChain(dataclasses.replace(settings, frozen=True)).run(sector)
    keep = slice(sector.data.start, len(result.y) - 16)
    y, error = result.y[keep], result.error[keep]
    wrong = np.mean(result.ahat[keep] != 2.0 * sector.bits[result.label[keep]] - 1.0)
    plain, _ = terms(y, error, None)
    screened, kept = terms(y, error, SCREEN)
    return wrong, float(np.mean(plain)), float(np.mean(screened)), float(np.mean(kept))


# FREQUENCY ESTIMATES


def frequency_errors(args):
    """Errors of the feed-forward frequency and of the refinement in ppm of the bit rate, one short sector.

    Both are taken before the lower bound on the frequency, and positive is a bit period too long.
    """
    tau, ppm, seed = args
    rng = np.random.default_rng(seed)
    config = channel.ChannelConfig(snr_db=SNR_DB, tau=tau, ppm=ppm, phase=float(rng.uniform()))
    sector = channel.readback(None, config, rng, data_len=64)
    events = flt.FloatChain(flt.FltConfig(tau=tau, lms_en=False, tgt_en=False)).run(sector).events
    feed_forward = -(events["freq_estimate"] + sector.tau_true - tau) / tau * 1e6
    refined = (events["refined_estimate"] + tau - sector.tau_true) / tau * 1e6
    return feed_forward, refined


# LOCK


def reference_errors(sector, settings):
    """Errors of the Euclidean detector on samples interpolated at the true bit centres."""
    z = flt.ideal_samples(sector, settings)
    y = np.convolve(z, settings.fir)[settings.fir_cursor:settings.fir_cursor + len(z)]
    timed = SimpleNamespace(y=y, label=np.arange(len(y)), target=np.array(settings.target))
    return flt.detect(timed, sector)[2]


def lock_case(args):
    """Sectors of one case with and without the screen: slips, errors and the reference's errors."""
    tau, ppm, screen, sectors, bits, seed = args
    settings = fitted(LOW_NOISE_SNR_DB, tau, screen)
    rng = np.random.default_rng(seed)
    rows = []
    for _ in range(sectors):
        config = channel.ChannelConfig(snr_db=SNR_DB, tau=tau, ppm=ppm, phase=float(rng.uniform()))
        sector = channel.readback(None, config, rng, data_len=bits)
        result = flt.FloatChain(settings).run(sector)
        offset = np.round(sector.bit_at(result.instants) - np.arange(len(result.instants))).astype(int)
        slips = int(np.count_nonzero(np.diff(offset[sector.data.start:])))
        errors = flt.detect(result, sector)[2]
        rows.append((slips, errors, reference_errors(sector, settings)))
    return rows


# REPORT


def main():
    parser = argparse.ArgumentParser(description="Tracking-loop lock at the operating point in the floating-point chain")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--sectors", type=int, default=SECTORS)
    parser.add_argument("--bits", type=int, default=SECTOR_BITS)
    args = parser.parse_args()

    fits = {"low-noise fit": fitted(LOW_NOISE_SNR_DB), "operating-noise fit": fitted(SNR_DB)}
    for name, settings in fits.items():
        print(f"S-curve, {name}, target {np.round(settings.target, 3)}: offset (T), wrong decisions, "
              f"mean term per bit without and with the screen, terms kept")
        for offset in OFFSETS_T:
            wrong, plain, screened, kept = s_curve(settings, offset)
            print(f"  {offset:+.1f}  {wrong:.3f}  {plain:+.3f}  {screened:+.3f}  {kept:.3f}")

    print(f"Frequency error, {FREQUENCY_SECTORS} sectors a case: tau, ppm, then RMS error (ppm) and sectors "
          f"beyond 1,000 ppm of the feed-forward load and of the refinement")
    with ProcessPoolExecutor(args.jobs) as pool:
        for tau, ppm in FREQUENCY_CASES:
            seeds = [(tau, ppm, 700 + n) for n in range(FREQUENCY_SECTORS)]
            errors = np.array(list(pool.map(frequency_errors, seeds)))
            rms = np.sqrt(np.mean(errors**2, axis=0))
            beyond = np.count_nonzero(np.abs(errors) > 1000, axis=0)
            print(f"  {tau}  {ppm:+.0f}  {rms[0]:.0f}  {beyond[0]}  {rms[1]:.0f}  {beyond[1]}")

    jobs = [(tau, ppm, screen, args.sectors, args.bits, 600 + index)
            for index, (tau, ppm) in enumerate(CASES) for screen in (None, SCREEN)]
    with ProcessPoolExecutor(args.jobs) as pool:
        outcomes = list(pool.map(lock_case, jobs))
    print(f"Lock, low-noise fit, {args.sectors} sectors of {args.bits} bits a case: "
          f"tau, ppm, screen, sectors that slipped, errors, reference errors")
    for (tau, ppm, screen, *_), rows in zip(jobs, outcomes):
        slipped = sum(1 for row in rows if row[0])
        errors = sum(row[1] for row in rows)
        reference = sum(row[2] for row in rows)
        print(f"  {tau}  {ppm:+.0f}  {'on' if screen else 'off'}  {slipped}  {errors}  {reference}")


if __name__ == "__main__":
    main()
