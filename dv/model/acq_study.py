import argparse
from concurrent.futures import ProcessPoolExecutor
from dataclasses import dataclass

import numpy as np

from swr_model import channel, fixed, itr

FIRST_SEED = 1000
SECTORS = 300
OFFSETS = (1000.0, -1000.0)
MEASURED_BITS = range(160, 168)
ACQ_SHIFTS = (3, 0)


@dataclass(frozen=True)
class Case:
    tau: float = 1.001
    snr_db: float = 18.5
    noise: bool = True
    gain: float = 1.0
    gain_word: int = None     # sample word from which the ADC input is scaled by gain

    def label(self):
        noise = f"{self.snr_db:g} dB" if self.noise else "no AWGN"
        text = f"tau {self.tau:g}, {noise}"
        if self.gain_word is not None:
            text += f", gain {self.gain:g} from word {self.gain_word}"
        return text


def after_the_ratio(tau):
    """Block B's last word but one, the first that the amplitude ratio leaves out."""
    return itr.block_b_words(int(round(tau * 2**30))).last - 1


CASES = (
    [Case(tau=tau) for tau in (1.001, 1.1, 1.2, 1.45, 1.7, 1.99)]
    + [Case(noise=False)] + [Case(snr_db=snr) for snr in (28.0, 24.0, 20.0)]
    + [Case(gain=0.8, gain_word=10), Case(gain=1.2, gain_word=10)]
    + [Case(tau=tau, gain=gain, gain_word=after_the_ratio(tau)) for tau, gain in ((1.2, 1.2), (1.45, 0.8))]
)


# ONE SECTOR


def front_end_words(case, ppm, rng):
    """Sample words of a sector's preamble at random phase, the ADC codes times four."""
    config = channel.ChannelConfig(tau=case.tau, ppm=ppm, snr_db=case.snr_db, jitter_rms=0.02, noise=case.noise,
                                   quantize=False)
    sector = channel.readback(None, config, rng, data_len=64)
    analog = sector.adc.reshape(-1, 8).copy()
    if case.gain_word is not None:
        analog[case.gain_word:] *= case.gain
    codes = fixed.sat(np.floor(analog + 0.5).astype(np.int64), config.adc_width)
    return sector, np.clip(4 * codes, -128, 127)


def sector_error(args):
    """Phase error at bit 160 in T and the loaded frequency's error in ppm, or None when nothing loaded."""
    case, ppm, seed = args
    sector, words = front_end_words(case, ppm, np.random.default_rng(seed))
    tau30 = int(round(case.tau * 2**30))
    value = fixed.BANK.zero()
    value["itr"].update(tau=tau30, acq_kp_shift=ACQ_SHIFTS[0], acq_ki_shift=ACQ_SHIFTS[1])
    model = itr.Itr([value] * 3)
    count = int(np.ceil(max(MEASURED_BITS) * case.tau / 8)) + 4
    model.run([(i, {**fixed.CTL.zero(), "valid": 1, "sos": int(i == 0), "bank_load": int(i == 0)},
                list(map(int, row))) for i, row in enumerate(words[:count])])
    positions = np.array([itr.effective_position(model.instants[bit]) for bit in MEASURED_BITS])
    bits = sector.bit_at(positions)
    phase = float(np.median(bits - np.round(bits)))
    if model.loaded_freq is None:
        return phase, None
    truth = sector.tau_true - tau30 / 2**30
    return phase, (model.loaded_freq / 2**30 - truth) / case.tau * 1e6


# REPORT


def rms(values):
    return float(np.sqrt(np.mean(np.square(values))))


def main():
    parser = argparse.ArgumentParser(description="Acquisition accuracy of the fixed-point model at preamble bit 160")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--sectors", type=int, default=SECTORS)
    args = parser.parse_args()

    print(f"{args.sectors} sectors an offset, seeds from {FIRST_SEED}, 0.02 T jitter, acq_kp_shift "
          f"{ACQ_SHIFTS[0]}. Phase error at bit 160 (T): RMS at +1,000 / -1,000 ppm, the largest over both, "
          f"the mean over both. RMS error of the loaded frequency (ppm) at +1,000 / -1,000 ppm, sectors not loaded")
    with ProcessPoolExecutor(args.jobs) as pool:
        for case in CASES:
            phase, frequency, skipped = [], [], 0
            for ppm in OFFSETS:
                jobs = [(case, ppm, FIRST_SEED + n) for n in range(args.sectors)]
                rows = list(pool.map(sector_error, jobs, chunksize=10))
                phase.append([row[0] for row in rows])
                frequency.append([row[1] for row in rows if row[1] is not None])
                skipped += sum(1 for row in rows if row[1] is None)
            largest = max(np.max(np.abs(values)) for values in phase)
            print(f"  {case.label():42s} {rms(phase[0]):.4f} / {rms(phase[1]):.4f}  {largest:.3f}  "
                  f"{np.mean(phase):+.4f}  {rms(frequency[0]):4.0f} / {rms(frequency[1]):4.0f}  {skipped}",
                  flush=True)


if __name__ == "__main__":
    main()
