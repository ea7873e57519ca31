#!/bin/sh
# Run the coverage binary next to this script with its own coverage file

dir=$(dirname "$0")
test=run
seed=0
for arg in "$@"; do
  case $arg in
    +test=*) test=${arg#+test=} ;;
    +verilator+seed+*) seed=${arg#+verilator+seed+} ;;
  esac
done

dat=$PSB_COV_DATA/$(basename "$dir")_${test}_seed$seed.dat
echo "$dat" >> "$PSB_COV_DATA/expected.txt"
rm -f "$dat"
"$dir/obj/Vtb_psb_top" "$@" +verilator+coverage+file+"$dat"
status=$?

if [ ! -s "$dat" ]; then
  echo "coverage: no file $dat"
  [ $status -ne 0 ] || status=1
fi
exit $status
