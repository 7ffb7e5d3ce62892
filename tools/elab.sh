#!/usr/bin/env bash
# Elaboration check of the synthesis view: gatesyn lint with the chip rules,
# refusing latches, combinational loops, undriven and multiply driven nets.
#
#   tools/elab.sh FILELIST JOB...        (JOB is TOP or TOP:PARAM=VALUE,...)
#
# The macro models under rtl/macros are read as trusted black boxes. Runs
# every job, writes logs to ELAB_BUILD (build/elab), exits 1 if any failed or
# none given.
set -uo pipefail

flist=${1:?file list}; shift
ELAB_CMD=${ELAB_CMD:-gatesyn lint --rules chip --no-latches}
logdir=${ELAB_BUILD:-build/elab}; mkdir -p "$logdir"
if (($# == 0)); then echo "FAIL elab: no top to elaborate"; exit 1; fi
if [[ ! -f $flist ]]; then echo "FAIL elab: no file list $flist"; exit 1; fi

boxes=()
for m in rtl/macros/*.sv; do
  [[ -e $m ]] && boxes+=(--ours "$m" --blackbox "$(basename "$m" .sv)")
done

fail=0
for job in "$@"; do
  top=${job%%:*}; ps=; [[ $job == *:* ]] && ps=${job#*:}
  params=()
  IFS=, read -ra kv <<<"$ps"
  for p in "${kv[@]}"; do params+=(-G "$p"); done
  log=$logdir/${job//[:,=]/_}.log
  if $ELAB_CMD --top "$top" "${boxes[@]}" "${params[@]}" -f "$flist" >"$log" 2>&1 \
     && ! grep -q 'ERROR' "$log"; then
    echo "PASS elab $job"
  else
    echo "FAIL elab $job"; cat "$log"; fail=1
  fi
done
exit $fail
