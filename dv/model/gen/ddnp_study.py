#!/usr/bin/env python3
"""Compare plain Viterbi with DDNP tables fitted from the written bits on the HAMR channel."""

import argparse
import sys
from dataclasses import replace
from pathlib import Path

import numpy as np

MODEL = Path(__file__).resolve().parents[1]
sys.path.insert(0, str(MODEL))

from swr_model import channel, ddnp_float, flt, sova_float  # noqa: E402

PATTERNS = 32


# SAMPLES


def sectors(snr_db, jitter, count, bits, seed, calibration_snr_db=None):
    """Equalized data samples, written bits, start state and target of each sector.

    With calibration_snr_db the equalizer and target are trained at that SNR and held.
    """
    base = channel.ChannelConfig(snr_db=snr_db, jitter_rms=jitter)
    if calibration_snr_db is None:
        settings = flt.calibrate(base)
    else:
        settings = replace(flt.calibrate(replace(base, snr_db=calibration_snr_db)), lms_en=False, tgt_en=False)
    rng = np.random.default_rng(seed)
    out = []
    for _ in range(count):
        config = replace(base, phase=float(rng.uniform()))
        readback = channel.readback(None, config, rng, data_len=bits)
        result = flt.FloatChain(settings).run(readback)
        samples, slips = flt.data_samples(result, readback)
        state = flt.start_state(readback.bits[: readback.data.start])
        out.append(dict(y=samples, bits=readback.data_bits.astype(np.int64), state=state,
                        target=np.array(result.target), slips=slips))
    return out


def synthetic(count, bits, seed, response, colour, sigma):
    """Linear channel on the bit grid with coloured Gaussian noise.

    response holds the weights of b[k+2] down to b[k-2] in y[k]; colour holds the
    weights of the two previous white samples in the noise.
    """
    rng = np.random.default_rng(seed)
    out = []
    for _ in range(count):
        written = rng.integers(0, 2, bits + 40)
        symbol = 2.0 * written - 1.0
        padded = np.concatenate([symbol, np.zeros(2)])
        clean = sum(weight * np.roll(padded, shift - 2)[: len(symbol)] for shift, weight in enumerate(response))
        white = rng.normal(0.0, sigma, len(symbol) + 2)
        noise = white[2:] + colour[0] * white[1:-1] + colour[1] * white[:-2]
        out.append(dict(y=(clean + noise)[: bits + 34], bits=written[2:bits + 2].astype(np.int64), state=-1,
                        target=np.array(response[2:]), slips=0))
    return out


# FITTING


def fit(sector_list, delay, use_mean, use_pred, use_var, taps=2):
    """Means, taps and residual variances per pattern of bits k-4..k on y[k-delay], from the written bits.

    Without use_mean the means are the target's, and the taps and variances are fitted around them.
    """
    target = np.mean([sector["target"] for sector in sector_list], axis=0)
    ideal = ideal_means(target, delay)
    rows = {p: [] for p in range(PATTERNS)}
    for sector in sector_list:
        y, bits = sector["y"], sector["bits"]
        history = np.concatenate([np.zeros(delay), y])  # history[i + delay] is y[i - 2]
        index = np.arange(8, len(bits))
        pattern_of = sum(bits[index - q] << q for q in range(5))
        sample = np.stack([history[index + 2 - j] for j in range(3)], axis=1)  # y[k - delay - j]
        for p in range(PATTERNS):
            rows[p].append(sample[pattern_of == p])
    means = ideal.copy()
    predictors = np.zeros((2, PATTERNS))
    variance = np.zeros(PATTERNS)
    for p in range(PATTERNS):
        data = np.concatenate(rows[p])
        if use_mean:
            means[:, p] = data.mean(axis=0)
        centred = data - means[:, p]
        if use_pred:
            past = centred[:, 1:1 + taps]
            predictors[:taps, p] = np.linalg.solve(past.T @ past, past.T @ centred[:, 0])
        error = centred[:, 0] - centred[:, 1:] @ predictors[:, p]
        variance[p] = np.mean(error**2)
    if use_var:
        ivar, lvar = 1.0 / variance, np.log(variance)
    else:
        ivar, lvar = np.full(PATTERNS, 1.0 / np.mean(variance)), np.zeros(PATTERNS)
    return sova_float.DdnpTable(means, predictors, ivar, lvar), variance


def ideal_means(target, delay):
    """Target means of y[k-delay-j], j = 0 to 2, for every pattern of bits k-4..k."""
    pattern = np.arange(PATTERNS)
    level = [2.0 * ((pattern >> age) & 1) - 1.0 for age in range(5)] + [np.zeros(PATTERNS)] * 4
    return np.array([sum(target[tap] * level[delay + j + tap] for tap in range(3)) for j in range(3)])


def count_errors(sector_list, table, delay):
    errors = total = 0
    for sector in sector_list:
        y, bits = sector["y"], sector["bits"]
        samples = np.concatenate([np.zeros(delay), y])[: len(y)]
        hard, _ = sova_float.sova_sector(samples, table, len(bits), sector["state"])
        errors += int(np.count_nonzero(hard != bits))
        total += len(bits)
    return errors, total


def adaptive(snr_db, jitter, settle, measured, bits, seed, every_bit):
    """BER of the adaptive floating-point DDNP reader with each set of adaptations enabled.

    The last run is also read with variances fitted on its own measured samples.
    """
    configs = [replace(config, jitter_rms=jitter)
               for config in ddnp_float.sector_configs(snr_db, settle + measured, seed)]
    rng = np.random.default_rng(seed + 1)
    readbacks = [channel.readback(None, config, rng, data_len=bits) for config in configs]
    settings = flt.calibrate(channel.ChannelConfig(snr_db=snr_db, jitter_rms=jitter))
    for label, control in ADAPTIVE:
        reader = ddnp_float.DdnpReader(settings, control, every_bit=every_bit)
        run, _ = ddnp_float.run_sectors(readbacks, settings, control, settle=settle, reader=reader)
        errors = sum(read.errors for read in run.ddnp)
        plain = sum(read.errors for read in run.plain)
        print(f"adaptive, {label:36s} {errors:5d} errors, BER {run.ber():.3e} "
              f"(plain Viterbi on the same samples {plain}, {run.ber('plain'):.3e})", flush=True)

    data = [dict(y=read.samples, bits=readback.data_bits.astype(np.int64), target=np.array(settings.target),
                 state=flt.start_state(readback.bits[: readback.data.start]))
            for readback, read in zip(readbacks[settle:], run.ddnp)]
    table, _ = fit(data, 0, False, False, True)
    print(f"{'variances fitted on the same samples':46s} {count_errors(data, table, 0)[0]:5d} errors, "
          f"plain Viterbi {count_errors(data, sova_float.DdnpTable.euclidean(settings.target), 0)[0]}",
          flush=True)


ADAPTIVE = (
    ("means, predictors, variances", ddnp_float.Control()),
    ("means, variances", ddnp_float.Control(pred_en=False)),
    ("variances", ddnp_float.Control(mean_en=False, pred_en=False)),
)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--snr", type=float, default=18.5)
    parser.add_argument("--jitter", type=float, default=0.02)
    parser.add_argument("--sectors", type=int, default=5)
    parser.add_argument("--bits", type=int, default=40960)
    parser.add_argument("--seed", type=int, default=31)
    parser.add_argument("--calibration-snr", type=float, help="train the equalizer at this SNR and hold it")
    parser.add_argument("--synthetic", action="store_true", help="read a linear channel on the bit grid instead")
    parser.add_argument("--precursor", type=float, nargs=2, default=(0.0, 0.0), help="weights of b[k+1], b[k+2]")
    parser.add_argument("--colour", type=float, nargs=2, default=(0.0, 0.0))
    parser.add_argument("--sigma", type=float, default=0.26)
    parser.add_argument("--variants", choices=sorted(VARIANTS), default="all")
    parser.add_argument("--adaptive", action="store_true", help="run the adaptive reader instead")
    parser.add_argument("--every-bit", action="store_true",
                        help="variance votes on every bit of a word, not on the mean lane alone")
    parser.add_argument("--ivar-step", type=float, help="step of the adaptive inverse variance, 1/64 by default")
    args = parser.parse_args()
    if args.ivar_step:
        ddnp_float.IVAR_STEP = args.ivar_step

    if args.adaptive:
        adaptive(args.snr, args.jitter, 2, args.sectors, args.bits, args.seed, args.every_bit)
        return

    if args.synthetic:
        response = (args.precursor[1], args.precursor[0], 1.0, 1.04, 0.41)
        data = synthetic(args.sectors, args.bits, args.seed, response, args.colour, args.sigma)
        print(f"linear channel {response}, noise colour {tuple(args.colour)}, sigma {args.sigma}")
    else:
        data = sectors(args.snr, args.jitter, args.sectors, args.bits, args.seed, args.calibration_snr)
        print(f"SNR {args.snr} dB, jitter {args.jitter} T, slips {sum(s['slips'] for s in data)}")
    target = np.mean([s["target"] for s in data], axis=0)
    euclid = sova_float.DdnpTable.euclidean(target)
    errors, total = count_errors(data, euclid, 0)
    print(f"{'plain Viterbi':44s} {errors:5d} errors in {total} bits, BER {errors / total:.3e}", flush=True)
    for delay, use_mean, use_pred, use_var, taps in VARIANTS[args.variants]:
        table, variance = fit(data, delay, use_mean, use_pred, use_var, taps)
        errors, total = count_errors(data, table, delay)
        parts = [name for name, used in (("means", use_mean), ("predictors", use_pred), ("variances", use_var))
                 if used]
        label = f"delay {delay}, fitted " + (", ".join(parts) or "nothing") + (f" ({taps} tap)" if taps == 1 else "")
        print(f"{label:44s} {errors:5d} errors, BER {errors / total:.3e}, variance ratio "
              f"{variance.max() / variance.min():.2f}, mean w1 {np.mean(table.predictors[0]):+.3f}, "
              f"w2 {np.mean(table.predictors[1]):+.3f}", flush=True)


VARIANTS = {
    "all": (
        (0, True, False, False, 2),
        (0, True, True, True, 2),
        (0, False, False, True, 2),
        (0, False, True, False, 2),
        (0, False, True, True, 2),
        (1, False, True, True, 2),
        (1, True, True, True, 2),
    ),
    "main": (
        (0, True, True, True, 2),
        (0, False, False, True, 2),
    ),
    "synthetic": (
        (0, True, False, False, 2),
        (0, True, True, True, 2),
        (2, True, False, False, 2),
    ),
    "delayed": (
        (0, False, False, True, 2),
        (1, False, False, True, 2),
        (1, True, False, True, 2),
        (1, False, True, True, 1),
    ),
}


if __name__ == "__main__":
    main()
