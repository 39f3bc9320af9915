#!/usr/bin/env bash
# bottom-up synthesis of tkd_top: every unit alone at full size, the top with
# the units as black boxes, then one slow-corner timing run over all netlists.
#   scripts/synth_block.sh units   synthesize the units whose netlist is missing or stale
#   scripts/synth_block.sh block   top glue and whole-block timing, fails on a stale unit
set -euo pipefail
cd "$(dirname "$0")/.."

units="tkd_car tkd_cyc tkd_ddc tkd_tim tkd_llr tkd_psd tkd_dma tkd_cap tkd_cum tkd_reg tkd_sch"
jobs=${SYNTH_JOBS:-2}
flow_home=${FLOW_HOME:-/opt/orfs/flow}
build=build/syn

# content hash of everything a unit netlist depends on. Of the constraints the
# flow reads only the clock period, with the expression below, so a change of
# the port budgets leaves the unit netlists fresh.
stamp() {
  local files period
  files=$(python3 scripts/flist.py "rtl/$1.f")
  period=$(sed -nE "s/^set\s+clk_period\s+(\S+).*|.*-period\s+(\S+).*/\1\2/p" syn/constraints.sdc | head -1 | awk '{print $1}')
  { cat $files rtl/include/*.vh syn/config.mk; echo "clock period $period"; } | sha256sum | cut -d' ' -f1
}

config() {
  make -s --no-print-directory -f syn/config.mk TKD_TOP=tkd_top --eval 'print-%: ; @echo $($*)' "print-$1"
}

netlist() {
  echo "$build/$1/results/asap7/$1/base/1_2_yosys.v"
}

fresh() {
  [ -f "$(netlist "$1")" ] && [ -f "$build/$1/stamp" ] && [ "$(cat "$build/$1/stamp")" = "$(stamp "$1")" ]
}

run_unit() {
  local unit=$1 began
  began=$(date +%s)
  rm -rf "${build:?}/$unit"
  mkdir -p "$build/$unit"
  stamp "$unit" > "$build/$unit/stamp.next"
  if make --no-print-directory synth TOP="$unit" > "$build/$unit.log" 2>&1; then
    mv "$build/$unit/stamp.next" "$build/$unit/stamp"
    echo "synth: $unit done in $(( $(date +%s) - began )) s"
  else
    echo "synth: $unit FAILED after $(( $(date +%s) - began )) s, see $build/$unit.log"
    return 1
  fi
}

case ${1:-} in
units)
  stale=""
  for unit in $units; do
    fresh "$unit" || stale="$stale $unit"
  done
  echo "synth: stale or missing units:${stale:- none}"
  export -f run_unit stamp
  export build
  status=0
  if [ -n "$stale" ]; then
    printf '%s\n' $stale | xargs -P "$jobs" -I{} bash -c 'run_unit {}' || status=1
  fi
  exit $status
  ;;
block)
  for unit in $units; do
    fresh "$unit" || { echo "synth: netlist of $unit is missing or stale, run scripts/synth_block.sh units"; exit 1; }
  done
  mkdir -p "$build/tkd_top"

  # yosys netlist only, the database step of the flow cannot read the unit parameter lists
  make --no-print-directory -f "$flow_home/Makefile" DESIGN_CONFIG="$PWD/syn/config.mk" \
    TKD_TOP=tkd_top SYNTH_BLACKBOXES="$units" WORK_HOME="$PWD/$build/tkd_top" "$PWD/$(netlist tkd_top)" \
    > "$build/tkd_top.log" 2>&1 || { echo "synth: tkd_top glue FAILED, see $build/tkd_top.log"; exit 1; }
  python3 syn/glue_netlist.py --glue "$(netlist tkd_top)" --out "$build/tkd_top/glue.v" \
    --work "$build/tkd_top/params" --defines "$(config VERILOG_DEFINES)" --macros "$(config FAKERAM)" \
    --lib-dir "$flow_home/platforms/asap7/lib/NLDM" $units | tee "$build/tkd_top/glue.log" ||
    { echo "synth: unit instances of the glue do not match the unit builds"; exit 1; }

  nets="$build/tkd_top/glue.v"
  for unit in $units; do
    nets="$nets $(netlist "$unit")"
  done
  FLOW_HOME=$flow_home TKD_TOP=tkd_top TKD_NETLIST="$nets" TKD_UNITS="$units" \
    sta -no_init -exit syn/sta.tcl | tee "$build/tkd_top/sta.log"
  # a module the link cannot find becomes a black box with only a warning
  if grep -q "not found. Creating black box" "$build/tkd_top/sta.log"; then
    echo "synth: link error in the whole-block timing"
    exit 1
  fi
  grep -q "^wns" "$build/tkd_top/sta.log" || { echo "synth: no wns in the whole-block timing"; exit 1; }
  grep -q "^port check: .* no path between" "$build/tkd_top/sta.log" || { echo "synth: no port check in the whole-block timing"; exit 1; }
  grep -q "^worst slack -\?[0-9]" "$build/tkd_top/sta.log" || { echo "synth: no worst slack in the whole-block timing"; exit 1; }
  ;;
*)
  echo "usage: scripts/synth_block.sh units|block" >&2
  exit 2
  ;;
esac
