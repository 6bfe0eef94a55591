import argparse
import json
import re
import sys
from pathlib import Path

import numpy as np

PREFIX = "lts_seeds_"
CHANNELS = ("default", "low_jitter")
# DDNP configurations, the record name's tag and the summary label of each
CONFIGURATIONS = {"all": "every DDNP adaptation", "shipped": "shipped DDNP"}
HERE = Path(__file__).resolve().parent
RESULTS = HERE.parents[3] / "build" / "results" / "top.json"
CALLS = {("low_jitter", "all"): re.compile(r'await run\(dut, "(\w+)", (\d+), [\d.]+\)'),
         ("default", "all"): re.compile(r'await run_default\(dut, "(\w+)", (\d+)(?:, [\d.]+)?\)'),
         ("low_jitter", "shipped"): re.compile(r'await run_shipped\(dut, "(\w+)", (\d+), [\d.]+\)'),
         ("default", "shipped"): re.compile(r'await run_default_shipped\(dut, "(\w+)", (\d+)\)')}


def planned_runs():
    """(channel, configuration, case, seed) of every run that the test module declares."""
    text = (HERE / "test_top_lts_seeds.py").read_text()
    return {(channel, configuration, case, int(seed)) for (channel, configuration), call in CALLS.items()
            for case, seed in call.findall(text)}


def parse(name):
    body, seed = name[len(PREFIX):].split("_seed_")
    head, tau = body.split("_tau_")
    channel = next(c for c in CHANNELS if head.startswith(c + "_"))
    # records without a configuration tag ran with every DDNP adaptation on
    configuration, case = "all", head[len(channel) + 1:]
    for tag in CONFIGURATIONS:
        if case.startswith(tag + "_"):
            configuration, case = tag, case[len(tag) + 1:]
    return channel, configuration, case, float(tau), int(seed)


def group_label(channel, configuration, tau):
    # low-jitter runs spread over the zone taus on purpose, default runs are grouped per zone
    place = "low-jitter" if channel == "low_jitter" else f"default, tau {tau:g}"
    return f"{place}, {CONFIGURATIONS[configuration]}"


def main(argv=None):
    parser = argparse.ArgumentParser(
        description="LTS tracking figures of the seed runs per channel, DDNP configuration and case")
    parser.add_argument("--clear", action="store_true", help="drop the seed runs' records before a new run")
    args = parser.parse_args(argv)
    records = json.loads(RESULTS.read_text()) if RESULTS.is_file() else {}
    runs = {name: figures for name, figures in records.items() if name.startswith(PREFIX)}

    if args.clear:
        for name in runs:
            del records[name]
        if RESULTS.is_file():
            RESULTS.write_text(json.dumps(records, indent=1, sort_keys=True) + "\n")
        return 0

    # EVERY RUN
    groups, seen = {}, set()
    for name, figures in sorted(runs.items(), key=lambda item: parse(item[0])):
        channel, configuration, case, tau, seed = parse(name)
        seen.add((channel, configuration, case, seed))
        error, limit = figures["max_error_t"], figures["limit_t"]
        statuses = figures["sector_status"]
        print(f"{channel:10s} {configuration:7s} {case:18s} tau {tau:5.3f}  seed {seed}  "
              f"class {figures['worst_class']}  {error:.4f} T"
              f"{'' if error <= limit else '  over ' + str(limit)}"
              f"{'' if statuses == [0] * len(statuses) else '  statuses ' + str(statuses)}")
        groups.setdefault((group_label(channel, configuration, tau), case), []).append((seed, figures))
    if not runs:
        print(f"no seed runs recorded in {RESULTS}")
        return 1

    # PER CHANNEL, CONFIGURATION AND CASE
    for (label, case), members in groups.items():
        errors = np.array([figures["error_t"] for _, figures in members])
        limit = members[0][1]["limit_t"]
        worst_seed, worst = max(members, key=lambda member: member[1]["max_error_t"])
        over = sum(figures["max_error_t"] > limit for _, figures in members)
        spread = errors.std(axis=0, ddof=1) if len(members) > 1 else np.full(errors.shape[1], np.nan)
        print(f"\n{label}, {case}: {len(members)} runs, {over} over {limit} T, worst {worst['max_error_t']:.4f} T "
              f"on class {worst['worst_class']} (seed {worst_seed})")
        print("  class      " + "".join(f"{k:>9d}" for k in range(errors.shape[1])))
        print("  mean (T)   " + "".join(f"{m:+9.4f}" for m in errors.mean(axis=0)))
        print("  std dev (T)" + "".join(f"{s:9.4f}" for s in spread))

    # MISSING RUNS
    missing = sorted(planned_runs() - seen)
    for channel, configuration, case, seed in missing:
        print(f"no record of {channel} {CONFIGURATIONS[configuration]} {case} seed {seed}")
    return 1 if missing else 0


if __name__ == "__main__":
    sys.exit(main())
