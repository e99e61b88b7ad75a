#!/usr/bin/env python3
import argparse
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import mutants  # noqa: E402

ROOT = mutants.ROOT

# PROOFS
# A proof builds the unit from the original and the mutated sources, matches
# every signal of the two copies by name and asserts each pair equal. The
# signals listed under differ stay unmatched, and the harness ties each of
# their copies to the registers of its stage. The harness names the signals
# it reads as NAME_gold or NAME_gate, which become ports of the joined unit.
# A harness that assumes anything of the unit's inputs says so in its entry.
# An entry without a harness and with nothing under differ goes through the
# equivalence passes of Yosys instead, which prove all pairs together by
# induction over its depth in cycles and are far faster than a solver run on
# a large unit.
PACKER = ["dsc_fifo.v", "dsc_packer_head.v", "dsc_packer_spill.v", "dsc_packer_cache.v",
          "dsc_packer_occupancy.v", "dsc_packer_terms.v", "dsc_packer_engine.v",
          "dsc_packer_pinned.v"]

# The tag bytes of the full-size exposure would need the RAM macros' models.
LEDGER_SIZES = {"FH_ALLOCS": 4, "MAX_SPLITS": 4, "OUTCOME_FRAMES": 4}

DBA = ["dsc_ram_1r1w.v", "dsc_ram_1r1w_tiles.v", "dsc_ram_1r1w_macro.v", "dsc_fifo.v", "dsc_mult.v",
       "dsc_divider.v", "dsc_dba_share.v", "dsc_dba_sums.v", "dsc_dba_walk.v", "dsc_dba_prep.v",
       "dsc_dba_status.v", "dsc_dba_placed.v", "dsc_dba_list.v", "dsc_dba_load.v",
       "dsc_dba_control.v", "dsc_dba.v"]
DBA_SIZES = {"ONUS": 4, "ALLOCS": 8, "FH_ALLOCS": 2, "OUTCOME_FRAMES": 2}

PROOFS = {
    "m20": {
        "top": "dsc_packer_pinned",
        "sources": PACKER,
        "differ": ["head.p2_covers_reg", "head.p3_covers_reg", "head_covers_reg",
                   "head.m_head_covers", "next_covers", "split_words", "split_end_word"],
        "harness": "dv/mutants/m20_covers.v",
        "depth": 3,
    },
    "m14": {
        "top": "dsc_ledger_exposure",
        "sources": ["dsc_ram_1r1w.v", "dsc_ram_1r1w_tiles.v", "dsc_ram_1r1w_macro.v",
                    "dsc_ledger_exposure.v"],
        "parameters": LEDGER_SIZES,
        "differ": ["exposure_slot[%d].exposure_entry[%d].received_reg" % (slot, entry)
                   for slot in range(LEDGER_SIZES["OUTCOME_FRAMES"] + 1)
                   for entry in range(LEDGER_SIZES["FH_ALLOCS"])] +
                  ["received_flat", "x3_row", "x3_received_row", "x3_duplicate", "x3_all_received"],
        "harness": "dv/mutants/m14_received.v",
        "assumes": True,
        "guarantee": {
            "top": "dsc_ledger",
            "sources": ["dsc_ram_1r1w.v", "dsc_ram_1r1w_tiles.v", "dsc_ram_1r1w_macro.v",
                        "dsc_ledger_queue.v", "dsc_ledger_lookup.v", "dsc_ledger_builds.v",
                        "dsc_ledger_exposure.v", "dsc_ledger_intake.v", "dsc_ledger_control.v",
                        "dsc_ledger_copy.v", "dsc_ledger_timeouts.v", "dsc_ledger_accounts.v",
                        "dsc_ledger_readout.v", "dsc_ledger.v"],
            "parameters": {"FH_ALLOCS": 4, "MAX_SPLITS": 4, "CONTEXTS": 2, "QUEUE_DEPTH": 4},
            "checker": "dv/mutants/m14_control.sv",
            "depth": 2,
        },
        "depth": 3,
    },
    "m35": {
        "top": "dsc_packer_blackout",
        "sources": ["dsc_packer_blackout.v"],
        "parameters": {"ONUS": 4},
        "differ": [],
        "harness": "dv/mutants/m35_end.v",
        "depth": 2,
    },
    "m38": {
        "top": "dsc_dba",
        "sources": DBA,
        "parameters": DBA_SIZES,
        "differ": [],
        "depth": 2,
    },
    "m37": {
        "top": "dsc_dba_walk",
        "sources": ["dsc_mult.v", "dsc_dba_share.v", "dsc_dba_sums.v", "dsc_dba_walk.v"],
        "parameters": {"ONUS": 4, "ALLOCS": 8, "FH_ALLOCS": 2, "WEIGHT_SUM_W": 11},
        "variants": [{"WAVELENGTHS": 1}, {"WAVELENGTHS": 2}],
        "differ": ["used_reg"],
        "harness": "dv/mutants/m37_used.v",
        "assumes": True,
        "guarantee": {
            "top": "dsc_dba",
            "sources": DBA,
            "parameters": DBA_SIZES,
            "checker": "dv/mutants/m37_wavelength.sv",
            "depth": 3,
        },
        "depth": 2,
    },
    "m56": {
        "top": "dsc_regs_shadow",
        "sources": ["dsc_regs_shadow.v"],
        "parameters": {"ONUS": 8, "FH_ALLOCS": 2},
        "differ": [],
        "depth": 1,
    },
    "m59": {
        "top": "dsc_dba_list",
        "sources": ["dsc_ram_1r1w.v", "dsc_ram_1r1w_tiles.v", "dsc_ram_1r1w_macro.v", "dsc_fifo.v",
                    "dsc_dba_list.v"],
        "parameters": {"ALLOCS": 8, "FH_ALLOCS": 2},
        "differ": [],
        "depth": 2,
    },
}


# Proofs start longest first (seconds on two shared cores: m20 830 to 1230,
# m38 200 to 530, m14 320, m37 100 to 230, m59 about 20, m35 and m56 about
# 10), so that the longest is not left to run alone at the end.
PROOF_ORDER = ["m20", "m38", "m14", "m37", "m59", "m35", "m56"]


def prepare(row, folder):
    """Original and mutated copies of rtl/, as folder/gold and folder/gate."""
    for side in ("gold", "gate"):
        shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(folder, side, "rtl"))
    problem = mutants.apply(row, os.path.join(folder, "gate"))
    if problem:
        sys.exit("prove: %s: %s" % (row["id"], problem))
    changed = subprocess.run(["diff", "-rq", os.path.join(folder, "gold"), os.path.join(folder, "gate")],
                             stdout=subprocess.DEVNULL)
    if changed.returncode != 1:
        sys.exit("prove: %s: the mutant left the sources unchanged" % row["id"])


def script(proof, folder):
    lines = []
    parameters = proof.get("parameters", {})
    overrides = " ".join("-G %s=%d" % item for item in sorted(parameters.items()))
    for side in ("gold", "gate"):
        rtl = os.path.join(folder, side, "rtl")
        sources = " ".join(os.path.join(rtl, name) for name in proof["sources"])
        lines += [
            "read_slang --top %s -I %s %s %s" % (proof["top"], rtl, overrides, sources),
            "hierarchy -top %s" % proof["top"],
            "proc; memory -nomap; memory_map; flatten; opt_clean; setundef -zero -init",
            "rename %s %s" % (proof["top"], side),
            "design -stash %s" % side,
        ]
    lines += ["design -copy-from gold -as gold gold", "design -copy-from gate -as gate gate"]
    if "harness" not in proof:
        return "\n".join(lines + [
            "equiv_make gold gate joined", "hierarchy -top joined",
            "equiv_simple -seq %d" % proof["depth"], "equiv_induct -seq %d" % proof["depth"],
            "equiv_status -assert"]) + "\n"
    lines += ["equiv_make -make_assert -blacklist %s gold gate joined" % os.path.join(folder, "differ.txt"),
              "hierarchy -top joined", "select -assert-min 1 joined/t:$assert"]

    # Every signal the harness reads becomes a port of the joined unit.
    with open(os.path.join(ROOT, proof["harness"])) as handle:
        names = sorted(set(re.findall(r"\.\\(\S+_(?:gold|gate))\s", handle.read())))
    lines += ["expose joined/w:%s" % name for name in names]

    lines += ["read_verilog -formal %s" % os.path.join(ROOT, proof["harness"]),
              "hierarchy -top harness %s" % " ".join(
                  "-chparam %s %d" % item for item in sorted(parameters.items())), "proc", "flatten",
              "opt_clean",
              "write_rtlil %s" % os.path.join(folder, "proof.il")]
    return "\n".join(lines) + "\n"


# A proof that runs past this many seconds fails, as one without a verdict.
PROOF_TIMEOUT = int(os.environ.get("MUTANT_PROOF_TIMEOUT", "3600"))


def run_limited(command, handle):
    """Runs a tool in its own process group; None when it ran past the limit."""
    process = subprocess.Popen(command, stdout=handle, stderr=subprocess.STDOUT,
                               start_new_session=True)
    try:
        return process.wait(timeout=PROOF_TIMEOUT)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.wait()
        handle.write("\ntime-out after %d s\n" % PROOF_TIMEOUT)
        return None


def run_sby(folder, name, depth, script_lines, files):
    """Runs one k-induction proof and returns its verdict and log."""
    path = os.path.join(folder, name + ".sby")
    with open(path, "w") as handle:
        handle.write("[options]\nmode prove\ndepth %d\n\n[engines]\nsmtbmc yices\n\n[script]\n%s\n\n"
                     "[files]\n%s\n" % (depth, "\n".join(script_lines), "\n".join(files)))
    log = os.path.join(folder, name + ".log")
    with open(log, "w") as handle:
        finished = run_limited(["sby", "-f", "-d", os.path.join(folder, name), path], handle)
    if finished is None:
        return "time-out after %d s" % PROOF_TIMEOUT, log
    with open(log) as handle:
        verdicts = re.findall(r"DONE \(([A-Z]+), rc=", handle.read())
    return (verdicts[-1] if verdicts else "no verdict"), log


def check_guarantee(guarantee, folder):
    """Proves on the original unit what the harness assumes of its inputs."""
    rtl = os.path.join(folder, "gold", "rtl")
    overrides = " ".join("-G %s=%d" % item for item in sorted(guarantee["parameters"].items()))
    sources = [os.path.join(rtl, name) for name in guarantee["sources"]]
    checker = os.path.join(ROOT, guarantee["checker"])
    lines = ["read_slang --top %s -I %s %s %s %s" % (guarantee["top"], rtl, overrides,
                                                    " ".join(sources), checker),
             "prep -top %s" % guarantee["top"], "memory_map", "select -assert-min 1 t:$check"]
    return run_sby(folder, "guarantee", guarantee["depth"], lines, [])


def prove(row, build):
    """Runs the row's proof once, or once per entry of its variants."""
    proof = PROOFS[row["id"]]
    if "variants" not in proof:
        return prove_one(row, proof, os.path.join(build, row["id"]))
    shutil.rmtree(os.path.join(build, row["id"]), ignore_errors=True)
    status = None
    for overrides in proof["variants"]:
        single = dict(proof, parameters=dict(proof["parameters"], **overrides))
        if "guarantee" in proof:
            single["guarantee"] = dict(proof["guarantee"],
                                       parameters=dict(proof["guarantee"]["parameters"], **overrides))
        name = "_".join("%s_%d" % (key.lower(), value) for key, value in sorted(overrides.items()))
        status = prove_one(row, single, os.path.join(build, row["id"], name))
        if not status.startswith("PASS"):
            return status
    sizes = " and ".join(",".join("%s=%d" % item for item in sorted(overrides.items()))
                         for overrides in proof["variants"])
    return status[:-1] + ", at %s)" % sizes


# A passed proof keeps its scripts and logs, and its copies of the sources and
# the solver's folders go. A failed one keeps them all, because the solver's
# folder holds the counterexample.
PROOF_OUTPUTS = ["gold", "gate", "proof.il", "proof", "guarantee"]


def prove_one(row, proof, folder):
    status = prove_copies(row, proof, folder)
    if status.startswith("PASS"):
        for name in PROOF_OUTPUTS:
            path = os.path.join(folder, name)
            if os.path.isdir(path):
                shutil.rmtree(path)
            elif os.path.exists(path):
                os.remove(path)
    return status


def prove_copies(row, proof, folder):
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(folder)
    prepare(row, folder)
    with open(os.path.join(folder, "differ.txt"), "w") as handle:
        handle.write("\n".join(proof["differ"]) + "\n")
    with open(os.path.join(folder, "join.ys"), "w") as handle:
        handle.write(script(proof, folder))

    log = os.path.join(folder, "join.log")
    with open(log, "w") as handle:
        joined = run_limited(["yosys", "-q", "-s", os.path.join(folder, "join.ys")], handle)
    if joined is None:
        return "FAIL (time-out after %d s, see %s)" % (PROOF_TIMEOUT, log)
    if "harness" not in proof:
        if joined != 0:
            return "FAIL (equivalence not shown, see %s)" % log
        return "PASS (equivalent, every matched signal by equivalence induction over %d cycles)" % (
            proof["depth"])
    if joined != 0:
        return "FAIL (the copies did not join, see %s)" % log
    verdict, log = run_sby(folder, "proof", proof["depth"],
                           ["read_rtlil proof.il", "prep -top harness"],
                           [os.path.join(folder, "proof.il")])
    if verdict != "PASS":
        return "FAIL (%s, see %s)" % (verdict, log)
    if "guarantee" in proof:
        verdict, log = check_guarantee(proof["guarantee"], folder)
        if verdict != "PASS":
            return "FAIL (guarantee %s, see %s)" % (verdict, log)
    claim = "equivalent under the harness's assumptions" if proof.get("assumes") else "equivalent"
    return "PASS (%s, k-induction to depth %d)" % (claim, proof["depth"])


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ids", nargs="*", default=sorted(PROOFS))
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "mutant-proofs"))
    parser.add_argument("--jobs", type=int, default=1)
    arguments = parser.parse_args()
    rows = {row["id"]: row for row in mutants.read_table()}
    build = os.path.abspath(arguments.build)

    def attempt(name):
        if name not in PROOFS or name not in rows:
            return "FAIL (no proof)", 0
        began = time.time()
        try:
            status = prove(rows[name], build)
        except SystemExit as stop:
            status = "FAIL (%s)" % stop.code
        return status, time.time() - began

    order = sorted(arguments.ids, key=lambda name: (
        PROOF_ORDER.index(name) if name in PROOF_ORDER else len(PROOF_ORDER), name))
    with ThreadPoolExecutor(max_workers=max(arguments.jobs, 1)) as pool:
        statuses = dict(zip(order, pool.map(attempt, order)))
    failed = False
    for name in arguments.ids:
        status, seconds = statuses[name]
        print("%s %s %s %.0f s" % (status.split(" ", 1)[0], name, status.split(" ", 1)[1], seconds))
        failed |= not status.startswith("PASS")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
