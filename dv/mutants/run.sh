#!/usr/bin/env bash
set -euo pipefail

root="$(cd "$(dirname "$0")/../.." && pwd)"
table="${MUTANT_TABLE:-$root/dv/mutants/mutants.tsv}"
work="$root/build/mutants"
timeout_seconds="${MUTANT_TIMEOUT:-900}"

if [ $# -eq 0 ]; then
  echo "usage: $0 all | ID..." >&2
  exit 2
fi
if [ ! -f "$table" ]; then
  echo "no mutant table: $table" >&2
  exit 1
fi
mkdir -p "$work"
results="$work/results.tsv"
: > "$results"

# One mutant: copy the tree, change one line, run the named test in the copy.
run_one() {
  local id="$1" file="$2" line="$3" old="$4" new="$5" test="$6" waiver="$7"
  local copy="$work/$id"
  local verdict

  rm -rf "$copy"
  mkdir -p "$copy"
  tar -C "$root" --exclude=./build --exclude=./.git -cf - . | tar -C "$copy" -xf -

  # The line is taken where it was drawn, or where its text stands now if edits moved it; a
  # text found more than once is taken nearest the drawn line.
  local target
  target=$(OLD="$old" awk -v drawn="$line" '
      $0 == ENVIRON["OLD"] {
        distance = NR > drawn ? NR - drawn : drawn - NR
        if (best == "" || distance < best_distance) { best = NR; best_distance = distance }
      }
      END { print best }' "$root/$file" 2> /dev/null || true)

  if [ -z "$target" ]; then
    verdict="stale"
  elif ! OLD="$old" NEW="$new" awk -v target="$target" '
      NR == target { $0 = ENVIRON["NEW"] }
      { print }' "$root/$file" > "$copy/$file"; then
    verdict="stale"
  elif [ "$test" = "-" ]; then
    verdict="no-test"
  elif [ "${test#eqy:}" != "$test" ]; then
    # An equivalent mutant: its equivalence proof compares the line's file before and after.
    local proof="$root/dv/mutants/equiv/${test#eqy:}.eqy"
    sed -e "s|@ROOT@|$root|g" -e "s|@GOLD@|$root/$file|g" -e "s|@GATE@|$copy/$file|g" \
      "$proof" > "$copy/equiv.eqy"
    if (cd "$copy" && timeout "$timeout_seconds" eqy -f equiv.eqy > eqy.log 2>&1) \
        && grep -q 'DONE (PASS' "$copy/equiv/status" "$copy/eqy.log" 2> /dev/null; then
      verdict="equivalent"
    else
      verdict="survived"
    fi
  else
    # The unit tests build without coverage counters and unoptimized, which halves their build
    # and costs little of their short runs. A harness test ends at its first error.
    rm -f "$copy/build/$test.result"
    CCACHE_DIR="$root/build/ccache" FV_STOP_AT_FIRST_ERROR=1 make -C "$copy" JOBS="$build_jobs" \
      UNIT_COVERAGE= TB_OPT=-O0 TEST_TIMEOUT="$timeout_seconds" "build/$test.result" \
      > "$copy/make.log" 2>&1 || true
    case "$(cut -d' ' -f1 "$copy/build/$test.result" 2> /dev/null || echo BUILD)" in
      PASS) verdict="survived" ;;
      FAIL) verdict="killed" ;;
      TIMEOUT) verdict="timeout" ;;
      *) verdict="build-error" ;;
    esac
  fi

  if [ "$verdict" = "survived" ] && [ "$waiver" != "-" ] && [ -n "$waiver" ]; then
    verdict="waived"
  fi
  printf '%s\t%s\t%s\t%s\n' "$id" "$verdict" "$test" "$file:${target:-$line}" | tee -a "$results"
}

# Mutants run side by side, each in its own copy, and share the compiler cache of the tree. Rows
# whose test builds a whole top-level harness start first, because they take longest.
jobs="${MUTANT_JOBS:-$(nproc)}"
build_jobs="${MUTANT_BUILD_JOBS:-2}"
selected=0
while IFS=$'\t' read -r id unit file line class operator old new test waiver; do
  case "$id" in
    '#'* | id | '') continue ;;
  esac
  if [ "$1" != "all" ] && ! printf '%s\n' "$@" | grep -qx -- "$id"; then
    continue
  fi
  selected=$((selected + 1))
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n || true
  done
  # Each job gets its own stdin, so nothing it runs can eat rows of the table.
  run_one "$id" "$file" "$line" "$old" "$new" "$test" "${waiver:--}" < /dev/null &
done < <(awk -F'\t' '$9 ~ /^cluster\/test\// { print; next } { rest[++n] = $0 }
    END { for (row = 1; row <= n; row++) print rest[row] }' "$table")
wait

if [ "$selected" -eq 0 ]; then
  echo "no mutant selected" >&2
  exit 1
fi

killed=$(awk -F'\t' '$2 == "killed"' "$results" | wc -l)
equivalent=$(awk -F'\t' '$2 == "equivalent"' "$results" | wc -l)
survived=$(awk -F'\t' '$2 == "survived"' "$results" | wc -l)
waived=$(awk -F'\t' '$2 == "waived"' "$results" | wc -l)
other=$((selected - killed - equivalent - survived - waived))
echo "$killed killed, $equivalent proved equivalent, $survived survived, $waived waived, $other not run (build error, timeout, stale or no test)"
echo "$((killed + equivalent)) passed, $((survived + other)) failed"
[ "$survived" -eq 0 ] && [ "$other" -eq 0 ]
