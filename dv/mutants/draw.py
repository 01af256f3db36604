#!/usr/bin/env python3
# =============================================================================
# draw.py : draw mutant lines with shuf and pick their faults
# =============================================================================

import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "table.tsv"
HEADER = "id\tunit\tfile\tline\tclass\told\tnew\ttest\twaiver\n"

# Share of the 30 faults per unit and the test that must catch them
SHARES = {
    "nt_tx":    (3, "top:test_loopback"),
    "nt_dec":   (2, "top:test_mlse"),
    "nt_rxfe":  (3, "top:test_random_ffe"),
    "nt_ffe":   (3, "top:test_random_ffe"),
    "nt_lbdfe": (3, "lbdfe:test_lbdfe"),
    "nt_mlse":  (3, "mlse:test_mlse_unit"),
    "nt_regs":  (3, "top:test_apb"),
    "nt_cdr":   (3, "cdr:test_cdr"),
    "nt_adapt": (3, "top:test_adapt"),
    "nt_seq":   (2, "top:test_seq"),
    "nt_mon":   (2, "top:test_prbs_checker"),
}

# Fixed operator list, tried in order; the first that applies is the fault
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r">=", "<"),
    (r"(?<![-<>=])>(?![>=])", "<"),
    (r"(?<![<=!])<(?![<=])", ">"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r">>>", ">>"),
    (r"~", ""),
    (r"!(?!=)", ""),
    (r" \^ ", " | "),
    (r" & ", " | "),
    (r" \| ", " & "),
]

CONTROL = re.compile(r"valid|ready|state|enable|_en\b|hold|commit|restore|seam|lock|rst|\bif\b|case|count|seed|carry")


def candidate_lines(unit):
    """Logic lines of a unit's files, before each file's assertion section."""
    files = [ROOT / "rtl" / f"{unit}.sv"] + sorted(
        path for path in (ROOT / "rtl").glob(f"{unit}_*.sv") if not path.stem.endswith("_pkg")
    )
    lines = []
    for path in files:
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            if "Assertions" in text:
                break
            code = text.split("//")[0]
            if not code.strip() or re.match(r"\s*(input|output|parameter|localparam|typedef|import|logic|`)", code):
                continue
            if fault(code) is None:
                continue
            kind = "control" if CONTROL.search(code) else "data"
            lines.append(f"{path.relative_to(ROOT)}:{number}:{kind}:{text.strip()}")
    return lines


def changed_lines(base):
    """(file, line) pairs added or changed in rtl/ since the revision base."""
    diff = subprocess.run(["git", "diff", "-U0", base, "--", "rtl"], cwd=ROOT,
                          capture_output=True, text=True, check=True).stdout
    changed = set()
    file_name = None
    for text in diff.splitlines():
        if text.startswith("+++ "):
            file_name = text[6:] if text.startswith("+++ b/") else None
        match = re.match(r"@@ -\S+ \+(\d+)(?:,(\d+))? @@", text)
        if match and file_name:
            start, count = int(match.group(1)), int(match.group(2) or "1")
            changed.update((file_name, start + k) for k in range(count))
    return changed


def draw_changed(base, count, units):
    """Add count rows per unit on lines changed since base (a feature draw)."""
    rows = [row.split("\t") for row in TABLE.read_text().splitlines()[1:]]
    next_id = max([int(row[0][1:]) for row in rows], default=0) + 1
    changed = changed_lines(base)
    with TABLE.open("a") as table:
        for unit in units:
            taken = {(row[2], row[5]) for row in rows if row[1] == unit}
            lines = [line for line in candidate_lines(unit)
                     if (line.split(":")[0], int(line.split(":")[1])) in changed
                     and (line.split(":")[0], line.split(":", 3)[3]) not in taken]
            control = [line for line in lines if ":control:" in line]
            data = [line for line in lines if ":data:" in line]
            seed = f"{unit}-{base}"
            picked = shuf(control, (count + 1) // 2, seed) + shuf(data, count // 2, seed)
            for entry in picked:
                file_name, number, kind, _ = entry.split(":", 3)
                text = (ROOT / file_name).read_text().splitlines()[int(number) - 1]
                code, _, comment = text.partition("//")
                new = fault(code) + (("//" + comment) if comment else "")
                table.write(f"M{next_id:02d}\t{unit}\t{file_name}\t{number}\t{kind}\t"
                            f"{text.strip()}\t{new.strip()}\t{SHARES[unit][1]}\t\n")
                next_id += 1
    print(f"draw: table has {len(TABLE.read_text().splitlines()) - 1} rows")


def fault(code):
    for pattern, replacement in OPERATORS:
        if re.search(pattern, code):
            return re.sub(pattern, replacement, code, count=1)
    return None


def shuf(lines, count, seed):
    if count == 0 or not lines:
        return []
    source = subprocess.run(
        ["bash", "-c", f"shuf -n {count} --random-source=<(yes {seed})"],
        input="\n".join(lines) + "\n", capture_output=True, text=True, check=True,
    )
    return source.stdout.splitlines()


def main():
    if sys.argv[1:2] == ["--changed"]:
        draw_changed(sys.argv[2], int(sys.argv[3]), sys.argv[4:])
        return
    units = sys.argv[1:]
    if not TABLE.exists():
        TABLE.write_text(HEADER)
    rows = [row.split("\t") for row in TABLE.read_text().splitlines()[1:]]
    next_id = max([int(row[0][1:]) for row in rows], default=0) + 1
    with TABLE.open("a") as table:
        for unit in units:
            held = [row for row in rows if row[1] == unit]
            count, test = SHARES[unit]
            if len(held) >= count:
                print(f"draw: {unit} already drawn")
                continue
            # A unit whose rows left the table draws only the missing ones,
            # of the missing class, from lines it has not drawn before
            taken = {(row[2], row[5]) for row in held}
            lines = [line for line in candidate_lines(unit)
                     if (line.split(":")[0], line.split(":", 3)[3]) not in taken]
            control = [line for line in lines if ":control:" in line]
            data = [line for line in lines if ":data:" in line]
            want_control = (count + 1) // 2 - sum(row[4] == "control" for row in held)
            want_data = count // 2 - sum(row[4] == "data" for row in held)
            seed = unit + ("" if not held else f"-{len(rows)}")
            picked = shuf(control, max(want_control, 0), seed) + shuf(data, max(want_data, 0), seed)
            for entry in picked:
                file_name, number, kind, _ = entry.split(":", 3)
                text = (ROOT / file_name).read_text().splitlines()[int(number) - 1]
                code, _, comment = text.partition("//")
                new = fault(code) + (("//" + comment) if comment else "")
                table.write(f"M{next_id:02d}\t{unit}\t{file_name}\t{number}\t{kind}\t"
                            f"{text.strip()}\t{new.strip()}\t{test}\t\n")
                next_id += 1
    print(f"draw: table has {len(TABLE.read_text().splitlines()) - 1} rows")


if __name__ == "__main__":
    main()
