#!/usr/bin/env bash
# ============================================================================
# objcache.sh : object cache for repeated testbench builds
# ============================================================================

# Used as OBJCACHE of the Verilator makefile: objcache.sh <compiler> <args>.
# The key is the preprocessed source without line markers and the flags
# other than include paths, so copies of the tree in other folders share
# their objects and precompiled headers. Anything other than the compile of
# one source or header runs unchanged.

set -uo pipefail

cache=${HLD_OBJCACHE_DIR:-}
[[ -n $cache && -d $cache ]] || exec "$@"

original=("$@")
compiler=$1
shift
out=""
source=""
compile=0
key_args=()
pre_args=()
while [[ $# -gt 0 ]]; do
    case $1 in
        -c)                  compile=1 ;;
        -o)                  out=$2; shift ;;
        -MMD | -MP)          key_args+=("$1") ;;
        -I*)                 pre_args+=("$1") ;;
        -include)
            # A precompiled header is named X.fast or X.slow after its
            # source X, which only exists as a .gch, so X is preprocessed.
            key_args+=("$1" "$2")
            header=$2
            [[ -f $header || ! -f ${header%.*} ]] || header=${header%.*}
            pre_args+=("$1" "$header")
            shift ;;
        *.cpp | *.cc | *.c | *.h) source=$1 ;;
        *)                   key_args+=("$1"); pre_args+=("$1") ;;
    esac
    shift
done
if [[ $compile -eq 0 || -z $source ]]; then
    exec "${original[@]}"
fi
[[ -n $out ]] || out=$(basename "${source%.*}").o

# key
if ! key=$({ printf '%s\n' "$compiler" "${key_args[@]}"
             "$compiler" -E -P "${pre_args[@]}" "$source"; } | sha256sum); then
    key=""
fi
key=${key%% *}

if [[ -n $key && -f $cache/$key.o ]]; then
    cp "$cache/$key.o" "$out"
    exit 0
fi

# miss: compile, then publish the object in one rename
"${original[@]}" || exit $?
if [[ -n $key ]]; then
    scratch=$(mktemp "$cache/.tmp.XXXXXX") && cp "$out" "$scratch" && mv -f "$scratch" "$cache/$key.o"
fi
exit 0
