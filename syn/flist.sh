#!/bin/sh
set -eu
if [ $# -lt 3 ]; then
  echo "usage: $0 -f|-i ROOT LIST..." >&2
  exit 2
fi
mode=$1
root=$2
shift 2

# Sources (-f) or include folders (-i), nested lists followed
expand() {
  sed -e 's://.*$::' -e 's/^[[:space:]]*//' -e 's/[[:space:]]*$//' "$root/$1" |
    while read -r line; do
      case $line in
        '') ;;
        -f\ *) expand "${line#-f }" ;;
        +incdir+*) if [ "$mode" = -i ]; then echo "$root/${line#+incdir+}"; fi ;;
        +* | -*) ;;
        *) if [ "$mode" = -f ]; then echo "$root/$line"; fi ;;
      esac
    done
}

for list in "$@"; do
  expand "$list"
done
