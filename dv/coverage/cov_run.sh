#!/bin/sh
# Runs the coverage build of the testbench with a data file of its own, so that
# parallel runs never write the same file. The file is named after the test and
# its seed, so that the points of each run can be read apart.
binary=$1
data_dir=$2
shift 2
case_folder=
seed=0
for arg in "$@"; do
  case "$arg" in
    +case=*) case_folder=${arg#+case=} ;;
    +seed=*) seed=${arg#+seed=} ;;
  esac
done
name=run
if [ -n "$case_folder" ]; then
  folder=$(basename "$case_folder")
  parent=$(basename "$(dirname "$case_folder")")
  case "$folder/$parent" in
    *_s"$seed"/*) name=$folder ;;
    */*_s"$seed") name=$parent ;;
    *) name=${folder}_s$seed ;;
  esac
fi
mkdir -p "$data_dir"
data=$(mktemp "$data_dir/${name}_XXXXXX.dat") || exit 1
exec "$binary" "+verilator+coverage+file+$data" "$@"
