#!/usr/bin/env bash
# Functional coverage report of the top-level test bench. Merges the coverage files of the runs
# with verilator_coverage (--write), then prints every covergroup bin of the merged file with its
# hit count, one line each ("<count> <covergroup>.<coverpoint>.<bin>"), the bins never hit that
# are not excluded, and the excluded bins that were never hit with their reason. Exclusions are
# lines "<glob pattern of covergroup.coverpoint.bin> <reason>" in the exclusions file (default
# dv/scripts/coverage_exclusions.txt). The test plan's bins are part of the coverage target: the
# last line says whether every bin was hit or excluded (a miss is a listed known issue, not an
# exit status). Exit status 1 when an exclusion has no reason, when no coverage file is given,
# when the merged file holds no covergroup bin, or when verilator_coverage fails.
# Usage: coverage_report.sh [-x EXCLUSIONS] MERGED.dat FILE.dat...
set -u
exclusions=dv/scripts/coverage_exclusions.txt
if [ "${1:-}" = "-x" ]; then
  exclusions=$2
  shift 2
fi
merged=${1:-}
shift || true
if [ -z "$merged" ] || [ $# -eq 0 ]; then
  echo "coverage_report: no coverage files (build and run with COVERAGE=1)" >&2
  exit 1
fi
if ! verilator_coverage --write "$merged" "$@"; then
  echo "coverage_report: verilator_coverage failed" >&2
  exit 1
fi
# Records look like: C '<\001key\002value ...>' count; the h key names the bin.
points=$(tr '\001\002' '|=' < "$merged" | awk '
  /^C / && /\|t=covergroup\|/ {
    count = $NF
    match($0, /\|h=[^|'"'"']*/)
    name = substr($0, RSTART + 3, RLENGTH - 3)
    sub(/^__vlAnonCG_/, "", name)
    print count, name
  }' | sort -k2)
if [ -z "$points" ]; then
  echo "coverage_report: no covergroup bins in $merged" >&2
  exit 1
fi
total=0
hit=0
excluded=0
unhit_list=""
excl_list=""
while read -r count name; do
  total=$((total + 1))
  printf '%10d %s\n' "$count" "$name"
  if [ "$count" -gt 0 ]; then
    hit=$((hit + 1))
    continue
  fi
  reason=""
  if [ -f "$exclusions" ]; then
    while read -r pattern why; do
      case "$pattern" in "" | "#"*) continue ;; esac
      if [ -z "$why" ]; then
        echo "coverage_report: exclusion without a reason: $pattern" >&2
        exit 1
      fi
      # shellcheck disable=SC2053
      if [[ $name == $pattern ]]; then
        reason=$why
        break
      fi
    done < "$exclusions"
  fi
  if [ -n "$reason" ]; then
    excluded=$((excluded + 1))
    excl_list+="  $name: $reason"$'\n'
  else
    unhit_list+="  $name"$'\n'
  fi
done <<< "$points"
echo
echo "never hit, excluded with a reason ($excluded):"
printf '%s' "$excl_list"
echo "never hit, not excluded ($((total - hit - excluded))):"
printf '%s' "$unhit_list"
echo "covergroup bins: $total, hit $hit, excluded $excluded, not hit $((total - hit - excluded))"
# The test plan's bins are counted against their target (every bin hit or excluded with a
# reason), but a miss does not stop the run: it is printed as a failed target and listed in
# doc/known-issues.rst until every bin is hit or truly excluded.
if [ $((total - hit - excluded)) -ne 0 ]; then
  echo "covergroup_bins_target: FAIL, $((total - hit - excluded)) bins never hit and not excluded"
else
  echo "covergroup_bins_target: PASS"
fi
