#!/usr/bin/env python3
"""Equivalence of mutant row 1 (correlator even-sample write condition) with the product.

eqy proves every register of the mutant equal to the product's once the even-sample
registers are left unmatched, except the pair registers loaded from them. Those hold only
from a reset, which eqy cannot assume, so a PDR proof on both copies covers them.
"""

import csv
import re
import shutil
import subprocess
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[3]
ROW = "1"
LOADED_FROM_EVEN = re.compile(r"^jdb_acq_corr\.(pair_x_r|pair_count_r)(\.\d+)?$")


def mutant_source(path, old, new):
    lines = path.read_text().splitlines(keepends=True)
    matches = [i for i, text in enumerate(lines) if text.strip() == old]
    if len(matches) != 1:
        sys.exit(f"FAIL mutant_01_equivalence: the row's line appears {len(matches)} times in {path.name}")
    lines[matches[0]] = lines[matches[0]].replace(old, new, 1)
    return "".join(lines)


def main(work):
    work = Path(work).resolve()
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)

    with (ROOT / "dv/mutants/table.csv").open() as handle:
        row = next(r for r in csv.DictReader(handle) if r["id"] == ROW)
    source = ROOT / row["file"]
    gate = mutant_source(source, row["old"], row["new"])

    shutil.copy(source, work / "gold.sv")
    shutil.copy(ROOT / "rtl/jdb_pkg.sv", work / "jdb_pkg.sv")
    (work / "gate_eqy.sv").write_text(gate)
    (work / "gate.sv").write_text(re.sub(r"^module jdb_acq_corr$", "module jdb_acq_corr_mutant", gate, flags=re.M))
    shutil.copy(ROOT / "dv/mutants/jdb_ram_sp_box.sv", work / "jdb_ram_sp_box.sv")
    for name in ("pair_miter.sv", "pair.sby", "equiv.eqy"):
        shutil.copy(HERE / name, work / name)

    env = {"TMPDIR": "/tmp", "PATH": subprocess.os.environ["PATH"]}
    jobs = str(len(subprocess.os.sched_getaffinity(0)))
    eqy = subprocess.run(["eqy", "-f", "-j", jobs, "equiv.eqy"], cwd=work, env=env, capture_output=True, text=True)
    log = eqy.stdout + eqy.stderr
    (work / "eqy.log").write_text(log)
    proved = len(re.findall(r"Successfully proved equivalence of partition", log))
    unproved = re.findall(r"Failed to prove equivalence of partition (\S+)", log)
    if "DONE" not in log or proved == 0:
        sys.exit("FAIL mutant_01_equivalence: eqy did not finish, see eqy.log")
    others = [name for name in unproved if not LOADED_FROM_EVEN.match(name)]
    if others:
        sys.exit(f"FAIL mutant_01_equivalence: eqy left {', '.join(others)} unproved")

    sby = subprocess.run(["sby", "-f", "pair.sby"], cwd=work, env=env, capture_output=True, text=True)
    (work / "sby.log").write_text(sby.stdout + sby.stderr)
    if "DONE (PASS" not in sby.stdout:
        sys.exit("FAIL mutant_01_equivalence: the pair register proof did not pass, see sby.log")

    print(f"NOTE eqy proved {proved} partitions, {len(unproved)} pair partitions closed by the reset proof")
    print("PASS mutant_01_equivalence")


if __name__ == "__main__":
    main(sys.argv[1] if len(sys.argv) > 1 else "build/frontend/mutant_01")
