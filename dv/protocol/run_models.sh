#!/usr/bin/env bash
# Model-check the read-reorder, append-hazard, abort and Q buffer hand-over protocols with rumur
set -euo pipefail
build=${1:-build/model}
here=$(cd "$(dirname "$0")" && pwd)
command -v rumur >/dev/null || { echo "FAIL rumur not installed (apt-get install rumur)"; exit 1; }
mkdir -p "$build"

# Rule removals: each variant drops one rule from a model and must fail as given.
# name, model, perl substitution, text the failure must contain
variants=(
  "shared_entry#bmb_issue_pipeline#s/SHARED_ENTRY: false;/SHARED_ENTRY: true;/#liveness property \"every descriptor retires\" violated"
  "war_ignores_park#bmb_issue_pipeline#s/(if !is_append\(j\) & earlier\(owner\(j\), d\))/\$1 & !(exists k: 0..PARK_DEPTH-1 do k < old.park_count & old.park[k] = j endexists)/#stale or early page data"
  "int4_counts_four#bmb_issue_pipeline#s/st\.pending\[d\] \+ writes\(d\);/st.pending[d] + INT8_WRITES;/#count taken below zero"
  "own_entries_only#bmb_messages#s/if d <= owner\(i\) & append_page\(d\) = page_of\(i\) & pending/if d = owner(i) & append_page(d) = page_of(i) & pending/#stale or early page data"
  "no_war#bmb_messages#s/ & war_clear\(i\)//g; s/\| war_clear\(i\)\)/| true)/#stale or early page data"
  "cancel_to_done#bmb_messages#s/expected := items\[i\]\.issued;/expected := slots[items[i].slot].done;/; s/assert slots\[s\]\.done < slots\[s\]\.expected[^;]*;//#burst delivered to a slot its item no longer owns"
  "no_cancel#bmb_messages#s/slots\[items\[i\]\.slot\]\.expected := items\[i\]\.issued;//#liveness property \"every descriptor retires\" violated"
  "no_withdraw#bmb_messages#s/pending\[owner\(i\)\] := pending\[owner\(i\)\] - items\[i\]\.write_left;//#append entry left behind"
  "no_repeat_check#bmb_messages#s/if reopens\(i\) & adjacent then return true; endif;//#token written to a repeated page"
  "no_count_limit#bmb_messages#s/return pending\[owner\(i\)\] \+ writes\(owner\(i\)\) > pend_max\(owner\(i\)\);/return false;/#invariant \"pending count within its limit\" failed"
  "int4_counts_four#bmb_messages#s/pending\[owner\(i\)\] \+ writes\(owner\(i\)\);/pending[owner(i)] + INT8_WRITES;/#count taken below zero"
  "int4_limit_of_int8#bmb_messages#s/return writes\(d\);\n(end;)/return INT8_WRITES;\n\$1/#token turned away from an empty entry"
  "no_marker#bmb_qbuf_handover#s/(rule \"take marker\").*?endrule;/\$1 input_tile < NUM_TILES & !pages[input_tile] ==> begin input_tile := input_tile + 1; endrule;/s; s/ & marker_count > 0//; s/marker_count := marker_count - 1;//#QK on another tile's queries"
  "no_hold#bmb_qbuf_handover#s/ & marker_count > 0//; s/marker_count := marker_count [-+] 1;//g#marker took another tile's fill"
)

check() {
  local name=$1 source=$2
  rumur --threads 2 --deadlock-detection stuck "$source" -o "$build/$name.c" > /dev/null
  gcc -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread
  local start
  start=$(date +%s)
  timeout 300 "$build/$name" > "$build/$name.log" 2>&1 || true
  seconds=$(( $(date +%s) - start ))
  states=$(grep -o '[0-9]* states' "$build/$name.log" | tail -n 1 || true)
}

status=0
for model in bmb_messages bmb_issue_pipeline bmb_qbuf_handover; do
  check "$model" "$here/$model.m"
  if grep -q "No error found" "$build/$model.log"; then
    echo "PASS $model: $states, $seconds s"
  else
    echo "FAIL $model (see $build/$model.log)"
    status=1
  fi
done

for variant in "${variants[@]}"; do
  IFS='#' read -r name model edit expect <<< "$variant"
  perl -0pe "$edit" "$here/$model.m" > "$build/$model.$name.m"
  if cmp -s "$here/$model.m" "$build/$model.$name.m"; then
    echo "FAIL $model.$name: the edit no longer applies"
    status=1
    continue
  fi
  check "$model.$name" "$build/$model.$name.m"
  if grep -qF "$expect" "$build/$model.$name.log"; then
    echo "PASS $model.$name: fails as it must, $states, $seconds s"
  else
    echo "FAIL $model.$name: did not report '$expect' (see $build/$model.$name.log)"
    status=1
  fi
done
exit $status
