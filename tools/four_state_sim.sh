#!/usr/bin/env bash
# Usage: tools/four_state_sim.sh WORK_DIR TOP SEED [SOURCE | -f LIST | -IDIR | +define+NAME | +PLUSARG]..
set -euo pipefail

work=${1:?usage: tools/four_state_sim.sh WORK_DIR TOP SEED ARGUMENTS..}
top=${2:?no top module}
seed=${3:?no seed}
shift 3
root=$PWD

absolute() {
  case $1 in
  /*) printf '%s\n' "$1" ;;
  *) printf '%s\n' "$root/$1" ;;
  esac
}

# FILE LISTS
# Poppy reads a file list relative to its working folder, so every list is
# read here and its sources are passed by absolute path.
flatten() {
  local word next_is_list=""
  for word in $(sed -e 's@//.*@@' -e 's/#.*//' "$1"); do
    if [ -n "$next_is_list" ]; then
      flatten "$word"
      next_is_list=""
    elif [ "$word" = -f ]; then
      next_is_list=1
    else
      absolute "$word"
    fi
  done
}

# ARGUMENTS
arguments=()
while [ $# -gt 0 ]; do
  case $1 in
  -f)
    mapfile -t -O ${#arguments[@]} arguments < <(flatten "$2")
    shift 2
    ;;
  -v)
    arguments+=(-v "$(absolute "$2")")
    shift 2
    ;;
  -I?*)
    arguments+=("-I$(absolute "${1#-I}")")
    shift
    ;;
  +*=*)
    value=${1#*=}
    if [ -e "$value" ]; then
      arguments+=("${1%%=*}=$(absolute "$value")")
    else
      arguments+=("$1")
    fi
    shift
    ;;
  -* | +*)
    arguments+=("$1")
    shift
    ;;
  *)
    if [ -e "$1" ]; then
      arguments+=("$(absolute "$1")")
    else
      arguments+=("$1")
    fi
    shift
    ;;
  esac
done

# RUN
# Poppy builds the C sources in a scratch folder of its working folder, and
# neither an option nor TMPDIR moves it, so it runs in WORK_DIR.
mkdir -p "$work"
cd "$work"
exec "${POPPY:-poppy}" sim --timescale 1ns/1ps --top "$top" --seed "$seed" "${arguments[@]}"
