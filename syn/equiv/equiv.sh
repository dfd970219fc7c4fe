#!/usr/bin/env bash
# Equivalence of changed parts

set -euo pipefail

# Take the part set, the revisions and the build folder. Without a gate revision the gate is
# the working tree.
if [ $# -lt 3 ]; then
  echo "usage: $0 divide|steps|release GOLD_REVISION BUILD_FOLDER [GATE_REVISION]" >&2
  exit 2
fi
set_name=$1
gold_revision=$2
build=$3/$1
gate_revision=${4:-}
jobs=${JOBS:-2}
root=$(git rev-parse --show-toplevel)
template=$root/syn/equiv/part.eqy

# Parts: run name, size, elaborated module and the package types that the gold takes from the
# gate (comma list, optional). The divide set holds the parts whose divides were rewritten as
# shifts and bit selects. dn_add2_serial is built only from INV_II = 64 (SERIAL_II) on, which is
# the layout size alone, so it has no full-size run. The steps set holds the laid out dn_inv parts
# that import the inverter step table of dn_inv_pkg, which was rewritten with shared routes after
# their layout runs. The release set holds the laid out units and parts whose RTL was not meant
# to change in function after release 1.0.
#
# The slot descriptors gained fields after release 1.0, which moves the fields at the cfg_bus
# inputs of dn_wbank, so its gold takes those struct types from the gate. The proof then shows
# that the unit reads the same fields in the same way, with the same ports on both sides. Its
# layout keeps the release 1.0 order of those input bits.
case $set_name in
  divide)
    runs=(
      'filt_pass1 layout dn_filt_pass1$dn_top.u_filt.u_pass1'
      'filt_pass1 full dn_filt_pass1$dn_top.u_filt.u_pass1'
      'add2_serial layout dn_add2_serial$dn_top.u_inv.u_xbar.g_unit[3].g_add.u_add2.g_single.u_serial'
    )
    ;;
  steps)
    runs=(
      'inv_mul2 layout dn_mul2$dn_top.u_inv.u_xbar.g_unit[1].g_mul.u_mul2'
      'inv_add2 layout dn_add2$dn_top.u_inv.u_xbar.g_unit[3].g_add.u_add2'
      'inv_inv2 layout dn_inv2$dn_top.u_inv.u_xbar.g_unit[0].g_inv.u_inv2'
    )
    ;;
  release)
    runs=(
      'slot layout dn_slot$dn_top.u_slot'
      'wbank layout dn_wbank$dn_top.u_wbank dn_alloc_t,dn_alloc_drv_t,dn_slot_drv_t'
      'inv_mul2 layout dn_mul2$dn_top.u_inv.u_xbar.g_unit[1].g_mul.u_mul2'
      'inv_add2 layout dn_add2$dn_top.u_inv.u_xbar.g_unit[3].g_add.u_add2'
      'inv_inv2 layout dn_inv2$dn_top.u_inv.u_xbar.g_unit[0].g_inv.u_inv2'
      'filt_pass1 layout dn_filt_pass1$dn_top.u_filt.u_pass1'
      'filt_pass2 layout dn_filt_pass2$dn_top.u_filt.u_pass2'
      'filt_pass3 layout dn_filt_pass3$dn_top.u_filt.u_pass3'
    )
    ;;
  *)
    echo "equiv: unknown part set $set_name" >&2
    exit 2
    ;;
esac

# Copy the files of rtl/dn_rtl.f of one revision, or of the working tree
show_file() {
  if [ -n "$1" ]; then
    git -C "$root" show "$1:$2"
  else
    cat "$root/$2"
  fi
}

extract() {
  local side=$1 revision=$2 dir=$build/$1
  rm -rf "$dir"
  mkdir -p "$dir/rtl"
  show_file "$revision" rtl/dn_rtl.f > "$dir/dn_rtl.f"
  while read -r file || [ -n "$file" ]; do
    if [ -n "$file" ]; then
      show_file "$revision" "$file" > "$dir/$file"
    fi
  done < "$dir/dn_rtl.f"
  if [ -n "$revision" ]; then
    echo "equiv: $side is $(git -C "$root" rev-parse "$revision")"
  else
    echo "equiv: $side is the working tree at $(git -C "$root" rev-parse HEAD)"
  fi
}

mkdir -p "$build"
build=$(cd "$build" && pwd)
extract gold "$gold_revision"
extract gate "$gate_revision"

# The RAM wrappers are black boxes in every run, so both sides must hold the same ones
for wrapper in dn_ram_1p dn_ram_1r1w; do
  if ! cmp -s "$build/gold/rtl/$wrapper.sv" "$build/gate/rtl/$wrapper.sv"; then
    echo "equiv: FAIL, rtl/$wrapper.sv differs between gold and gate"
    exit 1
  fi
done

# Give a side the top-level parameters of a size that its dn_top declares. Release 1.0 has no
# WHT_MACS or CINV_MACS, and the parts compared do not use them.
side_params() {
  local side=$1 size=$2 params_var=PARAMS_$2 params="" setting
  for setting in ${!params_var}; do
    if grep -qE "parameter int ${setting%%=*}\b" "$build/$side/rtl/dn_top.sv"; then
      params="$params -G $setting"
    else
      echo "equiv: $side has no top-level parameter ${setting%%=*}, left out" >&2
    fi
  done
  echo "$params"
}

failed=0
skipped=0
for run in "${runs[@]}"; do
  read -r part size module types <<< "$run"
  name=${part}_$size

  # Run only the parts of EQUIV_PARTS when it is set
  if [ -n "${EQUIV_PARTS:-}" ] && [[ " $EQUIV_PARTS " != *" $part "* ]]; then
    echo "equiv: $part at $size size NOT RUN, not in EQUIV_PARTS"
    skipped=$((skipped + 1))
    continue
  fi

  # Take the top-level parameters of the size from PARAMS_layout or PARAMS_full
  params_var=PARAMS_$size
  if [ -z "${!params_var:-}" ]; then
    echo "equiv: $params_var is not set"
    exit 2
  fi
  gold_params=$(side_params gold "$size")
  gate_params=$(side_params gate "$size")

  # Give the gold its own copy with the struct types of the gate
  gold_dir=gold
  if [ -n "${types:-}" ]; then
    gold_dir=gold_$name
    rm -rf "${build:?}/$gold_dir"
    cp -r "$build/gold" "$build/$gold_dir"
    python3 "$root/syn/equiv/pkg_types.py" "$build/$gold_dir/rtl/dn_pkg.sv" "$build/gate/rtl/dn_pkg.sv" ${types//,/ }
  fi

  # Write the run file and prove it
  sed -e "s|@GOLD_PARAMS@|$gold_params|" -e "s|@GATE_PARAMS@|$gate_params|" -e "s|@GOLD_DIR@|$gold_dir|" \
    -e "s|@MODULE@|$module|g" "$template" > "$build/$name.eqy"
  echo "equiv: $part at $size size, $module (log $build/$name.log)"
  start=$(date +%s)
  status=0
  (cd "$build" && eqy -f -j "$jobs" -d "$name" "$name.eqy") > "$build/$name.log" 2>&1 || status=$?
  seconds=$(($(date +%s) - start))

  # Count the partitions and the strategy that proved each one
  partitions=0
  by_pdr=0
  by_sat=0
  open=0
  if [ -f "$build/$name/partition.list" ]; then
    while read -r _ partition _; do
      partitions=$((partitions + 1))
      result=$build/$name/strategies/$partition
      if grep -qx PASS "$result/sat/status" 2> /dev/null; then
        by_sat=$((by_sat + 1))
      elif grep -qx PASS "$result/pdr/status" 2> /dev/null; then
        by_pdr=$((by_pdr + 1))
      else
        open=$((open + 1))
        echo "equiv:   partition $partition not proved"
      fi
    done < "$build/$name/partition.list"
  fi

  if [ $status -eq 0 ] && [ $partitions -gt 0 ] && [ $open -eq 0 ] \
    && grep -q 'DONE (PASS, rc=0)' "$build/$name.log"; then
    echo "equiv: $part at $size size PASS, $partitions partitions proved ($by_sat by sat, $by_pdr by abc pdr), $seconds s"
  else
    echo "equiv: $part at $size size FAIL, $open of $partitions partitions not proved, eqy status $status, $seconds s"
    tail -n 5 "$build/$name.log"
    failed=$((failed + 1))
  fi
done

if [ $failed -ne 0 ]; then
  echo "equiv: $failed run(s) did not prove equivalence"
  exit 1
fi
if [ $skipped -ne 0 ]; then
  echo "equiv: the parts run of the $set_name set are equivalent to $gold_revision, $skipped not run"
else
  echo "equiv: every part of the $set_name set is equivalent to $gold_revision"
fi
