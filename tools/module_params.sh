#!/usr/bin/env bash
# Parameters of the configuration that one module takes: module_params.sh MODULE FILE_LIST [NAME=VALUE..]
# Prints the parameters if the module elaborates with all of them, and nothing if the synthesis
# reader finds that it has none of that name. Any other outcome of the reader is a failure.
set -u

module=${1:?usage: module_params.sh MODULE FILE_LIST [NAME=VALUE..]}
file_list=${2:?usage: module_params.sh MODULE FILE_LIST [NAME=VALUE..]}
shift 2
[ $# -eq 0 ] && exit 0

options=()
for parameter in "$@"; do
  options+=(-G "$parameter")
done
scratch=$(mktemp -d)
trap 'rm -rf "$scratch"' EXIT

if ${SYNTH:-gatesyn} ports --top "$module" "${options[@]}" --threads 1 -o "$scratch/ports.json" \
  -f "$file_list" > "$scratch/ports.log" 2>&1; then
  echo "$*"
  exit 0
fi
# A module without the parameter is elaborated at its defaults, as the top instantiates it
others=$(grep '^ERROR' "$scratch/ports.log" | grep -v -e 'SV-001\] no top has a parameter' \
  -e 'UTIL-012\] no port list')
if grep -q 'SV-001\] no top has a parameter' "$scratch/ports.log" && [ -z "$others" ]; then
  exit 0
fi
echo "module_params.sh: $module does not elaborate with $*" >&2
cat "$scratch/ports.log" >&2
exit 1
