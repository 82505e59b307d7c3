#!/usr/bin/env bash
# One row of the mutant table (dv/mutants/mutants.tsv), run from the repository root by
# make mutants. Exports HEAD into OUT/<id> (git archive), keeps the original of the row's file
# under OUT/<id>/gold/, replaces the old text by the new one (the row fails unless the old text
# occurs exactly once in the file; a \n in the row's text is a line break), then runs the row's
# test target there with make -j1 under a wall-clock limit. Prints one line:
#   KILLED <id> (<the test's FAIL line>)      the test failed on the mutant, by its own check,
#                                             its cycle watchdog or a concurrent assertion
#   SURVIVED <id> (<the test's PASS line>)    the test passed; with a note "equivalent <eqy>",
#                                             eqy runs in OUT/<id> and an equivalence proof
#                                             gives EQUIVALENT <id>
#   ERROR <id> (<reason>)                     not applied, build error, a crash without a
#                                             failed assertion, or the wall-clock limit
# Usage: run_mutant.sh TABLE ID OUT TIMEOUT_S
set -u
table=$1
id=$2
out=$3
limit=$4
row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
if [ -z "$row" ]; then
  echo "ERROR $id (no row $id in $table)"
  exit 0
fi
IFS=$'\t' read -r _ file _ _ _ test old new note <<< "$row"
dir=$out/$id
rm -rf "$dir"
mkdir -p "$dir/gold/$(dirname "$file")" "$dir/build"
git archive HEAD | tar -x -C "$dir"
cp "$dir/$file" "$dir/gold/$file"
if [ -e build/venv ]; then
  ln -s "$(readlink -f build/venv)" "$dir/build/venv"
fi
if ! python3 - "$dir/$file" "$old" "$new" <<'EOF'; then
import sys
path, old, new = sys.argv[1:4]
# a row's text spans lines where it holds \n (a line alone is not unique in its file)
old = old.replace("\\n", "\n")
new = new.replace("\\n", "\n")
text = open(path).read()
n = text.count(old)
if n != 1:
    print(f"old text found {n} times in {path}")
    sys.exit(1)
open(path, "w").write(text.replace(old, new))
EOF
  echo "ERROR $id (not applied: old text not found exactly once)"
  exit 0
fi
# A fault that leaves a signal of its file unread is for the test to find, not for the lint:
# in the copy only, the unused-signal warnings of that one file are waived.
printf 'lint_off -rule UNUSEDSIGNAL -file "*%s"\n' "$file" >> "$dir/lint/verilator.vlt"
(cd "$dir" && timeout "$limit" make --no-print-directory -j1 "$test") > "$dir/make.log" 2>&1
status=$?
verdict=$(grep -E '^(PASS|FAIL) ' "$dir/$test" 2>/dev/null | tail -n 1)
# A run that stopped without a verdict: a concurrent assertion that failed is the test's FAIL
# (its first message, from the verdict or from the log it names); anything else is no kill.
assertion=""
if echo "$verdict" | grep -qE 'no verdict|no result'; then
  assertion=$(echo "$verdict" | grep -oE '%Error: [^ ]+: Assertion failed in [^ :]+')
  log=$(echo "$verdict" | sed -n 's/.*see \([^ )]*\)).*/\1/p')
  if [ -z "$assertion" ] && [ -n "$log" ] && [ -f "$dir/$log" ]; then
    assertion=$(grep -m 1 -oE '%Error: [^ ]+: Assertion failed in [^ :]+' "$dir/$log")
  fi
fi
if [ $status -eq 124 ]; then
  echo "ERROR $id (wall-clock limit of ${limit} s reached, see $dir/make.log)"
elif [ -z "$verdict" ]; then
  echo "ERROR $id (no result: build error, see $dir/make.log)"
elif [ -n "$assertion" ]; then
  echo "KILLED $id (FAIL by an assertion: $assertion)"
elif echo "$verdict" | grep -qE 'build failed|no verdict|no result|not measured'; then
  echo "ERROR $id ($verdict)"
elif [ "${verdict%% *}" = FAIL ]; then
  echo "KILLED $id ($verdict)"
elif [ "${note%% *}" = equivalent ]; then
  eqy_file=$(readlink -f "${note#equivalent }")
  if (cd "$dir" && timeout "$limit" eqy -f "$eqy_file" -d eqy) > "$dir/eqy.log" 2>&1 &&
    [ -e "$dir/eqy/PASS" ]; then
    echo "EQUIVALENT $id ($verdict; eqy proved the mutant equivalent)"
  else
    echo "SURVIVED $id ($verdict; eqy found no proof, see $dir/eqy.log)"
  fi
else
  echo "SURVIVED $id ($verdict)"
fi
