#!/bin/sh
# Runs the coverage build of the testbench with a data file of its own, so that
# parallel runs never write the same file. The file is named after the case.
binary=$1
data_dir=$2
shift 2
name=run
for arg in "$@"; do
  case "$arg" in
    +case=*) name=$(echo "${arg#+case=}" | awk -F/ '{print $(NF-1) "_" $NF}') ;;
  esac
done
mkdir -p "$data_dir"
data=$(mktemp "$data_dir/${name}_XXXXXX.dat") || exit 1
exec "$binary" "+verilator+coverage+file+$data" "$@"
