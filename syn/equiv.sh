#!/usr/bin/env bash
# Prove a unit equivalent to its RTL at a commit

set -euo pipefail

pairs_file=""
if [[ ${1:-} == --pairs ]]; then
  pairs_file=$(realpath "$2")
  shift 2
fi
if (($# < 2)) || (($# % 2 != 0)); then
  echo "usage: syn/equiv.sh [--pairs FILE] COMMIT UNIT [NAME VALUE ...]" >&2
  echo "  proves UNIT with the top parameters NAME VALUE equivalent at COMMIT and in" >&2
  echo "  the working tree, a pairs file matching renamed flops as GOLD GATE lines" >&2
  exit 2
fi
root=$(cd "$(dirname "$0")/.." && pwd)
commit=$(git -C "$root" rev-parse --verify --quiet "$1^{commit}") || {
  echo "equiv: no commit $1" >&2
  exit 2
}
unit=$2
shift 2
parameters=()
while (($# > 0)); do
  parameters+=(-G "$1=$2")
  shift 2
done

work=$root/build/equiv/$unit
seconds=${EQUIV_SECONDS:-1800}
libs=${PDK_ROOT:-/opt/pdk}/ihp-sg13g2/libs.ref
sram_libs=("$libs"/sg13g2_sram/lib/RM_IHPSG13_1P_*_slow_1p08V_125C.lib)
[[ -f ${sram_libs[0]} ]] || {
  echo "equiv: no SRAM macro Liberty files below $libs" >&2
  exit 2
}

# Read one side into a flat module of the given name
read_side() {
  local tree=$1 name=$2 files=() file
  # Union of both build lists, synthesis views in place of the RTL wrappers
  while read -r file; do
    if [[ -f $tree/syn/$(basename "$file") ]]; then
      files+=("$tree/syn/$(basename "$file")")
    else
      files+=("$tree/$file")
    fi
  done < <(awk '{ sub(/\/\/.*/, ""); gsub(/[[:space:]]/, "") } NF && !seen[$0]++' \
    "$tree/rtl/ngb_top_mem.f" "$tree/rtl/ngb_top_stream.f")
  {
    echo "read_liberty -lib $libs/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib"
    for lib in "${sram_libs[@]}"; do
      echo "read_liberty -lib $lib"
    done
    echo "read_slang -D SYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions" \
      "--top $unit ${parameters[*]}" \
      "$(for lib in "${sram_libs[@]}"; do
        printf -- '--blackboxed-module %s ' "$(basename "$lib" _slow_1p08V_125C.lib)"
      done)${files[*]}"
    cat <<EOF
setattr -unset init
hierarchy -check -top $unit
proc
flatten
expose -evert t:RM_IHPSG13_* t:sg13g2_*
memory_collect
memory_map
opt_clean
rename $unit $name
select -module $name
stat
write_rtlil -selected $work/$name.il
EOF
  } >"$work/$name.ys"
  echo "equiv: $unit: reading $name, log in ${work#"$root"/}/$name.log"
  timeout "$seconds" yosys -q -l "$work/$name.log" "$work/$name.ys" >/dev/null || {
    echo "equiv: $unit: FAIL, $name does not read, see ${work#"$root"/}/$name.log"
    exit 1
  }
}

# Take the sources of the commit without touching the working tree
# The induction proves that the sides never diverge once every matched flop
# agrees, which a reset gives for the flops that have one.
rm -rf "$work"
mkdir -p "$work/base"
git -C "$root" archive "$commit" rtl syn | tar -x -C "$work/base"
echo "equiv: $unit: ${commit:0:7} against the working tree, parameters: ${parameters[*]:-none}"
read_side "$work/base" gold
read_side "$root" gate

# Match by name and the pairs, then prove each match, combinational first
{
  echo "read_rtlil $work/gold.il"
  echo "read_rtlil $work/gate.il"
  echo "equiv_make gold gate equiv"
  echo "hierarchy -top equiv"
  if [[ -n $pairs_file ]]; then
    echo "cd equiv"
    awk 'NF && $1 !~ /^#/ { print "equiv_add " $1 "_gold " $2 "_gate" }' "$pairs_file"
    echo "cd .."
  fi
  # Merge the cells that both sides share, which proves most matches at once
  cat <<EOF
opt_merge
equiv_simple
equiv_induct
equiv_status -assert
EOF
} >"$work/equiv.ys"
echo "equiv: $unit: proving, log in ${work#"$root"/}/equiv.log"
start=$SECONDS
status=0
timeout "$seconds" yosys -q -l "$work/equiv.log" "$work/equiv.ys" >/dev/null || status=$?
sed -n '/Executing EQUIV_STATUS/,$p' "$work/equiv.log" | grep '^ *\(Found\|Of those\|Unproven\)' |
  head -20 | sed "s/^ */equiv: $unit: /" || true
if ((status == 124)); then
  echo "equiv: $unit: FAIL, time limit of $seconds s reached"
elif ((status != 0)); then
  echo "equiv: $unit: FAIL after $((SECONDS - start)) s, see ${work#"$root"/}/equiv.log"
else
  echo "equiv: $unit: PASS, every match proved in $((SECONDS - start)) s"
fi
exit $((status != 0))
