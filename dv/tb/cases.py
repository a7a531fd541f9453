import csv
from dataclasses import dataclass
from pathlib import Path

from model import spec_constants as spec
from model.top_model import Allocation

CASES = Path(__file__).resolve().parents[1] / "tests" / "cases"
MODULATIONS = {"qpsk": spec.SLV_MOD_QPSK, "16qam": spec.SLV_MOD_QAM16, "64qam": spec.SLV_MOD_QAM64,
               "256qam": spec.SLV_MOD_QAM256}


@dataclass
class AllocationCase:
    """A shadow table with the entries that get a channel packet and those the commit must leave valid."""
    table: list
    packets: list
    active: list

    def skipped(self):
        return [entry for entry in range(len(self.table)) if entry not in self.packets]


def allocation_case(file_name, name):
    """One case of a table file in dv/tests/cases, its rows in entry order."""
    with open(CASES / file_name, newline="") as handle:
        rows = [row for row in csv.DictReader(handle) if row["case"] == name]
    if not rows:
        raise KeyError(f"no case {name} in {file_name}")
    rows.sort(key=lambda row: int(row["entry"]))
    if [int(row["entry"]) for row in rows] != list(range(len(rows))):
        raise ValueError(f"case {name} in {file_name} does not list entries 0 to {len(rows) - 1}")

    table = []
    for row in rows:
        table.append(Allocation(rnti=int(row["rnti"], 0), start_prb=int(row["start_prb"]),
                                prb_count=int(row["prb_count"]), start_sym=int(row["start_sym"]),
                                sym_count=int(row["sym_count"]), layers=int(row["layers"]),
                                mod=MODULATIONS[row["mod"]], scale=int(row["scale"]),
                                deadline=int(row["deadline"], 0)))
    packets = [int(row["entry"]) for row in rows if row["packet"] == "1"]
    active = [int(row["entry"]) for row in rows if row["active"] == "1"]
    return AllocationCase(table, packets, active)
