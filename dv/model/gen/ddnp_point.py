#!/usr/bin/env python3
"""Find the SNR at which the floating-point DDNP SOVA reads the default channel at a BER of 1e-3.

The reader runs the shipped configuration from the neutral bank that the accuracy
tests program. Writes dv/model/swr_model/ddnp_point.py, which those tests read.
"""

import argparse
import sys
from concurrent.futures import ProcessPoolExecutor
from pathlib import Path

import numpy as np

MODEL = Path(__file__).resolve().parents[1]
sys.path.insert(0, str(MODEL))

from swr_model import channel, ddnp_float, flt  # noqa: E402

SECTOR_BITS = 40960
# From the neutral bank the median inverse variance reads 6.9, 8.4 and 8.8 after the first
# three sectors and then wanders between 8.8 and 9.4 (--settling 20.6 and 20.75). Three
# sectors reach that band, and two leave it about 8 % low.
SETTLE_SECTORS = 3
MEASURED_SECTORS = 5
SEED = 31
LLR_SHIFT = 5
TARGET_BER = 1e-3
ALLOWED_RATIO = 1.3


def sectors(snr_db, count):
    configs = ddnp_float.sector_configs(snr_db, count, SEED)
    rng = np.random.default_rng(SEED + 1)
    readbacks = [channel.readback(None, config, rng, data_len=SECTOR_BITS) for config in configs]
    return readbacks, flt.calibrate(channel.ChannelConfig(snr_db=snr_db))


def shipped_reader(settings):
    return ddnp_float.DdnpReader(settings, ddnp_float.SHIPPED, entries=ddnp_float.neutral_entries())


def measure(snr_db):
    """BER and information of the measured sectors whose timing loop did not slip.

    A slip is a timing-recovery failure that costs half of the rest of its sector
    whatever the detector does, so such a sector is counted and left out. The
    adaptation still runs through it, as it would in the unit.
    """
    readbacks, settings = sectors(snr_db, SETTLE_SECTORS + MEASURED_SECTORS)
    run, _ = ddnp_float.run_sectors(readbacks, settings, settle=SETTLE_SECTORS, reader=shipped_reader(settings))
    slipped = [index for index, read in enumerate(run.ddnp) if read.slips]
    for index in reversed(slipped):
        del run.bits[index], run.ddnp[index], run.plain[index]
    bits, llr = run.llrs("ddnp", LLR_SHIFT)
    point = dict(snr_db=snr_db, ddnp_ber=run.ber("ddnp"), plain_ber=run.ber("plain"),
                 mutual_information=ddnp_float.mutual_information(bits, llr), slipped=len(slipped))
    print(f"{snr_db:.4f} dB: DDNP {point['ddnp_ber']:.3e}, plain Viterbi {point['plain_ber']:.3e}, "
          f"MI {point['mutual_information']:.5f}, sectors that slipped {point['slipped']}", flush=True)
    return point


def measure_all(snrs, jobs):
    with ProcessPoolExecutor(jobs) as pool:
        return list(pool.map(measure, snrs))


def settling(snr_db, count):
    """Inverse variances and errors sector by sector from the neutral bank, for choosing SETTLE_SECTORS."""
    readbacks, settings = sectors(snr_db, count)
    reader = shipped_reader(settings)
    tables = []
    for index, readback in enumerate(readbacks):
        result = reader.front_end(readback)
        read = reader.read(readback, result)
        plain = ddnp_float.plain_read(result, readback)
        tables.append(reader.entries.ivar.copy())
        change = np.max(np.abs(tables[-1] / tables[-2] - 1.0)) if index else float("nan")
        print(f"sector {index}: DDNP {read.errors} errors, plain Viterbi {plain.errors}, ivar median "
              f"{np.median(tables[-1]):.3f}, range {tables[-1].min():.3f} to {tables[-1].max():.3f}, "
              f"largest change {change:.3f}", flush=True)
    final = np.mean(tables[-2:], axis=0)
    for index, table in enumerate(tables):
        print(f"after sector {index}: largest ivar distance from the mean of the last two "
              f"{np.max(np.abs(table / final - 1.0)):.3f}, median {np.median(np.abs(table / final - 1.0)):.3f}")


def crossing(points, ber):
    """SNR where log BER crosses ber, interpolated between the bracketing points."""
    ordered = sorted(points, key=lambda p: p["snr_db"])
    for low, high in zip(ordered, ordered[1:]):
        if low["ddnp_ber"] >= ber >= high["ddnp_ber"] and low["ddnp_ber"] > high["ddnp_ber"]:
            slope = (np.log(high["ddnp_ber"]) - np.log(low["ddnp_ber"])) / (high["snr_db"] - low["snr_db"])
            return low["snr_db"] + (np.log(ber) - np.log(low["ddnp_ber"])) / slope
    raise SystemExit(f"no pair of points brackets a BER of {ber:.2e}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--grid", type=float, nargs="+", default=[20.2, 20.4, 20.6, 20.8, 21.0, 21.2],
                        help="SNRs in dB that bracket the point")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--out", type=Path, default=MODEL / "swr_model" / "ddnp_point.py")
    parser.add_argument("--settling", type=float, metavar="SNR_DB",
                        help="print the variance settling sector by sector at this SNR instead")
    parser.add_argument("--sectors", type=int, default=8, help="sectors of the settling run")
    args = parser.parse_args()
    if args.settling is not None:
        settling(args.settling, args.sectors)
        return

    # the crossing of 1e-3 is the operating point, and the SNR at which the BER is the allowed
    # 1.3 x sets the allowed loss of information
    points = measure_all(args.grid, args.jobs)
    snr_db = round(crossing(points, TARGET_BER), 2)
    allowed_snr = round(crossing(points, ALLOWED_RATIO * TARGET_BER), 2)
    operating, allowed = measure_all([snr_db, allowed_snr], args.jobs)

    lines = [
        "# Generated by dv/model/gen/ddnp_point.py; rerun it rather than editing this file.",
        "",
        f"SNR_DB = {snr_db}",
        f"SECTOR_BITS = {SECTOR_BITS}",
        f"SETTLE_SECTORS = {SETTLE_SECTORS}",
        f"MEASURED_SECTORS = {MEASURED_SECTORS}",
        f"LLR_SHIFT = {LLR_SHIFT}",
        f"FLOAT_DDNP_BER = {operating['ddnp_ber']:.4e}",
        f"FLOAT_PLAIN_BER = {operating['plain_ber']:.4e}",
        f"FLOAT_MI = {operating['mutual_information']:.6f}",
        f"ALLOWED_SNR_DB = {allowed_snr}",
        f"FLOAT_DDNP_BER_AT_ALLOWED = {allowed['ddnp_ber']:.4e}",
        f"FLOAT_MI_AT_ALLOWED = {allowed['mutual_information']:.6f}",
        f"MI_ALLOWED_LOSS = {max(0.0, operating['mutual_information'] - allowed['mutual_information']):.6f}",
        "",
        "# snr_db, DDNP BER, plain Viterbi BER, mutual information, measured sectors that slipped and were left out",
        "SEARCH = (",
    ]
    for point in sorted(points + [operating, allowed], key=lambda p: p["snr_db"]):
        lines.append(f"    ({point['snr_db']:.4f}, {point['ddnp_ber']:.4e}, {point['plain_ber']:.4e}, "
                     f"{point['mutual_information']:.6f}, {point['slipped']}),")
    lines.append(")")
    args.out.write_text("\n".join(lines) + "\n")
    print(f"wrote {args.out}")


if __name__ == "__main__":
    main()
