#!/bin/bash
# Runs each row of the documents' table on the fixtures, reads the step or verdict from sby's log
# and compares it with the documents' figure; a missing log, an error or an undecided run fails.
set -u
out=$1
sby_file=formal/repro/hs2_repro.sby
# task|module|assumptions|engine|expected: the documents' figures; the first row runs the fixture's
# own lab-note block instead of the bench, the last row is the bench's control.
rows=(
  "own_notes|hs2|fixture's own block|smtbmc yices|reached 6"
  "lab_cover|hs2|dma_en, cg_en|smtbmc yices|reached 6"
  "free_cover|hs2|none|smtbmc yices|reached 5"
  "nogate_cover|hs2|!cg_en|smtbmc yices|unreached"
  "noabort_cover|hs2|dma_en, cg_en, !abort|smtbmc yices|unreached"
  "fixed_cover|hs2_fixed|dma_en, cg_en|smtbmc yices|unreached"
  "fixed_pdr|hs2_fixed|dma_en, cg_en|abc pdr|PASS"
  "fixed_k4|hs2_fixed|dma_en, cg_en|smtbmc yices k=4|PASS"
  "fixed_pdr_free|hs2_fixed|none|abc pdr|PASS"
  "unfixed_pdr|hs2|dma_en, cg_en|abc pdr|FAIL"
)
mkdir -p "$out"
failed=0
# The fixed fixture must still be the unfixed one with the documents' fix and nothing else.
if ! sed -f formal/repro/hs2_fix.sed tests/fixtures/hs2.v > "$out/hs2_fixed.v" \
  || ! cmp -s "$out/hs2_fixed.v" tests/fixtures/hs2_fixed.v; then
  echo "tests/fixtures/hs2_fixed.v differs from hs2.v with the fix of formal/repro/hs2_fix.sed"
  failed=1
fi
table=$(printf '%-3s %-10s %-22s %-18s %-10s %-10s %-5s %s' row module assumptions engine expected result step time)
row_num=0
for row in "${rows[@]}"; do
  IFS='|' read -r task module assumptions engine expected <<< "$row"
  row_num=$((row_num + 1))
  log="$out/${task}/logfile.txt"
  rm -rf "$out/$task"
  start_ns=$(date +%s%N)
  # A run that hangs is cut off and then fails for want of a verdict.
  timeout 120 sby -f -d "$out/$task" "$sby_file" "$task" > "$out/$task.stdout" 2>&1
  elapsed_ms=$((($(date +%s%N) - start_ns) / 1000000))
  result=missing-log
  step=-
  if [ -f "$log" ]; then
    done_line=$(grep -o 'DONE ([A-Z]*, rc=[0-9]*)' "$log" | tail -1)
    case "$expected" in
      reached* | unreached)
        if [ "$task" = own_notes ]; then
          # The fixture's block has one unnamed cover, of stuck, and no grant cover.
          stuck_cover='hs2\.[^ ]* at hs2\.v:[0-9.-]*'
          grant=1
        else
          stuck_cover='hs2_repro_bench\.cover_stuck at [^ ]*'
          grant=$(grep -c 'summary:   reached cover statement hs2_repro_bench.cover_grant .* step [0-9]*$' "$log")
        fi
        reached=$(sed -n "s/.*summary:   reached cover statement $stuck_cover step \([0-9]*\)$/\1/p" "$log")
        if [ "$grant" != 1 ]; then
          result=grant-unreached
        elif [ -n "$reached" ] && [ "$done_line" = "DONE (PASS, rc=0)" ]; then
          result="reached $reached"
          step=$reached
        elif grep -q 'Unreached cover statement at hs2_repro_bench: cover_stuck' "$log" \
          && grep -q 'Checking cover reachability in step 39\.\.' "$log" \
          && [ "$done_line" = "DONE (FAIL, rc=2)" ]; then
          result=unreached
          step=-
        else
          result="error"
        fi
        ;;
      *)
        case "$done_line" in
          "DONE (PASS, rc=0)") result=PASS ;;
          "DONE (FAIL, rc=2)") result=FAIL ;;
          *) result="${done_line:-error}" ;;
        esac
        ;;
    esac
  fi
  verdict=ok
  if [ "$result" != "$expected" ]; then
    verdict=MISMATCH
    failed=1
  fi
  table+=$'\n'$(printf '%-3s %-10s %-22s %-18s %-10s %-10s %-5s %s ms  %s' "$row_num" "$module" "$assumptions" \
    "$engine" "$expected" "$result" "$step" "$elapsed_ms" "$verdict")
done
echo "$table" | tee "$out/table.txt"
if [ "$failed" = 0 ]; then
  echo "PASS formal-repro"
else
  echo "FAIL formal-repro"
  exit 1
fi
