#!/usr/bin/env bash
set -euo pipefail

data_dir=$1
shift
name=test
seed=0
for arg in "$@"; do
  case $arg in
    +TEST=*) name=${arg#+TEST=} ;;
    +SEED=*) seed=${arg#+SEED=} ;;
  esac
done

mkdir -p "$data_dir"
file="$data_dir/$(basename "$1")_${name}_${seed}.dat"
rm -f "$file"
exec "$@" "+verilator+coverage+file+$file"
