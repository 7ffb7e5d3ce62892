#!/usr/bin/env bash
# Lint one build with Verilator (-Wall, waivers from rtl/lint_waivers.vlt)
# and slang (-Wextra -Werror), once per top.
#
#   tools/lint.sh [-l LIBFILE]... NAME FILELIST JOB...
#
# A JOB is TOP or TOP:PARAM=VALUE,PARAM=VALUE. LIBFILEs are library files
# (modules that are never tops), e.g. the macro models for the synthesis
# view. Any warning fails the job; the script runs every job, writes logs to
# LINT_BUILD (build/lint), and exits 1 if any job failed or no job was given.
set -uo pipefail

libs=()
while [[ ${1:-} == -l ]]; do libs+=("$2"); shift 2; done
name=${1:?build name}; flist=${2:?file list}; shift 2
VERILATOR=${VERILATOR:-verilator}; SLANG=${SLANG:-slang}
logdir=${LINT_BUILD:-build/lint}; mkdir -p "$logdir"
if (($# == 0)); then echo "FAIL lint $name: no top to lint"; exit 1; fi
if [[ ! -f $flist ]]; then echo "FAIL lint $name: no file list $flist"; exit 1; fi

fail=0
for job in "$@"; do
  top=${job%%:*}; ps=; [[ $job == *:* ]] && ps=${job#*:}
  vparams=() sparams=() vlibs=() slibs=()
  IFS=, read -ra kv <<<"$ps"
  for p in "${kv[@]}"; do vparams+=("-G$p"); sparams+=(-G "$p"); done
  for l in "${libs[@]}"; do vlibs+=(-v "$l"); slibs+=(-v "$l"); done
  log=$logdir/$name-${job//[:,=]/_}
  ok=1
  "$VERILATOR" --lint-only -Wall --quiet-stats rtl/lint_waivers.vlt -f "$flist" "${vlibs[@]}" \
    --top-module "$top" "${vparams[@]}" >"$log.verilator.log" 2>&1 || ok=0
  grep -q '%Warning\|%Error' "$log.verilator.log" && ok=0
  "$SLANG" -Wextra -Werror -q -f "$flist" "${slibs[@]}" --top "$top" "${sparams[@]}" \
    >"$log.slang.log" 2>&1 || ok=0
  grep -q 'warning:\|error:' "$log.slang.log" && ok=0
  if ((ok)); then
    echo "PASS lint $name $job"
  else
    echo "FAIL lint $name $job"; cat "$log.verilator.log" "$log.slang.log"; fail=1
  fi
done
exit $fail
