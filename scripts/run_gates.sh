#!/usr/bin/env bash
# Gate-level tests in Icarus: run_gates.sh BUILD_DIR [PRODUCTION_NETLIST]
# GATES_RUNS picks runs out of proof_requests, proof_stream, production,
# spec_macros, ctl_unit, regfile_macros and rtl_stream.
set -uo pipefail
root="$(cd "$(dirname "$0")/.." && pwd)"
build="$(mkdir -p "$1" && cd "$1" && pwd)"
production="${2:-$build/synth/results/asap7/hk_rsp/synth/1_2_yosys.v}"
work="$build/gates"
mkdir -p "$work"
cd "$root"
export TMPDIR=/tmp
passed=0
failed=0
runs=" ${GATES_RUNS:-proof_requests proof_stream production spec_macros ctl_unit regfile_macros rtl_stream} "
for name in $runs; do
  case "$name" in
    proof_requests | proof_stream | production | spec_macros | ctl_unit | regfile_macros | rtl_stream) ;;
    *) echo "run_gates: unknown run $name in GATES_RUNS"; echo "0 passed, 1 failed"; exit 1 ;;
  esac
done
wanted() { [[ "$runs" == *" $1 "* ]]; }
netlist_runs="${runs// rtl_stream / }"

fail() {
  echo "RESULT gates_$1 FAIL ($2)"
  failed=$((failed + 1))
}

close() {
  echo "${passed} passed, ${failed} failed"
  [ "$failed" = "0" ]
  exit
}

# TOOLS AND CELL MODELS
for tool in iverilog vvp yosys openroad; do
  command -v "$tool" >/dev/null || { fail tools "$tool not found"; close; }
done
if [ -z "${FLOW_HOME:-}" ] || [ ! -f "$FLOW_HOME/Makefile" ]; then
  fail tools "FLOW_HOME does not point at the OpenROAD flow"
  close
fi
stock=("$FLOW_HOME"/platforms/asap7/verilog/stdcell/*RVT*.v
  "$FLOW_HOME"/platforms/asap7/verilog/stdcell/empty.v)
liberty=("$FLOW_HOME"/platforms/asap7/lib/NLDM/asap7sc7p5t_{AO,OA,INVBUF,SIMPLE,SEQ}_RVT_SS_nldm_*.lib*)
for file in "${stock[@]}" "${liberty[@]}"; do
  [ -f "$file" ] || { fail tools "platform file $file missing"; close; }
done

# SYNTHESIS
# synthesize NAME DESIGN DEFINES runs the flow's synthesis of one design,
# one at a time, and leaves its netlist in netlist[NAME].
declare -A netlist
synthesize() {
  local name="$1" design="$2" defines="$3" start=$SECONDS count
  local flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" HK_ROOT="$root"
    DESIGN_NAME="$design" FLOW_VARIANT=gates WORK_HOME="$work/synth"
    NUM_CORES="${NUM_CORES:-2}" HK_DEFINES="$defines")
  if nice -n 10 "${flow[@]}" synth >"$work/synth_$name.log" 2>&1; then
    count="$(sed -n '/=== design hierarchy ===/,$p' \
      "$("${flow[@]}" -s print-REPORTS_DIR | sed -n 's|^REPORTS_DIR: *||p')/synth_stat.txt" |
      awk '$3 == "cells" {print $1; exit}')"
    netlist[$name]="$("${flow[@]}" -s print-RESULTS_DIR | sed -n 's|^RESULTS_DIR: *||p')/1_2_yosys.v"
    echo "GATES synthesis of $design for $name: $((SECONDS - start)) s, ${count:-unknown} cells"
  else
    tail -n 20 "$work/synth_$name.log"
    fail "synth_$name" "flow failed, log in $work/synth_$name.log"
  fi
}

# The proof-size top, and at production size the units that hold the RAM
# macros (hk_spec) or the request queue (hk_ctl). The substitution of hk_chol
# holds the register file macros, and its layout size keeps each chain slice
# and z file as in production.
if wanted proof_requests || wanted proof_stream; then
  synthesize proof hk_rsp "-D HK_PROOF_SIZE"
fi
wanted spec_macros && synthesize spec_macros hk_spec ""
wanted ctl_unit && synthesize ctl_unit hk_ctl ""
wanted regfile_macros && synthesize regfile_macros hk_chol_subst "-D HK_LAYOUT_LANES=4 -D HK_LAYOUT_ANGLES=64"
netlist[production]="$production"

# CELL MODELS
# The runs use functional models written from the Liberty files, which
# Icarus runs about three times as fast as the platform's. Every cell that
# the netlists use is first driven alike through both sets, with unknown
# values on every pin but the clock, and the outputs must agree throughout.
models="$work/cells/models.v"
mkdir -p "$work/cells"
rm -f "$models"
netlists=()
for name in "${!netlist[@]}"; do
  [ -s "${netlist[$name]}" ] && netlists+=("${netlist[$name]}")
done
if [ -z "${netlist_runs// /}" ]; then
  echo "GATES cell models: no netlist run picked"
elif [ "${#netlists[@]}" = "0" ]; then
  fail cells "no netlist to take the cells from"
elif ! python3 scripts/gen_cell_models.py --liberty "${liberty[@]}" --netlist "${netlists[@]}" \
    --models "$models" --bench "$work/cells/check.v" >"$work/cells/gen.log" 2>&1; then
  cat "$work/cells/gen.log"
  fail cells "model generation failed"
  rm -f "$models"
else
  for kind in stock generated; do
    files=("${stock[@]}")
    [ "$kind" = "generated" ] && files=("$models")
    iverilog -g2012 -s cell_check -o "$work/cells/$kind.vvp" "$work/cells/check.v" "${files[@]}" \
      >"$work/cells/$kind.build.log" 2>&1 &&
      vvp -n "$work/cells/$kind.vvp" >"$work/cells/$kind.txt" 2>&1
  done
  lines="$(grep -c '^[0-9]' "$work/cells/stock.txt")"
  if [ "$lines" -gt 0 ] && cmp -s "$work/cells/stock.txt" "$work/cells/generated.txt"; then
    echo "GATES cell models: $(sed -n 's/^gen_cell_models: //p' "$work/cells/gen.log"), $lines cell steps, every output equal to the platform's"
    echo "RESULT gates_cells PASS"
    passed=$((passed + 1))
  else
    diff "$work/cells/stock.txt" "$work/cells/generated.txt" | head -n 20
    fail cells "generated cell models differ from the platform's, see $work/cells"
    rm -f "$models"
  fi
fi

# BUILD
# compile NAME BENCH DEFINE builds one bench around the netlist of NAME.
compile() {
  local name="$1" bench="$2" define="$3" start=$SECONDS
  rm -f "$work/$name.vvp"
  if [ ! -s "${netlist[$name]:-}" ]; then
    echo "GATES $name: netlist ${netlist[$name]:-of $name} missing"
    return
  fi
  [ -s "$models" ] || return
  # shellcheck disable=SC2086
  if nice -n 10 iverilog -g2012 $define -s "$bench" -o "$work/$name.vvp" \
      "$models" "${netlist[$name]}" -c dv/gates/tb_gates.f "dv/gates/$bench.sv" \
      >"$work/$name.build.log" 2>&1; then
    echo "GATES $name: ${netlist[$name]} compiled in $((SECONDS - start)) s"
  else
    tail -n 20 "$work/$name.build.log"
    rm -f "$work/$name.vvp"
  fi
}

if wanted proof_requests || wanted proof_stream; then
  compile proof tb_gates "-D HK_PROOF_SIZE"
fi
wanted production && compile production tb_gates ""
wanted spec_macros && compile spec_macros tb_gates_spec ""
wanted ctl_unit && compile ctl_unit tb_gates "-D HK_GATES_CTL"
wanted regfile_macros && compile regfile_macros tb_gates_subst ""

# RUNS
# simulate RUN BUILD PLUSARGS... starts one run in the background.
declare -A run_build run_args
simulate() {
  local name="$1" vvp="$work/$2.vvp"
  shift 2
  run_build[$name]="$vvp"
  run_args[$name]="$*"
  rm -f "$work/$name.log" "$work/$name.time"
  [ -f "$vvp" ] || return
  (
    begin=$SECONDS
    nice -n 10 vvp -n "$vvp" "$@" >"$work/$name.log" 2>&1
    echo "$? $((SECONDS - begin))" >"$work/$name.time"
  ) &
}

# The whole directed host script and the whole corrector stream iqc_gates,
# unless GATES_RECORDS or GATES_STREAM_CYCLES cut them short.
if wanted proof_stream || wanted rtl_stream; then
  if ! python3 dv/gates/gen_gates_stream.py --out "$build/vectors/gates" >"$work/stream.log" 2>&1; then
    cat "$work/stream.log"
    fail stream_vectors "corrector stream generation failed"
  fi
fi
if wanted proof_stream; then
  simulate proof_stream proof +stream_dir="$build/vectors/gates" +stream=iqc_gates \
    +checkpoints=0 +stream_cycles="${GATES_STREAM_CYCLES:-0}" +watchdog=2000000
fi
wanted proof_requests && simulate proof_requests proof +vectors="$build/vectors/model_proof" \
  +script=host_directed +records="${GATES_RECORDS:-0}" +watchdog=2000000
wanted production && simulate production production +idle=32
wanted spec_macros && simulate spec_macros spec_macros \
  +spec_vectors="$build/vectors/spec/spec_prod.txt"
wanted ctl_unit && simulate ctl_unit ctl_unit +vectors="$build/vectors/model" \
  +script=host_directed +records=0 +watchdog=2000000
if wanted regfile_macros; then
  if ! python3 dv/gates/gen_gates_subst.py --chol "$build/vectors/chol/chol_prod.txt" \
      --out "$build/vectors/gates" >"$work/subst.log" 2>&1; then
    cat "$work/subst.log"
    fail subst_vectors "substitution case generation failed"
  fi
  simulate regfile_macros regfile_macros +subst_vectors="$build/vectors/gates/subst_gates.txt"
fi
wait

# RTL REFERENCE
# rtl_stream runs the stream of proof_stream on the RTL in Verilator from
# all-zero, all-one and three random initial states, which tells a
# dependence on the power-up state from the pessimism of unknown values in
# the gate-level run.
if wanted rtl_stream; then
  dir="$work/rtl_stream"
  mkdir -p "$dir"
  if nice -n 10 verilator --binary --timing -Wno-fatal -Wno-lint -Wno-style -j 2 -O2 \
      --x-assign unique --x-initial unique -DHK_PROOF_SIZE -f rtl/hk_rsp.f dv/gates/tb_gates.sv \
      --top-module tb_gates -Mdir "$dir/obj" >"$dir/build.log" 2>&1; then
    good=0
    for init in "0 1" "1 1" "2 1" "2 2" "2 3"; do
      read -r fill seed <<<"$init"
      log="$dir/fill${fill}_seed${seed}.log"
      nice -n 10 "$dir/obj/Vtb_gates" +verilator+rand+reset+"$fill" +verilator+seed+"$seed" \
        +stream_dir="$build/vectors/gates" +stream=iqc_gates +checkpoints=0 +stream_cycles=0 \
        +watchdog=2000000 >"$log" 2>&1
      if [ $? = 0 ] && grep -q "^GATES stream" "$log" &&
        [ "$(grep -E '^TEST (PASSED|FAILED)$' "$log" | tail -n 1)" = "TEST PASSED" ]; then
        good=$((good + 1))
      else
        tail -n 5 "$log"
      fi
    done
    echo "GATES rtl_stream: $good of 5 initial states passed"
    if [ "$good" = 5 ]; then
      echo "RESULT gates_rtl_stream PASS"
      passed=$((passed + 1))
    else
      fail rtl_stream "$((5 - good)) initial states failed, logs in $dir"
    fi
  else
    tail -n 20 "$dir/build.log"
    fail rtl_stream "Verilator build failed"
  fi
fi

# RESULTS
# A run passes when it ends with TEST PASSED and prints every GATES line
# that its plusargs call for.
for name in $runs; do
  [ "$name" = rtl_stream ] && continue
  log="$work/$name.log"
  if [ ! -f "${run_build[$name]:-}" ]; then
    fail "$name" "no build of ${run_build[$name]:-the $name netlist}"
    continue
  fi
  if [ ! -f "$work/$name.time" ]; then
    fail "$name" "run did not finish"
    continue
  fi
  read -r rc seconds <"$work/$name.time"
  echo "GATES $name: ran in ${seconds} s"
  grep -E '^(GATES|ERROR)' "$log" | head -n 40
  wanted=("GATES reset:")
  case " ${run_args[$name]} " in *" +script="*) wanted+=("GATES records") ;; esac
  case " ${run_args[$name]} " in *" +stream="*) wanted+=("GATES stream") ;; esac
  case " ${run_args[$name]} " in *" +spec_vectors="*) wanted+=("GATES table" "GATES cases") ;; esac
  case " ${run_args[$name]} " in *" +subst_vectors="*) wanted+=("GATES cases" "GATES z files") ;; esac
  [ "$name" = ctl_unit ] && wanted+=("GATES requests")
  missing=""
  for line in "${wanted[@]}"; do
    grep -q "^$line" "$log" || missing="$line"
  done
  if [ -n "$missing" ]; then
    tail -n 10 "$log"
    fail "$name" "no '$missing' line in $log"
  elif [ "$rc" != "0" ] || [ "$(grep -E '^TEST (PASSED|FAILED)$' "$log" | tail -n 1)" != "TEST PASSED" ]; then
    tail -n 10 "$log"
    fail "$name" "exit $rc, log in $log"
  else
    echo "RESULT gates_$name PASS"
    passed=$((passed + 1))
  fi
done
close
