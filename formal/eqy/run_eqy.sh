#!/bin/bash
# Runs eqy on the pair against the documents' fixed module, then the same setup against their
# unfixed module as a control that must find a difference; prints one line per partition and fails
# on any other verdict, on a missing log and on an error or an undecided partition.
set -u
out=$1
eqy_file=formal/eqy/hs2_pair.eqy
partitions="gnt stuck"
mkdir -p "$out"
failed=0
table=$(printf '%-3s %-10s %-14s %-9s %-8s %-8s %-8s %-6s %s' row gold gate partition engine expected result step time)
row_num=0
run_row() {
  local name=$1 gold=$2 expected=$3
  local dir="$out/$name" start_ns elapsed_ms part status step verdict sby_log
  row_num=$((row_num + 1))
  rm -rf "$dir"
  start_ns=$(date +%s%N)
  sed -e "s|tests/fixtures/hs2_fixed.v|tests/fixtures/$gold.v|; s|HS2_EQY_DUT=hs2_fixed|HS2_EQY_DUT=$gold|" "$eqy_file" \
    | timeout 300 eqy -d "$dir" - > "$out/$name.stdout" 2>&1
  elapsed_ms=$((($(date +%s%N) - start_ns) / 1000000))
  local done_line
  done_line=$(grep -o 'DONE ([A-Z]*, rc=[0-9]*)' "$dir/logfile.txt" 2> /dev/null | tail -1)
  for part in $partitions; do
    status=$(cat "$dir/strategies/hs2_eqy_top.$part/pdr/status" 2> /dev/null || echo missing-log)
    sby_log="$dir/strategies/hs2_eqy_top.$part/pdr/hs2_eqy_top.$part/logfile.txt"
    step=$(sed -n 's/.*summary:   failed assertion .* step \([0-9]*\)$/\1/p' "$sby_log" 2> /dev/null | head -1)
    verdict=ok
    if [ "$status" != "$expected" ]; then
      verdict=MISMATCH
      failed=1
    fi
    if [ "$status" = FAIL ] && [ "$expected" = PASS ]; then
      echo "counterexample for $part: $dir/strategies/hs2_eqy_top.$part/pdr/hs2_eqy_top.$part/engine_0/trace.vcd"
    fi
    table+=$'\n'$(printf '%-3s %-10s %-14s %-9s %-8s %-8s %-8s %-6s %s ms  %s' "$row_num" "$gold" zdma_hs2_equiv \
      "$part" "abc pdr" "$expected" "$status" "${step:--}" "$elapsed_ms" "$verdict")
  done
  # eqy's own verdict must agree with the partitions'.
  if [ "$done_line" != "DONE ($expected, rc=$([ "$expected" = PASS ] && echo 0 || echo 2))" ]; then
    table+=$'\n'"    eqy reported '${done_line:-no verdict}' for $name  MISMATCH"
    failed=1
  fi
}
# The documents' fixed module: the pair must be equivalent to it.
run_row pair_vs_fixed hs2_fixed PASS
# Control: the documents' unfixed module differs from the pair, so the same miter must fail.
run_row pair_vs_unfixed hs2 FAIL
echo "$table" | tee "$out/table.txt"
if [ "$failed" = 0 ]; then
  echo "PASS formal-eqy"
else
  echo "FAIL formal-eqy"
  exit 1
fi
