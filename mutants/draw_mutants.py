#!/usr/bin/env python3
"""Draw one-line RTL faults into the mutant table.

Lines are drawn with shuf from a fixed random source, half from control logic,
and each line gets the first operator of the fixed list that applies to it.
Rows already in the table are kept; a unit is drawn only once. A unit with a
base commit draws only from the lines its files added or changed since it.
"""

import argparse
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))

# unit: (files, faults, control faults, test that must catch them[, base commit])
UNITS = {
    "csr": (["rtl/fmp_csr.v", "rtl/fmp_csr_shadow.v", "rtl/fmp_csr_status.v", "rtl/fmp_csr_config.v"],
            4, 2, "unit:csr.large"),
    "phyupd": (["rtl/fmp_phyupd.v"], 4, 2, "unit:phyupd.large"),
    "latency_timers": (["rtl/fmp_latency_timers.v"], 4, 2,
                       "unit:arbiter_legal.large+unit:arbiter_stall.large"),
    "upd_arbiter": (["rtl/fmp_upd_policy.v", "rtl/fmp_upd_arbiter.v"], 5, 3,
                    "unit:arbiter_legal.large+unit:arbiter_rude.large+unit:arbiter_claims.large"),
    "code_file": (["rtl/fmp_code_file.v", "rtl/fmp_code_stream.v", "rtl/fmp_delta_queue.v"], 5, 2,
                  "unit:code_file.large"),
    "cmd_inject": (["rtl/fmp_cmd_inject.v", "rtl/fmp_seq_player.v", "rtl/fmp_read_tags.v"], 4, 2,
                   "unit:cmd_inject.large"),
    "rdc_tracker": (["rtl/fmp_rdc_tracker.v", "rtl/fmp_rdc_sample.v"], 4, 2, "unit:rdc_tracker.large"),
    "ctrlupd": (["rtl/fmp_ctrlupd.v"], 4, 2,
                "top:lp_ctrlupd_work.large+top:lp_ctrlupd_protocol.large+top:lp_ctrlupd_phyupd_collision.large"),
    "lp_freq": (["rtl/fmp_lp_freq.v", "rtl/fmp_lp_admit.v", "rtl/fmp_lp_handshake.v", "rtl/fmp_lp_clock_enables.v"],
                4, 2,
                "unit:lp_freq.large+top:lp_handshake.large+top:lp_r3_freq_order.large"
                "+top:lp_selfrefresh_gating.large+top:lp_case4_untrained_fsp.large"),
    "osc_tracker": (["rtl/fmp_osc_tracker.v", "rtl/fmp_osc_meas.v", "rtl/fmp_osc_recip.v",
                     "rtl/fmp_osc_filter.v", "rtl/fmp_osc_need.v"], 4, 2,
                    "unit:osc_tracker.large+top:osc_predict.large"),
    "train_seq": (["rtl/fmp_train_seq.v", "rtl/fmp_train_ctrl.v", "rtl/fmp_train_word.v",
                   "rtl/fmp_train_eval.v", "rtl/fmp_train_cost.v", "rtl/fmp_train_results.v"], 4, 2,
                  "unit:train_seq.large+top:train_read_2d.large+top:train_write_2d.large"),
    "vref_tracker": (["rtl/fmp_vref_tracker.v", "rtl/fmp_vref_sample.v", "rtl/fmp_vref_hold.v"], 4, 2,
                     "unit:vref_tracker.large+unit:vref_hold.large+top:vref_hold_served.large"
                     "+top:vref_accuracy.large"),
    "osc_lv": (["rtl/fmp_osc_tracker.v", "rtl/fmp_osc_filter.v", "rtl/fmp_csr_shadow.v"], 5, 3,
               "unit:osc_tracker.large+unit:csr.large+top:lv_freq_banks.large+top:lv_commit_no_drift.large",
               "0884ab759f049886d9cf28fb7bf128b1c7ea5696"),
    "ca_code": (["rtl/fmp_code_file.v", "rtl/fmp_code_stream.v", "rtl/fmp_delta_queue.v", "rtl/fmp_train_guard.v"],
                5, 3, "unit:code_file_ca.large+unit:code_file.large+top:ca_apb_words.large"
                "+top:ca_dirty_selfrefresh.large",
                "0e0358f704cf22aa8501cac75e4deee9592f5ef6"),
    "ca_arb": (["rtl/fmp_latency_timers.v", "rtl/fmp_upd_policy.v", "rtl/fmp_upd_arbiter.v", "rtl/fmp_lp_freq.v"],
               5, 3, "unit:arbiter_ca.large+unit:arbiter_ca_rude.large+unit:arbiter_ca_claims.large"
               "+unit:arbiter_ca_neglimit.large+unit:lp_freq_ca.large+unit:latency_timers.large"
               "+top:ca_upd_latency.large",
               "0e0358f704cf22aa8501cac75e4deee9592f5ef6"),
    "ca_train": (["rtl/fmp_train_seq.v", "rtl/fmp_train_ctrl.v", "rtl/fmp_train_word.v", "rtl/fmp_train_eval.v",
                  "rtl/fmp_train_cost.v", "rtl/fmp_train_wait.v"], 4, 2,
                 "unit:train_seq.large+top:ca_init_program.large+top:ca_track_ramp.large",
                 "0e0358f704cf22aa8501cac75e4deee9592f5ef6"),
    "retrain": (["rtl/fmp_retrain.v", "rtl/fmp_csr.v", "rtl/fmp_csr_status.v", "rtl/fmp_csr_config.v",
                 "rtl/fmp_csr_shadow.v", "rtl/fmp_osc_tracker.v"], 6, 3,
                "unit:retrain.large+unit:csr.large+top:ca_track_ramp.large+top:ca_strikes.large"
                "+top:ca_scale_commit.large+top:ca_fw_start.large",
                "0e0358f704cf22aa8501cac75e4deee9592f5ef6"),
}

# fixed operator list, tried in this order
OPERATORS = [
    ("eq-ne", r"==", "!="),
    ("ne-eq", r"!=", "=="),
    ("and-or", r"&&", "||"),
    ("or-and", r"\|\|", "&&"),
    ("band-bor", r"(?<=\s)&(?=\s)", "|"),
    ("bor-band", r"(?<=\s)\|(?=\s)", "&"),
    ("ge-gt", r"(?<=\s)>=(?=\s)", ">"),
    ("gt-ge", r"(?<=\s)>(?=\s)", ">="),
    ("lt-le", r"(?<=\s)<(?=\s)", "<="),
    ("add-sub", r"(?<=\s)\+(?=\s)", "-"),
    ("sub-add", r"(?<=\s)-(?=\s)", "+"),
    ("one-zero", r"1'b1", "1'b0"),
    ("zero-one", r"1'b0", "1'b1"),
    ("drop-not", r"!(?=[\w(])", ""),
    ("drop-invert", r"~(?=[\w(])", ""),
]

CONTROL_WORDS = re.compile(
    r"if \(|_state|valid|ready|_req|_ack|busy|done|start|grant|owner|release|close|_open|timeout|error|err_")
SKIP = re.compile(
    r"^\s*(//|input|output|inout|wire\b|reg\b|localparam|parameter|`|module|endmodule|assert|assume|cover|"
    r"integer|genvar|for \(|\.[a-z_0-9]+\()")


def changed_lines(path, base):
    """Line numbers of the working file that were added or changed since base."""
    result = subprocess.run(["git", "diff", "--no-color", "--unified=0", base, "--", path], cwd=ROOT,
                            stdout=subprocess.PIPE, text=True, check=True)
    numbers = set()
    for line in result.stdout.splitlines():
        match = re.match(r"@@ -\S+ \+(\d+)(?:,(\d+))? @@", line)
        if match:
            first = int(match.group(1))
            count = 1 if match.group(2) is None else int(match.group(2))
            numbers.update(range(first, first + count))
    return numbers


def candidates(path, lines=None):
    rows = []
    with open(os.path.join(ROOT, path)) as handle:
        for number, line in enumerate(handle, 1):
            text = line.rstrip("\n")
            if lines is not None and number not in lines:
                continue
            if not text.strip() or SKIP.search(text):
                continue
            code = text.split("//", 1)[0]
            for name, pattern, replacement in OPERATORS:
                match = re.search(pattern, code)
                if match:
                    new = code[:match.start()] + replacement + code[match.end():]
                    kind = "control" if CONTROL_WORDS.search(code) else "data"
                    rows.append((path, number, name, code, new, kind))
                    break
    return rows


def shuffled(items, count, seed):
    if count == 0 or not items:
        return []
    source = os.path.join(ROOT, "mutants", "random_source")
    with open(source, "wb") as handle:
        handle.write((seed * 4096).encode())
    lines = "\n".join(str(index) for index in range(len(items))) + "\n"
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                            input=lines, stdout=subprocess.PIPE, text=True, check=True)
    os.remove(source)
    return [items[int(word)] for word in result.stdout.split()]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--units", default=",".join(UNITS))
    parser.add_argument("--seed", default="formia-phy mutants")
    parser.add_argument("--changed-since", metavar="COMMIT",
                        help="draw only from lines changed since COMMIT (default: the unit's own base, if any)")
    args = parser.parse_args()

    table = os.path.join(ROOT, args.table)
    existing = []
    if os.path.exists(table):
        with open(table) as handle:
            existing = [line.rstrip("\n") for line in handle]
    drawn_units = {line.split("\t")[1] for line in existing if line and not line.startswith("#")}
    # numbers are never reused, also when a row has left the table with its line
    next_id = 1 + max([int(line.split("\t")[0][1:]) for line in existing if line and not line.startswith("#")],
                      default=0)

    added = []
    for unit in args.units.split(","):
        if unit in drawn_units:
            print(f"{unit}: already drawn, kept")
            continue
        files, total, control, test = UNITS[unit][:4]
        base = args.changed_since or (UNITS[unit][4] if len(UNITS[unit]) > 4 else None)
        pool = []
        for path in files:
            if not os.path.exists(os.path.join(ROOT, path)):
                sys.exit(f"{path} does not exist")
            pool += candidates(path, changed_lines(path, base) if base else None)
        if base:
            added.append(f"# {unit}: lines changed since {base}")
        control_pool = [row for row in pool if row[5] == "control"]
        data_pool = [row for row in pool if row[5] == "data"]
        picked = shuffled(control_pool, control, args.seed + unit + "control")
        picked += shuffled(data_pool, total - control, args.seed + unit + "data")
        for path, number, name, old, new, kind in picked:
            added.append("\t".join([f"M{next_id:02d}", unit, path, str(number), kind, name,
                                    old.strip(), new.strip(), test]))
            next_id += 1

    with open(table, "w") as handle:
        if not existing:
            handle.write("# Deliberate test bugs: each row plants one fault in a copy of the RTL, never in the\n")
            handle.write("# product, and names the test that must catch it. Drawn by mutants/draw_mutants.py.\n")
            handle.write("# id\tunit\tfile\tline\tclass\toperator\told text\tnew text\ttest\n")
        for line in existing:
            handle.write(line + "\n")
        for line in added:
            handle.write(line + "\n")
    print(f"{sum(1 for line in added if not line.startswith('#'))} rows added to {args.table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
