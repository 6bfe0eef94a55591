import sys
from pathlib import Path

import numpy as np
import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "top"))

import results  # noqa: E402
import test_top  # noqa: E402
import topenv  # noqa: E402
from topenv import SectorPlan, make_bank, port_errors, port_sectors  # noqa: E402
from swr_model import channel, ddnp_float, ddnp_point  # noqa: E402

# The RTL against the floating-point DDNP reader on the same sectors, with the residual
# means, the predictors and the inverse variances all adapting and the LTS loop on. The
# bank and the reference start from the recommended entries (ivar 1.0, all else zero).

RATIO_LIMIT = 1.3
MIN_MEASURED_BITS = 200000
SEED = 301

CONTROL = ddnp_float.Control(mean_en=True, pred_en=True, var_en=True, mean_shift=0, var_shift=0, lts_en=True,
                             lts_shift=11, llr_shift=ddnp_point.LLR_SHIFT)


FIR, TARGET, SETTINGS = test_top.calibrated(ddnp_point.SNR_DB)


def adapting_bank(head):
    bank = make_bank(FIR, TARGET, head=head, zone=8, data_words=ddnp_point.SECTOR_BITS // 8,
                     llr_shift=CONTROL.llr_shift, entries=topenv.plain_entries())
    bank["fe"].update(gain_en=1, base_en=1)
    bank["eq"].update(lms_en=1)
    bank["itr"]["sync_max_err"] = 2
    bank["ddnp"]["ctl"].update(mean_en=1, pred_en=1, var_en=1, mean_shift=CONTROL.mean_shift,
                               var_shift=CONTROL.var_shift)
    bank["lts"].update(en=1, shift=CONTROL.lts_shift)
    return bank


def sector_plans(head, count, seed):
    configs = ddnp_float.sector_configs(ddnp_point.SNR_DB, count, seed)
    rng = np.random.default_rng(seed + 1)
    return [SectorPlan(channel.readback(None, config, rng, data_len=ddnp_point.SECTOR_BITS), head=head, zone=8,
                       gap=8) for config in configs]


def reference_reads(plans):
    """Floating-point DDNP and plain Viterbi reads, sector by sector, in order on one bank."""
    start = ddnp_float.Entries.from_codes(topenv.plain_entries())
    reader = ddnp_float.DdnpReader(SETTINGS, CONTROL, entries=start, every_bit=True)
    adapted, plain = [], []
    for plan in plans:
        result = reader.front_end(plan.readback)
        adapted.append(reader.read(plan.readback, result))
        plain.append(ddnp_float.plain_read(result, plan.readback))
    return adapted, plain


@cocotb.test(timeout_time=140, timeout_unit="ms")
async def test_accuracy_every_adaptation(dut):
    """BER with means, predictors and variances adapting, at most 1.3 times the floating-point reference's."""
    settle, measured_count = ddnp_point.SETTLE_SECTORS, ddnp_point.MEASURED_SECTORS
    env = await test_top.started(dut, SEED, ready_rate=1.0)
    await env.commit(0, adapting_bank(4))
    plans = sector_plans(4, settle + measured_count, SEED)
    await env.send(test_top.rows_of(plans))
    await env.wait_beats_for(len(plans), limit=4000)
    port, _ = port_sectors(env.beats)
    assert len(port) == len(plans), f"{len(port)} sectors on the port for {len(plans)} sent"

    measured = list(range(settle, len(plans)))
    bits = sum(len(plans[i].readback.data_bits) for i in measured)
    rtl = [port_errors(port[i], plans[i].readback.data_bits) for i in measured]
    adapted, plain = reference_reads(plans)
    reference = [adapted[i].errors for i in measured]
    ber, reference_ber = sum(rtl) / bits, sum(reference) / bits
    plain_ber = sum(plain[i].errors for i in measured) / bits
    results.record("accuracy_ddnp_every_adaptation", snr_db=ddnp_point.SNR_DB, bits=bits, errors=sum(rtl),
                   ber=ber, float_ddnp_ber_same_sectors=reference_ber, float_plain_ber_same_sectors=plain_ber,
                   ratio=ber / reference_ber if reference_ber else None, ratio_limit=RATIO_LIMIT,
                   errors_per_sector=rtl, float_errors_per_sector=reference,
                   float_slips_per_sector=[adapted[i].slips for i in measured],
                   unmeasured_errors=[port_errors(port[i], plans[i].readback.data_bits) for i in range(settle)],
                   statuses=[beats[-1].status for beats in port])
    dut._log.info(f"every adaptation on: RTL BER {ber:.3e} ({sum(rtl)} in {bits}), floating-point DDNP "
                  f"{reference_ber:.3e} ({sum(reference)}), plain Viterbi {plain_ber:.3e}; per sector {rtl} "
                  f"against {reference}")
    assert bits >= MIN_MEASURED_BITS, f"only {bits} measured bits"
    assert reference_ber > 0, "the reference made no errors, so the ratio is undefined"
    assert ber <= RATIO_LIMIT * reference_ber, \
        f"BER {ber:.3e} is {ber / reference_ber:.2f} times the reference's {reference_ber:.3e}"
    await test_top.finish(env)
