#!/usr/bin/env bash
set -uo pipefail

logs=${1:-build/infra/test}
python=${2:-python3}
mkdir -p "$logs"
rm -f "$logs"/*.rc

limit=${TEST_JOBS:-4}

suites=(
  "dv-default|make -C dv run CFG=default SHARDS=3"
  "dv-small|make -C dv run CFG=small SHARDS=3"
  "dv-large|make -C dv run CFG=large SHARDS=3"
  "eq-default|make -C dv/eq run CFG=default SHARDS=3 JOBS=3"
  "eq-small|make -C dv/eq run CFG=small SHARDS=3 JOBS=3"
  "eq-large|make -C dv/eq run CFG=large SHARDS=3 JOBS=3"
  "unit-diff|make -j3 -C dv/unit/diff test"
  "unit-loop|make -j3 -C dv/unit/loop test"
  "unit-coef|make -j3 -C dv/unit/coef test"
  "unit-qual-sub|make -j3 -C dv/unit/qual_sub test"
  "model-spectral|make -C dv/model-check test"
  "unit-est-fft|make -j3 -C dv/unit/est_fft test"
  "est-fft-elab|make -C dv/unit/est_fft elab"
  "unit-est-weight|make -j3 -C dv/unit/est_weight test"
  "unit-est-ctrl|make -j3 -C dv/unit/est_ctrl test"
  "unit-est-xspec|make -j3 -C dv/unit/est_xspec test"
  "unit-loop-solve|make -j3 -C dv/unit/loop_solve test"
  "unit-loop-epoch|make -j3 -C dv/unit/loop_epoch test"
  "coef-check|$python scripts/gen_diff_coef.py --check"
  "eq-basis-check|$python scripts/gen_eq_basis.py --check"
  "unit-eq-basis|make -C dv/eq/unit/basis test"
  "unit-eq-solve|make -j3 -C dv/eq/unit/solve test"
  "unit-eq-coef|make -j3 -C dv/eq/unit/coef test"
  "est-tables-check|$python scripts/gen_est_tables.py --check"
)

total_passed=0
total_failed=0
status=0

# suites run side by side, and are judged in the order above
for entry in "${suites[@]}"; do
  name=${entry%%|*}
  cmd=${entry#*|}
  while (($(jobs -rp | wc -l) >= limit)); do wait -n; done
  ( $cmd >"$logs/$name.log" 2>&1; echo $? >"$logs/$name.rc" ) &
done
wait

for entry in "${suites[@]}"; do
  name=${entry%%|*}
  cmd=${entry#*|}
  log=$logs/$name.log
  echo "== $name: $cmd"
  rc=$(cat "$logs/$name.rc" 2>/dev/null || echo 1)
  count=$(grep -E '^([A-Za-z-]+: *)?[0-9]+ passed, [0-9]+ failed' "$log" | tail -n 1 |
    sed -E 's/^([A-Za-z-]+: *)?//' || true)

  # the table checks are one test each, judged by the exit code
  if [[ $name == coef-check || $name == est-tables-check || $name == eq-basis-check ]]; then
    if ((rc == 0)); then count="1 passed, 0 failed"; else count="0 passed, 1 failed"; fi
  fi

  if [[ -z $count ]]; then
    echo "$name: no result line (exit $rc), counted as one failure"
    count="0 passed, 1 failed"
    status=1
  fi
  passed=$(sed -E 's/^([0-9]+) passed.*/\1/' <<<"$count")
  failed=$(sed -E 's/.* ([0-9]+) failed.*/\1/' <<<"$count")
  if ((rc != 0 || failed != 0)); then
    status=1
    tail -n 20 "$log"
    if ((failed == 0)); then failed=1; fi
  fi
  echo "$name: $passed passed, $failed failed"
  total_passed=$((total_passed + passed))
  total_failed=$((total_failed + failed))
done

echo "$total_passed passed, $total_failed failed"
exit $status
