import argparse
import dataclasses
import sys
from concurrent.futures import ProcessPoolExecutor

import numpy as np

from swr_model import channel, ddnp_float, flt
from swr_model.lts_measure import TRACKING_CASES, relative_to_run2, tracking_error

SNR_DB = channel.OPERATING_SNR_DB
SECTOR_BITS = 40000
SECTORS = 3
LIMIT_T = 0.02

CASES = {name: (shifts, seed) for (name, shifts), seed in zip(TRACKING_CASES.items(), (301, 302, 303, 304))}

# The loop steps of the top-level LTS bank in the chain's units: gain shift 6, baseline shift 4, LMS shift 8
# and target shift 2. The LTS loop reads the written bits, which stand in for the detector's final decisions.
BANK_STEPS = dict(gain_regressor="decision", gain_step=2.0**-16, base_step=2.0**-6 / 20.0,
                  lms_step=2.0**-15.35, tgt_step=2.0**-16, lts_decisions="written")
PRIOR = dict(BANK_STEPS, tgt_en=False, lts_kernel_delta=(0.0,) * 4)
DESIGN = dict(BANK_STEPS, tgt_en=True, lts_shift=12, gain_step_data=2.0**-9, base_step_data=2.0**-5 / 20.0,
              loop_select="quiet", quiet_reach=(-2, 2))
DRIFT = dict(amplitude_drift=0.05 / SECTOR_BITS, offset_drift=0.05 / SECTOR_BITS)

# 0.5 code RMS noise on an NRZ level of 18 codes, each zone calibrated at its own tau, and a bit-rate offset
# drawn for every sector within +-200 ppm. Each case runs once at every tau, on a seed of its own.
LOW_JITTER = dict(snr_db=float(20 * np.log10(18.0 / 0.5)), adc_peak=18.0, jitter_rms=0.02)
LOW_JITTER_TAUS = (1.05, 1.2, 1.35, 1.5)
LOW_JITTER_PPM = 200.0

# A floored LMS step adds half an accumulator LSB (2^-12 tap code) to every adapted tap on every word of
# eight bits. A tap code is 1024 times the front-end gain per unit of a float tap.
FLOORED_LMS_DRIFT = 0.5 / 8 * 2.0**-12


# CHAIN RUNS


def settings(channel_config=None, **overrides):
    config = flt.calibrate(channel_config or channel.ChannelConfig(snr_db=SNR_DB))
    return dataclasses.replace(config, lts_en=True, **overrides)


def floored_step(config):
    return dataclasses.replace(config, lms_drift=FLOORED_LMS_DRIFT / (1024.0 * config.gain))


def sync_errors(result, sector, known=False):
    """Decisions that differ from the written sync mark, at the mark's true place.

    With ``known`` each bit is sliced with the mark's own earlier bits as the
    feedback, in place of the tentative decisions.
    """
    target = result.target
    written = 2.0 * sector.bits - 1.0
    errors = 0
    for bit in range(sector.sync.start, sector.sync.stop):
        hits = np.flatnonzero(result.label[:len(result.ahat)] == bit)
        if not len(hits):
            errors += 1
            continue
        if known:
            threshold = target[1] * written[bit - 1] + target[2] * written[bit - 2]
            seen = 1.0 if result.y[hits[0]] >= threshold else -1.0
        else:
            seen = result.ahat[hits[0]]
        errors += int(seen != written[bit])
    return errors


def detected(sector, hard):
    """The sector with its data bits replaced by a detector's decisions, for a loop that reads the written bits."""
    bits = sector.bits.copy()
    bits[sector.data] = hard
    return dataclasses.replace(sector, bits=bits, classes=channel.transition_classes(bits))


def track(shifts, seed, config, sectors=SECTORS, bits=SECTOR_BITS, snr_db=SNR_DB, adc_peak=20.0, max_ppm=0.0,
          reader=None, **channel_options):
    """Estimates after each sector, every adapted value carried from sector to sector as a bank does.

    With a DDNP ``reader`` each sector runs twice, and the second run's loop reads
    the reader's decisions on the first run's samples in place of the written bits.
    """
    rng = np.random.default_rng(seed)
    history, syncs, fronts = [], [], []
    for number in range(sectors):
        # a drift runs on from sector to sector instead of starting again at each one
        amplitude = 1.0 + channel_options.get("amplitude_drift", 0.0) * bits * number
        offset = channel_options.get("offset_drift", 0.0) * bits * number
        phase = float(rng.uniform())
        ppm = float(rng.uniform(-max_ppm, max_ppm)) if max_ppm else 0.0
        channel_config = channel.ChannelConfig(snr_db=snr_db, class_shift=tuple(shifts), phase=phase, ppm=ppm,
                                               adc_peak=adc_peak * amplitude, offset=offset, **channel_options)
        sector = channel.readback(None, channel_config, rng, data_len=bits)
        result = flt.FloatChain(config).run(sector)
        if reader is not None:
            reader.est = np.array(config.lts_est)
            result = flt.FloatChain(config).run(detected(sector, reader.read(sector, result).hard))
        carried = dict(lts_est=tuple(result.lts_est))
        if config.lms_en:
            carried["fir"] = tuple(result.fir)
        if config.tgt_en:
            carried["target"] = tuple(result.target)
        if config.gain_en:
            carried["gain"] = result.gain_final
        if config.base_en:
            carried["baseline"] = result.base_final
        config = dataclasses.replace(config, **carried)
        history.append(result.lts_est.copy())
        syncs.append((sync_errors(result, sector), flt.data_samples(result, sector)[1]))
        fronts.append(front_end_error(result, sector, config))
    return np.array(history), config, syncs, fronts


def front_end_error(result, sector, config, settle_bits=2000):
    """Largest gain (relative) and baseline (units of A) error over the second half of the data.

    The loops should hold gain times channel amplitude, and baseline less channel
    offset, at the values they had over the first ``settle_bits`` of the data.
    """
    channel_config = sector.config
    words = np.arange(len(result.gain))
    elapsed = (8 * words - sector.bit_time[0]) / sector.tau_true
    start = (elapsed > sector.data.start) & (elapsed < sector.data.start + settle_bits)
    half = (elapsed > 0.5 * (sector.data.start + sector.data.stop)) & (elapsed < sector.data.stop)
    if not np.any(half) or not np.any(start):
        return 0.0, 0.0
    held_gain = result.gain * (1.0 + channel_config.amplitude_drift * elapsed)
    held_base = result.baseline / channel_config.adc_peak - channel_config.offset_drift * elapsed
    return (float(np.max(np.abs(held_gain[half] / np.mean(held_gain[start]) - 1.0))),
            float(np.max(np.abs(held_base[half] - np.mean(held_base[start])))))


def converged(config, seed=300):
    """Loop state after three sectors of an unshifted channel, the value a frozen loop holds."""
    _, state, _, _ = track((0.0,) * 8, seed, config)
    return state


def worst(errors):
    return float(np.max(np.abs(errors)))


# ESTIMATOR ALONE


def estimator_gain(calibration, amplitude, klass, kernel_delta=(0.0,) * 4, sectors=2, bits=SECTOR_BITS, seed=3):
    """Estimate over injected shift of one class at ideal timing, noiseless, fixed FIR and target.

    The estimate with no shift is taken off first, because the equalizer's residual alone moves it.
    """
    def estimate(shifts):
        config = channel.ChannelConfig(class_shift=tuple(shifts), phase=0.0, jitter_rms=0.0, noise=False,
                                       quantize=False)
        rng = np.random.default_rng(seed)
        est = np.zeros(8)
        for _ in range(sectors):
            sector = channel.readback(config=config, rng=rng, data_len=bits)
            z = flt.ideal_samples(sector, calibration)
            y = np.convolve(z, calibration.fir)[3:3 + len(z)]
            est = flt.lts_sector(y, 2.0 * sector.bits - 1.0, sector.data.start, sector.data.stop,
                                 calibration.target, est, kernel_delta=kernel_delta)
        return est

    shifts = np.zeros(8)
    shifts[klass] = amplitude
    zero = estimate(np.zeros(8))
    want = relative_to_run2(shifts)
    return (estimate(shifts)[klass] - zero[klass]) / want[klass], zero


# LOW-JITTER CHANNEL


def _low_jitter_case(args):
    name, tau, seed, floored = args
    options = dict(LOW_JITTER, tau=tau)
    config = settings(channel.ChannelConfig(**options), **DESIGN)
    if floored:
        config = floored_step(config)
    shifts = TRACKING_CASES[name]
    history, _, syncs, _ = track(shifts, seed, config, max_ppm=LOW_JITTER_PPM, **options)
    return tracking_error(history[-1], shifts), any(slip for _, slip in syncs)


def print_low_jitter(jobs):
    work = [(name, tau, 321 + 10 * k + n, floored) for floored in (False, True)
            for k, name in enumerate(TRACKING_CASES) for n, tau in enumerate(LOW_JITTER_TAUS)]
    with ProcessPoolExecutor(jobs) as pool:
        done = list(pool.map(_low_jitter_case, work))
    print(f"worst class error (T) on the low-jitter channel at tau {', '.join(map(str, LOW_JITTER_TAUS))}, "
          "one seed each")
    for (name, tau, seed, floored), (error, slipped) in zip(work, done):
        if tau == LOW_JITTER_TAUS[0]:
            print(f"  {'LMS step floored' if floored else 'LMS step unbiased':18s} {name:18s}", end="")
        print(f"{worst(error):9.4f} (class {int(np.argmax(np.abs(error)))})" + ("*" if slipped else " "), end="")
        if tau == LOW_JITTER_TAUS[-1]:
            print()
    print("  * a sector of the run slipped a bit, so its estimates are not a loop figure")
    print()


# SEED RUNS

SEEDS = tuple(range(401, 413))

# The detector of the top-level LTS bank: means, predictors and variances adapting, the estimates of the
# sector's start in its means
DETECTOR = ddnp_float.Control(mean_en=True, pred_en=True, var_en=True, mean_shift=0, var_shift=0, lts_en=False)


def seed_variants(frozen=None):
    """Rows of the seed part as (overrides, floored LMS step, loop on the detector's decisions).

    The diagnostic rows need the FIR converged on an unshifted channel.
    """
    rows = {"LMS step unbiased": (DESIGN, False, False), "LMS step floored": (DESIGN, True, False)}
    if frozen is not None:
        rows.update({
            "unbiased, detector decisions": (DESIGN, False, True),
            "floored, detector decisions": (DESIGN, True, True),
            "floored, timing held": (dict(DESIGN, trk_true_frequency=True,
                                          trk_hold_bit=channel.DEFAULT_SYNC_LEN + 4000), True, False),
            "LMS held": (dict(DESIGN, fir=frozen.fir, lms_en=False), False, False),
            "floored, step shift 13": (dict(DESIGN, lts_shift=13), True, False),
            "floored, loops on written bits": (dict(DESIGN, loop_decisions="written"), True, False),
        })
    return rows


def _seed_case(args):
    name, seed, overrides, floored, detector, track_options = args
    config = settings(**overrides)
    if floored:
        config = floored_step(config)
    reader = ddnp_float.DdnpReader(config, DETECTOR) if detector else None
    shifts = TRACKING_CASES[name]
    history, _, syncs, _ = track(shifts, seed, config, reader=reader, **track_options)
    return tracking_error(history[-1], shifts), any(slip for _, slip in syncs)


def run_seeds(rows, seeds=SEEDS, cases=tuple(TRACKING_CASES), jobs=2, **track_options):
    """Per row and case, the error of every class after the last sector [seed, class] and the seeds that slipped."""
    work = [(name, seed, *row, track_options) for row in rows.values() for name in cases for seed in seeds]
    with ProcessPoolExecutor(jobs) as pool:
        done = iter(pool.map(_seed_case, work))
    table = {}
    for label in rows:
        for name in cases:
            runs = [next(done) for _ in seeds]
            table[label, name] = (np.array([error for error, _ in runs]),
                                  [seed for seed, (_, slipped) in zip(seeds, runs) if slipped])
    return table


def print_seeds(table, seeds=SEEDS):
    print("class error (T) after three sectors, default channel, design, LTS loop on the written bits where the "
          f"row names no detector, seeds {', '.join(map(str, seeds))}")
    print(f"  {'':32s}{'case':18s} over {LIMIT_T} T  worst (class, seed)  "
          "mean per class 0 to 7, standard deviation over seeds below")
    for (label, name), (errors, slipped) in table.items():
        kept = np.array([seed not in slipped for seed in seeds])
        good = errors[kept]
        worst_run = np.max(np.abs(good), axis=1)
        at = int(np.argmax(worst_run))
        klass = int(np.argmax(np.abs(good[at])))
        over = int(np.sum(worst_run > LIMIT_T))
        print(f"  {label:32s}{name:18s} {over:2d} of {len(good):2d}  {worst_run[at]:.4f} ({klass}, "
              f"{np.array(seeds)[kept][at]})    " + " ".join(f"{v:+.4f}" for v in good.mean(axis=0)))
        print(f"  {'':32s}{'':18s} {'':8s}  {'':20s}" + " ".join(f"{v:7.4f}" for v in good.std(axis=0, ddof=1)))
        if slipped:
            print(f"  {'':32s}slipped a bit, left out: seeds {slipped}")
    print()


# REPORT


def freeze_variants(frozen, hold_bit=4000):
    """One loop at a time held at its converged value on an unshifted channel, every other loop on.

    The timing loop's converged frequency is the channel's own. Its phase cannot
    be held from the preamble on, because the phase that acquisition leaves
    would stay, so it is held from data bit ``hold_bit`` on.
    """
    return {
        "every loop on": {},
        "LMS frozen": dict(fir=frozen.fir, lms_en=False),
        "target frozen": dict(target=frozen.target, tgt_en=False),
        "gain frozen": dict(gain=frozen.gain, gain_en=False),
        "baseline frozen": dict(baseline=frozen.baseline, base_en=False),
        "timing frequency frozen": dict(trk_true_frequency=True),
        "timing frozen": dict(trk_true_frequency=True, trk_hold_bit=channel.DEFAULT_SYNC_LEN + hold_bit),
    }


def _case(args):
    name, overrides, channel_options = args
    shifts, seed = CASES[name]
    history, _, syncs, fronts = track(shifts, seed, settings(**overrides), **channel_options)
    return name, tracking_error(history[-1], shifts), syncs, fronts


def run_rows(rows, cases=tuple(CASES), jobs=2, channel_options=None):
    work = [(name, overrides, channel_options or {}) for overrides in rows.values() for name in cases]
    with ProcessPoolExecutor(jobs) as pool:
        done = list(pool.map(_case, work))
    table = {}
    for n, label in enumerate(rows):
        table[label] = {name: result for name, *result in done[n * len(cases):(n + 1) * len(cases)]}
    return table


def print_table(title, table, fronts=False):
    print(title)
    names = list(next(iter(table.values())))
    print(f"  {'':30s}" + "".join(f"{name:>18s} " for name in names))
    for label, row in table.items():
        print(f"  {label:30s}" + "".join(
            f"{worst(row[name][0]):18.4f}" + ("*" if any(slip for _, slip in row[name][1]) else " ")
            for name in names))
        if fronts:
            print(f"  {'  gain, baseline error, sector 3':30s}" + "".join(
                f"{row[name][2][-1][0]:9.4f}{row[name][2][-1][1]:9.4f} " for name in names))
    print("  * a sector of the run slipped a bit, so its estimates are not a loop figure")
    print()


def print_estimator():
    calibration = settings()
    offsets, response = flt.shift_response(channel.ChannelConfig(snr_db=SNR_DB), calibration)
    g = calibration.target
    central = np.zeros(len(offsets))
    central[(offsets >= -1) & (offsets <= 2)] = (1.0, 1.0 + g[1], g[1] + g[2], g[2])
    scale = float(response @ central / (central @ central))
    outside = float(np.sum((response - scale * central) ** 2) / np.sum(response**2))
    print("equalized response to a late shift of a rising transition into bit i, at ideal timing")
    print("  bits i +", offsets.tolist())
    print("  equalized channel    ", np.round(response, 3).tolist())
    print("  central difference   ", np.round(central, 3).tolist())
    print(f"  scale {scale:.3f}, energy outside the scaled central difference {100 * outside:.1f} %")
    print("  calibrated kernel delta", np.round(calibration.lts_kernel_delta, 4).tolist())
    classes = [c for c in range(8) if c not in (1, 5)]
    for label, delta in (("central difference", (0.0,) * 4), ("calibrated kernel", calibration.lts_kernel_delta)):
        for amplitude in (0.02, 0.15):
            gains = [estimator_gain(calibration, amplitude, c, delta)[0] for c in classes]
            print(f"  estimator gain, {label}, {amplitude} T, classes {classes}:", np.round(gains, 3).tolist())
        _, bias = estimator_gain(calibration, 0.02, 0, delta)
        print(f"  estimates with no shift, {label} (T)", np.round(bias, 4).tolist())
    print()


def print_sync(sectors=200, seed=7):
    print(f"sectors whose sync mark has more than 2 decision errors, of {sectors}")
    config = settings(**DESIGN)
    for label, shifts in (("no shift", (0.0,) * 8), ("+0.15 T class 0", (0.15,) + (0.0,) * 7),
                          ("-0.15 T class 0", (-0.15,) + (0.0,) * 7),
                          ("several_classes", CASES["several_classes"][0])):
        rng = np.random.default_rng(seed)
        counts = np.zeros((2, sectors), dtype=np.int64)
        for n in range(sectors):
            channel_config = channel.ChannelConfig(snr_db=SNR_DB, class_shift=tuple(shifts),
                                                   phase=float(rng.uniform()))
            sector = channel.readback(None, channel_config, rng, data_len=64)
            result = flt.FloatChain(config).run(sector)
            counts[0, n] = sync_errors(result, sector)
            counts[1, n] = sync_errors(result, sector, known=True)
        print(f"  {label:18s} tentative decisions {np.sum(counts[0] > 2):3d}, mark as feedback "
              f"{np.sum(counts[1] > 2):3d} (most errors {counts[1].max()})")
    print()


def main(argv=None):
    parser = argparse.ArgumentParser()
    every = ["estimator", "prior", "design", "drift", "sync", "low_jitter", "seeds"]
    parser.add_argument("--part", choices=every + ["all"], default="all")
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args(argv)
    parts = every if args.part == "all" else [args.part]
    if "estimator" in parts:
        print_estimator()
    if "prior" in parts:
        rows = freeze_variants(converged(settings(**PRIOR)))
        rows = {label: {**PRIOR, **change} for label, change in rows.items()}
        rows["tentative decisions"] = dict(PRIOR, lts_decisions="tentative")
        rows["gain, baseline on data bits"] = dict(PRIOR, gain_step_data=2.0**-9, base_step_data=2.0**-5 / 20.0)
        rows["gain, baseline on quiet bits"] = dict(rows["gain, baseline on data bits"], loop_select="quiet",
                                                    quiet_reach=(-2, 2))
        rows["calibrated kernel"] = dict(PRIOR, lts_kernel_delta=settings().lts_kernel_delta)
        print_table("worst class error (T), prior design", run_rows(rows, jobs=args.jobs))
    if "design" in parts:
        rows = freeze_variants(converged(settings(**DESIGN)))
        rows = {label: {**DESIGN, **change} for label, change in rows.items()}
        rows["quiet bits reach i-1 to i+2"] = dict(DESIGN, quiet_reach=(-1, 2))
        rows["step shift 11"] = dict(DESIGN, lts_shift=11)
        print_table("worst class error (T), design", run_rows(rows, jobs=args.jobs))
    if "drift" in parts:
        rows = {"design, drifting": DESIGN, "gain, baseline on the preamble only": dict(DESIGN, gain_step_data=0.0,
                                                                                         base_step_data=0.0)}
        print_table("worst class error (T), amplitude and baseline drifting 5 % and 0.05 A per sector",
                    run_rows(rows, jobs=args.jobs, channel_options=DRIFT), fronts=True)
    if "sync" in parts:
        print_sync()
    if "low_jitter" in parts:
        print_low_jitter(args.jobs)
    if "seeds" in parts:
        print_seeds(run_seeds(seed_variants(converged(settings(**DESIGN))), jobs=args.jobs))
    return 0


if __name__ == "__main__":
    sys.exit(main())
