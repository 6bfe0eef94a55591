import argparse
import json
import sys
from pathlib import Path

PREFIX = "lts_seeds_"
RESULTS = Path(__file__).resolve().parents[4] / "build" / "results" / "top.json"


def main(argv=None):
    parser = argparse.ArgumentParser(description="LTS tracking figures of the seed runs, worst class per run and case")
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

    worst = {}
    for name, figures in sorted(runs.items()):
        case = name[len(PREFIX):].split("_tau_")[0]
        seed = name.split("_seed_")[-1]
        tau = dict(figures["channel"])["tau"]
        error, limit = figures["max_error_t"], figures["limit_t"]
        statuses = figures["sector_status"]
        print(f"{case:18s} tau {tau:5.3f}  seed {seed}  class {figures['worst_class']}  {error:.4f} T"
              f"{'' if error <= limit else '  over ' + str(limit)}"
              f"{'' if statuses == [0] * len(statuses) else '  statuses ' + str(statuses)}")
        worst[case] = max(worst.get(case, 0.0), error)
    if not runs:
        print(f"no seed runs recorded in {RESULTS}")
        return 1
    print()
    for case, error in worst.items():
        print(f"worst {case:18s} {error:.4f} T")
    return 0


if __name__ == "__main__":
    sys.exit(main())
