# Coverage data of the Verilator runs of the CI lists, sourced by the coverage scripts.
# gather_run_data <build folder> <results file> <label> fills the array data with the coverage file
# of every passed run and returns 1 if a run is missing, failed or left no data. A top-level test
# named in dv/tb/known_failing.txt is left out of the data. The runs are counted against the lists
# that run_tests.sh wrote beside the results.
gather_run_data() {
  local run_build=$1 run_results=$2 label=$3
  local known=$root/dv/tb/known_failing.txt
  local lists
  local expected=0 file verdict kind name seed rest result=0
  data=()
  lists=$(dirname "$run_results")/lists.txt
  [ -s "$lists" ] || { echo "FAIL $label: no list of the runs in $lists"; return 1; }
  while read -r listed; do
    [ -f "$listed" ] || { echo "FAIL $label: list $listed not found"; result=1; continue; }
    expected=$(( expected + $(grep -c -v -E '^\s*(#|$)' "$listed") ))
  done < "$lists"
  [ "$(wc -l < "$run_results")" -eq "$expected" ] \
    || { echo "FAIL $label: $(wc -l < "$run_results") runs in $run_results, $expected listed"; result=1; }
  while read -r verdict kind name seed rest; do
    case $kind in
      top) file=$run_build/top/verilator/$name.$seed/coverage.dat ;;
      banks) file=$run_build/top_banks/verilator/$name.$seed/coverage.dat ;;
      *) file=$run_build/unit/verilator/$name/coverage.dat ;;
    esac
    if [ "$verdict" != PASS ]; then
      if [ "$kind" != unit ] && [ -f "$known" ] && grep -q -E "^$name( |$)" "$known"; then
        echo "known issue, left out of the coverage: $name seed $seed"
      else
        echo "FAIL $label: $kind $name seed $seed failed"
        result=1
      fi
    elif [ -s "$file" ]; then
      data+=("$file")
    else
      echo "FAIL $label: no data from $kind $name seed $seed"
      result=1
    fi
  done < "$run_results"
  return $result
}
