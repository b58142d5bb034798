"""Draw RTL lines for mutants with shuf and add them to the mutant table.

Usage: draw.py COUNT FILE [FILE ...]
Half of the drawn lines are control logic and half datapath. Existing rows are never changed.
"""

import re
import subprocess
import sys
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).with_name("mutants.tsv")

# Fixed operator list: pattern, replacement, name
OPERATORS = [
    (r"==", "!=", "eq-to-ne"),
    (r"!=", "==", "ne-to-eq"),
    (r" && ", " || ", "and-to-or"),
    (r" \|\| ", " && ", "or-to-and"),
    (r" >= ", " > ", "ge-to-gt"),
    (r" > ", " >= ", "gt-to-ge"),
    (r" < ", " <= ", "lt-to-le"),
    (r" \+ ", " - ", "add-to-sub"),
    (r" - ", " + ", "sub-to-add"),
    (r"1'b1", "1'b0", "one-to-zero"),
    (r"1'b0", "1'b1", "zero-to-one"),
    (r"!(?!=)", "", "drop-not"),
    (r"~", "", "drop-invert"),
    (r" & ", " | ", "bitand-to-bitor"),
    (r" \| ", " & ", "bitor-to-bitand"),
    (r">>>", ">>", "arith-to-logic-shift"),
]

# Unit test that answers for each RTL file, by file name prefix
TESTS = [
    ("rtl/units/gmd_job_", "dv/unit/job_ctrl"),
    ("rtl/units/gmd_apb_regs", "dv/unit/job_ctrl"),
    ("rtl/units/gmd_chan_", "dv/unit/ingest"),
    ("rtl/units/gmd_rsqrt", "dv/unit/ingest"),
    ("rtl/units/gmd_gram_", "dv/unit/gram"),
    ("rtl/units/inverter/gmd_ldl_", "dv/unit/ldl_core"),
    ("rtl/units/inverter/gmd_recip", "dv/unit/ldl_core"),
    ("rtl/units/inverter/gmd_inv_post", "dv/unit/inv_post"),
    ("rtl/units/inverter/gmd_inv_drsd_pack", "dv/unit/inv_pack"),
    ("rtl/units/inverter/gmd_sort_net", "dv/unit/inv_post"),
    ("rtl/units/inverter/gmd_inv", "dv/unit/inverter"),
    ("rtl/units/inverter/gmd_cmat_", "dv/unit/inverter"),
    ("rtl/units/gmd_state_mem", "dv/unit/state_mem"),
    ("rtl/units/gmd_det_seq", "dv/unit/det_seq"),
    ("rtl/units/gmd_det_prior", "dv/unit/det_seq"),
    ("rtl/units/gmd_llr_", "dv/unit/llr_assembler"),
    ("rtl/units/gmd_linear_det", "dv/unit/linear_det"),
    ("rtl/units/gmd_lindet_", "dv/unit/linear_det"),
    ("rtl/units/gmd_soft_", "dv/unit/soft_sym"),
    ("rtl/units/gmd_demap", "dv/unit/demapper"),
    ("rtl/units/drsd/gmd_perm_chol", "dv/unit/perm_chol"),
    ("rtl/units/drsd/gmd_drsd_front", "dv/unit/drsd_front"),
    ("rtl/units/drsd/gmd_cand_gen", "dv/unit/cand_gen"),
    ("rtl/units/drsd/gmd_cand_pair", "dv/unit/cand_gen"),
    ("rtl/units/drsd/gmd_sic_", "dv/unit/sic"),
    ("rtl/units/drsd/gmd_min_tracker", "dv/unit/min_tracker"),
]


def test_for(path):
    return next((test for prefix, test in TESTS if path.startswith(prefix)), "")


CONTROL_WORDS = re.compile(
    r"valid|ready|state|count|ptr|level|last|first|abort|bank|credit|err|busy|start|done|"
    r"full|empty|push|pop|take|drain|squash|retire|release|hit|miss|phase|slot|half|irq|status",
    re.IGNORECASE)
SKIP = re.compile(r"^\s*(//|import|input|output|logic|localparam|parameter|typedef|module|end|"
                  r"`|assert|assume|cover|\w+\s*:\s*(assert|assume|cover))")


def candidates(path):
    rows = []
    for number, text in enumerate((REPO / path).read_text().splitlines(), start=1):
        code = text.split("//")[0]
        if not code.strip() or SKIP.match(code):
            continue
        names = [name for pattern, _, name in OPERATORS if re.search(pattern, code)]
        if names:
            kind = "control" if CONTROL_WORDS.search(code) else "data"
            rows.append((path, number, kind, text, names))
    return rows


def shuf(lines, count):
    if not lines or count <= 0:
        return []
    result = subprocess.run(["shuf", "-n", str(count)], input="\n".join(lines) + "\n",
                            capture_output=True, text=True, check=True)
    return result.stdout.splitlines()


def main():
    count = int(sys.argv[1])
    files = sys.argv[2:]
    pool = [row for path in files for row in candidates(path)]
    keyed = {f"{row[0]}:{row[1]}": row for row in pool}
    existing = TABLE.read_text().splitlines() if TABLE.exists() else []
    taken = {"\t".join(line.split("\t")[1:3]) for line in existing[1:] if line and not line.startswith("#")}
    # Rows whose line is gone leave the table, so the next id follows the largest one.
    next_id = 1 + max((int(line.split("\t")[0]) for line in existing if line and line[0].isdigit()),
                      default=0)
    out = []
    for kind, share in (("control", count - count // 2), ("data", count // 2)):
        keys = [key for key, row in keyed.items() if row[2] == kind
                and "\t".join(key.rsplit(":", 1)) not in taken]
        for key in shuf(keys, share):
            path, number, kind, text, names = keyed[key]
            name = shuf(names, 1)[0]
            pattern, replacement, _ = next(op for op in OPERATORS if op[2] == name)
            code, _, comment = text.partition("//")
            new = re.sub(pattern, replacement, code, count=1) + (("//" + comment) if comment else "")
            out.append([str(next_id), path, str(number), kind, name, text.strip(), new.strip(),
                        test_for(path), "no"])
            next_id += 1
    if not existing:
        existing = [
            "# Deliberate test bugs: each row is applied to a copy of rtl/ and run against its test.",
            "\t".join(["id", "file", "line", "class", "operator", "old", "new", "test", "ci"]),
        ]
    TABLE.write_text("\n".join(existing + ["\t".join(row) for row in out]) + "\n")
    print(f"drew {len(out)} lines into {TABLE.relative_to(REPO)}")


if __name__ == "__main__":
    main()
