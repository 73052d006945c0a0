#!/usr/bin/env bash
# ============================================================================
# flist.sh : expand a Verilog file list into source paths
# ============================================================================
set -euo pipefail

expand() {
    [[ -f "$1" ]] || { echo "flist.sh: missing file list $1" >&2; exit 1; }
    local word rest
    while read -r word rest || [[ -n "$word" ]]; do
        case "$word" in
            '' | '//'* | '#'*)      ;;
            -f)                     expand "$rest" ;;
            +incdir+* | +define+*)  ;;
            -* | +*)                echo "flist.sh: unexpected option $word in $1" >&2; exit 1 ;;
            *)
                [[ -f "$word" ]] || { echo "flist.sh: missing source $word listed in $1" >&2; exit 1; }
                echo "$word" ;;
        esac
    done < "$1"
}

for list in "$@"; do
    expand "$list"
done
