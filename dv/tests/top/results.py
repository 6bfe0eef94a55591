import json
import os
from pathlib import Path

from cocotb_coverage.coverage import CoverPoint, coverage_db

STATUS_NAMES = ("no_sync", "abort_rg", "abort_sg", "overflow", "itr_overrun", "bank_miss", "erasures",
                "record_lost")
GATE_CASES = ("servo_preamble", "servo_sync", "servo_data", "read_gate_data", "read_gate_tail",
              "read_gate_postamble")
OUTPUT_CASES = ("status_only_beat", "record_fifo_full", "buffer_full", "buffer_empty")
DETECTOR_CASES = ("short_last_window", "no_data", "adc_bubble")
SWITCH_BINS = [(a, b) for a in range(3) for b in range(3) if a != b] + ["same"]


def results_dir():
    path = Path(os.environ.get("SWR_ROOT", ".")) / "build" / "results"
    path.mkdir(parents=True, exist_ok=True)
    return path


def record(name, **figures):
    """Merge one measured figure set into build/results/top.json."""
    path = results_dir() / "top.json"
    data = json.loads(path.read_text()) if path.is_file() else {}
    data[name] = figures
    path.write_text(json.dumps(data, indent=1, sort_keys=True) + "\n")


# COVER POINTS


@CoverPoint("top.status", bins=list(STATUS_NAMES))
def cover_status_bit(name):
    pass


@CoverPoint("top.bank_switch", xf=lambda previous, bank: (previous, bank) if previous != bank else "same",
            bins=SWITCH_BINS)
def cover_bank_switch(previous, bank):
    pass


@CoverPoint("top.gates", bins=list(GATE_CASES))
def cover_gate(case):
    pass


@CoverPoint("top.output", bins=list(OUTPUT_CASES))
def cover_output(case):
    pass


@CoverPoint("top.detector", bins=list(DETECTOR_CASES))
def cover_detector(case):
    pass


def cover_statuses(statuses):
    for status in statuses:
        for bit, name in enumerate(STATUS_NAMES):
            if status >> bit & 1:
                cover_status_bit(name)


def export_coverage():
    name = os.environ.get("COCOTB_TEST_MODULES", "top").split(",")[0]
    coverage_db.export_to_yaml(str(results_dir() / f"{name}_coverage.yml"))
