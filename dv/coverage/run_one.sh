#!/usr/bin/env bash
set -euo pipefail

# With --variant the other plusargs are added to the file name, for test lists
# that run one test and seed with several settings.
variant=0
if [[ $1 == --variant ]]; then
  variant=1
  shift
fi
data_dir=$1
shift
name=test
seed=0
suffix=
for arg in "${@:2}"; do
  case $arg in
    +TEST=*) name=${arg#+TEST=} ;;
    +SEED=*) seed=${arg#+SEED=} ;;
    +verilator+*) ;;
    +*) suffix+=_${arg//[^[:alnum:]]/} ;;
  esac
done
((variant)) || suffix=

mkdir -p "$data_dir"
file="$data_dir/$(basename "$1")_${name}_${seed}${suffix}.dat"
rm -f "$file"
exec "$@" "+verilator+coverage+file+$file"
