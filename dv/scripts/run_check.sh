#!/usr/bin/env bash
# Runs one check and records PASS or FAIL, or sums the recorded results.
#
#   run_check.sh [--files LIST]... [--expect] [--timeout S] GROUP NAME -- COMMAND...
#   run_check.sh --sum GROUP...
#
# A check passes only when its command exits 0. With --expect the command is
# a test and must also print the line "PASS NAME" and no line "FAIL NAME".
# --files fails the check before it starts if a file named in LIST is missing.

set -u

check_dir=${CHECK_DIR:-build/flow/checks}

# sum of recorded results
# A failing check named in the known-failures list is reported on its own
# line and left out of the failed count; the README's known issues give the
# reason.
known_list=$(dirname "$0")/../known_failures.txt
if [[ ${1:-} == --sum ]]; then
  shift
  passed=0
  failed=0
  known=()
  for group in "$@"; do
    for result in "$check_dir/$group"/*.result; do
      [[ -e $result ]] || continue
      name=$(basename "$result" .result)
      if [[ $(<"$result") == PASS ]]; then
        passed=$((passed + 1))
      elif [[ -f $known_list ]] && grep -qE "^$name([[:space:]]|$)" "$known_list"; then
        known+=("$name")
      else
        failed=$((failed + 1))
      fi
    done
  done
  if [[ ${#known[@]} -gt 0 ]]; then
    echo "known failures, listed in dv/known_failures.txt: ${known[*]}"
  fi
  echo "$passed passed, $failed failed"
  [[ $failed -eq 0 && $passed -gt 0 ]]
  exit
fi

lists=()
expect=0
limit=${CHECK_TIMEOUT:-3600}
while [[ $# -gt 0 ]]; do
  case $1 in
    --files) lists+=("$2"); shift 2 ;;
    --expect) expect=1; shift ;;
    --timeout) limit=$2; shift 2 ;;
    *) break ;;
  esac
done
if [[ $# -lt 4 || $3 != -- ]]; then
  echo "usage: run_check.sh [--files LIST] [--expect] [--timeout S] GROUP NAME -- COMMAND..." >&2
  exit 2
fi
group=$1
name=$2
shift 3

mkdir -p "$check_dir/$group"
log=$check_dir/$group/$name.log
result=$check_dir/$group/$name.result
rm -f "$result"

# files named by each list, relative to the list
missing=0
{
  for list in "${lists[@]+"${lists[@]}"}"; do
    if [[ ! -f $list ]]; then
      echo "missing file list $list"
      missing=1
      continue
    fi
    base=$(dirname "$list")
    while read -r entry _; do
      case $entry in
        '' | //* | +* | -*) continue ;;
      esac
      if [[ ! -f $base/$entry ]]; then
        echo "missing $base/$entry (listed in $list)"
        missing=1
      fi
    done <"$list"
  done
} >"$log"

status=1
if [[ $missing -eq 0 ]]; then
  timeout --kill-after=30 "$limit" "$@" >>"$log" 2>&1
  status=$?
  [[ $status -eq 124 || $status -eq 137 ]] && echo "timed out after $limit s" >>"$log"
fi

verdict=FAIL
if [[ $status -eq 0 ]]; then
  verdict=PASS
  if [[ $expect -eq 1 ]]; then
    grep -qx "PASS $name" "$log" || verdict=FAIL
    grep -qx "FAIL $name" "$log" && verdict=FAIL
  fi
fi
echo "$verdict" >"$result"

if [[ $verdict == PASS ]]; then
  echo "PASS $name"
else
  printf 'FAIL %s\n%s\n    (log %s)\n' "$name" "$(tail -n 15 "$log" | sed 's/^/    /')" "$log"
fi

# inside a group run the summary decides, so the check itself does not stop make
[[ $verdict == PASS || -n ${CHECK_KEEP_GOING:-} ]]
