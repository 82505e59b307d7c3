#!/usr/bin/env bash
# Line and branch coverage of the RTL. Merges the coverage files of the runs with
# verilator_coverage (--write), keeps the points of --coverage-line in files under rtl/ (test
# bench files are left out): "line" points are basic blocks, "branch" points are the arms of an
# if or case. A point counts once per source position (file, line, column, kind), hit when any
# instance in any run hit it. Points that match an exclusion ("<file glob>:<line glob> <reason>"
# in the exclusions file, default dv/scripts/coverage_exclusions.txt; covergroup patterns there
# have no "/" and are left to coverage_report.sh) are left out and listed with their reason.
# Prints lines and branches per unit (rtl/<unit>/) and in total, and writes the points never hit
# to <merged>.missed. Exit status 1 when the total of lines or of branches is under the minimum
# (-m, default 90), when a section has no point, when an exclusion has no reason, or when
# verilator_coverage fails.
# Usage: coverage_lines.sh [-m MIN_PCT] [-x EXCLUSIONS] MERGED.dat FILE.dat...
set -u
min=90
exclusions=dv/scripts/coverage_exclusions.txt
while [ $# -gt 0 ]; do
  case "$1" in
    -m) min=$2; shift 2 ;;
    -x) exclusions=$2; shift 2 ;;
    *) break ;;
  esac
done
merged=${1:-}
shift || true
if [ -z "$merged" ] || [ $# -eq 0 ]; then
  echo "coverage_lines: no coverage files (make coverage builds and runs with COVERAGE=line)" >&2
  exit 1
fi
if ! verilator_coverage --write "$merged" "$@"; then
  echo "coverage_lines: verilator_coverage failed" >&2
  exit 1
fi
python3 - "$merged" "$exclusions" "$min" <<'EOF'
import fnmatch, os, re, sys
merged, excl_file, min_pct = sys.argv[1], sys.argv[2], float(sys.argv[3])
rules = []
bad = 0
if os.path.exists(excl_file):
    for raw in open(excl_file):
        line = raw.strip()
        if not line or line.startswith("#") or "/" not in line.split()[0]:
            continue
        parts = line.split(None, 1)
        if len(parts) < 2:
            print(f"coverage_lines: exclusion without a reason: {line}")
            bad = 1
            continue
        rules.append((parts[0], parts[1]))
points = {}
rec = re.compile(r"^C '(.*)' (\d+)$")
for raw in open(merged, encoding="latin-1"):
    m = rec.match(raw.rstrip("\n"))
    if not m:
        continue
    keys = dict(kv.split("\002", 1) for kv in m.group(1).split("\001") if "\002" in kv)
    kind = keys.get("t")
    f = os.path.normpath(keys.get("f", ""))
    if kind not in ("line", "branch") or not f.startswith("rtl/"):
        continue
    key = (f, int(keys.get("l", "0")), keys.get("n", ""), kind, keys.get("o", ""))
    points[key] = points.get(key, 0) + int(m.group(2))
units = {}
excluded = []
missed = []
for (f, l, n, kind, o), count in sorted(points.items()):
    reason = next((r for p, r in rules if fnmatch.fnmatch(f"{f}:{l}", p)), None)
    if reason is not None:
        excluded.append(f"  {f}:{l} {kind} {o} ({count} hits): {reason}")
        continue
    unit = f.split("/")[1] if f.count("/") > 1 else "top"
    u = units.setdefault(unit, {"line": [0, 0], "branch": [0, 0]})
    u[kind][0] += count > 0
    u[kind][1] += 1
    if count == 0:
        missed.append(f"{f}:{l}:{n} {kind} {o}")
def pct(h, t):
    return 100.0 * h / t if t else 0.0
print(f"{'unit':<10} {'lines hit/total':>18} {'%':>6} {'branches hit/total':>20} {'%':>6}")
tot = {"line": [0, 0], "branch": [0, 0]}
for unit in sorted(units):
    u = units[unit]
    for k in tot:
        tot[k][0] += u[k][0]
        tot[k][1] += u[k][1]
    print(f"{unit:<10} {u['line'][0]:>8}/{u['line'][1]:<9} {pct(*u['line']):6.1f} "
          f"{u['branch'][0]:>9}/{u['branch'][1]:<10} {pct(*u['branch']):6.1f}")
print(f"{'total':<10} {tot['line'][0]:>8}/{tot['line'][1]:<9} {pct(*tot['line']):6.1f} "
      f"{tot['branch'][0]:>9}/{tot['branch'][1]:<10} {pct(*tot['branch']):6.1f}")
print(f"excluded with a reason ({len(excluded)}):")
print("\n".join(excluded))
with open(merged + ".missed", "w") as out:
    out.write("\n".join(missed) + "\n")
print(f"points never hit: {len(missed)} (listed in {merged}.missed)")
for k, name in (("line", "lines"), ("branch", "branches")):
    if tot[k][1] == 0:
        print(f"coverage_lines: no {name} section (no --coverage-line points under rtl/)")
        bad = 1
    elif pct(*tot[k]) < min_pct:
        print(f"coverage_lines: {name} {pct(*tot[k]):.1f}% under {min_pct:g}%")
        bad = 1
sys.exit(bad)
EOF
