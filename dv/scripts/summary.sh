#!/usr/bin/env bash
# Summarizes test result files: each holds one line, "PASS <name>" or "FAIL <name> ...".
# A missing or unparsable result file counts as a failure. Failures that an entry of the
# known-failing file covers (doc/known-issues.rst gives the reason) are printed and counted but
# do not fail the run; any other failure does. Usage: summary.sh [-s SEED] KNOWN RESULT...
# An entry is the first word of a non-comment line of KNOWN: name, name@cfg or name@cfg:seed.
# name is the result file's base name; cfg, when given, must be a folder of the result file's
# path (build/test/top/<cfg>/...); seed, when given, must equal SEED (the run's TB_SEED). An
# entry without cfg covers every configuration, one without seed every seed. A line whose first
# word is not of that form fails the run (it would cover nothing).
seed=""
if [ "$1" = "-s" ]; then
  seed=$2
  shift 2
fi
known_file=$1
shift
if [ ! -r "$known_file" ]; then
  echo "FAILURE: known-failing file $known_file not readable"
  exit 1
fi
entry_re='^[A-Za-z0-9_.-]+(@[A-Za-z0-9_]+(:[0-9]+)?)?$'
entries=()
bad=0
while read -r first _; do
  case "$first" in
    "" | "#"*) continue ;;
  esac
  if [[ "$first" =~ $entry_re ]]; then
    entries+=("$first")
  else
    echo "FAILURE: $known_file: entry '$first' is not name, name@cfg or name@cfg:seed"
    bad=$((bad + 1))
  fi
done < "$known_file"

# Whether an entry covers the result file $1 (base name $2).
covered() {
  local e name cfg eseed
  for e in "${entries[@]}"; do
    name=${e%%@*}
    [ "$name" = "$2" ] || continue
    if [ "$e" = "$name" ]; then
      return 0
    fi
    cfg=${e#*@}
    eseed=""
    if [ "${cfg#*:}" != "$cfg" ]; then
      eseed=${cfg#*:}
      cfg=${cfg%%:*}
    fi
    case "/$1" in
      */"$cfg"/*) ;;
      *) continue ;;
    esac
    if [ -z "$eseed" ] || [ "$eseed" = "$seed" ]; then
      return 0
    fi
  done
  return 1
}

passed=0
failed=0
unexpected=0
for result in "$@"; do
  name=$(basename "$result" .result)
  line=$(head -n 1 "$result" 2> /dev/null)
  case "$line" in
    "PASS "*) passed=$((passed + 1)) ;;
    *)
      failed=$((failed + 1))
      [ -n "$line" ] || line="FAIL $name (no result: the test did not run or crashed)"
      if covered "$result" "$name"; then
        echo "known failure: $result: $line"
      else
        echo "FAILURE: $result: $line"
        unexpected=$((unexpected + 1))
      fi
      ;;
  esac
done
echo "$passed passed, $failed failed"
[ "$unexpected" -eq 0 ] && [ "$bad" -eq 0 ]
