#!/usr/bin/env bash
# run the top-level list, the MINIMAL_TESTS lines of it on the build without
# options and the unit seeds on the coverage builds, merge the data and report
# rtl/ coverage. usage: MINIMAL_TESTS="..." coverage.sh BUILD_DIR TOP_LIST KNOWN UNIT...
set -u
out=$1
list=$2
known=$3
shift 3
units=("$@")
fail=0
start=$(date +%s)

mkdir -p "$out/data"
rm -f "$out"/data/*.dat
: > "$out/expected.txt"

# top-level list with a data file per run
awk -v dir="$out/data" '$1 !~ /^#/ && NF { print $0, "+verilator+coverage+file+" dir "/top_" $1 "_" $2 ".dat" }' \
  "$list" > "$out/top_list.txt"
awk '{ sub(/^\+verilator\+coverage\+file\+/, "", $NF); print $NF }' "$out/top_list.txt" >> "$out/expected.txt"
scripts/run_top.sh "$out/top/obj/tb_top" "$out/top_list.txt" "$known" "$out/top" "" || fail=1

# main-path tests on the build without options
minimal=${MINIMAL_TESTS:-}
if [ -z "$minimal" ]; then
  echo "FAIL MINIMAL_TESTS is empty"
  fail=1
fi
awk -v dir="$out/data" -v names=" $minimal " '$1 !~ /^#/ && NF && index(names, " " $1 " ") {
  print $0, "+verilator+coverage+file+" dir "/minimal_" $1 "_" $2 ".dat" }' "$list" > "$out/minimal_list.txt"
awk '{ sub(/^\+verilator\+coverage\+file\+/, "", $NF); print $NF }' "$out/minimal_list.txt" >> "$out/expected.txt"
scripts/run_top.sh "$out/minimal/obj/tb_top" "$out/minimal_list.txt" "$known" "$out/minimal" "$minimal" || fail=1

# unit seeds, with the unit's own known issues beside the seeds file
for unit in "${units[@]}"; do
  dir="$out/unit/$unit"
  awk -v dir="$out/data" -v unit="$unit" '$1 !~ /^#/ && NF { print $0, "+verilator+coverage+file+" dir "/unit_" unit "_" $1 ".dat" }' \
    "dv/unit/$unit/seeds" > "$dir/seeds"
  # a seed listed as a known failure stops at its error and leaves no data
  awk -v known="dv/unit/$unit/known_issues.txt" '
    BEGIN { while ((getline line < known) > 0) { split(line, f, " "); if (f[1] !~ /^#/) skip[f[1]] = 1 } }
    !($1 in skip) { sub(/^\+verilator\+coverage\+file\+/, "", $NF); print $NF }' "$dir/seeds" >> "$out/expected.txt"
  rm -f "$dir/known_issues.txt"
  [ -f "dv/unit/$unit/known_issues.txt" ] && cp "dv/unit/$unit/known_issues.txt" "$dir/"
  scripts/run_unit.sh "$dir/obj/tb_$unit" "$dir/seeds" "$dir" || fail=1
done
echo "coverage runs took $(( $(date +%s) - start )) s"

# merge and report
shopt -s nullglob
data=("$out"/data/*.dat)
if [ ${#data[@]} -eq 0 ]; then
  echo "FAIL no coverage data in $out/data"
  exit 1
fi
verilator_coverage --write "$out/merged.dat" "${data[@]}" || exit 1
verilator_coverage --write-info "$out/merged.info" "$out/merged.dat" || exit 1
rm -rf "$out/annotated"
verilator_coverage --annotate "$out/annotated" --annotate-min 1 "$out/merged.dat" > /dev/null || exit 1
python3 scripts/coverage.py --data "$out/merged.dat" --rtl-list rtl/bl_d2d.f \
  --waivers dv/tests/coverage_waivers --cover-sources dv/tb/*.sv \
  --expect "$out/expected.txt" --uncovered "$out/uncovered.txt" | tee "$out/report.txt"
[ "${PIPESTATUS[0]}" -eq 0 ] || fail=1
[ $fail -eq 0 ] || echo "FAIL coverage (see above)"
exit $fail
